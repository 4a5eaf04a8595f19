// Unit testbench of the trigger and event unit against a model of its rules.
module tb_lat_trig;
  import gz_lat_pkg::*;

  localparam int WatchdogCycles = 200000;
  localparam int Depth = 256;
  localparam logic [31:0] CntAll = 32'hFFFF_FFFF;

  // Handshakes of one edge and the scanner timeout of the same alignment
  typedef struct {
    lat_rsp_res_t rsp0;
    lat_rsp_res_t rsp1;
    lat_req_res_t req;
    logic [1:0]   slow;
    logic         limit;
    lat_tmo_t     tmo;
  } hs_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   edge_n = 0;
  int   errors = 0;

  always #5 clk = !clk;

  // DUT
  logic                         clear_q;
  logic         [   NumSrc-1:0] trig_en_q;
  logic         [   NumSrc-1:0] evt_en_q;
  lat_rsp_res_t                 rsp0_q;
  lat_rsp_res_t                 rsp1_q;
  lat_req_res_t                 req_q;
  logic         [          1:0] slow_q;
  logic                         limit_q;
  lat_tmo_t                     tmo_q;
  logic                         trig;
  logic                         trig_ack_q;
  logic         [   NumSrc-1:0] src_irq;
  logic                         evt_drop;
  logic                         trig_merged;
  logic         [     CntW-1:0] evt_drops;
  logic         [     CntW-1:0] trig_merges;
  logic                         stream_en_q;
  logic                         rec_valid;
  logic                         rec_ready_q;
  logic         [     RecW-1:0] rec_data;
  logic                         stream_busy;
  logic                         pop_cmd_q;
  logic                         evt_pop;
  logic         [EvtLevelW-1:0] evt_level;
  logic         [     RecW-1:0] evt_data;
  logic                         evt_valid;

  gz_lat_trig u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .clear_i      (clear_q),
      .trig_en_i    (trig_en_q),
      .evt_en_i     (evt_en_q),
      .rsp0_res_i   (rsp0_q),
      .rsp1_res_i   (rsp1_q),
      .req_res_i    (req_q),
      .slow_i       (slow_q),
      .limit_i      (limit_q),
      .tmo_i        (tmo_q),
      .trig_o       (trig),
      .trig_ack_i   (trig_ack_q),
      .src_irq_o    (src_irq),
      .evt_drop_o   (evt_drop),
      .trig_merged_o(trig_merged),
      .evt_drops_o  (evt_drops),
      .trig_merges_o(trig_merges),
      .stream_en_i  (stream_en_q),
      .rec_valid_o  (rec_valid),
      .rec_ready_i  (rec_ready_q),
      .rec_data_o   (rec_data),
      .stream_busy_o(stream_busy),
      .evt_pop_i    (evt_pop),
      .evt_level_o  (evt_level),
      .evt_data_o   (evt_data),
      .evt_valid_o  (evt_valid)
  );

  // An EVT_POP command is taken as the register file does: in its access
  // cycle, with the stream off, no record presented and records held.
  assign evt_pop = pop_cmd_q && !stream_en_q && !stream_busy && evt_level != '0;

  // STIMULUS STATE
  hs_t hs[int];  // by handshake edge
  logic [NumSrc-1:0] trig_en_hist[int];
  logic [NumSrc-1:0] evt_en_hist[int];
  logic [63:0] ts_base;

  // knobs, per mille
  int p_rsp = 0;
  int p_req = 0;
  int p_tmo = 0;
  int p_armed = 1000;
  int p_slow = 0;
  int p_limit = 0;
  int p_ready = 1000;
  int p_pop = 0;
  int p_stream_flip = 0;
  int p_clear = 0;
  int p_spurious_ack = 0;
  int ack_delay_max = 3;
  logic auto_ack = 1'b1;
  logic ack_force = 1'b0;  // acknowledge level while auto_ack is clear
  logic random_hs = 1'b0;
  logic clear_req = 1'b0;
  logic pop_req = 1'b0;
  logic stream_want = 1'b0;
  logic stream_pulse_req = 1'b0;  // stream on for one cycle, then a pop command
  logic pop_after_pulse = 1'b0;

  // next values
  logic clear_nx;
  logic [NumSrc-1:0] trig_en_nx;
  logic [NumSrc-1:0] evt_en_nx;
  logic trig_ack_nx;
  logic stream_en_nx;
  logic rec_ready_nx;
  logic pop_cmd_nx;

  // REFERENCE MODEL
  logic [RecW-1:0] m_fifo[$];
  logic m_trig = 1'b0;
  logic [31:0] m_drops = '0;
  logic [31:0] m_merges = '0;
  logic [RecW-1:0] m_pop_rec;
  int m_pop_edge = -10;
  logic prev_rec_valid = 1'b0;
  logic [RecW-1:0] prev_rec_data;
  logic prev_rec_hold = 1'b0;
  logic prev_beat = 1'b0;
  logic prev_stream_en = 1'b0;
  int stream_stall = 0;
  int ack_wait = 0;

  // statistics
  int n_records = 0;
  int n_beats = 0;
  int n_pops = 0;
  int n_dropped = 0;
  int n_merge_edges = 0;
  int n_fires = 0;
  int n_four = 0;
  int n_partial = 0;  // edges that wrote some records and dropped others
  int n_full_pop = 0;  // edges with a pop or beat, a full FIFO and records dropped
  int n_clear_lost = 0;  // clears at an edge that also dropped or merged
  int last_clear = -100;  // edge of the last CLEAR
  int n_src[NumSrc];
  int trig_rise_edge = -1;

  task automatic fail(string msg);
    $error("edge %0d: %s", edge_n + 1, msg);
    errors++;
  endtask

  // Record layout of the Event records table, bit by bit
  function automatic logic [RecW-1:0] pack_record(
      logic [1:0] channel, logic [5:0] sources, logic [6:0] opcode, logic [2:0] cls,
      logic [9:0] slot, logic [11:0] id, logic [63:0] ts, logic [31:0] value);
    logic [RecW-1:0] r;
    r = '0;
    r[127:126] = channel;
    r[125:120] = sources;
    r[119:113] = opcode;
    r[112:110] = cls;
    r[109:100] = slot;
    r[99:88] = id;
    r[87:32] = ts[55:0];
    r[31:0] = value;
    return r;
  endfunction

  function automatic logic [NumSrc-1:0] rsp_sources(lat_rsp_res_t r, logic slow);
    logic [NumSrc-1:0] s;
    s = '0;
    if (r.valid && r.armed) begin
      s[0] = r.outcome == RSP_ORPHAN;
      s[2] = r.outcome == RSP_HIT && r.kind == RSP_ERROR;
      s[3] = slow;
    end
    return s;
  endfunction

  function automatic logic [NumSrc-1:0] req_sources(lat_req_res_t r, logic limit);
    logic [NumSrc-1:0] s;
    s = '0;
    if (r.valid && r.armed) begin
      s[1] = r.outcome == REQ_TAKEOVER || r.untracked_dup;
      s[4] = limit;
      s[5] = r.outcome == REQ_FULL;
    end
    return s;
  endfunction

  function automatic logic [RecW-1:0] rsp_record(lat_rsp_res_t r, logic [NumSrc-1:0] s,
                                                 logic [1:0] channel);
    logic hit;
    logic final_kind;
    hit = r.outcome == RSP_HIT;
    final_kind = r.kind == RSP_DONE || r.kind == RSP_ERROR;
    return pack_record(
        channel,
        s[5:0],
        hit ? r.opcode : '0,
        hit ? r.cls : '0,
        hit ? r.slot : '0,
        r.id,
        r.ts,
        (hit && final_kind) ? r.latency : '0
    );
  endfunction

  function automatic logic [RecW-1:0] req_record(lat_req_res_t r, logic [NumSrc-1:0] s);
    return pack_record(2'd2, s[5:0], r.opcode, r.cls, (r.outcome == REQ_FULL) ? '0 : r.slot, r.id,
                       r.ts, '0);
  endfunction

  function automatic logic [RecW-1:0] tmo_record(lat_tmo_t t);
    return pack_record(2'd3, '0, t.opcode, t.cls, t.slot, t.id, t.ts, t.age);
  endfunction

  function automatic hs_t hs_at(int e);
    hs_t h;
    if (hs.exists(e)) return hs[e];
    h.rsp0  = '0;
    h.rsp1  = '0;
    h.req   = '0;
    h.slow  = '0;
    h.limit = 1'b0;
    h.tmo   = '0;
    return h;
  endfunction

  // RANDOM HANDSHAKES
  function automatic lat_rsp_res_t random_rsp(int e);
    lat_rsp_res_t r;
    r = '0;
    r.valid = $urandom_range(999) < p_rsp;
    r.armed = $urandom_range(999) < p_armed;
    r.kind = rsp_kind_e'($urandom_range(3));
    r.outcome = ($urandom_range(9) < 6) ? RSP_HIT : rsp_outcome_e'($urandom_range(3));
    r.slot = SlotMaxW'($urandom());
    r.cls = ClassW'($urandom());
    r.opcode = OpcodeW'($urandom());
    r.id = IdMaxW'($urandom());
    r.ts = ts_base + 64'(e - 1);
    if (r.outcome == RSP_HIT && (r.kind == RSP_DONE || r.kind == RSP_ERROR)) begin
      r.latency = ($urandom_range(3) == 0) ? 32'($urandom_range(1, 40)) : $urandom();
      if (r.latency == '0) r.latency = 32'd1;
    end
    return r;
  endfunction

  function automatic hs_t random_hs_at(int e);
    hs_t h;
    h.rsp0 = random_rsp(e);
    h.rsp1 = random_rsp(e);
    h.req = '0;
    h.req.valid = $urandom_range(999) < p_req;
    h.req.armed = $urandom_range(999) < p_armed;
    h.req.outcome = req_outcome_e'($urandom_range(2));
    h.req.untracked_dup = h.req.outcome != REQ_TAKEOVER && $urandom_range(3) == 0;
    h.req.slot = SlotMaxW'($urandom());
    h.req.cls = ClassW'($urandom());
    h.req.old_cls = ClassW'($urandom());
    h.req.opcode = OpcodeW'($urandom());
    h.req.id = IdMaxW'($urandom());
    h.req.ts = ts_base + 64'(e - 1);
    for (int i = 0; i < 2; i++) begin
      lat_rsp_res_t r;
      r = (i == 0) ? h.rsp0 : h.rsp1;
      h.slow[i] = r.valid && r.outcome == RSP_HIT && (r.kind == RSP_DONE || r.kind == RSP_ERROR)
                  && $urandom_range(999) < p_slow;
    end
    h.limit = h.req.valid && h.req.outcome != REQ_FULL && $urandom_range(999) < p_limit;
    h.tmo = '0;
    h.tmo.valid = $urandom_range(999) < p_tmo;
    h.tmo.armed = $urandom_range(999) < p_armed;
    h.tmo.slot = SlotMaxW'($urandom());
    h.tmo.cls = ClassW'($urandom());
    h.tmo.opcode = OpcodeW'($urandom());
    h.tmo.id = IdMaxW'($urandom());
    h.tmo.ts = {$urandom(), $urandom()};
    h.tmo.age = $urandom();
    return h;
  endfunction

  // PER CYCLE
  // At the falling edge of the cycle that ends with edge c: check the
  // outputs of cycle c, model edge c, and plan the inputs of cycle c + 1.
  always @(negedge clk) begin
    if (rst_n) cycle_step();
  end

  task automatic cycle_step();
    int c;
    hs_t h;
    logic [NumSrc-1:0] s0;
    logic [NumSrc-1:0] s1;
    logic [NumSrc-1:0] sq;
    logic [NumSrc-1:0] st;
    logic [NumSrc-1:0] raised;
    logic [NumSrc-1:0] trig_en;
    logic [NumSrc-1:0] evt_en;
    logic [RecW-1:0] recs[$];
    logic fire;
    logic free;
    logic merge;
    int level;
    int room;
    int drops;
    logic beat;
    logic clear_recent;

    c = edge_n + 1;
    clear_recent = clear_q || (last_clear >= c - 8);
    trig_en_hist[c] = trig_en_q;
    evt_en_hist[c] = evt_en_q;

    // sources and records of the handshakes at edge c - 8, enables of cycle c - 1
    h = hs_at(c - StgTrig);
    trig_en = trig_en_hist.exists(c - 1) ? trig_en_hist[c-1] : SrcAll;
    evt_en = evt_en_hist.exists(c - 1) ? evt_en_hist[c-1] : SrcAll;
    s0 = rsp_sources(h.rsp0, h.slow[0]);
    s1 = rsp_sources(h.rsp1, h.slow[1]);
    sq = req_sources(h.req, h.limit);
    st = '0;
    st[6] = h.tmo.valid && h.tmo.armed;
    raised = s0 | s1 | sq | st;
    fire = |(raised & trig_en);
    if (|(s0 & evt_en)) recs.push_back(rsp_record(h.rsp0, s0, 2'd0));
    if (|(s1 & evt_en)) recs.push_back(rsp_record(h.rsp1, s1, 2'd1));
    if (|(sq & evt_en)) recs.push_back(req_record(h.req, sq));
    if (|(st & evt_en)) recs.push_back(tmo_record(h.tmo));
    for (int i = 0; i < NumSrc; i++) if (raised[i]) n_src[i]++;
    if (recs.size() == 4) n_four++;

    if (src_irq !== raised) fail($sformatf("src_irq_o %b, expected %b", src_irq, raised));

    // trigger channel
    if (trig !== m_trig) fail($sformatf("trig_o %b, expected %b", trig, m_trig));
    free  = !m_trig && !trig_ack_q;
    merge = fire && !free;
    if (trig_merged !== merge) fail($sformatf("trig_merged_o %b, expected %b", trig_merged, merge));
    if (trig_merges !== m_merges)
      fail($sformatf("TRIG_MERGED %0d, expected %0d", trig_merges, m_merges));
    if (fire) n_fires++;
    if (fire && free) begin
      m_trig = 1'b1;
      trig_rise_edge = c;
    end else if (m_trig && trig_ack_q) begin
      m_trig = 1'b0;
    end
    if (merge) begin
      n_merge_edges++;
      if (m_merges != CntAll && !clear_recent) m_merges++;
    end

    // event FIFO: writes see the level before the edge
    level = m_fifo.size();
    if (evt_level !== EvtLevelW'(level))
      fail($sformatf("evt_level_o %0d, expected %0d", evt_level, level));
    room  = Depth - level;
    drops = (recs.size() > room) ? recs.size() - room : 0;
    if (evt_drop !== (drops > 0)) fail($sformatf("evt_drop_o %b with %0d drops", evt_drop, drops));
    if (evt_drops !== m_drops) fail($sformatf("EVT_DROPS %0d, expected %0d", evt_drops, m_drops));
    for (int i = 0; i < drops; i++) if (m_drops != CntAll && !clear_recent) m_drops++;
    n_dropped += drops;
    if (drops > 0 && drops < recs.size()) n_partial++;
    if (drops > 0 && level == Depth && (evt_pop || rec_valid && rec_ready_q)) n_full_pop++;
    if (clear_q && (drops > 0 || merge)) n_clear_lost++;

    // record stream
    beat = 1'b0;
    if (rec_valid) begin
      if (m_fifo.size() == 0) begin
        fail("record presented with the FIFO empty");
      end else if (rec_data !== m_fifo[0]) begin
        fail($sformatf("rec_data_o %h, expected %h", rec_data, m_fifo[0]));
      end
      if ((!prev_rec_valid || prev_beat) && !prev_stream_en)
        fail("record presented with stream_en clear");
      beat = rec_ready_q;
    end
    if (prev_rec_hold && (!rec_valid || rec_data !== prev_rec_data)) begin
      fail("presented record changed before its beat");
    end
    if (stream_busy !== rec_valid) fail("stream_busy_o differs from rec_valid_o");
    if (stream_en_q && prev_stream_en && level > 0 && !rec_valid) begin
      stream_stall++;
      if (stream_stall > 3) fail("stream stalled with records held");
    end else begin
      stream_stall = 0;
    end
    prev_rec_valid = rec_valid;
    prev_rec_data = rec_data;
    prev_rec_hold = rec_valid && !rec_ready_q;
    prev_stream_en = stream_en_q;
    prev_beat = beat;
    if (beat) begin
      void'(m_fifo.pop_front());
      n_beats++;
    end

    // pop
    if (c == m_pop_edge + 1 && evt_valid !== 1'b0)
      fail("EVT_STATUS.valid set in the cycle after a pop");
    if (c == m_pop_edge + 2) begin
      if (evt_valid !== 1'b1) fail("EVT_STATUS.valid clear two cycles after a pop");
      else if (evt_data !== m_pop_rec)
        fail($sformatf("popped %h, expected %h", evt_data, m_pop_rec));
    end
    if (evt_pop) begin
      m_pop_rec  = m_fifo.pop_front();
      m_pop_edge = c;
      n_pops++;
    end

    // writes
    for (int i = 0; i < recs.size() && i < room; i++) begin
      m_fifo.push_back(recs[i]);
      n_records++;
    end

    // clear: counters zeroed; a drop or merge of handshakes at or before it is lost
    if (clear_q) begin
      m_drops  = '0;
      m_merges = '0;
      last_clear = c;
    end

    plan_next(c);
  endtask

  task automatic plan_next(int c);
    // handshakes of edge c + 1
    if (random_hs && !hs.exists(c + 1)) hs[c+1] = random_hs_at(c + 1);

    // acknowledge: rises a few cycles after trig_o, falls a few after it drops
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
      end else if (!m_trig && $urandom_range(999) < p_spurious_ack) begin
        trig_ack_nx = 1'b1;
      end
    end

    stream_en_nx = stream_want;
    if ($urandom_range(999) < p_stream_flip) begin
      stream_en_nx = !stream_en_q;
      stream_want  = stream_en_nx;
    end
    rec_ready_nx = $urandom_range(999) < p_ready;
    if (pop_after_pulse) begin
      stream_en_nx = 1'b0;
    end else if (stream_pulse_req) begin
      stream_en_nx = 1'b1;
      stream_pulse_req = 1'b0;
      pop_after_pulse = 1'b1;
    end

    clear_nx   = clear_req || ($urandom_range(999) < p_clear);
    clear_req  = 1'b0;

    // a pop command once the previous result has returned
    pop_cmd_nx = 1'b0;
    if (pop_after_pulse && stream_en_q) begin
      // the record read for the stream is in flight in the pop cycle
      pop_cmd_nx = 1'b1;
      pop_after_pulse = 1'b0;
    end else if ((pop_req || $urandom_range(
            999
        ) < p_pop) && !pop_cmd_q && c > m_pop_edge + 1 && !pop_after_pulse) begin
      pop_cmd_nx = 1'b1;
      pop_req = 1'b0;
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      hs_t h5;
      hs_t h7;
      h5 = hs_at(edge_n + 1 - 4);
      h7 = hs_at(edge_n + 1 - 6);
      edge_n <= edge_n + 1;
      // table results of the handshake at edge E are loaded at E + 4, slow
      // and limit at E + 6, and a timeout of compare V at V + 6
      rsp0_q <= h5.rsp0;
      rsp1_q <= h5.rsp1;
      req_q <= h5.req;
      slow_q <= h7.slow;
      limit_q <= h7.limit;
      tmo_q <= h7.tmo;
      clear_q <= clear_nx;
      trig_en_q <= trig_en_nx;
      evt_en_q <= evt_en_nx;
      trig_ack_q <= trig_ack_nx;
      stream_en_q <= stream_en_nx;
      rec_ready_q <= rec_ready_nx;
      pop_cmd_q <= pop_cmd_nx;
    end
  end

  task automatic tick(int n = 1);
    repeat (n) @(negedge clk);
  endtask

  task automatic quiet();
    random_hs = 1'b0;
    p_clear = 0;
    p_pop = 0;
    p_stream_flip = 0;
    p_spurious_ack = 0;
  endtask

  // Empty the FIFO over the stream and let the pipeline drain.
  task automatic flush();
    quiet();
    tick(StgTrig + 4);
    stream_want = 1'b1;
    p_ready = 1000;
    while (m_fifo.size() > 0 || rec_valid) tick(1);
    stream_want = 1'b0;
    tick(4);
    while (m_trig || trig_ack_q) tick(1);
    tick(2);
  endtask

  function automatic hs_t empty_hs();
    return hs_at(-1000);
  endfunction

  // DIRECTED: EXACT ALIGNMENT OF EVERY SOURCE
  task automatic case_align();
    quiet();
    for (int src = 0; src < NumSrc; src++) begin
      for (int armed = 0; armed < 2; armed++) begin
        hs_t h;
        int  e;
        trig_en_nx = '0;
        trig_en_nx[src] = 1'b1;
        evt_en_nx = '0;
        evt_en_nx[src] = 1'b1;
        tick(3);
        e = edge_n + 4;
        h = empty_hs();
        case (src)
          0: begin
            h.rsp0.valid = 1'b1;
            h.rsp0.outcome = RSP_ORPHAN;
            h.rsp0.kind = RSP_PROGRESS;
          end
          1: begin
            h.req.valid   = 1'b1;
            h.req.outcome = REQ_TAKEOVER;
          end
          2: begin
            h.rsp1.valid = 1'b1;
            h.rsp1.outcome = RSP_HIT;
            h.rsp1.kind = RSP_ERROR;
            h.rsp1.latency = 32'd7;
          end
          3: begin
            h.rsp0.valid = 1'b1;
            h.rsp0.outcome = RSP_HIT;
            h.rsp0.kind = RSP_DONE;
            h.rsp0.latency = 32'd900;
            h.slow[0] = 1'b1;
          end
          4: begin
            h.req.valid = 1'b1;
            h.req.outcome = REQ_ALLOC;
            h.limit = 1'b1;
          end
          5: begin
            h.req.valid   = 1'b1;
            h.req.outcome = REQ_FULL;
          end
          default: begin
            h.tmo.valid = 1'b1;
            h.tmo.age   = 32'd77;
          end
        endcase
        h.rsp0.armed = armed[0];
        h.rsp1.armed = armed[0];
        h.req.armed = armed[0];
        h.tmo.armed = armed[0];
        h.rsp0.ts = ts_base + 64'(e - 1);
        h.rsp1.ts = ts_base + 64'(e - 1);
        h.req.ts = ts_base + 64'(e - 1);
        hs[e] = h;
        trig_rise_edge = -1;
        while (edge_n < e + StgTrig + 2) tick(1);
        if (armed == 1 && trig_rise_edge != e + StgTrig) begin
          fail($sformatf(
               "source %0d: trig_o rose at edge %0d, expected %0d", src, trig_rise_edge, e + StgTrig
               ));
        end
        if (armed == 0 && trig_rise_edge != -1) fail($sformatf("source %0d fired unarmed", src));
        flush();
      end
    end
    trig_en_nx = SrcAll;
    evt_en_nx  = SrcAll;
  endtask

  // Four records at one edge: orphans on both responses, a full request and a timeout
  function automatic hs_t orphans_and_full(hs_t h);
    hs_t o;
    o = h;
    o.rsp0.outcome = RSP_ORPHAN;
    o.rsp0.latency = '0;
    o.rsp1.outcome = RSP_ORPHAN;
    o.rsp1.latency = '0;
    o.req.outcome = REQ_FULL;
    o.slow = '0;
    o.limit = 1'b0;
    return o;
  endfunction

  // Four sources on each of count edges, from the fourth edge ahead
  task automatic schedule_full(int count);
    for (int fill = 0; fill < count; fill++) begin
      hs_t h;
      h = random_hs_at(edge_n + 4 + fill);
      h = orphans_and_full(h);
      hs[edge_n+4+fill] = h;
    end
  endtask

  // DIRECTED: FOUR RECORDS AT ONE EDGE AND THE FULL RULE
  task automatic case_full();
    quiet();
    p_armed = 1000;
    p_rsp = 1000;
    p_req = 1000;
    p_tmo = 1000;
    p_slow = 0;
    p_limit = 0;
    stream_want = 1'b0;
    tick(2);
    // four sources a cycle: orphan on both responses, full request, timeout
    schedule_full(70);
    tick(90);
    if (m_fifo.size() != Depth) fail($sformatf("FIFO holds %0d after the fill", m_fifo.size()));
    // pop one and keep writing four: the pop never makes room at its edge
    for (int i = 0; i < 6; i++) begin
      pop_req = 1'b1;
      schedule_full(3);
      tick(12);
    end
    // partial write: level 254 takes the first two of four
    for (int i = 0; i < 2; i++) begin
      pop_req = 1'b1;
      tick(4);
    end
    schedule_full(1);
    tick(14);
    p_rsp = 0;
    p_req = 0;
    p_tmo = 0;
    // drain by pops
    while (m_fifo.size() > 0) begin
      pop_req = 1'b1;
      tick(3);
    end
    flush();
  endtask

  // DIRECTED: STREAM THROUGHPUT
  task automatic case_stream();
    int beats;
    quiet();
    p_armed = 1000;
    p_rsp = 1000;
    p_req = 1000;
    p_tmo = 1000;
    stream_want = 1'b0;
    schedule_full(50);
    tick(70);
    p_ready = 1000;
    stream_want = 1'b1;
    tick(4);
    beats = n_beats;
    tick(150);
    if (n_beats - beats < 150)
      fail($sformatf("%0d beats in 150 cycles with rec_ready_i high", n_beats - beats));
    // a pop in the first cycle with the stream off, while a stream read is in flight
    stream_want = 1'b0;
    tick(4);
    for (int i = 0; i < 20; i++) begin
      stream_pulse_req = 1'b1;
      tick(6);
    end
    // backpressure and stream_en toggles while records keep coming
    p_ready = 400;
    p_stream_flip = 30;
    random_hs = 1'b1;
    p_rsp = 300;
    p_req = 300;
    p_tmo = 100;
    p_pop = 200;
    tick(4000);
    flush();
  endtask

  // DIRECTED: MERGES, ACKNOWLEDGE TIMING AND CLEAR
  task automatic case_merge();
    quiet();
    p_armed = 1000;
    p_rsp = 100;
    p_req = 100;
    p_tmo = 50;
    random_hs = 1'b1;
    for (int d = 0; d < 6; d++) begin
      ack_delay_max  = d;
      p_spurious_ack = (d == 3) ? 100 : 0;
      tick(600);
      clear_req = 1'b1;
      tick(300);
    end
    // hold the acknowledge off: every fire merges
    ack_force = 1'b0;
    auto_ack  = 1'b0;
    tick(200);
    if (!m_trig) fail("trigger not held without an acknowledge");
    ack_force = 1'b1;
    tick(3);
    ack_force = 1'b0;
    auto_ack = 1'b1;
    ack_delay_max = 3;
    tick(100);
    flush();
  endtask

  // DIRECTED: SATURATION OF EVT_DROPS AND TRIG_MERGED
  // Both counters are preset three below their tops, in the unit and in the
  // model, while the unit is idle. Four records a cycle into a stopped stream
  // then drop, and with the acknowledge held off every fire merges.
  task automatic case_saturate();
    flush();
    u_dut.drops_q = CntAll - 32'd3;
    u_dut.merges_q = CntAll - 32'd3;
    m_drops = CntAll - 32'd3;
    m_merges = CntAll - 32'd3;
    p_armed = 1000;
    p_rsp = 1000;
    p_req = 1000;
    p_tmo = 1000;
    p_slow = 0;
    p_limit = 0;
    stream_want = 1'b0;
    auto_ack = 1'b0;
    ack_force = 1'b0;
    tick(2);
    schedule_full(80);
    tick(100);
    if (evt_drops !== CntAll || m_drops != CntAll)
      fail($sformatf("EVT_DROPS %0h after the drops, model %0h", evt_drops, m_drops));
    if (trig_merges !== CntAll || m_merges != CntAll)
      fail($sformatf("TRIG_MERGED %0h after the merges, model %0h", trig_merges, m_merges));
    p_rsp = 0;
    p_req = 0;
    p_tmo = 0;
    ack_force = 1'b1;
    tick(3);
    ack_force = 1'b0;
    auto_ack  = 1'b1;
    flush();
  endtask

  // RANDOM
  task automatic case_random(int cycles);
    p_armed = 800;
    p_rsp = 150;
    p_req = 150;
    p_tmo = 40;
    p_slow = 300;
    p_limit = 200;
    p_ready = 600;
    p_pop = 300;
    p_stream_flip = 5;
    p_clear = 3;
    p_spurious_ack = 20;
    ack_delay_max = 6;
    random_hs = 1'b1;
    for (int i = 0; i < cycles; i += 500) begin
      if ((i / 500) % 5 == 4) begin
        trig_en_nx = NumSrc'($urandom());
        evt_en_nx  = NumSrc'($urandom());
      end
      // bursts that fill the FIFO
      if ((i / 500) % 7 == 2) begin
        p_rsp = 900;
        p_req = 900;
        p_tmo = 500;
      end else begin
        p_rsp = 150;
        p_req = 150;
        p_tmo = 40;
      end
      tick(500);
    end
    trig_en_nx = SrcAll;
    evt_en_nx  = SrcAll;
    flush();
  endtask

  // SEQUENCE
  initial begin
    string test;
    int seed;
    int cycles;
    if (!$value$plusargs("test=%s", test)) test = "all";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    void'($urandom(seed));
    ts_base = {8'hA5, 24'($urandom()), $urandom()};

    clear_q = 1'b0;
    clear_nx = 1'b0;
    trig_en_q = SrcAll;
    trig_en_nx = SrcAll;
    evt_en_q = SrcAll;
    evt_en_nx = SrcAll;
    rsp0_q = '0;
    rsp1_q = '0;
    req_q = '0;
    slow_q = '0;
    limit_q = 1'b0;
    tmo_q = '0;
    trig_ack_q = 1'b0;
    trig_ack_nx = 1'b0;
    stream_en_q = 1'b0;
    stream_en_nx = 1'b0;
    rec_ready_q = 1'b0;
    rec_ready_nx = 1'b0;
    pop_cmd_q = 1'b0;
    pop_cmd_nx = 1'b0;

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    tick(4);

    if (test == "all" || test == "align") case_align();
    if (test == "all" || test == "full") case_full();
    if (test == "all" || test == "stream") case_stream();
    if (test == "all" || test == "merge") case_merge();
    if (test == "all" || test == "random") case_random(cycles);
    if (test == "all" || test == "saturate") case_saturate();

    flush();
    $display(
        "%0d cycles, %0d records, %0d beats, %0d pops, %0d dropped, %0d fires, %0d merge edges",
        edge_n, n_records, n_beats, n_pops, n_dropped, n_fires, n_merge_edges);
    $display("%0d edges with four records; sources raised %p", n_four, n_src);
    $display(
        "%0d partial writes, %0d drops at a full FIFO with a pop or beat, %0d clears with an increment",
        n_partial, n_full_pop, n_clear_lost);
    if ((test == "all" || test == "full") && (n_partial == 0 || n_full_pop == 0 || n_four == 0)) begin
      fail("full FIFO cases not reached");
    end
    if ((test == "all" || test == "random") && n_clear_lost == 0) fail("no clear met an increment");
    if (m_fifo.size() != 0) fail($sformatf("%0d records left in the model", m_fifo.size()));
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
