// Compressor unit testbench: directed and random id slot streams against a behavioural model.
module tb_comp;

  import gz_pkg::*;

`ifdef TB_COMP_SIG_BITS
  localparam int unsigned SigBits = `TB_COMP_SIG_BITS;
`else
  localparam int unsigned SigBits = SigW;
`endif
  localparam int unsigned LagBound = 16;  // token lag after the close record, cycles
  localparam int unsigned Watchdog = 4_000_000;
  localparam int unsigned MaxTokens = 256;
  localparam int unsigned RunMax = 16384;
  localparam int unsigned RepeatMax = 2047;
  localparam int OvfId = int'(OverflowId);

  // SIGNATURE REFERENCE
  function automatic logic [63:0] mix64(input logic [63:0] x);
    logic [63:0] z;
    z = x + 64'h9E3779B97F4A7C15;
    z = (z ^ (z >> 30)) * 64'hBF58476D1CE4E5B9;
    z = (z ^ (z >> 27)) * 64'h94D049BB133111EB;
    return z ^ (z >> 31);
  endfunction

  // CLOCK AND DUT
  logic               clk = 1'b0;
  logic               rst_n = 1'b0;
  cfg_t               cfg;
  logic               arm;
  logic               clear;
  id_slot_t           slot;
  logic               tok_valid;
  logic        [15:0] tok;
  logic               tok_first;
  txn_close_t         close_rec;
  logic               abandon;
  logic               idle;
  comp_stat_t         stat;
  int unsigned        cycle = 0;

  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  gz_comp #(
      .SigBits(SigBits)
  ) dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .cfg_i      (cfg),
      .arm_i      (arm),
      .clear_i    (clear),
      .slot_i     (slot),
      .tok_valid_o(tok_valid),
      .tok_o      (tok),
      .tok_first_o(tok_first),
      .close_o    (close_rec),
      .abandon_o  (abandon),
      .idle_o     (idle),
      .stat_o     (stat)
  );

  // MODEL
  typedef struct {
    int id;
    int len;
  } model_sym_t;

  typedef struct {
    bit block;
    model_sym_t sym;
    int depth;
    int repeats;
  } item_t;

  typedef struct {
    int unsigned     cycle;
    int              tokens;
    bit              runaway;
    logic [SigW-1:0] signature;
    int              txn;
  } exp_close_t;

  typedef struct {
    bit          abandon;
    logic [15:0] value;
    bit          first;
    int          txn;      // transaction number, last token marks its end
    bit          last;
  } stream_item_t;

  class Model;
    // configuration of the arm
    int           threshold;
    bit           learn_en;
    int           max_depth;
    // idle detector
    int           learned                          [$];
    int           frame;  // 0 wait, 1 idle, 2 open
    bit           run_valid;
    int           run_id;
    bit           run_match;
    bit           run_idle;
    int           run_total;
    int           run_piece;
    // open transaction
    bit           active;
    model_sym_t   syms                             [$];  // stored symbols
    model_sym_t   region                           [$];  // symbols since the region start
    item_t        items                            [$];
    bit           in_block;
    int           blk_item;
    int           blk_phase;
    // expectations
    exp_close_t   closes                           [$];
    stream_item_t stream                           [$];
    int           txn_count;
    int           empty_count;
    int           abandon_count;
    int           runaway_count;
    int           max_syms;
    int           runaway_total;
    int           empty_total;
    int           abandon_total;

    function new();
      learned = {};
      frame = 0;
      run_valid = 0;
      active = 0;
      txn_count = 0;
      empty_count = 0;
      abandon_count = 0;
      runaway_count = 0;
      max_syms = 0;
      runaway_total = 0;
      empty_total = 0;
      abandon_total = 0;
    endfunction

    function void set_arm(int c, bit l, int d);
      threshold = c;
      learn_en  = l;
      max_depth = d;
    endfunction

    function void clear_stats();
      learned = {};
      empty_count = 0;
      abandon_count = 0;
      runaway_count = 0;
    endfunction

    static function bit same(model_sym_t a, model_sym_t b);
      return a.id == b.id && a.len == b.len;
    endfunction

    static function int item_tokens(item_t it);
      if (it.block) return 1;
      return (it.sym.len > 1) ? 2 : 1;
    endfunction

    function int token_total();
      int n = 0;
      foreach (items[i]) n += item_tokens(items[i]);
      return n;
    endfunction

    // one symbol into the open transaction, by the Compressor rules
    function void compress(model_sym_t s);
      region.push_back(s);
      if (!in_block) begin
        int k = region.size() - 1;
        for (int d = 2; d <= max_depth; d++) begin
          bit hit;
          if (k + 1 < 2 * d) continue;
          hit = 1;
          for (int i = 0; i < d; i++) if (!same(region[k-i], region[k-d-i])) hit = 0;
          if (hit) begin
            item_t b;
            for (int i = 0; i < d - 1; i++) void'(items.pop_back());
            b.block   = 1;
            b.depth   = d;
            b.repeats = 1;
            items.push_back(b);
            in_block  = 1;
            blk_item  = items.size() - 1;
            blk_phase = 0;
            return;
          end
        end
        begin
          item_t l;
          l.block = 0;
          l.sym   = s;
          items.push_back(l);
        end
      end else begin
        int d = items[blk_item].depth;
        if (same(s, region[region.size()-1-d])) begin
          if (blk_phase + 1 < d) begin
            item_t l;
            l.block = 0;
            l.sym   = s;
            items.push_back(l);
            blk_phase++;
          end else begin
            for (int i = 0; i < d - 1; i++) void'(items.pop_back());
            items[blk_item].repeats++;
            blk_phase = 0;
            if (items[blk_item].repeats == RepeatMax) begin
              in_block = 0;
              region   = {};
            end
          end
        end else begin
          item_t l;
          l.block = 0;
          l.sym   = s;
          items.push_back(l);
          in_block = 0;
          region   = {s};
        end
      end
    endfunction

    function logic [SigW-1:0] signature();
      logic [SigBits-1:0] h = '0;
      int rot = 5 % SigBits;
      foreach (syms[i]) begin
        logic [63:0] f;
        logic [24:0] word;
        logic [SigBits-1:0] r;
        word = {14'(syms[i].len - 1), 11'(syms[i].id)};
        f = mix64(64'h4000 + 64'd25);
        for (int b = 0; b < 25; b++) if (word[b]) f ^= mix64(64'h4000 + 64'(b));
        for (int b = 0; b < SigBits; b++) r[(b+rot)%SigBits] = h[b];
        h = r + f[SigBits-1:0];
      end
      return SigW'(h);
    endfunction

    function void emit_tokens(bit abandoned);
      bit first = 1;
      int n = 0;
      int total = token_total();
      foreach (items[i]) begin
        stream_item_t t;
        t.abandon = 0;
        t.txn = txn_count;
        if (items[i].block) begin
          t.value = {2'b10, 3'(items[i].depth - 1), 11'(items[i].repeats)};
          t.first = first;
          n++;
          t.last = (n == total) && !abandoned;
          stream.push_back(t);
        end else begin
          t.value = {2'b00, 3'b000, 11'(items[i].sym.id)};
          t.first = first;
          n++;
          t.last = (n == total) && !abandoned;
          stream.push_back(t);
          if (items[i].sym.len > 1) begin
            t.value = {2'b01, 14'(items[i].sym.len - 1)};
            t.first = 0;
            n++;
            t.last = (n == total) && !abandoned;
            stream.push_back(t);
          end
        end
        first = 0;
      end
      if (abandoned) begin
        stream_item_t t;
        t.abandon = 1;
        t.value = '0;
        t.first = 0;
        t.txn = txn_count;
        t.last = 0;
        stream.push_back(t);
      end
    endfunction

    function void close_txn(int unsigned c, bit runaway);
      exp_close_t r;
      r.cycle = c + 3;
      r.tokens = token_total();
      r.runaway = runaway;
      r.signature = signature();
      r.txn = txn_count;
      closes.push_back(r);
      emit_tokens(0);
      if (syms.size() > max_syms) max_syms = syms.size();
      txn_count++;
      active = 0;
    endfunction

    function void open_txn();
      active = 1;
      syms = {};
      region = {};
      items = {};
      in_block = 0;
    endfunction

    // a symbol that ended at the sample of cycle c
    function void symbol(model_sym_t s, int unsigned c);
      item_t saved_items[$];
      model_sym_t saved_region[$];
      bit saved_block;
      int saved_item;
      int saved_phase;
      if (!active) return;
      saved_items  = items;
      saved_region = region;
      saved_block  = in_block;
      saved_item   = blk_item;
      saved_phase  = blk_phase;
      compress(s);
      if (token_total() > MaxTokens) begin
        items = saved_items;
        region = saved_region;
        in_block = saved_block;
        blk_item = saved_item;
        blk_phase = saved_phase;
        runaway_count++;
        runaway_total++;
        close_txn(c, 1);
      end else begin
        syms.push_back(s);
      end
    endfunction

    function void sample (int id, bit match, int unsigned c);
      bit new_run;
      bit now_idle;
      bit ended = 0;
      model_sym_t s;
      new_run = !run_valid || id != run_id || match != run_match;
      if (new_run) begin
        if (run_valid && !run_idle) begin
          ended = 1;
          s.id  = run_id;
          s.len = run_piece;
        end
        run_valid = 1;
        run_id = id;
        run_match = match;
        run_total = 1;
        run_piece = 1;
        run_idle = match;
        foreach (learned[i]) if (learned[i] == id) run_idle = 1;
      end else begin
        run_total++;
        if (!run_idle && learn_en && learned.size() < MaxIdle && id != OvfId &&
            run_total == threshold) begin
          learned.push_back(id);
          run_idle = 1;
        end
        if (run_piece == RunMax) begin
          if (!run_idle) begin
            ended = 1;
            s.id  = run_id;
            s.len = RunMax;
          end
          run_piece = 1;
        end else begin
          run_piece++;
        end
      end
      now_idle = run_idle;
      case (frame)
        0: if (now_idle) frame = 1;
        1:
        if (!now_idle) begin
          frame = 2;
          open_txn();
        end
        default: begin
          if (ended) symbol(s, c);
          if (now_idle) begin
            if (active) begin
              if (syms.size() == 0) begin
                empty_count++;
                empty_total++;
                active = 0;
              end else begin
                close_txn(c, 0);
              end
            end
            frame = 1;
          end
        end
      endcase
    endfunction

    function void flush();
      if (frame == 2 && active) begin
        abandon_count++;
        abandon_total++;
        emit_tokens(1);
        txn_count++;
        active = 0;
      end
      frame = 0;
      run_valid = 0;
    endfunction
  endclass

  Model model = new();

  // DRIVER
  int errors = 0;
  int checked_closes = 0;
  int checked_tokens = 0;
  int max_lag = -1000;
  int max_queue = 0;
  int prev_id = -1;
  int same_len = 0;
  bit first_after_arm = 1;
  int unsigned last_tok_cycle[int];
  int unsigned close_cycle[int];

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $display("MISMATCH at cycle %0d: %s", cycle, msg);
  endfunction

  task automatic step();
    @(negedge clk);
    if (cycle > Watchdog) begin
      $display("watchdog: %0d cycles", cycle);
      $display("TEST FAILED");
      $finish;
    end
  endtask

  task automatic idle_cycle();
    slot = '0;
    step();
  endtask

  task automatic drive_sample(int id, bit match);
    id_slot_t s;
    s = '0;
    s.valid = 1'b1;
    s.kind = SLOT_SAMPLE;
    s.id = IdW'(id);
    s.prev_id = IdW'(prev_id);
    s.idle_match = match;
    if (first_after_arm) s.cls = RUN_FIRST;
    else if (id != prev_id) s.cls = RUN_CHANGE;
    else if (same_len == 1) s.cls = RUN_START;
    else s.cls = RUN_CONT;
    same_len = (first_after_arm || id != prev_id) ? 1 : same_len + 1;
    first_after_arm = 0;
    prev_id = id;
    slot = s;
    model.sample(id, match, cycle);
    step();
  endtask

  task automatic drive_flush();
    slot = '0;
    slot.valid = 1'b1;
    slot.kind = SLOT_FLUSH;
    model.flush();
    step();
    slot = '0;
  endtask

  task automatic do_arm(int c, bit l, int d);
    slot = '0;
    cfg = '0;
    cfg.idle_threshold = 10'(c);
    cfg.learn_en = l;
    cfg.max_depth = 4'(d);
    arm = 1'b1;
    model.set_arm(c, l, d);
    step();
    arm = 1'b0;
    first_after_arm = 1;
  endtask

  task automatic do_clear();
    slot  = '0;
    clear = 1'b1;
    model.clear_stats();
    step();
    clear = 1'b0;
  endtask

  task automatic wait_idle();
    int n = 0;
    slot = '0;
    repeat (4) step();
    while (!idle && n < 1000) begin
      step();
      n++;
    end
    if (!idle) fail("idle_o stays low");
  endtask

  // one arm: flush at the end, then wait for the drain
  task automatic end_arm();
    drive_flush();
    wait_idle();
  endtask

  // MONITOR
  int stream_pos = 0;
  int close_pos = 0;
  stream_item_t observed[$];  // txn holds the cycle the item was seen

  always @(negedge clk) begin : monitor
    exp_close_t ce;
    stream_item_t se;
    int lag;
    int done[$];
    if (rst_n) begin
      if (int'(dut.u_queue.count_o) > max_queue) max_queue = int'(dut.u_queue.count_o);
      if (close_rec.valid) begin
        if (close_pos >= model.closes.size()) begin
          fail($sformatf("unexpected close record tokens %0d", close_rec.tokens));
        end else begin
          ce = model.closes[close_pos];
          if (ce.cycle != cycle || ce.tokens != int'(close_rec.tokens) ||
              ce.runaway != close_rec.runaway || ce.signature != close_rec.signature) begin
            fail($sformatf(
                 "close %0d: got cycle %0d tokens %0d runaway %0d sig %h, %s",
                 close_pos,
                 cycle,
                 close_rec.tokens,
                 close_rec.runaway,
                 close_rec.signature,
                 $sformatf(
                     "want cycle %0d tokens %0d runaway %0d sig %h",
                     ce.cycle,
                     ce.tokens,
                     ce.runaway,
                     ce.signature
                 )
                 ));
          end
          close_cycle[ce.txn] = cycle;
          close_pos++;
          checked_closes++;
        end
      end
      if (tok_valid || abandon) begin
        se.abandon = abandon;
        se.value = tok;
        se.first = tok_first;
        se.txn = int'(cycle);
        se.last = 0;
        observed.push_back(se);
      end
      while (observed.size() > 0 && stream_pos < model.stream.size()) begin
        se = model.stream[stream_pos];
        if (se.abandon != observed[0].abandon ||
            (!se.abandon && (se.value != observed[0].value || se.first != observed[0].first))) begin
          fail($sformatf(
               "item %0d at cycle %0d: got %h first %0d abandon %0d, want %h first %0d abandon %0d",
               stream_pos,
               observed[0].txn,
               observed[0].value,
               observed[0].first,
               observed[0].abandon,
               se.value,
               se.first,
               se.abandon
               ));
        end
        if (se.last) last_tok_cycle[se.txn] = observed[0].txn;
        void'(observed.pop_front());
        stream_pos++;
        checked_tokens++;
      end
      done = {};
      foreach (last_tok_cycle[t]) begin
        if (close_cycle.exists(t)) begin
          lag = int'(last_tok_cycle[t]) - int'(close_cycle[t]);
          if (lag > max_lag) max_lag = lag;
          if (lag > int'(LagBound)) fail($sformatf("transaction %0d: token lag %0d", t, lag));
          done.push_back(t);
        end
      end
      foreach (done[i]) begin
        last_tok_cycle.delete(done[i]);
        close_cycle.delete(done[i]);
      end
    end
  end

  // final check of one test section
  task automatic check_all(string name);
    if (close_pos != model.closes.size())
      fail($sformatf("%s: %0d close records, want %0d", name, close_pos, model.closes.size()));
    if (stream_pos != model.stream.size() || observed.size() != 0)
      fail($sformatf(
           "%s: %0d stream items matched, %0d left over, want %0d",
           name,
           stream_pos,
           observed.size(),
           model.stream.size()
           ));
    if (stat.txn_empty != 32'(model.empty_count))
      fail($sformatf("%s: empty %0d, want %0d", name, stat.txn_empty, model.empty_count));
    if (stat.txn_abandoned != 32'(model.abandon_count))
      fail($sformatf("%s: abandoned %0d, want %0d", name, stat.txn_abandoned, model.abandon_count));
    if (stat.txn_runaway != 32'(model.runaway_count))
      fail($sformatf("%s: runaway %0d, want %0d", name, stat.txn_runaway, model.runaway_count));
    for (int i = 0; i < MaxIdle; i++) begin
      bit want_valid = i < model.learned.size();
      if (stat.idle_valid[i] != want_valid ||
          (want_valid && stat.idle_id[i] != IdW'(model.learned[i])))
        fail($sformatf(
             "%s: learned entry %0d valid %0d id %0d", name, i, stat.idle_valid[i], stat.idle_id[i]
             ));
    end
    if (!idle) fail($sformatf("%s: not idle at the end", name));
  endtask

  `include "tb_comp_cases.svh"

  // MAIN
  initial begin
    string test;
    int seed;
    cfg   = '0;
    arm   = 1'b0;
    clear = 1'b0;
    slot  = '0;
    if (!$value$plusargs("test=%s", test)) test = "directed";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) step();
    if (test == "directed") run_directed();
    else if (test == "random") run_random(seed);
    else fail($sformatf("unknown test %s", test));
    repeat (40) step();
    check_all(test);
    $display("comp %s: %0d close records, %0d stream items, %0d transactions, queue %0d, lag %0d",
             test, checked_closes, checked_tokens, model.txn_count, max_queue, max_lag);
    $display("comp %s: %0d-bit signature", test, SigBits);
    $display("comp %s: %0d runaway, %0d empty, %0d abandoned, longest stored %0d symbols", test,
             model.runaway_total, model.empty_total, model.abandon_total, model.max_syms);
    if (errors == 0 && checked_closes > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
