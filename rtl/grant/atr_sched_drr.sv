// Deficit round robin over the wheel's class ready lists.
`include "atr_assert.svh"

module atr_sched_drr
  import atr_pkg::*;
  import atr_sched_pkg::*;
(
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     enable_i,        // pop credit and no hold
    input  logic [ NumClasses-1:0]                   ready_i,
    input  logic [ NumClasses-1:0][QuantumWidth-1:0] quantum_i,
    input  logic                                     charge_i,
    input  logic [ ClassWidth-1:0]                   charge_class_i,
    input  logic [BudgetWidth-1:0]                   charge_bytes_i,
    output logic                                     pop_valid_o,
    output logic [ ClassWidth-1:0]                   pop_class_o
);

  logic signed [DeficitWidth-1:0] deficit_q[NumClasses];
  logic signed [DeficitWidth-1:0] deficit_d[NumClasses];
  logic [ClassWidth-1:0] current_q;
  logic [ClassWidth-1:0] current_d;
  logic [NumClasses-1:0] credit_q;  // deficit above 0
  logic [NumClasses-1:0] from_current_q;  // classes at or after the current one
  logic [NumClasses-1:0] past_current_q;  // classes after the current one
  logic [NumClasses-1:0] eligible;
  logic [ClassWidth-1:0] next_class;
  logic [ClassWidth-1:0] refill_class;
  logic next_any;
  logic ready_any;
  logic refill;

  // ELIGIBLE CLASSES
  always_comb begin
    for (int unsigned c = 0; c < NumClasses; c++) begin
      eligible[c] = ready_i[c] && credit_q[c];
    end
  end

  // NEXT CLASS IN ROUND-ROBIN ORDER
  // The ready bits arrive late, so the rotation is done with masks registered from the
  // current class, and two priority encoders run side by side instead of a rotate and add.
  function automatic logic [ClassWidth-1:0] lowest(logic [NumClasses-1:0] bits);
    logic [ClassWidth-1:0] index;
    index = '0;
    for (int unsigned c = NumClasses; c > 0; c--) begin
      if (bits[c-1]) begin
        index = ClassWidth'(c - 1);
      end
    end
    return index;
  endfunction

  function automatic logic [ClassWidth:0] first_from(logic [NumClasses-1:0] bits,
                                                     logic [NumClasses-1:0] from);
    logic [NumClasses-1:0] upper;
    upper = bits & from;
    return {|bits, (|upper) ? lowest(upper) : lowest(bits)};
  endfunction

  assign {next_any, next_class} = first_from(eligible, from_current_q);
  assign {ready_any, refill_class} = first_from(ready_i, past_current_q);

  // CHOICE
  // A class keeps the turn while it is ready and in credit. When no ready class has credit,
  // every ready class is refilled by its quantum and the next ready class pops in the same
  // cycle, even if its refilled deficit is still not positive.
  always_comb begin
    pop_valid_o = 1'b0;
    pop_class_o = current_q;
    current_d   = current_q;
    refill      = 1'b0;
    if (enable_i) begin
      if (eligible[current_q]) begin
        pop_valid_o = 1'b1;
      end else if (next_any) begin
        pop_valid_o = 1'b1;
        pop_class_o = next_class;
        current_d   = next_class;
      end else if (ready_any) begin
        refill      = 1'b1;
        pop_valid_o = 1'b1;
        pop_class_o = refill_class;
        current_d   = refill_class;
      end
    end
  end

  // DEFICITS
  // A class that is not ready at a refill drops its credit, so an idle class hoards nothing.
  // Charges arrive several cycles after the pop and may leave a deficit negative, which is
  // carried into the next round.
  // Wakes are charged too, though class choice never picked them, so a class whose flows are
  // woken together has no lower bound on its deficit. A charge therefore saturates at the most
  // negative value instead of wrapping to a large credit.
  always_comb begin
    for (int unsigned c = 0; c < NumClasses; c++) begin
      logic signed [DeficitWidth-1:0] base;
      logic signed [DeficitWidth-1:0] quantum;
      logic signed [DeficitWidth:0] charged;

      quantum = (quantum_i[c] == '0) ? DeficitWidth'(1) : $signed(DeficitWidth'(quantum_i[c]));
      base = deficit_q[c];
      if (refill) begin
        base = ready_i[c] ? deficit_q[c] + quantum : DeficitWidth'(0);
      end
      charged = $signed({base[DeficitWidth-1], base});
      if (charge_i && charge_class_i == ClassWidth'(c)) begin
        charged = charged - $signed((DeficitWidth + 1)'(charge_bytes_i));
      end
      if (charged[DeficitWidth] != charged[DeficitWidth-1]) begin
        deficit_d[c] = DeficitFloor;
      end else begin
        deficit_d[c] = $signed(charged[DeficitWidth-1:0]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      current_q <= '0;
      credit_q <= '0;
      from_current_q <= '1;
      past_current_q <= '1 << 1;
      for (int unsigned c = 0; c < NumClasses; c++) begin
        deficit_q[c] <= '0;
      end
    end else begin
      current_q <= current_d;
      from_current_q <= '1 << current_d;
      past_current_q <= '1 << (32'(current_d) + 1);
      for (int unsigned c = 0; c < NumClasses; c++) begin
        deficit_q[c] <= deficit_d[c];
        credit_q[c]  <= deficit_d[c] > 0;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [NumClasses-1:0] positive;
  logic [NumClasses-1:0] bounded;

  always_comb begin
    for (int unsigned c = 0; c < NumClasses; c++) begin
      positive[c] = deficit_q[c] > 0;
      bounded[c]  = deficit_q[c] < $signed(DeficitWidth'(2 ** QuantumWidth));
    end
  end
`endif

  `ATR_ASSERT(PopReady_A, pop_valid_o |-> ready_i[pop_class_o])
  `ATR_ASSERT(CreditMatchesDeficit_A, credit_q == positive)
  `ATR_ASSERT(MasksMatchCurrent_A, from_current_q == NumClasses'('1 << current_q))
  `ATR_ASSERT(DeficitBounded_A, &bounded)

endmodule
