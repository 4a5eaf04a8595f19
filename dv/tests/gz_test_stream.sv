// Top-level tests of the record stream destination of the trace writer.

// STREAM BASE
class gz_test_stream_base extends gz_test_trace_base;
  localparam bit [31:0] CtrlEnable = 32'h1;
  localparam bit [31:0] CtrlStream = 32'h2;
  localparam bit [31:0] WatchBytes = 32'd16;  // TRACE_WMARK that one record in memory would reach

  gz_stream_checker streamer;
  gz_stream_sink sink;
  bit [31:0] wrptr_before;
  bit [31:0] lost_before;
  bit [31:0] drops_before;
  int bursts_before;

  function new(string name, virtual gz_bus_if vif, longint default_cycles);
    super.new(name, vif, default_cycles);
    sink = env.sink;
    streamer = new(vif, model, axi, sink, env.mon);
    stream_used = 1'b1;
  endfunction

  task start_stream_checks();
    fork
      streamer.run();
    join_none
  endtask

  // WRITER CONTROL
  // Disables the writer, then enables it for the stream. clean tells the checker that the
  // memory path holds nothing, so the AXI ports must stay idle from the enable on.
  task enable_stream(bit fifo_empty, bit clean);
    write(RegTraceCtrl, CtrlStream);
    if (clean) wait_status_idle("before the stream enable");
    write(RegTraceWmark, WatchBytes);
    write(RegIrqStatus, 32'd1 << IrqTraceWmark);
    read(RegTraceWrptr, wrptr_before);
    read(RegTraceLost, lost_before);
    read_drops(drops_before);
    bursts_before = axi.bursts.size();
    if (buffer_size == 0) buffer_size = model.trace_size;
    write(RegTraceCtrl, CtrlEnable | CtrlStream);
    streamer.begin_segment(name, fifo_empty, clean);
  endtask

  task wait_status_idle(string what);
    bit [31:0] status;
    int polls;
    polls = 0;
    forever begin
      read(RegTraceStatus, status);
      if (status[TraceIdle]) break;
      if (++polls > PollLimit) begin
        error($sformatf("%s: TRACE_STATUS 0x%08h never idle", what, status));
        break;
      end
      cycles(4);
    end
    model.note_trace_idle();
  endtask

  // TRACE_STATUS.idle with the event FIFO empty, the writer enabled
  task wait_stream_idle(string what);
    bit [31:0] status;
    bit [31:0] level;
    int polls;
    polls = 0;
    forever begin
      read(RegTraceStatus, status);
      read(RegStatus, level);
      if (status[TraceIdle] && level[22:16] == 0) break;
      if (++polls > 4 * PollLimit) begin
        error($sformatf("%s: TRACE_STATUS 0x%08h, STATUS 0x%08h: stream not idle", what, status,
                        level));
        break;
      end
      cycles(4);
    end
  endtask

  // CHECKS
  // Memory registers and the AXI ports while the writer is enabled for the stream
  task check_memory_still(string what);
    bit [31:0] value;
    read(RegTraceWrptr, value);
    if (value != wrptr_before)
      error($sformatf("%s: TRACE_WRPTR 0x%0h, was 0x%0h at the stream enable", what, value,
                      wrptr_before));
    read(RegTraceLost, value);
    if (value != lost_before)
      error($sformatf("%s: TRACE_LOST %0d, was %0d at the stream enable", what, value,
                      lost_before));
    read(RegTraceRdptr, value);
    if (value != model.trace_rdptr)
      error($sformatf("%s: TRACE_RDPTR 0x%0h, software wrote 0x%0h", what, value,
                      model.trace_rdptr));
    read(RegIrqStatus, value);
    if (value[IrqTraceWmark])
      error($sformatf("%s: IRQ_STATUS 0x%08h has trace_wmark, TRACE_WMARK %0d", what, value,
                      WatchBytes));
    read(RegTraceStatus, value);
    if (value[TraceFull]) error($sformatf("%s: TRACE_STATUS 0x%08h has full", what, value));
    if (streamer.axi_quiet_from >= 0 && axi.bursts.size() != bursts_before)
      error($sformatf("%s: %0d bursts issued while enabled for the stream", what,
                      axi.bursts.size() - bursts_before));
  endtask

  // The records of the segment against the model, and EVT_DROPS against the records it
  // skipped. Expected records left over are dropped ones at the end of the run.
  task account_stream(string what);
    int skipped;
    int pending;
    bit [31:0] drops;
    skipped = streamer.end_segment();
    read_drops(drops);
    pending = model.exp_events.size();
    if (skipped + pending != int'(drops - drops_before))
      error($sformatf("%s: %0d expected records not on the stream, EVT_DROPS went up by %0d",
                      what, skipped + pending, drops - drops_before));
    if (model.exp_matcher_events.size() != 0)
      error($sformatf("%s: %0d matcher records not on the stream", what,
                      model.exp_matcher_events.size()));
    model.exp_events.delete();
    figure($sformatf(
           "%s: %0d beats (%0d event, %0d sweep), %0d dropped, %0d alternations and %0d drops checked",
           what, streamer.events_seen + streamer.matcher_seen + streamer.sweep_records.size(),
           streamer.events_seen + streamer.matcher_seen, streamer.sweep_records.size(),
           drops - drops_before, streamer.alternations_checked, streamer.drops_checked));
    drops_before = drops;
  endtask

  task finish_stream();
    gz_errors::count += streamer.errors;
    $display("STREAM: %0d beats, %0d edges presented, %0d stalled, longest stall %0d",
             sink.beats.size(), sink.presented, sink.stall_cycles, sink.longest_stall);
    finish_trace();
  endtask
endclass

// RANDOM BACKPRESSURE WITH A LIVE SWEEP
// Random configuration and traffic, a sweep started while ARMED, and random and long
// backpressure. A second enable sweeps the other table after DISARM.
class gz_test_stream_random extends gz_test_stream_base;
  localparam int PipelineEdges = 24;  // a sample's table update is done this long after it

  function new(virtual gz_bus_if vif);
    super.new("stream_random", vif, 3_000_000);
  endfunction

  virtual task body();
    gz_stim_random fresh;
    gz_stim_proto proto;
    gz_stim_chatter chatter;
    bit [127:0] at_start[$];
    bit [127:0] at_end[$];
    bit [31:0] status;
    int live_table;
    int taken_cycles;
    bit done;

    start_stream_checks();
    env.cfg.randomize_cfg(1'b0);
    env.cfg.evt_enable |= 32'h3;  // new states and transitions keep records coming
    configure();
    env.bus.gap_pct = 20;
    sink.set_backpressure($urandom_range(90, 40), $urandom_range(3, 1), 20, 400);
    enable_stream(1'b1, 1'b1);

    fresh = new();
    proto = new(8'h6B);
    chatter = new(3, 50);
    arm();
    push_stim(fresh, 500);
    push_stim(proto, 3000);
    push_stim(chatter, 1500);
    push_stim(fresh, 200);
    done = 1'b0;
    fork
      begin
        run_samples();
        done = 1'b1;
      end
    join_none

    // the live sweep, bounded by the model before and after it
    cycles(800);
    live_table = $urandom_range(1);
    model.exp_sweep(live_table, at_start);
    cycles(PipelineEdges);
    start_sweep(live_table);
    wait_sweep(taken_cycles, status);
    if (!status[SweepDone] || status[SweepCancelled])
      error($sformatf("live sweep: SWEEP_STATUS 0x%08h", status));
    model.exp_sweep(live_table, at_end);
    while (!done) cycles(50);
    disarm();
    wait_stream_idle("run");
    account_stream("run with a live sweep");
    tracer.check_live_sweep_bounded(live_table, streamer.sweep_records, at_start, at_end,
                                    "live sweep on the stream");
    if (streamer.interleaved == 0)
      error("no event record between the first and the last record of the live sweep");
    figure($sformatf("live sweep of table %0d: %0d records in %0d cycles, %0d event records among them",
                     live_table, streamer.sweep_records.size(), taken_cycles,
                     streamer.interleaved));
    check_memory_still("run");

    // the other table after DISARM, on a new enable
    enable_stream(1'b1, 1'b1);
    start_sweep(1 - live_table);
    wait_sweep(taken_cycles, status);
    wait_stream_idle("sweep after DISARM");
    account_stream("sweep after DISARM");
    tracer.compare_sweep(1 - live_table, streamer.sweep_records, 1'b0, "sweep after DISARM");
    figure($sformatf("sweep after DISARM of table %0d: %0d records in %0d cycles",
                     1 - live_table, streamer.sweep_records.size(), taken_cycles));
    check_memory_still("end");
    finish_stream();
  endtask
endclass

// THROUGHPUT
// A new state on every sample and rec_ready_i always high: a beat on every edge.
class gz_test_stream_throughput extends gz_test_stream_base;
  localparam int Samples = 900;  // below the dictionary's first insert failure

  function new(virtual gz_bus_if vif);
    super.new("stream_throughput", vif, 400_000);
  endfunction

  virtual task body();
    gz_stim_random fresh;
    int first;
    int gaps;
    int beats;
    longint latency_min;
    longint latency_max;

    start_stream_checks();
    configure();
    env.bus.gap_pct = 0;
    sink.always_ready();
    enable_stream(1'b1, 1'b1);
    first = sink.beats.size();

    fresh = new();
    arm();
    push_stim(fresh, Samples);
    run_samples();
    disarm();
    wait_stream_idle("run");
    beats = sink.beats.size() - first;
    gaps = 0;
    latency_min = 1 << 30;
    latency_max = -1;
    for (int i = first; i < sink.beats.size(); i++) begin
      longint latency;
      if (i > first && sink.beats[i].at_edge != sink.beats[i-1].at_edge + 1) gaps++;
      latency = sink.beats[i].at_edge - streamer.write_edge(sink.beats[i].record);
      if (latency < latency_min) latency_min = latency;
      if (latency > latency_max) latency_max = latency;
    end
    account_stream("run");
    if (beats != Samples) error($sformatf("%0d beats for %0d new states", beats, Samples));
    if (gaps != 0) error($sformatf("%0d gaps between the beats of %0d records written one an edge",
                                   gaps, beats));
    if (beats != 0)
      figure($sformatf("%0d beats in %0d edges, %0d gaps, %0d to %0d edges from the FIFO write to the beat",
                       beats, sink.beats[sink.beats.size()-1].at_edge - sink.beats[first].at_edge + 1,
                       gaps, latency_min, latency_max));
    check_memory_still("run");
    finish_stream();
  endtask
endclass

// DESTINATION
// dest written while enabled for memory and for the stream, a switch each way after
// TRACE_STATUS.idle, the writer disabled with a record presented, and a memory enable
// while the stream still holds records.
class gz_test_stream_dest extends gz_test_stream_base;
  localparam int HeldSamples = 40;  // records for the stream side and the FIFO, no drop

  function new(virtual gz_bus_if vif);
    super.new("stream_dest", vif, 1_000_000);
  endfunction

  task memory_run(string what, gz_stim stim, int samples);
    bit [31:0] drops;
    int presented;
    presented = sink.presented;
    stream.delete();
    arm();
    push_stim(stim, samples);
    run_samples();
    disarm();
    wait_trace_idle();
    read_drops(drops);
    account_events(stream, 0, drops - drops_before, what);
    drops_before = drops;
    if (sink.presented != presented)
      error($sformatf("%s: records presented on the stream with the destination memory", what));
  endtask

  virtual task body();
    gz_stim_random fresh;
    bit [31:0] status;
    bit [127:0] held;
    int at_disable;
    int left;

    start_stream_checks();
    configure();
    fresh = new();
    axi.aw_stall_pct = 10;
    axi.w_stall_pct = 10;
    axi.b_delay_max = 12;
    sink.set_backpressure(60, 1, 5, 50);

    // memory, then dest set while enabled: the writer stays on memory
    enable_writer(48'h0000_2000_0400, 32'h4000);
    write(RegTraceCtrl, CtrlEnable | CtrlStream);
    read_check(RegTraceCtrl);
    memory_run("memory with dest written to the stream", fresh, 300);

    // disable, enable for the stream, then dest cleared while enabled: the stream stays
    enable_stream(1'b1, 1'b1);
    write(RegTraceCtrl, CtrlEnable);
    read_check(RegTraceCtrl);
    arm();
    push_stim(fresh, 300);
    run_samples();
    disarm();
    wait_stream_idle("stream");
    account_stream("stream with dest written to memory");
    check_memory_still("stream");

    // the writer disabled while a record waits for rec_ready_i
    streamer.begin_segment("disable with a record presented", 1'b1, 1'b1);
    sink.hold = 1'b1;
    arm();
    push_stim(fresh, HeldSamples);
    run_samples();
    cycles(40);
    if (vif.rec_valid !== 1'b1) error("no record presented with rec_ready_i held low");
    held = vif.rec_data;
    read(RegTraceStatus, status);
    if (status[TraceIdle]) error($sformatf("TRACE_STATUS 0x%08h idle with a record presented", status));
    write(RegTraceCtrl, 32'd0);
    at_disable = sink.beats.size();
    cycles(100);
    if (vif.rec_valid !== 1'b1 || vif.rec_data != held)
      error("the presented record did not stay after the disable");
    read(RegTraceStatus, status);
    if (status[TraceIdle]) error($sformatf("TRACE_STATUS 0x%08h idle with a record presented", status));
    sink.hold = 1'b0;
    cycles(50);
    left = sink.beats.size() - at_disable;
    if (left < 1 || left > StreamHeld)
      error($sformatf("%0d records left on the stream after the disable, 1 to %0d expected", left,
                      StreamHeld));
    read(RegTraceStatus, status);
    if (!status[TraceIdle])
      error($sformatf("TRACE_STATUS 0x%08h not idle once the stream side was empty", status));
    model.note_trace_idle();
    cycles(100);
    if (sink.beats.size() != at_disable + left)
      error($sformatf("%0d records on the stream after the writer was disabled and emptied",
                      sink.beats.size() - at_disable - left));
    disarm();
    void'(streamer.end_segment());
    figure($sformatf("records left on the stream after the disable %0d, popped afterwards %0d",
                     left, model.exp_events.size()));
    pop_events();
    check_memory_still("disabled");

    // memory again: the buffer starts over
    streamer.end_quiet();
    enable_writer(48'h0000_2000_0400, 32'h4000);
    memory_run("memory after the stream", fresh, 300);

    // a memory enable while the stream holds records: they leave on the stream, and the
    // records taken after the enable go to memory
    enable_stream(1'b1, 1'b1);
    sink.hold = 1'b1;
    arm();
    push_stim(fresh, HeldSamples);
    run_samples();
    cycles(40);
    if (vif.rec_valid !== 1'b1) error("no record presented before the memory enable");
    held = vif.rec_data;
    at_disable = sink.beats.size();
    streamer.end_quiet();
    write(RegTraceCtrl, 32'd0);
    write(RegTraceRdptr, 32'd0);
    write(RegTraceCtrl, CtrlEnable);
    sw_rdptr = 0;
    stream.delete();
    tracer.start_buffer(buffer_base, buffer_size, vif.edges);
    cycles(100);
    if (vif.rec_valid !== 1'b1 || vif.rec_data != held)
      error("the presented record did not stay after the memory enable");
    if (axi.bursts.size() == bursts_before)
      error("no burst after the memory enable with records in the FIFO");
    sink.hold = 1'b0;
    cycles(50);
    left = sink.beats.size() - at_disable;
    if (left < 1 || left > StreamHeld)
      error($sformatf("%0d records left on the stream after the memory enable, 1 to %0d expected",
                      left, StreamHeld));
    disarm();
    wait_trace_idle();
    if (sink.beats.size() != at_disable + left)
      error($sformatf("%0d records on the stream after the memory enable",
                      sink.beats.size() - at_disable));
    void'(streamer.end_segment());
    begin
      bit [31:0] drops;
      read_drops(drops);
      account_events(stream, 0, drops - drops_before, "memory enabled with records held on the stream");
      drops_before = drops;
    end
    figure($sformatf("records held on the stream at the memory enable %0d, written to memory %0d",
                     left, stream.size()));
    finish_stream();
  endtask
endclass

// SWITCH WITH BURSTS OUT
// Four bursts held when the writer switches to the stream, one of them failing: the records
// taken for memory finish there after TRACE_ERR_CLR, while the stream runs with the error set.
class gz_test_stream_switch extends gz_test_stream_base;
  localparam int QuietEdges = 100;

  function new(virtual gz_bus_if vif);
    super.new("stream_switch", vif, 1_000_000);
  endfunction

  virtual task body();
    gz_stim_random fresh;
    bit [127:0] memory_records[$];
    bit [31:0] status;
    bit [31:0] lost;
    bit [31:0] drops;
    bit [31:0] wrptr;
    longint switch_edge;
    longint error_edge;
    longint clear_edge;
    int beats_at_error;
    int after_switch;
    int skipped;
    int failed;
    int waited;
    bit done;

    start_stream_checks();
    configure();
    axi.aw_stall_pct = 10;
    axi.w_stall_pct = 10;
    axi.hold_all = 1'b1;
    sink.set_backpressure(70, 1, 5, 60);
    enable_writer(48'h0000_3000_0200, 32'h8000);

    fresh = new();
    arm();
    push_stim(fresh, 900);
    done = 1'b0;
    fork
      begin
        run_samples();
        done = 1'b1;
      end
    join_none
    wait_data_complete(4);
    cycles(30);
    failed = $urandom_range(2, 1);
    axi.forced_resp[failed] = ($urandom_range(1) != 0) ? 2'b10 : 2'b11;

    // switch, then let the held responses come back
    write(RegTraceCtrl, CtrlStream);
    write(RegTraceCtrl, CtrlEnable | CtrlStream);
    switch_edge = vif.edges;
    streamer.begin_segment("stream after the switch", 1'b0, 1'b0);
    axi.hold_all = 1'b0;
    axi.release_all();
    wait_error_response(error_edge);
    model.note_busy(model.tbl_busy, model.sweep_busy, 1'b1);
    beats_at_error = sink.beats.size();
    cycles(300);
    read(RegTraceStatus, status);
    if (!status[TraceError]) error($sformatf("TRACE_STATUS 0x%08h without the error", status));
    if (sink.beats.size() == beats_at_error && !done)
      error("no beat on the stream while the trace error was set");
    figure($sformatf("beats while the trace error was set %0d", sink.beats.size() - beats_at_error));

    // the memory path writes what it held from the rewind point, then stays idle
    clear_error();
    clear_edge = vif.edges;
    waited = 0;
    while (axi.outstanding() != 0 || axi.aw_pending_q || axi.w_queue.size() != 0 ||
           vif.edges - last_axi_edge() < QuietEdges || vif.edges - clear_edge < QuietEdges) begin
      cycles(1);
      if (++waited > 20_000) begin
        error("the memory path did not finish after the switch");
        break;
      end
    end
    streamer.memory_done();
    read(RegTraceWrptr, wrptr_before);
    read(RegTraceLost, lost_before);
    bursts_before = axi.bursts.size();
    after_switch = 0;
    foreach (axi.bursts[seq]) if (axi.bursts[seq].aw_edge > switch_edge) after_switch++;
    figure($sformatf("bursts issued after the switch %0d, last AXI handshake at edge %0d, switch at edge %0d, TRACE_ERR_CLR at edge %0d",
                     after_switch, last_axi_edge(), switch_edge, clear_edge));

    while (!done) cycles(50);
    disarm();
    wait_stream_idle("run");

    // every record once, memory data beats first, then the stream
    foreach (axi.bursts[seq])
      foreach (axi.bursts[seq].data[b])
        if (axi.bursts[seq].data[b][127:124] == 4'(TypeEvent))
          memory_records.push_back(axi.bursts[seq].data[b]);
    skipped = tracer.match_events(memory_records, 1'b1, "memory before the switch");
    skipped += streamer.end_segment();
    read_drops(drops);
    if (skipped + model.exp_events.size() != int'(drops))
      error($sformatf("%0d expected records neither in memory nor on the stream, EVT_DROPS %0d",
                      skipped + model.exp_events.size(), drops));
    model.exp_events.delete();
    read(RegTraceLost, lost);
    if (lost != 32'(lost_beats()))
      error($sformatf("TRACE_LOST %0d, expected %0d records of the failed bursts", lost,
                      lost_beats()));
    lost_before = lost;
    read(RegTraceWrptr, wrptr);
    if (wrptr != wrptr_before)
      error($sformatf("TRACE_WRPTR 0x%0h moved from 0x%0h after the memory path finished", wrptr,
                      wrptr_before));
    figure($sformatf("records in memory %0d (%0d lost), on the stream %0d, dropped %0d",
                     memory_records.size(), lost, streamer.events_seen, drops));
    finish_stream();
  endtask

  function longint last_axi_edge();
    longint last;
    last = -1;
    foreach (axi.bursts[seq]) begin
      if (axi.bursts[seq].aw_edge > last) last = axi.bursts[seq].aw_edge;
      if (axi.bursts[seq].last_edge > last) last = axi.bursts[seq].last_edge;
      if (axi.bursts[seq].b_edge > last) last = axi.bursts[seq].b_edge;
    end
    return last;
  endfunction
endclass

// RESET IN MID-STREAM
// Reset with a record presented and more held, then an APB write and a sample in the first
// cycle after the end of reset. The held records are gone and the destination is memory.
class gz_test_stream_reset extends gz_test_stream_base;
  function new(virtual gz_bus_if vif);
    super.new("stream_reset", vif, 1_000_000);
  endfunction

  virtual task body();
    gz_stim_random fresh;
    gz_stim_proto proto;
    int waited;
    longint presented;
    int beats;

    start_stream_checks();
    configure();
    env.bus.gap_pct = 10;
    sink.set_backpressure(50, 2, 20, 200);
    enable_stream(1'b1, 1'b1);
    fresh = new();
    proto = new(8'h2E);
    arm();
    push_stim(fresh, 400);
    push_stim(proto, 400);
    fork
      run_samples();
    join_none
    cycles($urandom_range(400, 150));

    // hold the stream with a record presented, check what left so far
    sink.hold = 1'b1;
    waited = 0;
    while (vif.rec_valid !== 1'b1 && waited++ < 2000) cycles(1);
    if (vif.rec_valid !== 1'b1) error("no record presented before the reset");
    cycles($urandom_range(20, 4));
    void'(streamer.end_segment());
    figure($sformatf("beats before the reset %0d", sink.beats.size()));

    env.bus.enable = 1'b0;
    env.bus.queue.delete();
    vif.dbg_valid = 1'b0;
    vif.rst_n = 1'b0;
    cycles($urandom_range(6, 2));
    release_with_access(32'h0000_5678, "reset");
    read_check(RegIrqEnable);
    read_check(RegUnarmedLo);
    read_check(RegTraceCtrl);

    // the records held before the reset never come out
    beats = sink.beats.size();
    presented = sink.presented;
    sink.hold = 1'b0;
    sink.always_ready();
    cycles(200);
    if (sink.beats.size() != beats || sink.presented != presented)
      error($sformatf("%0d records presented after the reset with the writer never enabled",
                      sink.beats.size() - beats));

    // a new run on the stream
    sink.set_backpressure(60, 2, 20, 200);
    enable_stream(1'b1, 1'b1);
    arm();
    push_stim(fresh, 300);
    push_stim(proto, 300);
    run_samples();
    disarm();
    wait_stream_idle("after reset");
    account_stream("after reset");
    check_memory_still("after reset");
    finish_stream();
  endtask
endclass

// DROPS UNDER LONG BACKPRESSURE
// Stalls of hundreds of cycles fill the event FIFO. Every drop is counted, no record is
// dropped that had room, and the trigger keeps its 16 cycles.
class gz_test_stream_drops extends gz_test_stream_base;
  function new(virtual gz_bus_if vif);
    super.new("stream_drops", vif, 2_000_000);
  endfunction

  virtual task body();
    gz_stim_random fresh;
    gz_stim_proto proto;
    bit [31:0] drops;
    bit [31:0] irq;

    start_stream_checks();
    configure();
    env.bus.gap_pct = 40;
    sink.set_backpressure(70, 1, 300, 1500);
    enable_stream(1'b1, 1'b1);
    fresh = new();
    proto = new(8'h91);
    arm();
    push_stim(fresh, 900);
    push_stim(proto, 2000);
    run_samples();
    disarm();
    wait_stream_idle("run");
    account_stream("run");
    read_drops(drops);
    if (drops == 0) error("no record dropped, so the FIFO never filled");
    read(RegIrqStatus, irq);
    if (!irq[IrqEvtDrop]) error($sformatf("IRQ_STATUS 0x%08h without evt_drop", irq));
    if (env.mon.triggers_checked == 0) error("no trigger checked under backpressure");
    check_counters();
    check_memory_still("run");
    figure($sformatf("EVT_DROPS %0d, longest stall %0d cycles, %0d triggers with latency %0d to %0d",
                     drops, sink.longest_stall, env.mon.triggers_checked, env.mon.latency_min,
                     env.mon.latency_max));
    finish_stream();
  endtask
endclass
