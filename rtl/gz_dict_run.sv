// Run classification and state counts of the dictionary, stages 4 to 8.
module gz_dict_run
  import gz_pkg::*;
#(
    localparam int unsigned StashW = $clog2(DictStash)
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    clear_i,
    input  logic                    s3_valid_i,      // stage 3 lookup result
    input  slot_kind_e              s3_kind_i,
    input  logic                    s3_first_i,
    input  logic                    s3_same_i,
    input  logic                    s3_idle_i,
    input  logic       [   IdW-1:0] s3_id_i,
    input  logic                    s3_new_i,        // inserted in the RAM or the stash
    input  logic                    s3_fail_i,
    input  logic                    stash_insert_i,
    input  logic       [StashW-1:0] stash_slot_i,
    output logic                    s4_valid_o,      // stage 4, for forwarding
    output slot_kind_e              s4_kind_o,
    output logic       [   IdW-1:0] s4_id_o,
    output logic                    s4_fail_o,
    output id_slot_t                slot_o,          // stage 5
    output dict_src_t               src_o,           // stage 8
    input  logic                    rd_start_i,
    input  logic       [   IdW-1:0] rd_index_i,
    input  logic       [   IdW-1:0] r1_index_i,      // cycle after rd_start_i
    output logic       [CountW-1:0] r1_count_o,
    output logic       [CountW-1:0] ovf_count_o,
    output logic                    idle_o
);

  `include "gz_assert.svh"

  localparam int unsigned RamIndexW = IdW - 1;

  typedef struct packed {
    logic                 valid;
    logic [RamIndexW-1:0] index;
    logic [CountW-1:0]    count;
  } count_write_t;

  function automatic logic writes_count(logic valid, logic [RamIndexW-1:0] index,
                                        logic [IdW-1:0] id);
    return valid && !id[IdW-1] && (index == id[RamIndexW-1:0]);
  endfunction

  // STAGE 4: RUN CLASSIFICATION
  logic s4_valid_q;
  slot_kind_e s4_kind_q;
  logic s4_first_q;
  logic s4_same_q;
  logic s4_idle_q;
  logic [IdW-1:0] s4_id_q;
  logic s4_new_q;
  logic s4_fail_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_valid_q <= 1'b0;
      s4_kind_q <= SLOT_SAMPLE;
      s4_first_q <= 1'b0;
      s4_same_q <= 1'b0;
      s4_idle_q <= 1'b0;
      s4_id_q <= '0;
      s4_new_q <= 1'b0;
      s4_fail_q <= 1'b0;
    end else begin
      s4_valid_q <= s3_valid_i;
      if (s3_valid_i) begin
        s4_kind_q <= s3_kind_i;
        s4_first_q <= s3_first_i;
        s4_same_q <= s3_same_i;
        s4_idle_q <= s3_idle_i;
        s4_id_q <= s3_id_i;
        s4_new_q <= s3_new_i;
        s4_fail_q <= s3_fail_i;
      end
    end
  end

  assign s4_valid_o = s4_valid_q;
  assign s4_kind_o = s4_kind_q;
  assign s4_id_o = s4_id_q;
  assign s4_fail_o = s4_fail_q;

  logic s4_sample;
  run_cls_e s4_cls;
  logic [IdW-1:0] s4_prev_id;
  logic have_prev_q;
  logic [IdW-1:0] last_id_q;
  logic run_single_q;

  assign s4_sample = s4_valid_q && (s4_kind_q == SLOT_SAMPLE);

  always_comb begin
    s4_prev_id = last_id_q;
    if (s4_first_q) begin
      s4_cls = RUN_FIRST;
      s4_prev_id = s4_id_q;
    end else if (s4_id_q != last_id_q) begin
      s4_cls = RUN_CHANGE;
    end else if (run_single_q) begin
      s4_cls = RUN_START;
    end else begin
      s4_cls = RUN_CONT;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      have_prev_q <= 1'b0;
      last_id_q <= '0;
      run_single_q <= 1'b0;
    end else if (s4_sample) begin
      have_prev_q <= 1'b1;
      last_id_q <= s4_id_q;
      run_single_q <= (s4_cls == RUN_FIRST) || (s4_cls == RUN_CHANGE);
    end else if (s4_valid_q && (s4_kind_q == SLOT_FLUSH)) begin
      have_prev_q <= 1'b0;
    end
  end

  logic s5_new_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_o   <= '0;
      s5_new_q <= 1'b0;
    end else begin
      slot_o.valid <= s4_valid_q;
      if (s4_valid_q) begin
        slot_o.kind <= s4_kind_q;
        slot_o.cls <= s4_sample ? s4_cls : RUN_FIRST;
        slot_o.idle_match <= s4_idle_q;
        slot_o.new_state <= s4_sample && s4_new_q;
        slot_o.dict_fail <= s4_fail_q;
        slot_o.prev_id <= s4_sample ? s4_prev_id : s4_id_q;
        slot_o.id <= s4_id_q;
        s5_new_q <= s4_new_q;
      end
    end
  end

  // COUNT RAMS
  // Count read for the run that may start at stage 5
  logic count_read;
  logic [CountW-1:0] count_rdata;
  logic [CountW-1:0] count_copy_rdata;
  count_write_t count_write_q;
  count_write_t count_write_prev_q;

  assign count_read = s4_sample && !s4_id_q[IdW-1];

  gz_rf_1r1w #(
      .Depth(DictEntries),
      .Width(CountW)
  ) u_count (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (count_read),
      .raddr_i(s4_id_q[RamIndexW-1:0]),
      .rdata_o(count_rdata),
      .we_i   (count_write_q.valid),
      .waddr_i(count_write_q.index),
      .wdata_i(count_write_q.count),
      .wmask_i({CountW{1'b1}})
  );

  gz_rf_1r1w #(
      .Depth(DictEntries),
      .Width(CountW)
  ) u_count_copy (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (rd_start_i && !rd_index_i[IdW-1]),
      .raddr_i(rd_index_i[RamIndexW-1:0]),
      .rdata_o(count_copy_rdata),
      .we_i   (count_write_q.valid),
      .waddr_i(count_write_q.index),
      .wdata_i(count_write_q.count),
      .wmask_i({CountW{1'b1}})
  );

  // STAGE 5: RUN REGISTER AND COUNTS
  logic run_active_q;
  logic [IdW-1:0] run_id_q;
  logic [CountW-1:0] run_count_q;
  logic [DictStash-1:0][CountW-1:0] stash_count_q;
  logic [CountW-1:0] ovf_count_q;

  logic s5_sample;
  logic s5_flush;
  logic s5_new_run;
  logic run_end;
  logic pre_zero;
  logic [CountW-1:0] s5_base;
  logic [CountW-1:0] s5_count;
  logic [CountW-1:0] s5_count_next;
  logic s5_sat;

  assign s5_sample = slot_o.valid && (slot_o.kind == SLOT_SAMPLE);
  assign s5_flush = slot_o.valid && (slot_o.kind == SLOT_FLUSH);
  assign s5_new_run = s5_sample && ((slot_o.cls == RUN_FIRST) || (slot_o.cls == RUN_CHANGE));
  assign run_end = run_active_q && (s5_new_run || s5_flush);
  assign pre_zero = slot_o.valid && (slot_o.kind inside {SLOT_PRE_FROM, SLOT_PRE_TO}) &&
                    s5_new_q && !slot_o.id[IdW-1];

  // Base select, resolved a cycle early from what the sources will hold at stage 5
  typedef enum logic [2:0] {
    BASE_RUN,
    BASE_ZERO,
    BASE_OVERFLOW,
    BASE_STASH,
    BASE_WRITE,
    BASE_WRITE_PREV,
    BASE_RAM
  } base_sel_e;

  logic next_run_active;
  logic [IdW-1:0] next_run_id;
  logic next_write_valid;
  logic [RamIndexW-1:0] next_write_index;
  base_sel_e base_sel;
  base_sel_e base_sel_q;

  assign next_run_active = s5_sample || (run_active_q && !s5_flush);
  assign next_run_id = s5_sample ? slot_o.id : run_id_q;
  assign next_write_valid = (run_end && !run_id_q[IdW-1]) || pre_zero;
  assign next_write_index = run_end ? run_id_q[RamIndexW-1:0] : slot_o.id[RamIndexW-1:0];

  always_comb begin
    if (next_run_active && (next_run_id == s4_id_q)) begin
      base_sel = BASE_RUN;
    end else if (s4_new_q) begin
      base_sel = BASE_ZERO;
    end else if (s4_id_q == OverflowId) begin
      base_sel = BASE_OVERFLOW;
    end else if (s4_id_q[IdW-1]) begin
      base_sel = BASE_STASH;
    end else if (writes_count(next_write_valid, next_write_index, s4_id_q)) begin
      base_sel = BASE_WRITE;
    end else if (writes_count(count_write_q.valid, count_write_q.index, s4_id_q)) begin
      base_sel = BASE_WRITE_PREV;
    end else begin
      base_sel = BASE_RAM;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_sel_q <= BASE_ZERO;
    end else if (s4_valid_q) begin
      base_sel_q <= base_sel;
    end
  end

  // Count before this sample; write-backs of the last two cycles missed the RAM read
  always_comb begin
    case (base_sel_q)
      BASE_RUN: s5_base = run_count_q;
      BASE_OVERFLOW: s5_base = ovf_count_q;
      BASE_STASH: s5_base = stash_count_q[slot_o.id[StashW-1:0]];
      BASE_WRITE: s5_base = count_write_q.count;
      BASE_WRITE_PREV: s5_base = count_write_prev_q.count;
      BASE_RAM: s5_base = count_rdata;
      default: s5_base = '0;
    endcase
  end

  assign s5_count = s5_new_run ? s5_base : run_count_q;
  assign s5_count_next = (s5_count == CountMax) ? CountMax : s5_count + 1'b1;
  assign s5_sat = s5_sample && (s5_count == CountMax - 1'b1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_active_q <= 1'b0;
      run_id_q <= '0;
      run_count_q <= '0;
    end else if (s5_sample) begin
      run_active_q <= 1'b1;
      run_id_q <= slot_o.id;
      run_count_q <= s5_count_next;
    end else if (s5_flush) begin
      run_active_q <= 1'b0;
    end
  end

  // Write-back to the count RAMs, the stash counts or the overflow count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_write_q <= '0;
      count_write_prev_q <= '0;
      ovf_count_q <= '0;
    end else begin
      count_write_q.valid <= (run_end && !run_id_q[IdW-1]) || pre_zero;
      if (run_end) begin
        count_write_q.index <= run_id_q[RamIndexW-1:0];
        count_write_q.count <= run_count_q;
      end else if (pre_zero) begin
        count_write_q.index <= slot_o.id[RamIndexW-1:0];
        count_write_q.count <= '0;
      end
      count_write_prev_q <= count_write_q;
      if (clear_i) begin
        ovf_count_q <= '0;
      end else if (run_end && (run_id_q == OverflowId)) begin
        ovf_count_q <= run_count_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < DictStash; k++) begin
      if (stash_insert_i && (stash_slot_i == StashW'(k))) begin
        stash_count_q[k] <= '0;
      end else if (run_end && (run_id_q == (StashIdBase | IdW'(k)))) begin
        stash_count_q[k] <= run_count_q;
      end
    end
  end

  assign ovf_count_o = (run_active_q && (run_id_q == OverflowId)) ? run_count_q : ovf_count_q;

  // STAGES 6 TO 8: SOURCE BUNDLE
  logic s6_valid_q;
  logic s6_src_valid_q;
  logic s6_new_q;
  logic s6_sat_q;
  dict_src_t s7_src_q;
  dict_src_t src_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s6_valid_q <= 1'b0;
      s6_src_valid_q <= 1'b0;
      s6_new_q <= 1'b0;
      s6_sat_q <= 1'b0;
    end else begin
      s6_valid_q <= slot_o.valid;
      s6_src_valid_q <= s5_sample;
      s6_new_q <= s5_sample && slot_o.new_state;
      s6_sat_q <= s5_sat;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s7_src_q <= '0;
      src_q <= '0;
    end else begin
      s7_src_q.valid <= s6_src_valid_q;
      s7_src_q.new_state <= s6_new_q;
      s7_src_q.state_sat <= s6_sat_q;
      src_q <= s7_src_q;
    end
  end

  assign src_o = src_q;

  assign idle_o = !(s4_valid_q || slot_o.valid || s6_valid_q || s7_src_q.valid || src_q.valid ||
                    run_active_q || count_write_q.valid);

  // READ PORT
  logic r1_count_forward_q;
  logic [CountW-1:0] r1_count_q;
  logic r1_is_stash;
  logic r1_is_ovf;

  // Writes issued in this cycle are not seen by the copy read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r1_count_forward_q <= 1'b0;
      r1_count_q <= '0;
    end else if (rd_start_i) begin
      r1_count_forward_q <= writes_count(count_write_q.valid, count_write_q.index, rd_index_i);
      r1_count_q <= count_write_q.count;
    end
  end

  assign r1_is_stash = r1_index_i[IdW-1] && (r1_index_i != OverflowId);
  assign r1_is_ovf   = (r1_index_i == OverflowId);

  always_comb begin
    if (run_active_q && (run_id_q == r1_index_i)) begin
      r1_count_o = run_count_q;
    end else if (r1_is_ovf) begin
      r1_count_o = ovf_count_q;
    end else if (slot_o.valid && (slot_o.kind != SLOT_FLUSH) && s5_new_q &&
                 (slot_o.id == r1_index_i)) begin
      r1_count_o = '0;
    end else if (r1_is_stash) begin
      r1_count_o = stash_count_q[r1_index_i[StashW-1:0]];
    end else if (writes_count(count_write_q.valid, count_write_q.index, r1_index_i)) begin
      r1_count_o = count_write_q.count;
    end else if (r1_count_forward_q) begin
      r1_count_o = r1_count_q;
    end else begin
      r1_count_o = count_copy_rdata;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic s5_lookup;
  logic s5_change;
  logic s5_in_run;
  logic [CountW-1:0] base_ref;

  assign s5_lookup = slot_o.valid && (slot_o.kind != SLOT_FLUSH);
  assign s5_change = s5_sample && (slot_o.cls == RUN_CHANGE);
  assign s5_in_run = s5_sample && (slot_o.cls inside {RUN_START, RUN_CONT});

  always_comb begin
    if (run_active_q && (run_id_q == slot_o.id)) begin
      base_ref = run_count_q;
    end else if (s5_new_q) begin
      base_ref = '0;
    end else if (slot_o.id == OverflowId) begin
      base_ref = ovf_count_q;
    end else if (slot_o.id[IdW-1]) begin
      base_ref = stash_count_q[slot_o.id[StashW-1:0]];
    end else if (writes_count(count_write_q.valid, count_write_q.index, slot_o.id)) begin
      base_ref = count_write_q.count;
    end else if (writes_count(count_write_prev_q.valid, count_write_prev_q.index, slot_o.id)) begin
      base_ref = count_write_prev_q.count;
    end else begin
      base_ref = count_rdata;
    end
  end
`endif

  `GZ_ASSERT(a_same_prev_same_id, s4_sample && s4_same_q |-> !s4_first_q && (s4_id_q == last_id_q))
  `GZ_ASSERT(a_sample_has_prev, s4_sample && !s4_first_q |-> have_prev_q)
  `GZ_ASSERT(a_change_ids_differ, s5_change |-> slot_o.id != slot_o.prev_id)
  `GZ_ASSERT(a_fail_is_overflow, s5_lookup |-> slot_o.dict_fail == (slot_o.id == OverflowId))
  `GZ_ASSERT(
      a_id_range,
      s5_lookup |-> (slot_o.id < (StashIdBase + IdW'(DictStash))) || (slot_o.id == OverflowId))
  `GZ_ASSERT(a_new_not_overflow, slot_o.valid && slot_o.new_state |-> !slot_o.dict_fail)
  `GZ_ASSERT(a_base_select, s5_new_run |-> s5_base == base_ref)
  `GZ_ASSERT(a_run_coherent, s5_in_run |-> run_active_q && (run_id_q == slot_o.id))
  `GZ_ASSERT(a_first_no_run, s5_sample && (slot_o.cls == RUN_FIRST) |-> !run_active_q)
  `GZ_ASSERT_MUTEX(a_write_back_preload, run_end && !run_id_q[IdW-1], pre_zero)
  `GZ_ASSERT_KNOWN_IF(a_slot_known, slot_o, slot_o.valid)
  `GZ_ASSERT_KNOWN_IF(a_count_known, s5_count_next, s5_sample)
  `GZ_COVER(c_state_sat, s5_sat)

endmodule
