// Two-entry skid buffer that registers both valid and ready.
`include "atr_assert.svh"

module atr_skid #(
    parameter int unsigned WIDTH = 32
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             in_valid_i,
    output logic             in_ready_o,
    input  logic [WIDTH-1:0] in_data_i,
    output logic             out_valid_o,
    input  logic             out_ready_i,
    output logic [WIDTH-1:0] out_data_o
);

  logic             in_ready_q;
  logic             out_valid_q;
  logic [WIDTH-1:0] out_data_q;
  logic             skid_valid_q;
  logic [WIDTH-1:0] skid_data_q;
  logic             out_load;
  logic             push;

  assign in_ready_o  = in_ready_q;
  assign out_valid_o = out_valid_q;
  assign out_data_o  = out_data_q;

  assign out_load    = out_ready_i || !out_valid_q;
  assign push        = in_valid_i && in_ready_q;

  // VALID AND READY
  // in_ready_q mirrors an empty skid entry but stays low in reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_ready_q   <= 1'b0;
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
    end else if (out_load) begin
      in_ready_q   <= 1'b1;
      out_valid_q  <= skid_valid_q || push;
      skid_valid_q <= 1'b0;
    end else begin
      in_ready_q   <= !(push || skid_valid_q);
      skid_valid_q <= push || skid_valid_q;
    end
  end

  // DATA
  always_ff @(posedge clk_i) begin
    if (out_load) begin
      out_data_q <= skid_valid_q ? skid_data_q : in_data_i;
    end else if (push) begin
      skid_data_q <= in_data_i;
    end
  end

  // ASSERTIONS
  `ATR_ASSUME(InValidHeld_M, in_valid_i && !in_ready_o |=> in_valid_i)
  `ATR_ASSUME(InDataStable_M, in_valid_i && !in_ready_o |=> $stable(in_data_i))
  `ATR_ASSERT(OutValidHeld_A, out_valid_o && !out_ready_i |=> out_valid_o)
  `ATR_ASSERT(OutDataStable_A, out_valid_o && !out_ready_i |=> $stable(out_data_o))
  `ATR_ASSERT(SkidOnlyWhenFull_A, skid_valid_q |-> out_valid_q)
  `ATR_ASSERT(ReadyMirrorsSkid_A, $past(rst_ni) |-> in_ready_q == !skid_valid_q)
  `ATR_COVER(SkidUsed_C, skid_valid_q && out_ready_i)

endmodule
