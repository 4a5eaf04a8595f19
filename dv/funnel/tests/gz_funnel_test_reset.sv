// Reset tests: reset in mid-capture, an APB access in the first cycle after reset, triggers high across reset.
class fun_test_reset extends fun_test;
  function new(string name, virtual gz_funnel_if vif, int inputs, int entries);
    super.new(name, vif, inputs, entries);
  endfunction

  // Resets, with one transfer whose setup phase is the last cycle in reset
  // and whose access phase is the first cycle after it. Returns after the
  // transfer completes.
  task reset_with_access(int low_cycles, bit write, bit [11:0] addr, bit [31:0] data,
                         output bit [31:0] rdata);
    apb.lock.get();
    #1;
    vif.rst_n = 1'b0;
    repeat (low_cycles) apb.drive_point();
    vif.rst_n = 1'b1;
    apb.drive_point();
    vif.psel = 1'b1;
    vif.penable = 1'b0;
    vif.pwrite = write;
    vif.paddr = addr;
    vif.pwdata = data;
    vif.pstrb = write ? 4'hF : 4'h0;
    apb.drive_point();
    vif.penable = 1'b1;
    apb.sample_point();
    if (!vif.s_pready) error("no pready in the first cycle after reset");
    if (vif.s_pslverr) error("pslverr in the first cycle after reset");
    rdata = vif.s_prdata;
    apb.last_edge = vif.edges;
    #1;
    vif.psel = 1'b0;
    vif.penable = 1'b0;
    apb.idle_since = $time;
    audit.forget();
    apb.lock.put();
    fun_cov::hit("apb_first_cycle_after_reset");
  endtask

  // RESET IN MID-CAPTURE
  task reset_capture();
    require = '{"apb_first_cycle_after_reset", "grant_start"};
    for (int i = 0; i < 8; i++) begin
      bit [31:0] rdata;
      bit [47:0] none[MaxInputs];
      for (int n = 0; n < MaxInputs; n++) none[n] = '0;
      setup = default_setup();
      random_masks();
      setup.fifo = i % 2;
      setup.post = $urandom_range(entries - 2);
      sources_random();
      triggers_on(1'b1, 10, 300);
      pop_in_capture = setup.fifo;
      pop_gap_max = 4;
      poll_regs = 1'b1;
      capture_start();
      cycles($urandom_range(3000, 5));
      quiet_apb();
      case (i % 4)
        0: begin
          reset_with_access($urandom_range(5, 1), 1'b0, RegTimestampLo, '0, rdata);
          if (rdata != 0) error($sformatf("TIMESTAMP_LO %0d in the first cycle after reset", rdata));
        end
        1: begin
          reset_with_access($urandom_range(5, 1), 1'b0, RegStatus, '0, rdata);
          if (rdata != 0) error($sformatf("STATUS %08h in the first cycle after reset", rdata));
        end
        2: reset_with_access($urandom_range(5, 1), 1'b1, RegCmd, 32'd1, rdata);
        default: reset_with_access($urandom_range(5, 1), 1'b1, RegCtrl, 32'd1, rdata);
      endcase
      triggers_on(1'b0);
      // the ARM of case 2 started a capture with the reset setup
      if (i % 4 == 2) begin
        audit.begin_capture(apb.last_edge, none, '0);
        cycles(300);
        disarm();
        wait_state(StStopped);
        begin
          bit complete;
          bit [47:0] taken[MaxInputs];
          bit [31:0] lost;
          longint unsigned count;
          read_counts(taken, lost);
          read48(RegEntryCountLo, count);
          read_circular(complete);
          audit.end_capture(1'b0, taken, lost, count, StopDisarm);
        end
      end
      // reset values, then a clean capture
      for (int a = 0; a < 'h1C0; a += 4) if (a != RegBufData0) read_any(12'(a));
      setup = default_setup();
      setup.post = 40;
      setup.capture = 4'h1;
      sources_random();
      env.sources[0].mode = SrcAlways;  // so the post count is reached
      capture_start();
      cycles(200);
      pulse(4'h1);
      capture_end(StopPost);
    end
  endtask

  // TRIGGER HIGH ACROSS RESET
  // A trigger high when the funnel leaves reset is an event at the first
  // edge after the end of reset, acknowledged from then on.
  task trig_reset();
    bit [31:0] count;
    require = '{"event_halt"};
    for (int i = 0; i < 6; i++) begin
      bit [15:0] which;
      int low;
      which = i == 0 ? all : 16'($urandom()) & all | 16'h1;
      low = $urandom_range(6, 1);
      triggers_on(1'b0);
      sources_random();
      // the triggers rise before, during or right after the reset
      apb.lock.get();
      #1;
      if (i % 3 == 0) vif.mon_trig = which;
      vif.halt = i % 2;
      vif.rst_n = 1'b0;
      repeat (low) apb.drive_point();
      if (i % 3 == 1) vif.mon_trig = which;
      vif.rst_n = 1'b1;
      apb.drive_point();
      if (i % 3 == 2) vif.mon_trig = which;
      apb.drive_point();
      apb.idle_since = -1;
      audit.forget();
      apb.lock.put();
      // hand the pins back to the drivers once acknowledged
      cycles(3);
      foreach (env.triggers[n]) if (which[n]) env.triggers[n].phase = 1;
      cycles(10);
      env.halt.high = vif.halt;
      for (int n = 0; n < inputs; n++) begin
        read(RegEvents + 12'(4 * n), count);
        if (count != 32'(which[n])) error($sformatf("EVENTS of input %0d is %0d after the reset", n, count));
      end
      read(RegEventsHalt, count);
      if (count != 32'(i % 2)) error($sformatf("EVENTS_HALT %0d after the reset", count));
      // then a capture with every route set
      setup = default_setup();
      route_all();
      capture_start();
      triggers_on(1'b1, 5, 60);
      cycles(400);
      triggers_on(1'b0);
      cycles(20);
      stop_capture();
      capture_end();
    end
  endtask

  function void route_all();
    for (int c = 0; c < Channels; c++) begin
      setup.chan_in[c] = {1'b1, all};
      setup.chan_halt[c] = all;
    end
    setup.upward = 4'hF;
  endfunction

  virtual task body();
    case (name)
      "top_reset_capture": reset_capture();
      "top_trig_reset": trig_reset();
      default: error("no such reset test");
    endcase
  endtask
endclass
