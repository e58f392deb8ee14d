// Single-port SRAM with one-cycle read latency.
`include "atr_assert.svh"

module atr_sram_sp #(
    parameter int unsigned DEPTH = 1024,
    parameter int unsigned WIDTH = 32,
    localparam int unsigned AddrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                 clk_i,
    input  logic                 req_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [    WIDTH-1:0] wdata_i,
    output logic [    WIDTH-1:0] rdata_o
);

  // rdata_o is defined only in the cycle after a read. Callers must not rely on it holding,
  // because the PDK macros do not promise that.

  // MACRO SELECTION
  // Layout builds define ATR_SRAM_MACROS to place the PDK macro whose shape matches DEPTH and
  // WIDTH exactly. Other shapes keep the array, which synthesis refuses above 4,096 bits.
`ifdef ATR_SRAM_MACROS
  `define ATR_FAKERAM7(d, w) \
  if (DEPTH == d && WIDTH == w) begin : gen_fakeram7_``d``x``w \
    fakeram7_``d``x``w u_macro ( \
        .clk    (clk_i), \
        .ce_in  (req_i), \
        .we_in  (we_i), \
        .addr_in(addr_i), \
        .wd_in  (wdata_i), \
        .rd_out (rdata_o) \
    ); \
  end else
  `ATR_FAKERAM7(64, 21)
  `ATR_FAKERAM7(64, 25)
  `ATR_FAKERAM7(64, 28)
  `ATR_FAKERAM7(64, 256)
  `ATR_FAKERAM7(128, 64)
  `ATR_FAKERAM7(256, 32)
  `ATR_FAKERAM7(256, 34)
  `ATR_FAKERAM7(256, 256)
  `ATR_FAKERAM7(2048, 39)
  `undef ATR_FAKERAM7
`endif
  if (1'b1) begin : gen_array
    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i && we_i) begin
        mem_q[addr_i] <= wdata_i;
      end
      if (req_i && !we_i) begin
        rdata_q <= mem_q[addr_i];
      end
    end

    assign rdata_o = rdata_q;
  end

  // ASSERTIONS
  `ATR_ASSERT_CLK(AddrKnown_A, !req_i || !$isunknown({we_i, addr_i}), clk_i, 1'b0)
  `ATR_ASSERT_CLK(AddrRange_A, !req_i || (32'(addr_i) < DEPTH), clk_i, 1'b0)

endmodule
