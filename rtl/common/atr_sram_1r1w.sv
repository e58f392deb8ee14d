// SRAM with one read port and one write port, one-cycle read latency.
`include "atr_assert.svh"

module atr_sram_1r1w #(
    parameter int unsigned DEPTH = 1024,
    parameter int unsigned WIDTH = 32,
    parameter bit WRITE_FIRST = 1'b0,  // same-address read returns the new data
    // Builds without ATR_SRAM_MACROS do not read FORCE_MACROS.
    /* verilator lint_off UNUSEDPARAM */
    parameter bit FORCE_MACROS = 1'b0,  // tile on macros at 4,096 bits or fewer too
    /* verilator lint_on UNUSEDPARAM */
    localparam int unsigned AddrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                 clk_i,
    input  logic                 re_i,
    input  logic [AddrWidth-1:0] raddr_i,
    output logic [    WIDTH-1:0] rdata_o,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] waddr_i,
    input  logic [    WIDTH-1:0] wdata_i
);

  // A read and a write to one address in one cycle return the old data from the array.
  // With WRITE_FIRST the write data is forwarded outside the array, so the choice does not
  // depend on what a macro does on a collision.
  logic [WIDTH-1:0] array_rdata;

  // MACRO SHAPES
  // Layout builds define ATR_SRAM_MACROS and tile the array over the fakeregfile macros,
  // which have separate read and write ports. The cost of a macro is its LEF outline grown
  // by the 2 um placement halo on every side, plus 50 um^2, in units of 10 nm squared.
  localparam int unsigned Shapes = 3;
  localparam int unsigned Halo = 400;  // 2 um on both sides
  localparam int unsigned Overhead = 500_000;

  function automatic int unsigned shape_depth(int unsigned index);
    case (index)
      0: return 32;
      1: return 64;
      default: return 128;
    endcase
  endfunction

  function automatic int unsigned shape_width(int unsigned index);
    return (index == 0) ? 46 : 64;
  endfunction

  function automatic longint unsigned footprint(int unsigned index);
    int unsigned size_x;
    int unsigned size_y;

    case (index)
      0: {size_x, size_y} = {32'd608, 32'd1680};
      1: {size_x, size_y} = {32'd836, 32'd2800};
      default: {size_x, size_y} = {32'd836, 32'd3360};
    endcase
    return 64'(size_x + Halo) * 64'(size_y + Halo) + 64'(Overhead);
  endfunction

  // SHAPE CHOICE
  function automatic int unsigned choose_shape();
    int unsigned     best;
    longint unsigned best_cost;
    int unsigned     rows;
    int unsigned     columns;
    longint unsigned cost;

    best = 0;
    best_cost = '1;
    for (int unsigned index = 0; index < Shapes; index++) begin
      rows = (DEPTH + shape_depth(index) - 1) / shape_depth(index);
      columns = (WIDTH + shape_width(index) - 1) / shape_width(index);
      cost = 64'(rows) * 64'(columns) * footprint(index);
      if (cost < best_cost) begin
        best_cost = cost;
        best = index;
      end
    end
    return best;
  endfunction

  // Arrays of at most 4,096 bits stay in flops unless FORCE_MACROS is set.
`ifdef ATR_SRAM_MACROS
  localparam bit UseMacros = FORCE_MACROS || DEPTH * WIDTH > 4096;
`else
  localparam bit UseMacros = 1'b0;
`endif
  localparam int unsigned ShapeIndex = choose_shape();
  localparam int unsigned MacroDepth = shape_depth(ShapeIndex);
  localparam int unsigned MacroWidth = shape_width(ShapeIndex);
  localparam int unsigned Rows = (DEPTH + MacroDepth - 1) / MacroDepth;
  localparam int unsigned Columns = (WIDTH + MacroWidth - 1) / MacroWidth;
  localparam int unsigned TiledWidth = Columns * MacroWidth;
  localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
  localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;

  `define ATR_FAKEREGFILE(d, w) \
  begin : gen_macro \
    fakeregfile_``d``x``w u_macro ( \
        .rclk     (clk_i), \
        .ren_in   (read_enable), \
        .raddr_in (macro_raddr), \
        .rdata_out(row_rdata[row][column*w+:w]), \
        .wclk     (clk_i), \
        .wen_in   (write_enable), \
        .waddr_in (macro_waddr), \
        .wdata_in (wdata_tiled[column*w+:w]), \
        .wmask_in ({w{1'b1}}) \
    ); \
  end

  if (UseMacros) begin : gen_tiled
    logic [MacroAddrWidth-1:0]                 macro_raddr;
    logic [MacroAddrWidth-1:0]                 macro_waddr;
    logic [      RowWidth-1:0]                 raddr_row;
    logic [      RowWidth-1:0]                 waddr_row;
    logic [    TiledWidth-1:0]                 wdata_tiled;
    logic [          Rows-1:0][TiledWidth-1:0] row_rdata;
    // The padding columns above WIDTH are written with zeros and never read back.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [    TiledWidth-1:0]                 rdata_tiled;
    /* verilator lint_on UNUSEDSIGNAL */

    assign macro_raddr = MacroAddrWidth'(raddr_i);
    assign macro_waddr = MacroAddrWidth'(waddr_i);
    assign raddr_row   = RowWidth'(32'(raddr_i) >> MacroAddrWidth);
    assign waddr_row   = RowWidth'(32'(waddr_i) >> MacroAddrWidth);
    assign wdata_tiled = TiledWidth'(wdata_i);

    // MACRO ARRAY
    // A read of the word being written is taken to return the old word, as the models do.
    // The Liberty views give no collision rule, which is why WRITE_FIRST stays outside.
    for (genvar row = 0; row < Rows; row++) begin : gen_row
      logic read_enable;
      logic write_enable;

      assign read_enable  = re_i && (raddr_row == RowWidth'(row));
      assign write_enable = we_i && (waddr_row == RowWidth'(row));

      for (genvar column = 0; column < Columns; column++) begin : gen_column
        case (ShapeIndex)
          0: `ATR_FAKEREGFILE(32, 46)
          1: `ATR_FAKEREGFILE(64, 64)
          2: `ATR_FAKEREGFILE(128, 64)
        endcase
      end
    end
    `undef ATR_FAKEREGFILE

    // ROW SELECT
    // The row of a read is kept for the next cycle, when its macros drive their outputs.
    if (Rows > 1) begin : gen_row_select
      logic [RowWidth-1:0] read_row_q;

      always_ff @(posedge clk_i) begin
        if (re_i) begin
          read_row_q <= raddr_row;
        end
      end

      assign rdata_tiled = row_rdata[read_row_q];
    end else begin : gen_single_row
      assign rdata_tiled = row_rdata[0];
    end

    assign array_rdata = rdata_tiled[WIDTH-1:0];
  end else begin : gen_array
    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
      if (re_i) begin
        rdata_q <= mem_q[raddr_i];
      end
    end

    assign array_rdata = rdata_q;
  end

  // READ DURING WRITE
  if (WRITE_FIRST) begin : gen_write_first
    logic             bypass_q;
    logic [WIDTH-1:0] bypass_data_q;

    always_ff @(posedge clk_i) begin
      if (re_i) begin
        bypass_q      <= we_i && (waddr_i == raddr_i);
        bypass_data_q <= wdata_i;
      end
    end

    assign rdata_o = bypass_q ? bypass_data_q : array_rdata;
  end else begin : gen_read_first
    assign rdata_o = array_rdata;
  end

  // ASSERTIONS
  `ATR_ASSERT_CLK(ReadAddrKnown_A, !re_i || !$isunknown(raddr_i), clk_i, 1'b0)
  `ATR_ASSERT_CLK(WriteAddrKnown_A, !we_i || !$isunknown(waddr_i), clk_i, 1'b0)
  `ATR_ASSERT_CLK(ReadAddrRange_A, !re_i || (32'(raddr_i) < DEPTH), clk_i, 1'b0)
  `ATR_ASSERT_CLK(WriteAddrRange_A, !we_i || (32'(waddr_i) < DEPTH), clk_i, 1'b0)

endmodule
