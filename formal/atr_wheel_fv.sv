// Formal harness of the calendar wheel with a free-running clock count and a free inserter.
module atr_wheel_fv
  import atr_pkg::*;
#(
    parameter  int unsigned Flows         = 16,
    parameter  int unsigned FineSlots     = 8,
    parameter  int unsigned CoarseSlots   = 8,
    parameter  bit          PopEveryCycle = 1'b0,
    parameter  int unsigned ProgressBound = 0,
    parameter  int unsigned DueReach      = 0,  // window of ins_due_i from now_i - 8, 0 for none
    parameter  int unsigned MaxInserts    = 0,  // 0 leaves the number of insertions free
    localparam int unsigned FlowSlotWidth = $clog2(Flows),
    localparam int unsigned NodeWidth     = $clog2(2 * Flows)
) (
    input logic                     clk_i,
    input logic                     ins_valid_i,
    input logic [FlowSlotWidth-1:0] ins_slot_i,
    input logic [   CycleWidth-1:0] ins_due_i,
    input logic [   ClassWidth-1:0] ins_class_i,
    input logic                     ins_resched_i,
    input logic                     pop_valid_i,
    input logic [   ClassWidth-1:0] pop_class_i
);

  // RESET AND TIME
  // The count starts anywhere, so wrap-around is reached within the proof depth.
  logic first_q = 1'b1;
  logic rst_n;
  logic [CycleWidth-1:0] now_q;
  logic ins_ready, pop_valid_o, pop_live_o, resched_refused, init_done;
  logic [FlowSlotWidth-1:0] pop_slot;
  logic [CycleWidth-1:0] pop_due;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
    now_q   <= now_q + 1'b1;
  end
  assign rst_n = !first_q;

  // DUE RANGE
  logic [CycleWidth-1:0] due_ahead;
  assign due_ahead = ins_due_i - now_q + CycleWidth'(SlotCycles);

  // INSERTION COUNT
  logic [7:0] inserts_q;

  always_ff @(posedge clk_i) begin
    if (first_q) begin
      inserts_q <= '0;
    end else if (ins_valid_i && ins_ready && inserts_q != '1) begin
      inserts_q <= inserts_q + 1'b1;
    end
  end

  always_comb begin
    if (DueReach != 0) begin
      DueNear_M : assume (due_ahead <= CycleWidth'(DueReach));
    end
    if (MaxInserts != 0) begin
      InsertCount_M : assume (!ins_valid_i || 32'(inserts_q) < MaxInserts);
    end
  end

  // POPS
  // With PopEveryCycle the environment pops a ready class in every cycle, taking the
  // classes in turn.
  logic [NumClasses-1:0] ready;
  logic pop_valid;
  logic [ClassWidth-1:0] pop_class, turn_q;

  if (PopEveryCycle) begin : gen_pop_all
    always_comb begin
      pop_class = turn_q;
      for (int unsigned k = NumClasses; k > 0; k--) begin
        if (ready[ClassWidth'(turn_q + ClassWidth'(k - 1))]) begin
          pop_class = ClassWidth'(turn_q + ClassWidth'(k - 1));
        end
      end
    end
    assign pop_valid = |ready;
  end else begin : gen_pop_free
    assign pop_class = pop_class_i;
    assign pop_valid = pop_valid_i;
  end

  always_ff @(posedge clk_i) begin
    if (first_q) begin
      turn_q <= '0;
    end else if (pop_valid) begin
      turn_q <= pop_class + 1'b1;
    end
  end

  // UNIT

  atr_wheel #(
      .Flows      (Flows),
      .FineSlots  (FineSlots),
      .CoarseSlots(CoarseSlots)
  ) u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .now_i            (now_q),
      .ins_valid_i      (ins_valid_i),
      .ins_ready_o      (ins_ready),
      .ins_slot_i       (ins_slot_i),
      .ins_due_i        (ins_due_i),
      .ins_class_i      (ins_class_i),
      .ins_resched_i    (ins_resched_i),
      .ready_o          (ready),
      .pop_valid_i      (pop_valid),
      .pop_class_i      (pop_class),
      .pop_valid_o      (pop_valid_o),
      .pop_live_o       (pop_live_o),
      .pop_slot_o       (pop_slot),
      .pop_due_o        (pop_due),
      .resched_refused_o(resched_refused),
      .init_done_o      (init_done)
  );

  // CHECKS
  logic [NodeWidth:0] free_count;
  assign free_count = (NodeWidth + 1)'(u_dut.u_free.ram_count_q) +
                      (NodeWidth + 1)'(u_dut.u_free.out_count_q) +
                      (NodeWidth + 1)'(u_dut.u_free.inflight_q);

  atr_wheel_sva #(
      .Flows        (Flows),
      .ProgressBound(ProgressBound)
  ) u_sva (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .now_i            (now_q),
      .ins_valid_i      (ins_valid_i),
      .ins_ready_o      (ins_ready),
      .ins_slot_i       (ins_slot_i),
      .ins_due_i        (ins_due_i),
      .ins_resched_i    (ins_resched_i),
      .ready_o          (ready),
      .pop_valid_i      (pop_valid),
      .pop_class_i      (pop_class),
      .pop_valid_o      (pop_valid_o),
      .pop_live_o       (pop_live_o),
      .pop_slot_o       (pop_slot),
      .pop_due_o        (pop_due),
      .resched_refused_o(resched_refused),
      .init_done_o      (init_done),
      .free_count_i     (free_count),
      .alloc_i          (u_dut.ins_take),
      .alloc_node_i     (u_dut.free_node),
      .free_push_i      (u_dut.free_push),
      .free_push_node_i (u_dut.free_push_node)
  );

endmodule
