// State dictionary: d-left vector-to-ID table with per-state counts.
module gz_dict
  import gz_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    input  probe_slot_t         slot_i,     // stage 1
    input  logic                clear_i,
    output id_slot_t            slot_o,     // stage 5
    output dict_src_t           src_o,      // stage 8
    input  logic                rd_req_i,   // held until rd_ack_o
    input  logic [IdW-1:0]      rd_index_i,
    output logic                rd_ack_o,
    output state_entry_t        rd_data_o,
    output logic                idle_o,
    output dict_stat_t          stat_o
);
endmodule
