// Traffic tests: record streams, modes, post counts, enables, ARM and DISARM.
class fun_test_traffic extends fun_test;
  function new(string name, virtual gz_funnel_if vif, int inputs, int entries);
    super.new(name, vif, inputs, entries);
  endfunction

  // Runs until the capture stops by itself or the limit, then DISARMs.
  task run_until_stop(int limit);
    int state;
    bit busy;
    int waited;
    waited = 0;
    while (waited < limit) begin
      cycles(50);
      waited += 50;
      read_status(state, busy);
      if (state == StStopped) return;
    end
    stop_capture();
  endtask

  // SMOKE
  task smoke();
    require = '{"grant_start", "grant_capture", "grant_stop", "stop_post"};
    setup.post = 100;
    setup.capture = 4'b0001;
    sources_mode(SrcRandom);
    capture_start();
    cycles(1500);
    pulse(4'b0001);
    capture_end(StopPost);
  endtask

  // RANDOM CAPTURES
  // Random modes, post counts, masks, sources, triggers, halts, pulses and
  // enables, with register reads and FIFO pops while traffic runs.
  task random_captures(int count, bit bursts);
    require = '{"grant_start", "grant_stop", "grant_queue", "arm_fifo", "arm_circular"};
    for (int i = 0; i < count; i++) begin
      int length;
      int pick;
      setup = default_setup();
      setup.fifo = (i % 2 == 1) || (i % 4 == 2 && $urandom_range(1));
      setup.stop_full = setup.fifo && $urandom_range(2) == 0;
      pick = $urandom_range(3);
      setup.post = pick == 0 ? 0 : pick == 1 ? $urandom_range(40) : pick == 2 ?
                   $urandom_range(entries - 2) : entries - 2;
      random_masks();
      if (bursts) begin
        sources_mode(SrcBurst);
        foreach (env.sources[n]) begin
          env.sources[n].burst_min = 200;
          env.sources[n].burst_max = 3000;
          env.sources[n].gap_max = $urandom_range(400, 1);
        end
      end else sources_random();
      triggers_on($urandom_range(3) != 0, 10, $urandom_range(2000, 50));
      env.halt.enable = $urandom_range(2) == 0;
      env.halt.gap_min = 50;
      env.halt.gap_max = 2000;
      pop_in_capture = setup.fifo && $urandom_range(3) != 0;
      pop_gap_max = $urandom_range(20);
      poll_regs = 1'b1;
      note($sformatf("capture %0d: fifo %0d stop_full %0d post %0d popping %0d", i, setup.fifo,
                     setup.stop_full, setup.post, popping));
      write(RegIrqEnable, $urandom() & 32'hFF);
      write(RegWatermark, $urandom_range(2) == 0 ? 0 : $urandom_range(entries));
      capture_start();
      length = $urandom_range(12000, 500);
      fork
        run_until_stop(length);
        begin
          repeat ($urandom_range(8)) begin
            cycles($urandom_range(length / 4, 10));
            case ($urandom_range(3))
              0: pulse(4'($urandom()));
              1: write(RegInputEn, 32'($urandom()) & 32'(all));
              2: write(RegIrqStatus, $urandom(), 4'($urandom()));
              default: write(RegWatermark, $urandom_range(entries));
            endcase
          end
        end
      join
      poll_regs = 1'b0;
      triggers_on(1'b0);
      env.halt.enable = 1'b0;
      write(RegInputEn, 32'(all));
      capture_end();
      if ($urandom_range(3) == 0) clear();
    end
  endtask

  // ONE INPUT ALONE
  // One record a cycle: ENTRY_COUNT grows by one an edge.
  task one_input();
    int n;
    longint unsigned first;
    longint unsigned last;
    longint first_edge;
    int length;
    require = '{"grant_start", "stop_disarm"};
    for (int round = 0; round < 3; round++) begin
      n = round == 0 ? 0 : round == 1 ? inputs - 1 : $urandom_range(inputs - 1);
      sources_mode(SrcIdle);
      env.sources[n].mode = SrcAlways;
      setup = default_setup();
      capture_start();
      cycles(20);
      read(RegEntryCountLo, first[31:0]);
      first_edge = apb.last_edge;
      length = entries / 2 + $urandom_range(entries / 4);
      cycles(length);
      read(RegEntryCountLo, last[31:0]);
      note($sformatf("input %0d alone: %0d entries in %0d edges", n, last[31:0] - first[31:0],
                     apb.last_edge - first_edge));
      if (last[31:0] - first[31:0] != 32'(apb.last_edge - first_edge))
        error($sformatf("input %0d alone wrote %0d entries in %0d edges", n,
                        last[31:0] - first[31:0], apb.last_edge - first_edge));
      sources_mode(SrcIdle);
      disarm();
      capture_end(StopDisarm);
    end
  endtask

  // ENABLES IN MID-CAPTURE
  task enables();
    require = '{"grant_start", "skid_full"};
    for (int round = 0; round < 4; round++) begin
      setup = default_setup();
      setup.fifo = round == 3;
      pop_in_capture = setup.fifo;
      pop_gap_max = 0;
      sources_random();
      if (round == 0) sources_mode(SrcAlways);
      capture_start();
      repeat (40) begin
        cycles($urandom_range(60, 1));
        write(RegInputEn, 32'($urandom()) & 32'(all), 4'($urandom()) | 4'h1);
      end
      write(RegInputEn, 32'(all));
      cycles(30);
      disarm();
      capture_end(StopDisarm);
    end
  endtask

  // CIRCULAR MODE WITH WRAP
  task circular_wrap();
    require = '{"wrap", "rdptr_write", "stop_disarm"};
    for (int round = 0; round < 2; round++) begin
      setup = default_setup();
      random_masks();
      setup.capture = '0;
      sources_mode(SrcAlways);
      triggers_on(1'b1, 20, 400);
      capture_start();
      cycles(entries + $urandom_range(entries));
      // any entry can be read while the capture runs
      repeat (20) begin
        fun_entry_t e;
        bit refused;
        write(RegBufRdptr, $urandom_range(entries - 1));
        pop_entry(e, refused);
        if (refused) error("fetch refused in a wrapped circular buffer");
      end
      triggers_on(1'b0);
      disarm();
      capture_end(StopDisarm);
      // random reads of the stopped buffer, then the whole of it again
      repeat (50) begin
        fun_entry_t e;
        bit refused;
        write(RegBufRdptr, $urandom_range(entries - 1));
        pop_entry(e, refused);
      end
      write_check(RegBufRdptr, entries, 4'hF, 1'b1);
    end
  endtask

  // FIFO MODE
  // Fill and hold without pops, pop some and let it run, then stop-when-full.
  task fifo();
    int state;
    bit busy;
    bit [31:0] level;
    require = '{"arm_fifo", "arm_fifo_stop_full", "fifo_no_room", "stop_full", "stop_post"};

    // fill and hold
    setup = default_setup();
    setup.fifo = 1'b1;
    setup.post = 50;
    setup.capture = 4'b0010;
    sources_mode(SrcAlways);
    capture_start();
    cycles(entries + 200);
    read(RegBufLevel, level);
    note($sformatf("FIFO held at level %0d", level));
    if (level != 32'(entries - 2)) error($sformatf("FIFO level %0d when held, expected %0d", level, entries - 2));
    cycles(50);
    foreach (env.sources[n]) if (env.sources[n].holding == 1'b0) error($sformatf("input %0d not held", n));
    popping = 1'b1;
    pop_gap_max = 3;
    cycles(3000);
    pulse(4'b0010);
    capture_end(StopPost);

    // stop-when-full, popping slower than the inputs write
    setup = default_setup();
    setup.fifo = 1'b1;
    setup.stop_full = 1'b1;
    sources_random();
    env.sources[0].mode = SrcAlways;
    pop_in_capture = 1'b1;
    pop_gap_max = 30;
    capture_start();
    run_until_stop(40 * entries);
    capture_end();
    read_status(state, busy);

    // stop-when-full with no pops at all
    setup.post = entries - 2;
    setup.capture = 4'b0001;
    sources_mode(SrcAlways);
    capture_start();
    cycles(entries / 2);
    pulse(4'b0001);
    run_until_stop(4 * entries);
    capture_end(StopFull);
  endtask

  // POST COUNTS UNDER FULL TRAFFIC
  // Exactly POST_COUNT entries lie between the capture record and STOP.
  task post_counts(string which);
    int posts[$];
    require = '{"grant_capture"};
    if (which == "zero") begin
      posts = '{0, 0, 0};
      require.push_back("stop_post_zero");
    end else begin
      require.push_back("stop_post");
    end
    if (which == "max") posts = '{entries - 2, entries - 2};
    else if (which == "random") repeat (4) posts.push_back($urandom_range(entries - 2));
    foreach (posts[i]) begin
      int at;
      int capture_at;
      int stop_at;
      bit [31:0] trig_entry;
      setup = default_setup();
      setup.post = posts[i];
      setup.capture = 4'b0100;
      setup.fifo = which == "random" && i % 2 == 1;
      pop_in_capture = setup.fifo;
      pop_gap_max = 0;
      sources_mode(SrcAlways);
      capture_start();
      cycles($urandom_range(entries + 100, 20));
      pulse(4'b0100);
      wait_state(StStopped, 40 * entries);
      read(RegTrigEntry, trig_entry);
      if (!trig_entry[31]) error("TRIG_ENTRY not valid after the capture");
      capture_end(StopPost);
      capture_at = -1;
      stop_at = -1;
      foreach (audit.got[j]) begin
        if (audit.got[j].tag[15:14] == KindTrigger && audit.got[j].rec[73]) capture_at = j;
        if (audit.got[j].tag[15:14] == KindStop) stop_at = j;
      end
      note($sformatf("POST_COUNT %0d: capture record at read entry %0d, STOP at %0d", posts[i],
                     capture_at, stop_at));
      if (capture_at < 0 || stop_at < 0) error("capture record or STOP missing from the readout");
      else if (stop_at - capture_at - 1 != posts[i])
        error($sformatf("%0d entries between capture record and STOP, POST_COUNT %0d",
                        stop_at - capture_at - 1, posts[i]));
    end
  endtask

  // DISARM AND ARM IN MID-TRAFFIC
  // Three kinds of stop: a plain DISARM; a DISARM at the effect edge of a
  // capture trigger, after which an ARM is refused while the capture record
  // and STOP wait; and an ARM right after a DISARM, at the edge that writes STOP.
  task arm_disarm();
    bit [47:0] none[MaxInputs];
    require = '{"stop_disarm", "arm_with_old_records", "grant_old_record", "arm_refused_busy",
                "capture_at_disarm", "arm_at_stop_write"};
    for (int n = 0; n < MaxInputs; n++) none[n] = '0;
    sources_random();
    for (int i = 0; i < 15; i++) begin
      int kind;
      kind = i % 3;
      setup = default_setup();
      setup.fifo = $urandom_range(1);
      setup.capture = 4'b1000;
      pop_in_capture = setup.fifo;
      pop_gap_max = $urandom_range(8);
      if (i < 3) sources_mode(SrcAlways);
      else if (i == 3) sources_random();
      capture_start();
      cycles($urandom_range(entries / 3, 3));
      case (kind)
        0: begin
          disarm();
          capture_end(StopDisarm);
        end
        1: begin
          // PULSE completes at edge s; the DISARM's access cycle ends at s+4
          quiet_apb();
          pulse(4'b1000);
          cycles(1);
          disarm();
          write_check(RegCmd, 32'd1, 4'hF, 1'b1);
          capture_end(StopDisarm);
        end
        default: begin
          quiet_apb();
          disarm();
          arm();
          if (apb.last_slverr) error("ARM two cycles after DISARM refused");
          arm_edge = apb.last_edge;
          // the first capture is never read, so only the order checks apply
          audit.forget();
          audit.begin_capture(arm_edge, none, '0);
          cycles(10);
          disarm();
          wait_state(StStopped);
          popping = 1'b0;
          begin
            bit complete;
            bit [47:0] taken[MaxInputs];
            bit [31:0] lost;
            longint unsigned count;
            read_counts(taken, lost);
            read48(RegEntryCountLo, count);
            if (model.fifo) drain_fifo();
            else read_circular(complete);
            audit.end_capture(1'b0, taken, lost, count, StopDisarm);
          end
        end
      endcase
    end

    // DISARM at the edge of the last post-count grant: DISARM is the reason.
    // With every input busy the capture record is granted at s+5 and the
    // tenth ordinary grant after it at s+15.
    require.push_back("stop_reasons_meet");
    sources_mode(SrcAlways);
    setup = default_setup();
    setup.capture = 4'h2;
    setup.post = 10;
    pop_in_capture = 1'b0;
    capture_start();
    cycles(100);
    quiet_apb();
    pulse(4'h2);
    cycles(12);
    disarm();
    capture_end(StopDisarm);

    // A capture trigger sampled 3 edges before ARM, under the masks of the
    // last ARM, takes effect at the edge that grants START.
    require.push_back("capture_at_start_grant");
    setup.chan_in[0] = 17'h1;
    setup.capture = 4'h1;
    setup.post = 5;
    capture_start();
    cycles(20);
    disarm();
    wait_state(StStopped);
    audit.forget();
    begin
      bit [47:0] taken[MaxInputs];
      bit [31:0] lost;
      read_counts(taken, lost);
      env.triggers[0].enable = 1'b0;
      vif.mon_trig[0] = 1'b1;  // sampled at x+1
      cycles(1);
      arm();                   // completes at x+4
      arm_edge = apb.last_edge;
      audit.begin_capture(arm_edge, taken, lost);
      cycles(3);
      vif.mon_trig[0] = 1'b0;
      capture_end(StopPost);
    end
  endtask

  virtual task body();
    int captures;
    if (!$value$plusargs("captures=%d", captures)) captures = 6;
    case (name)
      "top_smoke": smoke();
      "top_random": random_captures(captures, 1'b0);
      "top_bursts": random_captures(4, 1'b1);
      "top_one_input": one_input();
      "top_enables": enables();
      "top_circular_wrap": circular_wrap();
      "top_fifo": fifo();
      "top_post_zero": post_counts("zero");
      "top_post_max": post_counts("max");
      "top_post_random": post_counts("random");
      "top_arm_disarm": arm_disarm();
      default: error("no such traffic test");
    endcase
  endtask
endclass
