// Trace buffer testbench at the largest size, 16,384 entries, with several macro rows a bank.
module tb_funnel_buf_large;

  tb_funnel_buf #(
      .Entries(16384)
  ) u_tb ();

endmodule
