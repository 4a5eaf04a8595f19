// Checks the trace buffer contents against the reference model.
package gz_trace_check_pkg;
  import gz_model_pkg::*;
  import gz_axi_pkg::*;
  import gz_env_pkg::*;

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

    // A sweep taken while ARMED, against the model at its start and at its end: every entry
    // valid at the start appears, every record is an entry at the end with its key, in index
    // order, and each count lies between the two. at_start must be taken once the samples it
    // holds have passed the pipeline.
    function void check_live_sweep_bounded(int table_id, bit [127:0] seen[$],
                                           bit [127:0] at_start[$], bit [127:0] at_end[$],
                                           string what);
      int lower_index[int];
      int upper_index[int];
      int seen_index[int];
      int last;
      foreach (at_start[i]) lower_index[sweep_index(table_id, at_start[i])] = i;
      foreach (at_end[i]) upper_index[sweep_index(table_id, at_end[i])] = i;
      last = -1;
      foreach (seen[i]) begin
        bit [127:0] r;
        bit [127:0] high;
        bit [127:0] low;
        int index;
        r = seen[i];
        index = sweep_index(table_id, r);
        seen_index[index] = i;
        if (index <= last) report($sformatf("%s record %0d: index %0d after %0d", what, i, index, last));
        last = index;
        if (!upper_index.exists(index)) begin
          report($sformatf("%s record %0d: %s, no such entry", what, i, record_text(r)));
          continue;
        end
        high = at_end[upper_index[index]];
        low  = lower_index.exists(index) ? at_start[lower_index[index]] : '0;
        if (sweep_key(table_id, r) != sweep_key(table_id, high) ||
            sweep_count(table_id, r) > sweep_count(table_id, high) ||
            sweep_count(table_id, r) < sweep_count(table_id, low))
          report($sformatf(
                 "%s record %0d: %s, model has %s at the start and %s at the end",
                 what,
                 i,
                 record_text(
                     r
                 ),
                 lower_index.exists(
                     index
                 ) ? record_text(
                     low
                 ) : "no entry",
                 record_text(
                     high
                 )
                 ));
      end
      foreach (lower_index[index])
        if (!seen_index.exists(index))
          report($sformatf("%s: entry %0d, valid before the sweep, has no record", what, index));
    endfunction

    static function int sweep_index(int table_id, bit [127:0] r);
      return table_id == 0 ? int'(r[123:113]) : int'(r[123:111]);
    endfunction

    static function bit [127:0] sweep_key(int table_id, bit [127:0] r);
      bit [127:0] key;
      key = r;
      if (table_id == 0) key[112:65] = '0;
      else key[47:0] = '0;
      return key;
    endfunction

    static function bit [47:0] sweep_count(int table_id, bit [127:0] r);
      return table_id == 0 ? r[112:65] : r[47:0];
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

  // RECORD STREAM CHECKER
  // Compares the records of one stream segment, from an enable for the stream to the end of
  // its records, with the model: event records in order with drops, matcher records in order,
  // and sweep records returned to the test. The take edge of each record is bounded from the
  // beats by the rules of the stream side (at most three held, a take presented two edges
  // later at the earliest, one take an edge) and, for an event record, by the edge that wrote
  // it into the event FIFO. The alternation of the writer is checked where those bounds
  // decide it.
  localparam int StreamHeld = 3;
  localparam int EventFifoDepth = 64;
  localparam int TriggerEdges = 16;
  // A sweep record of the next valid index is taken as ready this many edges after the one
  // before it was taken. The read itself is bounded by 8 cycles.
  localparam int SweepReadyEdges = 64;

  typedef enum int {
    KindNone,
    KindEvent,
    KindSweep
  } gz_take_kind_e;

  class gz_stream_checker;
    virtual gz_bus_if vif;
    gz_model model;
    gz_axi_subordinate axi;
    gz_stream_sink sink;
    gz_monitor mon;
    int errors;
    int printed;

    // segment
    bit active;
    string what;
    longint enable_edge;
    int first_beat;
    gz_take_kind_e kind_before;
    bit fifo_empty_at_enable;
    longint axi_quiet_from = -1;  // edge from which AW and W must stay low, -1 for none

    // results of the last segment
    bit [127:0] sweep_records[$];
    int events_seen;
    int matcher_seen;
    int skipped;
    int interleaved;  // event records between the first and the last sweep record
    int alternations_checked;
    int drops_checked;
    longint axi_busy_edges;
    gz_take_kind_e last_kind = KindNone;
    longint last_stream_edge = -1;

    function new(virtual gz_bus_if vif, gz_model model, gz_axi_subordinate axi,
                 gz_stream_sink sink, gz_monitor mon);
      this.vif = vif;
      this.model = model;
      this.axi = axi;
      this.sink = sink;
      this.mon = mon;
    endfunction

    function void report(string msg);
      errors++;
      if (printed < 50) $display("[%0t] STREAM ERROR: %s", $time, msg);
      printed++;
    endfunction

    static function gz_take_kind_e kind_of(bit [127:0] r);
      return r[127:124] == 4'd1 ? KindEvent : KindSweep;
    endfunction

    static function bit is_matcher(bit [127:0] r);
      return r[127:124] == 4'd1 && r[121:116] == '0 && r[123:122] != '0;
    endfunction

    // Edge at which a sample record is written into the event FIFO: the 16th after the
    // sampling edge, which ends the cycle of the record's timestamp
    function longint write_edge(bit [127:0] r);
      return longint'(r[63:0]) + mon.end_of_reset_edge + 1 + TriggerEdges;
    endfunction

    // The kind the writer took last since reset: AXI data beats carry memory takes in order
    function gz_take_kind_e kind_taken_last();
      longint memory_edge;
      gz_take_kind_e memory_kind;
      memory_edge = -1;
      memory_kind = KindNone;
      for (int i = axi.bursts.size() - 1; i >= 0; i--) begin
        if (axi.bursts[i].data.size() == 0) continue;
        memory_edge = axi.bursts[i].last_edge;
        memory_kind = kind_of(axi.bursts[i].data[axi.bursts[i].data.size()-1]);
        break;
      end
      if (memory_edge > last_stream_edge) return memory_kind;
      if (last_stream_edge < mon.end_of_reset_edge) return KindNone;
      return last_kind;
    endfunction

    // The test has written an enable for the stream; the memory path is done when quiet is set
    function void begin_segment(string name, bit fifo_empty, bit quiet);
      what = name;
      active = 1'b1;
      enable_edge = vif.edges;
      first_beat = sink.beats.size();
      kind_before = kind_taken_last();
      fifo_empty_at_enable = fifo_empty;
      axi_quiet_from = quiet ? vif.edges : -1;
      sweep_records.delete();
    endfunction

    // The memory path has finished what it held at the enable
    function void memory_done();
      axi_quiet_from = vif.edges;
    endfunction

    function void end_quiet();
      axi_quiet_from = -1;
    endfunction

    task run();
      forever begin
        @(posedge vif.clk);
        #1;
        if (axi_quiet_from < 0 || vif.edges <= axi_quiet_from) continue;
        if (vif.s_awvalid === 1'b1 || vif.s_wvalid === 1'b1) begin
          axi_busy_edges++;
          if (axi_busy_edges <= 4)
            report($sformatf("%s: awvalid %b wvalid %b at edge %0d while enabled for the stream",
                             what, vif.s_awvalid, vif.s_wvalid, vif.edges));
        end
      end
    endtask

    // Compares the beats of the segment; last_beat bounds it (-1 for every beat so far).
    // Returns the count of expected event records skipped over, which the design dropped.
    function int end_segment(int last_beat = -1);
      gz_stream_beat_t beats[$];
      gz_take_kind_e kinds[$];
      longint lower[$];  // earliest edge at which each record can have been taken
      longint upper[$];  // latest
      longint written[$];  // FIFO write edge of a sample record, -1 for others
      bit [127:0] expected_seen[$];  // expected sample records in order, kept or not
      bit kept[$];
      int end_beat;

      end_beat = last_beat < 0 ? sink.beats.size() : last_beat;
      for (int i = first_beat; i < end_beat; i++) beats.push_back(sink.beats[i]);
      active = 1'b0;
      sweep_records.delete();
      events_seen = 0;
      matcher_seen = 0;
      skipped = 0;
      alternations_checked = 0;
      drops_checked = 0;
      model.settle_matcher();

      // records against the model, kind by kind
      foreach (beats[k]) begin
        bit [127:0] r;
        r = beats[k].record;
        kinds.push_back(kind_of(r));
        written.push_back(-1);
        if (kinds[k] == KindSweep) begin
          sweep_records.push_back(r);
        end else if (is_matcher(r)) begin
          matcher_seen++;
          if (model.exp_matcher_events.size() == 0)
            report($sformatf("%s beat %0d: matcher record %s not expected", what, k,
                             gz_trace_checker::record_text(r)));
          else if (model.exp_matcher_events[0][127:64] != r[127:64])
            report($sformatf("%s beat %0d: matcher record %s, expected %s", what, k,
                             gz_trace_checker::record_text(r),
                             gz_trace_checker::record_text(model.exp_matcher_events[0])));
          if (model.exp_matcher_events.size() != 0) void'(model.exp_matcher_events.pop_front());
        end else begin
          int found;
          events_seen++;
          written[k] = write_edge(r);
          found = -1;
          foreach (model.exp_events[j]) begin
            if (model.exp_events[j] == r) begin
              found = j;
              break;
            end
          end
          if (found < 0) begin
            report($sformatf("%s beat %0d at edge %0d: %s not expected; next expected %s", what,
                             k, beats[k].at_edge, gz_trace_checker::record_text(r),
                             model.exp_events.size() != 0 ?
                                 gz_trace_checker::record_text(model.exp_events[0]) : "none"));
            continue;
          end
          for (int j = 0; j < found; j++) begin
            expected_seen.push_back(model.exp_events.pop_front());
            kept.push_back(1'b0);
          end
          expected_seen.push_back(model.exp_events.pop_front());
          kept.push_back(1'b1);
          skipped += found;
        end
      end

      // take edges bounded by the stream side
      foreach (beats[k]) begin
        longint low;
        low = enable_edge + 1;
        if (k > 0 && lower[k-1] + 1 > low) low = lower[k-1] + 1;
        if (k >= StreamHeld && beats[k-StreamHeld].at_edge + 1 > low)
          low = beats[k-StreamHeld].at_edge + 1;
        if (written[k] >= 0 && written[k] + 1 > low) low = written[k] + 1;
        lower.push_back(low);
        upper.push_back(beats[k].at_edge - 2);
        if (k > 0 && beats[k].at_edge <= beats[k-1].at_edge)
          report($sformatf("%s: beats %0d and %0d at edges %0d and %0d", what, k - 1, k,
                           beats[k-1].at_edge, beats[k].at_edge));
      end
      for (int k = beats.size() - 2; k >= 0; k--)
        if (upper[k+1] - 1 < upper[k]) upper[k] = upper[k+1] - 1;
      foreach (beats[k])
        if (lower[k] > upper[k])
          report($sformatf(
                 "%s beat %0d at edge %0d: %s left before it can have been taken (no take before edge %0d, written at edge %0d)",
                 what, k, beats[k].at_edge, gz_trace_checker::record_text(beats[k].record),
                 lower[k], written[k]));

      interleaved = 0;
      begin
        int first_sweep;
        int last_sweep;
        first_sweep = -1;
        last_sweep = -1;
        foreach (kinds[k])
          if (kinds[k] == KindSweep) begin
            if (first_sweep < 0) first_sweep = k;
            last_sweep = k;
          end
        for (int k = first_sweep + 1; k < last_sweep; k++) if (kinds[k] == KindEvent) interleaved++;
      end

      check_alternation(beats, kinds, lower, upper, written);
      if (fifo_empty_at_enable && matcher_seen == 0) check_drops(expected_seen, kept, beats,
                                                                   kinds, lower, upper);
      if (beats.size() != 0) begin
        last_kind = kinds[kinds.size()-1];
        last_stream_edge = beats[beats.size()-1].at_edge;
      end
      return skipped;
    endfunction

    // Two sweep records in a row while an event record waited in the FIFO, or two event
    // records in a row while the sweep had the next index ready
    function void check_alternation(gz_stream_beat_t beats[$], gz_take_kind_e kinds[$],
                                    longint lower[$], longint upper[$], longint written[$]);
      int prev_sweep[$];
      int next_sweep[$];
      int next_event[$];
      int last;
      last = -1;
      foreach (beats[k]) begin
        prev_sweep.push_back(last);
        if (kinds[k] == KindSweep) last = k;
      end
      next_sweep = prev_sweep;
      next_event = prev_sweep;
      last = -1;
      for (int k = beats.size() - 1; k >= 0; k--) begin
        next_sweep[k] = last;
        if (kinds[k] == KindSweep) last = k;
      end
      last = -1;
      for (int k = beats.size() - 1; k >= 0; k--) begin
        next_event[k] = last;
        if (kinds[k] == KindEvent && written[k] >= 0) last = k;
      end

      foreach (beats[k]) begin
        gz_take_kind_e previous;
        int j;
        previous = k == 0 ? kind_before : kinds[k-1];
        if (previous == KindNone) previous = KindSweep;
        if (kinds[k] == KindSweep && previous == KindSweep && next_event[k] >= 0) begin
          j = next_event[k];
          alternations_checked++;
          if (written[j] + 1 <= lower[k])
            report($sformatf(
                   "%s beat %0d: sweep record taken at edge %0d or later after a sweep record, while %s waited from edge %0d",
                   what, k, lower[k], gz_trace_checker::record_text(beats[j].record),
                   written[j] + 1));
        end
        if (kinds[k] == KindEvent && previous == KindEvent && prev_sweep[k] >= 0 &&
            next_sweep[k] >= 0 &&
            sweep_successor(beats[prev_sweep[k]].record, beats[next_sweep[k]].record)) begin
          alternations_checked++;
          if (upper[prev_sweep[k]] + SweepReadyEdges <= lower[k])
            report($sformatf(
                   "%s beat %0d: event record taken at edge %0d or later after an event record, while the sweep record %s was due from edge %0d",
                   what, k, lower[k], gz_trace_checker::record_text(beats[next_sweep[k]].record),
                   upper[prev_sweep[k]] + SweepReadyEdges));
        end
      end
    endfunction

    // State or transition record of the next index of the same table
    static function bit sweep_successor(bit [127:0] a, bit [127:0] b);
      if (a[127:124] != b[127:124]) return 1'b0;
      if (a[127:124] == 4'd2) return int'(b[123:113]) == int'(a[123:113]) + 1;
      if (a[127:124] == 4'd3) return int'(b[123:111]) == int'(a[123:111]) + 1;
      return 1'b0;
    endfunction

    // A record is dropped only when the FIFO can be full at its write edge, and kept only when
    // it can have room. The FIFO holds the records kept before the edge less those taken
    // before it, and a take at that edge makes no room. Both bounds rise with the beat index,
    // so one pass over the beats serves every record.
    function void check_drops(bit [127:0] expected_seen[$], bit kept[$], gz_stream_beat_t beats[$],
                              gz_take_kind_e kinds[$], longint lower[$], longint upper[$]);
      int kept_before;
      int surely_taken;
      int maybe_taken;
      int surely_next;
      int maybe_next;
      kept_before = 0;
      surely_taken = 0;
      maybe_taken = 0;
      surely_next = 0;
      maybe_next = 0;
      foreach (expected_seen[j]) begin
        longint at;
        at = write_edge(expected_seen[j]);
        while (surely_next < beats.size() && upper[surely_next] < at) begin
          if (kinds[surely_next] == KindEvent) surely_taken++;
          surely_next++;
        end
        while (maybe_next < beats.size() && lower[maybe_next] < at) begin
          if (kinds[maybe_next] == KindEvent) maybe_taken++;
          maybe_next++;
        end
        drops_checked++;
        if (!kept[j] && kept_before - surely_taken < EventFifoDepth)
          report($sformatf("%s: %s dropped at edge %0d with at most %0d records in the FIFO", what,
                           gz_trace_checker::record_text(expected_seen[j]), at,
                           kept_before - surely_taken));
        if (kept[j] && kept_before - maybe_taken >= EventFifoDepth)
          report($sformatf("%s: %s kept at edge %0d with at least %0d records in the FIFO", what,
                           gz_trace_checker::record_text(expected_seen[j]), at,
                           kept_before - maybe_taken));
        if (kept[j]) kept_before++;
      end
    endfunction
  endclass

endpackage
