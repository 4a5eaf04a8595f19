// Token queue: pending and final compressor entries, one token out per cycle.
module gz_comp_queue
  import gz_pkg::*;
  import gz_comp_pkg::*;
#(
    parameter int unsigned Depth = 32,
    localparam int unsigned PtrW = $clog2(Depth),
    localparam int unsigned EntryCountW = PtrW + 1
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   put_en_i,
    input  logic [            2:0] put_offset_i,
    input  ent_t                   put_entry_i,
    input  logic                   fix_en_i,
    input  logic [            2:0] fix_offset_i,
    input  logic [       RunW-1:0] fix_payload_i,
    input  logic                   rewind_en_i,
    input  logic [            2:0] rewind_i,
    input  logic [            3:0] pending_i,
    output logic                   tok_valid_o,
    output logic [       TokW-1:0] tok_o,
    output logic                   tok_first_o,
    output logic                   abandon_o,
    output logic                   empty_o,
    output logic [EntryCountW-1:0] count_o
);

  `include "gz_assert.svh"

  ent_t [      Depth-1:0] mem_q;
  logic [       PtrW-1:0] wr_q;
  logic [       PtrW-1:0] rd_q;
  logic [EntryCountW-1:0] count_q;
  logic                   half_q;  // state token of the head entry sent
  logic                   tok_valid_q;
  logic [       TokW-1:0] tok_q;
  logic                   tok_first_q;
  logic                   abandon_q;

  logic [       PtrW-1:0] put_pos;
  logic [       PtrW-1:0] wr_d;
  logic [EntryCountW-1:0] count_d;
  logic [EntryCountW-1:0] final_count;
  ent_t                   head;
  logic                   head_ready;
  logic                   pop;
  logic                   half_d;
  logic                   tok_valid_d;
  logic [       TokW-1:0] tok_d;
  logic                   tok_first_d;
  logic                   abandon_d;

  // TAIL
  assign put_pos = wr_q - PtrW'(put_offset_i);

  always_comb begin
    wr_d = wr_q;
    if (put_en_i) wr_d = put_pos + PtrW'(1);
    else if (rewind_en_i) wr_d = wr_q - PtrW'(rewind_i);
  end

  always_comb begin
    count_d = count_q - EntryCountW'(pop);
    if (put_en_i) count_d = count_d + EntryCountW'(1) - EntryCountW'(put_offset_i);
    else if (rewind_en_i) count_d = count_d - EntryCountW'(rewind_i);
  end

  // Each entry's distance behind the tail comes from wr_q alone, so the late
  // offsets from the core meet only an equality compare and no subtractor.
  logic [Depth-1:0][PtrW-1:0] behind;
  logic [Depth-1:0]           put_hit;
  logic [Depth-1:0]           fix_hit;

  for (genvar i = 0; i < Depth; i++) begin : g_hit
    assign behind[i]  = wr_q - PtrW'(i);
    assign put_hit[i] = put_en_i && (behind[i] == PtrW'(put_offset_i));
    assign fix_hit[i] = fix_en_i && (behind[i] == PtrW'(fix_offset_i) + PtrW'(1));
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < Depth; i++) begin
      if (put_hit[i]) begin
        mem_q[i] <= put_entry_i;
      end else if (fix_hit[i]) begin
        mem_q[i].payload <= fix_payload_i;
      end
    end
  end

  // HEAD
  assign final_count = count_q - EntryCountW'(pending_i);
  assign head = mem_q[rd_q];
  assign head_ready = (final_count != '0);

  always_comb begin
    pop = 1'b0;
    half_d = half_q;
    tok_valid_d = 1'b0;
    tok_d = '0;
    tok_first_d = 1'b0;
    abandon_d = 1'b0;
    if (head_ready) begin
      case (head.kind)
        ENT_LIT: begin
          tok_valid_d = 1'b1;
          if (!half_q) begin
            tok_d = {TOK_STATE, 3'b000, head.id};
            tok_first_d = head.first;
            if (head.payload != '0) half_d = 1'b1;
            else pop = 1'b1;
          end else begin
            tok_d = {TOK_RUN, head.payload};
            half_d = 1'b0;
            pop = 1'b1;
          end
        end
        ENT_BLK: begin
          tok_valid_d = 1'b1;
          tok_d = {TOK_BLOCK, head.payload};
          pop = 1'b1;
        end
        default: begin
          abandon_d = 1'b1;
          pop = 1'b1;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_q <= '0;
      rd_q <= '0;
      count_q <= '0;
      half_q <= 1'b0;
      tok_valid_q <= 1'b0;
      tok_q <= '0;
      tok_first_q <= 1'b0;
      abandon_q <= 1'b0;
    end else begin
      wr_q <= wr_d;
      rd_q <= rd_q + PtrW'(pop);
      count_q <= count_d;
      half_q <= half_d;
      tok_valid_q <= tok_valid_d;
      tok_q <= tok_d;
      tok_first_q <= tok_first_d;
      abandon_q <= abandon_d;
    end
  end

  assign tok_valid_o = tok_valid_q;
  assign tok_o = tok_q;
  assign tok_first_o = tok_first_q;
  assign abandon_o = abandon_q;
  assign empty_o = (count_q == '0) && !tok_valid_q && !abandon_q;
  assign count_o = count_q;

  // ASSERTIONS
  `GZ_ASSERT(a_count_bound, count_q <= EntryCountW'(Depth))
  `GZ_ASSERT(a_pend_in_queue, EntryCountW'(pending_i) <= count_q)
  `GZ_ASSERT(a_tail_pending, put_en_i |-> EntryCountW'(put_offset_i) <= EntryCountW'(pending_i))
  `GZ_ASSERT(a_block_pending, fix_en_i |-> EntryCountW'(fix_offset_i) < EntryCountW'(pending_i))
  `GZ_ASSERT(a_rewind_pending, rewind_en_i |-> EntryCountW'(rewind_i) < EntryCountW'(pending_i))
  `GZ_ASSERT(a_no_overflow, count_d <= EntryCountW'(Depth))
  `GZ_ASSERT(a_half_lit, half_q |-> head_ready && head.kind == ENT_LIT)
  `GZ_ASSERT_MUTEX(a_tok_or_abandon, tok_valid_q, abandon_q)
  `GZ_ASSERT_KNOWN_IF(a_head_known, head, head_ready)

endmodule
