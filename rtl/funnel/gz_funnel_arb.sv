// Merge: grants one entry a cycle, funnel records first, then round robin; builds the write register.
module gz_funnel_arb
  import gz_funnel_pkg::*;
#(
    parameter int unsigned Inputs = 8
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        arm_i,
    input  logic                        open_i,

    input  logic [Inputs-1:0]           in_req_i,
    input  logic [Inputs-1:0][RecW-1:0] in_head_i,
    input  logic [Inputs-1:0]           in_head_old_i,
    output logic [Inputs-1:0]           in_grant_o,

    input  logic                        queue_valid_i,
    input  trig_evt_t                   queue_head_i,
    output logic                        queue_pop_o,

    input  logic                        start_pend_i,
    input  start_rec_t                  start_rec_i,
    input  logic                        cap_pend_i,
    input  trig_evt_t                   cap_evt_i,
    input  logic                        stop_pend_i,
    input  stop_rec_t                   stop_rec_i,

    output logic                        start_grant_o,
    output logic                        cap_grant_o,
    output logic                        stop_grant_o,
    output logic                        ord_grant_o,

    output logic                        wr_valid_o,
    output entry_t                      wr_entry_o
);

endmodule
