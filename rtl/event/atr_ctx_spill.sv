// Evict and install ops of the event lane: micro-op source, record capture and beat streams.
`include "atr_assert.svh"

module atr_ctx_spill
  import atr_pkg::*;
  import atr_ctx_pkg::*;
  import atr_spill_pkg::spill_evict_t;
  import atr_spill_pkg::spill_evict_beat_t;
  import atr_spill_pkg::spill_install_beat_t;
  import atr_spill_pkg::spill_record_t;
  import atr_spill_pkg::RecordBeats;
  import atr_spill_pkg::BeatIdxWidth;
  import atr_spill_pkg::WbIdxWidth;
#(
    parameter int unsigned Paths = 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,
    input logic [TsWidth-1:0] t32_i,
    // evict ops and their record beats
    input logic evict_valid_i,
    output logic evict_ready_o,
    input spill_evict_t evict_i,
    output logic evict_beat_valid_o,
    input logic evict_beat_ready_i,
    output spill_evict_beat_t evict_beat_o,
    // install beats
    input logic install_valid_i,
    output logic install_ready_o,
    input spill_install_beat_t install_i,
    // feedback that reached the lane before an evict
    input logic fb_waiting_i,
    input logic fb_issue_i,
    input logic lane_take_i,
    // micro-ops to the arbiter
    output logic op_valid_o,
    input logic op_ready_i,
    output op_t op_o,
    // restored rows for the read stage
    input logic [PathWidth-1:0] iss_path_i,
    output flow_row_t inst_flow_o,
    output path_row_t inst_path_o,
    output granted_t inst_granted_o[Paths],
    input logic rd_leave_i,  // last install op leaves read
    output logic published_o,  // last install op publishes
    input logic grant_installed_i,  // the grant lane's install has retired
    output logic fence_o,
    output logic [FlowIdWidth-1:0] fence_flow_o,
    output logic evict_open_o,  // the lane holds an evict none of whose beats has left
    output logic [FlowIdWidth-1:0] evict_flow_o,
    // publish
    // verilator lint_off UNUSEDSIGNAL
    input stage_t pub_i,
    // verilator lint_on UNUSEDSIGNAL
    input image_t pub_img_i
);

  localparam int unsigned BeatBits = $bits(spill_record_t) / RecordBeats;
  localparam logic [BeatIdxWidth-1:0] LastBeat = BeatIdxWidth'(RecordBeats - 1);
  localparam logic [PathWidth-1:0] LastPath = PathWidth'(Paths - 1);

  // EVICT OP
  // The op waits for a feedback op that reached the lane before it, so it issues behind every
  // earlier op of the slot. It stays busy until its last beat has left.
  logic                             evict_busy_q;
  logic                             evict_pending_q;
  logic                             evict_wait_q;
  logic          [   PathWidth-1:0] evict_path_q;
  logic          [ FlowIdWidth-1:0] evict_flow_q;
  logic          [  WbIdxWidth-1:0] evict_entry_q;
  logic                             evict_take;
  logic                             evict_issue;
  logic                             beat_valid_q;
  logic          [BeatIdxWidth-1:0] beat_q;
  logic                             beat_take;
  logic                             evict_pub;
  logic                             work_q;
  logic                             work;
  spill_record_t                    evict_record_q;

  assign evict_ready_o = enable_i && !evict_busy_q;
  assign evict_take    = evict_valid_i && evict_ready_o;
  assign evict_issue   = op_valid_o && op_ready_i && evict_pending_q;
  assign beat_take     = beat_valid_q && evict_beat_ready_i;
  assign evict_pub     = pub_i.valid && (pub_i.op.spill == SpillEvict);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evict_busy_q    <= 1'b0;
      evict_pending_q <= 1'b0;
      evict_wait_q    <= 1'b0;
      evict_path_q    <= '0;
      evict_flow_q    <= '0;
      evict_entry_q   <= '0;
      beat_valid_q    <= 1'b0;
      beat_q          <= '0;
    end else begin
      if (evict_take) begin
        evict_busy_q    <= 1'b1;
        evict_pending_q <= 1'b1;
        evict_wait_q    <= fb_waiting_i || lane_take_i;
        evict_path_q    <= '0;
        evict_flow_q    <= evict_i.flow;
        evict_entry_q   <= evict_i.entry;
      end else if (fb_issue_i) begin
        evict_wait_q <= 1'b0;
      end
      if (evict_issue) begin
        evict_path_q <= evict_path_q + PathWidth'(1);
        if (evict_path_q == LastPath) begin
          evict_pending_q <= 1'b0;
        end
      end
      if (evict_pub && pub_i.op.last) begin
        beat_valid_q <= 1'b1;
        beat_q       <= '0;
      end else if (beat_take) begin
        beat_q <= beat_q + BeatIdxWidth'(1);
        if (beat_q == LastBeat) begin
          beat_valid_q <= 1'b0;
          evict_busy_q <= 1'b0;
        end
      end
    end
  end

  // EVICT RECORD
  // Only the lane's own fields are filled. The evict cleared live on its way, and the record
  // keeps the flow live for the install.
  always_comb begin
    work = 1'b0;
    for (int unsigned p = 0; p < Paths; p++) begin
      work |= pub_img_i.flow.health[p] == HealthProbing;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evict_record_q <= '0;
      work_q         <= 1'b0;
    end else if (evict_take) begin
      evict_record_q <= '0;
      work_q         <= 1'b0;
    end else if (evict_pub) begin
      evict_record_q.body.path[pub_i.op.path] <= pub_img_i.path;
      if (pub_i.op.path == '0) begin
        evict_record_q.body.flow      <= pub_img_i.flow;
        evict_record_q.body.flow.live <= 1'b1;
        work_q                        <= work;
      end
    end else if (beat_take) begin
      evict_record_q <= spill_record_t'(evict_record_q >> BeatBits);
    end
  end

  assign evict_beat_valid_o = beat_valid_q;

  always_comb begin
    evict_beat_o       = '0;
    evict_beat_o.entry = evict_entry_q;
    evict_beat_o.beat  = beat_q;
    evict_beat_o.work  = (beat_q == LastBeat) && work_q;
    evict_beat_o.data  = evict_record_q[BeatBits-1:0];
  end

  // INSTALL BEATS
  // The record is kept until the last install op has left the read stage, which takes the
  // rows at issue and the GRANTED entries for its timer check.
  logic                             install_full_q;
  logic                             install_pending_q;
  logic          [BeatIdxWidth-1:0] install_beat_q;
  logic          [   PathWidth-1:0] install_path_q;
  logic          [ FlowIdWidth-1:0] install_flow_q;
  logic                             install_take;
  logic                             install_issue;
  logic                             fence_q;  // one install at a time, so one slot
  spill_record_t                    install_record_q;

  assign install_ready_o = enable_i && !install_full_q && !fence_q;
  assign install_take    = install_valid_i && install_ready_o;
  assign install_issue   = op_valid_o && op_ready_i && !evict_pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      install_full_q    <= 1'b0;
      install_pending_q <= 1'b0;
      install_beat_q    <= '0;
      install_path_q    <= '0;
      install_flow_q    <= '0;
    end else begin
      if (install_take) begin
        install_beat_q <= install_i.last ? '0 : install_beat_q + BeatIdxWidth'(1);
        if (install_i.last) begin
          install_full_q    <= 1'b1;
          install_pending_q <= 1'b1;
          install_path_q    <= '0;
          install_flow_q    <= install_i.flow;
        end
      end
      if (install_issue) begin
        install_path_q <= install_path_q + PathWidth'(1);
        if (install_path_q == LastPath) begin
          install_pending_q <= 1'b0;
        end
      end
      if (rd_leave_i) begin
        install_full_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (install_take) begin
      install_record_q[install_i.beat*BeatBits+:BeatBits] <= install_i.data;
    end
  end

  assign inst_flow_o = install_record_q.body.flow;
  assign inst_path_o = install_record_q.body.path[iss_path_i];

  for (genvar p = 0; p < Paths; p++) begin : gen_granted
    assign inst_granted_o[p] = install_record_q.body.granted[p];
  end

  // The grant lane's fields, the header and the path rows above the build's count are not
  // the lane's.
  logic unused_record;
  assign unused_record = ^{install_record_q.head, install_record_q.body.pace,
                           install_record_q.pad, install_i.held_valid, install_i.held_count,
                           install_i.held_gen};

  // SLOT FENCE
  // From the issue of the last install op until the grant lane has retired its own install,
  // no other op of the slot issues. Replays and timer checks read GRANTED, which the grant lane
  // restores only after this lane has published.
  assign published_o = pub_i.valid && (pub_i.op.spill == SpillInstall) && pub_i.op.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fence_q <= 1'b0;
    end else if (install_issue && install_path_q == LastPath) begin
      fence_q <= 1'b1;
    end else if (grant_installed_i) begin
      fence_q <= 1'b0;
    end
  end

  assign fence_o      = fence_q;
  assign fence_flow_o = install_flow_q;
  assign evict_open_o = evict_busy_q && (beat_q == '0);
  assign evict_flow_o = evict_flow_q;

  // MICRO-OPS
  // One op per path of the build, path 0 first. An evict goes ahead of an install, which may
  // be for the same slot.
  always_comb begin
    op_o       = '0;
    op_o.t32   = t32_i;
    op_valid_o = 1'b0;
    if (evict_pending_q) begin
      op_valid_o = !evict_wait_q;
      op_o.spill = SpillEvict;
      op_o.flow  = evict_flow_q;
      op_o.path  = evict_path_q;
      op_o.last  = evict_path_q == LastPath;
    end else begin
      op_valid_o = install_pending_q;
      op_o.spill = SpillInstall;
      op_o.flow  = install_flow_q;
      op_o.path  = install_path_q;
      op_o.last  = install_path_q == LastPath;
    end
  end

  // ASSERTIONS
  `ATR_ASSERT(BeatHeld_A,
              evict_beat_valid_o && !evict_beat_ready_i |=> evict_beat_valid_o && $stable
              (evict_beat_o))
  `ATR_ASSERT(
      InstallBeatInOrder_A,
      install_take |-> install_i.beat == install_beat_q && install_i.last == (install_i.beat == LastBeat))
  `ATR_ASSERT(EvictPublishInOrder_A, evict_pub |-> evict_busy_q && !beat_valid_q)
  `ATR_ASSERT(InstallLeavesOnce_A, rd_leave_i |-> install_full_q && !install_pending_q)
  `ATR_ASSERT(FenceReleasedOnce_A, grant_installed_i |-> fence_q && !install_pending_q)
  `ATR_ASSERT_KNOWN(OpValidKnown_A, op_valid_o)

  `ATR_STATIC_ASSERT(BeatWidth_A, BeatBits == $bits(evict_beat_o.data))

endmodule
