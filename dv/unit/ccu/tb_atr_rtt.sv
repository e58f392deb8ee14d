// Path filters against the reference model over random and corner inputs.
module tb_atr_rtt;

  import atr_pkg::*;
  import atr_model_pkg::*;
  import atr_tb_pkg::*;

  localparam int unsigned Vectors = 200000;

  logic       [         2:0] kind;
  logic                      ecn;
  logic                      sample_valid;
  logic       [RttWidth-1:0] sample;
  logic       [ TsWidth-1:0] t32;
  rtt_state_t                state;
  profile_t                  profile;
  rtt_state_t                state_out;
  logic                      epoch;
  logic                      ecn_seen;

  atr_rtt u_dut (
      .kind_i        (kind),
      .ecn_i         (ecn),
      .sample_valid_i(sample_valid),
      .sample_i      (sample),
      .t32_i         (t32),
      .state_i       (state),
      .profile_i     (profile),
      .state_o       (state_out),
      .epoch_o       (epoch),
      .ecn_seen_o    (ecn_seen)
  );

  function automatic logic [31:0] pick32(input logic [31:0] top);
    unique case ($urandom_range(
        0, 7
    ))
      0: return 0;
      1: return top;
      2: return 1;
      3: return top - 1;
      4: return $urandom_range(0, 255) & top;
      default: return $urandom() & top;
    endcase
  endfunction

  initial begin
    rtt_state_t  exp_state;
    bit          exp_epoch;
    bit          exp_ecn_seen;
    int unsigned kinds_seen   [8];
    int unsigned epochs;
    int unsigned clips;

    epochs = 0;
    clips = 0;
    kinds_seen = '{default: 0};

    for (int unsigned n = 0; n < Vectors; n++) begin
      kind = 3'($urandom_range(0, 7));
      ecn = 1'($urandom());
      sample_valid = 1'($urandom());
      sample = RttWidth'(pick32(32'hFF_FFFF));
      t32 = pick32(32'hFFFF_FFFF);
      profile = '0;
      profile.srtt_shift = 3'($urandom());
      profile.alpha_shift = 4'($urandom());
      profile.clamp_shift = 3'($urandom());
      profile.min_window_ns = pick32(32'hFFFF_FFFF);
      state.srtt = SrttWidth'(($urandom_range(0, 3) == 0) ? 32'd16 : pick32(32'h0FFF_FFFF));
      state.rtt_min = RttWidth'(pick32(32'hFF_FFFF));
      state.alpha = AlphaWidth'(pick32(32'hFFFF));
      state.ecn_seen = 1'($urandom());
      // Stamps near t32 so that both sides of the epoch and window tests are reached.
      state.min_stamp = ($urandom_range(0, 1) == 0) ? pick32(32'hFFFF_FFFF) :
          t32 - 32'($urandom_range(0, 4000));
      state.epoch_start = ($urandom_range(0, 1) == 0) ? pick32(32'hFFFF_FFFF) :
          t32 - (32'(state.srtt >> 4) + 32'($urandom_range(0, 4)) - 32'd2);
      if ($urandom_range(0, 3) == 0) begin
        state.srtt = '1;
      end
      #1;
      m_rtt_update(fb_kind_e'(kind), ecn, sample_valid, int'(sample), int'(t32), state, profile,
                   exp_state, exp_epoch, exp_ecn_seen);
      check(state_out == exp_state, $sformatf(
            "vector %0d kind %0d: state %h, expected %h", n, kind, state_out, exp_state));
      check(epoch == exp_epoch, $sformatf("vector %0d: epoch %0b, expected %0b", n, epoch, exp_epoch
            ));
      check(ecn_seen == exp_ecn_seen, $sformatf(
            "vector %0d: ecn_seen %0b, expected %0b", n, ecn_seen, exp_ecn_seen));
      kinds_seen[kind]++;
      epochs += int'(exp_epoch);
      if (sample_valid && 64'(sample) > ((64'(state.srtt) >> 4) << profile.clamp_shift)) begin
        clips++;
      end
    end

    // COVERAGE OF THE STIMULUS
    check(epochs > Vectors / 50, $sformatf("only %0d epoch decisions", epochs));
    check(clips > Vectors / 50, $sformatf("only %0d clamped samples", clips));
    for (int k = 0; k < 8; k++) begin
      check(kinds_seen[k] > Vectors / 20, $sformatf("kind %0d seen %0d times", k, kinds_seen[k]));
    end
    report();
  end

endmodule
