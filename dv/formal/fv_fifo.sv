// Harness for gz_fifo: data are sequence numbers, so order, loss and duplication show.
module fv_fifo #(
    parameter int unsigned Depth = 3
) (
    input logic        clk_i,
    input logic        rst_ni,
    input logic [63:0] free_i
);

  `include "gz_assert.svh"

  localparam int unsigned Width = 4;  // sequence numbers wrap well after Depth
  localparam int unsigned CountW = $clog2(Depth + 1);

  logic              clear;
  logic              in_valid;
  logic              in_ready;
  logic [ Width-1:0] in_data;
  logic              out_valid;
  logic              out_ready;
  logic [ Width-1:0] out_data;
  logic [CountW-1:0] count;
  logic [ Width-1:0] in_seq_q;  // number of the next push
  logic [ Width-1:0] out_seq_q;  // number expected at the next pop

  // STIMULUS
  // Clear is kept rare so the FIFO fills in simulation too.
  assign clear = &free_i[3:0];
  assign in_valid = free_i[4];
  assign out_ready = free_i[5];
  assign in_data = in_seq_q;

  gz_fifo #(
      .Width(Width),
      .Depth(Depth)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_data_i  (in_data),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_data_o (out_data),
      .count_o    (count)
  );

  // SHADOW COUNTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_seq_q  <= '0;
      out_seq_q <= '0;
    end else if (clear) begin
      in_seq_q  <= '0;
      out_seq_q <= '0;
    end else begin
      if (in_valid && in_ready) begin
        in_seq_q <= in_seq_q + 1'b1;
      end
      if (out_valid && out_ready) begin
        out_seq_q <= out_seq_q + 1'b1;
      end
    end
  end

  logic [Width-1:0] held;
  assign held = in_seq_q - out_seq_q;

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
`endif

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      p_head_in_order : assert (!out_valid || out_data == out_seq_q);
      p_count : assert (Width'(count) == held && count <= CountW'(Depth));
      p_valid : assert (out_valid == (count != '0));
      p_ready : assert (in_ready == (count != CountW'(Depth)));
    end
  end

  // SIMULATION FORM
  `GZ_ASSERT(a_head_in_order, out_valid && out_ready |-> out_data == out_seq_q)
  `GZ_ASSERT(a_count, in_valid && in_ready && !(out_valid && out_ready) && !clear |=> count == $past
                      (count) + 1'b1)
  `GZ_ASSERT(a_count_pop,
             out_valid && out_ready && !(in_valid && in_ready) && !clear |=> count == $past(count)
             - 1'b1)
  `GZ_ASSERT(a_count_held, Width'(count) == held)
  `GZ_ASSERT(a_valid, out_valid == (count != '0))
  `GZ_ASSERT(a_ready, in_ready == (count != CountW'(Depth)))
  `GZ_COVER(c_full, !in_ready && in_valid && out_ready)
  `GZ_COVER(c_wrap, out_valid && out_ready && out_seq_q == '1)

endmodule
