// Directed unit testbench for the trigger and event unit and the run control.
module tb_trig;
  import gz_pkg::*;

  localparam int unsigned WatchdogCycles = 20000;

  typedef struct {
    logic [NumSrc-1:0]  src;
    logic [IdW-1:0]     from_id;
    logic [IdW-1:0]     to_id;
    logic               first;
    logic [DirIdxW-1:0] dir_index;
    logic               runaway;
  } sample_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cyc = 0;  // edges since the end of reset
  int   errors = 0;

  always #5 clk = !clk;

  // TRIG DUT
  cfg_t       cfg;
  logic       arm;
  logic       clear;
  dict_src_t  dict_src;
  trans_src_t trans_src;
  txn_src_t   txn_src;
  txn_evt_t   txn_evt;
  logic       txn_evt_ready;
  logic       trig;
  logic       trig_ack;
  logic       evt_pop;
  logic       evt_empty;
  logic       evt_data_valid;
  evt_rec_t   evt_data;
  logic       trig_idle;
  trig_stat_t stat;

  gz_trig u_trig (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .cfg_i           (cfg),
      .arm_i           (arm),
      .clear_i         (clear),
      .timestamp_i     (64'(cyc)),
      .dict_src_i      (dict_src),
      .trans_src_i     (trans_src),
      .txn_src_i       (txn_src),
      .txn_evt_i       (txn_evt),
      .txn_evt_ready_o (txn_evt_ready),
      .trig_o          (trig),
      .trig_ack_i      (trig_ack),
      .evt_pop_i       (evt_pop),
      .evt_empty_o     (evt_empty),
      .evt_data_valid_o(evt_data_valid),
      .evt_data_o      (evt_data),
      .idle_o          (trig_idle),
      .stat_o          (stat)
  );

  // CTRL DUT
  logic                   cmd_arm;
  logic                   cmd_disarm;
  logic                   cmd_clear;
  logic                   cmd_preload;
  logic                   halt;
  logic                   units_idle;
  logic                   tbl_busy;
  logic                   sweep_busy;
  logic                   pre_done_in;
  pre_status_e            pre_status_in;
  run_state_e             state;
  logic                   ctrl_arm;
  logic                   armed;
  logic                   ctrl_clear;
  logic                   cmd_err;
  logic                   inject_valid;
  slot_kind_e             inject_kind;
  logic        [VecW-1:0] inject_vec;
  logic                   pre_busy;
  logic                   pre_done_out;
  pre_status_e            pre_status_out;
  logic                   halted_pulse;
  logic                   disarmed_pulse;

  localparam logic [VecW-1:0] PreFrom = 64'h0123_4567_89ab_cdef;
  localparam logic [VecW-1:0] PreTo = 64'hfedc_ba98_7654_3210;

  gz_ctrl u_ctrl (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .cmd_arm_i       (cmd_arm),
      .cmd_disarm_i    (cmd_disarm),
      .cmd_clear_i     (cmd_clear),
      .cmd_preload_i   (cmd_preload),
      .halt_i          (halt),
      .pre_from_vec_i  (PreFrom),
      .pre_to_vec_i    (PreTo),
      .units_idle_i    (units_idle),
      .tbl_busy_i      (tbl_busy),
      .sweep_busy_i    (sweep_busy),
      .pre_done_i      (pre_done_in),
      .pre_status_i    (pre_status_in),
      .state_o         (state),
      .arm_o           (ctrl_arm),
      .armed_o         (armed),
      .clear_o         (ctrl_clear),
      .cmd_err_o       (cmd_err),
      .inject_valid_o  (inject_valid),
      .inject_kind_o   (inject_kind),
      .inject_vec_o    (inject_vec),
      .pre_busy_o      (pre_busy),
      .pre_done_o      (pre_done_out),
      .pre_status_o    (pre_status_out),
      .halted_pulse_o  (halted_pulse),
      .disarmed_pulse_o(disarmed_pulse)
  );

  // REFERENCE MODEL OF THE TRIGGER UNIT
  // Samples are keyed by their sampling edge. The model reads only what the
  // testbench drives and follows the Trigger and Event records rules.
  sample_t                   samples      [int];
  logic     [NumTrigSrc-1:0] m_trig_en;
  logic     [    NumSrc-1:0] m_evt_en;
  logic                      m_trig;
  int                        m_merged;
  int                        m_drops;
  evt_rec_t                  m_fifo       [     $];
  evt_rec_t                  m_popped     [     $];
  int                        m_pop_edges  [     $];
  logic                      m_hold_valid;
  evt_rec_t                  m_hold;
  int                        m_src_count  [NumSrc];
  int                        src_seen     [NumSrc];
  int                        trig_rises;
  int                        m_trig_rises;

  function automatic evt_rec_t sample_record(int edge_num, sample_t s, logic [NumSrc-1:0] en);
    evt_rec_t r;
    r = '0;
    r.rtype = REC_EVENT;
    r.sources = s.src & en;
    r.sources[SRC_LATE_TXN] = 1'b0;
    r.sources[SRC_TXN_SAT] = 1'b0;
    r.from_id = s.first ? s.to_id : s.from_id;
    r.to_id = s.to_id;
    r.first = s.first;
    if (r.sources[SRC_NEW_TXN]) begin
      r.dir_index = s.dir_index;
      r.runaway   = s.runaway;
    end
    r.timestamp = 64'(edge_num - 1);
    return r;
  endfunction

  function automatic void model_push(evt_rec_t r, int fill);
    if (fill >= EvtDepth) begin
      m_drops++;
    end else begin
      m_fifo.push_back(r);
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin : model_edge
      int edge_num;
      int fill;
      logic hold_before;
      logic fire;
      logic sample_rec;
      sample_t s;
      edge_num = cyc + 1;
      fire = 1'b0;
      sample_rec = 1'b0;
      fill = m_fifo.size();
      hold_before = m_hold_valid;

      if (samples.exists(edge_num - StgTrig)) begin
        s = samples[edge_num-StgTrig];
        fire = |(s.src[NumTrigSrc-1:0] & m_trig_en);
        sample_rec = |(s.src[NumTrigSrc-1:0] & m_evt_en[NumTrigSrc-1:0]);
        for (int i = 0; i < NumTrigSrc; i++) begin
          if (s.src[i]) m_src_count[i]++;
        end
      end

      // trigger channel
      if (fire && !m_trig && !trig_ack) begin
        m_trig = 1'b1;
        m_trig_rises++;
      end else begin
        if (fire) m_merged++;
        if (m_trig && trig_ack) m_trig = 1'b0;
      end
      // pops see the FIFO before this edge
      if (evt_pop) begin
        if (fill == 0) begin
          $error("testbench popped an empty FIFO at edge %0d", edge_num);
          errors++;
        end else begin
          m_popped.push_back(m_fifo.pop_front());
          m_pop_edges.push_back(edge_num);
        end
      end

      // records
      if (sample_rec) begin
        model_push(sample_record(edge_num - StgTrig, s, m_evt_en), fill);
      end else if (m_hold_valid) begin
        model_push(m_hold, fill);
        m_hold_valid = 1'b0;
      end

      // matcher record taken into the holding register
      if (txn_evt.valid && !hold_before) begin
        logic [NumSrc-1:0] evt_src;
        evt_src = '0;
        evt_src[SRC_LATE_TXN] = txn_evt.late;
        evt_src[SRC_TXN_SAT] = txn_evt.txn_sat;
        if (txn_evt.late) m_src_count[SRC_LATE_TXN]++;
        if (txn_evt.txn_sat) m_src_count[SRC_TXN_SAT]++;
        if (|(evt_src & m_evt_en)) begin
          m_hold = '0;
          m_hold.rtype = REC_EVENT;
          m_hold.sources = evt_src & m_evt_en;
          m_hold.dir_index = txn_evt.dir_index;
          m_hold.runaway = txn_evt.runaway;
          m_hold.timestamp = 64'(cyc);
          m_hold_valid = 1'b1;
        end
      end

      if (clear) begin
        m_fifo.delete();
        m_merged = 0;
        m_drops = 0;
        m_hold_valid = 1'b0;
      end

      if (arm) begin
        m_trig_en = cfg.trig_en;
        m_evt_en  = cfg.evt_en;
      end
    end
  end

  // CYCLE COUNT AND INPUT SCHEDULE
  always @(posedge clk) begin
    if (rst_n) cyc <= cyc + 1;
  end

  always @(negedge clk) begin
    dict_src  = '0;
    trans_src = '0;
    txn_src   = '0;
    if (samples.exists(cyc - StgDictSrc)) begin
      sample_t s;
      s = samples[cyc-StgDictSrc];
      dict_src.valid = 1'b1;
      dict_src.new_state = s.src[SRC_NEW_STATE];
      dict_src.state_sat = s.src[SRC_STATE_SAT];
    end
    if (samples.exists(cyc - StgTransSrc)) begin
      sample_t s;
      s = samples[cyc-StgTransSrc];
      trans_src.valid = 1'b1;
      trans_src.first = s.first;
      trans_src.new_trans = s.src[SRC_NEW_TRANS];
      trans_src.forbidden = s.src[SRC_FORBIDDEN];
      trans_src.trans_sat = s.src[SRC_TRANS_SAT];
      trans_src.from_id = s.first ? 11'h5a5 : s.from_id;  // undefined on a first sample
      trans_src.to_id = s.to_id;
    end
    if (samples.exists(cyc - StgTxnSrc)) begin
      sample_t s;
      s = samples[cyc-StgTxnSrc];
      txn_src.valid = s.src[SRC_NEW_TXN];
      txn_src.runaway = s.runaway;
      txn_src.dir_index = s.dir_index;
    end
  end

  // OUTPUT CHECKS
  // evt_data_valid_o is high in the cycle after the edge that takes the pop
  localparam int PopLatency = 1;
  evt_rec_t got;
  int       pop_edge;
  logic     trig_prev = 1'b0;
  int       popped_total = 0;

  always @(negedge clk) begin
    if (rst_n) begin
      if (trig !== m_trig) begin
        $error("edge %0d: trig_o %b, expected %b", cyc, trig, m_trig);
        errors++;
      end
      if (evt_data_valid) begin
        if (m_popped.size() == 0) begin
          $error("edge %0d: record with no pop outstanding", cyc);
          errors++;
        end else begin
          got = m_popped.pop_front();
          popped_total++;
          pop_edge = m_pop_edges.pop_front();
          if (cyc != pop_edge + PopLatency - 1) begin
            $error("edge %0d: record of the pop at edge %0d, expected %0d cycle(s) later", cyc,
                   pop_edge, PopLatency);
            errors++;
          end
          if (evt_data !== got) begin
            $error("edge %0d: record %h, expected %h", cyc, evt_data, got);
            errors++;
          end
        end
      end
      if (stat.level != 7'(m_fifo.size())) begin
        $error("edge %0d: level %0d, expected %0d", cyc, stat.level, m_fifo.size());
        errors++;
      end
      if (evt_empty != (m_fifo.size() == 0)) begin
        $error("edge %0d: evt_empty_o %b with %0d records", cyc, evt_empty, m_fifo.size());
        errors++;
      end
      if (txn_evt_ready != !m_hold_valid) begin
        $error("edge %0d: txn_evt_ready_o %b, expected %b", cyc, txn_evt_ready, !m_hold_valid);
        errors++;
      end
      for (int i = 0; i < NumSrc; i++) begin
        if (stat.src_pulse[i]) src_seen[i]++;
      end
      if (trig && !trig_prev) trig_rises++;
      trig_prev = trig;
    end
  end

  // STIMULUS HELPERS
  task automatic tick(int n = 1);
    repeat (n) @(negedge clk);
  endtask

  // Schedules a sample whose sampling edge is the next edge.
  task automatic sample_next(logic [NumSrc-1:0] src, logic [IdW-1:0] from_id, logic [IdW-1:0] to_id,
                             logic first = 1'b0, logic [DirIdxW-1:0] dir_index = '0,
                             logic runaway = 1'b0);
    sample_t s;
    s.src = src;
    s.from_id = from_id;
    s.to_id = to_id;
    s.first = first;
    s.dir_index = dir_index;
    s.runaway = runaway;
    samples[cyc+1] = s;
  endtask

  task automatic do_arm(logic [NumTrigSrc-1:0] trig_en, logic [NumSrc-1:0] evt_en);
    cfg.trig_en = trig_en;
    cfg.evt_en = evt_en;
    arm = 1'b1;
    tick();
    arm = 1'b0;
    // shadow writes after ARM take effect only at the next ARM
    cfg.trig_en = ~trig_en;
    cfg.evt_en = ~evt_en;
  endtask

  task automatic do_clear();
    clear = 1'b1;
    tick();
    clear = 1'b0;
  endtask

  task automatic pop_all();
    while (m_fifo.size() > 0) begin
      evt_pop = 1'b1;
      tick();
    end
    evt_pop = 1'b0;
    tick(2);
  endtask

  task automatic settle();
    tick(StgTrig + 4);
  endtask

  task automatic check(string what, int got_value, int expected);
    if (got_value != expected) begin
      $error("%s: %0d, expected %0d", what, got_value, expected);
      errors++;
    end
  endtask

  task automatic check_counters(string name);
    $display("%s: edge %0d, %0d rises, %0d merged, %0d dropped, %0d popped", name, cyc,
             m_trig_rises, m_merged, m_drops, popped_total);
    check({name, " merged"}, int'(stat.merged), m_merged);
    check({name, " drops"}, int'(stat.drops), m_drops);
    check({name, " trigger rises"}, trig_rises, m_trig_rises);
    for (int i = 0; i < NumSrc; i++) begin
      check($sformatf("%s src_pulse[%0d]", name, i), src_seen[i], m_src_count[i]);
    end
  endtask

  // TRIG CASES
  task automatic case_basic();
    do_arm('1, '1);
    sample_next(8'h01, 11'd0, 11'd7, 1'b1);
    tick();
    sample_next(8'h02, 11'd7, 11'd9);
    tick();
    sample_next(8'h00, 11'd9, 11'd9);
    tick(StgTrig + 2);
    trig_ack = 1'b1;
    while (trig) tick();
    trig_ack = 1'b0;
    settle();
    pop_all();
    check_counters("basic");
  endtask

  // The acknowledge is raised after the trigger and held high across two
  // later fires, so trig_o falls once and both later fires merge.
  task automatic case_ack_held();
    sample_next(8'h01, 11'd1, 11'd2);
    tick(StgTrig + 1);
    if (!trig) begin
      $error("trig_o not high 16 cycles after the sampling edge");
      errors++;
    end
    trig_ack = 1'b1;
    tick();
    sample_next(8'h04, 11'd2, 11'd3);
    tick(3);
    sample_next(8'h02, 11'd3, 11'd4);
    tick(StgTrig + 3);
    trig_ack = 1'b0;
    settle();
    pop_all();
    check_counters("ack held");
  endtask

  // Acknowledge raised before the fire edge with trig_o low: the channel is
  // busy and the fire merges, then a later fire on a free channel goes out.
  task automatic case_ack_early();
    sample_next(8'h08, 11'd4, 11'd5);
    tick(StgTrig - 1);
    trig_ack = 1'b1;
    tick(2);
    trig_ack = 1'b0;
    tick();
    sample_next(8'h10, 11'd5, 11'd6);
    tick(StgTrig - 1);
    // ack in exactly the cycle before the fire edge
    trig_ack = 1'b1;
    tick();
    trig_ack = 1'b0;
    tick(2);
    sample_next(8'h20, 11'd6, 11'd8, 1'b0, 12'h7a5, 1'b1);
    tick(StgTrig + 2);
    trig_ack = 1'b1;
    while (trig) tick();
    trig_ack = 1'b0;
    settle();
    pop_all();
    check_counters("ack early");
  endtask

  // Twenty back-to-back firing samples: one trigger, the rest merged, and two
  // sources on one sample count once.
  task automatic case_merged_burst();
    for (int i = 0; i < 20; i++) begin
      sample_next((i % 3 == 0) ? 8'h03 : 8'h01, 11'(i), 11'(i + 1));
      tick();
    end
    tick(StgTrig + 5);
    trig_ack = 1'b1;
    while (trig) tick();
    trig_ack = 1'b0;
    settle();
    pop_all();
    check_counters("merged burst");
  endtask

  // Seventy records with no pop: 64 are kept and six are dropped.
  task automatic case_fifo_full();
    do_arm('0, '1);
    for (int i = 0; i < 70; i++) begin
      sample_next(8'h04, 11'(100 + i), 11'(101 + i));
      tick();
    end
    settle();
    check("fifo full level", int'(stat.level), EvtDepth);
    check("fifo full empty flag", int'(evt_empty), 0);
    // a pop at the edge that writes a record into the full FIFO
    sample_next(8'h04, 11'd300, 11'd301);
    tick(StgTrig);
    evt_pop = 1'b1;
    tick();
    evt_pop = 1'b0;
    settle();
    pop_all();
    check_counters("fifo full");
  endtask

  // A matcher record arrives while a sample record is written every cycle.
  task automatic case_hold_vs_samples();
    do_arm('1, '1);
    trig_ack = 1'b1;  // keep the channel busy so every fire merges
    for (int i = 0; i < 30; i++) begin
      sample_next(8'h01, 11'(i), 11'(i + 1));
      if (i == StgTrig + 2) begin
        txn_evt.valid = 1'b1;
        txn_evt.late = 1'b1;
        txn_evt.txn_sat = 1'b0;
        txn_evt.runaway = 1'b1;
        txn_evt.dir_index = 12'h123;
      end
      tick();
      if (i == StgTrig + 2) begin
        // the matcher drops valid once the record is taken
        txn_evt.valid = 1'b0;
      end
      if (i == StgTrig + 6) begin
        // second record waits behind the first
        txn_evt.valid = 1'b1;
        txn_evt.late = 1'b0;
        txn_evt.txn_sat = 1'b1;
        txn_evt.runaway = 1'b0;
        txn_evt.dir_index = 12'h456;
      end
    end
    while (txn_evt.valid && !txn_evt_ready) tick();
    tick();
    txn_evt  = '0;
    trig_ack = 1'b0;
    settle();
    pop_all();
    check_counters("hold vs samples");
  endtask

  // Enables: sources that are not enabled give neither trigger nor record but
  // still pulse, a record without source 5 carries no directory index, and a
  // disabled matcher source is not held.
  task automatic case_enables();
    do_arm(6'b000010, 8'b0100_0010);
    sample_next(8'h01, 11'd20, 11'd21);
    tick();
    sample_next(8'h02, 11'd21, 11'd22);
    tick();
    sample_next(8'h22, 11'd22, 11'd22, 1'b0, 12'h333, 1'b1);
    tick();
    sample_next(8'h24, 11'd22, 11'd23, 1'b0, 12'h111, 1'b0);
    txn_evt.valid = 1'b1;
    txn_evt.txn_sat = 1'b1;
    txn_evt.dir_index = 12'h222;
    tick();
    txn_evt = '0;
    tick(StgTrig + 2);
    trig_ack = 1'b1;
    while (trig) tick();
    trig_ack = 1'b0;
    settle();
    pop_all();
    check_counters("enables");
  endtask

  task automatic case_clear();
    do_arm('1, '1);
    trig_ack = 1'b1;
    for (int i = 0; i < 5; i++) begin
      sample_next(8'h01, 11'(i), 11'(i + 1));
      tick();
    end
    settle();
    trig_ack = 1'b0;
    tick();
    do_clear();
    tick();
    check("clear merged", int'(stat.merged), 0);
    check("clear level", int'(stat.level), 0);
    check("clear empty", int'(evt_empty), 1);
    check_counters("clear");
  endtask

  // CTRL CASES
  task automatic expect_ctrl(string what, logic cond);
    if (!cond) begin
      $error("ctrl %s failed at edge %0d", what, cyc);
      errors++;
    end
  endtask

  task automatic command(ref logic cmd, input logic accept, input string what);
    cmd = 1'b1;
    #1;
    expect_ctrl({what, " accept"}, cmd_err == !accept);
    tick();
    cmd = 1'b0;
  endtask

  task automatic case_ctrl();
    int drain_cycles;
    expect_ctrl("reset state", state == RUN_DISARMED && !armed);

    // ARM, then refused commands while ARMED
    cmd_arm = 1'b1;
    #1;
    expect_ctrl("arm pulse", ctrl_arm && !cmd_err);
    tick();
    cmd_arm = 1'b0;
    expect_ctrl("armed", state == RUN_ARMED && armed);
    command(cmd_arm, 1'b0, "arm while armed");
    command(cmd_clear, 1'b0, "clear while armed");
    command(cmd_preload, 1'b0, "preload while armed");

    // DISARM, drain held by units_idle
    units_idle = 1'b0;
    command(cmd_disarm, 1'b1, "disarm");
    expect_ctrl("draining", state == RUN_DRAINING && !armed);
    command(cmd_disarm, 1'b0, "disarm while draining");
    tick(4);
    expect_ctrl("drain waits for idle", state == RUN_DRAINING);
    units_idle = 1'b1;
    #1;
    expect_ctrl("disarmed pulse", disarmed_pulse && !halted_pulse);
    tick();
    expect_ctrl("disarmed", state == RUN_DISARMED);

    // minimum drain with the units idle throughout
    command(cmd_arm, 1'b1, "arm again");
    command(cmd_disarm, 1'b1, "disarm again");
    drain_cycles = 0;
    while (state == RUN_DRAINING) begin
      drain_cycles++;
      tick();
    end
    expect_ctrl("minimum drain of three cycles", drain_cycles == 3);

    // halt while ARMED
    command(cmd_arm, 1'b1, "arm for halt");
    halt = 1'b1;
    tick();
    halt = 1'b0;
    expect_ctrl("halt drains", state == RUN_DRAINING);
    tick(2);
    #1;
    expect_ctrl("halted pulse", halted_pulse && !disarmed_pulse);
    tick();
    expect_ctrl("halted", state == RUN_HALTED);
    halt = 1'b1;
    tick();
    halt = 1'b0;
    expect_ctrl("halt ignored when halted", state == RUN_HALTED);
    command(cmd_disarm, 1'b1, "disarm from halted");
    expect_ctrl("halted to disarmed", state == RUN_DISARMED);

    // halt and DISARM at one edge
    command(cmd_arm, 1'b1, "arm for halt and disarm");
    halt = 1'b1;
    command(cmd_disarm, 1'b1, "disarm with halt");
    halt = 1'b0;
    while (state == RUN_DRAINING) tick();
    expect_ctrl("disarm wins over halt", state == RUN_DISARMED);

    // busy conditions
    sweep_busy = 1'b1;
    command(cmd_clear, 1'b0, "clear while sweeping");
    command(cmd_preload, 1'b0, "preload while sweeping");
    command(cmd_arm, 1'b1, "arm while sweeping");
    sweep_busy = 1'b0;
    command(cmd_disarm, 1'b1, "disarm after sweep");
    while (state == RUN_DRAINING) tick();
    tbl_busy = 1'b1;
    command(cmd_arm, 1'b0, "arm while table busy");
    command(cmd_clear, 1'b0, "clear while table busy");
    tbl_busy  = 1'b0;
    cmd_clear = 1'b1;
    #1;
    expect_ctrl("clear pulse", ctrl_clear && !cmd_err);
    tick();
    cmd_clear = 1'b0;

    // PRELOAD
    command(cmd_preload, 1'b1, "preload");
    expect_ctrl("pre from",
                pre_busy && inject_valid && inject_kind == SLOT_PRE_FROM && inject_vec == PreFrom);
    tick();
    expect_ctrl("pre to",
                pre_busy && inject_valid && inject_kind == SLOT_PRE_TO && inject_vec == PreTo);
    tick();
    expect_ctrl("pre wait", pre_busy && !inject_valid);
    command(cmd_arm, 1'b0, "arm during preload");
    command(cmd_preload, 1'b0, "preload during preload");
    tick(3);
    pre_done_in   = 1'b1;
    pre_status_in = PRE_TRANS_FULL;
    #1;
    expect_ctrl("pre done", pre_done_out && pre_status_out == PRE_TRANS_FULL);
    tick();
    pre_done_in   = 1'b0;
    pre_status_in = PRE_OK;
    expect_ctrl("pre idle", !pre_busy);
    command(cmd_arm, 1'b1, "arm after preload");
    command(cmd_disarm, 1'b1, "final disarm");
    while (state == RUN_DRAINING) tick();
  endtask

  // SEQUENCE
  initial begin
    string test;
    dict_src = '0;
    trans_src = '0;
    txn_src = '0;
    cfg = '0;
    arm = 1'b0;
    clear = 1'b0;
    txn_evt = '0;
    trig_ack = 1'b0;
    evt_pop = 1'b0;
    m_trig_en = '1;
    m_evt_en = '1;
    m_trig = 1'b0;
    m_hold_valid = 1'b0;
    cmd_arm = 1'b0;
    cmd_disarm = 1'b0;
    cmd_clear = 1'b0;
    cmd_preload = 1'b0;
    halt = 1'b0;
    units_idle = 1'b1;
    tbl_busy = 1'b0;
    sweep_busy = 1'b0;
    pre_done_in = 1'b0;
    pre_status_in = PRE_OK;
    if (!$value$plusargs("test=%s", test)) test = "all";

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    tick(2);

    if (test == "all" || test == "trig") begin
      case_basic();
      case_ack_held();
      case_ack_early();
      case_merged_burst();
      case_fifo_full();
      case_hold_vs_samples();
      case_enables();
      case_clear();
    end
    if (test == "all" || test == "ctrl") begin
      case_ctrl();
    end

    tick(5);
    if (m_popped.size() != 0) begin
      $error("%0d popped records never returned", m_popped.size());
      errors++;
    end
    if (!trig_idle) begin
      $error("trigger unit not idle at the end");
      errors++;
    end
    $display("%0d cycles, %0d trigger rises, %0d merged, %0d dropped, %0d records popped", cyc,
             trig_rises, m_merged, m_drops, popped_total);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $error("watchdog: %0d cycles", WatchdogCycles);
    $display("TEST FAILED: watchdog");
    $finish;
  end

endmodule
