// Transition recorder: d-left (from, to) table with saturating counts.
// The assertions' disable iff samples the reset, which is simulation only.
// verilator lint_off SYNCASYNCNET
module gz_trans
  import gz_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  id_slot_t                     slot_i,        // stage 5
    input  logic                         clear_i,
    input  preload_t                     preload_i,     // held while a preload runs
    output logic                         pre_done_o,
    output pre_status_e                  pre_status_o,
    output trans_src_t                   src_o,         // stage 11
    input  logic                         rd_req_i,      // held until rd_ack_o
    input  logic         [TransIdxW-1:0] rd_index_i,
    output logic                         rd_ack_o,
    output trans_entry_t                 rd_data_o,
    output logic                         idle_o,
    output trans_stat_t                  stat_o
);

  `include "gz_assert.svh"

  localparam int unsigned SlotW = $clog2(TransStash);
  localparam int unsigned FirstStage = StgIdSlot + 1;
  localparam int unsigned LastStage = StgTransSrc - 1;

  typedef struct packed {
    logic           valid;
    logic sample;
    logic           first;
    logic           change;
    logic           start;
    logic           cont;
    logic           flush;
    logic           pre;
    logic           pre_fail;  // a preload vector was not placed
    logic [IdW-1:0] from_id;
    logic [IdW-1:0] to_id;
  } info_t;

  // One count write: in flight, pending or just landed
  typedef struct packed {
    logic                 valid;
    logic [TransIdxW-1:0] index;
    logic [CountW-1:0]    value;
  } cnt_wr_t;

  typedef struct packed {
    logic                 valid;
    logic                 hit;
    logic                 inserted;
    logic                 fail;
    logic [TransIdxW-1:0] index;
    logic                 forbidden;
  } res_t;

  function automatic logic [CountW-1:0] sat_inc(input logic [CountW-1:0] value);
    return (value == CountMax) ? value : value + CountW'(1);
  endfunction

  // The idle match and new-state flags serve other units.
  // verilator lint_off UNUSEDSIGNAL
  logic unused_slot;
  assign unused_slot = slot_i.idle_match ^ slot_i.new_state;
  // verilator lint_on UNUSEDSIGNAL

  // STAGE 5: CLASSIFY
  info_t info5;
  logic [IdW-1:0] pre_from_id_q;
  logic pre_from_fail_q;
  logic lookup5;
  logic [TransKeyW-1:0] key5;

  always_comb begin
    info5 = '0;
    info5.valid = slot_i.valid;
    if (slot_i.valid) begin
      info5.sample = (slot_i.kind == SLOT_SAMPLE);
      info5.first = info5.sample && (slot_i.cls == RUN_FIRST);
      info5.change = info5.sample && (slot_i.cls == RUN_CHANGE);
      info5.start = info5.sample && (slot_i.cls == RUN_START);
      info5.cont = info5.sample && (slot_i.cls == RUN_CONT);
      info5.flush = (slot_i.kind == SLOT_FLUSH);
      info5.pre = (slot_i.kind == SLOT_PRE_TO);
      info5.pre_fail = info5.pre && (slot_i.dict_fail || pre_from_fail_q);
      info5.to_id = slot_i.id;
      if (info5.change) begin
        info5.from_id = slot_i.prev_id;
      end else if (info5.pre) begin
        info5.from_id = pre_from_id_q;
      end else begin
        info5.from_id = slot_i.id;
      end
    end
    lookup5 = info5.change || info5.start || (info5.pre && !info5.pre_fail);
    key5 = {info5.from_id, info5.to_id};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pre_from_id_q   <= '0;
      pre_from_fail_q <= 1'b0;
    end else if (slot_i.valid && (slot_i.kind == SLOT_PRE_FROM)) begin
      pre_from_id_q   <= slot_i.id;
      pre_from_fail_q <= slot_i.dict_fail;
    end
  end

  // SLOT PIPELINE
  info_t [LastStage:FirstStage] info_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      info_q <= '0;
    end else begin
      info_q[FirstStage] <= info5;
      for (int s = FirstStage + 1; s <= LastStage; s++) begin
        info_q[s] <= info_q[s-1];
      end
    end
  end

  // KEY STORE
  res_t res8;
  logic rd_issue;
  logic rd_key_valid;
  logic [TransKeyW-1:0] rd_key;
  logic [1:0] rd_flags;

  gz_trans_keys u_keys (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear_i),
      .lookup_i       (lookup5),
      .key_i          (key5),
      .overwrite_i    (info5.pre),
      .flags_i        (info5.pre ? {preload_i.forbidden, preload_i.required} : 2'b00),
      .res_valid_o    (res8.valid),
      .res_hit_o      (res8.hit),
      .res_new_o      (res8.inserted),
      .res_fail_o     (res8.fail),
      .res_index_o    (res8.index),
      .res_forbidden_o(res8.forbidden),
      .rd_en_i        (rd_issue),
      .rd_index_i     (rd_index_i),
      .rd_valid_o     (rd_key_valid),
      .rd_key_o       (rd_key),
      .rd_flags_o     (rd_flags)
  );

  // STAGE 8: COUNT READ
  localparam int unsigned S8 = StgTransSrc - 3;
  localparam int unsigned S9 = StgTransSrc - 2;
  localparam int unsigned S10 = StgTransSrc - 1;

  logic cnt_re8;
  logic [CountW-1:0] cnt_rdata;
  logic [CountW-1:0] copy_rdata;
  logic [TransStash-1:0][CountW-1:0] stash_cnt_q;
  cnt_wr_t w1_q;
  cnt_wr_t wb_q;
  cnt_wr_t port;
  cnt_wr_t hist_a_q;
  cnt_wr_t hist_b_q;
  logic copy_re;

  assign cnt_re8 = res8.valid && !res8.fail && !res8.index[TransIdxW-1];
  assign port = w1_q.valid ? w1_q : wb_q;
  assign copy_re = rd_issue && !rd_index_i[TransIdxW-1];

  gz_rf_1r1w #(
      .Depth(TransEntries),
      .Width(CountW)
  ) u_count (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (cnt_re8),
      .raddr_i(res8.index[TransIdxW-2:0]),
      .rdata_o(cnt_rdata),
      .we_i   (port.valid && !port.index[TransIdxW-1]),
      .waddr_i(port.index[TransIdxW-2:0]),
      .wdata_i(port.value),
      .wmask_i({CountW{1'b1}})
  );

  // Read-port copy, written together with the main counts
  gz_rf_1r1w #(
      .Depth(TransEntries),
      .Width(CountW)
  ) u_count_copy (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (copy_re),
      .raddr_i(rd_index_i[TransIdxW-2:0]),
      .rdata_o(copy_rdata),
      .we_i   (port.valid && !port.index[TransIdxW-1]),
      .waddr_i(port.index[TransIdxW-2:0]),
      .wdata_i(port.value),
      .wmask_i({CountW{1'b1}})
  );

  always_ff @(posedge clk_i) begin
    if (port.valid && port.index[TransIdxW-1]) begin
      stash_cnt_q[port.index[SlotW-1:0]] <= port.value;
    end
  end

  // STAGE 9: COUNT DATA
  res_t res9_q;
  res_t res10_q;
  logic [CountW-1:0] stash_raw9_q;
  logic [CountW-1:0] raw10_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res9_q  <= '0;
      res10_q <= '0;
    end else begin
      res9_q  <= res8;
      res10_q <= res9_q;
    end
  end

  always_ff @(posedge clk_i) begin
    stash_raw9_q <= stash_cnt_q[res8.index[SlotW-1:0]];
    raw10_q <= res9_q.index[TransIdxW-1] ? stash_raw9_q : cnt_rdata;
  end

  // STAGE 10: MERGE, COUNT AND RUN REGISTER
  // The count read missed the writes of the three slots ahead, so it takes
  // the newest of the pending write, the write-back and the two writes just
  // landed, one of which hit the read edge.
  info_t info10;
  logic [CountW-1:0] base10;
  logic known10;
  logic run_active_q;
  logic run_fail_q;
  logic [TransIdxW-1:0] run_index_q;
  logic [CountW-1:0] run_value_q;
  logic run_active_d;
  logic run_fail_d;
  logic [TransIdxW-1:0] run_index_d;
  logic [CountW-1:0] run_value_d;
  cnt_wr_t w1_d;
  cnt_wr_t wb_d;
  logic wb_load;
  logic ovf_inc;
  logic sat10;
  logic [CountW-1:0] ovf_q;

  assign info10  = info_q[S10];
  assign known10 = res10_q.valid && !res10_q.fail && !res10_q.inserted;

  // Every merge source is incremented in parallel and the select comes last, so the
  // 48-bit increment is off the path from the count RAM and the index compares.
  logic [CountW-1:0] base10_inc;
  logic              base10_near;

  always_comb begin
    base10 = raw10_q;
    base10_inc = sat_inc(raw10_q);
    base10_near = (raw10_q == CountMax - CountW'(1));
    if (hist_b_q.valid && (hist_b_q.index == res10_q.index)) begin
      base10 = hist_b_q.value;
      base10_inc = sat_inc(hist_b_q.value);
      base10_near = (hist_b_q.value == CountMax - CountW'(1));
    end
    if (hist_a_q.valid && (hist_a_q.index == res10_q.index)) begin
      base10 = hist_a_q.value;
      base10_inc = sat_inc(hist_a_q.value);
      base10_near = (hist_a_q.value == CountMax - CountW'(1));
    end
    if (wb_q.valid && (wb_q.index == res10_q.index)) begin
      base10 = wb_q.value;
      base10_inc = sat_inc(wb_q.value);
      base10_near = (wb_q.value == CountMax - CountW'(1));
    end
    if (port.valid && (port.index == res10_q.index)) begin
      base10 = port.value;
      base10_inc = sat_inc(port.value);
      base10_near = (port.value == CountMax - CountW'(1));
    end
    if (res10_q.inserted) begin
      base10 = '0;
      base10_inc = CountW'(1);
      base10_near = 1'b0;
    end
  end

  always_comb begin
    run_active_d = run_active_q;
    run_fail_d = run_fail_q;
    run_index_d = run_index_q;
    run_value_d = run_value_q;
    w1_d = '0;
    wb_load = 1'b0;
    ovf_inc = 1'b0;
    sat10 = 1'b0;

    if (info10.valid) begin
      // Run end
      if (info10.change || info10.flush || info10.first) begin
        wb_load = run_active_q;
        run_active_d = 1'b0;
        run_fail_d = 1'b0;
      end

      // Change key
      if (info10.change) begin
        if (res10_q.fail) begin
          ovf_inc = 1'b1;
        end else begin
          w1_d.valid = 1'b1;
          w1_d.index = res10_q.index;
          w1_d.value = base10_inc;
          sat10 = base10_near;
        end
      end

      // Run start
      if (info10.start) begin
        if (res10_q.fail) begin
          run_fail_d = 1'b1;
          ovf_inc = 1'b1;
        end else begin
          run_active_d = 1'b1;
          run_index_d = res10_q.index;
          run_value_d = base10_inc;
          sat10 = base10_near;
        end
      end

      // Continuation
      if (info10.cont) begin
        if (run_active_q) begin
          run_value_d = sat_inc(run_value_q);
          sat10 = (run_value_q == CountMax - CountW'(1));
        end else if (run_fail_q) begin
          ovf_inc = 1'b1;
        end
      end

      // Preload
      if (info10.pre && !info10.pre_fail && !res10_q.fail) begin
        w1_d.valid = 1'b1;
        w1_d.index = res10_q.index;
        w1_d.value = preload_i.count;
      end
    end
  end

  // WRITE-BACK
  // The write-back register waits for a cycle with no pending count write,
  // and is dropped when a count write lands on its own index.
  logic wb_drain;
  logic wb_retire;

  assign wb_drain  = wb_q.valid && !w1_q.valid;
  assign wb_retire = wb_q.valid && w1_q.valid && (w1_q.index == wb_q.index);

  always_comb begin
    wb_d = wb_q;
    if (wb_drain || wb_retire) begin
      wb_d.valid = 1'b0;
    end
    if (wb_load) begin
      wb_d.valid = 1'b1;
      wb_d.index = run_index_q;
      wb_d.value = run_value_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_active_q <= 1'b0;
      run_fail_q <= 1'b0;
      run_index_q <= '0;
      run_value_q <= '0;
      w1_q <= '0;
      wb_q <= '0;
      hist_a_q <= '0;
      hist_b_q <= '0;
    end else begin
      run_active_q <= run_active_d;
      run_fail_q <= run_fail_d;
      run_index_q <= run_index_d;
      run_value_q <= run_value_d;
      w1_q <= w1_d;
      wb_q <= wb_d;
      hist_a_q <= port;
      hist_b_q <= hist_a_q;
    end
  end

  // COUNTERS AND STATUS
  logic [TransIdxW-1:0] used_q;
  logic full_q;
  logic fail_pulse_q;
  logic fail8;

  assign fail8 = res8.valid && res8.fail;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q <= '0;
      full_q <= 1'b0;
      fail_pulse_q <= 1'b0;
      ovf_q <= '0;
    end else if (clear_i) begin
      used_q <= '0;
      full_q <= 1'b0;
      fail_pulse_q <= 1'b0;
      ovf_q <= '0;
    end else begin
      if (res8.valid && res8.inserted) begin
        used_q <= used_q + TransIdxW'(1);
      end
      full_q <= full_q || fail8;
      fail_pulse_q <= fail8 && !full_q;
      if (ovf_inc) begin
        ovf_q <= sat_inc(ovf_q);
      end
    end
  end

  assign stat_o.used = used_q;
  assign stat_o.full = full_q;
  assign stat_o.fail_pulse = fail_pulse_q;
  assign stat_o.ovf_count = ovf_q;

  // STAGE 11: SOURCES AND PRELOAD STATUS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      src_o <= '0;
      pre_done_o <= 1'b0;
      pre_status_o <= PRE_OK;
    end else begin
      src_o.valid <= info10.valid && info10.sample;
      src_o.first <= info10.valid && info10.first;
      src_o.new_trans <= info10.valid && (info10.change || info10.start) && res10_q.inserted;
      src_o.forbidden <= info10.valid && (info10.change || info10.start) && res10_q.hit
          && res10_q.forbidden;
      src_o.trans_sat <= sat10;
      src_o.from_id <= info10.from_id;
      src_o.to_id <= info10.to_id;
      pre_done_o <= info10.valid && info10.pre;
      if (info10.valid && info10.pre) begin
        if (info10.pre_fail) begin
          pre_status_o <= PRE_DICT_FULL;
        end else if (res10_q.fail) begin
          pre_status_o <= PRE_TRANS_FULL;
        end else begin
          pre_status_o <= PRE_OK;
        end
      end
    end
  end

  // READ PORT
  logic rd_busy_q;
  logic [TransIdxW-1:0] rd_index_q;
  logic [CountW-1:0] rd_count;

  assign rd_issue = rd_req_i && !rd_busy_q && !rd_ack_o;

  // Live counts are taken from the newest holder: run register, pending
  // write, write-back, an insert whose first write is not out yet, then the
  // write that landed on the read edge.
  always_comb begin
    rd_count = rd_index_q[TransIdxW-1] ? stash_cnt_q[rd_index_q[SlotW-1:0]] : copy_rdata;
    if (hist_a_q.valid && (hist_a_q.index == rd_index_q)) begin
      rd_count = hist_a_q.value;
    end
    if (res9_q.valid && res9_q.inserted && (res9_q.index == rd_index_q)) begin
      rd_count = info_q[S9].pre ? preload_i.count : CountW'(1);
    end
    if (res10_q.valid && res10_q.inserted && (res10_q.index == rd_index_q)) begin
      rd_count = info10.pre ? preload_i.count : CountW'(1);
    end
    if (wb_q.valid && (wb_q.index == rd_index_q)) begin
      rd_count = wb_q.value;
    end
    if (w1_q.valid && (w1_q.index == rd_index_q)) begin
      rd_count = w1_q.value;
    end
    if (run_active_q && (run_index_q == rd_index_q)) begin
      rd_count = run_value_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_busy_q  <= 1'b0;
      rd_index_q <= '0;
      rd_ack_o   <= 1'b0;
      rd_data_o  <= '0;
    end else begin
      rd_busy_q <= rd_issue;
      rd_ack_o  <= rd_busy_q;
      if (rd_issue) begin
        rd_index_q <= rd_index_i;
      end
      if (rd_busy_q) begin
        rd_data_o <= '0;
        if (rd_key_valid) begin
          rd_data_o.valid <= 1'b1;
          rd_data_o.forbidden <= rd_flags[1];
          rd_data_o.required <= rd_flags[0];
          rd_data_o.from_id <= rd_key[TransKeyW-1-:IdW];
          rd_data_o.to_id <= rd_key[IdW-1:0];
          rd_data_o.count <= rd_count;
        end
      end
    end
  end

  // IDLE
  logic busy;

  always_comb begin
    busy = slot_i.valid || w1_q.valid || wb_q.valid || run_active_q;
    for (int s = FirstStage; s <= LastStage; s++) begin
      busy = busy || info_q[s].valid;
    end
  end

  assign idle_o = !busy;

  // ASSERTIONS
  `GZ_ASSERT_INIT(a_stages, (S8 == 8) && (FirstStage == 6))
  `GZ_ASSERT(a_change_ids, info5.change |-> (slot_i.prev_id != slot_i.id))
  `GZ_ASSERT(a_res_align, res8.valid |-> (info_q[S8].change || info_q[S8].start || info_q[S8].pre))
  `GZ_ASSERT(a_lookup_done,
             info_q[S8].valid && (info_q[S8].change || info_q[S8].start) |-> res8.valid)
  `GZ_ASSERT(a_merge_known, known10 && (info10.change || info10.start) |-> !$isunknown(base10))
  `GZ_ASSERT(a_start_idle_run, info10.valid && info10.start |-> !run_active_q)
  `GZ_ASSERT(a_wb_no_loss,
             wb_load && wb_q.valid |-> wb_drain || wb_retire || (wb_q.index == run_index_q))
  `GZ_ASSERT(a_wb_retire, wb_retire |=> !wb_q.valid || $past(wb_load))
  `GZ_ASSERT(a_rd_hold, rd_req_i && !rd_ack_o |=> rd_req_i && $stable(rd_index_i))
  `GZ_ASSERT(a_rd_ack_req, rd_ack_o |-> rd_req_i)
  `GZ_ASSERT(a_rd_known, rd_ack_o |-> !$isunknown(rd_data_o))
  `GZ_ASSERT(a_src_known, src_o.valid |-> !$isunknown(src_o))
  `GZ_ASSERT_MUTEX(a_pre_sample, info5.pre, info5.sample)
  `GZ_ASSERT(a_clear_idle, clear_i |-> idle_o)
  `GZ_COVER(c_merge_hist_a, known10 && hist_a_q.valid && (hist_a_q.index == res10_q.index))
  `GZ_COVER(c_merge_hist_b, known10 && hist_b_q.valid && (hist_b_q.index == res10_q.index))
  `GZ_COVER(c_merge_wb, known10 && wb_q.valid && (wb_q.index == res10_q.index))

endmodule
