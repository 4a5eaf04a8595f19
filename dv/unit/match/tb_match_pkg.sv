// Stimulus, reference model and scoreboard classes for the matcher testbench.
package tb_match_pkg;

  import gz_pkg::*;

  // TRANSACTION
  class txn_c;
    logic [TokW-1:0] tokens[$];
    bit runaway;

    function string key();
      string text;
      text = runaway ? "R" : "C";
      foreach (tokens[i]) text = {text, $sformatf(":%04h", tokens[i])};
      return text;
    endfunction

    // FNV-1a over the tokens, folded to the signature width; the testbench's
    // own hash, so equal content always gives an equal signature
    function logic [SigW-1:0] signature(int unsigned sig_bits);
      logic [63:0] hash;
      logic [SigW-1:0] mask;
      hash = 64'hCBF2_9CE4_8422_2325;
      foreach (tokens[i]) begin
        hash = (hash ^ 64'(tokens[i])) * 64'h0000_0100_0000_01B3;
      end
      hash = (hash ^ 64'(tokens.size())) * 64'h0000_0100_0000_01B3;
      hash = hash ^ (hash >> 29);
      mask = (sig_bits >= SigW) ? '1 : ((SigW'(1) << sig_bits) - SigW'(1));
      return hash[SigW-1:0] & mask;
    endfunction

    static function txn_c random_txn(int unsigned length, bit runaway = 0);
      txn_c t = new();
      for (int i = 0; i < int'(length); i++) begin
        t.tokens.push_back(TokW'($urandom()));
      end
      t.runaway = runaway;
      return t;
    endfunction
  endclass

  // SCHEDULE
  typedef struct {
    logic [TokW-1:0] tok;
    bit first;
  } tok_slot_t;

  typedef struct {
    txn_c txn;
    logic [SigW-1:0] signature;
  } close_slot_t;

  class schedule_c;
    tok_slot_t   toks[int];
    close_slot_t closes[int];
    bit          evt_hold[int];  // evt_ready low in these cycles
    bit          abandons[int];
    int          tok_cursor;  // first free token cycle
    int          last_close;
    int          last_cycle;
    int unsigned sig_bits;

    function new(int unsigned sig_bits);
      this.sig_bits = sig_bits;
      tok_cursor = 0;
      last_close = -10;
      last_cycle = 0;
    endfunction

    // tokens on consecutive cycles after gap idle cycles; the close record
    // comes between lag cycles before and one cycle after the last token
    function int add(txn_c t, int gap, int lag = 0);
      int start;
      int close_at;
      close_slot_t c;
      start = tok_cursor + gap;
      foreach (t.tokens[i]) begin
        toks[start+i] = '{tok: t.tokens[i], first: (i == 0)};
      end
      tok_cursor = start + t.tokens.size();
      close_at   = start + t.tokens.size() - 1;
      if (lag > 0) close_at -= $urandom_range(lag, 0);
      if (close_at < last_close + 2) close_at = last_close + 2;
      c.txn = t;
      c.signature = t.signature(sig_bits);
      closes[close_at] = c;
      last_close = close_at;
      if (close_at > last_cycle) last_cycle = close_at;
      if (tok_cursor > last_cycle) last_cycle = tok_cursor;
      return close_at;
    endfunction

    // as add, with the close exactly trail cycles before the last token, or
    // two cycles after the previous close if that is later
    function int add_trailing(txn_c t, int gap, int trail);
      int start;
      int close_at;
      close_slot_t c;
      start = tok_cursor + gap;
      foreach (t.tokens[i]) begin
        toks[start+i] = '{tok: t.tokens[i], first: (i == 0)};
      end
      tok_cursor = start + t.tokens.size();
      close_at   = start + t.tokens.size() - 1 - trail;
      if (close_at < last_close + 2) close_at = last_close + 2;
      c.txn = t;
      c.signature = t.signature(sig_bits);
      closes[close_at] = c;
      last_close = close_at;
      if (close_at > last_cycle) last_cycle = close_at;
      if (tok_cursor > last_cycle) last_cycle = tok_cursor;
      return close_at;
    endfunction

    // tokens with no close record, then the abandon pulse
    function void add_abandoned(txn_c t, int gap);
      int start;
      start = tok_cursor + gap;
      foreach (t.tokens[i]) begin
        toks[start+i] = '{tok: t.tokens[i], first: (i == 0)};
      end
      tok_cursor = start + t.tokens.size();
      abandons[tok_cursor+2] = 1;
      tok_cursor += 8;
      if (tok_cursor > last_cycle) last_cycle = tok_cursor;
    endfunction

    function void hold_evt(int from, int to);
      for (int c = from; c <= to; c++) evt_hold[c] = 1;
      if (to > last_cycle) last_cycle = to;
    endfunction

    function void skip(int cycles);
      tok_cursor += cycles;
    endfunction
  endclass

  // REFERENCE MODEL
  // Closes that were not dropped at the decision are replayed in close order,
  // which is the order in which the matcher executes them. A close whose
  // content is not stored yet and that was not stored as new at close takes
  // the next late outcome, a late store or a failed late insert.
  typedef struct {
    txn_c txn;
    bit   is_new;
    int   dir_index;
  } item_t;

  typedef struct {
    bit ok;
    int dir_index;
    bit runaway;
  } late_t;

  class model_c;
    item_t items[$];
    late_t lates[$];
    int count[string];
    int index_of[string];
    txn_c content[int];
    int errors;
    int known;
    int stored_new;
    int stored_late;
    int late_fails;
    int chunks_used;

    function new();
      errors = 0;
    endfunction

    function void error(string text);
      $error("model: %s", text);
      errors++;
    endfunction

    function void resolve();
      foreach (items[i]) begin
        string k;
        k = items[i].txn.key();
        if (items[i].is_new) begin
          if (count.exists(k)) begin
            error($sformatf(
                  "new entry %0d duplicates content of entry %0d", items[i].dir_index, index_of[k]
                  ));
          end else if (content.exists(items[i].dir_index)) begin
            error($sformatf("new entry %0d reuses an index", items[i].dir_index));
          end else begin
            add(items[i].txn, items[i].dir_index);
            stored_new++;
          end
        end else if (count.exists(k)) begin
          count[k]++;
          known++;
        end else if (lates.size() == 0) begin
          error($sformatf("close %0d of unstored content got no late outcome", i));
        end else begin
          late_t late;
          late = lates.pop_front();
          if (!late.ok) begin
            late_fails++;
          end else if (content.exists(late.dir_index)) begin
            error($sformatf("late entry %0d reuses an index", late.dir_index));
          end else if (late.runaway != items[i].txn.runaway) begin
            error($sformatf("late entry %0d runaway flag differs", late.dir_index));
          end else begin
            add(items[i].txn, late.dir_index);
            stored_late++;
          end
        end
      end
      if (lates.size() != 0) error($sformatf("%0d late outcomes left over", lates.size()));
    endfunction

    function void add(txn_c t, int dir_index);
      string k;
      k = t.key();
      count[k] = 1;
      index_of[k] = dir_index;
      content[dir_index] = t;
      chunks_used += (t.tokens.size() + 3) / 4;
    endfunction
  endclass

endpackage
