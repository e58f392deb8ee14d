// Timer check of the event lane: due paths and next deadline of a flow, beside the rate path.
`include "atr_assert.svh"

module atr_ctx_timer
  import atr_pkg::*;
  import atr_ctx_pkg::*;
#(
    parameter int unsigned Paths = 1,
    parameter bit PathEn = 1'b0,
    parameter int unsigned Depth = 12  // side-band stages up to publish
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        stall_i,
    // modify B
    // verilator lint_off UNUSEDSIGNAL
    input  flow_row_t                   flow_i,            // the flow row as modify A left it
    input  profile_t                    profile_i,
    // verilator lint_on UNUSEDSIGNAL
    input  granted_t                    granted_i[Paths],
    input  logic          [TsWidth-1:0] t32_i,
    // publish
    output timer_result_t               result_o
);

  localparam int unsigned Leaves = MaxPaths;  // eight leaves, reduced over three stages
  localparam logic [TimerRelWidth-1:0] RelMax = TimerRelWidth'(TimerRelMax);

  function automatic logic [TimerRelWidth-1:0] least(logic [TimerRelWidth-1:0] a,
                                                     logic [TimerRelWidth-1:0] b);
    return (a < b) ? a : b;
  endfunction

  // MODIFY B: EVERY PATH
  path_timer_t path_state[Leaves];
  logic        armed;

  always_comb begin
    armed = 1'b0;
    for (int unsigned p = 0; p < Leaves; p++) begin
      path_state[p] = '0;
      path_state[p].rel = RelMax;
      if (p < Paths) begin
        path_state[p] = path_timer(
          flow_i.live,
          PathEn,
          flow_i.health[p],
          flow_i.completed[p],
          granted_i[p].granted,
          flow_i.progress[p],
          granted_i[p].start_ns,
          t32_i,
          profile_i.rto_ns,
          profile_i.probe_ns
        );
      end
      armed |= path_state[p].pending;
    end
  end

  // RATE-PATH INPUT STAGE
  logic                     armed_q;
  logic [     MaxPaths-1:0] due_q;
  logic [TimerRelWidth-1:0] rel_q   [Leaves];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q <= 1'b0;
      due_q   <= '0;
      for (int unsigned p = 0; p < Leaves; p++) begin
        rel_q[p] <= RelMax;
      end
    end else if (!stall_i) begin
      armed_q <= armed;
      for (int unsigned p = 0; p < Leaves; p++) begin
        due_q[p] <= path_state[p].timeout || path_state[p].probe;
        rel_q[p] <= path_state[p].rel;
      end
    end
  end

  // SIDE BAND: LEAST DEADLINE OVER THREE STAGES, THEN CARRIED
  logic                     armed_sb_q[    Depth];
  logic [     MaxPaths-1:0] due_sb_q  [    Depth];
  logic [TimerRelWidth-1:0] half_q    [        4];
  logic [TimerRelWidth-1:0] quarter_q [        2];
  logic [TimerRelWidth-1:0] rel_sb_q  [2:Depth-1];

  always_ff @(posedge clk_i) begin
    armed_sb_q[0] <= armed_q;
    due_sb_q[0]   <= due_q;
    for (int unsigned k = 1; k < Depth; k++) begin
      armed_sb_q[k] <= armed_sb_q[k-1];
      due_sb_q[k]   <= due_sb_q[k-1];
    end
    for (int unsigned i = 0; i < 4; i++) begin
      half_q[i] <= least(rel_q[2*i], rel_q[2*i+1]);
    end
    for (int unsigned i = 0; i < 2; i++) begin
      quarter_q[i] <= least(half_q[2*i], half_q[2*i+1]);
    end
    rel_sb_q[2] <= least(quarter_q[0], quarter_q[1]);
    for (int unsigned k = 3; k < Depth; k++) begin
      rel_sb_q[k] <= rel_sb_q[k-1];
    end
  end

  assign result_o.armed = armed_sb_q[Depth-1] ? ResArmed : ResIdle;
  assign result_o.due   = due_sb_q[Depth-1];
  assign result_o.rel   = rel_sb_q[Depth-1];

  `ATR_STATIC_ASSERT(DepthFitsTree_A, Depth >= 4)
  `ATR_STATIC_ASSERT(PathCount_A, Paths >= 1 && Paths <= MaxPaths)

endmodule
