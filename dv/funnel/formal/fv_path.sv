// Harness for the whole record path: a tracked record from its input port to its entry in the trace buffer.
module fv_path
  import gz_funnel_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input logic [63:0] free_i
);

  `include "gz_assert.svh"

  localparam int unsigned Inputs = 3;
  localparam int unsigned HeldW = 3;  // records of one input between take and write, up to 3
  // Eight entries in the proofs, so each bank is the RAM wrapper's flop form;
  // the simulator takes 1,024 on the macros.
`ifdef FORMAL
  localparam int unsigned Entries = 8;
`else
  localparam int unsigned Entries = 1024;
`endif
  localparam int unsigned AddrW = $clog2(Entries);

  cfg_t                        cfg_q;
  logic [Inputs-1:0]           src_valid;
  logic [Inputs-1:0]           src_ready;
  logic [Inputs-1:0][RecW-1:0] src_data;
  logic [Inputs-1:0]           input_en;
  logic [Inputs-1:0]           take_en;
  logic [Inputs-1:0]           in_req;
  logic [Inputs-1:0][RecW-1:0] in_head;
  logic [Inputs-1:0]           in_head_old;
  logic [Inputs-1:0]           in_grant;
  logic [  CountW-1:0]         taken;
  logic                        queue_valid;
  trig_evt_t                   queue_head;
  logic                        queue_pop;
  trig_evt_t                   cap_evt;
  logic                        arm;
  logic                        disarm;
  logic                        capture;
  logic                        fetch;
  logic                        rdptr_we;
  logic [       AddrW-1:0]     rdptr_wdata;
  logic                        open;
  logic                        start_pend;
  start_rec_t                  start_rec;
  logic                        stop_pend;
  stop_rec_t                   stop_rec;
  logic                        start_grant;
  logic                        cap_grant;
  logic                        stop_grant;
  logic                        ord_grant;
  logic [       AddrW-1:0]     wr_addr;
  logic                        wr_valid;
  entry_t                      wr_entry;
  logic [       AddrW-1:0]     rdptr;
  logic                        fetch_ok;
  run_state_e                  state;
  cap_status_t                 status;
  logic [         TsW-1:0]     now;
  logic                        irq_stopped;
  logic                        irq_level;
  logic                        rd_load;
  logic                        rd_done;
  entry_t                      hold;

  // REGISTER FILE MODEL
  // As in the buffer harness: one command a cycle, each only where the
  // register file accepts it, and the setup applied at ARM.
  logic             capturing;
  logic             long_q;
  logic             fetch_busy_q;
  logic             cap_pend_q;  // the matrix's capture register
  logic [      2:0] command;
  logic [PtrW-1:0]  post_count;

  assign capturing  = state == StArmed || state == StPost;
  assign command    = free_i[2:0];
  assign arm        = command == 3'd1 && !capturing && !status.busy && !fetch_busy_q;
  assign disarm     = command == 3'd2 && capturing && &free_i[18:14] && (!long_q || &free_i[34:27])
                      && !fetch_busy_q;
  assign fetch      = command == 3'd3 && fetch_ok && !fetch_busy_q;
  assign rdptr_we   = command == 3'd4 && !cfg_q.fifo && !fetch_busy_q;
  assign capture    = state == StArmed && !cap_pend_q && &free_i[13:10] && !long_q;
  assign post_count = (free_i[23:21] > 3'(Entries - 2)) ? PtrW'(Entries - 2) : PtrW'(free_i[23:21]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q        <= '0;
      long_q       <= 1'b0;
      fetch_busy_q <= 1'b0;
      cap_pend_q   <= 1'b0;
    end else begin
      if (arm) begin
        long_q           <= &free_i[26:25];
        cfg_q.fifo       <= free_i[19];
        cfg_q.stop_full  <= free_i[20];
        cfg_q.post_count <= post_count;
      end
      if (fetch) begin
        fetch_busy_q <= 1'b1;
      end else if (rd_done) begin
        fetch_busy_q <= 1'b0;
      end
      if (capture) begin
        cap_pend_q <= 1'b1;
      end else if (cap_grant) begin
        cap_pend_q <= 1'b0;
      end
    end
  end

  // STIMULUS
  assign src_valid   = free_i[5:3];
  assign input_en    = free_i[8:6];
  assign take_en     = capturing ? input_en : '0;
  assign queue_valid = free_i[9];
  assign rdptr_wdata = AddrW'(free_i[63:40]);
  assign queue_head  = trig_evt_t'(free_i[63:20]);
  assign cap_evt     = trig_evt_t'(~free_i[63:20]);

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
      .start_pend_i (start_pend),
      .start_rec_i  (start_rec),
      .cap_pend_i   (cap_pend_q),
      .cap_evt_i    (cap_evt),
      .stop_pend_i  (stop_pend),
      .stop_rec_i   (stop_rec),
      .start_grant_o(start_grant),
      .cap_grant_o  (cap_grant),
      .stop_grant_o (stop_grant),
      .ord_grant_o  (ord_grant),
      .wr_valid_o   (wr_valid),
      .wr_entry_o   (wr_entry)
  );

  gz_funnel_cap #(
      .Inputs (Inputs),
      .Entries(Entries)
  ) u_cap (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_i        (cfg_q),
      .input_en_i   (input_en),
      .watermark_i  (LevelW'(free_i[38:24])),
      .arm_i        (arm),
      .disarm_i     (disarm),
      .capture_i    (capture),
      .start_grant_i(start_grant),
      .cap_grant_i  (cap_grant),
      .stop_grant_i (stop_grant),
      .ord_grant_i  (ord_grant),
      .open_o       (open),
      .start_pend_o (start_pend),
      .start_rec_o  (start_rec),
      .stop_pend_o  (stop_pend),
      .stop_rec_o   (stop_rec),
      .wr_addr_o    (wr_addr),
      .fetch_i      (fetch),
      .rd_load_i    (rd_load),
      .rdptr_we_i   (rdptr_we),
      .rdptr_i      (rdptr_wdata),
      .rdptr_o      (rdptr),
      .fetch_ok_o   (fetch_ok),
      .state_o      (state),
      .status_o     (status),
      .now_o        (now),
      .irq_stopped_o(irq_stopped),
      .irq_level_o  (irq_level)
  );

  gz_funnel_buf #(
      .Entries(Entries)
  ) u_buf (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .wr_valid_i(wr_valid),
      .wr_addr_i (wr_addr),
      .wr_entry_i(wr_entry),
      .rd_req_i  (fetch),
      .rd_addr_i (rdptr),
      .rd_load_o (rd_load),
      .rd_done_o (rd_done),
      .hold_o    (hold)
  );

  // WRITE ORDER
  // Entries written since ARM, modulo Entries.
  logic [AddrW-1:0] index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_q <= '0;
    end else if (arm) begin
      index_q <= '0;
    end else if (wr_valid) begin
      index_q <= index_q + 1'b1;
    end
  end

  // TRACKED RECORD
  // Picked at its take and followed to its entry.
  logic [Inputs-1:0]            write;
  logic [Inputs-1:0][HeldW-1:0] held;
  logic                         pick;
  logic [           1:0]        pick_in;
  logic                         start;
  logic                         track;
  logic                         track_old;
  logic                         track_last;
  logic [Inputs-1:0]            head_valid;
  logic [Inputs-1:0]            tail_valid;
  logic [Inputs-1:0]            head_old;
  logic [Inputs-1:0]            tail_old;
  logic [Inputs-1:0][RecW-1:0]  head_data;
  logic [Inputs-1:0][RecW-1:0]  tail_data;

  assign pick    = free_i[24];
  assign pick_in = free_i[36:35];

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
      .track_o     (track),
      .track_old_o (track_old),
      .track_last_o(track_last),
      .props_o     (props),
      .inv_o       (inv)
  );

  // Held back by a full buffer in FIFO mode at some cycle since its take.
  logic track_closed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_closed_q <= 1'b0;
    end else if (start) begin
      track_closed_q <= 1'b0;
    end else if (track && capturing && !open) begin
      track_closed_q <= 1'b1;
    end
  end


  // STORED RECORD
  // The tracked record's entry after its write, until that index is written
  // again.
  logic             stored_q;
  logic [AddrW-1:0] stored_index_q;
  entry_t           stored_entry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stored_q       <= 1'b0;
      stored_index_q <= '0;
    end else if (track_last) begin
      stored_q       <= 1'b1;
      stored_index_q <= wr_addr;
    end else if (wr_valid && wr_addr == stored_index_q) begin
      stored_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (track_last) begin
      stored_entry_q <= wr_entry;
    end
  end

  // PROPERTIES
  // Loss, duplication and reorder each put another record at the tracked
  // record's place, and a second write of one record breaks write_held. The
  // write pointer is the write order.
  logic [Inputs+3:0] grants;
  logic              one_grant;
  logic              track_index;
  logic              order;

  assign grants      = {in_grant, queue_pop, start_grant, cap_grant, stop_grant};
  assign one_grant   = (grants & (grants - 1'b1)) == '0;
  assign track_index = !track_last || wr_addr == index_q;
  assign order       = index_q == u_cap.wrptr_q && wr_valid == u_cap.wr_pend_q;

  // PROOF FORM
`ifdef FORMAL
  fv_start u_start (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  // The stored entry is in its RAM word, read from the flop form's array.
  entry_t ram_word[Entries];
  logic   stored_ok;

  for (genvar b = 0; b < 2; b++) begin : g_bank
    for (genvar row = 0; row < Entries / 2; row++) begin : g_row
      assign ram_word[row * 2 + b] = u_buf.g_bank[b].u_ram.g_flops.mem_q[row];
    end
  end

  assign stored_ok = !stored_q || ram_word[stored_index_q] == stored_entry_q
                     && stored_entry_q.tag.kind == KindMonitor;

  always_comb begin
    if (rst_ni) begin
`ifdef FV_REACH
      r_track_stored : cover (stored_q && track_last && cfg_q.fifo);
      r_track_old : cover (track_last && track_old);
      r_track_behind_two : cover (start && held[pick_in] == HeldW'(2) && write[pick_in]);
      r_track_wrapped : cover (track_last && status.wrapped);
      r_track_after_full : cover (track_last && track_closed_q);
`else
      p_path : assert (one_grant && &props && track_index && &inv && order && stored_ok);
`endif
    end
  end
`endif

  // SIMULATION FORM
  `GZ_ASSERT(a_one_grant, one_grant)
  `GZ_ASSERT(a_write_held, props.write_held)
  `GZ_ASSERT(a_req_held, props.req_held)
  `GZ_ASSERT(a_held_max, props.held_max)
  `GZ_ASSERT(a_track_ahead, props.track_ahead)
  `GZ_ASSERT(a_track_index, track_index)
  `GZ_ASSERT(a_track_entry, props.track_entry)
  `GZ_ASSERT(a_invariants, &inv && order)
  `GZ_COVER(c_track_written, track_last)
  `GZ_COVER(c_track_old, track_last && track_old)
  `GZ_COVER(c_track_after_full, track_last && track_closed_q)

endmodule