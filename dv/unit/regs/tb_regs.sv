// Unit testbench for the APB register file.
module tb_regs;
  import gz_pkg::*;

  // REGISTER TABLE
  // Offsets and reset values are written out here from the register map, not
  // taken from the package.
  typedef struct {
    logic [11:0] addr;
    logic [31:0] reset;
    bit          writable;
    logic [31:0] mask;      // bits that read back after a write
  } reg_row_t;

  localparam int NumRows = 29;
  reg_row_t rows[NumRows] = '{
      '{12'h000, 32'h475A_4C41, 1'b0, 32'h0},
      '{12'h004, 32'h0001_0000, 1'b0, 32'h0},
      '{12'h008, 32'h0, 1'b1, 32'h0},
      '{12'h014, 32'h0, 1'b1, 32'h001F_FFFF},
      '{12'h020, 32'h0302_0100, 1'b1, 32'h1F1F_1F1F},
      '{12'h024, 32'h0706_0504, 1'b1, 32'h1F1F_1F1F},
      '{12'h028, 32'hFFFF_FFFF, 1'b1, 32'hFFFF_FFFF},
      '{12'h02C, 32'hFFFF_FFFF, 1'b1, 32'hFFFF_FFFF},
      '{12'h030, 32'h0, 1'b1, 32'hFFFF_FFFF},
      '{12'h034, 32'h0, 1'b1, 32'hFFFF_FFFF},
      '{12'h038, 32'h0, 1'b1, 32'hFFFF_FFFF},
      '{12'h03C, 32'h0, 1'b1, 32'hFFFF_FFFF},
      '{12'h048, 32'h3F, 1'b1, 32'h3F},
      '{12'h04C, 32'hFF, 1'b1, 32'hFF},
      '{12'h060, 32'h0, 1'b1, 32'h3},
      '{12'h064, 32'h0, 1'b1, 32'h1FFF},
      '{12'h090, 32'h0, 1'b1, 32'hFFFF_FFFF},
      '{12'h094, 32'h0, 1'b1, 32'hFFFF_FFFF},
      '{12'h098, 32'h0, 1'b1, 32'hFFFF_FFFF},
      '{12'h09C, 32'h0, 1'b1, 32'hFFFF_FFFF},
      '{12'h0A0, 32'h0, 1'b1, 32'h3},
      '{12'h0A4, 32'h0, 1'b1, 32'hFFFF_FFFF},
      '{12'h0A8, 32'h0, 1'b1, 32'hFFFF},
      '{12'h1C0, 32'h0, 1'b1, 32'h1},
      '{12'h1C4, 32'h0, 1'b1, 32'hFFFF_FFF0},
      '{12'h1C8, 32'h0, 1'b1, 32'hFFFF},
      '{12'h1D0, 32'h0, 1'b1, 32'hFFFF_FFFF},
      '{12'h1D8, 32'h800, 1'b1, 32'hFFFF_FFFF},
      '{12'h1E4, 32'h0, 1'b1, 32'h3}
  };

  // read-only registers and their reset value with idle unit inputs
  localparam int NumRoRows = 20;
  logic [11:0] ro_addr[NumRoRows] = '{
      12'h00C,
      12'h010,
      12'h018,
      12'h068,
      12'h070,
      12'h08C,
      12'h0B0,
      12'h0BC,
      12'h0C0,
      12'h100,
      12'h118,
      12'h130,
      12'h140,
      12'h168,
      12'h16C,
      12'h180,
      12'h19C,
      12'h1D4,
      12'h1E0,
      12'h1E8
  };
  logic [31:0] ro_reset[NumRoRows] = '{
      32'h80,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'h0,
      32'd2048,
      32'h0,
      32'h0,
      32'h0,
      32'h1,
      32'h0
  };
  logic [11:0] unmapped[8] = '{
      12'h01C,
      12'h050,
      12'h06C,
      12'h0C4,
      12'h170,
      12'h1A0,
      12'h1EC,
      12'hFFC
  };

  // DUT AND STUBS
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  logic                         psel = 1'b0;
  logic                         penable = 1'b0;
  logic                         pwrite = 1'b0;
  logic         [    AddrW-1:0] paddr = '0;
  logic         [         31:0] pwdata = '0;
  logic         [          3:0] pstrb = '0;
  logic                         pready;
  logic         [         31:0] prdata;
  logic                         pslverr;
  logic                         irq;

  cfg_t                         cfg;
  logic                         cmd_arm;
  logic                         cmd_disarm;
  logic                         cmd_clear;
  logic                         cmd_preload;
  logic                         cmd_err;
  logic                         refuse_ctrl = 1'b0;
  logic         [     VecW-1:0] pre_from_vec;
  logic         [     VecW-1:0] pre_to_vec;
  preload_t                     preload;
  logic                         pre_busy = 1'b0;
  logic                         pre_done = 1'b0;
  pre_status_e                  pre_status = PRE_OK;
  run_state_e                   run_state = RUN_DISARMED;
  logic                         halted_pulse = 1'b0;
  logic                         disarmed_pulse = 1'b0;
  logic         [      TsW-1:0] timestamp = '0;

  logic                         state_rd_req;
  logic         [      IdW-1:0] state_rd_index;
  logic                         state_rd_ack = 1'b0;
  state_entry_t                 state_rd_data;
  logic                         trans_rd_req;
  logic         [TransIdxW-1:0] trans_rd_index;
  logic                         trans_rd_ack = 1'b0;
  trans_entry_t                 trans_rd_data;
  logic                         dir_rd_req;
  logic         [  DirIdxW-1:0] dir_rd_index;
  logic                         dir_rd_ack = 1'b0;
  dir_entry_t                   dir_rd_data;
  logic                         chunk_rd_req;
  logic         [   ChunkW-1:0] chunk_rd_index;
  logic                         chunk_rd_ack = 1'b0;
  chunk_entry_t                 chunk_rd_data;

  logic                         evt_pop;
  logic                         evt_empty = 1'b1;
  logic                         evt_data_valid = 1'b0;
  evt_rec_t                     evt_data = '0;

  trace_cfg_t                   trace_cfg;
  logic                         trace_err_clr;
  logic                         sweep_start;
  tbl_sel_e                     sweep_sel;
  logic                         sweep_cancel;

  probe_stat_t                  probe_stat = '0;
  dict_stat_t                   dict_stat = '0;
  trans_stat_t                  trans_stat = '0;
  trig_stat_t                   trig_stat = '0;
  match_stat_t                  match_stat;
  trace_stat_t                  trace_stat;

  initial begin
    match_stat = '0;
    match_stat.pool_free = 12'd2048;
    trace_stat = '0;
    trace_stat.idle = 1'b1;
  end

  assign cmd_err = refuse_ctrl && (cmd_arm || cmd_disarm || cmd_clear || cmd_preload);

  gz_regs dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .psel_i          (psel),
      .penable_i       (penable),
      .pwrite_i        (pwrite),
      .paddr_i         (paddr),
      .pwdata_i        (pwdata),
      .pstrb_i         (pstrb),
      .pprot_i         (3'b010),
      .pready_o        (pready),
      .prdata_o        (prdata),
      .pslverr_o       (pslverr),
      .irq_o           (irq),
      .cfg_o           (cfg),
      .cmd_arm_o       (cmd_arm),
      .cmd_disarm_o    (cmd_disarm),
      .cmd_clear_o     (cmd_clear),
      .cmd_preload_o   (cmd_preload),
      .cmd_err_i       (cmd_err),
      .pre_from_vec_o  (pre_from_vec),
      .pre_to_vec_o    (pre_to_vec),
      .preload_o       (preload),
      .pre_busy_i      (pre_busy),
      .pre_done_i      (pre_done),
      .pre_status_i    (pre_status),
      .state_i         (run_state),
      .halted_pulse_i  (halted_pulse),
      .disarmed_pulse_i(disarmed_pulse),
      .timestamp_i     (timestamp),
      .state_rd_req_o  (state_rd_req),
      .state_rd_index_o(state_rd_index),
      .state_rd_ack_i  (state_rd_ack),
      .state_rd_data_i (state_rd_data),
      .trans_rd_req_o  (trans_rd_req),
      .trans_rd_index_o(trans_rd_index),
      .trans_rd_ack_i  (trans_rd_ack),
      .trans_rd_data_i (trans_rd_data),
      .dir_rd_req_o    (dir_rd_req),
      .dir_rd_index_o  (dir_rd_index),
      .dir_rd_ack_i    (dir_rd_ack),
      .dir_rd_data_i   (dir_rd_data),
      .chunk_rd_req_o  (chunk_rd_req),
      .chunk_rd_index_o(chunk_rd_index),
      .chunk_rd_ack_i  (chunk_rd_ack),
      .chunk_rd_data_i (chunk_rd_data),
      .evt_pop_o       (evt_pop),
      .evt_empty_i     (evt_empty),
      .evt_data_valid_i(evt_data_valid),
      .evt_data_i      (evt_data),
      .trace_cfg_o     (trace_cfg),
      .trace_err_clr_o (trace_err_clr),
      .sweep_start_o   (sweep_start),
      .sweep_sel_o     (sweep_sel),
      .sweep_cancel_o  (sweep_cancel),
      .probe_stat_i    (probe_stat),
      .dict_stat_i     (dict_stat),
      .trans_stat_i    (trans_stat),
      .trig_stat_i     (trig_stat),
      .match_stat_i    (match_stat),
      .trace_stat_i    (trace_stat)
  );

  // table read ports answer after a few cycles with data made from the index
  int read_delay = 3;
  int read_wait = 0;
  logic [3:0] read_reqs;

  assign read_reqs = {state_rd_req, trans_rd_req, dir_rd_req, chunk_rd_req};

  always_comb begin
    state_rd_data = '0;
    state_rd_data.valid = 1'b1;
    state_rd_data.vec = {32'hA5A5_0000, 21'd0, state_rd_index};
    state_rd_data.count = 48'hBEEF_1234_5678;
    trans_rd_data = '0;
    trans_rd_data.valid = 1'b1;
    trans_rd_data.forbidden = 1'b1;
    trans_rd_data.from_id = 11'd7;
    trans_rd_data.to_id = trans_rd_index[IdW-1:0];
    trans_rd_data.count = 48'h0102_0304_0506;
    dir_rd_data = '0;
    dir_rd_data.valid = 1'b1;
    dir_rd_data.signature = {32'd0, dir_rd_index} | 44'hABC_0000_0000;
    dir_rd_data.head = 11'h155;
    dir_rd_data.length_m1 = 8'hC3;
    dir_rd_data.runaway = 1'b1;
    dir_rd_data.count = 48'h7777_0000_0009;
    chunk_rd_data.tokens[0] = 16'h1000;
    chunk_rd_data.tokens[1] = 16'h2001;
    chunk_rd_data.tokens[2] = 16'h3002;
    chunk_rd_data.tokens[3] = {5'd0, chunk_rd_index};
    chunk_rd_data.next = 11'h2AA;
  end

  always @(posedge clk) begin
    state_rd_ack <= 1'b0;
    trans_rd_ack <= 1'b0;
    dir_rd_ack   <= 1'b0;
    chunk_rd_ack <= 1'b0;
    if (read_reqs != 0 && !(state_rd_ack || trans_rd_ack || dir_rd_ack || chunk_rd_ack)) begin
      if (read_wait >= read_delay) begin
        state_rd_ack <= state_rd_req;
        trans_rd_ack <= trans_rd_req;
        dir_rd_ack <= dir_rd_req;
        chunk_rd_ack <= chunk_rd_req;
        read_wait <= 0;
      end else begin
        read_wait <= read_wait + 1;
      end
    end
  end

  // event FIFO returns a popped record in the cycle after the pop, as the
  // trigger unit does
  int pops = 0;

  always @(posedge clk) begin
    evt_data_valid <= rst_n && evt_pop;
    if (rst_n && evt_pop) begin
      pops <= pops + 1;
      evt_data <= evt_rec_t'({4'h1, 60'd0, 32'hC0DE_0001 + 32'(pops), 32'h5A5A_0001});
    end
  end

  // pulse counters
  int arm_pulses = 0;
  int sweep_pulses = 0;
  int cancel_pulses = 0;
  int err_clr_pulses = 0;
  int cmd_pulse_cycles = 0;

  // Pulses are counted only out of reset, because the flops start from random
  // values until the first edge in reset.
  always @(posedge clk) begin
    if (rst_n) begin
      if (cmd_arm) arm_pulses <= arm_pulses + 1;
      if (sweep_start) sweep_pulses <= sweep_pulses + 1;
      if (sweep_cancel) cancel_pulses <= cancel_pulses + 1;
      if (trace_err_clr) err_clr_pulses <= err_clr_pulses + 1;
      if (cmd_arm || cmd_disarm || cmd_clear || cmd_preload) begin
        cmd_pulse_cycles <= cmd_pulse_cycles + 1;
      end
    end
  end

  // APB MANAGER
  int   errors = 0;
  logic cmd_seen;  // a run control pulse in the access cycle

  task automatic check(string what, logic [31:0] got, logic [31:0] expected);
    if (got !== expected) begin
      $display("ERROR %s: got %08h, expected %08h", what, got, expected);
      errors++;
    end
  endtask

  // Setup phase from now on, access phase from the next falling edge
  task automatic apb_setup(input bit write, input logic [11:0] addr, input logic [31:0] data,
                           input logic [3:0] strb);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = write ? data : 32'h0;
    pstrb = write ? strb : 4'h0;
    @(negedge clk);
    penable = 1'b1;
  endtask

  // The access completes at the next rising edge
  task automatic apb_finish();
    @(posedge clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] data,
                     input logic [3:0] strb, output logic [31:0] rdata, output logic err);
    @(negedge clk);
    apb_setup(write, addr, data, strb);
    #1;
    if (pready !== 1'b1) begin
      $display("ERROR pready low in access to %03h", addr);
      errors++;
    end
    rdata = prdata;
    err = pslverr;
    cmd_seen = cmd_arm || cmd_disarm || cmd_clear || cmd_preload;
    apb_finish();
  endtask

  task automatic wr(input logic [11:0] addr, input logic [31:0] data, input bit exp_err = 1'b0,
                    input logic [3:0] strb = 4'hF);
    logic [31:0] rdata;
    logic err;
    apb(1'b1, addr, data, strb, rdata, err);
    check($sformatf("pslverr on write %03h", addr), 32'(err), 32'(exp_err));
  endtask

  task automatic rd(input logic [11:0] addr, output logic [31:0] data, input bit exp_err = 1'b0);
    logic err;
    apb(1'b0, addr, 32'h0, 4'h0, data, err);
    check($sformatf("pslverr on read %03h", addr), 32'(err), 32'(exp_err));
  endtask

  task automatic rd_check(input logic [11:0] addr, input logic [31:0] expected);
    logic [31:0] data;
    rd(addr, data);
    check($sformatf("read %03h", addr), data, expected);
  endtask

  // A transfer in reset: the access phase is held for three cycles, in each of
  // which pready and pslverr must be low, and then abandoned.
  task automatic apb_in_reset(input bit write, input logic [11:0] addr, input logic [31:0] data);
    string what;
    if (write) what = $sformatf("write %03h", addr);
    else what = $sformatf("read %03h", addr);
    @(negedge clk);
    apb_setup(write, addr, data, 4'hF);
    repeat (3) begin
      #1;
      check({"pready in reset, ", what}, 32'(pready), 32'h0);
      check({"pslverr in reset, ", what}, 32'(pslverr), 32'h0);
      @(negedge clk);
    end
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  // TESTS
  logic [31:0] value;
  int          arms_before;

  initial begin
    int unsigned max_cycles;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 20000;
    fork
      begin
        repeat (max_cycles) @(posedge clk);
        $display("ERROR watchdog: %0d cycles", max_cycles);
        $display("TEST FAILED");
        $finish;
      end
    join_none
  end

  initial begin
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;

    // pready and a transfer in the first cycle out of reset
    #1;
    check("pready after reset", 32'(pready), 32'h1);

    // RESET VALUES
    for (int i = 0; i < NumRows; i++) begin
      rd_check(rows[i].addr, rows[i].addr == 12'h008 ? 32'h0 : rows[i].reset);
    end
    rd_check(12'h040, 32'h0002_0010);
    rd_check(12'h044, 32'h8);
    rd_check(12'h1CC, 32'h1000);
    for (int i = 0; i < NumRoRows; i++) begin
      rd_check(ro_addr[i], ro_reset[i]);
    end
    check("irq after reset", 32'(irq), 32'h0);
    check("cfg lane 7", 32'(cfg.lane_sel[7]), 32'd7);
    check("cfg threshold", 32'(cfg.idle_threshold), 32'd16);
    check("cfg learn", 32'(cfg.learn_en), 32'd1);
    check("cfg depth", 32'(cfg.max_depth), 32'd8);
    check("trace size", trace_cfg.size, 32'h1000);

    // READ BACK
    for (int i = 0; i < NumRows; i++) begin
      if (rows[i].writable && rows[i].addr != 12'h008 && rows[i].addr != 12'h1C0 &&
          rows[i].addr != 12'h1E4) begin
        wr(rows[i].addr, 32'hFFFF_FFFF);
        rd_check(rows[i].addr, rows[i].mask);
        wr(rows[i].addr, 32'h0);
        rd_check(rows[i].addr, 32'h0);
      end
    end
    rd_check(12'h00C, 32'h80);

    // UNMAPPED AND READ-ONLY
    wr(12'h020, 32'h0403_0201);
    for (int i = 0; i < 8; i++) begin
      rd(unmapped[i], value, 1'b1);
      check("unmapped read data", value, 32'h0);
      wr(unmapped[i], 32'hFFFF_FFFF, 1'b1);
    end
    for (int i = 0; i < NumRoRows; i++) begin
      if (ro_addr[i] != 12'h010 && ro_addr[i] != 12'h018) begin
        wr(ro_addr[i], 32'hFFFF_FFFF, 1'b1);
      end
    end
    wr(12'h000, 32'h0, 1'b1);
    rd_check(12'h020, 32'h0403_0201);
    rd_check(12'h010, 32'h0);
    rd_check(12'h008, 32'h0);
    check("no command from unmapped writes", 32'(cmd_pulse_cycles), 32'h0);

    // ILLEGAL VALUES
    wr(12'h040, 32'h0000_0001, 1'b1);
    wr(12'h040, 32'h0003_0000, 1'b1);
    rd_check(12'h040, 32'h0002_0010);
    wr(12'h040, 32'h0001_0002);
    rd_check(12'h040, 32'h0001_0002);
    wr(12'h040, 32'h0003_03FF);
    rd_check(12'h040, 32'h0003_03FF);
    check("cfg user idle", 32'(cfg.user_idle_en), 32'd1);
    wr(12'h040, 32'h0000_0000, 1'b0, 4'b1100);
    rd_check(12'h040, 32'h0000_03FF);
    wr(12'h040, 32'h0000_0000, 1'b1, 4'b0011);
    wr(12'h044, 32'h1, 1'b1);
    wr(12'h044, 32'h9, 1'b1);
    wr(12'h044, 32'h0, 1'b1);
    rd_check(12'h044, 32'h8);
    wr(12'h044, 32'h2);
    rd_check(12'h044, 32'h2);
    wr(12'h044, 32'h8);
    wr(12'h1E4, 32'h2);
    wr(12'h1E4, 32'h3, 1'b1);
    wr(12'h1E4, 32'hFFFF_FFFF, 1'b1);
    rd_check(12'h1E4, 32'h2);
    wr(12'h1E4, 32'h3, 1'b0, 4'b1110);
    rd_check(12'h1E4, 32'h2);
    wr(12'h1E4, 32'hFFFF_FFFD);
    rd_check(12'h1E4, 32'h1);
    wr(12'h1E4, 32'h0);
    wr(12'h1CC, 32'h0F0, 1'b1);
    wr(12'h1CC, 32'h108, 1'b1);
    wr(12'h1CC, 32'h0, 1'b1);
    rd_check(12'h1CC, 32'h1000);
    wr(12'h1CC, 32'h100);
    rd_check(12'h1CC, 32'h100);
    wr(12'h1C4, 32'h1234_567F);
    rd_check(12'h1C4, 32'h1234_5670);
    wr(12'h1C0, 32'h1);
    wr(12'h1C4, 32'h0, 1'b1);
    wr(12'h1C8, 32'h0, 1'b1);
    wr(12'h1CC, 32'h2000, 1'b1);
    wr(12'h1C0, 32'h0);
    trace_stat.idle = 1'b0;
    wr(12'h1CC, 32'h2000, 1'b1);
    trace_stat.idle = 1'b1;
    wr(12'h1CC, 32'h2000);
    wr(12'h1C8, 32'hABCD_00EE);
    check("trace base low", trace_cfg.base[31:0], 32'h1234_5670);
    check("trace base high", 32'(trace_cfg.base[47:32]), 32'h00EE);
    rd_check(12'h1CC, 32'h2000);
    wr(12'h1D0, 32'h40);
    check("trace rdptr", trace_cfg.rdptr, 32'h40);

    // STROBES
    wr(12'h028, 32'hFFFF_FFFF);
    wr(12'h028, 32'h1234_5678, 1'b0, 4'b0101);
    rd_check(12'h028, 32'hFF34_FF78);
    wr(12'h0A8, 32'hFFFF_ABCD, 1'b0, 4'b1110);
    rd_check(12'h0A8, 32'h0000_AB00);
    wr(12'h020, 32'h1F1E_1D1C, 1'b0, 4'b1000);
    rd_check(12'h020, 32'h1F03_0201);
    check("cfg lane 3", 32'(cfg.lane_sel[3]), 32'h1F);
    wr(12'h008, 32'h0000_0001, 1'b0, 4'b0000);
    rd_check(12'h018, 32'h0);
    check("no arm without strobes", 32'(arm_pulses), 32'h0);
    wr(12'h018, 32'h1);

    // W1C AND INTERRUPT
    wr(12'h010, 32'hFFFF_FFFF);
    rd_check(12'h010, 32'h0);
    wr(12'h014, 32'h0000_0004);
    @(negedge clk);
    trig_stat.src_pulse = 8'h05;
    @(negedge clk);
    trig_stat.src_pulse = 8'h00;
    #1;
    check("irq from enabled source", 32'(irq), 32'h1);
    rd_check(12'h010, 32'h5);
    wr(12'h010, 32'h4, 1'b0, 4'b0000);
    rd_check(12'h010, 32'h5);
    wr(12'h010, 32'h4);
    rd_check(12'h010, 32'h1);
    #1;
    check("irq after clear", 32'(irq), 32'h0);

    // set wins over a clear in the access cycle
    fork
      wr(12'h010, 32'h1);
      begin
        @(negedge clk);
        @(negedge clk);
        trig_stat.src_pulse = 8'h01;
        @(negedge clk);
        trig_stat.src_pulse = 8'h00;
      end
    join
    rd_check(12'h010, 32'h1);
    wr(12'h010, 32'h1);
    rd_check(12'h010, 32'h0);

    // other interrupt sources
    @(negedge clk);
    dict_stat.fail_pulse = 1'b1;
    trans_stat.fail_pulse = 1'b1;
    halted_pulse = 1'b1;
    trig_stat.drop_pulse = 1'b1;
    trace_stat.wmark_pulse = 1'b1;
    @(negedge clk);
    dict_stat.fail_pulse = 1'b0;
    trans_stat.fail_pulse = 1'b0;
    halted_pulse = 1'b0;
    trig_stat.drop_pulse = 1'b0;
    trace_stat.wmark_pulse = 1'b0;
    rd_check(12'h010, 32'h0008_A300);
    wr(12'h010, 32'hFFFF_FFFF);
    rd_check(12'h010, 32'h0);

    // LO/HI HOLDING REGISTER
    probe_stat.samples  = 64'h1111_2222_3333_4444;
    probe_stat.unarmed  = 64'h5555_6666_7777_8888;
    dict_stat.ovf_count = 48'hABCD_0000_0001;
    rd_check(12'h100, 32'h3333_4444);
    probe_stat.samples = 64'h9999_2222_3333_4445;
    rd_check(12'h104, 32'h1111_2222);
    rd_check(12'h10C, 32'h1111_2222);
    rd_check(12'h108, 32'h7777_8888);
    rd_check(12'h10C, 32'h5555_6666);
    rd_check(12'h120, 32'h0000_0001);
    dict_stat.ovf_count = 48'h0;
    rd_check(12'h124, 32'h0000_ABCD);
    rd_check(12'h104, 32'h0000_ABCD);
    rd_check(12'h100, 32'h3333_4445);
    rd_check(12'h104, 32'h9999_2222);

    // COMMANDS
    rd_check(12'h018, 32'h0);
    wr(12'h008, 32'h3);
    check("no pulse on two bits", 32'(cmd_seen), 32'h0);
    rd_check(12'h018, 32'h1);
    rd_check(12'h010, 32'h1 << 11);
    wr(12'h018, 32'h1);
    wr(12'h010, 32'hFFFF_FFFF);
    wr(12'h008, 32'h200);
    rd_check(12'h018, 32'h1);
    wr(12'h018, 32'h1);
    wr(12'h008, 32'h1);
    check("arm pulse in access", 32'(cmd_seen), 32'h1);
    check("one arm pulse", 32'(arm_pulses), 32'h1);
    rd_check(12'h018, 32'h0);
    refuse_ctrl = 1'b1;
    wr(12'h008, 32'h2);
    refuse_ctrl = 1'b0;
    rd_check(12'h018, 32'h1);
    wr(12'h018, 32'h1);
    wr(12'h010, 32'hFFFF_FFFF);

    // TABLE READ
    wr(12'h060, 32'h1);
    wr(12'h064, 32'h5);
    wr(12'h008, 32'h10);
    rd(12'h068, value);
    check("tbl busy", value & 32'h3, 32'h1);
    wait_cycles(8);
    rd_check(12'h068, 32'h2);
    rd_check(12'h070, 32'h0005_0007);
    rd_check(12'h074, 32'h8000_0001);
    rd_check(12'h078, 32'h0304_0506);
    rd_check(12'h07C, 32'h0000_0102);
    rd_check(12'h080, 32'h0);
    rd_check(12'h010, 32'h1 << 12);
    wr(12'h010, 32'hFFFF_FFFF);

    wr(12'h060, 32'h0);
    wr(12'h064, 32'd2047);
    wr(12'h008, 32'h10);
    wait_cycles(8);
    rd_check(12'h068, 32'h2);
    rd_check(12'h070, 32'h0000_07FF);
    rd_check(12'h074, 32'hA5A5_0000);
    rd_check(12'h07C, 32'h0000_BEEF);
    rd_check(12'h080, 32'h1);

    wr(12'h064, 32'd1040);
    wr(12'h008, 32'h10);
    rd_check(12'h068, 32'h16);
    rd_check(12'h070, 32'h0000_07FF);
    wr(12'h060, 32'h1);
    wr(12'h064, 32'd4128);
    wr(12'h008, 32'h10);
    rd_check(12'h068, 32'h16);
    wr(12'h060, 32'h2);
    wr(12'h064, 32'd2063);
    wr(12'h008, 32'h10);
    wait_cycles(8);
    rd_check(12'h068, 32'h2);
    rd_check(12'h070, 32'h0000_080F);
    rd_check(12'h074, 32'h0000_0ABC);
    rd_check(12'h078, 32'hC0C3_0155);
    rd_check(12'h07C, 32'h0000_0009);
    rd_check(12'h080, 32'h0000_7777);
    wr(12'h060, 32'h3);
    wr(12'h064, 32'd2048);
    wr(12'h008, 32'h10);
    rd_check(12'h068, 32'h16);
    wr(12'h064, 32'd2047);
    read_delay = 12;
    wr(12'h008, 32'h10);
    wr(12'h008, 32'h10);
    rd_check(12'h018, 32'h1);
    wr(12'h018, 32'h1);
    wait_cycles(14);
    rd_check(12'h070, 32'h2001_1000);
    rd_check(12'h074, 32'h07FF_3002);
    rd_check(12'h078, 32'h0000_02AA);
    read_delay = 3;

    // preload result
    pre_busy   = 1'b1;
    wr(12'h008, 32'h10);
    rd_check(12'h018, 32'h1);
    wr(12'h018, 32'h1);
    rd_check(12'h068, 32'h3);
    @(negedge clk);
    pre_busy   = 1'b0;
    pre_done   = 1'b1;
    pre_status = PRE_TRANS_FULL;
    @(negedge clk);
    pre_done   = 1'b0;
    pre_status = PRE_OK;
    rd_check(12'h068, 32'h36);
    wr(12'h008, 32'h8);
    rd_check(12'h068, 32'h0);
    @(negedge clk);
    pre_done   = 1'b1;
    pre_status = PRE_DICT_FULL;
    @(negedge clk);
    pre_done   = 1'b0;
    pre_status = PRE_OK;
    rd_check(12'h068, 32'h26);
    wr(12'h010, 32'hFFFF_FFFF);

    // EVENT POP
    wr(12'h008, 32'h20);
    rd_check(12'h018, 32'h3);
    wr(12'h018, 32'h3);
    evt_empty = 1'b0;
    trig_stat.level = 7'd9;

    // the popped record is valid in the transfer right after the pop
    wr(12'h008, 32'h20);
    rd_check(12'h0C0, 32'h0000_0901);
    rd_check(12'h0B0, 32'h5A5A_0001);
    rd_check(12'h0B4, 32'hC0DE_0001);
    rd_check(12'h0BC, 32'h1000_0000);
    rd_check(12'h00C, 32'h0009_0080);
    wr(12'h008, 32'h20);
    rd_check(12'h0B4, 32'hC0DE_0002);

    // a pop on an empty FIFO clears the valid flag and keeps the data
    evt_empty = 1'b1;
    wr(12'h008, 32'h20);
    rd_check(12'h0C0, 32'h0000_0900);
    rd_check(12'h0B4, 32'hC0DE_0002);
    wait_cycles(5);
    rd_check(12'h0C0, 32'h0000_0900);
    rd_check(12'h018, 32'h3);
    wr(12'h018, 32'h3);
    evt_empty = 1'b0;
    wr(12'h008, 32'h20);
    rd_check(12'h0C0, 32'h0000_0901);
    rd_check(12'h0B4, 32'hC0DE_0003);

    // with the trace writer enabled a pop is refused, and clears the valid
    // flag only on an empty FIFO
    wr(12'h1C0, 32'h1);
    wr(12'h008, 32'h20);
    rd_check(12'h0C0, 32'h0000_0901);
    rd_check(12'h018, 32'h1);
    wr(12'h018, 32'h1);
    evt_empty = 1'b1;
    wr(12'h008, 32'h20);
    rd_check(12'h0C0, 32'h0000_0900);
    rd_check(12'h0B4, 32'hC0DE_0003);
    rd_check(12'h018, 32'h3);
    wr(12'h018, 32'h3);
    evt_empty = 1'b0;
    check("pops", 32'(pops), 32'h3);

    // SWEEP AND TRACE ERROR
    wr(12'h1E4, 32'h2);
    wr(12'h008, 32'h40);
    wait_cycles(2);
    check("sweep started", 32'(sweep_pulses), 32'h1);
    check("sweep table", 32'(sweep_sel), 32'h2);
    trace_stat.sweep_busy = 1'b1;
    wr(12'h008, 32'h40);
    rd_check(12'h018, 32'h1);
    wr(12'h018, 32'h1);
    wr(12'h008, 32'h80);
    wait_cycles(2);
    check("sweep cancel", 32'(cancel_pulses), 32'h1);
    @(negedge clk);
    trace_stat.sweep_busy = 1'b0;
    trace_stat.sweep_done_pulse = 1'b1;
    @(negedge clk);
    trace_stat.sweep_done_pulse = 1'b0;
    rd_check(12'h1E8, 32'h2);
    wr(12'h008, 32'h80);
    wr(12'h008, 32'h100);
    rd_check(12'h018, 32'h1);
    wr(12'h018, 32'h1);
    trace_stat.error = 1'b1;
    wr(12'h008, 32'h100);
    wait_cycles(2);
    check("trace error clear", 32'(err_clr_pulses), 32'h1);
    trace_stat.error = 1'b0;
    run_state = RUN_DRAINING;
    wr(12'h008, 32'h40);
    rd_check(12'h018, 32'h1);
    run_state = RUN_DISARMED;
    wr(12'h1C0, 32'h0);
    wr(12'h008, 32'h40);
    check("sweeps", 32'(sweep_pulses), 32'h1);
    wr(12'h018, 32'h3);

    // TRACE_STATUS.full reads as it was one cycle before the access phase
    fork
      rd_check(12'h1E0, 32'h11);
      begin
        @(negedge clk);
        trace_stat.full = 1'b1;
        @(negedge clk);
        trace_stat.full = 1'b0;
      end
    join
    fork
      rd_check(12'h1E0, 32'h01);
      begin
        @(negedge clk);
        @(negedge clk);
        trace_stat.full = 1'b1;
      end
    join
    rd_check(12'h1E0, 32'h11);
    rd_check(12'h1D4, 32'h0);
    rd_check(12'h1DC, 32'h0);
    @(negedge clk);
    trace_stat.full = 1'b0;
    rd_check(12'h1E0, 32'h1);

    // reset in the middle of traffic
    rd_check(12'h1E8, 32'h2);
    @(negedge clk);
    rst_n = 1'b0;
    #1;
    check("pready in reset", 32'(pready), 32'h0);
    @(negedge clk);
    rst_n = 1'b1;
    rd_check(12'h1E8, 32'h0);
    rd_check(12'h028, 32'hFFFF_FFFF);

    // a read whose setup phase falls in reset completes after it
    @(negedge clk);
    rst_n = 1'b0;
    apb_setup(1'b0, 12'h004, 32'h0, 4'h0);
    @(negedge clk);
    rst_n = 1'b1;
    #1;
    check("read started in reset", prdata, 32'h0001_0000);
    check("pslverr of a read started in reset", 32'(pslverr), 32'h0);
    apb_finish();

    // the same for an unmapped read, which still ends in an error after reset
    @(negedge clk);
    rst_n = 1'b0;
    apb_setup(1'b0, 12'hFFC, 32'h0, 4'h0);
    #1;
    check("pslverr of an unmapped read in reset", 32'(pslverr), 32'h0);
    @(negedge clk);
    rst_n = 1'b1;
    #1;
    check("pslverr of an unmapped read started in reset", 32'(pslverr), 32'h1);
    apb_finish();

    // and for a command, which takes effect once, after reset
    @(negedge clk);
    rst_n = 1'b0;
    arms_before = arm_pulses;
    apb_setup(1'b1, 12'h008, 32'h1, 4'hF);
    @(negedge clk);
    rst_n = 1'b1;
    #1;
    check("arm of a write started in reset", 32'(cmd_arm), 32'h1);
    apb_finish();
    wait_cycles(2);
    check("one arm after reset", 32'(arm_pulses - arms_before), 32'h1);

    // no error response while in reset
    @(negedge clk);
    rst_n = 1'b0;
    apb_in_reset(1'b0, 12'hFFC, 32'h0);
    apb_in_reset(1'b1, 12'hFFC, 32'h0);
    apb_in_reset(1'b1, 12'h000, 32'h5);
    apb_in_reset(1'b1, 12'h044, 32'h0);
    @(negedge clk);
    rst_n = 1'b1;
    rd_check(12'h000, 32'h475A_4C41);
    rd_check(12'h044, 32'h8);

    wait_cycles(2);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("%0d errors", errors);
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
