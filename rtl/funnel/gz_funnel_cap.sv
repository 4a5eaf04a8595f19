// Capture control: run state, pointers, fill level, post count and the START and STOP records.
module gz_funnel_cap
  import gz_funnel_pkg::*;
#(
    parameter int unsigned Inputs = 8,
    parameter int unsigned Entries = 4096,
    localparam int unsigned AddrW = $clog2(Entries)
) (
    input  logic              clk_i,
    input  logic              rst_ni,

    input  cfg_t              cfg_i,
    input  logic [Inputs-1:0] input_en_i,
    input  logic [LevelW-1:0] watermark_i,
    input  logic              arm_i,
    input  logic              disarm_i,
    input  logic              capture_i,

    input  logic              start_grant_i,
    input  logic              cap_grant_i,
    input  logic              stop_grant_i,
    input  logic              ord_grant_i,
    output logic              open_o,
    output logic              start_pend_o,
    output start_rec_t        start_rec_o,
    output logic              stop_pend_o,
    output stop_rec_t         stop_rec_o,
    output logic [AddrW-1:0]  wr_addr_o,

    input  logic              fetch_i,
    input  logic              rd_load_i,
    input  logic              rdptr_we_i,
    input  logic [AddrW-1:0]  rdptr_i,
    output logic [AddrW-1:0]  rdptr_o,
    output logic              fetch_ok_o,

    output run_state_e        state_o,
    output cap_status_t       status_o,
    output logic [TsW-1:0]    now_o,
    output logic              irq_stopped_o,
    output logic              irq_level_o
);

  `include "gz_assert.svh"

  localparam int unsigned LvlW = AddrW + 1;
  localparam int unsigned FillW = AddrW + 2;  // granted level plus kept entries, up to Entries + 1
  localparam logic [LvlW-1:0] LevelFull = LvlW'(Entries);

  // TIMESTAMP
  // The counter runs in two halves. The carry into the upper half is decided
  // a cycle early, so no 64-bit carry chain lies in one cycle.
  localparam int unsigned TsHalfW = TsW / 2;

  logic [TsHalfW-1:0] now_low_q;
  logic [TsHalfW-1:0] now_high_q;
  logic               now_carry_q;  // low half wraps at the next edge
  logic [    TsW-1:0] now;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_low_q   <= '0;
      now_high_q  <= '0;
      now_carry_q <= 1'b0;
    end else begin
      now_low_q   <= now_low_q + 1'b1;
      now_carry_q <= now_low_q == {{(TsHalfW - 1) {1'b1}}, 1'b0};
      if (now_carry_q) begin
        now_high_q <= now_high_q + 1'b1;
      end
    end
  end

  assign now = {now_high_q, now_low_q};
  assign now_o = now;

  // GRANTS
  logic grant;
  logic free;

  assign grant = start_grant_i || cap_grant_i || stop_grant_i || ord_grant_i;
  assign free = rd_load_i && cfg_i.fifo;

  // PENDING WRITE
  // The entry granted at the last edge is written at this one; its kind
  // decides the wrapped flag, TRIG_ENTRY and the stopped interrupt.
  logic wr_pend_q;
  logic start_wr_q;
  logic cap_wr_q;
  logic stop_wr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_pend_q  <= 1'b0;
      start_wr_q <= 1'b0;
      cap_wr_q   <= 1'b0;
      stop_wr_q  <= 1'b0;
    end else begin
      wr_pend_q  <= grant;
      start_wr_q <= start_grant_i;
      cap_wr_q   <= cap_grant_i;
      stop_wr_q  <= stop_grant_i;
    end
  end

  // WRITE POINTER AND COMMITTED COUNTS
  // The committed write pointer in the cycle after a grant is the index of
  // the granted entry, so it drives the buffer's write address directly.
  logic [ AddrW-1:0] wrptr_q;
  logic [CountW-1:0] entry_count_q;
  logic              wrapped_q;
  logic              trig_valid_q;
  logic [ AddrW-1:0] trig_entry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wrptr_q       <= '0;
      entry_count_q <= '0;
      wrapped_q     <= 1'b0;
      trig_valid_q  <= 1'b0;
      trig_entry_q  <= '0;
    end else if (arm_i) begin
      wrptr_q       <= '0;
      entry_count_q <= '0;
      wrapped_q     <= 1'b0;
      trig_valid_q  <= 1'b0;
      trig_entry_q  <= '0;
    end else if (wr_pend_q) begin
      wrptr_q       <= wrptr_q + 1'b1;
      entry_count_q <= entry_count_q + 1'b1;
      if (wrptr_q == '1) begin
        wrapped_q <= 1'b1;
      end
      if (cap_wr_q) begin
        trig_valid_q <= 1'b1;
        trig_entry_q <= wrptr_q;
      end
    end
  end

  assign wr_addr_o = wrptr_q;

  // COMMITTED LEVEL
  // Circular mode counts writes up to Entries; FIFO mode also frees.
  logic [LvlW-1:0] level_q;
  logic [LvlW-1:0] level_d;

  always_comb begin
    level_d = level_q;
    if (arm_i) begin
      level_d = '0;
    end else if (cfg_i.fifo) begin
      level_d = level_q + LvlW'(wr_pend_q) - LvlW'(free);
    end else if (wr_pend_q && level_q != LevelFull) begin
      level_d = level_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_q <= '0;
    end else begin
      level_q <= level_d;
    end
  end

  // GRANTED LEVEL AND ROOM
  // Counted in FIFO mode only. The capture record's grant moves one entry
  // from kept to granted, so it leaves the fill unchanged. The room flag is
  // the fill of the next cycle compared ahead of the grant, which arrives late.
  logic [ LvlW-1:0] glevel_q;
  logic [ LvlW-1:0] glevel_d;
  logic             cap_done_q;  // capture record granted since ARM
  logic [FillW-1:0] fill;
  logic             fill_up;
  logic             room_next;
  logic             room_q;

  always_comb begin
    glevel_d = glevel_q;
    if (arm_i) begin
      glevel_d = '0;
    end else if (cfg_i.fifo) begin
      glevel_d = glevel_q + LvlW'(grant) - LvlW'(free);
    end
  end

  assign fill = FillW'(glevel_q) + (cap_done_q ? FillW'(1) : FillW'(2));
  assign fill_up = grant && !cap_grant_i && cfg_i.fifo;

  always_comb begin
    case ({fill_up, free})
      2'b10:   room_next = fill < FillW'(Entries - 1);
      2'b01:   room_next = fill < FillW'(Entries + 1);
      default: room_next = fill < FillW'(Entries);
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      glevel_q   <= '0;
      cap_done_q <= 1'b0;
      room_q     <= 1'b1;
    end else begin
      glevel_q   <= glevel_d;
      cap_done_q <= !arm_i && (cap_done_q || cap_grant_i);
      room_q     <= arm_i || room_next;
    end
  end

  // RUN STATE
  run_state_e   state_q;
  run_state_e   state_d;
  stop_reason_e reason_q;
  stop_reason_e reason_d;
  logic         capturing;
  logic         post_stop;
  logic         full_stop;
  logic         stop;

  logic [PtrW-1:0] post_left_q;  // ordinary grants still to come in POST

  assign capturing = (state_q == StArmed) || (state_q == StPost);
  assign post_stop = (state_q == StPost)
                     && ((cap_grant_i && cfg_i.post_count == '0)
                         || (ord_grant_i && post_left_q == PtrW'(1)));
  assign full_stop = cfg_i.fifo && cfg_i.stop_full && !room_next;
  assign stop = capturing && (disarm_i || post_stop || full_stop);

  always_comb begin
    state_d  = state_q;
    reason_d = reason_q;
    if (arm_i) begin
      state_d = StArmed;
    end else if (stop) begin
      state_d = StStopped;
      if (disarm_i) begin
        reason_d = StopDisarm;
      end else if (post_stop) begin
        reason_d = StopPostCount;
      end else begin
        reason_d = StopFull;
      end
    end else if (capture_i && state_q == StArmed) begin
      state_d = StPost;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= StDisarmed;
      reason_q    <= StopPostCount;
      post_left_q <= '0;
    end else begin
      state_q  <= state_d;
      reason_q <= reason_d;
      if (arm_i) begin
        post_left_q <= '0;
      end else if (cap_grant_i) begin
        post_left_q <= cfg_i.post_count;
      end else if (ord_grant_i && state_q == StPost) begin
        post_left_q <= post_left_q - 1'b1;
      end
    end
  end

  assign state_o = state_q;

  // OPEN
  assign open_o = capturing && (!cfg_i.fifo || room_q);

  // START RECORD
  // Mode, stop-when-full and POST_COUNT are read from cfg_i in the cycle of
  // the START grant, the cycle after ARM, when the applied values are new.
  logic                    start_pend_q;
  logic [       TsW-1:0]   arm_time_q;
  logic [    Inputs-1:0]   arm_input_en_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_pend_q <= 1'b0;
    end else if (arm_i) begin
      start_pend_q <= 1'b1;
    end else if (start_grant_i) begin
      start_pend_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (arm_i) begin
      arm_time_q     <= now;
      arm_input_en_q <= input_en_i;
    end
  end

  always_comb begin
    start_rec_o            = '0;
    start_rec_o.time_stamp = arm_time_q;
    start_rec_o.fifo       = cfg_i.fifo;
    start_rec_o.stop_full  = cfg_i.stop_full;
    start_rec_o.input_en   = MaxInputs'(arm_input_en_q);
    start_rec_o.post_count = cfg_i.post_count;
  end

  assign start_pend_o = start_pend_q;

  // STOP RECORD
  logic              stop_pend_q;
  logic [   TsW-1:0] stop_time_q;
  logic [CountW-1:0] stop_entries_q;  // entries granted since ARM, plus STOP itself

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stop_pend_q    <= 1'b0;
      stop_entries_q <= CountW'(1);
    end else begin
      if (stop) begin
        stop_pend_q <= 1'b1;
      end else if (stop_grant_i) begin
        stop_pend_q <= 1'b0;
      end
      if (arm_i) begin
        stop_entries_q <= CountW'(1);
      end else if (grant) begin
        stop_entries_q <= stop_entries_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (stop) begin
      stop_time_q <= now;
    end
  end

  always_comb begin
    stop_rec_o            = '0;
    stop_rec_o.time_stamp = stop_time_q;
    stop_rec_o.reason     = reason_q;
    stop_rec_o.entries    = stop_entries_q;
  end

  assign stop_pend_o = stop_pend_q;

  // CAPTURE RECORD PENDING
  // Own copy of the matrix's capture register, for the busy flag.
  logic cap_pend_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cap_pend_q <= 1'b0;
    end else if (capture_i) begin
      cap_pend_q <= 1'b1;
    end else if (cap_grant_i) begin
      cap_pend_q <= 1'b0;
    end
  end

  // READ POINTER
  logic [AddrW-1:0] rdptr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rdptr_q <= '0;
    end else if (arm_i) begin
      rdptr_q <= '0;
    end else if (fetch_i) begin
      rdptr_q <= rdptr_q + 1'b1;
    end else if (rdptr_we_i) begin
      rdptr_q <= rdptr_i;
    end
  end

  assign rdptr_o = rdptr_q;
  assign fetch_ok_o = cfg_i.fifo ? (level_q != '0) : (wrapped_q || rdptr_q < wrptr_q);

  // STATUS
  always_comb begin
    status_o                  = '0;
    status_o.state            = state_q;
    status_o.wrapped          = wrapped_q;
    status_o.busy             = start_pend_q || cap_pend_q || stop_pend_q;
    status_o.reason           = reason_q;
    status_o.wrptr            = PtrW'(wrptr_q);
    status_o.rdptr            = PtrW'(rdptr_q);
    status_o.level            = LevelW'(level_q);
    status_o.trig_entry_valid = trig_valid_q;
    status_o.trig_entry       = PtrW'(trig_entry_q);
    status_o.entry_count      = entry_count_q;
  end

  // INTERRUPTS
  assign irq_stopped_o = stop_wr_q;
  assign irq_level_o = cfg_i.fifo && (LevelW'(level_d) > watermark_i);

  // UNUSED
  logic unused_cfg;
  assign unused_cfg = ^{cfg_i.chan_in, cfg_i.chan_halt, cfg_i.cap_mask, cfg_i.up_mask};

  // ASSERTIONS
  `GZ_ASSERT_INIT(a_entries_pow2, (1 << AddrW) == Entries && Entries >= 1024)
  `GZ_ASSERT_INIT(a_level_width, LvlW <= LevelW && AddrW <= PtrW)
  `GZ_ASSERT_INIT(a_inputs_range, Inputs >= 2 && Inputs <= MaxInputs)

  // commands
  `GZ_ASSERT(a_arm_allowed, arm_i |-> !capturing && !status_o.busy)
  `GZ_ASSERT(a_disarm_allowed, disarm_i |-> capturing)
  `GZ_ASSERT(a_capture_armed, capture_i |-> state_q == StArmed)
  `GZ_ASSERT_MUTEX(a_arm_disarm, arm_i, disarm_i)
  `GZ_ASSERT(a_fetch_allowed, fetch_i |-> fetch_ok_o)
  `GZ_ASSERT_MUTEX(a_fetch_rdptr_we, fetch_i, rdptr_we_i)
  `GZ_ASSERT(a_rdptr_we_circular, rdptr_we_i |-> !cfg_i.fifo && !arm_i)
  `GZ_ASSERT(a_fetch_no_arm, fetch_i || rd_load_i |-> !arm_i)

  // grants
  `GZ_ASSERT(a_one_grant, $onehot0({start_grant_i, cap_grant_i, stop_grant_i, ord_grant_i}))
  `GZ_ASSERT(a_no_grant_at_arm, arm_i |-> !grant)
  `GZ_ASSERT(a_start_granted, start_pend_q |-> start_grant_i)
  `GZ_ASSERT(a_cap_granted, cap_pend_q && !start_pend_q |-> cap_grant_i)
  `GZ_ASSERT(a_stop_granted, stop_pend_q && !start_pend_q && !cap_pend_q |-> stop_grant_i)
  `GZ_ASSERT(a_start_grant_pend, start_grant_i |-> start_pend_q)
  `GZ_ASSERT(a_cap_grant_pend, cap_grant_i |-> cap_pend_q)
  `GZ_ASSERT(a_stop_grant_pend, stop_grant_i |-> stop_pend_q)
  `GZ_ASSERT(a_ord_grant_open, ord_grant_i |-> open_o)
  `GZ_ASSERT(a_post_after_record, ord_grant_i && state_q == StPost |-> cap_done_q)
  `GZ_ASSERT(a_post_left, ord_grant_i && state_q == StPost |-> post_left_q != '0)
  `GZ_ASSERT_MUTEX(a_capture_cap_grant, capture_i, cap_grant_i)

  // levels and pointers
  `GZ_ASSERT(a_level_range, level_q <= LevelFull && glevel_q <= LevelFull)
  `GZ_ASSERT(a_room_exact, room_q == (fill < FillW'(Entries)))
  `GZ_ASSERT(a_fill_bound, capturing && cfg_i.fifo |-> fill <= FillW'(Entries))
  `GZ_ASSERT(a_level_committed, cfg_i.fifo |-> glevel_q == level_q + LvlW'(wr_pend_q))
  `GZ_ASSERT(a_free_level, free |-> level_q != '0)
  `GZ_ASSERT(a_circular_glevel, !cfg_i.fifo |-> glevel_q == '0)
  `GZ_ASSERT(a_count_level, !cfg_i.fifo && !wrapped_q |-> CountW'(level_q) == entry_count_q)
  `GZ_ASSERT(a_wrptr_count, wrptr_q == entry_count_q[AddrW-1:0])
  `GZ_ASSERT(a_entries_granted, stop_entries_q == entry_count_q + CountW'(wr_pend_q) + CountW'(1))
  `GZ_ASSERT(a_start_first, start_wr_q |-> wrptr_q == '0 && entry_count_q == '0)
  `GZ_ASSERT(a_arm_write, arm_i |-> !wr_pend_q || stop_wr_q)  // STOP may be written at ARM

  // timestamp
  `GZ_ASSERT(a_now_carry, now_carry_q == (&now_low_q))
  `GZ_ASSERT(a_now_step, $past(rst_ni) |-> now == $past(now) + 1'b1)

  // states and records
  `GZ_ASSERT(a_stop_pend_stopped, stop_pend_q |-> state_q == StStopped)
  `GZ_ASSERT(a_start_after_arm, start_pend_q |-> $past(arm_i))
  `GZ_ASSERT(a_post_has_record, state_q == StPost |-> cap_pend_q || cap_done_q)
  `GZ_ASSERT(a_trig_entry, trig_valid_q |-> cap_done_q)
  `GZ_ASSERT_KNOWN_IF(a_control_known, {state_q, open_o, start_pend_q, stop_pend_q, wr_pend_q,
                                        level_q, glevel_q, rdptr_q, wrptr_q}, 1'b1)

  `GZ_COVER(c_full_stop, stop && !disarm_i && !post_stop)
  `GZ_COVER(c_full_stop_free, full_stop && free && grant)
  `GZ_COVER(c_capture_disarm, capture_i && disarm_i)
  `GZ_COVER(c_capture_full, capture_i && full_stop)
  `GZ_COVER(c_arm_stop_write, arm_i && stop_wr_q)
  `GZ_COVER(c_level_entries, level_q == LevelFull)
  `GZ_COVER(c_wrap, wr_pend_q && wrptr_q == '1)

endmodule
