// Flow rate clamp and gap per byte of the rate path, its stages 8 to 12.
`include "atr_assert.svh"

module atr_ccu_gap
  import atr_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,         // assertions only
    input  logic                 valid_i,        // an op in stage 7
    input  logic [RateWidth-1:0] rate_sum_i,     // stage 7
    input  logic [RateWidth-1:0] rate_min_i,     // stage 7
    input  logic [RateWidth-1:0] rate_max_i,     // stage 7
    input  logic                 gap_en_i,       // an op in stage 10
    input  logic [         31:0] clock_scale_i,  // stage 10
    output logic [RateWidth-1:0] flow_rate_o,    // stage 12
    output logic [ GapWidth-1:0] gap_o           // stage 12
);

  localparam int unsigned Last = 12;
  localparam int unsigned GapProdWidth = 32 + InvMantWidth;
  localparam int unsigned RecipExpWidth = 5;

  typedef enum logic [1:0] {
    PickSum = 2'd0,
    PickMin = 2'd1,
    PickMax = 2'd2
  } pick_e;

  // STAGE 8 FLOW RATE CLAMP AND RECIPROCALS
  // The bounds take their own reciprocals beside the sum's, so the clamp costs no stage.
  logic  [    RateWidth-1:0] flow_rate;
  pick_e                     pick;
  logic  [    RateWidth-1:0] flow_rate_q    [8:Last];
  pick_e                     pick_q         [  8:10];
  logic  [             15:0] sum_recip_mant;
  logic  [             15:0] min_recip_mant;
  logic  [             15:0] max_recip_mant;
  logic  [RecipExpWidth-1:0] sum_recip_exp;
  logic  [RecipExpWidth-1:0] min_recip_exp;
  logic  [RecipExpWidth-1:0] max_recip_exp;
  logic  [             23:0] sum_recip_full;
  logic  [             23:0] min_recip_full;
  logic  [             23:0] max_recip_full;

  always_comb begin
    if (rate_sum_i < rate_min_i) begin
      pick = (rate_min_i <= rate_max_i) ? PickMin : PickMax;
    end else if (rate_sum_i > rate_max_i) begin
      pick = PickMax;
    end else begin
      pick = PickSum;
    end
    case (pick)
      PickMin: flow_rate = rate_min_i;
      PickMax: flow_rate = rate_max_i;
      default: flow_rate = rate_sum_i;
    endcase
  end

  atr_recip #(
      .IN_WIDTH(RateWidth)
  ) u_recip_sum (
      .clk_i(clk_i),
      .en_i (1'b1),
      .x_i  (rate_sum_i),
      .y_o  (sum_recip_full),
      .y16_o(sum_recip_mant),
      .e_o  (sum_recip_exp)
  );

  atr_recip #(
      .IN_WIDTH(RateWidth)
  ) u_recip_min (
      .clk_i(clk_i),
      .en_i (1'b1),
      .x_i  (rate_min_i),
      .y_o  (min_recip_full),
      .y16_o(min_recip_mant),
      .e_o  (min_recip_exp)
  );

  atr_recip #(
      .IN_WIDTH(RateWidth)
  ) u_recip_max (
      .clk_i(clk_i),
      .en_i (1'b1),
      .x_i  (rate_max_i),
      .y_o  (max_recip_full),
      .y16_o(max_recip_mant),
      .e_o  (max_recip_exp)
  );

  always_ff @(posedge clk_i) begin
    flow_rate_q[8] <= flow_rate;
    pick_q[8]      <= pick;
    for (int unsigned k = 9; k <= Last; k++) begin
      flow_rate_q[k] <= flow_rate_q[k-1];
    end
    for (int unsigned k = 9; k <= 10; k++) begin
      pick_q[k] <= pick_q[k-1];
    end
  end

  // STAGE 11 GAP PRODUCT
  logic [             15:0] gap_mant;
  logic [RecipExpWidth-1:0] gap_exp;
  logic [RecipExpWidth-1:0] gap_exp_q;
  logic [ GapProdWidth-1:0] gap_prod;

  always_comb begin
    case (pick_q[10])
      PickMin: begin
        gap_mant = min_recip_mant;
        gap_exp  = min_recip_exp;
      end
      PickMax: begin
        gap_mant = max_recip_mant;
        gap_exp  = max_recip_exp;
      end
      default: begin
        gap_mant = sum_recip_mant;
        gap_exp  = sum_recip_exp;
      end
    endcase
  end

  atr_mul #(
      .A_WIDTH(32),
      .B_WIDTH(InvMantWidth),
      .STAGES (1)
  ) u_mul_gap (
      .clk_i(clk_i),
      .en_i (gap_en_i),
      .a_i  (clock_scale_i),
      .b_i  (gap_mant),
      .p_o  (gap_prod)
  );

  always_ff @(posedge clk_i) begin
    gap_exp_q <= gap_exp;
  end

  // STAGE 12 GAP SHIFT
  localparam int unsigned GapLeftWidth = GapProdWidth + 8;
  logic [GapProdWidth-1:0] gap_right;
  logic [GapLeftWidth-1:0] gap_left;
  logic [    GapWidth-1:0] gap_next;
  logic [    GapWidth-1:0] gap_q;

  assign gap_right = gap_prod >> (gap_exp_q - RecipExpWidth'(8));
  assign gap_left  = GapLeftWidth'(gap_prod) << (RecipExpWidth'(8) - gap_exp_q);

  always_comb begin
    if (gap_exp_q >= RecipExpWidth'(8)) begin
      gap_next = (gap_right[GapProdWidth-1:GapWidth] != '0) ? '1 : gap_right[GapWidth-1:0];
    end else begin
      gap_next = (gap_left[GapLeftWidth-1:GapWidth] != '0) ? '1 : gap_left[GapWidth-1:0];
    end
  end

  always_ff @(posedge clk_i) begin
    gap_q <= gap_next;
  end

  assign flow_rate_o = flow_rate_q[Last];
  assign gap_o       = gap_q;

  logic unused_bits;
  assign unused_bits = ^{sum_recip_full, min_recip_full, max_recip_full};

  // ASSERTIONS
  `ATR_ASSERT(
      FlowRateRange_A,
      !valid_i || rate_min_i > rate_max_i || (flow_rate >= rate_min_i && flow_rate <= rate_max_i))

endmodule
