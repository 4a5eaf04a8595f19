// View of the 1R1W RAM that cuts both designs at an empty core.
module gz_rf_1r1w #(
    parameter  int unsigned Depth = 64,
    parameter  int unsigned Width = 64,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             re_i,
    input  logic [AddrW-1:0] raddr_i,
    output logic [Width-1:0] rdata_o,
    input  logic             we_i,
    input  logic [AddrW-1:0] waddr_i,
    input  logic [Width-1:0] wdata_i,
    input  logic [Width-1:0] wmask_i
);

  // The core pins are named wires of both copies, so each is matched and
  // proven. The write address is zeroed without a write, because the RAM
  // ignores it then.
  logic [AddrW-1:0] waddr_used;

  assign waddr_used = we_i ? waddr_i : '0;

  gz_rf_core #(
      .Depth(Depth),
      .Width(Width)
  ) u_core (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (re_i),
      .raddr_i(raddr_i),
      .rdata_o(rdata_o),
      .we_i   (we_i),
      .waddr_i(waddr_used),
      .wdata_i(wdata_i),
      .wmask_i(wmask_i)
  );

endmodule

(* blackbox *)
module gz_rf_core #(
    parameter  int unsigned Depth = 64,
    parameter  int unsigned Width = 64,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             re_i,
    input  logic [AddrW-1:0] raddr_i,
    output logic [Width-1:0] rdata_o,
    input  logic             we_i,
    input  logic [AddrW-1:0] waddr_i,
    input  logic [Width-1:0] wdata_i,
    input  logic [Width-1:0] wmask_i
);
endmodule
