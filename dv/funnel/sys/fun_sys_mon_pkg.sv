package fun_sys_mon_pkg;
  import gz_funnel_model_pkg::*;
  import fun_sys_pkg::*;

  // TEST
  class sys_monitors_test;
    virtual gz_funnel_if fvif;
    fun_regs funnel;
    fun_xtrig_check check;
    sys_monitor monitors[$];
    int inputs;
    int entries;

    // knobs
    int pre_cycles = 400;     // traffic before the fault
    int post_count = 200;
    int drain_cycles = 1500;  // traffic after the fault, to fill the monitors' FIFOs
    bit enable_toggles;       // INPUT_EN bits cleared and set again before the fault
    bit fifo_mode;            // software pops the buffer while the capture runs

    // FIFO readout
    fun_entry_t popped[$];
    bit popping;
    bit popper_done;

    fun_masks masks;
    int fault_input = 1;
    longint s;                // sampling edge of the fault's trigger
    longint arm_edges[$];
    longint taken_at_stop[MaxInputs];
    int skid_most;            // most records in one skid buffer at the second ARM
    fun_capture caps[$];
    bit caps_wrapped[$];

    function new(virtual gz_funnel_if fvif, int inputs, int entries);
      this.fvif = fvif;
      this.inputs = inputs;
      this.entries = entries;
      funnel = new("funnel", fvif, inputs, entries);
      check = new("funnel pins", fvif, inputs);
      void'($value$plusargs("pre_cycles=%d", pre_cycles));
      void'($value$plusargs("post_count=%d", post_count));
      void'($value$plusargs("drain_cycles=%d", drain_cycles));
      enable_toggles = $test$plusargs("enable_toggles");
      fifo_mode = $test$plusargs("fifo");
    endfunction

    function void error(string msg);
      fun_log::error({"sys_monitors: ", msg});
    endfunction

    function void add_monitor(sys_monitor monitor);
      monitors.push_back(monitor);
    endfunction

    task cycles(int n);
      repeat (n) funnel.drive_point();
    endtask

    task arm_funnel();
      funnel.command(CmdArm);
      arm_edges.push_back(funnel.apb.last_edge);
      check.arm(masks, funnel.apb.last_edge);
    endtask

    task run();
      $display("test sys_monitors: funnel Inputs %0d Entries %0d", inputs, entries);
      foreach (monitors[i]) $display("input %0d: %s", monitors[i].input_no, monitors[i].name);
      funnel.apb.init();
      foreach (monitors[i]) monitors[i].start();
      fork
        check.run();
      join_none
      reset();
      setup();
      capture_fault();
      capture_rest();
      account();
      finish();
    endtask

    task reset();
      #1;
      fvif.rst_n = 1'b0;
      cycles(4);
      fvif.rst_n = 1'b1;
      cycles(2);
    endtask

    // SETUP
    // A fault seen by the monitor on the fault input raises channel 0, which
    // halts every other monitor and is the capture trigger.
    task setup();
      masks = new();
      masks.chan_in[0] = 17'(1 << fault_input);
      for (int n = 0; n < inputs; n++) if (n != fault_input) masks.chan_halt[0][n] = 1'b1;
      masks.capture = 4'b0001;
      masks.upward = 4'b0000;
      funnel.set_masks(masks.chan_in, masks.chan_halt, masks.capture, masks.upward);
      funnel.write(RegCtrl, 32'(fifo_mode));
      funnel.write(RegPostCount, 32'(post_count));
      foreach (monitors[i]) monitors[i].configure(monitors[i].input_no == fault_input);

      // Together the monitors make more than one record a cycle, so the merge
      // falls behind and the skid buffers are full when the capture stops.
      arm_funnel();
      foreach (monitors[i]) monitors[i].arm();
      foreach (monitors[i]) monitors[i].traffic(1'b1);
    endtask

    // FIRST CAPTURE
    task capture_fault();
      bit reached;
      sys_monitor faulty;
      foreach (monitors[i]) if (monitors[i].input_no == fault_input) faulty = monitors[i];

      if (fifo_mode) start_popper();
      if (enable_toggles) toggle_enables();
      else cycles(pre_cycles);
      faulty.inject_fault();
      funnel.wait_state(StStopped, 2000, reached);
      if (!reached) error("the capture did not stop after the fault");
      cycles(drain_cycles);
      foreach (monitors[i]) monitors[i].traffic(1'b0);
      cycles(40);
      if (fifo_mode) stop_popper();

      // the fault's trigger and the halts it sent
      s = -1;
      foreach (check.events[i]) begin
        if (check.events[i].source == fault_input && s < 0) s = check.events[i].sampled;
        else error($sformatf("event from source %0d at edge %0d, expected only the fault's",
                             check.events[i].source, check.events[i].sampled));
      end
      if (s < 0) begin
        error("the fault raised no event at the funnel");
        return;
      end
      $display("fault trigger sampled at edge %0d (timestamp %0d)", s, check.ts_of(s));
      for (int n = 0; n < inputs; n++) begin
        fun_edges_t want;
        if (n != fault_input) want.push_back(s + 5);
        if (check.halt_pulses[n] != want)
          error($sformatf("mon_halt_o[%0d] high at %0d edges, expected %0d (edge %0d)", n,
                          check.halt_pulses[n].size(), want.size(), s + 5));
        else if (want.size() != 0)
          $display("mon_halt_o[%0d] high at edge %0d only", n, check.halt_pulses[n][0]);
      end
      foreach (monitors[i]) monitors[i].check_halted(monitors[i].input_no != fault_input);
      for (int n = 0; n < inputs; n++)
        funnel.expect_reg(RegEvents + 12'(4 * n), 32'(check.events_of[n]), $sformatf("EVENTS[%0d]", n));
      funnel.expect_reg(RegEventsHalt, 32'd0, "EVENTS_HALT");
      funnel.expect_reg(RegTrigMerged, 32'd0, "TRIG_MERGED");
      funnel.expect_reg(RegTrigRecLost, 32'd0, "TRIG_REC_LOST");
      // WATERMARK stays 0, so in FIFO mode the first entry sets the level bit
      funnel.expect_reg(RegIrqStatus, (32'd1 << IrqStopped) | (32'd1 << IrqCapture) |
                        (32'(fifo_mode) << IrqLevel) | (32'd1 << IrqChannel), "IRQ_STATUS");
      read_capture("first capture", 1'b1);
    endtask

    // FIFO READOUT
    // One thread pops while the capture runs. A refused fetch means the
    // buffer is empty for now.
    task start_popper();
      popping = 1'b1;
      popper_done = 1'b0;
      fork
        popper();
      join_none
    endtask

    task popper();
      fun_entry_t e;
      bit refused;
      while (popping) begin
        funnel.fetch(e, refused);
        if (refused) cycles(2);
        else popped.push_back(e);
      end
      popper_done = 1'b1;
    endtask

    // Stops the thread, then pops what is left.
    task stop_popper();
      fun_entry_t e;
      bit refused;
      popping = 1'b0;
      wait (popper_done);
      forever begin
        funnel.fetch(e, refused);
        if (refused) break;
        popped.push_back(e);
      end
      funnel.expect_reg(RegBufLevel, 32'd0, "BUF_LEVEL after the last pop");
    endtask

    // A cleared INPUT_EN bit only stops taking records, so the monitor holds
    // them back and nothing taken is lost. Every bit is set again before the
    // fault, because START of the next capture shows the register.
    task toggle_enables();
      longint stop_edge;
      int toggles;
      stop_edge = fvif.edges + pre_cycles;
      toggles = 0;
      while (fvif.edges < stop_edge) begin
        funnel.write(RegInputEn, 32'($urandom_range((1 << inputs) - 1)));
        toggles++;
        cycles($urandom_range(40, 5));
      end
      funnel.write(RegInputEn, 32'((1 << inputs) - 1));
      $display("INPUT_EN written %0d times before the fault", toggles);
    endtask

    task read_capture(string what, bit first);
      fun_entry_t list[$];
      bit wrapped;
      fun_capture cap;
      bit [31:0] trig_entry;
      longint unsigned count;
      longint arm_edge;

      arm_edge = arm_edges[arm_edges.size() - 1];
      funnel.read(RegTrigEntry, trig_entry);
      funnel.read48(RegEntryCountLo, count);
      if (fifo_mode) begin
        list = popped;
        popped.delete();
        wrapped = 1'b0;
      end else funnel.read_buffer(list, wrapped);
      cap = new(what);
      cap.split(list);
      caps.push_back(cap);
      caps_wrapped.push_back(wrapped);
      $display("%s: %0d entries written, %0d in the buffer, capture record at %0d, %0d TRIGGER records",
               what, count, list.size(), cap.trig_index, cap.triggers.size());
      if (wrapped) begin
        if (cap.start_index >= 0) error($sformatf("%s wrapped and still holds START", what));
      end else begin
        cap.check_start(check.ts_of(arm_edge), 16'((32'd1 << inputs) - 1), post_count, fifo_mode);
      end
      if (first) begin
        if (!trig_entry[31]) error("TRIG_ENTRY not valid after the capture trigger");
        if (cap.triggers.size() != 1) error($sformatf("%0d TRIGGER records, expected the fault's",
                                                      cap.triggers.size()));
        else cap.check_trigger(cap.triggers[0], check.ts_of(s), 4'b0001, fault_input, 1'b1, what);
        if (fifo_mode) begin
          // entry i of a FIFO capture is written at index i mod Entries
          if (cap.trig_index % entries != int'(trig_entry[13:0]))
            error($sformatf("capture record popped as entry %0d, TRIG_ENTRY %0d", cap.trig_index,
                            trig_entry[13:0]));
          cap.check_stop(-1, post_count, StopPost, wrapped, count);
        end else cap.check_stop(int'(trig_entry[13:0]), post_count, StopPost, wrapped, count);
        foreach (cap.records[n]) foreach (cap.records[n][i])
          if (old_of(cap.records[n][i])) error($sformatf("%s: old record of input %0d", what, n));
      end else begin
        if (wrapped) error($sformatf("%s wrapped; the test sizes it to keep every entry", what));
        if (trig_entry[31]) error("TRIG_ENTRY valid in a capture without a trigger");
        if (cap.triggers.size() != 0) error($sformatf("%s: %0d TRIGGER records, expected none",
                                                      what, cap.triggers.size()));
        cap.check_stop(-1, post_count, StopDisarm, wrapped, count);
      end
    endtask

    // SECOND CAPTURE
    // ARM again: the records left in the skid buffers come first, marked
    // old, and the records the monitors held back follow.
    task capture_rest();
      bit reached;
      longint unsigned taken;
      int waited;
      for (int n = 0; n < inputs; n++) begin
        funnel.read_taken(n, taken);
        taken_at_stop[n] = longint'(taken);
      end
      arm_funnel();
      if (fifo_mode) start_popper();
      waited = 0;
      foreach (monitors[i]) begin
        while (!monitors[i].drained() && waited < 20000) begin
          cycles(1);
          waited++;
        end
      end
      if (waited >= 20000) error("the monitors' records did not drain into the second capture");
      funnel.command(CmdDisarm);
      funnel.wait_state(StStopped, 8, reached);
      if (!reached) error("the second capture did not stop at DISARM");
      if (fifo_mode) stop_popper();
      read_capture("second capture", 1'b0);
    endtask

    // ACCOUNTING
    // Records taken at each input against the buffer, the skid buffers and
    // TAKEN; each monitor's prediction against what it sent and dropped.
    task account();
      for (int n = 0; n < inputs; n++) begin
        longint unsigned taken;
        int first;
        int skid_at_arm;
        int sent_before_arm;
        int k1;
        int k2;
        funnel.read_taken(n, taken);
        k1 = caps[0].records[n].size();
        k2 = caps[1].records[n].size();

        // the first capture holds the last records granted before its stop
        first = int'(taken_at_stop[n]) - k1;
        if (first < 0 || (!caps_wrapped[0] && first != 0))
          error($sformatf("input %0d: %0d records in the first capture, TAKEN %0d at its stop", n,
                          k1, taken_at_stop[n]));
        if (longint'(taken) != taken_at_stop[n] + k2)
          error($sformatf("input %0d: TAKEN %0d, %0d at the first stop and %0d records in the second capture",
                          n, taken, taken_at_stop[n], k2));
        if (check.taken[n].size() != int'(taken))
          error($sformatf("input %0d: %0d records sent, TAKEN %0d with the skid buffer empty", n,
                          check.taken[n].size(), taken));
        compare(n, caps[0].records[n], first, "first capture");
        compare(n, caps[1].records[n], int'(taken_at_stop[n]), "second capture");

        // old records of the second capture
        sent_before_arm = 0;
        foreach (check.taken_edge[n][i]) if (check.taken_edge[n][i] < arm_edges[1]) sent_before_arm++;
        skid_at_arm = sent_before_arm - int'(taken_at_stop[n]);
        if (skid_at_arm < 0 || skid_at_arm > 2)
          error($sformatf("input %0d: %0d records in the skid buffer at the second ARM", n, skid_at_arm));
        foreach (caps[1].records[n][i])
          if (old_of(caps[1].records[n][i]) != (i < skid_at_arm))
            error($sformatf("input %0d: record %0d of the second capture has old %0d, %0d were in the skid buffer",
                            n, i, old_of(caps[1].records[n][i]), skid_at_arm));
        $display("input %0d: %0d records sent, %0d granted before the first stop (%0d kept), %0d in the skid buffer at the second ARM, %0d in the second capture",
                 n, check.taken[n].size(), taken_at_stop[n], k1, skid_at_arm, k2);
        if (skid_at_arm > skid_most) skid_most = skid_at_arm;
      end
      if (skid_most == 0)
        error("no record was left in a skid buffer at the stop, so no old record was checked");

      foreach (monitors[i]) begin
        int n;
        int dropped;
        n = monitors[i].input_no;
        monitors[i].account(check.taken[n], dropped);
        if (n == fault_input && dropped == 0)
          monitors[i].error("no record dropped while the capture was stopped; the drain phase is too short");

        // no sample or handshake after the halt edge made a record
        if (n != fault_input) begin
          foreach (check.taken[n][j])
            if (monitors[i].record_time(check.taken[n][j]) > check.ts_of(s + 5))
              monitors[i].error($sformatf("record %032h of timestamp %0d, after the halt at %0d",
                                          check.taken[n][j], monitors[i].record_time(check.taken[n][j]),
                                          check.ts_of(s + 5)));
        end
      end
    endtask

    function void compare(int n, fun_entry_t got[$], int from, string what);
      foreach (got[i]) begin
        if (from + i >= check.taken[n].size()) begin
          error($sformatf("input %0d: %s holds more records than were sent", n, what));
          return;
        end
        if (got[i].rec !== check.taken[n][from+i]) begin
          error($sformatf("input %0d: %s record %0d is %032h, record %0d sent was %032h", n, what, i,
                          got[i].rec, from + i, check.taken[n][from+i]));
          return;
        end
      end
    endfunction

    task finish();
      int errors;
      string kinds[$];
      errors = fun_log::errors;
      foreach (monitors[i]) begin
        if (monitors[i].kind inside {kinds}) continue;
        kinds.push_back(monitors[i].kind);
        errors += monitors[i].model_errors();
      end
      $display("cycles checked at the funnel pins: %0d", check.checked_cycles);
      tb_funnel_unit_pkg::finish_test(errors);
    endtask
  endclass

endpackage
