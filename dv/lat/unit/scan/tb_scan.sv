// Unit testbench of the age scanner with a behavioural table and a timeout model.
module tb_scan #(
    parameter int unsigned Slots = 64
);
  import gz_lat_pkg::*;

  localparam int unsigned AddrW = 52;
  localparam int unsigned SlotW = $clog2(Slots);
  localparam int Hot = 6;  // slots that take most of the traffic
  localparam int SetLag = 2;  // mark set edge after the compare's closing edge
  localparam int TmoLag = StgSrc;  // tmo_o load edge after the compare's closing edge
  localparam int RdBound = Slots + 8;
  localparam int WatchdogCycles = 400000;
  localparam logic [StampW-1:0] Half = 32'h8000_0000;

  typedef struct {
    int                  slot;
    logic [IdMaxW-1:0]   id;
    logic [ClassW-1:0]   cls;
    logic [OpcodeW-1:0]  opcode;
    logic [AddrMaxW-1:0] addr;
    logic [StampW-1:0]   start;
    int                  alloc_edge;
    int                  end_edge;    // retirement or takeover, -1 while it owns its slot
    int                  old_edge;    // edge of the accepted old mark
    int                  rep_edge;    // edge of the accepted reported mark
    int                  tmo_count;
    int                  first_over;  // first cycle with the age above TIMEOUT
    int                  first_old;   // first cycle with the raw age at 2^31 or more
  } txn_t;

  typedef struct {
    logic             valid;
    logic [SlotW-1:0] slot;
  } evt_t;

  typedef struct {
    int                             edge_num;
    logic [Classes-1:0][StampW-1:0] timeout;
  } cfg_change_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   edge_n = 0;  // edges since the end of reset
  int   errors = 0;

  always #5 clk = !clk;

  // DUT
  logic            [     TsW-1:0]             now_q;
  run_state_e                                 run_q;
  logic            [ Classes-1:0][StampW-1:0] timeout_q;
  logic                                       pay_we_q;
  logic            [SlotMaxW-1:0]             pay_slot_q;
  lat_scan_pay_t                              pay_q;
  lat_slot_evt_t   [         2:0]             slot_evt_q;
  logic            [SlotMaxW-1:0]             scan_slot;
  lat_slot_state_t                            scan_state;
  lat_scan_set_t                              scan_set;
  lat_tmo_t                                   tmo;
  logic                                       slot_rd_q;
  logic            [SlotMaxW-1:0]             slot_rd_index_q;
  logic                                       slot_rd_busy;
  logic                                       slot_rd_done;
  lat_slot_info_t                             slot_info;
  lat_slot_state_t                            state_q         [Slots];

  assign scan_state = state_q[scan_slot[SlotW-1:0]];

  gz_lat_scan #(
      .AddrW(AddrW),
      .Slots(Slots)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .now_i          (now_q),
      .run_state_i    (run_q),
      .timeout_i      (timeout_q),
      .pay_we_i       (pay_we_q),
      .pay_slot_i     (pay_slot_q),
      .pay_i          (pay_q),
      .slot_evt_i     (slot_evt_q),
      .scan_slot_o    (scan_slot),
      .scan_state_i   (scan_state),
      .scan_set_o     (scan_set),
      .tmo_o          (tmo),
      .slot_rd_i      (slot_rd_q),
      .slot_rd_index_i(slot_rd_index_q),
      .slot_rd_busy_o (slot_rd_busy),
      .slot_rd_done_o (slot_rd_done),
      .slot_info_o    (slot_info)
  );

  // TABLE MODEL
  // The model holds the table after the edge being planned; the DUT sees it
  // through registers loaded at that edge.
  txn_t txns[int];
  int owner[Slots];
  logic rep_mark[Slots];
  logic old_mark[Slots];
  int next_uid = 0;
  logic [TsW-1:0] now_hist[int];
  run_state_e run_hist[int];
  cfg_change_t cfg_log[$];
  int pending_tmo[int];  // load edge of an expected tmo_o, by transaction
  int tmo_at[int];  // transaction expected at a tmo_o load edge

  // next values, loaded at the coming edge
  logic [TsW-1:0] now_nx;
  run_state_e run_nx;
  logic [Classes-1:0][StampW-1:0] timeout_nx;
  logic pay_we_nx;
  logic [SlotMaxW-1:0] pay_slot_nx;
  lat_scan_pay_t pay_nx;
  lat_slot_evt_t [2:0] slot_evt_nx;
  logic slot_rd_nx;
  logic [SlotMaxW-1:0] slot_rd_index_nx;

  // stimulus knobs
  int p_retire = 0;  // per mille, each response channel
  int p_alloc = 0;  // per mille
  int p_hot = 800;  // per mille of picks that go to the hot slots
  int p_read = 0;  // per mille of idle cycles that start a slot read
  int p_run = 0;  // per mille of cycles that change the run state
  run_state_e run_want = ST_ARMED;  // run state while p_run is zero
  logic rd_req = 1'b0;  // directed slot read, taken when no read is in flight
  int rd_req_index = 0;
  int rd_req_offset = -1;  // edge after the command of a directed retirement, -1 for none
  logic rd_req_realloc = 1'b0;
  int watch[int];  // transactions with a deadline running
  logic [Classes-1:0][StampW-1:0] cfg_prev = '0;
  int jump_gap = 0;  // least cycles between now jumps, 0 for none
  int jump_max = 0;
  int last_jump = 0;
  int sched_retire[int][$];
  int sched_alloc[int];
  logic [ClassW-1:0] sched_cls[int];

  // statistics
  int n_tmo = 0;
  int n_tmo_armed = 0;
  int n_old = 0;
  int n_sets_dropped = 0;
  int n_reads = 0;
  int n_reads_changed = 0;
  int n_reads_invalid = 0;
  int n_events = 0;

  function automatic logic [Classes-1:0][StampW-1:0] cfg_at(int c);
    for (int i = cfg_log.size() - 1; i >= 0; i--) begin
      if (cfg_log[i].edge_num < c) return cfg_log[i].timeout;
    end
    return cfg_log[0].timeout;
  endfunction

  function automatic logic [StampW-1:0] raw_age(int uid, int c);
    return now_hist[c][StampW-1:0] - txns[uid].start;
  endfunction

  // Age at the compare of cycle c, with the old mark as the table held it then
  function automatic logic [StampW-1:0] age_at(int uid, int c);
    if (txns[uid].old_edge >= 0 && txns[uid].old_edge <= c - 1) return StampMax;
    return raw_age(uid, c);
  endfunction

  function automatic int max2(int a, int b);
    return (a > b) ? a : b;
  endfunction

  function automatic int pick_slot();
    if ($urandom_range(999) < p_hot) return $urandom_range(Hot - 1);
    return $urandom_range(Slots - 1);
  endfunction

  task automatic fail(string msg);
    $error("edge %0d: %s", edge_n + 1, msg);
    errors++;
  endtask

  // SLOT READ MODEL
  int             rd_cmd_edge = -1;
  int             rd_index = 0;
  logic           rd_busy_m = 1'b0;
  logic           rd_changed_m = 1'b0;
  lat_slot_info_t rd_snap             [$];
  int             rd_check_edge = -1;

  function automatic lat_slot_info_t snapshot(int s, int c);
    lat_slot_info_t info;
    info = '0;
    if (owner[s] >= 0) begin
      int uid = owner[s];
      info.valid    = 1'b1;
      info.reported = rep_mark[s];
      info.old      = old_mark[s];
      info.cls      = txns[uid].cls;
      info.opcode   = txns[uid].opcode;
      info.id       = txns[uid].id;
      info.start    = txns[uid].start;
      info.age      = age_at(uid, c);
      info.addr     = txns[uid].addr;
    end
    return info;
  endfunction

  // PER CYCLE
  // At the falling edge of the cycle that ends with edge c: check the
  // outputs, then plan what the table commits at edge c.
  always @(negedge clk) begin
    if (rst_n) cycle_step();
  end

  task automatic cycle_step();
    begin
      int c;
      lat_scan_set_t set;
      lat_tmo_t t;
      evt_t ev[3];
      logic [Classes-1:0][StampW-1:0] cfg;
      int ev_alloc_slot;
      logic [ClassW-1:0] ev_alloc_cls;
      int done_edge;
      logic [127:0] filler;

      c = edge_n + 1;
      set = scan_set;
      t = tmo;
      now_hist[c] = now_q;
      run_hist[c] = run_q;
      cfg = timeout_q;

      // timeouts loaded at edge c - 1
      if (tmo_at.exists(c - 1)) begin
        int uid = tmo_at[c-1];
        int v = c - 1 - TmoLag;
        if (!t.valid) begin
          fail($sformatf(
               "expected a timeout of transaction %0d (slot %0d, compare at %0d)",
               uid,
               txns[uid].slot,
               v
               ));
        end else begin
          if (t.slot != SlotMaxW'(txns[uid].slot) || t.id != txns[uid].id || t.cls != txns[uid].cls
              || t.opcode != txns[uid].opcode) begin
            fail($sformatf(
                 "timeout slot %0d id %h class %0d opcode %h, expected %0d %h %0d %h",
                 t.slot,
                 t.id,
                 t.cls,
                 t.opcode,
                 txns[uid].slot,
                 txns[uid].id,
                 txns[uid].cls,
                 txns[uid].opcode
                 ));
          end
          if (t.ts != now_hist[v]) begin
            fail($sformatf("timeout ts %0d, expected %0d", t.ts, now_hist[v]));
          end
          if (t.age != age_at(uid, v)) begin
            fail($sformatf("timeout age %0d, expected %0d", t.age, age_at(uid, v)));
          end
          if (t.armed != (run_hist[v] == ST_ARMED)) begin
            fail($sformatf("timeout armed %b in run state %s", t.armed, run_hist[v].name()));
          end
          txns[uid].tmo_count++;
          n_tmo++;
          if (t.armed) n_tmo_armed++;
        end
        tmo_at.delete(c - 1);
        pending_tmo.delete(uid);
      end else if (t.valid) begin
        fail($sformatf("timeout of slot %0d id %h with no accepted reported mark", t.slot, t.id));
      end

      // slot read outputs
      if (rd_check_edge == c - 1) begin
        lat_slot_info_t got;
        got = slot_info;
        if (got.changed !== rd_changed_m) begin
          fail($sformatf(
               "slot read of %0d: changed %b, expected %b", rd_index, got.changed, rd_changed_m));
        end
        if (rd_changed_m) begin
          n_reads_changed++;
          if (!got.valid) begin
            lat_slot_info_t z;
            z = got;
            z.changed = 1'b0;
            if (z != '0)
              fail($sformatf("slot read of %0d: invalid slot with fields %h", rd_index, got));
          end
        end else begin
          logic found;
          found = 1'b0;
          foreach (rd_snap[i]) begin
            if (got == rd_snap[i]) found = 1'b1;
          end
          if (!found) begin
            fail($sformatf(
                 "slot read of %0d: %p matches no state between command and done", rd_index, got));
            if (rd_snap.size() > 0) $display("  first state %p", rd_snap[0]);
          end
          if (!got.valid) n_reads_invalid++;
        end
        rd_check_edge = -1;
      end
      if (slot_rd_busy !== rd_busy_m) begin
        fail($sformatf("slot_rd_busy_o %b, expected %b", slot_rd_busy, rd_busy_m));
      end
      done_edge = -1;
      if (rd_busy_m) begin
        rd_snap.push_back(snapshot(rd_index, c));
        if (slot_rd_done) begin
          done_edge = c;
          if (c - rd_cmd_edge > RdBound) begin
            fail($sformatf("slot read done %0d cycles after its command", c - rd_cmd_edge));
          end
          rd_check_edge = c;
          rd_busy_m = 1'b0;
          n_reads++;
        end else if (c - rd_cmd_edge > RdBound) begin
          fail($sformatf(
               "slot read of %0d still busy %0d cycles after its command", rd_index, c - rd_cmd_edge
               ));
          rd_busy_m = 1'b0;
        end
      end else if (slot_rd_done) begin
        fail("slot_rd_done_o with no read in flight");
      end

      // timeout and old deadlines, started again when the TIMEOUTs change
      if (cfg != cfg_prev) begin
        foreach (watch[uid]) begin
          if (txns[uid].first_over >= 0) txns[uid].first_over = -1;
        end
        cfg_prev = cfg;
      end
      for (int s = 0; s < Slots; s++) begin
        if (owner[s] >= 0) begin
          int uid = owner[s];
          if (txns[uid].first_over == -1 && txns[uid].rep_edge < 0 && cfg[txns[uid].cls] != '0
              && age_at(
                  uid, c
              ) > cfg[txns[uid].cls]) begin
            txns[uid].first_over = c;
            watch[uid] = 1;
          end
          if (txns[uid].first_old == -1 && txns[uid].old_edge < 0 && raw_age(uid, c) >= Half) begin
            txns[uid].first_old = c;
            watch[uid] = 1;
          end
        end
      end
      foreach (watch[uid]) begin
        // A compare of the transaction's own allocation is cancelled, so the
        // bound counts from the third edge after it, which a jump of now_i can
        // reach ahead of TIMEOUT.
        if (txns[uid].first_over >= 0) begin
          int from = max2(txns[uid].first_over, txns[uid].alloc_edge + 3);
          if (txns[uid].rep_edge >= 0) begin
            txns[uid].first_over = -2;
          end else if (txns[uid].end_edge >= 0 && txns[uid].end_edge <= from + Slots - 1 + SetLag) begin
            txns[uid].first_over = -2;
          end else if (c > from + Slots - 1 + SetLag) begin
            fail($sformatf(
                 "transaction %0d on slot %0d over TIMEOUT from cycle %0d, not reported",
                 uid,
                 txns[uid].slot,
                 txns[uid].first_over
                 ));
            txns[uid].first_over = -2;
          end
        end
        if (txns[uid].first_old >= 0) begin
          int from = max2(txns[uid].first_old, txns[uid].alloc_edge + 3);
          if (txns[uid].old_edge >= 0) begin
            txns[uid].first_old = -2;
          end else if (txns[uid].end_edge >= 0 && txns[uid].end_edge <= from + Slots - 1 + SetLag) begin
            txns[uid].first_old = -2;
          end else if (c > from + Slots - 1 + SetLag) begin
            fail($sformatf(
                 "transaction %0d on slot %0d at age 2^31 from cycle %0d, not marked old",
                 uid,
                 txns[uid].slot,
                 txns[uid].first_old
                 ));
            txns[uid].first_old = -2;
          end
        end
        if (txns[uid].first_over < 0 && txns[uid].first_old < 0) watch.delete(uid);
      end

      // events of edge c
      foreach (ev[i]) ev[i] = '{valid: 1'b0, slot: '0};
      ev_alloc_slot = -1;
      ev_alloc_cls  = '0;
      if (sched_retire.exists(c)) begin
        for (int i = 0; i < sched_retire[c].size(); i++) begin
          int s = sched_retire[c][i];
          if (i < 2 && owner[s] >= 0 && !(i == 1 && ev[0].valid && ev[0].slot == SlotW'(s))) begin
            ev[i] = '{valid: 1'b1, slot: SlotW'(s)};
          end
        end
        sched_retire.delete(c);
      end
      for (int i = 0; i < 2; i++) begin
        if (!ev[i].valid && $urandom_range(999) < p_retire) begin
          int s = pick_slot();
          if (owner[s] >= 0 && !(ev[0].valid && ev[0].slot == SlotW'(s))) begin
            ev[i] = '{valid: 1'b1, slot: SlotW'(s)};
          end
        end
      end
      if (sched_alloc.exists(c)) begin
        ev_alloc_slot = sched_alloc[c];
        ev_alloc_cls  = sched_cls[c];
        sched_alloc.delete(c);
        sched_cls.delete(c);
      end else if ($urandom_range(999) < p_alloc) begin
        ev_alloc_slot = pick_slot();
        ev_alloc_cls  = ClassW'($urandom_range(Classes - 1));
      end
      if (ev_alloc_slot >= 0) ev[2] = '{valid: 1'b1, slot: SlotW'(ev_alloc_slot)};

      // mark set at edge c; an event on the slot at the same edge wins
      if (set.valid) begin
        int   s = int'(set.slot);
        logic hit;
        hit = 1'b0;
        foreach (ev[i]) if (ev[i].valid && ev[i].slot == SlotW'(s)) hit = 1'b1;
        if (s >= Slots) begin
          fail($sformatf("mark set on slot %0d", s));
        end else if (owner[s] < 0 || hit) begin
          n_sets_dropped++;
        end else begin
          int uid = owner[s];
          int v = c - SetLag;
          logic [Classes-1:0][StampW-1:0] cfg_v;
          cfg_v = cfg_at(v);
          if (txns[uid].alloc_edge >= v) begin
            fail($sformatf(
                 "mark set on slot %0d for transaction %0d, allocated at %0d after the compare at %0d",
                 s,
                 uid,
                 txns[uid].alloc_edge,
                 v
                 ));
          end
          if (set.reported) begin
            if (rep_mark[s]) fail($sformatf("slot %0d reported twice", s));
            if (cfg_v[txns[uid].cls] == '0 || age_at(uid, v) <= cfg_v[txns[uid].cls]) begin
              fail($sformatf(
                   "slot %0d reported at age %0d with TIMEOUT %0d",
                   s,
                   age_at(
                       uid, v
                   ),
                   cfg_v[txns[uid].cls]
                   ));
            end
            rep_mark[s] = 1'b1;
            txns[uid].rep_edge = c;
            pending_tmo[uid] = c + TmoLag - SetLag;
            tmo_at[c+TmoLag-SetLag] = uid;
          end
          if (set.old) begin
            if (old_mark[s]) fail($sformatf("slot %0d marked old twice", s));
            if (raw_age(uid, v) < Half) begin
              fail($sformatf("slot %0d marked old at age %0d", s, raw_age(uid, v)));
            end
            old_mark[s] = 1'b1;
            txns[uid].old_edge = c;
            n_old++;
          end
        end
      end

      // apply the events: two retirements, then the allocation or takeover
      for (int i = 0; i < 2; i++) begin
        if (ev[i].valid) begin
          int s = int'(ev[i].slot);
          txns[owner[s]].end_edge = c;
          owner[s] = -1;
          rep_mark[s] = 1'b0;
          old_mark[s] = 1'b0;
          n_events++;
        end
      end
      pay_we_nx = 1'b0;
      pay_slot_nx = '0;
      filler = {$urandom(), $urandom(), $urandom(), $urandom()};
      pay_nx = filler[$bits(lat_scan_pay_t)-1:0];
      if (ev_alloc_slot >= 0) begin
        int   s = ev_alloc_slot;
        txn_t n;
        if (owner[s] >= 0) txns[owner[s]].end_edge = c;
        n.slot = s;
        n.id = IdMaxW'($urandom());
        n.cls = ev_alloc_cls;
        n.opcode = OpcodeW'($urandom());
        n.addr = AddrMaxW'({$urandom(), $urandom()}) & ((64'd1 << AddrW) - 1);
        n.start = (c >= 2) ? now_hist[c-2][StampW-1:0] : now_hist[1][StampW-1:0];
        n.alloc_edge = c;
        n.end_edge = -1;
        n.old_edge = -1;
        n.rep_edge = -1;
        n.tmo_count = 0;
        n.first_over = -1;
        n.first_old = -1;
        txns[next_uid] = n;
        owner[s] = next_uid;
        next_uid++;
        rep_mark[s] = 1'b0;
        old_mark[s] = 1'b0;
        pay_we_nx = 1'b1;
        pay_slot_nx = SlotMaxW'(s);
        pay_nx.start = n.start;
        pay_nx.cls = n.cls;
        pay_nx.opcode = n.opcode;
        pay_nx.addr = n.addr;
        n_events++;
      end
      foreach (ev[i]) begin
        slot_evt_nx[i].valid = ev[i].valid;
        slot_evt_nx[i].slot  = ev[i].valid ? SlotMaxW'(ev[i].slot) : SlotMaxW'($urandom());
      end

      // slot reads: events while the read is in flight, and new commands
      if ((rd_busy_m || slot_rd_q) && done_edge != c) begin
        foreach (ev[i]) begin
          if (ev[i].valid && int'(ev[i].slot) == rd_index) rd_changed_m = 1'b1;
        end
      end
      slot_rd_nx = 1'b0;
      slot_rd_index_nx = SlotMaxW'($urandom_range(Slots - 1));
      if (!rd_busy_m && !slot_rd_q && done_edge != c && rd_check_edge < 0
          && (rd_req || $urandom_range(
              999
          ) < p_read)) begin
        if (rd_req) begin
          rd_index = rd_req_index;
        end else begin
          rd_index = ($urandom_range(1) == 0) ? $urandom_range(Hot - 1) : $urandom_range(Slots - 1);
        end
        slot_rd_index_nx = SlotMaxW'(rd_index);
        slot_rd_nx = 1'b1;
        rd_cmd_edge = c + 1;
        rd_changed_m = 1'b0;
        rd_snap.delete();
        if (rd_req && rd_req_offset >= 0) begin
          sched_retire[rd_cmd_edge+rd_req_offset].push_back(rd_index);
          if (rd_req_realloc) begin
            sched_alloc[rd_cmd_edge+rd_req_offset] = rd_index;
            sched_cls[rd_cmd_edge+rd_req_offset]   = 3'd5;
          end
        end
        rd_req = 1'b0;
      end

      // run state and time for the next cycle
      run_nx = (p_run == 0) ? run_want : run_q;
      if ($urandom_range(999) < p_run) begin
        case ($urandom_range(
            2
        ))
          0: run_nx = ST_DISARMED;
          1: run_nx = ST_ARMED;
          default: run_nx = ST_HALTED;
        endcase
      end
      now_nx = now_q + 1;
      if (jump_gap > 0 && c - last_jump >= jump_gap && $urandom_range(99) == 0) begin
        now_nx = now_q + 1 + TsW'($urandom_range(jump_max));
        last_jump = c;
      end
    end
  endtask

  // The slot read command is planned one cycle ahead: slot_rd_i is high in
  // the cycle that ends with the command edge.
  always @(posedge clk) begin
    if (rst_n) begin
      edge_n <= edge_n + 1;
      now_q <= now_nx;
      run_q <= run_nx;
      timeout_q <= timeout_nx;
      pay_we_q <= pay_we_nx;
      pay_slot_q <= pay_slot_nx;
      pay_q <= pay_nx;
      slot_evt_q <= slot_evt_nx;
      slot_rd_q <= slot_rd_nx;
      slot_rd_index_q <= slot_rd_index_nx;
      if (slot_rd_q) rd_busy_m <= 1'b1;
      for (int s = 0; s < Slots; s++) begin
        state_q[s].valid <= owner[s] >= 0;
        state_q[s].reported <= rep_mark[s];
        state_q[s].old <= old_mark[s];
        state_q[s].cls <= (owner[s] >= 0) ? txns[owner[s]].cls : ClassW'($urandom());
        state_q[s].id <= (owner[s] >= 0) ? txns[owner[s]].id : IdMaxW'($urandom());
      end
    end
  end

  // TIMEOUT CONFIGURATION
  task automatic set_timeouts(logic [Classes-1:0][StampW-1:0] cfg);
    timeout_nx = cfg;
    cfg_log.push_back('{edge_num: edge_n + 1, timeout: cfg});
  endtask

  task automatic tick(int n = 1);
    repeat (n) @(negedge clk);
  endtask

  task automatic quiet();
    p_retire = 0;
    p_alloc = 0;
    p_read = 0;
    p_run = 0;
    jump_gap = 0;
  endtask

  // Retire every slot over a few cycles.
  task automatic drain();
    int s;
    quiet();
    s = 0;
    while (s < Slots) begin
      tick(1);
      sched_retire[edge_n+2].push_back(s);
      s++;
      if (s < Slots) sched_retire[edge_n+2].push_back(s);
      s++;
    end
    tick(4);
  endtask

  // Cycle whose compare will be of slot s, as seen at a falling edge
  function automatic int next_compare(int s);
    logic [SlotW-1:0] ahead;
    ahead = SlotW'(s) - scan_slot[SlotW-1:0];
    return edge_n + 1 + int'(ahead);
  endfunction

  // DIRECTED: EVENTS AROUND A COMPARE
  // An overdue transaction meets its compare with a retirement, a
  // reallocation or a takeover at one edge from V - 4 to V + 4, where V ends
  // the compare's cycle. It is reported only when it outlives the mark set.
  task automatic case_l4();
    logic [Classes-1:0][StampW-1:0] cfg;
    int s;
    cfg = '0;
    for (int i = 0; i < Classes; i++) cfg[i] = 32'd20;
    set_timeouts(cfg);
    quiet();
    run_want = ST_ARMED;
    s = 5;
    for (int variant = 0; variant < 5; variant++) begin
      for (int k = -4; k <= 4; k++) begin
        int v;
        int a;
        int uid;
        tick(1);
        // allocate right after a compare of s, so the next one finds it overdue
        v = next_compare(s);
        a = v + 4;
        while (a <= edge_n + 1) a += Slots;
        sched_alloc[a] = s;
        sched_cls[a] = ClassW'(variant);
        v = a - 4 + Slots;
        uid = next_uid;
        case (variant)
          0: sched_retire[v+k].push_back(s);  // retire
          1: begin  // retire and reallocate
            sched_retire[v+k].push_back(s);
            sched_alloc[v+k] = s;
            sched_cls[v+k]   = 3'd6;
          end
          2: begin  // takeover
            sched_alloc[v+k] = s;
            sched_cls[v+k]   = 3'd7;
          end
          3: begin  // retire, reallocate next edge
            sched_retire[v+k].push_back(s);
            sched_alloc[v+k+1] = s;
            sched_cls[v+k+1]   = 3'd6;
          end
          default: begin  // A, B and C of one slot
            sched_retire[v+k].push_back(s);
            sched_alloc[v+k+1] = s;
            sched_cls[v+k+1]   = 3'd1;
            sched_retire[v+k+2].push_back(s);
            sched_alloc[v+k+2] = s;
            sched_cls[v+k+2]   = 3'd2;
          end
        endcase
        while (edge_n < v + Slots + 12) tick(1);
        if (!txns.exists(uid) || txns[uid].alloc_edge != a) begin
          fail($sformatf("L4 case %0d/%0d: overdue transaction not allocated as planned", variant, k
               ));
        end else begin
          int want = (k > SetLag) ? 1 : 0;
          if (txns[uid].tmo_count != want) begin
            fail($sformatf(
                 "L4 case %0d/%0d: %0d timeouts of the overdue transaction, expected %0d",
                 variant,
                 k,
                 txns[uid].tmo_count,
                 want
                 ));
          end
        end
        drain();
      end
    end
  endtask

  // DIRECTED: SLOT READS AROUND EVENTS
  task automatic case_reads();
    int s;
    s = 2;
    quiet();
    for (int k = 0; k <= Slots + 2; k++) begin
      tick(1);
      sched_alloc[edge_n+3] = s;
      sched_cls[edge_n+3]   = 3'd4;
      tick(4);
      wait_rd_idle();
      rd_req_index = s;
      rd_req_offset = (k % 5 == 4) ? -1 : k;
      rd_req_realloc = k[0];
      rd_req = 1'b1;
      tick(Slots + 16);
      drain();
    end
  endtask

  task automatic wait_rd_idle();
    while (rd_busy_m || rd_check_edge >= 0 || slot_rd_q || rd_req) tick(1);
  endtask

  // RANDOM TRAFFIC
  task automatic case_random(int cycles, bit jumps);
    logic [Classes-1:0][StampW-1:0] cfg;
    cfg[0] = 32'd16;
    cfg[1] = 32'd17;
    cfg[2] = 32'd15;
    cfg[3] = 32'd0;
    cfg[4] = 32'd1000;
    cfg[5] = Half + 32'd5;
    cfg[6] = 32'd20;
    cfg[7] = 32'd3;
    set_timeouts(cfg);
    p_retire = 120;
    p_alloc = 280;
    p_hot = 800;
    p_read = 40;
    p_run = 8;
    if (jumps) begin
      jump_gap = 3 * Slots;
      jump_max = 1 << 30;
    end
    for (int i = 0; i < cycles; i += 1000) begin
      tick(1000);
      if ((i / 1000) % 7 == 3) begin
        // change the TIMEOUTs under traffic
        cfg[$urandom_range(Classes-1)] = 32'($urandom_range(12, 300));
        set_timeouts(cfg);
      end
    end
    quiet();
    tick(2 * Slots + 16);
  endtask

  // LONG-LIVED TRANSACTIONS AND OLD MARKS
  // now_i jumps take the ages past 2^31 within a few thousand cycles.
  task automatic case_old(int cycles);
    logic [Classes-1:0][StampW-1:0] cfg;
    for (int i = 0; i < Classes; i++) cfg[i] = 32'd0;
    cfg[1] = 32'd16;
    cfg[2] = 32'h4000_0000;
    cfg[3] = 32'hFFFF_FFFE;
    cfg[4] = 32'hFFFF_FFFF;
    set_timeouts(cfg);
    p_retire = 6;
    p_alloc = 60;
    p_hot = 0;
    p_read = 30;
    p_run = 4;
    jump_gap = 3 * Slots;
    jump_max = 1 << 30;
    tick(cycles);
    quiet();
    tick(2 * Slots + 16);
  endtask

  // SEQUENCE
  initial begin
    string test;
    int seed;
    int cycles;
    if (!$value$plusargs("test=%s", test)) test = "all";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 30000;
    void'($urandom(seed));

    for (int s = 0; s < Slots; s++) begin
      owner[s] = -1;
      rep_mark[s] = 1'b0;
      old_mark[s] = 1'b0;
      state_q[s] = '0;
    end
    now_q = '0;
    now_nx = '0 + 1;
    run_q = ST_DISARMED;
    run_nx = ST_DISARMED;
    timeout_q = '0;
    timeout_nx = '0;
    cfg_log.push_back('{edge_num: 0, timeout: '0});
    pay_we_q = 1'b0;
    pay_we_nx = 1'b0;
    pay_slot_q = '0;
    pay_slot_nx = '0;
    pay_q = '0;
    pay_nx = '0;
    slot_evt_q = '0;
    slot_evt_nx = '0;
    slot_rd_q = 1'b0;
    slot_rd_nx = 1'b0;
    slot_rd_index_q = '0;
    slot_rd_index_nx = '0;

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    tick(Slots + 4);

    if (test == "all" || test == "l4") case_l4();
    if (test == "all" || test == "reads") case_reads();
    if (test == "all" || test == "random") case_random(cycles, 1'b0);
    if (test == "all" || test == "jumps") case_random(cycles, 1'b1);
    if (test == "all" || test == "old") case_old(cycles);

    drain();
    tick(2 * Slots);
    if (tmo_at.size() != 0) fail($sformatf("%0d expected timeouts never came", tmo_at.size()));
    $display("%0d cycles, %0d events, %0d timeouts (%0d armed), %0d old marks, %0d sets dropped",
             edge_n, n_events, n_tmo, n_tmo_armed, n_old, n_sets_dropped);
    $display("%0d slot reads, %0d changed, %0d of invalid slots", n_reads, n_reads_changed,
             n_reads_invalid);
    if (test != "reads" && n_tmo == 0) fail("no timeout was seen");
    if (test != "l4" && n_reads == 0) fail("no slot read was seen");
    if ((test == "all" || test == "old") && n_old == 0) fail("no old mark was seen");
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $error("watchdog: %0d cycles", WatchdogCycles);
    $display("TEST FAILED: watchdog");
    $finish;
  end

endmodule
