// Indirect table read requests, TBL_STATUS and TBL_DATA.
module gz_regs_tbl
  import gz_pkg::*;
#(
    localparam int unsigned TblIndexW = 13
) (
    input logic clk_i,
    input logic rst_ni,

    // request from the register file
    input  tbl_sel_e                          table_i,          // TBL_CTRL.table
    input  logic        [TblIndexW-1:0]       index_i,          // TBL_INDEX
    input  logic                              read_i,           // TBL_READ while not busy
    input  logic                              preload_start_i,  // PRELOAD accepted
    input  logic                              pre_busy_i,
    input  logic                              pre_done_i,
    input  pre_status_e                       pre_status_i,
    output logic                              busy_o,
    output logic                              done_pulse_o,
    output logic        [         31:0]       status_o,
    output logic        [          7:0][31:0] data_o,

    // table read ports
    output logic                         state_rd_req_o,
    output logic         [      IdW-1:0] state_rd_index_o,
    input  logic                         state_rd_ack_i,
    input  state_entry_t                 state_rd_data_i,
    output logic                         trans_rd_req_o,
    output logic         [TransIdxW-1:0] trans_rd_index_o,
    input  logic                         trans_rd_ack_i,
    input  trans_entry_t                 trans_rd_data_i,
    output logic                         dir_rd_req_o,
    output logic         [  DirIdxW-1:0] dir_rd_index_o,
    input  logic                         dir_rd_ack_i,
    input  dir_entry_t                   dir_rd_data_i,
    output logic                         chunk_rd_req_o,
    output logic         [   ChunkW-1:0] chunk_rd_index_o,
    input  logic                         chunk_rd_ack_i,
    input  chunk_entry_t                 chunk_rd_data_i
);

  `include "gz_assert.svh"

  // error codes
  localparam logic [1:0] CodeRange = 2'd1;
  localparam logic [1:0] CodeDictFull = 2'd2;
  localparam logic [1:0] CodeTransFull = 2'd3;

  // last valid index of each table
  localparam logic [TblIndexW-1:0] StateLast = TblIndexW'(DictEntries + DictStash - 1);
  localparam logic [TblIndexW-1:0] TransLast = TblIndexW'(TransEntries + TransStash - 1);
  localparam logic [TblIndexW-1:0] DirLast = TblIndexW'(DirEntries + DirStash - 1);
  localparam logic [TblIndexW-1:0] ChunkLast = TblIndexW'(PoolChunks - 1);

  logic                           rd_busy_q;
  tbl_sel_e                       rd_table_q;
  logic     [TblIndexW-1:0]       rd_index_q;
  logic                           done_q;
  logic                           error_q;
  logic     [          1:0]       code_q;
  logic     [          7:0][31:0] data_q;

  logic                           in_range;
  logic                           start;
  logic                           range_err;
  logic                           rd_ack;
  logic     [          7:0][31:0] entry_words;

  // INDEX CHECK
  always_comb begin
    case (table_i)
      TBL_STATE: in_range = index_i <= StateLast || index_i == TblIndexW'(OverflowId);
      TBL_TRANS: in_range = index_i <= TransLast;
      TBL_DIR:   in_range = index_i <= DirLast;
      default:   in_range = index_i <= ChunkLast;
    endcase
  end

  assign start = read_i && in_range;
  assign range_err = read_i && !in_range;

  // A preload still reporting done keeps the table busy for that cycle, so a
  // new read never meets the preload result at one edge.
  assign busy_o = rd_busy_q || pre_busy_i || pre_done_i;

  // REQUEST
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_busy_q  <= 1'b0;
      rd_table_q <= TBL_STATE;
      rd_index_q <= '0;
    end else if (start) begin
      rd_busy_q  <= 1'b1;
      rd_table_q <= table_i;
      rd_index_q <= index_i;
    end else if (rd_ack) begin
      rd_busy_q <= 1'b0;
    end
  end

  assign state_rd_req_o = rd_busy_q && rd_table_q == TBL_STATE;
  assign trans_rd_req_o = rd_busy_q && rd_table_q == TBL_TRANS;
  assign dir_rd_req_o = rd_busy_q && rd_table_q == TBL_DIR;
  assign chunk_rd_req_o = rd_busy_q && rd_table_q == TBL_CHUNK;
  assign state_rd_index_o = rd_index_q[IdW-1:0];
  assign trans_rd_index_o = rd_index_q[TransIdxW-1:0];
  assign dir_rd_index_o = rd_index_q[DirIdxW-1:0];
  assign chunk_rd_index_o = rd_index_q[ChunkW-1:0];

  assign rd_ack = (state_rd_req_o && state_rd_ack_i) ||
      (trans_rd_req_o && trans_rd_ack_i) ||
      (dir_rd_req_o && dir_rd_ack_i) ||
      (chunk_rd_req_o && chunk_rd_ack_i);

  // ENTRY LAYOUT
  // An invalid entry reads as zero in every word.
  always_comb begin
    entry_words = '0;
    case (rd_table_q)
      TBL_STATE: if (state_rd_data_i.valid) begin
        entry_words[0] = state_rd_data_i.vec[31:0];
        entry_words[1] = state_rd_data_i.vec[63:32];
        entry_words[2] = state_rd_data_i.count[31:0];
        entry_words[3][15:0] = state_rd_data_i.count[47:32];
        entry_words[4][0] = state_rd_data_i.valid;
      end
      TBL_TRANS: if (trans_rd_data_i.valid) begin
        entry_words[0][IdW-1:0] = trans_rd_data_i.from_id;
        entry_words[0][16+:IdW] = trans_rd_data_i.to_id;
        entry_words[1][0] = trans_rd_data_i.forbidden;
        entry_words[1][1] = trans_rd_data_i.required;
        entry_words[1][31] = trans_rd_data_i.valid;
        entry_words[2] = trans_rd_data_i.count[31:0];
        entry_words[3][15:0] = trans_rd_data_i.count[47:32];
      end
      TBL_DIR: if (dir_rd_data_i.valid) begin
        entry_words[0] = dir_rd_data_i.signature[31:0];
        entry_words[1][SigW-33:0] = dir_rd_data_i.signature[SigW-1:32];
        entry_words[2][ChunkW-1:0] = dir_rd_data_i.head;
        entry_words[2][23:16] = dir_rd_data_i.length_m1;
        entry_words[2][30] = dir_rd_data_i.runaway;
        entry_words[2][31] = dir_rd_data_i.valid;
        entry_words[3] = dir_rd_data_i.count[31:0];
        entry_words[4][15:0] = dir_rd_data_i.count[47:32];
      end
      default: begin
        entry_words[0] = {chunk_rd_data_i.tokens[1], chunk_rd_data_i.tokens[0]};
        entry_words[1] = {chunk_rd_data_i.tokens[3], chunk_rd_data_i.tokens[2]};
        entry_words[2][ChunkW-1:0] = chunk_rd_data_i.next;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_q <= '0;
    end else if (rd_ack) begin
      data_q <= entry_words;
    end
  end

  // STATUS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q  <= 1'b0;
      error_q <= 1'b0;
      code_q  <= '0;
    end else if (start || preload_start_i) begin
      done_q  <= 1'b0;
      error_q <= 1'b0;
      code_q  <= '0;
    end else if (range_err) begin
      done_q  <= 1'b1;
      error_q <= 1'b1;
      code_q  <= CodeRange;
    end else if (rd_ack) begin
      done_q <= 1'b1;
    end else if (pre_done_i) begin
      done_q <= 1'b1;
      case (pre_status_i)
        PRE_DICT_FULL: begin
          error_q <= 1'b1;
          code_q  <= CodeDictFull;
        end
        PRE_TRANS_FULL: begin
          error_q <= 1'b1;
          code_q  <= CodeTransFull;
        end
        default: ;
      endcase
    end
  end

  assign status_o = {26'd0, code_q, 1'b0, error_q, done_q, busy_o};
  assign data_o = data_q;
  assign done_pulse_o = rd_ack || range_err || pre_done_i;

  // ASSERTIONS
  logic [3:0] reqs;
  logic [3:0] acks;

  assign reqs = {state_rd_req_o, trans_rd_req_o, dir_rd_req_o, chunk_rd_req_o};
  assign acks = {state_rd_ack_i, trans_rd_ack_i, dir_rd_ack_i, chunk_rd_ack_i};

  `GZ_ASSERT(a_one_req, $onehot0(reqs))
  `GZ_ASSERT(a_ack_with_req, (acks & ~reqs) == '0)
  `GZ_ASSERT(a_req_held, rd_busy_q && !rd_ack |=> rd_busy_q && $stable(rd_table_q) && $stable
                         (rd_index_q))
  `GZ_ASSERT(a_read_when_free, read_i |-> !busy_o)
  `GZ_ASSERT(a_no_read_with_preload, !(rd_busy_q && (pre_busy_i || pre_done_i)))
  `GZ_ASSERT(a_one_start, !(read_i && preload_start_i))
  `GZ_ASSERT_KNOWN_IF(a_req_known, reqs, 1'b1)

  `GZ_COVER(c_range_err, range_err)
  `GZ_COVER(c_read_done, rd_ack)

endmodule
