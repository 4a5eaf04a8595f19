// Unit testbench of the funnel input ports at 16, 3 and 2 inputs.
module tb_funnel_in;

  localparam int Benches = 3;

  logic clk = 1'b0;
  always #5 clk = !clk;

  bit done[Benches];
  int errors[Benches];

  tb_funnel_in_bench #(
      .Inputs(16)
  ) u_wide (
      .clk_i   (clk),
      .done_o  (done[0]),
      .errors_o(errors[0])
  );

  tb_funnel_in_bench #(
      .Inputs(3)
  ) u_small (
      .clk_i   (clk),
      .done_o  (done[1]),
      .errors_o(errors[1])
  );

  tb_funnel_in_bench #(
      .Inputs(2)
  ) u_min (
      .clk_i   (clk),
      .done_o  (done[2]),
      .errors_o(errors[2])
  );

  // WATCHDOG
  initial begin
    int unsigned max_cycles;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 200000;
    repeat (max_cycles) @(posedge clk);
    $error("watchdog: %0d cycles", max_cycles);
    $display("TEST FAILED");
    $finish;
  end

  initial begin
    int total;
    wait (done[0] && done[1] && done[2]);
    total = errors[0] + errors[1] + errors[2];
    if (total == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", total);
    $finish;
  end

endmodule
