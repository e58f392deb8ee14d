// Flow timers against a model of their deadlines, with a stand-in for the event lane.
module tb_atr_rto #(
    parameter int unsigned FLOWS = 4096,
    parameter int unsigned PATHS = 8
);

  import atr_pkg::*;
  import atr_ctx_pkg::*;
  import atr_tb_pkg::*;

  localparam int unsigned SlotWidth = $clog2(FLOWS);
  localparam longint unsigned Rto = 1_000_000;  // ns
  localparam longint unsigned Cap = Rto + 1;
  localparam longint unsigned StartNs = 64'h1_0000_0000 - 64'd1_500_000;  // t32 wraps in phase 2
  localparam int unsigned ResultLatency = 17;  // issue to publish of a check op
  localparam longint unsigned None = 64'hFFFF_FFFF_FFFF_FFFF;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic enable = 1'b0;
  longint unsigned cycle = 0;
  longint unsigned now_ns;
  profile_t profile[NumProfiles];
  logic arm_valid = 1'b0;
  logic [SlotWidth-1:0] arm_slot = '0;
  logic [TsWidth-1:0] arm_time = '0;
  logic op_valid;
  logic op_ready;
  logic op_check;
  logic [SlotWidth-1:0] op_slot;
  logic [PathWidth-1:0] op_path;
  logic res_valid = 1'b0;
  logic [SlotWidth-1:0] res_slot = '0;
  atr_ctx_pkg::timer_arm_e res_armed = atr_ctx_pkg::ResIdle;
  logic [TsWidth-1:0] res_time = '0;
  logic [TimerRelWidth-1:0] res_rel = '0;
  logic [PATHS-1:0] res_due = '0;

  always #1 clk = ~clk;

  // Time advances 2.604 ns per cycle, as at 384 MHz.
  assign now_ns = StartNs + (cycle * 64'd2604) / 64'd1000;

  atr_rto #(
      .Flows(FLOWS),
      .Paths(PATHS)
  ) u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .enable_i   (enable),
      .t32_i      (now_ns[TsWidth-1:0]),
      .profile_i  (profile),
      .arm_valid_i(arm_valid),
      .arm_slot_i (arm_slot),
      .arm_time_i (arm_time),
      .op_valid_o (op_valid),
      .op_ready_i (op_ready),
      .op_check_o (op_check),
      .op_slot_o  (op_slot),
      .op_path_o  (op_path),
      .res_valid_i(res_valid),
      .res_slot_i (res_slot),
      .res_armed_i(res_armed),
      .res_time_i (res_time),
      .res_rel_i  (res_rel),
      .res_due_i  (res_due)
  );

  // MODEL
  // Per path the deadline of its own timeout (None when the path has nothing in flight), and
  // per flow the time of the re-arm returned by its last check. A check is legal at or after
  // the earliest of these and is owed by that time plus the slack.
  longint unsigned deadline[FLOWS][PATHS];
  longint unsigned rearm[FLOWS];
  longint unsigned drained[FLOWS];  // deadlines of paths that drained since the last check
  int unsigned owed[FLOWS][PATHS];  // path ops owed from due masks
  int unsigned owed_total = 0;
  int unsigned checks = 0;
  int unsigned path_ops = 0;
  longint unsigned worst_late = 0;
  int unsigned early = 0;
  bit steady = 1'b0;  // paths make progress between checks
  int unsigned ready_gap = 16;  // cycles between timer ops the lane takes
  longint unsigned last_take = 0;

  typedef struct {
    longint unsigned at;
    logic [SlotWidth-1:0] slot;
    logic armed;
    logic spill;  // from an evict or install of the lane
    longint unsigned time_ns;
    longint unsigned rel;
    logic [PATHS-1:0] due;
  } result_t;
  result_t results[$];
  longint unsigned cancelled[int unsigned];  // cycle of the cancel of a slot
  int unsigned stale_checks = 0;

  function automatic longint unsigned earliest(int unsigned s);
    longint unsigned e;
    e = (rearm[s] < drained[s]) ? rearm[s] : drained[s];
    for (int unsigned p = 0; p < PATHS; p++) begin
      if (deadline[s][p] < e) e = deadline[s][p];
    end
    return e;
  endfunction

  function automatic void clear_model();
    for (int unsigned s = 0; s < FLOWS; s++) begin
      rearm[s] = None;
      drained[s] = None;
      for (int unsigned p = 0; p < PATHS; p++) begin
        deadline[s][p] = None;
        owed[s][p] = 0;
      end
    end
    owed_total = 0;
    results.delete();
  endfunction

  // A grant that finds path p empty arms the flow.
  task automatic grant(int unsigned s, int unsigned p);
    cancelled.delete(s);
    if (deadline[s][p] == None) begin
      deadline[s][p] = now_ns + Rto + 1;
      arm_valid <= 1'b1;
      arm_slot  <= SlotWidth'(s);
      arm_time  <= now_ns[TsWidth-1:0];
    end
  endtask

  // STAND-IN FOR THE EVENT LANE
  assign op_ready = enable && (cycle - last_take >= 64'(ready_gap));

  always @(posedge clk) begin
    if (rst_n && op_valid && op_ready) begin
      int unsigned s;
      longint unsigned e;
      s = 32'(op_slot);
      last_take <= cycle;
      if (op_check && cancelled.exists(s)) begin
        // A check found due before the cancel may still issue, and finds the slot empty.
        result_t r;
        stale_checks++;
        check(cycle - cancelled[s] < 64'd1000, $sformatf(
              "check of slot %0d %0d cycles after its timer was cancelled", s,
              cycle - cancelled[s]));
        r = '{at: cycle + 64'(ResultLatency), slot: op_slot, armed: 1'b0, spill: 1'b0,
              time_ns: now_ns, rel: 64'(TimerRelMax), due: '0};
        results.push_back(r);
      end else if (op_check) begin
        result_t r;
        checks++;
        e = earliest(s);
        if (e == None || now_ns < e) begin
          early++;
          check(1'b0, $sformatf("check of slot %0d at %0d before its deadline %0d", s, now_ns, e));
        end else begin
          longint unsigned late;
          late = ((now_ns - e) * 1000) / 2604;
          if (late > worst_late) worst_late = late;
        end
        r.at = cycle + 64'(ResultLatency);
        r.slot = op_slot;
        r.time_ns = now_ns;
        r.due = '0;
        r.rel = 64'(TimerRelMax);
        r.armed = 1'b0;
        r.spill = 1'b0;
        for (int unsigned p = 0; p < PATHS; p++) begin
          if (steady && deadline[s][p] != None) begin
            deadline[s][p] = now_ns - 64'($urandom_range(0, 20000)) + Rto + 1;
          end
          if (deadline[s][p] != None) begin
            r.armed = 1'b1;
            if (deadline[s][p] <= now_ns) begin
              r.due[p] = 1'b1;
              owed[s][p]++;
              owed_total++;
            end else if (deadline[s][p] - now_ns < r.rel) begin
              r.rel = deadline[s][p] - now_ns;
            end
          end
        end
        drained[s] = None;
        rearm[s] = r.armed ? now_ns + ((r.rel < Cap) ? r.rel : Cap) : None;
        results.push_back(r);
      end else begin
        int unsigned p;
        p = 32'(op_path);
        path_ops++;
        check(p < PATHS && owed[s][p] != 0, $sformatf("path op %0d.%0d that no check asked for",
                                                      s, p));
        if (p < PATHS && owed[s][p] != 0) begin
          owed[s][p]--;
          owed_total--;
          deadline[s][p] = None;
        end
      end
    end
  end

  always @(posedge clk) begin
    res_valid <= 1'b0;
    if (results.size() != 0 && results[0].at <= cycle) begin
      result_t r;
      r = results.pop_front();
      res_valid <= 1'b1;
      res_slot  <= r.slot;
      if (r.spill) begin
        res_armed <= r.armed ? atr_ctx_pkg::ResRearm : atr_ctx_pkg::ResCancel;
      end else begin
        res_armed <= r.armed ? atr_ctx_pkg::ResArmed : atr_ctx_pkg::ResIdle;
      end
      res_time  <= r.time_ns[TsWidth-1:0];
      res_rel   <= TimerRelWidth'(r.rel);
      res_due   <= r.due;
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // PHASES
  task automatic run_random(longint unsigned cycles, int unsigned grant_rate,
                           int unsigned drain_rate);
    for (longint unsigned c = 0; c < cycles; c++) begin
      @(posedge clk);
      arm_valid <= 1'b0;
      if ($urandom_range(0, 99) < grant_rate) begin
        grant($urandom_range(0, FLOWS - 1), $urandom_range(0, PATHS - 1));
      end
      // Paths drain without telling the timers; the next check disarms them.
      if ($urandom_range(0, 999) < drain_rate) begin
        int unsigned s;
        int unsigned p;
        s = $urandom_range(0, FLOWS - 1);
        p = $urandom_range(0, PATHS - 1);
        if (deadline[s][p] < drained[s]) drained[s] = deadline[s][p];
        deadline[s][p] = None;
      end
    end
    @(posedge clk);
    arm_valid <= 1'b0;
  endtask

  // Every armed obligation must have been met within the slack.
  task automatic check_owed_times(string phase);
    int unsigned missed;
    missed = 0;
    for (int unsigned s = 0; s < FLOWS; s++) begin
      longint unsigned e;
      e = earliest(s);
      if (e != None && now_ns > e && ((now_ns - e) * 1000) / 2604 > 64'(TimerSlack) + 64) begin
        missed++;
      end
    end
    check(missed == 0, $sformatf("%s: %0d flows past their deadline by more than the slack",
                                 phase, missed));
    $display("%s: worst lateness so far %0d cycles, %0d checks, %0d path ops", phase, worst_late,
             checks, path_ops);
  endtask

  initial begin
    for (int unsigned i = 0; i < NumProfiles; i++) begin
      profile[i] = '0;
    end
    profile[0].valid  = 1'b1;
    profile[0].rto_ns = 32'(Rto);
    profile[3].valid  = 1'b1;
    profile[3].rto_ns = 32'(Rto * 4);
    clear_model();

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (40) @(posedge clk);
    enable <= 1'b1;

    // 1. sparse grants, the lane taking a timer op every 16 cycles
    $display("phase 1: sparse grants, one timer op in 16 cycles");
    run_random(400_000, 1, 1);
    check_owed_times("phase 1");

    // 2. many grants over every flow, lane free, t32 wraps
    $display("phase 2: dense grants, timer ops at every cycle");
    ready_gap = 1;
    run_random(500_000, 30, 400);
    check_owed_times("phase 2");

    // 3. reset with timers armed: no op comes out afterwards
    $display("phase 3: reset with timers armed");
    begin
      int unsigned armed_before;
      int unsigned ops_after;
      armed_before = 0;
      for (int unsigned s = 0; s < FLOWS; s++) begin
        if (earliest(s) != None) armed_before++;
      end
      check(armed_before > FLOWS / 4, $sformatf("timers armed before reset: %0d", armed_before));
      rst_n <= 1'b0;
      enable <= 1'b0;
      repeat (3) @(posedge clk);
      clear_model();
      rst_n <= 1'b1;
      repeat (4) @(posedge clk);
      enable <= 1'b1;
      ops_after = 0;
      repeat (3 * FLOWS) begin
        @(posedge clk);
        if (op_valid) ops_after++;
      end
      check(ops_after == 0, $sformatf("%0d timer ops after reset with nothing armed", ops_after));
      run_random(50_000, 5, 10);
      check_owed_times("after reset");
    end

    // 4. evicts cancel the timers of armed slots and installs re-arm idle ones
    $display("phase 4: timer cancel and re-arm by spill ops");
    begin
      int unsigned cancels;
      int unsigned rearms;
      ready_gap = 1;
      cancels = 0;
      rearms = 0;
      for (int unsigned s = 0; s < FLOWS; s += 7) begin
        @(posedge clk);
        arm_valid <= 1'b0;
        if (earliest(s) != None) begin
          results.push_back('{at: cycle, slot: SlotWidth'(s), armed: 1'b0, spill: 1'b1,
                              time_ns: now_ns, rel: 64'(TimerRelMax), due: '0});
          cancelled[s] = cycle;
          rearm[s] = None;
          drained[s] = None;
          for (int unsigned p = 0; p < PATHS; p++) begin
            owed_total -= owed[s][p];
            owed[s][p] = 0;
            deadline[s][p] = None;
          end
          cancels++;
        end else if (results.size() == 0 || results[$].slot != SlotWidth'(s)) begin
          longint unsigned rel;
          rel = 64'($urandom_range(1000, 200_000));
          results.push_back('{at: cycle, slot: SlotWidth'(s), armed: 1'b1, spill: 1'b1,
                              time_ns: now_ns, rel: rel, due: '0});
          rearm[s] = now_ns + rel;
          rearms++;
        end
      end
      run_random(400_000, 0, 0);
      check(cancels > 10 && rearms > 10, $sformatf("%0d cancels and %0d re-arms", cancels, rearms));
      $display("phase 4: %0d cancels, %0d re-arms, %0d checks of cancelled slots", cancels,
               rearms, stale_checks);
      check_owed_times("phase 4");
    end

    // 5. every path of every flow in flight and making progress, full feedback load
    $display("phase 5: %0d flows, %0d paths armed, one timer op in 16 cycles", FLOWS, PATHS);
    begin
      longint unsigned first_cycle;
      int unsigned first_ops;
      ready_gap = 16;
      // The flows start over one timeout interval, so their checks do not fall due together,
      // and from here on every check finds progress.
      steady = 1'b1;
      for (int unsigned s = 0; s < FLOWS; s++) begin
        for (int unsigned p = 0; p < PATHS; p++) begin
          @(posedge clk);
          arm_valid <= 1'b0;
          grant(s, p);
        end
        @(posedge clk);
        arm_valid <= 1'b0;
        repeat (int'(Rto * 384 / 1000 / 64'(FLOWS)) - int'(PATHS)) @(posedge clk);
      end
      @(posedge clk);
      arm_valid <= 1'b0;
      run_random(400_000, 0, 0);
      first_cycle = cycle;
      first_ops = checks + path_ops;
      run_random(1_200_000, 0, 0);
      $display("timer ops: %0d in %0d cycles, %0.2f%% of event-lane slots",
               checks + path_ops - first_ops, cycle - first_cycle,
               100.0 * real'(checks + path_ops - first_ops) / real'(cycle - first_cycle));
      check(path_ops == 0 || owed_total == 0, "path ops pending in steady state");
      check_owed_times("phase 5");
    end

    repeat (200) @(posedge clk);
    check(owed_total == 0, $sformatf("%0d path ops never issued", owed_total));
    check(early == 0, $sformatf("%0d early checks", early));
    check(checks > 1000 && path_ops > 50, $sformatf("checks %0d, path ops %0d", checks, path_ops));
    $display("checks %0d, path ops %0d, worst lateness %0d cycles (slack %0d)", checks, path_ops,
             worst_late, TimerSlack);
    check(worst_late <= 64'(TimerSlack), "a check came later than the slack after its deadline");
    report();
  end

  initial begin
    #(2 * 64'd4_000_000);
    watchdog_expired("tb_atr_rto", 4_000_000);
  end

endmodule
