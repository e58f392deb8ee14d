// Path scores published in PARAM_FLOW, from the rates of the eligible paths.
module atr_path_score
  import atr_pkg::*;
(
    input  logic [MaxPaths-1:0]                 eligible_i,
    input  logic [MaxPaths-1:0][ RateWidth-1:0] rate_i,
    output logic [MaxPaths-1:0][ScoreWidth-1:0] score_o
);

  // score = max(0, 3 - (top - msb(rate))) over eligible paths with a rate, where top is the
  // largest msb among them.
  localparam int unsigned MsbWidth = $clog2(RateWidth);

  logic [MaxPaths-1:0]               scored;
  logic [MaxPaths-1:0][MsbWidth-1:0] msb;
  logic [MsbWidth-1:0]               top;

  always_comb begin
    top = '0;
    for (int unsigned p = 0; p < MaxPaths; p++) begin
      scored[p] = eligible_i[p] && (rate_i[p] != '0);
      msb[p] = '0;
      for (int unsigned b = 0; b < RateWidth; b++) begin
        if (rate_i[p][b]) begin
          msb[p] = MsbWidth'(b);
        end
      end
      if (scored[p] && msb[p] > top) begin
        top = msb[p];
      end
    end
    for (int unsigned p = 0; p < MaxPaths; p++) begin
      score_o[p] = '0;
      if (scored[p] && (top - msb[p]) < MsbWidth'(3)) begin
        score_o[p] = ScoreWidth'(MsbWidth'(3) - (top - msb[p]));
      end
    end
  end

endmodule
