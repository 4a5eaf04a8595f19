// Directed tests of the design review cases L1 to L9.
class lat_test_review extends lat_test;
  function new(string name, virtual gz_lat_if vif);
    super.new(name, vif);
  endfunction

  task fill(int first_id, int n, int opcode = 0);
    lat_cycle_t c;
    for (int i = 0; i < n; i++) begin
      c = idle_cycle();
      set_req(c, first_id + i, opcode);
      push(c);
    end
    run_script();
  endtask

  task one(int req_id = -1, int rsp0_id = -1, bit [1:0] rsp0_kind = KindDone, int rsp1_id = -1,
           bit [1:0] rsp1_kind = KindDone, int opcode = 0);
    lat_cycle_t c;
    c = idle_cycle();
    if (rsp0_id >= 0) set_rsp(c, 0, rsp0_id, rsp0_kind);
    if (rsp1_id >= 0) set_rsp(c, 1, rsp1_id, rsp1_kind);
    if (req_id >= 0) set_req(c, req_id, opcode);
    push(c);
  endtask

  // L1: a full table, a final and a new request at one edge
  task l1();
    int reread[$] = '{5, 9, 10, 20, 30, 31};
    bit busy_ids[int];
    require = '{"req_full_same_edge_free", "req_full"};
    configure();
    arm();
    fill(0, TbSlots);
    one(.req_id(TbSlots + 5), .rsp0_id(5));
    one(.req_id(TbSlots + 9), .rsp1_id(9));
    one(.req_id(TbSlots + 10), .rsp0_id(20), .rsp1_id(10));
    one(.req_id(TbSlots + 20));
    one(.req_id(TbSlots + 30), .rsp0_id(30), .rsp0_kind(KindRetry));
    one(.req_id(TbSlots + 31), .rsp1_id(31), .rsp1_kind(KindError));
    one(.req_id(TbSlots + 40));
    push_idle(4);
    run_script();
    foreach (reread[i]) slot_read(reread[i]);
    for (int i = 0; i < TbSlots; i++) if (model.id_slot[i] >= 0) busy_ids[i] = 1'b1;
    for (int i = TbSlots; i < TbIds; i++) if (model.id_slot[i] >= 0 || model.untracked[i]) busy_ids[i] = 1'b1;
    // a stream of them
    for (int i = 0; i < 300; i++) begin
      int id;
      int fresh;
      id = $urandom_range(TbSlots - 1);
      fresh = (TbSlots + 48 + i) % TbIds;
      if (!busy_ids.exists(id) || busy_ids.exists(fresh)) continue;
      busy_ids.delete(id);
      busy_ids[fresh] = 1'b1;
      one(.req_id(fresh), .rsp0_id(id), .rsp0_kind(KindDone));
    end
    run_script();
    checkpoint(1'b1);
  endtask

  // L2: the untracked set against PROGRESS, orphans, SETTLE and duplicates
  task l2();
    int u;
    require = '{"rsp_untracked_progress", "rsp_unmatched", "rsp_stale", "rsp_orphan",
                "req_full_duplicate", "req_untracked_duplicate"};
    configure();
    arm();
    fill(0, TbSlots);
    u = TbSlots + 8;
    one(.req_id(u));                          // untracked
    one(.rsp0_id(u), .rsp0_kind(KindProgress));  // silent
    one(.rsp1_id(u + 1));                     // never issued: stale in the window
    one(.rsp1_id(u), .rsp1_kind(KindDone));   // unmatched
    one(.req_id(u + 2));
    one(.rsp0_id(u + 2), .rsp0_kind(KindError));
    push_idle(10);
    run_script();
    write(RegSettle, 1);
    one(.rsp0_id(u + 3));                     // orphan
    one(.req_id(u + 4));
    one(.rsp1_id(u + 4), .rsp1_kind(KindProgress));
    one(.rsp0_id(u + 5), .rsp0_kind(KindProgress));  // orphan, whatever the kind
    one(.rsp0_id(u + 4), .rsp0_kind(KindRetry));     // unmatched
    one(.rsp0_id(u + 4), .rsp0_kind(KindDone));      // now an orphan
    one(.req_id(u + 6));
    one(.req_id(u + 6));                      // duplicate and full, one record
    one(.req_id(u + 6), .rsp0_id(u + 6), .rsp0_kind(KindProgress));  // silent, duplicate
    one(.req_id(u + 6), .rsp0_id(u + 6), .rsp0_kind(KindDone));      // unmatched, then new
    one(.req_id(u + 7));
    one(.req_id(u + 7), .rsp0_id(3));         // duplicate of the untracked, takes slot 3
    push_idle(10);
    run_script();
    checkpoint();
  endtask

  // L3: outstanding counts in every run state
  task l3();
    require = '{"src_limit"};
    cfg.limit[0] = 11'd3;
    cfg.limit[1] = 11'd0;
    for (int i = 64; i < 128; i++) cfg.class_map[i] = 3'd1;
    configure();
    fill(100, 10);
    read_any(stats_addr(0, StOutstanding));
    arm();
    read_any(stats_addr(0, StOutHwm));
    for (int i = 0; i < 10; i++) one(.rsp0_id(100 + i));
    push_idle(10);
    run_script();
    read_any(stats_addr(0, StOutstanding));
    read_any(stats_addr(Classes, StOutstanding));
    fill(200, 5);
    fill(300, 2, 64);
    push_idle(10);
    run_script();
    read_any(stats_addr(0, StOutHwm));
    clear();
    read_any(stats_addr(0, StOutHwm));
    halt_pulse();
    for (int i = 0; i < 4; i++) one(.rsp1_id(200 + i));
    push_idle(4);
    run_script();
    arm();
    fill(400, 4);
    disarm();
    for (int i = 0; i < 4; i++) one(.rsp0_id(400 + i));
    one(.rsp0_id(204));
    one(.rsp0_id(300));
    one(.rsp0_id(301));
    push_idle(4);
    run_script();
    clear();
    read_any(stats_addr(0, StOutHwm));
    arm();
    fill(500, 6);
    checkpoint();
  endtask

  // L4: a slot retired and reallocated twice under a compare of an overdue owner
  task l4();
    int id;
    longint t_a;
    require = '{"timeout_record"};
    cfg.timeout[0] = 32'd20;
    cfg.trig_en = 7'(1 << SrcTimeout);
    configure();
    arm();
    env.sink.ready_pct = 100;
    one(.req_id(1));
    run_script();
    cycles(TbSlots + 60);
    if (!model.txns[0].reported) begin
      error("first timeout not seen");
      return;
    end
    t_a = model.txns[0].report_ts;
    one(.rsp0_id(1));
    run_script();
    id = 2;
    for (int d = -2; d < 12; d++) begin
      longint target;
      longint now_ts;
      now_ts = model.ts;
      target = t_a;
      while (target < now_ts + 40) target += TbSlots;
      // owner A overdue at the compare, then B and C within the compare's flight
      push_idle(int'(target - 25 - now_ts));
      one(.req_id(id));
      push_idle(24 + d);
      one(.req_id(id + 1), .rsp0_id(id));
      one(.req_id(id + 2), .rsp0_id(id + 1));
      run_script();
      // C runs into its own timeout, which must be reported once
      cycles(2 * TbSlots + 60);
      one(.rsp1_id(id + 2));
      run_script();
      id += 3;
    end
    checkpoint();
  endtask

  // L5: bin reads and CLEAR with a completion on both channels every cycle
  task l5();
    require = '{"hist_read_in_window", "clear_with_updates_in_flight"};
    for (int c = 0; c < Classes; c++) begin
      cfg.linear[c] = 1'b1;
      cfg.shift[c] = '0;
      cfg.base[c] = '0;
    end
    cfg.class_map[1] = 3'd1;
    configure();
    arm();
    port.rsp_pct = 100;
    port.req_pct = 100;
    port.any_channel = 1'b1;
    port.read_pct = 100;
    port.beats_max = 1;
    port.lat_min = 1;
    port.lat_max = 34;
    port.ready_pct = 100;
    port.opcodes = '{7'd0, 7'd1};
    port.enable = 1'b1;
    for (int r = 0; r < 6; r++) begin
      for (int i = 0; i < 300; i++) read_any(hist_addr(0, $urandom_range(Bins - 1)));
      clear();
    end
    checkpoint(1'b1);
  endtask

  // L6: slot reads complete within the bound under traffic
  task l6();
    require = '{"slot_read_valid"};
    random_cfg(1'b0);
    configure();
    arm();
    port.max_out = TbSlots - 2;
    port.lat_max = 300;
    port.enable = 1'b1;
    for (int i = 0; i < 40; i++) slot_read($urandom_range(TbSlots - 1));
    checkpoint();
    for (int i = 0; i < TbSlots; i += (TbSlots / 32)) slot_read(i);
    if (model.slot_bound_max > TbSlots + 8 + 4)
      error($sformatf("slot read took %0d cycles", model.slot_bound_max));
  endtask

  // L7: many sources at one edge, then a full FIFO
  task l7();
    require = '{"records_three_one_edge", "evt_drop"};
    for (int c = 0; c < Classes; c++) begin
      cfg.slow[c] = '0;
      cfg.limit[c] = 11'd1;
      cfg.timeout[c] = (c == 0) ? 32'd16 : 32'd0;
    end
    for (int i = 0; i < 128; i++) cfg.class_map[i] = 3'(i % 8);
    settle = 16'd0;
    configure();
    arm();
    port.rsp_pct = 100;
    port.req_pct = 100;
    port.any_channel = 1'b1;
    port.error_pct = 50;
    port.dup_pct = 20;
    port.orphan_pct = 5;
    port.hang_pct = 2;
    env.sink.ready_pct = 100;
    port.enable = 1'b1;
    cycles(4000);
    port.release_hung();
    checkpoint();

    // without timeouts, so the drop rule is exact
    disarm();
    cfg.timeout[0] = 32'd0;
    configure();
    cycles(2 * TbSlots + 64);
    drain();
    arm();
    env.sink.stall = 1'b1;
    port.enable = 1'b1;
    cycles(2000);
    env.sink.stall = 1'b0;
    cycles(500);
    env.sink.stall = 1'b1;
    cycles(500);
    env.sink.stall = 1'b0;
    checkpoint();
  endtask

  // L8: takeovers under both busy response channels
  task l8();
    require = '{"req_takeover"};
    random_cfg(1'b0);
    configure();
    arm();
    clear();
    port.dup_pct = 40;
    port.rsp_pct = 100;
    port.any_channel = 1'b1;
    port.n_ids = (TbIds < 64) ? TbIds : 64;
    port.max_out = port.n_ids;
    port.enable = 1'b1;
    repeat (4) begin
      cycles(2000);
      checkpoint();
      for (int i = 0; i < 8; i++) slot_read($urandom_range(TbSlots - 1));
      port.enable = 1'b1;
    end
  endtask

  // L9: two finals to one ID at one edge
  task l9();
    require = '{"rsp_double_final", "rsp_stale", "rsp_orphan"};
    configure();
    arm();
    for (int phase = 0; phase < 2; phase++) begin
      for (int k = 0; k < 16; k++) begin
        int id;
        bit [1:0] kind0;
        bit [1:0] kind1;
        id = 16 + k;
        kind0 = 2'(k % 4);
        kind1 = 2'((k / 4) % 4);
        one(.req_id(id));
        one(.rsp0_id(id), .rsp0_kind(kind0), .rsp1_id(id), .rsp1_kind(kind1),
            .req_id((k % 3 == 0) ? id : -1));
        push_idle(2);
      end
      push_idle(10);
      run_script();
      write(RegSettle, 0);
    end
    checkpoint();
  endtask

  virtual task body();
    case (name)
      "top_review_l1": l1();
      "top_review_l2": l2();
      "top_review_l3": l3();
      "top_review_l4": l4();
      "top_review_l5": l5();
      "top_review_l6": l6();
      "top_review_l7": l7();
      "top_review_l8": l8();
      "top_review_l9": l9();
      default: error("no such review test");
    endcase
  endtask
endclass
