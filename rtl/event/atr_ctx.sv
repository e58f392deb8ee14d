// Event lane: op arbiter, context read-modify-write pipeline, rate path and publish.
`include "atr_assert.svh"

module atr_ctx
  import atr_pkg::*;
  import atr_ctx_pkg::*;
  import atr_spill_pkg::spill_event_t;
  import atr_spill_pkg::spill_ev_out_t;
  import atr_spill_pkg::spill_evict_t;
  import atr_spill_pkg::spill_evict_beat_t;
  import atr_spill_pkg::spill_install_beat_t;
#(
    parameter int unsigned Flows = 4096,
    parameter int unsigned FlowSpaceLog2 = 12,
    parameter int unsigned Paths = 1,
    parameter bit PathEn = 1'b0,
    parameter bit SpillEn = 1'b0,
    localparam int unsigned FlowSlotWidth = $clog2(Flows)
) (
    input logic clk_i,
    input logic rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    input logic [63:0] time_ns_i,  // the lane uses the low 32 bits only
    // verilator lint_on UNUSEDSIGNAL
    input logic s_fb_tvalid_i,
    output logic s_fb_tready_o,
    input fb_desc_t s_fb_tdata_i,
    // With the spill unit (SpillEn) checked beats leave the ingress for the unit's lookup
    // and return as lane items; without it the ingress feeds the lane directly.
    output logic ing_valid_o,
    input logic ing_ready_i,
    output spill_event_t ing_o,
    input logic lane_valid_i,
    output logic lane_ready_o,
    input spill_ev_out_t lane_i,
    // evict and install ops of the spill unit (SpillEn)
    input logic evict_valid_i,
    output logic evict_ready_o,
    input spill_evict_t evict_i,
    output logic evict_beat_valid_o,
    input logic evict_beat_ready_i,
    output spill_evict_beat_t evict_beat_o,
    input logic install_valid_i,
    output logic install_ready_o,
    input spill_install_beat_t install_i,
    output logic install_done_o,  // last install op publishes
    input logic grant_installed_i,  // the grant lane's install has retired
    input logic cmd_valid_i,
    output logic cmd_ready_o,
    input cmd_t cmd_i,
    input logic cmd_bad_profile_i,  // BAD_PROFILE read by the spill command check (SpillEn)
    output logic cmd_valid_o,
    input logic cmd_ready_i,
    output cmd_pass_t cmd_o,
    output logic cmd_evict_o,  // the head of the command output is an evict's place (SpillEn)
    // timer ops and the results of timer checks
    input logic tmr_valid_i,
    output logic tmr_ready_o,
    input logic tmr_check_i,
    input logic tmr_late_i,
    input logic [FlowSlotWidth-1:0] tmr_slot_i,
    input logic [PathWidth-1:0] tmr_path_i,
    output logic res_valid_o,
    output logic [FlowSlotWidth-1:0] res_slot_o,
    output logic [TsWidth-1:0] res_time_o,
    output timer_result_t res_o,
    input profile_t profile_i[NumProfiles],
    // verilator lint_off UNUSEDSIGNAL
    input config_t config_i,  // class quanta belong to the grant lane
    // verilator lint_on UNUSEDSIGNAL
    output logic pf_we_o,
    output logic [FlowSlotWidth-1:0] pf_addr_o,
    output param_flow_t pf_wdata_o,
    output logic [Paths-1:0] pp_we_o,
    output logic [FlowSlotWidth-1:0] pp_addr_o,
    output param_path_t pp_wdata_o[Paths],
    output logic gr_re_o,
    output logic [FlowSlotWidth-1:0] gr_addr_o,
    input granted_t gr_rdata_i[Paths],
    output logic [FlowSlotWidth-1:0] rs_slot_o,
    input run_state_e rs_state_i,
    output logic atn_valid_o,
    output logic [FlowSlotWidth-1:0] atn_slot_o,
    output logic [NumCounters-1:0] cnt_inc_o,
    output logic [15:0] nack_bytes_o,
    output logic [PosWidth-1:0] timeout_bytes_o,
    output logic note_valid_o,
    output note_t note_o,
    output logic tap_event_o,
    output logic tap_valid_o,
    output tel_tap_t tap_o,
    output logic init_done_o
);

  localparam int unsigned BankRows = Flows / NumBanks;
  localparam int unsigned PathRows = BankRows * Paths;
  localparam int unsigned Depth = CcuLatency;
  localparam int unsigned Positions = Depth + 3;  // modify A, modify B, rate-path input, side band
  localparam int unsigned Pub = Positions - 1;
  localparam int unsigned SweepCycles = (Flows > PathRows) ? Flows : PathRows;
  localparam int unsigned SweepWidth = $clog2(SweepCycles + 1);
  localparam int unsigned CmdDepth = 4;
  localparam int unsigned CmdCountWidth = $clog2(CmdDepth + 1);
  localparam int unsigned Groups = Paths + 1;  // flow-row field groups, one per path and one common

  // ROW KEYS
  // The helpers take whole records and use a few fields of each.
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [FlowSlotWidth-1:0] slot_of(stage_t s);
    return s.op.flow[FlowSlotWidth-1:0];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // INIT SWEEP
  logic                  init_q;
  logic                  init_done_q;
  logic [SweepWidth-1:0] sweep_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_q      <= 1'b1;
      init_done_q <= 1'b0;
      sweep_q     <= '0;
    end else if (init_q) begin
      sweep_q <= sweep_q + SweepWidth'(1);
      if (sweep_q == SweepWidth'(SweepCycles - 1)) begin
        init_q      <= 1'b0;
        init_done_q <= 1'b1;
      end
    end
  end

  assign init_done_o = init_done_q;

  // PIPELINE REGISTERS
  stage_t                   iss;
  stage_t                   rd_q;
  stage_t                   ma_q;
  image_t                   ma_img_q;
  logic      [PosWidth-1:0] ma_granted_q;
  logic      [ TsWidth-1:0] ma_start_q;
  granted_t                 ma_gr_q       [Paths];
  profile_t                 ma_profile_q;
  stage_t                   mb_q;
  granted_t                 mb_gr_q       [Paths];
  image_t                   mb_img_q;
  verdict_t                 mb_verdict_q;
  profile_t                 mb_profile_q;
  stage_t                   cc_q;
  image_t                   cc_img_q;
  stage_t                   sb_q          [Depth];
  image_t                   sb_img_q      [Depth];
  verdict_t                 pub_verdict;
  ccu_kind_e                pub_kind;

  logic                     front_stall;
  logic                     ccu_out_valid;
  ccu_out_t                 ccu_out;
  stage_t                   pub;
  image_t                   pub_img_full;
  image_t                   pub_img;

  assign pub = sb_q[Depth-1];

  // Only the build's paths are kept in the flow row, here and in every register the row passes.
  always_comb begin
    pub_img      = pub_img_full;
    pub_img.flow = flow_fit(pub_img_full.flow, Paths);
  end

  // POSITIONS
  // Ops from modify A to publish, youngest first, as sources of rows for younger ops.
  stage_t                     pos      [Positions];
  image_t                     pos_img  [Positions];
  logic   [    Positions-1:0] pos_live;
  logic   [FlowSlotWidth-1:0] pos_slot [Positions];
  logic   [    PathWidth-1:0] pos_path [Positions];

  always_comb begin
    pos[0]     = ma_q;
    pos[1]     = mb_q;
    pos[2]     = cc_q;
    pos_img[0] = ma_img_q;
    pos_img[1] = mb_img_q;
    pos_img[2] = cc_img_q;
    for (int unsigned k = 0; k < Depth; k++) begin
      pos[k+3]     = sb_q[k];
      pos_img[k+3] = sb_img_q[k];
    end
    pos_img[Pub] = pub_img;
    for (int unsigned i = 0; i < Positions; i++) begin
      pos_live[i] = pos[i].valid && pos[i].ctx;
      pos_slot[i] = slot_of(pos[i]);
      pos_path[i] = pos[i].op.path;
    end
  end

  // FEEDBACK INGRESS
  logic fb_valid;
  logic fb_ready;
  op_t  fb_op;
  logic lane_take;
  logic lane_replay;

  atr_ctx_ingress #(
      .FlowSpaceLog2(FlowSpaceLog2),
      .Paths        (Paths),
      .SpillEn      (SpillEn)
  ) u_ingress (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .enable_i     (init_done_q),
      .t32_i        (time_ns_i[TsWidth-1:0]),
      .max_rtt_i    (config_i.max_rtt_ns),
      .s_fb_tvalid_i(s_fb_tvalid_i),
      .s_fb_tready_o(s_fb_tready_o),
      .s_fb_tdata_i (s_fb_tdata_i),
      .ing_valid_o  (ing_valid_o),
      .ing_ready_i  (ing_ready_i),
      .ing_o        (ing_o),
      .lane_valid_i (lane_valid_i),
      .lane_ready_o (lane_ready_o),
      .lane_i       (lane_i),
      .lane_take_o  (lane_take),
      .replay_o     (lane_replay),
      .out_valid_o  (fb_valid),
      .out_ready_i  (fb_ready),
      .out_op_o     (fb_op)
  );

  // ISSUE
  // An op that takes its profile from the flow row waits while a command of its flow is in
  // the read stage, so the profile index is final one stage before modify A uses it.
  logic                     iss_go;
  logic                     wb_hold;
  logic                     order_hold;
  logic                     cmd_push;
  logic [CmdCountWidth-1:0] cmd_queued;
  logic                     cmd_bad_profile;
  logic                     install_hold;
  logic                     create_hold;
  logic                     spill_valid;
  logic                     spill_ready;
  op_t                      spill_op;

  // The spill unit has already taken the ID of a command on the check's reading of the valid
  // bit, so with it the lane uses that reading. A second one could differ after a commit.
  if (SpillEn) begin : gen_profile_checked
    assign cmd_bad_profile = cmd_bad_profile_i;
  end else begin : gen_profile_here
    assign cmd_bad_profile = (cmd_i.op inside {CmdCreate, CmdModify}) &&
        !profile_i[cmd_i.profile].valid;

    logic unused_bad_profile;
    assign unused_bad_profile = cmd_bad_profile_i;
  end

  assign order_hold = same_flow(
      rd_q, iss, FlowSlotWidth
  ) && rd_q.op.is_cmd && profile_from_row(
      iss
  );

  atr_ctx_issue #(
      .FlowSpaceLog2(FlowSpaceLog2),
      .SlotWidth    (FlowSlotWidth),
      .Paths        (Paths),
      .CmdDepth     (CmdDepth)
  ) u_issue (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .enable_i         (init_done_q),
      .t32_i            (time_ns_i[TsWidth-1:0]),
      .fb_beat_i        (SpillEn ? lane_take : (s_fb_tvalid_i && s_fb_tready_o)),
      .fb_valid_i       (fb_valid),
      .fb_ready_o       (fb_ready),
      .fb_op_i          (fb_op),
      .cmd_valid_i      (cmd_valid_i),
      .cmd_ready_o      (cmd_ready_o),
      .cmd_i            (cmd_i),
      .cmd_bad_profile_i(cmd_bad_profile),
      .cmd_block_i      (create_hold),
      .tmr_valid_i      (tmr_valid_i),
      .tmr_ready_o      (tmr_ready_o),
      .tmr_check_i      (tmr_check_i),
      .tmr_late_i       (tmr_late_i),
      .tmr_slot_i       (tmr_slot_i),
      .tmr_path_i       (tmr_path_i),
      .spill_valid_i    (spill_valid),
      .spill_ready_o    (spill_ready),
      .spill_op_i       (spill_op),
      .cmd_push_i       (cmd_push),
      .cmd_queued_i     (cmd_queued),
      .hold_i           (front_stall || wb_hold || order_hold || install_hold),
      .iss_o            (iss),
      .iss_go_o         (iss_go)
  );

  // ROW MATCHES
  logic                                iss_flow_busy;
  logic                                iss_path_busy;
  logic                                pub_flow;
  logic                                pub_path;
  logic [   Groups-1:0][Positions-1:0] rd_flow_sel;
  logic [Positions-1:0]                rd_path_sel;
  logic [Positions-1:0]                rd_prof_sel;
  logic [   Groups-1:0][Positions-1:0] m1_flow_sel;
  logic [Positions-1:0]                m1_path_sel;
  logic [Positions-1:0]                m2_path_sel;
  logic                                cc_pub_flow;
  logic                                cc_pub_path;

  atr_ctx_track #(
      .SlotWidth(FlowSlotWidth),
      .PathWidth(PathWidth),
      .Positions(Positions),
      .Groups   (Groups)
  ) u_track (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .stall_i        (front_stall),
      .iss_go_i       (iss_go),
      .iss_live_i     (iss.valid && iss.ctx),
      .iss_slot_i     (slot_of(iss)),
      .iss_path_i     (iss.op.path),
      .rd_live_i      (rd_q.valid && rd_q.ctx),
      .rd_slot_i      (slot_of(rd_q)),
      .rd_path_i      (rd_q.op.path),
      .live_i         (pos_live),
      .slot_i         (pos_slot),
      .path_i         (pos_path),
      .iss_flow_busy_o(iss_flow_busy),
      .iss_path_busy_o(iss_path_busy),
      .iss_pub_flow_o (pub_flow),
      .iss_pub_path_o (pub_path),
      .rd_flow_sel_o  (rd_flow_sel),
      .rd_path_sel_o  (rd_path_sel),
      .rd_prof_sel_o  (rd_prof_sel),
      .m1_flow_sel_o  (m1_flow_sel),
      .m1_path_sel_o  (m1_path_sel),
      .m2_path_sel_o  (m2_path_sel),
      .cc_pub_flow_o  (cc_pub_flow),
      .cc_pub_path_o  (cc_pub_path)
  );

  // GRANTED MIRROR
  assign gr_re_o   = iss_go && iss.ctx && (iss.op.spill == SpillNone);
  assign gr_addr_o = slot_of(iss);

  // SPILL OPS
  // An install waits at issue until no op of its slot is in flight, so no older row can be
  // forwarded into or refreshed over the restored rows. Its later micro-ops only meet earlier
  // ones, which carry the same flow row.
  flow_row_t                   inst_flow;
  path_row_t                   inst_path;
  granted_t                    inst_granted                        [Paths];
  logic                        rd_install;

  logic                        fence;
  // verilator lint_off UNUSEDSIGNAL
  logic      [FlowIdWidth-1:0] fence_flow;  // the fence is by slot
  // verilator lint_on UNUSEDSIGNAL
  logic                        fence_hold;
  logic                        evict_open;
  // verilator lint_off UNUSEDSIGNAL
  logic      [FlowIdWidth-1:0] evict_flow;  // compared by slot
  // verilator lint_on UNUSEDSIGNAL

  assign fence_hold = iss.valid && iss.ctx && (iss.op.spill == SpillNone) && fence && (slot_of(
      iss
  ) == fence_flow[FlowSlotWidth-1:0]);
  assign install_hold = (iss.valid && (iss.op.spill == SpillInstall) && (iss.op.path == '0) &&
                         (iss_flow_busy || pub_flow)) || fence_hold;
  assign rd_install = rd_q.valid && (rd_q.op.spill == SpillInstall);

  // A create into the slot of an evict still in the lane waits at the command input until the
  // evict's first beat has left. The beats leave only beside the grant lane's, which that lane
  // sends once its evict op has retired, so no decision of the evicted flow can read the PARAM
  // entries that the create writes.
  assign create_hold = evict_open && cmd_valid_i && (cmd_i.op == CmdCreate) &&
      (cmd_i.flow[FlowSlotWidth-1:0] == evict_flow[FlowSlotWidth-1:0]);

  if (SpillEn) begin : gen_spill
    atr_ctx_spill #(
        .Paths(Paths)
    ) u_spill (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .enable_i          (init_done_q),
        .t32_i             (time_ns_i[TsWidth-1:0]),
        .evict_valid_i     (evict_valid_i),
        .evict_ready_o     (evict_ready_o),
        .evict_i           (evict_i),
        .evict_beat_valid_o(evict_beat_valid_o),
        .evict_beat_ready_i(evict_beat_ready_i),
        .evict_beat_o      (evict_beat_o),
        .install_valid_i   (install_valid_i),
        .install_ready_o   (install_ready_o),
        .install_i         (install_i),
        .fb_waiting_i      (fb_valid && !fb_ready),
        .fb_issue_i        (fb_valid && fb_ready),
        .lane_take_i       (lane_take),
        .op_valid_o        (spill_valid),
        .op_ready_i        (spill_ready),
        .op_o              (spill_op),
        .iss_path_i        (iss.op.path),
        .inst_flow_o       (inst_flow),
        .inst_path_o       (inst_path),
        .inst_granted_o    (inst_granted),
        .rd_leave_i        (rd_install && rd_q.op.last && !front_stall),
        .published_o       (install_done_o),
        .grant_installed_i (grant_installed_i),
        .fence_o           (fence),
        .fence_flow_o      (fence_flow),
        .evict_open_o      (evict_open),
        .evict_flow_o      (evict_flow),
        .pub_i             (pub),
        .pub_img_i         (pub_img)
    );
  end else begin : gen_no_spill
    assign evict_ready_o      = 1'b0;
    assign evict_beat_valid_o = 1'b0;
    assign evict_beat_o       = '0;
    assign install_ready_o    = 1'b0;
    assign install_done_o     = 1'b0;
    assign fence              = 1'b0;
    assign fence_flow         = '0;
    assign evict_open         = 1'b0;
    assign evict_flow         = '0;
    assign spill_valid        = 1'b0;
    assign spill_op           = '0;
    assign inst_flow          = '0;
    assign inst_path          = '0;
    for (genvar p = 0; p < Paths; p++) begin : gen_granted
      assign inst_granted[p] = '0;
    end

    logic unused_spill;
    assign unused_spill = ^{evict_valid_i, evict_i, evict_beat_ready_i, install_valid_i,
                            install_i, grant_installed_i, spill_ready};
  end

  // READ STAGE
  image_t   merged;
  granted_t rd_gr      [Paths];
  granted_t rd_own;
  profile_t rd_profile;
  logic     flow_write;
  logic     path_write;

  atr_ctx_read #(
      .Flows     (Flows),
      .Paths     (Paths),
      .Positions (Positions),
      .SweepWidth(SweepWidth)
  ) u_read (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .stall_i        (front_stall),
      .init_i         (init_q),
      .sweep_i        (sweep_q),
      .iss_i          (iss),
      .iss_go_i       (iss_go),
      .iss_flow_busy_i(iss_flow_busy),
      .iss_path_busy_i(iss_path_busy),
      .iss_pub_flow_i (pub_flow),
      .iss_pub_path_i (pub_path),
      .hold_o         (wb_hold),
      .pos_img_i      (pos_img),
      .flow_sel_i     (rd_flow_sel),
      .path_sel_i     (rd_path_sel),
      .prof_sel_i     (rd_prof_sel),
      .pub_i          (pub),
      .pub_img_i      (pub_img),
      .flow_write_i   (flow_write),
      .path_write_i   (path_write),
      .inst_flow_i    (inst_flow),
      .inst_path_i    (inst_path),
      .gr_rdata_i     (gr_rdata_i),
      .profile_i      (profile_i),
      .rd_o           (rd_q),
      .merged_o       (merged),
      .rd_gr_o        (rd_gr),
      .rd_own_o       (rd_own),
      .rd_profile_o   (rd_profile)
  );

  // MODIFY STAGES
  flow_row_t m1_flow_out;
  flow_row_t m1_flow_fit;
  path_row_t m1_path_out;
  verdict_t  m1_verdict;
  image_t    m2_img;
  verdict_t  m2_verdict;
  ccu_kind_e m2_kind;
  logic      m2_ecn_seen;

  atr_ctx_modify #(
      .Paths    (Paths),
      .PathEn   (PathEn),
      .Positions(Positions)
  ) u_modify (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .stall_i      (front_stall),
      .seq_ahead_i  (config_i.seq_ahead),
      .source_i     (pos_img),
      .ma_i         (ma_q),
      .ma_img_i     (ma_img_q),
      .ma_granted_i (ma_granted_q),
      .ma_start_i   (ma_start_q),
      .ma_profile_i (ma_profile_q),
      .m1_flow_sel_i(m1_flow_sel),
      .m1_path_sel_i(m1_path_sel),
      .m1_flow_o    (m1_flow_out),
      .m1_path_o    (m1_path_out),
      .m1_verdict_o (m1_verdict),
      .mb_i         (mb_q),
      .mb_img_i     (mb_img_q),
      .mb_verdict_i (mb_verdict_q),
      .mb_profile_i (mb_profile_q),
      .m2_path_sel_i(m2_path_sel),
      .m2_img_o     (m2_img),
      .m2_verdict_o (m2_verdict),
      .m2_kind_o    (m2_kind),
      .m2_ecn_seen_o(m2_ecn_seen)
  );

  assign m1_flow_fit = flow_fit(m1_flow_out, Paths);

  // MODIFY STAGE REGISTERS
  // A publish refreshes the rows of younger ops in flight, except fields they already set.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ma_q <= '0;
      mb_q <= '0;
    end else if (!front_stall) begin
      ma_q <= rd_q;
      mb_q <= ma_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!front_stall) begin
      ma_img_q <= merged;
      ma_granted_q <= rd_own.granted;
      ma_start_q <= rd_own.start_ns;
      ma_gr_q <= rd_install ? inst_granted : rd_gr;
      mb_gr_q <= ma_gr_q;
      ma_profile_q <= rd_profile;
      mb_img_q.flow <= same_flow(
          pub, ma_q, FlowSlotWidth
      ) ? flow_late(
          m1_flow_fit, pub_img.flow
      ) : m1_flow_fit;
      mb_img_q.path <= same_path(
          pub, ma_q, FlowSlotWidth
      ) ? path_rtt_late(
          m1_path_out, pub_img.path
      ) : m1_path_out;
      mb_verdict_q <= m1_verdict;
      mb_profile_q <= ma_profile_q;
    end else begin
      if (same_flow(pub, ma_q, FlowSlotWidth)) begin
        ma_img_q.flow <= pub_img.flow;
      end
      if (same_path(pub, ma_q, FlowSlotWidth)) begin
        ma_img_q.path <= pub_img.path;
      end
      if (same_flow(pub, mb_q, FlowSlotWidth)) begin
        mb_img_q.flow <= flow_late(mb_img_q.flow, pub_img.flow);
      end
      if (same_path(pub, mb_q, FlowSlotWidth)) begin
        mb_img_q.path <= path_rtt_late(mb_img_q.path, pub_img.path);
      end
    end
  end

  // RATE PATH AND SIDE BAND
  atr_ctx_band #(
      .SlotWidth(FlowSlotWidth),
      .Paths    (Paths)
  ) u_band (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clock_scale_i(config_i.clock_scale),
      .mb_i         (mb_q),
      .m2_img_i     (m2_img),
      .m2_verdict_i (m2_verdict),
      .mb_profile_i (mb_profile_q),
      .m2_kind_i    (m2_kind),
      .m2_ecn_seen_i(m2_ecn_seen),
      .stall_o      (front_stall),
      .cc_o         (cc_q),
      .cc_img_o     (cc_img_q),
      .cc_pub_flow_i(cc_pub_flow),
      .cc_pub_path_i(cc_pub_path),
      .ccu_valid_o  (ccu_out_valid),
      .ccu_o        (ccu_out),
      .pub_img_i    (pub_img),
      .sb_o         (sb_q),
      .sb_img_o     (sb_img_q),
      .pub_verdict_o(pub_verdict),
      .pub_kind_o   (pub_kind)
  );

  // TIMER CHECK
  timer_result_t pub_timer;

  atr_ctx_timer #(
      .Paths (Paths),
      .PathEn(PathEn),
      .Depth (Depth)
  ) u_timer (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .stall_i  (front_stall),
      .flow_i   (mb_img_q.flow),
      .profile_i(mb_profile_q),
      .granted_i(mb_gr_q),
      .t32_i    (mb_q.op.t32),
      .result_o (pub_timer)
  );

  // PUBLISH
  atr_ctx_publish #(
      .Flows     (Flows),
      .Paths     (Paths),
      .PathEn    (PathEn),
      .SpillEn   (SpillEn),
      .CmdDepth  (CmdDepth),
      .SweepWidth(SweepWidth)
  ) u_publish (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .init_i         (init_q),
      .sweep_i        (sweep_q),
      .pub_i          (pub),
      .pub_img_i      (sb_img_q[Depth-1]),
      .pub_verdict_i  (pub_verdict),
      .pub_kind_i     (pub_kind),
      .ccu_valid_i    (ccu_out_valid),
      .ccu_i          (ccu_out),
      .hold_i         (wb_hold),
      .lane_replay_i  (lane_replay),
      .img_o          (pub_img_full),
      .flow_write_o   (flow_write),
      .path_write_o   (path_write),
      .pf_we_o        (pf_we_o),
      .pf_addr_o      (pf_addr_o),
      .pf_wdata_o     (pf_wdata_o),
      .pp_we_o        (pp_we_o),
      .pp_addr_o      (pp_addr_o),
      .pp_wdata_o     (pp_wdata_o),
      .rs_slot_o      (rs_slot_o),
      .rs_state_i     (rs_state_i),
      .atn_valid_o    (atn_valid_o),
      .atn_slot_o     (atn_slot_o),
      .cnt_inc_o      (cnt_inc_o),
      .nack_bytes_o   (nack_bytes_o),
      .timeout_bytes_o(timeout_bytes_o),
      .note_valid_o   (note_valid_o),
      .note_o         (note_o),
      .tap_event_o    (tap_event_o),
      .tap_valid_o    (tap_valid_o),
      .tap_o          (tap_o),
      .timer_i        (pub_timer),
      .res_valid_o    (res_valid_o),
      .res_slot_o     (res_slot_o),
      .res_time_o     (res_time_o),
      .res_o          (res_o),
      .cmd_push_o     (cmd_push),
      .cmd_queued_o   (cmd_queued),
      .cmd_valid_o    (cmd_valid_o),
      .cmd_ready_i    (cmd_ready_i),
      .cmd_o          (cmd_o),
      .cmd_evict_o    (cmd_evict_o)
  );

  // ASSERTIONS
  `ATR_ASSERT(NoInputDuringInit_A, init_q |-> !s_fb_tready_o && !cmd_ready_o)
  `ATR_ASSERT(ProfileAfterCommand_A, ma_q.valid && ma_q.op.is_cmd && ma_q.ctx && profile_from_row(
                                     rd_q) |-> !same_flow(ma_q, rd_q, FlowSlotWidth))
  `ATR_ASSERT(CcuPubFlow_A, cc_pub_flow == same_flow(pub, cc_q, FlowSlotWidth))
  `ATR_ASSERT(CcuPubPath_A, cc_pub_path == same_path(pub, cc_q, FlowSlotWidth))
  `ATR_ASSERT(InstallAlone_A, rd_install && rd_q.op.path == '0 |-> rd_flow_sel[0] == '0)

  `ATR_STATIC_ASSERT(FlowCount_A, Flows >= 2 * NumBanks && (Flows & (Flows - 1)) == 0)
  `ATR_STATIC_ASSERT(PathCount_A, Paths >= 1 && Paths <= MaxPaths && (Paths & (Paths - 1)) == 0)
  `ATR_STATIC_ASSERT(FlowSpace_A, FlowSpaceLog2 >= FlowSlotWidth && FlowSpaceLog2 <= FlowIdWidth)

endmodule
