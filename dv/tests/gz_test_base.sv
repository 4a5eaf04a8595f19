// Base test: register access, run control and table checks.
class gz_test extends gz_fields;
  string name;
  virtual gz_bus_if vif;
  gz_env env;
  gz_model model;
  gz_scoreboard sb;
  int last_table = -1;
  int tbl_latency_max;
  int arms;
  bit stream_used;  // the test enables the writer for the record stream

  function new(string name, virtual gz_bus_if vif, longint default_cycles);
    longint max_cycles;
    this.name = name;
    this.vif  = vif;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = default_cycles;
    env = new(vif, max_cycles);
    model = env.model;
    sb = env.sb;
  endfunction

  virtual task body();
  endtask

  task run();
    $display("test %s", name);
    env.start();
    body();
    finish();
  endtask

  function void error(string msg);
    gz_errors::report({name, ": ", msg});
  endfunction

  // REGISTER ACCESS
  task write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF);
    bit slverr;
    env.apb.write(addr, data, strb, slverr);
  endtask

  task read(input bit [11:0] addr, output bit [31:0] data);
    bit slverr;
    env.apb.read(addr, data, slverr);
  endtask

  task read_check(bit [11:0] addr);
    bit [31:0] data;
    read(addr, data);
    sb.check_reg(addr, data);
  endtask

  task command(int bit_index);
    write(RegCmd, 32'd1 << bit_index);
  endtask

  task cycles(int n);
    repeat (n) env.apb.drive_point();
  endtask

  // CONFIGURATION
  task configure();
    gz_cfg cfg;
    cfg = env.cfg;
    write(RegLaneSelLo, cfg.lane_sel_word(0));
    write(RegLaneSelHi, cfg.lane_sel_word(1));
    write(RegVecMaskLo, cfg.vec_mask[31:0]);
    write(RegVecMaskHi, cfg.vec_mask[63:32]);
    write(RegIdleValueLo, cfg.idle_value[31:0]);
    write(RegIdleValueHi, cfg.idle_value[63:32]);
    write(RegIdleCareLo, cfg.idle_care[31:0]);
    write(RegIdleCareHi, cfg.idle_care[63:32]);
    write(RegIdleCfg, cfg.idle_cfg);
    write(RegCompCfg, cfg.comp_cfg);
    write(RegTrigEnable, cfg.trig_enable);
    write(RegEvtEnable, cfg.evt_enable);
    write(RegIrqEnable, cfg.irq_enable);
  endtask

  // RUN CONTROL
  task arm();
    command(CmdArm);
    arms++;
  endtask

  task wait_not_draining();
    bit [31:0] status;
    int polls;
    polls = 0;
    do begin
      read(RegStatus, status);
      polls++;
      if (polls > 2000) begin
        error("STATUS.state still DRAINING after 2000 polls");
        break;
      end
    end while (status[1:0] == RunDraining);
    model.drain_done();
  endtask

  task disarm();
    command(CmdDisarm);
    wait_not_draining();
  endtask

  task halt();
    env.halt.pulse(1);
    wait_not_draining();
  endtask

  task clear();
    command(CmdClear);
  endtask

  function void push_vec(bit [63:0] vec);
    env.bus.push(env.cfg.bus_for(vec));
  endfunction

  function void push_stim(gz_stim stim, int n);
    for (int i = 0; i < n; i++) push_vec(stim.next());
  endfunction

  // Samples are taken only after the bus queue is drained, so every sample
  // is pushed before the call.
  task run_samples();
    env.bus.wait_empty();
  endtask

  // TABLE ACCESS
  task wait_table(output bit [31:0] status, input longint start_edge);
    int polls;
    polls = 0;
    forever begin
      read(RegTblStatus, status);
      polls++;
      if (!status[0] && (status[1] || status[2])) break;
      if (polls > 64) begin
        error($sformatf("TBL_STATUS 0x%08h: request not done after 64 polls", status));
        break;
      end
    end
    if (int'(vif.edges - start_edge) > tbl_latency_max)
      tbl_latency_max = int'(vif.edges - start_edge);
  endtask

  task table_read(input int table_id, input int index, output bit [31:0] data[8],
                  output bit [31:0] status);
    longint start_edge;
    if (table_id != last_table) write(RegTblCtrl, 32'(table_id));
    last_table = table_id;
    write(RegTblIndex, 32'(index));
    command(CmdTblRead);
    start_edge = vif.edges;
    wait_table(status, start_edge);
    for (int i = 0; i < 8; i++) read(RegTblData0 + 12'(4 * i), data[i]);
  endtask

  task check_state(int index);
    bit [31:0] data[8];
    bit [31:0] status;
    table_read(TableState, index, data, status);
    if (status[2]) error($sformatf("state read %0d: TBL_STATUS 0x%08h has error", index, status));
    sb.check_state_entry(index, data);
  endtask

  task check_trans(int index);
    bit [31:0] data[8];
    bit [31:0] status;
    table_read(TableTrans, index, data, status);
    if (status[2])
      error($sformatf("transition read %0d: TBL_STATUS 0x%08h has error", index, status));
    sb.check_trans_entry(index, data);
  endtask

  // Every entry when all is set, else the valid ones and some empty ones.
  task check_tables(bit all);
    bit [63:0] vec;
    bit [47:0] count;
    bit [10:0] from_id;
    bit [10:0] to_id;
    bit forbidden;
    bit required;
    int checked;
    checked = 0;
    for (int i = 0; i < DictEntries; i++) begin
      if (all || model.get_state(i, vec, count) || $urandom_range(63) == 0) begin
        check_state(i);
        checked++;
      end
    end
    check_state(OverflowId);
    for (int i = 0; i < TransEntries; i++) begin
      if (all || model.get_trans(
              i, from_id, to_id, forbidden, required, count
          ) || $urandom_range(
              255
          ) == 0) begin
        check_trans(i);
        checked++;
      end
    end
    $display("checked %0d table entries", checked);
  endtask

  // EVENTS
  task pop_events();
    bit [31:0] status;
    bit [127:0] record;
    int popped;
    popped = 0;
    read(RegEvtStatus, status);
    while (status[14:8] != 0) begin
      command(CmdEvtPop);
      cycles(1);
      read(RegEvtStatus, status);
      if (!status[0]) begin
        cycles(2);
        read(RegEvtStatus, status);
      end
      if (!status[0]) error($sformatf("EVT_STATUS 0x%08h: no data after EVT_POP", status));
      for (int i = 0; i < 4; i++) read(RegEvtData0 + 12'(4 * i), record[32*i+:32]);
      sb.check_event(record);
      popped++;
      if (popped > 64) begin
        error("more than 64 records popped");
        break;
      end
    end
    sb.check_events_drained();
    $display("popped %0d event records", popped);
  endtask

  // COUNTERS AND STATUS
  task check_counters();
    bit [11:0] pairs[$] = '{RegSamplesLo, RegUnarmedLo, RegStateOvfLo, RegTransOvfLo};
    bit [11:0] words[$] = '{
        RegStatus,
        RegIrqStatus,
        RegIrqEnable,
        RegError,
        RegStatesUsed,
        RegTransUsed,
        RegTrigMerged,
        RegEvtDrops,
        RegEvtStatus,
        RegLaneSelLo,
        RegLaneSelHi,
        RegVecMaskLo,
        RegVecMaskHi,
        RegIdleCfg,
        RegCompCfg,
        RegTrigEnable,
        RegEvtEnable
    };
    foreach (pairs[i]) begin
      read_check(pairs[i]);
      read_check(pairs[i] + 12'h4);
    end
    foreach (words[i]) read_check(words[i]);
  endtask

  task finish();
    if (!stream_used && env.sink.presented != 0)
      error($sformatf("rec_valid_o high on %0d edges, %0d beats, with the destination memory",
                      env.sink.presented, env.sink.beats.size()));
    sb.check_invariants();
    sb.report();
    $display("APB: %0d transfers, at most %0d wait states", env.apb.transfers,
             env.apb.wait_states_max);
    $display("triggers checked: %0d", env.mon.triggers_checked);
    $display("TRACE_STATUS: %0d reads compared, full compared on %0d", model.trace_status_reads,
             model.trace_full_compared);
    $display("IRQ_STATUS.trace_wmark: %0d reads compared, %0d of them set", model.wmark_reads,
             model.wmark_set_reads);
    if (env.errors() == 0) $display("TEST PASSED");
    else begin
      $display("%0d scoreboard and %0d environment errors", sb.errors, gz_errors::count);
      $display("TEST FAILED");
    end
    $finish;
  endtask
endclass
