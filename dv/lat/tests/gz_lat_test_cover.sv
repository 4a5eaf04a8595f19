// Directed tests for cover points the traffic tests reach rarely or never.
class lat_test_cover extends lat_test;
  function new(string name, virtual gz_lat_if vif);
    super.new(name, vif);
  endfunction

  virtual task body();
    case (name)
      "top_cover_halt_disarm": halt_disarm();
      "top_cover_four_records": four_records();
      "top_cover_write_arm": write_then_arm();
      default: error("unknown test");
    endcase
  endtask

  // DISARM with halt_i high at the edge that ends its access phase
  task disarm_at_halt();
    fork
      disarm();
      begin
        @(posedge vif.penable);
        vif.halt = 1'b1;
        env.apb.drive_point();
        vif.halt = 1'b0;
      end
    join
  endtask

  // HALT AND DISARM
  // Each round ends one armed run with DISARM and halt_i at one edge, which
  // must leave the block DISARMED with no halted interrupt, and one with a
  // halt alone, left by ARM or DISARM.
  task halt_disarm();
    require = '{"halt_and_disarm", "halt", "arm_from_halted", "disarm"};
    random_cfg(1'b0);
    irq_enable = IrqMask;
    configure();
    port.enable = 1'b1;
    for (int round = 0; round < 6; round++) begin
      arm();
      cycles($urandom_range(60, 10));
      disarm_at_halt();
      read_any(RegStatus);
      read_any(RegIrqStatus);
      cycles($urandom_range(20, 1));
      arm();
      cycles($urandom_range(60, 10));
      halt_pulse($urandom_range(3, 1));
      cycles($urandom_range(20, 1));
      read_any(RegStatus);
      read_any(RegIrqStatus);
      write(RegIrqStatus, 32'(1) << IrqHalted);
      if (round % 2) disarm_at_halt();
      else arm();
      read_any(RegStatus);
      cycles($urandom_range(40, 10));
      disarm();
    end
    checkpoint();
  endtask

  // FOUR RECORDS AT ONE EDGE
  // Every completion is slow and many requests are duplicates, so most edges
  // carry three records. Hung transactions of TIMEOUT 16 add timeout records,
  // some of them at the edge of three handshake records.
  task four_records();
    require = '{"records_four_one_edge", "records_three_one_edge", "timeout_record"};
    for (int c = 0; c < Classes; c++) begin
      cfg.slow[c] = '0;
      cfg.timeout[c] = 32'd16;
    end
    for (int i = 0; i < 128; i++) cfg.class_map[i] = 3'(i % 8);
    cfg.evt_en = 7'h7F;
    settle = 16'd0;
    configure();
    arm();
    port.rsp_pct = 100;
    port.req_pct = 100;
    port.any_channel = 1'b1;
    port.dup_pct = 40;
    port.orphan_pct = 10;
    port.hang_pct = 4;
    port.max_out = TbSlots / 2;
    env.sink.ready_pct = 100;
    port.enable = 1'b1;
    for (int round = 0; round < 4; round++) begin
      cycles(600);
      port.release_hung();
      checkpoint();
      port.enable = 1'b1;
    end
  endtask
  // CONFIGURATION WRITE BACK TO BACK WITH ARM
  // The transfer before each ARM writes a class word or a class map word, so
  // the ARM must load the shadow value written two edges before it. Armed
  // handshakes have left the pipeline before the write.
  task write_then_arm();
    require = '{"arm", "disarm"};
    random_cfg(1'b0);
    configure();
    port.enable = 1'b1;
    for (int round = 0; round < 8; round++) begin
      int unsigned c;
      int unsigned k;
      c = $urandom_range(Classes - 1);
      k = $urandom_range(15);
      if (round % 2) begin
        cfg.slow[c] = 32'($urandom_range(60, 5));
        write(class_cfg_addr(c, CfgSlow), cfg.slow[c]);
      end else begin
        for (int j = 0; j < 8; j++) cfg.class_map[8*k+j] = 3'($urandom());
        write_class_map(k);
      end
      arm();
      cycles($urandom_range(200, 50));
      disarm();
      cycles(20);
    end
    checkpoint();
  endtask

endclass
