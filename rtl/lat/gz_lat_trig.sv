// Trigger and event unit: sources, trigger handshake, event records and counters.
module gz_lat_trig
  import gz_lat_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         clear_i,
    input  logic         [   NumSrc-1:0] trig_en_i,
    input  logic         [   NumSrc-1:0] evt_en_i,
    input  lat_rsp_res_t                 rsp0_res_i,
    input  lat_rsp_res_t                 rsp1_res_i,
    input  lat_req_res_t                 req_res_i,
    input  logic         [          1:0] slow_i,
    input  logic                         limit_i,
    input  lat_tmo_t                     tmo_i,
    output logic                         trig_o,
    input  logic                         trig_ack_i,
    output logic         [   NumSrc-1:0] src_irq_o,
    output logic                         evt_drop_o,
    output logic                         trig_merged_o,
    output logic         [     CntW-1:0] evt_drops_o,
    output logic         [     CntW-1:0] trig_merges_o,
    input  logic                         stream_en_i,
    output logic                         rec_valid_o,
    input  logic                         rec_ready_i,
    output logic         [     RecW-1:0] rec_data_o,
    output logic                         stream_busy_o,
    input  logic                         evt_pop_i,
    output logic         [EvtLevelW-1:0] evt_level_o,
    output logic         [     RecW-1:0] evt_data_o,
    output logic                         evt_valid_o
);

  `include "gz_assert.svh"

  localparam int unsigned ResPad = StgSrc - StgResult;
  localparam int unsigned CountW = $clog2(NumRec + 1);
  localparam int unsigned NumHs = NumRec - 1;  // rsp0, rsp1 and the request

  // Handshake record before slow and limit are known
  typedef struct packed {
    logic     valid;
    logic     armed;
    lat_rec_t rec;
  } pre_rec_t;

  function automatic pre_rec_t rsp_record(lat_rsp_res_t res, channel_e channel);
    pre_rec_t hs;
    logic     hit;
    hit = res.outcome == RSP_HIT;
    hs = '0;
    hs.valid = res.valid;
    hs.armed = res.valid && res.armed;
    hs.rec.channel = channel;
    hs.rec.sources[SRC_ORPHAN] = res.outcome == RSP_ORPHAN;
    hs.rec.sources[SRC_ERROR] = hit && res.kind == RSP_ERROR;
    if (hit) begin
      hs.rec.opcode = res.opcode;
      hs.rec.cls    = res.cls;
      hs.rec.slot   = res.slot;
    end
    hs.rec.id    = res.id;
    hs.rec.ts    = res.ts[RecTsW-1:0];
    hs.rec.value = res.latency;
    return hs;
  endfunction

  // HANDSHAKE RECORDS
  // Formed from the table results and padded to the stage of slow and limit.
  pre_rec_t [NumHs-1:0] pre;
  pre_rec_t [NumHs-1:0] pre_al;

  assign pre[CH_RSP0] = rsp_record(rsp0_res_i, CH_RSP0);
  assign pre[CH_RSP1] = rsp_record(rsp1_res_i, CH_RSP1);

  always_comb begin
    pre[CH_REQ] = '0;
    pre[CH_REQ].valid = req_res_i.valid;
    pre[CH_REQ].armed = req_res_i.valid && req_res_i.armed;
    pre[CH_REQ].rec.channel = CH_REQ;
    pre[CH_REQ].rec.sources[SRC_DUPLICATE] = req_res_i.outcome == REQ_TAKEOVER
                                             || req_res_i.untracked_dup;
    pre[CH_REQ].rec.sources[SRC_FULL] = req_res_i.outcome == REQ_FULL;
    pre[CH_REQ].rec.opcode = req_res_i.opcode;
    pre[CH_REQ].rec.cls = req_res_i.cls;
    if (req_res_i.outcome != REQ_FULL) begin
      pre[CH_REQ].rec.slot = req_res_i.slot;
    end
    pre[CH_REQ].rec.id = req_res_i.id;
    pre[CH_REQ].rec.ts = req_res_i.ts[RecTsW-1:0];
  end

  gz_delay #(
      .Width ($bits(pre)),
      .Stages(ResPad)
  ) u_res_pad (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (pre),
      .q_o   (pre_al)
  );

  // SOURCES
  logic     [NumRec-1:0][NumSrc-1:0] src;
  lat_rec_t [NumRec-1:0]             rec;
  logic     [NumRec-1:0]             rec_req;
  logic     [NumSrc-1:0]             raised;
  logic                              fire;

  always_comb begin
    for (int ch = 0; ch < NumHs; ch++) begin
      src[ch] = '0;
      if (pre_al[ch].armed) begin
        src[ch][SRC_FULL:0] = pre_al[ch].rec.sources;
      end
      rec[ch] = pre_al[ch].rec;
    end
    src[CH_RSP0][SRC_SLOW]    = pre_al[CH_RSP0].armed && slow_i[0];
    src[CH_RSP1][SRC_SLOW]    = pre_al[CH_RSP1].armed && slow_i[1];
    src[CH_REQ][SRC_LIMIT]    = pre_al[CH_REQ].armed && limit_i;
    src[CH_SCAN]              = '0;
    src[CH_SCAN][SRC_TIMEOUT] = tmo_i.valid && tmo_i.armed;

    rec[CH_SCAN]              = '0;
    rec[CH_SCAN].channel      = CH_SCAN;
    rec[CH_SCAN].opcode       = tmo_i.opcode;
    rec[CH_SCAN].cls          = tmo_i.cls;
    rec[CH_SCAN].slot         = tmo_i.slot;
    rec[CH_SCAN].id           = tmo_i.id;
    rec[CH_SCAN].ts           = tmo_i.ts[RecTsW-1:0];
    rec[CH_SCAN].value        = tmo_i.age;

    raised                    = '0;
    for (int ch = 0; ch < NumRec; ch++) begin
      rec[ch].sources = src[ch][SRC_FULL:0];
      rec_req[ch]     = |(src[ch] & evt_en_i);
      raised |= src[ch];
    end
    fire = |(raised & trig_en_i);
  end

  // MERGE STAGE
  logic [NumRec-1:0]           rec_req_q;
  logic [NumRec-1:0][RecW-1:0] rec_q;
  logic [NumSrc-1:0]           raised_q;
  logic                        fire_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_req_q <= '0;
      raised_q  <= '0;
      fire_q    <= 1'b0;
    end else begin
      rec_req_q <= rec_req;
      raised_q  <= raised;
      fire_q    <= fire;
    end
  end

  always_ff @(posedge clk_i) begin
    rec_q <= rec;
  end

  assign src_irq_o = raised_q;

  // TRIGGER HANDSHAKE
  logic chan_free;
  logic merge;
  logic trig_d;
  logic trig_q;

  assign chan_free = !trig_q && !trig_ack_i;
  assign merge = fire_q && !chan_free;

  always_comb begin
    if (trig_q) begin
      trig_d = !trig_ack_i;
    end else begin
      trig_d = fire_q && chan_free;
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
  assign trig_merged_o = merge;

  // EVENT FIFO
  logic [CountW-1:0] drops;

  gz_lat_evfifo u_evfifo (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .wr_valid_i   (rec_req_q),
      .wr_data_i    (rec_q),
      .wr_drops_o   (drops),
      .stream_en_i  (stream_en_i),
      .rec_valid_o  (rec_valid_o),
      .rec_ready_i  (rec_ready_i),
      .rec_data_o   (rec_data_o),
      .stream_busy_o(stream_busy_o),
      .evt_pop_i    (evt_pop_i),
      .evt_level_o  (evt_level_o),
      .evt_data_o   (evt_data_o),
      .evt_valid_o  (evt_valid_o)
  );

  assign evt_drop_o = drops != '0;

  // COUNTERS
  logic [CntW-1:0] drops_q;
  logic [CntW-1:0] merges_q;
  logic [  CntW:0] drops_sum;

  assign drops_sum = {1'b0, drops_q} + (CntW + 1)'(drops);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drops_q  <= '0;
      merges_q <= '0;
    end else if (clear_i) begin
      drops_q  <= '0;
      merges_q <= '0;
    end else begin
      drops_q <= drops_sum[CntW] ? CntMax : drops_sum[CntW-1:0];
      if (merge && merges_q != CntMax) begin
        merges_q <= merges_q + 1'b1;
      end
    end
  end

  assign evt_drops_o   = drops_q;
  assign trig_merges_o = merges_q;

  // UNUSED
  logic unused_fields;
  assign unused_fields = ^{
      rsp0_res_i.ts[TsW-1:RecTsW],
      rsp1_res_i.ts[TsW-1:RecTsW],
      req_res_i.ts[TsW-1:RecTsW],
      req_res_i.old_cls,
      tmo_i.ts[TsW-1:RecTsW]
  };

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [1:0] rsp_done;  // a completion of a slot, the only result with a latency

  assign rsp_done[0] = rsp0_res_i.outcome == RSP_HIT && rsp0_res_i.kind inside {RSP_DONE, RSP_ERROR};
  assign rsp_done[1] = rsp1_res_i.outcome == RSP_HIT && rsp1_res_i.kind inside {RSP_DONE, RSP_ERROR};
`endif

  `GZ_ASSERT_INIT(a_stage_order, StgResult < StgSrc && StgSrc + 2 == StgTrig)
  `GZ_ASSERT_INIT(a_record_width, $bits(lat_rec_t) == RecW)
  `GZ_ASSERT_INIT(a_channel_order, CH_RSP0 == 0 && CH_RSP1 == 1 && CH_REQ == 2 && CH_SCAN == 3)

  // inputs
  `GZ_ASSERT(a_slow_rsp0, slow_i[0] |-> pre_al[CH_RSP0].valid)
  `GZ_ASSERT(a_slow_rsp1, slow_i[1] |-> pre_al[CH_RSP1].valid)
  `GZ_ASSERT(a_limit_req, limit_i |-> pre_al[CH_REQ].valid && !pre_al[CH_REQ].rec.sources[SRC_FULL])
  `GZ_ASSERT(a_latency_rsp0, rsp0_res_i.valid && rsp0_res_i.latency != '0 |-> rsp_done[0])
  `GZ_ASSERT(a_latency_rsp1, rsp1_res_i.valid && rsp1_res_i.latency != '0 |-> rsp_done[1])
  `GZ_ASSERT_KNOWN_IF(a_tmo_known, tmo_i, tmo_i.valid)
  `GZ_ASSERT_KNOWN_IF(a_valid_known, {rsp0_res_i.valid, rsp1_res_i.valid, req_res_i.valid,
                                      tmo_i.valid, slow_i, limit_i}, 1'b1)

  // records
  `GZ_ASSERT(a_record_has_source, rec_req_q[CH_SCAN] |-> raised_q[SRC_TIMEOUT])
  `GZ_ASSERT_KNOWN_IF(a_rec_known, rec_q[CH_RSP0], rec_req_q[CH_RSP0])

  // trigger
  `GZ_ASSERT(a_trig_scheduled, $rose(trig_o) |-> $past(fire_q && chan_free))
  `GZ_ASSERT(a_trig_holds, trig_o && !trig_ack_i |=> trig_o)
  `GZ_ASSERT(a_trig_falls, trig_o && trig_ack_i |=> !trig_o)
  `GZ_ASSERT(a_trig_free_fires, fire_q && chan_free |=> $rose(trig_o))
  `GZ_ASSERT(a_merge_busy, merge |-> trig_q || trig_ack_i)
  `GZ_ASSERT_KNOWN_IF(a_trig_known, trig_o, 1'b1)

  // counters
  `GZ_ASSERT(a_drops_count, !clear_i && drops != '0 && drops_q != CntMax |=> drops_q != '0)
  `GZ_ASSERT(a_merge_counts, !clear_i && merge && merges_q != CntMax |=> $changed(merges_q))

  `GZ_COVER(c_merge, merge)
  `GZ_COVER(c_four_records, &rec_req_q)
  `GZ_COVER(c_drop, evt_drop_o)
  `GZ_COVER(c_clear_merge, clear_i && merge)
  `GZ_COVER(c_ack_early, !trig_o && trig_ack_i && fire_q)

endmodule
