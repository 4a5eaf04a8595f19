// Token pool: four-token chunks in eight banks, next links and the allocation counter.
module gz_match_pool
  import gz_pkg::*;
  import gz_match_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                clear_i,
    // allocation
    input  logic                                alloc_i,
    input  logic         [  CntW-1:0]           alloc_chunks_i,
    output logic         [ChunkW-1:0]           head_o,
    output logic         [  ChunkW:0]           free_o,
    // table read, held until ack
    input  logic                                rd_req_i,
    input  logic         [ChunkW-1:0]           rd_index_i,
    output logic                                rd_ack_o,
    output chunk_entry_t                        rd_data_o,
    // engine
    input  logic                                eng_req_i,
    input  logic                                eng_we_i,
    input  logic         [ChunkW-1:0]           eng_chunk_i,
    input  logic         [       3:0][TokW-1:0] eng_tokens_i,
    input  logic         [ChunkW-1:0]           eng_next_i,
    output logic                                eng_gnt_o,
    output logic         [       3:0][TokW-1:0] eng_tokens_o     // cycle after a granted read
);

  `include "gz_assert.svh"

  localparam int unsigned Banks = 8;
  localparam int unsigned BankDepth = PoolChunks / Banks;
  localparam int unsigned LinkW = 16;
  localparam int unsigned LinkWords = PoolChunks / 4;

  // ALLOCATION
  logic [ChunkW:0] next_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_q <= '0;
    end else if (clear_i) begin
      next_q <= '0;
    end else if (alloc_i) begin
      next_q <= next_q + (ChunkW + 1)'(alloc_chunks_i);
    end
  end

  assign head_o = next_q[ChunkW-1:0];
  assign free_o = (ChunkW + 1)'(PoolChunks) - next_q;

  // PORT ARBITRATION
  // An engine write wins, because its tokens come straight from the ring
  // read of the cycle before. A table read then goes before an engine read.
  // One access a cycle also keeps a link read away from a link write.
  logic tbl_fire;
  logic tbl_pend_q;
  logic eng_fire;
  logic [ChunkW-1:0] addr;
  logic we;
  logic [2:0] bank_q;

  assign tbl_fire = rd_req_i && !tbl_pend_q && !(eng_req_i && eng_we_i);
  assign eng_gnt_o = !tbl_fire;
  assign eng_fire = eng_req_i && eng_gnt_o;
  assign addr = tbl_fire ? rd_index_i : eng_chunk_i;
  assign we = eng_fire && eng_we_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tbl_pend_q <= 1'b0;
      bank_q <= '0;
    end else begin
      tbl_pend_q <= tbl_fire;
      if (tbl_fire || (eng_fire && !eng_we_i)) begin
        bank_q <= addr[ChunkW-1:ChunkW-3];
      end
    end
  end

  // CHUNK BANKS
  logic [Banks-1:0][4*TokW-1:0] bank_rdata;
  logic [4*TokW-1:0] chunk_rdata;

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    logic req;
    assign req = (tbl_fire || eng_fire) && (addr[ChunkW-1:ChunkW-3] == 3'(b));
    gz_ram_1p #(
        .Depth(BankDepth),
        .Width(4 * TokW)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (req),
        .we_i   (we),
        .addr_i (addr[ChunkW-4:0]),
        .wdata_i(eng_tokens_i),
        .rdata_o(bank_rdata[b])
    );
  end

  assign chunk_rdata  = bank_rdata[bank_q];
  assign eng_tokens_o = chunk_rdata;

  // NEXT LINKS
  logic [4*LinkW-1:0] link_wdata;
  logic [4*LinkW-1:0] link_wmask;
  logic [4*LinkW-1:0] link_rdata;
  logic [1:0] link_slot_q;

  always_comb begin
    link_wdata = '0;
    link_wmask = '0;
    link_wdata[eng_chunk_i[1:0]*LinkW+:LinkW] = LinkW'(eng_next_i);
    link_wmask[eng_chunk_i[1:0]*LinkW+:LinkW] = '1;
  end

  gz_rf_1r1w #(
      .Depth(LinkWords),
      .Width(4 * LinkW)
  ) u_links (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (tbl_fire),
      .raddr_i(rd_index_i[ChunkW-1:2]),
      .rdata_o(link_rdata),
      .we_i   (we),
      .waddr_i(eng_chunk_i[ChunkW-1:2]),
      .wdata_i(link_wdata),
      .wmask_i(link_wmask)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_slot_q <= '0;
    end else if (tbl_fire) begin
      link_slot_q <= rd_index_i[1:0];
    end
  end

  assign rd_ack_o = tbl_pend_q;
  assign rd_data_o.tokens = chunk_rdata;
  assign rd_data_o.next = link_rdata[link_slot_q*LinkW+:ChunkW];

  // ASSERTIONS
  `GZ_ASSERT(a_alloc_fits, alloc_i |-> ((ChunkW + 1)'(alloc_chunks_i) <= free_o))
  `GZ_ASSERT(a_req_held, rd_req_i && !rd_ack_o |=> rd_req_i)
  `GZ_ASSERT_KNOWN_IF(a_addr_known, addr, tbl_fire || eng_fire)

endmodule
