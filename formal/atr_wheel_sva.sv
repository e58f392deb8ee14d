// Node accounting and progress checks of the calendar wheel, bound into atr_wheel.
module atr_wheel_sva
  import atr_pkg::*;
#(
    parameter  int unsigned Flows         = 16,
    parameter  int unsigned ProgressBound = 0,  // 0 leaves the progress check out
    parameter  bit          CheckContract = 1'b0,  // assert the scheduler side rather than assume it
    localparam int unsigned FlowSlotWidth = $clog2(Flows),
    localparam int unsigned NodeCount     = 2 * Flows,
    localparam int unsigned NodeWidth     = $clog2(NodeCount),
    localparam int unsigned CountWidth    = NodeWidth + 2,
    localparam int unsigned WaitWidth     = 16
) (
    input logic                                clk_i,
    input logic                                rst_ni,
    input logic [              CycleWidth-1:0] now_i,
    input logic                                ins_valid_i,
    input logic                                ins_ready_o,
    input logic [           FlowSlotWidth-1:0] ins_slot_i,
    input logic [              CycleWidth-1:0] ins_due_i,
    input logic                                ins_resched_i,
    input logic [              NumClasses-1:0] ready_o,
    input logic                                pop_valid_i,
    input logic [              ClassWidth-1:0] pop_class_i,
    input logic                                pop_valid_o,
    input logic                                pop_live_o,
    input logic [           FlowSlotWidth-1:0] pop_slot_o,
    input logic [              CycleWidth-1:0] pop_due_o,
    input logic                                resched_refused_o,
    input logic                                init_done_o,
    // internal
    input logic [              NodeWidth:0]    free_count_i,  // nodes held by the free list
    input logic                                alloc_i,
    input logic [               NodeWidth-1:0] alloc_node_i,
    input logic [                       2:0]   free_push_i,  // pop, transfer drop, cascade drop
    input logic [                 2:0][NodeWidth-1:0] free_push_node_i
);

  // SLOT TRACKING
  // A slot is outstanding from an accepted insertion until a live pop returns it, and the
  // scheduler can insert it afresh in the cycle of that pop. A reschedule is settled one
  // cycle later, when a refusal would show.
  logic ins_fire, fresh_fire, resched_fire, resched_taken, live_pop;
  logic [Flows-1:0] outstanding_q;
  logic [CycleWidth-1:0] due_q[Flows];
  logic pend_q;
  logic [FlowSlotWidth-1:0] pend_slot_q;
  logic [CycleWidth-1:0] pend_due_q;

  assign ins_fire = ins_valid_i && ins_ready_o;
  assign fresh_fire = ins_fire && !ins_resched_i;
  assign resched_fire = ins_fire && ins_resched_i;
  assign resched_taken = pend_q && !resched_refused_o;
  assign live_pop = pop_valid_o && pop_live_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
      pend_q <= 1'b0;
    end else begin
      if (live_pop) begin
        outstanding_q[pop_slot_o] <= 1'b0;
      end
      if (fresh_fire) begin
        outstanding_q[ins_slot_i] <= 1'b1;
      end
      pend_q <= resched_fire;
    end
  end

  always_ff @(posedge clk_i) begin
    if (resched_taken) begin
      due_q[pend_slot_q] <= pend_due_q;
    end
    if (fresh_fire) begin
      due_q[ins_slot_i] <= ins_due_i;
    end
    pend_slot_q <= ins_slot_i;
    pend_due_q  <= ins_due_i;
  end

  // NODE ACCOUNTING
  // Nodes held by the wheel are counted from the ports, except the stale nodes that the
  // transfer and the cascade free on their own. A popped node leaves the free list count
  // one cycle before pop_valid_o shows it, and a reschedule takes its node one cycle before
  // it is settled, so both are corrected for in the pool sum.
  logic [CountWidth-1:0] held_q, stale_q, pool_sum;
  logic [NodeCount-1:0] busy_q;
  logic [1:0] stale_drops;
  logic push_distinct, alloc_fresh, push_busy;

  assign stale_drops = 2'(free_push_i[1]) + 2'(free_push_i[2]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q  <= '0;
      stale_q <= '0;
      busy_q  <= '0;
    end else begin
      held_q <= held_q + CountWidth'(fresh_fire) + CountWidth'(resched_taken)
                - CountWidth'(pop_valid_o) - CountWidth'(stale_drops);
      stale_q <= stale_q + CountWidth'(resched_taken) - CountWidth'(pop_valid_o && !pop_live_o)
                 - CountWidth'(stale_drops);
      for (int unsigned j = 0; j < 3; j++) begin
        if (free_push_i[j]) begin
          busy_q[free_push_node_i[j]] <= 1'b0;
        end
      end
      if (alloc_i) begin
        busy_q[alloc_node_i] <= 1'b1;
      end
    end
  end

  assign pool_sum = CountWidth'(free_count_i) + held_q - CountWidth'(pop_valid_o)
                    + CountWidth'(resched_taken);
  assign alloc_fresh = !alloc_i || !busy_q[alloc_node_i];
  always_comb begin
    push_busy = 1'b1;
    for (int unsigned j = 0; j < 3; j++) begin
      if (free_push_i[j] && !busy_q[free_push_node_i[j]]) begin
        push_busy = 1'b0;
      end
    end
  end
  assign push_distinct =
      !(free_push_i[0] && free_push_i[1] && free_push_node_i[0] == free_push_node_i[1]) &&
      !(free_push_i[0] && free_push_i[2] && free_push_node_i[0] == free_push_node_i[2]) &&
      !(free_push_i[1] && free_push_i[2] && free_push_node_i[1] == free_push_node_i[2]);

  // PROGRESS
  // Every outstanding slot whose due has come counts the cycles it waits for its live pop.
  logic [Flows-1:0] overdue;

  if (ProgressBound != 0) begin : gen_progress
    logic [WaitWidth-1:0] wait_q[Flows];
    logic [Flows-1:0] due_reached;

    always_comb begin
      for (int unsigned s = 0; s < Flows; s++) begin
        logic [CycleWidth-1:0] lag;
        lag = now_i - due_q[s];
        due_reached[s] = outstanding_q[s] && !lag[CycleWidth-1];
        overdue[s] = 32'(wait_q[s]) > ProgressBound;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        for (int unsigned s = 0; s < Flows; s++) begin
          wait_q[s] <= '0;
        end
      end else begin
        for (int unsigned s = 0; s < Flows; s++) begin
          if (!due_reached[s] || (resched_taken && pend_slot_q == FlowSlotWidth'(s)) ||
              (fresh_fire && ins_slot_i == FlowSlotWidth'(s))) begin
            wait_q[s] <= '0;
          end else if (wait_q[s] != '1) begin
            wait_q[s] <= wait_q[s] + 1'b1;
          end
        end
      end
    end
  end else begin : gen_no_progress
    assign overdue = '0;
  end

  // PROPERTIES
  // The contract of the scheduler side is assumed on the wheel alone and asserted when the
  // wheel runs with the scheduler. In simulation an assumption is checked like an assertion.
  logic live_pop_tracked, live_pop_due, refusal_of_resched, pool_kept, stale_kept;
  logic fresh_on_free_slot, resched_on_valid_slot, pop_when_ready;

  assign live_pop_tracked = outstanding_q[pop_slot_o];
  assign live_pop_due = pop_due_o == due_q[pop_slot_o];
  assign refusal_of_resched = pend_q;
  assign pool_kept = pool_sum == CountWidth'(NodeCount);
  assign stale_kept = !stale_q[CountWidth-1];
  assign fresh_on_free_slot = !outstanding_q[ins_slot_i] ||
                              (live_pop && pop_slot_o == ins_slot_i);
  assign resched_on_valid_slot = outstanding_q[ins_slot_i] &&
                                 !(live_pop && pop_slot_o == ins_slot_i);
  assign pop_when_ready = ready_o[pop_class_i];

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      if (CheckContract) begin
        FreshOnFreeSlot_A : assert (!fresh_fire || fresh_on_free_slot);
        ReschedOnValidSlot_A : assert (!resched_fire || resched_on_valid_slot);
        PopWhenReady_A : assert (!pop_valid_i || pop_when_ready);
      end else begin
        FreshOnFreeSlot_M : assume (!fresh_fire || fresh_on_free_slot);
        ReschedOnValidSlot_M : assume (!resched_fire || resched_on_valid_slot);
        PopWhenReady_M : assume (!pop_valid_i || pop_when_ready);
      end

      LivePopTracked_A : assert (!live_pop || live_pop_tracked);
      LivePopDue_A : assert (!live_pop || live_pop_due);
      RefusalOfResched_A : assert (!resched_refused_o || refusal_of_resched);
      PoolKept_A : assert (!init_done_o || pool_kept);
      StaleKept_A : assert (stale_kept);
      AllocFreeNode_A : assert (alloc_fresh);
      FreeBusyNode_A : assert (push_busy);
      FreeDistinct_A : assert (push_distinct);
      Progress_A : assert (overdue == '0);
    end
  end
`else
  default clocking @(posedge clk_i); endclocking
  default disable iff (!rst_ni);

  if (CheckContract) begin : gen_contract_assert
    FreshOnFreeSlot_A : assert property (fresh_fire |-> fresh_on_free_slot);
    ReschedOnValidSlot_A : assert property (resched_fire |-> resched_on_valid_slot);
    PopWhenReady_A : assert property (pop_valid_i |-> pop_when_ready);
  end else begin : gen_contract_assume
    FreshOnFreeSlot_M : assume property (fresh_fire |-> fresh_on_free_slot);
    ReschedOnValidSlot_M : assume property (resched_fire |-> resched_on_valid_slot);
    PopWhenReady_M : assume property (pop_valid_i |-> pop_when_ready);
  end

  LivePopTracked_A : assert property (live_pop |-> live_pop_tracked);
  LivePopDue_A : assert property (live_pop |-> live_pop_due);
  RefusalOfResched_A : assert property (resched_refused_o |-> $past(resched_fire));
  PoolKept_A : assert property (init_done_o |-> pool_kept);
  StaleKept_A : assert property (stale_kept);
  AllocFreeNode_A : assert property (alloc_i |-> !busy_q[alloc_node_i]);
  FreeBusyNode_A : assert property (|free_push_i |-> push_busy);
  FreeDistinct_A : assert property (|free_push_i |-> push_distinct);
  Progress_A : assert property (overdue == '0);
`endif

endmodule
