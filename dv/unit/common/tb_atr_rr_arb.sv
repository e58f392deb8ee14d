// Grant order of the round-robin arbiter against a rotating-pointer model.
module tb_atr_rr_arb #(
    parameter int unsigned N = 5
);

  import atr_tb_pkg::*;

  localparam int unsigned IdxWidth = (N > 1) ? $clog2(N) : 1;
  localparam int unsigned Cycles = 30000;

  logic                clk = 1'b0;
  logic                rst_n = 1'b0;
  logic [       N-1:0] req = '0;
  logic                ready = 1'b0;
  logic                valid;
  logic [       N-1:0] grant;
  logic [IdxWidth-1:0] grant_idx;

  always #5 clk = ~clk;

  atr_rr_arb #(
      .N(N)
  ) u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .req_i      (req),
      .ready_i    (ready),
      .valid_o    (valid),
      .grant_o    (grant),
      .grant_idx_o(grant_idx)
  );

  int unsigned next_prio = 0;
  int unsigned wins[N];

  function automatic int expected_winner(logic [N-1:0] requests, int unsigned prio);
    for (int unsigned k = 0; k < N; k++) begin
      if (requests[(prio+k)%N]) begin
        return int'((prio + k) % N);
      end
    end
    return -1;
  endfunction

  initial begin
    int winner;
    int unsigned density;

    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    #1;

    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      if (cycle % 500 == 0) begin
        density = $urandom_range(0, 100);
      end
      for (int unsigned i = 0; i < N; i++) begin
        req[i] = ($urandom_range(1, 100) <= density);
      end
      ready = ($urandom_range(0, 3) != 0);

      // All requesting in the last phase, to check rotation
      if (cycle >= Cycles - 10 * N) begin
        req   = '1;
        ready = 1'b1;
      end

      #1;
      winner = expected_winner(req, next_prio);
      check(valid == (winner >= 0), "valid against requests");
      if (winner >= 0) begin
        check(grant == (N'(1) << winner), $sformatf(
              "grant %b, expected bit %0d (req %b)", grant, winner, req));
        check(int'(grant_idx) == winner, "grant index");
      end else begin
        check(grant == '0, "no grant without requests");
      end
      if (winner >= 0 && ready) begin
        next_prio = (winner + 1) % N;
        if (cycle >= Cycles - 10 * N) begin
          wins[winner]++;
        end
      end
      @(posedge clk);
      #1;
    end

    for (int unsigned i = 0; i < N; i++) begin
      check(wins[i] == 10, $sformatf("requester %0d won %0d of %0d rounds", i, wins[i], 10));
    end
    report();
  end

  initial begin
    repeat (Cycles * 2) @(posedge clk);
    watchdog_expired("tb_atr_rr_arb", Cycles * 2);
  end

endmodule
