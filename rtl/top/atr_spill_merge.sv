// Spill op fan-out to the lanes, evict beat merge and the spill unit's attention requests.
`include "atr_assert.svh"

module atr_spill_merge
  import atr_pkg::*;
  import atr_sched_pkg::db_install_t;
  import atr_sched_pkg::EvictEntryWidth;
  import atr_spill_pkg::*;
#(
    parameter int unsigned Paths = 1
) (
    input logic clk_i,
    input logic rst_ni,

    // evict op from the unit
    input  logic         evict_valid_i,
    output logic         evict_ready_o,
    input  spill_evict_t evict_i,

    // evict op to the event lane and the doorbell path
    output logic                               ctx_evict_valid_o,
    input  logic                               ctx_evict_ready_i,
    output spill_evict_t                       ctx_evict_o,
    output logic                               db_evict_valid_o,
    input  logic                               db_evict_ready_i,
    output logic         [    FlowIdWidth-1:0] db_evict_flow_o,
    output logic         [EvictEntryWidth-1:0] db_evict_entry_o,

    // evict beats of both lanes, merged for the unit
    input  logic              ctx_beat_valid_i,
    output logic              ctx_beat_ready_o,
    input  spill_evict_beat_t ctx_beat_i,
    input  logic              sched_beat_valid_i,
    output logic              sched_beat_ready_o,
    input  spill_evict_beat_t sched_beat_i,
    output logic              beat_valid_o,
    output spill_evict_beat_t beat_o,

    // install beats from the unit
    input  logic                install_valid_i,
    output logic                install_ready_o,
    input  spill_install_beat_t install_i,

    // install beats to the lanes, and beat 0 to the doorbell path
    output logic                ctx_install_valid_o,
    input  logic                ctx_install_ready_i,
    output spill_install_beat_t ctx_install_o,
    output logic                sched_install_valid_o,
    input  logic                sched_install_ready_i,
    output spill_install_beat_t sched_install_o,
    output logic                db_install_valid_o,
    input  logic                db_install_ready_i,
    output db_install_t         db_install_o,
    input  logic                install_done_i,         // the grant lane's install has retired

    // attention of the unit, merged into the grant lane's two attention ports
    input  logic                 attn_valid_i,
    input  logic [SlotWidth-1:0] attn_slot_i,
    input  logic [          1:0] lane_atn_valid_i,
    input  logic [SlotWidth-1:0] lane_atn_slot_i [2],
    output logic [          1:0] atn_valid_o,
    output logic [SlotWidth-1:0] atn_slot_o      [2]
);

  localparam int unsigned AttnDepth = FetchEntries;
  localparam int unsigned AttnCountWidth = $clog2(AttnDepth + 1);
  localparam logic [BeatIdxWidth-1:0] LastBeat = BeatIdxWidth'(RecordBeats - 1);

  `ATR_STATIC_ASSERT(PathCount_A, Paths >= 1 && Paths <= MaxPaths)
  `ATR_STATIC_ASSERT(EntryWidth_A, EvictEntryWidth == WbIdxWidth)

  // EVICT FAN-OUT
  // Each side sees the op only when the other can take it too, so both accept it in one cycle.
  assign ctx_evict_valid_o = evict_valid_i && db_evict_ready_i;
  assign ctx_evict_o       = evict_i;
  assign db_evict_valid_o  = evict_valid_i && ctx_evict_ready_i;
  assign db_evict_flow_o   = evict_i.flow;
  assign db_evict_entry_o  = evict_i.entry;
  assign evict_ready_o     = ctx_evict_ready_i && db_evict_ready_i;

  // EVICT BEAT MERGE
  logic                             pair_valid;
  spill_evict_beat_t                pair;
  // verilator lint_off UNUSEDSIGNAL
  spill_record_t                    beat_view;  // only the C and G fields are read
  // verilator lint_on UNUSEDSIGNAL
  logic              [PosWidth-1:0] completed_q                                    [Paths];
  logic              [PosWidth-1:0] granted_q                                      [Paths];
  logic              [   Paths-1:0] path_inflight;
  logic                             out_valid_q;
  spill_evict_beat_t                out_q;

  assign pair_valid         = ctx_beat_valid_i && sched_beat_valid_i;
  assign ctx_beat_ready_o   = pair_valid;
  assign sched_beat_ready_o = pair_valid;

  always_comb begin
    pair = ctx_beat_i;
    pair.data = ctx_beat_i.data | sched_beat_i.data;
    pair.work = (pair.beat == LastBeat) && (ctx_beat_i.work || sched_beat_i.work ||
        (|path_inflight));
  end

  // The merged beat placed at its position in the record, all other bits 0
  always_comb begin
    beat_view = '0;
    beat_view[pair.beat*AxiDataWidth+:AxiDataWidth] = pair.data;
  end

  // INFLIGHT FROM THE RECORD
  // C and G are collected from the merged beats, so both come from the same record. The GRANTED
  // entries end in beat 14, and the comparison on the last beat reads only the registers.
  always_ff @(posedge clk_i) begin
    if (pair_valid) begin
      for (int unsigned p = 0; p < Paths; p++) begin
        completed_q[p] <= ((pair.beat == '0) ? '0 : completed_q[p]) |
            beat_view.body.flow.completed[p];
        granted_q[p] <= ((pair.beat == '0) ? '0 : granted_q[p]) | beat_view.body.granted[p].granted;
      end
    end
  end

  always_comb begin
    for (int unsigned p = 0; p < Paths; p++) begin
      path_inflight[p] = completed_q[p] != granted_q[p];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= pair_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pair_valid) begin
      out_q <= pair;
    end
  end

  assign beat_valid_o = out_valid_q;
  assign beat_o       = out_q;

  // INSTALL FAN-OUT
  // Beat 0 also goes to the doorbell path. Each taker sees the beat only when every other
  // taker of that beat is ready. The unit's handshake of the last beat waits until the grant
  // lane has retired the install, so parked events replay on restored GRANTED entries and the
  // slot's next evict comes after the flow's attention.
  // verilator lint_off UNUSEDSIGNAL
  spill_head_t install_head;  // the doorbell path takes the generation and count only
  // verilator lint_on UNUSEDSIGNAL
  logic        install_first;
  logic        install_last;
  logic        install_offer;
  logic        db_take_ready;
  logic        lanes_ready;
  logic        last_held_q;  // the lanes have the last beat, the unit waits for the install

  assign install_head = spill_head_t'(install_i.data[HeadBits-1:0]);
  assign install_first = install_i.beat == '0;
  assign install_last = install_i.beat == LastBeat;
  assign install_offer = install_valid_i && !last_held_q;
  assign db_take_ready = !install_first || db_install_ready_i;
  assign lanes_ready = ctx_install_ready_i && sched_install_ready_i && db_take_ready;

  assign ctx_install_valid_o = install_offer && sched_install_ready_i && db_take_ready;
  assign ctx_install_o = install_i;
  assign sched_install_valid_o = install_offer && ctx_install_ready_i && db_take_ready;
  assign sched_install_o = install_i;
  assign db_install_valid_o = install_offer && install_first && ctx_install_ready_i &&
      sched_install_ready_i;
  assign install_ready_o = last_held_q ? install_done_i : (lanes_ready && !install_last);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_held_q <= 1'b0;
    end else if (install_offer && lanes_ready && install_last) begin
      last_held_q <= 1'b1;
    end else if (install_done_i) begin
      last_held_q <= 1'b0;
    end
  end

  always_comb begin
    db_install_o            = '0;
    db_install_o.flow       = install_i.flow;
    db_install_o.gen        = install_head.gen;
    db_install_o.count      = install_head.count;
    db_install_o.held_valid = install_i.held_valid;
    db_install_o.held_gen   = install_i.held_gen;
    db_install_o.held_count = install_i.held_count;
  end

  // ATTENTION
  // The unit's requests wait in a queue and take a port in a cycle when that port is idle. Every
  // install and evict leaves an idle cycle on the doorbell path's port, and at most one request
  // per fetch entry is outstanding, so the queue cannot overflow.
  logic                      attn_push_ready;
  logic                      attn_head_valid;
  logic [     SlotWidth-1:0] attn_head;
  logic                      attn_pop;
  logic                      attn_to_db;
  logic [AttnCountWidth-1:0] attn_count;

  atr_fifo #(
      .DEPTH(AttnDepth),
      .WIDTH(SlotWidth)
  ) u_attn_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (attn_valid_i),
      .in_ready_o (attn_push_ready),
      .in_data_i  (attn_slot_i),
      .out_valid_o(attn_head_valid),
      .out_ready_i(attn_pop),
      .out_data_o (attn_head),
      .count_o    (attn_count)
  );

  assign attn_to_db = !lane_atn_valid_i[1];
  assign attn_pop   = attn_head_valid && (!lane_atn_valid_i[1] || !lane_atn_valid_i[0]);

  always_comb begin
    atn_valid_o = lane_atn_valid_i;
    atn_slot_o  = lane_atn_slot_i;
    if (attn_head_valid && attn_to_db) begin
      atn_valid_o[1] = 1'b1;
      atn_slot_o[1]  = attn_head;
    end else if (attn_head_valid && !lane_atn_valid_i[0]) begin
      atn_valid_o[0] = 1'b1;
      atn_slot_o[0]  = attn_head;
    end
  end

  logic unused_count;
  assign unused_count = ^attn_count;

  // ASSERTIONS
  `ATR_ASSERT(AttnRoom_A, attn_valid_i |-> attn_push_ready)
  `ATR_ASSERT(
      BeatsAligned_A,
      pair_valid |-> ctx_beat_i.beat == sched_beat_i.beat && ctx_beat_i.entry == sched_beat_i.entry)
  `ATR_ASSERT(EvictBoth_A,
              (ctx_evict_valid_o && ctx_evict_ready_i) == (db_evict_valid_o && db_evict_ready_i))
  `ATR_ASSERT(InstallDoneHeld_A, install_done_i |-> last_held_q && install_valid_i && install_last)
  `ATR_ASSERT(
      InstallDbFirstBeat_A,
      db_install_valid_o && db_install_ready_i |-> install_valid_i && install_ready_o && install_first)

endmodule
