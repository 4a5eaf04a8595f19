// Included inside the buffer and capture control testbenches. The module
// declares CheckW, Watchdog and RandomCycles and the tasks drive, check_cycle,
// model_edge, do_reset, test_directed and test_random.

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cyc = 0;
  int   errors = 0;
  logic checking = 1'b0;

  always #5 clk = !clk;

  tb_funnel_watchdog #(
      .Cycles(Watchdog)
  ) u_watchdog (
      .clk_i(clk)
  );

  // CHECKS
  task automatic check(string what, logic [CheckW-1:0] seen, logic [CheckW-1:0] expected);
    if (seen !== expected) begin
      errors++;
      if (errors <= 20) begin
        $display("ERROR cycle %0d: %s: seen %0h, expected %0h", cyc, what, seen, expected);
      end
    end
  endtask

  task automatic expect_true(string what, logic cond);
    check(what, CheckW'(cond), CheckW'(1));
  endtask

  // CYCLE ENGINE
  // One process drives the inputs of a cycle, checks it and applies its
  // edge to the model; the test asks for one cycle at a time with step().
  int steps_asked = 0;
  int steps_done = 0;

  initial begin
    forever begin
      wait (steps_asked > steps_done);
      drive();
      #2;
      if (checking) check_cycle();
      @(posedge clk);
      model_edge();
      cyc++;
      #1;
      steps_done++;
    end
  end

  task automatic step();
    steps_asked++;
    wait (steps_done == steps_asked);
  endtask

  task automatic steps(int n);
    repeat (n) step();
  endtask

  // TESTS
  initial begin
    int unsigned seed;
    int unsigned cycles;
    string test;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("test=%s", test)) test = "directed";
    if (!$value$plusargs("cycles=%d", cycles)) cycles = RandomCycles;
    do_reset();

    if (test == "directed") begin
      test_directed();
    end else if (test == "random") begin
      test_random(int'(cycles));
    end else begin
      $error("unknown test %s", test);
      errors++;
    end

    tb_funnel_unit_pkg::finish_test(errors);
  end
