// Idle detector and compressor front: run symbols to tokens, framing and signature.
module gz_comp
  import gz_pkg::*;
#(
    parameter int unsigned SigBits = SigW
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  cfg_t                cfg_i,
    input  logic                arm_i,
    input  logic                clear_i,
    input  id_slot_t            slot_i,        // stage 5
    output logic                tok_valid_o,   // tokens of the open transaction, in order
    output logic [TokW-1:0]     tok_o,
    output logic                tok_first_o,   // first token of a transaction
    output txn_close_t          close_o,       // stage 8 after the closing or cut sample
    output logic                abandon_o,     // the open transaction was abandoned, its tokens are void
    output logic                idle_o,
    output comp_stat_t          stat_o
);
endmodule
