// Token ring against its m10 copy, both started in reset.
module miter
  import gz_pkg::*;
  import gz_match_pkg::*;
(
    input logic            clk_i,
    input logic            rst_ni,
    input logic            clear_i,
    input logic            tok_valid_i,
    input logic [TokW-1:0] tok_i,
    input logic            tok_first_i,
    input logic [PosW-1:0] tail_i,
    input logic            decided_i,
    input logic [SeqW-1:0] decided_seq_i,
    input logic            rd_req_i,
    input logic [PosW-1:0] rd_pos_i
);

  logic [PosW-1:0] gold_recv;
  logic [PosW-1:0] gate_recv;
  logic [(1<<SeqW)-1:0] gold_lost;
  logic [(1<<SeqW)-1:0] gate_lost;
  logic gold_gnt;
  logic gate_gnt;
  logic gold_busy;
  logic gate_busy;

  // rd_tokens_o reads only the banks and the ring buffers, which lost_q never reaches
  /* verilator lint_off UNUSEDSIGNAL */
  logic [3:0][TokW-1:0] gold_tokens;
  logic [3:0][TokW-1:0] gate_tokens;
  /* verilator lint_on UNUSEDSIGNAL */

  gz_match_ring u_gold (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear_i),
      .tok_valid_i  (tok_valid_i),
      .tok_i        (tok_i),
      .tok_first_i  (tok_first_i),
      .tail_i       (tail_i),
      .recv_o       (gold_recv),
      .lost_o       (gold_lost),
      .decided_i    (decided_i),
      .decided_seq_i(decided_seq_i),
      .rd_req_i     (rd_req_i),
      .rd_pos_i     (rd_pos_i),
      .rd_gnt_o     (gold_gnt),
      .rd_tokens_o  (gold_tokens),
      .busy_o       (gold_busy)
  );

  gz_match_ring_mutant u_gate (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear_i),
      .tok_valid_i  (tok_valid_i),
      .tok_i        (tok_i),
      .tok_first_i  (tok_first_i),
      .tail_i       (tail_i),
      .recv_o       (gate_recv),
      .lost_o       (gate_lost),
      .decided_i    (decided_i),
      .decided_seq_i(decided_seq_i),
      .rd_req_i     (rd_req_i),
      .rd_pos_i     (rd_pos_i),
      .rd_gnt_o     (gate_gnt),
      .rd_tokens_o  (gate_tokens),
      .busy_o       (gate_busy)
  );

  // START IN RESET
  logic started_q = 1'b0;

  always @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // OUTPUTS AGREE
  always @(posedge clk_i) begin
    if (started_q) begin
      assert (gold_lost == gate_lost);
      assert (gold_recv == gate_recv);
      assert (gold_gnt == gate_gnt);
      assert (gold_busy == gate_busy);
    end
  end

endmodule
