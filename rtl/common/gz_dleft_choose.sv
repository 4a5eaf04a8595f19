// D-left bank and way choice: fewest valid entries, lowest bank on a tie, lowest free way.
module gz_dleft_choose #(
    parameter int unsigned NumBanks = 4,
    parameter int unsigned NumWays = 4,
    localparam int unsigned BankW = (NumBanks > 1) ? $clog2(NumBanks) : 1,
    localparam int unsigned WayW = (NumWays > 1) ? $clog2(NumWays) : 1
) (
    input  logic [NumBanks-1:0][NumWays-1:0] occupied_i,  // candidate set occupancy per bank
    output logic                             full_o,      // every candidate set is full
    output logic [   BankW-1:0]              bank_o,
    output logic [    WayW-1:0]              way_o
);

  localparam int unsigned FillW = $clog2(NumWays + 1);

  logic [NumBanks-1:0][FillW-1:0] fill;
  logic [FillW-1:0] best_fill;
  logic [NumWays-1:0] free_ways;

  // FILL PER BANK
  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      fill[b] = '0;
      for (int w = 0; w < NumWays; w++) begin
        fill[b] = fill[b] + FillW'(occupied_i[b][w]);
      end
    end
  end

  // LEAST FILLED BANK
  always_comb begin
    bank_o = '0;
    best_fill = fill[0];
    for (int b = 1; b < NumBanks; b++) begin
      if (fill[b] < best_fill) begin
        bank_o = BankW'(b);
        best_fill = fill[b];
      end
    end
  end

  assign full_o = (best_fill == FillW'(NumWays));

  // LOWEST FREE WAY
  assign free_ways = ~occupied_i[bank_o];

  always_comb begin
    way_o = '0;
    for (int w = NumWays - 1; w >= 0; w--) begin
      if (free_ways[w]) begin
        way_o = WayW'(w);
      end
    end
  end

endmodule
