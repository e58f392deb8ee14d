// Feedback ingress of the event lane: skid, decode, stateless checks and the residency stage.
`include "atr_assert.svh"

module atr_ctx_ingress
  import atr_pkg::*;
  import atr_ctx_pkg::*;
#(
    parameter int unsigned FlowSpaceLog2 = 12,
    parameter int unsigned Paths = 1
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    enable_i,
    input  logic     [ TsWidth-1:0] t32_i,
    input  logic     [RttWidth-1:0] max_rtt_i,
    input  logic                    s_fb_tvalid_i,
    output logic                    s_fb_tready_o,
    input  fb_desc_t                s_fb_tdata_i,
    output logic                    out_valid_o,
    input  logic                    out_ready_i,
    output op_t                     out_op_o
);

  typedef struct packed {
    fb_desc_t           desc;
    logic [TsWidth-1:0] t32;
  } beat_t;

  // STAGE 1 SKID
  // The time is captured with the beat, so the RTT sample uses the handshake cycle. The skid
  // sees a beat only in a cycle where it transfers, because the time changes while a beat waits.
  beat_t skid_in;
  beat_t beat;
  logic  skid_ready;
  logic  beat_valid;
  logic  beat_ready;

  assign skid_in.desc  = s_fb_tdata_i;
  assign skid_in.t32   = t32_i;
  assign s_fb_tready_o = skid_ready && enable_i;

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
  logic               sample_taken;
  logic               flow_range;
  logic               bad_kind;
  logic               bad_path;
  logic               future;
  logic               stale;
  op_t                decoded;

  assign sample = beat.t32 - beat.desc.ts_echo;
  assign sample_taken = ((beat.desc.kind == FbAck) || (beat.desc.kind == FbProbeReply))
      && !beat.desc.retx;
  assign flow_range = (32'(beat.desc.flow) >> FlowSpaceLog2) != 32'd0;
  assign bad_kind = (beat.desc.kind == FbReserved) || (beat.desc.kind > FbProbeReply);
  assign bad_path = 32'(beat.desc.path) >= Paths;
  assign future = sample_taken && sample[TsWidth-1];
  assign stale = sample_taken && !sample[TsWidth-1] && (sample > TsWidth'(max_rtt_i));

  always_comb begin
    decoded              = '0;
    decoded.kind         = beat.desc.kind;
    decoded.ecn          = beat.desc.ecn;
    decoded.retx         = beat.desc.retx;
    decoded.path         = beat.desc.path;
    decoded.flow         = beat.desc.flow;
    decoded.gen          = beat.desc.gen;
    decoded.seq          = beat.desc.seq;
    decoded.aux          = beat.desc.aux;
    decoded.pos          = beat.desc.pos;
    decoded.t32          = beat.t32;
    decoded.sample_valid = sample_taken && !future && !stale;
    decoded.sample       = sample[RttWidth-1:0];
    decoded.early_reject = flow_range || bad_kind || bad_path || future || stale;
    decoded.early_status = CplOk;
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

  logic decode_valid_q;
  op_t  decode_op_q;
  logic decode_ready;

  assign beat_ready = decode_ready;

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

  // STAGE 3 RESIDENCY
  // Kept as a plain register in this build, where every flow is resident.
  logic resident_valid_q;
  op_t  resident_op_q;
  logic resident_ready;

  assign resident_ready = !resident_valid_q || out_ready_i;
  assign decode_ready   = !decode_valid_q || resident_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resident_valid_q <= 1'b0;
    end else if (resident_ready) begin
      resident_valid_q <= decode_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (resident_ready && decode_valid_q) begin
      resident_op_q <= decode_op_q;
    end
  end

  assign out_valid_o = resident_valid_q;
  assign out_op_o    = resident_op_q;

  // ASSERTIONS
  `ATR_ASSERT(OutHeld_A, out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_op_o))
  `ATR_ASSERT(NoBeatBeforeEnable_A, !enable_i |-> !s_fb_tready_o)
  `ATR_ASSERT_KNOWN(OutValidKnown_A, out_valid_o)

endmodule
