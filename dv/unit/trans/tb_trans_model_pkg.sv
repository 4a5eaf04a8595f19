// Behavioural transition table model for the transition recorder testbench.
package tb_trans_model_pkg;
  import gz_pkg::*;

  typedef struct {
    longint            cycle;
    logic [CountW-1:0] value;
  } hist_t;

  class trans_model;
    // Placement state
    bit way_valid[TransEntries];
    bit stash_valid[TransStash];
    int index_of[logic [TransKeyW-1:0]];
    logic [TransKeyW-1:0] key_at[int];
    logic [CountW-1:0] count[int];
    logic [1:0] flags[int];  // {forbidden, required}
    longint born[int];
    hist_t hist[int][$];

    // Counters
    logic [CountW-1:0] ovf;
    bit full;
    int used;
    int stash_used;

    // Run state
    bit run_on;
    int run_index;
    bit run_failed;

    longint now;

    function new();
      clear();
    endfunction

    function void clear();
      foreach (way_valid[i]) way_valid[i] = 0;
      foreach (stash_valid[i]) stash_valid[i] = 0;
      index_of.delete();
      key_at.delete();
      count.delete();
      flags.delete();
      born.delete();
      hist.delete();
      ovf = '0;
      full = 0;
      used = 0;
      stash_used = 0;
      run_on = 0;
      run_failed = 0;
    endfunction

    function void note(int index);
      hist_t h;
      h.cycle = now;
      h.value = count[index];
      hist[index].push_back(h);
    endfunction

    // Where a new key would go by the d-left rule: way index, stash index or -1
    function int where(logic [TransKeyW-1:0] key);
      int best_bank;
      int best_fill;
      int index;
      best_bank = -1;
      best_fill = NumWays + 1;
      for (int b = 0; b < NumBanks; b++) begin
        int set;
        int fill;
        set  = int'(gz_hash_pkg::trans_set(b, key));
        fill = 0;
        for (int w = 0; w < NumWays; w++) fill += way_valid[b*1024+set*4+w];
        if (fill < best_fill) begin
          best_fill = fill;
          best_bank = b;
        end
      end
      index = -1;
      if (best_fill < NumWays) begin
        int set;
        set = int'(gz_hash_pkg::trans_set(best_bank, key));
        for (int w = NumWays - 1; w >= 0; w--) begin
          if (!way_valid[best_bank*1024+set*4+w]) index = best_bank * 1024 + set * 4 + w;
        end
      end else begin
        for (int k = TransStash - 1; k >= 0; k--) begin
          if (!stash_valid[k]) index = TransEntries + k;
        end
      end
      return index;
    endfunction

    // Lookup, or insert by the d-left rule; returns -1 on a failed insert
    function int place(logic [TransKeyW-1:0] key, logic [1:0] new_flags, output bit inserted);
      int index;
      inserted = 0;
      if (index_of.exists(key)) return index_of[key];
      index = where(key);
      if (index >= TransEntries) begin
        stash_valid[index-TransEntries] = 1;
        stash_used++;
      end else if (index >= 0) begin
        way_valid[index] = 1;
      end
      if (index < 0) begin
        full = 1;
        return -1;
      end
      inserted = 1;
      used++;
      index_of[key] = index;
      key_at[index] = key;
      count[index]  = '0;
      flags[index]  = new_flags;
      born[index]   = now;
      return index;
    endfunction

    function int set_fill(int bank, logic [TransKeyW-1:0] key);
      int set;
      int fill;
      set  = int'(gz_hash_pkg::trans_set(bank, key));
      fill = 0;
      for (int w = 0; w < NumWays; w++) fill += way_valid[bank*1024+set*4+w];
      return fill;
    endfunction

    // Whether a new key would have to go to the stash
    function bit sets_full(logic [TransKeyW-1:0] key);
      for (int b = 0; b < NumBanks; b++) begin
        int set;
        set = int'(gz_hash_pkg::trans_set(b, key));
        for (int w = 0; w < NumWays; w++) if (!way_valid[b*1024+set*4+w]) return 0;
      end
      return 1;
    endfunction

    function bit bump(int index);
      if (count[index] == CountMax) return 0;
      count[index] = count[index] + 1;
      note(index);
      return count[index] == CountMax;
    endfunction

    function void ovf_inc();
      if (ovf != CountMax) ovf = ovf + 1;
    endfunction

    function void end_run();
      run_on = 0;
      run_failed = 0;
    endfunction

    function trans_src_t sample (run_cls_e cls, logic [IdW-1:0] prev_id, logic [IdW-1:0] id);
      trans_src_t src;
      int index;
      bit inserted;
      src = '0;
      src.valid = 1;
      src.first = (cls == RUN_FIRST);
      src.from_id = (cls == RUN_FIRST) ? id : prev_id;
      src.to_id = id;
      case (cls)
        RUN_FIRST: end_run();
        RUN_CHANGE: begin
          end_run();
          index = place({prev_id, id}, 2'b00, inserted);
          if (index < 0) begin
            ovf_inc();
          end else begin
            src.new_trans = inserted;
            src.forbidden = !inserted && flags[index][1];
            src.trans_sat = bump(index);
          end
        end
        RUN_START: begin
          index = place({id, id}, 2'b00, inserted);
          if (index < 0) begin
            run_failed = 1;
            ovf_inc();
          end else begin
            run_on = 1;
            run_index = index;
            src.new_trans = inserted;
            src.forbidden = !inserted && flags[index][1];
            src.trans_sat = bump(index);
          end
        end
        default: begin
          if (run_on) src.trans_sat = bump(run_index);
          else if (run_failed) ovf_inc();
        end
      endcase
      return src;
    endfunction

    function pre_status_e preload(logic [IdW-1:0] from_id, logic [IdW-1:0] to_id, bit dict_fail,
                                  logic [1:0] new_flags, logic [CountW-1:0] new_count);
      int index;
      bit inserted;
      if (dict_fail) return PRE_DICT_FULL;
      index = place({from_id, to_id}, new_flags, inserted);
      if (index < 0) return PRE_TRANS_FULL;
      flags[index] = new_flags;
      count[index] = new_count;
      note(index);
      return PRE_OK;
    endfunction

    // Whether a live read value matches the entry at some cycle in [from, to]
    function bit value_seen(int index, logic [CountW-1:0] value, longint from, longint to);
      logic [CountW-1:0] earlier;
      bit have_earlier;
      hist_t changes[$];
      have_earlier = 0;
      if (!hist.exists(index)) return 0;
      changes = hist[index];
      foreach (changes[i]) begin
        if (changes[i].cycle < from) begin
          earlier = changes[i].value;
          have_earlier = 1;
        end else if (changes[i].cycle <= to && changes[i].value == value) begin
          return 1;
        end
      end
      return have_earlier && (earlier == value);
    endfunction
  endclass

endpackage
