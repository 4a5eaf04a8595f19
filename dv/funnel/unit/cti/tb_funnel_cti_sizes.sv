// Cross-trigger matrix testbench at the smallest and the largest input counts.
module tb_funnel_cti_2;

  tb_funnel_cti #(.Inputs(2)) u_tb ();

endmodule

module tb_funnel_cti_16;

  tb_funnel_cti #(.Inputs(16)) u_tb ();

endmodule
