// Register file: APB4 completer, shadow and applied configuration, commands, readout and interrupt.
module gz_funnel_regs
  import gz_funnel_pkg::*;
#(
    parameter int unsigned Inputs = 8,
    parameter int unsigned Entries = 4096,
    localparam int unsigned AddrW = $clog2(Entries)
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,

    input  logic                   psel_i,
    input  logic                   penable_i,
    input  logic                   pwrite_i,
    input  logic [11:0]            paddr_i,
    input  logic [31:0]            pwdata_i,
    input  logic [3:0]             pstrb_i,
    input  logic [2:0]             pprot_i,
    output logic                   pready_o,
    output logic [31:0]            prdata_o,
    output logic                   pslverr_o,
    output logic                   irq_o,

    output cfg_t                   cfg_o,
    output logic [Inputs-1:0]      input_en_o,
    output logic [LevelW-1:0]      watermark_o,
    output logic                   arm_o,
    output logic                   disarm_o,
    output logic                   pulse_o,
    output logic [Channels-1:0]    pulse_chan_o,
    output logic                   clear_o,

    input  cap_status_t            status_i,
    input  logic                   fetch_ok_i,
    output logic                   fetch_o,
    output logic                   rdptr_we_o,
    output logic [AddrW-1:0]       rdptr_o,
    input  logic                   rd_done_i,
    input  entry_t                 hold_i,
    input  logic [TsW-1:0]         now_i,

    input  logic                   capture_i,
    input  logic                   irq_stopped_i,
    input  logic                   irq_level_i,
    input  logic                   irq_lost_i,
    input  logic [Channels-1:0]    irq_chan_i,

    output logic [InputW-1:0]      taken_index_o,
    input  logic [CountW-1:0]      taken_i,
    output logic [SourceW-1:0]     events_index_o,
    input  logic [EventCountW-1:0] events_i,
    input  logic [EventCountW-1:0] merged_i,
    input  logic [EventCountW-1:0] lost_i
);

endmodule
