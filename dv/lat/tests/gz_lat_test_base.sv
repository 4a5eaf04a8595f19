// Base test: reset, register access, configuration and checkpoints.
class lat_test;
  string name;
  virtual gz_lat_if vif;
  lat_env env;
  lat_model model;
  lat_port_driver port;
  lat_cfg cfg;  // the configuration the test writes
  bit [31:0] irq_enable;
  bit stream;
  bit [15:0] settle = 16'hFFFF;
  int checkpoints;
  string require[$];  // cover points the test must hit

  function new(string name, virtual gz_lat_if vif);
    this.name = name;
    this.vif = vif;
    env = new(vif);
    model = env.model;
    port = env.port;
    cfg = new();
    stream = 1'b1;
  endfunction

  virtual task body();
  endtask

  task run();
    $display("test %s, IdW %0d, Slots %0d", name, TbIdW, TbSlots);
    env.start();
    reset_dut(4);
    body();
    finish();
  endtask

  function void error(string msg);
    lat_log::error({name, ": ", msg});
  endfunction

  // RESET
  // Holds rst_ni low for some cycles and returns in the first cycle after
  // the end of reset, at the drive point.
  task reset_dut(int low_cycles, bit keep_traffic = 1'b0);
    bit was_enabled;
    env.apb.lock.get();
    was_enabled = port.enable;
    if (!keep_traffic) port.enable = 1'b0;
    #1;
    vif.rst_n = 1'b0;
    repeat (low_cycles) env.apb.drive_point();
    vif.rst_n = 1'b1;
    // sampled high at two edges: the second is the end of reset
    repeat (2) env.apb.drive_point();
    env.apb.idle_since = -1;
    env.apb.lock.put();
  endtask

  // REGISTER ACCESS
  task write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF);
    env.apb.write(addr, data, strb);
  endtask

  task read(input bit [11:0] addr, output bit [31:0] data);
    env.apb.read(addr, data);
  endtask

  task read_any(bit [11:0] addr);
    bit [31:0] data;
    env.apb.read(addr, data);
  endtask

  task command(int bit_index);
    write(RegCmd, 32'd1 << bit_index);
  endtask

  task cycles(int n);
    repeat (n) env.apb.drive_point();
  endtask

  task arm();
    command(CmdArm);
  endtask

  task disarm();
    command(CmdDisarm);
  endtask

  task clear();
    command(CmdClear);
  endtask

  task halt_pulse(int length = 1);
    env.apb.drive_point();
    vif.halt = 1'b1;
    repeat (length) env.apb.drive_point();
    vif.halt = 1'b0;
  endtask

  // CONFIGURATION
  task write_class_map(int k);
    bit [31:0] word;
    word = '0;
    for (int j = 0; j < 8; j++) word[4*j+:3] = cfg.class_map[8*k+j];
    write(RegClassMap0 + 12'(4 * k), word);
  endtask

  task configure();
    for (int k = 0; k < 16; k++) write_class_map(k);
    for (int c = 0; c < Classes; c++) begin
      write(class_cfg_addr(c, CfgTimeout), cfg.timeout[c]);
      write(class_cfg_addr(c, CfgSlow), cfg.slow[c]);
      write(class_cfg_addr(c, CfgLimit), 32'(cfg.limit[c]));
      write(class_cfg_addr(c, CfgBinCfg), 32'(cfg.linear[c]) | (32'(cfg.shift[c]) << 8));
      write(class_cfg_addr(c, CfgBinBase), cfg.base[c]);
    end
    write(RegTrigEnable, 32'(cfg.trig_en));
    write(RegEvtEnable, 32'(cfg.evt_en));
    write(RegIrqEnable, irq_enable);
    write(RegSettle, 32'(settle));
    write(RegRecCtrl, 32'(stream));
  endtask

  // Random map, thresholds, limits and bins; timeouts only where asked.
  function void random_cfg(bit timeouts);
    for (int i = 0; i < 128; i++) cfg.class_map[i] = 3'($urandom());
    for (int c = 0; c < Classes; c++) begin
      cfg.slow[c] = ($urandom_range(3) == 0) ? '1 : 32'($urandom_range(60, 5));
      cfg.limit[c] = ($urandom_range(2) == 0) ? 11'h7FF : 11'($urandom_range(TbSlots / 4, 1));
      cfg.linear[c] = $urandom_range(1);
      cfg.shift[c] = 5'($urandom_range(3));
      cfg.base[c] = 32'($urandom_range(20));
      cfg.timeout[c] = timeouts && $urandom_range(1) ? 32'($urandom_range(300, 16)) : 32'd0;
    end
    cfg.trig_en = 7'($urandom());
    cfg.evt_en  = 7'($urandom()) | 7'(1 << SrcTimeout);
    irq_enable  = $urandom() & IrqMask;
  endfunction

  // CHECKPOINTS
  // Stops the port, lets every update land, drains the records and reads
  // every statistic; the model checks each read.
  task quiesce();
    port.enable = 1'b0;
    cycles(24);
    drain();
  endtask

  task drain();
    int waited;
    if (model.stream_en) begin
      env.sink.stall = 1'b0;
      env.sink.ready_pct = 100;
      waited = 0;
      while ((model.level_known != 0 || model.rec_quiet < 12) && waited < 20000) begin
        cycles(1);
        waited++;
      end
      if (waited >= 20000) error("record stream did not drain");
      env.sink.ready_pct = 80;
    end else pop_all();
  endtask

  task pop_all();
    bit [31:0] status;
    int popped;
    popped = 0;
    read(RegStatus, status);
    while (status[24:16] != 0 && !status[4]) begin
      pop_one();
      popped++;
      if (popped > 2 * EvtDepth) begin
        error("records still held after many pops");
        break;
      end
      read(RegStatus, status);
    end
  endtask

  task pop_one();
    bit [31:0] status;
    lat_record_t r;
    command(CmdEvtPop);
    read(RegEvtStatus, status);
    if (!status[0]) error("EVT_STATUS.valid clear at the access after EVT_POP");
    for (int i = 0; i < 4; i++) begin
      bit [31:0] word;
      read(RegEvtData0 + 12'(4 * i), word);
      r[32*i+:32] = word;
    end
    model.popped(r);
  endtask

  task check_stats();
    bit [31:0] v[13];
    for (int c = 0; c <= Classes; c++) begin
      for (int w = 0; w < 13; w++) read(stats_addr(c, 12'(4 * w)), v[w]);
      if (model.clean_since_clear && c < Classes) begin
        longint unsigned compl_n;
        longint unsigned requests_n;
        compl_n = {v[1][15:0], v[0]};
        requests_n = {v[10][15:0], v[9]};
        if (compl_n + v[7] + v[8] + v[11] != requests_n)
          error($sformatf("class %0d: COMPL %0d + RETRIES %0d + ABANDONED %0d + OUTSTANDING %0d != REQUESTS %0d",
                          c, compl_n, v[7], v[8], v[11], requests_n));
        else lat_cov::hit("invariant_class_sum");
      end
    end
    for (bit [11:0] a = RegUntracked; a <= RegTimestampHi; a += 4) read_any(a);
    read_any(RegStatus);
    read_any(RegIrqStatus);
    read_any(RegError);
    read_any(RegEvtStatus);
  endtask

  task check_hist();
    for (int i = 0; i < Classes * Bins; i++) read_any(RegHist + 12'(4 * i));
  endtask

  task checkpoint(bit hist = 1'b0);
    quiesce();
    check_stats();
    if (hist) check_hist();
    model.check_timeouts_due();
    model.check_invariants();
    if (model.expected.size() != 0 && (model.stream_en || model.level_known == 0))
      error($sformatf("%0d expected records never seen", model.expected.size()));
    checkpoints++;
  endtask

  // SLOT READ
  task slot_read(int index);
    bit [31:0] status;
    bit [31:0] w[5];
    int polls;
    write(RegSlotIndex, 32'(index));
    command(CmdSlotRead);
    polls = 0;
    do begin
      read(RegSlotStatus, status);
      polls++;
    end while (status[0] && polls < TbSlots);
    read(RegSlotInfo, w[0]);
    read(RegSlotStart, w[1]);
    read(RegSlotAge, w[2]);
    read(RegSlotAddrLo, w[3]);
    read(RegSlotAddrHi, w[4]);
    if (status[1:0] == 2'b10) model.check_slot_read(w[0], w[1], w[2], w[3], w[4]);
  endtask

  // SCRIPTED PORT CYCLES
  function lat_cycle_t idle_cycle();
    lat_cycle_t c;
    c.req.valid = 1'b0;
    c.req.ready = 1'b1;
    c.req.id = '0;
    c.req.opcode = '0;
    c.req.addr = '0;
    for (int ch = 0; ch < 2; ch++) begin
      c.rsp[ch].valid = 1'b0;
      c.rsp[ch].ready = 1'b1;
      c.rsp[ch].id = '0;
      c.rsp[ch].kind = '0;
    end
    return c;
  endfunction

  function void set_req(ref lat_cycle_t c, input int id, int opcode = 0, bit [63:0] addr = '0);
    c.req.valid = 1'b1;
    c.req.id = 12'(id);
    c.req.opcode = 7'(opcode);
    c.req.addr = (addr == 0) ? {$urandom(), $urandom()} & ((64'd1 << TbAddrW) - 1) : addr;
  endfunction

  function void set_rsp(ref lat_cycle_t c, input int ch, int id, bit [1:0] kind);
    c.rsp[ch].valid = 1'b1;
    c.rsp[ch].id = 12'(id);
    c.rsp[ch].kind = kind;
  endfunction

  function void push(lat_cycle_t c);
    port.script.push_back(c);
  endfunction

  task push_idle(int n);
    for (int i = 0; i < n; i++) push(idle_cycle());
  endtask

  task run_script();
    while (port.script.size() != 0) cycles(1);
    cycles(1);
  endtask

  // RANDOM ACTIONS UNDER TRAFFIC
  task random_read();
    int pick;
    pick = $urandom_range(9);
    case (pick)
      0: read_any(RegStatus);
      1: read_any(RegIrqStatus);
      2: read_any(RegTimestampLo);
      3: read_any(RegHist + 12'(4 * $urandom_range(Classes * Bins - 1)));
      4: read_any(stats_addr($urandom_range(Classes), StOutstanding));
      5: read_any(stats_addr($urandom_range(Classes), StOutHwm));
      default: read_any(stats_addr($urandom_range(Classes), 12'(4 * $urandom_range(12))));
    endcase
  endtask

  task finish();
    model.check_invariants();
    lat_cov::report();
    foreach (require[i])
      if (lat_cov::count(require[i]) == 0) error($sformatf("cover point %s never hit", require[i]));
    $display("APB: %0d transfers; port: %0d requests, %0d responses; records: %0d seen, %0d timeouts; trigger fires checked: %0d; checkpoints %0d; largest slot read time %0d",
             env.apb.transfers, port.requests, port.responses, model.records_seen,
             model.timeout_records, model.fires_checked, checkpoints, model.slot_bound_max);
    if (lat_log::errors == 0) $display("TEST PASSED");
    else begin
      $display("%0d errors", lat_log::errors);
      $display("TEST FAILED");
    end
    $finish;
  endtask
endclass
