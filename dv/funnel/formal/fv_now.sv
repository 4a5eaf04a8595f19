// Harness for the capture unit's time counter against a plain 64-bit count.
module fv_now
  import gz_funnel_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [63:0] free_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  `include "gz_assert.svh"

  localparam int unsigned Inputs = 2;
  localparam int unsigned Entries = 1024;
  localparam int unsigned AddrW = $clog2(Entries);

  logic [TsW-1:0] now;

  // Every command, grant and read input is held low, so the unit stays
  // disarmed and only the counter moves.
  gz_funnel_cap #(
      .Inputs (Inputs),
      .Entries(Entries)
  ) u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_i        ('0),
      .input_en_i   ('0),
      .watermark_i  ('0),
      .arm_i        (1'b0),
      .disarm_i     (1'b0),
      .capture_i    (1'b0),
      .start_grant_i(1'b0),
      .cap_grant_i  (1'b0),
      .stop_grant_i (1'b0),
      .ord_grant_i  (1'b0),
      .open_o       (),
      .start_pend_o (),
      .start_rec_o  (),
      .stop_pend_o  (),
      .stop_rec_o   (),
      .wr_addr_o    (),
      .fetch_i      (1'b0),
      .rd_load_i    (1'b0),
      .rdptr_we_i   (1'b0),
      .rdptr_i      (AddrW'(0)),
      .rdptr_o      (),
      .fetch_ok_o   (),
      .state_o      (),
      .status_o     (),
      .now_o        (now),
      .irq_stopped_o(),
      .irq_level_o  ()
  );

  // REFERENCE COUNT
  logic [TsW-1:0] count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_q + 1'b1;
    end
  end

  // PROPERTIES
  logic p_count;
  logic p_helpers;

  assign p_count   = now == count_q;
  assign p_helpers = u_dut.now_carry_q == (&u_dut.now_low_q);

  // PROOF FORM
`ifdef FORMAL
  fv_start u_start (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  always_comb begin
    if (rst_ni) begin
      p_now_count : assert (p_count);
      p_induction : assert (p_helpers);
    end
  end
`endif

  // SIMULATION FORM
  `GZ_ASSERT(a_count, p_count)
  `GZ_ASSERT(a_helpers, p_helpers)

endmodule
