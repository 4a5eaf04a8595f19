// Read-only status, counter and table words, with the counter holding register.
module gz_regs_stat
  import gz_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // read access
    input  reg_addr_t        addr_i,
    input  logic             read_i,  // read in its access cycle
    output logic             hit_o,   // addr_i is one of these words
    output logic      [31:0] word_o,

    // run state and timestamp
    input run_state_e           state_i,
    input logic       [TsW-1:0] timestamp_i,

    // table access, event pop and sweep
    input logic                  tbl_busy_i,
    input logic [    31:0]       tbl_status_i,
    input logic [     7:0][31:0] tbl_data_i,
    input logic                  evt_valid_i,
    input logic [RecW-1:0]       evt_data_i,
    input logic                  sweep_done_i,

    // unit status
    input probe_stat_t probe_stat_i,
    input dict_stat_t  dict_stat_i,
    input trans_stat_t trans_stat_i,
    input trig_stat_t  trig_stat_i,
    input match_stat_t match_stat_i,
    input trace_stat_t trace_stat_i
);

  `include "gz_assert.svh"

  localparam int unsigned WordW = 32;

  typedef logic [WordW-1:0] word_t;

  // register array bounds
  localparam reg_addr_t RegTblDataLast = RegTblData0 + reg_addr_t'(4 * 7);
  localparam reg_addr_t RegEvtDataLast = RegEvtData0 + reg_addr_t'(4 * 3);
  localparam reg_addr_t RegIdleIdLast = RegIdleId0 + reg_addr_t'(4 * (MaxIdle - 1));

  // TRACE FULL
  // The full bit is registered, so it reads one cycle late. It comes out of
  // the trace writer's free-space arithmetic late in the cycle, which left too
  // little time for the read mux and the output budget of prdata_o.
  logic trace_full_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trace_full_q <= 1'b0;
    end else begin
      trace_full_q <= trace_stat_i.full;
    end
  end

  // STATUS IMAGES
  word_t status_word;
  word_t evt_status_word;
  word_t trace_status_word;
  word_t sweep_status_word;

  assign status_word = {
    9'd0,
    trig_stat_i.level,
    6'd0,
    match_stat_i.txn_sat,
    trace_stat_i.error,
    trace_stat_i.idle,
    trace_stat_i.sweep_busy,
    tbl_busy_i,
    match_stat_i.full,
    trans_stat_i.full,
    dict_stat_i.full,
    state_i
  };
  assign evt_status_word = {17'd0, trig_stat_i.level, 7'd0, evt_valid_i};
  assign trace_status_word = {
    27'd0, trace_full_q, trace_stat_i.resp, trace_stat_i.error, trace_stat_i.idle
  };
  assign sweep_status_word = {
    29'd0, trace_stat_i.sweep_cancelled, sweep_done_i, trace_stat_i.sweep_busy
  };

  // READ MUX
  word_t hold_d;
  word_t hold_q;
  logic  hold_load;

  always_comb begin
    word_o = '0;
    hold_d = '0;
    hold_load = 1'b0;
    hit_o = 1'b1;

    if (addr_i >= RegTblData0 && addr_i <= RegTblDataLast) begin
      word_o = tbl_data_i[3'(addr_i[4:2]-RegTblData0[4:2])];
    end else if (addr_i >= RegEvtData0 && addr_i <= RegEvtDataLast) begin
      word_o = evt_data_i[WordW*addr_i[3:2]+:WordW];
    end else if (addr_i >= RegIdleId0 && addr_i <= RegIdleIdLast) begin
      word_o[31] = match_stat_i.idle_valid[addr_i[4:2]];
      word_o[IdW-1:0] = match_stat_i.idle_id[addr_i[4:2]];
    end else begin
      case (addr_i)
        RegStatus:    word_o = status_word;
        RegTblStatus: word_o = tbl_status_i;
        RegEvtStatus: word_o = evt_status_word;

        RegSamplesLo: begin
          word_o = probe_stat_i.samples[31:0];
          hold_d = probe_stat_i.samples[63:32];
          hold_load = 1'b1;
        end
        RegUnarmedLo: begin
          word_o = probe_stat_i.unarmed[31:0];
          hold_d = probe_stat_i.unarmed[63:32];
          hold_load = 1'b1;
        end
        RegTimestampLo: begin
          word_o = timestamp_i[31:0];
          hold_d = timestamp_i[63:32];
          hold_load = 1'b1;
        end
        RegStateOvfLo: begin
          word_o = dict_stat_i.ovf_count[31:0];
          hold_d = {16'd0, dict_stat_i.ovf_count[47:32]};
          hold_load = 1'b1;
        end
        RegTransOvfLo: begin
          word_o = trans_stat_i.ovf_count[31:0];
          hold_d = {16'd0, trans_stat_i.ovf_count[47:32]};
          hold_load = 1'b1;
        end
        RegSamplesHi, RegUnarmedHi, RegTimestampHi, RegStateOvfHi, RegTransOvfHi: begin
          word_o = hold_q;
        end
        RegStatesUsed: word_o = WordW'(dict_stat_i.used);
        RegTransUsed:  word_o = WordW'(trans_stat_i.used);
        RegTrigMerged: word_o = trig_stat_i.merged;
        RegEvtDrops:   word_o = trig_stat_i.drops;

        RegTxnUsed:    word_o = WordW'(match_stat_i.used);
        RegTxnNew:     word_o = match_stat_i.txn_new;
        RegTxnKnown:   word_o = match_stat_i.txn_known;
        RegTxnEmpty:   word_o = match_stat_i.txn_empty;
        RegTxnAbandon: word_o = match_stat_i.txn_abandoned;
        RegTxnRunaway: word_o = match_stat_i.txn_runaway;
        RegDropJobq:   word_o = match_stat_i.drop_jobq;
        RegDropRing:   word_o = match_stat_i.drop_ring;
        RegDropDir:    word_o = match_stat_i.drop_dir;
        RegDropPool:   word_o = match_stat_i.drop_pool;
        RegTxnLate:    word_o = match_stat_i.txn_late;
        RegPoolFree:   word_o = WordW'(match_stat_i.pool_free);

        RegTraceWrPtr:  word_o = trace_stat_i.wrptr;
        RegTraceLost:   word_o = trace_stat_i.lost;
        RegTraceStatus: word_o = trace_status_word;
        RegSweepStatus: word_o = sweep_status_word;

        default: hit_o = 1'b0;
      endcase
    end
  end

  // HOLDING REGISTER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= '0;
    end else if (read_i && hold_load) begin
      hold_q <= hold_d;
    end
  end

  // Pulses go to the interrupt logic, and the sweep record count has no
  // register in the map.
  logic unused_inputs;
  assign unused_inputs = ^{
    dict_stat_i.fail_pulse,
    trans_stat_i.fail_pulse,
    trig_stat_i.drop_pulse,
    trig_stat_i.merge_pulse,
    trig_stat_i.src_pulse,
    match_stat_i.fail_pulse,
    match_stat_i.drop_pulse,
    trace_stat_i.err_pulse,
    trace_stat_i.wmark_pulse,
    trace_stat_i.sweep_done_pulse,
    trace_stat_i.sweep_records
  };

  // ASSERTIONS
  `GZ_ASSERT_KNOWN_IF(a_word_known, word_o, read_i && hit_o)

endmodule
