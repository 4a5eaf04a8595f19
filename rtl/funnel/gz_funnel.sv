// Trace funnel top level: merges monitor record streams into an on-chip buffer under cross-triggers.
module gz_funnel
  import gz_funnel_pkg::*;
#(
    parameter int unsigned Inputs = 8,
    parameter int unsigned Entries = 4096,
    localparam int unsigned AddrW = $clog2(Entries)
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,

    // record inputs
    input  logic [Inputs-1:0]            src_valid_i,
    output logic [Inputs-1:0]            src_ready_o,
    input  logic [Inputs-1:0][RecW-1:0]  src_data_i,

    // monitor trigger pairs and halts
    input  logic [Inputs-1:0]            mon_trig_i,
    output logic [Inputs-1:0]            mon_trig_ack_o,
    output logic [Inputs-1:0]            mon_halt_o,

    // upward pair
    output logic                         trig_o,
    input  logic                         trig_ack_i,
    input  logic                         halt_i,

    // APB4 completer
    input  logic                         psel_i,
    input  logic                         penable_i,
    input  logic                         pwrite_i,
    input  logic [11:0]                  paddr_i,
    input  logic [31:0]                  pwdata_i,
    input  logic [3:0]                   pstrb_i,
    input  logic [2:0]                   pprot_i,
    output logic                         pready_o,
    output logic [31:0]                  prdata_o,
    output logic                         pslverr_o,
    output logic                         irq_o
);

  `include "gz_assert.svh"

  // PARAMETER CHECKS
  if (Inputs < 2 || Inputs > MaxInputs) begin : g_bad_inputs
    $error("Inputs must be 2 to 16");
  end
  if (Entries < 1024 || Entries > MaxEntries || (1 << AddrW) != Entries) begin : g_bad_entries
    $error("Entries must be a power of two from 1024 to 16384");
  end

  // RESET
  logic rst_n;

  gz_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // REGISTER FILE SIGNALS
  cfg_t                   cfg;
  logic [Inputs-1:0]      input_en;
  logic [LevelW-1:0]      watermark;
  logic                   cmd_arm;
  logic                   cmd_disarm;
  logic                   cmd_pulse;
  logic [Channels-1:0]    cmd_pulse_chan;
  logic                   cmd_clear;
  logic                   fetch;
  logic                   rdptr_we;
  logic [AddrW-1:0]       rdptr_wdata;
  logic [InputW-1:0]      taken_index;
  logic [CountW-1:0]      taken_count;
  logic [SourceW-1:0]     events_index;
  logic [EventCountW-1:0] events_count;
  logic [EventCountW-1:0] merged_count;
  logic [EventCountW-1:0] lost_count;

  // CAPTURE CONTROL SIGNALS
  run_state_e        state;
  cap_status_t       cap_status;
  logic              fetch_ok;
  logic [AddrW-1:0]  rdptr;
  logic [AddrW-1:0]  wr_addr;
  logic              open;
  logic              start_pend;
  start_rec_t        start_rec;
  logic              stop_pend;
  stop_rec_t         stop_rec;
  logic [TsW-1:0]    now;
  logic              irq_stopped;
  logic              irq_level;

  // MERGE SIGNALS
  logic [Inputs-1:0]            in_req;
  logic [Inputs-1:0][RecW-1:0]  in_head;
  logic [Inputs-1:0]            in_head_old;
  logic [Inputs-1:0]            in_grant;
  logic                         start_grant;
  logic                         cap_grant;
  logic                         stop_grant;
  logic                         ord_grant;
  logic                         wr_valid;
  entry_t                       wr_entry;

  // MATRIX SIGNALS
  logic                 capture;
  logic                 cap_pend;
  trig_evt_t            cap_evt;
  logic                 queue_valid;
  trig_evt_t            queue_head;
  logic                 queue_pop;
  logic [Channels-1:0]  irq_chan;
  logic                 irq_lost;

  // BUFFER SIGNALS
  logic   rd_load;
  logic   rd_done;
  entry_t hold;

  // INPUT PORTS
  logic              capturing;
  logic [Inputs-1:0] take_en;

  assign capturing = (state == StArmed) || (state == StPost);
  assign take_en = capturing ? input_en : '0;

  gz_funnel_in #(
      .Inputs(Inputs)
  ) u_in (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .src_valid_i  (src_valid_i),
      .src_ready_o  (src_ready_o),
      .src_data_i   (src_data_i),
      .take_en_i    (take_en),
      .arm_i        (cmd_arm),
      .clear_i      (cmd_clear),
      .req_o        (in_req),
      .head_o       (in_head),
      .head_old_o   (in_head_old),
      .grant_i      (in_grant),
      .taken_index_i(taken_index),
      .taken_o      (taken_count)
  );

  // MERGE
  gz_funnel_arb #(
      .Inputs(Inputs)
  ) u_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .arm_i        (cmd_arm),
      .open_i       (open),
      .in_req_i     (in_req),
      .in_head_i    (in_head),
      .in_head_old_i(in_head_old),
      .in_grant_o   (in_grant),
      .queue_valid_i(queue_valid),
      .queue_head_i (queue_head),
      .queue_pop_o  (queue_pop),
      .start_pend_i (start_pend),
      .start_rec_i  (start_rec),
      .cap_pend_i   (cap_pend),
      .cap_evt_i    (cap_evt),
      .stop_pend_i  (stop_pend),
      .stop_rec_i   (stop_rec),
      .start_grant_o(start_grant),
      .cap_grant_o  (cap_grant),
      .stop_grant_o (stop_grant),
      .ord_grant_o  (ord_grant),
      .wr_valid_o   (wr_valid),
      .wr_entry_o   (wr_entry)
  );

  // CROSS-TRIGGER MATRIX
  gz_funnel_cti #(
      .Inputs(Inputs)
  ) u_cti (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .mon_trig_i     (mon_trig_i),
      .mon_trig_ack_o (mon_trig_ack_o),
      .mon_halt_o     (mon_halt_o),
      .trig_o         (trig_o),
      .trig_ack_i     (trig_ack_i),
      .halt_i         (halt_i),
      .cfg_i          (cfg),
      .pulse_i        (cmd_pulse),
      .pulse_chan_i   (cmd_pulse_chan),
      .clear_i        (cmd_clear),
      .state_i        (state),
      .now_i          (now),
      .capture_o      (capture),
      .cap_pend_o     (cap_pend),
      .cap_evt_o      (cap_evt),
      .cap_grant_i    (cap_grant),
      .queue_valid_o  (queue_valid),
      .queue_head_o   (queue_head),
      .queue_pop_i    (queue_pop),
      .irq_chan_o     (irq_chan),
      .irq_lost_o     (irq_lost),
      .events_index_i (events_index),
      .events_o       (events_count),
      .merged_o       (merged_count),
      .lost_o         (lost_count)
  );

  // CAPTURE CONTROL
  gz_funnel_cap #(
      .Inputs (Inputs),
      .Entries(Entries)
  ) u_cap (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .cfg_i        (cfg),
      .input_en_i   (input_en),
      .watermark_i  (watermark),
      .arm_i        (cmd_arm),
      .disarm_i     (cmd_disarm),
      .capture_i    (capture),
      .start_grant_i(start_grant),
      .cap_grant_i  (cap_grant),
      .stop_grant_i (stop_grant),
      .ord_grant_i  (ord_grant),
      .open_o       (open),
      .start_pend_o (start_pend),
      .start_rec_o  (start_rec),
      .stop_pend_o  (stop_pend),
      .stop_rec_o   (stop_rec),
      .wr_addr_o    (wr_addr),
      .fetch_i      (fetch),
      .rd_load_i    (rd_load),
      .rdptr_we_i   (rdptr_we),
      .rdptr_i      (rdptr_wdata),
      .rdptr_o      (rdptr),
      .fetch_ok_o   (fetch_ok),
      .state_o      (state),
      .status_o     (cap_status),
      .now_o        (now),
      .irq_stopped_o(irq_stopped),
      .irq_level_o  (irq_level)
  );

  // TRACE BUFFER
  gz_funnel_buf #(
      .Entries(Entries)
  ) u_buf (
      .clk_i     (clk_i),
      .rst_ni    (rst_n),
      .wr_valid_i(wr_valid),
      .wr_addr_i (wr_addr),
      .wr_entry_i(wr_entry),
      .rd_req_i  (fetch),
      .rd_addr_i (rdptr),
      .rd_load_o (rd_load),
      .rd_done_o (rd_done),
      .hold_o    (hold)
  );

  // REGISTER FILE
  gz_funnel_regs #(
      .Inputs (Inputs),
      .Entries(Entries)
  ) u_regs (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .psel_i         (psel_i),
      .penable_i      (penable_i),
      .pwrite_i       (pwrite_i),
      .paddr_i        (paddr_i),
      .pwdata_i       (pwdata_i),
      .pstrb_i        (pstrb_i),
      .pprot_i        (pprot_i),
      .pready_o       (pready_o),
      .prdata_o       (prdata_o),
      .pslverr_o      (pslverr_o),
      .irq_o          (irq_o),
      .cfg_o          (cfg),
      .input_en_o     (input_en),
      .watermark_o    (watermark),
      .arm_o          (cmd_arm),
      .disarm_o       (cmd_disarm),
      .pulse_o        (cmd_pulse),
      .pulse_chan_o   (cmd_pulse_chan),
      .clear_o        (cmd_clear),
      .status_i       (cap_status),
      .fetch_ok_i     (fetch_ok),
      .fetch_o        (fetch),
      .rdptr_we_o     (rdptr_we),
      .rdptr_o        (rdptr_wdata),
      .rd_done_i      (rd_done),
      .hold_i         (hold),
      .now_i          (now),
      .capture_i      (capture),
      .irq_stopped_i  (irq_stopped),
      .irq_level_i    (irq_level),
      .irq_lost_i     (irq_lost),
      .irq_chan_i     (irq_chan),
      .taken_index_o  (taken_index),
      .taken_i        (taken_count),
      .events_index_o (events_index),
      .events_i       (events_count),
      .merged_i       (merged_count),
      .lost_i         (lost_count)
  );

  // ASSERTIONS
  `GZ_ASSERT(a_one_grant, $onehot0({in_grant, queue_pop, start_grant, cap_grant, stop_grant}))
  `GZ_ASSERT(a_ord_grant, ord_grant == (|in_grant || queue_pop))
  `GZ_ASSERT_KNOWN_IF(a_ready_known, src_ready_o, 1'b1)
  `GZ_ASSERT_KNOWN_IF(a_trig_known, trig_o, 1'b1)
  `GZ_ASSERT_KNOWN_IF(a_irq_known, irq_o, 1'b1)

endmodule
