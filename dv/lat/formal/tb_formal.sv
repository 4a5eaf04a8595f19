// Random-input testbench that runs one gz_lat formal harness in the simulator.
`ifndef FV_TOP
`define FV_TOP fv_evfifo
`endif

module tb_formal;

  localparam int unsigned FreeW = 64;
  localparam int unsigned ResetCycles = 8;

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

  // New inputs on the falling edge
  task automatic next_cycle();
    @(negedge clk);
    free = {$urandom(), $urandom()};
  endtask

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

    repeat (3) next_cycle();
    rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
      next_cycle();

      // RESET PULSE
      if ($urandom_range(4095) == 0) begin
        rst_n = 1'b0;
        resets++;
        repeat (ResetCycles) next_cycle();
        rst_n = 1'b1;
      end
    end

    next_cycle();
    $display("%0d cycles, %0d reset pulses", cycles, resets);
    $display("TEST PASSED");
    $finish;
  end

endmodule
