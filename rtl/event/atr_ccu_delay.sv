// Delay decrease factor of the rate path: excess delay over srtt, times beta, in two stages.
module atr_ccu_delay
  import atr_pkg::*;
#(
    localparam int unsigned ExcessProdWidth = SrttWidth + InvMantWidth,
    localparam int unsigned BetaProdWidth   = InvMantWidth + 8
) (
    input  logic                     clk_i,
    // stage 2
    input  logic                     excess_en_i,
    input  logic [    SrttWidth-1:0] excess_i,
    input  inv_t                     inv_i,        // held reciprocal of srtt
    // stage 3
    input  logic                     beta_en_i,
    input  logic [              7:0] beta_i,
    output logic [BetaProdWidth-1:0] beta_prod_o
);

  // STAGE 2 EXCESS TIMES HELD RECIPROCAL
  logic [ExcessProdWidth-1:0] excess_prod;
  logic [    InvExpWidth-1:0] inv_exp_q;

  atr_mul #(
      .A_WIDTH(SrttWidth),
      .B_WIDTH(InvMantWidth),
      .STAGES (1)
  ) u_mul_excess (
      .clk_i(clk_i),
      .en_i (excess_en_i),
      .a_i  (excess_i),
      .b_i  (inv_i.mant),
      .p_o  (excess_prod)
  );

  always_ff @(posedge clk_i) begin
    inv_exp_q <= inv_i.exp;
  end

  // STAGE 3 DELAY FRACTION TIMES BETA
  logic [ExcessProdWidth-1:0] excess_shifted;
  logic [   InvMantWidth-1:0] delay_fraction;

  assign excess_shifted = excess_prod >> inv_exp_q;
  assign delay_fraction = (excess_shifted[ExcessProdWidth-1:InvMantWidth] != '0) ? '1 :
                          excess_shifted[InvMantWidth-1:0];

  atr_mul #(
      .A_WIDTH(InvMantWidth),
      .B_WIDTH(8),
      .STAGES (1)
  ) u_mul_beta (
      .clk_i(clk_i),
      .en_i (beta_en_i),
      .a_i  (delay_fraction),
      .b_i  (beta_i),
      .p_o  (beta_prod_o)
  );

endmodule
