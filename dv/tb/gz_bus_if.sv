// Pin bundle between the testbench classes and gz_ela.
interface gz_bus_if (
    input logic clk
);
  // DRIVEN BY THE TESTBENCH
  logic           rst_n;
  logic   [255:0] dbg_data;
  logic           dbg_valid;
  logic           psel;
  logic           penable;
  logic           pwrite;
  logic   [ 11:0] paddr;
  logic   [ 31:0] pwdata;
  logic   [  3:0] pstrb;
  logic   [  2:0] pprot;
  logic           trig_ack;
  logic           halt;
  logic           awready;
  logic           wready;
  logic   [  3:0] bid;
  logic   [  1:0] bresp;
  logic           bvalid;
  logic           rec_ready;

  // DRIVEN BY THE BLOCK
  logic           pready;
  logic   [ 31:0] prdata;
  logic           pslverr;
  logic           irq;
  logic           trig;
  logic   [  3:0] awid;
  logic   [ 47:0] awaddr;
  logic   [  7:0] awlen;
  logic   [  2:0] awsize;
  logic   [  1:0] awburst;
  logic           awlock;
  logic   [  3:0] awcache;
  logic   [  2:0] awprot;
  logic   [  3:0] awqos;
  logic           awvalid;
  logic   [127:0] wdata;
  logic   [ 15:0] wstrb;
  logic           wlast;
  logic           wvalid;
  logic           bready;
  logic           rec_valid;
  logic   [127:0] rec_data;

  // VALUES SAMPLED AT EACH RISING EDGE
  // These flops see the values held before the edge, exactly as the block
  // does, so the classes read them without racing the block's own flops.
  logic           s_rst_n;
  logic   [255:0] s_dbg_data;
  logic           s_dbg_valid;
  logic           s_psel;
  logic           s_penable;
  logic           s_pwrite;
  logic   [ 11:0] s_paddr;
  logic   [ 31:0] s_pwdata;
  logic   [  3:0] s_pstrb;
  logic           s_pready;
  logic   [ 31:0] s_prdata;
  logic           s_pslverr;
  logic           s_irq;
  logic           s_trig;
  logic           s_trig_ack;
  logic           s_halt;
  logic           s_awvalid;
  logic           s_wvalid;
  logic           s_bready;
  logic           s_awready;
  logic           s_wready;
  logic   [  3:0] s_awid;
  logic   [ 47:0] s_awaddr;
  logic   [  7:0] s_awlen;
  logic   [  2:0] s_awsize;
  logic   [  1:0] s_awburst;
  logic           s_awlock;
  logic   [  3:0] s_awcache;
  logic   [  2:0] s_awprot;
  logic   [  3:0] s_awqos;
  logic   [127:0] s_wdata;
  logic   [ 15:0] s_wstrb;
  logic           s_wlast;
  logic           s_bvalid;
  logic           s_rec_valid;
  logic           s_rec_ready;
  logic   [127:0] s_rec_data;
  longint         edges;  // rising edges since time zero

  initial edges = 0;

  always @(posedge clk) begin
    s_rst_n     <= rst_n;
    s_dbg_data  <= dbg_data;
    s_dbg_valid <= dbg_valid;
    s_psel      <= psel;
    s_penable   <= penable;
    s_pwrite    <= pwrite;
    s_paddr     <= paddr;
    s_pwdata    <= pwdata;
    s_pstrb     <= pstrb;
    s_pready    <= pready;
    s_prdata    <= prdata;
    s_pslverr   <= pslverr;
    s_irq       <= irq;
    s_trig      <= trig;
    s_trig_ack  <= trig_ack;
    s_halt      <= halt;
    s_awvalid   <= awvalid;
    s_wvalid    <= wvalid;
    s_bready    <= bready;
    s_awready   <= awready;
    s_wready    <= wready;
    s_awid      <= awid;
    s_awaddr    <= awaddr;
    s_awlen     <= awlen;
    s_awsize    <= awsize;
    s_awburst   <= awburst;
    s_awlock    <= awlock;
    s_awcache   <= awcache;
    s_awprot    <= awprot;
    s_awqos     <= awqos;
    s_wdata     <= wdata;
    s_wstrb     <= wstrb;
    s_wlast     <= wlast;
    s_bvalid    <= bvalid;
    s_rec_valid <= rec_valid;
    s_rec_ready <= rec_ready;
    s_rec_data  <= rec_data;
    edges       <= edges + 1;
  end
endinterface
