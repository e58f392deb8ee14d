// Issue choice of the grant lane scheduler and its class choice for wheel pops.
`include "atr_assert.svh"

module atr_sched_issue
  import atr_pkg::*;
  import atr_sched_pkg::*;
#(
    parameter int unsigned Flows = 4096,
    parameter int unsigned PopDepth = 8,
    parameter int unsigned GrantDepth = 8,
    parameter int unsigned InsertDepth = 8,
    parameter int unsigned CplDepth = 4,
    localparam int unsigned FlowSlotWidth = $clog2(Flows)
) (
    input  logic                                                     clk_i,
    input  logic                                                     rst_ni,
    input  logic                                                     init_done_i,
    // pipeline and queue occupancy
    input  logic       [                      2:0]                   inflight_i,
    input  logic       [                      2:0]                   cmd_inflight_i,
    input  logic                                                     owner_inflight_i,
    input  logic       [ $clog2(GrantDepth+1)-1:0]                   grant_count_i,
    input  logic       [$clog2(InsertDepth+1)-1:0]                   insert_count_i,
    input  logic       [   $clog2(CplDepth+1)-1:0]                   cpl_count_i,
    input  logic                                                     stall_i,
    input  logic       [             NumBanks-1:0]                   bank_open_i,
    // held command
    input  logic                                                     cmd_hold_i,
    input  logic       [        FlowSlotWidth-1:0]                   cmd_slot_i,
    input  lane_op_e                                                 cmd_kind_i,
    input  logic                                                     evict_busy_i,
    input  logic                                                     restore_full_i,
    input  logic                                                     published_i,
    // run state of the command's slot [0] and of the attention candidate [1]
    input  run_state_e                                               look_state_i    [2],
    input  logic                                                     attn_marked_i,
    input  logic                                                     attn_found_i,
    input  logic                                                     attn_kept_i,
    input  logic                                                     attn_retry_i,  // the next retry
    input  logic       [        FlowSlotWidth-1:0]                   attn_slot_i,
    // touch and reschedules
    input  logic                                                     touch_busy_i,
    input  logic                                                     touch_hold_i,
    input  logic       [$clog2(InsertDepth+1)-1:0]                   resched_queued_i,
    input  logic                                                     turn_start_i,
    // issue
    output logic                                                     take_cmd_o,
    output logic                                                     take_pop_o,
    output logic                                                     take_attn_o,
    output logic       [        FlowSlotWidth-1:0]                   pop_slot_o,
    output logic                                                     pop_quiet_o,
    // wheel pops
    input  logic       [           NumClasses-1:0]                   whl_ready_i,
    output logic                                                     whl_pop_valid_o,
    output logic       [           ClassWidth-1:0]                   whl_pop_class_o,
    input  logic                                                     whl_pop_valid_i,
    input  logic                                                     pop_live_i,
    input  logic       [        FlowSlotWidth-1:0]                   whl_pop_slot_i,
    // class quanta and grants charged
    input  logic       [           NumClasses-1:0][QuantumWidth-1:0] quantum_i,
    input  logic                                                     charge_i,
    input  logic       [           ClassWidth-1:0]                   charge_class_i,
    input  logic       [          BudgetWidth-1:0]                   charge_bytes_i
);

  localparam int unsigned AttnForceCycles = 63;
  localparam int unsigned PopTurnCycles = 8;

  // POP RESULTS
  logic [     FlowSlotWidth-1:0] pop_fifo_slot;
  logic                          pop_fifo_valid;
  logic [$clog2(PopDepth+1)-1:0] pop_fifo_count;
  logic                          pop_fifo_ready;
  logic [$clog2(PopDepth+1)-1:0] pop_outstanding_q;
  logic                          pop_head_valid;
  logic [     FlowSlotWidth-1:0] pop_head_slot;
  logic                          drr_enable;
  logic                          take_cmd;
  logic                          take_pop;
  logic                          take_attn;

  assign pop_head_valid = pop_fifo_valid || pop_live_i;
  assign pop_head_slot  = pop_fifo_valid ? pop_fifo_slot : whl_pop_slot_i;

  atr_fifo #(
      .DEPTH(PopDepth),
      .WIDTH(FlowSlotWidth)
  ) u_pop_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (pop_live_i && (pop_fifo_valid || !take_pop)),
      .in_ready_o (pop_fifo_ready),
      .in_data_i  (whl_pop_slot_i),
      .out_valid_o(pop_fifo_valid),
      .out_ready_i(take_pop && pop_fifo_valid),
      .out_data_o (pop_fifo_slot),
      .count_o    (pop_fifo_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pop_outstanding_q <= '0;
    end else begin
      pop_outstanding_q <= pop_outstanding_q + whl_pop_valid_o - whl_pop_valid_i;
    end
  end

  // ISSUE
  logic [1:0] cmd_bank;
  logic [1:0] attn_bank;
  logic [1:0] pop_bank;
  logic lane_open;
  logic pop_quiet;
  logic owner_turn;
  logic touch_open;
  logic cmd_ready_to_issue;
  logic attn_ready_to_issue;
  logic pop_ready_to_issue;
  logic owner_waiting;
  logic lane_op_ready;
  logic [5:0] attn_wait_q;
  logic attn_force;
  logic [$clog2(PopTurnCycles+1)-1:0] pop_turn_q;
  logic attn_skip;
  logic touch_waiting;
  logic attn_turn_q;
  logic attn_yield;

  assign lane_open = init_done_i && !stall_i &&
                     (32'(grant_count_i) + 32'(inflight_i) < GrantDepth) &&
                     (32'(insert_count_i) + 32'(inflight_i) < InsertDepth);

  assign pop_quiet = (pop_outstanding_q == '0) && !whl_pop_valid_i;

  // A kept slot goes only as the next retry, once the retry wait is over. One found as the
  // wait began, or before a slot kept ahead of it took over as the target, is passed over with
  // its bit left set and the server's pointer left where it was.
  assign attn_skip = attn_found_i && attn_marked_i && look_state_i[1] == RunScheduled &&
                     attn_kept_i && !attn_retry_i;

  // Once an op on a scheduled slot has issued, a touch found waiting goes before the next such
  // op, so a stream of them cannot keep every touch out.
  assign touch_waiting = attn_found_i && attn_marked_i && look_state_i[1] == RunScheduled &&
                         !attn_skip;
  assign attn_yield = attn_turn_q && touch_waiting;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      attn_turn_q <= 1'b0;
    end else if (take_attn) begin
      attn_turn_q <= 1'b0;
    end else if (take_cmd && look_state_i[0] == RunScheduled) begin
      attn_turn_q <= 1'b1;
    end
  end

  // An op on a scheduled slot also waits out the pop turn, in which class choice may pop in
  // the issue cycle. A touch needs no quiet wheel to issue, only to hand its reschedule over.
  assign owner_turn = pop_quiet && (pop_turn_q == '0) && !touch_busy_i && !attn_yield;
  assign touch_open = !touch_busy_i && (pop_turn_q == '0) && !owner_inflight_i && !owner_waiting &&
                      (resched_queued_i == '0);

  assign cmd_bank = pace_bank(FlowIdWidth'(cmd_slot_i));
  assign attn_bank = pace_bank(FlowIdWidth'(attn_slot_i));
  assign pop_bank = pace_bank(FlowIdWidth'(pop_head_slot));

  assign lane_op_ready = (32'(cpl_count_i) + 32'(cmd_inflight_i) < CplDepth) &&
                         (cmd_kind_i != LaneEvict || !evict_busy_i) &&
                         (cmd_kind_i != LaneInstall || (restore_full_i && published_i));

  assign cmd_ready_to_issue = cmd_hold_i && look_state_i[0] != RunPipeline && lane_op_ready &&
                              bank_open_i[cmd_bank] &&
                              (look_state_i[0] != RunScheduled || owner_turn);

  assign attn_ready_to_issue = attn_found_i && attn_marked_i && look_state_i[1] != RunPipeline &&
                               !attn_skip && bank_open_i[attn_bank] &&
                               (look_state_i[1] != RunScheduled || touch_open);

  assign pop_ready_to_issue = pop_head_valid && bank_open_i[pop_bank];

  // A command that cannot issue for want of completion room, or that waits for a touch, must
  // not hold up the pops.
  assign owner_waiting = cmd_hold_i && look_state_i[0] == RunScheduled && lane_op_ready &&
                         !touch_busy_i && !attn_yield;

  assign attn_force = attn_wait_q == 6'(AttnForceCycles);

  // Commands first, then a forced attention op, then pops, then attention in empty slots.
  always_comb begin
    take_cmd  = 1'b0;
    take_pop  = 1'b0;
    take_attn = 1'b0;
    if (lane_open) begin
      if (cmd_ready_to_issue) begin
        take_cmd = 1'b1;
      end else if (attn_force && attn_ready_to_issue) begin
        take_attn = 1'b1;
      end else if (pop_ready_to_issue) begin
        take_pop = 1'b1;
      end else if (attn_ready_to_issue) begin
        take_attn = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      attn_wait_q <= '0;
    end else if (take_attn || attn_skip) begin
      attn_wait_q <= '0;
    end else if (attn_found_i && !attn_force) begin
      attn_wait_q <= attn_wait_q + 1'b1;
    end
  end

  assign take_cmd_o  = take_cmd;
  assign take_pop_o  = take_pop;
  assign take_attn_o = take_attn;
  assign pop_slot_o  = pop_head_slot;
  assign pop_quiet_o = pop_quiet;

  // CLASS CHOICE
  // After an owner op, or a touch that held class choice, pops run for PopTurnCycles before
  // either may hold them again, so attention and commands on scheduled flows cannot hold every
  // other flow off.
  logic class_hold;  // every class held, for an op that shares a slot with its wheel node

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pop_turn_q <= '0;
    end else if (turn_start_i) begin
      pop_turn_q <= ($clog2(PopTurnCycles + 1))'(PopTurnCycles);
    end else if (pop_turn_q != '0 && resched_queued_i == '0) begin
      pop_turn_q <= pop_turn_q - 1'b1;
    end
  end

  assign class_hold = owner_inflight_i || (owner_waiting && pop_turn_q == '0) || touch_hold_i ||
                      (resched_queued_i != '0);
  assign drr_enable = init_done_i && !class_hold &&
                      (32'(pop_fifo_count) + 32'(pop_outstanding_q) < PopDepth);

  atr_sched_drr u_drr (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .enable_i      (drr_enable),
      .ready_i       (whl_ready_i),
      .quantum_i     (quantum_i),
      .charge_i      (charge_i),
      .charge_class_i(charge_class_i),
      .charge_bytes_i(charge_bytes_i),
      .pop_valid_o   (whl_pop_valid_o),
      .pop_class_o   (whl_pop_class_o)
  );

  // ASSERTIONS
  `ATR_ASSERT(PopQueueRoom_A, pop_live_i && (pop_fifo_valid || !take_pop) |-> pop_fifo_ready)

endmodule
