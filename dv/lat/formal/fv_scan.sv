// Harness for the scanner: a timeout or mark only for the owner its compare read.
module fv_scan
  import gz_lat_pkg::*;
#(
    parameter int unsigned IdW   = 2,
    parameter int unsigned AddrW = 1,
    parameter int unsigned Slots = 64
) (
    input logic        clk_i,
    input logic        rst_ni,
    input logic [63:0] free_i
);

  `include "gz_assert.svh"

  localparam int unsigned SlotW = $clog2(Slots);
  localparam int unsigned ClockW = 12;  // wraps often, so old marks occur in simulation
  localparam int unsigned OutPad = StgSrc - 2;  // stages from the confirm to tmo_o

  typedef logic [Slots-1:0] vec_t;
  typedef logic [SlotW-1:0] slot_t;

  // Owner of a slot as a compare reads it, and what happened to the slot since
  typedef struct packed {
    slot_t             slot;
    logic              live;      // a compare that started after reset
    logic              dirty;     // an event on the slot from the edge before the compare's read
    logic              moved;     // an event on the slot after the marks landed
    logic              valid;
    logic              reported;
    logic              old;
    logic [ClassW-1:0] cls;
    logic [IdW-1:0]    id;
  } shadow_t;

  // TABLE
  // The table is replaced by its contract with the scanner: up to two
  // retirements of valid slots and one allocation or takeover of any slot at
  // an edge, announced on slot_evt at the next cycle with the new payload,
  // and the scanner's marks dropped on a slot that has an event at their edge.
  // Slot choice and ID matching are the table's own proof.
  logic [ClockW-1:0] clock_q;
  lat_slot_evt_t [2:0] event_d;
  vec_t event_now;  // allocated, taken over or retired at the coming edge
  vec_t alloc_now;
  vec_t valid_q;
  vec_t reported_q;
  vec_t old_q;
  logic [Slots-1:0][IdW-1:0] id_q;
  logic [Slots-1:0][ClassW-1:0] cls_q;
  logic [IdW-1:0] new_id;
  logic [ClassW-1:0] new_cls;
  lat_slot_evt_t [2:0] slot_evt_q;
  logic pay_we_q;
  logic [SlotMaxW-1:0] pay_slot_q;
  lat_scan_pay_t pay_q;
  lat_scan_set_t scan_set;
  logic [SlotMaxW-1:0] scan_slot;
  lat_slot_state_t scan_state;
  vec_t scan_hit;

  // Events come at a quarter of the rate they could, so timeouts survive in simulation.
  always_comb begin
    event_d = '0;
    event_d[0].valid = free_i[0] && free_i[1] && valid_q[free_i[7:2]];
    event_d[0].slot = SlotMaxW'(free_i[7:2]);
    event_d[1].valid = free_i[8] && free_i[9] && valid_q[free_i[15:10]]
                     && !(event_d[0].valid && free_i[15:10] == free_i[7:2]);
    event_d[1].slot = SlotMaxW'(free_i[15:10]);
    event_d[2].valid = free_i[16] && free_i[17];
    event_d[2].slot = SlotMaxW'(free_i[23:18]);
    new_id = free_i[24+:IdW];
    new_cls = free_i[28:26];
  end

  always_comb begin
    event_now = '0;
    alloc_now = '0;
    for (int i = 0; i < 3; i++) begin
      event_now |= vec_t'(event_d[i].valid) << event_d[i].slot[SlotW-1:0];
    end
    alloc_now = vec_t'(event_d[2].valid) << event_d[2].slot[SlotW-1:0];
  end

  for (genvar s = 0; s < Slots; s++) begin : g_scan_hit
    assign scan_hit[s] = scan_set.valid && scan_set.slot == SlotMaxW'(s) && valid_q[s];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clock_q    <= '0;
      valid_q    <= '0;
      reported_q <= '0;
      old_q      <= '0;
      id_q       <= '0;
      cls_q      <= '0;
      slot_evt_q <= '0;
      pay_we_q   <= 1'b0;
      pay_slot_q <= '0;
      pay_q      <= '0;
    end else begin
      clock_q    <= clock_q + 1'b1;
      valid_q    <= (valid_q & ~(event_now & ~alloc_now)) | alloc_now;
      reported_q <= (reported_q | (scan_hit & {Slots{scan_set.reported}})) & ~event_now;
      old_q      <= (old_q | (scan_hit & {Slots{scan_set.old}})) & ~event_now;
      for (int s = 0; s < Slots; s++) begin
        if (alloc_now[s]) begin
          id_q[s]  <= new_id;
          cls_q[s] <= new_cls;
        end
      end
      slot_evt_q   <= event_d;
      pay_we_q     <= event_d[2].valid;
      pay_slot_q   <= event_d[2].slot;
      pay_q        <= '0;
      pay_q.start  <= StampW'(clock_q);
      pay_q.cls    <= new_cls;
      pay_q.opcode <= free_i[35:29];
    end
  end

  always_comb begin
    scan_state          = '0;
    scan_state.valid    = valid_q[scan_slot[SlotW-1:0]];
    scan_state.reported = reported_q[scan_slot[SlotW-1:0]];
    scan_state.old      = old_q[scan_slot[SlotW-1:0]];
    scan_state.cls      = cls_q[scan_slot[SlotW-1:0]];
    scan_state.id       = IdMaxW'(id_q[scan_slot[SlotW-1:0]]);
  end

  // SCANNER
  // Short timeouts, shared by the classes; zero disables them.
  logic [Classes-1:0][StampW-1:0] timeout;
  run_state_e run_state;
  logic slot_rd;
  logic slot_rd_busy;
  lat_tmo_t tmo;

  always_comb begin
    for (int c = 0; c < Classes; c++) begin
      timeout[c] = StampW'(free_i[39:36]);
    end
  end

  assign run_state = free_i[40] ? ST_ARMED : ST_DISARMED;
  assign slot_rd   = free_i[41] && free_i[42] && !slot_rd_busy;

  gz_lat_scan #(
      .AddrW(AddrW),
      .Slots(Slots)
  ) u_scan (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .now_i          (TsW'(clock_q)),
      .run_state_i    (run_state),
      .timeout_i      (timeout),
      .pay_we_i       (pay_we_q),
      .pay_slot_i     (pay_slot_q),
      .pay_i          (pay_q),
      .slot_evt_i     (slot_evt_q),
      .scan_slot_o    (scan_slot),
      .scan_state_i   (scan_state),
      .scan_set_o     (scan_set),
      .tmo_o          (tmo),
      .slot_rd_i      (slot_rd),
      .slot_rd_index_i(SlotMaxW'(free_i[48:43])),
      .slot_rd_busy_o (slot_rd_busy),
      .slot_rd_done_o (),
      .slot_info_o    ()
  );

  // TABLE STATE, ONE EDGE BACK
  vec_t event_q;
  vec_t reported_prev_q;
  vec_t old_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_q         <= '0;
      reported_prev_q <= '0;
      old_prev_q      <= '0;
    end else begin
      event_q         <= event_now;
      reported_prev_q <= reported_q;
      old_prev_q      <= old_q;
    end
  end

  // SHADOW COMPARES
  // A compare reads its payload at the edge that leaves its slot in read, and
  // the slot's marks and owner in the cycle after; its marks land three edges
  // later and its timeout leaves OutPad edges after that.
  slot_t                index_q;
  slot_t                read_slot_q;
  logic                 read_dirty_q;
  logic                 read_live_q;
  shadow_t              cmp_q;
  shadow_t              mark_q;
  shadow_t              set_q;
  shadow_t [OutPad-1:0] out_q;
  shadow_t              cmp_d;

  always_comb begin
    cmp_d          = '0;
    cmp_d.slot     = read_slot_q;
    cmp_d.live     = read_live_q;
    cmp_d.dirty    = read_dirty_q || event_now[read_slot_q];
    cmp_d.valid    = valid_q[read_slot_q];
    cmp_d.reported = reported_q[read_slot_q];
    cmp_d.old      = old_q[read_slot_q];
    cmp_d.cls      = cls_q[read_slot_q];
    cmp_d.id       = id_q[read_slot_q];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_q      <= '0;
      read_slot_q  <= '0;
      read_dirty_q <= 1'b0;
      read_live_q  <= 1'b0;
      cmp_q        <= '0;
      mark_q       <= '0;
      set_q        <= '0;
      out_q        <= '0;
    end else begin
      index_q        <= index_q + 1'b1;
      read_slot_q    <= index_q;
      read_dirty_q   <= event_q[index_q] || event_now[index_q];
      read_live_q    <= 1'b1;
      cmp_q          <= cmp_d;
      mark_q         <= cmp_q;
      mark_q.dirty   <= cmp_q.dirty || event_now[cmp_q.slot];
      set_q          <= mark_q;
      set_q.dirty    <= mark_q.dirty || event_now[mark_q.slot];
      out_q[0]       <= set_q;
      out_q[0].moved <= event_now[set_q.slot];
      for (int i = 1; i < OutPad; i++) begin
        out_q[i]       <= out_q[i-1];
        out_q[i].moved <= out_q[i-1].moved || event_now[out_q[i-1].slot];
      end
    end
  end

  // Each live stage holds the slot the scan order puts there.
  logic order_broken;

  always_comb begin
    order_broken = (read_live_q && read_slot_q != index_q - slot_t'(1))
                 || (cmp_q.live && cmp_q.slot != index_q - slot_t'(2))
                 || (mark_q.live && mark_q.slot != index_q - slot_t'(3))
                 || (set_q.live && set_q.slot != index_q - slot_t'(4));
    for (int i = 0; i < OutPad; i++) begin
      order_broken |= out_q[i].live && out_q[i].slot != index_q - slot_t'(5 + i);
    end
  end

  // TIMEOUTS OF AN OWNER
  // A slot's owner is told of a timeout at most once; an event gives it a new owner.
  shadow_t out;
  slot_t   tmo_slot;
  vec_t    told_q;
  logic    tmo_stray;  // not the owner the compare read, or the slot changed before the marks
  logic    tmo_again;
  logic    reported_stray;
  logic    old_stray;

  assign out      = out_q[OutPad-1];
  assign tmo_slot = tmo.slot[SlotW-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      told_q <= '0;
    end else begin
      told_q <= (told_q | (vec_t'(tmo.valid && !out.moved) << tmo_slot)) & ~event_now;
    end
  end

  assign tmo_stray = tmo.valid && (!out.live || out.dirty || !out.valid || out.reported || tmo_slot != out.slot
                                   || tmo.id != IdMaxW'(out.id) || tmo.cls != out.cls);
  assign tmo_again = tmo.valid && told_q[tmo_slot];

  // An owner told of a timeout keeps its reported mark.
  logic told_unmarked;

  assign told_unmarked = (told_q & ~reported_q) != '0;

  // A mark that lands in the table comes from a clean compare of that slot.
  always_comb begin
    reported_stray = 1'b0;
    old_stray      = 1'b0;
    for (int s = 0; s < Slots; s++) begin
      if (reported_q[s] && !reported_prev_q[s]) begin
        reported_stray |= set_q.dirty || set_q.slot != slot_t'(s) || !set_q.valid;
      end
      if (old_q[s] && !old_prev_q[s]) begin
        old_stray |= set_q.dirty || set_q.slot != slot_t'(s) || !set_q.valid;
      end
    end
  end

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

  // reach of the cover run
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      r_tmo : cover (tmo.valid);
      r_tmo_cancelled : cover (u_scan.tmo_hit && u_scan.cmp_cancel);
      r_set_withdrawn : cover (u_scan.mark_set_q && !u_scan.set_ok);
      r_tmo_dropped : cover (u_scan.tmo_set_q && !u_scan.tmo_confirm.valid);
      r_tmo_retired_after : cover (tmo.valid && out.moved);
      r_old : cover (scan_set.valid && scan_set.old);
    end
  end
`endif

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      p_index : assert (index_q == u_scan.scan_idx_q);
      p_order : assert (!order_broken);
      p_tmo_owner : assert (!tmo_stray);
      p_tmo_once : assert (!tmo_again);
      p_reported_owner : assert (!reported_stray);
      p_old_owner : assert (!old_stray);
      p_told_marked : assert (!told_unmarked);
    end
  end

  // SIMULATION FORM
  `GZ_ASSERT(a_index, index_q == u_scan.scan_idx_q)
  `GZ_ASSERT(a_order, !order_broken)
  `GZ_ASSERT(
      a_tmo_owner,
      tmo.valid |-> out.live && !out.dirty && out.valid && !out.reported && tmo_slot == out.slot && tmo.id == IdMaxW'(out.id) && tmo.cls == out.cls)
  `GZ_ASSERT(a_tmo_once, tmo.valid |-> !told_q[tmo_slot])
  `GZ_ASSERT(a_reported_owner, !reported_stray)
  `GZ_ASSERT(a_old_owner, !old_stray)
  `GZ_ASSERT(a_told_marked, !told_unmarked)
  `GZ_COVER(c_tmo, tmo.valid)
  `GZ_COVER(c_tmo_cancelled, u_scan.tmo_hit && u_scan.cmp_cancel)
  `GZ_COVER(c_tmo_retired_after, tmo.valid && $past(event_now[tmo_slot]))

`ifndef FORMAL
  int unsigned timeouts = 0;
  int unsigned cancels = 0;
  int unsigned old_marks = 0;

  always @(posedge clk_i) begin
    if (rst_ni) begin
      timeouts  <= timeouts + 32'(tmo.valid);
      cancels   <= cancels + 32'(u_scan.tmo_hit && u_scan.cmp_cancel);
      old_marks <= old_marks + 32'(scan_set.valid && scan_set.old);
    end
  end

  final begin
    $display("fv_scan: %0d timeouts, %0d cancelled, %0d old marks", timeouts, cancels, old_marks);
  end
`endif

endmodule
