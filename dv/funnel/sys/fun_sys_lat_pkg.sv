package fun_sys_lat_pkg;
  import gz_lat_regmap_pkg::*;
  import gz_lat_model_pkg::*;
  import gz_lat_env_pkg::*;
  import fun_sys_pkg::sys_monitor;

  // Only the APB manager, the port driver and the model's monitor run here.
  class sys_lat extends sys_monitor;
    virtual gz_lat_if vif;
    lat_model model;
    lat_apb apb;
    lat_port_driver port;
    lat_monitor mon;
    bit [31:0] slow = 32'd0;  // every completion is slow and writes a record

    function new(string name, int input_no, virtual gz_lat_if vif);
      super.new(name, input_no);
      kind = "gz_lat";
      this.vif = vif;
      model = new();
      apb = new(vif);
      port = new(vif);
      mon = new(vif, model);
    endfunction

    task start();
      apb.init();
      port.init();
      fork
        port.run();
        mon.run();
      join_none
    endtask

    task write(bit [11:0] addr, bit [31:0] data);
      apb.write(addr, data);
    endtask

    task read(input bit [11:0] addr, output bit [31:0] data);
      apb.read(addr, data);
    endtask

    task configure(bit fault_source);
      write(RegSettle, 32'd0);
      for (int c = 0; c < Classes; c++) write(class_cfg_addr(c, CfgSlow), slow);
      write(RegTrigEnable, fault_source ? 32'(1 << SrcOrphan) : 32'd0);
      write(RegEvtEnable, 32'h7F);
      write(RegRecCtrl, 32'd1);
    endtask

    task arm();
      write(RegCmd, 32'd1 << CmdArm);
    endtask

    // Fast and busy enough that two ports make more than one record a cycle.
    function void traffic(bit on);
      port.req_pct = 90;
      port.rsp_pct = 90;
      port.ready_pct = 95;
      port.lat_max = 6;
      port.beats_max = 2;
      port.enable = on;
    endfunction

    // An orphan response on rsp0, for an ID with no transaction.
    task inject_fault();
      lat_cycle_t c;
      bit [11:0] id;
      bit found;
      found = 1'b0;
      while (!found) begin
        for (int i = 0; i < TbIds; i++) begin
          if (!port.busy[i]) begin
            id = 12'(i);
            found = 1'b1;
            break;
          end
        end
        if (!found) apb.drive_point();
      end
      c.req.valid = 1'b0;
      c.req.ready = 1'b1;
      c.req.id = '0;
      c.req.opcode = '0;
      c.req.addr = '0;
      c.rsp[0].valid = 1'b1;
      c.rsp[0].ready = 1'b1;
      c.rsp[0].id = id;
      c.rsp[0].kind = KindDone;
      c.rsp[1].valid = 1'b0;
      c.rsp[1].ready = 1'b1;
      c.rsp[1].id = '0;
      c.rsp[1].kind = '0;
      port.script.push_back(c);
      while (port.script.size() != 0) apb.drive_point();
      $display("%s: orphan response for ID %0h at edge %0d", name, id, vif.edges);
    endtask

    task check_halted(bit halted);
      bit [31:0] status;
      bit [31:0] irq;
      read(RegStatus, status);
      read(RegIrqStatus, irq);
      if (status[1:0] != (halted ? StHalted : StArmed))
        error($sformatf("STATUS.state %0d, expected %0d", status[1:0], halted ? StHalted : StArmed));
      if (irq[IrqHalted] != halted)
        error($sformatf("IRQ_STATUS.halted %0d, expected %0d", irq[IrqHalted], halted));
    endtask

    function bit drained();
      return model.expected.size() == 0 && model.level_known == 0 && model.rec_quiet >= 12;
    endfunction

    // The model has checked every record at its beat already.
    task account(input bit [127:0] sent[$], output int dropped);
      bit [31:0] drops;
      bit [31:0] status;
      read(RegEvtDrops, drops);
      read(RegStatus, status);
      if (model.records_seen != sent.size())
        error($sformatf("%0d records seen by the model, %0d taken by the funnel", model.records_seen,
                        sent.size()));
      if (drops != 32'(model.drops_total))
        error($sformatf("EVT_DROPS %0d, the model dropped %0d", drops, model.drops_total));
      if (model.expected.size() != 0 || status[24:16] != 0)
        error($sformatf("%0d predicted records never sent, evt_level %0d", model.expected.size(),
                        status[24:16]));
      $display("%s: %0d records predicted = %0d sent + %0d dropped (EVT_DROPS %0d)", name,
               model.records_seen + model.expected.size() + model.drops_total, model.records_seen,
               model.drops_total, drops);
      model.check_invariants();
      dropped = int'(drops);
    endtask

    function longint record_time(bit [127:0] record);
      lat_record_t r;
      r = record;
      return longint'(r.ts);
    endfunction

    function int model_errors();
      return lat_log::errors;
    endfunction
  endclass

endpackage
