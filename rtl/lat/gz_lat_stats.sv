// Outstanding counts, per-class statistics, block counters and latency histograms.
module gz_lat_stats
  import gz_lat_pkg::*;
#(
    parameter int unsigned Slots = 256
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          clear_i,
    input  run_state_e                    run_state_i,
    input  class_cfg_t     [ Classes-1:0] cls_cfg_i,
    input  lat_count_upd_t                count_upd_i,
    input  lat_rsp_res_t                  rsp0_res_i,
    input  lat_rsp_res_t                  rsp1_res_i,
    input  lat_req_res_t                  req_res_i,
    input  lat_tmo_t                      tmo_i,
    output logic           [         1:0] slow_o,
    output logic                          limit_o,
    output lat_stat_t      [ Classes-1:0] class_stat_o,
    output lat_stat_t                     total_stat_o,
    output lat_block_cnt_t                block_cnt_o,
    input  logic                          hist_rd_i,
    input  logic           [HistIdxW-1:0] hist_idx_i,
    output logic           [    CntW-1:0] hist_rdata_o
);

  `include "gz_assert.svh"

  // Edges from a handshake, or a timeout compare, to the cycle its result
  // reaches this unit. A CLEAR at any of them or later drops it.
  localparam int unsigned RspKillW = StgResult + 1;
  localparam int unsigned TmoKillW = StgSrc + 1;

  typedef struct packed {
    logic              live;       // armed and not dropped by a CLEAR
    logic              done;       // slot hit with DONE or ERROR
    logic              error;
    logic              retry;
    logic              orphan;
    logic              stale;
    logic              unmatched;
    logic [ClassW-1:0] cls;
    logic [StampW-1:0] latency;
  } rsp_evt_t;

  typedef struct packed {
    logic              live;
    logic              taken;     // allocation or takeover
    logic              takeover;
    logic              dup;       // takeover or untracked duplicate
    logic              full;
    logic [ClassW-1:0] cls;
    logic [ClassW-1:0] old_cls;
  } req_evt_t;

  typedef struct packed {
    logic              live;
    logic [ClassW-1:0] cls;
    logic              linear;
    logic              below;   // linear mode, latency under the base
    logic [StampW-1:0] value;   // latency, or its distance from the base, shifted
  } bin_prep_t;

  typedef struct packed {
    logic                valid;
    logic [HistIdxW-1:0] idx;
  } bin_inc_t;

  // Increments of one class, or of the block total, at one edge
  typedef struct packed {
    logic [1:0]      done;       // completions of rsp0 and rsp1
    logic [1:0]      errors;
    logic [1:0]      retries;
    logic            abandoned;
    logic            request;
    logic [StampW:0] lat_sum;
  } stat_inc_t;

  typedef struct packed {
    logic       untracked;
    logic       duplicates;
    logic [1:0] orphans;
    logic [1:0] stale;
    logic [1:0] unmatched;
    logic       timeout;
  } block_inc_t;

  // SATURATING ADDS
  function automatic logic [BigW-1:0] big_add(input logic [BigW-1:0] value, input logic [1:0] inc);
    logic [BigW:0] sum;
    sum = {1'b0, value} + (BigW + 1)'(inc);
    return sum[BigW] ? BigMax : sum[BigW-1:0];
  endfunction

  function automatic logic [CntW-1:0] cnt_add(input logic [CntW-1:0] value, input logic [1:0] inc);
    logic [CntW:0] sum;
    sum = {1'b0, value} + (CntW + 1)'(inc);
    return sum[CntW] ? CntMax : sum[CntW-1:0];
  endfunction

  // The sum is a carry select: the low half takes the add, and the high half
  // picks itself, plus one or plus two, so no carry ripples through 64 bits.
  function automatic logic [SumW-1:0] sum_add(input logic [SumW-1:0] value,
                                              input logic [StampW:0] inc);
    logic [     StampW+1:0] low;
    logic [  SumW-StampW:0] high1;
    logic [  SumW-StampW:0] high2;
    logic [SumW-StampW-1:0] high;
    high  = value[SumW-1:StampW];
    low   = {2'b00, value[StampW-1:0]} + {1'b0, inc};
    high1 = {1'b0, high} + (SumW - StampW + 1)'(1);
    high2 = {1'b0, high} + (SumW - StampW + 1)'(2);
    case (low[StampW+1:StampW])
      2'd0:    return {high, low[StampW-1:0]};
      2'd1:    return high1[SumW-StampW] ? SumMax : {high1[SumW-StampW-1:0], low[StampW-1:0]};
      default: return high2[SumW-StampW] ? SumMax : {high2[SumW-StampW-1:0], low[StampW-1:0]};
    endcase
  endfunction

  // CLEAR HISTORY
  // Bit 0 is a CLEAR at the last edge, bit k one at k edges before it.
  logic [TmoKillW-1:0] clear_hist_q;
  logic                rsp_kill;
  logic                tmo_kill;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_hist_q <= '0;
    end else begin
      clear_hist_q <= {clear_hist_q[TmoKillW-2:0], clear_i};
    end
  end

  assign rsp_kill = clear_i || (|clear_hist_q[RspKillW-1:0]);
  assign tmo_kill = clear_i || (|clear_hist_q);

  // OUTSTANDING COUNTS (StgCount)
  logic [Classes-1:0][OutW-1:0] out_q;
  logic [Classes-1:0][OutW-1:0] out_d;
  logic [   OutW-1:0]           total_out_q;
  logic [   OutW-1:0]           total_out_d;
  logic [Classes-1:0][OutW-1:0] hwm_q;
  logic [Classes-1:0][OutW-1:0] hwm_d;
  logic [   OutW-1:0]           total_hwm_q;
  logic [   OutW-1:0]           total_hwm_d;
  logic                         armed_edge;

  assign armed_edge = (run_state_i == ST_ARMED);

  always_comb begin
    for (int c = 0; c < Classes; c++) begin
      logic [1:0] dec;
      logic       inc;
      inc = count_upd_i.alloc && (count_upd_i.cls == ClassW'(c));
      dec = 2'(count_upd_i.retire0 && (count_upd_i.cls0 == ClassW'(c)))
          + 2'(count_upd_i.retire1 && (count_upd_i.cls1 == ClassW'(c)))
          + 2'(count_upd_i.takeover && (count_upd_i.old_cls == ClassW'(c)));
      out_d[c] = out_q[c] + OutW'(inc) - OutW'(dec);
      if (clear_i) begin
        hwm_d[c] = out_d[c];
      end else if (armed_edge && (out_d[c] > hwm_q[c])) begin
        hwm_d[c] = out_d[c];
      end else begin
        hwm_d[c] = hwm_q[c];
      end
    end

    total_out_d = total_out_q
                + OutW'(count_upd_i.alloc && !count_upd_i.takeover)
                - OutW'(count_upd_i.retire0)
                - OutW'(count_upd_i.retire1);
    if (clear_i) begin
      total_hwm_d = total_out_d;
    end else if (armed_edge && (total_out_d > total_hwm_q)) begin
      total_hwm_d = total_out_d;
    end else begin
      total_hwm_d = total_hwm_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q       <= '0;
      total_out_q <= '0;
      hwm_q       <= '0;
      total_hwm_q <= '0;
    end else begin
      out_q       <= out_d;
      total_out_q <= total_out_d;
      hwm_q       <= hwm_d;
      total_hwm_q <= total_hwm_d;
    end
  end

  // LIMIT (StgCount to StgSrc)
  logic [OutW-1:0] limit_cfg;
  logic            limit_cross;

  assign limit_cfg = cls_cfg_i[count_upd_i.cls].limit;
  assign limit_cross = count_upd_i.alloc
                    && (out_d[count_upd_i.cls] > limit_cfg)
                    && !(out_q[count_upd_i.cls] > limit_cfg);

  gz_delay #(
      .Width (1),
      .Stages(StgSrc - StgDecide)
  ) u_limit_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (limit_cross),
      .q_o   (limit_o)
  );

  // STAGE 5: RESULT DECODE
  // The slot, opcode, ID and timestamp serve the trigger unit.
  // verilator lint_off UNUSEDSIGNAL
  function automatic rsp_evt_t rsp_decode(input lat_rsp_res_t res, input logic kill);
    rsp_evt_t evt;
    logic     hit;
    hit = res.valid && (res.outcome == RSP_HIT);
    evt.live = res.valid && res.armed && !kill;
    evt.done = hit && ((res.kind == RSP_DONE) || (res.kind == RSP_ERROR));
    evt.error = hit && (res.kind == RSP_ERROR);
    evt.retry = hit && (res.kind == RSP_RETRY);
    evt.orphan = res.valid && (res.outcome == RSP_ORPHAN);
    evt.stale = res.valid && (res.outcome == RSP_STALE);
    evt.unmatched = res.valid && (res.outcome == RSP_UNTRACKED) && (res.kind != RSP_PROGRESS);
    evt.cls = res.cls;
    evt.latency = res.latency;
    return evt;
  endfunction

  function automatic req_evt_t req_decode(input lat_req_res_t res, input logic kill);
    req_evt_t evt;
    evt.live = res.valid && res.armed && !kill;
    evt.taken = res.valid && ((res.outcome == REQ_ALLOC) || (res.outcome == REQ_TAKEOVER));
    evt.takeover = res.valid && (res.outcome == REQ_TAKEOVER);
    evt.dup = evt.takeover || (res.valid && res.untracked_dup);
    evt.full = res.valid && (res.outcome == REQ_FULL);
    evt.cls = res.cls;
    evt.old_cls = res.old_cls;
    return evt;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  rsp_evt_t [1:0] rsp5_q;
  req_evt_t       req5_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp5_q <= '0;
      req5_q <= '0;
    end else begin
      rsp5_q[0] <= rsp_decode(rsp0_res_i, rsp_kill);
      rsp5_q[1] <= rsp_decode(rsp1_res_i, rsp_kill);
      req5_q    <= req_decode(req_res_i, rsp_kill);
    end
  end

  // SLOW (StgSrc)
  // Raw flags for the trigger unit, which applies the armed state itself.
  logic [1:0] slow_d;
  logic [1:0] slow_q;

  always_comb begin
    for (int i = 0; i < 2; i++) begin
      slow_d[i] = rsp5_q[i].done && (rsp5_q[i].latency > cls_cfg_i[rsp5_q[i].cls].slow);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slow_q <= '0;
    end else begin
      slow_q <= slow_d;
    end
  end

  assign slow_o = slow_q;

  // STAGE 6: DELAY AND BIN SHIFT
  rsp_evt_t  [1:0] rsp6_q;
  req_evt_t        req6_q;
  bin_prep_t [1:0] prep_d;
  bin_prep_t [1:0] prep6_q;

  always_comb begin
    for (int i = 0; i < 2; i++) begin
      logic              linear;
      logic [ShiftW-1:0] shift;
      logic [  StampW:0] offset;
      linear = cls_cfg_i[rsp5_q[i].cls].bin_linear;
      shift = cls_cfg_i[rsp5_q[i].cls].bin_shift;
      offset = {1'b0, rsp5_q[i].latency} - {1'b0, cls_cfg_i[rsp5_q[i].cls].bin_base};
      prep_d[i].live = rsp5_q[i].live && rsp5_q[i].done && !clear_i;
      prep_d[i].cls = rsp5_q[i].cls;
      prep_d[i].linear = linear;
      prep_d[i].below = linear && offset[StampW];
      if (linear) begin
        prep_d[i].value = offset[StampW-1:0] >> shift;
      end else begin
        prep_d[i].value = rsp5_q[i].latency >> shift;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp6_q  <= '0;
      req6_q  <= '0;
      prep6_q <= '0;
    end else begin
      rsp6_q <= rsp5_q;
      req6_q <= req5_q;
      for (int i = 0; i < 2; i++) begin
        rsp6_q[i].live <= rsp5_q[i].live && !clear_i;
      end
      req6_q.live <= req5_q.live && !clear_i;
      prep6_q <= prep_d;
    end
  end

  // STAGE 7: INCREMENTS AND BIN INDEX
  // Both completions of an edge can fall into one class. Their sum, the
  // smaller and the larger, and the increment of every class are registered
  // here, so the accumulate edge has only the adds.
  stat_inc_t  [Classes-1:0]             cls_inc_d;
  stat_inc_t  [Classes-1:0]             cls_inc7_q;
  stat_inc_t                            total_inc_d;
  stat_inc_t                            total_inc7_q;
  block_inc_t                           block_inc_d;
  block_inc_t                           block_inc7_q;
  logic       [        1:0]             done6;
  logic       [   StampW:0]             pair_sum;
  logic       [ StampW-1:0]             pair_min;
  logic       [ StampW-1:0]             pair_max;
  logic       [        1:0][StampW-1:0] lat7_q;
  logic       [ StampW-1:0]             pair_min7_q;
  logic       [ StampW-1:0]             pair_max7_q;
  bin_inc_t   [        1:0]             bin_d;
  bin_inc_t   [        1:0]             bin7_q;

  function automatic logic [StampW:0] pick_sum(
      input logic [1:0] hit, input logic [1:0][StampW-1:0] lat, input logic [StampW:0] pair);
    case (hit)
      2'b01:   return {1'b0, lat[0]};
      2'b10:   return {1'b0, lat[1]};
      2'b11:   return pair;
      default: return '0;
    endcase
  endfunction

  function automatic logic [StampW-1:0] pick_one(
      input logic [1:0] hit, input logic [1:0][StampW-1:0] lat, input logic [StampW-1:0] pair);
    case (hit)
      2'b01:   return lat[0];
      2'b10:   return lat[1];
      default: return pair;
    endcase
  endfunction

  always_comb begin
    logic [1:0][StampW-1:0] lat6;
    logic [1:0]             error6;
    logic [1:0]             retry6;
    logic                   req_live6;

    for (int i = 0; i < 2; i++) begin
      lat6[i]   = rsp6_q[i].latency;
      done6[i]  = rsp6_q[i].live && rsp6_q[i].done && !clear_i;
      error6[i] = rsp6_q[i].live && rsp6_q[i].error && !clear_i;
      retry6[i] = rsp6_q[i].live && rsp6_q[i].retry && !clear_i;
    end
    req_live6 = req6_q.live && !clear_i;

    pair_sum  = {1'b0, lat6[0]} + {1'b0, lat6[1]};
    pair_min  = (lat6[0] < lat6[1]) ? lat6[0] : lat6[1];
    pair_max  = (lat6[0] < lat6[1]) ? lat6[1] : lat6[0];

    for (int c = 0; c < Classes; c++) begin
      for (int i = 0; i < 2; i++) begin
        cls_inc_d[c].done[i] = done6[i] && (rsp6_q[i].cls == ClassW'(c));
      end
      cls_inc_d[c].errors = 2'(error6[0] && (rsp6_q[0].cls == ClassW'(c)))
                          + 2'(error6[1] && (rsp6_q[1].cls == ClassW'(c)));
      cls_inc_d[c].retries = 2'(retry6[0] && (rsp6_q[0].cls == ClassW'(c)))
                           + 2'(retry6[1] && (rsp6_q[1].cls == ClassW'(c)));
      cls_inc_d[c].abandoned = req_live6 && req6_q.takeover && (req6_q.old_cls == ClassW'(c));
      cls_inc_d[c].request = req_live6 && req6_q.taken && (req6_q.cls == ClassW'(c));
      cls_inc_d[c].lat_sum = pick_sum(cls_inc_d[c].done, lat6, pair_sum);
    end

    total_inc_d.done = done6;
    total_inc_d.errors = 2'(error6[0]) + 2'(error6[1]);
    total_inc_d.retries = 2'(retry6[0]) + 2'(retry6[1]);
    total_inc_d.abandoned = req_live6 && req6_q.dup;
    total_inc_d.request = req_live6 && req6_q.taken;
    total_inc_d.lat_sum = pick_sum(done6, lat6, pair_sum);

    block_inc_d.untracked = req_live6 && req6_q.full;
    block_inc_d.duplicates = req_live6 && req6_q.dup;
    block_inc_d.orphans = '0;
    block_inc_d.stale = '0;
    block_inc_d.unmatched = '0;
    for (int i = 0; i < 2; i++) begin
      logic live;
      live = rsp6_q[i].live && !clear_i;
      block_inc_d.orphans += 2'(live && rsp6_q[i].orphan);
      block_inc_d.stale += 2'(live && rsp6_q[i].stale);
      block_inc_d.unmatched += 2'(live && rsp6_q[i].unmatched);
    end
    block_inc_d.timeout = tmo_i.valid && tmo_i.armed && !tmo_kill;
  end

  always_comb begin
    for (int i = 0; i < 2; i++) begin
      logic [BinW-1:0] bin;
      bin = '0;
      if (prep6_q[i].linear) begin
        if (prep6_q[i].below) begin
          bin = '0;
        end else if (|prep6_q[i].value[StampW-1:BinW]) begin
          bin = BinW'(Bins - 1);
        end else begin
          bin = prep6_q[i].value[BinW-1:0];
        end
      end else begin
        // leading one, plus one, clipped to the last bin
        for (int b = 0; b < Bins - 1; b++) begin
          if (prep6_q[i].value[b]) begin
            bin = BinW'(b + 1);
          end
        end
        if (prep6_q[i].value[StampW-1]) begin
          bin = BinW'(Bins - 1);
        end
      end
      bin_d[i].valid = prep6_q[i].live && !clear_i;
      bin_d[i].idx   = {prep6_q[i].cls, bin};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cls_inc7_q   <= '0;
      total_inc7_q <= '0;
      block_inc7_q <= '0;
      bin7_q       <= '0;
    end else begin
      cls_inc7_q   <= cls_inc_d;
      total_inc7_q <= total_inc_d;
      block_inc7_q <= block_inc_d;
      bin7_q       <= bin_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (|done6) begin
      lat7_q[0]   <= rsp6_q[0].latency;
      lat7_q[1]   <= rsp6_q[1].latency;
      pair_min7_q <= pair_min;
      pair_max7_q <= pair_max;
    end
  end

  // STAGE 8: STATISTICS (StgTrig)
  lat_stat_t      [Classes-1:0] cls_q;
  lat_stat_t      [Classes-1:0] cls_d;
  lat_stat_t                    total_q;
  lat_stat_t                    total_d;
  lat_block_cnt_t               block_q;
  lat_block_cnt_t               block_d;
  lat_stat_t                    stat_zero;

  function automatic lat_stat_t stat_update(
      input lat_stat_t stat, input stat_inc_t inc, input logic [1:0][StampW-1:0] lat,
      input logic [StampW-1:0] lo_pair, input logic [StampW-1:0] hi_pair);
    lat_stat_t next;
    logic [StampW-1:0] lo;
    logic [StampW-1:0] hi;
    lo = pick_one(inc.done, lat, lo_pair);
    hi = pick_one(inc.done, lat, hi_pair);
    next = stat;
    next.compl = big_add(stat.compl, 2'(inc.done[0]) + 2'(inc.done[1]));
    next.lat_sum = sum_add(stat.lat_sum, inc.lat_sum);
    if ((|inc.done) && (lo < stat.lat_min)) begin
      next.lat_min = lo;
    end
    if ((|inc.done) && (hi > stat.lat_max)) begin
      next.lat_max = hi;
    end
    next.errors = cnt_add(stat.errors, inc.errors);
    next.retries = cnt_add(stat.retries, inc.retries);
    next.abandoned = cnt_add(stat.abandoned, 2'(inc.abandoned));
    next.requests = big_add(stat.requests, 2'(inc.request));
    return next;
  endfunction

  always_comb begin
    stat_zero = '0;
    stat_zero.lat_min = StampMax;

    for (int c = 0; c < Classes; c++) begin
      cls_d[c] = stat_update(cls_q[c], cls_inc7_q[c], lat7_q, pair_min7_q, pair_max7_q);
      if (clear_i) begin
        cls_d[c] = stat_zero;
      end
    end

    total_d = stat_update(total_q, total_inc7_q, lat7_q, pair_min7_q, pair_max7_q);
    if (clear_i) begin
      total_d = stat_zero;
    end

    block_d.untracked = cnt_add(block_q.untracked, 2'(block_inc7_q.untracked));
    block_d.duplicates = cnt_add(block_q.duplicates, 2'(block_inc7_q.duplicates));
    block_d.orphans = cnt_add(block_q.orphans, block_inc7_q.orphans);
    block_d.stale = cnt_add(block_q.stale, block_inc7_q.stale);
    block_d.unmatched = cnt_add(block_q.unmatched, block_inc7_q.unmatched);
    block_d.timeouts = cnt_add(block_q.timeouts, 2'(block_inc7_q.timeout));
    if (clear_i) begin
      block_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < Classes; c++) begin
        cls_q[c] <= '0;
        cls_q[c].lat_min <= StampMax;
      end
      total_q <= '0;
      total_q.lat_min <= StampMax;
      block_q <= '0;
    end else begin
      cls_q   <= cls_d;
      total_q <= total_d;
      block_q <= block_d;
    end
  end

  always_comb begin
    for (int c = 0; c < Classes; c++) begin
      class_stat_o[c] = cls_q[c];
      class_stat_o[c].outstanding = out_q[c];
      class_stat_o[c].hwm = hwm_q[c];
    end
    total_stat_o = total_q;
    total_stat_o.outstanding = total_out_q;
    total_stat_o.hwm = total_hwm_q;
  end

  assign block_cnt_o = block_q;

  // HISTOGRAMS
  logic [     1:0][CntW-1:0] hist_data;
  logic                      hist_rd_q;
  logic [  CntW:0]           hist_sum;
  logic [CntW-1:0]           hist_rdata_q;

  for (genvar i = 0; i < 2; i++) begin : g_hist
    gz_lat_hist u_hist (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .clear_i    (clear_i),
        .inc_valid_i(bin7_q[i].valid),
        .inc_idx_i  (bin7_q[i].idx),
        .rd_i       (hist_rd_i),
        .rd_idx_i   (hist_idx_i),
        .rd_data_o  (hist_data[i])
    );
  end

  assign hist_sum = {1'b0, hist_data[0]} + {1'b0, hist_data[1]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hist_rd_q    <= 1'b0;
      hist_rdata_q <= '0;
    end else begin
      hist_rd_q <= hist_rd_i;
      if (hist_rd_q) begin
        hist_rdata_q <= hist_sum[CntW] ? CntMax : hist_sum[CntW-1:0];
      end
    end
  end

  assign hist_rdata_o = hist_rdata_q;

  // UNUSED FIELDS
  logic unused_fields;
  assign unused_fields = count_upd_i.armed ^ (^tmo_i.slot) ^ (^tmo_i.cls) ^ (^tmo_i.opcode)
                       ^ (^tmo_i.id) ^ (^tmo_i.ts) ^ (^tmo_i.age);

  // ASSERTIONS
  `GZ_ASSERT_INIT(a_slots, Slots >= 64 && Slots <= SlotsMax)
  `GZ_ASSERT_INIT(a_big_sat, big_add(BigMax - BigW'(1), 2'd2) == BigMax)
  `GZ_ASSERT_INIT(a_cnt_sat, cnt_add(CntMax - CntW'(1), 2'd2) == CntMax)
  `GZ_ASSERT_INIT(a_sum_sat, sum_add(SumMax - SumW'(5), {1'b1, StampMax}) == SumMax)
  `GZ_ASSERT_INIT(a_sum_exact, sum_add(SumW'(1), {1'b1, StampMax}) == SumW'(2) << StampW)
  `GZ_ASSERT_INIT(a_sum_carry2, sum_add({32'h0000_0005, StampMax}, {1'b1, StampMax}
                  ) == {32'h0000_0007, StampMax - StampW'(1)})
  `GZ_ASSERT_INIT(a_sum_sat1, sum_add({{(SumW - StampW) {1'b1}}, StampW'(0)}, {1'b1, StampW'(0)}
                  ) == SumMax)

  `GZ_ASSERT_KNOWN_IF(a_upd_known, count_upd_i, 1'b1)
  `GZ_ASSERT_KNOWN_IF(a_rsp0_known, {rsp0_res_i.armed, rsp0_res_i.kind, rsp0_res_i.outcome,
                                     rsp0_res_i.cls, rsp0_res_i.latency}, rsp0_res_i.valid)
  `GZ_ASSERT_KNOWN_IF(a_rsp1_known, {rsp1_res_i.armed, rsp1_res_i.kind, rsp1_res_i.outcome,
                                     rsp1_res_i.cls, rsp1_res_i.latency}, rsp1_res_i.valid)
  `GZ_ASSERT_KNOWN_IF(a_req_known, {req_res_i.armed, req_res_i.outcome, req_res_i.cls,
                                    req_res_i.old_cls, req_res_i.untracked_dup}, req_res_i.valid)
  `GZ_ASSERT_KNOWN_IF(a_hist_idx_known, hist_idx_i, hist_rd_i)
  `GZ_ASSERT(a_takeover_alloc, count_upd_i.takeover |-> count_upd_i.alloc)
  `GZ_ASSERT(a_total_bound, total_out_q <= OutW'(Slots))
  `GZ_ASSERT(
      a_total_sum,
      total_out_q == out_q[0] + out_q[1] + out_q[2] + out_q[3] + out_q[4] + out_q[5] + out_q[6] + out_q[7])
  `GZ_ASSERT(
      a_no_underflow,
      total_out_q >= OutW'(count_upd_i.retire0) + OutW'(count_upd_i.retire1) + OutW'(count_upd_i.takeover))
  `GZ_ASSERT(a_hwm_bound, total_hwm_q <= OutW'(Slots))
  `GZ_ASSERT(
      a_latency_nonzero,
      rsp0_res_i.valid && (rsp0_res_i.outcome == RSP_HIT) && ((rsp0_res_i.kind == RSP_DONE) || (rsp0_res_i.kind == RSP_ERROR)) |-> rsp0_res_i.latency != '0)
  `GZ_ASSERT(a_min_max, total_q.compl != '0 |-> total_q.lat_min <= total_q.lat_max)
  `GZ_ASSERT(
      a_class_sum,
      total_inc7_q.lat_sum == cls_inc7_q[0].lat_sum + cls_inc7_q[1].lat_sum + cls_inc7_q[2].lat_sum + cls_inc7_q[3].lat_sum + cls_inc7_q[4].lat_sum + cls_inc7_q[5].lat_sum + cls_inc7_q[6].lat_sum + cls_inc7_q[7].lat_sum)
  `GZ_ASSERT(a_clear_zero, clear_i |=> total_q.compl == '0 && block_q == '0)
  `GZ_ASSERT(a_hist_hold, !hist_rd_q |=> $stable(hist_rdata_o))

  `GZ_COVER(c_same_class, cls_inc7_q[0].done == 2'b11)
  `GZ_COVER(c_limit, limit_cross)
  `GZ_COVER(c_kill, (|clear_hist_q) && rsp0_res_i.valid && rsp0_res_i.armed)
  `GZ_COVER(c_slow_both, slow_q == 2'b11)

endmodule
