// Harness for the read-port sharing and the cancel of gz_sweep.
module fv_sweep
  import gz_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input logic [63:0] free_i
);

  `include "gz_assert.svh"

  localparam int unsigned Ports = 4;  // state, transition, directory, chunk
  localparam int unsigned IndexW = 13;
  localparam logic [1:0] OwnSweep = 2'd2;  // value of OwnSweep in the unit's owner type

  // REGISTER FILE REQUESTS
  // Each port has its own request, held with its index until acknowledged.
  logic [Ports-1:0]             regs_req_q;
  logic [Ports-1:0][IndexW-1:0] regs_index_q;
  logic [Ports-1:0]             regs_ack;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      regs_req_q   <= '0;
      regs_index_q <= '0;
    end else begin
      for (int port = 0; port < Ports; port++) begin
        if (regs_req_q[port]) begin
          if (regs_ack[port]) begin
            regs_req_q[port] <= 1'b0;
          end
        end else if (free_i[port] && free_i[port+4]) begin
          regs_req_q[port]   <= 1'b1;
          regs_index_q[port] <= IndexW'({free_i[port+8], free_i[port+12], 9'd0});
        end
      end
    end
  end

  // TABLE PORTS
  // A port acknowledges any cycle its request is high; entry data are free.
  logic         [    Ports-1:0]             port_req;
  logic         [    Ports-1:0][IndexW-1:0] port_index;
  logic         [    Ports-1:0]             port_ack;
  state_entry_t                             state_data;
  trans_entry_t                             trans_data;
  dir_entry_t                               dir_data;
  chunk_entry_t                             chunk_data;
  logic         [      IdW-1:0]             state_index;
  logic         [TransIdxW-1:0]             trans_index;
  logic         [  DirIdxW-1:0]             dir_index;
  logic         [   ChunkW-1:0]             chunk_index;

  assign port_ack = free_i[19:16] & port_req;

  always_comb begin
    state_data         = '0;
    state_data.valid   = free_i[20];
    trans_data         = '0;
    trans_data.valid   = free_i[21];
    dir_data           = '0;
    dir_data.valid     = free_i[22];
    dir_data.length_m1 = {3'd0, free_i[24:23], 3'd0};
    dir_data.head      = ChunkW'(free_i[27:25]);
    chunk_data         = '0;
    chunk_data.next    = ChunkW'(free_i[30:28]);
  end

  // SWEEP CONTROL
  logic     busy;
  logic     done;
  logic     start;
  tbl_sel_e sel;
  logic     cancel;
  logic     rec_valid;
  logic     rec_ready;

  assign start = free_i[31] && !busy;
  assign sel = tbl_sel_e'(free_i[33:32]);
  assign cancel = &free_i[37:34];
  assign rec_ready = free_i[38];

  gz_sweep u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .start_i           (start),
      .sel_i             (sel),
      .cancel_i          (cancel),
      .regs_state_req_i  (regs_req_q[0]),
      .regs_state_index_i(regs_index_q[0][IdW-1:0]),
      .regs_state_ack_o  (regs_ack[0]),
      .regs_trans_req_i  (regs_req_q[1]),
      .regs_trans_index_i(regs_index_q[1][TransIdxW-1:0]),
      .regs_trans_ack_o  (regs_ack[1]),
      .regs_dir_req_i    (regs_req_q[2]),
      .regs_dir_index_i  (regs_index_q[2][DirIdxW-1:0]),
      .regs_dir_ack_o    (regs_ack[2]),
      .regs_chunk_req_i  (regs_req_q[3]),
      .regs_chunk_index_i(regs_index_q[3][ChunkW-1:0]),
      .regs_chunk_ack_o  (regs_ack[3]),
      .state_req_o       (port_req[0]),
      .state_index_o     (state_index),
      .state_ack_i       (port_ack[0]),
      .state_data_i      (state_data),
      .trans_req_o       (port_req[1]),
      .trans_index_o     (trans_index),
      .trans_ack_i       (port_ack[1]),
      .trans_data_i      (trans_data),
      .dir_req_o         (port_req[2]),
      .dir_index_o       (dir_index),
      .dir_ack_i         (port_ack[2]),
      .dir_data_i        (dir_data),
      .chunk_req_o       (port_req[3]),
      .chunk_index_o     (chunk_index),
      .chunk_ack_i       (port_ack[3]),
      .chunk_data_i      (chunk_data),
      .rec_valid_o       (rec_valid),
      .rec_ready_i       (rec_ready),
      .rec_o             (),
      .busy_o            (busy),
      .done_pulse_o      (done),
      .cancelled_o       (),
      .records_o         ()
  );

  assign port_index[0] = IndexW'(state_index);
  assign port_index[1] = IndexW'(trans_index);
  assign port_index[2] = IndexW'(dir_index);
  assign port_index[3] = IndexW'(chunk_index);

  // SWEEP SIDE
  // The sweep's own requests and the acknowledges it takes are read inside the unit.
  logic [Ports-1:0]             sweep_req;
  logic [Ports-1:0]             sweep_took;
  logic [Ports-1:0][IndexW-1:0] sweep_index;

  assign sweep_req = {
    u_dut.sweep_chunk_req, u_dut.sweep_dir_req, u_dut.sweep_trans_req, u_dut.sweep_state_req
  };
  assign sweep_took = {
    port_ack[3] && u_dut.own_chunk == OwnSweep,
    port_ack[2] && u_dut.own_dir == OwnSweep,
    port_ack[1] && u_dut.own_trans == OwnSweep,
    port_ack[0] && u_dut.own_state == OwnSweep
  };

  always_comb begin
    sweep_index    = '0;
    sweep_index[0] = IndexW'(u_dut.index_q[IdW-1:0]);
    sweep_index[1] = IndexW'(u_dut.index_q[TransIdxW-1:0]);
    sweep_index[2] = IndexW'(u_dut.index_q[DirIdxW-1:0]);
    sweep_index[3] = IndexW'(u_dut.chunk_q);
  end

  // CANCEL
  // A sweep stalls only on the acknowledge of a port it holds or on the take
  // of the record it offers. In any other cycle after a cancel it must move
  // on to its done cycle, and the only record it offers is the one it offered
  // when the cancel came.
  logic [Ports-1:0] sweep_owns;
  logic             stall;
  logic             stopping;
  logic             stopping_q;  // cancelled in an earlier cycle of this sweep
  logic             flight_q;  // the record offered at the cancel still waits

  assign sweep_owns = {
    u_dut.own_chunk == OwnSweep,
    u_dut.own_dir == OwnSweep,
    u_dut.own_trans == OwnSweep,
    u_dut.own_state == OwnSweep
  };
  assign stall = (sweep_owns != '0 && sweep_took == '0) || (rec_valid && !rec_ready);
  assign stopping = cancel || stopping_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stopping_q <= 1'b0;
      flight_q   <= 1'b0;
    end else begin
      stopping_q <= busy && !done && stopping;
      flight_q   <= busy && stopping && rec_valid && !rec_ready;
    end
  end

  // PREVIOUS CYCLE AND WAIT COUNT
  logic [Ports-1:0]             held_q;  // requested and not acknowledged
  logic [Ports-1:0][IndexW-1:0] index_q;
  logic [Ports-1:0][       1:0] sweep_turns_q;  // sweep reads while the register file waits
  logic                         moving_q;  // a cycle after a cancel without a stall

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q        <= '0;
      index_q       <= '0;
      sweep_turns_q <= '0;
      moving_q      <= 1'b0;
    end else begin
      held_q   <= port_req & ~port_ack;
      index_q  <= port_index;
      moving_q <= busy && stopping && !stall;
      for (int port = 0; port < Ports; port++) begin
        if (!regs_req_q[port] || regs_ack[port]) begin
          sweep_turns_q[port] <= '0;
        end else if (sweep_took[port] && sweep_turns_q[port] != '1) begin
          sweep_turns_q[port] <= sweep_turns_q[port] + 2'd1;
        end
      end
    end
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
`endif

  for (genvar port = 0; port < Ports; port++) begin : g_port
    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        p_held : assert (!held_q[port] || (port_req[port] && port_index[port] == index_q[port]));
        p_one_owner : assert (!port_ack[port] || (regs_ack[port] != sweep_took[port]));
        p_regs_index :
        assert (!regs_ack[port] || (regs_req_q[port] && port_index[port] == regs_index_q[port]));
        p_sweep_index :
        assert (!sweep_took[port] || (sweep_req[port] && port_index[port] == sweep_index[port]));
        p_regs_wait : assert (sweep_turns_q[port] <= 2'd1);
      end
    end

    `GZ_ASSERT(a_held,
               port_req[port] && !port_ack[port] |=> port_req[port] && $stable(port_index[port]))
    `GZ_ASSERT(a_one_owner, port_ack[port] |-> regs_ack[port] != sweep_took[port])
    `GZ_ASSERT(a_regs_index, regs_ack[port] |-> port_index[port] == regs_index_q[port])
    `GZ_ASSERT(a_sweep_index,
               sweep_took[port] |-> sweep_req[port] && port_index[port] == sweep_index[port])
    `GZ_ASSERT(a_regs_wait,
               regs_req_q[port] && sweep_took[port] && !regs_ack[port]
                            |=> !sweep_took[port] until regs_ack[port])
    `GZ_COVER(c_regs_waits, regs_req_q[port] && sweep_took[port])
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      p_sweep_one_port : assert ((sweep_took & (sweep_took - 1'b1)) == '0);
      p_no_chunk_table : assert (u_dut.sel_q != TBL_CHUNK);
      p_owns_in_read : assert (sweep_owns == '0 || sweep_req != '0);
      p_cancel_progress : assert (!moving_q || !busy || done);
      p_no_record_after : assert (!(stopping_q && rec_valid) || flight_q);
    end
  end

  `GZ_ASSERT(a_sweep_one_port, $onehot0(sweep_took))
  `GZ_ASSERT(a_no_chunk_table, u_dut.sel_q != TBL_CHUNK)
  `GZ_ASSERT(a_owns_in_read, sweep_owns != '0 |-> sweep_req != '0)
  `GZ_ASSERT(a_cancel_progress, busy && stopping && !stall |=> !busy || done)
  `GZ_ASSERT(a_no_record_after, stopping_q && rec_valid |-> flight_q)
  `GZ_COVER(c_cancel_stalled, busy && stopping && stall)
  `GZ_COVER(c_cancel_unowned, busy && cancel && sweep_req != '0 && sweep_owns == '0)

endmodule
