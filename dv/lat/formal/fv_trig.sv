// Harness for the trigger handshake and counters of gz_lat_trig, with its own model of a fire.
module fv_trig
  import gz_lat_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input logic [63:0] free_i
);

  `include "gz_assert.svh"

  localparam int unsigned CountW = $clog2(NumRec + 1);
  localparam int unsigned LateLag = StgSrc - StgResult;  // results to slow, limit and timeout
  localparam int unsigned KillW = StgTrig + 1;  // CLEAR edges that keep a count out

  logic                         clear;
  logic         [   NumSrc-1:0] trig_en;
  logic         [   NumSrc-1:0] evt_en;
  lat_rsp_res_t                 rsp0_res;
  lat_rsp_res_t                 rsp1_res;
  lat_req_res_t                 req_res;
  logic         [          1:0] slow;
  logic                         limit;
  lat_tmo_t                     tmo;
  logic                         trig;
  logic                         trig_ack;
  logic         [   NumSrc-1:0] src_irq;
  logic                         evt_drop;
  logic                         trig_merged;
  logic         [     CntW-1:0] evt_drops;
  logic         [     CntW-1:0] trig_merges;
  logic                         rec_valid;
  logic                         evt_valid;
  logic                         stream_busy;
  logic         [EvtLevelW-1:0] evt_level;

  // RESULTS
  // Slow, limit and the timeout follow the results by their stage lag; slow
  // and limit are only given for a result that can carry them.
  logic         [  LateLag-1:0] rsp0_valid_q;
  logic         [  LateLag-1:0] rsp1_valid_q;
  logic         [  LateLag-1:0] req_slot_q;  // a request that took a slot

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp0_valid_q <= '0;
      rsp1_valid_q <= '0;
      req_slot_q   <= '0;
    end else begin
      rsp0_valid_q <= {rsp0_valid_q[LateLag-2:0], rsp0_res.valid};
      rsp1_valid_q <= {rsp1_valid_q[LateLag-2:0], rsp1_res.valid};
      req_slot_q   <= {req_slot_q[LateLag-2:0], req_res.valid && req_res.outcome != REQ_FULL};
    end
  end

  always_comb begin
    rsp0_res              = '0;
    rsp0_res.valid        = free_i[0];
    rsp0_res.armed        = free_i[1];
    rsp0_res.kind         = rsp_kind_e'(free_i[3:2]);
    rsp0_res.outcome      = rsp_outcome_e'(free_i[5:4]);

    rsp1_res              = '0;
    rsp1_res.valid        = free_i[6];
    rsp1_res.armed        = free_i[7];
    rsp1_res.kind         = rsp_kind_e'(free_i[9:8]);
    rsp1_res.outcome      = rsp_outcome_e'(free_i[11:10]);

    req_res               = '0;
    req_res.valid         = free_i[12];
    req_res.armed         = free_i[13];
    req_res.outcome       = req_outcome_e'({free_i[15] && free_i[14], free_i[14] && !free_i[15]});
    req_res.untracked_dup = free_i[16];

    slow[0]               = rsp0_valid_q[LateLag-1] && free_i[17];
    slow[1]               = rsp1_valid_q[LateLag-1] && free_i[18];
    limit                 = req_slot_q[LateLag-1] && free_i[19];

    tmo                   = '0;
    tmo.valid             = free_i[20];
    tmo.armed             = free_i[21];
  end

  // Enables change only at rare edges, as at an ARM.
  logic [NumSrc-1:0] trig_en_q;
  logic [NumSrc-1:0] evt_en_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trig_en_q <= SrcAll;
      evt_en_q  <= SrcAll;
    end else if (&free_i[26:22]) begin
      trig_en_q <= free_i[33:27];
      evt_en_q  <= free_i[40:34];
    end
  end

  // EVT_POP follows the register file's rules, at most one in two cycles.
  logic evt_pop;
  logic evt_pop_q;

  assign evt_pop = free_i[49] && !evt_pop_q && !free_i[47] && !stream_busy && evt_level != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_pop_q <= 1'b0;
    end else begin
      evt_pop_q <= evt_pop;
    end
  end

  assign trig_en  = trig_en_q;
  assign evt_en   = evt_en_q;
  assign trig_ack = free_i[41];
  assign clear    = &free_i[46:42];

  gz_lat_trig u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear),
      .trig_en_i    (trig_en),
      .evt_en_i     (evt_en),
      .rsp0_res_i   (rsp0_res),
      .rsp1_res_i   (rsp1_res),
      .req_res_i    (req_res),
      .slow_i       (slow),
      .limit_i      (limit),
      .tmo_i        (tmo),
      .trig_o       (trig),
      .trig_ack_i   (trig_ack),
      .src_irq_o    (src_irq),
      .evt_drop_o   (evt_drop),
      .trig_merged_o(trig_merged),
      .evt_drops_o  (evt_drops),
      .trig_merges_o(trig_merges),
      .stream_en_i  (free_i[47]),
      .rec_valid_o  (rec_valid),
      .rec_ready_i  (free_i[48]),
      .rec_data_o   (),
      .stream_busy_o(stream_busy),
      .evt_pop_i    (evt_pop),
      .evt_level_o  (evt_level),
      .evt_data_o   (),
      .evt_valid_o  (evt_valid)
  );

  // SOURCE MODEL
  // Armed results raise their sources. Slow, limit and the timeout join them
  // LateLag edges later, the set fires at the next edge, and trig_o follows
  // at the edge after.
  logic [ NumSrc-1:0]             early;
  logic [LateLag-1:0][NumSrc-1:0] early_q;
  logic [ NumSrc-1:0]             raised;
  logic                           fire;

  function automatic logic [NumSrc-1:0] rsp_sources(input lat_rsp_res_t res);
    logic [NumSrc-1:0] sources;
    logic              armed;
    armed = res.valid && res.armed;
    sources = '0;
    sources[SRC_ORPHAN] = armed && res.outcome == RSP_ORPHAN;
    sources[SRC_ERROR] = armed && res.outcome == RSP_HIT && res.kind == RSP_ERROR;
    return sources;
  endfunction

  always_comb begin
    early = rsp_sources(rsp0_res) | rsp_sources(rsp1_res);
    early[SRC_DUPLICATE] = req_res.valid && req_res.armed
                           && (req_res.outcome == REQ_TAKEOVER || req_res.untracked_dup);
    early[SRC_FULL] = req_res.valid && req_res.armed && req_res.outcome == REQ_FULL;
  end

  logic [LateLag-1:0] rsp0_armed_q;
  logic [LateLag-1:0] rsp1_armed_q;
  logic [LateLag-1:0] req_armed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      early_q      <= '0;
      rsp0_armed_q <= '0;
      rsp1_armed_q <= '0;
      req_armed_q  <= '0;
    end else begin
      early_q      <= {early_q[LateLag-2:0], early};
      rsp0_armed_q <= {rsp0_armed_q[LateLag-2:0], rsp0_res.valid && rsp0_res.armed};
      rsp1_armed_q <= {rsp1_armed_q[LateLag-2:0], rsp1_res.valid && rsp1_res.armed};
      req_armed_q  <= {req_armed_q[LateLag-2:0], req_res.valid && req_res.armed};
    end
  end

  always_comb begin
    raised = early_q[LateLag-1];
    raised[SRC_SLOW] = slow[0] && rsp0_armed_q[LateLag-1] || slow[1] && rsp1_armed_q[LateLag-1];
    raised[SRC_LIMIT] = limit && req_armed_q[LateLag-1];
    raised[SRC_TIMEOUT] = tmo.valid && tmo.armed;
  end

  assign fire = |(raised & trig_en);

  // TRIGGER MODEL
  logic              fire_q;
  logic [NumSrc-1:0] raised_q;
  logic              busy;
  logic              merge;
  logic              trig_next;
  logic              trig_expect_q;

  assign busy      = trig || trig_ack;
  assign merge     = fire_q && busy;
  assign trig_next = trig ? !trig_ack : fire_q && !trig_ack;

  // COUNTER MODEL
  // A merge or drop at an edge belongs to handshakes StgTrig edges back, and a
  // CLEAR at any edge from theirs to this one keeps it out.
  logic [StgTrig-1:0] clear_q;
  logic               kill;
  logic [   CntW-1:0] merges_q;
  logic [   CntW-1:0] drops_q;
  logic [   CntW-1:0] drops_room;
  logic [ CountW-1:0] drops;

  assign drops      = u_dut.drops;
  assign kill       = clear || (|clear_q);
  assign drops_room = CntMax - drops_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fire_q        <= 1'b0;
      raised_q      <= '0;
      trig_expect_q <= 1'b0;
      clear_q       <= '0;
      merges_q      <= '0;
      drops_q       <= '0;
    end else begin
      fire_q        <= fire;
      raised_q      <= raised;
      trig_expect_q <= trig_next;
      clear_q       <= {clear_q[StgTrig-2:0], clear};
      if (clear) begin
        merges_q <= '0;
        drops_q  <= '0;
      end else if (!kill) begin
        if (merge && merges_q != CntMax) begin
          merges_q <= merges_q + 1'b1;
        end
        drops_q <= (CntW'(drops) > drops_room) ? CntMax : drops_q + CntW'(drops);
      end
    end
  end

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

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      p_trig : assert (trig == trig_expect_q);
      p_merge : assert (trig_merged == merge);
      p_src_irq : assert (src_irq == raised_q);
      p_merged_count : assert (trig_merges == merges_q);
      p_drop_flag : assert (evt_drop == (drops != '0));
      p_drop_count : assert (evt_drops == drops_q);
    end
  end
`endif

  // SIMULATION FORM
  `GZ_ASSERT(a_rise_when_free, fire_q && !trig && !trig_ack |=> $rose(trig))
  `GZ_ASSERT(a_rise_only_on_fire, $rose(trig) |-> $past(fire_q && !trig_ack))
  `GZ_ASSERT(a_trig_holds, trig && !trig_ack |=> trig)
  `GZ_ASSERT(a_trig_falls, trig && trig_ack |=> !trig)
  `GZ_ASSERT(a_ack_blocks, !trig && trig_ack |=> !trig)
  `GZ_ASSERT(a_merge, trig_merged == (fire_q && (trig || trig_ack)))
  `GZ_ASSERT(a_src_irq, src_irq == raised_q)
  `GZ_ASSERT(a_merged_count, trig_merges == merges_q)
  `GZ_ASSERT(a_drop_flag, evt_drop == (drops != '0))
  `GZ_ASSERT(a_drop_count, evt_drops == drops_q)
  `GZ_COVER(c_rise, $rose(trig))
  `GZ_COVER(c_merge_on_trig, merge && trig)
  `GZ_COVER(c_merge_on_ack, merge && !trig)
  `GZ_COVER(c_merge_killed, merge && kill && !clear)
  `GZ_COVER(c_drop, drops != '0 && !kill)
  `GZ_COVER(c_timeout_fire, fire && raised == (NumSrc'(1) << SRC_TIMEOUT))

endmodule
