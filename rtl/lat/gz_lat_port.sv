// Port front end: handshake registers, class map, timestamp and settle counter.
module gz_lat_port
  import gz_lat_pkg::*;
#(
    parameter int unsigned IdW   = 12,
    parameter int unsigned AddrW = 52
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 req_valid_i,
    input  logic                                 req_ready_i,
    input  logic       [    IdW-1:0]             req_id_i,
    input  logic       [OpcodeW-1:0]             req_opcode_i,
    input  logic       [  AddrW-1:0]             req_addr_i,
    input  logic                                 rsp0_valid_i,
    input  logic                                 rsp0_ready_i,
    input  logic       [    IdW-1:0]             rsp0_id_i,
    input  logic       [        1:0]             rsp0_kind_i,
    input  logic                                 rsp1_valid_i,
    input  logic                                 rsp1_ready_i,
    input  logic       [    IdW-1:0]             rsp1_id_i,
    input  logic       [        1:0]             rsp1_kind_i,
    input  run_state_e                           run_state_i,
    input  logic       [Opcodes-1:0][ClassW-1:0] class_map_i,
    input  logic       [SettleW-1:0]             settle_i,
    output lat_req_t                             req_o,
    output lat_rsp_t                             rsp0_o,
    output lat_rsp_t                             rsp1_o,
    output logic       [    TsW-1:0]             now_o,
    output logic                                 settling_o
);

  `include "gz_assert.svh"

  localparam int unsigned HalfW = TsW / 2;
  localparam logic [HalfW-1:0] LoCarryNext = {{(HalfW - 1) {1'b1}}, 1'b0};
  localparam logic [SettleW-1:0] SettleMax = {SettleW{1'b1}};

  // TIMESTAMP
  // The upper half increments on a carry flag registered one cycle ahead, when
  // the lower half is one short of all ones, so neither half needs more than a
  // 32-bit increment in one cycle.
  logic [HalfW-1:0] ts_lo_q;
  logic [HalfW-1:0] ts_hi_q;
  logic             ts_carry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ts_lo_q    <= '0;
      ts_hi_q    <= '0;
      ts_carry_q <= 1'b0;
    end else begin
      ts_lo_q    <= ts_lo_q + HalfW'(1);
      ts_carry_q <= ts_lo_q == LoCarryNext;
      if (ts_carry_q) begin
        ts_hi_q <= ts_hi_q + HalfW'(1);
      end
    end
  end

  assign now_o = {ts_hi_q, ts_lo_q};

  // SETTLE COUNTER
  logic [SettleW-1:0] settle_cnt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_cnt_q <= '0;
    end else if (settle_cnt_q != SettleMax) begin
      settle_cnt_q <= settle_cnt_q + SettleW'(1);
    end
  end

  assign settling_o = settle_cnt_q < settle_i;

  // HANDSHAKES
  logic req_fire;
  logic rsp0_fire;
  logic rsp1_fire;
  logic armed;

  assign req_fire  = req_valid_i && req_ready_i;
  assign rsp0_fire = rsp0_valid_i && rsp0_ready_i;
  assign rsp1_fire = rsp1_valid_i && rsp1_ready_i;
  assign armed     = run_state_i == ST_ARMED;

  // The fields of a channel load only with its handshake and hold otherwise.
  lat_req_t req_q;
  lat_rsp_t rsp0_q;
  lat_rsp_t rsp1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q <= '0;
    end else begin
      req_q.valid <= req_fire;
      if (req_fire) begin
        req_q.armed  <= armed;
        req_q.id     <= IdMaxW'(req_id_i);
        req_q.opcode <= req_opcode_i;
        req_q.addr   <= AddrMaxW'(req_addr_i);
        req_q.ts     <= now_o;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp0_q <= '0;
      rsp1_q <= '0;
    end else begin
      rsp0_q.valid <= rsp0_fire;
      rsp1_q.valid <= rsp1_fire;
      if (rsp0_fire) begin
        rsp0_q.armed    <= armed;
        rsp0_q.settling <= settling_o;
        rsp0_q.id       <= IdMaxW'(rsp0_id_i);
        rsp0_q.kind     <= rsp_kind_e'(rsp0_kind_i);
        rsp0_q.ts       <= now_o;
      end
      if (rsp1_fire) begin
        rsp1_q.armed    <= armed;
        rsp1_q.settling <= settling_o;
        rsp1_q.id       <= IdMaxW'(rsp1_id_i);
        rsp1_q.kind     <= rsp_kind_e'(rsp1_kind_i);
        rsp1_q.ts       <= now_o;
      end
    end
  end

  // CLASS MAP
  // The class follows the active map after the handshake edge, so an ARM at
  // that edge already applies to it.
  always_comb begin
    req_o     = req_q;
    req_o.cls = class_map_i[req_q.opcode];
  end

  assign rsp0_o = rsp0_q;
  assign rsp1_o = rsp1_q;

  // The class field of the register is never loaded.
  logic unused_req_cls;
  assign unused_req_cls = ^req_q.cls;

  // ASSERTIONS
  `GZ_ASSERT_INIT(a_id_width, IdW >= 1 && IdW <= IdMaxW)
  `GZ_ASSERT_INIT(a_addr_width, AddrW >= 1 && AddrW <= AddrMaxW)

  `GZ_ASSERT(a_now_counts, now_o == $past(now_o) + TsW'(1) || !$past(rst_ni))
  `GZ_ASSERT(a_settle_counts, settle_cnt_q == SettleMax || settle_cnt_q == $past(settle_cnt_q)
             + SettleW'(1) || !$past(rst_ni))
  `GZ_ASSERT(a_settle_holds, $past(settle_cnt_q) == SettleMax |-> settle_cnt_q == SettleMax)
  `GZ_ASSERT_KNOWN_IF(a_req_known, req_o, req_o.valid)
  `GZ_ASSERT_KNOWN_IF(a_rsp0_known, rsp0_o, rsp0_o.valid)
  `GZ_ASSERT_KNOWN_IF(a_rsp1_known, rsp1_o, rsp1_o.valid)
  `GZ_ASSERT_KNOWN_IF(a_valid_known, {req_o.valid, rsp0_o.valid, rsp1_o.valid}, 1'b1)
  `GZ_ASSERT_KNOWN_IF(a_run_state_known, run_state_i, req_fire || rsp0_fire || rsp1_fire)
  `GZ_ASSERT(a_run_state_legal, run_state_i inside {ST_DISARMED, ST_ARMED, ST_HALTED})

  `GZ_COVER(c_carry, ts_carry_q)
  `GZ_COVER(c_three_handshakes, req_fire && rsp0_fire && rsp1_fire)
  `GZ_COVER(c_settle_end, $fell(settling_o))

endmodule
