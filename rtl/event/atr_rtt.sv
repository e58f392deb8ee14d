// RTT, ECN and epoch filters of one path for an accepted feedback event.
module atr_rtt
  import atr_pkg::*;
(
    input  logic       [         2:0] kind_i,
    input  logic                      ecn_i,
    input  logic                      sample_valid_i,
    input  logic       [RttWidth-1:0] sample_i,
    input  logic       [ TsWidth-1:0] t32_i,
    input  rtt_state_t                state_i,
    input  profile_t                  profile_i,
    output rtt_state_t                state_o,
    output logic                      epoch_o,
    output logic                      ecn_seen_o
);

  localparam int unsigned LimitWidth = RttWidth + 7;
  localparam int unsigned SrttSumWidth = SrttWidth + 8;
  localparam int unsigned AlphaSumWidth = AlphaWidth + 16;
  localparam logic [SrttWidth-1:0] SrttFloor = SrttWidth'(16);

  // EFFECTIVE SHIFTS
  logic [2:0] srtt_shift;
  logic [3:0] alpha_shift;

  assign srtt_shift  = (profile_i.srtt_shift == '0) ? 3'd1 : profile_i.srtt_shift;
  assign alpha_shift = (profile_i.alpha_shift == '0) ? 4'd1 : profile_i.alpha_shift;

  // SAMPLE CLAMP
  logic [LimitWidth-1:0] limit;
  logic [  RttWidth-1:0] sample_clamped;

  assign limit = LimitWidth'(state_i.srtt[SrttWidth-1:4]) << profile_i.clamp_shift;
  assign sample_clamped = (LimitWidth'(sample_i) > limit) ? limit[RttWidth-1:0] : sample_i;

  // WINDOWED MINIMUM
  logic [TsWidth-1:0] min_age;
  logic               min_take;

  assign min_age  = t32_i - state_i.min_stamp;
  assign min_take = (sample_clamped <= state_i.rtt_min) || (min_age > profile_i.min_window_ns);

  // SRTT AVERAGE
  // The average is formed as ((srtt << k) - srtt + (sample << 4)) >> k, which equals the
  // signed form srtt + ((sample << 4) - srtt) >>> k but never goes negative.
  logic [SrttSumWidth-1:0] srtt_sum;
  logic [SrttSumWidth-1:0] srtt_avg;
  logic [   SrttWidth-1:0] srtt_next;

  assign srtt_sum = (SrttSumWidth'(state_i.srtt) << srtt_shift) - SrttSumWidth'(state_i.srtt) +
                    (SrttSumWidth'(sample_clamped) << 4);
  assign srtt_avg = srtt_sum >> srtt_shift;
  assign srtt_next = (srtt_avg < SrttSumWidth'(SrttFloor)) ? SrttFloor : srtt_avg[SrttWidth-1:0];

  // ECN FRACTION
  logic                     ecn_kind;
  logic                     mark;
  logic [AlphaSumWidth-1:0] alpha_sum;
  logic [AlphaSumWidth-1:0] alpha_avg;

  assign ecn_kind = (kind_i == FbAck) || (kind_i == FbCnp);
  assign mark = ecn_kind && ((kind_i == FbCnp) || ecn_i);
  assign alpha_sum = (AlphaSumWidth'(state_i.alpha) << alpha_shift) -
                     AlphaSumWidth'(state_i.alpha) + (mark ? AlphaSumWidth'(16'hFFFF) : '0);
  assign alpha_avg = alpha_sum >> alpha_shift;

  // EPOCH
  logic [TsWidth-1:0] epoch_age;

  assign epoch_age  = t32_i - state_i.epoch_start;
  assign epoch_o    = (kind_i == FbAck) && (epoch_age >= TsWidth'(state_i.srtt[SrttWidth-1:4]));
  assign ecn_seen_o = state_i.ecn_seen || mark;

  // NEXT STATE
  always_comb begin
    state_o = state_i;

    if (sample_valid_i) begin
      state_o.srtt = srtt_next;
      if (min_take) begin
        state_o.rtt_min   = sample_clamped;
        state_o.min_stamp = t32_i;
      end
    end

    if (ecn_kind) begin
      state_o.alpha = alpha_avg[AlphaWidth-1:0];
    end
    state_o.ecn_seen = ecn_seen_o;

    if (epoch_o) begin
      state_o.epoch_start = t32_i;
      state_o.ecn_seen    = 1'b0;
    end
  end

  logic unused_bits;
  assign unused_bits = ^{profile_i, alpha_avg[AlphaSumWidth-1:AlphaWidth], 1'b0};

endmodule
