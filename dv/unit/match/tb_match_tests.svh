// Test cases of tb_match, included in the module.

// SCHEDULE HELPERS
task automatic start_phase();
  sched.tok_cursor = cycle + 8;
  if (sched.last_close < cycle) sched.last_close = cycle;
endtask

task automatic run_schedule();
  while (cycle < sched.last_cycle + 4) @(posedge clk);
endtask

function automatic txn_c fresh_txn(int unsigned length, bit runaway = 0);
  return txn_c::random_txn(length, runaway);
endfunction

// a content of the given length with the given signature
function automatic txn_c txn_with_sig(int unsigned length, logic [SigW-1:0] signature,
                                      bit runaway = 0);
  txn_c t;
  do begin
    t = txn_c::random_txn(length, runaway);
  end while (t.signature(
      SigBits
  ) != signature);
  return t;
endfunction

// RETIRE RATE
function automatic real retire_interval(int from_cycle);
  int first;
  int last;
  int n;
  first = -1;
  n = 0;
  foreach (known_cycles[i]) begin
    if (known_cycles[i] >= from_cycle) begin
      if (first < 0) first = known_cycles[i];
      last = known_cycles[i];
      n++;
    end
  end
  if (n < 2) return 0.0;
  return real'(last - first) / real'(n - 1);
endfunction

// CASES
task automatic test_repeat();
  // one new transaction repeated at gaps of 1 to 40 cycles
  for (int gap = 1; gap <= 40; gap++) begin
    txn_c t;
    t = fresh_txn((gap % 3) + 1, (gap % 7) == 0);
    start_phase();
    for (int r = 0; r < 4; r++) void'(sched.add(t, gap, (gap % 2) * 16));
    if (gap == 20) sched.add_abandoned(fresh_txn(5), 2);
    run_schedule();
  end
  // back-to-back one-token closes, two cycles apart
  begin
    txn_c t;
    t = fresh_txn(1);
    start_phase();
    for (int r = 0; r < 12; r++) void'(sched.add(t, 1));
    run_schedule();
  end
  // the same content with and without the runaway flag
  begin
    txn_c a;
    txn_c b;
    a = fresh_txn(6);
    b = new();
    b.tokens = a.tokens;
    b.runaway = 1'b1;
    start_phase();
    for (int r = 0; r < 3; r++) begin
      void'(sched.add(a, 1, 16));
      void'(sched.add(b, 0, 16));
    end
    run_schedule();
  end
  final_checks(1);
  // CLEAR empties everything, and a content seen before is new again
  begin
    txn_c t;
    t = model.content[src_indexes[0]];
    clear <= 1'b1;
    @(posedge clk);
    clear <= 1'b0;
    @(posedge clk);
    @(posedge clk);
    if (stat.used != '0 || stat.pool_free != (ChunkW + 1)'(PoolChunks) || stat.txn_new != '0
        || stat.txn_known != '0 || stat.full) begin
      fail("CLEAR left state behind");
    end
    model = new();
    src_indexes.delete();
    start_phase();
    for (int r = 0; r < 3; r++) void'(sched.add(t, 2, 16));
    run_schedule();
    final_checks(1);
    if (model.stored_new != 1) fail("content not new after CLEAR");
  end
endtask

task automatic test_same_set();
  // two to five new transactions in one bank-0 set, a few cycles apart
  bit [DirSetW-1:0] used_sets[$];
  for (int group = 2; group <= 5; group++) begin
    for (int spacing = 0; spacing < 3; spacing++) begin
      txn_c members[$];
      txn_c first;
      logic [DirSetW-1:0] set;
      bit clash;
      do begin
        first = fresh_txn(3);
        set   = gz_hash_pkg::dir_set(0, first.signature(SigBits));
        clash = 0;
        foreach (used_sets[i]) if (used_sets[i] == set) clash = 1;
      end while (clash);
      used_sets.push_back(set);
      members.push_back(first);
      while (members.size() < group) begin
        txn_c t;
        t = fresh_txn(3);
        if (gz_hash_pkg::dir_set(0, t.signature(SigBits)) == set) members.push_back(t);
      end
      start_phase();
      foreach (members[i]) void'(sched.add(members[i], spacing, 16));
      foreach (members[i]) void'(sched.add(members[i], spacing + 1, 16));
      run_schedule();
    end
  end
  final_checks(1);
endtask

task automatic test_b2b();
  // back-to-back short known transactions, every four and every two cycles
  txn_c set3[$];
  txn_c set2[$];
  int phase_start;
  real rate4;
  real rate2;
  for (int i = 0; i < 8; i++) set3.push_back(fresh_txn(3));
  for (int i = 0; i < 8; i++) set2.push_back(fresh_txn(2));
  start_phase();
  foreach (set3[i]) void'(sched.add(set3[i], 4));
  foreach (set2[i]) void'(sched.add(set2[i], 4));
  run_schedule();
  wait_idle();
  max_jobq = 0;
  phase_start = cycle;
  start_phase();
  for (int r = 0; r < 2000; r++) void'(sched.add(set3[$urandom_range(7, 0)], 1));
  run_schedule();
  wait_idle();
  rate4 = retire_interval(phase_start);
  $display("tb_match: four-sample transactions: one retired every %0.2f cycles, job queue peak %0d",
           rate4, max_jobq);
  if (max_jobq > 2) fail("job queue backed up at one close every four cycles");
  max_jobq = 0;
  phase_start = cycle;
  start_phase();
  for (int r = 0; r < 2000; r++) void'(sched.add(set2[$urandom_range(7, 0)], 0));
  run_schedule();
  wait_idle();
  rate2 = retire_interval(phase_start);
  $display("tb_match: two-cycle transactions: one retired every %0.2f cycles, job queue peak %0d",
           rate2, max_jobq);
  if (rate2 >= 4.0 || rate2 == 0.0) fail("retire rate not under four cycles");
  final_checks(1);
endtask

task automatic test_fill();
  // 2,048 distinct four-token transactions, then every entry read back
  start_phase();
  for (int i = 0; i < int'(PoolChunks); i++) void'(sched.add(fresh_txn(4), 1));
  run_schedule();
  final_checks(0);
  if (model.stored_new + drop_seen[3] != int'(PoolChunks)) fail("stores and drops do not add up");
  if (drop_seen[1] + drop_seen[2] + drop_seen[4] != 0) fail("drop other than directory");
  $display("tb_match: %0d stored, %0d refused by the directory, pool free %0d", model.stored_new,
           drop_seen[3], stat.pool_free);
endtask

typedef struct {
  int index;
  dir_entry_t entry;
} snap_t;

task automatic test_reads();
  // table reads while transactions are stored and counted
  txn_c pool_of[$];
  snap_t snaps[$];
  int stop;
  for (int i = 0; i < 40; i++) pool_of.push_back(fresh_txn($urandom_range(12, 1)));
  start_phase();
  for (int r = 0; r < 1500; r++) begin
    void'(sched.add(pool_of[$urandom_range(39, 0)], $urandom_range(3, 0), 16));
  end
  stop = sched.last_cycle;
  fork
    run_schedule();
    begin
      while (cycle < stop) begin
        dir_entry_t e;
        chunk_entry_t c;
        int index;
        // half of the reads go to entries already reported new
        if ($urandom_range(1, 0) == 1) begin
          index = $urandom_range(DirEntries + DirStash - 1, 0);
          if (src_indexes.size() > 0 && $urandom_range(1, 0) == 1) begin
            index = src_indexes[$urandom_range(src_indexes.size()-1, 0)];
          end
          dir_read(index, e);
          if (e.valid) snaps.push_back('{index: index, entry: e});
        end else begin
          chunk_read($urandom_range(PoolChunks - 1, 0), c);
        end
      end
    end
  join
  final_checks(1);
  foreach (snaps[i]) begin
    txn_c t;
    if (!model.content.exists(snaps[i].index)) begin
      fail($sformatf("read saw entry %0d, which is not stored", snaps[i].index));
      continue;
    end
    t = model.content[snaps[i].index];
    if (snaps[i].entry.signature != t.signature(
            SigBits
        ) || int'(snaps[i].entry.length_m1) != t.tokens.size() - 1 || snaps[i].entry.count == '0 ||
            snaps[i].entry.count > CountW'(model.count[t.key()])) begin
      fail($sformatf("read of entry %0d during traffic is inconsistent", snaps[i].index));
    end
  end
  $display("tb_match: %0d valid directory snapshots checked", snaps.size());
endtask

// NARROW SIGNATURE BUILD
task automatic test_collide();
  // contents sharing a signature, alternating and back to back
  txn_c group[$];
  txn_c other;
  logic [SigW-1:0] signature;
  group.push_back(fresh_txn(3));
  signature = group[0].signature(SigBits);
  for (int i = 1; i < 6; i++) group.push_back(txn_with_sig($urandom_range(6, 2), signature));
  do other = fresh_txn(2); while (other.signature(SigBits) == signature);
  // spaced so that the search keeps up
  start_phase();
  for (int r = 0; r < 6; r++) begin
    void'(sched.add(group[0], 1, 16));
    void'(sched.add(group[1], 12, 16));
    void'(sched.add(group[1], 24, 16));
  end
  for (int r = 0; r < 5; r++) void'(sched.add(group[2], 24, 16));
  for (int r = 0; r < 40; r++) begin
    void'(sched.add(group[$urandom_range(5, 0)], 40, 16));
    if (r % 7 == 0) void'(sched.add(other, 1));
  end
  run_schedule();
  wait_idle();
  if (stat.drop_jobq != '0 || stat.drop_ring != '0) fail("drops in the spaced phase");
  if (stat.txn_late != 32'd5) fail($sformatf("%0d late stores, expected 5", stat.txn_late));
  // back to back, where the search falls behind and the job queue drops
  start_phase();
  for (int r = 0; r < 60; r++) begin
    void'(sched.add(group[$urandom_range(5, 0)], $urandom_range(2, 0), 16));
  end
  run_schedule();
  final_checks(0);
  if (model.stored_late != 5) fail($sformatf("%0d late stores, expected 5", model.stored_late));
endtask

task automatic test_jobq();
  // late store held by the event handshake, so jobs pile up
  txn_c a;
  txn_c b;
  int   hold_from;
  a = fresh_txn(2);
  b = txn_with_sig(3, a.signature(SigBits));
  start_phase();
  void'(sched.add(a, 1));
  hold_from = sched.add(b, 4);
  sched.hold_evt(hold_from, hold_from + 400);
  for (int r = 0; r < 60; r++) void'(sched.add(fresh_txn($urandom_range(2, 1)), 1));
  run_schedule();
  final_checks(0);
  if (drop_seen[1] == 0) fail("no job queue drop");
endtask

task automatic test_drops();
  txn_c a;
  txn_c b;
  int hold_from;
  logic [SigW-1:0] signature;
  // ring: the engine is held on a late store while long transactions arrive
  // The first late record fills the holding register, the second one waits.
  a = fresh_txn(2);
  b = txn_with_sig(1, a.signature(SigBits));
  start_phase();
  void'(sched.add(a, 1));
  hold_from = sched.add(b, 4);
  void'(sched.add(txn_with_sig(3, a.signature(SigBits)), 30));
  sched.hold_evt(hold_from, hold_from + 8000);
  for (int r = 0; r < 24; r++) void'(sched.add(fresh_txn(256), 1));
  run_schedule();
  wait_idle();
  // directory: one signature until its sets and the stash are full
  signature = SigW'(5);
  start_phase();
  for (int r = 0; r < 40; r++) void'(sched.add(txn_with_sig(1, signature), 120));
  run_schedule();
  wait_idle();
  // pool: long new transactions until the chunks run out
  start_phase();
  for (int r = 0; r < 40; r++) void'(sched.add(fresh_txn(256, 1), 2));
  run_schedule();
  final_checks(0);
  if (drop_seen[2] == 0) fail("no ring drop");
  if (drop_seen[3] == 0) fail("no directory drop");
  if (drop_seen[4] == 0) fail("no pool drop");
  if (!stat.full) fail("directory full not set");
endtask

task automatic test_saturate();
  // a count set three below the limit by writing the count macros, then
  // three more closes: one saturation record, the count stays at the limit
  txn_c x;
  txn_c y;
  int index;
  logic [CountW-1:0] preset;
  x = fresh_txn(3);
  y = fresh_txn(2);
  start_phase();
  void'(sched.add(x, 1));
  void'(sched.add(y, 4));
  run_schedule();
  wait_idle();
  index = src_indexes[0];
  if (index >= int'(DirEntries)) begin
    fail("first entry went to the stash");
    return;
  end
  preset = CountMax - CountW'(3);
  u_dut.u_engine.u_counts.g_macros.g_row[0].g_col[0].g_m2048x39.u_macro.mem[index] = preset[38:0];
  u_dut.u_engine.u_counts.g_macros.g_row[0].g_col[1].g_m2048x39.u_macro.mem[index] = 39'(preset[47:39]);
  count_override[index] = CountMax;
  start_phase();
  for (int r = 0; r < 4; r++) void'(sched.add(x, 6));
  run_schedule();
  final_checks(1);
  if (sat_evts.size() == 1 && sat_evts[0] != index) fail("saturation record index");
endtask

task automatic test_drop_trail();
  // The pool is filled to 63 free chunks. A 256-token close is then dropped
  // for the pool while its last tokens still trail it, and one-token closes
  // follow two cycles apart, so their tokens come after their decisions.
  int trails[4] = '{16, 12, 8, 4};
  int pool_drops;
  start_phase();
  for (int i = 0; i < 31; i++) void'(sched.add(fresh_txn(256), 1));
  void'(sched.add(fresh_txn(4), 1));
  run_schedule();
  wait_idle();
  if (int'(stat.pool_free) != 63) fail($sformatf("pool free %0d after the fill", stat.pool_free));
  foreach (trails[r]) begin
    start_phase();
    void'(sched.add_trailing(fresh_txn(256), 1, trails[r]));
    for (int i = 0; i < 12; i++) void'(sched.add_trailing(fresh_txn(1), 1, trails[r]));
    run_schedule();
    wait_idle();
  end
  pool_drops = drop_seen[4];
  final_checks(0);
  if (pool_drops != 4) fail($sformatf("%0d pool drops, expected 4", pool_drops));
  if (drop_seen[1] + drop_seen[2] + drop_seen[3] != 0) fail("drop other than the pool");
endtask

task automatic run_test(string name);
  $display("tb_match: test %s, SigBits %0d", name, SigBits);
  case (name)
    "repeat": test_repeat();
    "same_set": test_same_set();
    "b2b": test_b2b();
    "fill": test_fill();
    "reads": test_reads();
    "collide": test_collide();
    "jobq": test_jobq();
    "drops": test_drops();
    "saturate": test_saturate();
    "drop_trail": test_drop_trail();
    default: fail($sformatf("unknown test %s", name));
  endcase
endtask
