// Spill unit: ID states, residency, fetches, parked events and write-backs of host-backed flows.
`include "atr_assert.svh"

module atr_spill
  import atr_pkg::*;
  import atr_host_pkg::*;
  import atr_spill_pkg::*;
(
    input  logic clk_i,
    input  logic rst_ni,
    output logic init_done_o,

    // event stream, looked up per beat
    input  logic          ev_valid_i,
    output logic          ev_ready_o,
    input  spill_event_t  ev_i,
    output logic          ev_out_valid_o,
    input  logic          ev_out_ready_i,
    output spill_ev_out_t ev_out_o,

    // doorbell stream, looked up per beat
    input  logic          db_valid_i,
    output logic          db_ready_o,
    input  db_desc_t      db_i,
    output logic          db_out_valid_o,
    input  logic          db_out_ready_i,
    output spill_db_out_t db_out_o,

    // commands, answered by the handshake and held until carried out
    input  logic       cmd_valid_i,
    output logic       cmd_ready_o,
    input  spill_cmd_t cmd_i,
    output spill_cmd_e cmd_verdict_o,
    input  logic       cmd_cpl_i,      // the oldest answered command has been carried out
    output logic       ev_decided_o,   // a beat leaves the event lookup, passed or parked
    output logic       db_decided_o,   // a beat leaves the doorbell lookup

    // evict op to the lanes and the rows they return
    output logic              evict_valid_o,
    input  logic              evict_ready_i,
    output spill_evict_t      evict_o,
    input  logic              evict_beat_valid_i,
    input  spill_evict_beat_t evict_beat_i,

    // install op, one beat of the record per handshake
    output logic                install_valid_o,
    input  logic                install_ready_i,
    output spill_install_beat_t install_o,

    // attention once the parked events have replayed
    output logic                 attn_valid_o,
    output logic [SlotWidth-1:0] attn_slot_o,

    // read source of the host memory master
    output logic        rd_req_valid_o,
    input  logic        rd_req_ready_i,
    output host_req_t   rd_req_o,
    input  logic        rd_data_valid_i,
    output logic        rd_data_ready_o,
    input  host_rbeat_t rd_data_i,

    // write source of the host memory master (AXI ID 0)
    output logic                           wr_req_valid_o,
    input  logic                           wr_req_ready_i,
    output host_req_t                      wr_req_o,
    output logic                           wr_data_valid_o,
    input  logic                           wr_data_ready_i,
    output host_wbeat_t                    wr_data_o,
    input  logic                           wr_resp_valid_i,
    output logic                           wr_resp_ready_o,
    input  logic        [AxiRespWidth-1:0] wr_resp_i,

    // registers 0x0380 to 0x0394
    input  logic                     reg_write_i,
    input  logic [AxilAddrWidth-1:0] reg_write_addr_i,
    input  logic [AxilDataWidth-1:0] reg_wdata_i,
    output logic                     reg_write_hit_o,
    input  logic [AxilAddrWidth-1:0] reg_read_addr_i,
    output logic                     reg_read_hit_o,
    output logic [AxilDataWidth-1:0] reg_rdata_o,

    // flow-failed records to the event ring
    output logic  note_valid_o,
    input  logic  note_ready_i,
    output note_t note_o,

    output logic                   irq_error_o,
    output logic [NumCounters-1:0] cnt_inc_o
);

  localparam int unsigned FetchCountWidth = FetchIdxWidth + 1;
  localparam int unsigned FetchBufAddrWidth = FetchIdxWidth + BeatIdxWidth;
  localparam int unsigned ErrorPendingWidth = 2;
  localparam logic [BeatIdxWidth-1:0] LastBeat = BeatIdxWidth'(RecordBeats - 1);

  `ATR_STATIC_ASSERT(RecordFits_A, BodyBits + HeadBits <= RecordBits)
  `ATR_STATIC_ASSERT(SlotsMatch_A, SpillSlots == (1 << SlotWidth))


  // INIT SWEEP
  // The sweep steps through the 4,096 slots. ID state rows and bitmap words take the low bits
  // of its index and are cleared more than once.
  logic                 sweep_q;
  logic [SlotWidth-1:0] sweep_index_q;
  logic                 init_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_q       <= 1'b1;
      sweep_index_q <= '0;
      init_done_q   <= 1'b0;
    end else if (sweep_q) begin
      sweep_index_q <= sweep_index_q + 1'b1;
      if (sweep_index_q == '1) begin
        sweep_q     <= 1'b0;
        init_done_q <= 1'b1;
      end
    end
  end

  assign init_done_o = init_done_q;

  // REGISTERS
  logic [AxiAddrWidth-1:RecordOffsetBits] base_q;
  logic [                 RetryWidth-1:0] retry_q;
  logic [            FetchCountWidth-1:0] fetch_used;
  logic [                   WbIdxWidth:0] wb_used;
  logic [             ParkCountWidth-1:0] park_used;
  logic [                  FlowIdWidth:0] recorded;
  logic [              AxilDataWidth-1:0] error_reg;
  logic [                  FlowIdWidth:0] live_count;

  atr_spill_regs u_regs (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .reg_write_i     (reg_write_i),
      .reg_write_addr_i(reg_write_addr_i),
      .reg_wdata_i     (reg_wdata_i),
      .reg_write_hit_o (reg_write_hit_o),
      .reg_read_addr_i (reg_read_addr_i),
      .reg_read_hit_o  (reg_read_hit_o),
      .reg_rdata_o     (reg_rdata_o),
      .base_o          (base_q),
      .retry_o         (retry_q),
      .fetch_used_i    (fetch_used),
      .wb_used_i       (wb_used),
      .park_used_i     (park_used),
      .recorded_i      (recorded),
      .error_i         (error_reg),
      .live_i          (live_count)
  );

  // ID STATE AND RESIDENCY TABLES
  logic                         ev_take;
  logic                         db_take;
  logic                         ctl_read;
  logic       [  IdRowBits-1:0] ev_id_rdata;
  logic       [  IdRowBits-1:0] db_id_rdata;
  logic       [  IdRowBits-1:0] ctl_id_rdata;
  spill_res_t                   ev_res_rdata;
  spill_res_t                   db_res_rdata;
  spill_res_t                   ctl_res_rdata;
  logic       [FlowIdWidth-1:0] job_flow;
  logic                         ctl_id_we;
  logic       [  IdRowBits-1:0] ctl_id_wdata;
  logic                         ctl_res_we;
  spill_res_t                   ctl_res_wdata;
  logic       [  SlotWidth-1:0] res_waddr;
  logic                         wbc_we;
  logic       [           31:0] wbc_wdata;
  logic       [           31:0] wbc_rdata;
  logic       [   GenWidth-1:0] gen_wdata;
  logic       [   GenWidth-1:0] gen_rdata;
  logic       [FlowIdWidth-1:0] ev_flow;
  logic       [FlowIdWidth-1:0] db_flow;

  atr_spill_tables u_tables (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .sweep_i        (sweep_q),
      .sweep_index_i  (sweep_index_q),
      .ev_re_i        (ev_take),
      .ev_flow_i      (ev_i.desc.flow),
      .ev_id_rdata_o  (ev_id_rdata),
      .ev_res_rdata_o (ev_res_rdata),
      .db_re_i        (db_take),
      .db_flow_i      (db_i.flow),
      .db_id_rdata_o  (db_id_rdata),
      .db_res_rdata_o (db_res_rdata),
      .ctl_re_i       (ctl_read),
      .job_flow_i     (job_flow),
      .ctl_id_rdata_o (ctl_id_rdata),
      .ctl_res_rdata_o(ctl_res_rdata),
      .wbc_rdata_o    (wbc_rdata),
      .gen_rdata_o    (gen_rdata),
      .id_we_i        (ctl_id_we),
      .id_wdata_i     (ctl_id_wdata),
      .res_we_i       (ctl_res_we),
      .res_wdata_i    (ctl_res_wdata),
      .wbc_we_i       (wbc_we),
      .wbc_wdata_i    (wbc_wdata),
      .gen_wdata_i    (gen_wdata),
      .res_waddr_o    (res_waddr)
  );


  // FETCH ENTRIES
  logic         [              FetchEntries-1:0] fe_valid;
  fetch_phase_e                                  fe_phase        [  FetchEntries];
  logic         [               FlowIdWidth-1:0] fe_flow         [  FetchEntries];
  logic         [              FetchEntries-1:0] fe_held;
  logic         [              FetchEntries-1:0] fe_other_held;
  logic         [                  PosWidth-1:0] fe_other_count[FetchEntries];
  logic         [                  GenWidth-1:0] fe_other_gen  [FetchEntries];
  logic         [                  PosWidth-1:0] fe_count        [  FetchEntries];
  logic         [                  GenWidth-1:0] fe_gen          [  FetchEntries];
  logic         [              FetchEntries-1:0] fe_in_phase     [             9];
  logic         [           FetchCountWidth-1:0] back_used;
  logic         [            SpillWbEntries-1:0] wb_busy;
  logic         [            SpillWbEntries-1:0] wb_unsettled;
  logic         [               FlowIdWidth-1:0] wb_flow         [SpillWbEntries];
  logic                                          free_any;
  logic         [             FetchIdxWidth-1:0] free_index;
  logic                                          rd_error;
  logic                                          fbuf_re;
  logic         [FetchIdxWidth+BeatIdxWidth-1:0] fbuf_raddr;
  logic         [              AxiDataWidth-1:0] fbuf_rdata;

  // ALLOCATION
  logic                                          alloc_ev_req;
  logic                                          alloc_db_req;
  logic                                          alloc_ctl_req;
  logic                                          alloc_ev;
  logic                                          alloc_db;
  logic                                          alloc_ctl;
  logic                                          alloc_scan;
  logic                                          alloc;
  logic         [               FlowIdWidth-1:0] alloc_flow;
  logic                                          ctl_cmd_active;
  logic         [                 SlotWidth-1:0] cmd_slot;
  logic                                          ev_slot_blocked;
  logic                                          db_slot_blocked;
  logic                                          ev_turn_q;
  logic                                          db_turn_q;
  logic                                          cmd_hold;
  logic         [                  CmdHolds-1:0] hold_valid_q;
  logic         [                 SlotWidth-1:0] hold_slot_q     [      CmdHolds];
  logic         [               FlowIdWidth-1:0] scan_flow;
  logic                                          scan_cand;
  logic                                          scan_skip;
  logic                                          ctl_clear_req;
  logic                                          ctl_clear_grant;
  logic                                          ctl_reserve;
  logic                                          scan_op_valid;
  logic                                          scan_op_set;
  logic         [               FlowIdWidth-1:0] scan_op_flow;
  logic                                          wb_set_valid;
  logic                                          wb_set_ready;
  logic         [               FlowIdWidth-1:0] wb_set_flow;

  atr_spill_alloc u_alloc (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .fe_valid_i       (fe_valid),
      .fe_flow_i        (fe_flow),
      .free_any_i       (free_any),
      .back_used_i      (back_used),
      .wb_unsettled_i   (wb_unsettled),
      .wb_flow_i        (wb_flow),
      .ev_req_i         (alloc_ev_req),
      .ev_flow_i        (ev_flow),
      .ev_blocked_o     (ev_slot_blocked),
      .ev_grant_o       (alloc_ev),
      .db_req_i         (alloc_db_req),
      .db_flow_i        (db_flow),
      .db_blocked_o     (db_slot_blocked),
      .db_grant_o       (alloc_db),
      .ctl_req_i        (alloc_ctl_req),
      .job_flow_i       (job_flow),
      .ctl_reserve_i    (ctl_reserve),
      .cmd_active_i     (ctl_cmd_active),
      .cmd_slot_i       (cmd_slot),
      .hold_valid_i     (hold_valid_q),
      .hold_slot_i      (hold_slot_q),
      .ev_turn_i        (ev_turn_q),
      .db_turn_i        (db_turn_q),
      .ctl_grant_o      (alloc_ctl),
      .scan_cand_i      (scan_cand),
      .scan_flow_i      (scan_flow),
      .scan_grant_o     (alloc_scan),
      .scan_skip_o      (scan_skip),
      .alloc_o          (alloc),
      .alloc_flow_o     (alloc_flow),
      .wb_set_valid_i   (wb_set_valid),
      .wb_set_ready_o   (wb_set_ready),
      .wb_set_flow_i    (wb_set_flow),
      .ctl_clear_req_i  (ctl_clear_req),
      .ctl_clear_grant_o(ctl_clear_grant),
      .op_valid_o       (scan_op_valid),
      .op_set_o         (scan_op_set),
      .op_flow_o        (scan_op_flow)
  );

  // EVENT LOOKUP
  logic                                  evb_park;
  logic         [     FetchIdxWidth-1:0] evb_entry;
  logic                                  evb_hit;
  spill_event_t                          evb_item;
  logic                                  evb_held;
  logic                                  evb_wait;
  logic                                  evb_done;
  logic                                  park_free;
  logic                                  hold_streams;
  logic                                  replay_valid;
  spill_event_t                          replay_item;
  logic                                  replay_take;
  logic         [SpillOutCountWidth-1:0] ev_out_count;

  atr_spill_ev u_ev (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .init_done_i   (init_done_q),
      .ev_valid_i    (ev_valid_i),
      .ev_ready_o    (ev_ready_o),
      .ev_i          (ev_i),
      .ev_out_valid_o(ev_out_valid_o),
      .ev_out_ready_i(ev_out_ready_i),
      .ev_out_o      (ev_out_o),
      .take_o        (ev_take),
      .flow_o        (ev_flow),
      .id_rdata_i    (ev_id_rdata),
      .res_rdata_i   (ev_res_rdata),
      .job_flow_i    (job_flow),
      .id_we_i       (ctl_id_we),
      .id_wdata_i    (ctl_id_wdata),
      .res_we_i      (ctl_res_we),
      .res_wdata_i   (ctl_res_wdata),
      .fe_valid_i    (fe_valid),
      .fe_flow_i     (fe_flow),
      .slot_blocked_i(ev_slot_blocked),
      .alloc_req_o   (alloc_ev_req),
      .alloc_i       (alloc_ev),
      .park_free_i   (park_free),
      .park_o        (evb_park),
      .park_entry_o  (evb_entry),
      .park_hit_o    (evb_hit),
      .item_o        (evb_item),
      .replay_valid_i(replay_valid),
      .replay_item_i (replay_item),
      .replay_take_o (replay_take),
      .hold_i        (hold_streams),
      .out_count_o   (ev_out_count),
      .held_o        (evb_held),
      .entry_wait_o  (evb_wait),
      .done_o        (evb_done)
  );

  // DOORBELL LOOKUP
  logic                          dbb_merge;
  logic                          dbb_merge_other;
  logic                          dbb_release;
  logic [     FetchIdxWidth-1:0] dbb_release_entry;
  logic [     FetchIdxWidth-1:0] dbb_entry;
  logic [          PosWidth-1:0] dbb_count;
  logic [          GenWidth-1:0] dbb_gen;
  logic                          dbb_held;
  logic                          dbb_wait;
  logic                          dbb_done;
  logic [SpillOutCountWidth-1:0] db_out_count;

  atr_spill_db u_db (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .init_done_i   (init_done_q),
      .db_valid_i    (db_valid_i),
      .db_ready_o    (db_ready_o),
      .db_i          (db_i),
      .db_out_valid_o(db_out_valid_o),
      .db_out_ready_i(db_out_ready_i),
      .db_out_o      (db_out_o),
      .take_o        (db_take),
      .flow_o        (db_flow),
      .id_rdata_i    (db_id_rdata),
      .res_rdata_i   (db_res_rdata),
      .job_flow_i    (job_flow),
      .id_we_i       (ctl_id_we),
      .id_wdata_i    (ctl_id_wdata),
      .res_we_i      (ctl_res_we),
      .res_wdata_i   (ctl_res_wdata),
      .fe_valid_i    (fe_valid),
      .fe_phase_i    (fe_phase),
      .fe_flow_i     (fe_flow),
      .fe_held_i     (fe_held),
      .fe_gen_i      (fe_gen),
      .fe_other_held_i (fe_other_held),
      .fe_other_count_i(fe_other_count),
      .fe_other_gen_i  (fe_other_gen),
      .slot_blocked_i(db_slot_blocked),
      .alloc_req_o   (alloc_db_req),
      .alloc_i       (alloc_db),
      .merge_o       (dbb_merge),
      .merge_other_o (dbb_merge_other),
      .merge_entry_o (dbb_entry),
      .count_o       (dbb_count),
      .gen_o         (dbb_gen),
      .release_o      (dbb_release),
      .release_entry_o(dbb_release_entry),
      .hold_i        (hold_streams),
      .out_count_o   (db_out_count),
      .held_o        (dbb_held),
      .entry_wait_o  (dbb_wait),
      .done_o        (dbb_done)
  );

  // COMMAND HOLDS
  // An answered command keeps its slot held until the command check reports it carried out,
  // which it does in the order of the answers. A command waits without being taken up while
  // one of its slot is still held, so each slot has at most one command held.
  logic                       cmd_done;
  logic [CmdHoldIdxWidth-1:0] hold_head_q;
  logic [CmdHoldIdxWidth-1:0] hold_tail_q;
  logic [SlotWidth-1:0]       release_slot;
  logic [CmdHoldIdxWidth-1:0] hold_head_next;
  logic [CmdHoldIdxWidth-1:0] hold_tail_next;
  logic                       cmd_slot_held;
  logic                       holds_full;

  assign cmd_done       = cmd_valid_i && cmd_ready_o;
  assign release_slot   = hold_slot_q[hold_head_q];
  assign holds_full     = hold_valid_q[hold_tail_q];
  assign hold_head_next = (hold_head_q == CmdHoldIdxWidth'(CmdHolds - 1)) ? '0 : hold_head_q + 1'b1;
  assign hold_tail_next = (hold_tail_q == CmdHoldIdxWidth'(CmdHolds - 1)) ? '0 : hold_tail_q + 1'b1;

  always_comb begin
    cmd_slot_held = 1'b0;
    for (int unsigned h = 0; h < CmdHolds; h++) begin
      cmd_slot_held |= hold_valid_q[h] && hold_slot_q[h] == cmd_slot;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid_q <= '0;
      hold_head_q  <= '0;
      hold_tail_q  <= '0;
    end else begin
      if (cmd_cpl_i) begin
        hold_valid_q[hold_head_q] <= 1'b0;
        hold_head_q               <= hold_head_next;
      end
      if (cmd_done) begin
        hold_valid_q[hold_tail_q] <= 1'b1;
        hold_tail_q               <= hold_tail_next;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (cmd_done) begin
      hold_slot_q[hold_tail_q] <= cmd_slot;
    end
  end

  // TURNS OF WAITING BEATS
  // A command that completes while a stream's head beat waits for a fetch entry on its slot
  // gives that beat a turn. Until the beat stops waiting, a command of the slot is not picked
  // and the beat is not blocked by it, so back to back commands of one slot cannot hold a
  // miss for longer than one command.
  assign cmd_hold = (ev_turn_q && slot_of(ev_flow) == cmd_slot) ||
                    (db_turn_q && slot_of(db_flow) == cmd_slot) || cmd_slot_held || holds_full;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ev_turn_q <= 1'b0;
      db_turn_q <= 1'b0;
    end else begin
      ev_turn_q <= evb_wait && (ev_turn_q || (cmd_cpl_i && slot_of(ev_flow) == release_slot));
      db_turn_q <= dbb_wait && (db_turn_q || (cmd_cpl_i && slot_of(db_flow) == release_slot));
    end
  end

  // LOOKUP DECISIONS
  // The register block holds a pushed command until every beat that transferred before its
  // push has been decided here. The pulses leave a register, so it sees each a cycle late.
  logic ev_decided_q;
  logic db_decided_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ev_decided_q <= 1'b0;
      db_decided_q <= 1'b0;
    end else begin
      ev_decided_q <= evb_done;
      db_decided_q <= dbb_done;
    end
  end

  assign ev_decided_o = ev_decided_q;
  assign db_decided_o = db_decided_q;

  // PARKED EVENTS
  logic                     serve_start;
  logic [FetchIdxWidth-1:0] serve_entry;
  logic                     serve_busy;
  logic                     serve_done;
  logic [FetchIdxWidth-1:0] serve_done_entry;
  logic                     park_drop;
  logic                     serve_any;
  logic [ FetchEntries-1:0] serve_ready;

  atr_spill_park u_park (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .append_valid_i    (evb_park),
      .append_entry_i    (evb_hit ? evb_entry : free_index),
      .append_item_i     (evb_item),
      .free_any_o        (park_free),
      .serve_start_i     (serve_start),
      .serve_entry_i     (serve_entry),
      .serve_drop_i      (fe_phase[serve_entry] == FeDrop),
      .serve_busy_o      (serve_busy),
      .serve_done_o      (serve_done),
      .serve_done_entry_o(serve_done_entry),
      .out_valid_o       (replay_valid),
      .out_ready_i       (replay_take),
      .out_o             (replay_item),
      .drop_o            (park_drop),
      .used_o            (park_used)
  );

  // An entry whose second pair has yet to go is kept until it has gone.
  assign serve_ready = (fe_in_phase[FeReplay] | fe_in_phase[FeDrop]) & ~fe_other_held;

  atr_ffs #(
      .WIDTH(FetchEntries)
  ) u_serve (
      .bits_i (serve_ready),
      .any_o  (serve_any),
      .index_o(serve_entry)
  );

  assign serve_start  = serve_any && !serve_busy;
  assign attn_valid_o = serve_done && fe_phase[serve_done_entry] == FeReplay;
  assign attn_slot_o  = slot_of(fe_flow[serve_done_entry]);

  // RECORD BITMAP AND SCANNER
  atr_spill_scan u_scan (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .sweep_i      (sweep_q),
      .sweep_word_i (sweep_index_q[BitmapWordWidth-1:0]),
      .init_done_i  (init_done_q),
      .op_valid_i   (scan_op_valid),
      .op_set_i     (scan_op_set),
      .op_flow_i    (scan_op_flow),
      .cand_valid_o (scan_cand),
      .cand_flow_o  (scan_flow),
      .cand_take_i  (alloc_scan),
      .cand_skip_i  (scan_skip),
      .scan_enable_i(back_used < FetchCountWidth'(FetchBackMax)),
      .res_valid_i  (ctl_res_we),
      .res_set_i    (ctl_res_wdata.resident),
      .res_slot_i   (res_waddr),
      .recorded_o   (recorded)
  );

  // CONTROL SEQUENCER
  // Every write of the ID and residency tables, every evict and every install passes here,
  // one job at a time, so a job's read of the tables stays current until its write.
  logic                     wb_free_any;
  logic [   WbIdxWidth-1:0] wb_free_index;
  logic                     wb_fail_valid;
  logic [   WbIdxWidth-1:0] wb_fail_index;
  logic [  FlowIdWidth-1:0] wb_fail_flow;
  logic [     GenWidth-1:0] wb_fail_gen;
  logic [     PosWidth-1:0] wb_fail_count;
  logic                     wb_fail_ack;
  logic                     wb_error;
  logic                     evict_done;
  logic [   WbIdxWidth-1:0] ctl_wb_index;
  logic [             31:0] ctl_writebacks;
  logic                     fe_evicted;
  logic                     fe_install;
  logic [FetchIdxWidth-1:0] fe_install_index;
  logic                     fe_installed;
  logic                     fe_drop;
  logic [FetchIdxWidth-1:0] fe_drop_index;
  logic [FetchIdxWidth-1:0] job_fetch;
  logic                     ctl_failed;

  assign evict_done = evict_valid_o && evict_ready_i;

  atr_spill_ctl u_ctl (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .init_done_i       (init_done_q),
      .fe_valid_i        (fe_valid),
      .fe_flow_i         (fe_flow),
      .fe_gen_i          (fe_gen),
      .fe_held_i         (fe_held),
      .fe_count_i        (fe_count),
      .fe_fail_i         (fe_in_phase[FeFail]),
      .fe_ready_i        (fe_in_phase[FeReady]),
      .fe_evict_i        (fe_in_phase[FeEvict]),
      .wb_busy_i         (wb_busy),
      .wb_unsettled_i    (wb_unsettled),
      .wb_flow_i         (wb_flow),
      .wb_free_any_i     (wb_free_any),
      .wb_free_index_i   (wb_free_index),
      .wb_fail_valid_i   (wb_fail_valid),
      .wb_fail_index_i   (wb_fail_index),
      .wb_fail_flow_i    (wb_fail_flow),
      .wb_fail_gen_i     (wb_fail_gen),
      .wb_fail_count_i   (wb_fail_count),
      .cmd_valid_i       (cmd_valid_i),
      .cmd_ready_o       (cmd_ready_o),
      .cmd_i             (cmd_i),
      .cmd_verdict_o     (cmd_verdict_o),
      .cmd_hold_i        (cmd_hold),
      .read_o            (ctl_read),
      .job_flow_o        (job_flow),
      .id_rdata_i        (ctl_id_rdata),
      .res_rdata_i       (ctl_res_rdata),
      .wbc_rdata_i       (wbc_rdata),
      .gen_rdata_i       (gen_rdata),
      .id_we_o           (ctl_id_we),
      .id_wdata_o        (ctl_id_wdata),
      .res_we_o          (ctl_res_we),
      .res_wdata_o       (ctl_res_wdata),
      .wbc_we_o          (wbc_we),
      .wbc_wdata_o       (wbc_wdata),
      .gen_wdata_o       (gen_wdata),
      .cmd_active_o      (ctl_cmd_active),
      .cmd_slot_o        (cmd_slot),
      .hold_o            (hold_streams),
      .outputs_empty_i   (ev_out_count == '0 && db_out_count == '0),
      .fetch_req_o       (alloc_ctl_req),
      .reserve_o         (ctl_reserve),
      .fetch_grant_i     (alloc_ctl),
      .clear_req_o       (ctl_clear_req),
      .clear_grant_i     (ctl_clear_grant),
      .evict_valid_o     (evict_valid_o),
      .evict_ready_i     (evict_ready_i),
      .evict_o           (evict_o),
      .wb_index_o        (ctl_wb_index),
      .wb_writebacks_o   (ctl_writebacks),
      .wb_fail_ack_o     (wb_fail_ack),
      .install_valid_o   (install_valid_o),
      .install_ready_i   (install_ready_i),
      .install_o         (install_o),
      .fbuf_re_o         (fbuf_re),
      .fbuf_raddr_o      (fbuf_raddr),
      .fbuf_rdata_i      (fbuf_rdata),
      .fe_evicted_o      (fe_evicted),
      .fe_install_o      (fe_install),
      .fe_install_index_o(fe_install_index),
      .fe_installed_o    (fe_installed),
      .fe_drop_o         (fe_drop),
      .fe_drop_index_o   (fe_drop_index),
      .fe_index_o        (job_fetch),
      .note_valid_o      (note_valid_o),
      .note_ready_i      (note_ready_i),
      .note_o            (note_o),
      .failed_o          (ctl_failed),
      .error_o           (error_reg),
      .live_o            (live_count)
  );

  atr_spill_fetch u_fetch (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .base_i         (base_q),
      .retry_limit_i  (retry_q),
      .fe_valid_o     (fe_valid),
      .fe_phase_o     (fe_phase),
      .fe_flow_o      (fe_flow),
      .fe_held_o      (fe_held),
      .fe_count_o     (fe_count),
      .fe_gen_o       (fe_gen),
      .fe_other_held_o (fe_other_held),
      .fe_other_count_o(fe_other_count),
      .fe_other_gen_o  (fe_other_gen),
      .fe_in_phase_o  (fe_in_phase),
      .used_o         (fetch_used),
      .back_used_o    (back_used),
      .free_any_o     (free_any),
      .free_index_o   (free_index),
      .alloc_i        (alloc),
      .alloc_flow_i   (alloc_flow),
      .alloc_back_i   (alloc_scan),
      .alloc_held_i   (alloc_db),
      .alloc_count_i  (dbb_count),
      .alloc_gen_i    (alloc_db ? dbb_gen : alloc_ev ? evb_item.desc.gen : '0),
      .merge_i        (dbb_merge),
      .merge_index_i  (dbb_entry),
      .merge_count_i  (dbb_count),
      .merge_gen_i    (dbb_gen),
      .merge_other_i  (dbb_merge_other),
      .release_i      (dbb_release),
      .release_index_i(dbb_release_entry),
      .wb_busy_i      (wb_busy),
      .wb_flow_i      (wb_flow),
      .evicted_i      (fe_evicted),
      .job_index_i    (job_fetch),
      .install_i      (fe_install),
      .install_index_i(fe_install_index),
      .installed_i    (fe_installed),
      .drop_i         (fe_drop),
      .drop_index_i   (fe_drop_index),
      .done_i         (serve_done),
      .done_index_i   (serve_done_entry),
      .rd_req_valid_o (rd_req_valid_o),
      .rd_req_ready_i (rd_req_ready_i),
      .rd_req_o       (rd_req_o),
      .rd_data_valid_i(rd_data_valid_i),
      .rd_data_ready_o(rd_data_ready_o),
      .rd_data_i      (rd_data_i),
      .rd_error_o     (rd_error),
      .fbuf_re_i      (fbuf_re),
      .fbuf_raddr_i   (fbuf_raddr),
      .fbuf_rdata_o   (fbuf_rdata)
  );

  // WRITE-BACKS
  logic [WbIdxWidth:0] wb_used_count;

  atr_spill_wb u_wb (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .base_i            (base_q),
      .retry_limit_i     (retry_q),
      .alloc_valid_i     (evict_done),
      .alloc_flow_i      (evict_o.flow),
      .alloc_writebacks_i(ctl_writebacks),
      .alloc_index_i     (ctl_wb_index),
      .free_any_o        (wb_free_any),
      .free_index_o      (wb_free_index),
      .beat_valid_i      (evict_beat_valid_i),
      .beat_i            (evict_beat_i),
      .set_valid_o       (wb_set_valid),
      .set_ready_i       (wb_set_ready),
      .set_flow_o        (wb_set_flow),
      .busy_o            (wb_busy),
      .unsettled_o       (wb_unsettled),
      .flow_o            (wb_flow),
      .fail_valid_o      (wb_fail_valid),
      .fail_index_o      (wb_fail_index),
      .fail_flow_o       (wb_fail_flow),
      .fail_gen_o        (wb_fail_gen),
      .fail_count_o      (wb_fail_count),
      .fail_ack_i        (wb_fail_ack),
      .fail_ack_index_i  (ctl_wb_index),
      .req_valid_o       (wr_req_valid_o),
      .req_ready_i       (wr_req_ready_i),
      .req_o             (wr_req_o),
      .data_valid_o      (wr_data_valid_o),
      .data_ready_i      (wr_data_ready_i),
      .data_o            (wr_data_o),
      .resp_valid_i      (wr_resp_valid_i),
      .resp_ready_o      (wr_resp_ready_o),
      .resp_i            (wr_resp_i),
      .error_o           (wb_error),
      .used_o            (wb_used_count)
  );

  assign wb_used = wb_used_count;

  // LIVE IDS, ERROR REGISTER AND COUNTERS
  // A read error and a write error can meet in one cycle, so errors wait in a small count.
  logic [ErrorPendingWidth-1:0] error_pending_q;
  logic                         error_count;

  assign error_count = (error_pending_q != '0);
  assign irq_error_o = ctl_failed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_pending_q <= '0;
    end else begin
      error_pending_q <= error_pending_q + ErrorPendingWidth'(rd_error) +
                         ErrorPendingWidth'(wb_error) - ErrorPendingWidth'(error_count);
    end
  end

  always_comb begin
    cnt_inc_o                 = '0;
    cnt_inc_o[CntMissFetch]   = alloc_ev || alloc_db;
    cnt_inc_o[CntBackFetch]   = alloc_scan;
    cnt_inc_o[CntWriteBack]   = evict_done;
    cnt_inc_o[CntHostError]   = error_count;
    cnt_inc_o[CntFlowFailed]  = ctl_failed;
    cnt_inc_o[CntParkDropped] = park_drop;
    cnt_inc_o[CntFbHeld]      = evb_held;
    cnt_inc_o[CntDbHeld]      = dbb_held;
  end

  // CHECKS
  // A beat with a turn never meets a held command of its slot.
  logic turn_held;

  always_comb begin
    turn_held = 1'b0;
    for (int unsigned h = 0; h < CmdHolds; h++) begin
      turn_held |= hold_valid_q[h] && ((ev_turn_q && hold_slot_q[h] == slot_of(ev_flow)) ||
                                       (db_turn_q && hold_slot_q[h] == slot_of(db_flow)));
    end
  end

  // An evict reads the occupant's DOORBELL entries, so a second count of the occupant that had
  // not yet left for the doorbell path would miss the record and be rejected later.
  logic [FetchEntries-1:0] evict_second_held;

  always_comb begin
    for (int unsigned e = 0; e < FetchEntries; e++) begin
      evict_second_held[e] = fe_valid[e] && fe_other_held[e] && fe_flow[e] == evict_o.flow;
    end
  end

  `ATR_ASSERT(EvictAfterSecond_A, evict_valid_o |-> evict_second_held == '0 && db_out_count == '0)
  `ATR_ASSERT(AnswerAfterOutputs_A, cmd_ready_o |-> !ev_out_valid_o && !db_out_valid_o)
  `ATR_ASSERT(CplAnswered_A, cmd_cpl_i |-> hold_valid_q[hold_head_q])
  `ATR_ASSERT(HoldRoom_A, cmd_done |-> !holds_full)
  `ATR_ASSERT(HoldPointers_A, 32'(hold_head_q) < CmdHolds && 32'(hold_tail_q) < CmdHolds)
  `ATR_ASSERT(OneHoldPerSlot_A, cmd_done |-> !cmd_slot_held)
  `ATR_ASSERT(TurnOnlyUnheld_A, !turn_held)
  `ATR_ASSERT(NoStreamInSweep_A, !init_done_q |-> !ev_ready_o && !db_ready_o)
  `ATR_ASSERT(NoMasterInSweep_A, !init_done_q |-> !rd_req_valid_o && !wr_req_valid_o)

endmodule
