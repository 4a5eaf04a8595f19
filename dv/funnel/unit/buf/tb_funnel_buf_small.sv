// Trace buffer testbench at the smallest size, 1,024 entries.
module tb_funnel_buf_small;

  tb_funnel_buf #(
      .Entries(1024)
  ) u_tb ();

endmodule
