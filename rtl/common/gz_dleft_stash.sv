// Fully associative d-left stash in flops: lookup, lowest free slot, insert and read.
module gz_dleft_stash #(
    parameter  int unsigned KeyW  = 64,
    parameter  int unsigned Slots = 16,
    localparam int unsigned SlotW = (Slots > 1) ? $clog2(Slots) : 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             clear_i,        // invalidate every slot
    input  logic [ KeyW-1:0] lookup_key_i,
    output logic [Slots-1:0] hit_o,          // one-hot, same cycle
    output logic             free_o,         // some slot is free
    output logic [SlotW-1:0] free_slot_o,
    input  logic             insert_i,
    input  logic [SlotW-1:0] insert_slot_i,
    input  logic [ KeyW-1:0] insert_key_i,
    input  logic [SlotW-1:0] rd_slot_i,
    output logic [ KeyW-1:0] rd_key_o,
    output logic [Slots-1:0] valid_o
);

  `include "gz_assert.svh"

  logic [Slots-1:0] valid_q;
  logic [Slots-1:0][KeyW-1:0] key_q;

  // STORAGE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (clear_i) begin
      valid_q <= '0;
    end else if (insert_i) begin
      valid_q[insert_slot_i] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (insert_i) begin
      key_q[insert_slot_i] <= insert_key_i;
    end
  end

  // LOOKUP
  always_comb begin
    for (int k = 0; k < Slots; k++) begin
      hit_o[k] = valid_q[k] && (key_q[k] == lookup_key_i);
    end
  end

  // LOWEST FREE SLOT
  always_comb begin
    free_slot_o = '0;
    for (int k = Slots - 1; k >= 0; k--) begin
      if (!valid_q[k]) begin
        free_slot_o = SlotW'(k);
      end
    end
  end

  assign free_o   = !(&valid_q);
  assign rd_key_o = key_q[rd_slot_i];
  assign valid_o  = valid_q;

  // ASSERTIONS
  `GZ_ASSERT(a_insert_free, insert_i && !clear_i |-> !valid_q[insert_slot_i])
  `GZ_ASSERT(a_hit_onehot, !$isunknown(lookup_key_i) |-> $onehot0(hit_o))
  `GZ_ASSERT_MUTEX(a_clear_insert, clear_i, insert_i)

endmodule
