// Register file against its m31 copy, both started in reset: the trace configuration is the
// same but for the stream bit, which may differ only while the writer is disabled.
module miter
  import gz_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // register file
    input logic                     psel_i,
    input logic                     penable_i,
    input logic                     pwrite_i,
    input logic         [AddrW-1:0] paddr_i,
    input logic         [     31:0] pwdata_i,
    input logic         [      3:0] pstrb_i,
    input logic         [      2:0] pprot_i,
    input logic                     cmd_err_i,
    input logic                     pre_busy_i,
    input logic                     pre_done_i,
    input pre_status_e              pre_status_i,
    input run_state_e               state_i,
    input logic                     halted_pulse_i,
    input logic                     disarmed_pulse_i,
    input logic         [  TsW-1:0] timestamp_i,
    input logic                     state_rd_ack_i,
    input state_entry_t             state_rd_data_i,
    input logic                     trans_rd_ack_i,
    input trans_entry_t             trans_rd_data_i,
    input logic                     dir_rd_ack_i,
    input dir_entry_t               dir_rd_data_i,
    input logic                     chunk_rd_ack_i,
    input chunk_entry_t             chunk_rd_data_i,
    input logic                     evt_empty_i,
    input logic                     evt_data_valid_i,
    input evt_rec_t                 evt_data_i,
    input probe_stat_t              probe_stat_i,
    input dict_stat_t               dict_stat_i,
    input trans_stat_t              trans_stat_i,
    input trig_stat_t               trig_stat_i,
    input match_stat_t              match_stat_i,
    input trace_stat_t              trace_stat_i
);

  trace_cfg_t gold_cfg;
  trace_cfg_t gate_cfg;

  // REGISTER FILES
  // Only the trace configuration is compared: the fault is in the reset value of
  // trace_stream_q, whose one reader is trace_cfg_o.stream.
  gz_regs u_gold_regs (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .psel_i          (psel_i),
      .penable_i       (penable_i),
      .pwrite_i        (pwrite_i),
      .paddr_i         (paddr_i),
      .pwdata_i        (pwdata_i),
      .pstrb_i         (pstrb_i),
      .pprot_i         (pprot_i),
      .pready_o        (),
      .prdata_o        (),
      .pslverr_o       (),
      .irq_o           (),
      .cfg_o           (),
      .cmd_arm_o       (),
      .cmd_disarm_o    (),
      .cmd_clear_o     (),
      .cmd_preload_o   (),
      .cmd_err_i       (cmd_err_i),
      .pre_from_vec_o  (),
      .pre_to_vec_o    (),
      .preload_o       (),
      .pre_busy_i      (pre_busy_i),
      .pre_done_i      (pre_done_i),
      .pre_status_i    (pre_status_i),
      .state_i         (state_i),
      .halted_pulse_i  (halted_pulse_i),
      .disarmed_pulse_i(disarmed_pulse_i),
      .timestamp_i     (timestamp_i),
      .state_rd_req_o  (),
      .state_rd_index_o(),
      .state_rd_ack_i  (state_rd_ack_i),
      .state_rd_data_i (state_rd_data_i),
      .trans_rd_req_o  (),
      .trans_rd_index_o(),
      .trans_rd_ack_i  (trans_rd_ack_i),
      .trans_rd_data_i (trans_rd_data_i),
      .dir_rd_req_o    (),
      .dir_rd_index_o  (),
      .dir_rd_ack_i    (dir_rd_ack_i),
      .dir_rd_data_i   (dir_rd_data_i),
      .chunk_rd_req_o  (),
      .chunk_rd_index_o(),
      .chunk_rd_ack_i  (chunk_rd_ack_i),
      .chunk_rd_data_i (chunk_rd_data_i),
      .evt_pop_o       (),
      .evt_empty_i     (evt_empty_i),
      .evt_data_valid_i(evt_data_valid_i),
      .evt_data_i      (evt_data_i),
      .trace_cfg_o     (gold_cfg),
      .trace_err_clr_o (),
      .sweep_start_o   (),
      .sweep_sel_o     (),
      .sweep_cancel_o  (),
      .probe_stat_i    (probe_stat_i),
      .dict_stat_i     (dict_stat_i),
      .trans_stat_i    (trans_stat_i),
      .trig_stat_i     (trig_stat_i),
      .match_stat_i    (match_stat_i),
      .trace_stat_i    (trace_stat_i)
  );

  gz_regs_mutant u_gate_regs (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .psel_i          (psel_i),
      .penable_i       (penable_i),
      .pwrite_i        (pwrite_i),
      .paddr_i         (paddr_i),
      .pwdata_i        (pwdata_i),
      .pstrb_i         (pstrb_i),
      .pprot_i         (pprot_i),
      .pready_o        (),
      .prdata_o        (),
      .pslverr_o       (),
      .irq_o           (),
      .cfg_o           (),
      .cmd_arm_o       (),
      .cmd_disarm_o    (),
      .cmd_clear_o     (),
      .cmd_preload_o   (),
      .cmd_err_i       (cmd_err_i),
      .pre_from_vec_o  (),
      .pre_to_vec_o    (),
      .preload_o       (),
      .pre_busy_i      (pre_busy_i),
      .pre_done_i      (pre_done_i),
      .pre_status_i    (pre_status_i),
      .state_i         (state_i),
      .halted_pulse_i  (halted_pulse_i),
      .disarmed_pulse_i(disarmed_pulse_i),
      .timestamp_i     (timestamp_i),
      .state_rd_req_o  (),
      .state_rd_index_o(),
      .state_rd_ack_i  (state_rd_ack_i),
      .state_rd_data_i (state_rd_data_i),
      .trans_rd_req_o  (),
      .trans_rd_index_o(),
      .trans_rd_ack_i  (trans_rd_ack_i),
      .trans_rd_data_i (trans_rd_data_i),
      .dir_rd_req_o    (),
      .dir_rd_index_o  (),
      .dir_rd_ack_i    (dir_rd_ack_i),
      .dir_rd_data_i   (dir_rd_data_i),
      .chunk_rd_req_o  (),
      .chunk_rd_index_o(),
      .chunk_rd_ack_i  (chunk_rd_ack_i),
      .chunk_rd_data_i (chunk_rd_data_i),
      .evt_pop_o       (),
      .evt_empty_i     (evt_empty_i),
      .evt_data_valid_i(evt_data_valid_i),
      .evt_data_i      (evt_data_i),
      .trace_cfg_o     (gate_cfg),
      .trace_err_clr_o (),
      .sweep_start_o   (),
      .sweep_sel_o     (),
      .sweep_cancel_o  (),
      .probe_stat_i    (probe_stat_i),
      .dict_stat_i     (dict_stat_i),
      .trans_stat_i    (trans_stat_i),
      .trig_stat_i     (trig_stat_i),
      .match_stat_i    (match_stat_i),
      .trace_stat_i    (trace_stat_i)
  );

  // CHECKS
  logic             started_q = 1'b0;
  logic             psel_q = 1'b0;
  logic [AddrW-1:0] paddr_q;

  always @(posedge clk_i) begin
    started_q <= 1'b1;
    psel_q    <= psel_i;
    paddr_q   <= paddr_i;
  end

  // APB: an access phase follows a cycle with psel_i high and keeps its address, so both
  // register files decode it from the same address flop, which has no reset.
  always_comb begin
    if (!started_q) assume (!rst_ni);
    if (psel_i && penable_i) assume (psel_q && paddr_q == paddr_i);
    if (started_q) begin
      assert (gold_cfg.enable == gate_cfg.enable);
      assert (!gold_cfg.enable || gold_cfg.stream == gate_cfg.stream);
      assert (gold_cfg.base == gate_cfg.base);
      assert (gold_cfg.size == gate_cfg.size);
      assert (gold_cfg.rdptr == gate_cfg.rdptr);
      assert (gold_cfg.wmark == gate_cfg.wmark);
    end
  end

endmodule
