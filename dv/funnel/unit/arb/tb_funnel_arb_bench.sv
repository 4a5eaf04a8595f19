// Merge of one size against a model of its rules: directed cases, then random requests.
module tb_funnel_arb_bench
  import gz_funnel_pkg::*;
#(
    parameter int unsigned Inputs = 16
) (
    input  logic clk_i,
    output bit   done_o,
    output int   errors_o
);

  localparam int Reqs = Inputs + 1;

  // Grant kinds of the model
  localparam int GrantNone = 0;
  localparam int GrantStart = 1;
  localparam int GrantCap = 2;
  localparam int GrantStop = 3;
  localparam int GrantOrd = 4;

  // DUT
  logic                        rst_n = 1'b0;
  logic                        arm = 1'b0;
  logic                        open = 1'b0;
  logic [Inputs-1:0]           in_req = '0;
  logic [Inputs-1:0][RecW-1:0] in_head = '0;
  logic [Inputs-1:0]           in_head_old = '0;
  logic [Inputs-1:0]           in_grant;
  logic                        queue_valid = 1'b0;
  trig_evt_t                   queue_head = '0;
  logic                        queue_pop;
  logic                        start_pend = 1'b0;
  start_rec_t                  start_rec = '0;
  logic                        cap_pend = 1'b0;
  trig_evt_t                   cap_evt = '0;
  logic                        stop_pend = 1'b0;
  stop_rec_t                   stop_rec = '0;
  logic                        start_grant;
  logic                        cap_grant;
  logic                        stop_grant;
  logic                        ord_grant;
  logic                        wr_valid;
  entry_t                      wr_entry;

  gz_funnel_arb #(
      .Inputs(Inputs)
  ) dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .arm_i        (arm),
      .open_i       (open),
      .in_req_i     (in_req),
      .in_head_i    (in_head),
      .in_head_old_i(in_head_old),
      .in_grant_o   (in_grant),
      .queue_valid_i(queue_valid),
      .queue_head_i (queue_head),
      .queue_pop_o  (queue_pop),
      .start_pend_i (start_pend),
      .start_rec_i  (start_rec),
      .cap_pend_i   (cap_pend),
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

  // ERRORS
  tb_funnel_unit_pkg::bench_log #(EntryW) report = new($sformatf("Inputs=%0d", Inputs));

  // MODEL
  // The entry formats are written out bit by bit from the specification,
  // without the package's record types.
  int                 last_exp = Reqs - 1;  // requester granted last
  logic               wr_valid_exp = 1'b0;
  logic [EntryW-1:0]  wr_entry_exp = '0;
  bit                 reset_seen = 1'b0;

  int                 grant_log[$];  // ordinary grants in order, for the directed cases
  int                 kind_count[5];
  int                 seen_wrap = 0;
  int                 seen_blocked = 0;
  int                 seen_closed = 0;

  function automatic logic [Reqs-1:0] requests();
    return {queue_valid, in_req};
  endfunction

  // The first requester after the last one granted, counting upwards and
  // wrapping from Inputs to 0
  function automatic int next_requester(logic [Reqs-1:0] req, int last);
    for (int step = 1; step <= Reqs; step++) begin
      int r;
      r = (last + step) % Reqs;
      if (req[r]) return r;
    end
    return -1;
  endfunction

  function automatic logic [RecW-1:0] trigger_bits(trig_evt_t evt, logic capture);
    logic [RecW-1:0] rec;
    rec        = '0;
    rec[63:0]  = evt.time_stamp;
    rec[67:64] = evt.channels;
    rec[72:68] = evt.source;
    rec[73]    = capture;
    return rec;
  endfunction

  function automatic logic [TagW-1:0] tag_bits(logic [1:0] kind, logic old, int src);
    logic [TagW-1:0] tag;
    tag        = '0;
    tag[15:14] = kind;
    tag[13]    = old;
    tag[3:0]   = 4'(src);
    return tag;
  endfunction

  always @(posedge clk_i) begin
    if (!rst_n) begin
      last_exp = Reqs - 1;
      wr_valid_exp = 1'b0;
      if (reset_seen) report.check("wr_valid_o in reset", EntryW'(wr_valid), '0);
      reset_seen = 1'b1;
    end else begin
      int                kind;
      int                winner;
      logic [Reqs-1:0]   req;
      logic [Inputs-1:0] in_grant_exp;
      logic              pop_exp;

      // grants of this cycle
      req = requests();
      winner = -1;
      if (start_pend) kind = GrantStart;
      else if (cap_pend) kind = GrantCap;
      else if (stop_pend) kind = GrantStop;
      else if (open && req != '0) kind = GrantOrd;
      else kind = GrantNone;
      if (kind == GrantOrd) winner = next_requester(req, last_exp);
      in_grant_exp = '0;
      pop_exp = 1'b0;
      if (winner >= 0 && winner < Inputs) in_grant_exp[winner] = 1'b1;
      if (winner == Inputs) pop_exp = 1'b1;

      report.check("start_grant_o", EntryW'(start_grant), EntryW'(kind == GrantStart));
      report.check("cap_grant_o", EntryW'(cap_grant), EntryW'(kind == GrantCap));
      report.check("stop_grant_o", EntryW'(stop_grant), EntryW'(kind == GrantStop));
      report.check("ord_grant_o", EntryW'(ord_grant), EntryW'(kind == GrantOrd));
      report.check("in_grant_o", EntryW'(in_grant), EntryW'(in_grant_exp));
      report.check("queue_pop_o", EntryW'(queue_pop), EntryW'(pop_exp));

      // write register, loaded in the cycle before
      report.check("wr_valid_o", EntryW'(wr_valid), EntryW'(wr_valid_exp));
      if (wr_valid_exp) report.check("wr_entry_o", wr_entry, wr_entry_exp);

      // counts of what was reached
      kind_count[kind]++;
      if (kind == GrantOrd && winner <= last_exp) seen_wrap++;
      if (kind != GrantOrd && kind != GrantNone && open && req != '0) seen_blocked++;
      if (!open && req != '0) seen_closed++;

      // the edge
      wr_valid_exp = kind != GrantNone;
      case (kind)
        GrantStart: wr_entry_exp = {tag_bits(2'd1, 1'b0, 0), RecW'(start_rec)};
        GrantCap: wr_entry_exp = {tag_bits(2'd2, 1'b0, 0), trigger_bits(cap_evt, 1'b1)};
        GrantStop: wr_entry_exp = {tag_bits(2'd3, 1'b0, 0), RecW'(stop_rec)};
        GrantOrd: begin
          if (winner == Inputs) begin
            wr_entry_exp = {tag_bits(2'd2, 1'b0, 0), trigger_bits(queue_head, 1'b0)};
          end else begin
            wr_entry_exp = {tag_bits(2'd0, in_head_old[winner], winner), in_head[winner]};
          end
          grant_log.push_back(winner);
        end
        default: ;
      endcase
      if (kind == GrantOrd) last_exp = winner;
      if (arm) last_exp = Reqs - 1;
    end
  end

  // STIMULUS
  function automatic logic [RecW-1:0] random_record();
    return {$urandom(), $urandom(), $urandom(), $urandom()};
  endfunction

  function automatic trig_evt_t random_event();
    trig_evt_t evt;
    evt.time_stamp = {$urandom(), $urandom()};
    evt.channels   = Channels'($urandom());
    evt.source     = SourceW'($urandom_range(17));
    return evt;
  endfunction

  // New data on every port in every cycle: the merge holds no state of it
  task automatic scramble();
    for (int n = 0; n < Inputs; n++) in_head[n] = random_record();
    in_head_old = Inputs'($urandom());
    queue_head  = random_event();
    cap_evt     = random_event();
    start_rec   = start_rec_t'(random_record());
    stop_rec    = stop_rec_t'(random_record());
  endtask

  task automatic set_requests(logic [Reqs-1:0] req);
    in_req      = req[Inputs-1:0];
    queue_valid = req[Inputs];
  endtask

  function automatic logic [Reqs-1:0] random_requests(int percent);
    logic [Reqs-1:0] req;
    for (int r = 0; r < Reqs; r++) req[r] = $urandom_range(99) < percent;
    return req;
  endfunction

  // A cycle with the given requests, no funnel record and open_i
  task automatic cycle(logic [Reqs-1:0] req, logic opened);
    @(negedge clk_i);
    scramble();
    set_requests(req);
    open       = opened;
    arm        = 1'b0;
    start_pend = 1'b0;
    cap_pend   = 1'b0;
    stop_pend  = 1'b0;
  endtask

  task automatic expect_log(string what, int expected[$]);
    if (grant_log.size() != expected.size()) begin
      report.fail($sformatf("%s: %0d grants, expected %0d", what, grant_log.size(),
                            expected.size()));
    end else begin
      for (int i = 0; i < expected.size(); i++) begin
        if (grant_log[i] != expected[i]) begin
          report.fail($sformatf("%s: grant %0d went to %0d, expected %0d", what, i, grant_log[i],
                         expected[i]));
        end
      end
    end
    grant_log.delete();
  endtask

  task automatic reset_dut();
    @(negedge clk_i);
    rst_n = 1'b0;
    set_requests('0);
    open = 1'b0;
    arm = 1'b0;
    start_pend = 1'b0;
    cap_pend = 1'b0;
    stop_pend = 1'b0;
    repeat (3) @(negedge clk_i);
    rst_n = 1'b1;
    grant_log.delete();
  endtask

  task automatic give_arm();
    @(negedge clk_i);
    scramble();
    set_requests(random_requests(50));
    open = 1'b0;
    arm = 1'b1;
    start_pend = 1'b0;
    cap_pend = 1'b0;
    stop_pend = 1'b0;
  endtask

  // DIRECTED CASES

  // After reset every requester in turn from 0, the queue as number Inputs,
  // then again from 0.
  task automatic case_order();
    int expected[$];
    reset_dut();
    for (int i = 0; i < 2 * Reqs + 3; i++) begin
      cycle('1, 1'b1);
      expected.push_back(i % Reqs);
    end
    settle_keep();
    expect_log("order after reset", expected);
  endtask

  // The idle cycles after a case, keeping the log
  task automatic settle_keep();
    cycle('0, 1'b0);
    cycle('0, 1'b0);
  endtask

  // A requester that appears behind the pointer waits for the wrap.
  task automatic case_sparse();
    int expected[$];
    int a;
    int b;
    logic [Reqs-1:0] req;
    reset_dut();
    a = 1;
    b = Reqs - 1;
    req = '0;
    req[a] = 1'b1;
    req[b] = 1'b1;
    repeat (4) cycle(req, 1'b1);
    expected = '{a, b, a, b};
    // b granted last: a and 0 both ask, 0 comes first after the wrap
    req[0] = 1'b1;
    cycle(req, 1'b1);
    expected.push_back(0);
    cycle(req, 1'b1);
    expected.push_back(a);
    settle_keep();
    expect_log("sparse requests", expected);
  endtask

  // ARM starts the round robin as after reset.
  task automatic case_arm();
    int expected[$];
    reset_dut();
    repeat (3) cycle('1, 1'b1);
    expected = '{0, 1, 2 % Reqs};
    cycle('0, 1'b0);
    give_arm();
    repeat (2) cycle('1, 1'b1);
    expected.push_back(0);
    expected.push_back(1);
    settle_keep();
    expect_log("ARM", expected);
  endtask

  // START, then the capture record, then STOP, ahead of every requester and
  // whether or not ordinary grants are open; the pointer waits.
  task automatic case_priority();
    int expected[$];
    reset_dut();
    cycle('1, 1'b1);
    expected.push_back(0);
    for (int opened = 0; opened < 2; opened++) begin
      @(negedge clk_i);
      scramble();
      set_requests('1);
      open = opened[0];
      start_pend = 1'b1;
      cap_pend = 1'b1;
      stop_pend = 1'b1;
      @(negedge clk_i);
      scramble();
      start_pend = 1'b0;
      @(negedge clk_i);
      scramble();
      cap_pend = 1'b0;
      @(negedge clk_i);
      scramble();
      stop_pend = 1'b0;
      open = 1'b0;
      @(negedge clk_i);
      report.check("no grant while closed", EntryW'(ord_grant), 0);
    end
    cycle('1, 1'b1);
    expected.push_back(1);
    settle_keep();
    expect_log("funnel records first", expected);
    if (kind_count[GrantStart] < 2 || kind_count[GrantCap] < 2 || kind_count[GrantStop] < 2) begin
      report.fail("funnel records not granted");
    end
  endtask

  // With every requester busy each is granted once in Inputs + 1 grants.
  task automatic case_fair();
    int count[Reqs];
    reset_dut();
    cycle('1, 1'b1);
    cycle(Reqs'(1) << (Reqs / 2), 1'b1);
    grant_log.delete();
    for (int i = 0; i < 5 * Reqs; i++) cycle('1, 1'b1);
    settle_keep();
    for (int w = 0; w + Reqs <= grant_log.size(); w++) begin
      for (int r = 0; r < Reqs; r++) count[r] = 0;
      for (int i = w; i < w + Reqs; i++) count[grant_log[i]]++;
      for (int r = 0; r < Reqs; r++) begin
        if (count[r] != 1) begin
          report.fail($sformatf("window %0d granted %0d %0d times", w, r, count[r]));
        end
      end
    end
    grant_log.delete();
  endtask

  // RANDOM REQUESTS
  // Funnel records wait until granted, as the capture control and the matrix
  // hold them. ARM comes only in a cycle with nothing to grant.
  task automatic random_run(int cycles);
    int req_percent;
    int open_percent;
    for (int i = 0; i < cycles; i++) begin
      @(negedge clk_i);
      if (i % 400 == 0) begin
        req_percent  = $urandom_range(100, 5);
        open_percent = $urandom_range(100, 20);
      end
      scramble();
      if (start_grant) start_pend = 1'b0;
      if (cap_grant) cap_pend = 1'b0;
      if (stop_grant) stop_pend = 1'b0;
      if ($urandom_range(99) < 3) start_pend = 1'b1;
      if ($urandom_range(99) < 3) cap_pend = 1'b1;
      if ($urandom_range(99) < 3) stop_pend = 1'b1;
      set_requests(random_requests(req_percent));
      open = $urandom_range(99) < open_percent;
      arm = 1'b0;
      if ($urandom_range(99) < 2) begin
        start_pend = 1'b0;
        cap_pend = 1'b0;
        stop_pend = 1'b0;
        open = 1'b0;
        arm = 1'b1;
      end
    end
    cycle('0, 1'b0);
    grant_log.delete();
  endtask

  initial begin
    int unsigned seed;
    int unsigned cycles;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    void'($urandom(seed * 137 + Inputs));

    case_order();
    case_sparse();
    case_arm();
    case_priority();
    case_fair();
    reset_dut();
    random_run(cycles / 2);
    reset_dut();
    random_run(cycles / 2);

    if (seen_wrap == 0) report.fail("the round robin never wrapped");
    if (seen_blocked == 0) report.fail("no funnel record ahead of a requester");
    if (seen_closed == 0) report.fail("no request while closed");
    $display("Inputs=%0d: %0d errors; grants START %0d, capture %0d, STOP %0d, ordinary %0d",
             Inputs, report.errors, kind_count[GrantStart], kind_count[GrantCap],
             kind_count[GrantStop], kind_count[GrantOrd]);
    errors_o = report.errors;
    done_o   = 1'b1;
  end

endmodule
