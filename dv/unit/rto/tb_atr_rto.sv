// Flow timers and the event lane's op arbiter against a model of their deadlines.
module tb_atr_rto #(
    parameter int unsigned FLOWS = 4096,
    parameter int unsigned PATHS = 8
);

  import atr_pkg::*;
  import atr_ctx_pkg::*;
  import atr_tb_pkg::*;

  localparam int unsigned SlotWidth = $clog2(FLOWS);
  localparam longint unsigned RtoDefault = 1_000_000;  // ns
  localparam longint unsigned TimerBound = 64'(FLOWS) * (3 + 2 * 64'(PATHS)) + 512;
  localparam longint unsigned StartNs = 64'h1_0000_0000 - 64'd1_500_000;  // t32 wraps in phase 2
  localparam int unsigned ResultLatency = 17;  // issue to publish of a check op
  localparam longint unsigned CreateGap = 150;  // least cycles between two creates in phase 8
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
  logic op_late;
  logic fb_load = 1'b1;  // feedback waits in every cycle
  logic fb_ready;
  longint unsigned Rto = RtoDefault;
  longint unsigned probe_after = 0;  // a path op fails the path, whose probes fall due then
  logic creating = 1'b0;  // creates wait from CreateGap cycles after the last one
  logic cmd_valid = 1'b0;
  logic cmd_ready;
  cmd_t cmd;
  longint unsigned last_create = 0;
  int unsigned creates = 0;
  logic fb_beat;
  int unsigned ingress_beats = 0;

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
      .op_late_o  (op_late),
      .res_valid_i(res_valid),
      .res_slot_i (res_slot),
      .res_armed_i(res_armed),
      .res_time_i (res_time),
      .res_rel_i  (res_rel),
      .res_due_i  (res_due)
  );

  // EVENT-LANE ARBITER
  // The lane's own arbiter decides which slots the timer ops take, with feedback waiting in
  // every cycle under full load, creates in phase 8 and no spill ops. One beat is kept in
  // ingress, so a create waits for at most one feedback event, the fewest the lane allows.
  atr_ctx_pkg::stage_t iss;
  logic iss_go;

  assign fb_beat = enable && (ingress_beats == 0 || fb_ready);

  always @(posedge clk) begin
    if (!rst_n) begin
      ingress_beats <= 0;
    end else begin
      ingress_beats <= ingress_beats + 32'(fb_beat) - 32'(fb_ready);
    end
  end

  always_comb begin
    cmd = '0;
    cmd.op = CmdCreate;
    cmd.flow = FlowIdWidth'(creates % FLOWS);
    cmd.npaths = 4'(PATHS);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      cmd_valid <= 1'b0;
    end else if (cmd_valid && cmd_ready) begin
      cmd_valid   <= 1'b0;
      last_create <= cycle;
      creates     <= creates + 1;
    end else if (creating && cycle >= last_create + CreateGap) begin
      cmd_valid <= 1'b1;
    end
  end

  atr_ctx_issue #(
      .SlotWidth(SlotWidth),
      .Paths    (PATHS)
  ) u_issue (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .enable_i       (enable),
      .t32_i          (now_ns[TsWidth-1:0]),
      .fb_beat_i      (fb_beat),
      .fb_valid_i     (fb_load && enable),
      .fb_ready_o     (fb_ready),
      .fb_op_i        ('0),
      .cmd_valid_i    (cmd_valid),
      .cmd_ready_o    (cmd_ready),
      .cmd_i          (cmd),
      .cmd_bad_profile_i(1'b0),
      .cmd_block_i    (1'b0),
      .tmr_valid_i    (op_valid),
      .tmr_ready_o    (op_ready),
      .tmr_check_i    (op_check),
      .tmr_late_i     (op_late),
      .tmr_slot_i     (op_slot),
      .tmr_path_i     (op_path),
      .spill_valid_i  (1'b0),
      .spill_ready_o  (),
      .spill_op_i     ('0),
      .cmd_push_i     (cmd_ready),
      .cmd_queued_i   ('0),
      .hold_i         (1'b0),
      .iss_o          (iss),
      .iss_go_o       (iss_go)
  );

  // Feedback slots taken while timer ops wait
  longint unsigned busy_cycles = 0;
  longint unsigned busy_fb = 0;

  always @(posedge clk) begin
    if (rst_n && enable && fb_load && op_valid) begin
      busy_cycles++;
      if (fb_ready) busy_fb++;
    end
  end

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
  longint unsigned worst_path_late = 0;
  int unsigned early = 0;
  bit steady = 1'b0;  // paths make progress between checks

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

  // The least timeout over the valid profiles, and the least of timeout and probe interval.
  function automatic longint unsigned cap_of(bit with_probe);
    longint unsigned c;
    c = 64'(TimerRelMax);
    for (int unsigned i = 0; i < NumProfiles; i++) begin
      longint unsigned wait_ns;
      wait_ns = 64'(profile[i].rto_ns);
      if (with_probe && profile[i].probe_ns != 0 && 64'(profile[i].probe_ns) < wait_ns) begin
        wait_ns = 64'(profile[i].probe_ns);
      end
      if (profile[i].valid && profile[i].rto_ns != 0 && wait_ns + 1 < c) c = wait_ns + 1;
    end
    return c;
  endfunction

  function automatic longint unsigned cycles_late(longint unsigned due_ns);
    return (now_ns > due_ns) ? ((now_ns - due_ns) * 1000) / 2604 : 0;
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

  // STAND-IN FOR THE REST OF THE EVENT LANE
  always @(posedge clk) begin
    if (rst_n && op_valid && op_ready) begin
      int unsigned s;
      longint unsigned e;
      s = 32'(op_slot);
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
        begin
          longint unsigned limit;
          limit = cap_of(r.due != '0);
          rearm[s] = r.armed ? now_ns + ((r.rel < limit) ? r.rel : limit) : None;
        end
        results.push_back(r);
      end else begin
        int unsigned p;
        p = 32'(op_path);
        path_ops++;
        check(p < PATHS && owed[s][p] != 0, $sformatf("path op %0d.%0d that no check asked for",
                                                      s, p));
        if (p < PATHS && owed[s][p] != 0) begin
          longint unsigned late;
          late = cycles_late(deadline[s][p]);
          if (late > worst_path_late) worst_path_late = late;
          owed[s][p]--;
          owed_total--;
          deadline[s][p] = (probe_after != 0) ? now_ns + probe_after + 1 : None;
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

  // Every armed obligation must have been met within the limit.
  task automatic check_owed_times(string phase, longint unsigned limit = 64'(TimerSlack));
    int unsigned missed;
    missed = 0;
    for (int unsigned s = 0; s < FLOWS; s++) begin
      longint unsigned e;
      e = earliest(s);
      if (e != None && cycles_late(e) > limit + 64) begin
        missed++;
      end
    end
    check(missed == 0, $sformatf("%s: %0d flows past their deadline by more than %0d cycles",
                                 phase, missed, limit));
    $display("%s: worst lateness so far %0d cycles, %0d checks, %0d path ops", phase, worst_late,
             checks, path_ops);
  endtask

  // A reset of the timers with nothing armed afterwards.
  task automatic restart();
    rst_n <= 1'b0;
    enable <= 1'b0;
    repeat (3) @(posedge clk);
    clear_model();
    cancelled.delete();
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);
    enable <= 1'b1;
    // The least timeout is known after one pass over the profiles, as it is in the engine
    // long before its init sweep ends.
    repeat (2 * NumProfiles) @(posedge clk);
  endtask

  // Every path of flow s granted in one cycle, so its paths share a deadline.
  task automatic grant_all(int unsigned s);
    cancelled.delete(s);
    for (int unsigned p = 0; p < PATHS; p++) begin
      deadline[s][p] = now_ns + Rto + 1;
    end
    arm_valid <= 1'b1;
    arm_slot  <= SlotWidth'(s);
    arm_time  <= now_ns[TsWidth-1:0];
  endtask

  // Flows 0 to n - 1 armed one per cycle, then left without progress: every path times out.
  task automatic run_all_due(string phase, int unsigned n, longint unsigned cycles);
    for (int unsigned s = 0; s < n; s++) begin
      @(posedge clk);
      grant_all(s);
    end
    @(posedge clk);
    arm_valid <= 1'b0;
    run_random(cycles, 0, 0);
    probe_after = 0;
    run_random(64'(TimerSlack) + 1000, 0, 0);
    check(owed_total == 0, $sformatf("%s: %0d path ops never issued", phase, owed_total));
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
    fb_load = 1'b0;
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
      restart();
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
      fb_load = 1'b0;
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
      fb_load = 1'b1;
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
    check(checks > 1000 && path_ops > 50, $sformatf("checks %0d, path ops %0d", checks, path_ops));
    $display("checks %0d, path ops %0d, worst lateness %0d cycles (slack %0d)", checks, path_ops,
             worst_late, TimerSlack);
    check(worst_late <= 64'(TimerSlack), "a check came later than the slack after its deadline");

    // 6. every flow falls due at once with every path timed out, under full feedback load
    $display("phase 6: %0d flows due together, %0d paths each, full load", FLOWS, PATHS);
    restart();
    steady = 1'b0;
    fb_load = 1'b1;
    worst_late = 0;
    worst_path_late = 0;
    busy_cycles = 0;
    busy_fb = 0;
    begin
      int unsigned checks_before;
      int unsigned path_ops_before;
      checks_before = checks;
      path_ops_before = path_ops;
      run_all_due("phase 6", FLOWS, Rto * 384 / 1000 + 2 * TimerBound);
      check(checks - checks_before >= FLOWS && path_ops - path_ops_before == FLOWS * PATHS,
            $sformatf("phase 6: %0d checks and %0d path ops", checks - checks_before,
                      path_ops - path_ops_before));
    end
    $display("phase 6: worst check %0d and worst timeout %0d cycles late (bound %0d)",
             worst_late, worst_path_late, TimerBound);
    $display("phase 6: feedback took %0d of %0d slots while timer ops waited (%0.1f%%)", busy_fb,
             busy_cycles, 100.0 * real'(busy_fb) / real'(busy_cycles));
    check(worst_late <= TimerBound && worst_path_late <= TimerBound,
          "a check or timeout came later than the bound");
    check(2 * busy_fb + 64 >= busy_cycles, "feedback kept one slot in two");
    check_owed_times("phase 6", TimerBound);

    // 7. failed paths probed at a probe interval below and above the timeout
    for (int unsigned run = 0; run < 2; run++) begin
      longint unsigned probe;
      Rto = 100_000;
      probe = (run == 0) ? 30_000 : 250_000;
      profile[0].rto_ns = 32'(Rto);
      profile[0].probe_ns = 32'(probe);
      $display("phase 7: rto_ns %0d, probe_ns %0d, 64 flows fail and are probed", Rto, probe);
      restart();
      worst_late = 0;
      probe_after = probe;
      run_all_due("phase 7", 64, (Rto + 4 * probe) * 384 / 1000);
      $display("phase 7: worst check %0d cycles late, %0d early checks", worst_late, early);
      check(worst_late <= 64'(TimerSlack), "a probe check came later than the slack");
      check_owed_times("phase 7");
    end

    // 8. phase 6 again with a create waiting from every CreateGap cycles
    $display("phase 8: %0d flows due together, a create every %0d cycles", FLOWS, CreateGap);
    Rto = RtoDefault;
    profile[0].rto_ns = 32'(Rto);
    profile[0].probe_ns = '0;
    probe_after = 0;
    restart();
    worst_late = 0;
    worst_path_late = 0;
    busy_cycles = 0;
    busy_fb = 0;
    begin
      longint unsigned bound;
      longint unsigned next;
      int unsigned creates_before;
      // Each create in the window can hold a timer op for PATHS - 1 more cycles.
      bound = TimerBound;
      next = 0;
      while (next != bound) begin
        next  = bound;
        bound = TimerBound + 64'(PATHS - 1) * ((next + CreateGap - 1) / CreateGap);
      end
      creates_before = creates;
      last_create = cycle;
      creating = 1'b1;
      run_all_due("phase 8", FLOWS, Rto * 384 / 1000 + 2 * bound);
      creating = 1'b0;
      $display("phase 8: %0d creates, worst check %0d and worst timeout %0d cycles late (bound %0d)",
               creates - creates_before, worst_late, worst_path_late, bound);
      $display("phase 8: feedback took %0d of %0d slots while timer ops waited (%0.1f%%)",
               busy_fb, busy_cycles, 100.0 * real'(busy_fb) / real'(busy_cycles));
      check(creates - creates_before > 1000, "phase 8: too few creates");
      check(worst_late <= bound && worst_path_late <= bound,
            "phase 8: a check or timeout came later than the bound with creates");
      check(64'(PATHS + 3) * busy_fb + 64 >= busy_cycles,
            "phase 8: feedback kept one slot in PATHS + 3");
      check_owed_times("phase 8", bound);
    end

    check(early == 0, $sformatf("%0d early checks", early));
    report();
  end

  initial begin
    #(2 * 64'd6_000_000);
    watchdog_expired("tb_atr_rto", 6_000_000);
  end

endmodule
