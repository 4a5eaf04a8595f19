module tb_fun_sys;
  import gz_lat_regmap_pkg::TbIdW;
  import gz_lat_regmap_pkg::TbAddrW;
  import gz_lat_regmap_pkg::TbSlots;
  import fun_sys_lat_pkg::*;
  import fun_sys_ela_pkg::*;
  import fun_sys_mon_pkg::*;

  localparam int HalfPeriod = 5;
  localparam int Inputs = 3;
  localparam int Entries = 1024;

  // tb_fun_sys.f defines GZ_SIG_BITS for gz_ela's narrow build.
`ifdef GZ_SIG_BITS
  localparam int unsigned ElaSigBits = `GZ_SIG_BITS;
`else
  localparam int unsigned ElaSigBits = 44;
`endif

  logic clk;

  initial clk = 1'b0;
  always #(HalfPeriod) clk = ~clk;

  gz_funnel_if fun_bus (.clk(clk));
  gz_bus_if ela_bus (.clk(clk));
  gz_lat_if lat1_bus (.clk(clk));
  gz_lat_if lat2_bus (.clk(clk));

  logic [Inputs-1:0]             src_valid;
  logic [Inputs-1:0]             src_ready;
  logic [Inputs-1:0][127:0]      src_data;
  logic [Inputs-1:0]             mon_trig;
  logic [Inputs-1:0]             mon_trig_ack;
  logic [Inputs-1:0]             mon_halt;
  logic                          rst_n;

  assign rst_n = fun_bus.rst_n;

  // INPUT 0
  gz_ela #(
      .SigBits(ElaSigBits)
  ) ela (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .dbg_data_i     (ela_bus.dbg_data),
      .dbg_valid_i    (ela_bus.dbg_valid),
      .psel_i         (ela_bus.psel),
      .penable_i      (ela_bus.penable),
      .pwrite_i       (ela_bus.pwrite),
      .paddr_i        (ela_bus.paddr),
      .pwdata_i       (ela_bus.pwdata),
      .pstrb_i        (ela_bus.pstrb),
      .pprot_i        (ela_bus.pprot),
      .pready_o       (ela_bus.pready),
      .prdata_o       (ela_bus.prdata),
      .pslverr_o      (ela_bus.pslverr),
      .irq_o          (ela_bus.irq),
      .m_axi_awid_o   (ela_bus.awid),
      .m_axi_awaddr_o (ela_bus.awaddr),
      .m_axi_awlen_o  (ela_bus.awlen),
      .m_axi_awsize_o (ela_bus.awsize),
      .m_axi_awburst_o(ela_bus.awburst),
      .m_axi_awlock_o (ela_bus.awlock),
      .m_axi_awcache_o(ela_bus.awcache),
      .m_axi_awprot_o (ela_bus.awprot),
      .m_axi_awqos_o  (ela_bus.awqos),
      .m_axi_awvalid_o(ela_bus.awvalid),
      .m_axi_awready_i(ela_bus.awready),
      .m_axi_wdata_o  (ela_bus.wdata),
      .m_axi_wstrb_o  (ela_bus.wstrb),
      .m_axi_wlast_o  (ela_bus.wlast),
      .m_axi_wvalid_o (ela_bus.wvalid),
      .m_axi_wready_i (ela_bus.wready),
      .m_axi_bid_i    (ela_bus.bid),
      .m_axi_bresp_i  (ela_bus.bresp),
      .m_axi_bvalid_i (ela_bus.bvalid),
      .m_axi_bready_o (ela_bus.bready),
      .rec_valid_o    (src_valid[0]),
      .rec_ready_i    (src_ready[0]),
      .rec_data_o     (src_data[0]),
      .trig_o         (mon_trig[0]),
      .trig_ack_i     (mon_trig_ack[0]),
      .halt_i         (mon_halt[0])
  );

  assign ela_bus.rst_n = rst_n;
  assign ela_bus.rec_valid = src_valid[0];
  assign ela_bus.rec_ready = src_ready[0];
  assign ela_bus.rec_data = src_data[0];
  assign ela_bus.trig = mon_trig[0];
  assign ela_bus.trig_ack = mon_trig_ack[0];
  assign ela_bus.halt = mon_halt[0];

  // The trace writer feeds the stream from its first enable, so the memory
  // path never starts a burst and the AXI inputs can stay constant.
  assign ela_bus.awready = 1'b1;
  assign ela_bus.wready = 1'b1;
  assign ela_bus.bid = '0;
  assign ela_bus.bresp = '0;
  assign ela_bus.bvalid = 1'b0;

  a_ela_axi_idle: assert property (@(posedge clk) disable iff (!rst_n)
    !ela_bus.awvalid && !ela_bus.wvalid)
    else $error("gz_ela started an AXI burst while its writer fed the stream");

  // INPUTS 1 AND 2
  gz_lat #(
      .IdW  (TbIdW),
      .AddrW(TbAddrW),
      .Slots(TbSlots)
  ) lat1 (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .req_valid_i (lat1_bus.req_valid),
      .req_ready_i (lat1_bus.req_ready),
      .req_id_i    (lat1_bus.req_id[TbIdW-1:0]),
      .req_opcode_i(lat1_bus.req_opcode),
      .req_addr_i  (lat1_bus.req_addr[TbAddrW-1:0]),
      .rsp0_valid_i(lat1_bus.rsp0_valid),
      .rsp0_ready_i(lat1_bus.rsp0_ready),
      .rsp0_id_i   (lat1_bus.rsp0_id[TbIdW-1:0]),
      .rsp0_kind_i (lat1_bus.rsp0_kind),
      .rsp1_valid_i(lat1_bus.rsp1_valid),
      .rsp1_ready_i(lat1_bus.rsp1_ready),
      .rsp1_id_i   (lat1_bus.rsp1_id[TbIdW-1:0]),
      .rsp1_kind_i (lat1_bus.rsp1_kind),
      .psel_i      (lat1_bus.psel),
      .penable_i   (lat1_bus.penable),
      .pwrite_i    (lat1_bus.pwrite),
      .paddr_i     (lat1_bus.paddr),
      .pwdata_i    (lat1_bus.pwdata),
      .pstrb_i     (lat1_bus.pstrb),
      .pprot_i     (lat1_bus.pprot),
      .pready_o    (lat1_bus.pready),
      .prdata_o    (lat1_bus.prdata),
      .pslverr_o   (lat1_bus.pslverr),
      .irq_o       (lat1_bus.irq),
      .rec_valid_o (src_valid[1]),
      .rec_ready_i (src_ready[1]),
      .rec_data_o  (src_data[1]),
      .trig_o      (mon_trig[1]),
      .trig_ack_i  (mon_trig_ack[1]),
      .halt_i      (mon_halt[1])
  );

  gz_lat #(
      .IdW  (TbIdW),
      .AddrW(TbAddrW),
      .Slots(TbSlots)
  ) lat2 (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .req_valid_i (lat2_bus.req_valid),
      .req_ready_i (lat2_bus.req_ready),
      .req_id_i    (lat2_bus.req_id[TbIdW-1:0]),
      .req_opcode_i(lat2_bus.req_opcode),
      .req_addr_i  (lat2_bus.req_addr[TbAddrW-1:0]),
      .rsp0_valid_i(lat2_bus.rsp0_valid),
      .rsp0_ready_i(lat2_bus.rsp0_ready),
      .rsp0_id_i   (lat2_bus.rsp0_id[TbIdW-1:0]),
      .rsp0_kind_i (lat2_bus.rsp0_kind),
      .rsp1_valid_i(lat2_bus.rsp1_valid),
      .rsp1_ready_i(lat2_bus.rsp1_ready),
      .rsp1_id_i   (lat2_bus.rsp1_id[TbIdW-1:0]),
      .rsp1_kind_i (lat2_bus.rsp1_kind),
      .psel_i      (lat2_bus.psel),
      .penable_i   (lat2_bus.penable),
      .pwrite_i    (lat2_bus.pwrite),
      .paddr_i     (lat2_bus.paddr),
      .pwdata_i    (lat2_bus.pwdata),
      .pstrb_i     (lat2_bus.pstrb),
      .pprot_i     (lat2_bus.pprot),
      .pready_o    (lat2_bus.pready),
      .prdata_o    (lat2_bus.prdata),
      .pslverr_o   (lat2_bus.pslverr),
      .irq_o       (lat2_bus.irq),
      .rec_valid_o (src_valid[2]),
      .rec_ready_i (src_ready[2]),
      .rec_data_o  (src_data[2]),
      .trig_o      (mon_trig[2]),
      .trig_ack_i  (mon_trig_ack[2]),
      .halt_i      (mon_halt[2])
  );

  assign lat1_bus.rst_n = rst_n;
  assign lat1_bus.rec_valid = src_valid[1];
  assign lat1_bus.rec_ready = src_ready[1];
  assign lat1_bus.rec_data = src_data[1];
  assign lat1_bus.trig = mon_trig[1];
  assign lat1_bus.trig_ack = mon_trig_ack[1];
  assign lat1_bus.halt = mon_halt[1];

  assign lat2_bus.rst_n = rst_n;
  assign lat2_bus.rec_valid = src_valid[2];
  assign lat2_bus.rec_ready = src_ready[2];
  assign lat2_bus.rec_data = src_data[2];
  assign lat2_bus.trig = mon_trig[2];
  assign lat2_bus.trig_ack = mon_trig_ack[2];
  assign lat2_bus.halt = mon_halt[2];

  // FUNNEL
  fun_sys_funnel #(
      .Inputs (Inputs),
      .Entries(Entries)
  ) funnel (
      .bus(fun_bus)
  );

  assign src_ready = fun_bus.src_ready[Inputs-1:0];
  assign mon_trig_ack = fun_bus.mon_trig_ack[Inputs-1:0];
  assign mon_halt = fun_bus.mon_halt[Inputs-1:0];

  assign fun_bus.src_valid = 16'(src_valid);
  assign fun_bus.mon_trig = 16'(mon_trig);
  assign fun_bus.trig_ack = 1'b0;
  assign fun_bus.halt = 1'b0;

  for (genvar n = 0; n < 16; n++) begin : g_data_tap
    if (n < Inputs) begin : g_used
      assign fun_bus.src_data[n] = src_data[n];
    end else begin : g_unused
      assign fun_bus.src_data[n] = '0;
    end
  end

  // SOURCE RULES
  // A monitor keeps a record presented, unchanged, until the funnel takes it.
  for (genvar n = 0; n < Inputs; n++) begin : g_src_rules
    a_src_hold: assert property (@(posedge clk) disable iff (!rst_n)
      src_valid[n] && !src_ready[n] |=> src_valid[n] && $stable(src_data[n]))
      else $error("input %0d: record withdrawn or changed before the funnel took it", n);
  end

  tb_funnel_watchdog #(
      .Cycles(200000)
  ) u_watchdog (
      .clk_i(clk)
  );

  // TEST
  initial begin
    int seed;
    sys_monitors_test test;
    sys_lat lat;
    sys_ela ela_monitor;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    fun_bus.rst_n = 1'b1;
    test = new(fun_bus, Inputs, Entries);
    ela_monitor = new("gz_ela on input 0", 0, ela_bus, fun_bus);
    ela_monitor.model.txn.set_sig_bits(ElaSigBits);
    test.add_monitor(ela_monitor);
    lat = new("gz_lat on input 1", 1, lat1_bus);
    test.add_monitor(lat);
    lat = new("gz_lat on input 2", 2, lat2_bus);
    test.add_monitor(lat);
    test.run();
  end
endmodule
