// Directed tests of the cases found by the protocol models.
typedef struct {
  longint at;  // edge number
  int channel;  // 0 rsp0, 1 rsp1, 2 request
  int id;
  bit [1:0] kind;
} lat_hs_log_t;

typedef struct {
  longint at;  // edge number
  lat_record_t r;
} lat_rec_log_t;

class lat_test_model extends lat_test;
  // what the pins showed, by edge number
  lat_hs_log_t handshakes[$];
  lat_rec_log_t records[$];
  longint trig_rises[$];  // edge at which trig_o went high
  longint ts_offset;      // edge number minus timestamp
  localparam longint Pass = TbSlots;
  lat_record_t no_records[$];

  function new(string name, virtual gz_lat_if vif);
    super.new(name, vif);
  endfunction

  // PIN WATCHER
  task watch();
    bit trig_before;
    trig_before = 1'b0;
    forever begin
      env.apb.sample_point();
      if (!vif.s_rst_n) begin
        trig_before = 1'b0;
        continue;
      end
      if (vif.s_rsp0_valid && vif.s_rsp0_ready)
        handshakes.push_back('{vif.edges, 0, int'(vif.s_rsp0_id) % TbIds, vif.s_rsp0_kind});
      if (vif.s_rsp1_valid && vif.s_rsp1_ready)
        handshakes.push_back('{vif.edges, 1, int'(vif.s_rsp1_id) % TbIds, vif.s_rsp1_kind});
      if (vif.s_req_valid && vif.s_req_ready)
        handshakes.push_back('{vif.edges, 2, int'(vif.s_req_id) % TbIds, 2'd0});
      if (vif.s_rec_valid && vif.s_rec_ready) records.push_back('{vif.edges, vif.s_rec_data});
      // s_trig holds the cycle that ends with this edge, so it rose one edge earlier
      if (vif.s_trig && !trig_before) trig_rises.push_back(vif.edges - 1);
      trig_before = vif.s_trig;
    end
  endtask

  // TIME
  // A read's data is the cycle that ends with its completion edge.
  task sync_time();
    bit [31:0] lo;
    read(RegTimestampLo, lo);
    ts_offset = vif.edges - longint'(lo);
  endtask

  function longint ts_of(longint at);
    return at - ts_offset;
  endfunction

  function longint last_request(int id);
    for (int i = handshakes.size() - 1; i >= 0; i--)
      if (handshakes[i].channel == 2 && handshakes[i].id == id) return handshakes[i].at;
    error($sformatf("no request of ID %0d seen", id));
    return -1;
  endfunction

  function longint last_response(int channel, int id);
    for (int i = handshakes.size() - 1; i >= 0; i--)
      if (handshakes[i].channel == channel && handshakes[i].id == id) return handshakes[i].at;
    error($sformatf("no response of ID %0d seen on rsp%0d", id, channel));
    return -1;
  endfunction

  // SCRIPTED CYCLES
  // Starts the cycles at a sample point, so the first one is the handshake
  // of the next edge; returns that edge.
  task play(lat_cycle_t items[$], output longint first_edge);
    while (port.script.size() != 0) cycles(1);
    env.apb.sample_point();
    first_edge = vif.edges + 1;
    foreach (items[i]) push(items[i]);
    run_script();
  endtask

  function lat_cycle_t req_cycle(int id, int opcode, bit [63:0] addr = '0);
    lat_cycle_t c;
    c = idle_cycle();
    set_req(c, id, opcode, addr);
    return c;
  endfunction

  function lat_cycle_t rsp_cycle(int ch, int id, bit [1:0] kind);
    lat_cycle_t c;
    c = idle_cycle();
    set_rsp(c, ch, id, kind);
    return c;
  endfunction

  function void idles(ref lat_cycle_t items[$], input longint n);
    for (longint i = 0; i < n; i++) items.push_back(idle_cycle());
  endfunction

  // EXPLICIT CHECKS
  task expect_word(bit [11:0] addr, bit [31:0] want, string what);
    bit [31:0] got;
    read(addr, got);
    if (got != want) error($sformatf("%s: read 0x%0h, expected 0x%0h", what, got, want));
  endtask

  function lat_record_t record(int channel, bit [6:0] sources, int opcode, int cls, int slot,
                               int id, longint at, bit [31:0] value);
    lat_record_t r;
    r.channel = 2'(channel);
    r.sources = sources[5:0];
    r.opcode = 7'(opcode);
    r.cls = 3'(cls);
    r.slot = 10'(slot);
    r.id = 12'(id);
    r.ts = 56'(ts_of(at));
    r.value = value;
    return r;
  endfunction

  // Records seen since index from, in order, against the list given.
  function void expect_records(int from, lat_record_t want[$], string what);
    int n;
    n = records.size() - from;
    if (n != want.size()) error($sformatf("%s: %0d records, expected %0d", what, n, want.size()));
    for (int i = 0; i < n && i < want.size(); i++) begin
      if (records[from+i].r != want[i]) begin
        error($sformatf("%s: record %0d differs", what, i));
        model.decode_diff(records[from+i].r, want[i]);
      end
    end
  endfunction

  function void expect_rise(int from, longint at, string what);
    int n;
    n = 0;
    for (int i = from; i < trig_rises.size(); i++) begin
      n++;
      if (trig_rises[i] != at)
        error($sformatf("%s: trig_o rose at edge %0d, expected %0d", what, trig_rises[i], at));
    end
    if (n != 1) error($sformatf("%s: trig_o rose %0d times, expected once", what, n));
  endfunction

  function int class_of(int opcode);
    return int'(cfg.class_map[opcode]);
  endfunction

  // SLOT READS
  // Polls SLOT_STATUS after a command at edge cmd_edge; done must be set
  // within Slots + 8 edges. Returns the five result words.
  task slot_result(longint cmd_edge, output bit [31:0] w[5], output longint done_edge,
                   output bit ok);
    bit [31:0] status;
    ok = 1'b0;
    done_edge = -1;
    forever begin
      read(RegSlotStatus, status);
      if (status[1:0] == 2'b10) begin
        ok = 1'b1;
        done_edge = vif.edges;
        break;
      end
      if (status[1:0] != 2'b01) begin
        error($sformatf("SLOT_STATUS 0x%08h after SLOT_READ", status));
        break;
      end
      if (vif.edges > cmd_edge + Pass + 8) begin
        error($sformatf("slot read busy %0d edges after its command", vif.edges - cmd_edge));
        break;
      end
    end
    read(RegSlotInfo, w[0]);
    read(RegSlotStart, w[1]);
    read(RegSlotAge, w[2]);
    read(RegSlotAddrLo, w[3]);
    read(RegSlotAddrHi, w[4]);
    if (ok) model.check_slot_read(w[0], w[1], w[2], w[3], w[4]);
  endtask

  task slot_read_now(int index, output bit [31:0] w[5], output longint cmd_edge,
                     output longint done_edge, output bit ok);
    write(RegSlotIndex, 32'(index));
    command(CmdSlotRead);
    cmd_edge = vif.edges;
    slot_result(cmd_edge, w, done_edge, ok);
  endtask

  // A SLOT_READ whose write completes at edge cmd_edge, with a request at edge
  // cmd_edge + offset, offset -4 to 0. The test drives both buses itself, so the two edges
  // cannot slip against each other.
  task slot_read_at(longint cmd_edge, int offset, lat_req_item_t req);
    lat_req_item_t none;
    lat_rsp_item_t quiet;
    while (port.script.size() != 0) cycles(1);
    env.apb.lock.get();
    port.passive = 1'b1;
    none = req;
    none.valid = 1'b0;
    quiet.valid = 1'b0;
    quiet.ready = 1'b1;
    quiet.id = '0;
    quiet.kind = '0;
    if (vif.edges > cmd_edge - 6) error("slot_read_at: command edge too close");
    while (vif.edges < cmd_edge - 5) env.apb.drive_point();
    for (longint e = cmd_edge - 5; e <= cmd_edge; e++) begin
      // values for edge e + 1
      port.drive_req((e + 1 == cmd_edge + longint'(offset)) ? req : none);
      port.drive_rsp(0, quiet);
      port.drive_rsp(1, quiet);
      vif.psel = (e + 1 == cmd_edge - 1) || (e + 1 == cmd_edge);
      vif.penable = (e + 1 == cmd_edge);
      vif.pwrite = 1'b1;
      vif.paddr = RegCmd;
      vif.pwdata = 32'd1 << CmdSlotRead;
      vif.pstrb = 4'hF;
      if (e == cmd_edge && !vif.s_pready) error("SLOT_READ write not completed at its edge");
      if (e < cmd_edge) env.apb.drive_point();
    end
    port.passive = 1'b0;
    env.apb.idle_since = $time;
    env.apb.lock.put();
  endtask

  // PROGRESS WITH FINAL
  // rsp0 DONE and rsp1 PROGRESS to one ID at one edge, 4 edges after the
  // request: the PROGRESS finds no slot.
  task progress_with_final_once(bit in_window);
    lat_cycle_t items[$];
    lat_cycle_t c;
    longint e;
    int rec_from;
    int rise_from;
    settle = in_window ? 16'hFFFF : 16'd0;
    cfg.trig_en = 7'(1 << SrcOrphan);
    configure();
    arm();
    sync_time();
    rec_from = records.size();
    rise_from = trig_rises.size();
    items.push_back(req_cycle(3, 0));
    idles(items, 3);
    c = idle_cycle();
    set_rsp(c, 0, 3, KindDone);
    set_rsp(c, 1, 3, KindProgress);
    items.push_back(c);
    play(items, e);
    quiesce();
    if (last_response(1, 3) != e + 4) error("rsp1 PROGRESS not at e + 4");
    expect_word(stats_addr(0, StComplLo), 1, "class 0 COMPL");
    expect_word(stats_addr(Classes, StComplLo), 1, "total COMPL");
    expect_word(stats_addr(0, StLatMin), 4, "class 0 LAT_MIN");
    expect_word(stats_addr(0, StLatMax), 4, "class 0 LAT_MAX");
    expect_word(stats_addr(0, StLatSumLo), 4, "class 0 LAT_SUM");
    expect_word(stats_addr(Classes, StOutstanding), 0, "total OUTSTANDING");
    if (in_window) begin
      expect_word(RegStale, 1, "STALE in the settle window");
      expect_word(RegOrphans, 0, "ORPHANS in the settle window");
      expect_records(rec_from, no_records, "PROGRESS in the settle window");
      if (trig_rises.size() != rise_from) error("trig_o rose for a stale response");
    end else begin
      bit [31:0] irq;
      expect_word(RegStale, 0, "STALE after the settle window");
      expect_word(RegOrphans, 1, "ORPHANS after the settle window");
      expect_records(rec_from, '{record(ChRsp1, 7'(1 << SrcOrphan), 0, 0, 0, 3, e + 4, 0)},
                     "PROGRESS after the final");
      expect_rise(rise_from, e + 12, "orphan PROGRESS");
      read(RegIrqStatus, irq);
      if (!irq[SrcOrphan]) error("IRQ_STATUS.orphan clear");
    end
  endtask

  task progress_with_final();
    require = '{"rsp_orphan", "rsp_stale"};
    fork
      watch();
    join_none
    progress_with_final_once(1'b0);
    checkpoint();
    reset_dut(4);
    progress_with_final_once(1'b1);
    checkpoint();
  endtask

  // SCANNER AT THE PAYLOAD WRITE
  // X times out once and retires; Y takes its slot at every phase of the
  // scanner's pass and completes 10 cycles later.
  task scan_write_edge();
    int x_id;
    int y_id;
    int rec_from;
    int timeouts_seen;
    bit phase_hit[int];
    require = '{"timeout_record"};
    x_id = 1;
    y_id = 2;
    cfg.class_map[1] = 3'd1;
    cfg.timeout[0] = 32'd16;
    cfg.timeout[1] = 32'd16;
    cfg.trig_en = '0;
    settle = 16'd0;
    configure();
    arm();
    sync_time();
    timeouts_seen = 0;
    fork
      watch();
    join_none
    for (int k = 0; k < TbSlots; k++) begin
      lat_cycle_t items[$];
      longint e0;
      longint t_edge;
      longint r;
      longint y_edge;
      longint unused;
      int found;
      rec_from = records.size();
      items.push_back(req_cycle(x_id, 1));
      play(items, e0);

      // X's timeout record gives the scanner's phase of slot 0
      found = -1;
      while (found < 0 && vif.edges < e0 + 16 + Pass + 8 + 40) begin
        cycles(1);
        for (int i = rec_from; i < records.size(); i++)
          if (records[i].r.channel == 2'(ChScan)) found = i;
      end
      if (found < 0) begin
        error($sformatf("k %0d: no timeout record for X", k));
        continue;
      end
      timeouts_seen++;
      if (records[found].r.id != 12'(x_id) || records[found].r.slot != 0)
        error($sformatf("k %0d: timeout record for ID %0d slot %0d", k, records[found].r.id,
                        records[found].r.slot));
      t_edge = longint'(records[found].r.ts) + ts_offset;

      // DONE X at a fixed phase r, then Y at r + 1 + k
      r = t_edge + 32;
      while (r < vif.edges + 4) r += Pass;
      items.delete();
      idles(items, r - (vif.edges + 2));
      items.push_back(rsp_cycle(0, x_id, KindDone));
      idles(items, longint'(k));
      items.push_back(req_cycle(y_id, 0));
      idles(items, 9);
      items.push_back(rsp_cycle(0, y_id, KindDone));
      idles(items, 40);
      play(items, unused);
      if (last_response(0, x_id) != r) error($sformatf("k %0d: DONE X at edge %0d, not %0d", k,
                                                       last_response(0, x_id), r));
      y_edge = last_request(y_id);
      if (y_edge != r + 1 + longint'(k)) error($sformatf("k %0d: Y at edge %0d, not %0d", k, y_edge, r + 1 + longint'(k)));
      if (last_response(0, y_id) != y_edge + 10) error($sformatf("k %0d: DONE Y not 10 edges after Y", k));
      phase_hit[int'((y_edge - t_edge) % Pass)] = 1'b1;

      // one scanner record in the pass, X's own
      for (int i = rec_from; i < records.size(); i++)
        if (records[i].r.channel == 2'(ChScan) && i != found)
          error($sformatf("k %0d: extra timeout record for ID %0d slot %0d age %0d", k,
                          records[i].r.id, records[i].r.slot, records[i].r.value));
      expect_word(stats_addr(0, StLatMax), 10, $sformatf("k %0d: Y's LAT_MAX", k));
      expect_word(stats_addr(0, StLatMin), 10, $sformatf("k %0d: Y's LAT_MIN", k));
    end
    if (phase_hit.size() != TbSlots)
      error($sformatf("Y met %0d of %0d scanner phases", phase_hit.size(), TbSlots));
    quiesce();
    expect_word(RegTimeouts, 32'(timeouts_seen), "TIMEOUTS");
    expect_word(stats_addr(0, StComplLo), TbSlots, "class 0 COMPL");
    expect_word(stats_addr(0, StLatSumLo), 10 * TbSlots, "class 0 LAT_SUM");
    expect_word(stats_addr(1, StComplLo), TbSlots, "class 1 COMPL");
    if (timeouts_seen != TbSlots) error($sformatf("%0d timeouts of X, expected %0d", timeouts_seen, TbSlots));
    checkpoint();
  endtask

  // SLOT READ AT THE COMMAND EDGE
  // Slot 0 holds X; a duplicate of X with another opcode and address lands 4
  // to 0 edges before the SLOT_READ command edge, at every scanner phase.
  task slot_read_command_edge();
    bit [63:0] addr_x;
    bit [63:0] addr_y;
    int op_x;
    int op_y;
    int changed[5];
    int runs[5];
    longint base;
    bit held;
    bit [31:0] w[5];
    require = '{"slot_read_changed", "req_takeover"};
    op_x = 3;
    op_y = 5;
    addr_x = 64'h1_0000_1111 & ((64'd1 << TbAddrW) - 1);
    addr_y = 64'h2_2222_0000 & ((64'd1 << TbAddrW) - 1);
    cfg.class_map[op_x] = 3'd3;
    cfg.class_map[op_y] = 3'd5;
    cfg.trig_en = '0;
    configure();
    arm();
    sync_time();
    write(RegSlotIndex, 0);
    fork
      watch();
    join_none
    base = vif.edges;
    held = 1'b0;
    foreach (changed[i]) begin
      changed[i] = 0;
      runs[i] = 0;
    end
    for (int offset = -4; offset <= 0; offset++) begin
      for (int phase = 0; phase < TbSlots; phase++) begin
        lat_cycle_t items[$];
        lat_req_item_t dup;
        longint e0;
        longint cmd_edge;
        longint done_edge;
        longint x_start;
        longint y_start;
        bit ok;
        bit [31:0] info;

        // X alone in slot 0
        if (held) items.push_back(rsp_cycle(0, 1, KindDone));
        held = 1'b1;
        items.push_back(req_cycle(1, op_x, addr_x));
        idles(items, 2);
        play(items, e0);
        x_start = ts_of(last_request(1));

        cmd_edge = vif.edges + 12;
        while ((cmd_edge - base) % Pass != longint'(phase)) cmd_edge++;
        dup.valid = 1'b1;
        dup.ready = 1'b1;
        dup.id = 12'd1;
        dup.opcode = 7'(op_y);
        dup.addr = addr_y;
        slot_read_at(cmd_edge, offset, dup);
        slot_result(cmd_edge, w, done_edge, ok);
        y_start = ts_of(last_request(1));
        if (y_start != ts_of(cmd_edge + longint'(offset)))
          error($sformatf("duplicate at ts %0d, expected %0d", y_start, ts_of(cmd_edge + longint'(offset))));
        if (!ok) continue;
        runs[offset+4]++;
        info = w[0];
        if (!info[0]) error($sformatf("offset %0d phase %0d: slot 0 read as empty", offset, phase));
        if (info[3]) changed[offset+4]++;
        else begin
          bit is_x;
          bit is_y;
          longint compare;
          is_x = info[27:16] == 12'd1 && info[14:8] == 7'(op_x) && info[6:4] == 3'(class_of(op_x)) &&
                 w[1] == 32'(x_start) && {w[4], w[3]} == addr_x;
          is_y = info[27:16] == 12'd1 && info[14:8] == 7'(op_y) && info[6:4] == 3'(class_of(op_y)) &&
                 w[1] == 32'(y_start) && {w[4], w[3]} == addr_y;
          compare = longint'(w[1]) + longint'(w[2]);
          // the duplicate's handshake edge comes before the command edge
          if (offset < 0 && is_x)
            error($sformatf("offset %0d phase %0d: changed clear and the result is X, replaced before the command",
                            offset, phase));
          if (!is_x && !is_y)
            error($sformatf("offset %0d phase %0d: changed clear, info %08h start %0d addr %08h_%08h belong to neither X (start %0d) nor its duplicate (start %0d)",
                            offset, phase, info, w[1], w[4], w[3], x_start, y_start));
          if (info[2:1] != 2'b00) error($sformatf("offset %0d phase %0d: reported or old set", offset, phase));
          if (compare < ts_of(cmd_edge) || compare > ts_of(done_edge))
            error($sformatf("offset %0d phase %0d: start + age %0d outside the read, ts %0d to %0d",
                            offset, phase, compare, ts_of(cmd_edge), ts_of(done_edge)));
        end
      end
    end
    for (int i = 0; i < 5; i++)
      $display("duplicate at c%0d: changed set in %0d of %0d slot reads", i - 4, changed[i], runs[i]);
    checkpoint();
  endtask

  // UNTRACKED BACK TO BACK
  // A full table; one ID requested at two edges in a row, then its final.
  task untracked_back_to_back();
    lat_cycle_t items[$];
    longint e;
    int x;
    int y;
    int rec_from;
    int op;
    require = '{"req_full", "req_full_duplicate", "rsp_unmatched"};
    if (TbIds <= TbSlots) begin
      error("needs a build with more IDs than slots");
      return;
    end
    op = 2;
    cfg.class_map[op] = 3'd2;
    cfg.trig_en = '0;
    settle = 16'd0;
    configure();
    arm();
    sync_time();
    fork
      watch();
    join_none
    for (int i = 0; i < TbSlots; i++) items.push_back(req_cycle(i, 0));
    play(items, e);
    cycles(12);
    clear();
    x = TbSlots + 36;
    y = TbSlots + 37;

    // X at e and e + 1, DONE X at e + 2
    rec_from = records.size();
    items.delete();
    items.push_back(req_cycle(x, op));
    items.push_back(req_cycle(x, op));
    items.push_back(rsp_cycle(0, x, KindDone));
    play(items, e);
    quiesce();
    expect_word(RegUntracked, 2, "UNTRACKED");
    expect_word(RegDuplicates, 1, "DUPLICATES");
    expect_word(stats_addr(Classes, StAbandoned), 1, "total ABANDONED");
    expect_word(stats_addr(op, StAbandoned), 0, "ABANDONED of the class");
    expect_word(RegUnmatched, 1, "UNMATCHED");
    expect_word(RegOrphans, 0, "ORPHANS");
    expect_word(RegStale, 0, "STALE");
    expect_word(stats_addr(Classes, StOutstanding), TbSlots, "total OUTSTANDING");
    expect_records(rec_from, '{record(ChReq, 7'(1 << SrcFull), op, 2, 0, x, e, 0),
                               record(ChReq, 7'((1 << SrcFull) | (1 << SrcDuplicate)), op, 2, 0, x,
                                      e + 1, 0)},
                   "X twice on a full table");

    // Y at e, DONE Y at e + 1
    rec_from = records.size();
    items.delete();
    items.push_back(req_cycle(y, op));
    items.push_back(rsp_cycle(0, y, KindDone));
    play(items, e);
    quiesce();
    expect_word(RegUntracked, 3, "UNTRACKED after Y");
    expect_word(RegUnmatched, 2, "UNMATCHED after Y");
    expect_word(RegOrphans, 0, "ORPHANS after Y");
    expect_word(RegDuplicates, 1, "DUPLICATES after Y");
    expect_records(rec_from, '{record(ChReq, 7'(1 << SrcFull), op, 2, 0, y, e, 0)},
                   "Y then its final");
    checkpoint();
  endtask

  // RESPONSE NEXT CYCLE
  task response_next_cycle();
    lat_cycle_t items[$];
    lat_cycle_t c;
    longint e;
    int rec_from;
    int rise_from;
    require = '{"rsp_next_cycle", "rsp_double_final"};
    cfg.trig_en = 7'(1 << SrcOrphan);
    settle = 16'd0;
    configure();
    arm();
    sync_time();
    fork
      watch();
    join_none

    // finals on both channels one edge after the request
    rec_from = records.size();
    rise_from = trig_rises.size();
    items.push_back(req_cycle(1, 0));
    c = idle_cycle();
    set_rsp(c, 0, 1, KindDone);
    set_rsp(c, 1, 1, KindDone);
    items.push_back(c);
    play(items, e);
    quiesce();
    expect_word(stats_addr(Classes, StComplLo), 1, "COMPL");
    expect_word(stats_addr(Classes, StLatMin), 1, "LAT_MIN");
    expect_word(stats_addr(Classes, StLatMax), 1, "LAT_MAX");
    expect_word(stats_addr(Classes, StLatSumLo), 1, "LAT_SUM");
    expect_word(RegOrphans, 1, "ORPHANS");
    expect_records(rec_from, '{record(ChRsp1, 7'(1 << SrcOrphan), 0, 0, 0, 1, e + 1, 0)},
                   "finals on both channels");
    expect_rise(rise_from, e + 9, "orphan on rsp1");

    // a final on rsp1 alone, one edge after the request
    rec_from = records.size();
    items.delete();
    items.push_back(req_cycle(2, 0));
    items.push_back(rsp_cycle(1, 2, KindDone));
    play(items, e);
    quiesce();
    expect_word(stats_addr(Classes, StComplLo), 2, "COMPL after rsp1");
    expect_word(stats_addr(Classes, StLatMax), 1, "LAT_MAX after rsp1");
    expect_word(RegOrphans, 1, "ORPHANS after rsp1");
    expect_records(rec_from, no_records, "final on rsp1");
    checkpoint();
  endtask

  // REUSE AT THE SAME EDGE
  // A full table; a final on ID a and a request on a new ID b at one edge,
  // then b's own final d edges later.
  task reuse_same_edge();
    lat_cycle_t items[$];
    lat_cycle_t c;
    longint e;
    int a_ids[$] = '{5, 0, 63, 17, 40, 9, 33, 22, 51, 1};
    int gaps[$]  = '{1, 2, 3, 4, 5, 6, 8, 12, 1, 2};
    int b;
    int lat_sum;
    lat_record_t want[$];
    require = '{"req_full_same_edge_free", "rsp_next_cycle"};
    if (TbIds <= TbSlots) begin
      error("needs a build with more IDs than slots");
      return;
    end
    cfg.class_map[1] = 3'd1;
    cfg.slow[0] = '0;
    cfg.slow[1] = '0;
    cfg.limit[1] = 11'd0;
    cfg.trig_en = '0;
    configure();
    arm();
    sync_time();
    fork
      watch();
    join_none
    for (int i = 0; i < TbSlots; i++) items.push_back(req_cycle(i, 0));
    play(items, e);
    cycles(12);
    lat_sum = 0;
    b = TbSlots;
    foreach (a_ids[n]) begin
      int a;
      int slot;
      int d;
      int ch;
      int rec_from;
      longint e0;
      bit [63:0] addr_b;
      a = a_ids[n] % TbSlots;
      d = gaps[n];
      ch = n % 2;
      slot = model.id_slot[a];
      if (slot < 0 || model.total_count() != TbSlots) begin
        error($sformatf("case %0d: table not full or ID %0d not held", n, a));
        continue;
      end
      e0 = last_request(a);
      addr_b = 64'h0ABC_0000 + 64'(n);
      rec_from = records.size();
      items.delete();
      c = req_cycle(b, 1, addr_b);
      set_rsp(c, 0, a, KindDone);
      items.push_back(c);
      if (n != a_ids.size() - 1) begin
        idles(items, longint'(d) - 1);
        items.push_back(rsp_cycle(ch, b, KindDone));
        idles(items, 2);
        items.push_back(req_cycle(a, 0));
        play(items, e);
      end else begin
        // the last case holds b and reads its slot
        bit [31:0] w[5];
        longint cmd_edge;
        longint done_edge;
        longint unused;
        bit ok;
        play(items, e);
        cycles(4);
        slot_read_now(slot, w, cmd_edge, done_edge, ok);
        if (ok) begin
          if (w[0][3]) error("slot read of b: changed set with no event in flight");
          if (!w[0][0] || w[0][27:16] != 12'(b) || w[0][14:8] != 7'd1 || w[0][6:4] != 3'd1)
            error($sformatf("slot read of b: info %08h", w[0]));
          if (w[1] != 32'(ts_of(e)) || {w[4], w[3]} != addr_b)
            error($sformatf("slot read of b: start %0d addr %08h_%08h, expected %0d %016h", w[1],
                            w[4], w[3], ts_of(e), addr_b));
          if (longint'(w[1]) + longint'(w[2]) < ts_of(cmd_edge) ||
              longint'(w[1]) + longint'(w[2]) > ts_of(done_edge))
            error($sformatf("slot read of b: age %0d outside the read", w[2]));
        end
        items.delete();
        items.push_back(rsp_cycle(ch, b, KindDone));
        idles(items, 2);
        items.push_back(req_cycle(a, 0));
        play(items, unused);
      end
      if (last_request(b) != e || last_response(0, a) != e)
        error($sformatf("case %0d: DONE of ID %0d and request of ID %0d not at one edge", n, a, b));
      d = int'(last_response(ch, b) - e);
      if (n != a_ids.size() - 1 && d != gaps[n])
        error($sformatf("case %0d: b's final %0d edges after its request, not %0d", n, d, gaps[n]));
      if (last_request(a) <= e) error($sformatf("case %0d: refill of ID %0d not seen", n, a));
      quiesce();
      want.delete();
      want.push_back(record(ChRsp0, 7'(1 << SrcSlow), 0, 0, slot, a, e, 32'(e - e0)));
      want.push_back(record(ChReq, 7'(1 << SrcLimit), 1, 1, slot, b, e, 0));
      want.push_back(record(ch, 7'(1 << SrcSlow), 1, 1, slot, b, e + longint'(d), 32'(d)));
      expect_records(rec_from, want, $sformatf("case %0d, a %0d, d %0d", n, a, d));
      lat_sum += d;
      b++;
    end
    expect_word(stats_addr(1, StComplLo), a_ids.size(), "class 1 COMPL");
    expect_word(stats_addr(1, StLatSumLo), 32'(lat_sum), "class 1 LAT_SUM");
    expect_word(stats_addr(1, StLatMin), 1, "class 1 LAT_MIN");
    checkpoint();
  endtask

  virtual task body();
    case (name)
      "top_model_progress_with_final": progress_with_final();
      "top_model_scan_write_edge": scan_write_edge();
      "top_model_slot_read_command_edge": slot_read_command_edge();
      "top_model_untracked_back_to_back": untracked_back_to_back();
      "top_model_response_next_cycle": response_next_cycle();
      "top_model_reuse_same_edge": reuse_same_edge();
      default: error("no such model test");
    endcase
  endtask
endclass
