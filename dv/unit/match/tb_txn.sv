// Smoke test of the transaction half through gz_txn, from ID slots to stored entries.
module tb_txn;
  import gz_pkg::*;

  localparam int unsigned Rounds = 60;
  localparam int unsigned WatchdogCycles = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;
  int   errors = 0;

  always #5 clk = !clk;

  // DUT
  cfg_t cfg;
  logic arm;
  id_slot_t slot;
  txn_src_t src;
  txn_evt_t evt;
  logic dir_rd_req;
  logic [DirIdxW-1:0] dir_rd_index;
  logic dir_rd_ack;
  dir_entry_t dir_rd_data;
  logic chunk_rd_req;
  logic [ChunkW-1:0] chunk_rd_index;
  logic chunk_rd_ack;
  chunk_entry_t chunk_rd_data;
  logic idle;
  match_stat_t stat;

  gz_txn u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .cfg_i           (cfg),
      .arm_i           (arm),
      .clear_i         (1'b0),
      .slot_i          (slot),
      .src_o           (src),
      .evt_o           (evt),
      .evt_ready_i     (1'b1),
      .dir_rd_req_i    (dir_rd_req),
      .dir_rd_index_i  (dir_rd_index),
      .dir_rd_ack_o    (dir_rd_ack),
      .dir_rd_data_o   (dir_rd_data),
      .chunk_rd_req_i  (chunk_rd_req),
      .chunk_rd_index_i(chunk_rd_index),
      .chunk_rd_ack_o  (chunk_rd_ack),
      .chunk_rd_data_o (chunk_rd_data),
      .idle_o          (idle),
      .stat_o          (stat)
  );

  function automatic void fail(string text);
    $error("tb_txn: cycle %0d: %s", cycle, text);
    errors++;
  endfunction

  // PATTERNS
  // Each pattern is a run of distinct IDs, one sample each, so its tokens are
  // its state IDs in order. Pattern 3 repeats pattern 0 with the last ID changed.
  int patterns[4][$] = '{'{5, 6, 7}, '{9}, '{12, 13, 14, 15, 16, 17}, '{5, 6, 8}};
  int seen[4];
  int expect_src[int];  // cycle of the new-transaction source, by pattern
  int src_pattern[int];
  int src_index[4];

  // MONITOR
  // Inputs are driven one time unit after an edge, so every process sees
  // the cycle number of that edge.
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("tb_txn: watchdog");
      $display("TEST FAILED");
      $finish;
    end
    if (!rst_n) begin
      // outputs are not checked in reset
    end else if (src.valid) begin
      if (!src_pattern.exists(cycle)) begin
        fail("new-transaction source at an unexpected cycle");
      end else begin
        src_index[src_pattern[cycle]] = int'(src.dir_index);
        src_pattern.delete(cycle);
      end
    end else if (src_pattern.exists(cycle)) begin
      fail("missing new-transaction source");
      src_pattern.delete(cycle);
    end
    if (rst_n && evt.valid) fail("unexpected transaction event");
  end

  // SLOTS
  logic [IdW-1:0] prev_id;
  bit first;

  task automatic next_cycle();
    @(posedge clk);
    #1;
  endtask

  task automatic sample (int id, bit idle_match);
    slot.valid = 1'b1;
    slot.kind = SLOT_SAMPLE;
    slot.cls = first ? RUN_FIRST : ((IdW'(id) == prev_id) ? RUN_CONT : RUN_CHANGE);
    slot.idle_match = idle_match;
    slot.new_state = 1'b0;
    slot.dict_fail = 1'b0;
    slot.prev_id = prev_id;
    slot.id = IdW'(id);
    prev_id = IdW'(id);
    first = 0;
    next_cycle();
  endtask

  task automatic dir_read(int index, output dir_entry_t entry);
    dir_rd_req   <= 1'b1;
    dir_rd_index <= DirIdxW'(index);
    do @(posedge clk); while (!dir_rd_ack);
    entry = dir_rd_data;
    dir_rd_req <= 1'b0;
    @(posedge clk);
  endtask

  task automatic chunk_read(int index, output chunk_entry_t entry);
    chunk_rd_req   <= 1'b1;
    chunk_rd_index <= ChunkW'(index);
    do @(posedge clk); while (!chunk_rd_ack);
    entry = chunk_rd_data;
    chunk_rd_req <= 1'b0;
    @(posedge clk);
  endtask

  initial begin
    dir_entry_t   e;
    chunk_entry_t c;
    cfg = '0;
    cfg.idle_threshold = 10'd1000;
    cfg.max_depth = 4'd8;
    cfg.user_idle_en = 1'b1;
    arm = 1'b0;
    slot = '0;
    dir_rd_req = 1'b0;
    dir_rd_index = '0;
    chunk_rd_req = 1'b0;
    chunk_rd_index = '0;
    prev_id = '0;
    first = 1;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) next_cycle();
    arm = 1'b1;
    next_cycle();
    arm = 1'b0;

    // transactions between idle samples
    sample (0, 1);
    for (int r = 0; r < int'(Rounds); r++) begin
      int p;
      p = $urandom_range(3, 0);
      for (int i = 0; i < patterns[p].size(); i++) sample (patterns[p][i], 0);
      if (seen[p] == 0) src_pattern[cycle+9] = p;  // stage 5 to stage 14
      seen[p]++;
      sample (0, 1);
      repeat ($urandom_range(3, 0)) sample (0, 1);
    end

    // a transaction left open at the flush
    sample (30, 0);
    sample (31, 0);
    slot.kind = SLOT_FLUSH;
    next_cycle();
    slot = '0;
    repeat (40) next_cycle();
    while (!idle) next_cycle();

    // counters and stored entries
    begin
      int distinct;
      distinct = 0;
      foreach (seen[p]) if (seen[p] != 0) distinct++;
      if (stat.txn_new != 32'(distinct)) fail($sformatf("TXN_NEW %0d", stat.txn_new));
      if (stat.txn_known != 32'(Rounds - distinct))
        fail($sformatf("TXN_KNOWN %0d", stat.txn_known));
      if (stat.txn_abandoned != 32'd1) fail("TXN_ABANDON");
      foreach (seen[p]) begin
        if (seen[p] == 0) continue;
        dir_read(src_index[p], e);
        if (!e.valid || e.count != CountW'(seen[p]) || int'(e.length_m1) != patterns[p].size() - 1)
        begin
          fail($sformatf("entry of pattern %0d: valid %0b count %0d", p, e.valid, e.count));
        end
        for (int k = 0; k < (patterns[p].size() + 3) / 4; k++) begin
          chunk_read(int'(e.head) + k, c);
          for (int j = 0; j < 4; j++) begin
            logic [TokW-1:0] want;
            want = (4 * k + j < patterns[p].size()) ? TokW'(patterns[p][4*k+j]) : '0;
            if (c.tokens[j] != want) fail($sformatf("pattern %0d token %0d", p, 4 * k + j));
          end
        end
      end
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
