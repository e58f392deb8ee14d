// Single-port and 1R1W SRAM wrappers against array models, with same-address collisions.
module tb_atr_sram;

  import atr_tb_pkg::*;

  localparam int unsigned Depth = 40;
  localparam int unsigned Width = 20;
  localparam int unsigned AddrWidth = $clog2(Depth);
  localparam int unsigned Cycles = 40000;

  logic clk = 1'b0;

  always #5 clk = ~clk;

  // SINGLE PORT
  logic                 sp_req = 1'b0;
  logic                 sp_we = 1'b0;
  logic [AddrWidth-1:0] sp_addr = '0;
  logic [    Width-1:0] sp_wdata = '0;
  logic [    Width-1:0] sp_rdata;

  atr_sram_sp #(
      .DEPTH(Depth),
      .WIDTH(Width)
  ) u_sp (
      .clk_i  (clk),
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
  logic [    Width-1:0] wdata = '0;
  logic [    Width-1:0] rdata_old;
  logic [    Width-1:0] rdata_new;

  atr_sram_1r1w #(
      .DEPTH(Depth),
      .WIDTH(Width),
      .WRITE_FIRST(1'b0)
  ) u_read_first (
      .clk_i  (clk),
      .re_i   (re),
      .raddr_i(raddr),
      .rdata_o(rdata_old),
      .we_i   (we),
      .waddr_i(waddr),
      .wdata_i(wdata)
  );

  atr_sram_1r1w #(
      .DEPTH(Depth),
      .WIDTH(Width),
      .WRITE_FIRST(1'b1)
  ) u_write_first (
      .clk_i  (clk),
      .re_i   (re),
      .raddr_i(raddr),
      .rdata_o(rdata_new),
      .we_i   (we),
      .waddr_i(waddr),
      .wdata_i(wdata)
  );

  logic [Width-1:0] sp_model[Depth];
  logic [Width-1:0] tp_model[Depth];

  task automatic run();
    bit                      sp_read_pending;
    logic        [Width-1:0] sp_expected;
    bit                      tp_read_pending;
    logic        [Width-1:0] tp_expected_old;
    logic        [Width-1:0] tp_expected_new;
    int unsigned             collisions;

    // Fill every word first, so every read has a known value
    for (int unsigned a = 0; a < Depth; a++) begin
      sp_req   = 1'b1;
      sp_we    = 1'b1;
      sp_addr  = AddrWidth'(a);
      sp_wdata = Width'($urandom);
      sp_model[a] = sp_wdata;
      we    = 1'b1;
      waddr = AddrWidth'(a);
      wdata = Width'($urandom);
      tp_model[a] = wdata;
      @(posedge clk);
      #1;
    end

    sp_read_pending = 1'b0;
    tp_read_pending = 1'b0;
    collisions = 0;
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      sp_req = ($urandom_range(0, 3) != 0);
      sp_we = $urandom_range(0, 1) == 1;
      sp_addr = AddrWidth'($urandom_range(0, Depth - 1));
      sp_wdata = Width'($urandom);

      re = ($urandom_range(0, 3) != 0);
      we = ($urandom_range(0, 3) != 0);
      raddr = AddrWidth'($urandom_range(0, Depth - 1));
      waddr = ($urandom_range(0, 2) == 0) ? raddr : AddrWidth'($urandom_range(0, Depth - 1));
      wdata = Width'($urandom);

      sp_read_pending = sp_req && !sp_we;
      sp_expected = sp_model[sp_addr];
      if (sp_req && sp_we) sp_model[sp_addr] = sp_wdata;

      tp_read_pending = re;
      tp_expected_old = tp_model[raddr];
      tp_expected_new = (we && waddr == raddr) ? wdata : tp_model[raddr];
      if (re && we && waddr == raddr) collisions++;
      if (we) tp_model[waddr] = wdata;

      @(posedge clk);
      #1;
      if (sp_read_pending) begin
        check(sp_rdata == sp_expected, $sformatf(
              "single port read %h, expected %h", sp_rdata, sp_expected));
      end
      if (tp_read_pending) begin
        check(rdata_old == tp_expected_old, $sformatf(
              "read-first %h, expected %h", rdata_old, tp_expected_old));
        check(rdata_new == tp_expected_new, $sformatf(
              "write-first %h, expected %h", rdata_new, tp_expected_new));
      end
    end

    check(collisions > Cycles / 20, $sformatf("%0d collisions", collisions));
    report();
  endtask

  initial run();

  initial begin
    repeat (Cycles * 2) @(posedge clk);
    watchdog_expired("tb_atr_sram", Cycles * 2);
  end

endmodule
