// APB4 register file: configuration, commands, status, counters and interrupt.
module gz_regs
  import gz_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,

    // APB4 completer
    input  logic                 psel_i,
    input  logic                 penable_i,
    input  logic                 pwrite_i,
    input  logic [AddrW-1:0]     paddr_i,
    input  logic [31:0]          pwdata_i,
    input  logic [3:0]           pstrb_i,
    input  logic [2:0]           pprot_i,
    output logic                 pready_o,
    output logic [31:0]          prdata_o,
    output logic                 pslverr_o,
    output logic                 irq_o,

    // configuration and commands
    output cfg_t                 cfg_o,
    output logic                 cmd_arm_o,
    output logic                 cmd_disarm_o,
    output logic                 cmd_clear_o,
    output logic                 cmd_preload_o,
    input  logic                 cmd_err_i,
    output logic [VecW-1:0]      pre_from_vec_o,
    output logic [VecW-1:0]      pre_to_vec_o,
    output preload_t             preload_o,
    input  logic                 pre_busy_i,
    input  logic                 pre_done_i,
    input  pre_status_e          pre_status_i,

    // run state
    input  run_state_e           state_i,
    input  logic                 halted_pulse_i,
    input  logic                 disarmed_pulse_i,
    input  logic [TsW-1:0]       timestamp_i,

    // indirect table reads
    output logic                 state_rd_req_o,
    output logic [IdW-1:0]       state_rd_index_o,
    input  logic                 state_rd_ack_i,
    input  state_entry_t         state_rd_data_i,
    output logic                 trans_rd_req_o,
    output logic [TransIdxW-1:0] trans_rd_index_o,
    input  logic                 trans_rd_ack_i,
    input  trans_entry_t         trans_rd_data_i,
    output logic                 dir_rd_req_o,
    output logic [DirIdxW-1:0]   dir_rd_index_o,
    input  logic                 dir_rd_ack_i,
    input  dir_entry_t           dir_rd_data_i,
    output logic                 chunk_rd_req_o,
    output logic [ChunkW-1:0]    chunk_rd_index_o,
    input  logic                 chunk_rd_ack_i,
    input  chunk_entry_t         chunk_rd_data_i,

    // event FIFO pop
    output logic                 evt_pop_o,
    input  logic                 evt_empty_i,
    input  logic                 evt_data_valid_i,
    input  evt_rec_t             evt_data_i,

    // trace writer and sweep
    output trace_cfg_t           trace_cfg_o,
    output logic                 trace_err_clr_o,
    output logic                 sweep_start_o,
    output tbl_sel_e             sweep_sel_o,
    output logic                 sweep_cancel_o,

    // unit status
    input  probe_stat_t          probe_stat_i,
    input  dict_stat_t           dict_stat_i,
    input  trans_stat_t          trans_stat_i,
    input  trig_stat_t           trig_stat_i,
    input  match_stat_t          match_stat_i,
    input  trace_stat_t          trace_stat_i
);
endmodule
