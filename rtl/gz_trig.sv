// Trigger and event unit: source alignment, trigger handshake and event FIFO.
module gz_trig
  import gz_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    // Only the two enables are copied here, the other fields serve other units.
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                 cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                 arm_i,
    input  logic                 clear_i,
    input  logic       [TsW-1:0] timestamp_i,
    input  dict_src_t            dict_src_i,        // stage 8
    input  trans_src_t           trans_src_i,       // stage 11
    input  txn_src_t             txn_src_i,         // stage 14
    input  txn_evt_t             txn_evt_i,         // late store or transaction saturation
    output logic                 txn_evt_ready_o,
    output logic                 trig_o,
    input  logic                 trig_ack_i,
    input  logic                 evt_pop_i,         // only while not empty
    output logic                 evt_empty_o,
    output logic                 evt_data_valid_o,
    output evt_rec_t             evt_data_o,
    output logic                 idle_o,
    output trig_stat_t           stat_o
);

  `include "gz_assert.svh"

  localparam int unsigned StgMerge = StgTrig - 1;
  localparam int unsigned DictPad = StgMerge - StgDictSrc;
  localparam int unsigned TransPad = StgMerge - StgTransSrc;
  localparam int unsigned TxnPad = StgMerge - StgTxnSrc;
  localparam int unsigned EvtPtrW = $clog2(EvtDepth);
  localparam int unsigned EvtLevelW = $clog2(EvtDepth + 1);
  localparam logic [EvtLevelW-1:0] EvtFull = EvtLevelW'(EvtDepth);

  // ACTIVE ENABLES
  logic [NumTrigSrc-1:0] trig_en_q;
  logic [    NumSrc-1:0] evt_en_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trig_en_q <= '1;
      evt_en_q  <= '1;
    end else if (arm_i) begin
      trig_en_q <= cfg_i.trig_en;
      evt_en_q  <= cfg_i.evt_en;
    end
  end

  // SOURCE ALIGNMENT
  // The dictionary bundle is padded in a visible shift register because its
  // valid bits mark every sample between stage 8 and the merge stage.
  dict_src_t  [DictPad-1:0] dict_pipe_q;
  dict_src_t                dict_al;
  trans_src_t               trans_al;
  txn_src_t                 txn_al;
  logic       [DictPad-1:0] pipe_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dict_pipe_q <= '0;
    end else begin
      dict_pipe_q[0] <= dict_src_i;
      for (int i = 1; i < DictPad; i++) begin
        dict_pipe_q[i] <= dict_pipe_q[i-1];
      end
    end
  end

  assign dict_al = dict_pipe_q[DictPad-1];

  for (genvar i = 0; i < DictPad; i++) begin : g_pipe_valid
    assign pipe_valid[i] = dict_pipe_q[i].valid;
  end

  gz_delay #(
      .Width ($bits(trans_src_t)),
      .Stages(TransPad)
  ) u_trans_pad (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (trans_src_i),
      .q_o   (trans_al)
  );

  gz_delay #(
      .Width ($bits(txn_src_t)),
      .Stages(TxnPad)
  ) u_txn_pad (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (txn_src_i),
      .q_o   (txn_al)
  );

  // TIMESTAMP LAG
  // The timestamp runs free and steps by one on every edge, so the lag
  // register counts beside it, StgMerge + 1 behind, in place of a 64-bit
  // subtract. In the merge cycle it holds the timestamp of the sample at the
  // merge stage. It counts in two halves as the timestamp does, with the carry
  // into the upper half decided a cycle early, so no 64-bit carry chain lies
  // in one cycle.
  localparam logic [TsW-1:0] TsLag = TsW'(StgMerge + 1);
  localparam logic [TsW-1:0] TsLagReset = '0 - TsLag;
  localparam int unsigned TsHalfW = TsW / 2;

  logic [TsHalfW-1:0] ts_lag_low_q;
  logic [TsHalfW-1:0] ts_lag_high_q;
  logic               ts_lag_carry_q;  // low half wraps at the next edge
  logic [    TsW-1:0] ts_lag;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ts_lag_low_q   <= TsLagReset[TsHalfW-1:0];
      ts_lag_high_q  <= TsLagReset[TsW-1:TsHalfW];
      ts_lag_carry_q <= &TsLagReset[TsHalfW-1:0];
    end else begin
      ts_lag_low_q   <= ts_lag_low_q + 1'b1;
      ts_lag_carry_q <= ts_lag_low_q == {{(TsHalfW - 1) {1'b1}}, 1'b0};
      if (ts_lag_carry_q) begin
        ts_lag_high_q <= ts_lag_high_q + 1'b1;
      end
    end
  end

  assign ts_lag = {ts_lag_high_q, ts_lag_low_q};

  // MERGE
  logic                  sample_valid;
  logic     [NumSrc-1:0] sample_src;  // raised by the sample, before enables
  logic     [NumSrc-1:0] sample_rec_src;
  logic                  fire;
  logic                  rec_req;
  evt_rec_t              sample_rec;

  assign sample_valid = dict_al.valid;

  always_comb begin
    sample_src                = '0;
    sample_src[SRC_NEW_STATE] = dict_al.new_state;
    sample_src[SRC_NEW_TRANS] = trans_al.new_trans;
    sample_src[SRC_FORBIDDEN] = trans_al.forbidden;
    sample_src[SRC_STATE_SAT] = dict_al.state_sat;
    sample_src[SRC_TRANS_SAT] = trans_al.trans_sat;
    sample_src[SRC_NEW_TXN]   = txn_al.valid;
    if (!sample_valid) begin
      sample_src = '0;
    end
  end

  assign sample_rec_src = sample_src & evt_en_q;
  assign fire = |(sample_src[NumTrigSrc-1:0] & trig_en_q);
  assign rec_req = |sample_rec_src;

  always_comb begin
    sample_rec           = '0;
    sample_rec.rtype     = REC_EVENT;
    sample_rec.sources   = sample_rec_src;
    sample_rec.from_id   = trans_al.first ? trans_al.to_id : trans_al.from_id;
    sample_rec.to_id     = trans_al.to_id;
    sample_rec.first     = trans_al.first;
    sample_rec.timestamp = ts_lag;
    if (sample_rec_src[SRC_NEW_TXN]) begin
      sample_rec.dir_index = txn_al.dir_index;
      sample_rec.runaway   = txn_al.runaway;
    end
  end

  // TRIGGER HANDSHAKE
  logic chan_free;
  logic trig_d;
  logic trig_q;
  logic merge;

  assign chan_free = !trig_q && !trig_ack_i;
  assign merge = fire && !chan_free;

  always_comb begin
    if (trig_q) begin
      trig_d = !trig_ack_i;
    end else begin
      trig_d = fire && chan_free;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trig_q <= 1'b0;
    end else begin
      trig_q <= trig_d;
    end
  end

  assign trig_o = trig_q;

  // MATCHER RECORD HOLDING REGISTER
  logic                  hold_valid_q;
  evt_rec_t              hold_rec_q;
  logic                  evt_take;
  logic     [NumSrc-1:0] evt_src;
  logic     [NumSrc-1:0] evt_rec_src;
  logic                  hold_go;

  assign txn_evt_ready_o = !hold_valid_q;
  assign evt_take = txn_evt_i.valid && txn_evt_ready_o;

  always_comb begin
    evt_src               = '0;
    evt_src[SRC_LATE_TXN] = txn_evt_i.late;
    evt_src[SRC_TXN_SAT]  = txn_evt_i.txn_sat;
  end

  assign evt_rec_src = evt_src & evt_en_q;

  // A matcher record waits for any cycle without a sample record.
  assign hold_go = hold_valid_q && !rec_req;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid_q <= 1'b0;
    end else if (clear_i) begin
      hold_valid_q <= 1'b0;
    end else if (evt_take) begin
      hold_valid_q <= |evt_rec_src;
    end else if (hold_go) begin
      hold_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (evt_take) begin
      hold_rec_q           <= '0;
      hold_rec_q.rtype     <= REC_EVENT;
      hold_rec_q.sources   <= evt_rec_src;
      hold_rec_q.dir_index <= txn_evt_i.dir_index;
      hold_rec_q.runaway   <= txn_evt_i.runaway;
      hold_rec_q.timestamp <= timestamp_i;
    end
  end

  // EVENT FIFO
  logic     [  EvtPtrW-1:0] wptr_q;
  logic     [  EvtPtrW-1:0] rptr_q;
  logic     [EvtLevelW-1:0] level_q;
  logic                     evt_full;
  logic                     wr_req;
  logic                     push;
  logic                     drop;
  evt_rec_t                 wr_rec;
  logic     [     RecW-1:0] rd_data;
  logic                     pop_q;

  assign evt_full = (level_q == EvtFull);
  assign evt_empty_o = (level_q == '0);
  assign wr_req = rec_req || hold_go;
  assign wr_rec = rec_req ? sample_rec : hold_rec_q;
  assign push = wr_req && !evt_full;
  assign drop = wr_req && evt_full;

  // A pop never frees room for a push in the same cycle: the full FIFO has
  // wptr_q == rptr_q, and the register file returns unknown data then.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wptr_q  <= '0;
      rptr_q  <= '0;
      level_q <= '0;
    end else if (clear_i) begin
      wptr_q  <= '0;
      rptr_q  <= '0;
      level_q <= '0;
    end else begin
      if (push) begin
        wptr_q <= wptr_q + 1'b1;
      end
      if (evt_pop_i) begin
        rptr_q <= rptr_q + 1'b1;
      end
      level_q <= level_q + EvtLevelW'(push) - EvtLevelW'(evt_pop_i);
    end
  end

  gz_rf_1r1w #(
      .Depth(EvtDepth),
      .Width(RecW)
  ) u_evt_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (evt_pop_i),
      .raddr_i(rptr_q),
      .rdata_o(rd_data),
      .we_i   (push),
      .waddr_i(wptr_q),
      .wdata_i(wr_rec),
      .wmask_i({RecW{1'b1}})
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pop_q <= 1'b0;
    end else begin
      pop_q <= evt_pop_i;
    end
  end

  assign evt_data_valid_o = pop_q;
  assign evt_data_o = evt_rec_t'(rd_data);

  // COUNTERS AND PULSES
  logic [      31:0] merged_q;
  logic [      31:0] drops_q;
  logic              merge_pulse_q;
  logic              drop_pulse_q;
  logic [NumSrc-1:0] src_pulse_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      merged_q <= '0;
      drops_q  <= '0;
    end else if (clear_i) begin
      merged_q <= '0;
      drops_q  <= '0;
    end else begin
      if (merge && !(&merged_q)) begin
        merged_q <= merged_q + 1'b1;
      end
      if (drop && !(&drops_q)) begin
        drops_q <= drops_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      merge_pulse_q <= 1'b0;
      drop_pulse_q  <= 1'b0;
      src_pulse_q   <= '0;
    end else begin
      merge_pulse_q <= merge;
      drop_pulse_q  <= drop;
      src_pulse_q   <= sample_src | (evt_take ? evt_src : '0);
    end
  end

  always_comb begin
    stat_o             = '0;
    stat_o.merged      = merged_q;
    stat_o.drops       = drops_q;
    stat_o.level       = level_q;
    stat_o.drop_pulse  = drop_pulse_q;
    stat_o.merge_pulse = merge_pulse_q;
    stat_o.src_pulse   = src_pulse_q;
  end

  // IDLE
  assign idle_o = !(|pipe_valid) && !dict_src_i.valid && !trans_src_i.valid && !txn_src_i.valid
                  && !hold_valid_q;

  // ASSERTIONS
  `GZ_ASSERT(a_ts_lag, ts_lag == timestamp_i - TsLag)
  `GZ_ASSERT(a_ts_lag_carry, ts_lag_carry_q == (&ts_lag_low_q))
`ifndef SYNTHESIS
  localparam int unsigned TransLag = StgTransSrc - StgDictSrc;
  localparam int unsigned TxnLag = StgTxnSrc - StgDictSrc;
  localparam int unsigned TrigLag = StgTrig - StgDictSrc;

  logic trans_src_raised;
  assign trans_src_raised = trans_src_i.new_trans || trans_src_i.forbidden || trans_src_i.trans_sat;

  // The look-back checks skip the cycles whose history reaches back before a reset.
  logic [4:0] since_reset_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_reset_q <= '0;
    end else if (since_reset_q != '1) begin
      since_reset_q <= since_reset_q + 5'd1;
    end
  end
`endif

  `GZ_ASSERT_INIT(a_stage_order,
                  (StgDictSrc < StgTransSrc) && (StgTransSrc < StgTxnSrc) && (StgTxnSrc < StgTrig))
  `GZ_ASSERT_INIT(a_level_width, $bits(stat_o.level) == EvtLevelW)

  // alignment
  `GZ_ASSERT(a_trans_aligned, trans_al.valid == dict_al.valid)
  `GZ_ASSERT(a_txn_aligned, txn_al.valid |-> dict_al.valid)
  `GZ_ASSERT(a_dict_src_valid, (dict_src_i.new_state || dict_src_i.state_sat) |-> dict_src_i.valid)
  `GZ_ASSERT(a_trans_src_valid, trans_src_raised |-> trans_src_i.valid)
  `GZ_ASSERT(a_trans_follows_dict,
             (since_reset_q > 5'(TransLag)) |-> trans_src_i.valid == $past(dict_src_i.valid, TransLag))
  `GZ_ASSERT(a_txn_follows_dict,
             (since_reset_q > 5'(TxnLag)) && txn_src_i.valid |-> $past(dict_src_i.valid, TxnLag))

  // trigger
  `GZ_ASSERT(a_trig_scheduled, $rose(trig_o) |-> $past(fire && chan_free))
  `GZ_ASSERT(a_trig_at_stage, $rose(trig_o) |-> $past(dict_src_i.valid, TrigLag))
  `GZ_ASSERT(a_trig_holds, trig_o && !trig_ack_i |=> trig_o)
  `GZ_ASSERT(a_trig_falls, trig_o && trig_ack_i |=> !trig_o)
  `GZ_ASSERT(a_trig_free_fires, fire && chan_free |=> $rose(trig_o))
  `GZ_ASSERT_MUTEX(a_fire_or_merge, trig_d && !trig_q, merge)
  `GZ_ASSERT_KNOWN_IF(a_trig_known, trig_o, 1'b1)

  // holding register
  `GZ_ASSERT(a_txn_evt_held, txn_evt_i.valid && !txn_evt_ready_o |=> txn_evt_i.valid)
  `GZ_ASSERT(a_txn_evt_kind, txn_evt_i.valid |-> (txn_evt_i.late || txn_evt_i.txn_sat))
  `GZ_ASSERT_MUTEX(a_sample_first, rec_req, hold_go)

  // event FIFO
  `GZ_ASSERT(a_pop_not_empty, evt_pop_i |-> !evt_empty_o)
  `GZ_ASSERT(a_pop_data_next, evt_pop_i |=> evt_data_valid_o)
  `GZ_ASSERT(a_pop_frees_at_edge,
             evt_pop_i && !push && !clear_i |=> level_q == $past(level_q) - EvtLevelW'(1))
  `GZ_ASSERT(a_level_range, level_q <= EvtFull)
  `GZ_ASSERT(a_ptr_level, (wptr_q - rptr_q) == level_q[EvtPtrW-1:0])
  `GZ_ASSERT(a_no_rw_collision, push && evt_pop_i |-> (wptr_q != rptr_q))
  `GZ_ASSERT(a_no_push_full, push |-> !evt_full)
  `GZ_ASSERT_KNOWN_IF(a_evt_data_known, evt_data_o, evt_data_valid_o)
  `GZ_ASSERT(a_evt_data_type, evt_data_valid_o |-> (evt_data_o.rtype == REC_EVENT))

  // idle
  `GZ_ASSERT(a_idle_empty_pipe, idle_o |-> !sample_valid && !hold_valid_q)

  `GZ_COVER(c_merge, merge)
  `GZ_COVER(c_drop, drop)
  `GZ_COVER(c_hold_waits, hold_valid_q && rec_req)
  `GZ_COVER(c_push_pop, push && evt_pop_i)
  `GZ_COVER(c_pop_full_drop, drop && evt_pop_i)
  `GZ_COVER(c_ack_early, !trig_o && trig_ack_i && fire)

endmodule
