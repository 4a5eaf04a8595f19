// Transaction half: idle detector, compressor and transaction matcher.
module gz_txn
  import gz_pkg::*;
#(
    parameter int unsigned SigBits = SigW
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  cfg_t                       cfg_i,
    input  logic                       arm_i,
    input  logic                       clear_i,
    input  id_slot_t                   slot_i,            // stage 5
    output txn_src_t                   src_o,             // stage 14
    output txn_evt_t                   evt_o,
    input  logic                       evt_ready_i,
    input  logic                       dir_rd_req_i,      // held until dir_rd_ack_o
    input  logic         [DirIdxW-1:0] dir_rd_index_i,
    output logic                       dir_rd_ack_o,
    output dir_entry_t                 dir_rd_data_o,
    input  logic                       chunk_rd_req_i,
    input  logic         [ ChunkW-1:0] chunk_rd_index_i,
    output logic                       chunk_rd_ack_o,
    output chunk_entry_t               chunk_rd_data_o,
    output logic                       idle_o,
    output match_stat_t                stat_o
);

  `include "gz_assert.svh"

  // COMPRESSOR
  logic tok_valid;
  logic [TokW-1:0] tok;
  logic tok_first;
  txn_close_t close;
  logic abandon;
  logic comp_idle;
  comp_stat_t comp_stat;

  gz_comp #(
      .SigBits(SigBits)
  ) u_comp (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .cfg_i      (cfg_i),
      .arm_i      (arm_i),
      .clear_i    (clear_i),
      .slot_i     (slot_i),
      .tok_valid_o(tok_valid),
      .tok_o      (tok),
      .tok_first_o(tok_first),
      .close_o    (close),
      .abandon_o  (abandon),
      .idle_o     (comp_idle),
      .stat_o     (comp_stat)
  );

  // MATCHER
  logic match_idle;
  match_stat_t match_stat;

  gz_match #(
      .SigBits(SigBits)
  ) u_match (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clear_i         (clear_i),
      .tok_valid_i     (tok_valid),
      .tok_i           (tok),
      .tok_first_i     (tok_first),
      .close_i         (close),
      .abandon_i       (abandon),
      .src_o           (src_o),
      .evt_o           (evt_o),
      .evt_ready_i     (evt_ready_i),
      .dir_rd_req_i    (dir_rd_req_i),
      .dir_rd_index_i  (dir_rd_index_i),
      .dir_rd_ack_o    (dir_rd_ack_o),
      .dir_rd_data_o   (dir_rd_data_o),
      .chunk_rd_req_i  (chunk_rd_req_i),
      .chunk_rd_index_i(chunk_rd_index_i),
      .chunk_rd_ack_o  (chunk_rd_ack_o),
      .chunk_rd_data_o (chunk_rd_data_o),
      .idle_o          (match_idle),
      .stat_o          (match_stat)
  );

  // STATUS
  always_comb begin
    stat_o = match_stat;
    stat_o.txn_empty = comp_stat.txn_empty;
    stat_o.txn_abandoned = comp_stat.txn_abandoned;
    stat_o.txn_runaway = comp_stat.txn_runaway;
    stat_o.idle_valid = comp_stat.idle_valid;
    stat_o.idle_id = comp_stat.idle_id;
  end

  assign idle_o = comp_idle && match_idle;

endmodule
