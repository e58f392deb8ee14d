// Pin-level bundle of the engine top for the bus-functional models.
interface atr_top_if (
    input logic clk
);

  import atr_pkg::*;

  logic            rst_n;
  longint unsigned cycle;  // cycles since the testbench started
  logic [63:0] time_ns;
  logic        irq;

  // AXI4-LITE
  logic                     awvalid;
  logic                     awready;
  logic [AxilAddrWidth-1:0] awaddr;
  logic [2:0]               awprot;
  logic                     wvalid;
  logic                     wready;
  logic [AxilDataWidth-1:0] wdata;
  logic [3:0]               wstrb;
  logic                     bvalid;
  logic                     bready;
  logic [1:0]               bresp;
  logic                     arvalid;
  logic                     arready;
  logic [AxilAddrWidth-1:0] araddr;
  logic [2:0]               arprot;
  logic                     rvalid;
  logic                     rready;
  logic [AxilDataWidth-1:0] rdata;
  logic [1:0]               rresp;

  // STREAMS
  logic         fb_valid;
  logic         fb_ready;
  logic [127:0] fb_data;
  logic         db_valid;
  logic         db_ready;
  logic [63:0]  db_data;
  logic         gnt_valid;
  logic         gnt_ready;
  logic [63:0]  gnt_data;

  // AXI4 HOST MEMORY
  logic                      m_awvalid;
  logic                      m_awready;
  logic [AxiIdWidth-1:0]     m_awid;
  logic [AxiAddrWidth-1:0]   m_awaddr;
  logic [7:0]                m_awlen;
  logic [2:0]                m_awsize;
  logic [1:0]                m_awburst;
  logic                      m_wvalid;
  logic                      m_wready;
  logic [AxiDataWidth-1:0]   m_wdata;
  logic [AxiDataWidth/8-1:0] m_wstrb;
  logic                      m_wlast;
  logic                      m_bvalid;
  logic                      m_bready;
  logic [AxiIdWidth-1:0]     m_bid;
  logic [1:0]                m_bresp;
  logic                      m_arvalid;
  logic                      m_arready;
  logic [AxiIdWidth-1:0]     m_arid;
  logic [AxiAddrWidth-1:0]   m_araddr;
  logic [7:0]                m_arlen;
  logic [2:0]                m_arsize;
  logic [1:0]                m_arburst;
  logic                      m_rvalid;
  logic                      m_rready;
  logic [AxiIdWidth-1:0]     m_rid;
  logic [AxiDataWidth-1:0]   m_rdata;
  logic [1:0]                m_rresp;
  logic                      m_rlast;

endinterface
