// Models shared by the funnel's proof harnesses.

package fv_track_pkg;

  typedef struct packed {
    logic write_held;
    logic req_held;
    logic held_max;
    logic track_ahead;
    logic track_entry;
  } track_props_t;

  typedef struct packed {
    logic held;
    logic track_in;
    logic track_head;
    logic track_tail;
  } track_inv_t;

endpackage

// PROOF START
// Reset is asserted in the first cycle of every trace.
module fv_start (
    input logic clk_i,
    input logic rst_ni
);

  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
  end

endmodule

// TRACKED RECORD
// Records taken and not yet written are counted per input at the ports. One
// record is picked at its take; ahead_q counts the records of its input taken
// before it and not yet written, so the write that finds ahead_q at zero must
// be the tracked record itself. The invariants hold the skid buffers to the
// counts and the tracked record to its place in its input's order: the write
// register, then the head slot, then the tail slot.
module fv_track
  import gz_funnel_pkg::*;
  import fv_track_pkg::*;
#(
    parameter int unsigned Inputs = 3,
    parameter int unsigned HeldW  = 3   // records of one input between take and write, up to 3
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         arm_i,
    input  logic [Inputs-1:0]            src_valid_i,
    input  logic [Inputs-1:0]            src_ready_i,
    input  logic [Inputs-1:0][RecW-1:0]  src_data_i,
    input  logic [Inputs-1:0]            in_req_i,
    input  logic                         wr_valid_i,
    input  entry_t                       wr_entry_i,
    input  logic                         pick_i,
    input  logic [       1:0]            pick_in_i,
    input  logic [Inputs-1:0]            head_valid_i,
    input  logic [Inputs-1:0]            tail_valid_i,
    input  logic [Inputs-1:0]            head_old_i,
    input  logic [Inputs-1:0]            tail_old_i,
    input  logic [Inputs-1:0][RecW-1:0]  head_data_i,
    input  logic [Inputs-1:0][RecW-1:0]  tail_data_i,
    output logic [Inputs-1:0]            write_o,
    output logic [Inputs-1:0][HeldW-1:0] held_o,
    output logic                         start_o,
    output logic                         track_o,
    output logic                         track_old_o,
    output logic                         track_last_o,
    output track_props_t                 props_o,
    output track_inv_t                   inv_o
);

  // RECORDS IN FLIGHT
  logic [Inputs-1:0]            push;
  logic [Inputs-1:0]            write;
  logic [Inputs-1:0][HeldW-1:0] held_q;

  assign push = src_valid_i & src_ready_i;

  for (genvar n = 0; n < Inputs; n++) begin : g_held
    assign write[n] = wr_valid_i && wr_entry_i.tag.kind == KindMonitor
                      && wr_entry_i.tag.src == InputW'(n);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        held_q[n] <= '0;
      end else begin
        held_q[n] <= held_q[n] + HeldW'(push[n]) - HeldW'(write[n]);
      end
    end
  end

  // TRACKED RECORD
  logic              start;
  logic              track_q;
  logic [       1:0] track_in_q;
  logic [ HeldW-1:0] ahead_q;
  logic [  RecW-1:0] track_data_q;
  logic              track_old_q;
  logic              track_write;
  logic              track_last;
  entry_t            track_expect;

  assign start       = !track_q && pick_i && pick_in_i < 2'(Inputs) && push[pick_in_i];
  assign track_write = track_q && write[track_in_q];
  assign track_last  = track_write && ahead_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_q     <= 1'b0;
      track_in_q  <= '0;
      ahead_q     <= '0;
      track_old_q <= 1'b0;
    end else if (start) begin
      track_q     <= 1'b1;
      track_in_q  <= pick_in_i;
      ahead_q     <= held_q[pick_in_i] - HeldW'(write[pick_in_i]);
      track_old_q <= 1'b0;
    end else if (track_q) begin
      if (track_last) begin
        track_q <= 1'b0;
      end else if (track_write) begin
        ahead_q <= ahead_q - 1'b1;
      end
      if (arm_i) begin
        track_old_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      track_data_q <= src_data_i[pick_in_i];
    end
  end

  always_comb begin
    track_expect          = '0;
    track_expect.tag.kind = KindMonitor;
    track_expect.tag.old  = track_old_q;
    track_expect.tag.src  = InputW'(track_in_q);
    track_expect.rec      = track_data_q;
  end

  // PROPERTIES
  always_comb begin
    props_o.write_held = 1'b1;
    props_o.req_held   = 1'b1;
    props_o.held_max   = 1'b1;
    for (int n = 0; n < Inputs; n++) begin
      props_o.write_held &= !write[n] || held_q[n] != '0;
      props_o.req_held &= in_req_i[n] == (held_q[n] != HeldW'(write[n]));
      props_o.held_max &= held_q[n] <= HeldW'(3);
    end
    props_o.track_ahead = !track_q || ahead_q < held_q[track_in_q];
    props_o.track_entry = !track_last || wr_entry_i == track_expect;
  end

  // INVARIANTS
  logic [HeldW-1:0] slot;  // the tracked record's place behind the write register

  assign slot = ahead_q - HeldW'(write[track_in_q]);

  always_comb begin
    inv_o.held = 1'b1;
    for (int n = 0; n < Inputs; n++) begin
      inv_o.held &= held_q[n] == HeldW'(head_valid_i[n]) + HeldW'(tail_valid_i[n]) + HeldW'(write[n]);
      inv_o.held &= !tail_valid_i[n] || head_valid_i[n];
    end
    inv_o.track_in   = !track_q || track_in_q < 2'(Inputs);
    inv_o.track_head = !track_q || track_write && ahead_q == '0 || slot != '0
                       || head_data_i[track_in_q] == track_data_q
                          && head_old_i[track_in_q] == track_old_q;
    inv_o.track_tail = !track_q || track_write && ahead_q == '0 || slot != HeldW'(1)
                       || tail_data_i[track_in_q] == track_data_q
                          && tail_old_i[track_in_q] == track_old_q;
  end

  assign write_o      = write;
  assign held_o       = held_q;
  assign start_o      = start;
  assign track_o      = track_q;
  assign track_old_o  = track_old_q;
  assign track_last_o = track_last;

endmodule

// TRIGGER HANDSHAKES
// In strict mode the monitors and the parent keep their side of the
// four-phase handshakes; otherwise the pins are free at every edge.
module fv_handshake #(
    parameter int unsigned Inputs = 3
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              strict_i,  // taken in reset
    input  logic [Inputs-1:0] raise_i,
    input  logic [Inputs-1:0] drop_i,
    input  logic              ack_i,
    input  logic [Inputs-1:0] mon_trig_ack_i,
    input  logic              trig_i,
    output logic              strict_o,
    output logic [Inputs-1:0] mon_trig_o,
    output logic              trig_ack_o
);

  logic              strict_q;
  logic [Inputs-1:0] mon_trig_q;
  logic              trig_ack_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      strict_q   <= strict_i;
      mon_trig_q <= '0;
      trig_ack_q <= 1'b0;
    end else begin
      for (int n = 0; n < Inputs; n++) begin
        mon_trig_q[n] <= mon_trig_q[n] ? !(mon_trig_ack_i[n] && drop_i[n])
                                       : !mon_trig_ack_i[n] && raise_i[n];
      end
      trig_ack_q <= trig_ack_q ? !(!trig_i && ack_i) : trig_i && ack_i;
    end
  end

  assign strict_o   = strict_q;
  assign mon_trig_o = strict_q ? mon_trig_q : raise_i;
  assign trig_ack_o = strict_q ? trig_ack_q : ack_i;

endmodule
