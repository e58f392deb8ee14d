// Both modify stages of the event lane: verdict and command checks, then the path filters.
`include "atr_assert.svh"

module atr_ctx_modify
  import atr_pkg::*;
  import atr_ctx_pkg::*;
#(
    parameter int unsigned Paths = 1,
    parameter bit PathEn = 1'b0,
    parameter int unsigned Positions = 15,
    localparam int unsigned Groups = Paths + 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic stall_i,
    input logic [SeqWidth-1:0] seq_ahead_i,
    // images of the ops from modify A (0) to publish, youngest first
    input image_t source_i[Positions],
    // Whole records come in, and each stage uses some of their fields.
    // verilator lint_off UNUSEDSIGNAL
    // modify A
    input stage_t ma_i,
    input image_t ma_img_i,
    input logic [PosWidth-1:0] ma_granted_i,
    input logic [TsWidth-1:0] ma_start_i,
    input profile_t ma_profile_i,
    input logic [Groups-1:0][Positions-1:0] m1_flow_sel_i,  // bit 0: own image
    input logic [Positions-1:0] m1_path_sel_i,
    output flow_row_t m1_flow_o,
    output path_row_t m1_path_o,
    output verdict_t m1_verdict_o,
    // modify B
    input stage_t mb_i,
    input image_t mb_img_i,
    input verdict_t mb_verdict_i,
    input profile_t mb_profile_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic [Positions-1:0] m2_path_sel_i,  // bit 1: own image
    output image_t m2_img_o,
    output verdict_t m2_verdict_o,
    output ccu_kind_e m2_kind_o,
    output logic m2_ecn_seen_o
);

  // MODIFY A FORWARD
  // The selects are one-hot and registered, so the forward is a single AND-OR level. Group 0
  // takes the fields common to all paths and group p + 1 those of path p, each with its own
  // copy of the select.
  flow_row_t m1_flow_source [Groups];
  path_row_t m1_path_source;
  flow_row_t m1_flow;
  path_row_t m1_path;

  always_comb begin
    for (int unsigned g = 0; g < Groups; g++) begin
      m1_flow_source[g] = ma_img_i.flow & {$bits(flow_row_t) {m1_flow_sel_i[g][0]}};
      for (int unsigned i = 1; i < Positions; i++) begin
        m1_flow_source[g] |= source_i[i].flow & {$bits(flow_row_t) {m1_flow_sel_i[g][i]}};
      end
    end
    m1_flow = m1_flow_source[0];
    for (int unsigned p = 0; p < Paths; p++) begin
      m1_flow = flow_path_from(m1_flow, m1_flow_source[p+1], p);
    end
    m1_flow = flow_early(ma_img_i.flow, m1_flow);

    m1_path_source = '0;
    for (int unsigned i = 1; i < Positions; i++) begin
      m1_path_source |= source_i[i].path & {$bits(path_row_t) {m1_path_sel_i[i]}};
    end
    m1_path = (m1_path_sel_i != '0) ? path_early(ma_img_i.path, m1_path_source) : ma_img_i.path;
  end

  // VERDICT
  logic                      san_accept;
  reject_e                   san_cause;
  logic                      san_seq_valid;
  logic    [   SeqWidth-1:0] san_seq_hi;
  logic    [SeqMapWidth-1:0] san_seq_map;
  logic    [ TokenWidth-1:0] san_tokens;
  logic    [    TsWidth-1:0] san_tb_stamp;
  logic                      san_advanced;

  atr_sanitize #(
      .Paths(Paths)
  ) u_sanitize (
      .op_i       (ma_i.op),
      .flow_i     (m1_flow),
      .completed_i(m1_flow.completed[ma_i.op.path]),
      .granted_i  (ma_granted_i),
      .seq_ahead_i(seq_ahead_i),
      .tb_depth_i (ma_profile_i.tb_depth),
      .tb_shift_i (ma_profile_i.tb_shift),
      .accept_o   (san_accept),
      .cause_o    (san_cause),
      .seq_valid_o(san_seq_valid),
      .seq_hi_o   (san_seq_hi),
      .seq_map_o  (san_seq_map),
      .tokens_o   (san_tokens),
      .tb_stamp_o (san_tb_stamp),
      .advanced_o (san_advanced)
  );

  // COMMAND CHECKS
  // The first micro-op of a create decides for all of them.
  cpl_status_e                create_status_q;
  cpl_status_e                m1_status;
  logic        [MaxPaths-1:0] path_mask;

  always_comb begin
    path_mask = '0;
    for (int unsigned p = 0; p < MaxPaths; p++) begin
      path_mask[p] = 4'(p) < ma_i.op.cmd.npaths;
    end
  end

  always_comb begin
    m1_status = ma_i.op.early_status;
    if (ma_i.op.cmd.op == CmdCreate && ma_i.op.path != '0) begin
      m1_status = create_status_q;
    end else if (m1_status == CplOk) begin
      if (ma_i.op.cmd.op == CmdCreate) begin
        m1_status = m1_flow.live ? CplExists : CplOk;
      end else if (!m1_flow.live || m1_flow.flow != ma_i.op.flow || m1_flow.gen != ma_i.op.gen) begin
        m1_status = CplNoFlow;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      create_status_q <= CplOk;
    end else if (!stall_i && ma_i.valid && ma_i.op.is_cmd) begin
      create_status_q <= m1_status;
    end
  end

  // TIMER PATH OP
  // The op checks its path again with the state forwarded to it, so a timeout or probe found
  // by a check applies only if no event in between has made it void.
  path_timer_t                         path_state;
  logic        [        PathWidth-1:0] path;
  logic        [TimeoutCountWidth-1:0] timeouts_next;

  assign path = ma_i.op.path;
  assign path_state = path_timer(
      m1_flow.live,
      PathEn,
      m1_flow.health[path],
      m1_flow.completed[path],
      ma_granted_i,
      m1_flow.progress[path],
      ma_start_i,
      ma_i.op.t32,
      ma_profile_i.rto_ns,
      ma_profile_i.probe_ns
  );
  // verilator lint_off UNUSEDSIGNAL
  logic unused_timer;
  assign unused_timer = ^{path_state.pending, path_state.rel};  // deadlines are the check's
  // verilator lint_on UNUSEDSIGNAL
  assign timeouts_next = (m1_flow.timeouts[path] == '1) ? m1_flow.timeouts[path] :
      m1_flow.timeouts[path] + TimeoutCountWidth'(1);

  // MODIFY A RESULT
  // Health changes are left to the path unit, which takes these rows after the common fields.
  flow_row_t m1_flow_common;
  path_row_t m1_path_common;
  verdict_t  m1_verdict_common;
  flow_row_t m1_flow_health;
  path_row_t m1_path_health;
  verdict_t  m1_verdict_health;

  always_comb begin
    m1_flow_common = m1_flow;
    m1_path_common = m1_path;
    m1_verdict_common = '0;
    m1_verdict_common.cause = san_cause;
    m1_verdict_common.status = m1_status;
    if (ma_i.op.spill == SpillInstall) begin
      // The rows are the record's. Only earlier micro-ops of the same install are in flight on
      // the slot, so what is forwarded is the same record.
      m1_verdict_common.accept = 1'b1;
    end else if (ma_i.op.spill == SpillEvict) begin
      m1_flow_common.live      = 1'b0;
      m1_verdict_common.accept = 1'b1;
    end else if (ma_i.op.timer == TimerPath) begin
      if (path_state.timeout) begin
        m1_verdict_common.accept       = 1'b1;
        m1_verdict_common.advanced     = 1'b1;
        m1_verdict_common.timeout      = 1'b1;
        m1_verdict_common.lost         = ma_granted_i - m1_flow.completed[path];
        m1_flow_common.completed[path] = ma_granted_i;
        m1_flow_common.timeouts[path]  = timeouts_next;
      end
    end else if (ma_i.op.timer == TimerCheck) begin
      m1_verdict_common.cause = RejFlowRange;
    end else if (!ma_i.op.is_cmd) begin
      m1_verdict_common.accept = san_accept;
      if (san_accept) begin
        m1_flow_common.seq_valid   = san_seq_valid;
        m1_flow_common.seq_hi      = san_seq_hi;
        m1_flow_common.seq_map     = san_seq_map;
        m1_flow_common.tokens      = san_tokens;
        m1_flow_common.tb_stamp    = san_tb_stamp;
        m1_verdict_common.advanced = san_advanced;
        if (san_advanced) begin
          m1_flow_common.completed[path] = ma_i.op.pos;
          m1_flow_common.progress[path]  = ma_i.op.t32;
          if (ma_i.op.kind == FbAck) begin
            m1_flow_common.timeouts[path] = '0;
          end
        end
      end
    end else if (m1_status == CplOk) begin
      m1_verdict_common.accept = 1'b1;
      case (ma_i.op.cmd.op)
        CmdCreate: begin
          m1_flow_common.live            = 1'b1;
          m1_flow_common.flow            = ma_i.op.flow;
          m1_flow_common.gen             = ma_i.op.gen;
          m1_flow_common.profile         = ma_i.op.cmd.profile;
          m1_flow_common.class_id        = ma_i.op.cmd.class_id;
          m1_flow_common.npaths          = ma_i.op.cmd.npaths;
          m1_flow_common.weight          = ma_i.op.cmd.weight;
          m1_flow_common.eligible        = path_mask;
          m1_flow_common.seq_valid       = 1'b0;
          m1_flow_common.seq_hi          = '0;
          m1_flow_common.seq_map         = '0;
          m1_flow_common.tokens          = ma_profile_i.tb_depth;
          m1_flow_common.tb_stamp        = ma_i.op.t32;
          m1_flow_common.completed[path] = '0;
          m1_flow_common.progress[path]  = ma_i.op.t32;
          m1_flow_common.timeouts[path]  = '0;
          m1_flow_common.health[path]    = HealthActive;
          m1_flow_common.probe_seq[path] = '0;
          m1_path_common.entropy         = ma_i.op.cmd.entropy + EntropyWidth'(ma_i.op.path);
        end
        CmdModify: begin
          m1_flow_common.profile  = ma_i.op.cmd.profile;
          m1_flow_common.class_id = ma_i.op.cmd.class_id;
          m1_flow_common.weight   = ma_i.op.cmd.weight;
        end
        default: begin
          m1_flow_common.live     = 1'b0;
          m1_flow_common.eligible = '0;
        end
      endcase
    end
  end

  // PATH HEALTH
  if (PathEn) begin : gen_health
    atr_path_health u_health (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .timer_i    (ma_i.op.spill == SpillNone && ma_i.op.timer == TimerPath),
        .event_i    (ma_i.op.spill == SpillNone && ma_i.op.timer == TimerNone && !ma_i.op.is_cmd),
        .kind_i     (ma_i.op.kind),
        .path_i     (path),
        .t32_i      (ma_i.op.t32),
        .probe_due_i(path_state.probe),
        .flow_i     (m1_flow_common),
        .path_row_i (m1_path_common),
        .verdict_i  (m1_verdict_common),
        .flow_o     (m1_flow_health),
        .path_row_o (m1_path_health),
        .verdict_o  (m1_verdict_health)
    );
  end else begin : gen_no_health
    // Without the path unit no path is quarantined, so no probe comes due.
    assign m1_flow_health    = m1_flow_common;
    assign m1_path_health    = m1_path_common;
    assign m1_verdict_health = m1_verdict_common;

    logic unused_health;
    assign unused_health = path_state.probe;
  end

  always_comb begin
    m1_flow_o = m1_flow_health;
    m1_path_o = m1_path_health;
    m1_verdict_o = m1_verdict_health;
    m1_verdict_o.elig_changed = m1_flow_o.eligible != m1_flow.eligible;
    m1_verdict_o.write_flow = m1_verdict_o.accept;
    m1_verdict_o.write_path = m1_verdict_o.accept && (ma_i.op.spill != SpillEvict) &&
        (!ma_i.op.is_cmd || ma_i.op.cmd.op == CmdCreate);
  end

  // MODIFY B FORWARD
  rtt_state_t m2_rtt;

  always_comb begin
    m2_rtt = mb_img_i.path.rtt & {$bits(rtt_state_t) {m2_path_sel_i[1]}};
    for (int unsigned i = 2; i < Positions; i++) begin
      m2_rtt |= source_i[i].path.rtt & {$bits(rtt_state_t) {m2_path_sel_i[i]}};
    end
  end

  // FILTERS
  rtt_state_t       rtt_next;
  logic             rtt_epoch;
  logic             rtt_ecn_seen;

  // A NACK updates the ECN fraction as a marked event and takes no sample, which is exactly
  // what the filters do for a congestion notification.
  logic       [2:0] rtt_kind;

  assign rtt_kind = (mb_i.op.kind == FbNack) ? FbCnp : mb_i.op.kind;

  atr_rtt u_rtt (
      .kind_i        (rtt_kind),
      .ecn_i         (mb_i.op.ecn),
      .sample_valid_i(mb_i.op.sample_valid),
      .sample_i      (mb_i.op.sample),
      .t32_i         (mb_i.op.t32),
      .state_i       (m2_rtt),
      .profile_i     (mb_profile_i),
      .state_o       (rtt_next),
      .epoch_o       (rtt_epoch),
      .ecn_seen_o    (rtt_ecn_seen)
  );

  // MODIFY B RESULT
  always_comb begin
    m2_img_o          = mb_img_i;
    m2_img_o.path.rtt = m2_rtt;
    m2_verdict_o      = mb_verdict_i;
    m2_kind_o         = CcuNone;
    m2_ecn_seen_o     = m2_rtt.ecn_seen;
    if (mb_i.op.spill != SpillNone) begin
      m2_kind_o = CcuNone;
    end else if (mb_i.op.timer != TimerNone) begin
      m2_kind_o = (mb_verdict_i.accept && mb_verdict_i.timeout) ? CcuUpdate : CcuNone;
    end else if (mb_verdict_i.accept) begin
      if (!mb_i.op.is_cmd) begin
        m2_img_o.path.rtt  = rtt_next;
        m2_verdict_o.epoch = rtt_epoch;
        m2_ecn_seen_o      = rtt_ecn_seen;
        m2_kind_o          = rtt_epoch ? CcuEpoch : CcuUpdate;
      end else begin
        case (mb_i.op.cmd.op)
          CmdCreate: begin
            m2_img_o.path.rtt.srtt = SrttWidth'((mb_profile_i.init_rtt_ns == '0) ? RttWidth'(1)
                : mb_profile_i.init_rtt_ns) << 4;
            m2_img_o.path.rtt.rtt_min = '1;
            m2_img_o.path.rtt.min_stamp = mb_i.op.t32;
            m2_img_o.path.rtt.alpha = '0;
            m2_img_o.path.rtt.ecn_seen = 1'b0;
            m2_img_o.path.rtt.epoch_start = mb_i.op.t32;
            m2_ecn_seen_o = 1'b0;
            m2_kind_o = CcuCreate;
          end
          CmdModify: m2_kind_o = CcuModify;
          default:   m2_kind_o = CcuDestroy;
        endcase
      end
    end
  end

  // ASSERTIONS
  logic copies_equal;

  always_comb begin
    copies_equal = 1'b1;
    for (int unsigned g = 1; g < Groups; g++) begin
      copies_equal &= m1_flow_sel_i[g] == m1_flow_sel_i[0];
    end
  end

  `ATR_ASSERT(ForwardOneHot_A, $onehot(m1_flow_sel_i[0]) && $onehot0(m1_path_sel_i) && $onehot
              (m2_path_sel_i))
  `ATR_ASSERT(ForwardCopies_A, copies_equal)
  `ATR_ASSERT(
      CompletedWithinGranted_A,
      ma_i.valid && ma_i.ctx && m1_verdict_o.accept && !ma_i.op.is_cmd |-> (m1_flow_o.completed[path] - m1_flow.completed[path]) <= (ma_granted_i - m1_flow.completed[path]))
  `ATR_ASSERT(
      EvictFindsOccupant_A,
      ma_i.valid && ma_i.op.spill == SpillEvict && ma_i.op.path == '0 |-> m1_flow.live && m1_flow.flow == ma_i.op.flow)
  `ATR_ASSERT(ForwardPastStage_A, m1_path_sel_i[0] == 1'b0 && m2_path_sel_i[0] == 1'b0)

endmodule
