// Trace record intake: takes event and sweep records for the beat buffer or the record stream.
module gz_trace_intake
  import gz_pkg::*;
#(
    parameter int unsigned BufDepth = 16,  // beats
    localparam int unsigned BufCntW = $clog2(BufDepth + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,
    input logic stream_i,

    // event records
    output logic            evt_pop_o,
    input  logic            evt_empty_i,
    input  logic            evt_data_valid_i,
    input  logic [RecW-1:0] evt_data_i,

    // sweep records
    input  logic            swp_valid_i,
    output logic            swp_ready_o,
    input  logic [RecW-1:0] swp_data_i,

    // beat buffer
    input  logic [BufCntW-1:0] buf_count_i,
    output logic               buf_push_o,
    output logic [   RecW-1:0] buf_data_o,

    // record stream
    output logic            rec_valid_o,
    input  logic            rec_ready_i,
    output logic [RecW-1:0] rec_data_o,

    output logic idle_o
);

  `include "gz_assert.svh"

  localparam int unsigned StreamSlots = 3;  // presented, waiting and in flight
  localparam int unsigned SkidDepth = StreamSlots - 1;
  localparam int unsigned SkidCntW = $clog2(SkidDepth + 1);

  logic                take_evt;
  logic                take_swp;
  logic                last_was_evt_q;
  logic                mem_room;
  logic                stream_room;

  // memory side
  logic                pop_pending_q;  // one event pop in flight
  logic [ BufCntW-1:0] reserved;
  logic                buf_ready;

  // stream side
  logic                in_valid_q;  // taken at the last edge
  logic                in_evt_q;
  logic [    RecW-1:0] swp_hold_q;
  logic [    RecW-1:0] in_data;
  logic                out_valid_q;
  logic [    RecW-1:0] out_data_q;
  logic                beat;
  logic                out_free;
  logic                skid_push;
  logic                skid_in_ready;
  logic                skid_valid;
  logic                skid_pop;
  logic [    RecW-1:0] skid_data;
  logic [SkidCntW-1:0] skid_count;
  logic [         2:0] held;

  // TAKE
  // Event and sweep records alternate when both wait. The memory side reserves a beat slot
  // before an event pop, because the record arrives a cycle or two later, and pops one at a
  // time.
  // The stream side counts three slots without the beat of this cycle, so rec_ready_i stays
  // out of the pop path and a record can still be taken at every edge.
  assign reserved = buf_count_i + BufCntW'(pop_pending_q);
  assign buf_ready = reserved < BufCntW'(BufDepth - 1);
  assign held = 3'(out_valid_q) + 3'(skid_count) + 3'(in_valid_q);
  assign mem_room = !stream_i && buf_ready && !pop_pending_q;
  assign stream_room = stream_i && (held < 3'(StreamSlots));

  always_comb begin
    take_evt = 1'b0;
    take_swp = 1'b0;
    if (enable_i && (mem_room || stream_room)) begin
      if (!evt_empty_i && swp_valid_i) begin
        take_evt = !last_was_evt_q;
        take_swp = last_was_evt_q;
      end else begin
        take_evt = !evt_empty_i;
        take_swp = swp_valid_i;
      end
    end
  end

  assign evt_pop_o   = take_evt;
  assign swp_ready_o = take_swp;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pop_pending_q  <= 1'b0;
      last_was_evt_q <= 1'b0;
      in_valid_q     <= 1'b0;
      in_evt_q       <= 1'b0;
    end else begin
      if (take_evt && !stream_i) begin
        pop_pending_q <= 1'b1;
      end else if (evt_data_valid_i) begin
        pop_pending_q <= 1'b0;
      end
      if (take_evt) begin
        last_was_evt_q <= 1'b1;
      end else if (take_swp) begin
        last_was_evt_q <= 1'b0;
      end
      in_valid_q <= (take_evt || take_swp) && stream_i;
      in_evt_q   <= take_evt;
    end
  end

  // MEMORY SIDE
  assign buf_push_o = evt_data_valid_i && pop_pending_q || take_swp && !stream_i;
  assign buf_data_o = (take_swp && !stream_i) ? swp_data_i : evt_data_i;

  // STREAM SIDE
  // The event FIFO returns a popped record in the next cycle, and a sweep record is held for
  // a cycle to match, so both kinds reach the stream one edge after their take and in order.
  // Back-to-back pops rely on that fixed latency, which the memory side does not.
  always_ff @(posedge clk_i) begin
    if (take_swp && stream_i) begin
      swp_hold_q <= swp_data_i;
    end
  end

  assign in_data = in_evt_q ? evt_data_i : swp_hold_q;
  assign beat = out_valid_q && rec_ready_i;
  assign out_free = !out_valid_q || beat;
  assign skid_pop = out_free && skid_valid;
  assign skid_push = in_valid_q && !(out_free && !skid_valid);

  gz_fifo #(
      .Width(RecW),
      .Depth(SkidDepth)
  ) u_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_valid_i (skid_push),
      .in_ready_o (skid_in_ready),
      .in_data_i  (in_data),
      .out_valid_o(skid_valid),
      .out_ready_i(skid_pop),
      .out_data_o (skid_data),
      .count_o    (skid_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (out_free) begin
      out_valid_q <= skid_valid || in_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_free) begin
      out_data_q <= skid_valid ? skid_data : in_data;
    end
  end

  assign rec_valid_o = out_valid_q;
  assign rec_data_o = out_data_q;
  assign idle_o = !pop_pending_q && !in_valid_q && !out_valid_q && !skid_valid;

  // ASSERTIONS
  `GZ_ASSERT_MUTEX(a_take_one, take_evt, take_swp)
  `GZ_ASSERT(a_skid_room, skid_push |-> skid_in_ready)
  `GZ_ASSERT(a_held_range, held <= 3'(StreamSlots))
  `GZ_ASSERT(a_stream_evt_data, in_valid_q && in_evt_q |-> evt_data_valid_i)
  `GZ_ASSERT(a_rec_hold, rec_valid_o && !rec_ready_i |=> rec_valid_o && $stable(rec_data_o))
  `GZ_ASSERT_KNOWN_IF(a_rec_valid_known, rec_valid_o, 1'b1)
  `GZ_ASSERT_KNOWN_IF(a_rec_known, rec_data_o, rec_valid_o)

  `GZ_COVER(c_beat_every_edge, beat ##1 beat ##1 beat)
  `GZ_COVER(c_stream_full, held == 3'(StreamSlots) && !rec_ready_i)
  `GZ_COVER(c_stream_alternate, in_valid_q && in_evt_q && take_swp)

endmodule
