// Top-level trace writer tests: enable, error clear and error responses in several orders.

// ENABLE, DISABLE, CLEAR AND ERROR ORDERS
// Four warm-up bursts answer OKAY, so the failed burst is never at offset zero and a
// restart at the rewind address can be told from a restart at the buffer start.
class gz_test_trace_order extends gz_test_trace_base;
  localparam int Held = 4;  // bursts kept back after the warm-up, seq 4 to 7
  localparam int FirstHeld = 4;
  localparam int QuietCycles = 300;
  localparam int RestartLimit = 4000;

  string order;
  int failed;
  int pre_records;  // records read before the buffer starts over
  bit done;

  function new(virtual gz_bus_if vif, string test_name, string order_name);
    super.new(test_name, vif, 800_000);
    order = order_name;
  endfunction

  // WRITER CONTROL
  // The enable is written low then high, with TRACE_RDPTR zeroed in between as
  // software must do before it enables the writer.
  task restart_writer();
    write(RegTraceCtrl, 32'd0);
    write(RegTraceRdptr, 32'd0);
    write(RegTraceCtrl, 32'd1);
    sw_rdptr = 0;
    pre_records = stream.size();
    tracer.start_buffer(buffer_base, buffer_size, vif.edges);
  endtask

  task expect_error_bit(bit expected, string what);
    bit [31:0] status;
    read(RegTraceStatus, status);
    if (status[TraceError] != expected)
      error($sformatf("%s: TRACE_STATUS 0x%08h, error expected %0d", what, status, expected));
  endtask

  task expect_wrptr(bit [31:0] expected, string what);
    bit [31:0] wrptr;
    read(RegTraceWrptr, wrptr);
    if (wrptr != expected)
      error($sformatf("%s: TRACE_WRPTR 0x%0h, expected 0x%0h", what, wrptr, expected));
  endtask

  task wait_held_bursts();
    int waited;
    waited = 0;
    while (axi.bursts.size() < FirstHeld + Held ||
           axi.bursts[FirstHeld+Held-1].last_edge < 0) begin
      cycles(1);
      if (++waited > RestartLimit) begin
        error("the four held bursts did not complete their data");
        break;
      end
    end
  endtask

  task wait_old_responses();
    int waited;
    waited = 0;
    while (!axi.old_done()) begin
      cycles(1);
      if (++waited > RestartLimit) begin
        error("old bursts still without response");
        break;
      end
    end
  endtask

  task release_old_out_of_order();
    int order_seq[$];
    for (int seq = FirstHeld; seq < FirstHeld + Held; seq++)
      if (axi.bursts[seq].b_edge < 0) order_seq.push_back(seq);
    order_seq.shuffle();
    foreach (order_seq[i]) begin
      axi.release_seq(order_seq[i]);
      while (axi.bursts[order_seq[i]].b_edge < 0) cycles(1);
      cycles($urandom_range(40, 5));
    end
  endtask

  // The first burst after the clear starts at offset zero, within a bound
  task expect_restart_at_zero(int first_new);
    int waited;
    waited = 0;
    while (axi.bursts.size() <= first_new && waited++ < RestartLimit) cycles(1);
    if (axi.bursts.size() <= first_new) begin
      error($sformatf("no burst within %0d cycles of the clear", RestartLimit));
      return;
    end
    if (axi.bursts[first_new].addr != buffer_base)
      error($sformatf("restart at 0x%012h, expected the buffer start 0x%012h, not 0x%012h",
                      axi.bursts[first_new].addr, buffer_base, axi.bursts[failed].addr));
    figure($sformatf("first burst after the clear at offset 0x%0h",
                     axi.bursts[first_new].addr - buffer_base));
  endtask

  // ERROR
  // Burst seq answers SLVERR or DECERR, alone or with every held burst
  task fail_burst(int seq, bit release_every = 1'b0);
    longint error_edge;
    axi.forced_resp[seq] = ($urandom_range(1) != 0) ? 2'b10 : 2'b11;
    if (release_every) axi.release_all();
    else axi.release_seq(seq);
    wait_error_response(error_edge);
    model.note_busy(model.tbl_busy, model.sweep_busy, 1'b1);
    failed = axi.first_failed[0];
    figure($sformatf("burst %0d at offset 0x%0h failed at edge %0d", failed,
                     axi.bursts[failed].addr - buffer_base, error_edge));
  endtask

  // ORDERS
  // Enable toggled while the error is pending and every old burst has answered
  task enable_after_responses();
    fail_burst(FirstHeld + $urandom_range(2), 1'b1);
    wait_old_responses();
    cycles(50);
    drain();
    expect_wrptr(32'(axi.bursts[failed].addr - buffer_base), "before the enable");
    restart_writer();
    cycles(20);
    expect_wrptr(32'd0, "after the enable");
    expect_error_bit(1'b1, "after the enable");
    cycles(QuietCycles);
    clear_error();
  endtask

  // Enable toggled while the error is pending and old bursts are still out
  task enable_with_bursts_out();
    drain();
    fail_burst(FirstHeld);
    restart_writer();
    cycles(QuietCycles);
    expect_error_bit(1'b1, "with old bursts out");
    release_old_out_of_order();
    cycles(20);
    expect_wrptr(32'd0, "after the old responses");
    cycles(QuietCycles);
    clear_error();
  endtask

  // Error cleared at once, then the enable toggled while the rewind is still pending
  task clear_then_enable();
    drain();
    fail_burst(FirstHeld);
    clear_error();
    cycles(10);
    restart_writer();
    release_old_out_of_order();
  endtask

  // Writer disabled with bursts out, the error answered while it is disabled
  task error_while_disabled();
    drain();
    write(RegTraceCtrl, 32'd0);
    fail_burst(FirstHeld + 1, 1'b1);
    wait_old_responses();
    cycles(50);
    drain();
    expect_error_bit(1'b1, "while disabled");
    restart_writer();
    cycles(20);
    expect_wrptr(32'd0, "after the enable");
    cycles(QuietCycles);
    clear_error();
  endtask

  // ACCOUNTING
  // Records read before the restart, the records of the failed bursts, then the records
  // read from the new buffer
  function void restart_stream(ref bit [127:0] records[$]);
    records.delete();
    for (int i = 0; i < pre_records; i++) records.push_back(stream[i]);
    foreach (axi.bursts[seq])
      if (axi.is_failed(seq))
        foreach (axi.bursts[seq].data[b]) records.push_back(axi.bursts[seq].data[b]);
    for (int i = pre_records; i < stream.size(); i++) records.push_back(stream[i]);
  endfunction

  virtual task body();
    gz_stim_random fresh;
    bit [31:0] drops;
    bit [31:0] lost;
    bit [127:0] records[$];
    int first_new;

    configure();
    write(RegIrqEnable, 32'd1 << IrqTraceErr);
    axi.aw_stall_pct = 10;
    axi.w_stall_pct = 10;
    axi.late_apply = 1'b1;
    axi.hold_all = 1'b1;
    enable_writer(48'h0000_2000_0B00, 32'h8000);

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

    // warm-up bursts answer OKAY, the next four are held
    wait_data_complete(Held);
    for (int seq = 0; seq < Held; seq++) axi.release_seq(seq);
    wait_held_bursts();

    case (order)
      "after_responses": enable_after_responses();
      "bursts_out": enable_with_bursts_out();
      "clear_first": clear_then_enable();
      default: error_while_disabled();
    endcase
    first_new = axi.old_limit;
    axi.hold_all = 1'b0;
    axi.release_all();
    expect_restart_at_zero(first_new);

    while (!done) cycles(10);
    disarm();
    wait_trace_idle();
    expect_error_bit(1'b0, "at the end");
    read(RegTraceLost, lost);
    if (lost != 32'(lost_beats()))
      error($sformatf("TRACE_LOST %0d, expected %0d records of the failed bursts", lost,
                      lost_beats()));
    read_drops(drops);
    restart_stream(records);
    account_events(records, lost_beats(), drops, "run");
    finish_trace();
  endtask
endclass

// ERROR RESPONSE AGAINST TRACE_ERR_CLR
// Each trial fails one held burst, then writes TRACE_ERR_CLR while a later held burst of
// the same stop answers with an error a few cycles before, at or after the write. An
// error response that comes after the edge of the write must leave the error set.
// Responses well before it are cleared with the first error. Nearer ones are only
// counted, because the cycles from a response to TRACE_STATUS are not specified.
class gz_test_trace_clr_race extends gz_test_trace_base;
  localparam int Trials = 10;  // new-state records run out after about twelve
  localparam int HeldLimit = 4000;

  int offsets_seen[int];  // trials by response edge minus write edge
  int set_after;
  int cleared_before;
  longint error_edge;

  function new(virtual gz_bus_if vif);
    super.new("trace_clr_race", vif, 1_500_000);
  endfunction

  task wait_held(output int first);
    int waited;
    int held;
    waited = 0;
    first = -1;
    forever begin
      held = 0;
      first = -1;
      foreach (axi.bursts[seq])
        if (axi.bursts[seq].held && axi.bursts[seq].b_edge < 0 && axi.bursts[seq].last_edge >= 0)
        begin
          if (first < 0) first = seq;
          held++;
        end
      if (held == 4) break;
      drain();
      cycles(4);
      if (++waited > HeldLimit) begin
        error("four held bursts not seen");
        first = -1;
        break;
      end
    end
  endtask

  task wait_response(int seq);
    int waited;
    waited = 0;
    while (axi.bursts[seq].b_edge < 0) begin
      cycles(1);
      if (++waited > HeldLimit) begin
        error($sformatf("burst %0d never answered", seq));
        break;
      end
    end
  endtask

  task trial(int number, int delay);
    int first;
    int second;
    int bursts_before;
    longint write_edge;
    longint offset;
    bit [31:0] status;

    axi.hold_all = 1'b1;
    wait_held(first);
    if (first < 0) return;
    second = first + 1 + $urandom_range(2);

    // first error, then the clear raced by a second error of the same stop
    axi.forced_resp[first] = 2'b10;
    axi.forced_resp[second] = ($urandom_range(1) != 0) ? 2'b10 : 2'b11;
    axi.release_seq(first);
    wait_error_response(error_edge);
    wait_response(first);
    if (number == 0) figure($sformatf("first error response at edge %0d", error_edge));
    model.note_busy(model.tbl_busy, model.sweep_busy, 1'b1);
    cycles($urandom_range(8, 2));
    fork
      begin
        if (delay < 0) cycles(-delay);
        command(CmdTraceErrClr);
        write_edge = vif.edges;
      end
      begin
        if (delay > 0) cycles(delay);
        axi.release_seq(second);
      end
    join
    wait_response(second);
    axi.note_error_cleared();
    offset = axi.bursts[second].b_edge - write_edge;
    if (!offsets_seen.exists(int'(offset))) offsets_seen[int'(offset)] = 0;
    offsets_seen[int'(offset)]++;

    // the rest of the stop answers, then the error bit tells which won
    axi.hold_all = 1'b0;
    axi.release_all();
    while (!axi.old_done()) cycles(1);
    bursts_before = axi.bursts.size();
    read(RegTraceStatus, status);
    if (offset >= 1 && !status[TraceError])
      error($sformatf("trial %0d: error response %0d edges after the TRACE_ERR_CLR write lost",
                      number, offset));
    if (offset <= -4 && status[TraceError])
      error($sformatf("trial %0d: error set after a clear %0d edges after the last response",
                      number, -offset));
    if (status[TraceError]) begin
      set_after++;
      cycles(200);
      if (axi.bursts.size() != bursts_before)
        error($sformatf("trial %0d: burst issued while TRACE_STATUS.error is set", number));
      command(CmdTraceErrClr);
    end else begin
      cleared_before++;
    end
    model.note_busy(model.tbl_busy, model.sweep_busy, 1'b0);

    // writing resumes at the first failed burst
    begin
      int waited;
      waited = 0;
      while (axi.bursts.size() <= bursts_before && waited++ < HeldLimit) begin
        drain();
        cycles(4);
      end
    end
    if (axi.bursts.size() <= bursts_before)
      error($sformatf("trial %0d: no burst after the clear", number));
    else if (axi.bursts[bursts_before].addr != axi.bursts[first].addr)
      error($sformatf("trial %0d: restart at 0x%012h, expected 0x%012h", number,
                      axi.bursts[bursts_before].addr, axi.bursts[first].addr));
    drain();
  endtask

  virtual task body();
    gz_stim_random fresh;
    bit [31:0] lost;
    bit [31:0] status;

    configure();
    axi.b_delay_min = 0;
    axi.b_delay_max = 0;
    enable_writer(48'h0000_4000_0000, 32'h8000);

    fresh = new();
    arm();
    push_stim(fresh, 12_000);
    fork
      run_samples();
    join_none
    for (int t = 0; t < Trials; t++) trial(t, t % 10 - 4);
    axi.hold_all = 1'b0;
    axi.release_all();
    env.bus.queue.delete();
    disarm();
    wait_trace_idle();
    read(RegTraceStatus, status);
    if (status[TraceError]) error($sformatf("TRACE_STATUS 0x%08h: error at the end", status));
    read(RegTraceLost, lost);
    if (lost != 32'(lost_beats()))
      error($sformatf("TRACE_LOST %0d, expected %0d records of the failed bursts", lost,
                      lost_beats()));
    figure($sformatf("trials %0d, error kept %0d, cleared %0d", Trials, set_after,
                     cleared_before));
    foreach (offsets_seen[offset])
      figure($sformatf("second response %0d edges after the write: %0d trials", offset,
                       offsets_seen[offset]));
    finish_trace();
  endtask
endclass

// WRITER CONTROL RULES
// One test per rule: TRACE_ERR_CLR while disabled with records waiting, a second write of
// 1 to the enable, TRACE_BASE and TRACE_SIZE written while busy after a disable, and no AW
// in the two cycles after a TRACE_RDPTR write.
class gz_test_trace_rules extends gz_test_trace_base;
  localparam int Held = 4;
  localparam int Limit = 4000;

  string rule;
  bit done;

  function new(virtual gz_bus_if vif, string test_name, string rule_name);
    super.new(test_name, vif, 800_000);
    rule = rule_name;
  endfunction

  task wait_bursts_held(int count);
    int waited;
    waited = 0;
    while (axi.bursts.size() < count || axi.bursts[count-1].last_edge < 0) begin
      cycles(1);
      if (++waited > Limit) begin
        error($sformatf("%0d bursts with their data not seen", count));
        break;
      end
    end
  endtask

  task wait_responses();
    int waited;
    waited = 0;
    while (axi.outstanding() != 0) begin
      cycles(1);
      if (++waited > Limit) begin
        error("bursts still without response");
        break;
      end
    end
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

  function bit [31:0] fifo_level(bit [31:0] status);
    return 32'(status[22:16]);
  endfunction

  // Every burst after the first continues where the one before it ended
  function void check_contiguous(int first, string what);
    for (int seq = first + 1; seq < axi.bursts.size(); seq++) begin
      bit [47:0] expected;
      expected = axi.bursts[seq-1].addr + 48'(axi.bursts[seq-1].beats * 16);
      if (expected == buffer_base + 48'(buffer_size)) expected = buffer_base;
      if (axi.bursts[seq].addr != expected) begin
        error($sformatf("%s: burst %0d at 0x%012h, expected 0x%012h after burst %0d", what, seq,
                        axi.bursts[seq].addr, expected, seq - 1));
        break;
      end
    end
  endfunction

  // TRACE_ERR_CLR WHILE DISABLED
  // The error stops the writer with records waiting, the writer is disabled, then the
  // clear lets it write the records it took from the rewind point. Records in the event
  // FIFO stay there until the enable, which starts the buffer over.
  task clear_while_disabled();
    bit [31:0] status;
    bit [31:0] level_before;
    bit [31:0] level_after;
    int failed;
    int pre_records;
    int bursts_at_clear;
    int written_disabled;
    bit [127:0] records[$];
    bit [31:0] lost;
    bit [31:0] drops;
    longint error_edge;

    axi.hold_all = 1'b1;
    wait_bursts_held(Held);
    for (int seq = 0; seq < Held; seq++) axi.release_seq(seq);
    wait_bursts_held(2 * Held);
    failed = Held + $urandom_range(1);
    axi.forced_resp[failed] = ($urandom_range(1) != 0) ? 2'b10 : 2'b11;
    axi.release_all();
    axi.hold_all = 1'b0;
    wait_error_response(error_edge);
    model.note_busy(model.tbl_busy, model.sweep_busy, 1'b1);
    wait_responses();
    cycles(100);
    drain();
    pre_records = stream.size();
    read(RegStatus, status);
    if (fifo_level(status) == 0) error("no record waits in the event FIFO at the stop");

    write(RegTraceCtrl, 32'd0);
    cycles(20);
    bursts_at_clear = axi.bursts.size();
    read(RegStatus, status);
    level_before = fifo_level(status);
    clear_error();
    wait_responses();
    cycles(200);
    wait_responses();
    read(RegStatus, status);
    level_after = fifo_level(status);
    written_disabled = 0;
    for (int seq = bursts_at_clear; seq < axi.bursts.size(); seq++)
      written_disabled += axi.bursts[seq].beats;
    if (axi.bursts.size() > bursts_at_clear &&
        axi.bursts[bursts_at_clear].addr != axi.bursts[axi.first_failed[0]].addr)
      error($sformatf("after the clear: first burst at 0x%012h, expected the rewind point 0x%012h",
                      axi.bursts[bursts_at_clear].addr, axi.bursts[axi.first_failed[0]].addr));
    if (level_after < level_before)
      error($sformatf("event FIFO level fell from %0d to %0d while the writer was disabled",
                      level_before, level_after));
    wait_status_idle("disabled after the clear");
    read(RegTraceStatus, status);
    if (status[TraceError]) error($sformatf("TRACE_STATUS 0x%08h: error after the clear", status));
    figure($sformatf("records written while disabled %0d, event FIFO level %0d then %0d",
                     written_disabled, level_before, level_after));
    drain();

    // enable: the FIFO drains into a buffer started over at offset zero
    pre_records = stream.size();
    write(RegTraceRdptr, 32'd0);
    write(RegTraceCtrl, 32'd1);
    sw_rdptr = 0;
    tracer.start_buffer(buffer_base, buffer_size, vif.edges);
    begin
      int first_new;
      int waited;
      first_new = axi.bursts.size();
      waited = 0;
      while (axi.bursts.size() <= first_new && waited++ < Limit) cycles(1);
      if (axi.bursts.size() <= first_new) error("no burst after the enable");
      else if (axi.bursts[first_new].addr != buffer_base)
        error($sformatf("after the enable: first burst at 0x%012h, expected 0x%012h",
                        axi.bursts[first_new].addr, buffer_base));
    end

    while (!done) cycles(10);
    disarm();
    wait_trace_idle();
    read(RegTraceLost, lost);
    if (lost != 32'(lost_beats()))
      error($sformatf("TRACE_LOST %0d, expected %0d", lost, lost_beats()));
    read_drops(drops);
    for (int i = 0; i < pre_records_at_error(); i++) records.push_back(stream[i]);
    foreach (axi.bursts[seq])
      if (axi.is_failed(seq))
        foreach (axi.bursts[seq].data[b]) records.push_back(axi.bursts[seq].data[b]);
    for (int i = pre_records_at_error(); i < stream.size(); i++) records.push_back(stream[i]);
    account_events(records, lost_beats(), drops, "run");
  endtask

  // Records read before the first failed burst, which the rewind writes over
  function int pre_records_at_error();
    return int'(axi.bursts[axi.first_failed[0]].addr - buffer_base) / 16;
  endfunction

  // ENABLE WRITTEN AGAIN
  task enable_again();
    bit [31:0] wrptr;
    bit [31:0] drops;
    int writes;
    reader_stop = 1'b0;
    fork
      begin
        while (!done) begin
          cycles($urandom_range(60, 5));
          write(RegTraceCtrl, 32'd1);
          writes++;
          read(RegTraceWrptr, wrptr);
        end
        reader_stop = 1'b1;
      end
      reader(10, 80, 6);
    join
    disarm();
    wait_trace_idle();
    check_contiguous(0, "enable written again");
    read_drops(drops);
    account_events(stream, 0, drops, "run");
    figure($sformatf("enable written %0d times while set, %0d bursts", writes, axi.bursts.size()));
  endtask

  // TRACE_BASE AND TRACE_SIZE WHILE BUSY
  task base_while_busy();
    bit [31:0] value;
    bit [31:0] drops;
    int refused;
    axi.hold_all = 1'b1;
    wait_bursts_held(Held);
    write(RegTraceCtrl, 32'd0);

    // bursts held without response: every write is refused and changes nothing
    for (int i = 0; i < 6; i++) begin
      bit slverr;
      env.apb.write(RegTraceBaseLo, 32'h0001_0000 + 32'(i) * 32'h100, 4'hF, slverr);
      refused += slverr;
      env.apb.write(RegTraceBaseHi, 32'h7, 4'hF, slverr);
      refused += slverr;
      env.apb.write(RegTraceSize, 32'h400, 4'hF, slverr);
      refused += slverr;
      read_check(RegTraceBaseLo);
      read_check(RegTraceBaseHi);
      read_check(RegTraceSize);
      cycles($urandom_range(20));
    end
    if (refused != 18) error($sformatf("%0d of 18 writes refused while bursts were out", refused));

    // once idle, the new buffer is taken and the enable starts it at offset zero
    axi.release_all();
    axi.hold_all = 1'b0;
    wait_responses();
    drain();
    wait_status_idle("disabled");
    drain();
    tracer.stop();
    enable_writer(48'h0000_0003_0000, 32'h1000);
    begin
      int first_new;
      int waited;
      first_new = axi.bursts.size();
      waited = 0;
      while (axi.bursts.size() <= first_new && waited++ < Limit) cycles(1);
      if (axi.bursts.size() <= first_new) error("no burst in the new buffer");
      else if (axi.bursts[first_new].addr != 48'h0000_0003_0000)
        error($sformatf("first burst in the new buffer at 0x%012h", axi.bursts[first_new].addr));
    end
    while (!done) begin
      drain();
      cycles(10);
    end
    disarm();
    wait_trace_idle();
    read_drops(drops);
    tracer.flush_events();
    figure($sformatf("writes refused while busy %0d", refused));
  endtask

  // NO AW IN THE TWO CYCLES AFTER A TRACE_RDPTR WRITE
  // A small buffer keeps the writer waiting for room, so bursts follow the writes closely
  task rdptr_gap();
    bit [31:0] drops;
    env.mon.check_rdptr_rule = 1'b1;
    reader_stop = 1'b0;
    fork
      begin
        while (!done) cycles(10);
        reader_stop = 1'b1;
      end
      reader(0, 6, 1);
    join
    disarm();
    wait_trace_idle();
    read_drops(drops);
    account_events(stream, 0, drops, "run");
    figure($sformatf("TRACE_RDPTR writes %0d, fewest cycles from a write to a new AW %0d",
                     env.mon.rdptr_writes, env.mon.aw_after_rdptr_min));
  endtask

  virtual task body();
    gz_stim_random fresh;
    configure();
    axi.aw_stall_pct = 10;
    axi.w_stall_pct = 10;
    axi.b_delay_max = 12;
    if (rule == "rdptr") enable_writer(48'h0000_0001_0000, 32'h100);
    else enable_writer(48'h0000_2000_0B00, 32'h8000);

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

    case (rule)
      "clear_disabled": clear_while_disabled();
      "enable_again": enable_again();
      "base_busy": base_while_busy();
      default: rdptr_gap();
    endcase
    finish_trace();
  endtask
endclass

// ERROR RESPONSE AND THE NEXT BURST
// The writer stops new bursts at the edge that takes an error response. Most trials take the
// error with four bursts out and the next one ready, alone or a few edges after an OKAY that
// frees a slot. The last takes it while an AW waits for awready: that burst was issued before
// the stop, so it stays presented and fails.
class gz_test_trace_err_stop extends gz_test_trace_base;
  localparam int Limit = 4000;
  localparam int Held = 4;

  function new(virtual gz_bus_if vif);
    super.new("trace_err_stop", vif, 1_000_000);
  endfunction

  task wait_complete(int count);
    int waited;
    waited = 0;
    while (axi.bursts.size() < count || axi.bursts[count-1].last_edge < 0) begin
      cycles(1);
      if (++waited > Limit) begin
        error($sformatf("%0d bursts with their data not seen", count));
        break;
      end
    end
  endtask

  task wait_new_error(int errors_before);
    int waited;
    waited = 0;
    while (axi.first_failed.size() <= errors_before) begin
      cycles(1);
      if (++waited > Limit) begin
        error("error response not taken by the writer");
        break;
      end
    end
  endtask

  // Writing resumes at the first failed burst once the old bursts have answered and the
  // error is cleared
  task finish_trial(string what, int bursts_at_stop);
    int waited;
    int first;
    axi.hold_all = 1'b0;
    axi.release_all();
    waited = 0;
    while (!axi.old_done() && waited++ < Limit) cycles(1);
    cycles(20);
    if (axi.bursts.size() != bursts_at_stop)
      error($sformatf("%s: %0d bursts issued while the error was set", what,
                      axi.bursts.size() - bursts_at_stop));
    clear_error();
    first = axi.first_failed[axi.first_failed.size()-1];
    waited = 0;
    while (axi.bursts.size() <= bursts_at_stop && waited++ < Limit) begin
      drain();
      cycles(4);
    end
    if (axi.bursts.size() <= bursts_at_stop) error($sformatf("%s: no burst after the clear", what));
    else if (axi.bursts[bursts_at_stop].addr != axi.bursts[first].addr)
      error($sformatf("%s: restart at 0x%012h, expected 0x%012h", what,
                      axi.bursts[bursts_at_stop].addr, axi.bursts[first].addr));
  endtask

  // Four bursts held and the next one ready. With gap below zero the oldest fails alone;
  // otherwise the oldest answers OKAY and the one after it fails gap edges later, so the slot
  // freed by the OKAY meets the error at the issue of the next burst.
  task ready_burst_trial(int gap);
    int first;
    int failed;
    int bursts_at_stop;
    int errors_before;
    first = axi.bursts.size();
    errors_before = axi.first_failed.size();
    axi.hold_all = 1'b1;
    wait_complete(first + Held);
    cycles(24);  // records for the next burst have waited 8 cycles
    bursts_at_stop = axi.bursts.size();
    if (bursts_at_stop != first + Held)
      error($sformatf("%0d bursts outstanding, expected %0d", bursts_at_stop - first, Held));
    failed = gap < 0 ? first : first + 1;
    axi.forced_resp[failed] = ($urandom_range(1) != 0) ? 2'b10 : 2'b11;
    if (gap == 0) begin
      axi.reorder = 1'b0;
      axi.release_seq(first);
      axi.release_seq(failed);
    end else begin
      axi.release_seq(first);
      if (gap > 0) begin
        while (axi.bursts[first].b_edge < 0) cycles(1);
        if (gap > 1) cycles(gap - 1);
        axi.release_seq(failed);
      end
    end
    wait_new_error(errors_before);
    axi.reorder = 1'b1;
    model.note_busy(model.tbl_busy, model.sweep_busy, 1'b1);
    bursts_at_stop = axi.old_limit;
    cycles(100);
    if (axi.bursts.size() != bursts_at_stop)
      error($sformatf("burst issued after the error response of burst %0d", failed));
    figure($sformatf("%s: error response of burst %0d at edge %0d, %0d bursts out",
                     gap < 0 ? "error alone" : $sformatf("OKAY then error %0d edges later",
                     axi.bursts[failed].b_edge - axi.bursts[first].b_edge), failed,
                     axi.bursts[failed].b_edge, Held));
    finish_trial("ready burst", bursts_at_stop);
  endtask

  task presented_aw_trial();
    int first;
    int waited;
    int bursts_at_stop;
    int errors_before;
    longint presented_edge;
    first = axi.bursts.size();
    errors_before = axi.first_failed.size();
    axi.hold_all = 1'b1;
    axi.aw_accept_limit = first + 2;
    wait_complete(first + 2);
    waited = 0;
    while (vif.awvalid !== 1'b1 && waited++ < Limit) cycles(1);
    if (vif.awvalid !== 1'b1) begin
      error("no AW presented behind the two held bursts");
      axi.aw_accept_limit = -1;
      return;
    end
    presented_edge = vif.edges;
    cycles(4);
    axi.forced_resp[first] = ($urandom_range(1) != 0) ? 2'b10 : 2'b11;
    axi.release_seq(first);
    wait_new_error(errors_before);
    model.note_busy(model.tbl_busy, model.sweep_busy, 1'b1);
    if (axi.old_limit != first + 3)
      error($sformatf("the AW behind burst %0d was not waiting at the error response", first + 1));
    cycles(40);
    if (vif.awvalid !== 1'b1) error("the AW presented at the error response was withdrawn");
    axi.aw_accept_limit = -1;
    wait_complete(first + 3);
    bursts_at_stop = first + 3;
    cycles(60);
    if (axi.bursts.size() != bursts_at_stop)
      error($sformatf("burst issued after the presented one, with the error set"));
    figure($sformatf("error response of burst %0d at edge %0d with burst %0d presented from edge %0d, accepted at edge %0d",
                     first, axi.bursts[first].b_edge, first + 2, presented_edge,
                     axi.bursts.size() > first + 2 ? axi.bursts[first+2].aw_edge : -1));
    finish_trial("presented AW", bursts_at_stop);
  endtask

  virtual task body();
    gz_stim_random fresh;
    gz_stim_random pool;
    gz_stim_proto proto;
    bit [127:0] records[$];
    bit [31:0] lost;
    bit [31:0] drops;
    int skipped;
    bit done;

    configure();
    axi.b_delay_max = 4;
    enable_writer(48'h0000_5000_0100, 32'h8000);
    env.bus.gap_pct = 0;
    fresh = new();
    pool = new(60);
    proto = new(8'h44);
    arm();
    push_stim(fresh, 200);
    push_stim(pool, 3000);
    push_stim(proto, 1000);
    done = 1'b0;
    fork
      begin
        run_samples();
        done = 1'b1;
      end
    join_none

    ready_burst_trial(-1);
    ready_burst_trial(0);
    for (int gap = 2; gap <= 4; gap++) ready_burst_trial(gap);
    presented_aw_trial();
    while (!done) begin
      drain();
      cycles(20);
    end
    disarm();
    wait_trace_idle();
    read(RegTraceLost, lost);
    if (lost != 32'(lost_beats()))
      error($sformatf("TRACE_LOST %0d, expected %0d records of the failed bursts", lost,
                      lost_beats()));

    // every record taken once, in data beat order
    foreach (axi.bursts[seq])
      foreach (axi.bursts[seq].data[b])
        if (axi.bursts[seq].data[b][127:124] == 4'(TypeEvent)) records.push_back(axi.bursts[seq].data[b]);
    skipped = tracer.match_events(records, 1'b1, "data beats");
    read_drops(drops);
    if (skipped + tracer.pending_events() != int'(drops))
      error($sformatf("%0d expected records not in the data beats, EVT_DROPS %0d",
                      skipped + tracer.pending_events(), drops));
    tracer.flush_events();
    figure($sformatf("TRACE_LOST %0d, %0d records in data beats, %0d dropped", lost,
                     records.size(), drops));
    finish_trace();
  endtask
endclass

// MEMORY ENABLE WITH AN OLD BUFFER
// "in_flight": the enable with bursts out whose responses come 60 cycles after their last
// beat. TRACE_WRPTR reads zero from the enable and the old responses do not move it. The
// old bursts, up to the first burst at offset zero after the enable, hold the records
// taken before the enable (some wait for a free burst slot), the new buffer the rest.
// "new_buffer": the enable on a smaller buffer with nothing in flight, after a run that
// left the old write pointer above the new mark. Nothing is unread, so trace_wmark stays
// clear until the new records reach the new mark.
class gz_test_trace_restart extends gz_test_trace_base;
  localparam int ResponseDelay = 60;
  localparam int SettleCycles = 20;

  string mode;
  gz_stim_random fresh;
  int enable_seq;  // bursts issued before the enable

  function new(virtual gz_bus_if vif, string test_name, string mode_name);
    super.new(test_name, vif, 400_000);
    mode = mode_name;
    fresh = new();
  endfunction

  // Bursts of the old buffer: every one before the first burst at offset zero after the enable
  function int old_bursts();
    for (int seq = enable_seq; seq < axi.bursts.size(); seq++)
      if (axi.bursts[seq].addr == buffer_base) return seq;
    return axi.bursts.size();
  endfunction

  function bit old_outstanding();
    for (int seq = 0; seq < old_bursts(); seq++) if (axi.bursts[seq].b_edge < 0) return 1'b1;
    return 1'b0;
  endfunction

  // Beats of the new bursts that have responded OKAY
  function int new_beats_done();
    int beats;
    beats = 0;
    for (int seq = old_bursts(); seq < axi.bursts.size(); seq++)
      if (axi.bursts[seq].b_edge >= 0 && axi.bursts[seq].resp == RespOkay)
        beats += axi.bursts[seq].beats;
    return beats;
  endfunction

  // Records of the old buffer, from the bursts issued before the enable
  function void old_records(ref bit [127:0] records[$]);
    records.delete();
    for (int seq = 0; seq < old_bursts(); seq++)
      foreach (axi.bursts[seq].data[b]) records.push_back(axi.bursts[seq].data[b]);
  endfunction

  // The enable itself, software having zeroed TRACE_RDPTR
  task memory_enable(bit [31:0] size);
    write(RegTraceRdptr, 32'd0);
    enable_seq = axi.bursts.size();
    sw_rdptr = 0;
    buffer_size = size;
    write(RegTraceCtrl, 32'd1);
  endtask

  task enable_in_flight();
    bit [31:0] wrptr;
    int reads;
    int after;

    axi.b_delay_min = ResponseDelay;
    axi.b_delay_max = ResponseDelay;
    axi.reorder = 1'b0;
    enable_writer(48'h0000_0002_0000, 32'h400);
    arm();
    push_stim(fresh, 60);
    run_samples();
    cycles(30);
    write(RegTraceCtrl, 32'd0);
    tracer.stop();
    if (axi.outstanding() == 0) begin
      error("no burst in flight at the enable: the case is not reached");
      return;
    end
    figure($sformatf("%0d bursts in flight at the enable", axi.outstanding()));
    memory_enable(32'h400);

    // the new buffer is checked from its first burst on; the old one is never read
    fork
      begin
        while (old_bursts() == axi.bursts.size()) cycles(1);
        tracer.start_buffer(buffer_base, buffer_size, vif.edges);
      end
    join_none

    // every second cycle, from the enable until the old bursts have responded and beyond
    reads = 0;
    after = 0;
    while (after < 40) begin
      read(RegTraceWrptr, wrptr);
      reads++;
      if (!old_outstanding()) after++;
      if (old_outstanding() && wrptr != 0)
        error($sformatf("TRACE_WRPTR 0x%0h after the enable with old bursts out, expected 0",
                        wrptr));
      else if (wrptr[3:0] != 0 || wrptr > 32'(16 * new_beats_done()))
        error($sformatf("TRACE_WRPTR 0x%0h after the enable, new bursts have %0d records done",
                        wrptr, new_beats_done()));
      if (reads > 2000) begin
        error("old bursts still out 2000 reads after the enable");
        break;
      end
    end
    figure($sformatf("TRACE_WRPTR read %0d times after the enable", reads));
  endtask

  task enable_new_buffer();
    bit [31:0] wrptr;
    bit [31:0] irq;

    write(RegTraceWmark, 32'h800);
    enable_writer(48'h0, 32'h1000);
    arm();
    push_stim(fresh, 100);
    run_samples();
    disarm();
    wait_status_idle();
    write(RegTraceCtrl, 32'd0);
    tracer.stop();
    wait_status_idle();
    read(RegTraceWrptr, wrptr);
    if (wrptr != 32'h640)
      error($sformatf("TRACE_WRPTR 0x%0h after 100 records, expected 0x640", wrptr));
    write(RegTraceRdptr, 32'd0);
    write(RegIrqStatus, 32'h1F_FFFF);
    write(RegTraceSize, 32'h800);
    write(RegTraceWmark, 32'h400);
    axi.buffer_size = 32'h800;
    memory_enable(32'h800);
    tracer.start_buffer(buffer_base, buffer_size, vif.edges);
    cycles(SettleCycles);
    read(RegTraceWrptr, wrptr);
    if (wrptr != 0) error($sformatf("TRACE_WRPTR 0x%0h on the new buffer, expected 0", wrptr));
    read(RegIrqStatus, irq);
    if (irq[IrqTraceWmark])
      error($sformatf("IRQ_STATUS 0x%08h has trace_wmark with nothing unread in the new buffer",
                      irq));

    // the new mark is reached by the new records alone
    arm();
    push_stim(fresh, 63);
    run_samples();
    cycles(200);
    read(RegIrqStatus, irq);
    if (irq[IrqTraceWmark])
      error($sformatf("IRQ_STATUS 0x%08h has trace_wmark at 0x3F0 unread bytes", irq));
    push_stim(fresh, 1);
    run_samples();
    cycles(200);
    read(RegIrqStatus, irq);
    if (!irq[IrqTraceWmark])
      error($sformatf("IRQ_STATUS 0x%08h without trace_wmark at 0x400 unread bytes", irq));
  endtask

  task wait_status_idle();
    bit [31:0] status;
    int polls;
    polls = 0;
    do begin
      cycles(4);
      read(RegTraceStatus, status);
    end while (!status[TraceIdle] && ++polls < PollLimit);
    if (!status[TraceIdle]) error($sformatf("TRACE_STATUS 0x%08h: writer not idle", status));
    model.note_trace_idle();
  endtask

  virtual task body();
    bit [127:0] records[$];
    bit [31:0] drops;

    configure();
    if (mode == "in_flight") enable_in_flight();
    else enable_new_buffer();
    disarm();
    wait_trace_idle();
    old_records(records);
    foreach (stream[i]) records.push_back(stream[i]);
    read_drops(drops);
    account_events(records, 0, drops, "old and new buffer");
    finish_trace();
  endtask
endclass
