// Engine top that runs the synthesized netlist in its place.
`include "atr_assert.svh"

module atr_top
  import atr_pkg::*;
  import atr_host_pkg::*;
#(
    parameter int unsigned Flows = 4096,
    parameter int unsigned FlowSpaceLog2 = 12,
    parameter int unsigned Paths = 1,
    parameter int unsigned FineSlots = 1024,
    parameter int unsigned CoarseSlots = 1024,
    parameter bit SpillEn = 1'b0,
    parameter bit PathEn = 1'b0,
    parameter bit TelEn = 1'b0
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic [63:0] time_ns_i,
    output logic        irq_o,

    // AXI4-Lite slave
    input  logic                     s_axil_awvalid_i,
    output logic                     s_axil_awready_o,
    input  logic [AxilAddrWidth-1:0] s_axil_awaddr_i,
    input  logic [              2:0] s_axil_awprot_i,
    input  logic                     s_axil_wvalid_i,
    output logic                     s_axil_wready_o,
    input  logic [AxilDataWidth-1:0] s_axil_wdata_i,
    input  logic [              3:0] s_axil_wstrb_i,
    output logic                     s_axil_bvalid_o,
    input  logic                     s_axil_bready_i,
    output logic [              1:0] s_axil_bresp_o,
    input  logic                     s_axil_arvalid_i,
    output logic                     s_axil_arready_o,
    input  logic [AxilAddrWidth-1:0] s_axil_araddr_i,
    input  logic [              2:0] s_axil_arprot_i,
    output logic                     s_axil_rvalid_o,
    input  logic                     s_axil_rready_i,
    output logic [AxilDataWidth-1:0] s_axil_rdata_o,
    output logic [              1:0] s_axil_rresp_o,

    // feedback, doorbells, grants
    input  logic         s_fb_tvalid_i,
    output logic         s_fb_tready_o,
    input  logic [127:0] s_fb_tdata_i,
    input  logic         s_db_tvalid_i,
    output logic         s_db_tready_o,
    input  logic [ 63:0] s_db_tdata_i,
    output logic         m_gnt_tvalid_o,
    input  logic         m_gnt_tready_i,
    output logic [ 63:0] m_gnt_tdata_o,

    // AXI4 master to host memory
    output logic                      m_axi_awvalid_o,
    input  logic                      m_axi_awready_i,
    output logic [    AxiIdWidth-1:0] m_axi_awid_o,
    output logic [  AxiAddrWidth-1:0] m_axi_awaddr_o,
    output logic [               7:0] m_axi_awlen_o,
    output logic [               2:0] m_axi_awsize_o,
    output logic [               1:0] m_axi_awburst_o,
    output logic                      m_axi_wvalid_o,
    input  logic                      m_axi_wready_i,
    output logic [  AxiDataWidth-1:0] m_axi_wdata_o,
    output logic [AxiDataWidth/8-1:0] m_axi_wstrb_o,
    output logic                      m_axi_wlast_o,
    input  logic                      m_axi_bvalid_i,
    output logic                      m_axi_bready_o,
    input  logic [    AxiIdWidth-1:0] m_axi_bid_i,
    input  logic [               1:0] m_axi_bresp_i,
    output logic                      m_axi_arvalid_o,
    input  logic                      m_axi_arready_i,
    output logic [    AxiIdWidth-1:0] m_axi_arid_o,
    output logic [  AxiAddrWidth-1:0] m_axi_araddr_o,
    output logic [               7:0] m_axi_arlen_o,
    output logic [               2:0] m_axi_arsize_o,
    output logic [               1:0] m_axi_arburst_o,
    input  logic                      m_axi_rvalid_i,
    output logic                      m_axi_rready_o,
    input  logic [    AxiIdWidth-1:0] m_axi_rid_i,
    input  logic [  AxiDataWidth-1:0] m_axi_rdata_i,
    input  logic [               1:0] m_axi_rresp_i,
    input  logic                      m_axi_rlast_i
);

  // NETLIST SIZES
  // The netlist holds one set of sizes, given by the ATR_NETLIST_* defines of its build, so a
  // testbench that asks for others stops at elaboration.
  localparam bit SizesMatch = Flows == `ATR_NETLIST_Flows &&
      FlowSpaceLog2 == `ATR_NETLIST_FlowSpaceLog2 && Paths == `ATR_NETLIST_Paths &&
      FineSlots == `ATR_NETLIST_FineSlots && CoarseSlots == `ATR_NETLIST_CoarseSlots &&
      SpillEn == `ATR_NETLIST_SpillEn && PathEn == `ATR_NETLIST_PathEn && TelEn == `ATR_NETLIST_TelEn;

  `ATR_STATIC_ASSERT(NetlistSizes_A, SizesMatch)

  atr_top_netlist u_netlist (.*);

endmodule
