// Trigger-record queue: takes the records of one effect edge at once, pops one a cycle.
module gz_funnel_trq
  import gz_funnel_pkg::*;
#(
    parameter int unsigned Inputs = 8,
    localparam int unsigned Sources = Inputs + 2,
    localparam int unsigned RankW = $clog2(Sources + 1),
    localparam int unsigned EvtW = SourceW + Channels
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               clear_i,

    // events of the effect edge in source order, with the capture event marked
    input  logic      [Sources-1:0]            evt_i,
    input  logic      [Sources-1:0][EvtW-1:0]  rec_i,
    input  logic      [Sources-1:0][RankW-1:0] rank_i,
    input  logic      [Sources-1:0]            cap_first_i,
    input  logic      [Sources-1:0]            cap_below_i,
    input  logic      [RankW-1:0]              total_all_i,
    input  logic      [RankW-1:0]              total_skip_i,
    input  logic      [TsW-1:0]                stamp_i,

    // run state of this cycle
    input  logic                               capturing_i,
    input  logic                               capture_i,

    output logic                               valid_o,
    output trig_evt_t                          head_o,
    input  logic                               pop_i,

    output logic                               lost_irq_o,
    output logic      [EventCountW-1:0]        lost_o
);

  `include "gz_assert.svh"

  localparam int unsigned Places = Inputs + 4;
  localparam int unsigned PlaceW = $clog2(Places);
  localparam int unsigned FillW = $clog2(Places + 1);
  localparam int unsigned SumW = $clog2(2 * Places);
  localparam logic [EventCountW-1:0] CountMax = '1;

  // ROOM
  // The run state arrives late in the cycle, so every result that depends on
  // it is made twice, with and without the capture event queued, and picked
  // at the end.
  logic [FillW-1:0] fill_q;
  logic [FillW-1:0] free;
  logic [FillW-1:0] kept_all;
  logic [FillW-1:0] kept_skip;
  logic [FillW-1:0] lost_all;
  logic [FillW-1:0] lost_skip;

  assign free = FillW'(Places) - fill_q;
  assign kept_all = (FillW'(total_all_i) < free) ? FillW'(total_all_i) : free;
  assign kept_skip = (FillW'(total_skip_i) < free) ? FillW'(total_skip_i) : free;
  assign lost_all = FillW'(total_all_i) - kept_all;
  assign lost_skip = FillW'(total_skip_i) - kept_skip;

  // PLACES
  // The records of one edge take the free places from the write pointer on,
  // in source order; a pop at the same edge frees its place for later edges
  // only. Without the capture event every later record moves down a place,
  // so such a place takes the record of the place above it.
  logic      [PlaceW-1:0]               rptr_q;
  logic      [PlaceW-1:0]               wptr_q;
  logic      [Sources-1:0][PlaceW-1:0]  slot;
  logic      [ Places-1:0][Sources-1:0] place_hit;
  logic      [ Places-1:0][   EvtW-1:0] place_rec;  // with every event queued
  logic      [ Places-1:0]              place_up;
  logic      [ Places-1:0]              place_we;
  trig_evt_t [ Places-1:0]              place_q;

  for (genvar j = 0; j < Sources; j++) begin : g_slot
    logic [SumW-1:0] sum;

    assign sum = SumW'(wptr_q) + SumW'(rank_i[j]);
    assign slot[j] = (sum >= SumW'(Places)) ? PlaceW'(sum - SumW'(Places)) : PlaceW'(sum);
  end

  for (genvar p = 0; p < Places; p++) begin : g_place
    localparam int unsigned Above = (p + 1) % Places;

    logic [SumW-1:0] ahead;
    logic [SumW-1:0] offset;  // place p counted from the write pointer
    logic [EvtW-1:0] rec;

    always_comb begin
      place_rec[p] = '0;
      for (int unsigned j = 0; j < Sources; j++) begin
        place_hit[p][j] = evt_i[j] && (slot[j] == PlaceW'(p));
        if (place_hit[p][j]) begin
          place_rec[p] |= rec_i[j];
        end
      end
    end

    assign place_up[p] = |(place_hit[p] & (cap_first_i | cap_below_i));
    assign ahead = SumW'(p) + SumW'(Places) - SumW'(wptr_q);
    assign offset = (ahead >= SumW'(Places)) ? ahead - SumW'(Places) : ahead;

    always_comb begin
      if (capture_i) begin
        place_we[p] = offset < SumW'(kept_skip);
        rec = place_up[p] ? place_rec[Above] : place_rec[p];
      end else begin
        place_we[p] = capturing_i && (offset < SumW'(kept_all));
        rec = place_rec[p];
      end
    end

    always_ff @(posedge clk_i) begin
      if (place_we[p]) begin
        place_q[p] <= {rec, stamp_i};
      end
    end
  end

  // POINTERS
  // The queue is emptied at every edge outside ARMED and POST.
  logic [PlaceW-1:0] rptr_next;
  logic [  SumW-1:0] wptr_sum_all;
  logic [  SumW-1:0] wptr_sum_skip;
  logic [PlaceW-1:0] wptr_all;
  logic [PlaceW-1:0] wptr_skip;
  logic [ FillW-1:0] fill_all;
  logic [ FillW-1:0] fill_skip;

  assign rptr_next = (rptr_q == PlaceW'(Places - 1)) ? '0 : rptr_q + 1'b1;
  assign wptr_sum_all = SumW'(wptr_q) + SumW'(kept_all);
  assign wptr_sum_skip = SumW'(wptr_q) + SumW'(kept_skip);
  assign wptr_all = (wptr_sum_all >= SumW'(Places)) ? PlaceW'(wptr_sum_all - SumW'(Places))
                                                    : PlaceW'(wptr_sum_all);
  assign wptr_skip = (wptr_sum_skip >= SumW'(Places)) ? PlaceW'(wptr_sum_skip - SumW'(Places))
                                                      : PlaceW'(wptr_sum_skip);
  assign fill_all = fill_q + kept_all - FillW'(pop_i);
  assign fill_skip = fill_q + kept_skip - FillW'(pop_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rptr_q <= '0;
      wptr_q <= '0;
      fill_q <= '0;
    end else if (!capturing_i) begin
      rptr_q <= '0;
      wptr_q <= '0;
      fill_q <= '0;
    end else begin
      if (pop_i) begin
        rptr_q <= rptr_next;
      end
      wptr_q <= capture_i ? wptr_skip : wptr_all;
      fill_q <= capture_i ? fill_skip : fill_all;
    end
  end

  // HEAD
  // A select over the places only, because Places is not a power of two.
  always_comb begin
    head_o = '0;
    for (int unsigned p = 0; p < Places; p++) begin
      if (rptr_q == PlaceW'(p)) begin
        head_o |= place_q[p];
      end
    end
  end

  assign valid_o = fill_q != '0;

  // LOST RECORDS
  // The flush loses every record held; three sums are ready before the run state.
  logic [EventCountW-1:0] lost_q;
  logic [EventCountW-1:0] lost_flush;
  logic [EventCountW-1:0] lost_next_all;
  logic [EventCountW-1:0] lost_next_skip;
  logic [EventCountW-1:0] lost_next;

  function automatic logic [EventCountW-1:0] add_sat(logic [EventCountW-1:0] count,
                                                     logic [FillW-1:0] add);
    logic [EventCountW:0] sum;
    sum = {1'b0, count} + (EventCountW + 1)'(add);
    return sum[EventCountW] ? CountMax : sum[EventCountW-1:0];
  endfunction

  assign lost_flush = add_sat(lost_q, fill_q);
  assign lost_next_all = add_sat(lost_q, lost_all);
  assign lost_next_skip = add_sat(lost_q, lost_skip);

  always_comb begin
    if (!capturing_i) begin
      lost_next  = lost_flush;
      lost_irq_o = fill_q != '0;
    end else if (capture_i) begin
      lost_next  = lost_next_skip;
      lost_irq_o = lost_skip != '0;
    end else begin
      lost_next  = lost_next_all;
      lost_irq_o = lost_all != '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_q <= '0;
    end else if (clear_i) begin
      lost_q <= '0;
    end else begin
      lost_q <= lost_next;
    end
  end

  assign lost_o = lost_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [PlaceW-1:0] head_sum;  // rptr_q + fill_q wrapped, which is the write pointer
  logic [ FillW-1:0] kept;  // records queued at this edge

  assign head_sum = ((SumW'(rptr_q) + SumW'(fill_q)) >= SumW'(Places))
                    ? PlaceW'(SumW'(rptr_q) + SumW'(fill_q) - SumW'(Places))
                    : PlaceW'(SumW'(rptr_q) + SumW'(fill_q));
  assign kept = !capturing_i ? '0 : capture_i ? kept_skip : kept_all;
`endif

  `GZ_ASSERT_INIT(a_places, Places > Sources && $bits(trig_evt_t) == EvtW + TsW)

  // inputs
  `GZ_ASSERT(a_capture_capturing, capture_i |-> capturing_i)
  `GZ_ASSERT(a_cap_first_onehot, $onehot0(cap_first_i))
  `GZ_ASSERT(a_cap_first_event, (cap_first_i & ~evt_i) == '0)
  `GZ_ASSERT(a_total, total_all_i == RankW'($countones(evt_i)))
  `GZ_ASSERT(a_total_skip, total_skip_i == total_all_i - RankW'(|cap_first_i))
  `GZ_ASSERT(a_capture_event, capture_i |-> cap_first_i != '0)

  // occupancy
  `GZ_ASSERT(a_fill_range, {1'b0, fill_q} <= (FillW + 1)'(Places))
  `GZ_ASSERT(a_ptr_range, SumW'(rptr_q) < SumW'(Places) && SumW'(wptr_q) < SumW'(Places))
  `GZ_ASSERT(a_ptr_fill, head_sum == wptr_q)
  `GZ_ASSERT(a_pop_not_empty, pop_i |-> valid_o)
  `GZ_ASSERT(a_pop_capturing, pop_i |-> capturing_i)
  `GZ_ASSERT(a_kept_room, kept <= free)
  `GZ_ASSERT(a_write_count, FillW'($countones(place_we)) == kept)
  `GZ_ASSERT(a_lost_full, capturing_i && lost_irq_o |-> kept == free)

  // writes
  for (genvar p = 0; p < Places; p++) begin : g_place_checks
    localparam int unsigned Above = (p + 1) % Places;

    logic [SumW-1:0] ahead;
    logic [SumW-1:0] offset;  // place p counted from the head

    assign ahead = SumW'(p) + SumW'(Places) - SumW'(rptr_q);
    assign offset = (ahead >= SumW'(Places)) ? ahead - SumW'(Places) : ahead;

    `GZ_ASSERT(a_one_writer, $onehot0(place_hit[p]))
    `GZ_ASSERT(a_write_free, place_we[p] |-> offset >= SumW'(fill_q))
    `GZ_ASSERT(a_write_record, place_we[p] |-> ((capture_i && place_up[p]) ? |place_hit[Above]
                                                                           : |place_hit[p]))
    `GZ_ASSERT(a_capture_not_queued,
               capture_i && place_we[p] |-> ((place_up[p] ? place_hit[Above] : place_hit[p])
                                             & cap_first_i) == '0)
  end
  `GZ_ASSERT_KNOWN_IF(a_head_known, head_o, valid_o)
  `GZ_ASSERT_KNOWN_IF(a_state_known, {capturing_i, capture_i, pop_i, lost_irq_o}, 1'b1)

  `GZ_COVER(c_every_source_kept, capturing_i && kept == FillW'(Sources))
  `GZ_COVER(c_partial_loss, capturing_i && lost_irq_o && kept != '0)
  `GZ_COVER(c_flush_loss, !capturing_i && fill_q != '0)
  `GZ_COVER(c_full_pop, fill_q == FillW'(Places) && pop_i && total_all_i != '0)
  `GZ_COVER(c_capture_and_queue, capture_i && kept != '0)
  `GZ_COVER(c_wrap_write, place_we[0] && place_we[Places-1])

endmodule
