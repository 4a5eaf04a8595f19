package fun_sys_ela_pkg;
  import gz_regmap_pkg::*;
  import gz_model_pkg::*;
  import gz_env_pkg::*;
  import fun_sys_pkg::sys_monitor;

  typedef gz_regmap_fields#(int) ela_fields;

  // Only the APB manager, the debug-bus driver and the model's monitor run
  // here. The model makes no AXI traffic while the writer feeds the stream.
  class sys_ela extends sys_monitor;
    virtual gz_bus_if vif;
    virtual gz_funnel_if fvif;  // the funnel's pins, for the stream
    gz_model model;
    gz_cfg cfg;
    gz_apb_manager apb;
    gz_bus_driver bus;
    gz_monitor mon;
    gz_stim_random stim;
    bit feeding;
    int quiet;  // cycles since rec_valid_o was last high

    function new(string name, int input_no, virtual gz_bus_if vif, virtual gz_funnel_if fvif);
      super.new(name, input_no);
      kind = "gz_ela";
      this.vif = vif;
      this.fvif = fvif;
      model = new();
      cfg = new();
      apb = new(vif);
      bus = new(vif);
      mon = new(vif, model);
      stim = new(300);
    endfunction

    task start();
      apb.init();
      bus.init();
      fork
        bus.run();
        mon.run();
        feed();
        watch_stream();
      join_none
    endtask

    // Keeps a few vectors of a 300-vector pool queued, so new states and
    // then new transitions make a record on most samples.
    task feed();
      forever begin
        apb.drive_point();
        if (feeding && bus.queue.size() < 4) bus.push(cfg.bus_for(stim.next()));
      end
    endtask

    task watch_stream();
      forever begin
        apb.sample_point();
        if (fvif.s_src_valid[input_no]) quiet = 0;
        else if (quiet < 1000) quiet++;
      end
    endtask

    task write(bit [11:0] addr, bit [31:0] data);
      bit slverr;
      apb.write(addr, data, 4'hF, slverr);
      if (slverr) error($sformatf("write 0x%03h = 0x%08h: pslverr", addr, data));
    endtask

    task read(input bit [11:0] addr, output bit [31:0] data);
      bit slverr;
      apb.read(addr, data, slverr);
      if (slverr) error($sformatf("read 0x%03h: pslverr", addr));
    endtask

    task configure(bit fault_source);
      write(RegLaneSelLo, cfg.lane_sel_word(0));
      write(RegLaneSelHi, cfg.lane_sel_word(1));
      write(RegVecMaskLo, cfg.vec_mask[31:0]);
      write(RegVecMaskHi, cfg.vec_mask[63:32]);
      write(RegIdleCfg, cfg.idle_cfg);
      write(RegCompCfg, cfg.comp_cfg);
      write(RegTrigEnable, fault_source ? 32'h01 : 32'h00);
      write(RegEvtEnable, 32'h03);  // new state and new transition
      write(RegTraceCtrl, 32'h3);   // enabled, stream destination
    endtask

    task arm();
      write(RegCmd, 32'd1 << ela_fields::CmdArm);
    endtask

    function void traffic(bit on);
      bus.gap_pct = 10;
      feeding = on;
    endfunction

    // A vector never seen before is a new state.
    task inject_fault();
      bus.push(cfg.bus_for(random64()));
    endtask

    // A halt while ARMED drains first, then HALTED.
    task check_halted(bit halted);
      bit [31:0] status;
      bit [31:0] irq;
      int polls;
      polls = 0;
      do begin
        read(RegStatus, status);
        polls++;
      end while (status[1:0] == ela_fields::RunDraining && polls < 2000);
      if (status[1:0] == ela_fields::RunDraining) error("STATUS.state still DRAINING after 2000 reads");
      model.drain_done();
      read(RegIrqStatus, irq);
      if (status[1:0] != (halted ? ela_fields::RunHalted : ela_fields::RunArmed))
        error($sformatf("STATUS.state %0d, expected %0d", status[1:0],
                        halted ? ela_fields::RunHalted : ela_fields::RunArmed));
      if (irq[ela_fields::IrqHalted] != halted)
        error($sformatf("IRQ_STATUS.halted %0d, expected %0d", irq[ela_fields::IrqHalted], halted));
    endtask

    function bit drained();
      return !feeding && bus.queue.size() == 0 && quiet >= 40;
    endfunction

    // With the writer enabled the model cannot tell which records the full
    // FIFO dropped, so the records sent must be the model's records in order
    // with exactly EVT_DROPS of them left out.
    task account(input bit [127:0] sent[$], output int dropped);
      bit [31:0] drops;
      bit [31:0] status;
      int next;
      int skipped;
      read(RegEvtDrops, drops);
      read(RegEvtStatus, status);
      next = 0;
      skipped = 0;
      foreach (sent[i]) begin
        while (next < model.exp_events.size() && model.exp_events[next] != sent[i]) begin
          next++;
          skipped++;
        end
        if (next >= model.exp_events.size()) begin
          error($sformatf("record %0d sent, %032h, is not among the model's records after the last match",
                          i, sent[i]));
          break;
        end
        next++;
      end
      skipped += model.exp_events.size() - next;
      if (status[14:8] != 0) error($sformatf("%0d records still in the event FIFO", status[14:8]));
      if (32'(skipped) != drops)
        error($sformatf("%0d of the model's records not sent, EVT_DROPS %0d", skipped, drops));
      if (model.exp_matcher_events.size() != 0)
        error($sformatf("%0d matcher records predicted with only sources 0 and 1 enabled",
                        model.exp_matcher_events.size()));
      $display("%s: %0d records predicted = %0d sent + %0d dropped (EVT_DROPS %0d)", name,
               model.exp_events.size(), sent.size(), skipped, drops);
      dropped = int'(drops);
    endtask

    function longint record_time(bit [127:0] record);
      return longint'(record[63:0]);
    endfunction

    function int model_errors();
      return gz_errors::count;
    endfunction
  endclass

endpackage
