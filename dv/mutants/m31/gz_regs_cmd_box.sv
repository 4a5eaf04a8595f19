// Empty view of the CMD register, which the proof's reader cannot parse. TRACE_CTRL and the
// trace configuration take nothing from it, so both register files cut at its pins.
(* blackbox *)
module gz_regs_cmd
  import gz_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        cmd_write_i,
    input  logic [31:0] cmd_data_i,
    input  logic        cmd_err_i,
    input  run_state_e  state_i,
    input  logic        trace_en_i,
    input  logic        tbl_busy_i,
    input  logic        evt_empty_i,
    input  logic        sweep_busy_i,
    input  logic        trace_error_i,
    input  tbl_sel_e    sweep_table_i,
    output logic        cmd_arm_o,
    output logic        cmd_disarm_o,
    output logic        cmd_clear_o,
    output logic        cmd_preload_o,
    output logic        tbl_read_o,
    output logic        refused_o,
    output logic        pop_empty_o,
    output logic        evt_pop_o,
    output logic        sweep_start_o,
    output tbl_sel_e    sweep_sel_o,
    output logic        sweep_cancel_o,
    output logic        trace_err_clr_o,
    input  logic        evt_data_valid_i,
    input  evt_rec_t    evt_data_i,
    output logic        evt_valid_o,
    output logic [RecW-1:0] evt_data_o,
    input  logic        sweep_done_pulse_i,
    output logic        sweep_done_o
);
endmodule
