// Guzheng-ELA top level: transition and transaction monitor.
module gz_ela
  import gz_pkg::*;
#(
    parameter int unsigned AxiAddrW = 48,
    parameter int unsigned AxiIdW = 4,
    parameter int unsigned SigBits = SigW
) (
    input  logic                clk_i,
    input  logic                rst_ni,

    // debug bus
    input  logic [BusW-1:0]     dbg_data_i,
    input  logic                dbg_valid_i,

    // APB4 completer
    input  logic                psel_i,
    input  logic                penable_i,
    input  logic                pwrite_i,
    input  logic [AddrW-1:0]    paddr_i,
    input  logic [31:0]         pwdata_i,
    input  logic [3:0]          pstrb_i,
    input  logic [2:0]          pprot_i,
    output logic                pready_o,
    output logic [31:0]         prdata_o,
    output logic                pslverr_o,
    output logic                irq_o,

    // AXI4 write manager
    output logic [AxiIdW-1:0]   m_axi_awid_o,
    output logic [AxiAddrW-1:0] m_axi_awaddr_o,
    output logic [7:0]          m_axi_awlen_o,
    output logic [2:0]          m_axi_awsize_o,
    output logic [1:0]          m_axi_awburst_o,
    output logic                m_axi_awlock_o,
    output logic [3:0]          m_axi_awcache_o,
    output logic [2:0]          m_axi_awprot_o,
    output logic [3:0]          m_axi_awqos_o,
    output logic                m_axi_awvalid_o,
    input  logic                m_axi_awready_i,
    output logic [127:0]        m_axi_wdata_o,
    output logic [15:0]         m_axi_wstrb_o,
    output logic                m_axi_wlast_o,
    output logic                m_axi_wvalid_o,
    input  logic                m_axi_wready_i,
    input  logic [AxiIdW-1:0]   m_axi_bid_i,
    input  logic [1:0]          m_axi_bresp_i,
    input  logic                m_axi_bvalid_i,
    output logic                m_axi_bready_o,

    // record stream
    output logic                rec_valid_o,
    input  logic                rec_ready_i,
    output logic [RecW-1:0]     rec_data_o,

    // cross-trigger
    output logic                trig_o,
    input  logic                trig_ack_i,
    input  logic                halt_i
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
  cfg_t              cfg;
  run_state_e        run_state;
  logic              cmd_arm;
  logic              cmd_disarm;
  logic              cmd_clear;
  logic              cmd_preload;
  logic              cmd_err;
  logic [VecW-1:0]   pre_from_vec;
  logic [VecW-1:0]   pre_to_vec;
  preload_t          preload;
  logic              pre_busy;
  logic              pre_done_ctrl;
  pre_status_e       pre_status_ctrl;
  logic              pre_done_trans;
  pre_status_e       pre_status_trans;
  logic              arm;
  logic              armed;
  logic              clear;
  logic              inject_valid;
  slot_kind_e        inject_kind;
  logic [VecW-1:0]   inject_vec;
  logic              halted_pulse;
  logic              disarmed_pulse;
  logic              units_idle;
  logic              tbl_busy;
  logic [TsW-1:0]    timestamp;

  // PIPELINE
  probe_slot_t       probe_slot;
  id_slot_t          id_slot;
  dict_src_t         dict_src;
  trans_src_t        trans_src;
  txn_src_t          txn_src;
  txn_evt_t          txn_evt;
  logic              txn_evt_ready;

  // TABLE READS AND EVENTS
  logic                 state_rd_req;
  logic [IdW-1:0]       state_rd_index;
  logic                 state_rd_ack;
  state_entry_t         state_rd_data;
  logic                 trans_rd_req;
  logic [TransIdxW-1:0] trans_rd_index;
  logic                 trans_rd_ack;
  trans_entry_t         trans_rd_data;
  logic                 dir_rd_req;
  logic [DirIdxW-1:0]   dir_rd_index;
  logic                 dir_rd_ack;
  dir_entry_t           dir_rd_data;
  logic                 chunk_rd_req;
  logic [ChunkW-1:0]    chunk_rd_index;
  logic                 chunk_rd_ack;
  chunk_entry_t         chunk_rd_data;
  logic                 evt_pop;
  logic                 evt_empty;
  logic                 evt_data_valid;
  evt_rec_t             evt_data;

  // STATUS
  probe_stat_t       probe_stat;
  dict_stat_t        dict_stat;
  trans_stat_t       trans_stat;
  trig_stat_t        trig_stat;
  match_stat_t       match_stat;
  trace_stat_t       trace_stat;
  trace_cfg_t        trace_cfg;
  logic              trace_err_clr;
  logic              sweep_start;
  tbl_sel_e          sweep_sel;
  logic              sweep_cancel;
  logic              probe_idle;
  logic              dict_idle;
  logic              trans_idle;
  logic              trig_idle;
  logic              txn_idle;

  // READ PORTS, SWEEP AND EVENT READERS
  logic                 unit_state_req;
  logic [IdW-1:0]       unit_state_index;
  logic                 unit_state_ack;
  logic                 unit_trans_req;
  logic [TransIdxW-1:0] unit_trans_index;
  logic                 unit_trans_ack;
  logic                 unit_dir_req;
  logic [DirIdxW-1:0]   unit_dir_index;
  logic                 unit_dir_ack;
  logic                 unit_chunk_req;
  logic [ChunkW-1:0]    unit_chunk_index;
  logic                 unit_chunk_ack;
  logic                 swp_valid;
  logic                 swp_ready;
  logic [RecW-1:0]      swp_data;
  logic                 sweep_busy;
  logic                 sweep_done;
  logic                 sweep_cancelled;
  logic [31:0]          sweep_records;

  logic regs_evt_pop;
  logic trace_evt_pop;
  logic pop_by_trace_q;
  logic regs_evt_data_valid;

  gz_regs u_regs (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .psel_i           (psel_i),
      .penable_i        (penable_i),
      .pwrite_i         (pwrite_i),
      .paddr_i          (paddr_i),
      .pwdata_i         (pwdata_i),
      .pstrb_i          (pstrb_i),
      .pprot_i          (pprot_i),
      .pready_o         (pready_o),
      .prdata_o         (prdata_o),
      .pslverr_o        (pslverr_o),
      .irq_o            (irq_o),
      .cfg_o            (cfg),
      .cmd_arm_o        (cmd_arm),
      .cmd_disarm_o     (cmd_disarm),
      .cmd_clear_o      (cmd_clear),
      .cmd_preload_o    (cmd_preload),
      .cmd_err_i        (cmd_err),
      .pre_from_vec_o   (pre_from_vec),
      .pre_to_vec_o     (pre_to_vec),
      .preload_o        (preload),
      .pre_busy_i       (pre_busy),
      .pre_done_i       (pre_done_ctrl),
      .pre_status_i     (pre_status_ctrl),
      .state_i          (run_state),
      .halted_pulse_i   (halted_pulse),
      .disarmed_pulse_i (disarmed_pulse),
      .timestamp_i      (timestamp),
      .state_rd_req_o   (state_rd_req),
      .state_rd_index_o (state_rd_index),
      .state_rd_ack_i   (state_rd_ack),
      .state_rd_data_i  (state_rd_data),
      .trans_rd_req_o   (trans_rd_req),
      .trans_rd_index_o (trans_rd_index),
      .trans_rd_ack_i   (trans_rd_ack),
      .trans_rd_data_i  (trans_rd_data),
      .dir_rd_req_o     (dir_rd_req),
      .dir_rd_index_o   (dir_rd_index),
      .dir_rd_ack_i     (dir_rd_ack),
      .dir_rd_data_i    (dir_rd_data),
      .chunk_rd_req_o   (chunk_rd_req),
      .chunk_rd_index_o (chunk_rd_index),
      .chunk_rd_ack_i   (chunk_rd_ack),
      .chunk_rd_data_i  (chunk_rd_data),
      .evt_pop_o        (regs_evt_pop),
      .evt_empty_i      (evt_empty),
      .evt_data_valid_i (regs_evt_data_valid),
      .evt_data_i       (evt_data),
      .trace_cfg_o      (trace_cfg),
      .trace_err_clr_o  (trace_err_clr),
      .sweep_start_o    (sweep_start),
      .sweep_sel_o      (sweep_sel),
      .sweep_cancel_o   (sweep_cancel),
      .probe_stat_i     (probe_stat),
      .dict_stat_i      (dict_stat),
      .trans_stat_i     (trans_stat),
      .trig_stat_i      (trig_stat),
      .match_stat_i     (match_stat),
      .trace_stat_i     (trace_stat)
  );

  assign units_idle = probe_idle && dict_idle && trans_idle && trig_idle && txn_idle;
  assign tbl_busy = state_rd_req || trans_rd_req || dir_rd_req || chunk_rd_req;

  gz_ctrl u_ctrl (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .cmd_arm_i       (cmd_arm),
      .cmd_disarm_i    (cmd_disarm),
      .cmd_clear_i     (cmd_clear),
      .cmd_preload_i   (cmd_preload),
      .halt_i          (halt_i),
      .pre_from_vec_i  (pre_from_vec),
      .pre_to_vec_i    (pre_to_vec),
      .units_idle_i    (units_idle),
      .tbl_busy_i      (tbl_busy),
      .sweep_busy_i    (sweep_busy),
      .pre_done_i      (pre_done_trans),
      .pre_status_i    (pre_status_trans),
      .state_o         (run_state),
      .arm_o           (arm),
      .armed_o         (armed),
      .clear_o         (clear),
      .cmd_err_o       (cmd_err),
      .inject_valid_o  (inject_valid),
      .inject_kind_o   (inject_kind),
      .inject_vec_o    (inject_vec),
      .pre_busy_o      (pre_busy),
      .pre_done_o      (pre_done_ctrl),
      .pre_status_o    (pre_status_ctrl),
      .halted_pulse_o  (halted_pulse),
      .disarmed_pulse_o(disarmed_pulse)
  );

  // SAMPLE PATH
  gz_probe u_probe (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .dbg_data_i    (dbg_data_i),
      .dbg_valid_i   (dbg_valid_i),
      .cfg_i         (cfg),
      .arm_i         (arm),
      .armed_i       (armed),
      .clear_i       (clear),
      .inject_valid_i(inject_valid),
      .inject_kind_i (inject_kind),
      .inject_vec_i  (inject_vec),
      .slot_o        (probe_slot),
      .timestamp_o   (timestamp),
      .idle_o        (probe_idle),
      .stat_o        (probe_stat)
  );

  gz_dict u_dict (
      .clk_i     (clk_i),
      .rst_ni    (rst_n),
      .slot_i    (probe_slot),
      .clear_i   (clear),
      .slot_o    (id_slot),
      .src_o     (dict_src),
      .rd_req_i  (unit_state_req),
      .rd_index_i(unit_state_index),
      .rd_ack_o  (unit_state_ack),
      .rd_data_o (state_rd_data),
      .idle_o    (dict_idle),
      .stat_o    (dict_stat)
  );

  gz_trans u_trans (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .slot_i      (id_slot),
      .clear_i     (clear),
      .preload_i   (preload),
      .pre_done_o  (pre_done_trans),
      .pre_status_o(pre_status_trans),
      .src_o       (trans_src),
      .rd_req_i    (unit_trans_req),
      .rd_index_i  (unit_trans_index),
      .rd_ack_o    (unit_trans_ack),
      .rd_data_o   (trans_rd_data),
      .idle_o      (trans_idle),
      .stat_o      (trans_stat)
  );

  // TRANSACTION HALF
  gz_txn #(
      .SigBits(SigBits)
  ) u_txn (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .cfg_i           (cfg),
      .arm_i           (arm),
      .clear_i         (clear),
      .slot_i          (id_slot),
      .src_o           (txn_src),
      .evt_o           (txn_evt),
      .evt_ready_i     (txn_evt_ready),
      .dir_rd_req_i    (unit_dir_req),
      .dir_rd_index_i  (unit_dir_index),
      .dir_rd_ack_o    (unit_dir_ack),
      .dir_rd_data_o   (dir_rd_data),
      .chunk_rd_req_i  (unit_chunk_req),
      .chunk_rd_index_i(unit_chunk_index),
      .chunk_rd_ack_o  (unit_chunk_ack),
      .chunk_rd_data_o (chunk_rd_data),
      .idle_o          (txn_idle),
      .stat_o          (match_stat)
  );

  // TRIGGER AND EVENTS
  gz_trig u_trig (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .cfg_i           (cfg),
      .arm_i           (arm),
      .clear_i         (clear),
      .timestamp_i     (timestamp),
      .dict_src_i      (dict_src),
      .trans_src_i     (trans_src),
      .txn_src_i       (txn_src),
      .txn_evt_i       (txn_evt),
      .txn_evt_ready_o (txn_evt_ready),
      .trig_o          (trig_o),
      .trig_ack_i      (trig_ack_i),
      .evt_pop_i       (evt_pop),
      .evt_empty_o     (evt_empty),
      .evt_data_valid_o(evt_data_valid),
      .evt_data_o      (evt_data),
      .idle_o          (trig_idle),
      .stat_o          (trig_stat)
  );

  // SWEEP AND READ PORTS
  gz_sweep u_sweep (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .start_i           (sweep_start),
      .sel_i             (sweep_sel),
      .cancel_i          (sweep_cancel),
      .regs_state_req_i  (state_rd_req),
      .regs_state_index_i(state_rd_index),
      .regs_state_ack_o  (state_rd_ack),
      .regs_trans_req_i  (trans_rd_req),
      .regs_trans_index_i(trans_rd_index),
      .regs_trans_ack_o  (trans_rd_ack),
      .regs_dir_req_i    (dir_rd_req),
      .regs_dir_index_i  (dir_rd_index),
      .regs_dir_ack_o    (dir_rd_ack),
      .regs_chunk_req_i  (chunk_rd_req),
      .regs_chunk_index_i(chunk_rd_index),
      .regs_chunk_ack_o  (chunk_rd_ack),
      .state_req_o       (unit_state_req),
      .state_index_o     (unit_state_index),
      .state_ack_i       (unit_state_ack),
      .state_data_i      (state_rd_data),
      .trans_req_o       (unit_trans_req),
      .trans_index_o     (unit_trans_index),
      .trans_ack_i       (unit_trans_ack),
      .trans_data_i      (trans_rd_data),
      .dir_req_o         (unit_dir_req),
      .dir_index_o       (unit_dir_index),
      .dir_ack_i         (unit_dir_ack),
      .dir_data_i        (dir_rd_data),
      .chunk_req_o       (unit_chunk_req),
      .chunk_index_o     (unit_chunk_index),
      .chunk_ack_i       (unit_chunk_ack),
      .chunk_data_i      (chunk_rd_data),
      .rec_valid_o       (swp_valid),
      .rec_ready_i       (swp_ready),
      .rec_o             (swp_data),
      .busy_o            (sweep_busy),
      .done_pulse_o      (sweep_done),
      .cancelled_o       (sweep_cancelled),
      .records_o         (sweep_records)
  );

  // EVENT FIFO READERS
  // The register file pops only while the trace writer is disabled; the pop owner steers the data.
  assign evt_pop = regs_evt_pop || trace_evt_pop;
  assign regs_evt_data_valid = evt_data_valid && !pop_by_trace_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      pop_by_trace_q <= 1'b0;
    end else if (evt_pop) begin
      pop_by_trace_q <= trace_evt_pop;
    end
  end

  // TRACE WRITER
  logic trace_idle;
  logic trace_error;
  logic [1:0] trace_resp;
  logic trace_full;
  logic trace_err_pulse;
  logic trace_wmark_pulse;
  logic [31:0] trace_wrptr;
  logic [31:0] trace_lost;
  logic [RecW-1:0] trace_axi_wdata;

  gz_trace #(
      .AxiAddrW(AxiAddrW),
      .AxiIdW  (AxiIdW)
  ) u_trace (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .cfg_i           (trace_cfg),
      .err_clr_i       (trace_err_clr),
      .evt_pop_o       (trace_evt_pop),
      .evt_empty_i     (evt_empty),
      .evt_data_valid_i(evt_data_valid),
      .evt_data_i      (evt_data),
      .swp_valid_i     (swp_valid),
      .swp_ready_o     (swp_ready),
      .swp_data_i      (swp_data),
      .rec_valid_o     (rec_valid_o),
      .rec_ready_i     (rec_ready_i),
      .rec_data_o      (rec_data_o),
      .awid_o          (m_axi_awid_o),
      .awaddr_o        (m_axi_awaddr_o),
      .awlen_o         (m_axi_awlen_o),
      .awvalid_o       (m_axi_awvalid_o),
      .awready_i       (m_axi_awready_i),
      .wdata_o         (trace_axi_wdata),
      .wlast_o         (m_axi_wlast_o),
      .wvalid_o        (m_axi_wvalid_o),
      .wready_i        (m_axi_wready_i),
      .bid_i           (m_axi_bid_i),
      .bresp_i         (m_axi_bresp_i),
      .bvalid_i        (m_axi_bvalid_i),
      .bready_o        (m_axi_bready_o),
      .idle_o          (trace_idle),
      .error_o         (trace_error),
      .resp_o          (trace_resp),
      .full_o          (trace_full),
      .err_pulse_o     (trace_err_pulse),
      .wmark_pulse_o   (trace_wmark_pulse),
      .wrptr_o         (trace_wrptr),
      .lost_o          (trace_lost)
  );

  assign m_axi_wdata_o   = trace_axi_wdata;
  assign m_axi_wstrb_o   = '1;
  assign m_axi_awsize_o  = 3'd4;
  assign m_axi_awburst_o = 2'b01;
  assign m_axi_awlock_o  = 1'b0;
  assign m_axi_awcache_o = 4'b0011;
  assign m_axi_awprot_o  = '0;
  assign m_axi_awqos_o   = '0;

  always_comb begin
    trace_stat = '0;
    trace_stat.idle = trace_idle && !sweep_busy && (evt_empty || !trace_cfg.enable);
    trace_stat.error = trace_error;
    trace_stat.resp = trace_resp;
    trace_stat.full = trace_full;
    trace_stat.err_pulse = trace_err_pulse;
    trace_stat.wmark_pulse = trace_wmark_pulse;
    trace_stat.wrptr = trace_wrptr;
    trace_stat.lost = trace_lost;
    trace_stat.sweep_busy = sweep_busy;
    trace_stat.sweep_done_pulse = sweep_done;
    trace_stat.sweep_cancelled = sweep_cancelled;
    trace_stat.sweep_records = sweep_records;
  end

  // ASSERTIONS
  `GZ_ASSERT_KNOWN_IF(a_trig_known, trig_o, 1'b1)
  `GZ_ASSERT_KNOWN_IF(a_pready_known, pready_o, 1'b1)
  `GZ_ASSERT_KNOWN_IF(a_irq_known, irq_o, 1'b1)
  `GZ_ASSERT_KNOWN_IF(a_rec_valid_known, rec_valid_o, 1'b1)
  `GZ_ASSERT_KNOWN_IF(a_rec_known, rec_data_o, rec_valid_o)
  `GZ_ASSERT(a_rec_hold, rec_valid_o && !rec_ready_i |=> rec_valid_o && $stable(rec_data_o))

endmodule
