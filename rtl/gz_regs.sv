// APB4 register file: decode, configuration, commands and interrupt.
module gz_regs
  import gz_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // APB4 completer
    input  logic             psel_i,
    input  logic             penable_i,
    input  logic             pwrite_i,
    input  logic [AddrW-1:0] paddr_i,
    input  logic [     31:0] pwdata_i,
    input  logic [      3:0] pstrb_i,
    input  logic [      2:0] pprot_i,
    output logic             pready_o,
    output logic [     31:0] prdata_o,
    output logic             pslverr_o,
    output logic             irq_o,

    // configuration and commands
    output cfg_t                   cfg_o,
    output logic                   cmd_arm_o,
    output logic                   cmd_disarm_o,
    output logic                   cmd_clear_o,
    output logic                   cmd_preload_o,
    input  logic                   cmd_err_i,
    output logic        [VecW-1:0] pre_from_vec_o,
    output logic        [VecW-1:0] pre_to_vec_o,
    output preload_t               preload_o,
    input  logic                   pre_busy_i,
    input  logic                   pre_done_i,
    input  pre_status_e            pre_status_i,

    // run state
    input run_state_e           state_i,
    input logic                 halted_pulse_i,
    input logic                 disarmed_pulse_i,
    input logic       [TsW-1:0] timestamp_i,

    // indirect table reads
    output logic                         state_rd_req_o,
    output logic         [      IdW-1:0] state_rd_index_o,
    input  logic                         state_rd_ack_i,
    input  state_entry_t                 state_rd_data_i,
    output logic                         trans_rd_req_o,
    output logic         [TransIdxW-1:0] trans_rd_index_o,
    input  logic                         trans_rd_ack_i,
    input  trans_entry_t                 trans_rd_data_i,
    output logic                         dir_rd_req_o,
    output logic         [  DirIdxW-1:0] dir_rd_index_o,
    input  logic                         dir_rd_ack_i,
    input  dir_entry_t                   dir_rd_data_i,
    output logic                         chunk_rd_req_o,
    output logic         [   ChunkW-1:0] chunk_rd_index_o,
    input  logic                         chunk_rd_ack_i,
    input  chunk_entry_t                 chunk_rd_data_i,

    // event FIFO pop
    output logic     evt_pop_o,
    input  logic     evt_empty_i,
    input  logic     evt_data_valid_i,
    input  evt_rec_t evt_data_i,

    // trace writer and sweep
    output trace_cfg_t trace_cfg_o,
    output logic       trace_err_clr_o,
    output logic       sweep_start_o,
    output tbl_sel_e   sweep_sel_o,
    output logic       sweep_cancel_o,

    // unit status
    input probe_stat_t probe_stat_i,
    input dict_stat_t  dict_stat_i,
    input trans_stat_t trans_stat_i,
    input trig_stat_t  trig_stat_i,
    input match_stat_t match_stat_i,
    input trace_stat_t trace_stat_i
);

  `include "gz_assert.svh"

  localparam int unsigned WordW = 32;
  localparam int unsigned TblIndexW = 13;

  typedef logic [WordW-1:0] word_t;

  // legal configuration values
  localparam int unsigned ThresholdMin = 2;
  localparam int unsigned DepthMin = 2;
  localparam int unsigned DepthMax = 8;
  localparam int unsigned TraceSizeMin = 256;

  function automatic word_t strobe_merge(word_t old_value, word_t new_value, word_t mask);
    return (old_value & ~mask) | (new_value & mask);
  endfunction

  // APB DECODE
  logic      [AddrW-1:2] addr_q;
  reg_addr_t             addr;
  logic                  access;
  logic                  wr_access;
  logic                  rd_access;
  word_t                 strb_mask;
  word_t                 wr_data;

  // APB holds the address from the setup phase to the end of the transfer, so
  // it is registered in the setup phase and the access phase decodes from a
  // flop. The flop has no reset, because a transfer whose setup phase fell in
  // reset must still complete with its own address after reset.
  always_ff @(posedge clk_i) begin
    if (psel_i) begin
      addr_q <= paddr_i[AddrW-1:2];
    end
  end

  assign addr = {addr_q, 2'b00};
  assign access = psel_i && penable_i;
  assign wr_access = access && pwrite_i;
  assign rd_access = access && !pwrite_i;

  always_comb begin
    for (int b = 0; b < WordW / 8; b++) begin
      strb_mask[8*b+:8] = {8{pstrb_i[b]}};
    end
  end

  assign wr_data  = pwdata_i & strb_mask;

  // The synchronized reset is itself a flop that clears in reset and sets
  // afterwards, so it drives pready directly and a transfer in the first
  // cycle after reset completes.
  assign pready_o = rst_ni;

  // SHADOW CONFIGURATION
  logic     [  VecBytes-1:0][LaneW-1:0] lane_sel_q;
  logic     [      VecW-1:0]            vec_mask_q;
  logic     [      VecW-1:0]            idle_value_q;
  logic     [      VecW-1:0]            idle_care_q;
  logic                                 user_idle_en_q;
  logic                                 learn_en_q;
  logic     [           9:0]            idle_threshold_q;
  logic     [           3:0]            max_depth_q;
  logic     [NumTrigSrc-1:0]            trig_en_q;
  logic     [    NumSrc-1:0]            evt_en_q;

  // TABLE ACCESS AND PRELOAD
  tbl_sel_e                             tbl_table_q;
  logic     [ TblIndexW-1:0]            tbl_index_q;
  logic     [      VecW-1:0]            pre_from_q;
  logic     [      VecW-1:0]            pre_to_q;
  logic                                 pre_forbidden_q;
  logic                                 pre_required_q;
  logic     [    CountW-1:0]            pre_count_q;

  // INTERRUPT AND ERROR
  logic     [    NumIrq-1:0]            irq_status_q;
  logic     [    NumIrq-1:0]            irq_enable_q;
  logic                                 cmd_refused_q;
  logic                                 pop_empty_q;

  // TRACE AND SWEEP
  logic                                 trace_en_q;
  logic                                 trace_dest_q;  // as written
  logic                                 trace_stream_q;  // taken at the enable
  logic     [          47:4]            trace_base_q;
  word_t                                trace_size_q;
  word_t                                trace_rdptr_q;
  word_t                                trace_wmark_q;
  tbl_sel_e                             sweep_table_q;

  // register images as read
  word_t                                lane_sel_lo_word;
  word_t                                lane_sel_hi_word;
  word_t                                idle_cfg_word;
  word_t                                comp_cfg_word;
  word_t                                trace_base_lo_word;
  word_t                                trace_base_hi_word;

  always_comb begin
    lane_sel_lo_word = '0;
    lane_sel_hi_word = '0;
    for (int i = 0; i < VecBytes / 2; i++) begin
      lane_sel_lo_word[8*i+:LaneW] = lane_sel_q[i];
      lane_sel_hi_word[8*i+:LaneW] = lane_sel_q[i+VecBytes/2];
    end
  end

  assign idle_cfg_word = {14'd0, learn_en_q, user_idle_en_q, 6'd0, idle_threshold_q};
  assign comp_cfg_word = {28'd0, max_depth_q};
  assign trace_base_lo_word = {trace_base_q[31:4], 4'd0};
  assign trace_base_hi_word = {16'd0, trace_base_q[47:32]};

  // values after a write with strobes
  word_t       lane_sel_lo_new;
  word_t       lane_sel_hi_new;
  logic  [9:0] threshold_new;
  logic        user_idle_en_new;
  logic        learn_en_new;
  logic  [3:0] max_depth_new;
  word_t       trace_size_new;

  assign lane_sel_lo_new = strobe_merge(lane_sel_lo_word, pwdata_i, strb_mask);
  assign lane_sel_hi_new = strobe_merge(lane_sel_hi_word, pwdata_i, strb_mask);
  assign threshold_new = 10'(strobe_merge(idle_cfg_word, pwdata_i, strb_mask));
  assign user_idle_en_new = pstrb_i[2] ? pwdata_i[16] : user_idle_en_q;
  assign learn_en_new = pstrb_i[2] ? pwdata_i[17] : learn_en_q;
  assign max_depth_new = 4'(strobe_merge(comp_cfg_word, pwdata_i, strb_mask));
  assign trace_size_new = strobe_merge(trace_size_q, pwdata_i, strb_mask);

  tbl_sel_e sweep_table_new;
  assign sweep_table_new = tbl_sel_e'(pstrb_i[0] ? pwdata_i[1:0] : sweep_table_q);

  // COMMAND AND TABLE STATE
  logic             tbl_busy;
  word_t            tbl_status_word;
  word_t [     7:0] tbl_data;
  logic             evt_valid;
  logic  [RecW-1:0] evt_data;
  logic             sweep_done;

  // READ MUX AND ACCESS CHECK
  word_t            rd_word;
  word_t            cfg_word;
  word_t            stat_word;
  logic             stat_hit;
  logic             mapped;
  logic             writable;
  logic             illegal;
  logic             trace_locked;

  assign trace_locked = trace_en_q || !trace_stat_i.idle;

  always_comb begin
    cfg_word = '0;
    mapped   = 1'b1;
    writable = 1'b0;
    illegal  = 1'b0;

    case (addr)
      RegId: cfg_word = BlockId;
      RegVersion: cfg_word = BlockVersion;
      RegCmd: writable = 1'b1;
      RegIrqStatus: begin
        cfg_word = WordW'(irq_status_q);
        writable = 1'b1;
      end
      RegIrqEnable: begin
        cfg_word = WordW'(irq_enable_q);
        writable = 1'b1;
      end
      RegError: begin
        cfg_word = {30'd0, pop_empty_q, cmd_refused_q};
        writable = 1'b1;
      end

      RegLaneSelLo: begin
        cfg_word = lane_sel_lo_word;
        writable = 1'b1;
      end
      RegLaneSelHi: begin
        cfg_word = lane_sel_hi_word;
        writable = 1'b1;
      end
      RegVecMaskLo: begin
        cfg_word = vec_mask_q[31:0];
        writable = 1'b1;
      end
      RegVecMaskHi: begin
        cfg_word = vec_mask_q[63:32];
        writable = 1'b1;
      end
      RegIdleValueLo: begin
        cfg_word = idle_value_q[31:0];
        writable = 1'b1;
      end
      RegIdleValueHi: begin
        cfg_word = idle_value_q[63:32];
        writable = 1'b1;
      end
      RegIdleCareLo: begin
        cfg_word = idle_care_q[31:0];
        writable = 1'b1;
      end
      RegIdleCareHi: begin
        cfg_word = idle_care_q[63:32];
        writable = 1'b1;
      end
      RegIdleCfg: begin
        cfg_word = idle_cfg_word;
        writable = 1'b1;
        illegal  = threshold_new < 10'(ThresholdMin);
      end
      RegCompCfg: begin
        cfg_word = comp_cfg_word;
        writable = 1'b1;
        illegal  = max_depth_new < 4'(DepthMin) || max_depth_new > 4'(DepthMax);
      end
      RegTrigEnable: begin
        cfg_word = WordW'(trig_en_q);
        writable = 1'b1;
      end
      RegEvtEnable: begin
        cfg_word = WordW'(evt_en_q);
        writable = 1'b1;
      end

      RegTblCtrl: begin
        cfg_word = WordW'(tbl_table_q);
        writable = 1'b1;
      end
      RegTblIndex: begin
        cfg_word = WordW'(tbl_index_q);
        writable = 1'b1;
      end
      RegPreFromLo: begin
        cfg_word = pre_from_q[31:0];
        writable = 1'b1;
      end
      RegPreFromHi: begin
        cfg_word = pre_from_q[63:32];
        writable = 1'b1;
      end
      RegPreToLo: begin
        cfg_word = pre_to_q[31:0];
        writable = 1'b1;
      end
      RegPreToHi: begin
        cfg_word = pre_to_q[63:32];
        writable = 1'b1;
      end
      RegPreFlags: begin
        cfg_word = {30'd0, pre_required_q, pre_forbidden_q};
        writable = 1'b1;
      end
      RegPreCountLo: begin
        cfg_word = pre_count_q[31:0];
        writable = 1'b1;
      end
      RegPreCountHi: begin
        cfg_word = {16'd0, pre_count_q[47:32]};
        writable = 1'b1;
      end

      RegTraceCtrl: begin
        cfg_word = {30'd0, trace_dest_q, trace_en_q};
        writable = 1'b1;
      end
      RegTraceBaseLo: begin
        cfg_word = trace_base_lo_word;
        writable = 1'b1;
        illegal  = trace_locked;
      end
      RegTraceBaseHi: begin
        cfg_word = trace_base_hi_word;
        writable = 1'b1;
        illegal  = trace_locked;
      end
      RegTraceSize: begin
        cfg_word = trace_size_q;
        writable = 1'b1;
        illegal = trace_locked || trace_size_new[3:0] != 4'd0 ||
            trace_size_new < WordW'(TraceSizeMin);
      end
      RegTraceRdPtr: begin
        cfg_word = trace_rdptr_q;
        writable = 1'b1;
      end
      RegTraceWmark: begin
        cfg_word = trace_wmark_q;
        writable = 1'b1;
      end
      RegSweepCtrl: begin
        cfg_word = WordW'(sweep_table_q);
        writable = 1'b1;
        illegal  = sweep_table_new == TBL_CHUNK;
      end

      default: mapped = stat_hit;
    endcase
  end

  // APB RESPONSE
  logic wr_err;
  logic wr_ok;
  logic irq_status_write;
  logic error_write;

  assign rd_word = cfg_word | stat_word;
  assign wr_err = !mapped || !writable || illegal;
  assign wr_ok = wr_access && !wr_err;
  assign pslverr_o = pready_o && access && (pwrite_i ? wr_err : !mapped);
  assign prdata_o = rd_access ? rd_word : '0;
  assign irq_status_write = wr_ok && addr == RegIrqStatus;
  assign error_write = wr_ok && addr == RegError;

  // COMMANDS
  logic cmd_write;
  logic tbl_read;
  logic cmd_refused;
  logic pop_empty;
  logic preload_start;

  assign cmd_write = wr_access && addr == RegCmd;

  gz_regs_cmd u_cmd (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cmd_write_i       (cmd_write),
      .cmd_data_i        (wr_data),
      .cmd_err_i         (cmd_err_i),
      .state_i           (state_i),
      .trace_en_i        (trace_en_q),
      .tbl_busy_i        (tbl_busy),
      .evt_empty_i       (evt_empty_i),
      .sweep_busy_i      (trace_stat_i.sweep_busy),
      .trace_error_i     (trace_stat_i.error),
      .sweep_table_i     (sweep_table_q),
      .cmd_arm_o         (cmd_arm_o),
      .cmd_disarm_o      (cmd_disarm_o),
      .cmd_clear_o       (cmd_clear_o),
      .cmd_preload_o     (cmd_preload_o),
      .tbl_read_o        (tbl_read),
      .refused_o         (cmd_refused),
      .pop_empty_o       (pop_empty),
      .evt_pop_o         (evt_pop_o),
      .sweep_start_o     (sweep_start_o),
      .sweep_sel_o       (sweep_sel_o),
      .sweep_cancel_o    (sweep_cancel_o),
      .trace_err_clr_o   (trace_err_clr_o),
      .evt_data_valid_i  (evt_data_valid_i),
      .evt_data_i        (evt_data_i),
      .evt_valid_o       (evt_valid),
      .evt_data_o        (evt_data),
      .sweep_done_pulse_i(trace_stat_i.sweep_done_pulse),
      .sweep_done_o      (sweep_done)
  );

  // TABLE ACCESS
  logic tbl_done_pulse;

  assign preload_start = cmd_preload_o && !cmd_err_i;

  gz_regs_tbl u_tbl (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .table_i         (tbl_table_q),
      .index_i         (tbl_index_q),
      .read_i          (tbl_read),
      .preload_start_i (preload_start),
      .pre_busy_i      (pre_busy_i),
      .pre_done_i      (pre_done_i),
      .pre_status_i    (pre_status_i),
      .busy_o          (tbl_busy),
      .done_pulse_o    (tbl_done_pulse),
      .status_o        (tbl_status_word),
      .data_o          (tbl_data),
      .state_rd_req_o  (state_rd_req_o),
      .state_rd_index_o(state_rd_index_o),
      .state_rd_ack_i  (state_rd_ack_i),
      .state_rd_data_i (state_rd_data_i),
      .trans_rd_req_o  (trans_rd_req_o),
      .trans_rd_index_o(trans_rd_index_o),
      .trans_rd_ack_i  (trans_rd_ack_i),
      .trans_rd_data_i (trans_rd_data_i),
      .dir_rd_req_o    (dir_rd_req_o),
      .dir_rd_index_o  (dir_rd_index_o),
      .dir_rd_ack_i    (dir_rd_ack_i),
      .dir_rd_data_i   (dir_rd_data_i),
      .chunk_rd_req_o  (chunk_rd_req_o),
      .chunk_rd_index_o(chunk_rd_index_o),
      .chunk_rd_ack_i  (chunk_rd_ack_i),
      .chunk_rd_data_i (chunk_rd_data_i)
  );

  // STATUS AND COUNTERS
  gz_regs_stat u_stat (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .addr_i      (addr),
      .read_i      (rd_access),
      .hit_o       (stat_hit),
      .word_o      (stat_word),
      .state_i     (state_i),
      .timestamp_i (timestamp_i),
      .tbl_busy_i  (tbl_busy),
      .tbl_status_i(tbl_status_word),
      .tbl_data_i  (tbl_data),
      .evt_valid_i (evt_valid),
      .evt_data_i  (evt_data),
      .sweep_done_i(sweep_done),
      .probe_stat_i(probe_stat_i),
      .dict_stat_i (dict_stat_i),
      .trans_stat_i(trans_stat_i),
      .trig_stat_i (trig_stat_i),
      .match_stat_i(match_stat_i),
      .trace_stat_i(trace_stat_i)
  );

  // INTERRUPT
  logic [NumIrq-1:0] irq_set;
  logic [NumIrq-1:0] irq_clear;

  always_comb begin
    irq_set = '0;
    irq_set[NumSrc-1:0] = trig_stat_i.src_pulse;
    irq_set[IrqDictFull] = dict_stat_i.fail_pulse;
    irq_set[IrqTransFull] = trans_stat_i.fail_pulse;
    irq_set[IrqDirFull] = match_stat_i.fail_pulse;
    irq_set[IrqCmdErr] = cmd_refused;
    irq_set[IrqTblDone] = tbl_done_pulse;
    irq_set[IrqHalted] = halted_pulse_i;
    irq_set[IrqDisarmed] = disarmed_pulse_i;
    irq_set[IrqEvtDrop] = trig_stat_i.drop_pulse;
    irq_set[IrqTrigMerged] = trig_stat_i.merge_pulse;
    irq_set[IrqTxnDrop] = match_stat_i.drop_pulse;
    irq_set[IrqTraceErr] = trace_stat_i.err_pulse;
    irq_set[IrqTraceWmark] = trace_stat_i.wmark_pulse;
    irq_set[IrqSweepDone] = trace_stat_i.sweep_done_pulse;
  end

  assign irq_clear = irq_status_write ? wr_data[NumIrq-1:0] : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q  <= '0;
      cmd_refused_q <= 1'b0;
      pop_empty_q   <= 1'b0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
      if (cmd_refused) begin
        cmd_refused_q <= 1'b1;
      end else if (error_write && wr_data[0]) begin
        cmd_refused_q <= 1'b0;
      end
      if (pop_empty) begin
        pop_empty_q <= 1'b1;
      end else if (error_write && wr_data[1]) begin
        pop_empty_q <= 1'b0;
      end
    end
  end

  assign irq_o = |(irq_status_q & irq_enable_q);

  // REGISTER WRITES
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < VecBytes; i++) begin
        lane_sel_q[i] <= LaneW'(i);
      end
      vec_mask_q <= '1;
      idle_value_q <= '0;
      idle_care_q <= '0;
      user_idle_en_q <= 1'b0;
      learn_en_q <= 1'b1;
      idle_threshold_q <= 10'd16;
      max_depth_q <= 4'd8;
      trig_en_q <= '1;
      evt_en_q <= '1;
      irq_enable_q <= '0;
      tbl_table_q <= TBL_STATE;
      tbl_index_q <= '0;
      pre_from_q <= '0;
      pre_to_q <= '0;
      pre_forbidden_q <= 1'b0;
      pre_required_q <= 1'b0;
      pre_count_q <= '0;
      trace_en_q <= 1'b0;
      trace_dest_q <= 1'b0;
      trace_stream_q <= 1'b0;
      trace_base_q <= '0;
      trace_size_q <= 32'h0000_1000;
      trace_rdptr_q <= '0;
      trace_wmark_q <= 32'h0000_0800;
      sweep_table_q <= TBL_STATE;
    end else if (wr_ok) begin
      case (addr)
        RegIrqEnable:
        irq_enable_q <= NumIrq'(strobe_merge(WordW'(irq_enable_q), pwdata_i, strb_mask));
        RegLaneSelLo: begin
          for (int i = 0; i < VecBytes / 2; i++) begin
            lane_sel_q[i] <= lane_sel_lo_new[8*i+:LaneW];
          end
        end
        RegLaneSelHi: begin
          for (int i = 0; i < VecBytes / 2; i++) begin
            lane_sel_q[i+VecBytes/2] <= lane_sel_hi_new[8*i+:LaneW];
          end
        end
        RegVecMaskLo: vec_mask_q[31:0] <= strobe_merge(vec_mask_q[31:0], pwdata_i, strb_mask);
        RegVecMaskHi: vec_mask_q[63:32] <= strobe_merge(vec_mask_q[63:32], pwdata_i, strb_mask);
        RegIdleValueLo: idle_value_q[31:0] <= strobe_merge(idle_value_q[31:0], pwdata_i, strb_mask);
        RegIdleValueHi:
        idle_value_q[63:32] <= strobe_merge(idle_value_q[63:32], pwdata_i, strb_mask);
        RegIdleCareLo: idle_care_q[31:0] <= strobe_merge(idle_care_q[31:0], pwdata_i, strb_mask);
        RegIdleCareHi: idle_care_q[63:32] <= strobe_merge(idle_care_q[63:32], pwdata_i, strb_mask);
        RegIdleCfg: begin
          idle_threshold_q <= threshold_new;
          user_idle_en_q <= user_idle_en_new;
          learn_en_q <= learn_en_new;
        end
        RegCompCfg: max_depth_q <= max_depth_new;
        RegTrigEnable:
        trig_en_q <= NumTrigSrc'(strobe_merge(WordW'(trig_en_q), pwdata_i, strb_mask));
        RegEvtEnable: evt_en_q <= NumSrc'(strobe_merge(WordW'(evt_en_q), pwdata_i, strb_mask));

        RegTblCtrl: tbl_table_q <= tbl_sel_e'(pstrb_i[0] ? pwdata_i[1:0] : tbl_table_q);
        RegTblIndex:
        tbl_index_q <= TblIndexW'(strobe_merge(WordW'(tbl_index_q), pwdata_i, strb_mask));
        RegPreFromLo: pre_from_q[31:0] <= strobe_merge(pre_from_q[31:0], pwdata_i, strb_mask);
        RegPreFromHi: pre_from_q[63:32] <= strobe_merge(pre_from_q[63:32], pwdata_i, strb_mask);
        RegPreToLo: pre_to_q[31:0] <= strobe_merge(pre_to_q[31:0], pwdata_i, strb_mask);
        RegPreToHi: pre_to_q[63:32] <= strobe_merge(pre_to_q[63:32], pwdata_i, strb_mask);
        RegPreFlags: begin
          if (pstrb_i[0]) begin
            pre_forbidden_q <= pwdata_i[0];
            pre_required_q  <= pwdata_i[1];
          end
        end
        RegPreCountLo: pre_count_q[31:0] <= strobe_merge(pre_count_q[31:0], pwdata_i, strb_mask);
        RegPreCountHi:
        pre_count_q[47:32] <= 16'(strobe_merge(WordW'(pre_count_q[47:32]), pwdata_i, strb_mask));

        RegTraceCtrl: begin
          if (pstrb_i[0]) begin
            trace_en_q   <= pwdata_i[0];
            trace_dest_q <= pwdata_i[1];
          end
          if (pstrb_i[0] && pwdata_i[0] && !trace_en_q) begin
            trace_stream_q <= pwdata_i[1];
          end
        end
        RegTraceBaseLo:
        trace_base_q[31:4] <= 28'(strobe_merge(trace_base_lo_word, pwdata_i, strb_mask) >> 4);
        RegTraceBaseHi:
        trace_base_q[47:32] <= 16'(strobe_merge(trace_base_hi_word, pwdata_i, strb_mask));
        RegTraceSize: trace_size_q <= trace_size_new;
        RegTraceRdPtr: trace_rdptr_q <= strobe_merge(trace_rdptr_q, pwdata_i, strb_mask);
        RegTraceWmark: trace_wmark_q <= strobe_merge(trace_wmark_q, pwdata_i, strb_mask);
        RegSweepCtrl: sweep_table_q <= sweep_table_new;
        default: ;
      endcase
    end
  end

  // OUTPUTS
  always_comb begin
    cfg_o = '0;
    cfg_o.lane_sel = lane_sel_q;
    cfg_o.vec_mask = vec_mask_q;
    cfg_o.idle_value = idle_value_q;
    cfg_o.idle_care = idle_care_q;
    cfg_o.user_idle_en = user_idle_en_q;
    cfg_o.learn_en = learn_en_q;
    cfg_o.idle_threshold = idle_threshold_q;
    cfg_o.max_depth = max_depth_q;
    cfg_o.trig_en = trig_en_q;
    cfg_o.evt_en = evt_en_q;
  end

  assign pre_from_vec_o = pre_from_q;
  assign pre_to_vec_o = pre_to_q;
  assign preload_o.forbidden = pre_forbidden_q;
  assign preload_o.required = pre_required_q;
  assign preload_o.count = pre_count_q;

  assign trace_cfg_o.enable = trace_en_q;
  assign trace_cfg_o.stream = trace_stream_q;
  assign trace_cfg_o.base = {trace_base_q, 4'd0};
  assign trace_cfg_o.size = trace_size_q;
  assign trace_cfg_o.rdptr = trace_rdptr_q;
  assign trace_cfg_o.wmark = trace_wmark_q;

  // The protection type is ignored.
  logic unused_inputs;
  assign unused_inputs = ^pprot_i;

  // ASSERTIONS
  // APB protocol, with one wait cycle allowed only while pready was low in reset
  `GZ_ASSERT(a_apb_setup_then_access, psel_i && !penable_i |=> psel_i && penable_i)
  `GZ_ASSERT(a_apb_access_after_setup, psel_i && penable_i |-> $past(psel_i) && (!$past(penable_i)
                                       || !$past(pready_o)))
  `GZ_ASSERT(a_apb_access_stable, psel_i && penable_i |-> $stable(paddr_i) && $stable(pwrite_i)
                                  && (!pwrite_i || ($stable(pwdata_i) && $stable(pstrb_i))))
  `GZ_ASSERT_KNOWN_IF(a_apb_ctrl_known, {penable_i, pwrite_i, paddr_i}, psel_i)
  `GZ_ASSERT(a_addr_held, access |-> addr_q == paddr_i[AddrW-1:2])
  `GZ_ASSERT_KNOWN_IF(a_apb_wdata_known, {pwdata_i, pstrb_i}, psel_i && pwrite_i)
  `GZ_ASSERT_KNOWN_IF(a_prdata_known, prdata_o, rd_access)
  `GZ_ASSERT_KNOWN_IF(a_irq_known, irq_o, 1'b1)

  `GZ_ASSERT(a_sweep_table_legal, sweep_table_q != TBL_CHUNK)

  `GZ_COVER(c_slverr, pslverr_o)
  `GZ_COVER(c_irq_set_and_clear, (irq_set & irq_clear) != '0)

endmodule
