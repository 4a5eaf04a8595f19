// Testbench environment of the trace funnel: drivers, monitor, scoreboard and audit.
package gz_funnel_env_pkg;
  import gz_funnel_model_pkg::*;

  // CLOCK ALIGNMENT
  // Threads read sampled values one time unit after a rising edge and drive
  // inputs two time units after it.
  class fun_agent;
    virtual gz_funnel_if vif;

    function new(virtual gz_funnel_if vif);
      this.vif = vif;
    endfunction

    task sample_point();
      @(posedge vif.clk);
      #1;
    endtask

    task drive_point();
      @(posedge vif.clk);
      #2;
    endtask

    function bit chance(int pct);
      return pct > 0 && (pct >= 100 || $urandom_range(99) < pct);
    endfunction
  endclass

  // APB MANAGER
  class fun_apb extends fun_agent;
    semaphore lock;
    int max_wait = 16;
    int transfers;
    int last_waits;
    longint last_edge;  // edge that completed the last transfer
    bit last_slverr;
    time idle_since = -1;
    int random_pprot = 1;

    function new(virtual gz_funnel_if vif);
      super.new(vif);
      lock = new(1);
    endfunction

    function void init();
      vif.psel = 1'b0;
      vif.penable = 1'b0;
      vif.pwrite = 1'b0;
      vif.paddr = '0;
      vif.pwdata = '0;
      vif.pstrb = '0;
      vif.pprot = '0;
    endfunction

    task transfer(input bit write, input bit [11:0] addr, input bit [31:0] wdata,
                  input bit [3:0] strb, output bit [31:0] rdata, output bit slverr);
      int waits;
      lock.get();

      // setup phase, right after the previous transfer when possible
      if ($time != idle_since) drive_point();
      vif.psel = 1'b1;
      vif.penable = 1'b0;
      vif.pwrite = write;
      vif.paddr = addr | 12'($urandom_range(3));
      vif.pwdata = write ? wdata : $urandom();
      vif.pstrb = write ? strb : 4'h0;
      vif.pprot = random_pprot ? 3'($urandom()) : 3'd0;
      drive_point();
      vif.penable = 1'b1;

      // access phase
      waits = 0;
      forever begin
        sample_point();
        if (vif.s_pready && vif.s_rst_n) break;
        if (vif.s_rst_n) waits++;
        if (waits > max_wait) begin
          fun_log::error($sformatf("APB %s 0x%03h: pready not seen in %0d cycles",
                                   write ? "write" : "read", addr, max_wait));
          break;
        end
      end
      rdata = vif.s_prdata;
      slverr = vif.s_pslverr;
      last_waits = waits;
      last_edge = vif.edges;
      last_slverr = slverr;
      transfers++;

      #1;
      vif.psel = 1'b0;
      vif.penable = 1'b0;
      idle_since = $time;
      lock.put();
    endtask

    task write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF);
      bit [31:0] unused;
      bit slverr;
      transfer(1'b1, addr, data, strb, unused, slverr);
    endtask

    task read(input bit [11:0] addr, output bit [31:0] data);
      bit slverr;
      transfer(1'b0, addr, '0, 4'h0, data, slverr);
    endtask

    // Drops a transfer that a reset cut short.
    function void abandon();
      vif.psel = 1'b0;
      vif.penable = 1'b0;
      idle_since = -1;
    endfunction
  endclass

  // RECORD SOURCE OF ONE INPUT
  // Each record carries its input number and a per-input sequence number.
  typedef enum int {
    SrcIdle,
    SrcRandom,
    SrcBurst,
    SrcAlways
  } fun_src_mode_e;

  class fun_source extends fun_agent;
    int index;
    fun_src_mode_e mode = SrcIdle;
    int valid_pct = 50;
    int burst_min = 20;
    int burst_max = 400;
    int gap_min = 1;
    int gap_max = 40;

    int seq;                 // sequence number of the record on offer
    bit holding;             // valid is up and the record not yet taken
    int burst_left;
    int gap_left;
    bit [127:0] sent[$];     // every record offered, by sequence number
    longint taken_edge[$];   // edge of each handshake, by sequence number
    longint taken;

    function new(virtual gz_funnel_if vif, int index);
      super.new(vif);
      this.index = index;
    endfunction

    function void init();
      vif.src_valid[index] = 1'b0;
      vif.src_data[index] = '0;
    endfunction

    function bit [127:0] make(int number);
      bit [127:0] data;
      data = {$urandom(), $urandom(), $urandom(), $urandom()};
      data[31:0] = 32'(number);
      data[35:32] = 4'(index);
      data[39:36] = 4'hA;
      return data;
    endfunction

    function bit want();
      case (mode)
        SrcAlways: return 1'b1;
        SrcRandom: return chance(valid_pct);
        SrcBurst: begin
          if (burst_left > 0) begin
            burst_left--;
            return 1'b1;
          end
          if (gap_left > 0) begin
            gap_left--;
            return 1'b0;
          end
          burst_left = $urandom_range(burst_max, burst_min) - 1;
          gap_left = $urandom_range(gap_max, gap_min);
          return 1'b1;
        end
        default: return 1'b0;
      endcase
    endfunction

    // At a drive point: the sampled pins are those of the cycle just ended.
    function void drive();
      if (vif.s_src_valid[index] && vif.s_src_ready[index] && vif.s_rst_n && holding) begin
        taken_edge.push_back(vif.edges);
        taken++;
        seq++;
        holding = 1'b0;
      end
      if (holding) return;
      if (want()) begin
        if (sent.size() <= seq) sent.push_back(make(seq));
        vif.src_data[index] = sent[seq];
        vif.src_valid[index] = 1'b1;
        holding = 1'b1;
      end else begin
        vif.src_valid[index] = 1'b0;
        vif.src_data[index] = {$urandom(), $urandom(), $urandom(), $urandom()};
      end
    endfunction

    // The record on offer was dropped by a reset of the source.
    function void withdraw();
      holding = 1'b0;
      vif.src_valid[index] = 1'b0;
    endfunction
  endclass

  // MONITOR TRIGGER OF ONE INPUT
  // Four phases: raise, hold until the acknowledge is seen, drop, wait for
  // the acknowledge to fall, then a random gap.
  class fun_trigger extends fun_agent;
    int index;
    bit enable;
    int gap_min = 4;
    int gap_max = 200;
    int hold_max = 3;  // cycles the trigger stays up after the acknowledge
    int phase;         // 0 idle, 1 raised, 2 dropped
    int gap_left;
    int hold_left;
    int requests;    // raises asked for by the test
    int raised;

    function new(virtual gz_funnel_if vif, int index);
      super.new(vif);
      this.index = index;
    endfunction

    function void init();
      vif.mon_trig[index] = 1'b0;
      phase = 0;
    endfunction

    function bit idle();
      return phase == 0 && !vif.s_mon_trig_ack[index];
    endfunction

    function void drive();
      case (phase)
        0: begin
          if (gap_left > 0) gap_left--;
          if (vif.s_mon_trig_ack[index]) return;
          if (requests > 0 || (enable && gap_left == 0)) begin
            if (requests > 0) requests--;
            vif.mon_trig[index] = 1'b1;
            phase = 1;
            hold_left = $urandom_range(3) == 0 ? $urandom_range(hold_max) : 0;
            raised++;
          end
        end
        1: if (vif.s_mon_trig_ack[index] && vif.s_mon_trig[index]) begin
          if (hold_left > 0) hold_left--;
          else begin
            vif.mon_trig[index] = 1'b0;
            phase = 2;
          end
        end
        default: if (!vif.s_mon_trig_ack[index] && !vif.s_mon_trig[index]) begin
          phase = 0;
          gap_left = $urandom_range(gap_max, gap_min);
        end
      endcase
    endfunction
  endclass

  // UPWARD PAIR RESPONDER
  class fun_upward extends fun_agent;
    int delay_max = 6;
    int release_max = 3;
    int count;
    int phase;  // 0 waiting for trig_o, 1 delay before ack, 2 ack high, 3 delay before drop
    bit enable = 1'b1;

    function new(virtual gz_funnel_if vif);
      super.new(vif);
    endfunction

    function void init();
      vif.trig_ack = 1'b0;
      phase = 0;
    endfunction

    function void drive();
      case (phase)
        0: if (vif.s_trig && vif.s_rst_n && enable) begin
          count = $urandom_range(delay_max);
          phase = 1;
        end
        1: ;
        2: if (!vif.s_trig) begin
          count = $urandom_range(release_max);
          phase = 3;
        end
        default: ;
      endcase
      if (phase == 1) begin
        if (count == 0) begin
          vif.trig_ack = 1'b1;
          phase = 2;
        end else count--;
      end else if (phase == 3) begin
        if (count == 0) begin
          vif.trig_ack = 1'b0;
          phase = 0;
        end else count--;
      end
    endfunction
  endclass

  // HALT FROM ABOVE
  class fun_halt_driver extends fun_agent;
    bit enable;
    int width_max = 3;
    int gap_min = 2;
    int gap_max = 300;
    int count;
    bit high;
    int requests;

    function new(virtual gz_funnel_if vif);
      super.new(vif);
    endfunction

    function void init();
      vif.halt = 1'b0;
      high = 1'b0;
      count = 0;
    endfunction

    function void drive();
      if (count > 0) begin
        count--;
        return;
      end
      if (high) begin
        vif.halt = 1'b0;
        high = 1'b0;
        count = $urandom_range(gap_max, gap_min);
      end else if (enable || requests > 0) begin
        if (requests > 0) requests--;
        vif.halt = 1'b1;
        high = 1'b1;
        count = $urandom_range(width_max, 1) - 1;
      end
    endfunction
  endclass

  // EVENT LOG
  // Events as the pins show them, independent of the model.
  typedef struct {
    int source;
    longint edge_no;
  } fun_pin_event_t;

  // SCOREBOARD
  // Compares every output of every cycle with the model, then steps it.
  class fun_scoreboard extends fun_agent;
    fun_model model;
    int inputs;
    bit [15:0] mask;
    longint cycles;
    longint checks;
    longint mismatches;
    longint reads_checked;

    // own reset view and event log
    int high_edges;
    bit [15:0] trig_prev;
    bit halt_prev;
    fun_pin_event_t pin_events[$];

    function new(virtual gz_funnel_if vif, fun_model model, int inputs);
      super.new(vif);
      this.model = model;
      this.inputs = inputs;
      mask = 16'((32'd1 << inputs) - 1);
    endfunction

    function void mismatch(string what, longint unsigned seen, longint unsigned want);
      mismatches++;
      fun_log::error($sformatf("edge %0d: %s is %0h, model %0h", vif.edges, what, seen, want));
    endfunction

    function fun_sample_t sample();
      fun_sample_t s;
      s.edge_no = vif.edges;
      s.rst_n = vif.s_rst_n;
      s.src_valid = vif.s_src_valid & mask;
      s.src_ready = vif.s_src_ready & mask;
      s.src_data = vif.s_src_data;
      s.mon_trig = vif.s_mon_trig & mask;
      s.mon_trig_ack = vif.s_mon_trig_ack & mask;
      s.mon_halt = vif.s_mon_halt & mask;
      s.trig = vif.s_trig;
      s.trig_ack = vif.s_trig_ack;
      s.halt = vif.s_halt;
      s.psel = vif.s_psel;
      s.penable = vif.s_penable;
      s.pwrite = vif.s_pwrite;
      s.paddr = vif.s_paddr;
      s.pwdata = vif.s_pwdata;
      s.pstrb = vif.s_pstrb;
      s.pready = vif.s_pready;
      s.prdata = vif.s_prdata;
      s.pslverr = vif.s_pslverr;
      s.irq = vif.s_irq;
      return s;
    endfunction

    function void compare(fun_sample_t s, fun_expect_t e);
      if (!e.known) return;
      checks++;
      if (s.src_ready != e.src_ready) mismatch("src_ready_o", s.src_ready, e.src_ready);
      if (s.mon_trig_ack != e.ack) mismatch("mon_trig_ack_o", s.mon_trig_ack, e.ack);
      if (s.mon_halt != e.halt) mismatch("mon_halt_o", s.mon_halt, e.halt);
      if (s.trig != e.trig) mismatch("trig_o", s.trig, e.trig);
      if (s.irq != e.irq) mismatch("irq_o", s.irq, e.irq);
      if (e.in_reset) begin
        if (s.pready) mismatch("pready_o in reset", s.pready, 0);
        if (s.pslverr) mismatch("pslverr_o in reset", s.pslverr, 0);
        return;
      end
      if (!e.access) return;
      if (s.pready != e.pready)
        mismatch($sformatf("pready_o (%s 0x%03h)", s.pwrite ? "write" : "read", s.paddr),
                 s.pready, e.pready);
      if (!s.pready || !e.pready) return;
      if (s.pslverr != e.pslverr)
        mismatch($sformatf("pslverr_o (%s 0x%03h data %08h strb %01h)", s.pwrite ? "write" : "read",
                           s.paddr, s.pwdata, s.pstrb), s.pslverr, e.pslverr);
      if (e.check_rdata && !s.pslverr) begin
        reads_checked++;
        if (s.prdata != e.prdata)
          mismatch($sformatf("prdata_o of 0x%03h", {s.paddr[11:2], 2'b00}), s.prdata, e.prdata);
      end
    endfunction

    // Events seen at the pins; a reset holds every input low until two edges
    // have sampled rst_ni high.
    function void log_events(fun_sample_t s);
      bit [11:0] addr;
      bit [31:0] word;
      if (!s.rst_n) begin
        high_edges = 0;
        trig_prev = '0;
        halt_prev = 1'b0;
        return;
      end
      if (high_edges < 2) begin
        high_edges++;
        trig_prev = '0;
        halt_prev = 1'b0;
        return;
      end
      for (int n = 0; n < inputs; n++)
        if (s.mon_trig[n] && !trig_prev[n]) pin_events.push_back('{n, s.edge_no});
      if (s.halt && !halt_prev) pin_events.push_back('{SourceHalt, s.edge_no});
      addr = {s.paddr[11:2], 2'b00};
      word = s.pwdata & strobe_mask(s.pstrb);
      if (s.psel && s.penable && s.pready && !s.pslverr && s.pwrite && addr == RegCmd && word[CmdPulse])
        pin_events.push_back('{SourcePulse, s.edge_no});
      trig_prev = s.mon_trig;
      halt_prev = s.halt;
    endfunction

    task run();
      fun_sample_t s;
      fun_expect_t e;
      forever begin
        sample_point();
        s = sample();
        e = model.expect_cycle(s);
        compare(s, e);
        log_events(s);
        model.step(s);
        cycles++;
      end
    endtask
  endclass

  // AUDIT OF ONE CAPTURE
  // Invariants on what software reads out, checked against the sources and
  // the pins only: each record taken appears once and in its input's order,
  // entries written are the records taken plus the funnel's records, and
  // every event while ARMED or POST gives a TRIGGER record or a lost count.
  class fun_audit;
    fun_model model;
    fun_source sources[];
    fun_scoreboard board;
    int inputs;

    fun_entry_t got[$];
    longint arm_edge;
    bit [47:0] taken_before[MaxInputs];
    bit [31:0] lost_before;
    int last_seq[MaxInputs];  // last sequence number read in earlier captures, -1 none
    bit chained[MaxInputs];   // every record of the input since last_seq was read
    int audits;
    int last_events;          // events while ARMED or POST in the last capture audited
    int last_triggers;
    int last_lost;
    int fairness_worst;       // most grants between two grants of one busy input

    function new(fun_model model, fun_scoreboard board, fun_source sources[], int inputs);
      this.model = model;
      this.board = board;
      this.sources = sources;
      this.inputs = inputs;
      forget();
    endfunction

    // After a reset the skid contents are lost, so order restarts.
    function void forget();
      for (int n = 0; n < MaxInputs; n++) begin
        last_seq[n] = -1;
        chained[n] = 1'b0;
      end
      got.delete();
    endfunction

    function void error(string msg);
      fun_log::error({"audit: ", msg});
    endfunction

    function void begin_capture(longint arm_edge, bit [47:0] taken[MaxInputs], bit [31:0] lost);
      this.arm_edge = arm_edge;
      taken_before = taken;
      lost_before = lost;
      got.delete();
    endfunction

    function void add(fun_entry_t e);
      got.push_back(e);
    endfunction

    // complete: every entry of the capture was read, none overwritten
    function void end_capture(bit complete, bit [47:0] taken[MaxInputs], bit [31:0] lost,
                              longint unsigned entry_count, int want_reason = -1);
      int seq_of[MaxInputs];
      int monitor;
      int funnel;
      int triggers;
      int starts;
      int stops;
      int captures_seen;
      longint unsigned arm_ts;
      longint unsigned stop_ts;
      longint unsigned taken_sum;
      bit have_stop;
      int events_in_window;
      int matched[$];
      fun_pin_event_t pool[$];

      audits++;
      $display("[%0t] audit %0d: %0d entries read, ENTRY_COUNT %0d, %s", $time, audits, got.size(),
               entry_count, complete ? "whole" : "in part");
      for (int n = 0; n < MaxInputs; n++) seq_of[n] = -1;
      monitor = 0;
      funnel = 0;
      triggers = 0;
      starts = 0;
      stops = 0;
      captures_seen = 0;
      have_stop = 1'b0;
      arm_ts = model.edge_ts(arm_edge);
      stop_ts = 0;

      foreach (got[i]) begin
        fun_entry_t e;
        e = got[i];
        if (e.tag[12:4] != 0) error($sformatf("entry %0d: tag bits 12:4 set: %04h", i, e.tag));
        case (e.tag[15:14])
          KindMonitor: begin
            int n;
            int number;
            n = e.tag[3:0];
            number = int'(e.rec[31:0]);
            monitor++;
            if (n >= inputs || e.rec[35:32] != 4'(n) || e.rec[39:36] != 4'hA) begin
              error($sformatf("entry %0d: record of input %0d carries input %0d", i, n, e.rec[35:32]));
              continue;
            end
            if (number >= sources[n].sent.size() || sources[n].sent[number] != e.rec) begin
              error($sformatf("entry %0d: input %0d record %0d was never offered as %032h", i, n,
                              number, e.rec));
              continue;
            end
            if (number >= sources[n].taken_edge.size()) begin
              error($sformatf("entry %0d: input %0d record %0d was never taken", i, n, number));
              continue;
            end
            if (e.tag[13] != (sources[n].taken_edge[number] < arm_edge))
              error($sformatf("entry %0d: input %0d record %0d old bit %0d, taken at edge %0d, ARM at %0d",
                              i, n, number, e.tag[13], sources[n].taken_edge[number], arm_edge));
            if (seq_of[n] >= 0 && number != seq_of[n] + 1)
              error($sformatf("entry %0d: input %0d record %0d follows record %0d", i, n, number,
                              seq_of[n]));
            if (seq_of[n] < 0 && number <= last_seq[n])
              error($sformatf("entry %0d: input %0d record %0d again or out of order (last %0d)", i,
                              n, number, last_seq[n]));
            if (seq_of[n] < 0 && complete && chained[n] && number != last_seq[n] + 1)
              error($sformatf("entry %0d: input %0d starts at record %0d after %0d", i, n, number,
                              last_seq[n]));
            seq_of[n] = number;
          end
          KindStart: begin
            starts++;
            funnel++;
            if (e.tag[13:0] != 0) error($sformatf("entry %0d: START tag %04h", i, e.tag));
            if (e.rec[63:0] != arm_ts)
              error($sformatf("entry %0d: START time %0d, ARM edge time %0d", i, e.rec[63:0], arm_ts));
            if (complete && i != 0) error($sformatf("START at entry %0d", i));
          end
          KindTrigger: begin
            triggers++;
            funnel++;
            if (e.tag[13:0] != 0) error($sformatf("entry %0d: TRIGGER tag %04h", i, e.tag));
            if (e.rec[73]) captures_seen++;
            if (e.rec[127:74] != 0) error($sformatf("entry %0d: TRIGGER bits 127:74 set", i));
          end
          default: begin
            stops++;
            funnel++;
            have_stop = 1'b1;
            stop_ts = e.rec[63:0];
            if (e.tag[13:0] != 0) error($sformatf("entry %0d: STOP tag %04h", i, e.tag));
            if (i != got.size() - 1) error($sformatf("STOP at entry %0d of %0d", i, got.size()));
            if (e.rec[127:80] != 48'(entry_count))
              error($sformatf("STOP counts %0d entries, ENTRY_COUNT %0d", e.rec[127:80], entry_count));
            if (want_reason >= 0 && e.rec[65:64] != 2'(want_reason))
              error($sformatf("STOP reason %0d, expected %0d", e.rec[65:64], want_reason));
          end
        endcase
      end
      // What is read is always the newest part of a capture, so its last
      // record of an input is the last one granted. An input with no record
      // in a part read may have lost some to the wrap.
      for (int n = 0; n < inputs; n++) begin
        if (seq_of[n] >= 0) begin
          last_seq[n] = seq_of[n];
          chained[n] = 1'b1;
        end else if (!complete) chained[n] = 1'b0;
      end
      if (stops != 1) error($sformatf("%0d STOP records read", stops));
      if (captures_seen > 1) error($sformatf("%0d capture records read", captures_seen));
      if (!complete) return;

      // counts
      if (starts != 1) error($sformatf("%0d START records", starts));
      taken_sum = 0;
      for (int n = 0; n < inputs; n++) taken_sum += taken[n] - taken_before[n];
      if (longint'(monitor) != taken_sum)
        error($sformatf("%0d records read, TAKEN grew by %0d", monitor, taken_sum));
      if (longint'(got.size()) != entry_count)
        error($sformatf("%0d entries read, ENTRY_COUNT %0d", got.size(), entry_count));
      if (longint'(got.size()) != taken_sum + longint'(funnel))
        error($sformatf("entries %0d, records taken %0d plus funnel records %0d", got.size(),
                        taken_sum, funnel));

      // trigger records against the events seen at the pins
      foreach (board.pin_events[i]) begin
        longint unsigned sampled;
        sampled = model.edge_ts(board.pin_events[i].edge_no);
        if (board.pin_events[i].edge_no <= model.reset_end_edge) continue;
        if (sampled + Latency > arm_ts && sampled + Latency <= stop_ts) pool.push_back(board.pin_events[i]);
      end
      events_in_window = pool.size();
      foreach (got[i]) begin
        bit found;
        if (got[i].tag[15:14] != KindTrigger) continue;
        found = 1'b0;
        foreach (pool[j]) begin
          if (pool[j].source == int'(got[i].rec[72:68]) &&
              model.edge_ts(pool[j].edge_no) == got[i].rec[63:0]) begin
            pool.delete(j);
            found = 1'b1;
            break;
          end
        end
        if (!found)
          error($sformatf("TRIGGER of source %0d at time %0d matches no event at the pins",
                          got[i].rec[72:68], got[i].rec[63:0]));
      end
      last_events = events_in_window;
      last_triggers = triggers;
      last_lost = int'(lost - lost_before);
      if (longint'(triggers) + longint'(lost - lost_before) != longint'(events_in_window))
        error($sformatf("%0d events while ARMED or POST, %0d TRIGGER records and %0d lost",
                        events_in_window, triggers, lost - lost_before));
    endfunction

    // Most ordinary grants between two grants of one of the busy inputs,
    // over the entries read; queue records count as grants.
    function int fairness(bit [15:0] busy);
      int since[MaxInputs];
      int worst;
      for (int n = 0; n < MaxInputs; n++) since[n] = -1;
      worst = 0;
      foreach (got[i]) begin
        int r;
        if (got[i].tag[15:14] == KindMonitor) r = got[i].tag[3:0];
        else if (got[i].tag[15:14] == KindTrigger && !got[i].rec[73]) r = inputs;
        else continue;
        for (int n = 0; n <= inputs; n++) if (since[n] >= 0) since[n]++;
        if (r < inputs && busy[r]) begin
          if (since[r] > worst) worst = since[r];
          since[r] = 0;
        end else if (r < inputs) since[r] = 0;
      end
      for (int n = 0; n < inputs; n++) if (busy[n] && since[n] + 1 > worst) worst = since[n] + 1;
      fairness_worst = worst;
      return worst;
    endfunction
  endclass

  // ENVIRONMENT
  class fun_env;
    virtual gz_funnel_if vif;
    int inputs;
    int entries;
    fun_model model;
    fun_apb apb;
    fun_source sources[];
    fun_trigger triggers[];
    fun_upward upward;
    fun_halt_driver halt;
    fun_scoreboard board;
    fun_audit audit;
    bit stim_on = 1'b1;

    function new(virtual gz_funnel_if vif, int inputs, int entries);
      this.vif = vif;
      this.inputs = inputs;
      this.entries = entries;
      model = new(inputs, entries);
      apb = new(vif);
      sources = new[inputs];
      triggers = new[inputs];
      foreach (sources[n]) begin
        sources[n] = new(vif, n);
        triggers[n] = new(vif, n);
      end
      upward = new(vif);
      halt = new(vif);
      board = new(vif, model, inputs);
      audit = new(model, board, sources, inputs);
    endfunction

    task stimulus();
      forever begin
        @(posedge vif.clk);
        #2;
        if (!stim_on) continue;
        foreach (sources[n]) sources[n].drive();
        foreach (triggers[n]) triggers[n].drive();
        upward.drive();
        halt.drive();
      end
    endtask

    task start();
      apb.init();
      vif.src_valid = '0;
      vif.src_data = '0;
      vif.mon_trig = '0;
      foreach (sources[n]) sources[n].init();
      foreach (triggers[n]) triggers[n].init();
      upward.init();
      halt.init();
      vif.rst_n = 1'b1;  // falls at the first reset, so every flop sees the edge
      fork
        stimulus();
        board.run();
      join_none
    endtask
  endclass

endpackage
