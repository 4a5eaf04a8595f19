// Transaction directory: lookup at close, reservation CAM, decision and row reads.
module gz_match_dir
  import gz_pkg::*;
  import gz_match_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      clear_i,
    // record at stage 8
    input  logic                      rec_valid_i,
    input  rec_kind_e                 rec_kind_i,
    input  logic      [     SigW-1:0] rec_sig_i,
    input  logic                      rec_runaway_i,
    input  logic      [          7:0] rec_length_m1_i,
    // engine lookup and late insert
    input  eng_req_t                  eng_req_i,
    output logic                      eng_gnt_o,
    output eng_rsp_t                  eng_rsp_o,
    // resources
    input  logic                      jobq_ready_i,
    input  logic      [     PosW-1:0] tail_main_i,      // next tail outside the search, CLEAR aside
    input  logic      [     PosW-1:0] tail_coll_i,      // next tail of the collision search
    input  logic                      tail_coll_sel_i,  // the search holds the tail
    input  logic      [(1<<SeqW)-1:0] lost_i,
    input  logic      [     ChunkW:0] pool_free_i,
    input  logic      [   ChunkW-1:0] pool_head_i,
    output logic                      pool_alloc_o,
    output logic      [     CntW-1:0] pool_chunks_o,
    // decision
    output logic                      job_valid_o,
    output job_t                      job_o,
    output logic      [     PosW-1:0] dec_ptr_o,        // end of the last decided transaction
    output logic                      decided_o,
    output logic      [     SeqW-1:0] decided_seq_o,
    output txn_src_t                  src_o,            // stage 11
    output logic                      drop_o,
    output drop_e                     drop_reason_o,
    output logic                      new_o,
    // row reads, held until ack
    input  logic                      tbl_req_i,
    input  logic      [  DirIdxW-1:0] tbl_index_i,
    output logic                      tbl_ack_o,
    output logic                      tbl_done_o,
    output dir_row_t                  tbl_row_o,
    input  logic                      eng_rd_req_i,
    input  logic      [  DirIdxW-1:0] eng_rd_index_i,
    output logic                      eng_rd_ack_o,
    output dir_row_t                  eng_rd_row_o,
    // store complete
    input  logic                      done_i,
    input  logic      [  DirIdxW-1:0] done_index_i,
    // status
    output logic      [  DirIdxW-1:0] used_o,
    output logic                      full_o,
    output logic                      fail_o,
    output logic                      busy_o
);

  `include "gz_assert.svh"

  localparam int unsigned Rams = NumBanks * NumWays;

  typedef struct packed {
    logic               valid;
    logic               written;    // row visible to lookups issued from now on
    logic [1:0]         timer;
    logic [SigW-1:0]    signature;
    logic               runaway;
    logic               stash;
    logic [BankW-1:0]   bank;
    logic [DirSetW-1:0] set;
    logic [WayW-1:0]    way;
    logic [StashW-1:0]  slot;
    logic [DirIdxW-1:0] dir_index;
    logic [ChunkW-1:0]  head;
    logic [7:0]         length_m1;
  } cam_t;

  typedef struct packed {
    logic [BankW-1:0]   bank;
    logic [DirSetW-1:0] set;
    logic [WayW-1:0]    way;
    logic [CamW-1:0]    cam;
    dir_row_t           row;
  } row_write_t;

  typedef struct packed {
    logic                             valid;
    rec_kind_e                        kind;
    logic [SigW-1:0]                  signature;
    logic                             runaway;
    logic [7:0]                       length_m1;
    logic [NumBanks-1:0][DirSetW-1:0] sets;
  } look_t;

  // STATE
  logic [NumBanks-1:0][DirSets-1:0][NumWays-1:0] valid_q;
  logic [NumBanks-1:0][DirSets-1:0][NumWays-1:0] done_q;
  logic [DirStash-1:0] stash_valid_q;
  logic [DirStash-1:0] stash_done_q;
  dir_row_t [DirStash-1:0] stash_row_q;
  cam_t [CamSlots-1:0] cam_q;
  row_write_t rowq_head;
  logic rowq_valid;
  logic rowq_ready;
  logic [$clog2(RowQueueDepth+1)-1:0] rowq_level;
  logic [PosW-1:0] dec_ptr_q;
  logic [SeqW-1:0] dec_seq_q;

  // SLOT USE
  // A record lookup reads all sixteen RAMs. In other cycles a table read and
  // a pending row write share them, one RAM each, and the table read wins a
  // clash. A table read need not wait for row writes, because an entry whose
  // row is still queued has no count yet and reads as not valid. Engine reads
  // of rows wait until every queued row is written.
  logic rowq_empty;
  logic use_rec;
  logic use_wr;
  logic use_tbl;
  logic use_eng_lk;
  logic use_eng_rd;
  logic tbl_pend_q;
  logic eng_rd_pend_q;
  logic tbl_clash;

  assign rowq_empty = !rowq_valid;
  assign use_rec = rec_valid_i;
  assign use_tbl = !use_rec && tbl_req_i && !tbl_pend_q;
  assign tbl_clash = !tbl_index_i[DirIdxW-1] && (tbl_index_i[10:9] == rowq_head.bank)
                     && (tbl_index_i[1:0] == rowq_head.way);
  assign use_wr = !use_rec && !rowq_empty && !(use_tbl && tbl_clash);
  assign use_eng_lk = !use_rec && rowq_empty && !use_tbl && eng_req_i.valid;
  assign use_eng_rd = !use_rec && rowq_empty && !use_tbl && !use_eng_lk && eng_rd_req_i
                      && !eng_rd_pend_q;
  assign eng_gnt_o = use_eng_lk;

  // STAGE 8: HASH, RAM READ, STASH COMPARE
  look_t look;
  logic [DirStash-1:0] stash_hit;

  always_comb begin
    look.valid = use_rec || use_eng_lk;
    look.kind = use_rec ? rec_kind_i : (eng_req_i.insert ? REC_INSERT : REC_LOOKUP);
    look.signature = use_rec ? rec_sig_i : eng_req_i.signature;
    look.runaway = use_rec ? rec_runaway_i : eng_req_i.runaway;
    look.length_m1 = use_rec ? rec_length_m1_i : eng_req_i.length_m1;
    for (int b = 0; b < NumBanks; b++) begin
      look.sets[b] = gz_hash_pkg::dir_set(b, look.signature);
    end
    for (int k = 0; k < DirStash; k++) begin
      stash_hit[k] = stash_valid_q[k] && (stash_row_q[k].signature == look.signature)
                     && (stash_row_q[k].runaway == look.runaway);
    end
  end

  logic [DirIdxW-1:0] rd_index;
  logic [Rams-1:0] ram_req;
  logic [Rams-1:0] ram_we;
  logic [Rams-1:0][DirSetW-1:0] ram_addr;
  dir_row_t [Rams-1:0] ram_rdata;

  assign rd_index = use_tbl ? tbl_index_i : eng_rd_index_i;

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      for (int w = 0; w < NumWays; w++) begin
        ram_we[b*NumWays+w] = use_wr && (rowq_head.bank == BankW'(b))
                              && (rowq_head.way == WayW'(w));
        ram_req[b*NumWays+w] = look.valid || ram_we[b*NumWays+w]
                               || ((use_tbl || use_eng_rd) && !rd_index[DirIdxW-1]
                                   && (rd_index[10:9] == BankW'(b))
                                   && (rd_index[1:0] == WayW'(w)));
        if (look.valid) begin
          ram_addr[b*NumWays+w] = look.sets[b];
        end else if (ram_we[b*NumWays+w]) begin
          ram_addr[b*NumWays+w] = rowq_head.set;
        end else begin
          ram_addr[b*NumWays+w] = rd_index[8:2];
        end
      end
    end
  end

  for (genvar r = 0; r < Rams; r++) begin : g_row
    gz_ram_1p #(
        .Depth(DirSets),
        .Width($bits(dir_row_t))
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (ram_req[r]),
        .we_i   (ram_we[r]),
        .addr_i (ram_addr[r]),
        .wdata_i(rowq_head.row),
        .rdata_o(ram_rdata[r])
    );
  end

  look_t look_q;
  logic [DirStash-1:0] stash_hit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      look_q <= '0;
      stash_hit_q <= '0;
    end else begin
      look_q <= look;
      stash_hit_q <= stash_hit;
    end
  end

  // STAGE 9: ROW COMPARE
  logic [NumBanks-1:0][NumWays-1:0] occ;
  logic [NumBanks-1:0][NumWays-1:0] way_hit;

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      for (int w = 0; w < NumWays; w++) begin
        occ[b][w] = valid_q[b][look_q.sets[b]][w];
        way_hit[b][w] = occ[b][w]
                        && (ram_rdata[b*NumWays+w].signature == look_q.signature)
                        && (ram_rdata[b*NumWays+w].runaway == look_q.runaway);
      end
    end
  end

  // RING DISTANCE
  // The end of the record is computed and tested against the tail here, from
  // the decision pointer and the tail that the record meets at stage 10.
  // That keeps the 32-bit adder out of the decision. The tail comes in two
  // parts, each with its own test, and CLEAR zeroes both pointers, so no
  // select waits in front of the adder.
  // The main tail arrives late from the engine's job queue, so the distance
  // is never formed. Both positions are split at the ring size. The tail is
  // near when its upper part equals that of the end, or the one below it,
  // and its lower part lies on the matching side.
  localparam int unsigned RingW = $clog2(RingTokens);
  localparam int unsigned RingHighW = PosW - RingW;

  function automatic logic ring_near(input logic [PosW-1:0] end_pos,
                                     input logic [RingHighW-1:0] end_below,
                                     input logic [PosW-1:0] tail);
    logic [RingHighW-1:0] tail_high;
    logic [RingW-1:0] tail_low;
    logic [RingW-1:0] end_low;
    tail_high = tail[PosW-1:RingW];
    tail_low = tail[RingW-1:0];
    end_low = end_pos[RingW-1:0];
    ring_near = ((tail_high == end_pos[PosW-1:RingW]) && (tail_low <= end_low))
                || ((tail_high == end_below) && (tail_low >= end_low));
  endfunction

  logic advance;
  logic [PosW-1:0] dec_ptr_next;
  logic [PosW-1:0] rec_end_next;
  logic [PosW-1:0] rec_end_word_next;
  logic [RingHighW-1:0] rec_end_below;
  logic [PosW-1:0] rec_end_q;
  logic ring_far_main_q;
  logic ring_far_coll_q;
  logic ring_coll_q;

  assign dec_ptr_next = advance ? rec_end_q : dec_ptr_q;
  assign rec_end_next = dec_ptr_next + PosW'(look_q.length_m1) + PosW'(1);
  assign rec_end_word_next = (dec_ptr_next + PosW'(look_q.length_m1) + PosW'(TokPerWord))
                             & ~PosW'(TokPerWord - 1);
  assign rec_end_below = rec_end_word_next[PosW-1:RingW] - RingHighW'(1);

  // Both tests are registered before the choice, because synthesis
  // merges two chosen differences into one, with the choice in front.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_end_q <= '0;
      ring_far_main_q <= 1'b0;
      ring_far_coll_q <= 1'b0;
      ring_coll_q <= 1'b0;
    end else if (clear_i) begin
      rec_end_q <= PosW'(look_q.length_m1) + PosW'(1);
      ring_far_main_q <= 1'b0;
      ring_far_coll_q <= 1'b0;
      ring_coll_q <= 1'b0;
    end else begin
      rec_end_q <= rec_end_next;
      ring_far_main_q <= !ring_near(rec_end_word_next, rec_end_below, tail_main_i);
      ring_far_coll_q <= !ring_near(rec_end_word_next, rec_end_below, tail_coll_i);
      ring_coll_q <= tail_coll_sel_i;
    end
  end

  look_t look_qq;
  logic [DirStash-1:0] stash_hit_qq;
  logic [NumBanks-1:0][NumWays-1:0] occ_q;
  logic [NumBanks-1:0][NumWays-1:0] way_hit_q;
  dir_row_t [Rams-1:0] rows_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      look_qq <= '0;
      stash_hit_qq <= '0;
      occ_q <= '0;
      way_hit_q <= '0;
    end else begin
      look_qq <= look_q;
      stash_hit_qq <= stash_hit_q;
      occ_q <= occ;
      way_hit_q <= way_hit;
    end
  end

  always_ff @(posedge clk_i) begin
    if (look_q.valid) begin
      rows_q <= ram_rdata;
    end
  end

  // STAGE 10: RESERVATIONS AND DECISION
  logic [CamSlots-1:0] cam_hit;
  logic [NumBanks-1:0][NumWays-1:0] covered;
  logic [NumBanks-1:0][NumWays-1:0] cam_way_hit;
  logic [DirStash-1:0] cam_stash_hit;
  logic [NumBanks-1:0][NumWays-1:0] hit_ways;
  logic [DirStash-1:0] hit_stash;
  logic [HitW-1:0] hits;

  always_comb begin
    covered = '0;
    cam_way_hit = '0;
    cam_stash_hit = '0;
    for (int i = 0; i < CamSlots; i++) begin
      cam_hit[i] = cam_q[i].valid && (cam_q[i].signature == look_qq.signature)
                   && (cam_q[i].runaway == look_qq.runaway);
      if (cam_q[i].valid && !cam_q[i].stash && (cam_q[i].set == look_qq.sets[cam_q[i].bank])) begin
        covered[cam_q[i].bank][cam_q[i].way] = 1'b1;
      end
      if (cam_hit[i] && cam_q[i].stash) begin
        cam_stash_hit[cam_q[i].slot] = 1'b1;
      end else if (cam_hit[i]) begin
        cam_way_hit[cam_q[i].bank][cam_q[i].way] = 1'b1;
      end
    end
    hit_ways = (way_hit_q & ~covered) | cam_way_hit;
    hit_stash = stash_hit_qq | cam_stash_hit;
    hits = {hit_stash, hit_ways};
  end

  // compare target: a reservation first, then the lowest way, then the stash
  logic any_hit;
  logic [DirIdxW-1:0] tgt_index;
  logic [ChunkW-1:0] tgt_head;
  logic [7:0] tgt_length_m1;

  always_comb begin
    any_hit = |hits;
    tgt_index = '0;
    tgt_head = '0;
    tgt_length_m1 = '0;
    for (int k = DirStash - 1; k >= 0; k--) begin
      if (stash_hit_qq[k]) begin
        tgt_index = DirStashBase + DirIdxW'(k);
        tgt_head = stash_row_q[k].head;
        tgt_length_m1 = stash_row_q[k].length_m1;
      end
    end
    for (int r = Rams - 1; r >= 0; r--) begin
      if (way_hit_q[r/NumWays][r%NumWays] && !covered[r/NumWays][r%NumWays]) begin
        tgt_index = way_index(BankW'(r / NumWays), look_qq.sets[r/NumWays], WayW'(r % NumWays));
        tgt_head = rows_q[r].head;
        tgt_length_m1 = rows_q[r].length_m1;
      end
    end
    for (int i = CamSlots - 1; i >= 0; i--) begin
      if (cam_hit[i]) begin
        tgt_index = cam_q[i].dir_index;
        tgt_head = cam_q[i].head;
        tgt_length_m1 = cam_q[i].length_m1;
      end
    end
  end

  // placement
  // The full flag is the AND of the occupancy, taken beside the choice
  // because the fill counts of the choice end too late for the decision.
  logic set_full;
  logic choose_full;
  logic [BankW-1:0] new_bank;
  logic [WayW-1:0] new_way;
  logic stash_free;
  logic [StashW-1:0] stash_slot;
  logic cam_free;
  logic [CamW-1:0] cam_slot;

  gz_dleft_choose #(
      .NumBanks(NumBanks),
      .NumWays (NumWays)
  ) u_choose (
      .occupied_i(occ_q | covered),
      .full_o(choose_full),
      .bank_o(new_bank),
      .way_o(new_way)
  );

  assign set_full = &(occ_q | covered);

  always_comb begin
    stash_free = !(&stash_valid_q);
    stash_slot = '0;
    for (int k = DirStash - 1; k >= 0; k--) begin
      if (!stash_valid_q[k]) begin
        stash_slot = StashW'(k);
      end
    end
    cam_free = 1'b0;
    cam_slot = '0;
    for (int i = CamSlots - 1; i >= 0; i--) begin
      if (!cam_q[i].valid) begin
        cam_free = 1'b1;
        cam_slot = CamW'(i);
      end
    end
  end

  // resources
  logic ring_fail;
  logic dir_ok;
  logic pool_ok;
  logic [CntW-1:0] chunks;

  assign ring_fail = lost_i[dec_seq_q] || (ring_coll_q ? ring_far_coll_q : ring_far_main_q);
  assign dir_ok = (!set_full || stash_free) && cam_free;
  assign chunks = chunks_of(look_qq.length_m1[7:2]);
  assign pool_ok = (pool_free_i >= (ChunkW + 1)'(chunks));

  logic  is_close;
  logic  is_insert;
  logic  do_store;
  logic  do_compare;
  logic  do_insert;
  drop_e reason;

  assign is_close  = look_qq.valid && (look_qq.kind == REC_CLOSE);
  assign is_insert = look_qq.valid && (look_qq.kind == REC_INSERT);

  always_comb begin
    reason = DROP_NONE;
    if (is_close) begin
      if (!jobq_ready_i) begin
        reason = DROP_JOBQ;
      end else if (ring_fail) begin
        reason = DROP_RING;
      end else if (!any_hit && !dir_ok) begin
        reason = DROP_DIR;
      end else if (!any_hit && !pool_ok) begin
        reason = DROP_POOL;
      end
    end else if (is_insert) begin
      if (!dir_ok) begin
        reason = DROP_DIR;
      end else if (!pool_ok) begin
        reason = DROP_POOL;
      end
    end
  end

  assign do_compare = is_close && any_hit && (reason == DROP_NONE);
  assign do_store   = is_close && !any_hit && (reason == DROP_NONE);
  assign do_insert  = do_store || (is_insert && (reason == DROP_NONE));

  logic use_stash;
  logic [DirIdxW-1:0] new_index;
  dir_row_t new_row;

  assign use_stash = set_full;
  assign new_index = use_stash ? (DirStashBase + DirIdxW'(stash_slot)) : way_index(
      new_bank, look_qq.sets[new_bank], new_way
  );
  assign new_row.signature = look_qq.signature;
  assign new_row.head = pool_head_i;
  assign new_row.length_m1 = look_qq.length_m1;
  assign new_row.runaway = look_qq.runaway;

  assign pool_alloc_o = do_insert;
  assign pool_chunks_o = chunks;

  // job
  // The fields follow the hit alone, because a dropped job is never pushed.
  always_comb begin
    job_valid_o = do_store || do_compare;
    job_o.kind = any_hit ? JOB_COMPARE : JOB_STORE;
    job_o.runaway = look_qq.runaway;
    job_o.signature = look_qq.signature;
    job_o.dir_index = any_hit ? tgt_index : new_index;
    job_o.head = any_hit ? tgt_head : pool_head_i;
    job_o.stored_m1 = any_hit ? tgt_length_m1 : look_qq.length_m1;
    job_o.length_m1 = look_qq.length_m1;
    job_o.start = dec_ptr_q;
  end

  // DIRECTORY STATE
  assign advance = look_qq.valid && ((look_qq.kind == REC_CLOSE) || (look_qq.kind == REC_ABANDON));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_ptr_q <= '0;
      dec_seq_q <= '0;
    end else if (clear_i) begin
      dec_ptr_q <= '0;
      dec_seq_q <= '0;
    end else if (advance) begin
      dec_ptr_q <= rec_end_q;
      dec_seq_q <= dec_seq_q + SeqW'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      done_q <= '0;
      stash_valid_q <= '0;
      stash_done_q <= '0;
    end else if (clear_i) begin
      valid_q <= '0;
      done_q <= '0;
      stash_valid_q <= '0;
      stash_done_q <= '0;
    end else begin
      if (do_insert && use_stash) begin
        stash_valid_q[stash_slot] <= 1'b1;
      end else if (do_insert) begin
        valid_q[new_bank][look_qq.sets[new_bank]][new_way] <= 1'b1;
      end
      if (done_i && done_index_i[DirIdxW-1]) begin
        stash_done_q[done_index_i[StashW-1:0]] <= 1'b1;
      end else if (done_i) begin
        done_q[done_index_i[10:9]][done_index_i[8:2]][done_index_i[1:0]] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (do_insert && use_stash) begin
      stash_row_q[stash_slot] <= new_row;
    end
  end

  // ROW WRITE QUEUE
  row_write_t row_push;

  assign row_push.bank = new_bank;
  assign row_push.set  = look_qq.sets[new_bank];
  assign row_push.way  = new_way;
  assign row_push.cam  = cam_slot;
  assign row_push.row  = new_row;

  gz_fifo #(
      .Width($bits(row_write_t)),
      .Depth(RowQueueDepth)
  ) u_rowq (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (do_insert && !use_stash),
      .in_ready_o (rowq_ready),
      .in_data_i  (row_push),
      .out_valid_o(rowq_valid),
      .out_ready_i(use_wr),
      .out_data_o (rowq_head),
      .count_o    (rowq_level)
  );

  // RESERVATION CAM
  // An entry lives until two cycles after its row write, when every lookup
  // that read the old row has decided. A stash entry starts its timer at once.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cam_q <= '0;
    end else if (clear_i) begin
      cam_q <= '0;
    end else begin
      for (int i = 0; i < CamSlots; i++) begin
        if (cam_q[i].valid && cam_q[i].written) begin
          if (cam_q[i].timer == 2'd1) begin
            cam_q[i].valid <= 1'b0;
          end
          cam_q[i].timer <= cam_q[i].timer - 2'd1;
        end
      end
      if (use_wr) begin
        cam_q[rowq_head.cam].written <= 1'b1;
        cam_q[rowq_head.cam].timer   <= 2'd2;
      end
      if (do_insert) begin
        cam_q[cam_slot].valid <= 1'b1;
        cam_q[cam_slot].written <= use_stash;
        cam_q[cam_slot].timer <= 2'd2;
        cam_q[cam_slot].signature <= look_qq.signature;
        cam_q[cam_slot].runaway <= look_qq.runaway;
        cam_q[cam_slot].stash <= use_stash;
        cam_q[cam_slot].bank <= new_bank;
        cam_q[cam_slot].set <= look_qq.sets[new_bank];
        cam_q[cam_slot].way <= new_way;
        cam_q[cam_slot].slot <= stash_slot;
        cam_q[cam_slot].dir_index <= new_index;
        cam_q[cam_slot].head <= pool_head_i;
        cam_q[cam_slot].length_m1 <= look_qq.length_m1;
      end
    end
  end

  // OUTPUTS AT STAGE 11
  logic [DirIdxW-1:0] used_q;
  logic full_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      src_o <= '0;
      drop_o <= 1'b0;
      drop_reason_o <= DROP_NONE;
      new_o <= 1'b0;
      eng_rsp_o <= '0;
      used_q <= '0;
      full_q <= 1'b0;
      fail_o <= 1'b0;
    end else begin
      src_o.valid <= do_store;
      src_o.runaway <= look_qq.runaway;
      src_o.dir_index <= new_index;
      drop_o <= (reason != DROP_NONE);
      drop_reason_o <= reason;
      new_o <= do_store;
      eng_rsp_o.valid <= look_qq.valid && (look_qq.kind == REC_LOOKUP || is_insert);
      eng_rsp_o.insert_ok <= is_insert && (reason == DROP_NONE);
      eng_rsp_o.dir_index <= new_index;
      eng_rsp_o.head <= pool_head_i;
      eng_rsp_o.hits <= hits;
      eng_rsp_o.sets <= look_qq.sets;
      fail_o <= (reason == DROP_DIR) && !full_q;
      if (clear_i) begin
        used_q <= '0;
        full_q <= 1'b0;
      end else begin
        if (do_insert) begin
          used_q <= used_q + DirIdxW'(1);
        end
        if (reason == DROP_DIR) begin
          full_q <= 1'b1;
        end
      end
    end
  end

  assign used_o = used_q;
  assign full_o = full_q;
  assign dec_ptr_o = dec_ptr_q;
  assign decided_o = advance;
  assign decided_seq_o = dec_seq_q;

  // ROW READS
  logic [DirIdxW-1:0] rd_index_q;
  logic rd_stash;
  dir_row_t rd_row;
  logic rd_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tbl_pend_q <= 1'b0;
      eng_rd_pend_q <= 1'b0;
      rd_index_q <= '0;
    end else begin
      tbl_pend_q <= use_tbl;
      eng_rd_pend_q <= use_eng_rd;
      if (use_tbl || use_eng_rd) begin
        rd_index_q <= rd_index;
      end
    end
  end

  assign rd_stash = rd_index_q[DirIdxW-1];
  assign rd_row = rd_stash ? stash_row_q[rd_index_q[StashW-1:0]]
                           : ram_rdata[{rd_index_q[10:9], rd_index_q[1:0]}];
  assign rd_done = rd_stash ? stash_done_q[rd_index_q[StashW-1:0]]
                            : done_q[rd_index_q[10:9]][rd_index_q[8:2]][rd_index_q[1:0]];

  assign tbl_ack_o = tbl_pend_q;
  assign tbl_done_o = rd_done;
  assign tbl_row_o = rd_row;
  assign eng_rd_ack_o = eng_rd_pend_q;
  assign eng_rd_row_o = rd_row;

  assign busy_o = look.valid || look_q.valid || look_qq.valid || !rowq_empty;

  // ASSERTIONS
  `GZ_ASSERT_INIT(a_ring_split, RingTokens == (1 << RingW))
  `GZ_COVER(c_rowq_backlog, rowq_level >= 2)
  `GZ_COVER(c_cam_hit, look_qq.valid && (|cam_hit))
  `GZ_COVER(c_stash_insert, do_insert && use_stash)
  `GZ_ASSERT(a_rowq_room, do_insert && !use_stash |-> rowq_ready)
  logic [DirIdxW-1:0] rowq_index;
  assign rowq_index = way_index(rowq_head.bank, rowq_head.set, rowq_head.way);
  `GZ_ASSERT(a_done_after_row, done_i && !rowq_empty |-> (rowq_index != done_index_i))
  `GZ_ASSERT(a_cam_room, do_insert |-> cam_free)
  `GZ_ASSERT(a_insert_free_way,
             do_insert && !use_stash |-> !valid_q[new_bank][look_qq.sets[new_bank]][new_way])
  `GZ_ASSERT(a_rec_no_engine, rec_valid_i |-> !eng_gnt_o)
  `GZ_ASSERT(
      a_stash_index,
      (tbl_req_i && tbl_index_i[DirIdxW-1]) |-> (tbl_index_i < DirStashBase + DirIdxW'(DirStash)))
  `GZ_ASSERT_MUTEX(a_one_read, tbl_pend_q, eng_rd_pend_q)
  `GZ_ASSERT_KNOWN_IF(a_job_known, job_o, job_valid_o)
  `GZ_ASSERT(a_set_full, look_qq.valid |-> (set_full == choose_full))
  `GZ_ASSERT(a_rec_end,
             look_qq.valid |-> (rec_end_q == dec_ptr_q + PosW'(look_qq.length_m1) + PosW'(1)))

endmodule
