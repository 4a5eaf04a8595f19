// One-port RAM tiled onto the single-port SRAM macros, or flops when small.
module gz_ram_1p #(
    parameter int unsigned Depth = 128,
    parameter int unsigned Width = 64,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             req_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);

  `include "gz_assert.svh"

  // Macro choice by depth: 128 words of 64, 256 words of 128 or 64, 2048 words of 39
  localparam int unsigned TileDepth = (Depth <= 128) ? 128 : (Depth <= 256) ? 256 : 2048;
  localparam int unsigned MacroW = (TileDepth == 2048) ? 39 :
                                   ((TileDepth == 256) && (Width % 128 == 0)) ? 128 : 64;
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
      if (req_i && we_i) begin
        mem_q[addr_i] <= wdata_i;
      end else if (req_i) begin
        rdata_o <= mem_q[addr_i];
      end
    end

  end else begin : g_macros

    logic [Rows-1:0][Cols*MacroW-1:0] row_rdata;
    logic [Cols*MacroW-1:0] wdata_pad;
    logic [RowW-1:0] row;
    logic [RowW-1:0] row_q;
    logic [TileAddrW-1:0] tile_addr;

    assign wdata_pad = (Cols * MacroW)'(wdata_i);

    // A RAM shallower than its macro uses the macro's low words
    if (AddrW < TileAddrW) begin : g_addr_pad
      assign tile_addr = TileAddrW'(addr_i);
    end else begin : g_addr_cut
      assign tile_addr = addr_i[TileAddrW-1:0];
    end

    if (Rows > 1) begin : g_rowsel
      assign row = addr_i[AddrW-1:TileAddrW];
    end else begin : g_onerow
      assign row = '0;
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        row_q <= '0;
      end else if (req_i && !we_i) begin
        row_q <= row;
      end
    end

    for (genvar r = 0; r < Rows; r++) begin : g_row
      for (genvar col = 0; col < Cols; col++) begin : g_col
        logic ce;
        assign ce = req_i && (row == RowW'(r));
        if (TileDepth == 128) begin : g_m128x64
          fakeram7_128x64 u_macro (
              .clk    (clk_i),
              .ce_in  (ce),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (wdata_pad[col*MacroW+:MacroW]),
              .rd_out (row_rdata[r][col*MacroW+:MacroW])
          );
        end else if (TileDepth == 256 && MacroW == 128) begin : g_m256x128
          fakeram_256x128 u_macro (
              .clk    (clk_i),
              .ce_in  (ce),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (wdata_pad[col*MacroW+:MacroW]),
              .rd_out (row_rdata[r][col*MacroW+:MacroW])
          );
        end else if (TileDepth == 256) begin : g_m256x64
          fakeram_256x64 u_macro (
              .clk    (clk_i),
              .ce_in  (ce),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (wdata_pad[col*MacroW+:MacroW]),
              .rd_out (row_rdata[r][col*MacroW+:MacroW])
          );
        end else begin : g_m2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk_i),
              .ce_in  (ce),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (wdata_pad[col*MacroW+:MacroW]),
              .rd_out (row_rdata[r][col*MacroW+:MacroW])
          );
        end
      end
    end

    if (Rows > 1) begin : g_rowmux
      assign rdata_o = row_rdata[row_q][Width-1:0];
    end else begin : g_norowmux
      logic unused_row;
      assign unused_row = ^row_q;
      assign rdata_o = row_rdata[0][Width-1:0];
    end

  end

  `GZ_ASSERT_INIT(a_depth_fits, Depth <= (1 << AddrW))
  if (Depth < (1 << AddrW)) begin : g_range_check
    `GZ_ASSERT(a_addr_range, req_i |-> (addr_i < AddrW'(Depth)))
  end

endmodule
