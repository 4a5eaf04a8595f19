package fun_sys_pkg;

  import gz_funnel_model_pkg::*;

  localparam int Sources = SourcePulse + 1;

  // One event at the pins with its sampling edge
  typedef struct {
    int         source;
    longint     sampled;
    bit [3:0]   channels;
  } fun_pin_event_t;

  typedef longint fun_edges_t[$];

  function automatic fun_edges_t edge_list(longint first, longint second = -1);
    fun_edges_t list;
    list.push_back(first);
    if (second >= 0) list.push_back(second);
    return list;
  endfunction

  function automatic bit [1:0] kind_of(fun_entry_t e);
    return e.tag[15:14];
  endfunction

  function automatic bit old_of(fun_entry_t e);
    return e.tag[13];
  endfunction

  function automatic int input_of(fun_entry_t e);
    return int'(e.tag[3:0]);
  endfunction

  // NAMED AGENT
  // Errors carry the name of the funnel or the pins the agent follows.
  class sys_agent extends gz_funnel_env_pkg::fun_agent;
    string name;

    function new(string name, virtual gz_funnel_if vif);
      super.new(vif);
      this.name = name;
    endfunction

    function void error(string msg);
      fun_log::error({name, ": ", msg});
    endfunction
  endclass

  // SOFTWARE VIEW OF ONE FUNNEL
  class fun_regs extends sys_agent;
    gz_funnel_env_pkg::fun_apb apb;
    int inputs;
    int entries;

    function new(string name, virtual gz_funnel_if vif, int inputs, int entries);
      super.new(name, vif);
      this.inputs = inputs;
      this.entries = entries;
      apb = new(vif);
    endfunction

    task access(input bit write, input bit [11:0] addr, input bit [31:0] wdata,
                output bit [31:0] rdata, output bit slverr);
      apb.transfer(write, addr, wdata, 4'hF, rdata, slverr);
      if (!write && !slverr && $isunknown(vif.s_prdata))
        error($sformatf("APB read 0x%03h: prdata unknown", addr));
    endtask

    task write(bit [11:0] addr, bit [31:0] data, bit expect_err = 1'b0);
      bit [31:0] unused;
      bit slverr;
      access(1'b1, addr, data, unused, slverr);
      if (slverr != expect_err)
        error($sformatf("write 0x%03h = 0x%08h: pslverr %0d, expected %0d", addr, data, slverr,
                        expect_err));
    endtask

    task read(input bit [11:0] addr, output bit [31:0] data, input bit expect_err = 1'b0);
      bit slverr;
      access(1'b0, addr, '0, data, slverr);
      if (slverr != expect_err)
        error($sformatf("read 0x%03h: pslverr %0d, expected %0d", addr, slverr, expect_err));
    endtask

    task expect_reg(bit [11:0] addr, bit [31:0] want, string what, bit [31:0] mask = '1);
      bit [31:0] data;
      read(addr, data);
      if ((data & mask) != (want & mask))
        error($sformatf("%s (0x%03h) 0x%08h, expected 0x%08h", what, addr, data & mask,
                        want & mask));
    endtask

    // Returns after the edge that completes the write.
    task command(int bit_index, bit [3:0] channels = '0);
      write(RegCmd, (32'd1 << bit_index) | (32'(channels) << 8));
    endtask

    task read48(input bit [11:0] lo_addr, output longint unsigned value);
      bit [31:0] lo;
      bit [31:0] hi;
      read(lo_addr, lo);
      read(lo_addr + 12'd4, hi);
      value = {hi[15:0], lo};
    endtask

    task read_taken(input int n, output longint unsigned value);
      read48(RegTaken + 12'(8 * n), value);
    endtask

    task read_state(output bit [1:0] state, output bit [1:0] reason);
      bit [31:0] status;
      read(RegStatus, status);
      state = status[1:0];
      reason = status[7:6];
    endtask

    task wait_state(int want, int polls_max, output bit reached);
      bit [1:0] state;
      bit [1:0] reason;
      reached = 1'b0;
      for (int i = 0; i < polls_max; i++) begin
        read_state(state, reason);
        if (int'(state) == want) begin
          reached = 1'b1;
          return;
        end
      end
    endtask

    task set_masks(bit [16:0] chan_in[Channels], bit [15:0] chan_halt[Channels], bit [3:0] capture,
                   bit [3:0] upward);
      for (int c = 0; c < Channels; c++) begin
        write(RegChanIn + 12'(4 * c), 32'(chan_in[c]));
        write(RegChanHalt + 12'(4 * c), 32'(chan_halt[c]));
      end
      write(RegChanOut, 32'(capture) | (32'(upward) << 8));
    endtask

    // One fetch: BUF_DATA0 moves the entry to the holding register.
    task fetch(output fun_entry_t e, output bit refused);
      bit [31:0] word;
      bit slverr;
      access(1'b0, RegBufData0, '0, word, slverr);
      refused = slverr;
      e.rec = '0;
      e.tag = '0;
      if (slverr) return;
      e.rec[31:0] = word;
      for (int i = 1; i < 4; i++) begin
        read(RegBufData0 + 12'(4 * i), word);
        e.rec[32*i+:32] = word;
      end
      read(RegBufTag, word);
      e.tag = word[15:0];
    endtask

    // Reads a circular-mode capture from its oldest entry.
    task read_buffer(output fun_entry_t list[$], output bit wrapped);
      bit [31:0] status;
      bit [31:0] wrptr;
      int count;
      fun_entry_t e;
      bit refused;
      list.delete();
      read(RegStatus, status);
      read(RegBufWrptr, wrptr);
      wrapped = status[2];
      if (wrapped) begin
        write(RegBufRdptr, wrptr);
        count = entries;
      end else begin
        write(RegBufRdptr, 32'd0);
        count = int'(wrptr);
      end
      for (int i = 0; i < count; i++) begin
        fetch(e, refused);
        if (refused) begin
          error($sformatf("fetch of entry %0d of %0d refused", i, count));
          return;
        end
        list.push_back(e);
      end
      if (!wrapped) begin
        fetch(e, refused);
        if (!refused) error("a fetch at BUF_WRPTR of an unwrapped buffer was not refused");
      end
    endtask
  endclass

  // APPLIED MASKS
  class fun_masks;
    bit [16:0] chan_in[Channels];
    bit [15:0] chan_halt[Channels];
    bit [3:0] capture;
    bit [3:0] upward;
    longint arm_edge = -1;

    function bit [3:0] channels_of(int source);
      bit [3:0] result;
      result = '0;
      for (int c = 0; c < Channels; c++) result[c] = chan_in[c][source];
      return result;
    endfunction

    function bit [15:0] halts_of(bit [3:0] channels);
      bit [15:0] result;
      result = '0;
      for (int c = 0; c < Channels; c++) if (channels[c]) result |= chan_halt[c];
      return result;
    endfunction
  endclass

  // CROSS-TRIGGER CHECKER
  // Follows the funnel's pins edge by edge and checks every acknowledge,
  // halt pulse and upward trigger against the masks the test applied. It
  // also keeps the events and the records taken at each input.
  class fun_xtrig_check extends sys_agent;
    int inputs;
    fun_masks applied[$];  // in ARM order
    fun_masks none;

    // reset
    bit reset_seen;
    bit in_reset = 1'b1;
    int high_edges;
    int low_edges;
    longint reset_end = -1;  // edge that ended the last reset

    // inputs as the funnel takes them
    bit [15:0] trig_prev;
    bit halt_prev;

    // effects by effect edge
    bit [15:0] halt_due[longint];
    bit upward_due[longint];
    bit [3:0] fired_due[longint];

    // upward pair
    bit trig_expect;
    bit trig_known;
    bit trig_seen;

    // results
    fun_pin_event_t events[$];
    longint events_of[Sources];
    longint merged;
    bit [3:0] channels_fired;
    longint trig_rises[$];        // first edge at which trig_o was sampled high
    longint halt_pulses[MaxInputs][$];  // edges at which mon_halt_o was sampled high
    bit [127:0] taken[MaxInputs][$];     // records taken at each input
    longint taken_edge[MaxInputs][$];
    longint checked_cycles;

    function new(string name, virtual gz_funnel_if vif, int inputs);
      super.new(name, vif);
      this.inputs = inputs;
      none = new();
    endfunction

    function longint ts_of(longint at_edge);
      return at_edge - reset_end - 1;
    endfunction

    // The test calls this with the edge that completed the ARM write.
    function void arm(fun_masks masks, longint at_edge);
      fun_masks m;
      m = new();
      m.chan_in = masks.chan_in;
      m.chan_halt = masks.chan_halt;
      m.capture = masks.capture;
      m.upward = masks.upward;
      m.arm_edge = at_edge;
      applied.push_back(m);
    endfunction

    function fun_masks masks_at(longint at_edge);
      for (int i = applied.size() - 1; i >= 0; i--)
        if (applied[i].arm_edge <= at_edge) return applied[i];
      return none;
    endfunction

    function void note_event(int source, longint sampled, bit [3:0] channels);
      fun_pin_event_t ev;
      ev.source = source;
      ev.sampled = sampled;
      ev.channels = channels;
      events.push_back(ev);
      events_of[source]++;
    endfunction

    // A PULSE command whose write completed at the edge given.
    function void pulse(longint at_edge, bit [3:0] channels);
      fun_masks m;
      m = masks_at(at_edge);
      note_event(SourcePulse, at_edge, channels);
      schedule(at_edge + Latency, m.halts_of(channels), (channels & m.upward) != 0, channels);
    endfunction

    function void schedule(longint effect, bit [15:0] halts, bit upward, bit [3:0] fired);
      if (!halt_due.exists(effect)) begin
        halt_due[effect] = '0;
        upward_due[effect] = 1'b0;
        fired_due[effect] = '0;
      end
      halt_due[effect] |= halts;
      upward_due[effect] |= upward;
      fired_due[effect] |= fired;
    endfunction

    function bit [15:0] in_mask();
      return 16'((32'd1 << inputs) - 1);
    endfunction

    task run();
      forever begin
        sample_point();
        step();
      end
    endtask

    function void reset_state();
      trig_prev = '0;
      halt_prev = 1'b0;
      halt_due.delete();
      upward_due.delete();
      fired_due.delete();
      trig_expect = 1'b0;
      trig_known = 1'b1;
      trig_seen = 1'b0;
    endfunction

    function bit outputs_high();
      return (vif.s_src_ready & in_mask()) != 0 || (vif.s_mon_trig_ack & in_mask()) != 0 ||
             (vif.s_mon_halt & in_mask()) != 0 || vif.s_trig || vif.s_irq || vif.s_pready ||
             vif.s_pslverr;
    endfunction

    function string outputs_text();
      return $sformatf("src_ready %h mon_trig_ack %h mon_halt %h trig %b irq %b pready %b pslverr %b",
                       vif.s_src_ready & in_mask(), vif.s_mon_trig_ack & in_mask(),
                       vif.s_mon_halt & in_mask(), vif.s_trig, vif.s_irq, vif.s_pready,
                       vif.s_pslverr);
    endfunction

    function void step();
      longint k;
      k = vif.edges;

      // RESET
      if (!vif.s_rst_n) begin
        // the first edge in reset may still show the cycle before it
        if (low_edges > 0 && outputs_high())
          error($sformatf("edge %0d: an output is high in reset: %s", k, outputs_text()));
        reset_seen = 1'b1;
        in_reset = 1'b1;
        high_edges = 0;
        low_edges++;
        return;
      end
      low_edges = 0;
      if (!reset_seen) return;
      if (in_reset) begin
        high_edges++;
        if (outputs_high()) error($sformatf("edge %0d: an output is high in reset: %s", k, outputs_text()));
        if (high_edges == 2) begin
          in_reset = 1'b0;
          reset_end = k;
          reset_state();
        end
        return;
      end
      checked_cycles++;

      // OUTPUTS OF CYCLE K
      for (int n = 0; n < inputs; n++) begin
        if (vif.s_mon_trig_ack[n] !== trig_prev[n])
          error($sformatf("edge %0d: mon_trig_ack_o[%0d] %b, expected %b (mon_trig_i[%0d] at the edge before)",
                          k, n, vif.s_mon_trig_ack[n], trig_prev[n], n));
        if (vif.s_mon_halt[n]) halt_pulses[n].push_back(k);
      end
      begin
        bit [15:0] want;
        want = halt_due.exists(k - 1) ? halt_due[k-1] : '0;
        if ((vif.s_mon_halt & in_mask()) !== (want & in_mask()))
          error($sformatf("edge %0d: mon_halt_o %04h, expected %04h (effect edge %0d)", k,
                          vif.s_mon_halt & in_mask(), want & in_mask(), k - 1));
      end
      if (trig_known && vif.s_trig !== trig_expect)
        error($sformatf("edge %0d: trig_o %b, expected %b", k, vif.s_trig, trig_expect));
      if (vif.s_trig && !trig_seen) trig_rises.push_back(k);
      trig_seen = vif.s_trig;

      // EVENTS SAMPLED AT EDGE K
      begin
        fun_masks m;
        bit [15:0] rise;
        bit [15:0] halts;
        bit [3:0] fired;
        bit upward;
        m = masks_at(k);
        rise = vif.s_mon_trig & ~trig_prev & in_mask();
        halts = '0;
        fired = '0;
        upward = 1'b0;
        for (int n = 0; n < inputs; n++) begin
          if (rise[n]) begin
            note_event(n, k, m.channels_of(n));
            fired |= m.channels_of(n);
            if ((m.channels_of(n) & m.upward) != 0) upward = 1'b1;
          end
        end
        if (vif.s_halt && !halt_prev) begin
          note_event(SourceHalt, k, m.channels_of(SourceHalt));
          fired |= m.channels_of(SourceHalt);
        end
        if (rise != 0 || (vif.s_halt && !halt_prev))
          schedule(k + Latency, m.halts_of(fired), upward, fired);
        trig_prev = vif.s_mon_trig & in_mask();
        halt_prev = vif.s_halt;
      end

      // UPWARD PAIR AT EFFECT EDGE K
      begin
        bit fire;
        fire = upward_due.exists(k) && upward_due[k];
        if (vif.s_trig) trig_expect = !vif.s_trig_ack;
        else trig_expect = fire && !vif.s_trig_ack;
        if (fire && (vif.s_trig || vif.s_trig_ack)) merged++;
        if (fired_due.exists(k)) channels_fired |= fired_due[k];
        trig_known = 1'b1;
      end

      // RECORDS TAKEN AT EDGE K
      for (int n = 0; n < inputs; n++) begin
        if (vif.s_src_valid[n] && vif.s_src_ready[n]) begin
          taken[n].push_back(vif.s_src_data[n]);
          taken_edge[n].push_back(k);
        end
      end

      // prune
      if (halt_due.exists(k - 2)) begin
        halt_due.delete(k - 2);
        upward_due.delete(k - 2);
        fired_due.delete(k - 2);
      end
    endfunction
  endclass

  // FOUR-PHASE TRIGGER DRIVER
  // Raises a trigger and completes the handshake, as a monitor does.
  class fun_trig_driver;
    virtual fun_trig_if vif;
    string name;
    int release_max = 2;

    function new(string name, virtual fun_trig_if vif);
      this.name = name;
      this.vif = vif;
    endfunction

    function void init();
      vif.trig = 1'b0;
    endfunction

    // Returns the edge at which the funnel first samples the trigger high.
    task fire(output longint sampled, input int wait_max = 64);
      int waited;
      @(posedge vif.clk);
      #2;
      vif.trig = 1'b1;
      @(posedge vif.clk);
      #1;
      sampled = vif.edges;
      waited = 0;
      while (!vif.s_ack && waited < wait_max) begin
        @(posedge vif.clk);
        #1;
        waited++;
      end
      if (!vif.s_ack) fun_log::error($sformatf("%s: no acknowledge in %0d cycles", name, wait_max));
      repeat ($urandom_range(release_max)) @(posedge vif.clk);
      #1;
      vif.trig = 1'b0;
      waited = 0;
      do begin
        @(posedge vif.clk);
        #1;
        waited++;
      end while (vif.s_ack && waited < wait_max);
      if (vif.s_ack) fun_log::error($sformatf("%s: acknowledge still high %0d cycles after the trigger fell",
                                              name, wait_max));
    endtask
  endclass

  // FOUR-PHASE ACKNOWLEDGE RESPONDER
  class fun_ack_responder;
    virtual fun_trig_if vif;
    int delay_max = 3;

    function new(virtual fun_trig_if vif);
      this.vif = vif;
    endfunction

    function void init();
      vif.ack = 1'b0;
    endfunction

    task run();
      forever begin
        @(posedge vif.clk);
        #1;
        if (!vif.s_trig) continue;
        repeat ($urandom_range(delay_max)) @(posedge vif.clk);
        #1;
        vif.ack = 1'b1;
        do begin
          @(posedge vif.clk);
          #1;
        end while (vif.s_trig);
        vif.ack = 1'b0;
      end
    endtask
  endclass

  // ONE MONITOR ON A FUNNEL INPUT
  // The system test drives every monitor through these calls. Its record
  // stream, trig_ack_i and halt_i belong to the funnel.
  virtual class sys_monitor;
    string name;
    string kind;  // monitors of one kind share one model error count
    int input_no;

    function new(string name, int input_no);
      this.name = name;
      this.input_no = input_no;
    endfunction

    function void error(string msg);
      fun_log::error({name, ": ", msg});
    endfunction

    pure virtual task start();
    // The fault source alone triggers; every monitor streams its records.
    pure virtual task configure(bit fault_source);
    pure virtual task arm();
    pure virtual function void traffic(bit on);
    pure virtual task inject_fault();
    // Its run state and interrupt after the fault, per its own rules.
    pure virtual task check_halted(bit halted);
    // Records its model still expects to leave the monitor.
    pure virtual function bit drained();
    // Its drop counter and its model against the records the funnel took.
    pure virtual task account(input bit [127:0] sent[$], output int dropped);
    // The time of the sample or handshake that made a record.
    pure virtual function longint record_time(bit [127:0] record);
    pure virtual function int model_errors();
  endclass

  // CAPTURE LAYOUT
  // Splits a capture read from its oldest entry and checks START, the
  // capture record, the post count and STOP.
  class fun_capture;
    string name;
    fun_entry_t list[$];
    int start_index = -1;
    int trig_index = -1;
    int stop_index = -1;
    fun_entry_t records[MaxInputs][$];
    fun_entry_t triggers[$];
    int others_after_trig;

    function new(string name);
      this.name = name;
    endfunction

    function void error(string msg);
      fun_log::error({name, ": ", msg});
    endfunction

    function void split(fun_entry_t entries[$]);
      list = entries;
      foreach (list[i]) begin
        fun_entry_t e;
        e = list[i];
        if (e.tag[12:4] != 0) error($sformatf("entry %0d: tag bits 12:4 set, %s", i, entry_text(e)));
        case (kind_of(e))
          KindMonitor: records[input_of(e)].push_back(e);
          KindStart: begin
            if (start_index >= 0) error($sformatf("a second START at entry %0d", i));
            start_index = i;
          end
          KindTrigger: begin
            triggers.push_back(e);
            if (e.rec[73]) begin
              if (trig_index >= 0) error($sformatf("a second capture record at entry %0d", i));
              trig_index = i;
            end
          end
          default: begin
            if (stop_index >= 0) error($sformatf("a second STOP at entry %0d", i));
            stop_index = i;
          end
        endcase
        if (kind_of(e) != KindMonitor && (e.tag[13] || e.tag[3:0] != 0))
          error($sformatf("entry %0d: own record with old or input bits, %s", i, entry_text(e)));
      end
    endfunction

    function void check_start(longint arm_ts, bit [15:0] input_en, int post_count,
                              bit fifo = 1'b0);
      bit [127:0] want;
      if (start_index != 0) begin
        error($sformatf("START at entry %0d, expected 0", start_index));
        return;
      end
      want = '0;
      want[63:0] = arm_ts;
      want[64] = fifo;
      want[95:80] = input_en;
      want[109:96] = 14'(post_count);
      if (list[0].rec !== want)
        error($sformatf("START %032h, expected %032h", list[0].rec, want));
    endfunction

    function void check_trigger(fun_entry_t e, longint sampled_ts, bit [3:0] channels, int source,
                                bit capture, string what);
      bit [127:0] want;
      want = '0;
      want[63:0] = sampled_ts;
      want[67:64] = channels;
      want[72:68] = 5'(source);
      want[73] = capture;
      if (e.rec !== want) error($sformatf("%s: TRIGGER %032h, expected %032h", what, e.rec, want));
    endfunction

    // The capture record's index, the post count and STOP. A wrapped capture
    // has lost its oldest entries, so STOP counts more than the buffer holds.
    function void check_stop(int trig_entry, int post_count, bit [1:0] reason, bit wrapped,
                             longint unsigned entry_count);
      bit [127:0] stop;
      int oldest;  // buffer index of the first entry of the list
      oldest = wrapped ? int'(entry_count % longint'(list.size())) : 0;
      if (stop_index != list.size() - 1) begin
        error($sformatf("STOP at entry %0d of %0d", stop_index, list.size()));
        return;
      end
      if (trig_entry >= 0 && trig_index >= 0 &&
          trig_index != (trig_entry - oldest + list.size()) % list.size())
        error($sformatf("capture record at entry %0d from the oldest, TRIG_ENTRY %0d", trig_index,
                        trig_entry));
      if (reason == StopPost && trig_index < 0) error("no capture record in the buffer");
      if (reason == StopPost && trig_index >= 0 && stop_index - trig_index - 1 != post_count)
        error($sformatf("%0d entries between the capture record and STOP, POST_COUNT %0d",
                        stop_index - trig_index - 1, post_count));
      stop = list[stop_index].rec;
      if (stop[65:64] != reason) error($sformatf("STOP reason %0d, expected %0d", stop[65:64], reason));
      if (stop[127:80] != 48'(entry_count))
        error($sformatf("STOP counts %0d entries, ENTRY_COUNT %0d", stop[127:80], entry_count));
      if (wrapped ? entry_count < list.size() : entry_count != list.size())
        error($sformatf("ENTRY_COUNT %0d with %0d entries in a %s buffer", entry_count, list.size(),
                        wrapped ? "wrapped" : "unwrapped"));
      if (stop[79:66] != 0) error($sformatf("STOP %032h has bits 79:66 set", stop));
    endfunction
  endclass

endpackage
