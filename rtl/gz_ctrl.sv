// Run control: arm, drain, halt, clear and preload sequencing.
module gz_ctrl
  import gz_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                cmd_arm_i,
    input  logic                cmd_disarm_i,
    input  logic                cmd_clear_i,
    input  logic                cmd_preload_i,
    input  logic                halt_i,
    input  logic [VecW-1:0]     pre_from_vec_i,
    input  logic [VecW-1:0]     pre_to_vec_i,
    input  logic                units_idle_i,
    input  logic                tbl_busy_i,      // indirect read in progress
    input  logic                sweep_busy_i,
    input  logic                pre_done_i,
    input  pre_status_e         pre_status_i,
    output run_state_e          state_o,
    output logic                arm_o,
    output logic                armed_o,
    output logic                clear_o,
    output logic                cmd_err_o,
    output logic                inject_valid_o,
    output slot_kind_e          inject_kind_o,
    output logic [VecW-1:0]     inject_vec_o,
    output logic                pre_busy_o,
    output logic                pre_done_o,
    output pre_status_e         pre_status_o,
    output logic                halted_pulse_o,
    output logic                disarmed_pulse_o
);
endmodule
