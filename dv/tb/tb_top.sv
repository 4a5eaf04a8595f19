// Top-level testbench of Guzheng-ELA.
module tb_top;
  import gz_tests_pkg::*;

  localparam int HalfPeriod = 5;

  logic clk;

  initial clk = 1'b0;
  always #(HalfPeriod) clk = ~clk;

  gz_bus_if bus (.clk(clk));

  // SIGNATURE WIDTH
  // tb_narrow.f defines GZ_SIG_BITS so that different contents share signatures.
`ifdef GZ_SIG_BITS
  localparam int unsigned SigBits = `GZ_SIG_BITS;
`else
  localparam int unsigned SigBits = 44;
`endif

  // A netlist (GZ_NETLIST) has no parameters and keeps the default width.
`ifdef GZ_NETLIST
  gz_ela dut (
`else
  gz_ela #(
      .SigBits(SigBits)
  ) dut (
`endif
      .clk_i          (clk),
      .rst_ni         (bus.rst_n),
      .dbg_data_i     (bus.dbg_data),
      .dbg_valid_i    (bus.dbg_valid),
      .psel_i         (bus.psel),
      .penable_i      (bus.penable),
      .pwrite_i       (bus.pwrite),
      .paddr_i        (bus.paddr),
      .pwdata_i       (bus.pwdata),
      .pstrb_i        (bus.pstrb),
      .pprot_i        (bus.pprot),
      .pready_o       (bus.pready),
      .prdata_o       (bus.prdata),
      .pslverr_o      (bus.pslverr),
      .irq_o          (bus.irq),
      .m_axi_awid_o   (bus.awid),
      .m_axi_awaddr_o (bus.awaddr),
      .m_axi_awlen_o  (bus.awlen),
      .m_axi_awsize_o (bus.awsize),
      .m_axi_awburst_o(bus.awburst),
      .m_axi_awlock_o (bus.awlock),
      .m_axi_awcache_o(bus.awcache),
      .m_axi_awprot_o (bus.awprot),
      .m_axi_awqos_o  (bus.awqos),
      .m_axi_awvalid_o(bus.awvalid),
      .m_axi_awready_i(bus.awready),
      .m_axi_wdata_o  (bus.wdata),
      .m_axi_wstrb_o  (bus.wstrb),
      .m_axi_wlast_o  (bus.wlast),
      .m_axi_wvalid_o (bus.wvalid),
      .m_axi_wready_i (bus.wready),
      .m_axi_bid_i    (bus.bid),
      .m_axi_bresp_i  (bus.bresp),
      .m_axi_bvalid_i (bus.bvalid),
      .m_axi_bready_o (bus.bready),
      .rec_valid_o    (bus.rec_valid),
      .rec_ready_i    (bus.rec_ready),
      .rec_data_o     (bus.rec_data),
      .trig_o         (bus.trig),
      .trig_ack_i     (bus.trig_ack),
      .halt_i         (bus.halt)
  );

  initial begin
    int seed;
    string name;
    gz_test test;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("test=%s", name)) name = "smoke";
    test = gz_test_factory::create(name, bus);
    if (test == null) begin
      $display("TB ERROR: unknown test %s", name);
      $display("TEST FAILED");
      $finish;
    end
    test.run();
  end
endmodule
