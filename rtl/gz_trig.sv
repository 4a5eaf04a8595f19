// Trigger and event unit: source alignment, trigger handshake and event FIFO.
module gz_trig
  import gz_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    input  cfg_t                cfg_i,
    input  logic                arm_i,
    input  logic                clear_i,
    input  logic [TsW-1:0]      timestamp_i,
    input  dict_src_t           dict_src_i,    // stage 8
    input  trans_src_t          trans_src_i,   // stage 11
    input  txn_src_t            txn_src_i,     // stage 14
    input  txn_evt_t            txn_evt_i,     // late store or transaction saturation
    output logic                txn_evt_ready_o,
    output logic                trig_o,
    input  logic                trig_ack_i,
    input  logic                evt_pop_i,     // only while not empty
    output logic                evt_empty_o,
    output logic                evt_data_valid_o,
    output evt_rec_t            evt_data_o,
    output logic                idle_o,
    output trig_stat_t          stat_o
);
endmodule
