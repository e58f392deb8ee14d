// Rate path against the reference model, with ops applied one by one in acceptance order.
// MODE 0 spreads ops over many flows with corner profiles, MODE 1 streams ops of one or two
// flows at distances 0 to CcuLatency + 4 so that every forwarding position is used, and MODE 2
// sends single-path updates in the working range to the floating-point rate model as well.
module tb_atr_ccu #(
    parameter int unsigned PATHS = 8,
    parameter int unsigned MODE  = 0
);

  import atr_pkg::*;
  import atr_model_pkg::*;
  import atr_tb_pkg::*;

  localparam int unsigned Ops = (MODE == 0) ? 60000 : 40000;
  localparam int unsigned WatchdogCycles = Ops * 40;
  localparam int unsigned ReadLead = 3;  // cycles from the row read to the offer
  localparam int unsigned WriteDelay = 2;  // cycles from the output to a visible row write

  typedef int unsigned rate_row_t[MaxPaths];

  typedef struct {
    ccu_in_t     op;
    int unsigned offer_cycle;
  } lane_entry_t;

  typedef struct {
    ccu_in_t  op;
    ccu_out_t expected;
  } score_entry_t;

  typedef struct {
    ccu_in_t     op;
    ccu_out_t    result;
    int unsigned due_cycle;
  } write_entry_t;

  logic     clk = 1'b0;
  logic     rst_n = 1'b0;
  logic     in_valid = 1'b0;
  logic     in_ready;
  ccu_in_t  in_op = '0;
  logic     out_valid;
  ccu_out_t out_op;

  always #5 clk = ~clk;

  atr_ccu #(
      .Paths(PATHS)
  ) u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_i       (in_op),
      .out_valid_o(out_valid),
      .out_o      (out_op)
  );

  // STATE
  // The true state follows the ops in acceptance order. The stored rows are what the event
  // lane would read: written only when an op has left the rate path.
  logic         [CwndWidth-1:0] true_cwnd           [int unsigned];
  inv_t                         true_inv            [int unsigned];
  rate_row_t                    true_rate           [int unsigned];
  logic         [CwndWidth-1:0] row_cwnd            [int unsigned];
  inv_t                         row_inv             [int unsigned];
  rate_row_t                    row_rate            [int unsigned];
  profile_t                     flow_profile        [int unsigned];

  lane_entry_t                  lane                [$];
  score_entry_t                 score               [$];
  write_entry_t                 writes              [$];

  int unsigned                  cycle = 0;
  int unsigned                  accepted = 0;
  int unsigned                  retired = 0;
  int unsigned                  stalls = 0;
  int unsigned                  kind_count          [8];
  int unsigned                  epoch_decreases = 0;
  int unsigned                  epoch_increases = 0;
  int unsigned                  saturated_gaps = 0;
  int unsigned                  clamped_rates = 0;

  function automatic int unsigned key(input int unsigned flow, input int unsigned path);
    return flow * MaxPaths + path;
  endfunction

  function automatic logic [31:0] pick(input logic [31:0] top);
    unique case ($urandom_range(
        0, 9
    ))
      0: return 0;
      1: return top;
      2: return 1;
      3: return $urandom_range(0, 255) & top;
      default: return $urandom() & top;
    endcase
  endfunction

  function automatic logic [31:0] log_uniform(input int unsigned low, input int unsigned high);
    int unsigned bits;
    logic [31:0] value;
    bits  = $urandom_range($clog2(low), $clog2(high));
    value = (32'd1 << bits) | ($urandom() & ((32'd1 << bits) - 1));
    return (value < low) ? low : (value > high) ? high : value;
  endfunction

  function automatic inv_t random_inv();
    inv_t inv;
    if ($urandom_range(0, 3) == 0) begin
      inv.mant = 16'($urandom());
      inv.exp  = 6'($urandom());
    end else begin
      inv = m_inv(32'($urandom_range(16, 32'h0FFF_FFFF)));
    end
    return inv;
  endfunction

  function automatic profile_t random_profile(input bit corners);
    profile_t prof;
    prof = '0;
    prof.valid = 1'b1;
    prof.mtu_log2 = corners ? 4'($urandom()) : 4'($urandom_range(8, 13));
    if ($urandom_range(0, 2) == 0) begin
      prof.mtu_log2 = ($urandom_range(0, 1) == 0) ? 4'd8 : 4'd13;
    end
    prof.beta = 8'(pick(32'hFF));
    prof.ai = 16'(pick(32'hFFFF));
    prof.target_ns = RttWidth'(corners ? pick(32'hFF_FFFF) : $urandom_range(0, 20000));
    prof.wnd_floor = CwndWidth'(corners ? pick(32'hFF_FFFF) : $urandom_range(256, 4096));
    prof.wnd_ceil = CwndWidth'(corners ? pick(32'hFF_FFFF) : $urandom_range(65536, 32'hFF_FFFF));
    prof.wnd_init = CwndWidth'(pick(32'hFF_FFFF));
    if (corners) begin
      prof.rate_min = pick(32'hFFFF_FFFF);
      prof.rate_max = pick(32'hFFFF_FFFF);
    end else begin
      prof.rate_min = 32'h0003_3333;
      prof.rate_max = 32'h6400_0000;
    end
    prof.quantum_log2 = 5'($urandom());
    prof.srtt_shift = 3'($urandom());
    prof.alpha_shift = 4'($urandom());
    prof.clamp_shift = 3'($urandom());
    prof.init_rtt_ns = RttWidth'($urandom());
    prof.min_window_ns = $urandom();
    return prof;
  endfunction

  function automatic void touch(input int unsigned flow);
    rate_row_t rates;
    if (flow_profile.exists(flow)) begin
      return;
    end
    flow_profile[flow] = random_profile(MODE == 0);
    for (int unsigned p = 0; p < MaxPaths; p++) begin
      true_cwnd[key(flow, p)] = CwndWidth'(pick(32'hFF_FFFF));
      true_inv[key(flow, p)] = random_inv();
      row_cwnd[key(flow, p)] = true_cwnd[key(flow, p)];
      row_inv[key(flow, p)] = true_inv[key(flow, p)];
      rates[p] = (p < PATHS) ? pick(32'hFFFF_FFFF) : 0;
    end
    for (int unsigned p = 0; p < MaxPaths; p++) begin
      true_rate[flow][p] = rates[p];
      row_rate[flow][p]  = rates[p];
    end
  endfunction

  // OP GENERATION
  int unsigned stream_path = 0;
  int unsigned gen_count = 0;
  int          rate_fd = 0;
  string       rate_file = "build/ccu_rate/rate_vectors.txt";

  function automatic ccu_in_t new_op();
    ccu_in_t op;
    int unsigned flow;
    int unsigned path;
    int unsigned roll;
    op = '0;

    if (MODE == 0) begin
      flow = $urandom_range(0, 511);
      path = $urandom_range(0, PATHS - 1);
    end else if (MODE == 2) begin
      flow = gen_count;
      path = $urandom_range(0, PATHS - 1);
    end else begin
      flow = ($urandom_range(0, 7) == 0) ? 1 : 0;
      // Paths alternate, with repeats so that one path also meets itself.
      if ($urandom_range(0, 2) != 0) begin
        stream_path = (stream_path + 1) % PATHS;
      end
      path = stream_path;
    end
    touch(flow);

    roll = $urandom_range(0, 99);
    if (roll < 35) begin
      op.kind = CcuEpoch;
    end else if (roll < 75) begin
      op.kind = CcuUpdate;
    end else if (roll < 83) begin
      op.kind = CcuCreate;
    end else if (roll < 89) begin
      op.kind = CcuModify;
    end else if (roll < 93) begin
      op.kind = CcuDestroy;
    end else begin
      op.kind = CcuNone;
    end
    // Creates usually come from path 0 up, as the event lane issues them.
    if (op.kind == CcuCreate && $urandom_range(0, 1) == 0) begin
      path = 0;
    end

    op.flow   = FlowIdWidth'(flow);
    op.path   = PathWidth'(path);
    op.npaths = 4'(PATHS);
    if ($urandom_range(0, 4) == 0) begin
      op.srtt = SrttWidth'(($urandom_range(0, 1) == 0) ? 32'd16 : 32'h0FFF_FFFF);
    end else if (MODE == 0) begin
      op.srtt = SrttWidth'(pick(32'h0FFF_FFFF));
    end else begin
      op.srtt = SrttWidth'($urandom_range(16, 400000));
    end
    op.rtt_min = RttWidth'((MODE == 0) ? pick(32'hFF_FFFF) : $urandom_range(0, 20000));
    op.alpha = AlphaWidth'(pick(32'hFFFF));
    op.ecn_seen = 1'($urandom());
    op.eligible = MaxPaths'($urandom()) & MaxPaths'((64'd1 << PATHS) - 1);
    if ($urandom_range(0, 3) == 0) begin
      op.eligible = MaxPaths'((64'd1 << PATHS) - 1);
    end
    op.profile = flow_profile[flow];
    if (MODE == 0 || $urandom_range(0, 9) == 0) begin
      op.profile = random_profile(MODE == 0);
      flow_profile[flow] = op.profile;
    end
    op.clock_scale = ($urandom_range(0, 1) == 0) ? ClockScaleReset : pick(32'hFFFF_FFFF);

    // Working range: one packet to the largest window, 16 ns to 1 ms, a lone eligible path.
    if (MODE == 2) begin
      op.kind = CcuUpdate;
      op.srtt = SrttWidth'(log_uniform(16 * 16, 16 * 1000000));
      op.eligible = MaxPaths'(1) << path;
      op.profile.wnd_floor = '0;
      op.profile.wnd_ceil = '1;
      op.profile.mtu_log2 = 4'($urandom_range(8, 13));
      op.profile.rate_min = log_uniform(32'h0003_3333, 32'h0100_0000);
      op.profile.rate_max = log_uniform(32'h0100_0000, 32'h6400_0000);
      op.clock_scale = log_uniform(32'h0010_0000, 32'h0400_0000);
      row_cwnd[key(flow, path)] = CwndWidth'(log_uniform(256, 32'hFF_FFFF));
      true_cwnd[key(flow, path)] = row_cwnd[key(flow, path)];
    end

    // Row values as read now, before the op waits in the event lane.
    op.cwnd = row_cwnd[key(flow, path)];
    op.inv_srtt = row_inv[key(flow, path)];
    for (int unsigned p = 0; p < MaxPaths; p++) begin
      op.rate[p] = row_rate[flow][p];
    end
    return op;
  endfunction

  // EXPECTED RESULT FROM THE MODEL
  function automatic ccu_out_t apply_op(input ccu_in_t op);
    ccu_out_t res;
    rtt_state_t after;
    rate_row_t rates;
    int unsigned flow;
    int unsigned path;
    int unsigned mtu;
    int unsigned cwnd_before;
    bit [7:0] eligible;

    flow = int'(op.flow);
    path = int'(op.path);
    mtu  = m_mtu_log2_eff(op.profile);
    for (int unsigned p = 0; p < MaxPaths; p++) begin
      rates[p] = true_rate[flow][p];
    end
    res = '0;

    after = '0;
    after.srtt = op.srtt;
    after.rtt_min = op.rtt_min;
    after.alpha = op.alpha;
    after.ecn_seen = op.ecn_seen;

    cwnd_before = int'(true_cwnd[key(flow, path)]);
    res.cwnd = true_cwnd[key(flow, path)];
    res.inv_srtt = true_inv[key(flow, path)];

    unique case (op.kind)
      CcuUpdate, CcuEpoch, CcuCreate: begin
        if (op.kind == CcuCreate) begin
          res.cwnd = CwndWidth'(m_clamp(64'(op.profile.wnd_init), op.profile));
          if (path == 0) begin
            for (int unsigned p = 0; p < MaxPaths; p++) begin
              rates[p] = 0;
            end
          end
        end else begin
          res.cwnd = CwndWidth'(m_window_update(
              cwnd_before,
              op.kind == CcuEpoch,
              after,
              op.ecn_seen,
              true_inv[key(
                  flow, path
              )],
              op.profile
          ));
          if (op.kind == CcuEpoch) begin
            if (int'(res.cwnd) < cwnd_before) epoch_decreases++;
            if (int'(res.cwnd) > cwnd_before) epoch_increases++;
          end
        end
        res.inv_srtt = m_inv(int'(op.srtt));
        rates[path] = m_path_rate(int'(res.cwnd), res.inv_srtt, mtu);
        true_cwnd[key(flow, path)] = res.cwnd;
        true_inv[key(flow, path)] = res.inv_srtt;
      end
      CcuDestroy: begin
        for (int unsigned p = 0; p < MaxPaths; p++) begin
          rates[p] = 0;
        end
      end
      default: ;
    endcase
    for (int unsigned p = 0; p < MaxPaths; p++) begin
      true_rate[flow][p] = rates[p];
    end

    for (int unsigned p = 0; p < MaxPaths; p++) begin
      res.rate[p] = rates[p];
    end
    eligible = op.eligible;
    res.flow_rate = m_flow_rate(rates, eligible, op.profile);
    res.gap = m_gap(res.flow_rate, op.clock_scale);
    res.window = m_window_bytes(int'(res.cwnd), mtu);
    if (res.gap == '1) saturated_gaps++;
    if (res.flow_rate == op.profile.rate_min || res.flow_rate == op.profile.rate_max) begin
      clamped_rates++;
    end
    return res;
  endfunction

  function automatic void compare(input score_entry_t entry);
    string what;
    what = $sformatf(
        "op %0d kind %s flow %0d path %0d",
        retired,
        entry.op.kind.name(),
        entry.op.flow,
        entry.op.path
    );
    check(out_op.cwnd == entry.expected.cwnd, $sformatf(
          "%s: cwnd %h, expected %h", what, out_op.cwnd, entry.expected.cwnd));
    check(out_op.inv_srtt == entry.expected.inv_srtt, $sformatf(
          "%s: inv %h, expected %h", what, out_op.inv_srtt, entry.expected.inv_srtt));
    check(out_op.rate == entry.expected.rate, $sformatf(
          "%s: rates %h, expected %h", what, out_op.rate, entry.expected.rate));
    check(out_op.flow_rate == entry.expected.flow_rate, $sformatf(
          "%s: flow rate %h, expected %h", what, out_op.flow_rate, entry.expected.flow_rate));
    check(out_op.gap == entry.expected.gap, $sformatf(
          "%s: gap %h, expected %h", what, out_op.gap, entry.expected.gap));
    check(out_op.window == entry.expected.window, $sformatf(
          "%s: window %h, expected %h", what, out_op.window, entry.expected.window));
  endfunction

  // Stored rows take the model's values, so a wrong result cannot feed back into the reads.
  function automatic void write_rows(input write_entry_t w);
    int unsigned flow;
    int unsigned path;
    flow = int'(w.op.flow);
    path = int'(w.op.path);
    if (w.op.kind inside {CcuUpdate, CcuEpoch, CcuCreate}) begin
      row_cwnd[key(flow, path)] = w.result.cwnd;
      row_inv[key(flow, path)]  = w.result.inv_srtt;
    end
    if (w.op.kind != CcuNone) begin
      for (int unsigned p = 0; p < MaxPaths; p++) begin
        row_rate[flow][p] = w.result.rate[p];
      end
    end
  endfunction

  // DRIVER AND CHECKER
  initial begin
    int unsigned generated;
    int unsigned next_gen;

    generated = 0;
    next_gen  = 0;

    if (MODE == 2) begin
      void'($value$plusargs("rate_file=%s", rate_file));
      rate_fd = $fopen(rate_file, "w");
      check(rate_fd != 0, "cannot open the rate vector file");
    end
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    while (retired < Ops) begin
      #1;
      cycle++;
      if (cycle > WatchdogCycles) begin
        watchdog_expired("tb_atr_ccu", cycle);
      end

      while (writes.size() > 0 && writes[0].due_cycle <= cycle) begin
        write_rows(writes.pop_front());
      end

      if (generated < Ops && cycle >= next_gen) begin
        lane.push_back('{op: new_op(), offer_cycle: cycle + ReadLead});
        generated++;
        gen_count++;
        if (MODE == 0) begin
          next_gen = cycle + (($urandom_range(0, 3) == 0) ? $urandom_range(1, 20) : 1);
        end else begin
          next_gen = cycle + 1 +
              (($urandom_range(0, 1) == 0) ? 0 : $urandom_range(0, CcuLatency + 4));
        end
      end

      in_valid = (lane.size() > 0) && (lane[0].offer_cycle <= cycle);
      in_op = in_valid ? lane[0].op : ccu_in_t'($urandom());

      @(negedge clk);
      if (in_valid && !in_ready) begin
        stalls++;
      end
      if (in_valid && in_ready) begin
        score.push_back('{op: lane[0].op, expected: apply_op(lane[0].op)});
        kind_count[lane[0].op.kind]++;
        void'(lane.pop_front());
        accepted++;
      end
      if (out_valid) begin
        if (score.size() == 0) begin
          check(1'b0, "output without an accepted op");
        end else begin
          if (score[0].op.kind != CcuNone) begin
            compare(score[0]);
            if (rate_fd != 0) begin
              $fdisplay(rate_fd, "%0d %0d %0d %0d %0d %0d %0d %0d %0d", out_op.cwnd,
                        score[0].op.srtt, m_mtu_log2_eff(score[0].op.profile),
                        score[0].op.clock_scale, score[0].op.profile.rate_min,
                        score[0].op.profile.rate_max, out_op.rate[score[0].op.path],
                        out_op.flow_rate, out_op.gap);
            end
            writes.push_back('{op: score[0].op, result: score[0].expected,
                             due_cycle: cycle + WriteDelay});
          end
          void'(score.pop_front());
          retired++;
        end
      end
      @(posedge clk);
    end

    // Every accepted op must have left by now.
    repeat (CcuLatency + 2) @(posedge clk);
    check(score.size() == 0, $sformatf("%0d ops never left", score.size()));

    // COVERAGE OF THE STIMULUS
    $display(
        "accepted %0d, stalls %0d, epoch decreases %0d, increases %0d, saturated gaps %0d, clamped rates %0d",
        accepted, stalls, epoch_decreases, epoch_increases, saturated_gaps, clamped_rates);
    if (MODE == 2) begin
      int status;
      $fclose(rate_fd);
      // The floating-point model reads the vectors and bounds the relative error.
      status = $system({"python3 dv/model/rate_model.py rate ", rate_file});
      check(status == 0, $sformatf("floating-point rate model exit status %0d", status));
    end else begin
      for (int k = 0; k < 6; k++) begin
        check(kind_count[k] > Ops / 50, $sformatf("kind %0d seen %0d times", k, kind_count[k]));
      end
      check(epoch_decreases > Ops / 100, "too few epoch decreases");
      check(epoch_increases > Ops / 100, "too few epoch increases");
    end
    if (MODE == 1) begin
      check(stalls > 0, "no epoch stall was exercised");
    end
    if (MODE == 0) begin
      check(saturated_gaps > 0, "no saturated gap");
    end
    report();
  end

  // LATENCY
  // Every accepted op leaves exactly CcuLatency cycles later.
  logic [CcuLatency-1:0] in_flight = '0;

  always @(posedge clk) begin
    if (rst_n) begin
      in_flight <= {in_flight[CcuLatency-2:0], in_valid && in_ready};
      check(out_valid == in_flight[CcuLatency-1], "output not CcuLatency cycles after input");
    end
  end

endmodule
