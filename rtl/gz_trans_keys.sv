// Transition key store: d-left lookup and insert over register file rows, stash in flops.
// The assertions' disable iff samples the reset, which is simulation only.
// verilator lint_off SYNCASYNCNET
module gz_trans_keys
  import gz_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 clear_i,
    input  logic                 lookup_i,         // stage 5
    input  logic [TransKeyW-1:0] key_i,
    input  logic                 overwrite_i,      // rewrite the flags on a hit
    input  logic [          1:0] flags_i,          // {forbidden, required}
    output logic                 res_valid_o,      // stage 8
    output logic                 res_hit_o,
    output logic                 res_new_o,
    output logic                 res_fail_o,
    output logic [TransIdxW-1:0] res_index_o,
    output logic                 res_forbidden_o,
    input  logic                 rd_en_i,
    input  logic [TransIdxW-1:0] rd_index_i,
    output logic                 rd_valid_o,       // cycle after rd_en_i
    output logic [TransKeyW-1:0] rd_key_o,
    output logic [          1:0] rd_flags_o
);

  `include "gz_assert.svh"

  localparam int unsigned EntryW = TransKeyW + 2;
  localparam int unsigned RowW = NumWays * EntryW;
  localparam int unsigned SlotW = $clog2(TransStash);

  typedef struct packed {
    logic [TransKeyW-1:0] key;
    logic                 forbidden;
    logic                 required;
  } entry_t;

  typedef entry_t [NumWays-1:0] row_t;

  // One key-store write, in flight or just landed
  typedef struct packed {
    logic                 valid;
    logic                 stash;
    logic [BankW-1:0]     bank;
    logic [TransSetW-1:0] set;
    logic [WayW-1:0]      way;
    logic [SlotW-1:0]     slot;
    entry_t               entry;
  } wr_t;

  typedef struct packed {
    logic [TransKeyW-1:0]               key;
    logic [NumBanks-1:0][TransSetW-1:0] set;
    logic                               overwrite;
    logic [1:0]                         flags;
  } req_t;

  // STATE
  logic [NumBanks-1:0][TransSets-1:0][NumWays-1:0] valid_q;
  logic [TransStash-1:0] stash_valid_q;
  entry_t [TransStash-1:0] stash_q;

  // STAGE 5: HASH AND ROW READ
  logic valid5;
  req_t req5;
  logic [NumBanks-1:0] main_we;
  logic [NumBanks-1:0][RowW-1:0] main_rdata;
  logic [NumBanks-1:0][RowW-1:0] copy_rdata;
  logic [NumBanks-1:0][NumWays-1:0] wr_way_mask8_q;  // one-hot write way, a copy per bank
  logic [NumBanks-1:0][RowW-1:0] wr_mask;
  wr_t wr8_q;
  row_t wr_row8;
  row_t [NumBanks-1:0] rows8_q;
  wr_t wr9_q;
  logic [BankW-1:0] wr_bank8_q;  // write row choice
  logic [TransSetW-1:0] wr_set8_q;  // write address at the macros
  logic [WayW-1:0] wr_way8_q;

  assign valid5 = lookup_i;

  always_comb begin
    req5.key = key_i;
    req5.overwrite = overwrite_i;
    req5.flags = flags_i;
    for (int b = 0; b < NumBanks; b++) begin
      req5.set[b] = gz_hash_pkg::trans_set(b, key_i);
    end
  end

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      for (int w = 0; w < NumWays; w++) begin
        wr_mask[b][w*EntryW+:EntryW] = {EntryW{wr_way_mask8_q[b][w]}};
      end
    end
  end

  logic [BankW-1:0] rd_bank;
  logic [TransSetW-1:0] rd_set;
  assign rd_bank = rd_index_i[TransIdxW-2-:BankW];
  assign rd_set  = rd_index_i[WayW+:TransSetW];

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    assign main_we[b] = wr8_q.valid && !wr8_q.stash && (wr8_q.bank == BankW'(b));

    gz_rf_1r1w #(
        .Depth(TransSets),
        .Width(RowW)
    ) u_main (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .re_i   (lookup_i),
        .raddr_i(req5.set[b]),
        .rdata_o(main_rdata[b]),
        .we_i   (main_we[b]),
        .waddr_i(wr_set8_q),
        .wdata_i(wr_row8),
        .wmask_i(wr_mask[b])
    );

    // Read-port copy, written together with the main rows
    gz_rf_1r1w #(
        .Depth(TransSets),
        .Width(RowW)
    ) u_copy (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .re_i   (rd_en_i && !rd_index_i[TransIdxW-1] && (rd_bank == BankW'(b))),
        .raddr_i(rd_set),
        .rdata_o(copy_rdata[b]),
        .we_i   (main_we[b]),
        .waddr_i(wr_set8_q),
        .wdata_i(wr_row8),
        .wmask_i(wr_mask[b])
    );
  end

  // A row read on the edge that writes it returns unknown data, so such a
  // read takes the written row instead.
  logic valid6_q;
  req_t req6_q;
  logic [NumBanks-1:0] fwd6_q;
  row_t fwd_row6_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid6_q <= 1'b0;
      fwd6_q   <= '0;
    end else begin
      valid6_q <= valid5;
      for (int b = 0; b < NumBanks; b++) begin
        fwd6_q[b] <= lookup_i && main_we[b] && (wr8_q.set == req5.set[b]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid5) begin
      req6_q.key <= req5.key;
      req6_q.set <= req5.set;
      req6_q.overwrite <= req5.overwrite;
      req6_q.flags <= req5.flags;
    end
  end

  always_ff @(posedge clk_i) begin
    if (|main_we) begin
      fwd_row6_q <= wr_row8;
    end
  end

  // STAGE 6: ROWS, VALID BITS, STASH COMPARE
  row_t [NumBanks-1:0] row6;
  logic [NumBanks-1:0][NumWays-1:0] occ6;
  logic [NumBanks-1:0][NumWays-1:0] way_hit6;
  logic [TransStash-1:0] stash_hit6;

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      row6[b] = fwd6_q[b] ? fwd_row6_q : row_t'(main_rdata[b]);
      occ6[b] = valid_q[b][req6_q.set[b]];
      for (int w = 0; w < NumWays; w++) begin
        way_hit6[b][w] = occ6[b][w] && (row6[b][w].key == req6_q.key);
      end
    end
    for (int k = 0; k < TransStash; k++) begin
      stash_hit6[k] = stash_valid_q[k] && (stash_q[k].key == req6_q.key);
    end
  end

  logic valid7_q;
  req_t req7_q;
  row_t [NumBanks-1:0] row7_q;
  logic [NumBanks-1:0][NumWays-1:0] occ7_q;
  logic [NumBanks-1:0][NumWays-1:0] way_hit7_q;
  logic [TransStash-1:0] stash_hit7_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid7_q <= 1'b0;
    end else begin
      valid7_q <= valid6_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid6_q) begin
      req7_q.key <= req6_q.key;
      req7_q.set <= req6_q.set;
      req7_q.overwrite <= req6_q.overwrite;
      req7_q.flags <= req6_q.flags;
      row7_q <= row6;
      occ7_q <= occ6;
      way_hit7_q <= way_hit6;
      stash_hit7_q <= stash_hit6;
    end
  end

  // STAGE 7: PATCH, HIT AND CHOICE
  // The rows and valid bits were read before the writes of the two lookups
  // ahead landed, so those writes are patched in here.
  row_t [NumBanks-1:0] row7;
  logic [NumBanks-1:0][NumWays-1:0] occ7;
  logic [TransStash-1:0] stash_hit7;
  logic [TransStash-1:0] stash_used7;
  entry_t [TransStash-1:0] stash7;
  logic [NumBanks-1:0][NumWays-1:0] way_hit7;

  // The patch compares are made a cycle early, see below.
  logic [NumBanks-1:0] wr9_patch_q;
  logic [NumBanks-1:0] wr8_patch_q;
  logic wr9_key_hit_q;
  logic wr8_key_hit_q;
  logic unused_wr9;

  assign unused_wr9 = ^{wr9_q.bank, wr9_q.set};

  always_comb begin
    row7 = row7_q;
    occ7 = occ7_q;
    way_hit7 = way_hit7_q;
    stash_hit7 = stash_hit7_q;
    stash7 = stash_q;
    stash_used7 = stash_valid_q;
    for (int b = 0; b < NumBanks; b++) begin
      if (wr9_patch_q[b]) begin
        row7[b][wr9_q.way] = wr9_q.entry;
        occ7[b][wr9_q.way] = 1'b1;
        way_hit7[b][wr9_q.way] = wr9_key_hit_q;
      end
      if (wr8_patch_q[b]) begin
        row7[b][wr8_q.way] = wr8_q.entry;
        occ7[b][wr8_q.way] = 1'b1;
        way_hit7[b][wr8_q.way] = wr8_key_hit_q;
      end
    end
    if (wr9_q.valid && wr9_q.stash && wr9_key_hit_q) begin
      stash_hit7[wr9_q.slot] = 1'b1;
    end
    if (wr8_q.valid && wr8_q.stash) begin
      stash7[wr8_q.slot] = wr8_q.entry;
      stash_used7[wr8_q.slot] = 1'b1;
      if (wr8_key_hit_q) begin
        stash_hit7[wr8_q.slot] = 1'b1;
      end
    end
  end

  // BANK AND WAY CHOICE
  // Fewest valid entries, lowest bank on a tie, lowest free way. The bank
  // compares run in parallel to keep this stage short.
  localparam int unsigned FillW = $clog2(NumWays + 1);

  logic [NumBanks-1:0][FillW-1:0] fill7;
  logic [NumBanks-1:0] pick7;
  logic [NumBanks-1:0][WayW-1:0] free_way7;
  logic choose_full;
  logic [BankW-1:0] choose_bank;
  logic [WayW-1:0] choose_way;

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      fill7[b] = '0;
      for (int w = 0; w < NumWays; w++) begin
        fill7[b] = fill7[b] + FillW'(occ7[b][w]);
      end
      free_way7[b] = '0;
      for (int w = NumWays - 1; w >= 0; w--) begin
        if (!occ7[b][w]) begin
          free_way7[b] = WayW'(w);
        end
      end
    end
    for (int b = 0; b < NumBanks; b++) begin
      pick7[b] = 1'b1;
      for (int j = 0; j < NumBanks; j++) begin
        if (j < b) begin
          pick7[b] = pick7[b] && (fill7[b] < fill7[j]);
        end else if (j > b) begin
          pick7[b] = pick7[b] && (fill7[b] <= fill7[j]);
        end
      end
    end
    choose_bank = '0;
    choose_way  = '0;
    for (int b = 0; b < NumBanks; b++) begin
      if (pick7[b]) begin
        choose_bank = BankW'(b);
        choose_way  = free_way7[b];
      end
    end
    choose_full = &occ7;
  end

  logic stash_free7;
  logic [SlotW-1:0] stash_slot7;

  always_comb begin
    stash_slot7 = '0;
    for (int k = TransStash - 1; k >= 0; k--) begin
      if (!stash_used7[k]) begin
        stash_slot7 = SlotW'(k);
      end
    end
  end

  assign stash_free7 = !(&stash_used7);

  // Hit location and result
  logic hit7;
  logic way_hit_any7;
  logic [BankW-1:0] hit_bank7;
  logic [WayW-1:0] hit_way7;
  logic [SlotW-1:0] hit_slot7;
  entry_t new_entry7;
  wr_t wr8_d;
  logic new7;
  logic fail7;
  logic forbidden7;
  logic [TransIdxW-1:0] index7;

  always_comb begin
    way_hit_any7 = |way_hit7;
    hit_bank7 = '0;
    hit_way7 = '0;
    hit_slot7 = '0;
    for (int b = NumBanks - 1; b >= 0; b--) begin
      for (int w = NumWays - 1; w >= 0; w--) begin
        if (way_hit7[b][w]) begin
          hit_bank7 = BankW'(b);
          hit_way7  = WayW'(w);
        end
      end
    end
    for (int k = TransStash - 1; k >= 0; k--) begin
      if (stash_hit7[k]) begin
        hit_slot7 = SlotW'(k);
      end
    end
    hit7 = way_hit_any7 || (|stash_hit7);
  end

  always_comb begin
    new_entry7.key = req7_q.key;
    new_entry7.forbidden = req7_q.flags[1];
    new_entry7.required = req7_q.flags[0];

    wr8_d = '0;
    new7 = 1'b0;
    fail7 = 1'b0;
    forbidden7 = 1'b0;
    index7 = '0;

    if (valid7_q) begin
      if (way_hit_any7) begin
        forbidden7 = row7[hit_bank7][hit_way7].forbidden;
        index7 = {1'b0, hit_bank7, req7_q.set[hit_bank7], hit_way7};
        wr8_d.bank = hit_bank7;
        wr8_d.set = req7_q.set[hit_bank7];
        wr8_d.way = hit_way7;
        wr8_d.valid = req7_q.overwrite;
      end else if (hit7) begin
        forbidden7 = stash7[hit_slot7].forbidden;
        index7 = TransStashBase + TransIdxW'(hit_slot7);
        wr8_d.stash = 1'b1;
        wr8_d.slot = hit_slot7;
        wr8_d.valid = req7_q.overwrite;
      end else if (!choose_full) begin
        new7 = 1'b1;
        index7 = {1'b0, choose_bank, req7_q.set[choose_bank], choose_way};
        wr8_d.valid = 1'b1;
        wr8_d.bank = choose_bank;
        wr8_d.set = req7_q.set[choose_bank];
        wr8_d.way = choose_way;
      end else if (stash_free7) begin
        new7 = 1'b1;
        index7 = TransStashBase + TransIdxW'(stash_slot7);
        wr8_d.valid = 1'b1;
        wr8_d.stash = 1'b1;
        wr8_d.slot = stash_slot7;
      end else begin
        fail7 = 1'b1;
      end
    end
    wr8_d.entry = new_entry7;
  end

  // PATCH COMPARES
  // The lookup at stage 6 is compared with the two writes that will be at
  // stages 8 and 9 when it reaches stage 7. Synthesis shares the write
  // register with the count macros' read address, which makes it too slow to
  // compare at stage 7. A way write takes the set of its own lookup in the
  // bank it writes, so the later write compares the two lookups' sets.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr9_patch_q <= '0;
      wr8_patch_q <= '0;
      wr9_key_hit_q <= 1'b0;
      wr8_key_hit_q <= 1'b0;
    end else begin
      for (int b = 0; b < NumBanks; b++) begin
        wr9_patch_q[b] <= wr8_q.valid && !wr8_q.stash && (wr8_q.bank == BankW'(b))
                          && (wr8_q.set == req6_q.set[b]);
        wr8_patch_q[b] <= wr8_d.valid && !wr8_d.stash && (wr8_d.bank == BankW'(b))
                          && (req7_q.set[b] == req6_q.set[b]);
      end
      wr9_key_hit_q <= (wr8_q.entry.key == req6_q.key);
      wr8_key_hit_q <= (req7_q.key == req6_q.key);
    end
  end

  // STAGE 8: RESULT AND WRITE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_valid_o <= 1'b0;
      res_hit_o <= 1'b0;
      res_new_o <= 1'b0;
      res_fail_o <= 1'b0;
      res_index_o <= '0;
      res_forbidden_o <= 1'b0;
      wr8_q <= '0;
      wr9_q <= '0;
    end else begin
      res_valid_o <= valid7_q;
      res_hit_o <= valid7_q && hit7;
      res_new_o <= new7;
      res_fail_o <= fail7;
      res_index_o <= index7;
      res_forbidden_o <= forbidden7;
      wr8_q <= wr8_d;
      wr9_q <= wr8_q;
    end
  end

  // The chosen row is muxed after the register to keep the choice short. The
  // rows load on every lookup, because the write enable comes too late to
  // gate them.
  always_ff @(posedge clk_i) begin
    if (valid7_q) begin
      rows8_q <= row7;
    end
  end

  // The macros and the row mux take bank, set and way from a copy of the
  // write register that loads only with a write. Their pin load then stays
  // off the patch compares at stage 7, and the copy is never merged with wr8_q.
  always_ff @(posedge clk_i) begin
    if (wr8_d.valid) begin
      wr_bank8_q <= wr8_d.bank;
      wr_set8_q  <= wr8_d.set;
      wr_way8_q  <= wr8_d.way;
    end
  end

  // WRITE MASK
  // Each bank decodes the write way from stage 7 into a mask register of its
  // own, so no mask net reaches the macros of another bank. The bank term
  // keeps the four copies apart in synthesis, and the mask matters only while
  // the bank's write enable is set.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_way_mask8_q <= '0;
    end else begin
      for (int b = 0; b < NumBanks; b++) begin
        for (int w = 0; w < NumWays; w++) begin
          wr_way_mask8_q[b][w] <= (wr8_d.bank == BankW'(b)) && (wr8_d.way == WayW'(w));
        end
      end
    end
  end

  always_comb begin
    wr_row8 = rows8_q[wr_bank8_q];
    wr_row8[wr_way8_q] = wr8_q.entry;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      stash_valid_q <= '0;
    end else if (clear_i) begin
      valid_q <= '0;
      stash_valid_q <= '0;
    end else if (wr8_q.valid) begin
      if (wr8_q.stash) begin
        stash_valid_q[wr8_q.slot] <= 1'b1;
      end else begin
        valid_q[wr8_q.bank][wr8_q.set][wr8_q.way] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr8_q.valid && wr8_q.stash) begin
      stash_q[wr8_q.slot] <= wr8_q.entry;
    end
  end

  // READ PORT
  // The read address reaches many macro pins and arrives late, so the write
  // on the read edge is registered and compared with the registered address.
  logic [TransIdxW-1:0] rd_index_q;
  logic [NumBanks-1:0] rd_wr_bank_q;
  logic [TransSetW-1:0] rd_wr_set_q;
  logic rd_fwd_q;  // from registers, not one itself
  row_t rd_row;
  entry_t rd_entry;
  logic [BankW-1:0] rd_bank_q;
  logic [TransSetW-1:0] rd_set_q;
  logic [WayW-1:0] rd_way_q;
  logic [SlotW-1:0] rd_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_index_q   <= '0;
      rd_wr_bank_q <= '0;
      rd_wr_set_q  <= '0;
    end else if (rd_en_i) begin
      rd_index_q   <= rd_index_i;
      rd_wr_bank_q <= main_we;
      rd_wr_set_q  <= wr8_q.set;
    end
  end

  assign rd_bank_q = rd_index_q[TransIdxW-2-:BankW];
  assign rd_set_q  = rd_index_q[WayW+:TransSetW];
  assign rd_way_q  = rd_index_q[WayW-1:0];
  assign rd_slot_q = rd_index_q[SlotW-1:0];
  assign rd_fwd_q  = !rd_index_q[TransIdxW-1] && rd_wr_bank_q[rd_bank_q] && (rd_wr_set_q == rd_set_q);

  // The copy row is fetched before the valid bit is sampled, so a row being
  // written on the read edge is taken from the write itself.
  always_comb begin
    rd_row = rd_fwd_q ? fwd_row6_q : row_t'(copy_rdata[rd_bank_q]);
    if (rd_index_q[TransIdxW-1]) begin
      rd_entry   = stash_q[rd_slot_q];
      rd_valid_o = stash_valid_q[rd_slot_q] && (rd_index_q[TransIdxW-2:SlotW] == '0);
    end else begin
      rd_entry   = rd_row[rd_way_q];
      rd_valid_o = valid_q[rd_bank_q][rd_set_q][rd_way_q];
    end
    rd_key_o   = rd_entry.key;
    rd_flags_o = {rd_entry.forbidden, rd_entry.required};
  end

  // ASSERTIONS
  `GZ_ASSERT(a_pick_onehot, valid7_q |-> $onehot(pick7))
  `GZ_ASSERT(a_hit_onehot, valid7_q |-> $onehot0({way_hit7, stash_hit7}))
  `GZ_ASSERT(
      a_insert_free,
      wr8_q.valid && res_new_o && !wr8_q.stash |-> !valid_q[wr8_q.bank][wr8_q.set][wr8_q.way])
  `GZ_ASSERT(a_stash_free, wr8_q.valid && res_new_o && wr8_q.stash |-> !stash_valid_q[wr8_q.slot])
  `GZ_ASSERT(a_result_mutex, res_valid_o |-> $onehot({res_hit_o, res_new_o, res_fail_o}))
  `GZ_ASSERT_MUTEX(a_clear_lookup, clear_i, lookup_i || valid6_q || valid7_q || res_valid_o)
  `GZ_ASSERT_KNOWN_IF(a_key_known, key_i, lookup_i)
  `GZ_ASSERT_KNOWN_IF(a_hit_known, {way_hit7, stash_hit7}, valid7_q)
  for (genvar b = 0; b < NumBanks; b++) begin : g_mask_check
    `GZ_ASSERT(a_wr_mask, main_we[b] |-> (wr_way_mask8_q[b] == (NumWays'(1) << wr_way8_q)))
  end
  `GZ_ASSERT(
      a_wr_copy,
      wr8_q.valid |-> ({wr_bank8_q, wr_set8_q, wr_way8_q} == {wr8_q.bank, wr8_q.set, wr8_q.way}))

endmodule
