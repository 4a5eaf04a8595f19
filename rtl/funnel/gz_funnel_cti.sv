// Cross-trigger matrix: trigger handshakes, four channels, halts, upward pair and trigger records.
module gz_funnel_cti
  import gz_funnel_pkg::*;
#(
    parameter int unsigned Inputs = 8
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,

    input  logic [Inputs-1:0]        mon_trig_i,
    output logic [Inputs-1:0]        mon_trig_ack_o,
    output logic [Inputs-1:0]        mon_halt_o,
    output logic                     trig_o,
    input  logic                     trig_ack_i,
    input  logic                     halt_i,

    input  cfg_t                     cfg_i,
    input  logic                     pulse_i,
    input  logic [Channels-1:0]      pulse_chan_i,
    input  logic                     clear_i,
    input  run_state_e               state_i,
    input  logic [TsW-1:0]           now_i,

    output logic                     capture_o,
    output logic                     cap_pend_o,
    output trig_evt_t                cap_evt_o,
    input  logic                     cap_grant_i,

    output logic                     queue_valid_o,
    output trig_evt_t                queue_head_o,
    input  logic                     queue_pop_i,

    output logic [Channels-1:0]      irq_chan_o,
    output logic                     irq_lost_o,

    input  logic [SourceW-1:0]       events_index_i,
    output logic [EventCountW-1:0]   events_o,
    output logic [EventCountW-1:0]   merged_o,
    output logic [EventCountW-1:0]   lost_o
);

  `include "gz_assert.svh"

  // Sources in one vector: the inputs, then halt_i, then PULSE
  localparam int unsigned Sources = Inputs + 2;
  localparam int unsigned SrcHalt = Inputs;
  localparam int unsigned SrcPulse = Inputs + 1;
  localparam int unsigned RankW = $clog2(Sources + 1);
  localparam int unsigned EvtW = SourceW + Channels;  // a record without its time
  localparam logic [EventCountW-1:0] CountMax = '1;

  typedef logic [Sources-1:0][Channels-1:0] src_chans_t;
  typedef logic [Sources-1:0][RankW-1:0] src_ranks_t;

  // Events of one sampling edge after routing
  typedef struct packed {
    logic [Sources-1:0]  evt;
    src_chans_t          chans;
    logic [Channels-1:0] fired;
    logic [Inputs-1:0]   halt;
    logic                up;
    logic [Sources-1:0]  cap_hit;
  } routed_t;

  typedef struct packed {
    logic [Sources-1:0]  evt;
    src_chans_t          chans;
    logic [Channels-1:0] fired;
    logic [Inputs-1:0]   halt;
    logic                up;
    logic [Sources-1:0]  cap_first;
    logic [Sources-1:0]  cap_below;
    src_ranks_t          rank;
    logic [RankW-1:0]    total;
  } ranked_t;

  typedef struct packed {
    logic [Sources-1:0]  evt;
    src_chans_t          chans;
    logic [Channels-1:0] fired;
    logic [Inputs-1:0]   halt;
    logic                up;
    logic                cap_any;
    logic [Sources-1:0]  cap_first;
    logic [Sources-1:0]  cap_below;
    logic [SourceW-1:0]  cap_source;
    logic [Channels-1:0] cap_chans;
    src_ranks_t          rank;
    logic [RankW-1:0]    total_all;
    logic [RankW-1:0]    total_skip;  // without the capture event
  } effect_t;

  function automatic logic [SourceW-1:0] source_number(int unsigned j);
    if (j == SrcHalt) begin
      return SourceW'(SourceHalt);
    end
    if (j == SrcPulse) begin
      return SourceW'(SourcePulse);
    end
    return SourceW'(j);
  endfunction

  function automatic logic [RankW-1:0] count_ones(logic [Sources-1:0] bits);
    logic [RankW-1:0] count;
    count = '0;
    for (int unsigned j = 0; j < Sources; j++) begin
      count += RankW'(bits[j]);
    end
    return count;
  endfunction

  // SAMPLING
  logic [Inputs-1:0]   mon_q;
  logic                halt_q;
  logic [Sources-1:0]  evt_d;
  logic [Sources-1:0]  evt_q;
  logic [Channels-1:0] pulse_chan_q;

  assign evt_d = {pulse_i, halt_i && !halt_q, mon_trig_i & ~mon_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mon_q        <= '0;
      halt_q       <= 1'b0;
      evt_q        <= '0;
      pulse_chan_q <= '0;
    end else begin
      mon_q        <= mon_trig_i;
      halt_q       <= halt_i;
      evt_q        <= evt_d;
      pulse_chan_q <= pulse_chan_i;
    end
  end

  assign mon_trig_ack_o = mon_q;

  // ROUTING
  // The applied masks of this cycle are those of the last ARM at or before
  // the sampling edge, so every mask is read here and nowhere later.
  routed_t             routed;
  routed_t             routed_q;
  logic [Channels-1:0] up_chans;

  always_comb begin
    routed = '0;
    up_chans = '0;
    routed.evt = evt_q;
    for (int unsigned j = 0; j < Sources; j++) begin
      for (int unsigned c = 0; c < Channels; c++) begin
        if (j == SrcPulse) begin
          routed.chans[j][c] = evt_q[j] && pulse_chan_q[c];
        end else if (j == SrcHalt) begin
          routed.chans[j][c] = evt_q[j] && cfg_i.chan_in[c][MaxInputs];
        end else begin
          routed.chans[j][c] = evt_q[j] && cfg_i.chan_in[c][j];
        end
      end
      routed.fired |= routed.chans[j];
      routed.cap_hit[j] = |(routed.chans[j] & cfg_i.cap_mask);
      if (j != SrcHalt) begin
        up_chans |= routed.chans[j];
      end
    end
    routed.up = |(up_chans & cfg_i.up_mask);
    for (int unsigned n = 0; n < Inputs; n++) begin
      for (int unsigned c = 0; c < Channels; c++) begin
        routed.halt[n] |= routed.fired[c] && cfg_i.chan_halt[c][n];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      routed_q <= '0;
    end else begin
      routed_q <= routed;
    end
  end

  // RANKS
  // The rank of an event is the number of events of lower sources at its edge.
  ranked_t ranked;
  ranked_t ranked_q;

  always_comb begin
    logic seen;
    ranked = '0;
    ranked.evt = routed_q.evt;
    ranked.chans = routed_q.chans;
    ranked.fired = routed_q.fired;
    ranked.halt = routed_q.halt;
    ranked.up = routed_q.up;
    seen = 1'b0;
    for (int unsigned j = 0; j < Sources; j++) begin
      ranked.cap_below[j] = seen;
      ranked.cap_first[j] = routed_q.cap_hit[j] && !seen;
      seen |= routed_q.cap_hit[j];
      ranked.rank[j] = count_ones(routed_q.evt & ((Sources'(1) << j) - Sources'(1)));
    end
    ranked.total = count_ones(routed_q.evt);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ranked_q <= '0;
    end else begin
      ranked_q <= ranked;
    end
  end

  // CAPTURE EVENT
  effect_t effect;
  effect_t effect_q;

  always_comb begin
    effect = '0;
    effect.evt = ranked_q.evt;
    effect.chans = ranked_q.chans;
    effect.fired = ranked_q.fired;
    effect.halt = ranked_q.halt;
    effect.up = ranked_q.up;
    effect.cap_any = |ranked_q.cap_first;
    effect.cap_first = ranked_q.cap_first;
    effect.cap_below = ranked_q.cap_below;
    for (int unsigned j = 0; j < Sources; j++) begin
      if (ranked_q.cap_first[j]) begin
        effect.cap_source |= source_number(j);
        effect.cap_chans |= ranked_q.chans[j];
      end
    end
    effect.rank = ranked_q.rank;
    effect.total_all = ranked_q.total;
    effect.total_skip = ranked_q.total - RankW'(effect.cap_any);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      effect_q <= '0;
    end else begin
      effect_q <= effect;
    end
  end

  // TIMESTAMP
  // The counter steps once an edge, so now_i - 3 is the sampling edge's time
  // in the cycle that ends with the effect edge. It is taken as the copy of
  // the last edge minus 2, because the 64-bit subtract behind the counter's
  // own incrementer was the longest path of the block. The subtract runs in
  // two halves, with the borrow into the upper half decided from now_i a
  // cycle early, so no 64-bit borrow chain lies in one cycle.
  localparam int unsigned TsHalfW = TsW / 2;
  localparam logic [TsHalfW-1:0] LateLag = TsHalfW'(TrigLatency - 2);

  logic [TsW-1:0] now_late_q;     // now_i one edge old
  logic           late_borrow_q;  // low half of now_late_q below LateLag
  logic [TsW-1:0] stamp_q;

  always_ff @(posedge clk_i) begin
    now_late_q    <= now_i;
    late_borrow_q <= now_i[TsHalfW-1:0] < LateLag;
    stamp_q       <= {now_late_q[TsW-1:TsHalfW] - TsHalfW'(late_borrow_q),
                      now_late_q[TsHalfW-1:0] - LateLag};
  end

  // TRIGGER RECORDS
  logic                              capturing;
  logic                              capture;
  logic [Sources-1:0][EvtW-1:0]      evt_rec;

  assign capturing = (state_i == StArmed) || (state_i == StPost);
  assign capture = (state_i == StArmed) && effect_q.cap_any;

  for (genvar j = 0; j < Sources; j++) begin : g_rec
    assign evt_rec[j] = {source_number(j), effect_q.chans[j]};
  end

  gz_funnel_trq #(
      .Inputs(Inputs)
  ) u_trq (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .evt_i       (effect_q.evt),
      .rec_i       (evt_rec),
      .rank_i      (effect_q.rank),
      .cap_first_i (effect_q.cap_first),
      .cap_below_i (effect_q.cap_below),
      .total_all_i (effect_q.total_all),
      .total_skip_i(effect_q.total_skip),
      .stamp_i     (stamp_q),
      .capturing_i (capturing),
      .capture_i   (capture),
      .valid_o     (queue_valid_o),
      .head_o      (queue_head_o),
      .pop_i       (queue_pop_i),
      .lost_irq_o  (irq_lost_o),
      .lost_o      (lost_o)
  );

  // CAPTURE RECORD
  logic      cap_pend_q;
  trig_evt_t cap_evt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cap_pend_q <= 1'b0;
    end else if (capture) begin
      cap_pend_q <= 1'b1;
    end else if (cap_grant_i) begin
      cap_pend_q <= 1'b0;
    end
  end

  // Loaded in every cycle without a pending record, so that it holds the
  // capture event from the capture edge on without a load by the run state.
  always_ff @(posedge clk_i) begin
    if (!cap_pend_q) begin
      cap_evt_q <= {effect_q.cap_source, effect_q.cap_chans, stamp_q};
    end
  end

  assign capture_o = capture;
  assign cap_pend_o = cap_pend_q;
  assign cap_evt_o = cap_evt_q;

  // HALTS
  logic [Inputs-1:0] mon_halt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mon_halt_q <= '0;
    end else begin
      mon_halt_q <= effect_q.halt;
    end
  end

  assign mon_halt_o = mon_halt_q;
  assign irq_chan_o = effect_q.fired;

  // UPWARD TRIGGER
  logic pair_free;
  logic merge;
  logic trig_d;
  logic trig_q;

  assign pair_free = !trig_q && !trig_ack_i;
  assign merge = effect_q.up && !pair_free;

  always_comb begin
    if (trig_q) begin
      trig_d = !trig_ack_i;
    end else begin
      trig_d = effect_q.up && pair_free;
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

  // COUNTERS
  logic [Sources-1:0][EventCountW-1:0] events_q;
  logic [EventCountW-1:0]              merged_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_q <= '0;
      merged_q <= '0;
    end else if (clear_i) begin
      events_q <= '0;
      merged_q <= '0;
    end else begin
      for (int unsigned j = 0; j < Sources; j++) begin
        if (effect_q.evt[j] && events_q[j] != CountMax) begin
          events_q[j] <= events_q[j] + 1'b1;
        end
      end
      if (merge && merged_q != CountMax) begin
        merged_q <= merged_q + 1'b1;
      end
    end
  end

  always_comb begin
    events_o = '0;
    for (int unsigned j = 0; j < Sources; j++) begin
      if (events_index_i == source_number(j)) begin
        events_o |= events_q[j];
      end
    end
  end

  assign merged_o = merged_q;

  // UNUSED
  logic unused_cfg;

  if (Inputs < MaxInputs) begin : g_unused_masks
    logic [Channels-1:0][MaxInputs-Inputs-1:0] unused_in;
    logic [Channels-1:0][MaxInputs-Inputs-1:0] unused_halt;

    for (genvar c = 0; c < Channels; c++) begin : g_chan
      assign unused_in[c] = cfg_i.chan_in[c][MaxInputs-1:Inputs];
      assign unused_halt[c] = cfg_i.chan_halt[c][MaxInputs-1:Inputs];
    end
    assign unused_cfg = ^{cfg_i.fifo, cfg_i.stop_full, cfg_i.post_count, unused_in, unused_halt};
  end else begin : g_all_masks
    assign unused_cfg = ^{cfg_i.fifo, cfg_i.stop_full, cfg_i.post_count};
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [TrigLatency-1:0][Sources-1:0] evt_hist_q;  // events by sampling edge, for the latency check

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_hist_q <= '0;
    end else begin
      evt_hist_q <= {evt_hist_q[TrigLatency-2:0], evt_d};
    end
  end
`endif

  `GZ_ASSERT_INIT(a_latency, TrigLatency == 4)

  // pipeline
  `GZ_ASSERT(a_effect_latency, effect_q.evt == evt_hist_q[TrigLatency-1])
  `GZ_ASSERT(a_now_steps, $past(rst_ni) |-> now_i == $past(now_i) + 1'b1)
  `GZ_ASSERT(a_late_borrow, late_borrow_q == (now_late_q[TsHalfW-1:0] < LateLag))
  `GZ_ASSERT(a_stamp, $past(rst_ni, 2) |-> stamp_q == now_i - TsW'(TrigLatency))
  `GZ_ASSERT(a_cap_first, effect_q.cap_any == |(effect_q.cap_first & effect_q.evt))

  // capture record
  `GZ_ASSERT(a_capture_once, capture |-> !cap_pend_q)
  `GZ_ASSERT(a_grant_pending, cap_grant_i |-> cap_pend_q)
  `GZ_ASSERT(a_capture_held, cap_pend_q && !cap_grant_i |=> cap_pend_q && $stable(cap_evt_q))
  `GZ_ASSERT_KNOWN_IF(a_cap_known, cap_evt_o, cap_pend_o)

  // upward trigger
  `GZ_ASSERT(a_trig_holds, trig_o && !trig_ack_i |=> trig_o)
  `GZ_ASSERT(a_trig_falls, trig_o && trig_ack_i |=> !trig_o)
  `GZ_ASSERT(a_trig_free_fires, effect_q.up && pair_free |=> trig_o)
  `GZ_ASSERT(a_trig_cause, !trig_o ##1 trig_o |-> $past(effect_q.up && pair_free))
  `GZ_ASSERT(a_halt_not_up, effect_q.up |-> (effect_q.evt & ~(Sources'(1) << SrcHalt)) != '0)
  `GZ_ASSERT_KNOWN_IF(a_out_known, {trig_o, mon_halt_o, mon_trig_ack_o, capture_o, irq_chan_o},
                      1'b1)

  `GZ_COVER(c_every_source, &effect_q.evt)
  `GZ_COVER(c_capture_then_records, capture && (effect_q.evt & effect_q.cap_below) != '0)
  `GZ_COVER(c_merge, merge)
  `GZ_COVER(c_merge_falling, merge && trig_q && trig_ack_i)

endmodule
