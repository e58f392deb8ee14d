// Reciprocal from a 1,024-entry seed table and one Newton step, three stages.
`include "atr_assert.svh"

module atr_recip #(
    parameter  int unsigned IN_WIDTH = 32,
    localparam int unsigned ExpWidth = $clog2(IN_WIDTH)
) (
    input  logic                clk_i,
    input  logic                en_i,
    input  logic [IN_WIDTH-1:0] x_i,
    output logic [        23:0] y_o,    // UQ0.24, 1/x = y_o * 2^-24 * 2^-e_o
    output logic [        15:0] y16_o,
    output logic [ExpWidth-1:0] e_o
);

  import atr_recip_table_pkg::*;

  localparam int unsigned NormWidth = 32;
  localparam int unsigned ShiftWidth = $clog2(NormWidth);
  localparam int unsigned MantWidth = 24;  // UQ1.23
  localparam int unsigned SeedWidth = 16;  // UQ0.16
  localparam int unsigned IndexWidth = 10;
  localparam int unsigned ProdWidth = MantWidth + SeedWidth;
  localparam int unsigned StepWidth = SeedWidth + MantWidth + 1;
  localparam int unsigned StepShift = 15;

  `ATR_STATIC_ASSERT(InputWidth_A, IN_WIDTH >= 2 && IN_WIDTH <= NormWidth)

  // STAGE 1 NORMALIZE AND SEED
  logic [  IN_WIDTH-1:0] x_nz;
  logic [  ExpWidth-1:0] msb;
  logic [ NormWidth-1:0] norm;
  logic [IndexWidth-1:0] index;

  assign x_nz = (x_i == '0) ? IN_WIDTH'(1) : x_i;

  always_comb begin
    msb = '0;
    for (int unsigned i = 0; i < IN_WIDTH; i++) begin
      if (x_nz[i]) begin
        msb = ExpWidth'(i);
      end
    end
  end

  assign norm  = NormWidth'(x_nz) << (ShiftWidth'(NormWidth - 1) - ShiftWidth'(msb));
  assign index = norm[NormWidth-2-:IndexWidth];

  logic [ ExpWidth-1:0] s1_exp_q;
  logic [MantWidth-1:0] s1_mant_q;
  logic [SeedWidth-1:0] s1_seed_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      s1_exp_q  <= msb;
      s1_mant_q <= norm[NormWidth-1-:MantWidth];
      s1_seed_q <= RecipTable[index];
    end
  end

  // STAGE 2 ERROR TERM
  // The stage keeps ~q, and stage 3 adds the seed back, so y0 * (2^24 - q) needs no subtractor.
  logic [MantWidth-1:0] s2_q;
  logic [ ExpWidth-1:0] s2_exp_q;
  logic [MantWidth-1:0] s2_q_inv_q;
  logic [SeedWidth-1:0] s2_seed_q;

  assign s2_q = MantWidth'((ProdWidth'(s1_mant_q) * ProdWidth'(s1_seed_q)) >> SeedWidth);

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      s2_exp_q   <= s1_exp_q;
      s2_q_inv_q <= ~s2_q;
      s2_seed_q  <= s1_seed_q;
    end
  end

  // STAGE 3 NEWTON STEP
  logic [MantWidth-1:0] s3_y;
  logic [ ExpWidth-1:0] s3_exp_q;
  logic [MantWidth-1:0] s3_y_q;

  assign s3_y = MantWidth'((StepWidth'(s2_seed_q) * StepWidth'(s2_q_inv_q) + StepWidth'(s2_seed_q)) >>
                           StepShift);

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      s3_exp_q <= s2_exp_q;
      s3_y_q   <= s3_y;
    end
  end

  assign y_o   = s3_y_q;
  assign y16_o = s3_y_q[MantWidth-1-:SeedWidth];
  assign e_o   = s3_exp_q;

  // ASSERTIONS
  `ATR_ASSERT_CLK(InputKnown_A, !en_i || !$isunknown(x_i), clk_i, 1'b0)
  `ATR_ASSERT_CLK(Normalized_A, norm[NormWidth-1], clk_i, 1'b0)

endmodule
