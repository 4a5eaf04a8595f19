// Compressor step: block detection over the symbol window, token count, cut and signature.
module gz_comp_core
  import gz_pkg::*;
  import gz_comp_pkg::*;
#(
    parameter int unsigned SigBits = SigW
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [3:0] max_depth_i,  // 2 to 8
    input comp_evt_t evt_i,  // stage 6
    // queue commands
    output logic put_en_o,  // write entry at tail minus put_offset, tail follows it
    output logic [2:0] put_offset_o,
    output ent_t put_entry_o,
    output logic fix_en_o,  // final repeats into the block entry
    output logic [2:0] fix_offset_o,  // block entry is at tail minus one minus fix_offset
    output logic [RunW-1:0] fix_payload_o,
    output logic rewind_en_o,
    output logic [2:0] rewind_o,
    output logic [3:0] pending_o,  // entries at the tail that may still change
    output txn_close_t close_o,  // stage 8
    output logic cut_o,
    output logic empty_o,
    output logic abandon_o,
    output logic busy_o
);

  `include "gz_assert.svh"

  localparam int unsigned RotAmount = SigRot % SigBits;
  localparam logic [TokCountW-1:0] TokLimit = TokCountW'(MaxTxnTokens);
  localparam logic [SigW-1:0] SigMask = SigW'((64'd1 << SigBits) - 64'd1);

  // STEP STATE
  sym_t [MaxDepth-1:0] win_q;  // newest first
  logic [MaxDepth-1:0] two_tokens_q;  // symbol takes two tokens
  logic [3:0] region_len_q;  // region symbols in the window
  logic [MaxDepth:MinDepth][3:0] match_len_q;  // trailing matches against depth d back
  logic block_q;
  logic [3:0] depth_q;
  logic [2:0] phase_q;
  logic [RepW-1:0] repeats_q;
  logic [TokCountW-1:0] tokens_q;
  logic [SigBits-1:0] sig_q;
  logic active_q;
  logic first_q;
  logic [3:0] pending_q;
  txn_close_t close_q;
  txn_close_t close_out_q;

  sym_t sym;
  logic sym_two_tokens;
  logic sym_in;
  logic [MaxDepth:MinDepth] match;
  logic [MaxDepth:MinDepth] detect;
  logic [MaxDepth:MinDepth] detect_first;
  logic [3:0] detect_depth;
  logic any_detect;
  logic block_match;
  logic block_last;
  logic step_lit;
  logic step_found;
  logic step_partial;
  logic step_repeat;
  logic step_miss;
  logic grow;
  logic over;
  logic cut;
  logic commit;
  logic limit;
  logic ending;
  logic txn_empty;  // no symbol stored, so the count stays zero
  logic [MaxDepth-1:0][TokCountW-1:0] pending_tokens;  // tokens of the newest j window symbols
  logic [TokCountW-1:0] tokens_grow;
  logic [TokCountW-1:0] tokens_found;
  logic [TokCountW-1:0] tokens_repeat;
  logic [TokCountW-1:0] tokens_d;
  logic [SigBits-1:0] sig_rot;
  logic [SigBits-1:0] sig_next;
  logic [SigBits-1:0] sig_d;
  logic [SigBits-1:0] mix;
  logic [3:0] pending_literal;
  logic [3:0] max_depth_m1;
  txn_close_t close_d;

  assign sym = evt_i.sym;
  assign sym_two_tokens = (sym.len_m1 != '0);
  assign sym_in = evt_i.sym_valid && active_q;
  assign max_depth_m1 = max_depth_i - 4'd1;

  // WINDOW COMPARE
  always_comb begin
    for (int d = MinDepth; d <= MaxDepth; d++) begin
      match[d]  = (sym == win_q[d-1]) && (region_len_q >= 4'(d));
      detect[d] = !block_q && (4'(d) <= max_depth_i) && (match_len_q[d] == 4'(d - 1)) && match[d];
    end
  end

  // shortest depth first
  always_comb begin
    detect_first = '0;
    detect_depth = '0;
    for (int d = MaxDepth; d >= MinDepth; d--) begin
      if (detect[d]) begin
        detect_first = '0;
        detect_first[d] = 1'b1;
        detect_depth = 4'(d);
      end
    end
  end

  assign any_detect = |detect;

  always_comb begin
    block_match = 1'b0;
    for (int d = MinDepth; d <= MaxDepth; d++) begin
      if (depth_q == 4'(d)) block_match = match[d];
    end
  end

  assign block_last = ({1'b0, phase_q} == depth_q - 4'd1);

  // STEP KIND
  assign step_lit = !block_q && !any_detect;
  assign step_found = !block_q && any_detect;
  assign step_partial = block_q && block_match && !block_last;
  assign step_repeat = block_q && block_match && block_last;
  assign step_miss = block_q && !block_match;
  assign grow = step_lit || step_partial || step_miss;
  assign limit = step_repeat && (repeats_q == RepMax - 1'b1);

  // CUT
  // Only a growing step can pass the limit, so the check needs no adder.
  assign over = sym_two_tokens ? (tokens_q >= TokLimit - 1'b1) : (tokens_q >= TokLimit);
  assign cut = sym_in && grow && over;
  assign commit = sym_in && !cut;
  assign txn_empty = !commit && (tokens_q == '0);
  assign ending = cut || (active_q && (evt_i.close || evt_i.abandon));

  // TOKEN COUNT
  always_comb begin
    for (int j = 0; j < MaxDepth; j++) begin
      logic [TokCountW-1:0] sum;
      sum = TokCountW'(j);
      for (int i = 0; i < j; i++) sum = sum + TokCountW'(two_tokens_q[i]);
      pending_tokens[j] = sum;
    end
  end

  always_comb begin
    tokens_found  = '0;
    tokens_repeat = '0;
    for (int d = MinDepth; d <= MaxDepth; d++) begin
      if (detect_first[d]) tokens_found = tokens_q + TokCountW'(1) - pending_tokens[d-1];
      if (depth_q == 4'(d)) tokens_repeat = tokens_q - pending_tokens[d-1];
    end
  end

  assign tokens_grow = tokens_q + TokCountW'(1) + TokCountW'(sym_two_tokens);

  always_comb begin
    tokens_d = tokens_q;
    if (commit) begin
      if (step_found) tokens_d = tokens_found;
      else if (step_repeat) tokens_d = tokens_repeat;
      else tokens_d = tokens_grow;
    end
  end

  // SIGNATURE
  assign mix = SigBits'(sig_mix(sym));

  always_comb begin
    for (int i = 0; i < SigBits; i++) sig_rot[(i+RotAmount)%SigBits] = sig_q[i];
  end

  // The sum is built as two halves, the upper one for both carries, because
  // synthesis makes a whole 44-bit sum here a ripple chain that misses the clock.
  if (SigBits > 1) begin : g_sig_halves
    localparam int unsigned LowW = SigBits / 2;
    localparam int unsigned HighW = SigBits - LowW;

    logic [LowW:0] sum_low;
    logic [HighW-1:0] sum_high;
    logic [HighW-1:0] sum_high_carry;

    assign sum_low = {1'b0, sig_rot[LowW-1:0]} + {1'b0, mix[LowW-1:0]};
    assign sum_high = sig_rot[SigBits-1:LowW] + mix[SigBits-1:LowW];
    assign sum_high_carry = sig_rot[SigBits-1:LowW] + mix[SigBits-1:LowW] + HighW'(1);
    assign sig_next = {sum_low[LowW] ? sum_high_carry : sum_high, sum_low[LowW-1:0]};
  end else begin : g_sig_whole
    assign sig_next = sig_rot + mix;
  end
  assign sig_d = commit ? sig_next : sig_q;

  // QUEUE COMMANDS
  always_comb begin
    put_en_o = 1'b0;
    put_offset_o = '0;
    put_entry_o = '{kind: ENT_LIT, first: first_q, payload: sym.len_m1, id: sym.id};
    if (commit && grow) begin
      put_en_o = 1'b1;
    end else if (commit && step_found) begin
      put_en_o = 1'b1;
      put_offset_o = 3'(detect_depth - 4'd1);
      put_entry_o = '{
          kind: ENT_BLK,
          first: 1'b0,
          payload: {3'(detect_depth - 4'd1), RepW'(1)},
          id: '0
      };
    end else if (active_q && evt_i.abandon) begin
      put_en_o = 1'b1;
      put_entry_o = '{kind: ENT_ABANDON, first: 1'b0, payload: '0, id: '0};
    end
  end

  assign fix_en_o = block_q && ((commit && (step_miss || limit)) || ending);
  assign fix_offset_o = phase_q;
  assign fix_payload_o = {
    3'(depth_q - 4'd1), (commit && step_repeat) ? repeats_q + 1'b1 : repeats_q
  };
  assign rewind_en_o = commit && step_repeat;
  assign rewind_o = phase_q;
  assign pending_o = pending_q;

  assign pending_literal = (pending_q < max_depth_m1) ? pending_q + 4'd1 : max_depth_m1;

  // CLOSE RECORD
  always_comb begin
    close_d = '0;
    if (cut) begin
      close_d.valid = 1'b1;
      close_d.runaway = 1'b1;
      close_d.tokens = tokens_q;
      close_d.signature = SigW'(sig_q);
    end else if (active_q && evt_i.close && !txn_empty) begin
      close_d.valid = 1'b1;
      close_d.tokens = tokens_d;
      close_d.signature = SigW'(sig_d);
    end
  end

  assign cut_o = cut;
  assign empty_o = active_q && evt_i.close && !cut && txn_empty;
  assign abandon_o = active_q && evt_i.abandon;

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_q <= '0;
      two_tokens_q <= '0;
      region_len_q <= '0;
      match_len_q <= '0;
      block_q <= 1'b0;
      depth_q <= 4'(MinDepth);
      phase_q <= '0;
      repeats_q <= '0;
      tokens_q <= '0;
      sig_q <= '0;
      active_q <= 1'b0;
      first_q <= 1'b0;
      pending_q <= '0;
      close_q <= '0;
      close_out_q <= '0;
    end else begin
      close_q <= close_d;
      close_out_q <= close_q;
      tokens_q <= tokens_d;
      sig_q <= sig_d;
      if (evt_i.open) begin
        region_len_q <= '0;
        match_len_q <= '0;
        block_q <= 1'b0;
        tokens_q <= '0;
        sig_q <= '0;
        active_q <= 1'b1;
        first_q <= 1'b1;
        pending_q <= '0;
      end else begin
        if (commit) begin
          win_q <= {win_q[MaxDepth-2:0], sym};
          two_tokens_q <= {two_tokens_q[MaxDepth-2:0], sym_two_tokens};
          if (grow) first_q <= 1'b0;
          for (int d = MinDepth; d <= MaxDepth; d++) begin
            if (!step_lit || !match[d]) match_len_q[d] <= '0;
            else if (match_len_q[d] != 4'(MaxDepth)) match_len_q[d] <= match_len_q[d] + 4'd1;
          end
          if (step_miss) begin
            region_len_q <= 4'd1;
          end else if (limit) begin
            region_len_q <= '0;
          end else if (region_len_q != 4'(MaxDepth)) begin
            region_len_q <= region_len_q + 4'd1;
          end
          if (step_found) begin
            block_q   <= 1'b1;
            depth_q   <= detect_depth;
            phase_q   <= '0;
            repeats_q <= RepW'(1);
          end else if (step_partial) begin
            phase_q <= phase_q + 3'd1;
          end else if (step_repeat) begin
            phase_q   <= '0;
            repeats_q <= repeats_q + 1'b1;
            if (limit) block_q <= 1'b0;
          end else if (step_miss) begin
            block_q <= 1'b0;
          end
        end
        if (ending) begin
          active_q  <= 1'b0;
          block_q   <= 1'b0;
          pending_q <= '0;
        end else if (commit) begin
          if (step_lit) pending_q <= pending_literal;
          else if (step_partial) pending_q <= pending_q + 4'd1;
          else if (limit) pending_q <= '0;
          else pending_q <= 4'd1;
        end
      end
    end
  end

  assign close_o = close_out_q;
  assign busy_o  = active_q || close_q.valid || close_out_q.valid;

  // ASSERTIONS
  `GZ_ASSERT(a_tok_limit, tokens_q <= TokLimit)
  `GZ_ASSERT(a_close_tokens,
             close_out_q.valid |-> close_out_q.tokens != '0 && close_out_q.tokens <= TokLimit)
  `GZ_ASSERT(a_sig_upper_zero, close_out_q.valid |-> (close_out_q.signature & ~SigMask) == '0)
  `GZ_ASSERT(a_close_step, close_q.valid |=> close_out_q.valid && close_out_q == $past(close_q))
  `GZ_ASSERT(a_pend_bound, pending_q <= 4'(MaxDepth))
  `GZ_ASSERT(
      a_phase_bound,
      block_q |-> {1'b0, phase_q} < depth_q && depth_q >= 4'(MinDepth) && depth_q <= 4'(MaxDepth))
  `GZ_ASSERT(a_block_pending, block_q |-> pending_q == 4'({1'b0, phase_q} + 4'd1))
  `GZ_ASSERT(a_detect_pending, commit && step_found |-> pending_q >= detect_depth - 4'd1)
  `GZ_ASSERT(a_sym_in_txn, evt_i.sym_valid && !active_q |-> !evt_i.open)
  `GZ_ASSERT(a_rep_range, block_q |-> repeats_q != '0 && repeats_q != RepMax)
  `GZ_ASSERT_MUTEX(a_cut_close, cut_o, empty_o)
  `GZ_ASSERT_INIT(a_sig_bits, SigBits >= 1 && SigBits <= SigW)

endmodule
