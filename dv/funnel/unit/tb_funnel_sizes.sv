// Clock, watchdog and verdict of a unit testbench that runs one bench at each size.
module tb_funnel_sizes
  import tb_funnel_unit_pkg::*;
(
    output logic clk_o,
    input  bit   done_i  [Benches],
    input  int   errors_i[Benches]
);

  initial clk_o = 1'b0;
  always #5 clk_o = !clk_o;

  tb_funnel_watchdog u_watchdog (.clk_i(clk_o));

  initial begin
    int total;
    total = 0;
    for (int b = 0; b < Benches; b++) begin
      wait (done_i[b]);
      total += errors_i[b];
    end
    finish_test(total);
  end

endmodule
