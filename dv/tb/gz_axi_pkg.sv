// AXI4 write subordinate model for the trace writer of Guzheng-ELA.
package gz_axi_pkg;

  localparam bit [1:0] RespOkay = 2'b00;
  localparam bit [1:0] RespSlverr = 2'b10;
  localparam bit [1:0] RespDecerr = 2'b11;

  localparam int BeatBytes = 16;
  localparam int WriterIds = 4;  // the writer uses IDs 0 to 3
  localparam bit [3:0] TraceCache = 4'b0011;

  // BURST
  class gz_axi_burst;
    int seq;  // AW handshakes since reset, from zero
    bit [3:0] id;
    bit [47:0] addr;
    int beats;
    bit [127:0] data[$];
    bit [1:0] resp;
    bit resp_chosen;
    bit held;  // response kept back until the test releases it
    longint aw_edge;
    longint last_edge = -1;
    longint b_ready_edge;
    longint b_edge = -1;
  endclass

  // Hook for a checker that wants every beat as it lands in memory.
  virtual class gz_axi_observer;
    pure virtual function void beat_landed(bit [47:0] addr, bit [127:0] data, int seq);
  endclass

  // SUBORDINATE
  class gz_axi_subordinate;
    virtual gz_bus_if vif;
    gz_axi_observer observer;

    // backpressure and response timing
    int aw_stall_pct;  // chance per cycle that awready drops for a stretch
    int w_stall_pct;
    int stall_max = 8;
    int b_delay_min;
    int b_delay_max;
    int b_stall_pct;  // chance per cycle that a ready response is held back
    bit reorder = 1'b1;  // answer across IDs in random order
    bit late_apply;  // land a burst's data when its response is sent
    bit hold_all;  // keep back every new response until released
    int aw_accept_limit = -1;  // awready stays low once this many AWs are taken, -1 for none

    // error injection
    int error_pct;  // chance that a burst without a forced response fails
    bit [1:0] forced_resp[int];  // response of chosen bursts, by seq

    // protocol expectations set by the test
    bit writer_enabled;
    bit buffer_known;
    bit [47:0] buffer_base;
    bit [31:0] buffer_size;

    // state
    gz_axi_burst bursts[$];  // every burst since reset, by seq
    gz_axi_burst w_queue[$];  // bursts still owed data beats
    gz_axi_burst b_queue[$];  // bursts with data complete and no response sent
    gz_axi_burst b_current;
    int aw_stall;
    int w_stall;
    bit aw_pending_q;  // awvalid without awready at the previous edge
    bit w_pending_q;
    bit [75:0] aw_payload_q;
    bit [144:0] w_payload_q;
    bit in_reset;
    longint edge_index;
    bit [7:0] mem[bit [47:0]];
    int slot_writer[bit [47:0]];  // seq of the burst that last landed in a 16-byte slot

    // restart rule: after an error no burst starts before the clear and every old response
    bit stopped;
    bit error_cleared;
    int old_limit;  // bursts with seq below this are old
    int first_failed[$];  // first failed seq of each error
    int failed_limit[$];  // old_limit of each error
    int responses_ok;
    int responses_error;

    // statistics
    int errors;
    int printed;
    int beats_accepted;
    int aw_stall_cycles;
    int w_stall_cycles;
    int max_outstanding;

    bit verbose;  // +axi_trace=1 prints every burst and response
    int trace_level;

    function new(virtual gz_bus_if vif);
      this.vif = vif;
      verbose  = $value$plusargs("axi_trace=%d", trace_level) && trace_level != 0;
    endfunction

    function void report(string msg);
      errors++;
      if (printed < 50) $display("[%0t] AXI ERROR: %s", $time, msg);
      printed++;
    endfunction

    // PINS
    function void init();
      vif.awready = 1'b1;
      vif.wready = 1'b1;
      vif.bvalid = 1'b0;
      vif.bid = '0;
      vif.bresp = '0;
    endfunction

    // Everything in flight is dropped with the block's reset. Memory keeps its contents.
    function void reset();
      init();
      bursts.delete();
      w_queue.delete();
      b_queue.delete();
      b_current = null;
      aw_stall = 0;
      w_stall = 0;
      aw_pending_q = 1'b0;
      w_pending_q = 1'b0;
      stopped = 1'b0;
      error_cleared = 1'b0;
      old_limit = 0;
      first_failed.delete();
      failed_limit.delete();
      slot_writer.delete();
      writer_enabled = 1'b0;
      forced_resp.delete();
      aw_accept_limit = -1;
    endfunction

    // MEMORY
    function bit [127:0] read_beat(bit [47:0] addr);
      bit [127:0] data;
      for (int i = 0; i < BeatBytes; i++) begin
        bit [47:0] a;
        a = addr + 48'(i);
        data[8*i+:8] = mem.exists(a) ? mem[a] : 8'h00;
      end
      return data;
    endfunction

    function void land(bit [47:0] addr, bit [127:0] data, int seq);
      if (slot_writer.exists(addr) && slot_writer[addr] > seq)
        report($sformatf(
               "burst %0d lands at 0x%012h after newer burst %0d wrote there",
               seq,
               addr,
               slot_writer[addr]
               ));
      for (int i = 0; i < BeatBytes; i++) mem[addr+48'(i)] = data[8*i+:8];
      slot_writer[addr] = seq;
      if (observer != null) observer.beat_landed(addr, data, seq);
    endfunction

    // QUERIES FOR TESTS
    function int outstanding();
      int n;
      n = 0;
      foreach (bursts[i]) if (bursts[i].b_edge < 0) n++;
      return n;
    endfunction

    function bit is_failed(int seq);
      foreach (first_failed[i]) if (seq >= first_failed[i] && seq < failed_limit[i]) return 1'b1;
      return 1'b0;
    endfunction

    function void release_all();
      foreach (bursts[i]) bursts[i].held = 1'b0;
      hold_all = 1'b0;
    endfunction

    function void release_seq(int seq);
      if (seq < bursts.size()) bursts[seq].held = 1'b0;
    endfunction

    // The test has written TRACE_ERR_CLR.
    function void note_error_cleared();
      error_cleared = 1'b1;
    endfunction

    // PER-EDGE
    task run();
      forever begin
        @(posedge vif.clk);
        #1;
        edge_index = vif.edges;
        if (vif.s_rst_n !== 1'b1 || vif.rst_n !== 1'b1) begin
          if (!in_reset) reset();
          in_reset = 1'b1;
          #1;
          drive_reset();
          continue;
        end
        in_reset = 1'b0;
        observe();
        #1;
        drive();
      end
    endtask

    function void drive_reset();
      vif.awready = 1'b1;
      vif.wready  = 1'b1;
      vif.bvalid  = 1'b0;
    endfunction

    function bit [75:0] aw_payload();
      return {
        vif.s_awid,
        vif.s_awaddr,
        vif.s_awlen,
        vif.s_awsize,
        vif.s_awburst,
        vif.s_awlock,
        vif.s_awcache,
        vif.s_awprot,
        vif.s_awqos
      };
    endfunction

    function void check_aw();
      bit [47:0] addr;
      int beats;
      addr  = vif.s_awaddr;
      beats = int'(vif.s_awlen) + 1;
      if ($isunknown(aw_payload())) report($sformatf("AW payload unknown: %h", aw_payload()));
      if (vif.s_awsize != 3'd4) report($sformatf("awsize %0d, expected 4", vif.s_awsize));
      if (vif.s_awburst != 2'b01) report($sformatf("awburst %0d, expected INCR", vif.s_awburst));
      if (vif.s_awlen > 8'd15) report($sformatf("awlen %0d above 15", vif.s_awlen));
      if (vif.s_awlock != 1'b0 || vif.s_awcache != TraceCache || vif.s_awprot != 3'b000 ||
          vif.s_awqos != 4'h0)
        report($sformatf(
               "AW attributes lock %b cache %b prot %b qos %h",
               vif.s_awlock,
               vif.s_awcache,
               vif.s_awprot,
               vif.s_awqos
               ));
      if (vif.s_awid >= 4'(WriterIds)) report($sformatf("awid %0d outside 0 to 3", vif.s_awid));
      if (addr[3:0] != 4'h0) report($sformatf("awaddr 0x%012h not 16-byte aligned", addr));
      if ((int'(addr[11:0]) + beats * BeatBytes) > 4096)
        report($sformatf("burst at 0x%012h of %0d beats crosses a 4 KB boundary", addr, beats));
      if (buffer_known && (addr < buffer_base || 64'(addr) + 64'(beats * BeatBytes) >
                           64'(buffer_base) + 64'(buffer_size)))
        report($sformatf(
               "burst at 0x%012h of %0d beats leaves the buffer 0x%012h + 0x%0h",
               addr,
               beats,
               buffer_base,
               buffer_size
               ));
    endfunction

    // Values held before this edge are in the s_ copies of the outputs and in the
    // inputs this class drove after the previous edge.
    function void observe();
      bit aw_valid;
      bit aw_fire;
      bit w_valid;
      bit w_fire;
      bit b_fire;
      bit aw_start;
      aw_valid = vif.s_awvalid === 1'b1;
      w_valid  = vif.s_wvalid === 1'b1;
      aw_fire  = aw_valid && vif.awready;
      w_fire   = w_valid && vif.wready;
      b_fire   = vif.bvalid && vif.s_bready === 1'b1;

      if ($isunknown({vif.s_awvalid, vif.s_wvalid, vif.s_bready}))
        report($sformatf(
               "AXI valid or ready unknown: awvalid %b wvalid %b bready %b",
               vif.s_awvalid,
               vif.s_wvalid,
               vif.s_bready
               ));
      if (!writer_enabled && (aw_valid || w_valid))
        report("AXI valid raised while the trace writer has not been enabled since reset");

      // stable payload while valid and not ready
      if (aw_pending_q && (!aw_valid || aw_payload() != aw_payload_q))
        report($sformatf(
               "AW changed while waiting for awready: valid %b payload %h, was %h",
               aw_valid,
               aw_payload(),
               aw_payload_q
               ));
      if (w_pending_q && (!w_valid || {vif.s_wdata, vif.s_wstrb, vif.s_wlast} != w_payload_q))
        report("W changed while waiting for wready");
      aw_start = aw_valid && !aw_pending_q;
      aw_pending_q = aw_valid && !aw_fire;
      aw_payload_q = aw_payload();
      w_pending_q = w_valid && !w_fire;
      w_payload_q = {vif.s_wdata, vif.s_wstrb, vif.s_wlast};

      if (aw_valid) check_aw();
      if (aw_start && stopped && (!error_cleared || !old_done()))
        report($sformatf(
               "burst at 0x%012h started while %s",
               vif.s_awaddr,
               !error_cleared ? "the trace error is not cleared" :
                   "an old burst has not returned its response"
               ));
      if (aw_start && stopped && error_cleared && old_done()) stopped = 1'b0;

      if (aw_fire) accept_aw();
      if (w_fire) accept_w();
      if (b_fire) finish_b();
      if (outstanding() > max_outstanding) max_outstanding = outstanding();
    endfunction

    function bit old_done();
      for (int i = 0; i < old_limit && i < bursts.size(); i++)
      if (bursts[i].b_edge < 0) return 1'b0;
      return old_limit <= bursts.size();
    endfunction

    function void accept_aw();
      gz_axi_burst burst;
      burst = new();
      burst.seq = bursts.size();
      burst.id = vif.s_awid;
      burst.addr = vif.s_awaddr;
      burst.beats = int'(vif.s_awlen) + 1;
      burst.aw_edge = edge_index;
      burst.held = hold_all;
      bursts.push_back(burst);
      w_queue.push_back(burst);
      if (verbose)
        $display(
            "[%0t] AXI AW burst %0d id %0d addr 0x%012h beats %0d",
            $time,
            burst.seq,
            burst.id,
            burst.addr,
            burst.beats
        );
      if (outstanding() > 4) report($sformatf("%0d bursts outstanding, at most 4", outstanding()));
    endfunction

    function void accept_w();
      gz_axi_burst burst;
      if ($isunknown(vif.s_wdata)) report($sformatf("W data unknown: %h", vif.s_wdata));
      if (vif.s_wstrb != '1) report($sformatf("wstrb %h, every strobe must be set", vif.s_wstrb));
      if (w_queue.size() == 0) begin
        report("W beat accepted with no write address pending");
        return;
      end
      burst = w_queue[0];
      burst.data.push_back(vif.s_wdata);
      beats_accepted++;
      if (vif.s_wlast !== (burst.data.size() == burst.beats))
        report($sformatf(
               "burst %0d beat %0d of %0d: wlast %b",
               burst.seq,
               burst.data.size(),
               burst.beats,
               vif.s_wlast
               ));
      if (!late_apply)
        land(burst.addr + 48'((burst.data.size() - 1) * BeatBytes), vif.s_wdata, burst.seq);
      if (burst.data.size() == burst.beats) begin
        void'(w_queue.pop_front());
        burst.last_edge = edge_index;
        burst.b_ready_edge = edge_index + longint'($urandom_range(b_delay_max, b_delay_min));
        b_queue.push_back(burst);
      end
    endfunction

    function bit [1:0] choose_resp(gz_axi_burst burst);
      if (forced_resp.exists(burst.seq)) return forced_resp[burst.seq];
      if (error_pct != 0 && $urandom_range(99) < error_pct)
        return $urandom_range(1) ? RespSlverr : RespDecerr;
      return RespOkay;
    endfunction

    function void finish_b();
      gz_axi_burst burst;
      burst = b_current;
      if (burst == null) return;
      burst.b_edge = edge_index;
      if (late_apply)
        foreach (burst.data[i]) land(burst.addr + 48'(i * BeatBytes), burst.data[i], burst.seq);
      foreach (b_queue[i]) begin
        if (b_queue[i] == burst) begin
          b_queue.delete(i);
          break;
        end
      end
      b_current = null;
      if (verbose)
        $display("[%0t] AXI B burst %0d id %0d resp %0d", $time, burst.seq, burst.id, burst.resp);
      if (burst.resp == RespOkay) begin
        responses_ok++;
      end else begin
        responses_error++;
        if (!stopped || burst.seq >= old_limit) begin
          // a new error; bursts issued up to now, and one waiting for awready, are old
          first_failed.push_back(burst.seq);
          old_limit = bursts.size() + (aw_pending_q ? 1 : 0);
          failed_limit.push_back(old_limit);
          stopped = 1'b1;
          error_cleared = 1'b0;
        end else if (burst.seq < first_failed[$]) begin
          // an earlier burst of the same stop failed too; the rewind goes back to it
          first_failed[$] = burst.seq;
        end
      end
    endfunction

    // Responses follow AXI ordering within one ID; across IDs any ready one may go.
    function void pick_b();
      gz_axi_burst candidates[$];
      bit id_seen[16];
      foreach (b_queue[i]) begin
        gz_axi_burst burst;
        burst = b_queue[i];
        if (id_seen[burst.id]) continue;
        id_seen[burst.id] = 1'b1;
        if (burst.held || burst.b_ready_edge > edge_index) continue;
        candidates.push_back(burst);
      end
      if (candidates.size() == 0) return;
      if (b_stall_pct != 0 && $urandom_range(99) < b_stall_pct) return;
      b_current = reorder ? candidates[$urandom_range(candidates.size()-1)] : candidates[0];
      if (!b_current.resp_chosen) begin
        b_current.resp = choose_resp(b_current);
        b_current.resp_chosen = 1'b1;
      end
    endfunction

    function void drive();
      // address and data ready, low for random stretches
      if (aw_stall != 0) aw_stall--;
      else if (aw_stall_pct != 0 && $urandom_range(99) < aw_stall_pct)
        aw_stall = $urandom_range(stall_max, 1);
      if (w_stall != 0) w_stall--;
      else if (w_stall_pct != 0 && $urandom_range(99) < w_stall_pct)
        w_stall = $urandom_range(stall_max, 1);
      vif.awready = aw_stall == 0 && (aw_accept_limit < 0 || bursts.size() < aw_accept_limit);
      vif.wready  = w_stall == 0;
      if (aw_stall != 0) aw_stall_cycles++;
      if (w_stall != 0) w_stall_cycles++;

      // response
      if (b_current == null) pick_b();
      if (b_current != null) begin
        vif.bvalid = 1'b1;
        vif.bid = b_current.id;
        vif.bresp = b_current.resp;
      end else begin
        vif.bvalid = 1'b0;
        vif.bid = 4'($urandom());
        vif.bresp = 2'($urandom());
      end
    endfunction
  endclass

endpackage
