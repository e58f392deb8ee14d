// Command check by the spill unit ahead of the lanes, with completions kept in command order.
`include "atr_assert.svh"

module atr_spill_cmd
  import atr_pkg::*;
  import atr_spill_pkg::*;
#(
    parameter int unsigned FlowSpaceLog2 = 16,
    parameter int unsigned Paths = 1
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic [NumProfiles-1:0] profile_valid_i,

    // commands from the queue
    input  logic cmd_valid_i,
    output logic cmd_ready_o,
    input  cmd_t cmd_i,

    // check by the spill unit
    output logic       spill_valid_o,
    input  logic       spill_ready_i,
    output spill_cmd_t spill_o,
    input  spill_cmd_e spill_verdict_i,
    output logic       spill_cpl_o,      // the oldest command the unit answered is carried out

    // commands for the lanes
    output logic lane_valid_o,
    input  logic lane_ready_i,
    output cmd_t lane_o,
    output logic lane_bad_profile_o,  // the check's reading, used by the lanes

    // completions of the lanes and to the completion queue
    input  logic lane_cpl_valid_i,
    output logic lane_cpl_ready_o,
    input  cpl_t lane_cpl_i,
    output logic cpl_valid_o,
    input  logic cpl_ready_i,
    output cpl_t cpl_o
);

  localparam int unsigned OrderDepth = CmdHolds;
  localparam int unsigned OrderIdxWidth = CmdHoldIdxWidth;
  localparam int unsigned OrderCountWidth = $clog2(OrderDepth + 1);

  // One entry per command past the check, oldest first. A local entry holds its own completion,
  // a lane entry waits for the completion of the lanes. An asked entry was answered by the
  // spill unit, which holds the command's slot until the entry is released.
  typedef struct packed {
    logic asked;
    logic local_cpl;
    cpl_t cpl;
  } order_t;

  // STATELESS CHECKS
  // A command that fails BAD_ARG or BAD_PROFILE must change nothing, so it goes to the lanes
  // without the unit, and the lanes answer it. The valid bit is read here only, and the
  // reading goes with the command, because a commit before the lanes would otherwise leave the
  // unit's ID state and the lanes' answer apart.
  logic bad_arg;
  logic bad_profile;

  assign bad_arg = cmd_is_bad_arg(cmd_i.op, cmd_i.flow, cmd_i.npaths, FlowSpaceLog2, Paths);
  assign bad_profile = (cmd_i.op inside {CmdCreate, CmdModify}) && !profile_valid_i[cmd_i.profile];

  // CHECK STAGE
  logic       check_valid_q;
  logic       check_ask_q;
  logic       check_bad_profile_q;
  cmd_t       check_q;
  logic       result_valid_q;
  logic       result_bad_profile_q;
  logic       result_asked_q;
  cmd_t       result_q;
  spill_cmd_e verdict_q;
  logic       check_done;
  logic       result_done;
  logic       result_go;
  logic       order_ready;

  // A command is put to the unit only with an order entry free for it, so once answered it
  // never waits for room behind the completion queue.
  assign spill_valid_o = check_valid_q && check_ask_q && !result_valid_q && order_ready;
  assign spill_o = '{op: check_q.op, flow: check_q.flow, gen: check_q.gen};
  assign check_done    = check_valid_q && !result_valid_q && (!check_ask_q || spill_ready_i);
  assign cmd_ready_o   = !check_valid_q || check_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_valid_q  <= 1'b0;
      result_valid_q <= 1'b0;
    end else begin
      if (cmd_ready_o) begin
        check_valid_q <= cmd_valid_i;
      end
      if (check_done) begin
        result_valid_q <= 1'b1;
      end else if (result_done) begin
        result_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (cmd_valid_i && cmd_ready_o) begin
      check_q             <= cmd_i;
      check_ask_q         <= !bad_arg && !bad_profile;
      check_bad_profile_q <= bad_profile;
    end
    if (check_done) begin
      result_q             <= check_q;
      result_bad_profile_q <= check_bad_profile_q;
      result_asked_q       <= check_ask_q;
      verdict_q            <= check_ask_q ? spill_verdict_i : SpillCmdGo;
    end
  end

  // RESULT STAGE
  order_t order_in;

  assign result_go    = verdict_q == SpillCmdGo;
  assign lane_valid_o = result_valid_q && result_go && order_ready;
  assign lane_o       = result_q;
  assign lane_bad_profile_o = result_bad_profile_q;
  assign result_done  = result_valid_q && order_ready && (!result_go || lane_ready_i);

  always_comb begin
    order_in           = '0;
    order_in.asked     = result_asked_q;
    order_in.local_cpl = !result_go;
    order_in.cpl.op    = result_q.op;
    order_in.cpl.tag   = result_q.tag;
    order_in.cpl.flow  = result_q.flow;
    case (verdict_q)
      SpillCmdExists: order_in.cpl.status = CplExists;
      SpillCmdNoFlow: order_in.cpl.status = CplNoFlow;
      default:        order_in.cpl.status = CplOk;
    endcase
  end

  // COMPLETION ORDER
  // Entries are released in order, a local entry as it comes up and a lane entry when the
  // lanes return its completion, which is written into the entry. Releases never wait for the
  // completion queue, so the lanes never wait on software and the unit's hold of a command ends
  // once the command and every one before it have been carried out. Released entries leave
  // for the completion queue from the head.
  order_t                       order_q         [OrderDepth];
  logic   [  OrderIdxWidth-1:0] order_head_q;  // next to leave
  logic   [  OrderIdxWidth-1:0] order_release_q;  // next to release
  logic   [  OrderIdxWidth-1:0] order_tail_q;
  logic   [OrderCountWidth-1:0] order_used_q;
  logic   [OrderCountWidth-1:0] order_released_q;  // released and not yet left
  order_t                       order_next;
  logic                         order_waiting;
  logic                         order_push;
  logic                         order_release;
  logic                         order_pop;
  logic                         lane_cpl_take;

  function automatic logic [OrderIdxWidth-1:0] order_step(logic [OrderIdxWidth-1:0] index);
    return (index == OrderIdxWidth'(OrderDepth - 1)) ? '0 : index + 1'b1;
  endfunction

  assign order_ready      = order_used_q != OrderCountWidth'(OrderDepth);
  assign order_push       = result_done;
  assign order_next       = order_q[order_release_q];
  assign order_waiting    = order_used_q != order_released_q;
  assign lane_cpl_ready_o = order_waiting && !order_next.local_cpl;
  assign lane_cpl_take    = lane_cpl_valid_i && lane_cpl_ready_o;
  assign order_release    = order_waiting && (order_next.local_cpl || lane_cpl_valid_i);
  assign spill_cpl_o      = order_release && order_next.asked;

  assign cpl_valid_o      = order_released_q != '0;
  assign cpl_o            = order_q[order_head_q].cpl;
  assign order_pop        = cpl_valid_o && cpl_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_head_q     <= '0;
      order_release_q  <= '0;
      order_tail_q     <= '0;
      order_used_q     <= '0;
      order_released_q <= '0;
    end else begin
      if (order_push) begin
        order_tail_q <= order_step(order_tail_q);
      end
      if (order_release) begin
        order_release_q <= order_step(order_release_q);
      end
      if (order_pop) begin
        order_head_q <= order_step(order_head_q);
      end
      order_used_q <= order_used_q + OrderCountWidth'(order_push) - OrderCountWidth'(order_pop);
      order_released_q <= order_released_q + OrderCountWidth'(order_release) -
                          OrderCountWidth'(order_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (order_push) begin
      order_q[order_tail_q] <= order_in;
    end
    if (lane_cpl_take) begin
      order_q[order_release_q].cpl <= lane_cpl_i;
    end
  end

  // ASSERTIONS
  `ATR_ASSERT(LaneCplExpected_A, lane_cpl_valid_i |-> order_waiting)
  `ATR_ASSERT(
      LaneCplMatches_A,
      lane_cpl_take |-> lane_cpl_i.tag == order_next.cpl.tag && lane_cpl_i.flow == order_next.cpl.flow)
  `ATR_ASSERT(AnsweredHasEntry_A, result_valid_q && result_asked_q |-> order_ready)
  `ATR_ASSERT(OrderCounts_A,
              order_released_q <= order_used_q && order_used_q <= OrderCountWidth'(OrderDepth))
  `ATR_ASSERT(
      OrderPointers_A,
      32'(order_head_q) < OrderDepth && 32'(order_release_q) < OrderDepth && 32'(order_tail_q) < OrderDepth)
  `ATR_ASSERT(OrderReleaseGap_A,
              32'(order_release_q) == (32'(order_head_q) + 32'(order_released_q)) % OrderDepth)
  `ATR_ASSERT(OrderTailGap_A,
              32'(order_tail_q) == (32'(order_head_q) + 32'(order_used_q)) % OrderDepth)
  `ATR_ASSERT(SpillHeld_A, spill_valid_o && !spill_ready_i |=> spill_valid_o && $stable(spill_o))
  `ATR_ASSERT(LaneHeld_A, lane_valid_o && !lane_ready_i |=> lane_valid_o && $stable(lane_o) &&
                          $stable(lane_bad_profile_o))
  `ATR_ASSERT(NoAnswerUnasked_A, spill_ready_i |-> spill_valid_o)

endmodule
