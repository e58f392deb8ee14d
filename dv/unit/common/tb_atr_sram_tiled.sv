// RAM wrappers tiled over macro models, each shape against its own array models.
module tb_atr_sram_tiled;

  import atr_tb_pkg::*;

  localparam int unsigned Shapes = 10;
  localparam int unsigned Cycles = 20000;
  localparam int unsigned Watchdog = 8192 + Cycles + 1000;

  logic              clk = 1'b0;
  logic [Shapes-1:0] done;

  always #5 clk = ~clk;

  // SHAPES
  // Expected macro counts are per wrapper instance, from the shape table in the synthesis notes.
  tb_atr_sram_tiled_shape #(
      .DEPTH(1024),
      .WIDTH(453),
      .CYCLES(Cycles),
      .SP_MACROS(8),
      .TP_MACROS(64)
  ) u_1024x453 (
      .clk_i (clk),
      .done_o(done[0])
  );

  tb_atr_sram_tiled_shape #(
      .DEPTH(1024),
      .WIDTH(259),
      .CYCLES(Cycles),
      .SP_MACROS(8),
      .TP_MACROS(40)
  ) u_1024x259 (
      .clk_i (clk),
      .done_o(done[1])
  );

  tb_atr_sram_tiled_shape #(
      .DEPTH(4096),
      .WIDTH(80),
      .CYCLES(Cycles),
      .SP_MACROS(6),
      .TP_MACROS(64)
  ) u_4096x80 (
      .clk_i (clk),
      .done_o(done[2])
  );

  tb_atr_sram_tiled_shape #(
      .DEPTH(8192),
      .WIDTH(62),
      .CYCLES(Cycles),
      .SP_MACROS(8),
      .TP_MACROS(64)
  ) u_8192x62 (
      .clk_i (clk),
      .done_o(done[3])
  );

  tb_atr_sram_tiled_shape #(
      .DEPTH(300),
      .WIDTH(70),
      .CYCLES(Cycles),
      .SP_MACROS(15),
      .TP_MACROS(6)
  ) u_300x70 (
      .clk_i (clk),
      .done_o(done[4])
  );

  tb_atr_sram_tiled_shape #(
      .DEPTH(16),
      .WIDTH(453),
      .CYCLES(Cycles),
      .SP_MACROS(9),
      .TP_MACROS(10)
  ) u_16x453 (
      .clk_i (clk),
      .done_o(done[5])
  );

  tb_atr_sram_tiled_shape #(
      .DEPTH(1000),
      .WIDTH(37),
      .CYCLES(Cycles),
      .SP_MACROS(1),
      .TP_MACROS(8)
  ) u_1000x37 (
      .clk_i (clk),
      .done_o(done[6])
  );

  tb_atr_sram_tiled_shape #(
      .DEPTH(100),
      .WIDTH(50),
      .CYCLES(Cycles),
      .SP_MACROS(1),
      .TP_MACROS(1)
  ) u_100x50 (
      .clk_i (clk),
      .done_o(done[7])
  );

  tb_atr_sram_tiled_shape #(
      .DEPTH(64),
      .WIDTH(21),
      .CYCLES(Cycles),
      .SP_MACROS(1),
      .TP_MACROS(0)
  ) u_64x21 (
      .clk_i (clk),
      .done_o(done[8])
  );

  tb_atr_sram_tiled_shape #(
      .DEPTH(40),
      .WIDTH(20),
      .CYCLES(Cycles),
      .SP_MACROS(0),
      .TP_MACROS(0)
  ) u_40x20 (
      .clk_i (clk),
      .done_o(done[9])
  );

  // REPORT
  initial begin
    wait (&done === 1'b1);
    report();
  end

  initial begin
    repeat (Watchdog) @(posedge clk);
    watchdog_expired("tb_atr_sram_tiled", Watchdog);
  end

endmodule
