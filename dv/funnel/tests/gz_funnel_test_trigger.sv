// Cross-trigger tests: events, storms, halts, pulses and the 4-cycle latency.
class fun_test_trigger extends fun_test;
  // latency counts
  longint halt_events;
  longint halt_on_time;
  longint halt_pulses;
  longint halt_unexplained;
  longint trig_free_fires;
  longint trig_on_time;
  longint capture_fires;
  longint capture_on_time;
  bit measuring;

  function new(string name, virtual gz_funnel_if vif, int inputs, int entries);
    super.new(name, vif, inputs, entries);
  endfunction

  function void route_everything();
    for (int c = 0; c < Channels; c++) begin
      setup.chan_in[c] = {1'b1, all};
      setup.chan_halt[c] = all;
    end
    setup.capture = 4'hF;
    setup.upward = 4'hF;
  endfunction

  // RANDOM TRIGGERS
  task random_triggers();
    require = '{"trig_raised", "trig_merged", "grant_queue", "grant_capture", "event_halt"};
    for (int i = 0; i < 6; i++) begin
      setup = default_setup();
      random_masks();
      setup.post = $urandom_range(600);
      setup.fifo = i % 3 == 2;
      pop_in_capture = setup.fifo;
      pop_gap_max = 2;
      sources_random();
      triggers_on(1'b1, 4, $urandom_range(300, 8), 16'($urandom()) | 16'h1);
      foreach (env.triggers[n]) env.triggers[n].hold_max = $urandom_range(60);
      env.halt.enable = 1'b1;
      env.halt.gap_min = 20;
      env.halt.gap_max = 400;
      env.upward.delay_max = $urandom_range(10);
      poll_regs = 1'b1;
      capture_start();
      begin
        int state;
        bit busy;
        int waited;
        waited = 0;
        do begin
          cycles(100);
          waited += 100;
          read_status(state, busy);
        end while (state != StStopped && waited < 3 * entries);
        if (state != StStopped) disarm();
      end
      triggers_on(1'b0);
      env.halt.enable = 1'b0;
      poll_regs = 1'b0;
      capture_end();
    end
  endtask

  // ALL INPUTS AT ONE EDGE
  task all_at_once();
    require = '{"trig_all_inputs_one_edge", "grant_capture", "trig_merged"};
    for (int i = 0; i < 8; i++) begin
      setup = default_setup();
      if (i % 2 == 0) route_everything();
      else random_masks();
      setup.post = $urandom_range(200);
      sources_mode(i < 4 ? SrcAlways : SrcRandom);
      capture_start();
      repeat (6) begin
        cycles($urandom_range(40, 1));
        if ($urandom_range(1)) env.halt.requests++;
        fire_together(all);
      end
      cycles(20);
      stop_capture();
      capture_end();
    end
  endtask

  // STORM UNDER FULL TRAFFIC
  // Every event a record or a count: the audit compares the events at the
  // pins with the TRIGGER records read and TRIG_REC_LOST.
  task storm(int rounds);
    require = '{"trig_rec_lost_full_queue", "grant_queue", "trig_all_inputs_one_edge"};
    for (int i = 0; i < rounds; i++) begin
      setup = default_setup();
      random_masks();
      setup.capture = i % 2 ? 4'h0 : 4'h1;
      setup.chan_in[0] = 17'h1;
      setup.post = entries / 2;
      sources_mode(SrcAlways);
      triggers_on(1'b1, 0, 3);
      env.halt.enable = 1'b1;
      env.halt.gap_min = 1;
      env.halt.gap_max = 3;
      env.halt.width_max = 1;
      capture_start();
      // stays below Entries entries, so the whole capture is read
      repeat (entries / 200) begin
        cycles(40);
        pulse(4'($urandom()));
        triggers_on(1'b0);
        fire_together(all);
        triggers_on(1'b1, 0, 3);
      end
      triggers_on(1'b0);
      env.halt.enable = 1'b0;
      stop_capture();
      capture_end();
      note($sformatf("storm %0d: %0d events, queue at most %0d of %0d", i, model.effect_events,
                     model.max_queue, inputs + 4));
    end
  endtask

  // HALT FROM ABOVE AND PULSES
  // halt_i events route to channels and monitors but never raise trig_o.
  task halts_and_pulses();
    bit [31:0] count;
    require = '{"event_halt", "event_pulse", "trig_raised"};
    for (int i = 0; i < 4; i++) begin
      setup = default_setup();
      for (int c = 0; c < Channels; c++) begin
        setup.chan_in[c] = 17'h10000;
        setup.chan_halt[c] = 16'($urandom()) & all;
      end
      setup.upward = 4'hF;
      setup.capture = i == 3 ? 4'h4 : 4'h0;
      setup.post = 20;
      sources_random();
      capture_start();
      repeat (30) begin
        env.halt.requests++;
        cycles($urandom_range(30, 3));
        if ($urandom_range(2) == 0) pulse(4'($urandom()));
      end
      cycles(20);
      if (i == 3) pulse(4'h4);
      cycles(20);
      stop_capture();
      capture_end();
      read(RegEventsHalt, count);
      note($sformatf("EVENTS_HALT %0d", count));
    end
    // in DISARMED after a reset, a pulse still fires its channels
    reset_dut(3);
    pulse(4'hA);
    cycles(8);
    read(RegEventsPulse, count);
    if (count != 1) error($sformatf("EVENTS_PULSE %0d after one pulse", count));
  endtask

  // LATENCY
  // Events sampled at edge s must show on mon_halt_o, trig_o and the capture
  // interrupt in the cycle after edge s+4; latency_monitor() counts them.
  task latency();
    require = '{"trig_all_inputs_one_edge", "grant_capture", "trig_raised"};
    setup = default_setup();
    route_everything();
    write(RegIrqEnable, 32'h2);
    for (int i = 0; i < 24; i++) begin
      bit [15:0] which;
      setup.post = $urandom_range(30);
      sources_mode(i % 2 ? SrcAlways : SrcRandom);
      capture_start();
      cycles($urandom_range(30, 6));
      which = i % 3 == 0 ? all : i % 3 == 1 ? 16'(1 << $urandom_range(inputs - 1)) :
              16'($urandom()) & all | 16'h1;
      fire_together(which);
      cycles(30);
      repeat (10) begin
        cycles($urandom_range(12, 1));
        fire_together(16'($urandom()) & all | 16'h2);
      end
      stop_capture();
      capture_end();
      write(RegIrqStatus, 32'hFF);
    end
    note($sformatf("mon_halt_o: %0d event edges, %0d pulses on time, %0d pulses with no event",
                   halt_events, halt_on_time, halt_unexplained));
    note($sformatf("trig_o: %0d fires on a free pair, %0d rose on time", trig_free_fires,
                   trig_on_time));
    note($sformatf("capture: %0d capture triggers, %0d interrupts on time", capture_fires,
                   capture_on_time));
    if (halt_events == 0 || halt_on_time != halt_events || halt_unexplained != 0)
      error("mon_halt_o was not exactly 4 cycles after every event");
    if (trig_free_fires == 0 || trig_on_time != trig_free_fires)
      error("trig_o was not exactly 4 cycles after every free fire");
    if (capture_fires == 0 || capture_on_time != capture_fires)
      error("a capture trigger did not take effect 4 cycles after its event");
  endtask

  // Pin-level latency check, run alongside the latency test.
  task latency_monitor();
    bit [15:0] prev_trig;
    bit prev_halt;
    longint event_edges[$];
    bit trig_q;
    bit ack_q;
    bit irq_q;
    longint edge_no;
    int high;
    high = 0;
    forever begin
      apb.sample_point();
      edge_no = vif.edges;
      if (!vif.s_rst_n) begin
        high = 0;
        prev_trig = '0;
        prev_halt = 1'b0;
        event_edges.delete();
        continue;
      end
      if (high < 2) begin
        high++;
        prev_trig = '0;
        prev_halt = 1'b0;
        continue;
      end
      // the cycle just ended is the one after edge edge_no-1
      while (event_edges.size() != 0 && event_edges[0] + 5 < edge_no) void'(event_edges.pop_front());
      if (event_edges.size() != 0 && event_edges[0] + 5 == edge_no) begin
        halt_events++;
        if ((vif.s_mon_halt & all) == all) halt_on_time++;
        // a free pair at the effect edge must raise trig_o
        if (!trig_q && !ack_q) begin
          trig_free_fires++;
          if (vif.s_trig) trig_on_time++;
        end
        if (model.captures != 0 && model.capture_ts == model.edge_ts(edge_no - 1)) begin
          capture_fires++;
          if (vif.s_irq && !irq_q) capture_on_time++;
        end
        void'(event_edges.pop_front());
      end else if ((vif.s_mon_halt & all) != 0) halt_unexplained++;
      if (((vif.s_mon_trig & all & ~prev_trig) != 0) || (vif.s_halt && !prev_halt))
        event_edges.push_back(edge_no);
      prev_trig = vif.s_mon_trig & all;
      prev_halt = vif.s_halt;
      trig_q = vif.s_trig;
      ack_q = vif.s_trig_ack;
      irq_q = vif.s_irq;
    end
  endtask

  virtual task body();
    case (name)
      "top_trig_random": random_triggers();
      "top_trig_all": all_at_once();
      "top_trig_storm": storm(3);
      "top_halt_pulse": halts_and_pulses();
      "top_latency": begin
        fork
          latency_monitor();
        join_none
        latency();
      end
      default: error("no such trigger test");
    endcase
  endtask
endclass
