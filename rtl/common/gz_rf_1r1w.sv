// One-read one-write RAM tiled onto the register file macros, or flops when small.
module gz_rf_1r1w #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 64,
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

  `include "gz_assert.svh"

  localparam int unsigned MacroW = 64;
  localparam int unsigned TileDepth = (Depth <= 64) ? 64 : 128;
  localparam int unsigned TileAddrW = $clog2(TileDepth);
  localparam int unsigned Cols = (Width + MacroW - 1) / MacroW;
  localparam int unsigned Rows = (Depth + TileDepth - 1) / TileDepth;
  localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
  localparam bit UseFlops = (Depth * Width) < 4096;

  if (UseFlops) begin : g_flops

    logic [Width-1:0] mem_q[Depth];
    logic unused_rst;

    assign unused_rst = rst_ni;

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem_q[waddr_i] <= (mem_q[waddr_i] & ~wmask_i) | (wdata_i & wmask_i);
      end
    end

    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rdata_o <= mem_q[raddr_i];
      end
    end

  end else begin : g_macros

    logic [Rows-1:0][Cols*MacroW-1:0] row_rdata;
    logic [Cols*MacroW-1:0] wdata_pad;
    logic [Cols*MacroW-1:0] wmask_pad;
    logic [RowW-1:0] rrow;
    logic [RowW-1:0] wrow;
    logic [RowW-1:0] rrow_q;

    assign wdata_pad = (Cols * MacroW)'(wdata_i);
    assign wmask_pad = (Cols * MacroW)'(wmask_i);

    if (Rows > 1) begin : g_rowsel
      assign rrow = raddr_i[AddrW-1:TileAddrW];
      assign wrow = waddr_i[AddrW-1:TileAddrW];
    end else begin : g_onerow
      assign rrow = '0;
      assign wrow = '0;
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rrow_q <= '0;
      end else if (re_i) begin
        rrow_q <= rrow;
      end
    end

    for (genvar row = 0; row < Rows; row++) begin : g_row
      for (genvar col = 0; col < Cols; col++) begin : g_col
        logic ren;
        logic wen;
        assign ren = re_i && (rrow == RowW'(row));
        assign wen = we_i && (wrow == RowW'(row));
        if (TileDepth == 64) begin : g_rf64
          fakeregfile_64x64 u_macro (
              .rclk     (clk_i),
              .ren_in   (ren),
              .raddr_in (raddr_i[TileAddrW-1:0]),
              .rdata_out(row_rdata[row][col*MacroW+:MacroW]),
              .wclk     (clk_i),
              .wen_in   (wen),
              .waddr_in (waddr_i[TileAddrW-1:0]),
              .wdata_in (wdata_pad[col*MacroW+:MacroW]),
              .wmask_in (wmask_pad[col*MacroW+:MacroW])
          );
        end else begin : g_rf128
          fakeregfile_128x64 u_macro (
              .rclk     (clk_i),
              .ren_in   (ren),
              .raddr_in (raddr_i[TileAddrW-1:0]),
              .rdata_out(row_rdata[row][col*MacroW+:MacroW]),
              .wclk     (clk_i),
              .wen_in   (wen),
              .waddr_in (waddr_i[TileAddrW-1:0]),
              .wdata_in (wdata_pad[col*MacroW+:MacroW]),
              .wmask_in (wmask_pad[col*MacroW+:MacroW])
          );
        end
      end
    end

    if (Rows > 1) begin : g_rowmux
      assign rdata_o = row_rdata[rrow_q][Width-1:0];
    end else begin : g_norowmux
      logic unused_rrow;
      assign unused_rrow = ^rrow_q;
      assign rdata_o = row_rdata[0][Width-1:0];
    end

  end

  `GZ_ASSERT_INIT(a_depth_fits, Depth <= (1 << AddrW))
  if (Depth < (1 << AddrW)) begin : g_range_check
    `GZ_ASSERT(a_raddr_range, re_i |-> (raddr_i < AddrW'(Depth)))
    `GZ_ASSERT(a_waddr_range, we_i |-> (waddr_i < AddrW'(Depth)))
  end

endmodule
