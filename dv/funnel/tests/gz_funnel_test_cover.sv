// Directed tests for corners that the random tests reach only by chance.
class fun_test_cover extends fun_test;
  function new(string name, virtual gz_funnel_if vif, int inputs, int entries);
    super.new(name, vif, inputs, entries);
  endfunction

  virtual task body();
    case (name)
      "top_every_source": every_source();
      "top_full_stop_pop": full_stop_pop();
      default: error("unknown test");
    endcase
  endtask

  function bit triggers_idle();
    foreach (env.triggers[n]) if (!env.triggers[n].idle()) return 1'b0;
    return !env.halt.high && env.halt.count == 0;
  endfunction

  // EVERY SOURCE AT ONE EDGE
  // Every input and halt_i rise at the sampling edge of a PULSE write. The
  // pulse is written at a swept distance from the rise, because the edge
  // that completes the write is not known ahead.
  task every_source();
    require = '{"event_every_source", "trig_all_inputs_one_edge", "event_pulse", "event_halt",
                "grant_queue"};
    env.halt.gap_min = 1;
    env.halt.gap_max = 2;
    env.halt.width_max = 1;
    for (int round = 0; round < 4; round++) begin
      int hits;
      setup = default_setup();
      if (round % 2 == 0) begin
        for (int c = 0; c < Channels; c++) begin
          setup.chan_in[c] = {1'b1, all};
          setup.chan_halt[c] = all;
        end
        setup.upward = 4'hF;
      end else random_masks();
      setup.capture = round < 2 ? 4'h0 : 4'h1;
      setup.post = $urandom_range(300, 50);
      sources_mode(round < 2 ? SrcAlways : SrcRandom);
      capture_start();
      hits = 0;
      for (int distance = 0; distance < 6; distance++) begin
        int hits_before;
        int waited;
        hits_before = fun_cov::count("event_every_source");
        waited = 0;
        while (!triggers_idle() && waited < 1000) begin
          cycles(1);
          waited++;
        end
        if (!triggers_idle()) error("triggers did not return to idle");
        fork
          begin
            cycles(distance);
            foreach (env.triggers[n]) env.triggers[n].requests++;
            env.halt.requests++;
          end
          pulse(4'($urandom()) | 4'h1);
        join
        cycles(Latency + 10);
        if (fun_cov::count("event_every_source") != hits_before) hits++;
      end
      note($sformatf("round %0d: every source at one edge %0d times", round, hits));
      cycles(20);
      stop_capture();
      capture_end();
    end
  endtask

  // FULL STOP GRANTED BESIDE A POP
  // One input writes every cycle into a FIFO with stop-when-full, and a
  // single pop is issued a swept number of grants ahead of the stop, until
  // its load meets the edge that grants STOP. The bank of the fetch moves
  // the load by an edge, so only every other edge can be met for one stop
  // level. A capture record mid-fill lowers the reserve by one and moves the
  // stop to the other parity, which is tried first. Only the capture that hits is read out and
  // audited, to keep the run short.
  task full_stop_pop();
    bit done;
    require = '{"grant_stop_full_at_pop", "stop_full", "arm_fifo_stop_full"};
    done = 1'b0;
    for (int with_capture = 1; with_capture >= 0 && !done; with_capture--) begin
      for (int lead = 2; lead < 8 && !done; lead++) begin
        int hits_before;
        int waited;
        fun_entry_t e;
        bit refused;
        hits_before = fun_cov::count("grant_stop_full_at_pop");
        setup = default_setup();
        setup.fifo = 1'b1;
        setup.stop_full = 1'b1;
        setup.capture = 4'h1;
        setup.post = entries - 2;
        sources_mode(SrcIdle);
        env.sources[0].mode = SrcAlways;
        audit.forget();
        capture_start();
        if (with_capture) begin
          cycles(entries / 2);
          pulse(4'h1);
        end
        waited = 0;
        while (entries - 1 - model.granted_level > lead && waited < 2 * entries) begin
          cycles(1);
          waited++;
        end
        pop_entry(e, refused);
        if (refused) error("pop ahead of the full stop refused");
        else audit.add(e);
        wait_state(StStopped);
        if (fun_cov::count("grant_stop_full_at_pop") != hits_before) begin
          note($sformatf("STOP granted beside a pop: capture %0d, pop %0d grants ahead",
                         with_capture, lead));
          capture_end(StopFull);
          done = 1'b1;
        end
      end
    end
  endtask
endclass
