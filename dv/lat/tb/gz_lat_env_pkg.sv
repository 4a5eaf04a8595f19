// Testbench environment of Guzheng-LAT: drivers, monitor and scoreboard checks.
package gz_lat_env_pkg;
  import gz_lat_regmap_pkg::*;
  import gz_lat_model_pkg::*;

  // CLOCK ALIGNMENT
  // Threads read sampled values one time unit after a rising edge and drive
  // inputs two time units after it.
  class lat_agent;
    virtual gz_lat_if vif;

    function new(virtual gz_lat_if vif);
      this.vif = vif;
    endfunction

    task sample_point();
      @(posedge vif.clk);
      #1;
    endtask

    task drive_point();
      @(posedge vif.clk);
      #2;
    endtask
  endclass

  // APB MANAGER
  class lat_apb extends lat_agent;
    semaphore lock;
    int max_wait = 16;
    int transfers;
    int wait_states_max;
    time idle_since = -1;

    function new(virtual gz_lat_if vif);
      super.new(vif);
      lock = new(1);
    endfunction

    function void init();
      vif.psel = 1'b0;
      vif.penable = 1'b0;
      vif.pwrite = 1'b0;
      vif.paddr = '0;
      vif.pwdata = '0;
      vif.pstrb = '0;
      vif.pprot = '0;
    endfunction

    task transfer(input bit write, input bit [11:0] addr, input bit [31:0] wdata,
                  input bit [3:0] strb, output bit [31:0] rdata, output bit slverr);
      int waits;
      lock.get();

      // setup phase, back to back with the previous transfer when possible
      if ($time != idle_since) drive_point();
      vif.psel = 1'b1;
      vif.penable = 1'b0;
      vif.pwrite = write;
      vif.paddr = addr;
      vif.pwdata = write ? wdata : $urandom();
      vif.pstrb = write ? strb : 4'h0;
      vif.pprot = 3'($urandom());
      drive_point();
      vif.penable = 1'b1;

      // access phase
      waits = 0;
      forever begin
        sample_point();
        if (vif.s_pready && vif.s_rst_n) break;
        if (vif.s_rst_n) waits++;
        if (waits > max_wait) begin
          lat_log::error($sformatf("APB %s 0x%03h: pready not seen in %0d cycles",
                                   write ? "write" : "read", addr, max_wait));
          break;
        end
      end
      rdata  = vif.s_prdata;
      slverr = vif.s_pslverr;
      if (!write && vif.s_pready && !slverr && $isunknown(vif.s_prdata))
        lat_log::error($sformatf("APB read 0x%03h: prdata unknown", addr));
      if (waits > wait_states_max) wait_states_max = waits;
      transfers++;

      #1;
      vif.psel = 1'b0;
      vif.penable = 1'b0;
      idle_since = $time;
      lock.put();
    endtask

    task write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF);
      bit [31:0] unused;
      bit slverr;
      transfer(1'b1, addr, data, strb, unused, slverr);
    endtask

    task read(input bit [11:0] addr, output bit [31:0] data);
      bit slverr;
      transfer(1'b0, addr, '0, 4'h0, data, slverr);
    endtask
  endclass

  // PORT TRAFFIC
  // A transaction as the requester sees it.
  class lat_req_txn;
    bit [11:0] id;
    bit is_read;
    int responses_left;  // PROGRESS responses before the final one
    bit [1:0] final_kind;
    longint ready_at;    // earliest cycle of its next response
    bit issued;          // its request handshake has happened
    bit locked;          // a response of it waits for ready
    bit hang;            // no response until released
  endclass

  typedef struct {
    bit valid;
    bit ready;
    bit [11:0] id;
    bit [1:0] kind;
  } lat_rsp_item_t;

  typedef struct {
    bit valid;
    bit ready;
    bit [11:0] id;
    bit [6:0] opcode;
    bit [63:0] addr;
  } lat_req_item_t;

  typedef struct {
    lat_req_item_t req;
    lat_rsp_item_t rsp[2];
  } lat_cycle_t;

  class lat_port_driver extends lat_agent;
    // knobs, in percent unless named otherwise
    int req_pct = 60;
    int rsp_pct = 70;
    int ready_pct = 85;
    int n_ids = TbIds;
    int max_out = TbSlots * 3 / 4;
    int read_pct = 60;
    int beats_max = 4;
    int lat_min = 1;         // cycles from a handshake to the next response
    int lat_max = 40;
    int retry_pct = 3;
    int error_pct = 3;
    int orphan_pct = 0;
    int dup_pct = 0;
    int hang_pct = 0;
    int double_pct = 0;      // both channels carry a final for one ID
    int reuse_pct = 30;      // a request takes an ID freed at the same edge
    bit any_channel = 1'b0;  // responses on either channel, not CHI's mapping
    bit [6:0] opcodes[$];    // opcodes to draw from; all when empty
    bit enable = 1'b0;
    bit passive;             // the test drives the port pins itself
    bit requests_on = 1'b1;
    bit responses_on = 1'b1;

    lat_cycle_t script[$];
    lat_req_txn out[$];
    bit busy[TbIds];
    longint now;
    longint requests;
    longint responses;

    lat_req_item_t req_hold;
    lat_req_txn req_hold_txn;
    lat_rsp_item_t rsp_hold[2];
    lat_req_txn rsp_hold_txn[2];

    function new(virtual gz_lat_if vif);
      super.new(vif);
    endfunction

    function void init();
      vif.req_valid = 1'b0;
      vif.req_ready = 1'b0;
      vif.req_id = '0;
      vif.req_opcode = '0;
      vif.req_addr = '0;
      vif.rsp0_valid = 1'b0;
      vif.rsp0_ready = 1'b0;
      vif.rsp0_id = '0;
      vif.rsp0_kind = '0;
      vif.rsp1_valid = 1'b0;
      vif.rsp1_ready = 1'b0;
      vif.rsp1_id = '0;
      vif.rsp1_kind = '0;
    endfunction

    // Forget every transaction, as after a reset of the requester's view.
    function void forget();
      out.delete();
      foreach (busy[i]) busy[i] = 1'b0;
      req_hold.valid = 1'b0;
      rsp_hold[0].valid = 1'b0;
      rsp_hold[1].valid = 1'b0;
    endfunction

    function int outstanding();
      return out.size();
    endfunction

    function void release_hung();
      foreach (out[i]) if (out[i].hang) begin
        out[i].hang = 1'b0;
        out[i].ready_at = now + 1;
      end
    endfunction

    function bit [11:0] random_id();
      return 12'($urandom_range(n_ids - 1));
    endfunction

    function int find_txn(bit [11:0] id);
      foreach (out[i]) if (out[i].id == id) return i;
      return -1;
    endfunction

    function void drive_req(lat_req_item_t item);
      vif.req_valid = item.valid;
      vif.req_ready = item.ready;
      vif.req_id = item.id;
      vif.req_opcode = item.opcode;
      vif.req_addr = item.addr;
    endfunction

    function void drive_rsp(int ch, lat_rsp_item_t item);
      if (ch == 0) begin
        vif.rsp0_valid = item.valid;
        vif.rsp0_ready = item.ready;
        vif.rsp0_id = item.id;
        vif.rsp0_kind = item.kind;
      end else begin
        vif.rsp1_valid = item.valid;
        vif.rsp1_ready = item.ready;
        vif.rsp1_id = item.id;
        vif.rsp1_kind = item.kind;
      end
    endfunction

    function bit chance(int pct);
      return pct > 0 && $urandom_range(99) < pct;
    endfunction

    // A response taken at this edge.
    function void commit_rsp(lat_req_txn txn, bit [1:0] kind, ref bit [11:0] freed[$]);
      int index;
      responses++;
      if (txn == null) return;
      txn.locked = 1'b0;
      txn.ready_at = now + longint'($urandom_range(lat_max, lat_min));
      if (kind == KindProgress) begin
        txn.responses_left--;
        return;
      end
      index = -1;
      foreach (out[i]) if (out[i] == txn) index = i;
      if (index >= 0) out.delete(index);
      busy[txn.id] = 1'b0;
      freed.push_back(txn.id);
    endfunction

    function lat_rsp_item_t pick_rsp(int ch, ref lat_req_txn chosen, input lat_req_txn other);
      lat_rsp_item_t item;
      item.valid = 1'b0;
      item.ready = 1'b0;
      item.id = random_id();
      item.kind = 2'($urandom());
      chosen = null;
      if (!responses_on || !chance(rsp_pct)) return item;
      if (chance(orphan_pct)) begin
        bit [11:0] id;
        id = random_id();
        if (!busy[id]) begin
          item.valid = 1'b1;
          item.id = id;
          item.kind = 2'($urandom());
          return item;
        end
      end
      for (int tries = 0; tries < 6 && out.size() != 0; tries++) begin
        lat_req_txn txn;
        bit on_data;
        txn = out[$urandom_range(out.size() - 1)];
        if (!txn.issued || txn.locked || txn.hang || txn.ready_at > now || txn == other) continue;
        // CHI: read data on channel 1, other responses on channel 0
        on_data = txn.is_read && txn.final_kind != KindRetry;
        if (!any_channel && (ch == 1) != on_data) continue;
        chosen = txn;
        item.valid = 1'b1;
        item.id = txn.id;
        item.kind = (txn.responses_left > 0) ? KindProgress : txn.final_kind;
        return item;
      end
      return item;
    endfunction

    function void new_txn(bit [11:0] id, ref lat_req_txn txn);
      txn = new();
      txn.id = id;
      txn.is_read = chance(read_pct);
      txn.final_kind = chance(error_pct) ? KindError : KindDone;
      txn.responses_left = txn.is_read ? $urandom_range(beats_max, 1) - 1 : 1;
      if (chance(retry_pct)) begin
        txn.final_kind = KindRetry;
        txn.responses_left = 0;
      end
      txn.hang = chance(hang_pct);
    endfunction

    function lat_req_item_t pick_req(ref lat_req_txn chosen, input bit [11:0] freed[$]);
      lat_req_item_t item;
      bit [11:0] id;
      bit found;
      item.valid = 1'b0;
      item.ready = 1'b0;
      item.id = random_id();
      item.opcode = 7'($urandom());
      item.addr = {$urandom(), $urandom()} & ((64'd1 << TbAddrW) - 1);
      chosen = null;
      if (!requests_on || !chance(req_pct)) return item;
      found = 1'b0;
      if (chance(dup_pct) && out.size() != 0) begin
        lat_req_txn old;
        old = out[$urandom_range(out.size() - 1)];
        if (old.issued && !old.locked) begin
          id = old.id;
          foreach (out[i]) if (out[i] == old) begin
            out.delete(i);
            break;
          end
          found = 1'b1;
        end
      end
      if (!found && out.size() >= max_out) return item;
      if (!found && freed.size() != 0 && chance(reuse_pct)) begin
        id = freed[$urandom_range(freed.size() - 1)];
        found = !busy[id];
      end
      for (int tries = 0; tries < 8 && !found; tries++) begin
        id = random_id();
        found = !busy[id];
      end
      if (!found) return item;
      new_txn(id, chosen);
      busy[id] = 1'b1;
      out.push_back(chosen);
      item.valid = 1'b1;
      item.id = id;
      if (opcodes.size() != 0) item.opcode = opcodes[$urandom_range(opcodes.size() - 1)];
      return item;
    endfunction

    task run();
      forever begin
        drive_point();
        now++;
        if (passive) continue;
        if (script.size() != 0) begin
          lat_cycle_t c;
          c = script.pop_front();
          drive_req(c.req);
          drive_rsp(0, c.rsp[0]);
          drive_rsp(1, c.rsp[1]);
          continue;
        end
        if (!enable) begin
          idle();
          continue;
        end
        cycle();
      end
    endtask

    function void idle();
      lat_req_item_t r;
      lat_rsp_item_t p;
      r.valid = 1'b0;
      r.ready = chance(50);
      r.id = random_id();
      r.opcode = 7'($urandom());
      r.addr = {$urandom(), $urandom()};
      p.valid = 1'b0;
      p.ready = chance(50);
      p.id = random_id();
      p.kind = 2'($urandom());
      drive_req(r);
      drive_rsp(0, p);
      p.id = random_id();
      drive_rsp(1, p);
      req_hold.valid = 1'b0;
      rsp_hold[0].valid = 1'b0;
      rsp_hold[1].valid = 1'b0;
      foreach (out[i]) out[i].locked = 1'b0;
      // a request dropped before its handshake never happened
      for (int i = out.size() - 1; i >= 0; i--) begin
        if (!out[i].issued) begin
          busy[out[i].id] = 1'b0;
          out.delete(i);
        end
      end
    endfunction

    function void cycle();
      bit [11:0] freed[$];
      lat_req_txn chosen[2];

      // RESPONSES
      for (int ch = 0; ch < 2; ch++) begin
        lat_rsp_item_t item;
        if (rsp_hold[ch].valid) begin
          item = rsp_hold[ch];
          chosen[ch] = rsp_hold_txn[ch];
        end else begin
          item = pick_rsp(ch, chosen[ch], ch == 1 ? chosen[0] : null);
          // a final for one ID on both channels at one edge
          if (ch == 1 && !item.valid && chosen[0] != null && chance(double_pct) &&
              rsp_hold[0].valid == 1'b0) begin
            item.valid = 1'b1;
            item.id = chosen[0].id;
            item.kind = KindDone;
          end
        end
        item.ready = chance(ready_pct);
        if (item.valid && !item.ready) begin
          rsp_hold[ch] = item;
          rsp_hold_txn[ch] = chosen[ch];
          if (chosen[ch] != null) chosen[ch].locked = 1'b1;
        end else rsp_hold[ch].valid = 1'b0;
        drive_rsp(ch, item);
        if (item.valid && item.ready) commit_rsp(chosen[ch], item.kind, freed);
      end

      // REQUEST
      begin
        lat_req_item_t item;
        lat_req_txn txn;
        if (req_hold.valid) begin
          item = req_hold;
          txn  = req_hold_txn;
        end else item = pick_req(txn, freed);
        item.ready = chance(ready_pct);
        if (item.valid && !item.ready) begin
          req_hold = item;
          req_hold_txn = txn;
        end else req_hold.valid = 1'b0;
        drive_req(item);
        if (item.valid && item.ready) begin
          requests++;
          txn.issued = 1'b1;
          txn.ready_at = now + longint'($urandom_range(lat_max, lat_min));
        end
      end
    endfunction
  endclass

  // RECORD STREAM SINK
  class lat_sink extends lat_agent;
    int ready_pct = 80;
    bit stall;

    function new(virtual gz_lat_if vif);
      super.new(vif);
    endfunction

    function void init();
      vif.rec_ready = 1'b0;
    endfunction

    task run();
      forever begin
        drive_point();
        vif.rec_ready = !stall && $urandom_range(99) < ready_pct;
      end
    endtask
  endclass

  // TRIGGER ACKNOWLEDGE
  class lat_ack extends lat_agent;
    int delay_max = 6;
    int release_max = 3;

    function new(virtual gz_lat_if vif);
      super.new(vif);
    endfunction

    function void init();
      vif.trig_ack = 1'b0;
    endfunction

    task run();
      int count;
      forever begin
        sample_point();
        if (!vif.rst_n || !vif.trig) continue;
        count = $urandom_range(delay_max);
        repeat (count) drive_point();
        if (count == 0) #1;
        vif.trig_ack = 1'b1;
        do sample_point(); while (vif.trig && vif.rst_n);
        count = $urandom_range(release_max);
        repeat (count) drive_point();
        if (count == 0) #1;
        vif.trig_ack = 1'b0;
      end
    endtask
  endclass

  // MONITOR
  // Builds the edge sample from the sampled pins and steps the model.
  class lat_monitor extends lat_agent;
    lat_model model;
    longint steps;

    function new(virtual gz_lat_if vif, lat_model model);
      super.new(vif);
      this.model = model;
    endfunction

    task run();
      lat_sample_t s;
      forever begin
        sample_point();
        s.rst_n = vif.s_rst_n;
        s.req_hs = vif.s_req_valid && vif.s_req_ready;
        s.req_id = vif.s_req_id & 12'(TbIds - 1);
        s.req_opcode = vif.s_req_opcode;
        s.req_addr = vif.s_req_addr & ((64'd1 << TbAddrW) - 1);
        s.rsp0_hs = vif.s_rsp0_valid && vif.s_rsp0_ready;
        s.rsp0_id = vif.s_rsp0_id & 12'(TbIds - 1);
        s.rsp0_kind = vif.s_rsp0_kind;
        s.rsp1_hs = vif.s_rsp1_valid && vif.s_rsp1_ready;
        s.rsp1_id = vif.s_rsp1_id & 12'(TbIds - 1);
        s.rsp1_kind = vif.s_rsp1_kind;
        s.psel = vif.s_psel;
        s.penable = vif.s_penable;
        s.pwrite = vif.s_pwrite;
        s.paddr = vif.s_paddr;
        s.pwdata = vif.s_pwdata;
        s.pstrb = vif.s_pstrb;
        s.pready = vif.s_pready;
        s.prdata = vif.s_prdata;
        s.pslverr = vif.s_pslverr;
        s.irq = vif.s_irq;
        s.rec_valid = vif.s_rec_valid;
        s.rec_ready = vif.s_rec_ready;
        s.rec_data = vif.s_rec_data;
        s.trig = vif.s_trig;
        s.trig_ack = vif.s_trig_ack;
        s.halt = vif.s_halt;
        model.step(s);
        steps++;
      end
    endtask
  endclass

  // ENVIRONMENT
  class lat_env;
    virtual gz_lat_if vif;
    lat_model model;
    lat_apb apb;
    lat_port_driver port;
    lat_sink sink;
    lat_ack ack;
    lat_monitor mon;

    function new(virtual gz_lat_if vif);
      this.vif = vif;
      model = new();
      apb = new(vif);
      port = new(vif);
      sink = new(vif);
      ack = new(vif);
      mon = new(vif, model);
    endfunction

    task start();
      apb.init();
      port.init();
      sink.init();
      ack.init();
      vif.halt = 1'b0;
      vif.rst_n = 1'b1;  // falls at the first reset, so every flop sees the edge
      fork
        port.run();
        sink.run();
        ack.run();
        mon.run();
      join_none
    endtask
  endclass

endpackage
