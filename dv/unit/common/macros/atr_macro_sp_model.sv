// Behavioural model of a one-port fakeram macro without a write mask.
module atr_macro_sp_model #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 32,
    localparam int unsigned AddrWidth = $clog2(DEPTH)
) (
    input  logic                 clk_i,
    input  logic                 ce_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [    WIDTH-1:0] wdata_i,
    output logic [    WIDTH-1:0] rdata_o
);

  logic [WIDTH-1:0] mem_q[DEPTH];

  // Icarus takes no package function called as a statement, and its netlist runs count no
  // macros.
`ifndef __ICARUS__
  initial atr_macro_census_pkg::enrol($sformatf("%m"));
`endif

  // The output is made unknown after every cycle that is not a read, so a caller that relies
  // on it holding reads garbage in simulation. An unknown control corrupts the whole array.
  always_ff @(posedge clk_i) begin
    rdata_o <= 'x;
    if (ce_i) begin
      if ($isunknown({we_i, addr_i})) begin
        for (int unsigned word = 0; word < DEPTH; word++) begin
          mem_q[word] <= 'x;
        end
      end else if (we_i) begin
        mem_q[addr_i] <= wdata_i;
      end else begin
        rdata_o <= mem_q[addr_i];
      end
    end
  end

endmodule
