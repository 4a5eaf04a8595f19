// Harness for gz_trace against an unconstrained AXI subordinate and legal software.
module fv_trace
  import gz_pkg::*;
#(
    parameter int unsigned Slots      = 4,
    parameter int unsigned MaxBurst   = 16,
    parameter int unsigned BufDepth   = 16,
    parameter int unsigned IssueBeats = 8,
    parameter int unsigned FlushWait  = 8,
    parameter bit          ReadJumps  = 1'b1
) (
    input logic        clk_i,
    input logic        rst_ni,
    input logic [63:0] free_i
);

  `include "gz_assert.svh"

  localparam int unsigned AxiAddrW = 16;
  localparam int unsigned AxiIdW = $clog2(Slots);
  localparam int unsigned Ids = Slots;
  localparam int unsigned QueueDepth = 2 * Slots;
  localparam int unsigned QueuePtrW = $clog2(QueueDepth);
  localparam int unsigned BeatBytes = 16;

  // DUT PORTS
  trace_cfg_t                cfg;
  logic                      err_clr;
  logic                      evt_pop;
  logic                      evt_empty;
  logic                      evt_data_valid_q;
  logic                      swp_valid_q;
  logic                      swp_ready;
  logic       [  AxiIdW-1:0] awid;
  logic       [AxiAddrW-1:0] awaddr;
  logic       [         7:0] awlen;
  logic                      awvalid;
  logic                      awready;
  logic       [    RecW-1:0] wdata;
  logic                      wlast;
  logic                      wvalid;
  logic                      wready;
  logic       [  AxiIdW-1:0] bid;
  logic       [         1:0] bresp;
  logic                      bvalid;
  logic                      bready;
  logic                      idle;
  logic                      error;
  logic                      wmark_pulse;
  logic       [        31:0] wrptr;

  // SOFTWARE
  // Base, size and watermark are taken in reset and then held. The read pointer
  // is zero while the writer is disabled. It advances over unread records, or
  // jumps to any aligned offset in the buffer, as a register write allows. The
  // bounded run leaves the jumps out, because they make it four times as slow.
  // The writer may be enabled at any time, with or without the error set.
  logic       [AxiAddrW-1:0] base_q;
  logic       [        31:0] size_q;
  logic       [        31:0] wmark_q;
  logic                      enable_q;
  logic       [        31:0] rdptr_q;
  logic       [        31:0] rdptr_jump;
  logic                      enable_toggle;

  assign enable_toggle = &free_i[13:10];
  assign rdptr_jump = {16'd0, free_i[60:49], 4'h0};

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      base_q  <= {free_i[27:16], 4'h0};
      size_q  <= 32'd256 + {19'd0, free_i[36:28], 4'h0};
      wmark_q <= {20'd0, free_i[44:37], 4'h0};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
      rdptr_q  <= '0;
    end else begin
      if (enable_toggle) begin
        enable_q <= !enable_q;
      end
      if (!enable_q) begin
        rdptr_q <= '0;
      end else if (ReadJumps && free_i[15]) begin
        if (rdptr_jump < size_q) begin
          rdptr_q <= rdptr_jump;
        end
      end else if (free_i[14] && rdptr_q != wrptr) begin
        rdptr_q <= (rdptr_q + BeatBytes == size_q) ? '0 : rdptr_q + BeatBytes;
      end
    end
  end

  always_comb begin
    cfg        = '0;
    cfg.enable = enable_q;
    cfg.base   = 48'(base_q);
    cfg.size   = size_q;
    cfg.rdptr  = rdptr_q;
    cfg.wmark  = wmark_q;
  end

  // TRACE_ERR_CLR is refused unless the error is set. It may come in the cycle of a
  // new error response, which then wins.
  assign err_clr = free_i[9] && error;

  // RECORD SOURCES
  // Event data follow a pop by one cycle; a sweep record waits for its ready.
  assign evt_empty = free_i[7];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_data_valid_q <= 1'b0;
      swp_valid_q <= 1'b0;
    end else begin
      evt_data_valid_q <= evt_pop;
      if (swp_valid_q && swp_ready) begin
        swp_valid_q <= 1'b0;
      end else if (free_i[8]) begin
        swp_valid_q <= 1'b1;
      end
    end
  end

  gz_trace #(
      .AxiAddrW  (AxiAddrW),
      .AxiIdW    (AxiIdW),
      .Slots     (Slots),
      .MaxBurst  (MaxBurst),
      .BufDepth  (BufDepth),
      .IssueBeats(IssueBeats),
      .FlushWait (FlushWait)
  ) u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_i           (cfg),
      .err_clr_i       (err_clr),
      .evt_pop_o       (evt_pop),
      .evt_empty_i     (evt_empty),
      .evt_data_valid_i(evt_data_valid_q),
      .evt_data_i      ('0),
      .swp_valid_i     (swp_valid_q),
      .swp_ready_o     (swp_ready),
      .swp_data_i      ('0),
      .rec_valid_o     (),
      .rec_ready_i     (1'b1),
      .rec_data_o      (),
      .awid_o          (awid),
      .awaddr_o        (awaddr),
      .awlen_o         (awlen),
      .awvalid_o       (awvalid),
      .awready_i       (awready),
      .wdata_o         (wdata),
      .wlast_o         (wlast),
      .wvalid_o        (wvalid),
      .wready_i        (wready),
      .bid_i           (bid),
      .bresp_i         (bresp),
      .bvalid_i        (bvalid),
      .bready_o        (bready),
      .idle_o          (idle),
      .error_o         (error),
      .resp_o          (),
      .full_o          (),
      .err_pulse_o     (),
      .wmark_pulse_o   (wmark_pulse),
      .wrptr_o         (wrptr),
      .lost_o          ()
  );

  // SUBORDINATE
  // Ready signals are free. A response may come for any burst whose AW and last
  // W beat were taken, in any order; it is held until bready.
  logic                              aw_fire;
  logic                              w_fire;
  logic                              b_fire;
  logic [QueueDepth-1:0][AxiIdW-1:0] wq_id_q;  // bursts awaiting data, in AW order
  logic [QueueDepth-1:0][       4:0] wq_beats_q;
  logic [ QueuePtrW-1:0]             wq_rd_q;
  logic [ QueuePtrW-1:0]             wq_wr_q;
  logic [   QueuePtrW:0]             wq_count_q;
  logic [           4:0]             w_sent_q;  // beats of the head burst sent
  logic [       Ids-1:0][       2:0] b_owed_q;  // bursts per ID whose response may come
  logic                              b_hold_q;
  logic [    AxiIdW-1:0]             b_hold_id_q;
  logic [           1:0]             b_hold_resp_q;
  logic [    AxiIdW-1:0]             b_pick;

  assign awready = free_i[0];
  assign wready  = free_i[1];
  assign b_pick  = free_i[3+:AxiIdW];

  // Errors are one response in eight, so long error-free runs occur in simulation.
  always_comb begin
    if (b_hold_q) begin
      bvalid = 1'b1;
      bid    = b_hold_id_q;
      bresp  = b_hold_resp_q;
    end else begin
      bvalid = free_i[2] && (b_owed_q[b_pick] != '0);
      bid    = b_pick;
      bresp  = {&free_i[47:45], free_i[48]};
    end
  end

  assign aw_fire = awvalid && awready;
  assign w_fire  = wvalid && wready;
  assign b_fire  = bvalid && bready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wq_id_q       <= '0;
      wq_beats_q    <= '0;
      wq_rd_q       <= '0;
      wq_wr_q       <= '0;
      wq_count_q    <= '0;
      w_sent_q      <= '0;
      b_owed_q      <= '0;
      b_hold_q      <= 1'b0;
      b_hold_id_q   <= '0;
      b_hold_resp_q <= '0;
    end else begin
      if (aw_fire) begin
        wq_id_q[wq_wr_q]    <= awid;
        wq_beats_q[wq_wr_q] <= 5'(awlen) + 5'd1;
        wq_wr_q             <= wq_wr_q + 1'b1;
      end
      if (w_fire) begin
        if (wlast) begin
          w_sent_q <= '0;
          wq_rd_q  <= wq_rd_q + 1'b1;
        end else begin
          w_sent_q <= w_sent_q + 5'd1;
        end
      end
      wq_count_q <= wq_count_q + (QueuePtrW + 1)'(aw_fire) - (QueuePtrW + 1)'(w_fire && wlast);

      for (int id = 0; id < Ids; id++) begin
        b_owed_q[id] <= b_owed_q[id] +
                        3'(w_fire && wlast && wq_id_q[wq_rd_q] == AxiIdW'(id)) -
                        3'(b_fire && bid == AxiIdW'(id));
      end
      b_hold_q      <= bvalid && !bready;
      b_hold_id_q   <= bid;
      b_hold_resp_q <= bresp;
    end
  end

  // SHADOW OF ISSUED BURSTS
  // A burst is new when awvalid rises; it is kept under its ID until it retires.
  logic                    awvalid_prev_q;
  logic                    new_burst;
  logic [AxiIdW-1:0]       next_id_q;
  logic [   Ids-1:0]       sh_valid_q;
  logic [   Ids-1:0]       sh_answered_q;
  logic [   Ids-1:0]       sh_okay_q;
  logic [   Ids-1:0][31:0] sh_offset_q;
  logic [   Ids-1:0][ 4:0] sh_beats_q;
  logic [AxiIdW-1:0]       head_q;
  logic                    poison_q;  // a failed burst retired in this run
  logic [      31:0]       wrptr_prev_q;
  logic                    enable_rose_q;  // enabled in the last cycle
  logic                    enable_prev_q;
  logic [       2:0]       stall_q;  // cycles an okay head has waited
  logic                    head_ok;
  logic                    head_fail;
  logic                    old_retire;  // an okay burst issued before the last enable
  logic                    advance;
  logic [      31:0]       head_end;
  logic [      31:0]       aw_offset;
  logic [      12:0]       aw_page_end;
  logic [      31:0]       aw_end;
  logic [       3:0]       aw_outstanding_q;  // AW taken, response not yet
  logic                    blocked_q;  // an error response was seen
  logic                    cleared_q;  // and software has cleared it since
  logic                    blocked_prev_q;
  logic                    unblock_prev_q;  // cleared, and every old burst answered
  logic [   Ids-1:0]       sh_valid_d;
  logic                    restarted_q;  // enabled, no burst issued since
  logic                    restarted_busy_q;  // and a burst was in flight at the enable
  logic [      31:0]       rdptr_prev_q;  // read pointer in the cycle of the issue
  logic [      32:0]       free_raw;
  logic [      32:0]       free_bytes;  // bytes from the new burst up to rdptr - 16

  assign new_burst = awvalid && !awvalid_prev_q;
  assign head_ok = sh_valid_q[head_q] && sh_answered_q[head_q] && sh_okay_q[head_q] && !poison_q;
  assign head_fail = sh_valid_q[head_q] && sh_answered_q[head_q] && (!sh_okay_q[head_q] || poison_q);
  assign head_end = (sh_offset_q[head_q] + 32'(sh_beats_q[head_q]) * BeatBytes == size_q) ? '0 :
                    sh_offset_q[head_q] + 32'(sh_beats_q[head_q]) * BeatBytes;
  // The write pointer drops to zero at the edge after an enable and stays there
  // while old bursts answer, so the shadow retires an okay old burst without
  // an advance.
  assign advance = (wrptr != wrptr_prev_q) && !enable_rose_q;
  assign old_retire = restarted_q && head_ok;
  assign aw_offset = 32'(AxiAddrW'(awaddr - base_q));
  assign aw_page_end = {1'b0, awaddr[11:0]} + {1'b0, awlen, 4'h0} + 13'd16;
  assign aw_end = aw_offset + {20'd0, awlen, 4'h0} + 32'd16;
  assign free_raw = 33'(rdptr_prev_q) + 33'(size_q) - 33'd16 - 33'(aw_offset);
  assign free_bytes = (free_raw >= 33'(size_q)) ? free_raw - 33'(size_q) : free_raw;

  always_comb begin
    sh_valid_d = sh_valid_q;
    if (advance || head_fail || old_retire) begin
      sh_valid_d[head_q] = 1'b0;
    end
    if (new_burst) begin
      sh_valid_d[awid] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      awvalid_prev_q   <= 1'b0;
      next_id_q        <= '0;
      sh_valid_q       <= '0;
      sh_answered_q    <= '0;
      sh_okay_q        <= '0;
      sh_offset_q      <= '0;
      sh_beats_q       <= '0;
      head_q           <= '0;
      poison_q         <= 1'b0;
      wrptr_prev_q     <= '0;
      enable_rose_q    <= 1'b0;
      enable_prev_q    <= 1'b0;
      stall_q          <= '0;
      aw_outstanding_q <= '0;
      blocked_q        <= 1'b0;
      cleared_q        <= 1'b0;
      blocked_prev_q   <= 1'b0;
      unblock_prev_q   <= 1'b0;
      restarted_q      <= 1'b0;
      restarted_busy_q <= 1'b0;
      rdptr_prev_q     <= '0;
    end else begin
      awvalid_prev_q <= awvalid;
      rdptr_prev_q   <= rdptr_q;
      wrptr_prev_q   <= wrptr;
      enable_prev_q  <= enable_q;
      enable_rose_q  <= enable_q && !enable_prev_q;
      blocked_prev_q <= blocked_q;
      unblock_prev_q <= blocked_q && cleared_q && (sh_valid_q & ~sh_answered_q) == '0 &&
                        wq_count_q == '0;
      if (enable_q && !enable_prev_q) begin
        restarted_q <= 1'b1;
        restarted_busy_q <= awvalid || aw_outstanding_q != '0;
      end else if (new_burst) begin
        restarted_q <= 1'b0;
        restarted_busy_q <= 1'b0;
      end
      sh_valid_q <= sh_valid_d;

      if (new_burst) begin
        next_id_q           <= next_id_q + 1'b1;
        sh_answered_q[awid] <= 1'b0;
        sh_okay_q[awid]     <= 1'b0;
        sh_offset_q[awid]   <= aw_offset;
        sh_beats_q[awid]    <= 5'(awlen) + 5'd1;
      end
      if (b_fire) begin
        sh_answered_q[bid] <= 1'b1;
        sh_okay_q[bid]     <= !bresp[1];
      end
      if (advance || head_fail || old_retire) begin
        head_q <= head_q + 1'b1;
      end
      if (sh_valid_d == '0) begin
        poison_q <= 1'b0;
      end else if (head_fail) begin
        poison_q <= 1'b1;
      end
      stall_q <= (head_ok && !advance && !restarted_q) ? stall_q + 3'd1 : '0;

      aw_outstanding_q <= aw_outstanding_q + 4'(aw_fire) - 4'(b_fire);

      // The set wins over a clear in the same cycle.
      if (b_fire && bresp[1]) begin
        blocked_q <= 1'b1;
        cleared_q <= 1'b0;
      end else if (blocked_q) begin
        if (err_clr) begin
          cleared_q <= 1'b1;
        end
        if (cleared_q && (sh_valid_q & ~sh_answered_q) == '0 && wq_count_q == '0) begin
          blocked_q <= 1'b0;
        end
      end
    end
  end


  // INDUCTION INVARIANTS
  // The writer's slots and the shadow above agree up to the cycle that the
  // shadow lags: a burst shows in the shadow one cycle after its AW rises, and
  // an okay burst leaves it one cycle after the writer retires it.
  localparam int unsigned SlotW = AxiIdW;

  typedef logic [31:0] offset_t;

  function automatic offset_t burst_end(offset_t offset, logic [4:0] beats, offset_t size);
    offset_t sum;
    sum = offset + 32'(beats) * BeatBytes;
    return (sum == size) ? '0 : sum;
  endfunction

  logic [ SlotW-1:0] lag;  // slots the shadow head is behind the writer's
  logic [   SlotW:0] outstanding;
  logic [   SlotW:0] written;  // oldest slots whose data is sent
  logic              stopped;  // by a failed burst, not by the error flag
  logic              inv_env;
  logic              inv_slots;
  logic              inv_shadow;
  logic              inv_chain;
  logic              inv_data;
  logic              inv_beats;
  logic              inv_errors;
  logic              inv_ahead;

  assign lag = u_dut.head_q - head_q;
  assign outstanding = u_dut.outstanding_q;
  assign written = outstanding - (SlotW + 1)'(u_dut.aw_pending_q) - (SlotW + 1)'(wq_count_q);
  assign stopped = u_dut.failing_q || u_dut.rewind_valid_q ||
                   (u_dut.slot_valid_q & u_dut.slot_err_q) != '0;

  // software and the subordinate
  assign inv_env = size_q[3:0] == '0 && size_q >= 32'd256 && size_q <= 32'd8432 &&
                   base_q[3:0] == '0 && rdptr_q[3:0] == '0 && rdptr_q < size_q &&
                   (enable_prev_q || rdptr_q == '0) && u_dut.enable_q == enable_prev_q &&
                   (!u_dut.restart_pend_q || restarted_q) && !b_hold_q;

  // slot ring, AW stage and every slot's burst
  always_comb begin
    logic [SlotW-1:0] position;
    logic [SlotW-1:0] slot;
    offset_t          offset;
    logic [11:0]      page_offset;
    logic [4:0]       beats;
    logic [3:0]       open;

    inv_slots = u_dut.outstanding_q <= (SlotW + 1)'(Slots) &&
                u_dut.tail_q == u_dut.head_q + SlotW'(outstanding) &&
                wq_count_q <= outstanding - (SlotW + 1)'(u_dut.aw_pending_q) &&
                next_id_q == u_dut.tail_q - SlotW'(new_burst);
    if (u_dut.aw_pending_q) begin
      inv_slots &= outstanding != '0 && u_dut.aw_slot_q == u_dut.tail_q - 1'b1 &&
                   u_dut.aw_burst_q == u_dut.slot_burst_q[u_dut.aw_slot_q] &&
                   !u_dut.slot_done_q[u_dut.aw_slot_q];
    end
    open = '0;
    for (int i = 0; i < Slots; i++) begin
      position = SlotW'(i) - u_dut.head_q;
      offset = u_dut.slot_burst_q[i].offset;
      beats = 5'(u_dut.slot_burst_q[i].beats);
      page_offset = offset[11:0] + base_q[11:0];
      inv_slots &= u_dut.slot_valid_q[i] == ((SlotW + 1)'(position) < outstanding);
      if (u_dut.slot_valid_q[i]) begin
        inv_slots &= beats != '0 && beats <= 5'(MaxBurst) && offset[3:0] == '0 &&
                     offset + 32'(beats) * BeatBytes <= size_q &&
                     32'(beats) * BeatBytes < size_q &&
                     {1'b0, page_offset} + 13'(beats) * 13'd16 <= 13'd4096 &&
                     (!u_dut.slot_err_q[i] || u_dut.slot_done_q[i]);
        if ((SlotW + 1)'(position) < written) begin
          inv_slots &= b_owed_q[i] == 3'(!u_dut.slot_done_q[i]);
        end else begin
          inv_slots &= b_owed_q[i] == '0 && !u_dut.slot_done_q[i];
        end
        open += 4'(!u_dut.slot_done_q[i]);
      end else begin
        inv_slots &= b_owed_q[i] == '0;
      end
    end
    inv_slots &= aw_outstanding_q == open - 4'(u_dut.aw_pending_q);

    // bursts waiting for their data, oldest first
    for (int j = 0; j < QueueDepth; j++) begin
      if (j < int'(wq_count_q)) begin
        slot = u_dut.head_q + SlotW'(written) + SlotW'(j);
        inv_slots &= wq_id_q[wq_rd_q+QueuePtrW'(j)] == slot &&
                     wq_beats_q[wq_rd_q+QueuePtrW'(j)] == 5'(u_dut.slot_burst_q[slot].beats);
      end
    end
  end

  // shadow against the slots
  always_comb begin
    inv_shadow = (lag == '0 || lag == SlotW'(1)) && (lag == '0 || (sh_valid_q[head_q] &&
                 sh_answered_q[head_q] && (advance || old_retire) == head_ok)) &&
                 (lag != '0 || !advance) &&
                 (!(poison_q || (lag != '0 && !sh_okay_q[head_q])) || u_dut.failing_q) &&
                 (!u_dut.failing_q || poison_q || (lag != '0 && !sh_okay_q[head_q]) ||
                  outstanding == '0) &&
                 (stall_q == '0 || (stall_q == 3'd1 && (advance || old_retire)));
    for (int i = 0; i < Slots; i++) begin
      inv_shadow &= sh_valid_q[i] == ((u_dut.slot_valid_q[i] && !(new_burst && awid == AxiIdW'(i)))
                    || (lag != '0 && head_q == AxiIdW'(i)));
      if (sh_valid_q[i]) begin
        inv_shadow &= sh_offset_q[i] == u_dut.slot_burst_q[i].offset &&
                      sh_beats_q[i] == 5'(u_dut.slot_burst_q[i].beats) &&
                      sh_answered_q[i] == u_dut.slot_done_q[i] &&
                      (!sh_answered_q[i] || sh_okay_q[i] == !u_dut.slot_err_q[i]);
      end
    end
    if (restarted_q && !u_dut.restart_pend_q) begin
      inv_shadow &= u_dut.aw_pending_q ? (new_burst && u_dut.aw_burst_q.offset == '0) :
                    (u_dut.next_off_q == '0 && outstanding == '0 && sh_valid_q == '0 &&
                     !u_dut.rewind_valid_q);
    end
  end

  // outstanding bursts in a row from the write pointer
  always_comb begin
    logic [SlotW-1:0] slot;
    logic [SlotW-1:0] last;

    // While the start-over waits the pointer is zero, and the old lap's offsets
    // are dropped at the start-over.
    inv_chain = u_dut.wrptr_q[3:0] == '0 && u_dut.wrptr_q < size_q &&
                u_dut.next_off_q[3:0] == '0 && u_dut.next_off_q < size_q &&
                (!u_dut.failing_q || u_dut.rewind_valid_q) &&
                (!u_dut.rewind_valid_q || u_dut.failing_q || outstanding == '0);
    if (u_dut.restart_pend_q) begin
      inv_chain &= u_dut.wrptr_q == '0;
    end else begin
      inv_chain &= !u_dut.rewind_valid_q || u_dut.rewind_off_q == u_dut.wrptr_q;
    end
    last = u_dut.tail_q - 1'b1;
    if (outstanding == '0) begin
      inv_chain &= u_dut.rewind_valid_q || u_dut.restart_pend_q ||
                   u_dut.next_off_q == u_dut.wrptr_q;
    end else begin
      inv_chain &= u_dut.next_off_q == burst_end(u_dut.slot_burst_q[last].offset,
                                                 5'(u_dut.slot_burst_q[last].beats), size_q);
      if (!u_dut.failing_q && !u_dut.restart_pend_q) begin
        inv_chain &= u_dut.slot_burst_q[u_dut.head_q].offset == u_dut.wrptr_q;
      end
    end
    for (int j = 0; j + 1 < Slots; j++) begin
      slot = u_dut.head_q + SlotW'(j);
      if ((SlotW + 1)'(j + 1) < outstanding) begin
        inv_chain &= u_dut.slot_burst_q[slot+1'b1].offset ==
                     burst_end(u_dut.slot_burst_q[slot].offset,
                               5'(u_dut.slot_burst_q[slot].beats), size_q);
      end
    end
  end

  // write data channel
  always_comb begin
    inv_data = wq_count_q == (QueuePtrW + 1)'(u_dut.w_bursts_q) +
               (QueuePtrW + 1)'(u_dut.w_left_q != '0) &&
               wq_wr_q - wq_rd_q == QueuePtrW'(wq_count_q) &&
               u_dut.w_wr_q - u_dut.w_rd_q == SlotW'(u_dut.w_bursts_q) &&
               (u_dut.w_left_q != '0 ? (w_sent_q + 5'(u_dut.w_left_q) == wq_beats_q[wq_rd_q]) :
                                       (w_sent_q == '0));
    for (int j = 0; j < Slots; j++) begin
      if (j < int'(u_dut.w_bursts_q)) begin
        inv_data &= 5'(u_dut.w_len_q[u_dut.w_rd_q+SlotW'(j)]) ==
                    wq_beats_q[wq_rd_q+QueuePtrW'(u_dut.w_left_q != '0)+QueuePtrW'(j)];
      end
    end
  end

  // beats in the buffer
  always_comb begin
    int unsigned beats;

    beats = int'(u_dut.unassigned_q) + int'(u_dut.w_left_q);
    if (u_dut.aw_pending_q) begin
      beats += int'(u_dut.aw_burst_q.beats);
    end
    for (int j = 0; j < Slots; j++) begin
      if (j < int'(u_dut.w_bursts_q)) begin
        beats += int'(u_dut.w_len_q[u_dut.w_rd_q+SlotW'(j)]);
      end
    end
    inv_beats = u_dut.u_intake.pop_pending_q == evt_data_valid_q &&
                int'(u_dut.buf_count) + int'(u_dut.u_intake.pop_pending_q) < BufDepth &&
                int'(u_dut.buf_count) == beats;
  end

  // error flag and stop
  assign inv_errors = u_dut.error_q == (blocked_q && !cleared_q) &&
                      (!blocked_q || stopped ||
                       ((sh_valid_q & ~sh_answered_q) == '0 && wq_count_q == '0));

  // terms of the burst limit and address taken a cycle ahead, or their reset values
  assign inv_ahead = (u_dut.room_q == {1'b0, u_dut.rdptr_q} - 33'd16 &&
                      u_dut.room_wrap_q == u_dut.rdptr_q - 32'd16 + size_q &&
                      (u_dut.next_addr_q == base_q + AxiAddrW'(u_dut.next_off_q) ||
                       u_dut.aw_pending_q || u_dut.off_moved_q)) ||
                     (u_dut.room_q == '0 && u_dut.room_wrap_q == '0 && u_dut.rdptr_q == '0 &&
                      u_dut.next_off_q == '0 && u_dut.next_addr_q == '0 &&
                      u_dut.space_cap_q == '0);

  // PROOF FORM
`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
  end

  // reach of the bounded run
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      r_four_out : cover (aw_outstanding_q == 4'(Ids));
      r_error : cover (blocked_q);
      r_resume : cover (new_burst && !blocked_q && cleared_q);
      r_advance : cover (advance);
      r_restart_error : cover (enable_q && !enable_prev_q && error);
      r_restart_busy : cover (enable_q && !enable_prev_q && error && aw_outstanding_q != '0);
      r_new_lap_busy : cover (new_burst && restarted_busy_q);
      r_old_okay : cover (old_retire && enable_q);
      r_clear_race : cover (err_clr && b_fire && bresp[1]);
      r_space_full : cover (new_burst && 33'({awlen, 4'h0}) + 33'd16 == free_bytes);
    end
  end
`endif

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      // outstanding and burst shape
      p_aw_max_four : assert (!awvalid || aw_outstanding_q < 4'(Ids));
      p_aw_4k : assert (!awvalid || aw_page_end <= 13'd4096);
      p_aw_buffer_end : assert (!awvalid || aw_end <= size_q);
      p_aw_len : assert (!awvalid || awlen < 8'(MaxBurst));
      p_aw_id_in_turn : assert (!new_burst || awid == next_id_q);
      p_aw_id_free : assert (!new_burst || !sh_valid_q[awid]);
      p_aw_space : assert (!new_burst || 33'({awlen, 4'h0}) + 33'd16 <= free_bytes);

      // write data against the AW lengths
      p_w_after_aw : assert (!w_fire || wq_count_q != '0);
      p_w_last : assert (!w_fire || wlast == (w_sent_q + 5'd1 == wq_beats_q[wq_rd_q]));
      p_w_idle : assert (!idle || (wq_count_q == '0 && w_sent_q == '0));
      p_wq_room : assert (wq_count_q <= (QueuePtrW + 1)'(Ids));

      // write pointer in issue order over okay bursts
      p_wrptr_okay : assert (!advance || head_ok);
      p_wrptr_from : assert (!advance || wrptr_prev_q == sh_offset_q[head_q]);
      p_wrptr_to : assert (!advance || wrptr == head_end);
      p_wrptr_cleared : assert (!restarted_q || wrptr == '0);
      p_wmark_waits : assert (!wmark_pulse || !((restarted_q && sh_valid_q != '0) ||
                                                (enable_q && !enable_prev_q)));
      p_wrptr_moves : assert (stall_q < 3'd4);
      p_restart_offset : assert (!(new_burst && restarted_q) || aw_offset == '0);
      p_restart_quiet : assert (!(new_burst && restarted_q) ||
                                (wrptr == '0 && sh_valid_q == '0 && aw_outstanding_q == '0));

      // stop after an error
      p_stop_after_error : assert (!new_burst || !blocked_prev_q || unblock_prev_q);
      p_error_flag : assert (!blocked_q || cleared_q || error);
    end
  end

  // The bounded runs leave the invariants out, because they slow every step.
`ifdef FV_PROVE
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      p_inv_env : assert (inv_env);
      p_inv_slots : assert (inv_slots);
      p_inv_shadow : assert (inv_shadow);
      p_inv_chain : assert (inv_chain);
      p_inv_data : assert (inv_data);
      p_inv_beats : assert (inv_beats);
      p_inv_errors : assert (inv_errors);
      p_inv_ahead : assert (inv_ahead);
    end
  end
`endif

  // SIMULATION FORM
  `GZ_ASSERT(a_aw_max_four, awvalid |-> aw_outstanding_q < 4'(Ids))
  `GZ_ASSERT(a_aw_4k, awvalid |-> 13'(awaddr[11:0]) + 13'({awlen, 4'h0}) + 13'd16 <= 13'd4096)
  `GZ_ASSERT(a_aw_buffer_end, awvalid |-> aw_offset + 32'({awlen, 4'h0}) + 32'd16 <= size_q)
  `GZ_ASSERT(a_aw_id_in_turn, $rose(awvalid) |-> awid == next_id_q)
  `GZ_ASSERT(a_aw_space, $rose(awvalid) |-> 33'({awlen, 4'h0}) + 33'd16 <= free_bytes)
  `GZ_ASSERT(a_w_after_aw, wvalid && wready |-> wq_count_q != '0)
  `GZ_ASSERT(a_w_last, wvalid && wready |-> wlast == (w_sent_q + 5'd1 == wq_beats_q[wq_rd_q]))
  `GZ_ASSERT(a_w_idle, idle |-> wq_count_q == '0 && w_sent_q == '0)
  `GZ_ASSERT(a_wrptr_okay, advance |-> head_ok)
  `GZ_ASSERT(a_wrptr_step, advance |-> $past(wrptr)
                           == sh_offset_q[head_q] && wrptr == head_end)
  `GZ_ASSERT(a_wrptr_moves, head_ok && !restarted_q |-> ##[0:3] (!$stable(wrptr) || restarted_q))
  `GZ_ASSERT(a_wrptr_cleared, restarted_q |-> wrptr == '0)
  `GZ_ASSERT(a_wmark_waits, wmark_pulse |-> !((restarted_q && sh_valid_q != '0) ||
                                              (enable_q && !enable_prev_q)))
  `GZ_ASSERT(a_restart_offset, $rose(awvalid) && restarted_q |-> aw_offset == '0)
  `GZ_ASSERT(a_restart_quiet, $rose(awvalid) && restarted_q |-> wrptr == '0 && sh_valid_q == '0
                              && aw_outstanding_q == '0)
  `GZ_ASSERT(a_stop_after_error, $rose(awvalid) |-> !$past(blocked_q) || unblock_prev_q)
  `GZ_ASSERT(a_error_flag, blocked_q && !cleared_q |-> error)
  `GZ_ASSERT(a_inv_env, inv_env)
  `GZ_ASSERT(a_inv_slots, inv_slots)
  `GZ_ASSERT(a_inv_shadow, inv_shadow)
  `GZ_ASSERT(a_inv_chain, inv_chain)
  `GZ_ASSERT(a_inv_data, inv_data)
  `GZ_ASSERT(a_inv_beats, inv_beats)
  `GZ_ASSERT(a_inv_errors, inv_errors)
  `GZ_ASSERT(a_inv_ahead, inv_ahead)
  `GZ_COVER(c_four_out, aw_outstanding_q == 4'(Ids))
  `GZ_COVER(c_error_then_resume, $fell(blocked_q))
  `GZ_COVER(c_wrap, advance && wrptr == '0)
  `GZ_COVER(c_restart_error, $rose(enable_q) && error)
  `GZ_COVER(c_restart_busy, $rose(enable_q) && error && aw_outstanding_q != '0)
  `GZ_COVER(c_new_lap_busy, $rose(awvalid) && restarted_busy_q)
  `GZ_COVER(c_old_okay, old_retire && enable_q)

endmodule
