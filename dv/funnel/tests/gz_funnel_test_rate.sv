// Rate tests: one entry a cycle with every input busy, round-robin fairness and fetches at full write rate.
class fun_test_rate extends fun_test;
  function new(string name, virtual gz_funnel_if vif, int inputs, int entries);
    super.new(name, vif, inputs, entries);
  endfunction

  // Worst number of grants between two grants of one busy input, from the
  // model's log of every grant.
  function int log_fairness(bit [15:0] busy);
    int since[MaxInputs];
    int worst;
    for (int n = 0; n < MaxInputs; n++) since[n] = -1;
    worst = 0;
    foreach (model.grant_log[i]) begin
      int r;
      r = model.grant_log[i];
      if (r < 0) continue;
      for (int n = 0; n <= inputs; n++) if (since[n] >= 0) since[n]++;
      if (r < inputs) begin
        if (busy[r] && since[r] > worst) worst = since[r];
        since[r] = 0;
      end
    end
    for (int n = 0; n < inputs; n++) if (busy[n] && since[n] + 1 > worst) worst = since[n] + 1;
    return worst;
  endfunction

  // EVERY INPUT BUSY
  // One entry written every cycle for 10,000 cycles, and every input granted
  // at least once in every Inputs + 1 grants, with and without a busy queue.
  task all_busy();
    require = '{"grant_start", "stop_disarm", "wrap"};
    for (int round = 0; round < 2; round++) begin
      bit [31:0] first;
      bit [31:0] last;
      longint first_edge;
      longint edges;
      int worst_log;
      int worst_read;
      setup = default_setup();
      if (round == 1) begin
        for (int c = 0; c < Channels; c++) setup.chan_in[c] = '0;
        setup.chan_in[0] = {1'b1, all};
        require.push_back("grant_queue");
      end
      sources_mode(SrcAlways);
      capture_start();
      if (round == 1) begin
        triggers_on(1'b1, 0, 2);
        env.halt.enable = 1'b1;
        env.halt.gap_min = 1;
        env.halt.gap_max = 2;
        env.halt.width_max = 1;
      end
      cycles(100);
      read(RegEntryCountLo, first);
      first_edge = apb.last_edge;
      model.grant_log.delete();
      model.log_grants = 1'b1;
      cycles(10000);
      read(RegEntryCountLo, last);
      model.log_grants = 1'b0;
      edges = apb.last_edge - first_edge;
      note($sformatf("round %0d: %0d entries written in %0d edges", round, last - first, edges));
      if (last - first != 32'(edges))
        error($sformatf("%0d entries written in %0d edges, one an edge expected", last - first, edges));
      if (edges < 10000) error("window shorter than 10,000 cycles");
      worst_log = log_fairness(all);
      triggers_on(1'b0);
      env.halt.enable = 1'b0;
      disarm();
      capture_end(StopDisarm);
      worst_read = audit.fairness(all);
      note($sformatf("round %0d: worst gap between grants of one input %0d over %0d grants (model log), %0d over the %0d entries read; limit %0d",
                     round, worst_log, model.grant_log.size(), worst_read, audit.got.size(), inputs + 1));
      if (worst_log > inputs + 1 || worst_read > inputs + 1)
        error($sformatf("an input waited more than %0d grants", inputs + 1));
    end
  endtask

  // FETCHES AT FULL WRITE RATE
  // Back-to-back fetches while an entry is written every cycle: each has 3
  // wait states, or 4 when its bank is written at the bank read edge.
  task fetch_rate();
    int waits_count[8];
    int worst;
    bit [31:0] first;
    bit [31:0] last;
    longint first_edge;
    require = '{"fetch_bank_wait", "wrap"};
    for (int i = 0; i < 8; i++) waits_count[i] = 0;
    worst = 0;
    for (int round = 0; round < 3; round++) begin
      setup = default_setup();
      setup.fifo = round == 2;
      sources_mode(SrcAlways);
      capture_start();
      cycles(round == 1 ? entries + 50 : 40);
      read(RegEntryCountLo, first);
      first_edge = apb.last_edge;
      for (int i = 0; i < 600; i++) begin
        bit [31:0] word;
        bit slverr;
        if (!setup.fifo && i % 50 == 0) write(RegBufRdptr, $urandom_range(entries - 1) & 32'(model.wrptr - 1));
        // random gaps vary the bank of the write at the bank read edge
        if ($urandom_range(1)) cycles($urandom_range(2, 1));
        apb.transfer(1'b0, RegBufData0, '0, 4'h0, word, slverr);
        if (slverr) continue;
        waits_count[apb.last_waits > 7 ? 7 : apb.last_waits]++;
        if (apb.last_waits > worst) worst = apb.last_waits;
      end
      read(RegEntryCountLo, last);
      note($sformatf("round %0d: %0d entries written in %0d edges during the fetches", round,
                     last - first, apb.last_edge - first_edge));
      if (!setup.fifo && last - first != 32'(apb.last_edge - first_edge))
        error("the buffer missed a write while fetches ran");
      disarm();
      wait_state(StStopped);
      audit.forget();
    end
    note($sformatf("fetch wait states: 3 in %0d fetches, 4 in %0d, other %0d; worst %0d", waits_count[3],
                   waits_count[4], waits_count[0] + waits_count[1] + waits_count[2] + waits_count[5] +
                   waits_count[6] + waits_count[7], worst));
    if (worst > 4 || waits_count[3] + waits_count[4] == 0) error("fetch wait states outside 3 to 4");
  endtask

  virtual task body();
    case (name)
      "top_all_busy": all_busy();
      "top_fetch_rate": fetch_rate();
      default: error("no such rate test");
    endcase
  endtask
endclass
