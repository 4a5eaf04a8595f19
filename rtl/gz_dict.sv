// State dictionary: d-left vector-to-ID table with per-state counts.
module gz_dict
  import gz_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  probe_slot_t            slot_i,      // stage 1
    input  logic                   clear_i,
    output id_slot_t               slot_o,      // stage 5
    output dict_src_t              src_o,       // stage 8
    input  logic                   rd_req_i,    // held until rd_ack_o
    input  logic         [IdW-1:0] rd_index_i,
    output logic                   rd_ack_o,
    output state_entry_t           rd_data_o,
    output logic                   idle_o,
    output dict_stat_t             stat_o
);

  `include "gz_assert.svh"

  localparam int unsigned StashW = $clog2(DictStash);
  localparam int unsigned RamIndexW = IdW - 1;
  localparam int unsigned ForwardDepth = 3;

  typedef logic [DictSetW-1:0] set_t;
  typedef logic [NumBanks-1:0][NumWays-1:0] way_map_t;

  typedef struct packed {
    logic             valid;
    logic [BankW-1:0] bank;
    logic [WayW-1:0]  way;
    set_t             set;
  } key_loc_t;

  function automatic logic [IdW-1:0] way_id(logic [BankW-1:0] bank, set_t set,
                                            logic [WayW-1:0] way);
    return {1'b0, bank, set, way};
  endfunction

  function automatic logic writes_way(key_loc_t loc, set_t set, logic [BankW-1:0] bank,
                                      logic [WayW-1:0] way);
    return loc.valid && (loc.bank == bank) && (loc.way == way) && (loc.set == set);
  endfunction

  function automatic logic is_lookup(logic valid, slot_kind_e kind);
    return valid && (kind != SLOT_FLUSH);
  endfunction

  // TABLE STATE
  logic [NumBanks-1:0][DictSets-1:0][NumWays-1:0] valid_q;
  key_loc_t key_write_q;
  way_map_t write_map_q;  // key_write_q decoded, for the valid bits only
  logic clear_q;
  logic [VecW-1:0] key_write_data_q;
  key_loc_t key_write_prev_q;
  logic [NumBanks-1:0][NumWays-1:0][VecW-1:0] key_rdata;
  logic [NumBanks-1:0][NumWays-1:0][VecW-1:0] key_copy_rdata;

  // READ PORT SIGNALS
  logic rd_start;
  logic rd_busy_q;
  logic r1_active_q;
  logic [IdW-1:0] r1_index_q;
  logic r1_valid_q;
  logic r1_key_forward_q;
  logic [VecW-1:0] r1_key_q;
  logic [CountW-1:0] r1_count;

  // STAGE 1: HASH AND KEY READ
  logic s1_lookup;
  set_t [NumBanks-1:0] s1_set;

  assign s1_lookup = is_lookup(slot_i.valid, slot_i.kind);

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      s1_set[b] = gz_hash_pkg::dict_set(b, slot_i.vec);
    end
  end

  // Two key copies: the first serves lookups, the second only the read port.
  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    for (genvar w = 0; w < NumWays; w++) begin : g_way
      logic write;
      logic copy_read;

      assign write = key_write_q.valid && (key_write_q.bank == BankW'(b)) &&
                     (key_write_q.way == WayW'(w));
      assign copy_read = rd_start && !rd_index_i[IdW-1] &&
                         (rd_index_i[RamIndexW-1-:BankW] == BankW'(b)) &&
                         (rd_index_i[WayW-1:0] == WayW'(w));

      gz_rf_1r1w #(
          .Depth(DictSets),
          .Width(VecW)
      ) u_key (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .re_i   (s1_lookup),
          .raddr_i(s1_set[b]),
          .rdata_o(key_rdata[b][w]),
          .we_i   (write),
          .waddr_i(key_write_q.set),
          .wdata_i(key_write_data_q),
          .wmask_i({VecW{1'b1}})
      );

      gz_rf_1r1w #(
          .Depth(DictSets),
          .Width(VecW)
      ) u_key_copy (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .re_i   (copy_read),
          .raddr_i(rd_index_i[WayW+:DictSetW]),
          .rdata_o(key_copy_rdata[b][w]),
          .we_i   (write),
          .waddr_i(key_write_q.set),
          .wdata_i(key_write_data_q),
          .wmask_i({VecW{1'b1}})
      );
    end
  end

  logic s2_valid_q;
  slot_kind_e s2_kind_q;
  logic s2_first_q;
  logic s2_same_q;
  logic s2_idle_q;
  logic [VecW-1:0] s2_vec_q;
  set_t [NumBanks-1:0] s2_set_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_kind_q  <= SLOT_SAMPLE;
      s2_first_q <= 1'b0;
      s2_same_q  <= 1'b0;
      s2_idle_q  <= 1'b0;
      s2_vec_q   <= '0;
      s2_set_q   <= '0;
    end else begin
      s2_valid_q <= slot_i.valid;
      if (slot_i.valid) begin
        s2_kind_q  <= slot_i.kind;
        s2_first_q <= slot_i.first;
        s2_same_q  <= slot_i.same_prev;
        s2_idle_q  <= slot_i.idle_match;
        s2_vec_q   <= slot_i.vec;
        s2_set_q   <= s1_set;
      end
    end
  end

  // STAGE 2: COMPARE
  logic s3_valid_q;
  slot_kind_e s3_kind_q;
  logic [VecW-1:0] s3_vec_q;
  set_t [NumBanks-1:0] s3_set_q;
  logic s4_valid;
  slot_kind_e s4_kind;
  logic [VecW-1:0] s4_vec_q;
  logic [VecW-1:0] s5_vec_q;

  way_map_t s2_written;
  way_map_t s2_occupied;
  way_map_t s2_unseen;
  way_map_t s2_hit;
  logic [DictStash-1:0] s2_stash_hit;
  logic [ForwardDepth-1:0] s2_forward;
  logic [NumBanks-1:0] s2_set_equal;

  logic [DictStash-1:0] stash_valid;
  logic stash_free;
  logic [StashW-1:0] stash_free_slot;
  logic stash_insert;
  logic [VecW-1:0] stash_rd_key;

  // Ways written by the last two key writes hold stale or unknown read data
  // for this lookup, so they are masked and found through the forward path.
  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      for (int w = 0; w < NumWays; w++) begin
        s2_written[b][w] = writes_way(key_write_q, s2_set_q[b], BankW'(b), WayW'(w));
        s2_occupied[b][w] = !clear_q && (valid_q[b][s2_set_q[b]][w] || s2_written[b][w]);
        s2_unseen[b][w] = s2_written[b][w] ||
            writes_way(key_write_prev_q, s2_set_q[b], BankW'(b), WayW'(w));
        s2_hit[b][w] = s2_occupied[b][w] && !s2_unseen[b][w] && (key_rdata[b][w] == s2_vec_q);
      end
      s2_set_equal[b] = (s2_set_q[b] == s3_set_q[b]);
    end
  end

  // In-flight lookups ahead, newest first
  assign s2_forward[0] = is_lookup(s3_valid_q, s3_kind_q) && (s3_vec_q == s2_vec_q);
  assign s2_forward[1] = is_lookup(s4_valid, s4_kind) && (s4_vec_q == s2_vec_q);
  assign s2_forward[2] = is_lookup(slot_o.valid, slot_o.kind) && (s5_vec_q == s2_vec_q);

  logic s3_first_q;
  logic s3_same_q;
  logic s3_idle_q;
  way_map_t s3_occupied_q;
  way_map_t s3_hit_q;
  logic [DictStash-1:0] s3_stash_hit_q;
  logic [ForwardDepth-1:0] s3_forward_q;
  logic [NumBanks-1:0] s3_set_equal_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
      s3_kind_q <= SLOT_SAMPLE;
      s3_first_q <= 1'b0;
      s3_same_q <= 1'b0;
      s3_idle_q <= 1'b0;
      s3_vec_q <= '0;
      s3_set_q <= '0;
      s3_occupied_q <= '0;
      s3_hit_q <= '0;
      s3_stash_hit_q <= '0;
      s3_forward_q <= '0;
      s3_set_equal_q <= '0;
    end else begin
      s3_valid_q <= s2_valid_q;
      if (s2_valid_q) begin
        s3_kind_q <= s2_kind_q;
        s3_first_q <= s2_first_q;
        s3_same_q <= s2_same_q;
        s3_idle_q <= s2_idle_q;
        s3_vec_q <= s2_vec_q;
        s3_set_q <= s2_set_q;
        s3_occupied_q <= s2_occupied;
        s3_hit_q <= s2_hit;
        s3_stash_hit_q <= s2_stash_hit;
        s3_forward_q <= s2_forward;
        s3_set_equal_q <= s2_set_equal;
      end
    end
  end

  // STAGE 3: HIT OR INSERT
  logic s3_lookup;
  way_map_t s3_occupied;
  logic s3_ram_hit;
  logic s3_stash_hit;
  logic [BankW-1:0] hit_bank;
  logic [WayW-1:0] hit_way;
  logic [StashW-1:0] hit_slot;
  logic sets_full;
  logic [BankW-1:0] insert_bank;
  logic [WayW-1:0] insert_way;
  logic s3_insert_ram;
  logic s3_insert_stash;
  logic s3_fail;
  logic s3_fail_out;
  logic [IdW-1:0] s3_id;
  logic [IdW-1:0] s4_id;
  logic s4_fail;
  logic [IdW-1:0] s6_id_q;
  logic s6_fail_q;

  assign s3_lookup = is_lookup(s3_valid_q, s3_kind_q);
  assign s3_ram_hit = |s3_hit_q;
  assign s3_stash_hit = |s3_stash_hit_q;

  // The insert decided one cycle ahead is not in the occupancy snapshot yet.
  always_comb begin
    s3_occupied = s3_occupied_q;
    if (key_write_q.valid && s3_set_equal_q[key_write_q.bank]) begin
      s3_occupied[key_write_q.bank][key_write_q.way] = 1'b1;
    end
  end

  always_comb begin
    hit_bank = '0;
    hit_way  = '0;
    for (int b = 0; b < NumBanks; b++) begin
      for (int w = 0; w < NumWays; w++) begin
        if (s3_hit_q[b][w]) begin
          hit_bank = BankW'(b);
          hit_way  = WayW'(w);
        end
      end
    end
    hit_slot = '0;
    for (int k = 0; k < DictStash; k++) begin
      if (s3_stash_hit_q[k]) begin
        hit_slot = StashW'(k);
      end
    end
  end

  gz_dleft_choose #(
      .NumBanks(NumBanks),
      .NumWays (NumWays)
  ) u_choose (
      .occupied_i(s3_occupied),
      .full_o(sets_full),
      .bank_o(insert_bank),
      .way_o(insert_way)
  );

  always_comb begin
    s3_insert_ram = 1'b0;
    s3_insert_stash = 1'b0;
    s3_fail = 1'b0;
    s3_fail_out = 1'b0;
    s3_id = '0;
    if (!s3_lookup) begin
      s3_id = '0;
    end else if (s3_forward_q[0]) begin
      s3_id = s4_id;
      s3_fail_out = s4_fail;
    end else if (s3_forward_q[1]) begin
      s3_id = slot_o.id;
      s3_fail_out = slot_o.dict_fail;
    end else if (s3_forward_q[2]) begin
      s3_id = s6_id_q;
      s3_fail_out = s6_fail_q;
    end else if (s3_ram_hit) begin
      s3_id = way_id(hit_bank, s3_set_q[hit_bank], hit_way);
    end else if (s3_stash_hit) begin
      s3_id = StashIdBase | IdW'(hit_slot);
    end else if (!sets_full) begin
      s3_insert_ram = 1'b1;
      s3_id = way_id(insert_bank, s3_set_q[insert_bank], insert_way);
    end else if (stash_free) begin
      s3_insert_stash = 1'b1;
      s3_id = StashIdBase | IdW'(stash_free_slot);
    end else begin
      s3_fail = 1'b1;
      s3_fail_out = 1'b1;
      s3_id = OverflowId;
    end
  end

  assign stash_insert = s3_insert_stash;

  gz_dleft_stash #(
      .KeyW (VecW),
      .Slots(DictStash)
  ) u_stash (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear_i),
      .lookup_key_i (s2_vec_q),
      .hit_o        (s2_stash_hit),
      .free_o       (stash_free),
      .free_slot_o  (stash_free_slot),
      .insert_i     (stash_insert),
      .insert_slot_i(stash_free_slot),
      .insert_key_i (s3_vec_q),
      .rd_slot_i    (r1_index_q[StashW-1:0]),
      .rd_key_o     (stash_rd_key),
      .valid_o      (stash_valid)
  );

  // Valid bits and key write
  // valid_q lags the table by one cycle, taking each insert from write_map_q and each clear
  // from clear_q, so that its 1,024 enables start at flops and not at the insert decision.
  // Lookups add the pending insert and clear back in. The read port reads valid_q one cycle
  // after rd_start, when it holds the table as it was at rd_start.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      write_map_q <= '0;
      clear_q <= 1'b0;
      key_write_q <= '0;
      key_write_prev_q <= '0;
    end else begin
      if (clear_q) begin
        valid_q <= '0;
      end else begin
        for (int b = 0; b < NumBanks; b++) begin
          for (int w = 0; w < NumWays; w++) begin
            if (write_map_q[b][w]) begin
              valid_q[b][key_write_q.set][w] <= 1'b1;
            end
          end
        end
      end
      clear_q <= clear_i;
      for (int b = 0; b < NumBanks; b++) begin
        for (int w = 0; w < NumWays; w++) begin
          write_map_q[b][w] <= s3_insert_ram && (insert_bank == BankW'(b)) &&
                               (insert_way == WayW'(w));
        end
      end
      key_write_q.valid <= s3_insert_ram;
      if (s3_insert_ram) begin
        key_write_q.bank <= insert_bank;
        key_write_q.way  <= insert_way;
        key_write_q.set  <= s3_set_q[insert_bank];
      end
      key_write_prev_q <= key_write_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s3_insert_ram) begin
      key_write_data_q <= s3_vec_q;
    end
  end

  // Table status
  logic [DictUsedW-1:0] used_q;
  logic full_q;
  logic fail_pulse_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q <= '0;
      full_q <= 1'b0;
      fail_pulse_q <= 1'b0;
    end else if (clear_i) begin
      used_q <= '0;
      full_q <= 1'b0;
      fail_pulse_q <= 1'b0;
    end else begin
      if (s3_insert_ram || s3_insert_stash) begin
        used_q <= used_q + 1'b1;
      end
      fail_pulse_q <= s3_fail && !full_q;
      if (s3_fail) begin
        full_q <= 1'b1;
      end
    end
  end

  // STAGES 4 TO 8
  logic [CountW-1:0] ovf_count;
  logic run_idle;

  gz_dict_run u_run (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (clear_i),
      .s3_valid_i    (s3_valid_q),
      .s3_kind_i     (s3_kind_q),
      .s3_first_i    (s3_first_q),
      .s3_same_i     (s3_same_q),
      .s3_idle_i     (s3_idle_q),
      .s3_id_i       (s3_id),
      .s3_new_i      (s3_insert_ram || s3_insert_stash),
      .s3_fail_i     (s3_fail_out),
      .stash_insert_i(stash_insert),
      .stash_slot_i  (stash_free_slot),
      .s4_valid_o    (s4_valid),
      .s4_kind_o     (s4_kind),
      .s4_id_o       (s4_id),
      .s4_fail_o     (s4_fail),
      .slot_o        (slot_o),
      .src_o         (src_o),
      .rd_start_i    (rd_start),
      .rd_index_i    (rd_index_i),
      .r1_index_i    (r1_index_q),
      .r1_count_o    (r1_count),
      .ovf_count_o   (ovf_count),
      .idle_o        (run_idle)
  );

  // Vectors and IDs of the slots ahead, for forwarding
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_vec_q  <= '0;
      s5_vec_q  <= '0;
      s6_id_q   <= '0;
      s6_fail_q <= 1'b0;
    end else begin
      if (s3_valid_q) begin
        s4_vec_q <= s3_vec_q;
      end
      if (s4_valid) begin
        s5_vec_q <= s4_vec_q;
      end
      if (slot_o.valid) begin
        s6_id_q   <= slot_o.id;
        s6_fail_q <= slot_o.dict_fail;
      end
    end
  end

  assign stat_o.used = used_q;
  assign stat_o.full = full_q;
  assign stat_o.fail_pulse = fail_pulse_q;
  assign stat_o.ovf_count = ovf_count;

  assign idle_o = !(slot_i.valid || s2_valid_q || s3_valid_q) && run_idle;

  // READ PORT
  logic rd_is_stash;
  logic rd_valid;
  logic rd_ack_q;
  state_entry_t rd_data_q;
  logic r1_is_stash;
  logic r1_is_ovf;
  logic r1_valid;
  logic [VecW-1:0] r1_key;

  assign rd_start = rd_req_i && !rd_busy_q;
  assign rd_is_stash = rd_index_i[IdW-1] && (rd_index_i[RamIndexW-1:StashW] == '0);

  // Stash and overflow entries only. A RAM entry takes its valid bit from valid_q at r1.
  always_comb begin
    if (rd_is_stash) begin
      rd_valid = stash_valid[rd_index_i[StashW-1:0]];
    end else begin
      rd_valid = (rd_index_i == OverflowId);
    end
  end

  // Writes issued in this cycle are not seen by the copy reads
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_busy_q <= 1'b0;
      r1_active_q <= 1'b0;
      r1_index_q <= '0;
      r1_valid_q <= 1'b0;
      r1_key_forward_q <= 1'b0;
      r1_key_q <= '0;
    end else begin
      r1_active_q <= rd_start;
      if (rd_start) begin
        rd_busy_q <= 1'b1;
        r1_index_q <= rd_index_i;
        r1_valid_q <= rd_valid;
        r1_key_forward_q <= key_write_q.valid && (rd_index_i == way_id(
            key_write_q.bank, key_write_q.set, key_write_q.way
        ));
        r1_key_q <= key_write_data_q;
      end else if (rd_ack_q) begin
        rd_busy_q <= 1'b0;
      end
    end
  end

  assign r1_is_stash = r1_index_q[IdW-1] && (r1_index_q != OverflowId);
  assign r1_is_ovf = (r1_index_q == OverflowId);
  assign r1_valid = r1_index_q[IdW-1] ? r1_valid_q :
      valid_q[r1_index_q[RamIndexW-1-:BankW]][r1_index_q[WayW+:DictSetW]][r1_index_q[WayW-1:0]];

  always_comb begin
    if (r1_is_ovf) begin
      r1_key = '0;
    end else if (r1_is_stash) begin
      r1_key = stash_rd_key;
    end else if (r1_key_forward_q) begin
      r1_key = r1_key_q;
    end else begin
      r1_key = key_copy_rdata[r1_index_q[RamIndexW-1-:BankW]][r1_index_q[WayW-1:0]];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ack_q  <= 1'b0;
      rd_data_q <= '0;
    end else begin
      rd_ack_q <= r1_active_q;
      if (r1_active_q) begin
        rd_data_q.valid <= r1_valid;
        rd_data_q.vec   <= r1_valid ? r1_key : '0;
        rd_data_q.count <= r1_valid ? r1_count : '0;
      end
    end
  end

  assign rd_ack_o  = rd_ack_q;
  assign rd_data_o = rd_data_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [IdW-1:0] hit_id;
  logic [IdW-1:0] hit_stash_id;

  assign hit_id = way_id(hit_bank, s3_set_q[hit_bank], hit_way);
  assign hit_stash_id = StashIdBase | IdW'(hit_slot);

  logic [IdW-1:0] insert_id;
  logic [IdW-1:0] write_id;
  logic insert_taken;

  assign insert_id = way_id(insert_bank, s3_set_q[insert_bank], insert_way);
  assign write_id = way_id(key_write_q.bank, key_write_q.set, key_write_q.way);
  assign insert_taken = valid_q[insert_bank][s3_set_q[insert_bank]][insert_way] ||
                        (key_write_q.valid && (insert_id == write_id));

  way_map_t write_map_ref;

  always_comb begin
    write_map_ref = '0;
    write_map_ref[key_write_q.bank][key_write_q.way] = key_write_q.valid;
  end
`endif

  `GZ_ASSERT_INIT(a_stages, (StgProbe == 1) && (StgIdSlot == 5) && (StgDictSrc == 8))
  `GZ_ASSERT(a_hit_onehot, s3_lookup |-> $onehot0({s3_hit_q, s3_stash_hit_q}))
  `GZ_ASSERT(a_insert_free, s3_insert_ram |-> clear_q || !insert_taken)
  `GZ_ASSERT(a_write_map, write_map_q == write_map_ref)
  `GZ_ASSERT(a_forward_agrees_ram, s3_lookup && s3_forward_q[0] && s3_ram_hit |-> s4_id == hit_id)
  `GZ_ASSERT(a_forward_agrees_stash,
             s3_lookup && s3_forward_q[0] && s3_stash_hit |-> s4_id == hit_stash_id)
  `GZ_ASSERT(a_no_double_insert,
             s3_insert_ram || s3_insert_stash |-> !(|s3_forward_q) && !s3_ram_hit && !s3_stash_hit)
  `GZ_ASSERT(a_rd_hold, rd_req_i && !rd_ack_o |=> rd_req_i && $stable(rd_index_i))
  `GZ_ASSERT(a_rd_latency, rd_start |-> ##2 rd_ack_o)
  `GZ_ASSERT(a_clear_idle, clear_i |-> idle_o)
  `GZ_ASSERT(a_used_range, used_q <= DictUsedW'(DictEntries + DictStash))
  `GZ_ASSERT_KNOWN_IF(a_rd_known, rd_data_o, rd_ack_o)
  `GZ_COVER(c_forward_newest, s3_lookup && s3_forward_q[0])
  `GZ_COVER(c_forward_oldest, s3_lookup && !s3_forward_q[0] && !s3_forward_q[1] && s3_forward_q[2])
  `GZ_COVER(c_stash_insert, s3_insert_stash)
  `GZ_COVER(c_insert_fail, s3_fail)

endmodule
