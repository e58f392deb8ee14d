// Behavioural model of a fakeregfile macro with one read and one write port.
module atr_macro_1r1w_model #(
    parameter int unsigned DEPTH = 128,
    parameter int unsigned WIDTH = 64,
    localparam int unsigned AddrWidth = $clog2(DEPTH)
) (
    input  logic                 rclk_i,
    input  logic                 ren_i,
    input  logic [AddrWidth-1:0] raddr_i,
    output logic [    WIDTH-1:0] rdata_o,
    input  logic                 wclk_i,
    input  logic                 wen_i,
    input  logic [AddrWidth-1:0] waddr_i,
    input  logic [    WIDTH-1:0] wdata_i,
    input  logic [    WIDTH-1:0] wmask_i
);

  logic [WIDTH-1:0] mem_q[DEPTH];

  // Icarus takes no package function called as a statement, and its netlist runs count no
  // macros.
`ifndef __ICARUS__
  initial atr_macro_census_pkg::enrol($sformatf("%m"));
`endif

  // READ
  // On one clock a read of the word being written returns the old word. The output is made
  // unknown after every cycle without a read.
  always_ff @(posedge rclk_i) begin
    rdata_o <= 'x;
    if (ren_i && !$isunknown(raddr_i)) begin
      rdata_o <= mem_q[raddr_i];
    end
  end

  // WRITE
  // A mask bit of one writes its data bit. An unknown control corrupts the whole array.
  always_ff @(posedge wclk_i) begin
    if ($isunknown(wen_i) || (wen_i && $isunknown(waddr_i))) begin
      for (int unsigned word = 0; word < DEPTH; word++) begin
        mem_q[word] <= 'x;
      end
    end else if (wen_i) begin
      mem_q[waddr_i] <= (mem_q[waddr_i] & ~wmask_i) | (wdata_i & wmask_i);
    end
  end

endmodule
