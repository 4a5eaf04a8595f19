// Transaction matcher: token ring, directory, pool and engine behind the compressor.
module gz_match
  import gz_pkg::*;
  import gz_match_pkg::*;
#(
    parameter int unsigned SigBits = SigW
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       clear_i,
    input  logic                       tok_valid_i,
    input  logic         [   TokW-1:0] tok_i,
    input  logic                       tok_first_i,
    input  txn_close_t                 close_i,           // stage 8
    input  logic                       abandon_i,
    output txn_src_t                   src_o,             // stage 14
    output txn_evt_t                   evt_o,
    input  logic                       evt_ready_i,
    input  logic                       dir_rd_req_i,
    input  logic         [DirIdxW-1:0] dir_rd_index_i,
    output logic                       dir_rd_ack_o,
    output dir_entry_t                 dir_rd_data_o,
    input  logic                       chunk_rd_req_i,
    input  logic         [ ChunkW-1:0] chunk_rd_index_i,
    output logic                       chunk_rd_ack_o,
    output chunk_entry_t               chunk_rd_data_o,
    output logic                       idle_o,
    output match_stat_t                stat_o             // compressor fields left zero
);

  `include "gz_assert.svh"

  localparam logic [SigW-1:0] SigMask = {{(SigW - SigBits) {1'b0}}, {SigBits{1'b1}}};

  // RING
  logic [PosW-1:0] oldest_coll;
  logic oldest_coll_valid;
  logic [PosW-1:0] tail_main;
  logic [PosW-1:0] tail_next;
  logic [PosW-1:0] tail_d;
  logic [PosW-1:0] tail_q;
  logic [PosW-1:0] recv;
  logic [(1<<SeqW)-1:0] lost;
  logic ring_req;
  logic [PosW-1:0] ring_pos;
  logic ring_gnt;
  logic [3:0][TokW-1:0] ring_tokens;
  logic ring_busy;
  logic decided;
  logic [SeqW-1:0] decided_seq;

  gz_match_ring u_ring (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear_i),
      .tok_valid_i  (tok_valid_i),
      .tok_i        (tok_i),
      .tok_first_i  (tok_first_i),
      .tail_i       (tail_q),
      .recv_o       (recv),
      .lost_o       (lost),
      .decided_i    (decided),
      .decided_seq_i(decided_seq),
      .rd_req_i     (ring_req),
      .rd_pos_i     (ring_pos),
      .rd_gnt_o     (ring_gnt),
      .rd_tokens_o  (ring_tokens),
      .busy_o       (ring_busy)
  );

  // RECORDS
  // An abandoned transaction still owns ring positions. It goes down the
  // lookup pipeline as a record of its token count, so the positions of the
  // next transaction stay in step, in the first cycle without a close.
  logic [PosW-1:0] closed_q;
  logic abandon_q;
  logic [PosW-1:0] abandon_tokens;
  logic rec_valid;
  rec_kind_e rec_kind;
  logic [7:0] rec_length_m1;

  assign abandon_tokens = recv - closed_q;

  always_comb begin
    rec_valid = close_i.valid;
    rec_kind = REC_CLOSE;
    rec_length_m1 = 8'(close_i.tokens - 9'd1);
    if (!close_i.valid && abandon_q) begin
      rec_valid = (abandon_tokens != '0);
      rec_kind = REC_ABANDON;
      rec_length_m1 = 8'(abandon_tokens - PosW'(1));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      closed_q  <= '0;
      abandon_q <= 1'b0;
    end else if (clear_i) begin
      closed_q  <= '0;
      abandon_q <= 1'b0;
    end else begin
      if (close_i.valid) begin
        closed_q <= closed_q + PosW'(close_i.tokens);
      end else if (abandon_q) begin
        closed_q <= recv;
      end
      abandon_q <= abandon_i || (abandon_q && close_i.valid);
    end
  end

  // DIRECTORY
  eng_req_t eng_req;
  logic eng_gnt;
  eng_rsp_t eng_rsp;
  logic jobq_ready;
  logic [ChunkW:0] pool_free;
  logic [ChunkW-1:0] pool_head;
  logic pool_alloc;
  logic [CntW-1:0] pool_chunks;
  logic job_valid;
  job_t job;
  logic [PosW-1:0] dec_ptr;
  txn_src_t src_dec;
  logic drop;
  drop_e drop_reason;
  logic txn_new;
  logic row_req;
  logic row_ack;
  logic row_done;
  dir_row_t row;
  logic eng_rd_req;
  logic [DirIdxW-1:0] eng_rd_index;
  logic eng_rd_ack;
  dir_row_t eng_rd_row;
  logic done;
  logic [DirIdxW-1:0] done_index;
  logic [DirIdxW-1:0] used;
  logic dir_full;
  logic dir_fail;
  logic dir_busy;

  gz_match_dir u_dir (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear_i),
      .rec_valid_i    (rec_valid),
      .rec_kind_i     (rec_kind),
      .rec_sig_i      (close_i.signature & SigMask),
      .rec_runaway_i  (close_i.runaway),
      .rec_length_m1_i(rec_length_m1),
      .eng_req_i      (eng_req),
      .eng_gnt_o      (eng_gnt),
      .eng_rsp_o      (eng_rsp),
      .jobq_ready_i   (jobq_ready),
      .tail_main_i    (tail_main),
      .tail_coll_i    (oldest_coll),
      .tail_coll_sel_i(oldest_coll_valid),
      .lost_i         (lost),
      .pool_free_i    (pool_free),
      .pool_head_i    (pool_head),
      .pool_alloc_o   (pool_alloc),
      .pool_chunks_o  (pool_chunks),
      .job_valid_o    (job_valid),
      .job_o          (job),
      .dec_ptr_o      (dec_ptr),
      .decided_o      (decided),
      .decided_seq_o  (decided_seq),
      .src_o          (src_dec),
      .drop_o         (drop),
      .drop_reason_o  (drop_reason),
      .new_o          (txn_new),
      .tbl_req_i      (row_req),
      .tbl_index_i    (dir_rd_index_i),
      .tbl_ack_o      (row_ack),
      .tbl_done_o     (row_done),
      .tbl_row_o      (row),
      .eng_rd_req_i   (eng_rd_req),
      .eng_rd_index_i (eng_rd_index),
      .eng_rd_ack_o   (eng_rd_ack),
      .eng_rd_row_o   (eng_rd_row),
      .done_i         (done),
      .done_index_i   (done_index),
      .used_o         (used),
      .full_o         (dir_full),
      .fail_o         (dir_fail),
      .busy_o         (dir_busy)
  );

  // POOL
  logic pool_req;
  logic pool_we;
  logic [ChunkW-1:0] pool_chunk;
  logic [3:0][TokW-1:0] pool_wtokens;
  logic [ChunkW-1:0] pool_next;
  logic pool_gnt;
  logic [3:0][TokW-1:0] pool_rtokens;

  gz_match_pool u_pool (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (clear_i),
      .alloc_i       (pool_alloc),
      .alloc_chunks_i(pool_chunks),
      .head_o        (pool_head),
      .free_o        (pool_free),
      .rd_req_i      (chunk_rd_req_i),
      .rd_index_i    (chunk_rd_index_i),
      .rd_ack_o      (chunk_rd_ack_o),
      .rd_data_o     (chunk_rd_data_o),
      .eng_req_i     (pool_req),
      .eng_we_i      (pool_we),
      .eng_chunk_i   (pool_chunk),
      .eng_tokens_i  (pool_wtokens),
      .eng_next_i    (pool_next),
      .eng_gnt_o     (pool_gnt),
      .eng_tokens_o  (pool_rtokens)
  );

  // ENGINE
  logic [PosW-1:0] oldest;
  logic oldest_valid;
  logic cnt_req;
  logic cnt_ack;
  logic [CountW-1:0] cnt_data;
  logic known;
  logic late;
  logic sat;
  logic eng_busy;

  gz_match_engine u_engine (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .clear_i            (clear_i),
      .job_valid_i        (job_valid),
      .job_i              (job),
      .job_ready_o        (jobq_ready),
      .recv_i             (recv),
      .ring_req_o         (ring_req),
      .ring_pos_o         (ring_pos),
      .ring_gnt_i         (ring_gnt),
      .ring_tokens_i      (ring_tokens),
      .oldest_o           (oldest),
      .oldest_valid_o     (oldest_valid),
      .oldest_coll_o      (oldest_coll),
      .oldest_coll_valid_o(oldest_coll_valid),
      .pool_req_o         (pool_req),
      .pool_we_o          (pool_we),
      .pool_chunk_o       (pool_chunk),
      .pool_tokens_o      (pool_wtokens),
      .pool_next_o        (pool_next),
      .pool_gnt_i         (pool_gnt),
      .pool_tokens_i      (pool_rtokens),
      .dir_req_o          (eng_req),
      .dir_gnt_i          (eng_gnt),
      .dir_rsp_i          (eng_rsp),
      .dir_rd_req_o       (eng_rd_req),
      .dir_rd_index_o     (eng_rd_index),
      .dir_rd_ack_i       (eng_rd_ack),
      .dir_rd_row_i       (eng_rd_row),
      .done_o             (done),
      .done_index_o       (done_index),
      .cnt_req_i          (cnt_req),
      .cnt_index_i        (dir_rd_index_i),
      .cnt_ack_o          (cnt_ack),
      .cnt_data_o         (cnt_data),
      .evt_o              (evt_o),
      .evt_ready_i        (evt_ready_i),
      .known_o            (known),
      .late_o             (late),
      .sat_o              (sat),
      .busy_o             (eng_busy)
  );

  // A tail one cycle old is never ahead of the true one. The directory takes
  // the next value, to measure the ring a stage ahead of its decision.
  assign tail_main = oldest_valid ? oldest : dec_ptr;
  assign tail_next = oldest_coll_valid ? oldest_coll : tail_main;
  assign tail_d = clear_i ? '0 : tail_next;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q <= '0;
    end else begin
      tail_q <= tail_d;
    end
  end

  // DIRECTORY READS
  logic row_got_q;
  logic cnt_got_q;
  logic rd_ack_q;
  dir_row_t row_q;
  logic row_done_q;
  logic [CountW-1:0] cnt_q;

  assign row_req = dir_rd_req_i && !row_got_q;
  assign cnt_req = dir_rd_req_i && !cnt_got_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_got_q <= 1'b0;
      cnt_got_q <= 1'b0;
      rd_ack_q  <= 1'b0;
    end else if (rd_ack_q) begin
      row_got_q <= 1'b0;
      cnt_got_q <= 1'b0;
      rd_ack_q  <= 1'b0;
    end else begin
      row_got_q <= row_got_q || row_ack;
      cnt_got_q <= cnt_got_q || cnt_ack;
      rd_ack_q  <= (row_got_q || row_ack) && (cnt_got_q || cnt_ack);
    end
  end

  always_ff @(posedge clk_i) begin
    if (row_ack) begin
      row_q <= row;
      row_done_q <= row_done;
    end
    if (cnt_ack) begin
      cnt_q <= cnt_data;
    end
  end

  assign dir_rd_ack_o = rd_ack_q;
  assign dir_rd_data_o.valid = row_done_q;
  assign dir_rd_data_o.signature = row_q.signature;
  assign dir_rd_data_o.head = row_q.head;
  assign dir_rd_data_o.length_m1 = row_q.length_m1;
  assign dir_rd_data_o.runaway = row_q.runaway;
  assign dir_rd_data_o.count = cnt_q;

  // SOURCE AT STAGE 14
  gz_delay #(
      .Width ($bits(txn_src_t)),
      .Stages(StgTxnSrc - StgClose - 3)
  ) u_src_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (src_dec),
      .q_o   (src_o)
  );

  // COUNTERS
  function automatic logic [31:0] bump(input logic [31:0] value, input logic inc);
    return (inc && (value != '1)) ? value + 32'd1 : value;
  endfunction

  logic [31:0] new_q;
  logic [31:0] known_q;
  logic [31:0] drop_jobq_q;
  logic [31:0] drop_ring_q;
  logic [31:0] drop_dir_q;
  logic [31:0] drop_pool_q;
  logic [31:0] late_q;
  logic sat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      new_q <= '0;
      known_q <= '0;
      drop_jobq_q <= '0;
      drop_ring_q <= '0;
      drop_dir_q <= '0;
      drop_pool_q <= '0;
      late_q <= '0;
      sat_q <= 1'b0;
    end else if (clear_i) begin
      new_q <= '0;
      known_q <= '0;
      drop_jobq_q <= '0;
      drop_ring_q <= '0;
      drop_dir_q <= '0;
      drop_pool_q <= '0;
      late_q <= '0;
      sat_q <= 1'b0;
    end else begin
      new_q <= bump(new_q, txn_new);
      known_q <= bump(known_q, known);
      drop_jobq_q <= bump(drop_jobq_q, drop && (drop_reason == DROP_JOBQ));
      drop_ring_q <= bump(drop_ring_q, drop && (drop_reason == DROP_RING));
      drop_dir_q <= bump(drop_dir_q, drop && (drop_reason == DROP_DIR));
      drop_pool_q <= bump(drop_pool_q, drop && (drop_reason == DROP_POOL));
      late_q <= bump(late_q, late);
      sat_q <= sat_q || sat;
    end
  end

  always_comb begin
    stat_o = '0;
    stat_o.used = used;
    stat_o.pool_free = pool_free;
    stat_o.full = dir_full;
    stat_o.fail_pulse = dir_fail;
    stat_o.drop_pulse = drop;
    stat_o.txn_sat = sat_q;
    stat_o.txn_new = new_q;
    stat_o.txn_known = known_q;
    stat_o.drop_jobq = drop_jobq_q;
    stat_o.drop_ring = drop_ring_q;
    stat_o.drop_dir = drop_dir_q;
    stat_o.drop_pool = drop_pool_q;
    stat_o.txn_late = late_q;
  end

  assign idle_o = !abandon_q && !dir_busy && !eng_busy && !ring_busy;

  // ASSERTIONS
  `GZ_ASSERT_INIT(a_sig_bits, (SigBits >= 1) && (SigBits <= SigW))
  `GZ_ASSERT(a_close_tokens,
             close_i.valid |-> (close_i.tokens != '0) && (close_i.tokens <= 9'(MaxTxnTokens)))
  `GZ_ASSERT(a_sig_upper_zero, close_i.valid |-> ((close_i.signature & ~SigMask) == '0))
  `GZ_ASSERT(a_abandon_fits,
             abandon_q && !close_i.valid |-> (abandon_tokens <= PosW'(MaxTxnTokens)))
  `GZ_ASSERT(a_read_held, dir_rd_req_i && !dir_rd_ack_o |=> dir_rd_req_i && $stable(dir_rd_index_i))

endmodule
