// Asynchronous assertion and two-edge release of the reset synchronizer.
module tb_atr_rst_sync;

  import atr_tb_pkg::*;

  localparam int unsigned Pulses = 2000;

  logic clk = 1'b0;
  logic rst_n_async = 1'b1;
  logic rst_n_sync;

  always #5 clk = ~clk;

  atr_rst_sync u_dut (
      .clk_i (clk),
      .rst_ni(rst_n_async),
      .rst_no(rst_n_sync)
  );

  // The reset starts with a falling edge, because a level that is low from time zero never
  // triggers the asynchronous branch.
  task automatic run();
    #1;
    rst_n_async = 1'b0;
    repeat (3) @(posedge clk);
    for (int unsigned pulse = 0; pulse < Pulses; pulse++) begin
      int unsigned edges;

      // Release away from the clock edge
      repeat ($urandom_range(1, 8)) #1;
      rst_n_async = 1'b1;
      edges = 0;
      while (edges < 4) begin
        @(posedge clk);
        #1;
        edges++;
        check(rst_n_sync == (edges >= 2), $sformatf("after %0d edges output %b", edges, rst_n_sync
              ));
      end
      repeat ($urandom_range(0, 20)) @(posedge clk);

      // Assert between edges, and check the output drops before the next edge
      repeat ($urandom_range(1, 8)) #1;
      rst_n_async = 1'b0;
      #0.1;
      check(!rst_n_sync, "output asserted without a clock");
      repeat ($urandom_range(1, 4)) @(posedge clk);
      #1;
      check(!rst_n_sync, "output held in reset");
    end
    report();
  endtask

  initial run();

  initial begin
    repeat (Pulses * 40) @(posedge clk);
    watchdog_expired("tb_atr_rst_sync", Pulses * 40);
  end

endmodule
