// Types local to the grant lane scheduler.
package atr_sched_pkg;

  import atr_pkg::*;

  // OP KINDS
  typedef enum logic [2:0] {
    SchedPop = 3'd0,  // head of a class ready list
    SchedWake = 3'd1,  // attention on an idle or blocked flow
    SchedResched = 3'd2,  // attention on a scheduled flow
    SchedCommand = 3'd3,
    SchedEvict = 3'd4,
    SchedInstall = 3'd5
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

  // SPILL OPS
  // Evicts and installs travel from the doorbell path to the grant lane in the command queue,
  // in order with the commands. The flow of every kind sits in the command's flow field.
  localparam int unsigned EvictEntryWidth = 3;

  typedef enum logic [1:0] {
    LaneCommand = 2'd0,
    LaneEvict   = 2'd1,
    LaneInstall = 2'd2
  } lane_op_e;

  typedef struct packed {
    lane_op_e                   kind;
    logic [EvictEntryWidth-1:0] entry;  // write-back entry of an evict
    logic [GenWidth-1:0]        gen;    // DOORBELL_GEN as the evict found it
    logic [PosWidth-1:0]        count;  // DOORBELL_COUNT as the evict found it
  } spill_op_t;

  // Doorbell entries of an install, from the record header, and the held doorbell count
  typedef struct packed {
    logic [FlowIdWidth-1:0] flow;
    logic [GenWidth-1:0]          gen;
    logic [PosWidth-1:0]          count;
    logic                         held_valid;
    logic [GenWidth-1:0]          held_gen;
    logic [PosWidth-1:0]          held_count;
  } db_install_t;

  // LIMITS
  localparam int unsigned QuantumLog2Min = 8;
  localparam int unsigned QuantumLog2Max = 16;
  localparam int unsigned DeficitWidth = QuantumWidth + 6;
  localparam logic signed [DeficitWidth-1:0] DeficitFloor =
      $signed({1'b1, {(DeficitWidth - 1) {1'b0}}});

  // PATH CHOICE
  // Effective weights are (w + 1) << score, 1 to 128, and their sum over eight paths is at
  // most 1,024.
  localparam int unsigned CreditWidth = 12;
  localparam int unsigned ShareWidth = 8;
  localparam int unsigned ShareSumWidth = ShareWidth + 3;
  localparam logic [CreditWidth-1:0] CreditMax = {1'b0, {(CreditWidth - 1) {1'b1}}};
  localparam logic [CreditWidth-1:0] CreditMin = {1'b1, {(CreditWidth - 1) {1'b0}}};

  // Path-choice row of a flow as a spill record keeps it, for every path of the largest build
  typedef struct packed {
    logic [MaxPaths-1:0][ProbeSeqWidth-1:0] sent;
    logic [MaxPaths-1:0][CreditWidth-1:0]   credit;
  } choice_record_t;

  // Grant-lane state of a flow as an install restores it
  typedef struct packed {
    choice_record_t          choice;
    granted_t [MaxPaths-1:0] granted;
    pace_flow_t              pace;
  } sched_restore_t;

  function automatic logic [ShareWidth-1:0] path_share(logic [WeightWidth-1:0] weight,
                                                       logic [ScoreWidth-1:0] score);
    return ShareWidth'(ShareWidth'(weight) + 1'b1) << score;
  endfunction

  // Credits saturate at the ends of their signed range.
  function automatic logic [CreditWidth-1:0] credit_add(logic [CreditWidth-1:0] credit,
                                                        logic [ShareWidth-1:0] share);
    logic signed [CreditWidth:0] sum;
    sum = $signed({credit[CreditWidth-1], credit}) + $signed((CreditWidth + 1)'(share));
    if (sum > $signed((CreditWidth + 1)'(CreditMax))) begin
      return CreditMax;
    end
    return sum[CreditWidth-1:0];
  endfunction

  function automatic logic [CreditWidth-1:0] credit_sub(logic [CreditWidth-1:0] credit,
                                                        logic [ShareSumWidth-1:0] total);
    logic signed [CreditWidth:0] diff;
    diff = $signed({credit[CreditWidth-1], credit}) - $signed((CreditWidth + 1)'(total));
    if (diff < $signed({CreditMin[CreditWidth-1], CreditMin})) begin
      return CreditMin;
    end
    return diff[CreditWidth-1:0];
  endfunction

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
