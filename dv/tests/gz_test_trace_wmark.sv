// WATERMARK INTERRUPT
// IRQ_STATUS.trace_wmark and irq_o against the unread bytes of the memory buffer, and on
// the stream destination
class gz_test_trace_wmark extends gz_test_stream_base;
  localparam bit [47:0] Base = 48'h0000_0005_0C00;
  localparam int SettleCycles = 8;
  localparam int StreamSamples = 60;
  localparam int PipelineCycles = 40;  // a sample's record is in the event FIFO by then
  localparam int GroupSamples = 32;

  gz_stim_random fresh;
  int written;  // records written since the enable
  int checks;
  int open_clears;
  int open_clears_set;

  function new(virtual gz_bus_if vif);
    super.new("trace_wmark", vif, 1_000_000);
  endfunction

  // CHECKS
  // The test keeps its own expectation from the counts it wrote and read, and the
  // monitor compares the read with the model. Both must agree, and the model must have
  // decided the bit.
  task expect_wmark(bit expected, string what);
    bit [31:0] irq;
    int compared;
    cycles(SettleCycles);
    compared = model.wmark_reads;
    read(RegIrqStatus, irq);
    checks++;
    if (model.wmark_reads == compared)
      error($sformatf("%s: the model has not decided IRQ_STATUS.trace_wmark", what));
    else if (model.irq_status[IrqTraceWmark] !== expected)
      error($sformatf("%s: the model expects trace_wmark %b, the test %b", what,
                      model.irq_status[IrqTraceWmark], expected));
    if (irq[IrqTraceWmark] !== expected)
      error($sformatf("%s: IRQ_STATUS 0x%08h, trace_wmark expected %b (%0d bytes unread, TRACE_WMARK 0x%0h)",
                      what, irq, expected, unread_bytes(), model.trace_wmark));
    if (vif.irq !== expected)
      error($sformatf("%s: irq_o %b with only trace_wmark enabled, expected %b", what, vif.irq,
                      expected));
  endtask

  task clear_wmark();
    write(RegIrqStatus, 32'd1 << IrqTraceWmark);
  endtask

  function int unread_records();
    return written - stream.size();
  endfunction

  function int unread_bytes();
    return 16 * unread_records();
  endfunction

  // STIMULUS
  // Every fresh sample writes one event record. Samples go in groups small enough for the
  // event FIFO, so that none is dropped while the writer waits for the bus. The test waits
  // for the writer to be idle and checks TRACE_WRPTR, without reading the buffer.
  task fill(int records, string what);
    bit [31:0] wrptr;
    int group;
    while (records > 0) begin
      group = records < GroupSamples ? records : GroupSamples;
      push_stim(fresh, group);
      run_samples();
      cycles(PipelineCycles);
      written += group;
      records -= group;
      wait_stream_idle(what);
    end
    read_wrptr(wrptr);
    if (wrptr != 32'((written * 16) % int'(buffer_size)))
      error($sformatf("%s: TRACE_WRPTR 0x%0h after %0d records in a buffer of 0x%0h", what,
                      wrptr, written, buffer_size));
  endtask

  // The writer is disabled and idle here, with every record read
  task start_round(bit [31:0] size, bit [31:0] mark, string what);
    write(RegTraceWmark, mark);
    enable_writer(Base, size);
    written = 0;
    stream.delete();
    cycles(SettleCycles);
    clear_wmark();
    expect_wmark(1'b0, {what, ": enabled with nothing unread"});
  endtask

  task end_round(string what);
    bit [31:0] drops;
    disarm();
    write(RegTraceCtrl, 32'd0);
    wait_trace_idle();
    read_drops(drops);
    account_events(stream, 0, drops - drops_before, what);
    drops_before = drops;
    stream.delete();
  endtask

  // One buffer and one mark. The mark is reached at reach unread records, and the
  // buffer holds at most capacity of them.
  task round(bit [31:0] size, bit [31:0] mark);
    string what;
    int capacity;
    int reach;
    int below;
    int taken;
    bit [31:0] irq;
    what = $sformatf("TRACE_SIZE 0x%0h, TRACE_WMARK 0x%0h", size, mark);
    capacity = int'(size) / 16 - 1;
    reach = int'((64'(mark) + 15) / 16);
    start_round(size, mark, what);
    arm();

    // below the mark
    below = (reach - 1 < capacity) ? reach - 1 : capacity;
    if (below > 0) begin
      fill($urandom_range(below, 1), {what, ": below the mark"});
      expect_wmark(1'b0, {what, ": below the mark"});
    end

    // a mark above the full buffer is never reached
    if (reach > capacity) begin
      fill(capacity - unread_records(), {what, ": buffer full"});
      expect_wmark(1'b0, {what, ": buffer full under the mark"});
      figure($sformatf("%s: full at %0d unread bytes, bit clear", what, unread_bytes()));
      end_round(what);
      return;
    end

    // at the mark, then above it where the buffer has room
    fill(reach - unread_records(), {what, ": at the mark"});
    expect_wmark(1'b1, {what, ": unread bytes reach the mark"});
    if (capacity > reach) begin
      fill($urandom_range(capacity - reach < 3 ? capacity - reach : 3, 0), {what, ": above"});
      expect_wmark(1'b1, {what, ": above the mark"});
    end

    // software reads under the mark: the bit stays until it is cleared
    taken = $urandom_range(unread_records(), unread_records() - reach + 1);
    drain(taken);
    expect_wmark(1'b1, {what, ": read under the mark, not cleared"});
    clear_wmark();
    expect_wmark(1'b0, {what, ": cleared under the mark"});

    // written up to the mark again, across the buffer end where the counts allow
    fill(reach - unread_records(), {what, ": refilled"});
    expect_wmark(1'b1, {what, ": mark reached again"});

    // A clear at or above the mark is left open: the specification says the bit is set
    // when the unread bytes reach the mark, which may be read as a level or a crossing.
    clear_wmark();
    cycles(SettleCycles);
    read(RegIrqStatus, irq);
    open_clears++;
    if (irq[IrqTraceWmark]) open_clears_set++;

    // everything read, then a clear that holds once the read pointer has settled
    drain();
    cycles(SettleCycles);
    clear_wmark();
    expect_wmark(1'b0, {what, ": all read and cleared"});
    figure($sformatf("%s: reached at %0d unread bytes, %0d records written, write pointer 0x%0h",
                     what, reach * 16, written, last_wrptr));
    end_round(what);
  endtask

  // A mark of zero is left open as well, because the unread bytes are at it from the
  // enable on and never cross it. The test records what the design does.
  task zero_mark_round();
    bit [31:0] irq;
    bit at_enable;
    write(RegTraceWmark, 32'd0);
    enable_writer(Base, 32'h1000);
    written = 0;
    stream.delete();
    cycles(SettleCycles);
    clear_wmark();
    cycles(SettleCycles);
    read(RegIrqStatus, irq);
    at_enable = irq[IrqTraceWmark];
    arm();
    fill(4, "TRACE_WMARK 0");
    cycles(SettleCycles);
    read(RegIrqStatus, irq);
    figure($sformatf("TRACE_WMARK 0: trace_wmark %b after the enable and a clear, %b with %0d bytes unread",
                     at_enable, irq[IrqTraceWmark], unread_bytes()));
    end_round("TRACE_WMARK 0");
  endtask

  // STREAM
  // The writer disabled with every record read, TRACE_RDPTR set one record ahead of the
  // write pointer so that memory reads size minus 16 bytes unread, then the stream.
  task stream_round();
    bit [31:0] wrptr;
    bit [31:0] irq;
    read_wrptr(wrptr);
    write(RegTraceRdptr, (wrptr + 16) % buffer_size);
    enable_stream(1'b1, 1'b1);
    figure($sformatf("stream with TRACE_WMARK 0x%0h and 0x%0h bytes unread in memory",
                     model.trace_wmark, buffer_size - 16));
    arm();
    push_stim(fresh, StreamSamples);
    fork
      run_samples();
      repeat (6) begin
        cycles($urandom_range(30, 5));
        read(RegIrqStatus, irq);
        if (irq[IrqTraceWmark])
          error($sformatf("stream: IRQ_STATUS 0x%08h has trace_wmark while records leave", irq));
      end
    join
    disarm();
    wait_stream_idle("stream");
    account_stream("stream");
    expect_wmark(1'b0, "stream with memory above the mark");
    check_memory_still("stream");
  endtask

  virtual task body();
    bit [31:0] sizes[4] = '{32'h100, 32'h200, 32'h400, 32'h1000};
    bit [31:0] size;

    start_stream_checks();
    configure();
    write(RegIrqEnable, 32'd1 << IrqTraceWmark);
    axi.aw_stall_pct = 10;
    axi.w_stall_pct = 10;
    axi.b_delay_max = 12;
    fresh = new();

    round(32'h1000, 32'h100);
    round(32'h1000, 32'h10);
    round(32'h100, 32'hF0);
    round(32'h100, 32'h100);
    round(32'h100, 32'h85);
    repeat (3) begin
      size = sizes[$urandom_range(3)];
      round(size, 32'($urandom_range(int'(size), 1)));
    end
    zero_mark_round();
    stream_round();

    figure($sformatf("%0d expectations checked, clears at or above the mark read set %0d of %0d",
                     checks, open_clears_set, open_clears));
    if (model.wmark_set_reads == 0 || model.wmark_reads == model.wmark_set_reads)
      error($sformatf("trace_wmark compared %0d times, %0d of them set: both values needed",
                      model.wmark_reads, model.wmark_set_reads));
    finish_stream();
  endtask
endclass
