// Unit testbench of the statistics unit against a model of the Statistics rules.
module tb_lat_stats;
  import gz_lat_pkg::*;

  localparam int unsigned Slots = 64;
  localparam int unsigned Words = Classes * Bins;
  localparam int unsigned WatchdogCycles = 400000;
  localparam int RspLate = StgResult + 1;  // edges from a handshake to its result here
  localparam int TmoLate = StgSrc + 1;  // edges from a compare to its timeout here
  localparam int UpdLate = StgCount;  // edges from a handshake to its count update
  localparam int HistAge = 17;  // a bin read sees handshakes this many edges back

  typedef struct {
    longint unsigned compl;
    longint unsigned lat_sum;
    longint unsigned lat_min;
    longint unsigned lat_max;
    longint unsigned errors;
    longint unsigned retries;
    longint unsigned abandoned;
    longint unsigned requests;
  } mstat_t;

  typedef struct {
    longint unsigned untracked;
    longint unsigned duplicates;
    longint unsigned orphans;
    longint unsigned stale;
    longint unsigned unmatched;
    longint unsigned timeouts;
  } mblock_t;

  // One update of the statistics, applied at the edge it is keyed by
  typedef struct {
    int           origin;  // handshake edge, or the edge that ends the compare
    lat_rsp_res_t rsp[2];
    lat_req_res_t req;
    logic         tmo;
  } pend_t;

  typedef struct {
    int origin;
    int chan;
    int idx;
  } bin_evt_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int edge_n = 0;  // edges since the end of reset, the current one included
  int errors;
  string test_name;

  always #5 clk = !clk;

  // DUT
  logic                          clear;
  run_state_e                    run_state;
  class_cfg_t     [ Classes-1:0] cls_cfg;
  lat_count_upd_t                count_upd;
  lat_rsp_res_t                  rsp0_res;
  lat_rsp_res_t                  rsp1_res;
  lat_req_res_t                  req_res;
  lat_tmo_t                      tmo;
  logic           [         1:0] slow;
  logic                          limit;
  lat_stat_t      [ Classes-1:0] class_stat;
  lat_stat_t                     total_stat;
  lat_block_cnt_t                block_cnt;
  logic                          hist_rd;
  logic           [HistIdxW-1:0] hist_idx;
  logic           [    CntW-1:0] hist_rdata;

  gz_lat_stats #(
      .Slots(Slots)
  ) u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .clear_i     (clear),
      .run_state_i (run_state),
      .cls_cfg_i   (cls_cfg),
      .count_upd_i (count_upd),
      .rsp0_res_i  (rsp0_res),
      .rsp1_res_i  (rsp1_res),
      .req_res_i   (req_res),
      .tmo_i       (tmo),
      .slow_o      (slow),
      .limit_o     (limit),
      .class_stat_o(class_stat),
      .total_stat_o(total_stat),
      .block_cnt_o (block_cnt),
      .hist_rd_i   (hist_rd),
      .hist_idx_i  (hist_idx),
      .hist_rdata_o(hist_rdata)
  );

  // MODEL STATE
  int                         m_out          [Classes];
  int                         m_out_total;
  int                         m_hwm          [Classes];
  int                         m_hwm_total;
  mstat_t                     m_cls          [Classes];
  mstat_t                     m_total;
  mblock_t                    m_block;
  int                         last_clear;
  pend_t                      pend           [int]     [    $];
  logic            [     1:0] slow_exp       [int];
  logic                       limit_exp      [int];
  longint unsigned            bin_mature     [      2] [Words];
  bin_evt_t                   bin_queue      [      $];
  longint unsigned            rd_low         [int];
  int                         rd_idx_at      [int];
  logic            [CntW-1:0] rd_last;

  // Coverage of the rules exercised
  int                         cov_same_class;
  int                         cov_killed;
  int                         cov_limit;
  int                         cov_slow;
  int                         cov_reads;
  int                         cov_tmo;
  int                         cov_hwm_rise;
  int                         checks;

  function automatic longint unsigned sat(longint unsigned value, longint unsigned inc, int width);
    longint unsigned top;
    top = (width >= 64) ? 64'hFFFF_FFFF_FFFF_FFFF : ((64'd1 << width) - 1);
    return (value > top - inc) ? top : value + inc;
  endfunction

  function automatic mstat_t stat_zero();
    mstat_t s;
    s = '{default: 0};
    s.lat_min = 64'hFFFF_FFFF;
    return s;
  endfunction

  // Bin of a latency from the class configuration
  function automatic int bin_of(logic [StampW-1:0] lat, class_cfg_t cfg);
    longint unsigned v;
    int b;
    if (cfg.bin_linear) begin
      if (lat < cfg.bin_base) return 0;
      v = longint'(lat - cfg.bin_base) >> cfg.bin_shift;
      return (v > 31) ? 31 : int'(v);
    end
    v = longint'(lat) >> cfg.bin_shift;
    if (v == 0) return 0;
    b = 0;
    for (int i = 0; i < 32; i++) if (v[i]) b = i;
    return (b + 1 > 31) ? 31 : b + 1;
  endfunction

  function automatic logic is_compl(lat_rsp_res_t r);
    return r.valid && (r.outcome == RSP_HIT) && ((r.kind == RSP_DONE) || (r.kind == RSP_ERROR));
  endfunction

  task automatic model_clear();
    foreach (m_cls[c]) m_cls[c] = stat_zero();
    m_total = stat_zero();
    m_block = '{default: 0};
    foreach (bin_mature[ch, i]) bin_mature[ch][i] = 0;
    bin_queue.delete();
  endtask

  function automatic mstat_t add_completion(mstat_t s, logic [StampW-1:0] lat);
    s.compl   = sat(s.compl, 1, BigW);
    s.lat_sum = sat(s.lat_sum, longint'(lat), SumW);
    if (lat < s.lat_min) s.lat_min = lat;
    if (lat > s.lat_max) s.lat_max = lat;
    return s;
  endfunction

  task automatic apply(pend_t p);
    for (int i = 0; i < 2; i++) begin
      lat_rsp_res_t r;
      r = p.rsp[i];
      if (!r.valid || !r.armed) continue;
      if (is_compl(r)) begin
        m_cls[r.cls] = add_completion(m_cls[r.cls], r.latency);
        m_total = add_completion(m_total, r.latency);
      end
      if ((r.outcome == RSP_HIT) && (r.kind == RSP_ERROR)) begin
        m_cls[r.cls].errors = sat(m_cls[r.cls].errors, 1, CntW);
        m_total.errors = sat(m_total.errors, 1, CntW);
      end
      if ((r.outcome == RSP_HIT) && (r.kind == RSP_RETRY)) begin
        m_cls[r.cls].retries = sat(m_cls[r.cls].retries, 1, CntW);
        m_total.retries = sat(m_total.retries, 1, CntW);
      end
      if (r.outcome == RSP_ORPHAN) m_block.orphans = sat(m_block.orphans, 1, CntW);
      if (r.outcome == RSP_STALE) m_block.stale = sat(m_block.stale, 1, CntW);
      if ((r.outcome == RSP_UNTRACKED) && (r.kind != RSP_PROGRESS)) begin
        m_block.unmatched = sat(m_block.unmatched, 1, CntW);
      end
    end
    if (p.req.valid && p.req.armed) begin
      if ((p.req.outcome == REQ_ALLOC) || (p.req.outcome == REQ_TAKEOVER)) begin
        m_cls[p.req.cls].requests = sat(m_cls[p.req.cls].requests, 1, BigW);
        m_total.requests = sat(m_total.requests, 1, BigW);
      end
      if (p.req.outcome == REQ_TAKEOVER) begin
        m_cls[p.req.old_cls].abandoned = sat(m_cls[p.req.old_cls].abandoned, 1, CntW);
      end
      if ((p.req.outcome == REQ_TAKEOVER) || p.req.untracked_dup) begin
        m_total.abandoned  = sat(m_total.abandoned, 1, CntW);
        m_block.duplicates = sat(m_block.duplicates, 1, CntW);
      end
      if (p.req.outcome == REQ_FULL) m_block.untracked = sat(m_block.untracked, 1, CntW);
    end
    if (p.tmo) m_block.timeouts = sat(m_block.timeouts, 1, CntW);
  endtask

  function automatic void check_stat(string name, lat_stat_t got, mstat_t exp, int out, int hwm);
    checks++;
    if ((longint'(got.compl) != exp.compl) || (longint'(got.lat_sum) != exp.lat_sum)
        || (longint'(got.lat_min) != exp.lat_min) || (longint'(got.lat_max) != exp.lat_max)
        || (longint'(got.errors) != exp.errors) || (longint'(got.retries) != exp.retries)
        || (longint'(got.abandoned) != exp.abandoned)
        || (longint'(got.requests) != exp.requests) || (int'(got.outstanding) != out)
        || (int'(got.hwm) != hwm)) begin
      $error("edge %0d: %s compl %0d/%0d sum %0d/%0d min %0h/%0h max %0h/%0h err %0d/%0d", edge_n,
             name, got.compl, exp.compl, got.lat_sum, exp.lat_sum, got.lat_min, exp.lat_min,
             got.lat_max, exp.lat_max, got.errors, exp.errors);
      $error("edge %0d: %s retry %0d/%0d aband %0d/%0d req %0d/%0d out %0d/%0d hwm %0d/%0d",
             edge_n, name, got.retries, exp.retries, got.abandoned, exp.abandoned, got.requests,
             exp.requests, got.outstanding, out, got.hwm, hwm);
      errors++;
    end
  endfunction

  function automatic void check_block(lat_block_cnt_t got, mblock_t exp);
    if ((longint'(got.untracked) != exp.untracked) || (longint'(got.duplicates) != exp.duplicates)
        || (longint'(got.orphans) != exp.orphans) || (longint'(got.stale) != exp.stale)
        || (longint'(got.unmatched) != exp.unmatched)
        || (longint'(got.timeouts) != exp.timeouts)) begin
      $error(
          "edge %0d: block untr %0d/%0d dup %0d/%0d orph %0d/%0d stale %0d/%0d unm %0d/%0d tmo %0d/%0d",
          edge_n, got.untracked, exp.untracked, got.duplicates, exp.duplicates, got.orphans,
          exp.orphans, got.stale, exp.stale, got.unmatched, exp.unmatched, got.timeouts,
          exp.timeouts);
      errors++;
    end
  endfunction

  function automatic longint unsigned bin_high(int idx);
    longint unsigned v;
    v = bin_mature[0][idx] + bin_mature[1][idx];
    foreach (bin_queue[k]) if (bin_queue[k].idx == idx) v++;
    return (v > 64'hFFFF_FFFF) ? 64'hFFFF_FFFF : v;
  endfunction

  // STIMULUS STATE
  int           clear_pmil;  // CLEAR chance per thousand cycles
  int           run_pmil;  // run state change chance per thousand cycles
  int           rsp_pct;
  int           req_pct;
  int           alloc_pct;
  int           retire_pct;
  int           read_pct;
  int           same_class_pct;
  logic         traffic_on;
  int           quiet_left;  // cycles with no traffic around a configuration change
  int           read_block;  // no CLEAR while a bin read is in flight
  int           sweep_idx;  // bin of the sweep, -1 when idle
  logic         direct_valid;  // directed responses for the next cycle
  lat_rsp_res_t direct_rsp                                                          [2];

  // Latencies around bin edges, thresholds and the top of the range
  function automatic logic [StampW-1:0] rand_latency(int cls);
    int pick;
    logic [StampW-1:0] edge_value;
    pick = $urandom_range(99);
    edge_value = StampW'(1) << $urandom_range(StampW - 1);
    if (pick < 30) return StampW'($urandom_range(64, 1));
    if (pick < 45) return StampW'($urandom_range(70000, 1));
    if (pick < 60) return StampW'($urandom);
    if (pick < 70) return edge_value + StampW'($urandom_range(2)) - StampW'(1);
    if (pick < 75) return 32'h8000_0000 | StampW'($urandom_range(1000));
    if (pick < 80) return StampMax;
    if (pick < 85) return StampMax - StampW'($urandom_range(3));
    if (pick < 90) begin
      return cls_cfg[cls].bin_base + (StampW'($urandom_range(33)) << cls_cfg[cls].bin_shift) +
          StampW'($urandom_range(2)) - StampW'(1);
    end
    return cls_cfg[cls].slow + StampW'($urandom_range(2)) - StampW'(1);
  endfunction

  function automatic lat_rsp_res_t rand_rsp(int cls_hint);
    lat_rsp_res_t r;
    int pick;
    r = '0;
    r.slot = SlotMaxW'($urandom);
    r.opcode = OpcodeW'($urandom);
    r.id = IdMaxW'($urandom);
    r.ts = {$urandom, $urandom};
    if ($urandom_range(99) >= rsp_pct) return r;
    r.valid = 1'b1;
    r.armed = ($urandom_range(99) < 85);
    r.kind = rsp_kind_e'($urandom_range(3));
    pick = $urandom_range(99);
    if (pick < 60) r.outcome = RSP_HIT;
    else if (pick < 75) r.outcome = RSP_UNTRACKED;
    else if (pick < 85) r.outcome = RSP_STALE;
    else r.outcome = RSP_ORPHAN;
    r.cls = (cls_hint >= 0) ? ClassW'(cls_hint) : ClassW'($urandom_range(Classes - 1));
    if (is_compl(r)) r.latency = rand_latency(int'(r.cls));
    if (is_compl(r) && (r.latency == '0)) r.latency = StampW'(1);
    return r;
  endfunction

  function automatic lat_req_res_t rand_req();
    lat_req_res_t r;
    int pick;
    r = '0;
    r.slot = SlotMaxW'($urandom);
    r.opcode = OpcodeW'($urandom);
    r.id = IdMaxW'($urandom);
    r.ts = {$urandom, $urandom};
    r.cls = ClassW'($urandom_range(Classes - 1));
    r.old_cls = ClassW'($urandom_range(Classes - 1));
    if ($urandom_range(99) >= req_pct) return r;
    r.valid = 1'b1;
    r.armed = ($urandom_range(99) < 85);
    pick = $urandom_range(99);
    if (pick < 50) r.outcome = REQ_ALLOC;
    else if (pick < 70) r.outcome = REQ_TAKEOVER;
    else r.outcome = REQ_FULL;
    r.untracked_dup = (r.outcome != REQ_TAKEOVER) && ($urandom_range(4) == 0);
    return r;
  endfunction

  function automatic int pick_busy_class(int counts[Classes]);
    int busy[$];
    foreach (counts[c]) if (counts[c] > 0) busy.push_back(c);
    if (busy.size() == 0) return -1;
    return busy[$urandom_range(busy.size()-1)];
  endfunction

  // Count updates that keep every count between zero and Slots
  function automatic lat_count_upd_t rand_upd();
    lat_count_upd_t u;
    int counts[Classes];
    int total;
    int c;
    u = '0;
    counts = m_out;
    total = m_out_total;
    u.armed = $urandom_range(1);
    if ($urandom_range(99) < retire_pct) begin
      c = pick_busy_class(counts);
      if (c >= 0) begin
        u.retire0 = 1'b1;
        u.cls0 = ClassW'(c);
        counts[c]--;
        total--;
      end
    end
    if ($urandom_range(99) < retire_pct) begin
      c = pick_busy_class(counts);
      if (c >= 0) begin
        u.retire1 = 1'b1;
        u.cls1 = ClassW'(c);
        counts[c]--;
        total--;
      end
    end
    u.cls = ClassW'($urandom_range(Classes - 1));
    u.old_cls = ClassW'($urandom_range(Classes - 1));
    if ($urandom_range(99) < alloc_pct) begin
      c = pick_busy_class(counts);
      if ((c >= 0) && ($urandom_range(4) == 0)) begin
        u.alloc = 1'b1;
        u.takeover = 1'b1;
        u.old_cls = ClassW'(c);
      end else if (total < int'(Slots)) begin
        u.alloc = 1'b1;
      end
    end
    return u;
  endfunction

  function automatic class_cfg_t rand_cfg();
    class_cfg_t cfg;
    cfg.timeout = $urandom;
    cfg.slow = ($urandom_range(3) == 0) ? StampMax : StampW'($urandom_range(80000));
    cfg.limit = OutW'($urandom_range(12));
    if ($urandom_range(9) == 0) cfg.limit = LimitReset;
    cfg.bin_linear = $urandom_range(1);
    cfg.bin_shift  = ($urandom_range(2) == 0) ? ShiftW'($urandom) : ShiftW'($urandom_range(6));
    cfg.bin_base   = ($urandom_range(1) == 0) ? StampW'($urandom_range(100)) : StampW'($urandom);
    return cfg;
  endfunction

  // CHECK, MODEL AND DRIVE, ONE EDGE AT A TIME
  always @(posedge clk) begin
    if (rst_n) begin : edge_step
      int n;
      int prior[Classes];
      pend_t p;
      edge_n++;
      n = edge_n;

      // Outputs loaded at the previous edge
      for (int c = 0; c < Classes; c++) begin
        check_stat($sformatf("class %0d", c), class_stat[c], m_cls[c], m_out[c], m_hwm[c]);
      end
      check_stat("total", total_stat, m_total, m_out_total, m_hwm_total);
      check_block(block_cnt, m_block);
      if (slow !== (slow_exp.exists(n - 1) ? slow_exp[n-1] : 2'b00)) begin
        $error("edge %0d: slow_o %b", n, slow);
        errors++;
      end
      if (limit !== (limit_exp.exists(n - 1) ? limit_exp[n-1] : 1'b0)) begin
        $error("edge %0d: limit_o %b", n, limit);
        errors++;
      end
      if (rd_low.exists(n - 2)) begin
        longint unsigned high;
        high = bin_high(rd_idx_at[n-2]);
        cov_reads++;
        if ($isunknown(
                hist_rdata
            ) || (longint'(hist_rdata) < rd_low[n-2]) || (longint'(hist_rdata) > high)) begin
          $error("edge %0d: bin %0d read %0d, expected %0d to %0d", n, rd_idx_at[n-2], hist_rdata,
                 rd_low[n-2], high);
          errors++;
        end
        rd_low.delete(n - 2);
        rd_last = hist_rdata;
      end else if (hist_rdata !== rd_last) begin
        $error("edge %0d: bin read data changed without a read", n);
        errors++;
      end
      slow_exp.delete(n - 1);
      limit_exp.delete(n - 1);

      // Outstanding counts of the handshake UpdLate edges back
      prior = m_out;
      if (count_upd.retire0) begin
        m_out[count_upd.cls0]--;
        m_out_total--;
      end
      if (count_upd.retire1) begin
        m_out[count_upd.cls1]--;
        m_out_total--;
      end
      if (count_upd.alloc) begin
        m_out[count_upd.cls]++;
        m_out_total++;
      end
      if (count_upd.takeover) begin
        m_out[count_upd.old_cls]--;
        m_out_total--;
      end
      if (count_upd.alloc && (m_out[count_upd.cls] > int'(cls_cfg[count_upd.cls].limit))
          && !(prior[count_upd.cls] > int'(cls_cfg[count_upd.cls].limit))) begin
        limit_exp[n+StgSrc-UpdLate] = 1'b1;
        cov_limit++;
      end
      if (clear) begin
        m_hwm = m_out;
        m_hwm_total = m_out_total;
      end else if (run_state == ST_ARMED) begin
        foreach (m_hwm[c]) begin
          if (m_out[c] > m_hwm[c]) begin
            m_hwm[c] = m_out[c];
            cov_hwm_rise++;
          end
        end
        if (m_out_total > m_hwm_total) m_hwm_total = m_out_total;
      end

      // Results of the handshake RspLate edges back
      p.origin = n - RspLate;
      p.rsp[0] = rsp0_res;
      p.rsp[1] = rsp1_res;
      p.req = req_res;
      p.tmo = 1'b0;
      pend[n+StgTrig-RspLate].push_back(p);
      slow_exp[n+StgSrc-RspLate] = '0;
      for (int i = 0; i < 2; i++) begin
        if (is_compl(p.rsp[i]) && (p.rsp[i].latency > cls_cfg[p.rsp[i].cls].slow)) begin
          slow_exp[n+StgSrc-RspLate][i] = 1'b1;
          cov_slow++;
        end
        if (is_compl(p.rsp[i]) && p.rsp[i].armed) begin
          bin_evt_t b;
          b.origin = p.origin;
          b.chan = i;
          b.idx = int'(p.rsp[i].cls) * Bins + bin_of(p.rsp[i].latency, cls_cfg[p.rsp[i].cls]);
          if (p.origin > last_clear) bin_queue.push_back(b);
        end
      end
      if (is_compl(
              p.rsp[0]
          ) && is_compl(
              p.rsp[1]
          ) && p.rsp[0].armed && p.rsp[1].armed && (p.rsp[0].cls == p.rsp[1].cls)) begin
        cov_same_class++;
      end

      // Timeout of the compare TmoLate edges back
      if (tmo.valid && tmo.armed) begin
        p.origin = n - TmoLate;
        p.rsp[0] = '0;
        p.rsp[1] = '0;
        p.req = '0;
        p.tmo = 1'b1;
        pend[n+StgTrig-TmoLate].push_back(p);
        cov_tmo++;
      end

      // Statistics at this edge
      if (clear) begin
        last_clear = n;
        model_clear();
      end
      if (pend.exists(n)) begin
        foreach (pend[n][k]) begin
          if (pend[n][k].origin > last_clear) apply(pend[n][k]);
          else cov_killed++;
        end
        pend.delete(n);
      end

      // Bins
      while ((bin_queue.size() > 0) && (bin_queue[0].origin <= n - HistAge)) begin
        bin_evt_t b;
        b = bin_queue.pop_front();
        bin_mature[b.chan][b.idx] = sat(bin_mature[b.chan][b.idx], 1, CntW);
      end
      if (hist_rd) begin
        longint unsigned low;
        low = bin_mature[0][hist_idx] + bin_mature[1][hist_idx];
        rd_low[n] = (low > 64'hFFFF_FFFF) ? 64'hFFFF_FFFF : low;
        rd_idx_at[n] = int'(hist_idx);
      end

      drive();
    end
  end

  task automatic drive();
    logic rd;
    int   hint;
    logic change_cfg;

    change_cfg = 1'b0;
    if (quiet_left > 0) begin
      quiet_left--;
      change_cfg = (quiet_left == 4);
    end else if (traffic_on && ($urandom_range(1999) == 0)) begin
      quiet_left = 8;
    end

    if (change_cfg) begin
      for (int c = 0; c < Classes; c++) cls_cfg[c] <= rand_cfg();
    end

    if (traffic_on && (quiet_left == 0)) begin
      hint = ($urandom_range(99) < same_class_pct) ? int'($urandom_range(Classes - 1)) : -1;
      count_upd <= rand_upd();
      rsp0_res  <= rand_rsp(hint);
      rsp1_res  <= rand_rsp(hint);
      req_res   <= rand_req();
      tmo.valid <= ($urandom_range(9) == 0);
      tmo.armed <= ($urandom_range(99) < 85);
      tmo.slot  <= SlotMaxW'($urandom);
      tmo.cls   <= ClassW'($urandom);
      tmo.age   <= $urandom;
    end else if (direct_valid) begin
      count_upd <= '0;
      rsp0_res  <= direct_rsp[0];
      rsp1_res  <= direct_rsp[1];
      req_res   <= '0;
      tmo       <= '0;
      direct_valid = 1'b0;
    end else begin
      count_upd <= '0;
      rsp0_res  <= '0;
      rsp1_res  <= '0;
      req_res   <= '0;
      tmo       <= '0;
    end

    if (traffic_on && ($urandom_range(999) < run_pmil)) begin
      run_state <= run_state_e'(($urandom_range(2) == 2) ? 3 : $urandom_range(1));
    end

    rd = traffic_on && ($urandom_range(99) < read_pct) || (sweep_idx >= 0);
    if (read_block > 0) read_block--;
    if (rd) read_block = 2;
    hist_rd <= rd;
    if (sweep_idx >= 0) begin
      hist_idx <= HistIdxW'(sweep_idx);
    end else if ((rsp0_res.cls != 0) && ($urandom_range(1) == 0)) begin
      hist_idx <= {rsp0_res.cls, BinW'($urandom_range(Bins - 1))};
    end else begin
      hist_idx <= HistIdxW'($urandom_range(Words - 1));
    end

    clear <= traffic_on && (read_block == 0) && !rd && ($urandom_range(999) < clear_pmil);
  endtask

  task automatic sweep();
    traffic_on = 1'b0;
    repeat (30) @(posedge clk);
    if (bin_queue.size() != 0) begin
      $error("bin events still pending prior the sweep");
      errors++;
    end
    for (int i = 0; i < Words; i++) begin
      sweep_idx = i;
      @(posedge clk);
    end
    sweep_idx = -1;
    repeat (4) @(posedge clk);
  endtask

  // A bin cannot be counted to 2^32 in simulation, so after one completion on
  // each channel this writes counts near the top straight into the RAM models
  // of both channels, then reads the saturated sum and counts one more.
  task automatic deposit(int chan, int idx, logic [CntW-1:0] value);
    int row;
    int addr;
    row  = idx / 128;
    addr = idx % 128;
    if (chan == 0 && row == 0) begin
      u_dut.g_hist[0].u_hist.u_rmw_ram.g_macros.g_row[0].g_col[0].g_rf128.u_macro.mem[addr][CntW-1:0] = value;
      u_dut.g_hist[0].u_hist.u_read_ram.g_macros.g_row[0].g_col[0].g_rf128.u_macro.mem[addr][CntW-1:0] = value;
    end else if (chan == 0) begin
      u_dut.g_hist[0].u_hist.u_rmw_ram.g_macros.g_row[1].g_col[0].g_rf128.u_macro.mem[addr][CntW-1:0] = value;
      u_dut.g_hist[0].u_hist.u_read_ram.g_macros.g_row[1].g_col[0].g_rf128.u_macro.mem[addr][CntW-1:0] = value;
    end else if (row == 0) begin
      u_dut.g_hist[1].u_hist.u_rmw_ram.g_macros.g_row[0].g_col[0].g_rf128.u_macro.mem[addr][CntW-1:0] = value;
      u_dut.g_hist[1].u_hist.u_read_ram.g_macros.g_row[0].g_col[0].g_rf128.u_macro.mem[addr][CntW-1:0] = value;
    end else begin
      u_dut.g_hist[1].u_hist.u_rmw_ram.g_macros.g_row[1].g_col[0].g_rf128.u_macro.mem[addr][CntW-1:0] = value;
      u_dut.g_hist[1].u_hist.u_read_ram.g_macros.g_row[1].g_col[0].g_rf128.u_macro.mem[addr][CntW-1:0] = value;
    end
    bin_mature[chan][idx] = longint'(value);
  endtask

  task automatic complete(int cls, logic [StampW-1:0] lat, logic [1:0] chans);
    for (int i = 0; i < 2; i++) begin
      direct_rsp[i] = '0;
      direct_rsp[i].valid = chans[i];
      direct_rsp[i].armed = 1'b1;
      direct_rsp[i].kind = RSP_DONE;
      direct_rsp[i].outcome = RSP_HIT;
      direct_rsp[i].cls = ClassW'(cls);
      direct_rsp[i].latency = lat;
    end
    direct_valid = 1'b1;
    repeat (2) @(posedge clk);
  endtask

  task automatic read_check(int idx);
    sweep_idx = idx;
    @(posedge clk);
    sweep_idx = -1;
    repeat (3) @(posedge clk);
  endtask

  task automatic saturate_bin(int cls, logic [StampW-1:0] lat);
    int idx;
    traffic_on = 1'b0;
    repeat (30) @(posedge clk);
    idx = cls * Bins + bin_of(lat, cls_cfg[cls]);
    complete(cls, lat, 2'b11);
    repeat (30) @(posedge clk);
    deposit(0, idx, CntMax - CntW'(1));
    deposit(1, idx, CntW'(7));
    read_check(idx);
    if (hist_rdata != CntMax) begin
      $error("bin %0d: sum of both channels read %0h, not saturated", idx, hist_rdata);
      errors++;
    end
    complete(cls, lat, 2'b01);
    complete(cls, lat, 2'b01);
    complete(cls, lat, 2'b10);
    repeat (30) @(posedge clk);
    read_check(idx);
    if ((bin_mature[0][idx] != longint'(CntMax)) || (bin_mature[1][idx] != 8)) begin
      $error("bin %0d: model counts %0h and %0h", idx, bin_mature[0][idx], bin_mature[1][idx]);
      errors++;
    end
    deposit(1, idx, '0);
    read_check(idx);
    if (hist_rdata != CntMax) begin
      $error("bin %0d: saturated channel 0 read %0h", idx, hist_rdata);
      errors++;
    end
  endtask

  // COUNTER SATURATION
  // Every statistic and block counter is preset a few counts below its top,
  // in the unit and in the model, between edges with the pipeline empty.
  localparam longint unsigned SumGap = 64'd100000;

  task automatic preset_counters();
    traffic_on = 1'b0;
    repeat (30) @(posedge clk);
    @(negedge clk);
    for (int c = 0; c <= Classes; c++) begin
      lat_stat_t stat;
      stat = (c < Classes) ? u_dut.cls_q[c] : u_dut.total_q;
      stat.compl = BigMax - BigW'(2);
      stat.lat_sum = SumMax - SumW'(SumGap);
      stat.errors = CntMax - CntW'(1);
      stat.retries = CntMax - CntW'(1);
      stat.abandoned = CntMax - CntW'(1);
      stat.requests = BigMax - BigW'(2);
      if (c < Classes) u_dut.cls_q[c] = stat;
      else u_dut.total_q = stat;
    end
    u_dut.block_q = '{default: CntMax - CntW'(1)};
    for (int c = 0; c <= Classes; c++) begin
      mstat_t m;
      m = (c < Classes) ? m_cls[c] : m_total;
      m.compl = longint'(BigMax) - 2;
      m.lat_sum = 64'hFFFF_FFFF_FFFF_FFFF - SumGap;
      m.errors = longint'(CntMax) - 1;
      m.retries = longint'(CntMax) - 1;
      m.abandoned = longint'(CntMax) - 1;
      m.requests = longint'(BigMax) - 2;
      if (c < Classes) m_cls[c] = m;
      else m_total = m;
    end
    m_block = '{default: longint'(CntMax) - 1};
  endtask

  // Counters that did not reach their tops, for the report
  function automatic int unsaturated();
    int count;
    count = 0;
    for (int c = 0; c <= Classes; c++) begin
      lat_stat_t stat;
      stat = (c < Classes) ? class_stat[c] : total_stat;
      count += int'(stat.compl != BigMax) + int'(stat.lat_sum != SumMax);
      count += int'(stat.errors != CntMax) + int'(stat.retries != CntMax);
      count += int'(stat.abandoned != CntMax) + int'(stat.requests != BigMax);
    end
    count += int'(block_cnt.untracked != CntMax) + int'(block_cnt.duplicates != CntMax);
    count += int'(block_cnt.orphans != CntMax) + int'(block_cnt.stale != CntMax);
    count += int'(block_cnt.unmatched != CntMax) + int'(block_cnt.timeouts != CntMax);
    return count;
  endfunction

  task automatic run(int cycles);
    traffic_on = 1'b1;
    repeat (cycles) @(posedge clk);
    traffic_on = 1'b0;
  endtask

  // WATCHDOG
  always @(posedge clk) begin
    if (edge_n > WatchdogCycles) begin
      $error("watchdog: %0d cycles", edge_n);
      $display("TEST FAILED");
      $finish;
    end
  end

  initial begin
    int seed;
    errors = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));

    clear_pmil = 5;
    run_pmil = 10;
    rsp_pct = 60;
    req_pct = 60;
    alloc_pct = 50;
    retire_pct = 30;
    read_pct = 8;
    same_class_pct = 30;
    traffic_on = 1'b0;
    quiet_left = 0;
    read_block = 0;
    sweep_idx = -1;
    direct_valid = 1'b0;

    clear = 1'b0;
    run_state = ST_ARMED;
    for (int c = 0; c < Classes; c++) cls_cfg[c] = rand_cfg();
    count_upd = '0;
    rsp0_res = '0;
    rsp1_res = '0;
    req_res = '0;
    tmo = '0;
    hist_rd = 1'b0;
    hist_idx = '0;

    m_out = '{default: 0};
    m_out_total = 0;
    m_hwm = '{default: 0};
    m_hwm_total = 0;
    last_clear = -100;
    rd_last = '0;
    model_clear();

    repeat (3) @(posedge clk);
    rst_n = 1'b1;

    case (test_name)
      "random": begin
        for (int round = 0; round < 4; round++) begin
          run(6000);
          sweep();
        end
      end
      "clear": begin
        clear_pmil = 40;
        run_pmil   = 50;
        for (int round = 0; round < 4; round++) begin
          run(5000);
          sweep();
        end
      end
      "saturate": begin
        run(3000);
        saturate_bin(2, 10);
        saturate_bin(7, 100000);
        run(3000);
        sweep();
      end
      "saturate_counters": begin
        clear_pmil = 0;
        run(2000);
        preset_counters();
        run(4000);
        traffic_on = 1'b0;
        repeat (30) @(posedge clk);
        if (unsaturated() != 0) begin
          $error("%0d counters short of their tops after the run", unsaturated());
          errors++;
        end
        sweep();
      end
      "fill": begin
        // Counts swing between empty and full, across the limits
        rsp_pct = 80;
        for (int round = 0; round < 8; round++) begin
          alloc_pct  = 80;
          retire_pct = 15;
          run(1500);
          alloc_pct  = 20;
          retire_pct = 60;
          run(1500);
        end
        sweep();
      end
      default: begin
        $error("unknown test %s", test_name);
        errors++;
      end
    endcase

    $display(
        "stats %s: %0d edges, %0d checks, %0d same-class pairs, %0d killed, %0d limit, %0d slow, %0d reads, %0d timeouts, %0d hwm rises",
        test_name, edge_n, checks, cov_same_class, cov_killed, cov_limit, cov_slow, cov_reads,
        cov_tmo, cov_hwm_rise);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
