// Top-level testbench of the trace funnel.
module tb_funnel
  import gz_funnel_model_pkg::*;
  import gz_funnel_tests_pkg::*;
#(
    parameter int Inputs = TbInputs,
    parameter int Entries = TbEntries
);

  localparam int HalfPeriod = 5;

  logic clk;
  longint max_cycles;

  initial clk = 1'b0;
  always #(HalfPeriod) clk = ~clk;

  gz_funnel_if bus (.clk(clk));

  logic [Inputs-1:0] src_ready;
  logic [Inputs-1:0] mon_trig_ack;
  logic [Inputs-1:0] mon_halt;
  logic [Inputs-1:0][127:0] src_data;

  assign src_data = bus.src_data[Inputs-1:0];

  // FUNNEL_IDEAL puts the model's stand-in in place of the design. A netlist
  // (GZ_NETLIST) has no parameters and keeps the default build.
`ifdef FUNNEL_IDEAL
  tb_funnel_ideal #(
      .Inputs (Inputs),
      .Entries(Entries)
  ) dut (
`elsif GZ_NETLIST
  gz_funnel dut (
`else
  gz_funnel #(
      .Inputs (Inputs),
      .Entries(Entries)
  ) dut (
`endif
      .clk_i         (clk),
      .rst_ni        (bus.rst_n),
      .src_valid_i   (bus.src_valid[Inputs-1:0]),
      .src_ready_o   (src_ready),
      .src_data_i    (src_data),
      .mon_trig_i    (bus.mon_trig[Inputs-1:0]),
      .mon_trig_ack_o(mon_trig_ack),
      .mon_halt_o    (mon_halt),
      .trig_o        (bus.trig),
      .trig_ack_i    (bus.trig_ack),
      .halt_i        (bus.halt),
      .psel_i        (bus.psel),
      .penable_i     (bus.penable),
      .pwrite_i      (bus.pwrite),
      .paddr_i       (bus.paddr),
      .pwdata_i      (bus.pwdata),
      .pstrb_i       (bus.pstrb),
      .pprot_i       (bus.pprot),
      .pready_o      (bus.pready),
      .prdata_o      (bus.prdata),
      .pslverr_o     (bus.pslverr),
      .irq_o         (bus.irq)
  );

  assign bus.src_ready = 16'(src_ready);
  assign bus.mon_trig_ack = 16'(mon_trig_ack);
  assign bus.mon_halt = 16'(mon_halt);

  // PORT RULES
  // Values are the scoreboard's; these catch unknowns and protocol slips.
  logic rst_n;
  assign rst_n = bus.rst_n;

  a_outputs_known: assert property (@(posedge clk) disable iff (!rst_n)
    !$isunknown({src_ready, mon_trig_ack, mon_halt, bus.trig, bus.pready, bus.pslverr, bus.irq}))
    else $error("an output of the funnel is unknown");

  a_prdata_known: assert property (@(posedge clk) disable iff (!rst_n)
    bus.psel && bus.penable && bus.pready && !bus.pwrite && !bus.pslverr |-> !$isunknown(bus.prdata))
    else $error("prdata_o unknown at a read");

  a_trig_fall: assert property (@(posedge clk) disable iff (!rst_n)
    $fell(bus.trig) |-> $past(bus.trig_ack))
    else $error("trig_o fell without trig_ack_i");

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
    fun_test test;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("test=%s", name)) name = "top_smoke";
    test = fun_test_factory::create(name, bus, Inputs, Entries);
    if (test == null) begin
      $display("TB ERROR: unknown test %s", name);
      $display("TEST FAILED");
      $finish;
    end
    test.run();
  end
endmodule
