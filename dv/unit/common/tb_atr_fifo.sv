// Random traffic, backpressure and reset in mid-traffic against a queue model.
module tb_atr_fifo #(
    parameter int unsigned DEPTH = 4
);

  import atr_tb_pkg::*;

  localparam int unsigned Width = 16;
  localparam int unsigned CountWidth = $clog2(DEPTH + 1);
  localparam int unsigned Cycles = 40000;

  logic                  clk = 1'b0;
  logic                  rst_n = 1'b0;
  logic                  in_valid = 1'b0;
  logic                  in_ready;
  logic [     Width-1:0] in_data = '0;
  logic                  out_valid;
  logic                  out_ready = 1'b0;
  logic [     Width-1:0] out_data;
  logic [CountWidth-1:0] count;

  always #5 clk = ~clk;

  atr_fifo #(
      .DEPTH(DEPTH),
      .WIDTH(Width)
  ) u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_data_i  (in_data),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_data_o (out_data),
      .count_o    (count)
  );

  logic [Width-1:0] model[$];
  int unsigned pushes = 0;
  int unsigned pops = 0;
  int unsigned full_seen = 0;
  bit exp_ready = 1'b0;

  // DRIVER AND CHECKER
  initial begin
    int unsigned in_rate;
    int unsigned out_rate;

    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      if (cycle % 2000 == 0) begin
        in_rate  = $urandom_range(10, 100);
        out_rate = $urandom_range(10, 100);
      end

      #1;
      check(count == CountWidth'(model.size()), $sformatf(
            "count %0d, model %0d", count, model.size()));
      check(in_ready == exp_ready, "in_ready against model");
      check(out_valid == (model.size() > 0), "out_valid against model");
      if (out_valid && model.size() > 0) begin
        check(out_data == model[0], $sformatf("data %h, expected %h", out_data, model[0]));
      end

      @(posedge clk);
      if (rst_n && in_valid && in_ready) begin
        model.push_back(in_data);
        pushes++;
      end
      if (rst_n && out_valid && out_ready) begin
        void'(model.pop_front());
        pops++;
      end
      if (model.size() == DEPTH) begin
        full_seen++;
      end
      exp_ready = rst_n && (model.size() < DEPTH);

      // Reset in mid-traffic
      if (cycle % 9973 == 5000) begin
        rst_n <= 1'b0;
        model.delete();
        exp_ready = 1'b0;
        repeat (2) @(posedge clk);
        #1;
        check(count == '0 && !out_valid && !in_ready, "empty and not ready in reset");
        rst_n <= 1'b1;
      end

      // Valid and data are held until accepted
      if (!in_valid || in_ready) begin
        in_valid <= ($urandom_range(1, 100) <= in_rate);
        in_data  <= Width'($urandom);
      end
      out_ready <= ($urandom_range(1, 100) <= out_rate);
    end

    check(pushes > Cycles / 10 && pops > Cycles / 10, $sformatf(
          "traffic %0d in, %0d out", pushes, pops));
    check(full_seen > 0, "full state reached");
    report();
  end

  initial begin
    repeat (Cycles * 2) @(posedge clk);
    watchdog_expired("tb_atr_fifo", Cycles * 2);
  end

endmodule
