  // SPACING AFTER A WAKE
  // A lone idle flow at 800 Gb/s (rate_min = rate_max) with 64 KB budgets is rung with two
  // quanta WAKES times. The doorbell wakes it and it is granted at once, and the second quantum
  // comes from the wheel. "Virtual time" puts that grant within 8 cycles of budget x gap after
  // the wake's. Each wake comes 300 to 315 cycles after the last grant, so the flow's due has
  // passed, and the 16 offsets move the wake across the fine slots of the wheel.
  task automatic test_spec_wake();
    int unsigned flow, wakes, count, measured, bad;
    longint unsigned rung, previous;
    real ideal, spacing, worst, low, high;
    profile_t p;
    bit ok;
    if (!$value$plusargs("WAKES=%d", wakes)) wakes = 64;
    p = make_profile(Rate800G, Rate800G, 16, 0);
    p.wnd_init = 24'hFF_FFFF;
    p.wnd_ceil = 24'hFF_FFFF;
    p.burst_cycles = 24'd64;
    load_profile(3, p);
    flow = 1 + $urandom_range(Flows - 2);
    create_flows('{flow}, 3, 1);
    sink.record = 1'b1;
    sink.log.delete();
    ideal = 65536.0 * real'(model.flows[flow].gap) / 16777216.0;
    count = 0;
    measured = 0;
    bad = 0;
    worst = 0.0;
    low = 1.0e9;
    high = 0.0;
    previous = 0;
    for (int unsigned w = 0; w < wakes; w++) begin
      int unsigned from;
      int first, second;
      from = sink.log.size();
      count += 2 * 65536;
      db_send(flow, count);
      rung = cycle;
      wait_granted(flow, count, 5000, ok);
      check(ok, $sformatf("wake %0d: granted %0d of %0d bytes", w, model.flows[flow].granted_flow,
                          count));
      if (!ok) break;
      first = -1;
      second = -1;
      for (int unsigned i = from; i < sink.log.size(); i++) begin
        if (int'(sink.log[i].g.flow) != flow || sink.log[i].g.probe) continue;
        if (first < 0) first = i;
        else if (second < 0) second = i;
      end
      check(first >= 0 && second >= 0, $sformatf("wake %0d: two data grants after the doorbell",
                                                  w));
      if (first < 0 || second < 0) break;
      if (previous != 0) begin
        check(real'(sink.log[first].cycle - previous) >= ideal - 8.0,
              $sformatf("wake %0d: woken %0d cycles after the grant before, budget x gap %0.2f", w,
                        sink.log[first].cycle - previous, ideal));
      end
      spacing = real'(sink.log[second].cycle - sink.log[first].cycle);
      measured++;
      if (spacing < low) low = spacing;
      if (spacing > high) high = spacing;
      if (spacing - ideal > worst || ideal - spacing > worst) begin
        worst = (spacing > ideal) ? spacing - ideal : ideal - spacing;
      end
      if (spacing - ideal > 8.0 || ideal - spacing > 8.0) begin
        bad++;
        check(1'b0, $sformatf("wake %0d: doorbell at %0d, wake grant at %0d, next grant %0.0f cycles later, budget x gap %0.2f (\"Virtual time\")",
                              w, rung, sink.log[first].cycle, spacing, ideal));
      end
      previous = sink.log[second].cycle;
      while (cycle < previous + 300 + (w % 16)) @(negedge clk);
    end
    $display("spec_wake: %0d wakes measured, spacing after the wake %0.0f to %0.0f cycles for budget x gap %0.2f, worst error %0.2f, %0d beyond 8",
             measured, low, high, ideal, worst, bad);
    check(measured == wakes, $sformatf("spec_wake: %0d of %0d wakes measured", measured, wakes));
    sink.record = 1'b0;
    drain(100000);
    compare_counters();
  endtask

  // OPEN TEST
  // One flow per case at a fixed 800 Gb/s with a fixed window (wnd_init = wnd_floor = wnd_ceil)
  // and no timeouts is rung with far more than its window, and no ACK comes. By "Grant
  // decision" it is granted in whole budgets while G - C < W + 2^mtu_log2 and then blocks, with
  // W = (cwnd << mtu_log2) >> 8 and the effective mtu_log2 and quantum_log2 of "Profiles". An
  // ACK then completes one budget, and the flow must be granted up to the same bound again.
  typedef struct {
    int unsigned mtu_log2;
    int unsigned quantum_log2;
    int unsigned cwnd;
  } open_case_t;

  // Bytes granted from g on, in budgets of q, before G - C reaches W + 2^mtu_log2.
  function automatic int unsigned open_bound(int unsigned g, int unsigned c, int unsigned w,
                                             int unsigned mtu, int unsigned q);
    while (g - c < w + mtu) g += q;
    return g;
  endfunction

  task automatic open_settle(int unsigned flow, int unsigned want, string what);
    bit ok;
    wait_granted(flow, want, 20000, ok);
    wait_cycles(2000);
    check(model.flows[flow].granted_flow == want,
          $sformatf("%s: granted %0d bytes, expected %0d (G - C below W + 2^mtu_log2)", what,
                    model.flows[flow].granted_flow, want));
  endtask

  task automatic test_spec_open();
    open_case_t cases[6] = '{'{12, 12, 256}, '{12, 12, 384}, '{10, 8, 512}, '{15, 12, 256},
                             '{4, 8, 1024}, '{12, 12, 0}};
    profile_t p;
    fb_desc_t d;
    int unsigned flow, mtu_eff, q_eff, w, want, completed;
    foreach (cases[i]) begin
      string what;
      mtu_eff = cases[i].mtu_log2 < 8 ? 8 : (cases[i].mtu_log2 > 13 ? 13 : cases[i].mtu_log2);
      q_eff = cases[i].quantum_log2 < 8 ? 8 : (cases[i].quantum_log2 > 16 ? 16 :
                                               cases[i].quantum_log2);
      w = (cases[i].cwnd << mtu_eff) >> 8;
      what = $sformatf("mtu_log2 %0d, quantum_log2 %0d, cwnd %0d (W %0d)", cases[i].mtu_log2,
                       cases[i].quantum_log2, cases[i].cwnd, w);
      p = make_profile(Rate800G, Rate800G, cases[i].quantum_log2, 0);
      p.mtu_log2 = 4'(cases[i].mtu_log2);
      p.wnd_init = 24'(cases[i].cwnd);
      p.wnd_floor = 24'(cases[i].cwnd);
      p.wnd_ceil = 24'(cases[i].cwnd);
      load_profile(2 + i, p);
      flow = 200 + 8 * i;
      create_flows('{flow}, 2 + i, 1);
      check(model.flows[flow].window[0] == w,
            $sformatf("%s: model window %0d", what, model.flows[flow].window[0]));
      ring(flow, 1 << 24);

      // blocked with nothing completed
      want = open_bound(0, 0, w, 1 << mtu_eff, 1 << q_eff);
      open_settle(flow, want, what);

      // reopened by an ACK of one budget
      completed = 1 << q_eff;
      d = make_ack(flow, 0);
      d.retx = 1'b1;
      d.pos = completed;
      fb_send(d);
      want = open_bound(want, completed, w, 1 << mtu_eff, 1 << q_eff);
      open_settle(flow, want, {what, ", after an ACK"});
      $display("spec_open: %s, allowance %0d, %0d bytes granted before the ACK, %0d after it",
               what, 1 << mtu_eff, open_bound(0, 0, w, 1 << mtu_eff, 1 << q_eff), want);
    end
    drain(100000);
    compare_counters();
  endtask

  // DESTROY WITH GRANTS QUEUED
  // 48 flows at 800 Gb/s with 4 KB budgets in classes 0 to 6 keep m_gnt busy, so due flows wait
  // in their class lists. Each round creates a flow F of class 7 with backlog, lets it be
  // granted and destroys it while m_gnt_tready is held low for 5 to 400 cycles from 0 to 60
  // cycles after the CMD_PUSH write (even rounds), or is high on 5% to 40% of cycles from before
  // the push (odd rounds). CPL_STATUS is polled until the completion is in the queue. Every
  // class quantum is one budget, so F, alone in its class, takes one pop in eight while it is
  // due and has grants in the grant queue at most destroys. "Ordering where requests meet": no
  // grant that names F's destroyed generation may be first presented on m_gnt after the poll
  // that saw the completion. A round counts as a case when a beat was waiting on m_gnt as that
  // poll returned, and a quarter of the rounds must be cases.
  localparam int unsigned StallBusy = 48;
  localparam int unsigned StallBusyFirst = 100;
  localparam int unsigned StallDestroyFirst = 2007;

  int unsigned gone_flow = 32'hFFFF_FFFF;
  bit [7:0] gone_gen = '0;
  longint unsigned gone_cpl = 0;  // cycle of the poll that saw the completion, 0 before
  int unsigned gone_before = 0;
  int unsigned gone_after = 0;
  longint unsigned gone_late = 0;  // latest first presentation after the completion
  bit gnt_waiting = 1'b0;  // the beat on m_gnt was presented in an earlier cycle

  always @(negedge clk) if (area == AreaTop) begin
    grant_desc_t g;
    #(SampleDelay);
    g = grant_desc_t'(bus.gnt_data);
    if (bus.rst_n && bus.gnt_valid && !gnt_waiting && int'(g.flow) == gone_flow &&
        g.gen == gone_gen) begin
      if (gone_cpl != 0 && cycle > gone_cpl) begin
        gone_after++;
        if (cycle - gone_cpl > gone_late) gone_late = cycle - gone_cpl;
        if (gone_after <= 10) begin
          check(1'b0, $sformatf("cycle %0d: grant of flow %0d gen %0d first presented %0d cycles after its destroy's completion was read",
                                cycle, gone_flow, gone_gen, cycle - gone_cpl));
        end
      end else begin
        gone_before++;
      end
    end
    gnt_waiting = bus.rst_n && bus.gnt_valid && !bus.gnt_ready;
  end

  // Pushes a command with m_gnt held as asked: stalled from a random offset after the CMD_PUSH
  // write, or throttled from before it.
  task automatic stall_push(cmd_t c, bit stall, output longint unsigned pushed);
    bit [1:0] resp;
    bit [31:0] args[3];
    args[0] = {1'b0, c.class_id, c.profile, c.gen, c.flow};
    args[1] = {c.entropy, c.tag, 4'b0, c.npaths};
    args[2] = c.weight;
    if (!stall) sink.stall_percent = $urandom_range(60, 95);
    for (int k = 0; k < 3; k++) begin
      wr(RegCmdArg0 + 16'(4 * k), args[k], resp);
      void'(model.reg_write(RegCmdArg0 + 16'(4 * k), args[k], 4'hF));
    end
    sb.command_start(int'(c.flow));
    cmd_pending.push_back('{cmd: c, t_push: bus.time_ns});
    if (stall) begin
      sink.stall_from = cycle + 64'($urandom_range(0, 60));
      sink.stall_to = sink.stall_from + 64'($urandom_range(5, 400));
    end
    wr(RegCmdPush, 32'(c.op), resp);
    pushed = cycle;
    check(resp == 2'b00, $sformatf("push of a destroy of flow %0d: response %0d", c.flow, resp));
  endtask

  // Reads the destroy's completion and books it in the model. The model keeps the destroyed
  // generation open for grants until the caller closes it, because a beat presented before the
  // completion may still transfer long after it.
  task automatic stall_completion(int unsigned flow, int unsigned gen);
    bit [31:0] data;
    pending_cmd_t pc;
    cmd_result_t r;
    rd_value(RegCplData, data);
    check(data[0] && cmd_pending.size() == 1,
          $sformatf("destroy of flow %0d: CPL_DATA %h with %0d commands pending", flow, data,
                    cmd_pending.size()));
    if (!data[0] || cmd_pending.size() == 0) return;
    pc = cmd_pending.pop_front();
    r = sb.command_end(pc.cmd, pc.t_push, bus.time_ns);
    check(data[3:1] == r.cpl.status && data[5:4] == r.cpl.op && data[15:8] == r.cpl.tag &&
          data[31:16] == r.cpl.flow && r.cpl.status == CplOk,
          $sformatf("destroy of flow %0d gen %0d: completion %h, model status %0d", flow, gen,
                    data, r.cpl.status));
  endtask

  task automatic test_spec_destroy_stall();
    int unsigned ids[$];
    int unsigned rounds, cases, stall_cases, throttle_cases, hits;
    longint unsigned start, pushed;
    bit [31:0] status;
    profile_t p;
    bit ok;
    if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 200;
    p = make_profile(Rate800G, Rate800G, 12, 0);
    p.wnd_init = 24'hFF_FFFF;
    p.wnd_ceil = 24'hFF_FFFF;
    load_profile(0, p);
    for (int unsigned c = 0; c < 8; c++) reg_write(RegClassQuantum + 16'(4 * c), 32'd4096);
    for (int unsigned f = StallBusyFirst; ids.size() < StallBusy; f++) begin
      if (f % 8 != 7) ids.push_back(f);
    end
    create_flows(ids, 0, 1);
    foreach (ids[i]) ring(ids[i], 32'h4000_0000);
    wait_cycles(2000);
    cases = 0;
    stall_cases = 0;
    throttle_cases = 0;
    hits = 0;
    for (int unsigned r = 0; r < rounds; r++) begin
      int unsigned flow, gen, after;
      bit stall, waiting;
      flow = StallDestroyFirst + 8 * r;
      gen = 1 + r % 200;
      stall = r % 2 == 0;
      create_flows('{flow}, 0, gen);
      ring(flow, 32'h0100_0000);
      wait_granted(flow, 2 * 4096, 20000, ok);
      check(ok, $sformatf("round %0d: flow %0d granted %0d bytes before its destroy", r, flow,
                          model.flows[flow].granted_flow));
      wait_cycles(64'($urandom_range(0, 300)));
      check(model.backlog(flow) > 0, $sformatf("round %0d: flow %0d has backlog at its destroy",
                                               r, flow));

      // destroy with m_gnt held, and poll until the completion is in the queue
      gone_flow = flow;
      gone_gen = 8'(gen);
      gone_cpl = 0;
      after = gone_after;
      stall_push(make_cmd(CmdDestroy, flow, gen, 0), stall, pushed);
      start = cycle;
      do begin
        rd_value(RegCplStatus, status);
      end while (status[4:0] == 0 && cycle - start < 20000);
      gone_cpl = cycle;
      waiting = gnt_waiting;
      check(status[4:0] == 5'd1, $sformatf("round %0d: CPL_STATUS %h after %0d cycles", r, status,
                                           cycle - start));
      if (waiting) begin
        cases++;
        if (stall) stall_cases++;
        else throttle_cases++;
      end
      stall_completion(flow, gen);

      // release m_gnt and let every grant decided before the destroy leave
      if (!stall) begin
        wait_cycles(64'($urandom_range(0, 400)));
        sink.stall_percent = 0;
      end
      while (cycle < sink.stall_to) @(negedge clk);
      wait_cycles(200);
      if (gone_after != after) hits++;
      if ($test$plusargs("ROUND_TRACE") || gone_after != after) begin
        $display("spec_destroy_stall round %0d: flow %0d gen %0d, destroy pushed at %0d, completion seen at %0d, %s, beat waiting %0d, %0d grants of the destroyed generation after it",
                 r, flow, gen, pushed, gone_cpl,
                 stall ? $sformatf("stall %0d to %0d", sink.stall_from, sink.stall_to) :
                         "throttled", waiting, gone_after - after);
      end
      model.command_done(flow);
      gone_flow = 32'hFFFF_FFFF;
    end
    $display("spec_destroy_stall: %0d destroys, %0d with a beat waiting on m_gnt at the completion (%0d stalled, %0d throttled), grants of the destroyed generation first presented before the completion %0d, after it %0d in %0d rounds, latest %0d cycles after",
             rounds, cases, stall_cases, throttle_cases, gone_before, gone_after, hits, gone_late);
    check(gone_after == 0, $sformatf("spec_destroy_stall: %0d grants of a destroyed generation first presented after the completion, in %0d of %0d destroys",
                                     gone_after, hits, rounds));
    check(cases >= rounds / 4, $sformatf("spec_destroy_stall: %0d of %0d destroys met m_gnt held with a beat waiting, at least %0d needed",
                                         cases, rounds, rounds / 4));
    spec_commands(CmdDestroy, ids, 0);
    wait_cycles(3000);
    check(sb.write_errors == 0 && sb.grant_errors == 0,
          $sformatf("%0d PARAM writes and %0d grants differ from the model", sb.write_errors,
                    sb.grant_errors));
    compare_counters();
  endtask
