// Tests of reset and the register interface.

// RESET
class gz_test_reset extends gz_test;
  function new(virtual gz_bus_if vif);
    super.new("reset", vif, 200_000);
  endfunction

  virtual task body();
    gz_stim_proto proto;
    bit [31:0] data;
    bit slverr;
    int waits;
    longint done_edge;
    longint release_edge;
    bit [31:0] irq_enable;
    bit stop;

    configure();
    proto = new(8'h5A);
    arm();
    push_stim(proto, 400);

    // reset in mid-traffic, with register reads running
    stop = 1'b0;
    fork
      begin
        while (!stop) read(RegSamplesLo, data);
      end
      begin
        cycles($urandom_range(60, 20));
        vif.rst_n = 1'b0;
        env.axi.reset();
        cycles($urandom_range(5, 2));
        vif.rst_n = 1'b1;
        stop = 1'b1;
      end
    join
    arms = 0;
    cycles(10);

    // a second reset with the bus quiet
    env.bus.enable = 1'b0;
    env.bus.queue.delete();
    env.apb.drive_point();
    vif.dbg_valid = 1'b0;
    vif.rst_n = 1'b0;
    env.axi.reset();
    cycles(3);

    // release, then an APB write and a sample in the first cycle after the end of reset
    vif.rst_n = 1'b1;
    release_edge = vif.edges;  // rst_ni is sampled high from edge release_edge + 1
    irq_enable = 32'h0012_3456;
    fork
      begin
        env.apb.transfer(1'b1, RegIrqEnable, irq_enable, 4'hF, data, slverr, waits);
        done_edge = vif.edges;
      end
      begin
        env.apb.drive_point();
        env.apb.drive_point();
        vif.dbg_valid = 1'b1;
        vif.dbg_data  = {8{$urandom()}};
        env.apb.drive_point();
        vif.dbg_valid = 1'b0;
      end
    join
    if (done_edge != release_edge + 3)
      error($sformatf(
            "APB write after reset completed at edge %0d, first cycle after the end of reset ends at edge %0d",
            done_edge,
            release_edge + 3
            ));
    if (slverr) error("APB write after reset: pslverr");
    env.bus.enable = 1'b1;

    read_check(RegIrqEnable);
    read_check(RegUnarmedLo);
    read_check(RegSamplesLo);
    read_check(RegStatus);

    // the block works as old_value
    env.cfg.irq_enable = irq_enable;
    configure();
    arm();
    push_stim(proto, 300);
    run_samples();
    cycles(20);
    disarm();
    check_tables(1'b0);
    pop_events();
    check_counters();
  endtask
endclass

// REGISTER INTERFACE
class gz_test_apb extends gz_test;
  typedef struct {
    bit [11:0] addr;
    bit [31:0] value;
  } reg_reset_t;

  function new(virtual gz_bus_if vif);
    super.new("apb", vif, 200_000);
  endfunction

  function bit listed(bit [11:0] addr);
    addr[1:0] = 2'b00;
    return addr inside {[12'h000 : 12'h018], [12'h020 : 12'h04C], [12'h060 : 12'h068],
                        [12'h070 : 12'h0A8], [12'h0B0 : 12'h0C0], [12'h100 : 12'h134],
                        [12'h140 : 12'h16C], [12'h180 : 12'h19C], [12'h1C0 : 12'h1E8]};
  endfunction

  function bit read_only(bit [11:0] addr);
    return addr inside {RegId, RegVersion, RegStatus, RegTblStatus, [12'h070 : 12'h08C],
                        [12'h0B0 : 12'h0C0], [12'h100 : 12'h134], [12'h140 : 12'h16C],
                        [12'h180 : 12'h19C], RegTraceWrptr, RegTraceLost, RegTraceStatus,
                        RegSweepStatus};
  endfunction

  task expect_slverr(bit write, bit [11:0] addr, bit [31:0] data, bit [3:0] strb, bit expected);
    bit [31:0] rdata;
    bit slverr;
    int waits;
    env.apb.transfer(write, addr, data, strb, rdata, slverr, waits);
    if (slverr != expected)
      error($sformatf(
            "%s 0x%03h data 0x%08h strobes %b: pslverr %b, expected %b",
            write ? "write" : "read",
            addr,
            data,
            strb,
            slverr,
            expected
            ));
  endtask

  task expect_value(bit [11:0] addr, bit [31:0] expected);
    bit [31:0] data;
    read(addr, data);
    sb.check_reg(addr, data);
    if (data != expected)
      error($sformatf("read 0x%03h: 0x%08h, expected 0x%08h", addr, data, expected));
  endtask

  virtual task body();
    reg_reset_t resets[$];
    bit [31:0] data;
    bit [31:0] old_value;

    // reset values
    resets = '{
        '{RegId, 32'h475A_4C41},
        '{RegVersion, 32'h0001_0000},
        '{RegCmd, 32'h0},
        '{RegStatus, 32'h80},  // trace_idle, as TRACE_STATUS.idle
        '{RegIrqStatus, 32'h0},
        '{RegIrqEnable, 32'h0},
        '{RegError, 32'h0},
        '{RegLaneSelLo, 32'h0302_0100},
        '{RegLaneSelHi, 32'h0706_0504},
        '{RegVecMaskLo, 32'hFFFF_FFFF},
        '{RegVecMaskHi, 32'hFFFF_FFFF},
        '{RegIdleValueLo, 32'h0},
        '{RegIdleValueHi, 32'h0},
        '{RegIdleCareLo, 32'h0},
        '{RegIdleCareHi, 32'h0},
        '{RegIdleCfg, 32'h0002_0010},
        '{RegCompCfg, 32'h8},
        '{RegTrigEnable, 32'h3F},
        '{RegEvtEnable, 32'hFF},
        '{RegTblCtrl, 32'h0},
        '{RegTblIndex, 32'h0},
        '{RegTblStatus, 32'h0},
        '{RegPreFromLo, 32'h0},
        '{RegPreFromHi, 32'h0},
        '{RegPreToLo, 32'h0},
        '{RegPreToHi, 32'h0},
        '{RegPreFlags, 32'h0},
        '{RegPreCountLo, 32'h0},
        '{RegPreCountHi, 32'h0},
        '{RegEvtStatus, 32'h0},
        '{RegPoolFree, 32'd2048},
        '{RegTraceCtrl, 32'h0},
        '{RegTraceBaseLo, 32'h0},
        '{RegTraceBaseHi, 32'h0},
        '{RegTraceSize, 32'h1000},
        '{RegTraceRdptr, 32'h0},
        '{RegTraceWrptr, 32'h0},
        '{RegTraceWmark, 32'h800},
        '{RegTraceLost, 32'h0},
        '{RegTraceStatus, 32'h1},
        '{RegSweepCtrl, 32'h0},
        '{RegSweepStatus, 32'h0}
    };
    foreach (resets[i]) expect_value(resets[i].addr, resets[i].value);
    for (bit [11:0] a = 12'h070; a <= 12'h08C; a += 4) expect_value(a, 0);
    for (bit [11:0] a = 12'h0B0; a <= 12'h0BC; a += 4) expect_value(a, 0);
    for (bit [11:0] a = 12'h100; a <= 12'h168; a += 4)
      if (listed(a) && !(a inside {RegTimestampLo, RegTimestampHi})) expect_value(a, 0);
    for (bit [11:0] a = 12'h180; a <= 12'h19C; a += 4) expect_value(a, 0);

    // unmapped addresses, read and write
    for (int a = 0; a < 4096; a += 4) begin
      if (listed(12'(a))) continue;
      if (a >= 12'h200 && $urandom_range(15) != 0) continue;
      expect_slverr(1'b0, 12'(a), 0, 4'h0, 1'b1);
      expect_slverr(1'b1, 12'(a), $urandom(), 4'hF, 1'b1);
    end

    // bits 1:0 of the address are ignored
    expect_slverr(1'b0, RegId | 12'h3, 0, 4'h0, 1'b0);

    // read-only registers refuse writes and keep their value
    for (int a = 0; a < 12'h200; a += 4) begin
      if (!listed(12'(a)) || !read_only(12'(a)) || a == RegTimestampLo || a == RegTimestampHi)
        continue;
      read(12'(a), old_value);
      expect_slverr(1'b1, 12'(a), ~old_value, 4'hF, 1'b1);
      expect_value(12'(a), old_value);
    end

    // illegal values
    expect_slverr(1'b1, RegIdleCfg, 32'h0000_0001, 4'hF, 1'b1);
    expect_slverr(1'b1, RegIdleCfg, 32'h0000_0000, 4'hF, 1'b1);
    expect_value(RegIdleCfg, 32'h0002_0010);
    expect_slverr(1'b1, RegIdleCfg, 32'h0003_03FF, 4'hF, 1'b0);
    expect_value(RegIdleCfg, 32'h0003_03FF);
    expect_slverr(1'b1, RegCompCfg, 32'h1, 4'hF, 1'b1);
    expect_slverr(1'b1, RegCompCfg, 32'h9, 4'hF, 1'b1);
    expect_value(RegCompCfg, 32'h8);
    expect_slverr(1'b1, RegCompCfg, 32'h2, 4'hF, 1'b0);
    expect_value(RegCompCfg, 32'h2);
    expect_slverr(1'b1, RegTraceSize, 32'h0000_0108, 4'hF, 1'b1);
    expect_slverr(1'b1, RegTraceSize, 32'h0000_00F0, 4'hF, 1'b1);
    expect_value(RegTraceSize, 32'h1000);
    expect_slverr(1'b1, RegTraceSize, 32'h0000_0100, 4'hF, 1'b0);
    expect_value(RegTraceSize, 32'h100);
    expect_slverr(1'b1, RegTraceBaseLo, 32'h1234_567F, 4'hF, 1'b0);
    expect_value(RegTraceBaseLo, 32'h1234_5670);

    // strobes
    expect_slverr(1'b1, RegVecMaskLo, 32'h1234_5678, 4'b0101, 1'b0);
    expect_value(RegVecMaskLo, 32'hFF34_FF78);
    expect_slverr(1'b1, RegVecMaskHi, 32'h0000_0000, 4'b1000, 1'b0);
    expect_value(RegVecMaskHi, 32'h00FF_FFFF);
    expect_slverr(1'b1, RegPreCountLo, 32'hA5A5_A5A5, 4'b0000, 1'b0);
    expect_value(RegPreCountLo, 32'h0);
    expect_slverr(1'b1, RegIdleValueLo, 32'hCAFE_F00D, 4'b0011, 1'b0);
    expect_value(RegIdleValueLo, 32'h0000_F00D);

    // refused commands set W1C bits; writing zero clears nothing
    write(RegCmd, 32'h3);
    expect_value(RegError, 32'h1);
    read(RegIrqStatus, data);
    sb.check_reg(RegIrqStatus, data);
    if (!data[IrqCmdErr]) error("IRQ_STATUS.cmd_err not set by a refused command");
    write(RegIrqStatus, 32'h0);
    write(RegError, 32'h0);
    expect_value(RegError, 32'h1);
    write(RegError, 32'h1);
    expect_value(RegError, 32'h0);
    write(RegIrqStatus, 32'd1 << IrqCmdErr);
    read(RegIrqStatus, data);
    sb.check_reg(RegIrqStatus, data);
    if (data[IrqCmdErr]) error("IRQ_STATUS.cmd_err not cleared by writing one");
    command(CmdDisarm);  // refused while DISARMED
    expect_value(RegError, 32'h1);
    write(RegError, 32'h1);
    command(CmdEvtPop);  // refused while the FIFO is empty
    read_check(RegError);

    // table indexes outside the table
    check_index_error(TableState, 1040, 1'b1);
    check_index_error(TableState, 2046, 1'b1);
    check_index_error(TableState, 2047, 1'b0);
    check_index_error(TableTrans, 4127, 1'b0);
    check_index_error(TableTrans, 4128, 1'b1);
    check_index_error(TableDir, 2064, 1'b1);
    check_index_error(TableChunk, 2048, 1'b1);

    // LO then HI
    for (int i = 0; i < 3; i++) begin
      bit [31:0] lo;
      bit [31:0] hi;
      read(RegTimestampLo, lo);
      read(RegTimestampHi, hi);
      if (hi != 0 || lo > vif.edges) error($sformatf("TIMESTAMP 0x%08h_%08h", hi, lo));
    end

    // interrupt line follows IRQ_STATUS and IRQ_ENABLE
    write(RegIrqEnable, 32'd1 << IrqCmdErr);
    write(RegCmd, 32'h0000_0011);
    cycles(1);
    if (!vif.irq) error("irq_o low with cmd_err set and enabled");
    write(RegIrqStatus, 32'hFFFF_FFFF);
    cycles(1);
    if (vif.irq) error("irq_o high after IRQ_STATUS was cleared");
    check_counters();
  endtask

  task check_index_error(int table_id, int index, bit expected);
    bit [31:0] data[8];
    bit [31:0] status;
    table_read(table_id, index, data, status);
    if (status[2] != expected || (expected && status[5:4] != 2'd1))
      error($sformatf(
            "table %0d index %0d: TBL_STATUS 0x%08h, error %0sexpected",
            table_id,
            index,
            status,
            expected ? "" : "not "
            ));
    if (table_id == TableState && !expected) sb.check_state_entry(index, data);
    if (table_id == TableTrans && !expected) sb.check_trans_entry(index, data);
  endtask
endclass

// APB IN RESET
// Transfers driven while rst_ni is low never see pready_o or pslverr_o and change nothing.
// pslverr_o is sampled at every edge of the reset, and a transfer in the first cycle after
// the end of reset completes with the response of its register.
class gz_test_reset_apb extends gz_test;
  localparam int AccessCycles = 3;
  localparam bit [11:0] Unmapped = 12'hFFC;

  int sampled;  // edges at which pslverr_o was sampled in reset
  int pslverr_high;
  bit watching;

  function new(virtual gz_bus_if vif);
    super.new("reset_apb", vif, 100_000);
  endfunction

  task watch_reset();
    while (watching) begin
      env.apb.sample_point();
      if (vif.s_rst_n !== 1'b0) continue;
      sampled++;
      if (vif.s_pslverr !== 1'b0) begin
        pslverr_high++;
        if (pslverr_high <= 4)
          error($sformatf("pslverr_o %b in reset at edge %0d (psel %b penable %b pwrite %b paddr 0x%03h)",
                          vif.s_pslverr, vif.edges, vif.s_psel, vif.s_penable, vif.s_pwrite,
                          vif.s_paddr));
      end
    end
  endtask

  // Setup phase, then the access phase held for AccessCycles cycles, all in reset
  task transfer_in_reset(bit write, bit [11:0] addr, bit [31:0] data);
    env.apb.drive_point();
    vif.psel = 1'b1;
    vif.penable = 1'b0;
    vif.pwrite = write;
    vif.paddr = addr;
    vif.pwdata = write ? data : 32'($urandom());
    vif.pstrb = write ? 4'hF : 4'h0;
    env.apb.drive_point();
    vif.penable = 1'b1;
    repeat (AccessCycles) begin
      env.apb.sample_point();
      if (vif.s_pready !== 1'b0)
        error($sformatf("pready_o %b in reset, %s 0x%03h", vif.s_pready,
                        write ? "write" : "read", addr));
    end
    #1;
    env.apb.init();
  endtask

  task expect_value(bit [11:0] addr, bit [31:0] expected, string what);
    bit [31:0] data;
    read(addr, data);
    sb.check_reg(addr, data);
    if (data != expected)
      error($sformatf("%s: 0x%03h reads 0x%08h, expected 0x%08h", what, addr, data, expected));
  endtask

  task expect_slverr(bit write, bit [11:0] addr, bit [31:0] data, bit expected, string what);
    bit [31:0] rdata;
    bit slverr;
    int waits;
    env.apb.transfer(write, addr, data, 4'hF, rdata, slverr, waits);
    if (slverr !== expected)
      error($sformatf("%s: %s 0x%03h, pslverr %b, expected %b", what, write ? "write" : "read",
                      addr, slverr, expected));
  endtask

  virtual task body();
    gz_stim_random fresh;
    bit [31:0] data;
    bit slverr;
    int waits;
    longint release_edge;
    longint done_edge;

    // values that differ from the reset values
    write(RegIrqEnable, 32'h0000_0F0F);
    write(RegCompCfg, 32'd3);
    write(RegTraceWmark, 32'h40);

    // transfers with rst_ni low, one of them a legal write
    env.bus.enable = 1'b0;
    env.apb.drive_point();
    vif.rst_n = 1'b0;
    env.axi.reset();
    watching = 1'b1;
    fork
      watch_reset();
    join_none
    cycles(2);
    transfer_in_reset(1'b0, Unmapped, '0);
    transfer_in_reset(1'b1, Unmapped, 32'h1234_5678);
    transfer_in_reset(1'b1, RegId, 32'd5);
    transfer_in_reset(1'b1, RegCompCfg, 32'd0);
    transfer_in_reset(1'b1, RegIrqEnable, 32'h0012_3456);
    cycles(2);

    // release, then a write in the first cycle after the end of reset
    vif.rst_n = 1'b1;
    release_edge = vif.edges;  // rst_ni is sampled high from edge release_edge + 1
    env.apb.transfer(1'b1, RegTraceWmark, 32'h100, 4'hF, data, slverr, waits);
    done_edge = vif.edges;
    watching = 1'b0;
    if (done_edge != release_edge + 3)
      error($sformatf(
            "APB write after reset completed at edge %0d, first cycle after the end of reset ends at edge %0d",
            done_edge, release_edge + 3));
    if (slverr) error("APB write of TRACE_WMARK after reset: pslverr");
    env.bus.enable = 1'b1;

    // errors complete with pslverr once out of reset; nothing written in reset stuck
    expect_slverr(1'b0, Unmapped, '0, 1'b1, "after reset");
    expect_slverr(1'b1, RegId, 32'd5, 1'b1, "after reset");
    expect_slverr(1'b1, RegCompCfg, 32'd0, 1'b1, "after reset");
    expect_value(RegId, 32'h475A_4C41, "after reset");
    expect_value(RegCompCfg, 32'd8, "reset value, not the write in reset");
    expect_value(RegIrqEnable, 32'd0, "reset value, not the write in reset");
    expect_value(RegTraceWmark, 32'h100, "written in the first cycle after reset");
    if (sampled < 5 * (AccessCycles + 1))
      error($sformatf("pslverr_o sampled at only %0d edges in reset", sampled));
    $display("pslverr_o sampled at %0d edges in reset, high at %0d", sampled, pslverr_high);

    // the block works as before
    configure();
    arm();
    fresh = new();
    push_stim(fresh, 50);
    run_samples();
    disarm();
    pop_events();
    check_counters();
  endtask
endclass
