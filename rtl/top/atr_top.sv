// Top level of the Atria-CC congestion-control and pacing engine.
`include "atr_assert.svh"

module atr_top
  import atr_pkg::*;
  import atr_host_pkg::*;
#(
    parameter int unsigned Flows = 4096,
    parameter int unsigned FlowSpaceLog2 = 12,
    parameter int unsigned Paths = 1,
    parameter int unsigned FineSlots = 1024,
    parameter int unsigned CoarseSlots = 1024,
    parameter bit SpillEn = 1'b0,
    parameter bit PathEn = 1'b0,
    parameter bit TelEn = 1'b0
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic [63:0] time_ns_i,
    output logic        irq_o,

    // AXI4-Lite slave
    input  logic                     s_axil_awvalid_i,
    output logic                     s_axil_awready_o,
    input  logic [AxilAddrWidth-1:0] s_axil_awaddr_i,
    input  logic [              2:0] s_axil_awprot_i,
    input  logic                     s_axil_wvalid_i,
    output logic                     s_axil_wready_o,
    input  logic [AxilDataWidth-1:0] s_axil_wdata_i,
    input  logic [              3:0] s_axil_wstrb_i,
    output logic                     s_axil_bvalid_o,
    input  logic                     s_axil_bready_i,
    output logic [              1:0] s_axil_bresp_o,
    input  logic                     s_axil_arvalid_i,
    output logic                     s_axil_arready_o,
    input  logic [AxilAddrWidth-1:0] s_axil_araddr_i,
    input  logic [              2:0] s_axil_arprot_i,
    output logic                     s_axil_rvalid_o,
    input  logic                     s_axil_rready_i,
    output logic [AxilDataWidth-1:0] s_axil_rdata_o,
    output logic [              1:0] s_axil_rresp_o,

    // feedback, doorbells, grants
    input  logic         s_fb_tvalid_i,
    output logic         s_fb_tready_o,
    input  logic [127:0] s_fb_tdata_i,
    input  logic         s_db_tvalid_i,
    output logic         s_db_tready_o,
    input  logic [ 63:0] s_db_tdata_i,
    output logic         m_gnt_tvalid_o,
    input  logic         m_gnt_tready_i,
    output logic [ 63:0] m_gnt_tdata_o,

    // AXI4 master to host memory
    output logic                      m_axi_awvalid_o,
    input  logic                      m_axi_awready_i,
    output logic [    AxiIdWidth-1:0] m_axi_awid_o,
    output logic [  AxiAddrWidth-1:0] m_axi_awaddr_o,
    output logic [               7:0] m_axi_awlen_o,
    output logic [               2:0] m_axi_awsize_o,
    output logic [               1:0] m_axi_awburst_o,
    output logic                      m_axi_wvalid_o,
    input  logic                      m_axi_wready_i,
    output logic [  AxiDataWidth-1:0] m_axi_wdata_o,
    output logic [AxiDataWidth/8-1:0] m_axi_wstrb_o,
    output logic                      m_axi_wlast_o,
    input  logic                      m_axi_bvalid_i,
    output logic                      m_axi_bready_o,
    input  logic [    AxiIdWidth-1:0] m_axi_bid_i,
    input  logic [               1:0] m_axi_bresp_i,
    output logic                      m_axi_arvalid_o,
    input  logic                      m_axi_arready_i,
    output logic [    AxiIdWidth-1:0] m_axi_arid_o,
    output logic [  AxiAddrWidth-1:0] m_axi_araddr_o,
    output logic [               7:0] m_axi_arlen_o,
    output logic [               2:0] m_axi_arsize_o,
    output logic [               1:0] m_axi_arburst_o,
    input  logic                      m_axi_rvalid_i,
    output logic                      m_axi_rready_o,
    input  logic [    AxiIdWidth-1:0] m_axi_rid_i,
    input  logic [  AxiDataWidth-1:0] m_axi_rdata_i,
    input  logic [               1:0] m_axi_rresp_i,
    input  logic                      m_axi_rlast_i
);

  localparam int unsigned FlowSlotWidth = $clog2(Flows);
  localparam int unsigned ParamFlowWidth = $bits(param_flow_t);
  localparam int unsigned ParamPathWidth = $bits(param_path_t);
  localparam int unsigned GrantedWidth = $bits(granted_t);

  // RESET
  logic rst_n;

  atr_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // CYCLE COUNT
  logic [CycleWidth-1:0] now_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      now_q <= '0;
    end else begin
      now_q <= now_q + 1'b1;
    end
  end

  // UNIT WIRING
  profile_t profile[NumProfiles];
  config_t config_value;
  logic init_done;
  logic ctx_init_done;
  logic db_init_done;
  logic sched_init_done;
  logic wheel_init_done;

  logic csr_cmd_valid;
  logic csr_cmd_ready;
  cmd_t csr_cmd;
  logic ctx_cmd_valid;
  logic ctx_cmd_ready;
  cmd_pass_t ctx_cmd;
  logic ctx_cmd_evict;
  logic db_cmd_valid;
  logic db_cmd_ready;
  cmd_pass_t db_cmd;
  atr_sched_pkg::spill_op_t db_cmd_spill;

  logic cpl_valid;
  logic cpl_ready;
  cpl_t cpl;
  logic lane_cmd_valid;
  logic lane_cmd_ready;
  cmd_t lane_cmd;
  logic lane_cmd_bad_profile;
  logic lane_cpl_valid;
  logic lane_cpl_ready;
  cpl_t lane_cpl;

  // SPILL OPS
  logic spill_init_done;
  logic ctx_ing_valid;
  logic ctx_ing_ready;
  atr_spill_pkg::spill_event_t ctx_ing;
  logic ctx_lane_valid;
  logic ctx_lane_ready;
  atr_spill_pkg::spill_ev_out_t ctx_lane;
  logic ctx_evict_valid;
  logic ctx_evict_ready;
  atr_spill_pkg::spill_evict_t ctx_evict;
  logic ctx_beat_valid;
  logic ctx_beat_ready;
  atr_spill_pkg::spill_evict_beat_t ctx_beat;
  logic ctx_install_valid;
  logic ctx_install_ready;
  atr_spill_pkg::spill_install_beat_t ctx_install;
  logic ctx_install_done;
  logic sched_install_done;
  logic db_evict_valid;
  logic db_evict_ready;
  logic [FlowIdWidth-1:0] db_evict_flow;
  logic [atr_sched_pkg::EvictEntryWidth-1:0] db_evict_entry;
  logic db_install_valid;
  logic db_install_ready;
  atr_sched_pkg::db_install_t db_install;
  logic sched_beat_valid;
  logic sched_beat_ready;
  atr_spill_pkg::spill_evict_beat_t sched_beat;
  logic sched_install_valid;
  logic sched_install_ready;
  atr_spill_pkg::spill_install_beat_t sched_install;
  logic db_in_valid;
  logic db_in_ready;
  db_desc_t db_in;
  logic db_in_not_live;
  logic [1:0] sched_atn_valid;
  logic [FlowSlotWidth-1:0] sched_atn_slot[2];
  logic [NumCounters-1:0] spill_cnt_inc;
  logic spill_ev_decided;
  logic spill_db_decided;
  logic spill_irq_error;
  logic spill_write_hit;
  logic spill_read_hit;
  logic [AxilDataWidth-1:0] spill_rdata;
  logic spill_note_valid;
  logic spill_note_ready;
  note_t spill_note;

  logic pf_we;
  logic [FlowSlotWidth-1:0] pf_addr;
  param_flow_t pf_wdata;
  logic pf_re;
  logic [FlowSlotWidth-1:0] pf_raddr;
  param_flow_t pf_rdata;
  logic [Paths-1:0] pp_we;
  logic [FlowSlotWidth-1:0] pp_addr;
  param_path_t pp_wdata[Paths];
  logic pp_re;
  logic [FlowSlotWidth-1:0] pp_raddr;
  param_path_t pp_rdata[Paths];
  logic [Paths-1:0] gr_we;
  logic [FlowSlotWidth-1:0] gr_waddr;
  granted_t gr_wdata[Paths];
  logic gr_re;
  logic [FlowSlotWidth-1:0] gr_raddr;
  granted_t gr_rdata[Paths];
  logic dc_we;
  logic [FlowSlotWidth-1:0] dc_waddr;
  logic [PosWidth-1:0] dc_wdata;
  logic dc_re;
  logic [FlowSlotWidth-1:0] dc_raddr;
  logic [PosWidth-1:0] dc_rdata;

  logic [FlowSlotWidth-1:0] rs_slot[2];
  run_state_e rs_state[2];
  logic [1:0] atn_valid;
  logic [FlowSlotWidth-1:0] atn_slot[2];

  logic whl_ins_valid;
  logic whl_ins_ready;
  logic [FlowSlotWidth-1:0] whl_ins_slot;
  logic [CycleWidth-1:0] whl_ins_due;
  logic [ClassWidth-1:0] whl_ins_class;
  logic whl_ins_resched;
  logic [NumClasses-1:0] whl_ready;
  logic whl_pop_req;
  logic [ClassWidth-1:0] whl_pop_class;
  logic whl_pop_valid;
  logic whl_pop_live;
  logic [FlowSlotWidth-1:0] whl_pop_slot;
  logic [CycleWidth-1:0] whl_pop_due;
  logic whl_resched_refused;

  logic [NumCounters-1:0] ctx_cnt_inc;
  logic [15:0] ctx_nack_bytes;
  logic [PosWidth-1:0] ctx_timeout_bytes;

  logic tmr_valid;
  logic tmr_ready;
  logic tmr_check;
  logic tmr_late;
  logic [FlowSlotWidth-1:0] tmr_slot;
  logic [PathWidth-1:0] tmr_path;
  logic tmr_res_valid;
  logic [FlowSlotWidth-1:0] tmr_res_slot;
  logic [TsWidth-1:0] tmr_res_time;
  atr_ctx_pkg::timer_result_t tmr_res;

  logic [NumCounters-1:0] db_cnt_inc;
  logic [NumCounters-1:0] sched_cnt_inc;
  logic [NumCounters-1:0] evt_cnt_inc;
  logic sched_arm_valid;
  logic [FlowSlotWidth-1:0] sched_arm_slot;
  logic [TsWidth-1:0] sched_arm_time;
  logic [NumCounters-1:0] cnt_inc;
  logic [BudgetWidth-1:0] grant_bytes;

  logic fb_tready;
  logic db_tready;
  logic gnt_tvalid;

  logic ctx_note_valid;
  note_t ctx_note;
  logic ctx_tap_event;
  logic ctx_tap_valid;
  tel_tap_t ctx_tap;
  logic tel_write_hit;
  logic tel_read_hit;
  logic [AxilDataWidth-1:0] tel_rdata;
  logic tel_trace_valid;
  note_t tel_trace;
  logic tel_trace_drop;
  logic note_valid;
  note_t note;
  logic ext_write;
  logic [AxilAddrWidth-1:0] ext_write_addr;
  logic [AxilDataWidth-1:0] ext_wdata;
  logic [AxilAddrWidth-1:0] ext_read_addr;
  logic ext_write_hit;
  logic ext_read_hit;
  logic [AxilDataWidth-1:0] ext_rdata;
  logic evt_write_hit;
  logic evt_read_hit;
  logic [AxilDataWidth-1:0] evt_rdata;
  logic evt_irq_ring;
  logic evt_irq_error;
  logic [4:0] irq_set;

  assign init_done = ctx_init_done && db_init_done && sched_init_done && wheel_init_done &&
      spill_init_done;

  // counters of different units never share an index
  always_comb begin
    cnt_inc = ctx_cnt_inc | db_cnt_inc | sched_cnt_inc | evt_cnt_inc | spill_cnt_inc;
    cnt_inc[CntReschedRefused] = whl_resched_refused;
    cnt_inc[CntCommands] = cpl_valid && cpl_ready;
    cnt_inc[CntTraceDropped] = TelEn ? tel_trace_drop : evt_cnt_inc[CntTraceDropped];
  end

  always_comb begin
    irq_set               = '0;
    irq_set[IrqRing]      = evt_irq_ring;
    irq_set[IrqRingError] = evt_irq_error;
    irq_set[IrqHostError] = spill_irq_error;
  end

  // STREAM GATING
  // Each unit already holds its ready or valid low until its own sweep ends. Gating
  // on the common flag as well keeps every port closed until the whole engine is ready.
  assign s_fb_tready_o  = fb_tready && init_done;
  assign s_db_tready_o  = db_in_ready && init_done;
  assign m_gnt_tvalid_o = gnt_tvalid && init_done;

  // REGISTERS AND COMMANDS
  atr_csr #(
      .Flows        (Flows),
      .FlowSpaceLog2(FlowSpaceLog2),
      .Paths        (Paths),
      .SpillEn      (SpillEn),
      .PathEn       (PathEn),
      .TelEn        (TelEn)
  ) u_csr (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .s_axil_awvalid_i(s_axil_awvalid_i),
      .s_axil_awready_o(s_axil_awready_o),
      .s_axil_awaddr_i (s_axil_awaddr_i),
      .s_axil_awprot_i (s_axil_awprot_i),
      .s_axil_wvalid_i (s_axil_wvalid_i),
      .s_axil_wready_o (s_axil_wready_o),
      .s_axil_wdata_i  (s_axil_wdata_i),
      .s_axil_wstrb_i  (s_axil_wstrb_i),
      .s_axil_bvalid_o (s_axil_bvalid_o),
      .s_axil_bready_i (s_axil_bready_i),
      .s_axil_bresp_o  (s_axil_bresp_o),
      .s_axil_arvalid_i(s_axil_arvalid_i),
      .s_axil_arready_o(s_axil_arready_o),
      .s_axil_araddr_i (s_axil_araddr_i),
      .s_axil_arprot_i (s_axil_arprot_i),
      .s_axil_rvalid_o (s_axil_rvalid_o),
      .s_axil_rready_i (s_axil_rready_i),
      .s_axil_rdata_o  (s_axil_rdata_o),
      .s_axil_rresp_o  (s_axil_rresp_o),
      .init_done_i     (init_done),
      .profile_o       (profile),
      .config_o        (config_value),
      .cmd_valid_o     (csr_cmd_valid),
      .cmd_ready_i     (csr_cmd_ready),
      .cmd_o           (csr_cmd),
      .fb_beat_i       (s_fb_tvalid_i && s_fb_tready_o),
      .fb_decided_i    (spill_ev_decided),
      .db_beat_i       (s_db_tvalid_i && s_db_tready_o),
      .db_decided_i    (spill_db_decided),
      .cpl_valid_i     (cpl_valid),
      .cpl_ready_o     (cpl_ready),
      .cpl_i           (cpl),
      .cnt_inc_i       (cnt_inc),
      .grant_bytes_i   (grant_bytes),
      .nack_bytes_i    (ctx_nack_bytes),
      .timeout_bytes_i (ctx_timeout_bytes),
      .irq_set_i       (irq_set),
      .irq_o           (irq_o),
      .ext_write_o     (ext_write),
      .ext_write_addr_o(ext_write_addr),
      .ext_wdata_o     (ext_wdata),
      .ext_write_hit_i (ext_write_hit),
      .ext_read_addr_o (ext_read_addr),
      .ext_read_hit_i  (ext_read_hit),
      .ext_rdata_i     (ext_rdata)
  );

  // EVENT LANE
  atr_ctx #(
      .Flows        (Flows),
      .FlowSpaceLog2(FlowSpaceLog2),
      .Paths        (Paths),
      .PathEn       (PathEn),
      .SpillEn      (SpillEn)
  ) u_ctx (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .time_ns_i         (time_ns_i),
      .s_fb_tvalid_i     (s_fb_tvalid_i && init_done),
      .s_fb_tready_o     (fb_tready),
      .s_fb_tdata_i      (fb_desc_t'(s_fb_tdata_i)),
      .ing_valid_o       (ctx_ing_valid),
      .ing_ready_i       (ctx_ing_ready),
      .ing_o             (ctx_ing),
      .lane_valid_i      (ctx_lane_valid),
      .lane_ready_o      (ctx_lane_ready),
      .lane_i            (ctx_lane),
      .evict_valid_i     (ctx_evict_valid),
      .evict_ready_o     (ctx_evict_ready),
      .evict_i           (ctx_evict),
      .evict_beat_valid_o(ctx_beat_valid),
      .evict_beat_ready_i(ctx_beat_ready),
      .evict_beat_o      (ctx_beat),
      .install_valid_i   (ctx_install_valid),
      .install_ready_o   (ctx_install_ready),
      .install_i         (ctx_install),
      .install_done_o    (ctx_install_done),
      .grant_installed_i (sched_install_done),
      .cmd_valid_i       (lane_cmd_valid),
      .cmd_ready_o       (lane_cmd_ready),
      .cmd_i             (lane_cmd),
      .cmd_bad_profile_i (lane_cmd_bad_profile),
      .cmd_valid_o       (ctx_cmd_valid),
      .cmd_ready_i       (ctx_cmd_ready),
      .cmd_o             (ctx_cmd),
      .cmd_evict_o       (ctx_cmd_evict),
      .tmr_valid_i       (tmr_valid),
      .tmr_ready_o       (tmr_ready),
      .tmr_check_i       (tmr_check),
      .tmr_late_i        (tmr_late),
      .tmr_slot_i        (tmr_slot),
      .tmr_path_i        (tmr_path),
      .res_valid_o       (tmr_res_valid),
      .res_slot_o        (tmr_res_slot),
      .res_time_o        (tmr_res_time),
      .res_o             (tmr_res),
      .profile_i         (profile),
      .config_i          (config_value),
      .pf_we_o           (pf_we),
      .pf_addr_o         (pf_addr),
      .pf_wdata_o        (pf_wdata),
      .pp_we_o           (pp_we),
      .pp_addr_o         (pp_addr),
      .pp_wdata_o        (pp_wdata),
      .gr_re_o           (gr_re),
      .gr_addr_o         (gr_raddr),
      .gr_rdata_i        (gr_rdata),
      .rs_slot_o         (rs_slot[0]),
      .rs_state_i        (rs_state[0]),
      .atn_valid_o       (atn_valid[0]),
      .atn_slot_o        (atn_slot[0]),
      .cnt_inc_o         (ctx_cnt_inc),
      .nack_bytes_o      (ctx_nack_bytes),
      .timeout_bytes_o   (ctx_timeout_bytes),
      .note_valid_o      (ctx_note_valid),
      .note_o            (ctx_note),
      .tap_event_o       (ctx_tap_event),
      .tap_valid_o       (ctx_tap_valid),
      .tap_o             (ctx_tap),
      .init_done_o       (ctx_init_done)
  );

  // FLOW TIMERS
  atr_rto #(
      .Flows(Flows),
      .Paths(Paths)
  ) u_rto (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .enable_i   (ctx_init_done),
      .t32_i      (time_ns_i[TsWidth-1:0]),
      .profile_i  (profile),
      .arm_valid_i(sched_arm_valid),
      .arm_slot_i (sched_arm_slot),
      .arm_time_i (sched_arm_time),
      .op_valid_o (tmr_valid),
      .op_ready_i (tmr_ready),
      .op_check_o (tmr_check),
      .op_slot_o  (tmr_slot),
      .op_path_o  (tmr_path),
      .op_late_o  (tmr_late),
      .res_valid_i(tmr_res_valid),
      .res_slot_i (tmr_res_slot),
      .res_armed_i(tmr_res.armed),
      .res_time_i (tmr_res_time),
      .res_rel_i  (tmr_res.rel),
      .res_due_i  (tmr_res.due[Paths-1:0])
  );

  // DOORBELL PATH
  atr_db #(
      .Flows        (Flows),
      .FlowSpaceLog2(FlowSpaceLog2)
  ) u_db (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .s_db_tvalid_i  (db_in_valid),
      .s_db_tready_o  (db_tready),
      .s_db_tdata_i   (db_in),
      .s_db_not_live_i(db_in_not_live),
      .cmd_valid_i    (ctx_cmd_valid),
      .cmd_ready_o    (ctx_cmd_ready),
      .cmd_i          (ctx_cmd),
      .cmd_evict_i    (ctx_cmd_evict),
      .cmd_valid_o    (db_cmd_valid),
      .cmd_ready_i    (db_cmd_ready),
      .cmd_o          (db_cmd),
      .cmd_spill_o    (db_cmd_spill),
      .evict_valid_i  (db_evict_valid),
      .evict_ready_o  (db_evict_ready),
      .evict_flow_i   (db_evict_flow),
      .evict_entry_i  (db_evict_entry),
      .install_valid_i(db_install_valid),
      .install_ready_o(db_install_ready),
      .install_i      (db_install),
      .dc_we_o        (dc_we),
      .dc_addr_o      (dc_waddr),
      .dc_wdata_o     (dc_wdata),
      .rs_slot_o      (rs_slot[1]),
      .rs_state_i     (rs_state[1]),
      .atn_valid_o    (atn_valid[1]),
      .atn_slot_o     (atn_slot[1]),
      .cnt_inc_o      (db_cnt_inc),
      .init_done_o    (db_init_done)
  );

  // GRANT LANE
  atr_sched #(
      .Flows (Flows),
      .Paths (Paths),
      .PathEn(PathEn)
  ) u_sched (
      .clk_i                (clk_i),
      .rst_ni               (rst_n),
      .time_ns_i            (time_ns_i),
      .now_i                (now_q),
      .m_gnt_tvalid_o       (gnt_tvalid),
      .m_gnt_tready_i       (m_gnt_tready_i && init_done),
      .m_gnt_tdata_o        (m_gnt_tdata_o),
      .cmd_valid_i          (db_cmd_valid),
      .cmd_ready_o          (db_cmd_ready),
      .cmd_i                (db_cmd),
      .cmd_spill_i          (db_cmd_spill),
      .cpl_valid_o          (lane_cpl_valid),
      .cpl_ready_i          (lane_cpl_ready),
      .cpl_o                (lane_cpl),
      .profile_i            (profile),
      .config_i             (config_value),
      .pf_re_o              (pf_re),
      .pf_addr_o            (pf_raddr),
      .pf_rdata_i           (pf_rdata),
      .pf_we_i              (pf_we),
      .pf_waddr_i           (pf_addr),
      .pp_re_o              (pp_re),
      .pp_addr_o            (pp_raddr),
      .pp_rdata_i           (pp_rdata),
      .dc_re_o              (dc_re),
      .dc_addr_o            (dc_raddr),
      .dc_rdata_i           (dc_rdata),
      .gr_we_o              (gr_we),
      .gr_addr_o            (gr_waddr),
      .gr_wdata_o           (gr_wdata),
      .rs_slot_i            (rs_slot),
      .rs_state_o           (rs_state),
      .atn_valid_i          (sched_atn_valid),
      .atn_slot_i           (sched_atn_slot),
      .whl_ins_valid_o      (whl_ins_valid),
      .whl_ins_ready_i      (whl_ins_ready),
      .whl_ins_slot_o       (whl_ins_slot),
      .whl_ins_due_o        (whl_ins_due),
      .whl_ins_class_o      (whl_ins_class),
      .whl_ins_resched_o    (whl_ins_resched),
      .whl_ready_i          (whl_ready),
      .whl_pop_valid_o      (whl_pop_req),
      .whl_pop_class_o      (whl_pop_class),
      .whl_pop_valid_i      (whl_pop_valid),
      .whl_pop_live_i       (whl_pop_live),
      .whl_pop_slot_i       (whl_pop_slot),
      .whl_pop_due_i        (whl_pop_due),
      .whl_resched_refused_i(whl_resched_refused),
      .cnt_inc_o            (sched_cnt_inc),
      .grant_bytes_o        (grant_bytes),
      .arm_valid_o          (sched_arm_valid),
      .arm_slot_o           (sched_arm_slot),
      .arm_time_o           (sched_arm_time),
      .evict_beat_valid_o   (sched_beat_valid),
      .evict_beat_ready_i   (sched_beat_ready),
      .evict_beat_o         (sched_beat),
      .install_valid_i      (sched_install_valid),
      .install_ready_o      (sched_install_ready),
      .install_i            (sched_install),
      .event_installed_i    (ctx_install_done),
      .install_done_o       (sched_install_done),
      .init_done_o          (sched_init_done)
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

  // PUBLISHED TABLES
  // The tables read by the grant lane are write-first. Their writers set attention from the
  // run state seen in the write cycle, and a grant-lane read in that cycle must not miss the
  // write.
  atr_sram_1r1w #(
      .DEPTH(Flows),
      .WIDTH(ParamFlowWidth),
      .WRITE_FIRST(1'b1)
  ) u_param_flow (
      .clk_i  (clk_i),
      .re_i   (pf_re),
      .raddr_i(pf_raddr),
      .rdata_o(pf_rdata),
      .we_i   (pf_we),
      .waddr_i(pf_addr),
      .wdata_i(pf_wdata)
  );

  for (genvar p = 0; p < Paths; p++) begin : gen_path_tables
    atr_sram_1r1w #(
        .DEPTH(Flows),
        .WIDTH(ParamPathWidth),
        .WRITE_FIRST(1'b1)
    ) u_param_path (
        .clk_i  (clk_i),
        .re_i   (pp_re),
        .raddr_i(pp_raddr),
        .rdata_o(pp_rdata[p]),
        .we_i   (pp_we[p]),
        .waddr_i(pp_addr),
        .wdata_i(pp_wdata[p])
    );

    atr_sram_1r1w #(
        .DEPTH(Flows),
        .WIDTH(GrantedWidth)
    ) u_granted (
        .clk_i  (clk_i),
        .re_i   (gr_re),
        .raddr_i(gr_raddr),
        .rdata_o(gr_rdata[p]),
        .we_i   (gr_we[p]),
        .waddr_i(gr_waddr),
        .wdata_i(gr_wdata[p])
    );
  end

  atr_sram_1r1w #(
      .DEPTH(Flows),
      .WIDTH(PosWidth),
      .WRITE_FIRST(1'b1)
  ) u_doorbell_count (
      .clk_i  (clk_i),
      .re_i   (dc_re),
      .raddr_i(dc_raddr),
      .rdata_o(dc_rdata),
      .we_i   (dc_we),
      .waddr_i(dc_waddr),
      .wdata_i(dc_wdata)
  );

  // TELEMETRY
  if (TelEn) begin : gen_tel
    atr_tel u_tel (
        .clk_i           (clk_i),
        .rst_ni          (rst_n),
        .beat_i          (s_fb_tvalid_i && s_fb_tready_o),
        .event_i         (ctx_tap_event),
        .tap_valid_i     (ctx_tap_valid),
        .tap_i           (ctx_tap),
        .reg_write_i     (ext_write),
        .reg_write_addr_i(ext_write_addr),
        .reg_wdata_i     (ext_wdata),
        .reg_write_hit_o (tel_write_hit),
        .reg_read_addr_i (ext_read_addr),
        .reg_read_hit_o  (tel_read_hit),
        .reg_rdata_o     (tel_rdata),
        .trace_valid_o   (tel_trace_valid),
        .trace_ready_i   (!ctx_note_valid && !spill_note_valid),
        .trace_o         (tel_trace),
        .ring_drop_i     (evt_cnt_inc[CntTraceDropped]),
        .trace_drop_o    (tel_trace_drop)
    );
  end else begin : gen_no_tel
    assign tel_write_hit   = 1'b0;
    assign tel_read_hit    = 1'b0;
    assign tel_rdata       = '0;
    assign tel_trace_valid = 1'b0;
    assign tel_trace       = '0;
    assign tel_trace_drop  = 1'b0;

    logic unused_tap;
    assign unused_tap = ^{ctx_tap_event, ctx_tap_valid, ctx_tap};
  end

  // NOTIFICATIONS AND REGISTER HOOK
  // The lane's notifications cannot wait. A flow-failed record takes the port in a cycle without
  // one, and a trace record in a cycle without either.
  assign spill_note_ready = !ctx_note_valid;
  assign note_valid       = ctx_note_valid || spill_note_valid || tel_trace_valid;

  always_comb begin
    if (ctx_note_valid) begin
      note = ctx_note;
    end else if (spill_note_valid) begin
      note = spill_note;
    end else begin
      note = tel_trace;
    end
  end

  assign ext_write_hit = evt_write_hit || tel_write_hit || spill_write_hit;
  assign ext_read_hit  = evt_read_hit || tel_read_hit || spill_read_hit;

  always_comb begin
    if (evt_read_hit) begin
      ext_rdata = evt_rdata;
    end else if (spill_read_hit) begin
      ext_rdata = spill_rdata;
    end else begin
      ext_rdata = tel_rdata;
    end
  end

  logic        [WriteSources-1:0] hm_wr_req_valid;
  logic        [WriteSources-1:0] hm_wr_req_ready;
  host_req_t                      hm_wr_req        [WriteSources];
  logic        [WriteSources-1:0] hm_wr_data_valid;
  logic        [WriteSources-1:0] hm_wr_data_ready;
  host_wbeat_t                    hm_wr_data       [WriteSources];
  logic        [WriteSources-1:0] hm_wr_resp_valid;
  logic        [WriteSources-1:0] hm_wr_resp_ready;
  logic        [AxiRespWidth-1:0] hm_wr_resp;
  logic                           hm_rd_req_valid;
  logic                           hm_rd_req_ready;
  host_req_t                      hm_rd_req;
  logic                           hm_rd_data_valid;
  logic                           hm_rd_data_ready;
  host_rbeat_t                    hm_rd_data;

  atr_evt #(
      .Flows(Flows)
  ) u_evt (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .time_ns_i       (time_ns_i),
      .init_done_i     (init_done),
      .note_valid_i    (note_valid),
      .note_i          (note),
      .reg_write_i     (ext_write),
      .reg_write_addr_i(ext_write_addr),
      .reg_wdata_i     (ext_wdata),
      .reg_write_hit_o (evt_write_hit),
      .reg_read_addr_i (ext_read_addr),
      .reg_read_hit_o  (evt_read_hit),
      .reg_rdata_o     (evt_rdata),
      .req_valid_o     (hm_wr_req_valid[SourceRing]),
      .req_ready_i     (hm_wr_req_ready[SourceRing]),
      .req_o           (hm_wr_req[SourceRing]),
      .data_valid_o    (hm_wr_data_valid[SourceRing]),
      .data_ready_i    (hm_wr_data_ready[SourceRing]),
      .data_o          (hm_wr_data[SourceRing]),
      .resp_valid_i    (hm_wr_resp_valid[SourceRing]),
      .resp_ready_o    (hm_wr_resp_ready[SourceRing]),
      .resp_i          (hm_wr_resp),
      .irq_ring_o      (evt_irq_ring),
      .irq_error_o     (evt_irq_error),
      .cnt_inc_o       (evt_cnt_inc)
  );

  // SPILL UNIT
  if (SpillEn) begin : gen_spill
    atr_spill_pkg::spill_db_out_t                           spill_db_out;
    atr_spill_pkg::spill_cmd_t                              spill_cmd;
    atr_spill_pkg::spill_cmd_e                              spill_verdict;
    logic                                                   spill_cmd_valid;
    logic                                                   spill_cmd_ready;
    logic                                                   spill_cmd_cpl;
    logic                                                   spill_evict_valid;
    logic                                                   spill_evict_ready;
    atr_spill_pkg::spill_evict_t                            spill_evict;
    logic                                                   spill_beat_valid;
    atr_spill_pkg::spill_evict_beat_t                       spill_beat;
    logic                                                   spill_install_valid;
    logic                                                   spill_install_ready;
    atr_spill_pkg::spill_install_beat_t                     spill_install;
    logic                                                   spill_attn_valid;
    logic                               [FlowSlotWidth-1:0] spill_attn_slot;
    logic                               [  NumProfiles-1:0] profile_valid;

    always_comb begin
      for (int unsigned i = 0; i < NumProfiles; i++) begin
        profile_valid[i] = profile[i].valid;
      end
    end

    atr_spill u_spill (
        .clk_i             (clk_i),
        .rst_ni            (rst_n),
        .init_done_o       (spill_init_done),
        .ev_valid_i        (ctx_ing_valid),
        .ev_ready_o        (ctx_ing_ready),
        .ev_i              (ctx_ing),
        .ev_out_valid_o    (ctx_lane_valid),
        .ev_out_ready_i    (ctx_lane_ready),
        .ev_out_o          (ctx_lane),
        .db_valid_i        (s_db_tvalid_i && init_done),
        .db_ready_o        (db_in_ready),
        .db_i              (db_desc_t'(s_db_tdata_i)),
        .db_out_valid_o    (db_in_valid),
        .db_out_ready_i    (db_tready),
        .db_out_o          (spill_db_out),
        .cmd_valid_i       (spill_cmd_valid),
        .cmd_ready_o       (spill_cmd_ready),
        .cmd_i             (spill_cmd),
        .cmd_verdict_o     (spill_verdict),
        .cmd_cpl_i         (spill_cmd_cpl),
        .ev_decided_o      (spill_ev_decided),
        .db_decided_o      (spill_db_decided),
        .evict_valid_o     (spill_evict_valid),
        .evict_ready_i     (spill_evict_ready),
        .evict_o           (spill_evict),
        .evict_beat_valid_i(spill_beat_valid),
        .evict_beat_i      (spill_beat),
        .install_valid_o   (spill_install_valid),
        .install_ready_i   (spill_install_ready),
        .install_o         (spill_install),
        .attn_valid_o      (spill_attn_valid),
        .attn_slot_o       (spill_attn_slot),
        .rd_req_valid_o    (hm_rd_req_valid),
        .rd_req_ready_i    (hm_rd_req_ready),
        .rd_req_o          (hm_rd_req),
        .rd_data_valid_i   (hm_rd_data_valid),
        .rd_data_ready_o   (hm_rd_data_ready),
        .rd_data_i         (hm_rd_data),
        .wr_req_valid_o    (hm_wr_req_valid[SourceSpillWrite]),
        .wr_req_ready_i    (hm_wr_req_ready[SourceSpillWrite]),
        .wr_req_o          (hm_wr_req[SourceSpillWrite]),
        .wr_data_valid_o   (hm_wr_data_valid[SourceSpillWrite]),
        .wr_data_ready_i   (hm_wr_data_ready[SourceSpillWrite]),
        .wr_data_o         (hm_wr_data[SourceSpillWrite]),
        .wr_resp_valid_i   (hm_wr_resp_valid[SourceSpillWrite]),
        .wr_resp_ready_o   (hm_wr_resp_ready[SourceSpillWrite]),
        .wr_resp_i         (hm_wr_resp),
        .reg_write_i       (ext_write),
        .reg_write_addr_i  (ext_write_addr),
        .reg_wdata_i       (ext_wdata),
        .reg_write_hit_o   (spill_write_hit),
        .reg_read_addr_i   (ext_read_addr),
        .reg_read_hit_o    (spill_read_hit),
        .reg_rdata_o       (spill_rdata),
        .note_valid_o      (spill_note_valid),
        .note_ready_i      (spill_note_ready),
        .note_o            (spill_note),
        .irq_error_o       (spill_irq_error),
        .cnt_inc_o         (spill_cnt_inc)
    );

    assign db_in          = spill_db_out.desc;
    assign db_in_not_live = spill_db_out.not_live;

    atr_spill_cmd #(
        .FlowSpaceLog2(FlowSpaceLog2),
        .Paths        (Paths)
    ) u_spill_cmd (
        .clk_i             (clk_i),
        .rst_ni            (rst_n),
        .profile_valid_i   (profile_valid),
        .cmd_valid_i       (csr_cmd_valid),
        .cmd_ready_o       (csr_cmd_ready),
        .cmd_i             (csr_cmd),
        .spill_valid_o     (spill_cmd_valid),
        .spill_ready_i     (spill_cmd_ready),
        .spill_o           (spill_cmd),
        .spill_verdict_i   (spill_verdict),
        .spill_cpl_o       (spill_cmd_cpl),
        .lane_valid_o      (lane_cmd_valid),
        .lane_ready_i      (lane_cmd_ready),
        .lane_o            (lane_cmd),
        .lane_bad_profile_o(lane_cmd_bad_profile),
        .lane_cpl_valid_i  (lane_cpl_valid),
        .lane_cpl_ready_o  (lane_cpl_ready),
        .lane_cpl_i        (lane_cpl),
        .cpl_valid_o       (cpl_valid),
        .cpl_ready_i       (cpl_ready),
        .cpl_o             (cpl)
    );

    atr_spill_merge #(
        .Paths(Paths)
    ) u_spill_merge (
        .clk_i                (clk_i),
        .rst_ni               (rst_n),
        .evict_valid_i        (spill_evict_valid),
        .evict_ready_o        (spill_evict_ready),
        .evict_i              (spill_evict),
        .ctx_evict_valid_o    (ctx_evict_valid),
        .ctx_evict_ready_i    (ctx_evict_ready),
        .ctx_evict_o          (ctx_evict),
        .db_evict_valid_o     (db_evict_valid),
        .db_evict_ready_i     (db_evict_ready),
        .db_evict_flow_o      (db_evict_flow),
        .db_evict_entry_o     (db_evict_entry),
        .ctx_beat_valid_i     (ctx_beat_valid),
        .ctx_beat_ready_o     (ctx_beat_ready),
        .ctx_beat_i           (ctx_beat),
        .sched_beat_valid_i   (sched_beat_valid),
        .sched_beat_ready_o   (sched_beat_ready),
        .sched_beat_i         (sched_beat),
        .beat_valid_o         (spill_beat_valid),
        .beat_o               (spill_beat),
        .install_valid_i      (spill_install_valid),
        .install_ready_o      (spill_install_ready),
        .install_i            (spill_install),
        .ctx_install_valid_o  (ctx_install_valid),
        .ctx_install_ready_i  (ctx_install_ready),
        .ctx_install_o        (ctx_install),
        .sched_install_valid_o(sched_install_valid),
        .sched_install_ready_i(sched_install_ready),
        .sched_install_o      (sched_install),
        .db_install_valid_o   (db_install_valid),
        .db_install_ready_i   (db_install_ready),
        .db_install_o         (db_install),
        .install_done_i       (sched_install_done),
        .attn_valid_i         (spill_attn_valid),
        .attn_slot_i          (spill_attn_slot),
        .lane_atn_valid_i     (atn_valid),
        .lane_atn_slot_i      (atn_slot),
        .atn_valid_o          (sched_atn_valid),
        .atn_slot_o           (sched_atn_slot)
    );

    `ATR_STATIC_ASSERT(SpillSize_A,
                       Flows == atr_spill_pkg::SpillSlots && FlowSpaceLog2 == FlowIdWidth)
  end else begin : gen_no_spill
    assign spill_init_done                    = 1'b1;
    assign lane_cmd_valid                     = csr_cmd_valid;
    assign csr_cmd_ready                      = lane_cmd_ready;
    assign lane_cmd                           = csr_cmd;
    assign lane_cmd_bad_profile               = 1'b0;
    assign cpl_valid                          = lane_cpl_valid;
    assign lane_cpl_ready                     = cpl_ready;
    assign cpl                                = lane_cpl;

    assign ctx_ing_ready                      = 1'b0;
    assign ctx_lane_valid                     = 1'b0;
    assign ctx_lane                           = '0;
    assign ctx_evict_valid                    = 1'b0;
    assign ctx_evict                          = '0;
    assign ctx_beat_ready                     = 1'b1;
    assign ctx_install_valid                  = 1'b0;
    assign ctx_install                        = '0;

    assign db_in_valid                        = s_db_tvalid_i && init_done;
    assign db_in_ready                        = db_tready;
    assign db_in                              = db_desc_t'(s_db_tdata_i);
    assign db_in_not_live                     = 1'b0;
    assign db_evict_valid                     = 1'b0;
    assign db_evict_flow                      = '0;
    assign db_evict_entry                     = '0;
    assign db_install_valid                   = 1'b0;
    assign db_install                         = '0;

    assign sched_beat_ready                   = 1'b1;
    assign sched_install_valid                = 1'b0;
    assign sched_install                      = '0;
    assign sched_atn_valid                    = atn_valid;
    assign sched_atn_slot                     = atn_slot;

    assign spill_cnt_inc                      = '0;
    assign spill_ev_decided                   = 1'b0;
    assign spill_db_decided                   = 1'b0;
    assign spill_irq_error                    = 1'b0;
    assign spill_write_hit                    = 1'b0;
    assign spill_read_hit                     = 1'b0;
    assign spill_rdata                        = '0;
    assign spill_note_valid                   = 1'b0;
    assign spill_note                         = '0;

    assign hm_wr_req_valid[SourceSpillWrite]  = 1'b0;
    assign hm_wr_req[SourceSpillWrite]        = '0;
    assign hm_wr_data_valid[SourceSpillWrite] = 1'b0;
    assign hm_wr_data[SourceSpillWrite]       = '0;
    assign hm_wr_resp_ready[SourceSpillWrite] = 1'b1;
    assign hm_rd_req_valid                    = 1'b0;
    assign hm_rd_req                          = '0;
    assign hm_rd_data_ready                   = 1'b1;

    logic unused_spill;
    assign unused_spill = ^{ctx_ing_valid, ctx_ing, ctx_lane_ready, ctx_evict_ready, ctx_beat_valid,
                            ctx_beat, ctx_install_ready, db_evict_ready, db_install_ready,
                            sched_beat_valid, sched_beat, sched_install_ready, spill_note_ready,
                            hm_rd_req_ready, hm_rd_data_valid, hm_rd_data};
  end

  // HOST MEMORY MASTER
  atr_hmem u_hmem (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .init_done_i    (init_done),
      .wr_req_valid_i (hm_wr_req_valid),
      .wr_req_ready_o (hm_wr_req_ready),
      .wr_req_i       (hm_wr_req),
      .wr_data_valid_i(hm_wr_data_valid),
      .wr_data_ready_o(hm_wr_data_ready),
      .wr_data_i      (hm_wr_data),
      .wr_resp_valid_o(hm_wr_resp_valid),
      .wr_resp_ready_i(hm_wr_resp_ready),
      .wr_resp_o      (hm_wr_resp),
      .rd_req_valid_i (hm_rd_req_valid),
      .rd_req_ready_o (hm_rd_req_ready),
      .rd_req_i       (hm_rd_req),
      .rd_data_valid_o(hm_rd_data_valid),
      .rd_data_ready_i(hm_rd_data_ready),
      .rd_data_o      (hm_rd_data),
      .m_axi_awvalid_o(m_axi_awvalid_o),
      .m_axi_awready_i(m_axi_awready_i),
      .m_axi_awid_o   (m_axi_awid_o),
      .m_axi_awaddr_o (m_axi_awaddr_o),
      .m_axi_awlen_o  (m_axi_awlen_o),
      .m_axi_awsize_o (m_axi_awsize_o),
      .m_axi_awburst_o(m_axi_awburst_o),
      .m_axi_wvalid_o (m_axi_wvalid_o),
      .m_axi_wready_i (m_axi_wready_i),
      .m_axi_wdata_o  (m_axi_wdata_o),
      .m_axi_wstrb_o  (m_axi_wstrb_o),
      .m_axi_wlast_o  (m_axi_wlast_o),
      .m_axi_bvalid_i (m_axi_bvalid_i),
      .m_axi_bready_o (m_axi_bready_o),
      .m_axi_bid_i    (m_axi_bid_i),
      .m_axi_bresp_i  (m_axi_bresp_i),
      .m_axi_arvalid_o(m_axi_arvalid_o),
      .m_axi_arready_i(m_axi_arready_i),
      .m_axi_arid_o   (m_axi_arid_o),
      .m_axi_araddr_o (m_axi_araddr_o),
      .m_axi_arlen_o  (m_axi_arlen_o),
      .m_axi_arsize_o (m_axi_arsize_o),
      .m_axi_arburst_o(m_axi_arburst_o),
      .m_axi_rvalid_i (m_axi_rvalid_i),
      .m_axi_rready_o (m_axi_rready_o),
      .m_axi_rid_i    (m_axi_rid_i),
      .m_axi_rdata_i  (m_axi_rdata_i),
      .m_axi_rresp_i  (m_axi_rresp_i),
      .m_axi_rlast_i  (m_axi_rlast_i)
  );

  // ASSERTIONS
  `ATR_ASSERT_CLK(NoFeedbackBeforeInit_A, !s_fb_tready_o || init_done, clk_i, 1'b0)
  `ATR_ASSERT_CLK(NoDoorbellBeforeInit_A, !s_db_tready_o || init_done, clk_i, 1'b0)
  `ATR_ASSERT_CLK(NoGrantBeforeInit_A, !m_gnt_tvalid_o || init_done, clk_i, 1'b0)
`ifndef SYNTHESIS
  // Simulation starts from random state, and the asynchronous reset only acts on an edge
  // there, so the check waits for one clock edge inside reset.
  // verilator lint_off PROCASSINIT
  // simulation-only helper, which must start known because it guards the first cycles
  logic reset_seen_q = 1'b0;
  // verilator lint_on PROCASSINIT

  always_ff @(posedge clk_i) begin
    reset_seen_q <= reset_seen_q || !rst_n;
  end
`endif

  `ATR_ASSERT_CLK(
      NoReadyInReset_A,
      rst_n || !reset_seen_q || !(s_fb_tready_o || s_db_tready_o || s_axil_awready_o || s_axil_wready_o || s_axil_arready_o),
      clk_i, 1'b0)
  `ATR_ASSERT(GrantStable_A, m_gnt_tvalid_o && !m_gnt_tready_i |=> m_gnt_tvalid_o && $stable
                             (m_gnt_tdata_o))

  logic unused_param;
  assign unused_param = ^{PathEn, TelEn};

endmodule
