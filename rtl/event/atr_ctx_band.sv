// Rate path of the event lane with its input stage, and the side band that carries every op
// beside it to publish.
`include "atr_assert.svh"

module atr_ctx_band
  import atr_pkg::*;
  import atr_ctx_pkg::*;
#(
    parameter int unsigned SlotWidth = 12,
    parameter int unsigned Paths = 1,
    localparam int unsigned Depth = CcuLatency
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic      [31:0] clock_scale_i,
    // the op in modify B and its results
    input  stage_t           mb_i,
    input  image_t           m2_img_i,
    input  verdict_t         m2_verdict_i,
    input  profile_t         mb_profile_i,
    input  ccu_kind_e        m2_kind_i,
    input  logic             m2_ecn_seen_i,
    // the op at the rate-path input, and whether the publishing op shares its rows
    output logic             stall_o,
    output stage_t           cc_o,
    output image_t           cc_img_o,
    input  logic             cc_pub_flow_i,
    input  logic             cc_pub_path_i,
    // rate path results at publish
    output logic             ccu_valid_o,
    output ccu_out_t         ccu_o,
    // side band, the last entry publishes
    input  image_t           pub_img_i,
    output stage_t           sb_o         [Depth],
    output image_t           sb_img_o     [Depth],
    output verdict_t         pub_verdict_o,
    output ccu_kind_e        pub_kind_o
);

  stage_t    sb_q          [Depth];
  image_t    sb_img_q      [Depth];
  verdict_t  sb_verdict_q  [Depth];
  ccu_kind_e sb_kind_q     [Depth];
  stage_t    pub;
  logic      ccu_valid;
  logic      ccu_ready;
  logic      stall;

  // RATE-PATH INPUT STAGE
  // A publish refreshes the row of the op waiting here, except fields it already set.
  stage_t    cc_q;
  image_t    cc_img_q;
  verdict_t  cc_verdict_q;
  profile_t  cc_profile_q;
  ccu_kind_e cc_kind_q;
  logic      cc_ecn_seen_q;

  assign pub   = sb_q[Depth-1];
  assign stall = cc_q.valid && !ccu_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cc_q <= '0;
    end else if (!stall) begin
      cc_q <= mb_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!stall) begin
      cc_img_q.flow <= same_flow(
          pub, mb_i, SlotWidth
      ) ? flow_late(
          m2_img_i.flow, pub_img_i.flow
      ) : m2_img_i.flow;
      cc_img_q.path <= same_path(
          pub, mb_i, SlotWidth
      ) ? path_late(
          m2_img_i.path, pub_img_i.path
      ) : m2_img_i.path;
      cc_verdict_q <= m2_verdict_i;
      cc_profile_q <= mb_profile_i;
      cc_kind_q <= m2_kind_i;
      cc_ecn_seen_q <= m2_ecn_seen_i;
    end else begin
      if (same_flow(pub, cc_q, SlotWidth)) begin
        cc_img_q.flow <= flow_late(cc_img_q.flow, pub_img_i.flow);
      end
      if (same_path(pub, cc_q, SlotWidth)) begin
        cc_img_q.path <= path_late(cc_img_q.path, pub_img_i.path);
      end
    end
  end

  assign stall_o  = stall;
  assign cc_o     = cc_q;
  assign cc_img_o = cc_img_q;

  // RATE PATH
  // Rejected ops and failed commands bypass the rate path in the side band and never enter it.
  ccu_in_t ccu_in;
  image_t  cc_current;

  always_comb begin
    cc_current = cc_img_q;
    if (cc_pub_flow_i) begin
      cc_current.flow = flow_late(cc_img_q.flow, pub_img_i.flow);
    end
    if (cc_pub_path_i) begin
      cc_current.path = path_late(cc_img_q.path, pub_img_i.path);
    end
  end

  always_comb begin
    ccu_in             = '0;
    ccu_in.kind        = cc_kind_q;
    // Take the ID from the row, because a timer op carries only the slot in op.flow.
    ccu_in.flow        = cc_img_q.flow.flow;
    ccu_in.path        = cc_q.op.path;
    ccu_in.npaths      = cc_current.flow.npaths;
    ccu_in.srtt        = cc_current.path.rtt.srtt;
    ccu_in.rtt_min     = cc_current.path.rtt.rtt_min;
    ccu_in.alpha       = cc_current.path.rtt.alpha;
    ccu_in.ecn_seen    = cc_ecn_seen_q;
    ccu_in.cwnd        = cc_current.path.cwnd;
    ccu_in.inv_srtt    = cc_current.path.inv_srtt;
    ccu_in.rate        = cc_current.flow.rate;
    ccu_in.eligible    = cc_current.flow.eligible;
    ccu_in.profile     = cc_profile_q;
    ccu_in.clock_scale = clock_scale_i;
    // A timeout enters as an update whose floor and ceiling are both the clamped floor, so
    // the rate path sets the window to the floor and recomputes the rates.
    if (cc_q.op.timer == TimerPath) begin
      ccu_in.profile.wnd_ceil = (cc_profile_q.wnd_floor > cc_profile_q.wnd_ceil) ?
          cc_profile_q.wnd_ceil : cc_profile_q.wnd_floor;
      ccu_in.profile.wnd_floor = ccu_in.profile.wnd_ceil;
    end
  end

  assign ccu_valid = cc_q.valid && (cc_kind_q != CcuNone);

  atr_ccu #(
      .Paths(Paths)
  ) u_ccu (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (ccu_valid),
      .in_ready_o (ccu_ready),
      .in_i       (ccu_in),
      .out_valid_o(ccu_valid_o),
      .out_o      (ccu_o)
  );

  // SIDE BAND
  // Carries every op beside the rate path, rejected ones included, so rows stay in order.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned k = 0; k < Depth; k++) begin
        sb_q[k] <= '0;
      end
    end else begin
      sb_q[0] <= (cc_q.valid && ccu_ready) ? cc_q : '0;
      for (int unsigned k = 1; k < Depth; k++) begin
        sb_q[k] <= sb_q[k-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    sb_img_q[0]     <= cc_current;
    sb_verdict_q[0] <= cc_verdict_q;
    sb_kind_q[0]    <= cc_kind_q;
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
  `ATR_ASSERT(NoBubbleToRatePath_A, ccu_valid |-> cc_kind_q != CcuNone)
  `ATR_ASSERT(StallOnlyAtRatePath_A, stall |-> cc_q.valid && cc_kind_q != CcuNone)
  `ATR_ASSERT(
      CcuFlowOfRow_A,
      ccu_valid |-> ccu_in.flow[SlotWidth-1:0] == cc_q.op.flow[SlotWidth-1:0] && (cc_q.op.timer != TimerNone || ccu_in.flow == cc_q.op.flow))

endmodule
