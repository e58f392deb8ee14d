// Retire stage of the grant lane scheduler: table writes, grants, completions and wheel inserts.
`include "atr_assert.svh"

module atr_sched_retire
  import atr_pkg::*;
  import atr_sched_pkg::*;
#(
    parameter int unsigned Flows = 4096,
    parameter int unsigned Paths = 1,
    parameter int unsigned GrantDepth = 8,
    parameter int unsigned InsertDepth = 8,
    parameter int unsigned CplDepth = 4,
    parameter type pace_t = logic,
    parameter type op_t = logic,
    parameter type result_t = logic,
    localparam int unsigned FlowSlotWidth = $clog2(Flows)
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic        [           CycleWidth-1:0] now_i,
    input  logic                                    sweeping_i,
    input  logic        [        FlowSlotWidth-1:0] sweep_slot_i,
    input  logic                                    pf_we_i,  // PARAM_FLOW write
    input  logic        [        FlowSlotWidth-1:0] pf_waddr_i,
    // S5
    input  logic                                    s5_valid_i,
    // The op travels whole and retire reads only a few of its fields.
    /* verilator lint_off UNUSEDSIGNAL */
    input  op_t                                     s5_op_i,
    input  result_t                                 s5_result_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                    retire_o,
    output run_state_e                              retire_state_o,
    output logic                                    own_attn_o,
    output logic                                    clear_retire_o,
    output logic                                    turn_start_o,
    output logic                                    pace_we_o,
    output pace_t                                   pace_wdata_o,
    // touch
    input  logic                                    touch_issue_i,
    input  logic        [        FlowSlotWidth-1:0] touch_issue_slot_i,
    input  logic                                    touch_far_i,
    input  logic                                    pop_live_i,
    input  logic        [        FlowSlotWidth-1:0] pop_slot_i,
    input  logic                                    pop_quiet_i,
    output logic                                    touch_popped_o,
    output logic                                    touch_busy_o,
    output logic                                    touch_hold_o,
    output logic        [$clog2(InsertDepth+1)-1:0] resched_queued_o,
    // kept reschedules
    input  logic                                    resched_refused_i,
    input  logic                                    any_kept_i,
    output logic                                    kept_set_o,
    output logic                                    kept_clear_o,
    output logic        [        FlowSlotWidth-1:0] kept_slot_o,
    output logic                                    retry_hold_o,
    // wheel insertion
    output logic                                    whl_ins_valid_o,
    input  logic                                    whl_ins_ready_i,
    output logic        [        FlowSlotWidth-1:0] whl_ins_slot_o,
    output logic        [           CycleWidth-1:0] whl_ins_due_o,
    output logic        [           ClassWidth-1:0] whl_ins_class_o,
    output logic                                    whl_ins_resched_o,
    output logic        [$clog2(InsertDepth+1)-1:0] insert_count_o,
    // GRANTED writes and timer arming
    output logic        [                Paths-1:0] gr_we_o,
    output logic        [        FlowSlotWidth-1:0] gr_addr_o,
    output granted_t                                gr_wdata_o        [Paths],
    output logic                                    arm_valid_o,
    output logic        [        FlowSlotWidth-1:0] arm_slot_o,
    output logic        [              TsWidth-1:0] arm_time_o,
    // grants and completions
    output logic                                    m_gnt_tvalid_o,
    input  logic                                    m_gnt_tready_i,
    output grant_desc_t                             m_gnt_tdata_o,
    output logic        [ $clog2(GrantDepth+1)-1:0] grant_count_o,
    output logic                                    stall_o,
    output logic                                    cpl_valid_o,
    input  logic                                    cpl_ready_i,
    output cpl_t                                    cpl_o,
    output logic        [   $clog2(CplDepth+1)-1:0] cpl_count_o,
    output logic        [          NumCounters-1:0] cnt_inc_o,
    output logic        [          BudgetWidth-1:0] grant_bytes_o
);

  function automatic logic lane_kind(sched_op_e kind);
    return kind == SchedCommand || kind == SchedEvict || kind == SchedInstall;
  endfunction

  // TOUCH STATE
  logic                                   touch_retire;
  logic                                   touch_popped;
  logic                                   touch_cancel;
  logic                                   touch_dropped;
  logic                                   touch_move;
  logic                                   touch_leaves;
  logic                                   touch_busy_q;
  logic                                   touch_queued_q;
  logic                                   touch_cancel_q;
  logic       [        FlowSlotWidth-1:0] touch_slot_q;

  // INSERTION QUEUE HEAD
  logic       [$clog2(InsertDepth+1)-1:0] resched_queued_q;
  logic                                   head_resched;
  logic                                   head_retry;
  logic       [        FlowSlotWidth-1:0] head_slot;
  logic                                   head_drop;
  logic                                   head_hold;
  logic                                   head_defer;
  logic                                   fired_q;  // a reschedule left the queue
  logic                                   refused_last_q;  // the wheel's last answer

  // S5 RETIRE
  logic                                   earlier;
  logic                                   moved_earlier;
  logic                                   resched_now;
  logic                                   reset_attn;
  logic                                   lane_on_scheduled;
  logic                                   retire;
  run_state_e                             retire_state;
  logic                                   insert_now;
  logic                                   insert_direct;
  logic                                   insert_queue;
  logic       [        FlowSlotWidth-1:0] insert_slot;
  logic       [           CycleWidth-1:0] insert_due;
  logic       [           ClassWidth-1:0] insert_class;
  logic                                   pace_we;
  pace_t                                  pace_wdata;

  // An early pop takes the due from the gap it read, earlier or later than the stored one, so
  // that every insertion carries the gap of its own PARAM read. A touch moves its node only for
  // a waiting probe or an earlier due, or to retry a kept reschedule.
  assign moved_earlier = $signed(s5_result_i.due - s5_result_i.due_before) < 0;
  assign earlier = s5_result_i.recompute;
  assign touch_move = touch_retire && !touch_cancel &&
                      ((s5_result_i.resched && (s5_result_i.probe_waiting || moved_earlier)) ||
                       s5_op_i.kept);
  assign resched_now = (s5_result_i.resched && s5_op_i.kind != SchedResched) || touch_move;

  // A touch overtaken by the pop of its own node leaves the slot to that pop.
  assign retire = s5_valid_i && !touch_dropped;
  assign retire_state = s5_result_i.state;

  // An op that leaves its flow scheduled after the event lane set attention past its PARAM read
  // sets the bit again, which its S4 clear dropped, so a touch reads the new probe request or
  // gap.
  assign reset_attn = retire && retire_state == RunScheduled && !lane_on_scheduled &&
                      s5_op_i.late_event;
  assign own_attn_o = (s5_valid_i && s5_result_i.own_attn) || reset_attn;
  assign pace_we = s5_valid_i && (s5_result_i.pace_we || earlier);

  // An op that leaves its flow scheduled clears the flow's bit at retire and drops a doorbell
  // set of that cycle. The flow's next pop reads every table after this cycle, and a set here
  // would otherwise start a reschedule op that stops every pop. A command or spill op that
  // found the flow scheduled evaluated nothing, so a bit set while it ran stays for the
  // attention server.
  assign lane_on_scheduled = lane_kind(s5_op_i.kind) && s5_op_i.found == RunScheduled;
  assign clear_retire_o = retire && retire_state == RunScheduled && !lane_on_scheduled &&
                          !s5_op_i.late_event;

  assign retire_o = retire;
  assign retire_state_o = retire_state;
  assign pace_we_o = pace_we;
  assign pace_wdata_o = pace_wdata;

  // An evict carries the row as it found it into the record and leaves the slot without a
  // live flow.
  always_comb begin
    pace_wdata = s5_result_i.pace;
    if (s5_result_i.evict) begin
      pace_wdata.flow.live = 1'b0;
    end
  end

  assign insert_now   = s5_valid_i && (s5_result_i.insert || resched_now);
  assign insert_slot  = s5_op_i.slot;
  assign insert_class = s5_result_i.pace.flow.class_id;

  assign insert_due = resched_now ? now_i : s5_result_i.due;

  // TOUCH
  // An attention op on a scheduled flow is a touch. Only one is active at a time, from its
  // issue until its reschedule has left the insertion queue. The pop of its node may return
  // meanwhile and is decided as usual, so the touch then moves nothing.
  assign touch_retire = s5_valid_i && s5_op_i.kind == SchedResched;
  assign touch_popped = touch_busy_q && pop_live_i && pop_slot_i == touch_slot_q;
  assign touch_cancel = touch_cancel_q || touch_popped;
  assign touch_dropped = touch_retire && touch_cancel;
  assign touch_leaves  = (touch_retire && !touch_move) ||
                         (touch_queued_q && head_resched && head_slot == touch_slot_q &&
                          (head_drop || head_defer || (whl_ins_valid_o && whl_ins_ready_i)));
  assign touch_hold_o = touch_far_i || (touch_retire && (s5_result_i.resched || s5_op_i.kept));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      touch_busy_q   <= 1'b0;
      touch_queued_q <= 1'b0;
      touch_cancel_q <= 1'b0;
    end else if (touch_issue_i) begin
      // The run state read at issue does not yet show a pop of the slot returning this cycle.
      touch_busy_q   <= 1'b1;
      touch_queued_q <= 1'b0;
      touch_cancel_q <= pop_live_i && pop_slot_i == touch_issue_slot_i;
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
    if (touch_issue_i) begin
      touch_slot_q <= touch_issue_slot_i;
    end
  end

  assign touch_popped_o = touch_popped;
  assign touch_busy_o = touch_busy_q;

  // After an owner op, or a touch that held class choice, class choice gives the pops a turn.
  assign turn_start_o = (s5_valid_i && lane_on_scheduled) ||
                        (touch_retire && (s5_result_i.resched || s5_op_i.kept));

  // WHEEL INSERTION
  // Reschedules and early pops always go through the queue, so the compare that picks the due
  // stays off the wheel's input path.
  typedef struct packed {
    logic [FlowSlotWidth-1:0] slot;
    logic [CycleWidth-1:0]    due;
    logic [ClassWidth-1:0]    class_id;
    logic                     retry;
    logic                     resched;
  } ins_entry_t;

  logic       ins_fifo_valid;
  logic       ins_fifo_ready;
  ins_entry_t ins_fifo_data;

  assign insert_direct = s5_valid_i && s5_result_i.insert && !s5_result_i.recompute &&
                         !ins_fifo_valid;
  assign insert_queue = insert_now && (ins_fifo_valid || resched_now ||
                                       s5_result_i.recompute || !whl_ins_ready_i);

  // LATE PARAM WRITES
  // An insertion that reaches the wheel at cycle T must carry the gap of every PARAM_FLOW write
  // of its slot up to T - 4, and its decision read PARAM four cycles before its retire. A write
  // of cycle c is compared three cycles later against the entry pushed at retire and the queued
  // ones, so a write after the read and no later than T - 4 turns a queued insertion into one
  // due at once. Its pop then reads PARAM again.
  localparam int unsigned LateWriteCycles = 3;

  logic [LateWriteCycles-1:0] late_we_q;
  logic [    FlowSlotWidth-1:0] late_addr_q[LateWriteCycles];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      late_we_q <= '0;
    end else begin
      late_we_q <= {late_we_q[LateWriteCycles-2:0], pf_we_i};
    end
  end

  always_ff @(posedge clk_i) begin
    late_addr_q[0] <= pf_waddr_i;
    for (int unsigned k = 1; k < LateWriteCycles; k++) begin
      late_addr_q[k] <= late_addr_q[k-1];
    end
  end

  logic                     late_we;
  logic [FlowSlotWidth-1:0] late_addr;

  assign late_we   = late_we_q[LateWriteCycles-1];
  assign late_addr = late_addr_q[LateWriteCycles-1];

  // INSERTION QUEUE
  // Entries hold slot, due, class, the retry flag and the reschedule flag, head first.
  localparam int unsigned InsPtrWidth = (InsertDepth > 1) ? $clog2(InsertDepth) : 1;
  localparam int unsigned InsCountWidth = $clog2(InsertDepth + 1);

  ins_entry_t ins_entry_q[InsertDepth];
  ins_entry_t ins_entry_in;
  logic [InsPtrWidth-1:0] ins_wr_q;
  logic [InsPtrWidth-1:0] ins_rd_q;
  logic [InsCountWidth-1:0] ins_count_q;
  logic ins_push;
  logic ins_pop;
  logic push_late;

  assign ins_push = insert_queue && ins_fifo_ready;
  assign ins_pop = ins_fifo_valid &&
                   ((whl_ins_valid_o && whl_ins_ready_i) || head_drop || head_defer);
  assign ins_fifo_valid = ins_count_q != '0;
  assign ins_fifo_ready = 32'(ins_count_q) < InsertDepth;
  assign ins_fifo_data = ins_entry_q[ins_rd_q];
  assign insert_count_o = ins_count_q;

  assign push_late = late_we && late_addr == insert_slot && !resched_now;
  assign ins_entry_in = '{slot: insert_slot, due: push_late ? now_i : insert_due,
                          class_id: insert_class, retry: s5_op_i.kept, resched: resched_now};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ins_wr_q    <= '0;
      ins_rd_q    <= '0;
      ins_count_q <= '0;
    end else begin
      if (ins_push) begin
        ins_wr_q <= (32'(ins_wr_q) == InsertDepth - 1) ? '0 : ins_wr_q + 1'b1;
      end
      if (ins_pop) begin
        ins_rd_q <= (32'(ins_rd_q) == InsertDepth - 1) ? '0 : ins_rd_q + 1'b1;
      end
      ins_count_q <= ins_count_q + InsCountWidth'(ins_push) - InsCountWidth'(ins_pop);
    end
  end

  // A queued insertion that meets a late write of its slot is made due at once. Reschedules
  // are due at once already.
  always_ff @(posedge clk_i) begin
    for (int unsigned k = 0; k < InsertDepth; k++) begin
      if (ins_push && 32'(ins_wr_q) == k) begin
        ins_entry_q[k] <= ins_entry_in;
      end else if (late_we && !ins_entry_q[k].resched && ins_entry_q[k].slot == late_addr) begin
        ins_entry_q[k].due <= now_i;
      end
    end
  end

  // A reschedule goes to the wheel only while no pop is in flight, so the wheel never judges
  // the old node live before the reschedule and returns it after. Class choice is held
  // meanwhile. A touch whose node has been popped in the meantime is dropped instead.
  assign head_resched = ins_fifo_data.resched;
  assign head_retry = ins_fifo_data.retry;
  assign head_slot = ins_fifo_data.slot;
  assign head_drop    = ins_fifo_valid && head_resched && touch_queued_q && head_slot == touch_slot_q &&
                        touch_cancel;
  assign head_hold = head_resched && !pop_quiet_i;

  // While a reschedule is kept and the wheel refused the last one it answered, or while it has
  // yet to answer the one handed over in the cycle before, a fresh reschedule is kept at once
  // instead of going to the wheel. A node the wheel frees at its margin then goes to a retry.
  // Once the wheel takes one, fresh reschedules go to it again, so that a steady stream of them
  // does not pay for a retry each while the kept ones drain. The deferral is made at the same
  // point and with the same timing as a handover, so its keep looks like a refusal to the kept
  // logic.
  assign head_defer = ins_fifo_valid && head_resched && !head_retry && !head_drop && !head_hold &&
                      ((any_kept_i && refused_last_q) || fired_q);

  always_comb begin
    if (ins_fifo_valid) begin
      whl_ins_valid_o = !head_drop && !head_hold && !head_defer;
      whl_ins_slot_o = ins_fifo_data.slot;
      whl_ins_due_o = ins_fifo_data.due;
      whl_ins_class_o = ins_fifo_data.class_id;
      whl_ins_resched_o = head_resched;
    end else begin
      whl_ins_valid_o   = insert_direct;
      whl_ins_slot_o    = insert_slot;
      whl_ins_due_o     = insert_due;
      whl_ins_class_o   = insert_class;
      whl_ins_resched_o = 1'b0;
    end
  end

  // A reschedule still queued for the wheel names the old node, so that node must not be popped
  // before the reschedule arrives.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resched_queued_q <= '0;
    end else begin
      resched_queued_q <= resched_queued_q + (insert_queue && resched_now) -
                          ((whl_ins_valid_o && whl_ins_ready_i && whl_ins_resched_o) ||
                           head_drop || head_defer);
    end
  end

  assign resched_queued_o = resched_queued_q;

  // KEPT RESCHEDULES
  // The wheel answers a reschedule in the cycle after it takes it. A refusal keeps the slot's
  // reschedule for a retry and starts the wait, so a full pool costs class choice one short
  // hold per RetryCycles.
  localparam int unsigned RetryCycles = 256;

  logic                             deferred_q;
  logic [        FlowSlotWidth-1:0] fired_slot_q;
  logic [$clog2(RetryCycles+1)-1:0] retry_wait_q;
  logic                             fire;

  assign fire = (whl_ins_valid_o && whl_ins_ready_i && whl_ins_resched_o) || head_defer;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fired_q        <= 1'b0;
      deferred_q     <= 1'b0;
      refused_last_q <= 1'b0;
      retry_wait_q   <= '0;
    end else begin
      fired_q    <= fire;
      deferred_q <= head_defer;
      if (resched_refused_i) begin
        refused_last_q <= 1'b1;
      end else if (kept_clear_o) begin
        refused_last_q <= 1'b0;
      end
      if (resched_refused_i) begin
        retry_wait_q <= ($clog2(RetryCycles + 1))'(RetryCycles);
      end else if (retry_wait_q != '0) begin
        retry_wait_q <= retry_wait_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fire) begin
      fired_slot_q <= head_slot;
    end
  end

  assign kept_set_o   = fired_q && (resched_refused_i || deferred_q);
  assign kept_clear_o = fired_q && !resched_refused_i && !deferred_q;
  assign kept_slot_o  = fired_slot_q;
  assign retry_hold_o = retry_wait_q != '0;

  // GRANTED WRITES
  always_comb begin
    if (sweeping_i) begin
      gr_we_o   = '1;
      gr_addr_o = sweep_slot_i;
      for (int unsigned p = 0; p < Paths; p++) begin
        gr_wdata_o[p] = '0;
      end
    end else begin
      gr_we_o   = s5_valid_i ? s5_result_i.granted_we : '0;
      gr_addr_o = s5_op_i.slot;
      for (int unsigned p = 0; p < Paths; p++) begin
        gr_wdata_o[p].granted  = s5_result_i.pace.granted[p];
        gr_wdata_o[p].start_ns = s5_result_i.pace.start_ns[p];
      end
    end
  end

  // TIMER ARMING
  // The start time written to GRANTED is the op's own time stamp.
  assign arm_valid_o = s5_valid_i && s5_result_i.arm;
  assign arm_slot_o  = s5_op_i.slot;
  assign arm_time_o  = s5_op_i.time_ns;

  // GRANTS
  logic grant_fifo_ready;
  logic grant_fifo_valid;
  logic grant_accept;
  logic stall_q;

  atr_fifo #(
      .DEPTH(GrantDepth),
      .WIDTH($bits(grant_desc_t))
  ) u_grant_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (s5_valid_i && s5_result_i.grant),
      .in_ready_o (grant_fifo_ready),
      .in_data_i  (s5_result_i.desc),
      .out_valid_o(grant_fifo_valid),
      .out_ready_i(m_gnt_tready_i),
      .out_data_o (m_gnt_tdata_o),
      .count_o    (grant_count_o)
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

  assign stall_o = stall_q;

  // COMPLETIONS
  // A destroy's completion leaves the queue only once every grant queued ahead of it at its
  // retire has been taken on m_gnt, so that no grant of the destroyed generation follows the
  // completion. Each entry counts those grants down as they are taken. Completions leave in
  // order, so the ones behind a held destroy wait with it.
  localparam int unsigned CplPtrWidth = (CplDepth > 1) ? $clog2(CplDepth) : 1;
  localparam int unsigned CplCountWidth = $clog2(CplDepth + 1);
  localparam int unsigned AheadWidth = $clog2(GrantDepth + 1);

  cpl_t                     cpl_data_q     [CplDepth];
  logic [   AheadWidth-1:0] cpl_ahead_q    [CplDepth];  // grants still ahead of the entry
  logic [  CplPtrWidth-1:0] cpl_wr_q;
  logic [  CplPtrWidth-1:0] cpl_rd_q;
  logic [CplCountWidth-1:0] cpl_count_q;
  logic                     cpl_fifo_ready;
  logic                     cpl_push;
  logic                     cpl_pop;
  logic                     cpl_destroy;
  logic [   AheadWidth-1:0] cpl_ahead_in;

  assign cpl_fifo_ready = 32'(cpl_count_q) < CplDepth;
  assign cpl_push = s5_valid_i && s5_result_i.cpl && cpl_fifo_ready;
  assign cpl_destroy = s5_result_i.cpl_data.op == CmdDestroy &&
                       s5_result_i.cpl_data.status == CplOk;

  // The retiring destroy pushes no grant, so the queue holds every grant decided before it.
  assign cpl_ahead_in = cpl_destroy ? grant_count_o - AheadWidth'(grant_accept) : '0;

  assign cpl_valid_o = cpl_count_q != '0 && cpl_ahead_q[cpl_rd_q] == '0;
  assign cpl_o = cpl_data_q[cpl_rd_q];
  assign cpl_pop = cpl_valid_o && cpl_ready_i;
  assign cpl_count_o = cpl_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_wr_q    <= '0;
      cpl_rd_q    <= '0;
      cpl_count_q <= '0;
      for (int unsigned k = 0; k < CplDepth; k++) begin
        cpl_ahead_q[k] <= '0;
      end
    end else begin
      if (cpl_push) begin
        cpl_wr_q <= (32'(cpl_wr_q) == CplDepth - 1) ? '0 : cpl_wr_q + 1'b1;
      end
      if (cpl_pop) begin
        cpl_rd_q <= (32'(cpl_rd_q) == CplDepth - 1) ? '0 : cpl_rd_q + 1'b1;
      end
      cpl_count_q <= cpl_count_q + CplCountWidth'(cpl_push) - CplCountWidth'(cpl_pop);
      for (int unsigned k = 0; k < CplDepth; k++) begin
        if (cpl_push && 32'(cpl_wr_q) == k) begin
          cpl_ahead_q[k] <= cpl_ahead_in;
        end else if (grant_accept && cpl_ahead_q[k] != '0) begin
          cpl_ahead_q[k] <= cpl_ahead_q[k] - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (cpl_push) begin
      cpl_data_q[cpl_wr_q] <= s5_result_i.cpl_data;
    end
  end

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
  logic                   arm_written;

  // The generation each destroy completion names, and whether a grant of that generation was
  // queued after the destroy (a create of the same flow and generation), which the check of
  // the grant on m_gnt then leaves alone.
  logic [FlowIdWidth-1:0] cpl_gone_flow_q    [CplDepth];
  logic [   GenWidth-1:0] cpl_gone_gen_q     [CplDepth];
  logic [   CplDepth-1:0] cpl_gone_q;
  logic [   CplDepth-1:0] cpl_reborn_q;
  logic                   cpl_destroyed_head;
  logic                   grant_of_destroyed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_gone_q   <= '0;
      cpl_reborn_q <= '0;
    end else begin
      for (int unsigned k = 0; k < CplDepth; k++) begin
        if (cpl_push && 32'(cpl_wr_q) == k) begin
          cpl_gone_q[k]   <= cpl_destroy;
          cpl_reborn_q[k] <= 1'b0;
        end else if (s5_valid_i && s5_result_i.grant &&
                     s5_result_i.desc.flow == cpl_gone_flow_q[k] &&
                     s5_result_i.desc.gen == cpl_gone_gen_q[k]) begin
          cpl_reborn_q[k] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (cpl_push) begin
      cpl_gone_flow_q[cpl_wr_q] <= s5_result_i.cpl_data.flow;
      cpl_gone_gen_q[cpl_wr_q]  <= s5_op_i.cmd.cmd.gen;
    end
  end

  assign cpl_destroyed_head = cpl_gone_q[cpl_rd_q] && !cpl_reborn_q[cpl_rd_q];
  assign grant_of_destroyed = m_gnt_tvalid_o && m_gnt_tdata_o.flow == cpl_gone_flow_q[cpl_rd_q] &&
                              m_gnt_tdata_o.gen == cpl_gone_gen_q[cpl_rd_q];

  always_comb begin
    arm_written = 1'b0;
    for (int unsigned p = 0; p < Paths; p++) begin
      if (32'(s5_result_i.desc.path) == p && gr_we_o[p] && gr_addr_o == arm_slot_o &&
          gr_wdata_o[p].start_ns == arm_time_o) begin
        arm_written = 1'b1;
      end
    end
  end
`endif

  `ATR_ASSERT(GrantHeld_A, m_gnt_tvalid_o && !m_gnt_tready_i |=> m_gnt_tvalid_o && $stable
                           (m_gnt_tdata_o))
  `ATR_ASSERT(CplHeld_A, cpl_valid_o && !cpl_ready_i |=> cpl_valid_o && $stable(cpl_o))
  // A held insertion may only turn due at once, after a late write of its slot.
  `ATR_ASSERT(InsertHeld_A, whl_ins_valid_o && !whl_ins_ready_i |=> whl_ins_valid_o && $stable
                            ({whl_ins_slot_o, whl_ins_class_o, whl_ins_resched_o}))
  `ATR_ASSERT(InsertHeldDue_A, whl_ins_valid_o && !whl_ins_ready_i && !(late_we && late_addr ==
                               whl_ins_slot_o) |=> $stable(whl_ins_due_o))
  `ATR_ASSERT(GrantQueueRoom_A, s5_valid_i && s5_result_i.grant |-> grant_fifo_ready)
  `ATR_ASSERT(InsertQueueRoom_A, insert_queue |-> ins_fifo_ready)
  `ATR_ASSERT(CplQueueRoom_A, s5_valid_i && s5_result_i.cpl |-> cpl_fifo_ready)
  `ATR_ASSERT(CplAheadQueued_A, cpl_count_q != '0 |-> cpl_ahead_q[cpl_rd_q] <= grant_count_o)
  `ATR_ASSERT(CplAfterGrants_A, cpl_valid_o && cpl_destroyed_head |-> !grant_of_destroyed)
  `ATR_ASSERT(ReschedWhenQuiet_A, whl_ins_valid_o && whl_ins_resched_o |-> pop_quiet_i)
  `ATR_ASSERT(TouchWritesNothing_A,
              touch_retire |-> !pace_we && gr_we_o == '0 && !s5_result_i.grant && !s5_result_i.cpl)
  `ATR_ASSERT(TouchAlone_A, touch_issue_i |-> !touch_busy_q)
  `ATR_ASSERT(RefusalOfReschedule_A, resched_refused_i |-> fired_q && !deferred_q)
  `ATR_ASSERT(FreshNotWhileKept_A, whl_ins_valid_o && whl_ins_resched_o && !head_retry |->
                                   !(any_kept_i && refused_last_q) && !fired_q)
  `ATR_ASSERT(ArmWithGranted_A, arm_valid_o |-> arm_written)
  `ATR_ASSERT(ProbeBudgetZero_A,
              m_gnt_tvalid_o && m_gnt_tdata_o.probe |-> m_gnt_tdata_o.budget == '0)
  `ATR_ASSERT(
      EvictNoGrant_A,
      s5_valid_i && s5_result_i.evict |-> !s5_result_i.grant && !s5_result_i.insert && s5_result_i.granted_we == '0)

endmodule
