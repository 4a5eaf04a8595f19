// Unit testbench for the trace writer's record intake and restart.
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
  logic err_clr;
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
      .err_clr_i       (err_clr),
      .evt_pop_o       (evt_pop),
      .evt_empty_i     (evt_empty),
      .evt_data_valid_i(evt_data_valid),
      .evt_data_i      (evt_data),
      .swp_valid_i     (swp_valid),
      .swp_ready_o     (swp_ready),
      .swp_data_i      (swp_data),
      .rec_valid_o     (),
      .rec_ready_i     (1'b0),
      .rec_data_o      (),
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
  // Responses come in order. The burst numbered fail_burst is answered SLVERR,
  // hold_b keeps the next response back, and hold_after_fail sets it with the
  // failed response.
  int beats_left[$];
  logic [AxiIdW-1:0] burst_ids[$];
  logic [AxiIdW-1:0] done_ids[$];
  int beats_written;
  int fail_burst;
  bit hold_b;
  bit hold_after_fail;
  int answered;

  // MEMORY IMAGE
  // The beats of a burst land in the image only once it is answered OKAY.
  logic [RecW-1:0] image[int];
  logic [RecW-1:0] beats_sent[$];
  int aw_offsets[$];
  int aw_lengths[$];
  int done_offsets[$];
  int done_lengths[$];
  int okay_beats;
  int aw_taken;
  int responses;
  int old_bursts;  // bursts issued before the last enable
  int okay_old;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      awready <= 1'b0;
      wready <= 1'b0;
      bvalid <= 1'b0;
      bid <= '0;
      bresp <= 2'b00;
      beats_written <= 0;
      answered <= 0;
    end else begin
      if (awvalid && awready) begin
        beats_left.push_back(int'(awlen) + 1);
        burst_ids.push_back(awid);
        aw_offsets.push_back(int'(awaddr - Base));
        aw_taken++;
        aw_lengths.push_back(int'(awlen) + 1);
      end
      if (wvalid && wready) begin
        if (taken.size() == 0) begin
          fail("beat written with no record taken");
        end else begin
          if (wdata !== taken[0]) fail($sformatf("beat %h, expected %h", wdata, taken[0]));
          void'(taken.pop_front());
        end
        beats_written <= beats_written + 1;
        beats_sent.push_back(wdata);
        if (beats_left.size() != 0) begin
          beats_left[0] = beats_left[0] - 1;
          if ((beats_left[0] == 0) != wlast) fail("wlast does not end the burst");
          if (beats_left[0] == 0) begin
            void'(beats_left.pop_front());
            done_ids.push_back(burst_ids.pop_front());
            done_offsets.push_back(aw_offsets.pop_front());
            done_lengths.push_back(aw_lengths.pop_front());
          end
        end
      end
      if (bvalid && bready) begin
        bvalid <= 1'b0;
        for (int beat = 0; beat < done_lengths[0]; beat++) begin
          if (bresp == 2'b00) begin
            image[done_offsets[0]+16*beat] = beats_sent[0];
            okay_beats++;
            if (responses < old_bursts) okay_old++;
          end
          void'(beats_sent.pop_front());
        end
        void'(done_offsets.pop_front());
        void'(done_lengths.pop_front());
        responses++;
      end
      if ((!bvalid || bready) && done_ids.size() != 0 && !hold_b && chance(60)) begin
        bvalid <= 1'b1;
        bid <= done_ids.pop_front();
        bresp <= (answered == fail_burst) ? 2'b10 : 2'b00;
        if (answered == fail_burst && hold_after_fail) hold_b = 1'b1;
        answered <= answered + 1;
      end
      awready <= chance(70);
      wready  <= chance(80);
    end
  end

  // Software sets the read pointer to zero while the writer is disabled. With
  // follow set it reads every record as soon as it is written, and otherwise
  // reads none.
  logic enable;
  logic follow;
  logic [31:0] rdptr_q;
  logic [31:0] size;
  logic [31:0] wmark;

  always @(posedge clk_i) rdptr_q <= !enable ? '0 : follow ? wrptr : rdptr_q;

  assign cfg = '{enable: enable, stream: 1'b0, base: Base, size: size, rdptr: rdptr_q,
                 wmark: wmark};

  // WATERMARK PULSES
  int wmark_pulses;

  always @(posedge clk_i) begin
    if (rst_ni && wmark_pulse) wmark_pulses++;
  end

  // MAIN
  string test_name;
  int seed;

  // The records after a restart fill the image from offset zero in order, up to
  // the write pointer. Returns the number of beats below the pointer.
  function automatic int check_image_from_zero();
    int new_beats;
    new_beats = int'(wrptr) / 16;
    if (new_beats == 0) fail("no record written after the restart");
    for (int beat = 0; beat < new_beats; beat++) begin
      if (!image.exists(16 * beat)) begin
        fail($sformatf("offset %0h never written", 16 * beat));
      end else if (image[16*beat][31:0] !== 32'(events_sent - new_beats + beat)) begin
        fail($sformatf("offset %0h holds event %0d, expected %0d", 16 * beat,
                       image[16*beat][31:0], events_sent - new_beats + beat));
      end
    end
    return new_beats;
  endfunction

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

  // An enable while the error is set starts the buffer over. Every burst
  // already in flight still answers, no burst is issued before the clear, and
  // the records after the restart fill the image from offset zero in order.
  task automatic test_restart_error(bit in_flight);
    longint start_cycle;
    int okay_at_error;
    int okay_before;
    int new_beats;
    start_cycle = cycle;
    events_left = 60;
    if (in_flight) begin
      // three bursts wait for their responses; the second is answered SLVERR
      hold_b = 1'b1;
      while (done_ids.size() < 3 && cycle < start_cycle + 20000) @(posedge clk_i);
      fail_burst = answered + 1;
      hold_after_fail = 1'b1;
      hold_b = 1'b0;
    end else begin
      fail_burst = 2;
    end
    while (!error && cycle < start_cycle + 20000) @(posedge clk_i);
    if (!error) fail("no error response taken");
    okay_at_error = okay_beats;
    enable <= 1'b0;
    repeat (3) @(posedge clk_i);
    if (in_flight) begin
      if (done_ids.size() == 0) fail("no burst in flight at the enable");
    end else begin
      while ((done_ids.size() != 0 || bvalid || beats_left.size() != 0)
             && cycle < start_cycle + 40000) begin
        @(posedge clk_i);
      end
    end
    if (!error) fail("error cleared without TRACE_ERR_CLR");
    enable <= 1'b1;
    @(posedge clk_i);
    events_left = 30;
    repeat (30) @(posedge clk_i);
    if (in_flight && done_ids.size() == 0) fail("no burst in flight after the enable");
    hold_after_fail = 1'b0;
    hold_b = 1'b0;
    while ((done_offsets.size() != 0 || beats_left.size() != 0)
           && cycle < start_cycle + 60000) begin
      @(posedge clk_i);
    end
    repeat (5) @(posedge clk_i);
    if (wrptr != 0) fail($sformatf("write pointer %0h after the restart, expected 0", wrptr));
    if (awvalid || aw_offsets.size() != 0) fail("burst issued while the error is set");
    okay_before = okay_beats;
    err_clr <= 1'b1;
    @(posedge clk_i);
    err_clr <= 1'b0;
    while ((events_left != 0 || !idle) && cycle < start_cycle + 80000) @(posedge clk_i);
    repeat (20) @(posedge clk_i);
    if (!idle) fail("writer not idle after the clear");
    if (error) fail("error set after the clear");

    new_beats = check_image_from_zero();
    if (okay_beats - okay_before != new_beats) begin
      fail($sformatf("%0d beats answered OKAY after the restart, pointer covers %0d",
                     okay_beats - okay_before, new_beats));
    end
    if (int'(lost) + okay_at_error + new_beats != events_sent) begin
      fail($sformatf("%0d lost, %0d written before the error and %0d after the restart of %0d",
                     lost, okay_at_error, new_beats, events_sent));
    end
    $display("%s: %0d records lost, %0d written before the error and %0d after the restart",
             test_name, lost, okay_at_error, new_beats);
  endtask

  // An enable with okay bursts in flight waits for their responses before the
  // first burst of the new lap, which starts at offset zero.
  task automatic test_restart_busy();
    longint start_cycle;
    int new_beats;
    start_cycle = cycle;
    events_left = 60;
    hold_b = 1'b1;
    while (done_ids.size() < 3 && cycle < start_cycle + 20000) @(posedge clk_i);
    enable <= 1'b0;
    repeat (3) @(posedge clk_i);

    // counts are read between edges
    @(negedge clk_i);
    if (done_ids.size() == 0) fail("no burst in flight at the enable");
    old_bursts = aw_taken + int'(awvalid);
    enable = 1'b1;
    events_left = 30;
    repeat (30) begin
      @(negedge clk_i);
      if (aw_taken + int'(awvalid) > old_bursts) begin
        fail("burst issued before the old bursts answered");
      end
    end
    if (done_ids.size() == 0) fail("no burst in flight after the enable");
    hold_b = 1'b0;
    while ((events_left != 0 || !idle) && cycle < start_cycle + 80000) @(posedge clk_i);
    repeat (20) @(posedge clk_i);
    if (!idle) fail("writer not idle after the restart");

    new_beats = check_image_from_zero();
    if (lost != 0) fail($sformatf("%0d records lost without an error", lost));
    if (okay_old + new_beats != events_sent) begin
      fail($sformatf("%0d written before and %0d after the restart of %0d", okay_old, new_beats,
                     events_sent));
    end
    $display("%s: %0d records written before and %0d after the restart", test_name, okay_old,
             new_beats);
  endtask

  // Waits until every record given is written and the writer is idle.
  task automatic drain(longint limit);
    longint start_cycle;
    start_cycle = cycle;
    while ((events_left != 0 || !idle) && cycle < start_cycle + limit) @(posedge clk_i);
    repeat (20) @(posedge clk_i);
    if (!idle) fail("writer not idle after its records");
  endtask

  // A memory enable with okay bursts in flight. From the edge after the enable
  // the write pointer reads zero, the responses of the old bursts leave it
  // there, and it then counts only the new lap's okay beats.
  task automatic test_enable_in_flight();
    longint start_cycle;
    int okay_at_enable;
    int new_okay;
    int new_beats;
    start_cycle = cycle;
    events_left = 20;
    drain(40000);
    if (wrptr != 32'h140) fail($sformatf("write pointer %0h after 20 records", wrptr));

    events_left = 60;
    hold_b = 1'b1;
    while (done_ids.size() < 3 && cycle < start_cycle + 60000) @(posedge clk_i);
    enable <= 1'b0;
    repeat (3) @(posedge clk_i);

    // counts are read between edges
    @(negedge clk_i);
    if (done_ids.size() == 0) fail("no burst in flight at the enable");
    old_bursts = aw_taken + int'(awvalid);
    okay_at_enable = okay_beats;
    enable = 1'b1;
    events_left = 30;
    @(negedge clk_i);
    hold_b = 1'b0;
    while ((events_left != 0 || !idle) && cycle < start_cycle + 120000) begin
      new_okay = okay_beats - okay_at_enable - okay_old;
      if (wrptr > 32'(16 * new_okay)) begin
        fail($sformatf("write pointer %0h with %0d new beats OKAY, %0d of %0d bursts answered",
                       wrptr, new_okay, responses, old_bursts));
      end
      @(negedge clk_i);
    end
    repeat (20) @(posedge clk_i);
    if (!idle) fail("writer not idle after the restart");

    new_beats = check_image_from_zero();
    new_okay  = okay_beats - okay_at_enable - okay_old;
    if (new_beats != new_okay) begin
      fail($sformatf("pointer covers %0d beats, %0d new beats answered OKAY", new_beats, new_okay));
    end
    if (lost != 0) fail($sformatf("%0d records lost without an error", lost));
    $display("%s: %0d records before the enable, %0d after it", test_name,
             okay_at_enable + okay_old, new_beats);
  endtask

  // A memory enable after a lap that left unread bytes above the new mark,
  // with nothing in flight. The mark is judged on the new buffer alone, so
  // it is crossed once, by the new records.
  task automatic test_enable_wmark();
    int pulses_at_enable;
    follow = 1'b0;
    wmark = 32'h800;
    events_left = 100;
    drain(40000);
    if (wrptr != 32'h640) fail($sformatf("write pointer %0h after 100 records", wrptr));
    if (wmark_pulses != 0) fail("watermark crossed below the mark");

    enable <= 1'b0;
    @(posedge clk_i);
    while (!idle) @(posedge clk_i);
    repeat (3) @(posedge clk_i);
    size  = 32'h800;
    wmark = 32'h400;
    @(negedge clk_i);
    pulses_at_enable = wmark_pulses;
    enable = 1'b1;
    repeat (20) begin
      @(negedge clk_i);
      if (wrptr != 0) fail($sformatf("write pointer %0h after the enable", wrptr));
    end
    if (wmark_pulses != pulses_at_enable) fail("watermark crossed on the old buffer");

    events_left = 64;
    drain(40000);
    if (wrptr != 32'h400) fail($sformatf("write pointer %0h after 64 new records", wrptr));
    if (wmark_pulses != pulses_at_enable + 1) begin
      fail($sformatf("%0d watermark crossings on the new buffer, expected 1",
                     wmark_pulses - pulses_at_enable));
    end
    void'(check_image_from_zero());
  endtask

  // A memory enable after a lap that ended 16 bytes behind the new read
  // pointer. The new buffer is empty, so it is not full.
  task automatic test_enable_full();
    events_left = 255;
    drain(80000);
    if (wrptr != 32'hFF0) fail($sformatf("write pointer %0h after 255 records", wrptr));

    enable <= 1'b0;
    @(posedge clk_i);
    while (!idle) @(posedge clk_i);
    repeat (3) @(posedge clk_i);
    @(negedge clk_i);
    enable = 1'b1;
    repeat (20) begin
      #1;
      if (full) fail("buffer full after the enable");
      @(negedge clk_i);
    end

    events_left = 10;
    drain(40000);
    if (wrptr != 32'hA0) fail($sformatf("write pointer %0h after 10 new records", wrptr));
    void'(check_image_from_zero());
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "alternate";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    fail_burst = -1;
    hold_b = 1'b0;
    hold_after_fail = 1'b0;
    okay_beats = 0;
    aw_taken = 0;
    responses = 0;
    old_bursts = 0;
    okay_old = 0;
    err_clr = 1'b0;
    events_left = 0;
    sweeps_left = 0;
    enable = 1'b0;
    follow = 1'b1;
    size = Size;
    wmark = 32'd0;
    wmark_pulses = 0;

    rst_ni = 1'b0;
    repeat (3) @(posedge clk_i);
    rst_ni <= 1'b1;
    repeat (2) @(posedge clk_i);
    enable <= 1'b1;
    repeat (4) @(posedge clk_i);

    case (test_name)
      "alternate": test_alternate();
      "restart_error": test_restart_error(1'b0);
      "restart_in_flight": test_restart_error(1'b1);
      "restart_busy": test_restart_busy();
      "enable_in_flight": test_enable_in_flight();
      "enable_wmark": test_enable_wmark();
      "enable_full": test_enable_full();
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
