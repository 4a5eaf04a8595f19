// Outstanding table of gz_lat: ID CAM, slot choice, untracked set and response payloads.
module gz_lat_table
  import gz_lat_pkg::*;
#(
    parameter int unsigned IdW   = 12,
    parameter int unsigned AddrW = 52,
    parameter int unsigned Slots = 256
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  lat_req_t                       req_i,
    input  lat_rsp_t                       rsp0_i,
    input  lat_rsp_t                       rsp1_i,
    output lat_count_upd_t                 count_upd_o,
    output lat_slot_evt_t   [         2:0] slot_evt_o,
    output logic                           pay_we_o,
    output logic            [SlotMaxW-1:0] pay_slot_o,
    output lat_scan_pay_t                  pay_o,
    input  logic            [SlotMaxW-1:0] scan_slot_i,
    output lat_slot_state_t                scan_state_o,
    input  lat_scan_set_t                  scan_set_i,
    output lat_rsp_res_t                   rsp0_res_o,
    output lat_rsp_res_t                   rsp1_res_o,
    output lat_req_res_t                   req_res_o
);

  `include "gz_assert.svh"

  localparam int unsigned SlotW = $clog2(Slots);
  localparam int unsigned PayW = StampW + OpcodeW;

  // Channel index, in the order the handshakes of one edge take effect
  localparam int unsigned Rsp0 = 0;
  localparam int unsigned Rsp1 = 1;
  localparam int unsigned Req = 2;
  localparam int unsigned Chans = 3;

  typedef logic [IdW-1:0] id_t;
  typedef logic [SlotW-1:0] slot_t;
  typedef logic [Slots-1:0] vec_t;

  typedef struct packed {
    logic [StampW-1:0]  start;
    logic [OpcodeW-1:0] opcode;
  } pay_t;

  typedef struct packed {
    logic               valid;
    logic               armed;
    id_t                id;
    logic [OpcodeW-1:0] opcode;
    logic [ClassW-1:0]  cls;
    logic [AddrW-1:0]   addr;
    logic [TsW-1:0]     ts;
  } req_t;

  typedef struct packed {
    logic           valid;
    logic           armed;
    logic           settling;
    id_t            id;
    rsp_kind_e      kind;
    logic [TsW-1:0] ts;
  } rsp_t;

  // Response on its way through the payload read and the subtract
  typedef struct packed {
    lat_rsp_res_t res;
    logic         hit;
    logic         timed;  // DONE or ERROR on a slot
    logic         old;
  } rsp_pipe_t;

  // Lowest set bit, from a log-depth prefix OR
  function automatic vec_t lowest(vec_t v);
    vec_t below;
    below = v;
    for (int step = 1; step < Slots; step = step * 2) begin
      below = below | (below << step);
    end
    return v & ~(below << 1);
  endfunction

  function automatic slot_t encode(vec_t onehot);
    slot_t index;
    index = '0;
    for (int s = 0; s < Slots; s++) begin
      if (onehot[s]) begin
        index = index | slot_t'(s);
      end
    end
    return index;
  endfunction

  // SLOT STATE
  vec_t                         valid_q;
  vec_t                         valid_d;
  vec_t                         reported_q;
  vec_t                         reported_d;
  vec_t                         old_q;
  vec_t                         old_d;
  id_t  [Slots-1:0]             id_q;
  id_t  [Slots-1:0]             id_d;
  logic [Slots-1:0][ClassW-1:0] cls_q;
  logic [Slots-1:0][ClassW-1:0] cls_d;

  // HANDSHAKES IN
  req_t                         req;
  rsp_t [      1:0]             rsp;
  id_t  [Chans-1:0]             in_id;

  always_comb begin
    req.valid       = req_i.valid;
    req.armed       = req_i.armed;
    req.id          = req_i.id[IdW-1:0];
    req.opcode      = req_i.opcode;
    req.cls         = req_i.cls;
    req.addr        = req_i.addr[AddrW-1:0];
    req.ts          = req_i.ts;
    rsp[0].valid    = rsp0_i.valid;
    rsp[0].armed    = rsp0_i.armed;
    rsp[0].settling = rsp0_i.settling;
    rsp[0].id       = rsp0_i.id[IdW-1:0];
    rsp[0].kind     = rsp0_i.kind;
    rsp[0].ts       = rsp0_i.ts;
    rsp[1].valid    = rsp1_i.valid;
    rsp[1].armed    = rsp1_i.armed;
    rsp[1].settling = rsp1_i.settling;
    rsp[1].id       = rsp1_i.id[IdW-1:0];
    rsp[1].kind     = rsp1_i.kind;
    rsp[1].ts       = rsp1_i.ts;
  end

  assign in_id[Rsp0] = rsp[0].id;
  assign in_id[Rsp1] = rsp[1].id;
  assign in_id[Req]  = req.id;

  // HIT STAGE
  // The CAM and the untracked set are read here for the group that arrived
  // at the last edge, while the group before it decides. Its updates land at
  // the next edge, so the IDs are also compared with that group's IDs and the
  // decision corrects the hit vectors with them.
  req_t                        hit_req_q;
  rsp_t [      1:0]            hit_rsp_q;
  vec_t [Chans-1:0]            in_hit;
  vec_t [Chans-1:0]            hit_vec_q;
  logic [Chans-1:0]            in_untracked;
  logic [Chans-1:0]            hit_untracked_q;
  id_t  [Chans-1:0]            hit_id;
  logic [Chans-1:0][Chans-1:0] in_prev_match;  // [channel][channel of the group before]
  logic [Chans-1:0][Chans-1:0] prev_match_q;
  logic [Chans-1:0]            in_same;  // rsp1 on rsp0, request on rsp0, request on rsp1
  logic [Chans-1:0]            same_q;

  for (genvar ch = 0; ch < Chans; ch++) begin : g_cam
    for (genvar s = 0; s < Slots; s++) begin : g_slot
      assign in_hit[ch][s] = valid_q[s] && (id_q[s] == in_id[ch]);
    end
  end

  assign hit_id[Rsp0] = hit_rsp_q[0].id;
  assign hit_id[Rsp1] = hit_rsp_q[1].id;
  assign hit_id[Req]  = hit_req_q.id;

  for (genvar ch = 0; ch < Chans; ch++) begin : g_prev_match
    for (genvar prev = 0; prev < Chans; prev++) begin : g_prev
      assign in_prev_match[ch][prev] = in_id[ch] == hit_id[prev];
    end
  end

  assign in_same[0] = in_id[Rsp1] == in_id[Rsp0];
  assign in_same[1] = in_id[Req] == in_id[Rsp0];
  assign in_same[2] = in_id[Req] == in_id[Rsp1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hit_req_q       <= '0;
      hit_rsp_q       <= '0;
      hit_vec_q       <= '0;
      hit_untracked_q <= '0;
      prev_match_q    <= '0;
      same_q          <= '0;
    end else begin
      hit_req_q       <= req;
      hit_rsp_q       <= rsp;
      hit_vec_q       <= in_hit;
      hit_untracked_q <= in_untracked;
      prev_match_q    <= in_prev_match;
      same_q          <= in_same;
    end
  end

  // UNTRACKED SET
  logic clear0;
  logic clear1;
  logic ut_write;
  logic ut_write_set;

  gz_lat_untracked #(
      .IdW(IdW)
  ) u_untracked (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_id_i   (in_id[Req]),
      .rsp0_id_i  (in_id[Rsp0]),
      .rsp1_id_i  (in_id[Rsp1]),
      .req_set_o  (in_untracked[Req]),
      .rsp0_set_o (in_untracked[Rsp0]),
      .rsp1_set_o (in_untracked[Rsp1]),
      .clear0_i   (clear0),
      .clear0_id_i(hit_id[Rsp0]),
      .clear1_i   (clear1),
      .clear1_id_i(hit_id[Rsp1]),
      .write_i    (ut_write),
      .write_id_i (hit_id[Req]),
      .write_set_i(ut_write_set)
  );

  // DECIDE STAGE
  // Updates of the group before, loaded with the table at the last edge
  vec_t             prev_alloc_q;  // one-hot slot allocated or taken over
  logic [      1:0] prev_clear_q;
  logic             prev_write_q;
  logic             prev_write_set_q;

  vec_t [Chans-1:0] cam_hit;
  logic [Chans-1:0] ut_hit;

  for (genvar ch = 0; ch < Chans; ch++) begin : g_correct
    assign cam_hit[ch] = (hit_vec_q[ch] & valid_q & ~prev_alloc_q)
                       | (prev_alloc_q & {Slots{prev_match_q[ch][Req]}});

    always_comb begin
      ut_hit[ch] = hit_untracked_q[ch];
      if ((prev_match_q[ch][Rsp0] && prev_clear_q[0])
          || (prev_match_q[ch][Rsp1] && prev_clear_q[1])) begin
        ut_hit[ch] = 1'b0;
      end
      if (prev_match_q[ch][Req] && prev_write_q) begin
        ut_hit[ch] = prev_write_set_q;
      end
    end
  end

  // rsp0
  logic final0;
  vec_t hit0;
  vec_t retire0;
  logic untracked0;

  assign final0 = hit_rsp_q[0].valid && (hit_rsp_q[0].kind != RSP_PROGRESS);
  assign hit0 = cam_hit[Rsp0] & {Slots{hit_rsp_q[0].valid}};
  assign retire0 = hit0 & {Slots{final0}};
  assign untracked0 = hit_rsp_q[0].valid && !(|hit0) && ut_hit[Rsp0];
  assign clear0 = untracked0 && final0;

  // rsp1, after rsp0
  logic final1;
  vec_t hit1;
  vec_t retire1;
  logic untracked1;

  assign final1 = hit_rsp_q[1].valid && (hit_rsp_q[1].kind != RSP_PROGRESS);
  assign hit1 = cam_hit[Rsp1] & ~retire0 & {Slots{hit_rsp_q[1].valid}};
  assign retire1 = hit1 & {Slots{final1}};
  assign untracked1 = hit_rsp_q[1].valid && !(|hit1) && ut_hit[Rsp1] && !(same_q[0] && clear0);
  assign clear1 = untracked1 && final1;

  // request, after both responses
  vec_t hit_req;
  logic takeover;
  logic untracked_dup;
  vec_t free;
  vec_t first_free;
  logic any_free;
  logic alloc_free;
  logic full;
  vec_t alloc;
  logic alloc_any;

  assign hit_req = cam_hit[Req] & ~retire0 & ~retire1 & {Slots{hit_req_q.valid}};
  assign takeover = |hit_req;
  assign untracked_dup = hit_req_q.valid && !takeover && ut_hit[Req]
                       && !(same_q[1] && clear0) && !(same_q[2] && clear1);
  assign free = ~valid_q | retire0 | retire1;
  assign first_free = lowest(free);
  assign any_free = |free;
  assign alloc_free = hit_req_q.valid && !takeover && any_free;
  assign full = hit_req_q.valid && !takeover && !any_free;
  assign alloc = takeover ? hit_req : (first_free & {Slots{alloc_free}});
  assign alloc_any = takeover || alloc_free;
  assign ut_write = full || untracked_dup;
  assign ut_write_set = full;

  // Class and old mark by one-hot AND-OR
  logic [ClassW-1:0] cls0;
  logic [ClassW-1:0] cls1;
  logic [ClassW-1:0] old_cls;
  logic              old0;
  logic              old1;

  always_comb begin
    cls0    = '0;
    cls1    = '0;
    old_cls = '0;
    for (int s = 0; s < Slots; s++) begin
      cls0    = cls0 | (cls_q[s] & {ClassW{hit0[s]}});
      cls1    = cls1 | (cls_q[s] & {ClassW{hit1[s]}});
      old_cls = old_cls | (cls_q[s] & {ClassW{hit_req[s]}});
    end
  end

  assign old0 = |(old_q & hit0);
  assign old1 = |(old_q & hit1);

  // TABLE UPDATE
  vec_t retire;
  vec_t event_slots;
  vec_t scan_hit;

  assign retire = retire0 | retire1;
  assign event_slots = retire | alloc;

  for (genvar s = 0; s < Slots; s++) begin : g_scan_hit
    assign scan_hit[s] = scan_set_i.valid && (scan_set_i.slot[SlotW-1:0] == slot_t'(s))
                       && valid_q[s];
  end

  assign valid_d = (valid_q & ~retire) | alloc;
  assign reported_d = (reported_q | (scan_hit & {Slots{scan_set_i.reported}})) & ~event_slots;
  assign old_d = (old_q | (scan_hit & {Slots{scan_set_i.old}})) & ~event_slots;

  for (genvar s = 0; s < Slots; s++) begin : g_slot_write
    assign id_d[s]  = alloc[s] ? hit_req_q.id : id_q[s];
    assign cls_d[s] = alloc[s] ? hit_req_q.cls : cls_q[s];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q    <= '0;
      reported_q <= '0;
      old_q      <= '0;
      id_q       <= '0;
      cls_q      <= '0;
    end else begin
      valid_q    <= valid_d;
      reported_q <= reported_d;
      old_q      <= old_d;
      id_q       <= id_d;
      cls_q      <= cls_d;
    end
  end

  assign scan_state_o.valid    = valid_q[scan_slot_i[SlotW-1:0]];
  assign scan_state_o.reported = reported_q[scan_slot_i[SlotW-1:0]];
  assign scan_state_o.old      = old_q[scan_slot_i[SlotW-1:0]];
  assign scan_state_o.cls      = cls_q[scan_slot_i[SlotW-1:0]];
  assign scan_state_o.id       = IdMaxW'(id_q[scan_slot_i[SlotW-1:0]]);

  // DECISION OUT
  slot_t                slot0;
  slot_t                slot1;
  slot_t                slot_req;
  lat_count_upd_t       count_upd;
  lat_slot_evt_t  [2:0] slot_evt;
  rsp_pipe_t      [1:0] dec_rsp;
  lat_req_res_t         dec_req;
  lat_scan_pay_t        dec_pay;

  assign slot0 = encode(hit0);
  assign slot1 = encode(hit1);
  assign slot_req = encode(alloc);

  always_comb begin
    count_upd          = '0;
    count_upd.retire0  = final0 && (|hit0);
    count_upd.cls0     = final0 ? cls0 : '0;
    count_upd.retire1  = final1 && (|hit1);
    count_upd.cls1     = final1 ? cls1 : '0;
    count_upd.alloc    = alloc_any;
    count_upd.takeover = takeover;
    count_upd.cls      = alloc_any ? hit_req_q.cls : '0;
    count_upd.old_cls  = old_cls;
    count_upd.armed    = hit_req_q.valid && hit_req_q.armed;

    slot_evt           = '0;
    slot_evt[0].valid  = count_upd.retire0;
    slot_evt[0].slot   = count_upd.retire0 ? SlotMaxW'(slot0) : '0;
    slot_evt[1].valid  = count_upd.retire1;
    slot_evt[1].slot   = count_upd.retire1 ? SlotMaxW'(slot1) : '0;
    slot_evt[2].valid  = alloc_any;
    slot_evt[2].slot   = SlotMaxW'(slot_req);
  end

  for (genvar r = 0; r < 2; r++) begin : g_dec_rsp
    logic               any_hit;
    logic               untracked;
    logic  [ClassW-1:0] cls;
    logic               old;
    slot_t              slot;

    assign any_hit   = (r == 0) ? |hit0 : |hit1;
    assign untracked = (r == 0) ? untracked0 : untracked1;
    assign cls       = (r == 0) ? cls0 : cls1;
    assign old       = (r == 0) ? old0 : old1;
    assign slot      = (r == 0) ? slot0 : slot1;

    always_comb begin
      dec_rsp[r] = '0;
      if (hit_rsp_q[r].valid) begin
        dec_rsp[r].res.valid = 1'b1;
        dec_rsp[r].res.armed = hit_rsp_q[r].armed;
        dec_rsp[r].res.kind  = hit_rsp_q[r].kind;
        dec_rsp[r].res.id    = IdMaxW'(hit_rsp_q[r].id);
        dec_rsp[r].res.ts    = hit_rsp_q[r].ts;
        if (any_hit) begin
          dec_rsp[r].res.outcome = RSP_HIT;
          dec_rsp[r].res.slot    = SlotMaxW'(slot);
          dec_rsp[r].res.cls     = cls;
          dec_rsp[r].hit         = 1'b1;
          dec_rsp[r].timed       = hit_rsp_q[r].kind inside {RSP_DONE, RSP_ERROR};
          dec_rsp[r].old         = old;
        end else if (untracked) begin
          dec_rsp[r].res.outcome = RSP_UNTRACKED;
        end else if (hit_rsp_q[r].settling) begin
          dec_rsp[r].res.outcome = RSP_STALE;
        end else begin
          dec_rsp[r].res.outcome = RSP_ORPHAN;
        end
      end
    end
  end

  always_comb begin
    dec_req = '0;
    if (hit_req_q.valid) begin
      dec_req.valid         = 1'b1;
      dec_req.armed         = hit_req_q.armed;
      dec_req.outcome       = takeover ? REQ_TAKEOVER : (full ? REQ_FULL : REQ_ALLOC);
      dec_req.untracked_dup = untracked_dup;
      dec_req.slot          = SlotMaxW'(slot_req);
      dec_req.cls           = hit_req_q.cls;
      dec_req.old_cls       = old_cls;
      dec_req.opcode        = hit_req_q.opcode;
      dec_req.id            = IdMaxW'(hit_req_q.id);
      dec_req.ts            = hit_req_q.ts;
    end
  end

  always_comb begin
    dec_pay        = '0;
    dec_pay.start  = hit_req_q.ts[StampW-1:0];
    dec_pay.cls    = hit_req_q.cls;
    dec_pay.opcode = hit_req_q.opcode;
    dec_pay.addr   = AddrMaxW'(hit_req_q.addr);
  end

  // Decision registers, loaded with the table
  lat_count_upd_t       count_upd_q;
  lat_slot_evt_t  [2:0] slot_evt_q;
  rsp_pipe_t      [1:0] dec_rsp_q;
  lat_req_res_t         dec_req_q;
  logic                 pay_we_q;
  slot_t                pay_slot_q;
  lat_scan_pay_t        pay_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_upd_q      <= '0;
      slot_evt_q       <= '0;
      dec_rsp_q        <= '0;
      dec_req_q        <= '0;
      pay_we_q         <= 1'b0;
      pay_slot_q       <= '0;
      pay_q            <= '0;
      prev_alloc_q     <= '0;
      prev_clear_q     <= '0;
      prev_write_q     <= 1'b0;
      prev_write_set_q <= 1'b0;
    end else begin
      count_upd_q      <= count_upd;
      slot_evt_q       <= slot_evt;
      dec_rsp_q        <= dec_rsp;
      dec_req_q        <= dec_req;
      pay_we_q         <= alloc_any;
      pay_slot_q       <= slot_req;
      pay_q            <= dec_pay;
      prev_alloc_q     <= alloc;
      prev_clear_q     <= {clear1, clear0};
      prev_write_q     <= ut_write;
      prev_write_set_q <= ut_write_set;
    end
  end

  assign count_upd_o = count_upd_q;
  assign slot_evt_o  = slot_evt_q;
  assign pay_we_o    = pay_we_q;
  assign pay_slot_o  = SlotMaxW'(pay_slot_q);
  assign pay_o       = pay_q;

  // PAYLOAD READ STAGE
  // The responses of a group read at the edge after their decision, and its
  // allocation writes one edge later, so a response retiring a slot reads the
  // old payload even when the request of its own edge takes the slot. A read
  // that meets the write of the group before on its slot (a response one cycle
  // after its request) takes the write data instead.
  logic write_q;
  slot_t write_slot_q;
  pay_t write_pay_q;
  pay_t bypass_pay_q;
  logic [1:0] bypass_q;
  rsp_pipe_t [1:0] read_rsp_q;
  lat_req_res_t read_req_q;
  pay_t [1:0] ram_rdata;

  for (genvar r = 0; r < 2; r++) begin : g_pay_ram
    gz_rf_1r1w #(
        .Depth(Slots),
        .Width(PayW)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .re_i   (dec_rsp_q[r].hit),
        .raddr_i(dec_rsp_q[r].res.slot[SlotW-1:0]),
        .rdata_o(ram_rdata[r]),
        .we_i   (write_q),
        .waddr_i(write_slot_q),
        .wdata_i(write_pay_q),
        .wmask_i({PayW{1'b1}})
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q      <= 1'b0;
      write_slot_q <= '0;
      write_pay_q  <= '0;
      bypass_q     <= '0;
      bypass_pay_q <= '0;
      read_rsp_q   <= '0;
      read_req_q   <= '0;
    end else begin
      write_q      <= pay_we_q;
      write_slot_q <= pay_slot_q;
      write_pay_q  <= {pay_q.start, pay_q.opcode};
      for (int r = 0; r < 2; r++) begin
        bypass_q[r] <= write_q && dec_rsp_q[r].hit
                     && (write_slot_q == dec_rsp_q[r].res.slot[SlotW-1:0]);
      end
      bypass_pay_q <= write_pay_q;
      read_rsp_q   <= dec_rsp_q;
      read_req_q   <= dec_req_q;
    end
  end

  // RESULT STAGE
  lat_rsp_res_t [1:0] res;
  lat_rsp_res_t [1:0] res_q;
  lat_req_res_t       req_res_q;

  for (genvar r = 0; r < 2; r++) begin : g_result
    pay_t pay;

    assign pay = bypass_q[r] ? bypass_pay_q : ram_rdata[r];

    always_comb begin
      res[r] = read_rsp_q[r].res;
      if (read_rsp_q[r].hit) begin
        res[r].opcode = pay.opcode;
      end
      if (read_rsp_q[r].timed) begin
        res[r].latency = read_rsp_q[r].old ? StampMax
                                           : read_rsp_q[r].res.ts[StampW-1:0] - pay.start;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_q     <= '0;
      req_res_q <= '0;
    end else begin
      res_q     <= res;
      req_res_q <= read_req_q;
    end
  end

  assign rsp0_res_o = res_q[0];
  assign rsp1_res_o = res_q[1];
  assign req_res_o  = req_res_q;

  // UNUSED INPUT BITS
  if (IdW < IdMaxW) begin : g_id_unused
    logic unused_id;
    assign unused_id = ^{req_i.id[IdMaxW-1:IdW], rsp0_i.id[IdMaxW-1:IdW], rsp1_i.id[IdMaxW-1:IdW]};
  end

  if (AddrW < AddrMaxW) begin : g_addr_unused
    logic unused_addr;
    assign unused_addr = ^req_i.addr[AddrMaxW-1:AddrW];
  end

  if (SlotW < SlotMaxW) begin : g_slot_unused
    logic unused_slot;
    assign unused_slot = ^{scan_slot_i[SlotMaxW-1:SlotW], scan_set_i.slot[SlotMaxW-1:SlotW]};
  end

  // ASSERTIONS
  `GZ_ASSERT_INIT(a_slots, Slots >= 64 && Slots <= SlotsMax && (Slots & (Slots - 1)) == 0)
  `GZ_ASSERT_INIT(a_id_width, IdW >= 1 && IdW <= IdMaxW)
  `GZ_ASSERT_INIT(a_addr_width, AddrW >= 1 && AddrW <= AddrMaxW)

  // An ID is in at most one valid slot, and never in a slot and the untracked set
  `GZ_ASSERT(a_hit_req_onehot, $onehot0(in_hit[Req]))
  `GZ_ASSERT(a_hit_rsp0_onehot, $onehot0(in_hit[Rsp0]))
  `GZ_ASSERT(a_hit_rsp1_onehot, $onehot0(in_hit[Rsp1]))
  `GZ_ASSERT(a_cam_req_onehot, $onehot0(cam_hit[Req]))
  `GZ_ASSERT(a_cam_rsp0_onehot, $onehot0(cam_hit[Rsp0]))
  `GZ_ASSERT(a_cam_rsp1_onehot, $onehot0(cam_hit[Rsp1]))
  `GZ_ASSERT(a_cam_req_valid, (cam_hit[Req] & ~valid_q) == '0)
  `GZ_ASSERT(a_req_slot_or_untracked, !(|cam_hit[Req] && ut_hit[Req]))
  `GZ_ASSERT(a_rsp0_slot_or_untracked, !(|cam_hit[Rsp0] && ut_hit[Rsp0]))
  `GZ_ASSERT(a_rsp1_slot_or_untracked, !(|cam_hit[Rsp1] && ut_hit[Rsp1]))

  // A slot is allocated only when free, and retired only when valid
  `GZ_ASSERT(a_alloc_free, alloc_free |-> (alloc & valid_q & ~retire) == '0)
  `GZ_ASSERT(a_alloc_onehot, $onehot0(alloc))
  `GZ_ASSERT(a_retire_valid, (retire & ~valid_q) == '0)
  `GZ_ASSERT(a_retire_once, (retire0 & retire1) == '0)
  `GZ_ASSERT(a_takeover_kept, takeover |-> (alloc & valid_q & ~retire) == alloc)
  `GZ_ASSERT_MUTEX(a_full_alloc, full, alloc_any)
  `GZ_ASSERT(a_full_no_free, full |-> valid_q == '1 && retire == '0)

  // The RAM returns unknown data for a read and a write of one slot at one
  // edge, so every payload used without the bypass must be known.
  `GZ_ASSERT_KNOWN_IF(a_pay0_read_known, ram_rdata[0], read_rsp_q[0].hit && !bypass_q[0])
  `GZ_ASSERT_KNOWN_IF(a_pay1_read_known, ram_rdata[1], read_rsp_q[1].hit && !bypass_q[1])

  // Results and decisions are known
  `GZ_ASSERT_KNOWN_IF(a_rsp0_res_known, rsp0_res_o, rsp0_res_o.valid)
  `GZ_ASSERT_KNOWN_IF(a_rsp1_res_known, rsp1_res_o, rsp1_res_o.valid)
  `GZ_ASSERT_KNOWN_IF(a_req_res_known, req_res_o, req_res_o.valid)
  `GZ_ASSERT_KNOWN_IF(a_count_upd_known, count_upd_o, 1'b1)
  `GZ_ASSERT_KNOWN_IF(a_slot_evt_known, slot_evt_o, 1'b1)
  `GZ_ASSERT_KNOWN_IF(a_pay_known, {pay_slot_o, pay_o}, pay_we_o)
  `GZ_ASSERT_KNOWN_IF(a_valid_known, valid_q, 1'b1)
  `GZ_ASSERT_KNOWN_IF(a_scan_set_known, scan_set_i.slot, scan_set_i.valid)
  if (Slots < SlotsMax) begin : g_range_check
    `GZ_ASSERT(a_scan_set_range, scan_set_i.valid |-> scan_set_i.slot < SlotMaxW'(Slots))
    `GZ_ASSERT(a_scan_slot_range, scan_slot_i < SlotMaxW'(Slots))
  end

  // Same-edge cases of the handshakes
  `GZ_COVER(c_full_retire_alloc, alloc_free && (valid_q == '1))
  `GZ_COVER(c_two_finals_one_id, final0 && final1 && same_q[0] && (|hit0))
  `GZ_COVER(c_takeover, takeover)
  `GZ_COVER(c_untracked_dup, untracked_dup)
  `GZ_COVER(c_read_bypass, |bypass_q)

endmodule
