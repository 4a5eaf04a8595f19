// APB4 register file of gz_lat: decode, commands, run state and interrupt.
module gz_lat_regs
  import gz_lat_pkg::*;
#(
    parameter int unsigned IdW   = 12,
    parameter int unsigned AddrW = 52,
    parameter int unsigned Slots = 256
) (
    input logic clk_i,
    input logic rst_ni,

    // APB4 completer
    input  logic        psel_i,
    input  logic        penable_i,
    input  logic        pwrite_i,
    input  logic [11:0] paddr_i,
    input  logic [31:0] pwdata_i,
    input  logic [ 3:0] pstrb_i,
    input  logic [ 2:0] pprot_i,
    output logic        pready_o,
    output logic [31:0] prdata_o,
    output logic        pslverr_o,
    output logic        irq_o,

    // run control and configuration
    input  logic                     halt_i,
    output run_state_e               run_state_o,
    output cfg_t                     cfg_o,
    output logic                     clear_o,
    output logic       [SettleW-1:0] settle_o,
    output logic                     stream_en_o,
    input  logic       [    TsW-1:0] now_i,
    input  logic                     settling_i,

    // statistics and histograms
    input  lat_stat_t      [ Classes-1:0] class_stat_i,
    input  lat_stat_t                     total_stat_i,
    input  lat_block_cnt_t                block_cnt_i,
    input  logic           [    CntW-1:0] evt_drops_i,
    input  logic           [    CntW-1:0] trig_merges_i,
    output logic                          hist_rd_o,
    output logic           [HistIdxW-1:0] hist_idx_o,
    input  logic           [    CntW-1:0] hist_rdata_i,

    // slot reads
    output logic                          slot_rd_o,
    output logic           [SlotMaxW-1:0] slot_rd_index_o,
    input  logic                          slot_rd_busy_i,
    input  logic                          slot_rd_done_i,
    input  lat_slot_info_t                slot_info_i,

    // event FIFO
    output logic                 evt_pop_o,
    input  logic [EvtLevelW-1:0] evt_level_i,
    input  logic [     RecW-1:0] evt_data_i,
    input  logic                 evt_valid_i,
    input  logic                 stream_busy_i,

    // interrupt events
    input logic [NumSrc-1:0] src_irq_i,
    input logic              evt_drop_i,
    input logic              trig_merged_i
);

  `include "gz_assert.svh"

  localparam int unsigned WordW = 32;
  localparam int unsigned SlotIdxW = $clog2(Slots);

  typedef logic [WordW-1:0] word_t;

  // named bits of IRQ_STATUS and IRQ_ENABLE
  localparam logic [IrqW-1:0] IrqNamed = {{(IrqW - IrqCmdErr) {1'b1}}, 1'b0, SrcAll};
  localparam reg_addr_t RegClassMapLast = RegClassMap0 + reg_addr_t'(4 * 15);
  localparam reg_addr_t RegEvtDataLast = RegEvtData0 + reg_addr_t'(4 * 3);
  localparam reg_addr_t RegStatLast = RegTotalStat + reg_addr_t'(ClassStatStride - 4);

  localparam word_t CapsValue = {9'd0, 7'(AddrW), 4'd0, 4'(SlotIdxW), 4'd0, 4'(IdW)};

  function automatic word_t strobe_merge(word_t old_value, word_t new_value, word_t mask);
    return (old_value & ~mask) | (new_value & mask);
  endfunction

  // SETUP DECODE
  // Address, direction and write data are valid in the setup cycle and held
  // through the access phase, so the decode is registered in the setup cycle
  // and the access phase works from flops. These flops have no reset, because
  // a transfer whose setup cycle fell in reset must still complete with its
  // own decode after reset.
  reg_addr_t              setup_addr;
  word_t                  setup_mask;
  word_t                  setup_data;
  logic                   setup_mapped;
  logic                   setup_writable;
  logic                   setup_hist;
  logic                   setup_single;
  logic      [NumCmd-1:0] setup_cmd;

  assign setup_addr = {paddr_i[11:2], 2'b00};

  always_comb begin
    for (int b = 0; b < WordW / 8; b++) begin
      setup_mask[8*b+:8] = {8{pstrb_i[b]}};
    end
  end

  assign setup_data = pwdata_i & setup_mask;
  assign setup_single = setup_data != '0 && (setup_data & (setup_data - 1'b1)) == '0
      && setup_data[WordW-1:NumCmd] == '0;
  assign setup_cmd = setup_single ? setup_data[NumCmd-1:0] : '0;
  assign setup_hist = setup_addr[11:10] == 2'b10;

  always_comb begin
    setup_mapped   = 1'b1;
    setup_writable = 1'b0;

    if (setup_hist) begin
      setup_mapped = 1'b1;
    end else if (setup_addr >= RegClassMap0 && setup_addr <= RegClassMapLast) begin
      setup_writable = 1'b1;
    end else if (setup_addr >= RegClassCfg0 && setup_addr < RegClassStat0) begin
      setup_mapped   = 32'(setup_addr[4:0]) <= CfgBinBase;
      setup_writable = 1'b1;
    end else if (setup_addr >= RegClassStat0 && setup_addr <= RegStatLast) begin
      setup_mapped = 32'(setup_addr[5:0]) <= StatHwm;
    end else if (setup_addr >= RegEvtData0 && setup_addr <= RegEvtDataLast) begin
      setup_mapped = 1'b1;
    end else begin
      case (setup_addr)
        RegId, RegVersion, RegStatus, RegCaps, RegEvtStatus: ;
        RegSlotStatus, RegSlotInfo, RegSlotStart, RegSlotAge, RegSlotAddrLo, RegSlotAddrHi: ;
        RegUntracked, RegDuplicates, RegOrphans, RegStale, RegUnmatched, RegTimeouts: ;
        RegEvtDrops, RegTrigMerged, RegTimestampLo, RegTimestampHi: ;
        RegCmd, RegIrqStatus, RegIrqEnable, RegError, RegSettle, RegTrigEnable, RegEvtEnable,
            RegRecCtrl, RegSlotIndex:
        setup_writable = 1'b1;
        default: setup_mapped = 1'b0;
      endcase
    end
  end

  reg_addr_t              addr_q;
  word_t                  wdata_q;
  word_t                  wmask_q;
  logic                   mapped_q;
  logic                   writable_q;
  logic                   hist_q;
  logic      [NumCmd-1:0] cmd_q;
  logic                   cmd_bad_q;  // neither zero nor a single command

  always_ff @(posedge clk_i) begin
    if (psel_i) begin
      addr_q     <= setup_addr;
      wdata_q    <= setup_data;
      wmask_q    <= setup_mask;
      mapped_q   <= setup_mapped;
      writable_q <= setup_writable;
      hist_q     <= setup_hist;
      cmd_q      <= setup_cmd;
      cmd_bad_q  <= !setup_single && setup_data != '0;
    end
  end

  // ACCESS PHASE
  logic access;
  logic done;
  logic wr_done;
  logic rd_done;
  logic wr_err;
  logic wr_ok;

  assign access  = rst_ni && psel_i && penable_i;
  assign done    = access && pready_o;
  assign wr_done = done && pwrite_i;
  assign rd_done = done && !pwrite_i;
  assign wr_err  = !mapped_q || !writable_q;
  assign wr_ok   = wr_done && !wr_err;

  // HISTOGRAM READ
  // A bin read is issued in the setup cycle and its data arrives two cycles
  // later, in the second access cycle. A transfer whose setup cycle fell in
  // reset issues its read again in its first access cycle after reset.
  logic [1:0] hist_pipe_q;
  logic       hist_wait;

  assign hist_rd_o = rst_ni && psel_i && !pwrite_i && paddr_i[11:10] == 2'b10 &&
      (!penable_i || hist_pipe_q == '0);
  assign hist_idx_o = paddr_i[9:2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hist_pipe_q <= '0;
    end else begin
      hist_pipe_q <= {hist_pipe_q[0], hist_rd_o};
    end
  end

  assign hist_wait = psel_i && penable_i && !pwrite_i && hist_q && !hist_pipe_q[1];
  assign pready_o  = rst_ni && !hist_wait;

  // CONTROL REGISTERS
  logic       [    IrqW-1:0] irq_status_q;
  logic       [    IrqW-1:0] irq_enable_q;
  logic                      cmd_refused_q;
  logic                      pop_empty_q;
  logic       [ SettleW-1:0] settle_q;
  logic                      stream_en_q;
  logic       [SlotIdxW-1:0] slot_index_q;
  logic                      slot_done_q;
  run_state_e                run_state_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_enable_q <= '0;
      settle_q     <= SettleReset;
      stream_en_q  <= 1'b0;
      slot_index_q <= '0;
    end else if (wr_ok) begin
      case (addr_q)
        RegIrqEnable:
        irq_enable_q <= IrqW'(strobe_merge(WordW'(irq_enable_q), wdata_q, wmask_q)) & IrqNamed;
        RegSettle: settle_q <= SettleW'(strobe_merge(WordW'(settle_q), wdata_q, wmask_q));
        RegRecCtrl: stream_en_q <= wmask_q[0] ? wdata_q[0] : stream_en_q;
        RegSlotIndex:
        slot_index_q <= SlotIdxW'(strobe_merge(WordW'(slot_index_q), wdata_q, wmask_q));
        default: ;
      endcase
    end
  end

  // COMMANDS
  logic [NumCmd-1:0] cmd;
  logic              arm;
  logic              disarm;
  logic              pop_ok;
  logic              pop_empty;
  logic              cmd_refused;

  assign cmd = (wr_ok && addr_q == RegCmd) ? cmd_q : '0;
  assign pop_ok = !stream_en_q && !stream_busy_i && evt_level_i != '0;

  assign arm = cmd[CmdArm] && run_state_q != ST_ARMED;
  assign disarm = cmd[CmdDisarm] && run_state_q != ST_DISARMED;
  assign clear_o = cmd[CmdClear];
  assign evt_pop_o = cmd[CmdEvtPop] && pop_ok;
  assign slot_rd_o = cmd[CmdSlotRead] && !slot_rd_busy_i;
  assign pop_empty = cmd[CmdEvtPop] && evt_level_i == '0;

  assign cmd_refused = (wr_ok && addr_q == RegCmd && cmd_bad_q) ||
      (cmd[CmdArm] && !arm) ||
      (cmd[CmdDisarm] && !disarm) ||
      (cmd[CmdEvtPop] && !pop_ok) ||
      (cmd[CmdSlotRead] && !slot_rd_o);

  // RUN STATE
  // DISARM and halt_i at one edge leave the block DISARMED with no halted
  // interrupt. ARM is refused while ARMED, so it never meets a halt.
  logic halt;

  assign halt = halt_i && run_state_q == ST_ARMED && !disarm;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_state_q <= ST_DISARMED;
    end else if (disarm) begin
      run_state_q <= ST_DISARMED;
    end else if (arm) begin
      run_state_q <= ST_ARMED;
    end else if (halt) begin
      run_state_q <= ST_HALTED;
    end
  end

  // SLOT READ DONE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_done_q <= 1'b0;
    end else if (slot_rd_o) begin
      slot_done_q <= 1'b0;
    end else if (slot_rd_done_i) begin
      slot_done_q <= 1'b1;
    end
  end

  // INTERRUPT AND ERROR
  // A set at the edge of a write-one-to-clear wins over the clear.
  logic [IrqW-1:0] irq_set;
  logic [IrqW-1:0] irq_clear;
  logic            error_write;

  always_comb begin
    irq_set = '0;
    irq_set[NumSrc-1:0] = src_irq_i;
    irq_set[IrqCmdErr] = cmd_refused;
    irq_set[IrqHalted] = halt;
    irq_set[IrqEvtDrop] = evt_drop_i;
    irq_set[IrqTrigMerged] = trig_merged_i;
    irq_set[IrqSlotDone] = slot_rd_done_i;
  end

  assign irq_clear   = (wr_ok && addr_q == RegIrqStatus) ? wdata_q[IrqW-1:0] : '0;
  assign error_write = wr_ok && addr_q == RegError;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q  <= '0;
      cmd_refused_q <= 1'b0;
      pop_empty_q   <= 1'b0;
    end else begin
      irq_status_q  <= (irq_status_q & ~irq_clear) | irq_set;
      cmd_refused_q <= (cmd_refused_q && !(error_write && wdata_q[0])) || cmd_refused;
      pop_empty_q   <= (pop_empty_q && !(error_write && wdata_q[1])) || pop_empty;
    end
  end

  assign irq_o = |(irq_status_q & irq_enable_q);

  // CONFIGURATION
  word_t cfg_word;

  gz_lat_regs_cfg u_cfg (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .addr_i (addr_q),
      .write_i(wr_ok),
      .wdata_i(wdata_q),
      .wmask_i(wmask_q),
      .arm_i  (arm),
      .cfg_o  (cfg_o),
      .word_o (cfg_word)
  );

  // STATISTICS
  word_t stat_word;

  gz_lat_regs_stat u_stat (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .addr_i       (addr_q),
      .read_i       (rd_done),
      .class_stat_i (class_stat_i),
      .total_stat_i (total_stat_i),
      .block_cnt_i  (block_cnt_i),
      .evt_drops_i  (evt_drops_i),
      .trig_merges_i(trig_merges_i),
      .now_i        (now_i),
      .word_o       (stat_word)
  );

  // READ MUX
  word_t ctrl_word;
  word_t status_word;
  word_t slot_info_word;

  assign status_word = {
    7'd0, evt_level_i, 11'd0, stream_busy_i, slot_rd_busy_i, settling_i, run_state_q
  };
  assign slot_info_word = {
    4'd0,
    slot_info_i.id,
    1'b0,
    slot_info_i.opcode,
    1'b0,
    slot_info_i.cls,
    slot_info_i.changed,
    slot_info_i.old,
    slot_info_i.reported,
    slot_info_i.valid
  };

  always_comb begin
    ctrl_word = '0;
    if (addr_q >= RegEvtData0 && addr_q <= RegEvtDataLast) begin
      ctrl_word = evt_data_i[WordW*addr_q[3:2]+:WordW];
    end else begin
      case (addr_q)
        RegId:         ctrl_word = LatIdValue;
        RegVersion:    ctrl_word = LatVersionValue;
        RegStatus:     ctrl_word = status_word;
        RegIrqStatus:  ctrl_word = WordW'(irq_status_q);
        RegIrqEnable:  ctrl_word = WordW'(irq_enable_q);
        RegError:      ctrl_word = {30'd0, pop_empty_q, cmd_refused_q};
        RegSettle:     ctrl_word = WordW'(settle_q);
        RegRecCtrl:    ctrl_word = WordW'(stream_en_q);
        RegCaps:       ctrl_word = CapsValue;
        RegEvtStatus:  ctrl_word = WordW'(evt_valid_i);
        RegSlotIndex:  ctrl_word = WordW'(slot_index_q);
        RegSlotStatus: ctrl_word = {30'd0, slot_done_q, slot_rd_busy_i};
        RegSlotInfo:   ctrl_word = slot_info_word;
        RegSlotStart:  ctrl_word = slot_info_i.start;
        RegSlotAge:    ctrl_word = slot_info_i.age;
        RegSlotAddrLo: ctrl_word = slot_info_i.addr[31:0];
        RegSlotAddrHi: ctrl_word = slot_info_i.addr[63:32];
        default:       ;
      endcase
    end
  end

  assign prdata_o = rd_done ? (hist_q ? hist_rdata_i : ctrl_word | cfg_word | stat_word) : '0;
  assign pslverr_o = done && (pwrite_i ? wr_err : !mapped_q);

  // OUTPUTS
  assign run_state_o = run_state_q;
  assign settle_o = settle_q;
  assign stream_en_o = stream_en_q;
  assign slot_rd_index_o = SlotMaxW'(slot_index_q);

  // The protection type is ignored.
  logic unused_inputs;
  assign unused_inputs = ^pprot_i;

  // ASSERTIONS
  `GZ_ASSERT_INIT(a_id_width, IdW >= 1 && IdW <= IdMaxW)
  `GZ_ASSERT_INIT(a_addr_width, AddrW >= 1 && AddrW <= AddrMaxW)
  `GZ_ASSERT_INIT(a_slots, Slots >= 64 && Slots <= SlotsMax && (Slots & (Slots - 1)) == 0)

  // APB protocol; an access phase may also follow a stalled one
  `GZ_ASSERT(a_apb_setup_then_access, psel_i && !penable_i |=> psel_i && penable_i)
  `GZ_ASSERT(a_apb_access_held, psel_i && penable_i && !pready_o |=> psel_i && penable_i)
  `GZ_ASSERT(a_apb_access_stable, psel_i && penable_i |-> $stable(paddr_i) && $stable(pwrite_i)
                                  && (!pwrite_i || ($stable(pwdata_i) && $stable(pstrb_i))))
  `GZ_ASSERT_KNOWN_IF(a_apb_ctrl_known, {penable_i, pwrite_i, paddr_i}, psel_i)
  `GZ_ASSERT_KNOWN_IF(a_apb_wdata_known, {pwdata_i, pstrb_i}, psel_i && pwrite_i)
  `GZ_ASSERT(a_addr_held, access |-> addr_q == setup_addr)
  // rst_ni is sampled here too: disable iff sees the reset release at the
  // edge that ends reset, when pready_o still samples low.
  `GZ_ASSERT(a_wait_only_on_hist, rst_ni && !pready_o |-> hist_wait)
  `GZ_ASSERT(a_wait_one_cycle, hist_wait && hist_pipe_q[0] |=> pready_o)
  `GZ_ASSERT_KNOWN_IF(a_prdata_known, prdata_o, rd_done)
  // the response is zero outside the cycle that completes a transfer
  `GZ_ASSERT(a_prdata_idle_zero, !(psel_i && penable_i && pready_o && !pwrite_i) |-> prdata_o == '0)
  `GZ_ASSERT(a_pslverr_on_done, pslverr_o |-> psel_i && penable_i && pready_o)
  `GZ_ASSERT_KNOWN_IF(a_irq_known, irq_o, 1'b1)

  // commands and run state
  `GZ_ASSERT(a_one_command, $onehot0({arm, disarm, clear_o, evt_pop_o, slot_rd_o}))
  `GZ_ASSERT(a_pop_allowed, evt_pop_o |-> evt_level_i != '0 && !stream_busy_i && !stream_en_q)
  `GZ_ASSERT(a_slot_rd_allowed, slot_rd_o |-> !slot_rd_busy_i)
  `GZ_ASSERT(a_run_state_legal, run_state_q inside {ST_DISARMED, ST_ARMED, ST_HALTED})
  `GZ_ASSERT(a_halted_from_armed, run_state_q == ST_HALTED && $past(run_state_q)
                                  != ST_HALTED |-> $past(run_state_q) == ST_ARMED)
  `GZ_ASSERT_KNOWN_IF(a_unit_inputs_known, {slot_rd_busy_i, slot_rd_done_i, evt_level_i,
                                            stream_busy_i, halt_i}, 1'b1)
  `GZ_ASSERT_KNOWN_IF(a_irq_inputs_known, {src_irq_i, evt_drop_i, trig_merged_i}, 1'b1)

  `GZ_COVER(c_slverr, pslverr_o)
  `GZ_COVER(c_irq_set_and_clear, (irq_set & irq_clear) != '0)
  `GZ_COVER(c_halt_and_disarm, halt_i && disarm && run_state_q == ST_ARMED)
  `GZ_COVER(c_hist_read, rd_done && hist_q)
  `GZ_COVER(c_hist_reissue, hist_rd_o && penable_i)

endmodule
