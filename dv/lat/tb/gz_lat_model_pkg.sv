// Transaction-level reference model of Guzheng-LAT, stepped once a clock edge.
package gz_lat_model_pkg;
  import gz_lat_regmap_pkg::*;

  // ERROR LOG
  class lat_log;
    static int errors;
    static int printed;

    static function void error(string msg);
      errors++;
      if (printed < 40) $display("[%0t] TB ERROR: %s", $time, msg);
      else if (printed == 40) $display("[%0t] further errors are counted only", $time);
      printed++;
    endfunction
  endclass

  // FUNCTIONAL COVERAGE
  // Named cover points; each test prints its hits, and a test can require some.
  class lat_cov;
    static int hits[string];

    static function void hit(string name);
      if (hits.exists(name)) hits[name]++;
      else hits[name] = 1;
    endfunction

    static function int count(string name);
      return hits.exists(name) ? hits[name] : 0;
    endfunction

    static function void report();
      string line;
      line = "cover:";
      foreach (hits[name]) line = {line, $sformatf(" %s=%0d", name, hits[name])};
      $display("%s", line);
    endfunction
  endclass

  // SATURATING ARITHMETIC
  function automatic bit [31:0] sat32(bit [31:0] a, longint unsigned b);
    longint unsigned sum;
    sum = longint'(a) + b;
    return (sum > 64'hFFFF_FFFF) ? 32'hFFFF_FFFF : 32'(sum);
  endfunction

  function automatic bit [47:0] sat48(bit [47:0] a, longint unsigned b);
    longint unsigned sum;
    sum = longint'(a) + b;
    return (sum > 64'hFFFF_FFFF_FFFF) ? 48'hFFFF_FFFF_FFFF : 48'(sum);
  endfunction

  function automatic bit [63:0] sat64(bit [63:0] a, bit [63:0] b);
    bit [64:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return sum[64] ? 64'hFFFF_FFFF_FFFF_FFFF : sum[63:0];
  endfunction

  // CONFIGURATION
  class lat_cfg;
    bit [2:0] class_map[128];
    bit [31:0] timeout[Classes];
    bit [31:0] slow[Classes];
    bit [10:0] limit[Classes];
    bit linear[Classes];
    bit [4:0] shift[Classes];
    bit [31:0] base[Classes];
    bit [6:0] trig_en;
    bit [6:0] evt_en;

    function new();
      foreach (class_map[i]) class_map[i] = '0;
      for (int c = 0; c < Classes; c++) begin
        timeout[c] = '0;
        slow[c] = '1;
        limit[c] = 11'h7FF;
        linear[c] = 1'b0;
        shift[c] = '0;
        base[c] = '0;
      end
      trig_en = 7'h7F;
      evt_en  = 7'h7F;
    endfunction

    function lat_cfg copy();
      lat_cfg other;
      other = new();
      other.class_map = class_map;
      other.timeout = timeout;
      other.slow = slow;
      other.limit = limit;
      other.linear = linear;
      other.shift = shift;
      other.base = base;
      other.trig_en = trig_en;
      other.evt_en = evt_en;
      return other;
    endfunction

    function int bin_of(int cls, bit [31:0] latency);
      bit [31:0] v;
      int b;
      if (!linear[cls]) begin
        v = latency >> shift[cls];
        if (v == 0) return 0;
        b = $clog2(longint'(v) + 1);  // floor(log2(v)) + 1
        return (b > 31) ? 31 : b;
      end
      if (latency < base[cls]) return 0;
      v = (latency - base[cls]) >> shift[cls];
      return (v > 31) ? 31 : int'(v);
    endfunction

    function bit any_timeout();
      for (int c = 0; c < Classes; c++) if (timeout[c] != 0) return 1'b1;
      return 1'b0;
    endfunction
  endclass

  // TRANSACTIONS
  // One tracked transaction, from the request that gave it a slot to the
  // edge that retired or replaced it.
  class lat_txn;
    int index;
    bit [11:0] id;
    int slot;
    bit [2:0] cls;
    bit [6:0] opcode;
    bit [63:0] addr;
    longint start;       // timestamp of the request
    longint finish = -1; // timestamp of the edge that retired or replaced it
    bit reported;        // a timeout record for it was seen
    longint report_ts;   // compare timestamp of that record
  endclass

  // EDGE SAMPLE
  typedef struct packed {
    bit rst_n;
    bit req_hs;
    bit [11:0] req_id;
    bit [6:0] req_opcode;
    bit [63:0] req_addr;
    bit rsp0_hs;
    bit [11:0] rsp0_id;
    bit [1:0] rsp0_kind;
    bit rsp1_hs;
    bit [11:0] rsp1_id;
    bit [1:0] rsp1_kind;
    bit psel;
    bit penable;
    bit pwrite;
    bit [11:0] paddr;
    bit [31:0] pwdata;
    bit [3:0] pstrb;
    bit pready;
    bit [31:0] prdata;
    bit pslverr;
    bit irq;
    bit rec_valid;
    bit rec_ready;
    bit [127:0] rec_data;
    bit trig;
    bit trig_ack;
    bit halt;
  } lat_sample_t;

  typedef struct {
    int cls;
    bit [31:0] latency;
    bit error;
  } lat_compl_t;

  // EFFECTS DUE AT THE 8TH EDGE
  class lat_delta;
    longint ts;  // handshake timestamp
    bit stats_dead;
    lat_compl_t compl[$];
    int retries[Classes];
    int abandoned[Classes];
    int abandoned_untracked;
    int requests[Classes];
    int untracked;
    int duplicates;
    int orphans;
    int stale;
    int unmatched;
    bit [6:0] sources;
    lat_record_t records[$];
    bit fire;

    function new(longint ts);
      this.ts = ts;
    endfunction
  endclass

  typedef struct {
    longint ts;
    int index;
  } lat_recent_t;

  typedef struct {
    longint ts;
    lat_cfg cfg;
  } lat_cfg_epoch_t;

  typedef struct {
    longint ts;  // first edge with this state before it
    bit [1:0] state;
  } lat_state_epoch_t;

  typedef struct {
    bit fire;  // a handshake fire at this edge
    bit free;  // the channel was free at this edge
    bit trig;  // trig_o before the edge
  } lat_trig_log_t;

  // STATISTICS
  class lat_stats;
    bit [47:0] compl[Classes+1];
    bit [63:0] lat_sum[Classes+1];
    bit [31:0] lat_min[Classes+1];
    bit [31:0] lat_max[Classes+1];
    bit [31:0] errors[Classes+1];
    bit [31:0] retries[Classes+1];
    bit [31:0] abandoned[Classes+1];
    bit [47:0] requests[Classes+1];
    bit [10:0] hwm[Classes+1];
    bit [31:0] untracked;
    bit [31:0] duplicates;
    bit [31:0] orphans;
    bit [31:0] stale;
    bit [31:0] unmatched;
    bit [31:0] timeouts;
    bit [31:0] evt_drops;
    bit [31:0] trig_merged;

    function void clear();
      for (int c = 0; c <= Classes; c++) begin
        compl[c] = '0;
        lat_sum[c] = '0;
        lat_min[c] = '1;
        lat_max[c] = '0;
        errors[c] = '0;
        retries[c] = '0;
        abandoned[c] = '0;
        requests[c] = '0;
      end
      untracked = '0;
      duplicates = '0;
      orphans = '0;
      stale = '0;
      unmatched = '0;
      timeouts = '0;
      evt_drops = '0;
      trig_merged = '0;
    endfunction

    function new();
      clear();
      foreach (hwm[c]) hwm[c] = '0;
    endfunction

    function void add_completion(int cls, bit [31:0] latency, bit error);
      foreach (compl[c]) begin
        if (c != cls && c != Classes) continue;
        compl[c] = sat48(compl[c], 1);
        lat_sum[c] = sat64(lat_sum[c], 64'(latency));
        if (latency < lat_min[c]) lat_min[c] = latency;
        if (latency > lat_max[c]) lat_max[c] = latency;
        if (error) errors[c] = sat32(errors[c], 1);
      end
    endfunction

    function void apply(lat_delta d);
      foreach (d.compl[i]) add_completion(d.compl[i].cls, d.compl[i].latency, d.compl[i].error);
      for (int c = 0; c < Classes; c++) begin
        if (d.retries[c] != 0) begin
          retries[c] = sat32(retries[c], d.retries[c]);
          retries[Classes] = sat32(retries[Classes], d.retries[c]);
        end
        if (d.abandoned[c] != 0) begin
          abandoned[c] = sat32(abandoned[c], d.abandoned[c]);
          abandoned[Classes] = sat32(abandoned[Classes], d.abandoned[c]);
        end
        if (d.requests[c] != 0) begin
          requests[c] = sat48(requests[c], d.requests[c]);
          requests[Classes] = sat48(requests[Classes], d.requests[c]);
        end
      end
      abandoned[Classes] = sat32(abandoned[Classes], d.abandoned_untracked);
      untracked = sat32(untracked, d.untracked);
      duplicates = sat32(duplicates, d.duplicates);
      orphans = sat32(orphans, d.orphans);
      stale = sat32(stale, d.stale);
      unmatched = sat32(unmatched, d.unmatched);
    endfunction
  endclass

  // MODEL
  class lat_model;
    // table
    bit slot_valid[TbSlots];
    int slot_txn[TbSlots];
    int id_slot[TbIds];
    bit untracked[TbIds];
    lat_txn txns[$];
    int slot_history[TbSlots][$];  // transactions of each slot, oldest first
    int count[Classes];            // valid slots of each class, after the last edge
    int count_pipe[$][Classes];
    int count_reg[Classes+1];      // OUTSTANDING as the registers show it
    int recent_finished[$];        // transactions that ended in the last cycles
    longint allocations;
    longint retirements;
    longint takeovers;

    // run control and configuration
    bit [1:0] state;
    lat_cfg active;
    lat_cfg shadow;
    lat_cfg_epoch_t cfg_epochs[$];
    lat_state_epoch_t state_epochs[$];
    bit timeouts_ever;  // some active TIMEOUT was non-zero since reset
    longint timeout_cfg_ts;  // last ARM that changed a TIMEOUT

    // registers
    bit [31:0] irq_status;
    bit [31:0] irq_enable;
    bit [1:0] error_reg;
    bit [15:0] settle;
    bit stream_en;
    bit [TbSlotW-1:0] slot_index;
    bit evt_valid;
    bit evt_valid_next;
    bit [31:0] holding;
    longint last_w1c[13];
    longint last_clear;
    bit cmd_err_unsure;  // a pop whose FIFO state the model cannot know
    bit pop_empty_unsure;

    // statistics and histograms
    lat_stats stats;
    lat_delta pending[$];
    int unsigned hist[2][Classes*Bins];
    lat_recent_t hist_recent[$];
    bit clean_since_clear;  // armed throughout since a CLEAR with an empty table

    // event FIFO
    lat_record_t expected[$];
    int level_known;
    longint last_key = -1;
    bit [3:0] channels_at_ts;  // channels of the records seen with the last timestamp
    int rec_quiet;  // samples since rec_valid_o was last high
    bit rec_valid_prev;
    bit stream_en_prev;
    longint records_seen;
    longint timeout_records;
    int drops_total;

    // trigger
    bit trig_expect;
    bit trig_checked;
    lat_trig_log_t trig_log[longint];
    longint unexplained_rises[$];
    longint fires_checked;

    // slot read
    bit slot_inflight;
    bit slot_done;
    longint slot_cmd_ts;
    longint slot_done_ts;
    int slot_read_index;
    int slot_bound_max;  // largest command-to-done time seen, in cycles

    // time
    bit in_reset = 1'b1;
    int high_edges;
    int low_edges;
    longint ts;         // timestamp of the cycle that ends with the next edge
    longint resets;
    int access_cycles;  // access-phase cycles of the current APB transfer
    longint setup_ts;
    bit check_enable = 1'b1;
    bit trace;

    function new();
      trace  = $test$plusargs("trace");
      active = new();
      shadow = new();
      stats  = new();
      reset_state();
    endfunction

    function void error(string msg);
      lat_log::error($sformatf("ts %0d: %s", ts, msg));
    endfunction

    // RESET
    function void reset_state();
      foreach (slot_valid[s]) begin
        slot_valid[s] = 1'b0;
        slot_txn[s] = -1;
        slot_history[s].delete();
      end
      foreach (id_slot[i]) begin
        id_slot[i] = -1;
        untracked[i] = 1'b0;
      end
      txns.delete();
      recent_finished.delete();
      foreach (count[c]) count[c] = 0;
      foreach (count_reg[c]) count_reg[c] = 0;
      count_pipe.delete();
      allocations = 0;
      retirements = 0;
      takeovers = 0;
      state = StDisarmed;
      active = new();
      shadow = new();
      cfg_epochs.delete();
      cfg_epochs.push_back('{ts: -1, cfg: active});
      state_epochs.delete();
      state_epochs.push_back('{ts: -1, state: StDisarmed});
      timeouts_ever = 1'b0;
      timeout_cfg_ts = -1000000;
      irq_status = '0;
      irq_enable = '0;
      error_reg = '0;
      settle = 16'hFFFF;
      stream_en = 1'b0;
      slot_index = '0;
      evt_valid = 1'b0;
      evt_valid_next = 1'b0;
      holding = '0;
      foreach (last_w1c[b]) last_w1c[b] = -1;
      last_clear = -1;
      cmd_err_unsure = 1'b0;
      pop_empty_unsure = 1'b0;
      stats = new();
      pending.delete();
      foreach (hist[ch, i]) hist[ch][i] = 0;
      hist_recent.delete();
      clean_since_clear = 1'b0;
      expected.delete();
      level_known = 0;
      last_key = -1;
      channels_at_ts = '0;
      rec_quiet = 0;
      rec_valid_prev = 1'b0;
      stream_en_prev = 1'b0;
      trig_expect = 1'b0;
      trig_checked = 1'b1;
      trig_log.delete();
      unexplained_rises.delete();
      slot_inflight = 1'b0;
      slot_done = 1'b0;
      ts = 0;
      access_cycles = 0;
    endfunction

    // HELPERS
    function bit [1:0] state_before(longint t);
      for (int i = state_epochs.size() - 1; i >= 0; i--)
        if (state_epochs[i].ts <= t) return state_epochs[i].state;
      return StDisarmed;
    endfunction

    function bit armed_throughout(longint from_ts, longint to_ts);
      if (state_before(from_ts) != StArmed) return 1'b0;
      foreach (state_epochs[i])
        if (state_epochs[i].ts > from_ts && state_epochs[i].ts <= to_ts &&
            state_epochs[i].state != StArmed)
          return 1'b0;
      return 1'b1;
    endfunction

    // Active configuration in the cycle that ends with edge t.
    function lat_cfg cfg_at(longint t);
      for (int i = cfg_epochs.size() - 1; i >= 0; i--) if (cfg_epochs[i].ts < t) return cfg_epochs[i].cfg;
      return cfg_epochs[0].cfg;
    endfunction

    function int total_count();
      int n;
      n = 0;
      foreach (count[c]) n += count[c];
      return n;
    endfunction

    function int free_slot();
      for (int s = 0; s < TbSlots; s++) if (!slot_valid[s]) return s;
      return -1;
    endfunction

    function int bound_of(bit [31:0] timeout);
      return (timeout >= 16) ? TbSlots : 2 * TbSlots;
    endfunction

    function void irq_set(int b, longint at_ts);
      if (last_w1c[b] <= at_ts) irq_status[b] = 1'b1;
    endfunction

    // Full timestamp from the low 56 bits of a recent one.
    function longint full_ts(bit [55:0] low);
      longint back;
      back = longint'(56'(ts[55:0] - low));
      return ts - back;
    endfunction

    // TABLE OPERATIONS
    function void retire(int slot, longint t);
      lat_txn txn;
      txn = txns[slot_txn[slot]];
      txn.finish = t;
      slot_valid[slot] = 1'b0;
      id_slot[txn.id] = -1;
      count[txn.cls]--;
      retirements++;
      recent_finished.push_back(txn.index);
    endfunction

    function void occupy(int slot, bit [11:0] id, bit [2:0] cls, bit [6:0] opcode,
                         bit [63:0] addr, longint t);
      lat_txn txn;
      txn = new();
      txn.index = txns.size();
      txn.id = id;
      txn.slot = slot;
      txn.cls = cls;
      txn.opcode = opcode;
      txn.addr = addr;
      txn.start = t;
      txns.push_back(txn);
      slot_history[slot].push_back(txn.index);
      slot_valid[slot] = 1'b1;
      slot_txn[slot] = txn.index;
      id_slot[id] = slot;
      count[cls]++;
    endfunction

    function lat_record_t make_record(int channel, bit [6:0] sources, bit [6:0] opcode,
                                      bit [2:0] cls, int slot, bit [11:0] id, longint t,
                                      bit [31:0] value);
      lat_record_t r;
      r.channel = 2'(channel);
      r.sources = sources[5:0];
      r.opcode = opcode;
      r.cls = cls;
      r.slot = 10'(slot);
      r.id = id;
      r.ts = 56'(t);
      r.value = value;
      return r;
    endfunction

    function void raise(lat_delta d, bit [6:0] sources, lat_record_t r);
      d.sources |= sources;
      if ((sources & active.evt_en) != 0) d.records.push_back(r);
      if ((sources & active.trig_en) != 0) d.fire = 1'b1;
    endfunction

    function void response(int channel, bit [11:0] id, bit [1:0] kind, bit armed, bit settling,
                           lat_delta d, bit [11:0] other_final_id, bit other_final);
      int slot;
      slot = id_slot[id];
      if (slot >= 0) begin
        lat_txn txn;
        bit [31:0] latency;
        bit [6:0] sources;
        int bin_index;
        txn = txns[slot_txn[slot]];
        if (kind == KindProgress) begin
          lat_cov::hit("rsp_progress_hit");
          return;
        end
        latency = 32'(ts - txn.start);
        retire(slot, ts);
        if (ts == txn.start + 1) lat_cov::hit("rsp_next_cycle");
        if (!armed) return;
        sources = '0;
        if (kind == KindRetry) begin
          d.retries[txn.cls]++;
          lat_cov::hit("rsp_retry");
          return;
        end
        d.compl.push_back('{cls: int'(txn.cls), latency: latency, error: kind == KindError});
        if (kind == KindError) begin
          sources[SrcError] = 1'b1;
          lat_cov::hit("rsp_error");
        end else lat_cov::hit("rsp_done");
        if (latency > active.slow[txn.cls]) begin
          sources[SrcSlow] = 1'b1;
          lat_cov::hit("src_slow");
        end
        bin_index = int'(txn.cls) * Bins + active.bin_of(txn.cls, latency);
        if (hist[channel][bin_index] != 32'hFFFF_FFFF) hist[channel][bin_index] += 1;
        hist_recent.push_back('{ts: ts, index: bin_index});
        if (sources != 0)
          raise(d, sources, make_record(channel, sources, txn.opcode, txn.cls, slot, id, ts,
                                        latency));
      end else if (untracked[id]) begin
        if (kind == KindProgress) begin
          lat_cov::hit("rsp_untracked_progress");
          return;
        end
        untracked[id] = 1'b0;
        lat_cov::hit("rsp_unmatched");
        if (armed) d.unmatched++;
      end else begin
        if (channel == 1 && other_final && other_final_id == id) lat_cov::hit("rsp_double_final");
        if (settling) begin
          lat_cov::hit("rsp_stale");
          if (armed) d.stale++;
        end else begin
          lat_cov::hit("rsp_orphan");
          if (armed) begin
            d.orphans++;
            raise(d, 7'(1 << SrcOrphan), make_record(channel, 7'(1 << SrcOrphan), '0, '0, 0, id, ts,
                                                      '0));
          end
        end
      end
    endfunction

    function void request(bit [11:0] id, bit [6:0] opcode, bit [63:0] addr, bit armed,
                          int count_before[Classes], bit retired_same_edge, bit [11:0] freed_ids[$],
                          lat_delta d);
      bit [2:0] cls;
      bit [6:0] sources;
      int slot;
      bit full;
      cls = active.class_map[opcode];
      sources = '0;
      slot = id_slot[id];
      full = 1'b0;
      foreach (freed_ids[i]) if (freed_ids[i] == id) lat_cov::hit("req_reuse_same_edge");
      if (slot >= 0) begin
        lat_txn old;
        old = txns[slot_txn[slot]];
        old.finish = ts;
        count[old.cls]--;
        takeovers++;
        allocations++;
        recent_finished.push_back(old.index);
        if (armed) d.abandoned[old.cls]++;
        occupy(slot, id, cls, opcode, addr, ts);
        sources[SrcDuplicate] = 1'b1;
        lat_cov::hit("req_takeover");
      end else begin
        if (untracked[id]) begin
          untracked[id] = 1'b0;
          sources[SrcDuplicate] = 1'b1;
          if (armed) d.abandoned_untracked++;
          lat_cov::hit("req_untracked_duplicate");
        end
        slot = free_slot();
        if (slot >= 0) begin
          occupy(slot, id, cls, opcode, addr, ts);
          allocations++;
          lat_cov::hit("req_alloc");
          if (retired_same_edge && total_count() == TbSlots) lat_cov::hit("req_full_same_edge_free");
        end else begin
          full = 1'b1;
          untracked[id] = 1'b1;
          sources[SrcFull] = 1'b1;
          if (armed) d.untracked++;
          lat_cov::hit(sources[SrcDuplicate] ? "req_full_duplicate" : "req_full");
        end
      end
      if (!armed) return;
      if (sources[SrcDuplicate]) d.duplicates++;
      if (!full) begin
        d.requests[cls]++;
        if (count[cls] > int'(active.limit[cls]) && count_before[cls] <= int'(active.limit[cls])) begin
          sources[SrcLimit] = 1'b1;
          lat_cov::hit("src_limit");
        end
      end
      if (sources != 0)
        raise(d, sources, make_record(ChReq, sources, opcode, cls, full ? 0 : slot, id, ts, '0));
    endfunction

    // REGISTER READS
    // Returns the expected value and the bits that are certain.
    function bit timeouts_quiet();
      if (!timeouts_ever) return 1'b1;
      if (ts - timeout_cfg_ts < 2 * TbSlots + 64) return 1'b0;
      if (!stream_en || level_known != 0 || rec_quiet < 12) return 1'b0;
      for (int s = 0; s < TbSlots; s++) begin
        if (slot_valid[s]) begin
          lat_txn txn;
          longint first;
          txn = txns[slot_txn[s]];
          if (txn.reported || active.timeout[txn.cls] == 0) continue;
          first = txn.start + longint'(active.timeout[txn.cls]) + 1;
          if (ts >= first - 12 && ts <= first + bound_of(active.timeout[txn.cls]) + 24) return 1'b0;
        end
      end
      // retired ones that could still have a record in flight
      foreach (recent_finished[i]) begin
        lat_txn txn;
        txn = txns[recent_finished[i]];
        if (!txn.reported && active.timeout[txn.cls] != 0 &&
            txn.finish > txn.start + longint'(active.timeout[txn.cls]))
          return 1'b0;
      end
      return 1'b1;
    endfunction

    function bit addr_listed(bit [11:0] a);
      if (a <= 12'h030) return 1'b1;
      if (a >= 12'h040 && a <= 12'h068) return 1'b1;
      if (a >= 12'h080 && a <= 12'h0BC) return 1'b1;
      if (a >= 12'h100 && a <= 12'h1FC) return a[4:0] <= 5'h10;
      if (a >= 12'h200 && a <= 12'h3FC) return a[5:0] <= 6'h30;
      if (a >= 12'h400 && a <= 12'h430) return 1'b1;
      if (a >= 12'h440 && a <= 12'h464) return 1'b1;
      if (a >= 12'h800 && a <= 12'hBFC) return 1'b1;
      return 1'b0;
    endfunction

    function bit addr_writable(bit [11:0] a);
      if (a inside {RegCmd, RegIrqStatus, RegIrqEnable, RegError, RegSettle, RegTrigEnable,
                    RegEvtEnable, RegRecCtrl, RegSlotIndex})
        return 1'b1;
      if (a >= 12'h080 && a <= 12'h0BC) return 1'b1;
      if (a >= 12'h100 && a <= 12'h1FC) return a[4:0] <= 5'h10;
      return 1'b0;
    endfunction

    function bit is_hi_word(bit [11:0] a);
      if ((a >= 12'h200 && a <= 12'h430))
        return a[5:0] inside {StComplHi, StLatSumHi, StRequestsHi};
      return a == RegTimestampHi;
    endfunction

    function bit [31:0] stat_word(int c, bit [11:0] word, output bit [31:0] hi);
      hi = '0;
      case (word)
        StComplLo: begin
          hi = 32'(stats.compl[c] >> 32);
          return stats.compl[c][31:0];
        end
        StLatSumLo: begin
          hi = stats.lat_sum[c][63:32];
          return stats.lat_sum[c][31:0];
        end
        StLatMin: return stats.lat_min[c];
        StLatMax: return stats.lat_max[c];
        StErrors: return stats.errors[c];
        StRetries: return stats.retries[c];
        StAbandoned: return stats.abandoned[c];
        StRequestsLo: begin
          hi = 32'(stats.requests[c] >> 32);
          return stats.requests[c][31:0];
        end
        StOutstanding: return 32'(count_reg[c]);
        StOutHwm: return 32'(stats.hwm[c]);
        default: return '0;
      endcase
    endfunction

    // Expected read data; care marks the bits that must match, and for a
    // histogram word lower and upper bound the value.
    function bit [31:0] read_value(bit [11:0] a, bit rec_valid_now, output bit [31:0] care,
                                   output bit ranged, output bit [31:0] lower,
                                   output bit [31:0] upper, output bit [31:0] hi);
      bit quiet;
      quiet = timeouts_quiet();
      care = '1;
      ranged = 1'b0;
      lower = '0;
      upper = '0;
      hi = holding;
      if (a >= RegHist && a <= 12'hBFC) begin
        int index;
        longint unsigned sum;
        longint unsigned recent;
        index = int'((a - RegHist) >> 2);
        sum = longint'(hist[0][index]) + longint'(hist[1][index]);
        recent = 0;
        foreach (hist_recent[i])
          if (hist_recent[i].index == index && hist_recent[i].ts > setup_ts - HistSettle - 1) recent++;
        ranged = 1'b1;
        upper = (sum > 64'hFFFF_FFFF) ? '1 : 32'(sum);
        lower = ((sum - recent) > 64'hFFFF_FFFF) ? '1 : 32'(sum - recent);
        if (lower != upper) lat_cov::hit("hist_read_in_window");
        return upper;
      end
      if (a >= 12'h080 && a <= 12'h0BC) begin
        bit [31:0] word;
        word = '0;
        for (int j = 0; j < 8; j++) word[4*j+:3] = shadow.class_map[8*((a-12'h080)>>2)+j];
        return word;
      end
      if (a >= 12'h100 && a <= 12'h1FC) begin
        int c;
        c = int'((a - 12'h100) >> 5);
        case (12'(a[4:0]))
          CfgTimeout: return shadow.timeout[c];
          CfgSlow: return shadow.slow[c];
          CfgLimit: return 32'(shadow.limit[c]);
          CfgBinCfg: return 32'(shadow.linear[c]) | (32'(shadow.shift[c]) << 8);
          CfgBinBase: return shadow.base[c];
          default: return '0;
        endcase
      end
      if (a >= 12'h200 && a <= 12'h430) begin
        int c;
        bit [31:0] value;
        c = (a >= RegTotals) ? Classes : int'((a - RegStats0) >> 6);
        if (is_hi_word(a)) return holding;
        value = stat_word(c, 12'(a[5:0]), hi);
        return value;
      end
      case (a)
        RegId: return IdValue;
        RegVersion: return VersionValue;
        RegCmd: return '0;
        RegStatus: begin
          bit [31:0] v;
          v = 32'(state) | (32'(ts < longint'(settle)) << 2) | (32'(slot_inflight) << 3) |
              (32'(rec_valid_now) << 4) | (32'(level_known) << 16);
          if (slot_inflight) care[3] = 1'b0;
          if (!quiet) care[24:16] = '0;
          return v;
        end
        RegIrqStatus: begin
          if (!quiet) care[SrcTimeout] = 1'b0;
          if (!quiet) care[IrqTrigMerged] = 1'b0;
          if (!quiet) care[IrqEvtDrop] = 1'b0;
          if (slot_inflight) care[IrqSlotDone] = 1'b0;
          if (cmd_err_unsure) care[IrqCmdErr] = 1'b0;
          return irq_status;
        end
        RegIrqEnable: return irq_enable;
        RegError: begin
          if (cmd_err_unsure) care[1:0] = '0;
          if (pop_empty_unsure) care[1] = 1'b0;
          return 32'(error_reg);
        end
        RegSettle: return 32'(settle);
        RegTrigEnable: return 32'(shadow.trig_en);
        RegEvtEnable: return 32'(shadow.evt_en);
        RegRecCtrl: return 32'(stream_en);
        RegCaps: return CapsValue;
        RegEvtStatus: return 32'(evt_valid);
        RegSlotIndex: return 32'(slot_index);
        RegSlotStatus: begin
          if (slot_inflight) care = '0;
          return 32'(slot_done) << 1;
        end
        RegUntracked: return stats.untracked;
        RegDuplicates: return stats.duplicates;
        RegOrphans: return stats.orphans;
        RegStale: return stats.stale;
        RegUnmatched: return stats.unmatched;
        RegTimeouts: begin
          if (!quiet) care = '0;
          return stats.timeouts;
        end
        RegEvtDrops: begin
          if (!quiet) care = '0;
          return stats.evt_drops;
        end
        RegTrigMerged: begin
          if (!quiet) care = '0;
          return stats.trig_merged;
        end
        RegTimestampLo: begin
          hi = ts[63:32];
          return ts[31:0];
        end
        default: begin
          // EVT_DATA and the slot result are checked by the tests that read them
          care = '0;
          return '0;
        end
      endcase
    endfunction

    // APB TRANSFER AT AN EDGE
    // Checks a completing transfer against the state before the edge and
    // returns the write to apply at the edge.
    function void apb_edge(lat_sample_t s, output bit wr, output bit [11:0] wa,
                           output bit [31:0] wd, output bit [3:0] ws);
      bit [11:0] a;
      bit listed;
      wr = 1'b0;
      wa = '0;
      wd = '0;
      ws = '0;
      if (s.psel && !s.penable) setup_ts = ts;
      if (!(s.psel && s.penable)) begin
        access_cycles = 0;
        return;
      end
      access_cycles++;
      a = {s.paddr[11:2], 2'b00};
      listed = addr_listed(a);
      begin
        bit hist_read;
        bit want_ready;
        hist_read = !s.pwrite && a >= RegHist && a <= 12'hBFC;
        want_ready = !(hist_read && access_cycles == 1);
        if (check_enable && s.pready != want_ready)
          error($sformatf("APB %s 0x%03h: pready %0d in access cycle %0d", s.pwrite ? "write" : "read",
                          a, s.pready, access_cycles));
      end
      if (!s.pready) return;
      access_cycles = 0;
      if (ts == 0) lat_cov::hit("apb_first_cycle");
      if (check_enable) begin
        bit want_err;
        want_err = !listed || (s.pwrite && !addr_writable(a));
        if (s.pslverr != want_err)
          error($sformatf("APB %s 0x%03h: pslverr %0d, expected %0d", s.pwrite ? "write" : "read",
                          a, s.pslverr, want_err));
        else if (want_err) lat_cov::hit("apb_slverr");
      end
      if (s.pwrite) begin
        if (listed && addr_writable(a)) begin
          wr = 1'b1;
          wa = a;
          wd = s.pwdata;
          ws = s.pstrb;
          if (s.pstrb != 4'hF) lat_cov::hit("apb_partial_strobe");
        end
        return;
      end
      if (listed) begin
        bit [31:0] want;
        bit [31:0] care;
        bit ranged;
        bit [31:0] lower;
        bit [31:0] upper;
        bit [31:0] hi;
        want = read_value(a, s.rec_valid, care, ranged, lower, upper, hi);
        if (trace && a == RegTrigMerged) $display("ts %0d: TRIG_MERGED read %0d, model %0d", ts, s.prdata, want);
        if (check_enable) begin
          if (ranged) begin
            if (s.prdata < lower || s.prdata > upper)
              error($sformatf("read 0x%03h: 0x%08h, expected %0d to %0d", a, s.prdata, lower, upper));
          end else if (((s.prdata ^ want) & care) != 0)
            error($sformatf("read 0x%03h: 0x%08h, expected 0x%08h (mask 0x%08h)", a, s.prdata, want,
                            care));
        end
        // learn what the model cannot know
        if (a == RegSlotStatus && slot_inflight) slot_status_seen(s.prdata);
        if (a == RegTimestampLo || ((a >= 12'h200 && a <= 12'h430) &&
            a[5:0] inside {StComplLo, StLatSumLo, StRequestsLo}))
          holding = hi;
      end
    endfunction

    function void slot_status_seen(bit [31:0] value);
      if (value[1:0] == 2'b10) begin
        slot_inflight = 1'b0;
        slot_done = 1'b1;
        slot_done_ts = ts;
        irq_set(IrqSlotDone, slot_cmd_ts + 1);
        if (int'(ts - slot_cmd_ts) > slot_bound_max) slot_bound_max = int'(ts - slot_cmd_ts);
      end else if (value[1:0] != 2'b01) begin
        error($sformatf("SLOT_STATUS 0x%08h while a read is in flight", value));
      end else if (ts > slot_cmd_ts + TbSlots + 8) begin
        error($sformatf("SLOT_STATUS still busy %0d cycles after SLOT_READ", ts - slot_cmd_ts));
        slot_inflight = 1'b0;
      end
    endfunction

    // REGISTER WRITES AT AN EDGE
    function bit [31:0] strobe_mask(bit [3:0] strb);
      bit [31:0] m;
      for (int i = 0; i < 4; i++) m[8*i+:8] = {8{strb[i]}};
      return m;
    endfunction

    function bit [31:0] merge(bit [31:0] old, bit [31:0] data, bit [3:0] strb, bit [31:0] field);
      bit [31:0] m;
      m = strobe_mask(strb);
      return ((old & ~m) | (data & m)) & field;
    endfunction

    function void write_reg(bit [11:0] a, bit [31:0] d, bit [3:0] strb, bit rec_valid_now,
                            output int command);
      bit [31:0] m;
      m = strobe_mask(strb);
      command = -1;
      if (a >= 12'h080 && a <= 12'h0BC) begin
        bit [31:0] word;
        int k;
        k = int'((a - 12'h080) >> 2);
        word = '0;
        for (int j = 0; j < 8; j++) word[4*j+:3] = shadow.class_map[8*k+j];
        word = merge(word, d, strb, 32'h7777_7777);
        for (int j = 0; j < 8; j++) shadow.class_map[8*k+j] = word[4*j+:3];
        return;
      end
      if (a >= 12'h100 && a <= 12'h1FC) begin
        int c;
        bit [31:0] word;
        c = int'((a - 12'h100) >> 5);
        case (12'(a[4:0]))
          CfgTimeout: shadow.timeout[c] = merge(shadow.timeout[c], d, strb, '1);
          CfgSlow: shadow.slow[c] = merge(shadow.slow[c], d, strb, '1);
          CfgLimit: shadow.limit[c] = 11'(merge(32'(shadow.limit[c]), d, strb, 32'h7FF));
          CfgBinCfg: begin
            word = merge(32'(shadow.linear[c]) | (32'(shadow.shift[c]) << 8), d, strb, 32'h1F01);
            shadow.linear[c] = word[0];
            shadow.shift[c] = word[12:8];
          end
          CfgBinBase: shadow.base[c] = merge(shadow.base[c], d, strb, '1);
          default: ;
        endcase
        return;
      end
      case (a)
        RegCmd: command = int'(d & m);
        RegIrqStatus: begin
          bit [31:0] clr;
          clr = d & m & IrqMask;
          irq_status &= ~clr;
          for (int b = 0; b < 13; b++) if (clr[b]) last_w1c[b] = ts;
          if (clr[IrqCmdErr]) cmd_err_unsure = 1'b0;
        end
        RegIrqEnable: irq_enable = merge(irq_enable, d, strb, IrqMask);
        RegError: begin
          error_reg &= ~2'(d & m);
          if ((d & m & 2) != 0) pop_empty_unsure = 1'b0;
          if ((d & m & 3) != 0) cmd_err_unsure = 1'b0;
        end
        RegSettle: settle = 16'(merge(32'(settle), d, strb, 32'hFFFF));
        RegTrigEnable: shadow.trig_en = 7'(merge(32'(shadow.trig_en), d, strb, 32'h7F));
        RegEvtEnable: shadow.evt_en = 7'(merge(32'(shadow.evt_en), d, strb, 32'h7F));
        RegRecCtrl: stream_en = merge(32'(stream_en), d, strb, 32'h1) != 0;
        RegSlotIndex: slot_index = TbSlotW'(merge(32'(slot_index), d, strb, (32'd1 << TbSlotW) - 1));
        default: ;
      endcase
    endfunction

    function void refuse(bit pop_empty);
      error_reg[0] = 1'b1;
      if (pop_empty) error_reg[1] = 1'b1;
      irq_set(IrqCmdErr, ts);
      lat_cov::hit(pop_empty ? "cmd_pop_empty" : "cmd_refused");
    endfunction

    // STEP
    function void step(lat_sample_t s);
      bit wr;
      bit [11:0] wa;
      bit [31:0] wd;
      bit [3:0] ws;
      int command;
      bit [1:0] prior;
      bit armed;
      bit settling;
      lat_delta d;
      int count_before[Classes];
      bit [11:0] freed_ids[$];
      bit do_clear;
      bit do_arm;
      bit do_disarm;
      bit beat;
      bit popping;

      // RESET
      if (!s.rst_n) begin
        if (!in_reset) begin
          resets++;
          lat_cov::hit("reset");
          if (level_known != 0 || total_count() != 0) lat_cov::hit("reset_mid_traffic");
        end
        // the first edge in reset may still show the state from before it
        if (check_enable && low_edges > 0 && (s.pready || s.pslverr || s.irq || s.trig || s.rec_valid))
          error("an output is high while rst_ni is low");
        in_reset = 1'b1;
        high_edges = 0;
        low_edges++;
        return;
      end
      low_edges = 0;
      if (in_reset) begin
        high_edges++;
        if (check_enable && (s.pready || s.pslverr || s.irq || s.trig || s.rec_valid))
          error("an output is high in reset");
        if (high_edges == 2) begin
          in_reset = 1'b0;
          reset_state();
        end
        return;
      end

      // OUTPUTS OF THE CYCLE
      check_outputs(s);

      // APB
      apb_edge(s, wr, wa, wd, ws);
      command = -1;
      do_arm = 1'b0;
      if (wr && wa == RegCmd) begin
        command = int'(wd & strobe_mask(ws));
        do_arm = (command == 1 << CmdArm) && state != StArmed;
      end
      prior = state;
      armed = prior == StArmed;
      settling = ts < longint'(settle);
      if (do_arm) begin
        if (active.any_timeout() != shadow.any_timeout() || active.timeout != shadow.timeout)
          timeout_cfg_ts = ts;
        active = shadow.copy();
        cfg_epochs.push_back('{ts: ts, cfg: active});
        if (active.any_timeout()) timeouts_ever = 1'b1;
      end

      // HANDSHAKES IN ORDER RSP0, RSP1, REQUEST
      d = new(ts);
      count_before = count;
      if (s.rsp0_hs) begin
        if (s.rsp0_kind != KindProgress && id_slot[s.rsp0_id] >= 0) freed_ids.push_back(s.rsp0_id);
        response(0, s.rsp0_id, s.rsp0_kind, armed, settling, d, '0, 1'b0);
      end
      if (s.rsp1_hs) begin
        if (s.rsp1_kind != KindProgress && id_slot[s.rsp1_id] >= 0) freed_ids.push_back(s.rsp1_id);
        response(1, s.rsp1_id, s.rsp1_kind, armed, settling, d, s.rsp0_id,
                 s.rsp0_hs && s.rsp0_kind != KindProgress);
      end
      if (s.rsp0_hs && s.rsp1_hs && s.rsp0_kind != KindProgress && s.rsp1_kind != KindProgress)
        lat_cov::hit("rsp_two_finals_one_edge");
      if (s.req_hs)
        request(s.req_id, s.req_opcode, s.req_addr, armed, count_before, freed_ids.size() != 0,
                freed_ids, d);
      if (armed && (s.req_hs || s.rsp0_hs || s.rsp1_hs)) pending.push_back(d);
      if (do_arm && (s.req_hs || s.rsp0_hs || s.rsp1_hs)) lat_cov::hit("arm_with_handshake");
      count_pipe.push_back(count);

      // REGISTER WRITES AND COMMANDS
      do_clear = 1'b0;
      do_disarm = 1'b0;
      if (wr) begin
        int unused;
        write_reg(wa, wd, ws, s.rec_valid, unused);
      end
      if (command > 0) begin
        if ((command & (command - 1)) != 0 || command >= 32) refuse(1'b0);
        else if (command == 1 << CmdArm) begin
          if (prior == StArmed) refuse(1'b0);
          else begin
            state = StArmed;
            lat_cov::hit(prior == StHalted ? "arm_from_halted" : "arm");
          end
        end else if (command == 1 << CmdDisarm) begin
          if (prior == StDisarmed) refuse(1'b0);
          else begin
            state = StDisarmed;
            do_disarm = 1'b1;
            lat_cov::hit("disarm");
          end
        end else if (command == 1 << CmdClear) begin
          do_clear = 1'b1;
        end else if (command == 1 << CmdEvtPop) begin
          if (stream_en || s.rec_valid) begin
            // whether pop_empty is also set on an empty FIFO here is open
            refuse(1'b0);
            if (level_known == 0) pop_empty_unsure = 1'b1;
          end
          else if (level_known == 0) begin
            if (timeouts_quiet()) refuse(1'b1);
            else cmd_err_unsure = 1'b1;
          end else begin
            popping = 1'b1;
            evt_valid = 1'b0;
            evt_valid_next = 1'b1;
            lat_cov::hit("evt_pop");
          end
        end else if (command == 1 << CmdSlotRead) begin
          if (slot_inflight) refuse(1'b0);
          else begin
            slot_inflight = 1'b1;
            slot_done = 1'b0;
            slot_cmd_ts = ts;
            slot_read_index = int'(slot_index);
          end
        end
      end

      // HALT
      if (s.halt && prior == StArmed) begin
        if (do_disarm) lat_cov::hit("halt_and_disarm");
        else begin
          state = StHalted;
          irq_set(IrqHalted, ts);
          lat_cov::hit("halt");
        end
      end
      if (state != prior) begin
        state_epochs.push_back('{ts: ts + 1, state: state});
        if (state != StArmed) clean_since_clear = 1'b0;
      end

      // EFFECTS AT THE 8TH EDGE
      beat = s.rec_valid && s.rec_ready;
      effects_due(s, beat);

      // CLEAR
      if (do_clear) begin
        stats.clear();
        foreach (pending[i]) pending[i].stats_dead = 1'b1;
        foreach (hist[ch, i]) hist[ch][i] = 0;
        hist_recent.delete();
        last_clear = ts;
        clean_since_clear = (state == StArmed) && total_count() == 0 && !untracked_any();
        if (pending.size() != 0) lat_cov::hit("clear_with_updates_in_flight");
        lat_cov::hit("clear");
        if (trace) $display("ts %0d: CLEAR", ts);
      end

      // OUTSTANDING COUNTS AT THE 3RD EDGE
      if (count_pipe.size() > CountDelay + 1) void'(count_pipe.pop_front());
      if (count_pipe.size() == CountDelay + 1) begin
        int total;
        total = 0;
        for (int c = 0; c < Classes; c++) begin
          count_reg[c] = count_pipe[0][c];
          total += count_pipe[0][c];
        end
        count_reg[Classes] = total;
      end
      for (int c = 0; c <= Classes; c++) begin
        if (do_clear) stats.hwm[c] = 11'(count_reg[c]);
        else if (prior == StArmed && count_reg[c] > int'(stats.hwm[c])) begin
          stats.hwm[c] = 11'(count_reg[c]);
          lat_cov::hit("hwm_rise");
        end
      end

      // EVENT DATA ARRIVES ONE CYCLE AFTER THE POP
      if (evt_valid_next && !(command == 1 << CmdEvtPop)) begin
        evt_valid = 1'b1;
        evt_valid_next = 1'b0;
      end

      // A pop or a beat leaves room only after this edge's writes.
      if (popping) level_known--;

      // RECORD STREAM BEAT
      if (s.rec_valid) rec_quiet = 0;
      else if (rec_quiet < 1000) rec_quiet++;
      if (beat) begin
        lat_record_t r;
        r = s.rec_data;
        if (r.channel != 2'(ChScan)) level_known--;
        record_seen(s.rec_data);
      end

      // prune
      while (recent_finished.size() != 0 && txns[recent_finished[0]].finish < ts - 64)
        void'(recent_finished.pop_front());
      while (hist_recent.size() != 0 && hist_recent[0].ts < ts - 64) void'(hist_recent.pop_front());
      if (trig_log.size() > 40000) begin
        longint key;
        void'(trig_log.first(key));
        while (trig_log.size() > 30000) begin
          trig_log.delete(key);
          void'(trig_log.first(key));
        end
      end
      ts++;
    endfunction

    function bit untracked_any();
      foreach (untracked[i]) if (untracked[i]) return 1'b1;
      return 1'b0;
    endfunction

    // Statistics, records, IRQ bits and the trigger of the handshakes 8 edges back.
    function void effects_due(lat_sample_t s, bit beat);
      lat_delta d;
      int room;
      int written;
      bit fire;
      d = null;
      if (pending.size() != 0 && pending[0].ts + TrigDelay == ts) d = pending.pop_front();
      fire = 1'b0;
      if (d != null) begin
        if (!d.stats_dead) stats.apply(d);
        for (int b = 0; b < NumSrc; b++) if (d.sources[b]) irq_set(b, ts);
        room = EvtDepth - level_known;
        written = 0;
        foreach (d.records[i]) begin
          if (written < room) begin
            expected.push_back(d.records[i]);
            written++;
          end else begin
            if (!d.stats_dead) stats.evt_drops = sat32(stats.evt_drops, 1);
            else lat_cov::hit("evt_drop_after_clear");
            irq_set(IrqEvtDrop, ts);
            drops_total++;
            lat_cov::hit("evt_drop");
          end
        end
        level_known += written;
        if (d.records.size() >= 3) lat_cov::hit("records_three_one_edge");
        if (level_known == EvtDepth) lat_cov::hit("evt_fifo_full");
        fire = d.fire;
      end

      // TRIGGER CHANNEL
      begin
        bit free;
        free = !s.trig && !s.trig_ack;
        trig_log[ts] = '{fire: fire, free: free, trig: s.trig};
        if (s.trig) trig_expect = !s.trig_ack;
        else trig_expect = fire && free;
        if (fire && free) begin
          fires_checked++;
          lat_cov::hit("trig_fire");
        end
        if (fire && !free) begin
          if (trace) $display("ts %0d: merge, handshake ts %0d, dead %0d, count %0d", ts, d.ts, d.stats_dead, stats.trig_merged);
          if (d != null && !d.stats_dead) stats.trig_merged = sat32(stats.trig_merged, 1);
          else begin
            lat_cov::hit("trig_merge_after_clear");
            if (trace) $display("ts %0d: merge of a handshake at ts %0d not counted, CLEAR at ts %0d", ts, d.ts, last_clear);
          end
          irq_set(IrqTrigMerged, ts);
          lat_cov::hit("trig_merge");
        end
        trig_checked = 1'b1;
      end
    endfunction

    // Outputs in the cycle before the edge, against the state after the last edge.
    function void check_outputs(lat_sample_t s);
      bit [31:0] want_irq_bits;
      if (!check_enable) return;
      if (trig_checked && s.trig != trig_expect) begin
        if (s.trig && !trig_expect && timeouts_ever && active.trig_en[SrcTimeout] &&
            trig_log.exists(ts - 1) && trig_log[ts-1].free)
          unexplained_rises.push_back(ts - 1);
        else
          error($sformatf("trig_o %0d, expected %0d (edge %0d)", s.trig, trig_expect, ts - 1));
      end
      if (s.rec_valid && !rec_valid_prev && !stream_en && !stream_en_prev)
        error("rec_valid_o rose with REC_CTRL.stream_en clear");
      rec_valid_prev = s.rec_valid;
      stream_en_prev = stream_en;
      want_irq_bits = irq_status & irq_enable;
      if (timeouts_quiet() && !slot_inflight && !cmd_err_unsure && s.irq != (want_irq_bits != 0))
        error($sformatf("irq_o %0d, IRQ_STATUS 0x%04h IRQ_ENABLE 0x%04h", s.irq, irq_status,
                        irq_enable));
    endfunction

    // RECORDS
    function void record_seen(lat_record_t r);
      longint key;
      longint t;
      records_seen++;
      t = full_ts(r.ts);
      key = t * 4 + longint'(r.channel);
      if (key <= last_key)
        error($sformatf("record out of order: ts %0d channel %0d after key %0d", t, r.channel, last_key));

      // A timeout record joins the handshake records of its compare's edge.
      if (last_key < 0 || t != last_key / 4) channels_at_ts = '0;
      channels_at_ts[r.channel] = 1'b1;
      if (channels_at_ts == 4'hF) lat_cov::hit("records_four_one_edge");
      last_key = key;
      if (r.channel == 2'(ChScan)) begin
        timeout_seen(r, t);
        return;
      end
      if (expected.size() == 0) begin
        error($sformatf("unexpected record %032h", r));
        return;
      end
      if (expected[0] != r) begin
        error($sformatf("record %032h, expected %032h", r, expected[0]));
        decode_diff(r, expected[0]);
      end
      void'(expected.pop_front());
    endfunction

    function void decode_diff(lat_record_t got, lat_record_t want);
      $display("  got  ch %0d src %02h op %02h cls %0d slot %0d id %03h ts %0d value %0d", got.channel,
               got.sources, got.opcode, got.cls, got.slot, got.id, got.ts, got.value);
      $display("  want ch %0d src %02h op %02h cls %0d slot %0d id %03h ts %0d value %0d",
               want.channel, want.sources, want.opcode, want.cls, want.slot, want.id, want.ts,
               want.value);
    endfunction

    // A popped record; the pop already took one from the known level.
    function void popped(lat_record_t r);
      if (r.channel == 2'(ChScan)) level_known++;
      record_seen(r);
    endfunction

    // TIMEOUTS
    // The scanner's timing is free within the bound, so a timeout is checked
    // when its record is seen and then fed to the model.
    function void timeout_seen(lat_record_t r, longint t_c);
      lat_txn owner;
      lat_cfg cfg;
      longint first;
      bit [31:0] age;
      timeout_records++;
      lat_cov::hit("timeout_record");
      if (r.sources != 0) error($sformatf("timeout record with sources %02h", r.sources));
      if (int'(r.slot) >= TbSlots) begin
        error($sformatf("timeout record for slot %0d", r.slot));
        return;
      end
      owner = null;
      for (int i = 0; i < slot_history[r.slot].size(); i++) begin
        lat_txn txn;
        txn = txns[slot_history[r.slot][i]];
        if (txn.start < t_c && (txn.finish < 0 || txn.finish > t_c)) owner = txn;
      end
      if (owner == null) begin
        error($sformatf("timeout record for slot %0d at ts %0d, which had no live transaction",
                        r.slot, t_c));
        return;
      end
      cfg = cfg_at(t_c);
      age = 32'(t_c - owner.start);
      if (r.id != owner.id || r.cls != owner.cls || r.opcode != owner.opcode || r.value != age) begin
        error($sformatf("timeout record slot %0d ts %0d: id %03h cls %0d op %02h age %0d, expected %03h %0d %02h %0d",
                        r.slot, t_c, r.id, r.cls, r.opcode, r.value, owner.id, owner.cls,
                        owner.opcode, age));
      end
      if (owner.reported) error($sformatf("second timeout for slot %0d id %03h", r.slot, r.id));
      owner.reported = 1'b1;
      owner.report_ts = t_c;
      if (cfg.timeout[owner.cls] == 0 || age <= cfg.timeout[owner.cls])
        error($sformatf("timeout record with age %0d, TIMEOUT %0d", age, cfg.timeout[owner.cls]));
      if (state_before(t_c) != StArmed) error($sformatf("timeout record for a compare at ts %0d while not armed", t_c));
      if (!cfg.evt_en[SrcTimeout]) error("timeout record with the timeout source not event-enabled");
      first = owner.start + longint'(cfg.timeout[owner.cls]) + 1;
      foreach (cfg_epochs[i]) if (cfg_epochs[i].ts < t_c && cfg_epochs[i].ts + 1 > first) first = cfg_epochs[i].ts + 1;
      if (t_c > first + bound_of(cfg.timeout[owner.cls]))
        error($sformatf("timeout for slot %0d decided %0d cycles after its threshold (bound %0d)",
                        r.slot, t_c - first, bound_of(cfg.timeout[owner.cls])));
      if (cfg.timeout[owner.cls] < 16) lat_cov::hit("timeout_small");

      // feed the model
      if (trace)
        $display("ts %0d: timeout record, compare ts %0d, slot %0d, trig_en %02h, log %0d", ts, t_c, r.slot,
                 cfg.trig_en, trig_log.exists(t_c + TrigDelay));
      if (last_clear < t_c) stats.timeouts = sat32(stats.timeouts, 1);
      irq_set(SrcTimeout, t_c + TrigDelay);
      if (cfg.trig_en[SrcTimeout]) begin
        longint at_ts;
        at_ts = t_c + TrigDelay;
        if (!trig_log.exists(at_ts)) begin
          // too old to judge
        end else if (trig_log[at_ts].fire) begin
          lat_cov::hit("trig_timeout_joined");
        end else if (trig_log[at_ts].free) begin
          int found;
          found = -1;
          foreach (unexplained_rises[i]) if (unexplained_rises[i] == at_ts) found = i;
          if (found < 0) error($sformatf("no trig_o rise for the timeout of ts %0d", t_c));
          else begin
            unexplained_rises.delete(found);
            fires_checked++;
            lat_cov::hit("trig_timeout_fire");
          end
        end else begin
          if (last_clear < t_c) stats.trig_merged = sat32(stats.trig_merged, 1);
          irq_set(IrqTrigMerged, at_ts);
          lat_cov::hit("trig_timeout_merge");
        end
      end
    endfunction

    // Every timeout that must have been reported by now was, and every
    // trig_o rise was explained. Call with the port quiet and records drained.
    function void check_timeouts_due();
      foreach (txns[i]) begin
        lat_txn txn;
        lat_cfg cfg;
        longint first;
        longint last;
        txn = txns[i];
        if (txn.reported) continue;
        cfg = cfg_at(txn.start + 1);
        if (cfg.timeout[txn.cls] == 0 || !cfg.evt_en[SrcTimeout]) continue;
        first = txn.start + longint'(cfg.timeout[txn.cls]) + 1;
        last = first + bound_of(cfg.timeout[txn.cls]);
        // a configuration change in its window: not judged
        if (cfg_at(last + 1).timeout[txn.cls] != cfg.timeout[txn.cls] ||
            !cfg_at(last + 1).evt_en[SrcTimeout])
          continue;
        if (last + TrigDelay + 16 > ts) continue;
        if (txn.finish >= 0 && txn.finish <= last + TrigDelay) continue;
        if (!armed_throughout(first, last + 1)) continue;
        error($sformatf("no timeout record for id %03h slot %0d started at ts %0d (threshold at %0d)",
                        txn.id, txn.slot, txn.start, first));
        txn.reported = 1'b1;
      end
      foreach (unexplained_rises[i])
        if (unexplained_rises[i] < ts - 64)
          error($sformatf("trig_o rose at ts %0d with no source", unexplained_rises[i]));
      unexplained_rises = unexplained_rises.find(x) with (x >= ts - 64);
    endfunction

    // SLOT READ RESULT
    function void check_slot_read(bit [31:0] info, bit [31:0] start, bit [31:0] age,
                                  bit [31:0] addr_lo, bit [31:0] addr_hi);
      int slot;
      longint lo;
      longint hi;
      bit inner_event;
      bit outer_event;
      bit matched;
      slot = slot_read_index;
      lo = slot_cmd_ts;
      hi = slot_done_ts;
      inner_event = 1'b0;
      outer_event = 1'b0;
      for (int i = 0; i < slot_history[slot].size(); i++) begin
        lat_txn txn;
        txn = txns[slot_history[slot][i]];
        if (txn.start > lo && txn.start < hi - 4) inner_event = 1'b1;
        if (txn.finish > lo && txn.finish < hi - 4) inner_event = 1'b1;
        if (txn.start >= lo - 4 && txn.start <= hi) outer_event = 1'b1;
        if (txn.finish >= lo - 4 && txn.finish <= hi) outer_event = 1'b1;
      end
      if (info[3]) begin
        lat_cov::hit("slot_read_changed");
        if (!outer_event) error($sformatf("slot %0d read: changed set with no event", slot));
        return;
      end
      if (inner_event) error($sformatf("slot %0d read: changed clear after an event in flight", slot));
      if (!info[0]) begin
        lat_cov::hit("slot_read_empty");
        if ((info & ~32'h8) != 0 || start != 0 || age != 0 || addr_lo != 0 || addr_hi != 0)
          error($sformatf("slot %0d read: empty slot with fields %08h %08h %08h %08h %08h", slot,
                          info, start, age, addr_lo, addr_hi));
        // the slot must have been empty at some point in the window
        matched = 1'b1;
        for (int i = 0; i < slot_history[slot].size(); i++) begin
          lat_txn txn;
          txn = txns[slot_history[slot][i]];
          if (txn.start < lo - 4 && (txn.finish < 0 || txn.finish > hi)) matched = 1'b0;
        end
        if (!matched) error($sformatf("slot %0d read: empty, but it was valid throughout", slot));
        return;
      end
      lat_cov::hit("slot_read_valid");
      matched = 1'b0;
      for (int i = 0; i < slot_history[slot].size(); i++) begin
        lat_txn txn;
        longint age_lo;
        longint age_hi;
        txn = txns[slot_history[slot][i]];
        if (!(txn.start < hi && (txn.finish < 0 || txn.finish > lo - 4))) continue;
        age_lo = lo - txn.start - 4;
        age_hi = hi - txn.start;
        if (info[27:16] == 12'(txn.id) && info[6:4] == txn.cls && info[14:8] == txn.opcode &&
            start == 32'(txn.start) && longint'(age) >= age_lo && longint'(age) <= age_hi &&
            {addr_hi, addr_lo} == 64'(txn.addr) && !info[2]) begin
          matched = 1'b1;
          if (txn.reported && txn.report_ts < lo && !info[1])
            error($sformatf("slot %0d read: reported clear after a timeout record", slot));
          if (!timeouts_ever && info[1]) error($sformatf("slot %0d read: reported set with no timeouts", slot));
        end
      end
      if (!matched)
        error($sformatf("slot %0d read: info %08h start %0d age %0d addr %08h_%08h matches no owner in ts %0d to %0d",
                        slot, info, start, age, addr_hi, addr_lo, lo, hi));
    endfunction

    // INVARIANTS
    function void check_invariants();
      int seen[int];
      int n;
      n = 0;
      for (int s = 0; s < TbSlots; s++) begin
        if (!slot_valid[s]) continue;
        n++;
        if (seen.exists(int'(txns[slot_txn[s]].id)))
          error($sformatf("model: ID %03h in two slots", txns[slot_txn[s]].id));
        seen[int'(txns[slot_txn[s]].id)] = s;
        if (untracked[txns[slot_txn[s]].id])
          error($sformatf("model: ID %03h in a slot and the untracked set", txns[slot_txn[s]].id));
      end
      if (n != total_count()) error("model: slot count and class counts differ");
      if (longint'(n) != allocations - retirements - takeovers)
        error($sformatf("model: %0d valid slots, %0d allocations, %0d retirements, %0d takeovers", n,
                        allocations, retirements, takeovers));
    endfunction
  endclass

endpackage
