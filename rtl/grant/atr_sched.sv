// Grant lane scheduler: class choice, pacing decisions, grants and wheel reinsertion.
`include "atr_assert.svh"

module atr_sched
  import atr_pkg::*;
  import atr_sched_pkg::*;
  import atr_spill_pkg::spill_evict_beat_t;
  import atr_spill_pkg::spill_install_beat_t;
  import atr_spill_pkg::WbIdxWidth;
  import atr_spill_pkg::PadBits;
#(
    parameter int unsigned Flows = 4096,
    parameter int unsigned Paths = 1,
    parameter bit PathEn = 1'b0,
    localparam int unsigned FlowSlotWidth = $clog2(Flows)
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    // Only the low 32 bits of time are stamped into GRANTED.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                [             63:0] time_ns_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                [   CycleWidth-1:0] now_i,
    output logic                                    m_gnt_tvalid_o,
    input  logic                                    m_gnt_tready_i,
    output grant_desc_t                             m_gnt_tdata_o,
    input  logic                                    cmd_valid_i,
    output logic                                    cmd_ready_o,
    input  cmd_pass_t                               cmd_i,
    input  spill_op_t                               cmd_spill_i,
    output logic                                    cpl_valid_o,
    input  logic                                    cpl_ready_i,
    output cpl_t                                    cpl_o,
    input  profile_t                                profile_i         [NumProfiles],
    // Only the class quanta concern the grant lane.
    /* verilator lint_off UNUSEDSIGNAL */
    input  config_t                                 config_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                    pf_re_o,
    output logic                [FlowSlotWidth-1:0] pf_addr_o,
    input  param_flow_t                             pf_rdata_i,
    input  logic                                    pf_we_i,  // the event lane's PARAM_FLOW write
    input  logic                [FlowSlotWidth-1:0] pf_waddr_i,
    output logic                                    pp_re_o,
    output logic                [FlowSlotWidth-1:0] pp_addr_o,
    input  param_path_t                             pp_rdata_i        [      Paths],
    output logic                                    dc_re_o,
    output logic                [FlowSlotWidth-1:0] dc_addr_o,
    input  logic                [     PosWidth-1:0] dc_rdata_i,
    output logic                [        Paths-1:0] gr_we_o,
    output logic                [FlowSlotWidth-1:0] gr_addr_o,
    output granted_t                                gr_wdata_o        [      Paths],
    input  logic                [FlowSlotWidth-1:0] rs_slot_i         [          2],
    output run_state_e                              rs_state_o        [          2],
    input  logic                [              1:0] atn_valid_i,
    input  logic                [FlowSlotWidth-1:0] atn_slot_i        [          2],
    // wheel
    output logic                                    whl_ins_valid_o,
    input  logic                                    whl_ins_ready_i,
    output logic                [FlowSlotWidth-1:0] whl_ins_slot_o,
    output logic                [   CycleWidth-1:0] whl_ins_due_o,
    output logic                [   ClassWidth-1:0] whl_ins_class_o,
    output logic                                    whl_ins_resched_o,
    input  logic                [   NumClasses-1:0] whl_ready_i,
    output logic                                    whl_pop_valid_o,
    output logic                [   ClassWidth-1:0] whl_pop_class_o,
    input  logic                                    whl_pop_valid_i,
    input  logic                                    whl_pop_live_i,
    input  logic                [FlowSlotWidth-1:0] whl_pop_slot_i,
    input  logic                [   CycleWidth-1:0] whl_pop_due_i,
    input  logic                                    whl_resched_refused_i,
    output logic                [  NumCounters-1:0] cnt_inc_o,
    output logic                [  BudgetWidth-1:0] grant_bytes_o,
    // timer arming, a grant that found its path empty
    output logic                                    arm_valid_o,
    output logic                [FlowSlotWidth-1:0] arm_slot_o,
    output logic                [      TsWidth-1:0] arm_time_o,
    // spill records
    output logic                                    evict_beat_valid_o,
    input  logic                                    evict_beat_ready_i,
    output spill_evict_beat_t                       evict_beat_o,
    input  logic                                    install_valid_i,
    output logic                                    install_ready_o,
    // The flow and held count of an install are the doorbell path's.
    /* verilator lint_off UNUSEDSIGNAL */
    input  spill_install_beat_t                     install_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                    event_installed_i,
    output logic                                    install_done_o,
    output logic                                    init_done_o
);

  localparam int unsigned PopDepth = 8;
  localparam int unsigned GrantDepth = 8;
  localparam int unsigned InsertDepth = 8;
  localparam int unsigned CplDepth = 4;
  localparam int unsigned RowWidth = FlowSlotWidth - 2;
  localparam int unsigned PopLatency = 2;  // atr_wheel, pop request to result

  `ATR_STATIC_ASSERT(PathCount_A, Paths >= 1 && Paths <= MaxPaths)
  `ATR_STATIC_ASSERT(PathUnit_A, !PathEn || Paths >= 2)
  `ATR_STATIC_ASSERT(SlotSpace_A, FlowSlotWidth <= FlowIdWidth && Flows == 2 ** FlowSlotWidth)
  `ATR_STATIC_ASSERT(EvictEntry_A, EvictEntryWidth == WbIdxWidth)
  `ATR_STATIC_ASSERT(ChoiceInPad_A, $bits(choice_record_t) <= PadBits)

  // TYPES
  typedef struct packed {
    logic [Paths-1:0][PosWidth-1:0] granted;   // G per path
    logic [Paths-1:0][TsWidth-1:0]  start_ns;
    pace_flow_t flow;
  } pace_t;

  localparam int unsigned PaceWidth = $bits(pace_t);

  typedef struct packed {
    sched_op_e                kind;
    logic [FlowSlotWidth-1:0] slot;
    run_state_e               found;
    cmd_pass_t                cmd;
    spill_op_t                spill;
    logic [CycleWidth-1:0]    now;
    logic [TsWidth-1:0]       time_ns;
    logic                     attn_hit;
    logic                     late_event;  // event-lane set after the PARAM read
    logic                     kept;        // a touch that retries a kept reschedule
  } op_t;

  typedef struct packed {
    logic                  grant;
    grant_desc_t           desc;
    logic                  insert;
    logic [CycleWidth-1:0] due;
    logic                  resched;
    logic                  recompute;      // early pop, due is the one from the gap read now
    logic                  probe_waiting;  // a touch found a probe request not yet sent
    logic [CycleWidth-1:0] due_before;     // stored due
    logic                  pace_we;
    pace_t                 pace;
    logic [Paths-1:0]      granted_we;
    logic                  arm;
    run_state_e            state;
    logic                  cpl;
    cpl_t                  cpl_data;
    logic                  own_attn;
    logic                  evict;
    choice_record_t        choice;         // path-choice row read by an evict
  } result_t;

  // INIT SWEEP
  logic [FlowSlotWidth:0] sweep_q;
  logic                   init_done_q;
  logic                   sweeping;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_q     <= '0;
      init_done_q <= 1'b0;
    end else if (!init_done_q) begin
      sweep_q <= sweep_q + 1'b1;
      if (32'(sweep_q) == Flows - 1) begin
        init_done_q <= 1'b1;
      end
    end
  end

  assign sweeping    = !init_done_q;
  assign init_done_o = init_done_q;

  // COMMAND HOLD
  logic           cmd_hold_q;
  cmd_pass_t      cmd_q;
  spill_op_t      spill_q;
  logic           take_cmd;

  // SPILL RECORD STATE
  logic           evict_busy;
  logic           restore_full;
  logic           published;
  sched_restore_t restore;

  assign cmd_ready_o = init_done_q && !cmd_hold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_hold_q <= 1'b0;
    end else if (cmd_valid_i && cmd_ready_o) begin
      cmd_hold_q <= 1'b1;
    end else if (take_cmd) begin
      cmd_hold_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cmd_valid_i && cmd_ready_o) begin
      cmd_q   <= cmd_i;
      spill_q <= cmd_spill_i;
    end
  end

  // PIPELINE REGISTERS
  logic          s1_valid_q;
  logic          s2_valid_q;
  logic          s3_valid_q;
  logic          s4_valid_q;
  logic          s5_valid_q;
  op_t           s1_q;
  op_t           s2_q;
  op_t           s3_q;
  op_t           s4_q;
  op_t           s5_q;
  result_t       s5_result_q;

  logic    [2:0] inflight;
  logic    [2:0] cmd_inflight;
  logic          owner_inflight;

  assign inflight = 3'(s1_valid_q) + 3'(s2_valid_q) + 3'(s3_valid_q) + 3'(s4_valid_q) +
                    3'(s5_valid_q);

  assign cmd_inflight = 3'(s1_valid_q && s1_q.kind == SchedCommand) +
                        3'(s2_valid_q && s2_q.kind == SchedCommand) +
                        3'(s3_valid_q && s3_q.kind == SchedCommand) +
                        3'(s4_valid_q && s4_q.kind == SchedCommand) +
                        3'(s5_valid_q && s5_q.kind == SchedCommand);

  function automatic logic lane_kind(sched_op_e kind);
    return kind == SchedCommand || kind == SchedEvict || kind == SchedInstall;
  endfunction

  // A command or spill op on a scheduled slot writes PACE while the slot keeps its wheel node,
  // so no pop may be in flight while such an op is in the pipeline.
  always_comb begin
    owner_inflight = 1'b0;
    if (s1_valid_q && lane_kind(s1_q.kind) && s1_q.found == RunScheduled) owner_inflight = 1'b1;
    if (s2_valid_q && lane_kind(s2_q.kind) && s2_q.found == RunScheduled) owner_inflight = 1'b1;
    if (s3_valid_q && lane_kind(s3_q.kind) && s3_q.found == RunScheduled) owner_inflight = 1'b1;
    if (s4_valid_q && lane_kind(s4_q.kind) && s4_q.found == RunScheduled) owner_inflight = 1'b1;
    if (s5_valid_q && lane_kind(s5_q.kind) && s5_q.found == RunScheduled) owner_inflight = 1'b1;
  end

  function automatic logic attn_seen(logic [FlowSlotWidth-1:0] slot, logic [1:0] valid,
                                     logic [FlowSlotWidth-1:0] slots[2]);
    return (valid[0] && slots[0] == slot) || (valid[1] && slots[1] == slot);
  endfunction

  // RUN STATE AND ATTENTION
  logic       [        FlowSlotWidth-1:0] look_slot      [2];
  run_state_e                             look_state     [2];
  logic                                   look_attn      [2];
  logic                                   attn_found;
  logic       [        FlowSlotWidth-1:0] attn_slot;
  logic                                   take_pop;
  logic                                   take_attn;
  logic                                   attn_kept;
  logic                                   kept_set;
  logic                                   kept_clear;
  logic       [        FlowSlotWidth-1:0] kept_slot;
  logic                                   attn_retry;
  logic                                   any_kept;
  logic                                   retry_hold;
  logic       [        FlowSlotWidth-1:0] pop_slot;
  logic                                   pop_quiet;
  logic                                   s0_valid;
  op_t                                    s0_op;
  logic                                   retire;
  run_state_e                             retire_state;
  logic                                   own_attn;
  logic                                   clear_retire;
  logic                                   pop_live;
  logic                                   touch_issue;
  logic                                   touch_popped;
  logic                                   touch_busy;
  logic                                   touch_hold;
  logic                                   touch_far;
  logic                                   turn_start;
  logic       [$clog2(InsertDepth+1)-1:0] resched_queued;

  assign pop_live = whl_pop_valid_i && whl_pop_live_i;

  atr_sched_state #(
      .Flows(Flows)
  ) u_state (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .rs_slot_i          (rs_slot_i),
      .rs_state_o         (rs_state_o),
      .look_slot_i        (look_slot),
      .look_state_o       (look_state),
      .look_attn_o        (look_attn),
      .pop_busy_i         (pop_live),
      .pop_slot_i         (whl_pop_slot_i),
      .pop_held_i         (touch_popped),
      .issue_busy_i       (take_cmd || take_attn),
      .issue_slot_i       (s0_op.slot),
      .retire_i           (retire),
      .retire_slot_i      (s5_q.slot),
      .retire_state_i     (retire_state),
      .atn_valid_i        (atn_valid_i),
      .atn_slot_i         (atn_slot_i),
      .own_set_i          (own_attn),
      .own_set_slot_i     (s5_q.slot),
      .clear_issue_i      (take_attn),
      .clear_decide_i     (s4_valid_q && !lane_kind(s4_q.kind)),
      .clear_decide_slot_i(s4_q.slot),
      .clear_retire_i     (clear_retire),
      .scan_i             (init_done_q),
      .served_i           (take_attn && !s0_op.kept),
      .served_slot_i      (attn_slot),
      .found_o            (attn_found),
      .found_slot_o       (attn_slot),
      .kept_set_i         (kept_set),
      .kept_clear_i       (kept_clear),
      .kept_slot_i        (kept_slot),
      .retry_hold_i       (retry_hold),
      .retry_issue_i      (take_attn && s0_op.kept),
      .found_kept_o       (attn_kept),
      .found_retry_o      (attn_retry),
      .any_kept_o         (any_kept)
  );

  assign look_slot[0] = cmd_q.cmd.flow[FlowSlotWidth-1:0];
  assign look_slot[1] = attn_slot;

  // ISSUE
  logic [NumBanks-1:0] bank_open;
  logic [$clog2(GrantDepth+1)-1:0] grant_count;
  logic [$clog2(InsertDepth+1)-1:0] insert_count;
  logic [$clog2(CplDepth+1)-1:0] cpl_count;
  logic stall;

  atr_sched_issue #(
      .Flows      (Flows),
      .PopDepth   (PopDepth),
      .GrantDepth (GrantDepth),
      .InsertDepth(InsertDepth),
      .CplDepth   (CplDepth)
  ) u_issue (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .init_done_i     (init_done_q),
      .inflight_i      (inflight),
      .cmd_inflight_i  (cmd_inflight),
      .owner_inflight_i(owner_inflight),
      .grant_count_i   (grant_count),
      .insert_count_i  (insert_count),
      .cpl_count_i     (cpl_count),
      .stall_i         (stall),
      .bank_open_i     (bank_open),
      .cmd_hold_i      (cmd_hold_q),
      .cmd_slot_i      (look_slot[0]),
      .cmd_kind_i      (spill_q.kind),
      .evict_busy_i    (evict_busy),
      .restore_full_i  (restore_full),
      .published_i     (published),
      .look_state_i    (look_state),
      .attn_marked_i   (look_attn[1]),
      .attn_found_i    (attn_found),
      .attn_kept_i     (attn_kept),
      .attn_retry_i    (attn_retry),
      .attn_slot_i     (attn_slot),
      .touch_busy_i    (touch_busy),
      .touch_hold_i    (touch_hold),
      .resched_queued_i(resched_queued),
      .turn_start_i    (turn_start),
      .take_cmd_o      (take_cmd),
      .take_pop_o      (take_pop),
      .take_attn_o     (take_attn),
      .pop_slot_o      (pop_slot),
      .pop_quiet_o     (pop_quiet),
      .whl_ready_i     (whl_ready_i),
      .whl_pop_valid_o (whl_pop_valid_o),
      .whl_pop_class_o (whl_pop_class_o),
      .whl_pop_valid_i (whl_pop_valid_i),
      .pop_live_i      (pop_live),
      .whl_pop_slot_i  (whl_pop_slot_i),
      .quantum_i       (config_i.class_quantum),
      .charge_i        (s5_valid_q && s5_result_q.grant),
      .charge_class_i  (s5_result_q.pace.flow.class_id),
      .charge_bytes_i  (s5_result_q.desc.budget)
  );

  assign s0_valid = take_cmd || take_pop || take_attn;

  // An attention op on a scheduled flow is a touch.
  assign touch_issue = take_attn && look_state[1] == RunScheduled;

  always_comb begin
    s0_op         = '0;
    s0_op.now     = now_i;
    s0_op.time_ns = time_ns_i[TsWidth-1:0];
    s0_op.cmd     = cmd_q;
    s0_op.spill   = spill_q;
    if (take_cmd) begin
      case (spill_q.kind)
        LaneEvict:   s0_op.kind = SchedEvict;
        LaneInstall: s0_op.kind = SchedInstall;
        default:     s0_op.kind = SchedCommand;
      endcase
      s0_op.slot     = look_slot[0];
      s0_op.found    = look_state[0];
      s0_op.attn_hit = look_attn[0];
    end else if (take_pop) begin
      s0_op.kind  = SchedPop;
      s0_op.slot  = pop_slot;
      s0_op.found = RunScheduled;
    end else begin
      s0_op.kind  = (look_state[1] == RunScheduled) ? SchedResched : SchedWake;
      s0_op.slot  = attn_slot;
      s0_op.found = look_state[1];
      s0_op.kept  = attn_kept && look_state[1] == RunScheduled;
      // A pop that issues now left the wheel PopLatency cycles ago, no earlier than its due.
      // The wake takes that cycle as its time, so that its start and the due of its next pop
      // are spaced as two pops are.
      if (look_state[1] != RunScheduled) begin
        s0_op.now = now_i - CycleWidth'(PopLatency);
      end
    end
    s0_op.attn_hit = s0_op.attn_hit || attn_seen(s0_op.slot, atn_valid_i, atn_slot_i);
  end

  // TABLE READS
  logic  [PaceWidth-1:0] pace_rdata;
  logic                  pace_we;
  pace_t                 pace_wdata;

  // PARAM_FLOW and PARAM_PATH are read a stage after the rest, four cycles before retire, so
  // that every insertion reflects the events published up to that read.
  assign pf_re_o   = s1_valid_q;
  assign pf_addr_o = s1_q.slot;
  assign pp_re_o   = s1_valid_q;
  assign pp_addr_o = s1_q.slot;
  assign dc_re_o   = s0_valid;
  assign dc_addr_o = s0_op.slot;

  atr_sched_pace #(
      .Flows(Flows),
      .Width(PaceWidth)
  ) u_pace (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .sweep_i    (sweeping && 32'(sweep_q) < Flows / NumBanks),
      .sweep_row_i(sweep_q[RowWidth-1:0]),
      .rd_valid_i (s0_valid),
      .rd_slot_i  (s0_op.slot),
      .rd_data_o  (pace_rdata),
      .wr_valid_i (pace_we),
      .wr_slot_i  (s5_q.slot),
      .wr_data_i  (pace_wdata),
      .bank_open_o(bank_open)
  );

  // STAGE SHIFT
  // Every op moves one stage per clock. Holding is done at issue by credits, so no stage ever
  // stalls.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      s4_valid_q <= 1'b0;
      s5_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= s0_valid;
      s2_valid_q <= s1_valid_q;
      s3_valid_q <= s2_valid_q;
      s4_valid_q <= s3_valid_q;
      s5_valid_q <= s4_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s1_q            <= s0_op;
    s2_q            <= s1_q;
    s3_q            <= s2_q;
    s4_q            <= s3_q;
    s5_q            <= s4_q;
    s1_q.attn_hit   <= s0_op.attn_hit;
    s1_q.late_event <= 1'b0;
    s2_q.late_event <= 1'b0;
    s3_q.late_event <= atn_valid_i[0] && atn_slot_i[0] == s2_q.slot;
    s4_q.late_event <= s3_q.late_event || (atn_valid_i[0] && atn_slot_i[0] == s3_q.slot);
    s5_q.late_event <= s4_q.late_event || (atn_valid_i[0] && atn_slot_i[0] == s4_q.slot);
    s2_q.attn_hit   <= s1_q.attn_hit || attn_seen(s1_q.slot, atn_valid_i, atn_slot_i);
    s3_q.attn_hit   <= s2_q.attn_hit || attn_seen(s2_q.slot, atn_valid_i, atn_slot_i);
    s4_q.attn_hit   <= s3_q.attn_hit || attn_seen(s3_q.slot, atn_valid_i, atn_slot_i);
    s5_q.attn_hit   <= s4_q.attn_hit || attn_seen(s4_q.slot, atn_valid_i, atn_slot_i);
  end

  // S1 TO S4
  atr_sched_decide #(
      .Flows   (Flows),
      .Paths   (Paths),
      .PathEn  (PathEn),
      .pace_t  (pace_t),
      .op_t    (op_t),
      .result_t(result_t)
  ) u_decide (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .now_i      (now_i),
      .atn_valid_i(atn_valid_i),
      .atn_slot_i (atn_slot_i),
      .s1_valid_i (s1_valid_q),
      .s2_valid_i (s2_valid_q),
      .s3_valid_i (s3_valid_q),
      .s4_valid_i (s4_valid_q),
      .s5_valid_i (s5_valid_q),
      .s1_op_i    (s1_q),
      .s2_op_i    (s2_q),
      .s3_op_i    (s3_q),
      .s4_op_i    (s4_q),
      .pace_i     (pace_t'(pace_rdata)),
      .pf_rdata_i (pf_rdata_i),
      .pp_rdata_i (pp_rdata_i),
      .dc_rdata_i (dc_rdata_i),
      .profile_i  (profile_i),
      .restore_i  (restore),
      .result_o   (s5_result_q),
      .touch_far_o(touch_far)
  );

  // A touch that retries a kept reschedule holds class choice from S3, as one that moves its
  // node for a probe request does.
  logic kept_far;

  assign kept_far = (s3_valid_q && s3_q.kind == SchedResched && s3_q.kept) ||
                    (s4_valid_q && s4_q.kind == SchedResched && s4_q.kept);

  // S5 RETIRE
  atr_sched_retire #(
      .Flows      (Flows),
      .Paths      (Paths),
      .GrantDepth (GrantDepth),
      .InsertDepth(InsertDepth),
      .CplDepth   (CplDepth),
      .pace_t     (pace_t),
      .op_t       (op_t),
      .result_t   (result_t)
  ) u_retire (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .now_i             (now_i),
      .sweeping_i        (sweeping),
      .sweep_slot_i      (sweep_q[FlowSlotWidth-1:0]),
      .pf_we_i           (pf_we_i),
      .pf_waddr_i        (pf_waddr_i),
      .s5_valid_i        (s5_valid_q),
      .s5_op_i           (s5_q),
      .s5_result_i       (s5_result_q),
      .retire_o          (retire),
      .retire_state_o    (retire_state),
      .own_attn_o        (own_attn),
      .clear_retire_o    (clear_retire),
      .turn_start_o      (turn_start),
      .pace_we_o         (pace_we),
      .pace_wdata_o      (pace_wdata),
      .touch_issue_i     (touch_issue),
      .touch_issue_slot_i(attn_slot),
      .touch_far_i       (touch_far || kept_far),
      .pop_live_i        (pop_live),
      .pop_slot_i        (whl_pop_slot_i),
      .pop_quiet_i       (pop_quiet),
      .touch_popped_o    (touch_popped),
      .touch_busy_o      (touch_busy),
      .touch_hold_o      (touch_hold),
      .resched_queued_o  (resched_queued),
      .resched_refused_i (whl_resched_refused_i),
      .any_kept_i        (any_kept),
      .kept_set_o        (kept_set),
      .kept_clear_o      (kept_clear),
      .kept_slot_o       (kept_slot),
      .retry_hold_o      (retry_hold),
      .whl_ins_valid_o   (whl_ins_valid_o),
      .whl_ins_ready_i   (whl_ins_ready_i),
      .whl_ins_slot_o    (whl_ins_slot_o),
      .whl_ins_due_o     (whl_ins_due_o),
      .whl_ins_class_o   (whl_ins_class_o),
      .whl_ins_resched_o (whl_ins_resched_o),
      .insert_count_o    (insert_count),
      .gr_we_o           (gr_we_o),
      .gr_addr_o         (gr_addr_o),
      .gr_wdata_o        (gr_wdata_o),
      .arm_valid_o       (arm_valid_o),
      .arm_slot_o        (arm_slot_o),
      .arm_time_o        (arm_time_o),
      .m_gnt_tvalid_o    (m_gnt_tvalid_o),
      .m_gnt_tready_i    (m_gnt_tready_i),
      .m_gnt_tdata_o     (m_gnt_tdata_o),
      .grant_count_o     (grant_count),
      .stall_o           (stall),
      .cpl_valid_o       (cpl_valid_o),
      .cpl_ready_i       (cpl_ready_i),
      .cpl_o             (cpl_o),
      .cpl_count_o       (cpl_count),
      .cnt_inc_o         (cnt_inc_o),
      .grant_bytes_o     (grant_bytes_o)
  );

  // SPILL RECORDS
  atr_sched_record #(
      .Paths   (Paths),
      .op_t    (op_t),
      .result_t(result_t)
  ) u_record (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .init_done_i       (init_done_q),
      .take_evict_i      (take_cmd && spill_q.kind == LaneEvict),
      .take_install_i    (take_cmd && spill_q.kind == LaneInstall),
      .s5_valid_i        (s5_valid_q),
      .s5_op_i           (s5_q),
      .s5_result_i       (s5_result_q),
      .evict_busy_o      (evict_busy),
      .restore_full_o    (restore_full),
      .published_o       (published),
      .restore_o         (restore),
      .evict_beat_valid_o(evict_beat_valid_o),
      .evict_beat_ready_i(evict_beat_ready_i),
      .evict_beat_o      (evict_beat_o),
      .install_valid_i   (install_valid_i),
      .install_ready_o   (install_ready_o),
      .install_i         (install_i),
      .event_installed_i (event_installed_i),
      .install_done_o    (install_done_o)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  logic s0_slot_in_flight;

  // A touch writes nothing, so the pop of its node may issue beside it.
  function automatic logic holds_slot(logic valid, sched_op_e kind, logic [FlowSlotWidth-1:0] slot,
                                      logic [FlowSlotWidth-1:0] issue_slot);
    return valid && slot == issue_slot && kind != SchedResched;
  endfunction

  assign s0_slot_in_flight = holds_slot(
      s1_valid_q, s1_q.kind, s1_q.slot, s0_op.slot
  ) || holds_slot(
      s2_valid_q, s2_q.kind, s2_q.slot, s0_op.slot
  ) || holds_slot(
      s3_valid_q, s3_q.kind, s3_q.slot, s0_op.slot
  ) || holds_slot(
      s4_valid_q, s4_q.kind, s4_q.slot, s0_op.slot
  ) || holds_slot(
      s5_valid_q, s5_q.kind, s5_q.slot, s0_op.slot
  );
`endif

  `ATR_ASSERT(NoGrantBeforeInit_A,
              !init_done_q |-> !m_gnt_tvalid_o && !cmd_ready_o && !whl_pop_valid_o)
  `ATR_ASSERT(PopNeverEarly_A, pop_live |-> $signed(now_i - whl_pop_due_i) >= 0)
  `ATR_ASSERT(NoPopBesideOwner_A, owner_inflight |-> !whl_pop_valid_o && !whl_pop_valid_i)
  `ATR_ASSERT(NoPopBesideReschedule_A, resched_queued != '0 |-> !whl_pop_valid_o)
  `ATR_ASSERT(SlotOncePerPipeline_A, s0_valid |-> !s0_slot_in_flight)
  `ATR_ASSERT(InstallComplete_A,
              s0_valid && s0_op.kind == SchedInstall |-> restore_full && published)

  if (!PathEn) begin : gen_no_probe
    `ATR_ASSERT(NoProbeWithoutPathUnit_A, !(m_gnt_tvalid_o && m_gnt_tdata_o.probe))
  end

endmodule
