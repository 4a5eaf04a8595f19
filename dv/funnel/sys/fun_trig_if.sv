interface fun_trig_if (
    input logic clk
);
  logic   trig;
  logic   ack;
  logic   s_trig;
  logic   s_ack;
  longint edges;

  initial edges = 0;

  always @(posedge clk) begin
    s_trig <= trig;
    s_ack  <= ack;
    edges  <= edges + 1;
  end
endinterface
