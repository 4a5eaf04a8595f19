// Reset from unknown values: the trace funnel's control outputs are known once reset ends.
module tb_funnel_reset_x;
  import gz_funnel_model_pkg::*;

  localparam int HalfPeriod = 5;
  localparam int PowerUpCycles = 3;
  localparam int ResetCycles = 4;
  localparam int IdleCycles = 300;
  localparam int TrafficCycles = 200;
  localparam int PostCount = 20;
  localparam int StopLimit = 400;  // cycles to wait for STOPPED
  localparam int ApbLimit = 8;  // cycles to wait for pready_o
  localparam bit [11:0] RegUnlisted = 12'h0A4;
  localparam bit [31:0] CapsValue = {20'd0, 4'($clog2(TbEntries)), 3'd0, 5'(TbInputs)};
  localparam bit [TbInputs-1:0] TrigHeld = TbInputs'(1);  // input 0, high from power-up on

  logic clk;
  logic rst_n;

  logic [TbInputs-1:0] src_valid, src_ready;
  logic [TbInputs-1:0][127:0] src_data;
  logic [TbInputs-1:0] mon_trig, mon_trig_ack, mon_halt;
  logic trig, trig_ack;
  logic psel, penable, pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic pready, pslverr, irq;
  logic [31:0] prdata;

  int failures;
  int cycle;
  bit in_reset;
  bit [TbInputs-1:0] accepted;
  logic trig_seen;
  int trig_rises;
  int halt_pulses;

  initial clk = 1'b0;
  always #(HalfPeriod) clk = ~clk;

  // Every input is known; only the registers and the buffer start unknown.
  gz_funnel dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .src_valid_i   (src_valid),
      .src_ready_o   (src_ready),
      .src_data_i    (src_data),
      .mon_trig_i    (mon_trig),
      .mon_trig_ack_o(mon_trig_ack),
      .mon_halt_o    (mon_halt),
      .trig_o        (trig),
      .trig_ack_i    (trig_ack),
      .halt_i        (1'b0),
      .psel_i        (psel),
      .penable_i     (penable),
      .pwrite_i      (pwrite),
      .paddr_i       (paddr),
      .pwdata_i      (pwdata),
      .pstrb_i       (4'hF),
      .pprot_i       ('0),
      .pready_o      (pready),
      .prdata_o      (prdata),
      .pslverr_o     (pslverr),
      .irq_o         (irq)
  );

  // OUTPUT CHECK
  // Inputs change one time unit after a rising edge and the outputs are
  // sampled on the falling edge, so every cycle is seen once with settled
  // values. In reset the outputs must be low, after it they must be known.
  task automatic report(string name, string value);
    $display("ERROR: %s is %s in cycle %0d %s reset", name, value, cycle, in_reset ? "of" : "after");
    failures++;
  endtask

  task automatic check_bit(string name, logic value);
    if (in_reset ? value !== 1'b0 : $isunknown(value)) report(name, $sformatf("%b", value));
  endtask

  task automatic check_vector(string name, logic [TbInputs-1:0] value);
    if (in_reset ? value !== '0 : $isunknown(value)) report(name, $sformatf("%b", value));
  endtask

  always @(negedge clk) begin
    if (cycle > 0) begin
      check_vector("src_ready_o", src_ready);
      check_vector("mon_trig_ack_o", mon_trig_ack);
      check_vector("mon_halt_o", mon_halt);
      check_bit("trig_o", trig);
      check_bit("irq_o", irq);
      check_bit("pready_o", pready);
      check_bit("pslverr_o", pslverr);
    end

    // The trigger held through reset is seen at the first edge after it.
    if (!in_reset && cycle >= 1 && mon_trig_ack !== (cycle == 1 ? '0 : TrigHeld)) begin
      $display("ERROR: mon_trig_ack_o is %b in cycle %0d after reset", mon_trig_ack, cycle);
      failures++;
    end
  end

  // SOURCES AND UPWARD ACKNOWLEDGE
  // Each source keeps its record until it is taken and then offers the next.
  // trig_ack_i follows trig_o one cycle later.
  always @(negedge clk) begin
    accepted <= src_valid & src_ready;
    trig_seen <= trig === 1'b1;
    if (!in_reset && cycle > 0) begin
      if (trig === 1'b1 && !trig_seen) trig_rises++;
      if (mon_halt === '1) halt_pulses++;
    end
  end

  always @(posedge clk) begin
    #1;
    trig_ack = trig_seen;
    for (int n = 0; n < TbInputs; n++)
      if (accepted[n]) src_data[n] = {src_data[n][127:64], src_data[n][63:0] + 64'd1};
  end

  // CYCLES
  task automatic next_cycle();
    @(posedge clk);
    #1;
    if (cycle > 0) cycle++;
  endtask

  // APB
  // Only a fetch may add wait states.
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
    end else if (waits != 0 && !(addr == RegBufData0 && !write)) begin
      $display("ERROR: %0d wait states at address 0x%03h", waits, addr);
      failures++;
    end
    error = pslverr === 1'b1;
    if (!write && !error && $isunknown(prdata)) begin
      $display("ERROR: prdata_o is %h at the read of 0x%03h", prdata, addr);
      failures++;
    end
    rdata = prdata;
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

  task automatic read_word(bit [11:0] addr, output bit [31:0] data);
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
      $display("ERROR: read of 0x%03h completed without pslverr_o", addr);
      failures++;
    end
  endtask

  // REGISTER VALUES AFTER RESET
  // The first read is the timestamp, whose setup phase is the first cycle
  // after the end of reset, so it returns 1. Input 0's trigger has been high
  // since before reset and counts as one event.
  task automatic check_reset_values();
    read_expect(RegTimestampLo, 32'd1);
    read_expect(RegTimestampHi, 32'd0);
    read_expect(RegId, IdValue);
    read_expect(RegVersion, VersionValue);
    read_expect(RegCaps, CapsValue);
    read_expect(RegStatus, 32'd0);
    read_expect(RegIrqStatus, 32'd0);
    read_expect(RegIrqEnable, 32'd0);
    read_expect(RegCtrl, 32'd0);
    read_expect(RegPostCount, 32'd0);
    read_expect(RegInputEn, 32'((33'd1 << TbInputs) - 1));
    read_expect(RegWatermark, 32'd0);
    read_expect(RegTrigEntry, 32'd0);
    read_expect(RegBufWrptr, 32'd0);
    read_expect(RegBufRdptr, 32'd0);
    read_expect(RegBufLevel, 32'd0);
    read_expect(RegBufData1, 32'd0);
    read_expect(RegBufData2, 32'd0);
    read_expect(RegBufData3, 32'd0);
    read_expect(RegBufTag, 32'd0);
    read_expect(RegEntryCountLo, 32'd0);
    read_expect(RegEntryCountHi, 32'd0);
    read_expect(RegTrigMerged, 32'd0);
    read_expect(RegTrigRecLost, 32'd0);
    read_expect(RegEventsHalt, 32'd0);
    read_expect(RegEventsPulse, 32'd0);
    for (int c = 0; c < Channels; c++) begin
      read_expect(RegChanIn + 12'(4 * c), 32'd0);
      read_expect(RegChanHalt + 12'(4 * c), 32'd0);
    end
    read_expect(RegChanOut, 32'd0);
    for (int n = 0; n < TbInputs; n++) begin
      read_expect(RegTaken + 12'(8 * n), 32'd0);
      read_expect(RegTaken + 12'(8 * n + 4), 32'd0);
      read_expect(RegEvents + 12'(4 * n), n == 0 ? 32'd1 : 32'd0);
    end
  endtask

  // REFUSED TRANSFERS
  task automatic check_refusals();
    read_error(RegBufData0);  // empty circular buffer
    read_error(RegUnlisted);
    read_error(RegTaken + 12'(8 * TbInputs));
    read_error(RegEvents + 12'(4 * TbInputs));
    write_word(RegId, 32'hFFFF_FFFF, 1'b1);
    write_word(RegCmd, 32'd0, 1'b1);
    write_word(RegCmd, 32'd1 << CmdDisarm, 1'b1);
    write_word(RegBufRdptr, TbEntries, 1'b1);
    write_word(RegPostCount, TbEntries - 1, 1'b1);
  endtask

  // ONE CAPTURE
  // Every source streams, a PULSE on channel 0 is the capture trigger, raises
  // trig_o and halts every monitor, and the capture stops after PostCount
  // grants. The first entries are then fetched.
  task automatic run_capture();
    bit [31:0] word;
    int waited;

    write_word(RegIrqEnable, 32'h0000_00FF);
    write_word(RegPostCount, PostCount);
    write_word(RegChanHalt, 32'((33'd1 << TbInputs) - 1));
    write_word(RegChanOut, 32'h0000_0101);
    src_valid = '1;
    write_word(RegCmd, 32'd1 << CmdArm);
    read_word(RegStatus, word);
    if (word[1:0] != StArmed) begin
      $display("ERROR: run state %0d after ARM", word[1:0]);
      failures++;
    end
    repeat (TrafficCycles) next_cycle();

    write_word(RegCmd, (32'd1 << CmdPulse) | (32'd1 << 8));
    waited = 0;
    do begin
      read_word(RegStatus, word);
      waited += 2;
    end while (word[1:0] != StStopped && waited < StopLimit);
    src_valid = '0;
    repeat (8) next_cycle();
    read_expect(RegStatus, StStopped);
    read_expect(RegIrqStatus, (32'd1 << IrqStopped) | (32'd1 << IrqCapture)
                | (32'd1 << IrqChannel));
    read_expect(RegEventsPulse, 32'd1);
    if (irq !== 1'b1) begin
      $display("ERROR: irq_o is %b with enabled status bits set", irq);
      failures++;
    end
    if (trig_rises != 1 || halt_pulses != 1) begin
      $display("ERROR: %0d rises of trig_o and %0d halt pulses to every monitor, expected one each",
               trig_rises, halt_pulses);
      failures++;
    end
    write_word(RegIrqStatus, 32'h0000_00FF);
    read_expect(RegIrqStatus, 32'd0);

    for (int i = 0; i < 4; i++) begin
      read_word(RegBufData0, word);
      read_word(RegBufData1, word);
      read_word(RegBufData2, word);
      read_word(RegBufData3, word);
      read_word(RegBufTag, word);
      if (i == 0 && word[15:14] != KindStart) begin
        $display("ERROR: entry 0 has tag 0x%04h, not START", word[15:0]);
        failures++;
      end
    end
  endtask

  // POWER-UP, RESET, TRANSFERS, IDLE, CAPTURE
  initial begin
    failures = 0;
    cycle = 0;
    in_reset = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    src_valid = '0;
    for (int n = 0; n < TbInputs; n++) src_data[n] = {64'(n), 64'd0};
    mon_trig = TrigHeld;
    trig_ack = 1'b0;
    trig_seen = 1'b0;
    trig_rises = 0;
    halt_pulses = 0;

    // The clock runs for some cycles with reset high before it is applied.
    rst_n = 1'b1;
    repeat (PowerUpCycles) next_cycle();
    @(negedge clk);
    $display("before reset: src_ready_o %b mon_trig_ack_o %b mon_halt_o %b trig_o %b irq_o %b",
             src_ready, mon_trig_ack, mon_halt, trig, irq);
    $display("before reset: pready_o %b pslverr_o %b", pready, pslverr);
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

    check_reset_values();
    check_refusals();
    repeat (IdleCycles) next_cycle();
    run_capture();
    repeat (IdleCycles) next_cycle();

    if (failures != 0) begin
      $display("TEST FAILED: %0d checks failed", failures);
      $fatal(1);
    end
    $display("%0d cycles after reset checked", cycle);
    $display("TEST PASSED");
    $finish;
  end
endmodule
