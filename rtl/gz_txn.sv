// Transaction half: idle detector, compressor and transaction matcher.
module gz_txn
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
    output txn_src_t            src_o,         // stage 14
    output txn_evt_t            evt_o,
    input  logic                evt_ready_i,
    input  logic                dir_rd_req_i,  // held until dir_rd_ack_o
    input  logic [DirIdxW-1:0]  dir_rd_index_i,
    output logic                dir_rd_ack_o,
    output dir_entry_t          dir_rd_data_o,
    input  logic                chunk_rd_req_i,
    input  logic [ChunkW-1:0]   chunk_rd_index_i,
    output logic                chunk_rd_ack_o,
    output chunk_entry_t        chunk_rd_data_o,
    output logic                idle_o,
    output match_stat_t         stat_o
);
endmodule
