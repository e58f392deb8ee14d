// Side band of the event lane: the rate-path input, and the registers that carry every op beside
// the rate path to publish.
`include "atr_assert.svh"

module atr_ctx_band
  import atr_pkg::*;
  import atr_ctx_pkg::*;
#(
    parameter int unsigned SlotWidth = 12,
    localparam int unsigned Depth = CcuLatency
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic      [31:0] clock_scale_i,
    // the op leaving modify B and whether the publishing op shares its rows
    input  stage_t           cc_i,
    input  image_t           cc_img_i,
    input  verdict_t         cc_verdict_i,
    input  profile_t         cc_profile_i,
    input  ccu_kind_e        cc_kind_i,
    input  logic             cc_ecn_seen_i,
    input  logic             cc_pub_flow_i,
    input  logic             cc_pub_path_i,
    // rate path
    output logic             ccu_valid_o,
    input  logic             ccu_ready_i,
    output ccu_in_t          ccu_o,
    // side band, the last entry publishes
    input  image_t           pub_img_i,
    output stage_t           sb_o         [Depth],
    output image_t           sb_img_o     [Depth],
    output verdict_t         pub_verdict_o,
    output ccu_kind_e        pub_kind_o
);

  stage_t    sb_q        [Depth];
  image_t    sb_img_q    [Depth];
  verdict_t  sb_verdict_q[Depth];
  ccu_kind_e sb_kind_q   [Depth];
  stage_t    pub;
  logic      ccu_valid;

  assign pub = sb_q[Depth-1];

  // RATE PATH
  // Rejected ops and failed commands bypass the rate path in the side band and never enter it.
  ccu_in_t ccu_in;
  image_t  cc_current;

  always_comb begin
    cc_current = cc_img_i;
    if (cc_pub_flow_i) begin
      cc_current.flow = flow_late(cc_img_i.flow, pub_img_i.flow);
    end
    if (cc_pub_path_i) begin
      cc_current.path = path_late(cc_img_i.path, pub_img_i.path);
    end
  end

  always_comb begin
    ccu_in             = '0;
    ccu_in.kind        = cc_kind_i;
    // Take the ID from the row, because a timer op carries only the slot in op.flow.
    ccu_in.flow        = cc_img_i.flow.flow;
    ccu_in.path        = cc_i.op.path;
    ccu_in.npaths      = cc_current.flow.npaths;
    ccu_in.srtt        = cc_current.path.rtt.srtt;
    ccu_in.rtt_min     = cc_current.path.rtt.rtt_min;
    ccu_in.alpha       = cc_current.path.rtt.alpha;
    ccu_in.ecn_seen    = cc_ecn_seen_i;
    ccu_in.cwnd        = cc_current.path.cwnd;
    ccu_in.inv_srtt    = cc_current.path.inv_srtt;
    ccu_in.rate        = cc_current.flow.rate;
    ccu_in.eligible    = cc_current.flow.eligible;
    ccu_in.profile     = cc_profile_i;
    ccu_in.clock_scale = clock_scale_i;
    // A timeout enters as an update whose floor and ceiling are both the clamped floor, so
    // the rate path sets the window to the floor and recomputes the rates.
    if (cc_i.op.timer == TimerPath) begin
      ccu_in.profile.wnd_ceil = (cc_profile_i.wnd_floor > cc_profile_i.wnd_ceil) ?
          cc_profile_i.wnd_ceil : cc_profile_i.wnd_floor;
      ccu_in.profile.wnd_floor = ccu_in.profile.wnd_ceil;
    end
  end

  assign ccu_valid   = cc_i.valid && (cc_kind_i != CcuNone);

  assign ccu_valid_o = ccu_valid;
  assign ccu_o       = ccu_in;

  // SIDE BAND
  // Carries every op beside the rate path, rejected ones included, so rows stay in order.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned k = 0; k < Depth; k++) begin
        sb_q[k] <= '0;
      end
    end else begin
      sb_q[0] <= (cc_i.valid && ccu_ready_i) ? cc_i : '0;
      for (int unsigned k = 1; k < Depth; k++) begin
        sb_q[k] <= sb_q[k-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    sb_img_q[0]     <= cc_current;
    sb_verdict_q[0] <= cc_verdict_i;
    sb_kind_q[0]    <= cc_kind_i;
    for (int unsigned k = 1; k < Depth; k++) begin
      sb_img_q[k]     <= sb_img_q[k-1];
      sb_verdict_q[k] <= sb_verdict_q[k-1];
      sb_kind_q[k]    <= sb_kind_q[k-1];
      if (same_flow(pub, sb_q[k-1], SlotWidth)) begin
        sb_img_q[k].flow <= flow_late(sb_img_q[k-1].flow, pub_img_i.flow);
      end
      if (same_path(pub, sb_q[k-1], SlotWidth)) begin
        sb_img_q[k].path <= path_late(sb_img_q[k-1].path, pub_img_i.path);
      end
    end
  end

  assign sb_o          = sb_q;
  assign sb_img_o      = sb_img_q;
  assign pub_verdict_o = sb_verdict_q[Depth-1];
  assign pub_kind_o    = sb_kind_q[Depth-1];

  // ASSERTIONS
  `ATR_ASSERT(NoBubbleToRatePath_A, ccu_valid |-> cc_kind_i != CcuNone)
  `ATR_ASSERT(
      CcuFlowOfRow_A,
      ccu_valid |-> ccu_in.flow[SlotWidth-1:0] == cc_i.op.flow[SlotWidth-1:0] && (cc_i.op.timer != TimerNone || ccu_in.flow == cc_i.op.flow))

endmodule
