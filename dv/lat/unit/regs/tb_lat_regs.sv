// Unit testbench for the gz_lat register file.
module tb_lat_regs;
  import gz_lat_pkg::*;

`ifdef SMALL
  localparam int unsigned IdW = 4;
  localparam int unsigned AddrW = 20;
  localparam int unsigned Slots = 64;
  localparam logic [31:0] CapsExp = 32'h0014_0604;
`else
  localparam int unsigned IdW = 12;
  localparam int unsigned AddrW = 52;
  localparam int unsigned Slots = 256;
  localparam logic [31:0] CapsExp = 32'h0034_080C;
`endif
  localparam logic [31:0] SlotIndexMask = 32'(Slots - 1);

  // Offsets, masks and reset values below are written out from the register
  // map, not taken from the package.

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  logic                           psel = 1'b0;
  logic                           penable = 1'b0;
  logic                           pwrite = 1'b0;
  logic           [         11:0] paddr = '0;
  logic           [         31:0] pwdata = '0;
  logic           [          3:0] pstrb = '0;
  logic                           pready;
  logic           [         31:0] prdata;
  logic                           pslverr;
  logic                           irq;

  logic                           halt = 1'b0;
  run_state_e                     run_state;
  cfg_t                           cfg;
  logic                           clear;
  logic           [  SettleW-1:0] settle;
  logic                           stream_en;
  logic           [      TsW-1:0] now;
  logic           [      TsW-1:0] now_base = '0;
  logic           [      TsW-1:0] ticks = '0;
  logic                           settling = 1'b1;
  lat_stat_t      [  Classes-1:0] class_stat = '0;
  lat_stat_t                      total_stat = '0;
  lat_block_cnt_t                 block_cnt = '0;
  logic           [     CntW-1:0] evt_drops = '0;
  logic           [     CntW-1:0] trig_merges = '0;
  logic                           hist_rd;
  logic           [ HistIdxW-1:0] hist_idx;
  logic           [     CntW-1:0] hist_rdata;
  logic                           slot_rd;
  logic           [ SlotMaxW-1:0] slot_rd_index;
  logic                           slot_rd_busy = 1'b0;
  logic                           slot_rd_done = 1'b0;
  lat_slot_info_t                 slot_info = '0;
  logic                           evt_pop;
  logic           [EvtLevelW-1:0] evt_level = '0;
  logic           [     RecW-1:0] evt_data = '0;
  logic                           evt_valid = 1'b0;
  logic                           stream_busy = 1'b0;
  logic           [   NumSrc-1:0] src_irq = '0;
  logic                           evt_drop = 1'b0;
  logic                           trig_merged = 1'b0;

  gz_lat_regs #(
      .IdW  (IdW),
      .AddrW(AddrW),
      .Slots(Slots)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .psel_i         (psel),
      .penable_i      (penable),
      .pwrite_i       (pwrite),
      .paddr_i        (paddr),
      .pwdata_i       (pwdata),
      .pstrb_i        (pstrb),
      .pprot_i        (3'b010),
      .pready_o       (pready),
      .prdata_o       (prdata),
      .pslverr_o      (pslverr),
      .irq_o          (irq),
      .halt_i         (halt),
      .run_state_o    (run_state),
      .cfg_o          (cfg),
      .clear_o        (clear),
      .settle_o       (settle),
      .stream_en_o    (stream_en),
      .now_i          (now),
      .settling_i     (settling),
      .class_stat_i   (class_stat),
      .total_stat_i   (total_stat),
      .block_cnt_i    (block_cnt),
      .evt_drops_i    (evt_drops),
      .trig_merges_i  (trig_merges),
      .hist_rd_o      (hist_rd),
      .hist_idx_o     (hist_idx),
      .hist_rdata_i   (hist_rdata),
      .slot_rd_o      (slot_rd),
      .slot_rd_index_o(slot_rd_index),
      .slot_rd_busy_i (slot_rd_busy),
      .slot_rd_done_i (slot_rd_done),
      .slot_info_i    (slot_info),
      .evt_pop_o      (evt_pop),
      .evt_level_i    (evt_level),
      .evt_data_i     (evt_data),
      .evt_valid_i    (evt_valid),
      .stream_busy_i  (stream_busy),
      .src_irq_i      (src_irq),
      .evt_drop_i     (evt_drop),
      .trig_merged_i  (trig_merged)
  );

  // HISTOGRAM MODEL
  // A bin read answers two cycles after hist_rd_o; in every other cycle the
  // data is a marker that no bin returns.
  localparam logic [31:0] HistJunk = 32'hDEAD_0BAD;
  logic [1:0] hist_valid_q = '0;
  logic [HistIdxW-1:0] hist_idx_q[2];
  int hist_reads = 0;
  int hist_rd_in_access = 0;

  function automatic logic [31:0] bin_value(logic [HistIdxW-1:0] index);
    return 32'hB100_0000 + 32'(index) * 32'd3 + 32'd1;
  endfunction

  always @(posedge clk) begin
    hist_valid_q  <= {hist_valid_q[0], rst_n && hist_rd};
    hist_idx_q[0] <= hist_idx;
    hist_idx_q[1] <= hist_idx_q[0];
    if (rst_n && hist_rd) begin
      hist_reads <= hist_reads + 1;
      if (penable) hist_rd_in_access <= hist_rd_in_access + 1;
    end
  end

  assign hist_rdata = hist_valid_q[1] ? bin_value(hist_idx_q[1]) : HistJunk;

  // TIMESTAMP AND PULSE COUNTERS
  assign now = now_base + ticks;

  int clears = 0;
  int pops = 0;
  int slot_reads = 0;

  always @(posedge clk) begin
    ticks <= rst_n ? ticks + 64'd1 : '0;
    if (rst_n) begin
      if (clear) clears <= clears + 1;
      if (evt_pop) pops <= pops + 1;
      if (slot_rd) slot_reads <= slot_reads + 1;
    end
  end

  // APB MANAGER
  int         errors = 0;
  // pulses and run state in the completing cycle of the latest write, and the
  // run state just after its edge
  logic       done_clear;
  logic       done_pop;
  logic       done_slot_rd;
  run_state_e state_before;
  run_state_e state_after;
  int         waits;

  task automatic check(string what, logic [31:0] got, logic [31:0] expected);
    if (got !== expected) begin
      $error("%s: got %08h, expected %08h", what, got, expected);
      errors++;
    end
  endtask

  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] data,
                     input logic [3:0] strb, output logic [31:0] rdata, output logic err);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = write ? data : 32'h0;
    pstrb = write ? strb : 4'h0;
    @(negedge clk);
    penable = 1'b1;
    waits   = 0;
    #1;
    while (pready !== 1'b1) begin
      waits++;
      if (waits > 4) begin
        $error("pready stuck low in access to %03h", addr);
        errors++;
        break;
      end
      @(negedge clk);
      #1;
    end
    rdata = prdata;
    err   = pslverr;
    if (write) begin
      done_clear = clear;
      done_pop = evt_pop;
      done_slot_rd = slot_rd;
      state_before = run_state;
    end
    @(posedge clk);
    #1;
    if (write) state_after = run_state;
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic wr(input logic [11:0] addr, input logic [31:0] data, input bit exp_err = 1'b0,
                    input logic [3:0] strb = 4'hF);
    logic [31:0] rdata;
    logic err;
    apb(1'b1, addr, data, strb, rdata, err);
    check($sformatf("pslverr on write %03h", addr), 32'(err), 32'(exp_err));
    check($sformatf("waits on write %03h", addr), waits, 0);
  endtask

  task automatic rd(input logic [11:0] addr, output logic [31:0] data, input bit exp_err = 1'b0);
    logic err;
    apb(1'b0, addr, 32'h0, 4'h0, data, err);
    check($sformatf("pslverr on read %03h", addr), 32'(err), 32'(exp_err));
    check($sformatf("waits on read %03h", addr), waits, addr[11:10] == 2'b10 ? 1 : 0);
  endtask

  task automatic rd_check(input logic [11:0] addr, input logic [31:0] expected);
    logic [31:0] data;
    rd(addr, data);
    check($sformatf("read %03h", addr), data, expected);
  endtask

  task automatic cmd(input int bit_index, input bit exp_refused);
    logic [31:0] error_word;
    wr(12'h018, 32'h3);
    wr(12'h008, 32'h1 << bit_index);
    rd(12'h018, error_word);
    check($sformatf("command %0d refused", bit_index), 32'(error_word[0]), 32'(exp_refused));
  endtask

  // EXPECTED CONFIGURATION
  cfg_t shadow_exp;
  cfg_t reset_cfg;

  function automatic cfg_t cfg_at_reset();
    cfg_t value;
    value.class_map = '0;
    for (int c = 0; c < 8; c++) begin
      value.cls[c].timeout = 32'h0;
      value.cls[c].slow = 32'hFFFF_FFFF;
      value.cls[c].limit = 11'h7FF;
      value.cls[c].bin_linear = 1'b0;
      value.cls[c].bin_shift = 5'h0;
      value.cls[c].bin_base = 32'h0;
    end
    value.trig_en = 7'h7F;
    value.evt_en  = 7'h7F;
    return value;
  endfunction

  task automatic check_cfg(string what, cfg_t expected);
    if (cfg !== expected) begin
      $error("%s: active configuration differs", what);
      errors++;
    end
  endtask

  // writes a random shadow image and records it in shadow_exp
  task automatic write_shadows();
    logic [31:0] value;
    for (int k = 0; k < 16; k++) begin
      value = $urandom();
      wr(12'h080 + 12'(4 * k), value);
      for (int j = 0; j < 8; j++) shadow_exp.class_map[8*k+j] = value[4*j+:3];
    end
    for (int c = 0; c < 8; c++) begin
      logic [11:0] base;
      base  = 12'h100 + 12'(32 * c);
      value = $urandom();
      wr(base, value);
      shadow_exp.cls[c].timeout = value;
      value = $urandom();
      wr(base + 12'h4, value);
      shadow_exp.cls[c].slow = value;
      value = $urandom();
      wr(base + 12'h8, value);
      shadow_exp.cls[c].limit = value[10:0];
      value = $urandom();
      wr(base + 12'hC, value);
      shadow_exp.cls[c].bin_linear = value[0];
      shadow_exp.cls[c].bin_shift = value[12:8];
      value = $urandom();
      wr(base + 12'h10, value);
      shadow_exp.cls[c].bin_base = value;
    end
    value = $urandom();
    wr(12'h020, value);
    shadow_exp.trig_en = value[6:0];
    value = $urandom();
    wr(12'h024, value);
    shadow_exp.evt_en = value[6:0];
  endtask

  // REGISTER TABLES
  typedef struct {
    logic [11:0] addr;
    logic [31:0] reset;
    logic [31:0] mask;   // bits that read back after a write
  } rw_row_t;

  localparam int NumRw = 7;
  rw_row_t rw_rows[NumRw] = '{
      '{12'h014, 32'h0, 32'h0000_1F7F},
      '{12'h01C, 32'h0000_FFFF, 32'h0000_FFFF},
      '{12'h020, 32'h7F, 32'h7F},
      '{12'h024, 32'h7F, 32'h7F},
      '{12'h028, 32'h0, 32'h1},
      '{12'h050, 32'h0, SlotIndexMask},
      '{12'h080, 32'h0, 32'h7777_7777}
  };
  // class configuration offsets, reset values and masks
  logic [31:0] cls_reset[5] = '{32'h0, 32'hFFFF_FFFF, 32'h7FF, 32'h0, 32'h0};
  logic [31:0] cls_mask[5] = '{32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'h7FF, 32'h1F01, 32'hFFFF_FFFF};

  logic [11:0] ro_addr[] = '{
      12'h000,
      12'h004,
      12'h00C,
      12'h02C,
      12'h030,
      12'h040,
      12'h044,
      12'h048,
      12'h04C,
      12'h054,
      12'h058,
      12'h05C,
      12'h060,
      12'h064,
      12'h068,
      12'h200,
      12'h230,
      12'h3F0,
      12'h400,
      12'h404,
      12'h430,
      12'h440,
      12'h45C,
      12'h460,
      12'h464,
      12'h800,
      12'hBFC
  };
  logic [11:0] unmapped[] = '{
      12'h034,
      12'h038,
      12'h03C,
      12'h06C,
      12'h070,
      12'h07C,
      12'h0C0,
      12'h0FC,
      12'h114,
      12'h118,
      12'h11C,
      12'h1F4,
      12'h1FC,
      12'h234,
      12'h238,
      12'h23C,
      12'h3FC,
      12'h434,
      12'h43C,
      12'h468,
      12'h46C,
      12'h500,
      12'h7FC,
      12'hC00,
      12'hFFC
  };

  // WATCHDOG
  initial begin
    int unsigned max_cycles;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 40000;
    repeat (max_cycles) @(posedge clk);
    $error("watchdog: %0d cycles", max_cycles);
    $display("TEST FAILED");
    $finish;
  end

  // RESET CHECKS
  // pready, pslverr and irq stay low in reset, even with an access phase open.
  always @(negedge clk) begin
    if (!rst_n && (pready !== 1'b0 || pslverr !== 1'b0 || irq !== 1'b0)) begin
      $error("APB response or irq high in reset");
      errors++;
    end
  end

  // hist_rd_o only in the setup cycle of a bin read, or re-issued after reset
  always @(negedge clk) begin
    #2;
    if (rst_n && hist_rd && !(psel && !pwrite && paddr[11:10] == 2'b10)) begin
      $error("hist_rd_o outside a bin read");
      errors++;
    end
  end

  // TESTS
  logic [31:0] value;
  int          count;

  initial begin
    reset_cfg  = cfg_at_reset();
    shadow_exp = reset_cfg;

    // ACCESS IN THE FIRST CYCLE AFTER RESET
    // The setup cycle falls in the last cycle of reset and the access phase
    // in the first cycle after it.
    repeat (3) @(posedge clk);
    @(negedge clk);
    psel   = 1'b1;
    paddr  = 12'h000;
    pwrite = 1'b0;
    @(posedge clk);
    #1 rst_n = 1'b1;
    @(negedge clk);
    penable = 1'b1;
    #1;
    check("pready in the first cycle after reset", 32'(pready), 32'h1);
    check("ID in the first cycle after reset", prdata, 32'h475A_4C54);
    check("pslverr in the first cycle after reset", 32'(pslverr), 32'h0);
    @(posedge clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;

    // RESET VALUES
    rd_check(12'h000, 32'h475A_4C54);
    rd_check(12'h004, 32'h0001_0000);
    rd_check(12'h008, 32'h0);
    rd_check(12'h00C, 32'h4);
    rd_check(12'h010, 32'h0);
    rd_check(12'h018, 32'h0);
    rd_check(12'h02C, CapsExp);
    rd_check(12'h030, 32'h0);
    for (int i = 0; i < NumRw; i++) rd_check(rw_rows[i].addr, rw_rows[i].reset);
    for (int k = 0; k < 16; k++) rd_check(12'h080 + 12'(4 * k), 32'h0);
    for (int c = 0; c < 8; c++) begin
      for (int f = 0; f < 5; f++) rd_check(12'h100 + 12'(32 * c + 4 * f), cls_reset[f]);
    end
    for (int i = 0; i < 4; i++) rd_check(12'h040 + 12'(4 * i), 32'h0);
    for (int a = 12'h054; a <= 12'h068; a += 4) rd_check(12'(a), 32'h0);
    rd_check(12'h464, 32'h0);
    for (int a = 12'h200; a < 12'h460; a += 4) begin
      if (a[5:2] <= 4'd12 || a >= 12'h440) rd_check(12'(a), 32'h0);
    end
    check_cfg("after reset", reset_cfg);
    check("run state after reset", 32'(run_state), 32'(ST_DISARMED));
    check("settle_o after reset", 32'(settle), 32'hFFFF);
    check("stream_en_o after reset", 32'(stream_en), 32'h0);
    check("irq after reset", 32'(irq), 32'h0);

    // READ BACK
    for (int i = 0; i < NumRw; i++) begin
      wr(rw_rows[i].addr, 32'hFFFF_FFFF);
      rd_check(rw_rows[i].addr, rw_rows[i].mask);
      wr(rw_rows[i].addr, 32'h0);
      rd_check(rw_rows[i].addr, 32'h0);
      value = $urandom();
      wr(rw_rows[i].addr, value);
      rd_check(rw_rows[i].addr, value & rw_rows[i].mask);
      wr(rw_rows[i].addr, rw_rows[i].reset);
    end
    for (int c = 0; c < 8; c++) begin
      for (int f = 0; f < 5; f++) begin
        logic [11:0] addr;
        addr = 12'h100 + 12'(32 * c + 4 * f);
        wr(addr, 32'hFFFF_FFFF);
        rd_check(addr, cls_mask[f]);
        value = $urandom();
        wr(addr, value);
        rd_check(addr, value & cls_mask[f]);
        wr(addr, cls_reset[f]);
      end
    end
    for (int k = 0; k < 16; k++) begin
      value = $urandom();
      wr(12'h080 + 12'(4 * k), value);
      rd_check(12'h080 + 12'(4 * k), value & 32'h7777_7777);
      wr(12'h080 + 12'(4 * k), 32'h0);
    end
    wr(12'h010, 32'hFFFF_FFFF);
    rd_check(12'h010, 32'h0);
    wr(12'h018, 32'hFFFF_FFFF);
    rd_check(12'h018, 32'h0);
    check_cfg("shadow writes before any ARM", reset_cfg);
    wr(12'h01C, 32'h1234);
    check("settle_o", 32'(settle), 32'h1234);
    wr(12'h028, 32'h1);
    check("stream_en_o", 32'(stream_en), 32'h1);
    wr(12'h028, 32'h0);
    wr(12'h050, 32'hFFFF_FFFF);
    check("slot_rd_index_o", 32'(slot_rd_index), SlotIndexMask);
    wr(12'h050, 32'h0);

    // UNMAPPED AND READ-ONLY
    wr(12'h020, 32'h55);
    wr(12'h01C, 32'h0077);
    foreach (unmapped[i]) begin
      rd(unmapped[i], value, 1'b1);
      check($sformatf("unmapped read data %03h", unmapped[i]), value, 32'h0);
      wr(unmapped[i], 32'hFFFF_FFFF, 1'b1);
    end
    foreach (ro_addr[i]) wr(ro_addr[i], 32'hFFFF_FFFF, 1'b1);
    rd_check(12'h020, 32'h55);
    rd_check(12'h01C, 32'h77);
    rd_check(12'h014, 32'h0);
    rd_check(12'h050, 32'h0);
    rd_check(12'h010, 32'h0);
    rd_check(12'h018, 32'h0);
    for (int k = 0; k < 16; k++) rd_check(12'h080 + 12'(4 * k), 32'h0);
    for (int c = 0; c < 8; c++) begin
      for (int f = 0; f < 5; f++) rd_check(12'h100 + 12'(32 * c + 4 * f), cls_reset[f]);
    end
    check("run state after error writes", 32'(run_state), 32'(ST_DISARMED));
    check("no pulses from error writes", clears + pops + slot_reads, 0);
    wr(12'h020, 32'h7F);
    wr(12'h01C, 32'hFFFF);

    // STROBES
    wr(12'h01C, 32'h1234_5678, 1'b0, 4'b0010);
    rd_check(12'h01C, 32'h0000_56FF);
    wr(12'h01C, 32'hFFFF_FFFF);
    wr(12'h080, 32'h7654_3210, 1'b0, 4'b0101);
    rd_check(12'h080, 32'h0054_0010);
    wr(12'h080, 32'h0);
    wr(12'h100, 32'hFFFF_FFFF);
    wr(12'h100, 32'h1234_5678, 1'b0, 4'b1001);
    rd_check(12'h100, 32'h12FF_FF78);
    wr(12'h100, 32'h0);
    wr(12'h10C, 32'h0000_1F01, 1'b0, 4'b0010);
    rd_check(12'h10C, 32'h0000_1F00);
    wr(12'h10C, 32'h0000_1F01, 1'b0, 4'b0001);
    rd_check(12'h10C, 32'h0000_1F01);
    wr(12'h10C, 32'h0);
    wr(12'h014, 32'h0000_1FFF, 1'b0, 4'b0010);
    rd_check(12'h014, 32'h0000_1F00);
    wr(12'h014, 32'h0);
    wr(12'h008, 32'h1, 1'b0, 4'b0000);
    rd_check(12'h018, 32'h0);
    check("no ARM without strobes", 32'(run_state), 32'(ST_DISARMED));
    wr(12'h008, 32'h0000_0101, 1'b0, 4'b0001);
    check("ARM from the strobed byte", 32'(run_state), 32'(ST_ARMED));
    rd_check(12'h018, 32'h0);
    wr(12'h008, 32'h2);
    check("DISARM", 32'(run_state), 32'(ST_DISARMED));

    // COMMAND REFUSALS
    wr(12'h008, 32'h0);
    rd_check(12'h018, 32'h0);
    rd_check(12'h010, 32'h0);
    wr(12'h008, 32'h3);
    rd_check(12'h018, 32'h1);
    rd_check(12'h010, 32'h100);
    check("two bits change nothing", 32'(run_state), 32'(ST_DISARMED));
    wr(12'h018, 32'h1);
    wr(12'h010, 32'h100);
    rd_check(12'h010, 32'h0);
    wr(12'h008, 32'h20);
    rd_check(12'h018, 32'h1);
    wr(12'h018, 32'h1);
    wr(12'h008, 32'h8000_0004);
    rd_check(12'h018, 32'h1);
    check("no clear on a refused word", clears, 0);
    cmd(1, 1'b1);
    check("DISARM refused in DISARMED", 32'(run_state), 32'(ST_DISARMED));
    cmd(0, 1'b0);
    check("ARM takes effect at the write edge", 32'(state_after), 32'(ST_ARMED));
    check("state before the ARM edge", 32'(state_before), 32'(ST_DISARMED));
    cmd(0, 1'b1);
    check("ARM refused in ARMED", 32'(run_state), 32'(ST_ARMED));
    cmd(1, 1'b0);
    check("DISARM at the write edge", 32'(state_after), 32'(ST_DISARMED));
    check("state before the DISARM edge", 32'(state_before), 32'(ST_ARMED));
    wr(12'h010, 32'hFFFF_FFFF);

    // CLEAR
    for (int s = 0; s < 2; s++) begin
      count = clears;
      cmd(2, 1'b0);
      check("clear_o in the completing cycle", 32'(done_clear), 32'h1);
      check("one clear pulse", clears - count, 1);
      wr(12'h008, 32'h1);
    end
    wr(12'h008, 32'h2);
    check("no clear pulse from other commands", clears, 2);

    // EVENT POP
    evt_level = 9'd0;
    cmd(3, 1'b1);
    rd_check(12'h018, 32'h3);
    check("no pop on an empty FIFO", pops, 0);
    evt_level = 9'd5;
    wr(12'h028, 32'h1);
    cmd(3, 1'b1);
    rd_check(12'h018, 32'h1);
    wr(12'h028, 32'h0);
    stream_busy = 1'b1;
    cmd(3, 1'b1);
    rd_check(12'h018, 32'h1);
    stream_busy = 1'b0;
    cmd(3, 1'b0);
    check("evt_pop_o in the completing cycle", 32'(done_pop), 32'h1);
    check("one pop", pops, 1);
    evt_level = 9'd256;
    cmd(3, 1'b0);
    check("pop from a full FIFO", pops, 2);
    evt_level = 9'd0;
    wr(12'h018, 32'h3);
    wr(12'h010, 32'hFFFF_FFFF);

    // EVENT DATA AND STATUS
    evt_data = 128'h0123_4567_89AB_CDEF_FEDC_BA98_7654_3210;
    evt_valid = 1'b1;
    evt_level = 9'h1A5;
    settling = 1'b0;
    slot_rd_busy = 1'b1;
    stream_busy = 1'b1;
    rd_check(12'h040, 32'h7654_3210);
    rd_check(12'h044, 32'hFEDC_BA98);
    rd_check(12'h048, 32'h89AB_CDEF);
    rd_check(12'h04C, 32'h0123_4567);
    rd_check(12'h030, 32'h1);
    rd_check(12'h00C, 32'h01A5_0018);
    wr(12'h008, 32'h1);
    rd_check(12'h00C, 32'h01A5_0019);
    wr(12'h008, 32'h2);
    evt_valid = 1'b0;
    settling = 1'b1;
    slot_rd_busy = 1'b0;
    stream_busy = 1'b0;
    evt_level = '0;
    rd_check(12'h00C, 32'h4);

    // SLOT READ
    wr(12'h050, 32'h2A);
    slot_rd_busy = 1'b1;
    cmd(4, 1'b1);
    check("no slot read while busy", slot_reads, 0);
    rd_check(12'h054, 32'h1);
    slot_rd_busy = 1'b0;
    cmd(4, 1'b0);
    check("slot_rd_o in the completing cycle", 32'(done_slot_rd), 32'h1);
    check("slot_rd_index_o", 32'(slot_rd_index), 32'h2A);
    check("one slot read", slot_reads, 1);
    wr(12'h010, 32'hFFFF_FFFF);
    slot_rd_busy = 1'b1;
    repeat (3) @(negedge clk);
    slot_rd_busy = 1'b0;
    slot_rd_done = 1'b1;
    @(negedge clk);
    slot_rd_done = 1'b0;
    rd_check(12'h054, 32'h2);
    rd_check(12'h010, 32'h1000);
    slot_info.valid = 1'b1;
    slot_info.reported = 1'b0;
    slot_info.old = 1'b1;
    slot_info.changed = 1'b1;
    slot_info.cls = 3'd5;
    slot_info.opcode = 7'h5A;
    slot_info.id = 12'hABC;
    slot_info.start = 32'h1111_2222;
    slot_info.age = 32'h3333_4444;
    slot_info.addr = 64'h5555_6666_7777_8888;
    rd_check(12'h058, 32'h0ABC_5A5D);
    rd_check(12'h05C, 32'h1111_2222);
    rd_check(12'h060, 32'h3333_4444);
    rd_check(12'h064, 32'h7777_8888);
    rd_check(12'h068, 32'h5555_6666);
    cmd(4, 1'b0);
    rd_check(12'h054, 32'h0);
    check("two slot reads", slot_reads, 2);
    wr(12'h010, 32'hFFFF_FFFF);
    wr(12'h018, 32'h3);

    // SHADOWS AND ARM
    write_shadows();
    check_cfg("shadow writes while DISARMED", reset_cfg);
    wr(12'h008, 32'h1);
    check_cfg("after ARM", shadow_exp);
    begin
      cfg_t armed_cfg;
      armed_cfg = shadow_exp;
      write_shadows();
      check_cfg("shadow writes while ARMED", armed_cfg);
      wr(12'h008, 32'h4);
      wr(12'h008, 32'h2);
      check_cfg("after DISARM", armed_cfg);
    end
    wr(12'h008, 32'h1);
    check_cfg("after the second ARM", shadow_exp);
    wr(12'h008, 32'h2);

    // HALT
    halt = 1'b1;
    repeat (3) @(negedge clk);
    halt = 1'b0;
    check("halt ignored while DISARMED", 32'(run_state), 32'(ST_DISARMED));
    rd_check(12'h010, 32'h0);
    wr(12'h008, 32'h1);
    @(negedge clk);
    halt = 1'b1;
    @(negedge clk);
    halt = 1'b0;
    check("HALTED", 32'(run_state), 32'(ST_HALTED));
    rd_check(12'h010, 32'h200);
    rd_check(12'h00C, 32'h7);
    cmd(2, 1'b0);
    check("CLEAR in HALTED", clears, 4);
    halt = 1'b1;
    @(negedge clk);
    halt = 1'b0;
    check("halt ignored while HALTED", 32'(run_state), 32'(ST_HALTED));
    wr(12'h010, 32'h200);
    rd_check(12'h010, 32'h0);
    cmd(0, 1'b0);
    check("ARM from HALTED", 32'(run_state), 32'(ST_ARMED));
    check_cfg("ARM from HALTED copies the shadows", shadow_exp);
    halt = 1'b1;
    @(negedge clk);
    halt = 1'b0;
    cmd(1, 1'b0);
    check("DISARM from HALTED", 32'(run_state), 32'(ST_DISARMED));
    wr(12'h010, 32'hFFFF_FFFF);

    // halt_i and DISARM at one edge
    wr(12'h008, 32'h1);
    fork
      wr(12'h008, 32'h2);
      begin
        @(negedge clk);
        @(negedge clk);
        halt = 1'b1;
        @(negedge clk);
        halt = 1'b0;
      end
    join
    check("DISARM wins over halt", 32'(run_state), 32'(ST_DISARMED));
    rd_check(12'h010, 32'h0);

    // halt at the edge of an ARM write from DISARMED is ignored
    fork
      wr(12'h008, 32'h1);
      begin
        @(negedge clk);
        @(negedge clk);
        halt = 1'b1;
        @(negedge clk);
        halt = 1'b0;
      end
    join
    check("ARM with halt from DISARMED", 32'(run_state), 32'(ST_ARMED));
    rd_check(12'h010, 32'h0);
    wr(12'h008, 32'h2);

    // INTERRUPT
    for (int b = 0; b < 13; b++) begin
      if (b == 7 || b == 8 || b == 9) continue;
      @(negedge clk);
      if (b < 7) src_irq[b] = 1'b1;
      if (b == 10) evt_drop = 1'b1;
      if (b == 11) trig_merged = 1'b1;
      if (b == 12) slot_rd_done = 1'b1;
      @(negedge clk);
      src_irq = '0;
      evt_drop = 1'b0;
      trig_merged = 1'b0;
      slot_rd_done = 1'b0;
      rd_check(12'h010, 32'h1 << b);
      check("irq with the bit disabled", 32'(irq), 32'h0);
      wr(12'h014, 32'h1 << b);
      check("irq with the bit enabled", 32'(irq), 32'h1);
      wr(12'h014, ~(32'h1 << b));
      check("irq with other bits enabled", 32'(irq), 32'h0);
      wr(12'h014, 32'h0);
      wr(12'h010, 32'h1 << b);
      rd_check(12'h010, 32'h0);
    end
    wr(12'h014, 32'h1F7F);
    check("irq with nothing set", 32'(irq), 32'h0);

    // a set at the edge of its clear wins
    @(negedge clk);
    src_irq = 7'h41;
    @(negedge clk);
    src_irq = '0;
    fork
      wr(12'h010, 32'h41);
      begin
        @(negedge clk);
        @(negedge clk);
        src_irq = 7'h01;
        @(negedge clk);
        src_irq = '0;
      end
    join
    rd_check(12'h010, 32'h01);
    check("irq after the clear that lost", 32'(irq), 32'h1);
    wr(12'h010, 32'h1);
    rd_check(12'h010, 32'h0);
    check("irq after the clear", 32'(irq), 32'h0);
    wr(12'h014, 32'h0);

    // STATISTICS
    for (int b = 0; b < 9; b++) begin
      lat_stat_t s;
      s.compl = {16'hC000 + 16'(b), 32'hC100_0000 + 32'(b)};
      s.lat_sum = {32'h5000_0000 + 32'(b), 32'h5100_0000 + 32'(b)};
      s.lat_min = 32'h3100_0000 + 32'(b);
      s.lat_max = 32'h3200_0000 + 32'(b);
      s.errors = 32'hE000_0000 + 32'(b);
      s.retries = 32'hE100_0000 + 32'(b);
      s.abandoned = 32'hAB00_0000 + 32'(b);
      s.requests = {16'hD000 + 16'(b), 32'hD100_0000 + 32'(b)};
      s.outstanding = 11'h100 + 11'(b);
      s.hwm = 11'h400 + 11'(b);
      if (b < 8) class_stat[b] = s;
      else total_stat = s;
    end
    block_cnt.untracked = 32'h0A00_0001;
    block_cnt.duplicates = 32'h0A00_0002;
    block_cnt.orphans = 32'h0A00_0003;
    block_cnt.stale = 32'h0A00_0004;
    block_cnt.unmatched = 32'h0A00_0005;
    block_cnt.timeouts = 32'h0A00_0006;
    evt_drops = 32'h0A00_0007;
    trig_merges = 32'h0A00_0008;
    for (int b = 0; b < 9; b++) begin
      logic [11:0] base;
      base = (b < 8) ? 12'h200 + 12'(64 * b) : 12'h400;
      rd_check(base + 12'h00, 32'hC100_0000 + 32'(b));
      rd_check(base + 12'h04, 32'h0000_C000 + 32'(b));
      rd_check(base + 12'h08, 32'h5100_0000 + 32'(b));
      rd_check(base + 12'h0C, 32'h5000_0000 + 32'(b));
      rd_check(base + 12'h10, 32'h3100_0000 + 32'(b));
      rd_check(base + 12'h14, 32'h3200_0000 + 32'(b));
      rd_check(base + 12'h18, 32'hE000_0000 + 32'(b));
      rd_check(base + 12'h1C, 32'hE100_0000 + 32'(b));
      rd_check(base + 12'h20, 32'hAB00_0000 + 32'(b));
      rd_check(base + 12'h24, 32'hD100_0000 + 32'(b));
      rd_check(base + 12'h28, 32'h0000_D000 + 32'(b));
      rd_check(base + 12'h2C, 32'h100 + 32'(b));
      rd_check(base + 12'h30, 32'h400 + 32'(b));
    end
    for (int i = 0; i < 8; i++) rd_check(12'h440 + 12'(4 * i), 32'h0A00_0001 + 32'(i));

    // HOLDING REGISTER
    rd_check(12'h2C0, 32'hC100_0003);
    class_stat[3].compl[47:32] = 16'h7777;
    rd_check(12'h2C4, 32'h0000_C003);
    rd_check(12'h20C, 32'h0000_C003);
    rd_check(12'h464, 32'h0000_C003);
    rd_check(12'h2C8, 32'h5100_0003);
    class_stat[3].lat_sum[63:32] = 32'h9999_9999;
    rd_check(12'h2C4, 32'h5000_0003);
    rd_check(12'h424, 32'hD100_0008);
    rd_check(12'h428, 32'h0000_D008);
    rd_check(12'h2C0, 32'hC100_0003);
    rd_check(12'h2C4, 32'h0000_7777);
    rd_check(12'h010, 32'h0);
    rd_check(12'h404, 32'h0000_7777);
    begin
      logic [31:0] ts_lo;
      logic [31:0] ts_hi;
      logic [63:0] ts_before;
      @(negedge clk);
      now_base = 64'h0000_0012_FFFF_FFF8 - ticks;
      #1;
      ts_before = now;
      rd(12'h460, ts_lo);
      rd(12'h464, ts_hi);
      if ({ts_hi, ts_lo} < ts_before || {ts_hi, ts_lo} > ts_before + 64'd8) begin
        $error("TIMESTAMP %08h_%08h outside the read window", ts_hi, ts_lo);
        errors++;
      end
      check("TIMESTAMP across the carry", ts_hi, 32'h12);
      repeat (10) @(negedge clk);
      rd_check(12'h464, 32'h12);
      rd(12'h460, ts_lo);
      rd_check(12'h464, 32'h13);
    end

    // HISTOGRAM READS
    count = hist_reads;
    for (int i = 0; i < 256; i += 17) rd_check(12'h800 + 12'(4 * i), bin_value(HistIdxW'(i)));
    rd_check(12'hBFC, bin_value(8'd255));
    rd_check(12'h000, 32'h475A_4C54);
    check("one bin read a transfer", hist_reads - count, 17);
    check("no bin read in an access phase", hist_rd_in_access, 0);
    wr(12'h900, 32'h1, 1'b1);
    check("no bin read on a write", hist_reads - count, 17);

    // RESET WITH A BIN READ OPEN
    // The setup cycle and two access cycles fall in reset; the read is issued
    // again after reset and completes one cycle later than usual.
    wr(12'h008, 32'h1);
    wr(12'h010, 32'h0);
    @(negedge clk);
    src_irq = 7'h7F;
    @(negedge clk);
    src_irq = '0;
    wr(12'h014, 32'h1F7F);
    check("irq before the second reset", 32'(irq), 32'h1);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = 12'h800 + 12'(4 * 77);
    #1 rst_n = 1'b0;
    @(negedge clk);
    penable = 1'b1;
    repeat (2) @(negedge clk);
    @(posedge clk);
    #1 rst_n = 1'b1;
    count = 0;
    @(negedge clk);
    #1;
    while (pready !== 1'b1 && count < 5) begin
      count++;
      @(negedge clk);
      #1;
    end
    check("waits of a bin read opened in reset", count, 2);
    check("bin read opened in reset", prdata, bin_value(8'd77));
    @(posedge clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;
    check("irq after the second reset", 32'(irq), 32'h0);
    check("run state after the second reset", 32'(run_state), 32'(ST_DISARMED));
    check_cfg("active configuration after the second reset", reset_cfg);
    rd_check(12'h010, 32'h0);
    rd_check(12'h014, 32'h0);
    rd_check(12'h020, 32'h7F);
    rd_check(12'h080, 32'h0);
    rd_check(12'h464, 32'h0);
    rd_check(12'h808, bin_value(8'd2));

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
