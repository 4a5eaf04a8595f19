// Harness for the funnel's trigger ports, with PULSE, masks and ARM given over APB.
module fv_cti_top
  import gz_funnel_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input logic [63:0] free_i
);

  `include "gz_assert.svh"

  localparam int unsigned Inputs = 2;
  localparam int unsigned Entries = 1024;
  localparam int unsigned Sources = Inputs + 2;
  localparam int unsigned SrcHalt = Inputs;
  localparam int unsigned SrcPulse = Inputs + 1;
  localparam int unsigned Stages = TrigLatency - 1;

  // Masks of the small build as software sets them
  typedef struct packed {
    logic [Channels-1:0][Inputs:0]   chan_in;  // bit Inputs is halt_i
    logic [Channels-1:0][Inputs-1:0] chan_halt;
    logic [Channels-1:0]             cap_mask;
    logic [Channels-1:0]             up_mask;
  } masks_t;

  typedef struct packed {
    logic [Sources-1:0]  evt;
    logic [Channels-1:0] fired;
    logic [Inputs-1:0]   halt;
    logic                up;
    logic                cap_any;
  } route_t;

  logic [Inputs-1:0]          src_valid;
  logic [Inputs-1:0][RecW-1:0] src_data;
  logic [Inputs-1:0]          mon_trig;
  logic [Inputs-1:0]          mon_trig_ack;
  logic [Inputs-1:0]          mon_halt;
  logic                       trig;
  logic                       trig_ack;
  logic                       halt;
  logic                       psel_q;
  logic                       penable_q;
  logic                       pwrite_q;
  logic [11:0]                paddr_q;
  logic [31:0]                pwdata_q;
  logic [3:0]                 pstrb_q;
  logic                       pready;
  logic                       pslverr;

  // RESET
  // The funnel leaves reset at the second edge with rst_ni high.
  logic [1:0] alive_q;
  logic       in_reset;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= '0;
    end else begin
      alive_q <= {alive_q[0], 1'b1};
    end
  end

  assign in_reset = !alive_q[1];

  // ENVIRONMENT
  fv_handshake #(
      .Inputs(Inputs)
  ) u_handshake (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .strict_i      (free_i[63]),
      .raise_i       (free_i[Inputs-1:0]),
      .drop_i        (free_i[2+:Inputs]),
      .ack_i         (free_i[5]),
      .mon_trig_ack_i(mon_trig_ack),
      .trig_i        (trig),
      .strict_o      (),
      .mon_trig_o    (mon_trig),
      .trig_ack_o    (trig_ack)
  );

  assign halt      = free_i[4];
  assign src_valid = free_i[7:6];
  assign src_data  = '0;

  // APB REQUESTER
  // Writes to CMD, the channel masks and INPUT_EN, and reads of STATUS. A
  // command word is mostly a legal one, now and then a refused one.
  logic [31:0] cmd_word;
  logic [11:0] pick_addr;
  logic [3:0]  pick_strb;
  logic        done;

  always_comb begin
    case (free_i[20:17])
      4'd0, 4'd1: cmd_word = 32'h1;
      4'd2: cmd_word = 32'h2;
      4'd3: cmd_word = 32'h8;
      4'd12: cmd_word = 32'h5;
      4'd13: cmd_word = 32'h14;
      4'd14, 4'd15: cmd_word = free_i[58:27];
      default: cmd_word = 32'h4 | {20'd0, free_i[24:21], 8'd0};
    endcase
    case (free_i[12:9])
      4'd4, 4'd5, 4'd6, 4'd7: pick_addr = RegChanIn + {8'd0, free_i[10:9], 2'd0};
      4'd8, 4'd9, 4'd10, 4'd11: pick_addr = RegChanHalt + {8'd0, free_i[10:9], 2'd0};
      4'd12: pick_addr = RegChanOut;
      4'd13: pick_addr = RegStatus;
      4'd14: pick_addr = RegInputEn;
      default: pick_addr = RegCmd;
    endcase
    pick_strb = free_i[13] ? 4'hF : free_i[16:13];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      psel_q    <= 1'b0;
      penable_q <= 1'b0;
      pwrite_q  <= 1'b0;
      paddr_q   <= '0;
      pwdata_q  <= '0;
      pstrb_q   <= '0;
    end else if (!psel_q) begin
      if (free_i[8]) begin
        psel_q   <= 1'b1;
        paddr_q  <= pick_addr;
        pwrite_q <= pick_addr != RegStatus;
        pwdata_q <= (pick_addr == RegCmd) ? cmd_word : free_i[58:27];
        pstrb_q  <= (pick_addr == RegStatus) ? 4'h0 : pick_strb;
      end
    end else if (!penable_q) begin
      penable_q <= 1'b1;
    end else if (pready) begin
      psel_q    <= 1'b0;
      penable_q <= 1'b0;
    end
  end

  assign done = psel_q && penable_q && pready;

  gz_funnel #(
      .Inputs (Inputs),
      .Entries(Entries)
  ) u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .src_valid_i   (src_valid),
      .src_ready_o   (),
      .src_data_i    (src_data),
      .mon_trig_i    (mon_trig),
      .mon_trig_ack_o(mon_trig_ack),
      .mon_halt_o    (mon_halt),
      .trig_o        (trig),
      .trig_ack_i    (trig_ack),
      .halt_i        (halt),
      .psel_i        (psel_q),
      .penable_i     (penable_q),
      .pwrite_i      (pwrite_q),
      .paddr_i       (paddr_q),
      .pwdata_i      (pwdata_q),
      .pstrb_i       (pstrb_q),
      .pprot_i       (3'd0),
      .pready_o      (pready),
      .prdata_o      (),
      .pslverr_o     (pslverr),
      .irq_o         ()
  );

  // REGISTER MODEL
  // Shadow masks follow the completed writes lane by lane. ARM copies them
  // when its write completes without an error, which is how software sees
  // that it was taken. A PULSE is judged by its word alone.
  logic [31:0] lanes;
  logic [31:0] word;
  logic        wrote;
  logic        arm;
  logic        pulse;
  masks_t      shadow_q;
  masks_t      applied_q;

  assign lanes = {{8{pstrb_q[3]}}, {8{pstrb_q[2]}}, {8{pstrb_q[1]}}, {8{pstrb_q[0]}}};
  assign word  = pwdata_q & lanes;
  assign wrote = done && pwrite_q && !pslverr;
  assign arm   = wrote && paddr_q == RegCmd && word[3:0] == 4'b0001;
  assign pulse = done && pwrite_q && paddr_q == RegCmd && word[3:0] == 4'b0100
                 && (word & ~32'h0000_0F0F) == '0;

  function automatic logic [Inputs:0] chan_in_bits(logic [31:0] value);
    return {value[MaxInputs], value[Inputs-1:0]};
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q  <= '0;
      applied_q <= '0;
    end else if (in_reset) begin
      shadow_q  <= '0;
      applied_q <= '0;
    end else begin
      if (wrote) begin
        for (int c = 0; c < Channels; c++) begin
          if (paddr_q == RegChanIn + 12'(4 * c)) begin
            shadow_q.chan_in[c] <= (shadow_q.chan_in[c] & ~chan_in_bits(lanes))
                                   | chan_in_bits(word);
          end
          if (paddr_q == RegChanHalt + 12'(4 * c)) begin
            shadow_q.chan_halt[c] <= (shadow_q.chan_halt[c] & ~lanes[Inputs-1:0])
                                     | word[Inputs-1:0];
          end
        end
        if (paddr_q == RegChanOut) begin
          shadow_q.cap_mask <= (shadow_q.cap_mask & ~lanes[3:0]) | word[3:0];
          shadow_q.up_mask  <= (shadow_q.up_mask & ~lanes[11:8]) | word[11:8];
        end
      end
      if (arm) begin
        applied_q <= shadow_q;
      end
    end
  end

  // EVENT MODEL
  // Inputs are taken as low inside reset; the applied masks routed here are
  // those after the sampling edge.
  logic [Inputs-1:0]   mon_seen_q;
  logic                halt_seen_q;
  logic [Sources-1:0]  sampled;
  logic [Sources-1:0]  evt_q;
  logic [Channels-1:0] pulse_chan_q;

  assign sampled = in_reset ? '0 : {pulse, halt && !halt_seen_q, mon_trig & ~mon_seen_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mon_seen_q   <= '0;
      halt_seen_q  <= 1'b0;
      evt_q        <= '0;
      pulse_chan_q <= '0;
    end else begin
      mon_seen_q   <= in_reset ? '0 : mon_trig;
      halt_seen_q  <= !in_reset && halt;
      evt_q        <= sampled;
      pulse_chan_q <= word[11:8];
    end
  end

  route_t route;

  always_comb begin
    logic [Sources-1:0][Channels-1:0] chans;
    logic [Channels-1:0]              up_chans;
    route = '0;
    chans = '0;
    up_chans = '0;
    route.evt = evt_q;
    for (int j = 0; j < Sources; j++) begin
      for (int c = 0; c < Channels; c++) begin
        chans[j][c] = evt_q[j] && ((j == SrcPulse) ? pulse_chan_q[c] : applied_q.chan_in[c][j]);
      end
      route.fired |= chans[j];
      route.cap_any |= |(chans[j] & applied_q.cap_mask);
      if (j != SrcHalt) begin
        up_chans |= chans[j];
      end
    end
    route.up = |(up_chans & applied_q.up_mask);
    for (int n = 0; n < Inputs; n++) begin
      for (int c = 0; c < Channels; c++) begin
        route.halt[n] |= route.fired[c] && applied_q.chan_halt[c][n];
      end
    end
  end

  route_t [Stages-1:0] route_q;
  route_t              due;
  route_t              due_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      route_q <= '0;
      due_q   <= '0;
    end else if (in_reset) begin
      route_q <= '0;
      due_q   <= '0;
    end else begin
      route_q <= {route_q[Stages-2:0], route};
      due_q   <= due;
    end
  end

  assign due = route_q[Stages-1];

  // EFFECT MODEL
  logic trig_exp_q;
  logic trig_q;
  logic trig_ack_q1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trig_exp_q  <= 1'b0;
      trig_q      <= 1'b0;
      trig_ack_q1 <= 1'b0;
    end else begin
      trig_exp_q  <= !in_reset && (trig_exp_q ? !trig_ack : due.up && !trig_ack);
      trig_q      <= trig;
      trig_ack_q1 <= trig_ack;
    end
  end

  // PROPERTIES
  // The capture trigger is read where it leaves the matrix toward capture
  // control, with the run state of the same cycle.
  logic p_quiet;
  logic p_ack;
  logic p_halt_pulse;
  logic p_trig;
  logic p_capture;
  logic p_up_rules;
  logic p_halt_not_up;

  assign p_quiet       = !in_reset || (mon_trig_ack == '0 && mon_halt == '0 && !trig);
  assign p_ack         = mon_trig_ack == mon_seen_q;
  assign p_halt_pulse  = mon_halt == due_q.halt;
  assign p_trig        = trig == trig_exp_q;
  assign p_capture     = in_reset || u_dut.capture == (u_dut.state == StArmed && due.cap_any);
  assign p_up_rules    = (!(!trig_q && trig) || !trig_ack_q1) && (!(trig_q && !trig) || trig_ack_q1)
                         && (!(trig_q && !trig_ack_q1) || trig || in_reset);
  assign p_halt_not_up = !(!trig_q && trig) || (due_q.evt & ~(Sources'(1) << SrcHalt)) != '0;

  // INDUCTION HELPERS
  // The model's masks are the register file's, bit for bit, an access phase
  // follows its setup cycle, the register file's decode flops hold the
  // decode of the address and data that the requester holds, and no fetch
  // is under way, as the requester reads no buffer data.
  logic p_helpers;

  always_comb begin
    p_helpers = u_dut.u_rst_sync.sync_q == alive_q && (!penable_q || psel_q)
                && (!penable_q || (u_dut.u_regs.sel_q == u_dut.u_regs.setup_sel
                                   && u_dut.u_regs.wdata_q == word
                                   && u_dut.u_regs.wmask_q == lanes
                                   && u_dut.u_regs.word_q == paddr_q[3:2]))
                && !u_dut.u_regs.fetch_busy_q;
    for (int c = 0; c < Channels; c++) begin
      p_helpers &= chan_in_bits(32'(u_dut.u_regs.shadow_q.chan_in[c])) == shadow_q.chan_in[c]
                   && u_dut.u_regs.shadow_q.chan_halt[c][Inputs-1:0] == shadow_q.chan_halt[c]
                   && chan_in_bits(32'(u_dut.u_regs.cfg_q.chan_in[c])) == applied_q.chan_in[c]
                   && u_dut.u_regs.cfg_q.chan_halt[c][Inputs-1:0] == applied_q.chan_halt[c];
    end
    p_helpers &= u_dut.u_regs.shadow_q.cap_mask == shadow_q.cap_mask
                 && u_dut.u_regs.shadow_q.up_mask == shadow_q.up_mask
                 && u_dut.u_regs.cfg_q.cap_mask == applied_q.cap_mask
                 && u_dut.u_regs.cfg_q.up_mask == applied_q.up_mask;
  end

  // PROOF FORM
`ifdef FORMAL
  fv_start u_start (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  always_comb begin
    if (!rst_ni) begin
      p_reset_quiet : assert (mon_trig_ack == '0 && mon_halt == '0 && !trig);
    end else begin
      p_sync_quiet : assert (p_quiet);
      p_latency : assert (p_ack && p_halt_pulse && p_trig && p_capture);
      p_handshake : assert (p_up_rules);
      p_halt_up : assert (p_halt_not_up);
      p_induction : assert (p_helpers);
    end
  end

  // reach of the cover run
  logic in_reset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_reset_q <= 1'b1;
    end else begin
      in_reset_q <= in_reset;
    end
  end

  always_comb begin
    if (rst_ni) begin
      r_pulse_up : cover (due.evt == (Sources'(1) << SrcPulse) && due.up && !trig_exp_q
                          && !trig_ack);
      r_pulse_halt : cover (due_q.evt[SrcPulse] && mon_halt != '0);
      r_arm_in_flight : cover (arm && shadow_q != applied_q && route_q != '0);
      r_event_at_reset_end : cover (in_reset_q && !in_reset && mon_trig != '0);
      r_capture : cover (u_dut.capture);
    end
  end
`endif

  // SIMULATION FORM
  `GZ_ASSERT(a_quiet, p_quiet)
  `GZ_ASSERT(a_ack, p_ack)
  `GZ_ASSERT(a_halt_pulse, p_halt_pulse)
  `GZ_ASSERT(a_trig, p_trig)
  `GZ_ASSERT(a_capture, p_capture)
  `GZ_ASSERT(a_up_rules, p_up_rules)
  `GZ_ASSERT(a_halt_not_up, p_halt_not_up)
  `GZ_ASSERT(a_helpers, p_helpers)
  `GZ_COVER(c_pulse_up, $past(pulse, TrigLatency) && $rose(trig))
  `GZ_COVER(c_pulse_halt, due_q.evt[SrcPulse] && mon_halt != '0)
  `GZ_COVER(c_arm_between, arm && route_q != '0)
  `GZ_COVER(c_event_at_reset_end, $past(in_reset) && !in_reset && mon_trig != '0)

endmodule
