// Table sweep engine: dumps one table as trace records and shares the read ports.
module gz_sweep
  import gz_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 start_i,
    input  tbl_sel_e             sel_i,
    input  logic                 cancel_i,

    // indirect reads from the register file
    input  logic                 regs_state_req_i,
    input  logic [IdW-1:0]       regs_state_index_i,
    output logic                 regs_state_ack_o,
    input  logic                 regs_trans_req_i,
    input  logic [TransIdxW-1:0] regs_trans_index_i,
    output logic                 regs_trans_ack_o,
    input  logic                 regs_dir_req_i,
    input  logic [DirIdxW-1:0]   regs_dir_index_i,
    output logic                 regs_dir_ack_o,
    input  logic                 regs_chunk_req_i,
    input  logic [ChunkW-1:0]    regs_chunk_index_i,
    output logic                 regs_chunk_ack_o,

    // table read ports
    output logic                 state_req_o,
    output logic [IdW-1:0]       state_index_o,
    input  logic                 state_ack_i,
    input  state_entry_t         state_data_i,
    output logic                 trans_req_o,
    output logic [TransIdxW-1:0] trans_index_o,
    input  logic                 trans_ack_i,
    input  trans_entry_t         trans_data_i,
    output logic                 dir_req_o,
    output logic [DirIdxW-1:0]   dir_index_o,
    input  logic                 dir_ack_i,
    input  dir_entry_t           dir_data_i,
    output logic                 chunk_req_o,
    output logic [ChunkW-1:0]    chunk_index_o,
    input  logic                 chunk_ack_i,
    input  chunk_entry_t         chunk_data_i,

    // records to the trace writer
    output logic                 rec_valid_o,
    input  logic                 rec_ready_i,
    output logic [RecW-1:0]      rec_o,

    output logic                 busy_o,
    output logic                 done_pulse_o,
    output logic                 cancelled_o,
    output logic [31:0]          records_o
);

  `include "gz_assert.svh"

  localparam logic [IdW-1:0]       StateLast = StashIdBase + IdW'(DictStash - 1);
  localparam logic [TransIdxW-1:0] TransLast = TransStashBase + TransIdxW'(TransStash - 1);
  localparam logic [DirIdxW-1:0]   DirLast = DirStashBase + DirIdxW'(DirStash - 1);

  typedef enum logic [2:0] {
    SwIdle,
    SwRead,
    SwChunk,
    SwEmit,
    SwDone
  } sweep_state_e;

  typedef enum logic [1:0] {
    OwnNone,
    OwnRegs,
    OwnSweep
  } owner_e;

  sweep_state_e      state_q;
  tbl_sel_e          sel_q;
  logic [12:0]       index_q;
  logic [ChunkW-1:0] chunk_q;
  logic [6:0]        chunks_left_q;     // chunks still to dump for the current directory entry
  logic [DirIdxW-1:0] dir_index_q;
  logic [RecW-1:0]   rec_q;
  logic              after_emit_chunk_q;
  logic              cancel_q;
  logic              cancelled_q;
  logic [31:0]       records_q;

  // read requests of the sweep, one table at a time
  logic sweep_state_req;
  logic sweep_trans_req;
  logic sweep_dir_req;
  logic sweep_chunk_req;
  logic sweep_ack;

  // PORT OWNERSHIP
  // A request keeps its port until its acknowledge; the register file wins a free port.
  owner_e own_state_q;
  owner_e own_trans_q;
  owner_e own_dir_q;
  owner_e own_chunk_q;
  owner_e own_state;
  owner_e own_trans;
  owner_e own_dir;
  owner_e own_chunk;

  function automatic owner_e pick(owner_e held, logic regs_req, logic sweep_req);
    if (held != OwnNone) begin
      return held;
    end else if (regs_req) begin
      return OwnRegs;
    end else if (sweep_req) begin
      return OwnSweep;
    end
    return OwnNone;
  endfunction

  assign own_state = pick(own_state_q, regs_state_req_i, sweep_state_req);
  assign own_trans = pick(own_trans_q, regs_trans_req_i, sweep_trans_req);
  assign own_dir = pick(own_dir_q, regs_dir_req_i, sweep_dir_req);
  assign own_chunk = pick(own_chunk_q, regs_chunk_req_i, sweep_chunk_req);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      own_state_q <= OwnNone;
      own_trans_q <= OwnNone;
      own_dir_q <= OwnNone;
      own_chunk_q <= OwnNone;
    end else begin
      own_state_q <= state_ack_i ? OwnNone : own_state;
      own_trans_q <= trans_ack_i ? OwnNone : own_trans;
      own_dir_q <= dir_ack_i ? OwnNone : own_dir;
      own_chunk_q <= chunk_ack_i ? OwnNone : own_chunk;
    end
  end

  assign state_req_o = (own_state == OwnRegs) || (own_state == OwnSweep);
  assign trans_req_o = (own_trans == OwnRegs) || (own_trans == OwnSweep);
  assign dir_req_o = (own_dir == OwnRegs) || (own_dir == OwnSweep);
  assign chunk_req_o = (own_chunk == OwnRegs) || (own_chunk == OwnSweep);

  assign state_index_o = (own_state == OwnRegs) ? regs_state_index_i : index_q[IdW-1:0];
  assign trans_index_o = (own_trans == OwnRegs) ? regs_trans_index_i : index_q[TransIdxW-1:0];
  assign dir_index_o = (own_dir == OwnRegs) ? regs_dir_index_i : index_q[DirIdxW-1:0];
  assign chunk_index_o = (own_chunk == OwnRegs) ? regs_chunk_index_i : chunk_q;

  assign regs_state_ack_o = state_ack_i && (own_state == OwnRegs);
  assign regs_trans_ack_o = trans_ack_i && (own_trans == OwnRegs);
  assign regs_dir_ack_o = dir_ack_i && (own_dir == OwnRegs);
  assign regs_chunk_ack_o = chunk_ack_i && (own_chunk == OwnRegs);

  // SWEEP REQUESTS
  assign sweep_state_req = (state_q == SwRead) && (sel_q == TBL_STATE);
  assign sweep_trans_req = (state_q == SwRead) && (sel_q == TBL_TRANS);
  assign sweep_dir_req = (state_q == SwRead) && (sel_q == TBL_DIR);
  assign sweep_chunk_req = (state_q == SwChunk);

  assign sweep_ack = (state_ack_i && own_state == OwnSweep) ||
                     (trans_ack_i && own_trans == OwnSweep) ||
                     (dir_ack_i && own_dir == OwnSweep) ||
                     (chunk_ack_i && own_chunk == OwnSweep);

  // A granted read keeps its port until the acknowledge, so a cancel may leave a read state
  // only while the sweep holds no port.
  logic sweep_owns;
  logic stop;

  assign sweep_owns = (own_state == OwnSweep) || (own_trans == OwnSweep) ||
                      (own_dir == OwnSweep) || (own_chunk == OwnSweep);
  assign stop = cancel_q || cancel_i;

  // RECORDS
  logic              entry_valid;
  logic [RecW-1:0]   entry_rec;
  logic [RecW-1:0]   chunk_rec;
  logic [5:0]        dir_chunks_m1;

  always_comb begin
    entry_valid = 1'b0;
    entry_rec = '0;
    case (sel_q)
      TBL_STATE: begin
        entry_valid = state_data_i.valid;
        entry_rec = {REC_STATE, index_q[IdW-1:0], state_data_i.count, 1'b0, state_data_i.vec};
      end
      TBL_TRANS: begin
        entry_valid = trans_data_i.valid;
        entry_rec = {REC_TRANS, index_q, trans_data_i.from_id, trans_data_i.to_id,
                     trans_data_i.forbidden, trans_data_i.required, 39'd0, trans_data_i.count};
      end
      TBL_DIR: begin
        entry_valid = dir_data_i.valid;
        entry_rec = {REC_DIR, index_q[DirIdxW-1:0], dir_data_i.signature, dir_data_i.head,
                     dir_data_i.length_m1, dir_data_i.runaway, dir_data_i.count};
      end
      default: begin
        entry_valid = 1'b0;
        entry_rec = '0;
      end
    endcase
  end

  assign chunk_rec = {REC_CHUNK, dir_index_q, chunk_q, chunk_data_i.next, 26'd0, chunk_data_i.tokens};
  assign dir_chunks_m1 = dir_data_i.length_m1[7:2];

  // SEQUENCE
  logic last_index;

  always_comb begin
    case (sel_q)
      TBL_STATE: last_index = (index_q[IdW-1:0] == OverflowId);
      TBL_TRANS: last_index = (index_q[TransIdxW-1:0] == TransLast);
      default:   last_index = (index_q[DirIdxW-1:0] == DirLast);
    endcase
  end

  function automatic logic [12:0] next_index(tbl_sel_e sel, logic [12:0] index);
    if (sel == TBL_STATE && index[IdW-1:0] == StateLast) begin
      return 13'(OverflowId);
    end
    return index + 13'd1;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= SwIdle;
      sel_q <= TBL_STATE;
      index_q <= '0;
      chunk_q <= '0;
      chunks_left_q <= '0;
      dir_index_q <= '0;
      rec_q <= '0;
      after_emit_chunk_q <= 1'b0;
      cancel_q <= 1'b0;
      cancelled_q <= 1'b0;
      records_q <= '0;
    end else begin
      if (cancel_i && state_q != SwIdle) begin
        cancel_q <= 1'b1;
      end

      case (state_q)
        // Chunks are swept with their directory entries, so a start for the chunk table is
        // ignored. The register file never gives one.
        SwIdle: begin
          if (start_i && sel_i != TBL_CHUNK) begin
            state_q <= SwRead;
            sel_q <= sel_i;
            index_q <= '0;
            cancel_q <= 1'b0;
            cancelled_q <= 1'b0;
            records_q <= '0;
          end
        end

        SwRead: begin
          if (sweep_ack) begin
            if (stop || (!entry_valid && last_index)) begin
              state_q <= SwDone;
            end else if (entry_valid) begin
              rec_q <= entry_rec;
              state_q <= SwEmit;
              after_emit_chunk_q <= (sel_q == TBL_DIR);
              dir_index_q <= index_q[DirIdxW-1:0];
              chunk_q <= dir_data_i.head;
              chunks_left_q <= 7'(dir_chunks_m1) + 7'd1;
            end else begin
              index_q <= next_index(sel_q, index_q);
            end
          end else if (stop && !sweep_owns) begin
            state_q <= SwDone;
          end
        end

        SwChunk: begin
          if (sweep_ack) begin
            if (stop) begin
              state_q <= SwDone;
            end else begin
              rec_q <= chunk_rec;
              state_q <= SwEmit;
              after_emit_chunk_q <= (chunks_left_q > 7'd1);
              chunks_left_q <= chunks_left_q - 7'd1;
              chunk_q <= chunk_data_i.next;
            end
          end else if (stop && !sweep_owns) begin
            state_q <= SwDone;
          end
        end

        SwEmit: begin
          if (rec_ready_i) begin
            records_q <= records_q + 32'd1;
            if (cancel_q || cancel_i) begin
              state_q <= SwDone;
            end else if (after_emit_chunk_q) begin
              state_q <= SwChunk;
            end else if (last_index) begin
              state_q <= SwDone;
            end else begin
              state_q <= SwRead;
              index_q <= next_index(sel_q, index_q);
            end
          end
        end

        SwDone: begin
          state_q <= SwIdle;
          cancelled_q <= cancel_q || cancel_i;
        end

        default: state_q <= SwIdle;
      endcase
    end
  end

  assign rec_valid_o = (state_q == SwEmit);
  assign rec_o = rec_q;
  assign busy_o = (state_q != SwIdle);
  assign done_pulse_o = (state_q == SwDone);
  assign cancelled_o = cancelled_q;
  assign records_o = records_q;

  // ASSERTIONS
  `GZ_ASSERT(a_state_req_held, state_req_o && !state_ack_i |=> state_req_o && $stable(state_index_o))
  `GZ_ASSERT(a_trans_req_held, trans_req_o && !trans_ack_i |=> trans_req_o && $stable(trans_index_o))
  `GZ_ASSERT(a_dir_req_held, dir_req_o && !dir_ack_i |=> dir_req_o && $stable(dir_index_o))
  `GZ_ASSERT(a_chunk_req_held, chunk_req_o && !chunk_ack_i |=> chunk_req_o && $stable(chunk_index_o))
  `GZ_ASSERT(a_rec_stable, rec_valid_o && !rec_ready_i |=> rec_valid_o && $stable(rec_o))
  `GZ_ASSERT(a_no_start_busy, start_i |-> !busy_o)
  `GZ_ASSERT(a_no_chunk_table, sel_q != TBL_CHUNK)
  `GZ_ASSERT(a_owns_in_read, sweep_owns |-> state_q == SwRead || state_q == SwChunk)

  // the port waited on is always requested
  `GZ_ASSERT(a_state_requested, state_q == SwRead && sel_q == TBL_STATE |-> state_req_o)
  `GZ_ASSERT(a_trans_requested, state_q == SwRead && sel_q == TBL_TRANS |-> trans_req_o)
  `GZ_ASSERT(a_dir_requested, state_q == SwRead && sel_q == TBL_DIR |-> dir_req_o)
  `GZ_ASSERT(a_chunk_requested, state_q == SwChunk |-> chunk_req_o)

  // cancel progress
  `GZ_ASSERT(a_cancel_unowned,
             (state_q == SwRead || state_q == SwChunk) && stop && !sweep_owns |=> state_q == SwDone)
  `GZ_ASSERT(a_cancel_at_ack,
             (state_q == SwRead || state_q == SwChunk) && stop && sweep_ack |=> state_q == SwDone)
  `GZ_ASSERT(a_cancel_at_take, rec_valid_o && rec_ready_i && stop |=> state_q == SwDone)
  `GZ_ASSERT(a_done_to_idle, state_q == SwDone |=> state_q == SwIdle)

endmodule
