// Top-level testbench environment of Guzheng-ELA.
package gz_env_pkg;
  import gz_model_pkg::*;
  import gz_axi_pkg::*;
  import gz_regmap_pkg::*;

  // Field values as int, for the tests and the environment
  typedef gz_regmap_fields#(int) gz_fields;

  // TABLE READ BOUND
  localparam int TblReadBound = 8;  // cycles from the command to done

  // HASH
  function automatic bit [63:0] splitmix64(bit [63:0] x);
    bit [63:0] z;
    z = x + 64'h9E3779B97F4A7C15;
    z = (z ^ (z >> 30)) * 64'hBF58476D1CE4E5B9;
    z = (z ^ (z >> 27)) * 64'h94D049BB133111EB;
    return z ^ (z >> 31);
  endfunction

  function automatic bit [63:0] hash_mask(int table_id, int bank, int bit_index, int key_width);
    bit [63:0] mask;
    mask = splitmix64(64'(table_id * 4096 + bank * 256 + bit_index));
    if (key_width < 64) mask &= (64'd1 << key_width) - 1;
    return mask;
  endfunction

  // Set index of one bank; set_bits is 6 for the dictionary, 8 for transitions.
  function automatic int set_index(int table_id, int bank, bit [63:0] key, int set_bits,
                                   int key_width);
    int set;
    set = 0;
    for (int i = 0; i < set_bits; i++) begin
      set |= int'(^(key & hash_mask(table_id, bank, i, key_width))) << i;
    end
    return set;
  endfunction

  function automatic bit [63:0] random64();
    return {$urandom(), $urandom()};
  endfunction

  // CONFIGURATION
  class gz_cfg;
    bit [4:0] lane_sel[8];
    bit [63:0] vec_mask;
    bit [63:0] idle_value;
    bit [63:0] idle_care;
    bit [31:0] idle_cfg;
    bit [31:0] comp_cfg;
    bit [31:0] trig_enable;
    bit [31:0] evt_enable;
    bit [31:0] irq_enable;

    function new();
      for (int i = 0; i < 8; i++) lane_sel[i] = 5'(i);
      vec_mask = '1;
      idle_value = '0;
      idle_care = '0;
      idle_cfg = 32'h0000_0010;  // learning off, so no transaction opens
      comp_cfg = 32'd8;
      trig_enable = 32'h3F;
      evt_enable = 32'hFF;
      irq_enable = '0;
    endfunction

    // Random lanes, a mask with some bytes and bits cleared, random enables.
    // Idle matching stays off unless with_idle is set.
    function void randomize_cfg(bit with_idle);
      for (int i = 0; i < 8; i++) lane_sel[i] = 5'($urandom_range(31));
      vec_mask = '1;
      if ($urandom_range(1)) vec_mask[8*$urandom_range(7)+:8] = '0;
      if ($urandom_range(1)) vec_mask &= ~(64'd1 << $urandom_range(63));
      idle_value = random64();
      idle_care  = random64() & random64();
      idle_cfg   = 32'($urandom_range(1023, 2));
      if (with_idle) idle_cfg |= 32'($urandom_range(3)) << 16;
      comp_cfg = 32'($urandom_range(8, 2));
      trig_enable = 32'($urandom_range(63));
      evt_enable = 32'($urandom_range(255));
      irq_enable = $urandom() & 32'h1F_FFFF;
    endfunction

    function bit [31:0] lane_sel_word(int half);
      bit [31:0] word;
      word = '0;
      for (int i = 0; i < 4; i++) word[8*i+:8] = 8'(lane_sel[4*half+i]);
      return word;
    endfunction

    // Bus value whose selected lanes carry vec; other lanes are random.
    function bit [255:0] bus_for(bit [63:0] vec);
      bit [255:0] data;
      data = {8{$urandom()}};
      for (int i = 0; i < 8; i++) data[8*lane_sel[i]+:8] = vec[8*i+:8];
      return data;
    endfunction

    // Vector the probe builds from a bus value.
    function bit [63:0] vec_of(bit [255:0] data);
      bit [63:0] vec;
      for (int i = 0; i < 8; i++) vec[8*i+:8] = data[8*lane_sel[i]+:8];
      return vec & vec_mask;
    endfunction
  endclass

  // ERROR COUNT
  // Every checker of the environment reports here; the count is added to the
  // scoreboard's own so the test verdict sees both.
  class gz_errors;
    static int count;
    static int printed;

    static function void report(string msg);
      count++;
      if (printed < 50) $display("[%0t] TB ERROR: %s", $time, msg);
      else if (printed == 50) $display("[%0t] further errors are counted only", $time);
      printed++;
    endfunction
  endclass

  // CLOCK ALIGNMENT
  // Threads read sampled values one time unit after a rising at_edge and drive
  // inputs two time units after it.
  class gz_agent;
    virtual gz_bus_if vif;

    function new(virtual gz_bus_if vif);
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
  class gz_apb_manager extends gz_agent;
    semaphore lock;
    int max_wait = 16;  // wait states allowed outside reset before an error
    int wait_states_max;
    int transfers;
    time idle_since = -1;

    function new(virtual gz_bus_if vif);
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

    // One transfer; returns the number of wait states seen outside reset.
    task transfer(input bit write, input bit [11:0] addr, input bit [31:0] wdata,
                  input bit [3:0] strb, output bit [31:0] rdata, output bit slverr,
                  output int waits);
      lock.get();

      // setup phase, back to back with the previous transfer when possible
      if ($time != idle_since) drive_point();
      vif.psel = 1'b1;
      vif.penable = 1'b0;
      vif.pwrite = write;
      vif.paddr = addr;
      vif.pwdata = write ? wdata : 32'($urandom());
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
          gz_errors::report($sformatf(
                            "APB %s 0x%03h: pready not seen in %0d cycles",
                            write ? "write" : "read",
                            addr,
                            max_wait
                            ));
          break;
        end
      end
      rdata  = vif.s_prdata;
      slverr = vif.s_pslverr;
      if (!write && vif.s_pready && !slverr && $isunknown(vif.s_prdata))
        gz_errors::report($sformatf("APB read 0x%03h: prdata unknown (%h)", addr, vif.s_prdata));
      if (waits > wait_states_max) wait_states_max = waits;
      transfers++;

      #1;
      vif.psel = 1'b0;
      vif.penable = 1'b0;
      idle_since = $time;
      lock.put();
    endtask

    task write(input bit [11:0] addr, input bit [31:0] data, input bit [3:0] strb,
               output bit slverr);
      bit [31:0] unused;
      int waits;
      transfer(1'b1, addr, data, strb, unused, slverr, waits);
    endtask

    task read(input bit [11:0] addr, output bit [31:0] data, output bit slverr);
      int waits;
      transfer(1'b0, addr, '0, 4'h0, data, slverr, waits);
    endtask
  endclass

  // DEBUG-BUS DRIVER
  typedef struct {
    bit valid;
    bit [255:0] data;
  } gz_bus_item_t;

  class gz_bus_driver extends gz_agent;
    gz_bus_item_t queue[$];
    int gap_pct;  // chance of idle cycles before an item
    int gap_max = 3;
    bit enable = 1'b1;
    longint driven_valid;

    function new(virtual gz_bus_if vif);
      super.new(vif);
    endfunction

    function void init();
      vif.dbg_valid = 1'b0;
      vif.dbg_data  = '0;
    endfunction

    function void push(bit [255:0] data);
      gz_bus_item_t item;
      item.valid = 1'b1;
      item.data  = data;
      queue.push_back(item);
    endfunction

    function void push_idle(int cycles);
      gz_bus_item_t item;
      item.valid = 1'b0;
      for (int i = 0; i < cycles; i++) begin
        item.data = {8{$urandom()}};
        queue.push_back(item);
      end
    endfunction

    task wait_empty();
      while (queue.size() != 0) drive_point();
      drive_point();
    endtask

    task run();
      int gap;
      gap = 0;
      forever begin
        drive_point();
        if (!enable) continue;
        if (gap == 0 && queue.size() != 0 && queue[0].valid && gap_pct != 0 && $urandom_range(
                99
            ) < gap_pct)
          gap = $urandom_range(gap_max, 1);
        if (gap != 0 || queue.size() == 0) begin
          if (gap != 0) gap--;
          vif.dbg_valid = 1'b0;
          vif.dbg_data  = {8{$urandom()}};
        end else begin
          gz_bus_item_t item;
          item = queue.pop_front();
          vif.dbg_valid = item.valid;
          vif.dbg_data = item.data;
          if (item.valid) driven_valid++;
        end
      end
    endtask
  endclass

  // STIMULUS
  class gz_stim;
    virtual function bit [63:0] next();
      return '0;
    endfunction
  endclass

  // Bus-like traffic: idle, request, data beats, response, and rare errors.
  class gz_stim_proto extends gz_stim;
    typedef enum int {
      PhIdle,
      PhRequest,
      PhData,
      PhResponse,
      PhError
    } phase_e;
    phase_e phase = PhIdle;
    int left;
    bit [7:0] addr_tag;
    bit [3:0] beat;
    bit [7:0] channel;

    function new(bit [7:0] channel = 8'h00);
      this.channel = channel;
    endfunction

    virtual function bit [63:0] next();
      bit [63:0] vec;
      if (left == 0) begin
        case (phase)
          PhIdle: begin
            phase = PhRequest;
            left = $urandom_range(2, 1);
            addr_tag = 8'($urandom_range(15));
          end
          PhRequest: begin
            phase = ($urandom_range(19) == 0) ? PhError : PhData;
            left  = $urandom_range(8, 1);
            beat  = '0;
          end
          PhData: begin
            phase = PhResponse;
            left  = 1;
          end
          default: begin
            phase = PhIdle;
            left  = $urandom_range(12, 1);
          end
        endcase
      end
      left--;
      vec = '0;
      vec[3:0] = 4'(phase);
      vec[15:8] = (phase == PhIdle) ? 8'h00 : addr_tag;
      vec[19:16] = (phase == PhData) ? beat : 4'h0;
      vec[31:24] = channel;
      if (phase == PhData) beat++;
      return vec;
    endfunction
  endclass

  // A state change on every sample: chosen bits toggle between patterns and an
  // upper field moves once every period samples.
  class gz_stim_chatter extends gz_stim;
    bit [63:0] patterns[$];
    int period;
    longint count;
    bit [15:0] upper;

    function new(int patterns_n = 2, int period = 64);
      bit [63:0] chatter_bits;
      chatter_bits = 64'h0000_0000_00F0_0F0F;
      this.period  = period;
      for (int i = 0; i < patterns_n; i++) begin
        bit [63:0] pattern;
        do pattern = random64() & chatter_bits; while (pattern inside {patterns});
        patterns.push_back(pattern);
      end
    endfunction

    virtual function bit [63:0] next();
      bit [63:0] vec;
      if (period != 0 && count != 0 && count % period == 0) upper++;
      vec = patterns[count%patterns.size()];
      vec[63:48] = upper;
      count++;
      return vec;
    endfunction
  endclass

  // Random keys, either fresh or drawn from a pool.
  class gz_stim_random extends gz_stim;
    bit [63:0] pool[$];
    int repeat_pct;

    function new(int pool_size = 0, int repeat_pct = 0);
      for (int i = 0; i < pool_size; i++) pool.push_back(random64());
      this.repeat_pct = repeat_pct;
    endfunction

    virtual function bit [63:0] next();
      if (pool.size() != 0) return pool[$urandom_range(pool.size()-1)];
      return random64();
    endfunction
  endclass

  // Keys of one candidate set tuple in every bank of the dictionary. The set
  // index is linear in the key, so the keys are base plus members of the
  // kernel of the 24 parity rows of the four banks.
  class gz_dict_collider;
    bit [63:0] kernel[$];

    function new();
      bit [63:0] rows[$];
      bit [63:0] pivot_rows[$];
      int pivot_cols[$];
      for (int b = 0; b < 4; b++)
        for (int i = 0; i < 6; i++) rows.push_back(hash_mask(gz_fields::HashDict, b, i, 64));

      // reduced row echelon form over GF(2)
      for (int col = 63; col >= 0 && rows.size() != 0; col--) begin
        int found;
        found = -1;
        foreach (rows[r]) if (rows[r][col]) found = r;
        if (found < 0) continue;
        begin
          bit [63:0] pivot;
          pivot = rows[found];
          rows.delete(found);
          foreach (rows[r]) if (rows[r][col]) rows[r] ^= pivot;
          foreach (pivot_rows[r]) if (pivot_rows[r][col]) pivot_rows[r] ^= pivot;
          pivot_rows.push_back(pivot);
          pivot_cols.push_back(col);
        end
      end

      // one kernel vector per free column
      for (int col = 0; col < 64; col++) begin
        bit [63:0] v;
        if (col inside {pivot_cols}) continue;
        v = 64'd1 << col;
        foreach (pivot_rows[r]) if (pivot_rows[r][col]) v[pivot_cols[r]] = 1'b1;
        kernel.push_back(v);
      end
    endfunction

    // n distinct keys with the same four candidate sets as base
    function void keys(bit [63:0] base, int n, ref bit [63:0] out[$]);
      out.delete();
      out.push_back(base);
      while (out.size() < n) begin
        bit [63:0] k;
        k = base;
        foreach (kernel[i]) if ($urandom_range(1)) k ^= kernel[i];
        if (!(k inside {out})) out.push_back(k);
      end
    endfunction
  endclass

  // TRIGGER ACKNOWLEDGE
  class gz_ack_responder extends gz_agent;
    int delay_min = 0;
    int delay_max = 6;
    int release_max = 3;
    bit enable = 1'b1;

    function new(virtual gz_bus_if vif);
      super.new(vif);
    endfunction

    function void init();
      vif.trig_ack = 1'b0;
    endfunction

    task run();
      int count;
      forever begin
        sample_point();
        if (!enable || !vif.rst_n || !vif.trig) continue;
        count = $urandom_range(delay_max, delay_min);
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

  // RECORD STREAM SINK
  typedef struct {
    longint at_edge;
    bit [127:0] record;
  } gz_stream_beat_t;

  // Drives rec_ready_i, high on every cycle unless the test sets ready_pct, stalls or hold.
  // Every edge it checks the handshake rules and keeps the records taken.
  class gz_stream_sink extends gz_agent;
    int ready_pct = 100;  // chance of ready in a cycle outside a stall
    int stall_pct;  // chance per cycle that a stall starts
    int stall_min = 1;
    int stall_max = 8;
    bit hold;  // ready low until cleared
    int stall;

    gz_stream_beat_t beats[$];
    longint presented;  // edges with a record presented
    longint stall_cycles;  // cycles with a record presented and ready low
    int longest_stall;
    int stall_run;
    bit pending_q;  // rec_valid_o without rec_ready_i at the previous edge
    bit [127:0] data_q;

    function new(virtual gz_bus_if vif);
      super.new(vif);
    endfunction

    function void init();
      vif.rec_ready = 1'b1;
    endfunction

    // Long backpressure: ready a given share of cycles, with stalls of min to max cycles
    function void set_backpressure(int ready_share, int stall_share, int min_cycles,
                                   int max_cycles);
      ready_pct = ready_share;
      stall_pct = stall_share;
      stall_min = min_cycles;
      stall_max = max_cycles;
    endfunction

    function void always_ready();
      set_backpressure(100, 0, 1, 8);
      hold  = 1'b0;
      stall = 0;
    endfunction

    task run();
      fork
        forever begin
          sample_point();
          observe();
        end
        forever begin
          drive_point();
          drive();
        end
      join
    endtask

    function void drive();
      if (stall != 0) stall--;
      else if (stall_pct != 0 && $urandom_range(99) < stall_pct)
        stall = $urandom_range(stall_max, stall_min);
      vif.rec_ready = !hold && stall == 0 && (ready_pct >= 100 || $urandom_range(99) < ready_pct);
    endfunction

    // Values held before this edge
    function void observe();
      bit valid;
      bit ready;
      gz_stream_beat_t beat;
      valid = vif.s_rec_valid === 1'b1;
      ready = vif.s_rec_ready === 1'b1;

      // in reset; the monitor checks that rec_valid_o is low
      if (vif.s_rst_n !== 1'b1 || !vif.rst_n) begin
        pending_q = 1'b0;
        stall_run = 0;
        return;
      end
      if ($isunknown(vif.s_rec_valid))
        gz_errors::report($sformatf("rec_valid_o unknown after edge %0d", vif.edges));
      if (valid && $isunknown(vif.s_rec_data))
        gz_errors::report($sformatf("rec_data_o unknown while presented: %h", vif.s_rec_data));

      // a presented record stays, with the same data, until it is taken
      if (pending_q && !valid)
        gz_errors::report($sformatf(
                          "rec_valid_o fell before rec_ready_i, record %032h", data_q));
      else if (pending_q && vif.s_rec_data != data_q)
        gz_errors::report($sformatf(
                          "rec_data_o changed while waiting for rec_ready_i: %032h, was %032h",
                          vif.s_rec_data,
                          data_q
                          ));
      pending_q = valid && !ready;
      data_q = vif.s_rec_data;

      if (valid) presented++;
      if (valid && !ready) begin
        stall_cycles++;
        stall_run++;
        if (stall_run > longest_stall) longest_stall = stall_run;
      end else begin
        stall_run = 0;
      end
      if (valid && ready) begin
        beat.at_edge = vif.edges;
        beat.record  = vif.s_rec_data;
        beats.push_back(beat);
      end
    endfunction
  endclass

  // HALT
  class gz_halt_driver extends gz_agent;
    function new(virtual gz_bus_if vif);
      super.new(vif);
    endfunction

    function void init();
      vif.halt = 1'b0;
    endfunction

    task pulse(int cycles = 1);
      drive_point();
      vif.halt = 1'b1;
      repeat (cycles) drive_point();
      vif.halt = 1'b0;
    endtask
  endclass

  // MONITOR AND TRIGGER CHECKER
  class gz_monitor extends gz_agent;
    gz_model model;
    int high_edges;  // edges with rst_ni sampled high, up to the end of reset
    bit out_of_reset;
    bit reset_pending = 1'b1;
    int reset_edges;  // edges with rst_ni sampled low since the last end of reset
    longint end_of_reset_edge;
    longint fire_edges[$];  // sampling edges of samples the model marked as firing
    int triggers_checked;
    int latency_min = 1 << 30;
    int latency_max = -1;
    int trig_mismatches;
    event reset_done;

    // trace writer at the ports
    bit check_rdptr_rule;  // set by the test that checks the burst rule after TRACE_RDPTR
    longint rdptr_write_edges[$];
    bit aw_waiting;
    int rdptr_writes;
    int aw_after_rdptr_min = 1 << 30;  // fewest edges from a TRACE_RDPTR write to a new AW

    function new(virtual gz_bus_if vif, gz_model model);
      super.new(vif);
      this.model = model;
    endfunction

    // Cycle index of the cycle that ends with at_edge; the timestamp counts it.
    function longint cycle_of(longint at_edge);
      return at_edge - end_of_reset_edge - 1;
    endfunction

    task run();
      forever begin
        sample_point();
        step();
      end
    endtask

    // The model schedules a firing sample at its own at_edge count plus 16, and
    // has counted this at_edge already when edge_inputs returns.
    function bit sample_fires();
      return model.fire_edges.size() != 0 &&
          model.fire_edges[model.fire_edges.size()-1] == model.edge_count + 15;
    endfunction

    // Every read of TRACE_STATUS against the model, on the bits it can time
    function void check_trace_status();
      bit [31:0] mask;
      bit [31:0] expected;
      mask = model.trace_status_mask();
      expected = model.exp_trace_status();
      model.trace_status_reads++;
      if (mask[4]) model.trace_full_compared++;
      if (vif.s_pslverr === 1'b0) model.note_trace_status(vif.s_prdata);
      if (vif.s_pslverr !== 1'b0 || ((vif.s_prdata ^ expected) & mask) != '0)
        gz_errors::report($sformatf(
                          "TRACE_STATUS 0x%08h, expected 0x%08h on bits 0x%08h (pslverr %b)",
                          vif.s_prdata,
                          expected,
                          mask,
                          vif.s_pslverr
                          ));
    endfunction

    // IRQ_STATUS.trace_wmark of every read, wherever the model has decided it
    function void check_irq_wmark();
      bit expected;
      if (vif.s_pslverr !== 1'b0) gz_errors::report("IRQ_STATUS read with pslverr");
      if (!model.wmark_known) return;
      expected = model.irq_status[gz_fields::IrqTraceWmark];
      model.wmark_reads++;
      if (expected) model.wmark_set_reads++;
      if (vif.s_prdata[gz_fields::IrqTraceWmark] !== expected)
        gz_errors::report($sformatf(
                          "IRQ_STATUS 0x%08h: trace_wmark %b, expected %b (TRACE_WMARK 0x%0h, TRACE_RDPTR 0x%0h, write pointer 0x%0h)",
                          vif.s_prdata,
                          vif.s_prdata[gz_fields::IrqTraceWmark],
                          expected,
                          model.trace_wmark,
                          model.trace_rdptr,
                          model.wrptr_hist.value
                          ));
    endfunction

    // No new AW may rise in the second or third cycle after the edge of a TRACE_RDPTR
    // write; one in the first cycle was decided before the write. An AW seen first at
    // edge e was driven in the cycle before e.
    function void check_aw_after_rdptr(longint at_edge);
      bit start;
      start = vif.s_awvalid === 1'b1 && !aw_waiting;
      aw_waiting = vif.s_awvalid === 1'b1 && vif.s_awready !== 1'b1;
      while (rdptr_write_edges.size() != 0 && rdptr_write_edges[0] < at_edge - 64)
        void'(rdptr_write_edges.pop_front());
      if (!start || !check_rdptr_rule) return;
      foreach (rdptr_write_edges[i]) begin
        longint distance;
        distance = at_edge - 1 - rdptr_write_edges[i];
        if (distance < 0) continue;
        if (distance < longint'(aw_after_rdptr_min)) aw_after_rdptr_min = int'(distance);
        if (distance == 1 || distance == 2)
          gz_errors::report($sformatf(
                            "AW to 0x%012h driven %0d cycles after the TRACE_RDPTR write at edge %0d",
                            vif.s_awaddr,
                            distance,
                            rdptr_write_edges[i]
                            ));
      end
    endfunction

    // Outputs held before this edge must be low once reset has been seen at
    // an earlier edge; the first edge of the run has no such history.
    function void check_quiet(string where);
      if (reset_edges == 0) return;
      if (vif.s_pready !== 1'b0 || vif.s_pslverr !== 1'b0 || vif.s_irq !== 1'b0 ||
          vif.s_trig !== 1'b0 || vif.s_awvalid !== 1'b0 || vif.s_wvalid !== 1'b0 ||
          vif.s_bready !== 1'b0 || vif.s_rec_valid !== 1'b0)
        gz_errors::report($sformatf(
                          "%s: pready %b pslverr %b irq %b trig %b awvalid %b wvalid %b bready %b rec_valid %b",
                          where,
                          vif.s_pready,
                          vif.s_pslverr,
                          vif.s_irq,
                          vif.s_trig,
                          vif.s_awvalid,
                          vif.s_wvalid,
                          vif.s_bready,
                          vif.s_rec_valid
                          ));
    endfunction

    function void step();
      longint at_edge;
      at_edge = vif.edges;

      // reset
      if (vif.s_rst_n !== 1'b1) begin
        if (!reset_pending) model.reset();
        reset_pending = 1'b1;
        out_of_reset = 1'b0;
        high_edges = 0;
        fire_edges.delete();
        rdptr_write_edges.delete();
        aw_waiting = 1'b0;
        check_quiet("output high in reset");
        reset_edges++;
        return;
      end
      if (!out_of_reset) begin
        check_quiet("output high in reset");
        high_edges++;
        if (high_edges == 2) begin
          if (reset_pending) model.reset();
          reset_pending = 1'b0;
          out_of_reset = 1'b1;
          reset_edges = 0;
          end_of_reset_edge = at_edge;
          ->reset_done;
        end
        return;
      end

      // inputs of this at_edge
      model.edge_inputs(vif.s_dbg_valid, vif.s_dbg_data, vif.s_halt, vif.s_trig_ack);
      if (vif.s_psel && vif.s_penable && vif.s_pready) begin
        if (vif.s_pwrite) begin
          model.seen_write_slverr = vif.s_pslverr;
          model.apb_write(vif.s_paddr, vif.s_pwdata, vif.s_pstrb);
          if (vif.s_pwrite && {vif.s_paddr[11:2], 2'b00} == RegTraceRdptr && !vif.s_pslverr)
          begin
            rdptr_write_edges.push_back(at_edge);
            rdptr_writes++;
          end
          if (model.write_slverr_known && vif.s_pslverr !== model.last_write_slverr)
            gz_errors::report($sformatf(
                              "APB write 0x%03h data 0x%08h strobes %b: pslverr %b, expected %b",
                              vif.s_paddr,
                              vif.s_pwdata,
                              vif.s_pstrb,
                              vif.s_pslverr,
                              model.last_write_slverr
                              ));
        end else if ({vif.s_paddr[11:2], 2'b00} == RegTraceStatus) begin
          check_trace_status();
        end else if ({vif.s_paddr[11:2], 2'b00} == RegIrqStatus) begin
          check_irq_wmark();
        end else if (vif.s_pslverr !== model.exp_read_slverr(vif.s_paddr)) begin
          gz_errors::report($sformatf(
                            "APB read 0x%03h: pslverr %b, expected %b",
                            vif.s_paddr,
                            vif.s_pslverr,
                            model.exp_read_slverr(
                                vif.s_paddr
                            )
                            ));
        end
      end

      // AXI handshakes of this edge
      check_aw_after_rdptr(at_edge);
      model.axi_edge(vif.s_awvalid === 1'b1, vif.s_awready === 1'b1, vif.s_awid, vif.s_awaddr,
                     vif.s_awlen, vif.s_bvalid === 1'b1 && vif.s_bready === 1'b1, vif.bid,
                     vif.bresp);

      // trigger against the model
      if (vif.trig !== model.exp_trig()) begin
        trig_mismatches++;
        gz_errors::report($sformatf(
                          "trig_o %b after edge %0d (cycle %0d), model expects %b",
                          vif.trig,
                          at_edge,
                          cycle_of(
                              at_edge
                          ),
                          model.exp_trig()
                          ));
      end

      // trigger rise against the marked samples
      if (sample_fires()) fire_edges.push_back(at_edge);
      if (vif.trig === 1'b1 && vif.s_trig === 1'b0) begin
        while (fire_edges.size() != 0 && fire_edges[0] < at_edge - 16)
        void'(fire_edges.pop_front());
        if (fire_edges.size() == 0) begin
          gz_errors::report($sformatf("trig_o rose at edge %0d with no firing sample", at_edge));
        end else begin
          int latency;
          latency = int'(at_edge - fire_edges.pop_front());
          if (latency < latency_min) latency_min = latency;
          if (latency > latency_max) latency_max = latency;
          if (latency != 16)
            gz_errors::report(
                $sformatf("trig_o rose at edge %0d, %0d edges after the sample", at_edge, latency));
        end
        triggers_checked++;
      end
    endfunction
  endclass

  // WATCHDOG
  class gz_watchdog extends gz_agent;
    longint max_cycles;

    function new(virtual gz_bus_if vif, longint max_cycles);
      super.new(vif);
      this.max_cycles = max_cycles;
    endfunction

    task run();
      repeat (max_cycles) @(posedge vif.clk);
      gz_errors::report($sformatf("watchdog: %0d cycles reached", max_cycles));
      $display("TEST FAILED");
      $finish;
    endtask
  endclass

  // ENVIRONMENT
  class gz_env;
    virtual gz_bus_if vif;
    gz_model model;
    gz_scoreboard sb;
    gz_cfg cfg;
    gz_apb_manager apb;
    gz_bus_driver bus;
    gz_ack_responder ack;
    gz_halt_driver halt;
    gz_axi_subordinate axi;
    gz_stream_sink sink;
    gz_monitor mon;
    gz_watchdog watchdog;

    function new(virtual gz_bus_if vif, longint max_cycles);
      this.vif = vif;
      model = new();
      sb = new(model);
      cfg = new();
      apb = new(vif);
      bus = new(vif);
      ack = new(vif);
      halt = new(vif);
      axi = new(vif);
      sink = new(vif);
      mon = new(vif, model);
      watchdog = new(vif, max_cycles);
    endfunction

    function int errors();
      return sb.errors + gz_errors::count + axi.errors;
    endfunction

    // Reset low for a random 3 to 10 cycles, then wait for the end of reset. The reset
    // starts high for one time unit so that its falling edge clears every register at
    // once, as at power-up, whatever their random start values.
    task start();
      vif.rst_n = 1'b1;
      #1;
      vif.rst_n = 1'b0;
      apb.init();
      bus.init();
      ack.init();
      halt.init();
      axi.init();
      sink.init();
      fork
        bus.run();
        ack.run();
        axi.run();
        sink.run();
        mon.run();
        watchdog.run();
      join_none
      repeat ($urandom_range(10, 3)) apb.drive_point();
      vif.rst_n = 1'b1;
      @(mon.reset_done);
    endtask
  endclass

endpackage
