// Cycle watchdog of a funnel testbench, stretched by +max_cycles.
module tb_funnel_watchdog #(
    parameter int unsigned Cycles = 200000
) (
    input logic clk_i
);

  initial begin
    int unsigned max_cycles;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = Cycles;
    repeat (max_cycles) @(posedge clk_i);
    $error("watchdog: %0d cycles", max_cycles);
    $display("TEST FAILED");
    $finish;
  end

endmodule
