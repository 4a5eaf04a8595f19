// Reset from unknown values: every control output is known once reset ends.
module tb_reset_x;
  localparam int HalfPeriod = 5;
  localparam int ResetCycles = 4;
  localparam int CheckCycles = 16;

  logic clk;
  logic rst_n;

  logic pready, pslverr, irq, trig;
  logic awvalid, wvalid, bready;
  logic rec_valid;
  logic [127:0] rec_data;
  logic [31:0] prdata;
  logic [3:0] awid;
  logic [47:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic awlock;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic [3:0] awqos;
  logic [127:0] wdata;
  logic [15:0] wstrb;
  logic wlast;

  int failures;

  initial clk = 1'b0;
  always #(HalfPeriod) clk = ~clk;

  // Every input is idle and known; only the registers start unknown.
  gz_ela dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .dbg_data_i     ('0),
      .dbg_valid_i    (1'b0),
      .psel_i         (1'b0),
      .penable_i      (1'b0),
      .pwrite_i       (1'b0),
      .paddr_i        ('0),
      .pwdata_i       ('0),
      .pstrb_i        ('0),
      .pprot_i        ('0),
      .pready_o       (pready),
      .prdata_o       (prdata),
      .pslverr_o      (pslverr),
      .irq_o          (irq),
      .m_axi_awid_o   (awid),
      .m_axi_awaddr_o (awaddr),
      .m_axi_awlen_o  (awlen),
      .m_axi_awsize_o (awsize),
      .m_axi_awburst_o(awburst),
      .m_axi_awlock_o (awlock),
      .m_axi_awcache_o(awcache),
      .m_axi_awprot_o (awprot),
      .m_axi_awqos_o  (awqos),
      .m_axi_awvalid_o(awvalid),
      .m_axi_awready_i(1'b0),
      .m_axi_wdata_o  (wdata),
      .m_axi_wstrb_o  (wstrb),
      .m_axi_wlast_o  (wlast),
      .m_axi_wvalid_o (wvalid),
      .m_axi_wready_i (1'b0),
      .m_axi_bid_i    ('0),
      .m_axi_bresp_i  ('0),
      .m_axi_bvalid_i (1'b0),
      .m_axi_bready_o (bready),
      .rec_valid_o    (rec_valid),
      .rec_ready_i    (1'b0),
      .rec_data_o     (rec_data),
      .trig_o         (trig),
      .trig_ack_i     (1'b0),
      .halt_i         (1'b0)
  );

  task automatic check_known(string name, logic value, int cycle);
    if ($isunknown(value)) begin
      $display("ERROR: %s is %b in cycle %0d after reset", name, value, cycle);
      failures++;
    end
  endtask

  task automatic check_low_in_reset(string name, logic value, int cycle);
    if (value !== 1'b0) begin
      $display("ERROR: %s is %b in reset cycle %0d", name, value, cycle);
      failures++;
    end
  endtask

  // RESET, THEN CHECK
  // Outputs are sampled on the falling edge, half a period after each rising
  // edge, so every cycle from the release on is seen once.
  initial begin
    failures = 0;
    rst_n = 1'b0;
    for (int cycle = 1; cycle <= ResetCycles; cycle++) begin
      @(posedge clk);
      @(negedge clk);
      check_low_in_reset("rec_valid_o", rec_valid, cycle);
    end
    rst_n = 1'b1;
    for (int cycle = 1; cycle <= CheckCycles; cycle++) begin
      @(negedge clk);
      check_known("trig_o", trig, cycle);
      check_known("irq_o", irq, cycle);
      check_known("pready_o", pready, cycle);
      check_known("pslverr_o", pslverr, cycle);
      check_known("m_axi_awvalid_o", awvalid, cycle);
      check_known("m_axi_wvalid_o", wvalid, cycle);
      check_known("m_axi_bready_o", bready, cycle);
      check_known("rec_valid_o", rec_valid, cycle);
    end
    if (failures != 0) begin
      $display("TEST FAILED: %0d unknown control outputs", failures);
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end
endmodule
