// Harness for gz_funnel_in and gz_funnel_arb: a tracked record of any input, from its take to its write.
module fv_rec
  import gz_funnel_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input logic [63:0] free_i
);

  `include "gz_assert.svh"

  localparam int unsigned Inputs = 3;
  localparam int unsigned Reqs = Inputs + 1;
  localparam int unsigned HeldW = 3;  // records of one input between take and write, up to 3
  localparam int unsigned WaitW = $clog2(Reqs + 1);

  logic [Inputs-1:0]           src_valid;
  logic [Inputs-1:0]           src_ready;
  logic [Inputs-1:0][RecW-1:0] src_data;
  logic [Inputs-1:0]           take_en;
  logic                        arm;
  logic [Inputs-1:0]           in_req;
  logic [Inputs-1:0][RecW-1:0] in_head;
  logic [Inputs-1:0]           in_head_old;
  logic [Inputs-1:0]           in_grant;
  logic [  CountW-1:0]         taken;
  logic                        open;
  logic                        queue_valid;
  logic                        queue_pop;
  trig_evt_t                   queue_head;
  trig_evt_t                   cap_evt;
  start_rec_t                  start_rec;
  stop_rec_t                   stop_rec;
  logic                        start_pend_q;
  logic                        cap_pend_q;
  logic                        stop_pend_q;
  logic                        start_grant;
  logic                        cap_grant;
  logic                        stop_grant;
  logic                        ord_grant;
  logic                        wr_valid;
  entry_t                      wr_entry;

  // RUN STATE
  // A reduced copy of the capture control: ARM only from a state that was
  // not capturing in this cycle or the last, with no funnel record waiting,
  // so that no record is taken and nothing is granted at the ARM edge.
  logic capturing_q;
  logic was_capturing_q;
  logic stop;
  logic capture;
  logic pend;

  assign pend = start_pend_q || cap_pend_q || stop_pend_q;
  assign arm = free_i[6] && free_i[7] && !capturing_q && !was_capturing_q && !pend;
  assign stop = capturing_q && &free_i[10:8] && free_i[19];
  assign capture = capturing_q && !cap_pend_q && &free_i[13:11];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capturing_q     <= 1'b0;
      was_capturing_q <= 1'b0;
      start_pend_q    <= 1'b0;
      cap_pend_q      <= 1'b0;
      stop_pend_q     <= 1'b0;
    end else begin
      capturing_q     <= arm || (capturing_q && !stop);
      was_capturing_q <= capturing_q;
      start_pend_q    <= arm;
      cap_pend_q      <= capture || (cap_pend_q && !cap_grant);
      stop_pend_q     <= stop || (stop_pend_q && !stop_grant);
    end
  end

  // STIMULUS
  // Room in FIFO mode and the input enables are free while capturing.
  assign src_valid   = free_i[2:0];
  assign take_en     = capturing_q ? free_i[5:3] : '0;
  assign open        = capturing_q && free_i[14];
  assign queue_valid = free_i[15];
  assign queue_head  = trig_evt_t'(free_i[63:20]);
  assign cap_evt     = trig_evt_t'(~free_i[63:20]);
  assign start_rec   = start_rec_t'({2{free_i}});
  assign stop_rec    = stop_rec_t'({2{~free_i}});

`ifdef FORMAL
  (* anyseq *) logic [Inputs-1:0][RecW-1:0] data_any;
  assign src_data = data_any;
`else
  for (genvar n = 0; n < Inputs; n++) begin : g_data
    assign src_data[n] = {free_i[31:0], free_i[63:32], ~free_i[31:0], free_i[63:32]} ^ RecW'(n);
  end
`endif

  gz_funnel_in #(
      .Inputs(Inputs)
  ) u_in (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .src_valid_i  (src_valid),
      .src_ready_o  (src_ready),
      .src_data_i   (src_data),
      .take_en_i    (take_en),
      .arm_i        (arm),
      .clear_i      (1'b0),
      .req_o        (in_req),
      .head_o       (in_head),
      .head_old_o   (in_head_old),
      .grant_i      (in_grant),
      .taken_index_i('0),
      .taken_o      (taken)
  );

  gz_funnel_arb #(
      .Inputs(Inputs)
  ) u_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .arm_i        (arm),
      .open_i       (open),
      .in_req_i     (in_req),
      .in_head_i    (in_head),
      .in_head_old_i(in_head_old),
      .in_grant_o   (in_grant),
      .queue_valid_i(queue_valid),
      .queue_head_i (queue_head),
      .queue_pop_o  (queue_pop),
      .start_pend_i (start_pend_q),
      .start_rec_i  (start_rec),
      .cap_pend_i   (cap_pend_q),
      .cap_evt_i    (cap_evt),
      .stop_pend_i  (stop_pend_q),
      .stop_rec_i   (stop_rec),
      .start_grant_o(start_grant),
      .cap_grant_o  (cap_grant),
      .stop_grant_o (stop_grant),
      .ord_grant_o  (ord_grant),
      .wr_valid_o   (wr_valid),
      .wr_entry_o   (wr_entry)
  );

  // RECORDS IN FLIGHT
  // Taken and not yet written, per input, counted at the ports only.
  logic [Inputs-1:0]            push;
  logic [Inputs-1:0]            write;
  logic [Inputs-1:0][HeldW-1:0] held_q;

  assign push = src_valid & src_ready;

  for (genvar n = 0; n < Inputs; n++) begin : g_held
    assign write[n] = wr_valid && wr_entry.tag.kind == KindMonitor && wr_entry.tag.src == InputW'(n);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        held_q[n] <= '0;
      end else begin
        held_q[n] <= held_q[n] + HeldW'(push[n]) - HeldW'(write[n]);
      end
    end
  end

  // TRACKED RECORD
  // A record is picked at its take; ahead_q counts the records of its input
  // taken before it and not yet written. The write that finds ahead_q at zero
  // must be the tracked record itself.
  logic                  pick;
  logic [           1:0] pick_in;
  logic                  start;
  logic                  track_q;
  logic [           1:0] track_in_q;
  logic [     HeldW-1:0] ahead_q;
  logic [      RecW-1:0] track_data_q;
  logic                  track_old_q;
  logic                  track_write;
  logic                  track_last;

  assign pick        = free_i[16];
  assign pick_in     = free_i[18:17];
  assign start       = !track_q && pick && pick_in < 2'(Inputs) && push[pick_in];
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
      track_in_q  <= pick_in;
      ahead_q     <= held_q[pick_in] - HeldW'(write[pick_in]);
      track_old_q <= 1'b0;
    end else if (track_q) begin
      if (track_last) begin
        track_q <= 1'b0;
      end else if (track_write) begin
        ahead_q <= ahead_q - 1'b1;
      end
      if (arm) begin
        track_old_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      track_data_q <= src_data[pick_in];
    end
  end

  // ROUND ROBIN WAIT
  // Ordinary grants to others while an input requests, counted from its
  // last grant or from ARM.
  logic [Inputs-1:0][WaitW-1:0] wait_q;

  for (genvar n = 0; n < Inputs; n++) begin : g_wait
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wait_q[n] <= '0;
      end else if (arm || in_grant[n] || !in_req[n]) begin
        wait_q[n] <= '0;
      end else if (ord_grant) begin
        wait_q[n] <= wait_q[n] + 1'b1;
      end
    end
  end

  // PROPERTIES
  // Loss, duplication and reorder each put another record at the tracked
  // record's place. A record left behind in a skid buffer breaks req_held, or
  // wait_bound once ordinary grants go on without it.
  typedef struct packed {
    logic one_grant;
    logic write_held;
    logic req_held;
    logic held_max;
    logic track_entry;
    logic track_ahead;
    logic wait_bound;
  } props_t;

  props_t props;
  entry_t track_expect;

  always_comb begin
    track_expect          = '0;
    track_expect.tag.kind = KindMonitor;
    track_expect.tag.old  = track_old_q;
    track_expect.tag.src  = InputW'(track_in_q);
    track_expect.rec      = track_data_q;
  end

  logic [Inputs+3:0] grants;

  assign grants = {in_grant, queue_pop, start_grant, cap_grant, stop_grant};

  always_comb begin
    props.one_grant   = (grants & (grants - 1'b1)) == '0;
    props.write_held  = 1'b1;
    props.req_held    = 1'b1;
    props.held_max    = 1'b1;
    props.wait_bound  = 1'b1;
    for (int n = 0; n < Inputs; n++) begin
      props.write_held &= !write[n] || held_q[n] != '0;
      props.req_held &= in_req[n] == (held_q[n] != HeldW'(write[n]));
      props.held_max &= held_q[n] <= HeldW'(3);
      props.wait_bound &= wait_q[n] <= WaitW'(Inputs);
    end
    props.track_entry = !track_last || wr_entry == track_expect;
    props.track_ahead = !track_q || ahead_q < held_q[track_in_q];
  end

  // INVARIANTS
  // The skid buffers hold what the counts say, and the tracked record sits at
  // its place in its input's order: the write register, then the head slot,
  // then the tail slot.
  logic [Inputs-1:0]           head_valid;
  logic [Inputs-1:0]           tail_valid;
  logic [Inputs-1:0]           head_old;
  logic [Inputs-1:0]           tail_old;
  logic [Inputs-1:0][RecW-1:0] head_data;
  logic [Inputs-1:0][RecW-1:0] tail_data;

  for (genvar n = 0; n < Inputs; n++) begin : g_skid
    assign head_valid[n] = u_in.g_skid[n].head_valid_q;
    assign tail_valid[n] = u_in.g_skid[n].tail_valid_q;
    assign head_old[n]   = u_in.g_skid[n].head_old_q;
    assign tail_old[n]   = u_in.g_skid[n].tail_old_q;
    assign head_data[n]  = u_in.g_skid[n].head_q;
    assign tail_data[n]  = u_in.g_skid[n].tail_q;
  end

  typedef struct packed {
    logic held;
    logic track_in;
    logic track_head;
    logic track_tail;
  } inv_t;

  inv_t             inv;
  logic [HeldW-1:0] slot;  // the tracked record's place behind the write register

  assign slot = ahead_q - HeldW'(write[track_in_q]);

  always_comb begin
    inv.held = 1'b1;
    for (int n = 0; n < Inputs; n++) begin
      inv.held &= held_q[n] == HeldW'(head_valid[n]) + HeldW'(tail_valid[n]) + HeldW'(write[n]);
      inv.held &= !tail_valid[n] || head_valid[n];
    end
    inv.track_in = !track_q || track_in_q < 2'(Inputs);
    inv.track_head = !track_q || track_write && ahead_q == '0 || slot != '0
                     || head_data[track_in_q] == track_data_q && head_old[track_in_q] == track_old_q;
    inv.track_tail = !track_q || track_write && ahead_q == '0 || slot != HeldW'(1)
                     || tail_data[track_in_q] == track_data_q && tail_old[track_in_q] == track_old_q;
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

  always_comb begin
    if (rst_ni) begin
`ifdef FV_CONTROL
      p_control : assert (&{props.one_grant, props.write_held, props.req_held, props.held_max,
                            props.track_ahead, props.wait_bound});
`elsif FV_REACH
      r_track_old : cover (track_last && track_old_q);
      r_track_behind_one : cover (start && held_q[pick_in] == HeldW'(2) && write[pick_in]);
      r_wait_full : cover (wait_q[0] == WaitW'(Inputs) && in_grant[0]);
`else
      // The control properties are proven by the control task and assumed
      // here, where the data are proven by induction.
      a_control : assume (&{props.one_grant, props.write_held, props.req_held, props.held_max,
                            props.track_ahead, props.wait_bound});
      p_data : assert (props.track_entry && &inv);
`endif
    end
  end
`endif

  // SIMULATION FORM
  `GZ_ASSERT(a_one_grant, props.one_grant)
  `GZ_ASSERT(a_write_held, props.write_held)
  `GZ_ASSERT(a_req_held, props.req_held)
  `GZ_ASSERT(a_track_entry, props.track_entry)
  `GZ_ASSERT(a_track_ahead, props.track_ahead)
  `GZ_ASSERT(a_wait_bound, props.wait_bound)
  `GZ_ASSERT(a_invariants, &inv)
  `GZ_COVER(c_track_written, track_last)
  `GZ_COVER(c_track_behind_one, start && held_q[pick_in] == HeldW'(2) && write[pick_in])
  `GZ_COVER(c_track_old, track_last && track_old_q)
  `GZ_COVER(c_wait_full, wait_q[0] == WaitW'(Inputs) && in_grant[0])

endmodule
