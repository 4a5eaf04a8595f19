// Harness for HIST reads through gz_lat_regs and the histograms of gz_lat_stats.
module fv_hist
  import gz_lat_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input logic [63:0] free_i
);

  `include "gz_assert.svh"

  localparam int unsigned Slots = 64;

  // APB MANAGER
  // A transfer is started from free inputs; one in four goes to a register
  // outside HIST. It is held until pready_o and may be followed at once by
  // the next setup cycle.
  typedef enum logic [1:0] {
    APB_IDLE   = 2'd0,
    APB_SETUP  = 2'd1,
    APB_ACCESS = 2'd2
  } apb_state_e;

  apb_state_e        apb_q;
  logic       [11:0] paddr_q;
  logic              pwrite_q;
  logic       [31:0] pwdata_q;
  logic       [ 3:0] pstrb_q;
  logic              psel;
  logic              penable;
  logic              pready;
  logic       [31:0] prdata;
  logic              pslverr;
  logic              start;
  logic              done;
  logic       [11:0] start_addr;

  assign start      = free_i[0];
  assign start_addr = free_i[2:1] == '0 ? free_i[13:2] : {2'b10, free_i[11:2]};
  assign psel       = apb_q != APB_IDLE;
  assign penable    = apb_q == APB_ACCESS;
  assign done       = penable && pready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      apb_q    <= APB_IDLE;
      paddr_q  <= '0;
      pwrite_q <= 1'b0;
      pwdata_q <= '0;
      pstrb_q  <= '0;
    end else if (apb_q == APB_SETUP) begin
      apb_q <= APB_ACCESS;
    end else if (apb_q == APB_IDLE || done) begin
      apb_q <= start ? APB_SETUP : APB_IDLE;
      if (start) begin
        paddr_q  <= start_addr;
        pwrite_q <= free_i[14] && free_i[15];
        pwdata_q <= free_i[47:16];
        pstrb_q  <= free_i[51:48];
      end
    end
  end

  // UNITS
  // Statistics other than the histograms read as zero, so the register file
  // and the histogram path are all that a read passes through.
  logic                        clear;
  logic                        hist_rd;
  logic         [HistIdxW-1:0] hist_idx;
  logic         [    CntW-1:0] hist_rdata;
  run_state_e                  run_state;
  cfg_t                        cfg;
  lat_rsp_res_t                rsp0_res;
  lat_rsp_res_t                rsp1_res;

  gz_lat_regs #(
      .IdW  (1),
      .AddrW(1),
      .Slots(Slots)
  ) u_regs (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .psel_i         (psel),
      .penable_i      (penable),
      .pwrite_i       (pwrite_q),
      .paddr_i        (paddr_q),
      .pwdata_i       (pwdata_q),
      .pstrb_i        (pstrb_q),
      .pprot_i        (3'd0),
      .pready_o       (pready),
      .prdata_o       (prdata),
      .pslverr_o      (pslverr),
      .irq_o          (),
      .halt_i         (1'b0),
      .run_state_o    (run_state),
      .cfg_o          (cfg),
      .clear_o        (clear),
      .settle_o       (),
      .stream_en_o    (),
      .now_i          ('0),
      .settling_i     (1'b0),
      .class_stat_i   ('0),
      .total_stat_i   ('0),
      .block_cnt_i    ('0),
      .evt_drops_i    ('0),
      .trig_merges_i  ('0),
      .hist_rd_o      (hist_rd),
      .hist_idx_o     (hist_idx),
      .hist_rdata_i   (hist_rdata),
      .slot_rd_o      (),
      .slot_rd_index_o(),
      .slot_rd_busy_i (1'b0),
      .slot_rd_done_i (1'b0),
      .slot_info_i    ('0),
      .evt_pop_o      (),
      .evt_level_i    ('0),
      .evt_data_i     ('0),
      .evt_valid_i    (1'b0),
      .stream_busy_i  (1'b0),
      .src_irq_i      ('0),
      .evt_drop_i     (1'b0),
      .trig_merged_i  (1'b0)
  );

  // Completions on both channels keep the histograms busy.
  always_comb begin
    rsp0_res         = '0;
    rsp0_res.valid   = free_i[52];
    rsp0_res.armed   = free_i[53];
    rsp0_res.kind    = free_i[54] ? RSP_ERROR : RSP_DONE;
    rsp0_res.outcome = RSP_HIT;
    rsp0_res.cls     = free_i[57:55];
    rsp0_res.latency = StampW'(free_i[60:58]) + StampW'(1);

    rsp1_res         = rsp0_res;
    rsp1_res.valid   = free_i[61];
    rsp1_res.armed   = free_i[62];
    rsp1_res.latency = StampW'(free_i[60:58]) + StampW'(2);
  end

  gz_lat_stats #(
      .Slots(Slots)
  ) u_stats (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear),
      .run_state_i (run_state),
      .cls_cfg_i   (cfg.cls),
      .count_upd_i ('0),
      .rsp0_res_i  (rsp0_res),
      .rsp1_res_i  (rsp1_res),
      .req_res_i   ('0),
      .tmo_i       ('0),
      .slow_o      (),
      .limit_o     (),
      .class_stat_o(),
      .total_stat_o(),
      .block_cnt_o (),
      .hist_rd_i   (hist_rd),
      .hist_idx_i  (hist_idx),
      .hist_rdata_o(hist_rdata)
  );

  // TRANSFER MODEL
  // The access cycle count of the transfer in flight, and the two channels'
  // words for its bin as read in the cycle after its read was issued.
  logic            hist_access;
  logic            other_access;
  logic [     1:0] waits_q;
  logic            issued_q;
  logic [CntW-1:0] expected;
  logic [CntW-1:0] expected_q;
  logic [  CntW:0] both;

  assign hist_access  = penable && !pwrite_q && paddr_q[11:10] == 2'b10;
  assign other_access = penable && !hist_access;
  assign both         = {1'b0, u_stats.hist_data[0]} + {1'b0, u_stats.hist_data[1]};
  assign expected     = both[CntW] ? CntMax : both[CntW-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waits_q <= '0;
      issued_q <= 1'b0;
      expected_q <= '0;
    end else begin
      waits_q  <= (penable && !pready) ? waits_q + 1'b1 : '0;
      issued_q <= hist_rd;
      if (issued_q) begin
        expected_q <= expected;
      end
    end
  end

  // PROOF FORM
`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      p_hist_wait : assert (!hist_access || pready == (waits_q != '0));
      p_hist_bound : assert (waits_q <= 2'd1);
      p_other_no_wait : assert (!other_access || pready);
      p_hist_issue :
      assert (!hist_rd || (psel && !pwrite_q && paddr_q[11:10] == 2'b10 && hist_idx == paddr_q[9:2]));
      p_hist_data : assert (!(hist_access && pready) || (prdata == expected_q && !pslverr));
    end
  end
`endif

  // SIMULATION FORM
  `GZ_ASSERT(a_hist_wait, hist_access && $past(!penable || pready) |-> !pready)
  `GZ_ASSERT(a_hist_one_wait, hist_access && !pready |=> pready)
  `GZ_ASSERT(a_other_no_wait, other_access |-> pready)
  `GZ_ASSERT(a_hist_issue,
             hist_rd |-> psel && !pwrite_q && paddr_q[11:10] == 2'b10 && hist_idx == paddr_q[9:2])
  `GZ_ASSERT(a_hist_data, hist_access && pready |-> prdata == expected_q && !pslverr)
  `GZ_COVER(c_hist_read, hist_access && pready && prdata != '0)
  `GZ_COVER(c_hist_back_to_back, hist_access && pready && start && start_addr[11:10] == 2'b10)
  `GZ_COVER(c_hist_during_clear, hist_access && clear)

endmodule
