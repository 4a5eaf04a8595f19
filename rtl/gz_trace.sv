// Trace writer: AXI4 burst writer of 128-bit records into a circular buffer, or a record stream.
module gz_trace
  import gz_pkg::*;
#(
    parameter int unsigned AxiAddrW   = 48,
    parameter int unsigned AxiIdW     = 4,
    parameter int unsigned Slots      = 4,   // outstanding bursts, a power of two
    parameter int unsigned MaxBurst   = 16,  // beats
    parameter int unsigned BufDepth   = 16,  // beats
    parameter int unsigned IssueBeats = 8,
    parameter int unsigned FlushWait  = 8    // cycles
) (
    input logic       clk_i,
    input logic       rst_ni,
    input trace_cfg_t cfg_i,
    input logic       err_clr_i,

    // event records
    output logic            evt_pop_o,
    input  logic            evt_empty_i,
    input  logic            evt_data_valid_i,
    input  logic [RecW-1:0] evt_data_i,

    // sweep records
    input  logic            swp_valid_i,
    output logic            swp_ready_o,
    input  logic [RecW-1:0] swp_data_i,

    // record stream
    output logic            rec_valid_o,
    input  logic            rec_ready_i,
    output logic [RecW-1:0] rec_data_o,

    // AXI4 write manager
    output logic [  AxiIdW-1:0] awid_o,
    output logic [AxiAddrW-1:0] awaddr_o,
    output logic [         7:0] awlen_o,
    output logic                awvalid_o,
    input  logic                awready_i,
    output logic [    RecW-1:0] wdata_o,
    output logic                wlast_o,
    output logic                wvalid_o,
    input  logic                wready_i,
    input  logic [  AxiIdW-1:0] bid_i,
    input  logic [         1:0] bresp_i,
    input  logic                bvalid_i,
    output logic                bready_o,

    output logic        idle_o,
    output logic        error_o,
    output logic [ 1:0] resp_o,
    output logic        full_o,
    output logic        err_pulse_o,
    output logic        wmark_pulse_o,
    output logic [31:0] wrptr_o,
    output logic [31:0] lost_o
);

  `include "gz_assert.svh"

  localparam int unsigned BufCntW = $clog2(BufDepth + 1);
  localparam int unsigned SlotW = $clog2(Slots);
  localparam int unsigned LenW = $clog2(MaxBurst + 1);
  localparam int unsigned WaitW = $clog2(FlushWait + 1);
  localparam int unsigned BeatBytes = 16;

  // PARAMETER CHECKS
  // Refused at elaboration, so no tool builds an illegal writer.
  if (Slots < 2 || (1 << SlotW) != Slots || Slots > (1 << AxiIdW)) begin : g_bad_slots
    $error("Slots must be a power of two from 2 to the number of AXI IDs");
  end
  if (MaxBurst < 1 || MaxBurst > 16 || MaxBurst > BufDepth) begin : g_bad_max_burst
    $error("MaxBurst must be 1 to 16 beats and at most BufDepth");
  end
  if (BufDepth < 2 || IssueBeats < 1 || IssueBeats >= BufDepth) begin : g_bad_issue_beats
    $error("IssueBeats must be 1 to BufDepth - 1");
  end
  if (FlushWait < 1) begin : g_bad_flush_wait
    $error("FlushWait must be at least one cycle");
  end

  typedef struct packed {
    logic [31:0]     offset;
    logic [LenW-1:0] beats;
  } burst_t;

  // BEAT BUFFER
  logic                            buf_push;
  logic   [    RecW-1:0]           buf_push_data;
  logic                            buf_pop;
  logic                            buf_valid;
  logic   [    RecW-1:0]           buf_data;
  logic   [ BufCntW-1:0]           buf_count;
  logic                            buf_in_ready;
  logic                            intake_idle;

  // unassigned beats and burst formation
  logic   [ BufCntW-1:0]           unassigned_q;
  logic   [ BufCntW-1:0]           unassigned_d;
  logic   [   WaitW-1:0]           wait_q;
  logic   [        31:0]           next_off_q;  // byte offset of the next burst
  logic                            aw_pending_q;
  logic   [AxiAddrW-1:0]           aw_addr_q;
  burst_t                          aw_burst_q;
  logic   [   SlotW-1:0]           aw_slot_q;
  logic                            issue;
  logic   [    LenW-1:0]           issue_beats;

  // outstanding bursts
  logic   [   Slots-1:0]           slot_valid_q;
  logic   [   Slots-1:0]           slot_done_q;
  logic   [   Slots-1:0]           slot_err_q;
  burst_t [   Slots-1:0]           slot_burst_q;
  logic   [   SlotW-1:0]           head_q;  // oldest outstanding, in issue order
  logic   [   SlotW-1:0]           tail_q;  // next slot to issue
  logic   [     SlotW:0]           outstanding_q;

  // write data channel
  logic   [    LenW-1:0]           w_left_q;  // beats left in the current W burst
  logic   [     SlotW:0]           w_bursts_q;  // bursts issued on AW whose data is not sent
  logic   [   Slots-1:0][LenW-1:0] w_len_q;
  logic   [   SlotW-1:0]           w_rd_q;
  logic   [   SlotW-1:0]           w_wr_q;

  // error and pointers
  logic                            error_q;
  logic                            failing_q;  // retiring bursts after an error
  logic                            rewind_valid_q;
  logic   [        31:0]           rewind_off_q;
  logic   [        31:0]           wrptr_q;
  logic   [        31:0]           lost_q;
  logic   [         1:0]           resp_q;
  logic                            wmark_hit_q;
  logic                            stopped;
  logic                            err_resp;  // error response taken in this cycle
  logic                            mem_enable;
  logic                            enable_q;
  logic                            restart;

  // SPACE
  // Offsets are kept below the buffer size, so one conditional add replaces the modulo.
  logic   [        32:0]           space_raw;
  logic   [        31:0]           space_bytes;
  logic   [AxiAddrW-1:0]           next_addr;
  logic   [    LenW-1:0]           beats_limit;
  logic   [        32:0]           unread_raw;
  logic   [        31:0]           unread_bytes;
  logic                            unread_reach;  // unread bytes at or above the watermark

  assign next_addr = cfg_i.base[AxiAddrW-1:0] + AxiAddrW'(next_off_q);

  // free space for the full flag, from the current read pointer
  assign space_raw = {1'b0, cfg_i.rdptr} - {1'b0, next_off_q} - 33'd16;
  assign space_bytes = space_raw[32] ? (cfg_i.rdptr - next_off_q - 32'd16 + cfg_i.size)
                                     : space_raw[31:0];

  // BURST LIMIT
  // The three bounds are registered, each clamped to a full burst, and only their least is
  // formed in the cycle of an issue. The bounds and the burst address lag next_off_q by a
  // cycle. The offset never moves in the cycle before an issue: an issue is followed by a
  // cycle of awvalid, and a rewind or restart blocks the next cycle through off_moved_q.
  logic [        32:0] room_q;  // read pointer - 16
  logic [        31:0] room_wrap_q;  // read pointer - 16 + size
  logic [        31:0] rdptr_q;
  logic                rdptr_moved;
  logic [        32:0] room_raw;
  logic [        31:0] room_bytes;
  logic [        31:0] to_end_bytes;
  logic [        12:0] to_page_bytes;
  logic [        27:0] beats_space;
  logic [        27:0] beats_end;
  logic [         8:0] beats_page;
  logic [    LenW-1:0] space_cap_d;
  logic [    LenW-1:0] end_cap_d;
  logic [    LenW-1:0] page_cap_d;
  logic [    LenW-1:0] space_cap_q;
  logic [    LenW-1:0] end_cap_q;
  logic [    LenW-1:0] page_cap_q;
  logic                end_near_q;  // the buffer end is a burst or less away
  logic [AxiAddrW-1:0] next_addr_q;
  logic                off_moved_q;

  assign rdptr_moved = cfg_i.rdptr != rdptr_q;
  assign room_raw = room_q - {1'b0, next_off_q};
  assign room_bytes = room_raw[32] ? (room_wrap_q - next_off_q) : room_raw[31:0];
  assign to_end_bytes = cfg_i.size - next_off_q;
  assign to_page_bytes = 13'd4096 - {1'b0, next_addr[11:0]};
  assign beats_space = room_bytes[31:4];
  assign beats_end = to_end_bytes[31:4];
  assign beats_page = to_page_bytes[12:4];

  // The space bound comes from the read pointer of two cycles before. It is zeroed when the
  // pointer moved in between, and the limit is zero in a cycle where the pointer moves, so a
  // stale pointer can make the space look smaller, never larger. TRACE_SIZE and TRACE_BASE
  // need no such guard, because they change only while the writer is disabled and idle.
  assign space_cap_d = rdptr_moved ? '0 :
                       (beats_space < 28'(MaxBurst)) ? LenW'(beats_space) : LenW'(MaxBurst);
  assign end_cap_d = (beats_end < 28'(MaxBurst)) ? LenW'(beats_end) : LenW'(MaxBurst);
  assign page_cap_d = (9'(beats_page) < 9'(MaxBurst)) ? LenW'(beats_page) : LenW'(MaxBurst);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rdptr_q <= '0;
      room_q <= '0;
      room_wrap_q <= '0;
      space_cap_q <= '0;
      end_cap_q <= '0;
      page_cap_q <= '0;
      end_near_q <= 1'b0;
      next_addr_q <= '0;
    end else begin
      rdptr_q <= cfg_i.rdptr;
      room_q <= {1'b0, cfg_i.rdptr} - 33'd16;
      room_wrap_q <= cfg_i.rdptr - 32'd16 + cfg_i.size;
      space_cap_q <= space_cap_d;
      end_cap_q <= end_cap_d;
      page_cap_q <= page_cap_d;
      end_near_q <= beats_end <= 28'(MaxBurst);
      next_addr_q <= next_addr;
    end
  end

  always_comb begin
    if (rdptr_moved) begin
      beats_limit = '0;
    end else if ((space_cap_q <= end_cap_q) && (space_cap_q <= page_cap_q)) begin
      beats_limit = space_cap_q;
    end else if (end_cap_q <= page_cap_q) begin
      beats_limit = end_cap_q;
    end else begin
      beats_limit = page_cap_q;
    end
  end

  assign unread_raw   = {1'b0, wrptr_q} - {1'b0, cfg_i.rdptr};
  assign unread_bytes = unread_raw[32] ? (unread_raw[31:0] + cfg_i.size) : unread_raw[31:0];

  // The watermark compare takes the signs of three sums of the pointers, each
  // with one carry chain, in place of the difference, the wrap add and the
  // compare in a row. A wrapped sum below zero (a read pointer past the size)
  // wraps again at 2^32 as unread_bytes does.
  // Only the top bits of the sums are read.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [34:0] reach_direct;  // wrptr - rdptr - wmark
  logic [34:0] wrap_sum;  // wrptr - rdptr + size
  logic [34:0] reach_wrap;  // wrptr - rdptr + size - wmark
  /* verilator lint_on UNUSEDSIGNAL */

  assign reach_direct = 35'(wrptr_q) - 35'(cfg_i.rdptr) - 35'(cfg_i.wmark);
  assign wrap_sum = 35'(wrptr_q) - 35'(cfg_i.rdptr) + 35'(cfg_i.size);
  assign reach_wrap = 35'(wrptr_q) - 35'(cfg_i.rdptr) + 35'(cfg_i.size) - 35'(cfg_i.wmark);

  always_comb begin
    if (!unread_raw[32]) begin
      unread_reach = !reach_direct[34];
    end else if (!wrap_sum[34]) begin
      unread_reach = !reach_wrap[34];
    end else begin
      unread_reach = !reach_wrap[34] || (reach_wrap[33:32] == 2'b11);
    end
  end

  // Enabling the writer starts the buffer over at offset zero. The restart waits until
  // no burst is in flight, so a late failure of an old burst cannot rewind into the new lap.
  logic restart_pend_q;

  logic restart_want;

  assign restart_want = restart_pend_q || (mem_enable && !enable_q);
  assign restart = restart_want && (outstanding_q == '0) && (w_bursts_q == '0) && !aw_pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
      restart_pend_q <= 1'b0;
    end else begin
      enable_q <= cfg_i.enable;
      if (restart) begin
        restart_pend_q <= 1'b0;
      end else if (mem_enable && !enable_q) begin
        restart_pend_q <= 1'b1;
      end
    end
  end

  // RECORD INTAKE
  assign mem_enable = cfg_i.enable && !cfg_i.stream;

  gz_trace_intake #(
      .BufDepth(BufDepth)
  ) u_intake (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .enable_i        (cfg_i.enable),
      .stream_i        (cfg_i.stream),
      .evt_pop_o       (evt_pop_o),
      .evt_empty_i     (evt_empty_i),
      .evt_data_valid_i(evt_data_valid_i),
      .evt_data_i      (evt_data_i),
      .swp_valid_i     (swp_valid_i),
      .swp_ready_o     (swp_ready_o),
      .swp_data_i      (swp_data_i),
      .buf_count_i     (buf_count),
      .buf_push_o      (buf_push),
      .buf_data_o      (buf_push_data),
      .rec_valid_o     (rec_valid_o),
      .rec_ready_i     (rec_ready_i),
      .rec_data_o      (rec_data_o),
      .idle_o          (intake_idle)
  );

  gz_fifo #(
      .Width(RecW),
      .Depth(BufDepth)
  ) u_beats (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_valid_i (buf_push),
      .in_ready_o (buf_in_ready),
      .in_data_i  (buf_push_data),
      .out_valid_o(buf_valid),
      .out_ready_i(buf_pop),
      .out_data_o (buf_data),
      .count_o    (buf_count)
  );

  // BURST FORMATION
  // A burst goes out once IssueBeats beats wait or the oldest waiting beat has waited FlushWait
  // cycles. An error response stops the issue in its own cycle, so no new AW follows it; this
  // is the one input on the issue path.
  assign err_resp = bvalid_i && bready_o && bresp_i[1];
  assign stopped = error_q || failing_q || rewind_valid_q || |(slot_valid_q & slot_err_q);
  assign issue = !aw_pending_q && !stopped && !err_resp && !restart_want && !off_moved_q && (outstanding_q < (SlotW + 1)'(Slots)) &&
                 (unassigned_q != '0) && (beats_limit != '0) &&
                 ((unassigned_q >= BufCntW'(IssueBeats)) || (wait_q >= WaitW'(FlushWait)) ||
                  (BufCntW'(beats_limit) <= unassigned_q));
  assign issue_beats = (BufCntW'(beats_limit) < unassigned_q) ? beats_limit : LenW'(unassigned_q);

  always_comb begin
    unassigned_d = unassigned_q + BufCntW'(buf_push);
    if (issue) begin
      unassigned_d = unassigned_d - BufCntW'(issue_beats);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unassigned_q <= '0;
      wait_q <= '0;
      aw_pending_q <= 1'b0;
      aw_burst_q <= '0;
      aw_addr_q <= '0;
      aw_slot_q <= '0;
      next_off_q <= '0;
      off_moved_q <= 1'b0;
    end else begin
      off_moved_q <= (rewind_valid_q && !error_q && outstanding_q == '0 && w_bursts_q == '0) ||
                     restart;
      unassigned_q <= unassigned_d;
      if (unassigned_d == '0 || issue) begin
        wait_q <= '0;
      end else if (wait_q != '1) begin
        wait_q <= wait_q + 1'b1;
      end

      if (issue) begin
        aw_pending_q <= 1'b1;
        aw_burst_q <= '{offset: next_off_q, beats: issue_beats};
        aw_addr_q <= next_addr_q;
        aw_slot_q <= tail_q;
        next_off_q <= (end_near_q && issue_beats == end_cap_q) ? '0 :
                      next_off_q + (32'(issue_beats) << 4);
      end else if (awvalid_o && awready_i) begin
        aw_pending_q <= 1'b0;
      end

      // rewind once every burst issued before the stop has answered and the error is cleared
      if (rewind_valid_q && !error_q && outstanding_q == '0 && w_bursts_q == '0) begin
        next_off_q <= rewind_off_q;
      end
      if (restart) begin
        next_off_q <= '0;
      end
    end
  end

  assign awvalid_o = aw_pending_q;
  assign awid_o = AxiIdW'(aw_slot_q);
  assign awaddr_o = aw_addr_q;
  assign awlen_o = 8'(aw_burst_q.beats - LenW'(1));

  // WRITE DATA
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_left_q <= '0;
      w_bursts_q <= '0;
      w_len_q <= '0;
      w_rd_q <= '0;
      w_wr_q <= '0;
    end else begin
      if (awvalid_o && awready_i) begin
        w_len_q[w_wr_q] <= aw_burst_q.beats;
        w_wr_q <= w_wr_q + 1'b1;
      end
      if (w_left_q == '0 && w_bursts_q != '0) begin
        w_left_q <= w_len_q[w_rd_q];
        w_rd_q   <= w_rd_q + 1'b1;
      end else if (wvalid_o && wready_i) begin
        w_left_q <= w_left_q - 1'b1;
      end
      w_bursts_q <= w_bursts_q + (SlotW + 1)'(awvalid_o && awready_i) -
                    (SlotW + 1)'(w_left_q == '0 && w_bursts_q != '0);
    end
  end

  assign wvalid_o = (w_left_q != '0) && buf_valid;
  assign wdata_o  = buf_data;
  assign wlast_o  = (w_left_q == LenW'(1));
  assign buf_pop  = wvalid_o && wready_i;

  // RESPONSES
  // bready stays low in reset, so no response is taken while the block is in reset.
  logic bready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bready_q <= 1'b0;
    end else begin
      bready_q <= 1'b1;
    end
  end

  assign bready_o = bready_q;

  logic retire;
  logic retire_ok;

  assign retire = slot_valid_q[head_q] && slot_done_q[head_q];
  assign retire_ok = retire && !slot_err_q[head_q] && !failing_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= '0;
      slot_done_q <= '0;
      slot_err_q <= '0;
      slot_burst_q <= '0;
      head_q <= '0;
      tail_q <= '0;
      outstanding_q <= '0;
      error_q <= 1'b0;
      failing_q <= 1'b0;
      rewind_valid_q <= 1'b0;
      rewind_off_q <= '0;
      wrptr_q <= '0;
      lost_q <= '0;
      resp_q <= '0;
    end else begin
      if (issue) begin
        slot_valid_q[tail_q] <= 1'b1;
        slot_done_q[tail_q] <= 1'b0;
        slot_err_q[tail_q] <= 1'b0;
        slot_burst_q[tail_q] <= '{offset: next_off_q, beats: issue_beats};
        tail_q <= tail_q + 1'b1;
      end

      // an error response in the cycle of a clear wins over the clear
      if (err_clr_i) begin
        error_q <= 1'b0;
      end
      if (bvalid_i && bready_o) begin
        slot_done_q[SlotW'(bid_i)] <= 1'b1;
        if (bresp_i[1]) begin
          slot_err_q[SlotW'(bid_i)] <= 1'b1;
          error_q <= 1'b1;
          resp_q <= bresp_i;
        end
      end

      if (retire) begin
        slot_valid_q[head_q] <= 1'b0;
        head_q <= head_q + 1'b1;
        if (retire_ok) begin
          wrptr_q <= (wrptr_q + 32'(slot_burst_q[head_q].beats) * BeatBytes == cfg_i.size) ? '0 :
                     wrptr_q + 32'(slot_burst_q[head_q].beats) * BeatBytes;
        end else begin
          if (!failing_q) begin
            rewind_off_q   <= slot_burst_q[head_q].offset;
            rewind_valid_q <= 1'b1;
          end
          failing_q <= 1'b1;
          lost_q <= (lost_q > ~32'(slot_burst_q[head_q].beats)) ? '1 :
                    lost_q + 32'(slot_burst_q[head_q].beats);
        end
      end

      outstanding_q <= outstanding_q + (SlotW + 1)'(issue) - (SlotW + 1)'(retire);

      // the failing run ends with the last outstanding burst
      if (failing_q && outstanding_q == '0 && !issue) begin
        failing_q <= 1'b0;
      end

      if (rewind_valid_q && !error_q && outstanding_q == '0 && w_bursts_q == '0) begin
        rewind_valid_q <= 1'b0;
      end
      // The pointer reads zero from the enable on and old bursts leave it there, so
      // software never takes the old buffer's offsets for unread records of the new one.
      if (restart_want) begin
        wrptr_q <= '0;
      end
      if (restart) begin
        rewind_valid_q <= 1'b0;
      end
    end
  end

  // WATERMARK
  // The mark is judged on the new buffer alone, so it waits for the start-over.
  logic wmark_reach;

  assign wmark_reach = mem_enable && !restart_want && (cfg_i.wmark != '0) && unread_reach;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wmark_hit_q <= 1'b0;
    end else begin
      wmark_hit_q <= wmark_reach;
    end
  end

  assign wmark_pulse_o = wmark_reach && !wmark_hit_q;
  assign err_pulse_o = err_resp && !error_q;
  assign error_o = error_q;
  assign resp_o = resp_q;
  // While the start-over waits, the space is that of the new buffer from offset zero.
  assign full_o = mem_enable && (restart_want ? (cfg_i.rdptr - 32'(BeatBytes) < 32'(BeatBytes)) :
                                                (space_bytes < 32'(BeatBytes)));
  assign wrptr_o = wrptr_q;
  assign lost_o = lost_q;
  assign idle_o = intake_idle && !buf_valid && (outstanding_q == '0) && !aw_pending_q &&
                  (w_bursts_q == '0) && (w_left_q == '0);

  logic unused_trace;
  assign unused_trace = ^{bid_i, room_bytes[3:0], to_end_bytes[3:0], to_page_bytes[3:0], buf_in_ready};

  // ASSERTIONS
  `GZ_ASSERT(a_buf_room, buf_push |-> buf_in_ready)
  `GZ_ASSERT(a_unread_reach, unread_reach == (unread_bytes >= cfg_i.wmark))
  `GZ_ASSERT(a_aw_stable, awvalid_o && !awready_i |=> awvalid_o && $stable(awaddr_o) && $stable
                          (awlen_o))
  `GZ_ASSERT(a_w_stable, wvalid_o && !wready_i |=> wvalid_o && $stable(wdata_o) && $stable(wlast_o))
  `GZ_ASSERT(a_b_known_slot,
             bvalid_i |-> slot_valid_q[SlotW'(bid_i)] && !slot_done_q[SlotW'(bid_i)])
  `GZ_ASSERT(a_outstanding_range, outstanding_q <= (SlotW + 1)'(Slots))
  `GZ_ASSERT(a_aw_addr,
             awvalid_o |-> awaddr_o == cfg_i.base[AxiAddrW-1:0] + AxiAddrW'(aw_burst_q.offset))
  `GZ_ASSERT(a_no_4k_cross,
             awvalid_o |-> ({1'b0, awaddr_o[11:0]} + {1'b0, awlen_o, 4'h0} + 13'd16 <= 13'd4096))
  `GZ_ASSERT(a_unassigned_bound, unassigned_q <= buf_count + BufCntW'(buf_push))
  `GZ_ASSERT(a_no_issue_on_error, err_resp |=> !$rose(awvalid_o))
  `GZ_ASSERT(a_wrptr_cleared, mem_enable && !enable_q |=> wrptr_q == '0)
  `GZ_ASSERT(a_wrptr_waits, restart_pend_q |-> wrptr_q == '0)
  `GZ_ASSERT(a_wmark_waits, restart_want |-> !wmark_pulse_o && !wmark_hit_q)

`ifndef SYNTHESIS
  // the bounds from the current read pointer and offset
  logic [LenW-1:0] space_ref;
  logic [LenW-1:0] limit_ref;

  always_comb begin
    space_ref = (space_bytes[31:4] < 28'(MaxBurst)) ? LenW'(space_bytes[31:4]) : LenW'(MaxBurst);
    limit_ref = space_ref;
    if (beats_end < 28'(limit_ref)) limit_ref = LenW'(beats_end);
    if (9'(beats_page) < 9'(limit_ref)) limit_ref = LenW'(beats_page);
  end

  // A space bound taken from an older read pointer is never above the current one.
  `GZ_ASSERT(a_space_not_stale, !rdptr_moved && $stable(next_off_q) && $stable(cfg_i.size) &&
                                $past(cfg_i.size, 2) == cfg_i.size |-> space_cap_q <= space_ref)
  `GZ_ASSERT(a_limit_least, issue |-> beats_limit == limit_ref)
  `GZ_ASSERT(a_end_wrap, issue |-> (end_near_q && issue_beats == end_cap_q) ==
                                   (32'(issue_beats) * BeatBytes == to_end_bytes))
`endif

endmodule
