// Unit testbench for the transition recorder.
module tb_trans;
  import gz_pkg::*;
  import tb_trans_model_pkg::*;

  localparam int SrcDelay = StgTransSrc - StgIdSlot;
  localparam longint Watchdog = 200000;
  localparam int ReadLimit = 8;
  localparam int ReadWindow = 8;
  localparam int NumIndexes = TransEntries + TransStash;

  // DUT
  logic clk_i;
  logic rst_ni;
  id_slot_t slot;
  logic clear;
  preload_t preload;
  logic pre_done;
  pre_status_e pre_status;
  trans_src_t src;
  logic rd_req;
  logic [TransIdxW-1:0] rd_index;
  logic rd_ack;
  trans_entry_t rd_data;
  logic idle;
  trans_stat_t stat;

  gz_trans u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .slot_i      (slot),
      .clear_i     (clear),
      .preload_i   (preload),
      .pre_done_o  (pre_done),
      .pre_status_o(pre_status),
      .src_o       (src),
      .rd_req_i    (rd_req),
      .rd_index_i  (rd_index),
      .rd_ack_o    (rd_ack),
      .rd_data_o   (rd_data),
      .idle_o      (idle),
      .stat_o      (stat)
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

  // CHECK STATE
  trans_model model;
  trans_src_t expect_src[longint];
  int errors;
  int fail_pulses;
  int samples;
  int reads;
  int seen_new;
  int seen_forbidden;
  int seen_sat;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $display("ERROR at cycle %0d: %s", cycle, msg);
  endfunction

  initial begin
    forever begin
      @(posedge clk_i);
      if (rst_ni && stat.fail_pulse) fail_pulses++;
    end
  end

  // IDLE MONITOR
  // A slot driven here sits in one of the recorder's stages for the next
  // StgTransSrc - StgIdSlot - 1 edges, and idle_o must stay low while it does.
  localparam int HeldStages = StgTransSrc - StgIdSlot - 1;
  logic [HeldStages-1:0] slot_held_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_held_q <= '0;
    end else begin
      if ((|slot_held_q) && idle) begin
        fail($sformatf("idle_o high with slots in stages (%b)", slot_held_q));
      end
      slot_held_q <= {slot_held_q[HeldStages-2:0], slot.valid};
    end
  end

  // SOURCE MONITOR
  initial begin
    longint m;
    forever begin
      @(negedge clk_i);
      m = cycle - 1 - SrcDelay;
      if (!rst_ni) continue;
      if (expect_src.exists(m)) begin
        seen_new += int'(expect_src[m].new_trans);
        seen_forbidden += int'(expect_src[m].forbidden);
        seen_sat += int'(expect_src[m].trans_sat);
        if (src !== expect_src[m]) begin
          fail($sformatf("src %p, expected %p (slot at edge %0d)", src, expect_src[m], m));
        end
        expect_src.delete(m);
      end else if (src.valid !== 1'b0) begin
        fail($sformatf("unexpected src %p", src));
      end
    end
  end

  // SLOT DRIVER
  bit need_first;
  logic [IdW-1:0] last_id;
  int run_len;

  task automatic drive(id_slot_t s);
    @(posedge clk_i);
    model.now = cycle;
    slot <= s;
  endtask

  task automatic idle_cycles(int n);
    repeat (n) drive('0);
  endtask

  task automatic sample_id(logic [IdW-1:0] id);
    id_slot_t s;
    run_cls_e cls;
    if (need_first) begin
      cls = RUN_FIRST;
      run_len = 1;
    end else if (id != last_id) begin
      cls = RUN_CHANGE;
      run_len = 1;
    end else begin
      cls = (run_len == 1) ? RUN_START : RUN_CONT;
      run_len++;
    end
    s = '0;
    s.valid = 1'b1;
    s.kind = SLOT_SAMPLE;
    s.cls = cls;
    s.dict_fail = (id == OverflowId);
    s.prev_id = need_first ? 11'h555 : last_id;  // undefined for the first sample
    s.id = id;
    @(posedge clk_i);
    model.now = cycle;
    expect_src[cycle] = model.sample(cls, last_id, id);
    slot <= s;
    need_first = 0;
    last_id = id;
    samples++;
  endtask

  task automatic flush();
    id_slot_t s;
    s = '0;
    s.valid = 1'b1;
    s.kind = SLOT_FLUSH;
    drive(s);
    model.end_run();
    need_first = 1;
  endtask

  task automatic run_ids(logic [IdW-1:0] ids[$]);
    foreach (ids[i]) sample_id(ids[i]);
  endtask

  task automatic wait_idle();
    int n;
    idle_cycles(2);
    n = 0;
    while (!idle) begin
      idle_cycles(1);
      n++;
      if (n > 64) begin
        fail("idle_o stays low");
        break;
      end
    end
    idle_cycles(SrcDelay);
  endtask

  task automatic preload_pair(logic [IdW-1:0] from_id, logic [IdW-1:0] to_id, bit from_fail,
                              bit to_fail, logic [1:0] flags, logic [CountW-1:0] count);
    id_slot_t s;
    pre_status_e expected;
    int n;
    preload.forbidden <= flags[1];
    preload.required <= flags[0];
    preload.count <= count;
    s = '0;
    s.valid = 1'b1;
    s.kind = SLOT_PRE_FROM;
    s.id = from_fail ? OverflowId : from_id;
    s.dict_fail = from_fail;
    drive(s);
    s.kind = SLOT_PRE_TO;
    s.id = to_fail ? OverflowId : to_id;
    s.dict_fail = to_fail;
    drive(s);
    expected = model.preload(from_id, to_id, from_fail || to_fail, flags, count);
    idle_cycles(1);
    n = 0;
    while (!pre_done) begin
      idle_cycles(1);
      n++;
      if (n > 16) begin
        fail("no pre_done");
        break;
      end
    end
    if (pre_status !== expected)
      fail($sformatf("preload status %s, expected %s", pre_status.name(), expected.name()));
    wait_idle();
  endtask

  task automatic do_clear();
    wait_idle();
    drive('0);
    clear <= 1'b1;
    drive('0);
    clear <= 1'b0;
    model.clear();
    fail_pulses = 0;
  endtask

  // READ PORT
  semaphore rd_lock;

  task automatic read_entry(int index, output trans_entry_t data, output longint issued,
                            output longint acked);
    int latency;
    rd_lock.get(1);
    @(posedge clk_i);
    rd_req   <= 1'b1;
    rd_index <= TransIdxW'(index);
    issued  = cycle;
    latency = 0;
    forever begin
      @(posedge clk_i);
      latency++;
      if (rd_ack === 1'b1) break;
      if (latency > ReadLimit) begin
        fail($sformatf("read of %0d not done in %0d cycles", index, ReadLimit));
        break;
      end
    end
    acked = cycle;
    data  = rd_data;
    rd_req <= 1'b0;
    reads++;
    rd_lock.put(1);
  endtask

  // Exact compare after the pipeline has drained
  task automatic check_entry(int index);
    trans_entry_t data;
    trans_entry_t expected;
    longint issued;
    longint acked;
    read_entry(index, data, issued, acked);
    expected = '0;
    if (model.key_at.exists(index)) begin
      expected.valid = 1'b1;
      expected.from_id = model.key_at[index][TransKeyW-1-:IdW];
      expected.to_id = model.key_at[index][IdW-1:0];
      expected.forbidden = model.flags[index][1];
      expected.required = model.flags[index][0];
      expected.count = model.count[index];
    end
    if (data !== expected) fail($sformatf("entry %0d: %p, expected %p", index, data, expected));
  endtask

  task automatic check_all();
    wait_idle();
    for (int i = 0; i < NumIndexes; i++) check_entry(i);
    if (stat.ovf_count !== model.ovf) begin
      fail($sformatf("ovf_count %0d, expected %0d", stat.ovf_count, model.ovf));
    end
    if (stat.used !== TransIdxW'(model.used)) begin
      fail($sformatf("used %0d, expected %0d", stat.used, model.used));
    end
    if (stat.full !== model.full) fail($sformatf("full %0b, expected %0b", stat.full, model.full));
    if (fail_pulses != int'(model.full)) fail($sformatf("%0d fail pulses", fail_pulses));
  endtask

  // Live reads during traffic: the value must be one the entry held around the read
  bit traffic_on;

  function automatic void check_live(int index, trans_entry_t data, longint issued);
    if (data.valid) begin
      if (!model.key_at.exists(index) || model.key_at[index] !== {data.from_id, data.to_id}) begin
        fail($sformatf("live read %0d: unknown key %p", index, data));
      end else if (!model.value_seen(index, data.count, issued - ReadWindow, cycle)) begin
        fail($sformatf("live read %0d: count %0d never held", index, data.count));
      end
    end else if (model.key_at.exists(index) && model.born[index] < issued - ReadWindow) begin
      fail($sformatf("live read %0d: entry missing", index));
    end
  endfunction

  // Read a new entry a fixed number of cycles after the sample that inserts it
  task automatic chase(int delay);
    logic [IdW-1:0] a;
    logic [IdW-1:0] b;
    trans_entry_t data;
    longint issued;
    longint acked;
    int index;
    a = fresh_id();
    b = fresh_id();
    sample_id(a);
    idle_cycles(12);
    fork
      begin
        sample_id(b);
        idle_cycles(16);
      end
      begin
        @(posedge clk_i);
        index = model.index_of[{a, b}];
        repeat (delay) @(posedge clk_i);
        read_entry(index, data, issued, acked);
        check_live(index, data, issued);
      end
    join
  endtask

  task automatic read_during_traffic();
    trans_entry_t data;
    longint issued;
    longint acked;
    int index;
    int keys[$];
    while (traffic_on) begin
      keys.delete();
      foreach (model.key_at[i]) keys.push_back(i);
      if (model.run_on && $urandom_range(3, 0) == 0) begin
        index = model.run_index;
      end else if (keys.size() > 0 && $urandom_range(3, 0) != 0) begin
        index = keys[$urandom_range(keys.size()-1, 0)];
      end else begin
        index = $urandom_range(NumIndexes - 1, 0);
      end
      read_entry(index, data, issued, acked);
      check_live(index, data, issued);
      repeat ($urandom_range(3, 0)) @(posedge clk_i);
    end
  endtask

  // STIMULUS HELPERS
  logic [IdW-1:0] pool[$];

  function automatic logic [IdW-1:0] fresh_id();
    logic [IdW-1:0] id;
    bit taken;
    do begin
      id = IdW'($urandom_range(2046, 0));
      taken = 0;
      foreach (pool[i]) if (pool[i] == id) taken = 1;
    end while (taken);
    pool.push_back(id);
    return id;
  endfunction

  task automatic repeat_pattern(logic [IdW-1:0] pattern[$], int times);
    repeat (times) run_ids(pattern);
  endtask

  task automatic run_of(logic [IdW-1:0] id, int length);
    repeat (length) sample_id(id);
  endtask

  // TESTS
  task automatic test_chatter();
    logic [IdW-1:0] a = fresh_id();
    logic [IdW-1:0] b = fresh_id();
    logic [IdW-1:0] c = fresh_id();
    repeat_pattern('{a, b}, 100);
    flush();
    repeat_pattern('{a, b, c}, 60);
    flush();
    repeat_pattern('{a, a, b}, 40);
    flush();
    repeat_pattern('{b, a, a, a}, 40);
    flush();
    for (int i = 0; i < 400; i++) sample_id($urandom_range(1, 0) ? a : b);
    flush();
    // Same self-loop counted in every cycle, and again right after a flush
    run_of(c, 50);
    flush();
    run_of(c, 2);
    flush();
    run_of(c, 2);
    flush();
  endtask

  task automatic test_runs();
    logic [IdW-1:0] a = fresh_id();
    logic [IdW-1:0] b = fresh_id();
    logic [IdW-1:0] c = fresh_id();
    for (int i = 0; i < 30; i++) begin
      run_of(a, 2);
      run_of(b, 3);
      run_of(c, 1);
    end
    run_of(a, 500);
    run_of(b, 1);
    run_of(a, 2);
    for (int len = 1; len < 12; len++) begin
      run_of(a, len);
      run_of(b, 13 - len);
      run_of(c, (len % 3) + 1);
    end
    flush();
    run_of(OverflowId, 7);
    run_of(a, 3);
    run_of(OverflowId, 2);
    flush();
  endtask

  task automatic test_writeback();
    logic [IdW-1:0] a = fresh_id();
    logic [IdW-1:0] b = fresh_id();
    logic [IdW-1:0] c = fresh_id();
    repeat (20) run_ids('{a, a, b, a, a});
    flush();
    repeat (20) run_ids('{a, a, b, b, a, a});
    flush();
    repeat (30) run_ids('{a, a, b});
    flush();
    repeat (30) run_ids('{a, a, b, b});
    flush();
    repeat (20) run_ids('{a, a, b, c, a, a, c, c, b, b});
    flush();
  endtask

  bit stash_chatter_done;

  // Chatter on two keys that both have to go to the stash
  task automatic stash_chatter(logic [IdW-1:0] prev);
    logic [IdW-1:0] a;
    logic [IdW-1:0] b;
    int tries;
    tries = 0;
    do begin
      a = IdW'($urandom_range(2047, 0));
      b = IdW'($urandom_range(2047, 0));
      tries++;
    end while (tries < 200000 && (a == b || a == prev || model.index_of.exists(
        {a, b}
    ) || model.index_of.exists(
        {b, a}
    ) || !model.sets_full(
        {a, b}
    ) || !model.sets_full(
        {b, a}
    )));
    stash_chatter_done = 1;
    if (tries >= 200000) begin
      fail("no key pair found for the stash");
      return;
    end
    repeat (6) run_ids('{a, b});
    if (model.stash_used < 3) fail("stash chatter missed the stash");
  endtask

  task automatic test_fill();
    logic [IdW-1:0] id;
    logic [IdW-1:0] prev;
    int extra;
    int guard;
    prev = fresh_id();
    sample_id(prev);
    extra = 0;
    guard = 0;
    while (extra < 200 && guard < 20000) begin
      do id = IdW'($urandom_range(2047, 0)); while (id == prev);
      sample_id(id);
      prev = id;
      if (model.full) extra++;
      guard++;
      if (model.stash_used > 0 && !stash_chatter_done) begin
        stash_chatter(prev);
        prev = last_id;
      end
    end
    if (model.stash_used == 0) fail("fill never reached the stash");
    // Failed self-loops add run length minus one
    for (int len = 2; len < 9; len++) begin
      do id = IdW'($urandom_range(2047, 0)); while (model.index_of.exists({id, id}) || id == prev);
      run_of(id, len);
      prev = id;
    end
    flush();
    do id = IdW'($urandom_range(2047, 0)); while (model.index_of.exists({id, id}));
    run_of(id, 40);
    flush();
    wait_idle();
    // A preload that finds no place
    begin
      logic [TransKeyW-1:0] key;
      int tries;
      tries = 0;
      do begin
        key = TransKeyW'($urandom());
        tries++;
      end while (tries < 1000000 && (model.index_of.exists(
          key
      ) || model.where(
          key
      ) >= 0));
      if (tries >= 1000000) fail("no key found for a failing preload");
      preload_pair(key[TransKeyW-1-:IdW], key[IdW-1:0], 0, 0, 2'b10, 48'd5);
    end
    $display("fill: used %0d, stash %0d, ovf %0d", model.used, model.stash_used, model.ovf);
  endtask

  // Fill the four candidate sets of one key with keys crafted by their bank
  // sets, then send the key itself, which has to go to the stash.
  task automatic test_stash();
    logic [IdW-1:0] a;
    logic [IdW-1:0] b;
    logic [IdW-1:0] prev;
    logic [IdW-1:0] id;
    logic [TransKeyW-1:0] target;
    logic [TransKeyW-1:0] key;
    int tries;
    prev = fresh_id();
    sample_id(prev);
    for (int i = 0; i < 3500; i++) begin
      do id = IdW'($urandom_range(2047, 0)); while (id == prev);
      sample_id(id);
      prev = id;
    end
    flush();
    wait_idle();
    do begin
      a = fresh_id();
      b = fresh_id();
      target = {a, b};
    end while (model.index_of.exists(
        target
    ) || model.index_of.exists(
        {b, a}
    ));
    for (int bank = 0; bank < NumBanks; bank++) begin
      tries = 0;
      while (model.set_fill(
          bank, target
      ) < NumWays && tries < 2000000) begin
        key = TransKeyW'($urandom());
        tries++;
        if (key[TransKeyW-1-:IdW] == key[IdW-1:0] || model.index_of.exists(key)) continue;
        if (gz_hash_pkg::trans_set(bank, key) != gz_hash_pkg::trans_set(bank, target)) continue;
        if (model.where(
                key
            ) / 4 != (bank * 1024 + int'(gz_hash_pkg::trans_set(
                bank, target
            )) * 4) / 4)
          continue;
        preload_pair(key[TransKeyW-1-:IdW], key[IdW-1:0], 0, 0, 2'b00, 48'($urandom_range(99, 0)));
      end
      if (model.set_fill(bank, target) < NumWays) begin
        fail($sformatf(
             "bank %0d set not filled after %0d tries (fill %0d)",
             bank,
             tries,
             model.set_fill(
                 bank, target
             )
             ));
      end
    end
    if (!model.sets_full(target)) fail("candidate sets of the target not full");
    repeat_pattern('{a, b}, 8);
    flush();
    if (!model.index_of.exists(target) || model.index_of[target] < TransEntries) begin
      fail("target key not in the stash");
    end
  endtask

  task automatic test_sat();
    logic [IdW-1:0] a = fresh_id();
    logic [IdW-1:0] b = fresh_id();
    logic [IdW-1:0] c = fresh_id();
    logic [IdW-1:0] d = fresh_id();
    preload_pair(a, b, 0, 0, 2'b00, CountMax - 3);
    preload_pair(c, c, 0, 0, 2'b00, CountMax - 3);
    preload_pair(d, d, 0, 0, 2'b00, CountMax - 3);
    repeat_pattern('{a, b}, 6);
    flush();
    run_of(c, 9);
    flush();
    // Saturation reached across runs, through the write-back
    run_of(d, 2);
    run_of(a, 1);
    run_of(d, 3);
    run_of(b, 1);
    run_of(d, 4);
    flush();
  endtask

  task automatic test_forbidden();
    logic [IdW-1:0] a = fresh_id();
    logic [IdW-1:0] b = fresh_id();
    logic [IdW-1:0] c = fresh_id();
    logic [IdW-1:0] d = fresh_id();
    preload_pair(a, b, 0, 0, 2'b10, '0);
    preload_pair(c, c, 0, 0, 2'b10, '0);
    preload_pair(d, d, 0, 0, 2'b01, '0);
    preload_pair(a, c, 1, 0, 2'b10, '0);
    preload_pair(a, d, 0, 1, 2'b10, '0);
    repeat_pattern('{a, b}, 5);
    run_of(c, 4);
    run_of(a, 1);
    run_of(c, 2);
    run_of(d, 3);
    run_of(a, 1);
    run_of(b, 1);
    flush();
    // Rewrite flags and count of a present entry
    preload_pair(a, b, 0, 0, 2'b01, 48'd7);
    run_ids('{a, b, a, b});
    flush();
  endtask

  task automatic test_random(int length, bit with_preload);
    logic [IdW-1:0] ids[8];
    foreach (ids[i]) ids[i] = fresh_id();
    for (int arm = 0; arm < 6; arm++) begin
      int n;
      n = 0;
      while (n < length) begin
        int len;
        logic [IdW-1:0] id;
        id  = ids[$urandom_range(7, 0)];
        len = ($urandom_range(3, 0) == 0) ? $urandom_range(20, 1) : $urandom_range(3, 1);
        run_of(id, len);
        n += len;
        if ($urandom_range(15, 0) == 0) idle_cycles($urandom_range(3, 1));
      end
      flush();
      if (with_preload) begin
        wait_idle();
        preload_pair(ids[$urandom_range(7, 0)], ids[$urandom_range(7, 0)], 0, 0, 2'($urandom_range(
                     3, 0)), 48'($urandom_range(1000, 0)));
      end
    end
  endtask

  task automatic test_reads();
    traffic_on = 1;
    fork
      read_during_traffic();
      begin
        test_random(600, 0);
        for (int i = 0; i < 40; i++) begin
          run_of(pool[$urandom_range(pool.size()-1, 0)], $urandom_range(60, 2));
        end
        flush();
        traffic_on = 0;
      end
    join
    for (int delay = 0; delay < 10; delay++) chase(delay);
    flush();
  endtask

  task automatic test_clear();
    test_random(200, 1);
    check_all();
    do_clear();
    test_chatter();
  endtask

  // MAIN
  string test_name;
  int seed;

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "chatter";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    model = new();
    rd_lock = new(1);
    errors = 0;
    fail_pulses = 0;
    samples = 0;
    reads = 0;
    seen_new = 0;
    seen_forbidden = 0;
    seen_sat = 0;
    need_first = 1;
    last_id = '0;
    run_len = 0;
    slot = '0;
    clear = 1'b0;
    preload = '0;
    rd_req = 1'b0;
    rd_index = '0;
    traffic_on = 0;

    rst_ni = 1'b0;
    repeat (3) @(posedge clk_i);
    rst_ni <= 1'b1;
    idle_cycles(2);

    case (test_name)
      "chatter": test_chatter();
      "runs": test_runs();
      "writeback": test_writeback();
      "fill": test_fill();
      "stash": test_stash();
      "sat": test_sat();
      "forbidden": test_forbidden();
      "reads": test_reads();
      "random": test_random(400, 1);
      "clear": test_clear();
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    check_all();
    if (expect_src.size() != 0) fail($sformatf("%0d sources never seen", expect_src.size()));
    $display("%s: %0d samples, %0d reads, %0d cycles, %0d errors", test_name, samples, reads,
             cycle, errors);
    $display("sources checked: %0d new, %0d forbidden, %0d saturation, ovf %0d", seen_new,
             seen_forbidden, seen_sat, model.ovf);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
