// Directed unit testbench for the probe front end and the state dictionary.
module tb_dict;
  import gz_pkg::*;

  localparam int unsigned WatchdogCycles = 200000;
  localparam int unsigned HashRows = NumBanks * DictSetW;

  typedef struct {
    slot_kind_e     kind;
    run_cls_e       cls;
    logic [IdW-1:0] id;
    logic [IdW-1:0] prev_id;
    logic           new_state;
    logic           dict_fail;
    logic           idle_match;
  } exp_slot_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int cyc = 0;
  int errors = 0;
  int checked_slots = 0;
  int checked_reads = 0;
  int sat_pulses = 0;
  string test_name;

  always #5 clk = !clk;

  int edges = 0;  // edges since the end of reset

  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (rst_n) edges <= edges + 1;
    if (cyc > WatchdogCycles) begin
      $display("watchdog: no end after %0d cycles", cyc);
      $display("TEST FAILED");
      $finish;
    end
  end

  // DUT
  logic         [BusW-1:0] dbg_data = '0;
  logic                    dbg_valid = 1'b0;
  cfg_t                    cfg;
  logic                    arm = 1'b0;
  logic                    armed = 1'b0;
  logic                    clear = 1'b0;
  logic                    inject_valid = 1'b0;
  slot_kind_e              inject_kind = SLOT_PRE_FROM;
  logic         [VecW-1:0] inject_vec = '0;
  probe_slot_t             probe_slot;
  logic         [ TsW-1:0] timestamp;
  logic                    probe_idle;
  probe_stat_t             probe_stat;
  id_slot_t                id_slot;
  dict_src_t               src;
  logic                    rd_req = 1'b0;
  logic         [ IdW-1:0] rd_index = '0;
  logic                    rd_ack;
  state_entry_t            rd_data;
  logic                    dict_idle;
  dict_stat_t              dict_stat;

  gz_probe u_probe (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .dbg_data_i    (dbg_data),
      .dbg_valid_i   (dbg_valid),
      .cfg_i         (cfg),
      .arm_i         (arm),
      .armed_i       (armed),
      .clear_i       (clear),
      .inject_valid_i(inject_valid),
      .inject_kind_i (inject_kind),
      .inject_vec_i  (inject_vec),
      .slot_o        (probe_slot),
      .timestamp_o   (timestamp),
      .idle_o        (probe_idle),
      .stat_o        (probe_stat)
  );

  gz_dict u_dict (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .slot_i    (probe_slot),
      .clear_i   (clear),
      .slot_o    (id_slot),
      .src_o     (src),
      .rd_req_i  (rd_req),
      .rd_index_i(rd_index),
      .rd_ack_o  (rd_ack),
      .rd_data_o (rd_data),
      .idle_o    (dict_idle),
      .stat_o    (dict_stat)
  );

  // REFERENCE HASH
  // Masks are rebuilt from splitmix64 so that the generated package is checked too.
  logic [NumBanks-1:0][DictSetW-1:0][VecW-1:0] mask;

  function automatic logic [63:0] splitmix64(logic [63:0] x);
    logic [63:0] z;
    z = x + 64'h9E37_79B9_7F4A_7C15;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  function automatic int set_of(int bank, logic [VecW-1:0] key);
    int set = 0;
    for (int i = 0; i < DictSetW; i++) begin
      if (^(key & mask[bank][i])) set |= 1 << i;
    end
    return set;
  endfunction

  // REFERENCE MODEL
  int                   id_of                [logic       [VecW-1:0]];
  logic      [VecW-1:0] key_of               [int];
  longint               count_of             [int];
  bit                   occ                  [ NumBanks]              [DictSets][NumWays];
  bit                   stash_used           [DictStash];
  int                   used = 0;
  bit                   full = 1'b0;
  int                   fail_pulses = 0;
  int                   prev_id = -1;
  int                   run_len = 0;
  bit                   first_pending = 1'b0;
  bit                   model_armed = 1'b0;
  exp_slot_t            exp_slots            [        $];
  bit                   exp_new              [        $];
  bit                   exp_sat              [        $];
  int                   recent_ids           [        $];

  function automatic void model_reset_tables();
    id_of.delete();
    key_of.delete();
    count_of.delete();
    for (int b = 0; b < NumBanks; b++)
    for (int s = 0; s < DictSets; s++) for (int w = 0; w < NumWays; w++) occ[b][s][w] = 1'b0;
    for (int k = 0; k < DictStash; k++) stash_used[k] = 1'b0;
    used = 0;
    full = 1'b0;
  endfunction

  // Look a vector up, insert it when absent; returns the ID, 2047 on failure
  function automatic int model_lookup(logic [VecW-1:0] vec, output bit inserted);
    int best_bank = -1;
    int best_fill = NumWays + 1;
    int id;
    inserted = 1'b0;
    if (id_of.exists(vec)) return id_of[vec];
    for (int b = 0; b < NumBanks; b++) begin
      int fill = 0;
      int s = set_of(b, vec);
      for (int w = 0; w < NumWays; w++) fill += occ[b][s][w];
      if (fill < best_fill) begin
        best_fill = fill;
        best_bank = b;
      end
    end
    id = -1;
    if (best_fill < NumWays) begin
      int s = set_of(best_bank, vec);
      for (int w = NumWays - 1; w >= 0; w--)
      if (!occ[best_bank][s][w]) id = best_bank * 256 + s * 4 + w;
      occ[best_bank][s][id%4] = 1'b1;
    end else begin
      for (int k = DictStash - 1; k >= 0; k--) if (!stash_used[k]) id = 1024 + k;
      if (id >= 0) stash_used[id-1024] = 1'b1;
    end
    if (id < 0) begin
      if (!full) fail_pulses++;
      full = 1'b1;
      return 2047;
    end
    inserted = 1'b1;
    id_of[vec] = id;
    key_of[id] = vec;
    count_of[id] = 0;
    used++;
    return id;
  endfunction

  cfg_t   active_cfg;
  longint taken = 0;
  longint unarmed = 0;

  function automatic logic [VecW-1:0] model_vec(logic [BusW-1:0] bus);
    logic [VecW-1:0] v;
    for (int i = 0; i < VecBytes; i++) v[8*i+:8] = bus[8*active_cfg.lane_sel[i]+:8];
    return v & active_cfg.vec_mask;
  endfunction

  function automatic void model_sample(logic [VecW-1:0] vec);
    exp_slot_t e;
    bit inserted;
    int id = model_lookup(vec, inserted);
    e.kind = SLOT_SAMPLE;
    e.id = IdW'(id);
    e.new_state = inserted;
    e.dict_fail = (id == 2047);
    e.idle_match = active_cfg.user_idle_en &&
                   (((vec ^ active_cfg.idle_value) & active_cfg.idle_care) == '0);
    taken++;
    if (first_pending) begin
      e.cls = RUN_FIRST;
      e.prev_id = IdW'(id);
      run_len = 1;
    end else if (id != prev_id) begin
      e.cls = RUN_CHANGE;
      e.prev_id = IdW'(prev_id);
      run_len = 1;
    end else begin
      e.cls = (run_len == 1) ? RUN_START : RUN_CONT;
      e.prev_id = IdW'(prev_id);
      run_len++;
    end
    first_pending = 1'b0;
    prev_id = id;
    if (!count_of.exists(id)) count_of[id] = 0;
    exp_sat.push_back(count_of[id] == longint'(CountMax) - 1);
    if (count_of[id] != longint'(CountMax)) count_of[id]++;
    exp_slots.push_back(e);
    exp_new.push_back(inserted);
  endfunction

  function automatic void model_preload(slot_kind_e kind, logic [VecW-1:0] vec);
    exp_slot_t e;
    bit inserted;
    int id = model_lookup(vec, inserted);
    e.kind = kind;
    e.cls = RUN_FIRST;
    e.id = IdW'(id);
    e.prev_id = IdW'(id);
    e.new_state = 1'b0;
    e.dict_fail = (id == 2047);
    e.idle_match = 1'b0;
    exp_slots.push_back(e);
  endfunction

  function automatic void model_flush();
    exp_slot_t e;
    e.kind = SLOT_FLUSH;
    e.cls = RUN_FIRST;
    e.id = '0;
    e.prev_id = '0;
    e.new_state = 1'b0;
    e.dict_fail = 1'b0;
    e.idle_match = 1'b0;
    exp_slots.push_back(e);
  endfunction

  // SLOT AND SOURCE MONITORS
  always @(posedge clk) begin
    if (rst_n && id_slot.valid) begin
      exp_slot_t e;
      if (exp_slots.size() == 0) begin
        $display("slot %0d: unexpected slot kind %0d id %0d", cyc, id_slot.kind, id_slot.id);
        errors++;
      end else begin
        e = exp_slots.pop_front();
        checked_slots++;
        if (id_slot.kind != e.kind) begin
          $display("slot %0d: kind %0d, expected %0d", cyc, id_slot.kind, e.kind);
          errors++;
        end else if (e.kind != SLOT_FLUSH) begin
          if (id_slot.id != e.id || id_slot.dict_fail != e.dict_fail ||
              id_slot.new_state != e.new_state) begin
            $display("slot %0d: id %0d fail %0b new %0b, expected id %0d fail %0b new %0b", cyc,
                     id_slot.id, id_slot.dict_fail, id_slot.new_state, e.id, e.dict_fail,
                     e.new_state);
            errors++;
          end
          if (e.kind == SLOT_SAMPLE && id_slot.idle_match != e.idle_match) begin
            $display("slot %0d: idle match %0b, expected %0b", cyc, id_slot.idle_match,
                     e.idle_match);
            errors++;
          end
          if (e.kind == SLOT_SAMPLE && (id_slot.cls != e.cls ||
              (e.cls != RUN_FIRST && id_slot.prev_id != e.prev_id))) begin
            $display("slot %0d: class %0d prev %0d, expected class %0d prev %0d", cyc, id_slot.cls,
                     id_slot.prev_id, e.cls, e.prev_id);
            errors++;
          end
        end
      end
    end
    if (rst_n && src.valid) begin
      if (exp_new.size() == 0) begin
        $display("source %0d: unexpected source", cyc);
        errors++;
      end else begin
        bit n;
        bit s;
        n = exp_new.pop_front();
        s = exp_sat.pop_front();
        if (src.new_state != n || src.state_sat != s) begin
          $display("source %0d: new %0b sat %0b, expected new %0b sat %0b", cyc, src.new_state,
                   src.state_sat, n, s);
          errors++;
        end
        if (src.state_sat) sat_pulses++;
      end
    end
  end

  // DRIVERS
  task automatic do_arm();
    @(negedge clk);
    dbg_valid = 1'b0;
    arm = 1'b1;
    active_cfg = cfg;
    @(negedge clk);
    arm = 1'b0;
    armed = 1'b1;
    model_armed = 1'b1;
    first_pending = 1'b1;
  endtask

  task automatic do_disarm();
    @(negedge clk);
    dbg_valid = 1'b0;
    armed = 1'b0;
    model_armed = 1'b0;
    model_flush();
    wait_idle();
  endtask

  task automatic wait_idle();
    int n = 0;
    repeat (3) @(negedge clk);
    while (!(probe_idle && dict_idle)) begin
      @(negedge clk);
      n++;
    end
    repeat (2) @(negedge clk);
  endtask

  // One cycle of the bus; the sample is taken at the next edge while armed
  task automatic drive(logic [VecW-1:0] vec, bit valid);
    drive_bus({$urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), vec}, valid);
  endtask

  task automatic drive_bus(logic [BusW-1:0] bus, bit valid);
    @(negedge clk);
    dbg_data  = bus;
    dbg_valid = valid;
    if (valid && !model_armed) unarmed++;
    if (valid && model_armed) begin
      model_sample(model_vec(bus));
      recent_ids.push_back(int'(exp_slots[$].id));
    end else begin
      recent_ids.push_back(-1);
    end
    if (recent_ids.size() > 12) void'(recent_ids.pop_front());
  endtask

  task automatic preload(logic [VecW-1:0] from_vec, logic [VecW-1:0] to_vec);
    @(negedge clk);
    inject_valid = 1'b1;
    inject_kind  = SLOT_PRE_FROM;
    inject_vec   = from_vec;
    model_preload(SLOT_PRE_FROM, from_vec);
    @(negedge clk);
    inject_kind = SLOT_PRE_TO;
    inject_vec  = to_vec;
    model_preload(SLOT_PRE_TO, to_vec);
    @(negedge clk);
    inject_valid = 1'b0;
    wait_idle();
  endtask

  task automatic do_clear();
    @(negedge clk);
    clear = 1'b1;
    @(negedge clk);
    clear = 1'b0;
    model_reset_tables();
    taken   = 0;
    unarmed = 0;
  endtask

  task automatic read_entry(int index, output state_entry_t data);
    int wait_cycles = 0;
    @(negedge clk);
    rd_req   = 1'b1;
    rd_index = IdW'(index);
    do begin
      @(posedge clk);
      wait_cycles++;
    end while (!rd_ack);
    data = rd_data;
    if (wait_cycles > 8) begin
      $display("read %0d: took %0d cycles", index, wait_cycles);
      errors++;
    end
    @(negedge clk);
    rd_req = 1'b0;
  endtask

  // Exact check, only while the pipeline is empty
  task automatic check_entry(int index);
    state_entry_t data;
    bit v = key_of.exists(index) || index == 2047;
    logic [VecW-1:0] k = key_of.exists(index) ? key_of[index] : '0;
    longint c = count_of.exists(index) ? count_of[index] : 0;
    read_entry(index, data);
    checked_reads++;
    if (data.valid != v || (v && (data.vec != k || data.count != CountW'(c))) ||
        (!v && (data.vec != '0 || data.count != '0))) begin
      $display("read %0d: valid %0b vec %h count %0d, expected %0b %h %0d", index, data.valid,
               data.vec, data.count, v, k, c);
      errors++;
    end
  endtask

  task automatic check_all();
    for (int i = 0; i < 1040; i++) check_entry(i);
    check_entry(2047);
    if (dict_stat.used != DictUsedW'(used) || dict_stat.full != full) begin
      $display("status: used %0d full %0b, expected %0d %0b", dict_stat.used, dict_stat.full, used,
               full);
      errors++;
    end
    if (dict_stat.ovf_count != CountW'(count_of.exists(2047) ? count_of[2047] : 0)) begin
      $display("status: overflow count %0d", dict_stat.ovf_count);
      errors++;
    end
  endtask

  // Reads while samples flow: vector exact, count between the values some cycles apart
  task automatic read_during_traffic(int index);
    state_entry_t data;
    longint hi;
    longint lo;
    read_entry(index, data);
    checked_reads++;
    if (!key_of.exists(index)) return;
    hi = count_of[index];
    lo = hi;
    foreach (recent_ids[i]) if (recent_ids[i] == index) lo--;
    // an entry whose every sample is recent may still be on its way in
    if (!data.valid && lo <= 0 && data.vec == '0 && data.count == '0) return;
    if (!data.valid || data.vec != key_of[index] || data.count > CountW'(hi) ||
        data.count < CountW'(lo)) begin
      $display("live read %0d: valid %0b vec %h count %0d, expected %h count %0d to %0d", index,
               data.valid, data.vec, data.count, key_of[index], lo, hi);
      errors++;
    end
  endtask

  // STASH KEYS
  // The hash is linear, so the null space of the 24 mask rows maps to set 0 in every bank.
  logic [VecW-1:0] null_basis[$];

  function automatic void build_null_basis();
    logic [VecW-1:0] rows[HashRows];
    int pivot_col[HashRows];
    bit is_pivot[VecW];
    int r = 0;
    for (int b = 0; b < NumBanks; b++)
    for (int i = 0; i < DictSetW; i++) rows[b*DictSetW+i] = mask[b][i];
    for (int c = 0; c < VecW; c++) is_pivot[c] = 1'b0;
    for (int c = 0; c < VecW && r < HashRows; c++) begin
      int p = -1;
      for (int i = r; i < HashRows; i++) if (p < 0 && rows[i][c]) p = i;
      if (p < 0) continue;
      begin
        logic [VecW-1:0] t = rows[p];
        rows[p] = rows[r];
        rows[r] = t;
      end
      for (int i = 0; i < HashRows; i++) if (i != r && rows[i][c]) rows[i] ^= rows[r];
      pivot_col[r] = c;
      is_pivot[c]  = 1'b1;
      r++;
    end
    for (int f = 0; f < VecW; f++) begin
      if (!is_pivot[f]) begin
        logic [VecW-1:0] v = '0;
        v[f] = 1'b1;
        for (int i = 0; i < r; i++) v[pivot_col[i]] = rows[i][f];
        null_basis.push_back(v);
      end
    end
  endfunction

  function automatic logic [VecW-1:0] null_key();
    logic [VecW-1:0] v = '0;
    foreach (null_basis[i]) if ($urandom_range(1) != 0) v ^= null_basis[i];
    return v;
  endfunction

  // TESTS
  logic [VecW-1:0] pool[$];

  task automatic test_chatter();
    for (int i = 0; i < 8; i++) pool.push_back({$urandom(), $urandom()});
    for (int arm_round = 0; arm_round < 3; arm_round++) begin
      do_arm();
      // A A: new vector on consecutive samples
      drive(pool[arm_round], 1'b1);
      drive(pool[arm_round], 1'b1);
      drive(pool[arm_round], 1'b1);
      // A B A B chatter, back to back
      for (int i = 0; i < 20; i++) drive(pool[3+(i%2)], 1'b1);
      // A B A with gaps
      for (int i = 0; i < 60; i++) begin
        drive(pool[$urandom_range(7)], 1'b1);
        if ($urandom_range(3) == 0) drive('0, 1'b0);
      end
      // random runs
      for (int i = 0; i < 200; i++) begin
        logic [VecW-1:0] v = pool[$urandom_range(7)];
        int len = $urandom_range(1, 4);
        repeat (len) drive(v, $urandom_range(4) != 0);
      end
      do_disarm();
      check_all();
    end
  endtask

  task automatic test_fill();
    do_arm();
    // a new vector seen again 1 to 6 samples later, with gaps or back to back
    for (int round = 0; round < 40; round++) begin
      logic [VecW-1:0] a = {$urandom(), $urandom()};
      int distance = (round % 6) + 1;
      pool.push_back(a);
      drive(a, 1'b1);
      for (int i = 1; i < distance; i++) begin
        logic [VecW-1:0] b = {$urandom(), $urandom()};
        pool.push_back(b);
        drive(b, (round < 24) || ($urandom_range(1) == 0));
      end
      drive(a, 1'b1);
    end
    for (int i = 0; i < 1300; i++) begin
      logic [VecW-1:0] v = {$urandom(), $urandom()};
      pool.push_back(v);
      drive(v, 1'b1);
      if ($urandom_range(2) == 0) drive(pool[$urandom_range(pool.size()-1)], 1'b1);
      if ($urandom_range(5) == 0) drive(v, 1'b1);
    end
    for (int i = 0; i < 300; i++) drive(pool[$urandom_range(pool.size()-1)], 1'b1);
    do_disarm();
    check_all();
    if (!full || fail_pulses != 1) begin
      $display("fill: model did not overflow (used %0d)", used);
      errors++;
    end
  endtask

  task automatic test_stash();
    logic [VecW-1:0] keys[$];
    build_null_basis();
    while (keys.size() < 40) begin
      logic [VecW-1:0] v = null_key();
      bit seen = 1'b0;
      foreach (keys[i]) if (keys[i] == v) seen = 1'b1;
      for (int b = 0; b < NumBanks; b++) if (set_of(b, v) != 0) seen = 1'b1;
      if (!seen) keys.push_back(v);
    end
    do_arm();
    // fill the four candidate sets, then the stash, then fail
    foreach (keys[i]) drive(keys[i], 1'b1);
    for (int i = 0; i < 200; i++) begin
      int k = $urandom_range(39);
      repeat ($urandom_range(1, 3)) drive(keys[k], 1'b1);
    end
    do_disarm();
    check_all();
    if (used != 32 || !full) begin
      $display("stash: model used %0d full %0b", used, full);
      errors++;
    end
    // After CLEAR a new key lands where an old one was; the old key, looked up
    // while the new key write is in flight, must not hit the stale RAM word.
    for (int distance = 1; distance <= 5; distance++) begin
      do_clear();
      do_arm();
      drive(keys[0], 1'b1);
      do_disarm();
      do_clear();
      do_arm();
      drive(keys[distance], 1'b1);
      for (int i = 1; i < distance; i++) drive({$urandom(), $urandom()}, 1'b1);
      drive(keys[0], 1'b1);
      drive(keys[distance], 1'b1);
      do_disarm();
      check_all();
    end
  endtask

  task automatic test_preload();
    logic [VecW-1:0] a = {$urandom(), $urandom()};
    logic [VecW-1:0] b = {$urandom(), $urandom()};
    logic [VecW-1:0] c = {$urandom(), $urandom()};
    preload(a, b);
    preload(b, b);
    check_all();
    do_arm();
    for (int i = 0; i < 50; i++)
      drive(($urandom_range(2) == 0) ? a : (($urandom_range(1) == 0) ? b : c), 1'b1);
    do_disarm();
    preload(c, a);
    check_all();
  endtask

  task automatic test_reads();
    for (int i = 0; i < 12; i++) pool.push_back({$urandom(), $urandom()});
    do_arm();
    fork
      begin
        for (int i = 0; i < 600; i++) begin
          int len = $urandom_range(1, 5);
          logic [VecW-1:0] v = pool[$urandom_range(11)];
          repeat (len) drive(v, 1'b1);
        end
      end
      begin
        int idx;
        repeat (20) @(negedge clk);
        for (int i = 0; i < 150; i++) begin
          logic [VecW-1:0] v = pool[$urandom_range(11)];
          if (!id_of.exists(v)) begin
            @(negedge clk);
            continue;
          end
          idx = id_of[v];
          read_during_traffic(idx);
        end
      end
    join
    do_disarm();
    check_all();
  endtask

  // Lane select, mask and user idle match on a bus pool with shared lanes
  task automatic test_probe();
    logic [BusW-1:0] buses[$];
    for (int i = 0; i < 10; i++) begin
      logic [BusW-1:0] bus;
      for (int w = 0; w < BusW / 32; w++) bus[32*w+:32] = $urandom();
      buses.push_back(bus);
    end
    for (int round = 0; round < 4; round++) begin
      for (int i = 0; i < VecBytes; i++) cfg.lane_sel[i] = LaneW'($urandom_range(NumLanes - 1));
      cfg.vec_mask = {$urandom(), $urandom()} | {$urandom(), $urandom()};
      cfg.idle_care = {$urandom(), $urandom()};
      cfg.user_idle_en = (round != 3);
      for (int i = 0; i < VecBytes; i++)
      cfg.idle_value[8*i+:8] = buses[round][8*cfg.lane_sel[i]+:8];
      cfg.idle_value &= cfg.vec_mask;
      repeat (5) drive_bus(buses[0], 1'b1);
      do_arm();
      for (int i = 0; i < 300; i++) begin
        logic [BusW-1:0] bus = buses[$urandom_range(9)];
        repeat ($urandom_range(1, 3)) drive_bus(bus, $urandom_range(5) != 0);
      end
      // the shadow configuration changes while armed and must not take effect
      cfg.vec_mask = '0;
      for (int i = 0; i < 20; i++) drive_bus(buses[$urandom_range(9)], 1'b1);
      do_disarm();
      check_all();
    end
  endtask

  task automatic test_clear();
    test_chatter();
    do_clear();
    if (!dict_idle || dict_stat.used != '0) begin
      $display("clear: used %0d", dict_stat.used);
      errors++;
    end
    check_all();
    pool.delete();
    test_chatter();
  endtask

  // COUNT SATURATION
  // A count cannot be preloaded, so the test writes it into both count RAM models (the
  // per-sample copy and the read copy). Way IDs are below 1024: eight rows of 128 words.
  task automatic preset_count(int id, logic [CountW-1:0] count);
    case (id / 128)
      0: begin
        u_dict.u_run.u_count.g_macros.g_row[0].g_col[0].g_rf128.u_macro.mem[id%128] = 64'(count);
        u_dict.u_run.u_count_copy.g_macros.g_row[0].g_col[0].g_rf128.u_macro.mem[id%128] =
            64'(count);
      end
      1: begin
        u_dict.u_run.u_count.g_macros.g_row[1].g_col[0].g_rf128.u_macro.mem[id%128] = 64'(count);
        u_dict.u_run.u_count_copy.g_macros.g_row[1].g_col[0].g_rf128.u_macro.mem[id%128] =
            64'(count);
      end
      2: begin
        u_dict.u_run.u_count.g_macros.g_row[2].g_col[0].g_rf128.u_macro.mem[id%128] = 64'(count);
        u_dict.u_run.u_count_copy.g_macros.g_row[2].g_col[0].g_rf128.u_macro.mem[id%128] =
            64'(count);
      end
      3: begin
        u_dict.u_run.u_count.g_macros.g_row[3].g_col[0].g_rf128.u_macro.mem[id%128] = 64'(count);
        u_dict.u_run.u_count_copy.g_macros.g_row[3].g_col[0].g_rf128.u_macro.mem[id%128] =
            64'(count);
      end
      4: begin
        u_dict.u_run.u_count.g_macros.g_row[4].g_col[0].g_rf128.u_macro.mem[id%128] = 64'(count);
        u_dict.u_run.u_count_copy.g_macros.g_row[4].g_col[0].g_rf128.u_macro.mem[id%128] =
            64'(count);
      end
      5: begin
        u_dict.u_run.u_count.g_macros.g_row[5].g_col[0].g_rf128.u_macro.mem[id%128] = 64'(count);
        u_dict.u_run.u_count_copy.g_macros.g_row[5].g_col[0].g_rf128.u_macro.mem[id%128] =
            64'(count);
      end
      6: begin
        u_dict.u_run.u_count.g_macros.g_row[6].g_col[0].g_rf128.u_macro.mem[id%128] = 64'(count);
        u_dict.u_run.u_count_copy.g_macros.g_row[6].g_col[0].g_rf128.u_macro.mem[id%128] =
            64'(count);
      end
      7: begin
        u_dict.u_run.u_count.g_macros.g_row[7].g_col[0].g_rf128.u_macro.mem[id%128] = 64'(count);
        u_dict.u_run.u_count_copy.g_macros.g_row[7].g_col[0].g_rf128.u_macro.mem[id%128] =
            64'(count);
      end
      default: begin
        $display("preset: ID %0d has no RAM word", id);
        errors++;
      end
    endcase
    count_of[id] = longint'(count);
  endtask

  // Reads the entry and checks its count and the number of saturation pulses so far
  task automatic check_sat(string what, int id, int pulses);
    check_entry(id);
    if (sat_pulses != pulses) begin
      $display("%s: %0d state-saturation sources, expected %0d", what, sat_pulses, pulses);
      errors++;
    end
  endtask

  task automatic test_state_sat();
    logic [VecW-1:0] a = {$urandom(), $urandom()};
    logic [VecW-1:0] b = {$urandom(), $urandom()};
    logic [VecW-1:0] c = {$urandom(), $urandom()};
    int ids[3];

    // three states in the RAM ways, counts written back
    do_arm();
    drive(a, 1'b1);
    drive(b, 1'b1);
    drive(c, 1'b1);
    drive(a, 1'b1);
    do_disarm();
    check_all();
    ids = '{id_of[a], id_of[b], id_of[c]};
    foreach (ids[i]) begin
      if (ids[i] >= 1024) begin
        $display("state_sat: ID %0d is a stash slot", ids[i]);
        errors++;
        return;
      end
    end

    // one run crosses the limit: sources on the third sample only
    preset_count(ids[0], CountMax - CountW'(3));
    check_sat("preset", ids[0], 0);
    do_arm();
    repeat (6) drive(a, 1'b1);
    drive(b, 1'b1);
    do_disarm();
    check_sat("run across the limit", ids[0], 1);

    // new runs of a saturated state hold the count and raise nothing
    do_arm();
    for (int i = 0; i < 4; i++) begin
      drive(a, 1'b1);
      drive(c, 1'b1);
    end
    repeat (3) drive(a, 1'b1);
    do_disarm();
    check_sat("runs at the limit", ids[0], 1);

    // the limit reached by the first sample of a run, the run next to it, and with gaps
    preset_count(ids[1], CountMax - CountW'(1));
    preset_count(ids[2], CountMax - CountW'(2));
    do_arm();
    drive(c, 1'b1);
    drive(b, 1'b1);
    drive('0, 1'b0);
    drive(c, 1'b1);
    drive(b, 1'b1);
    drive('0, 1'b0);
    drive(b, 1'b1);
    drive(c, 1'b1);
    do_disarm();
    check_sat("first sample of a run", ids[1], 3);
    check_sat("second run", ids[2], 3);

    // reads while the run counts past the limit
    preset_count(ids[1], CountMax - CountW'(4));
    do_arm();
    fork
      begin
        repeat (12) drive(b, 1'b1);
        drive('0, 1'b0);
      end
      begin
        repeat (2) @(negedge clk);
        for (int i = 0; i < 4; i++) begin
          state_entry_t data;
          read_entry(ids[1], data);
          checked_reads++;
          if (!data.valid || data.vec != b || data.count < CountMax - CountW'(4)) begin
            $display("live read %0d: valid %0b count %0d", ids[1], data.valid, data.count);
            errors++;
          end
        end
      end
    join
    do_disarm();
    check_sat("reads during the run", ids[1], 4);
    check_all();
  endtask

  // MAIN
  initial begin
    automatic int seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    if (!$value$plusargs("test=%s", test_name)) test_name = "chatter";

    for (int b = 0; b < NumBanks; b++) begin
      for (int i = 0; i < DictSetW; i++) begin
        mask[b][i] = splitmix64(64'(1 * 4096 + b * 256 + i));
        if (mask[b][i] != gz_hash_pkg::DictMask[b][i]) begin
          $display("hash mask %0d %0d differs from the package", b, i);
          errors++;
        end
      end
    end

    cfg = '0;
    for (int i = 0; i < VecBytes; i++) cfg.lane_sel[i] = LaneW'(i);
    cfg.vec_mask = '1;
    model_reset_tables();

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    case (test_name)
      "chatter": test_chatter();
      "fill": test_fill();
      "stash": test_stash();
      "preload": test_preload();
      "reads": test_reads();
      "clear": test_clear();
      "probe": test_probe();
      "state_sat": test_state_sat();
      default: begin
        $display("unknown test %s", test_name);
        errors++;
      end
    endcase

    repeat (10) @(negedge clk);
    if (exp_slots.size() != 0 || exp_new.size() != 0 || exp_sat.size() != 0) begin
      $display("end: %0d slots and %0d sources never seen", exp_slots.size(), exp_new.size());
      errors++;
    end
    if (dict_stat.full != full) begin
      $display("end: full %0b, expected %0b", dict_stat.full, full);
      errors++;
    end
    if (probe_stat.samples != TsW'(taken) || probe_stat.unarmed != TsW'(unarmed)) begin
      $display("end: samples %0d unarmed %0d, expected %0d %0d", probe_stat.samples,
               probe_stat.unarmed, taken, unarmed);
      errors++;
    end
    if (timestamp != TsW'(edges)) begin
      $display("end: timestamp %0d, expected %0d", timestamp, edges);
      errors++;
    end
    $display("%s: %0d slots, %0d reads checked, %0d errors", test_name, checked_slots,
             checked_reads, errors);
    if (errors == 0 && checked_slots > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
