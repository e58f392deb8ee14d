// Stateful event verdict of the first modify stage, with the sequence map and rate bucket.
`include "atr_assert.svh"

module atr_sanitize
  import atr_pkg::*;
  import atr_ctx_pkg::*;
#(
    parameter int unsigned Paths = 1
) (
    // Whole records come in, and the verdict needs only some of their fields.
    // verilator lint_off UNUSEDSIGNAL
    input  op_t                         op_i,
    input  flow_row_t                   flow_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic      [   PosWidth-1:0] completed_i,
    input  logic      [   PosWidth-1:0] granted_i,
    input  logic      [   SeqWidth-1:0] seq_ahead_i,
    input  logic      [ TokenWidth-1:0] tb_depth_i,
    input  logic      [            4:0] tb_shift_i,
    output logic                        accept_o,
    output reject_e                     cause_o,
    output logic                        seq_valid_o,
    output logic      [   SeqWidth-1:0] seq_hi_o,
    output logic      [SeqMapWidth-1:0] seq_map_o,
    output logic      [ TokenWidth-1:0] tokens_o,
    output logic      [    TsWidth-1:0] tb_stamp_o,
    output logic                        advanced_o
);

  localparam int unsigned AgeWidth = $clog2(SeqMapWidth);

  // IDENTITY
  logic no_flow;
  logic bad_gen;
  logic bad_path;

  assign no_flow  = !flow_i.live || (flow_i.flow != op_i.flow);
  assign bad_gen  = flow_i.gen != op_i.gen;
  assign bad_path = {1'b0, op_i.path} >= flow_i.npaths;

  // SEQUENCE WINDOW
  logic [SeqWidth-1:0] delta;
  logic [SeqWidth-1:0] age;
  logic                ahead;
  logic                seq_window;
  logic                seq_dup;

  assign delta = op_i.seq - flow_i.seq_hi;
  assign ahead = !delta[SeqWidth-1] && (delta != '0);
  assign age   = -delta;

  always_comb begin
    seq_window = 1'b0;
    seq_dup    = 1'b0;
    if (flow_i.seq_valid) begin
      if (ahead) begin
        seq_window = delta > seq_ahead_i;
      end else if (age >= SeqWidth'(SeqMapWidth)) begin
        seq_window = 1'b1;
      end else begin
        seq_dup = flow_i.seq_map[age[AgeWidth-1:0]];
      end
    end
  end

  // BYTES CHECK
  logic [PosWidth-1:0] done_delta;
  logic [PosWidth-1:0] room;
  logic                is_ack_nack;
  logic                forward;
  logic                bad_bytes;

  assign is_ack_nack = (op_i.kind == FbAck) || (op_i.kind == FbNack);
  assign done_delta  = op_i.pos - completed_i;
  assign room        = granted_i - completed_i;
  assign forward     = !done_delta[PosWidth-1] && (done_delta != '0);
  assign bad_bytes   = is_ack_nack && forward && (done_delta > room);

  // RATE BUCKET
  logic [TsWidth-1:0] elapsed;
  logic [TsWidth-1:0] shifted;
  logic [TokenWidth-1:0] add;
  logic [TokenWidth:0] sum;
  logic [TokenWidth-1:0] avail;
  logic bucket_on;
  logic bad_rate;

  assign bucket_on = tb_depth_i != '0;
  assign elapsed   = op_i.t32 - flow_i.tb_stamp;
  assign shifted   = elapsed >> tb_shift_i;
  assign add       = (shifted > TsWidth'(255)) ? TokenWidth'(255) : shifted[TokenWidth-1:0];
  assign sum       = {1'b0, flow_i.tokens} + {1'b0, add};
  assign avail     = (sum > {1'b0, tb_depth_i}) ? tb_depth_i : sum[TokenWidth-1:0];
  assign bad_rate  = bucket_on && (avail == '0);

  // VERDICT IN CAUSE ORDER
  always_comb begin
    accept_o = 1'b0;
    cause_o  = RejFlowRange;
    if (op_i.early_reject) begin
      cause_o = op_i.early_cause;
    end else if (no_flow) begin
      cause_o = RejNoFlow;
    end else if (bad_gen) begin
      cause_o = RejGen;
    end else if (bad_path) begin
      cause_o = RejPath;
    end else if (seq_window) begin
      cause_o = RejSeqWindow;
    end else if (seq_dup) begin
      cause_o = RejDuplicate;
    end else if (bad_bytes) begin
      cause_o = RejBytes;
    end else if (bad_rate) begin
      cause_o = RejRate;
    end else begin
      accept_o = 1'b1;
    end
  end

  // STATE OF AN ACCEPTED EVENT
  always_comb begin
    seq_valid_o = 1'b1;
    seq_hi_o    = flow_i.seq_hi;
    seq_map_o   = flow_i.seq_map;
    if (!flow_i.seq_valid) begin
      seq_hi_o  = op_i.seq;
      seq_map_o = SeqMapWidth'(1);
    end else if (ahead) begin
      seq_hi_o = op_i.seq;
      seq_map_o = (delta >= SeqWidth'(SeqMapWidth)) ? SeqMapWidth'(1) :
          ((flow_i.seq_map << delta[AgeWidth-1:0]) | SeqMapWidth'(1));
    end else begin
      seq_map_o = flow_i.seq_map | (SeqMapWidth'(1) << age[AgeWidth-1:0]);
    end
  end

  assign tokens_o   = bucket_on ? avail - TokenWidth'(1) : flow_i.tokens;
  assign tb_stamp_o = (bucket_on && (add != '0)) ? op_i.t32 : flow_i.tb_stamp;
  assign advanced_o = is_ack_nack && forward;

  `ATR_STATIC_ASSERT(PathCount_A, Paths >= 1 && Paths <= MaxPaths)

endmodule
