// Event FIFO in four banks: up to four records written and one read an edge.
module gz_lat_evfifo
  import gz_lat_pkg::*;
#(
    localparam int unsigned CountW = $clog2(NumRec + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [NumRec-1:0] wr_valid_i,  // in channel order
    input logic [NumRec-1:0][RecW-1:0] wr_data_i,
    output logic [CountW-1:0] wr_drops_o,  // records of this edge that found no room
    input logic stream_en_i,
    output logic rec_valid_o,
    input logic rec_ready_i,
    output logic [RecW-1:0] rec_data_o,
    output logic stream_busy_o,
    input logic evt_pop_i,
    output logic [EvtLevelW-1:0] evt_level_o,
    output logic [RecW-1:0] evt_data_o,
    output logic evt_valid_o
);

  `include "gz_assert.svh"

  localparam int unsigned Banks = NumRec;
  localparam int unsigned BankDepth = EvtDepth / Banks;
  localparam int unsigned PosW = $clog2(EvtDepth);
  localparam int unsigned BankW = $clog2(Banks);
  localparam int unsigned RowW = PosW - BankW;
  localparam logic [EvtLevelW-1:0] LevelFull = EvtLevelW'(EvtDepth);

  // POINTERS
  // A position holds one record; its bank is the low bits, its row the rest.
  // The oldest record is at head_q, records are written from wptr_q, and the
  // stream reads ahead of head_q by the records it has taken out.
  logic [     PosW-1:0]            wptr_q;
  logic [     PosW-1:0]            head_q;
  logic [EvtLevelW-1:0]            level_q;

  // WRITE ORDER
  logic [   NumRec-1:0][BankW-1:0] rank;
  logic [   CountW-1:0]            total;
  logic [EvtLevelW-1:0]            room;
  logic [   CountW-1:0]            room_small;
  logic [   CountW-1:0]            written;
  logic [   NumRec-1:0]            keep;

  always_comb begin
    logic [BankW-1:0] count;
    count = '0;
    for (int j = 0; j < NumRec; j++) begin
      rank[j] = count;
      count += BankW'(wr_valid_i[j]);
    end
  end

  assign total = CountW'(rank[NumRec-1]) + CountW'(wr_valid_i[NumRec-1]);
  assign room = LevelFull - level_q;
  assign room_small = (room >= EvtLevelW'(NumRec)) ? CountW'(NumRec) : CountW'(room);
  assign written = (total < room_small) ? total : room_small;
  assign wr_drops_o = total - written;

  for (genvar j = 0; j < NumRec; j++) begin : g_keep
    assign keep[j] = wr_valid_i[j] && (CountW'(rank[j]) < room_small);
  end

  // BANK WRITES
  // Bank b takes the record whose rank puts it at the first position of the
  // edge that falls in bank b.
  logic [Banks-1:0]           bank_we;
  logic [Banks-1:0][RowW-1:0] bank_waddr;
  logic [Banks-1:0][RecW-1:0] bank_wdata;
  logic [Banks-1:0]           bank_wraps;  // bank below wptr_q in its row, so written one row on

  assign bank_wraps = ~({Banks{1'b1}} << wptr_q[BankW-1:0]);

  for (genvar b = 0; b < Banks; b++) begin : g_bank_wr
    logic [BankW-1:0] offset;

    assign offset = BankW'(b) - wptr_q[BankW-1:0];
    assign bank_waddr[b] = wptr_q[PosW-1:BankW] + RowW'(bank_wraps[b]);

    always_comb begin
      bank_we[b]    = 1'b0;
      bank_wdata[b] = wr_data_i[0];
      for (int j = 0; j < NumRec; j++) begin
        if (keep[j] && rank[j] == offset) begin
          bank_we[b]    = 1'b1;
          bank_wdata[b] = wr_data_i[j];
        end
      end
    end
  end

  // STREAM READ AHEAD
  // Up to two records wait outside the banks, one presented and one behind
  // it, so that the stream can take a record on every edge.
  logic                 beat;
  logic                 out_valid_q;
  logic [     RecW-1:0] out_data_q;
  logic                 skid_valid_q;
  logic [     RecW-1:0] skid_data_q;
  logic                 fetch_q;  // stream read issued in the cycle before
  logic [          1:0] outside;  // records read from the banks, not yet consumed
  logic [          1:0] held;
  logic [EvtLevelW-1:0] unread;
  logic                 fetch;
  logic [     PosW-1:0] fetch_pos;

  assign beat = out_valid_q && rec_ready_i;
  assign outside = 2'(out_valid_q) + 2'(skid_valid_q) + 2'(fetch_q);
  assign held = outside - 2'(beat);
  assign unread = level_q - EvtLevelW'(outside);
  assign fetch = stream_en_i && (unread != '0) && (held < 2'd2);
  assign fetch_pos = head_q + PosW'(outside);

  // BANK READ
  logic                       re;
  logic [ PosW-1:0]           read_pos;
  logic [Banks-1:0]           bank_re;
  logic [Banks-1:0][RecW-1:0] bank_rdata;
  logic [BankW-1:0]           read_bank_q;
  logic [ RecW-1:0]           read_data;
  logic                       pop_q;

  assign re = fetch || evt_pop_i;
  assign read_pos = evt_pop_i ? head_q : fetch_pos;

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    assign bank_re[b] = re && (read_pos[BankW-1:0] == BankW'(b));

    gz_rf_1r1w #(
        .Depth(BankDepth),
        .Width(RecW)
    ) u_bank (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .re_i   (bank_re[b]),
        .raddr_i(read_pos[PosW-1:BankW]),
        .rdata_o(bank_rdata[b]),
        .we_i   (bank_we[b]),
        .waddr_i(bank_waddr[b]),
        .wdata_i(bank_wdata[b]),
        .wmask_i({RecW{1'b1}})
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_bank_q <= '0;
      fetch_q     <= 1'b0;
      pop_q       <= 1'b0;
    end else begin
      if (re) begin
        read_bank_q <= read_pos[BankW-1:0];
      end
      fetch_q <= fetch;
      pop_q   <= evt_pop_i;
    end
  end

  assign read_data = bank_rdata[read_bank_q];

  // STREAM OUTPUT
  // With stream_en_i clear, a record that arrives from the banks or waits
  // behind a record taken by the stream is dropped and read again later. It
  // is still counted in the level, and its position stays unwritten.
  logic            out_valid_d;
  logic [RecW-1:0] out_data_d;
  logic            skid_valid_d;
  logic [RecW-1:0] skid_data_d;

  always_comb begin
    out_valid_d  = out_valid_q;
    out_data_d   = out_data_q;
    skid_valid_d = skid_valid_q;
    skid_data_d  = skid_data_q;
    if (beat) begin
      out_valid_d  = skid_valid_q && stream_en_i;
      out_data_d   = skid_data_q;
      skid_valid_d = 1'b0;
    end
    if (fetch_q && stream_en_i) begin
      if (!out_valid_d) begin
        out_valid_d = 1'b1;
        out_data_d  = read_data;
      end else begin
        skid_valid_d = 1'b1;
        skid_data_d  = read_data;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
    end else begin
      out_valid_q  <= out_valid_d;
      skid_valid_q <= skid_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    out_data_q  <= out_data_d;
    skid_data_q <= skid_data_d;
  end

  assign rec_valid_o = out_valid_q;
  assign rec_data_o = out_data_q;
  assign stream_busy_o = out_valid_q;

  // POP RESULT
  logic            evt_valid_q;
  logic [RecW-1:0] evt_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_valid_q <= 1'b0;
      evt_data_q  <= '0;
    end else if (evt_pop_i) begin
      evt_valid_q <= 1'b0;
    end else if (pop_q) begin
      evt_valid_q <= 1'b1;
      evt_data_q  <= read_data;
    end
  end

  assign evt_valid_o = evt_valid_q;
  assign evt_data_o  = evt_data_q;

  // LEVEL
  logic consumed;

  assign consumed = beat || evt_pop_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wptr_q  <= '0;
      head_q  <= '0;
      level_q <= '0;
    end else begin
      wptr_q  <= wptr_q + PosW'(written);
      head_q  <= head_q + PosW'(consumed);
      level_q <= level_q + EvtLevelW'(written) - EvtLevelW'(consumed);
    end
  end

  assign evt_level_o = level_q;

  // ASSERTIONS
  `GZ_ASSERT_INIT(a_banks, Banks * BankDepth == EvtDepth && (1 << BankW) == Banks)
  `GZ_ASSERT_INIT(a_level_width, EvtLevelW == PosW + 1)

  // occupancy
  `GZ_ASSERT(a_level_range, level_q <= LevelFull)
  `GZ_ASSERT(a_ptr_level, wptr_q - head_q == level_q[PosW-1:0])
  `GZ_ASSERT(a_written_room, EvtLevelW'(written) <= room)
  `GZ_ASSERT(a_drops_only_full, wr_drops_o != '0 |-> EvtLevelW'(written) == room)
  for (genvar b = 0; b < Banks; b++) begin : g_write_checks
    logic [PosW-1:0] pos;
    assign pos = {bank_waddr[b], BankW'(b)};
    `GZ_ASSERT(a_no_overwrite, bank_we[b] |-> {1'b0, pos - head_q} >= level_q)
    `GZ_ASSERT(a_no_read_collision,
               bank_we[b] && bank_re[b] |-> bank_waddr[b] != read_pos[PosW-1:BankW])
  end

  // reads
  `GZ_ASSERT(a_fetch_held, fetch |-> unread != '0)
  `GZ_ASSERT(a_outside_level, EvtLevelW'(outside) <= level_q)
  `GZ_ASSERT(a_skid_behind_out, skid_valid_q |-> out_valid_q)
  `GZ_ASSERT(a_held_room, !(out_valid_q && skid_valid_q && fetch_q && !beat && stream_en_i))
  `GZ_ASSERT_KNOWN_IF(a_read_known, read_data, fetch_q && stream_en_i || pop_q)

  // pop
  `GZ_ASSERT(a_pop_rules, evt_pop_i |-> !stream_en_i && !out_valid_q && level_q != '0)
  `GZ_ASSERT_MUTEX(a_pop_or_fetch, evt_pop_i, fetch)
  `GZ_ASSERT(a_pop_data, pop_q && !evt_pop_i |=> evt_valid_o)
  `GZ_ASSERT(a_pop_spacing, evt_pop_i |=> !evt_pop_i)  // the data of a pop lands a cycle later

  // stream handshake
  `GZ_ASSERT(a_rec_hold, rec_valid_o && !rec_ready_i |=> rec_valid_o && $stable(rec_data_o))
  `GZ_ASSERT(a_rec_start, $rose(rec_valid_o) |-> $past(stream_en_i))
  `GZ_ASSERT_KNOWN_IF(a_rec_known, rec_data_o, rec_valid_o)
  `GZ_ASSERT_KNOWN_IF(a_valid_known, {rec_valid_o, evt_valid_o, level_q}, 1'b1)

  `GZ_COVER(c_four_writes, written == CountW'(NumRec))
  `GZ_COVER(c_drop_partial, wr_drops_o != '0 && written != '0)
  `GZ_COVER(c_full_pop, level_q == LevelFull && evt_pop_i && total != '0)
  `GZ_COVER(c_skid, skid_valid_q)
  `GZ_COVER(c_stream_flush, (skid_valid_q || fetch_q) && !stream_en_i)

endmodule
