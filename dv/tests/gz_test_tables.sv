// Tests of the sample path, the tables and the trigger.

// SMOKE
class gz_test_smoke extends gz_test;
  function new(virtual gz_bus_if vif);
    super.new("smoke", vif, 200_000);
  endfunction

  virtual task body();
    bit [63:0] a = 64'h0000_0000_0000_00A1;
    bit [63:0] b = 64'h0000_0000_0000_00B2;
    bit [63:0] c = 64'h0000_0000_0000_00C3;
    bit [63:0] d = 64'h0000_0000_0000_00D4;
    bit [63:0] forbidden_from = 64'h0000_0000_0000_0E00;
    bit [63:0] forbidden_to = 64'h0000_0000_0000_0F00;
    bit [63:0] sequence_of[$];
    int code;

    env.cfg.irq_enable = 32'h0000_7FFF;
    configure();
    preload(forbidden_from, forbidden_to, 32'h1, 48'd0, code);
    if (code != 0) error($sformatf("preload of a forbidden transition: error code %0d", code));

    arm();
    sequence_of = '{a, a, a, b, c, c, forbidden_from, forbidden_to, forbidden_to, d, a, b, a, b};
    foreach (sequence_of[i]) push_vec(sequence_of[i]);
    env.bus.push_idle(3);
    push_vec(d);
    push_vec(d);
    run_samples();
    cycles(20);
    disarm();

    check_tables(1'b0);
    pop_events();
    check_counters();
  endtask

  task preload(bit [63:0] from_vec, bit [63:0] to_vec, bit [31:0] flags, bit [47:0] count,
               output int code);
    bit [31:0] status;
    write(RegPreFromLo, from_vec[31:0]);
    write(RegPreFromHi, from_vec[63:32]);
    write(RegPreToLo, to_vec[31:0]);
    write(RegPreToHi, to_vec[63:32]);
    write(RegPreFlags, flags);
    write(RegPreCountLo, count[31:0]);
    write(RegPreCountHi, 32'(count[47:32]));
    command(CmdPreload);
    wait_table(status, vif.edges);
    code = status[2] ? int'(status[5:4]) : 0;
  endtask
endclass

// RANDOM TRAFFIC
class gz_test_random extends gz_test_smoke;
  function new(virtual gz_bus_if vif);
    super.new(vif);
    name = "random";
  endfunction

  virtual task body();
    int rounds;
    bit with_idle;
    gz_stim stims[$];
    gz_stim_proto proto;
    gz_stim_chatter chatter;
    gz_stim_random pool;

    with_idle = $test$plusargs("txn");
    env.cfg.randomize_cfg(with_idle);
    env.bus.gap_pct = $urandom_range(30);
    env.ack.delay_max = $urandom_range(20);
    env.ack.release_max = $urandom_range(5);
    configure();

    proto = new(8'($urandom()));
    chatter = new($urandom_range(4, 2), $urandom_range(200, 16));
    pool = new($urandom_range(300, 20));
    stims = '{proto, chatter, pool};

    rounds = $urandom_range(5, 3);
    for (int r = 0; r < rounds; r++) begin
      int segments;
      if (r != 0 && $urandom_range(2) == 0) begin
        clear();
        $display("round %0d: CLEAR", r);
      end
      if ($urandom_range(3) == 0) begin
        int code;
        preload(pool.next(), pool.next(), 32'($urandom_range(3)), 48'($urandom_range(5)), code);
      end
      if ($urandom_range(3) == 0) begin
        env.cfg.randomize_cfg(with_idle);
        configure();
      end
      arm();
      segments = $urandom_range(6, 2);
      for (int s = 0; s < segments; s++) begin
        gz_stim stim;
        stim = stims[$urandom_range(stims.size()-1)];
        push_stim(stim, $urandom_range(400, 20));
      end
      run_samples();
      if ($urandom_range(3) == 0) begin
        halt();
        $display("round %0d: halted", r);
        if ($urandom_range(1)) command(CmdDisarm);
      end else begin
        cycles($urandom_range(30));
        disarm();
      end
      pop_events();
    end
    check_tables(1'b0);
    check_counters();
  endtask
endclass

// CHATTER
class gz_test_chatter extends gz_test;
  function new(virtual gz_bus_if vif);
    super.new("chatter_10k", vif, 400_000);
  endfunction

  virtual task body();
    gz_stim_chatter chatter;
    bit [31:0] lo;
    bit [31:0] hi;
    bit [63:0] samples;
    bit [63:0] overflow;
    bit [127:0] count_sum;
    longint start_edge;
    longint end_edge;
    bit [10:0] from_id;
    bit [10:0] to_id;
    bit forbidden;
    bit required;
    bit [47:0] count;

    configure();
    chatter = new(2, 50);
    arm();
    push_stim(chatter, 10_000);
    start_edge = vif.edges;
    run_samples();
    end_edge = vif.edges;
    cycles(20);
    disarm();

    check_tables(1'b0);
    read(RegSamplesLo, lo);
    read(RegSamplesHi, hi);
    samples = {hi, lo};
    read(RegTransOvfLo, lo);
    read(RegTransOvfHi, hi);
    overflow  = {hi, lo};

    // counts as read back from the block
    count_sum = 0;
    for (int i = 0; i < TransEntries; i++) begin
      bit [31:0] data[8];
      bit [31:0] status;
      if (!model.get_trans(i, from_id, to_id, forbidden, required, count)) continue;
      table_read(TableTrans, i, data, status);
      count_sum += {data[3][15:0], data[2]};
    end
    if (samples != 10_000) error($sformatf("SAMPLES %0d, 10000 pushed", samples));
    $display("FIGURE: chatter_10k samples %0d, armed cycles %0d, counts lost %0d", samples,
             end_edge - start_edge, 128'(samples) - 1 - count_sum - overflow);
    if (128'(samples) - 1 != count_sum + overflow)
      error($sformatf("transition counts %0d + TRANS_OVF %0d != samples - 1", count_sum, overflow));
    pop_events();
    check_counters();
  endtask
endclass

// TRIGGER LATENCY
class gz_test_trigger extends gz_test;
  function new(virtual gz_bus_if vif);
    super.new("trigger_latency", vif, 300_000);
  endfunction

  virtual task body();
    gz_stim_random fresh;
    gz_stim_random pool;
    configure();
    env.ack.delay_max = 10;
    env.ack.release_max = 4;
    env.bus.gap_pct = 20;
    env.bus.gap_max = 30;
    fresh = new(0);
    pool = new(12);
    arm();
    for (int i = 0; i < 400; i++) begin
      if ($urandom_range(3) == 0) push_vec(fresh.next());
      else push_vec(pool.next());
      if ($urandom_range(7) == 0) env.bus.push_idle($urandom_range(40));
    end
    run_samples();
    cycles(20);
    disarm();
    $display("FIGURE: trigger_latency %0d triggers checked, latency min %0d max %0d",
             env.mon.triggers_checked, env.mon.latency_min, env.mon.latency_max);
    if (env.mon.triggers_checked == 0) error("no trigger seen");
    pop_events();
    check_tables(1'b0);
    check_counters();
  endtask
endclass

// FILL
class gz_test_fill extends gz_test;
  function new(virtual gz_bus_if vif);
    super.new("fill", vif, 2_000_000);
  endfunction

  virtual task body();
    bit [63:0] known[$];
    bit [31:0] status;
    int batches;
    env.cfg.trig_enable = '0;
    env.cfg.evt_enable  = '0;
    configure();
    arm();

    // dictionary: fresh vectors until the first failed insert
    batches = 0;
    do begin
      for (int i = 0; i < 64; i++) begin
        bit [63:0] vec;
        vec = random64();
        known.push_back(vec);
        push_vec(vec);
      end
      run_samples();
      cycles(12);
      read(RegStatus, status);
      batches++;
    end while (!status[StatusDictFull] && batches < 40);
    if (!status[StatusDictFull]) error("dictionary never reported full");

    // transitions: random walk over the known vectors until the first failed insert
    batches = 0;
    do begin
      for (int i = 0; i < 256; i++) push_vec(known[$urandom_range(known.size()-1)]);
      run_samples();
      cycles(16);
      read(RegStatus, status);
      batches++;
    end while (!status[StatusTransFull] && batches < 60);
    if (!status[StatusTransFull]) error("transition table never reported full");
    disarm();

    $display("FIGURE: fill transitions %0d of 4096 valid at the first failed insert (%0.1f%%)",
             model.first_trans_fail_used, 100.0 * model.first_trans_fail_used / 4096.0);
    $display("FIGURE: fill dictionary %0d of 1024 valid at the first failed insert (%0.1f%%)",
             model.first_dict_fail_used, 100.0 * model.first_dict_fail_used / 1024.0);
    if (model.first_trans_fail_used < 3687)
      error($sformatf(
            "transition fill %0d below the target of 90%% of 4096", model.first_trans_fail_used));
    check_tables(1'b1);
    check_counters();
  endtask
endclass

// CORNER CASES
class gz_test_corner extends gz_test_smoke;
  function new(virtual gz_bus_if vif);
    super.new(vif);
    name = "corner";
    env.watchdog.max_cycles = 3_000_000;
  endfunction

  virtual task body();
    env.cfg.irq_enable = '1;
    configure();
    saturation();
    flags();
    crafted_keys();
    dictionary_full();
    check_counters();
  endtask

  // Counts preloaded just below saturation, as a change and as a self-loop.
  task saturation();
    bit [63:0] a = 64'h1111_0000_0000_0001;
    bit [63:0] b = 64'h1111_0000_0000_0002;
    bit [63:0] c = 64'h1111_0000_0000_0003;
    int code;
    $display("corner: saturation");
    preload(a, b, 32'h0, 48'hFFFF_FFFF_FFFD, code);
    if (code != 0) error($sformatf("preload a->b: error code %0d", code));
    preload(c, c, 32'h0, 48'hFFFF_FFFF_FFFD, code);
    if (code != 0) error($sformatf("preload c->c: error code %0d", code));
    arm();
    for (int i = 0; i < 4; i++) begin
      push_vec(a);
      push_vec(b);
    end
    for (int i = 0; i < 6; i++) push_vec(c);
    run_samples();
    cycles(20);
    disarm();
    check_tables(1'b0);
    pop_events();
  endtask

  // Forbidden and required flags and their first sighting.
  task flags();
    bit [63:0] p = 64'h2222_0000_0000_0001;
    bit [63:0] q = 64'h2222_0000_0000_0002;
    bit [63:0] r = 64'h2222_0000_0000_0003;
    bit [63:0] s = 64'h2222_0000_0000_0004;
    bit [63:0] t = 64'h2222_0000_0000_0005;
    bit [63:0] sequence_of[$];
    int code;
    $display("corner: flags");
    clear();
    preload(p, q, 32'h1, 48'd0, code);
    preload(r, r, 32'h1, 48'd0, code);
    preload(s, t, 32'h2, 48'd0, code);
    preload(t, s, 32'h3, 48'd7, code);
    arm();
    sequence_of = '{p, q, r, r, r, r, s, t, s, r, r, q, p, q};
    foreach (sequence_of[i]) push_vec(sequence_of[i]);
    run_samples();
    cycles(20);
    disarm();
    check_tables(1'b0);
    pop_events();
  endtask

  // Keys with one candidate set tuple in every dictionary bank: sixteen fill
  // the sets, sixteen the stash, and the rest fail.
  task crafted_keys();
    gz_dict_collider collider;
    bit [63:0] keys[$];
    int code;
    $display("corner: crafted dictionary keys");
    clear();
    collider = new();
    $display("dictionary kernel dimension %0d", collider.kernel.size());
    collider.keys(random64(), 40, keys);
    arm();
    foreach (keys[i]) push_vec(keys[i]);
    foreach (keys[i]) push_vec(keys[i]);
    run_samples();
    cycles(20);
    disarm();
    check_tables(1'b0);
    pop_events();

    // a preload whose vector cannot be placed reports code 2
    collider.keys(keys[0], 48, keys);
    preload(keys[47], keys[46], 32'h0, 48'd0, code);
    if (code != 2) error($sformatf("preload of unplaceable vectors: code %0d, 2 expected", code));
  endtask

  // A new state on every sample until the dictionary is full, unknown states
  // mixed with repeats, then failed self-loops once the transition table is
  // full.
  task dictionary_full();
    bit [63:0] known[$];
    bit [31:0] status;
    int batches;
    $display("corner: dictionary full");
    clear();
    env.cfg.trig_enable = 32'h3F;
    configure();
    arm();
    for (int i = 0; i < 1100; i++) begin
      bit [63:0] vec;
      vec = random64();
      known.push_back(vec);
      push_vec(vec);
    end
    for (int i = 0; i < 600; i++) begin
      if ($urandom_range(1)) push_vec(random64());
      else push_vec(known[$urandom_range(known.size()-1)]);
      if ($urandom_range(3) == 0) push_vec(known[$urandom_range(known.size()-1)]);
    end
    run_samples();

    batches = 0;
    do begin
      for (int i = 0; i < 256; i++) push_vec(known[$urandom_range(1023)]);
      run_samples();
      cycles(16);
      read(RegStatus, status);
      batches++;
    end while (!status[StatusTransFull] && batches < 60);
    if (!status[StatusTransFull]) error("transition table never reported full");

    // runs on states whose self-loop is absent
    for (int i = 0; i < 40; i++) begin
      bit [63:0] vec;
      vec = known[$urandom_range(1023)];
      repeat ($urandom_range(6, 1)) push_vec(vec);
    end
    run_samples();
    cycles(20);
    disarm();
    check_tables(1'b0);
    pop_events();
  endtask
endclass

// READS DURING CHATTER
class gz_test_reads extends gz_test;
  function new(virtual gz_bus_if vif);
    super.new("reads_chatter", vif, 400_000);
  endfunction

  virtual task body();
    gz_stim_chatter chatter;
    int reads;
    int latency_max;
    bit [63:0] vec;
    bit [47:0] count;
    bit [10:0] from_id;
    bit [10:0] to_id;
    bit forbidden;
    bit required;
    bit valid_before;
    bit [47:0] count_before;
    bit [47:0] seen_count;

    env.cfg.irq_enable = 32'd1 << IrqTblDone;
    configure();
    chatter = new(2, 500);
    arm();
    push_stim(chatter, 6000);
    cycles(100);

    // reads while the samples run; irq_o shows the end of each request
    reads = 0;
    latency_max = 0;
    while (env.bus.queue.size() > 200) begin
      int table_id;
      int index;
      int latency;
      bit [31:0] data[8];
      bit [31:0] status;
      table_id = $urandom_range(1);
      index = (table_id == TableState) ? $urandom_range(7) : $urandom_range(TransEntries - 1);
      if (table_id == TableTrans && $urandom_range(1)) index = model.trans_index(0, 1);
      if (index < 0) index = 0;
      // the model entry a few cycles before the command; the read may be one sample old
      if (table_id == TableState) valid_before = model.get_state(index, vec, count_before);
      else valid_before = model.get_trans(index, from_id, to_id, forbidden, required, count_before);
      write(RegIrqStatus, 32'd1 << IrqTblDone);
      write(RegTblCtrl, 32'(table_id));
      write(RegTblIndex, 32'(index));
      command(CmdTblRead);
      latency = 0;
      forever begin
        env.apb.sample_point();
        latency++;
        if (vif.s_irq) break;
        if (latency > 64) begin
          error($sformatf("table %0d index %0d: no tbl_done within 64 cycles", table_id, index));
          break;
        end
      end
      if (latency > latency_max) latency_max = latency;
      if (latency > TblReadBound)
        error($sformatf("table %0d index %0d: done after %0d cycles", table_id, index, latency));
      read(RegTblStatus, status);
      for (int i = 0; i < 8; i++) read(RegTblData0 + 12'(4 * i), data[i]);
      seen_count = {data[3][15:0], data[2]};
      if (table_id == TableState && valid_before) begin
        void'(model.get_state(index, vec, count));
        if ({data[1], data[0]} != vec || !data[4][0] || seen_count + 1 < count_before ||
            seen_count > count)
          error($sformatf(
                "state %0d read while armed: vector %h count %0d, model %h count %0d to %0d",
                index,
                {
                  data[1], data[0]
                },
                seen_count,
                vec,
                count_before,
                count
                ));
      end
      if (table_id == TableTrans && valid_before) begin
        void'(model.get_trans(index, from_id, to_id, forbidden, required, count));
        if (data[0][10:0] != from_id || data[0][26:16] != to_id || !data[1][31] ||
            seen_count + 1 < count_before || seen_count > count)
          error($sformatf(
                "transition %0d read while armed: %h %h count %0d, model {%0d, %0d} count %0d to %0d",
                index,
                data[0],
                data[1],
                seen_count,
                from_id,
                to_id,
                count_before,
                count
                ));
      end
      reads++;
    end
    run_samples();
    cycles(20);
    disarm();
    $display(
        "FIGURE: reads_chatter %0d table reads while armed, done at most %0d cycles after the command",
        reads, latency_max);
    check_tables(1'b0);
    check_counters();
  endtask
endclass
