// Formal harness of the rate path with free inputs after reset.
module atr_ccu_fv
  import atr_pkg::*;
#(
    parameter int unsigned Paths = 2
) (
    input logic    clk_i,
    input logic    in_valid_i,
    input ccu_in_t in_i
);

  logic first_q = 1'b1;
  logic rst_n;
  logic in_ready, out_valid;
  ccu_out_t out;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end
  assign rst_n = !first_q;

  atr_ccu #(
      .Paths(Paths)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready),
      .in_i       (in_i),
      .out_valid_o(out_valid),
      .out_o      (out)
  );

  atr_ccu_sva u_sva (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready),
      .in_i       (in_i),
      .out_valid_o(out_valid),
      .out_o      (out)
  );

endmodule
