// Trace record intake against its m34 copy, both started in reset.
module miter
  import gz_pkg::*;
(
    input logic            clk_i,
    input logic            rst_ni,
    input logic            enable_i,
    input logic            stream_i,
    input logic            evt_empty_i,
    input logic            evt_data_valid_i,
    input logic [RecW-1:0] evt_data_i,
    input logic            swp_valid_i,
    input logic [RecW-1:0] swp_data_i,
    input logic [     4:0] buf_count_i,
    input logic            rec_ready_i
);

  logic            gold_pop;
  logic            gate_pop;
  logic            gold_swp_ready;
  logic            gate_swp_ready;
  logic            gold_push;
  logic            gate_push;
  logic [RecW-1:0] gold_buf_data;
  logic [RecW-1:0] gate_buf_data;
  logic            gold_rec_valid;
  logic            gate_rec_valid;
  logic [RecW-1:0] gold_rec_data;
  logic [RecW-1:0] gate_rec_data;
  logic            gold_idle;
  logic            gate_idle;

  gz_trace_intake u_gold (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .enable_i        (enable_i),
      .stream_i        (stream_i),
      .evt_pop_o       (gold_pop),
      .evt_empty_i     (evt_empty_i),
      .evt_data_valid_i(evt_data_valid_i),
      .evt_data_i      (evt_data_i),
      .swp_valid_i     (swp_valid_i),
      .swp_ready_o     (gold_swp_ready),
      .swp_data_i      (swp_data_i),
      .buf_count_i     (buf_count_i),
      .buf_push_o      (gold_push),
      .buf_data_o      (gold_buf_data),
      .rec_valid_o     (gold_rec_valid),
      .rec_ready_i     (rec_ready_i),
      .rec_data_o      (gold_rec_data),
      .idle_o          (gold_idle)
  );

  gz_trace_intake_mutant u_gate (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .enable_i        (enable_i),
      .stream_i        (stream_i),
      .evt_pop_o       (gate_pop),
      .evt_empty_i     (evt_empty_i),
      .evt_data_valid_i(evt_data_valid_i),
      .evt_data_i      (evt_data_i),
      .swp_valid_i     (swp_valid_i),
      .swp_ready_o     (gate_swp_ready),
      .swp_data_i      (swp_data_i),
      .buf_count_i     (buf_count_i),
      .buf_push_o      (gate_push),
      .buf_data_o      (gate_buf_data),
      .rec_valid_o     (gate_rec_valid),
      .rec_ready_i     (rec_ready_i),
      .rec_data_o      (gate_rec_data),
      .idle_o          (gate_idle)
  );

  // Both copies start in reset; the stream data registers have no reset, so
  // the stream data are compared while they are presented.
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_ni);
    if (started_q) begin
      assert (gold_pop == gate_pop);
      assert (gold_swp_ready == gate_swp_ready);
      assert (gold_push == gate_push);
      assert (gold_buf_data == gate_buf_data);
      assert (gold_rec_valid == gate_rec_valid);
      assert (!gold_rec_valid || gold_rec_data == gate_rec_data);
      assert (gold_idle == gate_idle);
    end
  end

endmodule
