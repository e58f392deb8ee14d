  // DOORBELL TRANSFERS OF WATCHED FLOWS
  longint unsigned review_db_cycle[int unsigned];  // first transfer after the watch was set
  bit review_db_watch[int unsigned];

  always @(negedge clk) if (area == AreaTop) begin
    db_desc_t d;
    #(SampleDelay + 1);
    d = db_desc_t'(bus.db_data);
    if (bus.rst_n && bus.db_valid && bus.db_ready && review_db_watch.exists(int'(d.flow)) &&
        !review_db_cycle.exists(int'(d.flow))) begin
      review_db_cycle[int'(d.flow)] = cycle;
    end
  end

  // COUNTER[24] POLL
  // Refusals as a poll of COUNTER[24] sees them. A rise is stamped with the cycle at which the
  // read that saw it completed, so a stamp is late by at most one read.
  longint unsigned refusal_stamp[$];
  bit [31:0] refusal_value[$];
  bit refusal_poll_on = 1'b0;

  task automatic refusal_poll();
    bit [31:0] value, last;
    spec_read_counter(24, last);
    while (refusal_poll_on) begin
      spec_read_counter(24, value);
      if (value != last) begin
        refusal_stamp.push_back(cycle);
        refusal_value.push_back(value);
        last = value;
      end
    end
  endtask

  function automatic longint unsigned refusal_before(longint unsigned c);
    longint unsigned found;
    found = 0;
    foreach (refusal_stamp[i]) if (refusal_stamp[i] <= c) found = refusal_stamp[i];
    return found;
  endfunction

  // The engine's now at a testbench cycle, as the harness's wheel monitor takes it.
  function automatic longint unsigned now_of(longint unsigned c);
    return c - reset_release_cycle - 3;
  endfunction

  // SLOW FLOWS, EACH WITH ONE STALE NODE
  // Every flow of ids is granted once at 100 Mb/s and then moved earlier by a modify that
  // doubles its rate, so each slot holds its live node and one stale node, both due about a
  // million cycles or more ahead. Profiles 0 and 1 are the two rates.
  task automatic review_slow_setup(int unsigned ids[$]);
    int unsigned granted, seen, gap_before;
    bit granted_flow[int unsigned];
    bit wanted[int unsigned];
    bit [31:0] refused;
    longint unsigned start;
    foreach (ids[i]) wanted[ids[i]] = 1'b1;
    load_profile(0, spec_slow_profile(SpecRate100M, 0));
    load_profile(1, spec_slow_profile(SpecRate200M, 0));
    sink.record = 1'b1;
    create_flows(ids, 0, 1);
    foreach (ids[i]) ring(ids[i], 32'd1 << 30);
    start = cycle;
    granted = 0;
    seen = 0;
    while (granted < ids.size() && cycle - start < 300000) begin
      @(negedge clk);
      while (seen < sink.log.size()) begin
        if (wanted.exists(int'(sink.log[seen].g.flow)) &&
            !granted_flow.exists(int'(sink.log[seen].g.flow))) begin
          granted_flow[int'(sink.log[seen].g.flow)] = 1'b1;
          granted++;
        end
        seen++;
      end
    end
    check(granted == ids.size(), $sformatf("review: %0d of %0d slow flows granted once", granted,
                                           ids.size()));
    gap_before = model.flows[ids[0]].gap;
    spec_commands(CmdModify, ids, 1);
    check(64'(model.flows[ids[0]].gap) * 4 < 64'(gap_before) * 3,
          $sformatf("review: the modify cuts the gap by more than a quarter, %0d to %0d", gap_before,
                    model.flows[ids[0]].gap));
    spec_read_counter(24, refused);
    check(refused == 0, $sformatf("review: COUNTER[24] = %0d after %0d moves with nodes to spare",
                                  refused, ids.size()));
    $display("review: %0d slow flows granted and moved by cycle %0d", ids.size(), cycle);
  endtask

  // KEPT RESCHEDULES DRAINING
  // 3,764 slow flows and 300 flows of group X leave the pool at its margin: every slow flow
  // holds a stale node far ahead, 32 of them a second one, and each flow of X a stale node due
  // about 100,000 cycles after its first grant, which is the only kind the wheel reaches in the
  // test. Flow 3,000 is then destroyed and created again, and its reschedule is refused. During
  // that first retry wait the touches of slots 100, 200 and 300 are kept at once, and then those
  // of the 200 slots of group K. When the stale nodes of X are freed the kept slots drain.
  // Checks, all from "Refused reschedules" and "Attention server":
  // * no move is refused while the pool has nodes to spare, and the moves kept without reaching
  //   the wheel are not counted in COUNTER[24];
  // * the first grant of flow 3,000 comes within 438 + (K - 1) x 95 cycles of the last refusal
  //   before it, and 27 more for the data-grant bound, with K every slot kept;
  // * an idle flow rung during the drain has its first grant within 24 cycles for its doorbell,
  //   87 for its own attention op, 95 for each kept slot retried ahead of it, and 27.
  // The 24 cycles of a doorbell are the event figure of "Latency", because the specification
  // gives doorbells none of their own.
  localparam int unsigned DrainCreate = 3000;
  localparam int unsigned DrainTouches[3] = '{100, 200, 300};
  localparam int unsigned DrainKeptFirst = 1024;
  localparam int unsigned DrainKept = 200;
  localparam int unsigned DrainExtraFirst = 2000;
  localparam int unsigned DrainWakes = 32;
  localparam int unsigned DrainXFirst = 3764;
  localparam int unsigned DrainX = 300;
  localparam int unsigned DrainWakeFirst = 4064;
  localparam int unsigned DrainWakeSpacing = 1500;
  localparam logic [31:0] DrainRateX = 32'h0004_0000;  // about 100,000 cycles per 4 KiB grant
  localparam logic [31:0] DrainRateXFast = 32'h000A_0000;

  function automatic profile_t drain_profile(logic [31:0] rate);
    profile_t p;
    p = make_profile(rate, rate, 12);
    p.wnd_init = 24'hFF_FFFF;
    p.wnd_ceil = 24'hFF_FFFF;
    p.rto_ns = 0;
    return p;
  endfunction

  task automatic test_spec_kept_drain();
    int unsigned slow[$], extra[$], xs[$], kept[$], wakes[$], touches[$];
    longint unsigned x_first[int unsigned];
    longint unsigned t_x_low, t_x_high, t_create, g_create, r_last, bound, start;
    longint unsigned wake_worst, wake_bound;
    bit [31:0] refused0, refused1, refused2;
    int unsigned kept_total, wakes_granted, wake_worst_flow, seen, allowed;
    bit [1:0] resp;

    for (int unsigned f = 0; f < DrainXFirst; f++) slow.push_back(f);
    for (int unsigned f = 0; f < DrainWakes; f++) extra.push_back(DrainExtraFirst + f);
    for (int unsigned f = 0; f < DrainX; f++) xs.push_back(DrainXFirst + f);
    for (int unsigned f = 0; f < DrainKept; f++) kept.push_back(DrainKeptFirst + f);
    for (int unsigned f = 0; f < DrainWakes; f++) wakes.push_back(DrainWakeFirst + f);
    foreach (DrainTouches[i]) touches.push_back(DrainTouches[i]);
    check(DrainXFirst + DrainX == DrainWakeFirst && DrainWakeFirst + DrainWakes == Flows,
          "kept_drain: the groups cover every slot");

    // slow flows, and one more move for as many flows as there are idle slots
    review_slow_setup(slow);
    load_profile(2, drain_profile(DrainRateX));
    load_profile(3, drain_profile(DrainRateXFast));
    load_profile(4, spec_slow_profile(SpecRate200M << 1, 0));
    spec_commands(CmdModify, extra, 4);
    create_flows(xs, 2, 1);
    create_flows(wakes, 2, 1);

    // group X granted once, then moved while its first nodes wait
    seen = sink.log.size();
    foreach (xs[i]) ring(xs[i], 32'd1 << 30);
    start = cycle;
    while (x_first.size() < xs.size() && cycle - start < 100000) begin
      @(negedge clk);
      while (seen < sink.log.size()) begin
        int unsigned f;
        f = int'(sink.log[seen].g.flow);
        if (f >= DrainXFirst && f < DrainXFirst + DrainX && !sink.log[seen].g.probe &&
            !x_first.exists(f)) begin
          x_first[f] = sink.log[seen].cycle;
        end
        seen++;
      end
    end
    check(x_first.size() == xs.size(), $sformatf("kept_drain: %0d of %0d flows of X granted", x_first.size(),
                                                 xs.size()));
    t_x_low = 64'hFFFF_FFFF_FFFF_FFFF;
    t_x_high = 0;
    foreach (x_first[f]) begin
      longint unsigned due;
      due = x_first[f] + (((64'd1 << 12) * 64'(model.flows[f].gap) + 64'hFF_FFFF) >> 24);
      if (due < t_x_low) t_x_low = due;
      if (due > t_x_high) t_x_high = due;
    end
    spec_commands(CmdModify, xs, 3);
    spec_read_counter(24, refused0);
    check(refused0 == 0, $sformatf("kept_drain: COUNTER[24] = %0d with the last nodes to spare taken",
                                   refused0));
    check(cycle + 20000 < t_x_low, $sformatf("kept_drain: moves done at %0d, before the first stale node of X at %0d",
                                             cycle, t_x_low));
    $display("kept_drain: X rung at %0d, stale nodes of X due %0d to %0d, margin reached at %0d",
             start, t_x_low, t_x_high, cycle);

    // the create is refused, and the touches of its first wait are kept at once
    run_command(make_cmd(CmdDestroy, DrainCreate, 1, 0));
    t_create = cycle;
    run_command(make_cmd(CmdCreate, DrainCreate, 2, 1));
    ring(DrainCreate, 32'd1 << 20);
    wait_cycles(40);
    spec_read_counter(24, refused1);
    check(refused1 == 1, $sformatf("kept_drain: COUNTER[24] = %0d after the create, expected 1", refused1));
    foreach (touches[i]) push_command(make_cmd(CmdModify, touches[i], 1, 4), resp);
    collect(touches.size());
    spec_read_counter(24, refused2);
    $display("kept_drain: create pushed at %0d, touches done at %0d, COUNTER[24] %0d then %0d", t_create,
             cycle, refused1, refused2);
    allowed = 32'((cycle - t_create) / 256);
    check(refused2 - refused1 <= allowed,
          $sformatf("kept_drain: COUNTER[24] rose by %0d over the touches, at most %0d retries of the create",
                    refused2 - refused1, allowed));
    spec_commands(CmdModify, kept, 4);
    kept_total = 1 + touches.size() + kept.size();

    // idle flows rung across the drain while COUNTER[24] is polled
    refusal_stamp.delete();
    refusal_value.delete();
    refusal_poll_on = 1'b1;
    fork
      refusal_poll();
    join_none
    while (cycle + 12000 < t_x_low) @(negedge clk);
    foreach (wakes[i]) begin
      review_db_watch[wakes[i]] = 1'b1;
      ring(wakes[i], 32'd4096);
      wait_cycles(DrainWakeSpacing);
    end
    g_create = grant_after(DrainCreate, t_create, 1'b0);
    while (g_create == 0 && cycle < t_x_high + 64'(kept_total) * 400 + 20000) begin
      @(negedge clk);
      g_create = grant_after(DrainCreate, t_create, 1'b0);
    end
    refusal_poll_on = 1'b0;
    wait_cycles(20);

    // first grant of the refused create
    check(g_create != 0, $sformatf("kept_drain: flow %0d granted after its create", DrainCreate));
    if (g_create != 0) begin
      r_last = refusal_before(g_create);
      bound = r_last + 438 + 64'(kept_total - 1) * 95 + 27;
      $display("kept_drain: flow %0d first grant at %0d, last refusal seen at %0d (%0d refusals polled), %0d after it, bound %0d with K = %0d",
               DrainCreate, g_create, r_last, refusal_stamp.size(), g_create - r_last, bound - r_last, kept_total);
      check(r_last != 0 && g_create <= bound,
            $sformatf("kept_drain: flow %0d granted %0d cycles after the last refusal at %0d, bound %0d",
                      DrainCreate, g_create - r_last, r_last, bound - r_last));
      check(g_create >= t_x_low - 2 * SpecCoarseCycles,
            $sformatf("kept_drain: flow %0d granted at %0d, before any stale node of X could be freed", DrainCreate,
                      g_create));
    end

    // first grants of the idle flows
    wake_bound = 24 + 87 + 64'(kept_total) * 95 + 27;
    wake_worst = 0;
    wake_worst_flow = 0;
    wakes_granted = 0;
    foreach (wakes[i]) begin
      longint unsigned g, t_db;
      if (!review_db_cycle.exists(wakes[i])) begin
        check(1'b0, $sformatf("kept_drain: doorbell of flow %0d taken", wakes[i]));
        continue;
      end
      t_db = review_db_cycle[wakes[i]];
      g = grant_after(wakes[i], t_db, 1'b0);
      check(g != 0 && g - t_db <= wake_bound,
            $sformatf("kept_drain: flow %0d rung at %0d granted at %0d, %0d cycles, bound %0d", wakes[i], t_db, g,
                      g - t_db, wake_bound));
      if (g != 0) begin
        wakes_granted++;
        $display("kept_drain: wake of flow %0d rung at %0d (now %0d) granted after %0d cycles", wakes[i], t_db,
                 now_of(t_db), g - t_db);
        if (g - t_db > wake_worst) begin
          wake_worst = g - t_db;
          wake_worst_flow = wakes[i];
        end
      end
    end
    $display("kept_drain: %0d of %0d wakes granted, worst %0d cycles (flow %0d), bound %0d with K = %0d",
             wakes_granted, wakes.size(), wake_worst, wake_worst_flow, wake_bound, kept_total);
  endtask

  // DUE AT A COARSE-PERIOD EDGE
  // As top_spec_refused, with flow X (slot 4,095) granted once on the idle engine to measure its
  // wake latency and rung again only once every other slot holds its stale node, at the cycle that puts X's stale node due +EDGE_OFFSET cycles from a multiple
  // of 4,096 of now. X's first grant and move take the last node to spare, and the recreated
  // flow 0 is refused. Its first grant must come within the window that "Probe requests and
  // gap falls" and "Refused reschedules" give: no earlier than the start of the coarse period
  // before T_x's and no later than T_x plus 8 cycles of pop lateness, 331 to the retry and 27.
  // The text does not say where periods start, so the lower end is taken with periods aligned
  // to multiples of 4,096 of now and the grant is also placed against the alignment of the
  // testbench count that top_spec_refused uses.
  task automatic test_spec_coarse_edge();
    int unsigned ids[$];
    int unsigned flow_x, budget, w2_guess;
    int edge_offset;
    longint unsigned edge_now, t_ring, gx, w2, t_x, t_x_now, period_start_now, period_start_tb;
    longint unsigned t_push, g0, wake;
    bit [31:0] refused1, refused2;
    flow_x = Flows - 1;
    if (!$value$plusargs("EDGE_OFFSET=%d", edge_offset)) edge_offset = 24;
    load_profile(2, spec_slow_profile(SpecRateX));
    load_profile(3, spec_slow_profile(SpecRateXFast));
    sink.record = 1'b1;

    // wake latency of X on an idle engine, one grant that leaves it idle without a node
    run_command(make_cmd(CmdCreate, flow_x, 1, 2));
    review_db_watch[flow_x] = 1'b1;
    ring(flow_x, 32'd1 << 16);
    wait_data_grant(flow_x, 20000, gx);
    check(gx != 0 && review_db_cycle.exists(flow_x), "coarse_edge: flow X granted once");
    wake = (gx != 0 && review_db_cycle.exists(flow_x)) ? gx - review_db_cycle[flow_x] : 0;
    review_db_cycle.delete(flow_x);
    for (int unsigned f = 0; f < Flows - 1; f++) ids.push_back(f);
    review_slow_setup(ids);

    // ring X so that its grant plus one spacing lands next to an edge of now
    w2_guess = 32'(((64'd1 << 16) * 64'(model.flows[flow_x].gap) + 64'hFF_FFFF) >> 24);
    edge_now = ((now_of(cycle) + 64'(w2_guess) + 20000) / SpecCoarseCycles + 1) * SpecCoarseCycles;
    t_ring = edge_now + reset_release_cycle + 3 - 64'(w2_guess) + 64'(longint'(edge_offset)) - wake;
    while (cycle + 1 < t_ring) @(negedge clk);
    ring(flow_x, 32'd1 << 30);
    wait_data_grant(flow_x, 20000, gx);
    check(gx != 0, "coarse_edge: flow X granted");
    $display("coarse_edge: wake latency of X %0d cycles idle, %0d at the edge", wake,
             review_db_cycle.exists(flow_x) ? gx - review_db_cycle[flow_x] : 0);
    w2 = ((64'd1 << 16) * 64'(model.flows[flow_x].gap) + 64'hFF_FFFF) >> 24;
    t_x = gx + w2;
    run_command(make_cmd(CmdModify, flow_x, 1, 3));
    spec_read_counter(24, refused1);
    check(refused1 == 0, $sformatf("coarse_edge: COUNTER[24] = %0d after the move of X", refused1));
    t_x_now = now_of(t_x);
    period_start_now = (t_x_now / SpecCoarseCycles - 1) * SpecCoarseCycles + reset_release_cycle + 3;
    period_start_tb = (t_x / SpecCoarseCycles - 1) * SpecCoarseCycles;
    $display("coarse_edge: X rung at %0d, granted at %0d, stale node due at %0d (now %0d, %0d from the edge at now %0d)",
             t_ring, gx, t_x, t_x_now, longint'(t_x_now) - longint'(edge_now), edge_now);

    // flow 0 created again on its slot
    run_command(make_cmd(CmdDestroy, 0, 1, 0));
    t_push = cycle;
    run_command(make_cmd(CmdCreate, 0, 2, 1));
    ring(0, 32'd1 << 20);
    check(cycle + 1000 < period_start_now, $sformatf("coarse_edge: create done at %0d, before the period at %0d",
                                                     cycle, period_start_now));
    wait_data_grant(0, t_x + 4000 - cycle, g0);
    spec_read_counter(24, refused2);
    check(g0 != 0, $sformatf("coarse_edge: flow 0 granted by cycle %0d", t_x + 4000));
    check(refused2 >= 1, "coarse_edge: the create's reschedule was refused (COUNTER[24])");
    if (g0 != 0) begin
      $display("coarse_edge: flow 0 first grant at %0d, %0d after the due of X; the period before starts at %0d by now and at %0d by the testbench count",
               g0, longint'(g0) - longint'(t_x), period_start_now, period_start_tb);
      check(g0 >= period_start_now,
            $sformatf("coarse_edge: flow 0 granted at %0d, before the coarse period before T_x's at %0d (periods at multiples of 4,096 of now)",
                      g0, period_start_now));
      check(g0 <= t_x + SpecRetryLate,
            $sformatf("coarse_edge: flow 0 granted at %0d, %0d cycles after X's stale node was due at %0d, bound %0d",
                      g0, longint'(g0) - longint'(t_x), t_x, SpecRetryLate));
      check(data_grant_before(0, g0, budget) == g0 && budget == 32'd1 << 16,
            $sformatf("coarse_edge: flow 0 first grant budget %0d", budget));
      if (g0 < period_start_tb) begin
        $display("coarse_edge: the grant is earlier than the period before T_x's by the testbench count");
      end
    end
  endtask
