// Harness for the trigger handshake and the event pop of gz_trig, with its own fire model.
module fv_trig
  import gz_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input logic [63:0] free_i
);

  `include "gz_assert.svh"

  localparam int unsigned StgMerge = StgTrig - 1;
  localparam int unsigned DictPad = StgMerge - StgDictSrc;
  localparam int unsigned TransPad = StgMerge - StgTransSrc;
  localparam int unsigned TxnPad = StgMerge - StgTxnSrc;
  localparam int unsigned TransLag = StgTransSrc - StgDictSrc;
  localparam int unsigned TxnLag = StgTxnSrc - StgDictSrc;

  cfg_t                    cfg;
  logic                    arm;
  logic                    clear;
  dict_src_t               dict_src;
  trans_src_t              trans_src;
  txn_src_t                txn_src;
  txn_evt_t                txn_evt_q;
  logic                    txn_evt_ready;
  logic                    trig;
  logic                    trig_ack;
  logic                    evt_pop;
  logic                    evt_empty;
  logic                    evt_data_valid;
  trig_stat_t              stat;

  // SOURCES
  // The later bundles follow the dictionary bundle of the same sample by their stage lag.
  logic       [TxnLag-1:0] dict_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dict_valid_q <= '0;
    end else begin
      dict_valid_q <= {dict_valid_q[TxnLag-2:0], dict_src.valid};
    end
  end

  always_comb begin
    dict_src            = '0;
    dict_src.valid      = free_i[0] && rst_ni;
    dict_src.new_state  = dict_src.valid && free_i[1];
    dict_src.state_sat  = dict_src.valid && free_i[2];

    trans_src           = '0;
    trans_src.valid     = dict_valid_q[TransLag-1];
    trans_src.first     = free_i[3];
    trans_src.new_trans = dict_valid_q[TransLag-1] && free_i[4];
    trans_src.forbidden = dict_valid_q[TransLag-1] && free_i[5];
    trans_src.trans_sat = dict_valid_q[TransLag-1] && free_i[6];

    txn_src             = '0;
    txn_src.valid       = dict_valid_q[TxnLag-1] && free_i[7];

    cfg                 = '0;
    cfg.trig_en         = free_i[23:18];
    cfg.evt_en          = free_i[31:24];
  end

  // A matcher record is held until it is taken.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      txn_evt_q <= '0;
    end else if (!txn_evt_q.valid || txn_evt_ready) begin
      txn_evt_q.valid   <= free_i[8];
      txn_evt_q.late    <= free_i[9];
      txn_evt_q.txn_sat <= free_i[10] || !free_i[9];
      txn_evt_q.runaway <= free_i[32];
    end
  end

  // The timestamp counts cycles from reset, as the probe's does.
  logic [TsW-1:0] timestamp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timestamp_q <= '0;
    end else begin
      timestamp_q <= timestamp_q + 1'b1;
    end
  end

  assign trig_ack = free_i[11];
  assign evt_pop = free_i[12] && !evt_empty;
  assign arm = free_i[13] && free_i[14];
  assign clear = &free_i[17:15];

  gz_trig u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_i           (cfg),
      .arm_i           (arm),
      .clear_i         (clear),
      .timestamp_i     (timestamp_q),
      .dict_src_i      (dict_src),
      .trans_src_i     (trans_src),
      .txn_src_i       (txn_src),
      .txn_evt_i       (txn_evt_q),
      .txn_evt_ready_o (txn_evt_ready),
      .trig_o          (trig),
      .trig_ack_i      (trig_ack),
      .evt_pop_i       (evt_pop),
      .evt_empty_o     (evt_empty),
      .evt_data_valid_o(evt_data_valid),
      .evt_data_o      (),
      .idle_o          (),
      .stat_o          (stat)
  );

  // FIRE MODEL
  // Trigger enables take effect at arm; a sample fires at the merge stage.
  logic [NumTrigSrc-1:0] trig_en_q;
  logic [DictPad-1:0][2:0] dict_pipe_q;  // valid, new state, state saturated
  logic [TransPad-1:0][2:0] trans_pipe_q;  // new transition, forbidden, saturated
  logic [TxnPad-1:0] txn_pipe_q;
  logic [NumTrigSrc-1:0] merge_src;
  logic fire;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trig_en_q    <= '1;
      dict_pipe_q  <= '0;
      trans_pipe_q <= '0;
      txn_pipe_q   <= '0;
    end else begin
      if (arm) begin
        trig_en_q <= cfg.trig_en;
      end
      dict_pipe_q <= {
        dict_pipe_q[DictPad-2:0], {dict_src.valid, dict_src.new_state, dict_src.state_sat}
      };
      trans_pipe_q <= {
        trans_pipe_q[TransPad-2:0], {trans_src.new_trans, trans_src.forbidden, trans_src.trans_sat}
      };
      txn_pipe_q <= txn_src.valid;
    end
  end

  always_comb begin
    merge_src                = '0;
    merge_src[SRC_NEW_STATE] = dict_pipe_q[DictPad-1][1];
    merge_src[SRC_NEW_TRANS] = trans_pipe_q[TransPad-1][2];
    merge_src[SRC_FORBIDDEN] = trans_pipe_q[TransPad-1][1];
    merge_src[SRC_STATE_SAT] = dict_pipe_q[DictPad-1][0];
    merge_src[SRC_TRANS_SAT] = trans_pipe_q[TransPad-1][0];
    merge_src[SRC_NEW_TXN]   = txn_pipe_q[TxnPad-1];
  end

  assign fire = dict_pipe_q[DictPad-1][2] && |(merge_src & trig_en_q);

  // PREVIOUS CYCLE
  logic        fire_q;
  logic        trig_q;
  logic        ack_q;
  logic        clear_q;
  logic [31:0] merged_q;
  logic        pop_q;
  logic [ 6:0] level_q;
  logic        rise;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fire_q   <= 1'b0;
      trig_q   <= 1'b0;
      ack_q    <= 1'b0;
      clear_q  <= 1'b0;
      merged_q <= '0;
      pop_q    <= 1'b0;
      level_q  <= '0;
    end else begin
      fire_q   <= fire;
      trig_q   <= trig;
      ack_q    <= trig_ack;
      clear_q  <= clear;
      merged_q <= stat.merged;
      pop_q    <= evt_pop;
      level_q  <= stat.level;
    end
  end

  assign rise = trig && !trig_q;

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
`endif

  // The previous-cycle registers are reset too, so the first cycle after reset is skipped.
  logic checking_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      checking_q <= 1'b0;
    end else begin
      checking_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni && checking_q) begin
      p_rise_when_free : assert (!rise || !ack_q);
      p_fire_taken : assert (!fire_q || rise || stat.merge_pulse);
      p_not_both : assert (!(rise && stat.merge_pulse));
      p_no_spurious : assert (!(rise || stat.merge_pulse) || fire_q);
      p_merge_when_busy : assert (!stat.merge_pulse || trig_q || ack_q);
      p_trig_holds : assert (!(trig_q && !ack_q) || trig);
      p_trig_falls : assert (!(trig_q && ack_q) || !trig);
      p_merged_count :
      assert (clear_q || &merged_q || stat.merged == merged_q + 32'(stat.merge_pulse));
      p_pop_data : assert (evt_data_valid == pop_q);
      p_pop_frees :
      assert (clear_q || (stat.level + 7'(pop_q) - level_q) <= 7'd1);
      p_pop_full_drops :
      assert (clear_q || !(pop_q && level_q == 7'(EvtDepth)) || stat.level == 7'(EvtDepth - 1));
    end
  end

  // SIMULATION FORM
  `GZ_ASSERT(a_rise_when_free, $rose(trig) |-> $past(!trig_ack))
  `GZ_ASSERT(a_fire_taken, fire |=> $rose(trig) || stat.merge_pulse)
  `GZ_ASSERT(a_not_both, !($rose(trig) && stat.merge_pulse))
  `GZ_ASSERT(a_free_fire_rises, fire && !trig && !trig_ack |=> $rose(trig))
  `GZ_ASSERT(a_busy_fire_merges, fire && (trig || trig_ack) |=> stat.merge_pulse)
  `GZ_ASSERT(a_no_spurious, $rose(trig) || stat.merge_pulse |-> $past(fire))
  `GZ_ASSERT(a_trig_holds, trig && !trig_ack |=> trig)
  `GZ_ASSERT(a_trig_falls, trig && trig_ack |=> !trig)
  `GZ_ASSERT(a_merged_count, !$past(clear) && !(&$past(stat.merged)) |-> stat.merged == $past
                             (stat.merged) + 32'(stat.merge_pulse))
  `GZ_ASSERT(a_pop_data, evt_data_valid == $past(evt_pop))
  `GZ_ASSERT(a_pop_frees, !$past(clear) |-> (stat.level + 7'($past(evt_pop)) - $past(stat.level))
                          <= 7'd1)
  `GZ_ASSERT(a_pop_full_drops, !$past(clear) && $past(evt_pop) && $past(stat.level) == 7'(EvtDepth)
                               |-> stat.level == 7'(EvtDepth - 1))
  `GZ_COVER(c_pop_full, evt_pop && stat.level == 7'(EvtDepth))
  `GZ_COVER(c_merge, stat.merge_pulse)
  `GZ_COVER(c_rise, $rose(trig))
  `GZ_COVER(c_ack_before_trig, fire && trig_ack && !trig)

endmodule
