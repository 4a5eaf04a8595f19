// Cross-trigger matrix: trigger handshakes, four channels, halts, upward pair and trigger records.
module gz_funnel_cti
  import gz_funnel_pkg::*;
#(
    parameter int unsigned Inputs = 8
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,

    input  logic [Inputs-1:0]        mon_trig_i,
    output logic [Inputs-1:0]        mon_trig_ack_o,
    output logic [Inputs-1:0]        mon_halt_o,
    output logic                     trig_o,
    input  logic                     trig_ack_i,
    input  logic                     halt_i,

    input  cfg_t                     cfg_i,
    input  logic                     pulse_i,
    input  logic [Channels-1:0]      pulse_chan_i,
    input  logic                     clear_i,
    input  run_state_e               state_i,
    input  logic [TsW-1:0]           now_i,

    output logic                     capture_o,
    output logic                     cap_pend_o,
    output trig_evt_t                cap_evt_o,
    input  logic                     cap_grant_i,

    output logic                     queue_valid_o,
    output trig_evt_t                queue_head_o,
    input  logic                     queue_pop_i,

    output logic [Channels-1:0]      irq_chan_o,
    output logic                     irq_lost_o,

    input  logic [SourceW-1:0]       events_index_i,
    output logic [EventCountW-1:0]   events_o,
    output logic [EventCountW-1:0]   merged_o,
    output logic [EventCountW-1:0]   lost_o
);

endmodule
