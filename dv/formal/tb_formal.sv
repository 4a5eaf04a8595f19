// Random-stimulus testbench that runs a formal harness in simulation.
`ifndef FV_TOP
`define FV_TOP fv_fifo
`endif

module tb_formal;

  localparam int unsigned FreeW = 64;

  logic clk;
  logic rst_n;
  logic [FreeW-1:0] free;
  int unsigned cycles;
  int unsigned resets;

  `FV_TOP u_harness (
      .clk_i (clk),
      .rst_ni(rst_n),
      .free_i(free)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Inputs change on the falling edge, away from the sampling edge.
  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) begin
      cycles = 20000;
    end
    rst_n  = 1'b0;
    free   = '0;
    resets = 0;
    if ($test$plusargs("dump")) begin
      $dumpfile("harness.vcd");
      $dumpvars(0, u_harness);
    end
    repeat (3) begin
      free = {$urandom(), $urandom()};
      @(negedge clk);
    end
    rst_n = 1'b1;
    for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
      @(negedge clk);
      free = {$urandom(), $urandom()};

      // Occasional reset in mid-traffic. It lasts eight cycles because the trigger
      // unit's alignment checks look back across it by up to six.
      if ($urandom_range(4095) == 0) begin
        rst_n = 1'b0;
        resets++;
        repeat (8) begin
          @(negedge clk);
          free = {$urandom(), $urandom()};
        end
        rst_n = 1'b1;
      end
    end
    @(negedge clk);
    $display("%0d cycles, %0d resets in mid-traffic", cycles, resets);
    $display("TEST PASSED");
    $finish;
  end

endmodule
