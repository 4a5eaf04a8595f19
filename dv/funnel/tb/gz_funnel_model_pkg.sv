// Transaction-level reference model of the trace funnel, stepped once a clock edge.
package gz_funnel_model_pkg;

  // BUILD
  // The file lists pick the build; the default one has 8 inputs and 4096 entries.
`ifdef FUNNEL_SMALL
  localparam int TbInputs = 3;
  localparam int TbEntries = 1024;
`else
  localparam int TbInputs = 8;
  localparam int TbEntries = 4096;
`endif
  localparam int MaxInputs = 16;
  localparam int Channels = 4;

  // REGISTER MAP
  localparam bit [11:0] RegId = 12'h000;
  localparam bit [11:0] RegVersion = 12'h004;
  localparam bit [11:0] RegCmd = 12'h008;
  localparam bit [11:0] RegStatus = 12'h00C;
  localparam bit [11:0] RegIrqStatus = 12'h010;
  localparam bit [11:0] RegIrqEnable = 12'h014;
  localparam bit [11:0] RegCaps = 12'h018;
  localparam bit [11:0] RegCtrl = 12'h01C;
  localparam bit [11:0] RegPostCount = 12'h020;
  localparam bit [11:0] RegInputEn = 12'h024;
  localparam bit [11:0] RegWatermark = 12'h028;
  localparam bit [11:0] RegTrigEntry = 12'h02C;
  localparam bit [11:0] RegBufWrptr = 12'h030;
  localparam bit [11:0] RegBufRdptr = 12'h034;
  localparam bit [11:0] RegBufLevel = 12'h038;
  localparam bit [11:0] RegBufData0 = 12'h040;
  localparam bit [11:0] RegBufData1 = 12'h044;
  localparam bit [11:0] RegBufData2 = 12'h048;
  localparam bit [11:0] RegBufData3 = 12'h04C;
  localparam bit [11:0] RegBufTag = 12'h050;
  localparam bit [11:0] RegEntryCountLo = 12'h060;
  localparam bit [11:0] RegEntryCountHi = 12'h064;
  localparam bit [11:0] RegTimestampLo = 12'h068;
  localparam bit [11:0] RegTimestampHi = 12'h06C;
  localparam bit [11:0] RegTrigMerged = 12'h070;
  localparam bit [11:0] RegTrigRecLost = 12'h074;
  localparam bit [11:0] RegEventsHalt = 12'h078;
  localparam bit [11:0] RegEventsPulse = 12'h07C;
  localparam bit [11:0] RegChanIn = 12'h080;
  localparam bit [11:0] RegChanHalt = 12'h090;
  localparam bit [11:0] RegChanOut = 12'h0A0;
  localparam bit [11:0] RegTaken = 12'h100;
  localparam bit [11:0] RegEvents = 12'h180;

  localparam bit [31:0] IdValue = 32'h475A_4655;
  localparam bit [31:0] VersionValue = 32'h0001_0000;

  localparam int CmdArm = 0;
  localparam int CmdDisarm = 1;
  localparam int CmdPulse = 2;
  localparam int CmdClear = 3;

  localparam int IrqStopped = 0;
  localparam int IrqCapture = 1;
  localparam int IrqLevel = 2;
  localparam int IrqRecLost = 3;
  localparam int IrqChannel = 4;

  // RUN STATES, ENTRY KINDS AND SOURCES
  localparam int StDisarmed = 0;
  localparam int StArmed = 1;
  localparam int StPost = 2;
  localparam int StStopped = 3;

  localparam bit [1:0] KindMonitor = 2'd0;
  localparam bit [1:0] KindStart = 2'd1;
  localparam bit [1:0] KindTrigger = 2'd2;
  localparam bit [1:0] KindStop = 2'd3;

  localparam bit [1:0] StopPost = 2'd0;
  localparam bit [1:0] StopDisarm = 2'd1;
  localparam bit [1:0] StopFull = 2'd2;

  localparam int SourceHalt = 16;
  localparam int SourcePulse = 17;
  localparam int Latency = 4;

  // ERROR LOG
  class fun_log;
    static int errors;
    static int printed;
    static int limit = 40;

    static function void error(string msg);
      errors++;
      if (printed < limit) $display("[%0t] TB ERROR: %s", $time, msg);
      else if (printed == limit) $display("[%0t] further errors are counted only", $time);
      printed++;
    endfunction
  endclass

  // FUNCTIONAL COVERAGE
  // Named cover points, counted by the model and the tests.
  class fun_cov;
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

  // ENTRIES AND RECORDS
  typedef struct packed {
    bit [15:0]  tag;
    bit [127:0] rec;
  } fun_entry_t;

  typedef struct packed {
    bit [4:0]  source;
    bit [3:0]  channels;
    bit [63:0] ts;
  } fun_event_t;

  typedef struct {
    bit [127:0] data;
    bit old;
  } fun_skid_t;

  function automatic bit [15:0] make_tag(bit [1:0] kind, bit old, int source);
    return {kind, old, 9'd0, 4'(source)};
  endfunction

  function automatic fun_entry_t trigger_entry(fun_event_t e, bit capture);
    fun_entry_t entry;
    entry.tag = make_tag(KindTrigger, 1'b0, 0);
    entry.rec = '0;
    entry.rec[63:0] = e.ts;
    entry.rec[67:64] = e.channels;
    entry.rec[72:68] = e.source;
    entry.rec[73] = capture;
    return entry;
  endfunction

  function automatic string entry_text(fun_entry_t e);
    case (e.tag[15:14])
      KindStart: return $sformatf("START ts %0d mode %0d stop_full %0d en %04h post %0d",
                                  e.rec[63:0], e.rec[64], e.rec[65], e.rec[95:80], e.rec[109:96]);
      KindTrigger: return $sformatf("TRIGGER ts %0d chan %01h src %0d capture %0d",
                                    e.rec[63:0], e.rec[67:64], e.rec[72:68], e.rec[73]);
      KindStop: return $sformatf("STOP ts %0d reason %0d entries %0d", e.rec[63:0],
                                 e.rec[65:64], e.rec[127:80]);
      default: return $sformatf("record in %0d old %0d data %032h", e.tag[3:0], e.tag[13], e.rec);
    endcase
  endfunction

  // EVENTS OF ONE SAMPLING EDGE
  // Routed at the sampling edge, applied 4 edges later.
  class fun_fire;
    longint unsigned effect;  // timestamp of the effect edge
    fun_event_t events[$];    // in source order
    bit [3:0] chans;
    bit [15:0] halt;
    int capture_index;        // event whose record is the capture record, -1 for none
    bit upward;
  endclass

  // ONE CYCLE AT THE PINS
  typedef struct {
    longint edge_no;
    bit rst_n;
    bit [15:0] src_valid;
    bit [15:0] src_ready;
    bit [15:0][127:0] src_data;
    bit [15:0] mon_trig;
    bit [15:0] mon_trig_ack;
    bit [15:0] mon_halt;
    bit trig;
    bit trig_ack;
    bit halt;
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
  } fun_sample_t;

  // PREDICTED OUTPUTS OF ONE CYCLE
  typedef struct {
    bit known;
    bit in_reset;
    bit [15:0] src_ready;
    bit [15:0] ack;
    bit [15:0] halt;
    bit trig;
    bit irq;
    bit access;
    bit pready;
    bit pslverr;
    bit check_rdata;
    bit [31:0] prdata;
  } fun_expect_t;

  // SATURATING COUNTS
  function automatic bit [31:0] sat32(bit [31:0] a, int b);
    longint unsigned sum;
    sum = longint'(a) + longint'(b);
    return (sum > 64'hFFFF_FFFF) ? 32'hFFFF_FFFF : 32'(sum);
  endfunction

  function automatic bit [47:0] sat48(bit [47:0] a, int b);
    longint unsigned sum;
    sum = longint'(a) + longint'(b);
    return (sum > 64'hFFFF_FFFF_FFFF) ? 48'hFFFF_FFFF_FFFF : 48'(sum);
  endfunction

  function automatic bit [31:0] strobe_mask(bit [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  function automatic bit [31:0] merge(bit [31:0] old, bit [31:0] data, bit [3:0] strb);
    bit [31:0] mask;
    mask = strobe_mask(strb);
    return (data & mask) | (old & ~mask);
  endfunction

  // MODEL
  class fun_model;
    int inputs;
    int entries;
    int log_entries;
    int queue_depth;
    bit [15:0] input_mask;

    // reset
    bit known;      // a reset has been seen
    bit active;     // out of reset in the current cycle
    int sync;
    longint reset_end_edge;
    longint unsigned ts;

    // shadow and applied configuration
    bit [1:0] ctrl;
    bit [13:0] post_shadow;
    bit [16:0] chan_in_shadow[Channels];
    bit [15:0] chan_halt_shadow[Channels];
    bit [11:0] chan_out_shadow;
    bit fifo;
    bit stop_full;
    bit [13:0] post_count;
    bit [16:0] chan_in[Channels];
    bit [15:0] chan_halt[Channels];
    bit [3:0] cap_mask;
    bit [3:0] up_mask;

    // live registers
    bit [15:0] input_en;
    bit [14:0] watermark;
    bit [7:0] irq_en;
    bit [7:0] irq_status;

    // capture
    int state;
    bit wrapped;
    bit [1:0] reason;
    int wrptr;
    int rdptr;
    int level;
    bit trig_valid;
    int trig_entry;
    longint unsigned entry_count;
    int granted_level;
    longint unsigned granted_count;
    bit cap_granted;
    int post_done;
    bit start_pending;
    fun_entry_t start_entry;
    bit cap_pending;
    fun_entry_t cap_entry;
    bit stop_pending;
    longint unsigned stop_ts;
    bit [1:0] stop_reason;
    bit write_pending;
    fun_entry_t write_entry;
    bit [1:0] write_kind;
    bit write_capture;
    fun_entry_t buffer[];

    // merge
    fun_skid_t skid[MaxInputs][$];
    fun_event_t queue[$];
    int rr_last;

    // counters
    bit [47:0] taken[MaxInputs];
    bit [31:0] events[MaxInputs];
    bit [31:0] events_halt;
    bit [31:0] events_pulse;
    bit [31:0] merged;
    bit [31:0] rec_lost;
    bit [31:0] hold_hi;
    fun_entry_t holding;

    // cross-trigger matrix
    bit [15:0] trig_prev;
    bit halt_prev;
    fun_fire pipe[$];

    // registered outputs
    bit [15:0] ready_q;
    bit [15:0] ack_q;
    bit [15:0] halt_q;
    bit trig_q;

    // APB and fetch
    bit apb_wait;       // the last cycle was an access cycle without pready
    bit apb_done;       // a transfer completed in the last cycle
    int fetch_phase;    // 0 idle, 1 bank read due, 2 bank read delayed, 3 load due, 4 done
    int fetch_index;
    fun_entry_t fetch_data;
    int fetch_waits;

    // the current cycle, from expect_cycle
    bit cur_access;
    bit cur_first;
    bit cur_err;
    bit cur_fetch;
    bit [31:0] cur_rdata;

    // observations for the tests
    longint unsigned arm_ts;
    longint unsigned stop_edge_ts;
    longint unsigned capture_ts;
    int captures;
    int stops;
    longint unsigned writes;
    int last_fetch_waits;
    int max_fetch_waits;
    int fetches;
    int fetch_waits_hist[8];
    longint unsigned ordinary_grants;
    int grant_log[$];     // requester of each grant while logging, -1 START, -2 capture, -3 STOP
    bit log_grants;
    int effects_halt;     // effect edges that pulsed mon_halt_o
    int effects_trig;     // effect edges that raised trig_o
    int effects_capture;  // capture triggers
    int effect_events;    // events applied
    int effect_events_running;  // events applied with ARMED or POST before the edge
    int max_queue;

    function new(int inputs, int entries);
      this.inputs = inputs;
      this.entries = entries;
      log_entries = $clog2(entries);
      queue_depth = inputs + 4;
      input_mask = 16'((32'd1 << inputs) - 1);
      buffer = new[entries];
      foreach (buffer[i]) buffer[i] = '0;
      known = 1'b0;
      active = 1'b0;
      sync = 0;
      clear_state();
    endfunction

    // RESET VALUES
    function void clear_state();
      ctrl = '0;
      post_shadow = '0;
      chan_out_shadow = '0;
      for (int c = 0; c < Channels; c++) begin
        chan_in_shadow[c] = '0;
        chan_halt_shadow[c] = '0;
        chan_in[c] = '0;
        chan_halt[c] = '0;
      end
      fifo = 1'b0;
      stop_full = 1'b0;
      post_count = '0;
      cap_mask = '0;
      up_mask = '0;
      input_en = input_mask;
      watermark = '0;
      irq_en = '0;
      irq_status = '0;
      state = StDisarmed;
      wrapped = 1'b0;
      reason = '0;
      wrptr = 0;
      rdptr = 0;
      level = 0;
      trig_valid = 1'b0;
      trig_entry = 0;
      entry_count = 0;
      granted_level = 0;
      granted_count = 0;
      cap_granted = 1'b0;
      post_done = 0;
      start_pending = 1'b0;
      cap_pending = 1'b0;
      stop_pending = 1'b0;
      write_pending = 1'b0;
      for (int n = 0; n < MaxInputs; n++) begin
        skid[n].delete();
        taken[n] = '0;
        events[n] = '0;
      end
      queue.delete();
      rr_last = inputs;
      events_halt = '0;
      events_pulse = '0;
      merged = '0;
      rec_lost = '0;
      hold_hi = '0;
      holding = '0;
      trig_prev = '0;
      halt_prev = 1'b0;
      pipe.delete();
      ready_q = '0;
      ack_q = '0;
      halt_q = '0;
      trig_q = 1'b0;
      apb_wait = 1'b0;
      apb_done = 1'b0;
      fetch_phase = 0;
      ts = 0;
    endfunction

    // DERIVED STATUS
    function bit running();
      return state == StArmed || state == StPost;
    endfunction

    function bit busy();
      return start_pending || cap_pending || stop_pending;
    endfunction

    function int kept();
      return cap_granted ? 1 : 2;
    endfunction

    function bit [31:0] status_word();
      return {24'd0, reason, stop_full, fifo, busy(), wrapped, 2'(state)};
    endfunction

    function int skid_count(int n);
      return skid[n].size();
    endfunction

    // REGISTER DECODE
    function bit listed(bit [11:0] addr);
      if (addr inside {RegId, RegVersion, RegCmd, RegStatus, RegIrqStatus, RegIrqEnable, RegCaps,
                       RegCtrl, RegPostCount, RegInputEn, RegWatermark, RegTrigEntry, RegBufWrptr,
                       RegBufRdptr, RegBufLevel, RegBufData0, RegBufData1, RegBufData2,
                       RegBufData3, RegBufTag, RegEntryCountLo, RegEntryCountHi, RegTimestampLo,
                       RegTimestampHi, RegTrigMerged, RegTrigRecLost, RegEventsHalt,
                       RegEventsPulse, RegChanOut})
        return 1'b1;
      if (addr >= RegChanIn && addr < RegChanIn + 16) return 1'b1;
      if (addr >= RegChanHalt && addr < RegChanHalt + 16) return 1'b1;
      if (addr >= RegTaken && addr < RegTaken + 12'(8 * inputs)) return 1'b1;
      if (addr >= RegEvents && addr < RegEvents + 12'(4 * inputs)) return 1'b1;
      return 1'b0;
    endfunction

    function bit writable(bit [11:0] addr);
      if (addr inside {RegCmd, RegIrqStatus, RegIrqEnable, RegCtrl, RegPostCount, RegInputEn,
                       RegWatermark, RegBufRdptr, RegChanOut})
        return 1'b1;
      if (addr >= RegChanIn && addr < RegChanIn + 16) return 1'b1;
      if (addr >= RegChanHalt && addr < RegChanHalt + 16) return 1'b1;
      return 1'b0;
    endfunction

    function bit [31:0] read_value(bit [11:0] addr);
      int index;
      case (addr)
        RegId: return IdValue;
        RegVersion: return VersionValue;
        RegCmd: return '0;
        RegStatus: return status_word();
        RegIrqStatus: return 32'(irq_status);
        RegIrqEnable: return 32'(irq_en);
        RegCaps: return 32'(inputs) | (32'(log_entries) << 8);
        RegCtrl: return 32'(ctrl);
        RegPostCount: return 32'(post_shadow);
        RegInputEn: return 32'(input_en & input_mask);
        RegWatermark: return 32'(watermark);
        RegTrigEntry: return {trig_valid, 17'd0, 14'(trig_entry)};
        RegBufWrptr: return 32'(wrptr);
        RegBufRdptr: return 32'(rdptr);
        RegBufLevel: return 32'(level);
        RegBufData0: return holding.rec[31:0];
        RegBufData1: return holding.rec[63:32];
        RegBufData2: return holding.rec[95:64];
        RegBufData3: return holding.rec[127:96];
        RegBufTag: return 32'(holding.tag);
        RegEntryCountLo: return entry_count[31:0];
        RegEntryCountHi: return hold_hi;
        RegTimestampLo: return ts[31:0];
        RegTimestampHi: return hold_hi;
        RegTrigMerged: return merged;
        RegTrigRecLost: return rec_lost;
        RegEventsHalt: return events_halt;
        RegEventsPulse: return events_pulse;
        RegChanOut: return {20'd0, chan_out_shadow};
        default: ;
      endcase
      if (addr >= RegChanIn && addr < RegChanIn + 16)
        return 32'(chan_in_shadow[(addr - RegChanIn) >> 2]);
      if (addr >= RegChanHalt && addr < RegChanHalt + 16)
        return 32'(chan_halt_shadow[(addr - RegChanHalt) >> 2]);
      if (addr >= RegTaken && addr < RegTaken + 12'(8 * inputs)) begin
        index = (addr - RegTaken) >> 3;
        return addr[2] ? hold_hi : taken[index][31:0];
      end
      if (addr >= RegEvents && addr < RegEvents + 12'(4 * inputs))
        return events[(addr - RegEvents) >> 2];
      return '0;
    endfunction

    function bit fetch_refused();
      if (fifo) return level == 0;
      return !wrapped && !(rdptr < wrptr);
    endfunction

    // Refusal of a write; the value checks use the word after the strobes.
    function bit write_refused(bit [11:0] addr, bit [31:0] wdata, bit [3:0] strb);
      bit [31:0] word;
      if (!listed(addr) || !writable(addr)) return 1'b1;
      case (addr)
        RegCmd: begin
          word = wdata & strobe_mask(strb);
          if ((word & ~32'h0000_0F0F) != 0) return 1'b1;
          if ($countones(word[3:0]) != 1) return 1'b1;
          if (word[CmdArm]) return !(state == StDisarmed || state == StStopped) || busy();
          if (word[CmdDisarm]) return !running();
          return 1'b0;
        end
        RegBufRdptr: begin
          word = merge(32'(rdptr), wdata, strb);
          return fifo || word >= 32'(entries);
        end
        RegPostCount: begin
          word = merge(32'(post_shadow), wdata, strb);
          return word > 32'(entries - 2);
        end
        default: return 1'b0;
      endcase
    endfunction

    // OUTPUTS OF THE CURRENT CYCLE
    // Called once a cycle before step(); keeps the decode of the APB access.
    function fun_expect_t expect_cycle(fun_sample_t s);
      fun_expect_t e;
      bit [11:0] addr;
      e.known = known;
      e.in_reset = !s.rst_n || !active;
      e.src_ready = ready_q;
      e.ack = ack_q;
      e.halt = halt_q;
      e.trig = trig_q;
      e.irq = (irq_status & irq_en) != 0;
      e.access = s.psel && s.penable;
      e.pready = 1'b0;
      e.pslverr = 1'b0;
      e.check_rdata = 1'b0;
      e.prdata = '0;
      cur_access = 1'b0;
      cur_first = 1'b0;
      cur_err = 1'b0;
      cur_fetch = 1'b0;
      cur_rdata = '0;
      if (!e.known || e.in_reset) begin
        e.src_ready = '0;
        e.ack = '0;
        e.halt = '0;
        e.trig = 1'b0;
        e.irq = 1'b0;
        return e;
      end
      if (!e.access) return e;
      cur_access = 1'b1;
      addr = {s.paddr[11:2], 2'b00};
      if (!apb_wait) begin
        cur_first = 1'b1;
        if (!s.pwrite && addr == RegBufData0) begin
          if (fetch_refused()) begin
            e.pready = 1'b1;
            e.pslverr = 1'b1;
            cur_err = 1'b1;
          end else cur_fetch = 1'b1;
        end else if (s.pwrite) begin
          e.pready = 1'b1;
          cur_err = write_refused(addr, s.pwdata, s.pstrb);
          e.pslverr = cur_err;
        end else begin
          e.pready = 1'b1;
          cur_err = !listed(addr);
          e.pslverr = cur_err;
          cur_rdata = read_value(addr);
          e.check_rdata = !cur_err;
          e.prdata = cur_rdata;
        end
      end else begin
        // wait states only on fetches
        e.pready = (fetch_phase == 4) || (fetch_phase == 0);
        if (fetch_phase == 4 && !s.pwrite) begin
          cur_rdata = holding.rec[31:0];
          e.check_rdata = 1'b1;
          e.prdata = cur_rdata;
        end
      end
      return e;
    endfunction

    // ONE RISING EDGE
    function void step(fun_sample_t s);
      // state before the edge
      int state0;
      int queue0;
      int granted0;
      bit cap_granted0;
      bit start0;
      bit cap0;
      bit stop0;
      bit write0;
      fun_entry_t write_entry0;
      bit [1:0] write_kind0;
      bit write_capture0;
      int wrptr0;
      bit [15:0] input_en0;
      bit [14:0] watermark0;
      bit trig0;
      int skid0[MaxInputs];

      // this edge
      bit complete;
      bit write;
      bit read;
      bit [11:0] addr;
      bit [31:0] word;
      bit cmd_arm;
      bit cmd_disarm;
      bit cmd_pulse;
      bit cmd_clear;
      bit [3:0] pulse_chans;
      bit [7:0] irq_set;
      bit [7:0] irq_clear;
      int lost;
      bit popped;
      fun_fire fire;
      fun_fire effect;
      bit capture_now;
      fun_entry_t capture_record;
      int grant;          // requester, or -1 START, -2 capture, -3 STOP, -4 none
      fun_entry_t granted;
      bit post_reached;
      bit full_stop;
      bit do_stop;
      int taken_inc[MaxInputs];
      int event_inc[MaxInputs];
      int halt_inc;
      int pulse_inc;
      int merged_inc;
      bit [15:0] taken_now;

      // RESET
      if (!s.rst_n) begin
        if (!known) $display("[%0t] model: first reset", $time);
        known = 1'b1;
        active = 1'b0;
        sync = 0;
        clear_state();
        return;
      end
      if (!known) return;
      if (!active) begin
        sync++;
        if (sync >= 2) begin
          active = 1'b1;
          reset_end_edge = s.edge_no;
          clear_state();
        end
        return;
      end

      state0 = state;
      queue0 = queue.size();
      granted0 = granted_level;
      cap_granted0 = cap_granted;
      start0 = start_pending;
      cap0 = cap_pending;
      stop0 = stop_pending;
      write0 = write_pending;
      write_entry0 = write_entry;
      write_kind0 = write_kind;
      write_capture0 = write_capture;
      wrptr0 = wrptr;
      input_en0 = input_en;
      trig0 = trig_q;
      for (int n = 0; n < MaxInputs; n++) begin
        skid0[n] = skid[n].size();
        taken_inc[n] = 0;
        event_inc[n] = 0;
      end
      halt_inc = 0;
      pulse_inc = 0;
      merged_inc = 0;
      irq_set = '0;
      irq_clear = '0;
      lost = 0;
      popped = 1'b0;

      // APB TRANSFER
      // The design's pready decides completion, so one wrong wait state does
      // not shift every later check; the mismatch itself is reported.
      complete = s.psel && s.penable && s.pready;
      write = complete && s.pwrite && !cur_err;
      read = complete && !s.pwrite && !cur_err;
      addr = {s.paddr[11:2], 2'b00};
      cmd_arm = 1'b0;
      cmd_disarm = 1'b0;
      cmd_pulse = 1'b0;
      cmd_clear = 1'b0;
      pulse_chans = '0;
      if (write && addr == RegCmd) begin
        word = s.pwdata & strobe_mask(s.pstrb);
        cmd_arm = word[CmdArm];
        cmd_disarm = word[CmdDisarm];
        cmd_pulse = word[CmdPulse];
        cmd_clear = word[CmdClear];
        pulse_chans = word[11:8];
      end
      if (complete && cur_err) fun_cov::hit("apb_slverr");
      if (apb_done && s.psel && !s.penable) fun_cov::hit("apb_back_to_back");
      apb_done = complete;
      if (complete && s.pwrite && addr == RegCmd && cur_err && state0 != StArmed &&
          state0 != StPost && busy() && ((s.pwdata & strobe_mask(s.pstrb)) == 32'd1))
        fun_cov::hit("arm_refused_busy");

      // FETCH
      if (cur_fetch) begin
        fetch_index = rdptr;
        rdptr = (rdptr + 1) % entries;
        fetch_phase = 1;
        fetch_waits = 1;
      end else if (fetch_phase == 1) begin
        fetch_waits++;
        if (write0 && (wrptr0 % 2) == (fetch_index % 2)) begin
          fetch_phase = 2;
          fun_cov::hit("fetch_bank_wait");
        end else begin
          fetch_data = buffer[fetch_index];
          fetch_phase = 3;
        end
      end else if (fetch_phase == 2) begin
        fetch_waits++;
        fetch_data = buffer[fetch_index];
        fetch_phase = 3;
      end else if (fetch_phase == 3) begin
        fetch_waits++;
        holding = fetch_data;
        if (fifo) begin
          level--;
          granted_level--;
          popped = 1'b1;
        end
        fetch_phase = 4;
      end
      if (complete && fetch_phase == 4) begin
        fetch_phase = 0;
        last_fetch_waits = fetch_waits;
        if (fetch_waits > max_fetch_waits) max_fetch_waits = fetch_waits;
        fetches++;
        fetch_waits_hist[fetch_waits > 7 ? 7 : fetch_waits]++;
      end else if (complete && fetch_phase != 0 && !cur_fetch) begin
        fun_log::error("model: a fetch completed before its data was loaded");
        fetch_phase = 0;
      end

      // EVENTS SAMPLED AT THIS EDGE
      // An ARM at this edge applies its masks to these events.
      begin
        bit [16:0] cin[Channels];
        bit [15:0] chalt[Channels];
        bit [3:0] cap_m;
        bit [3:0] up_m;
        bit [15:0] rises;
        bit halt_rise;
        for (int c = 0; c < Channels; c++) begin
          cin[c] = cmd_arm ? chan_in_shadow[c] : chan_in[c];
          chalt[c] = cmd_arm ? chan_halt_shadow[c] : chan_halt[c];
        end
        cap_m = cmd_arm ? chan_out_shadow[3:0] : cap_mask;
        up_m = cmd_arm ? chan_out_shadow[11:8] : up_mask;
        rises = s.mon_trig & ~trig_prev & input_mask;
        halt_rise = s.halt && !halt_prev;
        if (rises != 0 || halt_rise || cmd_pulse) begin
          fire = new();
          fire.effect = ts + Latency;
          fire.chans = '0;
          fire.halt = '0;
          fire.capture_index = -1;
          fire.upward = 1'b0;
          for (int source = 0; source < 18; source++) begin
            fun_event_t e;
            bit present;
            present = 1'b0;
            e.source = 5'(source);
            e.ts = ts;
            e.channels = '0;
            if (source < inputs && rises[source]) begin
              present = 1'b1;
              for (int c = 0; c < Channels; c++) e.channels[c] = cin[c][source];
            end else if (source == SourceHalt && halt_rise) begin
              present = 1'b1;
              for (int c = 0; c < Channels; c++) e.channels[c] = cin[c][16];
            end else if (source == SourcePulse && cmd_pulse) begin
              present = 1'b1;
              e.channels = pulse_chans;
            end
            if (!present) continue;
            fire.chans |= e.channels;
            if (fire.capture_index < 0 && (e.channels & cap_m) != 0)
              fire.capture_index = fire.events.size();
            if (source != SourceHalt && (e.channels & up_m) != 0) fire.upward = 1'b1;
            fire.events.push_back(e);
          end
          for (int c = 0; c < Channels; c++) if (fire.chans[c]) fire.halt |= chalt[c];
          fire.halt &= input_mask;
          pipe.push_back(fire);
          if ($countones(rises) == inputs) fun_cov::hit("trig_all_inputs_one_edge");
          if ($countones(rises) > 1) fun_cov::hit("trig_several_one_edge");
          if (halt_rise) fun_cov::hit("event_halt");
          if (cmd_arm) fun_cov::hit("event_at_arm_edge");
          if (cmd_pulse) fun_cov::hit("event_pulse");
          if ($countones(rises) == inputs && halt_rise && cmd_pulse) fun_cov::hit("event_every_source");
        end
        trig_prev = s.mon_trig & input_mask;
        halt_prev = s.halt;
        ack_q = s.mon_trig & input_mask;
      end

      // EFFECT EDGE
      effect = null;
      if (pipe.size() != 0 && pipe[0].effect == ts) effect = pipe.pop_front();
      capture_now = 1'b0;
      halt_q = '0;
      if (trig_q && s.trig_ack) trig_q = 1'b0;
      if (effect != null) begin
        halt_q = effect.halt;
        if (effect.halt != 0) effects_halt++;
        irq_set[IrqChannel+:4] |= effect.chans;
        foreach (effect.events[i]) begin
          int source;
          source = effect.events[i].source;
          if (source == SourceHalt) halt_inc++;
          else if (source == SourcePulse) pulse_inc++;
          else event_inc[source]++;
        end
        effect_events += effect.events.size();
        if (effect.upward) begin
          if (!trig0 && !s.trig_ack) begin
            trig_q = 1'b1;
            effects_trig++;
            fun_cov::hit("trig_raised");
          end else begin
            merged_inc++;
            fun_cov::hit("trig_merged");
            if (trig0 && s.trig_ack) fun_cov::hit("trig_merged_at_fall");
          end
        end
        if (effect.capture_index >= 0 && state0 == StArmed) begin
          capture_now = 1'b1;
          capture_record = trigger_entry(effect.events[effect.capture_index], 1'b1);
          effects_capture++;
        end
        if (state0 == StArmed || state0 == StPost) begin
          int free;
          int queued;
          effect_events_running += effect.events.size();
          free = queue_depth - queue0;
          queued = 0;
          foreach (effect.events[i]) begin
            if (capture_now && i == effect.capture_index) continue;
            if (queued < free) begin
              queue.push_back(effect.events[i]);
              queued++;
            end else lost++;
          end
          if (lost != 0) fun_cov::hit("trig_rec_lost_full_queue");
        end
      end

      // GRANT
      grant = -4;
      if (start0) begin
        grant = -1;
        granted = start_entry;
        start_pending = 1'b0;
        fun_cov::hit("grant_start");
      end else if (cap0) begin
        grant = -2;
        granted = cap_entry;
        cap_pending = 1'b0;
        cap_granted = 1'b1;
        fun_cov::hit("grant_capture");
        if (queue0 != 0) fun_cov::hit("capture_ahead_of_queue");
      end else if (stop0) begin
        grant = -3;
        granted.tag = make_tag(KindStop, 1'b0, 0);
        granted.rec = '0;
        granted.rec[63:0] = stop_ts;
        granted.rec[65:64] = stop_reason;
        granted.rec[127:80] = 48'(granted_count + 1);
        stop_pending = 1'b0;
        fun_cov::hit("grant_stop");
        if (stop_reason == StopFull && popped) fun_cov::hit("grant_stop_full_at_pop");
      end else if ((state0 == StArmed || state0 == StPost) &&
                   (!fifo || granted0 + (cap_granted0 ? 1 : 2) < entries)) begin
        for (int i = 1; i <= inputs + 1; i++) begin
          int r;
          r = (rr_last + i) % (inputs + 1);
          if (r < inputs ? skid0[r] != 0 : queue0 != 0) begin
            grant = r;
            break;
          end
        end
        if (grant >= 0) begin
          rr_last = grant;
          ordinary_grants++;
          if (grant < inputs) begin
            fun_skid_t item;
            item = skid[grant].pop_front();
            granted.tag = make_tag(KindMonitor, item.old, grant);
            granted.rec = item.data;
            taken_inc[grant] = 1;
            if (item.old) fun_cov::hit("grant_old_record");
          end else begin
            granted = trigger_entry(queue.pop_front(), 1'b0);
            fun_cov::hit("grant_queue");
          end
        end
      end else if ((state0 == StArmed || state0 == StPost) && fifo) begin
        fun_cov::hit("fifo_no_room");
      end
      write_pending = grant != -4;
      if (write_pending) begin
        write_entry = granted;
        write_kind = granted.tag[15:14];
        write_capture = grant == -2;
        granted_count++;
        granted_level++;
        if (log_grants) grant_log.push_back(grant);
      end

      // STOP
      post_reached = 1'b0;
      if (state0 == StPost) begin
        if (grant == -2 && post_count == 0) post_reached = 1'b1;
        if (grant >= 0 && cap_granted0) begin
          post_done++;
          if (post_done == int'(post_count)) post_reached = 1'b1;
        end
      end
      full_stop = (state0 == StArmed || state0 == StPost) && fifo && stop_full &&
                  granted_level + (cap_granted ? 1 : 2) >= entries;
      do_stop = (cmd_disarm && (state0 == StArmed || state0 == StPost)) || post_reached || full_stop;
      if (do_stop) begin
        state = StStopped;
        stop_pending = 1'b1;
        stop_ts = ts;
        stop_edge_ts = ts;
        stop_reason = cmd_disarm ? StopDisarm : post_reached ? StopPost : StopFull;
        reason = stop_reason;
        stops++;
        case (stop_reason)
          StopDisarm: fun_cov::hit("stop_disarm");
          StopPost: fun_cov::hit(post_count == 0 ? "stop_post_zero" : "stop_post");
          default: fun_cov::hit("stop_full");
        endcase
        if (cmd_disarm && (post_reached || full_stop)) fun_cov::hit("stop_reasons_meet");
        if (capture_now) fun_cov::hit(cmd_disarm ? "capture_at_disarm" : "capture_at_full");
        if (grant >= 0) fun_cov::hit("grant_at_stop_edge");
      end else if (capture_now) begin
        state = StPost;
        post_done = 0;
      end
      if (capture_now) begin
        cap_pending = 1'b1;
        cap_entry = capture_record;
        irq_set[IrqCapture] = 1'b1;
        capture_ts = ts;
        captures++;
        if (start0) fun_cov::hit("capture_at_start_grant");
      end

      // WRITE
      if (write0) begin
        buffer[wrptr0] = write_entry0;
        if (wrptr0 == entries - 1) begin
          if (!wrapped) fun_cov::hit("wrap");
          wrapped = 1'b1;
        end
        wrptr = (wrptr0 + 1) % entries;
        if (fifo) level++;
        else if (level < entries) level++;
        entry_count++;
        writes++;
        if (write_capture0) begin
          trig_valid = 1'b1;
          trig_entry = wrptr0;
        end
        if (write_kind0 == KindStop) irq_set[IrqStopped] = 1'b1;
      end

      // QUEUE
      // A record queued at this edge is never the one granted at it.
      if (state0 == StDisarmed || state0 == StStopped) begin
        if (queue.size() != 0) fun_cov::hit("trig_rec_lost_emptied");
        lost += queue.size();
        queue.delete();
      end
      if (lost != 0) irq_set[IrqRecLost] = 1'b1;
      if (queue.size() > max_queue) max_queue = queue.size();

      // SKID BUFFERS
      taken_now = s.src_valid & s.src_ready & input_mask;
      if (cmd_arm)
        for (int n = 0; n < inputs; n++)
          for (int i = 0; i < skid[n].size(); i++) skid[n][i].old = 1'b1;
      for (int n = 0; n < inputs; n++) begin
        if (taken_now[n]) begin
          fun_skid_t item;
          item.data = s.src_data[n];
          item.old = 1'b0;
          skid[n].push_back(item);
          if (skid[n].size() > 2) begin
            fun_log::error($sformatf("model: input %0d took a record into a full skid buffer", n));
            void'(skid[n].pop_back());
          end
          if (skid[n].size() == 2) fun_cov::hit("skid_full");
        end
        ready_q[n] = (state0 == StArmed || state0 == StPost) && input_en0[n] && skid[n].size() <= 1;
      end

      // REGISTER WRITES
      watermark0 = watermark;
      if (write) begin
        case (addr)
          RegIrqStatus: irq_clear = 8'(s.pwdata & strobe_mask(s.pstrb));
          RegIrqEnable: irq_en = 8'(merge(32'(irq_en), s.pwdata, s.pstrb));
          RegCtrl: ctrl = 2'(merge(32'(ctrl), s.pwdata, s.pstrb));
          RegPostCount: post_shadow = 14'(merge(32'(post_shadow), s.pwdata, s.pstrb));
          RegInputEn: input_en = 16'(merge(32'(input_en), s.pwdata, s.pstrb)) & input_mask;
          RegWatermark: watermark = 15'(merge(32'(watermark), s.pwdata, s.pstrb));
          RegBufRdptr: begin
            rdptr = int'(merge(32'(rdptr), s.pwdata, s.pstrb));
            fun_cov::hit("rdptr_write");
          end
          RegChanOut: chan_out_shadow = 12'(merge(32'(chan_out_shadow), s.pwdata, s.pstrb)) & 12'hF0F;
          default: begin
            if (addr >= RegChanIn && addr < RegChanIn + 16) begin
              int c;
              c = (addr - RegChanIn) >> 2;
              chan_in_shadow[c] = 17'(merge(32'(chan_in_shadow[c]), s.pwdata, s.pstrb)) &
                                  {1'b1, input_mask};
            end
            if (addr >= RegChanHalt && addr < RegChanHalt + 16) begin
              int c;
              c = (addr - RegChanHalt) >> 2;
              chan_halt_shadow[c] = 16'(merge(32'(chan_halt_shadow[c]), s.pwdata, s.pstrb)) &
                                    input_mask;
            end
          end
        endcase
      end
      if (read) begin
        if (addr == RegEntryCountLo) hold_hi = 32'(entry_count[47:32]);
        if (addr == RegTimestampLo) hold_hi = ts[63:32];
        if (addr >= RegTaken && addr < RegTaken + 12'(8 * inputs) && !addr[2])
          hold_hi = 32'(taken[(addr - RegTaken) >> 3][47:32]);
      end

      // ARM
      if (cmd_arm) begin
        state = StArmed;
        fifo = ctrl[0];
        stop_full = ctrl[1];
        post_count = post_shadow;
        for (int c = 0; c < Channels; c++) begin
          chan_in[c] = chan_in_shadow[c];
          chan_halt[c] = chan_halt_shadow[c];
        end
        cap_mask = chan_out_shadow[3:0];
        up_mask = chan_out_shadow[11:8];
        if (write0) fun_cov::hit("arm_at_stop_write");
        wrptr = 0;
        rdptr = 0;
        level = 0;
        wrapped = 1'b0;
        trig_valid = 1'b0;
        trig_entry = 0;
        entry_count = 0;
        granted_level = 0;
        granted_count = 0;
        cap_granted = 1'b0;
        post_done = 0;
        rr_last = inputs;
        start_pending = 1'b1;
        start_entry.tag = make_tag(KindStart, 1'b0, 0);
        start_entry.rec = '0;
        start_entry.rec[63:0] = ts;
        start_entry.rec[64] = ctrl[0];
        start_entry.rec[65] = ctrl[1];
        start_entry.rec[95:80] = input_en0;
        start_entry.rec[109:96] = post_shadow;
        arm_ts = ts;
        fun_cov::hit(ctrl[0] ? "arm_fifo" : "arm_circular");
        if (ctrl[0] && ctrl[1]) fun_cov::hit("arm_fifo_stop_full");
        for (int n = 0; n < inputs; n++) if (skid[n].size() != 0) fun_cov::hit("arm_with_old_records");
      end

      // COUNTERS
      for (int n = 0; n < inputs; n++) begin
        taken[n] = sat48(taken[n], taken_inc[n]);
        events[n] = sat32(events[n], event_inc[n]);
      end
      events_halt = sat32(events_halt, halt_inc);
      events_pulse = sat32(events_pulse, pulse_inc);
      merged = sat32(merged, merged_inc);
      rec_lost = sat32(rec_lost, lost);
      if (cmd_clear) begin
        int counts;
        counts = lost + merged_inc + halt_inc + pulse_inc;
        for (int n = 0; n < inputs; n++) counts += taken_inc[n] + event_inc[n];
        if (counts != 0) fun_cov::hit("clear_with_count");
        for (int n = 0; n < MaxInputs; n++) begin
          taken[n] = '0;
          events[n] = '0;
        end
        events_halt = '0;
        events_pulse = '0;
        merged = '0;
        rec_lost = '0;
      end

      // INTERRUPT
      if (fifo && level > int'(watermark0)) begin
        if (!irq_status[IrqLevel]) fun_cov::hit("irq_level");
        irq_set[IrqLevel] = 1'b1;
      end
      if ((irq_set & irq_clear) != 0) fun_cov::hit("irq_set_beats_clear");
      irq_status = (irq_status & ~irq_clear) | irq_set;

      // APB WAIT AND TIME
      apb_wait = s.psel && s.penable && !s.pready;
      ts++;
    endfunction

    // CAPTURE CONTENTS
    // Entries of the current capture in buffer order, oldest first, as
    // software reads them after the stop.
    function void capture_entries(ref fun_entry_t list[$]);
      int first;
      int count;
      list.delete();
      if (fifo) begin
        first = (wrptr - level + entries) % entries;
        count = level;
      end else begin
        first = wrapped ? wrptr : 0;
        count = wrapped ? entries : wrptr;
      end
      for (int i = 0; i < count; i++) list.push_back(buffer[(first + i) % entries]);
    endfunction

    // Timestamp of the edge numbered edge_no by the interface.
    function longint unsigned edge_ts(longint edge_no);
      return longint'(edge_no - reset_end_edge - 1);
    endfunction
  endclass

endpackage
