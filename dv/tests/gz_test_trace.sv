// Tests of the trace writer, its error handling and the table sweep.

// TRACE BASE
class gz_test_trace_base extends gz_test;
  localparam int IrqTraceErr = 18;
  localparam int IrqSweepDone = 20;
  localparam int TraceIdle = 0;
  localparam int TraceError = 1;
  localparam int TraceFull = 4;
  localparam int SweepBusy = 0;
  localparam int SweepDone = 1;
  localparam int SweepCancelled = 2;
  localparam int PollLimit = 20_000;

  gz_trace_checker tracer;
  gz_axi_subordinate axi;
  bit [47:0] buffer_base;
  bit [31:0] buffer_size;
  bit [31:0] sw_rdptr;
  bit [31:0] last_wrptr;
  bit [127:0] stream[$];  // records read by software, in buffer order
  int full_seen;
  bit reader_stop;

  function new(string name, virtual gz_bus_if vif, longint default_cycles);
    super.new(name, vif, default_cycles);
    axi = env.axi;
    tracer = new(model, axi);
    axi.observer = tracer;
  endfunction

  function void figure(string text);
    $display("FIGURE: %s: %s", name, text);
  endfunction

  // WRITER SET-UP
  task enable_writer(bit [47:0] base, bit [31:0] size);
    write(RegTraceCtrl, 32'd0);
    write(RegTraceBaseLo, base[31:0]);
    write(RegTraceBaseHi, 32'(base[47:32]));
    write(RegTraceSize, size);
    write(RegTraceRdptr, 32'd0);
    buffer_base = base;
    buffer_size = size;
    sw_rdptr = 0;
    last_wrptr = 0;
    axi.buffer_known = 1'b1;
    axi.buffer_base = base;
    axi.buffer_size = size;
    axi.writer_enabled = 1'b1;
    write(RegTraceCtrl, 32'd1);
    tracer.start_buffer(base, size, vif.edges);
  endtask

  // SOFTWARE READER
  task read_wrptr(output bit [31:0] wrptr);
    read(RegTraceWrptr, wrptr);
    if (wrptr[3:0] != 4'h0 || wrptr >= buffer_size)
      error($sformatf(
            "TRACE_WRPTR 0x%0h is not a record offset in a buffer of 0x%0h", wrptr, buffer_size));
    last_wrptr = wrptr;
  endtask

  // Reads up to max_records records below TRACE_WRPTR and hands their slots back.
  task drain(int max_records = 1 << 30);
    bit [31:0] wrptr;
    int taken;
    read_wrptr(wrptr);
    if (wrptr[3:0] != 4'h0 || wrptr >= buffer_size) return;
    taken = 0;
    while (sw_rdptr != wrptr && taken < max_records) begin
      stream.push_back(tracer.take(int'(sw_rdptr)));
      sw_rdptr = (sw_rdptr + 16) % buffer_size;
      taken++;
    end
    if (taken != 0) begin
      write(RegTraceRdptr, sw_rdptr);
      tracer.note_rdptr(vif.edges, sw_rdptr);
    end
  endtask

  task reader(int gap_min, int gap_max, int step_max);
    bit [31:0] status;
    while (!reader_stop) begin
      cycles($urandom_range(gap_max, gap_min));
      read(RegTraceStatus, status);
      if (status[TraceFull]) full_seen++;
      drain($urandom_range(step_max, 1));
    end
  endtask

  // Waits for TRACE_STATUS.idle with the event FIFO empty, reading as it goes.
  task wait_trace_idle();
    bit [31:0] status;
    bit [31:0] level;
    int polls;
    polls = 0;
    forever begin
      drain();
      read(RegTraceStatus, status);
      read(RegStatus, level);
      if (status[TraceIdle] && level[22:16] == 0) begin
        model.note_trace_idle();
        break;
      end
      if (++polls > PollLimit) begin
        error($sformatf("TRACE_STATUS 0x%08h, STATUS 0x%08h: writer not idle", status, level));
        break;
      end
      cycles(4);
    end
    drain();
  endtask

  task wait_edges(ref int unsigned value, input int unsigned target, input int limit,
                  input string what);
    int waited;
    waited = 0;
    while (value < target) begin
      cycles(1);
      if (++waited > limit) begin
        error($sformatf("%s not seen within %0d cycles", what, limit));
        break;
      end
    end
  endtask

  // EVENTS
  // Every expected event record is in the stream, lost to a failed burst or dropped.
  function void account_events(bit [127:0] records[$], int lost, bit [31:0] drops, string what);
    bit [127:0] events[$];
    int skipped;
    int pending;
    foreach (records[i]) if (records[i][127:124] == 4'(TypeEvent)) events.push_back(records[i]);
    skipped = tracer.match_events(events, 1'b1, what);
    pending = tracer.pending_events();
    if (skipped + pending != int'(drops))
      error($sformatf(
            "%s: %0d expected records missing from the buffer and the failed bursts, EVT_DROPS %0d",
            what,
            skipped + pending,
            drops
            ));
    tracer.flush_events();
    figure($sformatf(
           "%s: event records written %0d, dropped %0d, lost %0d",
           what,
           events.size() - lost,
           drops,
           lost
           ));
  endfunction

  function void split(bit [127:0] records[$], int record_type, ref bit [127:0] out[$]);
    out.delete();
    foreach (records[i]) if (records[i][127:124] == 4'(record_type)) out.push_back(records[i]);
  endfunction

  // SWEEP
  task start_sweep(int table_id);
    write(RegSweepCtrl, 32'(table_id));
    command(CmdSweepStart);
    model.note_busy(model.tbl_busy, 1'b1, model.trace_error);
  endtask

  // Cycles from the call to SWEEP_STATUS.busy low, reading the buffer as it goes.
  task wait_sweep(output int taken_cycles, output bit [31:0] status);
    longint start_edge;
    int polls;
    start_edge = vif.edges;
    polls = 0;
    forever begin
      read(RegSweepStatus, status);
      if (!status[SweepBusy]) break;
      if (++polls > PollLimit) begin
        error($sformatf("SWEEP_STATUS 0x%08h: sweep still busy", status));
        break;
      end
      drain();
    end
    taken_cycles = int'(vif.edges - start_edge);
    model.note_busy(model.tbl_busy, 1'b0, model.trace_error);
  endtask

  task sweep_exact(int table_id, string what);
    bit [127:0] records[$];
    bit [31:0] status;
    int taken_cycles;
    stream.delete();
    start_sweep(table_id);
    wait_sweep(taken_cycles, status);
    if (!status[SweepDone] || status[SweepCancelled])
      error($sformatf("%s: SWEEP_STATUS 0x%08h, expected done and not cancelled", what, status));
    wait_trace_idle();
    split(stream, table_id == TableState ? TypeState : TypeTrans, records);
    if (records.size() != stream.size())
      error($sformatf(
            "%s: %0d of %0d records are not sweep records",
            what,
            stream.size() - records.size(),
            stream.size()
            ));
    tracer.compare_sweep(table_id, records, 1'b0, what);
    figure($sformatf("%s %0d records in %0d cycles", what, records.size(), taken_cycles));
  endtask

  // ERROR ACCOUNTING
  // The stream as written before the error, then the records of the failed bursts,
  // then the stream after the restart at the first failed burst.
  function void accounted_stream(int restart_offset, ref bit [127:0] records[$]);
    int split_at;
    records.delete();
    split_at = restart_offset / 16;
    for (int i = 0; i < split_at && i < stream.size(); i++) records.push_back(stream[i]);
    foreach (axi.bursts[seq])
    if (axi.is_failed(seq))
      foreach (axi.bursts[seq].data[b]) records.push_back(axi.bursts[seq].data[b]);
    for (int i = split_at; i < stream.size(); i++) records.push_back(stream[i]);
  endfunction

  function int lost_beats();
    int beats;
    beats = 0;
    foreach (axi.bursts[seq]) if (axi.is_failed(seq)) beats += axi.bursts[seq].beats;
    return beats;
  endfunction

  task wait_data_complete(int bursts);
    int waited;
    waited = 0;
    while (axi.bursts.size() < bursts || axi.b_queue.size() < bursts) begin
      cycles(1);
      if (++waited > 20_000) begin
        error($sformatf("%0d bursts with complete data not seen", bursts));
        break;
      end
    end
  endtask

  task wait_error_response(output longint at_edge);
    int waited;
    waited = 0;
    while (axi.first_failed.size() == 0) begin
      cycles(1);
      if (++waited > 20_000) begin
        error("error response not taken by the writer");
        break;
      end
    end
    at_edge = vif.edges;
  endtask

  // TRACE_ERR_CLR, with the subordinate model and the reference model told
  task clear_error();
    command(CmdTraceErrClr);
    axi.note_error_cleared();
    model.note_busy(model.tbl_busy, model.sweep_busy, 1'b0);
  endtask

  task read_drops(output bit [31:0] drops);
    read(RegEvtDrops, drops);
  endtask

  task finish_trace();
    env.bus.wait_empty();
    gz_errors::count += tracer.errors;
    $display(
        "AXI: %0d bursts, %0d beats, %0d OKAY and %0d error responses, at most %0d outstanding",
        axi.bursts.size(), axi.beats_accepted, axi.responses_ok, axi.responses_error,
        axi.max_outstanding);
  endtask

  // Release reset, then an APB write and a sample in the first cycle after the end of reset.
  task release_with_access(bit [31:0] value, string what);
    bit [31:0] data;
    bit slverr;
    int waits;
    longint release_edge;
    longint done_edge;

    vif.rst_n = 1'b1;
    release_edge = vif.edges;
    fork
      begin
        env.apb.transfer(1'b1, RegIrqEnable, value, 4'hF, data, slverr, waits);
        done_edge = vif.edges;
      end
      begin
        env.apb.drive_point();
        env.apb.drive_point();
        vif.dbg_valid = 1'b1;
        vif.dbg_data  = {8{$urandom()}};
        env.apb.drive_point();
        vif.dbg_valid = 1'b0;
      end
    join
    if (done_edge != release_edge + 3)
      error($sformatf(
            "%s: APB write completed at edge %0d, expected %0d", what, done_edge, release_edge + 3
            ));
    if (slverr) error($sformatf("%s: APB write after reset has pslverr", what));
    env.bus.enable = 1'b1;
    arms = 0;
    model.note_busy(1'b0, 1'b0, 1'b0);
  endtask

endclass

// TRACE BASIC
class gz_test_trace_basic extends gz_test_trace_base;
  function new(virtual gz_bus_if vif);
    super.new("trace_basic", vif, 400_000);
  endfunction

  virtual task body();
    gz_stim_random fresh;
    gz_stim_proto proto;
    bit [31:0] drops;
    bit [31:0] wrptr;
    bit [31:0] status;
    longint start_edge;

    configure();
    axi.aw_stall_pct = 15;
    axi.w_stall_pct  = 15;
    axi.b_delay_max  = 24;
    env.bus.gap_pct  = 30;
    enable_writer(48'h0000_8765_4A30, 32'h2A50);

    fresh = new();
    proto = new(8'h3C);
    arm();
    start_edge = vif.edges;
    push_stim(fresh, 150);
    push_stim(proto, 300);
    push_stim(fresh, 100);
    run_samples();
    disarm();

    // one read of the whole buffer once the writer is idle
    begin
      int polls;
      polls = 0;
      do begin
        cycles(8);
        read(RegTraceStatus, status);
      end while (!status[TraceIdle] &&
      ++polls
      < PollLimit);
    end
    if (status[TraceError] || status[TraceFull])
      error($sformatf("TRACE_STATUS 0x%08h after the run", status));
    drain();
    wrptr = last_wrptr;
    if (wrptr != 32'(stream.size() * 16) % buffer_size)
      error($sformatf("TRACE_WRPTR 0x%0h after %0d records", wrptr, stream.size()));
    read_drops(drops);
    account_events(stream, 0, drops, "run");
    figure($sformatf("cycles from ARM to idle %0d", vif.edges - start_edge));
    finish_trace();
  endtask
endclass

// TRACE WRAP
class gz_test_trace_wrap extends gz_test_trace_base;
  function new(virtual gz_bus_if vif);
    super.new("trace_wrap", vif, 600_000);
  endfunction

  virtual task body();
    gz_stim_random fresh;
    bit [31:0] drops;

    configure();
    axi.aw_stall_pct = 10;
    axi.w_stall_pct  = 10;
    axi.b_delay_max  = 8;
    enable_writer(48'h0000_0004_0FA0, 32'h330);  // crosses the 4 KB boundary at 0x41000

    fresh = new();
    arm();
    push_stim(fresh, 2000);
    reader_stop = 1'b0;
    fork
      begin
        run_samples();
        reader_stop = 1'b1;
      end
      reader(40, 200, 8);
    join
    disarm();
    wait_trace_idle();

    read_drops(drops);
    if (full_seen == 0) error("TRACE_STATUS.full never seen");
    if (drops == 0) error("no event record was dropped, so the wrap case was not reached");
    account_events(stream, 0, drops, "run");
    figure($sformatf(
           "polls with TRACE_STATUS.full %0d, buffer wraps %0d",
           full_seen,
           stream.size() * 16 / int'(buffer_size)
           ));
    finish_trace();
  endtask
endclass

// TRACE ERROR ON A MIDDLE BURST
class gz_test_trace_error_mid extends gz_test_trace_base;
  function new(virtual gz_bus_if vif);
    super.new("trace_error_mid", vif, 600_000);
  endfunction

  virtual task body();
    gz_stim_random fresh;
    bit [31:0] drops;
    bit [31:0] status;
    bit [31:0] wrptr;
    bit [31:0] lost;
    bit [31:0] irq;
    bit [1:0] resp;
    int failed;
    int first_new;
    longint error_edge;
    int irq_latency;
    bit [127:0] records[$];
    bit done;

    configure();
    write(RegIrqEnable, 32'd1 << IrqTraceErr);
    axi.aw_stall_pct = 20;
    axi.w_stall_pct = 20;
    axi.b_delay_max = 30;
    axi.hold_all = 1'b1;
    enable_writer(48'h0000_1000_0F00, 32'h8000);

    fresh = new();
    arm();
    push_stim(fresh, 3000);
    done = 1'b0;
    fork
      begin
        run_samples();
        done = 1'b1;
      end
    join_none

    // four bursts held, the second or third fails, the rest answer in any order
    wait_data_complete(4);
    failed = $urandom_range(2, 1);
    resp = $urandom_range(1) ? 2'b10 : 2'b11;
    axi.forced_resp[failed] = resp;
    axi.release_all();
    wait_error_response(error_edge);
    irq_latency = 0;
    while (vif.irq !== 1'b1 && irq_latency < 64) begin
      cycles(1);
      irq_latency++;
    end
    if (vif.irq !== 1'b1) error("irq_o not raised after the error response");
    else
      figure($sformatf(
             "irq_o seen high %0d edges after the error response",
             vif.edges - axi.bursts[axi.first_failed[0]].b_edge
             ));
    model.note_busy(model.tbl_busy, model.sweep_busy, 1'b1);

    read(RegTraceStatus, status);
    if (!status[TraceError] || status[3:2] != resp)
      error($sformatf("TRACE_STATUS 0x%08h, expected error with response %0d", status, resp));
    read(RegIrqStatus, irq);
    if (!irq[IrqTraceErr]) error($sformatf("IRQ_STATUS 0x%08h without trace_err", irq));

    // every old response back, then nothing issued until the clear
    while (!axi.old_done()) cycles(1);
    cycles(200);
    read_wrptr(wrptr);
    if (wrptr != 32'(axi.bursts[axi.first_failed[0]].addr - buffer_base))
      error($sformatf(
            "TRACE_WRPTR 0x%0h, expected 0x%0h at the end of the last OKAY burst",
            wrptr,
            axi.bursts[axi.first_failed[0]].addr - buffer_base
            ));
    read(RegTraceLost, lost);
    if (lost != 32'(lost_beats()))
      error($sformatf(
            "TRACE_LOST %0d, expected %0d records of bursts %0d to %0d",
            lost,
            lost_beats(),
            axi.first_failed[0],
            axi.old_limit - 1
            ));
    write(RegIrqStatus, 32'd1 << IrqTraceErr);
    clear_error();

    // the restart takes the address of the failed burst
    first_new = axi.old_limit;
    begin
      int waited;
      waited = 0;
      while (axi.bursts.size() <= first_new && waited++ < 2000) cycles(1);
    end
    if (axi.bursts.size() <= first_new) error("no burst after TRACE_ERR_CLR");
    else if (axi.bursts[first_new].addr != axi.bursts[axi.first_failed[0]].addr)
      error($sformatf(
            "restart at 0x%012h, expected 0x%012h",
            axi.bursts[first_new].addr,
            axi.bursts[axi.first_failed[0]].addr
            ));

    while (!done) cycles(10);
    disarm();
    wait_trace_idle();
    read(RegTraceStatus, status);
    if (status[TraceError]) error($sformatf("TRACE_STATUS 0x%08h: error after the clear", status));
    read_drops(drops);
    accounted_stream(int'(axi.bursts[axi.first_failed[0]].addr - buffer_base), records);
    account_events(records, lost_beats(), drops, "run");
    finish_trace();
  endtask
endclass

// OUT-OF-ORDER RESUME
class gz_test_trace_err_resume extends gz_test_trace_base;
  function new(virtual gz_bus_if vif);
    super.new("trace_err_resume", vif, 600_000);
  endfunction

  virtual task body();
    gz_stim_random fresh;
    bit [31:0] drops;
    bit [31:0] status;
    bit [31:0] lost;
    longint error_edge;
    longint last_old_edge;
    int order[3];
    bit [127:0] records[$];
    bit [3:0] ids_seen;
    bit done;

    configure();
    axi.aw_stall_pct = 10;
    axi.w_stall_pct = 10;
    axi.hold_all = 1'b1;
    axi.late_apply = 1'b1;
    enable_writer(48'h0000_3000_0A40, 32'h6000);

    fresh = new();
    arm();
    push_stim(fresh, 3000);
    done = 1'b0;
    fork
      begin
        run_samples();
        done = 1'b1;
      end
    join_none

    wait_data_complete(4);
    ids_seen = '0;
    for (int i = 0; i < 4; i++) ids_seen[axi.bursts[i].id[1:0]] = 1'b1;
    if (ids_seen != 4'hF) error("the four outstanding bursts do not use four IDs");

    // the first burst fails; software clears at once with three old bursts out
    axi.forced_resp[0] = 2'b10;
    axi.hold_all = 1'b0;
    axi.release_seq(0);
    wait_error_response(error_edge);
    model.note_busy(model.tbl_busy, model.sweep_busy, 1'b1);
    clear_error();

    // old responses come back late and out of order, their data lands with them
    cycles(300);
    order = '{3, 1, 2};
    foreach (order[i]) begin
      axi.release_seq(order[i]);
      while (axi.bursts[order[i]].b_edge < 0) cycles(1);
      cycles($urandom_range(60, 20));
    end
    last_old_edge = axi.bursts[2].b_edge;

    begin
      int waited;
      waited = 0;
      while (axi.bursts.size() <= 4 && waited++ < 2000) cycles(1);
    end
    if (axi.bursts.size() <= 4) error("no burst after the old responses");
    else begin
      if (axi.bursts[4].addr != axi.bursts[0].addr)
        error($sformatf(
              "restart at 0x%012h, expected 0x%012h", axi.bursts[4].addr, axi.bursts[0].addr));
      figure($sformatf(
             "cycles from the last old response to the restart %0d",
             axi.bursts[4].aw_edge - last_old_edge
             ));
    end

    while (!done) cycles(10);
    disarm();
    wait_trace_idle();
    read(RegTraceLost, lost);
    if (lost != 32'(lost_beats()))
      error($sformatf("TRACE_LOST %0d, expected %0d", lost, lost_beats()));
    read(RegTraceStatus, status);
    if (status[TraceError]) error($sformatf("TRACE_STATUS 0x%08h: error after the clear", status));
    read_drops(drops);
    accounted_stream(int'(axi.bursts[0].addr - buffer_base), records);
    account_events(records, lost_beats(), drops, "run");
    finish_trace();
  endtask
endclass

// SWEEP OF ONE TABLE AFTER DISARM
class gz_test_sweep extends gz_test_trace_base;
  int table_id;

  function new(virtual gz_bus_if vif, string test_name, int table_id);
    super.new(test_name, vif, 800_000);
    this.table_id = table_id;
  endfunction

  virtual task body();
    gz_stim_random fresh;
    gz_stim_proto proto;
    gz_stim_chatter chatter;
    bit [31:0] drops;
    bit [31:0] irq;

    configure();
    axi.aw_stall_pct = 10;
    axi.w_stall_pct  = 10;
    axi.b_delay_max  = 12;
    enable_writer(48'h0000_2000_0770, 32'h1F40);

    fresh   = new();
    proto   = new(8'h77);
    chatter = new(3, 40);
    arm();
    push_stim(fresh, 600);
    push_stim(proto, 600);
    push_stim(chatter, 400);
    reader_stop = 1'b0;
    fork
      begin
        run_samples();
        reader_stop = 1'b1;
      end
      reader(20, 80, 64);
    join
    disarm();
    wait_trace_idle();
    read_drops(drops);
    account_events(stream, 0, drops, "fill");

    sweep_exact(table_id, "sweep after DISARM");
    read(RegIrqStatus, irq);
    if (!irq[IrqSweepDone]) error($sformatf("IRQ_STATUS 0x%08h without sweep_done", irq));
    finish_trace();
  endtask
endclass

// SWEEP WHILE ARMED
class gz_test_sweep_live extends gz_test_trace_base;
  localparam int WriterMargin = 1024;

  function new(virtual gz_bus_if vif);
    super.new("sweep_live", vif, 1_500_000);
  endfunction

  virtual task body();
    gz_stim_random fresh;
    gz_stim_chatter chatter;
    bit [31:0] drops;
    bit [31:0] status;
    bit [127:0] states[$];
    bit [127:0] trans[$];
    int state_cycles;
    int trans_cycles;
    bit done;
    bit [63:0] run_vec;

    configure();
    axi.aw_stall_pct = 5;
    axi.w_stall_pct  = 5;
    enable_writer(48'h0000_4000_0130, 32'h4000);

    // tables half full, then A B A B chatter with long runs while two sweeps run
    fresh   = new();
    chatter = new(2, 0);
    arm();
    push_stim(fresh, 500);
    for (int i = 0; i < 6; i++) begin
      push_stim(chatter, 2000);
      run_vec = random64();
      for (int j = 0; j < 1500; j++) push_vec(run_vec);
    end
    done = 1'b0;
    fork
      begin
        run_samples();
        done = 1'b1;
      end
    join_none
    cycles(800);

    start_sweep(TableState);
    wait_sweep(state_cycles, status);
    if (!status[SweepDone]) error($sformatf("live state sweep: SWEEP_STATUS 0x%08h", status));
    start_sweep(TableTrans);
    wait_sweep(trans_cycles, status);
    if (!status[SweepDone]) error($sformatf("live transition sweep: SWEEP_STATUS 0x%08h", status));
    if (done) error("traffic ended before the live sweeps did");
    while (!done) begin
      cycles(50);
      drain();
    end
    disarm();
    wait_trace_idle();

    split(stream, TypeState, states);
    split(stream, TypeTrans, trans);
    tracer.check_live_sweep(TableState, states, "live state sweep");
    tracer.check_live_sweep(TableTrans, trans, "live transition sweep");
    check_bound("state", state_cycles, (DictEntries + 1) * TblReadBound + WriterMargin);
    check_bound("transition", trans_cycles, TransEntries * TblReadBound + WriterMargin);
    read_drops(drops);
    account_events(stream, 0, drops, "run");

    sweep_exact(TableState, "state sweep after DISARM");
    sweep_exact(TableTrans, "transition sweep after DISARM");
    finish_trace();
  endtask

  function void check_bound(string what, int taken_cycles, int bound);
    figure($sformatf("live %s sweep cycles %0d, bound %0d", what, taken_cycles, bound));
    if (taken_cycles > bound)
      error($sformatf("live %s sweep took %0d cycles, above %0d", what, taken_cycles, bound));
  endfunction
endclass

// SWEEP CANCEL
class gz_test_sweep_cancel extends gz_test_trace_base;
  function new(virtual gz_bus_if vif);
    super.new("sweep_cancel", vif, 800_000);
  endfunction

  virtual task body();
    gz_stim_random fresh;
    bit [31:0] drops;
    bit [31:0] status;
    bit [31:0] wrptr;
    bit [127:0] trans[$];
    bit [127:0] expected[$];
    longint cancel_edge;
    int after_cancel;
    int bursts;
    int taken_cycles;

    configure();
    axi.aw_stall_pct = 10;
    axi.w_stall_pct  = 10;
    enable_writer(48'h0000_5000_0E80, 32'h4000);

    fresh = new();
    arm();
    push_stim(fresh, 1500);
    reader_stop = 1'b0;
    fork
      begin
        run_samples();
        reader_stop = 1'b1;
      end
      reader(20, 60, 64);
    join
    disarm();
    wait_trace_idle();
    read_drops(drops);
    account_events(stream, 0, drops, "fill");

    // cancel once the first sweep records have landed
    stream.delete();
    start_sweep(TableTrans);
    begin
      int waited;
      waited = 0;
      while (axi.beats_accepted == 0 || tracer.landings.size() == 0 ||
             tracer.landings[tracer.landings.size()-1].record[127:124] != 4'(TypeTrans)) begin
        cycles(1);
        if (++waited > 5000) break;
      end
    end
    cycles($urandom_range(40, 5));
    cancel_edge = vif.edges;
    command(CmdSweepCancel);
    wait_sweep(taken_cycles, status);
    if (!status[SweepCancelled])
      error($sformatf("SWEEP_STATUS 0x%08h after SWEEP_CANCEL, cancelled not set", status));
    wait_trace_idle();

    after_cancel = 0;
    foreach (tracer.landings[i])
      if (tracer.landings[i].at_edge > cancel_edge &&
        tracer.landings[i].record[127:124] == 4'(TypeTrans))
        after_cancel++;
    split(stream, TypeTrans, trans);
    tracer.exp_sweep(TableTrans, expected);
    tracer.compare_sweep(TableTrans, trans, 1'b1, "cancelled sweep");
    if (trans.size() >= expected.size())
      error($sformatf("cancelled sweep wrote all %0d records", trans.size()));
    figure($sformatf(
           "sweep records landed after SWEEP_CANCEL %0d of %0d written", after_cancel, trans.size()
           ));

    // nothing more after the cancel, and a full sweep afterwards
    bursts = axi.bursts.size();
    cycles(1000);
    read_wrptr(wrptr);
    if (axi.bursts.size() != bursts || wrptr != sw_rdptr)
      error($sformatf(
            "writing went on after the cancelled sweep was idle: %0d bursts",
            axi.bursts.size() - bursts
            ));
    sweep_exact(TableTrans, "sweep after cancel");
    finish_trace();
  endtask
endclass

// RESET WITH THE AXI SIDE BUSY
class gz_test_reset_axi extends gz_test_trace_base;
  function new(virtual gz_bus_if vif);
    super.new("reset_axi", vif, 600_000);
  endfunction

  // Waits until an error response has been seen in this phase and a burst is out (with
  // part of its data accepted when mid_data is set). Errors are cleared as software would.
  task wait_reset_point(string what, bit mid_data);
    int waited;
    int errors_before;
    errors_before = axi.responses_error;
    waited = 0;
    forever begin
      if (axi.responses_error > errors_before &&
          (mid_data ? (axi.w_queue.size() != 0 && axi.w_queue[0].data.size() != 0) :
           axi.outstanding() != 0))
        break;
      if (axi.stopped && !axi.error_cleared && axi.old_done()) begin
        model.note_busy(model.tbl_busy, model.sweep_busy, 1'b1);
        clear_error();
      end
      cycles(1);
      if (++waited > 40_000) begin
        error($sformatf("%s: no error response followed by a burst in flight", what));
        break;
      end
    end
  endtask

  // Reset, then an APB write and a sample in the first cycle after the end of reset.
  task reset_now(string what);
    bit [31:0] value;

    env.bus.enable = 1'b0;
    env.bus.queue.delete();
    vif.dbg_valid = 1'b0;
    vif.rst_n = 1'b0;
    tracer.stop();
    stream.delete();
    reader_stop = 1'b1;
    cycles($urandom_range(6, 2));
    if (axi.bursts.size() != 0 || axi.b_current != null)
      error($sformatf("%s: the AXI model kept bursts through reset", what));

    release_with_access(32'h0000_1234, what);

    read_check(RegIrqEnable);
    read_check(RegUnarmedLo);
    read(RegTraceStatus, value);
    if (value != 32'h1) error($sformatf("%s: TRACE_STATUS 0x%08h after reset", what, value));
    read(RegTraceWrptr, value);
    if (value != 0) error($sformatf("%s: TRACE_WRPTR 0x%08h after reset", what, value));
    read(RegTraceLost, value);
    if (value != 0) error($sformatf("%s: TRACE_LOST 0x%08h after reset", what, value));
    read(RegSweepStatus, value);
    if (value != 0) error($sformatf("%s: SWEEP_STATUS 0x%08h after reset", what, value));
    cycles(50);  // the AXI model flags any valid before the writer is enabled
  endtask

  virtual task body();
    gz_stim_random fresh;
    bit [31:0] drops;
    bit [31:0] value;

    // reset in the middle of a burst, with errors under backpressure
    configure();
    axi.aw_stall_pct = 40;
    axi.w_stall_pct = 40;
    axi.b_delay_max = 20;
    axi.error_pct = 30;
    enable_writer(48'h0000_6000_0FD0, 32'h2000);
    fresh = new();
    arm();
    push_stim(fresh, 2000);
    cycles(100);
    wait_reset_point("trace", 1'b1);
    reset_now("reset during a burst");

    // reset in the middle of a sweep
    configure();
    axi.error_pct = 0;
    enable_writer(48'h0000_6000_0FD0, 32'h2000);
    arm();
    push_stim(fresh, 600);
    reader_stop = 1'b0;
    fork
      begin
        run_samples();
        reader_stop = 1'b1;
      end
      reader(10, 40, 64);
    join
    disarm();
    wait_trace_idle();
    tracer.flush_events();
    axi.error_pct = 30;
    stream.delete();
    start_sweep(TableTrans);
    cycles($urandom_range(80, 30));
    wait_reset_point("sweep", 1'b0);
    read(RegSweepStatus, value);
    if (!value[SweepBusy])
      error($sformatf("SWEEP_STATUS 0x%08h: sweep over before the reset", value));
    reset_now("reset during a sweep");

    // normal operation afterwards
    axi.aw_stall_pct = 10;
    axi.w_stall_pct = 10;
    axi.error_pct = 0;
    configure();
    enable_writer(48'h0000_6000_0FD0, 32'h2000);
    arm();
    push_stim(fresh, 300);
    reader_stop = 1'b0;
    fork
      begin
        run_samples();
        reader_stop = 1'b1;
      end
      reader(10, 40, 64);
    join
    disarm();
    wait_trace_idle();
    read_drops(drops);
    account_events(stream, 0, drops, "after reset");
    sweep_exact(TableState, "state sweep after reset");
    finish_trace();
  endtask
endclass

// DIRECTORY SWEEP
class gz_test_sweep_dir extends gz_test_trace_base;
  localparam int TypeDir = 4;
  localparam int TypeChunk = 5;
  localparam int CycleSet = 11;  // literals cycle over more IDs than the deepest block
  localparam int LearnThreshold = 24;
  localparam int CancelWindow = 64;  // cycles after SWEEP_CANCEL for the record in flight to land
  localparam bit [63:0] UserIdleVec = 64'h0;

  typedef struct {
    bit [63:0] vecs[$];
    int lens[$];
  } gz_content_t;

  gz_content_t contents[$];

  function new(virtual gz_bus_if vif);
    super.new("sweep_dir", vif, 2_000_000);
    env.cfg.idle_value = '0;
    env.cfg.idle_care  = 64'hFF;  // a vector with a zero low byte is idle
    env.cfg.idle_cfg   = 32'h0001_0010;
  endfunction

  // STIMULUS
  function bit [63:0] active(int family, int k);
    return {24'(family), 32'(k), 8'h5A};
  endfunction

  function void add_content(bit [63:0] vecs[$], int lens[$]);
    gz_content_t content;
    content.vecs = vecs;
    content.lens = lens;
    contents.push_back(content);
  endfunction

  function void push_sym(bit [63:0] vec, int length);
    for (int i = 0; i < length; i++) push_vec(vec);
  endfunction

  // One transaction, then idle samples enough for the engine to retire it
  function void push_content(gz_content_t content, bit [63:0] idle_vec);
    int symbols;
    symbols = 0;
    foreach (content.vecs[i]) begin
      push_sym(content.vecs[i], content.lens[i]);
      symbols++;
    end
    push_sym(idle_vec, $urandom_range(4, 1) + symbols / 2);
  endfunction

  function void short_content(int family, int max_length);
    bit [63:0] vecs[$];
    int lens[$];
    repeat ($urandom_range(
        3, 1
    )) begin
      vecs.push_back(active(family, $urandom_range(15)));
      lens.push_back($urandom_range(max_length, 1));
    end
    add_content(vecs, lens);
  endfunction

  function void literal_content(int family, int symbols, int max_length);
    bit [63:0] vecs[$];
    int lens[$];
    for (int j = 0; j < symbols; j++) begin
      vecs.push_back(active(family, j % CycleSet));
      lens.push_back($urandom_range(max_length, 1));
    end
    add_content(vecs, lens);
  endfunction

  // Literals, a pattern of depth symbols repeated, then literals
  function void block_content(int family, int depth, int repeats, int max_length);
    bit [63:0] vecs[$];
    int lens[$];
    bit [63:0] pattern[$];
    int pattern_lens[$];
    for (int j = 0; j < $urandom_range(3); j++) begin
      vecs.push_back(active(family, 100 + j));
      lens.push_back(1);
    end
    for (int j = 0; j < depth; j++) begin
      pattern.push_back(active(family, j));
      pattern_lens.push_back($urandom_range(max_length, 1));
    end
    for (int r = 0; r < repeats; r++) begin
      vecs = {vecs, pattern};
      lens = {lens, pattern_lens};
    end
    for (int j = 0; j < $urandom_range(3); j++) begin
      vecs.push_back(active(family, 200 + j));
      lens.push_back($urandom_range(max_length, 1));
    end
    add_content(vecs, lens);
  endfunction

  function void run_content(int family, int long_length);
    bit [63:0] vecs[$];
    int lens[$];
    vecs = '{active(family, 0), active(family, 1), active(family, 2)};
    lens = '{$urandom_range(40, 2), long_length, $urandom_range(3, 1)};
    add_content(vecs, lens);
  endfunction

  // Pushes every content 1 to 3 times in random order
  function void push_contents(int first, bit [63:0] idle_vec);
    int order[$];
    for (int i = first; i < contents.size(); i++) repeat ($urandom_range(3, 1)) order.push_back(i);
    order.shuffle();
    foreach (order[i]) push_content(contents[order[i]], idle_vec);
  endfunction

  task run_with_reader();
    reader_stop = 1'b0;
    fork
      begin
        run_samples();
        reader_stop = 1'b1;
      end
      reader(20, 80, 64);
    join
  endtask

  // RECORDS
  static function string dir_text(bit [127:0] r);
    case (int'(r[127:124]))
      TypeDir:
      return $sformatf(
          "directory %0d signature 0x%011h head %0d length %0d runaway %0d count %0d",
          r[123:112],
          r[111:68],
          r[67:57],
          int'(r[56:49]) + 1,
          r[48],
          r[47:0]
      );
      TypeChunk:
      return $sformatf(
          "chunk %0d of directory %0d next %0d tokens 0x%016h",
          r[111:101],
          r[123:112],
          r[100:90],
          r[63:0]
      );
      default: return gz_trace_checker::record_text(r);
    endcase
  endfunction

  // Directory and chunk records against the model; with prefix set a shorter stream passes
  function void compare_dir(bit [127:0] seen[$], bit prefix, string what);
    bit [127:0] expected[$];
    int errors_before;
    model.exp_sweep(TableDir, expected);
    errors_before = gz_errors::count;
    if (!prefix && seen.size() != expected.size())
      error($sformatf("%s: %0d sweep records, expected %0d", what, seen.size(), expected.size()));
    if (seen.size() > expected.size())
      error($sformatf(
            "%s: %0d sweep records, more than the %0d expected", what, seen.size(), expected.size()
            ));
    foreach (seen[i]) begin
      if (i >= expected.size()) break;
      if (seen[i] != expected[i]) begin
        error(
            $sformatf(
            "%s record %0d: seen %s, expected %s", what, i, dir_text(seen[i]), dir_text(expected[i])
            ));
        if (gz_errors::count - errors_before > 20) break;
      end
    end
  endfunction

  // Every directory record is followed by its chain, head first, each chunk linking to the
  // next and the last to itself; checked on the records alone
  function void check_chains(bit [127:0] seen[$], bit prefix, string what);
    int i;
    i = 0;
    while (i < seen.size()) begin
      int index;
      int chunks;
      int chunk;
      if (seen[i][127:124] != 4'(TypeDir)) begin
        error($sformatf(
              "%s record %0d: %s where a directory record was due", what, i, dir_text(seen[i])));
        return;
      end
      index  = int'(seen[i][123:112]);
      chunks = (int'(seen[i][56:49]) + 1 + 3) / 4;
      chunk  = int'(seen[i][67:57]);
      i++;
      for (int c = 0; c < chunks; c++, i++) begin
        bit [127:0] r;
        if (i >= seen.size()) begin
          if (!prefix)
            error($sformatf("%s: directory %0d ends after %0d of %0d chunks", what, index, c, chunks
                  ));
          return;
        end
        r = seen[i];
        if (r[127:124] != 4'(TypeChunk) || int'(r[123:112]) != index || int'(r[111:101]) != chunk ||
            r[89:64] != '0 || (c == chunks - 1) != (int'(r[100:90]) == chunk)) begin
          error($sformatf(
                "%s record %0d: %s, expected chunk %0d of %0d of directory %0d at chunk %0d",
                what,
                i,
                dir_text(
                    r
                ),
                c,
                chunks,
                index,
                chunk
                ));
          return;
        end
        chunk = int'(r[100:90]);
      end
    end
  endfunction

  task sweep_dir_exact(string what, output int records, output int taken_cycles);
    bit [127:0] records_seen[$];
    bit [ 31:0] status;
    bit [ 31:0] irq;
    write(RegIrqStatus, 32'd1 << IrqSweepDone);
    stream.delete();
    start_sweep(TableDir);
    wait_sweep(taken_cycles, status);
    if (!status[SweepDone] || status[SweepCancelled])
      error($sformatf("%s: SWEEP_STATUS 0x%08h, expected done and not cancelled", what, status));
    wait_trace_idle();
    records_seen = stream;
    compare_dir(records_seen, 1'b0, what);
    check_chains(records_seen, 1'b0, what);
    read(RegIrqStatus, irq);
    if (!irq[IrqSweepDone]) error($sformatf("%s: IRQ_STATUS 0x%08h without sweep_done", what, irq));
    records = records_seen.size();
    figure($sformatf("%s %0d records in %0d cycles", what, records, taken_cycles));
  endtask

  // CANCEL INSIDE A CHUNK RUN
  // The sweep is cancelled once a chunk record a few chunks into the longest chain has landed.
  task cancel_in_chain(int sweep_cycles, int sweep_records);
    bit [127:0] expected[$];
    bit [127:0] seen[$];
    bit [31:0] status;
    gz_txn_entry entry;
    int target;
    int target_chunks;
    int landed_before;
    int late;
    int chain_left;
    int taken_cycles;
    longint cancel_edge;
    longint last_edge;
    int waited;

    target = -1;
    target_chunks = 0;
    for (int i = 0; i < int'(gz_model_defs::DirEntries); i++)
      if (model.get_dir(i, entry) && entry.chunks > target_chunks) begin
        target = i;
        target_chunks = entry.chunks;
      end
    if (target_chunks < 32) begin
      error($sformatf("longest chain has %0d chunks, too short to cancel inside", target_chunks));
      return;
    end
    void'(model.get_dir(target, entry));

    axi.aw_stall_pct = 0;
    axi.w_stall_pct  = 0;
    axi.b_delay_max  = 4;
    stream.delete();
    landed_before = tracer.landings.size();
    start_sweep(TableDir);
    waited = 0;
    forever begin
      bit [127:0] r;
      cycles(1);
      if (tracer.landings.size() > landed_before) begin
        r = tracer.landings[tracer.landings.size()-1].record;
        if (r[127:124] == 4'(TypeChunk) && int'(r[123:112]) == target &&
            int'(r[111:101]) - entry.head >= 3)
          break;
      end
      if (++waited > 4 * sweep_cycles + 1000) begin
        error($sformatf("no chunk record of directory %0d landed", target));
        break;
      end
    end
    cancel_edge = vif.edges;
    command(CmdSweepCancel);
    wait_sweep(taken_cycles, status);
    if (!status[SweepCancelled] || !status[SweepDone])
      error($sformatf("SWEEP_STATUS 0x%08h after SWEEP_CANCEL, expected done and cancelled", status
            ));
    wait_trace_idle();

    // an exact prefix that stops inside the chain of the target entry
    seen = stream;
    compare_dir(seen, 1'b1, "cancelled directory sweep");
    check_chains(seen, 1'b1, "cancelled directory sweep");
    model.exp_sweep(TableDir, expected);
    if (seen.size() == 0 || seen.size() >= expected.size()) begin
      error($sformatf(
            "cancelled directory sweep wrote %0d of %0d records", seen.size(), expected.size()));
      return;
    end
    if (expected[seen.size()][127:124] != 4'(TypeChunk) ||
        int'(expected[seen.size()][123:112]) != target)
      error($sformatf(
            "cancelled directory sweep stopped at %s, not inside the chain of directory %0d",
            dir_text(
                seen[seen.size()-1]
            ),
            target
            ));

    // nothing after the record in flight: every record lands within the window
    late = 0;
    last_edge = cancel_edge;
    for (int i = landed_before; i < tracer.landings.size(); i++) begin
      if (tracer.landings[i].at_edge > last_edge) last_edge = tracer.landings[i].at_edge;
      if (tracer.landings[i].at_edge > cancel_edge + longint'(CancelWindow)) late++;
    end
    if (late != 0)
      error($sformatf(
            "%0d sweep records landed more than %0d cycles after SWEEP_CANCEL", late, CancelWindow
            ));
    // the chain left after the cancel is long enough that records written on would be late
    chain_left = 0;
    for (int i = seen.size(); i < expected.size(); i++)
      if (expected[i][127:124] == 4'(TypeChunk) && int'(expected[i][123:112]) == target)
        chain_left++;
    if (chain_left * sweep_cycles < 2 * CancelWindow * sweep_records)
      error($sformatf(
            "%0d chunks of the chain left after the cancel at %0d cycles a record: too few to see more",
            chain_left,
            sweep_cycles / sweep_records
            ));
    figure($sformatf(
           "cancelled at chunk %0d of %0d of directory %0d, %0d records written, %0d chunks left, last landed %0d cycles after SWEEP_CANCEL, busy for %0d cycles",
           int'(seen[seen.size()-1][111:101]) - entry.head,
           target_chunks,
           target,
           seen.size(),
           chain_left,
           last_edge - cancel_edge,
           taken_cycles
           ));
  endtask

  virtual task body();
    bit [31:0] drops;
    bit [63:0] learned_idle;
    int records;
    int taken_cycles;
    int user_contents;

    configure();
    axi.aw_stall_pct = 10;
    axi.w_stall_pct  = 10;
    axi.b_delay_max  = 12;
    enable_writer(48'h0000_7000_0520, 32'h8000);

    // user idle: short, literal, block, long-run and runaway transactions
    for (int i = 0; i < 16; i++) short_content(1, 3);
    for (int i = 0; i < 5; i++) literal_content(2 + i, $urandom_range(120, 12), 2);
    for (int d = 2; d <= 8; d++) block_content(10 + d, d, $urandom_range(12, 2), 2);
    block_content(20, 2, 2100, 1);
    run_content(21, 3000);
    run_content(22, 16_385 + $urandom_range(100));
    literal_content(23, 300, 1);
    literal_content(24, 280, 2);
    user_contents = contents.size();
    arm();
    push_sym(UserIdleVec, 4);
    push_contents(0, UserIdleVec);
    run_with_reader();
    disarm();

    // learned idle: runs stay below the threshold, so only the idle vector is learned
    env.cfg.idle_cfg = (32'd1 << 17) | 32'(LearnThreshold);
    configure();
    learned_idle = active(30, 0);
    for (int i = 0; i < 12; i++) short_content(31, 4);
    for (int d = 2; d <= 5; d++) block_content(31 + d, d, $urandom_range(6, 2), 3);
    literal_content(40, $urandom_range(60, 20), 3);
    for (int i = 0; i < 4; i++) contents.push_back(contents[$urandom_range(15)]);
    arm();
    push_sym(learned_idle, LearnThreshold + 6);
    push_contents(user_contents, learned_idle);
    run_with_reader();
    disarm();
    if (model.idle_id_word(0) == '0) error("the idle vector of the second arm was not learned");

    wait_trace_idle();
    read_drops(drops);
    account_events(stream, 0, drops, "store");
    figure($sformatf(
           "directory entries %0d, chunks %0d",
           model.txn_used(),
           gz_model_defs::PoolChunks - model.pool_free()
           ));

    sweep_dir_exact("directory sweep after DISARM", records, taken_cycles);
    cancel_in_chain(taken_cycles, records);
    sweep_dir_exact("directory sweep after cancel", records, taken_cycles);
    finish_trace();
  endtask
endclass

// SWEEP_CTRL AND SWEEP_CANCEL
// SWEEP_CTRL refuses the chunk table, so a sweep started after such a write sweeps the
// table it held. SWEEP_CANCEL then ends sweeps in the access after SWEEP_START, while
// entries are skipped, inside a chunk chain, with the writer unable to issue a burst, and
// beside table reads. Each cancelled sweep is an exact prefix, and full sweeps and CLEAR
// follow.
class gz_test_sweep_table extends gz_test_sweep_dir;
  localparam int CancelBound = 200;  // cycles from the cancel, or the writer's release, to idle
  localparam int IdleLimit = 4000;

  function new(virtual gz_bus_if vif);
    longint max_cycles;
    super.new(vif);
    name = "sweep_table";
    if (!$value$plusargs("max_cycles=%d", max_cycles)) env.watchdog.max_cycles = 1_000_000;
  endfunction

  // One SWEEP_CTRL write: pslverr for table 3 (the chunk table), and the old value kept
  task sweep_ctrl(bit [31:0] data, bit [3:0] strb);
    bit [31:0] old_value;
    bit [31:0] merged;
    bit [31:0] value;
    bit slverr;
    bit illegal;
    read(RegSweepCtrl, old_value);
    merged = old_value;
    for (int i = 0; i < 4; i++) if (strb[i]) merged[8*i+:8] = data[8*i+:8];
    merged &= 32'h3;
    illegal = merged == 32'(TableChunk);
    env.apb.write(RegSweepCtrl, data, strb, slverr);
    if (slverr !== illegal)
      error($sformatf("SWEEP_CTRL write 0x%08h strobes %b: pslverr %b, expected %b", data, strb,
                      slverr, illegal));
    read(RegSweepCtrl, value);
    sb.check_reg(RegSweepCtrl, value);
    if (value != (illegal ? old_value : merged))
      error($sformatf("SWEEP_CTRL reads 0x%08h after writing 0x%08h strobes %b over 0x%08h",
                      value, data, strb, old_value));
  endtask

  function void compare_table(int table_id, bit [127:0] seen[$], bit prefix, string what);
    if (table_id == TableDir) begin
      compare_dir(seen, prefix, what);
      check_chains(seen, prefix, what);
    end else begin
      tracer.compare_sweep(table_id, seen, prefix, what);
    end
  endfunction

  function int full_records(int table_id);
    bit [127:0] expected[$];
    if (table_id == TableDir) model.exp_sweep(TableDir, expected);
    else tracer.exp_sweep(table_id, expected);
    return expected.size();
  endfunction

  // SWEEP_START straight after a refused write of table 3
  task sweep_after_refused(int table_id);
    string what;
    bit [31:0] status;
    int taken_cycles;
    what = $sformatf("sweep of table %0d after SWEEP_CTRL = 3", table_id);
    sweep_ctrl(32'(table_id), 4'hF);
    sweep_ctrl(32'(TableChunk), 4'hF);
    stream.delete();
    command(CmdSweepStart);
    model.note_busy(model.tbl_busy, 1'b1, model.trace_error);
    wait_sweep(taken_cycles, status);
    if (!status[SweepDone] || status[SweepCancelled])
      error($sformatf("%s: SWEEP_STATUS 0x%08h, expected done and not cancelled", what, status));
    wait_trace_idle();
    compare_table(table_id, stream, 1'b0, what);
    figure($sformatf("%s: %0d records in %0d cycles", what, stream.size(), taken_cycles));
  endtask

  task wait_cancelled(longint from_edge, string what);
    bit [31:0] status;
    longint waited;
    forever begin
      read(RegSweepStatus, status);
      if (!status[SweepBusy]) break;
      if (vif.edges - from_edge > IdleLimit) begin
        error($sformatf("%s: SWEEP_STATUS 0x%08h still busy %0d cycles after SWEEP_CANCEL", what,
                        status, IdleLimit));
        break;
      end
    end
    model.note_busy(model.tbl_busy, 1'b0, model.trace_error);
    waited = vif.edges - from_edge;
    if (waited > CancelBound)
      error($sformatf("%s: sweep busy for %0d cycles after SWEEP_CANCEL", what, waited));
    if (!status[SweepDone] || !status[SweepCancelled])
      error($sformatf("%s: SWEEP_STATUS 0x%08h, expected done and cancelled", what, status));
    figure($sformatf("%s: idle %0d cycles after the cancel", what, waited));
  endtask

  // A chunk record that is not the last of its chain
  task wait_inside_chain(int landed_before, string what);
    int waited;
    waited = 0;
    forever begin
      if (tracer.landings.size() > landed_before) begin
        bit [127:0] r;
        r = tracer.landings[tracer.landings.size()-1].record;
        if (r[127:124] == 4'(TypeChunk) && r[100:90] != r[111:101]) break;
      end
      cycles(1);
      if (++waited > 20_000) begin
        error($sformatf("%s: no chunk record inside a chain landed", what));
        break;
      end
    end
  endtask

  task cancel_case(int table_id, string point);
    string what;
    bit [31:0] irq;
    bit [31:0] data[8];
    bit [31:0] status;
    longint from_edge;
    int landed_before;
    int full;

    what = $sformatf("cancel of table %0d sweep %s", table_id, point);
    write(RegIrqStatus, 32'd1 << IrqSweepDone);
    write(RegSweepCtrl, 32'(table_id));
    stream.delete();
    landed_before = tracer.landings.size();
    full = full_records(table_id);
    if (point == "blocked") axi.aw_accept_limit = axi.bursts.size();
    command(CmdSweepStart);
    model.note_busy(model.tbl_busy, 1'b1, model.trace_error);
    case (point)
      "start": ;
      "skip": cycles($urandom_range(400, 50));
      "chain": wait_inside_chain(landed_before, what);
      "blocked": cycles(300);
      default: begin
        table_read(TableState, $urandom_range(DictEntries - 1), data, status);
        table_read(TableTrans, $urandom_range(TransEntries - 1), data, status);
      end
    endcase
    from_edge = vif.edges;
    command(CmdSweepCancel);
    if (point == "reads")
      repeat (4) table_read(TableState, $urandom_range(DictEntries - 1), data, status);
    if (point == "blocked") begin
      cycles(100);
      axi.aw_accept_limit = -1;
      from_edge = vif.edges;
    end
    wait_cancelled(from_edge, what);
    read(RegIrqStatus, irq);
    if (!irq[IrqSweepDone]) error($sformatf("%s: IRQ_STATUS 0x%08h without sweep_done", what, irq));
    wait_trace_idle();
    compare_table(table_id, stream, 1'b1, what);
    if (stream.size() >= full)
      error($sformatf("%s: all %0d records written", what, full));
    figure($sformatf("%s: %0d of %0d records", what, stream.size(), full));
  endtask

  virtual task body();
    bit [31:0] drops;
    int records;
    int taken_cycles;

    configure();
    axi.aw_stall_pct = 10;
    axi.w_stall_pct  = 10;
    axi.b_delay_max  = 12;
    enable_writer(48'h0000_7800_0340, 32'h8000);

    // short transactions, and literal ones long enough for chains of several chunks
    for (int i = 0; i < 12; i++) short_content(1, 3);
    for (int i = 0; i < 4; i++) literal_content(2 + i, $urandom_range(60, 24), 2);
    for (int d = 2; d <= 4; d++) block_content(10 + d, d, $urandom_range(6, 2), 2);
    arm();
    push_sym(UserIdleVec, 4);
    push_contents(0, UserIdleVec);
    run_with_reader();
    disarm();
    wait_trace_idle();
    read_drops(drops);
    account_events(stream, 0, drops, "store");

    // SWEEP_CTRL values, then sweeps started after a refused write
    sweep_ctrl(32'(TableDir), 4'hF);
    sweep_ctrl(32'(TableChunk), 4'hF);
    sweep_ctrl(32'(TableChunk), 4'b0001);
    sweep_ctrl(32'hFFFF_FFFF, 4'hF);
    sweep_ctrl(32'hFFFF_FFFD, 4'hF);
    sweep_ctrl(32'h0000_0303, 4'b0010);
    sweep_ctrl(32'h0000_0007, 4'b1110);
    for (int table_id = 0; table_id < 3; table_id++) sweep_after_refused(table_id);

    // SWEEP_CANCEL at every point of a sweep
    for (int table_id = 0; table_id < 3; table_id++) cancel_case(table_id, "start");
    cancel_case(TableTrans, "skip");
    cancel_case(TableDir, "skip");
    cancel_case(TableDir, "chain");
    cancel_case(TableTrans, "blocked");
    cancel_case(TableDir, "blocked");
    cancel_case(TableState, "reads");

    // full sweeps and CLEAR afterwards
    sweep_exact(TableState, "state sweep after the cancels");
    sweep_exact(TableTrans, "transition sweep after the cancels");
    sweep_dir_exact("directory sweep after the cancels", records, taken_cycles);
    write(RegError, 32'h3);
    clear();
    read_check(RegError);
    read_check(RegTxnUsed);
    finish_trace();
  endtask
endclass
