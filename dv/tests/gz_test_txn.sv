// Top-level tests of the transaction half: framing, compression, matcher, drops and drain.

`ifdef GZ_SIG_BITS
localparam int TxnSigBits = `GZ_SIG_BITS;
`else
localparam int TxnSigBits = 44;
`endif

// SHARED STEPS
class gz_test_txn extends gz_test;
  localparam bit [63:0] IdleVec = 64'h0;
  localparam int CycleSet = 11;  // literals cycle over more IDs than the deepest block
  localparam int TokenMax = 256;

  // TXN_NEW and the words after it
  localparam int CntNew = 0;
  localparam int CntKnown = 1;
  localparam int CntEmpty = 2;
  localparam int CntAbandon = 3;
  localparam int CntRunaway = 4;
  localparam int CntDropJobq = 5;
  localparam int CntDropRing = 6;
  localparam int CntDropDir = 7;
  localparam int CntDropPool = 8;
  localparam int CntLate = 9;

  function new(string name, virtual gz_bus_if vif, longint default_cycles);
    super.new(name, vif, default_cycles);
    model.txn.set_sig_bits(TxnSigBits);
    env.cfg.idle_value = '0;
    env.cfg.idle_care  = 64'hFF;  // a vector with a zero low byte is idle
    env.cfg.idle_cfg   = 32'h0001_0010;
    env.cfg.irq_enable = 32'h001F_FFFF;
  endfunction

  // VECTORS AND SYMBOLS
  function bit [63:0] active(int family, int k);
    return {24'(family), 32'(k), 8'h5A};
  endfunction

  function void push_sym(bit [63:0] vec, int length);
    for (int i = 0; i < length; i++) push_vec(vec);
  endfunction

  function void push_idle_samples(int n);
    push_sym(IdleVec, n);
  endfunction

  function void push_txn(bit [63:0] vecs[$], int lens[$]);
    foreach (vecs[i]) push_sym(vecs[i], lens[i]);
  endfunction

  // count length-one symbols cycling over CycleSet vectors of a family
  function void cycle_syms(int family, int count, ref bit [63:0] vecs[$], ref int lens[$],
                           input int step = 1, input int offset = 0);
    for (int j = 0; j < count; j++) begin
      vecs.push_back(active(family, (offset + j * step) % CycleSet));
      lens.push_back(1);
    end
  endfunction

  function int id_of(bit [63:0] vec);
    int id;
    id = model.state_index(vec);
    return (id < 0) ? gz_model_defs::OverflowId : id;
  endfunction

  function bit [43:0] signature_of(bit [63:0] vecs[$], int lens[$]);
    bit [43:0] h;
    h = '0;
    foreach (vecs[i]) h = model.txn.signature_step(h, id_of(vecs[i]), lens[i]);
    return h;
  endfunction

  function string content_of(bit runaway, bit [63:0] vecs[$], int lens[$]);
    string key;
    key = runaway ? "R" : "C";
    foreach (vecs[i]) key = {key, $sformatf(" %0d*%0d", id_of(vecs[i]), lens[i])};
    return key;
  endfunction

  function int entry_of(bit runaway, bit [63:0] vecs[$], int lens[$]);
    string key;
    model.settle_matcher();
    key = content_of(runaway, vecs, lens);
    if (!model.txn.index_of_content.exists(key)) return -1;
    return model.txn.index_of_content[key];
  endfunction

  // The model must agree with the outcome the stimulus was built for
  function void expect_entry(string what, bit runaway, bit [63:0] vecs[$], int lens[$], int tokens,
                             int count);
    int index;
    gz_txn_entry entry;
    index = entry_of(runaway, vecs, lens);
    if (index < 0 || !model.get_dir(index, entry)) begin
      error($sformatf("%s: the model holds no entry for the stimulus", what));
      return;
    end
    if (entry.tokens.size() != tokens || int'(entry.count) != count)
      error($sformatf(
            "%s: the model holds %0d tokens with count %0d, the stimulus was built for %0d and %0d",
            what,
            entry.tokens.size(),
            entry.count,
            tokens,
            count
            ));
    $display("%s: entry %0d, runaway %0d, %0d tokens, count %0d", what, index, runaway,
             entry.tokens.size(), entry.count);
  endfunction

  function int model_counter(int counter);
    model.settle_matcher();
    return int'(model.txn.counters[counter]);
  endfunction

  // Vectors seen in an arm that ends before any idle sample take their IDs without a
  // transaction.
  task learn_vectors(bit [63:0] vecs[$]);
    arm();
    foreach (vecs[i]) push_vec(vecs[i]);
    run_samples();
    cycles(20);
    disarm();
    pop_events();
  endtask

  // TABLE CHECKS
  task read_counter(input int counter, output bit [31:0] value);
    read(RegTxnNew + 12'(4 * counter), value);
  endtask

  task check_dir(input int index, output bit [31:0] data[8]);
    bit [31:0] status;
    table_read(TableDir, index, data, status);
    if (status[2])
      error($sformatf("directory read %0d: TBL_STATUS 0x%08h has error", index, status));
    sb.check_dir_entry(index, data);
  endtask

  // Walks the chunk chain of a valid directory entry and compares every chunk and token
  task check_chain(int index, bit [31:0] dir_data[8]);
    bit [15:0] tokens[$];
    bit [31:0] data[8];
    bit [31:0] status;
    int length;
    int expected_chunks;
    int chunk;
    int next;
    int chunks;
    if (!dir_data[2][31]) return;
    length = int'(dir_data[2][23:16]) + 1;
    expected_chunks = (length + 3) / 4;
    chunk = int'(dir_data[2][10:0]);
    chunks = 0;
    forever begin
      table_read(TableChunk, chunk, data, status);
      if (status[2]) error($sformatf("chunk read %0d: TBL_STATUS 0x%08h has error", chunk, status));
      sb.check_chunk_entry(chunk, data);
      tokens.push_back(data[0][15:0]);
      tokens.push_back(data[0][31:16]);
      tokens.push_back(data[1][15:0]);
      tokens.push_back(data[1][31:16]);
      chunks++;
      next = int'(data[2][10:0]);
      if (next == chunk) break;
      if (chunks >= expected_chunks) begin
        error($sformatf(
              "directory entry %0d: chunk %0d is chunk %0d of %0d and links on to %0d",
              index,
              chunk,
              chunks,
              expected_chunks,
              next
              ));
        break;
      end
      chunk = next;
    end
    if (chunks < expected_chunks)
      error($sformatf(
            "directory entry %0d: %0d tokens in a chain of %0d chunks", index, length, chunks));
    sb.check_dir_tokens(index, tokens);
  endtask

  task check_txn_regs();
    read_check(RegTxnUsed);
    for (int i = 0; i < 10; i++) read_check(RegTxnNew + 12'(4 * i));
    read_check(RegPoolFree);
    for (int i = 0; i < 8; i++) read_check(RegIdleId0 + 12'(4 * i));
    read_check(RegStatus);
    read_check(RegIrqStatus);
    if (vif.irq !== |(model.irq_status & model.irq_enable))
      error($sformatf(
            "irq_o %b with IRQ_STATUS 0x%08h and IRQ_ENABLE 0x%08h",
            vif.irq,
            model.irq_status,
            model.irq_enable
            ));
  endtask

  // Every directory entry when all is set, else the model's entries and some empty ones
  task check_txn_tables(bit all);
    int checked;
    checked = 0;
    for (int i = 0; i < int'(gz_model_defs::DirEntries); i++) begin
      gz_txn_entry entry;
      bit [31:0] data[8];
      if (!(all || model.get_dir(i, entry) || $urandom_range(63) == 0)) continue;
      check_dir(i, data);
      check_chain(i, data);
      checked++;
    end
    check_txn_regs();
    $display("checked %0d directory entries", checked);
  endtask

  task print_txn_counters(string label);
    bit [31:0] value[10];
    for (int i = 0; i < 10; i++) read_counter(i, value[i]);
    $display(
        "%s: TXN_NEW %0d KNOWN %0d EMPTY %0d ABANDON %0d RUNAWAY %0d DROP_JOBQ %0d RING %0d DIR %0d POOL %0d LATE %0d",
        label, value[0], value[1], value[2], value[3], value[4], value[5], value[6], value[7],
        value[8], value[9]);
  endtask

  task check_all();
    check_txn_tables(1'b0);
    check_tables(1'b0);
    pop_events();
    check_counters();
  endtask
endclass

// BACK-TO-BACK KNOWN TRANSACTIONS
class gz_test_txn_back_to_back extends gz_test_txn;
  localparam int Contents = 16;

  function new(virtual gz_bus_if vif);
    super.new("txn_back_to_back", vif, 600_000);
  endfunction

  task phase(string label, int transactions, int period);
    bit [31:0] known_before;
    bit [31:0] known;
    bit [31:0] drops;
    bit [31:0] value;
    longint start_edge;
    longint cycles_armed;

    read_counter(CntKnown, known_before);
    arm();
    for (int t = 0; t < transactions; t++) begin
      int k;
      k = (t < Contents) ? t : $urandom_range(Contents - 1);
      push_vec(IdleVec);
      if (period == 4) begin
        push_vec(active(1, k % 8));
        push_vec(active(1, (k % 8 + 1 + k / 8) % 8));
        push_vec(active(1, (k % 8 + 3) % 8));
      end else begin
        push_vec(active(2, 0));
      end
    end
    push_vec(IdleVec);
    start_edge = vif.edges;
    run_samples();
    cycles_armed = vif.edges - start_edge;
    cycles(40);
    disarm();

    read_counter(CntKnown, known);
    drops = '0;
    for (int c = CntDropJobq; c <= CntDropPool; c++) begin
      read_counter(c, value);
      drops += value;
    end
    $display("FIGURE: %s transactions matched %0d of %0d closes, armed cycles %0d, drops %0d",
             label, known - known_before, transactions, cycles_armed, drops);
    if (drops != 0) error($sformatf("%s: %0d transactions dropped", label, drops));
  endtask

  virtual task body();
    configure();
    phase("txn_back_to_back four-sample", 4000, 4);
    pop_events();
    phase("txn_back_to_back two-sample", 2000, 2);
    for (int k = 0; k < Contents; k++) begin
      bit [63:0] vecs[$];
      int lens[$];
      vecs = '{active(1, k % 8), active(1, (k % 8 + 1 + k / 8) % 8), active(1, (k % 8 + 3) % 8)};
      lens = '{1, 1, 1};
      if (entry_of(1'b0, vecs, lens) < 0) error($sformatf("content %0d not stored", k));
    end
    check_all();
  endtask
endclass

// RUNAWAY TRANSACTIONS
class gz_test_txn_runaway extends gz_test_txn;
  function new(virtual gz_bus_if vif);
    super.new("txn_runaway", vif, 600_000);
  endfunction

  // Pushes the symbols repeats times between idle samples
  function void push_repeated(bit [63:0] vecs[$], int lens[$], int repeats);
    for (int r = 0; r < repeats; r++) begin
      push_idle_samples(3);
      push_txn(vecs, lens);
    end
    push_idle_samples(3);
  endfunction

  virtual task body();
    bit [63:0] vecs[$];
    int lens[$];
    bit [63:0] stored[$];
    int stored_lens[$];
    bit [63:0] x;
    bit [63:0] y;
    bit [63:0] w;
    bit [63:0] z;

    configure();
    arm();

    // three passes of one runaway
    cycle_syms(10, 300, vecs, lens);
    push_repeated(vecs, lens, 3);
    run_samples();
    stored = vecs[0:255];
    stored_lens = lens[0:255];
    expect_entry("repeated runaway", 1'b1, stored, stored_lens, TokenMax, 3);

    // 255 tokens, then a state and run token pair across the limit
    vecs.delete();
    lens.delete();
    cycle_syms(11, 255, vecs, lens);
    vecs.push_back(active(11, 100));
    lens.push_back(2);
    cycle_syms(11, 10, vecs, lens);
    push_repeated(vecs, lens, 2);
    run_samples();
    stored = vecs[0:254];
    stored_lens = lens[0:254];
    expect_entry("cut before a token pair", 1'b1, stored, stored_lens, 255, 2);

    // depth-2 block with one partial symbol released at the cut
    vecs.delete();
    lens.delete();
    x = active(12, 100);
    y = active(12, 101);
    z = active(12, 102);
    cycle_syms(12, 252, vecs, lens);
    vecs = {vecs, x, y, x, y, x, y, x, z};
    lens = {lens, 1, 1, 1, 1, 1, 1, 1, 1};
    cycle_syms(12, 5, vecs, lens);
    push_repeated(vecs, lens, 2);
    run_samples();
    stored = vecs[0:258];
    stored_lens = lens[0:258];
    expect_entry("cut after a released block", 1'b1, stored, stored_lens, TokenMax, 2);

    // depth-3 block open at the cut, one partial symbol stored as a literal
    vecs.delete();
    lens.delete();
    x = active(13, 100);
    y = active(13, 101);
    w = active(13, 102);
    cycle_syms(13, 251, vecs, lens);
    vecs = {vecs, x, y, w, x, y, w, x, y, z};
    lens = {lens, 1, 1, 1, 1, 1, 1, 1, 1, 1};
    cycle_syms(13, 5, vecs, lens);
    push_repeated(vecs, lens, 2);
    run_samples();
    stored = vecs[0:257];
    stored_lens = lens[0:257];
    expect_entry("cut inside an open block", 1'b1, stored, stored_lens, TokenMax, 2);

    // exactly 256 tokens and back to idle: complete
    vecs.delete();
    lens.delete();
    cycle_syms(14, 256, vecs, lens);
    push_repeated(vecs, lens, 2);
    run_samples();
    expect_entry("256 tokens", 1'b0, vecs, lens, TokenMax, 2);

    // 257 symbols: the symbol ended by the idle sample causes the cut
    vecs.delete();
    lens.delete();
    cycle_syms(15, 257, vecs, lens);
    push_repeated(vecs, lens, 2);
    run_samples();
    stored = vecs[0:255];
    stored_lens = lens[0:255];
    expect_entry("257 symbols", 1'b1, stored, stored_lens, TokenMax, 2);

    cycles(40);
    disarm();

    // a runaway still skipping at DISARM is not abandoned, a transaction open at halt is
    arm();
    push_idle_samples(2);
    vecs.delete();
    lens.delete();
    cycle_syms(16, 300, vecs, lens);
    push_txn(vecs, lens);
    run_samples();
    disarm();
    arm();
    push_idle_samples(2);
    push_txn('{active(17, 0), active(17, 1)}, '{1, 3});
    run_samples();
    halt();
    command(CmdDisarm);
    if (model_counter(CntRunaway) != 12)
      error($sformatf("the model counts %0d runaways, 12 were sent", model_counter(CntRunaway)));
    if (model_counter(CntAbandon) != 1)
      error($sformatf("the model counts %0d abandons, 1 expected", model_counter(CntAbandon)));
    print_txn_counters("txn_runaway");
    check_all();
  endtask
endclass

// COMPRESSOR EXAMPLES AND LIMITS
class gz_test_txn_limits extends gz_test_txn;
  function new(virtual gz_bus_if vif);
    super.new("txn_limits", vif, 300_000);
  endfunction

  virtual task body();
    bit [63:0] a;
    bit [63:0] b;
    bit [63:0] c;
    bit [63:0] d;
    bit [63:0] w;
    bit [63:0] vecs[$];
    int lens[$];
    bit [63:0] examples[$][$];
    int tokens[$];

    a = active(18, 0);
    b = active(18, 1);
    c = active(18, 2);
    d = active(18, 3);
    w = active(18, 4);
    examples.push_back('{a, b, c, b, c, b, c, d});
    tokens.push_back(5);
    examples.push_back('{a, b, a, b, a});
    tokens.push_back(4);
    examples.push_back('{a, b, a, b, a, b, a, b});
    tokens.push_back(3);
    examples.push_back('{b, c, d, b, c, d, b, c, w, b, c, w, b, c});
    tokens.push_back(10);
    vecs.delete();
    for (int i = 0; i < 2052; i++) vecs = {vecs, c, d};
    vecs.push_back(w);
    examples.push_back(vecs);
    tokens.push_back(7);

    configure();
    arm();
    foreach (examples[i]) begin
      push_idle_samples(1);
      vecs = examples[i];
      foreach (vecs[j]) push_vec(vecs[j]);
    end
    push_idle_samples(1);
    push_sym(a, 16385);
    push_idle_samples(1);
    run_samples();
    cycles(40);
    disarm();

    foreach (examples[i]) begin
      vecs = examples[i];
      lens.delete();
      foreach (vecs[j]) lens.push_back(1);
      expect_entry($sformatf("compressor example %0d", i), 1'b0, vecs, lens, tokens[i], 1);
    end
    expect_entry("16,385 samples", 1'b0, '{a, a}, '{16384, 1}, 3, 1);
    print_txn_counters("txn_limits");
    check_all();
  endtask
endclass

// RUNAWAY FLAG IN THE KEY
class gz_test_txn_runaway_key extends gz_test_txn;
  function new(virtual gz_bus_if vif);
    super.new("txn_runaway_key", vif, 300_000);
  endfunction

  virtual task body();
    bit [63:0] vecs[$];
    int lens[$];
    bit [63:0] longer[$];
    int longer_lens[$];
    int complete_index;
    int runaway_index;

    configure();
    cycle_syms(20, 256, vecs, lens);
    longer = vecs;
    longer_lens = lens;
    longer.push_back(active(20, 256 % CycleSet));
    longer_lens.push_back(1);

    arm();
    for (int r = 0; r < 2; r++) begin
      push_idle_samples(2);
      push_txn(vecs, lens);
      push_idle_samples(2);
      push_txn(longer, longer_lens);
    end
    push_idle_samples(2);
    run_samples();
    cycles(40);
    disarm();

    expect_entry("complete", 1'b0, vecs, lens, TokenMax, 2);
    expect_entry("runaway", 1'b1, vecs, lens, TokenMax, 2);
    complete_index = entry_of(1'b0, vecs, lens);
    runaway_index  = entry_of(1'b1, vecs, lens);
    if (complete_index == runaway_index) error("complete and runaway share an entry");
    if (model_counter(CntNew) != 2) error("the model does not count two new transactions");
    print_txn_counters("txn_runaway_key");
    check_all();
  endtask
endclass

// LEARNED IDLE STATES
class gz_test_txn_learn_mid extends gz_test_txn;
  function new(virtual gz_bus_if vif);
    super.new("txn_learn_mid", vif, 200_000);
    env.cfg.idle_cfg = 32'h0003_0004;  // user idle and learning, C = 4
  endfunction

  virtual task body();
    bit [63:0] a;
    bit [63:0] b;
    bit [63:0] g;
    bit [63:0] h;
    bit [63:0] k;

    a = active(30, 0);
    b = active(30, 1);
    g = active(30, 2);
    h = active(30, 3);
    k = active(30, 4);
    configure();
    arm();

    // B is learned at its fourth sample and closes {A}
    push_idle_samples(2);
    push_vec(a);
    push_sym(b, 4);
    push_vec(active(30, 5));
    push_vec(active(30, 6));
    push_sym(b, 2);

    // seven more learned IDs fill the table
    for (int i = 0; i < 7; i++) begin
      push_idle_samples(1);
      push_vec(active(31, i));
      push_sym(active(32, i), 4);
    end

    // a ninth candidate stays active
    push_idle_samples(1);
    push_vec(g);
    push_sym(h, 6);
    push_idle_samples(1);

    // a run one short of C, and learned IDs as idle samples
    push_vec(a);
    push_sym(k, 3);
    push_idle_samples(1);
    push_sym(active(32, 2), 2);
    push_vec(a);
    push_vec(active(32, 0));
    push_idle_samples(2);
    run_samples();
    cycles(40);
    disarm();

    if (model.txn.learned.size() != 8)
      error($sformatf("the model learned %0d IDs, 8 expected", model.txn.learned.size()));
    if (model.txn.learned.size() != 0 && model.txn.learned[0] != id_of(b))
      error("the model did not learn B first");
    if (model.txn.is_learned(id_of(h))) error("the model learned the ninth candidate");
    expect_entry("closed by learning", 1'b0, '{a}, '{1}, 1, 2);
    expect_entry("ninth candidate", 1'b0, '{g, h}, '{1, 6}, 3, 1);
    expect_entry("run one short of C", 1'b0, '{a, k}, '{1, 3}, 3, 1);
    print_txn_counters("txn_learn_mid");
    check_all();
  endtask
endclass

// LEARNING THRESHOLDS
class gz_test_txn_threshold extends gz_test_txn;
  int threshold;

  function new(virtual gz_bus_if vif, string name, int learn_threshold);
    super.new(name, vif, 200_000);
    threshold = learn_threshold;
    env.cfg.idle_cfg = 32'h0003_0000 | 32'(learn_threshold);
  endfunction

  virtual task body();
    bit [63:0] a;
    bit [63:0] b;
    bit [63:0] c;
    bit [63:0] d;
    bit [63:0] e;

    a = active(33, 0);
    b = active(33, 1);
    c = active(33, 2);
    d = active(33, 3);
    e = active(33, 4);
    configure();
    arm();
    if (threshold == 2) begin
      // I B B: B is learned by its second sample and the transaction is empty
      push_idle_samples(1);
      push_sym(b, 2);
      push_idle_samples(1);
      push_txn('{a, d, a, d}, '{1, 1, 1, 1});
      push_idle_samples(1);
      push_sym(e, 2);
      push_txn('{a, d}, '{1, 1});
      push_vec(e);
      push_idle_samples(1);
    end else begin
      push_idle_samples(1);
      push_sym(a, threshold - 1);
      push_vec(b);
      push_idle_samples(1);
      push_vec(b);
      push_sym(a, threshold);
      push_vec(c);
      push_vec(a);
      push_idle_samples(1);
      push_sym(d, threshold);
      push_idle_samples(1);
    end
    run_samples();
    cycles(40);
    disarm();

    if (threshold == 2) begin
      if (model_counter(CntEmpty) != 2)
        error($sformatf("the model counts %0d empty transactions, 2 sent", model_counter(CntEmpty)
              ));
      expect_entry("A D A D", 1'b0, '{a, d, a, d}, '{1, 1, 1, 1}, 3, 1);
    end else begin
      if (model_counter(CntEmpty) != 1)
        error($sformatf("the model counts %0d empty transactions, 1 sent", model_counter(CntEmpty)
              ));
      expect_entry("run one short of C", 1'b0, '{a, b}, '{threshold - 1, 1}, 3, 1);
      expect_entry("closed by learning", 1'b0, '{b}, '{1}, 1, 1);
      expect_entry("closed by a learned ID", 1'b0, '{c}, '{1}, 1, 1);
    end
    print_txn_counters(name);
    check_all();
  endtask
endclass

// IDLE GAPS
class gz_test_txn_gap extends gz_test_txn;
  function new(virtual gz_bus_if vif);
    super.new("txn_gap", vif, 200_000);
  endfunction

  virtual task body();
    bit [63:0] vecs[$];
    int lens[$];
    vecs = '{active(34, 0), active(34, 1), active(34, 2)};
    lens = '{1, 1, 1};
    configure();
    arm();
    for (int gap = 1; gap <= 40; gap++) begin
      push_idle_samples(gap);
      push_txn(vecs, lens);
    end
    push_idle_samples(1);
    run_samples();
    cycles(40);
    disarm();
    expect_entry("repeated at every gap", 1'b0, vecs, lens, 3, 40);
    if (model_counter(CntNew) != 1) error("the model does not count exactly one new transaction");
    print_txn_counters("txn_gap");
    check_all();
  endtask
endclass

// COLLIDING SIGNATURES, NARROW BUILD
class gz_test_txn_collide extends gz_test_txn;
  function new(virtual gz_bus_if vif);
    super.new("txn_collide", vif, 400_000);
  endfunction

  virtual task body();
    bit [63:0] base[$];
    bit [63:0] cand_vecs[$][$];
    int cand_lens[$][$];
    int by_signature[bit [43:0]][$];
    bit [43:0] chosen;
    int picks[$];
    bit [63:0] t_vecs[5][$];
    int t_lens[5][$];
    int expected[5];

    if (TxnSigBits >= 44) begin
      error("needs the narrow-signature build (tb_narrow.f)");
      return;
    end
    configure();
    base = '{active(40, 0), active(40, 1), active(40, 2)};
    learn_vectors(base);

    // short contents grouped by signature
    for (int length = 1; length <= 24; length++) begin
      for (int form = 0; form < 3; form++) begin
        bit [63:0] vecs[$];
        int lens[$];
        case (form)
          0: begin
            vecs = '{base[0]};
            lens = '{length};
          end
          1: begin
            vecs = '{base[0], base[1]};
            lens = '{1, length};
          end
          default: begin
            vecs = '{base[2], base[1]};
            lens = '{length, 2};
          end
        endcase
        cand_vecs.push_back(vecs);
        cand_lens.push_back(lens);
        by_signature[signature_of(vecs, lens)].push_back(cand_vecs.size() - 1);
      end
    end
    void'(by_signature.first(chosen));
    foreach (by_signature[s]) if (by_signature[s].size() > by_signature[chosen].size()) chosen = s;
    if (by_signature[chosen].size() < 5) begin
      error("fewer than five contents share a signature");
      return;
    end
    for (int i = 0; i < 5; i++) begin
      t_vecs[i]   = cand_vecs[by_signature[chosen][i]];
      t_lens[i]   = cand_lens[by_signature[chosen][i]];
      expected[i] = 0;
    end
    $display("five contents share signature 0x%0h", chosen);

    arm();
    push_idle_samples(3);

    // stored, then a late store
    push_txn(t_vecs[0], t_lens[0]);
    expected[0]++;
    push_idle_samples(200);
    push_txn(t_vecs[1], t_lens[1]);
    expected[1]++;
    push_idle_samples(300);

    // alternating
    for (int r = 0; r < 5; r++) begin
      push_txn(t_vecs[0], t_lens[0]);
      push_idle_samples(1);
      push_txn(t_vecs[1], t_lens[1]);
      push_idle_samples(1);
      expected[0]++;
      expected[1]++;
    end
    push_idle_samples(300);

    // one new colliding content back to back
    for (int r = 0; r < 3; r++) begin
      push_txn(t_vecs[2], t_lens[2]);
      push_idle_samples(1);
      expected[2]++;
    end
    push_idle_samples(300);

    // two new colliding contents back to back
    push_txn(t_vecs[3], t_lens[3]);
    push_idle_samples(1);
    push_txn(t_vecs[4], t_lens[4]);
    push_idle_samples(300);
    expected[3]++;
    expected[4]++;

    // every content once more, back to back
    for (int i = 4; i >= 0; i--) begin
      push_txn(t_vecs[i], t_lens[i]);
      push_idle_samples(1);
      expected[i]++;
    end
    push_idle_samples(300);
    run_samples();
    disarm();

    for (int i = 0; i < 5; i++) begin
      int tokens;
      int lens[$];
      lens   = t_lens[i];
      tokens = 0;
      foreach (lens[k]) tokens += (lens[k] == 1) ? 1 : 2;
      expect_entry($sformatf("colliding content %0d", i), 1'b0, t_vecs[i], t_lens[i], tokens,
                   expected[i]);
    end
    if (model_counter(CntLate) != 4)
      error($sformatf("the model counts %0d late stores, 4 expected", model_counter(CntLate)));
    print_txn_counters("txn_collide");
    check_all();
  endtask
endclass

// POOL FILL
class gz_test_txn_pool2048 extends gz_test_txn;
  function new(virtual gz_bus_if vif);
    super.new("txn_pool2048", vif, 2_000_000);
  endfunction

  virtual task body();
    int sent;
    bit [31:0] used;
    bit [31:0] free;
    bit [31:0] drops;

    configure();
    arm();
    sent = 0;

    // Some contents find their candidate sets and the stash full near the end, so new
    // contents are sent in batches until the model has placed 2,048.
    for (int a = 0; a < 16 && model.txn_used() < 2048; a++)
      for (int b = 0; b < 16 && model.txn_used() < 2048; b++)
        for (int c = 0; c < 16 && model.txn_used() < 2048; c++)
          for (int d = 0; d < 16 && model.txn_used() < 2048; d++) begin
            if (a == b || b == c || c == d || (a == c && b == d)) continue;
            push_idle_samples(1);
            push_txn('{active(50, a), active(50, b), active(50, c), active(50, d)}, '{1, 1, 1, 1});
            sent++;
            if (sent % 32 == 0) run_samples();
          end
    push_idle_samples(1);
    run_samples();
    cycles(40);
    disarm();

    read(RegTxnUsed, used);
    read(RegPoolFree, free);
    read_counter(CntDropDir, drops);
    $display("FIGURE: txn_pool2048 transactions sent %0d, stored %0d, pool free %0d, DROP_DIR %0d",
             sent, used, free, drops);
    if (model.txn_used() != 2048) error($sformatf("the model places %0d", model.txn_used()));
    print_txn_counters("txn_pool2048");
    check_txn_tables(1'b1);
    pop_events();
    check_counters();
  endtask
endclass

// DROPS
class gz_test_txn_drops extends gz_test_txn;
  function new(virtual gz_bus_if vif);
    super.new("txn_drops", vif, 1_000_000);
  endfunction

  virtual task body();
    bit [63:0] long_vecs[$];
    int long_lens[$];
    bit [63:0] short_vec;
    int short_index;
    bit [31:0] jobq;
    bit [31:0] ring;

    configure();
    cycle_syms(51, 256, long_vecs, long_lens);
    short_vec = active(52, 0);

    // JOB QUEUE: short compares queue behind a 64-step compare
    arm();
    push_idle_samples(2);
    push_txn(long_vecs, long_lens);
    push_idle_samples(100);
    push_vec(short_vec);
    push_idle_samples(100);
    push_txn(long_vecs, long_lens);
    for (int i = 0; i < 40; i++) begin
      push_idle_samples(1);
      push_vec(short_vec);
    end
    push_idle_samples(200);
    run_samples();
    disarm();
    short_index = entry_of(1'b0, '{short_vec}, '{1});
    read_counter(CntDropJobq, jobq);
    read_counter(CntDropRing, ring);
    model.settle_timing_drops(short_index, jobq, ring);
    $display("FIGURE: txn_drops job queue drops %0d of 40 short closes behind a 256-token compare",
             jobq);
    if (jobq == 0) error("no job queue drop behind a 64-step compare and 40 closes in 80 cycles");
    if (ring != 0) error($sformatf("%0d ring drops in the job queue phase", ring));
    pop_events();

    // POOL: 256-token contents until the pool is short, then one-chunk contents
    arm();
    for (int i = 0; i < 32; i++) begin
      bit [63:0] vecs[$];
      int lens[$];
      cycle_syms(53, 256, vecs, lens, 1 + i % 10, i / 10);
      push_idle_samples(2);
      push_txn(vecs, lens);
    end
    for (int i = 0; i < 70; i++) begin
      push_idle_samples(1);
      push_vec(active(54, i));
    end
    push_idle_samples(2);
    run_samples();
    cycles(40);
    disarm();
    if (model_counter(CntDropPool) == 0) error("the stimulus does not exhaust the pool");
    for (int i = 0; i < 2; i++)
      $display(
          "one-chunk content %0d: ID %0d, entry %0d",
          i,
          id_of(
              active(54, i)
          ),
          entry_of(
              1'b0, '{active(54, i)}, '{1}
          )
      );
    for (int i = 0; i < CycleSet; i++)
      $display("long-content vector %0d: ID %0d", i, id_of(active(53, i)));
    if (model.pool_free() != 0) error("the model leaves pool chunks free");
    print_txn_counters("txn_drops");
    check_all();
  endtask
endclass

// DIRECTORY FULL, NARROW BUILD
class gz_test_txn_drops_dir extends gz_test_txn;
  function new(virtual gz_bus_if vif);
    super.new("txn_drops_dir", vif, 1_000_000);
    env.cfg.evt_enable = 32'hE0;  // matcher sources only, so the 64 FIFO entries hold them
  endfunction

  virtual task body();
    bit [63:0] base[$];
    bit [63:0] cycle_vecs[$];
    int lens_unused[$];
    int by_signature[bit [43:0]][$];
    bit [43:0] chosen;
    bit [63:0] run_vecs[$];
    int run_lens[$];
    bit found;

    if (TxnSigBits >= 44) begin
      error("needs the narrow-signature build (tb_narrow.f)");
      return;
    end
    configure();
    for (int v = 0; v < 8; v++) base.push_back(active(60, v));
    cycle_syms(61, CycleSet, cycle_vecs, lens_unused);
    cycle_vecs = {base, cycle_vecs};
    learn_vectors(cycle_vecs);

    // one-symbol contents of one signature: one store, 31 late stores, then no room
    for (int v = 0; v < 8; v++)
      for (int length = 1; length <= 120; length++)
        by_signature[signature_of('{base[v]}, '{length})].push_back(v * 1000 + length);
    void'(by_signature.first(chosen));
    foreach (by_signature[s]) if (by_signature[s].size() > by_signature[chosen].size()) chosen = s;
    if (by_signature[chosen].size() < 34) begin
      error("fewer than 34 contents share a signature");
      return;
    end

    // a runaway with the same signature misses and finds no room at the decision
    found = 1'b0;
    for (int v = 0; v < 8 && !found; v++)
      for (int first = 1; first <= 64 && !found; first++) begin
        bit [63:0] stored[$];
        int stored_lens[$];
        int tokens;
        run_vecs = '{base[v]};
        run_lens = '{first};
        cycle_syms(61, 300, run_vecs, run_lens);
        tokens = 0;
        foreach (run_vecs[i]) begin
          tokens += (run_lens[i] == 1) ? 1 : 2;
          if (tokens > TokenMax) break;
          stored.push_back(run_vecs[i]);
          stored_lens.push_back(run_lens[i]);
        end
        if (signature_of(stored, stored_lens) == chosen) found = 1'b1;
      end
    if (!found) error("no runaway of the chosen signature");

    arm();
    push_idle_samples(3);
    for (int i = 0; i < 34; i++) begin
      int code;
      code = by_signature[chosen][i];
      push_sym(base[code/1000], code % 1000);
      push_idle_samples(600);
    end
    if (found) begin
      push_txn(run_vecs, run_lens);
      push_idle_samples(300);
    end
    run_samples();
    disarm();

    if (model_counter(CntDropDir) != (found ? 3 : 2))
      error($sformatf("the model counts %0d directory drops", model_counter(CntDropDir)));
    print_txn_counters("txn_drops_dir");
    check_all();
  endtask
endclass

// RING OVERFLOW, NARROW BUILD
// Eight 256-token contents share their first 254 symbols and their signature, so every
// failed compare walks all 64 steps. Closes of the entry searched last arrive faster than
// the engine retires them, and the ring fills before the job queue.
class gz_test_txn_drops_ring extends gz_test_txn;
  localparam int Entries = 8;

  function new(virtual gz_bus_if vif);
    super.new("txn_drops_ring", vif, 2_000_000);
    env.cfg.evt_enable = 32'hE0;
  endfunction

  virtual task body();
    bit [63:0] prefix[$];
    int prefix_lens[$];
    bit [63:0] tails[$];
    int by_signature[bit [43:0]][$];
    bit [43:0] chosen;
    bit [63:0] e_vecs[Entries][$];
    int e_lens[Entries][$];
    int last;
    int last_order;
    bit [31:0] jobq;
    bit [31:0] ring;
    int closes;

    if (TxnSigBits >= 44) begin
      error("needs the narrow-signature build (tb_narrow.f)");
      return;
    end
    configure();
    cycle_syms(64, 254, prefix, prefix_lens);
    for (int v = 0; v < 4; v++) tails.push_back(active(65, v));
    begin
      bit [63:0] known[$];
      int unused[$];
      cycle_syms(64, CycleSet, known, unused);
      known = {known, tails};
      learn_vectors(known);
    end

    // tails of two tokens keep every content at exactly 256 tokens
    for (int v = 0; v < 4; v++)
      for (int length = 2; length <= 60; length++) begin
        bit [63:0] vecs[$];
        int lens[$];
        vecs = prefix;
        lens = prefix_lens;
        vecs.push_back(tails[v]);
        lens.push_back(length);
        by_signature[signature_of(vecs, lens)].push_back(v * 1000 + length);
      end
    void'(by_signature.first(chosen));
    foreach (by_signature[s]) if (by_signature[s].size() > by_signature[chosen].size()) chosen = s;
    if (by_signature[chosen].size() < Entries) begin
      error("fewer than eight 256-token contents share a signature");
      return;
    end
    for (int i = 0; i < Entries; i++) begin
      int code;
      code = by_signature[chosen][i];
      e_vecs[i] = prefix;
      e_lens[i] = prefix_lens;
      e_vecs[i].push_back(tails[code/1000]);
      e_lens[i].push_back(code % 1000);
    end

    // one store and seven late stores, each given time for its search
    arm();
    push_idle_samples(3);
    for (int i = 0; i < Entries; i++) begin
      push_txn(e_vecs[i], e_lens[i]);
      push_idle_samples(1500);
    end
    run_samples();

    // the entry last in bank and way order pays for every other compare
    last = 0;
    last_order = -1;
    for (int i = 0; i < Entries; i++) begin
      int index;
      int order;
      index = entry_of(1'b0, e_vecs[i], e_lens[i]);
      order = (index >= 2048) ? index - 2048 + 16 : (index / 512) * 4 + index % 4;
      if (index >= 0 && order > last_order) begin
        last_order = order;
        last = i;
      end
    end
    closes = 30;
    for (int r = 0; r < closes; r++) begin
      push_txn(e_vecs[last], e_lens[last]);
      push_idle_samples(1);
    end
    push_idle_samples(30_000);
    run_samples();
    disarm();

    read_counter(CntDropJobq, jobq);
    read_counter(CntDropRing, ring);
    model.settle_timing_drops(entry_of(1'b0, e_vecs[last], e_lens[last]), jobq, ring);
    $display("FIGURE: txn_drops_ring ring drops %0d, job queue drops %0d of %0d closes", ring,
             jobq, closes);
    if (ring == 0) error("no ring drop while eight 64-step compares follow every close");
    print_txn_counters("txn_drops_ring");
    check_all();
  endtask
endclass

// ONE DIRECTORY SET IN EVERY BANK
class gz_test_txn_sameset extends gz_test_txn;
  function new(virtual gz_bus_if vif);
    super.new("txn_sameset", vif, 300_000);
  endfunction

  function int set_tuple(bit [43:0] signature);
    int tuple;
    tuple = 0;
    for (int b = 0; b < 4; b++) tuple |= model.txn.dir.set_of(b, 64'(signature)) << (7 * b);
    return tuple;
  endfunction

  virtual task body();
    bit [63:0] vecs[$];
    int ids[64];
    int seen[int];
    int first_code;
    int second_code;
    bit [63:0] t_vecs[2][$];
    int t_lens[2][$];
    bit found;

    configure();
    for (int i = 0; i < 64; i++) vecs.push_back(active(70, i));
    learn_vectors(vecs);
    foreach (ids[i]) ids[i] = id_of(vecs[i]);

    // two-symbol contents of at most eight samples, first pair with equal sets wins
    found = 1'b0;
    for (int a = 0; a < 64 && !found; a++)
      for (int b = 0; b < 64 && !found; b++) begin
        if (a == b) continue;
        for (int la = 1; la <= 4 && !found; la++)
        for (int lb = 1; lb <= 4 && !found; lb++) begin
          bit [43:0] h;
          int tuple;
          int code;
          h = model.txn.signature_step('0, ids[a], la);
          h = model.txn.signature_step(h, ids[b], lb);
          tuple = set_tuple(h);
          code = ((a * 64 + b) * 4 + la - 1) * 4 + lb - 1;
          if (seen.exists(tuple)) begin
            first_code = seen[tuple];
            second_code = code;
            found = 1'b1;
          end else begin
            seen[tuple] = code;
          end
        end
      end
    if (!found) begin
      error("no two short contents share their four directory sets");
      return;
    end
    foreach (t_vecs[t]) begin
      int code;
      code = (t == 0) ? first_code : second_code;
      t_vecs[t] = '{vecs[code/1024], vecs[(code/16)%64]};
      t_lens[t] = '{(code / 4) % 4 + 1, code % 4 + 1};
    end
    $display("contents with sets 0x%07h after %0d candidates", set_tuple(
             signature_of(t_vecs[0], t_lens[0])), seen.num());

    arm();
    push_idle_samples(2);
    for (int r = 0; r < 3; r++) begin
      push_txn(t_vecs[0], t_lens[0]);
      push_idle_samples(1);
      push_txn(t_vecs[1], t_lens[1]);
      push_idle_samples(r == 0 ? 1 : 40);
    end
    run_samples();
    cycles(40);
    disarm();
    for (int t = 0; t < 2; t++) begin
      int tokens;
      int lens[$];
      lens   = t_lens[t];
      tokens = 0;
      foreach (lens[k]) tokens += (lens[k] == 1) ? 1 : 2;
      expect_entry($sformatf("same-set content %0d", t), 1'b0, t_vecs[t], t_lens[t], tokens, 3);
    end
    print_txn_counters("txn_sameset");
    check_all();
  endtask
endclass

// DRAIN, CLEAR AND RE-ARM
class gz_test_txn_drain extends gz_test_txn;
  function new(virtual gz_bus_if vif);
    super.new("txn_drain", vif, 600_000);
  endfunction

  task round(ref bit [63:0] long_vecs[$], ref int long_lens[$], ref bit [63:0] short_vecs[$],
             ref int short_lens[$]);
    longint start_edge;
    arm();
    push_idle_samples(2);
    push_txn(long_vecs, long_lens);
    push_idle_samples(1);
    push_txn(short_vecs, short_lens);
    push_idle_samples(1);
    while (env.bus.queue.size() != 0) cycles(1);
    command(CmdDisarm);
    start_edge = vif.edges;
    wait_not_draining();
    $display("FIGURE: txn_drain DISARMED seen %0d cycles after DISARM", vif.edges - start_edge);
  endtask

  virtual task body();
    bit [63:0] long_vecs[$];
    int long_lens[$];
    bit [63:0] short_vecs[$];
    int short_lens[$];

    cycle_syms(80, 256, long_vecs, long_lens);
    short_vecs = '{active(81, 0), active(81, 1), active(81, 2), active(81, 3)};
    short_lens = '{1, 1, 1, 1};
    configure();

    // both stores complete when DISARMED is seen
    round(long_vecs, long_lens, short_vecs, short_lens);
    read_check(RegTxnUsed);
    read_check(RegPoolFree);
    expect_entry("256 tokens", 1'b0, long_vecs, long_lens, TokenMax, 1);
    expect_entry("4 tokens", 1'b0, short_vecs, short_lens, 4, 1);
    check_txn_tables(1'b0);
    pop_events();
    clear();

    // CLEAR at once after DISARMED leaves an empty directory
    round(long_vecs, long_lens, short_vecs, short_lens);
    clear();
    if (model.txn_used() != 0) error("the model holds entries after CLEAR");
    check_txn_tables(1'b1);

    // new again after the CLEAR
    round(long_vecs, long_lens, short_vecs, short_lens);
    expect_entry("256 tokens after CLEAR", 1'b0, long_vecs, long_lens, TokenMax, 1);
    expect_entry("4 tokens after CLEAR", 1'b0, short_vecs, short_lens, 4, 1);
    if (model_counter(CntNew) != 2) error("the model does not count both as new after CLEAR");
    print_txn_counters("txn_drain");
    check_all();
  endtask
endclass

// IDLE AND ACTIVE VECTORS ON THE OVERFLOW ID
class gz_test_txn_ovf_idle extends gz_test_txn;
  function new(virtual gz_bus_if vif);
    super.new("txn_ovf_idle", vif, 300_000);
  endfunction

  virtual task body();
    gz_dict_collider collider;
    bit [63:0] keys[$];
    bit [63:0] fill[$];
    bit [63:0] idle_vec;
    bit [63:0] x;
    bit [63:0] a;
    bit [63:0] b;
    bit [63:0] j;
    int idle_lengths[$];

    idle_vec = 64'h1234_5678_9ABC_DE00;
    a = active(90, 0);
    b = active(90, 1);
    j = 64'h0000_0000_0000_0100;
    collider = new();
    collider.keys(idle_vec, 400, keys);
    x = '0;
    foreach (keys[i]) begin
      if (keys[i][7:0] == 8'h00) continue;
      if (x == '0) x = keys[i];
      else if (fill.size() < 32) fill.push_back(keys[i]);
    end
    if (fill.size() < 32) begin
      error("too few colliding keys");
      return;
    end

    // A, B and J take IDs; 32 keys fill the candidate sets of I and X and the stash
    configure();
    keys = {a, b, fill, j};
    learn_vectors(keys);
    if (model.state_index(
            idle_vec
        ) >= 0 || model.dict.can_insert(
            idle_vec
        ) || model.dict.can_insert(
            x
        ) || model.state_index(
            j
        ) < 0)
      error("the fill does not leave I and X without a place");

    arm();
    idle_lengths = '{1, 3, 2, 5, 4, 1, 2};
    foreach (idle_lengths[i]) begin
      push_sym(idle_vec, idle_lengths[i]);
      push_vec(x);
      push_vec(b);
      push_vec(j);
    end
    for (int r = 0; r < 2; r++) begin
      push_vec(j);
      push_vec(a);
      push_vec(x);
      push_vec(idle_vec);
    end
    push_vec(j);
    run_samples();
    cycles(40);
    disarm();

    expect_entry("X B", 1'b0, '{x, b}, '{1, 1}, 2, idle_lengths.size());
    expect_entry("A X", 1'b0, '{a, x}, '{1, 1}, 2, 2);
    if (model.txn_used() != 2) error("the model stores other transactions");
    print_txn_counters("txn_ovf_idle");
    check_all();
  endtask
endclass
