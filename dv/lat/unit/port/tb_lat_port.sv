// Unit testbench for the gz_lat port front end, at the default and a small size.
module tb_lat_port;
  import gz_lat_pkg::*;

  localparam int unsigned SmallIdW = 4;
  localparam int unsigned SmallAddrW = 20;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  // STIMULUS
  logic                          req_valid = 1'b0;
  logic                          req_ready = 1'b0;
  logic       [       11:0]      req_id = '0;
  logic       [        6:0]      req_opcode = '0;
  logic       [       51:0]      req_addr = '0;
  logic       [        1:0]      rsp_valid = '0;
  logic       [        1:0]      rsp_ready = '0;
  logic       [       11:0]      rsp_id                  [2];
  logic       [        1:0]      rsp_kind                [2];
  run_state_e                    run_state = ST_DISARMED;
  logic       [Opcodes-1:0][2:0] class_map = '0;
  logic       [       15:0]      settle = 16'd20;

  initial begin
    rsp_id   = '{12'h0, 12'h0};
    rsp_kind = '{2'd0, 2'd0};
  end

  // DUTS
  lat_req_t           req     [2];
  lat_rsp_t           rsp0    [2];
  lat_rsp_t           rsp1    [2];
  logic     [TsW-1:0] now     [2];
  logic               settling[2];

  gz_lat_port dut_big (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .req_valid_i (req_valid),
      .req_ready_i (req_ready),
      .req_id_i    (req_id),
      .req_opcode_i(req_opcode),
      .req_addr_i  (req_addr),
      .rsp0_valid_i(rsp_valid[0]),
      .rsp0_ready_i(rsp_ready[0]),
      .rsp0_id_i   (rsp_id[0]),
      .rsp0_kind_i (rsp_kind[0]),
      .rsp1_valid_i(rsp_valid[1]),
      .rsp1_ready_i(rsp_ready[1]),
      .rsp1_id_i   (rsp_id[1]),
      .rsp1_kind_i (rsp_kind[1]),
      .run_state_i (run_state),
      .class_map_i (class_map),
      .settle_i    (settle),
      .req_o       (req[0]),
      .rsp0_o      (rsp0[0]),
      .rsp1_o      (rsp1[0]),
      .now_o       (now[0]),
      .settling_o  (settling[0])
  );

  gz_lat_port #(
      .IdW  (SmallIdW),
      .AddrW(SmallAddrW)
  ) dut_small (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .req_valid_i (req_valid),
      .req_ready_i (req_ready),
      .req_id_i    (req_id[SmallIdW-1:0]),
      .req_opcode_i(req_opcode),
      .req_addr_i  (req_addr[SmallAddrW-1:0]),
      .rsp0_valid_i(rsp_valid[0]),
      .rsp0_ready_i(rsp_ready[0]),
      .rsp0_id_i   (rsp_id[0][SmallIdW-1:0]),
      .rsp0_kind_i (rsp_kind[0]),
      .rsp1_valid_i(rsp_valid[1]),
      .rsp1_ready_i(rsp_ready[1]),
      .rsp1_id_i   (rsp_id[1][SmallIdW-1:0]),
      .rsp1_kind_i (rsp_kind[1]),
      .run_state_i (run_state),
      .class_map_i (class_map),
      .settle_i    (settle),
      .req_o       (req[1]),
      .rsp0_o      (rsp0[1]),
      .rsp1_o      (rsp1[1]),
      .now_o       (now[1]),
      .settling_o  (settling[1])
  );

  // MODEL
  // The expected registers are loaded at every edge from the stimulus of the
  // cycle before it, as the specification states.
  logic        [TsW-1:0] ts_exp = '0;
  int unsigned           settle_exp = 0;
  lat_req_t              req_exp            [2];
  lat_rsp_t              rsp_exp            [2] [2];
  int                    errors = 0;
  int                    req_count = 0;
  int                    rsp_count = 0;
  int                    armed_count = 0;
  int                    settling_count = 0;

  function automatic logic [11:0] id_cut(logic [11:0] id, int d);
    return d == 0 ? id : id & 12'((1 << SmallIdW) - 1);
  endfunction

  function automatic logic [63:0] addr_cut(logic [51:0] addr, int d);
    return d == 0 ? 64'(addr) : 64'(addr[SmallAddrW-1:0]);
  endfunction

  initial begin
    for (int d = 0; d < 2; d++) begin
      req_exp[d] = '0;
      rsp_exp[d][0] = '0;
      rsp_exp[d][1] = '0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ts_exp <= '0;
      settle_exp <= 0;
      for (int d = 0; d < 2; d++) begin
        req_exp[d].valid <= 1'b0;
        rsp_exp[d][0].valid <= 1'b0;
        rsp_exp[d][1].valid <= 1'b0;
      end
    end else begin
      ts_exp <= ts_exp + 64'd1;
      settle_exp <= settle_exp == 65535 ? 65535 : settle_exp + 1;
      for (int d = 0; d < 2; d++) begin
        req_exp[d].valid <= req_valid && req_ready;
        if (req_valid && req_ready) begin
          req_exp[d].armed <= run_state == ST_ARMED;
          req_exp[d].id <= id_cut(req_id, d);
          req_exp[d].opcode <= req_opcode;
          req_exp[d].addr <= addr_cut(req_addr, d);
          req_exp[d].ts <= ts_exp;
        end
        for (int c = 0; c < 2; c++) begin
          rsp_exp[d][c].valid <= rsp_valid[c] && rsp_ready[c];
          if (rsp_valid[c] && rsp_ready[c]) begin
            rsp_exp[d][c].armed <= run_state == ST_ARMED;
            rsp_exp[d][c].settling <= settle_exp < 32'(settle);
            rsp_exp[d][c].id <= id_cut(rsp_id[c], d);
            rsp_exp[d][c].kind <= rsp_kind_e'(rsp_kind[c]);
            rsp_exp[d][c].ts <= ts_exp;
          end
        end
      end
      if (req_valid && req_ready) req_count <= req_count + 1;
      if (req_valid && req_ready && run_state == ST_ARMED) armed_count <= armed_count + 1;
      for (int c = 0; c < 2; c++) begin
        if (rsp_valid[c] && rsp_ready[c]) begin
          rsp_count <= rsp_count + 1;
          if (settle_exp < 32'(settle)) settling_count <= settling_count + 1;
        end
      end
    end
  end

  // CHECKS
  // Outputs are compared just before every edge, after the stimulus of the
  // cycle has settled, so the class map is seen combinationally.
  task automatic check(string what, logic [63:0] got, logic [63:0] expected);
    if (got !== expected) begin
      $error("%s: got %0h, expected %0h", what, got, expected);
      errors++;
    end
  endtask

  task automatic check_outputs();
    for (int d = 0; d < 2; d++) begin
      string dut_name;
      lat_rsp_t rsp_got[2];
      dut_name   = d == 0 ? "default" : "small";
      rsp_got[0] = rsp0[d];
      rsp_got[1] = rsp1[d];
      check({dut_name, " now_o"}, now[d], ts_exp);
      check({dut_name, " settling_o"}, 64'(settling[d]), 64'(settle_exp < 32'(settle)));
      check({dut_name, " req valid"}, 64'(req[d].valid), 64'(req_exp[d].valid));
      if (req_exp[d].valid) begin
        check({dut_name, " req armed"}, 64'(req[d].armed), 64'(req_exp[d].armed));
        check({dut_name, " req id"}, 64'(req[d].id), 64'(req_exp[d].id));
        check({dut_name, " req opcode"}, 64'(req[d].opcode), 64'(req_exp[d].opcode));
        check({dut_name, " req addr"}, req[d].addr, req_exp[d].addr);
        check({dut_name, " req ts"}, req[d].ts, req_exp[d].ts);
        check({dut_name, " req class"}, 64'(req[d].cls), 64'(class_map[req_exp[d].opcode]));
      end
      for (int c = 0; c < 2; c++) begin
        string ch;
        ch = $sformatf("%s rsp%0d", dut_name, c);
        check({ch, " valid"}, 64'(rsp_got[c].valid), 64'(rsp_exp[d][c].valid));
        if (rsp_exp[d][c].valid) begin
          check({ch, " armed"}, 64'(rsp_got[c].armed), 64'(rsp_exp[d][c].armed));
          check({ch, " settling"}, 64'(rsp_got[c].settling), 64'(rsp_exp[d][c].settling));
          check({ch, " id"}, 64'(rsp_got[c].id), 64'(rsp_exp[d][c].id));
          check({ch, " kind"}, 64'(rsp_got[c].kind), 64'(rsp_exp[d][c].kind));
          check({ch, " ts"}, rsp_got[c].ts, rsp_exp[d][c].ts);
        end
      end
    end
  endtask

  bit checking = 1'b0;

  always @(posedge clk) begin
    if (checking && rst_n) check_outputs();
  end

  // STIMULUS TASKS
  task automatic random_cycle(int percent);
    req_valid = ($urandom_range(99) < percent);
    req_ready = ($urandom_range(99) < 80);
    req_id = 12'($urandom());
    req_opcode = 7'($urandom());
    req_addr = {20'($urandom()), 32'($urandom())};
    for (int c = 0; c < 2; c++) begin
      rsp_valid[c] = ($urandom_range(99) < percent);
      rsp_ready[c] = ($urandom_range(99) < 80);
      rsp_id[c] = 12'($urandom());
      rsp_kind[c] = 2'($urandom());
    end
  endtask

  task automatic idle_inputs();
    req_valid = 1'b0;
    rsp_valid = '0;
  endtask

  // WATCHDOG
  initial begin
    int unsigned max_cycles;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 200000;
    repeat (max_cycles) @(posedge clk);
    $error("watchdog: %0d cycles", max_cycles);
    $display("TEST FAILED");
    $finish;
  end

  // TESTS
  initial begin
    int unsigned seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));

    // HANDSHAKES IN RESET
    // Every channel hands over in every cycle of reset, at the edge that ends
    // reset, and in the first cycle after it.
    req_valid = 1'b1;
    req_ready = 1'b1;
    rsp_valid = 2'b11;
    rsp_ready = 2'b11;
    req_opcode = 7'd9;
    class_map[9] = 3'd6;
    run_state = ST_ARMED;
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;
    checking = 1'b1;
    for (int d = 0; d < 2; d++) begin
      check("valid in the first cycle after reset", 64'({req[d].valid, rsp0[d].valid, rsp1[d].valid
            }), 64'h0);
      check("now_o in the first cycle after reset", now[d], 64'h0);
      check("settling in the first cycle after reset", 64'(settling[d]), 64'h1);
    end
    @(posedge clk);
    #1;
    for (int d = 0; d < 2; d++) begin
      check("handshake of the first cycle after reset", 64'({
            req[d].valid, rsp0[d].valid, rsp1[d].valid}), 64'h7);
      check("its timestamp", req[d].ts, 64'h0);
      check("its class", 64'(req[d].cls), 64'h6);
    end

    // RANDOM TRAFFIC
    // The run state, class map and settle window change between handshakes;
    // the window is moved so that responses fall on both sides of its end.
    for (int i = 0; i < 4000; i++) begin
      @(negedge clk);
      random_cycle(i < 2000 ? 60 : 95);
      if ($urandom_range(9) == 0) begin
        case ($urandom_range(
            2
        ))
          0: run_state = ST_DISARMED;
          1: run_state = ST_ARMED;
          default: run_state = ST_HALTED;
        endcase
      end
      if ($urandom_range(4) == 0) class_map[$urandom_range(127)] = 3'($urandom());
      if (i == 0) settle = 16'd100;
      if (i == 1500) settle = 16'd1600;
      if (i == 2500) settle = 16'd20;
      // a class map change after the handshake edge reaches req_o.cls at once
      if (i % 7 == 0) begin
        #1 class_map[req[0].opcode] = 3'($urandom());
        class_map[req[1].opcode] = 3'($urandom());
      end
    end
    idle_inputs();
    check("requests seen", 64'(req_count > 1500), 64'h1);
    check("armed requests seen", 64'(armed_count > 300), 64'h1);
    check("responses in the window", 64'(settling_count > 20), 64'h1);
    check("responses after the window", 64'(rsp_count - settling_count > 20), 64'h1);

    // SETTLE COUNTER
    settle = 16'hFFFF;
    while (settle_exp < 65530) @(negedge clk);
    for (int i = 0; i < 10; i++) begin
      @(negedge clk);
      random_cycle(50);
    end
    idle_inputs();
    check("settle window over", 64'(settling[0]), 64'h0);
    settle = 16'd0;
    @(negedge clk);
    check("no window with SETTLE zero", 64'(settling[0]), 64'h0);

    // TIMESTAMP CARRY
    // The low half is moved to just short of its wrap, with the high half all
    // ones, so the 64-bit counter wraps to zero. The counter assertion sees the
    // jump, so it is off around it.
    for (int pass = 0; pass < 2; pass++) begin
      logic [31:0] hi;
      hi = pass == 0 ? 32'h1234_5678 : 32'hFFFF_FFFF;
      @(negedge clk);
      $assertoff(0, dut_big.a_now_counts, dut_small.a_now_counts);
      force dut_big.ts_lo_q = 32'hFFFF_FFF0;
      force dut_big.ts_hi_q = hi;
      force dut_small.ts_lo_q = 32'hFFFF_FFF0;
      force dut_small.ts_hi_q = hi;
      force ts_exp = {hi, 32'hFFFF_FFF0};
      #1;
      release dut_big.ts_lo_q;
      release dut_big.ts_hi_q;
      release dut_small.ts_lo_q;
      release dut_small.ts_hi_q;
      release ts_exp;
      repeat (2) @(negedge clk);
      $asserton(0, dut_big.a_now_counts, dut_small.a_now_counts);
      for (int i = 0; i < 40; i++) begin
        @(negedge clk);
        random_cycle(70);
      end
      idle_inputs();
    end
    check("high half after the wrap", 64'(now[0][63:32]), 64'h0);

    // RESET IN MID-TRAFFIC
    @(negedge clk);
    random_cycle(100);
    #1 rst_n = 1'b0;
    checking = 1'b0;
    repeat (3) begin
      @(negedge clk);
      random_cycle(100);
      for (int d = 0; d < 2; d++) begin
        check("valid in reset", 64'({req[d].valid, rsp0[d].valid, rsp1[d].valid}), 64'h0);
        check("now_o in reset", now[d], 64'h0);
      end
    end
    @(posedge clk);
    #1 rst_n = 1'b1;
    checking = 1'b1;
    settle   = 16'd5;
    for (int i = 0; i < 200; i++) begin
      @(negedge clk);
      random_cycle(90);
    end
    idle_inputs();
    repeat (2) @(negedge clk);

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
