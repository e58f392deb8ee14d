// Single-port SRAM with one-cycle read latency.
`include "atr_assert.svh"

module atr_sram_sp #(
    parameter int unsigned DEPTH = 1024,
    parameter int unsigned WIDTH = 32,
    localparam int unsigned AddrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                 clk_i,
    input  logic                 req_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [    WIDTH-1:0] wdata_i,
    output logic [    WIDTH-1:0] rdata_o
);

  // rdata_o is defined only in the cycle after a read. Callers must not rely on it holding,
  // because the PDK macros do not promise that.

  // MACRO SHAPES
  // Layout builds define ATR_SRAM_MACROS and tile the array over the fakeram7 macros. The
  // cost of a macro is its LEF outline grown by the 2 um placement halo on every side, plus
  // 50 um^2, in units of 10 nm squared. The fixed part keeps a narrow array from being cut
  // into many thin macros.
  typedef struct packed {
    int unsigned wide;            // shape of the leading columns
    int unsigned narrow;          // shape of the trailing columns, same depth
    int unsigned wide_columns;
    int unsigned narrow_columns;
  } plan_t;

  localparam int unsigned Shapes = 9;
  localparam int unsigned Halo = 400;  // 2 um on both sides
  localparam int unsigned Overhead = 500_000;

  function automatic int unsigned shape_depth(int unsigned index);
    case (index)
      0, 1, 2, 3: return 64;
      4: return 128;
      5, 6, 7: return 256;
      default: return 2048;
    endcase
  endfunction

  function automatic int unsigned shape_width(int unsigned index);
    case (index)
      0: return 21;
      1: return 25;
      2: return 28;
      3, 7: return 256;
      4: return 64;
      5: return 32;
      6: return 34;
      default: return 39;
    endcase
  endfunction

  function automatic longint unsigned footprint(int unsigned index);
    int unsigned size_x;
    int unsigned size_y;

    case (index)
      0: {size_x, size_y} = {32'd551, 32'd1120};
      1: {size_x, size_y} = {32'd1311, 32'd600};
      2: {size_x, size_y} = {32'd1463, 32'd600};
      3: {size_x, size_y} = {32'd3325, 32'd4680};
      4: {size_x, size_y} = {32'd1672, 32'd2160};
      5: {size_x, size_y} = {32'd836, 32'd4200};
      6: {size_x, size_y} = {32'd893, 32'd4200};
      7: {size_x, size_y} = {32'd3325, 32'd8400};
      default: {size_x, size_y} = {32'd2033, 32'd16660};
    endcase
    return 64'(size_x + Halo) * 64'(size_y + Halo) + 64'(Overhead);
  endfunction

  // SHAPE CHOICE
  // Every row holds whole columns of one wide shape followed by columns of a narrower shape
  // of the same depth for the remaining bits. The pair with the smallest total cost wins.
  function automatic plan_t choose_plan();
    plan_t           best;
    longint unsigned best_cost;
    int unsigned     rows;
    int unsigned     wide_columns;
    int unsigned     narrow_columns;
    longint unsigned cost;

    best = '0;
    best_cost = '1;
    for (int unsigned wide = 0; wide < Shapes; wide++) begin
      for (int unsigned narrow = 0; narrow < Shapes; narrow++) begin
        if (shape_depth(
                narrow
            ) == shape_depth(
                wide
            ) && shape_width(
                narrow
            ) <= shape_width(
                wide
            )) begin
          rows = (DEPTH + shape_depth(wide) - 1) / shape_depth(wide);
          wide_columns = WIDTH / shape_width(wide);
          narrow_columns = (WIDTH % shape_width(wide) + shape_width(narrow) - 1) /
              shape_width(narrow);
          cost = 64'(rows) *
              (64'(wide_columns) * footprint(wide) + 64'(narrow_columns) * footprint(narrow));
          if (cost < best_cost) begin
            best_cost = cost;
            best = '{wide, narrow, wide_columns, narrow_columns};
          end
        end
      end
    end
    return best;
  endfunction

  function automatic bit exact_shape();
    for (int unsigned index = 0; index < Shapes; index++) begin
      if (shape_depth(index) == DEPTH && shape_width(index) == WIDTH) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Arrays of at most 4,096 bits stay in flops unless a macro fits them exactly.
`ifdef ATR_SRAM_MACROS
  localparam bit UseMacros = (DEPTH * WIDTH > 4096) || exact_shape();
`else
  localparam bit UseMacros = 1'b0;
`endif
  localparam plan_t Plan = choose_plan();
  localparam int unsigned MacroDepth = shape_depth(Plan.wide);
  localparam int unsigned WideWidth = shape_width(Plan.wide);
  localparam int unsigned NarrowWidth = shape_width(Plan.narrow);
  localparam int unsigned Rows = (DEPTH + MacroDepth - 1) / MacroDepth;
  localparam int unsigned Columns = Plan.wide_columns + Plan.narrow_columns;
  localparam int unsigned TiledWidth =
      Plan.wide_columns * WideWidth + Plan.narrow_columns * NarrowWidth;
  localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
  localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;

  `define ATR_FAKERAM7(d, w) \
  begin : gen_macro \
    fakeram7_``d``x``w u_macro ( \
        .clk    (clk_i), \
        .ce_in  (row_enable), \
        .we_in  (we_i), \
        .addr_in(macro_addr), \
        .wd_in  (wdata_tiled[Offset+:ColumnWidth]), \
        .rd_out (row_rdata[row][Offset+:ColumnWidth]) \
    ); \
  end

  if (UseMacros) begin : gen_tiled
    logic [MacroAddrWidth-1:0]                 macro_addr;
    logic [      RowWidth-1:0]                 addr_row;
    logic [    TiledWidth-1:0]                 wdata_tiled;
    logic [          Rows-1:0][TiledWidth-1:0] row_rdata;
    // The padding columns above WIDTH are written with zeros and never read back.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [    TiledWidth-1:0]                 rdata_tiled;
    /* verilator lint_on UNUSEDSIGNAL */

    assign macro_addr  = MacroAddrWidth'(addr_i);
    assign addr_row    = RowWidth'(32'(addr_i) >> MacroAddrWidth);
    assign wdata_tiled = TiledWidth'(wdata_i);

    // MACRO ARRAY
    for (genvar row = 0; row < Rows; row++) begin : gen_row
      logic row_enable;

      assign row_enable = req_i && (addr_row == RowWidth'(row));

      for (genvar column = 0; column < Columns; column++) begin : gen_column
        localparam bit IsWide = column < Plan.wide_columns;
        localparam int unsigned ShapeIndex = IsWide ? Plan.wide : Plan.narrow;
        localparam int unsigned ColumnWidth = IsWide ? WideWidth : NarrowWidth;
        localparam int unsigned Offset = IsWide ? column * WideWidth :
            Plan.wide_columns * WideWidth + (column - Plan.wide_columns) * NarrowWidth;

        case (ShapeIndex)
          0: `ATR_FAKERAM7(64, 21)
          1: `ATR_FAKERAM7(64, 25)
          2: `ATR_FAKERAM7(64, 28)
          3: `ATR_FAKERAM7(64, 256)
          4: `ATR_FAKERAM7(128, 64)
          5: `ATR_FAKERAM7(256, 32)
          6: `ATR_FAKERAM7(256, 34)
          7: `ATR_FAKERAM7(256, 256)
          8: `ATR_FAKERAM7(2048, 39)
        endcase
      end
    end
    `undef ATR_FAKERAM7

    // ROW SELECT
    // The row of a read is kept for the next cycle, when its macros drive their outputs.
    if (Rows > 1) begin : gen_row_select
      logic [RowWidth-1:0] read_row_q;

      always_ff @(posedge clk_i) begin
        if (req_i && !we_i) begin
          read_row_q <= addr_row;
        end
      end

      assign rdata_tiled = row_rdata[read_row_q];
    end else begin : gen_single_row
      assign rdata_tiled = row_rdata[0];
    end

    assign rdata_o = rdata_tiled[WIDTH-1:0];
  end else begin : gen_array
    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i && we_i) begin
        mem_q[addr_i] <= wdata_i;
      end
      if (req_i && !we_i) begin
        rdata_q <= mem_q[addr_i];
      end
    end

    assign rdata_o = rdata_q;
  end

  // ASSERTIONS
  `ATR_ASSERT_CLK(AddrKnown_A, !req_i || !$isunknown({we_i, addr_i}), clk_i, 1'b0)
  `ATR_ASSERT_CLK(AddrRange_A, !req_i || (32'(addr_i) < DEPTH), clk_i, 1'b0)

endmodule
