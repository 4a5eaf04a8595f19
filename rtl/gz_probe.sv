// Probe front end: input register, lane select, mask, idle match and timestamp.
module gz_probe
  import gz_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic [BusW-1:0]     dbg_data_i,
    input  logic                dbg_valid_i,
    input  cfg_t                cfg_i,           // shadow configuration
    input  logic                arm_i,           // ARM takes effect at this edge
    input  logic                armed_i,         // run state is ARMED
    input  logic                clear_i,
    input  logic                inject_valid_i,  // preload pseudo-sample, only while disarmed
    input  slot_kind_e          inject_kind_i,
    input  logic [VecW-1:0]     inject_vec_i,
    output probe_slot_t         slot_o,          // stage 1
    output logic [TsW-1:0]      timestamp_o,
    output logic                idle_o,
    output probe_stat_t         stat_o
);
endmodule
