// Harness for the cross-trigger matrix with its record queue, against a model of events and effects.
module fv_cti
  import gz_funnel_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input logic [63:0] free_i
);

  `include "gz_assert.svh"

  localparam int unsigned Inputs = 3;
  localparam int unsigned Sources = Inputs + 2;
  localparam int unsigned SrcHalt = Inputs;
  localparam int unsigned SrcPulse = Inputs + 1;
  localparam int unsigned Places = Inputs + 4;
  localparam int unsigned FillW = $clog2(Places + 1);
  localparam int unsigned CountW = $clog2(Sources + 1);
  localparam int unsigned Stages = TrigLatency - 1;  // routed events held after the routing cycle
  localparam logic [EventCountW-1:0] CountMax = '1;

  typedef logic [Sources-1:0][Channels-1:0] src_chans_t;

  // One sampling edge as the model routes it
  typedef struct packed {
    logic [Sources-1:0]  evt;
    src_chans_t          chans;
    logic [Channels-1:0] fired;
    logic [Inputs-1:0]   halt;
    logic                up;
    logic                cap_any;
    logic [Sources-1:0]  cap_pick;
    logic [SourceW-1:0]  cap_source;
    logic [Channels-1:0] cap_chans;
    logic [TsW-1:0]      time_stamp;
  } route_t;

  logic [Inputs-1:0]      mon_trig;
  logic [Inputs-1:0]      mon_trig_ack;
  logic [Inputs-1:0]      mon_halt;
  logic                   trig;
  logic                   trig_ack;
  logic                   halt;
  cfg_t                   cfg;
  logic                   pulse;
  logic [Channels-1:0]    pulse_chan;
  logic                   clear;
  run_state_e             state_q;
  logic [TsW-1:0]         now_q;
  logic                   capture;
  logic                   cap_pend;
  trig_evt_t              cap_evt;
  logic                   cap_grant;
  logic                   queue_valid;
  trig_evt_t              queue_head;
  logic                   queue_pop;
  logic [Channels-1:0]    irq_chan;
  logic                   irq_lost;
  logic [SourceW-1:0]     events_index_q;
  logic [EventCountW-1:0] events;
  logic [EventCountW-1:0] merged;
  logic [EventCountW-1:0] lost;

  // ENVIRONMENT
  logic strict;

  fv_handshake #(
      .Inputs(Inputs)
  ) u_handshake (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .strict_i      (free_i[63]),
      .raise_i       (free_i[Inputs-1:0]),
      .drop_i        (free_i[3+:Inputs]),
      .ack_i         (free_i[7]),
      .mon_trig_ack_i(mon_trig_ack),
      .trig_i        (trig),
      .strict_o      (strict),
      .mon_trig_o    (mon_trig),
      .trig_ack_o    (trig_ack)
  );

  assign halt       = free_i[6];
  assign pulse      = free_i[8];
  assign pulse_chan = pulse ? free_i[12:9] : '0;
  assign clear      = &free_i[15:13];

  // RUN STATE
  // ARM applies new masks and is taken only in DISARMED or STOPPED with no
  // capture record waiting, as the register file allows it. A stop stands for
  // DISARM, the post count or a full buffer.
  logic arm;
  logic stop;

  assign arm       = (state_q == StDisarmed || state_q == StStopped) && !cap_pend && &free_i[18:16];
  assign stop      = (state_q == StArmed || state_q == StPost) && &free_i[57:55];
  assign cap_grant = cap_pend && free_i[58];
  assign queue_pop = queue_valid && (state_q == StArmed || state_q == StPost) && free_i[59];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StDisarmed;
      cfg     <= '0;
    end else begin
      if (arm) begin
        state_q <= StArmed;
      end else if (stop) begin
        state_q <= StStopped;
      end else if (capture) begin
        state_q <= StPost;
      end
      if (arm) begin
        cfg <= '1;  // bits outside the small build stay set, and must be ignored
        for (int c = 0; c < Channels; c++) begin
          cfg.chan_in[c][Inputs-1:0] <= free_i[19+4*c+:Inputs];
          cfg.chan_in[c][MaxInputs] <= free_i[19+4*c+3];
          cfg.chan_halt[c][Inputs-1:0] <= free_i[35+3*c+:Inputs];
        end
        cfg.cap_mask <= free_i[50:47];
        cfg.up_mask  <= free_i[54:51];
      end
    end
  end

  // The counter index moves now and then; 5 to 7 pick an input outside the build.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q          <= '0;
      events_index_q <= '0;
    end else begin
      now_q <= now_q + 1'b1;
      if (free_i[60]) begin
        case (free_i[63:61])
          3'd0, 3'd1, 3'd2: events_index_q <= SourceW'(free_i[62:61]);
          3'd3: events_index_q <= SourceW'(SourceHalt);
          3'd4: events_index_q <= SourceW'(SourcePulse);
          default: events_index_q <= SourceW'(Inputs);
        endcase
      end
    end
  end

  gz_funnel_cti #(
      .Inputs(Inputs)
  ) u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .mon_trig_i    (mon_trig),
      .mon_trig_ack_o(mon_trig_ack),
      .mon_halt_o    (mon_halt),
      .trig_o        (trig),
      .trig_ack_i    (trig_ack),
      .halt_i        (halt),
      .cfg_i         (cfg),
      .pulse_i       (pulse),
      .pulse_chan_i  (pulse_chan),
      .clear_i       (clear),
      .state_i       (state_q),
      .now_i         (now_q),
      .capture_o     (capture),
      .cap_pend_o    (cap_pend),
      .cap_evt_o     (cap_evt),
      .cap_grant_i   (cap_grant),
      .queue_valid_o (queue_valid),
      .queue_head_o  (queue_head),
      .queue_pop_i   (queue_pop),
      .irq_chan_o    (irq_chan),
      .irq_lost_o    (irq_lost),
      .events_index_i(events_index_q),
      .events_o      (events),
      .merged_o      (merged),
      .lost_o        (lost)
  );

  // EVENT MODEL
  // An edge's events are routed in the cycle after it with the masks that
  // the last ARM at or before it applied.
  logic [Inputs-1:0]   mon_seen_q;
  logic                halt_seen_q;
  logic [Sources-1:0]  sampled;
  logic [Sources-1:0]  evt_q;
  logic [Channels-1:0] pulse_chan_q;
  logic [TsW-1:0]      evt_time_q;

  assign sampled = {pulse, halt && !halt_seen_q, mon_trig & ~mon_seen_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mon_seen_q   <= '0;
      halt_seen_q  <= 1'b0;
      evt_q        <= '0;
      pulse_chan_q <= '0;
      evt_time_q   <= '0;
    end else begin
      mon_seen_q   <= mon_trig;
      halt_seen_q  <= halt;
      evt_q        <= sampled;
      pulse_chan_q <= pulse_chan;
      evt_time_q   <= now_q;
    end
  end

  function automatic logic [SourceW-1:0] source_of(int j);
    return (j == SrcHalt) ? SourceW'(SourceHalt)
         : (j == SrcPulse) ? SourceW'(SourcePulse) : SourceW'(j);
  endfunction

  route_t route;

  always_comb begin
    logic [Channels-1:0] up_chans;
    route = '0;
    up_chans = '0;
    route.evt = evt_q;
    route.time_stamp = evt_time_q;
    for (int j = 0; j < Sources; j++) begin
      if (evt_q[j]) begin
        for (int c = 0; c < Channels; c++) begin
          route.chans[j][c] = (j == SrcPulse) ? pulse_chan_q[c]
                            : (j == SrcHalt) ? cfg.chan_in[c][MaxInputs] : cfg.chan_in[c][j];
        end
      end
      route.fired |= route.chans[j];
      if (j != SrcHalt) begin
        up_chans |= route.chans[j];
      end
      if (!route.cap_any && |(route.chans[j] & cfg.cap_mask)) begin
        route.cap_any = 1'b1;
        route.cap_pick[j] = 1'b1;
        route.cap_source = source_of(j);
        route.cap_chans = route.chans[j];
      end
    end
    route.up = |(up_chans & cfg.up_mask);
    for (int n = 0; n < Inputs; n++) begin
      for (int c = 0; c < Channels; c++) begin
        route.halt[n] |= route.fired[c] && cfg.chan_halt[c][n];
      end
    end
  end

  // Stage Stages-1 holds the events whose effect edge ends this cycle.
  route_t [Stages-1:0] route_q;
  route_t              due;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      route_q <= '0;
    end else begin
      route_q <= {route_q[Stages-2:0], route};
    end
  end

  assign due = route_q[Stages-1];

  // EFFECT MODEL
  logic                   capturing;
  logic                   capture_exp;
  logic                   trig_exp_q;
  logic                   merge;
  logic [CountW-1:0]      due_count;
  logic [CountW-1:0]      queued_want;
  logic [FillW-1:0]       room;
  logic [FillW-1:0]       queued;
  logic [FillW-1:0]       lost_add;
  logic [FillW-1:0]       fill_q;

  assign capturing   = state_q == StArmed || state_q == StPost;
  assign capture_exp = state_q == StArmed && due.cap_any;
  assign merge       = due.up && (trig_exp_q || trig_ack);
  assign due_count   = CountW'($countones(due.evt));
  assign queued_want = due_count - CountW'(capture_exp);
  assign room        = FillW'(Places) - fill_q;
  assign queued      = (FillW'(queued_want) < room) ? FillW'(queued_want) : room;
  assign lost_add    = !capturing ? fill_q : FillW'(queued_want) - queued;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trig_exp_q <= 1'b0;
      fill_q     <= '0;
    end else begin
      trig_exp_q <= trig_exp_q ? !trig_ack : due.up && !trig_ack;
      fill_q     <= capturing ? fill_q + queued - FillW'(queue_pop) : '0;
    end
  end

  // LAST CYCLE
  route_t                 due_q;
  logic                   trig_q;
  logic                   trig_ack_q1;
  logic                   merge_q;
  logic                   capture_q;
  logic                   cap_wait_q;  // record waiting and not granted
  trig_evt_t              cap_evt_q;
  logic                   clear_q;
  logic [FillW-1:0]       lost_add_q;
  logic [SourceW-1:0]     index_q;
  logic [EventCountW-1:0] events_q;
  logic [EventCountW-1:0] merged_q;
  logic [EventCountW-1:0] lost_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      due_q       <= '0;
      trig_q      <= 1'b0;
      trig_ack_q1 <= 1'b0;
      merge_q     <= 1'b0;
      capture_q   <= 1'b0;
      cap_wait_q  <= 1'b0;
      cap_evt_q   <= '0;
      clear_q     <= 1'b0;
      lost_add_q  <= '0;
      index_q     <= '0;
      events_q    <= '0;
      merged_q    <= '0;
      lost_q      <= '0;
    end else begin
      due_q       <= due;
      trig_q      <= trig;
      trig_ack_q1 <= trig_ack;
      merge_q     <= merge;
      capture_q   <= capture_exp;
      cap_wait_q  <= cap_pend && !cap_grant;
      cap_evt_q   <= cap_evt;
      clear_q     <= clear;
      lost_add_q  <= lost_add;
      index_q     <= events_index_q;
      events_q    <= events;
      merged_q    <= merged;
      lost_q      <= lost;
    end
  end

  function automatic logic [EventCountW-1:0] count_up(logic [EventCountW-1:0] count,
                                                      logic [FillW-1:0] add);
    logic [EventCountW:0] sum;
    sum = {1'b0, count} + (EventCountW + 1)'(add);
    return sum[EventCountW] ? CountMax : sum[EventCountW-1:0];
  endfunction

  logic events_hit;  // the indexed source had an event at the last effect edge

  always_comb begin
    events_hit = 1'b0;
    for (int j = 0; j < Sources; j++) begin
      events_hit |= due_q.evt[j] && index_q == source_of(j);
    end
  end

  // PROPERTIES
  logic p_ack;
  logic p_halt_pulse;
  logic p_capture;
  logic p_irq_chan;
  logic p_trig;
  logic p_up_rise;
  logic p_up_fall;
  logic p_up_hold;
  logic p_halt_not_up;
  logic p_merged;
  logic p_events;
  logic p_cap_record;
  logic p_cap_held;
  logic p_queue_valid;
  logic p_lost;
  logic p_lost_irq;

  assign p_ack         = mon_trig_ack == mon_seen_q;
  assign p_halt_pulse  = mon_halt == due_q.halt;
  assign p_capture     = capture == capture_exp;
  assign p_irq_chan    = irq_chan == due.fired;
  assign p_trig        = trig == trig_exp_q;
  assign p_up_rise     = !(!trig_q && trig) || !trig_ack_q1;
  assign p_up_fall     = !(trig_q && !trig) || trig_ack_q1;
  assign p_up_hold     = !(trig_q && !trig_ack_q1) || trig;
  assign p_halt_not_up = !(!trig_q && trig) || (due_q.evt & ~(Sources'(1) << SrcHalt)) != '0;
  assign p_merged      = merged == (clear_q ? '0 : count_up(merged_q, FillW'(merge_q)));
  assign p_events      = index_q != events_index_q
                         || events == (clear_q ? '0 : count_up(events_q, FillW'(events_hit)));
  assign p_cap_record  = !capture_q
                         || cap_evt == {due_q.cap_source, due_q.cap_chans, due_q.time_stamp};
  assign p_cap_held    = !cap_wait_q || (cap_pend && cap_evt == cap_evt_q);
  assign p_queue_valid = queue_valid == (fill_q != '0);
  assign p_lost        = lost == (clear_q ? '0 : count_up(lost_q, lost_add_q));
  assign p_lost_irq    = irq_lost == (lost_add != '0);

  // MARKED RECORD
  // One queued record of a capturing edge is picked and followed to the head
  // of the queue, where it must show its source, channels and time. Its
  // place is the model's occupancy plus the records queued ahead of it in
  // source order, the capture record left out.

  typedef struct packed {
    logic [SourceW-1:0]  source;
    logic [Channels-1:0] channels;
    logic [TsW-1:0]      time_stamp;
  } mark_t;

  logic             pick;
  logic [FillW-1:0] pick_rank;
  logic             picked;
  mark_t            pick_rec;
  logic             held_q;
  logic [FillW-1:0] ahead_q;  // records in front of the mark
  mark_t            mark_q;
  logic             mark_popped;

  assign pick      = free_i[19] && capturing && !held_q;
  assign pick_rank = FillW'(free_i[22:20]);

  always_comb begin
    logic [FillW-1:0] rank;
    rank = '0;
    picked = 1'b0;
    pick_rec = '0;
    for (int j = 0; j < Sources; j++) begin
      if (due.evt[j] && !(capture_exp && due.cap_pick[j])) begin
        if (pick && rank == pick_rank && rank < queued) begin
          picked = 1'b1;
          pick_rec = {source_of(j), due.chans[j], due.time_stamp};
        end
        rank += 1'b1;
      end
    end
  end

  assign mark_popped = held_q && queue_pop && ahead_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q  <= 1'b0;
      ahead_q <= '0;
      mark_q  <= '0;
    end else if (!capturing || mark_popped) begin
      held_q <= 1'b0;
    end else if (held_q) begin
      ahead_q <= ahead_q - FillW'(queue_pop);
    end else if (picked) begin
      held_q  <= 1'b1;
      ahead_q <= fill_q + pick_rank - FillW'(queue_pop);
      mark_q  <= pick_rec;
    end
  end

  logic p_mark_head;

  assign p_mark_head = !(held_q && ahead_q == '0) || (queue_valid && queue_head == mark_q);

  // INDUCTION HELPERS
  // The queue's own occupancy follows the model's, and a capture record can
  // only wait outside ARMED.
  localparam int unsigned SumW = $clog2(2 * Places);

  logic [SumW-1:0] queue_end;
  logic            p_helpers;
  logic [SumW-1:0] mark_sum;
  mark_t           mark_place;  // the queue's place that holds the mark

  assign mark_sum = SumW'(u_dut.u_trq.rptr_q) + SumW'(ahead_q);

  always_comb begin
    mark_place = '0;
    for (int q = 0; q < Places; q++) begin
      if (mark_sum == SumW'(q) || mark_sum == SumW'(q + Places)) begin
        mark_place = u_dut.u_trq.place_q[q];
      end
    end
  end

  assign queue_end = SumW'(u_dut.u_trq.rptr_q) + SumW'(u_dut.u_trq.fill_q);
  assign p_helpers = u_dut.u_trq.fill_q == fill_q
                     && SumW'(u_dut.u_trq.rptr_q) < SumW'(Places)
                     && SumW'(u_dut.u_trq.wptr_q) < SumW'(Places)
                     && SumW'(u_dut.u_trq.wptr_q) == ((queue_end >= SumW'(Places))
                                                      ? queue_end - SumW'(Places) : queue_end)
                     && !(state_q == StArmed && cap_pend)
                     && (!held_q || (ahead_q < fill_q && mark_place == mark_q));

  // PROOF FORM
`ifdef FORMAL
  fv_start u_start (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  always_comb begin
    if (!rst_ni) begin
      p_reset_quiet : assert (mon_trig_ack == '0 && mon_halt == '0 && !trig);
    end else begin
      p_latency : assert (p_halt_pulse && p_capture && p_irq_chan && p_trig);
      p_capture_record : assert (p_cap_record && p_cap_held);
      p_handshake : assert (p_ack && p_up_rise && p_up_fall && p_up_hold);
      p_halt_up : assert (p_halt_not_up);
      p_counts : assert (p_merged && p_events);
      p_records : assert (p_queue_valid && p_lost && p_lost_irq && p_mark_head);
      p_induction : assert (p_helpers);
    end
  end

  // reach of the cover run
  always_comb begin
    if (rst_ni) begin
      r_all_sources : cover (&due.evt);
      r_halt_on_up_channel : cover (due.evt == (Sources'(1) << SrcHalt)
                                    && (due.fired & cfg.up_mask) != '0);
      r_merge_at_fall : cover (merge && trig_exp_q && trig_ack);
      r_capture_and_queue : cover (capture_exp && queued != '0);
      r_partial_loss : cover (capturing && lost_add != '0 && queued != '0);
      r_mark_behind_capture : cover (picked && capture_exp && pick_rank != '0);
      r_mark_at_head : cover (mark_popped);
      r_strict_ack_fall : cover (strict && mon_seen_q[0] && !mon_trig[0]);
    end
  end
`endif

  // SIMULATION FORM
  `GZ_ASSERT(a_ack, p_ack)
  `GZ_ASSERT(a_halt_pulse, p_halt_pulse)
  `GZ_ASSERT(a_capture, p_capture)
  `GZ_ASSERT(a_irq_chan, p_irq_chan)
  `GZ_ASSERT(a_trig, p_trig)
  `GZ_ASSERT(a_up_rise, $rose(trig) |-> $past(!trig_ack))
  `GZ_ASSERT(a_up_fall, $fell(trig) |-> $past(trig_ack))
  `GZ_ASSERT(a_up_hold, trig && !trig_ack |=> trig)
  `GZ_ASSERT(a_halt_not_up, $rose(trig) |-> p_halt_not_up)
  `GZ_ASSERT(a_merged, p_merged)
  `GZ_ASSERT(a_events, p_events)
  `GZ_ASSERT(a_cap_record, p_cap_record)
  `GZ_ASSERT(a_cap_held, p_cap_held)
  `GZ_ASSERT(a_queue_valid, p_queue_valid)
  `GZ_ASSERT(a_lost, p_lost)
  `GZ_ASSERT(a_lost_irq, p_lost_irq)
  `GZ_ASSERT(a_mark_head, p_mark_head)
  `GZ_ASSERT(a_helpers, p_helpers)
`ifndef FORMAL
  a_reset_quiet :
  assert property (@(posedge clk_i) !rst_ni |-> mon_trig_ack == '0 && mon_halt == '0 && !trig)
  else $error("%m: a_reset_quiet failed");
`endif

  `GZ_COVER(c_all_sources, &due.evt)
  `GZ_COVER(c_capture_with_queue, capture && queued != '0)
  `GZ_COVER(c_merge, merge)
  `GZ_COVER(c_up_and_halt, due.up && due.evt[SrcHalt])
  `GZ_COVER(c_partial_loss, capturing && lost_add != '0 && queued != '0)
  `GZ_COVER(c_mark_behind_capture, picked && capture_exp && pick_rank != '0)
  `GZ_COVER(c_mark_at_head, mark_popped)
  `GZ_COVER(c_strict_handshake, strict && $fell(mon_trig_ack[0]))

endmodule
