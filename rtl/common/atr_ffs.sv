// Lowest set bit of a vector, found by a binary tree.
`include "atr_assert.svh"

module atr_ffs #(
    parameter int unsigned WIDTH = 64,
    localparam int unsigned IdxWidth = (WIDTH > 1) ? $clog2(WIDTH) : 1
) (
    input  logic [   WIDTH-1:0] bits_i,
    output logic                any_o,
    output logic [IdxWidth-1:0] index_o
);

  localparam int unsigned Levels = IdxWidth;

  // TREE
  // Level l holds 2^l nodes. A node takes its lower half's index whenever that half has a bit.
  for (genvar l = Levels; l >= 0; l--) begin : gen_level
    logic [(1 << l)-1:0] any;
    logic [IdxWidth-1:0] index[1 << l];

    for (genvar n = 0; n < (1 << l); n++) begin : gen_node
      if (l == Levels) begin : gen_leaf
        assign any[n]   = (n < WIDTH) ? bits_i[n] : 1'b0;
        assign index[n] = IdxWidth'(n);
      end else begin : gen_inner
        assign any[n] = gen_level[l+1].any[2*n] | gen_level[l+1].any[2*n+1];
        assign index[n] = gen_level[l+1].any[2*n] ? gen_level[l+1].index[2*n]
                                                   : gen_level[l+1].index[2*n+1];
      end
    end
  end

  assign any_o   = gen_level[0].any[0];
  assign index_o = gen_level[0].index[0];

endmodule
