// Unit testbench for the trace writer's record intake.
module tb_trace;
  import gz_pkg::*;

  localparam longint Watchdog = 200000;
  localparam int AxiAddrW = 48;
  localparam int AxiIdW = 4;
  localparam logic [47:0] Base = 48'h0000_1234_0000;
  localparam logic [31:0] Size = 32'd4096;
  localparam int SweepRecords = 400;
  localparam int EventRecords = 800;

  // DUT
  logic clk_i;
  logic rst_ni;
  trace_cfg_t cfg;
  logic evt_pop;
  logic evt_empty;
  logic evt_data_valid;
  logic [RecW-1:0] evt_data;
  logic swp_valid;
  logic swp_ready;
  logic [RecW-1:0] swp_data;
  logic [AxiIdW-1:0] awid;
  logic [AxiAddrW-1:0] awaddr;
  logic [7:0] awlen;
  logic awvalid;
  logic awready;
  logic [RecW-1:0] wdata;
  logic wlast;
  logic wvalid;
  logic wready;
  logic [AxiIdW-1:0] bid;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic idle;
  logic error;
  logic [1:0] resp;
  logic full;
  logic err_pulse;
  logic wmark_pulse;
  logic [31:0] wrptr;
  logic [31:0] lost;

  gz_trace #(
      .AxiAddrW(AxiAddrW),
      .AxiIdW  (AxiIdW)
  ) u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_i           (cfg),
      .err_clr_i       (1'b0),
      .evt_pop_o       (evt_pop),
      .evt_empty_i     (evt_empty),
      .evt_data_valid_i(evt_data_valid),
      .evt_data_i      (evt_data),
      .swp_valid_i     (swp_valid),
      .swp_ready_o     (swp_ready),
      .swp_data_i      (swp_data),
      .awid_o          (awid),
      .awaddr_o        (awaddr),
      .awlen_o         (awlen),
      .awvalid_o       (awvalid),
      .awready_i       (awready),
      .wdata_o         (wdata),
      .wlast_o         (wlast),
      .wvalid_o        (wvalid),
      .wready_i        (wready),
      .bid_i           (bid),
      .bresp_i         (bresp),
      .bvalid_i        (bvalid),
      .bready_o        (bready),
      .idle_o          (idle),
      .error_o         (error),
      .resp_o          (resp),
      .full_o          (full),
      .err_pulse_o     (err_pulse),
      .wmark_pulse_o   (wmark_pulse),
      .wrptr_o         (wrptr),
      .lost_o          (lost)
  );

  // CLOCK AND CYCLE COUNT
  longint cycle;

  initial begin
    clk_i = 1'b0;
    forever #5 clk_i = ~clk_i;
  end

  initial cycle = 0;
  always @(posedge clk_i) cycle <= cycle + 1;

  always @(posedge clk_i) begin
    if (cycle > Watchdog) begin
      $display("TEST FAILED: cycle watchdog at %0d", cycle);
      $finish;
    end
  end

  // CHECK STATE
  int errors;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $display("ERROR at cycle %0d: %s", cycle, msg);
  endfunction

  function automatic bit chance(int percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  // EVENT SOURCE
  // A pop returns its record one or two cycles later, as the event FIFO does.
  int events_left;
  int events_sent;
  int evt_delay;
  bit evt_waiting;

  assign evt_empty = (events_left == 0);

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_data_valid <= 1'b0;
      evt_data <= '0;
      evt_waiting <= 1'b0;
      evt_delay <= 0;
      events_sent <= 0;
    end else begin
      evt_data_valid <= 1'b0;
      if (evt_pop) begin
        if (evt_empty) fail("event pop while empty");
        if (evt_waiting) fail("event pop with a pop in flight");
        events_left <= events_left - 1;
        evt_waiting <= 1'b1;
        evt_delay   <= $urandom_range(1, 0);
      end else if (evt_waiting && evt_delay > 0) begin
        evt_delay <= evt_delay - 1;
      end else if (evt_waiting) begin
        evt_data_valid <= 1'b1;
        evt_data <= {REC_EVENT, 92'd0, 32'(events_sent)};
        events_sent <= events_sent + 1;
        evt_waiting <= 1'b0;
      end
    end
  end

  // SWEEP SOURCE
  int sweeps_left;
  int sweeps_sent;

  assign swp_valid = (sweeps_left > 0);
  assign swp_data  = {REC_STATE, 92'd0, 32'(sweeps_sent)};

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweeps_sent <= 0;
    end else if (swp_valid && swp_ready) begin
      sweeps_left <= sweeps_left - 1;
      sweeps_sent <= sweeps_sent + 1;
    end
  end

  // ARBITRATION CHECK
  // While a sweep record waits, at most one event record may be taken before it.
  int events_ahead;
  int most_ahead;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_ahead <= 0;
      most_ahead   <= 0;
    end else if (swp_valid && swp_ready) begin
      events_ahead <= 0;
    end else if (swp_valid && evt_pop) begin
      events_ahead <= events_ahead + 1;
      if (events_ahead + 1 > most_ahead) most_ahead <= events_ahead + 1;
      if (events_ahead >= 1) begin
        fail($sformatf(
             "%0d event records taken while sweep record %0d waits", events_ahead + 1, sweeps_sent
             ));
      end
    end else if (!swp_valid) begin
      events_ahead <= 0;
    end
  end

  // RECORD ORDER
  logic [RecW-1:0] taken[$];

  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (evt_data_valid) taken.push_back(evt_data);
      if (swp_valid && swp_ready) taken.push_back(swp_data);
    end
  end

  // AXI SUBORDINATE
  // Every beat must carry the next record in the order the writer took them.
  int beats_left[$];
  logic [AxiIdW-1:0] burst_ids[$];
  logic [AxiIdW-1:0] done_ids[$];
  int beats_written;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      awready <= 1'b0;
      wready <= 1'b0;
      bvalid <= 1'b0;
      bid <= '0;
      bresp <= 2'b00;
      beats_written <= 0;
    end else begin
      if (awvalid && awready) begin
        beats_left.push_back(int'(awlen) + 1);
        burst_ids.push_back(awid);
      end
      if (wvalid && wready) begin
        if (taken.size() == 0) begin
          fail("beat written with no record taken");
        end else begin
          if (wdata !== taken[0]) fail($sformatf("beat %h, expected %h", wdata, taken[0]));
          void'(taken.pop_front());
        end
        beats_written <= beats_written + 1;
        if (beats_left.size() != 0) begin
          beats_left[0] = beats_left[0] - 1;
          if ((beats_left[0] == 0) != wlast) fail("wlast does not end the burst");
          if (beats_left[0] == 0) begin
            void'(beats_left.pop_front());
            done_ids.push_back(burst_ids.pop_front());
          end
        end
      end
      if (bvalid && bready) bvalid <= 1'b0;
      if ((!bvalid || bready) && done_ids.size() != 0 && chance(60)) begin
        bvalid <= 1'b1;
        bid <= done_ids.pop_front();
        bresp <= 2'b00;
      end
      awready <= chance(70);
      wready  <= chance(80);
    end
  end

  // Software reads every record as soon as it is written.
  logic enable;
  logic [31:0] rdptr_q;

  always @(posedge clk_i) rdptr_q <= wrptr;

  assign cfg = '{enable: enable, base: Base, size: Size, rdptr: rdptr_q, wmark: 32'd0};

  // MAIN
  string test_name;
  int seed;

  task automatic test_alternate();
    longint start_cycle;
    events_left = EventRecords;
    sweeps_left = SweepRecords;
    start_cycle = cycle;
    while (sweeps_left > 0 && cycle < start_cycle + 100000) @(posedge clk_i);
    if (sweeps_left > 0) begin
      fail($sformatf("%0d sweep records still wait with %0d events left", sweeps_left, events_left
           ));
    end
    if (events_left == 0) fail("event stream ran dry before the sweep finished");
    events_left = 0;
    while (!idle && cycle < start_cycle + 120000) @(posedge clk_i);
    repeat (20) @(posedge clk_i);
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "alternate";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    events_left = 0;
    sweeps_left = 0;
    enable = 1'b0;

    rst_ni = 1'b0;
    repeat (3) @(posedge clk_i);
    rst_ni <= 1'b1;
    repeat (2) @(posedge clk_i);
    enable <= 1'b1;
    repeat (4) @(posedge clk_i);

    case (test_name)
      "alternate": test_alternate();
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    if (!idle) fail("writer not idle at the end");
    if (taken.size() != 0) fail($sformatf("%0d records never written", taken.size()));
    if (beats_written != sweeps_sent + events_sent) begin
      fail($sformatf("%0d beats for %0d records", beats_written, sweeps_sent + events_sent));
    end
    if (error) fail("trace error set");
    $display("%s: %0d sweep and %0d event records, most events ahead %0d, %0d cycles, %0d errors",
             test_name, sweeps_sent, events_sent, most_ahead, cycle, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
