// Run control: arm, drain, halt, clear and preload sequencing.
module gz_ctrl
  import gz_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   cmd_arm_i,
    input  logic                   cmd_disarm_i,
    input  logic                   cmd_clear_i,
    input  logic                   cmd_preload_i,
    input  logic                   halt_i,
    input  logic        [VecW-1:0] pre_from_vec_i,
    input  logic        [VecW-1:0] pre_to_vec_i,
    input  logic                   units_idle_i,
    input  logic                   tbl_busy_i,       // indirect read in progress
    input  logic                   sweep_busy_i,
    input  logic                   pre_done_i,
    input  pre_status_e            pre_status_i,
    output run_state_e             state_o,
    output logic                   arm_o,
    output logic                   armed_o,
    output logic                   clear_o,
    output logic                   cmd_err_o,
    output logic                   inject_valid_o,
    output slot_kind_e             inject_kind_o,
    output logic        [VecW-1:0] inject_vec_o,
    output logic                   pre_busy_o,
    output logic                   pre_done_o,
    output pre_status_e            pre_status_o,
    output logic                   halted_pulse_o,
    output logic                   disarmed_pulse_o
);

  `include "gz_assert.svh"

  // The drain lasts at least this many cycles, so that it cannot end before the
  // flush slot that the probe makes from the fall of armed_o is in the pipeline,
  // whatever the idle inputs show in the first cycles.
  localparam int unsigned DrainMinCycles = 3;
  localparam int unsigned DrainCntW = $clog2(DrainMinCycles);

  typedef enum logic [1:0] {
    PRE_IDLE = 2'd0,
    PRE_FROM = 2'd1,
    PRE_TO   = 2'd2,
    PRE_WAIT = 2'd3
  } pre_step_e;

  run_state_e state_d;
  run_state_e state_q;
  logic armed_q;
  logic drain_halt_q;  // the drain was started by halt_i
  logic [DrainCntW-1:0] drain_cnt_q;
  pre_step_e pre_step_d;
  pre_step_e pre_step_q;

  // COMMAND ACCEPT
  logic [3:0] cmds;
  logic one_cmd;
  logic stopped;
  logic tables_free;
  logic arm_ok;
  logic disarm_ok;
  logic clear_ok;
  logic preload_ok;

  assign cmds = {cmd_preload_i, cmd_clear_i, cmd_disarm_i, cmd_arm_i};
  assign one_cmd = $onehot(cmds);
  assign stopped = (state_q == RUN_DISARMED) || (state_q == RUN_HALTED);
  assign tables_free = !tbl_busy_i && (pre_step_q == PRE_IDLE);

  assign arm_ok = one_cmd && cmd_arm_i && stopped && tables_free;
  assign disarm_ok = one_cmd && cmd_disarm_i && ((state_q == RUN_ARMED) || (state_q == RUN_HALTED));
  assign clear_ok = one_cmd && cmd_clear_i && stopped && tables_free && !sweep_busy_i;
  assign preload_ok = one_cmd && cmd_preload_i && stopped && tables_free && !sweep_busy_i;

  assign cmd_err_o = (|cmds) && !(arm_ok || disarm_ok || clear_ok || preload_ok);
  assign arm_o = arm_ok;
  assign clear_o = clear_ok;

  // RUN STATE
  logic drain_min_met;
  logic drain_done;

  assign drain_min_met = (drain_cnt_q == DrainCntW'(DrainMinCycles - 1));
  assign drain_done = (state_q == RUN_DRAINING) && drain_min_met && units_idle_i;

  always_comb begin
    state_d = state_q;
    case (state_q)
      RUN_DISARMED: begin
        if (arm_ok) begin
          state_d = RUN_ARMED;
        end
      end
      RUN_ARMED: begin
        if (disarm_ok || halt_i) begin
          state_d = RUN_DRAINING;
        end
      end
      RUN_DRAINING: begin
        if (drain_done) begin
          state_d = drain_halt_q ? RUN_HALTED : RUN_DISARMED;
        end
      end
      RUN_HALTED: begin
        if (arm_ok) begin
          state_d = RUN_ARMED;
        end else if (disarm_ok) begin
          state_d = RUN_DISARMED;
        end
      end
      default: state_d = RUN_DISARMED;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= RUN_DISARMED;
      armed_q      <= 1'b0;
      drain_halt_q <= 1'b0;
      drain_cnt_q  <= '0;
    end else begin
      state_q <= state_d;
      armed_q <= (state_d == RUN_ARMED);

      // DISARM wins over halt_i at the same edge
      if (state_q == RUN_ARMED) begin
        drain_halt_q <= !disarm_ok;
      end

      if (state_q != RUN_DRAINING) begin
        drain_cnt_q <= '0;
      end else if (!drain_min_met) begin
        drain_cnt_q <= drain_cnt_q + 1'b1;
      end
    end
  end

  assign state_o = state_q;
  assign armed_o = armed_q;
  assign halted_pulse_o = drain_done && drain_halt_q;
  assign disarmed_pulse_o = drain_done && !drain_halt_q;

  // PRELOAD SEQUENCE
  always_comb begin
    pre_step_d = pre_step_q;
    case (pre_step_q)
      PRE_IDLE: begin
        if (preload_ok) begin
          pre_step_d = PRE_FROM;
        end
      end
      PRE_FROM: pre_step_d = PRE_TO;
      PRE_TO:   pre_step_d = PRE_WAIT;
      PRE_WAIT: begin
        if (pre_done_i) begin
          pre_step_d = PRE_IDLE;
        end
      end
      default:  pre_step_d = PRE_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pre_step_q <= PRE_IDLE;
    end else begin
      pre_step_q <= pre_step_d;
    end
  end

  // The vectors are read from the registers in the two cycles after the
  // command, before a following APB write can complete and change them.
  assign inject_valid_o = (pre_step_q == PRE_FROM) || (pre_step_q == PRE_TO);
  assign inject_kind_o = (pre_step_q == PRE_TO) ? SLOT_PRE_TO : SLOT_PRE_FROM;
  assign inject_vec_o = (pre_step_q == PRE_TO) ? pre_to_vec_i : pre_from_vec_i;

  assign pre_busy_o = (pre_step_q != PRE_IDLE);
  assign pre_done_o = (pre_step_q == PRE_WAIT) && pre_done_i;
  assign pre_status_o = pre_status_i;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic inject_from;
  logic draining;
  assign draining = (state_o == RUN_DRAINING);
  assign inject_from = inject_valid_o && (inject_kind_o == SLOT_PRE_FROM);
`endif

  `GZ_ASSERT_KNOWN_IF(a_state_known, state_q, 1'b1)
  `GZ_ASSERT(a_armed_matches, armed_o == (state_o == RUN_ARMED))
  `GZ_ASSERT(a_one_cmd, $onehot0(cmds))
  `GZ_ASSERT_MUTEX(a_accept_or_refuse, cmd_err_o, arm_ok || disarm_ok || clear_ok || preload_ok)
  `GZ_ASSERT(a_arm_takes, arm_o |=> (state_o == RUN_ARMED))
  `GZ_ASSERT(a_armed_entry, $rose(armed_o) |-> $past(arm_o))
  `GZ_ASSERT(a_armed_exit, $fell(armed_o) |-> (state_o == RUN_DRAINING))
  `GZ_ASSERT(a_drain_entry, $rose(draining) |-> $past(state_o == RUN_ARMED))
  `GZ_ASSERT(a_drain_exit, $fell(draining) |-> (state_o == RUN_DISARMED) || (state_o == RUN_HALTED))
  `GZ_ASSERT(a_drain_min, $fell(draining) |-> $past(draining, DrainMinCycles))
  `GZ_ASSERT(a_drain_idle, $fell(draining) |-> $past(units_idle_i))
  `GZ_ASSERT(a_halted_entry, $rose(state_o == RUN_HALTED) |-> $past(state_o == RUN_DRAINING))
  `GZ_ASSERT(
      a_disarm_wins,
      state_o == RUN_ARMED && cmd_disarm_i && halt_i |=> (state_o == RUN_DRAINING) && !drain_halt_q)
  `GZ_ASSERT_MUTEX(a_drain_pulses, halted_pulse_o, disarmed_pulse_o)
  `GZ_ASSERT(a_clear_stopped, clear_o |-> stopped)
  `GZ_ASSERT(a_inject_stopped, inject_valid_o |-> stopped && !armed_o)
  `GZ_ASSERT(a_inject_pair, inject_from |=> inject_valid_o && (inject_kind_o == SLOT_PRE_TO))
  `GZ_ASSERT(a_pre_done_expected, pre_done_i |-> (pre_step_q == PRE_WAIT))
  `GZ_ASSERT(a_pre_busy_stopped, pre_busy_o |-> stopped)
  `GZ_ASSERT_KNOWN_IF(a_inject_vec_known, inject_vec_o, inject_valid_o)

  `GZ_COVER(c_halt_drain, halted_pulse_o)
  `GZ_COVER(c_disarm_drain, disarmed_pulse_o)
  `GZ_COVER(c_refused, cmd_err_o)
  `GZ_COVER(c_preload_done, pre_done_o)

endmodule
