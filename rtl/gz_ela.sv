// Guzheng-ELA top level: transition and transaction monitor.
module gz_ela
  import gz_pkg::*;
#(
    parameter int unsigned AxiAddrW = 48,
    parameter int unsigned AxiIdW = 4
) (
    input  logic                clk_i,
    input  logic                rst_ni,

    // debug bus
    input  logic [BusW-1:0]     dbg_data_i,
    input  logic                dbg_valid_i,

    // APB4 completer
    input  logic                psel_i,
    input  logic                penable_i,
    input  logic                pwrite_i,
    input  logic [AddrW-1:0]    paddr_i,
    input  logic [31:0]         pwdata_i,
    input  logic [3:0]          pstrb_i,
    input  logic [2:0]          pprot_i,
    output logic                pready_o,
    output logic [31:0]         prdata_o,
    output logic                pslverr_o,
    output logic                irq_o,

    // AXI4 write manager
    output logic [AxiIdW-1:0]   m_axi_awid_o,
    output logic [AxiAddrW-1:0] m_axi_awaddr_o,
    output logic [7:0]          m_axi_awlen_o,
    output logic [2:0]          m_axi_awsize_o,
    output logic [1:0]          m_axi_awburst_o,
    output logic                m_axi_awlock_o,
    output logic [3:0]          m_axi_awcache_o,
    output logic [2:0]          m_axi_awprot_o,
    output logic [3:0]          m_axi_awqos_o,
    output logic                m_axi_awvalid_o,
    input  logic                m_axi_awready_i,
    output logic [127:0]        m_axi_wdata_o,
    output logic [15:0]         m_axi_wstrb_o,
    output logic                m_axi_wlast_o,
    output logic                m_axi_wvalid_o,
    input  logic                m_axi_wready_i,
    input  logic [AxiIdW-1:0]   m_axi_bid_i,
    input  logic [1:0]          m_axi_bresp_i,
    input  logic                m_axi_bvalid_i,
    output logic                m_axi_bready_o,

    // cross-trigger
    output logic                trig_o,
    input  logic                trig_ack_i,
    input  logic                halt_i
);
endmodule
