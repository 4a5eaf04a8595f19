// Register access rules: every PSLVERR case, strobes, the holding register, shadow and live registers.
class fun_test_regs extends fun_test;
  function new(string name, virtual gz_funnel_if vif, int inputs, int entries);
    super.new(name, vif, inputs, entries);
  endfunction

  task expect_value(bit [11:0] addr, bit [31:0] want, string what);
    bit [31:0] data;
    read(addr, data);
    if (data != want) error($sformatf("%s reads %08h, expected %08h", what, data, want));
  endtask

  // RESET VALUES AND THE ADDRESS MAP
  task map_sweep();
    expect_value(RegId, 32'h475A_4655, "ID");
    expect_value(RegVersion, 32'h0001_0000, "VERSION");
    expect_value(RegCaps, 32'(inputs) | (32'($clog2(entries)) << 8), "CAPS");
    expect_value(RegInputEn, 32'(all), "INPUT_EN");
    expect_value(RegTimestampHi, 32'd0, "TIMESTAMP_HI before any _LO read");
    expect_value(RegBufTag, 32'd0, "BUF_TAG after reset");
    read_check(RegBufData0, 1'b1);  // nothing written since reset
    // every word of the map, read and written
    for (int a = 0; a < 'h1000; a += 4) begin
      bit listed;
      listed = model.listed(12'(a));
      if (a == RegBufData0) continue;
      read_check(12'(a), !listed);
      if (!model.writable(12'(a)) && a != RegCmd) write_check(12'(a), $urandom(), 4'hF, 1'b1);
    end
    // listed only for inputs below Inputs
    read_check(RegTaken + 12'(8 * inputs), 1'b1);
    read_check(RegTaken + 12'(8 * inputs + 4), 1'b1);
    read_check(RegEvents + 12'(4 * inputs), 1'b1);
    read_check(RegTaken + 12'(8 * (inputs - 1) + 4), 1'b0);
    read_check(RegEvents + 12'(4 * (inputs - 1)), 1'b0);
    // bits above Inputs read as zero
    write(RegInputEn, 32'hFFFF_FFFF);
    expect_value(RegInputEn, 32'(all), "INPUT_EN after writing ones");
    write(RegChanIn, 32'hFFFF_FFFF);
    expect_value(RegChanIn, {15'd0, 1'b1, all}, "CHAN_IN0 after writing ones");
    write(RegChanHalt + 12'hC, 32'hFFFF_FFFF);
    expect_value(RegChanHalt + 12'hC, 32'(all), "CHAN_HALT3 after writing ones");
    write(RegChanOut, 32'hFFFF_FFFF);
    expect_value(RegChanOut, 32'h0000_0F0F, "CHAN_OUT after writing ones");
    write(RegCtrl, 32'hFFFF_FFFF);
    expect_value(RegCtrl, 32'h3, "CTRL after writing ones");
    write(RegWatermark, 32'hFFFF_FFFF);
    expect_value(RegWatermark, 32'h7FFF, "WATERMARK after writing ones");
    write(RegIrqEnable, 32'hFFFF_FFFF);
    expect_value(RegIrqEnable, 32'hFF, "IRQ_ENABLE after writing ones");
    write(RegIrqEnable, 32'h0);
    write(RegCtrl, 32'h0);
    write(RegWatermark, 32'h0);
    for (int c = 0; c < Channels; c++) begin
      write(RegChanIn + 12'(4 * c), 0);
      write(RegChanHalt + 12'(4 * c), 0);
    end
    write(RegChanOut, 0);
  endtask

  // COMMANDS
  task commands();
    write_check(RegCmd, 32'h0, 4'hF, 1'b1);              // no command bit
    write_check(RegCmd, 32'h3, 4'hF, 1'b1);              // two
    write_check(RegCmd, 32'hC, 4'hF, 1'b1);
    write_check(RegCmd, 32'h11, 4'hF, 1'b1);             // bit 4
    write_check(RegCmd, 32'h1001, 4'hF, 1'b1);           // bit 12
    write_check(RegCmd, 32'h8000_0004, 4'hF, 1'b1);      // bit 31
    write_check(RegCmd, 32'h2, 4'hF, 1'b1);              // DISARM while DISARMED
    write_check(RegCmd, 32'h1, 4'h0, 1'b1);              // nothing strobed
    write_check(RegCmd, 32'h0100_0004, 4'h8, 1'b1);      // only bit 24 strobed
    write_check(RegCmd, 32'h0100_0004, 4'h1, 1'b0);      // PULSE, bit 24 not strobed
    write_check(RegCmd, 32'h0000_0F04, 4'h3, 1'b0);      // PULSE on every channel
    write_check(RegCmd, 32'h0000_0F04, 4'h1, 1'b0);      // PULSE, channels not strobed
    write_check(RegCmd, 32'h0000_0F08, 4'hF, 1'b0);      // CLEAR with channel bits
    write_check(RegCmd, 32'h0000_0501, 4'hF, 1'b0);      // ARM with channel bits
    write_check(RegCmd, 32'h1, 4'hF, 1'b1);              // ARM while ARMED
    write_check(RegCmd, 32'h0000_0102, 4'h1, 1'b0);      // DISARM
    write_check(RegCmd, 32'h2, 4'hF, 1'b1);              // DISARM while STOPPED
    cycles(4);
    expect_value(RegCmd, 32'h0, "CMD");
  endtask

  // FETCH, READ POINTER AND POST_COUNT RULES
  task buffer_rules();
    bit [31:0] wrptr;
    // the capture of commands() holds START and STOP
    write_check(RegBufRdptr, entries, 4'hF, 1'b1);
    write_check(RegBufRdptr, 32'h0001_0000, 4'hF, 1'b1);
    write_check(RegBufRdptr, 32'h0001_0003, 4'h1, 1'b0);  // 3, the high lanes not strobed
    write_check(RegBufRdptr, entries - 1, 4'hF, 1'b0);
    read_check(RegBufData0, 1'b1);                         // not below BUF_WRPTR
    write_check(RegBufRdptr, 0, 4'hF, 1'b0);
    read_check(RegBufData0, 1'b0);                          // START of the last capture
    read_check(RegBufData0, 1'b0);                          // its STOP
    read_check(RegBufData0, 1'b1);
    read(RegBufWrptr, wrptr);
    if (wrptr != 2) error($sformatf("BUF_WRPTR %0d after START and STOP", wrptr));

    // POST_COUNT limits
    write_check(RegPostCount, entries - 2, 4'hF, 1'b0);
    write_check(RegPostCount, entries - 1, 4'hF, 1'b1);
    write_check(RegPostCount, 32'h3FFF, 4'hF, 1'b1);
    write_check(RegPostCount, 32'h0001_0005, 4'h1, 1'b0);  // 5 in the strobed lane
    expect_value(RegPostCount, (32'(entries - 2) & 32'hFF00) | 32'h5, "POST_COUNT after a lane write");
    write_check(RegPostCount, 32'h0000_0500, 4'h2, 32'h0505 > 32'(entries - 2));
    write(RegPostCount, 0);

    // FIFO mode: BUF_RDPTR writes refused, empty FIFO refuses fetches
    write(RegCtrl, 32'h1);
    arm();
    cycles(3);
    write_check(RegBufRdptr, 0, 4'hF, 1'b1);
    disarm();
    cycles(4);
    for (int i = 0; i < 2; i++) read_check(RegBufData0, 1'b0);  // START, STOP
    read_check(RegBufData0, 1'b1);
    write_check(RegBufRdptr, 0, 4'hF, 1'b1);
    write(RegCtrl, 32'h0);
  endtask

  // STROBES, INTERRUPT STATUS AND THE HOLDING REGISTER
  task strobes();
    bit [31:0] data;
    bit [31:0] low;
    write(RegWatermark, 32'h1234, 4'h1);
    expect_value(RegWatermark, 32'h34, "WATERMARK after a lane write");
    write(RegWatermark, 32'h5678, 4'h2);
    expect_value(RegWatermark, 32'h5634, "WATERMARK after a second lane write");
    write(RegChanIn + 4, 32'h0001_00FF, 4'h4);
    write(RegChanHalt + 8, 32'h0000_FFFF, 4'h1);
    write(RegIrqEnable, 32'hFF, 4'h0);
    expect_value(RegIrqEnable, 32'h0, "IRQ_ENABLE after an unstrobed write");

    // IRQ_STATUS: set by pulses, cleared by ones in strobed lanes only
    write(RegIrqStatus, 32'hFF);
    pulse(4'hF);
    cycles(6);
    expect_value(RegIrqStatus, 32'hF0, "IRQ_STATUS after a pulse on every channel");
    write(RegIrqStatus, 32'hFF, 4'h0);
    expect_value(RegIrqStatus, 32'hF0, "IRQ_STATUS after an unstrobed clear");
    write(RegIrqStatus, 32'h30, 4'h1);
    expect_value(RegIrqStatus, 32'hC0, "IRQ_STATUS after clearing channels 0 and 1");
    write(RegIrqEnable, 32'h80);
    cycles(2);
    if (!vif.irq) error("irq_o low with channel 3 set and enabled");
    write(RegIrqStatus, 32'hFF);
    cycles(2);
    if (vif.irq) error("irq_o high after IRQ_STATUS was cleared");
    write(RegIrqEnable, 32'h0);

    // a set at the edge of the clearing write wins: PULSE at s, clear at s+4
    pulse(4'h2);
    cycles(1);
    write(RegIrqStatus, 32'hFF);
    expect_value(RegIrqStatus, 32'h20, "IRQ_STATUS after a clear at the set edge");

    // holding register shared by _LO words
    read(RegTimestampLo, low);
    read(RegTimestampHi, data);
    if (data != 0) error("TIMESTAMP_HI not zero early in the run");
    read(RegTaken, low);
    read(RegEntryCountHi, data);
    read(RegEntryCountLo, low);
    read(RegTimestampHi, data);
    read(RegTaken + 12'(8 * (inputs - 1) + 4), data);
  endtask

  // SHADOW AND LIVE REGISTERS
  // Shadow writes read back at once and act at the next ARM; the live ones
  // act at once.
  task shadow_live();
    bit [31:0] status;
    fun_entry_t e;
    bit refused;
    setup = default_setup();
    setup.post = 7;
    configure();
    sources_mode(SrcAlways);
    arm();
    cycles(20);
    write(RegCtrl, 32'h3);
    write(RegPostCount, 32'h21);
    write(RegChanIn, 32'hFFFF_FFFF);
    write(RegChanOut, 32'h1);
    expect_value(RegCtrl, 32'h3, "CTRL written while ARMED");
    read(RegStatus, status);
    if (status[5:4] != 2'b00) error("applied mode changed by a shadow write while ARMED");
    pulse(4'h1);  // not a capture channel in the applied setup
    write(RegInputEn, 32'h0);
    cycles(12);
    if ((vif.src_ready & 32'(all)) != 0) error("src_ready_o high after INPUT_EN was cleared");
    write(RegInputEn, 32'(all));
    read(RegStatus, status);
    if (status[1:0] != StArmed) error("a PULSE on a channel of the shadow setup captured");
    disarm();
    wait_state(StStopped);
    // the next ARM applies the written setup: FIFO, stop-when-full, post 0x21
    arm();
    cycles(4);
    read(RegStatus, status);
    if (status[5:4] != 2'b11) error("ARM did not apply CTRL");
    pop_entry(e, refused);
    if (refused || e.tag[15:14] != KindStart || e.rec[64] != 1'b1 || e.rec[65] != 1'b1 ||
        e.rec[109:96] != 14'h21)
      error($sformatf("first pop after ARM: %s", entry_text(e)));
    disarm();
    wait_state(StStopped);
    sources_mode(SrcIdle);
    cycles(10);
    write(RegCtrl, 0);
    write(RegChanIn, 0);
    write(RegChanOut, 0);
    arm();
    disarm();
    wait_state(StStopped);
  endtask

  // RANDOM REGISTER TRAFFIC
  task random_access();
    bit [11:0] targets[$];
    targets = '{RegIrqEnable, RegCtrl, RegPostCount, RegInputEn, RegWatermark, RegChanOut,
                RegIrqStatus, RegBufRdptr};
    for (int c = 0; c < Channels; c++) begin
      targets.push_back(RegChanIn + 12'(4 * c));
      targets.push_back(RegChanHalt + 12'(4 * c));
    end
    repeat (1500) begin
      bit [11:0] addr;
      addr = targets[$urandom_range(targets.size() - 1)];
      if ($urandom_range(1)) write(addr, $urandom(), 4'($urandom()));
      else read_any(addr);
      if ($urandom_range(7) == 0) read_any(12'($urandom_range('h3FF) << 2) & 12'hFFC);
    end
  endtask

  virtual task body();
    require = '{"apb_slverr", "irq_set_beats_clear", "rdptr_write"};
    map_sweep();
    commands();
    buffer_rules();
    strobes();
    shadow_live();
    random_access();
  endtask
endclass
