// Stand-in for the funnel driven by a second copy of the reference model, to check the testbench itself.
module tb_funnel_ideal
  import gz_funnel_model_pkg::*;
#(
    parameter int Inputs = 8,
    parameter int Entries = 4096
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic [Inputs-1:0]           src_valid_i,
    output logic [Inputs-1:0]           src_ready_o,
    input  logic [Inputs-1:0][127:0]    src_data_i,
    input  logic [Inputs-1:0]           mon_trig_i,
    output logic [Inputs-1:0]           mon_trig_ack_o,
    output logic [Inputs-1:0]           mon_halt_o,
    output logic                        trig_o,
    input  logic                        trig_ack_i,
    input  logic                        halt_i,
    input  logic                        psel_i,
    input  logic                        penable_i,
    input  logic                        pwrite_i,
    input  logic [11:0]                 paddr_i,
    input  logic [31:0]                 pwdata_i,
    input  logic [3:0]                  pstrb_i,
    input  logic [2:0]                  pprot_i,
    output logic                        pready_o,
    output logic [31:0]                 prdata_o,
    output logic                        pslverr_o,
    output logic                        irq_o
);
  fun_model model;

  initial begin
    model = new(Inputs, Entries);
    src_ready_o = '0;
    mon_trig_ack_o = '0;
    mon_halt_o = '0;
    trig_o = 1'b0;
    pready_o = 1'b0;
    prdata_o = '0;
    pslverr_o = 1'b0;
    irq_o = 1'b0;
  end

  function automatic fun_sample_t pins();
    fun_sample_t s;
    s.edge_no = 0;
    s.rst_n = rst_ni;
    s.src_valid = 16'(src_valid_i);
    s.src_ready = 16'(src_ready_o);
    s.src_data = '0;
    for (int n = 0; n < Inputs; n++) s.src_data[n] = src_data_i[n];
    s.mon_trig = 16'(mon_trig_i);
    s.mon_trig_ack = 16'(mon_trig_ack_o);
    s.mon_halt = 16'(mon_halt_o);
    s.trig = trig_o;
    s.trig_ack = trig_ack_i;
    s.halt = halt_i;
    s.psel = psel_i;
    s.penable = penable_i;
    s.pwrite = pwrite_i;
    s.paddr = paddr_i;
    s.pwdata = pwdata_i;
    s.pstrb = pstrb_i;
    s.pready = pready_o;
    s.prdata = prdata_o;
    s.pslverr = pslverr_o;
    s.irq = irq_o;
    return s;
  endfunction

  // The testbench drives its inputs by two time units after an edge, so the
  // outputs are worked out at three.
  always @(posedge clk_i) begin
    fun_sample_t s;
    fun_expect_t e;
    s = pins();
    e = model.expect_cycle(s);
    model.step(s);
    #3;
    e = model.expect_cycle(pins());
    src_ready_o = Inputs'(e.src_ready);
    mon_trig_ack_o = Inputs'(e.ack);
    mon_halt_o = Inputs'(e.halt);
    trig_o = e.trig;
    irq_o = e.irq;
    pready_o = e.pready;
    pslverr_o = e.pslverr;
    prdata_o = e.prdata;
  end

  always @(negedge rst_ni) begin
    src_ready_o = '0;
    mon_trig_ack_o = '0;
    mon_halt_o = '0;
    trig_o = 1'b0;
    irq_o = 1'b0;
    pready_o = 1'b0;
    pslverr_o = 1'b0;
  end
endmodule
