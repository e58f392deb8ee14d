// Reject and completed-position checks of the modify and publish stages of the event lane.

// MODIFY STAGES
module atr_ctx_modify_sva
  import atr_pkg::*;
  import atr_ctx_pkg::*;
(
    input logic                     clk_i,
    input logic                     rst_ni,
    input stage_t                   ma_i,
    input logic      [PosWidth-1:0] ma_granted_i,
    input flow_row_t                m1_flow,  // merged rows before the verdict
    input path_row_t                m1_path,
    input flow_row_t                m1_flow_o,
    input path_row_t                m1_path_o,
    input verdict_t                 m1_verdict_o,
    input stage_t                   mb_i,
    input image_t                   mb_img_i,
    input verdict_t                 mb_verdict_i,
    input rtt_state_t               m2_rtt,  // merged RTT state
    input image_t                   m2_img_o,
    input verdict_t                 m2_verdict_o,
    input ccu_kind_e                m2_kind_o
);

  // REJECTED EVENT
  logic ma_reject, ma_kept, mb_reject, mb_kept;
  image_t mb_expect;

  assign ma_reject = ma_i.valid && !ma_i.op.is_cmd && !m1_verdict_o.accept;
  assign ma_kept = m1_flow_o == m1_flow && m1_path_o == m1_path && !m1_verdict_o.write_flow &&
                   !m1_verdict_o.write_path && !m1_verdict_o.advanced && !m1_verdict_o.failed &&
                   !m1_verdict_o.recovered;

  always_comb begin
    mb_expect = mb_img_i;
    mb_expect.path.rtt = m2_rtt;
  end

  assign mb_reject = mb_i.valid && !mb_i.op.is_cmd && !mb_verdict_i.accept;
  assign mb_kept = m2_img_o == mb_expect && m2_verdict_o == mb_verdict_i && m2_kind_o == CcuNone;

  // C AGAINST G
  // A C that is not past the G read with it stays so after an accepted ACK or NACK. G only
  // grows, so the row keeps C - G <= 0 until the next event on the path.
  logic ack_nack, c_before_ok, c_after_ok;
  logic [PosWidth-1:0] c_before_gap, c_after_gap;

  assign ack_nack = ma_i.valid && !ma_i.op.is_cmd && m1_verdict_o.accept &&
                    (ma_i.op.kind == FbAck || ma_i.op.kind == FbNack);
  assign c_before_gap = m1_flow.completed[ma_i.op.path] - ma_granted_i;
  assign c_after_gap = m1_flow_o.completed[ma_i.op.path] - ma_granted_i;
  assign c_before_ok = c_before_gap[PosWidth-1] || c_before_gap == '0;
  assign c_after_ok = c_after_gap[PosWidth-1] || c_after_gap == '0;

  // INFLIGHT OF EVERY PATH OP
  // Every accepted op other than a command, timer path ops included, keeps G - C of its path
  // non-negative as a signed difference. A timeout leaves exactly 0, and an ACK or NACK that
  // finds no inflight leaves C where it was.
  logic path_op, timeout_op, late_ack, inflight_kept, timeout_clears, late_ack_holds;
  logic [PosWidth-1:0] inflight_before, inflight_after;

  assign path_op = ma_i.valid && m1_verdict_o.accept &&
                   (!ma_i.op.is_cmd || ma_i.op.timer == TimerPath);
  assign timeout_op = path_op && ma_i.op.timer == TimerPath && m1_verdict_o.timeout;
  assign inflight_before = ma_granted_i - m1_flow.completed[ma_i.op.path];
  assign inflight_after = ma_granted_i - m1_flow_o.completed[ma_i.op.path];
  assign late_ack = ack_nack && ma_i.op.timer == TimerNone && inflight_before == '0;
  assign inflight_kept = !(path_op && !inflight_before[PosWidth-1]) ||
                         !inflight_after[PosWidth-1];
  assign timeout_clears = inflight_after == '0;
  assign late_ack_holds = m1_flow_o.completed[ma_i.op.path] == m1_flow.completed[ma_i.op.path];

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      RejectKeepsRows_A : assert (!ma_reject || ma_kept);
      RejectSkipsRatePath_A : assert (!mb_reject || mb_kept);
      CompletedNotPastGranted_A : assert (!(ack_nack && c_before_ok) || c_after_ok);
      InflightNotNegative_A : assert (inflight_kept);
      TimeoutClearsInflight_A : assert (!timeout_op || timeout_clears);
      LateAckHoldsCompleted_A : assert (!late_ack || late_ack_holds);
    end
  end
`else
  default clocking @(posedge clk_i); endclocking
  default disable iff (!rst_ni);

  RejectKeepsRows_A : assert property (ma_reject |-> ma_kept);
  RejectSkipsRatePath_A : assert property (mb_reject |-> mb_kept);
  CompletedNotPastGranted_A : assert property (ack_nack && c_before_ok |-> c_after_ok);
  InflightNotNegative_A : assert property (path_op && !inflight_before[PosWidth-1]
                                           |-> !inflight_after[PosWidth-1]);
  TimeoutClearsInflight_A : assert property (timeout_op |-> timeout_clears);
  LateAckHoldsCompleted_A : assert property (late_ack |-> late_ack_holds);
`endif

endmodule

// PUBLISH STAGE
module atr_ctx_publish_sva
  import atr_pkg::*;
  import atr_ctx_pkg::*;
#(
    parameter int unsigned Paths = 1
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             init_i,
    input stage_t           pub_i,
    input verdict_t         pub_verdict_i,
    input logic                   flow_write_o,
    input logic                   path_write_o,
    input logic                   pf_we_o,
    input logic [      Paths-1:0] pp_we_o,
    input logic                   atn_valid_o,
    input logic [NumCounters-1:0] cnt_inc_o,
    input logic                   note_valid_o,
    input logic                   res_valid_o,
    input logic                   cmd_push_o
);

  logic pub_reject, pub_quiet, event_reject, cause_counted;
  logic [NumCounters-1:0] cause_only, counted;

  assign pub_reject = pub_i.valid && !pub_i.op.is_cmd && !pub_verdict_i.accept && !init_i;
  assign pub_quiet = !flow_write_o && !path_write_o && !pf_we_o && pp_we_o == '0 &&
                     !atn_valid_o;

  // COUNTED ONCE
  // A rejected event raises its cause counter alone. The replay count runs on its own and is
  // left out of the comparison.
  assign event_reject = pub_reject && pub_i.op.timer == TimerNone && pub_i.op.spill == SpillNone;

  always_comb begin
    cause_only = '0;
    cause_only[CntRejectBase+6'(pub_verdict_i.cause)] = 1'b1;
    counted = cnt_inc_o;
    counted[CntReplays] = 1'b0;
  end

  assign cause_counted = counted == cause_only && !note_valid_o && !res_valid_o && !cmd_push_o;

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      RejectWritesNothing_A : assert (!pub_reject || pub_quiet);
      RejectCountsCause_A : assert (!event_reject || cause_counted);
    end
  end
`else
  default clocking @(posedge clk_i); endclocking
  default disable iff (!rst_ni);

  RejectWritesNothing_A : assert property (pub_reject |-> pub_quiet);
  RejectCountsCause_A : assert property (event_reject |-> cause_counted);
`endif

endmodule
