// Random traffic tests: one class, shaped by the test name.
class lat_test_traffic extends lat_test;
  int phases = 3;
  int phase_cycles = 3000;
  bit timeouts;
  bit clears;
  bit halts;
  bit arms;
  bit resets;
  bit slot_reads;
  bit pops;
  bit reads = 1'b1;
  bit hist_check = 1'b1;
  bit bursts;

  function new(string name, virtual gz_lat_if vif);
    super.new(name, vif);
    case (name)
      "top_smoke": begin
        phases = 1;
        phase_cycles = 1500;
      end
      "top_random": begin
        port.orphan_pct = 1;
        port.dup_pct = 1;
        port.hang_pct = 1;
        timeouts = 1'b1;
        clears = 1'b1;
        slot_reads = 1'b1;
        phases = 4;
      end
      "top_both_channels": begin
        port.rsp_pct = 100;
        port.req_pct = 100;
        port.any_channel = 1'b1;
        port.lat_max = 12;
        port.ready_pct = 100;
        require = '{"rsp_two_finals_one_edge"};
      end
      "top_fast_reuse": begin
        port.reuse_pct = 100;
        port.lat_min = 1;
        port.lat_max = 2;
        port.beats_max = 1;
        port.read_pct = 100;
        port.req_pct = 100;
        port.rsp_pct = 100;
        port.any_channel = 1'b1;
        port.ready_pct = 100;
        port.n_ids = 8;
        port.max_out = 8;
        require = '{"req_reuse_same_edge", "rsp_next_cycle"};
      end
      "top_out_of_order": begin
        port.lat_max = 400;
        port.req_pct = 80;
        port.max_out = TbSlots - 8;
      end
      "top_settle": begin
        settle = 16'd600;
        port.orphan_pct = 10;
        phases = 2;
        phase_cycles = 1000;
        resets = 1'b1;
        require = '{"rsp_stale", "rsp_orphan"};
      end
      "top_duplicates": begin
        port.dup_pct = 15;
        port.lat_max = 60;
        require = '{"req_takeover"};
      end
      "top_errors_retries": begin
        port.error_pct = 30;
        port.retry_pct = 25;
        require = '{"rsp_error", "rsp_retry"};
      end
      "top_timeouts": begin
        timeouts = 1'b1;
        port.hang_pct = 4;
        port.lat_max = 120;
        phase_cycles = 4000;
        require = '{"timeout_record"};
      end
      "top_timeouts_small": begin
        timeouts = 1'b1;
        port.hang_pct = 2;
        port.lat_max = 30;
        require = '{"timeout_record", "timeout_small"};
      end
      "top_full_table": begin
        bursts = 1'b1;
        port.dup_pct = 2;
        port.orphan_pct = 1;
        port.lat_max = 30;
        require = '{"req_full", "rsp_unmatched", "req_untracked_duplicate"};
      end
      "top_backpressure": begin
        port.orphan_pct = 30;
        port.rsp_pct = 100;
        port.req_pct = 100;
        port.dup_pct = 10;
        port.any_channel = 1'b1;
        settle = 16'd0;
        require = '{"evt_drop", "evt_fifo_full"};
      end
      "top_evt_pop": begin
        stream = 1'b0;
        pops = 1'b1;
        port.orphan_pct = 2;
        port.error_pct = 10;
        settle = 16'd0;
        phase_cycles = 1500;
        require = '{"evt_pop"};
      end
      "top_slot_reads": begin
        slot_reads = 1'b1;
        port.lat_max = 200;
        port.max_out = TbSlots - 4;
        require = '{"slot_read_valid", "slot_read_changed"};
      end
      "top_clear_traffic": begin
        clears = 1'b1;
        require = '{"clear_with_updates_in_flight"};
      end
      "top_halt_traffic": begin
        halts = 1'b1;
        require = '{"halt", "arm_from_halted"};
      end
      "top_arm_disarm": begin
        arms = 1'b1;
        require = '{"disarm", "arm"};
      end
      "top_reset_traffic": begin
        resets = 1'b1;
        phases = 4;
        phase_cycles = 1500;
        require = '{"reset_mid_traffic"};
      end
      "top_trigger_exact": begin
        port.orphan_pct = 3;
        port.error_pct = 8;
        settle = 16'd0;
        require = '{"trig_fire", "trig_merge"};
      end
      default: ;
    endcase
  endfunction

  virtual task setup();
    if (name == "top_smoke") begin
      for (int i = 0; i < 128; i++) cfg.class_map[i] = 3'(i % 8);
    end else random_cfg(timeouts);
    if (name == "top_timeouts_small") begin
      for (int c = 0; c < Classes; c++) cfg.timeout[c] = (c % 2) ? 32'($urandom_range(15, 1)) : 32'd40;
    end
    if (name inside {"top_backpressure", "top_trigger_exact", "top_evt_pop"}) begin
      cfg.evt_en = 7'h7F;
      cfg.trig_en = 7'h7F;
    end
    if (timeouts) cfg.trig_en[SrcTimeout] = $urandom_range(1);
    configure();
  endtask

  // The requester keeps its transactions, so their responses come back stale
  // or as orphans.
  task reconfigure_after_reset();
    configure();
    arm();
  endtask

  virtual task action();
    int pick;
    pick = $urandom_range(99);
    if (clears && pick < 15) begin
      clear();
      return;
    end
    if (halts && pick < 15) begin
      halt_pulse($urandom_range(3, 1));
      cycles($urandom_range(30));
      if (model.state != StArmed) arm();
      return;
    end
    if (arms && pick < 15) begin
      disarm();
      cycles($urandom_range(40));
      if ($urandom_range(1)) begin
        for (int i = 0; i < 4; i++) cfg.class_map[$urandom_range(127)] = 3'($urandom());
        configure();
      end
      arm();
      return;
    end
    if (slot_reads && pick < 35) begin
      slot_read($urandom_range(TbSlots - 1));
      return;
    end
    if (pops && pick < 60) begin
      bit [31:0] status;
      read(RegStatus, status);
      if (status[24:16] != 0) pop_one();
      return;
    end
    if (reads) random_read();
    else cycles(1);
  endtask

  virtual task body();
    setup();
    arm();
    for (int p = 0; p < phases; p++) begin
      longint stop_edge;
      port.enable = 1'b1;
      if (name == "top_backpressure") env.sink.stall = 1'b1;
      stop_edge = vif.edges + phase_cycles;
      while (vif.edges < stop_edge) begin
        if (resets && $urandom_range(399) == 0) begin
          reset_dut($urandom_range(4, 1), 1'b1);
          reconfigure_after_reset();
          continue;
        end
        if (bursts && $urandom_range(599) == 0) begin
          // requests only, past the table size
          port.responses_on = 1'b0;
          port.max_out = TbIds - 4;
          port.req_pct = 100;
          cycles(TbSlots + $urandom_range(TbSlots / 2));
          port.responses_on = 1'b1;
          port.req_pct = 60;
          port.max_out = TbSlots + TbSlots / 2;
          continue;
        end
        if (name == "top_backpressure" && $urandom_range(199) == 0)
          env.sink.stall = !env.sink.stall;
        action();
        cycles($urandom_range(4));
      end
      port.release_hung();
      checkpoint(hist_check);
      if (timeouts) begin
        cycles(3 * TbSlots);
        checkpoint();
      end
    end
  endtask
endclass
