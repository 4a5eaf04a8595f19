// Pin bundle between the testbench classes and gz_lat, at the widest build.
interface gz_lat_if (
    input logic clk
);
  // DRIVEN BY THE TESTBENCH
  logic          rst_n;
  logic          req_valid;
  logic          req_ready;
  logic [  11:0] req_id;
  logic [   6:0] req_opcode;
  logic [  63:0] req_addr;
  logic          rsp0_valid;
  logic          rsp0_ready;
  logic [  11:0] rsp0_id;
  logic [   1:0] rsp0_kind;
  logic          rsp1_valid;
  logic          rsp1_ready;
  logic [  11:0] rsp1_id;
  logic [   1:0] rsp1_kind;
  logic          psel;
  logic          penable;
  logic          pwrite;
  logic [  11:0] paddr;
  logic [  31:0] pwdata;
  logic [   3:0] pstrb;
  logic [   2:0] pprot;
  logic          rec_ready;
  logic          trig_ack;
  logic          halt;

  // DRIVEN BY THE BLOCK
  logic          pready;
  logic [  31:0] prdata;
  logic          pslverr;
  logic          irq;
  logic          rec_valid;
  logic [ 127:0] rec_data;
  logic          trig;

  // VALUES SAMPLED AT EACH RISING EDGE
  // These flops hold the values of the cycle that ends with the edge, as the
  // block saw them, so the classes read them without racing its flops.
  logic          s_rst_n;
  logic          s_req_valid;
  logic          s_req_ready;
  logic [  11:0] s_req_id;
  logic [   6:0] s_req_opcode;
  logic [  63:0] s_req_addr;
  logic          s_rsp0_valid;
  logic          s_rsp0_ready;
  logic [  11:0] s_rsp0_id;
  logic [   1:0] s_rsp0_kind;
  logic          s_rsp1_valid;
  logic          s_rsp1_ready;
  logic [  11:0] s_rsp1_id;
  logic [   1:0] s_rsp1_kind;
  logic          s_psel;
  logic          s_penable;
  logic          s_pwrite;
  logic [  11:0] s_paddr;
  logic [  31:0] s_pwdata;
  logic [   3:0] s_pstrb;
  logic          s_pready;
  logic [  31:0] s_prdata;
  logic          s_pslverr;
  logic          s_irq;
  logic          s_rec_valid;
  logic          s_rec_ready;
  logic [ 127:0] s_rec_data;
  logic          s_trig;
  logic          s_trig_ack;
  logic          s_halt;
  longint        edges;  // rising edges since time zero

  initial edges = 0;

  always @(posedge clk) begin
    s_rst_n      <= rst_n;
    s_req_valid  <= req_valid;
    s_req_ready  <= req_ready;
    s_req_id     <= req_id;
    s_req_opcode <= req_opcode;
    s_req_addr   <= req_addr;
    s_rsp0_valid <= rsp0_valid;
    s_rsp0_ready <= rsp0_ready;
    s_rsp0_id    <= rsp0_id;
    s_rsp0_kind  <= rsp0_kind;
    s_rsp1_valid <= rsp1_valid;
    s_rsp1_ready <= rsp1_ready;
    s_rsp1_id    <= rsp1_id;
    s_rsp1_kind  <= rsp1_kind;
    s_psel       <= psel;
    s_penable    <= penable;
    s_pwrite     <= pwrite;
    s_paddr      <= paddr;
    s_pwdata     <= pwdata;
    s_pstrb      <= pstrb;
    s_pready     <= pready;
    s_prdata     <= prdata;
    s_pslverr    <= pslverr;
    s_irq        <= irq;
    s_rec_valid  <= rec_valid;
    s_rec_ready  <= rec_ready;
    s_rec_data   <= rec_data;
    s_trig       <= trig;
    s_trig_ack   <= trig_ack;
    s_halt       <= halt;
    edges        <= edges + 1;
  end
endinterface
