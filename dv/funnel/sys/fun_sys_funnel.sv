// One trace funnel with every pin on a pin bundle, for the system testbenches.
module fun_sys_funnel #(
    parameter int Inputs = 3,
    parameter int Entries = 1024
) (
    gz_funnel_if bus
);

  logic [Inputs-1:0]        src_ready;
  logic [Inputs-1:0]        mon_trig_ack;
  logic [Inputs-1:0]        mon_halt;
  logic [Inputs-1:0][127:0] src_data;

  assign src_data = bus.src_data[Inputs-1:0];

  gz_funnel #(
      .Inputs (Inputs),
      .Entries(Entries)
  ) u_funnel (
      .clk_i         (bus.clk),
      .rst_ni        (bus.rst_n),
      .src_valid_i   (bus.src_valid[Inputs-1:0]),
      .src_ready_o   (src_ready),
      .src_data_i    (src_data),
      .mon_trig_i    (bus.mon_trig[Inputs-1:0]),
      .mon_trig_ack_o(mon_trig_ack),
      .mon_halt_o    (mon_halt),
      .trig_o        (bus.trig),
      .trig_ack_i    (bus.trig_ack),
      .halt_i        (bus.halt),
      .psel_i        (bus.psel),
      .penable_i     (bus.penable),
      .pwrite_i      (bus.pwrite),
      .paddr_i       (bus.paddr),
      .pwdata_i      (bus.pwdata),
      .pstrb_i       (bus.pstrb),
      .pprot_i       (bus.pprot),
      .pready_o      (bus.pready),
      .prdata_o      (bus.prdata),
      .pslverr_o     (bus.pslverr),
      .irq_o         (bus.irq)
  );

  assign bus.src_ready = 16'(src_ready);
  assign bus.mon_trig_ack = 16'(mon_trig_ack);
  assign bus.mon_halt = 16'(mon_halt);

endmodule
