// Collision search of the matcher engine: lookup, entry scan, row reads and the late insert.
module gz_match_coll
  import gz_pkg::*;
  import gz_match_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 clear_i,
    // failed compare that starts the search
    input  logic                 flush_i,
    input  logic [DirIdxW-1:0]   miss_index_i,  // entry whose compare failed
    input  job_t                 miss_job_i,
    // steps through the engine's issue port
    input  logic                 issue_i,
    input  logic                 step_done_i,   // a search step is in stage C
    input  logic                 step_last_i,
    input  logic                 step_match_i,
    output logic                 active_o,
    output logic                 step_valid_o,
    output job_kind_e            kind_o,
    output job_t                 job_o,
    output logic [ ChunkW-1:0]   head_o,
    output logic [DirIdxW-1:0]   index_o,
    output logic [        5:0]   step_o,
    output logic [   PosW-1:0]   pos_o,
    // count operation of the search
    output logic                 op_push_o,
    output logic                 op_store_o,    // late store, else an increment
    // directory
    output eng_req_t             dir_req_o,
    input  logic                 dir_gnt_i,
    input  eng_rsp_t             dir_rsp_i,
    output logic                 dir_rd_req_o,
    output logic [DirIdxW-1:0]   dir_rd_index_o,
    input  logic                 dir_rd_ack_i,
    input  dir_row_t             dir_rd_row_i
);

  `include "gz_assert.svh"

  typedef enum logic [3:0] {
    CO_IDLE,
    CO_LOOKUP,
    CO_LOOKUP_WAIT,
    CO_SCAN,
    CO_READ,
    CO_COMPARE,
    CO_INSERT,
    CO_INSERT_WAIT,
    CO_STORE,
    CO_FINISH
  } coll_e;

  coll_e coll_q;
  job_t coll_job_q;
  logic [ChunkW-1:0] coll_head_q;
  logic [DirIdxW-1:0] coll_index_q;
  job_kind_e coll_kind_q;
  logic [5:0] coll_step_q;
  logic [PosW-1:0] coll_pos_q;
  logic coll_wait_q;  // a search step is in flight
  logic [HitW-1:0] coll_hits_q;
  logic [NumBanks-1:0][DirSetW-1:0] coll_sets_q;
  logic coll_active;

  assign coll_active = (coll_q != CO_IDLE);

  // STEP CONTEXT
  assign active_o = coll_active;
  assign step_valid_o = ((coll_q == CO_COMPARE) || (coll_q == CO_STORE)) && !coll_wait_q;
  assign kind_o = coll_kind_q;
  assign job_o = coll_job_q;
  assign head_o = coll_head_q;
  assign index_o = coll_index_q;
  assign step_o = coll_step_q;
  assign pos_o = coll_pos_q;

  // ENTRY SCAN
  // A failed compare looks the signature up again and compares with every
  // entry found, then stores the transaction late when all of them differ.
  logic [$clog2(HitW)-1:0] scan_bit;
  logic [DirIdxW-1:0] scan_index;
  logic [HitW-1:0] scan_hits;

  always_comb begin
    scan_bit = '0;
    for (int k = HitW - 1; k >= 0; k--) begin
      if (coll_hits_q[k]) begin
        scan_bit = ($clog2(HitW))'(k);
      end
    end
    if (scan_bit >= ($clog2(HitW))'(NumBanks * NumWays)) begin
      scan_index = DirStashBase + DirIdxW'(scan_bit[StashW-1:0]);
    end else begin
      scan_index = way_index(scan_bit[3:2], coll_sets_q[scan_bit[3:2]], scan_bit[1:0]);
    end
    scan_hits = coll_hits_q;
    scan_hits[scan_bit] = 1'b0;
  end

  // DIRECTORY REQUESTS
  assign dir_req_o.valid = (coll_q == CO_LOOKUP) || (coll_q == CO_INSERT);
  assign dir_req_o.insert = (coll_q == CO_INSERT);
  assign dir_req_o.runaway = coll_job_q.runaway;
  assign dir_req_o.signature = coll_job_q.signature;
  assign dir_req_o.length_m1 = coll_job_q.length_m1;
  assign dir_rd_req_o = (coll_q == CO_READ);
  assign dir_rd_index_o = coll_index_q;

  // COUNT OPERATION
  assign op_store_o = (coll_q == CO_STORE);
  assign op_push_o = step_done_i && step_last_i && ((coll_q == CO_STORE) || step_match_i);

  // STATE MACHINE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coll_q <= CO_IDLE;
      coll_step_q <= '0;
      coll_pos_q <= '0;
      coll_wait_q <= 1'b0;
      coll_hits_q <= '0;
      coll_index_q <= '0;
    end else if (clear_i) begin
      coll_q <= CO_IDLE;
      coll_wait_q <= 1'b0;
    end else begin
      if (issue_i && coll_active) begin
        coll_wait_q <= 1'b1;
      end
      case (coll_q)
        CO_IDLE: begin
          if (flush_i) begin
            coll_index_q <= miss_index_i;
            coll_q <= CO_LOOKUP;
          end
        end
        CO_LOOKUP: begin
          if (dir_gnt_i) begin
            coll_q <= CO_LOOKUP_WAIT;
          end
        end
        CO_LOOKUP_WAIT: begin
          if (dir_rsp_i.valid) begin
            coll_hits_q <= dir_rsp_i.hits;
            coll_sets_q <= dir_rsp_i.sets;
            coll_q <= CO_SCAN;
          end
        end
        CO_SCAN: begin
          if (coll_hits_q == '0) begin
            coll_q <= CO_INSERT;
          end else begin
            coll_hits_q  <= scan_hits;
            coll_index_q <= scan_index;
            if (scan_index != coll_job_q.dir_index) begin
              coll_q <= CO_READ;
            end
          end
        end
        CO_READ: begin
          if (dir_rd_ack_i) begin
            if (dir_rd_row_i.length_m1 == coll_job_q.length_m1) begin
              coll_head_q <= dir_rd_row_i.head;
              coll_kind_q <= JOB_COMPARE;
              coll_step_q <= '0;
              coll_pos_q <= coll_job_q.start;
              coll_q <= CO_COMPARE;
            end else begin
              coll_q <= CO_SCAN;
            end
          end
        end
        CO_COMPARE: begin
          if (step_done_i) begin
            coll_wait_q <= 1'b0;
            coll_step_q <= coll_step_q + 6'd1;
            coll_pos_q  <= coll_pos_q + PosW'(4);
            if (!step_match_i) begin
              coll_q <= CO_SCAN;
            end else if (step_last_i) begin
              coll_q <= CO_FINISH;
            end
          end
        end
        CO_INSERT: begin
          if (dir_gnt_i) begin
            coll_q <= CO_INSERT_WAIT;
          end
        end
        CO_INSERT_WAIT: begin
          if (dir_rsp_i.valid && dir_rsp_i.insert_ok) begin
            coll_head_q <= dir_rsp_i.head;
            coll_index_q <= dir_rsp_i.dir_index;
            coll_kind_q <= JOB_STORE;
            coll_step_q <= '0;
            coll_pos_q <= coll_job_q.start;
            coll_q <= CO_STORE;
          end else if (dir_rsp_i.valid) begin
            coll_q <= CO_FINISH;
          end
        end
        CO_STORE: begin
          if (step_done_i) begin
            coll_wait_q <= 1'b0;
            coll_step_q <= coll_step_q + 6'd1;
            coll_pos_q  <= coll_pos_q + PosW'(4);
            if (step_last_i) begin
              coll_q <= CO_FINISH;
            end
          end
        end
        CO_FINISH: begin
          coll_q <= CO_IDLE;
        end
        default: begin
          coll_q <= CO_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (flush_i) begin
      coll_job_q <= miss_job_i;
    end
  end

  // The row read needs only the head and the length.
  logic unused_row;
  assign unused_row = ^{dir_rd_row_i.signature, dir_rd_row_i.runaway};

  // ASSERTIONS
  `GZ_ASSERT(a_start_idle, flush_i |-> !coll_active)
  `GZ_ASSERT(a_done_in_flight, step_done_i |-> coll_wait_q)
  `GZ_ASSERT(a_done_in_step, step_done_i |-> ((coll_q == CO_COMPARE) || (coll_q == CO_STORE)))

endmodule
