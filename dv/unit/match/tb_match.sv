// Class-based unit testbench for the transaction matcher below the compressor.
module tb_match;
  import gz_pkg::*;
  import tb_match_pkg::*;

`ifdef GZ_TB_SIGBITS
  localparam int unsigned SigBits = `GZ_TB_SIGBITS;
`else
  localparam int unsigned SigBits = SigW;
`endif
  localparam int unsigned ReadLimit = 8;  // cycles from request to ack

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int cycle = -1;  // cycle index, edges since the end of reset
  int watchdog = 200000;
  int errors = 0;
  string test_name;

  always #5 clk = !clk;

  // DUT
  logic                       tok_valid;
  logic         [   TokW-1:0] tok;
  logic                       tok_first;
  txn_close_t                 close;
  logic                       abandon;
  txn_src_t                   src;
  txn_evt_t                   evt;
  logic                       evt_ready;
  logic                       dir_rd_req;
  logic         [DirIdxW-1:0] dir_rd_index;
  logic                       dir_rd_ack;
  dir_entry_t                 dir_rd_data;
  logic                       chunk_rd_req;
  logic         [ ChunkW-1:0] chunk_rd_index;
  logic                       chunk_rd_ack;
  chunk_entry_t               chunk_rd_data;
  logic                       idle;
  match_stat_t                stat;
  logic                       clear;

  gz_match #(
      .SigBits(SigBits)
  ) u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .clear_i         (clear),
      .tok_valid_i     (tok_valid),
      .tok_i           (tok),
      .tok_first_i     (tok_first),
      .close_i         (close),
      .abandon_i       (abandon),
      .src_o           (src),
      .evt_o           (evt),
      .evt_ready_i     (evt_ready),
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

  schedule_c sched;
  model_c model;

  function automatic void fail(string text);
    $error("tb_match: cycle %0d: %s", cycle, text);
    errors++;
  endfunction

  // DRIVER AND MONITOR
  // Outputs are sampled before the edge, inputs for the next cycle are set
  // with nonblocking assignments after it.
  txn_c decide_at[int];  // close records by decision cycle (stage 11)
  txn_c src_due[int];  // expected stage 14 check by cycle
  bit src_new[int];
  int drop_seen[5];
  int late_evts;
  int sat_evts[$];
  logic [CountW-1:0] count_override[int];  // entries whose count was set by the test
  int src_indexes[$];
  int known_cycles[$];  // cycles of count increments
  int max_jobq;
  logic [31:0] prev_known;
  match_stat_t stat_prev;
  int evt_random;  // percent of cycles with evt_ready low

  bit drop_pending[int];  // 1 when the drop is a close's, 0 for a late insert

  always @(posedge clk) begin
    if (rst_n) begin
      // decision outcome of a close, three cycles after its record
      if (decide_at.exists(cycle)) begin
        if (stat.drop_pulse) begin
          // reason is read from the counters one cycle later
          drop_pending[cycle+1] = 1;
        end else begin
          src_due[cycle+3] = decide_at[cycle];
        end
        decide_at.delete(cycle);
      end else if (stat.drop_pulse) begin
        drop_pending[cycle+1] = 0;
      end
      if (drop_pending.exists(cycle)) begin
        int reason;
        reason = drop_reason(stat_prev, stat);
        if (reason == 0) fail("drop without a counter");
        drop_seen[reason]++;
        if (!drop_pending[cycle]) model.lates.push_back('{ok: 0, dir_index: -1, runaway: 0});
        drop_pending.delete(cycle);
      end

      // new-transaction source exactly at stage 14
      if (src_due.exists(cycle)) begin
        item_t it;
        it.txn = src_due[cycle];
        it.is_new = src.valid;
        it.dir_index = src.valid ? int'(src.dir_index) : -1;
        if (src.valid && (src.runaway != it.txn.runaway)) fail("source runaway flag differs");
        if (src.valid) src_indexes.push_back(int'(src.dir_index));
        model.items.push_back(it);
        src_due.delete(cycle);
      end else if (src.valid) begin
        fail("new-transaction source outside stage 14 of a close");
      end

      // late and saturation records
      if (evt.valid && evt_ready) begin
        if (evt.txn_sat) begin
          sat_evts.push_back(int'(evt.dir_index));
        end else if (evt.late) begin
          late_evts++;
          model.lates.push_back('{ok: 1, dir_index: int'(evt.dir_index), runaway: evt.runaway});
        end else begin
          fail("transaction event with no reason");
        end
      end

      if (stat.txn_known != prev_known) known_cycles.push_back(cycle);
      prev_known = stat.txn_known;
      if (int'(u_dut.u_engine.fifo_count) > max_jobq) max_jobq = int'(u_dut.u_engine.fifo_count);
      stat_prev <= stat;
    end

    // next cycle
    cycle++;
    if (cycle > watchdog) begin
      $display("tb_match: watchdog at cycle %0d", cycle);
      $display("TEST FAILED");
      $finish;
    end
    tok_valid <= 1'b0;
    tok_first <= 1'b0;
    tok <= '0;
    close <= '0;
    abandon <= 1'b0;
    if (sched != null) begin
      if (sched.abandons.exists(cycle)) begin
        abandon <= 1'b1;
        sched.abandons.delete(cycle);
      end
      if (sched.toks.exists(cycle)) begin
        tok_valid <= 1'b1;
        tok <= sched.toks[cycle].tok;
        tok_first <= sched.toks[cycle].first;
        sched.toks.delete(cycle);
      end
      if (sched.closes.exists(cycle)) begin
        close.valid <= 1'b1;
        close.signature <= sched.closes[cycle].signature;
        close.tokens <= 9'(sched.closes[cycle].txn.tokens.size());
        close.runaway <= sched.closes[cycle].txn.runaway;
        decide_at[cycle+3] = sched.closes[cycle].txn;
        sched.closes.delete(cycle);
      end
      evt_ready <= !sched.evt_hold.exists(cycle) && (($urandom_range(99, 0)) >= evt_random);
    end
  end

  function automatic int drop_reason(match_stat_t earlier, match_stat_t later);
    if (later.drop_jobq != earlier.drop_jobq) return 1;
    if (later.drop_ring != earlier.drop_ring) return 2;
    if (later.drop_dir != earlier.drop_dir) return 3;
    if (later.drop_pool != earlier.drop_pool) return 4;
    return 0;
  endfunction

  // TABLE READS
  task automatic dir_read(input int index, output dir_entry_t entry);
    int waited;
    dir_rd_req   <= 1'b1;
    dir_rd_index <= DirIdxW'(index);
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!dir_rd_ack);
    entry = dir_rd_data;
    dir_rd_req <= 1'b0;
    if (waited > ReadLimit) fail($sformatf("directory read took %0d cycles", waited));
    @(posedge clk);
  endtask

  task automatic chunk_read(input int index, output chunk_entry_t entry);
    int waited;
    chunk_rd_req   <= 1'b1;
    chunk_rd_index <= ChunkW'(index);
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!chunk_rd_ack);
    entry = chunk_rd_data;
    chunk_rd_req <= 1'b0;
    if (waited > ReadLimit) fail($sformatf("chunk read took %0d cycles", waited));
    @(posedge clk);
  endtask

  task automatic wait_idle();
    int quiet;
    quiet = 0;
    while (quiet < 32 || cycle < sched.last_cycle + 16) begin
      @(posedge clk);
      quiet = idle ? quiet + 1 : 0;
    end
  endtask

  // READBACK
  // Every directory index is read; valid entries must be exactly the model's,
  // with their chunk chains, and nothing else may be valid.
  task automatic readback();
    dir_entry_t e;
    chunk_entry_t c;
    int found;
    found = 0;
    for (int i = 0; i < int'(DirEntries + DirStash); i++) begin
      dir_read(i, e);
      if (!e.valid) begin
        if (model.content.exists(i)) fail($sformatf("entry %0d missing", i));
        continue;
      end
      found++;
      if (!model.content.exists(i)) begin
        fail($sformatf("entry %0d valid but not in the model", i));
        continue;
      end
      begin
        txn_c t;
        int   n;
        int   chunk;
        t = model.content[i];
        n = t.tokens.size();
        if (e.signature != t.signature(SigBits)) fail($sformatf("entry %0d signature", i));
        if (e.runaway != t.runaway) fail($sformatf("entry %0d runaway", i));
        if (int'(e.length_m1) != n - 1) fail($sformatf("entry %0d length", i));
        if (count_override.exists(i)) begin
          if (e.count != count_override[i]) fail($sformatf("entry %0d count %0d", i, e.count));
        end else if (e.count != CountW'(model.count[t.key()])) begin
          fail($sformatf("entry %0d count %0d, expected %0d", i, e.count, model.count[t.key()]));
        end
        chunk = int'(e.head);
        for (int k = 0; k < (n + 3) / 4; k++) begin
          chunk_read(chunk, c);
          for (int j = 0; j < 4; j++) begin
            logic [TokW-1:0] want;
            want = (4 * k + j < n) ? t.tokens[4*k+j] : '0;
            if (c.tokens[j] !== want) begin
              fail($sformatf(
                   "entry %0d token %0d is %h, expected %h", i, 4 * k + j, c.tokens[j], want));
            end
          end
          if (k == (n + 3) / 4 - 1) begin
            if (int'(c.next) != chunk) fail($sformatf("entry %0d last link", i));
          end else begin
            if (int'(c.next) == chunk) fail($sformatf("entry %0d chain ends early", i));
            chunk = int'(c.next);
          end
        end
      end
    end
    if (found != model.content.size()) begin
      fail($sformatf("%0d valid entries, model holds %0d", found, model.content.size()));
    end
  endtask

  task automatic final_checks(bit expect_no_drops);
    int drops;
    wait_idle();
    model.resolve();
    readback();
    drops = drop_seen[1] + drop_seen[2] + drop_seen[3] + drop_seen[4];
    $display("tb_match: %0d new, %0d known, %0d late, %0d late fails", model.stored_new,
             model.known, model.stored_late, model.late_fails);
    $display("tb_match: drops jobq %0d ring %0d dir %0d pool %0d", drop_seen[1], drop_seen[2],
             drop_seen[3], drop_seen[4]);
    if (stat.txn_new != 32'(model.stored_new)) fail("TXN_NEW differs");
    if (stat.txn_known != 32'(model.known)) fail("TXN_KNOWN differs");
    if (stat.txn_late != 32'(model.stored_late)) fail("TXN_LATE differs");
    if (stat.drop_jobq != 32'(drop_seen[1])) fail("DROP_JOBQ differs");
    if (stat.drop_ring != 32'(drop_seen[2])) fail("DROP_RING differs");
    if (stat.drop_dir != 32'(drop_seen[3])) fail("DROP_DIR differs");
    if (stat.drop_pool != 32'(drop_seen[4])) fail("DROP_POOL differs");
    if (int'(stat.used) != model.content.size()) fail("used entries differ");
    if (int'(stat.pool_free) != int'(PoolChunks) - model.chunks_used) fail("POOL_FREE differs");
    if (stat.txn_sat != (count_override.size() != 0)) fail("STATUS.txn_sat differs");
    if (sat_evts.size() != count_override.size()) fail("saturation records differ");
    if (expect_no_drops && drops != 0) fail("drops where none were expected");
    errors += model.errors;
  endtask

  // TESTS
  `include "tb_match_tests.svh"

  initial begin
    tok_valid = 1'b0;
    tok_first = 1'b0;
    tok = '0;
    close = '0;
    abandon = 1'b0;
    evt_ready = 1'b1;
    evt_random = 0;
    dir_rd_req = 1'b0;
    dir_rd_index = '0;
    chunk_rd_req = 1'b0;
    chunk_rd_index = '0;
    clear = 1'b0;
    model = new();
    sched = new(SigBits);
    if (!$value$plusargs("test=%s", test_name)) test_name = "repeat";
    void'($value$plusargs("watchdog=%d", watchdog));
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    run_test(test_name);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
