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

    // commands, answered by the handshake
    input  logic       cmd_valid_i,
    output logic       cmd_ready_o,
    input  spill_cmd_t cmd_i,
    output spill_cmd_e cmd_verdict_o,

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

  localparam int unsigned IdRows = 1 << IdRowWidth;
  localparam int unsigned ResWidth = $bits(spill_res_t);
  localparam int unsigned FetchCountWidth = FetchIdxWidth + 1;
  localparam int unsigned FetchBufAddrWidth = FetchIdxWidth + BeatIdxWidth;
  localparam int unsigned OutDepth = 2;
  localparam int unsigned OutCountWidth = 2;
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
  logic                                   base_locked;
  logic [              AxilDataWidth-1:0] error_reg;
  logic [                  FlowIdWidth:0] live_count;
  logic                                   write_base_lo;
  logic                                   write_base_hi;
  logic                                   write_retry;

  assign base_locked = (live_count != '0) || (fetch_used != '0) || (wb_used != '0);
  assign write_base_lo = (reg_write_addr_i == RegSpillBaseLo) && !base_locked;
  assign write_base_hi = (reg_write_addr_i == RegSpillBaseHi) && !base_locked;
  assign write_retry = (reg_write_addr_i == RegSpillRetry);
  assign reg_write_hit_o = write_base_lo || write_base_hi || write_retry;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_q  <= '0;
      retry_q <= SpillRetryReset;
    end else if (reg_write_i) begin
      if (write_base_lo) begin
        base_q[31:RecordOffsetBits] <= reg_wdata_i[31:RecordOffsetBits];
      end
      if (write_base_hi) begin
        base_q[AxiAddrWidth-1:32] <= reg_wdata_i;
      end
      if (write_retry) begin
        retry_q <= reg_wdata_i[RetryWidth-1:0];
      end
    end
  end

  always_comb begin
    reg_read_hit_o = 1'b1;
    reg_rdata_o    = '0;
    case (reg_read_addr_i)
      RegSpillBaseLo: reg_rdata_o = {base_q[31:RecordOffsetBits], RecordOffsetBits'(0)};
      RegSpillBaseHi: reg_rdata_o = base_q[AxiAddrWidth-1:32];
      RegSpillRetry: reg_rdata_o = AxilDataWidth'(retry_q);
      RegSpillStatus: begin
        reg_rdata_o[4:0]   = fetch_used;
        reg_rdata_o[11:8]  = wb_used;
        reg_rdata_o[24:16] = park_used;
      end
      RegSpillRecorded: reg_rdata_o = AxilDataWidth'(recorded);
      RegSpillError: reg_rdata_o = error_reg;
      default: reg_read_hit_o = 1'b0;
    endcase
  end

  // ID STATE AND RESIDENCY TABLES
  // Each stream and the control sequencer read their own copy, and every copy takes the
  // same writes. Only the sweep and the control sequencer write them.
  logic                         id_we;
  logic       [ IdRowWidth-1:0] id_waddr_q;
  logic       [  IdRowBits-1:0] id_wdata;
  logic                         res_we;
  logic       [  SlotWidth-1:0] res_waddr_q;
  spill_res_t                   res_wdata;
  logic                         ctl_id_we;
  logic       [  IdRowBits-1:0] ctl_id_wdata;
  logic                         ctl_res_we;
  spill_res_t                   ctl_res_wdata;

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

  assign id_we     = sweep_q || ctl_id_we;
  assign id_wdata  = ctl_id_wdata;
  assign res_we    = sweep_q || ctl_res_we;
  assign res_wdata = ctl_res_wdata;

  // Each write address bit drives the macros of three copies, so it comes straight from a
  // register. The sequencer writes two cycles after it picks a job at the earliest, and the
  // register has taken the job's flow by then.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      id_waddr_q  <= '0;
      res_waddr_q <= '0;
    end else if (sweep_q) begin
      id_waddr_q  <= IdRowWidth'(sweep_index_q + 1'b1);
      res_waddr_q <= sweep_index_q + 1'b1;
    end else begin
      id_waddr_q  <= id_row(job_flow);
      res_waddr_q <= slot_of(job_flow);
    end
  end

  atr_sram_1r1w #(
      .DEPTH      (IdRows),
      .WIDTH      (IdRowBits),
      .WRITE_FIRST(1'b1)
  ) u_id_ev (
      .clk_i  (clk_i),
      .re_i   (ev_take),
      .raddr_i(id_row(ev_i.desc.flow)),
      .rdata_o(ev_id_rdata),
      .we_i   (id_we),
      .waddr_i(id_waddr_q),
      .wdata_i(id_wdata)
  );

  atr_sram_1r1w #(
      .DEPTH      (IdRows),
      .WIDTH      (IdRowBits),
      .WRITE_FIRST(1'b1)
  ) u_id_db (
      .clk_i  (clk_i),
      .re_i   (db_take),
      .raddr_i(id_row(db_i.flow)),
      .rdata_o(db_id_rdata),
      .we_i   (id_we),
      .waddr_i(id_waddr_q),
      .wdata_i(id_wdata)
  );

  atr_sram_1r1w #(
      .DEPTH      (IdRows),
      .WIDTH      (IdRowBits),
      .WRITE_FIRST(1'b1)
  ) u_id_ctl (
      .clk_i  (clk_i),
      .re_i   (ctl_read),
      .raddr_i(id_row(job_flow)),
      .rdata_o(ctl_id_rdata),
      .we_i   (id_we),
      .waddr_i(id_waddr_q),
      .wdata_i(id_wdata)
  );

  atr_sram_1r1w #(
      .DEPTH      (SpillSlots),
      .WIDTH      (ResWidth),
      .WRITE_FIRST(1'b1)
  ) u_res_ev (
      .clk_i  (clk_i),
      .re_i   (ev_take),
      .raddr_i(slot_of(ev_i.desc.flow)),
      .rdata_o(ev_res_rdata),
      .we_i   (res_we),
      .waddr_i(res_waddr_q),
      .wdata_i(res_wdata)
  );

  atr_sram_1r1w #(
      .DEPTH      (SpillSlots),
      .WIDTH      (ResWidth),
      .WRITE_FIRST(1'b1)
  ) u_res_db (
      .clk_i  (clk_i),
      .re_i   (db_take),
      .raddr_i(slot_of(db_i.flow)),
      .rdata_o(db_res_rdata),
      .we_i   (res_we),
      .waddr_i(res_waddr_q),
      .wdata_i(res_wdata)
  );

  atr_sram_1r1w #(
      .DEPTH      (SpillSlots),
      .WIDTH      (ResWidth),
      .WRITE_FIRST(1'b1)
  ) u_res_ctl (
      .clk_i  (clk_i),
      .re_i   (ctl_read),
      .raddr_i(slot_of(job_flow)),
      .rdata_o(ctl_res_rdata),
      .we_i   (res_we),
      .waddr_i(res_waddr_q),
      .wdata_i(res_wdata)
  );

  // generation and write-backs since create of the flow in each slot
  logic                wbc_we;
  logic [        31:0] wbc_wdata;
  logic [        31:0] wbc_rdata;
  logic [GenWidth-1:0] gen_wdata;
  logic [GenWidth-1:0] gen_rdata;

  atr_sram_1r1w #(
      .DEPTH(SpillSlots),
      .WIDTH(GenWidth + 32)
  ) u_writebacks (
      .clk_i  (clk_i),
      .re_i   (ctl_read),
      .raddr_i(slot_of(job_flow)),
      .rdata_o({gen_rdata, wbc_rdata}),
      .we_i   (wbc_we),
      .waddr_i(slot_of(job_flow)),
      .wdata_i({gen_wdata, wbc_wdata})
  );

  // FETCH ENTRIES
  logic         [              FetchEntries-1:0] fe_valid;
  fetch_phase_e                                  fe_phase     [  FetchEntries];
  logic         [               FlowIdWidth-1:0] fe_flow      [  FetchEntries];
  logic         [              FetchEntries-1:0] fe_held;
  logic         [                  PosWidth-1:0] fe_count     [  FetchEntries];
  logic         [                  GenWidth-1:0] fe_gen       [  FetchEntries];
  logic         [              FetchEntries-1:0] fe_in_phase  [             9];
  logic         [           FetchCountWidth-1:0] back_used;
  logic         [            SpillWbEntries-1:0] wb_busy;
  logic         [            SpillWbEntries-1:0] wb_unsettled;
  logic         [               FlowIdWidth-1:0] wb_flow      [SpillWbEntries];
  logic                                          free_any;
  logic         [             FetchIdxWidth-1:0] free_index;
  logic                                          rd_error;
  logic                                          fbuf_re;
  logic         [FetchIdxWidth+BeatIdxWidth-1:0] fbuf_raddr;
  logic         [              AxiDataWidth-1:0] fbuf_rdata;

  // A flow whose evicted rows or bitmap bit are still to come takes no fetch entry, so the
  // bit is never set after the entry has cleared it.
  function automatic logic unsettled(logic [FlowIdWidth-1:0] flow,
                                     logic [SpillWbEntries-1:0] pending,
                                     logic [FlowIdWidth-1:0] flows[SpillWbEntries]);
    logic hit;
    hit = 1'b0;
    for (int unsigned w = 0; w < SpillWbEntries; w++) begin
      hit |= pending[w] && flows[w] == flow;
    end
    return hit;
  endfunction

  // ALLOCATION
  // One fetch entry is taken per cycle: a command first, then the event stream, doorbells and
  // the scanner. A pending command keeps other takes off its slot, and a command that found
  // no free entry keeps the next one for itself.
  logic                   alloc_ev_req;
  logic                   alloc_db_req;
  logic                   alloc_ctl_req;
  logic                   alloc_scan_req;
  logic                   alloc_ev;
  logic                   alloc_db;
  logic                   alloc_ctl;
  logic                   alloc_scan;
  logic                   alloc;
  logic [FlowIdWidth-1:0] alloc_flow;
  logic                   ctl_cmd_active;
  logic [  SlotWidth-1:0] cmd_slot;
  logic                   ev_slot_blocked;
  logic                   db_slot_blocked;
  logic                   scan_slot_blocked;
  logic [FlowIdWidth-1:0] ev_flow;
  logic [FlowIdWidth-1:0] db_flow;
  logic [FlowIdWidth-1:0] scan_flow;
  logic                   scan_cand;
  logic                   ctl_clear_req;
  logic                   ctl_reserve;


  assign ev_slot_blocked = (ctl_cmd_active && slot_of(
      ev_flow
  ) == cmd_slot) || unsettled(
      ev_flow, wb_unsettled, wb_flow
  );
  assign db_slot_blocked = (ctl_cmd_active && slot_of(
      db_flow
  ) == cmd_slot) || unsettled(
      db_flow, wb_unsettled, wb_flow
  );
  assign scan_slot_blocked = (ctl_cmd_active && slot_of(
      scan_flow
  ) == cmd_slot) || unsettled(
      scan_flow, wb_unsettled, wb_flow
  );

  assign alloc_ctl = alloc_ctl_req && free_any;
  assign alloc_ev = alloc_ev_req && free_any && !alloc_ctl_req && !ctl_reserve;
  assign alloc_db = alloc_db_req && free_any && !alloc_ctl_req && !ctl_reserve && !alloc_ev_req;
  assign alloc_scan = alloc_scan_req && free_any && !alloc_ctl_req && !ctl_reserve &&
                      !alloc_ev_req && !alloc_db_req && !ctl_clear_req;
  assign alloc = alloc_ev || alloc_db || alloc_ctl || alloc_scan;
  always_comb begin
    alloc_flow = scan_flow;
    if (alloc_ev) begin
      alloc_flow = ev_flow;
    end else if (alloc_db) begin
      alloc_flow = db_flow;
    end else if (alloc_ctl) begin
      alloc_flow = job_flow;
    end
  end

  // EVENT LOOKUP
  // Stage B holds the beat with its ID state and residency. Both are patched by the table
  // write of the current cycle, so a decision never uses a value older than that write.
  logic           evb_valid_q;
  logic           evb_fresh_q;
  spill_event_t   evb_item_q;
  id_state_e      evb_state_q;
  spill_res_t     evb_res_q;
  id_state_e      evb_state;
  spill_res_t     evb_res;
  fe_match_t      evb_match;
  logic           evb_pass;
  spill_ev_kind_e evb_kind;
  logic           evb_park;
  logic           evb_need_alloc;
  logic           evb_stall;
  logic           evb_done;
  logic           park_free;
  logic           ev_out_room;
  logic           hold_streams;
  logic           replay_valid;
  spill_event_t   replay_item;

  assign ev_flow = evb_item_q.desc.flow;

  always_comb begin
    evb_state = evb_fresh_q ? id_field(ev_id_rdata, ev_flow) : evb_state_q;
    evb_res   = evb_fresh_q ? ev_res_rdata : evb_res_q;
    if (ctl_id_we && id_row(job_flow) == id_row(ev_flow)) begin
      evb_state = id_field(ctl_id_wdata, ev_flow);
    end
    if (ctl_res_we && slot_of(job_flow) == slot_of(ev_flow)) begin
      evb_res = ctl_res_wdata;
    end
  end

  assign evb_match = fe_match(ev_flow, fe_valid, fe_flow);

  always_comb begin
    evb_pass       = 1'b0;
    evb_kind       = EvNew;
    evb_park       = 1'b0;
    evb_need_alloc = 1'b0;
    evb_stall      = 1'b0;
    if (!evb_valid_q) begin
      evb_stall = 1'b0;
    end else if (evb_item_q.early_reject) begin
      evb_pass = 1'b1;
    end else if (evb_state == IdAbsent) begin
      evb_pass = 1'b1;
      evb_kind = EvAbsent;
    end else if (evb_state == IdFailed) begin
      evb_pass = 1'b1;
      evb_kind = EvFailed;
    end else if (evb_match.id_hit) begin
      evb_park  = park_free;
      evb_stall = !park_free;
    end else if (evb_res.resident && evb_res.tag == tag_of(ev_flow)) begin
      evb_pass = 1'b1;
    end else if (evb_match.slot_other || ev_slot_blocked || !park_free) begin
      evb_stall = 1'b1;
    end else begin
      evb_need_alloc = 1'b1;
      evb_park       = alloc_ev;
      evb_stall      = !alloc_ev;
    end
  end

  assign alloc_ev_req = evb_valid_q && evb_need_alloc;
  assign evb_done = evb_valid_q && (evb_pass ? (ev_out_room && !replay_valid) : evb_park);
  assign ev_ready_o = init_done_q && (!evb_valid_q || evb_done);
  assign ev_take = ev_valid_i && ev_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evb_valid_q <= 1'b0;
      evb_fresh_q <= 1'b0;
      evb_item_q  <= '0;
      evb_state_q <= IdAbsent;
      evb_res_q   <= '0;
    end else begin
      evb_state_q <= evb_state;
      evb_res_q   <= evb_res;
      evb_fresh_q <= ev_take;
      if (ev_take) begin
        evb_valid_q <= 1'b1;
        evb_item_q  <= ev_i;
      end else if (evb_done) begin
        evb_valid_q <= 1'b0;
      end
    end
  end

  // EVENT OUTPUT
  // Replays go first. Nothing enters while an evict waits for the output to drain. An event
  // that finds the queue empty goes to the lane in the same cycle, so a hit leaves one cycle
  // after its beat, and the queue keeps it only while the lane is not ready.
  logic                              ev_push;
  logic                              ev_in_ready;
  logic          [OutCountWidth-1:0] ev_out_count;
  spill_ev_out_t                     ev_push_data;
  logic                              replay_take;
  logic                              ev_queue_valid;
  spill_ev_out_t                     ev_queue_data;
  logic                              ev_bypass;

  assign ev_out_room = ev_in_ready && !hold_streams;
  assign replay_take = replay_valid && ev_out_room;
  assign ev_push = replay_take || (evb_done && evb_pass);
  assign ev_bypass = ev_push && !ev_queue_valid && ev_out_ready_i;
  always_comb begin
    ev_push_data.kind = evb_kind;
    ev_push_data.item = evb_item_q;
    if (replay_take) begin
      ev_push_data.kind = EvReplay;
      ev_push_data.item = replay_item;
    end
  end

  atr_fifo #(
      .DEPTH(OutDepth),
      .WIDTH($bits(spill_ev_out_t))
  ) u_ev_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (ev_push && !ev_bypass),
      .in_ready_o (ev_in_ready),
      .in_data_i  (ev_push_data),
      .out_valid_o(ev_queue_valid),
      .out_ready_i(ev_out_ready_i),
      .out_data_o (ev_queue_data),
      .count_o    (ev_out_count)
  );

  assign ev_out_valid_o = ev_queue_valid || ev_push;
  assign ev_out_o       = ev_queue_valid ? ev_queue_data : ev_push_data;

  // DOORBELL LOOKUP
  logic       dbb_valid_q;
  logic       dbb_fresh_q;
  db_desc_t   dbb_item_q;
  id_state_e  dbb_state_q;
  spill_res_t dbb_res_q;
  id_state_e  dbb_state;
  spill_res_t dbb_res;
  fe_match_t  dbb_match;
  logic       dbb_pass;
  logic       dbb_not_live;
  logic       dbb_merge;
  logic       dbb_need_alloc;
  logic       dbb_stall;
  logic       dbb_done;
  logic       db_out_room;

  assign db_flow = dbb_item_q.flow;

  always_comb begin
    dbb_state = dbb_fresh_q ? id_field(db_id_rdata, db_flow) : dbb_state_q;
    dbb_res   = dbb_fresh_q ? db_res_rdata : dbb_res_q;
    if (ctl_id_we && id_row(job_flow) == id_row(db_flow)) begin
      dbb_state = id_field(ctl_id_wdata, db_flow);
    end
    if (ctl_res_we && slot_of(job_flow) == slot_of(db_flow)) begin
      dbb_res = ctl_res_wdata;
    end
  end

  assign dbb_match = fe_match(db_flow, fe_valid, fe_flow);

  always_comb begin
    dbb_pass       = 1'b0;
    dbb_not_live   = 1'b0;
    dbb_merge      = 1'b0;
    dbb_need_alloc = 1'b0;
    dbb_stall      = 1'b0;
    if (!dbb_valid_q) begin
      dbb_stall = 1'b0;
    end else if (dbb_state != IdLive) begin
      dbb_pass     = 1'b1;
      dbb_not_live = 1'b1;
    end else if (dbb_match.id_hit) begin
      if (fe_phase[dbb_match.id_index] == FeInstall) begin
        dbb_stall = 1'b1;
      end else if (fe_phase[dbb_match.id_index] == FeReplay) begin
        dbb_pass = 1'b1;
      end else begin
        dbb_merge = 1'b1;
      end
    end else if (dbb_res.resident && dbb_res.tag == tag_of(db_flow)) begin
      dbb_pass = 1'b1;
    end else if (dbb_match.slot_other || db_slot_blocked) begin
      dbb_stall = 1'b1;
    end else begin
      dbb_need_alloc = 1'b1;
      dbb_stall      = !alloc_db;
    end
  end

  assign alloc_db_req = dbb_valid_q && dbb_need_alloc;
  assign dbb_done = dbb_valid_q && (dbb_pass ? db_out_room : (dbb_merge || alloc_db));
  assign db_ready_o = init_done_q && (!dbb_valid_q || dbb_done);
  assign db_take = db_valid_i && db_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dbb_valid_q <= 1'b0;
      dbb_fresh_q <= 1'b0;
      dbb_item_q  <= '0;
      dbb_state_q <= IdAbsent;
      dbb_res_q   <= '0;
    end else begin
      dbb_state_q <= dbb_state;
      dbb_res_q   <= dbb_res;
      dbb_fresh_q <= db_take;
      if (db_take) begin
        dbb_valid_q <= 1'b1;
        dbb_item_q  <= db_i;
      end else if (dbb_done) begin
        dbb_valid_q <= 1'b0;
      end
    end
  end

  logic                     db_in_ready;
  logic [OutCountWidth-1:0] db_out_count;

  assign db_out_room = db_in_ready && !hold_streams;

  atr_fifo #(
      .DEPTH(OutDepth),
      .WIDTH($bits(spill_db_out_t))
  ) u_db_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (dbb_done && dbb_pass),
      .in_ready_o (db_in_ready),
      .in_data_i  ({dbb_not_live, dbb_item_q}),
      .out_valid_o(db_out_valid_o),
      .out_ready_i(db_out_ready_i),
      .out_data_o (db_out_o),
      .count_o    (db_out_count)
  );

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
      .append_entry_i    (evb_match.id_hit ? evb_match.id_index : free_index),
      .append_item_i     (evb_item_q),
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

  assign serve_ready = fe_in_phase[FeReplay] | fe_in_phase[FeDrop];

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
  logic                        scan_op_valid;
  logic                        scan_op_set;
  logic      [FlowIdWidth-1:0] scan_op_flow;
  logic                        wb_set_valid;
  logic                        wb_set_ready;
  logic      [FlowIdWidth-1:0] wb_set_flow;
  logic                        ctl_clear_grant;
  logic                        scan_take;
  logic                        scan_skip;
  fe_match_t                   scan_match;

  // Takes clear their flow's bit first, then evicted flows with work set theirs.
  always_comb begin
    scan_op_valid   = 1'b1;
    scan_op_set     = 1'b0;
    scan_op_flow    = alloc_flow;
    wb_set_ready    = 1'b0;
    ctl_clear_grant = 1'b0;
    if (alloc) begin
      scan_op_valid = 1'b1;
    end else if (wb_set_valid) begin
      scan_op_set  = 1'b1;
      scan_op_flow = wb_set_flow;
      wb_set_ready = 1'b1;
    end else if (ctl_clear_req) begin
      scan_op_flow    = job_flow;
      ctl_clear_grant = 1'b1;
    end else begin
      scan_op_valid = 1'b0;
    end
  end

  assign scan_match = fe_match(scan_flow, fe_valid, fe_flow);
  assign alloc_scan_req = scan_cand && (back_used < FetchCountWidth'(FetchBackMax)) &&
                          !scan_match.id_hit && !scan_match.slot_other && !scan_slot_blocked;
  assign scan_take = alloc_scan;
  assign scan_skip = scan_cand && !alloc && !wb_set_valid && !ctl_clear_req &&
                     (scan_match.id_hit || scan_match.slot_other);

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
      .cand_take_i  (scan_take),
      .cand_skip_i  (scan_skip),
      .scan_enable_i(back_used < FetchCountWidth'(FetchBackMax)),
      .res_valid_i  (ctl_res_we),
      .res_set_i    (ctl_res_wdata.resident),
      .res_slot_i   (res_waddr_q),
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
      .fe_in_phase_o  (fe_in_phase),
      .used_o         (fetch_used),
      .back_used_o    (back_used),
      .free_any_o     (free_any),
      .free_index_o   (free_index),
      .alloc_i        (alloc),
      .alloc_flow_i   (alloc_flow),
      .alloc_back_i   (alloc_scan),
      .alloc_held_i   (alloc_db),
      .alloc_count_i  (dbb_item_q.count),
      .alloc_gen_i    (alloc_db ? dbb_item_q.gen : alloc_ev ? evb_item_q.desc.gen : '0),
      .merge_i        (dbb_valid_q && dbb_merge),
      .merge_index_i  (dbb_match.id_index),
      .merge_count_i  (dbb_item_q.count),
      .merge_gen_i    (dbb_item_q.gen),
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
    cnt_inc_o[CntFbHeld]      = evb_valid_q && evb_stall;
    cnt_inc_o[CntDbHeld]      = dbb_valid_q && dbb_stall;
  end

  logic unused_match;
  assign unused_match = ^scan_match.id_index;

  // CHECKS
  `ATR_ASSERT(SweepWriteData_A, sweep_q |-> ctl_id_wdata == '0 && ctl_res_wdata == '0)
  `ATR_ASSERT(SweepWriteAddr_A,
              sweep_q |-> id_waddr_q == IdRowWidth'(sweep_index_q) && res_waddr_q == sweep_index_q)
  `ATR_ASSERT(IdWriteAddr_A, ctl_id_we |-> id_waddr_q == id_row(job_flow))
  `ATR_ASSERT(ResWriteAddr_A, ctl_res_we |-> res_waddr_q == slot_of(job_flow))
  `ATR_ASSERT(NoStreamInSweep_A, !init_done_q |-> !ev_ready_o && !db_ready_o)
  `ATR_ASSERT(NoMasterInSweep_A, !init_done_q |-> !rd_req_valid_o && !wr_req_valid_o)
  `ATR_ASSERT(OneAllocPerCycle_A, $onehot0({alloc_ev, alloc_db, alloc_ctl, alloc_scan}))
  `ATR_ASSERT(AllocNewId_A, alloc |-> !fe_match(alloc_flow, fe_valid, fe_flow).id_hit)
  `ATR_ASSERT(AllocFreeSlot_A, alloc |-> !fe_match(alloc_flow, fe_valid, fe_flow).slot_other)
  `ATR_ASSERT(BackBound_A, back_used <= FetchCountWidth'(FetchBackMax))
  `ATR_ASSERT(EvOutNoOverflow_A, ev_push |-> ev_in_ready)
  `ATR_ASSERT(EvHeld_A, ev_out_valid_o && !ev_out_ready_i |=> ev_out_valid_o && $stable(ev_out_o))
  `ATR_ASSERT(ParkedBelongToFetch_A, evb_park |-> evb_match.id_hit || alloc_ev)
  `ATR_ASSERT(DrainHoldsOutputs_A, hold_streams |-> !(evb_done && evb_pass) && !replay_take)

endmodule
