// Formal harness of the modify and publish stages of the event lane with free inputs.
module atr_ctx_fv
  import atr_pkg::*;
  import atr_ctx_pkg::*;
#(
    parameter  int unsigned Flows         = 16,
    parameter  int unsigned Paths         = 2,
    parameter  bit          PathEn        = 1'b0,  // path unit
    parameter  bit          Forward       = 1'b1,  // rows forwarded from the later stages
    localparam int unsigned Positions     = CcuLatency + 3,
    localparam int unsigned SweepWidth    = $clog2(Flows + 1),
    localparam int unsigned FlowSlotWidth = $clog2(Flows)
) (
    input logic                     clk_i,
    // modify
    input logic                     stall_i,
    input logic      [SeqWidth-1:0] seq_ahead_i,
    input image_t                   source_i     [Positions],
    input stage_t                   ma_i,
    input image_t                   ma_img_i,
    input logic      [PosWidth-1:0] ma_granted_i,
    input logic      [ TsWidth-1:0] ma_start_i,
    input profile_t                 ma_profile_i,
    input logic     [Positions-1:0] m1_flow_sel_i,
    input logic     [Positions-1:0] m1_path_sel_i,
    input stage_t                   mb_i,
    input image_t                   mb_img_i,
    input verdict_t                 mb_verdict_i,
    input profile_t                 mb_profile_i,
    input logic     [Positions-1:0] m2_path_sel_i,
    // publish
    input logic                     init_i,
    input logic    [SweepWidth-1:0] sweep_i,
    input stage_t                   pub_i,
    input image_t                   pub_img_i,
    input verdict_t                 pub_verdict_i,
    input ccu_kind_e                pub_kind_i,
    input logic                     ccu_valid_i,
    input ccu_out_t                 ccu_i,
    input logic                     hold_i,
    input logic                     lane_replay_i,
    input timer_result_t            timer_i,
    input run_state_e               rs_state_i,
    input logic                     cmd_ready_i
);

  logic first_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end
  assign rst_n = !first_q;

  // STAGE INPUTS
  // The lane registers one-hot selects that never point at the op itself. The verdict at
  // publish is the one the modify stage gave, which writes nothing and reports no path failure
  // or recovery for a reject, and the side band carries it unchanged.
  always_comb begin
    if (rst_n) begin
      SelectOneHot_M : assume ((m1_flow_sel_i & (m1_flow_sel_i - 1'b1)) == '0 &&
                               (m1_path_sel_i & (m1_path_sel_i - 1'b1)) == '0 &&
                               (m2_path_sel_i & (m2_path_sel_i - 1'b1)) == '0);
      SelectPast_M : assume (!m1_flow_sel_i[0] && !m1_path_sel_i[0] && m2_path_sel_i[1:0] == '0);
      VerdictFromModify_M : assume (pub_verdict_i.accept ||
                                    !(pub_verdict_i.write_flow || pub_verdict_i.write_path ||
                                      pub_verdict_i.failed || pub_verdict_i.recovered));
    end
  end

  // The lane sets the own bit of a select when no older op holds the row, in every copy.
  // Without Forward every op takes its own image. Its rows are free, so the merged rows still
  // take any value, and the forward network drops out of the model.
  logic [Paths:0][Positions-1:0] m1_flow_copies;
  logic [Positions-1:0] m1_path_pick, m2_path_pick, m2_path_own;

  assign m1_path_pick = Forward ? m1_path_sel_i : '0;
  assign m2_path_pick = Forward ? m2_path_sel_i : '0;

  always_comb begin
    for (int unsigned g = 0; g <= Paths; g++) begin
      m1_flow_copies[g] = Forward ? (m1_flow_sel_i | Positions'(m1_flow_sel_i == '0)) :
                                    Positions'(1);
    end
  end
  assign m2_path_own = m2_path_pick | ((m2_path_pick == '0) ? Positions'(2) : '0);

  // UNITS
  flow_row_t m1_flow;
  path_row_t m1_path;
  verdict_t m1_verdict, m2_verdict;
  image_t m2_img, img;
  ccu_kind_e m2_kind;
  logic m2_ecn_seen, flow_write, path_write, pf_we, atn_valid, cmd_push, cmd_valid;
  logic [Paths-1:0] pp_we;
  logic [FlowSlotWidth-1:0] pf_addr, pp_addr, rs_slot, atn_slot;
  param_flow_t pf_wdata;
  param_path_t pp_wdata[Paths];
  logic [NumCounters-1:0] cnt_inc;
  logic [2:0] cmd_queued;
  cmd_pass_t cmd;
  logic [15:0] nack_bytes;
  logic [PosWidth-1:0] timeout_bytes;
  logic note_valid, res_valid;
  note_t note;
  logic [FlowSlotWidth-1:0] res_slot;
  logic [TsWidth-1:0] res_time;
  timer_result_t res;

  atr_ctx_modify #(
      .Paths    (Paths),
      .PathEn   (PathEn),
      .Positions(Positions)
  ) u_modify (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .stall_i      (stall_i),
      .seq_ahead_i  (seq_ahead_i),
      .source_i     (source_i),
      .ma_i         (ma_i),
      .ma_img_i     (ma_img_i),
      .ma_granted_i (ma_granted_i),
      .ma_start_i   (ma_start_i),
      .ma_profile_i (ma_profile_i),
      .m1_flow_sel_i(m1_flow_copies),
      .m1_path_sel_i(m1_path_pick),
      .m1_flow_o    (m1_flow),
      .m1_path_o    (m1_path),
      .m1_verdict_o (m1_verdict),
      .mb_i         (mb_i),
      .mb_img_i     (mb_img_i),
      .mb_verdict_i (mb_verdict_i),
      .mb_profile_i (mb_profile_i),
      .m2_path_sel_i(m2_path_own),
      .m2_img_o     (m2_img),
      .m2_verdict_o (m2_verdict),
      .m2_kind_o    (m2_kind),
      .m2_ecn_seen_o(m2_ecn_seen)
  );

  atr_ctx_publish #(
      .Flows     (Flows),
      .Paths     (Paths),
      .PathEn    (PathEn),
      .SweepWidth(SweepWidth)
  ) u_publish (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .init_i       (init_i),
      .sweep_i      (sweep_i),
      .pub_i        (pub_i),
      .pub_img_i    (pub_img_i),
      .pub_verdict_i(pub_verdict_i),
      .pub_kind_i   (pub_kind_i),
      .ccu_valid_i  (ccu_valid_i),
      .ccu_i        (ccu_i),
      .hold_i       (hold_i),
      .lane_replay_i(lane_replay_i),
      .img_o        (img),
      .flow_write_o (flow_write),
      .path_write_o (path_write),
      .pf_we_o      (pf_we),
      .pf_addr_o    (pf_addr),
      .pf_wdata_o   (pf_wdata),
      .pp_we_o      (pp_we),
      .pp_addr_o    (pp_addr),
      .pp_wdata_o   (pp_wdata),
      .rs_slot_o    (rs_slot),
      .rs_state_i   (rs_state_i),
      .atn_valid_o  (atn_valid),
      .atn_slot_o   (atn_slot),
      .cnt_inc_o    (cnt_inc),
      .nack_bytes_o (nack_bytes),
      .timeout_bytes_o(timeout_bytes),
      .note_valid_o (note_valid),
      .note_o       (note),
      .timer_i      (timer_i),
      .res_valid_o  (res_valid),
      .res_slot_o   (res_slot),
      .res_time_o   (res_time),
      .res_o        (res),
      .cmd_push_o   (cmd_push),
      .cmd_queued_o (cmd_queued),
      .cmd_valid_o  (cmd_valid),
      .cmd_ready_i  (cmd_ready_i),
      .cmd_o        (cmd)
  );

endmodule
