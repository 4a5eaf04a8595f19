// Self-test of the reference model against hand-worked cases of the specification.
module gz_model_selftest;
  import gz_model_pkg::*;

  // expect_eq widens every value it compares
  /* verilator lint_off WIDTHEXPAND */

  localparam bit [63:0] Idle = 64'h49;

  gz_model m;
  gz_scoreboard sb;
  int fails;

  function automatic void expect_eq(string what, longint unsigned seen, longint unsigned expected);
    if (seen != expected) begin
      fails++;
      $display("SELFTEST FAIL %s: expected %0d, seen %0d", what, expected, seen);
    end
  endfunction

  function automatic void tick(bit valid, bit [63:0] vec, bit ack = 1'b0);
    m.edge_inputs(valid, {192'b0, vec}, 1'b0, ack);
  endfunction

  function automatic void write(bit [11:0] addr, bit [31:0] data);
    tick(1'b0, '0);
    m.apb_write(addr, data, 4'hF);
  endfunction

  function automatic void command(int bit_index);
    write(12'h008, 32'd1 << bit_index);
  endfunction

  function automatic void disarm();
    command(1);
    repeat (20) tick(1'b0, '0);
    m.drain_done();
  endfunction

  function automatic void symbols(string text);
    foreach (text[i]) if (text[i] != " ") tick(1'b1, 64'(text[i]));
  endfunction

  function automatic int id_of(byte symbol);
    return m.state_index(64'(symbol));
  endfunction

  function automatic longint unsigned trans_count(byte from_symbol, byte to_symbol);
    int index;
    index = m.trans_index(11'(id_of(from_symbol)), 11'(id_of(to_symbol)));
    return (index < 0) ? 64'hFFFF_FFFF : 64'(m.trans_count[index]);
  endfunction

  function automatic string tokens_text(bit [15:0] tokens[$]);
    string text;
    text = "";
    foreach (tokens[i]) begin
      if (i > 0) text = {text, " "};
      case (tokens[i][15:14])
        2'b00:   text = {text, string'(8'(tokens[i][10:0]))};
        2'b01:   text = {text, $sformatf("run %0d", tokens[i][13:0])};
        default: text = {text, $sformatf("(%0d,%0d)", tokens[i][13:11] + 1, tokens[i][10:0])};
      endcase
    end
    return text;
  endfunction

  function automatic void check_tokens(string text, string expected);
    bit [15:0] tokens[$];
    string seen;
    m.txn.max_depth = 8;
    m.txn.open_transaction();
    foreach (text[i]) m.txn.add_symbol(int'(text[i]), 1);
    m.txn.closed_tokens(tokens);
    seen = tokens_text(tokens);
    if (seen != expected) begin
      fails++;
      $display("SELFTEST FAIL tokens: expected %s, seen %s", expected, seen);
    end
    m.txn.open_transaction();
  endfunction

  // TRANSITIONS

  task automatic test_chatter();
    int rises[$];
    m.reset();
    command(0);
    symbols("ABCBC");
    expect_eq("chatter states", m.dict.used, 3);
    expect_eq("chatter transitions", m.trans.used, 3);
    expect_eq("chatter B to C", trans_count("B", "C"), 2);
    expect_eq("chatter C to B", trans_count("C", "B"), 1);
    expect_eq("chatter records", m.exp_events.size(), 4);
    expect_eq("chatter first record sources", m.exp_events[0][123:116], 8'h01);
    expect_eq("chatter first record first flag", m.exp_events[0][81], 1);
    expect_eq("chatter record 2 sources", m.exp_events[1][123:116], 8'h03);
    expect_eq("chatter record 4 sources", m.exp_events[3][123:116], 8'h02);

    // samples at edges 1 to 4 trigger; acknowledge as soon as trig_o is seen
    repeat (30) begin
      tick(1'b0, '0, m.exp_trig());
      if (m.exp_trig()) rises.push_back(int'(m.edge_count) - 1);
    end
    expect_eq("chatter trigger edges", rises.size(), 2);
    expect_eq("chatter first rise", rises[0], 17);
    expect_eq("chatter second rise", rises[1], 19);
    expect_eq("chatter merged", m.trig_merged, 2);
    disarm();
    sb.check_invariants();
  endtask

  task automatic test_runs();
    m.reset();
    command(0);
    symbols("AAABB");
    disarm();
    command(0);
    symbols("CC");
    disarm();
    expect_eq("runs A self-loop", trans_count("A", "A"), 2);
    expect_eq("runs B self-loop", trans_count("B", "B"), 1);
    expect_eq("runs C self-loop", trans_count("C", "C"), 1);
    expect_eq("runs A to B", trans_count("A", "B"), 1);
    expect_eq("runs no B to C", trans_count("B", "C"), 64'hFFFF_FFFF);
    expect_eq("runs samples", m.samples, 7);
    expect_eq("runs pairs", m.pairs, 5);
    sb.check_invariants();
  endtask

  task automatic test_preload();
    m.reset();
    write(12'h090, 32'h44);
    write(12'h098, 32'h45);
    write(12'h0A0, 32'h1);
    command(3);
    expect_eq("preload status", m.tbl_status, 32'h2);
    expect_eq("preload states", m.dict.used, 2);
    command(0);
    symbols("DEE");
    disarm();
    expect_eq("preload records", m.exp_events.size(), 2);
    expect_eq("preload forbidden", m.exp_events[0][123:116], 8'h04);
    expect_eq("preload run start", m.exp_events[1][123:116], 8'h02);

    // out-of-range read, then refused commands
    write(12'h064, 32'd1500);
    command(4);
    expect_eq("read error code", m.tbl_status, 32'h16);
    write(12'h008, 32'h3);
    expect_eq("two commands refused", m.error_bits, 32'h1);
    write(12'h040, 32'h1);
    expect_eq("threshold 1 refused", m.last_write_slverr, 1);
    sb.check_invariants();
  endtask

  // TRANSACTIONS

  task automatic test_transactions();
    m.reset();
    check_tokens("ABCBCBCD", "A B C (2,2) D");
    check_tokens("ABABA", "A B (2,1) A");
    check_tokens("ABABABAB", "A B (2,3)");
    check_tokens("XYZXYZXYWXYWXY", "X Y Z (3,1) X Y W X Y (3,1)");
    begin
      string pattern;
      pattern = "";
      repeat (2052) pattern = {pattern, "AB"};
      check_tokens({pattern, "C"}, "A B (2,2047) A B (2,3) C");
    end

    // user idle I, learning off
    write(12'h030, 32'(Idle));
    write(12'h038, 32'hFFFF_FFFF);
    write(12'h03C, 32'hFFFF_FFFF);
    write(12'h040, 32'h0001_0010);
    command(0);
    symbols("AIBCBCBCI");
    expect_eq("first transaction new", m.exp_events[$][116+5], 1);
    symbols("BCBCBCIIIBBBI");
    expect_eq("new", m.txn.counters[0], 2);
    expect_eq("known", m.txn.counters[1], 1);
    symbols("BC");
    disarm();
    expect_eq("abandon", m.txn.counters[3], 1);
    expect_eq("pool", m.pool_free(), 2046);

    // learning with C = 2: I B B closes a transaction with no symbol
    write(12'h040, 32'h0003_0002);
    command(0);
    symbols("IBBCDICDCDB");
    expect_eq("empty", m.txn.counters[2], 1);
    expect_eq("learned", m.exp_reg(12'h180), 32'h8000_0000 | 32'(id_of("B")));
    disarm();
    sb.check_invariants();

    // runaway: 300 one-token symbols
    command(2);
    write(12'h040, 32'h0001_0010);
    write(12'h04C, 32'h20);
    command(0);
    tick(1'b1, Idle);
    for (int i = 0; i < 300; i++) tick(1'b1, 64'h1000 + 64'(i));
    tick(1'b1, Idle);
    disarm();
    expect_eq("runaway", m.txn.counters[4], 1);
    expect_eq("runaway stored", m.txn_used(), 1);
    expect_eq("runaway pool", m.pool_free(), 2048 - 64);
    expect_eq("runaway records", m.exp_events.size(), 1);
    expect_eq("runaway flag", m.exp_events[0][80], 1);
    // symbol 257 would pass 256 tokens; it ends on the first sample of symbol 258
    expect_eq("runaway cut sample", m.exp_events[0][104:94], m.state_index(64'h1000 + 257));

    // a run of 16,385 samples is A, run 16383, A
    command(2);
    command(0);
    tick(1'b1, Idle);
    repeat (16385) tick(1'b1, 64'h41);
    tick(1'b1, Idle);
    disarm();
    foreach (m.txn.entries[i]) begin
      check_long_run(m.txn.entries[i].tokens);
    end
    sb.check_invariants();
  endtask

  function automatic void check_long_run(bit [15:0] tokens[$]);
    bit [15:0] state;
    state = 16'(id_of("A"));
    if (tokens.size() != 3 || tokens[0] != state || tokens[1] != 16'h7FFF ||
        tokens[2] != state) begin
      fails++;
      $display("SELFTEST FAIL long run: tokens %p", tokens);
    end
  endfunction

  // RANDOM TRAFFIC, checked again by the placement and transaction scripts

  task automatic test_random(int seed, string log_prefix);
    bit [63:0] pattern[$];
    m.reset();
    void'($urandom(seed));
    write(12'h030, 32'(Idle));
    write(12'h038, 32'hFFFF_FFFF);
    write(12'h03C, 32'hFFFF_FFFF);
    repeat (6) begin
      write(12'h040, {14'b0, 1'($urandom_range(1)), 1'b1, 6'b0, 10'($urandom_range(2, 40))});
      write(12'h044, 32'($urandom_range(2, 8)));
      command(0);
      repeat (3000) begin
        int kind;
        kind = $urandom_range(9);
        if (kind == 0 || kind > 6) begin
          repeat ($urandom_range(1, 4)) tick(1'b1, Idle);
        end else if (kind < 4) begin
          pattern.delete();
          repeat ($urandom_range(2, 5)) pattern.push_back(64'h100 + 64'($urandom_range(1, 4)));
          repeat ($urandom_range(
              1, 6
          )) begin
            foreach (pattern[i]) repeat (1 + int'($urandom_range(7) == 0)) tick(1'b1, pattern[i]);
          end
        end else begin
          repeat ($urandom_range(1, 2)) tick(1'b1, 64'h100 + 64'($urandom_range(1, 6)));
        end
        if ($urandom_range(2000) == 0) begin
          repeat (300) tick(1'b1, 64'h1000 + 64'($urandom_range(1, 3000)));
        end
      end
      disarm();
      sb.check_invariants();
    end
    $display("random seed %0d: %0d samples, %0d states, %0d transitions, %0d transactions", seed,
             m.samples, m.dict.used, m.trans.used, m.txn_used());
    m.write_insert_log({log_prefix, "_inserts.log"});
    m.write_txn_log({log_prefix, "_txn.log"});
  endtask

  // SCOREBOARD

  // The scoreboard passes the model's own values and reports one corrupted word
  task automatic test_scoreboard();
    gz_scoreboard board;
    bit [127:0] record;
    bit [31:0] words[8];
    bit [63:0] vec;
    bit [47:0] count;
    m.reset();
    board = new(m);
    command(0);
    symbols("ABAB");
    disarm();
    record = m.exp_events[0];
    board.check_event(record);
    record = m.exp_events[0];
    record[63:0]++;
    board.check_event(record);
    void'(m.get_state(id_of("A"), vec, count));
    words = '{vec[31:0], vec[63:32], count[31:0], 32'(count[47:32]), 1, 0, 0, 0};
    board.check_state_entry(id_of("A"), words);
    words[2]++;
    board.check_state_entry(id_of("A"), words);
    board.check_reg(12'h100, 4);
    board.check_reg(12'h100, 5);
    expect_eq("scoreboard errors", board.errors, 3);
  endtask

  // FILL

  task automatic test_fill(int seeds);
    gz_dleft table_under_test;
    int seen[bit [63:0]];
    bit [63:0] key;
    int lowest = 4096;
    for (int seed = 1; seed <= seeds; seed++) begin
      void'($urandom(seed));
      table_under_test = new(2, 22, 8, 32);
      seen.delete();
      forever begin
        key = 64'($urandom() & 32'h3F_FFFF);
        if (seen.exists(key)) continue;
        seen[key] = 1;
        if (table_under_test.insert(key) < 0) break;
      end
      if (table_under_test.used < lowest) lowest = table_under_test.used;
      $display("fill seed %0d: first transition insert failure with %0d entries (%.1f%% of 4096)",
               seed, table_under_test.used, 100.0 * table_under_test.used / 4096);
    end
    if (lowest < 3687) begin
      fails++;
      $display("SELFTEST FAIL fill: %0d entries is below 90%% of 4096", lowest);
    end
  endtask

  initial begin
    string log_prefix;
    if (!$value$plusargs("logs=%s", log_prefix)) log_prefix = "model";
    m  = new();
    sb = new(m);
    test_chatter();
    test_runs();
    test_preload();
    test_transactions();
    test_scoreboard();
    test_fill(8);
    test_random(1, log_prefix);
    fails += sb.errors;
    $display("SELFTEST %s (%0d failures)", fails == 0 ? "PASSED" : "FAILED", fails);
    $finish;
  end

  /* verilator lint_on WIDTHEXPAND */
endmodule
