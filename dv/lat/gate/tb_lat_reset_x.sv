// Reset from unknown values: gz_lat's control outputs are known once reset ends.
module tb_lat_reset_x;
  import gz_lat_regmap_pkg::*;

  localparam int HalfPeriod = 5;
  localparam int PowerUpCycles = 3;
  localparam int ResetCycles = 4;
  localparam int IdleCycles = 600;  // over two scanner passes of 256 slots
  localparam int ApbLimit = 8;  // cycles to wait for pready_o
  localparam bit [11:0] RegUnlisted = 12'h034;

  logic clk;
  logic rst_n;

  logic psel, penable, pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic pready, pslverr, irq, trig, rec_valid;
  logic [31:0] prdata;
  logic [127:0] rec_data;

  int failures;
  int cycle;
  bit in_reset;

  initial clk = 1'b0;
  always #(HalfPeriod) clk = ~clk;

  // The fabric port is idle and every input is known; only the registers
  // start unknown.
  gz_lat dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .req_valid_i (1'b0),
      .req_ready_i (1'b1),
      .req_id_i    ('0),
      .req_opcode_i('0),
      .req_addr_i  ('0),
      .rsp0_valid_i(1'b0),
      .rsp0_ready_i(1'b1),
      .rsp0_id_i   ('0),
      .rsp0_kind_i ('0),
      .rsp1_valid_i(1'b0),
      .rsp1_ready_i(1'b1),
      .rsp1_id_i   ('0),
      .rsp1_kind_i ('0),
      .psel_i      (psel),
      .penable_i   (penable),
      .pwrite_i    (pwrite),
      .paddr_i     (paddr),
      .pwdata_i    (pwdata),
      .pstrb_i     (4'hF),
      .pprot_i     ('0),
      .pready_o    (pready),
      .prdata_o    (prdata),
      .pslverr_o   (pslverr),
      .irq_o       (irq),
      .rec_valid_o (rec_valid),
      .rec_ready_i (1'b1),
      .rec_data_o  (rec_data),
      .trig_o      (trig),
      .trig_ack_i  (1'b0),
      .halt_i      (1'b0)
  );

  // OUTPUT CHECK
  // Inputs change one time unit after a rising edge and the outputs are
  // sampled on the falling edge, so every cycle is seen once with settled
  // values. In reset the outputs must be low, after it they must be known.
  task automatic check_output(string name, logic value);
    if (in_reset ? value !== 1'b0 : $isunknown(value)) begin
      $display("ERROR: %s is %b in cycle %0d %s reset", name, value, cycle,
               in_reset ? "of" : "after");
      failures++;
    end
  endtask

  always @(negedge clk) begin
    if (cycle > 0) begin
      check_output("trig_o", trig);
      check_output("irq_o", irq);
      check_output("pready_o", pready);
      check_output("pslverr_o", pslverr);
      check_output("rec_valid_o", rec_valid);
    end
  end

  // CYCLES
  task automatic next_cycle();
    @(posedge clk);
    #1;
    if (cycle > 0) cycle++;
  endtask

  // APB
  task automatic transfer(bit write, bit [11:0] addr, bit [31:0] wdata, output bit [31:0] rdata,
                          output bit error);
    int waits;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = wdata;
    next_cycle();
    penable = 1'b1;
    waits   = 0;
    @(negedge clk);
    while (pready !== 1'b1 && waits < ApbLimit) begin
      next_cycle();
      waits++;
      @(negedge clk);
    end
    if (pready !== 1'b1) begin
      $display("ERROR: no pready_o for address 0x%03h", addr);
      failures++;
    end
    if (!write && $isunknown(prdata)) begin
      $display("ERROR: prdata_o is %h at the read of 0x%03h", prdata, addr);
      failures++;
    end
    rdata = prdata;
    error = pslverr === 1'b1;
    next_cycle();
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic read_expect(bit [11:0] addr, bit [31:0] expected);
    bit [31:0] data;
    bit error;
    transfer(1'b0, addr, '0, data, error);
    if (error || data !== expected) begin
      $display("ERROR: read of 0x%03h gave 0x%08h, pslverr %0b, expected 0x%08h", addr, data,
               error, expected);
      failures++;
    end
  endtask

  task automatic read_any(bit [11:0] addr);
    bit [31:0] data;
    bit error;
    transfer(1'b0, addr, '0, data, error);
    if (error) begin
      $display("ERROR: read of 0x%03h completed with pslverr_o", addr);
      failures++;
    end
  endtask

  task automatic write_word(bit [11:0] addr, bit [31:0] data, bit expect_error = 1'b0);
    bit [31:0] unused;
    bit error;
    transfer(1'b1, addr, data, unused, error);
    if (error != expect_error) begin
      $display("ERROR: write of 0x%03h gave pslverr %0b, expected %0b", addr, error, expect_error);
      failures++;
    end
  endtask

  task automatic read_error(bit [11:0] addr);
    bit [31:0] data;
    bit error;
    transfer(1'b0, addr, '0, data, error);
    if (!error) begin
      $display("ERROR: read of unlisted 0x%03h completed without pslverr_o", addr);
      failures++;
    end
  endtask

  // POWER-UP, RESET, IDLE, TRANSFERS
  initial begin
    failures = 0;
    cycle = 0;
    in_reset = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;

    // The clock runs for some cycles with reset high before it is applied.
    rst_n = 1'b1;
    repeat (PowerUpCycles) next_cycle();
    @(negedge clk);
    $display("before reset: trig_o %b irq_o %b pready_o %b pslverr_o %b rec_valid_o %b", trig, irq,
             pready, pslverr, rec_valid);
    next_cycle();

    // Reset is asserted between edges and released after ResetCycles edges.
    // The outputs must stay low up to the second edge that samples it high.
    in_reset = 1'b1;
    cycle = 1;
    rst_n = 1'b0;
    repeat (ResetCycles) next_cycle();
    rst_n = 1'b1;
    repeat (2) next_cycle();
    in_reset = 1'b0;
    cycle = 1;

    repeat (IdleCycles) next_cycle();

    read_expect(RegId, IdValue);
    read_expect(RegVersion, VersionValue);
    read_expect(RegCaps, CapsValue);
    read_expect(RegSettle, 32'h0000_FFFF);
    write_word(RegSettle, 32'h0000_0123);
    read_expect(RegSettle, 32'h0000_0123);
    write_word(RegIrqEnable, 32'hFFFF_FFFF);
    read_any(RegIrqEnable);
    read_any(RegStatus);
    read_any(RegTimestampLo);
    read_any(RegTimestampHi);
    read_any(stats_addr(Classes, StLatMin));
    read_any(RegHist);
    write_word(RegCmd, 32'd1 << CmdArm);
    read_any(RegStatus);
    write_word(RegCmd, 32'd1 << CmdEvtPop);
    read_any(RegIrqStatus);
    write_word(RegId, 32'hFFFF_FFFF, 1'b1);
    read_error(RegUnlisted);
    write_word(RegCmd, 32'd1 << CmdDisarm);

    repeat (32) next_cycle();

    if (failures != 0) begin
      $display("TEST FAILED: %0d checks failed", failures);
      $fatal(1);
    end
    $display("%0d cycles after reset checked", cycle);
    $display("TEST PASSED");
    $finish;
  end
endmodule
