// Transaction-level reference model and scoreboard of Guzheng-ELA.
package gz_model_pkg;
  import gz_regmap_pkg::*;

  // Members are read by the testbench outside this file, and the constant set follows the
  // register map whole.
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off DECLFILENAME */

  // Constants and helpers of the model. They live in a class, with the register fields as
  // int unsigned, so that a testbench importing this package keeps its own int view.
  virtual class gz_model_defs extends gz_regmap_fields #(int unsigned);
    // RUN STATES
    localparam int unsigned StDisarmed = 0;
    localparam int unsigned StArmed = 1;
    localparam int unsigned StDraining = 2;
    localparam int unsigned StHalted = 3;

    // GEOMETRY
    localparam int unsigned DirEntries = 2064;
    localparam int unsigned PoolChunks = 2048;
    localparam int unsigned TriggerDelay = 16;
    localparam int unsigned EventDepth = 64;
    localparam int unsigned IdleSlots = 8;
    localparam bit [47:0] CountMax = '1;

    // SOURCES
    localparam int unsigned SrcNewState = 0;
    localparam int unsigned SrcNewTrans = 1;
    localparam int unsigned SrcForbidden = 2;
    localparam int unsigned SrcStateSat = 3;
    localparam int unsigned SrcTransSat = 4;
    localparam int unsigned SrcNewTxn = 5;
    localparam int unsigned SrcLateTxn = 6;
    localparam int unsigned SrcTxnSat = 7;
    localparam int unsigned IrqLateTxn = 6;

    // TRANSACTION COUNTERS, one word each from TXN_NEW
    localparam int unsigned TxnNew = 0;
    localparam int unsigned TxnKnown = 1;
    localparam int unsigned TxnEmpty = 2;
    localparam int unsigned TxnAbandon = 3;
    localparam int unsigned TxnRunaway = 4;
    localparam int unsigned DropJobq = 5;
    localparam int unsigned DropRing = 6;
    localparam int unsigned DropDir = 7;
    localparam int unsigned DropPool = 8;
    localparam int unsigned TxnLate = 9;
    localparam int unsigned TxnCounters = 10;

    static function bit [63:0] splitmix64(bit [63:0] x);
      bit [63:0] z;
      z = x + 64'h9E3779B97F4A7C15;
      z = (z ^ (z >> 30)) * 64'hBF58476D1CE4E5B9;
      z = (z ^ (z >> 27)) * 64'h94D049BB133111EB;
      return z ^ (z >> 31);
    endfunction

    static function bit [47:0] sat_add48(bit [47:0] a, bit [47:0] b);
      bit [48:0] sum;
      sum = {1'b0, a} + {1'b0, b};
      return sum[48] ? CountMax : sum[47:0];
    endfunction

    static function bit [31:0] sat_inc32(bit [31:0] a);
      return (a == '1) ? a : a + 1;
    endfunction

    static function int popcount32(bit [31:0] v);
      int n = 0;
      for (int i = 0; i < 32; i++) n += v[i];
      return n;
    endfunction
  endclass

  // D-LEFT TABLE

  // Keys up to 64 bits. The hash reads the low hash_width bits of the key, so the
  // directory can carry its runaway flag above the signature.
  class gz_dleft extends gz_model_defs;
    int unsigned table_id;
    int unsigned hash_width;
    int unsigned set_bits;
    int unsigned sets;
    int unsigned stash_size;
    int unsigned banks = 4;
    int unsigned ways = 4;
    int unsigned main_entries;
    bit [63:0] masks[4][];
    bit [63:0] keys[];
    bit valid[];
    int set_fill[4][];
    int stash_used;
    int used;
    int index_of[bit [63:0]];
    string insert_log[$];  // replayed by the placement cross-check

    function new(int unsigned id, int unsigned key_bits, int unsigned index_bits,
                 int unsigned stash_slots);
      bit [63:0] width_mask;
      table_id = id;
      hash_width = key_bits;
      set_bits = index_bits;
      sets = 1 << index_bits;
      stash_size = stash_slots;
      main_entries = banks * sets * ways;
      width_mask = (hash_width >= 64) ? '1 : ((64'd1 << hash_width) - 1);
      for (int b = 0; b < banks; b++) begin
        masks[b] = new[set_bits];
        for (int i = 0; i < set_bits; i++) begin
          masks[b][i] = splitmix64(64'(table_id * 4096 + b * 256 + i)) & width_mask;
        end
        set_fill[b] = new[sets];
      end
      keys  = new[main_entries + stash_size];
      valid = new[main_entries + stash_size];
      clear();
    endfunction

    function void clear();
      foreach (valid[i]) begin
        valid[i] = 1'b0;
        keys[i]  = '0;
      end
      for (int b = 0; b < banks; b++) foreach (set_fill[b][s]) set_fill[b][s] = 0;
      stash_used = 0;
      used = 0;
      index_of.delete();
      insert_log.push_back($sformatf("%0d clear", table_id));
    endfunction

    function int set_of(int bank, bit [63:0] key);
      int s = 0;
      for (int i = 0; i < set_bits; i++) s |= int'(^(key & masks[bank][i])) << i;
      return s;
    endfunction

    function int lookup(bit [63:0] key);
      if (index_of.exists(key)) return index_of[key];
      return -1;
    endfunction

    function bit can_insert(bit [63:0] key);
      if (stash_used < stash_size) return 1'b1;
      for (int b = 0; b < banks; b++) if (set_fill[b][set_of(b, key)] < ways) return 1'b1;
      return 1'b0;
    endfunction

    // Returns the new index, or -1 when the four candidate sets and the stash are full
    function int insert(bit [63:0] key);
      int best_bank = -1;
      int best_fill = ways;
      int set_index[4];
      int index;
      for (int b = 0; b < banks; b++) begin
        set_index[b] = set_of(b, key);
        if (set_fill[b][set_index[b]] < best_fill) begin
          best_fill = set_fill[b][set_index[b]];
          best_bank = b;
        end
      end
      if (best_bank >= 0) begin
        index = best_bank * sets * ways + set_index[best_bank] * ways + best_fill;
        set_fill[best_bank][set_index[best_bank]]++;
      end else if (stash_used < stash_size) begin
        index = main_entries + stash_used;
        stash_used++;
      end else begin
        insert_log.push_back($sformatf("%0d insert %0h -1", table_id, key));
        return -1;
      end
      insert_log.push_back($sformatf("%0d insert %0h %0d", table_id, key, index));
      valid[index]  = 1'b1;
      keys[index]   = key;
      index_of[key] = index;
      used++;
      return index;
    endfunction
  endclass

  // TRANSACTION HALF

  // One directory entry as the model keeps it
  class gz_txn_entry;
    string content;
    bit [43:0] signature;
    bit runaway;
    bit [47:0] count;
    int chunks;
    int head;
    int max_depth;
    bit [15:0] tokens[$];
  endclass

  // Idle detector, framing, compressor, signature and matcher decision. A transaction is
  // identified by its symbols and runaway flag, which fix its tokens.
  class gz_txn_model extends gz_model_defs;
    // configuration taken at ARM
    bit learn_en;
    int unsigned threshold;
    int unsigned max_depth;

    // learned idle table
    int learned[$];

    // per arm
    bit seen_idle;
    bit txn_open;
    bit skipping;
    bit sym_valid;
    int sym_id;
    bit sym_user_idle;
    int sym_length;
    int learn_length;
    bit sym_idle;
    bit sym_in_txn;

    // open transaction: symbols, compressor state and signature
    int sym_ids[$];
    int sym_lengths[$];
    bit [15:0] tokens[$];  // tokens so far, partial symbols not included
    int region_tokens[$];  // tokens of each literal of the region, oldest first
    bit block_mode;
    int depth;
    int repeats;
    int partials;
    bit [43:0] signature;

    // state before the last symbol, for a cut
    bit [15:0] saved_tokens[$];
    int saved_region_tokens[$];
    bit saved_block_mode;
    int saved_depth;
    int saved_repeats;
    int saved_partials;
    bit [43:0] saved_signature;

    // directory and pool
    gz_dleft dir;
    gz_txn_entry entries[int];
    int index_of_content[string];
    int chunks_used;
    int chunk_owner[int];  // directory index of each allocated chunk
    bit [31:0] counters[TxnCounters];
    bit txn_sat;
    bit dir_full;
    bit drop_seen;
    int first_dir_fail_used = -1;
    bit [127:0] matcher_records[$];
    bit [63:0] signature_keys[26];
    int unsigned sig_bits = 44;
    int closes;  // closes with symbols since the model was built, cuts included
    int timed_drops[int];  // drop counter of a close the test has timed, by its number

    // late stores that wait for the engine, in job order; count holds their closes
    gz_txn_entry late_waiting[$];
    gz_txn_entry late_of_content[string];
    bit stores_ahead[int];  // closes the test has timed ahead of the waiting late stores

    // result of the last sample
    bit new_txn;
    bit new_runaway;
    int new_index;

    function new();
      dir = new(HashDir, 44, 7, 16);
      for (int i = 0; i < 26; i++) signature_keys[i] = splitmix64(64'h4000 + 64'(i));
      clear();
    endfunction

    function void clear();
      learned.delete();
      dir.clear();
      entries.delete();
      index_of_content.delete();
      chunks_used = 0;
      chunk_owner.delete();
      late_waiting.delete();
      late_of_content.delete();
      stores_ahead.delete();
      foreach (counters[i]) counters[i] = '0;
      txn_sat = 1'b0;
      dir_full = 1'b0;
      drop_seen = 1'b0;
      first_dir_fail_used = -1;
      matcher_records.delete();
      txn_open = 1'b0;
      end_arm();
    endfunction

    function void arm(bit learn, int unsigned count_threshold, int unsigned block_depth);
      learn_en  = learn;
      threshold = (count_threshold < 2) ? 2 : count_threshold;
      max_depth = (block_depth < 2) ? 2 : (block_depth > 8) ? 8 : block_depth;
      end_arm();
    endfunction

    // DISARM or halt: the open transaction is abandoned, the open run is no symbol
    function void end_arm();
      place_late_stores();
      if (txn_open) counters[TxnAbandon] = sat_inc32(counters[TxnAbandon]);
      seen_idle = 1'b0;
      txn_open  = 1'b0;
      skipping  = 1'b0;
      sym_valid = 1'b0;
      open_transaction();
    endfunction

    function bit is_learned(int id);
      foreach (learned[i]) if (learned[i] == id) return 1'b1;
      return 1'b0;
    endfunction

    function void sample (int id, bit user_idle);
      bit idle;
      new_txn = 1'b0;
      new_runaway = 1'b0;
      new_index = 0;

      // run symbols, split on ID, on user idle match and every 16,384 samples
      if (sym_valid && id == sym_id && user_idle == sym_user_idle) begin
        learn_length++;
        if (sym_length == 16384) begin
          end_symbol();
          sym_length = 1;
          sym_in_txn = txn_open;
        end else begin
          sym_length++;
        end
      end else begin
        if (sym_valid) end_symbol();
        sym_valid = 1'b1;
        sym_id = id;
        sym_user_idle = user_idle;
        sym_length = 1;
        learn_length = 1;
        sym_idle = user_idle || is_learned(id);
      end

      // idle detector
      idle = user_idle || is_learned(id);
      if (!idle && learn_en && id != OverflowId && learn_length == int'(threshold) &&
          learned.size() < IdleSlots) begin
        learned.push_back(id);
        idle = 1'b1;
        sym_idle = 1'b1;
      end

      // framing
      if (idle) begin
        if (txn_open) close(1'b0);
        skipping  = 1'b0;
        seen_idle = 1'b1;
      end else if (!txn_open && seen_idle && !skipping) begin
        txn_open = 1'b1;
        open_transaction();
      end
      if (sym_length == 1) sym_in_txn = txn_open;
    endfunction

    function void open_transaction();
      sym_ids.delete();
      sym_lengths.delete();
      tokens.delete();
      region_tokens.delete();
      block_mode = 1'b0;
      depth = 0;
      repeats = 0;
      partials = 0;
      signature = '0;
    endfunction

    // A symbol ended: hand it to the compressor when it belongs to the open transaction
    function void end_symbol();
      if (!(sym_in_txn && txn_open && !sym_idle)) return;
      save_state();
      add_symbol(sym_id, sym_length);
      if (token_count() > 256) begin
        // cut before this symbol
        restore_state();
        counters[TxnRunaway] = sat_inc32(counters[TxnRunaway]);
        close(1'b1);
        skipping = 1'b1;
      end
    endfunction

    // COMPRESSOR

    function void save_state();
      saved_tokens = tokens;
      saved_region_tokens = region_tokens;
      saved_block_mode = block_mode;
      saved_depth = depth;
      saved_repeats = repeats;
      saved_partials = partials;
      saved_signature = signature;
    endfunction

    function void restore_state();
      void'(sym_ids.pop_back());
      void'(sym_lengths.pop_back());
      tokens = saved_tokens;
      region_tokens = saved_region_tokens;
      block_mode = saved_block_mode;
      depth = saved_depth;
      repeats = saved_repeats;
      partials = saved_partials;
      signature = saved_signature;
    endfunction

    function bit symbol_equal(int a, int b);
      return sym_ids[a] == sym_ids[b] && sym_lengths[a] == sym_lengths[b];
    endfunction

    function int push_literal(int i);
      tokens.push_back({2'b00, 3'b000, 11'(sym_ids[i])});
      if (sym_lengths[i] == 1) return 1;
      tokens.push_back({2'b01, 14'(sym_lengths[i] - 1)});
      return 2;
    endfunction

    // Tokens if the transaction closed now
    function int token_count();
      int count;
      int n;
      count = tokens.size();
      n = sym_ids.size();
      for (int i = n - partials; i < n; i++) count += (sym_lengths[i] == 1) ? 1 : 2;
      return count;
    endfunction

    function void add_symbol(int id, int length);
      int n;
      sym_ids.push_back(id);
      sym_lengths.push_back(length);
      signature = signature_step(signature, id, length);
      n = sym_ids.size();

      if (block_mode) begin
        if (symbol_equal(n - 1, n - 1 - depth)) begin
          partials++;
          if (partials == depth) begin
            partials = 0;
            repeats++;
            tokens[tokens.size()-1] = block_token(depth, repeats);
            if (repeats == 2047) begin
              block_mode = 1'b0;
              region_tokens.delete();
            end
          end
          return;
        end
        // the differing symbol ends the block and starts the region alone
        for (int i = n - 1 - partials; i < n - 1; i++) void'(push_literal(i));
        partials   = 0;
        block_mode = 1'b0;
        region_tokens.delete();
        region_tokens.push_back(push_literal(n - 1));
        return;
      end

      region_tokens.push_back(push_literal(n - 1));
      for (int d = 2; d <= int'(max_depth); d++) begin
        bit found;
        if (region_tokens.size() < 2 * d) continue;
        found = 1'b1;
        for (int k = 0; k < d; k++) if (!symbol_equal(n - 1 - k, n - 1 - k - d)) found = 1'b0;
        if (found) begin
          for (int k = 0; k < d; k++) begin
            int literal_tokens;
            literal_tokens = region_tokens.pop_back();
            for (int t = 0; t < literal_tokens; t++) void'(tokens.pop_back());
          end
          tokens.push_back(block_token(d, 1));
          block_mode = 1'b1;
          depth = d;
          repeats = 1;
          partials = 0;
          return;
        end
      end
    endfunction

    function bit [15:0] block_token(int d, int count);
      return {2'b10, 3'(d - 1), 11'(count)};
    endfunction

    // Tokens of the open transaction as stored at a close now
    function void closed_tokens(ref bit [15:0] result[$]);
      int n;
      result = tokens;
      n = sym_ids.size();
      for (int i = n - partials; i < n; i++) begin
        result.push_back({2'b00, 3'b000, 11'(sym_ids[i])});
        if (sym_lengths[i] > 1) result.push_back({2'b01, 14'(sym_lengths[i] - 1)});
      end
    endfunction

    // SIGNATURE

    // A narrow build (SigBits below 44) keeps the signature in the low sig_bits bits
    function void set_sig_bits(int unsigned bits);
      sig_bits = (bits < 1) ? 1 : (bits > 44) ? 44 : bits;
    endfunction

    function bit [43:0] signature_step(bit [43:0] h, int id, int length);
      bit [24:0] x;
      bit [63:0] f;
      bit [43:0] width_mask;
      bit [43:0] rotated;
      int unsigned shift;
      x = 25'((length - 1) * 2048 + id);
      f = signature_keys[25];
      for (int i = 0; i < 25; i++) if (x[i]) f ^= signature_keys[i];
      width_mask = (sig_bits >= 44) ? '1 : ((44'd1 << sig_bits) - 1);
      shift = 5 % sig_bits;
      h &= width_mask;
      rotated = (shift == 0) ? h : ((h << shift) | (h >> (sig_bits - shift))) & width_mask;
      return (rotated + f[43:0]) & width_mask;
    endfunction

    // MATCHER

    function string content_key(bit runaway);
      string key;
      key = runaway ? "R" : "C";
      foreach (sym_ids[i]) key = {key, $sformatf(" %0d*%0d", sym_ids[i], sym_lengths[i])};
      return key;
    endfunction

    function bit [127:0] matcher_record(int source, int index, bit runaway);
      bit [127:0] record;
      record = '0;
      record[127:124] = 4'd1;
      record[116+source] = 1'b1;
      record[93:82] = 12'(index);
      record[80] = runaway;
      return record;
    endfunction

    function void close(bit runaway);
      string content;
      bit [15:0] stored_tokens[$];
      bit [63:0] key;
      int chunks;
      int index;
      int failed;
      bit ahead;
      txn_open = 1'b0;
      if (sym_ids.size() == 0) begin
        counters[TxnEmpty] = sat_inc32(counters[TxnEmpty]);
        return;
      end
      closes++;
      ahead = stores_ahead.exists(closes - 1);
      if (ahead) stores_ahead.delete(closes - 1);
      if (timed_drops.exists(closes - 1)) begin
        drop(timed_drops[closes-1]);
        timed_drops.delete(closes - 1);
        open_transaction();
        return;
      end
      content = content_key(runaway);
      key = {19'b0, runaway, signature};

      // hit: equal content under the same signature
      if (index_of_content.exists(content)) begin
        gz_txn_entry entry;
        index = index_of_content[content];
        entry = entries[index];
        counters[TxnKnown] = sat_inc32(counters[TxnKnown]);
        if (entry.count == CountMax - 1) begin
          txn_sat = 1'b1;
          matcher_records.push_back(matcher_record(SrcTxnSat, index, runaway));
        end
        entry.count = sat_add48(entry.count, 1);
        open_transaction();
        return;
      end

      // a content whose late store still waits: its compare runs after that store
      if (late_of_content.exists(content)) begin
        late_of_content[content].count++;
        open_transaction();
        return;
      end

      closed_tokens(stored_tokens);
      chunks = (stored_tokens.size() + 3) / 4;

      // a collision: the late store waits for the engine
      if (dir.lookup(key) >= 0) begin
        gz_txn_entry entry;
        entry = new();
        entry.content = content;
        entry.signature = signature;
        entry.runaway = runaway;
        entry.count = 48'd1;
        entry.chunks = chunks;
        entry.max_depth = max_depth;
        entry.tokens = stored_tokens;
        late_waiting.push_back(entry);
        late_of_content[content] = entry;
        open_transaction();
        return;
      end

      // a miss is decided now, after every late store the engine has reached
      if (!ahead) place_late_stores();
      failed = store(key, content, runaway, signature, stored_tokens, max_depth, 48'd1, index);
      if (failed != 0) begin
        drop(failed);
      end else begin
        counters[TxnNew] = sat_inc32(counters[TxnNew]);
        new_txn = 1'b1;
        new_runaway = runaway;
        new_index = index;
      end
      open_transaction();
    endfunction

    // Takes a directory place and pool chunks; returns zero, or the drop counter on a failure
    function int store(bit [63:0] key, string content, bit runaway, bit [43:0] sig,
                       bit [15:0] stored_tokens[$], int depth_used, bit [47:0] count,
                       output int index);
      gz_txn_entry entry;
      int chunks;
      index  = -1;
      chunks = (stored_tokens.size() + 3) / 4;
      if (!dir.can_insert(key)) begin
        // the insert is tried and fails, so the full status is set as for the other tables
        if (!dir_full) first_dir_fail_used = dir.used;
        dir_full = 1'b1;
        return DropDir;
      end
      if (chunks_used + chunks > PoolChunks) return DropPool;
      index = dir.insert(key);
      entry = new();
      entry.content = content;
      entry.signature = sig;
      entry.runaway = runaway;
      entry.count = count;
      entry.chunks = chunks;
      entry.head = chunks_used;
      entry.max_depth = depth_used;
      entry.tokens = stored_tokens;
      entries[index] = entry;
      index_of_content[content] = index;
      for (int c = 0; c < chunks; c++) chunk_owner[chunks_used+c] = index;
      chunks_used += chunks;
      return 0;
    endfunction

    // The engine has reached every waiting late store. Each takes its place in job order, and
    // the later closes of its content, which compare after it, add to its count. When the
    // store fails, those closes search in vain and fail the same way.
    function void place_late_stores();
      while (late_waiting.size() != 0) begin
        gz_txn_entry late;
        int index;
        int failed;
        late = late_waiting.pop_front();
        late_of_content.delete(late.content);
        failed = store({19'b0, late.runaway, late.signature}, late.content, late.runaway,
                       late.signature, late.tokens, late.max_depth, late.count, index);
        if (failed != 0) begin
          for (int i = 0; i < int'(late.count); i++) drop(failed);
          continue;
        end
        counters[TxnLate] = sat_inc32(counters[TxnLate]);
        for (int i = 1; i < int'(late.count); i++)
          counters[TxnKnown] = sat_inc32(counters[TxnKnown]);
        matcher_records.push_back(matcher_record(SrcLateTxn, index, late.runaway));
      end
    endfunction

    // A test that times a STORE close against the engine declares that it is decided while
    // the late stores before it still wait, so it takes its place ahead of them.
    function void expect_store_ahead(int close_number);
      stores_ahead[close_number] = 1'b1;
    endfunction

    // A test that times its closes against the engine declares the job queue or ring drop
    // of the close numbered close_number, counted as closes counts them.
    function void expect_drop(int close_number, int counter);
      timed_drops[close_number] = counter;
    endfunction

    function void drop(int counter);
      counters[counter] = sat_inc32(counters[counter]);
      drop_seen = 1'b1;
    endfunction
  endclass

  // TRACE POINTERS

  // A burst of the trace writer from its AW handshake until the write pointer passes it
  typedef struct {
    bit [3:0] id;
    bit [31:0] end_offset;
    bit responded;
  } gz_trace_burst_t;

  // A register value that the design may still be acting on in its old value. Within
  // window edges of a change both values are candidates. A second change in the window
  // leaves the value open, unless the changes only move the write pointer forward.
  class gz_settling;
    bit [31:0] value;
    bit [31:0] previous;
    longint changed_edge;
    bit several;

    function new(bit [31:0] start);
      reset(start);
    endfunction

    function void reset(bit [31:0] start);
      value = start;
      previous = start;
      changed_edge = -100;
      several = 1'b0;
    endfunction

    function void set(bit [31:0] next, longint at_edge, int window, bit forward = 1'b0);
      if (next == value) return;
      if (at_edge - changed_edge > longint'(window)) begin
        previous = value;
        several = 1'b0;
      end else if (!forward) begin
        several = 1'b1;
      end
      value = next;
      changed_edge = at_edge;
    endfunction

    function bit settled(longint at_edge, int window);
      return at_edge - changed_edge > longint'(window);
    endfunction
  endclass

  // REFERENCE MODEL

  class gz_model extends gz_model_defs;
    // run control
    int unsigned run_state;
    int unsigned state_before;
    int unsigned drain_target;
    bit tbl_busy;
    bit sweep_busy;
    bit trace_error;
    longint unsigned edge_count;

    // shadow configuration and other writable registers
    bit [31:0] lane_sel_lo;
    bit [31:0] lane_sel_hi;
    bit [63:0] vec_mask;
    bit [63:0] idle_value;
    bit [63:0] idle_care;
    bit [31:0] idle_cfg;
    bit [31:0] comp_cfg;
    bit [31:0] trig_enable;
    bit [31:0] evt_enable;
    bit [31:0] irq_status;
    bit [31:0] irq_enable;
    bit [31:0] error_bits;
    bit [31:0] tbl_ctrl;
    bit [31:0] tbl_index;
    bit [31:0] tbl_status;
    bit [63:0] pre_from;
    bit [63:0] pre_to;
    bit [31:0] pre_flags;
    bit [47:0] pre_count;
    bit [31:0] trace_ctrl;
    bit [47:0] trace_base;
    bit [31:0] trace_size;
    bit [31:0] trace_rdptr;
    bit [31:0] trace_wmark;
    bit [31:0] sweep_ctrl;
    bit last_write_slverr;
    bit write_slverr_known;  // cleared when the model cannot tell and follows the design
    bit seen_write_slverr;  // pslverr_o of the write being applied
    bit reads_tracked;  // apb_read has been called: _HI words come from the holding register
    bit [31:0] holding;
    bit [63:0] timestamp_read;
    bit evt_data_valid;
    bit evt_valid_known;  // cleared by a refused EVT_POP on a FIFO the model cannot see
    bit [127:0] evt_data;  // EVT_DATA0 to EVT_DATA3
    bit evt_data_known;
    int evt_pops_unchecked;  // accepted pops whose record the scoreboard has not compared
    bit evt_empty_seen;  // TRACE_STATUS.idle read with the writer enabled and DISARMED or HALTED
    bit pop_empty_known;  // ERROR.pop_empty is decided although the FIFO level is not
    bit timing_drops_allowed;

    // active configuration
    bit [4:0] act_lane[8];
    bit [63:0] act_mask;
    bit [63:0] act_idle_value;
    bit [63:0] act_idle_care;
    bit act_user_idle_en;
    bit act_learn_en;
    int unsigned act_threshold;
    int unsigned act_max_depth;
    bit [5:0] act_trig_en;
    bit [7:0] act_evt_en;

    // counters and status
    bit [63:0] samples;
    bit [63:0] unarmed;
    bit [63:0] timestamp;
    bit [47:0] trans_ovf;
    bit [31:0] trig_merged;
    bit [31:0] evt_drops;
    bit dict_full;
    bit trans_full;
    bit dir_full;
    bit txn_sat;
    int first_trans_fail_used = -1;
    int first_dict_fail_used = -1;

    // tables
    gz_dleft dict;
    gz_dleft trans;
    gz_txn_model txn;
    bit [47:0] state_count[2048];
    bit [47:0] trans_count[TransEntries];
    bit trans_forbidden[TransEntries];
    bit trans_required[TransEntries];

    // transition recorder
    bit first_pending;
    int prev_id;
    int run_length;
    int run_entry;  // self-loop entry of the current run, -1 when its insert failed

    // trace writer as seen at the AXI ports, by edge_count
    int trace_outstanding;  // bursts with AW taken and no response
    bit trace_aw_waiting;  // awvalid without awready before the last edge
    bit trace_ever_enabled;
    bit trace_idle_noted;  // TRACE_STATUS.idle seen with the writer disabled since then
    bit trace_err;
    bit trace_err_seen;
    bit [1:0] trace_last_resp;
    bit trace_issue_known;
    bit trace_restart_pending;  // enabled with bursts in flight, offset zero once they respond
    bit trace_stream;  // destination taken at the last enable, 1 for the record stream
    bit trace_stream_clean;  // the memory path was seen idle before that stream enable
    bit [31:0] trace_issue_end;  // buffer offset after the last burst issued
    longint trace_aw_edge;
    longint trace_b_edge;
    longint trace_err_edge;
    longint trace_clr_edge;
    longint trace_rdptr_edge;
    longint trace_enable_edge;
    longint trace_start_edge;  // the last start-over of the buffer
    int trace_status_reads;
    int trace_full_compared;

    // watermark interrupt
    gz_trace_burst_t trace_bursts[$];  // AW taken, oldest first
    bit trace_wrptr_known;  // lost at an error response until the buffer starts over
    gz_settling wrptr_hist;  // TRACE_WRPTR once the responses seen have passed it
    gz_settling rdptr_hist;
    gz_settling wmark_hist;
    gz_settling mem_hist;  // 1 while the writer is enabled for memory
    bit wmark_known;  // IRQ_STATUS.trace_wmark is decided
    bit wmark_low_seen;  // unread bytes known below the mark since the last clear
    bit wmark_clear;  // written with one at this edge
    int wmark_reads;
    int wmark_set_reads;
    localparam int WmarkEdges = 4;  // settling window of the pointers, the mark and the enable

    // trigger
    longint unsigned fire_edges[$];
    bit trig_q;

    // events
    bit [127:0] exp_events[$];
    bit [127:0] exp_matcher_events[$];  // late and saturation records, order among samples open
    int evt_level;
    bit evt_level_known;

    // bookkeeping for the invariants
    longint unsigned pairs;  // taken samples that had a predecessor in their arm
    longint unsigned exits[2048];
    longint unsigned ovf_exits[2048];
    longint unsigned trans_sample_inserts;
    longint unsigned trans_preload_inserts;
    longint unsigned new_trans_raised;
    longint unsigned dict_sample_inserts;
    longint unsigned dict_preload_inserts;
    longint unsigned new_state_raised;
    longint unsigned records_made;
    bit count_preloaded;
    bit count_saturated;

    function new();
      dict  = new(HashDict, 64, 6, 16);
      trans = new(HashTrans, 22, 8, 32);
      txn   = new();
      wrptr_hist = new(0);
      rdptr_hist = new(0);
      wmark_hist = new(32'h800);
      mem_hist = new(0);
      reset();
    endfunction

    // RESET AND CLEAR

    function void reset();
      run_state = StDisarmed;
      state_before = StDisarmed;
      drain_target = StDisarmed;
      tbl_busy = 1'b0;
      sweep_busy = 1'b0;
      trace_error = 1'b0;
      edge_count = 0;

      lane_sel_lo = 32'h03020100;
      lane_sel_hi = 32'h07060504;
      vec_mask = '1;
      idle_value = '0;
      idle_care = '0;
      idle_cfg = 32'h00020010;
      comp_cfg = 32'd8;
      trig_enable = 32'h3F;
      evt_enable = 32'hFF;
      irq_status = '0;
      irq_enable = '0;
      error_bits = '0;
      tbl_ctrl = '0;
      tbl_index = '0;
      tbl_status = '0;
      pre_from = '0;
      pre_to = '0;
      pre_flags = '0;
      pre_count = '0;
      trace_ctrl = '0;
      trace_base = '0;
      trace_size = 32'h1000;
      trace_rdptr = '0;
      trace_wmark = 32'h800;
      sweep_ctrl = '0;
      last_write_slverr = 1'b0;
      write_slverr_known = 1'b1;
      reads_tracked = 1'b0;
      holding = '0;
      timestamp_read = '0;
      evt_data_valid = 1'b0;
      evt_valid_known = 1'b1;
      evt_data = '0;
      evt_data_known = 1'b1;
      evt_pops_unchecked = 0;
      evt_empty_seen = 1'b0;
      pop_empty_known = 1'b1;
      timing_drops_allowed = 1'b0;
      copy_shadow();

      trace_outstanding = 0;
      trace_aw_waiting = 1'b0;
      trace_ever_enabled = 1'b0;
      trace_idle_noted = 1'b0;
      trace_err = 1'b0;
      trace_err_seen = 1'b0;
      trace_last_resp = '0;
      trace_issue_known = 1'b1;
      trace_restart_pending = 1'b0;
      trace_stream = 1'b0;
      trace_stream_clean = 1'b0;
      trace_issue_end = '0;
      trace_aw_edge = -100;
      trace_b_edge = -100;
      trace_err_edge = -100;
      trace_clr_edge = -100;
      trace_rdptr_edge = -100;
      trace_enable_edge = -100;
      trace_start_edge = -100;
      trace_bursts.delete();
      trace_wrptr_known = 1'b1;
      wrptr_hist.reset(0);
      rdptr_hist.reset(0);
      wmark_hist.reset(32'h800);
      mem_hist.reset(0);
      wmark_known = 1'b1;
      wmark_low_seen = 1'b1;
      wmark_clear = 1'b0;

      timestamp = '0;
      trig_q = 1'b0;
      fire_edges.delete();
      unarmed = '0;
      clear_tables();
      txn.clear();
      first_trans_fail_used = -1;
      first_dict_fail_used = -1;
      first_pending = 1'b1;
      prev_id = -1;
      run_length = 0;
      run_entry = -1;
    endfunction

    function void clear_tables();
      dict.clear();
      trans.clear();
      foreach (state_count[i]) state_count[i] = '0;
      foreach (trans_count[i]) begin
        trans_count[i] = '0;
        trans_forbidden[i] = 1'b0;
        trans_required[i] = 1'b0;
      end
      samples = '0;
      unarmed = '0;
      trans_ovf = '0;
      trig_merged = '0;
      evt_drops = '0;
      dict_full = 1'b0;
      trans_full = 1'b0;
      dir_full = 1'b0;
      txn_sat = 1'b0;
      exp_events.delete();
      exp_matcher_events.delete();
      evt_level = 0;
      evt_level_known = 1'b1;
      evt_pops_unchecked = 0;
      pairs = 0;
      foreach (exits[i]) begin
        exits[i] = 0;
        ovf_exits[i] = 0;
      end
      trans_sample_inserts = 0;
      trans_preload_inserts = 0;
      new_trans_raised = 0;
      dict_sample_inserts = 0;
      dict_preload_inserts = 0;
      new_state_raised = 0;
      records_made = 0;
      count_preloaded = 1'b0;
      count_saturated = 1'b0;
    endfunction

    function void copy_shadow();
      for (int i = 0; i < 4; i++) begin
        act_lane[i]   = lane_sel_lo[8*i+:5];
        act_lane[i+4] = lane_sel_hi[8*i+:5];
      end
      act_mask = vec_mask;
      act_idle_value = idle_value;
      act_idle_care = idle_care;
      act_user_idle_en = idle_cfg[16];
      act_learn_en = idle_cfg[17];
      act_threshold = 32'(idle_cfg[9:0]);
      act_max_depth = 32'(comp_cfg[3:0]);
      act_trig_en = trig_enable[5:0];
      act_evt_en = evt_enable[7:0];
    endfunction

    // PER-EDGE INPUTS

    function void edge_inputs(bit dbg_valid, bit [255:0] dbg_data, bit halt, bit trig_ack);
      bit fire;
      bit free;
      state_before = run_state;

      // trigger channel
      fire = 1'b0;
      while (fire_edges.size() > 0 && fire_edges[0] <= edge_count) begin
        if (fire_edges[0] == edge_count) fire = 1'b1;
        fire_edges.delete(0);
      end
      free = !trig_q && !trig_ack;
      if (trig_q && trig_ack) trig_q = 1'b0;
      if (fire && free) begin
        trig_q = 1'b1;
      end else if (fire) begin
        trig_merged = sat_inc32(trig_merged);
        irq_status[IrqTrigMerged] = 1'b1;
      end

      if (dbg_valid) begin
        if (state_before == StArmed) take_sample(dbg_data);
        else unarmed++;
      end

      if (halt && state_before == StArmed) begin
        run_state = StDraining;
        drain_target = StHalted;
        end_arm();
      end

      timestamp++;
      edge_count++;
    endfunction

    function bit exp_trig();
      return trig_q;
    endfunction

    function void drain_done();
      if (run_state != StDraining) return;
      run_state = drain_target;
      if (state_before == StDraining) state_before = drain_target;
      if (drain_target == StHalted) irq_status[IrqHalted] = 1'b1;
      else irq_status[IrqDisarmed] = 1'b1;
    endfunction

    // Hooks for state the model cannot time on its own (table request, sweep, trace error)
    function void note_busy(bit table_request, bit sweep_running, bit trace_failed);
      tbl_busy = table_request;
      sweep_busy = sweep_running;
      trace_error = trace_failed;
    endfunction

    // SAMPLE PATH

    function bit [63:0] probe_vector(bit [255:0] dbg_data);
      bit [63:0] raw;
      for (int i = 0; i < 8; i++) raw[8*i+:8] = dbg_data[8*act_lane[i]+:8];
      return raw & act_mask;
    endfunction

    function bit user_idle_match(bit [63:0] vec);
      return act_user_idle_en && (((vec ^ act_idle_value) & act_idle_care) == '0);
    endfunction

    function void take_sample(bit [255:0] dbg_data);
      bit [63:0] vec;
      bit [7:0] sources;
      bit first;
      int id;
      int from_id;
      int dir_index;
      bit runaway;

      vec = probe_vector(dbg_data);
      sources = '0;
      samples++;

      // dictionary
      id = dict.lookup(vec);
      if (id < 0) begin
        id = dict.insert(vec);
        if (id >= 0) begin
          sources[SrcNewState] = 1'b1;
          dict_sample_inserts++;
          new_state_raised++;
        end else begin
          id = OverflowId;
          note_dict_fail();
        end
      end
      if (state_count[id] == CountMax - 1) begin
        sources[SrcStateSat] = 1'b1;
        count_saturated = 1'b1;
      end
      state_count[id] = sat_add48(state_count[id], 1);

      // transition recorder
      first = first_pending;
      from_id = first ? id : prev_id;
      if (first) begin
        first_pending = 1'b0;
        run_length = 1;
      end else begin
        pairs++;
        exits[prev_id]++;
        if (id != prev_id) begin
          run_length = 1;
          void'(count_transition(prev_id, id, sources));
        end else begin
          run_length++;
          if (run_length == 2) begin
            run_entry = count_transition(id, id, sources);
          end else if (run_entry >= 0) begin
            add_trans_count(run_entry, sources);
          end else begin
            trans_ovf = sat_add48(trans_ovf, 1);
            ovf_exits[id]++;
          end
        end
      end
      prev_id   = id;

      // transaction half
      dir_index = 0;
      runaway   = 1'b0;
      txn_sample(id, user_idle_match(vec), sources, dir_index, runaway);

      raise(sources);
      if ((sources[5:0] & act_trig_en) != '0) fire_edges.push_back(edge_count + 64'(TriggerDelay));
      if ((sources & act_evt_en) != '0) begin
        bit [127:0] record;
        record = '0;
        record[127:124] = 4'd1;
        record[123:116] = sources & act_evt_en;
        record[115:105] = 11'(from_id);
        record[104:94] = 11'(id);
        if ((sources[7:5] & act_evt_en[7:5]) != '0) begin
          record[93:82] = 12'(dir_index);
          record[80] = runaway;
        end
        record[81]   = first;
        record[63:0] = timestamp;
        push_record(record);
      end
    endfunction

    // Looks up and inserts a change or run-start key and counts the sample; returns the entry
    function int count_transition(int from_id, int to_id, ref bit [7:0] sources);
      bit [63:0] key;
      int index;
      key   = 64'({11'(from_id), 11'(to_id)});
      index = trans.lookup(key);
      if (index < 0) begin
        index = trans.insert(key);
        if (index < 0) begin
          note_trans_fail();
          trans_ovf = sat_add48(trans_ovf, 1);
          ovf_exits[from_id]++;
          return -1;
        end
        trans_sample_inserts++;
        new_trans_raised++;
        sources[SrcNewTrans] = 1'b1;
      end else if (trans_forbidden[index]) begin
        sources[SrcForbidden] = 1'b1;
      end
      add_trans_count(index, sources);
      return index;
    endfunction

    function void add_trans_count(int index, ref bit [7:0] sources);
      if (trans_count[index] == CountMax - 1) begin
        sources[SrcTransSat] = 1'b1;
        count_saturated = 1'b1;
      end
      trans_count[index] = sat_add48(trans_count[index], 1);
    endfunction

    function void note_dict_fail();
      if (!dict_full) first_dict_fail_used = dict.used;
      dict_full = 1'b1;
      irq_status[IrqDictFull] = 1'b1;
    endfunction

    function void note_trans_fail();
      if (!trans_full) first_trans_fail_used = trans.used;
      trans_full = 1'b1;
      irq_status[IrqTransFull] = 1'b1;
    endfunction

    function void raise(bit [7:0] sources);
      irq_status[7:0] |= sources;
    endfunction

    function void push_record(bit [127:0] record);
      records_made++;
      if (evt_level_known && evt_level >= EventDepth) begin
        evt_drops = sat_inc32(evt_drops);
        irq_status[IrqEvtDrop] = 1'b1;
        return;
      end
      exp_events.push_back(record);
      evt_empty_seen = 1'b0;
      if (trace_ctrl[0]) evt_level_known = 1'b0;
      else evt_level++;
    endfunction

    // Ends the sample sequence of one arm (DISARM or halt while ARMED)
    function void end_arm();
      first_pending = 1'b1;
      txn_end_arm();
    endfunction

    // TRANSACTION HALF

    function void txn_sample(int id, bit user_idle, ref bit [7:0] sources, output int dir_index,
                             output bit runaway);
      txn.sample(id, user_idle);
      dir_index = txn.new_index;
      runaway   = txn.new_runaway;
      if (txn.new_txn) sources[SrcNewTxn] = 1'b1;
      take_matcher_results();
    endfunction

    // Status, interrupt bits and late or saturation records of the matcher
    function void take_matcher_results();
      if (txn.drop_seen) irq_status[IrqTxnDrop] = 1'b1;
      if (txn.dir_full) irq_status[IrqDirFull] = 1'b1;
      txn_sat  = txn.txn_sat;
      dir_full = txn.dir_full;
      while (txn.matcher_records.size() > 0) begin
        bit [127:0] record;
        record = txn.matcher_records.pop_front();
        irq_status[7:0] |= record[123:116];
        record[123:116] &= act_evt_en;
        if (record[123:116] != '0) push_matcher_record(record);
      end
    endfunction

    function void txn_end_arm();
      settle_matcher();
      txn.end_arm();
    endfunction

    // The engine has finished every job it was given, so waiting late stores take their
    // places. Views of the transaction tables call this, and a test calls it only while no
    // close is in flight.
    function void settle_matcher();
      if (txn.late_waiting.size() == 0) return;
      txn.place_late_stores();
      take_matcher_results();
    endfunction

    function void txn_clear();
      txn.clear();
    endfunction

    function void txn_arm();
      txn.arm(act_learn_en, act_threshold, act_max_depth);
    endfunction

    function void push_matcher_record(bit [127:0] record);
      records_made++;
      if (evt_level_known && evt_level >= EventDepth) begin
        evt_drops = sat_inc32(evt_drops);
        irq_status[IrqEvtDrop] = 1'b1;
        return;
      end
      record[63:0] = timestamp;
      exp_matcher_events.push_back(record);
      evt_empty_seen = 1'b0;
      if (trace_ctrl[0]) evt_level_known = 1'b0;
      else evt_level++;
    endfunction

    // TRACE WRITER AT THE PORTS

    // TRACE_BASE and TRACE_SIZE take writes only while the writer is disabled and idle.
    // A burst in flight is seen at the ports. Records held by the writer are not, so after
    // a disable the model follows the design until software has seen TRACE_STATUS.idle.
    function bit trace_buffer_locked();
      if (trace_ctrl[0] || trace_outstanding != 0 || trace_aw_waiting) return 1'b1;
      if (!trace_ever_enabled || trace_idle_noted) return 1'b0;
      write_slverr_known = 1'b0;
      return seen_write_slverr;
    endfunction

    // Software read TRACE_STATUS.idle with the writer disabled; nothing is taken until enable
    function void note_trace_idle();
      if (!trace_ctrl[0]) trace_idle_noted = 1'b1;
    endfunction

    function bit [31:0] burst_end(bit [47:0] aw_addr, bit [7:0] aw_len);
      return 32'((64'(aw_addr) - 64'(trace_base) + 64'(aw_len + 1) * 16) % 64'(trace_size));
    endfunction

    // AXI handshakes at this edge, after edge_inputs. The error follows the rule of
    // TRACE_ERR_CLR, where a response after the write edge wins.
    function void axi_edge(bit aw_valid, bit aw_ready, bit [3:0] aw_id, bit [47:0] aw_addr,
                           bit [7:0] aw_len, bit b_fire, bit [3:0] b_id, bit [1:0] b_resp);
      if (aw_valid && !trace_aw_waiting) begin
        trace_aw_edge = longint'(edge_count);
        trace_issue_end = burst_end(aw_addr, aw_len);
        trace_issue_known = 1'b1;
      end
      if (aw_valid && aw_ready) begin
        gz_trace_burst_t burst;
        burst.id = aw_id;
        burst.end_offset = burst_end(aw_addr, aw_len);
        burst.responded = 1'b0;
        trace_outstanding++;
        trace_bursts.push_back(burst);
      end
      trace_aw_waiting = aw_valid && !aw_ready;
      if (b_fire) begin
        if (trace_outstanding > 0) trace_outstanding--;
        trace_b_edge = longint'(edge_count);
        if (b_resp[1]) begin
          if (trace_clr_edge != longint'(edge_count)) trace_err = 1'b1;
          trace_err_seen = 1'b1;
          trace_last_resp = b_resp;
          trace_err_edge = longint'(edge_count);
          trace_issue_known = 1'b0;
        end
        note_response(b_id, b_resp);
      end
      if (trace_restart_pending && trace_outstanding == 0 && !trace_aw_waiting) begin
        trace_restart_pending = 1'b0;
        trace_issue_known = 1'b1;
        trace_issue_end = '0;
        start_over();
      end
      wmark_edge();
    endfunction

    // TRACE_WRPTR passes a burst once it and every earlier one have responded OKAY. The
    // model stops following the pointer at an error response, whose rewind it does not track.
    function void note_response(bit [3:0] id, bit [1:0] resp);
      int found;
      found = -1;
      foreach (trace_bursts[i])
        if (found < 0 && !trace_bursts[i].responded && trace_bursts[i].id == id) found = i;
      if (found < 0 || resp[1]) trace_wrptr_known = 1'b0;
      if (found >= 0) trace_bursts[found].responded = 1'b1;
      while (trace_bursts.size() != 0 && trace_bursts[0].responded) begin
        if (trace_wrptr_known && !trace_restart_pending)
          wrptr_hist.set(trace_bursts[0].end_offset, longint'(edge_count), WmarkEdges, 1'b1);
        void'(trace_bursts.pop_front());
      end
    endfunction

    // The buffer starts over at offset zero
    function void start_over();
      trace_bursts.delete();
      trace_wrptr_known = 1'b1;
      trace_start_edge = longint'(edge_count);
      wrptr_hist.set(0, longint'(edge_count), WmarkEdges);
    endfunction

    // A TRACE_STATUS read. Idle with the writer enabled means an empty event FIFO, which
    // stays empty while no sample is taken.
    function void note_trace_status(bit [31:0] value);
      if (value[0] && trace_ctrl[0] && run_state inside {StDisarmed, StHalted} &&
          state_before inside {StDisarmed, StHalted})
        evt_empty_seen = 1'b1;
    endfunction

    function bit trace_quiet(longint since, int edges);
      return longint'(edge_count) - since > longint'(edges);
    endfunction

    // TRACE_STATUS as read at this edge: idle, error, last error response and full. The
    // specification does not time a response or a clear to the status, nor the write
    // pointer against AW, so bits are compared only 4 edges clear of those events.
    function bit [31:0] exp_trace_status();
      bit [31:0] value;
      value = '0;
      value[0] = !trace_ever_enabled;
      value[1] = trace_err;
      value[3:2] = trace_last_resp;
      value[4] = ((64'(trace_issue_end) + 16) % 64'(trace_size)) == 64'(trace_rdptr);
      if (trace_ctrl[0] && trace_stream) value[4] = 1'b0;
      return value;
    endfunction

    function bit [31:0] trace_status_mask();
      bit [31:0] mask;
      bit quiet;
      mask = 32'hFFFF_FFE0;
      if (!trace_ever_enabled || trace_outstanding != 0 || trace_aw_waiting) mask[0] = 1'b1;
      quiet = trace_quiet(trace_err_edge, 4) && trace_quiet(trace_clr_edge, 4);
      if (quiet) mask[1] = 1'b1;
      if (quiet && (trace_err || !trace_err_seen)) mask[3:2] = 2'b11;
      if (quiet && !trace_err && trace_ctrl[0] && trace_issue_known && trace_outstanding == 0 &&
          !trace_aw_waiting && trace_quiet(trace_aw_edge, 4) && trace_quiet(trace_b_edge, 4) &&
          trace_quiet(trace_rdptr_edge, 4) && trace_quiet(trace_enable_edge, 4))
        mask[4] = 1'b1;

      // the stream destination reads full as 0, known once the memory path is done
      if (trace_ctrl[0] && trace_stream)
        mask[4] = trace_stream_clean && trace_outstanding == 0 && !trace_aw_waiting &&
            trace_quiet(trace_enable_edge, 4);
      return mask;
    endfunction

    // WATERMARK INTERRUPT

    // Whether the unread bytes reach TRACE_WMARK with the writer enabled for memory: 0 or 1
    // when every value that the pointers, the mark and the enable held in the last
    // WmarkEdges edges agree, else -1. A mark of zero is left open, because the unread
    // bytes are at it from the enable on and never cross it. A memory enable is not judged
    // until the start-over, which counts as below the mark, and the edges just after the
    // start-over keep that as a candidate.
    function int wmark_condition();
      longint at_edge;
      bit [31:0] mems[$];
      bit [31:0] wrptrs[$];
      bit [31:0] rdptrs[$];
      bit [31:0] marks[$];
      int low;
      int high;
      at_edge = longint'(edge_count);
      if (!candidates(mem_hist, at_edge, mems)) return -1;
      low  = 0;
      high = 0;
      foreach (mems[m]) begin
        if (mems[m] == 0) begin
          low++;
          continue;
        end
        if (trace_restart_pending) begin
          low++;
          continue;
        end
        if (!trace_quiet(trace_start_edge, WmarkEdges)) low++;
        if (!trace_wrptr_known) return -1;
        if (!candidates(wrptr_hist, at_edge, wrptrs) || !candidates(rdptr_hist, at_edge, rdptrs) ||
            !candidates(wmark_hist, at_edge, marks))
          return -1;
        foreach (wrptrs[w])
        foreach (rdptrs[r])
        foreach (marks[k]) begin
          longint unsigned unread;
          if (marks[k] == 0) return -1;
          unread = (64'(wrptrs[w]) + 64'(trace_size) - 64'(rdptrs[r])) % 64'(trace_size);
          if (unread >= 64'(marks[k])) high++;
          else low++;
        end
      end
      if (high == 0) return 0;
      if (low == 0) return 1;
      return -1;
    endfunction

    function bit candidates(gz_settling history, longint at_edge, ref bit [31:0] values[$]);
      values.delete();
      values.push_back(history.value);
      if (history.settled(at_edge, WmarkEdges)) return 1'b1;
      values.push_back(history.previous);
      return !history.several;
    endfunction

    // IRQ_STATUS.trace_wmark after this edge. Set once the condition is seen true after it
    // was seen false since the last clear. A clear while the condition holds or is open
    // leaves the bit open, because the specification does not say whether the bit is set
    // again by the level or only by the next crossing.
    function void wmark_edge();
      int condition;
      condition = wmark_condition();
      if (wmark_clear) begin
        wmark_clear = 1'b0;
        wmark_known = condition == 0;
        wmark_low_seen = 1'b0;
      end
      if (condition == 0) wmark_low_seen = 1'b1;
      if (condition == 1 && wmark_low_seen) begin
        irq_status[IrqTraceWmark] = 1'b1;
        wmark_known = 1'b1;
      end else if (condition != 0 && !irq_status[IrqTraceWmark]) begin
        wmark_known = 1'b0;
      end
    endfunction

    // APB WRITES

    function bit listed(bit [11:0] addr);
      bit [11:0] a;
      a = {addr[11:2], 2'b00};
      return (a <= RegError) || (a >= RegLaneSelLo && a <= RegEvtEnable) ||
          (a >= RegTblCtrl && a <= RegTblStatus) || (a >= RegTblData0 && a <= RegPreCountHi) ||
          (a >= RegEvtData0 && a <= RegEvtStatus) || (a >= RegSamplesLo && a <= RegEvtDrops) ||
          (a >= RegTxnUsed && a <= RegPoolFree) || (a >= RegIdleId0 && a <= RegIdleId7) ||
          (a >= RegTraceCtrl && a <= RegSweepStatus);
    endfunction

    function bit writable(bit [11:0] addr);
      bit [11:0] a;
      a = {addr[11:2], 2'b00};
      case (a)
        RegCmd, RegIrqStatus, RegIrqEnable, RegError, RegTblCtrl, RegTblIndex, RegPreFlags,
        RegPreCountLo, RegPreCountHi, RegTraceCtrl, RegTraceBaseLo, RegTraceBaseHi,
        RegTraceSize, RegTraceRdptr, RegTraceWmark, RegSweepCtrl:
        return 1'b1;
        default:
        return (a >= RegLaneSelLo && a <= RegEvtEnable) || (a >= RegPreFromLo && a <= RegPreToHi);
      endcase
    endfunction

    // Expected pslverr_o of a read
    function bit exp_read_slverr(bit [11:0] addr);
      return !listed(addr);
    endfunction

    // Expected pslverr_o of a write, judged before apb_write applies it
    function bit exp_write_slverr(bit [11:0] addr, bit [31:0] data, bit [3:0] strb);
      bit [11:0] a;
      bit [31:0] merged;
      a = {addr[11:2], 2'b00};
      if (!listed(a) || !writable(a)) return 1'b1;
      merged = merge(register_value(a), data, strb);
      case (a)
        RegIdleCfg: return merged[9:0] < 2;
        RegCompCfg: return merged[3:0] < 2 || merged[3:0] > 8;
        RegTraceSize: return merged[3:0] != 0 || merged < 256 || trace_buffer_locked();
        RegTraceBaseLo, RegTraceBaseHi: return trace_buffer_locked();
        RegSweepCtrl: return merged[1:0] == 2'(TableChunk);  // chunks go with the directory
        default: return 1'b0;
      endcase
    endfunction

    function bit [31:0] merge(bit [31:0] old, bit [31:0] data, bit [3:0] strb);
      bit [31:0] result;
      result = old;
      for (int i = 0; i < 4; i++) if (strb[i]) result[8*i+:8] = data[8*i+:8];
      return result;
    endfunction

    function void apb_write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb);
      bit [11:0] a;
      bit [31:0] merged;
      bit [31:0] set_bits;
      a = {addr[11:2], 2'b00};
      write_slverr_known = 1'b1;
      last_write_slverr = exp_write_slverr(a, data, strb);
      if (last_write_slverr) return;
      merged   = merge(register_value(a), data, strb);
      set_bits = merge('0, data, strb);
      case (a)
        RegCmd: command(set_bits);
        RegIrqStatus: begin
          irq_status &= ~set_bits;
          if (set_bits[IrqTraceWmark]) wmark_clear = 1'b1;
        end
        RegIrqEnable: irq_enable = merged & 32'h001F_FFFF;
        RegError: begin
          error_bits &= ~set_bits;
          if (set_bits[1]) pop_empty_known = 1'b1;
        end
        RegLaneSelLo: lane_sel_lo = merged & 32'h1F1F1F1F;
        RegLaneSelHi: lane_sel_hi = merged & 32'h1F1F1F1F;
        RegVecMaskLo: vec_mask[31:0] = merged;
        RegVecMaskHi: vec_mask[63:32] = merged;
        RegIdleValueLo: idle_value[31:0] = merged;
        RegIdleValueHi: idle_value[63:32] = merged;
        RegIdleCareLo: idle_care[31:0] = merged;
        RegIdleCareHi: idle_care[63:32] = merged;
        RegIdleCfg: idle_cfg = merged & 32'h0003_03FF;
        RegCompCfg: comp_cfg = merged & 32'hF;
        RegTrigEnable: trig_enable = merged & 32'h3F;
        RegEvtEnable: evt_enable = merged & 32'hFF;
        RegTblCtrl: tbl_ctrl = merged & 32'h3;
        RegTblIndex: tbl_index = merged & 32'h1FFF;
        RegPreFromLo: pre_from[31:0] = merged;
        RegPreFromHi: pre_from[63:32] = merged;
        RegPreToLo: pre_to[31:0] = merged;
        RegPreToHi: pre_to[63:32] = merged;
        RegPreFlags: pre_flags = merged & 32'h3;
        RegPreCountLo: pre_count[31:0] = merged;
        RegPreCountHi: pre_count[47:32] = merged[15:0];
        RegTraceCtrl: begin
          // the destination is taken at the enable only; a later dest write just reads back
          if (merged[0] && !trace_ctrl[0]) begin
            trace_enable_edge = longint'(edge_count);
            trace_stream = merged[1];
            trace_stream_clean = merged[1] && (!trace_ever_enabled || trace_idle_noted) &&
                trace_outstanding == 0 && !trace_aw_waiting;
          end

          // a memory enable starts the buffer over once every burst in flight has responded
          if (merged[0] && !trace_ctrl[0] && !merged[1]) begin
            trace_restart_pending = trace_outstanding != 0 || trace_aw_waiting;
            trace_issue_known = !trace_restart_pending;
            trace_issue_end = '0;
            wrptr_hist.reset(0);
            if (!trace_restart_pending) start_over();
          end
          if (merged[0]) begin
            trace_ever_enabled = 1'b1;
            trace_idle_noted   = 1'b0;
          end
          trace_ctrl = merged & 32'h3;
          mem_hist.set(32'(trace_ctrl[0] && !trace_stream), longint'(edge_count), WmarkEdges);
        end
        RegTraceBaseLo: trace_base[31:0] = merged & 32'hFFFF_FFF0;
        RegTraceBaseHi: trace_base[47:32] = merged[15:0];
        RegTraceSize: trace_size = merged;
        RegTraceRdptr: begin
          trace_rdptr = merged;
          trace_rdptr_edge = longint'(edge_count);
          rdptr_hist.set(merged, longint'(edge_count), WmarkEdges);
        end
        RegTraceWmark: begin
          trace_wmark = merged;
          wmark_hist.set(merged, longint'(edge_count), WmarkEdges);
        end
        RegSweepCtrl: sweep_ctrl = merged & 32'h3;
        default: ;
      endcase
    endfunction

    // COMMANDS

    function void command(bit [31:0] bits);
      int cmd;
      bit allowed;
      if (bits == '0) return;
      if (popcount32(bits) != 1) begin
        refuse();
        return;
      end
      cmd = -1;
      for (int i = 0; i < 32; i++) if (bits[i]) cmd = i;
      case (cmd)
        CmdArm: allowed = (state_before == StDisarmed || state_before == StHalted) && !tbl_busy;
        CmdDisarm: allowed = (state_before == StArmed || state_before == StHalted);
        CmdClear, CmdPreload:
        allowed = (state_before == StDisarmed || state_before == StHalted) && !tbl_busy &&
            !sweep_busy;
        CmdTblRead: allowed = !tbl_busy;
        CmdEvtPop: allowed = !trace_ctrl[0] && !fifo_known_empty();
        CmdSweepStart: allowed = state_before != StDraining && !sweep_busy && trace_ctrl[0];
        CmdSweepCancel: allowed = sweep_busy;
        CmdTraceErrClr: allowed = trace_error || trace_err;
        default: allowed = 1'b0;
      endcase
      if (!allowed) begin
        if (cmd == CmdEvtPop) refuse_pop();
        refuse();
        return;
      end
      case (cmd)
        CmdArm: begin
          copy_shadow();
          run_state = StArmed;
          first_pending = 1'b1;
          txn_arm();
        end
        CmdDisarm: begin
          if (state_before == StArmed) begin
            // halt_i at the same edge already ended the arm; the DISARM wins the target
            if (run_state != StDraining) end_arm();
            run_state = StDraining;
            drain_target = StDisarmed;
          end else begin
            run_state = StDisarmed;
          end
        end
        CmdClear: begin
          clear_tables();
          txn_clear();
          first_trans_fail_used = -1;
          first_dict_fail_used  = -1;
        end
        CmdPreload: preload();
        CmdTblRead: begin
          bit ok;
          case (tbl_ctrl[1:0])
            2'd0: ok = (tbl_index < DictEntries) || (tbl_index == OverflowId);
            2'd1: ok = tbl_index < TransEntries;
            2'd2: ok = tbl_index < DirEntries;
            default: ok = tbl_index < PoolChunks;
          endcase
          finish_table_request(ok ? 0 : 1);
        end
        CmdEvtPop: begin
          if (evt_level_known) evt_level--;
          else if (!error_bits[1]) pop_empty_known = 1'b0;
          evt_data_valid = 1'b1;
          evt_valid_known = 1'b1;
          evt_data_known = evt_level_known && exp_matcher_events.size() == 0 &&
              txn.late_waiting.size() == 0 && evt_pops_unchecked < exp_events.size();
          if (evt_data_known) evt_data = exp_events[evt_pops_unchecked];
          evt_pops_unchecked++;
        end
        CmdTraceErrClr: begin
          trace_error = 1'b0;
          trace_err = 1'b0;
          trace_clr_edge = longint'(edge_count);
        end
        default: ;
      endcase
    endfunction

    function void refuse();
      error_bits[0] = 1'b1;
      irq_status[IrqCmdErr] = 1'b1;
    endfunction

    function bit fifo_known_empty();
      return (evt_level_known && evt_level == 0) || evt_empty_seen;
    endfunction

    // A refused EVT_POP on an empty FIFO clears EVT_STATUS.valid and sets ERROR.pop_empty,
    // with the writer enabled or not. EVT_DATA keeps its record.
    function void refuse_pop();
      if (fifo_known_empty()) begin
        error_bits[1] = 1'b1;
        evt_data_valid = 1'b0;
        evt_valid_known = 1'b1;
      end else begin
        // the writer is enabled and may have emptied the FIFO
        evt_valid_known = 1'b0;
        if (!error_bits[1]) pop_empty_known = 1'b0;
      end
    endfunction

    function void finish_table_request(int code);
      tbl_status = '0;
      tbl_status[1] = 1'b1;
      tbl_status[2] = code != 0;
      tbl_status[5:4] = 2'(code);
      irq_status[IrqTblDone] = 1'b1;
    endfunction

    // Preload stops at the first vector that cannot be inserted
    function void preload();
      int from_id;
      int to_id;
      int index;
      // both vectors are tried, even when the first cannot be placed
      from_id = preload_vector(pre_from);
      to_id = preload_vector(pre_to);
      if (from_id < 0 || to_id < 0) begin
        finish_table_request(2);
        return;
      end
      index = trans.lookup(64'({11'(from_id), 11'(to_id)}));
      if (index < 0) begin
        index = trans.insert(64'({11'(from_id), 11'(to_id)}));
        if (index < 0) begin
          note_trans_fail();
          finish_table_request(3);
          return;
        end
        trans_preload_inserts++;
      end
      trans_forbidden[index] = pre_flags[0];
      trans_required[index] = pre_flags[1];
      trans_count[index] = pre_count;
      if (pre_count != '0) count_preloaded = 1'b1;
      finish_table_request(0);
    endfunction

    function int preload_vector(bit [63:0] vec);
      int id;
      id = dict.lookup(vec);
      if (id >= 0) return id;
      id = dict.insert(vec);
      if (id < 0) begin
        note_dict_fail();
        return -1;
      end
      dict_preload_inserts++;
      return id;
    endfunction

    // TABLE VIEWS

    function int state_index(bit [63:0] vec);
      return dict.lookup(vec);
    endfunction

    function bit get_state(int index, output bit [63:0] vec, output bit [47:0] count);
      vec   = '0;
      count = '0;
      if (index == OverflowId) begin
        count = state_count[OverflowId];
        return 1'b1;
      end
      if (index < 0 || index >= DictEntries || !dict.valid[index]) return 1'b0;
      vec   = dict.keys[index];
      count = state_count[index];
      return 1'b1;
    endfunction

    function bit get_trans(int index, output bit [10:0] from_id, output bit [10:0] to_id,
                           output bit forbidden, output bit required, output bit [47:0] count);
      from_id = '0;
      to_id = '0;
      forbidden = 1'b0;
      required = 1'b0;
      count = '0;
      if (index < 0 || index >= TransEntries || !trans.valid[index]) return 1'b0;
      {from_id, to_id} = trans.keys[index][21:0];
      forbidden = trans_forbidden[index];
      required = trans_required[index];
      count = trans_count[index];
      return 1'b1;
    endfunction

    function int trans_index(bit [10:0] from_id, bit [10:0] to_id);
      return trans.lookup(64'({from_id, to_id}));
    endfunction

    // Directory entry at index, null when the entry is not valid
    function bit get_dir(int index, output gz_txn_entry entry);
      settle_matcher();
      entry = null;
      if (!txn.entries.exists(index)) return 1'b0;
      entry = txn.entries[index];
      return 1'b1;
    endfunction

    // Chunk at index: four tokens and the next chunk; returns 0 for a chunk not allocated
    function bit get_chunk(int index, output bit [15:0] tokens[4], output int next,
                           output int owner);
      gz_txn_entry entry;
      int first;
      settle_matcher();
      foreach (tokens[i]) tokens[i] = '0;
      next  = 0;
      owner = -1;
      if (!txn.chunk_owner.exists(index)) return 1'b0;
      owner = txn.chunk_owner[index];
      entry = txn.entries[owner];
      first = (index - entry.head) * 4;
      for (int i = 0; i < 4; i++)
      if (first + i < entry.tokens.size()) tokens[i] = entry.tokens[first+i];
      next = (index == entry.head + entry.chunks - 1) ? index : index + 1;
      return 1'b1;
    endfunction

    // Every insert and clear of the dictionary and transition table, for dv/model/dleft_check.py
    function void write_insert_log(string path);
      int fd;
      fd = $fopen(path, "w");
      if (fd == 0) begin
        $error("cannot write %s", path);
        return;
      end
      foreach (dict.insert_log[i]) $fdisplay(fd, "%s", dict.insert_log[i]);
      foreach (trans.insert_log[i]) $fdisplay(fd, "%s", trans.insert_log[i]);
      foreach (txn.dir.insert_log[i]) $fdisplay(fd, "%s", txn.dir.insert_log[i]);
      $fclose(fd);
    endfunction

    // Every stored transaction with its symbols, for dv/model/txn_check.py
    function void write_txn_log(string path);
      int fd;
      fd = $fopen(path, "w");
      if (fd == 0) begin
        $error("cannot write %s", path);
        return;
      end
      foreach (txn.entries[index]) begin
        gz_txn_entry entry;
        string tokens;
        entry  = txn.entries[index];
        tokens = "";
        foreach (entry.tokens[i]) tokens = {tokens, $sformatf(" %04h", entry.tokens[i])};
        $fdisplay(fd, "entry %0d depth %0d signature %011h symbols %s tokens%s", index,
                  entry.max_depth, entry.signature, entry.content, tokens);
      end
      $fclose(fd);
    endfunction

    // SWEEP RECORDS

    // Expected sweep of the state (0), transition (1) or directory (2) table, exact after
    // DISARMED
    function void exp_sweep(int table_id, ref bit [127:0] records[$]);
      bit [127:0] record;
      bit [63:0] vec;
      bit [47:0] count;
      bit [10:0] from_id;
      bit [10:0] to_id;
      bit forbidden;
      bit required;
      records.delete();
      if (table_id == 0) begin
        for (int i = 0; i < 2048; i++) begin
          if (!get_state(i, vec, count)) continue;
          record = '0;
          record[127:124] = 4'd2;
          record[123:113] = 11'(i);
          record[112:65] = count;
          record[63:0] = vec;
          records.push_back(record);
        end
      end else if (table_id == 1) begin
        for (int i = 0; i < TransEntries; i++) begin
          if (!get_trans(i, from_id, to_id, forbidden, required, count)) continue;
          record = '0;
          record[127:124] = 4'd3;
          record[123:111] = 13'(i);
          record[110:100] = from_id;
          record[99:89] = to_id;
          record[88] = forbidden;
          record[87] = required;
          record[47:0] = count;
          records.push_back(record);
        end
      end else if (table_id == 2) begin
        for (int i = 0; i < DirEntries; i++) begin
          gz_txn_entry entry;
          bit [15:0] tokens[4];
          int next;
          int owner;
          if (!get_dir(i, entry)) continue;
          record = '0;
          record[127:124] = 4'd4;
          record[123:112] = 12'(i);
          record[111:68] = entry.signature;
          record[67:57] = 11'(entry.head);
          record[56:49] = 8'(entry.tokens.size() - 1);
          record[48] = entry.runaway;
          record[47:0] = entry.count;
          records.push_back(record);
          for (int c = entry.head; c < entry.head + entry.chunks; c++) begin
            void'(get_chunk(c, tokens, next, owner));
            record = '0;
            record[127:124] = 4'd5;
            record[123:112] = 12'(i);
            record[111:101] = 11'(c);
            record[100:90] = 11'(next);
            record[63:0] = {tokens[3], tokens[2], tokens[1], tokens[0]};
            records.push_back(record);
          end
        end
      end
    endfunction

    // REGISTER VIEW

    function bit [31:0] status_word();
      bit [31:0] value;
      value = '0;
      value[1:0] = 2'(run_state);
      value[2] = dict_full;
      value[3] = trans_full;
      value[4] = dir_full;
      value[5] = tbl_busy;
      value[6] = sweep_busy;
      value[9] = txn_sat;
      if (evt_level_known) value[22:16] = 7'(evt_level);
      return value;
    endfunction

    function bit is_hi_word(bit [11:0] a);
      case (a)
        RegSamplesHi, RegUnarmedHi, RegTimestampHi, RegStateOvfHi, RegTransOvfHi:
        return 1'b1;
        default: return 1'b0;
      endcase
    endfunction

    // At the edge that completes an APB read (after edge_inputs for that edge). A _LO read
    // latches its _HI word, which _HI reads then return; TIMESTAMP is the value of the access
    // cycle, one less than after the edge.
    function void apb_read(bit [11:0] addr);
      bit [11:0] a;
      a = {addr[11:2], 2'b00};
      if (!reads_tracked) begin
        reads_tracked = 1'b1;
        holding = '0;
      end
      if (a == RegTimestampLo) begin
        timestamp_read = timestamp - 1;
        holding = timestamp_read[63:32];
      end else if (is_hi_word(a + 4)) begin
        holding = register_value(a + 4);
      end
    endfunction

    function bit [31:0] exp_reg(bit [11:0] addr);
      bit [11:0] a;
      a = {addr[11:2], 2'b00};
      settle_matcher();
      if (reads_tracked && is_hi_word(a)) return holding;
      return register_value(a);
    endfunction

    function bit [31:0] register_value(bit [11:0] addr);
      bit [11:0] a;
      a = {addr[11:2], 2'b00};
      if (a >= RegTxnNew && a <= RegTxnLate) return txn.counters[(int'(a)-int'(RegTxnNew))/4];
      if (a >= RegIdleId0 && a <= RegIdleId7) return idle_id_word((int'(a) - int'(RegIdleId0)) / 4);
      case (a)
        RegId: return 32'h475A4C41;
        RegVersion: return 32'h00010000;
        RegStatus: return status_word();
        RegIrqStatus: return irq_status;
        RegIrqEnable: return irq_enable;
        RegError: return error_bits;
        RegLaneSelLo: return lane_sel_lo;
        RegLaneSelHi: return lane_sel_hi;
        RegVecMaskLo: return vec_mask[31:0];
        RegVecMaskHi: return vec_mask[63:32];
        RegIdleValueLo: return idle_value[31:0];
        RegIdleValueHi: return idle_value[63:32];
        RegIdleCareLo: return idle_care[31:0];
        RegIdleCareHi: return idle_care[63:32];
        RegIdleCfg: return idle_cfg;
        RegCompCfg: return comp_cfg;
        RegTrigEnable: return trig_enable;
        RegEvtEnable: return evt_enable;
        RegTblCtrl: return tbl_ctrl;
        RegTblIndex: return tbl_index;
        RegTblStatus: return tbl_status;
        RegPreFromLo: return pre_from[31:0];
        RegPreFromHi: return pre_from[63:32];
        RegPreToLo: return pre_to[31:0];
        RegPreToHi: return pre_to[63:32];
        RegPreFlags: return pre_flags;
        RegPreCountLo: return pre_count[31:0];
        RegPreCountHi: return 32'(pre_count[47:32]);
        RegEvtStatus: return {17'b0, evt_level_known ? 7'(evt_level) : 7'b0, 7'b0, evt_data_valid};
        RegEvtData0, RegEvtData0 + 12'h4, RegEvtData0 + 12'h8, RegEvtData0 + 12'hC:
        return evt_data[32*((int'(a)-int'(RegEvtData0))/4)+:32];
        RegSamplesLo: return samples[31:0];
        RegSamplesHi: return samples[63:32];
        RegUnarmedLo: return unarmed[31:0];
        RegUnarmedHi: return unarmed[63:32];
        RegTimestampLo: return timestamp_read[31:0];
        RegTimestampHi: return timestamp_read[63:32];
        RegStatesUsed: return dict.used;
        RegTransUsed: return trans.used;
        RegStateOvfLo: return state_count[OverflowId][31:0];
        RegStateOvfHi: return 32'(state_count[OverflowId][47:32]);
        RegTransOvfLo: return trans_ovf[31:0];
        RegTransOvfHi: return 32'(trans_ovf[47:32]);
        RegTrigMerged: return trig_merged;
        RegEvtDrops: return evt_drops;
        RegTxnUsed: return txn_used();
        RegPoolFree: return pool_free();
        RegTraceCtrl: return trace_ctrl;
        RegTraceBaseLo: return trace_base[31:0];
        RegTraceBaseHi: return 32'(trace_base[47:32]);
        RegTraceSize: return trace_size;
        RegTraceRdptr: return trace_rdptr;
        RegTraceWmark: return trace_wmark;
        RegSweepCtrl: return sweep_ctrl;
        default: return '0;
      endcase
    endfunction

    // Bits of exp_reg that the model knows. Counters, status and table status are exact once
    // the block is DISARMED or HALTED and no table request is running; the event FIFO level
    // only while the trace writer has never been enabled since CLEAR.
    function bit [31:0] exp_reg_mask(bit [11:0] addr);
      bit [11:0] a;
      a = {addr[11:2], 2'b00};
      if (a >= RegTxnNew && a <= RegTxnLate) return txn_known_mask((int'(a) - int'(RegTxnNew)) / 4);
      if (a >= RegIdleId0 && a <= RegIdleId7) return '1;
      case (a)
        RegId, RegVersion, RegIrqEnable, RegLaneSelLo, RegLaneSelHi, RegVecMaskLo,
        RegVecMaskHi, RegIdleValueLo, RegIdleValueHi, RegIdleCareLo, RegIdleCareHi, RegIdleCfg,
        RegCompCfg, RegTrigEnable, RegEvtEnable, RegTblCtrl, RegTblIndex, RegPreFromLo,
        RegPreFromHi, RegPreToLo, RegPreToHi, RegPreFlags, RegPreCountLo, RegPreCountHi,
        RegSamplesLo, RegSamplesHi, RegUnarmedLo, RegUnarmedHi, RegStatesUsed, RegTransUsed,
        RegStateOvfLo, RegStateOvfHi, RegTransOvfLo, RegTransOvfHi, RegTrigMerged,
        RegTraceCtrl, RegTraceBaseLo, RegTraceBaseHi, RegTraceSize, RegTraceWmark,
        RegSweepCtrl:
        return '1;
        RegCmd: return '1;
        RegEvtDrops: return evt_level_known ? '1 : '0;
        RegStatus:
        return (evt_level_known ? 32'h007F_0000 : '0) | 32'h0000_000F |
            (txn_half_modelled() ? 32'h0000_0210 : '0);
        RegEvtStatus:
        return (evt_level_known ? 32'h0000_7F00 : '0) | (evt_valid_known ? 32'h1 : '0);
        RegEvtData0, RegEvtData0 + 12'h4, RegEvtData0 + 12'h8, RegEvtData0 + 12'hC:
        return evt_data_known ? '1 : '0;
        RegTimestampLo, RegTimestampHi: return reads_tracked ? '1 : '0;
        RegTblStatus: return 32'h37;
        RegError: return (evt_level_known || pop_empty_known) ? 32'h3 : 32'h1;
        // trace_wmark is compared by the monitor, on every read
        RegIrqStatus: return 32'h0001_7B1F | (txn_half_modelled() ? 32'h0000_04E0 : '0);
        RegTxnUsed, RegPoolFree: return txn_half_modelled() ? '1 : '0;
        default: return '0;
      endcase
    endfunction

    // TRANSACTION HALF VIEWS

    function bit txn_half_modelled();
      return !timing_drops_allowed;
    endfunction

    // Job queue and ring drops depend on how far the matcher engine has come, which the model
    // does not follow. It expects none unless the test allows them, and then compares neither
    // these counters nor the transaction results that a drop would change.
    function void allow_timing_drops();
      timing_drops_allowed = 1'b1;
    endfunction

    // The block decides job queue and ring drops by how far the engine has come, so a test
    // that provokes them passes the DROP_JOBQ and DROP_RING values read after the drain. Every
    // new drop must be a close of the known entry at index, which the model had counted.
    function void settle_timing_drops(int index, bit [31:0] jobq, bit [31:0] ring);
      longint unsigned added;
      added = 64'(jobq - txn.counters[DropJobq]) + 64'(ring - txn.counters[DropRing]);
      txn.counters[DropJobq] = jobq;
      txn.counters[DropRing] = ring;
      if (added == 0) return;
      irq_status[IrqTxnDrop] = 1'b1;
      txn.drop_seen = 1'b1;
      txn.counters[TxnKnown] -= 32'(added);
      if (txn.entries.exists(index)) txn.entries[index].count -= 48'(added);
    endfunction

    function bit [31:0] txn_known_mask(int counter);
      if (!timing_drops_allowed) return '1;
      case (counter)
        TxnEmpty, TxnAbandon, TxnRunaway: return '1;
        default: return '0;
      endcase
    endfunction

    function bit [31:0] idle_id_word(int slot);
      if (slot >= txn.learned.size()) return '0;
      return {1'b1, 20'b0, 11'(txn.learned[slot])};
    endfunction

    function int txn_used();
      settle_matcher();
      return txn.dir.used;
    endfunction

    function int pool_free();
      settle_matcher();
      return PoolChunks - txn.chunks_used;
    endfunction
  endclass

  // SCOREBOARD

  class gz_scoreboard extends gz_model_defs;
    int errors;
    int events_checked;
    int entries_checked;
    int regs_checked;
    int invariant_runs;
    int max_printed = 50;
    gz_model model;

    function new(gz_model reference_model);
      model = reference_model;
    endfunction

    function void fail(string text);
      errors++;
      if (errors <= max_printed) $display("SCOREBOARD ERROR %0d: %s", errors, text);
      if (errors == max_printed) $display("SCOREBOARD: further errors counted, not printed");
    endfunction

    function string record_text(bit [127:0] r);
      return $sformatf(
          "type %0d src 0x%02h from %0d to %0d dir %0d first %0d runaway %0d ts %0d",
          r[127:124],
          r[123:116],
          r[115:105],
          r[104:94],
          r[93:82],
          r[81],
          r[80],
          r[63:0]
      );
    endfunction

    function void fail_record(string what, bit [127:0] expected, bit [127:0] seen);
      string expected_text;
      string seen_text;
      expected_text = record_text(expected);
      seen_text = record_text(seen);
      fail($sformatf(
           "event %0d: expected %s%s, seen %s", events_checked, what, expected_text, seen_text));
    endfunction

    function void check_event(bit [127:0] dut_record);
      bit [127:0] expected;
      bit matcher_record;
      string seen_text;
      events_checked++;
      if (model.evt_pops_unchecked > 0) model.evt_pops_unchecked--;
      seen_text = record_text(dut_record);
      matcher_record = (dut_record[121:116] == '0) && (dut_record[123:122] != '0);
      if (matcher_record) begin
        model.settle_matcher();
        if (model.exp_matcher_events.size() == 0) begin
          fail($sformatf("event %0d: unexpected matcher record %s", events_checked, seen_text));
          return;
        end
        expected = model.exp_matcher_events.pop_front();
        if (expected[127:64] != dut_record[127:64])
          fail_record("matcher record ", expected, dut_record);
        return;
      end
      if (model.exp_events.size() == 0) begin
        fail($sformatf("event %0d: no record expected, seen %s", events_checked, seen_text));
        return;
      end
      expected = model.exp_events.pop_front();
      if (expected[123:121] != '0 && !model.txn_half_modelled()) begin
        expected[93:82] = dut_record[93:82];
        expected[80] = dut_record[80];
      end
      if (expected != dut_record) fail_record("", expected, dut_record);
    endfunction

    // Expected records the design has not delivered yet
    function void check_events_drained();
      model.settle_matcher();
      if (model.exp_events.size() != 0) begin
        string oldest;
        oldest = record_text(model.exp_events[0]);
        fail($sformatf(
             "%0d expected event records never seen, oldest %s", model.exp_events.size(), oldest));
      end
      if (model.exp_matcher_events.size() != 0) begin
        fail($sformatf("%0d expected matcher records never seen", model.exp_matcher_events.size()));
      end
    endfunction

    function void compare_words(string what, int index, bit [31:0] expected[8], bit [31:0] seen[8]);
      for (int i = 0; i < 8; i++) begin
        if (expected[i] != seen[i]) begin
          fail($sformatf(
               "%s entry %0d: TBL_DATA%0d expected 0x%08h, seen 0x%08h",
               what,
               index,
               i,
               expected[i],
               seen[i]
               ));
        end
      end
    endfunction

    function void check_state_entry(int index, bit [31:0] tbl_data[8]);
      bit [31:0] expected[8];
      bit [63:0] vec;
      bit [47:0] count;
      bit valid;
      entries_checked++;
      valid = model.get_state(index, vec, count);
      foreach (expected[i]) expected[i] = '0;
      expected[0] = vec[31:0];
      expected[1] = vec[63:32];
      expected[2] = count[31:0];
      expected[3] = 32'(count[47:32]);
      expected[4] = 32'(valid);
      compare_words("state", index, expected, tbl_data);
    endfunction

    function void check_trans_entry(int index, bit [31:0] tbl_data[8]);
      bit [31:0] expected[8];
      bit [10:0] from_id;
      bit [10:0] to_id;
      bit forbidden;
      bit required;
      bit [47:0] count;
      bit valid;
      entries_checked++;
      valid = model.get_trans(index, from_id, to_id, forbidden, required, count);
      foreach (expected[i]) expected[i] = '0;
      expected[0] = {5'b0, to_id, 5'b0, from_id};
      expected[1] = {valid, 29'b0, required, forbidden};
      expected[2] = count[31:0];
      expected[3] = 32'(count[47:32]);
      compare_words("transition", index, expected, tbl_data);
    endfunction

    function void check_reg(bit [11:0] addr, bit [31:0] dut_value);
      bit [31:0] mask;
      bit [31:0] expected;
      mask = model.exp_reg_mask(addr);
      if (mask == '0) return;
      regs_checked++;
      expected = model.exp_reg(addr);
      if (((expected ^ dut_value) & mask) != '0) begin
        fail($sformatf(
             "register 0x%03h: expected 0x%08h, seen 0x%08h (compared bits 0x%08h)",
             addr,
             expected,
             dut_value,
             mask
             ));
      end
    endfunction

    function void check_invariants();
      longint unsigned count_sum;
      longint unsigned leaving[2048];
      bit [10:0] from_id;
      bit [10:0] to_id;
      bit forbidden;
      bit required;
      bit [47:0] count;
      int used;
      int indexed;
      invariant_runs++;

      count_sum = 0;
      used = 0;
      foreach (leaving[i]) leaving[i] = 0;
      for (int i = 0; i < TransEntries; i++) begin
        if (model.get_trans(i, from_id, to_id, forbidden, required, count)) begin
          used++;
          count_sum += 64'(count);
          leaving[from_id] += 64'(count);
          indexed = model.trans_index(from_id, to_id);
          if (indexed != i) begin
            fail($sformatf(
                 "transition entry %0d: key {%0d, %0d} indexed at %0d", i, from_id, to_id, indexed
                 ));
          end
        end
      end
      if (used != model.trans.used) begin
        fail($sformatf("TRANS_USED: %0d valid entries, counter %0d", used, model.trans.used));
      end
      if (64'(used) != model.trans_sample_inserts + model.trans_preload_inserts) begin
        fail($sformatf(
             "transition entries: %0d valid, %0d sample and %0d preload inserts",
             used,
             model.trans_sample_inserts,
             model.trans_preload_inserts
             ));
      end
      if (64'(model.dict.used) != model.dict_sample_inserts + model.dict_preload_inserts) begin
        fail($sformatf(
             "dictionary entries: %0d valid, %0d sample and %0d preload inserts",
             model.dict.used,
             model.dict_sample_inserts,
             model.dict_preload_inserts
             ));
      end
      if (model.new_trans_raised != model.trans_sample_inserts) begin
        fail($sformatf(
             "new-transition sources: %0d raised, %0d sample inserts",
             model.new_trans_raised,
             model.trans_sample_inserts
             ));
      end
      if (model.new_state_raised != model.dict_sample_inserts) begin
        fail($sformatf(
             "new-state sources: %0d raised, %0d sample inserts",
             model.new_state_raised,
             model.dict_sample_inserts
             ));
      end
      check_txn_invariants();
      if (model.count_saturated || model.count_preloaded) return;

      if (count_sum + 64'(model.trans_ovf) != model.pairs) begin
        fail($sformatf(
             "transition counts %0d + TRANS_OVF %0d != samples minus arms %0d",
             count_sum,
             model.trans_ovf,
             model.pairs
             ));
      end
      for (int id = 0; id < 2048; id++) begin
        if (leaving[id] + model.ovf_exits[id] != model.exits[id]) begin
          fail($sformatf(
               "state %0d: outgoing counts %0d + overflowed %0d != exits %0d",
               id,
               leaving[id],
               model.ovf_exits[id],
               model.exits[id]
               ));
        end
      end
    endfunction

    // Every stored transaction has a count, and every close that matched added to one
    function void check_txn_invariants();
      longint unsigned count_sum;
      longint unsigned closes;
      int chunk_sum;
      gz_txn_model txn;
      model.settle_matcher();
      txn = model.txn;
      count_sum = 0;
      chunk_sum = 0;
      foreach (txn.entries[index]) begin
        gz_txn_entry entry;
        entry = txn.entries[index];
        if (entry.count == '0) fail($sformatf("transaction %0d stored with count zero", index));
        if (txn.index_of_content[entry.content] != index) begin
          fail($sformatf("transaction %0d stored twice", index));
        end
        count_sum += 64'(entry.count);
        chunk_sum += entry.chunks;
      end
      if (txn.entries.num() != txn.dir.used ||
          64'(txn.entries.num()) != 64'(txn.counters[TxnNew]) + 64'(txn.counters[TxnLate])) begin
        fail($sformatf(
             "transactions: %0d stored, %0d directory entries, TXN_NEW %0d, TXN_LATE %0d",
             txn.entries.num(),
             txn.dir.used,
             txn.counters[TxnNew],
             txn.counters[TxnLate]
             ));
      end
      closes = 64'(txn.counters[TxnNew]) + 64'(txn.counters[TxnLate]) + 64'(txn.counters[TxnKnown]);
      if (!txn.txn_sat && count_sum != closes) begin
        fail($sformatf(
             "transaction counts %0d != TXN_NEW + TXN_LATE + TXN_KNOWN %0d", count_sum, closes));
      end
      if (chunk_sum != txn.chunks_used) begin
        fail($sformatf("pool: %0d chunks held by entries, %0d used", chunk_sum, txn.chunks_used));
      end
    endfunction

    // TBL_DATA0 to 7 after a directory read
    function void check_dir_entry(int index, bit [31:0] tbl_data[8]);
      bit [31:0] expected[8];
      bit [31:0] seen[8];
      gz_txn_entry entry;
      entries_checked++;
      seen = tbl_data;
      foreach (expected[i]) expected[i] = '0;
      if (model.get_dir(index, entry)) begin
        expected[0] = entry.signature[31:0];
        expected[1] = 32'(entry.signature[43:32]);
        expected[2] = {1'b1, entry.runaway, 6'b0, 8'(entry.tokens.size() - 1), 16'b0};
        expected[2][10:0] = 11'(entry.head);
        expected[3] = entry.count[31:0];
        expected[4] = 32'(entry.count[47:32]);
      end
      compare_words("directory", index, expected, seen);
    endfunction

    // TBL_DATA0 to 7 after a chunk read; chunks never allocated since CLEAR are not compared
    function void check_chunk_entry(int index, bit [31:0] tbl_data[8]);
      bit [31:0] expected[8];
      bit [31:0] seen[8];
      bit [15:0] tokens[4];
      int next;
      int owner;
      if (!model.get_chunk(index, tokens, next, owner)) return;
      entries_checked++;
      seen = tbl_data;
      foreach (expected[i]) expected[i] = '0;
      expected[0] = {tokens[1], tokens[0]};
      expected[1] = {tokens[3], tokens[2]};
      expected[2] = 32'(next);
      compare_words("chunk", index, expected, seen);
    endfunction

    // Tokens read along the chunk chain of directory entry index, in chain order
    function void check_dir_tokens(int index, bit [15:0] tokens[$]);
      gz_txn_entry entry;
      entries_checked++;
      if (!model.get_dir(index, entry)) begin
        fail($sformatf("directory entry %0d: chain read but no entry expected", index));
        return;
      end
      if (tokens.size() < entry.tokens.size()) begin
        fail($sformatf(
             "directory entry %0d: %0d tokens expected, %0d seen",
             index,
             entry.tokens.size(),
             tokens.size()
             ));
        return;
      end
      foreach (entry.tokens[i]) begin
        if (tokens[i] != entry.tokens[i]) begin
          fail($sformatf(
               "directory entry %0d: token %0d expected 0x%04h, seen 0x%04h",
               index,
               i,
               entry.tokens[i],
               tokens[i]
               ));
          return;
        end
      end
    endfunction

    function void report();
      $display("SCOREBOARD: %0d events, %0d table entries, %0d registers, %0d invariant runs",
               events_checked, entries_checked, regs_checked, invariant_runs);
      $display("SCOREBOARD: %0d errors, %0d expected records pending", errors,
               model.exp_events.size());
    endfunction
  endclass

  /* verilator lint_on DECLFILENAME */
  /* verilator lint_on UNUSEDPARAM */
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
