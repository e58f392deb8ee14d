// One RAM shape in both wrappers against array models, with random traffic and collisions.
module tb_atr_sram_tiled_shape #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 8,
    parameter int unsigned CYCLES = 20000,
    parameter int unsigned SP_MACROS = 0,  // macros expected in the single-port wrapper
    parameter int unsigned TP_MACROS = 0  // macros expected in each 1R1W wrapper
) (
    input  logic clk_i,
    output logic done_o
);

  import atr_tb_pkg::*;

  localparam int unsigned AddrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned HotWords = 8;

  // SINGLE PORT
  logic                 sp_req = 1'b0;
  logic                 sp_we = 1'b0;
  logic [AddrWidth-1:0] sp_addr = '0;
  logic [    WIDTH-1:0] sp_wdata = '0;
  logic [    WIDTH-1:0] sp_rdata;

  atr_sram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_sp (
      .clk_i  (clk_i),
      .req_i  (sp_req),
      .we_i   (sp_we),
      .addr_i (sp_addr),
      .wdata_i(sp_wdata),
      .rdata_o(sp_rdata)
  );

  // TWO PORT, OLD AND NEW DATA ON COLLISION
  logic                 re = 1'b0;
  logic [AddrWidth-1:0] raddr = '0;
  logic                 we = 1'b0;
  logic [AddrWidth-1:0] waddr = '0;
  logic [    WIDTH-1:0] wdata = '0;
  logic [    WIDTH-1:0] rdata_old;
  logic [    WIDTH-1:0] rdata_new;

  atr_sram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH),
      .WRITE_FIRST(1'b0)
  ) u_read_first (
      .clk_i  (clk_i),
      .re_i   (re),
      .raddr_i(raddr),
      .rdata_o(rdata_old),
      .we_i   (we),
      .waddr_i(waddr),
      .wdata_i(wdata)
  );

  atr_sram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH),
      .WRITE_FIRST(1'b1)
  ) u_write_first (
      .clk_i  (clk_i),
      .re_i   (re),
      .raddr_i(raddr),
      .rdata_o(rdata_new),
      .we_i   (we),
      .waddr_i(waddr),
      .wdata_i(wdata)
  );

  // REFERENCE ARRAYS
  logic [WIDTH-1:0] sp_model[DEPTH];
  logic [WIDTH-1:0] tp_model[DEPTH];
  int unsigned hot[HotWords];

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word = '0;
    for (int unsigned chunk = 0; chunk < (WIDTH + 31) / 32; chunk++) begin
      word = (word << 32) | WIDTH'($urandom);
    end
    return word;
  endfunction

  // Half of the addresses come from a few hot words: the first and last word and pairs on
  // either side of random multiples of 64, where the smallest macro ends.
  function automatic logic [AddrWidth-1:0] random_address();
    if ($urandom_range(0, 1) == 0) begin
      return AddrWidth'(hot[$urandom_range(0, HotWords-1)]);
    end
    return AddrWidth'($urandom_range(0, DEPTH - 1));
  endfunction

  task automatic run(string scope);
    string                   name;
    bit                      sp_read_pending;
    logic        [WIDTH-1:0] sp_expected;
    logic        [WIDTH-1:0] tp_expected_old;
    logic        [WIDTH-1:0] tp_expected_new;
    bit                      tp_read_pending;
    int unsigned             collisions;
    int unsigned             last_reads;
    int unsigned             boundary;

    name   = $sformatf("%0dx%0d", DEPTH, WIDTH);
    done_o = 1'b0;
    hot[0] = 0;
    hot[1] = DEPTH - 1;
    for (int unsigned index = 2; index < HotWords; index += 2) begin
      boundary = $urandom_range(1, (DEPTH + 63) / 64) * 64;
      hot[index] = (boundary < DEPTH) ? boundary : DEPTH - 1;
      hot[index+1] = ((boundary < DEPTH) ? boundary : DEPTH) - 1;
    end

    // Fill every word first, so every read has a known value
    for (int unsigned address = 0; address < DEPTH; address++) begin
      sp_req = 1'b1;
      sp_we = 1'b1;
      sp_addr = AddrWidth'(address);
      sp_wdata = random_word();
      sp_model[address] = sp_wdata;
      we = 1'b1;
      waddr = AddrWidth'(address);
      wdata = random_word();
      tp_model[address] = wdata;
      @(posedge clk_i);
      #1;
    end

    // Each cycle's inputs are driven after the previous edge and before its read data is
    // checked, so a wrapper that selects by the live address instead of the registered row
    // fails.
    collisions = 0;
    last_reads = 0;
    sp_read_pending = 1'b0;
    tp_read_pending = 1'b0;
    for (int unsigned cycle = 0; cycle <= CYCLES; cycle++) begin
      sp_req = (cycle < CYCLES) && ($urandom_range(0, 3) != 0);
      sp_we = ($urandom_range(0, 1) == 1);
      sp_addr = random_address();
      sp_wdata = random_word();

      re = (cycle < CYCLES) && ($urandom_range(0, 3) != 0);
      we = (cycle < CYCLES) && ($urandom_range(0, 3) != 0);
      raddr = random_address();
      waddr = ($urandom_range(0, 2) == 0) ? raddr : random_address();
      wdata = random_word();
      #1;

      if (sp_read_pending) begin
        check(sp_rdata === sp_expected, $sformatf(
              "%s single port read %h, expected %h", name, sp_rdata, sp_expected));
      end
      if (tp_read_pending) begin
        check(rdata_old === tp_expected_old, $sformatf(
              "%s read-first %h, expected %h", name, rdata_old, tp_expected_old));
        check(rdata_new === tp_expected_new, $sformatf(
              "%s write-first %h, expected %h", name, rdata_new, tp_expected_new));
      end

      sp_read_pending = sp_req && !sp_we;
      sp_expected = sp_model[sp_addr];
      if (sp_req && sp_we) sp_model[sp_addr] = sp_wdata;

      tp_read_pending = re;
      tp_expected_old = tp_model[raddr];
      tp_expected_new = (we && waddr == raddr) ? wdata : tp_model[raddr];
      if (re && we && waddr == raddr) collisions++;
      if (re && 32'(raddr) == DEPTH - 1) last_reads++;
      if (we) tp_model[waddr] = wdata;

      @(posedge clk_i);
      #1;
    end
    sp_req = 1'b0;
    re = 1'b0;
    we = 1'b0;

    check(collisions > CYCLES / 20, $sformatf("%s %0d collisions", name, collisions));
    check(last_reads > CYCLES / 100, $sformatf("%s %0d reads of the last word", name, last_reads));

    // MACRO COUNT
    check(atr_macro_census_pkg::count_under({scope, ".u_sp."}) == SP_MACROS, $sformatf(
          "%s single port has %0d macros, expected %0d",
          name,
          atr_macro_census_pkg::count_under(
              {scope, ".u_sp."}
          ),
          SP_MACROS
          ));
    check(atr_macro_census_pkg::count_under({scope, ".u_read_first."}) == TP_MACROS, $sformatf(
          "%s read-first has %0d macros, expected %0d",
          name,
          atr_macro_census_pkg::count_under(
              {scope, ".u_read_first."}
          ),
          TP_MACROS
          ));
    check(atr_macro_census_pkg::count_under({scope, ".u_write_first."}) == TP_MACROS, $sformatf(
          "%s write-first has %0d macros, expected %0d",
          name,
          atr_macro_census_pkg::count_under(
              {scope, ".u_write_first."}
          ),
          TP_MACROS
          ));
    done_o = 1'b1;
  endtask

  initial run($sformatf("%m"));

endmodule
