// Guzheng-LAT top level: latency and outstanding-ID monitor for one fabric port.
module gz_lat
  import gz_lat_pkg::*;
#(
    parameter int unsigned IdW = 12,
    parameter int unsigned AddrW = 52,
    parameter int unsigned Slots = 256
) (
    input  logic              clk_i,
    input  logic              rst_ni,

    // request channel
    input  logic              req_valid_i,
    input  logic              req_ready_i,
    input  logic [IdW-1:0]    req_id_i,
    input  logic [OpcodeW-1:0] req_opcode_i,
    input  logic [AddrW-1:0]  req_addr_i,

    // response channels
    input  logic              rsp0_valid_i,
    input  logic              rsp0_ready_i,
    input  logic [IdW-1:0]    rsp0_id_i,
    input  logic [1:0]        rsp0_kind_i,
    input  logic              rsp1_valid_i,
    input  logic              rsp1_ready_i,
    input  logic [IdW-1:0]    rsp1_id_i,
    input  logic [1:0]        rsp1_kind_i,

    // APB4 completer
    input  logic              psel_i,
    input  logic              penable_i,
    input  logic              pwrite_i,
    input  logic [11:0]       paddr_i,
    input  logic [31:0]       pwdata_i,
    input  logic [3:0]        pstrb_i,
    input  logic [2:0]        pprot_i,
    output logic              pready_o,
    output logic [31:0]       prdata_o,
    output logic              pslverr_o,
    output logic              irq_o,

    // record stream
    output logic              rec_valid_o,
    input  logic              rec_ready_i,
    output logic [RecW-1:0]   rec_data_o,

    // cross-trigger
    output logic              trig_o,
    input  logic              trig_ack_i,
    input  logic              halt_i
);

  `include "gz_assert.svh"

  // RESET
  logic rst_n;

  gz_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // CONTROL AND CONFIGURATION
  cfg_t                cfg;
  run_state_e          run_state;
  logic                clear;
  logic [SettleW-1:0]  settle;
  logic                settling;
  logic                stream_en;
  logic                evt_pop;
  logic                slot_rd;
  logic [SlotMaxW-1:0] slot_rd_index;
  logic                hist_rd;
  logic [HistIdxW-1:0] hist_idx;
  logic [TsW-1:0]      now;

  // PORT FRONT END
  lat_req_t req;
  lat_rsp_t rsp0;
  lat_rsp_t rsp1;

  gz_lat_port #(
      .IdW  (IdW),
      .AddrW(AddrW)
  ) u_port (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .req_valid_i (req_valid_i),
      .req_ready_i (req_ready_i),
      .req_id_i    (req_id_i),
      .req_opcode_i(req_opcode_i),
      .req_addr_i  (req_addr_i),
      .rsp0_valid_i(rsp0_valid_i),
      .rsp0_ready_i(rsp0_ready_i),
      .rsp0_id_i   (rsp0_id_i),
      .rsp0_kind_i (rsp0_kind_i),
      .rsp1_valid_i(rsp1_valid_i),
      .rsp1_ready_i(rsp1_ready_i),
      .rsp1_id_i   (rsp1_id_i),
      .rsp1_kind_i (rsp1_kind_i),
      .run_state_i (run_state),
      .class_map_i (cfg.class_map),
      .settle_i    (settle),
      .req_o       (req),
      .rsp0_o      (rsp0),
      .rsp1_o      (rsp1),
      .now_o       (now),
      .settling_o  (settling)
  );

  // OUTSTANDING TABLE
  lat_count_upd_t  count_upd;
  lat_slot_evt_t [2:0] slot_evt;
  logic            pay_we;
  logic [SlotMaxW-1:0] pay_slot;
  lat_scan_pay_t   pay;
  logic [SlotMaxW-1:0] scan_slot;
  lat_slot_state_t scan_state;
  lat_scan_set_t   scan_set;
  lat_rsp_res_t    rsp0_res;
  lat_rsp_res_t    rsp1_res;
  lat_req_res_t    req_res;

  gz_lat_table #(
      .IdW  (IdW),
      .AddrW(AddrW),
      .Slots(Slots)
  ) u_table (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .req_i       (req),
      .rsp0_i      (rsp0),
      .rsp1_i      (rsp1),
      .count_upd_o (count_upd),
      .slot_evt_o  (slot_evt),
      .pay_we_o    (pay_we),
      .pay_slot_o  (pay_slot),
      .pay_o       (pay),
      .scan_slot_i (scan_slot),
      .scan_state_o(scan_state),
      .scan_set_i  (scan_set),
      .rsp0_res_o  (rsp0_res),
      .rsp1_res_o  (rsp1_res),
      .req_res_o   (req_res)
  );

  // AGE SCANNER
  lat_tmo_t       tmo;
  logic           slot_rd_busy;
  logic           slot_rd_done;
  lat_slot_info_t slot_info;
  logic [Classes-1:0][StampW-1:0] timeout_cfg;

  for (genvar c = 0; c < Classes; c++) begin : g_timeout_cfg
    assign timeout_cfg[c] = cfg.cls[c].timeout;
  end

  gz_lat_scan #(
      .AddrW(AddrW),
      .Slots(Slots)
  ) u_scan (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .now_i          (now),
      .run_state_i    (run_state),
      .timeout_i      (timeout_cfg),
      .pay_we_i       (pay_we),
      .pay_slot_i     (pay_slot),
      .pay_i          (pay),
      .slot_evt_i     (slot_evt),
      .scan_slot_o    (scan_slot),
      .scan_state_i   (scan_state),
      .scan_set_o     (scan_set),
      .tmo_o          (tmo),
      .slot_rd_i      (slot_rd),
      .slot_rd_index_i(slot_rd_index),
      .slot_rd_busy_o (slot_rd_busy),
      .slot_rd_done_o (slot_rd_done),
      .slot_info_o    (slot_info)
  );

  // STATISTICS AND HISTOGRAMS
  logic [1:0]      slow;
  logic            limit;
  lat_stat_t [Classes-1:0] class_stat;
  lat_stat_t       total_stat;
  lat_block_cnt_t  block_cnt;
  logic [CntW-1:0] hist_rdata;

  gz_lat_stats #(
      .Slots(Slots)
  ) u_stats (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .clear_i     (clear),
      .run_state_i (run_state),
      .cls_cfg_i   (cfg.cls),
      .count_upd_i (count_upd),
      .rsp0_res_i  (rsp0_res),
      .rsp1_res_i  (rsp1_res),
      .req_res_i   (req_res),
      .tmo_i       (tmo),
      .slow_o      (slow),
      .limit_o     (limit),
      .class_stat_o(class_stat),
      .total_stat_o(total_stat),
      .block_cnt_o (block_cnt),
      .hist_rd_i   (hist_rd),
      .hist_idx_i  (hist_idx),
      .hist_rdata_o(hist_rdata)
  );

  // TRIGGER AND EVENTS
  logic [NumSrc-1:0]    src_irq;
  logic                 evt_drop;
  logic                 trig_merged;
  logic [CntW-1:0]      evt_drops;
  logic [CntW-1:0]      trig_merges;
  logic [EvtLevelW-1:0] evt_level;
  logic [RecW-1:0]      evt_data;
  logic                 evt_valid;
  logic                 stream_busy;

  gz_lat_trig u_trig (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .clear_i      (clear),
      .trig_en_i    (cfg.trig_en),
      .evt_en_i     (cfg.evt_en),
      .rsp0_res_i   (rsp0_res),
      .rsp1_res_i   (rsp1_res),
      .req_res_i    (req_res),
      .slow_i       (slow),
      .limit_i      (limit),
      .tmo_i        (tmo),
      .trig_o       (trig_o),
      .trig_ack_i   (trig_ack_i),
      .src_irq_o    (src_irq),
      .evt_drop_o   (evt_drop),
      .trig_merged_o(trig_merged),
      .evt_drops_o  (evt_drops),
      .trig_merges_o(trig_merges),
      .stream_en_i  (stream_en),
      .rec_valid_o  (rec_valid_o),
      .rec_ready_i  (rec_ready_i),
      .rec_data_o   (rec_data_o),
      .stream_busy_o(stream_busy),
      .evt_pop_i    (evt_pop),
      .evt_level_o  (evt_level),
      .evt_data_o   (evt_data),
      .evt_valid_o  (evt_valid)
  );

  // REGISTER FILE
  gz_lat_regs #(
      .IdW  (IdW),
      .AddrW(AddrW),
      .Slots(Slots)
  ) u_regs (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .psel_i         (psel_i),
      .penable_i      (penable_i),
      .pwrite_i       (pwrite_i),
      .paddr_i        (paddr_i),
      .pwdata_i       (pwdata_i),
      .pstrb_i        (pstrb_i),
      .pprot_i        (pprot_i),
      .pready_o       (pready_o),
      .prdata_o       (prdata_o),
      .pslverr_o      (pslverr_o),
      .irq_o          (irq_o),
      .halt_i         (halt_i),
      .run_state_o    (run_state),
      .cfg_o          (cfg),
      .clear_o        (clear),
      .settle_o       (settle),
      .stream_en_o    (stream_en),
      .now_i          (now),
      .settling_i     (settling),
      .class_stat_i   (class_stat),
      .total_stat_i   (total_stat),
      .block_cnt_i    (block_cnt),
      .evt_drops_i    (evt_drops),
      .trig_merges_i  (trig_merges),
      .hist_rd_o      (hist_rd),
      .hist_idx_o     (hist_idx),
      .hist_rdata_i   (hist_rdata),
      .slot_rd_o      (slot_rd),
      .slot_rd_index_o(slot_rd_index),
      .slot_rd_busy_i (slot_rd_busy),
      .slot_rd_done_i (slot_rd_done),
      .slot_info_i    (slot_info),
      .evt_pop_o      (evt_pop),
      .evt_level_i    (evt_level),
      .evt_data_i     (evt_data),
      .evt_valid_i    (evt_valid),
      .stream_busy_i  (stream_busy),
      .src_irq_i      (src_irq),
      .evt_drop_i     (evt_drop),
      .trig_merged_i  (trig_merged)
  );

  // PARAMETERS
  `GZ_ASSERT_INIT(a_id_width, IdW >= 1 && IdW <= IdMaxW)
  `GZ_ASSERT_INIT(a_addr_width, AddrW >= 1 && AddrW <= AddrMaxW)
  `GZ_ASSERT_INIT(a_slots, Slots >= 64 && Slots <= SlotsMax && (Slots & (Slots - 1)) == 0)

  // PORT RULES
  `GZ_ASSERT_KNOWN_IF(a_rec_known, rec_data_o, rec_valid_o)
  `GZ_ASSERT(a_rec_hold, rec_valid_o && !rec_ready_i |=> rec_valid_o && $stable(rec_data_o))

endmodule
