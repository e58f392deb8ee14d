// Types local to the grant lane scheduler.
package atr_sched_pkg;

  import atr_pkg::*;

  // OP KINDS
  typedef enum logic [1:0] {
    SchedPop = 2'd0,  // head of a class ready list
    SchedWake = 2'd1,  // attention on an idle or blocked flow
    SchedResched = 2'd2,  // attention on a scheduled flow
    SchedCommand = 2'd3
  } sched_op_e;

  // PACE FLOW FIELDS
  // Per-path granted bytes and start times sit beside these in the PACE word, sized by Paths.
  typedef struct packed {
    logic                         live;
    logic [FlowIdWidth-1:0] flow;
    logic [GenWidth-1:0]          gen;
    logic [ProfileWidth-1:0]      profile;
    logic [ClassWidth-1:0]        class_id;
    logic [3:0]                   npaths;
    logic [PosWidth-1:0]          granted;      // Gf
    logic [VtimeWidth-1:0]        vtime;
    logic [VtimeWidth-1:0]        last_start;
    logic [BudgetWidth-1:0]       last_budget;
  } pace_flow_t;

  // LIMITS
  localparam int unsigned QuantumLog2Min = 8;
  localparam int unsigned QuantumLog2Max = 16;
  localparam int unsigned DeficitWidth = QuantumWidth + 6;

  function automatic logic [4:0] quantum_log2_eff(logic [4:0] raw);
    if (raw < 5'(QuantumLog2Min)) begin
      return 5'(QuantumLog2Min);
    end else if (raw > 5'(QuantumLog2Max)) begin
      return 5'(QuantumLog2Max);
    end
    return raw;
  endfunction

  // PACE BANK
  // The bank is the XOR of every 2-bit field of the slot, so slots that share their low bits
  // (a class taken from the flow ID, for example) still spread over the banks. The row is the
  // slot without its low two bits, which keeps the mapping one to one.
  function automatic logic [1:0] pace_bank(logic [FlowIdWidth-1:0] slot);
    logic [1:0] bank;
    bank = '0;
    for (int unsigned k = 0; k < FlowIdWidth / 2; k++) begin
      bank ^= slot[2*k+:2];
    end
    return bank;
  endfunction

endpackage
