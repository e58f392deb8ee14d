// Behavioural models of the fakeram7 and fakeregfile macros, for netlist simulation only.

// SINGLE PORT
// A read returns the word one cycle later, and the output holds until the next read.
module atr_gls_fakeram #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32,
    localparam int unsigned AddrWidth = $clog2(DEPTH)
) (
    input  logic                 clk,
    input  logic                 ce_in,
    input  logic                 we_in,
    input  logic [AddrWidth-1:0] addr_in,
    input  logic [    WIDTH-1:0] wd_in,
    output logic [    WIDTH-1:0] rd_out
);

  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rd_out <= mem[addr_in];
    end
  end

endmodule

// ONE READ AND ONE WRITE PORT
// A read of the word being written returns the old word.
module atr_gls_fakeregfile #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 64,
    localparam int unsigned AddrWidth = $clog2(DEPTH)
) (
    input  logic                 rclk,
    input  logic                 ren_in,
    input  logic [AddrWidth-1:0] raddr_in,
    output logic [    WIDTH-1:0] rdata_out,
    input  logic                 wclk,
    input  logic                 wen_in,
    input  logic [AddrWidth-1:0] waddr_in,
    input  logic [    WIDTH-1:0] wdata_in,
    input  logic [    WIDTH-1:0] wmask_in
);

  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

endmodule

// MACRO NAMES
`define ATR_GLS_FAKERAM(d, w) \
module fakeram7_``d``x``w ( \
    input  logic                 clk, \
    input  logic                 ce_in, \
    input  logic                 we_in, \
    input  logic [$clog2(d)-1:0] addr_in, \
    input  logic [        w-1:0] wd_in, \
    output logic [        w-1:0] rd_out \
); \
  atr_gls_fakeram #(.DEPTH(d), .WIDTH(w)) u_model (.*); \
endmodule

`define ATR_GLS_FAKEREGFILE(d, w) \
module fakeregfile_``d``x``w ( \
    input  logic                 rclk, \
    input  logic                 ren_in, \
    input  logic [$clog2(d)-1:0] raddr_in, \
    output logic [        w-1:0] rdata_out, \
    input  logic                 wclk, \
    input  logic                 wen_in, \
    input  logic [$clog2(d)-1:0] waddr_in, \
    input  logic [        w-1:0] wdata_in, \
    input  logic [        w-1:0] wmask_in \
); \
  atr_gls_fakeregfile #(.DEPTH(d), .WIDTH(w)) u_model (.*); \
endmodule

`ATR_GLS_FAKERAM(64, 21)
`ATR_GLS_FAKERAM(64, 25)
`ATR_GLS_FAKERAM(64, 28)
`ATR_GLS_FAKERAM(64, 256)
`ATR_GLS_FAKERAM(128, 64)
`ATR_GLS_FAKERAM(256, 32)
`ATR_GLS_FAKERAM(256, 34)
`ATR_GLS_FAKERAM(256, 256)
`ATR_GLS_FAKERAM(2048, 39)
`ATR_GLS_FAKEREGFILE(32, 46)
`ATR_GLS_FAKEREGFILE(64, 64)
`ATR_GLS_FAKEREGFILE(128, 64)

`undef ATR_GLS_FAKERAM
`undef ATR_GLS_FAKEREGFILE
