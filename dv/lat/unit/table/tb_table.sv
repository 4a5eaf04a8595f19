// Unit testbench of the gz_lat outstanding table, with its own model of the table rules.
module tb_table;
  import gz_lat_pkg::*;

`ifdef TB_TABLE_IDW
  localparam int unsigned IdW = `TB_TABLE_IDW;
`else
  localparam int unsigned IdW = 12;
`endif
`ifdef TB_TABLE_SLOTS
  localparam int unsigned Slots = `TB_TABLE_SLOTS;
`else
  localparam int unsigned Slots = 256;
`endif
  localparam int unsigned AddrW = 52;
  localparam int unsigned Ids = 1 << IdW;
  localparam int unsigned Watchdog = 200_000;
  localparam int unsigned ThroughputCycles = 10_000;

  typedef logic [IdW-1:0] id_t;

  typedef struct packed {
    lat_req_t req;
    lat_rsp_t rsp0;
    lat_rsp_t rsp1;
  } group_t;

  logic  clk = 1'b0;
  logic  rst_n = 1'b0;
  int    edge_num = 0;  // edges since the end of reset
  int    edge_total = 0;
  int    errors = 0;
  string test;
  int    seed;

  always #5 clk = !clk;

  // DUT
  lat_req_t                       req;
  lat_rsp_t                       rsp0;
  lat_rsp_t                       rsp1;
  lat_count_upd_t                 count_upd;
  lat_slot_evt_t   [         2:0] slot_evt;
  logic                           pay_we;
  logic            [SlotMaxW-1:0] pay_slot;
  lat_scan_pay_t                  pay;
  logic            [SlotMaxW-1:0] scan_slot;
  lat_slot_state_t                scan_state;
  lat_scan_set_t                  scan_set;
  lat_rsp_res_t                   rsp0_res;
  lat_rsp_res_t                   rsp1_res;
  lat_req_res_t                   req_res;

  gz_lat_table #(
      .IdW  (IdW),
      .AddrW(AddrW),
      .Slots(Slots)
  ) u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .req_i       (req),
      .rsp0_i      (rsp0),
      .rsp1_i      (rsp1),
      .count_upd_o (count_upd),
      .slot_evt_o  (slot_evt),
      .pay_we_o    (pay_we),
      .pay_slot_o  (pay_slot),
      .pay_o       (pay),
      .scan_slot_i (scan_slot),
      .scan_state_o(scan_state),
      .scan_set_i  (scan_set),
      .rsp0_res_o  (rsp0_res),
      .rsp1_res_o  (rsp1_res),
      .req_res_o   (req_res)
  );

  // REFERENCE MODEL
  // The table as the specification describes it: the handshakes of one edge
  // take effect in the order rsp0, rsp1, request, at the decision edge two
  // edges after the handshake edge, and a scanner mark lands at the edge that
  // ends its cycle unless the slot is not valid or has an event at that edge.
  logic m_valid[Slots];
  id_t m_id[Slots];
  logic [ClassW-1:0] m_cls[Slots];
  logic [StampW-1:0] m_start[Slots];
  logic [OpcodeW-1:0] m_opcode[Slots];
  logic m_reported[Slots];
  logic m_old[Slots];
  int m_alloc_edge[Slots];  // decision edge of the last allocation
  bit m_untracked[Ids];
  int ut_list[$];  // IDs in the untracked set
  int last_events[$];  // slots changed at the last edge

  // Expected outputs, by the edge that loads them
  lat_count_upd_t exp_count[int];
  lat_slot_evt_t [2:0] exp_evt[int];
  lat_rsp_res_t exp_rsp0[int];
  lat_rsp_res_t exp_rsp1[int];
  lat_req_res_t exp_req[int];
  logic exp_pay_we[int];
  int exp_pay_slot[int];
  lat_scan_pay_t exp_pay[int];
  group_t sent[int];  // groups by handshake edge
  lat_scan_set_t sent_scan[int];  // scanner marks by the edge that ends their cycle

  // Case counts for the test goals
  int n_rsp_checked, n_req_checked, n_scan_checked;
  int n_alloc, n_full, n_l1, n_l1_two, n_l9, n_reuse, n_next;
  int n_takeover, n_takeover_cls, n_busy;
  int n_ut_progress, n_ut_final, n_ut_dup_full, n_ut_dup_alloc, n_ut_progress_req, n_ut_final_req;
  int n_stale, n_orphan, n_old_lat, n_exact, n_scan_drop, n_scan_set, n_retry;
  int n_resets, n_stale_after_reset;

  function automatic int find_slot(id_t id);
    for (int s = 0; s < Slots; s++) begin
      if (m_valid[s] && m_id[s] == id) return s;
    end
    return -1;
  endfunction

  function automatic void ut_set(id_t id);
    if (!m_untracked[id]) begin
      m_untracked[id] = 1'b1;
      ut_list.push_back(int'(id));
    end
  endfunction

  function automatic void ut_clear(id_t id);
    m_untracked[id] = 1'b0;
    for (int i = 0; i < ut_list.size(); i++) begin
      if (ut_list[i] == int'(id)) begin
        ut_list.delete(i);
        break;
      end
    end
  endfunction

  function automatic int valid_count();
    int n = 0;
    for (int s = 0; s < Slots; s++) n += int'(m_valid[s]);
    return n;
  endfunction

  function automatic void model_reset();
    for (int s = 0; s < Slots; s++) begin
      m_valid[s] = 1'b0;
      m_reported[s] = 1'b0;
      m_old[s] = 1'b0;
      m_alloc_edge[s] = -100;
    end
    for (int i = 0; i < Ids; i++) m_untracked[i] = 1'b0;
    ut_list.delete();
  endfunction

  // One response at decision edge e; returns the result, updates the table
  function automatic lat_rsp_res_t model_rsp(lat_rsp_t rsp, int e, int chan, ref bit touched[Slots],
                                             ref lat_count_upd_t cnt, ref lat_slot_evt_t [2:0] evt);
    lat_rsp_res_t res;
    id_t id;
    int s;
    bit fin;
    res = '0;
    if (!rsp.valid) return res;
    id = rsp.id[IdW-1:0];
    fin = rsp.kind != RSP_PROGRESS;
    res.valid = 1'b1;
    res.armed = rsp.armed;
    res.kind = rsp.kind;
    res.id = IdMaxW'(id);
    res.ts = rsp.ts;
    s = find_slot(id);
    if (s >= 0) begin
      res.outcome = RSP_HIT;
      res.slot = SlotMaxW'(s);
      res.cls = m_cls[s];
      res.opcode = m_opcode[s];
      if (rsp.kind == RSP_DONE || rsp.kind == RSP_ERROR) begin
        if (m_old[s]) begin
          res.latency = StampMax;
          n_old_lat++;
        end else begin
          res.latency = rsp.ts[StampW-1:0] - m_start[s];
          n_exact++;
        end
      end
      if (rsp.kind == RSP_RETRY) n_retry++;
      if (m_alloc_edge[s] == e - 1) n_next++;
      if (fin) begin
        m_valid[s] = 1'b0;
        touched[s] = 1'b1;
        if (chan == 0) begin
          cnt.retire0 = 1'b1;
          cnt.cls0 = m_cls[s];
        end else begin
          cnt.retire1 = 1'b1;
          cnt.cls1 = m_cls[s];
        end
        evt[chan].valid = 1'b1;
        evt[chan].slot  = SlotMaxW'(s);
      end
    end else if (m_untracked[id]) begin
      res.outcome = RSP_UNTRACKED;
      if (fin) begin
        ut_clear(id);
        n_ut_final++;
      end else begin
        n_ut_progress++;
      end
    end else if (rsp.settling) begin
      res.outcome = RSP_STALE;
      n_stale++;
      if (n_resets > 0) n_stale_after_reset++;
    end else begin
      res.outcome = RSP_ORPHAN;
      n_orphan++;
    end
    return res;
  endfunction

  // The group of handshake edge e - 2 takes effect at edge e
  function automatic void model_edge(int e);
    group_t g;
    lat_count_upd_t cnt;
    lat_slot_evt_t [2:0] evt;
    lat_rsp_res_t r0;
    lat_rsp_res_t r1;
    lat_req_res_t rq;
    lat_scan_pay_t p;
    bit touched[Slots];
    bit full_before;
    int finals_freed;
    int lowest_freed;
    id_t id;
    int s;

    g   = sent.exists(e - 2) ? sent[e-2] : '0;
    cnt = '0;
    evt = '0;
    rq  = '0;
    p   = '0;
    for (int i = 0; i < Slots; i++) touched[i] = 1'b0;
    full_before = valid_count() == Slots;

    r0 = model_rsp(g.rsp0, e, 0, touched, cnt, evt);
    r1 = model_rsp(g.rsp1, e, 1, touched, cnt, evt);
    if (r0.valid && r1.valid && r0.id == r1.id && r0.outcome == RSP_HIT && cnt.retire0
        && g.rsp1.kind != RSP_PROGRESS) begin
      n_l9++;
    end
    finals_freed = int'(cnt.retire0) + int'(cnt.retire1);
    lowest_freed = Slots;
    if (cnt.retire0) lowest_freed = int'(evt[0].slot);
    if (cnt.retire1 && int'(evt[1].slot) < lowest_freed) lowest_freed = int'(evt[1].slot);

    if (g.req.valid) begin
      id = g.req.id[IdW-1:0];
      rq.valid = 1'b1;
      rq.armed = g.req.armed;
      rq.cls = g.req.cls;
      rq.opcode = g.req.opcode;
      rq.id = IdMaxW'(id);
      rq.ts = g.req.ts;
      cnt.armed = g.req.armed;
      s = find_slot(id);
      if (s >= 0) begin
        rq.outcome   = REQ_TAKEOVER;
        rq.old_cls   = m_cls[s];
        cnt.takeover = 1'b1;
        cnt.old_cls  = m_cls[s];
        n_takeover++;
        if (m_cls[s] != g.req.cls) n_takeover_cls++;
      end else begin
        if (m_untracked[id]) begin
          rq.untracked_dup = 1'b1;
          ut_clear(id);
        end
        for (int i = 0; i < Slots; i++) begin
          if (!m_valid[i]) begin
            s = i;
            break;
          end
        end
        if (s >= 0) begin
          rq.outcome = REQ_ALLOC;
          n_alloc++;
          if (full_before) begin
            n_l1++;
            if (finals_freed == 2) n_l1_two++;
            if (s != lowest_freed) begin
              $error("model: full table, slot %0d taken, %0d freed", s, lowest_freed);
              errors++;
            end
          end
          if ((r0.valid && r0.outcome == RSP_HIT && cnt.retire0 && r0.id == rq.id)
              || (r1.valid && r1.outcome == RSP_HIT && cnt.retire1 && r1.id == rq.id)) begin
            n_reuse++;
          end
          if (rq.untracked_dup) n_ut_dup_alloc++;
        end else begin
          rq.outcome = REQ_FULL;
          n_full++;
          if (rq.untracked_dup) n_ut_dup_full++;
          ut_set(id);
        end
      end
      if (r0.valid && r0.id == rq.id && r0.outcome == RSP_UNTRACKED) begin
        if (r0.kind == RSP_PROGRESS) n_ut_progress_req++;
        else n_ut_final_req++;
      end
      if (s >= 0) begin
        rq.slot = SlotMaxW'(s);
        cnt.alloc = 1'b1;
        cnt.cls = g.req.cls;
        evt[2].valid = 1'b1;
        evt[2].slot = SlotMaxW'(s);
        m_valid[s] = 1'b1;
        m_id[s] = id;
        m_cls[s] = g.req.cls;
        m_start[s] = g.req.ts[StampW-1:0];
        m_opcode[s] = g.req.opcode;
        m_reported[s] = 1'b0;
        m_old[s] = 1'b0;
        m_alloc_edge[s] = e;
        touched[s] = 1'b1;
        p.start = g.req.ts[StampW-1:0];
        p.cls = g.req.cls;
        p.opcode = g.req.opcode;
        p.addr = g.req.addr;
      end
    end

    exp_count[e] = cnt;
    exp_evt[e] = evt;
    exp_pay_we[e] = evt[2].valid;
    exp_pay_slot[e] = int'(evt[2].slot);
    exp_pay[e] = p;
    exp_rsp0[e+2] = r0;
    exp_rsp1[e+2] = r1;
    exp_req[e+2] = rq;

    // Scanner marks of the cycle that this edge ends
    if (sent_scan.exists(e) && sent_scan[e].valid) begin
      s = int'(sent_scan[e].slot);
      if (touched[s]) begin
        n_scan_drop++;
      end else if (m_valid[s]) begin
        n_scan_set++;
        if (sent_scan[e].reported) m_reported[s] = 1'b1;
        if (sent_scan[e].old) m_old[s] = 1'b1;
      end
    end
    last_events.delete();
    for (int i = 0; i < 3; i++) begin
      if (evt[i].valid) last_events.push_back(int'(evt[i].slot));
    end
    sent.delete(e - 2);
    sent_scan.delete(e);
  endfunction

  // CHECKS
  task automatic fail(string what);
    errors++;
    $error("edge %0d: %s", edge_num, what);
  endtask

  function automatic string rsp_str(lat_rsp_res_t r);
    string head;
    head = $sformatf("valid %b armed %b kind %0d outcome %0d", r.valid, r.armed, r.kind, r.outcome);
    return $sformatf(
        "%s slot %0d class %0d opcode %0h ID %0h ts %0h latency %0h",
        head,
        r.slot,
        r.cls,
        r.opcode,
        r.id,
        r.ts,
        r.latency
    );
  endfunction

  function automatic string req_str(lat_req_res_t r);
    string head;
    head = $sformatf("valid %b armed %b outcome %0d dup %b", r.valid, r.armed, r.outcome,
                     r.untracked_dup);
    return $sformatf(
        "%s slot %0d class %0d old %0d opcode %0h ID %0h ts %0h",
        head,
        r.slot,
        r.cls,
        r.old_cls,
        r.opcode,
        r.id,
        r.ts
    );
  endfunction

  function automatic string count_str(lat_count_upd_t c);
    string head;
    head = $sformatf("retire0 %b/%0d retire1 %b/%0d", c.retire0, c.cls0, c.retire1, c.cls1);
    return $sformatf(
        "%s alloc %b takeover %b class %0d old %0d armed %b",
        head,
        c.alloc,
        c.takeover,
        c.cls,
        c.old_cls,
        c.armed
    );
  endfunction

  function automatic bit rsp_equal(lat_rsp_res_t seen, lat_rsp_res_t want);
    if (seen.valid !== want.valid) return 1'b0;
    if (!want.valid) return 1'b1;
    return seen === want;
  endfunction

  function automatic bit req_equal(lat_req_res_t seen, lat_req_res_t want);
    lat_req_res_t masked;
    if (seen.valid !== want.valid) return 1'b0;
    if (!want.valid) return 1'b1;
    masked = seen;
    if (want.outcome != REQ_TAKEOVER) masked.old_cls = '0;
    return masked === want;
  endfunction

  function automatic bit count_equal(lat_count_upd_t seen, lat_count_upd_t want);
    lat_count_upd_t masked;
    masked = seen;
    if (!want.retire0) masked.cls0 = '0;
    if (!want.retire1) masked.cls1 = '0;
    if (!want.alloc) masked.cls = '0;
    if (!want.takeover) masked.old_cls = '0;
    if (!want.alloc) masked.armed = '0;
    return masked === want;
  endfunction

  always @(negedge clk) begin
    if (rst_n && edge_num > 0) begin
      lat_count_upd_t want_count;
      lat_slot_evt_t [2:0] want_evt;
      lat_rsp_res_t want_rsp0;
      lat_rsp_res_t want_rsp1;
      lat_req_res_t want_req;
      int s;

      want_count = exp_count.exists(edge_num) ? exp_count[edge_num] : '0;
      want_evt   = exp_evt.exists(edge_num) ? exp_evt[edge_num] : '0;
      want_rsp0  = exp_rsp0.exists(edge_num) ? exp_rsp0[edge_num] : '0;
      want_rsp1  = exp_rsp1.exists(edge_num) ? exp_rsp1[edge_num] : '0;
      want_req   = exp_req.exists(edge_num) ? exp_req[edge_num] : '0;
      if (!want_count.alloc) want_count.armed = 1'b0;

      if (!count_equal(count_upd, want_count)) begin
        fail($sformatf("count_upd %s, expected %s", count_str(count_upd), count_str(want_count)));
      end
      // An event without valid carries slot zero, as the table drives it.
      for (int i = 0; i < 3; i++) begin
        if (slot_evt[i] !== want_evt[i]) begin
          fail($sformatf(
               "slot_evt[%0d] %b/%0d, expected %b/%0d",
               i,
               slot_evt[i].valid,
               slot_evt[i].slot,
               want_evt[i].valid,
               want_evt[i].slot
               ));
        end
      end
      if (pay_we !== (exp_pay_we.exists(edge_num) ? exp_pay_we[edge_num] : 1'b0)) begin
        fail($sformatf("pay_we %b", pay_we));
      end else if (pay_we) begin
        if (int'(pay_slot) != exp_pay_slot[edge_num] || pay !== exp_pay[edge_num]) begin
          fail($sformatf(
               "payload slot %0d %0h, expected slot %0d %0h",
               pay_slot,
               pay,
               exp_pay_slot[edge_num],
               exp_pay[edge_num]
               ));
        end
      end
      if (!rsp_equal(rsp0_res, want_rsp0)) begin
        fail($sformatf("rsp0 result %s, expected %s", rsp_str(rsp0_res), rsp_str(want_rsp0)));
      end
      if (!rsp_equal(rsp1_res, want_rsp1)) begin
        fail($sformatf("rsp1 result %s, expected %s", rsp_str(rsp1_res), rsp_str(want_rsp1)));
      end
      if (!req_equal(req_res, want_req)) begin
        fail($sformatf("request result %s, expected %s", req_str(req_res), req_str(want_req)));
      end
      n_rsp_checked += int'(want_rsp0.valid) + int'(want_rsp1.valid);
      n_req_checked += int'(want_req.valid);

      s = int'(scan_slot);
      if (scan_state.valid !== m_valid[s]) begin
        fail($sformatf("scan slot %0d valid %b, expected %b", s, scan_state.valid, m_valid[s]));
      end else if (m_valid[s]) begin
        n_scan_checked++;
        if (scan_state.reported !== m_reported[s] || scan_state.old !== m_old[s]
            || scan_state.cls !== m_cls[s] || scan_state.id !== IdMaxW'(m_id[s])) begin
          fail($sformatf(
               "scan slot %0d reported %b old %b class %0d ID %0h, expected %b %b %0d %0h",
               s,
               scan_state.reported,
               scan_state.old,
               scan_state.cls,
               scan_state.id,
               m_reported[s],
               m_old[s],
               m_cls[s],
               m_id[s]
               ));
        end
      end

      exp_count.delete(edge_num);
      exp_evt.delete(edge_num);
      exp_pay_we.delete(edge_num);
      exp_pay_slot.delete(edge_num);
      exp_pay.delete(edge_num);
      exp_rsp0.delete(edge_num);
      exp_rsp1.delete(edge_num);
      exp_req.delete(edge_num);
    end
  end

  // REQUESTER VIEW
  // The traffic generator keeps the IDs that it has requested and not yet
  // closed with a final response, whatever the table made of them.
  bit open[Ids];
  int open_list[$];
  int last_req_id = -1;

  function automatic void open_add(int id);
    if (!open[id]) begin
      open[id] = 1'b1;
      open_list.push_back(id);
    end
  endfunction

  function automatic void open_drop(int id);
    open[id] = 1'b0;
    for (int i = 0; i < open_list.size(); i++) begin
      if (open_list[i] == id) begin
        open_list.delete(i);
        break;
      end
    end
  endfunction

  function automatic int pick(int q[$]);
    return q[$urandom_range(q.size()-1)];
  endfunction

  // KNOBS
  // Percentages unless named otherwise
  int gen_on = 0;
  int p_req = 60;
  int p_req_over = 5;  // above the outstanding target
  int out_target = Slots / 2;
  int p_rsp = 60;
  int w_progress = 30;
  int w_done = 45;
  int w_error = 10;
  int w_retry = 15;
  int p_dup = 2;
  int p_reuse = 5;
  int p_recent = 10;
  int p_same = 3;
  int p_orphan = 2;
  int p_ut_rsp = 20;
  int p_ut_req = 10;
  int p_scan = 10;
  bit scan_old = 1'b1;
  int id_pool = Ids;
  int settle_edges = 200;
  logic [TsW-1:0] ts_base;

  group_t forced[$];  // groups sent ahead of the generator

  function automatic rsp_kind_e pick_kind();
    int total = w_progress + w_done + w_error + w_retry;
    int roll = $urandom_range(total - 1);
    if (roll < w_progress) return RSP_PROGRESS;
    roll -= w_progress;
    if (roll < w_done) return RSP_DONE;
    roll -= w_done;
    if (roll < w_error) return RSP_ERROR;
    return RSP_RETRY;
  endfunction

  function automatic lat_req_t mk_req(int id);
    lat_req_t r;
    r = '0;
    r.valid = 1'b1;
    r.id = IdMaxW'(id);
    r.opcode = OpcodeW'($urandom);
    r.cls = ClassW'($urandom);
    r.addr = AddrMaxW'({$urandom, $urandom} & ((64'd1 << AddrW) - 1));
    return r;
  endfunction

  function automatic lat_rsp_t mk_rsp(int id, rsp_kind_e kind);
    lat_rsp_t r;
    r = '0;
    r.valid = 1'b1;
    r.id = IdMaxW'(id);
    r.kind = kind;
    return r;
  endfunction

  function automatic int new_id();
    int id;
    for (int tries = 0; tries < 64; tries++) begin
      id = $urandom_range(id_pool - 1);
      if (!open[id]) return id;
    end
    return -1;
  endfunction

  // Requester bookkeeping of a group, for forced groups too
  function automatic void account(group_t g);
    if (g.rsp0.valid && g.rsp0.kind != RSP_PROGRESS) open_drop(int'(g.rsp0.id));
    if (g.rsp1.valid && g.rsp1.kind != RSP_PROGRESS) open_drop(int'(g.rsp1.id));
    if (g.req.valid) begin
      open_add(int'(g.req.id));
      last_req_id = int'(g.req.id);
    end else begin
      last_req_id = -1;
    end
  endfunction

  function automatic lat_rsp_t gen_rsp(lat_rsp_t other, bit second);
    int id;
    rsp_kind_e kind;
    if ($urandom_range(99) >= p_rsp) return '0;
    kind = pick_kind();
    if (second && other.valid && $urandom_range(99) < p_same) begin
      id = int'(other.id);
    end else if (last_req_id >= 0 && $urandom_range(99) < p_recent) begin
      id = last_req_id;
    end else if (ut_list.size() > 0 && $urandom_range(99) < p_ut_rsp) begin
      id = pick(ut_list);
    end else if (open_list.size() == 0 || $urandom_range(99) < p_orphan) begin
      id = $urandom_range(id_pool - 1);
    end else begin
      id = pick(open_list);
    end
    return mk_rsp(id, kind);
  endfunction

  function automatic group_t gen_group();
    group_t g;
    int closed[$];
    int id;
    int want;
    g = '0;
    g.rsp0 = gen_rsp('0, 1'b0);
    if (g.rsp0.valid && g.rsp0.kind != RSP_PROGRESS) closed.push_back(int'(g.rsp0.id));
    g.rsp1 = gen_rsp(g.rsp0, 1'b1);
    if (g.rsp1.valid && g.rsp1.kind != RSP_PROGRESS) closed.push_back(int'(g.rsp1.id));
    want = (open_list.size() < out_target) ? p_req : p_req_over;
    if ($urandom_range(99) < want) begin
      if (closed.size() > 0 && $urandom_range(99) < p_reuse) begin
        id = pick(closed);
      end else if (open_list.size() > 0 && $urandom_range(99) < p_dup) begin
        id = pick(open_list);
      end else if (ut_list.size() > 0 && $urandom_range(99) < p_ut_req) begin
        id = pick(ut_list);
      end else begin
        id = new_id();
      end
      if (id >= 0) g.req = mk_req(id);
    end
    return g;
  endfunction

  function automatic lat_scan_set_t gen_scan();
    lat_scan_set_t set;
    int s;
    set = '0;
    if ($urandom_range(99) >= p_scan) return set;
    s = $urandom_range(Slots - 1);
    // Mostly valid slots, so that marks land
    for (int tries = 0; tries < 4 && !m_valid[s]; tries++) s = $urandom_range(Slots - 1);
    // A third on a slot that the next decision changes, where the mark is dropped
    if ($urandom_range(2) == 0) begin
      int next[$];
      next = next_event_slots();
      if (next.size() > 0) s = pick(next);
    end
    set.valid = 1'b1;
    set.slot = SlotMaxW'(s);
    set.reported = 1'($urandom);
    set.old = scan_old && 1'($urandom);
    return set;
  endfunction

  // Slots that the group deciding at the next edge retires, takes over or
  // allocates, from the table as the model holds it after this edge
  typedef int slot_list_t[$];

  function automatic slot_list_t next_event_slots();
    slot_list_t slots;
    group_t g;
    int s;
    if (!sent.exists(edge_num - 1)) return slots;
    g = sent[edge_num-1];
    if (g.rsp0.valid && g.rsp0.kind != RSP_PROGRESS) begin
      s = find_slot(g.rsp0.id[IdW-1:0]);
      if (s >= 0) slots.push_back(s);
    end
    if (g.rsp1.valid && g.rsp1.kind != RSP_PROGRESS) begin
      s = find_slot(g.rsp1.id[IdW-1:0]);
      if (s >= 0) slots.push_back(s);
    end
    if (g.req.valid) begin
      s = find_slot(g.req.id[IdW-1:0]);
      if (s < 0) begin
        for (int i = 0; i < Slots; i++) begin
          if (!m_valid[i]) begin
            s = i;
            break;
          end
        end
      end
      if (s >= 0) slots.push_back(s);
    end
    return slots;
  endfunction

  // EDGE PROCESS
  // At every edge the model takes the group of two edges before and the
  // scanner marks of the cycle just ended, then the next group is driven.
  always @(posedge clk) begin
    if (rst_n) begin
      group_t g;
      edge_num++;
      model_edge(edge_num);

      g = '0;
      if (forced.size() > 0) begin
        g = forced.pop_front();
      end else if (gen_on != 0) begin
        g = gen_group();
        account(g);
      end
      g.req.ts = ts_base + TsW'(edge_num);
      g.rsp0.ts = ts_base + TsW'(edge_num);
      g.rsp1.ts = ts_base + TsW'(edge_num);
      g.req.armed = g.req.valid && 1'($urandom);
      g.rsp0.armed = g.rsp0.valid && 1'($urandom);
      g.rsp1.armed = g.rsp1.valid && 1'($urandom);
      g.rsp0.settling = g.rsp0.valid && (edge_num < settle_edges);
      g.rsp1.settling = g.rsp1.valid && (edge_num < settle_edges);
      sent[edge_num] = g;
      n_busy += int'(g.req.valid && g.rsp0.valid && g.rsp1.valid);
      req  <= g.req;
      rsp0 <= g.rsp0;
      rsp1 <= g.rsp1;

      scan_set_drive();
    end
  end

  lat_scan_set_t scan_next;

  task automatic scan_set_drive();
    scan_next = gen_scan();
    sent_scan[edge_num+1] = scan_next;
    scan_set <= scan_next;
    // Most reads on a valid slot or one changed at this edge, so that the
    // checks see marks and IDs
    case ($urandom_range(
        3
    ))
      0: scan_slot <= SlotMaxW'($urandom_range(Slots - 1));
      1: scan_slot <= (last_events.size() > 0) ? SlotMaxW'(pick(last_events)) : '0;
      default: scan_slot <= SlotMaxW'(valid_slot());
    endcase
  endtask

  always @(posedge clk) begin
    edge_total++;
    if (edge_total > Watchdog) begin
      $display("watchdog: %0d edges", edge_num);
      $display("TEST FAILED");
      $finish;
    end
  end

  // SEQUENCES
  task automatic wait_edges(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_forced();
    while (forced.size() > 0) @(posedge clk);
  endtask

  // Queues one group and keeps the requester view
  task automatic send(group_t g);
    forced.push_back(g);
    account(g);
  endtask

  // Queues one group behind at most one other, so the groups leave back to back
  task automatic send_next(group_t g);
    send(g);
    while (forced.size() >= 2) @(posedge clk);
  endtask

  task automatic send_idle(int n);
    repeat (n) forced.push_back('0);
  endtask

  function automatic int valid_slot();
    int s;
    for (int tries = 0; tries < 16; tries++) begin
      s = $urandom_range(Slots - 1);
      if (m_valid[s]) break;
    end
    return s;
  endfunction

  // An ID the model holds in a slot, for a response that frees it
  function automatic int tracked_id();
    int s;
    for (int tries = 0; tries < 1000; tries++) begin
      s = $urandom_range(Slots - 1);
      if (m_valid[s]) return int'(m_id[s]);
    end
    return 0;
  endfunction

  // Opens requests on new IDs until the requester holds n
  task automatic fill_to(int n);
    group_t g;
    int id;
    while (open_list.size() < n) begin
      id = new_id();
      if (id < 0) break;
      g = '0;
      g.req = mk_req(id);
      send(g);
    end
  endtask

  task automatic run_random(int edges);
    gen_on = 1;
    wait_edges(edges);
    gen_on = 0;
  endtask

  // Random CHI-like traffic, filling and draining the table
  task automatic seq_random();
    for (int phase = 0; phase < 6; phase++) begin
      out_target = (phase % 2 == 0) ? Slots / 2 : Slots + Slots / 8;
      p_req_over = (phase % 2 == 0) ? 5 : 40;
      p_rsp = (phase % 2 == 0) ? 60 : 25;
      run_random(2500);
    end
  endtask

  // A final response and a request on one ID at one edge, and responses one
  // cycle after their request
  task automatic seq_reuse();
    id_pool = (Ids < 32) ? Ids : 32;
    w_progress = 10;
    w_done = 60;
    w_error = 15;
    w_retry = 15;
    p_reuse = 60;
    p_recent = 40;
    p_rsp = 80;
    p_req = 90;
    p_orphan = 1;
    run_random(6000);
  endtask

  // Final responses to one ID on both channels at one edge
  task automatic seq_same_final();
    group_t g;
    int id;
    w_progress = 10;
    p_same = 60;
    p_rsp = 70;
    run_random(3000);
    // Directed: both finals, and with a request on the ID
    fill_to(Slots / 2);
    for (int i = 0; i < 50; i++) begin
      id = pick(open_list);
      g = '0;
      g.rsp0 = mk_rsp(id, RSP_DONE);
      g.rsp1 = mk_rsp(id, ($urandom_range(1) == 1) ? RSP_ERROR : RSP_RETRY);
      if (i % 2 == 1) g.req = mk_req(id);
      send(g);
    end
    wait_forced();
    send_idle(6);
    wait_forced();
  endtask

  // A full table, a final response and a request for a new ID at one edge
  task automatic seq_full();
    group_t g;
    int a;
    int b;
    int id;
    fill_to(Slots);
    for (int i = 0; i < 400; i++) begin
      g = '0;
      a = pick(open_list);
      g.rsp0 = mk_rsp(a, (i % 3 == 0) ? RSP_RETRY : RSP_DONE);
      if (i % 4 == 1) begin
        b = pick(open_list);
        if (b != a) g.rsp1 = mk_rsp(b, RSP_ERROR);
      end else if (i % 4 == 2) begin
        // the final on rsp1 and a PROGRESS on rsp0
        g.rsp1 = g.rsp0;
        g.rsp0 = '0;
        b = pick(open_list);
        if (b != a) g.rsp0 = mk_rsp(b, RSP_PROGRESS);
      end
      id = new_id();
      if (id >= 0) g.req = mk_req(id);
      send_next(g);
      // Refill after two finals, so the table is full again
      fill_to(Slots);
    end
    // One request too many, then the response and request at one edge again
    g = '0;
    g.req = mk_req(new_id());
    send(g);
    g = '0;
    g.rsp1 = mk_rsp(pick(open_list), RSP_DONE);
    g.req = mk_req(new_id());
    send(g);
    send_idle(6);
    wait_forced();
  endtask

  // Untracked IDs: PROGRESS, final and duplicate requests
  task automatic seq_untracked();
    group_t g;
    int id;
    settle_edges = 0;
    fill_to(Slots + Slots / 4);
    send_idle(4);
    wait_forced();
    for (int i = 0; i < 300; i++) begin
      if (ut_list.size() == 0) break;
      id = pick(ut_list);
      g  = '0;
      case (i % 6)
        0: g.rsp0 = mk_rsp(id, RSP_PROGRESS);
        1: begin
          // PROGRESS and a request on one untracked ID: silent, then a duplicate
          g.rsp0 = mk_rsp(id, RSP_PROGRESS);
          g.req  = mk_req(id);
        end
        2: begin
          // final and a request on one untracked ID: the request is new
          g.rsp0 = mk_rsp(id, RSP_DONE);
          g.req  = mk_req(id);
        end
        3: g.req = mk_req(id);
        4: g.rsp1 = mk_rsp(id, (i % 12 == 4) ? RSP_RETRY : RSP_ERROR);
        default: begin
          // final for the untracked ID on both channels: rsp1 becomes an orphan
          g.rsp0 = mk_rsp(id, RSP_DONE);
          g.rsp1 = mk_rsp(id, RSP_DONE);
        end
      endcase
      send(g);
      send_idle(2 + $urandom_range(2));
      wait_forced();
      if (ut_list.size() < 8) fill_to(open_list.size() + 16);
    end
    // Back to back on one ID, so each handshake needs the update of the edge before
    for (int i = 0; i < 100; i++) begin
      id = new_id();
      if (id < 0) break;
      g = '0;
      g.req = mk_req(id);
      if (i % 5 == 4) begin
        // a duplicate of an untracked ID takes the slot a final frees
        g.rsp0 = mk_rsp(tracked_id(), RSP_DONE);
        if (ut_list.size() > 0) id = pick(ut_list);
        g.req = mk_req(id);
      end
      send_next(g);
      g = '0;
      case (i % 5)
        0: g.rsp0 = mk_rsp(id, RSP_PROGRESS);
        1: g.rsp1 = mk_rsp(id, RSP_DONE);
        2: g.req = mk_req(id);
        3: g.rsp0 = mk_rsp(id, RSP_RETRY);
        default: g.rsp1 = mk_rsp(id, RSP_DONE);
      endcase
      send_next(g);
      g = '0;
      if (i % 5 == 3) begin
        // the untracked final was at the edge before, so this request is new
        g.req = mk_req(id);
      end else if (i % 5 == 4) begin
        g.req = mk_req(new_id());
      end
      send_next(g);
    end
    send_idle(4);
    wait_forced();

    // Free slots, then duplicates of untracked IDs take a slot
    for (int i = 0; i < 40; i++) begin
      g = '0;
      g.rsp0 = mk_rsp(pick(open_list), RSP_DONE);
      if (ut_list.size() > 0 && i % 2 == 0) g.req = mk_req(pick(ut_list));
      send(g);
      send_idle(2);
      wait_forced();
    end
    send_idle(6);
    wait_forced();
    p_ut_rsp   = 50;
    p_ut_req   = 30;
    out_target = Slots + Slots / 8;
    run_random(3000);
  endtask

  // Duplicates and takeovers with class changes
  task automatic seq_takeover();
    group_t g;
    int id;
    p_dup = 25;
    p_recent = 30;
    run_random(4000);
    fill_to(Slots / 2);
    for (int i = 0; i < 100; i++) begin
      id = pick(open_list);
      g  = '0;
      if (i % 3 == 0) g.rsp0 = mk_rsp(id, RSP_PROGRESS);
      g.req = mk_req(id);
      send(g);
      if (i % 2 == 0) begin
        // response one cycle after the takeover
        g = '0;
        g.rsp1 = mk_rsp(id, (i % 4 == 0) ? RSP_DONE : RSP_PROGRESS);
        send(g);
      end
    end
    send_idle(6);
    wait_forced();
  endtask

  // Every slot busy, then a request and responses on both channels at every
  // edge. Each edge has one or two finals while the table is full and none
  // or one when a slot is free, so the table stays full and every request
  // takes a slot freed at its own edge or the edge before.
  task automatic seq_throughput();
    group_t g;
    int finals;
    int ids[$];
    int taken;
    p_scan = 5;
    scan_old = 1'b0;
    settle_edges = 0;
    fill_to(Slots);
    wait_forced();
    for (int i = 0; i < ThroughputCycles; i++) begin
      g = '0;
      finals = (open_list.size() == Slots) ? $urandom_range(1, 2) : $urandom_range(1);
      ids.delete();
      while (ids.size() < 2) begin
        taken = (last_req_id >= 0 && $urandom_range(9) == 0) ? last_req_id : pick(open_list);
        if (ids.size() == 0 || ids[0] != taken) ids.push_back(taken);
      end
      g.rsp0 = mk_rsp(
          ids[0], (finals >= 1) ? (($urandom_range(4) == 0) ? RSP_ERROR : RSP_DONE) : RSP_PROGRESS);
      g.rsp1 = mk_rsp(ids[1], (finals == 2) ? RSP_DONE : RSP_PROGRESS);
      if (finals == 1 && $urandom_range(1) == 1) begin
        g.rsp0.kind = RSP_PROGRESS;
        g.rsp1.kind = RSP_DONE;
      end
      g.req = mk_req(new_id());
      send_next(g);
    end
    send_idle(6);
    wait_forced();
  endtask

  // Reset in mid-traffic: the table and the untracked set come out empty, and
  // the requester still holds its open IDs, whose responses are then stale.
  task automatic do_reset();
    int keep_gen;
    keep_gen = gen_on;
    gen_on   = 0;
    @(negedge clk);
    rst_n = 1'b0;
    forced.delete();
    model_reset();
    exp_count.delete();
    exp_evt.delete();
    exp_pay_we.delete();
    exp_pay_slot.delete();
    exp_pay.delete();
    exp_rsp0.delete();
    exp_rsp1.delete();
    exp_req.delete();
    sent.delete();
    sent_scan.delete();
    edge_num = 0;
    req = '0;
    rsp0 = '0;
    rsp1 = '0;
    scan_set = '0;
    n_resets++;
    repeat (1 + $urandom_range(3)) @(negedge clk);
    if (count_upd !== '0 || slot_evt !== '0 || pay_we !== 1'b0 || rsp0_res !== '0
        || rsp1_res !== '0 || req_res !== '0) begin
      fail("outputs not cleared in reset");
    end
    rst_n  = 1'b1;
    gen_on = keep_gen;
  endtask

  task automatic seq_reset();
    settle_edges = 100;
    for (int i = 0; i < 3; i++) begin
      out_target = (i == 1) ? Slots + Slots / 8 : Slots / 2;
      p_rsp = (i == 1) ? 25 : 60;
      p_req_over = (i == 1) ? 40 : 5;
      gen_on = 1;
      wait_edges(1500 + $urandom_range(500));
      do_reset();
    end
    run_random(1500);
  endtask

  // GOALS
  task automatic goal(string name, int seen, int least);
    if (seen < least) begin
      errors++;
      $error("goal %s: %0d seen, at least %0d wanted", name, seen, least);
    end
  endtask

  task automatic check_goals();
    bit can_fill = Ids > Slots;
    goal("responses checked", n_rsp_checked, 100);
    goal("requests checked", n_req_checked, 100);
    case (test)
      "random": begin
        goal("takeovers", n_takeover, 10);
        goal("exact latencies", n_exact, 1000);
        goal("old latencies", n_old_lat, 1);
        goal("orphans", n_orphan, 1);
        goal("stale", n_stale, 1);
        goal("next-cycle responses", n_next, 10);
        goal("scanner marks", n_scan_set, 100);
        if (can_fill) begin
          goal("full", n_full, 10);
          goal("full table allocations", n_l1, 10);
          goal("untracked finals", n_ut_final, 1);
        end
      end
      "reuse": begin
        goal("reuse at one edge", n_reuse, 200);
        goal("next-cycle responses", n_next, 200);
      end
      "same_final": goal("two finals on one ID", n_l9, 100);
      "full": begin
        goal("full table allocations", n_l1, 400);
        goal("two finals and a request on a full table", n_l1_two, 50);
        goal("full", n_full, 1);
      end
      "untracked": begin
        goal("untracked PROGRESS", n_ut_progress, 20);
        goal("untracked finals", n_ut_final, 20);
        goal("PROGRESS and request on one untracked ID", n_ut_progress_req, 10);
        goal("final and request on one untracked ID", n_ut_final_req, 10);
        goal("untracked duplicate, full", n_ut_dup_full, 10);
        goal("untracked duplicate, allocated", n_ut_dup_alloc, 5);
        goal("orphans", n_orphan, 10);
      end
      "takeover": begin
        goal("takeovers", n_takeover, 200);
        goal("takeovers with a class change", n_takeover_cls, 100);
        goal("next-cycle responses", n_next, 50);
      end
      "reset": begin
        goal("resets", n_resets, 3);
        goal("stale responses after a reset", n_stale_after_reset, 20);
        goal("exact latencies", n_exact, 1000);
      end
      "throughput": begin
        goal("exact latencies", n_exact, ThroughputCycles);
        goal("edges with a request and two responses", n_busy, ThroughputCycles);
        goal("full table allocations", n_l1, ThroughputCycles / 3);
        goal("two finals and a request on a full table", n_l1_two, ThroughputCycles / 8);
        if (n_full != 0 || n_old_lat != 0 || n_orphan != 0 || n_stale != 0 || n_ut_final != 0) begin
          errors++;
          $error("throughput: %0d untracked requests, %0d old, %0d orphan, %0d stale responses",
                 n_full, n_old_lat, n_orphan, n_stale);
        end
        goal("requests", n_alloc, ThroughputCycles + Slots);
      end
      default: begin
        errors++;
        $error("unknown test %s", test);
      end
    endcase
  endtask

  initial begin
    req = '0;
    rsp0 = '0;
    rsp1 = '0;
    scan_set = '0;
    scan_slot = '0;
    if (!$value$plusargs("test=%s", test)) test = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    ts_base = {$urandom, 32'hFFFF_FFFF - 32'($urandom_range(20000))};
    model_reset();

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);

    case (test)
      "random": seq_random();
      "reuse": seq_reuse();
      "same_final": seq_same_final();
      "full": seq_full();
      "untracked": seq_untracked();
      "takeover": seq_takeover();
      "throughput": seq_throughput();
      "reset": seq_reset();
      default: ;
    endcase
    gen_on = 0;
    wait_forced();
    wait_edges(8);

    check_goals();
    $display("%s: %0d responses and %0d requests checked, %0d scanner states", test, n_rsp_checked,
             n_req_checked, n_scan_checked);
    $display(
        "allocations %0d, full %0d, full-table allocations %0d (two finals %0d), takeovers %0d",
        n_alloc, n_full, n_l1, n_l1_two, n_takeover);
    $display(
        "two finals on one ID %0d, reuse %0d, next-cycle %0d, untracked PROGRESS %0d final %0d",
        n_l9, n_reuse, n_next, n_ut_progress, n_ut_final);
    $display("exact latencies %0d, old %0d, orphans %0d, stale %0d, scanner marks %0d dropped %0d",
             n_exact, n_old_lat, n_orphan, n_stale, n_scan_set, n_scan_drop);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
