// Directed and random cases of tb_comp, included inside the module.

localparam int IdleId = 1000;  // user idle state

task automatic run_of(int id, int len, bit match = 0);
  repeat (len) drive_sample(id, match);
endtask

task automatic idle_run(int len = 2);
  run_of(IdleId, len, 1);
endtask

// symbols as (id, length) pairs, one transaction between idle runs
task automatic txn_of(int ids[$], int lens[$] = {});
  foreach (ids[i]) run_of(ids[i], (i < lens.size()) ? lens[i] : 1);
  idle_run();
endtask

// tokens the model expects for transaction t
function automatic void expect_tokens(string name, int t, logic [15:0] want[$]);
  logic [15:0] got[$];
  foreach (model.stream[i]) begin
    if (model.stream[i].txn == t && !model.stream[i].abandon) got.push_back(model.stream[i].value);
  end
  if (got != want) begin
    string g = "", w = "";
    foreach (got[i]) g = {g, $sformatf(" %h", got[i])};
    foreach (want[i]) w = {w, $sformatf(" %h", want[i])};
    fail($sformatf("%s: model tokens%s, hand-computed%s", name, g, w));
  end
endfunction

function automatic logic [15:0] st(int id);
  return {2'b00, 3'b000, 11'(id)};
endfunction

function automatic logic [15:0] rn(int extra);
  return {2'b01, 14'(extra)};
endfunction

function automatic logic [15:0] bk(int depth, int repeats);
  return {2'b10, 3'(depth - 1), 11'(repeats)};
endfunction

function automatic exp_close_t last_close();
  return model.closes[model.closes.size()-1];
endfunction

// distinct literal symbols that form no block
task automatic literals(int first_id, int count, int len = 1);
  for (int i = 0; i < count; i++) run_of(first_id + i, len);
endtask

task automatic run_directed();
  int t;
  int ids[$];
  logic [15:0] want[$];
  exp_close_t c1;
  exp_close_t c2;

  // PAPER EXAMPLE
  do_arm(16, 0, 8);
  idle_run();
  t = model.txn_count;
  txn_of('{10, 11, 12, 11, 12, 11, 12, 13});
  expect_tokens("example", t, '{st(10), st(11), st(12), bk(2, 2), st(13)});
  t = model.txn_count;
  txn_of('{10, 11, 12, 11, 12, 11, 12, 13}, '{1, 3, 1, 3, 1, 3, 1, 2});
  expect_tokens("example with runs", t, '{st(10), st(11), rn(2), st(12), bk(2, 2), st(13), rn(1)});
  c1 = last_close();
  t  = model.txn_count;
  txn_of('{10, 11, 12, 11, 12, 11, 12, 13}, '{1, 3, 1, 3, 1, 3, 1, 2});
  c2 = last_close();
  if (c1.signature != c2.signature) fail("equal content gave different signatures");
  txn_of('{10, 11, 12, 11, 12, 11, 12, 13}, '{1, 3, 1, 3, 1, 3, 1, 3});
  if (last_close().signature == c2.signature) fail("a run length change kept the signature");
  // partial repeat released, block at the close
  t = model.txn_count;
  txn_of('{20, 21, 20, 21, 20});
  expect_tokens("partial at close", t, '{st(20), st(21), bk(2, 1), st(20)});
  t = model.txn_count;
  txn_of('{20, 21, 22, 20, 21, 22, 20, 21, 23, 20, 21, 23, 20, 21});
  expect_tokens(
      "partial then new region", t,
      '{st(20), st(21), st(22), bk(3, 1), st(20), st(21), st(23), st(20), st(21), bk(3, 1)});
  // shortest depth wins: A B A B also repeats at depth 4 later
  t = model.txn_count;
  txn_of('{30, 31, 30, 31, 30, 31, 30, 31});
  expect_tokens("shortest first", t, '{st(30), st(31), bk(2, 3)});
  end_arm();

  // EVERY DEPTH AND MAXIMUM DEPTH
  for (int md = 2; md <= 8; md++) begin
    do_arm(16, 0, md);
    idle_run();
    for (int d = 2; d <= 8; d++) begin
      ids  = {};
      want = {};
      for (int r = 0; r < 3; r++) for (int i = 0; i < d; i++) ids.push_back(100 + i);
      ids.push_back(199);
      if (d <= md) begin
        for (int i = 0; i < d; i++) want.push_back(st(100 + i));
        want.push_back(bk(d, 2));
      end else begin
        foreach (ids[i]) if (i < 3 * d) want.push_back(st(ids[i]));
      end
      want.push_back(st(199));
      t = model.txn_count;
      txn_of(ids);
      expect_tokens($sformatf("depth %0d max %0d", d, md), t, want);
    end
    end_arm();
  end

  // WINDOW LIMIT: depth 9 is never found, a repeat 9 symbols back is not a block
  do_arm(16, 0, 8);
  idle_run();
  ids  = {};
  want = {};
  for (int r = 0; r < 2; r++) for (int i = 0; i < 9; i++) ids.push_back(300 + i);
  foreach (ids[i]) want.push_back(st(ids[i]));
  t = model.txn_count;
  txn_of(ids);
  expect_tokens("depth 9", t, want);
  // a depth-8 block needs all 16 symbols inside the window
  ids  = {};
  want = {};
  for (int r = 0; r < 2; r++) for (int i = 0; i < 8; i++) ids.push_back(300 + i);
  for (int i = 0; i < 8; i++) want.push_back(st(300 + i));
  want.push_back(bk(8, 1));
  t = model.txn_count;
  txn_of(ids);
  expect_tokens("depth 8 in window", t, want);
  end_arm();

  // LONG RUNS
  do_arm(16, 0, 8);
  idle_run();
  t = model.txn_count;
  txn_of('{40, 41}, '{RunMax, 2});
  expect_tokens("run 16384", t, '{st(40), rn(RunMax - 1), st(41), rn(1)});
  t = model.txn_count;
  txn_of('{40}, '{RunMax + 1});
  expect_tokens("run 16385", t, '{st(40), rn(RunMax - 1), st(40)});
  txn_of('{40, 41, 40}, '{3 * RunMax + 7, 1, 3 * RunMax + 7});
  end_arm();

  // REPEAT LIMIT
  do_arm(16, 0, 8);
  idle_run();
  ids = {};
  for (int r = 0; r < RepeatMax + 5; r++) begin
    ids.push_back(50);
    ids.push_back(51);
  end
  ids.push_back(52);
  t = model.txn_count;
  txn_of(ids);
  expect_tokens("repeat limit", t,
                '{st(50), st(51), bk(2, RepeatMax), st(50), st(51), bk(2, 3), st(52)});
  end_arm();

  // RUNAWAY
  do_arm(16, 0, 8);
  idle_run();
  literals(1, 256);
  idle_run();
  if (last_close().tokens != 256 || last_close().runaway) fail("256 tokens should close normally");
  literals(1, 257);
  idle_run();
  if (last_close().tokens != 256 || !last_close().runaway) fail("257 tokens should be cut at 256");
  // cut on a state-and-run pair: 255 tokens, then a two-token symbol
  literals(1, 255);
  run_of(600, 2);
  literals(700, 3);
  idle_run();
  if (last_close().tokens != 255 || !last_close().runaway) fail("pair cut should keep 255 tokens");
  // cut inside a released block: partial repeat symbols pass the limit
  literals(1, 250);
  run_of(610, 1);
  run_of(611, 2);
  run_of(610, 1);
  run_of(611, 2);
  run_of(610, 1);
  run_of(612, 2);
  run_of(613, 2);
  run_of(614, 2);
  idle_run();
  if (last_close().tokens != 255 || !last_close().runaway) fail("block cut should keep 255 tokens");
  // longest burst: a depth-8 block, seven two-sample partials, a two-sample miss at the close
  ids = {};
  for (int r = 0; r < 2; r++) for (int i = 0; i < 8; i++) ids.push_back(620 + i);
  for (int i = 0; i < 7; i++) ids.push_back(620 + i);
  ids.push_back(630);
  t = model.txn_count;
  txn_of(ids, '{2, 2, 2, 2, 2, 2, 2, 2, 2, 2, 2, 2, 2, 2, 2, 2, 2, 2, 2, 2, 2, 2, 2, 2});
  // a runaway that goes on for long, then the next transaction
  literals(1, 1000);
  idle_run();
  txn_of('{5, 6, 7});
  end_arm();

  // LEARNING
  do_arm(4, 1, 8);
  idle_run();
  t = model.txn_count;
  txn_of('{60, 61, 62}, '{1, 2, 1});
  run_of(60, 1);
  run_of(63, 4);  // learned on its fourth sample, which closes the transaction
  run_of(63, 3);
  expect_tokens("learned close", t + 1, '{st(60)});
  run_of(64, 1);
  run_of(63, 2);  // now idle
  for (int i = 0; i < 8; i++) run_of(70 + i, 5);  // the table fills at 7 more
  run_of(78, 5);
  run_of(63, 1);
  end_arm();
  // the table keeps its IDs across arms
  do_arm(2, 1, 8);
  run_of(63, 1);
  t = model.txn_count;
  run_of(90, 1);
  run_of(91, 2);  // full table: no learning, the run stays active
  run_of(63, 1);
  expect_tokens("full table", t, '{st(90), st(91), rn(1)});
  end_arm();
  do_clear();
  // C = 2: I B B is an empty transaction
  do_arm(2, 1, 8);
  idle_run();
  run_of(80, 2);
  idle_run();
  run_of(81, 1);
  run_of(82, 2);
  end_arm();
  // C = 1023
  do_arm(1023, 1, 8);
  idle_run();
  run_of(83, 1022);
  run_of(84, 1);
  run_of(85, 1023);
  run_of(86, 3);
  end_arm();
  do_clear();

  // OVERFLOW ID: I I I X B J, X and J idle-matched, B not
  do_arm(16, 0, 8);
  t = model.txn_count;
  idle_run(3);
  drive_sample(OvfId, 1);
  drive_sample(OvfId, 0);
  drive_sample(OvfId, 1);
  expect_tokens("overflow ID", t, '{st(OvfId)});
  drive_sample(OvfId, 0);
  drive_sample(OvfId, 0);
  drive_sample(OvfId, 1);
  end_arm();

  // ABANDON, SAMPLES BEFORE THE FIRST IDLE, GAPS
  do_arm(16, 1, 8);
  run_of(95, 3);
  idle_run();
  run_of(96, 2);
  idle_cycle();
  run_of(97, 1);
  idle_cycle();
  idle_cycle();
  run_of(96, 2);
  run_of(97, 1);
  end_arm();
  do_arm(16, 1, 8);
  idle_run();
  run_of(98, 1);
  end_arm();
endtask

// RANDOM
typedef struct {
  int ids[$];
  int lens[$];
  bit idle_flags[$];
} txn_t;

task automatic run_random(int seed);
  int arms = 40;
  txn_t replay[$];
  $display("comp random: seed %0d", seed);
  for (int a = 0; a < arms; a++) begin
    int depth = 2 + $urandom_range(6);
    bit learn = ($urandom_range(2) == 0);
    int c = learn ? (($urandom_range(
        3
    ) == 0) ? 2 + $urandom_range(
        6
    ) : 8 + $urandom_range(
        40
    )) : 2 + $urandom_range(
        1021
    );
    int alphabet = 2 + $urandom_range(10);
    int base = 100 * $urandom_range(7);
    int txns = 10 + $urandom_range(30);
    if ($urandom_range(3) == 0) do_clear();
    do_arm(c, learn, depth);
    if ($urandom_range(1) != 0) run_of(base + 50, 1 + $urandom_range(3));
    for (int t = 0; t < txns; t++) begin
      txn_t x;
      int style = $urandom_range(6);
      int syms = (style >= 5) ? 100 + $urandom_range(500) : 1 + $urandom_range(40);
      int motif[$];
      int mlen = 2 + $urandom_range(7);
      int maxlen = learn ? c - 1 : 3;
      for (int i = 0; i < mlen; i++) motif.push_back(base + $urandom_range(alphabet - 1));
      if ($urandom_range(3) == 0) drive_sample(OvfId, 1);
      else idle_run(1 + $urandom_range(3));
      if (replay.size() > 0 && $urandom_range(3) == 0) begin
        x = replay[$urandom_range(replay.size()-1)];
      end else begin
        for (int s = 0; s < syms; s++) begin
          int id;
          int len;
          if (style <= 2) id = motif[s%mlen];
          else if (style == 3) id = base + $urandom_range(alphabet - 1);
          else if (style == 6) id = base + $urandom_range(60);
          else id = ($urandom_range(3) == 0) ? base + $urandom_range(alphabet - 1) : motif[s%mlen];
          if ($urandom_range(15) == 0) id = OvfId;
          len = ($urandom_range(2) == 0) ? 1 + $urandom_range(maxlen) : 1;
          if (style == 2) len = 1 + (s % 2);
          x.ids.push_back(id);
          x.lens.push_back(len);
          x.idle_flags.push_back((id == OvfId) && ($urandom_range(3) == 0));
        end
        if (replay.size() < 64) replay.push_back(x);
      end
      foreach (x.ids[i]) begin
        run_of(x.ids[i], x.lens[i], x.idle_flags[i]);
        if ($urandom_range(20) == 0) idle_cycle();
      end
    end
    if ($urandom_range(1) != 0) idle_run();
    end_arm();
  end
endtask
