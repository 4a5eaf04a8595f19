// Input ports: a two-entry skid buffer per input, its ready flop and the TAKEN counters.
module gz_funnel_in
  import gz_funnel_pkg::*;
#(
    parameter int unsigned Inputs = 8
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,

    input  logic [Inputs-1:0]           src_valid_i,
    output logic [Inputs-1:0]           src_ready_o,
    input  logic [Inputs-1:0][RecW-1:0] src_data_i,

    input  logic [Inputs-1:0]           take_en_i,  // ARMED or POST, and INPUT_EN, this cycle
    input  logic                        arm_i,
    input  logic                        clear_i,

    output logic [Inputs-1:0]           req_o,
    output logic [Inputs-1:0][RecW-1:0] head_o,
    output logic [Inputs-1:0]           head_old_o,
    input  logic [Inputs-1:0]           grant_i,

    input  logic [InputW-1:0]           taken_index_i,
    output logic [CountW-1:0]           taken_o
);

endmodule
