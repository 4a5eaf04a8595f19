// Unit testbench for the trace funnel register file.
module tb_funnel_regs;
  import gz_funnel_pkg::*;

`ifdef SMALL
  localparam int unsigned Inputs = 3;
  localparam int unsigned Entries = 1024;
  localparam logic [31:0] CapsExp = 32'h0000_0A03;
`elsif WIDE
  localparam int unsigned Inputs = 16;
  localparam int unsigned Entries = 16384;
  localparam logic [31:0] CapsExp = 32'h0000_0E10;
`else
  localparam int unsigned Inputs = 8;
  localparam int unsigned Entries = 4096;
  localparam logic [31:0] CapsExp = 32'h0000_0C08;
`endif
  localparam int unsigned AddrW = $clog2(Entries);
  localparam logic [31:0] InputBits = 32'((64'd1 << Inputs) - 1);
  localparam logic [31:0] PostMax = 32'(Entries - 2);

  // Offsets, masks and reset values below are written out from the register
  // map, not taken from the package.
  localparam logic [31:0] IdExp = 32'h475A_4655;
  localparam logic [31:0] VersionExp = 32'h0001_0000;

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #5 clk = !clk;

  // a falling edge of reset, so that the flops see it before the first clock
  initial #1 rst_n = 1'b0;

  logic                          psel = 1'b0;
  logic                          penable = 1'b0;
  logic                          pwrite = 1'b0;
  logic        [           11:0] paddr = '0;
  logic        [           31:0] pwdata = '0;
  logic        [            3:0] pstrb = '0;
  logic                          pready;
  logic        [           31:0] prdata;
  logic                          pslverr;
  logic                          irq;

  cfg_t                          cfg;
  logic        [     Inputs-1:0] input_en;
  logic        [     LevelW-1:0] watermark;
  logic                          arm;
  logic                          disarm;
  logic                          pulse;
  logic        [   Channels-1:0] pulse_chan;
  logic                          clear;

  cap_status_t                   status = '0;
  logic                          fetch_ok = 1'b0;
  logic                          fetch;
  logic                          rdptr_we;
  logic        [      AddrW-1:0] rdptr_wdata;
  logic                          rd_done;
  entry_t                        hold;
  logic        [        TsW-1:0] now;

  logic                          capture = 1'b0;
  logic                          irq_stopped = 1'b0;
  logic                          irq_level = 1'b0;
  logic                          irq_lost = 1'b0;
  logic        [   Channels-1:0] irq_chan = '0;

  logic        [     InputW-1:0] taken_index;
  logic        [     CountW-1:0] taken_count;
  logic        [    SourceW-1:0] events_index;
  logic        [EventCountW-1:0] events_count;
  logic        [EventCountW-1:0] merged = '0;
  logic        [EventCountW-1:0] lost = '0;

  gz_funnel_regs #(
      .Inputs (Inputs),
      .Entries(Entries)
  ) dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .psel_i        (psel),
      .penable_i     (penable),
      .pwrite_i      (pwrite),
      .paddr_i       (paddr),
      .pwdata_i      (pwdata),
      .pstrb_i       (pstrb),
      .pprot_i       (3'b010),
      .pready_o      (pready),
      .prdata_o      (prdata),
      .pslverr_o     (pslverr),
      .irq_o         (irq),
      .cfg_o         (cfg),
      .input_en_o    (input_en),
      .watermark_o   (watermark),
      .arm_o         (arm),
      .disarm_o      (disarm),
      .pulse_o       (pulse),
      .pulse_chan_o  (pulse_chan),
      .clear_o       (clear),
      .status_i      (status),
      .fetch_ok_i    (fetch_ok),
      .fetch_o       (fetch),
      .rdptr_we_o    (rdptr_we),
      .rdptr_o       (rdptr_wdata),
      .rd_done_i     (rd_done),
      .hold_i        (hold),
      .now_i         (now),
      .capture_i     (capture),
      .irq_stopped_i (irq_stopped),
      .irq_level_i   (irq_level),
      .irq_lost_i    (irq_lost),
      .irq_chan_i    (irq_chan),
      .taken_index_o (taken_index),
      .taken_i       (taken_count),
      .events_index_o(events_index),
      .events_i      (events_count),
      .merged_i      (merged),
      .lost_i        (lost)
  );

  // COUNTER SOURCES
  // TAKEN and EVENTS answer for the index the DUT presents, as the input
  // ports and the matrix do.
  logic [     CountW-1:0] taken_value [      MaxInputs];
  logic [EventCountW-1:0] events_value[SourcePulse + 1];

  assign taken_count  = taken_value[taken_index];
  assign events_count = events_value[events_index];

  // TIMESTAMP
  logic [TsW-1:0] now_base = '0;
  logic [TsW-1:0] ticks = '0;

  assign now = now_base + ticks;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ticks <= '0;
    else ticks <= ticks + 64'd1;
  end

  // BUFFER MODEL
  // A fetch at edge e0 loads the holding register at e2, or at e3 when the
  // test asks for the longer read, and rd_done is high in the cycle after.
  int     fetch_delay = 3;
  int     fetch_count = 0;
  int     rd_count = 0;
  entry_t fetch_entry;
  entry_t next_entry = '0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_count <= 0;
      hold     <= '0;
    end else begin
      if (fetch) begin
        rd_count    <= fetch_delay;
        fetch_entry <= next_entry;
        fetch_count <= fetch_count + 1;
      end else if (rd_count != 0) begin
        rd_count <= rd_count - 1;
      end
      if (rd_count == 2) hold <= fetch_entry;
    end
  end

  assign rd_done = rd_count == 1;

  // CHECKS
  int errors = 0;

  task automatic check(string what, logic [63:0] got, logic [63:0] expected);
    if (got !== expected) begin
      $error("%s: got %0h, expected %0h", what, got, expected);
      errors++;
    end
  endtask

  task automatic check_cfg(string what, cfg_t got, cfg_t expected);
    if (got !== expected) begin
      $error("%s: cfg_o %0h, expected %0h", what, got, expected);
      errors++;
    end
  endtask

  // REFERENCE MODEL
  // A register-level model of the map, run on every edge. It decodes the
  // address of the access phase itself and predicts the response, the
  // command pulses and the outputs of the cycle.
  typedef enum {
    KNone,
    KId,
    KVersion,
    KCmd,
    KStatus,
    KIrqStatus,
    KIrqEnable,
    KCaps,
    KCtrl,
    KPost,
    KInputEn,
    KWatermark,
    KTrigEntry,
    KWrptr,
    KRdptr,
    KLevel,
    KData,
    KTag,
    KEntryLo,
    KEntryHi,
    KTimeLo,
    KTimeHi,
    KMerged,
    KLost,
    KEventsHalt,
    KEventsPulse,
    KChanIn,
    KChanHalt,
    KChanOut,
    KTakenLo,
    KTakenHi,
    KEvents
  } kind_e;

  function automatic kind_e reg_kind(logic [11:0] byte_addr, output int index);
    logic [11:0] a;
    a = {byte_addr[11:2], 2'b00};
    index = 0;
    if (a >= 12'h100 && a < 12'h180) begin
      index = int'(a[6:3]);
      if (index >= Inputs) return KNone;
      return a[2] ? KTakenHi : KTakenLo;
    end
    if (a >= 12'h180 && a < 12'h1C0) begin
      index = int'(a[5:2]);
      return index < Inputs ? KEvents : KNone;
    end
    if (a >= 12'h040 && a <= 12'h04C) begin
      index = int'(a[3:2]);
      return KData;
    end
    if (a >= 12'h080 && a <= 12'h08C) begin
      index = int'(a[3:2]);
      return KChanIn;
    end
    if (a >= 12'h090 && a <= 12'h09C) begin
      index = int'(a[3:2]);
      return KChanHalt;
    end
    case (a)
      12'h000: return KId;
      12'h004: return KVersion;
      12'h008: return KCmd;
      12'h00C: return KStatus;
      12'h010: return KIrqStatus;
      12'h014: return KIrqEnable;
      12'h018: return KCaps;
      12'h01C: return KCtrl;
      12'h020: return KPost;
      12'h024: return KInputEn;
      12'h028: return KWatermark;
      12'h02C: return KTrigEntry;
      12'h030: return KWrptr;
      12'h034: return KRdptr;
      12'h038: return KLevel;
      12'h050: return KTag;
      12'h060: return KEntryLo;
      12'h064: return KEntryHi;
      12'h068: return KTimeLo;
      12'h06C: return KTimeHi;
      12'h070: return KMerged;
      12'h074: return KLost;
      12'h078: return KEventsHalt;
      12'h07C: return KEventsPulse;
      12'h0A0: return KChanOut;
      default: return KNone;
    endcase
  endfunction

  // model registers
  logic [31:0] m_ctrl;
  logic [31:0] m_post;
  logic [31:0] m_chan_in         [4];
  logic [31:0] m_chan_halt       [4];
  logic [31:0] m_chan_out;
  logic [31:0] m_input_en;
  logic [31:0] m_watermark;
  logic [31:0] m_irq_enable;
  logic [31:0] m_irq_status;
  logic [31:0] m_high;
  logic        m_fetching;
  cfg_t        m_cfg;  // applied

  function automatic cfg_t shadow_image();
    cfg_t value;
    value.fifo = m_ctrl[0];
    value.stop_full = m_ctrl[1];
    value.post_count = m_post[13:0];
    for (int c = 0; c < 4; c++) begin
      value.chan_in[c]   = m_chan_in[c][16:0];
      value.chan_halt[c] = m_chan_halt[c][15:0];
    end
    value.cap_mask = m_chan_out[3:0];
    value.up_mask  = m_chan_out[11:8];
    return value;
  endfunction

  task automatic model_reset();
    m_ctrl = '0;
    m_post = '0;
    for (int c = 0; c < 4; c++) begin
      m_chan_in[c]   = '0;
      m_chan_halt[c] = '0;
    end
    m_chan_out   = '0;
    m_input_en   = InputBits;
    m_watermark  = '0;
    m_irq_enable = '0;
    m_irq_status = '0;
    m_high       = '0;
    m_fetching   = 1'b0;
    m_cfg        = '0;
  endtask

  function automatic logic [31:0] model_read(kind_e kind, int index);
    case (kind)
      KId: return IdExp;
      KVersion: return VersionExp;
      KCmd: return 32'h0;
      KStatus:
      return {
        24'd0, status.reason, m_cfg.stop_full, m_cfg.fifo, status.busy, status.wrapped, status.state
      };
      KIrqStatus: return m_irq_status;
      KIrqEnable: return m_irq_enable;
      KCaps: return CapsExp;
      KCtrl: return m_ctrl;
      KPost: return m_post;
      KInputEn: return m_input_en;
      KWatermark: return m_watermark;
      KTrigEntry: return {status.trig_entry_valid, 17'd0, status.trig_entry};
      KWrptr: return 32'(status.wrptr);
      KRdptr: return 32'(status.rdptr);
      KLevel: return 32'(status.level);
      KData: return hold.rec[32*index+:32];
      KTag: return 32'(hold.tag);
      KEntryLo: return status.entry_count[31:0];
      KTimeLo: return now[31:0];
      KTakenLo: return taken_value[index][31:0];
      KEntryHi, KTimeHi, KTakenHi: return m_high;
      KMerged: return merged;
      KLost: return lost;
      KEventsHalt: return events_value[16];
      KEventsPulse: return events_value[17];
      KEvents: return events_value[index];
      KChanIn: return m_chan_in[index];
      KChanHalt: return m_chan_halt[index];
      KChanOut: return m_chan_out;
      default: return 32'h0;
    endcase
  endfunction

  int model_errors = 0;
  int completed = 0;
  int refused = 0;
  int arms = 0;
  int fetches_done = 0;

  task automatic model_check(string what, logic [63:0] got, logic [63:0] expected);
    if (got !== expected) begin
      if (model_errors < 20) begin
        $error("model, %s at %0t: got %0h, expected %0h", what, $time, got, expected);
      end
      model_errors++;
      errors++;
    end
  endtask

  initial model_reset();

  always @(posedge clk) begin : model
    kind_e        kind;
    int           index;
    logic  [31:0] lanes;
    logic  [31:0] data;
    logic  [31:0] value;
    logic         exp_pready;
    logic         exp_err;
    logic         exp_arm;
    logic         exp_disarm;
    logic         exp_pulse;
    logic         exp_clear;
    logic         exp_fetch;
    logic         exp_rdptr_we;
    logic  [31:0] exp_rdptr;
    logic  [31:0] exp_rdata;
    logic         check_rdata;
    logic  [31:0] irq_set;
    logic  [31:0] irq_clear;
    logic         arm_now;

    if (!rst_n) begin
      model_check("pready in reset", pready, 1'b0);
      model_check("pslverr in reset", pslverr, 1'b0);
      model_check("irq in reset", irq, 1'b0);
      model_reset();
    end else begin
      // outputs of the registers as they are before this edge
      if (cfg !== m_cfg) begin
        $error("model, cfg_o at %0t: got %0h, expected %0h", $time, cfg, m_cfg);
        model_errors++;
        errors++;
      end
      model_check("input_en_o", input_en, m_input_en);
      model_check("watermark_o", watermark, m_watermark);
      model_check("irq_o", irq, |(m_irq_status & m_irq_enable));

      exp_pready = 1'b1;
      exp_err = 1'b0;
      exp_arm = 1'b0;
      exp_disarm = 1'b0;
      exp_pulse = 1'b0;
      exp_clear = 1'b0;
      exp_fetch = 1'b0;
      exp_rdptr_we = 1'b0;
      exp_rdptr = '0;
      exp_rdata = '0;
      check_rdata = 1'b0;
      irq_clear = '0;
      arm_now = 1'b0;

      if (psel && penable) begin
        kind = reg_kind(paddr, index);
        for (int b = 0; b < 4; b++) lanes[8*b+:8] = {8{pstrb[b]}};
        data = pwdata & lanes;

        if (!pwrite) begin
          if (kind == KData && index == 0) begin
            if (m_fetching) begin
              exp_pready  = rd_done;
              exp_rdata   = hold.rec[31:0];
              check_rdata = rd_done;
              if (rd_done) fetches_done++;
            end else if (fetch_ok) begin
              exp_fetch  = 1'b1;
              exp_pready = 1'b0;
            end else begin
              exp_err = 1'b1;
            end
          end else begin
            exp_err = kind == KNone;
            exp_rdata = model_read(kind, index);
            check_rdata = !exp_err;
          end
        end else begin
          case (kind)
            KCmd: begin
              if (!$onehot(data[3:0]) || (data & ~32'h0000_0F0F) != 0) begin
                exp_err = 1'b1;
              end else if (data[0]) begin
                exp_err = !((status.state == StDisarmed || status.state == StStopped) &&
                            !status.busy);
                exp_arm = !exp_err;
              end else if (data[1]) begin
                exp_err = !(status.state == StArmed || status.state == StPost);
                exp_disarm = !exp_err;
              end else if (data[2]) begin
                exp_pulse = 1'b1;
              end else begin
                exp_clear = 1'b1;
              end
            end
            KIrqStatus: irq_clear = data & 32'hFF;
            KIrqEnable: m_irq_enable = ((m_irq_enable & ~lanes) | data) & 32'hFF;
            KCtrl: m_ctrl = ((m_ctrl & ~lanes) | data) & 32'h3;
            KPost: begin
              value   = (m_post & ~lanes) | data;
              exp_err = value > PostMax;
              if (!exp_err) m_post = value;
            end
            KInputEn: m_input_en = ((m_input_en & ~lanes) | data) & InputBits;
            KWatermark: m_watermark = ((m_watermark & ~lanes) | data) & 32'h7FFF;
            KRdptr: begin
              value = (32'(status.rdptr) & ~lanes) | data;
              exp_err = m_cfg.fifo || value >= Entries;
              exp_rdptr_we = !exp_err;
              exp_rdptr = value;
            end
            KChanIn:
            m_chan_in[index] = ((m_chan_in[index] & ~lanes) | data) & (InputBits | 32'h1_0000);
            KChanHalt: m_chan_halt[index] = ((m_chan_halt[index] & ~lanes) | data) & InputBits;
            KChanOut: m_chan_out = ((m_chan_out & ~lanes) | data) & 32'h0F0F;
            default: exp_err = 1'b1;
          endcase
        end

        model_check("pready", pready, exp_pready);
        if (exp_pready) begin
          completed++;
          if (exp_err) refused++;
          model_check($sformatf("pslverr of %s %03h", pwrite ? "write" : "read", paddr), pslverr,
                      exp_err);
          if (check_rdata) model_check($sformatf("prdata of %03h", paddr), prdata, exp_rdata);
          if (!pwrite && !exp_err) begin
            case (kind)
              KEntryLo: m_high = 32'(status.entry_count[47:32]);
              KTimeLo:  m_high = now[63:32];
              KTakenLo: m_high = 32'(taken_value[index][47:32]);
              default:  ;
            endcase
          end
        end
        if (exp_fetch) m_fetching = 1'b1;
        arm_now = exp_arm;
      end

      model_check("arm_o", arm, exp_arm);
      model_check("disarm_o", disarm, exp_disarm);
      model_check("pulse_o", pulse, exp_pulse);
      model_check("clear_o", clear, exp_clear);
      model_check("fetch_o", fetch, exp_fetch);
      model_check("rdptr_we_o", rdptr_we, exp_rdptr_we);
      if (exp_pulse) model_check("pulse_chan_o", pulse_chan, data[11:8]);
      if (exp_rdptr_we) model_check("rdptr_o", rdptr_wdata, exp_rdptr);
      if (rd_done) m_fetching = 1'b0;
      if (arm_now) begin
        m_cfg = shadow_image();
        arms++;
      end

      irq_set = {24'd0, irq_chan, irq_lost, irq_level, capture, irq_stopped};
      m_irq_status = (m_irq_status & ~irq_clear) | irq_set;
    end
  end

  // APB MANAGER
  int waits;

  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] data,
                     input logic [3:0] strb, output logic [31:0] rdata, output logic err);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = write ? data : $urandom();
    pstrb = write ? strb : 4'h0;
    @(posedge clk);
    #1;
    penable = 1'b1;
    waits   = 0;
    forever begin
      @(negedge clk);
      if (pready === 1'b1) break;
      waits++;
      if (waits > 16) begin
        $error("pready stuck low in access to %03h", addr);
        errors++;
        break;
      end
    end
    rdata = prdata;
    err   = pslverr;
    @(posedge clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic wr(input logic [11:0] addr, input logic [31:0] data, input bit exp_err = 1'b0,
                    input logic [3:0] strb = 4'hF);
    logic [31:0] rdata;
    logic err;
    apb(1'b1, addr, data, strb, rdata, err);
    check($sformatf("pslverr on write %03h of %08h with strobes %h", addr, data, strb), err,
          exp_err);
    check($sformatf("waits on write %03h", addr), waits, 0);
  endtask

  task automatic rd(input logic [11:0] addr, output logic [31:0] data, input bit exp_err = 1'b0);
    logic err;
    apb(1'b0, addr, 32'h0, 4'h0, data, err);
    check($sformatf("pslverr on read %03h", addr), err, exp_err);
  endtask

  task automatic rd_check(input logic [11:0] addr, input logic [31:0] expected);
    logic [31:0] data;
    rd(addr, data);
    check($sformatf("read %03h", addr), data, expected);
    check($sformatf("waits on read %03h", addr), waits, 0);
  endtask

  task automatic rd_refused(input logic [11:0] addr);
    logic [31:0] data;
    rd(addr, data, 1'b1);
    check($sformatf("waits on refused read %03h", addr), waits, 0);
  endtask

  // command pulses seen in the cycle of the latest write
  int pulses_arm = 0;
  int pulses_disarm = 0;
  int pulses_pulse = 0;
  int pulses_clear = 0;
  int pulses_rdptr = 0;
  logic [Channels-1:0] last_pulse_chan;
  logic [AddrW-1:0] last_rdptr;

  always @(posedge clk) begin
    if (rst_n) begin
      if (arm) pulses_arm <= pulses_arm + 1;
      if (disarm) pulses_disarm <= pulses_disarm + 1;
      if (pulse) begin
        pulses_pulse <= pulses_pulse + 1;
        last_pulse_chan <= pulse_chan;
      end
      if (clear) pulses_clear <= pulses_clear + 1;
      if (rdptr_we) begin
        pulses_rdptr <= pulses_rdptr + 1;
        last_rdptr   <= rdptr_wdata;
      end
    end
  end

  task automatic cmd(input logic [31:0] word, input bit exp_refused, input int exp_kind,
                     input logic [3:0] strb = 4'hF);
    int pulses_before[4];
    int pulses_after [4];
    pulses_before = '{pulses_arm, pulses_disarm, pulses_pulse, pulses_clear};
    wr(12'h008, word, exp_refused, strb);
    pulses_after = '{pulses_arm, pulses_disarm, pulses_pulse, pulses_clear};
    for (int k = 0; k < 4; k++) begin
      check($sformatf("command %08h pulses of bit %0d", word, k),
            pulses_after[k] - pulses_before[k], (!exp_refused && k == exp_kind) ? 1 : 0);
    end
  endtask

  tb_funnel_watchdog #(
      .Cycles(400000)
  ) u_watchdog (
      .clk_i(clk)
  );

  // RANDOM ENVIRONMENT
  // Status, fetch_ok, interrupt inputs and counters change shortly after a
  // clock edge, also inside transfers, as the flops of the block do. The APB
  // manager samples at the falling edge, after them.
  bit env_random = 1'b0;

  function automatic cap_status_t random_status();
    cap_status_t value;
    value = '0;
    value.state = run_state_e'($urandom_range(3));
    value.wrapped = $urandom_range(1);
    value.busy = $urandom_range(3) == 0;
    value.reason = stop_reason_e'($urandom_range(2));
    value.wrptr = PtrW'($urandom_range(Entries - 1));
    value.rdptr = PtrW'($urandom_range(Entries - 1));
    value.level = LevelW'($urandom_range(Entries));
    value.trig_entry_valid = $urandom_range(1);
    value.trig_entry = PtrW'($urandom_range(Entries - 1));
    value.entry_count = 48'({$urandom(), $urandom()});
    return value;
  endfunction

  always @(posedge clk) begin
    #2;
    if (env_random) begin
      if ($urandom_range(7) == 0) status <= random_status();
      if ($urandom_range(3) == 0) fetch_ok <= $urandom_range(1);
      capture <= $urandom_range(15) == 0;
      irq_stopped <= $urandom_range(15) == 0;
      irq_level <= $urandom_range(15) == 0;
      irq_lost <= $urandom_range(15) == 0;
      irq_chan <= ($urandom_range(7) == 0) ? 4'($urandom()) : 4'h0;
      if ($urandom_range(15) == 0) begin
        taken_value[$urandom_range(MaxInputs-1)] <= 48'({$urandom(), $urandom()});
        events_value[$urandom_range(SourcePulse)] <= $urandom();
        merged <= $urandom();
        lost <= $urandom();
      end
      fetch_delay <= $urandom_range(1) ? 3 : 4;
      next_entry  <= entry_t'({$urandom(), $urandom(), $urandom(), $urandom(), $urandom()});
    end
  end

  // A random address, mostly from the map, sometimes from anywhere
  function automatic logic [11:0] random_addr();
    int pick;
    pick = $urandom_range(99);
    if (pick < 40) return 12'(4 * $urandom_range(12'h0A4 / 4));
    if (pick < 55) return 12'h100 + 12'(4 * $urandom_range(31));
    if (pick < 65) return 12'h180 + 12'(4 * $urandom_range(15));
    if (pick < 80) return 12'h040;
    if (pick < 90) return 12'h008;
    return 12'($urandom());
  endfunction

  function automatic logic [31:0] random_wdata(logic [11:0] addr);
    int pick;
    pick = $urandom_range(9);
    case ({
      addr[11:2], 2'b00
    })
      12'h008: begin
        if (pick < 6) return (32'h1 << $urandom_range(3)) | (32'($urandom_range(15)) << 8);
        if (pick < 8) return 32'h1 << $urandom_range(31);
        return $urandom();
      end
      12'h020: return pick < 7 ? PostMax - 32'd2 + 32'($urandom_range(4)) : $urandom();
      12'h034: return pick < 7 ? 32'(Entries) - 32'd2 + 32'($urandom_range(4)) : $urandom();
      default: return $urandom();
    endcase
  endfunction

  task automatic random_run(int transfers);
    logic [11:0] addr;
    logic [31:0] data;
    logic [31:0] rdata;
    logic [ 3:0] strb;
    logic        err;
    bit          write;
    env_random = 1'b1;
    for (int t = 0; t < transfers; t++) begin
      addr  = random_addr();
      write = $urandom_range(2) == 0;
      data  = random_wdata(addr);
      strb  = $urandom_range(3) == 0 ? 4'($urandom()) : 4'hF;
      if ($urandom_range(3) == 0) begin
        repeat ($urandom_range(1, 3)) @(posedge clk);
        #1;
      end
      if ($urandom_range(199) == 0) now_base = 64'hFFFF_FFF0 - ticks + 64'($urandom_range(15));
      // a rare reset in the middle of traffic
      if ($urandom_range(499) == 0) begin
        fork
          begin
            repeat ($urandom_range(2)) @(negedge clk);
            #3 rst_n = 1'b0;
            repeat ($urandom_range(1, 3)) @(posedge clk);
            #1 rst_n = 1'b1;
          end
        join_none
      end
      apb(write, addr, data, strb, rdata, err);
    end
    env_random = 1'b0;
    wait (rst_n);
    repeat (6) @(posedge clk);
  endtask

  // TESTS
  logic        [31:0] value;
  logic        [31:0] lo;
  logic        [31:0] hi;
  int                 count;
  int unsigned        seed;
  int unsigned        transfers;

  initial begin
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("transfers=%d", transfers)) transfers = 20000;
    for (int n = 0; n < MaxInputs; n++) taken_value[n] = 48'h1000_0000_0000 * 48'(n) + 48'(n + 1);
    for (int s = 0; s <= SourcePulse; s++) events_value[s] = 32'hE000_0000 + 32'(s);

    // ACCESS IN THE FIRST CYCLE AFTER RESET
    // The setup cycle is the last cycle of reset and the access phase the
    // first cycle after it. pready, pslverr and irq stay low in reset.
    repeat (3) @(posedge clk);
    @(negedge clk);
    psel   = 1'b1;
    paddr  = 12'h000;
    pwrite = 1'b0;
    #1;
    check("pready in reset", pready, 1'b0);
    @(posedge clk);
    #1 rst_n = 1'b1;
    penable = 1'b1;
    @(negedge clk);
    check("pready in the first cycle after reset", pready, 1'b1);
    check("ID in the first cycle after reset", prdata, IdExp);
    check("pslverr in the first cycle after reset", pslverr, 1'b0);
    @(posedge clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;

    // RESET VALUES
    rd_check(12'h000, IdExp);
    rd_check(12'h004, VersionExp);
    rd_check(12'h008, 32'h0);
    rd_check(12'h00C, 32'h0);
    rd_check(12'h010, 32'h0);
    rd_check(12'h014, 32'h0);
    rd_check(12'h018, CapsExp);
    rd_check(12'h01C, 32'h0);
    rd_check(12'h020, 32'h0);
    rd_check(12'h024, InputBits);
    rd_check(12'h028, 32'h0);
    for (int i = 1; i < 4; i++) rd_check(12'h040 + 12'(4 * i), 32'h0);
    rd_check(12'h050, 32'h0);
    rd_check(12'h064, 32'h0);
    rd_check(12'h06C, 32'h0);
    for (int c = 0; c < 4; c++) begin
      rd_check(12'h080 + 12'(4 * c), 32'h0);
      rd_check(12'h090 + 12'(4 * c), 32'h0);
    end
    rd_check(12'h0A0, 32'h0);
    check_cfg("after reset", cfg, '0);
    check("input_en_o after reset", input_en, InputBits);
    check("watermark_o after reset", watermark, 0);
    check("irq after reset", irq, 1'b0);

    // UNLISTED ADDRESSES
    // Gaps of the map and the counters of inputs at or above Inputs
    begin
      automatic
      logic [11:0]
      holes[$] = '{
          12'h03C,
          12'h054,
          12'h058,
          12'h05C,
          12'h0A4,
          12'h0FC,
          12'h1C0,
          12'h200,
          12'h7FC,
          12'hFFC
      };
      for (int n = Inputs; n < MaxInputs; n++) begin
        holes.push_back(12'h100 + 12'(8 * n));
        holes.push_back(12'h104 + 12'(8 * n));
        holes.push_back(12'h180 + 12'(4 * n));
      end
      foreach (holes[i]) begin
        rd_refused(holes[i]);
        wr(holes[i], 32'hFFFF_FFFF, 1'b1);
      end
    end
    // bits 1:0 of the address are ignored
    rd_check(12'h003, IdExp);
    rd_check(12'h01A, CapsExp);

    // READ-ONLY REGISTERS
    // Writes are refused and change nothing; a write of BUF_DATA0 fetches nothing.
    begin
      automatic
      logic [11:0]
      ro[$] = '{
          12'h000,
          12'h004,
          12'h00C,
          12'h018,
          12'h02C,
          12'h030,
          12'h038,
          12'h040,
          12'h044,
          12'h048,
          12'h04C,
          12'h050,
          12'h060,
          12'h064,
          12'h068,
          12'h06C,
          12'h070,
          12'h074,
          12'h078,
          12'h07C
      };
      for (int n = 0; n < Inputs; n++) begin
        ro.push_back(12'h100 + 12'(8 * n));
        ro.push_back(12'h104 + 12'(8 * n));
        ro.push_back(12'h180 + 12'(4 * n));
      end
      count = fetch_count;
      fetch_ok = 1'b1;
      foreach (ro[i]) wr(ro[i], 32'hFFFF_FFFF, 1'b1);
      check("fetches on writes", fetch_count - count, 0);
      fetch_ok = 1'b0;
      rd_check(12'h000, IdExp);
      rd_check(12'h018, CapsExp);
      rd_check(12'h064, 32'h0);
    end

    // READ BACK AND FIELD MASKS
    begin
      automatic logic [11:0] rw_addr[$] = '{12'h014, 12'h01C, 12'h020, 12'h024, 12'h028, 12'h0A0};
      automatic logic [31:0] rw_mask[$] = '{32'hFF, 32'h3, PostMax, InputBits, 32'h7FFF, 32'h0F0F};
      for (int c = 0; c < 4; c++) begin
        rw_addr.push_back(12'h080 + 12'(4 * c));
        rw_mask.push_back(InputBits | 32'h1_0000);
        rw_addr.push_back(12'h090 + 12'(4 * c));
        rw_mask.push_back(InputBits);
      end
      foreach (rw_addr[i]) begin
        if (rw_addr[i] != 12'h020) begin
          wr(rw_addr[i], 32'hFFFF_FFFF);
          rd_check(rw_addr[i], rw_mask[i]);
        end
        wr(rw_addr[i], 32'h0);
        rd_check(rw_addr[i], 32'h0);
        value = $urandom() & rw_mask[i];
        wr(rw_addr[i], value);
        rd_check(rw_addr[i], value);
        // unstrobed lanes keep their bytes
        wr(rw_addr[i], 32'h0, 1'b0, 4'b0101);
        rd_check(rw_addr[i], value & 32'hFF00_FF00);
        if (rw_addr[i] != 12'h020) begin
          wr(rw_addr[i], 32'hFFFF_FFFF, 1'b0, 4'b0010);
          rd_check(rw_addr[i], (value & 32'hFF00_FF00 | 32'h0000_FF00) & rw_mask[i]);
        end
        wr(rw_addr[i], 32'h0);
      end
    end
    wr(12'h024, InputBits);

    // LIVE REGISTERS
    // INPUT_EN and WATERMARK drive their outputs from the edge of the write.
    fork
      wr(12'h024, 32'h0000_0002);
      begin
        @(negedge clk);
        @(negedge clk);
        check("input_en_o in the write cycle", input_en, InputBits);
        @(negedge clk);
        check("input_en_o after the write", input_en, 2);
      end
    join
    wr(12'h028, 32'h0000_1234);
    check("watermark_o", watermark, 15'h1234);
    wr(12'h024, InputBits);

    // COMMAND FORMAT
    status.state = StDisarmed;
    status.busy  = 1'b0;
    cmd(32'h0, 1'b1, 0);
    cmd(32'h3, 1'b1, 0);
    cmd(32'hC, 1'b1, 0);
    cmd(32'h5, 1'b1, 0);
    cmd(32'h10, 1'b1, 0);
    cmd(32'h1000, 1'b1, 0);
    cmd(32'h8000_0004, 1'b1, 0);
    cmd(32'h0000_00F4, 1'b1, 0);
    cmd(32'h0000_0A00, 1'b1, 0);
    // unstrobed lanes count as zero
    cmd(32'h1, 1'b1, 0, 4'b1110);
    cmd(32'h0001_0004, 1'b0, 2, 4'b0001);
    cmd(32'h0000_0F04, 1'b0, 2);
    check("pulse channels", last_pulse_chan, 4'hF);
    cmd(32'h0000_0504, 1'b0, 2);
    check("pulse channels", last_pulse_chan, 4'h5);
    cmd(32'h0000_0304, 1'b0, 2, 4'b0001);
    check("pulse channels of an unstrobed lane", last_pulse_chan, 4'h0);
    cmd(32'h0000_0908, 1'b0, 3);

    // COMMAND RULES
    // ARM in DISARMED or STOPPED with busy clear, DISARM in ARMED or POST,
    // PULSE and CLEAR in every state.
    for (int s = 0; s < 4; s++) begin
      for (int b = 0; b < 2; b++) begin
        status.state = run_state_e'(s);
        status.busy  = b[0];
        cmd(32'h1, !((s == 0 || s == 3) && b == 0), 0);
        cmd(32'h2, !(s == 1 || s == 2), 1);
        cmd(32'h4, 1'b0, 2);
        cmd(32'h8, 1'b0, 3);
      end
    end
    status = '0;
    wr(12'h008, 32'h0, 1'b1);
    wr(12'h008, 32'h1, 1'b0, 4'b0001);
    rd_check(12'h008, 32'h0);

    // SHADOW AND APPLIED CONFIGURATION
    // Shadow writes leave cfg_o alone until ARM, which applies them from its edge.
    begin
      cfg_t cfg_before;
      cfg_t expected;
      cfg_before = cfg;
      expected   = '0;
      wr(12'h01C, 32'h3);
      expected.fifo = 1'b1;
      expected.stop_full = 1'b1;
      wr(12'h020, PostMax);
      expected.post_count = PostMax[13:0];
      for (int c = 0; c < 4; c++) begin
        value = $urandom();
        wr(12'h080 + 12'(4 * c), value);
        expected.chan_in[c] = value[16:0] & (InputBits[16:0] | 17'h1_0000);
        value = $urandom();
        wr(12'h090 + 12'(4 * c), value);
        expected.chan_halt[c] = value[15:0] & InputBits[15:0];
      end
      wr(12'h0A0, 32'hFFFF_F5FA);
      expected.cap_mask = 4'hA;
      expected.up_mask  = 4'h5;
      check_cfg("before ARM", cfg, cfg_before);
      rd_check(12'h00C, 32'h0);
      // refused ARM applies nothing
      status.state = StArmed;
      cmd(32'h1, 1'b1, 0);
      check_cfg("after a refused ARM", cfg, cfg_before);
      status.state = StStopped;
      status.busy  = 1'b1;
      cmd(32'h1, 1'b1, 0);
      check_cfg("after an ARM refused for busy", cfg, cfg_before);
      status = '0;
      fork
        cmd(32'h1, 1'b0, 0);
        begin
          @(negedge clk);
          @(negedge clk);
          check_cfg("in the ARM cycle", cfg, cfg_before);
          @(negedge clk);
          check_cfg("after the ARM edge", cfg, expected);
        end
      join
      rd_check(12'h00C, 32'h30);
      // a shadow write after ARM does not reach cfg_o
      wr(12'h01C, 32'h0);
      wr(12'h0A0, 32'h0);
      check_cfg("after later shadow writes", cfg, expected);
      rd_check(12'h00C, 32'h30);
      rd_check(12'h01C, 32'h0);
    end

    // POST_COUNT LIMIT
    wr(12'h020, 32'h5);
    wr(12'h020, PostMax);
    rd_check(12'h020, PostMax);
    wr(12'h020, PostMax + 32'd1, 1'b1);
    wr(12'h020, 32'(Entries), 1'b1);
    wr(12'h020, 32'h0001_0000, 1'b1);
    wr(12'h020, 32'hFFFF_FFFF, 1'b1);
    rd_check(12'h020, PostMax);
    // the value after the strobe merge counts
    wr(12'h020, 32'h0);
    wr(12'h020, 32'hFF, 1'b0, 4'b0001);
    rd_check(12'h020, 32'hFF);
    wr(12'h020, {16'h0, PostMax[15:8] + 8'h1, 8'h0}, 1'b1, 4'b0010);
    rd_check(12'h020, 32'hFF);
    wr(12'h020, {16'h0, PostMax[15:8] - 8'h1, 8'h0}, 1'b0, 4'b0010);
    rd_check(12'h020, {16'h0, PostMax[15:8] - 8'h1, 8'hFF});
    wr(12'h020, 32'h0);

    // BUF_RDPTR WRITES
    // The applied configuration is FIFO from the ARM above, so writes are refused.
    count = pulses_rdptr;
    wr(12'h034, 32'h0, 1'b1);
    wr(12'h034, 32'h5, 1'b1);
    check("rdptr writes in FIFO mode", pulses_rdptr - count, 0);
    // shadow FIFO is not applied FIFO
    wr(12'h01C, 32'h0);
    cmd(32'h1, 1'b0, 0);
    wr(12'h01C, 32'h1);
    wr(12'h034, 32'h5);
    check("rdptr write", last_rdptr, 5);
    wr(12'h034, 32'(Entries - 1));
    check("rdptr write of the last index", last_rdptr, AddrW'(Entries - 1));
    wr(12'h034, 32'(Entries), 1'b1);
    wr(12'h034, 32'h8000_0000, 1'b1);
    check("rdptr writes", pulses_rdptr - count, 2);
    // unstrobed lanes keep the current pointer
    status.rdptr = 14'h0123;
    wr(12'h034, 32'h0000_0045, 1'b0, 4'b0001);
    check("rdptr write of lane 0", last_rdptr, AddrW'(12'h145));
    status.rdptr = 14'h0003;
    wr(12'h034, 32'h0000_FF00, 1'b1, 4'b0010);
    check("rdptr writes with strobes", pulses_rdptr - count, 3);
    status = '0;

    // FETCH
    // Refused without wait states when fetch_ok is low; otherwise one fetch
    // with 3 or 4 wait states and the data of the holding register.
    fetch_ok = 1'b0;
    count = fetch_count;
    rd_refused(12'h040);
    check("fetches when refused", fetch_count - count, 0);
    for (int d = 3; d <= 4; d++) begin
      fetch_ok = 1'b1;
      fetch_delay = d;
      next_entry = entry_t'({$urandom(), $urandom(), $urandom(), $urandom(), $urandom()});
      count = fetch_count;
      rd(12'h040, value);
      check($sformatf("waits of a fetch read in %0d", d), waits, d);
      check("fetches of one read", fetch_count - count, 1);
      check("BUF_DATA0", value, next_entry.rec[31:0]);
      rd_check(12'h044, next_entry.rec[63:32]);
      rd_check(12'h048, next_entry.rec[95:64]);
      rd_check(12'h04C, next_entry.rec[127:96]);
      rd_check(12'h050, 32'(next_entry.tag));
    end
    // fetch_ok is looked at only in the first access cycle
    fork
      rd(12'h040, value);
      begin
        repeat (3) @(negedge clk);
        fetch_ok = 1'b0;
      end
    join
    check("waits with fetch_ok falling", waits, 4);
    fetch_ok = 1'b0;

    // INTERRUPT
    wr(12'h014, 32'hFF);
    for (int b = 0; b < 8; b++) begin
      @(negedge clk);
      {irq_chan, irq_lost, irq_level, capture, irq_stopped} = 8'h1 << b;
      @(negedge clk);
      {irq_chan, irq_lost, irq_level, capture, irq_stopped} = 8'h0;
      check($sformatf("irq after source %0d", b), irq, 1'b1);
      rd_check(12'h010, 32'h1 << b);
      wr(12'h014, ~(32'h1 << b));
      check($sformatf("irq masked, source %0d", b), irq, 1'b0);
      wr(12'h014, 32'hFF);
      wr(12'h010, 32'h0);
      rd_check(12'h010, 32'h1 << b);
      wr(12'h010, 32'h1 << b, 1'b0, 4'b1110);
      rd_check(12'h010, 32'h1 << b);
      wr(12'h010, 32'h1 << b);
      rd_check(12'h010, 32'h0);
      check($sformatf("irq cleared, source %0d", b), irq, 1'b0);
    end
    // a set at the edge of the clear wins
    @(negedge clk);
    irq_lost = 1'b1;
    @(negedge clk);
    irq_lost = 1'b0;
    fork
      wr(12'h010, 32'hFF);
      begin
        @(negedge clk);
        @(negedge clk);
        irq_chan = 4'h4;
        irq_lost = 1'b1;
        @(negedge clk);
        irq_chan = 4'h0;
        irq_lost = 1'b0;
      end
    join
    rd_check(12'h010, 32'h48);
    wr(12'h010, 32'hFF);
    rd_check(12'h010, 32'h0);
    wr(12'h014, 32'h0);

    // HOLDING REGISTER
    status.entry_count = 48'hABCD_1234_5678;
    rd_check(12'h060, 32'h1234_5678);
    status.entry_count = 48'h0;
    rd_check(12'h064, 32'hABCD);
    for (int n = 0; n < Inputs; n++) begin
      rd_check(12'h100 + 12'(8 * n), taken_value[n][31:0]);
      rd_check(12'h104 + 12'(8 * n), 32'(taken_value[n][47:32]));
    end
    // any _HI word returns the holding register
    rd_check(12'h100, taken_value[0][31:0]);
    rd_check(12'h064, 32'(taken_value[0][47:32]));
    rd_check(12'h06C, 32'(taken_value[0][47:32]));
    // a refused read latches nothing
    if (Inputs < MaxInputs) rd_refused(12'h100 + 12'(8 * Inputs));
    rd_check(12'h104, 32'(taken_value[0][47:32]));
    // the timestamp across a carry of bit 31
    @(negedge clk);
    now_base = 64'h0000_0012_FFFF_FFFC - ticks;
    rd(12'h068, lo);
    rd(12'h06C, hi);
    check("TIMESTAMP_HI before the carry", hi, 32'h12);
    check("TIMESTAMP_LO before the carry", lo >= 32'hFFFF_FFFC, 1'b1);
    rd(12'h068, lo);
    rd_check(12'h06C, 32'h13);

    // COUNTERS AND INDEXES
    for (int n = 0; n < Inputs; n++) rd_check(12'h180 + 12'(4 * n), events_value[n]);
    rd_check(12'h078, events_value[16]);
    rd_check(12'h07C, events_value[17]);
    merged = 32'hFFFF_FFFF;
    lost   = 32'h0000_1234;
    rd_check(12'h070, 32'hFFFF_FFFF);
    rd_check(12'h074, 32'h1234);

    // STATUS WORDS
    status.state = StPost;
    status.wrapped = 1'b1;
    status.busy = 1'b1;
    status.reason = StopFull;
    status.wrptr = PtrW'(Entries - 1);
    status.rdptr = PtrW'(Entries / 2);
    status.level = LevelW'(Entries);
    status.trig_entry_valid = 1'b1;
    status.trig_entry = PtrW'(Entries - 3);
    rd_check(12'h00C, 32'h0000_008E);
    rd_check(12'h02C, 32'h8000_0000 | 32'(Entries - 3));
    rd_check(12'h030, 32'(Entries - 1));
    rd_check(12'h034, 32'(Entries / 2));
    rd_check(12'h038, 32'(Entries));
    status = '0;

    // RESET INSIDE A FETCH
    // The fetch is dropped; the transfer is still open after reset and fetches again.
    fetch_ok = 1'b1;
    fetch_delay = 3;
    next_entry = entry_t'({$urandom(), $urandom(), $urandom(), $urandom(), $urandom()});
    fork
      rd(12'h040, value);
      begin
        @(negedge clk);
        @(negedge clk);
        #1 rst_n = 1'b0;
        @(posedge clk);
        #1 rst_n = 1'b1;
      end
    join
    check("data of a fetch read across reset", value, next_entry.rec[31:0]);
    fetch_ok = 1'b0;
    rd_check(12'h024, InputBits);
    rd_check(12'h00C, 32'h0);
    check_cfg("after the second reset", cfg, '0);

    if (errors != 0) $display("directed part: %0d errors", errors);

    // RANDOM RUN
    random_run(int'(transfers));
    $display("random run: %0d transfers completed, %0d refused, %0d ARMs, %0d fetch reads",
             completed, refused, arms, fetches_done);
    check("model saw refusals", refused > 100, 1'b1);
    check("model saw ARMs", arms > 10, 1'b1);
    check("model saw fetch reads", fetches_done > 100, 1'b1);

    tb_funnel_unit_pkg::finish_test(errors);
  end

endmodule
