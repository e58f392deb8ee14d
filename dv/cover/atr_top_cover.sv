// Cover points of the test plan, bound into the engine's top level.
`include "atr_assert.svh"

module atr_top_cover
  import atr_pkg::*;
#(
    parameter bit SpillEn = 1'b0,
    parameter bit PathEn  = 1'b0,
    parameter bit TelEn   = 1'b0
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    input logic [NumCounters-1:0] cnt_inc,  // counters without a point of their own
    input logic                   cpl_valid,
    input logic                   cpl_ready,
    input cpl_t                   cpl,  // only the op and status are covered
    // verilator lint_on UNUSEDSIGNAL
    input logic                   s_fb_tvalid_i,
    input logic                   s_fb_tready_o,
    input logic                   s_db_tvalid_i,
    input logic                   s_db_tready_o,
    input logic                   m_gnt_tvalid_o,
    input logic                   m_gnt_tready_i,
    input logic                   irq_o,
    input logic                   profile_commit,
    input logic                   coarse_insert,
    input logic                   coarse_stale
);

  logic event_taken, doorbell_taken, grant_taken, completed;

  assign event_taken    = s_fb_tvalid_i && s_fb_tready_o;
  assign doorbell_taken = s_db_tvalid_i && s_db_tready_o;
  assign grant_taken    = m_gnt_tvalid_o && m_gnt_tready_i;
  assign completed      = cpl_valid && cpl_ready;

  // REJECT CAUSES
  // The cause of a spill failure exists only with the spill unit.
  `ATR_COVER(RejectFlowRange_C, cnt_inc[CntRejectBase + 6'(RejFlowRange)])
  `ATR_COVER(RejectKind_C, cnt_inc[CntRejectBase + 6'(RejKind)])
  `ATR_COVER(RejectPath_C, cnt_inc[CntRejectBase + 6'(RejPath)])
  `ATR_COVER(RejectTsFuture_C, cnt_inc[CntRejectBase + 6'(RejTsFuture)])
  `ATR_COVER(RejectTsStale_C, cnt_inc[CntRejectBase + 6'(RejTsStale)])
  `ATR_COVER(RejectNoFlow_C, cnt_inc[CntRejectBase + 6'(RejNoFlow)])
  `ATR_COVER(RejectGen_C, cnt_inc[CntRejectBase + 6'(RejGen)])
  `ATR_COVER(RejectSeqWindow_C, cnt_inc[CntRejectBase + 6'(RejSeqWindow)])
  `ATR_COVER(RejectDuplicate_C, cnt_inc[CntRejectBase + 6'(RejDuplicate)])
  `ATR_COVER(RejectBytes_C, cnt_inc[CntRejectBase + 6'(RejBytes)])
  `ATR_COVER(RejectRate_C, cnt_inc[CntRejectBase + 6'(RejRate)])

  // EVENT LANE, DOORBELLS AND GRANTS
  `ATR_COVER(EventAccepted_C, cnt_inc[CntEvents])
  `ATR_COVER(Epoch_C, cnt_inc[CntEpochs])
  `ATR_COVER(NackBytes_C, cnt_inc[CntNackBytes])
  `ATR_COVER(Replay_C, cnt_inc[CntReplays])
  `ATR_COVER(DoorbellAccepted_C, cnt_inc[CntDoorbells])
  `ATR_COVER(DoorbellGen_C, cnt_inc[CntDoorbellGen])
  `ATR_COVER(DoorbellRange_C, cnt_inc[CntDoorbellRange])
  `ATR_COVER(DoorbellStale_C, cnt_inc[CntDoorbellStale])
  `ATR_COVER(DataGrant_C, cnt_inc[CntGrants])
  `ATR_COVER(ReschedRefused_C, cnt_inc[CntReschedRefused])
  `ATR_COVER(EventBesideGrant_C, event_taken && grant_taken)
  `ATR_COVER(EventBesideDoorbell_C, event_taken && doorbell_taken)
  `ATR_COVER(GrantHeld_C, m_gnt_tvalid_o && !m_gnt_tready_i)

  // TIMERS
  `ATR_COVER(Timeout_C, cnt_inc[CntTimeouts])
  `ATR_COVER(TimeoutBytes_C, cnt_inc[CntTimeoutBytes])
  `ATR_COVER(TimerCheck_C, cnt_inc[CntTimerChecks])

  // WHEEL
  // A stale node leaves the coarse wheel when its flow was rescheduled during the coarse wait.
  `ATR_COVER(CoarseInsert_C, coarse_insert)
  `ATR_COVER(CoarseStale_C, coarse_stale)

  // COMMANDS AND PROFILES
  `ATR_COVER(CreateOk_C, completed && cpl.op == CmdCreate && cpl.status == CplOk)
  `ATR_COVER(ModifyOk_C, completed && cpl.op == CmdModify && cpl.status == CplOk)
  `ATR_COVER(DestroyOk_C, completed && cpl.op == CmdDestroy && cpl.status == CplOk)
  `ATR_COVER(CplExists_C, completed && cpl.status == CplExists)
  `ATR_COVER(CplNoFlow_C, completed && cpl.status == CplNoFlow)
  `ATR_COVER(CplBadProfile_C, completed && cpl.status == CplBadProfile)
  `ATR_COVER(CplBadArg_C, completed && cpl.status == CplBadArg)
  `ATR_COVER(ProfileCommit_C, profile_commit)
  `ATR_COVER(CommitBesideEvent_C, profile_commit && event_taken)

  // EVENT RING
  `ATR_COVER(RingRecord_C, cnt_inc[CntRingRecords])
  `ATR_COVER(RingOverflow_C, cnt_inc[CntRingOverflow])
  `ATR_COVER(RingFlagged_C, cnt_inc[CntRingFlagged])
  `ATR_COVER(RingError_C, cnt_inc[CntRingErrors])
  `ATR_COVER(RingIrq_C, cnt_inc[CntRingIrqs])
  `ATR_COVER(IrqRaised_C, irq_o)

  // PATH UNIT
  if (PathEn) begin : gen_path
    `ATR_COVER(ProbeGrant_C, cnt_inc[CntProbeGrants])
    `ATR_COVER(PathFailure_C, cnt_inc[CntPathFailures])
    `ATR_COVER(PathRecovery_C, cnt_inc[CntPathRecoveries])
  end

  // TELEMETRY
  if (TelEn) begin : gen_tel
    `ATR_COVER(TraceDropped_C, cnt_inc[CntTraceDropped])
  end

  // SPILL
  if (SpillEn) begin : gen_spill
    `ATR_COVER(RejectSpillFailed_C, cnt_inc[CntRejectBase + 6'(RejSpillFailed)])
    `ATR_COVER(MissFetch_C, cnt_inc[CntSpillBase + 6'd0])
    `ATR_COVER(BackFetch_C, cnt_inc[CntSpillBase + 6'd1])
    `ATR_COVER(WriteBack_C, cnt_inc[CntSpillBase + 6'd2])
    `ATR_COVER(HostError_C, cnt_inc[CntSpillBase + 6'd3])
    `ATR_COVER(FlowFailed_C, cnt_inc[CntSpillBase + 6'd4])
    `ATR_COVER(ParkDropped_C, cnt_inc[CntSpillBase + 6'd5])
    `ATR_COVER(FeedbackHeld_C, cnt_inc[CntSpillBase + 6'd6])
    `ATR_COVER(DoorbellHeld_C, cnt_inc[CntSpillBase + 6'd7])
  end

endmodule

bind atr_top atr_top_cover #(
    .SpillEn(SpillEn),
    .PathEn (PathEn),
    .TelEn  (TelEn)
) u_top_cover (
    .profile_commit(u_csr.write_apply && u_csr.write_commit),
    .coarse_insert (u_wheel.ins_to_coarse),
    .coarse_stale  (u_wheel.casc_drop_valid),
    .*
);
