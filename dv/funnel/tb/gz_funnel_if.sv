// Pin bundle between the testbench classes and the trace funnel, at 16 inputs.
interface gz_funnel_if (
    input logic clk
);
  // DRIVEN BY THE TESTBENCH
  logic                  rst_n;
  logic [15:0]           src_valid;
  logic [15:0][127:0]    src_data;
  logic [15:0]           mon_trig;
  logic                  trig_ack;
  logic                  halt;
  logic                  psel;
  logic                  penable;
  logic                  pwrite;
  logic [11:0]           paddr;
  logic [31:0]           pwdata;
  logic [3:0]            pstrb;
  logic [2:0]            pprot;

  // DRIVEN BY THE FUNNEL
  logic [15:0]           src_ready;
  logic [15:0]           mon_trig_ack;
  logic [15:0]           mon_halt;
  logic                  trig;
  logic                  pready;
  logic [31:0]           prdata;
  logic                  pslverr;
  logic                  irq;

  // VALUES SAMPLED AT EACH RISING EDGE
  // These hold the values of the cycle that ends with the edge, so the
  // classes read them one time unit after the edge without racing the flops.
  logic                  s_rst_n;
  logic [15:0]           s_src_valid;
  logic [15:0]           s_src_ready;
  logic [15:0][127:0]    s_src_data;
  logic [15:0]           s_mon_trig;
  logic [15:0]           s_mon_trig_ack;
  logic [15:0]           s_mon_halt;
  logic                  s_trig;
  logic                  s_trig_ack;
  logic                  s_halt;
  logic                  s_psel;
  logic                  s_penable;
  logic                  s_pwrite;
  logic [11:0]           s_paddr;
  logic [31:0]           s_pwdata;
  logic [3:0]            s_pstrb;
  logic                  s_pready;
  logic [31:0]           s_prdata;
  logic                  s_pslverr;
  logic                  s_irq;
  longint                edges;  // rising edges since time zero

  initial edges = 0;

  always @(posedge clk) begin
    s_rst_n        <= rst_n;
    s_src_valid    <= src_valid;
    s_src_ready    <= src_ready;
    s_src_data     <= src_data;
    s_mon_trig     <= mon_trig;
    s_mon_trig_ack <= mon_trig_ack;
    s_mon_halt     <= mon_halt;
    s_trig         <= trig;
    s_trig_ack     <= trig_ack;
    s_halt         <= halt;
    s_psel         <= psel;
    s_penable      <= penable;
    s_pwrite       <= pwrite;
    s_paddr        <= paddr;
    s_pwdata       <= pwdata;
    s_pstrb        <= pstrb;
    s_pready       <= pready;
    s_prdata       <= prdata;
    s_pslverr      <= pslverr;
    s_irq          <= irq;
    edges          <= edges + 1;
  end
endinterface
