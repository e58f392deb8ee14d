// Event-lane unit test: directed and random feedback and commands against the reference model.
module tb_atr_ctx #(
    parameter int unsigned FLOWS = 128,
    parameter int unsigned SPACE = 8,
    parameter int unsigned PATHS = 8,
    parameter bit PATHEN = PATHS > 1,
    parameter bit SPILL = 1'b0
);

  import atr_pkg::*;
  import atr_tb_pkg::*;
  import atr_model_pkg::*;
  import atr_spill_pkg::spill_event_t;
  import atr_spill_pkg::spill_ev_out_t;
  import atr_spill_pkg::spill_ev_kind_e;
  import atr_spill_pkg::spill_evict_t;
  import atr_spill_pkg::spill_evict_beat_t;
  import atr_spill_pkg::spill_install_beat_t;
  import atr_spill_pkg::spill_record_t;
  import atr_spill_pkg::EvNew;
  import atr_spill_pkg::EvReplay;
  import atr_spill_pkg::EvAbsent;
  import atr_spill_pkg::EvFailed;

  localparam int unsigned SlotWidth = $clog2(FLOWS);
  localparam int unsigned FlowSlotWidthTb = SlotWidth;
  localparam int unsigned Watchdog = 600000;
  localparam int unsigned NsPerCycle = 3;
  // A failing modify or destroy takes one issue slot and a waiting beat takes the next, so
  // without holds ingress drains at least every second cycle and a beat waits one cycle at most.
  localparam int unsigned CommandRunWait = 1;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [63:0] time_ns = 64'h0000_0000_FFFF_0000;  // wraps t32 early in the run
  logic time_frozen = 1'b0;

  always #5 clk = ~clk;

  // DUT PORTS
  logic                          fb_valid = 1'b0;
  logic                          fb_ready;
  fb_desc_t                      fb_data = '0;
  logic                          cmd_valid = 1'b0;
  logic                          cmd_ready;
  cmd_t                          cmd = '0;
  logic                          cmd_bad_profile = 1'b0;
  logic                          cmd_out_valid;
  logic                          cmd_out_ready = 1'b1;
  cmd_pass_t                     cmd_out;
  logic                          cmd_out_evict;
  profile_t                      profiles             [NumProfiles];
  config_t                       cfg;
  logic                          pf_we;
  logic        [  SlotWidth-1:0] pf_addr;
  param_flow_t                   pf_wdata;
  logic        [      PATHS-1:0] pp_we;
  logic        [  SlotWidth-1:0] pp_addr;
  param_path_t                   pp_wdata             [      PATHS];
  logic                          gr_re;
  logic        [  SlotWidth-1:0] gr_addr;
  granted_t                      gr_rdata             [      PATHS];
  logic        [  SlotWidth-1:0] rs_slot;
  run_state_e                    rs_state;
  logic                          atn_valid;
  logic        [  SlotWidth-1:0] atn_slot;
  logic        [NumCounters-1:0] cnt_inc;
  logic                          init_done;
  logic                          tmr_valid = 1'b0;
  logic                          tmr_ready;
  logic                          tmr_check = 1'b0;
  logic        [  SlotWidth-1:0] tmr_slot = '0;
  logic        [  PathWidth-1:0] tmr_path = '0;
  logic                          res_valid;
  logic        [  SlotWidth-1:0] res_slot;
  logic        [    TsWidth-1:0] res_time;
  atr_ctx_pkg::timer_result_t    res;
  logic        [           15:0] nack_bytes;
  logic        [   PosWidth-1:0] timeout_bytes;
  logic                          note_valid;
  note_t                         note;
  logic                          ing_valid;
  logic                          ing_ready;
  spill_event_t                  ing;
  logic                          lane_valid;
  logic                          lane_ready;
  spill_ev_out_t                 lane;
  logic                          evict_valid = 1'b0;
  logic                          evict_ready;
  spill_evict_t                  evict = '0;
  logic                          evict_beat_valid;
  logic                          evict_beat_ready = 1'b1;
  spill_evict_beat_t             evict_beat;
  logic                          install_valid = 1'b0;
  logic                          install_ready;
  logic                          install_done;  // the grant lane's install is not modeled
  spill_install_beat_t           install = '0;

  atr_ctx #(
      .Flows        (FLOWS),
      .FlowSpaceLog2(SPACE),
      .Paths        (PATHS),
      .PathEn       (PATHEN),
      .SpillEn      (SPILL)
  ) u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .time_ns_i    (time_ns),
      .s_fb_tvalid_i(fb_valid),
      .s_fb_tready_o(fb_ready),
      .s_fb_tdata_i (fb_data),
      .ing_valid_o  (ing_valid),
      .ing_ready_i  (ing_ready),
      .ing_o        (ing),
      .lane_valid_i (lane_valid),
      .lane_ready_o (lane_ready),
      .lane_i       (lane),
      .evict_valid_i(evict_valid),
      .evict_ready_o(evict_ready),
      .evict_i      (evict),
      .evict_beat_valid_o(evict_beat_valid),
      .evict_beat_ready_i(evict_beat_ready),
      .evict_beat_o(evict_beat),
      .install_valid_i(install_valid),
      .install_ready_o(install_ready),
      .install_i    (install),
      .install_done_o(install_done),
      .grant_installed_i(install_done),
      .cmd_valid_i  (cmd_valid),
      .cmd_ready_o  (cmd_ready),
      .cmd_i        (cmd),
      .cmd_bad_profile_i(cmd_bad_profile),
      .cmd_valid_o  (cmd_out_valid),
      .cmd_ready_i  (cmd_out_ready),
      .cmd_o        (cmd_out),
      .cmd_evict_o  (cmd_out_evict),
      .tmr_valid_i  (tmr_valid),
      .tmr_ready_o  (tmr_ready),
      .tmr_check_i  (tmr_check),
      .tmr_late_i   (1'b0),
      .tmr_slot_i   (tmr_slot),
      .tmr_path_i   (tmr_path),
      .res_valid_o  (res_valid),
      .res_slot_o   (res_slot),
      .res_time_o   (res_time),
      .res_o        (res),
      .profile_i    (profiles),
      .config_i     (cfg),
      .pf_we_o      (pf_we),
      .pf_addr_o    (pf_addr),
      .pf_wdata_o   (pf_wdata),
      .pp_we_o      (pp_we),
      .pp_addr_o    (pp_addr),
      .pp_wdata_o   (pp_wdata),
      .gr_re_o      (gr_re),
      .gr_addr_o    (gr_addr),
      .gr_rdata_i   (gr_rdata),
      .rs_slot_o    (rs_slot),
      .rs_state_i   (rs_state),
      .atn_valid_o  (atn_valid),
      .atn_slot_o   (atn_slot),
      .cnt_inc_o    (cnt_inc),
      .nack_bytes_o (nack_bytes),
      .timeout_bytes_o(timeout_bytes),
      .note_valid_o (note_valid),
      .note_o       (note),
      .tap_event_o  (),
      .tap_valid_o  (),
      .tap_o        (),
      .init_done_o  (init_done)
  );

  // GRANT-LANE SIDE
  logic       [PosWidth-1:0] granted  [FLOWS] [PATHS];
  logic       [ TsWidth-1:0] grant_start[FLOWS] [PATHS];
  run_state_e                run_state[FLOWS];

  always_ff @(posedge clk) begin
    if (gr_re) begin
      for (int unsigned p = 0; p < PATHS; p++) begin
        gr_rdata[p].granted  <= granted[gr_addr][p];
        gr_rdata[p].start_ns <= grant_start[gr_addr][p];
      end
    end
  end

  assign rs_state = run_state[rs_slot];

  // TIME
  longint unsigned cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!time_frozen) begin
      time_ns <= time_ns + 64'(NsPerCycle);
    end
  end

  // SPILL STAND-IN
  // With SPILL the checked beats come back at once as new events, unless their ID is marked
  // absent or failed, or they belong to the flow being parked. Parked events go back as
  // replays when the bench releases them, ahead of new events.
  typedef enum logic [1:0] {
    IdLive,
    IdAbsent,
    IdFailed
  } id_mark_e;

  id_mark_e                 id_mark        [256];
  bit                       evicted        [int unsigned];
  logic                     parking = 1'b0;
  int unsigned              park_id = 0;
  spill_event_t             parked         [$];
  logic                     replay_valid = 1'b0;
  spill_event_t             replay_item = '0;
  logic                     park_take;
  int unsigned              replays_sent = 0;

  initial begin
    foreach (id_mark[i]) id_mark[i] = IdLive;
  end

  function automatic logic id_failed(int unsigned flow);
    return flow < 256 && id_mark[flow] == IdFailed;
  endfunction

  function automatic spill_ev_kind_e kind_of(spill_event_t item);
    if (32'(item.desc.flow) >= 256) return EvNew;
    unique case (id_mark[32'(item.desc.flow)])
      IdAbsent: return EvAbsent;
      IdFailed: return EvFailed;
      default: return EvNew;
    endcase
  endfunction

  always_comb begin
    park_take  = ing_valid && parking && ing.desc.flow == FlowIdWidth'(park_id);
    lane.item  = replay_valid ? replay_item : ing;
    lane.kind  = replay_valid ? EvReplay : kind_of(ing);
    lane_valid = replay_valid || (ing_valid && !park_take);
    ing_ready  = !replay_valid && (park_take || lane_ready);
  end

  always @(posedge clk) begin
    if (rst_n && park_take && ing_ready) parked.push_back(ing);
    if (rst_n && replay_valid && lane_ready) replays_sent++;
  end

  // REFERENCE MODEL
  // Sanitizing and the control law come from the verifier's model. The bench adds what the model
  // leaves to the lane: one PARAM write per op, create micro-ops, and the attention rule.
  typedef struct packed {
    logic                 pf;
    param_flow_t flow;
    logic                 pp;
    logic [PathWidth-1:0] path;
    param_path_t          path_data;
    logic                 window_known;  // rows at or above the path count are not in the model
    logic                 atn;
    logic                 new_entropy;  // a failure draws an entropy value the bench learns
  } expect_t;

  // PATH TIMER STATE
  // The model has no timers, so the bench keeps the timer state of every path from the
  // specification and applies timeouts, probes and recoveries to the model's rows itself.
  logic [TsWidth-1:0] t_progress[FLOWS][PATHS];
  logic [1:0] t_timeouts[FLOWS][PATHS];
  health_e t_health[FLOWS][PATHS];
  logic [1:0] t_probe_seq[FLOWS][PATHS];
  logic [EntropyWidth-1:0] t_entropy[FLOWS][PATHS];
  atr_ctx_pkg::timer_result_t expected_results[$];
  logic [FlowSlotWidthTb-1:0] expected_result_slots[$];
  note_t expected_notes[$];
  longint unsigned expected_timeout_bytes = 0;
  longint unsigned seen_timeout_bytes = 0;

  atr_model model;
  expect_t expected[FLOWS][$];
  int unsigned expected_counts[NumCounters];
  int unsigned seen_counts[NumCounters];
  cpl_status_e expected_status[$];
  logic [PosWidth-1:0] pub_window[FLOWS][PATHS];  // last window published per row
  logic [GapWidth-1:0] pub_gap[FLOWS];
  int unsigned ambiguous = 0;
  int unsigned expected_nack_bytes = 0;
  int unsigned seen_nack_bytes = 0;

  function automatic logic attention(int unsigned slot, logic wake, logic [GapWidth-1:0] old_gap,
                                     logic [GapWidth-1:0] new_gap);
    unique case (run_state[slot])
      RunBlocked, RunPipeline: return wake;
      RunScheduled: return new_gap < old_gap - (old_gap >> 2);
      default: return 1'b0;
    endcase
  endfunction

  function automatic void model_reset();
    model = new(SPACE, PATHS, SlotWidth);
    model.cfg = cfg;
    for (int unsigned i = 0; i < NumProfiles; i++) begin
      model.active[i] = profiles[i];
      model.shadow[i] = profiles[i];
    end
    for (int unsigned f = 0; f < FLOWS; f++) begin
      expected[f].delete();
      pub_gap[f] = '0;
      for (int unsigned p = 0; p < PATHS; p++) begin
        pub_window[f][p] = '0;
      end
    end
    expected_status.delete();
    for (int unsigned i = 0; i < NumCounters; i++) begin
      expected_counts[i] = 0;
      seen_counts[i] = 0;
      expected_nack_bytes = 0;
      seen_nack_bytes = 0;
      expected_timeout_bytes = 0;
      seen_timeout_bytes = 0;
    end
  endfunction

  function automatic void model_event(fb_desc_t d, logic [63:0] t);
    int unsigned slot;
    int unsigned p;
    fb_result_t r;
    expect_t e;
    logic [PosWidth-1:0] old_completed;
    logic [MaxPaths-1:0] old_eligible;
    logic wake;

    slot = 32'(d.flow) % FLOWS;
    p = 32'(d.path);
    old_completed = '0;
    old_eligible = '0;
    if (model.is_live(32'(d.flow)) && p < PATHS) begin
      old_completed = model.flows[32'(d.flow)].completed[p];
      old_eligible = model.flows[32'(d.flow)].eligible;
    end
    r = model.feedback(d, t);
    if (SPILL && id_failed(32'(d.flow)) && !r.accepted && r.cause == RejNoFlow) begin
      r.cause = RejSpillFailed;
    end
    if (r.ambiguous) ambiguous++;
    if (!r.accepted) begin
      expected_counts[32'(r.cause)]++;
      return;
    end
    expected_counts[CntEvents]++;
    if (r.pp.completed != old_completed) begin
      t_progress[slot][p] = t[31:0];
      if (d.kind == FbAck) begin
        t_timeouts[slot][p] = '0;
        if (t_health[slot][p] == HealthSuspect) t_health[slot][p] = HealthActive;
      end
    end
    if (PATHEN && d.kind == FbProbeReply && t_health[slot][p] inside {HealthFailed, HealthProbing})
    begin
      atr_model_flow f;
      note_t n;
      f = model.flows[32'(d.flow)];
      t_health[slot][p] = HealthActive;
      t_timeouts[slot][p] = '0;
      f.eligible[p] = p < f.npaths;
      model.recompute_flow(f, model.active[f.profile]);
      r.pf = model.flow_params(f);
      expected_counts[CntPathRecoveries]++;
      n = '0;
      n.kind = RecPathRecovered;
      n.flow = d.flow;
      n.gen = d.gen;
      n.path = d.path;
      n.word4 = 32'(t_entropy[slot][p]);
      expected_notes.push_back(n);
    end
    r.pp.entropy = t_entropy[slot][p];
    r.pp.probing = t_health[slot][p] == HealthProbing;
    r.pp.probe_seq = t_probe_seq[slot][p];
    if (d.kind == FbNack) begin
      expected_counts[CntNackBytes]++;
      expected_nack_bytes += 32'(d.aux);
    end
    if (r.epoch) expected_counts[CntEpochs]++;

    e = '0;
    e.pf = 1'b1;
    e.flow = scored(r.pf, 32'(d.flow));
    e.pp = 1'b1;
    e.path = d.path;
    e.path_data = r.pp;
    e.window_known = 1'b1;
    wake = (r.pp.completed != old_completed) || (r.pp.window > pub_window[slot][p])
        || (r.pf.gap < pub_gap[slot]) || (r.pf.eligible != old_eligible);
    e.atn = attention(slot, wake, pub_gap[slot], r.pf.gap);
    pub_window[slot][p] = r.pp.window;
    pub_gap[slot] = r.pf.gap;
    expected[slot].push_back(e);
  endfunction

  // PATH SCORES
  // With the path unit every eligible path with a rate scores max(0, 3 - (top - msb(rate))),
  // with top the largest msb over those paths.
  function automatic param_flow_t scored(param_flow_t pf, int unsigned flow);
    int msb[MaxPaths];
    int top;
    pf.score = '0;
    if (!PATHEN || !model.flows.exists(flow)) return pf;
    top = -1;
    for (int unsigned p = 0; p < MaxPaths; p++) begin
      msb[p] = -1;
      for (int b = 0; b < 32; b++) begin
        if (model.flows[flow].rate[p][b]) msb[p] = b;
      end
      if (pf.eligible[p] && msb[p] > top) top = msb[p];
    end
    for (int unsigned p = 0; p < MaxPaths; p++) begin
      if (pf.eligible[p] && msb[p] >= 0 && 3 - (top - msb[p]) > 0) begin
        pf.score[p] = 2'(3 - (top - msb[p]));
      end
    end
    return pf;
  endfunction

  // TIMER OPS
  // A check finds the paths due at t and the next deadline, and a path op re-checks its path
  // and applies a timeout or a probe request, as the specification's timer rules give them.
  function automatic void path_due(int unsigned slot, int unsigned p, logic [31:0] t,
                                   output logic pending, output logic timeout,
                                   output logic probe, output longint unsigned rel);
    atr_model_flow f;
    profile_t prof;
    logic [31:0] m;
    logic [31:0] age;
    logic [31:0] interval;
    logic quarantined;
    pending = 1'b0;
    timeout = 1'b0;
    probe = 1'b0;
    rel = 64'(atr_ctx_pkg::TimerRelMax);
    if (!model.is_live(slot)) return;
    f = model.flows[slot];
    prof = model.active[f.profile];
    quarantined = PATHEN && (t_health[slot][p] inside {HealthFailed, HealthProbing});
    if (quarantined) begin
      pending = 1'b1;
      age = t - t_progress[slot][p];
      interval = (prof.probe_ns == 0) ? prof.rto_ns : prof.probe_ns;
    end else begin
      pending = prof.rto_ns != 0 && granted[slot][p] != f.completed[p];
      m = ($signed(grant_start[slot][p] - t_progress[slot][p]) > 0) ? grant_start[slot][p] :
          t_progress[slot][p];
      age = t - m;
      interval = prof.rto_ns;
    end
    if (!pending) return;
    if ($signed(age) >= 0 && age > interval) begin
      timeout = !quarantined;
      probe = quarantined;
    end else begin
      rel = 64'(interval) + 1 - 64'($signed(age));
      if (rel > 64'(atr_ctx_pkg::TimerRelMax)) rel = 64'(atr_ctx_pkg::TimerRelMax);
    end
  endfunction

  function automatic void model_timer(int unsigned slot, logic check_op, int unsigned p,
                                      logic [63:0] t);
    logic pending;
    logic timeout;
    logic probe;
    longint unsigned rel;
    if (check_op) begin
      atr_ctx_pkg::timer_result_t res_expect;
      res_expect = '0;
      res_expect.rel = atr_ctx_pkg::TimerRelWidth'(atr_ctx_pkg::TimerRelMax);
      for (int unsigned q = 0; q < PATHS; q++) begin
        path_due(slot, q, t[31:0], pending, timeout, probe, rel);
        if (pending) res_expect.armed = atr_ctx_pkg::ResArmed;
        res_expect.due[q] = timeout || probe;
        if (rel < 64'(res_expect.rel)) res_expect.rel = atr_ctx_pkg::TimerRelWidth'(rel);
      end
      expected_results.push_back(res_expect);
      expected_result_slots.push_back(SlotWidth'(slot));
      expected_counts[CntTimerChecks]++;
      return;
    end
    path_due(slot, p, t[31:0], pending, timeout, probe, rel);
    if (timeout || probe) begin
      atr_model_flow f;
      profile_t prof;
      expect_t e;
      logic [MaxPaths-1:0] old_eligible;
      logic advanced;
      f = model.flows[slot];
      prof = model.active[f.profile];
      old_eligible = f.eligible;
      advanced = 1'b0;
      e = '0;
      if (timeout) begin
        logic [31:0] lost;
        lost = granted[slot][p] - f.completed[p];
        advanced = 1'b1;
        f.completed[p] = granted[slot][p];
        t_timeouts[slot][p] = (t_timeouts[slot][p] == 2'd3) ? 2'd3 : t_timeouts[slot][p] + 2'd1;
        expected_counts[CntTimeouts]++;
        expected_counts[CntTimeoutBytes]++;
        expected_timeout_bytes += 64'(lost);
        if (PATHEN) begin
          if (t_timeouts[slot][p] == 2'd3) begin
            note_t n;
            t_health[slot][p] = HealthFailed;
            f.eligible[p] = 1'b0;
            t_progress[slot][p] = t[31:0];
            e.new_entropy = 1'b1;
            expected_counts[CntPathFailures]++;
            n = '0;
            n.kind = RecPathFailed;
            n.flow = FlowIdWidth'(slot);
            n.gen = f.gen;
            n.path = PathWidth'(p);
            n.word5 = lost;
            expected_notes.push_back(n);
          end else begin
            t_health[slot][p] = HealthSuspect;
          end
        end
        f.cwnd[p] = m_clamp(64'(prof.wnd_floor), prof);
        f.inv[p] = m_inv(int'(f.rtt[p].srtt));
        f.rate[p] = m_path_rate(f.cwnd[p], f.inv[p], m_mtu_log2_eff(prof));
        model.recompute_flow(f, prof);
        model.set_window(f, p, m_window_bytes(f.cwnd[p], m_mtu_log2_eff(prof)), t);
      end else begin
        t_health[slot][p] = HealthProbing;
        t_probe_seq[slot][p] = t_probe_seq[slot][p] + 2'd1;
        t_progress[slot][p] = t[31:0];
      end
      e.pf = 1'b1;
      e.flow = scored(model.flow_params(f), slot);
      e.pp = 1'b1;
      e.path = PathWidth'(p);
      e.path_data = model.path_params(f, p);
      e.path_data.entropy = t_entropy[slot][p];
      e.path_data.probing = t_health[slot][p] == HealthProbing;
      e.path_data.probe_seq = t_probe_seq[slot][p];
      e.window_known = 1'b1;
      e.atn = probe || attention(slot, advanced || (f.eligible != old_eligible) ||
                                 (e.path_data.window > pub_window[slot][p]) ||
                                 (e.flow.gap < pub_gap[slot]), pub_gap[slot], e.flow.gap);
      pub_window[slot][p] = e.path_data.window;
      pub_gap[slot] = e.flow.gap;
      expected[slot].push_back(e);
    end
  endfunction

  // A create issues one micro-op per path of the build. Micro-op p publishes the gap over the
  // eligible paths below and at p, and rows at or above the path count get the create window.
  function automatic void model_command(cmd_t c, logic [63:0] t);
    int unsigned slot;
    cmd_result_t r;
    profile_t prof;
    expect_t e;
    logic [MaxPaths-1:0] old_eligible;
    int unsigned rates[8];
    int unsigned cwnd;
    int unsigned gap;
    logic [PosWidth-1:0] window;

    slot = 32'(c.flow) % FLOWS;
    old_eligible = model.is_live(32'(c.flow)) ? model.flows[32'(c.flow)].eligible : '0;
    if (c.op == CmdCreate && !model.is_live(32'(c.flow)) && slot_live(slot)) begin
      // another ID holds the slot, which the model keys by ID
      expected_status.push_back(CplExists);
      return;
    end
    r = model.command(c, t, t);
    expected_status.push_back(r.cpl.status);
    if (r.cpl.status != CplOk) return;

    prof = profiles[c.profile];
    unique case (c.op)
      CmdCreate: begin
        for (int unsigned q = 0; q < 8; q++) begin
          rates[q] = 0;
        end
        cwnd = m_clamp(64'(prof.wnd_init), prof);
        for (int unsigned p = 0; p < PATHS; p++) begin
          t_progress[slot][p] = t[31:0];
          t_timeouts[slot][p] = '0;
          t_health[slot][p] = HealthActive;
          t_probe_seq[slot][p] = '0;
          t_entropy[slot][p] = c.entropy + EntropyWidth'(p);
          model.flows[32'(c.flow)].granted[p] = granted[slot][p];
          rates[p] = m_path_rate(
              cwnd,
              m_inv(
                  32'(SrttWidth'((prof.init_rtt_ns == 0) ? 28'd1 : 28'(prof.init_rtt_ns)) << 4)
              ),
              m_mtu_log2_eff(
                  prof)
          );
          gap = m_gap(m_flow_rate(rates, r.pf.eligible, prof), cfg.clock_scale);
          window = m_window_bytes(cwnd, m_mtu_log2_eff(prof));
          e = '0;
          e.pf = p == PATHS - 1;
          e.flow = scored(r.pf, 32'(c.flow));
          e.pp = 1'b1;
          e.path = PathWidth'(p);
          e.window_known = p < 32'(c.npaths);
          if (e.window_known) begin
            e.path_data = r.pp[p];
            check(r.pp[p].window == window, "model and bench agree on the create window");
          end else begin
            e.path_data.completed = '0;
            e.path_data.entropy = c.entropy + EntropyWidth'(p);
            e.path_data.window = window;
          end
          e.atn = attention(
              slot,
              (window > pub_window[slot][p]) || (p == 0 && r.pf.eligible !=
                            old_eligible) || (gap < pub_gap[slot]),
              pub_gap[slot],
              gap
          );
          pub_window[slot][p] = window;
          pub_gap[slot] = gap;
          expected[slot].push_back(e);
        end
        check(gap == r.pf.gap, "model and bench agree on the create gap");
        return;
      end
      CmdModify: begin
        e = '0;
        e.flow = scored(r.pf, 32'(c.flow));
      end
      default: begin
        // The rate path recomputes the gap of a destroy over no eligible path, which the model
        // leaves unchanged. The gap is published but the grant lane never uses it.
        e = '0;
        e.flow = scored(r.pf, 32'(c.flow));
        e.flow.gap = m_gap(
            m_flow_rate(
                model.flows[32'(c.flow)].rate, '0, profiles[model.flows[32'(c.flow)].profile]
            ),
            cfg.clock_scale
        );
      end
    endcase
    e.pf = 1'b1;
    e.atn = attention(
        slot,
        (e.flow.eligible != old_eligible) || (e.flow.gap < pub_gap[slot]),
        pub_gap[slot],
        e.flow.gap
    );
    pub_gap[slot] = e.flow.gap;
    expected[slot].push_back(e);
  endfunction

  function automatic logic slot_live(int unsigned slot);
    foreach (model.flows[id]) begin
      if (id % FLOWS == slot && model.flows[id].live && !evicted.exists(id)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // RATE-PATH OPERANDS
  // An operand must equal the row as left by every op that has already left the rate path.
  // Ops still inside are excused, because the rate path forwards from them.
  typedef struct {
    int unsigned flow;
    int unsigned path;
    ccu_kind_e kind;
  } ccu_tag_t;

  ccu_tag_t                                   ccu_inside         [    $];
  logic        [CwndWidth-1:0]                left_cwnd          [FLOWS] [PATHS];
  inv_t                                       left_inv           [FLOWS] [PATHS];
  logic        [ MaxPaths-1:0][RateWidth-1:0] left_rate          [FLOWS];
  int unsigned                                operand_checks = 0;
  int unsigned                                ccu_stalls = 0;

  function automatic void operands_reset();
    ccu_inside.delete();
    for (int unsigned f = 0; f < FLOWS; f++) begin
      left_rate[f] = '0;
      for (int unsigned p = 0; p < PATHS; p++) begin
        left_cwnd[f][p] = '0;
        left_inv[f][p]  = '0;
      end
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      ccu_tag_t tag;
      ccu_in_t in;
      logic path_busy;
      logic flow_busy;
      if (u_dut.u_band.u_ccu.out_valid_o) begin
        if (ccu_inside.size() == 0) begin
          check(1'b0, "rate-path output without an op inside");
        end else begin
          tag = ccu_inside.pop_front();
          left_rate[tag.flow] = u_dut.u_band.u_ccu.out_o.rate;
          if (tag.kind inside {CcuUpdate, CcuEpoch, CcuCreate}) begin
            left_cwnd[tag.flow][tag.path] = u_dut.u_band.u_ccu.out_o.cwnd;
            left_inv[tag.flow][tag.path]  = u_dut.u_band.u_ccu.out_o.inv_srtt;
          end
        end
      end
      in = u_dut.u_band.u_ccu.in_i;
      if (u_dut.u_band.u_ccu.in_valid_i && !u_dut.u_band.u_ccu.in_ready_o) ccu_stalls++;
      if (u_dut.u_band.u_ccu.in_valid_i && u_dut.u_band.u_ccu.in_ready_o) begin
        check(in.kind != CcuNone, "no bubble enters the rate path");
        tag.flow  = 32'(in.flow) % FLOWS;
        tag.path  = 32'(in.path);
        tag.kind  = in.kind;
        path_busy = 1'b0;
        flow_busy = 1'b0;
        foreach (ccu_inside[i]) begin
          flow_busy |= ccu_inside[i].flow == tag.flow;
          path_busy |= ccu_inside[i].flow == tag.flow && ccu_inside[i].path == tag.path;
        end
        if (in.kind != CcuCreate && !path_busy) begin
          operand_checks++;
          check(
              in.cwnd == left_cwnd[tag.flow][tag.path] && in.inv_srtt == left_inv[tag.flow][tag.path],
              $sformatf(
              "slot %0d path %0d rate-path cwnd %h inv %h, row left %h %h",
              tag.flow,
              tag.path,
              in.cwnd,
              in.inv_srtt,
              left_cwnd[tag.flow][tag.path],
              left_inv[tag.flow][tag.path]
              ));
        end
        if (!(in.kind == CcuCreate && in.path == '0) && !flow_busy) begin
          operand_checks++;
          check(in.rate == left_rate[tag.flow], $sformatf(
                "slot %0d rate-path rate row differs from the row left", tag.flow));
        end
        ccu_inside.push_back(tag);
      end
    end else begin
      operands_reset();
    end
  end

  // MONITORS
  int unsigned publishes = 0;
  int unsigned handshakes = 0;
  int unsigned sweep_writes = 0;
  longint unsigned last_handshake_cycle = 0;
  longint unsigned probe_cycle = 0;
  int unsigned probe_slot = 0;
  logic probe_armed = 1'b0;
  longint unsigned latency_min = 1000;

  // ISSUE ORDER
  // A timer op is applied to the model when it leaves the issue register. While defer_events
  // is set, feedback is applied there too, so ops that meet at the arbiter are modelled in the
  // order the lane took them.
  typedef struct {
    fb_desc_t d;
    logic [63:0] t;
  } beat_t;
  beat_t parked_model[$];  // parked events, modelled when they replay
  typedef struct {
    int unsigned slot;
    logic check_op;
    int unsigned path;
    logic [63:0] t;
  } timer_t;

  logic defer_events = 1'b0;
  beat_t deferred[$];
  timer_t timer_sent[$];
  int unsigned timer_ops = 0;
  logic [FlowIdWidth:0] lane_order[$];  // place flag and flow of each op that leaves on cmd_o
  logic [FlowIdWidth:0] out_log[$];
  int unsigned places_seen = 0;

  always @(posedge clk) begin
    if (rst_n && tmr_valid && tmr_ready) begin
      timer_t op;
      op.slot = 32'(tmr_slot);
      op.check_op = tmr_check;
      op.path = 32'(tmr_path);
      op.t = time_ns;
      timer_sent.push_back(op);
      timer_ops++;
    end
    if (rst_n && u_dut.iss_go && u_dut.iss.valid && !u_dut.iss.op.is_cmd) begin
      if (u_dut.iss.op.timer != atr_ctx_pkg::TimerNone) begin
        if (timer_sent.size() == 0) begin
          check(1'b0, "timer op issued that the bench did not send");
        end else begin
          timer_t op;
          op = timer_sent.pop_front();
          model_timer(op.slot, op.check_op, op.path, op.t);
        end
      end else if (defer_events) begin
        if (deferred.size() == 0) begin
          check(1'b0, "feedback op issued that the bench did not send");
        end else begin
          beat_t b;
          b = deferred.pop_front();
          model_event(b.d, b.t);
        end
      end
    end
    if (!rst_n) begin
      timer_sent.delete();
      deferred.delete();
    end
  end

  // TIMER RESULTS, NOTIFICATIONS AND LOST BYTES
  always @(posedge clk) begin
    if (rst_n && res_valid) begin
      if (expected_results.size() == 0) begin
        check(1'b0, "timer check result that no check asked for");
      end else begin
        atr_ctx_pkg::timer_result_t want;
        logic [SlotWidth-1:0] want_slot;
        want = expected_results.pop_front();
        want_slot = expected_result_slots.pop_front();
        check(res_slot == want_slot && res.armed == want.armed &&
              res.due[PATHS-1:0] == want.due[PATHS-1:0] && res.rel == want.rel, $sformatf(
              "timer check of slot %0d: armed %0b due %b rel %0d, expected slot %0d %0b %b %0d",
              res_slot, res.armed, res.due[PATHS-1:0], res.rel, want_slot, want.armed,
              want.due[PATHS-1:0], want.rel));
      end
    end
    if (rst_n && note_valid) begin
      if (expected_notes.size() == 0) begin
        check(1'b0, "notification that the bench did not expect");
      end else begin
        note_t want;
        want = expected_notes.pop_front();
        if (want.kind == RecPathFailed) begin
          want.word4 = 32'(pp_wdata[32'(want.path)%PATHS].entropy);
        end
        check(note == want, $sformatf("notification %h expected %h", note, want));
      end
    end
    if (rst_n && init_done && cnt_inc[CntTimeoutBytes]) begin
      seen_timeout_bytes += 64'(timeout_bytes);
    end
    if (!rst_n) begin
      expected_results.delete();
      expected_result_slots.delete();
      expected_notes.delete();
    end
  end

  always @(posedge clk) begin
    if (rst_n && fb_valid && fb_ready && defer_events) begin
      beat_t b;
      b.d = fb_data;
      b.t = time_ns;
      deferred.push_back(b);
    end
    if (rst_n && fb_valid && fb_ready && !defer_events && SPILL && parking &&
        fb_data.flow == FlowIdWidth'(park_id)) begin
      beat_t b;
      b.d = fb_data;
      b.t = time_ns;
      parked_model.push_back(b);
      handshakes++;
    end else if (rst_n && fb_valid && fb_ready && !defer_events) begin
      model_event(fb_data, time_ns);
      handshakes++;
      last_handshake_cycle = cycle;
      if (probe_armed && 32'(fb_data.flow) % FLOWS == probe_slot) begin
        probe_cycle = cycle;
      end
    end
    if (rst_n && !init_done && pf_we) begin
      sweep_writes++;
      check(pf_wdata == '0 && pp_we == '1 && pp_wdata[0] == '0 && pp_addr == pf_addr,
            "init sweep clears PARAM_FLOW and every PARAM_PATH");
    end
    if (rst_n && init_done && (pf_we || pp_we != '0)) begin
      int unsigned slot;
      expect_t e;
      slot = 32'(pf_we ? pf_addr : pp_addr);
      publishes++;
      check(pf_we ? (pp_we == '0 || pp_addr == pf_addr) : 1'b1, "PARAM writes name one slot");
      if (expected[slot].size() == 0) begin
        check(1'b0, $sformatf("unexpected PARAM write, slot %0d", slot));
      end else begin
        e = expected[slot].pop_front();
        check(pf_we == e.pf, $sformatf(
              "slot %0d PARAM_FLOW write %0b expected %0b", slot, pf_we, e.pf));
        if (pf_we && e.pf) begin
          check(pf_wdata == e.flow, $sformatf(
                "slot %0d PARAM_FLOW %h expected %h", slot, pf_wdata, e.flow));
        end
        check((pp_we != '0) == e.pp, $sformatf("slot %0d PARAM_PATH write", slot));
        if (e.pp) begin
          check(pp_we == PATHS'(1 << e.path), $sformatf(
                "slot %0d PARAM_PATH path %b expected %0d", slot, pp_we, e.path));
          foreach (pp_wdata[q]) begin
            if (q == 32'(e.path)) begin
              param_path_t got;
              got = pp_wdata[q];
              if (e.new_entropy) begin
                check(got.entropy != e.path_data.entropy &&
                      (got.entropy != '0 || e.path_data.entropy == 16'd1), $sformatf(
                      "slot %0d path %0d new entropy %h after %h", slot, q, got.entropy,
                      e.path_data.entropy));
                t_entropy[slot][q] = got.entropy;
                got.entropy = e.path_data.entropy;
              end
              check(got == e.path_data, $sformatf(
                    "slot %0d path %0d PARAM_PATH %h expected %h", slot, q, pp_wdata[q], e.path_data
                    ));
            end
          end
        end
        check(atn_valid == e.atn && (!atn_valid || atn_slot == SlotWidth'(slot)), $sformatf(
              "slot %0d attention %0b expected %0b", slot, atn_valid, e.atn));
      end
      if (probe_armed && slot == probe_slot && pf_we) begin
        longint unsigned latency;
        latency = cycle - probe_cycle;
        if (latency < latency_min) latency_min = latency;
        probe_armed = 1'b0;
      end
    end
    if (rst_n && init_done) begin
      for (int unsigned i = 0; i < NumCounters; i++) begin
        seen_counts[i] += 32'(cnt_inc[i]);
      end
      if (cnt_inc[CntNackBytes]) seen_nack_bytes += 32'(nack_bytes);
    end
    // Commands and evict places leave in the order the lane issued their last micro-ops.
    if (rst_n && u_dut.iss_go && u_dut.iss.valid && u_dut.iss.op.last &&
        (u_dut.iss.op.is_cmd || u_dut.iss.op.spill == atr_ctx_pkg::SpillEvict)) begin
      lane_order.push_back({!u_dut.iss.op.is_cmd, u_dut.iss.op.flow});
    end
    if (rst_n && cmd_out_valid && cmd_out_ready) begin
      logic [FlowIdWidth:0] want_pass;
      out_log.push_back({cmd_out_evict, cmd_out.cmd.flow});
      if (lane_order.size() == 0) begin
        check(1'b0, $sformatf("command output flow %0d place %0b not issued", cmd_out.cmd.flow,
                              cmd_out_evict));
      end else begin
        want_pass = lane_order.pop_front();
        check({cmd_out_evict, cmd_out.cmd.flow} == want_pass, $sformatf(
              "command output flow %0d place %0b, expected flow %0d place %0b in issue order",
              cmd_out.cmd.flow, cmd_out_evict, want_pass[FlowIdWidth-1:0], want_pass[FlowIdWidth]));
      end
      if (cmd_out_evict) begin
        places_seen++;
      end else begin
        cpl_status_e want;
        want = (expected_status.size() != 0) ? expected_status.pop_front() : CplOk;
        check(cmd_out.status == want, $sformatf(
              "command flow %0d status %0d expected %0d", cmd_out.cmd.flow, cmd_out.status, want));
      end
    end
    if (cycle > 64'(Watchdog)) begin
      watchdog_expired("tb_atr_ctx", Watchdog);
    end
  end

  // DRIVERS
  logic [SeqWidth-1:0] next_seq[FLOWS];
  logic [PosWidth-1:0] next_pos[FLOWS] [PATHS];
  logic [GenWidth-1:0] gen_of  [FLOWS];

  task automatic send(fb_desc_t d);
    fb_valid <= 1'b1;
    fb_data  <= d;
    @(posedge clk);
    while (!fb_ready) @(posedge clk);
    fb_valid <= 1'b0;
  endtask

  function automatic fb_desc_t good(int unsigned flow, int unsigned path, logic [2:0] kind,
                                    logic ecn_allowed = 1'b1);
    fb_desc_t d;
    d      = '0;
    d.kind = kind;
    d.flow = FlowIdWidth'(flow);
    d.path = PathWidth'(path);
    d.gen  = gen_of[flow%FLOWS];
    d.seq  = next_seq[flow%FLOWS];
    next_seq[flow%FLOWS]++;
    d.ecn = ecn_allowed && ($urandom_range(0, 3) == 0);
    next_pos[flow%FLOWS][path%PATHS] += 1000;
    d.pos     = next_pos[flow%FLOWS][path%PATHS];
    d.aux     = (kind == FbNack) ? d.seq ^ 16'h5A5A : '0;
    d.ts_echo = time_ns[31:0] - 32'($urandom_range(100, 400));
    return d;
  endfunction

  // Streams are sent back to back, one beat offered every cycle.
  task automatic stream(fb_desc_t beats[$]);
    foreach (beats[i]) begin
      fb_valid <= 1'b1;
      fb_data  <= beats[i];
      @(posedge clk);
      while (!fb_ready) @(posedge clk);
    end
    fb_valid <= 1'b0;
  endtask

  // BAD_PROFILE as the spill unit's command check reads it when the command is offered,
  // unless a case sets the reading itself
  bit bad_profile_forced = 1'b0;
  bit bad_profile_reading = 1'b0;

  function automatic logic check_reading(cmd_t c);
    if (!(c.op inside {CmdCreate, CmdModify})) return 1'b0;
    if (bad_profile_forced) return bad_profile_reading;
    return !profiles[c.profile].valid;
  endfunction

  task automatic command(cmd_t c);
    time_frozen = (c.op == CmdCreate);
    @(posedge clk);
    model_command(c, time_ns);
    cmd_valid <= 1'b1;
    cmd       <= c;
    cmd_bad_profile <= check_reading(c);
    @(posedge clk);
    while (!cmd_ready) @(posedge clk);
    cmd_valid <= 1'b0;
    while (expected_status.size() != 0) @(posedge clk);
    time_frozen = 1'b0;
  endtask

  // Commands queued back to back, the next one offered in the cycle after each handshake.
  task automatic command_run(cmd_t run[$]);
    foreach (run[i]) begin
      model_command(run[i], time_ns);
      cmd_valid <= 1'b1;
      cmd       <= run[i];
      cmd_bad_profile <= check_reading(run[i]);
      @(posedge clk);
      while (!cmd_ready) @(posedge clk);
    end
    cmd_valid <= 1'b0;
    while (expected_status.size() != 0) @(posedge clk);
  endtask

  task automatic create(int unsigned flow, int unsigned npaths, int unsigned profile);
    cmd_t c;
    c = '0;
    c.op = CmdCreate;
    c.flow = FlowIdWidth'(flow);
    gen_of[flow%FLOWS] = gen_of[flow%FLOWS] + 8'd1;
    c.gen = gen_of[flow%FLOWS];
    c.profile = ProfileWidth'(profile);
    c.npaths = 4'(npaths);
    c.tag = 8'(flow);
    c.entropy = 16'(flow * 97);
    c.weight = 32'h1234_5678;
    for (int unsigned p = 0; p < PATHS; p++) begin
      next_pos[flow%FLOWS][p] = '0;
      granted[flow%FLOWS][p]  = 32'h4000_0000;
    end
    next_seq[flow%FLOWS] = 16'($urandom_range(0, 65535));
    command(c);
  endtask

  // PROFILE VALID BIT READ ONCE
  // A commit changes the valid bit of profile 3 between the command check and the lane. With
  // SPILL the lane must follow the check's reading, on which the spill unit has already set
  // the ID state. Without it the lane reads the bit itself and the reading is ignored.
  task automatic profile_read_once();
    int unsigned flow;
    cmd_t c;
    flow = 0;
    for (int unsigned f = FLOWS - 1; f > 0; f--) begin
      if (!model.is_live(f) && !slot_live(f % FLOWS)) begin
        flow = f;
        break;
      end
    end
    check(flow != 0, "a free slot for the profile cases");
    $display("[%0d] profile valid bit read once, flow %0d", cycle, flow);
    profiles[3] = profiles[0];
    model.active[3] = profiles[3];
    bad_profile_forced = 1'b1;

    // read valid by the check, invalid at the lane
    profiles[3].valid = 1'b0;
    bad_profile_reading = 1'b0;
    if (SPILL) model.active[3].valid = 1'b1;
    else model.active[3].valid = 1'b0;
    create(flow, 1, 3);
    drain();
    model.active[3].valid = 1'b0;
    check(model.is_live(flow) == SPILL, $sformatf("flow %0d live %0d after its create",
                                                  flow, model.is_live(flow)));

    // the flow goes again, whichever answer it got
    c = '0;
    c.op = CmdDestroy;
    c.flow = FlowIdWidth'(flow);
    c.gen = gen_of[flow%FLOWS];
    command(c);
    drain();

    // read invalid by the check, valid at the lane
    profiles[3].valid = 1'b1;
    bad_profile_reading = 1'b1;
    if (SPILL) model.active[3].valid = 1'b0;
    else model.active[3].valid = 1'b1;
    create(flow, 1, 3);
    drain();
    model.active[3].valid = 1'b1;
    check(model.is_live(flow) == !SPILL, $sformatf("flow %0d live %0d after its create",
                                                   flow, model.is_live(flow)));
    c.gen = gen_of[flow%FLOWS];
    command(c);
    drain();
    bad_profile_forced = 1'b0;
  endtask

  // TIMER DRIVERS
  task automatic timer_op(int unsigned slot, logic check_op, int unsigned path);
    tmr_valid <= 1'b1;
    tmr_check <= check_op;
    tmr_slot  <= SlotWidth'(slot);
    tmr_path  <= PathWidth'(path);
    @(posedge clk);
    while (!tmr_ready) @(posedge clk);
    tmr_valid <= 1'b0;
  endtask

  // The op is offered with time held at t, so its t32 is exactly t. Time stays held until a
  // timer_op_at releases it.
  task automatic timer_op_hold(int unsigned slot, logic check_op, int unsigned path,
                               logic [63:0] t);
    check(t >= time_ns, "bench time never decreases");
    time_frozen = 1'b1;
    time_ns = t;
    timer_op(slot, check_op, path);
  endtask

  task automatic timer_op_at(int unsigned slot, logic check_op, int unsigned path,
                             logic [63:0] t);
    timer_op_hold(slot, check_op, path, t);
    time_frozen = 1'b0;
    drain();
  endtask

  task automatic send_at(fb_desc_t d, logic [63:0] t);
    time_frozen = 1'b1;
    time_ns = t;
    send(d);
    time_frozen = 1'b0;
  endtask

  task automatic jump_to(logic [63:0] t);
    @(posedge clk);
    time_ns = t;
  endtask

  task automatic grant_bytes(int unsigned slot, int unsigned path, int unsigned bytes);
    granted[slot][path] = granted[slot][path] + bytes;
    grant_start[slot][path] = time_ns[31:0];
    model.flows[slot].granted[path] = granted[slot][path];
  endtask

  // A flow whose paths start empty, on the timer profile.
  task automatic create_timed(int unsigned slot);
    create(slot, PATHS, 3);
    drain();
    for (int unsigned p = 0; p < PATHS; p++) begin
      granted[slot][p] = '0;
      grant_start[slot][p] = '0;
      model.flows[slot].granted[p] = '0;
    end
  endtask

  function automatic fb_desc_t ack_to(int unsigned slot, int unsigned path, logic [2:0] kind,
                                      logic [31:0] pos);
    fb_desc_t d;
    d = good(slot, path, kind, 1'b0);
    d.pos = pos;
    next_pos[slot][path] = pos;
    return d;
  endfunction

  task automatic drain();
    repeat (CcuLatency + 40) @(posedge clk);
  endtask

  task automatic wait_init();
    @(posedge clk);
    check(!fb_ready && !cmd_ready, "no input accepted during the init sweep");
    while (!init_done) begin
      check(!fb_ready && !cmd_ready, "s_fb and commands wait for the init sweep");
      @(posedge clk);
    end
    check(sweep_writes == FLOWS, $sformatf("init sweep wrote %0d PARAM rows", sweep_writes));
    sweep_writes = 0;
  endtask

  // DIRECTED AND RANDOM PHASES
  int unsigned replays_before;
  longint unsigned start_cycle;
  int unsigned sent;
  int unsigned bank0[$];
  logic random_done = 1'b0;
  int unsigned absent[$];
  cmd_t run[$];
  logic run_done = 1'b0;

  // BANKS AND LOST CYCLES
  // The bank of a slot folds every pair of slot bits, as the issue stage does.
  function automatic int unsigned bank_of_slot(int unsigned slot);
    int unsigned bank;
    bank = 0;
    for (int unsigned k = 0; k < SlotWidth; k += 2) begin
      bank ^= (slot >> k) & 32'd3;
    end
    return bank;
  endfunction

  // A cycle is lost when a feedback op waits at the issue input and is not taken. The cause is
  // read from the issue register in that cycle.
  typedef enum int unsigned {
    LostBuffer,
    LostRatePath,
    LostOrder,
    LostCommand,
    LostCauses
  } lost_e;

  longint unsigned lost[LostCauses];
  longint unsigned lost_before[LostCauses];
  longint unsigned offered_low = 0;
  longint unsigned offered_low_before = 0;

  initial begin
    foreach (lost[i]) lost[i] = 0;
  end

  always @(posedge clk) begin
    if (rst_n && init_done) begin
      if (fb_valid && !fb_ready) offered_low++;
      if (u_dut.fb_valid && !u_dut.fb_ready) begin
        if (u_dut.iss.valid && u_dut.front_stall) lost[LostRatePath]++;
        else if (u_dut.iss.valid && u_dut.wb_hold) lost[LostBuffer]++;
        else if (u_dut.iss.valid && u_dut.order_hold) lost[LostOrder]++;
        else lost[LostCommand]++;
      end
    end
  end

  // COMMAND RUNS
  // After a whole command the next op loaded into the issue register is a waiting feedback
  // beat. A contest is a load in which such a beat and a ready command both wait.
  logic            run_active = 1'b0;
  logic            after_command = 1'b0;
  logic            command_seen = 1'b0;
  int unsigned     fb_wait = 0;
  int unsigned     fb_wait_max = 0;
  int unsigned     fb_between = 0;
  int unsigned     fb_between_min = 0;
  int unsigned     run_commands = 0;
  int unsigned     contests = 0;
  int unsigned     skipped_beats = 0;

  task automatic run_reset();
    fb_wait = 0;
    fb_wait_max = 0;
    fb_between_min = 1000;
    run_commands = 0;
    contests = 0;
    skipped_beats = 0;
    command_seen = 1'b0;
  endtask

  always @(posedge clk) begin
    if (rst_n && init_done && run_active) begin
      logic cmd_load;
      logic fb_load;
      cmd_load = u_dut.u_issue.iss_load && u_dut.u_issue.pick_cmd;
      fb_load  = u_dut.fb_valid && u_dut.fb_ready;

      if (fb_valid && !fb_ready) begin
        fb_wait++;
        if (fb_wait > fb_wait_max) fb_wait_max = fb_wait;
      end else begin
        fb_wait = 0;
      end

      if (cmd_load || fb_load) begin
        if (after_command && u_dut.fb_valid) begin
          if (u_dut.u_issue.cmd_req) contests++;
          if (cmd_load) skipped_beats++;
        end
        after_command = cmd_load && u_dut.u_issue.cmd_last;
      end
      if (fb_load) fb_between++;
      if (cmd_load && u_dut.u_issue.cmd_last) begin
        if (command_seen && fb_between < fb_between_min) fb_between_min = fb_between;
        command_seen = 1'b1;
        fb_between = 0;
        run_commands++;
      end
    end else begin
      after_command = 1'b0;
      fb_between = 0;
    end
  end

  task automatic mark_rate();
    replays_before = seen_counts[CntReplays];
    lost_before = lost;
    offered_low_before = offered_low;
  endtask

  task automatic report_rate(string name, int unsigned beats, longint unsigned begin_cycle);
    $display("%s: %0d beats in %0d cycles, %0d replays", name, beats,
             last_handshake_cycle - begin_cycle + 1, seen_counts[CntReplays] - replays_before);
    $display(
        "%s: s_fb_tready low on %0d offered cycles, lost cycles %0d write buffer, %0d rate path, %0d order, %0d command",
        name, offered_low - offered_low_before, lost[LostBuffer] - lost_before[LostBuffer],
        lost[LostRatePath] - lost_before[LostRatePath], lost[LostOrder] - lost_before[LostOrder],
        lost[LostCommand] - lost_before[LostCommand]);
  endtask

  task automatic check_counters(string phase);
    for (int unsigned i = 0; i < NumCounters; i++) begin
      if (i == 32'(CntReplays)) continue;
      check(seen_counts[i] == expected_counts[i], $sformatf(
            "%s: counter %0d is %0d, model %0d", phase, i, seen_counts[i], expected_counts[i]));
    end
    check(seen_nack_bytes == expected_nack_bytes, $sformatf(
          "%s: NACK bytes %0d, expected %0d", phase, seen_nack_bytes, expected_nack_bytes));
    check(seen_timeout_bytes == expected_timeout_bytes, $sformatf(
          "%s: timeout bytes %0d, expected %0d", phase, seen_timeout_bytes,
          expected_timeout_bytes));
    check(expected_results.size() == 0 && expected_notes.size() == 0, $sformatf(
          "%s: %0d timer results and %0d notifications missing", phase, expected_results.size(),
          expected_notes.size()));
  endtask

  task automatic check_published(string phase);
    for (int unsigned f = 0; f < FLOWS; f++) begin
      check(expected[f].size() == 0, $sformatf(
            "%s: slot %0d has %0d PARAM writes missing", phase, f, expected[f].size()));
    end
  endtask

  // Window refresh: an epoch op that raises the window and, behind it on the same path, an op
  // that changes nothing. The second op must not see the first op's raise as its own.
  task automatic window_refresh(int unsigned flow, int unsigned path);
    fb_desc_t d;
    for (int unsigned gap = 0; gap <= CcuLatency + 2; gap++) begin
      repeat (300) @(posedge clk);
      d = good(flow, path, FbAck, 1'b0);
      send(d);
      repeat (gap) @(posedge clk);
      d = good(flow, path, FbProbeReply, 1'b0);
      d.retx = 1'b1;
      send(d);
    end
    drain();
  endtask

  // TIMER CASES
  localparam logic [31:0] Rto = 32'd1_000_000;

  task automatic timer_cases();
    logic [63:0] t0;
    logic [63:0] t;
    fb_desc_t beats[$];
    longint unsigned offered;
    longint unsigned worst_wait;
    int unsigned slot;
    int unsigned second;

    $display("[%0d] timers", cycle);
    second = (PATHS > 1) ? 1 : 0;

    // quiet path: quiet since the create, granted 4 KB at 1,995 us, checked at 2,000 us
    slot = 127;
    create_timed(slot);
    t0 = time_ns;
    jump_to(t0 + 64'd1_995_000);
    grant_bytes(slot, 0, 4096);
    timer_op_hold(slot, 1'b1, 0, t0 + 64'd2_000_000);
    timer_op_at(slot, 1'b0, 0, t0 + 64'd2_000_000);
    jump_to(t0 + 64'd2_010_000);
    send(ack_to(slot, 0, FbAck, granted[slot][0]));
    drain();
    timer_op_at(slot, 1'b1, 0, t0 + 64'd2_020_000);

    // timeout, then a late ACK and one past G
    slot = 126;
    create_timed(slot);
    t0 = time_ns;
    grant_bytes(slot, 0, 8192);
    t = t0 + 64'd10_000;
    send_at(ack_to(slot, 0, FbAck, 4096), t);
    drain();
    timer_op_hold(slot, 1'b1, 0, t + 64'(Rto) - 64'd50);
    timer_op_hold(slot, 1'b1, 0, t + 64'(Rto) + 64'd100);
    timer_op_at(slot, 1'b0, 0, t + 64'(Rto) + 64'd100);
    send(ack_to(slot, 0, FbAck, 8192));
    send(ack_to(slot, 0, FbAck, 9000));
    drain();
    timer_op_at(slot, 1'b1, 0, time_ns);

    // three timeouts in a row fail the path, and a probe follows one interval later
    slot = 123;
    create_timed(slot);
    for (int unsigned i = 0; i < 3; i++) begin
      grant_bytes(slot, second, 4096);
      t = time_ns;
      timer_op_hold(slot, 1'b0, second, t + 64'(Rto));
      timer_op_at(slot, 1'b0, second, t + 64'(Rto) + 64'd1);
    end
    t = t + 64'(Rto) + 64'd1;
    timer_op_hold(slot, 1'b1, 0, t + 64'(Rto));
    timer_op_hold(slot, 1'b0, second, t + 64'(Rto));
    timer_op_hold(slot, 1'b0, second, t + 64'(Rto) + 64'd1);
    timer_op_at(slot, 1'b1, 0, t + 64'(Rto) + 64'd2);
    send(good(slot, second, FbProbeReply, 1'b0));
    drain();
    timer_op_at(slot, 1'b1, 0, time_ns);

    // ECN mark, NACK and timeout of one flow issued together, in the order the lane takes them
    slot = 122;
    create_timed(slot);
    grant_bytes(slot, 0, 4096);
    jump_to(time_ns + 64'(Rto) + 64'd100);
    defer_events = 1'b1;
    beats.delete();
    beats.push_back(ack_to(slot, 0, FbCnp, 0));
    beats.push_back(ack_to(slot, 0, FbNack, 0));
    fork
      stream(beats);
      begin
        @(posedge clk);
        timer_op(slot, 1'b0, 0);
      end
    join
    drain();
    defer_events = 1'b0;

    // back-to-back events of one flow around a timeout op, and a second timer op that waits for
    // its share of a full feedback stream
    slot = 127;
    grant_bytes(slot, second, 2048);
    jump_to(time_ns + 64'(Rto) + 64'd100);
    defer_events = 1'b1;
    beats.delete();
    for (int unsigned i = 0; i < 64; i++) begin
      int unsigned q;
      q = (i / 2) % PATHS;
      if (i % 2 == 1 || q == second) begin
        beats.push_back(ack_to(slot, second, FbCnp, 0));
      end else begin
        beats.push_back(ack_to(slot, q, FbAck, model.flows[slot].completed[q]));
      end
    end
    worst_wait = 0;
    fork
      stream(beats);
      begin
        repeat (4) @(posedge clk);
        timer_op(slot, 1'b1, 0);
        offered = cycle;
        timer_op(slot, 1'b0, second);
        worst_wait = cycle - offered;
      end
    join
    drain();
    defer_events = 1'b0;
    $display("second timer op under a full feedback stream waited %0d cycles", worst_wait);
    check(worst_wait <= 64'(atr_ctx_pkg::TimerShare) + 2, "timer op issued within its share");
    send(ack_to(slot, second, FbAck, granted[slot][second]));
    drain();
    timer_op_at(slot, 1'b1, 0, time_ns);
  endtask

  // SPILL CASES
  // Bench state of a slot that belongs to its flow, kept while the flow is in host memory.
  typedef struct {
    logic [GenWidth-1:0]     gen;
    logic [SeqWidth-1:0]     seq;
    logic [PosWidth-1:0]     pos      [PATHS];
    logic [PosWidth-1:0]     given    [PATHS];
    logic [TsWidth-1:0]      start    [PATHS];
    logic [TsWidth-1:0]      progress [PATHS];
    logic [1:0]              timeouts [PATHS];
    health_e                 health   [PATHS];
    logic [1:0]              probe_seq[PATHS];
    logic [EntropyWidth-1:0] entropy  [PATHS];
    logic [PosWidth-1:0]     window   [PATHS];
    logic [GapWidth-1:0]     gap;
  } slot_state_t;

  slot_state_t saved[int unsigned];
  logic evict_taken = 1'b0;
  bit hold_beats = 1'b0;  // the grant lane has not taken the evict
  int unsigned create_watch = 0;
  longint unsigned create_issue_at = 0;  // first micro-op of the watched create
  longint unsigned first_beat_at = 0;

  always @(posedge clk) begin
    if (rst_n && u_dut.iss_go && u_dut.iss.valid && u_dut.iss.op.is_cmd &&
        u_dut.iss.op.cmd.op == CmdCreate && 32'(u_dut.iss.op.flow) == create_watch &&
        create_issue_at == 0) begin
      create_issue_at = cycle;
    end
    if (rst_n && evict_beat_valid && evict_beat_ready && evict_beat.beat == 4'd0) begin
      first_beat_at = cycle;
    end
  end
  int unsigned wb_starts = 0;

  always @(posedge clk) begin
    if (rst_n && init_done && u_dut.wb_hold && !u_dut.u_publish.held_q) wb_starts++;
  end

  initial begin
    if (SPILL) begin
      forever begin
        @(posedge clk);
        evict_beat_ready <= !hold_beats && ($urandom_range(0, 2) != 0);
      end
    end
  end

  function automatic void save_slot(int unsigned flow);
    int unsigned slot;
    slot_state_t st;
    slot = flow % FLOWS;
    st.gen = gen_of[slot];
    st.seq = next_seq[slot];
    st.gap = pub_gap[slot];
    for (int unsigned p = 0; p < PATHS; p++) begin
      st.pos[p] = next_pos[slot][p];
      st.given[p] = granted[slot][p];
      st.start[p] = grant_start[slot][p];
      st.progress[p] = t_progress[slot][p];
      st.timeouts[p] = t_timeouts[slot][p];
      st.health[p] = t_health[slot][p];
      st.probe_seq[p] = t_probe_seq[slot][p];
      st.entropy[p] = t_entropy[slot][p];
      st.window[p] = pub_window[slot][p];
    end
    saved[flow] = st;
  endfunction

  function automatic void restore_slot(int unsigned flow);
    int unsigned slot;
    slot_state_t st;
    slot = flow % FLOWS;
    st = saved[flow];
    gen_of[slot] = st.gen;
    next_seq[slot] = st.seq;
    pub_gap[slot] = st.gap;
    for (int unsigned p = 0; p < PATHS; p++) begin
      next_pos[slot][p] = st.pos[p];
      granted[slot][p] = st.given[p];
      grant_start[slot][p] = st.start[p];
      t_progress[slot][p] = st.progress[p];
      t_timeouts[slot][p] = st.timeouts[p];
      t_health[slot][p] = st.health[p];
      t_probe_seq[slot][p] = st.probe_seq[p];
      t_entropy[slot][p] = st.entropy[p];
      pub_window[slot][p] = st.window[p];
    end
  endfunction

  // The evicted record must hold the model's FLOW_CC and PATH_CC state in the record layout
  // and nothing else.
  function automatic void check_record(int unsigned flow, spill_record_t rec);
    atr_model_flow f;
    atr_ctx_pkg::flow_row_t row;
    int unsigned slot;
    string name;
    slot = flow % FLOWS;
    f = model.flows[flow];
    row = rec.body.flow;
    name = $sformatf("evict of flow %0d", flow);
    check(rec.head == '0 && rec.body.pace == '0 && rec.body.granted == '0 && rec.pad == '0,
          {name, ": only the event lane's fields are set"});
    check(row.live && 32'(row.flow) == flow && row.gen == f.gen && row.profile == f.profile &&
          row.class_id == f.class_id && 32'(row.npaths) == f.npaths && row.weight == f.weight,
          {name, ": flow identity and command fields"});
    check(row.eligible == f.eligible && row.seq_valid == f.seq_valid && row.seq_hi == f.seq_hi &&
          row.seq_map == f.seq_map && 32'(row.tokens) == f.tokens && 32'(row.gap) == f.gap,
          $sformatf("%s: eligible %b seq %0b %h %h tokens %0d gap %0d, model %b %0b %h %h %0d %0d",
                    name, row.eligible, row.seq_valid, row.seq_hi, row.seq_map, row.tokens,
                    row.gap, f.eligible, f.seq_valid, f.seq_hi, f.seq_map, f.tokens, f.gap));
    check(row.tb_stamp - f.tb_stamp_lo <= f.tb_stamp_hi - f.tb_stamp_lo,
          {name, ": bucket stamp inside the model's interval"});
    for (int unsigned p = 0; p < MaxPaths; p++) begin
      if (p < PATHS) begin
        atr_ctx_pkg::path_row_t path;
        rtt_state_t got;
        rtt_state_t want;
        path = rec.body.path[p];
        check(row.completed[p] == f.completed[p] && row.rate[p] == f.rate[p] &&
              row.progress[p] == t_progress[slot][p] &&
              32'(row.timeouts[p]) == 32'(t_timeouts[slot][p]) &&
              row.health[p] == t_health[slot][p] &&
              32'(row.probe_seq[p]) == 32'(t_probe_seq[slot][p]), $sformatf(
              "%s path %0d: C %h rate %h progress %h timeouts %0d health %0d, model %h %h %h %0d %0d",
              name, p, row.completed[p], row.rate[p], row.progress[p], row.timeouts[p],
              row.health[p], f.completed[p], f.rate[p], t_progress[slot][p],
              t_timeouts[slot][p], t_health[slot][p]));
        got  = path.rtt;
        want = f.rtt[p];
        check(got.epoch_start - f.epoch_lo[p] <= want.epoch_start - f.epoch_lo[p],
              $sformatf("%s path %0d: epoch start inside the model's interval", name, p));
        got.epoch_start = want.epoch_start;
        check(got == want && path.entropy == t_entropy[slot][p] && 32'(path.cwnd) == f.cwnd[p] &&
              path.inv_srtt == f.inv[p] && path.window == f.window[p], $sformatf(
              "%s path %0d: rtt %h entropy %h cwnd %0d inv %h window %0d, model %h %h %0d %h %0d",
              name, p, got, path.entropy, path.cwnd, path.inv_srtt, path.window, want,
              t_entropy[slot][p], f.cwnd[p], f.inv[p], f.window[p]));
      end else begin
        check(rec.body.path[p] == '0, $sformatf("%s: path row %0d above the build is 0", name, p));
      end
    end
  endfunction

  task automatic evict_flow(int unsigned flow, logic [2:0] entry, output spill_record_t rec);
    atr_ctx_pkg::timer_result_t cancel;
    logic [atr_spill_pkg::RecordBits-1:0] bits;
    logic want_work;
    int unsigned slot;
    int unsigned beat;
    slot = flow % FLOWS;
    cancel = '0;
    cancel.armed = atr_ctx_pkg::ResCancel;
    cancel.rel = atr_ctx_pkg::TimerRelWidth'(atr_ctx_pkg::TimerRelMax);
    expected_results.push_back(cancel);
    expected_result_slots.push_back(SlotWidth'(slot));
    want_work = 1'b0;
    for (int unsigned p = 0; p < PATHS; p++) begin
      want_work |= t_health[slot][p] == HealthProbing;
    end
    evict_valid <= 1'b1;
    evict.flow  <= FlowIdWidth'(flow);
    evict.entry <= entry;
    @(posedge clk);
    while (!evict_ready) @(posedge clk);
    evict_valid <= 1'b0;
    evict_taken = 1'b1;
    bits = '0;
    beat = 0;
    while (beat < atr_spill_pkg::RecordBeats) begin
      @(posedge clk);
      if (evict_beat_valid && evict_beat_ready) begin
        check(32'(evict_beat.beat) == beat && evict_beat.entry == entry, $sformatf(
              "evict beat %0d entry %0d, expected %0d %0d", evict_beat.beat, evict_beat.entry,
              beat, entry));
        check(evict_beat.work == (beat == atr_spill_pkg::RecordBeats - 1 && want_work),
              $sformatf("evict beat %0d work flag %0b", beat, evict_beat.work));
        bits[beat*AxiDataWidth+:AxiDataWidth] = evict_beat.data;
        beat++;
      end
    end
    rec = spill_record_t'(bits);
    evicted[flow] = 1'b1;
  endtask

  // The install restores the rows from the record, publishes them and re-arms the timer from
  // them at its issue time, which the bench holds fixed.
  task automatic install_flow(int unsigned flow, spill_record_t rec);
    logic [atr_spill_pkg::RecordBits-1:0] bits;
    atr_ctx_pkg::timer_result_t rearm;
    atr_model_flow f;
    logic [63:0] t;
    int unsigned slot;
    logic any_due;
    slot = flow % FLOWS;
    f = model.flows[flow];

    // the grant lane's fields carry values the event lane must not take
    rec.head = {4{$urandom()}};
    rec.body.pace = '1;
    rec.pad = '1;
    for (int unsigned p = 0; p < PATHS; p++) begin
      rec.body.granted[p].granted  = granted[slot][p];
      rec.body.granted[p].start_ns = grant_start[slot][p];
    end

    time_frozen = 1'b1;
    @(posedge clk);
    t = time_ns;
    for (int unsigned p = 0; p < PATHS; p++) begin
      expect_t e;
      e = '0;
      e.pf = p == PATHS - 1;
      e.flow = scored(model.flow_params(f), flow);
      e.pp = 1'b1;
      e.path = PathWidth'(p);
      e.path_data = model.path_params(f, p);
      e.path_data.entropy = t_entropy[slot][p];
      e.path_data.probing = t_health[slot][p] == HealthProbing;
      e.path_data.probe_seq = t_probe_seq[slot][p];
      e.window_known = 1'b1;
      expected[slot].push_back(e);
    end

    rearm = '0;
    rearm.rel = atr_ctx_pkg::TimerRelWidth'(atr_ctx_pkg::TimerRelMax);
    any_due = 1'b0;
    for (int unsigned q = 0; q < PATHS; q++) begin
      logic pending;
      logic timeout;
      logic probe;
      longint unsigned rel;
      path_due(slot, q, t[31:0], pending, timeout, probe, rel);
      if (pending) rearm.armed = atr_ctx_pkg::ResRearm;
      any_due |= timeout || probe;
      if (rel < 64'(rearm.rel)) rearm.rel = atr_ctx_pkg::TimerRelWidth'(rel);
    end
    if (rearm.armed != atr_ctx_pkg::ResRearm) rearm.armed = atr_ctx_pkg::ResCancel;
    if (any_due) rearm.rel = '0;
    expected_results.push_back(rearm);
    expected_result_slots.push_back(SlotWidth'(slot));

    bits = rec;
    for (int unsigned k = 0; k < atr_spill_pkg::RecordBeats; k++) begin
      if ($urandom_range(0, 3) == 0) begin
        install_valid <= 1'b0;
        repeat ($urandom_range(1, 3)) @(posedge clk);
      end
      install_valid      <= 1'b1;
      install.flow       <= FlowIdWidth'(flow);
      install.held_valid <= 1'b1;
      install.held_count <= $urandom();
      install.held_gen   <= 8'($urandom());
      install.beat       <= atr_spill_pkg::BeatIdxWidth'(k);
      install.last       <= k == atr_spill_pkg::RecordBeats - 1;
      install.data       <= bits[k*AxiDataWidth+:AxiDataWidth];
      @(posedge clk);
      while (!install_ready) @(posedge clk);
    end
    install_valid <= 1'b0;
    drain();
    time_frozen = 1'b0;
    evicted.delete(flow);

    // the rate-path monitor learns the restored rows once older ops of the slot have left it
    for (int unsigned p = 0; p < PATHS; p++) begin
      left_cwnd[slot][p] = rec.body.path[p].cwnd;
      left_inv[slot][p]  = rec.body.path[p].inv_srtt;
    end
    left_rate[slot] = rec.body.flow.rate;
  endtask

  // Parked events go back in arrival order, each applied to the model as it leaves.
  task automatic release_parked();
    parking = 1'b0;
    foreach (parked_model[i]) begin
      model_event(parked_model[i].d, parked_model[i].t);
    end
    parked_model.delete();
    while (parked.size() != 0) begin
      replay_valid <= 1'b1;
      replay_item  <= parked.pop_front();
      @(posedge clk);
      while (!lane_ready) @(posedge clk);
    end
    replay_valid <= 1'b0;
  endtask

  task automatic spill_stream(int unsigned flows[$], int unsigned count);
    fb_desc_t beats[$];
    for (int unsigned i = 0; i < count; i++) begin
      int unsigned flow;
      flow = flows[$urandom_range(0, flows.size() - 1)];
      beats.push_back(good(flow, $urandom_range(0, PATHS - 1), 3'($urandom_range(1, 4))));
    end
    stream(beats);
  endtask

  task automatic spill_cases();
    int unsigned a;
    int unsigned b;
    int unsigned c;
    int unsigned other;
    int unsigned replays_base;
    int unsigned wb_base;
    int unsigned lane_base;
    int unsigned live_flows[$];
    spill_record_t rec_a;
    spill_record_t rec_b;
    spill_record_t rec_other;
    fb_desc_t d;

    $display("[%0d] spill", cycle);
    a = 20;
    b = 24;
    c = 28;
    other = a + FLOWS;
    replays_base = seen_counts[CntReplays];
    wb_base = wb_starts;
    lane_base = replays_sent;
    create(a, PATHS, 0);
    create(b, PATHS, 3);
    create(c, PATHS, 1);
    drain();

    // evict behind events of the flow still in flight, then install into the same slot with
    // events parked in between and replayed after the install
    live_flows = '{a, b, c};
    spill_stream(live_flows, 60);
    repeat (3) @(posedge clk);
    while (ing_valid) @(posedge clk);
    evict_flow(b, 3'd3, rec_b);
    check_record(b, rec_b);
    parking = 1'b1;
    park_id = b;
    spill_stream(live_flows, 40);
    drain();
    check(parked.size() != 0, "events of the evicted flow were parked");
    install_flow(b, rec_b);
    release_parked();
    spill_stream(live_flows, 60);
    drain();
    check_published("spill, same slot");
    check_counters("spill, same slot");

    // the slot is emptied for another flow and the first flow comes back after that flow
    save_slot(a);
    evict_flow(a, 3'd5, rec_a);
    check_record(a, rec_a);
    create(other, PATHS, 2);
    live_flows = '{other, b, c};
    spill_stream(live_flows, 60);
    repeat (3) @(posedge clk);
    while (ing_valid) @(posedge clk);
    // The install follows the evict at once, so its first micro-op meets the evict's still
    // in flight on the slot.
    save_slot(other);
    evict_taken = 1'b0;
    fork
      evict_flow(other, 3'd6, rec_other);
      begin
        while (!evict_taken) @(posedge clk);
        restore_slot(a);
        install_flow(a, rec_a);
      end
    join
    save_slot(a);
    restore_slot(other);
    check_record(other, rec_other);
    restore_slot(a);
    live_flows = '{a, b, c};
    spill_stream(live_flows, 80);
    drain();
    check_published("spill, other flow");
    check_counters("spill, other flow");

    // A modify that waits in the command queue when an evict of its flow arrives leaves
    // ahead of the evict's place, which carries the flow and follows the evict's micro-ops.
    begin
      cmd_t m;
      spill_record_t rec_c;
      int unsigned places_base;
      m = '0;
      m.op = CmdModify;
      m.flow = FlowIdWidth'(c);
      m.gen = gen_of[c];
      m.profile = 4'd2;
      m.class_id = 3'd4;
      m.weight = '1;
      places_base = places_seen;
      out_log.delete();
      cmd_out_ready <= 1'b0;
      fork
        command(m);
        begin
          @(posedge clk);
          while (!(cmd_valid && cmd_ready)) @(posedge clk);
          evict_flow(c, 3'd2, rec_c);
          repeat (20) @(posedge clk);
          check(!cmd_out_evict || !cmd_out_valid, "place behind the queued modify");
          cmd_out_ready <= 1'b1;
        end
      join
      drain();
      check(out_log.size() == 2 && out_log[0] == {1'b0, FlowIdWidth'(c)} &&
            out_log[1] == {1'b1, FlowIdWidth'(c)},
            $sformatf("modify then the evict's place of flow %0d on cmd_o, %0d entries seen",
                      c, out_log.size()));
      check(places_seen - places_base == 1, "one place per evict");
      check_record(c, rec_c);
      install_flow(c, rec_c);
      live_flows = '{a, b, c};
      spill_stream(live_flows, 40);
      drain();
      check_published("spill, modify ahead of an evict");
      check_counters("spill, modify ahead of an evict");
    end

    // rejects decided by the spill unit, and a stateless cause ahead of them
    id_mark[200] = IdAbsent;
    id_mark[201] = IdFailed;
    send(good(200, 0, FbAck));
    send(good(201, 1, FbNack));
    d = good(200, 0, FbAck);
    d.kind = FbReserved;
    send(d);
    d = good(201, 0, FbAck);
    d.kind = 3'd6;
    send(d);
    d = good(201, 0, FbAck);
    d.ts_echo = time_ns[31:0] + 32'd1000;
    send(d);
    drain();
    check(expected_counts[32'(RejSpillFailed)] == 1 && expected_counts[32'(RejNoFlow)] != 0,
          "the bench expects causes 5 and 11");
    check_published("spill rejects");
    check_counters("spill rejects");
    id_mark[200] = IdLive;
    id_mark[201] = IdLive;

    // COUNTER[23] counts held ops and replays
    check(replays_sent - lane_base != 0, "replays were sent");
    check(seen_counts[CntReplays] - replays_base == (wb_starts - wb_base) + (replays_sent - lane_base),
          $sformatf("COUNTER[23] rose by %0d for %0d held ops and %0d replays",
                    seen_counts[CntReplays] - replays_base, wb_starts - wb_base,
                    replays_sent - lane_base));

    // A create into the slot of an evict whose beats are held (the grant lane has not taken the
    // evict) waits at the command input. Its first micro-op issues only after the evict's first
    // beat has left beside the grant lane's.
    begin
      spill_record_t rec_c;
      int unsigned y;
      y = c + FLOWS;
      create_watch = y;
      create_issue_at = 0;
      first_beat_at = 0;
      evict_taken = 1'b0;
      hold_beats = 1'b1;
      fork
        evict_flow(c, 3'd4, rec_c);
        begin
          // the lane has taken the evict, so the reference treats the slot as free
          while (!evict_taken) @(posedge clk);
          evicted[c] = 1'b1;
          create(y, PATHS, 1);
        end
        begin
          while (!evict_taken) @(posedge clk);
          repeat (200) @(posedge clk);
          check(create_issue_at == 0, "create into the evicted slot held while the evict's beats wait");
          hold_beats = 1'b0;
        end
      join
      drain();
      check(create_issue_at > first_beat_at && first_beat_at != 0, $sformatf(
            "create of flow %0d issued at cycle %0d, the evict's first beat left at %0d", y,
            create_issue_at, first_beat_at));
      $display("create into an evicted slot: first micro-op %0d cycles after the evict's first beat",
               create_issue_at - first_beat_at);
      check_published("spill, create behind an evict");
      check_counters("spill, create behind an evict");
    end
  endtask

  initial begin
    fb_desc_t beats[$];
    fb_desc_t d;

    cfg = '0;
    cfg.clock_scale = ClockScaleReset;
    cfg.max_rtt_ns = 24'd100000;
    cfg.seq_ahead = SeqAheadReset;
    for (int unsigned i = 0; i < NumProfiles; i++) begin
      profiles[i] = '0;
    end
    profiles[0].valid = 1'b1;
    profiles[0].mtu_log2 = 4'd12;
    profiles[0].srtt_shift = 3;
    profiles[0].clamp_shift = 2;
    profiles[0].alpha_shift = 4;
    profiles[0].ai = 16'd256;
    profiles[0].beta = 8'd128;
    profiles[0].target_ns = 24'd50;
    profiles[0].init_rtt_ns = 24'd150;
    profiles[0].wnd_init = 24'd2560;
    profiles[0].wnd_floor = 24'd256;
    profiles[0].wnd_ceil = 24'h02_0000;
    profiles[0].rate_min = 32'h0003_3333;
    profiles[0].rate_max = 32'h6400_0000;
    profiles[0].min_window_ns = 32'd50000;
    profiles[1] = profiles[0];
    profiles[1].mtu_log2 = 4'd9;
    profiles[1].tb_depth = 8'd2;
    profiles[1].tb_shift = 5'd10;
    profiles[1].wnd_init = 24'd1024;
    profiles[1].rate_max = 32'h0100_0000;
    profiles[2] = profiles[0];
    profiles[2].target_ns = 24'd1_000_000;
    profiles[2].ai = 16'd512;
    profiles[3] = profiles[0];
    profiles[3].init_rtt_ns = 24'd20_000;
    profiles[3].target_ns = 24'd5_000;
    profiles[3].rto_ns = Rto;
    for (int unsigned f = 0; f < FLOWS; f++) begin
      gen_of[f] = 8'(f);
      run_state[f] = run_state_e'(f % 4);
      for (int unsigned p = 0; p < PATHS; p++) begin
        granted[f][p]  = '0;
        grant_start[f][p] = '0;
        next_pos[f][p] = '0;
      end
    end
    model_reset();

    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    wait_init();

    // single event latency
    create(1, PATHS, 0);
    drain();
    probe_slot  = 1;
    probe_armed = 1'b1;
    send(good(1, 0, FbAck));
    drain();
    check(!probe_armed, "latency probe published");
    $display("handshake to PARAM write: %0d cycles", latency_min);
    check(latency_min <= 20, $sformatf("latency %0d above 20 cycles", latency_min));

    // The spill build runs the latency probe, the random phase and its own cases.
    if (!SPILL) begin
    // every path of one flow, alternating back to back
    create(2, PATHS, 0);
    beats.delete();
    for (int unsigned i = 0; i < 64; i++) begin
      beats.push_back(good(2, i % PATHS, FbAck));
    end
    for (int unsigned i = 0; i < 16; i++) begin
      beats.push_back(good(2, (i % 2) * (PATHS - 1), FbAck));
    end
    mark_rate();
    start_cycle = cycle;
    stream(beats);
    drain();
    report_rate("one flow, paths alternating", beats.size(), start_cycle + 1);
    check(last_handshake_cycle - start_cycle <= 64'(beats.size() + 8),
          "one flow at one op per clock");

    // same-bank streams of two, four and every flow of bank 0 outside the directed flows, and a
    // stream over the slots that share slot[1:0], which acknowledgements in grant order resemble
    bank0.delete();
    for (int unsigned f = 0; f < FLOWS; f++) begin
      if (bank_of_slot(f) == 0 && (f == 0 || f >= 16)) bank0.push_back(f);
    end
    for (int unsigned f = 1; f < FLOWS; f++) begin
      if (f % NumBanks == 0 || (bank_of_slot(f) == 0 && f >= 16)) begin
        create(f, PATHS, 0);
      end
    end
    create(0, PATHS, 0);
    drain();
    for (int unsigned n = 2; n <= bank0.size(); n = (n == 4) ? bank0.size() : n * 2) begin
      beats.delete();
      for (int unsigned i = 0; i < 128; i++) begin
        beats.push_back(good(bank0[i%n], 0, FbAck));
      end
      mark_rate();
      start_cycle = cycle;
      stream(beats);
      drain();
      report_rate($sformatf("bank 0 stream of %0d flows", n), beats.size(), start_cycle + 1);
      if (n == bank0.size()) begin
        check(seen_counts[CntReplays] > replays_before, "write buffer filled and held an op");
      end
      if (n <= 4) begin
        check(last_handshake_cycle - start_cycle <= 64'(beats.size() + 8), $sformatf(
              "stream of %0d flows at one per clock", n));
      end
      if (n == bank0.size()) break;
    end
    beats.delete();
    for (int unsigned i = 0; i < 128; i++) begin
      beats.push_back(good((i % (FLOWS / NumBanks)) * NumBanks, 0, FbAck));
    end
    mark_rate();
    start_cycle = cycle;
    stream(beats);
    drain();
    report_rate($sformatf("slot[1:0] = 0 stream of %0d flows", FLOWS / NumBanks), beats.size(),
                start_cycle + 1);
    check(last_handshake_cycle - start_cycle <= 64'(beats.size() + 8),
          "flows sharing slot[1:0] at one per clock");

    // E1: two events of one path with 0 to 15 idle cycles between
    $display("[%0d] late fields across publish", cycle);
    for (int unsigned gap = 0; gap <= 15; gap++) begin
      send(good(2, 0, FbAck));
      repeat (gap) @(posedge clk);
      send(good(2, 0, FbAck));
      repeat (30) @(posedge clk);
    end

    // E2: paths of one flow back to back
    if (PATHS > 1) begin
      beats.delete();
      beats.push_back(good(2, 0, FbAck));
      beats.push_back(good(2, 1, FbAck));
      stream(beats);
      repeat (30) @(posedge clk);
      beats.delete();
      beats.push_back(good(2, 1, FbAck));
      beats.push_back(good(2, 0, FbAck));
      beats.push_back(good(2, 1, FbAck));
      stream(beats);
      drain();
    end

    // E3: an epoch op, then its own path and another path of the flow back to back
    for (int unsigned n = 0; n < 4; n++) begin
      repeat (300) @(posedge clk);
      beats.delete();
      beats.push_back(good(2, 0, FbAck));
      beats.push_back(good(2, 0, FbAck));
      beats.push_back(good(2, (PATHS > 1) ? 1 : 0, FbAck));
      beats.push_back(good(2, 0, FbAck));
      stream(beats);
    end
    drain();
    check(seen_counts[CntEpochs] > 4, "epoch ops seen");

    // every reject cause, and a reject between two accepted events of one flow
    $display("[%0d] reject causes", cycle);
    create(5, (PATHS > 1) ? PATHS - 1 : 1, 0);
    create(6, 1, 1);
    drain();
    d = good(5, 0, FbAck);
    send(d);
    d = good(5, 0, FbAck);
    d.flow = 16'(1 << SPACE);
    if (SPACE < 16) send(d);
    d = good(5, 0, 3'd6);
    send(d);
    d = good(5, 0, FbAck);
    d.path = 3'(PATHS % 8);
    if (PATHS < 8) send(d);
    d = good(5, 0, FbAck);
    d.ts_echo = time_ns[31:0] + 32'd1000;
    send(d);
    d = good(5, 0, FbAck);
    d.ts_echo = time_ns[31:0] - 32'd200000;
    send(d);
    d = good(7, 0, FbAck);
    send(d);
    d = good(5, 0, FbAck);
    d.gen = d.gen + 8'd1;
    send(d);
    if (PATHS > 1) begin
      d = good(5, PATHS - 1, FbAck);
      send(d);
    end
    d = good(5, 0, FbAck);
    d.seq = d.seq + 16'd2000;
    send(d);
    d = good(5, 0, FbAck);
    send(d);
    d.ts_echo = time_ns[31:0] - 32'd300;
    send(d);
    d = good(5, 0, FbNack);
    d.pos = 32'h5000_0000;
    send(d);
    d = good(6, 0, FbAck);
    send(d);
    d = good(6, 0, FbAck);
    send(d);
    d = good(6, 0, FbAck);
    send(d);
    d = good(5, 0, FbCnp);
    send(d);
    d = good(5, 0, FbProbeReply);
    d.retx = 1'b1;
    send(d);
    drain();
    // a duplicate between two accepted events, back to back and at every spacing
    for (int unsigned gap = 0; gap <= 20; gap++) begin
      beats.delete();
      beats.push_back(good(5, 0, FbAck));
      d = beats[0];
      beats.push_back(d);
      stream(beats);
      repeat (gap) @(posedge clk);
      send(good(5, 0, FbAck));
    end
    drain();
    for (int unsigned c = 0; c < 11; c++) begin
      if ((c == 32'(RejFlowRange) && SPACE >= 16) || (c == 32'(RejPath) && PATHS == 1)) continue;
      check(seen_counts[c] != 0, $sformatf("reject cause %0d seen", c));
    end

    // window published by an older op while the younger one waits beside the rate path
    $display("[%0d] window refresh", cycle);
    create(11, PATHS, 2);
    window_refresh(11, 0);
    if (PATHS > 1) window_refresh(11, PATHS - 1);

    // commands interleaved with events
    $display("[%0d] commands", cycle);
    fork
      begin
        cmd_t c;
        c = '0;
        c.op = CmdNone;
        c.flow = 16'd9;
        command(c);
        c.op = CmdCreate;
        c.npaths = 4'(PATHS + 1);
        command(c);
        c.npaths  = 4'd1;
        c.profile = 4'd3;
        command(c);
        c.profile = 4'd0;
        c.flow = 16'd2;
        command(c);
        c.op   = CmdModify;
        c.flow = 16'd9;
        command(c);
        c.op = CmdModify;
        c.flow = 16'd2;
        c.gen = gen_of[2];
        c.profile = 4'd1;
        c.weight = 32'hFFFF_0000;
        command(c);
        c.op   = CmdDestroy;
        c.flow = 16'd1;
        c.gen  = gen_of[1] + 8'd1;
        command(c);
        c.gen = gen_of[1];
        command(c);
      end
      begin
        for (int unsigned i = 0; i < 200; i++) begin
          send(good(4 + NumBanks * (i % 3), i % PATHS, FbAck));
        end
      end
    join
    beats.delete();
    beats.push_back(good(1, 0, FbAck));
    stream(beats);
    create(1, 1, 0);
    beats.delete();
    for (int unsigned i = 0; i < 8; i++) beats.push_back(good(1, 0, FbAck));
    stream(beats);
    drain();

    // runs of 16 failing commands with feedback waiting, first offered every cycle on flows
    // that skip their reads, then in bursts on bank 0 so that commands are held at issue
    $display("[%0d] command runs", cycle);
    absent.delete();
    for (int unsigned f = 0; f < 16; f++) begin
      if (bank_of_slot(f) == 0 && !slot_live(f)) absent.push_back(f);
    end
    check(absent.size() != 0, "an absent flow of bank 0 for the command runs");
    for (int unsigned i = 0; i < 16; i++) begin
      cmd_t c;
      c = '0;
      c.op = (i % 2 == 0) ? CmdModify : CmdDestroy;
      c.flow = 16'(absent[i%absent.size()]);
      c.gen = 8'(i);
      c.tag = 8'(i);
      run.push_back(c);
    end

    run_reset();
    run_done = 1'b0;
    run_active = 1'b1;
    fork
      begin
        command_run(run);
        run_done = 1'b1;
      end
      begin
        for (int unsigned i = 0; !run_done; i++) begin
          fb_valid <= 1'b1;
          fb_data  <= good(4 + NumBanks * (i % 3), i % PATHS, FbAck);
          @(posedge clk);
          while (!fb_ready) @(posedge clk);
        end
        fb_valid <= 1'b0;
      end
    join
    run_active = 1'b0;
    drain();
    $display("command run, feedback every cycle: %0d commands, s_fb wait %0d cycles at most, %0d beats at least between commands",
             run_commands, fb_wait_max, fb_between_min);
    check(run_commands == 16, "every command of the run issued");
    check(fb_between_min >= 1, $sformatf(
          "a feedback beat issued between every two commands, least %0d", fb_between_min));
    check(skipped_beats == 0, $sformatf(
          "%0d commands issued while a beat waited after a whole command", skipped_beats));
    check(fb_wait_max <= CommandRunWait, $sformatf(
          "s_fb wait %0d cycles during the command run, bound %0d", fb_wait_max, CommandRunWait));

    run_reset();
    for (int unsigned n = 0; n < 16; n++) begin
      run_done = 1'b0;
      run_active = 1'b1;
      fork
        begin
          command_run(run);
          run_done = 1'b1;
        end
        begin
          repeat (n) @(posedge clk);
          while (!run_done) begin
            repeat ($urandom_range(4, 24)) begin
              fb_valid <= 1'b1;
              fb_data  <= good(bank0[$urandom_range(0, bank0.size() - 1)], 0, FbAck);
              @(posedge clk);
              while (!fb_ready) @(posedge clk);
            end
            fb_valid <= 1'b0;
            repeat ($urandom_range(1, 6)) @(posedge clk);
          end
        end
      join
      run_active = 1'b0;
      drain();
    end
    $display("command runs, bank 0 bursts: %0d commands, %0d contests after a command, %0d lost by feedback",
             run_commands, contests, skipped_beats);
    check(contests != 0, "a command and a waiting beat met after a whole command");
    check(skipped_beats == 0, $sformatf(
          "%0d commands issued while a beat waited after a whole command", skipped_beats));

    check_published("directed");
    check_counters("directed");

    // reset with events in flight
    $display("[%0d] reset in mid-traffic", cycle);
    for (int unsigned i = 0; i < 40; i++) begin
      fb_valid <= 1'b1;
      fb_data  <= good(4 + NumBanks * (i % 3), i % PATHS, FbAck);
      @(posedge clk);
      while (!fb_ready) @(posedge clk);
      if (i == 25) break;
    end
    rst_n <= 1'b0;
    fb_valid <= 1'b0;
    repeat (3) @(posedge clk);
    model_reset();
    rst_n <= 1'b1;
    wait_init();
    beats.delete();
    for (int unsigned f = 0; f < 12; f++) begin
      beats.push_back(good(f, 0, FbAck));
    end
    stream(beats);
    drain();
    check(seen_counts[32'(RejNoFlow)] == 12 && seen_counts[CntEvents] == 0, $sformatf(
          "no flow exists after reset: %0d no-flow rejects, %0d accepted, %0d flow range",
          seen_counts[32'(RejNoFlow)],
          seen_counts[CntEvents],
          seen_counts[0]
          ));
    create(4, PATHS, 0);
    create(8, PATHS, 1);
    beats.delete();
    for (int unsigned i = 0; i < 64; i++) begin
      beats.push_back(good(4 + 4 * (i % 2), i % PATHS, FbAck));
    end
    stream(beats);
    drain();
    check_published("after reset");
    check_counters("after reset");

    // timers, loss marking and path health
    timer_cases();
    check_published("timers");
    check_counters("timers");

    end

    profile_read_once();

    // random traffic on fixed seeds
    $display("[%0d] random", cycle);
    for (int unsigned f = 1; f < FLOWS; f++) begin
      if (f % NumBanks != 0 && !model.is_live(f)) begin
        create(f, $urandom_range(1, PATHS), $urandom_range(0, 2));
      end
    end
    drain();
    fork
      begin
        // completions back up into the event lane now and then
        while (!random_done) begin
          cmd_out_ready <= ($urandom_range(0, 3) != 0);
          @(posedge clk);
        end
        cmd_out_ready <= 1'b1;
      end
    join_none
    sent = 0;
    start_cycle = cycle;
    mark_rate();
    for (int unsigned i = 0; i < 20000; i++) begin
      int unsigned flow;
      int unsigned path;
      int unsigned pick;
      flow = $urandom_range(0, FLOWS - 1);
      path = $urandom_range(0, PATHS - 1);
      pick = $urandom_range(0, 99);
      d = good(flow, path, 3'($urandom_range(1, 4)));
      if (pick < 3) d.kind = 3'($urandom_range(5, 7));
      else if (pick < 6) d.ts_echo = time_ns[31:0] - 32'($urandom_range(100001, 500000));
      else if (pick < 9) d.seq = d.seq - 16'($urandom_range(1, 40));
      else if (pick < 11) d.gen = d.gen ^ 8'h80;
      else if (pick < 13) d.pos = d.pos + 32'h4000_0000;
      else if (pick < 14) d.flow = 16'($urandom_range(0, 65535));
      else if (pick < 16) d.retx = 1'b1;
      if ($urandom_range(0, 9) == 0) begin
        fb_valid <= 1'b0;
        repeat ($urandom_range(1, 3)) @(posedge clk);
      end
      fb_valid <= 1'b1;
      fb_data  <= d;
      @(posedge clk);
      while (!fb_ready) @(posedge clk);
      sent++;
      if (i % 5000 == 4999) begin
        fb_valid <= 1'b0;
        create(1, PATHS, 1);
      end
    end
    fb_valid <= 1'b0;
    random_done = 1'b1;
    drain();
    report_rate("random", sent, start_cycle + 1);

    // CLOSING CHECKS
    check_published("random");
    check_counters("random");
    if (SPILL) spill_cases();
    check(operand_checks > 1000, "rate-path operand checks made");
    check(ambiguous == 0, "no event left open by the create time");
    $display(
        "events accepted %0d, epochs %0d, replays %0d, rate-path stalls %0d, operand checks %0d",
        seen_counts[CntEvents], seen_counts[CntEpochs], seen_counts[CntReplays], ccu_stalls,
        operand_checks);
    report();
  end

endmodule
