// Shadow and active copies of the congestion profiles with their register word layout.
`include "atr_assert.svh"

module atr_csr_profiles
  import atr_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        write_i,
    input  logic     [ProfileWidth-1:0] write_profile_i,
    input  logic     [             3:0] write_word_i,
    input  logic     [            31:0] write_data_i,
    input  logic     [ NumProfiles-1:0] commit_i,
    input  logic     [ProfileWidth-1:0] read_profile_i,
    input  logic     [             3:0] read_word_i,
    output logic     [            31:0] shadow_rdata_o,
    output logic     [            31:0] active_rdata_o,
    output profile_t                    profile_o      [NumProfiles]
);

  // WORD OFFSETS (in words)
  localparam logic [3:0] WordControl = 4'd0;
  localparam logic [3:0] WordAiBeta = 4'd1;
  localparam logic [3:0] WordTarget = 4'd2;
  localparam logic [3:0] WordWndInit = 4'd3;
  localparam logic [3:0] WordWndFloor = 4'd4;
  localparam logic [3:0] WordWndCeil = 4'd5;
  localparam logic [3:0] WordInitRtt = 4'd6;
  localparam logic [3:0] WordRateMin = 4'd7;
  localparam logic [3:0] WordRateMax = 4'd8;
  localparam logic [3:0] WordMinWindow = 4'd9;
  localparam logic [3:0] WordBurst = 4'd10;
  localparam logic [3:0] WordTokens = 4'd11;
  localparam logic [3:0] WordRto = 4'd12;
  localparam logic [3:0] WordProbe = 4'd13;

  profile_t shadow_q[NumProfiles];
  profile_t active_q[NumProfiles];

  // WORD LAYOUT
  function automatic logic [31:0] word_of(profile_t profile, logic [3:0] word);
    logic [31:0] value;
    value = '0;
    case (word)
      WordControl: begin
        value[31]    = profile.valid;
        value[18:15] = profile.alpha_shift;
        value[14:12] = profile.clamp_shift;
        value[11:9]  = profile.srtt_shift;
        value[8:4]   = profile.quantum_log2;
        value[3:0]   = profile.mtu_log2;
      end
      WordAiBeta: begin
        value[23:16] = profile.beta;
        value[15:0]  = profile.ai;
      end
      WordTarget:    value[23:0] = profile.target_ns;
      WordWndInit:   value[23:0] = profile.wnd_init;
      WordWndFloor:  value[23:0] = profile.wnd_floor;
      WordWndCeil:   value[23:0] = profile.wnd_ceil;
      WordInitRtt:   value[23:0] = profile.init_rtt_ns;
      WordRateMin:   value = profile.rate_min;
      WordRateMax:   value = profile.rate_max;
      WordMinWindow: value = profile.min_window_ns;
      WordBurst:     value[23:0] = profile.burst_cycles;
      WordTokens: begin
        value[12:8] = profile.tb_shift;
        value[7:0]  = profile.tb_depth;
      end
      WordRto:       value = profile.rto_ns;
      WordProbe:     value = profile.probe_ns;
      default:       value = '0;
    endcase
    return value;
  endfunction

  function automatic profile_t with_word(profile_t profile, logic [3:0] word, logic [31:0] data);
    profile_t result;
    result = profile;
    case (word)
      WordControl: begin
        result.valid        = data[31];
        result.alpha_shift  = data[18:15];
        result.clamp_shift  = data[14:12];
        result.srtt_shift   = data[11:9];
        result.quantum_log2 = data[8:4];
        result.mtu_log2     = data[3:0];
      end
      WordAiBeta: begin
        result.beta = data[23:16];
        result.ai   = data[15:0];
      end
      WordTarget:    result.target_ns = data[23:0];
      WordWndInit:   result.wnd_init = data[23:0];
      WordWndFloor:  result.wnd_floor = data[23:0];
      WordWndCeil:   result.wnd_ceil = data[23:0];
      WordInitRtt:   result.init_rtt_ns = data[23:0];
      WordRateMin:   result.rate_min = data;
      WordRateMax:   result.rate_max = data;
      WordMinWindow: result.min_window_ns = data;
      WordBurst:     result.burst_cycles = data[23:0];
      WordTokens: begin
        result.tb_shift = data[12:8];
        result.tb_depth = data[7:0];
      end
      WordRto:       result.rto_ns = data;
      WordProbe:     result.probe_ns = data;
      default:       result = profile;
    endcase
    return result;
  endfunction

  // STORAGE
  // The bus serves one access at a time, so a shadow write and a commit never meet in one cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned p = 0; p < NumProfiles; p++) begin
        shadow_q[p] <= '0;
        active_q[p] <= '0;
      end
    end else begin
      for (int unsigned p = 0; p < NumProfiles; p++) begin
        if (write_i && write_profile_i == ProfileWidth'(p)) begin
          shadow_q[p] <= with_word(shadow_q[p], write_word_i, write_data_i);
        end
        if (commit_i[p]) begin
          active_q[p] <= shadow_q[p];
        end
      end
    end
  end

  // READ
  always_comb begin
    shadow_rdata_o = word_of(shadow_q[read_profile_i], read_word_i);
    active_rdata_o = word_of(active_q[read_profile_i], read_word_i);
  end

  for (genvar p = 0; p < NumProfiles; p++) begin : gen_out
    assign profile_o[p] = active_q[p];
  end

  // ASSERTIONS
  `ATR_ASSERT(WriteWordMapped_A, write_i |-> write_word_i <= WordProbe)
  `ATR_ASSERT(NoWriteWithCommit_A, !(write_i && commit_i != '0))

endmodule
