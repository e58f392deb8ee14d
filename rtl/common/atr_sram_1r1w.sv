// SRAM with one read port and one write port, one-cycle read latency.
`include "atr_assert.svh"

module atr_sram_1r1w #(
    parameter int unsigned DEPTH = 1024,
    parameter int unsigned WIDTH = 32,
    parameter bit WRITE_FIRST = 1'b0,  // same-address read returns the new data
    localparam int unsigned AddrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                 clk_i,
    input  logic                 re_i,
    input  logic [AddrWidth-1:0] raddr_i,
    output logic [    WIDTH-1:0] rdata_o,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] waddr_i,
    input  logic [    WIDTH-1:0] wdata_i
);

  // ARRAY
  // A read and a write to one address in one cycle return the old data from the array.
  // With WRITE_FIRST the write data is forwarded outside the array, so the choice does not
  // depend on what a macro does on a collision.
  logic [WIDTH-1:0] mem_q[DEPTH];
  logic [WIDTH-1:0] array_rdata_q;

  always_ff @(posedge clk_i) begin
    if (we_i) begin
      mem_q[waddr_i] <= wdata_i;
    end
    if (re_i) begin
      array_rdata_q <= mem_q[raddr_i];
    end
  end

  // READ DURING WRITE
  if (WRITE_FIRST) begin : gen_write_first
    logic             bypass_q;
    logic [WIDTH-1:0] bypass_data_q;

    always_ff @(posedge clk_i) begin
      if (re_i) begin
        bypass_q      <= we_i && (waddr_i == raddr_i);
        bypass_data_q <= wdata_i;
      end
    end

    assign rdata_o = bypass_q ? bypass_data_q : array_rdata_q;
  end else begin : gen_read_first
    assign rdata_o = array_rdata_q;
  end

  // ASSERTIONS
  `ATR_ASSERT_CLK(ReadAddrKnown_A, !re_i || !$isunknown(raddr_i), clk_i, 1'b0)
  `ATR_ASSERT_CLK(WriteAddrKnown_A, !we_i || !$isunknown(waddr_i), clk_i, 1'b0)
  `ATR_ASSERT_CLK(ReadAddrRange_A, !re_i || (32'(raddr_i) < DEPTH), clk_i, 1'b0)
  `ATR_ASSERT_CLK(WriteAddrRange_A, !we_i || (32'(waddr_i) < DEPTH), clk_i, 1'b0)

endmodule
