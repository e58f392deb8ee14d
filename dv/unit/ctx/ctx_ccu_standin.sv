// Stand-in rate path with the fixed latency and forwarding contract of the real block.
module atr_ccu
  import atr_pkg::*;
  import ctx_tb_pkg::*;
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

  localparam int unsigned StallWindow = 3;  // cycles an epoch op blocks its path

  typedef struct packed {
    logic                         valid;
    ccu_kind_e                    kind;
    logic [FlowIdWidth-1:0] flow;
    logic [PathWidth-1:0]         path;
    ccu_out_t                     out;
  } entry_t;

  entry_t pipe_q[CcuLatency];

  // Its own copy of every row, updated in acceptance order, is the forwarded truth.
  standin_state_t path_state[logic [FlowIdWidth+PathWidth-1:0]];
  standin_state_t flow_state[logic [FlowIdWidth-1:0]];

  int unsigned checks = 0;
  int unsigned mismatches = 0;
  int unsigned stalls = 0;

  // READY
  always_comb begin
    in_ready_o = 1'b1;
    for (int unsigned k = 0; k < StallWindow; k++) begin
      if (in_valid_i && pipe_q[k].valid && pipe_q[k].kind == CcuEpoch
          && pipe_q[k].flow == in_i.flow && pipe_q[k].path == in_i.path) begin
        in_ready_o = 1'b0;
      end
    end
  end

  assign out_valid_o = pipe_q[CcuLatency-1].valid;
  assign out_o       = pipe_q[CcuLatency-1].out;

  // ACCEPT AND CHECK THE MERGED OPERANDS
  // An operand must equal the row as left by every op that has already left this block; ops
  // still inside are forwarded here and excused.
  function automatic logic pending(logic [FlowIdWidth-1:0] flow, logic [PathWidth-1:0] path,
                                   logic by_path);
    for (int unsigned k = 0; k + 1 < CcuLatency; k++) begin
      if (pipe_q[k].valid && pipe_q[k].flow == flow && (!by_path || pipe_q[k].path == path)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned k = 0; k < CcuLatency; k++) begin
        pipe_q[k] <= '0;
      end
      path_state.delete();
      flow_state.delete();
    end else begin
      entry_t entry;
      standin_state_t state;
      logic [FlowIdWidth+PathWidth-1:0] key;

      entry = '0;
      if (!in_ready_o && in_valid_i) begin
        stalls++;
      end
      if (in_valid_i && in_ready_o && in_i.kind != CcuNone) begin
        key = {in_i.flow, in_i.path};
        if (!path_state.exists(key)) begin
          path_state[key] = '0;
        end
        if (!flow_state.exists(in_i.flow)) begin
          flow_state[in_i.flow] = '0;
        end
        if (in_i.kind != CcuCreate) begin
          if (!pending(in_i.flow, in_i.path, 1'b1)) begin
            checks++;
            if (in_i.cwnd != path_state[key].cwnd || in_i.inv_srtt != path_state[key].inv_srtt) begin
              mismatches++;
              $display("FAIL stand-in rate path: flow %0d path %0d cwnd %h expected %h", in_i.flow,
                       in_i.path, in_i.cwnd, path_state[key].cwnd);
            end
          end
          if (!pending(in_i.flow, in_i.path, 1'b0)) begin
            checks++;
            if (in_i.rate != flow_state[in_i.flow].rate) begin
              mismatches++;
              $display("FAIL stand-in rate path: flow %0d rate vector differs", in_i.flow);
            end
          end
        end
        state = path_state[key];
        state.rate = flow_state[in_i.flow].rate;
        state.gap = flow_state[in_i.flow].gap;
        state = standin_step(in_i.kind, in_i.path, in_i.npaths, in_i.srtt, in_i.profile.wnd_init,
                             state);
        path_state[key] = state;
        flow_state[in_i.flow].rate = state.rate;
        flow_state[in_i.flow].gap = state.gap;
        entry.valid = 1'b1;
        entry.kind = in_i.kind;
        entry.flow = in_i.flow;
        entry.path = in_i.path;
        entry.out.cwnd = state.cwnd;
        entry.out.inv_srtt = state.inv_srtt;
        entry.out.rate = state.rate;
        entry.out.flow_rate = '0;
        entry.out.gap = state.gap;
        entry.out.window = PosWidth'(state.cwnd);
      end
      pipe_q[0] <= entry;
      for (int unsigned k = 1; k < CcuLatency; k++) begin
        pipe_q[k] <= pipe_q[k-1];
      end
    end
  end

endmodule
