// Merge: grants one entry a cycle, funnel records first, then round robin; builds the write register.
module gz_funnel_arb
  import gz_funnel_pkg::*;
#(
    parameter int unsigned Inputs = 8
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        arm_i,
    input  logic                        open_i,

    input  logic [Inputs-1:0]           in_req_i,
    input  logic [Inputs-1:0][RecW-1:0] in_head_i,
    input  logic [Inputs-1:0]           in_head_old_i,
    output logic [Inputs-1:0]           in_grant_o,

    input  logic                        queue_valid_i,
    input  trig_evt_t                   queue_head_i,
    output logic                        queue_pop_o,

    input  logic                        start_pend_i,
    input  start_rec_t                  start_rec_i,
    input  logic                        cap_pend_i,
    input  trig_evt_t                   cap_evt_i,
    input  logic                        stop_pend_i,
    input  stop_rec_t                   stop_rec_i,

    output logic                        start_grant_o,
    output logic                        cap_grant_o,
    output logic                        stop_grant_o,
    output logic                        ord_grant_o,

    output logic                        wr_valid_o,
    output entry_t                      wr_entry_o
);

  `include "gz_assert.svh"

  localparam int unsigned Reqs = Inputs + 1;  // the inputs, then the trigger-record queue
  localparam int unsigned QueueReq = Inputs;
  localparam int unsigned Sources = Reqs + 3;  // then the capture record, START and STOP
  localparam int unsigned SrcCap = Reqs;
  localparam int unsigned SrcStart = Reqs + 1;
  localparam int unsigned SrcStop = Reqs + 2;

  // Bit i of the result is the OR of the bits of x below i, built in log2 steps.
  function automatic logic [2*Reqs-1:0] any_below(logic [2*Reqs-1:0] x);
    logic [2*Reqs-1:0] acc;
    acc = x << 1;
    for (int step = 1; step < 2 * Reqs; step = step * 2) begin
      acc = acc | (acc << step);
    end
    return acc;
  endfunction

  // ROUND ROBIN
  // above_q marks the requesters after the last one granted. The request
  // vector is doubled, its lower copy masked by above_q, and the lowest set
  // bit of the doubled vector picks the next requester in turn. After reset
  // and at ARM above_q is empty, as if requester Inputs had been granted last.
  logic [Reqs-1:0]   above_q;
  logic [Reqs-1:0]   req;
  logic [2*Reqs-1:0] doubled;
  logic [2*Reqs-1:0] first;
  logic [Reqs-1:0]   pick;
  logic [Reqs-1:0]   after_pick;

  assign req = {queue_valid_i, in_req_i};
  assign doubled = {req, req & above_q};
  assign first = doubled & ~any_below(doubled);
  assign pick = first[Reqs-1:0] | first[2*Reqs-1:Reqs];
  assign after_pick = Reqs'(any_below({{Reqs{1'b0}}, pick}));

  // GRANTS
  // The pick is made from flops alone; open_i and the pending funnel records
  // only gate it at the end.
  logic            ord_en;
  logic [Reqs-1:0] ord_grant;
  logic            any_grant;

  assign start_grant_o = start_pend_i;
  assign cap_grant_o = cap_pend_i && !start_pend_i;
  assign stop_grant_o = stop_pend_i && !start_pend_i && !cap_pend_i;
  assign ord_en = open_i && !start_pend_i && !cap_pend_i && !stop_pend_i;
  assign ord_grant = pick & {Reqs{ord_en}};

  assign in_grant_o = ord_grant[Inputs-1:0];
  assign queue_pop_o = ord_grant[QueueReq];
  assign ord_grant_o = |ord_grant;
  assign any_grant = start_pend_i || cap_pend_i || stop_pend_i || ord_grant_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      above_q <= '0;
    end else if (arm_i) begin
      above_q <= '0;
    end else if (ord_grant_o) begin
      above_q <= after_pick;
    end
  end

  // ENTRIES OF EVERY SOURCE
  logic [Sources-1:0][EntryW-1:0] src_entry;
  logic [Sources-1:0]             src_sel;

  function automatic trig_rec_t trig_record(trig_evt_t evt, logic capture);
    trig_rec_t rec;
    rec            = '0;
    rec.capture    = capture;
    rec.source     = evt.source;
    rec.channels   = evt.channels;
    rec.time_stamp = evt.time_stamp;
    return rec;
  endfunction

  function automatic entry_t funnel_entry(entry_kind_e kind, logic [RecW-1:0] rec);
    entry_t entry;
    entry          = '0;
    entry.tag.kind = kind;
    entry.rec      = rec;
    return entry;
  endfunction

  for (genvar n = 0; n < Inputs; n++) begin : g_in_entry
    entry_t entry;

    always_comb begin
      entry          = '0;
      entry.tag.kind = KindMonitor;
      entry.tag.old  = in_head_old_i[n];
      entry.tag.src  = InputW'(n);
      entry.rec      = in_head_i[n];
    end

    assign src_entry[n] = entry;
  end

  assign src_entry[QueueReq] = funnel_entry(KindTrigger, trig_record(queue_head_i, 1'b0));
  assign src_entry[SrcCap] = funnel_entry(KindTrigger, trig_record(cap_evt_i, 1'b1));
  assign src_entry[SrcStart] = funnel_entry(KindStart, start_rec_i);
  assign src_entry[SrcStop] = funnel_entry(KindStop, stop_rec_i);

  assign src_sel = {stop_grant_o, start_grant_o, cap_grant_o, ord_grant};

  // WRITE REGISTER
  // One-hot AND-OR of every source, the widest path of the block.
  logic [EntryW-1:0] wr_entry_d;
  logic              wr_valid_q;
  entry_t            wr_entry_q;

  always_comb begin
    wr_entry_d = '0;
    for (int s = 0; s < Sources; s++) begin
      wr_entry_d |= src_entry[s] & {EntryW{src_sel[s]}};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_valid_q <= 1'b0;
    end else begin
      wr_valid_q <= any_grant;
    end
  end

  always_ff @(posedge clk_i) begin
    if (any_grant) begin
      wr_entry_q <= wr_entry_d;
    end
  end

  assign wr_valid_o = wr_valid_q;
  assign wr_entry_o = wr_entry_q;

  // ASSERTIONS
  `GZ_ASSERT(a_grant_onehot, $onehot0(src_sel))
  `GZ_ASSERT(a_grant_any, any_grant == (src_sel != '0))
  `GZ_ASSERT(a_in_grant_req, (in_grant_o & ~in_req_i) == '0)
  `GZ_ASSERT(a_pop_valid, queue_pop_o |-> queue_valid_i)
  `GZ_ASSERT(a_ord_open, ord_grant_o |-> ord_en)
  `GZ_ASSERT(a_ord_busy, ord_en && req != '0 |-> ord_grant_o)
  `GZ_ASSERT(a_records_first, start_pend_i || cap_pend_i || stop_pend_i |-> !ord_grant_o)
  `GZ_ASSERT(a_arm_idle, arm_i |-> !any_grant)
  `GZ_ASSERT(a_pick_onehot, $onehot0(pick) && ((pick != '0) == (req != '0)))
  `GZ_ASSERT(a_above_shape, !above_q[0] && (above_q[Reqs-2:0] & ~above_q[Reqs-1:1]) == '0)
  `GZ_ASSERT(a_wr_valid, wr_valid_o == $past(any_grant))
  `GZ_ASSERT_KNOWN_IF(a_grant_known, {src_sel, wr_valid_o}, 1'b1)
  `GZ_ASSERT_KNOWN_IF(a_entry_known, wr_entry_o, wr_valid_o)

  `GZ_COVER(c_wrap, ord_grant_o && (above_q != '0) && ((req & above_q) == '0))
  `GZ_COVER(c_queue_pop, queue_pop_o && in_req_i != '0)
  `GZ_COVER(c_records_block, (start_pend_i || cap_pend_i || stop_pend_i) && open_i && req != '0)

endmodule
