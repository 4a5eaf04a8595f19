// Unit testbench for the table sweep engine.
module tb_sweep;
  import gz_pkg::*;

  localparam longint Watchdog = 400000;
  localparam int StateSlots = 1 << IdW;
  localparam int TransSlots = TransEntries + TransStash;
  localparam int DirSlots = DirEntries + DirStash;
  localparam int ChunkSlots = 1 << ChunkW;

  // DUT
  logic clk_i;
  logic rst_ni;
  logic start;
  tbl_sel_e sel;
  logic cancel;
  logic state_req;
  logic [IdW-1:0] state_index;
  logic state_ack;
  state_entry_t state_data;
  logic trans_req;
  logic [TransIdxW-1:0] trans_index;
  logic trans_ack;
  trans_entry_t trans_data;
  logic dir_req;
  logic [DirIdxW-1:0] dir_index;
  logic dir_ack;
  dir_entry_t dir_data;
  logic chunk_req;
  logic [ChunkW-1:0] chunk_index;
  logic chunk_ack;
  chunk_entry_t chunk_data;
  logic rec_valid;
  logic rec_ready;
  logic [RecW-1:0] rec;
  logic busy;
  logic done_pulse;
  logic cancelled;
  logic [31:0] records;

  // register-file reads, at index 0
  logic [3:0] regs_req;  // chunk, directory, transition, state
  logic [3:0] regs_ack;

  gz_sweep u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .start_i           (start),
      .sel_i             (sel),
      .cancel_i          (cancel),
      .regs_state_req_i  (regs_req[0]),
      .regs_state_index_i('0),
      .regs_state_ack_o  (regs_ack[0]),
      .regs_trans_req_i  (regs_req[1]),
      .regs_trans_index_i('0),
      .regs_trans_ack_o  (regs_ack[1]),
      .regs_dir_req_i    (regs_req[2]),
      .regs_dir_index_i  ('0),
      .regs_dir_ack_o    (regs_ack[2]),
      .regs_chunk_req_i  (regs_req[3]),
      .regs_chunk_index_i('0),
      .regs_chunk_ack_o  (regs_ack[3]),
      .state_req_o       (state_req),
      .state_index_o     (state_index),
      .state_ack_i       (state_ack),
      .state_data_i      (state_data),
      .trans_req_o       (trans_req),
      .trans_index_o     (trans_index),
      .trans_ack_i       (trans_ack),
      .trans_data_i      (trans_data),
      .dir_req_o         (dir_req),
      .dir_index_o       (dir_index),
      .dir_ack_i         (dir_ack),
      .dir_data_i        (dir_data),
      .chunk_req_o       (chunk_req),
      .chunk_index_o     (chunk_index),
      .chunk_ack_i       (chunk_ack),
      .chunk_data_i      (chunk_data),
      .rec_valid_o       (rec_valid),
      .rec_ready_i       (rec_ready),
      .rec_o             (rec),
      .busy_o            (busy),
      .done_pulse_o      (done_pulse),
      .cancelled_o       (cancelled),
      .records_o         (records)
  );

  // CLOCK AND CYCLE COUNT
  longint cycle;

  initial begin
    clk_i = 1'b0;
    forever #5 clk_i = ~clk_i;
  end

  initial cycle = 0;
  always @(posedge clk_i) cycle <= cycle + 1;

  always @(posedge clk_i) begin
    if (cycle > Watchdog) begin
      $display("TEST FAILED: cycle watchdog at %0d", cycle);
      $finish;
    end
  end

  // TABLE CONTENTS
  state_entry_t state_mem[StateSlots];
  trans_entry_t trans_mem[TransSlots];
  dir_entry_t   dir_mem  [  DirSlots];
  chunk_entry_t chunk_mem[ChunkSlots];

  function automatic logic [CountW-1:0] random_count();
    return {$urandom(), $urandom()};
  endfunction

  function automatic bit pick_valid(int percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  task automatic fill_tables(int percent);
    foreach (state_mem[i]) begin
      state_mem[i].valid = pick_valid(percent);
      state_mem[i].vec   = {$urandom(), $urandom()};
      state_mem[i].count = random_count();
    end
    foreach (trans_mem[i]) begin
      trans_mem[i].valid = pick_valid(percent);
      trans_mem[i].forbidden = 1'($urandom());
      trans_mem[i].required = 1'($urandom());
      trans_mem[i].from_id = IdW'($urandom());
      trans_mem[i].to_id = IdW'($urandom());
      trans_mem[i].count = random_count();
    end
    foreach (dir_mem[i]) begin
      dir_mem[i].valid = pick_valid(percent);
      dir_mem[i].signature = {$urandom(), $urandom()};
      dir_mem[i].head = ChunkW'($urandom());
      dir_mem[i].length_m1 = 8'($urandom_range(23, 0));
      dir_mem[i].runaway = 1'($urandom());
      dir_mem[i].count = random_count();
    end
    foreach (chunk_mem[i]) begin
      chunk_mem[i].tokens = {$urandom(), $urandom()};
      chunk_mem[i].next   = ChunkW'($urandom());
    end
  endtask

  // READ PORTS
  // Each port acknowledges a held request after one to three cycles, with the
  // data of the requested index in the acknowledge cycle. A port whose bit is
  // set in hold_ack gives no acknowledge.
  logic [3:0] hold_ack;  // chunk, directory, transition, state
  logic [3:0] port_req;
  logic [3:0] port_ack;
  int state_wait;
  int trans_wait;
  int dir_wait;
  int chunk_wait;

  function automatic int next_wait();
    return $urandom_range(2, 0);
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_ack <= 1'b0;
      trans_ack <= 1'b0;
      dir_ack <= 1'b0;
      chunk_ack <= 1'b0;
      state_wait <= 0;
      trans_wait <= 0;
      dir_wait <= 0;
      chunk_wait <= 0;
    end else begin
      state_ack <= state_req && !state_ack && (state_wait == 0) && !hold_ack[0];
      state_wait <= (state_req && !state_ack) ? ((state_wait == 0) ? next_wait() : state_wait - 1)
                                              : next_wait();
      trans_ack <= trans_req && !trans_ack && (trans_wait == 0) && !hold_ack[1];
      trans_wait <= (trans_req && !trans_ack) ? ((trans_wait == 0) ? next_wait() : trans_wait - 1)
                                              : next_wait();
      dir_ack <= dir_req && !dir_ack && (dir_wait == 0) && !hold_ack[2];
      dir_wait <= (dir_req && !dir_ack) ? ((dir_wait == 0) ? next_wait() : dir_wait - 1)
                                        : next_wait();
      chunk_ack <= chunk_req && !chunk_ack && (chunk_wait == 0) && !hold_ack[3];
      chunk_wait <= (chunk_req && !chunk_ack) ? ((chunk_wait == 0) ? next_wait() : chunk_wait - 1)
                                              : next_wait();
    end
  end

  assign port_req = {chunk_req, dir_req, trans_req, state_req};
  assign port_ack = {chunk_ack, dir_ack, trans_ack, state_ack};

  always_comb begin
    state_data = state_ack ? state_mem[state_index] : 'x;
    trans_data = trans_ack ? trans_mem[trans_index] : 'x;
    dir_data   = dir_ack ? dir_mem[dir_index] : 'x;
    chunk_data = chunk_ack ? chunk_mem[chunk_index] : 'x;
  end

  // EXPECTED RECORDS
  logic [RecW-1:0] expected[$];

  function automatic void expect_sweep(tbl_sel_e table_sel);
    expected.delete();
    case (table_sel)
      TBL_STATE: begin
        for (int i = 0; i < StateSlots; i++) begin
          if (i >= int'(StashIdBase) + DictStash && i != int'(OverflowId)) continue;
          if (state_mem[i].valid) begin
            expected.push_back({REC_STATE, IdW'(i), state_mem[i].count, 1'b0, state_mem[i].vec});
          end
        end
      end
      TBL_TRANS: begin
        for (int i = 0; i < TransSlots; i++) begin
          if (trans_mem[i].valid) begin
            expected.push_back({
                               REC_TRANS,
                               TransIdxW'(i),
                               trans_mem[i].from_id,
                               trans_mem[i].to_id,
                               trans_mem[i].forbidden,
                               trans_mem[i].required,
                               39'd0,
                               trans_mem[i].count
                               });
          end
        end
      end
      default: begin
        for (int i = 0; i < DirSlots; i++) begin
          logic [ChunkW-1:0] chunk;
          if (!dir_mem[i].valid) continue;
          expected.push_back({
                             REC_DIR,
                             DirIdxW'(i),
                             dir_mem[i].signature,
                             dir_mem[i].head,
                             dir_mem[i].length_m1,
                             dir_mem[i].runaway,
                             dir_mem[i].count
                             });
          chunk = dir_mem[i].head;
          for (int c = 0; c <= int'(dir_mem[i].length_m1[7:2]); c++) begin
            expected.push_back(
                {
                REC_CHUNK, DirIdxW'(i), chunk, chunk_mem[chunk].next, 26'd0, chunk_mem[chunk].tokens
                });
            chunk = chunk_mem[chunk].next;
          end
        end
      end
    endcase
  endfunction

  // CHECK STATE
  int errors;
  int seen;
  int after_cancel;
  bit cancel_seen;
  int dones;
  int sweeps;
  int cancels;
  int ready_percent;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $display("ERROR at cycle %0d: %s", cycle, msg);
  endfunction

  // RECORD MONITOR
  // A record taken in the cancel cycle or later counts against the one
  // record that may still be in flight.
  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (rec_valid && rec_ready) begin
        if (seen >= expected.size()) begin
          fail($sformatf("record %0d beyond the %0d expected: %h", seen, expected.size(), rec));
        end else if (rec !== expected[seen]) begin
          fail($sformatf("record %0d is %h, expected %h", seen, rec, expected[seen]));
        end
        seen <= seen + 1;
        if (cancel_seen && !cancel) begin
          after_cancel <= after_cancel + 1;
          if (after_cancel >= 1) begin
            fail($sformatf("record %0d taken after the record in flight at cancel", seen));
          end
        end
      end
      if (cancel && busy) cancel_seen <= 1'b1;
      if (done_pulse) dones <= dones + 1;
      rec_ready <= pick_valid(ready_percent);
    end
  end

  // SEQUENCES
  task automatic run_sweep(tbl_sel_e table_sel, int cancel_after);
    int start_dones;
    bit cancel_sent;
    expect_sweep(table_sel);
    @(posedge clk_i);
    seen <= 0;
    after_cancel <= 0;
    cancel_seen <= 1'b0;
    start_dones = dones;
    start <= 1'b1;
    sel   <= table_sel;
    @(posedge clk_i);
    start <= 1'b0;
    cancel_sent = 0;
    while (!done_pulse) begin
      @(posedge clk_i);
      cancel <= 1'b0;
      if (!cancel_sent && cancel_after >= 0 && seen >= cancel_after && busy && pick_valid(30)) begin
        cancel <= 1'b1;
        cancel_sent = 1;
        cancels++;
      end
    end
    @(posedge clk_i);
    cancel <= 1'b0;
    sweeps++;

    if (dones != start_dones + 1) fail($sformatf("%0d done pulses", dones - start_dones));
    if (records !== 32'(seen)) fail($sformatf("records_o %0d, %0d taken", records, seen));
    if (busy) fail("busy after done");
    if (cancel_seen) begin
      if (!cancelled) fail("cancelled_o low after a cancel");
    end else begin
      if (cancelled) fail("cancelled_o high without a cancel");
      if (seen != expected.size()) begin
        fail($sformatf("sweep ended after %0d of %0d records", seen, expected.size()));
      end
    end
    repeat ($urandom_range(3, 0)) @(posedge clk_i);
  endtask

  task automatic test_full();
    for (int round = 0; round < 2; round++) begin
      fill_tables(round == 0 ? 20 : 70);
      run_sweep(TBL_STATE, -1);
      run_sweep(TBL_TRANS, -1);
      run_sweep(TBL_DIR, -1);
    end
  endtask

  // CANCEL IN EACH STATE
  // After a cancel, busy is low from the first edge after the edge that
  // samples it. When the sweep then waits for the acknowledge of its own read,
  // or for the take of the record it offers, the bound counts from the edge
  // that samples that acknowledge or take instead. The only record taken at or
  // after the cancel edge is the one offered in the cancel cycle.
  localparam longint EndEdges = 1;
  localparam int HoldCycles = 20;
  localparam int SetupLimit = 20000;

  typedef enum {
    WaitNone,  // the cancel edge starts the bound
    WaitAck,   // the acknowledge of the outstanding read starts it
    WaitTake   // the take of the record in flight starts it
  } cancel_wait_e;

  function automatic logic [3:0] port_bit(tbl_sel_e table_sel);
    return 4'b0001 << table_sel;
  endfunction

  rec_type_e rec_kind;
  assign rec_kind = rec_type_e'(rec[RecW-1-:4]);

  // The directed cases drive at the falling edge; cycle then counts the
  // rising edges so far.
  task automatic start_sweep(tbl_sel_e table_sel);
    expect_sweep(table_sel);
    @(negedge clk_i);
    seen = 0;
    after_cancel = 0;
    cancel_seen = 1'b0;
    start = 1'b1;
    sel = table_sel;
    @(negedge clk_i);
    start = 1'b0;
  endtask

  task automatic wait_port(string state_name, int port);
    int waited = 0;
    while (!port_req[port] && waited < SetupLimit) begin
      @(negedge clk_i);
      waited++;
    end
    if (!port_req[port]) fail($sformatf("%s: port %0d never requested", state_name, port));
  endtask

  task automatic wait_offer(string state_name, rec_type_e kind);
    int waited = 0;
    while (!(rec_valid && rec_kind == kind) && waited < SetupLimit) begin
      @(negedge clk_i);
      waited++;
    end
    if (!rec_valid) fail($sformatf("%s: no %s record offered", state_name, kind.name()));
  endtask

  // Releases the ports and the writer, then the register-file reads, and
  // checks that the ended sweep requests no port.
  task automatic end_case(string state_name);
    int waited = 0;
    hold_ack = '0;
    ready_percent = 100;
    while ((busy || (regs_req & ~regs_ack) != '0) && waited < SetupLimit) begin
      @(negedge clk_i);
      regs_req = regs_req & ~regs_ack;
      waited++;
    end
    if (busy) fail($sformatf("%s: busy after the case", state_name));
    regs_req = '0;
    repeat (4) begin
      @(negedge clk_i);
      if (port_req != '0) fail($sformatf("%s: port request after the sweep", state_name));
    end
    ready_percent = 70;
  endtask

  // Presents a cancel for one cycle with the held ports and the writer kept
  // as they are for HoldCycles, then releases them, and checks the end of
  // the sweep.
  task automatic cancel_and_check(string state_name, cancel_wait_e wait_for,
                                  bit cancel_counts = 1'b1);
    bit in_flight;
    bit taken;
    logic [RecW-1:0] offered;
    longint cancel_cycle;
    longint bound_cycle;
    int waited;
    int done_pulses;
    bit late;

    if (!busy) fail($sformatf("%s: sweep not busy at the cancel", state_name));
    in_flight = rec_valid;
    offered = rec;
    taken = 1'b0;
    cancel_cycle = cycle;
    bound_cycle = (wait_for == WaitNone) ? cycle + 1 + EndEdges : -1;
    waited = 0;
    done_pulses = 0;
    late = 1'b0;
    cancel = 1'b1;

    while (busy && waited < SetupLimit) begin
      if (rec_valid && rec_ready) begin
        if (!in_flight || taken || rec !== offered) begin
          fail($sformatf("%s: record %h taken after the cancel", state_name, rec));
        end
        taken = 1'b1;
      end
      if (done_pulse) done_pulses++;
      if (bound_cycle < 0 && ((wait_for == WaitAck && port_ack != '0) ||
                              (wait_for == WaitTake && rec_valid && rec_ready))) begin
        bound_cycle = cycle + 1 + EndEdges;
      end

      @(negedge clk_i);
      cancel = 1'b0;
      waited++;
      if (waited == HoldCycles) begin
        hold_ack = '0;
        ready_percent = 100;
      end
      if (busy && bound_cycle >= 0 && cycle >= bound_cycle) begin
        fail($sformatf("%s: busy at cycle %0d, bound cycle %0d", state_name, cycle, bound_cycle));
        late = 1'b1;
        break;
      end
    end

    if (!late) begin
      if (busy) fail($sformatf("%s: busy %0d cycles after the cancel", state_name, waited));
      if (done_pulses != 1) fail($sformatf("%s: %0d done pulses", state_name, done_pulses));
      if (in_flight && !taken) fail($sformatf("%s: record in flight not taken", state_name));
      if (cancel_counts && !cancelled) fail($sformatf("%s: cancelled_o low", state_name));
      $display("%s: cancel at cycle %0d, busy low at cycle %0d, %0d record in flight", state_name,
               cancel_cycle, cycle, in_flight);
    end
    cancels++;
    end_case(state_name);
  endtask

  task automatic stays_idle(string state_name, int cycles);
    repeat (cycles) begin
      @(negedge clk_i);
      cancel = 1'b0;
      start  = 1'b0;
      if (busy || done_pulse || rec_valid || port_req != '0) begin
        fail($sformatf("%s: engine left SwIdle", state_name));
        return;
      end
    end
    $display("%s: engine stayed in SwIdle", state_name);
  endtask

  task automatic cancel_idle();
    string name = "SwIdle, cancel without a sweep";
    @(negedge clk_i);
    cancel = 1'b1;
    stays_idle(name, 4);
    run_sweep(TBL_STATE, -1);
  endtask

  task automatic cancel_read_outstanding(tbl_sel_e table_sel);
    string name = $sformatf("SwRead, %s read outstanding", table_sel.name());
    case (table_sel)
      TBL_STATE: state_mem[0].valid = 1'b1;
      TBL_TRANS: trans_mem[0].valid = 1'b1;
      default:   dir_mem[0].valid = 1'b1;
    endcase
    hold_ack = port_bit(table_sel);
    start_sweep(table_sel);
    wait_port(name, int'(table_sel));
    repeat (3) @(negedge clk_i);
    cancel_and_check(name, WaitAck);
  endtask

  task automatic cancel_read_port_busy(tbl_sel_e table_sel);
    string name = $sformatf("SwRead, %s port held by the register file", table_sel.name());
    hold_ack = port_bit(table_sel);
    @(negedge clk_i);
    regs_req = port_bit(table_sel);
    start_sweep(table_sel);
    repeat (3) @(negedge clk_i);
    cancel_and_check(name, WaitNone);
  endtask

  task automatic cancel_emit(tbl_sel_e table_sel);
    string name = $sformatf("SwEmit, %s record waiting for the writer", table_sel.name());
    ready_percent = 0;
    start_sweep(table_sel);
    wait_offer(name,
               table_sel == TBL_STATE ? REC_STATE : table_sel == TBL_TRANS ? REC_TRANS : REC_DIR);
    repeat (3) @(negedge clk_i);
    cancel_and_check(name, WaitTake);
  endtask

  task automatic cancel_chunk_outstanding();
    string name = "SwChunk, chunk read outstanding";
    hold_ack = port_bit(TBL_CHUNK);
    ready_percent = 100;
    start_sweep(TBL_DIR);
    wait_port(name, int'(TBL_CHUNK));
    repeat (3) @(negedge clk_i);
    cancel_and_check(name, WaitAck);
  endtask

  task automatic cancel_chunk_port_busy();
    string name = "SwChunk, chunk port held by the register file";
    int waited = 0;
    hold_ack = port_bit(TBL_CHUNK);
    ready_percent = 100;
    @(negedge clk_i);
    regs_req = port_bit(TBL_CHUNK);
    start_sweep(TBL_DIR);
    while (!(rec_valid && rec_ready && rec_kind == REC_DIR) && waited < SetupLimit) begin
      @(negedge clk_i);
      waited++;
    end
    @(negedge clk_i);
    cancel_and_check(name, WaitNone);
  endtask

  // One take lets the directory record go, and the chunk record behind it waits.
  task automatic cancel_emit_chunk();
    string name = "SwEmit, chunk record waiting for the writer";
    ready_percent = 0;
    start_sweep(TBL_DIR);
    wait_offer(name, REC_DIR);
    ready_percent = 100;
    @(negedge clk_i);
    ready_percent = 0;
    wait_offer(name, REC_CHUNK);
    repeat (3) @(negedge clk_i);
    cancel_and_check(name, WaitTake);
  endtask

  // The sweep has written every record, so cancelled_o is not checked.
  task automatic cancel_done();
    string name = "SwDone, cancel in the done cycle";
    int waited = 0;
    ready_percent = 100;
    start_sweep(TBL_STATE);
    while (!done_pulse && waited < SetupLimit) begin
      @(negedge clk_i);
      waited++;
    end
    cancel_and_check(name, WaitNone, 1'b0);
  endtask

  task automatic start_chunk_table();
    string name = "SwIdle, start of table 3";
    @(negedge clk_i);
    start = 1'b1;
    sel   = TBL_CHUNK;
    stays_idle(name, HoldCycles);
  endtask

  task automatic cancel_states();
    tbl_sel_e tables[3] = '{TBL_STATE, TBL_TRANS, TBL_DIR};
    cancel_idle();
    foreach (tables[i]) begin
      cancel_read_outstanding(tables[i]);
      cancel_read_port_busy(tables[i]);
      cancel_emit(tables[i]);
    end
    cancel_chunk_outstanding();
    cancel_chunk_port_busy();
    cancel_emit_chunk();
    cancel_done();
    start_chunk_table();
  endtask


  // Dense tables, so that the next entry after a cancel is usually valid.
  task automatic test_cancel();
    fill_tables(80);
    cancel_states();
    for (int round = 0; round < 40; round++) begin
      tbl_sel_e table_sel;
      table_sel = tbl_sel_e'($urandom_range(2, 0));
      run_sweep(table_sel, $urandom_range(12, 0));
    end
  endtask

  // MAIN
  string test_name;
  int seed;

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "full";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    dones = 0;
    sweeps = 0;
    cancels = 0;
    ready_percent = 70;
    start = 1'b0;
    sel = TBL_STATE;
    cancel = 1'b0;
    rec_ready = 1'b0;
    hold_ack = '0;
    regs_req = '0;

    rst_ni = 1'b0;
    repeat (3) @(posedge clk_i);
    rst_ni <= 1'b1;
    repeat (2) @(posedge clk_i);

    case (test_name)
      "full":   test_full();
      "cancel": test_cancel();
      default:  fail($sformatf("unknown test %s", test_name));
    endcase

    $display("%s: %0d sweeps, %0d cancels, %0d cycles, %0d errors", test_name, sweeps, cancels,
             cycle, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
