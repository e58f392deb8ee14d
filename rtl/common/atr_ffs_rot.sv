// Rotating find-first-set over a flopped bit vector, in groups of 64 with a summary.
`include "atr_assert.svh"

module atr_ffs_rot #(
    parameter int unsigned WIDTH = 4096,
    localparam int unsigned IdxWidth = (WIDTH > 1) ? $clog2(WIDTH) : 1
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic [   WIDTH-1:0] bits_i,   // must come straight from flops
    input  logic                valid_i,
    input  logic [IdxWidth-1:0] ptr_i,
    output logic                valid_o,
    output logic                found_o,
    output logic [IdxWidth-1:0] index_o
);

  localparam int unsigned OffsetWidth = 6;
  localparam int unsigned GroupWidth = 1 << OffsetWidth;
  localparam int unsigned Groups = (WIDTH + GroupWidth - 1) / GroupWidth;
  localparam int unsigned GroupIdxWidth = (Groups > 1) ? $clog2(Groups) : 1;
  localparam int unsigned ScanWidth = 2 * Groups;
  localparam int unsigned ScanIdxWidth = $clog2(ScanWidth);
  localparam int unsigned PadIdxWidth = GroupIdxWidth + OffsetWidth;

  logic [Groups*GroupWidth-1:0] padded;
  logic [      PadIdxWidth-1:0] ptr_pad;
  logic [    GroupIdxWidth-1:0] ptr_group;
  logic [      OffsetWidth-1:0] ptr_offset;

  assign padded     = (Groups * GroupWidth)'(bits_i);
  assign ptr_pad    = PadIdxWidth'(ptr_i);
  assign ptr_group  = ptr_pad[PadIdxWidth-1:OffsetWidth];
  assign ptr_offset = ptr_pad[OffsetWidth-1:0];

  // STAGE 1 SUMMARY
  // The pointer's own group counts only from the pointer up, so bits below the pointer are
  // reached when the scan wraps round to that group a second time.
  logic [    Groups-1:0] summary;
  logic [GroupWidth-1:0] head_word;
  logic                  head_any;

  for (genvar g = 0; g < Groups; g++) begin : gen_summary
    assign summary[g] = |padded[g*GroupWidth+:GroupWidth];
  end

  assign head_word = padded[ptr_group*GroupWidth+:GroupWidth];
  assign head_any  = |(head_word & ({GroupWidth{1'b1}} << ptr_offset));

  logic                     s1_valid_q;
  logic [       Groups-1:0] s1_summary_q;
  logic                     s1_head_any_q;
  logic [GroupIdxWidth-1:0] s1_group_q;
  logic [  OffsetWidth-1:0] s1_offset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      s1_summary_q  <= summary;
      s1_head_any_q <= head_any;
      s1_group_q    <= ptr_group;
      s1_offset_q   <= ptr_offset;
    end
  end

  // STAGE 2 GROUP SCAN
  logic [   ScanWidth-1:0] scan;
  logic [   ScanWidth-1:0] scan_masked;
  logic                    scan_any;
  logic [ScanIdxWidth-1:0] scan_index;
  logic [      Groups-1:0] head_select;

  always_comb begin
    head_select = '0;
    head_select[s1_group_q] = 1'b1;
    scan = {s1_summary_q, (s1_summary_q & ~head_select) | (head_select & {Groups{s1_head_any_q}})};
    for (int unsigned k = 0; k < ScanWidth; k++) begin
      scan_masked[k] = scan[k] && (k >= 32'(s1_group_q));
    end
  end

  atr_ffs #(
      .WIDTH(ScanWidth)
  ) u_group_ffs (
      .bits_i (scan_masked),
      .any_o  (scan_any),
      .index_o(scan_index)
  );

  logic                     s2_valid_q;
  logic                     s2_any_q;
  logic [GroupIdxWidth-1:0] s2_group_q;
  logic                     s2_head_q;
  logic [  OffsetWidth-1:0] s2_offset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_any_q    <= scan_any;
      s2_head_q   <= (32'(scan_index) == 32'(s1_group_q));
      s2_offset_q <= s1_offset_q;
      if (32'(scan_index) >= Groups) begin
        s2_group_q <= GroupIdxWidth'(32'(scan_index) - Groups);
      end else begin
        s2_group_q <= GroupIdxWidth'(scan_index);
      end
    end
  end

  // STAGE 3 BIT SCAN
  // The group word is read again here, two cycles after the summary. A bit cleared in
  // between can make this stage find nothing, which is reported as not found.
  logic [ GroupWidth-1:0] word;
  logic                   word_any;
  logic [OffsetWidth-1:0] word_index;

  assign word = padded[s2_group_q*GroupWidth+:GroupWidth] &
                (s2_head_q ? ({GroupWidth{1'b1}} << s2_offset_q) : {GroupWidth{1'b1}});

  atr_ffs #(
      .WIDTH(GroupWidth)
  ) u_bit_ffs (
      .bits_i (word),
      .any_o  (word_any),
      .index_o(word_index)
  );

  logic                valid_q;
  logic                found_q;
  logic [IdxWidth-1:0] index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      found_q <= 1'b0;
    end else begin
      valid_q <= s2_valid_q;
      found_q <= s2_valid_q && s2_any_q && word_any;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      index_q <= IdxWidth'({s2_group_q, word_index});
    end
  end

  assign valid_o = valid_q;
  assign found_o = found_q;
  assign index_o = index_q;

  // ASSERTIONS
  `ATR_ASSUME(PointerRange_M, valid_i |-> 32'(ptr_i) < WIDTH)
  `ATR_ASSERT(FoundOnlyWhenValid_A, found_o |-> valid_o)
  `ATR_ASSERT(IndexRange_A, found_o |-> 32'(index_o) < WIDTH)
  `ATR_ASSERT(GroupRange_A, s2_valid_q && s2_any_q |-> 32'(s2_group_q) < Groups)
  `ATR_ASSERT(Latency_A, valid_o |-> $past(valid_i, 3))
  `ATR_COVER(Wrapped_C, s1_valid_q && scan_any && 32'(scan_index) >= Groups)

endmodule
