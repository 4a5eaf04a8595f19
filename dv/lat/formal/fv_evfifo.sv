// Harness for gz_lat_evfifo: two marked records are followed from write to read.
module fv_evfifo
  import gz_lat_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input logic [63:0] free_i
);

  `include "gz_assert.svh"

  localparam int unsigned CountW = $clog2(NumRec + 1);
  localparam int unsigned RankW = $clog2(NumRec);
  localparam int unsigned PosW = $clog2(EvtDepth);
  localparam int unsigned Banks = NumRec;
  localparam int unsigned BankDepth = EvtDepth / Banks;
  localparam int unsigned Marks = 2;
  localparam logic [EvtLevelW-1:0] LevelFull = EvtLevelW'(EvtDepth);
  localparam int unsigned StoredGroup = 8;  // bank positions per FV_STORED run

  // Bit m of a record's low bits is set only in the record that carries mark m.
  typedef logic [Marks-1:0] mark_t;

  logic [   NumRec-1:0]           wr_valid;
  logic [   NumRec-1:0][RecW-1:0] wr_data;
  logic [   CountW-1:0]           wr_drops;
  logic                           stream_en_q;
  logic                           rec_valid;
  logic                           rec_ready;
  logic [     RecW-1:0]           rec_data;
  logic                           stream_busy;
  logic                           evt_pop;
  logic [EvtLevelW-1:0]           evt_level;
  logic [     RecW-1:0]           evt_data;
  logic                           evt_valid;

  // STIMULUS
  // Quiet spells without writes let the FIFO drain in simulation too.
  logic                           quiet_q;
  logic                           pop_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_en_q <= 1'b0;
      quiet_q     <= 1'b0;
    end else begin
      stream_en_q <= stream_en_q ^ (&free_i[8:5]);
      quiet_q     <= quiet_q ^ (&free_i[14:9]);
    end
  end

  assign wr_valid  = quiet_q ? '0 : free_i[3:0];
  assign rec_ready = free_i[4];

  // EVT_POP takes an APB write of at least two cycles, and the register file
  // allows it only with the stream off, nothing presented and a record held.
  assign evt_pop   = free_i[15] && !pop_q && !stream_en_q && !stream_busy && evt_level != '0;

  // MARKS
  logic [ Marks-1:0]            pick;
  logic [ Marks-1:0][RankW-1:0] pick_rec;
  logic [NumRec-1:0][Marks-1:0] marked;  // marks carried by each record of this edge
  logic [ Marks-1:0]            in_q;  // the marked record is held
  logic [ Marks-1:0][ PosW-1:0] pos_q;

  assign pick     = free_i[17:16];
  assign pick_rec = free_i[21:18];

  always_comb begin
    marked = '0;
    for (int m = 0; m < Marks; m++) begin
      if (pick[m] && !in_q[m] && wr_valid[pick_rec[m]] && marked[pick_rec[m]] == '0) begin
        marked[pick_rec[m]][m] = 1'b1;
      end
    end
    for (int j = 0; j < NumRec; j++) begin
      wr_data[j] = RecW'(marked[j]);
    end
  end

  gz_lat_evfifo u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .wr_valid_i   (wr_valid),
      .wr_data_i    (wr_data),
      .wr_drops_o   (wr_drops),
      .stream_en_i  (stream_en_q),
      .rec_valid_o  (rec_valid),
      .rec_ready_i  (rec_ready),
      .rec_data_o   (rec_data),
      .stream_busy_o(stream_busy),
      .evt_pop_i    (evt_pop),
      .evt_level_o  (evt_level),
      .evt_data_o   (evt_data),
      .evt_valid_o  (evt_valid)
  );

  // REFERENCE FIFO
  // Positions only: the level, the oldest position and where each mark went.
  logic [EvtLevelW-1:0]             level_q;
  logic [     PosW-1:0]             head_q;
  logic [     PosW-1:0]             wptr;
  logic [   NumRec-1:0][CountW-1:0] rank;
  logic [   CountW-1:0]             total;
  logic [EvtLevelW-1:0]             room;
  logic [   NumRec-1:0]             keep;
  logic [   CountW-1:0]             kept;
  logic                             beat;
  logic                             consume;

  always_comb begin
    total = '0;
    kept  = '0;
    for (int j = 0; j < NumRec; j++) begin
      rank[j] = total;
      keep[j] = wr_valid[j] && EvtLevelW'(total) < room;
      total += CountW'(wr_valid[j]);
      kept += CountW'(keep[j]);
    end
  end

  assign wptr = head_q + PosW'(level_q);

  // The marks are placed by the unit's own pointers, which the invariants
  // tie to the model, so that the data checks share the unit's arithmetic.
  logic [     PosW-1:0] dut_head;
  logic [     PosW-1:0] dut_wptr;
  logic [EvtLevelW-1:0] dut_level;

  assign dut_head  = u_dut.head_q;
  assign dut_wptr  = u_dut.wptr_q;
  assign dut_level = u_dut.level_q;
  assign room    = LevelFull - level_q;
  assign beat    = rec_valid && rec_ready;
  assign consume = beat || evt_pop;

  // The state is passed in, so that every caller is sensitive to it.
  function automatic mark_t mark_of(input logic [PosW-1:0] pos, input logic [Marks-1:0] held,
                                    input logic [Marks-1:0][PosW-1:0] where);
    mark_t mark;
    for (int m = 0; m < Marks; m++) begin
      mark[m] = held[m] && where[m] == pos;
    end
    return mark;
  endfunction

  function automatic logic held_at(input logic [PosW-1:0] pos, input logic [PosW-1:0] head,
                                   input logic [EvtLevelW-1:0] level);
    return EvtLevelW'(PosW'(pos - head)) < level;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_q <= '0;
      head_q  <= '0;
      in_q    <= '0;
      pos_q   <= '0;
    end else begin
      level_q <= level_q + EvtLevelW'(kept) - EvtLevelW'(consume);
      head_q  <= head_q + PosW'(consume);
      for (int m = 0; m < Marks; m++) begin
        if (consume && in_q[m] && pos_q[m] == dut_head) begin
          in_q[m] <= 1'b0;
        end
        for (int j = 0; j < NumRec; j++) begin
          if (marked[j][m] && keep[j]) begin
            in_q[m]  <= 1'b1;
            pos_q[m] <= dut_wptr + PosW'(rank[j]);
          end
        end
      end
    end
  end

  // POP RESULT
  mark_t pop_expect_q;
  logic  evt_due_q;
  mark_t evt_expect_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pop_q        <= 1'b0;
      pop_expect_q <= '0;
      evt_due_q    <= 1'b0;
      evt_expect_q <= '0;
    end else begin
      pop_q        <= evt_pop;
      pop_expect_q <= mark_of(dut_head, in_q, pos_q);
      evt_due_q    <= pop_q;
      evt_expect_q <= pop_expect_q;
    end
  end

  // STREAM HOLD
  logic  rec_wait_q;
  mark_t rec_mark_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_wait_q <= 1'b0;
      rec_mark_q <= '0;
    end else begin
      rec_wait_q <= rec_valid && !rec_ready;
      rec_mark_q <= mark_t'(rec_data);
    end
  end

  mark_t rec_mark;
  mark_t evt_mark;
  mark_t read_mark;
  mark_t out_mark;
  mark_t skid_mark;

  assign rec_mark  = mark_t'(rec_data);
  assign evt_mark  = mark_t'(evt_data);
  assign read_mark = mark_t'(u_dut.read_data);
  assign out_mark  = mark_t'(u_dut.out_data_q);
  assign skid_mark = mark_t'(u_dut.skid_data_q);

  // PROPERTIES
  // Loss, duplication and reorder each put a wrong mark on a record that
  // leaves, and a drop outside the rule breaks the level or the drop count.
  typedef struct packed {
    logic level;
    logic drops;
    logic rec_head;
    logic rec_hold;
    logic pop_clears;
    logic pop_head;
  } props_t;

  props_t props;

  assign props.level = evt_level == level_q && level_q <= LevelFull;
  assign props.drops = wr_drops == total - kept;
  assign props.rec_head = !rec_valid || (level_q != '0 && rec_mark == mark_of(
      dut_head, in_q, pos_q
  ));
  assign props.rec_hold = !rec_wait_q || (rec_valid && rec_mark == rec_mark_q);
  assign props.pop_clears = !pop_q || !evt_valid;
  assign props.pop_head = !evt_due_q || (evt_valid && evt_mark == evt_expect_q);

  // INVARIANTS
  // The unit's pointers and stream registers agree with the model, and every
  // held position of the banks, the stream registers and the read port holds
  // the marks of its position.
  typedef struct packed {
    logic pointers;
    logic outside;
    logic skid_behind;
    logic fetch_not_pop;
    logic pop_pipe;
  } control_t;

  typedef struct packed {
    logic marks_held;
    logic marks_apart;
    logic out_mark;
    logic skid_mark;
    logic fetch_mark;
    logic pop_read;
  } data_t;

  control_t                control;
  data_t                   data;
  logic     [    PosW-1:0] fetch_pos;
  logic     [EvtDepth-1:0] stored_ok;

  assign fetch_pos = dut_head + PosW'(u_dut.out_valid_q) + PosW'(u_dut.skid_valid_q);

  assign control.pointers = dut_head == head_q && dut_wptr == wptr && dut_level == level_q;
  assign control.outside = u_dut.outside <= 2'd2 && EvtLevelW'(u_dut.outside) <= level_q;
  assign control.skid_behind = !u_dut.skid_valid_q || u_dut.out_valid_q;
  assign control.fetch_not_pop = !(u_dut.fetch_q && pop_q);
  assign control.pop_pipe = u_dut.pop_q == pop_q && u_dut.evt_valid_q == evt_valid;

  assign data.marks_held = (!in_q[0] || held_at(
      pos_q[0], dut_head, dut_level
  )) && (!in_q[1] || held_at(
      pos_q[1], dut_head, dut_level
  ));
  assign data.marks_apart = !(in_q[0] && in_q[1]) || pos_q[0] != pos_q[1];
  assign data.out_mark = !u_dut.out_valid_q || out_mark == mark_of(dut_head, in_q, pos_q);
  assign data.skid_mark = !u_dut.skid_valid_q || skid_mark == mark_of(dut_head + 1'b1, in_q, pos_q);
  assign data.fetch_mark = !u_dut.fetch_q || read_mark == mark_of(fetch_pos, in_q, pos_q);
  assign data.pop_read = !pop_q || read_mark == pop_expect_q;

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    for (genvar row = 0; row < BankDepth; row++) begin : g_row
      localparam logic [PosW-1:0] Pos = PosW'(row * Banks + b);
      mark_t stored;

      assign stored = mark_t'(u_dut.g_bank[b].u_bank.g_macros.g_row[0].g_col[0].g_rf64.u_macro.mem[row]);
      assign stored_ok[Pos] = !held_at(
          Pos, dut_head, dut_level
      ) || stored == mark_of(
          Pos, in_q, pos_q
      );
    end
  end

  logic mark_dropped;

  always_comb begin
    mark_dropped = 1'b0;
    for (int j = 0; j < NumRec; j++) begin
      mark_dropped |= marked[j] != '0 && !keep[j];
    end
  end

  // PROOF FORM
  // Each task proves one claim that joins its properties and invariants. The
  // claim is checked on the current state, not sampled at the edge, so that
  // it can itself be the inductive invariant.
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
      p_control :
      assert (props.level && props.drops && props.rec_hold && props.pop_clears && &control);
`elsif FV_STORED
      // One group of bank positions. Each position's claim is inductive on
      // its own, given the control invariants and the marks.
      p_stored :
      assert (props.level && props.drops && &control && data.marks_held && data.marks_apart
              && &stored_ok[`FV_STORED*StoredGroup+:StoredGroup]);
`else
      // The bank contents are assumed here and proven by the FV_STORED runs.
      a_stored : assume (&stored_ok);
      p_marks : assert (&{props, control, data});
`endif
    end
  end
`endif

  // SIMULATION FORM
  `GZ_ASSERT(a_level, evt_level == level_q && level_q <= LevelFull)
  `GZ_ASSERT(a_drops, wr_drops == total - kept)
  `GZ_ASSERT(a_rec_head, rec_valid |-> level_q != '0 && rec_mark == mark_of(dut_head, in_q, pos_q))
  `GZ_ASSERT(a_rec_hold, rec_valid && !rec_ready |=> rec_valid && $stable(rec_data))
  `GZ_ASSERT(a_pop_clears, evt_pop |=> !evt_valid)
  `GZ_ASSERT(a_pop_head, $past(evt_pop, 2) |-> evt_valid && evt_mark == evt_expect_q)
  `GZ_ASSERT(a_invariants, &{control, data, stored_ok})
  `GZ_COVER(c_four_kept, kept == CountW'(NumRec))
  `GZ_COVER(c_partial_drop, kept != '0 && kept != total)
  `GZ_COVER(c_full_pop, level_q == LevelFull && consume && total != '0)
  `GZ_COVER(c_marks_both, &in_q)
  `GZ_COVER(c_mark_dropped, mark_dropped)
  `GZ_COVER(c_mark_popped, evt_due_q && evt_expect_q != '0)
  `GZ_COVER(c_mark_streamed, beat && rec_mark != '0)
  `GZ_COVER(c_empty, level_q == '0 && stream_en_q)

endmodule
