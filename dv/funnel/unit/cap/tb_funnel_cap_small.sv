// Capture control testbench at the small build: 3 inputs, 1,024 entries.
module tb_funnel_cap_small;

  tb_funnel_cap #(
      .Inputs (3),
      .Entries(1024)
  ) u_tb ();

endmodule
