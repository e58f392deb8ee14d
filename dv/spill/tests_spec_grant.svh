  // PACING ACROSS EVICTS AND INSTALLS
  // Flow F is paced at RATE Gb/s (rate_min = rate_max) with 2^QLOG-byte budgets, an open window
  // and a backlog that outlasts the test, and nothing acknowledges its grants. Its slot-mates
  // never have backlog, so their nodes pop idle and leave the slot without a node.
  localparam int unsigned PacedFlow = 21;
  // An install ends within one install job of the record's last read beat, and the attention
  // op of its wake within 84 cycles after that ("Attention server"). A fetch-back whose read
  // ends this long before the flow's due therefore wakes the flow ahead of its due.
  localparam int unsigned InstallSlack = 256;

  int unsigned paced_gbps = 10;
  int unsigned paced_qlog = 12;

  task automatic paced_setup();
    profile_t p;
    void'($value$plusargs("RATE=%d", paced_gbps));
    void'($value$plusargs("QLOG=%d", paced_qlog));
    spill_setup(3);
    p = make_profile(paced_gbps * 32'h0020_0000, paced_gbps * 32'h0020_0000, paced_qlog, 0);
    p.wnd_init = 24'hFF_FFFF;
    p.wnd_ceil = 24'hFF_FFFF;
    p.burst_cycles = 24'd64;
    load_profile(0, p);
    spill_host.read_latency_min = 8;
    spill_host.read_latency_max = 40;
    sink.record = 1'b1;
    sink.log.delete();
  endtask

  function automatic real paced_cycles(int unsigned flow, int unsigned budget);
    return real'(budget) * real'(model.flows[flow].gap) / 16777216.0;
  endfunction

  // Grants of one flow in the sink's log, from index 'from' on.
  function automatic int unsigned paced_count(int unsigned flow, int unsigned from = 0);
    int unsigned n;
    n = 0;
    for (int unsigned i = from; i < sink.log.size(); i++) if (int'(sink.log[i].g.flow) == flow) n++;
    return n;
  endfunction

  // Index in the sink's log of the last grant of a flow at or before cycle c, -1 for none.
  function automatic int paced_last(int unsigned flow, longint unsigned c);
    for (int i = sink.log.size() - 1; i >= 0; i--) begin
      if (sink.log[i].cycle <= c && int'(sink.log[i].g.flow) == flow) return i;
    end
    return -1;
  endfunction

  // Index of the first grant of a flow after cycle c, -1 for none.
  function automatic int paced_next(int unsigned flow, longint unsigned c);
    foreach (sink.log[i]) begin
      if (sink.log[i].cycle > c && int'(sink.log[i].g.flow) == flow) return i;
    end
    return -1;
  endfunction

  task automatic paced_wait_grants(int unsigned flow, int unsigned n, longint unsigned limit,
                                   output bit ok);
    int unsigned from;
    longint unsigned start;
    from = sink.log.size();
    start = cycle;
    while (paced_count(flow, from) < n && cycle - start < limit) @(negedge clk);
    ok = paced_count(flow, from) >= n;
  endtask

  // INSTALL INTO A SLOT WITHOUT A NODE
  // Each round starts just after a grant of F on chip. The create of a new slot-mate evicts F
  // with backlog, and the create's reschedule of F's node pops with the mate idle, so the slot
  // is left without a node. 50 to 600 cycles after the create a doorbell of F misses and
  // fetches it back, and the install's attention wakes F. The restored record holds F's due,
  // so the first grant after the install must keep "Virtual time": its spacing from F's
  // previous grant within 8 cycles of budget x gap. The lower side holds in every round. The
  // upper side is checked only in rounds whose read ends InstallSlack cycles before the due,
  // and at least half of the rounds must be such rounds.
  task automatic test_spec_install_due();
    int unsigned rounds, reached, early, late;
    longint unsigned t0, wb, rd, t_db;
    real ideal, spacing, worst;
    bit ok;
    if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 12;
    paced_setup();
    create(PacedFlow, 1);
    ring_db(PacedFlow, 32'h4000_0000);
    paced_wait_grants(PacedFlow, 3, 100000, ok);
    check(ok, "install_due: flow F granted three times on chip");
    if (!ok) return;
    reached = 0;
    early = 0;
    late = 0;
    worst = 0.0;
    for (int unsigned r = 1; r <= rounds; r++) begin
      int unsigned mate;
      int prev, next;
      mate = PacedFlow + 4096 * r;

      // evict F just after a grant
      paced_wait_grants(PacedFlow, 1, 100000, ok);
      check(ok, $sformatf("install_due round %0d: flow F granted before the create", r));
      if (!ok) break;
      t0 = cycle;
      create(mate, 1);
      wait_write_back(PacedFlow, t0, 20000, wb);
      if (wb == 0) break;

      // fetch F back with a doorbell of the count it holds
      wait_cycles(64'($urandom_range(50, 600)));
      t_db = cycle;
      ring_db(PacedFlow, 32'h4000_0000);
      wait_fetch(PacedFlow, wb, 20000, rd);
      if (rd == 0) break;
      wait_cycles(20);
      next = -1;
      t0 = cycle;
      while (next < 0 && cycle - t0 < 20000) begin
        @(negedge clk);
        next = paced_next(PacedFlow, t_db);
      end
      check(next >= 0, $sformatf("install_due round %0d: flow F not granted after its install",
                                 r));
      if (next < 0) break;
      prev = paced_last(PacedFlow, sink.log[next].cycle - 1);
      check(prev >= 0, $sformatf("install_due round %0d: no grant of F before the evict", r));
      if (prev < 0) break;

      // spacing against the previous grant, which the record carries as F's due
      ideal = paced_cycles(PacedFlow, int'(sink.log[prev].g.budget));
      spacing = real'(sink.log[next].cycle - sink.log[prev].cycle);
      $display("install_due round %0d: previous grant %0d, write-back %0d, doorbell %0d, read done %0d, first grant %0d, spacing %0.0f for budget x gap %0.2f",
               r, sink.log[prev].cycle, wb, t_db, rd, sink.log[next].cycle, spacing, ideal);
      if (spacing < ideal - 8.0) begin
        early++;
        check(1'b0, $sformatf("install_due round %0d: first grant after the install %0.0f cycles after the previous one, budget x gap %0.2f (\"Virtual time\")",
                              r, spacing, ideal));
      end
      if (real'(rd + InstallSlack) <= real'(sink.log[prev].cycle) + ideal) begin
        reached++;
        if (spacing > ideal + 8.0) begin
          late++;
          check(1'b0, $sformatf("install_due round %0d: first grant after an install ahead of the due %0.0f cycles after the previous one, budget x gap %0.2f (\"Virtual time\")",
                                r, spacing, ideal));
        end
      end
      if (spacing - ideal > worst || ideal - spacing > worst) begin
        worst = (spacing > ideal) ? spacing - ideal : ideal - spacing;
      end

      // three grants on chip before the next round
      paced_wait_grants(PacedFlow, 3, 100000, ok);
      check(ok, $sformatf("install_due round %0d: flow F granted three times after its install",
                          r));
      if (!ok) break;
    end
    $display("install_due: %0d rounds, %0d installs ahead of the due, %0d first grants early, %0d late, worst spacing error %0.2f cycles",
             rounds, reached, early, late, worst);
    check(reached >= (rounds + 1) / 2, $sformatf("install_due: %0d of %0d installs ahead of the due, at least %0d needed",
                                                 reached, rounds, (rounds + 1) / 2));
    wait_quiet(5000);
    compare_counters();
  endtask

  // REPEATED EVICTS AND FETCH-BACKS
  // F and its idle slot-mate G take turns on the slot: an event of G misses and evicts F, and a
  // doorbell of F then misses and fetches it back, ROUNDS times with 100 to 400 cycles between
  // the moves. Starts keep the spacing of "Virtual time" whatever the path to a grant, so over
  // the churn F's bytes may not exceed its rate over the window, plus the burst_cycles of a
  // late pop, 8 cycles of wheel lateness and the budget of the last grant. After the churn F
  // stays on chip, and its next grant must come within budget x gap + 8 of its previous one or
  // InstallSlack of the last read, whichever is later. Its following GRANTS grants must each
  // keep the spacing and their long-run rate must be within 0.1% of the programmed one.
  task automatic test_spec_churn();
    int unsigned rounds, grants_after, mate, done, first, last, bad, k;
    longint unsigned t0, wb, rd, churn_from, churn_to, bytes, limit, from_cycle, to_cycle;
    real ideal, allowed, rate, err, worst;
    bit ok;
    int prev, next;
    if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 40;
    if (!$value$plusargs("GRANTS=%d", grants_after)) grants_after = 200;
    paced_setup();
    mate = PacedFlow + 4096;
    create(mate, 1);
    create(PacedFlow, 1);
    ring_db(PacedFlow, 32'h4000_0000);
    paced_wait_grants(PacedFlow, 3, 100000, ok);
    check(ok, "churn: flow F granted three times on chip");
    if (!ok) return;

    // the churn
    churn_from = cycle;
    rd = cycle;
    done = 0;
    for (int unsigned r = 0; r < rounds; r++) begin
      wait_cycles(64'($urandom_range(100, 400)));
      t0 = cycle;
      fb.queue.push_back(make_cnp(mate));
      wait_write_back(PacedFlow, t0, 20000, wb);
      if (wb == 0) break;
      wait_cycles(64'($urandom_range(100, 400)));
      ring_db(PacedFlow, 32'h4000_0000);
      wait_fetch(PacedFlow, wb, 20000, rd);
      if (rd == 0) break;
      done++;
    end
    churn_to = rd;
    check(done == rounds, $sformatf("churn: %0d of %0d evicts and fetch-backs of flow F", done,
                                    rounds));
    bytes = 0;
    first = 0;
    foreach (sink.log[i]) begin
      if (int'(sink.log[i].g.flow) == PacedFlow && sink.log[i].cycle > churn_from &&
          sink.log[i].cycle <= churn_to) begin
        bytes += 64'(sink.log[i].g.budget);
        first++;
      end
    end
    ideal = paced_cycles(PacedFlow, 32'd1 << paced_qlog);
    allowed = real'(churn_to - churn_from + 64 + 8) / (ideal / real'(32'd1 << paced_qlog)) +
              real'(32'd1 << paced_qlog);
    $display("churn: %0d rounds over %0d cycles, flow F granted %0d bytes in %0d grants, at most %0.0f allowed",
             done, churn_to - churn_from, bytes, first, allowed);
    check(real'(bytes) <= allowed, $sformatf("churn: flow F granted %0d bytes in %0d cycles of evicts and fetch-backs, its rate allows %0.0f",
                                             bytes, churn_to - churn_from, allowed));

    // F alone on chip after the churn
    prev = paced_last(PacedFlow, churn_to);
    limit = churn_to + InstallSlack;
    if (prev >= 0 && sink.log[prev].cycle + longint'(ideal) + 9 > limit) begin
      limit = sink.log[prev].cycle + longint'(ideal) + 9;
    end
    while (cycle <= limit + 20) @(negedge clk);
    next = paced_next(PacedFlow, churn_to);
    check(next >= 0 && sink.log[next].cycle <= limit,
          $sformatf("churn: flow F not granted from its last fetch-back at %0d to %0d, next grant at %0d",
                    churn_to, limit, next >= 0 ? sink.log[next].cycle : 0));
    t0 = cycle;
    while (paced_count(PacedFlow, (next >= 0) ? next : sink.log.size()) < grants_after + 1 &&
           cycle - t0 < longint'(ideal * real'(grants_after + 2)) + 20000) begin
      wait_cycles(100);
    end
    if (next < 0) next = paced_next(PacedFlow, churn_to);
    if (next < 0) return;
    bad = 0;
    worst = 0.0;
    bytes = 0;
    k = 0;
    last = next;
    from_cycle = sink.log[next].cycle;
    to_cycle = from_cycle;
    for (int unsigned i = next + 1; i < sink.log.size() && k < grants_after; i++) begin
      real spacing, want;
      if (int'(sink.log[i].g.flow) != PacedFlow) continue;
      want = paced_cycles(PacedFlow, int'(sink.log[last].g.budget));
      spacing = real'(sink.log[i].cycle - sink.log[last].cycle);
      if (spacing - want > worst || want - spacing > worst) begin
        worst = (spacing > want) ? spacing - want : want - spacing;
      end
      if (spacing - want > 8.0 || want - spacing > 8.0) begin
        bad++;
        if (bad <= 5) begin
          check(1'b0, $sformatf("churn: grant %0d after the churn at %0d, %0.0f cycles after the one before, budget x gap %0.2f",
                                k + 1, sink.log[i].cycle, spacing, want));
        end
      end
      bytes += 64'(sink.log[last].g.budget);
      to_cycle = sink.log[i].cycle;
      last = i;
      k++;
    end
    check(k == grants_after, $sformatf("churn: flow F granted %0d times in %0d cycles after the churn, %0d expected",
                                       k + 1, cycle - sink.log[next].cycle, grants_after + 1));
    if (k > 0) begin
      rate = real'(bytes) / real'(to_cycle - from_cycle);
      err = (rate - 1.0 / (ideal / real'(32'd1 << paced_qlog))) /
            (1.0 / (ideal / real'(32'd1 << paced_qlog)));
      $display("churn: after it, first grant %0d cycles after the last fetch-back, %0d grants, rate error %0.4f%%, worst spacing error %0.2f cycles, %0d out of bound",
               sink.log[next].cycle - churn_to, k, 100.0 * err, worst, bad);
      check(err <= 0.001 && err >= -0.001, $sformatf("churn: long-run rate error %0.4f%% after the churn",
                                                      100.0 * err));
    end
    check(bad == 0, $sformatf("churn: %0d spacings after the churn beyond 8 cycles", bad));
    compare_counters();
  endtask
