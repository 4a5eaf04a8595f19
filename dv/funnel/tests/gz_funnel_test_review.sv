// Directed tests of the plan review cases F1 to F8; F5 needs two funnels and is a system test.
class fun_test_review extends fun_test;
  function new(string name, virtual gz_funnel_if vif, int inputs, int entries);
    super.new(name, vif, inputs, entries);
  endfunction

  function int count_old();
    int old;
    old = 0;
    foreach (audit.got[i]) if (audit.got[i].tag[15:14] == KindMonitor && audit.got[i].tag[13]) old++;
    return old;
  endfunction

  // Index of the capture record and of STOP in the entries read.
  function void find_records(output int capture_at, output int stop_at);
    capture_at = -1;
    stop_at = -1;
    foreach (audit.got[i]) begin
      if (audit.got[i].tag[15:14] == KindTrigger && audit.got[i].rec[73]) capture_at = i;
      if (audit.got[i].tag[15:14] == KindStop) stop_at = i;
    end
  endfunction

  // F1: a circular capture with every input busy stops; the skid contents
  // are written after the next START with the old bit, and TAKEN counts them.
  task f1();
    require = '{"arm_with_old_records", "grant_old_record", "stop_disarm", "stop_post"};
    sources_mode(SrcAlways);
    for (int round = 0; round < 4; round++) begin
      int held;
      setup = default_setup();
      setup.capture = 4'h1;
      setup.post = $urandom_range(300, 1);
      capture_start();
      cycles($urandom_range(entries / 4, 50));
      if (round % 2) pulse(4'h1);
      else disarm();
      wait_state(StStopped);
      held = 0;
      for (int n = 0; n < inputs; n++) held += model.skid_count(n);
      cycles(8);
      if ((vif.src_ready & 32'(all)) != 0) error("src_ready_o high while STOPPED");
      capture_end(round % 2 ? StopPost : StopDisarm);
      if (round > 0) begin
        note($sformatf("round %0d: %0d old records written after START", round, count_old()));
      end
      if (held != 2 * inputs)
        error($sformatf("%0d records held in the skid buffers at the stop, %0d expected", held, 2 * inputs));
    end
    // the last capture's skid contents, in one more capture
    capture_start();
    cycles(100);
    disarm();
    capture_end(StopDisarm);
    if (count_old() != 2 * inputs)
      error($sformatf("%0d old records after START, %0d expected", count_old(), 2 * inputs));
  endtask

  // F2: busy inputs, POST_COUNT 0 and a TRIGGER record already queued: the
  // capture record is written first and STOP right after it.
  task f2();
    require = '{"capture_ahead_of_queue", "stop_post_zero"};
    sources_mode(SrcAlways);
    for (int round = 0; round < 12; round++) begin
      int capture_at;
      int stop_at;
      bit [15:0] queued;
      // input 1 captures; the others, or input 0 alone, only queue records
      queued = round % 2 ? all & ~16'h2 : 16'h1;
      setup = default_setup();
      setup.post = 0;
      setup.capture = 4'h1;
      setup.chan_in[0] = 17'h2;
      setup.chan_in[1] = 17'(queued);
      capture_start();
      cycles($urandom_range(200, 20));
      fire_together(queued);
      cycles($urandom_range(2, 0));
      env.triggers[1].requests++;
      wait_state(StStopped);
      capture_end(StopPost);
      find_records(capture_at, stop_at);
      if (capture_at < 0 || stop_at != capture_at + 1)
        error($sformatf("round %0d: capture record at %0d, STOP at %0d", round, capture_at, stop_at));
    end
  endtask

  // F3: events while STOPPED or DISARMED route and count but write no
  // record; the queue is emptied and START is entry 0 of the next capture.
  task f3();
    bit [31:0] events_before[MaxInputs];
    bit [31:0] after;
    bit [31:0] pulses_before;
    require = '{"trig_rec_lost_emptied", "event_pulse", "grant_start"};

    // DISARMED after reset
    pulse(4'h3);
    env.halt.requests++;
    cycles(10);
    read(RegEventsPulse, after);
    if (after != 1) error($sformatf("EVENTS_PULSE %0d after a pulse while DISARMED", after));

    for (int round = 0; round < 4; round++) begin
      setup = default_setup();
      for (int c = 0; c < Channels; c++) begin
        setup.chan_in[c] = {1'b1, all};
        setup.chan_halt[c] = all;
      end
      setup.upward = 4'h3;
      sources_mode(SrcAlways);
      capture_start();
      cycles(100);
      // a storm fills the queue, and the DISARM leaves records in it
      triggers_on(1'b1, 0, 1);
      cycles(60);
      disarm();
      triggers_quiet();
      wait_state(StStopped);
      // events while STOPPED
      for (int n = 0; n < inputs; n++) read(RegEvents + 12'(4 * n), events_before[n]);
      read(RegEventsPulse, pulses_before);
      cycles(10);
      fire_together(all);
      pulse(4'h5);
      env.halt.requests++;
      cycles(20);
      for (int n = 0; n < inputs; n++) begin
        read(RegEvents + 12'(4 * n), after);
        if (after != events_before[n] + 1) error($sformatf("EVENTS of input %0d grew by %0d while STOPPED", n,
                                                   after - events_before[n]));
      end
      read(RegEventsPulse, after);
      if (after != pulses_before + 1) error("EVENTS_PULSE did not count a pulse while STOPPED");
      capture_end(StopDisarm);
    end
    // START is entry 0 after the emptied queue
    capture_start();
    cycles(50);
    disarm();
    capture_end(StopDisarm);
    if (audit.got.size() == 0 || audit.got[0].tag[15:14] != KindStart) error("entry 0 is not START");
  endtask

  // F4: FIFO with stop-when-full, the capture trigger taking effect at the
  // edge at which the granted level reaches Entries - 2: capture record and
  // STOP are both written. Offsets -1 and +1 take effect one edge earlier
  // and one edge after the stop.
  task f4();
    int offsets[$] = '{0, -1, 1, 0};
    require = '{"capture_at_full", "stop_full"};
    foreach (offsets[round]) begin
      int offset;
      bit [31:0] level;
      int capture_at;
      int stop_at;
      int waited;
      offset = offsets[round];
      setup = default_setup();
      setup.fifo = 1'b1;
      setup.stop_full = 1'b1;
      setup.post = entries - 2;
      setup.capture = 4'h1;
      setup.chan_in[0] = 17'h2;
      sources_mode(SrcIdle);
      env.sources[0].mode = SrcAlways;
      triggers_on(1'b0);
      capture_start();
      // input 1's trigger rises so that its effect edge is the edge after
      // which the granted level is Entries - 2 + offset
      waited = 0;
      while (entries - 2 + offset - model.granted_level != 5 && waited < 2 * entries) begin
        cycles(1);
        waited++;
      end
      vif.mon_trig[1] = 1'b1;
      cycles(4);
      vif.mon_trig[1] = 1'b0;
      wait_state(StStopped);
      cycles(4);
      read(RegBufLevel, level);
      note($sformatf("offset %0d: BUF_LEVEL %0d at the stop", offset, level));
      if (level != 32'(offset > 0 ? entries - 1 : entries))
        error($sformatf("offset %0d: BUF_LEVEL %0d after the full stop", offset, level));
      capture_end(StopFull);
      find_records(capture_at, stop_at);
      if (offset <= 0 && (capture_at < 0 || stop_at != audit.got.size() - 1))
        error($sformatf("offset %0d: capture record at %0d, STOP at %0d of %0d", offset, capture_at,
                        stop_at, audit.got.size()));
      if (offset > 0 && capture_at >= 0) error("a capture record after the full stop");
    end
  endtask

  // F6: a FIFO capture stopped with the read pointer at 90; after ARM the
  // read pointer is zero and the first pop reads START.
  task f6();
    bit [31:0] rdptr;
    fun_entry_t e;
    bit refused;
    require = '{"arm_fifo"};
    for (int round = 0; round < 3; round++) begin
      setup = default_setup();
      setup.fifo = round != 2;
      sources_mode(SrcRandom);
      env.sources[0].mode = SrcAlways;
      capture_start();
      cycles(400);
      if (setup.fifo) repeat (90) pop_entry(e, refused);
      else write(RegBufRdptr, 90);
      read(RegBufRdptr, rdptr);
      if (rdptr != 90) error($sformatf("BUF_RDPTR %0d after 90 pops", rdptr));
      disarm();
      wait_state(StStopped);
      audit.forget();
      setup.fifo = 1'b1;
      capture_start();
      read(RegBufRdptr, rdptr);
      if (rdptr != 0) error($sformatf("BUF_RDPTR %0d after ARM", rdptr));
      cycles(4);
      pop_entry(e, refused);
      if (refused || e.tag[15:14] != KindStart)
        error($sformatf("first pop after ARM: %s", refused ? "refused" : entry_text(e)));
      audit.add(e);
      cycles(200);
      disarm();
      capture_end(StopDisarm);
    end
  endtask

  // F7: a trigger storm under full traffic; every event a record or a count.
  task f7();
    require = '{"trig_rec_lost_full_queue", "grant_queue", "trig_all_inputs_one_edge"};
    for (int round = 0; round < 3; round++) begin
      setup = default_setup();
      random_masks();
      for (int c = 0; c < Channels; c++) setup.chan_in[c] |= 17'h10000;
      setup.capture = 4'h0;
      sources_mode(SrcAlways);
      capture_start();
      triggers_on(1'b1, 0, 2);
      env.halt.enable = 1'b1;
      env.halt.gap_min = 1;
      env.halt.gap_max = 2;
      env.halt.width_max = 1;
      repeat (entries / 160) begin
        cycles(30);
        pulse(4'($urandom()));
        triggers_on(1'b0);
        fire_together(all);
        triggers_on(1'b1, 0, 2);
      end
      triggers_on(1'b0);
      env.halt.enable = 1'b0;
      disarm();
      capture_end(StopDisarm);
      note($sformatf("round %0d: %0d events while capturing, %0d TRIGGER records read, %0d lost",
                     round, audit.last_events, audit.last_triggers, audit.last_lost));
      if (audit.last_lost == 0) error("the storm lost no record");
    end
  endtask

  // F8: an input disabled in mid-capture; its skid contents are still
  // written, so TAKEN reaches every record handed over.
  task f8();
    bit [31:0] taken;
    require = '{"grant_start", "stop_disarm"};
    for (int round = 0; round < 3; round++) begin
      setup = default_setup();
      sources_mode(round == 2 ? SrcRandom : SrcAlways);
      capture_start();
      repeat (10) begin
        int n;
        cycles($urandom_range(200, 20));
        n = $urandom_range(inputs - 1);
        write(RegInputEn, 32'(all) & ~(32'd1 << n));
        cycles(3 * inputs + 10);
        read(RegTaken + 12'(8 * n), taken);
        if (taken != 32'(env.sources[n].taken))
          error($sformatf("input %0d disabled: TAKEN %0d, %0d records handed over", n, taken,
                          env.sources[n].taken));
        if (model.skid_count(n) != 0) error($sformatf("input %0d disabled: skid buffer not empty", n));
        write(RegInputEn, 32'(all));
      end
      disarm();
      capture_end(StopDisarm);
    end
  endtask

  virtual task body();
    case (name)
      "top_review_f1": f1();
      "top_review_f2": f2();
      "top_review_f3": f3();
      "top_review_f4": f4();
      "top_review_f6": f6();
      "top_review_f7": f7();
      "top_review_f8": f8();
      default: error("no such review test");
    endcase
  endtask
endclass
