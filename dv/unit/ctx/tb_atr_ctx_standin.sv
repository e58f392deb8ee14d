// Event-lane test against the counting stand-in rate path, which shows every lost or doubled update.
module tb_atr_ctx_standin #(
    parameter int unsigned FLOWS = 128,
    parameter int unsigned SPACE = 8,
    parameter int unsigned PATHS = 8
);

  import atr_pkg::*;
  import atr_tb_pkg::*;
  import ctx_tb_pkg::*;

  localparam int unsigned SlotWidth = $clog2(FLOWS);
  localparam int unsigned Watchdog = 400000;
  localparam int unsigned NsPerCycle = 3;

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

  atr_ctx #(
      .Flows        (FLOWS),
      .FlowSpaceLog2(SPACE),
      .Paths        (PATHS)
  ) u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .time_ns_i    (time_ns),
      .s_fb_tvalid_i(fb_valid),
      .s_fb_tready_o(fb_ready),
      .s_fb_tdata_i (fb_data),
      .ing_valid_o  (),
      .ing_ready_i  (1'b0),
      .ing_o        (),
      .lane_valid_i (1'b0),
      .lane_ready_o (),
      .lane_i       ('0),
      .evict_valid_i(1'b0),
      .evict_ready_o(),
      .evict_i      ('0),
      .evict_beat_valid_o(),
      .evict_beat_ready_i(1'b1),
      .evict_beat_o(),
      .install_valid_i(1'b0),
      .install_ready_o(),
      .install_i    ('0),
      .install_done_o(),
      .grant_installed_i(1'b0),
      .cmd_valid_i  (cmd_valid),
      .cmd_ready_o  (cmd_ready),
      .cmd_i        (cmd),
      .cmd_bad_profile_i(1'b0),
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
  run_state_e                run_state[FLOWS];

  always_ff @(posedge clk) begin
    if (gr_re) begin
      for (int unsigned p = 0; p < PATHS; p++) begin
        gr_rdata[p].granted  <= granted[gr_addr][p];
        gr_rdata[p].start_ns <= '0;
      end
    end
  end

  assign rs_state = run_state[rs_slot];

  // TIME
  longint unsigned cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!time_frozen) begin
      time_ns <= time_ns + NsPerCycle;
    end
  end

  // REFERENCE MODEL
  typedef struct packed {
    logic                 pf;
    param_flow_t flow;
    logic                 pp;
    logic [PathWidth-1:0] path;
    param_path_t          path_data;
    logic                 atn;
  } expect_t;

  typedef struct {
    logic                                 live;
    logic [FlowIdWidth-1:0] flow;
    logic [GenWidth-1:0]                  gen;
    logic [ProfileWidth-1:0]              profile;
    logic [3:0]                           npaths;
    logic [MaxPaths-1:0][WeightWidth-1:0] weight;
    logic [MaxPaths-1:0]                  eligible;
    logic                                 seq_valid;
    logic [SeqWidth-1:0]                  seq_hi;
    logic [31:0]                          seq_map;
    logic [7:0]                           tokens;
    logic [31:0]                          tb_stamp;
    logic [PosWidth-1:0]                  completed[MaxPaths];
    logic [EntropyWidth-1:0]              entropy[MaxPaths];
    logic [PosWidth-1:0]                  window[MaxPaths];
    rtt_state_t                           rtt[MaxPaths];
    standin_state_t                       ccu[MaxPaths];
    logic [MaxPaths-1:0][RateWidth-1:0]   rate;
    logic [GapWidth-1:0]                  gap;
  } model_flow_t;

  model_flow_t model          [      FLOWS];
  expect_t     expected       [      FLOWS] [$];
  int unsigned expected_counts[NumCounters];
  int unsigned seen_counts    [NumCounters];
  cpl_status_e expected_status[          $];

  function automatic logic attention(int unsigned slot, logic wake, logic [GapWidth-1:0] old_gap,
                                     logic [GapWidth-1:0] new_gap);
    unique case (run_state[slot])
      RunBlocked, RunPipeline: return wake;
      RunScheduled: return new_gap < old_gap - (old_gap >> 2);
      default: return 1'b0;
    endcase
  endfunction

  function automatic reject_e check_event(fb_desc_t d, logic [31:0] t32, output logic accept);
    int unsigned slot;
    logic [31:0] s;
    logic taken;
    logic [15:0] delta;
    logic [15:0] age;
    logic [31:0] dpos;
    logic [31:0] room;
    logic [31:0] add;
    int unsigned avail;
    profile_t prof;

    accept = 1'b0;
    slot   = d.flow % FLOWS;
    s      = t32 - d.ts_echo;
    taken  = (d.kind == FbAck || d.kind == FbProbeReply) && !d.retx;
    if (d.flow >= (1 << SPACE)) return RejFlowRange;
    if (d.kind == 0 || d.kind > 4) return RejKind;
    if (d.path >= PATHS) return RejPath;
    if (taken && s[31]) return RejTsFuture;
    if (taken && s > cfg.max_rtt_ns) return RejTsStale;
    if (!model[slot].live || model[slot].flow != d.flow) return RejNoFlow;
    if (model[slot].gen != d.gen) return RejGen;
    if (d.path >= model[slot].npaths) return RejPath;
    if (model[slot].seq_valid) begin
      delta = d.seq - model[slot].seq_hi;
      if (!delta[15] && delta != 0) begin
        if (delta > cfg.seq_ahead) return RejSeqWindow;
      end else begin
        age = -delta;
        if (age >= 32) return RejSeqWindow;
        if (model[slot].seq_map[age]) return RejDuplicate;
      end
    end
    if (d.kind == FbAck || d.kind == FbNack) begin
      dpos = d.pos - model[slot].completed[d.path];
      room = granted[slot][d.path] - model[slot].completed[d.path];
      if (!dpos[31] && dpos != 0 && dpos > room) return RejBytes;
    end
    prof = profiles[model[slot].profile];
    if (prof.tb_depth != 0) begin
      add   = (t32 - model[slot].tb_stamp) >> prof.tb_shift;
      add   = (add > 255) ? 255 : add;
      avail = model[slot].tokens + add;
      if (avail > prof.tb_depth) avail = prof.tb_depth;
      if (avail == 0) return RejRate;
    end
    accept = 1'b1;
    return RejFlowRange;
  endfunction

  function automatic void model_event(fb_desc_t d, logic [31:0] t32);
    int unsigned slot;
    logic accept;
    reject_e cause;
    logic [15:0] delta;
    logic [31:0] add;
    logic [31:0] s;
    logic advanced;
    logic [31:0] dpos;
    rtt_result_t r;
    profile_t prof;
    expect_t e;
    logic [GapWidth-1:0] old_gap;
    logic [PosWidth-1:0] old_window;
    logic taken;

    cause = check_event(d, t32, accept);
    if (!accept) begin
      expected_counts[cause]++;
      return;
    end
    expected_counts[CntEvents]++;
    if (d.kind == FbNack) expected_counts[CntNackBytes]++;
    slot = d.flow % FLOWS;
    prof = profiles[model[slot].profile];

    // sequence map and bucket
    if (!model[slot].seq_valid) begin
      model[slot].seq_valid = 1'b1;
      model[slot].seq_hi    = d.seq;
      model[slot].seq_map   = 1;
    end else begin
      delta = d.seq - model[slot].seq_hi;
      if (!delta[15] && delta != 0) begin
        model[slot].seq_map = (delta >= 32) ? 1 : ((model[slot].seq_map << delta) | 1);
        model[slot].seq_hi  = d.seq;
      end else begin
        model[slot].seq_map[16'(-delta)] = 1'b1;
      end
    end
    if (prof.tb_depth != 0) begin
      add = (t32 - model[slot].tb_stamp) >> prof.tb_shift;
      add = (add > 255) ? 255 : add;
      model[slot].tokens = ((model[slot].tokens + add > prof.tb_depth) ? prof.tb_depth
          : 8'(model[slot].tokens + add)) - 8'd1;
      if (add != 0) model[slot].tb_stamp = t32;
    end

    // completed bytes
    advanced = 1'b0;
    dpos = d.pos - model[slot].completed[d.path];
    if ((d.kind == FbAck || d.kind == FbNack) && !dpos[31] && dpos != 0) begin
      model[slot].completed[d.path] = d.pos;
      advanced = 1'b1;
    end

    // filters and stand-in rate path
    s     = t32 - d.ts_echo;
    taken = (d.kind == FbAck || d.kind == FbProbeReply) && !d.retx;
    // A NACK updates the ECN fraction as a marked event, with no sample and no epoch.
    atr_model_pkg::m_rtt_update((d.kind == FbNack) ? FbCnp : fb_kind_e'(d.kind), d.ecn, taken,
                                32'(s[23:0]), t32,
                                model[slot].rtt[d.path], prof, r.state, r.epoch, r.ecn_seen);
    model[slot].rtt[d.path] = r.state;
    if (r.epoch) expected_counts[CntEpochs]++;
    old_gap = model[slot].gap;
    old_window = model[slot].window[d.path];
    model[slot].ccu[d.path].rate = model[slot].rate;
    model[slot].ccu[d.path].gap = model[slot].gap;
    model[slot].ccu[d.path] = standin_step(
        r.epoch ? CcuEpoch : CcuUpdate,
        d.path,
        model[slot].npaths,
        r.state.srtt,
        prof.wnd_init,
        model[slot].ccu[d.path]
    );
    model[slot].rate = model[slot].ccu[d.path].rate;
    model[slot].gap = model[slot].ccu[d.path].gap;
    model[slot].window[d.path] = PosWidth'(model[slot].ccu[d.path].cwnd);

    e = '0;
    e.pf = 1'b1;
    e.flow.gap = model[slot].gap;
    e.flow.eligible = model[slot].eligible;
    e.flow.weight = model[slot].weight;
    e.pp = 1'b1;
    e.path = d.path;
    e.path_data.completed = model[slot].completed[d.path];
    e.path_data.window = model[slot].window[d.path];
    e.path_data.entropy = model[slot].entropy[d.path];
    e.atn = attention(
        slot,
        advanced || (model[slot].window[d.path] > old_window) || (model[slot].gap < old_gap),
        old_gap,
        model[slot].gap
    );
    expected[slot].push_back(e);
  endfunction

  function automatic void model_command(cmd_t c, logic [31:0] t32);
    int unsigned slot;
    cpl_status_e status;
    profile_t prof;
    expect_t e;
    logic [GapWidth-1:0] old_gap;
    logic [PosWidth-1:0] old_window;
    logic [MaxPaths-1:0] old_eligible;

    slot = c.flow % FLOWS;
    prof = profiles[c.profile];
    if (c.op == CmdNone || c.flow >= (1 << SPACE)
        || (c.op == CmdCreate && (c.npaths == 0 || c.npaths > PATHS))) begin
      status = CplBadArg;
    end else if ((c.op == CmdCreate || c.op == CmdModify) && !prof.valid) begin
      status = CplBadProfile;
    end else if (c.op == CmdCreate) begin
      status = model[slot].live ? CplExists : CplOk;
    end else begin
      status = (!model[slot].live || model[slot].flow != c.flow || model[slot].gen != c.gen) ?
          CplNoFlow : CplOk;
    end
    expected_status.push_back(status);
    if (status != CplOk) return;

    old_eligible = model[slot].eligible;
    unique case (c.op)
      CmdCreate: begin
        model[slot].live = 1'b1;
        model[slot].flow = c.flow;
        model[slot].gen = c.gen;
        model[slot].profile = c.profile;
        model[slot].npaths = c.npaths;
        model[slot].weight = c.weight;
        model[slot].eligible = '0;
        for (int unsigned p = 0; p < MaxPaths; p++) begin
          model[slot].eligible[p] = p < c.npaths;
        end
        model[slot].seq_valid = 1'b0;
        model[slot].seq_hi = '0;
        model[slot].seq_map = '0;
        model[slot].tokens = prof.tb_depth;
        model[slot].tb_stamp = t32;
        for (int unsigned p = 0; p < PATHS; p++) begin
          old_gap = model[slot].gap;
          old_window = model[slot].window[p];
          model[slot].completed[p] = '0;
          model[slot].entropy[p] = c.entropy + EntropyWidth'(p);
          model[slot].rtt[p] = '0;
          model[slot].rtt[p].srtt = SrttWidth'((prof.init_rtt_ns == 0) ? 1 : prof.init_rtt_ns) << 4;
          model[slot].rtt[p].rtt_min = '1;
          model[slot].rtt[p].min_stamp = t32;
          model[slot].rtt[p].epoch_start = t32;
          model[slot].ccu[p].rate = model[slot].rate;
          model[slot].ccu[p].gap = model[slot].gap;
          model[slot].ccu[p] = standin_step(
              CcuCreate,
              PathWidth'(p),
              c.npaths,
              model[slot].rtt[p].srtt,
              prof.wnd_init,
              model[slot].ccu[p]
          );
          model[slot].rate = model[slot].ccu[p].rate;
          model[slot].gap = model[slot].ccu[p].gap;
          model[slot].window[p] = PosWidth'(model[slot].ccu[p].cwnd);
          e = '0;
          e.pf = p == PATHS - 1;
          e.flow.gap = model[slot].gap;
          e.flow.eligible = model[slot].eligible;
          e.flow.weight = model[slot].weight;
          e.pp = 1'b1;
          e.path = PathWidth'(p);
          e.path_data.completed = '0;
          e.path_data.window = model[slot].window[p];
          e.path_data.entropy = model[slot].entropy[p];
          e.atn = attention(
              slot,
              (model[slot].window[p] > old_window)
                            || (model[slot].eligible != old_eligible)
                            || (model[slot].gap < old_gap),
              old_gap,
              model[slot].gap
          );
          old_eligible = model[slot].eligible;
          expected[slot].push_back(e);
        end
        return;
      end
      CmdModify: begin
        model[slot].profile = c.profile;
        model[slot].weight = c.weight;
        old_gap = model[slot].gap;
        model[slot].ccu[0].rate = model[slot].rate;
        model[slot].ccu[0].gap = model[slot].gap;
        model[slot].ccu[0] = standin_step(
            CcuModify,
            '0,
            model[slot].npaths,
            model[slot].rtt[0].srtt,
            prof.wnd_init,
            model[slot].ccu[0]
        );
        model[slot].gap = model[slot].ccu[0].gap;
      end
      default: begin
        model[slot].live = 1'b0;
        model[slot].eligible = '0;
        old_gap = model[slot].gap;
      end
    endcase
    e = '0;
    e.pf = 1'b1;
    e.flow.gap = model[slot].gap;
    e.flow.eligible = model[slot].eligible;
    e.flow.weight = model[slot].weight;
    e.atn = attention(
        slot,
        (model[slot].eligible != old_eligible) || (model[slot].gap < old_gap),
        old_gap,
        model[slot].gap
    );
    expected[slot].push_back(e);
  endfunction

  // MONITORS
  int unsigned publishes = 0;
  int unsigned handshakes = 0;
  longint unsigned last_handshake_cycle = 0;
  longint unsigned first_handshake_cycle = 0;
  longint unsigned probe_cycle = 0;
  int unsigned probe_slot = 0;
  logic probe_armed = 1'b0;
  longint unsigned latency_min = 1000;
  longint unsigned latency_max = 0;

  always @(posedge clk) begin
    if (rst_n && fb_valid && fb_ready) begin
      model_event(fb_data, time_ns[31:0]);
      handshakes++;
      last_handshake_cycle = cycle;
      if (probe_armed && fb_data.flow % FLOWS == probe_slot) begin
        probe_cycle = cycle;
      end
    end
    if (rst_n && init_done && (pf_we || pp_we != '0)) begin
      int unsigned slot;
      expect_t e;
      slot = (pf_we ? pf_addr : pp_addr);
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
          check(pp_we == (PATHS)'(1 << e.path), $sformatf(
                "slot %0d PARAM_PATH path %b expected %0d", slot, pp_we, e.path));
          check(pp_wdata[e.path] == e.path_data, $sformatf(
                "slot %0d path %0d PARAM_PATH %h expected %h",
                slot,
                e.path,
                pp_wdata[e.path],
                e.path_data
                ));
        end
        check(atn_valid == e.atn && (!atn_valid || atn_slot == SlotWidth'(slot)), $sformatf(
              "slot %0d attention %0b expected %0b", slot, atn_valid, e.atn));
      end
      if (probe_armed && slot == probe_slot && pf_we) begin
        longint unsigned latency;
        latency = cycle - probe_cycle;
        if (latency < latency_min) latency_min = latency;
        if (latency > latency_max) latency_max = latency;
        probe_armed = 1'b0;
      end
    end
    if (rst_n && init_done) begin
      for (int unsigned i = 0; i < NumCounters; i++) begin
        seen_counts[i] += int'(cnt_inc[i]);
      end
    end
    if (rst_n && cmd_out_valid && cmd_out_ready) begin
      cpl_status_e want;
      check(!cmd_out_evict, "no evict place without the spill unit");
      want = (expected_status.size() != 0) ? expected_status.pop_front() : CplOk;
      check(cmd_out.status == want, $sformatf(
            "command flow %0d status %0d expected %0d", cmd_out.cmd.flow, cmd_out.status, want));
    end
    if (cycle > Watchdog) begin
      watchdog_expired("tb_atr_ctx_standin", Watchdog);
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

  function automatic fb_desc_t good(int unsigned flow, int unsigned path, logic [2:0] kind);
    fb_desc_t d;
    d      = '0;
    d.kind = kind;
    d.flow = FlowIdWidth'(flow);
    d.path = PathWidth'(path);
    d.gen  = gen_of[flow%FLOWS];
    d.seq  = next_seq[flow%FLOWS];
    next_seq[flow%FLOWS]++;
    d.ecn = ($urandom_range(0, 3) == 0);
    next_pos[flow%FLOWS][path%PATHS] += 1000;
    d.pos     = next_pos[flow%FLOWS][path%PATHS];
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

  task automatic command(cmd_t c);
    time_frozen = (c.op == CmdCreate);
    @(posedge clk);
    model_command(c, time_ns[31:0]);
    cmd_valid <= 1'b1;
    cmd       <= c;
    @(posedge clk);
    while (!cmd_ready) @(posedge clk);
    cmd_valid <= 1'b0;
    while (expected_status.size() != 0) @(posedge clk);
    time_frozen = 1'b0;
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

  task automatic drain();
    repeat (CcuLatency + 40) @(posedge clk);
  endtask

  // DIRECTED AND RANDOM PHASES
  int unsigned replays_before;
  longint unsigned start_cycle;
  int unsigned sent;
  int unsigned bank0[$];
  logic random_done = 1'b0;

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
    profiles[0].srtt_shift = 3;
    profiles[0].clamp_shift = 2;
    profiles[0].alpha_shift = 4;
    profiles[0].init_rtt_ns = 24'd150;
    profiles[0].wnd_init = 24'd2560;
    profiles[0].min_window_ns = 32'd50000;
    profiles[1] = profiles[0];
    profiles[1].tb_depth = 8'd2;
    profiles[1].tb_shift = 5'd10;
    profiles[1].wnd_init = 24'd1024;
    for (int unsigned f = 0; f < FLOWS; f++) begin
      gen_of[f] = 8'(f);
      run_state[f] = run_state_e'(f % 4);
      for (int unsigned p = 0; p < PATHS; p++) begin
        granted[f][p]  = '0;
        next_pos[f][p] = '0;
      end
      model[f] = '{
          default: '0,
          completed: '{default: '0},
          entropy: '{default: '0},
          window: '{default: '0},
          rtt: '{default: '0},
          ccu: '{default: '0}
      };
    end

    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    check(!fb_ready && !cmd_ready, "no input accepted during the init sweep");
    while (!init_done) begin
      check(!fb_ready, "s_fb ready stays low until init done");
      @(posedge clk);
    end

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
    foreach (beats[i]) beats.delete(i);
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
        check(last_handshake_cycle - start_cycle <= beats.size() + 8, $sformatf(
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
    beats.delete();
    beats.push_back(good(5, 0, FbAck));
    d = beats[0];
    beats.push_back(d);
    beats.push_back(good(5, 0, FbAck));
    stream(beats);
    drain();
    // a rejected op publishing after an older accepted one must not carry stale rate-path fields
    for (int unsigned gap = 4; gap <= 20; gap++) begin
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
      if ((c == RejFlowRange && SPACE >= 16) || (c == RejPath && PATHS == 1)) continue;
      check(seen_counts[c] != 0, $sformatf("reject cause %0d seen", c));
    end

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
        c.profile = 4'd2;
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

    // random traffic on fixed seeds
    $display("[%0d] random", cycle);
    for (int unsigned f = 8; f < FLOWS; f++) begin
      if (f % NumBanks != 0 && !model[f].live) begin
        create(f, $urandom_range(1, PATHS), $urandom_range(0, 1));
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
    for (int unsigned f = 0; f < FLOWS; f++) begin
      check(expected[f].size() == 0, $sformatf(
            "slot %0d has %0d PARAM writes missing", f, expected[f].size()));
    end
    for (int unsigned i = 0; i < NumCounters; i++) begin
      if (i == CntReplays) continue;
      check(seen_counts[i] == expected_counts[i], $sformatf(
            "counter %0d: %0d, model %0d", i, seen_counts[i], expected_counts[i]));
    end
    check(u_dut.u_band.u_ccu.mismatches == 0, "rate-path operands match the rows left by older ops");
    check(u_dut.u_band.u_ccu.checks > 1000, "rate-path operand checks made");
    $display(
        "events accepted %0d, epochs %0d, replays %0d, rate-path stalls %0d, operand checks %0d",
        seen_counts[CntEvents], seen_counts[CntEpochs], seen_counts[CntReplays],
        u_dut.u_band.u_ccu.stalls, u_dut.u_band.u_ccu.checks);
    report();
  end

endmodule
