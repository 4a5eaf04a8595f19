// Input ports of one size against a model of their rules: directed cases, then random traffic.
module tb_funnel_in_bench
  import gz_funnel_pkg::*;
#(
    parameter int unsigned Inputs = 16
) (
    input  logic clk_i,
    output bit   done_o,
    output int   errors_o
);

  localparam logic [CountW-1:0] TakenMax = {CountW{1'b1}};

  // DUT
  logic                        rst_n = 1'b0;
  logic [Inputs-1:0]           src_valid = '0;
  logic [Inputs-1:0]           src_ready;
  logic [Inputs-1:0][RecW-1:0] src_data = '0;
  logic [Inputs-1:0]           take_en = '0;
  logic                        arm = 1'b0;
  logic                        clear = 1'b0;
  logic [Inputs-1:0]           req;
  logic [Inputs-1:0][RecW-1:0] head;
  logic [Inputs-1:0]           head_old;
  logic [Inputs-1:0]           grant = '0;
  logic [InputW-1:0]           taken_index = '0;
  logic [CountW-1:0]           taken;

  gz_funnel_in #(
      .Inputs(Inputs)
  ) dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .src_valid_i  (src_valid),
      .src_ready_o  (src_ready),
      .src_data_i   (src_data),
      .take_en_i    (take_en),
      .arm_i        (arm),
      .clear_i      (clear),
      .req_o        (req),
      .head_o       (head),
      .head_old_o   (head_old),
      .grant_i      (grant),
      .taken_index_i(taken_index),
      .taken_o      (taken)
  );

  // ERRORS
  tb_funnel_unit_pkg::bench_log #(RecW) report = new($sformatf("Inputs=%0d", Inputs));

  // MODEL
  // Updated at every edge from the inputs of the cycle before it. The skid
  // buffer of an input is a queue of records with their old flags.
  typedef struct packed {
    logic            old;
    logic [RecW-1:0] data;
  } held_t;

  held_t             skid_exp[Inputs][$];
  logic [Inputs-1:0] ready_exp = '0;
  logic [CountW-1:0] taken_exp[Inputs];
  logic [Inputs-1:0] fired = '0;  // taken at the last edge
  logic [Inputs-1:0] last_grant = '0;
  logic              last_clear = 1'b0;
  bit                reset_seen = 1'b0;  // the flops have seen a clock edge in reset

  // Events seen, so the random run can show that it reached each rule
  int                seen_push_pop = 0;
  int                seen_full = 0;
  int                seen_old = 0;
  int                seen_clear_grant = 0;
  int                seen_counting_read = 0;
  int                seen_arm_held = 0;

  task automatic check_outputs();
    for (int n = 0; n < Inputs; n++) begin
      report.check($sformatf("src_ready_o[%0d]", n), RecW'(src_ready[n]), RecW'(ready_exp[n]));
      report.check($sformatf("req_o[%0d]", n), RecW'(req[n]), RecW'(skid_exp[n].size() != 0));
      if (skid_exp[n].size() != 0) begin
        report.check($sformatf("head_o[%0d]", n), head[n], skid_exp[n][0].data);
        report.check($sformatf("head_old_o[%0d]", n), RecW'(head_old[n]),
                     RecW'(skid_exp[n][0].old));
      end
    end
    if (int'(taken_index) < Inputs) begin
      report.check($sformatf("taken_o[%0d]", taken_index), RecW'(taken),
                   RecW'(taken_exp[taken_index]));
    end
  endtask

  always @(posedge clk_i) begin
    if (!rst_n) begin
      for (int n = 0; n < Inputs; n++) begin
        skid_exp[n].delete();
        taken_exp[n] = '0;
      end
      ready_exp = '0;
      fired = '0;
      last_grant = '0;
      last_clear = 1'b0;
      if (reset_seen) begin
        report.check("src_ready_o in reset", RecW'(src_ready), '0);
        report.check("req_o in reset", RecW'(req), '0);
      end
      reset_seen = 1'b1;
    end else begin
      check_outputs();
      if (int'(taken_index) < Inputs && last_grant[taken_index] && !last_clear) begin
        seen_counting_read++;
      end
      if (clear && grant != '0) seen_clear_grant++;

      for (int n = 0; n < Inputs; n++) begin
        fired[n] = src_valid[n] && ready_exp[n];
        if (arm) begin
          if (skid_exp[n].size() != 0) seen_arm_held++;
          for (int i = 0; i < skid_exp[n].size(); i++) skid_exp[n][i].old = 1'b1;
        end
        if (grant[n]) begin
          if (skid_exp[n].size() == 0) begin
            report.fail($sformatf("testbench granted empty input %0d", n));
          end else begin
            if (skid_exp[n][0].old) seen_old++;
            void'(skid_exp[n].pop_front());
          end
        end
        if (fired[n]) begin
          skid_exp[n].push_back({1'b0, src_data[n]});
          if (grant[n]) seen_push_pop++;
        end
        if (skid_exp[n].size() > 2) report.fail($sformatf("input %0d took a third record", n));
        if (skid_exp[n].size() == 2) seen_full++;
        ready_exp[n] = take_en[n] && skid_exp[n].size() <= 1;

        if (clear) begin
          taken_exp[n] = '0;
        end else if (grant[n] && taken_exp[n] != TakenMax) begin
          taken_exp[n] = taken_exp[n] + CountW'(1);
        end
      end
      last_grant = grant;
      last_clear = clear;
    end
  end

  // STIMULUS
  function automatic logic [RecW-1:0] random_record();
    return {$urandom(), $urandom(), $urandom(), $urandom()};
  endfunction

  // A source keeps its record until it is taken, then offers a new one or none.
  task automatic offer(logic [Inputs-1:0] wanted);
    for (int n = 0; n < Inputs; n++) begin
      if (!src_valid[n] || fired[n]) begin
        src_valid[n] = wanted[n];
        src_data[n]  = random_record();
      end
    end
  endtask

  function automatic logic [Inputs-1:0] held_mask();
    logic [Inputs-1:0] mask;
    for (int n = 0; n < Inputs; n++) mask[n] = skid_exp[n].size() != 0;
    return mask;
  endfunction

  // One random input among those that hold a record, or none
  function automatic logic [Inputs-1:0] random_grant(int percent);
    logic [Inputs-1:0] held;
    int                count;
    int                pick;
    held  = held_mask();
    count = $countones(held);
    if (count == 0 || $urandom_range(99) >= percent) return '0;
    pick = $urandom_range(count - 1);
    for (int n = 0; n < Inputs; n++) begin
      if (held[n]) begin
        if (pick == 0) return Inputs'(1) << n;
        pick--;
      end
    end
    return '0;
  endfunction

  function automatic logic [Inputs-1:0] random_mask(int percent);
    logic [Inputs-1:0] mask;
    for (int n = 0; n < Inputs; n++) mask[n] = $urandom_range(99) < percent;
    return mask;
  endfunction

  task automatic idle();
    @(negedge clk_i);
    offer('0);
    grant = '0;
    arm   = 1'b0;
    clear = 1'b0;
  endtask

  task automatic reset_dut();
    @(negedge clk_i);
    rst_n = 1'b0;
    offer('0);
    grant = '0;
    arm   = 1'b0;
    clear = 1'b0;
    repeat (3) @(negedge clk_i);
    rst_n = 1'b1;
  endtask

  // Drain every skid buffer, one grant an edge, with no new records
  task automatic drain();
    take_en = '0;
    for (int i = 0; i < 2 * Inputs + 4; i++) begin
      @(negedge clk_i);
      offer('0);
      grant = random_grant(100);
      arm   = 1'b0;
      clear = 1'b0;
    end
    idle();
  endtask

  // DIRECTED CASES

  // Nothing is taken in reset, and the ready flop follows the enable from the
  // first edge after reset.
  task automatic case_reset();
    @(negedge clk_i);
    rst_n   = 1'b0;
    take_en = '1;
    offer('1);
    repeat (3) begin
      @(negedge clk_i);
      report.check("ready in reset", RecW'(src_ready), '0);
      report.check("req in reset", RecW'(req), '0);
    end
    rst_n = 1'b1;
    report.check("ready in the first cycle after reset", RecW'(src_ready), '0);
    @(negedge clk_i);
    report.check("ready one edge after reset", RecW'(src_ready), RecW'({Inputs{1'b1}}));
    report.check("req one edge after reset", RecW'(req), '0);
    @(negedge clk_i);
    report.check("req two edges after reset", RecW'(req), RecW'({Inputs{1'b1}}));
    drain();
  endtask

  // One input granted at every edge takes a record at every edge.
  task automatic case_stream();
    int taken_before;
    take_en = '0;
    take_en[0] = 1'b1;
    taken_before = 0;
    for (int i = 0; i < 24; i++) begin
      @(negedge clk_i);
      offer(Inputs'(1));
      grant = held_mask() & Inputs'(1);
      if (i >= 2) begin
        report.check("streaming ready", RecW'(src_ready[0]), 1);
        report.check("streaming req", RecW'(req[0]), 1);
      end
      if (fired[0]) taken_before++;
    end
    if (taken_before < 22) begin
      report.fail($sformatf("stream took %0d records in 24 cycles", taken_before));
    end
    drain();
  endtask

  // Two records fill a skid buffer and drop the ready flop; a grant raises it
  // again at the same edge.
  task automatic case_fill();
    int k;
    take_en = '1;
    for (int i = 0; i < 4; i++) begin
      @(negedge clk_i);
      offer('1);
      grant = '0;
    end
    report.check("ready of full buffers", RecW'(src_ready), '0);
    for (int n = 0; n < Inputs; n++) begin
      report.check("two held", RecW'(skid_exp[n].size()), 2);
    end
    k = $urandom_range(Inputs - 1);
    grant = Inputs'(1) << k;
    @(negedge clk_i);
    offer('1);
    grant = '0;
    report.check("ready after the pop", RecW'(src_ready), RecW'(Inputs'(1) << k));
    @(negedge clk_i);
    offer('1);
    report.check("ready after the refill", RecW'(src_ready), '0);
    drain();
  endtask

  // Clearing the enable stops taking records and keeps those held.
  task automatic case_enable();
    take_en = '1;
    @(negedge clk_i);
    offer('1);
    grant = '0;
    take_en = '0;
    @(negedge clk_i);
    offer('1);
    report.check("ready one edge after the enable falls", RecW'(src_ready), '0);
    report.check("one record held", RecW'(req), RecW'({Inputs{1'b1}}));
    for (int i = 0; i < 6; i++) begin
      @(negedge clk_i);
      offer('1);
      report.check("no ready without the enable", RecW'(src_ready), '0);
    end
    report.check("records kept", RecW'(req), RecW'({Inputs{1'b1}}));
    drain();
    offer('0);
  endtask

  // Records held at an ARM edge become old, and later ones are new.
  task automatic case_arm();
    take_en = '1;
    repeat (3) begin
      @(negedge clk_i);
      offer('1);
      grant = '0;
    end
    take_en = '0;
    @(negedge clk_i);
    offer('1);
    @(negedge clk_i);
    offer('1);
    report.check("ready low before ARM", RecW'(src_ready), '0);
    arm = 1'b1;
    @(negedge clk_i);
    arm = 1'b0;
    report.check("heads old after ARM", RecW'(head_old), RecW'({Inputs{1'b1}}));
    take_en = '1;
    for (int i = 0; i < 4 * Inputs; i++) begin
      @(negedge clk_i);
      offer('1);
      grant = random_grant(100);
    end
    drain();
  endtask

  // TAKEN counts grants; CLEAR wins over a count at the same edge, and a
  // count read in the cycle after its grant is already there.
  task automatic case_taken();
    int k;
    k = $urandom_range(Inputs - 1);
    take_en = '1;
    for (int i = 0; i < 6 * Inputs; i++) begin
      @(negedge clk_i);
      offer('1);
      grant = random_grant(90);
      taken_index = InputW'($urandom_range(Inputs - 1));
      if (grant != '0) begin
        // read the granted input in the next cycle
        @(negedge clk_i);
        taken_index = InputW'($clog2(grant));
        offer('1);
        grant = '0;
      end
    end
    // clear at the edge of a grant
    wait_held(k);
    grant = Inputs'(1) << k;
    clear = 1'b1;
    taken_index = InputW'(k);
    @(negedge clk_i);
    grant = '0;
    clear = 1'b0;
    report.check("count of a grant at the CLEAR edge", RecW'(taken), 0);
    // clear at the edge after a grant
    wait_held(k);
    grant = Inputs'(1) << k;
    @(negedge clk_i);
    grant = '0;
    report.check("count before CLEAR", RecW'(taken), 1);
    clear = 1'b1;
    @(negedge clk_i);
    clear = 1'b0;
    report.check("count after CLEAR", RecW'(taken), 0);
    drain();
  endtask

  task automatic wait_held(int k);
    for (int i = 0; i < 8 && skid_exp[k].size() == 0; i++) begin
      @(negedge clk_i);
      offer('1);
      grant = '0;
      clear = 1'b0;
    end
    if (skid_exp[k].size() == 0) report.fail($sformatf("input %0d never filled", k));
  endtask

  // TAKEN saturates at 2^48 - 1. The counters are set close to it, with their
  // assertions off around the jump.
  logic [Inputs-1:0][CountW-1:0] near;

  task automatic case_saturate();
    int k;
    k = $urandom_range(Inputs - 1);
    idle();
    // checks already under way at the jump would still complete, so they are
    // stopped an edge before it
    $assertoff(0, dut);
    idle();
    for (int n = 0; n < Inputs; n++) begin
      near[n] = TakenMax - CountW'(n % 3);
      taken_exp[n] = near[n];
    end
    force dut.taken_q = near;
    #1;
    release dut.taken_q;
    repeat (2) idle();
    $asserton(0, dut);
    take_en = '1;
    for (int i = 0; i < 8 * Inputs; i++) begin
      @(negedge clk_i);
      offer('1);
      grant = random_grant(100);
      taken_index = InputW'(k);
      if (i % 2 == 0) taken_index = InputW'($urandom_range(Inputs - 1));
    end
    report.check("saturated count", RecW'(taken_exp[k]), RecW'(TakenMax));
    drain();
    clear = 1'b1;
    idle();
  endtask

  // RANDOM TRAFFIC
  // ARM is only given at an edge that takes no record, as the run state
  // keeps every ready flop low in the ARM cycle.
  task automatic random_run(int cycles);
    int valid_percent;
    int grant_percent;
    for (int i = 0; i < cycles; i++) begin
      @(negedge clk_i);
      if (i % 500 == 0) begin
        valid_percent = $urandom_range(100, 20);
        grant_percent = $urandom_range(100, 30);
      end
      if ($urandom_range(99) < 4) take_en = random_mask($urandom_range(1) ? 90 : 30);
      offer(random_mask(valid_percent));
      grant = random_grant(grant_percent);
      clear = $urandom_range(99) < 2;
      arm = ($urandom_range(99) < 5) && ((src_valid & ready_exp) == '0);
      taken_index = InputW'($urandom_range(Inputs - 1));
    end
    idle();
  endtask

  initial begin
    int unsigned seed;
    int unsigned cycles;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    void'($urandom(seed * 131 + Inputs));
    for (int n = 0; n < Inputs; n++) taken_exp[n] = '0;

    case_reset();
    case_stream();
    case_fill();
    case_enable();
    case_arm();
    case_taken();
    case_saturate();
    reset_dut();
    random_run(cycles / 2);

    // reset in mid-traffic: held records are lost and the counters are zero
    take_en = '1;
    random_run(50);
    reset_dut();
    report.check("req after reset", RecW'(req), '0);
    random_run(cycles / 2);
    drain();

    if (seen_push_pop == 0) report.fail("no take and grant at one edge");
    if (seen_full == 0) report.fail("no skid buffer held two records");
    if (seen_old == 0) report.fail("no old record granted");
    if (seen_clear_grant == 0) report.fail("no CLEAR at a grant edge");
    if (seen_counting_read == 0) report.fail("no TAKEN read in the cycle after its grant");
    if (seen_arm_held == 0) report.fail("no ARM with records held");
    $display("Inputs=%0d: %0d errors; take and grant %0d, full %0d, old %0d, counts read early %0d",
             Inputs, report.errors, seen_push_pop, seen_full, seen_old, seen_counting_read);
    errors_o = report.errors;
    done_o   = 1'b1;
  end

endmodule
