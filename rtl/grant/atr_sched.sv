// Grant lane scheduler: class choice, pacing decisions, grants and wheel reinsertion.
`include "atr_assert.svh"

module atr_sched
  import atr_pkg::*;
  import atr_sched_pkg::*;
  import atr_spill_pkg::spill_record_t;
  import atr_spill_pkg::spill_evict_beat_t;
  import atr_spill_pkg::spill_install_beat_t;
  import atr_spill_pkg::RecordBeats;
  import atr_spill_pkg::RecordBits;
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
  localparam int unsigned AttnForceCycles = 63;
  localparam int unsigned PopTurnCycles = 8;
  localparam int unsigned RowWidth = FlowSlotWidth - 2;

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
  logic           evict_busy_q;  // an evict is in the pipeline or its beats are leaving
  logic           restore_full_q;  // every beat of an install has arrived
  logic           published_q;  // the event lane has published the same install
  sched_restore_t restore_q;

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
  // The op travels whole and the retire stage needs only a few of its fields.
  /* verilator lint_off UNUSEDSIGNAL */
  op_t           s5_q;
  /* verilator lint_on UNUSEDSIGNAL */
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

  // TOUCH STATE
  logic                                   touch_issue;
  logic                                   touch_retire;
  logic                                   touch_popped;
  logic                                   touch_cancel;
  logic                                   touch_dropped;
  logic                                   touch_move;
  logic                                   touch_leaves;
  logic                                   touch_far;
  logic                                   touch_hold;
  logic                                   touch_busy_q;
  logic                                   touch_queued_q;
  logic                                   touch_cancel_q;
  logic       [        FlowSlotWidth-1:0] touch_slot_q;

  // INSERTION QUEUE HEAD
  logic       [$clog2(InsertDepth+1)-1:0] resched_queued_q;
  logic                                   head_resched;
  logic       [        FlowSlotWidth-1:0] head_slot;
  logic                                   head_drop;
  logic                                   head_hold;

  // RUN STATE AND ATTENTION
  logic       [        FlowSlotWidth-1:0] look_slot        [2];
  run_state_e                             look_state       [2];
  logic                                   look_attn        [2];
  logic                                   attn_found;
  logic       [        FlowSlotWidth-1:0] attn_slot;
  logic                                   take_pop;
  logic                                   take_attn;
  logic                                   s0_valid;
  op_t                                    s0_op;
  logic                                   retire;
  run_state_e                             retire_state;
  logic                                   own_attn;
  logic                                   clear_retire;
  logic                                   pop_live;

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
      .served_i           (take_attn),
      .served_slot_i      (attn_slot),
      .found_o            (attn_found),
      .found_slot_o       (attn_slot)
  );

  assign look_slot[0] = cmd_q.cmd.flow[FlowSlotWidth-1:0];
  assign look_slot[1] = attn_slot;

  // POP RESULTS
  logic [     FlowSlotWidth-1:0] pop_fifo_slot;
  logic                          pop_fifo_valid;
  logic [$clog2(PopDepth+1)-1:0] pop_fifo_count;
  logic                          pop_fifo_ready;
  logic [$clog2(PopDepth+1)-1:0] pop_outstanding_q;
  logic                          pop_head_valid;
  logic [     FlowSlotWidth-1:0] pop_head_slot;
  logic                          drr_enable;

  assign pop_head_valid = pop_fifo_valid || pop_live;
  assign pop_head_slot  = pop_fifo_valid ? pop_fifo_slot : whl_pop_slot_i;

  atr_fifo #(
      .DEPTH(PopDepth),
      .WIDTH(FlowSlotWidth)
  ) u_pop_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (pop_live && (pop_fifo_valid || !take_pop)),
      .in_ready_o (pop_fifo_ready),
      .in_data_i  (whl_pop_slot_i),
      .out_valid_o(pop_fifo_valid),
      .out_ready_i(take_pop && pop_fifo_valid),
      .out_data_o (pop_fifo_slot),
      .count_o    (pop_fifo_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pop_outstanding_q <= '0;
    end else begin
      pop_outstanding_q <= pop_outstanding_q + whl_pop_valid_o - whl_pop_valid_i;
    end
  end

  // ISSUE
  logic [NumBanks-1:0] bank_open;
  logic [1:0] cmd_bank;
  logic [1:0] attn_bank;
  logic [1:0] pop_bank;
  logic [$clog2(GrantDepth+1)-1:0] grant_count;
  logic [$clog2(InsertDepth+1)-1:0] insert_count;
  logic [$clog2(CplDepth+1)-1:0] cpl_count;
  logic stall_q;
  logic lane_open;
  logic pop_quiet;
  logic owner_turn;
  logic touch_open;
  logic cmd_ready_to_issue;
  logic attn_ready_to_issue;
  logic pop_ready_to_issue;
  logic owner_waiting;
  logic lane_op_ready;
  logic [5:0] attn_wait_q;
  logic attn_force;
  logic [$clog2(PopTurnCycles+1)-1:0] pop_turn_q;

  assign lane_open = init_done_q && !stall_q &&
                     (32'(grant_count) + 32'(inflight) < GrantDepth) &&
                     (32'(insert_count) + 32'(inflight) < InsertDepth);

  assign pop_quiet = (pop_outstanding_q == '0) && !whl_pop_valid_i;

  // An op on a scheduled slot also waits out the pop turn, in which class choice may pop in
  // the issue cycle. A touch needs no quiet wheel to issue, only to hand its reschedule over.
  assign owner_turn = pop_quiet && (pop_turn_q == '0) && !touch_busy_q;
  assign touch_open = !touch_busy_q && (pop_turn_q == '0) && !owner_inflight && !owner_waiting &&
                      (resched_queued_q == '0);

  assign cmd_bank = pace_bank(FlowIdWidth'(look_slot[0]));
  assign attn_bank = pace_bank(FlowIdWidth'(attn_slot));
  assign pop_bank = pace_bank(FlowIdWidth'(pop_head_slot));

  assign lane_op_ready = (32'(cpl_count) + 32'(cmd_inflight) < CplDepth) &&
                         (spill_q.kind != LaneEvict || !evict_busy_q) &&
                         (spill_q.kind != LaneInstall || (restore_full_q && published_q));

  assign cmd_ready_to_issue = cmd_hold_q && look_state[0] != RunPipeline && lane_op_ready &&
                              bank_open[cmd_bank] &&
                              (look_state[0] != RunScheduled || owner_turn);

  assign attn_ready_to_issue = attn_found && look_attn[1] && look_state[1] != RunPipeline &&
                               bank_open[attn_bank] &&
                               (look_state[1] != RunScheduled || touch_open);

  assign pop_ready_to_issue = pop_head_valid && bank_open[pop_bank];

  // A command that cannot issue for want of completion room, or that waits for a touch, must
  // not hold up the pops.
  assign owner_waiting = cmd_hold_q && look_state[0] == RunScheduled && lane_op_ready &&
                         !touch_busy_q;

  assign attn_force = attn_wait_q == 6'(AttnForceCycles);

  // Commands first, then a forced attention op, then pops, then attention in empty slots.
  always_comb begin
    take_cmd  = 1'b0;
    take_pop  = 1'b0;
    take_attn = 1'b0;
    if (lane_open) begin
      if (cmd_ready_to_issue) begin
        take_cmd = 1'b1;
      end else if (attn_force && attn_ready_to_issue) begin
        take_attn = 1'b1;
      end else if (pop_ready_to_issue) begin
        take_pop = 1'b1;
      end else if (attn_ready_to_issue) begin
        take_attn = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      attn_wait_q <= '0;
    end else if (take_attn) begin
      attn_wait_q <= '0;
    end else if (attn_found && !attn_force) begin
      attn_wait_q <= attn_wait_q + 1'b1;
    end
  end

  assign s0_valid = take_cmd || take_pop || take_attn;

  // TOUCH
  // An attention op on a scheduled flow is a touch. Only one is active at a time, from its
  // issue until its reschedule has left the insertion queue. The pop of its node may return
  // meanwhile and is decided as usual, so the touch then moves nothing.
  assign touch_issue = take_attn && look_state[1] == RunScheduled;
  assign touch_retire = s5_valid_q && s5_q.kind == SchedResched;
  assign touch_popped = touch_busy_q && pop_live && whl_pop_slot_i == touch_slot_q;
  assign touch_cancel = touch_cancel_q || touch_popped;
  assign touch_dropped = touch_retire && touch_cancel;
  assign touch_leaves  = (touch_retire && !touch_move) ||
                         (touch_queued_q && head_resched && head_slot == touch_slot_q &&
                          (head_drop || (whl_ins_valid_o && whl_ins_ready_i)));
  assign touch_hold = touch_far || (touch_retire && s5_result_q.resched);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      touch_busy_q   <= 1'b0;
      touch_queued_q <= 1'b0;
      touch_cancel_q <= 1'b0;
    end else if (touch_issue) begin
      // The run state read at issue does not yet show a pop of the slot returning this cycle.
      touch_busy_q   <= 1'b1;
      touch_queued_q <= 1'b0;
      touch_cancel_q <= pop_live && whl_pop_slot_i == attn_slot;
    end else begin
      if (touch_popped) begin
        touch_cancel_q <= 1'b1;
      end
      if (touch_move) begin
        touch_queued_q <= 1'b1;
      end
      if (touch_leaves) begin
        touch_busy_q   <= 1'b0;
        touch_queued_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (touch_issue) begin
      touch_slot_q <= attn_slot;
    end
  end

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
      s0_op.slot  = pop_head_slot;
      s0_op.found = RunScheduled;
    end else begin
      s0_op.kind  = (look_state[1] == RunScheduled) ? SchedResched : SchedWake;
      s0_op.slot  = attn_slot;
      s0_op.found = look_state[1];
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
      .restore_i  (restore_q),
      .result_o   (s5_result_q),
      .touch_far_o(touch_far)
  );

  // S5 RETIRE
  logic earlier;
  logic moved_earlier;
  logic resched_now;
  logic reset_attn;
  logic lane_on_scheduled;
  logic insert_now;
  logic insert_direct;
  logic insert_queue;
  logic [FlowSlotWidth-1:0] insert_slot;
  logic [CycleWidth-1:0] insert_due;
  logic [ClassWidth-1:0] insert_class;

  // An early pop keeps the earlier of its two dues and writes v only when it moved. A touch
  // moves its node only for a waiting probe or an earlier due.
  assign moved_earlier = $signed(s5_result_q.due - s5_result_q.due_before) < 0;
  assign earlier = s5_result_q.recompute && moved_earlier;
  assign touch_move = touch_retire && s5_result_q.resched && !touch_cancel &&
                      (s5_result_q.probe_waiting || moved_earlier);
  assign resched_now = s5_result_q.resched && (s5_q.kind != SchedResched || touch_move);

  // A touch overtaken by the pop of its own node leaves the slot to that pop.
  assign retire = s5_valid_q && !touch_dropped;
  assign retire_state = s5_result_q.state;

  // An op that leaves its flow scheduled after the event lane set attention past its PARAM read
  // sets the bit again, which its S4 clear dropped, so a touch reads the new probe request or
  // gap.
  assign reset_attn = retire && retire_state == RunScheduled && !lane_on_scheduled &&
                      s5_q.late_event;
  assign own_attn = (s5_valid_q && s5_result_q.own_attn) || reset_attn;
  assign pace_we = s5_valid_q && (s5_result_q.pace_we || earlier);

  // An op that leaves its flow scheduled clears the flow's bit at retire and drops a doorbell
  // set of that cycle. The flow's next pop reads every table after this cycle, and a set here
  // would otherwise start a reschedule op that stops every pop. A command or spill op that
  // found the flow scheduled evaluated nothing, so a bit set while it ran stays for the
  // attention server.
  assign lane_on_scheduled = lane_kind(s5_q.kind) && s5_q.found == RunScheduled;
  assign clear_retire = retire && retire_state == RunScheduled && !lane_on_scheduled &&
                        !s5_q.late_event;

  // An evict carries the row as it found it into the record and leaves the slot without a
  // live flow.
  always_comb begin
    pace_wdata = s5_result_q.pace;
    if (s5_result_q.evict) begin
      pace_wdata.flow.live = 1'b0;
    end
  end

  assign insert_now   = s5_valid_q && (s5_result_q.insert || resched_now);
  assign insert_slot  = s5_q.slot;
  assign insert_class = s5_result_q.pace.flow.class_id;

  always_comb begin
    if (resched_now) begin
      insert_due = now_i;
    end else if (s5_result_q.recompute && !earlier) begin
      insert_due = s5_result_q.due_before;
    end else begin
      insert_due = s5_result_q.due;
    end
  end

  // WHEEL INSERTION
  // Reschedules and early pops always go through the queue, so the compare that picks the due
  // stays off the wheel's input path.
  logic                                         ins_fifo_valid;
  logic                                         ins_fifo_ready;
  logic [FlowSlotWidth+CycleWidth+ClassWidth:0] ins_fifo_data;

  assign insert_direct = s5_valid_q && s5_result_q.insert && !s5_result_q.recompute &&
                         !ins_fifo_valid;
  assign insert_queue = insert_now && (ins_fifo_valid || resched_now ||
                                       s5_result_q.recompute || !whl_ins_ready_i);

  atr_fifo #(
      .DEPTH(InsertDepth),
      .WIDTH(FlowSlotWidth + CycleWidth + ClassWidth + 1)
  ) u_ins_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (insert_queue),
      .in_ready_o (ins_fifo_ready),
      .in_data_i  ({insert_slot, insert_due, insert_class, resched_now}),
      .out_valid_o(ins_fifo_valid),
      .out_ready_i((whl_ins_valid_o && whl_ins_ready_i) || head_drop),
      .out_data_o (ins_fifo_data),
      .count_o    (insert_count)
  );

  // A reschedule goes to the wheel only while no pop is in flight, so the wheel never judges
  // the old node live before the reschedule and returns it after. Class choice is held
  // meanwhile. A touch whose node has been popped in the meantime is dropped instead.
  assign head_resched = ins_fifo_data[0];
  assign head_slot = ins_fifo_data[FlowSlotWidth+CycleWidth+ClassWidth:CycleWidth+ClassWidth+1];
  assign head_drop    = ins_fifo_valid && head_resched && touch_queued_q && head_slot == touch_slot_q &&
                        touch_cancel;
  assign head_hold = head_resched && !pop_quiet;

  always_comb begin
    if (ins_fifo_valid) begin
      whl_ins_valid_o = !head_drop && !head_hold;
      {whl_ins_slot_o, whl_ins_due_o, whl_ins_class_o, whl_ins_resched_o} = ins_fifo_data;
    end else begin
      whl_ins_valid_o   = insert_direct;
      whl_ins_slot_o    = insert_slot;
      whl_ins_due_o     = insert_due;
      whl_ins_class_o   = insert_class;
      whl_ins_resched_o = 1'b0;
    end
  end

  // GRANTED WRITES
  always_comb begin
    if (sweeping) begin
      gr_we_o   = '1;
      gr_addr_o = sweep_q[FlowSlotWidth-1:0];
      for (int unsigned p = 0; p < Paths; p++) begin
        gr_wdata_o[p] = '0;
      end
    end else begin
      gr_we_o   = s5_valid_q ? s5_result_q.granted_we : '0;
      gr_addr_o = s5_q.slot;
      for (int unsigned p = 0; p < Paths; p++) begin
        gr_wdata_o[p].granted  = s5_result_q.pace.granted[p];
        gr_wdata_o[p].start_ns = s5_result_q.pace.start_ns[p];
      end
    end
  end

  // TIMER ARMING
  // The start time written to GRANTED is the op's own time stamp.
  assign arm_valid_o = s5_valid_q && s5_result_q.arm;
  assign arm_slot_o  = s5_q.slot;
  assign arm_time_o  = s5_q.time_ns;

  // GRANTS
  logic grant_fifo_ready;
  logic grant_fifo_valid;
  logic grant_accept;

  atr_fifo #(
      .DEPTH(GrantDepth),
      .WIDTH($bits(grant_desc_t))
  ) u_grant_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (s5_valid_q && s5_result_q.grant),
      .in_ready_o (grant_fifo_ready),
      .in_data_i  (s5_result_q.desc),
      .out_valid_o(grant_fifo_valid),
      .out_ready_i(m_gnt_tready_i),
      .out_data_o (m_gnt_tdata_o),
      .count_o    (grant_count)
  );

  assign m_gnt_tvalid_o = grant_fifo_valid;
  assign grant_accept   = m_gnt_tvalid_o && m_gnt_tready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stall_q <= 1'b0;
    end else begin
      stall_q <= m_gnt_tvalid_o && !m_gnt_tready_i;
    end
  end

  // COMPLETIONS
  logic cpl_fifo_ready;

  atr_fifo #(
      .DEPTH(CplDepth),
      .WIDTH($bits(cpl_t))
  ) u_cpl_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (s5_valid_q && s5_result_q.cpl),
      .in_ready_o (cpl_fifo_ready),
      .in_data_i  (s5_result_q.cpl_data),
      .out_valid_o(cpl_valid_o),
      .out_ready_i(cpl_ready_i),
      .out_data_o (cpl_o),
      .count_o    (cpl_count)
  );

  // A reschedule still queued for the wheel names the old node, so that node must not be popped
  // before the reschedule arrives.

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resched_queued_q <= '0;
    end else begin
      resched_queued_q <= resched_queued_q + (insert_queue && resched_now) -
                          ((whl_ins_valid_o && whl_ins_ready_i && whl_ins_resched_o) ||
                           head_drop);
    end
  end

  // EVICT RECORD
  // An evict is followed by no other evict until its 16 beats have left. Only the grant lane's
  // fields are held, and the beats carry 0 in every other bit.
  localparam int unsigned BeatWidth = RecordBits / RecordBeats;
  localparam int unsigned BeatIdxWidth = $clog2(RecordBeats);

  logic                              evict_out_q;
  logic           [BeatIdxWidth-1:0] evict_beat_q;
  logic           [  WbIdxWidth-1:0] evict_entry_q;
  logic                              evict_work_q;
  logic           [    GenWidth-1:0] evict_gen_q;
  logic           [    PosWidth-1:0] evict_count_q;
  sched_restore_t                    evict_fields_q;
  sched_restore_t                    evict_fields_d;
  spill_record_t                     evict_record;
  logic           [  RecordBits-1:0] evict_flat;
  logic                              evict_retire;
  logic                              evict_last;

  assign evict_retire = s5_valid_q && s5_result_q.evict;
  assign evict_last   = evict_beat_valid_o && evict_beat_ready_i &&
                        32'(evict_beat_q) == RecordBeats - 1;

  always_comb begin
    evict_fields_d        = '0;
    evict_fields_d.pace   = s5_result_q.pace.flow;
    evict_fields_d.choice = s5_result_q.choice;
    for (int unsigned p = 0; p < Paths; p++) begin
      evict_fields_d.granted[p].granted  = s5_result_q.pace.granted[p];
      evict_fields_d.granted[p].start_ns = s5_result_q.pace.start_ns[p];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evict_busy_q <= 1'b0;
      evict_out_q  <= 1'b0;
      evict_beat_q <= '0;
    end else begin
      if (take_cmd && spill_q.kind == LaneEvict) begin
        evict_busy_q <= 1'b1;
      end else if (evict_last) begin
        evict_busy_q <= 1'b0;
      end
      if (evict_retire) begin
        evict_out_q  <= 1'b1;
        evict_beat_q <= '0;
      end else if (evict_beat_valid_o && evict_beat_ready_i) begin
        evict_out_q  <= !evict_last;
        evict_beat_q <= evict_beat_q + 1'b1;
      end
    end
  end

  // The lane's share of the work flag is the backlog, against the count the evict found in the
  // doorbell path.
  always_ff @(posedge clk_i) begin
    if (evict_retire) begin
      evict_fields_q <= evict_fields_d;
      evict_gen_q    <= s5_q.spill.gen;
      evict_count_q  <= s5_q.spill.count;
      evict_entry_q  <= s5_q.spill.entry;
      evict_work_q   <= s5_q.spill.count != s5_result_q.pace.flow.granted;
    end
  end

  always_comb begin
    evict_record                                 = '0;
    evict_record.head.gen                        = evict_gen_q;
    evict_record.head.count                      = evict_count_q;
    evict_record.head.granted                    = evict_fields_q.pace.granted;
    evict_record.body.pace                       = evict_fields_q.pace;
    evict_record.body.granted                    = evict_fields_q.granted;
    evict_record.pad[$bits(choice_record_t)-1:0] = evict_fields_q.choice;
  end

  assign evict_flat = evict_record;

  always_comb begin
    evict_beat_o       = '0;
    evict_beat_o.entry = evict_entry_q;
    evict_beat_o.beat  = evict_beat_q;
    evict_beat_o.work  = evict_work_q && 32'(evict_beat_q) == RecordBeats - 1;
    for (int unsigned k = 0; k < RecordBeats; k++) begin
      if (32'(evict_beat_q) == k) begin
        evict_beat_o.data = evict_flat[k*BeatWidth+:BeatWidth];
      end
    end
  end

  assign evict_beat_valid_o = evict_out_q;

  // INSTALL RECORD
  // The grant lane's fields are taken from the beats as they pass and held until the install
  // op has read them.
  sched_restore_t restore_d;
  logic           install_take;

  assign install_ready_o = init_done_q && !restore_full_q;
  assign install_take    = install_valid_i && install_ready_o;

  always_comb begin
    spill_record_t                  held;
    logic          [RecordBits-1:0] flat;

    held                                 = '0;
    held.body.pace                       = restore_q.pace;
    held.body.granted                    = restore_q.granted;
    held.pad[$bits(choice_record_t)-1:0] = restore_q.choice;
    flat                                 = held;
    for (int unsigned k = 0; k < RecordBeats; k++) begin
      if (32'(install_i.beat) == k) begin
        flat[k*BeatWidth+:BeatWidth] = install_i.data;
      end
    end
    held              = flat;
    restore_d.pace    = held.body.pace;
    restore_d.granted = held.body.granted;
    restore_d.choice  = held.pad[$bits(choice_record_t)-1:0];
  end

  // The install op waits until the event lane has published PARAM_FLOW and PARAM_PATH from the
  // same record, because its attention may grant at once and a grant reads both tables. The
  // event lane holds the slot's other ops until install_done_o, so they read GRANTED restored.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      published_q <= 1'b0;
    end else if (event_installed_i) begin
      published_q <= 1'b1;
    end else if (take_cmd && spill_q.kind == LaneInstall) begin
      published_q <= 1'b0;
    end
  end

  assign install_done_o = s5_valid_q && s5_q.kind == SchedInstall;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restore_full_q <= 1'b0;
    end else if (install_take && install_i.last) begin
      restore_full_q <= 1'b1;
    end else if (s5_valid_q && s5_q.kind == SchedInstall) begin
      restore_full_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (install_take) begin
      restore_q <= restore_d;
    end
  end

  // CLASS CHOICE
  // After an owner op, or a touch that held class choice, pops run for PopTurnCycles before
  // either may hold them again, so attention and commands on scheduled flows cannot hold every
  // other flow off.
  logic owner_retire;
  logic turn_start;
  logic class_hold;  // every class held, for an op that shares a slot with its wheel node

  assign owner_retire = s5_valid_q && lane_kind(s5_q.kind) && s5_q.found == RunScheduled;
  assign turn_start   = owner_retire || (touch_retire && s5_result_q.resched);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pop_turn_q <= '0;
    end else if (turn_start) begin
      pop_turn_q <= ($clog2(PopTurnCycles + 1))'(PopTurnCycles);
    end else if (pop_turn_q != '0 && resched_queued_q == '0) begin
      pop_turn_q <= pop_turn_q - 1'b1;
    end
  end

  assign class_hold = owner_inflight || (owner_waiting && pop_turn_q == '0) || touch_hold ||
                      (resched_queued_q != '0);
  assign drr_enable = init_done_q && !class_hold &&
                      (32'(pop_fifo_count) + 32'(pop_outstanding_q) < PopDepth);

  atr_sched_drr u_drr (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .enable_i      (drr_enable),
      .ready_i       (whl_ready_i),
      .quantum_i     (config_i.class_quantum),
      .charge_i      (s5_valid_q && s5_result_q.grant),
      .charge_class_i(s5_result_q.pace.flow.class_id),
      .charge_bytes_i(s5_result_q.desc.budget),
      .pop_valid_o   (whl_pop_valid_o),
      .pop_class_o   (whl_pop_class_o)
  );

  // COUNTERS
  always_comb begin
    cnt_inc_o = '0;
    cnt_inc_o[CntGrants] = grant_accept && !m_gnt_tdata_o.probe;
    cnt_inc_o[CntProbeGrants] = grant_accept && m_gnt_tdata_o.probe;
    cnt_inc_o[CntGrantBytesLow] = grant_accept && !m_gnt_tdata_o.probe;
  end

  assign grant_bytes_o = grant_accept ? m_gnt_tdata_o.budget : '0;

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

  logic arm_written;

  always_comb begin
    arm_written = 1'b0;
    for (int unsigned p = 0; p < Paths; p++) begin
      if (32'(s5_result_q.desc.path) == p && gr_we_o[p] && gr_addr_o == arm_slot_o &&
          gr_wdata_o[p].start_ns == arm_time_o) begin
        arm_written = 1'b1;
      end
    end
  end
`endif

  `ATR_ASSERT(GrantHeld_A, m_gnt_tvalid_o && !m_gnt_tready_i |=> m_gnt_tvalid_o && $stable
                           (m_gnt_tdata_o))
  `ATR_ASSERT(CplHeld_A, cpl_valid_o && !cpl_ready_i |=> cpl_valid_o && $stable(cpl_o))
  `ATR_ASSERT(InsertHeld_A, whl_ins_valid_o && !whl_ins_ready_i |=> whl_ins_valid_o && $stable
                            ({whl_ins_slot_o, whl_ins_due_o, whl_ins_class_o, whl_ins_resched_o}))
  `ATR_ASSERT(NoGrantBeforeInit_A,
              !init_done_q |-> !m_gnt_tvalid_o && !cmd_ready_o && !whl_pop_valid_o)
  `ATR_ASSERT(GrantQueueRoom_A, s5_valid_q && s5_result_q.grant |-> grant_fifo_ready)
  `ATR_ASSERT(InsertQueueRoom_A, insert_queue |-> ins_fifo_ready)
  `ATR_ASSERT(CplQueueRoom_A, s5_valid_q && s5_result_q.cpl |-> cpl_fifo_ready)
  `ATR_ASSERT(PopQueueRoom_A, pop_live && (pop_fifo_valid || !take_pop) |-> pop_fifo_ready)
  `ATR_ASSERT(PopNeverEarly_A, pop_live |-> $signed(now_i - whl_pop_due_i) >= 0)
  `ATR_ASSERT(NoPopBesideOwner_A, owner_inflight |-> !whl_pop_valid_o && !whl_pop_valid_i)
  `ATR_ASSERT(NoPopBesideReschedule_A, resched_queued_q != '0 |-> !whl_pop_valid_o)
  `ATR_ASSERT(ReschedWhenQuiet_A, whl_ins_valid_o && whl_ins_resched_o |-> pop_quiet)
  `ATR_ASSERT(TouchWritesNothing_A,
              touch_retire |-> !pace_we && gr_we_o == '0 && !s5_result_q.grant && !s5_result_q.cpl)
  `ATR_ASSERT(TouchAlone_A, touch_issue |-> !touch_busy_q)
  `ATR_ASSERT(SlotOncePerPipeline_A, s0_valid |-> !s0_slot_in_flight)
  `ATR_ASSERT(ArmWithGranted_A, arm_valid_o |-> arm_written)
  `ATR_ASSERT(ProbeBudgetZero_A,
              m_gnt_tvalid_o && m_gnt_tdata_o.probe |-> m_gnt_tdata_o.budget == '0)
  `ATR_ASSERT(EvictBeatHeld_A,
              evict_beat_valid_o && !evict_beat_ready_i |=> evict_beat_valid_o && $stable
              (evict_beat_o))
  `ATR_ASSERT(OneEvictRecord_A, evict_retire |-> !evict_out_q)
  `ATR_ASSERT(
      EvictNoGrant_A,
      s5_valid_q && s5_result_q.evict |-> !s5_result_q.grant && !s5_result_q.insert && s5_result_q.granted_we == '0)
  `ATR_ASSERT(InstallPublishedOnce_A, event_installed_i |-> !published_q)
  `ATR_ASSERT(InstallComplete_A,
              s0_valid && s0_op.kind == SchedInstall |-> restore_full_q && published_q)
  `ATR_ASSERT(InstallBeatsInOrder_A,
              install_take |-> install_i.last == (32'(install_i.beat) == RecordBeats - 1))

  if (!PathEn) begin : gen_no_probe
    `ATR_ASSERT(NoProbeWithoutPathUnit_A, !(m_gnt_tvalid_o && m_gnt_tdata_o.probe))
  end

endmodule
