// Ordering, full throughput and reset of the skid buffer against a queue model.
module tb_atr_skid;

  import atr_tb_pkg::*;

  localparam int unsigned Width = 24;
  localparam int unsigned Cycles = 40000;
  localparam int unsigned StreamCycles = 200;

  logic             clk = 1'b0;
  logic             rst_n = 1'b0;
  logic             in_valid = 1'b0;
  logic             in_ready;
  logic [Width-1:0] in_data = '0;
  logic             out_valid;
  logic             out_ready = 1'b0;
  logic [Width-1:0] out_data;

  always #5 clk = ~clk;

  atr_skid #(
      .WIDTH(Width)
  ) u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_data_i  (in_data),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_data_o (out_data)
  );

  logic [Width-1:0] model[$];
  int unsigned accepted = 0;
  int unsigned delivered = 0;

  task automatic step(bit allow_checks);
    #1;
    if (allow_checks) begin
      check(model.size() <= 2, "at most two entries held");
      check(out_valid == (model.size() > 0), "out_valid against model");
      if (out_valid && model.size() > 0) begin
        check(out_data == model[0], $sformatf("data %h, expected %h", out_data, model[0]));
      end
    end
    @(posedge clk);
    if (rst_n && in_valid && in_ready) begin
      model.push_back(in_data);
      accepted++;
    end
    if (rst_n && out_valid && out_ready) begin
      void'(model.pop_front());
      delivered++;
    end
  endtask

  initial begin
    int unsigned in_rate;
    int unsigned out_rate;
    int unsigned start_count;

    repeat (3) @(posedge clk);
    #1;
    check(!in_ready && !out_valid, "idle and not ready in reset");
    rst_n <= 1'b1;
    @(posedge clk);

    // Random traffic
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      if (cycle % 1000 == 0) begin
        in_rate  = $urandom_range(10, 100);
        out_rate = $urandom_range(10, 100);
      end
      step(1'b1);
      if (cycle == Cycles / 2) begin
        rst_n <= 1'b0;
        model.delete();
        @(posedge clk);
        #1;
        check(!in_ready && !out_valid, "idle and not ready in mid-traffic reset");
        rst_n <= 1'b1;
      end
      if (!in_valid || in_ready) begin
        in_valid <= ($urandom_range(1, 100) <= in_rate);
        in_data  <= Width'($urandom);
      end
      out_ready <= ($urandom_range(1, 100) <= out_rate);
    end

    // Full throughput
    start_count = delivered;
    for (int unsigned cycle = 0; cycle < StreamCycles; cycle++) begin
      if (!in_valid || in_ready) begin
        in_valid <= 1'b1;
        in_data  <= Width'($urandom);
      end
      out_ready <= 1'b1;
      step(1'b1);
      if (cycle > 4) begin
        check(in_ready, "ready held under full throughput");
      end
    end
    check(delivered - start_count >= StreamCycles - 4, $sformatf(
          "%0d beats in %0d cycles", delivered - start_count, StreamCycles));

    check(accepted > Cycles / 10, $sformatf("traffic %0d beats", accepted));
    report();
  end

  initial begin
    repeat (Cycles * 2) @(posedge clk);
    watchdog_expired("tb_atr_skid", Cycles * 2);
  end

endmodule
