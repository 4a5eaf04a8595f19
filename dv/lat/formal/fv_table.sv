// Harness for the ownership rules of the outstanding table: one owner per ID, allocation only of free slots.
module fv_table
  import gz_lat_pkg::*;
#(
    parameter int unsigned IdW   = 7,
    parameter int unsigned AddrW = 1,
    parameter int unsigned Slots = 64
) (
    input logic        clk_i,
    input logic        rst_ni,
    input logic [63:0] free_i
);

  `include "gz_assert.svh"

  localparam int unsigned SlotW = $clog2(Slots);
  localparam int unsigned Ids = 1 << IdW;
  localparam int unsigned Chans = 3;

  typedef logic [IdW-1:0] id_t;
  typedef logic [SlotW-1:0] slot_t;
  typedef logic [Slots-1:0] vec_t;

  // STIMULUS
  // IDs cover twice the slots, and responses come at half the rate of requests,
  // so the table fills in simulation and the untracked set is used.
  lat_req_t                     req;
  lat_rsp_t                     rsp0;
  lat_rsp_t                     rsp1;
  lat_scan_set_t                scan_set;
  logic          [SlotMaxW-1:0] scan_slot;

  always_comb begin
    req               = '0;
    req.valid         = free_i[0];
    req.armed         = free_i[1];
    req.id            = IdMaxW'(free_i[8:2]);
    req.cls           = free_i[11:9];
    req.opcode        = free_i[18:12];
    req.addr          = AddrMaxW'(free_i[19]);
    req.ts            = TsW'(free_i[63:51]);

    rsp0              = '0;
    rsp0.valid        = free_i[20] && free_i[49];
    rsp0.armed        = free_i[1];
    rsp0.settling     = free_i[21];
    rsp0.id           = IdMaxW'(free_i[28:22]);
    rsp0.kind         = rsp_kind_e'(free_i[30:29]);
    rsp0.ts           = TsW'(free_i[63:51]);

    rsp1              = '0;
    rsp1.valid        = free_i[31] && free_i[50];
    rsp1.armed        = free_i[1];
    rsp1.settling     = free_i[21];
    rsp1.id           = IdMaxW'(free_i[38:32]);
    rsp1.kind         = rsp_kind_e'(free_i[40:39]);
    rsp1.ts           = TsW'(free_i[63:51]);

    // The scanner's marks may land on any slot at any edge.
    scan_set          = '0;
    scan_set.valid    = free_i[41];
    scan_set.slot     = SlotMaxW'(free_i[47:42]);
    scan_set.reported = free_i[41] && free_i[24];
    scan_set.old      = free_i[41] && free_i[33];
    scan_slot         = SlotMaxW'(free_i[47:42]);
  end


  lat_slot_evt_t [2:0] slot_evt;

  gz_lat_table #(
      .IdW  (IdW),
      .AddrW(AddrW),
      .Slots(Slots)
  ) u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .req_i       (req),
      .rsp0_i      (rsp0),
      .rsp1_i      (rsp1),
      .count_upd_o (),
      .slot_evt_o  (slot_evt),
      .pay_we_o    (),
      .pay_slot_o  (),
      .pay_o       (),
      .scan_slot_i (scan_slot),
      .scan_state_o(),
      .scan_set_i  (scan_set),
      .rsp0_res_o  (),
      .rsp1_res_o  (),
      .req_res_o   ()
  );

  // TABLE STATE
  vec_t             valid;
  id_t  [Slots-1:0] id;
  logic [  Ids-1:0] untracked;

  assign valid     = u_dut.valid_q;
  assign id        = u_dut.id_q;
  assign untracked = u_dut.u_untracked.set_q;

  // DECISION INPUTS
  // The decide stage works from hit vectors taken a cycle earlier and corrected
  // for the updates in between; they must equal a lookup of the table as it is.
  id_t [Chans-1:0] decide_id;
  logic [Chans-1:0] decide_valid;
  vec_t cam_stale;
  logic set_stale;
  logic same_stale;

  assign decide_id[0] = u_dut.hit_rsp_q[0].id;
  assign decide_id[1] = u_dut.hit_rsp_q[1].id;
  assign decide_id[2] = u_dut.hit_req_q.id;
  assign decide_valid = {u_dut.hit_req_q.valid, u_dut.hit_rsp_q[1].valid, u_dut.hit_rsp_q[0].valid};

  always_comb begin
    cam_stale = '0;
    set_stale = 1'b0;
    for (int ch = 0; ch < Chans; ch++) begin
      for (int s = 0; s < Slots; s++) begin
        cam_stale[s] |= u_dut.cam_hit[ch][s] != (valid[s] && id[s] == decide_id[ch]);
      end
      set_stale |= u_dut.ut_hit[ch] != untracked[decide_id[ch]];
    end
  end

  // The ID matches within a group are used only between valid handshakes.
  assign same_stale =
      (decide_valid[1] && decide_valid[0] && u_dut.same_q[0] != (decide_id[1] == decide_id[0]))
      || (decide_valid[2] && decide_valid[0] && u_dut.same_q[1] != (decide_id[2] == decide_id[0]))
      || (decide_valid[2] && decide_valid[1] && u_dut.same_q[2] != (decide_id[2] == decide_id[1]));

  // OWNERSHIP
  vec_t slot_and_set;  // a valid slot's ID is also in the untracked set

  for (genvar s = 0; s < Slots; s++) begin : g_slot_and_set
    assign slot_and_set[s] = valid[s] && untracked[id[s]];
  end

  function automatic logic same_owner(slot_t a, slot_t b);
    return a != b && valid[a] && valid[b] && id[a] == id[b];
  endfunction

  logic two_slots;

  always_comb begin
    two_slots = 1'b0;
    for (int a = 0; a < Slots; a++) begin
      for (int b = a + 1; b < Slots; b++) begin
        two_slots |= same_owner(slot_t'(a), slot_t'(b));
      end
    end
  end

  // ALLOCATIONS
  // Checked at the decide stage against the table as it stands, and after the
  // edge against what it holds then.
  vec_t alloc_busy;  // allocated while valid and not retired at the same edge
  vec_t takeover_foreign;  // taken over by a request of another ID
  vec_t alloc_q;
  id_t  alloc_id_q;
  vec_t alloc_not_set;

  assign alloc_busy = u_dut.alloc & {Slots{!u_dut.takeover}} & valid & ~u_dut.retire;

  for (genvar s = 0; s < Slots; s++) begin : g_takeover
    assign takeover_foreign[s] = u_dut.alloc[s] && u_dut.takeover
                               && (!valid[s] || u_dut.retire[s] || id[s] != decide_id[2]);
    assign alloc_not_set[s] = alloc_q[s] && !(valid[s] && id[s] == alloc_id_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_q    <= '0;
      alloc_id_q <= '0;
    end else begin
      alloc_q    <= u_dut.alloc;
      alloc_id_q <= decide_id[2];
    end
  end

  // One slot per handshake: the hit vectors and the allocation hold at most
  // one slot each.
  function automatic logic multi(vec_t v);
    return (v & (v - vec_t'(1))) != '0;
  endfunction

  vec_t [Chans-1:0] cam;
  vec_t             alloc;

  assign cam   = u_dut.cam_hit;
  assign alloc = u_dut.alloc;

  // SLOT EVENTS
  // The scanner learns of allocations, takeovers and retirements only from
  // slot_evt_o, a cycle after the edge that made them. Every slot changed at
  // that edge is named and no other, a retirement names a slot that was
  // valid, and the two retirements never name one slot.
  vec_t event_q;
  vec_t valid_prev_q;
  vec_t named;
  vec_t retired;
  logic retire_twice;
  logic out_of_range;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_q      <= '0;
      valid_prev_q <= '0;
    end else begin
      event_q      <= u_dut.event_slots;
      valid_prev_q <= valid;
    end
  end

  for (genvar s = 0; s < Slots; s++) begin : g_named
    assign retired[s] = (slot_evt[0].valid && slot_evt[0].slot == SlotMaxW'(s))
                      || (slot_evt[1].valid && slot_evt[1].slot == SlotMaxW'(s));
    assign named[s] = retired[s] || (slot_evt[2].valid && slot_evt[2].slot == SlotMaxW'(s));
  end

  always_comb begin
    out_of_range = 1'b0;
    for (int i = 0; i < 3; i++) begin
      out_of_range |= slot_evt[i].valid && 32'(slot_evt[i].slot) >= Slots;
    end
  end

  assign retire_twice = slot_evt[0].valid && slot_evt[1].valid
                      && slot_evt[0].slot == slot_evt[1].slot;

  // PROOF FORM
  // Two slots are picked freely and held, so a proof covers every pair of slots.
`ifdef FORMAL
  logic  init_q = 1'b1;
  slot_t pick_a;
  slot_t pick_b;
  slot_t pick_a_q;
  slot_t pick_b_q;

  // An undriven wire is a constant to the proof front end, so the picks are
  // taken from input bits that feed only the timestamps, which no property reads.
  assign pick_a = free_i[56:51];
  assign pick_b = free_i[62:57];

  always_ff @(posedge clk_i) begin
    init_q   <= 1'b0;
    pick_a_q <= pick_a;
    pick_b_q <= pick_b;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end else begin
      assume (pick_a == pick_a_q);
      assume (pick_b == pick_b_q);
    end
  end

`ifndef FV_EVENTS
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      p_one_slot_per_id : assert (!same_owner(pick_a, pick_b));
      p_slot_or_untracked : assert (!slot_and_set[pick_a]);
      p_cam_current : assert (!cam_stale[pick_a] && !cam_stale[pick_b]);
      p_set_current : assert (!set_stale);
      p_same_current : assert (!same_stale);
      p_alloc_free : assert (!alloc_busy[pick_a]);
      p_takeover_own : assert (!takeover_foreign[pick_a]);
      p_alloc_written : assert (!alloc_not_set[pick_a]);
      p_hit_single :
      assert (pick_a == pick_b || !(cam[0][pick_a] && cam[0][pick_b]
                                                   || cam[1][pick_a] && cam[1][pick_b]
                                                   || cam[2][pick_a] && cam[2][pick_b]));
      p_alloc_single : assert (pick_a == pick_b || !(alloc[pick_a] && alloc[pick_b]));
    end
  end
`else
  // The events task takes what the other task proves for every slot and
  // pair of slots as given: the hit vectors are current and hold at most one
  // slot, and so does the allocation.
  always_comb begin
    assume (cam_stale == '0);
    assume (!multi(cam[0]) && !multi(cam[1]) && !multi(cam[2]));
    assume (!multi(alloc));
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      p_event_named : assert (event_q[pick_a] == named[pick_a]);
      p_retire_valid : assert (!retired[pick_a] || valid_prev_q[pick_a]);
      p_retire_twice : assert (!retire_twice);
      p_event_range : assert (!out_of_range);
    end
  end
`endif

  // reach of the cover run
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      r_takeover : cover (u_dut.takeover);
      r_reuse : cover ((u_dut.alloc & u_dut.retire) != '0);
      r_untracked_final : cover (u_dut.clear0 || u_dut.clear1);
      r_full : cover (u_dut.full);
      r_untracked_dup : cover (u_dut.untracked_dup);
    end
  end
`endif

  // SIMULATION FORM
  `GZ_ASSERT(a_one_slot_per_id, !two_slots)
  `GZ_ASSERT(a_slot_or_untracked, slot_and_set == '0)
  `GZ_ASSERT(a_cam_current, cam_stale == '0)
  `GZ_ASSERT(a_set_current, !set_stale)
  `GZ_ASSERT(a_same_current, !same_stale)
  `GZ_ASSERT(a_alloc_free, u_dut.alloc_any && !u_dut.takeover |-> alloc_busy == '0)
  `GZ_ASSERT(a_takeover_own, u_dut.takeover |-> takeover_foreign == '0)
  `GZ_ASSERT(a_alloc_written, alloc_q != '0 |-> alloc_not_set == '0)
  `GZ_ASSERT(a_hit_single, !multi(cam[0]) && !multi(cam[1]) && !multi(cam[2]))
  `GZ_ASSERT(a_alloc_single, !multi(alloc))
  `GZ_ASSERT(a_event_named, event_q == named)
  `GZ_ASSERT(a_retire_valid, (retired & ~valid_prev_q) == '0)
  `GZ_ASSERT(a_retire_twice, !retire_twice)
  `GZ_ASSERT(a_event_range, !out_of_range)
  `GZ_COVER(c_full, u_dut.full)
  `GZ_COVER(c_untracked_dup, u_dut.untracked_dup)
  `GZ_COVER(c_full_retire_alloc, u_dut.alloc_free && valid == '1)

  // The simulator counts no cover hits, so the reach of a run is printed.
`ifndef FORMAL
  int unsigned fulls = 0;
  int unsigned untracked_dups = 0;
  int unsigned takeovers = 0;

  always @(posedge clk_i) begin
    if (rst_ni) begin
      fulls          <= fulls + 32'(u_dut.full);
      untracked_dups <= untracked_dups + 32'(u_dut.untracked_dup);
      takeovers      <= takeovers + 32'(u_dut.takeover);
    end
  end

  final begin
    $display("fv_table: %0d full requests, %0d untracked duplicates, %0d takeovers", fulls,
             untracked_dups, takeovers);
  end
`endif

endmodule
