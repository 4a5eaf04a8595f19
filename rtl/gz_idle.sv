// Idle state detector and transaction framing on run symbols.
module gz_idle
  import gz_pkg::*;
  import gz_comp_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             clear_i,
    input  logic      [        9:0]          threshold_i,   // C, 2 to 1023
    input  logic                             learn_en_i,
    input  id_slot_t                         slot_i,        // stage 5
    output comp_evt_t                        evt_o,         // stage 6
    output logic                             open_o,        // a transaction is open at stage 6
    output logic      [MaxIdle-1:0]          idle_valid_o,
    output logic      [MaxIdle-1:0][IdW-1:0] idle_id_o
);

  `include "gz_assert.svh"

  localparam int unsigned LearnW = $clog2(MaxIdle + 1);

  // RUN AND FRAME STATE
  logic                               run_valid_q;
  logic      [      IdW-1:0]          run_id_q;
  logic                               run_match_q;  // user idle match of the run
  logic                               run_idle_q;
  logic      [     RunW-1:0]          run_len_m1_q;  // samples in the current piece minus one
  logic      [RunCountW-1:0]          run_count_q;  // samples in the run, saturating
  frame_e                             frame_q;
  logic      [  MaxIdle-1:0]          idle_valid_q;
  logic      [  MaxIdle-1:0][IdW-1:0] idle_id_q;
  logic      [   LearnW-1:0]          learned_q;
  comp_evt_t                          evt_q;

  logic                               sample;
  logic                               flush;
  logic                               new_run;
  logic                               in_table;
  logic                               table_full;
  logic                               learn;
  logic                               idle;
  logic                               split;
  logic                               run_ends;
  logic      [RunCountW-1:0]          threshold_m1;
  comp_evt_t                          evt_d;
  frame_e                             frame_d;

  // Runs are tracked here, so prev_id and the dictionary flags are not needed.
  logic                               unused_slot;

  assign unused_slot = ^{slot_i.prev_id, slot_i.new_state, slot_i.dict_fail};
  assign sample = slot_i.valid && (slot_i.kind == SLOT_SAMPLE);
  assign flush = slot_i.valid && (slot_i.kind == SLOT_FLUSH);
  assign threshold_m1 = threshold_i - 10'd1;
  assign table_full = (learned_q == LearnW'(MaxIdle));

  // RUN BOUNDARY
  assign new_run = !run_valid_q || (slot_i.cls == RUN_FIRST) || (slot_i.id != run_id_q) ||
                   (slot_i.idle_match != run_match_q);

  always_comb begin
    in_table = 1'b0;
    for (int i = 0; i < MaxIdle; i++) begin
      if (idle_valid_q[i] && (idle_id_q[i] == slot_i.id)) in_table = 1'b1;
    end
  end

  // IDLE DECISION
  assign learn = sample && !new_run && !run_idle_q && learn_en_i && !table_full &&
                 (run_id_q != OverflowId) && (run_count_q == threshold_m1);
  assign idle = new_run ? (slot_i.idle_match || in_table) : (run_idle_q || learn);

  // A run longer than a run token holds is cut into pieces of 2^RunW samples.
  assign split = !new_run && (run_len_m1_q == {RunW{1'b1}});
  assign run_ends = run_valid_q && !run_idle_q && (new_run || split);

  // FRAMING
  always_comb begin
    evt_d = '0;
    evt_d.sym = '{len_m1: run_len_m1_q, id: run_id_q};
    frame_d = frame_q;
    if (flush) begin
      evt_d.abandon = (frame_q == FRAME_OPEN);
      frame_d = FRAME_WAIT;
    end else if (sample) begin
      case (frame_q)
        FRAME_WAIT: begin
          if (idle) frame_d = FRAME_IDLE;
        end
        FRAME_IDLE: begin
          if (!idle) begin
            evt_d.open = 1'b1;
            frame_d = FRAME_OPEN;
          end
        end
        FRAME_OPEN: begin
          evt_d.sym_valid = run_ends;
          if (idle) begin
            evt_d.close = 1'b1;
            frame_d = FRAME_IDLE;
          end
        end
        default: frame_d = FRAME_WAIT;
      endcase
    end
  end

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_valid_q <= 1'b0;
      run_id_q <= '0;
      run_match_q <= 1'b0;
      run_idle_q <= 1'b0;
      run_len_m1_q <= '0;
      run_count_q <= '0;
      frame_q <= FRAME_WAIT;
      evt_q <= '0;
    end else begin
      evt_q   <= evt_d;
      frame_q <= frame_d;
      if (flush) begin
        run_valid_q <= 1'b0;
      end else if (sample) begin
        run_valid_q <= 1'b1;
        if (new_run) begin
          run_id_q <= slot_i.id;
          run_match_q <= slot_i.idle_match;
          run_idle_q <= idle;
          run_len_m1_q <= '0;
          run_count_q <= RunCountW'(1);
        end else begin
          run_idle_q   <= idle;
          run_len_m1_q <= split ? '0 : run_len_m1_q + 1'b1;
          if (run_count_q != {RunCountW{1'b1}}) run_count_q <= run_count_q + 1'b1;
        end
      end
    end
  end

  // LEARNED IDLE TABLE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_valid_q <= '0;
      idle_id_q <= '0;
      learned_q <= '0;
    end else if (clear_i) begin
      idle_valid_q <= '0;
      idle_id_q <= '0;
      learned_q <= '0;
    end else if (learn) begin
      for (int i = 0; i < MaxIdle; i++) begin
        if (learned_q == LearnW'(i)) begin
          idle_valid_q[i] <= 1'b1;
          idle_id_q[i] <= run_id_q;
        end
      end
      learned_q <= learned_q + 1'b1;
    end
  end

  assign evt_o = evt_q;
  assign open_o = (frame_q == FRAME_OPEN);
  assign idle_valid_o = idle_valid_q;
  assign idle_id_o = idle_id_q;

  // ASSERTIONS
  `GZ_ASSERT(a_learn_not_known, learn |-> !in_table)
  `GZ_ASSERT(a_learn_not_overflow, learn |-> slot_i.id != OverflowId)
  `GZ_ASSERT(a_table_in_order, idle_valid_q == MaxIdle'((1 << learned_q) - 1))
  `GZ_ASSERT(a_evt_one_frame, $onehot0({evt_q.open, evt_q.close, evt_q.abandon}))
  `GZ_ASSERT(a_open_no_sym, evt_q.open |-> !evt_q.sym_valid)
  `GZ_ASSERT_KNOWN_IF(a_slot_known, slot_i.kind, slot_i.valid)

endmodule
