// Publish stage of the event lane: final rows, PARAM writes, attention, counters and commands out.
`include "atr_assert.svh"

module atr_ctx_publish
  import atr_pkg::*;
  import atr_ctx_pkg::*;
#(
    parameter int unsigned Flows = 4096,
    parameter int unsigned Paths = 1,
    parameter bit PathEn = 1'b0,
    parameter bit SpillEn = 1'b0,
    parameter int unsigned CmdDepth = 4,
    parameter int unsigned SweepWidth = 13,
    localparam int unsigned FlowSlotWidth = $clog2(Flows),
    localparam int unsigned CmdCountWidth = $clog2(CmdDepth + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic init_i,
    input logic [SweepWidth-1:0] sweep_i,
    // op leaving the side band and the rate path
    // verilator lint_off UNUSEDSIGNAL
    input stage_t pub_i,  // only the record fields of publish
    // verilator lint_on UNUSEDSIGNAL
    input image_t pub_img_i,  // row as it entered the rate path
    input verdict_t pub_verdict_i,
    input ccu_kind_e pub_kind_i,
    input logic ccu_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    input ccu_out_t ccu_i,  // the flow rate is not published
    // verilator lint_on UNUSEDSIGNAL
    input logic hold_i,  // the read stage holds an op for write-buffer room
    input logic lane_replay_i,
    output image_t img_o,  // final row
    output logic flow_write_o,
    output logic path_write_o,
    // PARAM tables
    output logic pf_we_o,
    output logic [FlowSlotWidth-1:0] pf_addr_o,
    output param_flow_t pf_wdata_o,
    output logic [Paths-1:0] pp_we_o,
    output logic [FlowSlotWidth-1:0] pp_addr_o,
    output param_path_t pp_wdata_o[Paths],
    output logic [FlowSlotWidth-1:0] rs_slot_o,
    input run_state_e rs_state_i,
    output logic atn_valid_o,
    output logic [FlowSlotWidth-1:0] atn_slot_o,
    output logic [NumCounters-1:0] cnt_inc_o,
    output logic [15:0] nack_bytes_o,
    output logic [PosWidth-1:0] timeout_bytes_o,
    // notifications to the event ring, never held
    output logic note_valid_o,
    output note_t note_o,
    output logic tap_event_o,
    output logic tap_valid_o,
    output tel_tap_t tap_o,
    // timer checks
    input timer_result_t timer_i,
    output logic res_valid_o,
    output logic [FlowSlotWidth-1:0] res_slot_o,
    output logic [TsWidth-1:0] res_time_o,
    output timer_result_t res_o,
    // commands out
    output logic cmd_push_o,
    output logic [CmdCountWidth-1:0] cmd_queued_o,
    output logic cmd_valid_o,
    input logic cmd_ready_i,
    output cmd_pass_t cmd_o,
    output logic cmd_evict_o  // the head is an evict's place among the commands
);

  // FINAL ROW
  logic [FlowSlotWidth-1:0] slot;
  logic                     live;
  logic                     event_op;
  logic [    PathWidth-1:0] path;

  assign slot = pub_i.op.flow[FlowSlotWidth-1:0];
  assign path = pub_i.op.path;
  assign event_op = pub_i.valid && !pub_i.op.is_cmd && (pub_i.op.timer == TimerNone) &&
      (pub_i.op.spill == SpillNone);
  assign live = pub_verdict_i.accept && (pub_kind_i != CcuNone);

  always_comb begin
    img_o = pub_img_i;
    if (live) begin
      img_o.flow.gap  = ccu_i.gap;
      img_o.flow.rate = ccu_i.rate;
      if (pub_kind_i inside {CcuUpdate, CcuEpoch, CcuCreate}) begin
        img_o.path.cwnd     = ccu_i.cwnd;
        img_o.path.inv_srtt = ccu_i.inv_srtt;
        img_o.path.window   = ccu_i.window;
      end
    end
  end

  assign flow_write_o = pub_i.valid && pub_verdict_i.write_flow;
  assign path_write_o = pub_i.valid && pub_verdict_i.write_path;

  // ATTENTION
  // The image still holds the window and gap published by the previous op on the row.
  logic                raised;
  logic                lowered;
  logic                lowered_quarter;
  logic                wake;
  logic [GapWidth-1:0] old_gap;

  assign old_gap = pub_img_i.flow.gap;
  assign raised = path_write_o && (img_o.path.window > pub_img_i.path.window);
  assign lowered = img_o.flow.gap < old_gap;
  assign lowered_quarter = img_o.flow.gap < (old_gap - (old_gap >> 2));
  assign wake = pub_verdict_i.advanced || raised || pub_verdict_i.elig_changed || lowered;

  assign rs_slot_o = slot;
  assign atn_slot_o = slot;

  // A probe request needs a decision of the grant lane whatever the run state. Spill ops
  // raise none, because the grant lane's install sets the slot's attention itself.
  always_comb begin
    atn_valid_o = 1'b0;
    if (pub_i.op.spill != SpillNone) begin
      atn_valid_o = 1'b0;
    end else if (flow_write_o && pub_verdict_i.probe) begin
      atn_valid_o = 1'b1;
    end else if (flow_write_o) begin
      case (rs_state_i)
        RunBlocked, RunPipeline: atn_valid_o = wake;
        RunScheduled: atn_valid_o = lowered_quarter;
        default: atn_valid_o = 1'b0;
      endcase
    end
  end

  // PATH SCORES
  logic [MaxPaths-1:0][ScoreWidth-1:0] score;

  if (PathEn) begin : gen_score
    atr_path_score u_score (
        .eligible_i(img_o.flow.eligible),
        .rate_i    (img_o.flow.rate),
        .score_o   (score)
    );
  end else begin : gen_no_score
    assign score = '0;
  end

  // PARAM TABLES
  // Only the last micro-op of a create or an install writes PARAM_FLOW, whose rate is final.
  // An evict publishes nothing.
  logic flow_param_last;

  assign flow_param_last = (pub_i.op.is_cmd && pub_i.op.cmd.op == CmdCreate) ||
      (pub_i.op.spill == SpillInstall);

  always_comb begin
    pf_we_o    = 1'b0;
    pf_addr_o  = slot;
    pf_wdata_o = '0;
    pp_we_o    = '0;
    pp_addr_o  = slot;
    if (init_i) begin
      pf_we_o   = 32'(sweep_i) < Flows;
      pf_addr_o = FlowSlotWidth'(sweep_i);
      pp_we_o   = {Paths{32'(sweep_i) < Flows}};
      pp_addr_o = FlowSlotWidth'(sweep_i);
    end else begin
      pf_we_o = flow_write_o && (pub_i.op.spill != SpillEvict) && (!flow_param_last || pub_i.op.last);
      pf_wdata_o.gap = img_o.flow.gap;
      pf_wdata_o.eligible = img_o.flow.eligible;
      pf_wdata_o.weight = img_o.flow.weight;
      pf_wdata_o.score = score;
      for (int unsigned p = 0; p < Paths; p++) begin
        pp_we_o[p] = path_write_o && (32'(pub_i.op.path) == p);
      end
    end
  end

  for (genvar p = 0; p < Paths; p++) begin : gen_param_path
    assign pp_wdata_o[p].completed = init_i ? '0 : img_o.flow.completed[p];
    assign pp_wdata_o[p].window    = init_i ? '0 : img_o.path.window;
    assign pp_wdata_o[p].entropy   = init_i ? '0 : img_o.path.entropy;
    assign pp_wdata_o[p].probing   = !init_i && (img_o.flow.health[p] == HealthProbing);
    assign pp_wdata_o[p].probe_seq = init_i ? '0 : img_o.flow.probe_seq[p];
  end

  // COMMANDS OUT
  // The last micro-op of an evict leaves a mark in the queue, so the doorbell path issues the
  // evict behind every command published before it. The doorbell path holds one evict at a
  // time and drops its mark when the evict issues, so one spare entry takes the marks, and
  // the command credit counts commands only.
  localparam int unsigned QueueDepth = CmdDepth + 32'(SpillEn);
  localparam int unsigned QueueCountWidth = $clog2(QueueDepth + 1);

  cmd_pass_t                       cmd_pass;
  logic                            evict_mark;
  logic                            queue_push;
  logic                            queue_ready;
  logic                            queue_pop;
  logic      [QueueCountWidth-1:0] queue_count;
  logic                            mark_queued_q;

  assign cmd_push_o = pub_i.valid && pub_i.op.is_cmd && pub_i.op.last;
  assign evict_mark = SpillEn && pub_i.valid && (pub_i.op.spill == SpillEvict) && pub_i.op.last;
  assign queue_push = cmd_push_o || evict_mark;
  assign queue_pop  = cmd_valid_o && cmd_ready_i;

  always_comb begin
    cmd_pass.cmd    = pub_i.op.cmd;
    cmd_pass.status = pub_verdict_i.status;
    if (evict_mark) begin
      cmd_pass          = '0;
      cmd_pass.cmd.flow = pub_i.op.flow;
    end
  end

  atr_fifo #(
      .DEPTH(QueueDepth),
      .WIDTH($bits(cmd_pass_t) + 1)
  ) u_cmd_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (queue_push),
      .in_ready_o (queue_ready),
      .in_data_i  ({evict_mark, cmd_pass}),
      .out_valid_o(cmd_valid_o),
      .out_ready_i(cmd_ready_i),
      .out_data_o ({cmd_evict_o, cmd_o}),
      .count_o    (queue_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mark_queued_q <= 1'b0;
    end else if (evict_mark) begin
      mark_queued_q <= 1'b1;
    end else if (queue_pop && cmd_evict_o) begin
      mark_queued_q <= 1'b0;
    end
  end

  assign cmd_queued_o = CmdCountWidth'(queue_count - QueueCountWidth'(mark_queued_q));

  // REPLAY COUNT
  // Held ops and replayed events both count in COUNTER[23] and can meet in one cycle, so a
  // small count carries the extra one. Each held op costs an issue slot, so it drains.
  localparam int unsigned ReplayWidth = 3;

  logic                   held_q;
  logic [ReplayWidth-1:0] replay_owed_q;
  logic [ReplayWidth-1:0] replay_total;
  logic                   replay_count;

  assign replay_total = replay_owed_q + ReplayWidth'(hold_i && !held_q) +
      ReplayWidth'(lane_replay_i);
  assign replay_count = replay_total != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q        <= 1'b0;
      replay_owed_q <= '0;
    end else begin
      held_q        <= hold_i;
      replay_owed_q <= replay_total - ReplayWidth'(replay_count);
    end
  end

  // COUNTERS
  // Every verdict is counted here, so one event never counts twice.
  logic nack;

  assign nack = event_op && pub_verdict_i.accept && (pub_i.op.kind == FbNack);

  always_comb begin
    cnt_inc_o = '0;
    if (event_op) begin
      if (pub_verdict_i.accept) begin
        cnt_inc_o[CntEvents] = 1'b1;
        cnt_inc_o[CntEpochs] = pub_verdict_i.epoch;
        cnt_inc_o[CntPathRecoveries] = pub_verdict_i.recovered;
        cnt_inc_o[CntNackBytes] = nack;
      end else begin
        cnt_inc_o[6'(pub_verdict_i.cause)] = 1'b1;
      end
    end
    if (pub_i.valid && pub_i.op.timer == TimerCheck) begin
      cnt_inc_o[CntTimerChecks] = 1'b1;
    end
    if (pub_i.valid && pub_i.op.timer == TimerPath) begin
      cnt_inc_o[CntTimeouts] = pub_verdict_i.timeout;
      cnt_inc_o[CntTimeoutBytes] = pub_verdict_i.timeout;
      cnt_inc_o[CntPathFailures] = pub_verdict_i.failed;
    end
    cnt_inc_o[CntReplays] = replay_count;
  end

  assign nack_bytes_o    = nack ? pub_i.op.aux : '0;
  assign timeout_bytes_o = pub_verdict_i.timeout ? pub_verdict_i.lost : '0;

  // NOTIFICATIONS
  assign note_valid_o = pub_i.valid && (pub_verdict_i.failed || pub_verdict_i.recovered);

  always_comb begin
    note_o       = '0;
    note_o.kind  = pub_verdict_i.failed ? RecPathFailed : RecPathRecovered;
    note_o.flow  = img_o.flow.flow;
    note_o.gen   = img_o.flow.gen;
    note_o.path  = path;
    note_o.word4 = 32'(img_o.path.entropy);
    note_o.word5 = pub_verdict_i.failed ? pub_verdict_i.lost : '0;
  end

  // TELEMETRY TAP
  assign tap_event_o = event_op;
  assign tap_valid_o = event_op && live;

  always_comb begin
    tap_o           = '0;
    tap_o.flow      = img_o.flow.flow;
    tap_o.gen       = img_o.flow.gen;
    tap_o.path      = path;
    tap_o.rtt_valid = pub_i.op.sample_valid;
    tap_o.rtt       = pub_i.op.sample;
    tap_o.alpha     = img_o.path.rtt.alpha;
    tap_o.pos       = pub_i.op.pos;
    tap_o.srtt      = img_o.path.rtt.srtt;
    tap_o.cwnd      = img_o.path.cwnd;
    tap_o.rate      = ccu_i.flow_rate;
    tap_o.order     = pub_i.op.order;
  end

  // TIMER CHECK RESULTS
  // The last micro-op of an evict disarms the slot. The last micro-op of an install re-arms it
  // from the restored rows, and a path already due gets a deadline of now, so the sweep queues
  // a check of it and the due queue is never asked for room it has not reserved.
  logic spill_result;

  assign spill_result = pub_i.valid && (pub_i.op.spill != SpillNone) && pub_i.op.last;
  assign res_valid_o  = (pub_i.valid && (pub_i.op.timer == TimerCheck)) || spill_result;
  assign res_slot_o   = slot;
  assign res_time_o   = pub_i.op.t32;

  always_comb begin
    res_o = timer_i;
    if (pub_i.op.spill == SpillEvict) begin
      res_o       = '0;
      res_o.armed = ResCancel;
      res_o.rel   = TimerRelWidth'(TimerRelMax);
    end else if (pub_i.op.spill == SpillInstall) begin
      res_o.armed = (timer_i.armed == ResArmed) ? ResRearm : ResCancel;
      res_o.due   = '0;
      res_o.rel   = (timer_i.due != '0) ? '0 : timer_i.rel;
    end
  end

  // ASSERTIONS
  `ATR_ASSERT(
      RejectWritesNothing_A,
      pub_i.valid && !pub_verdict_i.accept |-> !pf_we_o && (pp_we_o == '0) && !flow_write_o && !path_write_o)
  `ATR_ASSERT(CmdFifoRoom_A, queue_push |-> queue_ready)
  `ATR_ASSERT(OneEvictMark_A, evict_mark |-> !mark_queued_q || (queue_pop && cmd_evict_o))
  `ATR_ASSERT(MarkCounted_A, cmd_valid_o && cmd_evict_o |-> mark_queued_q)
  `ATR_ASSERT(CmdOrMark_A, !(cmd_push_o && evict_mark))
  `ATR_ASSERT(ReplayOwedBound_A, replay_owed_q < ReplayWidth'(4))
  `ATR_ASSERT(RatePathInStep_A, ccu_valid_i == (pub_i.valid && live))
  `ATR_ASSERT(CmdOutHeld_A, cmd_valid_o && !cmd_ready_i |=> cmd_valid_o && $stable(cmd_o))
  `ATR_ASSERT_KNOWN(CountersKnown_A, cnt_inc_o)
  `ATR_ASSERT(
      NoteNeverDropped_A,
      pub_i.valid && (pub_verdict_i.failed || pub_verdict_i.recovered) |-> note_valid_o && path_write_o)
  `ATR_ASSERT(NoteOnlyWithState_A, note_valid_o |-> pub_verdict_i.accept)
  `ATR_ASSERT(CheckWritesNothing_A, res_valid_o && !spill_result |-> !flow_write_o && !path_write_o)
  `ATR_ASSERT(SpillResultNotDue_A, spill_result |-> res_o.due == '0 && res_o.armed[1])
  `ATR_ASSERT(
      EvictPublishesNothing_A,
      pub_i.valid && pub_i.op.spill == SpillEvict |-> !pf_we_o && pp_we_o == '0 && !path_write_o && !atn_valid_o)

endmodule
