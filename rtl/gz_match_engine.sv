// Matcher engine: job queue, chain compare and store, collision search and counts.
module gz_match_engine
  import gz_pkg::*;
  import gz_match_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             clear_i,
    // jobs from the decision
    input  logic                             job_valid_i,
    input  job_t                             job_i,
    output logic                             job_ready_o,
    // ring
    input  logic     [   PosW-1:0]           recv_i,
    output logic                             ring_req_o,
    output logic     [   PosW-1:0]           ring_pos_o,
    input  logic                             ring_gnt_i,
    input  logic     [        3:0][TokW-1:0] ring_tokens_i,
    output logic     [   PosW-1:0]           oldest_o,             // first position still needed
    output logic                             oldest_valid_o,       // outside the collision search
    output logic     [   PosW-1:0]           oldest_coll_o,        // first position of the search
    output logic                             oldest_coll_valid_o,
    // pool
    output logic                             pool_req_o,
    output logic                             pool_we_o,
    output logic     [ ChunkW-1:0]           pool_chunk_o,
    output logic     [        3:0][TokW-1:0] pool_tokens_o,
    output logic     [ ChunkW-1:0]           pool_next_o,
    input  logic                             pool_gnt_i,
    input  logic     [        3:0][TokW-1:0] pool_tokens_i,
    // directory
    output eng_req_t                         dir_req_o,
    input  logic                             dir_gnt_i,
    input  eng_rsp_t                         dir_rsp_i,
    output logic                             dir_rd_req_o,
    output logic     [DirIdxW-1:0]           dir_rd_index_o,
    input  logic                             dir_rd_ack_i,
    input  dir_row_t                         dir_rd_row_i,
    output logic                             done_o,
    output logic     [DirIdxW-1:0]           done_index_o,
    // count reads for the table, held until ack
    input  logic                             cnt_req_i,
    input  logic     [DirIdxW-1:0]           cnt_index_i,
    output logic                             cnt_ack_o,
    output logic     [ CountW-1:0]           cnt_data_o,
    // events
    output txn_evt_t                         evt_o,
    input  logic                             evt_ready_i,
    // results
    output logic                             known_o,
    output logic                             late_o,
    output logic                             sat_o,
    output logic                             busy_o
);

  `include "gz_assert.svh"

  localparam int unsigned OpDepth = 4;
  localparam int unsigned LagW = 7;  // low position bits of the step wait
  localparam int unsigned LagMax = 1 << (LagW - 1);  // receive count behind a job start

  // a + b == sum, modulo 2^PosW, without a carry chain. Every bit compares
  // the carry it needs with the carry that the bit below makes for that sum.
  function automatic logic sum_equals(input logic [PosW-1:0] a, input logic [PosW-1:0] b,
                                      input logic [PosW-1:0] sum);
    logic [PosW-1:0] carry_made;
    logic [PosW-1:0] carry_needed;
    carry_made[0] = 1'b0;
    for (int i = 1; i < PosW; i++) begin
      carry_made[i] = (a[i-1] && b[i-1]) || ((a[i-1] || b[i-1]) && !sum[i-1]);
    end
    carry_needed = a ^ b ^ sum;
    return carry_needed == carry_made;
  endfunction

  typedef enum logic {
    OP_SET_ONE = 1'b0,  // new entry, count 1
    OP_INC     = 1'b1
  } op_e;

  typedef struct packed {
    op_e                op;
    logic               late;
    logic               runaway;
    logic [DirIdxW-1:0] dir_index;
  } op_t;

  typedef struct packed {
    logic               valid;
    logic               coll;        // a step of the collision search
    logic               tag;
    job_kind_e          kind;
    logic               force_miss;
    logic               last;
    logic [2:0]         tokens;      // 1 to 4
    logic [ChunkW-1:0]  chunk;
    logic [DirIdxW-1:0] dir_index;
  } step_t;

  // JOB QUEUE
  logic fifo_valid;
  logic fifo_pop;
  job_t fifo_job;
  logic [$clog2(JobSlots+1)-1:0] fifo_count;

  gz_fifo #(
      .Width($bits(job_t)),
      .Depth(JobSlots)
  ) u_jobq (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (job_valid_i),
      .in_ready_o (job_ready_o),
      .in_data_i  (job_i),
      .out_valid_o(fifo_valid),
      .out_ready_i(fifo_pop),
      .out_data_o (fifo_job),
      .count_o    (fifo_count)
  );

  // ISSUE CONTEXT
  // The main context walks queued jobs; the collision search borrows the
  // issue port and the main context waits, restarting its job at step 0.
  logic cur_valid_q;
  logic cur_tag_q;
  job_t cur_q;
  logic [5:0] cur_step_q;
  logic [PosW-1:0] cur_pos_q;  // ring position of the step, start + 4 * step

  logic coll_active;
  logic coll_valid;
  job_kind_e coll_kind;
  job_t coll_job;
  logic [ChunkW-1:0] coll_head;
  logic [DirIdxW-1:0] coll_index;
  logic [5:0] coll_step_index;
  logic [PosW-1:0] coll_pos;

  logic ctx_valid;
  job_kind_e ctx_kind;
  job_t ctx_job;
  logic [ChunkW-1:0] ctx_head;
  logic [DirIdxW-1:0] ctx_index;
  logic [5:0] ctx_step;

  always_comb begin
    if (coll_active) begin
      ctx_valid = coll_valid;
      ctx_kind  = coll_kind;
      ctx_job   = coll_job;
      ctx_head  = coll_head;
      ctx_index = coll_index;
      ctx_step  = coll_step_index;
    end else begin
      ctx_valid = cur_valid_q;
      ctx_kind  = cur_q.kind;
      ctx_job   = cur_q;
      ctx_head  = cur_q.head;
      ctx_index = cur_q.dir_index;
      ctx_step  = cur_step_q;
    end
  end

  // STEP ISSUE
  logic [PosW-1:0] step_pos;
  logic step_last;
  logic [2:0] step_tokens;
  logic op_room;
  logic step_c_write;  // stage C writes the pool this cycle
  logic issue;
  logic issue_free;  // issue when no flush is taken
  logic flush;
  step_t c_q;

  // Each context works out its own step and readiness, and the collision
  // state only picks between them at the end, because that state drives a
  // large load and settles late.
  typedef struct packed {
    logic       last;
    logic [2:0] tokens;
    logic       ready;   // tokens in, room for the count, port free
  } ctx_step_t;

  // A step waits while the receive count lies between LagMax positions before
  // its first token and its last token. The receive count can be behind the
  // start of a job, because the tokens of a dropped transaction may still
  // trail its close by up to 16 cycles when the next job is taken. The low
  // LagW bits are subtracted and the upper bits are compared carry-free, so
  // no 32-bit subtract is built on this path.
  function automatic ctx_step_t step_of(input logic valid, input job_kind_e kind,
                                        input logic [7:0] length_m1, input logic [5:0] step,
                                        input logic [PosW-1:0] pos, input logic [PosW-1:0] recv,
                                        input logic room, input logic c_write);
    ctx_step_t result;
    logic [8:0] left;  // tokens from this step to the end
    logic [LagW:0] low_diff;  // borrow, then recv - pos in the low bits
    logic [PosW-1:0] pos_high;
    logic [PosW-1:0] recv_high;
    logic high_equal;
    logic high_up;
    logic high_down;
    logic high_same;
    logic high_before;
    logic short_of;
    left = 9'(length_m1) + 9'd1 - 9'({step, 2'b00});
    result.last = (left <= 9'd4);
    result.tokens = result.last ? left[2:0] : 3'd4;

    low_diff = {1'b0, recv[LagW-1:0]} - {1'b0, pos[LagW-1:0]};
    pos_high = {pos[PosW-1:LagW], LagW'(0)};
    recv_high = {recv[PosW-1:LagW], LagW'(0)};
    high_equal = (pos_high == recv_high);
    high_up = sum_equals(pos_high, PosW'(1 << LagW), recv_high);
    high_down = sum_equals(recv_high, PosW'(1 << LagW), pos_high);
    high_same = low_diff[LagW] ? high_up : high_equal;
    high_before = low_diff[LagW] ? high_equal : high_down;
    short_of = (high_same && (low_diff[LagW-1:0] < LagW'(result.tokens)))
               || (high_before && low_diff[LagW-1]);
    result.ready = valid && !short_of && (!result.last || room)
                   && ((kind == JOB_STORE) || !c_write);
    return result;
  endfunction

  logic [$clog2(OpDepth+1)-1:0] op_count;
  ctx_step_t cur_step;
  ctx_step_t coll_step;
  ctx_step_t ctx_step_info;
  logic step_ready;

  assign op_room = (op_count <= ($clog2(OpDepth + 1))'(OpDepth - 2));
  assign step_c_write = c_q.valid && (c_q.kind == JOB_STORE);
  assign cur_step = step_of(
      cur_valid_q, cur_q.kind, cur_q.length_m1, cur_step_q, cur_pos_q, recv_i, op_room, step_c_write
  );
  assign coll_step = step_of(
      coll_valid,
      coll_kind,
      coll_job.length_m1,
      coll_step_index,
      coll_pos,
      recv_i,
      op_room,
      step_c_write
  );
  assign ctx_step_info = coll_active ? coll_step : cur_step;

  assign step_pos = coll_active ? coll_pos : cur_pos_q;
  assign step_last = ctx_step_info.last;
  assign step_tokens = ctx_step_info.tokens;
  assign step_ready = ctx_step_info.ready;

  // A flush cancels the step of the same cycle. It enters last, because the
  // compare behind it ends late, so the context registers below, which a
  // flush overrides, take the step without it.
  assign ring_req_o = step_ready && !flush;
  assign ring_pos_o = step_pos;
  assign issue_free = step_ready && ring_gnt_i && ((ctx_kind == JOB_STORE) || pool_gnt_i);
  assign issue = issue_free && !flush;

  // POOL PORT
  logic [3:0][TokW-1:0] store_tokens;

  always_comb begin
    for (int t = 0; t < 4; t++) begin
      store_tokens[t] = (3'(t) < c_q.tokens) ? ring_tokens_i[t] : '0;
    end
  end

  assign pool_req_o = step_c_write || (ring_req_o && ring_gnt_i && (ctx_kind == JOB_COMPARE));
  assign pool_we_o = step_c_write;
  assign pool_chunk_o = step_c_write ? c_q.chunk : (ctx_head + ChunkW'(ctx_step));
  assign pool_tokens_o = store_tokens;
  assign pool_next_o = c_q.last ? c_q.chunk : (c_q.chunk + ChunkW'(1));

  // STAGE C: COMPARE OR WRITE
  logic c_match;
  logic c_miss;

  always_comb begin
    c_match = !c_q.force_miss;
    for (int t = 0; t < 4; t++) begin
      if ((3'(t) < c_q.tokens) && (ring_tokens_i[t] != pool_tokens_i[t])) begin
        c_match = 1'b0;
      end
    end
  end

  assign c_miss = c_q.valid && (c_q.kind == JOB_COMPARE) && !c_match;
  assign flush  = c_miss && !c_q.coll;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c_q <= '0;
    end else if (clear_i || flush) begin
      c_q <= '0;
    end else begin
      c_q.valid <= issue_free;
      c_q.coll <= coll_active;
      c_q.tag <= cur_tag_q;
      c_q.kind <= ctx_kind;
      c_q.force_miss <= !coll_active && (ctx_kind == JOB_COMPARE)
                        && (ctx_job.stored_m1 != ctx_job.length_m1);
      c_q.last <= step_last;
      c_q.tokens <= step_tokens;
      c_q.chunk <= ctx_head + ChunkW'(ctx_step);
      c_q.dir_index <= ctx_index;
    end
  end

  // the job a stage C step belongs to, kept for the collision search; a step
  // that a flush cancels may load it, since the cleared stage C never reads it
  job_t c_job_q;

  always_ff @(posedge clk_i) begin
    if (issue_free) begin
      c_job_q <= ctx_job;
    end
  end

  // MAIN CONTEXT
  // The main context issues from its own step, and the collision state only
  // gates the result at the end. The shared step above settles too late for
  // the position, step and queue registers.
  logic cur_issue_free;
  logic cur_advance;
  logic cur_done;
  logic cur_drop;
  logic fifo_pop_free;

  assign cur_issue_free = cur_step.ready && ring_gnt_i
                          && ((cur_q.kind == JOB_STORE) || pool_gnt_i);
  assign cur_advance = cur_issue_free && !coll_active;
  assign cur_done = cur_advance && cur_step.last;
  assign cur_drop = flush && (c_q.tag == cur_tag_q);
  assign fifo_pop_free = fifo_valid && !coll_active
                         && (!cur_valid_q || (cur_issue_free && cur_step.last));
  assign fifo_pop = fifo_pop_free && !flush;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q <= 1'b0;
      cur_tag_q   <= 1'b0;
      cur_step_q  <= '0;
      cur_pos_q   <= '0;
    end else if (clear_i) begin
      cur_valid_q <= 1'b0;
      cur_step_q  <= '0;
    end else if (flush) begin
      cur_step_q <= '0;
      cur_pos_q  <= cur_q.start;
      if (cur_drop) begin
        cur_valid_q <= 1'b0;
      end
    end else if (fifo_pop_free) begin
      cur_valid_q <= 1'b1;
      cur_tag_q   <= !cur_tag_q;
      cur_step_q  <= '0;
      cur_pos_q   <= fifo_job.start;
    end else if (cur_done) begin
      cur_valid_q <= 1'b0;
    end else if (cur_advance) begin
      cur_step_q <= cur_step_q + 6'd1;
      cur_pos_q  <= cur_pos_q + PosW'(4);
    end
  end


  always_ff @(posedge clk_i) begin
    if (fifo_pop) begin
      cur_q <= fifo_job;
    end
  end

  // COUNT OPERATIONS
  logic op_push;
  op_t  op_in;
  logic op_in_ready;
  logic op_valid;
  logic op_pop;
  op_t  op;
  logic op_fwd_q;  // the head is the entry of the last update
  logic fwd_valid_q;
  logic [DirIdxW-1:0] fwd_index_q;
  logic coll_op_push;
  logic coll_op_store;
  op_t  coll_op;

  always_comb begin
    op_push = 1'b0;
    op_in   = coll_op;
    if (c_q.valid && !c_q.coll && c_q.last && (c_q.kind == JOB_STORE || c_match)) begin
      op_push = 1'b1;
      op_in.op = (c_q.kind == JOB_STORE) ? OP_SET_ONE : OP_INC;
      op_in.late = 1'b0;
      op_in.runaway = c_job_q.runaway;
      op_in.dir_index = c_q.dir_index;
    end else if (coll_op_push) begin
      op_push = 1'b1;
    end
  end

  // The queue shifts toward slot 0, which is the head, so the count update
  // starts at flops and not at a read through a queue pointer.
  op_t  [          OpDepth-1:0] op_slot_q;
  logic [$clog2(OpDepth+1)-1:0] op_count_q;
  logic [  $clog2(OpDepth)-1:0] op_fill;        // slot that a push writes
  logic [          DirIdxW-1:0] op_next_index;  // head after a pop

  assign op_valid = (op_count_q != '0);
  assign op_in_ready = (op_count_q != ($clog2(OpDepth + 1))'(OpDepth));
  assign op = op_slot_q[0];
  assign op_count = op_count_q;
  assign op_fill = ($clog2(OpDepth))'(op_count_q - ($clog2(OpDepth + 1))'(op_pop));
  assign op_next_index = (op_count_q >= ($clog2(OpDepth + 1))'(2)) ? op_slot_q[1].dir_index
                                                                   : op_in.dir_index;

  always_ff @(posedge clk_i) begin
    if (op_pop) begin
      op_slot_q[OpDepth-2:0] <= op_slot_q[OpDepth-1:1];
    end
    if (op_push) begin
      op_slot_q[op_fill] <= op_in;
    end
  end

  // The forwarding match of the next head is found a cycle early, against
  // the entry that updates this cycle or else the last one updated.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_count_q <= '0;
      op_fwd_q   <= 1'b0;
    end else if (clear_i) begin
      op_count_q <= '0;
      op_fwd_q   <= 1'b0;
    end else begin
      op_count_q <= op_count_q + ($clog2(OpDepth + 1))'(op_push) - ($clog2(OpDepth + 1))'(op_pop);
      if (op_pop) begin
        op_fwd_q <= (op_next_index == op.dir_index);
      end else if (!op_valid) begin
        op_fwd_q <= fwd_valid_q && (op_in.dir_index == fwd_index_q);
      end
    end
  end

  // COLLISION SEARCH
  logic c_coll_done;

  assign c_coll_done = c_q.valid && c_q.coll;

  gz_match_coll u_coll (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (clear_i),
      .flush_i       (flush),
      .miss_index_i  (c_q.dir_index),
      .miss_job_i    (c_job_q),
      .issue_i       (issue),
      .step_done_i   (c_coll_done),
      .step_last_i   (c_q.last),
      .step_match_i  (c_match),
      .active_o      (coll_active),
      .step_valid_o  (coll_valid),
      .kind_o        (coll_kind),
      .job_o         (coll_job),
      .head_o        (coll_head),
      .index_o       (coll_index),
      .step_o        (coll_step_index),
      .pos_o         (coll_pos),
      .op_push_o     (coll_op_push),
      .op_store_o    (coll_op_store),
      .dir_req_o     (dir_req_o),
      .dir_gnt_i     (dir_gnt_i),
      .dir_rsp_i     (dir_rsp_i),
      .dir_rd_req_o  (dir_rd_req_o),
      .dir_rd_index_o(dir_rd_index_o),
      .dir_rd_ack_i  (dir_rd_ack_i),
      .dir_rd_row_i  (dir_rd_row_i)
  );

  assign coll_op.op = coll_op_store ? OP_SET_ONE : OP_INC;
  assign coll_op.late = coll_op_store;
  assign coll_op.runaway = coll_job.runaway;
  assign coll_op.dir_index = coll_index;

  // COUNTS
  // A count is read, incremented and written in the next cycle. The last
  // result is kept in a forwarding register, so a repeat of the same entry
  // skips the read and takes one cycle.
  logic [DirStash-1:0][CountW-1:0] stash_cnt_q;
  logic [  CountW-1:0]             fwd_count_q;
  logic                            rd_wait_q;  // count read issued, data this cycle
  logic                            tbl_pend_q;
  logic [ DirIdxW-1:0]             tbl_index_q;

  typedef struct packed {
    logic late;
    logic sat;
  } evt_flag_t;

  evt_flag_t              evt_pending;

  logic                   op_stash;
  logic                   op_fwd;
  logic      [CountW-1:0] op_old;
  logic      [CountW-1:0] op_new;
  logic                   op_ready;  // the old count is known this cycle
  logic                   evt_free;
  logic                   ram_req;
  logic                   ram_we;
  logic      [      10:0] ram_addr;
  logic      [CountW-1:0] ram_rdata;
  logic                   tbl_fire;
  logic                   op_read;

  assign op_stash = op.dir_index[DirIdxW-1];
  assign op_fwd   = op_fwd_q;
  assign evt_free = !evt_o.valid || evt_ready_i;

  always_comb begin
    if (op_fwd) begin
      op_old = fwd_count_q;
    end else if (op_stash) begin
      op_old = stash_cnt_q[op.dir_index[StashW-1:0]];
    end else begin
      op_old = ram_rdata;
    end
    if (op.op == OP_SET_ONE) begin
      op_new = CountW'(1);
    end else if (op_old == CountMax) begin
      op_new = op_old;
    end else begin
      op_new = op_old + CountW'(1);
    end
  end

  assign evt_pending.late = op.late;
  assign evt_pending.sat = (op.op == OP_INC) && (op_old == CountMax - CountW'(1));
  assign op_ready = (op.op == OP_SET_ONE) || op_fwd || op_stash || rd_wait_q;
  assign op_pop = op_valid && op_ready && (evt_free || !(evt_pending.late || evt_pending.sat));

  // the table read goes before an op read, never before an op write
  assign op_read = op_valid && !op_ready && !rd_wait_q;
  assign tbl_fire = cnt_req_i && !tbl_pend_q && !cnt_index_i[DirIdxW-1] && !(op_pop && !op_stash);
  assign ram_we = op_pop && !op_stash;
  assign ram_req = ram_we || tbl_fire || (op_read && !tbl_fire);
  assign ram_addr = ram_we ? op.dir_index[10:0] : (tbl_fire ? cnt_index_i[10:0]
                                                           : op.dir_index[10:0]);

  gz_ram_1p #(
      .Depth(DirEntries),
      .Width(CountW)
  ) u_counts (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(op_new),
      .rdata_o(ram_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_wait_q <= 1'b0;
      tbl_pend_q <= 1'b0;
      tbl_index_q <= '0;
      fwd_valid_q <= 1'b0;
      fwd_index_q <= '0;
      fwd_count_q <= '0;
      evt_o <= '0;
    end else if (clear_i) begin
      rd_wait_q <= 1'b0;
      tbl_pend_q <= 1'b0;
      fwd_valid_q <= 1'b0;
      evt_o <= '0;
    end else begin
      rd_wait_q  <= op_read && !tbl_fire;
      tbl_pend_q <= tbl_fire || (cnt_req_i && !tbl_pend_q && cnt_index_i[DirIdxW-1]);
      if (cnt_req_i && !tbl_pend_q) begin
        tbl_index_q <= cnt_index_i;
      end
      if (op_pop) begin
        fwd_valid_q <= 1'b1;
        fwd_index_q <= op.dir_index;
        fwd_count_q <= op_new;
      end
      if (evt_o.valid && evt_ready_i) begin
        evt_o.valid <= 1'b0;
      end
      if (op_pop && (evt_pending.late || evt_pending.sat)) begin
        evt_o.valid <= 1'b1;
        evt_o.late <= evt_pending.late;
        evt_o.txn_sat <= evt_pending.sat;
        evt_o.runaway <= op.runaway;
        evt_o.dir_index <= op.dir_index;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stash_cnt_q <= '0;
    end else if (op_pop && op_stash) begin
      stash_cnt_q[op.dir_index[StashW-1:0]] <= op_new;
    end
  end

  assign cnt_ack_o = tbl_pend_q;
  assign cnt_data_o = tbl_index_q[DirIdxW-1] ? stash_cnt_q[tbl_index_q[StashW-1:0]] : ram_rdata;

  assign done_o = op_pop && (op.op == OP_SET_ONE);
  assign done_index_o = op.dir_index;
  assign known_o = op_pop && (op.op == OP_INC);
  assign late_o = op_pop && op.late;
  assign sat_o = op_pop && evt_pending.sat;

  // The queue level is not used because the decision checks its ready.
  logic unused_count;
  assign unused_count = ^fifo_count;

  // RING OCCUPANCY
  // The collision search comes first and is given apart, so that its state
  // picks between two ring distances rather than feeding one.
  assign oldest_coll_valid_o = coll_active;
  assign oldest_coll_o = coll_job.start;

  always_comb begin
    oldest_valid_o = 1'b1;
    if (c_q.valid && (c_q.kind == JOB_COMPARE)) begin
      oldest_o = c_job_q.start;
    end else if (cur_valid_q) begin
      oldest_o = cur_q.start;
    end else if (fifo_valid) begin
      oldest_o = fifo_job.start;
    end else begin
      oldest_o = '0;
      oldest_valid_o = 1'b0;
    end
  end

  assign busy_o = fifo_valid || cur_valid_q || c_q.valid || coll_active || op_valid || evt_o.valid;

  // ASSERTIONS
  `GZ_ASSERT(a_op_room, op_push |-> op_in_ready)
  `GZ_ASSERT(a_jobq_push, job_valid_i |-> job_ready_o)
  `GZ_ASSERT(a_evt_held, evt_o.valid && !evt_ready_i |=> evt_o.valid && $stable(evt_o))
  `GZ_ASSERT(a_one_op_source, !(c_q.valid && !c_q.coll && c_q.last && coll_op_push))
  `GZ_ASSERT(a_no_flush_in_search, flush |-> !coll_active)
  `GZ_ASSERT(a_store_len, c_q.valid && c_q.kind == JOB_STORE |-> !c_q.force_miss)
  `GZ_ASSERT_KNOWN_IF(a_op_known, op, op_valid)
  `GZ_ASSERT(a_op_fwd, op_valid |-> (op_fwd_q == (fwd_valid_q && (fwd_index_q == op.dir_index))))
  `GZ_COVER(c_op_full, op_count_q == ($clog2(OpDepth + 1))'(OpDepth))
  `GZ_COVER(c_op_fwd_queued, op_pop && op_fwd && (op_count_q >= ($clog2(OpDepth + 1))'(2)))
  `GZ_COVER(c_op_fwd_after_pop, op_pop && op_fwd && $past(op_pop))

`ifndef SYNTHESIS
  // the step rules written plainly
  logic [8:0] step_left_ref;
  logic step_ready_ref;
  logic signed [PosW-1:0] step_lag_ref;  // receive count minus the step position

  assign step_left_ref = 9'(ctx_job.length_m1) + 9'd1 - 9'({ctx_step, 2'b00});
  assign step_lag_ref = signed'(recv_i - step_pos);
  assign step_ready_ref = (step_lag_ref >= signed'(PosW'(step_tokens))) && (!step_last || op_room)
                          && ((ctx_kind == JOB_STORE) || !step_c_write);

  `GZ_ASSERT(a_step_last, ctx_valid |-> (step_last == (step_left_ref <= 9'd4)))
  `GZ_ASSERT(a_step_tokens, ctx_valid |-> (9'(step_tokens) == (step_last ? step_left_ref : 9'd4)))
  `GZ_ASSERT(a_step_ready, ctx_valid |-> (step_ready == step_ready_ref))
  `GZ_ASSERT(a_step_lag, ctx_valid |-> (step_lag_ref >= -signed'(PosW'(LagMax))))
`endif

endmodule
