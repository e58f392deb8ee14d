// Binds the flow ownership checks into every grant lane scheduler.
bind atr_sched atr_grant_sva #(
    .Flows(Flows),
    .Paths(Paths)
) u_grant_sva (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .now_i            (now_i),
    .m_gnt_tvalid_o   (m_gnt_tvalid_o),
    .m_gnt_tready_i   (m_gnt_tready_i),
    .m_gnt_tdata_o    (m_gnt_tdata_o),
    .whl_ins_valid_o  (whl_ins_valid_o),
    .whl_ins_ready_i  (whl_ins_ready_i),
    .whl_ins_slot_o   (whl_ins_slot_o),
    .whl_ins_resched_o(whl_ins_resched_o),
    .whl_pop_valid_i  (whl_pop_valid_i),
    .whl_pop_live_i   (whl_pop_live_i),
    .whl_pop_slot_i   (whl_pop_slot_i),
    .state_i          (u_state.state_q),
    .attn_i           (u_state.attn_q),
    .retire_i         (s5_valid_q),
    .retire_slot_i    (s5_q.slot),
    .retire_insert_i  (s5_result_q.insert),
    .pace_we_i        (pace_we),
    .pace_flow_i      (pace_wdata.flow),
    .pace_granted_i   (pace_wdata.granted),
    .doorbell_i       ('0),
    .eligible_i       ('0),
    .completed_i      ('0),
    .window_i         ('0),
    .probing_i        ('0),
    .probe_seq_i      ('0)
);
