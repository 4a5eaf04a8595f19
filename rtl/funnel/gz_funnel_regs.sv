// Register file: APB4 completer, shadow and applied configuration, commands, readout and interrupt.
module gz_funnel_regs
  import gz_funnel_pkg::*;
#(
    parameter int unsigned Inputs = 8,
    parameter int unsigned Entries = 4096,
    localparam int unsigned AddrW = $clog2(Entries)
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,

    input  logic                   psel_i,
    input  logic                   penable_i,
    input  logic                   pwrite_i,
    input  logic [11:0]            paddr_i,
    input  logic [31:0]            pwdata_i,
    input  logic [3:0]             pstrb_i,
    input  logic [2:0]             pprot_i,
    output logic                   pready_o,
    output logic [31:0]            prdata_o,
    output logic                   pslverr_o,
    output logic                   irq_o,

    output cfg_t                   cfg_o,
    output logic [Inputs-1:0]      input_en_o,
    output logic [LevelW-1:0]      watermark_o,
    output logic                   arm_o,
    output logic                   disarm_o,
    output logic                   pulse_o,
    output logic [Channels-1:0]    pulse_chan_o,
    output logic                   clear_o,

    input  cap_status_t            status_i,
    input  logic                   fetch_ok_i,
    output logic                   fetch_o,
    output logic                   rdptr_we_o,
    output logic [AddrW-1:0]       rdptr_o,
    input  logic                   rd_done_i,
    input  entry_t                 hold_i,
    input  logic [TsW-1:0]         now_i,

    input  logic                   capture_i,
    input  logic                   irq_stopped_i,
    input  logic                   irq_level_i,
    input  logic                   irq_lost_i,
    input  logic [Channels-1:0]    irq_chan_i,

    output logic [InputW-1:0]      taken_index_o,
    input  logic [CountW-1:0]      taken_i,
    output logic [SourceW-1:0]     events_index_o,
    input  logic [EventCountW-1:0] events_i,
    input  logic [EventCountW-1:0] merged_i,
    input  logic [EventCountW-1:0] lost_i
);

  `include "gz_assert.svh"

  localparam int unsigned WordW = 32;
  localparam int unsigned ChanInW = MaxInputs + 1;

  typedef logic [WordW-1:0] word_t;

  localparam logic [MaxInputs-1:0] InputMask = MaxInputs'((1 << Inputs) - 1);
  localparam logic [ChanInW-1:0] ChanInMask = {1'b1, InputMask};
  localparam word_t CmdFieldMask = 32'h0000_0F0F;
  localparam word_t PostCountMax = WordW'(Entries - 2);
  localparam word_t CapsValue = {20'd0, 4'(AddrW), 3'd0, 5'(Inputs)};

  // READ WORDS
  // One select bit per word or group of words. The decode of the setup cycle
  // sets at most one, and the read data is an AND-OR of the selected word.
  typedef enum int unsigned {
    SelId,
    SelVersion,
    SelCmd,
    SelStatus,
    SelIrqStatus,
    SelIrqEnable,
    SelCaps,
    SelCtrl,
    SelPostCount,
    SelInputEn,
    SelWatermark,
    SelTrigEntry,
    SelWrptr,
    SelRdptr,
    SelLevel,
    SelData0,
    SelData,  // BUF_DATA1 to 3
    SelTag,
    SelEntryCountLo,
    SelTimestampLo,
    SelTakenLo,
    SelHigh,  // every _HI word
    SelMerged,
    SelLost,
    SelEvents,  // EVENTS of an input, EVENTS_HALT and EVENTS_PULSE
    SelChanIn,
    SelChanHalt,
    SelChanOut,
    NumSel
  } sel_e;

  typedef logic [NumSel-1:0] sel_t;

  localparam sel_t WritableSel = sel_t'(
      (1 << SelCmd) | (1 << SelIrqStatus) | (1 << SelIrqEnable) | (1 << SelCtrl) |
      (1 << SelPostCount) | (1 << SelInputEn) | (1 << SelWatermark) | (1 << SelRdptr) |
      (1 << SelChanIn) | (1 << SelChanHalt) | (1 << SelChanOut));

  function automatic word_t strobe_merge(word_t old_value, word_t new_value, word_t mask);
    return (old_value & ~mask) | (new_value & mask);
  endfunction

  // SETUP DECODE
  logic  [       11:0] setup_addr;
  word_t               setup_mask;
  sel_t                setup_sel;
  logic  [ InputW-1:0] setup_taken_index;
  logic  [SourceW-1:0] setup_events_index;
  logic                setup_input_ok;

  assign setup_addr = {paddr_i[11:2], 2'b00};

  always_comb begin
    for (int b = 0; b < WordW / 8; b++) begin
      setup_mask[8*b+:8] = {8{pstrb_i[b]}};
    end
  end

  always_comb begin
    setup_sel = '0;
    setup_taken_index = '0;
    setup_events_index = '0;
    setup_input_ok = 1'b0;

    if (setup_addr[11:7] == RegTaken[11:7]) begin
      setup_input_ok = 32'(setup_addr[6:3]) < Inputs;
      if (setup_input_ok) begin
        setup_taken_index = setup_addr[6:3];
        setup_sel[SelTakenLo] = !setup_addr[2];
        setup_sel[SelHigh] = setup_addr[2];
      end
    end else if (setup_addr[11:6] == RegEvents[11:6]) begin
      setup_input_ok = 32'(setup_addr[5:2]) < Inputs;
      if (setup_input_ok) begin
        setup_events_index   = SourceW'(setup_addr[5:2]);
        setup_sel[SelEvents] = 1'b1;
      end
    end else begin
      case (setup_addr)
        RegId: setup_sel[SelId] = 1'b1;
        RegVersion: setup_sel[SelVersion] = 1'b1;
        RegCmd: setup_sel[SelCmd] = 1'b1;
        RegStatus: setup_sel[SelStatus] = 1'b1;
        RegIrqStatus: setup_sel[SelIrqStatus] = 1'b1;
        RegIrqEnable: setup_sel[SelIrqEnable] = 1'b1;
        RegCaps: setup_sel[SelCaps] = 1'b1;
        RegCtrl: setup_sel[SelCtrl] = 1'b1;
        RegPostCount: setup_sel[SelPostCount] = 1'b1;
        RegInputEn: setup_sel[SelInputEn] = 1'b1;
        RegWatermark: setup_sel[SelWatermark] = 1'b1;
        RegTrigEntry: setup_sel[SelTrigEntry] = 1'b1;
        RegBufWrptr: setup_sel[SelWrptr] = 1'b1;
        RegBufRdptr: setup_sel[SelRdptr] = 1'b1;
        RegBufLevel: setup_sel[SelLevel] = 1'b1;
        RegBufData0: setup_sel[SelData0] = 1'b1;
        RegBufData1, RegBufData2, RegBufData3: setup_sel[SelData] = 1'b1;
        RegBufTag: setup_sel[SelTag] = 1'b1;
        RegEntryCountLo: setup_sel[SelEntryCountLo] = 1'b1;
        RegTimestampLo: setup_sel[SelTimestampLo] = 1'b1;
        RegEntryCountHi, RegTimestampHi: setup_sel[SelHigh] = 1'b1;
        RegTrigMerged: setup_sel[SelMerged] = 1'b1;
        RegTrigRecLost: setup_sel[SelLost] = 1'b1;
        RegEventsHalt: begin
          setup_sel[SelEvents] = 1'b1;
          setup_events_index   = SourceW'(SourceHalt);
        end
        RegEventsPulse: begin
          setup_sel[SelEvents] = 1'b1;
          setup_events_index   = SourceW'(SourcePulse);
        end
        RegChanIn, RegChanIn + 12'h4, RegChanIn + 12'h8, RegChanIn + 12'hC:
        setup_sel[SelChanIn] = 1'b1;
        RegChanHalt, RegChanHalt + 12'h4, RegChanHalt + 12'h8, RegChanHalt + 12'hC:
        setup_sel[SelChanHalt] = 1'b1;
        RegChanOut: setup_sel[SelChanOut] = 1'b1;
        default: ;
      endcase
    end
  end

  // Address, direction and write data are held from the setup cycle through
  // the access phase, so the decode is registered in the setup cycle and the
  // access phase works from flops. These flops have no reset, because a
  // transfer whose setup cycle fell in reset must complete with its own
  // decode in the first cycle after reset.
  sel_t                sel_q;
  word_t               wdata_q;  // unstrobed byte lanes zero
  word_t               wmask_q;
  logic  [        1:0] word_q;  // word of BUF_DATA, CHAN_IN or CHAN_HALT
  logic  [ InputW-1:0] taken_index_q;
  logic  [SourceW-1:0] events_index_q;

  always_ff @(posedge clk_i) begin
    if (psel_i) begin
      sel_q          <= setup_sel;
      wdata_q        <= pwdata_i & setup_mask;
      wmask_q        <= setup_mask;
      word_q         <= setup_addr[3:2];
      taken_index_q  <= setup_taken_index;
      events_index_q <= setup_events_index;
    end
  end

  assign taken_index_o  = taken_index_q;
  assign events_index_o = events_index_q;

  // ACCESS PHASE
  logic access;
  logic write;
  logic read;
  logic done;
  logic rd_done;

  assign access  = rst_ni && psel_i && penable_i;
  assign write   = access && pwrite_i;
  assign read    = access && !pwrite_i;
  assign done    = access && pready_o;
  assign rd_done = done && !pwrite_i;

  // FETCH
  // A read of BUF_DATA0 issues its fetch in the first access cycle and waits
  // for the buffer. The busy flag keeps the later access cycles from issuing
  // it again.
  logic fetch_busy_q;
  logic fetch_read;
  logic fetch_first;
  logic fetch_refused;
  logic fetch_wait;

  assign fetch_read    = read && sel_q[SelData0];
  assign fetch_first   = fetch_read && !fetch_busy_q;
  assign fetch_o       = fetch_first && fetch_ok_i;
  assign fetch_refused = fetch_first && !fetch_ok_i;
  assign fetch_wait    = fetch_read && (fetch_busy_q ? !rd_done_i : fetch_ok_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_busy_q <= 1'b0;
    end else if (fetch_o) begin
      fetch_busy_q <= 1'b1;
    end else if (rd_done_i) begin
      fetch_busy_q <= 1'b0;
    end
  end

  assign pready_o = rst_ni && !fetch_wait;

  // WRITE CHECKS
  cfg_t  shadow_q;
  cfg_t  cfg_q;
  word_t post_count_value;
  word_t rdptr_value;
  logic  post_count_bad;
  logic  rdptr_bad;

  assign post_count_value = strobe_merge(WordW'(shadow_q.post_count), wdata_q, wmask_q);
  assign rdptr_value = strobe_merge(WordW'(status_i.rdptr), wdata_q, wmask_q);
  assign post_count_bad = sel_q[SelPostCount] && post_count_value > PostCountMax;
  assign rdptr_bad = sel_q[SelRdptr] && (cfg_q.fifo || rdptr_value >= WordW'(Entries));

  // COMMANDS
  // CMD takes its word as written, unstrobed lanes being zero. Exactly one
  // of bits 3:0 must be set and nothing outside 3:0 and 11:8.
  logic cmd_format_ok;
  logic arm_ok;
  logic disarm_ok;
  logic cmd_bad;
  logic wr_err;
  logic wr_ok;
  logic cmd_write;

  // The command bits are counted rather than passed to $onehot, which the
  // proof front end does not take in design code.
  assign cmd_format_ok = $countones(wdata_q[CmdClear:CmdArm]) == 1
                         && (wdata_q & ~CmdFieldMask) == '0;
  assign arm_ok = (status_i.state == StDisarmed || status_i.state == StStopped) && !status_i.busy;
  assign disarm_ok = status_i.state == StArmed || status_i.state == StPost;
  assign cmd_bad = sel_q[SelCmd] && (!cmd_format_ok || (wdata_q[CmdArm] && !arm_ok) ||
                                     (wdata_q[CmdDisarm] && !disarm_ok));

  // The command and pointer strobes look only at their own checks, which
  // keeps them off the merge and compare logic of the other registers.
  assign wr_err = (sel_q & WritableSel) == '0 || post_count_bad || rdptr_bad || cmd_bad;
  assign wr_ok = write && !wr_err;
  assign cmd_write = write && sel_q[SelCmd] && !cmd_bad;

  assign arm_o = cmd_write && wdata_q[CmdArm];
  assign disarm_o = cmd_write && wdata_q[CmdDisarm];
  assign pulse_o = cmd_write && wdata_q[CmdPulse];
  assign pulse_chan_o = pulse_o ? wdata_q[CmdPulseLsb+:Channels] : '0;
  assign clear_o = cmd_write && wdata_q[CmdClear];

  assign rdptr_we_o = write && sel_q[SelRdptr] && !rdptr_bad;
  assign rdptr_o = rdptr_value[AddrW-1:0];

  // SHADOW AND APPLIED CONFIGURATION
  // Write data is already zero in unstrobed lanes, so a field keeps its old
  // bits under the unstrobed lanes and takes the written ones elsewhere.
  logic  [  ChanInW-1:0] chan_in_old;
  logic  [MaxInputs-1:0] chan_halt_old;
  word_t                 ctrl_word;
  word_t                 chan_out_word;

  assign chan_in_old = shadow_q.chan_in[word_q];
  assign chan_halt_old = shadow_q.chan_halt[word_q];
  assign ctrl_word = {30'd0, shadow_q.stop_full, shadow_q.fifo};
  assign chan_out_word = {20'd0, shadow_q.up_mask, 4'd0, shadow_q.cap_mask};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q <= '0;
    end else if (wr_ok) begin
      if (sel_q[SelCtrl] && wmask_q[0]) begin
        shadow_q.fifo      <= wdata_q[0];
        shadow_q.stop_full <= wdata_q[1];
      end
      if (sel_q[SelPostCount]) begin
        shadow_q.post_count <= post_count_value[PtrW-1:0];
      end
      if (sel_q[SelChanIn]) begin
        shadow_q.chan_in[word_q] <= ((chan_in_old & ~wmask_q[ChanInW-1:0]) |
                                     wdata_q[ChanInW-1:0]) & ChanInMask;
      end
      if (sel_q[SelChanHalt]) begin
        shadow_q.chan_halt[word_q] <= ((chan_halt_old & ~wmask_q[MaxInputs-1:0]) |
                                       wdata_q[MaxInputs-1:0]) & InputMask;
      end
      if (sel_q[SelChanOut] && wmask_q[0]) begin
        shadow_q.cap_mask <= wdata_q[Channels-1:0];
      end
      if (sel_q[SelChanOut] && wmask_q[ChanOutUpLsb]) begin
        shadow_q.up_mask <= wdata_q[ChanOutUpLsb+:Channels];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q <= '0;
    end else if (arm_o) begin
      cfg_q <= shadow_q;
    end
  end

  assign cfg_o = cfg_q;

  // LIVE REGISTERS
  logic [MaxInputs-1:0] input_en_q;
  logic [   LevelW-1:0] watermark_q;
  logic [     IrqW-1:0] irq_enable_q;
  logic [MaxInputs-1:0] input_en_new;

  assign input_en_new = (input_en_q & ~wmask_q[MaxInputs-1:0]) | wdata_q[MaxInputs-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      input_en_q   <= InputMask;
      watermark_q  <= '0;
      irq_enable_q <= '0;
    end else if (wr_ok) begin
      if (sel_q[SelInputEn]) begin
        input_en_q <= input_en_new & InputMask;
      end
      if (sel_q[SelWatermark]) begin
        watermark_q <= (watermark_q & ~wmask_q[LevelW-1:0]) | wdata_q[LevelW-1:0];
      end
      if (sel_q[SelIrqEnable]) begin
        irq_enable_q <= (irq_enable_q & ~wmask_q[IrqW-1:0]) | wdata_q[IrqW-1:0];
      end
    end
  end

  assign input_en_o  = input_en_q[Inputs-1:0];
  assign watermark_o = watermark_q;

  // INTERRUPT
  // A hardware set at the edge of a write-one-to-clear wins over the clear.
  logic [IrqW-1:0] irq_status_q;
  logic [IrqW-1:0] irq_set;
  logic [IrqW-1:0] irq_clear;

  always_comb begin
    irq_set = '0;
    irq_set[IrqStopped] = irq_stopped_i;
    irq_set[IrqCapture] = capture_i;
    irq_set[IrqLevel] = irq_level_i;
    irq_set[IrqRecLost] = irq_lost_i;
    irq_set[IrqChannel+:Channels] = irq_chan_i;
  end

  assign irq_clear = (wr_ok && sel_q[SelIrqStatus]) ? wdata_q[IrqW-1:0] : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
    end
  end

  assign irq_o = |(irq_status_q & irq_enable_q);

  // HOLDING REGISTER
  // A _LO read latches the upper bits of the same value, and every _HI word
  // reads them back.
  word_t high_q;
  word_t high_d;
  logic  high_load;

  always_comb begin
    high_d = '0;
    if (sel_q[SelEntryCountLo]) begin
      high_d = WordW'(status_i.entry_count[CountW-1:WordW]);
    end
    if (sel_q[SelTimestampLo]) begin
      high_d = now_i[TsW-1:WordW];
    end
    if (sel_q[SelTakenLo]) begin
      high_d = WordW'(taken_i[CountW-1:WordW]);
    end
  end

  assign high_load = rd_done && (sel_q[SelEntryCountLo] || sel_q[SelTimestampLo] ||
                                 sel_q[SelTakenLo]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      high_q <= '0;
    end else if (high_load) begin
      high_q <= high_d;
    end
  end

  // READ MUX
  word_t [NumSel-1:0] words;
  word_t              read_word;
  word_t              trig_entry_word;

  always_comb begin
    trig_entry_word = WordW'(status_i.trig_entry);
    trig_entry_word[TrigEntryValidBit] = status_i.trig_entry_valid;
  end

  assign words[SelId] = IdValue;
  assign words[SelVersion] = VersionValue;
  assign words[SelCmd] = '0;
  assign words[SelStatus] = {
    24'd0,
    status_i.reason,
    cfg_q.stop_full,
    cfg_q.fifo,
    status_i.busy,
    status_i.wrapped,
    status_i.state
  };
  assign words[SelIrqStatus] = WordW'(irq_status_q);
  assign words[SelIrqEnable] = WordW'(irq_enable_q);
  assign words[SelCaps] = CapsValue;
  assign words[SelCtrl] = ctrl_word;
  assign words[SelPostCount] = WordW'(shadow_q.post_count);
  assign words[SelInputEn] = WordW'(input_en_q);
  assign words[SelWatermark] = WordW'(watermark_q);
  assign words[SelTrigEntry] = trig_entry_word;
  assign words[SelWrptr] = WordW'(status_i.wrptr);
  assign words[SelRdptr] = WordW'(status_i.rdptr);
  assign words[SelLevel] = WordW'(status_i.level);
  assign words[SelData0] = fetch_busy_q ? hold_i.rec[WordW-1:0] : '0;
  assign words[SelData] = hold_i.rec[WordW*word_q+:WordW];
  assign words[SelTag] = WordW'(hold_i.tag);
  assign words[SelEntryCountLo] = status_i.entry_count[WordW-1:0];
  assign words[SelTimestampLo] = now_i[WordW-1:0];
  assign words[SelTakenLo] = taken_i[WordW-1:0];
  assign words[SelHigh] = high_q;
  assign words[SelMerged] = merged_i;
  assign words[SelLost] = lost_i;
  assign words[SelEvents] = events_i;
  assign words[SelChanIn] = WordW'(chan_in_old);
  assign words[SelChanHalt] = WordW'(chan_halt_old);
  assign words[SelChanOut] = chan_out_word;

  always_comb begin
    read_word = '0;
    for (int i = 0; i < NumSel; i++) begin
      read_word |= words[i] & {WordW{sel_q[i]}};
    end
  end

  assign prdata_o  = rd_done ? read_word : '0;
  assign pslverr_o = done && (pwrite_i ? wr_err : (sel_q == '0 || fetch_refused));

  // The protection type is ignored.
  logic unused_inputs;
  assign unused_inputs = ^pprot_i;

  // ASSERTIONS
  `GZ_ASSERT_INIT(a_inputs, Inputs >= 2 && Inputs <= MaxInputs)
  `GZ_ASSERT_INIT(a_entries, Entries >= 1024 && Entries <= MaxEntries && (1 << AddrW) == Entries)
  `GZ_ASSERT_INIT(a_map_blocks, RegTaken[6:0] == '0 && RegEvents[5:0] == '0)

  // APB protocol; an access phase may also follow a stalled one
  `GZ_ASSERT(a_apb_setup_then_access, psel_i && !penable_i |=> psel_i && penable_i)
  `GZ_ASSERT(a_apb_access_held, psel_i && penable_i && !pready_o |=> psel_i && penable_i)
  `GZ_ASSERT(a_apb_access_stable, psel_i && penable_i |-> $stable(paddr_i) && $stable(pwrite_i)
                                  && (!pwrite_i || ($stable(pwdata_i) && $stable(pstrb_i))))
  `GZ_ASSERT_KNOWN_IF(a_apb_ctrl_known, {penable_i, pwrite_i, paddr_i}, psel_i)
  `GZ_ASSERT_KNOWN_IF(a_apb_wdata_known, {pwdata_i, pstrb_i}, psel_i && pwrite_i)
  `GZ_ASSERT(a_decode_held, access |-> sel_q == setup_sel)
  `GZ_ASSERT(a_one_select, $onehot0(sel_q) || !access)

  // response
  // rst_ni stands in the antecedent because disable iff already sees the
  // release at the edge that ends reset, where pready_o still samples low.
  `GZ_ASSERT(a_wait_only_on_fetch, rst_ni && !pready_o |-> fetch_read)
  `GZ_ASSERT(a_write_no_wait, write |-> pready_o)
  `GZ_ASSERT(a_pslverr_on_done, pslverr_o |-> psel_i && penable_i && pready_o)
  `GZ_ASSERT(a_prdata_idle_zero, !rd_done |-> prdata_o == '0)
  `GZ_ASSERT_KNOWN_IF(a_prdata_known, prdata_o, rd_done)
  `GZ_ASSERT_KNOWN_IF(a_response_known, {pready_o, pslverr_o, irq_o}, 1'b1)

  // fetch handshake: one fetch per read, answered 3 or 4 cycles later
  `GZ_ASSERT(a_fetch_ok, fetch_o |-> fetch_ok_i)
  `GZ_ASSERT(a_fetch_once, fetch_o |-> !fetch_busy_q)
  `GZ_ASSERT(a_fetch_latency, fetch_o |=> !rd_done_i [* 2])
  `GZ_ASSERT(a_fetch_bounded, fetch_o |-> ##[3:4] rd_done_i)
  `GZ_ASSERT(a_done_after_fetch, rd_done_i |-> fetch_busy_q)
  `GZ_ASSERT(a_fetch_access_held, fetch_busy_q |-> fetch_read)
  `GZ_ASSERT_KNOWN_IF(a_fetch_inputs_known, {fetch_ok_i, rd_done_i}, 1'b1)

  // commands
  `GZ_ASSERT(a_one_command, $onehot0({arm_o, disarm_o, pulse_o, clear_o, rdptr_we_o}))
  `GZ_ASSERT(a_arm_allowed,
             arm_o |-> status_i.state inside {StDisarmed, StStopped} && !status_i.busy)
  `GZ_ASSERT(a_disarm_allowed, disarm_o |-> status_i.state inside {StArmed, StPost})
  `GZ_ASSERT(a_rdptr_write_legal, rdptr_we_o |-> !cfg_q.fifo && rdptr_value < WordW'(Entries))
  `GZ_ASSERT_KNOWN_IF(a_commands_known, {arm_o, disarm_o, pulse_o, clear_o, fetch_o, rdptr_we_o},
                      1'b1)

  // configuration
  `GZ_ASSERT(a_cfg_only_on_arm, !$past(arm_o) |-> $stable(cfg_q))
  `GZ_ASSERT(a_cfg_is_shadow, $past(arm_o) |-> cfg_q == $past(shadow_q))
  `GZ_ASSERT(a_post_count_range, 32'(shadow_q.post_count) <= Entries - 2)
  `GZ_ASSERT(a_input_bits, (input_en_q & ~InputMask) == '0)
  `GZ_ASSERT_KNOWN_IF(a_cfg_known, {cfg_q, input_en_q, watermark_q}, 1'b1)

  // interrupt
  `GZ_ASSERT(a_irq_set_wins, irq_set != '0 |=> (irq_status_q & $past(irq_set)) == $past(irq_set))
  `GZ_ASSERT(a_irq_clear_only_by_write, ($past(irq_status_q & ~irq_clear) & ~irq_status_q) == '0)
  `GZ_ASSERT_KNOWN_IF(a_irq_inputs_known, irq_set, 1'b1)

  // counter indexes
  `GZ_ASSERT(a_taken_index,
             access && (sel_q[SelTakenLo] || sel_q[SelHigh]) |-> 32'(taken_index_q) < Inputs)
  `GZ_ASSERT(a_events_index,
             access |-> 32'(events_index_q) inside {[0 : Inputs - 1], SourceHalt, SourcePulse})
  `GZ_ASSERT(a_high_only_on_lo, $changed(high_q) |-> $past(high_load))

  `GZ_COVER(c_fetch_short, fetch_o ##3 rd_done_i)
  `GZ_COVER(c_fetch_long, fetch_o ##4 rd_done_i)
  `GZ_COVER(c_fetch_refused, fetch_refused)
  `GZ_COVER(c_arm_refused_busy, write && sel_q[SelCmd] && wdata_q[CmdArm] && status_i.busy)
  `GZ_COVER(c_irq_set_and_clear, (irq_set & irq_clear) != '0)
  `GZ_COVER(c_back_to_back, done ##1 (psel_i && !penable_i) ##1 access)

endmodule
