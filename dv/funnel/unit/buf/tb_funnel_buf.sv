// Unit testbench of the funnel trace buffer against a model of its contract.
module tb_funnel_buf #(
    parameter int unsigned Entries = 4096
);
  import gz_funnel_pkg::*;

  localparam int unsigned AddrW = $clog2(Entries);
  localparam int Watchdog = 2_000_000;
  localparam int CheckW = EntryW;
  localparam int RandomCycles = 100000;

  typedef enum int {
    ReadIdle,
    ReadPending,  // request registered, bank read not yet done
    ReadLoad,  // RAM output valid in this cycle
    ReadDone
  } read_stage_e;

`include "tb_funnel_cycle.svh"

  // DUT
  logic             wr_valid;
  logic [AddrW-1:0] wr_addr;
  entry_t           wr_entry;
  logic             rd_req;
  logic [AddrW-1:0] rd_addr;
  logic             rd_load;
  logic             rd_done;
  entry_t           hold;

  gz_funnel_buf #(
      .Entries(Entries)
  ) u_dut (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .wr_valid_i(wr_valid),
      .wr_addr_i (wr_addr),
      .wr_entry_i(wr_entry),
      .rd_req_i  (rd_req),
      .rd_addr_i (rd_addr),
      .rd_load_o (rd_load),
      .rd_done_o (rd_done),
      .hold_o    (hold)
  );

  // REQUESTS
  // A directed write or read for the coming cycle; the random driver fills
  // the cycles without one.
  logic   cmd_wr = 1'b0;
  int     cmd_wr_index = 0;
  logic   cmd_rd = 1'b0;
  int     cmd_rd_index = 0;
  logic   random_on = 1'b0;
  int     p_wr = 500;  // per mille
  int     p_rd = 100;  // per mille
  int     p_jump = 10;  // per mille of writes that leave the sequence

  logic   did_wr;
  logic   did_rd;

  // REFERENCE MODEL
  entry_t      mem[int];
  int          written[$];  // indexes with data, for reads
  int          next_index = 0;
  logic        last_wr = 1'b0;
  logic        last_bank = 1'b0;
  read_stage_e stage = ReadIdle;
  int          read_index = 0;
  int          rd_next = 0;  // first cycle a new request may come in
  entry_t      snapshot;
  entry_t      hold_exp;

  // statistics
  int n_reads = 0;
  int n_waits = 0;
  int n_beside = 0;  // reads beside a write to the other bank
  int n_fresh = 0;  // reads of an entry written at the edge before the read
  int n_stale = 0;  // reads of an entry written again at the load edge

  function automatic entry_t random_entry();
    entry_t e;
    e.tag = TagW'($urandom());
    e.rec = {$urandom(), $urandom(), $urandom(), $urandom()};
    return e;
  endfunction

  task automatic model_reset();
    mem.delete();
    written.delete();
    next_index = 0;
    last_wr = 1'b0;
    stage = ReadIdle;
    rd_next = 0;
    hold_exp = '0;
  endtask

  // DRIVER
  task automatic drive();
    int index;
    logic go;

    wr_valid = 1'b0;
    wr_addr = '0;
    wr_entry = '0;
    rd_req = 1'b0;
    rd_addr = '0;
    did_wr = 1'b0;
    did_rd = 1'b0;

    // write, never to the bank written in the cycle before
    go = 1'b0;
    index = 0;
    if (cmd_wr) begin
      go = 1'b1;
      index = cmd_wr_index;
      cmd_wr = 1'b0;
    end else if (random_on && $urandom_range(999) < p_wr) begin
      go = 1'b1;
      index = ($urandom_range(999) < p_jump) ? $urandom_range(Entries - 1) : next_index;
      if (last_wr && index[0] == last_bank) go = 1'b0;
    end
    if (go) begin
      wr_valid = 1'b1;
      wr_addr = AddrW'(index);
      wr_entry = random_entry();
      next_index = (index + 1) % Entries;
      did_wr = 1'b1;
    end

    // read request, one at a time as the register file issues them
    if (stage == ReadIdle && cyc >= rd_next) begin
      if (cmd_rd) begin
        rd_req = 1'b1;
        rd_addr = AddrW'(cmd_rd_index);
        cmd_rd = 1'b0;
      end else if (random_on && written.size() != 0 && $urandom_range(999) < p_rd) begin
        rd_req = 1'b1;
        case ($urandom_range(2))
          0: rd_addr = AddrW'(written[written.size()-1]);
          1: rd_addr = AddrW'(next_index);
          default: rd_addr = AddrW'(written[$urandom_range(written.size() - 1)]);
        endcase
        if (!mem.exists(int'(rd_addr))) rd_addr = AddrW'(written[0]);
      end
      did_rd = rd_req;
    end
  endtask

  // The edge at the end of the current cycle
  task automatic model_edge();
    int index;
    index = int'(wr_addr);
    if (wr_valid) begin
      if (stage == ReadLoad && index == read_index) n_stale++;
      if (!mem.exists(index)) written.push_back(index);
      mem[index] = wr_entry;
    end
    last_wr = wr_valid;
    last_bank = wr_addr[0];

    case (stage)
      ReadPending: begin
        if (wr_valid && wr_addr[0] == 1'(read_index)) begin
          n_waits++;
          if (index == read_index) n_fresh++;
        end else begin
          if (wr_valid) n_beside++;
          snapshot = mem[read_index];
          stage = ReadLoad;
        end
      end
      ReadLoad: begin
        hold_exp = snapshot;
        stage = ReadDone;
      end
      ReadDone: begin
        stage = ReadIdle;
        rd_next = cyc + 2;
      end
      default: ;
    endcase
    if (rd_req) begin
      stage = ReadPending;
      read_index = int'(rd_addr);
      n_reads++;
    end
  endtask

  // CHECKS OF A CYCLE
  task automatic check_cycle();
    check("rd_load", EntryW'(rd_load), EntryW'(stage == ReadLoad));
    check("rd_done", EntryW'(rd_done), EntryW'(stage == ReadDone));
    check("hold", hold, hold_exp);
  endtask

  task automatic do_reset();
    checking = 1'b0;
    rst_n = 1'b0;
    wr_valid = 1'b0;
    rd_req = 1'b0;
    wr_addr = '0;
    rd_addr = '0;
    wr_entry = '0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    model_reset();
    checking = 1'b1;
  endtask

  task automatic write_at(int index);
    cmd_wr = 1'b1;
    cmd_wr_index = index;
    step();
  endtask

  task automatic idle_until_free();
    while (stage != ReadIdle || cyc < rd_next) step();
  endtask

  // DIRECTED CASES
  task automatic test_directed();
    int     c0;
    entry_t old_entry;

    // reset values
    check("hold after reset", hold, '0);
    check("rd_load after reset", EntryW'(rd_load), '0);
    check("rd_done after reset", EntryW'(rd_done), '0);

    // fill the first entries of both banks and one row high up
    for (int i = 0; i < 8; i++) write_at(i);
    step();
    write_at(Entries - 2);
    step();
    write_at(Entries - 1);
    step();

    // read with no write: load two cycles after the request, done one later
    cmd_rd = 1'b1;
    cmd_rd_index = 3;
    step();
    expect_true("request issued", did_rd);
    c0 = cyc - 1;
    step();
    expect_true("load two cycles after the request", rd_load == 1'b1 && cyc == c0 + 2);
    step();
    expect_true("done three cycles after the request", rd_done == 1'b1);
    check("entry 3 read", hold, mem[3]);
    step();
    expect_true("done for one cycle", rd_done == 1'b0);
    idle_until_free();

    // a write to the same bank in the cycle after the request delays the read
    cmd_rd = 1'b1;
    cmd_rd_index = 4;
    step();
    c0 = cyc - 1;
    write_at(6);
    expect_true("no load while the write holds the bank", rd_load == 1'b0);
    step();
    expect_true("load three cycles after the request", rd_load == 1'b1 && cyc == c0 + 3);
    step();
    expect_true("done four cycles after the request", rd_done == 1'b1);
    check("entry 4 after a wait", hold, mem[4]);
    idle_until_free();

    // a write to the other bank does not delay the read
    cmd_rd = 1'b1;
    cmd_rd_index = 2;
    step();
    c0 = cyc - 1;
    write_at(5);
    expect_true("load beside a write", rd_load == 1'b1 && cyc == c0 + 2);
    idle_until_free();
    check("entry 2 beside a write", hold, mem[2]);

    // the entry written in the cycle after the request is read with its new data
    cmd_rd = 1'b1;
    cmd_rd_index = 6;
    step();
    write_at(6);
    idle_until_free();
    check("new data of a write before the read", hold, mem[6]);

    // a write at the load edge comes after the read
    cmd_rd = 1'b1;
    cmd_rd_index = 7;
    step();
    step();
    old_entry = mem[7];
    write_at(7);
    idle_until_free();
    check("old data of a write after the read", hold, old_entry);

    // reads of the last row of each bank
    cmd_rd = 1'b1;
    cmd_rd_index = Entries - 1;
    step();
    idle_until_free();
    check("last entry", hold, mem[Entries-1]);
    cmd_rd = 1'b1;
    cmd_rd_index = Entries - 2;
    step();
    idle_until_free();
    check("entry before the last", hold, mem[Entries-2]);

    // writes every cycle in turn to the banks, with reads among them
    for (int i = 0; i < 200; i++) begin
      cmd_wr = 1'b1;
      cmd_wr_index = (16 + i) % Entries;
      if (stage == ReadIdle && cyc >= rd_next) begin
        cmd_rd = 1'b1;
        cmd_rd_index = (16 + i + (i % 3) - 1) % Entries;
        if (!mem.exists(cmd_rd_index)) cmd_rd_index = 0;
      end
      step();
    end
    steps(6);
    expect_true("reads waited among streamed writes", n_waits > 10);
  endtask

  // SEEDED RANDOM RUN
  task automatic test_random(int cycles);
    random_on = 1'b1;
    for (int i = 0; i < cycles; i++) begin
      if (i % 5000 == 0) begin
        p_wr = $urandom_range(2) == 0 ? 1000 : $urandom_range(100, 900);
        p_rd = $urandom_range(50, 1000);
        p_jump = $urandom_range(30);
      end
      step();
    end
    random_on = 1'b0;
    steps(8);
    $display("random: %0d reads, %0d waited, %0d beside a write", n_reads, n_waits, n_beside);
    $display("random: %0d of data written in the wait, %0d written again at the load edge",
             n_fresh, n_stale);
    expect_true("random: reads", n_reads > 1000);
    expect_true("random: reads that waited", n_waits > 100);
    expect_true("random: reads beside a write", n_beside > 100);
  endtask

endmodule
