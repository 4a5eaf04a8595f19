// Latency histogram of one response channel: saturating bin counts with a read copy.
module gz_lat_hist
  import gz_lat_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                clear_i,
    input  logic                inc_valid_i,  // one increment a cycle, any bin
    input  logic [HistIdxW-1:0] inc_idx_i,
    input  logic                rd_i,
    input  logic [HistIdxW-1:0] rd_idx_i,
    output logic [    CntW-1:0] rd_data_o     // the cycle after rd_i
);

  `include "gz_assert.svh"

  localparam int unsigned Words = Classes * Bins;

  typedef struct packed {
    logic                valid;
    logic [HistIdxW-1:0] idx;
    logic [CntW-1:0]     value;
  } bin_wr_t;

  function automatic logic [CntW-1:0] sat_inc(input logic [CntW-1:0] value);
    logic [CntW:0] sum;
    sum = {1'b0, value} + (CntW + 1)'(1);
    return sum[CntW] ? CntMax : sum[CntW-1:0];
  endfunction

  // BIN VALID FLAGS
  // A bin that was not written since the last CLEAR reads as zero, so CLEAR
  // needs no sweep of the RAMs.
  logic [   Words-1:0] bin_valid_q;
  logic                we;
  logic [HistIdxW-1:0] waddr;
  logic [    CntW-1:0] wdata;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bin_valid_q <= '0;
    end else if (clear_i) begin
      bin_valid_q <= '0;
    end else if (we) begin
      bin_valid_q[waddr] <= 1'b1;
    end
  end

  // STAGE 0: COUNT READ
  logic [CntW-1:0] rmw_rdata;
  logic            inc_take;

  assign inc_take = inc_valid_i && !clear_i;

  gz_rf_1r1w #(
      .Depth(Words),
      .Width(CntW)
  ) u_rmw_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (inc_valid_i),
      .raddr_i(inc_idx_i),
      .rdata_o(rmw_rdata),
      .we_i   (we),
      .waddr_i(waddr),
      .wdata_i(wdata),
      .wmask_i(CntMax)
  );

  // STAGE 1: COUNT DATA
  logic                s1_valid_q;
  logic [HistIdxW-1:0] s1_idx_q;
  logic                s1_bin_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q     <= 1'b0;
      s1_idx_q       <= '0;
      s1_bin_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= inc_take;
      if (inc_take) begin
        s1_idx_q       <= inc_idx_i;
        s1_bin_valid_q <= bin_valid_q[inc_idx_i];
      end
    end
  end

  // STAGE 2: MERGE AND WRITE
  // The read of stage 0 missed the writes of the two increments ahead of it,
  // one of which landed at the read edge itself, so the newest of the two
  // landed writes wins over the RAM data.
  logic                   s2_valid_q;
  logic    [HistIdxW-1:0] s2_idx_q;
  logic                   s2_bin_valid_q;
  logic    [    CntW-1:0] s2_rdata_q;
  bin_wr_t                wr1_q;  // write at the last edge
  bin_wr_t                wr2_q;  // write at the edge before
  logic    [    CntW-1:0] base;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q     <= 1'b0;
      s2_idx_q       <= '0;
      s2_bin_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q && !clear_i;
      if (s1_valid_q) begin
        s2_idx_q       <= s1_idx_q;
        s2_bin_valid_q <= s1_bin_valid_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_rdata_q <= rmw_rdata;
    end
  end

  always_comb begin
    if (wr1_q.valid && (wr1_q.idx == s2_idx_q)) begin
      base = wr1_q.value;
    end else if (wr2_q.valid && (wr2_q.idx == s2_idx_q)) begin
      base = wr2_q.value;
    end else if (s2_bin_valid_q) begin
      base = s2_rdata_q;
    end else begin
      base = '0;
    end
  end

  assign we    = s2_valid_q && !clear_i;
  assign waddr = s2_idx_q;
  assign wdata = sat_inc(base);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr1_q <= '0;
      wr2_q <= '0;
    end else if (clear_i) begin
      wr1_q <= '0;
      wr2_q <= '0;
    end else begin
      wr1_q.valid <= we;
      wr2_q       <= wr1_q;
      if (we) begin
        wr1_q.idx   <= waddr;
        wr1_q.value <= wdata;
      end
    end
  end

  // READ COPY
  // Written with the counts, read only by the register file. A write at the
  // read edge to the read bin is taken from the write port, even when a CLEAR
  // at that edge drops it, so a read returns the bins as they stood before.
  logic [CntW-1:0] rd_ram_data;
  logic            rd_q;
  logic            rd_bin_valid_q;
  logic            rd_bypass_q;
  logic [CntW-1:0] rd_bypass_data_q;

  gz_rf_1r1w #(
      .Depth(Words),
      .Width(CntW)
  ) u_read_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (rd_i),
      .raddr_i(rd_idx_i),
      .rdata_o(rd_ram_data),
      .we_i   (we),
      .waddr_i(waddr),
      .wdata_i(wdata),
      .wmask_i(CntMax)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_q           <= 1'b0;
      rd_bin_valid_q <= 1'b0;
      rd_bypass_q    <= 1'b0;
    end else begin
      rd_q <= rd_i;
      if (rd_i) begin
        rd_bin_valid_q <= bin_valid_q[rd_idx_i];
        rd_bypass_q    <= s2_valid_q && (waddr == rd_idx_i);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_i) begin
      rd_bypass_data_q <= wdata;
    end
  end

  always_comb begin
    if (rd_bypass_q) begin
      rd_data_o = rd_bypass_data_q;
    end else if (rd_bin_valid_q) begin
      rd_data_o = rd_ram_data;
    end else begin
      rd_data_o = '0;
    end
  end

  // ASSERTIONS
  `GZ_ASSERT_INIT(a_sat_inc_top, sat_inc(CntMax) == CntMax)
  `GZ_ASSERT_INIT(a_sat_inc_edge, sat_inc(CntMax - CntW'(1)) == CntMax)
  `GZ_ASSERT_INIT(a_sat_inc_zero, sat_inc('0) == CntW'(1))
  `GZ_ASSERT_KNOWN_IF(a_inc_known, inc_idx_i, inc_valid_i)
  `GZ_ASSERT_KNOWN_IF(a_rd_idx_known, rd_idx_i, rd_i)
  `GZ_ASSERT_KNOWN_IF(a_wdata_known, wdata, we)
  `GZ_ASSERT_KNOWN_IF(a_rd_data_known, rd_data_o, rd_q)
  `GZ_ASSERT(a_write_once, we |-> (wdata == base + CntW'(1)) || (base == CntMax && wdata == CntMax))
  `GZ_ASSERT(a_no_wrap, we |-> wdata != '0)
  `GZ_ASSERT(a_clear_empties, clear_i |=> (bin_valid_q == '0) && !s1_valid_q && !s2_valid_q)
  `GZ_ASSERT(a_clear_merge, clear_i |=> !wr1_q.valid && !wr2_q.valid)
  `GZ_ASSERT(a_wr_order,
             wr2_q.valid && wr1_q.valid && (wr1_q.idx == wr2_q.idx) |-> wr1_q.value == sat_inc(
             wr2_q.value))

  `GZ_COVER(c_merge_last, s2_valid_q && wr1_q.valid && (wr1_q.idx == s2_idx_q))
  `GZ_COVER(
      c_merge_before,
      s2_valid_q && wr2_q.valid && (wr2_q.idx == s2_idx_q) && !(wr1_q.valid && (wr1_q.idx == s2_idx_q)))
  `GZ_COVER(c_rd_bypass, rd_q && rd_bypass_q)
  `GZ_COVER(c_clear_busy, clear_i && s2_valid_q)

endmodule
