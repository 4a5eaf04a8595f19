// Base test: reset, register access, captures, readout and the audit.
typedef struct {
  bit fifo;
  bit stop_full;
  int post;
  bit [16:0] chan_in[Channels];
  bit [15:0] chan_halt[Channels];
  bit [3:0] capture;
  bit [3:0] upward;
} fun_setup_t;

class fun_test;
  string name;
  virtual gz_funnel_if vif;
  int inputs;
  int entries;
  bit [15:0] all;
  fun_env env;
  fun_model model;
  fun_apb apb;
  fun_audit audit;
  fun_setup_t setup;
  string require[$];  // cover points the test must hit
  longint arm_edge;
  semaphore fetch_lock;  // a fetch and its four reads go together

  // background traffic on the APB
  bit popping;        // a FIFO capture is popped while it runs
  bit pop_in_capture; // capture_start() turns popping on once armed
  int pop_gap_max = 6;
  bit poll_regs;      // random register reads while traffic runs
  int pops;
  int pops_refused;

  function new(string name, virtual gz_funnel_if vif, int inputs, int entries);
    this.name = name;
    this.vif = vif;
    this.inputs = inputs;
    this.entries = entries;
    all = 16'((32'd1 << inputs) - 1);
    env = new(vif, inputs, entries);
    model = env.model;
    apb = env.apb;
    audit = env.audit;
    setup = default_setup();
    fetch_lock = new(1);
  endfunction

  virtual task body();
  endtask

  task run();
    $display("test %s, Inputs %0d, Entries %0d", name, inputs, entries);
    env.start();
    fork
      popper();
      poller();
    join_none
    reset_dut(4);
    body();
    finish();
  endtask

  function void error(string msg);
    fun_log::error({name, ": ", msg});
  endfunction

  function void note(string msg);
    $display("[%0t] %s: %s", $time, name, msg);
  endfunction

  task finish();
    int missing;
    popping = 1'b0;
    poll_regs = 1'b0;
    cycles(8);
    fun_cov::report();
    missing = 0;
    foreach (require[i]) if (fun_cov::count(require[i]) == 0) begin
      error($sformatf("cover point %s not hit", require[i]));
      missing++;
    end
    $display("scoreboard: %0d cycles checked, %0d register reads checked, %0d fetches, %0d audits",
             env.board.checks, env.board.reads_checked, model.fetches, audit.audits);
    if (env.board.checks == 0) error("nothing was checked");
    if (fun_log::errors == 0) $display("TEST PASSED");
    else begin
      $display("%0d errors", fun_log::errors);
      $display("TEST FAILED");
    end
    $finish;
  endtask

  // RESET
  // Holds rst_ni low for some cycles and returns at the drive point of the
  // first cycle after the end of reset.
  task reset_dut(int low_cycles);
    apb.lock.get();
    #1;
    vif.rst_n = 1'b0;
    repeat (low_cycles) apb.drive_point();
    vif.rst_n = 1'b1;
    repeat (2) apb.drive_point();
    apb.idle_since = -1;
    audit.forget();
    apb.lock.put();
  endtask

  // TIME
  task cycles(int n);
    repeat (n) apb.drive_point();
  endtask

  // REGISTER ACCESS
  task write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF);
    apb.write(addr, data, strb);
  endtask

  task read(input bit [11:0] addr, output bit [31:0] data);
    apb.read(addr, data);
  endtask

  task read_any(bit [11:0] addr);
    bit [31:0] data;
    apb.read(addr, data);
  endtask

  // A write whose error response the test knows; the model checks it too.
  task write_check(bit [11:0] addr, bit [31:0] data, bit [3:0] strb, bit want_err);
    bit [31:0] unused;
    bit slverr;
    apb.transfer(1'b1, addr, data, strb, unused, slverr);
    if (slverr != want_err)
      error($sformatf("write 0x%03h data %08h strb %01h: pslverr %0d, expected %0d", addr, data,
                      strb, slverr, want_err));
  endtask

  task read_check(bit [11:0] addr, bit want_err);
    bit [31:0] data;
    bit slverr;
    apb.transfer(1'b0, addr, '0, 4'h0, data, slverr);
    if (slverr != want_err)
      error($sformatf("read 0x%03h: pslverr %0d, expected %0d", addr, slverr, want_err));
  endtask

  task command(int bit_index, bit [3:0] chans = 4'h0);
    write(RegCmd, (32'd1 << bit_index) | (32'(chans) << 8));
  endtask

  task arm();
    command(CmdArm);
  endtask

  task disarm();
    command(CmdDisarm);
  endtask

  task pulse(bit [3:0] chans);
    command(CmdPulse, chans);
  endtask

  task clear();
    command(CmdClear);
  endtask

  task read48(input bit [11:0] lo, output longint unsigned value);
    bit [31:0] low;
    bit [31:0] high;
    read(lo, low);
    read(lo + 12'h4, high);
    value = {high, low};
  endtask

  task read_status(output int state, output bit busy);
    bit [31:0] word;
    read(RegStatus, word);
    state = word[1:0];
    busy = word[3];
  endtask

  // CONFIGURATION
  function fun_setup_t default_setup();
    fun_setup_t s;
    s.fifo = 1'b0;
    s.stop_full = 1'b0;
    s.post = 0;
    for (int c = 0; c < Channels; c++) begin
      s.chan_in[c] = '0;
      s.chan_halt[c] = '0;
    end
    s.capture = '0;
    s.upward = '0;
    return s;
  endfunction

  // Random masks: every channel raised by some sources and halting some monitors.
  function void random_masks();
    for (int c = 0; c < Channels; c++) begin
      setup.chan_in[c] = 17'($urandom()) & {1'b1, all};
      setup.chan_halt[c] = 16'($urandom()) & all;
    end
    setup.capture = 4'($urandom());
    setup.upward = 4'($urandom());
  endfunction

  task configure();
    write(RegCtrl, {30'd0, setup.stop_full, setup.fifo});
    write(RegPostCount, 32'(setup.post));
    for (int c = 0; c < Channels; c++) begin
      write(RegChanIn + 12'(4 * c), 32'(setup.chan_in[c]));
      write(RegChanHalt + 12'(4 * c), 32'(setup.chan_halt[c]));
    end
    write(RegChanOut, {20'd0, setup.upward, 4'd0, setup.capture});
  endtask

  // STIMULUS KNOBS
  task sources_mode(fun_src_mode_e mode, bit [15:0] which = 16'hFFFF);
    foreach (env.sources[n]) if (which[n]) env.sources[n].mode = mode;
  endtask

  task sources_random();
    foreach (env.sources[n]) begin
      int pick;
      pick = $urandom_range(9);
      env.sources[n].mode = pick < 2 ? SrcIdle : pick < 5 ? SrcRandom : pick < 8 ? SrcBurst : SrcAlways;
      env.sources[n].valid_pct = $urandom_range(95, 5);
      env.sources[n].burst_min = $urandom_range(20, 1);
      env.sources[n].burst_max = env.sources[n].burst_min + $urandom_range(500);
      env.sources[n].gap_max = $urandom_range(80, 1);
    end
  endtask

  task triggers_on(bit on, int gap_min = 4, int gap_max = 200, bit [15:0] which = 16'hFFFF);
    foreach (env.triggers[n]) begin
      env.triggers[n].enable = on && which[n];
      env.triggers[n].gap_min = gap_min;
      env.triggers[n].gap_max = gap_max;
    end
  endtask

  // Stops the trigger drivers and waits until every event they made has
  // taken effect.
  task triggers_quiet();
    int waited;
    triggers_on(1'b0);
    waited = 0;
    forever begin
      bit quiet;
      quiet = 1'b1;
      foreach (env.triggers[n]) if (!env.triggers[n].idle()) quiet = 1'b0;
      if (quiet || ++waited > 1000) break;
      cycles(1);
    end
    cycles(Latency + 4);
  endtask

  // Raises the trigger of every input in which at the same drive point.
  task fire_together(bit [15:0] which);
    int waited;
    waited = 0;
    forever begin
      bit ready;
      ready = 1'b1;
      foreach (env.triggers[n]) if (which[n] && !env.triggers[n].idle()) ready = 1'b0;
      if (ready) break;
      cycles(1);
      if (++waited > 1000) begin
        error("triggers did not return to idle");
        return;
      end
    end
    foreach (env.triggers[n]) if (which[n]) env.triggers[n].requests++;
    cycles(1);
  endtask

  // STATE
  task wait_state(int want, int limit = 200000);
    int state;
    bit busy;
    int waited;
    waited = 0;
    do begin
      read_status(state, busy);
      if (state == want && !busy) break;
      cycles(4);
      waited += 8;
    end while (waited < limit);
    if (state != want || busy) error($sformatf("run state %0d, waited for %0d", state, want));
  endtask

  // FETCH AND READOUT
  task pop_entry(output fun_entry_t e, output bit refused);
    bit [31:0] word;
    bit slverr;
    bit [31:0] unused;
    fetch_lock.get();
    apb.transfer(1'b0, RegBufData0, '0, 4'h0, word, slverr);
    refused = slverr;
    e = '0;
    if (refused) begin
      fetch_lock.put();
      return;
    end
    e.rec[31:0] = word;
    read(RegBufData1, word);
    e.rec[63:32] = word;
    read(RegBufData2, word);
    e.rec[95:64] = word;
    read(RegBufData3, word);
    e.rec[127:96] = word;
    read(RegBufTag, word);
    e.tag = word[15:0];
    fetch_lock.put();
  endtask

  // Reads a stopped circular capture from its oldest entry.
  task read_circular(output bit complete);
    bit [31:0] status;
    bit [31:0] wrptr;
    int count;
    fun_entry_t e;
    bit refused;
    read(RegStatus, status);
    read(RegBufWrptr, wrptr);
    complete = !status[2];
    count = status[2] ? entries : int'(wrptr);
    write(RegBufRdptr, status[2] ? wrptr : 32'd0);
    for (int i = 0; i < count; i++) begin
      pop_entry(e, refused);
      if (refused) begin
        error($sformatf("fetch %0d of %0d refused", i, count));
        break;
      end
      audit.add(e);
    end
    pop_entry(e, refused);
    if (!status[2] && !refused) error("fetch past BUF_WRPTR was not refused");
  endtask

  task drain_fifo();
    fun_entry_t e;
    bit refused;
    int count;
    count = 0;
    forever begin
      pop_entry(e, refused);
      if (refused) break;
      audit.add(e);
      if (++count > entries) begin
        error("FIFO still not empty after Entries pops");
        break;
      end
    end
  endtask

  // BACKGROUND THREADS
  task popper();
    fun_entry_t e;
    bit refused;
    forever begin
      if (!popping) begin
        cycles(1);
        continue;
      end
      pop_entry(e, refused);
      if (!popping && refused) continue;
      if (refused) pops_refused++;
      else begin
        audit.add(e);
        pops++;
      end
      if (pop_gap_max > 0) cycles($urandom_range(pop_gap_max));
    end
  endtask

  task poller();
    bit [11:0] addr;
    bit [11:0] pick[$];
    pick = '{RegStatus, RegIrqStatus, RegTrigEntry, RegBufWrptr, RegBufRdptr, RegBufLevel,
             RegEntryCountLo, RegEntryCountHi, RegTimestampLo, RegTimestampHi, RegTrigMerged,
             RegTrigRecLost, RegEventsHalt, RegEventsPulse, RegInputEn, RegCtrl, RegBufTag};
    forever begin
      if (!poll_regs) begin
        cycles(1);
        continue;
      end
      if ($urandom_range(2) == 0) begin
        int n;
        n = $urandom_range(inputs - 1);
        addr = $urandom_range(1) ? RegTaken + 12'(8 * n) : RegEvents + 12'(4 * n);
      end else addr = pick[$urandom_range(pick.size() - 1)];
      read_any(addr);
      cycles($urandom_range(30));
    end
  endtask

  // CAPTURE
  task read_counts(output bit [47:0] taken[MaxInputs], output bit [31:0] lost);
    longint unsigned value;
    for (int n = 0; n < MaxInputs; n++) taken[n] = '0;
    for (int n = 0; n < inputs; n++) begin
      read48(RegTaken + 12'(8 * n), value);
      taken[n] = 48'(value);
    end
    read(RegTrigRecLost, lost);
  endtask

  // Writes the setup, reads the counters, arms and starts the audit.
  task capture_start(bit write_setup = 1'b1);
    bit [47:0] taken[MaxInputs];
    bit [31:0] lost;
    if (write_setup) configure();
    read_counts(taken, lost);
    arm();
    if (apb.last_slverr) error("ARM refused");
    arm_edge = apb.last_edge;
    audit.begin_capture(arm_edge, taken, lost);
    popping = pop_in_capture && model.fifo;
  endtask

  // Stops the background APB traffic, for sequences timed to the edge.
  task quiet_apb();
    popping = 1'b0;
    poll_regs = 1'b0;
    fetch_lock.get();
    fetch_lock.put();
  endtask

  // Waits for the stop, reads out what the FIFO popper left or the whole
  // circular buffer, and audits the capture.
  task capture_end(int want_reason = -1);
    bit [47:0] taken[MaxInputs];
    bit [31:0] lost;
    longint unsigned count;
    bit complete;
    wait_state(StStopped);
    popping = 1'b0;
    cycles(4);
    read_counts(taken, lost);
    read48(RegEntryCountLo, count);
    if (model.fifo) begin
      drain_fifo();
      complete = 1'b1;
    end else begin
      read_circular(complete);
      // filled exactly once: wrapped, and read whole
      if (count == longint'(entries)) complete = 1'b1;
    end
    audit.end_capture(complete, taken, lost, count, want_reason);
  endtask

  task stop_capture();
    int state;
    bit busy;
    read_status(state, busy);
    if (state == StArmed || state == StPost) disarm();
  endtask
endclass
