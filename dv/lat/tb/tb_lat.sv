// Top-level testbench of Guzheng-LAT.
module tb_lat;
  import gz_lat_regmap_pkg::*;
  import gz_lat_tests_pkg::*;

  localparam int HalfPeriod = 5;

  logic clk;
  longint max_cycles;

  initial clk = 1'b0;
  always #(HalfPeriod) clk = ~clk;

  gz_lat_if bus (.clk(clk));

  logic [127:0] rec_data;

  // A netlist (GZ_NETLIST) has no parameters and keeps the default build.
`ifdef GZ_NETLIST
  gz_lat dut (
`else
  gz_lat #(
      .IdW  (TbIdW),
      .AddrW(TbAddrW),
      .Slots(TbSlots)
  ) dut (
`endif
      .clk_i       (clk),
      .rst_ni      (bus.rst_n),
      .req_valid_i (bus.req_valid),
      .req_ready_i (bus.req_ready),
      .req_id_i    (bus.req_id[TbIdW-1:0]),
      .req_opcode_i(bus.req_opcode),
      .req_addr_i  (bus.req_addr[TbAddrW-1:0]),
      .rsp0_valid_i(bus.rsp0_valid),
      .rsp0_ready_i(bus.rsp0_ready),
      .rsp0_id_i   (bus.rsp0_id[TbIdW-1:0]),
      .rsp0_kind_i (bus.rsp0_kind),
      .rsp1_valid_i(bus.rsp1_valid),
      .rsp1_ready_i(bus.rsp1_ready),
      .rsp1_id_i   (bus.rsp1_id[TbIdW-1:0]),
      .rsp1_kind_i (bus.rsp1_kind),
      .psel_i      (bus.psel),
      .penable_i   (bus.penable),
      .pwrite_i    (bus.pwrite),
      .paddr_i     (bus.paddr),
      .pwdata_i    (bus.pwdata),
      .pstrb_i     (bus.pstrb),
      .pprot_i     (bus.pprot),
      .pready_o    (bus.pready),
      .prdata_o    (bus.prdata),
      .pslverr_o   (bus.pslverr),
      .irq_o       (bus.irq),
      .rec_valid_o (bus.rec_valid),
      .rec_ready_i (bus.rec_ready),
      .rec_data_o  (rec_data),
      .trig_o      (bus.trig),
      .trig_ack_i  (bus.trig_ack),
      .halt_i      (bus.halt)
  );

  assign bus.rec_data = rec_data;

  // PORT RULES
  // The block's outputs are checked here cycle by cycle; the record and
  // trigger contents are the scoreboard's.
  logic rst_n;
  assign rst_n = bus.rst_n;

  a_rec_hold: assert property (@(posedge clk) disable iff (!rst_n)
    bus.rec_valid && !bus.rec_ready |=> bus.rec_valid && $stable(bus.rec_data))
    else $error("rec_valid_o or rec_data_o changed before the beat");

  a_rec_known: assert property (@(posedge clk) disable iff (!rst_n)
    bus.rec_valid |-> !$isunknown(bus.rec_data))
    else $error("rec_data_o unknown while valid");

  a_trig_fall: assert property (@(posedge clk) disable iff (!rst_n)
    $fell(bus.trig) |-> $past(bus.trig_ack))
    else $error("trig_o fell without trig_ack_i");

  a_trig_rise: assert property (@(posedge clk) disable iff (!rst_n)
    $rose(bus.trig) |-> !$past(bus.trig_ack))
    else $error("trig_o rose while trig_ack_i was high");

  a_outputs_known: assert property (@(posedge clk) disable iff (!rst_n)
    !$isunknown({bus.pready, bus.pslverr, bus.irq, bus.trig, bus.rec_valid}))
    else $error("a control output is unknown");

  a_prdata_known: assert property (@(posedge clk) disable iff (!rst_n)
    bus.psel && bus.penable && bus.pready && !bus.pwrite |-> !$isunknown(bus.prdata))
    else $error("prdata_o unknown at a read");

  // WATCHDOG
  initial begin
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 400000;
    repeat (max_cycles) @(posedge clk);
    $display("TB ERROR: watchdog, %0d cycles", max_cycles);
    $display("TEST FAILED");
    $finish;
  end

  // TEST
  initial begin
    int seed;
    string name;
    lat_test test;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("test=%s", name)) name = "top_smoke";
    test = lat_test_factory::create(name, bus);
    if (test == null) begin
      $display("TB ERROR: unknown test %s", name);
      $display("TEST FAILED");
      $finish;
    end
    test.run();
  end
endmodule
