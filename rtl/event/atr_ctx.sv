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
    input logic cmd_valid_i,
    output logic cmd_ready_o,
    input cmd_t cmd_i,
    output logic cmd_valid_o,
    input logic cmd_ready_i,
    output cmd_pass_t cmd_o,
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
  localparam int unsigned RowWidth = FlowSlotWidth - 2;
  localparam int unsigned PathRows = BankRows * Paths;
  localparam int unsigned PathRowWidth = $clog2(PathRows);
  localparam int unsigned Depth = CcuLatency;
  localparam int unsigned Positions = Depth + 3;  // modify A, modify B, rate-path input, side band
  localparam int unsigned Pub = Positions - 1;
  localparam int unsigned SweepCycles = (Flows > PathRows) ? Flows : PathRows;
  localparam int unsigned SweepWidth = $clog2(SweepCycles + 1);
  localparam int unsigned CmdDepth = 4;
  localparam int unsigned CmdCountWidth = $clog2(CmdDepth + 1);
  localparam int unsigned PathSelWidth = (Paths > 1) ? $clog2(Paths) : 1;

  // ROW KEYS
  // The helpers take whole records and use a few fields of each.
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [FlowSlotWidth-1:0] slot_of(stage_t s);
    return s.op.flow[FlowSlotWidth-1:0];
  endfunction

  function automatic logic [1:0] bank_of(stage_t s);
    return s.bank;
  endfunction

  function automatic logic [RowWidth-1:0] flow_index(stage_t s);
    return s.op.flow[FlowSlotWidth-1:2];
  endfunction

  function automatic logic [PathRowWidth-1:0] path_index(stage_t s);
    return PathRowWidth'(PathRowWidth'(flow_index(s)) * PathRowWidth'(Paths)) +
        PathRowWidth'(s.op.path);
  endfunction

  function automatic logic same_flow(stage_t a, stage_t b);
    return a.valid && a.ctx && b.valid && b.ctx && (slot_of(a) == slot_of(b));
  endfunction

  function automatic logic same_path(stage_t a, stage_t b);
    return same_flow(a, b) && (a.op.path == b.op.path);
  endfunction

  // An op that samples its profile from the flow row.
  function automatic logic profile_from_row(stage_t s);
    return !s.op.is_cmd || !(s.op.cmd.op inside {CmdCreate, CmdModify});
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
  image_t                   rd_base_q;
  logic                     rd_flow_base_q;
  logic                     rd_path_base_q;
  logic                     rd_flow_read_q;
  logic                     rd_path_read_q;
  logic                     rd_fresh_q;
  granted_t                 rd_gr_q        [Paths];
  stage_t                   ma_q;
  image_t                   ma_img_q;
  logic      [PosWidth-1:0] ma_granted_q;
  logic      [ TsWidth-1:0] ma_start_q;
  granted_t                 ma_gr_q        [Paths];
  profile_t                 ma_profile_q;
  stage_t                   mb_q;
  granted_t                 mb_gr_q        [Paths];
  image_t                   mb_img_q;
  verdict_t                 mb_verdict_q;
  profile_t                 mb_profile_q;
  stage_t                   cc_q;
  image_t                   cc_img_q;
  verdict_t                 cc_verdict_q;
  profile_t                 cc_profile_q;
  ccu_kind_e                cc_kind_q;
  logic                     cc_ecn_seen_q;
  stage_t                   sb_q           [Depth];
  image_t                   sb_img_q       [Depth];
  verdict_t                 sb_verdict_q   [Depth];
  ccu_kind_e                sb_kind_q      [Depth];

  logic                     front_stall;
  logic                     ccu_valid;
  logic                     ccu_ready;
  logic                     ccu_out_valid;
  ccu_out_t                 ccu_out;
  stage_t                   pub;
  image_t                   pub_img;

  assign front_stall = cc_q.valid && !ccu_ready;
  assign pub         = sb_q[Depth-1];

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
  logic                     wb_held_q;
  logic                     cmd_push;
  logic [CmdCountWidth-1:0] cmd_queued;
  logic [  NumProfiles-1:0] profile_valid;
  logic                     install_hold;
  logic                     spill_valid;
  logic                     spill_ready;
  op_t                      spill_op;

  always_comb begin
    for (int unsigned i = 0; i < NumProfiles; i++) begin
      profile_valid[i] = profile_i[i].valid;
    end
  end

  assign order_hold = same_flow(rd_q, iss) && rd_q.op.is_cmd && profile_from_row(iss);

  atr_ctx_issue #(
      .FlowSpaceLog2(FlowSpaceLog2),
      .SlotWidth    (FlowSlotWidth),
      .Paths        (Paths),
      .CmdDepth     (CmdDepth)
  ) u_issue (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .enable_i       (init_done_q),
      .t32_i          (time_ns_i[TsWidth-1:0]),
      .profile_valid_i(profile_valid),
      .fb_beat_i      (SpillEn ? lane_take : (s_fb_tvalid_i && s_fb_tready_o)),
      .fb_valid_i     (fb_valid),
      .fb_ready_o     (fb_ready),
      .fb_op_i        (fb_op),
      .cmd_valid_i    (cmd_valid_i),
      .cmd_ready_o    (cmd_ready_o),
      .cmd_i          (cmd_i),
      .tmr_valid_i    (tmr_valid_i),
      .tmr_ready_o    (tmr_ready_o),
      .tmr_check_i    (tmr_check_i),
      .tmr_late_i     (tmr_late_i),
      .tmr_slot_i     (tmr_slot_i),
      .tmr_path_i     (tmr_path_i),
      .spill_valid_i  (spill_valid),
      .spill_ready_o  (spill_ready),
      .spill_op_i     (spill_op),
      .cmd_push_i     (cmd_push),
      .cmd_queued_i   (cmd_queued),
      .hold_i         (front_stall || wb_hold || order_hold || install_hold),
      .iss_o          (iss),
      .iss_go_o       (iss_go)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_held_q <= 1'b0;
    end else begin
      wb_held_q <= wb_hold;
    end
  end

  // ROW MATCHES
  logic                 iss_flow_busy;
  logic                 iss_path_busy;
  logic                 pub_flow;
  logic                 pub_path;
  logic [Positions-1:0] rd_flow_sel;
  logic [Positions-1:0] rd_path_sel;
  logic [Positions-1:0] rd_prof_sel;
  logic [Positions-1:0] m1_flow_sel;
  logic [Positions-1:0] m1_path_sel;
  logic [Positions-1:0] m2_path_sel;
  logic                 cc_pub_flow;
  logic                 cc_pub_path;

  atr_ctx_track #(
      .SlotWidth(FlowSlotWidth),
      .PathWidth(PathWidth),
      .Positions(Positions)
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

  // READ DECISION
  // A row is read from the SRAM unless an older op on it is in flight, it waits in the write
  // buffer or it is published this cycle. A read of a bank whose buffer is full is held.
  logic      [NumBanks-1:0] flow_hit;
  logic      [NumBanks-1:0] path_hit;
  logic      [NumBanks-1:0] flow_full;
  logic      [NumBanks-1:0] path_full;
  flow_row_t                flow_hit_data  [NumBanks];
  path_row_t                path_hit_data  [NumBanks];
  flow_row_t                flow_rdata     [NumBanks];
  path_row_t                path_rdata     [NumBanks];
  logic                     need_flow_read;
  logic                     need_path_read;
  logic                     iss_install;

  assign iss_install = iss.valid && (iss.op.spill == SpillInstall);
  assign need_flow_read = iss.valid && iss.ctx && !iss_install && !iss_flow_busy && !pub_flow &&
      !flow_hit[bank_of(
      iss
  )];
  assign need_path_read = iss.valid && iss.ctx && !iss_install && !iss_path_busy && !pub_path &&
      !path_hit[bank_of(
      iss
  )];
  assign wb_hold = iss.valid && ((need_flow_read && flow_full[bank_of(
      iss
  )]) || (need_path_read && path_full[bank_of(
      iss
  )]));

  // BANKS
  logic                flow_write;
  logic                path_write;
  logic [NumBanks-1:0] flow_read_bank;
  logic [NumBanks-1:0] path_read_bank;

  for (genvar b = 0; b < NumBanks; b++) begin : gen_bank
    logic [$bits(flow_row_t)-1:0] flow_hit_bits;
    logic [$bits(flow_row_t)-1:0] flow_rdata_bits;
    logic [$bits(path_row_t)-1:0] path_hit_bits;
    logic [$bits(path_row_t)-1:0] path_rdata_bits;

    assign flow_read_bank[b] = iss_go && need_flow_read && (bank_of(iss) == 2'(b));
    assign path_read_bank[b] = iss_go && need_path_read && (bank_of(iss) == 2'(b));

    atr_ctx_wb #(
        .Depth  (BankRows),
        .Width  ($bits(flow_row_t)),
        .Entries(WbEntries)
    ) u_flow (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .init_i       (init_q && (32'(sweep_q) < BankRows)),
        .init_index_i (RowWidth'(sweep_q)),
        .read_i       (flow_read_bank[b]),
        .index_i      (flow_index(iss)),
        .hit_o        (flow_hit[b]),
        .hit_data_o   (flow_hit_bits),
        .rdata_o      (flow_rdata_bits),
        .write_i      (flow_write && (bank_of(pub) == 2'(b))),
        .write_index_i(flow_index(pub)),
        .write_data_i (pub_img.flow),
        .full_o       (flow_full[b])
    );

    atr_ctx_wb #(
        .Depth  (PathRows),
        .Width  ($bits(path_row_t)),
        .Entries(WbEntries)
    ) u_path (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .init_i       (init_q && (32'(sweep_q) < PathRows)),
        .init_index_i (PathRowWidth'(sweep_q)),
        .read_i       (path_read_bank[b]),
        .index_i      (path_index(iss)),
        .hit_o        (path_hit[b]),
        .hit_data_o   (path_hit_bits),
        .rdata_o      (path_rdata_bits),
        .write_i      (path_write && (bank_of(pub) == 2'(b))),
        .write_index_i(path_index(pub)),
        .write_data_i (pub_img.path),
        .full_o       (path_full[b])
    );

    assign flow_hit_data[b] = flow_row_t'(flow_hit_bits);
    assign flow_rdata[b]    = flow_row_t'(flow_rdata_bits);
    assign path_hit_data[b] = path_row_t'(path_hit_bits);
    assign path_rdata[b]    = path_row_t'(path_rdata_bits);
  end

  // GRANTED MIRROR
  assign gr_re_o   = iss_go && iss.ctx && (iss.op.spill == SpillNone);
  assign gr_addr_o = slot_of(iss);

  // SPILL OPS
  // An install waits at issue until no op of its slot is in flight, so no older row can be
  // forwarded into or refreshed over the restored rows. Its later micro-ops only meet earlier
  // ones, which carry the same flow row.
  flow_row_t inst_flow;
  path_row_t inst_path;
  granted_t  inst_granted[Paths];
  logic      rd_install;

  assign install_hold = iss_install && (iss.op.path == '0) && (iss_flow_busy || pub_flow);
  assign rd_install   = rd_q.valid && (rd_q.op.spill == SpillInstall);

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
        .pub_i             (pub),
        .pub_img_i         (pub_img)
    );
  end else begin : gen_no_spill
    assign evict_ready_o      = 1'b0;
    assign evict_beat_valid_o = 1'b0;
    assign evict_beat_o       = '0;
    assign install_ready_o    = 1'b0;
    assign spill_valid        = 1'b0;
    assign spill_op           = '0;
    assign inst_flow          = '0;
    assign inst_path          = '0;
    for (genvar p = 0; p < Paths; p++) begin : gen_granted
      assign inst_granted[p] = '0;
    end

    logic unused_spill;
    assign unused_spill = ^{evict_valid_i, evict_i, evict_beat_ready_i, install_valid_i,
                            install_i, spill_ready};
  end

  // REPLAY COUNT
  // Held ops and replayed events both count in COUNTER[23] and can meet in one cycle, so a
  // small count carries the extra one. Each held op costs an issue slot, so it drains.
  localparam int unsigned ReplayWidth = 3;

  logic [ReplayWidth-1:0] replay_owed_q;
  logic [ReplayWidth-1:0] replay_total;
  logic                   replay_count;

  assign replay_total = replay_owed_q + ReplayWidth'(wb_hold && !wb_held_q) +
      ReplayWidth'(lane_replay);
  assign replay_count = replay_total != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      replay_owed_q <= '0;
    end else begin
      replay_owed_q <= replay_total - ReplayWidth'(replay_count);
    end
  end

  // READ STAGE MERGE
  // The selects name the op in flight that holds the row (the publishing op first, else the
  // youngest), so the merge is one AND-OR level over the positions, the buffer copy and the SRAM.
  image_t                      merged;
  logic                        merged_flow_found;
  logic                        merged_path_found;
  granted_t                    rd_gr             [Paths];
  granted_t                    rd_own;
  logic     [PathSelWidth-1:0] rd_path_sel_index;

  always_comb begin
    merged = '0;
    for (int unsigned i = 0; i < Positions; i++) begin
      merged.flow |= pos_img[i].flow & {$bits(flow_row_t) {rd_flow_sel[i]}};
      merged.path |= pos_img[i].path & {$bits(path_row_t) {rd_path_sel[i]}};
    end
    merged_flow_found = 1'b1;
    merged_path_found = 1'b1;
    if (rd_flow_sel == '0) begin
      if (rd_flow_base_q) begin
        merged.flow = rd_base_q.flow;
      end else begin
        merged.flow       = flow_rdata[bank_of(rd_q)];
        merged_flow_found = rd_fresh_q && rd_flow_read_q;
      end
    end
    if (rd_path_sel == '0) begin
      if (rd_path_base_q) begin
        merged.path = rd_base_q.path;
      end else begin
        merged.path       = path_rdata[bank_of(rd_q)];
        merged_path_found = rd_fresh_q && rd_path_read_q;
      end
    end
  end

  assign rd_path_sel_index = (Paths > 1) ? PathSelWidth'(rd_q.op.path) : '0;
  assign rd_gr = rd_fresh_q ? gr_rdata_i : rd_gr_q;
  assign rd_own = rd_gr[rd_path_sel_index];

  // PROFILE SAMPLE
  // Taken from the youngest older op past modify A, else from the merged row.
  logic     [ProfileWidth-1:0] rd_profile_index;
  logic     [ProfileWidth-1:0] rd_profile_source;
  profile_t                    rd_profile;

  always_comb begin
    rd_profile_source = '0;
    for (int unsigned i = 1; i < Positions; i++) begin
      rd_profile_source |= pos_img[i].flow.profile & {ProfileWidth{rd_prof_sel[i]}};
    end
    if (!profile_from_row(rd_q)) begin
      rd_profile_index = rd_q.op.cmd.profile;
    end else if (rd_prof_sel != '0) begin
      rd_profile_index = rd_profile_source;
    end else begin
      rd_profile_index = merged.flow.profile;
    end
  end

  assign rd_profile = profile_i[rd_profile_index];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_q           <= '0;
      rd_flow_base_q <= 1'b0;
      rd_path_base_q <= 1'b0;
      rd_flow_read_q <= 1'b0;
      rd_path_read_q <= 1'b0;
      rd_fresh_q     <= 1'b0;
    end else if (!front_stall) begin
      rd_q           <= iss_go ? iss : '0;
      rd_flow_base_q <= iss_install || pub_flow || flow_hit[bank_of(iss)];
      rd_path_base_q <= iss_install || pub_path || path_hit[bank_of(iss)];
      rd_flow_read_q <= need_flow_read;
      rd_path_read_q <= need_path_read;
      rd_fresh_q     <= iss_go;
    end else begin
      // The SRAM word is valid for one cycle only, so a stalled read keeps the merged row.
      rd_flow_base_q <= merged_flow_found;
      rd_path_base_q <= merged_path_found;
      rd_fresh_q     <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!front_stall) begin
      if (iss_install) begin
        rd_base_q.flow <= inst_flow;
        rd_base_q.path <= inst_path;
      end else begin
        rd_base_q.flow <= pub_flow ? pub_img.flow : flow_hit_data[bank_of(iss)];
        rd_base_q.path <= pub_path ? pub_img.path : path_hit_data[bank_of(iss)];
      end
    end else begin
      rd_base_q <= merged;
      rd_gr_q   <= rd_gr;
    end
  end

  // MODIFY STAGES
  flow_row_t                    m1_flow_out;
  path_row_t                    m1_path_out;
  verdict_t                     m1_verdict;
  image_t                       m2_img;
  verdict_t                     m2_verdict;
  ccu_kind_e                    m2_kind;
  logic                         m2_ecn_seen;

  // ENTROPY SOURCE
  // A free-running LFSR (x^16 + x^14 + x^13 + x^11 + 1) gives a failed path its new entropy.
  logic      [EntropyWidth-1:0] lfsr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lfsr_q <= EntropyWidth'(16'hACE1);
    end else begin
      lfsr_q <= {lfsr_q[14:0], lfsr_q[15] ^ lfsr_q[13] ^ lfsr_q[12] ^ lfsr_q[10]};
    end
  end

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
      .lfsr_i       (lfsr_q),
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

  // MODIFY STAGE REGISTERS
  // A publish refreshes the rows of younger ops in flight, except fields they already set.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ma_q <= '0;
      mb_q <= '0;
      cc_q <= '0;
    end else if (!front_stall) begin
      ma_q <= rd_q;
      mb_q <= ma_q;
      cc_q <= mb_q;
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
      mb_img_q.flow <= same_flow(pub, ma_q) ? flow_late(m1_flow_out, pub_img.flow) : m1_flow_out;
      mb_img_q.path <= same_path(
          pub, ma_q
      ) ? path_rtt_late(
          m1_path_out, pub_img.path
      ) : m1_path_out;
      mb_verdict_q <= m1_verdict;
      mb_profile_q <= ma_profile_q;
      cc_img_q.flow <= same_flow(pub, mb_q) ? flow_late(m2_img.flow, pub_img.flow) : m2_img.flow;
      cc_img_q.path <= same_path(pub, mb_q) ? path_late(m2_img.path, pub_img.path) : m2_img.path;
      cc_verdict_q <= m2_verdict;
      cc_profile_q <= mb_profile_q;
      cc_kind_q <= m2_kind;
      cc_ecn_seen_q <= m2_ecn_seen;
    end else begin
      if (same_flow(pub, ma_q)) begin
        ma_img_q.flow <= pub_img.flow;
      end
      if (same_path(pub, ma_q)) begin
        ma_img_q.path <= pub_img.path;
      end
      if (same_flow(pub, mb_q)) begin
        mb_img_q.flow <= flow_late(mb_img_q.flow, pub_img.flow);
      end
      if (same_path(pub, mb_q)) begin
        mb_img_q.path <= path_rtt_late(mb_img_q.path, pub_img.path);
      end
      if (same_flow(pub, cc_q)) begin
        cc_img_q.flow <= flow_late(cc_img_q.flow, pub_img.flow);
      end
      if (same_path(pub, cc_q)) begin
        cc_img_q.path <= path_late(cc_img_q.path, pub_img.path);
      end
    end
  end

  // RATE PATH
  // Rejected ops and failed commands bypass the rate path in the side band and never enter it.
  ccu_in_t ccu_in;
  image_t  cc_current;

  always_comb begin
    cc_current = cc_img_q;
    if (cc_pub_flow) begin
      cc_current.flow = flow_late(cc_img_q.flow, pub_img.flow);
    end
    if (cc_pub_path) begin
      cc_current.path = path_late(cc_img_q.path, pub_img.path);
    end
  end

  always_comb begin
    ccu_in             = '0;
    ccu_in.kind        = cc_kind_q;
    // Take the ID from the row, because a timer op carries only the slot in op.flow.
    ccu_in.flow        = cc_img_q.flow.flow;
    ccu_in.path        = cc_q.op.path;
    ccu_in.npaths      = cc_current.flow.npaths;
    ccu_in.srtt        = cc_current.path.rtt.srtt;
    ccu_in.rtt_min     = cc_current.path.rtt.rtt_min;
    ccu_in.alpha       = cc_current.path.rtt.alpha;
    ccu_in.ecn_seen    = cc_ecn_seen_q;
    ccu_in.cwnd        = cc_current.path.cwnd;
    ccu_in.inv_srtt    = cc_current.path.inv_srtt;
    ccu_in.rate        = cc_current.flow.rate;
    ccu_in.eligible    = cc_current.flow.eligible;
    ccu_in.profile     = cc_profile_q;
    ccu_in.clock_scale = config_i.clock_scale;
    // A timeout enters as an update whose floor and ceiling are both the clamped floor, so
    // the rate path sets the window to the floor and recomputes the rates.
    if (cc_q.op.timer == TimerPath) begin
      ccu_in.profile.wnd_ceil = (cc_profile_q.wnd_floor > cc_profile_q.wnd_ceil) ?
          cc_profile_q.wnd_ceil : cc_profile_q.wnd_floor;
      ccu_in.profile.wnd_floor = ccu_in.profile.wnd_ceil;
    end
  end

  assign ccu_valid = cc_q.valid && (cc_kind_q != CcuNone);

  atr_ccu #(
      .Paths(Paths)
  ) u_ccu (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (ccu_valid),
      .in_ready_o (ccu_ready),
      .in_i       (ccu_in),
      .out_valid_o(ccu_out_valid),
      .out_o      (ccu_out)
  );

  // SIDE BAND
  // Carries every op beside the rate path, rejected ones included, so rows stay in order.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned k = 0; k < Depth; k++) begin
        sb_q[k] <= '0;
      end
    end else begin
      sb_q[0] <= (cc_q.valid && ccu_ready) ? cc_q : '0;
      for (int unsigned k = 1; k < Depth; k++) begin
        sb_q[k] <= sb_q[k-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    sb_img_q[0]     <= cc_current;
    sb_verdict_q[0] <= cc_verdict_q;
    sb_kind_q[0]    <= cc_kind_q;
    for (int unsigned k = 1; k < Depth; k++) begin
      sb_img_q[k]     <= sb_img_q[k-1];
      sb_verdict_q[k] <= sb_verdict_q[k-1];
      sb_kind_q[k]    <= sb_kind_q[k-1];
      if (same_flow(pub, sb_q[k-1])) begin
        sb_img_q[k].flow <= flow_late(sb_img_q[k-1].flow, pub_img.flow);
      end
      if (same_path(pub, sb_q[k-1])) begin
        sb_img_q[k].path <= path_late(sb_img_q[k-1].path, pub_img.path);
      end
    end
  end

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
      .CmdDepth  (CmdDepth),
      .SweepWidth(SweepWidth)
  ) u_publish (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .init_i         (init_q),
      .sweep_i        (sweep_q),
      .pub_i          (pub),
      .pub_img_i      (sb_img_q[Depth-1]),
      .pub_verdict_i  (sb_verdict_q[Depth-1]),
      .pub_kind_i     (sb_kind_q[Depth-1]),
      .ccu_valid_i    (ccu_out_valid),
      .ccu_i          (ccu_out),
      .replay_i       (replay_count),
      .img_o          (pub_img),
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
      .cmd_o          (cmd_o)
  );

  // ASSERTIONS
  `ATR_ASSERT(OneFlowRead_A, $onehot0(flow_read_bank))
  `ATR_ASSERT(OnePathRead_A, $onehot0(path_read_bank))
  `ATR_ASSERT(RowFound_A, rd_q.valid && rd_q.ctx |-> merged_flow_found && merged_path_found)
  `ATR_ASSERT(NoBubbleToRatePath_A, ccu_valid |-> cc_kind_q != CcuNone)
  `ATR_ASSERT(NoInputDuringInit_A, init_q |-> !s_fb_tready_o && !cmd_ready_o)
  `ATR_ASSERT(StallOnlyAtRatePath_A, front_stall |-> ccu_valid)
  `ATR_ASSERT(ProfileAfterCommand_A, ma_q.valid && ma_q.op.is_cmd && ma_q.ctx && profile_from_row(
                                     rd_q) |-> !same_flow(ma_q, rd_q))
  `ATR_ASSERT(CcuPubFlow_A, cc_pub_flow == same_flow(pub, cc_q))
  `ATR_ASSERT(CcuPubPath_A, cc_pub_path == same_path(pub, cc_q))
  `ATR_ASSERT(
      CcuFlowOfRow_A,
      ccu_valid |-> ccu_in.flow[FlowSlotWidth-1:0] == slot_of(cc_q) && (cc_q.op.timer != TimerNone || ccu_in.flow == cc_q.op.flow))
  `ATR_ASSERT(ReplayOwedBound_A, replay_owed_q < ReplayWidth'(4))
  `ATR_ASSERT(InstallAlone_A, rd_install && rd_q.op.path == '0 |-> rd_flow_sel == '0)

  `ATR_STATIC_ASSERT(FlowCount_A, Flows >= 2 * NumBanks && (Flows & (Flows - 1)) == 0)
  `ATR_STATIC_ASSERT(PathCount_A, Paths >= 1 && Paths <= MaxPaths && (Paths & (Paths - 1)) == 0)
  `ATR_STATIC_ASSERT(FlowSpace_A, FlowSpaceLog2 >= FlowSlotWidth && FlowSpaceLog2 <= FlowIdWidth)

endmodule
