// Top-level tests of matcher ordering: colliding bursts, a full job queue and mixed closes.

class gz_txn_content;
  bit [63:0] vecs[$];
  int lens[$];
  bit [43:0] signature;
  int samples;
  int tokens;
  int sent;  // closes pushed in this round
  int dropped;  // of them, closes declared as dropped
endclass

// MATCHER ORDER AND DUPLICATES, NARROW BUILD
// A late store takes its place when the engine reaches the job, and the model places it
// before the next new signature unless the test has timed that close ahead of it. With
// gaps of up to 8 idle samples neither order is certain, so new signatures open a burst
// and every burst is drained before the next one.
class gz_test_txn_matcher extends gz_test_txn;
  localparam int Family = 90;
  localparam int LongFamily = 91;
  localparam int Vectors = 10;
  localparam int PerSignature = 5;
  localparam int Rounds = 3;
  localparam int Bursts = 10;
  localparam int BurstMax = 15;  // one job below the 16 that fill the queue
  localparam int GapMax = 8;
  localparam int FreshMax = 3;
  localparam int Accepted = 14;  // closes after the long one that always find room
  localparam int Uncertain = 2;  // closes dropped only if the running job counts as waiting
  localparam int DropWindow = 56;  // samples after the long close, inside its 64 steps
  localparam int DrainLimit = 20_000;

  gz_txn_content contents[$];
  gz_txn_content long_content;
  int queue_drops;
  int uncertain_drops;
  int bursts_sent;
  int gaps_seen[GapMax+1];

  function new(virtual gz_bus_if vif, string test_name = "txn_matcher");
    super.new(test_name, vif, 3_000_000);
    env.cfg.evt_enable  = 32'hE0;  // matcher sources only, popped after every burst
    env.cfg.trig_enable = 32'h20;  // new transactions alone drive trig_o
  endfunction

  // CONTENTS
  function gz_txn_content make_content(bit [63:0] vecs[$], int lens[$]);
    gz_txn_content content;
    content = new();
    content.vecs = vecs;
    content.lens = lens;
    content.signature = signature_of(vecs, lens);
    content.samples = 0;
    content.tokens = 0;
    foreach (lens[i]) begin
      content.samples += lens[i];
      content.tokens += (lens[i] == 1) ? 1 : 2;
    end
    return content;
  endfunction

  // Short contents of one or two symbols, at most PerSignature of each signature, and
  // none with the signature of the long content.
  function void build_contents();
    gz_txn_content all[$];
    int per_signature[bit [43:0]];
    bit [63:0] vecs[$];
    int lens[$];

    vecs.delete();
    lens.delete();
    cycle_syms(LongFamily, TokenMax, vecs, lens);
    long_content = make_content(vecs, lens);

    for (int v = 0; v < Vectors; v++)
      for (int length = 1; length <= 3; length++)
        all.push_back(make_content('{active(Family, v)}, '{length}));
    for (int a = 0; a < Vectors; a++)
      for (int b = 0; b < Vectors; b++)
        for (int length = 1; length <= 2; length++)
          if (a != b) all.push_back(make_content('{active(Family, a), active(Family, b)},
                                                 '{1, length}));
    all.shuffle();

    contents.delete();
    foreach (all[i]) begin
      bit [43:0] signature;
      signature = all[i].signature;
      if (signature == long_content.signature) continue;
      if (!per_signature.exists(signature)) per_signature[signature] = 0;
      if (per_signature[signature] >= PerSignature) continue;
      per_signature[signature]++;
      contents.push_back(all[i]);
    end
    $display("%0d short contents over %0d signatures, long content signature 0x%0h",
             contents.size(), per_signature.num(), long_content.signature);
  endfunction

  function bit is_stored(gz_txn_content content);
    return entry_of(1'b0, content.vecs, content.lens) >= 0;
  endfunction

  function bit signature_present(bit [43:0] signature);
    gz_txn_entry entry;
    foreach (model.txn.entries[i]) begin
      entry = model.txn.entries[i];
      if (entry.signature == signature && !entry.runaway) return 1'b1;
    end
    return 1'b0;
  endfunction

  // One content of the kind asked for, or null when there is none
  function gz_txn_content pick(string kind, int samples_max, ref bit [43:0] burst_signatures[$],
                               ref gz_txn_content burst[$]);
    gz_txn_content choices[$];
    foreach (contents[i]) begin
      gz_txn_content content;
      bit present;
      content = contents[i];
      if (content.samples > samples_max) continue;
      present = signature_present(content.signature) ||
          (content.signature inside {burst_signatures});
      case (kind)
        "fresh": if (!present) choices.push_back(content);
        "known": if (is_stored(content)) choices.push_back(content);
        "collide": if (present && !is_stored(content)) choices.push_back(content);
        default: foreach (burst[j]) if (burst[j] == content) choices.push_back(content);
      endcase
    end
    if (choices.size() == 0) return null;
    return choices[$urandom_range(choices.size()-1)];
  endfunction

  // A mixed close after the fresh ones of a burst
  function gz_txn_content pick_mixed(int samples_max, ref bit [43:0] burst_signatures[$],
                                     ref gz_txn_content burst[$]);
    gz_txn_content content;
    string kinds[$] = '{"known", "collide", "repeat"};
    kinds.shuffle();
    foreach (kinds[i]) begin
      content = pick(kinds[i], samples_max, burst_signatures, burst);
      if (content != null) return content;
    end
    return pick("fresh", samples_max, burst_signatures, burst);
  endfunction

  function void push_close(gz_txn_content content, int gap);
    push_txn(content.vecs, content.lens);
    push_idle_samples(1 + gap);
    content.sent++;
  endfunction

  // DRAIN
  // Every close is decided and every compare done once the outcome counters sum to the
  // model's. The margin after it covers the count write of the last store.
  function longint outcome_sum(bit [31:0] counters[10]);
    longint sum;
    sum = 0;
    foreach (counters[i])
      if (i != CntEmpty && i != CntAbandon && i != CntRunaway) sum += longint'(counters[i]);
    return sum;
  endfunction

  task wait_matcher(string what);
    bit [31:0] seen[10];
    bit [31:0] expected[10];
    longint start_edge;
    start_edge = vif.edges;
    model.settle_matcher();
    foreach (expected[i]) expected[i] = model.txn.counters[i];
    forever begin
      for (int i = 0; i < 10; i++) read_counter(i, seen[i]);
      if (outcome_sum(seen) == outcome_sum(expected)) break;
      if (vif.edges - start_edge > longint'(DrainLimit)) begin
        error($sformatf("%s: matcher outcomes %0d, expected %0d, after %0d cycles", what,
                        outcome_sum(seen), outcome_sum(expected), DrainLimit));
        break;
      end
      cycles(16);
    end
    cycles(32);
  endtask

  // BURSTS
  task burst();
    gz_txn_content burst_contents[$];
    bit [43:0] burst_signatures[$];
    int closes;
    int fresh;

    closes = $urandom_range(BurstMax, 6);
    fresh  = $urandom_range(FreshMax);
    for (int i = 0; i < closes; i++) begin
      gz_txn_content content;
      int gap;
      content = null;
      if (i < fresh) content = pick("fresh", 8, burst_signatures, burst_contents);
      if (content == null) begin
        fresh = 0;
        content = pick_mixed(8, burst_signatures, burst_contents);
      end
      if (content == null) break;
      gap = $urandom_range(GapMax);
      gaps_seen[gap]++;
      push_close(content, gap);
      burst_contents.push_back(content);
      if (!(content.signature inside {burst_signatures}))
        burst_signatures.push_back(content.signature);
    end
    push_idle_samples(4);
    run_samples();
    wait_matcher("burst");
    pop_events();
    bursts_sent++;
  endtask

  // One signature at one gap: a new content twice, a colliding content twice, the first
  // again, a second colliding content, then both colliding contents again
  task gap_burst(int gap);
    gz_txn_content burst_contents[$];
    bit [43:0] burst_signatures[$];
    gz_txn_content first;
    gz_txn_content colliding[$];
    gz_txn_content order[$];

    first = pick("fresh", 8, burst_signatures, burst_contents);
    if (first == null) begin
      error($sformatf("gap %0d: no new signature left", gap));
      return;
    end
    foreach (contents[i])
      if (contents[i] != first && contents[i].signature == first.signature &&
          !is_stored(contents[i]))
        colliding.push_back(contents[i]);
    if (colliding.size() < 2) begin
      $display("gap %0d: signature 0x%0h has %0d colliding contents", gap, first.signature,
               colliding.size());
      colliding.push_back(first);
      colliding.push_back(first);
    end
    order = '{first, first, colliding[0], colliding[0], first, colliding[1], colliding[0],
              colliding[1]};
    foreach (order[i]) begin
      push_close(order[i], gap);
      gaps_seen[gap]++;
    end
    push_idle_samples(4);
    run_samples();
    wait_matcher($sformatf("gap %0d burst", gap));
    pop_events();
    bursts_sent++;
  endtask

  // Closes of one signature only, so that every close compares and most search
  task collide_burst();
    gz_txn_content burst_contents[$];
    bit [43:0] burst_signatures[$];
    gz_txn_content known;
    gz_txn_content family[$];
    int closes;

    known = pick("known", 8, burst_signatures, burst_contents);
    if (known == null) return;
    foreach (contents[i])
      if (contents[i].signature == known.signature) family.push_back(contents[i]);
    closes = $urandom_range(BurstMax, 8);
    for (int i = 0; i < closes; i++) begin
      int gap;
      gap = $urandom_range(GapMax);
      gaps_seen[gap]++;
      push_close(family[$urandom_range(family.size()-1)], gap);
    end
    push_idle_samples(4);
    run_samples();
    wait_matcher("colliding burst");
    pop_events();
    bursts_sent++;
  endtask

  // A 256-token close, whose compare takes 64 engine steps, then back-to-back closes that
  // fill the job queue behind it. Closes after the sixteenth and inside the drop window are
  // dropped; the two before it may be, so they are closes of one known content.
  task queue_burst();
    gz_txn_content burst_contents[$];
    bit [43:0] burst_signatures[$];
    gz_txn_content known;
    int position;
    int close_number;
    int declared;
    int jobq_before;
    bit [31:0] jobq;
    bit [31:0] ring;

    known = pick("known", 2, burst_signatures, burst_contents);
    if (known == null || !is_stored(long_content)) begin
      error("queue burst: no stored one-sample content or long content");
      return;
    end
    jobq_before = model_counter(CntDropJobq);
    close_number = model.txn.closes;
    push_close(long_content, 0);
    close_number++;
    position = 0;
    declared = 0;

    for (int i = 1; ; i++) begin
      gz_txn_content content;
      if (i <= Accepted) begin
        content = null;
        if (i <= 2) content = pick("fresh", 1, burst_signatures, burst_contents);
        if (content == null) content = pick_mixed(1, burst_signatures, burst_contents);
      end else if (i <= Accepted + Uncertain) begin
        content = known;
      end else begin
        string kinds[4] = '{"fresh", "known", "collide", "repeat"};
        content = pick(kinds[$urandom_range(3)], 2, burst_signatures, burst_contents);
        if (content == null) content = pick_mixed(2, burst_signatures, burst_contents);
      end
      if (content == null) begin
        error("queue burst: no content to send");
        break;
      end
      if (i > Accepted + Uncertain && position + content.samples + 1 > DropWindow) break;
      push_close(content, 0);
      position += content.samples + 1;
      if (i > Accepted + Uncertain) begin
        model.txn.expect_drop(close_number, CntDropJobq);
        content.dropped++;
        declared++;
      end
      close_number++;
      burst_contents.push_back(content);
      if (!(content.signature inside {burst_signatures}))
        burst_signatures.push_back(content.signature);
    end
    if (declared < 3) error($sformatf("queue burst: only %0d closes in the drop window", declared));
    push_idle_samples(4);
    run_samples();
    wait_matcher("queue burst");

    // DROP_JOBQ may exceed the declared drops by the closes of the known content
    read_counter(CntDropJobq, jobq);
    read_counter(CntDropRing, ring);
    if (int'(jobq) < model_counter(CntDropJobq))
      error($sformatf("DROP_JOBQ %0d, at least %0d expected", jobq, model_counter(CntDropJobq)));
    else if (int'(jobq) > model_counter(CntDropJobq) + Uncertain)
      error($sformatf("DROP_JOBQ %0d, at most %0d expected", jobq,
                      model_counter(CntDropJobq) + Uncertain));
    else if (ring != 0) error($sformatf("DROP_RING %0d, none expected", ring));
    else begin
      uncertain_drops += int'(jobq) - model_counter(CntDropJobq);
      known.dropped += int'(jobq) - model_counter(CntDropJobq);
      model.settle_timing_drops(entry_of(1'b0, known.vecs, known.lens), jobq, ring);
    end
    queue_drops += int'(jobq) - jobq_before;
    pop_events();
  endtask

  // ROUND
  // A round learns the vectors, arms and stores the long content first
  task open_round(output bit [31:0] merged_before, output int rises_before);
    bit [63:0] learned[$];

    for (int v = 0; v < Vectors; v++) learned.push_back(active(Family, v));
    for (int v = 0; v < CycleSet; v++) learned.push_back(active(LongFamily, v));
    learn_vectors(learned);
    build_contents();

    arm();
    read(RegTrigMerged, merged_before);
    rises_before = env.mon.triggers_checked;
    push_idle_samples(3);
    push_close(long_content, 400);
    run_samples();
    wait_matcher("long store");
  endtask

  task close_round(string name, int number, bit [31:0] merged_before, int rises_before);
    bit [31:0] merged;
    bit [31:0] stored;

    disarm();

    // one trigger or one merge for every new transaction
    read(RegTrigMerged, merged);
    read_counter(CntNew, stored);
    if (int'(stored) != (env.mon.triggers_checked - rises_before) + int'(merged - merged_before))
      error($sformatf("round %0d: TXN_NEW %0d, trig_o rose %0d times and merged %0d", number,
                      stored, env.mon.triggers_checked - rises_before, merged - merged_before));
    foreach (contents[i])
      if (contents[i].sent != 0 && is_stored(contents[i]))
        expect_stored(contents[i]);
    expect_stored(long_content);
    print_txn_counters($sformatf("%s round %0d", name, number));
    check_txn_tables(1'b0);
    check_counters();
    clear();
  endtask

  task round(int number);
    bit [31:0] merged_before;
    int rises_before;

    open_round(merged_before, rises_before);
    for (int gap = 0; gap <= GapMax; gap++) gap_burst(gap);
    for (int b = 0; b < Bursts; b++) begin
      if (b % 3 == 2) collide_burst();
      else burst();
      if (b == Bursts / 2) queue_burst();
    end
    close_round("txn_matcher", number, merged_before, rises_before);
  endtask

  // The model must count every close of the content that was not dropped
  function void expect_stored(gz_txn_content content);
    int index;
    gz_txn_entry entry;
    index = entry_of(1'b0, content.vecs, content.lens);
    if (!model.get_dir(index, entry)) return;
    if (entry.tokens.size() != content.tokens ||
        int'(entry.count) != content.sent - content.dropped)
      error($sformatf("entry %0d: %0d tokens with count %0d, built for %0d tokens and %0d closes",
                      index, entry.tokens.size(), entry.count, content.tokens,
                      content.sent - content.dropped));
  endfunction

  virtual task body();
    if (TxnSigBits >= 44) begin
      error("needs the narrow-signature build (tb_narrow.f)");
      return;
    end
    configure();
    for (int r = 0; r < Rounds; r++) round(r);
    $display("FIGURE: txn_matcher bursts %0d, job queue drops %0d (%0d of the uncertain closes)",
             bursts_sent, queue_drops, uncertain_drops);
    $display("gaps after the closing sample, 0 to %0d: %p", GapMax, gaps_seen);
    check_all();
  endtask
endclass

// LATE STORES BEHIND NEW SIGNATURES, NARROW BUILD
// Each burst opens with the known 256-token content, whose compare takes 64 engine steps.
// Every close after it ends within Window samples, so it is decided while that compare
// runs, and every new signature of the burst takes its place ahead of the late stores of
// the colliding closes queued before it.
class gz_test_txn_late_order extends gz_test_txn_matcher;
  localparam int Window = 44;  // samples after the long close, 20 cycles inside its 64 steps
  localparam int LateBursts = 6;
  localparam int LateRounds = 4;
  localparam int Seeds = 6;

  int new_after_collide;  // bursts with a new signature behind a queued colliding close
  int repeat_waiting;  // closes of a content whose late store was still waiting
  int late_total;
  int new_total;

  function new(virtual gz_bus_if vif);
    super.new(vif, "txn_late_order");
  endfunction

  // New signatures stored one at a time, so that colliding contents exist
  task seed_signatures();
    gz_txn_content burst_contents[$];
    bit [43:0] burst_signatures[$];
    for (int i = 0; i < Seeds; i++) begin
      gz_txn_content content;
      content = pick("fresh", 8, burst_signatures, burst_contents);
      if (content == null) break;
      push_close(content, 8);
      burst_signatures.push_back(content.signature);
    end
    push_idle_samples(4);
    run_samples();
    wait_matcher("seed");
  endtask

  task late_burst(int number);
    gz_txn_content burst_contents[$];
    bit [43:0] burst_signatures[$];
    string waiting[$];
    string fresh[$];
    string kinds[$];
    int position;
    int close_number;
    int late_before;
    int new_before;
    bit collided;
    bit counted;

    late_before = model_counter(CntLate);
    new_before = model_counter(CntNew);
    close_number = model.txn.closes;
    push_close(long_content, 0);
    close_number++;

    // a colliding close, a new signature behind it, then any mix
    kinds = '{"collide", "fresh"};
    for (int i = 0; i < 14; i++) begin
      string choices[5] = '{"collide", "fresh", "known", "repeat", "collide"};
      kinds.push_back(choices[$urandom_range(4)]);
    end
    position = 0;
    collided = 1'b0;
    counted = 1'b0;
    foreach (kinds[i]) begin
      gz_txn_content content;
      string key;
      int gap;
      bit present;
      content = pick(kinds[i], 2, burst_signatures, burst_contents);
      if (content == null) content = pick_mixed(2, burst_signatures, burst_contents);
      if (content == null) break;
      gap = $urandom_range(1);
      if (position + content.samples + 1 + gap > Window) break;

      key = content_of(1'b0, content.vecs, content.lens);
      present = signature_present(content.signature) ||
          (content.signature inside {burst_signatures});
      if (key inside {waiting}) begin
        repeat_waiting++;
      end else if (!present) begin
        fresh.push_back(key);
        if (collided && !counted) new_after_collide++;
        if (collided) counted = 1'b1;
      end else if (!(key inside {fresh}) && !is_stored(content)) begin
        waiting.push_back(key);
        collided = 1'b1;
      end

      model.txn.expect_store_ahead(close_number);
      push_close(content, gap);
      position += content.samples + 1 + gap;
      close_number++;
      burst_contents.push_back(content);
      if (!(content.signature inside {burst_signatures}))
        burst_signatures.push_back(content.signature);
    end
    push_idle_samples(4);
    run_samples();
    wait_matcher($sformatf("late burst %0d", number));
    pop_events();
    late_total += model_counter(CntLate) - late_before;
    new_total += model_counter(CntNew) - new_before;
    bursts_sent++;
  endtask

  task late_round(int number);
    bit [31:0] merged_before;
    int rises_before;

    open_round(merged_before, rises_before);
    seed_signatures();
    for (int b = 0; b < LateBursts; b++) late_burst(b);
    close_round("txn_late_order", number, merged_before, rises_before);
  endtask

  virtual task body();
    if (TxnSigBits >= 44) begin
      error("needs the narrow-signature build (tb_narrow.f)");
      return;
    end
    configure();
    for (int r = 0; r < LateRounds; r++) late_round(r);
    if (new_after_collide == 0) error("no new signature was decided behind a colliding close");
    if (repeat_waiting == 0) error("no close of a content whose late store was waiting");
    $display("FIGURE: txn_late_order bursts %0d, new signatures behind a queued collision %0d",
             bursts_sent, new_after_collide);
    $display("FIGURE: txn_late_order late stores %0d, new stores %0d, closes of waiting contents %0d",
             late_total, new_total, repeat_waiting);
    check_all();
  endtask
endclass
