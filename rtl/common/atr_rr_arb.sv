// Round-robin arbiter with one-hot grant and priority rotated on each handshake.
`include "atr_assert.svh"

module atr_rr_arb #(
    parameter int unsigned N = 4,
    localparam int unsigned IdxWidth = (N > 1) ? unsigned'($clog2(N)) : 1
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic [       N-1:0] req_i,
    input  logic                ready_i,
    output logic                valid_o,
    output logic [       N-1:0] grant_o,
    output logic [IdxWidth-1:0] grant_idx_o
);

  localparam logic [IdxWidth-1:0] LastIdx = IdxWidth'(N - 1);

  logic [IdxWidth-1:0] prio_q;  // index with the highest priority
  logic [       N-1:0] upper_mask;
  logic [       N-1:0] upper_req;
  logic                upper_any;
  logic [IdxWidth-1:0] upper_idx;
  logic [IdxWidth-1:0] lower_idx;

  // SEARCH FROM THE PRIORITY INDEX
  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      upper_mask[i] = (IdxWidth'(i) >= prio_q);
    end
  end

  assign upper_req = req_i & upper_mask;
  assign upper_any = |upper_req;

  always_comb begin
    upper_idx = '0;
    lower_idx = '0;
    for (int unsigned i = N; i > 0; i--) begin
      if (upper_req[i-1]) begin
        upper_idx = IdxWidth'(i - 1);
      end
      if (req_i[i-1]) begin
        lower_idx = IdxWidth'(i - 1);
      end
    end
  end

  assign valid_o     = |req_i;
  assign grant_idx_o = upper_any ? upper_idx : lower_idx;
  assign grant_o     = valid_o ? (N'(1) << grant_idx_o) : '0;

  // PRIORITY UPDATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prio_q <= '0;
    end else if (valid_o && ready_i) begin
      prio_q <= (grant_idx_o == LastIdx) ? '0 : grant_idx_o + 1'b1;
    end
  end

  // ASSERTIONS
  `ATR_ASSERT(GrantOneHot_A, $onehot0(grant_o))
  `ATR_ASSERT(GrantRequested_A, (grant_o & ~req_i) == '0)
  `ATR_ASSERT(GrantWhenRequest_A, valid_o == (grant_o != '0))
  `ATR_ASSERT(PrioRange_A, 32'(prio_q) < N)
  `ATR_COVER(Contention_C, !$onehot0(req_i) && ready_i)

endmodule
