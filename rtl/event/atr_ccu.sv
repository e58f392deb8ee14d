// Rate path: window update, path and flow rates and the gap per byte, with forwarding.
`include "atr_assert.svh"

module atr_ccu
  import atr_pkg::*;
#(
    parameter int unsigned Paths = 1
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  logic     in_valid_i,
    output logic     in_ready_o,
    input  ccu_in_t  in_i,
    output logic     out_valid_o,
    output ccu_out_t out_o
);

  // POSITIONS
  // Position k (1..Stages) is the stage register an op reaches k cycles after it is accepted.
  // Positions past Stages are the history of ops that have left, youngest first.
  localparam int unsigned Stages = 12;
  localparam int unsigned HistoryDepth = 16;  // read lead 3, rate use 7, stalls 2, margin 4
  localparam int unsigned Positions = Stages + HistoryDepth;
  localparam int unsigned InvFinal = 3;
  localparam int unsigned CwndFinal = 5;
  localparam int unsigned RateFinal = 7;

  localparam int unsigned ThresholdWidth = SrttWidth + 2;
  localparam int unsigned BetaProdWidth = InvMantWidth + 8;
  localparam int unsigned CwndProdWidth = CwndWidth + InvMantWidth;
  localparam int unsigned SumWidth = RateWidth + 3;
  localparam int unsigned RecipExpWidth = 5;
  localparam int unsigned ShiftWidth = 7;
  localparam logic [MaxPaths-1:0] PathMask = MaxPaths'((64'd1 << Paths) - 64'd1);

  `ATR_STATIC_ASSERT(Latency_A, Stages == CcuLatency)
  `ATR_STATIC_ASSERT(PathCount_A, Paths >= 1 && Paths <= MaxPaths)
  `ATR_STATIC_ASSERT(SumTree_A, MaxPaths == 8)

  typedef struct packed {
    logic                         valid;
    ccu_kind_e                    kind;
    logic [FlowIdWidth-1:0] flow;
    logic [PathWidth-1:0]         path;
  } tag_t;

  typedef logic [MaxPaths-1:0][RateWidth-1:0] rate_vec_t;

  typedef struct packed {
    logic [SumWidth-1:0] sum;
    logic [SumWidth-1:0] carry;
  } sum_pair_t;

  function automatic logic sets_path(input logic valid, input ccu_kind_e kind);
    return valid && (kind inside {CcuUpdate, CcuEpoch, CcuCreate});
  endfunction

  function automatic logic sets_rate(input logic valid, input ccu_kind_e kind);
    return valid && (kind inside {CcuUpdate, CcuEpoch, CcuCreate, CcuModify, CcuDestroy});
  endfunction

  // Paths whose rate an op replaces by its own.
  function automatic logic [MaxPaths-1:0] own_paths(input ccu_kind_e kind,
                                                    input logic [PathWidth-1:0] path);
    logic [MaxPaths-1:0] paths;
    paths = '0;
    if (kind inside {CcuUpdate, CcuEpoch, CcuCreate}) begin
      paths[path] = 1'b1;
    end
    return paths & PathMask;
  endfunction

  // Paths whose held rate an op keeps.
  function automatic logic [MaxPaths-1:0] kept_paths(input ccu_kind_e kind,
                                                     input logic [PathWidth-1:0] path);
    if (kind == CcuDestroy || (kind == CcuCreate && path == '0)) begin
      return '0;
    end
    return ~own_paths(kind, path) & PathMask;
  endfunction

  // 3:2 compressor, carries already moved up one bit. The carry out of the top bit is
  // dropped, which is exact because eight 32-bit rates sum to less than 2^SumWidth.
  function automatic sum_pair_t compress(input logic [SumWidth-1:0] a, input logic [SumWidth-1:0] b,
                                         input logic [SumWidth-1:0] c);
    sum_pair_t pair;
    pair.sum   = a ^ b ^ c;
    pair.carry = ((a & b) | (a & c) | (b & c)) << 1;
    return pair;
  endfunction

  function automatic logic [CwndWidth-1:0] clamp_window(input logic [CwndWidth-1:0] x,
                                                        input logic [CwndWidth-1:0] floor,
                                                        input logic [CwndWidth-1:0] ceil);
    if (x < floor) begin
      return (floor > ceil) ? ceil : floor;
    end
    return (x > ceil) ? ceil : x;
  endfunction

  // OP TAGS
  logic accept;
  logic hold_epoch;
  tag_t tag_in;
  tag_t tag_q[1:Positions];

  assign hold_epoch = in_valid_i && (in_i.kind == CcuEpoch) && sets_path(
      tag_q[1].valid, tag_q[1].kind
  ) && (tag_q[1].flow == in_i.flow) && (tag_q[1].path == in_i.path);
  assign in_ready_o = !hold_epoch;
  assign accept = in_valid_i && in_ready_o;

  always_comb begin
    tag_in = '0;
    if (accept) begin
      tag_in.valid = 1'b1;
      tag_in.kind  = in_i.kind;
      tag_in.flow  = in_i.flow;
      tag_in.path  = in_i.path;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned k = 1; k <= Positions; k++) begin
        tag_q[k] <= '0;
      end
    end else begin
      tag_q[1] <= tag_in;
      for (int unsigned k = 2; k <= Positions; k++) begin
        tag_q[k] <= tag_q[k-1];
      end
    end
  end

  // SOURCE LISTS
  logic [Positions-1:2]                  path_source;
  logic [Positions-2:5]                  rate_source;
  logic [Positions-1:2][FlowIdWidth-1:0] flow_list;
  logic [Positions-1:2][  PathWidth-1:0] path_list;

  always_comb begin
    for (int unsigned k = 2; k < Positions; k++) begin
      path_source[k] = sets_path(tag_q[k].valid, tag_q[k].kind);
      flow_list[k]   = tag_q[k].flow;
      path_list[k]   = tag_q[k].path;
    end
    for (int unsigned k = 5; k < Positions - 1; k++) begin
      rate_source[k] = sets_rate(tag_q[k].valid, tag_q[k].kind);
    end
  end

  // OPERAND DELAY LINES
  logic      [ CwndWidth-1:0] cwnd_in_q    [ 1:4];
  inv_t                       inv_in_q     [ 1:4];
  rate_vec_t                  rate_in_q    [ 1:5];
  logic      [  MaxPaths-1:0] eligible_q   [ 1:5];
  logic      [AlphaWidth-1:0] alpha_q      [ 1:3];
  logic                       ecn_seen_q   [ 1:4];
  logic      [           7:0] beta_q       [ 1:2];
  logic      [          15:0] ai_q         [ 1:3];
  logic      [ CwndWidth-1:0] floor_q      [ 1:4];
  logic      [ CwndWidth-1:0] ceil_q       [ 1:4];
  logic      [ CwndWidth-1:0] init_q       [ 1:4];
  logic      [           3:0] mtu_q        [ 1:5];
  logic      [ RateWidth-1:0] rate_min_q   [ 1:7];
  logic      [ RateWidth-1:0] rate_max_q   [ 1:7];
  logic      [          31:0] clock_scale_q[1:10];
  logic      [           3:0] mtu_in;

  assign mtu_in = mtu_log2_eff(in_i.profile.mtu_log2);

  always_ff @(posedge clk_i) begin
    cwnd_in_q[1]     <= in_i.cwnd;
    inv_in_q[1]      <= in_i.inv_srtt;
    rate_in_q[1]     <= in_i.rate;
    eligible_q[1]    <= in_i.eligible & PathMask;
    alpha_q[1]       <= in_i.alpha;
    ecn_seen_q[1]    <= in_i.ecn_seen;
    beta_q[1]        <= in_i.profile.beta;
    ai_q[1]          <= in_i.profile.ai;
    floor_q[1]       <= in_i.profile.wnd_floor;
    ceil_q[1]        <= in_i.profile.wnd_ceil;
    init_q[1]        <= in_i.profile.wnd_init;
    mtu_q[1]         <= mtu_in;
    rate_min_q[1]    <= in_i.profile.rate_min;
    rate_max_q[1]    <= in_i.profile.rate_max;
    clock_scale_q[1] <= in_i.clock_scale;
    for (int unsigned k = 2; k <= 4; k++) begin
      cwnd_in_q[k]  <= cwnd_in_q[k-1];
      inv_in_q[k]   <= inv_in_q[k-1];
      ecn_seen_q[k] <= ecn_seen_q[k-1];
      floor_q[k]    <= floor_q[k-1];
      ceil_q[k]     <= ceil_q[k-1];
      init_q[k]     <= init_q[k-1];
    end
    for (int unsigned k = 2; k <= 5; k++) begin
      rate_in_q[k]  <= rate_in_q[k-1];
      eligible_q[k] <= eligible_q[k-1];
    end
    for (int unsigned k = 2; k <= 3; k++) begin
      alpha_q[k] <= alpha_q[k-1];
      ai_q[k]    <= ai_q[k-1];
    end
    beta_q[2] <= beta_q[1];
    for (int unsigned k = 2; k <= 5; k++) begin
      mtu_q[k] <= mtu_q[k-1];
    end
    for (int unsigned k = 2; k <= 7; k++) begin
      rate_min_q[k] <= rate_min_q[k-1];
      rate_max_q[k] <= rate_max_q[k-1];
    end
    for (int unsigned k = 2; k <= 10; k++) begin
      clock_scale_q[k] <= clock_scale_q[k-1];
    end
  end

  // RESULT TRACKS
  // Every op leaves its final values here, and they stay in the history after it leaves.
  inv_t                           inv_new;
  inv_t                           inv_q           [InvFinal+1:Positions];
  logic      [     CwndWidth-1:0] cwnd_q          [ CwndFinal:Positions];
  rate_vec_t                      rate_q          [ RateFinal:Positions];

  // STAGE 1 EXCESS DELAY AND RECIPROCAL OF SRTT
  logic      [ThresholdWidth-1:0] threshold;
  logic      [ThresholdWidth-1:0] excess_diff;
  logic      [     SrttWidth-1:0] excess_q;
  logic      [     SrttWidth-1:0] srtt_recip_in;
  logic      [              15:0] srtt_recip_mant;
  logic      [ RecipExpWidth-1:0] srtt_recip_exp;
  logic      [              23:0] srtt_recip_full;

  assign threshold = (ThresholdWidth'(in_i.rtt_min) + ThresholdWidth'(in_i.profile.target_ns)) << 4;
  assign excess_diff = ThresholdWidth'(in_i.srtt) - threshold;

  always_ff @(posedge clk_i) begin
    excess_q <= excess_diff[ThresholdWidth-1] ? '0 : excess_diff[SrttWidth-1:0];
  end

  assign srtt_recip_in = in_i.srtt;

  atr_recip #(
      .IN_WIDTH(SrttWidth)
  ) u_recip_srtt (
      .clk_i(clk_i),
      .en_i (1'b1),
      .x_i  (srtt_recip_in),
      .y_o  (srtt_recip_full),
      .y16_o(srtt_recip_mant),
      .e_o  (srtt_recip_exp)
  );

  assign inv_new.mant = srtt_recip_mant;
  assign inv_new.exp  = InvExpWidth'(srtt_recip_exp);

  // Held reciprocal for an epoch op, selected one stage ahead of its use.
  localparam int unsigned InvSources = Positions - 2;
  logic [InvSources-1:0] inv_select;
  logic [InvSources-1:0] inv_select_q;

  atr_ccu_match #(
      .Sources  (InvSources),
      .MatchPath(1'b1)
  ) u_match_inv (
      .flow_i     (in_i.flow),
      .path_i     (in_i.path),
      .source_i   (path_source[Positions-1:2]),
      .flow_list_i(flow_list[Positions-1:2]),
      .path_list_i(path_list[Positions-1:2]),
      .select_o   (inv_select)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inv_select_q <= '0;
    end else begin
      inv_select_q <= accept ? inv_select : '0;
    end
  end

  // STAGES 2 AND 3 DELAY FRACTION TIMES BETA
  inv_t inv_held;

  always_comb begin
    inv_held = (inv_select_q == '0) ? inv_in_q[1] : '0;
    if (inv_select_q[0]) begin
      inv_held = inv_held | inv_new;
    end
    for (int unsigned i = 1; i < InvSources; i++) begin
      if (inv_select_q[i]) begin
        inv_held = inv_held | inv_q[i+3];
      end
    end
  end

  logic [BetaProdWidth-1:0] beta_prod;

  atr_ccu_delay u_delay (
      .clk_i      (clk_i),
      .excess_en_i(tag_q[1].valid),
      .excess_i   (excess_q),
      .inv_i      (inv_held),
      .beta_en_i  (tag_q[2].valid),
      .beta_i     (beta_q[2]),
      .beta_prod_o(beta_prod)
  );

  // Held window for an epoch op.
  localparam int unsigned CwndSources = Positions - 4;
  logic [CwndSources-1:0] epoch_select;
  logic [CwndSources-1:0] epoch_select_q;

  atr_ccu_match #(
      .Sources  (CwndSources),
      .MatchPath(1'b1)
  ) u_match_epoch (
      .flow_i     (tag_q[2].flow),
      .path_i     (tag_q[2].path),
      .source_i   (path_source[Positions-1:4]),
      .flow_list_i(flow_list[Positions-1:4]),
      .path_list_i(path_list[Positions-1:4]),
      .select_o   (epoch_select)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_select_q <= '0;
    end else begin
      epoch_select_q <= (tag_q[2].kind == CcuEpoch) ? epoch_select : '0;
    end
  end

  // STAGE 4 DECREASES AND INCREASE
  logic [ CwndWidth-1:0] epoch_cwnd;
  logic [ CwndWidth-1:0] increased_q;
  logic [   CwndWidth:0] increase_sum;
  logic [CwndProdWidth-1:0] delay_prod;
  logic [CwndProdWidth-1:0] ecn_prod;

  always_comb begin
    epoch_cwnd = (epoch_select_q == '0) ? cwnd_in_q[3] : '0;
    for (int unsigned i = 0; i < CwndSources; i++) begin
      if (epoch_select_q[i]) begin
        epoch_cwnd = epoch_cwnd | cwnd_q[i+5];
      end
    end
  end

  assign increase_sum = (CwndWidth + 1)'(epoch_cwnd) + (CwndWidth + 1)'(ai_q[3]);

  atr_mul #(
      .A_WIDTH(CwndWidth),
      .B_WIDTH(InvMantWidth),
      .STAGES (1)
  ) u_mul_delay (
      .clk_i(clk_i),
      .en_i (tag_q[3].valid),
      .a_i  (epoch_cwnd),
      .b_i  (beta_prod[BetaProdWidth-1:8]),
      .p_o  (delay_prod)
  );

  atr_mul #(
      .A_WIDTH(CwndWidth),
      .B_WIDTH(AlphaWidth),
      .STAGES (1)
  ) u_mul_ecn (
      .clk_i(clk_i),
      .en_i (tag_q[3].valid),
      .a_i  (epoch_cwnd),
      .b_i  (alpha_q[3]),
      .p_o  (ecn_prod)
  );

  always_ff @(posedge clk_i) begin
    increased_q <= increase_sum[CwndWidth] ? '1 : increase_sum[CwndWidth-1:0];
  end

  // Held window and reciprocal for the other kinds.
  logic [CwndSources-1:0] late_select;
  logic [CwndSources-1:0] late_select_q;

  atr_ccu_match #(
      .Sources  (CwndSources),
      .MatchPath(1'b1)
  ) u_match_late (
      .flow_i     (tag_q[3].flow),
      .path_i     (tag_q[3].path),
      .source_i   (path_source[Positions-1:4]),
      .flow_list_i(flow_list[Positions-1:4]),
      .path_list_i(path_list[Positions-1:4]),
      .select_o   (late_select)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      late_select_q <= '0;
    end else begin
      late_select_q <= late_select;
    end
  end

  // STAGE 5 WINDOW
  logic [CwndWidth-1:0] delay_dec;
  logic [CwndWidth-1:0] ecn_dec;
  logic [CwndWidth-1:0] epoch_dec;
  logic [CwndWidth-1:0] epoch_next;
  logic [CwndWidth-1:0] late_cwnd;
  inv_t                 late_inv;
  logic [CwndWidth-1:0] cwnd_next;
  logic                 cwnd_clamped;

  assign delay_dec = delay_prod[CwndProdWidth-1:InvMantWidth];
  assign ecn_dec = ecn_seen_q[4] ? CwndWidth'(ecn_prod[CwndProdWidth-1:AlphaWidth+1]) : '0;

  // Both decreases stay below the held window, so the difference never wraps.
  assign epoch_dec = (delay_dec >= ecn_dec) ? delay_dec : ecn_dec;
  assign epoch_next = increased_q - epoch_dec;

  always_comb begin
    late_cwnd = (late_select_q == '0) ? cwnd_in_q[4] : '0;
    late_inv  = (late_select_q == '0) ? inv_in_q[4] : '0;
    for (int unsigned i = 0; i < CwndSources; i++) begin
      if (late_select_q[i]) begin
        late_cwnd = late_cwnd | cwnd_q[i+5];
        late_inv  = late_inv | inv_q[i+5];
      end
    end
  end

  always_comb begin
    cwnd_clamped = 1'b1;
    case (tag_q[4].kind)
      CcuEpoch:  cwnd_next = clamp_window(epoch_next, floor_q[4], ceil_q[4]);
      CcuUpdate: cwnd_next = clamp_window(late_cwnd, floor_q[4], ceil_q[4]);
      CcuCreate: cwnd_next = clamp_window(init_q[4], floor_q[4], ceil_q[4]);
      default: begin
        cwnd_next    = late_cwnd;
        cwnd_clamped = 1'b0;
      end
    endcase
  end

  // Held rate row, selected two stages ahead of the sum.
  localparam int unsigned RateSources = Positions - 6;
  logic [RateSources-1:0] rate_select;
  logic [RateSources-1:0] rate_select_q;

  atr_ccu_match #(
      .Sources  (RateSources),
      .MatchPath(1'b0)
  ) u_match_rate (
      .flow_i     (tag_q[4].flow),
      .path_i     (tag_q[4].path),
      .source_i   (rate_source[Positions-2:5]),
      .flow_list_i(flow_list[Positions-2:5]),
      .path_list_i(path_list[Positions-2:5]),
      .select_o   (rate_select)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rate_select_q <= '0;
    end else begin
      rate_select_q <= rate_select;
    end
  end

  // STAGE 6 PATH RATE PRODUCT
  logic [CwndProdWidth-1:0] path_prod;
  logic [   ShiftWidth-1:0] rate_shift_q;
  logic [     PosWidth-1:0] window_q     [6:Stages];

  atr_mul #(
      .A_WIDTH(CwndWidth),
      .B_WIDTH(InvMantWidth),
      .STAGES (1)
  ) u_mul_path (
      .clk_i(clk_i),
      .en_i (tag_q[5].valid),
      .a_i  (cwnd_q[5]),
      .b_i  (inv_q[5].mant),
      .p_o  (path_prod)
  );

  always_ff @(posedge clk_i) begin
    rate_shift_q <= ShiftWidth'(mtu_q[5]) + ShiftWidth'(4) - ShiftWidth'(inv_q[5].exp);
    window_q[6]  <= PosWidth'((48'(cwnd_q[5]) << mtu_q[5]) >> 8);
    for (int unsigned k = 7; k <= Stages; k++) begin
      window_q[k] <= window_q[k-1];
    end
  end

  // STAGE 6 HELD RATE ROW AND PARTIAL SUM
  // The sum of the eligible rates is taken here, as two carry-save vectors, except for
  // the rates that are computed in stage 7: the op's own and that of the op directly ahead
  // when it is the source. Stage 7 adds those two, which keeps the wide tree out of it.
  rate_vec_t far_rate;
  rate_vec_t far_rate_q;
  rate_vec_t ahead_kept;  // row of the op in stage 7 without its own rate
  logic [MaxPaths-1:0] ahead_own;
  rate_vec_t row_held;
  logic [MaxPaths-1:0] next_own;
  logic [MaxPaths-1:0] summed;
  logic [MaxPaths-1:0][SumWidth-1:0] term;
  sum_pair_t level_1a;
  sum_pair_t level_1b;
  sum_pair_t level_2a;
  sum_pair_t level_2b;
  sum_pair_t level_3;
  sum_pair_t partial;
  sum_pair_t partial_q;
  logic near_q;
  logic near_use_q;
  logic own_use_q;

  always_comb begin
    far_rate = '0;
    if (rate_select_q == '0) begin
      far_rate = rate_in_q[5];
    end
    for (int unsigned i = 1; i < RateSources; i++) begin
      if (rate_select_q[i]) begin
        far_rate = far_rate | rate_q[i+6];
      end
    end
  end

  assign row_held = rate_select_q[0] ? ahead_kept : far_rate;
  assign next_own = own_paths(tag_q[5].kind, tag_q[5].path);
  assign summed   = eligible_q[5] & kept_paths(tag_q[5].kind, tag_q[5].path);

  always_comb begin
    for (int unsigned q = 0; q < MaxPaths; q++) begin
      term[q] = summed[q] ? SumWidth'(row_held[q]) : '0;
    end
  end

  // carry-save tree of eight terms
  assign level_1a = compress(term[0], term[1], term[2]);
  assign level_1b = compress(term[3], term[4], term[5]);
  assign level_2a = compress(level_1a.sum, level_1a.carry, level_1b.sum);
  assign level_2b = compress(level_1b.carry, term[6], term[7]);
  assign level_3  = compress(level_2a.sum, level_2a.carry, level_2b.sum);
  assign partial  = compress(level_3.sum, level_3.carry, level_2b.carry);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      near_q <= 1'b0;
    end else begin
      near_q <= rate_select_q[0];
    end
  end

  always_ff @(posedge clk_i) begin
    far_rate_q <= far_rate;
    partial_q  <= partial;
    near_use_q <= rate_select_q[0] && ((summed & ahead_own) != '0);
    own_use_q  <= (eligible_q[5] & next_own) != '0;
  end

  // STAGE 7 PATH RATE AND SUM
  localparam int unsigned LeftWidth = CwndProdWidth + 17;
  logic      [    LeftWidth-1:0] rate_left;
  logic      [CwndProdWidth-1:0] rate_right;
  logic      [    RateWidth-1:0] own_rate;
  logic      [    RateWidth-1:0] own_rate_q;
  rate_vec_t                     rate_base;
  logic      [     MaxPaths-1:0] kept_slot;
  rate_vec_t                     rate_next;
  logic      [     SumWidth-1:0] near_term;
  logic      [     SumWidth-1:0] own_term;
  sum_pair_t                     level_4;
  sum_pair_t                     level_5;
  logic      [     SumWidth-1:0] rate_sum;
  logic      [    RateWidth-1:0] rate_sum_q;

  assign rate_left  = LeftWidth'(path_prod) << rate_shift_q[5:0];
  assign rate_right = path_prod >> (-rate_shift_q);

  always_comb begin
    if (rate_shift_q[ShiftWidth-1]) begin
      own_rate = (rate_right[CwndProdWidth-1:RateWidth] != '0) ? '1 : rate_right[RateWidth-1:0];
    end else begin
      own_rate = (rate_left[LeftWidth-1:RateWidth] != '0) ? '1 : rate_left[RateWidth-1:0];
    end
  end

  // rate row
  assign rate_base = near_q ? rate_q[RateFinal] : far_rate_q;
  assign ahead_own = own_paths(tag_q[6].kind, tag_q[6].path);
  assign kept_slot = kept_paths(tag_q[6].kind, tag_q[6].path);

  always_comb begin
    for (int unsigned q = 0; q < MaxPaths; q++) begin
      ahead_kept[q] = kept_slot[q] ? rate_base[q] : '0;
      rate_next[q]  = ahead_own[q] ? own_rate : ahead_kept[q];
    end
  end

  // sum of the partial vectors and the two late rates
  assign near_term = near_use_q ? SumWidth'(own_rate_q) : '0;
  assign own_term  = own_use_q ? SumWidth'(own_rate) : '0;
  assign level_4   = compress(partial_q.sum, partial_q.carry, near_term);
  assign level_5   = compress(level_4.sum, level_4.carry, own_term);
  assign rate_sum  = level_5.sum + level_5.carry;

  always_ff @(posedge clk_i) begin
    own_rate_q <= own_rate;
    rate_sum_q <= (rate_sum[SumWidth-1:RateWidth] != '0) ? '1 : rate_sum[RateWidth-1:0];
  end

  // STAGES 8 TO 12 FLOW RATE CLAMP AND GAP
  logic [RateWidth-1:0] flow_rate_out;
  logic [ GapWidth-1:0] gap_out;

  atr_ccu_gap u_gap (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      (tag_q[7].valid),
      .rate_sum_i   (rate_sum_q),
      .rate_min_i   (rate_min_q[7]),
      .rate_max_i   (rate_max_q[7]),
      .gap_en_i     (tag_q[10].valid),
      .clock_scale_i(clock_scale_q[10]),
      .flow_rate_o  (flow_rate_out),
      .gap_o        (gap_out)
  );

  // TRACK REGISTERS
  always_ff @(posedge clk_i) begin
    inv_q[InvFinal+1] <= inv_new;
    inv_q[CwndFinal]  <= (tag_q[4].kind inside {CcuModify, CcuDestroy}) ? late_inv :
                         inv_q[CwndFinal-1];
    for (int unsigned k = CwndFinal + 1; k <= Positions; k++) begin
      inv_q[k] <= inv_q[k-1];
    end
    cwnd_q[CwndFinal] <= cwnd_next;
    for (int unsigned k = CwndFinal + 1; k <= Positions; k++) begin
      cwnd_q[k] <= cwnd_q[k-1];
    end
    rate_q[RateFinal] <= rate_next;
    for (int unsigned k = RateFinal + 1; k <= Positions; k++) begin
      rate_q[k] <= rate_q[k-1];
    end
  end

  // OUTPUT
  assign out_valid_o     = tag_q[Stages].valid;
  assign out_o.cwnd      = cwnd_q[Stages];
  assign out_o.inv_srtt  = inv_q[Stages];
  assign out_o.rate      = rate_q[Stages];
  assign out_o.flow_rate = flow_rate_out;
  assign out_o.gap       = gap_out;
  assign out_o.window    = window_q[Stages];

  logic unused_bits;
  assign unused_bits = ^{in_i.npaths, in_i.profile, srtt_recip_full, beta_prod[7:0],
                         delay_prod[InvMantWidth-1:0], ecn_prod[AlphaWidth:0], 1'b0};

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [Positions:3] live;

  always_comb begin
    for (int unsigned k = 3; k <= Positions; k++) begin
      live[k] = tag_q[k].valid && (tag_q[k].kind != CcuNone);
    end
  end

  // forwarding never selects a bubble or more than one position
  `ATR_ASSERT(InvSelectLive_A, (inv_select_q & ~live[Positions:3]) == '0)
  `ATR_ASSERT(EpochSelectLive_A, (epoch_select_q & ~live[Positions:5]) == '0)
  `ATR_ASSERT(LateSelectLive_A, (late_select_q & ~live[Positions:5]) == '0)
  `ATR_ASSERT(RateSelectLive_A, (rate_select_q & ~live[Positions-1:6]) == '0)
  `ATR_ASSERT(SelectOneHot_A, $onehot0(inv_select_q) && $onehot0(epoch_select_q) && $onehot0
              (late_select_q) && $onehot0(rate_select_q))

  // an epoch op never meets an older op on its path whose values are not final yet
  `ATR_ASSERT(EpochInvFinal_A, !(tag_q[1].valid && tag_q[1].kind == CcuEpoch && sets_path(
              tag_q[2].valid, tag_q[2].kind
              ) && tag_q[2].flow == tag_q[1].flow && tag_q[2].path == tag_q[1].path))
  `ATR_ASSERT(EpochCwndFinal_A, !(tag_q[3].valid && tag_q[3].kind == CcuEpoch && sets_path(
              tag_q[4].valid, tag_q[4].kind
              ) && tag_q[4].flow == tag_q[3].flow && tag_q[4].path == tag_q[3].path))

  // window bounds, the ceiling winning over the floor
  `ATR_ASSERT(WindowCeil_A, !(tag_q[4].valid && cwnd_clamped) || cwnd_next <= ceil_q[4])
  `ATR_ASSERT(
      WindowFloor_A,
      !(tag_q[4].valid && cwnd_clamped) || cwnd_next >= floor_q[4] || floor_q[4] > ceil_q[4])

  `ATR_ASSERT(InputKnown_A, !in_valid_i || !$isunknown(in_i.kind))
  `ATR_ASSERT(
      OutputKind_A,
      !out_valid_o || tag_q[Stages].kind inside {CcuNone, CcuUpdate, CcuEpoch, CcuCreate, CcuModify, CcuDestroy})
`endif

endmodule
