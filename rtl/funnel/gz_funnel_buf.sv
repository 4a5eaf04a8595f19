// Trace buffer: two banks of one-port RAM, writes one a cycle, reads in the free bank.
module gz_funnel_buf
  import gz_funnel_pkg::*;
#(
    parameter int unsigned Entries = 4096,
    localparam int unsigned AddrW = $clog2(Entries)
) (
    input  logic             clk_i,
    input  logic             rst_ni,

    input  logic             wr_valid_i,
    input  logic [AddrW-1:0] wr_addr_i,
    input  entry_t           wr_entry_i,

    input  logic             rd_req_i,
    input  logic [AddrW-1:0] rd_addr_i,
    output logic             rd_load_o,
    output logic             rd_done_o,
    output entry_t           hold_o
);

endmodule
