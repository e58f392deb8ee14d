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
