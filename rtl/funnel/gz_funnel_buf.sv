// Trace buffer: two banks of one-port RAM, writes one a cycle, reads in the free bank.
module gz_funnel_buf
  import gz_funnel_pkg::*;
#(
    parameter int unsigned Entries = 4096,
    localparam int unsigned AddrW = $clog2(Entries)
) (
    input  logic             clk_i,
    input  logic             rst_ni,

    input  logic             wr_valid_i,
    input  logic [AddrW-1:0] wr_addr_i,
    input  entry_t           wr_entry_i,

    input  logic             rd_req_i,
    input  logic [AddrW-1:0] rd_addr_i,
    output logic             rd_load_o,
    output logic             rd_done_o,
    output entry_t           hold_o
);

  `include "gz_assert.svh"

  localparam int unsigned Banks = 2;
  localparam int unsigned BankDepth = Entries / Banks;
  localparam int unsigned RowW = AddrW - 1;

  // READ REQUEST
  // A read waits in rd_pend_q while the write of this cycle holds its bank.
  // Writes alternate between the banks, so the wait is one cycle at most.
  logic             rd_pend_q;
  logic [AddrW-1:0] rd_addr_q;
  logic             rd_issue;
  logic             rd_blocked;

  assign rd_blocked = wr_valid_i && (wr_addr_i[0] == rd_addr_q[0]);
  assign rd_issue = rd_pend_q && !rd_blocked;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_pend_q <= 1'b0;
    end else if (rd_req_i) begin
      rd_pend_q <= 1'b1;
    end else if (rd_issue) begin
      rd_pend_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_addr_q <= '0;
    end else if (rd_req_i) begin
      rd_addr_q <= rd_addr_i;
    end
  end

  // BANKS
  logic [Banks-1:0]             bank_we;
  logic [Banks-1:0]             bank_re;
  logic [Banks-1:0][EntryW-1:0] bank_rdata;

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    logic [RowW-1:0] row;

    assign bank_we[b] = wr_valid_i && (wr_addr_i[0] == 1'(b));
    assign bank_re[b] = rd_pend_q && (rd_addr_q[0] == 1'(b)) && !bank_we[b];
    assign row = bank_we[b] ? wr_addr_i[AddrW-1:1] : rd_addr_q[AddrW-1:1];

    gz_ram_1p #(
        .Depth(BankDepth),
        .Width(EntryW)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (bank_we[b] || bank_re[b]),
        .we_i   (bank_we[b]),
        .addr_i (row),
        .wdata_i(wr_entry_i),
        .rdata_o(bank_rdata[b])
    );
  end

  // LOAD AND DONE
  // The request register holds its address until the next fetch, which
  // comes after rd_done_o, so it also selects the bank at the load.
  logic   rd_load_q;
  logic   rd_done_q;
  entry_t hold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_load_q <= 1'b0;
      rd_done_q <= 1'b0;
    end else begin
      rd_load_q <= rd_issue;
      rd_done_q <= rd_load_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= '0;
    end else if (rd_load_q) begin
      hold_q <= bank_rdata[rd_addr_q[0]];
    end
  end

  assign rd_load_o = rd_load_q;
  assign rd_done_o = rd_done_q;
  assign hold_o = hold_q;

  // ASSERTIONS
  `GZ_ASSERT_INIT(a_banks, BankDepth * Banks == Entries && (1 << AddrW) == Entries)
  `GZ_ASSERT_INIT(a_entry_width, $bits(entry_t) == EntryW)

  // writes
  `GZ_ASSERT(a_write_banks_alternate,
             wr_valid_i |=> !(wr_valid_i && wr_addr_i[0] == $past(wr_addr_i[0])))
  `GZ_ASSERT_KNOWN_IF(a_write_known, {wr_addr_i, wr_entry_i}, wr_valid_i)
  `GZ_ASSERT_KNOWN_IF(a_control_known, {wr_valid_i, rd_req_i, rd_pend_q, rd_load_q, rd_done_q},
                      1'b1)

  // reads
  `GZ_ASSERT(a_one_read, rd_req_i |-> !rd_pend_q && !rd_load_q && !rd_done_q)
  `GZ_ASSERT_KNOWN_IF(a_read_addr_known, rd_addr_i, rd_req_i)
  `GZ_ASSERT(a_read_waits_once, rd_pend_q && !rd_issue |=> rd_issue)
  `GZ_ASSERT(a_load_latency, rd_req_i |-> ##[2:3] rd_load_o)
  `GZ_ASSERT(a_load_after_issue, rd_load_o |-> $past(rd_issue))
  `GZ_ASSERT(a_done_after_load, rd_done_o == $past(rd_load_o))
  `GZ_ASSERT(a_read_write_bank, (bank_we & bank_re) == '0)
  `GZ_ASSERT_KNOWN_IF(a_rdata_known, bank_rdata[rd_addr_q[0]], rd_load_q)
  `GZ_ASSERT(a_hold_stable, !rd_load_o |=> $stable(hold_o))

  `GZ_COVER(c_read_waits, rd_pend_q && rd_blocked)
  `GZ_COVER(c_read_beside_write, rd_issue && wr_valid_i)

endmodule
