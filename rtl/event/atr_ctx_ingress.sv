// Feedback ingress of the event lane: skid, decode, stateless checks and the residency stage.
`include "atr_assert.svh"

module atr_ctx_ingress
  import atr_pkg::*;
  import atr_ctx_pkg::*;
  import atr_spill_pkg::spill_event_t;
  import atr_spill_pkg::spill_ev_out_t;
  import atr_spill_pkg::EvReplay;
  import atr_spill_pkg::EvAbsent;
  import atr_spill_pkg::EvFailed;
#(
    parameter int unsigned FlowSpaceLog2 = 12,
    parameter int unsigned Paths = 1,
    parameter bit SpillEn = 1'b0
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         enable_i,
    input  logic          [ TsWidth-1:0] t32_i,
    input  logic          [RttWidth-1:0] max_rtt_i,
    input  logic                         s_fb_tvalid_i,
    output logic                         s_fb_tready_o,
    input  fb_desc_t                     s_fb_tdata_i,
    // checked beats to the spill lookup and lane items back (SpillEn)
    output logic                         ing_valid_o,
    input  logic                         ing_ready_i,
    output spill_event_t                 ing_o,
    input  logic                         lane_valid_i,
    output logic                         lane_ready_o,
    input  spill_ev_out_t                lane_i,
    output logic                         lane_take_o,
    output logic                         replay_o,
    output logic                         out_valid_o,
    input  logic                         out_ready_i,
    output op_t                          out_op_o
);

  typedef struct packed {
    fb_desc_t              desc;
    logic [TsWidth-1:0]    t32;
    logic [OrderWidth-1:0] order;
  } beat_t;

  // STAGE 1 SKID
  // The time is captured with the beat, so the RTT sample uses the handshake cycle. The skid
  // sees a beat only in a cycle where it transfers, because the time changes while a beat waits.
  beat_t                  skid_in;
  beat_t                  beat;
  logic                   skid_ready;
  logic                   beat_valid;
  logic                   beat_ready;
  logic  [OrderWidth-1:0] order_q;

  assign skid_in.desc  = s_fb_tdata_i;
  assign skid_in.t32   = t32_i;
  assign skid_in.order = order_q;
  assign s_fb_tready_o = skid_ready && enable_i;

  // BEAT ORDER
  // Every beat is numbered as it transfers, and telemetry counts the same handshakes, so the
  // number tells it where an event stood at the port after the spill unit has parked it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_q <= '0;
    end else if (s_fb_tvalid_i && s_fb_tready_o) begin
      order_q <= order_q + OrderWidth'(1);
    end
  end

  atr_skid #(
      .WIDTH($bits(beat_t))
  ) u_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (s_fb_tvalid_i && s_fb_tready_o),
      .in_ready_o (skid_ready),
      .in_data_i  (skid_in),
      .out_valid_o(beat_valid),
      .out_ready_i(beat_ready),
      .out_data_o (beat)
  );

  // STAGE 2 DECODE AND STATELESS CHECKS
  logic [TsWidth-1:0] sample;
  logic               flow_range;
  logic               bad_kind;
  logic               bad_path;
  logic               future;
  logic               stale;
  op_t                raw;
  op_t                decoded;

  assign raw = fb_decode(beat.desc, beat.t32);
  assign sample = beat.t32 - beat.desc.ts_echo;
  assign flow_range = (32'(beat.desc.flow) >> FlowSpaceLog2) != 32'd0;
  assign bad_kind = (beat.desc.kind == FbReserved) || (beat.desc.kind > FbProbeReply);
  assign bad_path = 32'(beat.desc.path) >= Paths;
  assign future = raw.sample_valid && sample[TsWidth-1];
  assign stale = raw.sample_valid && !sample[TsWidth-1] && (sample > TsWidth'(max_rtt_i));

  // A rejected op never reaches the filters or the telemetry tap, so its sample is cleared
  // here as in the item that comes back from the spill unit.
  always_comb begin
    decoded              = raw;
    decoded.order        = beat.order;
    decoded.early_reject = flow_range || bad_kind || bad_path || future || stale;
    decoded.sample_valid = decoded.sample_valid && !decoded.early_reject;
    if (flow_range) begin
      decoded.early_cause = RejFlowRange;
    end else if (bad_kind) begin
      decoded.early_cause = RejKind;
    end else if (bad_path) begin
      decoded.early_cause = RejPath;
    end else if (future) begin
      decoded.early_cause = RejTsFuture;
    end else begin
      decoded.early_cause = RejTsStale;
    end
  end

  // STAGE 3 RESIDENCY
  // Without the spill unit every flow is resident and the stage is a plain register. With it
  // the checked beat leaves for the unit's lookup and the stage takes the lane item back.
  logic resident_valid_q;
  op_t  resident_op_q;
  logic resident_ready;
  logic resident_in_valid;
  op_t  resident_in_op;

  assign resident_ready = !resident_valid_q || out_ready_i;

  if (SpillEn) begin : gen_spill
    // The checked beat leaves straight from the skid, because the spill lookup registers it
    // in its first stage. The decoded fields are rebuilt from the item on its way back.
    logic unused_decode;
    assign unused_decode = ^{decoded.kind, decoded.ecn, decoded.retx, decoded.path, decoded.flow,
                             decoded.gen, decoded.seq, decoded.aux, decoded.pos, decoded.t32,
                             decoded.sample_valid, decoded.sample, decoded.early_status,
                             decoded.spill, decoded.timer, decoded.is_cmd, decoded.cmd,
                             decoded.last, decoded.order};

    assign ing_valid_o = beat_valid;
    assign ing_o.desc = beat.desc;
    assign ing_o.t32 = beat.t32;
    assign ing_o.early_reject = decoded.early_reject;
    assign ing_o.early_cause = decoded.early_cause;
    assign ing_o.order = beat.order;
    assign beat_ready = ing_ready_i;

    assign lane_ready_o = resident_ready && enable_i;
    assign resident_in_valid = lane_valid_i && enable_i;
    assign lane_take_o = lane_valid_i && lane_ready_o;
    assign replay_o = lane_take_o && (lane_i.kind == EvReplay);

    // Decode the item again from its own t32, with the verdict of the stateless checks it
    // carries, because a MAX_RTT write since the beat's decode could change a repeated check.
    always_comb begin
      resident_in_op = fb_decode(lane_i.item.desc, lane_i.item.t32);
      resident_in_op.sample_valid = resident_in_op.sample_valid && !lane_i.item.early_reject;
      resident_in_op.early_reject = lane_i.item.early_reject;
      resident_in_op.early_cause = lane_i.item.early_cause;
      resident_in_op.order = lane_i.item.order;
      // A stateless cause comes first, then no flow and spill failure.
      if (!lane_i.item.early_reject && (lane_i.kind == EvAbsent)) begin
        resident_in_op.early_reject = 1'b1;
        resident_in_op.early_cause  = RejNoFlow;
      end else if (!lane_i.item.early_reject && (lane_i.kind == EvFailed)) begin
        resident_in_op.early_reject = 1'b1;
        resident_in_op.early_cause  = RejSpillFailed;
      end
    end
  end else begin : gen_direct
    // STAGE 2 REGISTER
    logic decode_valid_q;
    op_t  decode_op_q;
    logic decode_ready;

    assign beat_ready   = decode_ready;
    assign decode_ready = !decode_valid_q || resident_ready;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        decode_valid_q <= 1'b0;
      end else if (decode_ready) begin
        decode_valid_q <= beat_valid;
      end
    end

    always_ff @(posedge clk_i) begin
      if (decode_ready && beat_valid) begin
        decode_op_q <= decoded;
      end
    end

    assign ing_valid_o       = 1'b0;
    assign ing_o             = '0;
    assign lane_ready_o      = 1'b0;
    assign lane_take_o       = 1'b0;
    assign replay_o          = 1'b0;
    assign resident_in_valid = decode_valid_q;
    assign resident_in_op    = decode_op_q;

    logic unused_lane;
    assign unused_lane = ^{ing_ready_i, lane_valid_i, lane_i};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resident_valid_q <= 1'b0;
    end else if (resident_ready) begin
      resident_valid_q <= resident_in_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (resident_ready && resident_in_valid) begin
      resident_op_q <= resident_in_op;
    end
  end

  assign out_valid_o = resident_valid_q;
  assign out_op_o    = resident_op_q;

  // ASSERTIONS
  `ATR_ASSERT(OutHeld_A, out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_op_o))
  // The stale check follows a MAX_RTT write while the beat waits, so only the beat is held.
  `ATR_ASSERT(IngHeld_A, ing_valid_o && !ing_ready_i |=> ing_valid_o && $stable(ing_o.desc)
                         && $stable(ing_o.t32) && $stable(ing_o.order))
  `ATR_ASSERT(NoBeatBeforeEnable_A, !enable_i |-> !s_fb_tready_o)
  `ATR_ASSERT_KNOWN(OutValidKnown_A, out_valid_o)

endmodule
