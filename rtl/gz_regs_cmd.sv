// CMD register: command check, command pulses, event pop and sweep status.
module gz_regs_cmd
  import gz_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // CMD write in its access cycle
    input logic        cmd_write_i,
    input logic [31:0] cmd_data_i,   // after the strobes
    input logic        cmd_err_i,    // run control refused its command

    // state that decides a command
    input run_state_e state_i,
    input logic       trace_en_i,
    input logic       tbl_busy_i,
    input logic       evt_empty_i,
    input logic       sweep_busy_i,
    input logic       trace_error_i,
    input tbl_sel_e   sweep_table_i,

    // run control commands, in the access cycle
    output logic cmd_arm_o,
    output logic cmd_disarm_o,
    output logic cmd_clear_o,
    output logic cmd_preload_o,
    output logic tbl_read_o,     // TBL_READ accepted
    output logic refused_o,
    output logic pop_empty_o,    // EVT_POP with the FIFO empty

    // event FIFO, in the access cycle
    output logic evt_pop_o,

    // trace writer, one cycle after the access
    output logic     sweep_start_o,
    output tbl_sel_e sweep_sel_o,
    output logic     sweep_cancel_o,
    output logic     trace_err_clr_o,

    // popped record and sweep end
    input  logic                evt_data_valid_i,
    input  evt_rec_t            evt_data_i,
    output logic                evt_valid_o,
    output logic     [RecW-1:0] evt_data_o,
    input  logic                sweep_done_pulse_i,
    output logic                sweep_done_o
);

  `include "gz_assert.svh"

  localparam int unsigned NumCmd = CmdTraceErrClr + 1;

  // DECODE
  // The word must hold exactly one command bit and nothing above them. APB
  // holds the write data from the setup phase on, so the word is checked there
  // and the access cycle adds only the select terms in front of the event FIFO
  // read. The flops have no reset because a write whose setup phase fell in
  // reset must still complete with its own data.
  logic              single_q;
  logic              nonzero_q;
  logic [NumCmd-1:0] word_q;
  logic [NumCmd-1:0] cmd;

  always_ff @(posedge clk_i) begin
    single_q  <= $onehot(cmd_data_i) && cmd_data_i[31:NumCmd] == '0;
    nonzero_q <= cmd_data_i != '0;
    word_q    <= cmd_data_i[NumCmd-1:0];
  end

  assign cmd = (cmd_write_i && single_q) ? word_q : '0;

  assign cmd_arm_o = cmd[CmdArm];
  assign cmd_disarm_o = cmd[CmdDisarm];
  assign cmd_clear_o = cmd[CmdClear];
  assign cmd_preload_o = cmd[CmdPreload];

  // CHECK
  logic tbl_read_ok;
  logic evt_pop_ok;
  logic sweep_start_ok;
  logic sweep_cancel_ok;
  logic trace_err_clr_ok;

  assign tbl_read_ok = !tbl_busy_i;
  assign evt_pop_ok = !trace_en_i && !evt_empty_i;
  assign sweep_start_ok = state_i != RUN_DRAINING && !sweep_busy_i && trace_en_i;
  assign sweep_cancel_ok = sweep_busy_i;
  assign trace_err_clr_ok = trace_error_i;

  assign tbl_read_o = cmd[CmdTblRead] && tbl_read_ok;
  assign pop_empty_o = cmd[CmdEvtPop] && evt_empty_i;

  // A write of zero is no command and is not refused.
  assign refused_o = (cmd_write_i && !single_q && nonzero_q) ||
      cmd_err_i ||
      (cmd[CmdTblRead] && !tbl_read_ok) ||
      (cmd[CmdEvtPop] && !evt_pop_ok) ||
      (cmd[CmdSweepStart] && !sweep_start_ok) ||
      (cmd[CmdSweepCancel] && !sweep_cancel_ok) ||
      (cmd[CmdTraceErrClr] && !trace_err_clr_ok);

  // PULSES
  // The event pop leaves in the access cycle, so the record is back at the
  // edge after the write. The sweep and trace pulses leave one cycle after the
  // access. The next access comes two cycles after this one at the earliest,
  // so the unit status it checks already shows the pulse.
  logic     pop_accept;
  logic     sweep_start_q;
  logic     sweep_cancel_q;
  logic     trace_err_clr_q;
  tbl_sel_e sweep_sel_q;

  assign pop_accept = cmd[CmdEvtPop] && evt_pop_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_start_q <= 1'b0;
      sweep_cancel_q <= 1'b0;
      trace_err_clr_q <= 1'b0;
      sweep_sel_q <= TBL_STATE;
    end else begin
      sweep_start_q   <= cmd[CmdSweepStart] && sweep_start_ok;
      sweep_cancel_q  <= cmd[CmdSweepCancel] && sweep_cancel_ok;
      trace_err_clr_q <= cmd[CmdTraceErrClr] && trace_err_clr_ok;
      if (cmd[CmdSweepStart] && sweep_start_ok) begin
        sweep_sel_q <= sweep_table_i;
      end
    end
  end

  assign evt_pop_o = pop_accept;
  assign sweep_start_o = sweep_start_q;
  assign sweep_sel_o = sweep_sel_q;
  assign sweep_cancel_o = sweep_cancel_q;
  assign trace_err_clr_o = trace_err_clr_q;

  // EVENT POP
  // Every pop on an empty FIFO clears the valid flag, also the one refused
  // because the trace writer is enabled.
  logic            evt_valid_q;
  logic [RecW-1:0] evt_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_valid_q <= 1'b0;
    end else if (pop_accept || pop_empty_o) begin
      evt_valid_q <= 1'b0;
    end else if (evt_data_valid_i) begin
      evt_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_data_q <= '0;
    end else if (evt_data_valid_i) begin
      evt_data_q <= evt_data_i;
    end
  end

  assign evt_valid_o = evt_valid_q;
  assign evt_data_o  = evt_data_q;

  // SWEEP DONE
  logic sweep_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_done_q <= 1'b0;
    end else if (sweep_done_pulse_i) begin
      sweep_done_q <= 1'b1;
    end else if (cmd[CmdSweepStart] && sweep_start_ok) begin
      sweep_done_q <= 1'b0;
    end
  end

  assign sweep_done_o = sweep_done_q;

  // ASSERTIONS
  logic [7:0] pulses;

  assign pulses = {
    cmd_arm_o,
    cmd_disarm_o,
    cmd_clear_o,
    cmd_preload_o,
    evt_pop_o,
    sweep_start_o,
    sweep_cancel_o,
    trace_err_clr_o
  };

  `GZ_ASSERT(a_one_cmd_pulse, $onehot0(pulses))
  `GZ_ASSERT(a_cmd_err_with_cmd,
             cmd_err_i |-> cmd_arm_o || cmd_disarm_o || cmd_clear_o || cmd_preload_o)
  `GZ_ASSERT(a_cmd_data_held, cmd_write_i |-> $stable(cmd_data_i))
  `GZ_ASSERT(a_pop_not_empty, evt_pop_o |-> !evt_empty_i)
  `GZ_ASSERT(a_pop_data_next, evt_pop_o |=> evt_data_valid_i)
  `GZ_ASSERT(a_pop_data_expected, evt_data_valid_i |-> $past(evt_pop_o))
  `GZ_ASSERT(a_pop_valid_next, evt_pop_o |=> ##1 evt_valid_o)
  `GZ_ASSERT(a_pop_empty_clears, pop_empty_o |=> !evt_valid_o)
  `GZ_ASSERT_KNOWN_IF(a_cmd_known, cmd, 1'b1)

  `GZ_COVER(c_refused, refused_o)
  `GZ_COVER(c_pop_empty, pop_empty_o)

endmodule
