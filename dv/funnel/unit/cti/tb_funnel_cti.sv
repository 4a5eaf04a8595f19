// Unit testbench of the cross-trigger matrix against a model of its rules.
module tb_funnel_cti #(
    parameter int unsigned Inputs = 8
);
  import gz_funnel_pkg::*;

  localparam int WatchdogCycles = 400000;
  localparam int Places = Inputs + 4;
  localparam int Latency = 4;
  localparam int NumSources = Inputs + 2;
  localparam logic [EventCountW-1:0] CountAll = '1;

  // One event of a sampling edge: its source number and the channels it raised
  typedef struct {
    int                  source;
    logic [Channels-1:0] chans;
  } ev_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cyc = 0;  // edges so far; the cycle that is running is cyc + 1
  int   errors = 0;
  int   first_cycle = 1 << 30;  // first cycle after the last reset
  int   reset_hold = 3;
  logic reset_req = 1'b0;

  always #5 clk = !clk;

  // DUT
  logic       [       Inputs-1:0] mon_trig_q;
  logic       [       Inputs-1:0] mon_trig_ack;
  logic       [       Inputs-1:0] mon_halt;
  logic                           trig;
  logic                           trig_ack_q;
  logic                           halt_q;
  cfg_t                           cfg_q;
  logic                           pulse_q;
  logic       [     Channels-1:0] pulse_chan_q;
  logic                           clear_q;
  run_state_e                     state_q;
  logic       [          TsW-1:0] now_q;
  logic                           capture;
  logic                           cap_pend;
  trig_evt_t                      cap_evt;
  logic                           cap_grant_q;
  logic                           queue_valid;
  trig_evt_t                      queue_head;
  logic                           queue_pop_q;
  logic       [     Channels-1:0] irq_chan;
  logic                           irq_lost;
  logic       [      SourceW-1:0] events_index_q;
  logic       [  EventCountW-1:0] events;
  logic       [  EventCountW-1:0] merged;
  logic       [  EventCountW-1:0] lost;

  gz_funnel_cti #(
      .Inputs(Inputs)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .mon_trig_i    (mon_trig_q),
      .mon_trig_ack_o(mon_trig_ack),
      .mon_halt_o    (mon_halt),
      .trig_o        (trig),
      .trig_ack_i    (trig_ack_q),
      .halt_i        (halt_q),
      .cfg_i         (cfg_q),
      .pulse_i       (pulse_q),
      .pulse_chan_i  (pulse_chan_q),
      .clear_i       (clear_q),
      .state_i       (state_q),
      .now_i         (now_q),
      .capture_o     (capture),
      .cap_pend_o    (cap_pend),
      .cap_evt_o     (cap_evt),
      .cap_grant_i   (cap_grant_q),
      .queue_valid_o (queue_valid),
      .queue_head_o  (queue_head),
      .queue_pop_i   (queue_pop_q),
      .irq_chan_o    (irq_chan),
      .irq_lost_o    (irq_lost),
      .events_index_i(events_index_q),
      .events_o      (events),
      .merged_o      (merged),
      .lost_o        (lost)
  );

  // NEXT VALUES
  logic       [  Inputs-1:0] mon_trig_nx;
  logic                      trig_ack_nx;
  logic                      halt_nx;
  cfg_t                      cfg_nx;
  logic                      pulse_nx;
  logic       [Channels-1:0] pulse_chan_nx;
  logic                      clear_nx;
  run_state_e                state_nx;
  logic                      cap_grant_nx;
  logic                      queue_pop_nx;
  logic       [ SourceW-1:0] events_index_nx;

  // DRIVERS
  // A planned pop is dropped when a directed case ends the capture after planning it.
  always @(posedge clk) begin
    cyc <= cyc + 1;
    mon_trig_q <= mon_trig_nx;
    trig_ack_q <= trig_ack_nx;
    halt_q <= halt_nx;
    cfg_q <= cfg_nx;
    pulse_q <= pulse_nx;
    pulse_chan_q <= pulse_chan_nx;
    clear_q <= clear_nx;
    state_q <= state_nx;
    cap_grant_q <= cap_grant_nx;
    queue_pop_q <= queue_pop_nx && (state_nx inside {StArmed, StPost});
    events_index_q <= events_index_nx;
    if (rst_n) now_q <= now_q + 1'b1;
  end

  // KNOBS
  logic auto_mon = 1'b0;
  logic auto_state = 1'b0;
  logic auto_ack = 1'b1;
  logic auto_pop = 1'b0;
  logic auto_grant = 1'b0;
  logic ack_force = 1'b0;  // acknowledge level while auto_ack is clear
  int   p_toggle = 0;  // per mille, per input and cycle
  int   p_halt = 0;
  int   p_pulse = 0;
  int   p_all = 0;  // every source rises at one edge, or every trigger falls
  int   p_arm = 0;
  int   p_stop = 0;
  int   p_cfg_arm = 1000;
  int   p_cfg_any = 0;
  int   p_pop = 0;
  int   p_grant = 0;
  int   p_clear = 0;
  int   p_spurious_ack = 0;
  int   ack_delay_max = 3;
  int   ack_wait = 0;
  int   index_hold = -1;  // EVENTS index held by a directed case, or -1 for random
  logic clear_req = 1'b0;

  // MODEL
  logic      [  Inputs-1:0] mon_hist       [int];
  logic                     halt_hist      [int];
  logic                     pulse_hist     [int];
  logic      [Channels-1:0] pulse_chan_hist[int];
  cfg_t                     cfg_hist       [int];
  logic      [     TsW-1:0] now_hist       [int];

  trig_evt_t                m_queue        [  $];
  logic                     m_cap_pend = 1'b0;
  trig_evt_t                m_cap_evt;
  logic                     m_trig = 1'b0;
  logic      [  Inputs-1:0] m_halt = '0;
  logic [EventCountW-1:0] m_events[SourcePulse+1];
  logic [EventCountW-1:0] m_merged = '0;
  logic [EventCountW-1:0] m_lost = '0;

  // traces by cycle, for the directed checks
  logic [Channels-1:0] tr_chan[int];
  logic [Inputs-1:0] tr_halt[int];
  logic tr_trig[int];
  logic tr_capture[int];
  logic tr_lost[int];
  logic [Inputs-1:0] tr_ack[int];
  logic [EventCountW-1:0] tr_events[int];

  // statistics
  int n_events = 0;
  int n_records = 0;
  int n_lost = 0;
  int n_captures = 0;
  int n_capture_choice = 0;  // captures with several sources on a capture channel
  int n_all_sources = 0;
  int n_partial = 0;  // edges that queued some records and lost others
  int n_full_pop = 0;  // records lost at an edge that popped a full queue
  int n_flush = 0;  // edges that emptied a non-empty queue
  int n_merges = 0;
  int n_clear_hit = 0;  // clears at an edge that also counted
  int n_pops = 0;
  int n_wraps = 0;  // pops of the last place

  task automatic fail(string msg);
    $error("cycle %0d: %s", cyc + 1, msg);
    errors++;
  endtask

  function automatic logic chance(int per_mille);
    return $urandom_range(999) < per_mille;
  endfunction

  function automatic logic [EventCountW-1:0] sat_add(logic [EventCountW-1:0] a, int b);
    logic [EventCountW:0] sum;
    sum = {1'b0, a} + (EventCountW + 1)'(b);
    return sum[EventCountW] ? CountAll : sum[EventCountW-1:0];
  endfunction

  // Source number of a position in source order: inputs, halt_i, PULSE
  function automatic int source_at(int k);
    if (k < Inputs) return k;
    return (k == Inputs) ? SourceHalt : SourcePulse;
  endfunction

  function automatic logic [Inputs-1:0] mon_at(int k);
    return (k < first_cycle) ? '0 : mon_hist[k];
  endfunction

  function automatic logic halt_at(int k);
    return (k < first_cycle) ? 1'b0 : halt_hist[k];
  endfunction

  // EVENTS OF A SAMPLING EDGE
  // Routed with the configuration of the cycle after the sampling edge.
  task automatic route(input int s, output ev_t evs[$], output logic [Channels-1:0] fired,
                       output logic [Inputs-1:0] halts, output logic up, output int cap_src,
                       output logic [Channels-1:0] cap_chans);
    cfg_t cfg;
    logic [Channels-1:0] up_chans;
    evs = {};
    fired = '0;
    halts = '0;
    up = 1'b0;
    cap_src = -1;
    cap_chans = '0;
    if (s < first_cycle) return;
    cfg = cfg_hist[s+1];
    for (int n = 0; n < Inputs; n++) begin
      if (mon_at(s)[n] && !mon_at(s - 1)[n]) begin
        ev_t ev;
        ev.source = n;
        for (int c = 0; c < Channels; c++) ev.chans[c] = cfg.chan_in[c][n];
        evs.push_back(ev);
      end
    end
    if (halt_at(s) && !halt_at(s - 1)) begin
      ev_t ev;
      ev.source = SourceHalt;
      for (int c = 0; c < Channels; c++) ev.chans[c] = cfg.chan_in[c][MaxInputs];
      evs.push_back(ev);
    end
    if (pulse_hist[s]) begin
      ev_t ev;
      ev.source = SourcePulse;
      ev.chans  = pulse_chan_hist[s];
      evs.push_back(ev);
    end
    up_chans = '0;
    foreach (evs[i]) begin
      fired |= evs[i].chans;
      if (evs[i].source != SourceHalt) up_chans |= evs[i].chans;
      if (cap_src < 0 && (evs[i].chans & cfg.cap_mask) != '0) begin
        cap_src   = evs[i].source;
        cap_chans = evs[i].chans;
      end
    end
    up = (up_chans & cfg.up_mask) != '0;
    for (int n = 0; n < Inputs; n++) begin
      for (int c = 0; c < Channels; c++) begin
        if (fired[c] && cfg.chan_halt[c][n]) halts[n] = 1'b1;
      end
    end
  endtask

  // PER CYCLE
  // At the falling edge of cycle c: check the outputs of cycle c, model
  // edge c, and plan the inputs of cycle c + 1.
  always @(negedge clk) begin
    if (!rst_n && reset_hold > 0) begin
      reset_hold--;
      if (reset_hold == 0) begin
        rst_n = 1'b1;
        first_cycle = cyc + 1;
      end
    end
    if (rst_n) cycle_step();
    if (rst_n && reset_req) begin
      rst_n = 1'b0;
      reset_hold = 3;
      reset_req = 1'b0;
      reset_model();
    end
  end

  task automatic reset_model();
    m_queue.delete();
    m_cap_pend = 1'b0;
    m_trig = 1'b0;
    m_halt = '0;
    foreach (m_events[i]) m_events[i] = '0;
    m_merged = '0;
    m_lost = '0;
    first_cycle = 1 << 30;
  endtask

  task automatic cycle_step();
    int                  c;
    int                  s;
    ev_t                 evs        [$];
    logic [Channels-1:0] fired;
    logic [  Inputs-1:0] halts;
    logic                up;
    int                  cap_src;
    logic [Channels-1:0] cap_chans;
    logic                capturing;
    logic                capture_m;
    logic                pair_free;
    logic                merge;
    int                  lost_edge;
    int                  room;
    int                  queued;
    int                  index;
    logic                full_before;

    c = cyc + 1;
    s = c - Latency;
    mon_hist[c] = mon_trig_q;
    halt_hist[c] = halt_q;
    pulse_hist[c] = pulse_q;
    pulse_chan_hist[c] = pulse_chan_q;
    cfg_hist[c] = cfg_q;
    now_hist[c] = now_q;
    tr_chan[c] = irq_chan;
    tr_halt[c] = mon_halt;
    tr_trig[c] = trig;
    tr_capture[c] = capture;
    tr_lost[c] = irq_lost;
    tr_ack[c] = mon_trig_ack;
    tr_events[c] = events;

    route(s, evs, fired, halts, up, cap_src, cap_chans);
    capturing = state_q inside {StArmed, StPost};
    capture_m = state_q == StArmed && cap_src >= 0;

    // outputs of this cycle
    if (mon_trig_ack !== mon_at(c - 1))
      fail($sformatf("mon_trig_ack_o %b, expected %b", mon_trig_ack, mon_at(c - 1)));
    if (mon_halt !== m_halt) fail($sformatf("mon_halt_o %b, expected %b", mon_halt, m_halt));
    if (irq_chan !== fired) fail($sformatf("irq_chan_o %b, expected %b", irq_chan, fired));
    if (capture !== capture_m) fail($sformatf("capture_o %b, expected %b", capture, capture_m));
    if (trig !== m_trig) fail($sformatf("trig_o %b, expected %b", trig, m_trig));
    if (merged !== m_merged) fail($sformatf("merged_o %0d, expected %0d", merged, m_merged));
    if (lost !== m_lost) fail($sformatf("lost_o %0d, expected %0d", lost, m_lost));
    index = int'(events_index_q);
    if (index < Inputs || index == SourceHalt || index == SourcePulse) begin
      if (events !== m_events[index])
        fail($sformatf("events_o[%0d] %0d, expected %0d", index, events, m_events[index]));
    end
    if (queue_valid !== (m_queue.size() != 0))
      fail($sformatf("queue_valid_o %b with %0d records", queue_valid, m_queue.size()));
    if (m_queue.size() != 0 && queue_head !== m_queue[0])
      fail($sformatf("queue_head_o %p, expected %p", queue_head, m_queue[0]));
    if (cap_pend !== m_cap_pend) fail($sformatf("cap_pend_o %b, expected %b", cap_pend, m_cap_pend));
    if (m_cap_pend && cap_evt !== m_cap_evt)
      fail($sformatf("cap_evt_o %p, expected %p", cap_evt, m_cap_evt));

    // upward pair
    pair_free = !m_trig && !trig_ack_q;
    merge = up && !pair_free;
    if (m_trig) m_trig = !trig_ack_q;
    else m_trig = up && pair_free;

    // queue: room is counted before this edge's pop
    lost_edge = 0;
    queued = 0;
    if (!capturing) begin
      lost_edge = m_queue.size();
      if (m_queue.size() != 0) n_flush++;
      m_queue.delete();
    end else begin
      room = Places - m_queue.size();
      full_before = m_queue.size() == Places;
      if (queue_pop_q) begin
        if (m_queue.size() == 0) fail("testbench popped an empty queue");
        else void'(m_queue.pop_front());
        n_pops++;
        if (int'(u_dut.u_trq.rptr_q) == Places - 1) n_wraps++;
      end
      foreach (evs[i]) begin
        if (capture_m && evs[i].source == cap_src) continue;
        if (room > 0) begin
          m_queue.push_back('{
              source: SourceW'(evs[i].source),
              channels: evs[i].chans,
              time_stamp: now_hist[s]
          });
          room--;
          queued++;
        end else begin
          lost_edge++;
        end
      end
      if (queued > 0 && lost_edge > 0) n_partial++;
      if (lost_edge > 0 && queue_pop_q && full_before) n_full_pop++;
    end
    if (irq_lost !== (lost_edge != 0))
      fail($sformatf("irq_lost_o %b with %0d records lost", irq_lost, lost_edge));
    n_records += queued;
    n_lost += lost_edge;

    // capture record
    if (capture_m) begin
      if (m_cap_pend) fail("capture with the capture record still pending");
      m_cap_pend = 1'b1;
      m_cap_evt  = '{source: SourceW'(cap_src), channels: cap_chans, time_stamp: now_hist[s]};
      n_captures++;
      if (cap_choice(evs, s)) n_capture_choice++;
    end else if (cap_grant_q) begin
      if (!m_cap_pend) fail("testbench granted a capture record that is not pending");
      m_cap_pend = 1'b0;
    end

    // counters: CLEAR wins over every count of its edge
    if (clear_q) begin
      if (evs.size() != 0 || merge || lost_edge != 0) n_clear_hit++;
      foreach (m_events[i]) m_events[i] = '0;
      m_merged = '0;
      m_lost   = '0;
    end else begin
      foreach (evs[i]) m_events[evs[i].source] = sat_add(m_events[evs[i].source], 1);
      if (merge) m_merged = sat_add(m_merged, 1);
      m_lost = sat_add(m_lost, lost_edge);
    end
    m_halt = halts;

    n_events += evs.size();
    if (evs.size() == NumSources) n_all_sources++;
    if (merge) n_merges++;

    plan_next(capture_m);
  endtask

  // Several sources of the edge on a capture channel
  function automatic logic cap_choice(ev_t evs[$], int s);
    int hits;
    hits = 0;
    foreach (evs[i]) if ((evs[i].chans & cfg_hist[s+1].cap_mask) != '0) hits++;
    return hits > 1;
  endfunction

  function automatic cfg_t random_cfg();
    cfg_t cfg;
    cfg = '0;
    cfg.fifo = 1'($urandom());
    cfg.stop_full = 1'($urandom());
    cfg.post_count = PtrW'($urandom());
    for (int c = 0; c < Channels; c++) begin
      cfg.chan_in[c] = (MaxInputs + 1)'($urandom());
      cfg.chan_halt[c] = MaxInputs'($urandom());
      // sparse routing now and then, so that captures do not come at once
      if ($urandom_range(2) == 0) cfg.chan_in[c] &= (MaxInputs + 1)'($urandom());
    end
    cfg.cap_mask = Channels'($urandom());
    cfg.up_mask = Channels'($urandom());
    return cfg;
  endfunction

  task automatic plan_next(logic capture_m);
    // run state: ARMED goes to POST at the capture edge
    state_nx = state_q;
    if (state_q == StArmed && capture_m) state_nx = StPost;
    if (auto_state) begin
      if (state_q inside {StDisarmed, StStopped}) begin
        if (!m_cap_pend && chance(p_arm)) begin
          state_nx = StArmed;
          if (chance(p_cfg_arm)) cfg_nx = random_cfg();
        end
      end else if (chance(p_stop)) begin
        state_nx = StStopped;
      end
    end
    if (chance(p_cfg_any)) cfg_nx = random_cfg();

    // triggers
    if (auto_mon) begin
      for (int n = 0; n < Inputs; n++) if (chance(p_toggle)) mon_trig_nx[n] = !mon_trig_q[n];
      if (chance(p_halt)) halt_nx = !halt_q;
    end
    pulse_nx = auto_mon && chance(p_pulse);
    if (auto_mon && chance(p_all)) begin
      if (mon_trig_q == '0 && !halt_q) begin
        mon_trig_nx = '1;
        halt_nx = 1'b1;
        pulse_nx = 1'b1;
      end else begin
        mon_trig_nx = '0;
        halt_nx = 1'b0;
      end
    end
    pulse_chan_nx = Channels'($urandom());

    // upward acknowledge: follows trig_o a few cycles late
    trig_ack_nx = ack_force;
    if (auto_ack) begin
      trig_ack_nx = trig_ack_q;
      if (m_trig != trig_ack_q) begin
        if (ack_wait == 0) begin
          trig_ack_nx = m_trig;
          ack_wait = $urandom_range(ack_delay_max);
        end else begin
          ack_wait--;
        end
      end else if (!m_trig && chance(p_spurious_ack)) begin
        trig_ack_nx = 1'b1;
      end
    end

    // grants as the merge makes them: the capture record before the queue
    cap_grant_nx = auto_grant && m_cap_pend && chance(p_grant);
    queue_pop_nx = auto_pop && !m_cap_pend && m_queue.size() != 0 && chance(p_pop);

    clear_nx = clear_req || chance(p_clear);
    clear_req = 1'b0;
    if (index_hold >= 0) events_index_nx = SourceW'(index_hold);
    else events_index_nx = SourceW'(source_at($urandom_range(NumSources - 1)));
  endtask

  // Inputs written here, after the cycle's step, are those of the next cycle
  task automatic tick(int n = 1);
    repeat (n) @(negedge clk);
    #1;
  endtask

  task automatic quiet();
    auto_mon = 1'b0;
    auto_state = 1'b0;
    auto_pop = 1'b0;
    auto_grant = 1'b0;
    p_cfg_any = 0;
    p_clear = 0;
    p_spurious_ack = 0;
    p_all = 0;
    index_hold = -1;
    mon_trig_nx = '0;
    halt_nx = 1'b0;
  endtask

  // Let the pipeline run dry, grant the capture record and pop the queue
  task automatic drain();
    int guard;
    quiet();
    tick(Latency + 2);
    auto_pop = 1'b1;
    auto_grant = 1'b1;
    p_pop = 1000;
    p_grant = 1000;
    guard = 0;
    while ((m_queue.size() != 0 || m_cap_pend || m_trig || trig_ack_q) && guard < 200) begin
      tick(1);
      guard++;
    end
    if (guard == 200) fail("drain: queue, capture record or upward pair still busy");
    auto_pop   = 1'b0;
    auto_grant = 1'b0;
    tick(2);
  endtask

  // ARM with a configuration, from any state and with nothing pending
  task automatic arm(cfg_t cfg);
    if (state_q inside {StArmed, StPost}) begin
      state_nx = StStopped;
      tick(1);
    end
    state_nx = StArmed;
    cfg_nx = cfg;
    tick(1);
  endtask

  task automatic stop();
    state_nx = StStopped;
    tick(1);
  endtask

  // Sampling edge of a trigger change written now: the edge that ends the next cycle
  function automatic int next_edge();
    return cyc + 2;
  endfunction

  function automatic cfg_t one_channel(int source, int channel);
    cfg_t cfg;
    cfg = '0;
    if (source == SourcePulse) return cfg;
    cfg.chan_in[channel][(source == SourceHalt) ? MaxInputs : source] = 1'b1;
    return cfg;
  endfunction

  // Raise the trigger of one source for its sampling edge; returns that edge
  task automatic fire(int source, logic [Channels-1:0] chans, output int s);
    s = next_edge();
    if (source == SourcePulse) begin
      pulse_nx = 1'b1;
      pulse_chan_nx = chans;
    end else if (source == SourceHalt) begin
      halt_nx = 1'b1;
    end else begin
      mon_trig_nx[source] = 1'b1;
    end
  endtask

  task automatic set_ack(logic level);
    ack_force = level;
    trig_ack_nx = level;
  endtask

  task automatic hold_index(int source);
    index_hold = source;
    events_index_nx = SourceW'(source);
  endtask

  task automatic expect_eq(string what, logic [63:0] seen, logic [63:0] want);
    if (seen !== want) fail($sformatf("%s: %0h, expected %0h", what, seen, want));
  endtask

  // DIRECTED: ACKNOWLEDGE AND EVENT DETECTION
  task automatic case_ack();
    int s;
    logic [EventCountW-1:0] base;
    quiet();
    hold_index(0);
    tick(2);
    base = events;
    fire(0, '0, s);
    tick(12);
    if (tr_ack[s][0] !== 1'b0 || tr_ack[s+1][0] !== 1'b1)
      fail("mon_trig_ack_o does not rise in the cycle after the sampling edge");
    expect_eq("EVENTS[0] after one rise held high", 64'(events), 64'(base) + 1);
    mon_trig_nx[0] = 1'b0;
    tick(3);
    if (mon_trig_ack[0] !== 1'b0) fail("mon_trig_ack_o still high after the trigger fell");
    // a trigger toggling every cycle rises every second edge
    if (Inputs > 1) begin
      hold_index(1);
      tick(2);
      base = events;
      for (int i = 0; i < 20; i++) begin
        mon_trig_nx[1] = !mon_trig_nx[1];
        tick(1);
      end
      mon_trig_nx[1] = 1'b0;
      tick(8);
      expect_eq("EVENTS[1] after ten rises", 64'(events), 64'(base) + 10);
    end
    drain();
  endtask

  // DIRECTED: EFFECT EDGE OF EVERY SOURCE
  task automatic case_latency();
    for (int k = 0; k < NumSources; k++) begin
      for (int pass = 0; pass < 2; pass++) begin
        int source;
        int channel;
        int s;
        cfg_t cfg;
        logic [EventCountW-1:0] base;
        source = source_at(k);
        channel = k % Channels;
        drain();
        cfg = one_channel(source, channel);
        for (int n = 0; n < Inputs; n++) cfg.chan_halt[channel][n] = 1'b1;
        if (pass == 0) cfg.up_mask[channel] = 1'b1;
        else cfg.cap_mask[channel] = 1'b1;
        arm(cfg);
        hold_index(source);
        tick(2);
        base = events;
        fire(source, Channels'(1 << channel), s);
        tick(1);
        halt_nx = 1'b0;
        tick(Latency + 3);
        if (tr_chan[s+Latency-1] !== '0 || tr_chan[s+Latency] !== Channels'(1 << channel))
          fail($sformatf("source %0d: irq_chan_o not exactly in the cycle ending with s+4", source));
        if (tr_halt[s+Latency] !== '0 || tr_halt[s+Latency+1] !== '1 || tr_halt[s+Latency+2] !== '0)
          fail($sformatf("source %0d: mon_halt_o not one cycle after s+4", source));
        if (tr_events[s+Latency] !== base || tr_events[s+Latency+1] !== base + 1'b1)
          fail($sformatf("source %0d: EVENTS not counted at s+4", source));
        if (pass == 0) begin
          logic rises;
          rises = source != SourceHalt;
          if (tr_trig[s+Latency] !== 1'b0 || tr_trig[s+Latency+1] !== rises)
            fail($sformatf("source %0d: trig_o %b after s+4, expected %b", source,
                           tr_trig[s+Latency+1], rises));
        end else begin
          if (tr_capture[s+Latency-1] !== 1'b0 || tr_capture[s+Latency] !== 1'b1)
            fail($sformatf("source %0d: capture_o not in the cycle ending with s+4", source));
          if (cap_evt.source !== SourceW'(source) || cap_evt.time_stamp !== now_hist[s])
            fail($sformatf("source %0d: capture record %p", source, cap_evt));
        end
        mon_trig_nx = '0;
        stop();
      end
    end
    drain();
  endtask

  // DIRECTED: MASKS OF THE CYCLE AFTER THE SAMPLING EDGE
  // A change written at the sampling edge routes the event; one edge later it does not.
  task automatic case_masks();
    cfg_t old_cfg;
    cfg_t new_cfg;
    drain();
    old_cfg = one_channel(0, 0);
    old_cfg.cap_mask = 4'b0001;
    old_cfg.chan_halt[0][0] = 1'b1;
    new_cfg = one_channel(0, 1);
    new_cfg.up_mask = 4'b0010;
    new_cfg.chan_halt[1] = '1;
    for (int late = 0; late < 2; late++) begin
      int s;
      arm(old_cfg);
      tick(2);
      fire(0, '0, s);
      tick(1 + late);
      cfg_nx = new_cfg;
      tick(Latency + 2);
      if (late == 0) begin
        if (tr_chan[s+Latency] !== 4'b0010 || tr_capture[s+Latency] !== 1'b0
            || tr_trig[s+Latency+1] !== 1'b1 || tr_halt[s+Latency+1] !== '1)
          fail("masks written at the sampling edge not used");
      end else begin
        if (tr_chan[s+Latency] !== 4'b0001 || tr_capture[s+Latency] !== 1'b1
            || tr_trig[s+Latency+1] !== 1'b0 || tr_halt[s+Latency+1] !== Inputs'(1))
          fail("masks written one edge after the sampling edge used");
      end
      mon_trig_nx = '0;
      stop();
      drain();
    end
  endtask

  // DIRECTED: UPWARD PAIR AND MERGES
  task automatic case_upward();
    cfg_t cfg;
    int   s;
    logic [EventCountW-1:0] base;
    drain();
    cfg = '0;
    for (int n = 0; n < Inputs; n++) cfg.chan_in[0][n] = 1'b1;
    cfg.chan_in[0][MaxInputs] = 1'b1;
    cfg.up_mask = 4'b0001;
    arm(cfg);
    auto_ack = 1'b0;
    set_ack(1'b0);
    base = merged;
    // free pair: rises at the effect edge
    fire(0, '0, s);
    tick(Latency + 2);
    if (tr_trig[s+Latency+1] !== 1'b1) fail("trig_o did not rise on a free pair");
    // trig_o high: merged
    mon_trig_nx[0] = 1'b0;
    tick(2);
    fire(0, '0, s);
    tick(Latency + 2);
    expect_eq("TRIG_MERGED with trig_o high", 64'(merged), 64'(base) + 1);
    mon_trig_nx[0] = 1'b0;
    tick(2);
    // a fire at the edge at which trig_o falls is merged
    fire(0, '0, s);
    tick(Latency);
    set_ack(1'b1);
    tick(2);
    if (tr_trig[s+Latency+1] !== 1'b0) fail("trig_o did not fall at the acknowledge");
    expect_eq("TRIG_MERGED for a fire at the falling edge", 64'(merged), 64'(base) + 2);
    // trig_o low with the acknowledge still high: merged
    mon_trig_nx[0] = 1'b0;
    tick(2);
    fire(0, '0, s);
    tick(Latency + 2);
    if (trig !== 1'b0) fail("trig_o rose while trig_ack_i was high");
    expect_eq("TRIG_MERGED with trig_ack_i high", 64'(merged), 64'(base) + 3);
    // a halt_i event on an upward channel neither raises trig_o nor merges
    set_ack(1'b0);
    mon_trig_nx[0] = 1'b0;
    tick(2);
    fire(SourceHalt, '0, s);
    tick(Latency + 3);
    if (tr_trig[s+Latency+1] !== 1'b0) fail("halt_i raised trig_o");
    expect_eq("TRIG_MERGED after a halt_i event", 64'(merged), 64'(base) + 3);
    halt_nx = 1'b0;
    // a pulse on an upward channel raises it
    fire(SourcePulse, 4'b0001, s);
    tick(Latency + 2);
    if (tr_trig[s+Latency+1] !== 1'b1) fail("PULSE did not raise trig_o");
    auto_ack = 1'b1;
    stop();
    drain();
  endtask

  // DIRECTED: CAPTURE EVENT AND RECORD ORDER
  task automatic case_capture();
    cfg_t cfg;
    int s;
    int want[$];
    drain();
    cfg = '0;
    // channel 0 captures; inputs 1 and the last, and halt_i, raise it
    cfg.chan_in[0][1 % Inputs] = 1'b1;
    cfg.chan_in[0][Inputs-1] = 1'b1;
    cfg.chan_in[0][MaxInputs] = 1'b1;
    for (int n = 0; n < Inputs; n++) cfg.chan_in[1][n] = 1'b1;
    cfg.cap_mask = 4'b0001;
    arm(cfg);
    tick(2);
    // every source at one edge: input 1 is the capture event, the rest queue in order
    for (int n = 0; n < Inputs; n++) mon_trig_nx[n] = 1'b1;
    fire(SourceHalt, '0, s);
    fire(SourcePulse, 4'b0100, s);
    tick(Latency + 2);
    if (!cap_pend || cap_evt.source !== 5'd1 || cap_evt.channels !== 4'b0011)
      fail($sformatf("capture record %p, expected input 1 on channels 0 and 1", cap_evt));
    want = {};
    for (int k = 0; k < NumSources; k++) if (source_at(k) != 1) want.push_back(source_at(k));
    if (m_queue.size() != want.size()) fail("records of the capture edge not all queued");
    foreach (want[i]) begin
      if (i < m_queue.size() && int'(m_queue[i].source) != want[i])
        fail($sformatf("record %0d from source %0d, expected %0d", i, m_queue[i].source, want[i]));
    end
    // read the queue out through the unit
    foreach (want[i]) begin
      if (!queue_valid || int'(queue_head.source) != want[i]) begin
        fail($sformatf("queue head %0d, expected %0d", queue_head.source, want[i]));
      end
      queue_pop_nx = 1'b1;
      tick(2);
    end
    if (state_q != StPost) fail("testbench state not POST after the capture");
    // a capture channel in POST makes no capture record, so every record queues
    mon_trig_nx = '0;
    halt_nx = 1'b0;
    tick(2);
    fire(1 % Inputs, '0, s);
    tick(Latency + 2);
    if (tr_capture[s+Latency] !== 1'b0) fail("capture_o in POST");
    if (m_queue.size() != 1) fail("event in POST not queued");
    cap_grant_nx = 1'b1;
    tick(1);
    stop();
    drain();
    // capture at the DISARM edge: the record stays, the queued ones are lost next edge
    arm(cfg);
    tick(2);
    for (int n = 0; n < Inputs; n++) mon_trig_nx[n] = 1'b1;
    fire(SourceHalt, '0, s);
    tick(Latency + 1);
    state_nx = StStopped;
    tick(1);
    if (tr_capture[s+Latency] !== 1'b1) fail("no capture at the DISARM edge");
    if (tr_lost[s+Latency+1] !== 1'b1) fail("records of the DISARM edge not lost at the next edge");
    if (!cap_pend) fail("capture record lost at DISARM");
    mon_trig_nx = '0;
    halt_nx = 1'b0;
    tick(4);
    cap_grant_nx = 1'b1;
    tick(1);
    // STOPPED and DISARMED: events count, but no capture and no record
    for (int st = 0; st < 2; st++) begin
      state_nx = st == 0 ? StStopped : StDisarmed;
      tick(2);
      for (int n = 0; n < Inputs; n++) mon_trig_nx[n] = 1'b1;
      fire(SourcePulse, 4'b0001, s);
      tick(Latency + 2);
      if (tr_capture[s+Latency] !== 1'b0 || cap_pend) fail("capture outside ARMED");
      if (tr_lost[s+Latency] !== 1'b0 || lost !== m_lost) fail("records made outside ARMED and POST");
      mon_trig_nx = '0;
      tick(2);
    end
    state_nx = StStopped;
    drain();
  endtask

  // DIRECTED: FULL QUEUE, LOSSES AND FLUSH
  task automatic case_queue();
    cfg_t cfg;
    logic [EventCountW-1:0] base;
    int expected;
    int s;
    drain();
    cfg = random_cfg();
    cfg.cap_mask = '0;
    arm(cfg);
    base = lost;
    // a storm of every source every second edge, nothing popped
    for (int i = 0; i < 8; i++) begin
      for (int n = 0; n < Inputs; n++) mon_trig_nx[n] = !mon_trig_nx[n];
      halt_nx  = !halt_nx;
      pulse_nx = !halt_nx;
      tick(1);
    end
    mon_trig_nx = '0;
    halt_nx = 1'b0;
    tick(Latency + 2);
    expected = 4 * NumSources - Places;
    expect_eq("TRIG_REC_LOST after the storm", 64'(lost), 64'(base) + 64'(expected));
    if (m_queue.size() != Places || !queue_valid) fail("queue not full after the storm");
    // a pop at the edge of new records does not make room for them
    base = lost;
    fire(SourcePulse, 4'b0001, s);
    tick(Latency);
    queue_pop_nx = 1'b1;
    tick(3);
    expect_eq("TRIG_REC_LOST with a pop at a full edge", 64'(lost), 64'(base) + 1);
    if (tr_lost[s+Latency] !== 1'b1) fail("irq_lost_o not high at the full edge");
    // the freed place takes a later record; partial takes of one edge
    for (int round = 0; round < 3; round++) begin
      for (int k = 0; k < 3; k++) begin
        queue_pop_nx = 1'b1;
        tick(1);
      end
      for (int n = 0; n < Inputs; n++) mon_trig_nx[n] = 1'b1;
      tick(1);
      mon_trig_nx = '0;
      tick(Latency + 1);
    end
    // the queue empties at the first edge outside ARMED and POST
    base = lost;
    expected = m_queue.size();
    state_nx = StStopped;
    tick(1);
    tick(1);
    if (tr_lost[cyc] !== 1'b1) fail("irq_lost_o not high at the flush edge");
    expect_eq("TRIG_REC_LOST after the flush", 64'(lost), 64'(base) + 64'(expected));
    if (queue_valid) fail("queue not empty after the flush");
    // pointers through every place: records through many pop and push rounds
    arm(cfg);
    auto_mon = 1'b1;
    p_toggle = 300;
    p_halt = 300;
    p_pulse = 200;
    auto_pop = 1'b1;
    p_pop = 700;
    tick(400);
    drain();
  endtask

  // DIRECTED: SATURATION AND CLEAR
  // The counters are preset three below their tops in the unit and the model
  // while the unit is idle; a storm then takes every one of them to the top.
  task automatic case_counters();
    cfg_t cfg;
    int s;
    drain();
    // A force and its release between two edges leave the value in the register
    force u_dut.events_q = {NumSources{CountAll - 32'd3}};
    force u_dut.merged_q = CountAll - 32'd3;
    force u_dut.u_trq.lost_q = CountAll - 32'd3;
    #1;
    release u_dut.events_q;
    release u_dut.merged_q;
    release u_dut.u_trq.lost_q;
    for (int k = 0; k < NumSources; k++) m_events[source_at(k)] = CountAll - 32'd3;
    m_merged = CountAll - 32'd3;
    m_lost = CountAll - 32'd3;
    cfg = '0;
    for (int n = 0; n < Inputs; n++) cfg.chan_in[0][n] = 1'b1;
    cfg.up_mask = 4'b0001;
    arm(cfg);
    auto_ack = 1'b0;
    set_ack(1'b0);
    for (int i = 0; i < 16; i++) begin
      for (int n = 0; n < Inputs; n++) mon_trig_nx[n] = !mon_trig_nx[n];
      halt_nx  = !halt_nx;
      pulse_nx = 1'b1;
      tick(1);
    end
    mon_trig_nx = '0;
    halt_nx = 1'b0;
    tick(Latency + 2);
    if (merged !== CountAll || lost !== CountAll) fail("TRIG_MERGED or TRIG_REC_LOST not saturated");
    for (int k = 0; k < NumSources; k++) begin
      hold_index(source_at(k));
      tick(1);
      if (events !== CountAll) fail($sformatf("EVENTS of source %0d not saturated", source_at(k)));
    end
    // CLEAR at the effect edge of an event: the count is lost
    set_ack(1'b1);
    tick(2);
    set_ack(1'b0);
    hold_index(0);
    fire(0, '0, s);
    tick(Latency);
    clear_nx = 1'b1;
    tick(3);
    if (events !== '0 || merged !== '0) fail("a count at the CLEAR edge survived it");
    if (tr_events[s+Latency] !== CountAll) fail("EVENTS[0] not saturated before the CLEAR edge");
    mon_trig_nx = '0;
    auto_ack = 1'b1;
    stop();
    drain();
  endtask

  // DIRECTED: RESET WITH TRIGGERS HIGH
  task automatic case_reset();
    int base;
    drain();
    base = cyc;
    mon_trig_nx = '1;
    halt_nx = 1'b1;
    tick(2);
    reset_req = 1'b1;
    tick(8);
    if (first_cycle <= base || first_cycle > cyc) fail("unit not out of reset");
    if (tr_ack[first_cycle] !== '0 || tr_ack[first_cycle+1] !== '1)
      fail("mon_trig_ack_o not low in the first cycle after reset and high after");
    hold_index(0);
    tick(2);
    if (events !== 32'd1) fail($sformatf("EVENTS[0] %0d after reset with the trigger high", events));
    drain();
  endtask

  // RANDOM
  task automatic case_random(int cycles);
    auto_mon = 1'b1;
    auto_state = 1'b1;
    auto_pop = 1'b1;
    auto_grant = 1'b1;
    p_arm = 50;
    p_stop = 4;
    p_cfg_arm = 800;
    p_cfg_any = 2;
    p_grant = 300;
    p_clear = 3;
    p_spurious_ack = 20;
    ack_delay_max = 6;
    for (int i = 0; i < cycles; i += 500) begin
      case ((i / 500) % 6)
        1: begin  // storm
          p_toggle = 600;
          p_halt = 500;
          p_pulse = 500;
          p_all = 0;
          p_pop = 300;
        end
        4: begin  // every source together
          p_toggle = 0;
          p_halt = 0;
          p_pulse = 0;
          p_all = 300;
          p_pop = 600;
        end
        3: begin  // queue drains
          p_toggle = 20;
          p_halt = 20;
          p_pulse = 20;
          p_all = 0;
          p_pop = 900;
        end
        default: begin
          p_toggle = 100;
          p_halt = 60;
          p_pulse = 60;
          p_all = 0;
          p_pop = 500;
        end
      endcase
      tick(500);
    end
    drain();
  endtask

  // SEQUENCE
  initial begin
    string test;
    int seed;
    int cycles;
    logic [TsW-1:0] now_start;
    if (!$value$plusargs("test=%s", test)) test = "all";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 30000;
    void'($urandom(seed));

    foreach (m_events[i]) m_events[i] = '0;
    mon_trig_q = '0;
    mon_trig_nx = '0;
    trig_ack_q = 1'b0;
    trig_ack_nx = 1'b0;
    halt_q = 1'b0;
    halt_nx = 1'b0;
    cfg_q = '0;
    cfg_nx = '0;
    pulse_q = 1'b0;
    pulse_nx = 1'b0;
    pulse_chan_q = '0;
    pulse_chan_nx = '0;
    clear_q = 1'b0;
    clear_nx = 1'b0;
    state_q = StDisarmed;
    state_nx = StDisarmed;
    now_q = {$urandom(), $urandom()};
    if ($value$plusargs("now_start=%h", now_start)) now_q = now_start;
    cap_grant_q = 1'b0;
    cap_grant_nx = 1'b0;
    queue_pop_q = 1'b0;
    queue_pop_nx = 1'b0;
    events_index_q = '0;
    events_index_nx = '0;

    wait (rst_n);
    tick(4);

    if (test == "all" || test == "ack") case_ack();
    if (test == "all" || test == "latency") case_latency();
    if (test == "all" || test == "masks") case_masks();
    if (test == "all" || test == "upward") case_upward();
    if (test == "all" || test == "capture") case_capture();
    if (test == "all" || test == "queue") case_queue();
    if (test == "all" || test == "random") case_random(cycles);
    if (test == "all" || test == "counters") case_counters();
    if (test == "all" || test == "reset") case_reset();

    drain();
    $display("Inputs %0d: %0d cycles, %0d events, %0d records, %0d lost, %0d pops, %0d pointer wraps",
             Inputs, cyc, n_events, n_records, n_lost, n_pops, n_wraps);
    $display("%0d captures (%0d with a choice), %0d merges, %0d edges with every source",
             n_captures, n_capture_choice, n_merges, n_all_sources);
    $display("%0d partial takes, %0d losses at a popped full queue, %0d flushes, %0d clears that met a count",
             n_partial, n_full_pop, n_flush, n_clear_hit);
    if ((test == "all" || test == "queue")
        && (n_partial == 0 || n_full_pop == 0 || n_flush == 0 || n_wraps == 0))
      fail("queue cases not reached");
    if ((test == "all" || test == "random")
        && (n_captures == 0 || n_capture_choice == 0 || n_merges == 0 || n_clear_hit == 0
            || n_all_sources == 0 || n_flush == 0))
      fail("random run did not reach every case");
    tb_funnel_unit_pkg::finish_test(errors);
  end

  tb_funnel_watchdog #(
      .Cycles(WatchdogCycles)
  ) u_watchdog (
      .clk_i(clk)
  );

endmodule
