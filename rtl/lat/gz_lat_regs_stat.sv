// Statistics, block counter and timestamp words, with the LO/HI holding register.
module gz_lat_regs_stat
  import gz_lat_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // read access
    input  reg_addr_t        addr_i,  // registered in the setup cycle
    input  logic             read_i,  // read completing at this edge
    output logic      [31:0] word_o,  // zero outside these registers

    // counters
    input lat_stat_t      [Classes-1:0] class_stat_i,
    input lat_stat_t                    total_stat_i,
    input lat_block_cnt_t               block_cnt_i,
    input logic           [   CntW-1:0] evt_drops_i,
    input logic           [   CntW-1:0] trig_merges_i,
    input logic           [    TsW-1:0] now_i
);

  `include "gz_assert.svh"

  localparam int unsigned WordW = 32;

  typedef logic [WordW-1:0] word_t;

  // word indexes inside a statistics block and the counter block
  localparam logic [3:0] WordComplLo = 4'(StatComplLo / 4);
  localparam logic [3:0] WordComplHi = 4'(StatComplHi / 4);
  localparam logic [3:0] WordSumLo = 4'(StatSumLo / 4);
  localparam logic [3:0] WordSumHi = 4'(StatSumHi / 4);
  localparam logic [3:0] WordMin = 4'(StatMin / 4);
  localparam logic [3:0] WordMax = 4'(StatMax / 4);
  localparam logic [3:0] WordErrors = 4'(StatErrors / 4);
  localparam logic [3:0] WordRetries = 4'(StatRetries / 4);
  localparam logic [3:0] WordAbandoned = 4'(StatAbandoned / 4);
  localparam logic [3:0] WordReqLo = 4'(StatReqLo / 4);
  localparam logic [3:0] WordReqHi = 4'(StatReqHi / 4);
  localparam logic [3:0] WordOutstanding = 4'(StatOutstanding / 4);
  localparam logic [3:0] WordHwm = 4'(StatHwm / 4);
  localparam logic [3:0] WordTsLo = RegTimestampLo[5:2];
  localparam logic [3:0] WordTsHi = RegTimestampHi[5:2];

  // ADDRESS DECODE
  // The address comes from a flop, so the block and word indexes are plain
  // address bits and the wide multiplexer below starts at the clock edge.
  logic              class_sel;
  logic              total_sel;
  logic              cnt_sel;
  logic [ClassW-1:0] cls;
  logic [       3:0] word;

  assign class_sel = addr_i >= RegClassStat0 && addr_i < RegTotalStat;
  assign total_sel = addr_i >= RegTotalStat && addr_i < RegUntracked;
  assign cnt_sel = addr_i >= RegUntracked && addr_i <= RegTimestampHi;
  assign cls = addr_i[8:6];
  assign word = addr_i[5:2];

  // STATISTICS BLOCK
  lat_stat_t stat;

  assign stat = total_sel ? total_stat_i : class_stat_i[cls];

  // HOLDING REGISTER
  // A LO read loads the matching HI word, and every HI word reads the register.
  word_t hold_q;
  word_t hold_d;
  logic  hold_load;
  logic  hold_read;

  always_comb begin
    hold_d = '0;
    hold_load = 1'b0;
    hold_read = 1'b0;
    if (class_sel || total_sel) begin
      case (word)
        WordComplLo: begin
          hold_d = WordW'(stat.compl[BigW-1:WordW]);
          hold_load = 1'b1;
        end
        WordSumLo: begin
          hold_d = stat.lat_sum[SumW-1:WordW];
          hold_load = 1'b1;
        end
        WordReqLo: begin
          hold_d = WordW'(stat.requests[BigW-1:WordW]);
          hold_load = 1'b1;
        end
        WordComplHi, WordSumHi, WordReqHi: hold_read = 1'b1;
        default: ;
      endcase
    end else if (cnt_sel) begin
      hold_d = now_i[TsW-1:WordW];
      hold_load = word == WordTsLo;
      hold_read = word == WordTsHi;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= '0;
    end else if (read_i && hold_load) begin
      hold_q <= hold_d;
    end
  end

  // READ
  word_t stat_word;
  word_t cnt_word;

  always_comb begin
    case (word)
      WordComplLo:     stat_word = stat.compl[WordW-1:0];
      WordSumLo:       stat_word = stat.lat_sum[WordW-1:0];
      WordMin:         stat_word = stat.lat_min;
      WordMax:         stat_word = stat.lat_max;
      WordErrors:      stat_word = stat.errors;
      WordRetries:     stat_word = stat.retries;
      WordAbandoned:   stat_word = stat.abandoned;
      WordReqLo:       stat_word = stat.requests[WordW-1:0];
      WordOutstanding: stat_word = WordW'(stat.outstanding);
      WordHwm:         stat_word = WordW'(stat.hwm);
      default:         stat_word = '0;
    endcase
  end

  always_comb begin
    case (word)
      4'd0:     cnt_word = block_cnt_i.untracked;
      4'd1:     cnt_word = block_cnt_i.duplicates;
      4'd2:     cnt_word = block_cnt_i.orphans;
      4'd3:     cnt_word = block_cnt_i.stale;
      4'd4:     cnt_word = block_cnt_i.unmatched;
      4'd5:     cnt_word = block_cnt_i.timeouts;
      4'd6:     cnt_word = evt_drops_i;
      4'd7:     cnt_word = trig_merges_i;
      WordTsLo: cnt_word = now_i[WordW-1:0];
      default:  cnt_word = '0;
    endcase
  end

  always_comb begin
    word_o = '0;
    if (hold_read) begin
      word_o = hold_q;
    end else if (class_sel || total_sel) begin
      word_o = stat_word;
    end else if (cnt_sel) begin
      word_o = cnt_word;
    end
  end

  // ASSERTIONS
  `GZ_ASSERT_INIT(
      a_counter_offsets,
      RegUntracked + 12'h1C == RegTrigMerged && RegTimestampHi == RegTimestampLo + 12'h4)
  `GZ_ASSERT_KNOWN_IF(a_word_known, word_o, read_i)
  `GZ_ASSERT_KNOWN_IF(a_hold_known, hold_d, read_i && hold_load)

  `GZ_COVER(c_hold_load, read_i && hold_load)
  `GZ_COVER(c_hold_read, read_i && hold_read)

endmodule
