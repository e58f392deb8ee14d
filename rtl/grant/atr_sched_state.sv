// Run-state flops and the attention bitmap of every flow slot.
`include "atr_assert.svh"

module atr_sched_state
  import atr_pkg::*;
#(
    parameter int unsigned Flows = 4096,
    localparam int unsigned FlowSlotWidth = $clog2(Flows)
) (
    input logic clk_i,
    input logic rst_ni,
    // lookups, same cycle
    input logic [FlowSlotWidth-1:0] rs_slot_i[2],
    output run_state_e rs_state_o[2],
    input logic [FlowSlotWidth-1:0] look_slot_i[2],
    output run_state_e look_state_o[2],
    output logic look_attn_o[2],
    // run-state writes
    input logic pop_busy_i,  // live node popped
    input logic [FlowSlotWidth-1:0] pop_slot_i,
    input logic pop_held_i,  // the popped slot is held by a touch op
    input logic issue_busy_i,  // attention or command issued
    input logic [FlowSlotWidth-1:0] issue_slot_i,
    input logic retire_i,
    input logic [FlowSlotWidth-1:0] retire_slot_i,
    input run_state_e retire_state_i,
    // attention
    input logic [1:0] atn_valid_i,
    input logic [FlowSlotWidth-1:0] atn_slot_i[2],
    input logic own_set_i,
    input logic [FlowSlotWidth-1:0] own_set_slot_i,
    input logic clear_issue_i,
    input logic clear_decide_i,
    input logic [FlowSlotWidth-1:0] clear_decide_slot_i,
    input logic clear_retire_i,  // retire_slot_i, the op leaves it scheduled
    input logic scan_i,
    input logic served_i,  // pointer moves past served_slot_i
    input logic [FlowSlotWidth-1:0] served_slot_i,
    output logic found_o,
    output logic [FlowSlotWidth-1:0] found_slot_o,
    // kept reschedules
    input logic kept_set_i,  // refused, also sets attention
    input logic kept_clear_i,  // taken by the wheel
    input logic [FlowSlotWidth-1:0] kept_slot_i,
    input logic retry_hold_i,  // kept slots hidden from the scan
    input logic retry_issue_i,  // a retry issued for issue_slot_i
    output logic found_kept_o,  // of look_slot_i[1]
    output logic found_retry_o,  // look_slot_i[1] is the next retry, wait over
    output logic any_kept_o
);

  localparam int unsigned DoorbellPort = 1;  // attention port 0 is the event lane

  run_state_e [        Flows-1:0] state_q;
  logic       [        Flows-1:0] attn_q;
  logic       [        Flows-1:0] kept_q;
  logic       [FlowSlotWidth-1:0] pointer_q;
  logic                           scan_valid;

  // LOOKUPS
  for (genvar k = 0; k < 2; k++) begin : gen_lookup
    assign rs_state_o[k]   = state_q[rs_slot_i[k]];
    assign look_state_o[k] = state_q[look_slot_i[k]];
    assign look_attn_o[k]  = attn_q[look_slot_i[k]];
  end

  // RUN STATE
  // A retire and a pop of the same slot never meet, because the node is inserted at retire.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '{default: RunIdle};
    end else begin
      if (retire_i) begin
        state_q[retire_slot_i] <= retire_state_i;
      end
      if (issue_busy_i) begin
        state_q[issue_slot_i] <= RunPipeline;
      end
      if (pop_busy_i) begin
        state_q[pop_slot_i] <= RunPipeline;
      end
    end
  end

  // ATTENTION BITMAP
  // Clears at issue and in S4 win over sets of the same slot in one cycle, because the op that
  // clears has already taken that set into account through its own compare. The clear at retire
  // wins only over a doorbell, which needs nothing but the pop of the node the op leaves. An
  // event-lane set in that cycle stays, because a probe request or a gap fall must reach a flow
  // that waits in the wheel.
  logic [Flows-1:0] attn_d;

  always_comb begin
    attn_d = attn_q;
    if (clear_retire_i) begin
      attn_d[retire_slot_i] = 1'b0;
    end
    for (int unsigned k = 0; k < 2; k++) begin
      if (atn_valid_i[k] && !(k == DoorbellPort && clear_retire_i &&
                              atn_slot_i[k] == retire_slot_i)) begin
        attn_d[atn_slot_i[k]] = 1'b1;
      end
    end
    if (own_set_i) begin
      attn_d[own_set_slot_i] = 1'b1;
    end
    if (clear_issue_i) begin
      attn_d[issue_slot_i] = 1'b0;
    end
    if (clear_decide_i) begin
      attn_d[clear_decide_slot_i] = 1'b0;
    end
    // A refusal's set goes last, because no op in flight has seen it.
    if (kept_set_i) begin
      attn_d[kept_slot_i] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      attn_q <= '0;
    end else begin
      attn_q <= attn_d;
    end
  end

  // KEPT RESCHEDULES
  // A slot whose reschedule the wheel refused keeps that reschedule until the wheel takes a
  // retry or the node pops. The refusal comes a cycle after the reschedule left, when no pop
  // can be in flight, so it never meets a pop of its slot.
  localparam int unsigned GroupWidth = (Flows < 64) ? Flows : 64;
  localparam int unsigned Groups = Flows / GroupWidth;

  logic [ Flows-1:0] kept_d;
  logic [Groups-1:0] kept_group_d;
  logic [Groups-1:0] kept_group_q;

  always_comb begin
    kept_d = kept_q;
    if (kept_set_i) begin
      kept_d[kept_slot_i] = 1'b1;
    end
    if (kept_clear_i) begin
      kept_d[kept_slot_i] = 1'b0;
    end
    if (pop_busy_i) begin
      kept_d[pop_slot_i] = 1'b0;
    end
  end

  // The OR over every slot is split at the flops, one group of 64 slots a bit, so that it
  // stays off the paths that read it. The group bits follow the kept bits in the same cycle.
  for (genvar g = 0; g < Groups; g++) begin : gen_kept_group
    assign kept_group_d[g] = |kept_d[g*GroupWidth+:GroupWidth];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kept_q       <= '0;
      kept_group_q <= '0;
    end else begin
      kept_q       <= kept_d;
      kept_group_q <= kept_group_d;
    end
  end

  assign found_kept_o = kept_q[look_slot_i[1]];
  assign any_kept_o   = |kept_group_q;

  // RETRY ORDER
  // Kept slots are retried in slot order from one past the last retry, and only a retry moves
  // that point. The target is three cycles old, and a slot kept meanwhile ahead of it takes
  // over as the target when the scan sees it.
  logic [FlowSlotWidth-1:0] retry_pointer_q;
  logic                     target_valid;
  logic                     target_found;
  logic [FlowSlotWidth-1:0] target_slot;
  logic                     target_open;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retry_pointer_q <= '0;
    end else if (retry_issue_i) begin
      retry_pointer_q <= (32'(issue_slot_i) == Flows - 1) ? '0 : issue_slot_i + 1'b1;
    end
  end

  atr_ffs_rot #(
      .WIDTH(Flows)
  ) u_retry_scan (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .bits_i (kept_q),
      .valid_i(scan_i),
      .ptr_i  (retry_pointer_q),
      .valid_o(target_valid),
      .found_o(target_found),
      .index_o(target_slot)
  );

  assign target_open   = target_valid && target_found && !retry_hold_i;
  assign found_retry_o = target_open && look_slot_i[1] == target_slot;

  // SERVER
  // The scan does not see the bits of kept slots. Once the retry wait is over it sees the bit of
  // the retry target alone, so the retry goes ahead of every other attention bit wherever the
  // server's pointer stands. A retry does not move that pointer.
  //
  // After each retry the scan's own candidate has one turn first, so a drain of many kept slots
  // lets one other attention op through per retry. The turn ends when that op issues, or when
  // the scan finds nothing in a result that is at least ScanCycles old.
  localparam int unsigned ScanCycles = 3;

  logic [Flows-1:0] target_mask;
  logic [Flows-1:0] scan_bits;
  logic             scan_turn_q;  // the scan's candidate goes before the next retry
  logic [      1:0] turn_age_q;

  always_comb begin
    target_mask = '0;
    target_mask[target_slot] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_turn_q <= 1'b0;
      turn_age_q  <= '0;
    end else if (retry_issue_i) begin
      scan_turn_q <= 1'b1;
      turn_age_q  <= '0;
    end else if (served_i ||
                 (scan_turn_q && 32'(turn_age_q) == ScanCycles && scan_valid && !found_o)) begin
      scan_turn_q <= 1'b0;
    end else if (scan_turn_q && 32'(turn_age_q) != ScanCycles) begin
      turn_age_q <= turn_age_q + 1'b1;
    end
  end

  assign scan_bits = attn_q & ((target_open && !scan_turn_q) ? target_mask : ~kept_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pointer_q <= '0;
    end else if (served_i) begin
      pointer_q <= (32'(served_slot_i) == Flows - 1) ? '0 : served_slot_i + 1'b1;
    end
  end

  atr_ffs_rot #(
      .WIDTH(Flows)
  ) u_scan (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .bits_i (scan_bits),
      .valid_i(scan_i),
      .ptr_i  (pointer_q),
      .valid_o(scan_valid),
      .found_o(found_o),
      .index_o(found_slot_o)
  );

  // ASSERTIONS
  `ATR_ASSERT(PopOfScheduled_A, pop_busy_i |-> state_q[pop_slot_i] == RunScheduled || pop_held_i)
  `ATR_ASSERT(IssueNotBusy_A, issue_busy_i |-> state_q[issue_slot_i] != RunPipeline)
  `ATR_ASSERT(RetireFromPipeline_A, retire_i |-> state_q[retire_slot_i] == RunPipeline)
  `ATR_ASSERT(RetireNotPipeline_A, retire_i |-> retire_state_i != RunPipeline)
  `ATR_ASSERT(ScanLatency_A, found_o |-> scan_valid)
  `ATR_ASSERT(ClearAtRetire_A, clear_retire_i |-> retire_i && retire_state_i == RunScheduled)
  `ATR_ASSERT(KeptNotPopped_A, !(kept_set_i && pop_busy_i && kept_slot_i == pop_slot_i))
  `ATR_ASSERT(KeptOfScheduled_A, kept_set_i |-> state_q[kept_slot_i] == RunScheduled)
  `ATR_ASSERT(OwnSetKept_A, !(own_set_i && clear_retire_i && own_set_slot_i == retire_slot_i))
  `ATR_ASSERT(RetryOfKept_A, retry_issue_i |-> issue_busy_i && kept_q[issue_slot_i])
  `ATR_ASSERT(KeptGroups_A, (|kept_group_q) == (|kept_q))

endmodule
