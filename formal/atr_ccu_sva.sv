// Window and flow rate bounds at the output of the rate path, bound into atr_ccu.
module atr_ccu_sva
  import atr_pkg::*;
(
    input logic     clk_i,
    input logic     rst_ni,
    input logic     in_valid_i,
    input logic     in_ready_o,
    input ccu_in_t  in_i,
    input logic     out_valid_o,
    input ccu_out_t out_o
);

  // SHADOW PIPELINE
  // The bounds of every accepted op travel beside it for the fixed latency.
  typedef struct packed {
    ccu_kind_e            kind;
    logic [CwndWidth-1:0] floor;
    logic [CwndWidth-1:0] ceil;
    logic [RateWidth-1:0] rate_min;
    logic [RateWidth-1:0] rate_max;
  } bound_t;

  logic [CcuLatency:1] shadow_valid_q;
  bound_t shadow_q[1:CcuLatency];
  bound_t out_bound;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_valid_q <= '0;
    end else begin
      shadow_valid_q <= {shadow_valid_q[CcuLatency-1:1], in_valid_i && in_ready_o};
    end
  end

  always_ff @(posedge clk_i) begin
    shadow_q[1].kind     <= ccu_kind_e'(in_i.kind);
    shadow_q[1].floor    <= in_i.profile.wnd_floor;
    shadow_q[1].ceil     <= in_i.profile.wnd_ceil;
    shadow_q[1].rate_min <= in_i.profile.rate_min;
    shadow_q[1].rate_max <= in_i.profile.rate_max;
    for (int unsigned k = 2; k <= CcuLatency; k++) begin
      shadow_q[k].kind     <= shadow_q[k-1].kind;
      shadow_q[k].floor    <= shadow_q[k-1].floor;
      shadow_q[k].ceil     <= shadow_q[k-1].ceil;
      shadow_q[k].rate_min <= shadow_q[k-1].rate_min;
      shadow_q[k].rate_max <= shadow_q[k-1].rate_max;
    end
  end

  assign out_bound = shadow_q[CcuLatency];

  // BOUNDS
  // The window is written back for feedback and create ops only. When the floor is above
  // the ceiling the ceiling is the bound.
  logic sets_window, live, window_low, window_high, rate_low, rate_high, rate_order;

  assign sets_window = out_bound.kind inside {CcuUpdate, CcuEpoch, CcuCreate};
  assign live = out_bound.kind != CcuNone;
  assign window_high = out_o.cwnd > out_bound.ceil;
  assign window_low = out_o.cwnd < out_bound.floor && out_bound.floor <= out_bound.ceil;
  assign rate_order = out_bound.rate_min <= out_bound.rate_max;
  assign rate_high = out_o.flow_rate > out_bound.rate_max;
  assign rate_low = out_o.flow_rate < out_bound.rate_min;

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      OutInStep_A : assert (out_valid_o == shadow_valid_q[CcuLatency]);
      WindowCeil_A : assert (!(out_valid_o && sets_window) || !window_high);
      WindowFloor_A : assert (!(out_valid_o && sets_window) || !window_low);
      FlowRateMax_A : assert (!(out_valid_o && live && rate_order) || !rate_high);
      FlowRateMin_A : assert (!(out_valid_o && live && rate_order) || !rate_low);
    end
  end
`else
  default clocking @(posedge clk_i); endclocking
  default disable iff (!rst_ni);

  OutInStep_A : assert property (out_valid_o == shadow_valid_q[CcuLatency]);
  WindowCeil_A : assert property (out_valid_o && sets_window |-> !window_high);
  WindowFloor_A : assert property (out_valid_o && sets_window |-> !window_low);
  FlowRateMax_A : assert property (out_valid_o && live && rate_order |-> !rate_high);
  FlowRateMin_A : assert property (out_valid_o && live && rate_order |-> !rate_low);
`endif

endmodule
