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
  logic [NumClasses-1:0] eligible;
  logic [ClassWidth-1:0] next_class;
  logic [ClassWidth-1:0] refill_class;
  logic next_any;
  logic ready_any;
  logic refill;

  // ELIGIBLE CLASSES
  always_comb begin
    for (int unsigned c = 0; c < NumClasses; c++) begin
      eligible[c] = ready_i[c] && (deficit_q[c] > 0);
    end
  end

  // NEXT CLASS AFTER THE CURRENT ONE
  function automatic logic [ClassWidth:0] next_after(logic [NumClasses-1:0] bits,
                                                     logic [ClassWidth-1:0] current);
    logic [NumClasses-1:0] rotated;
    logic [ClassWidth-1:0] offset;
    rotated = (bits >> current) | (bits << (NumClasses - 32'(current)));
    offset  = '0;
    for (int unsigned c = NumClasses; c > 0; c--) begin
      if (rotated[c-1]) begin
        offset = ClassWidth'(c - 1);
      end
    end
    return {|bits, current + offset};
  endfunction

  assign {next_any, next_class} = next_after(eligible, current_q);
  assign {ready_any, refill_class} = next_after(ready_i, current_q + 1'b1);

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
  always_comb begin
    for (int unsigned c = 0; c < NumClasses; c++) begin
      logic signed [DeficitWidth-1:0] base;
      logic signed [DeficitWidth-1:0] quantum;

      quantum = (quantum_i[c] == '0) ? DeficitWidth'(1) : $signed(DeficitWidth'(quantum_i[c]));
      base = deficit_q[c];
      if (refill) begin
        base = ready_i[c] ? deficit_q[c] + quantum : DeficitWidth'(0);
      end
      if (charge_i && charge_class_i == ClassWidth'(c)) begin
        base = base - $signed(DeficitWidth'(charge_bytes_i));
      end
      deficit_d[c] = base;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      current_q <= '0;
      for (int unsigned c = 0; c < NumClasses; c++) begin
        deficit_q[c] <= '0;
      end
    end else begin
      current_q <= current_d;
      for (int unsigned c = 0; c < NumClasses; c++) begin
        deficit_q[c] <= deficit_d[c];
      end
    end
  end

  // ASSERTIONS
  `ATR_ASSERT(PopReady_A, pop_valid_o |-> ready_i[pop_class_o])
  `ATR_ASSERT(DeficitBounded_A, deficit_q[current_q] > -(2 ** (DeficitWidth - 2)))

endmodule
