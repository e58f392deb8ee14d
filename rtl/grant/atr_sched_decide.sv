// Decision stages S1 to S4 of the grant lane scheduler, registered into retire.
`include "atr_assert.svh"

module atr_sched_decide
  import atr_pkg::*;
  import atr_sched_pkg::*;
#(
    parameter int unsigned Flows = 4096,
    parameter int unsigned Paths = 1,
    parameter bit PathEn = 1'b0,
    parameter type pace_t = logic,
    parameter type op_t = logic,
    parameter type result_t = logic,
    localparam int unsigned FlowSlotWidth = $clog2(Flows)
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic           [   CycleWidth-1:0] now_i,
    input  logic           [              1:0] atn_valid_i,
    input  logic           [FlowSlotWidth-1:0] atn_slot_i [          2],
    // ops in S1 to S5
    input  logic                               s1_valid_i,
    input  logic                               s2_valid_i,
    input  logic                               s3_valid_i,
    input  logic                               s4_valid_i,
    input  logic                               s5_valid_i,
    // The ops travel whole, the early stages read only a few of their fields, and the evict's
    // doorbell entries go round the decision.
    /* verilator lint_off UNUSEDSIGNAL */
    input  op_t                                s1_op_i,
    input  op_t                                s2_op_i,
    input  op_t                                s3_op_i,
    input  op_t                                s4_op_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // table reads, S1
    input  pace_t                              pace_i,
    input  logic           [     PosWidth-1:0] dc_rdata_i,
    // table reads, S2
    // Weights, scores and probe requests are read only with the path unit, and weights and
    // scores only for the paths of the build.
    /* verilator lint_off UNUSEDSIGNAL */
    input  param_flow_t                        pf_rdata_i,
    input  param_path_t                        pp_rdata_i [      Paths],
    /* verilator lint_on UNUSEDSIGNAL */
    input  profile_t                           profile_i  [NumProfiles],
    // Only the paths of the build are restored.
    /* verilator lint_off UNUSEDSIGNAL */
    input  sched_restore_t                     restore_i,                 // held until S5
    /* verilator lint_on UNUSEDSIGNAL */
    output result_t                            result_o,                  // S5
    output logic                               touch_far_o                // S3 or S4
);

  localparam int unsigned PathIdxWidth = (Paths > 1) ? $clog2(Paths) : 1;
  localparam int unsigned ProductWidth = GapWidth + 16;
  localparam int unsigned DueLsb = FracWidth;
  localparam int unsigned LowWidth = VtimeWidth / 2;  // v + budget x gap, first half in S3
  localparam int unsigned HighWidth = VtimeWidth - LowWidth;
  localparam int unsigned ExcessWidth = PosWidth + 3;  // G - C - W - MTU, exact
  localparam logic [ExcessWidth-1:0] Wrap = ExcessWidth'(1) << PosWidth;
  localparam int unsigned TouchLeadCycles = 8;
  // budget x gap is below 2^24 cycles, so v is never this far ahead of now. A v farther ahead
  // is left from before now wrapped and counts as behind.
  localparam int unsigned LeadLimitLog2 = 25;

  // TYPES
  typedef struct packed {
    logic [Paths-1:0]        pick;           // one-hot data path
    logic                    probe;
    logic                    probe_more;
    logic [PathIdxWidth-1:0] probe_path;
    logic [EntropyWidth-1:0] probe_entropy;
  } path_budget_t;

  typedef struct packed {
    pace_t                   pace;
    logic [Paths-1:0]        enabled;  // path below npaths
    logic [ProfileWidth-1:0] profile;
    logic [PosWidth-1:0]     backlog;
    logic [CycleWidth-1:0]   vdiff;    // v - now, integer parts
    logic                    early;    // a pop, or a wake with backlog, that comes before v
    logic                    ahead;    // v more than TouchLeadCycles ahead
    logic                    stale;    // v 2^LeadLimitLog2 or more ahead
  } read_t;

  typedef struct packed {
    pace_t                              pace;
    logic [GapWidth-1:0]                gap;
    logic [Paths-1:0][EntropyWidth-1:0] entropy;
    logic [Paths-1:0]                   open;
    logic [Paths-1:0]                   empty;
    logic [4:0]                         quantum_log2;
    logic                               big;           // backlog at least one quantum
    logic                               zero;
    logic [PosWidth-1:0]                backlog;
    logic                               shift;
    logic [4:0]                         shift_amount;
    logic [CycleWidth-1:0]              floor;
    logic [CycleWidth-1:0]              floor_diff;    // v - floor, integer parts
    logic                               early;
    logic                               ahead;
    logic                               stale;
  } gate_t;

  typedef struct packed {
    pace_t                   pace;
    logic [EntropyWidth-1:0] entropy;
    logic [PosWidth-1:0]     backlog;
    logic [Paths-1:0]        open;
    logic                    any_open;
    logic                    empty;
    logic [PathIdxWidth-1:0] path;
    logic                    zero;
    logic                    early;
    logic                    ahead;
    logic [BudgetWidth-1:0]  budget;
    logic [VtimeWidth-1:0]   start;
    logic [LowWidth-1:0]     vtime_low;   // v + budget x gap, low half done
    logic                    carry_low;
    logic [HighWidth-1:0]    sum_high;    // high half still in carry-save form
    logic [HighWidth-1:0]    carry_high;
    path_budget_t            paths;
  } budget_t;

  // STAGE REGISTERS
  read_t   s1_read;
  gate_t   s2_gate;
  budget_t s3_budget;
  result_t s4_result;
  read_t   s2_read_q;
  gate_t   s3_gate_q;
  budget_t s4_budget_q;
  result_t s5_result_q;

  always_ff @(posedge clk_i) begin
    s2_read_q   <= s1_read;
    s3_gate_q   <= s2_gate;
    s4_budget_q <= s3_budget;
    s5_result_q <= s4_result;
  end

  assign result_o = s5_result_q;

  // PATH CHOICE
  // The path unit keeps the choice rows. Without it every grant takes path 0 and no probe is
  // sent.
  logic           [       Paths-1:0] s3_pick;
  logic                              s3_probe;
  logic                              s3_probe_more;
  logic           [PathIdxWidth-1:0] s3_probe_path;
  logic                              s4_choice_grant;
  logic                              s4_choice_clear;
  logic                              s4_choice_restore;
  logic                              probe_grant;
  choice_record_t                    s4_choice_row;

  if (PathEn) begin : gen_choose
    atr_path_choose #(
        .Flows(Flows),
        .Paths(Paths)
    ) u_choose (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .s1_valid_i     (s1_valid_i),
        .s1_slot_i      (s1_op_i.slot),
        .pf_rdata_i     (pf_rdata_i),
        .pp_rdata_i     (pp_rdata_i),
        .s3_open_i      (s3_gate_q.open),
        .s3_pick_o      (s3_pick),
        .s3_probe_o     (s3_probe),
        .s3_probe_more_o(s3_probe_more),
        .s3_probe_path_o(s3_probe_path),
        .s4_valid_i     (s4_valid_i),
        .s4_slot_i      (s4_op_i.slot),
        .s4_grant_i     (s4_choice_grant),
        .s4_probe_sent_i(probe_grant),
        .s4_clear_i     (s4_choice_clear),
        .s4_restore_i   (s4_choice_restore),
        .restore_i      (restore_i.choice),
        .s4_row_o       (s4_choice_row),
        .s5_valid_i     (s5_valid_i)
    );
  end else begin : gen_no_choose
    assign s3_pick       = Paths'(s3_gate_q.open[0]);
    assign s3_probe      = 1'b0;
    assign s3_probe_more = 1'b0;
    assign s3_probe_path = '0;
    assign s4_choice_row = '0;

    logic unused_choose;
    assign unused_choose = ^{s1_valid_i, s5_valid_i, s4_choice_grant, probe_grant, s4_choice_clear,
                             s4_choice_restore};
  end

  // S1 READ
  // Only the profile index is taken here. The profile itself is selected in S2, off the path
  // from the RAM output.
  always_comb begin
    pace_t pace;

    pace = pace_i;
    s1_read = '0;
    s1_read.pace = pace;
    s1_read.profile = pace.flow.profile;
    s1_read.backlog = dc_rdata_i - pace.flow.granted;
    s1_read.vdiff = pace.flow.vtime[VtimeWidth-1:DueLsb] - s1_op_i.now;
    s1_read.stale = !s1_read.vdiff[CycleWidth-1] && s1_read.vdiff[CycleWidth-2:LeadLimitLog2] != '0;
    // A wake without backlog goes idle, or sends a pending probe, and leaves v alone.
    s1_read.early = (s1_op_i.kind == SchedPop ||
                     (s1_op_i.kind == SchedWake && dc_rdata_i != pace.flow.granted)) &&
        $signed(s1_read.vdiff) > 0 && !s1_read.stale;
    s1_read.ahead = pace.flow.live &&
        $signed(s1_read.vdiff) > $signed(CycleWidth'(TouchLeadCycles));
    for (int unsigned p = 0; p < Paths; p++) begin
      s1_read.enabled[p] = p < 32'(pace.flow.npaths);
    end
  end

  // S2 GATE
  logic [15:0] mul_operand;
  logic [31:0] product_low;
  logic [31:0] product_high;

  always_comb begin
    // Only part of PACE, and of the profile only the quantum, MTU and burst allowance, are used
    // here.
    /* verilator lint_off UNUSEDSIGNAL */
    read_t    r;
    profile_t profile;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [ExcessWidth-1:0] mtu;

    r = s2_read_q;
    profile = profile_i[r.profile];
    s2_gate = '0;
    s2_gate.pace = r.pace;
    s2_gate.gap = pf_rdata_i.gap;
    for (int unsigned p = 0; p < Paths; p++) begin
      s2_gate.entropy[p] = pp_rdata_i[p].entropy;
    end
    s2_gate.quantum_log2 = quantum_log2_eff(profile.quantum_log2);
    s2_gate.backlog = r.backlog;
    s2_gate.early = r.early;
    s2_gate.ahead = r.ahead;
    s2_gate.stale = r.stale;
    // Inflight G - C below the window W plus one packet, which covers the bytes of one lost
    // ACK. The excess G - C - W - MTU is exact in 35 bits for any W. It is formed as
    // G + ~C + ~W + ~MTU + 3, with the four words reduced to two in carry-save form so that
    // one carry chain comes ahead of the compare. When C is ahead of G the inflight count has
    // wrapped by 2^32.
    mtu = ExcessWidth'(1'b1) << mtu_log2_eff(profile.mtu_log2);
    for (int unsigned p = 0; p < Paths; p++) begin
      logic                   granted_behind;
      logic [ExcessWidth-1:0] granted;
      logic [ExcessWidth-1:0] completed_inv;
      logic [ExcessWidth-1:0] window_inv;
      logic [ExcessWidth-1:0] mtu_inv;
      logic [ExcessWidth-1:0] sum_first;
      logic [ExcessWidth-1:0] carry_first;
      logic [ExcessWidth-1:0] sum_second;
      logic [ExcessWidth-1:0] carry_second;
      logic [ExcessWidth-1:0] excess;

      granted_behind = r.pace.granted[p] < pp_rdata_i[p].completed;
      granted = ExcessWidth'(r.pace.granted[p]);
      completed_inv = ~ExcessWidth'(pp_rdata_i[p].completed);
      window_inv = ~ExcessWidth'(pp_rdata_i[p].window);
      mtu_inv = ~mtu;

      // two of the three ones enter as the low carry bits
      sum_first = granted ^ completed_inv ^ window_inv;
      carry_first = {(granted[ExcessWidth-2:0] & completed_inv[ExcessWidth-2:0]) |
                     (granted[ExcessWidth-2:0] & window_inv[ExcessWidth-2:0]) |
                     (completed_inv[ExcessWidth-2:0] & window_inv[ExcessWidth-2:0]), 1'b1};
      sum_second = sum_first ^ carry_first ^ mtu_inv;
      carry_second = {(sum_first[ExcessWidth-2:0] & carry_first[ExcessWidth-2:0]) |
                      (sum_first[ExcessWidth-2:0] & mtu_inv[ExcessWidth-2:0]) |
                      (carry_first[ExcessWidth-2:0] & mtu_inv[ExcessWidth-2:0]), 1'b1};
      excess = sum_second + carry_second + ExcessWidth'(1'b1);

      s2_gate.open[p] = pf_rdata_i.eligible[p] && r.enabled[p] &&
          (granted_behind ? $signed(excess) < -$signed(Wrap) : excess[ExcessWidth-1]);
      s2_gate.empty[p] = r.pace.granted[p] == pp_rdata_i[p].completed;
    end
    s2_gate.big  = (r.backlog >> s2_gate.quantum_log2) != '0;
    s2_gate.zero = r.backlog == '0;
    // An early pop takes the last grant's budget and start again, with the gap as published
    // now, so a gap fall moves its due earlier.
    if (r.early || s2_op_i.kind == SchedResched) begin
      s2_gate.shift        = r.pace.flow.last_budget[16];
      s2_gate.shift_amount = 5'd16;
    end else begin
      s2_gate.shift        = s2_gate.big;
      s2_gate.shift_amount = s2_gate.quantum_log2;
    end
    if (s2_op_i.kind == SchedWake) begin
      s2_gate.floor      = s2_op_i.now;
      s2_gate.floor_diff = r.vdiff;
    end else begin
      s2_gate.floor      = s2_op_i.now - CycleWidth'(profile.burst_cycles);
      s2_gate.floor_diff = r.vdiff + CycleWidth'(profile.burst_cycles);
    end
    mul_operand = (r.early || s2_op_i.kind == SchedResched) ? r.pace.flow.last_budget[15:0] :
        r.backlog[15:0];
  end

  // Budget times gap as two 16x16 halves, registered into S3.
  // The gap comes straight from the PARAM_FLOW output and its write-first bypass, so this input
  // is the first path to check in S2.
  atr_mul #(
      .A_WIDTH(16),
      .B_WIDTH(16),
      .STAGES (1)
  ) u_mul_low (
      .clk_i(clk_i),
      .en_i (s2_valid_i),
      .a_i  (mul_operand),
      .b_i  (pf_rdata_i.gap[15:0]),
      .p_o  (product_low)
  );

  atr_mul #(
      .A_WIDTH(16),
      .B_WIDTH(16),
      .STAGES (1)
  ) u_mul_high (
      .clk_i(clk_i),
      .en_i (s2_valid_i),
      .a_i  (mul_operand),
      .b_i  (pf_rdata_i.gap[31:16]),
      .p_o  (product_high)
  );

  // S3 BUDGET, START, PATH AND FIRST HALF OF THE NEW V
  always_comb begin
    gate_t                  g;
    logic  [VtimeWidth-1:0] addend_start;
    logic  [VtimeWidth-1:0] addend_low;
    logic  [VtimeWidth-1:0] addend_high;
    logic  [VtimeWidth-1:0] save_sum;
    logic  [VtimeWidth-1:0] save_carry;
    logic  [    LowWidth:0] low_sum;

    g = s3_gate_q;
    s3_budget = '0;
    s3_budget.pace = g.pace;
    s3_budget.zero = g.zero;
    s3_budget.backlog = g.backlog;
    s3_budget.open = g.open;
    s3_budget.early = g.early;
    s3_budget.ahead = g.ahead;
    if (g.early || s3_op_i.kind == SchedResched) begin
      s3_budget.budget = g.pace.flow.last_budget;
    end else if (g.big) begin
      s3_budget.budget = BudgetWidth'(1'b1) << g.quantum_log2;
    end else begin
      s3_budget.budget = BudgetWidth'(g.backlog);
    end
    if (g.early || s3_op_i.kind == SchedResched) begin
      s3_budget.start = g.pace.flow.last_start;
    end else if ($signed(g.floor_diff) < 0 || g.stale) begin
      s3_budget.start = {g.floor, FracWidth'(0)};
    end else begin
      s3_budget.start = g.pace.flow.vtime;
    end

    // The product is a shift for a whole quantum, else the sum of the two partials. Start and
    // product are added in carry-save form, and only the low half is carried through here.
    addend_start = s3_budget.start;
    if (g.shift) begin
      addend_low  = VtimeWidth'(ProductWidth'(g.gap) << g.shift_amount);
      addend_high = '0;
    end else begin
      addend_low  = VtimeWidth'(product_low);
      addend_high = VtimeWidth'(product_high) << 16;
    end
    save_sum = addend_start ^ addend_low ^ addend_high;
    save_carry = ((addend_start & addend_low) | (addend_start & addend_high) |
                  (addend_low & addend_high)) << 1;
    low_sum = (LowWidth + 1)'(save_sum[LowWidth-1:0]) + (LowWidth + 1)'(save_carry[LowWidth-1:0]);
    s3_budget.vtime_low = low_sum[LowWidth-1:0];
    s3_budget.carry_low = low_sum[LowWidth];
    s3_budget.sum_high = save_sum[VtimeWidth-1:LowWidth];
    s3_budget.carry_high = save_carry[VtimeWidth-1:LowWidth];

    s3_budget.paths.pick = s3_pick;
    s3_budget.any_open = |s3_budget.paths.pick;
    s3_budget.path = '0;
    s3_budget.entropy = '0;
    for (int unsigned p = 0; p < Paths; p++) begin
      if (s3_budget.paths.pick[p]) begin
        s3_budget.path    = s3_budget.path | PathIdxWidth'(p);
        s3_budget.entropy = s3_budget.entropy | g.entropy[p];
      end
    end
    s3_budget.empty = |(s3_budget.paths.pick & g.empty);

    s3_budget.paths.probe = s3_probe;
    s3_budget.paths.probe_more = s3_probe_more;
    s3_budget.paths.probe_path = s3_probe_path;
    s3_budget.paths.probe_entropy = g.entropy[s3_budget.paths.probe_path];
  end

  // S4 DECIDE
  // This is the final decision. A set of the slot's attention bit since the reads turns a
  // decision to go idle or blocked into a return to the ready list.
  logic s4_hit;

  assign s4_hit = s4_op_i.attn_hit || (atn_valid_i[0] && atn_slot_i[0] == s4_op_i.slot) ||
                  (atn_valid_i[1] && atn_slot_i[1] == s4_op_i.slot);

  always_comb begin
    // The open set and backlog stay for the assertions.
    /* verilator lint_off UNUSEDSIGNAL */
    budget_t                  b;
    /* verilator lint_on UNUSEDSIGNAL */
    pace_t                    pace;
    logic    [VtimeWidth-1:0] vtime_next;
    logic    [CycleWidth-1:0] due_stored;
    // Entropy and weights of a command belong to the event lane.
    /* verilator lint_off UNUSEDSIGNAL */
    cmd_t                     cmd;
    /* verilator lint_on UNUSEDSIGNAL */

    b = s4_budget_q;
    pace = b.pace;
    probe_grant = 1'b0;
    cmd = s4_op_i.cmd.cmd;
    vtime_next = {b.sum_high + b.carry_high + HighWidth'(b.carry_low), b.vtime_low};
    due_stored = pace.flow.vtime[VtimeWidth-1:DueLsb];

    s4_result = '0;
    s4_result.pace = pace;
    s4_result.state = s4_op_i.found;
    s4_result.due_before = due_stored;
    s4_result.desc.flow = pace.flow.flow;
    s4_result.desc.gen = pace.flow.gen;
    s4_result.desc.path = PathWidth'(b.path);
    s4_result.desc.entropy = b.entropy;
    s4_result.desc.probe = 1'b0;
    s4_result.desc.budget = b.budget;
    s4_choice_grant = 1'b0;
    s4_choice_clear = 1'b0;
    s4_choice_restore = 1'b0;

    unique case (s4_op_i.kind)
      SchedPop, SchedWake: begin
        if (!pace.flow.live) begin
          s4_result.state = RunIdle;
        end else if (b.early) begin
          // No data grant before v. Retire takes the due from the gap read now and writes v. A
          // pending probe goes out.
          s4_result.insert = 1'b1;
          s4_result.recompute = 1'b1;
          s4_result.due = vtime_next[VtimeWidth-1:DueLsb];
          s4_result.state = RunScheduled;
          s4_result.pace.flow.vtime = vtime_next;
          probe_grant = b.paths.probe;
        end else if (b.paths.probe) begin
          // A probe takes the place of the data grant and leaves G, Gf and v alone. The flow
          // is back in its ready list at once if data or another probe waits.
          probe_grant = 1'b1;
          if ((!b.zero && b.any_open) || b.paths.probe_more || s4_hit) begin
            s4_result.insert = 1'b1;
            s4_result.due = now_i;
            s4_result.state = RunScheduled;
          end else begin
            s4_result.state = b.zero ? RunIdle : RunBlocked;
          end
        end else if (b.zero || !b.any_open) begin
          if (s4_hit) begin
            s4_result.insert = 1'b1;
            s4_result.due = now_i;
            s4_result.state = RunScheduled;
          end else begin
            s4_result.state = b.zero ? RunIdle : RunBlocked;
          end
        end else begin
          s4_result.grant = 1'b1;
          s4_result.insert = 1'b1;
          s4_result.due = vtime_next[VtimeWidth-1:DueLsb];
          s4_result.state = RunScheduled;
          s4_result.pace_we = 1'b1;
          s4_result.granted_we[b.path] = 1'b1;
          s4_result.pace.flow.vtime = vtime_next;
          s4_result.pace.flow.last_start = b.start;
          s4_result.pace.flow.last_budget = b.budget;
          s4_result.pace.flow.granted = pace.flow.granted + PosWidth'(b.budget);
          s4_result.pace.granted[b.path] = pace.granted[b.path] + PosWidth'(b.budget);
          if (b.empty) begin
            s4_result.pace.start_ns[b.path] = s4_op_i.time_ns;
            s4_result.arm = 1'b1;
          end
          s4_choice_grant = 1'b1;
        end
      end

      // Attention on a flow that waits in the wheel writes nothing. When v is far ahead, retire
      // moves the node to now if a probe waits or the gap read now gives an earlier due, and
      // the early pop of the new node does the work.
      SchedResched: begin
        s4_result.state = RunScheduled;
        if (b.ahead) begin
          s4_result.resched = 1'b1;
          s4_result.due = vtime_next[VtimeWidth-1:DueLsb];
          s4_result.probe_waiting = b.paths.probe;
        end
      end

      // The slot keeps its wheel node, as for a destroy, and the node is freed when it pops.
      SchedEvict: begin
        s4_result.evict   = 1'b1;
        s4_result.pace_we = 1'b1;
        s4_result.state   = (s4_op_i.found == RunScheduled) ? RunScheduled : RunIdle;
        s4_result.choice  = s4_choice_row;
      end

      // Plain writes of the restored rows, then attention. A scheduled slot keeps its node, which
      // still carries the previous occupant's due, so it is rescheduled to the restored one.
      SchedInstall: begin
        s4_result.pace_we = 1'b1;
        s4_result.pace.flow = restore_i.pace;
        s4_result.granted_we = '1;
        for (int unsigned p = 0; p < Paths; p++) begin
          s4_result.pace.granted[p]  = restore_i.granted[p].granted;
          s4_result.pace.start_ns[p] = restore_i.granted[p].start_ns;
        end
        s4_choice_restore = 1'b1;
        s4_result.state = (s4_op_i.found == RunScheduled) ? RunScheduled : RunIdle;
        s4_result.own_attn = 1'b1;
        // The node left by the previous flow of the slot may be far ahead of the new v.
        if (s4_op_i.found == RunScheduled) begin
          s4_result.resched = 1'b1;
          s4_result.due = now_i;
        end
      end

      SchedCommand: begin
        s4_result.cpl = 1'b1;
        s4_result.cpl_data.status = s4_op_i.cmd.status;
        s4_result.cpl_data.op = cmd.op;
        s4_result.cpl_data.tag = cmd.tag;
        s4_result.cpl_data.flow = cmd.flow;
        if (s4_op_i.cmd.status == CplOk) begin
          s4_result.pace_we = 1'b1;
          case (cmd.op)
            CmdCreate: begin
              s4_result.pace = '0;
              s4_result.pace.flow.live = 1'b1;
              s4_result.pace.flow.flow = cmd.flow;
              s4_result.pace.flow.gen = cmd.gen;
              s4_result.pace.flow.profile = cmd.profile;
              s4_result.pace.flow.class_id = cmd.class_id;
              s4_result.pace.flow.npaths = cmd.npaths;
              s4_result.pace.flow.vtime = {s4_op_i.now, FracWidth'(0)};
              s4_result.pace.flow.last_start = {s4_op_i.now, FracWidth'(0)};
              s4_result.granted_we = '1;
              s4_choice_clear = 1'b1;
              if (s4_op_i.found == RunScheduled) begin
                s4_result.resched = 1'b1;
                s4_result.due = now_i;
              end
            end
            CmdModify: begin
              s4_result.pace.flow.profile  = cmd.profile;
              s4_result.pace.flow.class_id = cmd.class_id;
            end
            CmdDestroy: begin
              s4_result.pace.flow.live = 1'b0;
            end
            default: begin
              s4_result.pace_we = 1'b0;
            end
          endcase
        end

        // A scheduled slot keeps its node. Any other slot settles as the op found it, except
        // that a destroy leaves it idle and attention seen on a live flow sends it to its ready
        // list.
        if (s4_op_i.found != RunScheduled) begin
          if (s4_result.pace.flow.live && s4_hit) begin
            s4_result.insert = 1'b1;
            s4_result.due = now_i;
            s4_result.state = RunScheduled;
          end else if (!s4_result.pace.flow.live) begin
            s4_result.state = RunIdle;
          end else if (s4_op_i.found == RunBlocked && s4_op_i.cmd.status == CplOk &&
                       cmd.op == CmdModify) begin
            s4_result.own_attn = 1'b1;
          end
        end
      end
    endcase

    // Gated by PathEn as well, because Verilator runs out of memory on this block with one
    // path when the gate is left to constant propagation.
    if (PathEn && probe_grant) begin
      s4_result.grant = 1'b1;
      s4_result.desc.probe = 1'b1;
      s4_result.desc.budget = '0;
      s4_result.desc.path = PathWidth'(b.paths.probe_path);
      s4_result.desc.entropy = b.paths.probe_entropy;
    end
  end

  // A touch that will move its node holds class choice from S3, so that no pop is in flight
  // when the reschedule reaches the wheel.
  assign touch_far_o = (s3_valid_i && s3_op_i.kind == SchedResched && s3_gate_q.ahead) ||
                       (s4_valid_i && s4_op_i.kind == SchedResched && s4_budget_q.ahead);

  // ASSERTIONS
`ifndef SYNTHESIS
  logic budget_in_backlog;

  logic data_grant;
  logic data_path_open;
  logic probe_requested;
  logic probe_leaves_pace;
  logic arm_on_empty;
  logic grant_at_due;
  logic [CycleWidth-1:0] grant_lead;  // v - now, integer parts

  assign data_grant = s4_result.grant && !s4_result.desc.probe;
  assign grant_lead = s4_budget_q.pace.flow.vtime[VtimeWidth-1:DueLsb] - s4_op_i.now;
  assign grant_at_due = $signed(grant_lead) <= 0 || grant_lead[CycleWidth-2:LeadLimitLog2] != '0;
  assign budget_in_backlog = s4_result.desc.budget != '0 &&
      PosWidth'(s4_result.desc.budget) <= s4_budget_q.backlog;
  assign data_path_open = s4_budget_q.open[s4_budget_q.path] &&
      s4_budget_q.paths.pick[s4_budget_q.path] &&
      32'(s4_result.desc.path) == 32'(s4_budget_q.path);
  assign probe_requested = s4_budget_q.pace.flow.live && s4_op_i.kind != SchedCommand;
  assign probe_leaves_pace = s4_result.granted_we == '0 && !s4_result.arm && !s4_result.pace_we;
  assign arm_on_empty = s4_result.grant && s4_result.granted_we[s4_budget_q.path] &&
      s4_budget_q.empty;
`endif

  `ATR_ASSERT(BudgetWithinBacklog_A, s4_valid_i && data_grant |-> budget_in_backlog)
  `ATR_ASSERT(GrantOnOpenPath_A, s4_valid_i && data_grant |-> data_path_open)
  `ATR_ASSERT(GrantAtDue_A, s4_valid_i && data_grant |-> grant_at_due)
  `ATR_ASSERT(OnePathPicked_A, s4_valid_i |-> $onehot0(s4_budget_q.paths.pick))
  `ATR_ASSERT(PickIsOpen_A, s4_valid_i |-> (s4_budget_q.paths.pick & ~s4_budget_q.open) == '0)
  `ATR_ASSERT(ProbeBudgetZero_A,
              s4_valid_i && s4_result.desc.probe |-> s4_result.grant && s4_result.desc.budget == '0)
  `ATR_ASSERT(ProbeOnRequest_A, s4_valid_i && s4_result.desc.probe |-> probe_requested)
  `ATR_ASSERT(ProbeLeavesPace_A, s4_valid_i && s4_result.desc.probe |-> probe_leaves_pace)
  `ATR_ASSERT(ArmOnEmptyPath_A, s4_valid_i && s4_result.arm |-> arm_on_empty)

endmodule
