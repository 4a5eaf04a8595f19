// Unit testbench of the funnel capture control against a model of its contract.
module tb_funnel_cap #(
    parameter int unsigned Inputs = 8,
    parameter int unsigned Entries = 4096
);
  import gz_funnel_pkg::*;

  localparam int unsigned AddrW = $clog2(Entries);
  localparam longint EntriesL = longint'(Entries);
  localparam int Watchdog = 3_000_000;
  localparam int CheckW = 64;
  localparam int RandomCycles = 200000;

  typedef enum int {
    GrantNone,
    GrantStart,
    GrantCap,
    GrantStop,
    GrantOrd
  } grant_kind_e;

`include "tb_funnel_cycle.svh"

  // DUT
  cfg_t                 cfg;
  logic [   Inputs-1:0] input_en = '1;
  logic [   LevelW-1:0] watermark = '0;
  logic                 arm;
  logic                 disarm;
  logic                 capture;
  logic                 start_grant;
  logic                 cap_grant;
  logic                 stop_grant;
  logic                 ord_grant;
  logic                 open;
  logic                 start_pend;
  start_rec_t           start_rec;
  logic                 stop_pend;
  stop_rec_t            stop_rec;
  logic [    AddrW-1:0] wr_addr;
  logic                 fetch;
  logic                 rd_load;
  logic                 rdptr_we;
  logic [    AddrW-1:0] rdptr_wdata;
  logic [    AddrW-1:0] rdptr;
  logic                 fetch_ok;
  run_state_e           state;
  cap_status_t          status;
  logic [      TsW-1:0] now;
  logic                 irq_stopped;
  logic                 irq_level;

  gz_funnel_cap #(
      .Inputs (Inputs),
      .Entries(Entries)
  ) u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .cfg_i        (cfg),
      .input_en_i   (input_en),
      .watermark_i  (watermark),
      .arm_i        (arm),
      .disarm_i     (disarm),
      .capture_i    (capture),
      .start_grant_i(start_grant),
      .cap_grant_i  (cap_grant),
      .stop_grant_i (stop_grant),
      .ord_grant_i  (ord_grant),
      .open_o       (open),
      .start_pend_o (start_pend),
      .start_rec_o  (start_rec),
      .stop_pend_o  (stop_pend),
      .stop_rec_o   (stop_rec),
      .wr_addr_o    (wr_addr),
      .fetch_i      (fetch),
      .rd_load_i    (rd_load),
      .rdptr_we_i   (rdptr_we),
      .rdptr_i      (rdptr_wdata),
      .rdptr_o      (rdptr),
      .fetch_ok_o   (fetch_ok),
      .state_o      (state),
      .status_o     (status),
      .now_o        (now),
      .irq_stopped_o(irq_stopped),
      .irq_level_o  (irq_level)
  );

  // REQUESTS
  // Set by the test for the coming cycles. The cmd_ ones are taken once, when
  // the register file would accept them; the want_ ones hold.
  logic        cmd_arm = 1'b0;
  logic        cmd_disarm = 1'b0;
  logic        cmd_fetch = 1'b0;
  logic        cmd_rdptr = 1'b0;
  int          cmd_rdptr_value = 0;
  logic        cmd_capture = 1'b0;
  int          load_delay = 2;  // cycles from a fetch to its load, 2 or 3
  logic        want_ord = 1'b0;
  logic        shadow_fifo = 1'b0;
  logic        shadow_stop_full = 1'b0;
  int          shadow_post = 0;

  // what the last step issued
  logic        did_arm;
  logic        did_disarm;
  logic        did_fetch;
  logic        did_capture;
  grant_kind_e did_grant;
  logic        did_free;

  // REGISTER FILE AND BUFFER TIMING
  int          apb_next = 0;  // first cycle a new access may complete in
  logic        rd_busy = 1'b0;
  int          load_cyc = 0;

  // REFERENCE MODEL
  // Counts since ARM; levels and pointers are derived from them.
  run_state_e        m_state;
  stop_reason_e      m_reason;
  logic              m_fifo;
  logic              m_stop_full;
  int                m_post_count;
  logic              m_start_pend;
  logic              m_cap_pend;
  logic              m_stop_pend;
  logic              m_cap_granted;
  longint            m_granted;
  longint            m_written;
  longint            m_freed;
  int                m_post_grants;
  grant_kind_e       m_pend;
  logic              m_trig_valid;
  int                m_trig_index;
  int                m_rdptr;
  logic       [63:0] m_now;
  logic       [63:0] m_arm_time;
  logic       [63:0] m_stop_time;
  logic       [15:0] m_arm_input_en;

  // statistics
  int n_arms = 0;
  int n_stop_post = 0;
  int n_stop_disarm = 0;
  int n_stop_full = 0;
  int n_ord = 0;
  int n_fetch = 0;
  int n_wraps = 0;
  int n_no_room = 0;  // cycles with a requester held for room
  int n_grant_free = 0;  // edges with an ordinary grant and a free at the room limit
  int n_capture_stop = 0;  // capture at a DISARM or full stop edge
  int n_post_free = 0;  // post count stop with a free
  int n_arm_stop_write = 0;
  int n_irq_level = 0;

  function automatic logic capturing_m();
    return m_state == StArmed || m_state == StPost;
  endfunction

  function automatic longint kept_m();
    return m_cap_granted ? 1 : 2;
  endfunction

  function automatic longint glevel_m();
    return m_fifo ? m_granted - m_freed : 0;
  endfunction

  function automatic longint level_m();
    if (m_fifo) return m_written - m_freed;
    return (m_written > EntriesL) ? EntriesL : m_written;
  endfunction

  function automatic logic wrapped_m();
    return m_written >= EntriesL;
  endfunction

  function automatic int wrptr_m();
    return int'(m_written % EntriesL);
  endfunction

  function automatic logic open_m();
    return capturing_m() && (!m_fifo || glevel_m() + kept_m() < EntriesL);
  endfunction

  function automatic logic fetch_ok_m();
    if (m_fifo) return level_m() != 0;
    return wrapped_m() || m_rdptr < wrptr_m();
  endfunction

  function automatic logic busy_m();
    return m_start_pend || m_cap_pend || m_stop_pend;
  endfunction

  task automatic model_reset();
    m_state = StDisarmed;
    m_reason = StopPostCount;
    m_fifo = 1'b0;
    m_stop_full = 1'b0;
    m_post_count = 0;
    m_start_pend = 1'b0;
    m_cap_pend = 1'b0;
    m_stop_pend = 1'b0;
    m_cap_granted = 1'b0;
    m_granted = 0;
    m_written = 0;
    m_freed = 0;
    m_post_grants = 0;
    m_pend = GrantNone;
    m_trig_valid = 1'b0;
    m_trig_index = 0;
    m_rdptr = 0;
    m_now = '0;
    apb_next = 0;
    rd_busy = 1'b0;
  endtask

  // The edge at the end of the current cycle, from the inputs of the cycle
  task automatic model_edge();
    logic         free;
    logic         post_stop;
    logic         full_stop;
    logic         stop;
    longint       granted_after;
    longint       freed_after;
    longint       kept_after;
    stop_reason_e reason;

    free = rd_load && m_fifo;
    if (arm) begin
      m_state = StArmed;
      m_fifo = shadow_fifo;
      m_stop_full = shadow_stop_full;
      m_post_count = shadow_post;
      m_start_pend = 1'b1;
      if (m_pend == GrantStop) n_arm_stop_write++;
      m_cap_granted = 1'b0;
      m_granted = 0;
      m_written = 0;
      m_freed = 0;
      m_post_grants = 0;
      m_pend = GrantNone;
      m_trig_valid = 1'b0;
      m_rdptr = 0;
      m_arm_time = m_now;
      m_arm_input_en = 16'(input_en);
      m_now = m_now + 1;
      cfg.fifo <= shadow_fifo;
      cfg.stop_full <= shadow_stop_full;
      cfg.post_count <= PtrW'(shadow_post);
      return;
    end

    // write of the last grant
    if (m_pend != GrantNone) begin
      if (m_pend == GrantCap) begin
        m_trig_valid = 1'b1;
        m_trig_index = int'(m_written % EntriesL);
      end
      if (m_written == EntriesL) n_wraps++;
      m_written++;
    end

    // stop rules, on the counts after this edge
    granted_after = m_granted + longint'(did_grant != GrantNone);
    freed_after = m_freed + longint'(free);
    kept_after = (m_cap_granted || cap_grant) ? 1 : 2;
    post_stop = m_state == StPost && ((cap_grant && m_post_count == 0)
                || (ord_grant && m_cap_granted && m_post_grants + 1 == m_post_count));
    full_stop = m_fifo && m_stop_full && (granted_after - freed_after + kept_after >= EntriesL);
    stop = capturing_m() && (disarm || post_stop || full_stop);
    reason = disarm ? StopDisarm : post_stop ? StopPostCount : StopFull;

    if (stop && capture) n_capture_stop++;
    if (post_stop && free) n_post_free++;

    m_granted = granted_after;
    m_freed = freed_after;
    if (ord_grant && m_state == StPost) m_post_grants++;
    if (start_grant) m_start_pend = 1'b0;
    if (cap_grant) begin
      m_cap_pend = 1'b0;
      m_cap_granted = 1'b1;
    end
    if (stop_grant) m_stop_pend = 1'b0;
    if (capture) m_cap_pend = 1'b1;
    m_pend = did_grant;

    if (stop) begin
      m_state = StStopped;
      m_reason = reason;
      m_stop_pend = 1'b1;
      m_stop_time = m_now;
      case (reason)
        StopDisarm: n_stop_disarm++;
        StopPostCount: n_stop_post++;
        default: n_stop_full++;
      endcase
    end else if (capture && m_state == StArmed) begin
      m_state = StPost;
    end

    if (fetch) m_rdptr = (m_rdptr + 1) % int'(Entries);
    else if (rdptr_we) m_rdptr = int'(rdptr_wdata);
    m_now = m_now + 1;
  endtask

  // DRIVER
  // Plays the register file (one APB access at a time, fetch wait states),
  // the matrix (capture only in ARMED) and the merge (fixed priority).
  task automatic drive();
    logic apb_ok;

    arm = 1'b0;
    disarm = 1'b0;
    fetch = 1'b0;
    rdptr_we = 1'b0;
    rdptr_wdata = '0;
    did_arm = 1'b0;
    did_disarm = 1'b0;
    did_fetch = 1'b0;

    rd_load = rd_busy && cyc == load_cyc;
    did_free = rd_load && m_fifo;
    if (rd_load) rd_busy = 1'b0;

    apb_ok = cyc >= apb_next && !rd_busy && !rd_load;
    if (apb_ok && cmd_arm && (m_state == StDisarmed || m_state == StStopped) && !busy_m()) begin
      arm = 1'b1;
      cmd_arm = 1'b0;
      did_arm = 1'b1;
      apb_next = cyc + 2;
    end else if (apb_ok && cmd_disarm && capturing_m()) begin
      disarm = 1'b1;
      cmd_disarm = 1'b0;
      did_disarm = 1'b1;
      apb_next = cyc + 2;
    end else if (apb_ok && cmd_fetch && fetch_ok_m()) begin
      fetch = 1'b1;
      cmd_fetch = 1'b0;
      did_fetch = 1'b1;
      rd_busy = 1'b1;
      load_cyc = cyc + load_delay;
      apb_next = load_cyc + 3;
    end else if (apb_ok && cmd_rdptr && !m_fifo) begin
      rdptr_we = 1'b1;
      rdptr_wdata = AddrW'(cmd_rdptr_value);
      cmd_rdptr = 1'b0;
      apb_next = cyc + 2;
    end

    capture = cmd_capture && m_state == StArmed;
    did_capture = capture;
    if (capture) cmd_capture = 1'b0;

    start_grant = m_start_pend;
    cap_grant = !start_grant && m_cap_pend;
    stop_grant = !start_grant && !cap_grant && m_stop_pend;
    ord_grant = !start_grant && !cap_grant && !stop_grant && want_ord && open_m();
    if (start_grant) did_grant = GrantStart;
    else if (cap_grant) did_grant = GrantCap;
    else if (stop_grant) did_grant = GrantStop;
    else if (ord_grant) did_grant = GrantOrd;
    else did_grant = GrantNone;

    if (ord_grant) n_ord++;
    if (fetch) n_fetch++;
    if (want_ord && capturing_m() && !open_m() && !start_grant && !cap_grant) n_no_room++;
    if (ord_grant && did_free && glevel_m() + kept_m() == EntriesL - 1) n_grant_free++;
  endtask

  // CHECKS OF A CYCLE
  task automatic check_cycle();
    longint level_after;
    logic   irq_level_exp;

    check("state", 64'(state), 64'(m_state));
    check("status.state", 64'(status.state), 64'(m_state));
    check("open", 64'(open), 64'(open_m()));
    check("start_pend", 64'(start_pend), 64'(m_start_pend));
    check("stop_pend", 64'(stop_pend), 64'(m_stop_pend));
    check("busy", 64'(status.busy), 64'(busy_m()));
    check("wrapped", 64'(status.wrapped), 64'(wrapped_m()));
    check("reason", 64'(status.reason), 64'(m_reason));
    check("wrptr", 64'(status.wrptr), 64'(wrptr_m()));
    check("rdptr", 64'(status.rdptr), 64'(m_rdptr));
    check("rdptr_o", 64'(rdptr), 64'(m_rdptr));
    check("level", 64'(status.level), 64'(level_m()));
    check("trig_entry_valid", 64'(status.trig_entry_valid), 64'(m_trig_valid));
    if (m_trig_valid) check("trig_entry", 64'(status.trig_entry), 64'(m_trig_index));
    check("entry_count", 64'(status.entry_count), 64'(m_written));
    check("fetch_ok", 64'(fetch_ok), 64'(fetch_ok_m()));
    check("now", now, m_now);
    check("irq_stopped", 64'(irq_stopped), 64'(m_pend == GrantStop));
    if (m_pend != GrantNone) check("wr_addr", 64'(wr_addr), 64'((m_granted - 1) % EntriesL));
    if (m_start_pend) begin
      check("start time", start_rec.time_stamp, m_arm_time);
      check("start fifo", 64'(start_rec.fifo), 64'(m_fifo));
      check("start stop_full", 64'(start_rec.stop_full), 64'(m_stop_full));
      check("start input_en", 64'(start_rec.input_en), 64'(m_arm_input_en));
      check("start post_count", 64'(start_rec.post_count), 64'(m_post_count));
      check("start zeros", 64'({start_rec.zero_hi, start_rec.zero_lo}), 64'h0);
    end
    if (m_stop_pend) begin
      check("stop time", stop_rec.time_stamp, m_stop_time);
      check("stop reason", 64'(stop_rec.reason), 64'(m_reason));
      check("stop entries", 64'(stop_rec.entries), 64'(m_granted + 1));
      check("stop zeros", 64'(stop_rec.zero), 64'h0);
    end

    // level after this edge
    if (arm) begin
      level_after = 0;
    end else if (m_fifo) begin
      level_after = m_written + longint'(m_pend != GrantNone) - m_freed - longint'(rd_load);
    end else begin
      level_after = 0;
    end
    irq_level_exp = m_fifo && level_after > longint'(watermark);
    check("irq_level", 64'(irq_level), 64'(irq_level_exp));
    if (irq_level_exp) n_irq_level++;
  endtask

  // HELPERS
  task automatic do_reset();
    checking = 1'b0;
    rst_n = 1'b0;
    arm = 1'b0;
    disarm = 1'b0;
    capture = 1'b0;
    start_grant = 1'b0;
    cap_grant = 1'b0;
    stop_grant = 1'b0;
    ord_grant = 1'b0;
    fetch = 1'b0;
    rd_load = 1'b0;
    rdptr_we = 1'b0;
    rdptr_wdata = '0;
    cfg = '0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    model_reset();
    cmd_arm = 1'b0;
    cmd_disarm = 1'b0;
    cmd_fetch = 1'b0;
    cmd_rdptr = 1'b0;
    cmd_capture = 1'b0;
    want_ord = 1'b0;
    checking = 1'b1;
  endtask

  // Arm with a configuration and step to the cycle after the ARM edge
  task automatic arm_with(logic fifo_mode, logic stop_full, int post);
    int guard;
    shadow_fifo = fifo_mode;
    shadow_stop_full = stop_full;
    shadow_post = post;
    cmd_arm = 1'b1;
    guard = 0;
    do begin
      step();
      guard++;
    end while (!did_arm && guard < 100);
    expect_true("ARM accepted", did_arm);
  endtask

  task automatic wait_state(run_state_e st, int limit);
    int guard;
    guard = 0;
    while (m_state != st && guard < limit) begin
      step();
      guard++;
    end
    check("state reached", 64'(m_state), 64'(st));
  endtask

  // Step until the model's granted level plus kept entries reaches a value
  task automatic fill_to(int target, int limit);
    int guard;
    guard = 0;
    want_ord = 1'b1;
    while (glevel_m() + kept_m() + 1 < longint'(target) && guard < limit) begin
      step();
      guard++;
    end
    // one more grant at most, then stop asking
    if (glevel_m() + kept_m() < longint'(target)) step();
    want_ord = 1'b0;
    check("fill reached", 64'(glevel_m() + kept_m()), 64'(target));
  endtask

  task automatic drain(int limit);
    int guard;
    guard = 0;
    while ((cmd_disarm || busy_m() || rd_busy || (m_fifo && fetch_ok_m())) && guard < limit) begin
      if (m_fifo) cmd_fetch = 1'b1;
      step();
      guard++;
    end
    cmd_fetch = 1'b0;
    steps(4);
  endtask

  // DIRECTED CASES

  // Timestamp from reset, first ARM, START and its write
  task automatic test_start();
    logic [63:0] arm_now;
    check("now after reset", now, 64'h0);
    check("state after reset", 64'(state), 64'(StDisarmed));
    expect_true("status after reset", status == '0);
    steps(5);
    check("now counts", now, 64'd5);
    input_en = Inputs'(32'h5A5A_A5A5);
    shadow_fifo = 1'b1;
    shadow_stop_full = 1'b1;
    shadow_post = 7;
    cmd_arm = 1'b1;
    arm_now = now;
    step();
    expect_true("ARM issued", did_arm);
    // cycle after ARM: START waits for its grant at this edge
    check("state after ARM", 64'(state), 64'(StArmed));
    check("START pending", 64'(start_pend), 64'h1);
    check("START time", start_rec.time_stamp, arm_now);
    check("START mode", 64'({start_rec.stop_full, start_rec.fifo}), 64'h3);
    check("START post", 64'(start_rec.post_count), 64'd7);
    check("START input_en", 64'(start_rec.input_en), 64'(16'(Inputs'(32'h5A5A_A5A5))));
    check("busy with START", 64'(status.busy), 64'h1);
    input_en = '1;
    step();
    expect_true("START granted", did_grant == GrantStart);
    check("START address", 64'(wr_addr), 64'h0);
    check("wrptr before the write", 64'(status.wrptr), 64'h0);
    check("level before the write", 64'(status.level), 64'h0);
    check("busy after START", 64'(status.busy), 64'h0);
    step();
    check("wrptr after the write", 64'(status.wrptr), 64'h1);
    check("level after the write", 64'(status.level), 64'h1);
    check("entry count after the write", 64'(status.entry_count), 64'h1);
    cmd_disarm = 1'b1;
    wait_state(StStopped, 10);
    drain(100);
  endtask

  // Post count: exactly POST_COUNT ordinary grants after the capture record
  task automatic test_post_count();
    int ord_after;
    for (int post = 0; post < 4; post++) begin
      arm_with(1'b0, 1'b0, post);
      want_ord = 1'b1;
      steps(6);
      cmd_capture = 1'b1;
      step();
      expect_true("capture issued", did_capture);
      check("POST after capture", 64'(state), 64'(StPost));
      check("busy with capture record", 64'(status.busy), 64'h1);
      check("open while the record waits", 64'(open), 64'h1);
      ord_after = 0;
      step();
      expect_true("capture record granted", did_grant == GrantCap);
      while (m_state == StPost && ord_after < post + 3) begin
        step();
        if (did_grant == GrantOrd) ord_after++;
      end
      check("ordinary grants after the record", 64'(ord_after), 64'(post));
      check("stopped by post count", 64'(status.reason), 64'(StopPostCount));
      check("STOP pending", 64'(stop_pend), 64'h1);
      check("closed after the stop", 64'(open), 64'h0);
      check("STOP entries", 64'(stop_rec.entries), 64'(9 + post));
      check("no stopped interrupt before the grant", 64'(irq_stopped), 64'h0);
      want_ord = 1'b0;
      step();
      expect_true("STOP granted", did_grant == GrantStop);
      check("stopped interrupt in the write cycle", 64'(irq_stopped), 64'h1);
      check("trigger entry", 64'(status.trig_entry), 64'd7);
      check("trigger entry valid", 64'(status.trig_entry_valid), 64'h1);
      step();
      check("entries written", 64'(status.entry_count), 64'(9 + post));
    end
  endtask

  // DISARM in ARMED and POST, with a capture, a post count stop and a grant at its edge
  task automatic test_disarm();
    // in ARMED with an ordinary grant at the DISARM edge
    arm_with(1'b0, 1'b0, 100);
    want_ord = 1'b1;
    steps(4);
    cmd_disarm = 1'b1;
    step();
    expect_true("DISARM issued", did_disarm);
    expect_true("grant at the DISARM edge", did_grant == GrantOrd);
    check("STOPPED", 64'(state), 64'(StStopped));
    check("reason DISARM", 64'(status.reason), 64'(StopDisarm));
    check("STOP entries count the grant", 64'(stop_rec.entries), 64'(m_granted + 1));
    want_ord = 1'b0;
    drain(100);

    // DISARM and capture at one edge: the record is written ahead of STOP
    arm_with(1'b0, 1'b0, 100);
    want_ord = 1'b1;
    steps(3);
    cmd_disarm = 1'b1;
    cmd_capture = 1'b1;
    step();
    expect_true("DISARM and capture together", did_disarm && did_capture);
    check("STOPPED, not POST", 64'(state), 64'(StStopped));
    check("reason DISARM with capture", 64'(status.reason), 64'(StopDisarm));
    check("closed", 64'(open), 64'h0);
    step();
    expect_true("capture record before STOP", did_grant == GrantCap);
    check("busy in the second cycle", 64'(status.busy), 64'h1);
    step();
    expect_true("STOP after the record", did_grant == GrantStop);
    step();
    check("trigger entry written", 64'(status.trig_entry_valid), 64'h1);
    check("not busy", 64'(status.busy), 64'h0);
    want_ord = 1'b0;
    drain(100);

    // DISARM at the edge of the last post grant: DISARM wins
    arm_with(1'b0, 1'b0, 2);
    want_ord = 1'b1;
    steps(2);
    cmd_capture = 1'b1;
    steps(3);  // capture, record, first post grant
    check("one post grant", 64'(m_post_grants), 64'h1);
    cmd_disarm = 1'b1;
    step();
    expect_true("DISARM at the last grant", did_disarm && did_grant == GrantOrd);
    check("reason DISARM over post count", 64'(status.reason), 64'(StopDisarm));
    want_ord = 1'b0;
    drain(100);

    // DISARM at the grant of the capture record with POST_COUNT zero: DISARM wins
    arm_with(1'b0, 1'b0, 0);
    want_ord = 1'b1;
    steps(3);
    cmd_capture = 1'b1;
    step();
    expect_true("capture", did_capture);
    cmd_disarm = 1'b1;
    step();
    expect_true("DISARM at the record grant", did_disarm && did_grant == GrantCap);
    check("reason DISARM at the record grant", 64'(status.reason), 64'(StopDisarm));
    want_ord = 1'b0;
    drain(100);
  endtask

  // FIFO room and stop-when-full
  task automatic test_fifo_full();
    // stop when the fill reaches Entries, kept 2 before the capture record
    arm_with(1'b1, 1'b1, Entries - 2);
    fill_to(Entries, 3 * Entries);
    check("full stop", 64'(m_state), 64'(StStopped));
    check("reason full", 64'(m_reason), 64'(StopFull));
    check("granted entries at the stop", 64'(m_granted), 64'(Entries - 2));
    drain(8 * Entries);
    check("drained", 64'(status.level), 64'h0);

    // capture at the full stop edge: the record takes a kept entry ahead of STOP
    arm_with(1'b1, 1'b1, Entries - 2);
    fill_to(Entries - 1, 3 * Entries);
    want_ord = 1'b1;
    cmd_capture = 1'b1;
    step();
    expect_true("capture at the full edge", did_capture && did_grant == GrantOrd);
    check("stopped full with capture", 64'(m_reason), 64'(StopFull));
    want_ord = 1'b0;
    step();
    expect_true("record after full stop", did_grant == GrantCap);
    step();
    expect_true("STOP last", did_grant == GrantStop);
    steps(2);
    check("every entry used", 64'(status.level), 64'(Entries));
    drain(8 * Entries);

    // post count stop and full at one edge: post count wins
    arm_with(1'b1, 1'b1, Entries - 5);
    want_ord = 1'b1;
    steps(2);
    cmd_capture = 1'b1;
    fill_to(Entries, 3 * Entries);
    check("reason post count over full", 64'(m_reason), 64'(StopPostCount));
    check("post grants", 64'(m_post_grants), 64'(Entries - 5));
    drain(8 * Entries);

    // a grant and a free at the room limit keep the capture running; a grant alone stops it
    arm_with(1'b1, 1'b1, Entries - 2);
    fill_to(Entries - 1, 3 * Entries);
    load_delay = 2;
    cmd_fetch = 1'b1;
    step();
    expect_true("fetch issued", did_fetch);
    step();
    want_ord = 1'b1;
    step();
    expect_true("grant and free together", did_free && did_grant == GrantOrd);
    check("still armed", 64'(state), 64'(StArmed));
    check("room after grant and free", 64'(open), 64'h1);
    step();
    expect_true("grant alone", did_grant == GrantOrd && !did_free);
    check("stopped after the grant alone", 64'(state), 64'(StStopped));
    check("reason full at the limit", 64'(status.reason), 64'(StopFull));
    want_ord = 1'b0;
    drain(8 * Entries);

    // post count stop, grant and free at one edge
    arm_with(1'b1, 1'b0, 3);
    want_ord = 1'b1;
    steps(10);
    cmd_capture = 1'b1;
    steps(2);  // capture, record
    step();  // first post grant
    want_ord = 1'b0;
    load_delay = 2;
    cmd_fetch = 1'b1;
    step();
    expect_true("fetch before the last grant", did_fetch);
    want_ord = 1'b1;
    step();  // second post grant
    step();  // third post grant with the free
    expect_true("last post grant with free", did_grant == GrantOrd && did_free);
    check("stopped by post count with a free", 64'(status.reason), 64'(StopPostCount));
    want_ord = 1'b0;
    drain(8 * Entries);
  endtask

  // FIFO without stop-when-full: room closes at Entries and reopens after a free
  task automatic test_fifo_room();
    arm_with(1'b1, 1'b0, 10);
    fill_to(Entries, 3 * Entries);
    want_ord = 1'b1;
    step();
    check("held, no room", 64'(open), 64'h0);
    check("still armed without room", 64'(state), 64'(StArmed));
    check("granted level", 64'(glevel_m()), 64'(Entries - 2));
    // the capture record takes a kept entry and leaves the fill at Entries
    cmd_capture = 1'b1;
    step();
    expect_true("capture without room", did_capture && did_grant == GrantNone);
    step();
    expect_true("record granted without room", did_grant == GrantCap);
    check("no room after the record", 64'(open), 64'h0);
    check("granted level after the record", 64'(glevel_m()), 64'(Entries - 1));
    load_delay = 3;
    cmd_fetch = 1'b1;
    step();
    expect_true("fetch", did_fetch);
    steps(2);
    check("no room before the free", 64'(open), 64'h0);
    step();
    expect_true("free", did_free);
    check("room in the cycle after the free", 64'(open), 64'h1);
    step();
    expect_true("granted after the free", did_grant == GrantOrd);
    check("no room again", 64'(open), 64'h0);
    cmd_disarm = 1'b1;
    want_ord = 1'b0;
    drain(8 * Entries);
  endtask

  // Fetch permission, read pointer and its writes
  task automatic test_readout();
    // circular, not wrapped: fetch while rdptr is below wrptr
    arm_with(1'b0, 1'b0, 3);
    check("no fetch at level zero", 64'(fetch_ok), 64'h0);
    step();
    check("no fetch before START is written", 64'(fetch_ok), 64'h0);
    step();
    check("fetch after START is written", 64'(fetch_ok), 64'h1);
    want_ord = 1'b1;
    steps(3);
    want_ord = 1'b0;
    steps(2);
    for (int i = 0; i < 4; i++) begin
      cmd_fetch = 1'b1;
      load_delay = 2 + (i % 2);
      while (!did_fetch) step();
      check("rdptr after fetch", 64'(rdptr), 64'(i + 1));
      steps(5);
    end
    check("fetch while behind wrptr", 64'(fetch_ok), 64'h0);
    cmd_rdptr = 1'b1;
    cmd_rdptr_value = 1;
    steps(2);
    check("rdptr written", 64'(rdptr), 64'h1);
    check("fetch after rdptr write", 64'(fetch_ok), 64'h1);
    cmd_rdptr = 1'b1;
    cmd_rdptr_value = Entries - 1;
    steps(2);
    check("fetch refused above wrptr", 64'(fetch_ok), 64'h0);
    cmd_fetch = 1'b1;
    steps(4);
    check("refused fetch issued nothing", 64'(rdptr), 64'(Entries - 1));
    cmd_fetch = 1'b0;
    cmd_disarm = 1'b1;
    drain(100);

    // FIFO: fetches free entries, refused at level zero, rdptr wraps
    arm_with(1'b1, 1'b0, 3);
    want_ord = 1'b1;
    steps(6);
    want_ord = 1'b0;
    steps(2);
    drain(200);
    check("FIFO level zero", 64'(status.level), 64'h0);
    check("FIFO rdptr", 64'(rdptr), 64'(m_written % Entries));
    check("refused at level zero", 64'(fetch_ok), 64'h0);
    cmd_disarm = 1'b1;
    drain(100);
  endtask

  // Circular wrap: the write of the last index sets wrapped
  task automatic test_wrap();
    arm_with(1'b0, 1'b0, 0);
    want_ord = 1'b1;
    while (m_written + longint'(m_pend != GrantNone) < EntriesL) step();
    want_ord = 1'b0;
    step();
    check("written Entries", 64'(status.entry_count), 64'(Entries));
    check("level Entries", 64'(status.level), 64'(Entries));
    check("wrapped at the last index", 64'(status.wrapped), 64'h1);
    check("wrptr back at zero", 64'(status.wrptr), 64'h0);
    check("fetch of a full buffer", 64'(fetch_ok), 64'h1);
    want_ord = 1'b1;
    step();
    want_ord = 1'b0;
    step();
    check("still wrapped after the next write", 64'(status.wrapped), 64'h1);
    check("level stays at Entries", 64'(status.level), 64'(Entries));
    check("fetch after the wrap", 64'(fetch_ok), 64'h1);
    cmd_capture = 1'b1;
    drain(100);
    check("stopped by post count zero", 64'(status.reason), 64'(StopPostCount));
    check("trigger entry after the wrap", 64'(status.trig_entry), 64'(m_trig_index));
  endtask

  // Level interrupt against a live watermark
  task automatic test_irq_level();
    watermark = LevelW'(3);
    arm_with(1'b1, 1'b0, 10);
    want_ord = 1'b1;
    steps(4);
    want_ord = 1'b0;
    step();
    check("level 4 above 3", 64'(irq_level), 64'h1);
    watermark = LevelW'(4);
    #1;
    check("level 4 not above 4", 64'(irq_level), 64'h0);
    step();
    watermark = LevelW'(0);
    cmd_disarm = 1'b1;
    drain(200);
    check("no level interrupt at zero", 64'(irq_level), 64'h0);
    // circular mode never raises it
    arm_with(1'b0, 1'b0, 10);
    want_ord = 1'b1;
    steps(10);
    check("no level interrupt in circular", 64'(irq_level), 64'h0);
    want_ord = 1'b0;
    cmd_disarm = 1'b1;
    drain(100);
  endtask

  // ARM at the edge at which the last capture's STOP is written
  task automatic test_arm_at_stop_write();
    arm_with(1'b0, 1'b0, 10);
    want_ord = 1'b1;
    steps(5);
    want_ord = 1'b0;
    cmd_disarm = 1'b1;
    step();
    expect_true("DISARM", did_disarm);
    cmd_arm = 1'b1;
    step();
    expect_true("STOP granted", did_grant == GrantStop);
    expect_true("ARM not yet", !did_arm);
    check("not busy in the STOP write cycle", 64'(status.busy), 64'h0);
    check("stopped interrupt in the STOP write cycle", 64'(irq_stopped), 64'h1);
    step();
    expect_true("ARM at the STOP write", did_arm);
    check("cleared by ARM", 64'(status.entry_count), 64'h0);
    check("wrptr cleared by ARM", 64'(status.wrptr), 64'h0);
    cmd_disarm = 1'b1;
    drain(100);
  endtask

  // SEEDED RANDOM RUN
  // Each capture draws a profile: mixed traffic, a FIFO filled with few
  // fetches, a FIFO kept at its room limit by fetches, or a long circular run.
  task automatic test_random(int cycles);
    int capture_start;
    int p_ord;  // per mille a cycle
    int p_fetch;  // per mille a cycle
    int p_capture;  // per 10,000 a cycle
    int load_mix;
    logic fast_arm;
    fast_arm = 1'b0;
    p_ord = 500;
    p_fetch = 100;
    p_capture = 5;
    load_mix = 0;
    capture_start = 0;
    for (int i = 0; i < cycles; i++) begin
      if (!capturing_m() && !cmd_arm && (fast_arm || $urandom_range(99) == 0)) begin
        fast_arm = 1'b0;
        shadow_stop_full = 1'($urandom_range(1));
        case ($urandom_range(4))
          0: shadow_post = 0;
          1, 2: shadow_post = $urandom_range(1, 20);
          default: shadow_post = $urandom_range(Entries - 2);
        endcase
        case ($urandom_range(3))
          0: begin
            shadow_fifo = 1'($urandom_range(1));
            p_ord = ($urandom_range(1) == 0) ? 1000 : $urandom_range(50, 900);
            p_fetch = ($urandom_range(1) == 0) ? 0 : $urandom_range(20, 1000);
            p_capture = ($urandom_range(3) == 0) ? 0 : $urandom_range(10, 200);
          end
          1: begin
            shadow_fifo = 1'b1;
            p_ord = 1000;
            p_fetch = ($urandom_range(1) == 0) ? 0 : 30;
            p_capture = $urandom_range(1);
          end
          2: begin
            shadow_fifo = 1'b1;
            shadow_stop_full = 1'($urandom_range(3) == 0);
            p_ord = ($urandom_range(1) == 0) ? 1000 : 700;
            p_fetch = 1000;
            p_capture = $urandom_range(1);
          end
          default: begin
            shadow_fifo = 1'b0;
            p_ord = 1000;
            p_fetch = 200;
            p_capture = $urandom_range(2);
          end
        endcase
        load_mix = $urandom_range(2);
        cmd_arm = 1'b1;
        capture_start = i;
        n_arms++;
      end
      want_ord = $urandom_range(999) < p_ord;
      if ($urandom_range(999) < (capturing_m() ? p_fetch : 400)) cmd_fetch = 1'b1;
      load_delay = (load_mix == 0) ? 2 : (load_mix == 1) ? 3 : 2 + $urandom_range(1);
      if ($urandom_range(9999) < p_capture) cmd_capture = 1'b1;
      if (capturing_m() && ($urandom_range(9999) == 0 || i - capture_start > 4 * Entries)) begin
        cmd_disarm = 1'b1;
        if ($urandom_range(3) == 0) cmd_capture = 1'b1;
      end
      // an ARM as early as the register file takes it, at the STOP write
      if (did_disarm && $urandom_range(1) == 0) fast_arm = 1'b1;
      if (!m_fifo && $urandom_range(499) == 0) begin
        cmd_rdptr = 1'b1;
        cmd_rdptr_value = $urandom_range(Entries - 1);
      end
      if ($urandom_range(199) == 0) watermark = LevelW'($urandom_range(Entries));
      if ($urandom_range(99) == 0) input_en = Inputs'($urandom());
      step();
    end
    want_ord = 1'b0;
    cmd_arm = 1'b0;
    cmd_capture = 1'b0;
    cmd_rdptr = 1'b0;
    if (capturing_m()) cmd_disarm = 1'b1;
    drain(8 * Entries);
    $display("random: %0d ARMs, stops post %0d disarm %0d full %0d", n_arms, n_stop_post,
             n_stop_disarm, n_stop_full);
    $display("random: %0d ordinary grants, %0d fetches, %0d wraps, %0d held cycles", n_ord,
             n_fetch, n_wraps, n_no_room);
    $display("random: %0d grant and free edges at the limit, %0d captures at a stop",
             n_grant_free, n_capture_stop);
    $display("random: %0d post stops with a free, %0d ARMs at a STOP write, %0d level interrupts",
             n_post_free, n_arm_stop_write, n_irq_level);
    expect_true("random: captures stopped by post count", n_stop_post > 5);
    expect_true("random: captures stopped by DISARM", n_stop_disarm > 5);
    expect_true("random: captures stopped full", n_stop_full > 0);
    expect_true("random: inputs held for room", n_no_room > 100);
    expect_true("random: wraps", n_wraps > 2);
  endtask

  // DIRECTED RUN
  task automatic test_directed();
    test_start();
    test_post_count();
    test_disarm();
    test_fifo_full();
    test_fifo_room();
    test_readout();
    test_wrap();
    test_irq_level();
    test_arm_at_stop_write();
    // reset in the middle of a capture
    arm_with(1'b1, 1'b0, 5);
    want_ord = 1'b1;
    steps(7);
    do_reset();
    steps(3);
    check("state after a second reset", 64'(state), 64'(StDisarmed));
    check("level after a second reset", 64'(status.level), 64'h0);
  endtask

endmodule
