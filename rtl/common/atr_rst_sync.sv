// Reset synchronizer with asynchronous assertion and synchronous deassertion.
`include "atr_assert.svh"

module atr_rst_sync (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  logic [1:0] sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[0], 1'b1};
    end
  end

  assign rst_no = sync_q[1];

  // ASSERTIONS
  `ATR_ASSERT_CLK(ReleaseAfterTwo_A, rst_no |-> $past(sync_q[0]), clk_i, !rst_ni)
  `ATR_ASSERT_CLK(HeldInReset_A, !rst_ni |-> !rst_no, clk_i, 1'b0)

endmodule
