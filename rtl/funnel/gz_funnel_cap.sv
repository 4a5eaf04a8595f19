// Capture control: run state, pointers, fill level, post count and the START and STOP records.
module gz_funnel_cap
  import gz_funnel_pkg::*;
#(
    parameter int unsigned Inputs = 8,
    parameter int unsigned Entries = 4096,
    localparam int unsigned AddrW = $clog2(Entries)
) (
    input  logic              clk_i,
    input  logic              rst_ni,

    input  cfg_t              cfg_i,
    input  logic [Inputs-1:0] input_en_i,
    input  logic [LevelW-1:0] watermark_i,
    input  logic              arm_i,
    input  logic              disarm_i,
    input  logic              capture_i,

    input  logic              start_grant_i,
    input  logic              cap_grant_i,
    input  logic              stop_grant_i,
    input  logic              ord_grant_i,
    output logic              open_o,
    output logic              start_pend_o,
    output start_rec_t        start_rec_o,
    output logic              stop_pend_o,
    output stop_rec_t         stop_rec_o,
    output logic [AddrW-1:0]  wr_addr_o,

    input  logic              fetch_i,
    input  logic              rd_load_i,
    input  logic              rdptr_we_i,
    input  logic [AddrW-1:0]  rdptr_i,
    output logic [AddrW-1:0]  rdptr_o,
    output logic              fetch_ok_o,

    output run_state_e        state_o,
    output cap_status_t       status_o,
    output logic [TsW-1:0]    now_o,
    output logic              irq_stopped_o,
    output logic              irq_level_o
);

endmodule
