// Unit testbench of one histogram channel against a bin model.
module tb_lat_hist;
  import gz_lat_pkg::*;

  localparam int unsigned Words = Classes * Bins;
  localparam int unsigned WatchdogCycles = 200000;

  // Increment patterns of one phase
  typedef enum int {
    PAT_SAME,    // one bin every cycle
    PAT_ALT,     // A B A B
    PAT_PAIRS,   // A A B B
    PAT_SKIP,    // A B A C A B: the same bin two cycles apart
    PAT_FEW,     // random among three focus
    PAT_GAPS,    // one or two focus with idle cycles between
    PAT_RANDOM,  // any bin, idle now and then
    PAT_NUM
  } pattern_e;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int cyc;
  int errors;
  string test_name;

  always #5 clk = !clk;

  // DUT
  logic                clear;
  logic                inc_valid;
  logic [HistIdxW-1:0] inc_idx;
  logic                rd;
  logic [HistIdxW-1:0] rd_idx;
  logic [    CntW-1:0] rd_data;

  gz_lat_hist u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .clear_i    (clear),
      .inc_valid_i(inc_valid),
      .inc_idx_i  (inc_idx),
      .rd_i       (rd),
      .rd_idx_i   (rd_idx),
      .rd_data_o  (rd_data)
  );

  // BIN MODEL
  // An increment in cycle t is seen by a read issued in cycle t + 2 or later,
  // unless a CLEAR ends one of the cycles from t on. A read issued in cycle t
  // returns its data in cycle t + 1, as the focus stood before the edge that
  // ends cycle t.
  longint unsigned model                                            [Words];
  logic            pend_valid                                       [    2];
  int              pend_idx                                         [    2];
  logic            rd_pend;
  int              rd_pend_idx;
  longint unsigned rd_expect;
  int              reads_checked;
  int              incs_taken;
  int              clears_seen;
  int              merges_near;  // same bin one or two cycles apart
  int              last_inc                                         [    2];

  function automatic longint unsigned sat_inc(longint unsigned value);
    return (value >= longint'(CntMax)) ? longint'(CntMax) : value + 1;
  endfunction

  task automatic model_reset();
    foreach (model[i]) model[i] = 0;
    pend_valid[0] = 1'b0;
    pend_valid[1] = 1'b0;
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      if (rd_pend) begin
        reads_checked++;
        if ($isunknown(rd_data) || (longint'(rd_data) != rd_expect)) begin
          $error("cycle %0d: bin %0d read %0h, expected %0h", cyc, rd_pend_idx, rd_data, rd_expect);
          errors++;
        end
      end

      if (pend_valid[1]) begin
        model[pend_idx[1]] = sat_inc(model[pend_idx[1]]);
      end

      rd_pend = rd;
      if (rd) begin
        rd_pend_idx = int'(rd_idx);
        rd_expect   = model[rd_idx];
      end

      if (clear) begin
        clears_seen++;
        model_reset();
      end else begin
        pend_valid[1] = pend_valid[0];
        pend_idx[1]   = pend_idx[0];
        pend_valid[0] = inc_valid;
        pend_idx[0]   = int'(inc_idx);
        if (inc_valid) begin
          incs_taken++;
          if ((last_inc[0] == int'(inc_idx)) || (last_inc[1] == int'(inc_idx))) merges_near++;
        end
      end
      last_inc[1] = last_inc[0];
      last_inc[0] = inc_valid ? int'(inc_idx) : -1;
    end
  end

  // STIMULUS
  pattern_e pattern;
  int       phase_left;
  int       focus      [3];
  int       step;
  int       clear_pct;
  int       read_pct;
  logic     stim_on;

  function automatic int rand_bin();
    return int'($urandom_range(Words - 1));
  endfunction

  task automatic new_phase();
    pattern = pattern_e'($urandom_range(PAT_NUM - 1));
    phase_left = int'($urandom_range(400, 20));
    focus[0] = rand_bin();
    focus[1] = rand_bin();
    focus[2] = rand_bin();
    // neighbours in one class now and then
    if ($urandom_range(3) == 0) focus[1] = focus[0] ^ 1;
    step = 0;
  endtask

  function automatic void next_inc(output logic valid, output int idx);
    valid = 1'b1;
    idx   = focus[0];
    unique case (pattern)
      PAT_SAME:  idx = focus[0];
      PAT_ALT:   idx = focus[step%2];
      PAT_PAIRS: idx = focus[(step/2)%2];
      PAT_SKIP: begin
        if (step % 2 == 0) idx = focus[0];
        else idx = focus[1+((step/2)%2)];
      end
      PAT_FEW:   idx = focus[$urandom_range(2)];
      PAT_GAPS: begin
        valid = ($urandom_range(2) != 0);
        idx   = focus[$urandom_range(1)];
      end
      PAT_RANDOM: begin
        valid = ($urandom_range(9) != 0);
        idx   = rand_bin();
      end
      default:   ;
    endcase
  endfunction

  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (cyc > WatchdogCycles) begin
      $error("watchdog: %0d cycles", cyc);
      $display("TEST FAILED");
      $finish;
    end
    if (rst_n && stim_on) begin : drive
      logic v;
      int   idx;
      if (phase_left == 0) new_phase();
      phase_left--;
      next_inc(v, idx);
      step++;
      inc_valid <= v;
      inc_idx   <= HistIdxW'(idx);
      clear     <= ($urandom_range(999) < clear_pct);
      if ($urandom_range(99) < read_pct) begin
        rd <= 1'b1;
        rd_idx <= ($urandom_range(
            1
        ) == 0) ? HistIdxW'(focus[$urandom_range(
            2
        )]) : HistIdxW'(rand_bin());
      end else begin
        rd <= 1'b0;
      end
    end
  end

  // DIRECTED STEPS
  task automatic idle(int cycles);
    stim_on = 1'b0;
    inc_valid <= 1'b0;
    rd        <= 1'b0;
    clear     <= 1'b0;
    repeat (cycles) @(posedge clk);
  endtask

  task automatic read_bin(int idx);
    rd     <= 1'b1;
    rd_idx <= HistIdxW'(idx);
    @(posedge clk);
    rd <= 1'b0;
  endtask

  // Every bin read back and compared, with no traffic.
  task automatic sweep();
    idle(4);
    for (int i = 0; i < Words; i++) begin
      read_bin(i);
    end
    idle(2);
  endtask

  // The testbench cannot count a bin to 2^32 in simulation, so this writes
  // a count near the top straight into both RAM models of a bin that was
  // counted once, then runs the bin into saturation.
  task automatic deposit(int idx, logic [CntW-1:0] value);
    if (idx < 128) begin
      u_dut.u_rmw_ram.g_macros.g_row[0].g_col[0].g_rf128.u_macro.mem[idx][CntW-1:0]  = value;
      u_dut.u_read_ram.g_macros.g_row[0].g_col[0].g_rf128.u_macro.mem[idx][CntW-1:0] = value;
    end else begin
      u_dut.u_rmw_ram.g_macros.g_row[1].g_col[0].g_rf128.u_macro.mem[idx-128][CntW-1:0]  = value;
      u_dut.u_read_ram.g_macros.g_row[1].g_col[0].g_rf128.u_macro.mem[idx-128][CntW-1:0] = value;
    end
    model[idx] = longint'(value);
  endtask

  task automatic saturate(int idx, int near);
    idle(2);
    inc_valid <= 1'b1;
    inc_idx   <= HistIdxW'(idx);
    @(posedge clk);
    inc_valid <= 1'b0;
    idle(6);
    deposit(idx, CntMax - CntW'(near));
    read_bin(idx);
    for (int i = 0; i < near + 4; i++) begin
      inc_valid <= 1'b1;
      inc_idx   <= HistIdxW'(((i % 3) == 2) ? (idx ^ 1) : idx);
      rd        <= ((i % 2) == 1);
      rd_idx    <= HistIdxW'(idx);
      @(posedge clk);
    end
    idle(6);
    read_bin(idx);
    idle(2);
    if (model[idx] != longint'(CntMax)) begin
      $error("bin %0d did not reach saturation in the model", idx);
      errors++;
    end
  endtask

  task automatic run_random(int cycles);
    new_phase();
    stim_on = 1'b1;
    repeat (cycles) @(posedge clk);
    idle(4);
  endtask

  initial begin
    int seed;
    errors = 0;
    cyc = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "mix";
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    clear_pct = 0;
    read_pct  = 30;
    stim_on   = 1'b0;
    clear     = 1'b0;
    inc_valid = 1'b0;
    inc_idx   = '0;
    rd        = 1'b0;
    rd_idx    = '0;
    rd_pend   = 1'b0;
    last_inc  = '{-1, -1};
    model_reset();
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    @(posedge clk);

    case (test_name)
      "same": begin
        pattern = PAT_SAME;
        focus = '{5, 5, 5};
        phase_left = 1000000;
        step = 0;
        stim_on = 1'b1;
        repeat (3000) @(posedge clk);
        idle(4);
        sweep();
      end
      "mix": begin
        for (int round = 0; round < 6; round++) begin
          run_random(5000);
          sweep();
        end
      end
      "clear": begin
        clear_pct = 8;
        read_pct  = 50;
        for (int round = 0; round < 6; round++) begin
          run_random(5000);
          sweep();
        end
      end
      "saturate": begin
        run_random(2000);
        saturate(37, 3);
        saturate(200, 1);
        saturate(128, 5);
        run_random(2000);
        sweep();
      end
      default: begin
        $error("unknown test %s", test_name);
        errors++;
      end
    endcase

    $display("hist %s: %0d increments, %0d reads checked, %0d clears, %0d near merges", test_name,
             incs_taken, reads_checked, clears_seen, merges_near);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
