// Top-level tests of EVT_POP: the popped record at the next APB access, and refused pops.

// EVENT POP BASE
class gz_test_evt_base extends gz_test_trace_base;
  localparam int EvtValid = 0;

  gz_stim_random fresh;

  function new(string name, virtual gz_bus_if vif, longint default_cycles);
    super.new(name, vif, default_cycles);
    fresh = new();
  endfunction

  // One read against the model on the bits it knows
  task expect_reg(bit [11:0] addr, string what, output bit [31:0] data);
    bit [31:0] mask;
    bit [31:0] expected;
    read(addr, data);
    mask = model.exp_reg_mask(addr);
    expected = model.exp_reg(addr);
    if (((data ^ expected) & mask) != '0)
      error($sformatf("%s: register 0x%03h reads 0x%08h, expected 0x%08h on bits 0x%08h", what,
                      addr, data, expected, mask));
  endtask

  // The four EVT_DATA words, first_word first, each against the popped record of the model
  task read_record(int first_word, string what, output bit [127:0] record);
    bit [31:0] word;
    for (int i = 0; i < 4; i++) begin
      int index;
      index = (first_word + i) % 4;
      expect_reg(RegEvtData0 + 12'(4 * index), what, word);
      record[32*index+:32] = word;
    end
  endtask

  // n samples of new vectors in one arm, then DISARMED and the pipeline empty
  task fill_fifo(int n);
    arm();
    push_stim(fresh, n);
    run_samples();
    disarm();
    cycles(20);
  endtask
endclass

// POP THEN AN ACCESS AT ONCE
// The transfer after the one that writes EVT_POP sees valid, the lower level and the
// popped record, whichever register it reads first.
class gz_test_evt_pop extends gz_test_evt_base;
  function new(virtual gz_bus_if vif);
    super.new("evt_pop", vif, 200_000);
  endfunction

  task pop_then(bit [11:0] first, int gap, string what);
    bit [31:0] data;
    bit [127:0] record;
    command(CmdEvtPop);
    cycles(gap);
    if (first == RegEvtStatus) begin
      expect_reg(RegEvtStatus, what, data);
      if (!data[EvtValid]) error($sformatf("%s: EVT_STATUS 0x%08h without valid", what, data));
      read_record(0, what, record);
    end else begin
      read_record(int'(first - RegEvtData0) / 4, what, record);
      expect_reg(RegEvtStatus, what, data);
    end
    sb.check_event(record);
  endtask

  virtual task body();
    bit [31:0] data;
    bit [11:0] first;

    // reset configuration: four new-state records
    fill_fifo(4);
    expect_reg(RegEvtStatus, "before the first pop", data);
    pop_then(RegEvtStatus, 0, "EVT_STATUS in the transfer after EVT_POP");
    pop_then(RegEvtData0, 0, "EVT_DATA0 in the transfer after EVT_POP");
    pop_then(RegEvtData0 + 12'hC, 0, "EVT_DATA3 in the transfer after EVT_POP");
    pop_then(RegEvtStatus, 0, "EVT_STATUS after the last pop");
    expect_reg(RegStatus, "FIFO level after the pops", data);

    // more records, each read first at a random register after a gap of 0 to 2 cycles
    configure();
    fill_fifo(40);
    for (int i = 0; i < 40; i++) begin
      first = $urandom_range(1) ? RegEvtStatus : RegEvtData0 + 12'(4 * $urandom_range(3));
      pop_then(first, $urandom_range(2), $sformatf("pop %0d of 40", i + 1));
    end
    sb.check_events_drained();
    check_counters();
  endtask
endclass

// REFUSED POP ON AN EMPTY FIFO
// valid clears at the next access and stays clear, EVT_DATA keeps its record, and
// ERROR.pop_empty is set, with the writer disabled and with it enabled.
class gz_test_evt_pop_empty extends gz_test_evt_base;
  localparam int ErrorCmdRefused = 0;
  localparam int ErrorPopEmpty = 1;

  function new(virtual gz_bus_if vif);
    super.new("evt_pop_empty", vif, 200_000);
  endfunction

  // One accepted pop, so that valid is set and EVT_DATA holds a record
  task pop_one(string what);
    bit [31:0] data;
    bit [127:0] record;
    fill_fifo(1);
    command(CmdEvtPop);
    cycles(10);
    expect_reg(RegEvtStatus, what, data);
    if (!data[EvtValid]) error($sformatf("%s: EVT_STATUS 0x%08h without valid", what, data));
    read_record(0, what, record);
    sb.check_event(record);
  endtask

  task refused_pop(string what);
    bit [31:0] data;
    bit [127:0] record;
    write(RegError, 32'h3);
    command(CmdEvtPop);
    expect_reg(RegEvtStatus, {what, ", next access"}, data);
    if (data[EvtValid]) error($sformatf("%s: EVT_STATUS 0x%08h has valid at the next access",
                                        what, data));
    cycles(5);
    expect_reg(RegEvtStatus, {what, ", 5 cycles later"}, data);
    if (data[EvtValid]) error($sformatf("%s: EVT_STATUS 0x%08h has valid 5 cycles later",
                                        what, data));
    expect_reg(RegError, what, data);
    if (!data[ErrorPopEmpty] || !data[ErrorCmdRefused])
      error($sformatf("%s: ERROR 0x%08h, expected cmd_refused and pop_empty", what, data));
    read_record(0, {what, ", EVT_DATA kept"}, record);
  endtask

  virtual task body();
    bit [31:0] drops;

    // writer disabled
    pop_one("accepted pop");
    refused_pop("pop on an empty FIFO");
    command(CmdEvtPop);
    read_check(RegEvtStatus);

    // writer enabled for memory, FIFO empty
    pop_one("accepted pop before the enable");
    enable_writer(48'h0000_0003_0000, 32'h1000);
    wait_trace_idle();
    refused_pop("pop with the writer enabled and the FIFO empty");

    // the writer takes every record while enabled, so pops stay refused
    arm();
    push_stim(fresh, 8);
    run_samples();
    disarm();
    wait_trace_idle();
    refused_pop("pop with the writer enabled after it drained new records");
    read_drops(drops);
    account_events(stream, 0, drops, "writer enabled");
    write(RegTraceCtrl, 32'd0);
    check_counters();
    finish_trace();
  endtask
endclass
