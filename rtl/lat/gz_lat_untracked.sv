// Untracked set of gz_lat: one flag per transaction ID.
module gz_lat_untracked
  import gz_lat_pkg::*;
#(
    parameter int unsigned IdW = 12
) (
    input  logic           clk_i,
    input  logic           rst_ni,
    input  logic [IdW-1:0] req_id_i,
    input  logic [IdW-1:0] rsp0_id_i,
    input  logic [IdW-1:0] rsp1_id_i,
    output logic           req_set_o,
    output logic           rsp0_set_o,
    output logic           rsp1_set_o,
    input  logic           clear0_i,     // final response on an untracked ID
    input  logic [IdW-1:0] clear0_id_i,
    input  logic           clear1_i,
    input  logic [IdW-1:0] clear1_id_i,
    input  logic           write_i,      // request, after both clears
    input  logic [IdW-1:0] write_id_i,
    input  logic           write_set_i
);

  `include "gz_assert.svh"

  localparam int unsigned Ids = 1 << IdW;

  logic [Ids-1:0] set_q;
  logic [Ids-1:0] set_d;

  // LOOKUPS
  assign req_set_o  = set_q[req_id_i];
  assign rsp0_set_o = set_q[rsp0_id_i];
  assign rsp1_set_o = set_q[rsp1_id_i];

  // UPDATE
  always_comb begin
    set_d = set_q;
    if (clear0_i) begin
      set_d[clear0_id_i] = 1'b0;
    end
    if (clear1_i) begin
      set_d[clear1_id_i] = 1'b0;
    end
    if (write_i) begin
      set_d[write_id_i] = write_set_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      set_q <= '0;
    end else begin
      set_q <= set_d;
    end
  end

  // Every clear comes from a lookup that the table corrected for the updates
  // of the edge before, so the flag it clears must be set now.
  logic clear_both;
  logic write_clear;
  logic write_after_clear;

  assign clear_both = clear0_i && clear1_i && (clear0_id_i == clear1_id_i);
  assign write_clear = write_i && !write_set_i;
  assign write_after_clear = (clear0_i && (clear0_id_i == write_id_i))
                           || (clear1_i && (clear1_id_i == write_id_i));

  `GZ_ASSERT(a_clear0_set, clear0_i |-> set_q[clear0_id_i])
  `GZ_ASSERT(a_clear1_set, clear1_i |-> set_q[clear1_id_i])
  `GZ_ASSERT(a_clear_once, !clear_both)
  `GZ_ASSERT(a_write_clear_set, write_clear |-> set_q[write_id_i] && !write_after_clear)
  `GZ_ASSERT_KNOWN_IF(a_clear0_known, clear0_id_i, clear0_i)
  `GZ_ASSERT_KNOWN_IF(a_clear1_known, clear1_id_i, clear1_i)
  `GZ_ASSERT_KNOWN_IF(a_write_known, {write_id_i, write_set_i}, write_i)
  `GZ_ASSERT_INIT(a_id_width, IdW >= 1 && IdW <= IdMaxW)

endmodule
