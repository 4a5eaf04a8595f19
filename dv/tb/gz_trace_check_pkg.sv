// Checks the trace buffer contents against the reference model.
package gz_trace_check_pkg;
  import gz_model_pkg::*;
  import gz_axi_pkg::*;

  localparam int RecordBytes = 16;
  localparam int TypeEvent = 1;
  localparam int TypeState = 2;
  localparam int TypeTrans = 3;
  localparam int StateIndexes = 1040;
  localparam int TransIndexes = 4128;
  localparam int OverflowIndex = 2047;

  typedef struct {
    longint at_edge;
    int seq;
    bit [127:0] record;
  } gz_landing_t;

  class gz_trace_checker extends gz_axi_observer;
    gz_model model;
    gz_axi_subordinate axi;
    bit [47:0] base;
    bit [31:0] size;
    bit active;
    int unread_seq[int];  // slots landed and not yet read by software, with their writer
    longint rdptr_edge[$];
    bit [31:0] rdptr_value[$];
    gz_landing_t landings[$];
    int errors;
    int printed;

    function new(gz_model model, gz_axi_subordinate axi);
      this.model = model;
      this.axi   = axi;
    endfunction

    function void report(string msg);
      errors++;
      if (printed < 50) $display("[%0t] TRACE ERROR: %s", $time, msg);
      printed++;
    endfunction

    // The writer has been enabled on this buffer: it starts over at offset zero.
    function void start_buffer(bit [47:0] base, bit [31:0] size, longint at_edge);
      this.base = base;
      this.size = size;
      active = 1'b1;
      unread_seq.delete();
      rdptr_edge.delete();
      rdptr_value.delete();
      note_rdptr(at_edge, 0);
    endfunction

    function void stop();
      active = 1'b0;
      unread_seq.delete();
    endfunction

    function void note_rdptr(longint at_edge, bit [31:0] value);
      rdptr_edge.push_back(at_edge);
      rdptr_value.push_back(value);
    endfunction

    function bit [31:0] rdptr_at(longint at_edge);
      bit [31:0] value;
      value = 0;
      foreach (rdptr_edge[i]) if (rdptr_edge[i] < at_edge) value = rdptr_value[i];
      return value;
    endfunction

    virtual function void beat_landed(bit [47:0] addr, bit [127:0] data, int seq);
      int offset;
      bit [31:0] rdptr;
      gz_landing_t landing;
      landing.at_edge = axi.edge_index;
      landing.seq = seq;
      landing.record = data;
      landings.push_back(landing);
      if (!active) return;
      if (addr < base || 64'(addr) >= 64'(base) + 64'(size)) begin
        report($sformatf("beat at 0x%012h outside the buffer", addr));
        return;
      end
      offset = int'(addr - base);

      // never into a slot software has not read, nor the slot just before the read pointer
      if (unread_seq.exists(offset) && !axi.is_failed(unread_seq[offset]))
        report($sformatf(
               "burst %0d overwrites offset 0x%0h, written by burst %0d and not yet read",
               seq,
               offset,
               unread_seq[offset]
               ));
      rdptr = rdptr_at(axi.bursts[seq].aw_edge);
      if (offset == int'((rdptr + size - RecordBytes) % size))
        report(
            $sformatf(
            "burst %0d writes offset 0x%0h, the slot before read pointer 0x%0h", seq, offset, rdptr
            ));
      unread_seq[offset] = seq;
    endfunction

    // Software reads the slot at offset.
    function bit [127:0] take(int offset);
      if (!unread_seq.exists(offset))
        report($sformatf("offset 0x%0h below TRACE_WRPTR holds no landed beat", offset));
      else if (axi.is_failed(unread_seq[offset]))
        report($sformatf(
               "offset 0x%0h below TRACE_WRPTR holds a beat of failed burst %0d",
               offset,
               unread_seq[offset]
               ));
      unread_seq.delete(offset);
      return axi.read_beat(base + 48'(offset));
    endfunction

    // EVENT STREAM
    // Matches records against the model's expected event records, oldest first, and
    // consumes them. Records the design dropped or lost are skipped over, and the count
    // of skipped records is returned. A record with no match is an error.
    function int match_events(bit [127:0] records[$], bit allow_skip, string what);
      int skipped;
      skipped = 0;
      foreach (records[i]) begin
        int found;
        found = -1;
        for (int j = 0; j < model.exp_events.size(); j++) begin
          if (model.exp_events[j] == records[i]) begin
            found = j;
            break;
          end
          if (!allow_skip) break;
        end
        if (found < 0) begin
          report($sformatf(
                 "%s record %0d: %s not expected; next expected %s",
                 what,
                 i,
                 record_text(
                     records[i]
                 ),
                 model.exp_events.size() != 0 ? record_text(
                     model.exp_events[0]
                 ) : "none"
                 ));
          if (!allow_skip && model.exp_events.size() != 0) void'(model.exp_events.pop_front());
          continue;
        end
        for (int j = 0; j < found; j++) void'(model.exp_events.pop_front());
        void'(model.exp_events.pop_front());
        skipped += found;
      end
      return skipped;
    endfunction

    // Expected records still waiting are dropped or lost ones at the end of the stream.
    function int pending_events();
      return model.exp_events.size();
    endfunction

    function void flush_events();
      model.exp_events.delete();
    endfunction

    static function string record_text(bit [127:0] r);
      case (int'(r[127:124]))
        TypeEvent:
        return $sformatf(
            "event src 0x%02h from %0d to %0d first %0d ts %0d",
            r[123:116],
            r[115:105],
            r[104:94],
            r[81],
            r[63:0]
        );
        TypeState:
        return $sformatf("state %0d count %0d vector 0x%016h", r[123:113], r[112:65], r[63:0]);
        TypeTrans:
        return $sformatf(
            "transition %0d from %0d to %0d forbidden %0d required %0d count %0d",
            r[123:111],
            r[110:100],
            r[99:89],
            r[88],
            r[87],
            r[47:0]
        );
        default: return $sformatf("type %0d record 0x%032h", r[127:124], r);
      endcase
    endfunction

    // SWEEP RECORDS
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
        for (int i = 0; i < StateIndexes; i++) begin
          if (model.get_state(i, vec, count)) records.push_back(state_record(i, vec, count));
        end
        void'(model.get_state(OverflowIndex, vec, count));
        records.push_back(state_record(OverflowIndex, vec, count));
      end else begin
        for (int i = 0; i < TransIndexes; i++) begin
          if (!model.get_trans(i, from_id, to_id, forbidden, required, count)) continue;
          record = '0;
          record[127:124] = 4'(TypeTrans);
          record[123:111] = 13'(i);
          record[110:100] = from_id;
          record[99:89] = to_id;
          record[88] = forbidden;
          record[87] = required;
          record[47:0] = count;
          records.push_back(record);
        end
      end
    endfunction

    static function bit [127:0] state_record(int index, bit [63:0] vec, bit [47:0] count);
      bit [127:0] record;
      record = '0;
      record[127:124] = 4'(TypeState);
      record[123:113] = 11'(index);
      record[112:65] = count;
      record[63:0] = vec;
      return record;
    endfunction

    // Exact comparison after DISARMED; with prefix set a shorter stream is accepted.
    function void compare_sweep(int table_id, bit [127:0] seen[$], bit prefix, string what);
      bit [127:0] expected[$];
      exp_sweep(table_id, expected);
      if (!prefix && seen.size() != expected.size())
        report($sformatf("%s: %0d sweep records, expected %0d", what, seen.size(), expected.size()
               ));
      if (seen.size() > expected.size())
        report(
            $sformatf(
            "%s: %0d sweep records, more than the %0d expected", what, seen.size(), expected.size()
            ));
      foreach (seen[i]) begin
        if (i >= expected.size()) break;
        if (seen[i] != expected[i]) begin
          report($sformatf(
                 "%s record %0d: seen %s, expected %s",
                 what,
                 i,
                 record_text(
                     seen[i]
                 ),
                 record_text(
                     expected[i]
                 )
                 ));
          if (errors > 40) break;
        end
      end
    endfunction

    // A sweep taken while ARMED: entries in index order, each one valid now with the
    // same key, and a count no larger than the final one.
    function void check_live_sweep(int table_id, bit [127:0] seen[$], string what);
      int last;
      last = -1;
      foreach (seen[i]) begin
        bit [127:0] r;
        int index;
        bit [63:0] vec;
        bit [47:0] count;
        bit [10:0] from_id;
        bit [10:0] to_id;
        bit forbidden;
        bit required;
        r = seen[i];
        index = table_id == 0 ? int'(r[123:113]) : int'(r[123:111]);
        if (index <= last)
          report($sformatf("%s record %0d: index %0d after %0d", what, i, index, last));
        last = index;
        if (table_id == 0) begin
          if (!model.get_state(
                  index, vec, count
              ) || r[63:0] != vec || r[112:65] > count || r[64] != 1'b0)
            report($sformatf(
                   "%s record %0d: %s, model has vector 0x%016h count %0d",
                   what,
                   i,
                   record_text(
                       r
                   ),
                   vec,
                   count
                   ));
        end else begin
          if (!model.get_trans(
                  index, from_id, to_id, forbidden, required, count
              ) || r[110:100] != from_id || r[99:89] != to_id || r[47:0] > count ||
                  r[88] != forbidden || r[87] != required || r[86:48] != '0)
            report($sformatf(
                   "%s record %0d: %s, model has from %0d to %0d count %0d",
                   what,
                   i,
                   record_text(
                       r
                   ),
                   from_id,
                   to_id,
                   count
                   ));
        end
      end
      if (table_id == 0 && (seen.size() == 0 || seen[seen.size()-1][123:113] != 11'(OverflowIndex)))
        report($sformatf("%s: the state sweep does not end with index 2047", what));
    endfunction
  endclass

endpackage
