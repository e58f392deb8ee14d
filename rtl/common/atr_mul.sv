// Pipelined unsigned multiplier.
`include "atr_assert.svh"

module atr_mul #(
    parameter  int unsigned A_WIDTH = 24,
    parameter  int unsigned B_WIDTH = 16,
    parameter  int unsigned STAGES  = 1,
    localparam int unsigned PWidth  = A_WIDTH + B_WIDTH
) (
    input  logic               clk_i,
    input  logic               en_i,
    input  logic [A_WIDTH-1:0] a_i,
    input  logic [B_WIDTH-1:0] b_i,
    output logic [ PWidth-1:0] p_o
);

  `ATR_STATIC_ASSERT(StageCount_A, STAGES == 1 || STAGES == 2)

  logic [A_WIDTH-1:0] a_op;
  logic [B_WIDTH-1:0] b_op;
  logic [ PWidth-1:0] p_q;

  // OPERAND REGISTERS
  if (STAGES == 2) begin : gen_operand_regs
    logic [A_WIDTH-1:0] a_q;
    logic [B_WIDTH-1:0] b_q;

    always_ff @(posedge clk_i) begin
      if (en_i) begin
        a_q <= a_i;
        b_q <= b_i;
      end
    end

    assign a_op = a_q;
    assign b_op = b_q;
  end else begin : gen_operand_direct
    assign a_op = a_i;
    assign b_op = b_i;
  end

  // PRODUCT
  always_ff @(posedge clk_i) begin
    if (en_i) begin
      p_q <= PWidth'(a_op) * PWidth'(b_op);
    end
  end

  assign p_o = p_q;

  // ASSERTIONS
  `ATR_ASSERT_CLK(OperandKnown_A, !en_i || !$isunknown({a_i, b_i}), clk_i, 1'b0)

endmodule
