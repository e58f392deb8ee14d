// Path choice of the grant lane: score-weighted round robin over open paths, and probe picks.
`include "atr_assert.svh"

module atr_path_choose
  import atr_pkg::*;
  import atr_sched_pkg::*;
#(
    parameter int unsigned Flows = 4096,
    parameter int unsigned Paths = 2,
    localparam int unsigned FlowSlotWidth = $clog2(Flows),
    localparam int unsigned PathIdxWidth = (Paths > 1) ? $clog2(Paths) : 1
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    // S1 read of the choice row
    input  logic                               s1_valid_i,
    input  logic           [FlowSlotWidth-1:0] s1_slot_i,
    // S2 PARAM reads, of which only weights, scores and probe requests are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  param_flow_t                        pf_rdata_i,
    input  param_path_t                        pp_rdata_i     [Paths],
    /* verilator lint_on UNUSEDSIGNAL */
    // S3
    input  logic           [        Paths-1:0] s3_open_i,
    output logic           [        Paths-1:0] s3_pick_o,               // one-hot data path
    output logic                               s3_probe_o,
    output logic                               s3_probe_more_o,
    output logic           [ PathIdxWidth-1:0] s3_probe_path_o,
    // S4 final decision
    input  logic                               s4_valid_i,
    input  logic           [FlowSlotWidth-1:0] s4_slot_i,
    input  logic                               s4_grant_i,              // data grant
    input  logic                               s4_probe_sent_i,
    input  logic                               s4_clear_i,              // create
    input  logic                               s4_restore_i,            // install
    // Only the paths of the build are restored.
    /* verilator lint_off UNUSEDSIGNAL */
    input  choice_record_t                     restore_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output choice_record_t                     s4_row_o,                // as read, for an evict
    // S5 retire
    input  logic                               s5_valid_i
);

  // TYPES
  // Choice row of a slot: credits and the probe sequence last sent, per path.
  typedef struct packed {
    logic [Paths-1:0][CreditWidth-1:0]   credit;
    logic [Paths-1:0][ProbeSeqWidth-1:0] sent;
  } choice_t;

  typedef struct packed {
    logic [Paths-1:0][ShareWidth-1:0]    share;      // effective weight e
    choice_t                             row;
    logic [Paths-1:0][CreditWidth-1:0]   raised;     // credit + e
    logic [Paths-1:0][ProbeSeqWidth-1:0] probe_seq;
    logic [Paths-1:0]                    pending;    // probe request not yet sent
  } gate_t;

  typedef struct packed {
    choice_t                             row;
    logic [Paths-1:0][CreditWidth-1:0]   raised;
    logic [Paths-1:0][ProbeSeqWidth-1:0] probe_seq;
    logic [Paths-1:0]                    open;
    logic [Paths-1:0]                    pick;
    logic [ShareSumWidth-1:0]            share_sum;
    logic [PathIdxWidth-1:0]             probe_path;
  } budget_t;

  // STAGE REGISTERS
  gate_t   s2_gate;
  budget_t s3_budget;
  gate_t   s3_gate_q;
  budget_t s4_budget_q;

  always_ff @(posedge clk_i) begin
    s3_gate_q   <= s2_gate;
    s4_budget_q <= s3_budget;
  end

  // CHOICE TABLE
  // Read in S1 beside PARAM and written at retire. A slot is in the pipeline at most once, so
  // a read never meets the write of its own slot.
  choice_t                     choice_rdata;
  logic                        s4_we;
  choice_t                     s4_row_next;
  logic                        s5_we_q;
  choice_t                     s5_row_q;
  logic    [FlowSlotWidth-1:0] s5_slot_q;

  always_ff @(posedge clk_i) begin
    s5_we_q   <= s4_we;
    s5_row_q  <= s4_row_next;
    s5_slot_q <= s4_slot_i;
  end

  atr_sram_1r1w #(
      .DEPTH(Flows),
      .WIDTH($bits(choice_t))
  ) u_choice (
      .clk_i  (clk_i),
      .re_i   (s1_valid_i),
      .raddr_i(s1_slot_i),
      .rdata_o(choice_rdata),
      .we_i   (s5_valid_i && s5_we_q),
      .waddr_i(s5_slot_q),
      .wdata_i(s5_row_q)
  );

  // S2 SHARES AND RAISED CREDITS
  // Credits are raised by the effective weights of every path here, and only the open ones
  // keep the raise in S4.
  always_comb begin
    s2_gate     = '0;
    s2_gate.row = choice_rdata;
    for (int unsigned p = 0; p < Paths; p++) begin
      s2_gate.share[p] = path_share(pf_rdata_i.weight[p], pf_rdata_i.score[p]);
      s2_gate.raised[p] = credit_add(choice_rdata.credit[p], s2_gate.share[p]);
      s2_gate.probe_seq[p] = pp_rdata_i[p].probe_seq;
      s2_gate.pending[p] = pp_rdata_i[p].probing && pp_rdata_i[p].probe_seq != choice_rdata.sent[p];
    end
  end

  // S3 DATA PATH AND PROBE PATH
  // Data path: the open path with the largest raised credit, the lower index on a tie. Every
  // pair is compared at once, so the choice is one compare deep.
  always_comb begin
    gate_t g;

    g = s3_gate_q;
    s3_budget = '0;
    s3_budget.row = g.row;
    s3_budget.raised = g.raised;
    s3_budget.probe_seq = g.probe_seq;
    s3_budget.open = s3_open_i;
    for (int unsigned p = 0; p < Paths; p++) begin
      logic wins;
      wins = s3_open_i[p];
      for (int unsigned q = 0; q < Paths; q++) begin
        if (q < p && s3_open_i[q] && $signed(g.raised[p]) <= $signed(g.raised[q])) begin
          wins = 1'b0;
        end
        if (q > p && s3_open_i[q] && $signed(g.raised[p]) < $signed(g.raised[q])) begin
          wins = 1'b0;
        end
      end
      s3_budget.pick[p] = wins;
      if (s3_open_i[p]) begin
        s3_budget.share_sum += ShareSumWidth'(g.share[p]);
      end
    end

    // Probe path: the lowest with a request not yet sent.
    for (int unsigned p = Paths; p > 0; p--) begin
      if (g.pending[p-1]) begin
        s3_budget.probe_path = PathIdxWidth'(p - 1);
      end
    end
  end

  assign s3_pick_o       = s3_budget.pick;
  assign s3_probe_o      = |s3_gate_q.pending;
  assign s3_probe_more_o = (s3_gate_q.pending & (s3_gate_q.pending - 1'b1)) != '0;
  assign s3_probe_path_o = s3_budget.probe_path;

  // S4 ROW UPDATE
  // A data grant keeps the raise of every open path and takes the sum back from the chosen
  // one. A probe grant records its sequence. A create clears the row and an install restores
  // it.
  always_comb begin
    budget_t b;

    b = s4_budget_q;
    s4_row_next = b.row;
    if (s4_clear_i) begin
      s4_row_next = '0;
    end
    if (s4_restore_i) begin
      for (int unsigned p = 0; p < Paths; p++) begin
        s4_row_next.credit[p] = restore_i.credit[p];
        s4_row_next.sent[p]   = restore_i.sent[p];
      end
    end
    if (s4_grant_i) begin
      for (int unsigned p = 0; p < Paths; p++) begin
        if (b.open[p]) begin
          s4_row_next.credit[p] = b.pick[p] ? credit_sub(b.raised[p], b.share_sum) : b.raised[p];
        end
      end
    end
    if (s4_probe_sent_i) begin
      s4_row_next.sent[b.probe_path] = b.probe_seq[b.probe_path];
    end
    s4_we = s4_clear_i || s4_restore_i || s4_grant_i || s4_probe_sent_i;
  end

  always_comb begin
    s4_row_o = '0;
    for (int unsigned p = 0; p < Paths; p++) begin
      s4_row_o.credit[p] = s4_budget_q.row.credit[p];
      s4_row_o.sent[p]   = s4_budget_q.row.sent[p];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic probe_requested;
  logic probe_recorded;

  assign probe_requested = s4_budget_q.row.sent[s4_budget_q.probe_path] !=
      s4_budget_q.probe_seq[s4_budget_q.probe_path];
  assign probe_recorded = s4_we && s4_row_next.sent[s4_budget_q.probe_path] ==
      s4_budget_q.probe_seq[s4_budget_q.probe_path];
`endif

  `ATR_ASSERT(OneUpdate_A, s4_valid_i |-> $onehot0({s4_clear_i, s4_restore_i, s4_grant_i}))
  `ATR_ASSERT(ProbeOnRequest_A, s4_valid_i && s4_probe_sent_i |-> probe_requested)
  `ATR_ASSERT(ProbeRecorded_A, s4_valid_i && s4_probe_sent_i |-> probe_recorded)
  `ATR_ASSERT(ProbeNotWithData_A, s4_valid_i && s4_probe_sent_i |-> !s4_grant_i)
  `ATR_STATIC_ASSERT(PathCount_A, Paths >= 2 && Paths <= MaxPaths)

endmodule
