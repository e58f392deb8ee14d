// Formal harness of the grant lane: scheduler and wheel with the published tables and their writers.
module atr_grant_fv
  import atr_pkg::*;
  import atr_sched_pkg::*;
#(
    parameter  int unsigned Flows         = 16,
    parameter  int unsigned Paths         = 2,
    parameter  int unsigned FineSlots     = 8,
    parameter  int unsigned CoarseSlots   = 8,
    parameter  int unsigned ProgressBound = 0,
    parameter  int unsigned ProbeBound    = 0,  // probe grant latency, 0 leaves it out
    parameter  bit          GrantReady    = 1'b0,  // m_gnt_tready_i held high
    parameter  bit          SchedAttn     = 1'b1,  // attention on a scheduled flow allowed
    parameter  int unsigned GapBits       = 16,  // low bits of the gap that can be set
    parameter  int unsigned StepBits      = 17,  // largest doorbell or C advance per write
    parameter  bit          WheelChecks   = 1'b0,  // the wheel's own checks alongside
    parameter  int unsigned UsedSlots     = Flows,  // slots the writers and commands may name
    parameter  bit          CreatesOnly   = 1'b0,  // every command is a create that passes
    parameter  bit          TableChecks   = 1'b1,  // wake and grant latency checks
    parameter  bit          StaticPaths   = 1'b0,  // the event lane publishes only before a create
    parameter  bit          WakingDoorbells = 1'b0,  // doorbells only for flows they wake
    parameter  bit          PathHealth    = 1'b0,  // the event lane fails and probes paths
    parameter  int unsigned MaxProbes     = 3,  // probe requests per path of a slot
    localparam int unsigned FlowSlotWidth = $clog2(Flows),
    localparam int unsigned TableFlows    = TableChecks ? Flows : 1
) (
    input logic                         clk_i,
    input logic        [          63:0] time_ns_i,
    input logic                         gnt_ready_i,
    input logic                         cmd_valid_i,
    input cmd_pass_t                    cmd_i,
    input logic                         cpl_ready_i,
    input profile_t                     profile_i   [NumProfiles],
    input config_t                      config_i,
    // doorbell path
    input logic                         db_we_i,
    input logic        [FlowSlotWidth-1:0] db_slot_i,
    input logic        [  StepBits-1:0] db_step_i,
    // event lane publish
    input logic                         ev_we_i,
    input logic        [FlowSlotWidth-1:0] ev_slot_i,
    input logic        [   GapBits-1:0] ev_gap_i,
    input logic        [     Paths-1:0] ev_eligible_i,
    input logic        [Paths-1:0][StepBits-1:0] ev_acked_i,
    input logic        [Paths-1:0][PosWidth-1:0] ev_window_i,
    input logic        [     Paths-1:0] ev_probing_i,
    input logic        [Paths-1:0][ProbeSeqWidth-1:0] ev_probe_seq_i,
    input logic                         ev_resched_i    // gap fell far enough to reschedule
);

  // RESET AND TIME
  // The count is 0 in the first cycle after reset, as in the top level.
  logic first_q = 1'b1;
  logic rst_n;
  logic [CycleWidth-1:0] now_q;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end
  assign rst_n = !first_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      now_q <= '0;
    end else begin
      now_q <= now_q + 1'b1;
    end
  end

  // PROFILES AND CLASS QUANTA
  // Any values, held for the whole run. They are sampled in the reset cycle and kept in flops
  // rather than assumed equal in every cycle, which spares the solver thousands of equalities
  // per step.
  profile_t profile_q[NumProfiles];
  profile_t profile_held[NumProfiles];
  config_t  config_q;
  config_t  config_held;

  always_ff @(posedge clk_i) begin
    if (first_q) begin
      profile_q <= profile_i;
      config_q  <= config_i;
    end
  end

  assign profile_held = first_q ? profile_i : profile_q;
  assign config_held  = first_q ? config_i : config_q;

  // UNIT SIGNALS
  logic m_gnt_tvalid, m_gnt_tready, cmd_ready, cpl_valid;
  grant_desc_t m_gnt_tdata;
  cpl_t cpl;
  logic pf_re, pp_re, dc_re;
  logic [FlowSlotWidth-1:0] pf_addr, pp_addr, dc_addr, gr_addr;
  param_flow_t pf_rdata;
  param_path_t pp_rdata[Paths];
  logic [PosWidth-1:0] dc_rdata;
  logic [Paths-1:0] gr_we;
  granted_t gr_wdata[Paths];
  logic [FlowSlotWidth-1:0] rs_slot[2];
  run_state_e rs_state[2];
  logic [1:0] atn_valid;
  logic [FlowSlotWidth-1:0] atn_slot[2];
  logic whl_ins_valid, whl_ins_ready, whl_ins_resched;
  logic [FlowSlotWidth-1:0] whl_ins_slot;
  logic [CycleWidth-1:0] whl_ins_due;
  logic [ClassWidth-1:0] whl_ins_class;
  logic [NumClasses-1:0] whl_ready;
  logic whl_pop_req, whl_pop_valid, whl_pop_live, whl_resched_refused;
  logic [ClassWidth-1:0] whl_pop_class;
  logic [FlowSlotWidth-1:0] whl_pop_slot;
  logic [CycleWidth-1:0] whl_pop_due;
  logic [NumCounters-1:0] cnt_inc;
  logic [BudgetWidth-1:0] grant_bytes;
  logic sched_init_done, wheel_init_done, init_done;

  // Every input is masked until both units are out of their sweeps, so the state at the end
  // of the sweeps does not depend on them.
  logic db_we, ev_we, cmd_valid;
  logic [FlowSlotWidth-1:0] db_slot, ev_slot;
  cmd_pass_t cmd;
  logic cmd_take, cmd_ok, cmd_create;
  logic [FlowSlotWidth-1:0] cmd_slot;

  assign init_done = sched_init_done && wheel_init_done;
  assign m_gnt_tready = gnt_ready_i && init_done;
  assign db_we = db_we_i && init_done;
  assign ev_we = ev_we_i && init_done;
  assign cmd_valid = cmd_valid_i && init_done;

  // SLOTS IN USE
  localparam logic [FlowSlotWidth-1:0] SlotMask = FlowSlotWidth'(UsedSlots - 1);

  assign db_slot = db_slot_i & SlotMask;
  assign ev_slot = ev_slot_i & SlotMask;

  always_comb begin
    cmd = cmd_i;
    cmd.cmd.flow[FlowSlotWidth-1:0] = cmd_i.cmd.flow[FlowSlotWidth-1:0] & SlotMask;
  end

  // PUBLISHED TABLES
  // Every writer clears its table in its own sweep before the lane starts, so the arrays
  // start at zero. PARAM_FLOW, PARAM_PATH and DOORBELL_COUNT are write-first, as in the top
  // level, so a read in the cycle of a write returns the new word.
  logic [Flows-1:0][GapWidth-1:0] gap_q;
  logic [Flows-1:0][Paths-1:0] eligible_q;
  logic [Flows-1:0][Paths-1:0][PosWidth-1:0] completed_q, window_q, granted_q;
  logic [Flows-1:0][PosWidth-1:0] doorbell_q;
  logic [Flows-1:0][Paths-1:0] probing_q;
  logic [Flows-1:0][Paths-1:0][ProbeSeqWidth-1:0] probe_seq_q;
  logic [Paths-1:0][PosWidth-1:0] completed_next;
  logic [PosWidth-1:0] doorbell_next;
  logic [Paths-1:0] ev_probing;
  logic [Paths-1:0][ProbeSeqWidth-1:0] ev_probe_seq;
  logic [Paths-1:0] probe_request;

  // Without path health the probe fields stay at their create values.
  assign ev_probing   = PathHealth ? ev_probing_i : '0;
  assign ev_probe_seq = PathHealth ? ev_probe_seq_i : probe_seq_q[ev_slot];

  always_comb begin
    for (int unsigned p = 0; p < Paths; p++) begin
      probe_request[p] = ev_we && ev_probe_seq[p] != probe_seq_q[ev_slot][p];
    end
  end

  always_comb begin
    for (int unsigned p = 0; p < Paths; p++) begin
      completed_next[p] = completed_q[ev_slot][p] + PosWidth'(ev_acked_i[p]);
    end
    doorbell_next = doorbell_q[db_slot] + PosWidth'(db_step_i);
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      gap_q       <= '0;
      eligible_q  <= '0;
      completed_q <= '0;
      window_q    <= '0;
      granted_q   <= '0;
      doorbell_q  <= '0;
      probing_q   <= '0;
      probe_seq_q <= '0;
    end else begin
      if (ev_we) begin
        gap_q[ev_slot]       <= GapWidth'(ev_gap_i);
        probing_q[ev_slot]   <= ev_probing;
        probe_seq_q[ev_slot] <= ev_probe_seq;
        eligible_q[ev_slot]  <= ev_eligible_i;
        completed_q[ev_slot] <= completed_next;
        window_q[ev_slot]    <= ev_window_i;
      end
      if (db_we) begin
        doorbell_q[db_slot] <= doorbell_next;
      end
      if (cmd_take && cmd_create) begin
        doorbell_q[cmd_slot] <= '0;
      end
      for (int unsigned p = 0; p < Paths; p++) begin
        if (gr_we[p]) begin
          granted_q[gr_addr][p] <= gr_wdata[p].granted;
        end
      end
    end
  end

  // READS
  // A doorbell and a create never name the same slot in one cycle, because a doorbell needs
  // the flow to exist and a create needs it not to.
  logic pf_bypass, pp_bypass;
  logic [PosWidth-1:0] dc_word;

  assign pf_bypass = ev_we && ev_slot == pf_addr;
  assign pp_bypass = ev_we && ev_slot == pp_addr;

  always_comb begin
    dc_word = doorbell_q[dc_addr];
    if (db_we && db_slot == dc_addr) begin
      dc_word = doorbell_next;
    end
    if (cmd_take && cmd_create && cmd_slot == dc_addr) begin
      dc_word = '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pf_re) begin
      pf_rdata          <= '0;
      pf_rdata.gap      <= pf_bypass ? GapWidth'(ev_gap_i) : gap_q[pf_addr];
      pf_rdata.eligible <= MaxPaths'(pf_bypass ? ev_eligible_i : eligible_q[pf_addr]);
    end
    for (int unsigned p = 0; p < Paths; p++) begin
      if (pp_re) begin
        pp_rdata[p]           <= '0;
        pp_rdata[p].completed <= pp_bypass ? completed_next[p] : completed_q[pp_addr][p];
        pp_rdata[p].window    <= pp_bypass ? ev_window_i[p] : window_q[pp_addr][p];
        pp_rdata[p].probing   <= pp_bypass ? ev_probing[p] : probing_q[pp_addr][p];
        pp_rdata[p].probe_seq <= pp_bypass ? ev_probe_seq[p] : probe_seq_q[pp_addr][p];
      end
    end
    if (dc_re) begin
      dc_rdata <= dc_word;
    end
  end

  // WRITERS AND ATTENTION
  // Each writer sets attention in the cycle of its table write, from the run state it looks
  // up in that cycle. The doorbell path wakes an idle or in-pipeline flow. The event lane
  // wakes a blocked or in-pipeline flow, a scheduled one when its gap fell far enough, and a
  // flow in any run state with a probe request.
  assign rs_slot[0] = ev_slot;
  assign rs_slot[1] = db_slot;
  assign atn_slot[0] = ev_slot;
  assign atn_slot[1] = db_slot;
  assign atn_valid[0] = ev_we && (rs_state[0] == RunBlocked || rs_state[0] == RunPipeline ||
                                    (rs_state[0] == RunScheduled && ev_resched_i && SchedAttn) ||
                                    probe_request != '0);
  assign atn_valid[1] = db_we && (rs_state[1] == RunIdle || rs_state[1] == RunPipeline);

  // COMMANDS
  // The event lane and the doorbell path have judged a command before it arrives, so a
  // command that passes names a flow that exists, or a free slot for a create.
  logic [Flows-1:0] exists_q;
  logic cmd_hold_q;
  cmd_pass_t cmd_held_q;

  assign cmd_take   = cmd_valid && cmd_ready;
  assign cmd_slot   = cmd.cmd.flow[FlowSlotWidth-1:0];
  assign cmd_ok     = cmd.status == CplOk;
  assign cmd_create = cmd_ok && cmd.cmd.op == CmdCreate;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      exists_q   <= '0;
      cmd_hold_q <= 1'b0;
    end else begin
      if (cmd_take && cmd_ok && cmd.cmd.op == CmdCreate) begin
        exists_q[cmd_slot] <= 1'b1;
      end
      if (cmd_take && cmd_ok && cmd.cmd.op == CmdDestroy) begin
        exists_q[cmd_slot] <= 1'b0;
      end
      cmd_hold_q <= cmd_valid && !cmd_ready;
    end
  end

  always_ff @(posedge clk_i) begin
    cmd_held_q <= cmd;
  end

  logic cmd_legal, cmd_stable, completed_legal;

  always_comb begin
    cmd_legal = cmd.cmd.flow[FlowIdWidth-1:FlowSlotWidth] == '0 &&
                cmd.cmd.npaths != '0 && 32'(cmd.cmd.npaths) <= MaxPaths &&
                cmd.status inside {CplOk, CplExists, CplNoFlow, CplBadProfile, CplBadArg};
    if (cmd_ok) begin
      unique case (cmd.cmd.op)
        CmdCreate: cmd_legal = cmd_legal && !exists_q[cmd_slot];
        CmdModify, CmdDestroy: cmd_legal = cmd_legal && exists_q[cmd_slot];
        default: cmd_legal = 1'b0;
      endcase
    end
    if (CreatesOnly && !cmd_create) begin
      cmd_legal = 1'b0;
    end
    cmd_stable = !cmd_hold_q || (cmd_valid && cmd == cmd_held_q);
  end

  // Doorbell counts and C only move ahead, and a create clears the count. C never passes G.
  always_comb begin
    completed_legal = 1'b1;
    for (int unsigned p = 0; p < Paths; p++) begin
      logic [PosWidth-1:0] room;
      room = granted_q[ev_slot][p] - completed_next[p];
      if (room[PosWidth-1]) begin
        completed_legal = 1'b0;
      end
    end
  end

  // PATH HEALTH
  // A probing path is out of the eligible set. A path becomes probing only by a probe request,
  // which moves probe_seq on by one, and a path makes at most MaxProbes of them, so the
  // sequence of the last probe sent never aliases a newer request. A slot with no flow makes
  // none. A path leaves probing only by a probe reply, which makes it eligible if it is one of
  // the flow's paths.
  logic [Flows-1:0][Paths-1:0][1:0] probes_q;
  logic [Flows-1:0][3:0] npaths_q;
  logic probes_legal;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      probes_q <= '0;
      npaths_q <= '0;
    end else begin
      if (cmd_take && cmd_create) begin
        npaths_q[cmd_slot] <= cmd.cmd.npaths;
      end
      for (int unsigned p = 0; p < Paths; p++) begin
        if (probe_request[p]) begin
          probes_q[ev_slot][p] <= probes_q[ev_slot][p] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    probes_legal = (ev_probing & ev_eligible_i) == '0;
    for (int unsigned p = 0; p < Paths; p++) begin
      if (probe_request[p] && (ev_probe_seq[p] != probe_seq_q[ev_slot][p] + 1'b1 ||
                               !ev_probing[p] || 32'(probes_q[ev_slot][p]) >= MaxProbes ||
                               !exists_q[ev_slot])) begin
        probes_legal = 1'b0;
      end
    end
    if (!exists_q[ev_slot] && ev_probing != '0) begin
      probes_legal = 1'b0;
    end
    for (int unsigned p = 0; p < Paths; p++) begin
      if (ev_probing[p] && !probing_q[ev_slot][p] && !probe_request[p]) begin
        probes_legal = 1'b0;
      end
      if (probing_q[ev_slot][p] && !ev_probing[p] && !ev_eligible_i[p] &&
          p < 32'(npaths_q[ev_slot])) begin
        probes_legal = 1'b0;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      ProbesLegal_M : assume (!ev_we || probes_legal);
      CommandLegal_M : assume (!cmd_valid || cmd_legal);
      CommandHeld_M : assume (cmd_stable);
      DoorbellOfFlow_M : assume (!db_we || exists_q[db_slot]);
      if (WakingDoorbells) begin
        DoorbellWakes_M : assume (!db_we || atn_valid[1]);
      end
      if (StaticPaths) begin
        PublishBeforeCreate_M : assume (!ev_we || !exists_q[ev_slot]);
      end
      CompletedLegal_M : assume (!ev_we || completed_legal);
      if (GrantReady) begin
        GrantReady_M : assume (gnt_ready_i);
      end
    end
  end

  // UNITS
  // With the path unit a data grant may take any open path, as the checks expect. Its
  // weights and scores stay 0 here.
  logic arm_valid;
  logic [FlowSlotWidth-1:0] arm_slot;
  logic [TsWidth-1:0] arm_time;

  atr_sched #(
      .Flows (Flows),
      .Paths (Paths),
      .PathEn(1'b1)
  ) u_sched (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .time_ns_i        (time_ns_i),
      .now_i            (now_q),
      .m_gnt_tvalid_o   (m_gnt_tvalid),
      .m_gnt_tready_i   (m_gnt_tready),
      .m_gnt_tdata_o    (m_gnt_tdata),
      .cmd_valid_i      (cmd_valid),
      .cmd_ready_o      (cmd_ready),
      .cmd_i            (cmd),
      .cmd_spill_i      ('0),
      .cpl_valid_o      (cpl_valid),
      .cpl_ready_i      (cpl_ready_i),
      .cpl_o            (cpl),
      .profile_i        (profile_held),
      .config_i         (config_held),
      .pf_re_o          (pf_re),
      .pf_addr_o        (pf_addr),
      .pf_rdata_i       (pf_rdata),
      .pf_we_i          (ev_we),
      .pf_waddr_i       (ev_slot),
      .pp_re_o          (pp_re),
      .pp_addr_o        (pp_addr),
      .pp_rdata_i       (pp_rdata),
      .dc_re_o          (dc_re),
      .dc_addr_o        (dc_addr),
      .dc_rdata_i       (dc_rdata),
      .gr_we_o          (gr_we),
      .gr_addr_o        (gr_addr),
      .gr_wdata_o       (gr_wdata),
      .rs_slot_i        (rs_slot),
      .rs_state_o       (rs_state),
      .atn_valid_i      (atn_valid),
      .atn_slot_i       (atn_slot),
      .whl_ins_valid_o  (whl_ins_valid),
      .whl_ins_ready_i  (whl_ins_ready),
      .whl_ins_slot_o   (whl_ins_slot),
      .whl_ins_due_o    (whl_ins_due),
      .whl_ins_class_o  (whl_ins_class),
      .whl_ins_resched_o(whl_ins_resched),
      .whl_ready_i      (whl_ready),
      .whl_pop_valid_o  (whl_pop_req),
      .whl_pop_class_o  (whl_pop_class),
      .whl_pop_valid_i  (whl_pop_valid),
      .whl_pop_live_i   (whl_pop_live),
      .whl_pop_slot_i   (whl_pop_slot),
      .whl_pop_due_i    (whl_pop_due),
      .whl_resched_refused_i(whl_resched_refused),
      .cnt_inc_o        (cnt_inc),
      .grant_bytes_o    (grant_bytes),
      .arm_valid_o      (arm_valid),
      .arm_slot_o       (arm_slot),
      .arm_time_o       (arm_time),
      .evict_beat_valid_o(),
      .evict_beat_ready_i(1'b1),
      .evict_beat_o      (),
      .install_valid_i   (1'b0),
      .install_ready_o   (),
      .install_i         ('0),
      .event_installed_i (1'b0),
      .install_done_o    (),
      .init_done_o      (sched_init_done)
  );

  atr_wheel #(
      .Flows      (Flows),
      .FineSlots  (FineSlots),
      .CoarseSlots(CoarseSlots)
  ) u_wheel (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .now_i            (now_q),
      .ins_valid_i      (whl_ins_valid),
      .ins_ready_o      (whl_ins_ready),
      .ins_slot_i       (whl_ins_slot),
      .ins_due_i        (whl_ins_due),
      .ins_class_i      (whl_ins_class),
      .ins_resched_i    (whl_ins_resched),
      .ready_o          (whl_ready),
      .pop_valid_i      (whl_pop_req),
      .pop_class_i      (whl_pop_class),
      .pop_valid_o      (whl_pop_valid),
      .pop_live_o       (whl_pop_live),
      .pop_slot_o       (whl_pop_slot),
      .pop_due_o        (whl_pop_due),
      .resched_refused_o(whl_resched_refused),
      .init_done_o      (wheel_init_done)
  );

  // CHECKS
  atr_grant_sva #(
      .Flows        (Flows),
      .Paths        (Paths),
      .CheckTables  (TableChecks),
      .ProgressBound(ProgressBound),
      .ProbeBound   (ProbeBound)
  ) u_sva (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .now_i            (now_q),
      .m_gnt_tvalid_o   (m_gnt_tvalid),
      .m_gnt_tready_i   (m_gnt_tready),
      .m_gnt_tdata_o    (m_gnt_tdata),
      .whl_ins_valid_o  (whl_ins_valid),
      .whl_ins_ready_i  (whl_ins_ready),
      .whl_ins_slot_o   (whl_ins_slot),
      .whl_ins_resched_o(whl_ins_resched),
      .whl_pop_valid_i  (whl_pop_valid),
      .whl_pop_live_i   (whl_pop_live),
      .whl_pop_slot_i   (whl_pop_slot),
      .state_i          (u_sched.u_state.state_q),
      .attn_i           (u_sched.u_state.attn_q),
      .touch_busy_i     (u_sched.u_retire.touch_busy_q),
      .touch_slot_i     (u_sched.u_retire.touch_slot_q),
      .retire_i         (u_sched.s5_valid_q),
      .retire_slot_i    (u_sched.s5_q.slot),
      .retire_insert_i  (u_sched.s5_result_q.insert),
      .pace_we_i        (u_sched.pace_we),
      .pace_flow_i      (u_sched.pace_wdata.flow),
      .pace_granted_i   (u_sched.pace_wdata.granted),
      .doorbell_i       (doorbell_q[TableFlows-1:0]),
      .eligible_i       (eligible_q[TableFlows-1:0]),
      .completed_i      (completed_q[TableFlows-1:0]),
      .window_i         (window_q[TableFlows-1:0]),
      .probing_i        (probing_q[TableFlows-1:0]),
      .probe_seq_i      (probe_seq_q[TableFlows-1:0]),
      .profile_i        (profile_held)
  );

  // The wheel's own node accounting can run beside, with the scheduler side asserted.
  if (WheelChecks) begin : gen_wheel_checks
    logic [$clog2(2 * Flows):0] free_count;
    assign free_count = ($clog2(2 * Flows) + 1)'(u_wheel.u_free.ram_count_q) +
                        ($clog2(2 * Flows) + 1)'(u_wheel.u_free.out_count_q) +
                        ($clog2(2 * Flows) + 1)'(u_wheel.u_free.inflight_q);

    atr_wheel_sva #(
        .Flows        (Flows),
        .CheckContract(1'b1)
    ) u_wheel_sva (
        .clk_i            (clk_i),
        .rst_ni           (rst_n),
        .now_i            (now_q),
        .ins_valid_i      (whl_ins_valid),
        .ins_ready_o      (whl_ins_ready),
        .ins_slot_i       (whl_ins_slot),
        .ins_due_i        (whl_ins_due),
        .ins_resched_i    (whl_ins_resched),
        .ready_o          (whl_ready),
        .pop_valid_i      (whl_pop_req),
        .pop_class_i      (whl_pop_class),
        .pop_valid_o      (whl_pop_valid),
        .pop_live_o       (whl_pop_live),
        .pop_slot_o       (whl_pop_slot),
        .pop_due_o        (whl_pop_due),
        .resched_refused_o(whl_resched_refused),
        .init_done_o      (wheel_init_done),
        .free_count_i     (free_count),
        .alloc_i          (u_wheel.ins_take),
        .alloc_node_i     (u_wheel.free_node),
        .free_push_i      (u_wheel.free_push),
        .free_push_node_i (u_wheel.free_push_node)
    );
  end

endmodule
