// Idle detector and compressor front: run symbols to tokens, framing and signature.
module gz_comp
  import gz_pkg::*;
#(
    parameter int unsigned SigBits = SigW
) (
    input logic clk_i,
    input logic rst_ni,
    input cfg_t cfg_i,
    input logic arm_i,
    input logic clear_i,
    input id_slot_t slot_i,  // stage 5
    output logic tok_valid_o,  // tokens of the open transaction, in order
    output logic [TokW-1:0] tok_o,
    output logic tok_first_o,  // first token of a transaction
    output txn_close_t close_o,  // stage 8 after the closing or cut sample
    output logic abandon_o,  // the open transaction was abandoned, its tokens are void
    output logic idle_o,
    output comp_stat_t stat_o
);

  `include "gz_assert.svh"

  import gz_comp_pkg::*;

  localparam int unsigned QueueDepth = 32;
  localparam int unsigned QueueBound = 17;  // most entries ever held at one sample per cycle
  localparam int unsigned QueueCountW = $clog2(QueueDepth) + 1;

  // ACTIVE CONFIGURATION
  // The other configuration fields belong to other units.
  logic unused_cfg;

  assign unused_cfg = ^cfg_i;

  logic [9:0] threshold_q;
  logic       learn_en_q;
  logic [3:0] max_depth_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      threshold_q <= 10'd16;
      learn_en_q  <= 1'b0;
      max_depth_q <= 4'(MaxDepth);
    end else if (arm_i) begin
      // Out-of-range values cannot be written through the registers; clamp them anyway.
      threshold_q <= (cfg_i.idle_threshold < 10'(2)) ? 10'(2) : cfg_i.idle_threshold;
      learn_en_q <= cfg_i.learn_en;
      max_depth_q <= (cfg_i.max_depth < 4'(MinDepth)) ? 4'(MinDepth) :
                     (cfg_i.max_depth > 4'(MaxDepth)) ? 4'(MaxDepth) : cfg_i.max_depth;
    end
  end

  // IDLE DETECTOR
  comp_evt_t evt;
  logic      txn_open;

  gz_idle u_idle (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .threshold_i (threshold_q),
      .learn_en_i  (learn_en_q),
      .slot_i      (slot_i),
      .evt_o       (evt),
      .open_o      (txn_open),
      .idle_valid_o(stat_o.idle_valid),
      .idle_id_o   (stat_o.idle_id)
  );

  // COMPRESSOR STEP
  logic            put_en;
  logic [     2:0] put_offset;
  ent_t            put_entry;
  logic            fix_en;
  logic [     2:0] fix_offset;
  logic [RunW-1:0] fix_payload;
  logic            rewind_en;
  logic [     2:0] rewind;
  logic [     3:0] pending;
  logic            cut;
  logic            empty;
  logic            abandon;
  logic            core_busy;

  gz_comp_core #(
      .SigBits(SigBits)
  ) u_core (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .max_depth_i  (max_depth_q),
      .evt_i        (evt),
      .put_en_o     (put_en),
      .put_offset_o (put_offset),
      .put_entry_o  (put_entry),
      .fix_en_o     (fix_en),
      .fix_offset_o (fix_offset),
      .fix_payload_o(fix_payload),
      .rewind_en_o  (rewind_en),
      .rewind_o     (rewind),
      .pending_o    (pending),
      .close_o      (close_o),
      .cut_o        (cut),
      .empty_o      (empty),
      .abandon_o    (abandon),
      .busy_o       (core_busy)
  );

  // TOKEN QUEUE
  logic                   queue_empty;
  logic [QueueCountW-1:0] queue_count;

  gz_comp_queue #(
      .Depth(QueueDepth)
  ) u_queue (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .put_en_i     (put_en),
      .put_offset_i (put_offset),
      .put_entry_i  (put_entry),
      .fix_en_i     (fix_en),
      .fix_offset_i (fix_offset),
      .fix_payload_i(fix_payload),
      .rewind_en_i  (rewind_en),
      .rewind_i     (rewind),
      .pending_i    (pending),
      .tok_valid_o  (tok_valid_o),
      .tok_o        (tok_o),
      .tok_first_o  (tok_first_o),
      .abandon_o    (abandon_o),
      .empty_o      (queue_empty),
      .count_o      (queue_count)
  );

  // COUNTERS
  logic [31:0] empty_cnt_q;
  logic [31:0] abandon_cnt_q;
  logic [31:0] runaway_cnt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      empty_cnt_q   <= '0;
      abandon_cnt_q <= '0;
      runaway_cnt_q <= '0;
    end else if (clear_i) begin
      empty_cnt_q   <= '0;
      abandon_cnt_q <= '0;
      runaway_cnt_q <= '0;
    end else begin
      if (empty && (empty_cnt_q != '1)) empty_cnt_q <= empty_cnt_q + 1'b1;
      if (abandon && (abandon_cnt_q != '1)) abandon_cnt_q <= abandon_cnt_q + 1'b1;
      if (cut && (runaway_cnt_q != '1)) runaway_cnt_q <= runaway_cnt_q + 1'b1;
    end
  end

  assign stat_o.txn_empty = empty_cnt_q;
  assign stat_o.txn_abandoned = abandon_cnt_q;
  assign stat_o.txn_runaway = runaway_cnt_q;

  // DRAIN STATUS
  logic evt_busy;

  assign evt_busy = evt.sym_valid || evt.open || evt.close || evt.abandon;
  assign idle_o   = !slot_i.valid && !txn_open && !evt_busy && !core_busy && queue_empty;

  // ASSERTIONS
  // The assertion macros read rst_ni in disable iff, which is no synchronous use of the reset.
  /* verilator lint_off SYNCASYNCNET */
`ifndef SYNTHESIS
  // Token count check: each token group ends exactly at its close record count.
  localparam int unsigned CheckDepth = 16;

  logic [CheckDepth-1:0][8:0] check_count_q;  // close counts whose tokens are not all sent
  logic [3:0] check_head_q;
  logic [3:0] check_tail_q;
  logic [4:0] check_used_q;
  logic [8:0] group_count_q;
  logic group_done_q;
  logic [8:0] group_count_d;
  logic [8:0] check_front;
  logic check_avail;
  logic group_hit;
  logic group_over;
  logic first_early;

  assign check_avail = (check_used_q != '0) || close_o.valid;
  assign check_front = (check_used_q != '0) ? check_count_q[check_head_q] : close_o.tokens;
  assign group_count_d = !tok_valid_o ? group_count_q : tok_first_o ? 9'd1 : group_count_q + 9'd1;
  assign group_hit = tok_valid_o && check_avail && (group_count_d == check_front);
  assign group_over = tok_valid_o && check_avail && (group_count_d > check_front);
  assign first_early = tok_valid_o && tok_first_o && !group_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_count_q <= '0;
      check_head_q  <= '0;
      check_tail_q  <= '0;
      check_used_q  <= '0;
      group_count_q <= '0;
      group_done_q  <= 1'b1;
    end else begin
      if (close_o.valid) begin
        check_count_q[check_tail_q] <= close_o.tokens;
        check_tail_q <= check_tail_q + 4'd1;
      end
      if (group_hit) check_head_q <= check_head_q + 4'd1;
      check_used_q  <= check_used_q + 5'(close_o.valid) - 5'(group_hit);
      group_count_q <= group_count_d;
      if (abandon_o || group_hit) group_done_q <= 1'b1;
      else if (tok_valid_o) group_done_q <= 1'b0;
    end
  end

  logic tok_is_state;
  logic tok_is_run;
  logic tok_is_block;

  assign tok_is_state = tok_valid_o && (tok_o[TokW-1-:2] == TOK_STATE);
  assign tok_is_run   = tok_valid_o && (tok_o[TokW-1-:2] == TOK_RUN);
  assign tok_is_block = tok_valid_o && (tok_o[TokW-1-:2] == TOK_BLOCK);

  `GZ_ASSERT(a_group_count, !group_over)
  `GZ_ASSERT(a_group_order, !first_early)
  `GZ_ASSERT(a_check_depth, check_used_q < 5'(CheckDepth))
  `GZ_ASSERT(a_idle_all_sent, idle_o |-> group_done_q && check_used_q == '0)
  `GZ_ASSERT(a_tok_kind, tok_valid_o |-> tok_is_state || tok_is_run || tok_is_block)
  `GZ_ASSERT(a_first_is_state, tok_valid_o && tok_first_o |-> tok_is_state)
  `GZ_ASSERT(a_run_after_state, tok_is_run |-> $past(tok_is_state))
`endif

  `GZ_ASSERT(a_queue_bound, queue_count <= QueueCountW'(QueueBound))
  `GZ_ASSERT_MUTEX(a_close_abandon_src, cut, abandon)
  `GZ_ASSERT_KNOWN_IF(a_tok_known, tok_o, tok_valid_o)
  `GZ_ASSERT_KNOWN_IF(a_close_known, close_o, close_o.valid)
  /* verilator lint_on SYNCASYNCNET */

endmodule
