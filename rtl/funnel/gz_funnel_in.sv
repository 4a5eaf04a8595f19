// Input ports: a two-entry skid buffer per input, its ready flop and the TAKEN counters.
module gz_funnel_in
  import gz_funnel_pkg::*;
#(
    parameter int unsigned Inputs = 8
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,

    input  logic [Inputs-1:0]           src_valid_i,
    output logic [Inputs-1:0]           src_ready_o,
    input  logic [Inputs-1:0][RecW-1:0] src_data_i,

    input  logic [Inputs-1:0]           take_en_i,  // ARMED or POST, and INPUT_EN, this cycle
    input  logic                        arm_i,
    input  logic                        clear_i,

    output logic [Inputs-1:0]           req_o,
    output logic [Inputs-1:0][RecW-1:0] head_o,
    output logic [Inputs-1:0]           head_old_o,
    input  logic [Inputs-1:0]           grant_i,

    input  logic [InputW-1:0]           taken_index_i,
    output logic [CountW-1:0]           taken_o
);

  `include "gz_assert.svh"

  // SKID BUFFERS
  // The head slot always holds the oldest record, so the merge reads it
  // straight from a flop. The tail slot only fills behind a valid head.
  logic [Inputs-1:0] push;

  for (genvar n = 0; n < Inputs; n++) begin : g_skid
    logic            head_valid_q;
    logic            tail_valid_q;
    logic            head_old_q;
    logic            tail_old_q;
    logic            ready_q;
    logic [RecW-1:0] head_q;
    logic [RecW-1:0] tail_q;

    logic            pop;
    logic            head_from_src;
    logic            head_from_tail;
    logic            tail_from_src;
    logic            head_valid_d;
    logic            tail_valid_d;
    logic            head_old_d;
    logic            tail_old_d;

    assign push[n] = src_valid_i[n] && ready_q;
    assign pop = grant_i[n];

    // SLOT MOVES
    assign head_from_src = push[n] && (!head_valid_q || (pop && !tail_valid_q));
    assign head_from_tail = pop && tail_valid_q;
    assign tail_from_src = push[n] && head_valid_q && !(pop && !tail_valid_q);

    assign head_valid_d = head_from_src || head_from_tail || (head_valid_q && !pop);
    assign tail_valid_d = tail_from_src || (tail_valid_q && !pop);

    // A record taken at this edge is new. Every record held at an ARM edge
    // becomes old.
    always_comb begin
      if (head_from_src) begin
        head_old_d = 1'b0;
      end else if (head_from_tail) begin
        head_old_d = tail_old_q || arm_i;
      end else begin
        head_old_d = head_valid_q && (head_old_q || arm_i);
      end
      if (tail_from_src) begin
        tail_old_d = 1'b0;
      end else begin
        tail_old_d = tail_valid_q && (tail_old_q || arm_i);
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        head_valid_q <= 1'b0;
        tail_valid_q <= 1'b0;
        head_old_q   <= 1'b0;
        tail_old_q   <= 1'b0;
        ready_q      <= 1'b0;
      end else begin
        head_valid_q <= head_valid_d;
        tail_valid_q <= tail_valid_d;
        head_old_q   <= head_old_d;
        tail_old_q   <= tail_old_d;
        ready_q      <= take_en_i[n] && !tail_valid_d;
      end
    end

    always_ff @(posedge clk_i) begin
      if (head_from_src) begin
        head_q <= src_data_i[n];
      end else if (head_from_tail) begin
        head_q <= tail_q;
      end
      if (tail_from_src) begin
        tail_q <= src_data_i[n];
      end
    end

    assign src_ready_o[n] = ready_q;
    assign req_o[n] = head_valid_q;
    assign head_o[n] = head_q;
    assign head_old_o[n] = head_old_q;

    // SKID CHECKS
    `GZ_ASSERT(a_pop_empty, pop |-> head_valid_q)
    `GZ_ASSERT(a_push_full, push[n] |-> !tail_valid_q)
    `GZ_ASSERT(a_ready_room, ready_q |-> !tail_valid_q)
    `GZ_ASSERT(a_tail_behind_head, tail_valid_q |-> head_valid_q)
    `GZ_ASSERT_KNOWN_IF(a_head_known, head_q, head_valid_q)
    `GZ_COVER(c_pop_full, tail_valid_q && pop)
  end

  // TAKEN COUNTERS
  // At most one input is granted an edge. The grant is registered and its
  // count goes through one shared saturating incrementer in the next cycle,
  // so the late grant never reaches the adder. Until that count is written,
  // the read takes the incremented value in its place.
  localparam logic [CountW-1:0] TakenMax = {CountW{1'b1}};

  logic [Inputs-1:0][CountW-1:0] taken_q;
  logic [Inputs-1:0]             counting_q;  // granted at the last edge, not yet counted
  logic [CountW-1:0]             counted;
  logic [CountW-1:0]             counted_next;

  always_comb begin
    counted = '0;
    for (int n = 0; n < Inputs; n++) begin
      counted |= taken_q[n] & {CountW{counting_q[n]}};
    end
  end

  assign counted_next = (counted == TakenMax) ? counted : counted + CountW'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q    <= '0;
      counting_q <= '0;
    end else if (clear_i) begin
      taken_q    <= '0;
      counting_q <= '0;
    end else begin
      for (int n = 0; n < Inputs; n++) begin
        if (counting_q[n]) begin
          taken_q[n] <= counted_next;
        end
      end
      counting_q <= grant_i;
    end
  end

  // TAKEN READ
  always_comb begin
    taken_o = '0;
    for (int n = 0; n < Inputs; n++) begin
      if (taken_index_i == InputW'(n)) begin
        taken_o = counting_q[n] ? counted_next : taken_q[n];
      end
    end
  end

  // ASSERTIONS
  `GZ_ASSERT(a_grant_onehot, $onehot0(grant_i))
  `GZ_ASSERT(a_no_take_at_arm, arm_i |-> push == '0)
  `GZ_ASSERT(a_ready_enabled, (src_ready_o & ~$past(take_en_i)) == '0)
  `GZ_ASSERT_KNOWN_IF(a_ready_known, {src_ready_o, req_o, head_old_o}, 1'b1)
  `GZ_ASSERT_KNOWN_IF(a_taken_known, taken_q, 1'b1)
  `GZ_ASSERT(a_counting_onehot, $onehot0(counting_q))

  // Checks over more than one edge name the port vectors, not the signals of
  // g_skid: Verilator 5.052 keeps one history for a local signal of every
  // iteration of a generate loop.
  for (genvar n = 0; n < Inputs; n++) begin : g_head_checks
    `GZ_ASSERT(a_head_hold, req_o[n] && !grant_i[n] |=> req_o[n] && $stable(head_o[n]))
    `GZ_ASSERT(a_old_hold, req_o[n] && !grant_i[n] && !arm_i |=> $stable(head_old_o[n]))
    `GZ_ASSERT(a_old_at_arm, req_o[n] && !grant_i[n] && arm_i |=> head_old_o[n])
  end

  for (genvar n = 0; n < Inputs; n++) begin : g_taken_checks
    `GZ_ASSERT(a_taken_hold, !clear_i && !counting_q[n] |=> $stable(taken_q[n]))
    `GZ_ASSERT(a_taken_step, !clear_i && counting_q[n] && taken_q[n] != TakenMax
               |=> taken_q[n] == $past(taken_q[n]) + CountW'(1))
    `GZ_ASSERT(a_taken_saturate, !clear_i && taken_q[n] == TakenMax |=> taken_q[n] == TakenMax)
  end

  `GZ_COVER(c_push_and_pop, (push & grant_i) != '0)
  `GZ_COVER(c_taken_full, counted == TakenMax && counting_q != '0)

endmodule
