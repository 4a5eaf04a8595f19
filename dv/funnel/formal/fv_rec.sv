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

  // TRACKED RECORD
  logic [Inputs-1:0]            write;
  logic [Inputs-1:0][HeldW-1:0] held;
  logic                         pick;
  logic [           1:0]        pick_in;
  logic                         start;
  logic                         track_old;
  logic                         track_last;
  logic [Inputs-1:0]            head_valid;
  logic [Inputs-1:0]            tail_valid;
  logic [Inputs-1:0]            head_old;
  logic [Inputs-1:0]            tail_old;
  logic [Inputs-1:0][RecW-1:0]  head_data;
  logic [Inputs-1:0][RecW-1:0]  tail_data;

  assign pick    = free_i[16];
  assign pick_in = free_i[18:17];

  for (genvar n = 0; n < Inputs; n++) begin : g_skid
    assign head_valid[n] = u_in.g_skid[n].head_valid_q;
    assign tail_valid[n] = u_in.g_skid[n].tail_valid_q;
    assign head_old[n]   = u_in.g_skid[n].head_old_q;
    assign tail_old[n]   = u_in.g_skid[n].tail_old_q;
    assign head_data[n]  = u_in.g_skid[n].head_q;
    assign tail_data[n]  = u_in.g_skid[n].tail_q;
  end

  fv_track_pkg::track_props_t props;
  fv_track_pkg::track_inv_t   inv;

  fv_track #(
      .Inputs(Inputs),
      .HeldW (HeldW)
  ) u_track (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .arm_i       (arm),
      .src_valid_i (src_valid),
      .src_ready_i (src_ready),
      .src_data_i  (src_data),
      .in_req_i    (in_req),
      .wr_valid_i  (wr_valid),
      .wr_entry_i  (wr_entry),
      .pick_i      (pick),
      .pick_in_i   (pick_in),
      .head_valid_i(head_valid),
      .tail_valid_i(tail_valid),
      .head_old_i  (head_old),
      .tail_old_i  (tail_old),
      .head_data_i (head_data),
      .tail_data_i (tail_data),
      .write_o     (write),
      .held_o      (held),
      .start_o     (start),
      .track_o     (),
      .track_old_o (track_old),
      .track_last_o(track_last),
      .props_o     (props),
      .inv_o       (inv)
  );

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
  // A record left behind in a skid buffer breaks req_held, or wait_bound
  // once ordinary grants go on without it.
  logic [Inputs+3:0] grants;
  logic              one_grant;
  logic              wait_bound;

  assign grants = {in_grant, queue_pop, start_grant, cap_grant, stop_grant};

  always_comb begin
    one_grant  = (grants & (grants - 1'b1)) == '0;
    wait_bound = 1'b1;
    for (int n = 0; n < Inputs; n++) begin
      wait_bound &= wait_q[n] <= WaitW'(Inputs);
    end
  end

  // PROOF FORM
`ifdef FORMAL
  fv_start u_start (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  always_comb begin
    if (rst_ni) begin
`ifdef FV_CONTROL
      p_control : assert (&{one_grant, props.write_held, props.req_held, props.held_max,
                            props.track_ahead, wait_bound});
`elsif FV_REACH
      r_track_old : cover (track_last && track_old);
      r_track_behind_one : cover (start && held[pick_in] == HeldW'(2) && write[pick_in]);
      r_wait_full : cover (wait_q[0] == WaitW'(Inputs) && in_grant[0]);
`else
      // The control properties are proven by the control task and assumed
      // here, where the data are proven by induction.
      a_control : assume (&{one_grant, props.write_held, props.req_held, props.held_max,
                            props.track_ahead, wait_bound});
      p_data : assert (props.track_entry && &inv);
`endif
    end
  end
`endif

  // SIMULATION FORM
  `GZ_ASSERT(a_one_grant, one_grant)
  `GZ_ASSERT(a_write_held, props.write_held)
  `GZ_ASSERT(a_req_held, props.req_held)
  `GZ_ASSERT(a_track_entry, props.track_entry)
  `GZ_ASSERT(a_track_ahead, props.track_ahead)
  `GZ_ASSERT(a_wait_bound, wait_bound)
  `GZ_ASSERT(a_invariants, &inv)
  `GZ_COVER(c_track_written, track_last)
  `GZ_COVER(c_track_behind_one, start && held[pick_in] == HeldW'(2) && write[pick_in])
  `GZ_COVER(c_track_old, track_last && track_old)
  `GZ_COVER(c_wait_full, wait_q[0] == WaitW'(Inputs) && in_grant[0])

endmodule
