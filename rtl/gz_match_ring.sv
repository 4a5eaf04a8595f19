// Token ring: write buffer, two interleaved word banks and the engine read port.
module gz_match_ring
  import gz_pkg::*;
  import gz_match_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,
    input logic tok_valid_i,
    input logic [TokW-1:0] tok_i,
    input logic tok_first_i,
    input logic [PosW-1:0] tail_i,  // oldest position still needed
    output logic [PosW-1:0] recv_o,  // next token position
    output logic [(1<<SeqW)-1:0] lost_o,  // per transaction, a token was discarded before its decision
    input logic decided_i,  // the decision of transaction seq_i was made
    input logic [SeqW-1:0] decided_seq_i,
    input logic rd_req_i,
    input logic [PosW-1:0] rd_pos_i,
    output logic rd_gnt_o,
    output logic [3:0][TokW-1:0] rd_tokens_o,  // cycle after the grant
    output logic busy_o  // a word write is pending
);

  `include "gz_assert.svh"

  localparam int unsigned WordNumW = PosW - 3;
  localparam int unsigned BankAddrW = RingWordW - 1;

  logic [PosW-1:0] recv_q;
  logic [SeqW-1:0] seq_q;
  logic [(1<<SeqW)-1:0] lost_q;
  logic [(1<<SeqW)-1:0] open_q;  // first token in, decision not made
  logic [(1<<SeqW)-1:0] early_q;  // decision made, first token not in
  logic [TokPerWord-1:0][TokW-1:0] buf_q;
  logic wb_valid_q;
  logic [RingWordW-1:0] wb_word_q;
  logic [TokPerWord-1:0][TokW-1:0] wb_data_q;

  // ACCEPTANCE
  // A token is kept only when the whole ring word it lands in is free, so a
  // word written back never overwrites tokens of a job still waiting.
  // The test splits both positions at the ring size instead of forming the
  // 32-bit distance, whose carry chain held up the word write. The tail is
  // near when its upper part equals that of the word end, or the one below
  // it, and its lower part lies on the matching side.
  localparam int unsigned RingW = $clog2(RingTokens);
  localparam int unsigned RingHighW = PosW - RingW;

  logic [PosW-1:0] word_end;
  logic [RingHighW-1:0] word_end_below;
  logic [RingHighW-1:0] tail_high;
  logic [RingW-1:0] tail_low;
  logic accept;
  logic word_done;

  assign word_end = {recv_q[PosW-1:3], 3'b000} + PosW'(TokPerWord);
  assign word_end_below = word_end[PosW-1:RingW] - RingHighW'(1);
  assign tail_high = tail_i[PosW-1:RingW];
  assign tail_low = tail_i[RingW-1:0];
  assign accept = ((tail_high == word_end[PosW-1:RingW]) && (tail_low <= word_end[RingW-1:0]))
                  || ((tail_high == word_end_below) && (tail_low >= word_end[RingW-1:0]));
  assign word_done = tok_valid_i && accept && (recv_q[2:0] == 3'd7);

  // TRANSACTION ORDER
  // Tokens trail their close by up to 16 cycles, so a decision can come
  // before the first token of its transaction. A lost flag therefore counts
  // only between the first token and the decision. A transaction decided
  // first needs no flag, because its job holds the tail at or before its
  // start and every later token is kept. Refused tokens of a dropped
  // transaction then never reach the decision eight transactions later.
  logic [SeqW-1:0] seq_next;
  logic first_decided;

  assign seq_next = seq_q + SeqW'(1);
  assign first_decided = early_q[seq_next] || (decided_i && (decided_seq_i == seq_next));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recv_q  <= '0;
      seq_q   <= '1;
      lost_q  <= '0;
      open_q  <= '0;
      early_q <= '0;
    end else if (clear_i) begin
      recv_q  <= '0;
      seq_q   <= '1;
      lost_q  <= '0;
      open_q  <= '0;
      early_q <= '0;
    end else begin
      if (decided_i) begin
        open_q[decided_seq_i]  <= 1'b0;
        early_q[decided_seq_i] <= !open_q[decided_seq_i];
      end
      if (tok_valid_i) begin
        recv_q <= recv_q + PosW'(1);
        if (tok_first_i) begin
          seq_q <= seq_next;
          lost_q[seq_next] <= !accept;
          open_q[seq_next] <= !first_decided;
          // also clears the early flag that a decision in this cycle sets
          early_q[seq_next] <= 1'b0;
        end else if (!accept) begin
          lost_q[seq_q] <= 1'b1;
        end
      end
    end
  end

  // WRITE BUFFER
  always_ff @(posedge clk_i) begin
    if (tok_valid_i && accept) begin
      buf_q[recv_q[2:0]] <= tok_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_valid_q <= 1'b0;
      wb_word_q  <= '0;
    end else if (clear_i) begin
      wb_valid_q <= 1'b0;
    end else begin
      wb_valid_q <= word_done;
      if (word_done) begin
        wb_word_q <= recv_q[RingWordW+2:3];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (word_done) begin
      wb_data_q <= buf_q;
      wb_data_q[7] <= tok_i;
    end
  end

  // WORD BANKS
  // Even ring words sit in bank 0 and odd words in bank 1, so the two words
  // that hold any four consecutive tokens are read in one cycle.
  logic [WordNumW-1:0] rd_word;
  logic rd_fire;
  logic [1:0] bank_req;
  logic [1:0] bank_we;
  logic [1:0][BankAddrW-1:0] bank_addr;
  logic [1:0][TokPerWord*TokW-1:0] bank_rdata;

  assign rd_word  = rd_pos_i[PosW-1:3];
  assign rd_gnt_o = !wb_valid_q;
  assign rd_fire  = rd_req_i && rd_gnt_o;

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      bank_we[b]  = wb_valid_q && (wb_word_q[0] == b[0]);
      bank_req[b] = bank_we[b] || rd_fire;
    end
    if (wb_valid_q) begin
      bank_addr[0] = wb_word_q[RingWordW-1:1];
      bank_addr[1] = wb_word_q[RingWordW-1:1];
    end else begin
      bank_addr[1] = rd_word[RingWordW-1:1];
      bank_addr[0] = rd_word[RingWordW-1:1] + BankAddrW'(rd_word[0]);
    end
  end

  for (genvar b = 0; b < 2; b++) begin : g_bank
    gz_ram_1p #(
        .Depth(RingWords / 2),
        .Width(TokPerWord * TokW)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (bank_req[b]),
        .we_i   (bank_we[b]),
        .addr_i (bank_addr[b]),
        .wdata_i(wb_data_q),
        .rdata_o(bank_rdata[b])
    );
  end

  // READ ALIGNMENT
  // Words still in the write buffer are taken from a snapshot made at the grant.
  logic rd_odd_q;
  logic [2:0] rd_offset_q;
  logic [1:0] rd_fwd_q;
  logic [TokPerWord-1:0][TokW-1:0] rd_buf_q;
  logic [1:0][TokPerWord-1:0][TokW-1:0] rd_words;
  logic [2*TokPerWord-1:0][TokW-1:0] rd_window;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_odd_q <= 1'b0;
      rd_offset_q <= '0;
      rd_fwd_q <= '0;
    end else begin
      if (rd_fire) begin
        rd_odd_q <= rd_word[0];
        rd_offset_q <= rd_pos_i[2:0];
        rd_fwd_q[0] <= (rd_word == recv_q[PosW-1:3]);
        rd_fwd_q[1] <= (rd_word + WordNumW'(1) == recv_q[PosW-1:3]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_fire) begin
      rd_buf_q <= buf_q;
    end
  end

  always_comb begin
    rd_words[0] = rd_odd_q ? bank_rdata[1] : bank_rdata[0];
    rd_words[1] = rd_odd_q ? bank_rdata[0] : bank_rdata[1];
    for (int w = 0; w < 2; w++) begin
      if (rd_fwd_q[w]) begin
        rd_words[w] = rd_buf_q;
      end
    end
    rd_window = rd_words;
    for (int t = 0; t < 4; t++) begin
      rd_tokens_o[t] = rd_window[rd_offset_q+4'(t)];
    end
  end

  assign recv_o = recv_q;
  assign lost_o = lost_q & open_q;
  assign busy_o = wb_valid_q;

  // ASSERTIONS
  `GZ_ASSERT_INIT(a_ring_split, RingTokens == (1 << RingW))
  `GZ_ASSERT(a_read_in_ring, rd_req_i |-> ((rd_pos_i - tail_i) < PosW'(RingTokens)))
  `GZ_ASSERT_MUTEX(a_one_bank_write, bank_we[0], bank_we[1])
  `GZ_ASSERT(a_order_flags, (open_q & early_q) == '0)
  `GZ_ASSERT(a_first_once, tok_valid_i && tok_first_i |-> !open_q[seq_next])
  `GZ_ASSERT(a_decide_once, decided_i |-> !early_q[decided_seq_i])

endmodule
