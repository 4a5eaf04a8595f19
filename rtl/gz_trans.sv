// Transition recorder: d-left (from, to) table with saturating counts.
module gz_trans
  import gz_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    input  id_slot_t            slot_i,        // stage 5
    input  logic                clear_i,
    input  preload_t            preload_i,     // held while a preload runs
    output logic                pre_done_o,
    output pre_status_e         pre_status_o,
    output trans_src_t          src_o,         // stage 11
    input  logic                rd_req_i,      // held until rd_ack_o
    input  logic [TransIdxW-1:0] rd_index_i,
    output logic                rd_ack_o,
    output trans_entry_t        rd_data_o,
    output logic                idle_o,
    output trans_stat_t         stat_o
);
endmodule
