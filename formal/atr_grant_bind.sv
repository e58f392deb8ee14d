// Binds the flow ownership, wake and latency checks into the scheduler testbench, with its view
// of the published tables.
bind tb_atr_sched atr_grant_sva #(
    .Flows        (FLOWS),
    .Paths        (Paths),
    .CheckTables  (TABLE_CHECKS),
    .ProgressBound(PROGRESS_BOUND),
    .ProbeBound   (PROBE_BOUND)
) u_grant_sva (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .now_i            (now),
    .m_gnt_tvalid_o   (gnt_valid),
    .m_gnt_tready_i   (gnt_ready),
    .m_gnt_tdata_o    (gnt_data),
    .whl_ins_valid_o  (ins_valid),
    .whl_ins_ready_i  (ins_ready),
    .whl_ins_slot_o   (ins_slot),
    .whl_ins_resched_o(ins_resched),
    .whl_pop_valid_i  (pop_valid),
    .whl_pop_live_i   (pop_live),
    .whl_pop_slot_i   (pop_slot),
    .state_i          (u_dut.u_state.state_q),
    .attn_i           (u_dut.u_state.attn_q),
    .touch_busy_i     (u_dut.u_retire.touch_busy_q),
    .touch_slot_i     (u_dut.u_retire.touch_slot_q),
    .retire_i         (u_dut.s5_valid_q),
    .retire_slot_i    (u_dut.s5_q.slot),
    .retire_insert_i  (u_dut.s5_result_q.insert),
    .pace_we_i        (u_dut.pace_we),
    .pace_flow_i      (u_dut.pace_wdata.flow),
    .pace_granted_i   (u_dut.pace_wdata.granted),
    .doorbell_i       (doorbell_view),
    .eligible_i       (eligible_view),
    .completed_i      (completed_view),
    .window_i         (window_view),
    .probing_i        (probing_view),
    .probe_seq_i      (probe_seq_view)
);
