// Age scanner: one slot compare a cycle for timeouts, old marks and slot reads.
module gz_lat_scan
  import gz_lat_pkg::*;
#(
    parameter int unsigned AddrW = 52,
    parameter int unsigned Slots = 256
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic            [     TsW-1:0]             now_i,
    input  run_state_e                                 run_state_i,
    input  logic            [ Classes-1:0][StampW-1:0] timeout_i,
    input  logic                                       pay_we_i,
    input  logic            [SlotMaxW-1:0]             pay_slot_i,
    input  lat_scan_pay_t                              pay_i,
    input  lat_slot_evt_t   [         2:0]             slot_evt_i,
    output logic            [SlotMaxW-1:0]             scan_slot_o,
    input  lat_slot_state_t                            scan_state_i,
    output lat_scan_set_t                              scan_set_o,
    output lat_tmo_t                                   tmo_o,
    input  logic                                       slot_rd_i,
    input  logic            [SlotMaxW-1:0]             slot_rd_index_i,
    output logic                                       slot_rd_busy_o,
    output logic                                       slot_rd_done_o,
    output lat_slot_info_t                             slot_info_o
);

  `include "gz_assert.svh"

  localparam int unsigned SlotW = $clog2(Slots);
  localparam int unsigned PayW = StampW + ClassW + OpcodeW + AddrW;
  // The confirmed timeout leaves the confirm cycle (the 3rd after the compare)
  // and is loaded into tmo_o at StgSrc.
  localparam int unsigned TmoPad = StgSrc - 2;

  typedef struct packed {
    logic [StampW-1:0]  start;
    logic [ClassW-1:0]  cls;
    logic [OpcodeW-1:0] opcode;
    logic [AddrW-1:0]   addr;
  } pay_t;

  // Compare after the RAM read, with the slot state and the age
  typedef struct packed {
    logic [SlotW-1:0]  slot;
    lat_slot_state_t   state;
    pay_t              pay;
    logic [StampW-1:0] age;
    logic [TsW-1:0]    ts;
    logic              armed;
    logic              cancel;  // an event on the slot from the edge before the read
  } cmp_t;

  // Marks decided by a compare
  typedef struct packed {
    logic     reported;
    logic     old;
    lat_tmo_t tmo;
  } mark_t;

  function automatic logic evt_on(lat_slot_evt_t [2:0] evt, logic [SlotW-1:0] slot);
    logic hit;
    hit = 1'b0;
    for (int i = 0; i < 3; i++) begin
      hit |= evt[i].valid && (evt[i].slot == SlotMaxW'(slot));
    end
    return hit;
  endfunction

  // SCAN INDEX
  logic [SlotW-1:0] scan_idx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_idx_q <= '0;
    end else begin
      scan_idx_q <= scan_idx_q + 1'b1;
    end
  end

  // SLOT READ STATE
  logic             rd_busy_q;
  logic [SlotW-1:0] rd_index_q;
  logic             rd_changed_q;
  logic             rd_hit_evt;
  logic             rd_done;

  assign rd_hit_evt = evt_on(slot_evt_i, rd_index_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_busy_q    <= 1'b0;
      rd_index_q   <= '0;
      rd_changed_q <= 1'b0;
    end else if (slot_rd_i) begin
      rd_busy_q    <= 1'b1;
      rd_index_q   <= slot_rd_index_i[SlotW-1:0];
      rd_changed_q <= 1'b0;
    end else if (rd_done) begin
      rd_busy_q <= 1'b0;
    end else if (rd_busy_q && rd_hit_evt) begin
      rd_changed_q <= 1'b1;
    end
  end

  // PAYLOAD COPY
  pay_t pay_wr;
  pay_t pay_rd;
  pay_t pay_bypass_q;
  pay_t pay_cmp;
  logic bypass;
  logic bypass_q;

  assign pay_wr = '{
          start: pay_i.start,
          cls: pay_i.cls,
          opcode: pay_i.opcode,
          addr: pay_i.addr[AddrW-1:0]
      };

  gz_rf_1r1w #(
      .Depth(Slots),
      .Width(PayW)
  ) u_pay (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (1'b1),
      .raddr_i(scan_idx_q),
      .rdata_o(pay_rd),
      .we_i   (pay_we_i),
      .waddr_i(pay_slot_i[SlotW-1:0]),
      .wdata_i(pay_wr),
      .wmask_i({PayW{1'b1}})
  );

  // A write at the edge of the read leaves the macro's read data unknown, so
  // the write data is kept and used in its place.
  assign bypass = pay_we_i && (pay_slot_i == SlotMaxW'(scan_idx_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bypass_q <= 1'b0;
    end else begin
      bypass_q <= bypass;
    end
  end

  always_ff @(posedge clk_i) begin
    if (bypass) begin
      pay_bypass_q <= pay_wr;
    end
  end

  assign pay_cmp = bypass_q ? pay_bypass_q : pay_rd;

  // READ STAGE
  logic             read_valid_q;
  logic [SlotW-1:0] read_slot_q;
  logic             read_cancel_q;
  logic             read_rd_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q  <= 1'b0;
      read_slot_q   <= '0;
      read_cancel_q <= 1'b0;
      read_rd_q     <= 1'b0;
    end else begin
      read_valid_q  <= 1'b1;
      read_slot_q   <= scan_idx_q;
      read_cancel_q <= evt_on(slot_evt_i, scan_idx_q);
      read_rd_q     <= rd_busy_q && (rd_index_q == scan_idx_q);
    end
  end

  // AGE STAGE
  cmp_t              cmp_d;
  cmp_t              cmp_q;
  logic              cmp_valid_q;
  logic              cmp_rd_q;
  logic [StampW-1:0] age;

  assign scan_slot_o = SlotMaxW'(read_slot_q);
  assign age = scan_state_i.old ? StampMax : now_i[StampW-1:0] - pay_cmp.start;

  always_comb begin
    cmp_d        = '0;
    cmp_d.slot   = read_slot_q;
    cmp_d.state  = scan_state_i;
    cmp_d.pay    = pay_cmp;
    cmp_d.age    = age;
    cmp_d.ts     = now_i;
    cmp_d.armed  = run_state_i == ST_ARMED;
    cmp_d.cancel = read_cancel_q || evt_on(slot_evt_i, read_slot_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmp_valid_q <= 1'b0;
      cmp_rd_q    <= 1'b0;
    end else begin
      cmp_valid_q <= read_valid_q;
      cmp_rd_q    <= read_rd_q;
    end
  end

  always_ff @(posedge clk_i) begin
    cmp_q <= cmp_d;
  end

  // DECISION STAGE
  logic  [StampW-1:0] timeout;
  logic               tmo_hit;
  logic               old_hit;
  logic               cmp_cancel;
  logic               mark_set;
  logic               mark_set_q;
  mark_t              mark_d;
  mark_t              mark_q;

  assign timeout = timeout_i[cmp_q.state.cls];
  assign tmo_hit = cmp_valid_q && cmp_q.state.valid && !cmp_q.state.reported
                   && (timeout != '0) && (cmp_q.age > timeout);
  assign old_hit = cmp_valid_q && cmp_q.state.valid && !cmp_q.state.old && cmp_q.age[StampW-1];
  assign cmp_cancel = cmp_q.cancel || evt_on(slot_evt_i, cmp_q.slot);

  always_comb begin
    mark_d            = '0;
    mark_d.reported   = tmo_hit;
    mark_d.old        = old_hit;
    mark_d.tmo.valid  = tmo_hit;
    mark_d.tmo.armed  = cmp_q.armed;
    mark_d.tmo.slot   = SlotMaxW'(cmp_q.slot);
    mark_d.tmo.cls    = cmp_q.state.cls;
    mark_d.tmo.opcode = cmp_q.pay.opcode;
    mark_d.tmo.id     = cmp_q.state.id;
    mark_d.tmo.ts     = cmp_q.ts;
    mark_d.tmo.age    = cmp_q.age;
  end

  assign mark_set = (tmo_hit || old_hit) && !cmp_cancel;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mark_set_q <= 1'b0;
    end else begin
      mark_set_q <= mark_set;
    end
  end

  always_ff @(posedge clk_i) begin
    mark_q <= mark_d;
  end

  // SLOT READ RESULT
  lat_slot_info_t info_d;
  lat_slot_info_t info_q;

  assign rd_done = cmp_valid_q && cmp_rd_q;

  always_comb begin
    info_d         = '0;
    info_d.valid   = cmp_q.state.valid;
    info_d.changed = rd_changed_q || rd_hit_evt;
    if (cmp_q.state.valid) begin
      info_d.reported = cmp_q.state.reported;
      info_d.old      = cmp_q.state.old;
      info_d.cls      = cmp_q.state.cls;
      info_d.opcode   = cmp_q.pay.opcode;
      info_d.id       = cmp_q.state.id;
      info_d.start    = cmp_q.pay.start;
      info_d.age      = cmp_q.age;
      info_d.addr     = AddrMaxW'(cmp_q.pay.addr);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      info_q <= '0;
    end else if (rd_done) begin
      info_q <= info_d;
    end
  end

  assign slot_rd_busy_o = rd_busy_q;
  assign slot_rd_done_o = rd_done;
  assign slot_info_o = info_q;

  // MARK SET
  // An event on the slot at the edge before the set is already in the table,
  // so the set is withdrawn here; one at the set edge itself is dropped by the
  // table and caught by the confirm below.
  logic     set_ok;
  logic     tmo_set_q;
  lat_tmo_t tmo_set_data_q;
  lat_tmo_t tmo_confirm;

  assign set_ok = mark_set_q && !evt_on(slot_evt_i, mark_q.tmo.slot[SlotW-1:0]);

  always_comb begin
    scan_set_o          = '0;
    scan_set_o.valid    = set_ok;
    scan_set_o.slot     = mark_q.tmo.slot;
    scan_set_o.reported = mark_q.reported;
    scan_set_o.old      = mark_q.old;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tmo_set_q <= 1'b0;
    end else begin
      tmo_set_q <= set_ok && mark_q.reported;
    end
  end

  always_ff @(posedge clk_i) begin
    tmo_set_data_q <= mark_q.tmo;
  end

  // TIMEOUT CONFIRM
  always_comb begin
    tmo_confirm       = tmo_set_data_q;
    tmo_confirm.valid = tmo_set_q && !evt_on(slot_evt_i, tmo_set_data_q.slot[SlotW-1:0]);
  end

  gz_delay #(
      .Width ($bits(lat_tmo_t)),
      .Stages(TmoPad)
  ) u_tmo_pad (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (tmo_confirm),
      .q_o   (tmo_o)
  );

  // UNUSED
  logic unused_inputs;
  assign unused_inputs = ^{pay_i.addr, slot_rd_index_i, cmp_q.pay.cls};

  // ASSERTIONS
`ifndef SYNTHESIS
  localparam int unsigned RdBound = Slots + 8;
  localparam int unsigned RdCountW = $clog2(RdBound + 2);

  logic [RdCountW-1:0] rd_cycles_q;
  logic [$bits(lat_slot_info_t)-3:0] info_rest;  // every field except valid and changed

  assign info_rest = {
    info_d.reported,
    info_d.old,
    info_d.cls,
    info_d.opcode,
    info_d.id,
    info_d.start,
    info_d.age,
    info_d.addr
  };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_cycles_q <= '0;
    end else if (slot_rd_i) begin
      rd_cycles_q <= RdCountW'(1);
    end else if (rd_busy_q && !rd_done && rd_cycles_q != '1) begin
      rd_cycles_q <= rd_cycles_q + 1'b1;
    end
  end
`endif

  `GZ_ASSERT_INIT(a_slots, Slots >= 64 && Slots <= SlotsMax && (Slots & (Slots - 1)) == 0)
  `GZ_ASSERT_INIT(a_addr_width, AddrW >= 1 && AddrW <= AddrMaxW)
  `GZ_ASSERT_INIT(a_tmo_pad, StgSrc >= 3)

  // scan order
  `GZ_ASSERT(a_idx_range, 32'(scan_idx_q) < Slots)
  `GZ_ASSERT(a_idx_steps, read_valid_q |-> read_slot_q == scan_idx_q - 1'b1)
  `GZ_ASSERT(a_cmp_follows, cmp_valid_q |-> cmp_q.slot == read_slot_q - 1'b1)

  // payload copy
  `GZ_ASSERT_KNOWN_IF(a_pay_known, pay_cmp, read_valid_q && scan_state_i.valid && !cmp_d.cancel)
  `GZ_ASSERT(a_pay_class,
             cmp_valid_q && cmp_q.state.valid && !cmp_q.cancel |-> cmp_q.pay.cls == cmp_q.state.cls)
  `GZ_ASSERT(a_pay_slot_range, pay_we_i |-> 32'(pay_slot_i) < Slots)

  // decisions
  `GZ_ASSERT(a_tmo_valid_slot, tmo_hit |-> cmp_q.state.valid && !cmp_q.state.reported)
  `GZ_ASSERT(a_tmo_enabled, tmo_hit |-> timeout != '0 && cmp_q.age > timeout)
  `GZ_ASSERT(a_old_age, old_hit |-> cmp_q.age >= 32'h8000_0000)
  `GZ_ASSERT(a_set_has_mark, scan_set_o.valid |-> scan_set_o.reported || scan_set_o.old)
  `GZ_ASSERT(a_set_slot_range, scan_set_o.valid |-> 32'(scan_set_o.slot) < Slots)
  `GZ_ASSERT(a_set_no_event, scan_set_o.valid |-> !evt_on(slot_evt_i, scan_set_o.slot[SlotW-1:0]))
  `GZ_ASSERT(a_tmo_after_set, tmo_confirm.valid |-> $past(scan_set_o.valid && scan_set_o.reported))
  `GZ_ASSERT_KNOWN_IF(a_set_known, scan_set_o, scan_set_o.valid)
  `GZ_ASSERT_KNOWN_IF(a_tmo_known, tmo_o, tmo_o.valid)
  `GZ_ASSERT_KNOWN_IF(a_tmo_valid_known, tmo_o.valid, 1'b1)

  // slot reads
  `GZ_ASSERT(a_rd_not_busy, slot_rd_i |-> !rd_busy_q)
  `GZ_ASSERT(a_rd_index_range, slot_rd_i |-> 32'(slot_rd_index_i) < Slots)
  `GZ_ASSERT(a_rd_done_busy, rd_done |-> rd_busy_q)
  `GZ_ASSERT(a_rd_bound, rd_busy_q |-> 32'(rd_cycles_q) <= RdBound)
  `GZ_ASSERT(a_rd_info_zero, rd_done && !info_d.valid |-> info_rest == '0)
  `GZ_ASSERT_KNOWN_IF(a_info_known, slot_info_o, 1'b1)

  `GZ_COVER(c_tmo, tmo_o.valid)
  `GZ_COVER(c_tmo_cancel, tmo_hit && cmp_cancel)
  `GZ_COVER(c_set_withdrawn, mark_set_q && !set_ok)
  `GZ_COVER(c_tmo_dropped, tmo_set_q && !tmo_confirm.valid)
  `GZ_COVER(c_bypass, bypass)
  `GZ_COVER(c_rd_changed, rd_done && info_d.changed)

endmodule
