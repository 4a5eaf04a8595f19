// Unit testbench of the funnel merge at 16, 3 and 2 inputs.
module tb_funnel_arb;
  import tb_funnel_unit_pkg::*;

  logic clk;
  bit   done  [Benches];
  int   errors[Benches];

  tb_funnel_sizes u_sizes (
      .clk_o   (clk),
      .done_i  (done),
      .errors_i(errors)
  );

  for (genvar b = 0; b < Benches; b++) begin : g_bench
    tb_funnel_arb_bench #(
        .Inputs(BenchInputs[b])
    ) u_bench (
        .clk_i   (clk),
        .done_o  (done[b]),
        .errors_o(errors[b])
    );
  end

endmodule
