module tb_fun_tree;
  import gz_funnel_model_pkg::*;
  import fun_sys_pkg::*;

  localparam int HalfPeriod = 5;
  localparam int ChildInputs = 3;
  localparam int ParentInputs = 3;
  localparam int Entries = 1024;
  localparam int Leaf = 2;     // child input driven by the leaf trigger
  localparam int Leaf2 = 0;    // child input of the second leaf, used by the storm only
  localparam int ChildAt = 1;  // parent input of the child
  localparam int RunCycles = 1000;
  localparam int StormPostCount = 1000;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #(HalfPeriod) clk = ~clk;

  gz_funnel_if child_bus (.clk(clk));
  gz_funnel_if parent_bus (.clk(clk));
  fun_trig_if leaf (.clk(clk));
  fun_trig_if leaf2 (.clk(clk));
  fun_trig_if top (.clk(clk));

  // CHILD
  logic [ChildInputs-1:0] child_ack;
  logic [ChildInputs-1:0] child_halt;
  logic [ChildInputs-1:0] child_trig_in;
  logic child_trig;
  logic child_trig_ack;
  logic child_halt_in;

  assign child_trig_in = (ChildInputs'(leaf.trig) << Leaf) | (ChildInputs'(leaf2.trig) << Leaf2);
  assign leaf.ack = child_ack[Leaf];
  assign leaf2.ack = child_ack[Leaf2];

  fun_sys_funnel #(
      .Inputs (ChildInputs),
      .Entries(Entries)
  ) child (
      .bus(child_bus)
  );

  assign child_ack = child_bus.mon_trig_ack[ChildInputs-1:0];
  assign child_halt = child_bus.mon_halt[ChildInputs-1:0];
  assign child_trig = child_bus.trig;

  assign child_bus.rst_n = rst_n;
  assign child_bus.src_valid = '0;
  assign child_bus.src_data = '0;
  assign child_bus.mon_trig = 16'(child_trig_in);
  assign child_bus.trig_ack = child_trig_ack;
  assign child_bus.halt = child_halt_in;

  // PARENT
  logic [ParentInputs-1:0] parent_ack;
  logic [ParentInputs-1:0] parent_halt;
  logic [ParentInputs-1:0] parent_trig_in;

  assign parent_trig_in = ParentInputs'(child_trig) << ChildAt;
  assign child_trig_ack = parent_ack[ChildAt];
  assign child_halt_in = parent_halt[ChildAt];

  fun_sys_funnel #(
      .Inputs (ParentInputs),
      .Entries(Entries)
  ) parent (
      .bus(parent_bus)
  );

  assign parent_ack = parent_bus.mon_trig_ack[ParentInputs-1:0];
  assign parent_halt = parent_bus.mon_halt[ParentInputs-1:0];
  assign top.trig = parent_bus.trig;

  assign parent_bus.rst_n = rst_n;
  assign parent_bus.src_valid = '0;
  assign parent_bus.src_data = '0;
  assign parent_bus.mon_trig = 16'(parent_trig_in);
  assign parent_bus.trig_ack = top.ack;
  assign parent_bus.halt = 1'b0;

  tb_funnel_watchdog #(
      .Cycles(20000)
  ) u_watchdog (
      .clk_i(clk)
  );

  // TEST
  fun_regs child_regs;
  fun_regs parent_regs;
  fun_xtrig_check child_check;
  fun_xtrig_check parent_check;
  fun_trig_driver leaf_driver;
  fun_trig_driver leaf2_driver;
  fun_ack_responder top_ack;

  string test_name = "sys_tree_f5";

  function automatic void error(string msg);
    fun_log::error({test_name, ": ", msg});
  endfunction

  function automatic string edges_text(fun_edges_t list);
    string text;
    text = "";
    foreach (list[i]) text = {text, $sformatf(" %0d", list[i])};
    return (list.size() == 0) ? " none" : text;
  endfunction

  task automatic expect_edges(string what, fun_edges_t seen, fun_edges_t want);
    if (seen != want)
      error($sformatf("%s at edges%s, expected%s", what, edges_text(seen), edges_text(want)));
  endtask

  task automatic check_counters(fun_regs regs, fun_xtrig_check check, longint events_want[ChildInputs],
                                longint halt_want);
    for (int n = 0; n < regs.inputs; n++) begin
      regs.expect_reg(RegEvents + 12'(4 * n), 32'(events_want[n]), $sformatf("EVENTS[%0d]", n));
      if (check.events_of[n] != events_want[n])
        error($sformatf("%s: %0d events of input %0d seen at the pins, expected %0d", regs.name,
                        check.events_of[n], n, events_want[n]));
    end
    regs.expect_reg(RegEventsHalt, 32'(halt_want), "EVENTS_HALT");
    regs.expect_reg(RegEventsPulse, 32'd0, "EVENTS_PULSE");
    regs.expect_reg(RegTrigMerged, 32'(check.merged), "TRIG_MERGED");
    regs.expect_reg(RegTrigRecLost, 32'd0, "TRIG_REC_LOST");
  endtask

  task automatic finish();
    $display("cycles checked: child %0d, parent %0d; child trig_o rises %0d, parent %0d",
             child_check.checked_cycles, parent_check.checked_cycles, child_check.trig_rises.size(),
             parent_check.trig_rises.size());
    tb_funnel_unit_pkg::finish_test(fun_log::errors);
  endtask

  // Every TRIGGER record of a capture stopped by DISARM against the events
  // seen at the pins, in order: the first event on a capture channel writes
  // the capture record, which the merge grants ahead of the queue.
  task automatic check_trigger_records(fun_regs regs, fun_xtrig_check check, fun_masks masks,
                                       longint arm_edge, string what);
    fun_entry_t entries[$];
    bit wrapped;
    longint unsigned count;
    fun_capture cap;
    int capture_event;
    regs.read48(RegEntryCountLo, count);
    regs.read_buffer(entries, wrapped);
    cap = new(what);
    cap.split(entries);
    cap.check_start(check.ts_of(arm_edge), 16'b111, StormPostCount);
    cap.check_stop(-1, StormPostCount, StopDisarm, wrapped, count);
    capture_event = -1;
    foreach (check.events[i])
      if (capture_event < 0 && (check.events[i].channels & masks.capture) != 0) capture_event = i;
    if (cap.triggers.size() != check.events.size()) begin
      error($sformatf("%s: %0d TRIGGER records, %0d events at the pins", what, cap.triggers.size(),
                      check.events.size()));
      return;
    end
    foreach (check.events[i])
      cap.check_trigger(cap.triggers[i], check.ts_of(check.events[i].sampled),
                        check.events[i].channels, check.events[i].source, i == capture_event,
                        $sformatf("%s event %0d", what, i));
    $display("%s: %0d TRIGGER records match the events", what, cap.triggers.size());
  endtask

  // Repeated triggers of two leaves with a slow acknowledge at the top, so
  // both upward pairs are busy at times and fires merge. The cycle checkers
  // follow every output; the counters and records are compared with what
  // they saw.
  task automatic storm(int leaf_events, fun_masks child_masks, fun_masks parent_masks,
                       longint child_arm, longint parent_arm);
    longint last;
    longint events_want[ChildInputs];
    top_ack.delay_max = 12;
    leaf_driver.release_max = 4;
    leaf2_driver.release_max = 4;
    last = 0;
    fork
      for (int i = 0; i < leaf_events; i++) begin
        longint s;
        repeat ($urandom_range(12)) @(posedge clk);
        leaf_driver.fire(s);
        if (s > last) last = s;
      end
      for (int i = 0; i < leaf_events; i++) begin
        longint s;
        repeat ($urandom_range(12)) @(posedge clk);
        leaf2_driver.fire(s);
        if (s > last) last = s;
      end
    join
    while (child_bus.edges < last + RunCycles) @(posedge clk);
    #1;
    $display("%0d and %0d leaf events; child trig_o rose %0d times, parent %0d; child merged %0d, parent merged %0d; child halt_i events %0d",
             child_check.events_of[Leaf], child_check.events_of[Leaf2], child_check.trig_rises.size(),
             parent_check.trig_rises.size(), child_check.merged, parent_check.merged,
             child_check.events_of[SourceHalt]);
    if (child_check.events_of[Leaf] != leaf_events || child_check.events_of[Leaf2] != leaf_events)
      error($sformatf("child: %0d and %0d leaf events at the pins, %0d each driven",
                      child_check.events_of[Leaf], child_check.events_of[Leaf2], leaf_events));
    if (parent_check.events_of[ChildAt] != child_check.trig_rises.size())
      error($sformatf("parent: %0d events of the child, which raised trig_o %0d times",
                      parent_check.events_of[ChildAt], child_check.trig_rises.size()));
    if (child_check.events_of[SourceHalt] != parent_check.halt_pulses[ChildAt].size())
      error($sformatf("child: %0d halt_i events, %0d pulses of the parent's mon_halt_o[%0d]",
                      child_check.events_of[SourceHalt], parent_check.halt_pulses[ChildAt].size(),
                      ChildAt));

    events_want = '{0, 0, 0};
    events_want[Leaf] = child_check.events_of[Leaf];
    events_want[Leaf2] = child_check.events_of[Leaf2];
    check_counters(child_regs, child_check, events_want, child_check.events_of[SourceHalt]);
    events_want = '{0, 0, 0};
    events_want[ChildAt] = parent_check.events_of[ChildAt];
    check_counters(parent_regs, parent_check, events_want, 0);

    child_regs.command(CmdDisarm);
    parent_regs.command(CmdDisarm);
    cycles_after_disarm();
    check_trigger_records(child_regs, child_check, child_masks, child_arm, "child capture");
    check_trigger_records(parent_regs, parent_check, parent_masks, parent_arm, "parent capture");
  endtask

  task automatic cycles_after_disarm();
    repeat (8) @(posedge clk);
    #2;
  endtask

  initial begin
    int seed;
    fun_masks child_masks;
    fun_masks parent_masks;
    longint s;
    longint child_arm;
    longint parent_arm;
    bit reached;
    bit wrapped;
    fun_entry_t entries[$];
    fun_capture child_cap;
    fun_capture parent_cap;
    longint events_want[ChildInputs];
    longint unsigned count;
    int leaf_events;

    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("leaf_events=%d", leaf_events)) leaf_events = 1;
    if (leaf_events > 1) test_name = "sys_tree_storm";
    $display("test %s: child input %0d of the parent, leaf trigger on child input %0d", test_name,
             ChildAt, Leaf);

    child_regs = new("child", child_bus, ChildInputs, Entries);
    parent_regs = new("parent", parent_bus, ParentInputs, Entries);
    child_check = new("child", child_bus, ChildInputs);
    parent_check = new("parent", parent_bus, ParentInputs);
    leaf_driver = new("leaf trigger", leaf);
    leaf2_driver = new("second leaf trigger", leaf2);
    top_ack = new(top);
    child_regs.apb.init();
    parent_regs.apb.init();
    leaf_driver.init();
    leaf2_driver.init();
    top_ack.init();

    // RESET
    rst_n = 1'b1;
    fork
      child_check.run();
      parent_check.run();
      top_ack.run();
    join_none
    #1;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #2;
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
    #2;

    // MASKS
    // The leaf raises channels 0, 1 and 3 and the halt from above 0, 2 and 3,
    // and every channel goes upward, so only the tree rule keeps the halt
    // event from climbing again.
    child_masks = new();
    child_masks.chan_in[0] = 17'h1_0000 | 17'(1 << Leaf);
    child_masks.chan_in[1] = 17'(1 << Leaf);
    child_masks.chan_in[2] = 17'h1_0000;
    child_masks.chan_in[3] = 17'h1_0000 | 17'(1 << Leaf);
    child_masks.chan_halt[0] = 16'b001;
    child_masks.chan_halt[1] = 16'b010;
    child_masks.chan_halt[2] = 16'b100;
    child_masks.chan_halt[3] = 16'b011;
    child_masks.capture = 4'b0001;
    child_masks.upward = 4'hF;

    parent_masks = new();
    parent_masks.chan_in[0] = 17'(1 << ChildAt);
    parent_masks.chan_in[1] = 17'(1 << ChildAt);
    parent_masks.chan_in[2] = 17'b001;
    parent_masks.chan_in[3] = 17'(1 << ChildAt);
    parent_masks.chan_halt[0] = 16'(1 << ChildAt);
    parent_masks.chan_halt[1] = 16'b001;
    parent_masks.chan_halt[2] = 16'b010;
    parent_masks.chan_halt[3] = 16'b100;
    parent_masks.capture = 4'b0001;
    parent_masks.upward = 4'hF;

    if (leaf_events > 1) begin
      child_masks.chan_in[1][Leaf2] = 1'b1;
      child_masks.chan_in[3][Leaf2] = 1'b1;
    end
    child_regs.set_masks(child_masks.chan_in, child_masks.chan_halt, child_masks.capture,
                         child_masks.upward);
    child_regs.write(RegPostCount, leaf_events > 1 ? StormPostCount : 32'd1);
    parent_regs.set_masks(parent_masks.chan_in, parent_masks.chan_halt, parent_masks.capture,
                          parent_masks.upward);
    parent_regs.write(RegPostCount, leaf_events > 1 ? StormPostCount : 32'd0);

    // ARM
    child_regs.command(CmdArm);
    child_arm = child_regs.apb.last_edge;
    child_check.arm(child_masks, child_arm);
    parent_regs.command(CmdArm);
    parent_arm = parent_regs.apb.last_edge;
    parent_check.arm(parent_masks, parent_arm);
    child_regs.expect_reg(RegStatus, 32'(StArmed), "child STATUS.state", 32'h3);
    parent_regs.expect_reg(RegStatus, 32'(StArmed), "parent STATUS.state", 32'h3);

    if (leaf_events > 1) begin
      storm(leaf_events, child_masks, parent_masks, child_arm, parent_arm);
      finish();
    end

    // LEAF TRIGGER
    repeat ($urandom_range(20, 5)) @(posedge clk);
    leaf_driver.fire(s);
    $display("leaf trigger sampled at edge %0d (timestamp %0d)", s, child_check.ts_of(s));
    while (child_bus.edges < s + RunCycles) @(posedge clk);
    #1;

    // TIMING AT THE PINS
    expect_edges("child trig_o first high", child_check.trig_rises, edge_list(s + 5));
    expect_edges("parent trig_o first high", parent_check.trig_rises, edge_list(s + 10));
    for (int n = 0; n < ParentInputs; n++)
      expect_edges($sformatf("parent mon_halt_o[%0d] high", n), parent_check.halt_pulses[n],
                   edge_list(s + 10));
    expect_edges("child mon_halt_o[0] high", child_check.halt_pulses[0], edge_list(s + 5, s + 15));
    expect_edges("child mon_halt_o[1] high", child_check.halt_pulses[1], edge_list(s + 5, s + 15));
    expect_edges("child mon_halt_o[2] high", child_check.halt_pulses[2], edge_list(s + 15));

    if (child_check.events.size() != 2) begin
      error($sformatf("child: %0d events, expected the leaf's and one from halt_i",
                      child_check.events.size()));
    end else begin
      if (child_check.events[0].source != Leaf || child_check.events[0].sampled != s)
        error($sformatf("child: first event from source %0d at edge %0d, expected %0d at %0d",
                        child_check.events[0].source, child_check.events[0].sampled, Leaf, s));
      if (child_check.events[1].source != SourceHalt || child_check.events[1].sampled != s + 10)
        error($sformatf("child: second event from source %0d at edge %0d, expected halt_i at %0d",
                        child_check.events[1].source, child_check.events[1].sampled, s + 10));
    end
    if (parent_check.events.size() != 1 || parent_check.events[0].source != ChildAt ||
        parent_check.events[0].sampled != s + 5)
      error($sformatf("parent: %0d events, expected one from input %0d at edge %0d",
                      parent_check.events.size(), ChildAt, s + 5));

    $display("edges: child trig_o first high %0d, parent mon_halt_o %0d, child halt_i event %0d, child mon_halt_o %0d and %0d",
             child_check.trig_rises.size() ? child_check.trig_rises[0] : -1,
             parent_check.halt_pulses[ChildAt].size() ? parent_check.halt_pulses[ChildAt][0] : -1,
             child_check.events.size() > 1 ? child_check.events[1].sampled : -1,
             child_check.halt_pulses[0].size() ? child_check.halt_pulses[0][0] : -1,
             child_check.halt_pulses[0].size() > 1 ? child_check.halt_pulses[0][1] : -1);

    // COUNTERS
    events_want = '{0, 0, 0};
    events_want[Leaf] = 1;
    check_counters(child_regs, child_check, events_want, 1);
    events_want = '{0, 0, 0};
    events_want[ChildAt] = 1;
    check_counters(parent_regs, parent_check, events_want, 0);
    if (child_check.merged != 0 || parent_check.merged != 0)
      error($sformatf("merged upward fires: child %0d, parent %0d, expected none",
                      child_check.merged, parent_check.merged));
    child_regs.expect_reg(RegIrqStatus,
                          (32'(child_check.channels_fired) << IrqChannel) |
                          (32'd1 << IrqStopped) | (32'd1 << IrqCapture), "child IRQ_STATUS");
    parent_regs.expect_reg(RegIrqStatus,
                           (32'(parent_check.channels_fired) << IrqChannel) |
                           (32'd1 << IrqStopped) | (32'd1 << IrqCapture), "parent IRQ_STATUS");
    if (child_check.channels_fired != 4'hF)
      error($sformatf("child: channels %b fired, expected all four", child_check.channels_fired));

    // CAPTURES
    child_regs.wait_state(StStopped, 4, reached);
    if (!reached) error("child capture not stopped");
    parent_regs.wait_state(StStopped, 4, reached);
    if (!reached) error("parent capture not stopped");
    child_regs.expect_reg(RegStatus, {24'd0, StopPost, 4'd0, 2'(StStopped)}, "child STATUS", 32'hFF);
    parent_regs.expect_reg(RegStatus, {24'd0, StopPost, 4'd0, 2'(StStopped)}, "parent STATUS", 32'hFF);

    child_regs.read48(RegEntryCountLo, count);
    child_regs.read_buffer(entries, wrapped);
    child_cap = new("child capture");
    child_cap.split(entries);
    foreach (entries[i]) $display("child entry %0d: %s", i, entry_text(entries[i]));
    if (entries.size() != 4) begin
      error($sformatf("child capture of %0d entries, expected START, two TRIGGER records and STOP",
                      entries.size()));
    end else begin
      child_cap.check_start(child_check.ts_of(child_arm), 16'b111, 1);
      child_cap.check_trigger(entries[1], child_check.ts_of(s), 4'b1011, Leaf, 1'b1,
                              "leaf event");
      child_cap.check_trigger(entries[2], child_check.ts_of(s + 10), 4'b1101, SourceHalt, 1'b0,
                              "halt_i event");
      child_cap.check_stop(1, 1, StopPost, 1'b0, count);
    end
    child_regs.expect_reg(RegTrigEntry, 32'h8000_0001, "child TRIG_ENTRY");

    parent_regs.read48(RegEntryCountLo, count);
    parent_regs.read_buffer(entries, wrapped);
    parent_cap = new("parent capture");
    parent_cap.split(entries);
    foreach (entries[i]) $display("parent entry %0d: %s", i, entry_text(entries[i]));
    if (entries.size() != 3) begin
      error($sformatf("parent capture of %0d entries, expected START, TRIGGER and STOP",
                      entries.size()));
    end else begin
      parent_cap.check_start(parent_check.ts_of(parent_arm), 16'b111, 0);
      parent_cap.check_trigger(entries[1], parent_check.ts_of(s + 5), 4'b1011, ChildAt, 1'b1,
                               "child event");
      parent_cap.check_stop(1, 0, StopPost, 1'b0, count);
    end
    parent_regs.expect_reg(RegTrigEntry, 32'h8000_0001, "parent TRIG_ENTRY");

    finish();
  end
endmodule
