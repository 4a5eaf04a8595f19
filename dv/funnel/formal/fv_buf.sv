// Harness for gz_funnel_buf with the merge and capture control: write order, frees, read data and post count.
module fv_buf
  import gz_funnel_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input logic [63:0] free_i
);

  `include "gz_assert.svh"

  localparam int unsigned Inputs = 2;
  // The proofs take eight entries (or FV_ENTRIES), so each bank is the RAM
  // wrapper's flop form. The simulator keeps the smallest legal size, 1,024,
  // on the macros, because the capture control refuses less.
`ifdef FV_ENTRIES
  localparam int unsigned Entries = `FV_ENTRIES;
`elsif FORMAL
  localparam int unsigned Entries = 8;
`else
  localparam int unsigned Entries = 1024;
`endif
  localparam int unsigned AddrW = $clog2(Entries);
  localparam int unsigned LvlW = AddrW + 1;

  cfg_t                        cfg_q;
  logic [Inputs-1:0]           in_req;
  logic [Inputs-1:0][RecW-1:0] in_head;
  logic [Inputs-1:0]           in_grant;
  logic                        queue_valid;
  trig_evt_t                   queue_head;
  logic                        queue_pop;
  trig_evt_t                   cap_evt;
  logic                        arm;
  logic                        disarm;
  logic                        capture;
  logic                        fetch;
  logic                        rdptr_we;
  logic [       AddrW-1:0]     rdptr_wdata;
  logic                        open;
  logic                        start_pend;
  start_rec_t                  start_rec;
  logic                        stop_pend;
  stop_rec_t                   stop_rec;
  logic                        start_grant;
  logic                        cap_grant;
  logic                        stop_grant;
  logic                        ord_grant;
  logic [       AddrW-1:0]     wr_addr;
  logic                        wr_valid;
  entry_t                      wr_entry;
  logic [       AddrW-1:0]     rdptr;
  logic                        fetch_ok;
  run_state_e                  state;
  cap_status_t                 status;
  logic [         TsW-1:0]     now;
  logic                        irq_stopped;
  logic                        irq_level;
  logic                        rd_load;
  logic                        rd_done;
  entry_t                      hold;

  // REGISTER FILE MODEL
  // One command a cycle, each only where the register file accepts it, and
  // none while a fetch waits for its data. The applied setup changes at ARM.
  // A long capture has no capture trigger and is rarely disarmed, so the
  // buffer fills in simulation too.
  logic                        capturing;
  logic                        long_q;
  logic                        fetch_busy_q;
  logic                        cap_pend_q;  // the matrix's capture register
  logic [               2:0]   command;
  logic [        PtrW-1:0]     post_count;
  logic [        PtrW-1:0]     post_wide;

  assign capturing = state == StArmed || state == StPost;
  assign command   = free_i[2:0];
  assign arm       = command == 3'd1 && !capturing && !status.busy && !fetch_busy_q;
  assign disarm    = command == 3'd2 && capturing && &free_i[7:3] && (!long_q || &free_i[63:56])
                     && !fetch_busy_q;
  assign fetch     = command == 3'd3 && fetch_ok && !fetch_busy_q;
  assign rdptr_we  = command == 3'd4 && !cfg_q.fifo && !fetch_busy_q;
  assign capture   = state == StArmed && !cap_pend_q && &free_i[11:8] && !long_q;

  // Mostly short post counts, so that captures end often in simulation too.
  // FV_SHORT_POST keeps only these, from 0 to 7.
  assign post_wide  = free_i[39:26];
`ifdef FV_SHORT_POST
  assign post_count = PtrW'(free_i[16:14]);
`else
  assign post_count = !free_i[40] ? PtrW'(free_i[16:14])
                    : (post_wide > PtrW'(Entries - 2)) ? PtrW'(Entries - 2) : post_wide;
`endif

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q        <= '0;
      long_q       <= 1'b0;
      fetch_busy_q <= 1'b0;
      cap_pend_q   <= 1'b0;
    end else begin
      if (arm) begin
        long_q           <= &free_i[25:24];
        cfg_q.fifo       <= free_i[12];
        cfg_q.stop_full  <= free_i[13];
        cfg_q.post_count <= post_count;
      end
      if (fetch) begin
        fetch_busy_q <= 1'b1;
      end else if (rd_done) begin
        fetch_busy_q <= 1'b0;
      end
      if (capture) begin
        cap_pend_q <= 1'b1;
      end else if (cap_grant) begin
        cap_pend_q <= 1'b0;
      end
    end
  end

  // STIMULUS
  assign in_req      = free_i[18:17];
  assign queue_valid = free_i[19];
  assign rdptr_wdata = AddrW'(free_i[63:40]);
  assign queue_head  = trig_evt_t'(free_i[63:20]);
  assign cap_evt     = trig_evt_t'(~free_i[63:20]);

`ifdef FORMAL
  (* anyseq *) logic [Inputs-1:0][RecW-1:0] data_any;
  assign in_head = data_any;
`else
  for (genvar n = 0; n < Inputs; n++) begin : g_data
    assign in_head[n] = {free_i[31:0], free_i[63:32], ~free_i[31:0], free_i[63:32]} ^ RecW'(n);
  end
`endif

  gz_funnel_arb #(
      .Inputs(Inputs)
  ) u_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .arm_i        (arm),
      .open_i       (open),
      .in_req_i     (in_req),
      .in_head_i    (in_head),
      .in_head_old_i(free_i[21:20]),
      .in_grant_o   (in_grant),
      .queue_valid_i(queue_valid),
      .queue_head_i (queue_head),
      .queue_pop_o  (queue_pop),
      .start_pend_i (start_pend),
      .start_rec_i  (start_rec),
      .cap_pend_i   (cap_pend_q),
      .cap_evt_i    (cap_evt),
      .stop_pend_i  (stop_pend),
      .stop_rec_i   (stop_rec),
      .start_grant_o(start_grant),
      .cap_grant_o  (cap_grant),
      .stop_grant_o (stop_grant),
      .ord_grant_o  (ord_grant),
      .wr_valid_o   (wr_valid),
      .wr_entry_o   (wr_entry)
  );

  gz_funnel_cap #(
      .Inputs (Inputs),
      .Entries(Entries)
  ) u_cap (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_i        (cfg_q),
      .input_en_i   (free_i[23:22]),
      .watermark_i  (LevelW'(free_i[38:24])),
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

  gz_funnel_buf #(
      .Entries(Entries)
  ) u_buf (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .wr_valid_i(wr_valid),
      .wr_addr_i (wr_addr),
      .wr_entry_i(wr_entry),
      .rd_req_i  (fetch),
      .rd_addr_i (rdptr),
      .rd_load_o (rd_load),
      .rd_done_o (rd_done),
      .hold_o    (hold)
  );

  // WRITE MODEL
  // Every grant is written at the next edge, to the next index since ARM.
  logic [Inputs+3:0] grants;
  logic              granted_q;
  logic [ AddrW-1:0] index_q;

  assign grants = {in_grant, queue_pop, start_grant, cap_grant, stop_grant};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      granted_q <= 1'b0;
      index_q   <= '0;
    end else begin
      granted_q <= grants != '0;
      if (arm) begin
        index_q <= '0;
      end else if (wr_valid) begin
        index_q <= index_q + 1'b1;
      end
    end
  end

  // FETCH MODEL
  // The fetch index and the cycles since the fetch; the load is due 2 or 3
  // cycles after it.
  logic [AddrW-1:0] fetch_index_q;
  logic [      1:0] age_q;
  logic             loaded_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_index_q <= '0;
      age_q         <= '0;
      loaded_q      <= 1'b0;
    end else begin
      if (fetch) begin
        fetch_index_q <= rdptr;
        age_q         <= 2'd1;
      end else if (rd_done) begin
        age_q <= '0;
      end else if (age_q != '0 && age_q != 2'd3) begin
        age_q <= age_q + 1'b1;
      end
      if (fetch) begin
        loaded_q <= 1'b0;
      end else if (rd_load) begin
        loaded_q <= 1'b1;
      end
    end
  end

  // HELD ENTRIES
  // In FIFO mode an entry is held from its write until the load of its
  // fetch. The entry freed at the last edge may not be written at this one,
  // as it is granted again one edge after its free at the earliest.
  logic [Entries-1:0] held_q;
  logic               freed_q;
  logic [  AddrW-1:0] freed_index_q;
  logic               freed_late_q;
  logic [  AddrW-1:0] freed_late_index_q;
  logic               free;
  logic [   LvlW-1:0] held_count;

  assign free = rd_load && cfg_q.fifo;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q             <= '0;
      freed_q            <= 1'b0;
      freed_index_q      <= '0;
      freed_late_q       <= 1'b0;
      freed_late_index_q <= '0;
    end else begin
      freed_q            <= free;
      freed_index_q      <= fetch_index_q;
      freed_late_q       <= freed_q;
      freed_late_index_q <= freed_index_q;
      if (arm || !cfg_q.fifo) begin
        held_q <= '0;
      end else begin
        if (free) begin
          held_q[fetch_index_q] <= 1'b0;
        end
        if (wr_valid) begin
          held_q[wr_addr] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    held_count = '0;
    for (int i = 0; i < Entries; i++) begin
      held_count += LvlW'(held_q[i]);
    end
  end

  // REFERENCE BUFFER
  // The last entry written at each index, and whether any was since reset.
  entry_t             ref_q      [Entries];
  logic [Entries-1:0] written_q;
  entry_t             expect_q;
  logic               expect_valid_q;

  always_ff @(posedge clk_i) begin
    if (wr_valid) begin
      ref_q[wr_addr] <= wr_entry;
    end
    if (rd_load) begin
      expect_q <= ref_q[fetch_index_q];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q      <= '0;
      expect_valid_q <= 1'b0;
    end else begin
      if (wr_valid) begin
        written_q[wr_addr] <= 1'b1;
      end
      if (rd_load) begin
        expect_valid_q <= written_q[fetch_index_q];
      end
    end
  end

  // POST COUNT MODEL
  // Writes since the capture record was written, counted up to a limit above
  // any legal POST_COUNT, and the STOP record's entry count since ARM.
  localparam int unsigned PostW = $clog2(Entries);
  localparam int unsigned LowW = 4;

  logic             cap_write;
  logic             stop_write;
  logic             captured_q;
  logic             cap_written_q;
  logic             stop_written_q;
  logic [PostW-1:0] post_q;
  logic [ LowW-1:0] entries_q;
  trig_rec_t        trig_written;
  stop_rec_t        stop_written;

  assign trig_written = trig_rec_t'(wr_entry.rec);
  assign cap_write    = wr_valid && wr_entry.tag.kind == KindTrigger && trig_written.capture;
  assign stop_write   = wr_valid && wr_entry.tag.kind == KindStop;
  assign stop_written = stop_rec_t'(wr_entry.rec);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      captured_q     <= 1'b0;
      cap_written_q  <= 1'b0;
      stop_written_q <= 1'b0;
      post_q         <= '0;
      entries_q      <= '0;
    end else if (arm) begin
      captured_q     <= 1'b0;
      cap_written_q  <= 1'b0;
      stop_written_q <= 1'b0;
      post_q         <= '0;
      entries_q      <= '0;
    end else begin
      if (capture) begin
        captured_q <= 1'b1;
      end
      if (cap_write) begin
        cap_written_q <= 1'b1;
      end
      if (stop_write) begin
        stop_written_q <= 1'b1;
      end
      if (cap_written_q && wr_valid && post_q != '1) begin
        post_q <= post_q + 1'b1;
      end
      if (wr_valid) begin
        entries_q <= entries_q + 1'b1;
      end
    end
  end

  // FULL MODEL
  // The granted level plus the entries kept for the capture record and STOP,
  // as they stand after the last edge, and the stops due at the last edge.
  logic            ordinary;
  logic            cap_granted_q;
  logic [PtrW-1:0] ordinary_q;  // ordinary grants since the capture record's
  logic            post_end;
  logic [LvlW+1:0] taken;
  logic            full;
  logic            full_q;
  logic            was_capturing_q;
  logic            disarm_q;
  logic            post_end_q;

  assign ordinary = in_grant != '0 || queue_pop;
  assign taken    = (LvlW + 2)'(held_count) + (LvlW + 2)'(cfg_q.fifo && granted_q)
                    + (cap_granted_q ? (LvlW + 2)'(1) : (LvlW + 2)'(2));
  assign full     = taken >= (LvlW + 2)'(Entries);
  assign post_end = capturing && (cap_grant && cfg_q.post_count == '0
                                  || ordinary && cap_granted_q
                                     && ordinary_q + 1'b1 == cfg_q.post_count);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cap_granted_q   <= 1'b0;
      ordinary_q      <= '0;
      full_q          <= 1'b0;
      was_capturing_q <= 1'b0;
      disarm_q        <= 1'b0;
      post_end_q      <= 1'b0;
    end else begin
      if (arm) begin
        cap_granted_q <= 1'b0;
        ordinary_q    <= '0;
      end else if (cap_grant) begin
        cap_granted_q <= 1'b1;
        ordinary_q    <= '0;
      end else if (ordinary && cap_granted_q) begin
        ordinary_q <= ordinary_q + 1'b1;
      end
      full_q          <= cfg_q.fifo && capturing && full;
      was_capturing_q <= capturing;
      disarm_q        <= disarm;
      post_end_q      <= post_end;
    end
  end

  // PROPERTIES
  typedef struct packed {
    logic one_grant;
    logic write_grant;
    logic write_index;
    logic bank_apart;
    logic load_time;
    logic load_due;
  } write_t;

  typedef struct packed {
    logic no_overwrite;
    logic regrant_gap;
    logic fetch_held;
    logic level;
  } free_t;

  typedef struct packed {
    logic record_once;
    logic record_first;
    logic post_bound;
    logic post_exact;
    logic stop_last;
    logic stop_entries;
  } post_t;

  typedef struct packed {
    logic stop_when;
    logic stop_reason;
    logic bound;
    logic no_room;
    logic room_grant;
    logic record_granted;
    logic post_left;
  } full_t;

  write_t       write;
  free_t        held;
  post_t        post;
  full_t        ending;
  logic         read_data;
  logic         stop_due;
  stop_reason_e reason_due;

  always_comb begin
    write.one_grant    = (grants & (grants - 1'b1)) == '0;
    write.write_grant  = wr_valid == granted_q;
    write.write_index  = !wr_valid || wr_addr == index_q;
    write.bank_apart   = (u_buf.bank_we & u_buf.bank_re) == '0;
    write.load_time    = !rd_load || (age_q >= 2'd2 && !loaded_q);
    write.load_due     = age_q != 2'd3 || loaded_q || rd_load;

    held.no_overwrite  = !(cfg_q.fifo && wr_valid) || !held_q[wr_addr];
    held.regrant_gap   = !(cfg_q.fifo && wr_valid && freed_q) || wr_addr != freed_index_q;
    held.fetch_held    = !(cfg_q.fifo && fetch) || held_q[rdptr];
    held.level         = !cfg_q.fifo || LvlW'(status.level) == held_count;

    post.record_once   = !cap_write || !cap_written_q;
    post.record_first  = !stop_write || !captured_q || cap_written_q;
    post.post_bound    = !(cap_written_q && wr_valid && !stop_write)
                         || PtrW'(post_q) < cfg_q.post_count;
    post.post_exact    = !(stop_write && stop_written.reason == StopPostCount)
                         || cap_written_q && PtrW'(post_q) == cfg_q.post_count;
    post.stop_last     = !stop_written_q || !wr_valid;
    post.stop_entries  = !stop_write || LowW'(stop_written.entries) == entries_q + 1'b1;

    read_data          = !(rd_done && expect_valid_q) || hold == expect_q;

    // A capture ends at exactly the edges its reasons give, named by the
    // first of them, and an ordinary grant needs room in FIFO mode.
    stop_due              = disarm_q || post_end_q || cfg_q.fifo && cfg_q.stop_full && full;
    reason_due            = disarm_q ? StopDisarm : post_end_q ? StopPostCount : StopFull;
    ending.stop_when      = !was_capturing_q || (state == StStopped) == stop_due;
    ending.stop_reason    = !(was_capturing_q && state == StStopped) || status.reason == reason_due;
    ending.bound          = !(cfg_q.fifo && capturing) || taken <= (LvlW + 2)'(Entries);
    ending.no_room        = !ordinary || capturing && !(cfg_q.fifo && full);
    ending.room_grant     = !(capturing && !(cfg_q.fifo && full) && (in_req != '0 || queue_valid)
                              && !start_pend && !cap_pend_q) || ordinary;

    // The model's capture record and post count agree with the capture
    // control, for the induction.
    ending.record_granted = cap_granted_q == u_cap.cap_done_q
                            && (state != StPost || u_cap.cap_pend_q || cap_granted_q);
    ending.post_left      = !(capturing && cap_granted_q)
                            || ordinary_q < cfg_q.post_count
                               && u_cap.post_left_q == cfg_q.post_count - ordinary_q;
  end

  // FIFO INVARIANTS
  // The held entries are the level's window below the write pointer, the
  // read pointer is one past the oldest while its fetch is in flight, and
  // the granted level leaves room for the funnel records still to come.
  typedef struct packed {
    logic window;
    logic read_pointer;
    logic committed;
    logic room;
    logic kept;
    logic records;
    logic read_pipe;
  } fifo_inv_t;

  fifo_inv_t        fifo_inv;
  logic [LvlW-1:0]  level;
  logic [AddrW-1:0] oldest;
  logic             reading;
  logic [LvlW+1:0]  reserved;

  assign level   = u_cap.level_q;
  assign oldest  = u_cap.wrptr_q - AddrW'(level);
  assign reading = fetch_busy_q && !loaded_q;
  assign reserved = (LvlW + 2)'(u_cap.glevel_q)
                    + (LvlW + 2)'(u_cap.stop_pend_q || capturing)
                    + (LvlW + 2)'(u_cap.cap_pend_q || (capturing && !u_cap.cap_done_q));

  always_comb begin
    fifo_inv.window = 1'b1;
    for (int i = 0; i < Entries; i++) begin
      fifo_inv.window &= held_q[i] == (cfg_q.fifo && LvlW'(AddrW'(u_cap.wrptr_q - 1'b1 - AddrW'(i))) < level);
    end
    fifo_inv.read_pointer = !cfg_q.fifo || u_cap.rdptr_q == oldest + AddrW'(reading)
                            && (!reading || fetch_index_q == oldest && level != '0);
    fifo_inv.committed    = cfg_q.fifo ? u_cap.glevel_q == level + LvlW'(u_cap.wr_pend_q)
                                       : u_cap.glevel_q == '0;
    fifo_inv.room         = u_cap.room_q == (u_cap.fill < (LvlW + 1)'(Entries));
    fifo_inv.kept         = !cfg_q.fifo || reserved <= (LvlW + 2)'(Entries);
    fifo_inv.records      = u_cap.cap_pend_q == cap_pend_q && !(u_cap.cap_pend_q && u_cap.cap_done_q)
                            && (!u_cap.stop_pend_q || state == StStopped)
                            && (!u_cap.cap_pend_q || state != StArmed)
                            && (!u_cap.cap_done_q || state != StArmed)
                            && (!u_cap.start_pend_q || state == StArmed && u_cap.glevel_q == '0
                                && level == '0 && !u_cap.wr_pend_q && u_cap.wrptr_q == '0);
    fifo_inv.read_pipe    = fetch_busy_q == (u_buf.rd_pend_q || u_buf.rd_load_q || u_buf.rd_done_q)
                            && (!u_buf.rd_done_q || loaded_q)
                            && (!(u_buf.rd_pend_q || u_buf.rd_load_q) || !loaded_q)
                            && (!fetch_busy_q || u_buf.rd_addr_q == fetch_index_q);
  end

  // PROOF FORM
`ifdef FORMAL
  fv_start u_start (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  // RAM INVARIANTS
`ifdef FV_DATA
  // Every word written since reset holds its reference entry, and the read
  // in flight has its fetch's index and, once read, its data.
  localparam int unsigned Rows = Entries / 2;

  logic [Entries-1:0] ram_ok;
  logic               read_addr_ok;
  logic               read_word_ok;
  logic               in_flight;
  logic               read_pipe_ok;

  for (genvar b = 0; b < 2; b++) begin : g_bank
    for (genvar row = 0; row < Rows; row++) begin : g_row
      localparam int unsigned Index = row * 2 + b;
      assign ram_ok[Index] = !written_q[Index]
                             || u_buf.g_bank[b].u_ram.g_flops.mem_q[row] == ref_q[Index];
    end
  end

  assign in_flight    = u_buf.rd_pend_q || u_buf.rd_load_q || u_buf.rd_done_q;
  assign read_pipe_ok = fetch_busy_q == in_flight
                        && $countones({u_buf.rd_pend_q, u_buf.rd_load_q, u_buf.rd_done_q}) <= 1;
  assign read_addr_ok = !in_flight || u_buf.rd_addr_q == fetch_index_q;
  assign read_word_ok = !u_buf.rd_load_q || !written_q[fetch_index_q]
                        || u_buf.bank_rdata[fetch_index_q[0]] == ref_q[fetch_index_q];
`endif

  always_comb begin
    if (rst_ni) begin
`ifdef FV_WRITE
      p_write : assert (&write);
`elsif FV_FREE
      p_free : assert (&held && &fifo_inv);
`elsif FV_POST
      p_post : assert (&post);
`elsif FV_FULL
      p_full : assert (&ending && &held && &fifo_inv);
`elsif FV_REACH
      r_fifo_full : cover (cfg_q.fifo && held_count == LvlW'(Entries));
      r_full_stop : cover (stop_write && stop_written.reason == StopFull && cap_written_q);
      r_post_stop : cover (stop_write && stop_written.reason == StopPostCount
                           && PtrW'(post_q) == PtrW'(Entries - 2));
      r_read_waits : cover (cfg_q.fifo && u_buf.rd_pend_q && u_buf.rd_blocked);
      r_write_after_free : cover (cfg_q.fifo && wr_valid && freed_late_q && cap_written_q
                                  && held_count == LvlW'(Entries - 2));
      r_read_written : cover (rd_done && expect_valid_q && !cfg_q.fifo);
      r_hold_resume : cover (cfg_q.fifo && !cfg_q.stop_full && full_q && ordinary && cap_granted_q);
`elsif FV_DATA
      // The write properties are proven by the write task and assumed here.
      a_write : assume (&write);
      p_read_data : assert (read_data && &ram_ok && read_pipe_ok && read_addr_ok && read_word_ok);
`endif
    end
  end
`endif

  // SIMULATION FORM
  `GZ_ASSERT(a_one_grant, write.one_grant)
  `GZ_ASSERT(a_write_grant, write.write_grant)
  `GZ_ASSERT(a_write_index, write.write_index)
  `GZ_ASSERT(a_bank_apart, write.bank_apart)
  `GZ_ASSERT(a_load_time, write.load_time)
  `GZ_ASSERT(a_load_due, write.load_due)
  `GZ_ASSERT(a_no_overwrite, held.no_overwrite)
  `GZ_ASSERT(a_regrant_gap, held.regrant_gap)
  `GZ_ASSERT(a_fetch_held, held.fetch_held)
  `GZ_ASSERT(a_level, held.level)
  `GZ_ASSERT(a_record_once, post.record_once)
  `GZ_ASSERT(a_record_first, post.record_first)
  `GZ_ASSERT(a_post_bound, post.post_bound)
  `GZ_ASSERT(a_post_exact, post.post_exact)
  `GZ_ASSERT(a_stop_last, post.stop_last)
  `GZ_ASSERT(a_stop_entries, post.stop_entries)
  `GZ_ASSERT(a_read_data, read_data)
  `GZ_ASSERT(a_stop_when, ending.stop_when)
  `GZ_ASSERT(a_stop_reason, ending.stop_reason)
  `GZ_ASSERT(a_full_bound, ending.bound)
  `GZ_ASSERT(a_no_room, ending.no_room)
  `GZ_ASSERT(a_room_grant, ending.room_grant)
  `GZ_ASSERT(a_fifo_invariants, &fifo_inv)
  `GZ_COVER(c_read_waits, u_buf.rd_pend_q && u_buf.rd_blocked)
  `GZ_COVER(c_fifo_full, cfg_q.fifo && held_count == LvlW'(Entries))
  `GZ_COVER(c_post_stop, stop_write && stop_written.reason == StopPostCount && post_q != '0)
  `GZ_COVER(c_disarm_in_post, stop_write && stop_written.reason == StopDisarm && cap_written_q)
  `GZ_COVER(c_hold_resume, cfg_q.fifo && !cfg_q.stop_full && full_q && ordinary)
  `GZ_COVER(c_write_after_free, cfg_q.fifo && wr_valid && freed_late_q && cap_written_q
                                && held_count == LvlW'(Entries - 2))

endmodule
