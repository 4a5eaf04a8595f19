// Age scanner testbench at the default table size.
module tb_scan_256;

  tb_scan #(.Slots(256)) u_tb ();

endmodule
