// Probe front end: input register, lane select, mask, idle match and timestamp.
module gz_probe
  import gz_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic        [BusW-1:0] dbg_data_i,
    input  logic                   dbg_valid_i,
    // The learning, compressor and enable fields of cfg_i belong to other units.
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                   cfg_i,           // shadow configuration
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                   arm_i,           // ARM takes effect at this edge
    input  logic                   armed_i,         // run state is ARMED
    input  logic                   clear_i,
    input  logic                   inject_valid_i,  // preload pseudo-sample, only while disarmed
    input  slot_kind_e             inject_kind_i,
    input  logic        [VecW-1:0] inject_vec_i,
    output probe_slot_t            slot_o,          // stage 1
    output logic        [ TsW-1:0] timestamp_o,
    output logic                   idle_o,
    output probe_stat_t            stat_o
);

  `include "gz_assert.svh"

  // ACTIVE CONFIGURATION
  logic [VecBytes-1:0][LaneW-1:0] lane_sel_q;
  logic [VecW-1:0] vec_mask_q;
  logic [VecW-1:0] idle_value_q;
  logic [VecW-1:0] idle_care_q;
  logic user_idle_en_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_sel_q <= '0;
      vec_mask_q <= '0;
      idle_value_q <= '0;
      idle_care_q <= '0;
      user_idle_en_q <= 1'b0;
    end else if (arm_i) begin
      lane_sel_q <= cfg_i.lane_sel;
      vec_mask_q <= cfg_i.vec_mask;
      idle_value_q <= cfg_i.idle_value;
      idle_care_q <= cfg_i.idle_care;
      user_idle_en_q <= cfg_i.user_idle_en;
    end
  end

  // SAMPLE, FLUSH AND INJECT
  logic take;
  logic armed_prev_q;
  logic flush_req;
  logic first_pending_q;

  assign take = dbg_valid_i && armed_i;
  assign flush_req = armed_prev_q && !armed_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_prev_q <= 1'b0;
      first_pending_q <= 1'b0;
    end else begin
      armed_prev_q <= armed_i;
      if (arm_i) begin
        first_pending_q <= 1'b1;
      end else if (take) begin
        first_pending_q <= 1'b0;
      end
    end
  end

  // STAGE 0
  logic s0_valid_q;
  slot_kind_e s0_kind_q;
  logic s0_first_q;
  logic [BusW-1:0] s0_bus_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s0_valid_q <= 1'b0;
      s0_kind_q  <= SLOT_SAMPLE;
      s0_first_q <= 1'b0;
    end else begin
      s0_valid_q <= take || flush_req || inject_valid_i;
      s0_first_q <= take && first_pending_q;
      if (take) begin
        s0_kind_q <= SLOT_SAMPLE;
      end else if (flush_req) begin
        s0_kind_q <= SLOT_FLUSH;
      end else if (inject_valid_i) begin
        s0_kind_q <= inject_kind_i;
      end
    end
  end

  // Injected vectors ride in the low bus bits and skip lane select and mask.
  always_ff @(posedge clk_i) begin
    if (take) begin
      s0_bus_q <= dbg_data_i;
    end else if (inject_valid_i) begin
      s0_bus_q <= BusW'(inject_vec_i);
    end
  end

  // LANE SELECT AND MASK
  logic [VecW-1:0] raw_vec;
  logic [VecW-1:0] sample_vec;
  logic [VecW-1:0] s1_vec;
  logic s0_sample;
  logic s1_idle_match;
  logic s1_same_prev;

  always_comb begin
    for (int i = 0; i < VecBytes; i++) begin
      raw_vec[8*i+:8] = s0_bus_q[8*lane_sel_q[i]+:8];
    end
  end

  assign sample_vec = raw_vec & vec_mask_q;
  assign s0_sample  = s0_valid_q && (s0_kind_q == SLOT_SAMPLE);

  always_comb begin
    if (s0_kind_q == SLOT_SAMPLE) begin
      s1_vec = sample_vec;
    end else if (s0_kind_q == SLOT_FLUSH) begin
      s1_vec = '0;
    end else begin
      s1_vec = s0_bus_q[VecW-1:0];
    end
  end

  assign s1_idle_match = s0_sample && user_idle_en_q &&
                         (((sample_vec ^ idle_value_q) & idle_care_q) == '0);

  // PREVIOUS SAMPLE
  logic [VecW-1:0] prev_vec_q;

  always_ff @(posedge clk_i) begin
    if (s0_sample) begin
      prev_vec_q <= sample_vec;
    end
  end

  assign s1_same_prev = s0_sample && !s0_first_q && (sample_vec == prev_vec_q);

  // STAGE 1
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_o <= '0;
    end else begin
      slot_o.valid <= s0_valid_q;
      if (s0_valid_q) begin
        slot_o.kind <= s0_kind_q;
        slot_o.first <= s0_first_q;
        slot_o.same_prev <= s1_same_prev;
        slot_o.idle_match <= s1_idle_match;
        slot_o.vec <= s1_vec;
      end
    end
  end

  // TIMESTAMP AND COUNTERS
  // The counter enables are registered first, so the counters trail the bus by a cycle.
  logic count_taken_q;
  logic count_missed_q;
  logic [TsW/2-1:0] stamp_low_q;
  logic [TsW/2-1:0] stamp_high_q;
  logic stamp_carry_q;  // low half wraps at the next edge
  logic [TsW-1:0] samples_q;
  logic [TsW-1:0] unarmed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_taken_q <= 1'b0;
      count_missed_q <= 1'b0;
      stamp_low_q <= '0;
      stamp_high_q <= '0;
      stamp_carry_q <= 1'b0;
      samples_q <= '0;
      unarmed_q <= '0;
    end else begin
      count_taken_q <= take;
      count_missed_q <= dbg_valid_i && !armed_i;

      // The timestamp counts in two halves. The carry into the upper half is
      // decided a cycle early, so no 64-bit carry chain lies in one cycle.
      stamp_low_q <= stamp_low_q + 1'b1;
      stamp_carry_q <= stamp_low_q == {{(TsW / 2 - 1) {1'b1}}, 1'b0};
      if (stamp_carry_q) begin
        stamp_high_q <= stamp_high_q + 1'b1;
      end

      if (clear_i) begin
        samples_q <= '0;
        unarmed_q <= '0;
      end else begin
        if (count_taken_q) begin
          samples_q <= samples_q + 1'b1;
        end
        if (count_missed_q) begin
          unarmed_q <= unarmed_q + 1'b1;
        end
      end
    end
  end

  assign timestamp_o = {stamp_high_q, stamp_low_q};
  assign stat_o.samples = samples_q;
  assign stat_o.unarmed = unarmed_q;
  assign idle_o = !(s0_valid_q || slot_o.valid || flush_req || count_taken_q);

  // ASSERTIONS
  `GZ_ASSERT(a_inject_disarmed, inject_valid_i |-> !armed_i)
  `GZ_ASSERT_MUTEX(a_flush_inject, flush_req, inject_valid_i)
  `GZ_ASSERT(a_inject_kind, inject_valid_i |-> (inject_kind_i inside {SLOT_PRE_FROM, SLOT_PRE_TO}))
  `GZ_ASSERT(a_first_sample, slot_o.valid && slot_o.first |-> slot_o.kind == SLOT_SAMPLE)
  `GZ_ASSERT(a_first_not_same, slot_o.valid && slot_o.first |-> !slot_o.same_prev)
  `GZ_ASSERT(a_flush_one, flush_req |=> !flush_req)
  `GZ_ASSERT_KNOWN_IF(a_slot_known, slot_o, slot_o.valid)
  `GZ_ASSERT(a_stamp_step, $past(rst_ni) |-> timestamp_o == TsW'($past(timestamp_o) + 1'b1))
  `GZ_ASSERT(a_stamp_carry, stamp_carry_q == (&stamp_low_q))

endmodule
