// Fixed delay line with reset, used to pad a source to its stage.
module gz_delay #(
    parameter int unsigned Width = 1,
    parameter int unsigned Stages = 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [Width-1:0] d_i,
    output logic [Width-1:0] q_o
);

  if (Stages == 0) begin : g_wire
    assign q_o = d_i;
  end else begin : g_regs
    logic [Stages-1:0][Width-1:0] pipe_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pipe_q <= '0;
      end else begin
        pipe_q[0] <= d_i;
        for (int i = 1; i < Stages; i++) begin
          pipe_q[i] <= pipe_q[i-1];
        end
      end
    end

    assign q_o = pipe_q[Stages-1];
  end

endmodule
