// Directed tests: registers, reset, throughput, trigger and the review cases.
class lat_test_regs extends lat_test;
  function new(string name, virtual gz_lat_if vif);
    super.new(name, vif);
    require = '{"apb_slverr", "apb_partial_strobe", "cmd_refused", "cmd_pop_empty"};
  endfunction

  virtual task body();
    bit [11:0] rw[$];
    bit [31:0] data;

    // reset values of every listed word, and errors on the rest
    for (int a = 0; a < 4096; a += 4) read_any(12'(a));

    // read-write words with random data and strobes
    rw = '{RegIrqEnable, RegSettle, RegTrigEnable, RegEvtEnable, RegRecCtrl, RegSlotIndex};
    for (int k = 0; k < 16; k++) rw.push_back(RegClassMap0 + 12'(4 * k));
    for (int c = 0; c < Classes; c++)
      for (int w = 0; w < 5; w++) rw.push_back(class_cfg_addr(c, 12'(4 * w)));
    repeat (3) begin
      foreach (rw[i]) write(rw[i], $urandom(), 4'($urandom()));
      foreach (rw[i]) read_any(rw[i]);
    end

    // writes to read-only and unlisted words change nothing
    for (int a = 0; a < 4096; a += 4) begin
      if ($urandom_range(7) != 0) continue;
      if (12'(a) inside {RegCmd, RegIrqStatus, RegError, RegRecCtrl}) continue;
      if (model.addr_writable(12'(a))) continue;
      write(12'(a), $urandom());
    end
    for (int a = 0; a < 4096; a += 4) if (!model.addr_writable(12'(a))) read_any(12'(a));

    // the holding register: any _HI word returns the last _LO pair read
    read_any(stats_addr(3, StComplLo));
    read_any(RegTimestampHi);
    read_any(RegTimestampLo);
    read_any(stats_addr(5, StRequestsHi));
    read_any(stats_addr(Classes, StLatSumHi));

    // refused commands, errors and their interrupt
    write(RegIrqEnable, IrqMask);
    write(RegRecCtrl, 0);
    write(RegCmd, 32'h3);
    read_any(RegError);
    read_any(RegIrqStatus);
    write(RegCmd, 32'h20);
    command(CmdDisarm);
    command(CmdEvtPop);
    read_any(RegError);
    write(RegError, 32'h1);
    read_any(RegError);
    write(RegError, 32'h2, 4'h0);
    read_any(RegError);
    write(RegError, 32'h2);
    write(RegIrqStatus, IrqMask);
    read_any(RegIrqStatus);
    arm();
    arm();
    write(RegRecCtrl, 1);
    command(CmdEvtPop);
    read_any(RegError);
    read_any(RegIrqStatus);
    write(RegCmd, 32'h0);
    write(RegCmd, 32'h4, 4'h0);
    read_any(RegIrqStatus);
    write(RegIrqStatus, IrqMask);
    read_any(RegIrqStatus);
    cycles(3);

    // the shadow configuration takes effect at ARM only
    disarm();
    write(RegClassMap0, 32'h7777_7777);
    read_any(RegClassMap0);
    read(RegStatus, data);
    checkpoint(1'b1);
  endtask
endclass

// An APB transfer whose access phase is the first cycle after the end of
// reset, and a handshake at the edge that ends that cycle.
class lat_test_reset_first extends lat_test;
  function new(string name, virtual gz_lat_if vif);
    super.new(name, vif);
    require = '{"apb_first_cycle", "rsp_done"};
  endfunction

  task first_cycle_access(bit write, bit [11:0] addr, bit [31:0] wdata, bit with_request);
    lat_cycle_t c;
    env.apb.lock.get();
    env.apb.drive_point();
    vif.rst_n = 1'b0;
    repeat (3) env.apb.drive_point();
    vif.rst_n = 1'b1;
    env.apb.drive_point();
    // setup phase in the cycle that ends with the end of reset
    vif.psel = 1'b1;
    vif.penable = 1'b0;
    vif.pwrite = write;
    vif.paddr = addr;
    vif.pwdata = wdata;
    vif.pstrb = write ? 4'hF : 4'h0;
    env.apb.drive_point();
    vif.penable = 1'b1;
    // a request at the edge that ends the first cycle
    if (with_request) begin
      port.passive = 1'b1;
      vif.req_valid = 1'b1;
      vif.req_ready = 1'b1;
      vif.req_id = 12'd3;
      vif.req_opcode = 7'd5;
      vif.req_addr = 64'h1234_5678;
    end
    env.apb.sample_point();
    if (!vif.s_pready) error("no pready in the first cycle after reset");
    #1;
    vif.req_valid = 1'b0;
    port.passive = 1'b0;
    vif.psel = 1'b0;
    vif.penable = 1'b0;
    env.apb.idle_since = $time;
    env.apb.lock.put();
  endtask

  virtual task body();
    lat_cycle_t c;
    first_cycle_access(1'b0, RegId, '0, 1'b0);
    first_cycle_access(1'b0, RegStatus, '0, 1'b1);
    first_cycle_access(1'b1, RegSettle, 32'd7, 1'b1);
    read_any(RegSettle);
    first_cycle_access(1'b1, RegCmd, 32'd1 << CmdArm, 1'b1);
    read_any(RegStatus);
    // the request of the first edge was tracked: its response finds the slot
    c = idle_cycle();
    set_rsp(c, 0, 3, KindDone);
    push(c);
    run_script();
    first_cycle_access(1'b0, RegTimestampLo, '0, 1'b0);
    read_any(RegTimestampHi);
    checkpoint();
  endtask
endclass

// All slots busy, then one request and two final responses every cycle.
// One final retires the oldest transaction and its slot is taken by the
// request of the same edge; the other is the final of a transaction issued
// before the block's reset, which counts as stale inside the settle window.
class lat_test_throughput extends lat_test;
  int span = 10000;

  function new(string name, virtual gz_lat_if vif);
    super.new(name, vif);
    require = '{"req_full_same_edge_free", "rsp_stale"};
  endfunction

  virtual task body();
    int live[$];
    bit busy[TbIds];
    int next_id;
    lat_cycle_t c;
    for (int i = 0; i < 128; i++) cfg.class_map[i] = 3'(i % 8);
    for (int k = 0; k < Classes; k++) begin
      cfg.linear[k] = k % 2;
      cfg.shift[k] = 5'(k % 4);
      cfg.base[k] = 32'(k * 10);
      cfg.slow[k] = 32'd200 + 32'(k);
    end
    cfg.trig_en = '0;
    cfg.evt_en = 7'(1 << SrcSlow);
    configure();
    arm();
    clear();

    // fill every slot
    next_id = 0;
    for (int i = 0; i < TbSlots; i++) begin
      c = idle_cycle();
      set_req(c, next_id, $urandom_range(127));
      busy[next_id] = 1'b1;
      live.push_back(next_id);
      next_id = (next_id + 1) % TbIds;
      push(c);
    end
    run_script();

    // request and two finals every cycle
    for (int i = 0; i < span; i++) begin
      int old;
      int id;
      int stale_id;
      int ch;
      c = idle_cycle();
      ch = i % 2;
      old = live[$urandom_range(live.size() - 1)];
      foreach (live[j]) if (live[j] == old) begin
        live.delete(j);
        break;
      end
      set_rsp(c, ch, old, ($urandom_range(9) == 0) ? KindError : KindDone);
      busy[old] = 1'b0;
      do begin
        id = $urandom_range(TbIds - 1);
      end while (busy[id] || id == old);
      set_req(c, id, $urandom_range(127));
      busy[id] = 1'b1;
      live.push_back(id);
      do begin
        stale_id = $urandom_range(TbIds - 1);
      end while (busy[stale_id] || stale_id == old);
      set_rsp(c, 1 - ch, stale_id, ($urandom_range(4) == 0) ? KindRetry : KindDone);
      push(c);
      if (port.script.size() > 64) cycles(32);
    end
    run_script();
    if (model.total_count() != TbSlots) error("the table did not stay full");
    checkpoint(1'b1);
  endtask
endclass

// Every trigger fire lands exactly 8 cycles after its handshake.
class lat_test_trigger extends lat_test;
  function new(string name, virtual gz_lat_if vif);
    super.new(name, vif);
    require = '{"trig_fire", "trig_merge"};
  endfunction

  virtual task body();
    lat_cycle_t c;
    settle = 16'd0;
    cfg.trig_en = 7'(1 << SrcOrphan);
    configure();
    arm();
    // orphans at spacings from 1 to 40 cycles, with the responder's delays
    for (int i = 0; i < 400; i++) begin
      c = idle_cycle();
      set_rsp(c, $urandom_range(1), $urandom_range(TbIds - 1), KindDone);
      push(c);
      push_idle($urandom_range(40));
      env.ack.delay_max = $urandom_range(8);
    end
    run_script();
    if (model.fires_checked < 100) error($sformatf("only %0d fires checked", model.fires_checked));
    checkpoint();
  endtask
endclass

// CLEAR while merged fires and dropped records of earlier handshakes are in
// flight: neither may reach TRIG_MERGED or EVT_DROPS.
class lat_test_clear_inflight extends lat_test;
  function new(string name, virtual gz_lat_if vif);
    super.new(name, vif);
    require = '{"trig_merge_after_clear", "evt_drop_after_clear"};
  endfunction

  task orphans(int n);
    lat_cycle_t c;
    for (int i = 0; i < n; i++) begin
      c = idle_cycle();
      set_rsp(c, i % 2, $urandom_range(TbIds - 1), KindDone);
      push(c);
    end
  endtask

  virtual task body();
    settle = 16'd0;
    cfg.trig_en = 7'(1 << SrcOrphan);
    cfg.evt_en = 7'(1 << SrcOrphan);
    configure();
    arm();
    env.ack.delay_max = 0;
    env.sink.stall = 1'b1;
    // fill the FIFO
    orphans(EvtDepth + 8);
    run_script();
    for (int k = 0; k < 8; k++) begin
      // a long acknowledge keeps the channel busy
      env.ack.delay_max = 40;
      orphans(24);
      cycles(4 + k);
      clear();
      run_script();
      cycles(60);
      read_any(RegTrigMerged);
      read_any(RegEvtDrops);
      read_any(RegOrphans);
    end
    env.sink.stall = 1'b0;
    env.ack.delay_max = 6;
    checkpoint();
  endtask
endclass
