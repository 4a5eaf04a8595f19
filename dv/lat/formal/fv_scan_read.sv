// Harness for SLOT_READ through the scanner, and in the simulator the register file too: done within Slots + 8 cycles.
module fv_scan_read
  import gz_lat_pkg::*;
#(
    parameter int unsigned IdW   = 6,
    parameter int unsigned AddrW = 1,
    parameter int unsigned Slots = 64
) (
    input logic        clk_i,
    input logic        rst_ni,
    input logic [63:0] free_i
);

  `include "gz_assert.svh"

  localparam int unsigned Bound = Slots + 8;
  localparam int unsigned WaitW = $clog2(Bound + 1);

  // FABRIC
  // The table gives the reads something to find; responses come at half the
  // rate of requests.
  lat_req_t req;
  lat_rsp_t rsp0;
  lat_rsp_t rsp1;

  always_comb begin
    req        = '0;
    req.valid  = free_i[53];
    req.id     = IdMaxW'(free_i[59:54]);
    req.cls    = free_i[58:56];
    req.opcode = free_i[46:40];
    req.addr   = AddrMaxW'(free_i[3]);
    req.ts     = TsW'(free_i[34:3]);

    rsp0       = '0;
    rsp0.valid = free_i[60] && free_i[61];
    rsp0.id    = IdMaxW'(free_i[27:22]);
    rsp0.kind  = rsp_kind_e'(free_i[29:28]);

    rsp1       = '0;
    rsp1.valid = free_i[62] && free_i[63];
    rsp1.id    = IdMaxW'(free_i[37:32]);
    rsp1.kind  = rsp_kind_e'(free_i[39:38]);
  end

  // UNITS
  lat_slot_evt_t   [         2:0]             slot_evt;
  logic                                       pay_we;
  logic            [SlotMaxW-1:0]             pay_slot;
  lat_scan_pay_t                              pay;
  logic            [SlotMaxW-1:0]             scan_slot;
  lat_slot_state_t                            scan_state;
  lat_scan_set_t                              scan_set;
  run_state_e                                 run_state;
  cfg_t                                       cfg;
  logic                                       slot_rd;
  logic            [SlotMaxW-1:0]             slot_rd_index;
  logic                                       slot_rd_busy;
  logic                                       slot_rd_done;
  lat_slot_info_t                             slot_info;
  logic            [ Classes-1:0][StampW-1:0] timeout;

  for (genvar c = 0; c < Classes; c++) begin : g_timeout
    assign timeout[c] = cfg.cls[c].timeout;
  end

  gz_lat_table #(
      .IdW  (IdW),
      .AddrW(AddrW),
      .Slots(Slots)
  ) u_table (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .req_i       (req),
      .rsp0_i      (rsp0),
      .rsp1_i      (rsp1),
      .count_upd_o (),
      .slot_evt_o  (slot_evt),
      .pay_we_o    (pay_we),
      .pay_slot_o  (pay_slot),
      .pay_o       (pay),
      .scan_slot_i (scan_slot),
      .scan_state_o(scan_state),
      .scan_set_i  (scan_set),
      .rsp0_res_o  (),
      .rsp1_res_o  (),
      .req_res_o   ()
  );

  // COMMANDS
  // The proof drives the scanner's command port directly, and the simulation
  // goes through APB and the register file.
`ifdef FORMAL
  assign slot_rd = free_i[0] && !slot_rd_busy;
  assign slot_rd_index = SlotMaxW'(free_i[6:1]);
  assign run_state = free_i[7] ? ST_ARMED : ST_DISARMED;
  assign cfg = '0;
`else
  // APB REQUESTER
  // One transfer at a time, a setup cycle and an access phase held until
  // pready_o. A quarter of the transfers are SLOT_READ commands and a quarter
  // write SLOT_INDEX; the rest go to any address.
  logic        psel_q;
  logic        penable_q;
  logic        pwrite_q;
  logic [11:0] paddr_q;
  logic [31:0] pwdata_q;
  logic [ 3:0] pstrb_q;
  logic        pready;
  logic        start;

  assign start = free_i[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      psel_q    <= 1'b0;
      penable_q <= 1'b0;
      pwrite_q  <= 1'b0;
      paddr_q   <= '0;
      pwdata_q  <= '0;
      pstrb_q   <= '0;
    end else if (!psel_q) begin
      if (start) begin
        psel_q    <= 1'b1;
        penable_q <= 1'b0;
        pstrb_q   <= free_i[51:48];
        case (free_i[2:1])
          2'd0: begin
            pwrite_q <= 1'b1;
            paddr_q  <= RegCmd;
            pwdata_q <= 32'd1 << CmdSlotRead;
            pstrb_q  <= 4'hF;
          end
          2'd1: begin
            pwrite_q <= 1'b1;
            paddr_q  <= RegSlotIndex;
            pwdata_q <= free_i[34:3];
          end
          default: begin
            pwrite_q <= free_i[47];
            paddr_q  <= free_i[46:35];
            pwdata_q <= free_i[34:3];
          end
        endcase
      end
    end else if (!penable_q) begin
      penable_q <= 1'b1;
    end else if (pready) begin
      psel_q    <= 1'b0;
      penable_q <= 1'b0;
    end
  end

  gz_lat_regs #(
      .IdW  (IdW),
      .AddrW(AddrW),
      .Slots(Slots)
  ) u_regs (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .psel_i         (psel_q),
      .penable_i      (penable_q),
      .pwrite_i       (pwrite_q),
      .paddr_i        (paddr_q),
      .pwdata_i       (pwdata_q),
      .pstrb_i        (pstrb_q),
      .pprot_i        ('0),
      .pready_o       (pready),
      .prdata_o       (),
      .pslverr_o      (),
      .irq_o          (),
      .halt_i         (free_i[52]),
      .run_state_o    (run_state),
      .cfg_o          (cfg),
      .clear_o        (),
      .settle_o       (),
      .stream_en_o    (),
      .now_i          ('0),
      .settling_i     (1'b0),
      .class_stat_i   ('0),
      .total_stat_i   ('0),
      .block_cnt_i    ('0),
      .evt_drops_i    ('0),
      .trig_merges_i  ('0),
      .hist_rd_o      (),
      .hist_idx_o     (),
      .hist_rdata_i   ('0),
      .slot_rd_o      (slot_rd),
      .slot_rd_index_o(slot_rd_index),
      .slot_rd_busy_i (slot_rd_busy),
      .slot_rd_done_i (slot_rd_done),
      .slot_info_i    (slot_info),
      .evt_pop_o      (),
      .evt_level_i    ('0),
      .evt_data_i     ('0),
      .evt_valid_i    (1'b0),
      .stream_busy_i  (1'b0),
      .src_irq_i      ('0),
      .evt_drop_i     (1'b0),
      .trig_merged_i  (1'b0)
  );

`endif

  gz_lat_scan #(
      .AddrW(AddrW),
      .Slots(Slots)
  ) u_scan (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .now_i          ('0),
      .run_state_i    (run_state),
      .timeout_i      (timeout),
      .pay_we_i       (pay_we),
      .pay_slot_i     (pay_slot),
      .pay_i          (pay),
      .slot_evt_i     (slot_evt),
      .scan_slot_o    (scan_slot),
      .scan_state_i   (scan_state),
      .scan_set_o     (scan_set),
      .tmo_o          (),
      .slot_rd_i      (slot_rd),
      .slot_rd_index_i(slot_rd_index),
      .slot_rd_busy_o (slot_rd_busy),
      .slot_rd_done_o (slot_rd_done),
      .slot_info_o    (slot_info)
  );

  // READ IN FLIGHT
  // The scanner's done strobe sets SLOT_STATUS.done at the edge that ends its
  // cycle, so a read whose strobe is high with wait_q at Bound - 1 is in time.
  logic             pending_q;
  logic [WaitW-1:0] wait_q;  // edges since the command edge
  logic             done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
      wait_q    <= '0;
      done_q    <= 1'b0;
    end else begin
      done_q <= slot_rd_done;
      if (slot_rd) begin
        pending_q <= 1'b1;
        wait_q    <= '0;
      end else if (pending_q && slot_rd_done) begin
        pending_q <= 1'b0;
      end else if (pending_q && wait_q != WaitW'(Bound)) begin
        wait_q <= wait_q + 1'b1;
      end
    end
  end

  // A waiting read is picked when the scan index reaches its slot, and its
  // strobe follows two edges later; this bounds wait_q at every step.
  localparam int unsigned SlotW = $clog2(Slots);

  logic [SlotW-1:0] distance;  // edges until the scan index reaches the slot
  logic pick_late;

  assign distance = u_scan.rd_index_q - u_scan.scan_idx_q;
  assign pick_late =
      (pending_q && !u_scan.read_rd_q && !u_scan.cmp_rd_q && 32'(wait_q) + 32'(distance) > Slots - 1)
      || (u_scan.read_rd_q && (wait_q > WaitW'(Slots) || !u_scan.read_valid_q
                               || distance != SlotW'(Slots - 1)))
      || (u_scan.cmp_rd_q && (wait_q > WaitW'(Slots + 1) || !u_scan.cmp_valid_q
                              || distance != SlotW'(Slots - 2)));

  logic not_busy;
  logic busy_unasked;
  logic late;
  logic busy_after_done;
  logic done_stray;

  assign not_busy        = pending_q && !slot_rd_busy;
  assign busy_unasked    = (slot_rd_busy || u_scan.read_rd_q || u_scan.cmp_rd_q) && !pending_q;
  assign late            = pending_q && !slot_rd_done && wait_q >= WaitW'(Bound - 1);
  assign busy_after_done = done_q && slot_rd_busy;
  assign done_stray      = slot_rd_done && !pending_q;

  // PROOF FORM
`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
  end

  // reach of the cover run: the longest wait is Slots + 2 cycles
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      r_done : cover (slot_rd_done);
      r_done_changed : cover (slot_rd_done && u_scan.info_d.changed);
      r_done_longest : cover (slot_rd_done && wait_q == WaitW'(Slots + 1));
    end
  end
`endif

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      p_busy_until_done : assert (!not_busy);
      p_busy_asked : assert (!busy_unasked);
      p_pick_in_time : assert (!pick_late);
      p_read_bound : assert (!late);
      p_busy_clears : assert (!busy_after_done);
      p_done_asked : assert (!done_stray);
    end
  end

  // SIMULATION FORM
  `GZ_ASSERT(a_busy_until_done, pending_q |-> slot_rd_busy)
  `GZ_ASSERT(a_busy_asked, !busy_unasked)
  `GZ_ASSERT(a_pick_in_time, !pick_late)
  `GZ_ASSERT(a_read_bound, slot_rd |-> ##[1:Bound] slot_rd_done)
  `GZ_ASSERT(a_busy_clears, slot_rd_done |=> !slot_rd_busy)
  `GZ_ASSERT(a_done_asked, slot_rd_done |-> pending_q)
  `GZ_COVER(c_read_changed, slot_rd_done && u_scan.info_d.changed)

  // SLOT_STATUS and IRQ_STATUS as software reads them, in the simulator only
`ifndef FORMAL
  logic status_done;
  logic irq_done;

  assign status_done = u_regs.slot_done_q;
  assign irq_done    = u_regs.irq_status_q[IrqSlotDone];

  `GZ_ASSERT(a_status_busy, slot_rd |=> slot_rd_busy && !status_done)
  `GZ_ASSERT(a_status_bound, slot_rd |-> ##[1:Bound+1] status_done)
  `GZ_ASSERT(a_status_done, slot_rd_done |=> status_done && irq_done && !slot_rd_busy)
`endif

`ifndef FORMAL
  int unsigned reads = 0;
  int unsigned longest = 0;

  always @(posedge clk_i) begin
    if (rst_ni && pending_q && slot_rd_done) begin
      reads <= reads + 1;
      if (32'(wait_q) + 1 > longest) begin
        longest <= 32'(wait_q) + 1;
      end
    end
  end

  final begin
    $display("fv_scan_read: %0d slot reads, longest %0d cycles to done", reads, longest);
  end
`endif

endmodule
