  // ORDER OF COMMANDS, EVICTS AND INSTALLS
  // Feedback beats of the watched flows as they transfer on s_fb, with their cycles and the cycle
  // each beat was first offered.
  bit order_watch[int unsigned];
  fb_desc_t order_fb_seen[$];
  longint unsigned order_fb_at[$];
  longint unsigned order_fb_offered[$];
  longint unsigned order_offer_cycle = 0;
  bit order_offer_open = 1'b0;

  always @(negedge clk) if (area == AreaSpill) begin
    fb_desc_t d;
    #(SampleDelay + 1);
    d = fb_desc_t'(bus.fb_data);
    if (bus.rst_n && bus.fb_valid && !order_offer_open) begin
      order_offer_cycle = cycle;
      order_offer_open = 1'b1;
    end
    if (bus.rst_n && bus.fb_valid && bus.fb_ready) begin
      if (order_watch.exists(int'(d.flow))) begin
        order_fb_seen.push_back(d);
        order_fb_at.push_back(cycle);
        order_fb_offered.push_back(order_offer_cycle);
      end
      order_offer_open = 1'b0;
    end
  end

  // Cycle of the first transfer of a watched flow's beat at or after 'from', or 0.
  function automatic longint unsigned order_fb_first(int unsigned flow, longint unsigned from,
                                                     output longint unsigned offered);
    offered = 0;
    foreach (order_fb_seen[i]) begin
      if (int'(order_fb_seen[i].flow) == flow && order_fb_at[i] >= from) begin
        offered = order_fb_offered[i];
        return order_fb_at[i];
      end
    end
    return 0;
  endfunction

  // The arguments of a command are written ahead of its push, so that the CMD_PUSH write can be
  // placed on a chosen cycle.
  task automatic order_args(cmd_t c);
    bit [31:0] args[3];
    bit [1:0] resp;
    args[0] = {1'b0, c.class_id, c.profile, c.gen, c.flow};
    args[1] = {c.entropy, c.tag, 4'b0, c.npaths};
    args[2] = c.weight;
    for (int k = 0; k < 3; k++) begin
      axil.write(RegCmdArg0 + 16'(4 * k), args[k], resp);
      check(resp == 2'b00, $sformatf("CMD_ARG%0d write answers %0d", k, resp));
      void'(model.reg_write(RegCmdArg0 + 16'(4 * k), args[k], 4'hF));
      args_written[k] = args[k];
    end
  endtask

  // The CMD_PUSH write alone. Returns the cycle of its address handshake.
  task automatic order_push(cmd_t c, output longint unsigned at);
    bit [1:0] resp;
    cmd_busy[int'(c.flow)] = 1'b1;
    cmd_pending.push_back('{cmd: c, t_push: bus.time_ns});
    axil.write(RegCmdPush, 32'(c.op), resp);
    check(resp == 2'b00, $sformatf("CMD_PUSH of %s flow %0d answers %0d", c.op.name(), c.flow, resp));
    if (resp != 2'b00) void'(cmd_pending.pop_back());
    at = axil.aw_cycle;
  endtask

  function automatic cmd_t order_cmd(cmd_op_e op, int unsigned flow, int unsigned gen,
                                     int unsigned profile, int unsigned class_id,
                                     int unsigned npaths = 1, int unsigned seed = 0);
    cmd_t c;
    c = make_cmd(op, flow, gen, profile, npaths);
    c.class_id = 3'(class_id);
    if (op == CmdCreate && seed != 0) c.entropy = 16'(seed);
    return c;
  endfunction

  // Fixed rate, a window that never closes and no timeouts, so that a grant's budget follows
  // the quantum and the backlog alone.
  function automatic profile_t order_profile(int unsigned rate, int unsigned quantum_log2);
    profile_t p;
    p = make_profile(rate, rate, quantum_log2, 0);
    p.wnd_init = 24'hFF_FFFF;
    p.wnd_floor = 24'hFF_FFFF;
    p.wnd_ceil = 24'hFF_FFFF;
    return p;
  endfunction

  task automatic order_wait_backlog(int unsigned flow, longint unsigned limit, string what);
    longint unsigned start;
    start = cycle;
    while (model.backlog(flow) != 0 && cycle - start < limit) @(negedge clk);
    check(model.backlog(flow) == 0, $sformatf("%s: flow %0d left %0d bytes ungranted after %0d cycles",
                                             what, flow, model.backlog(flow), limit));
  endtask

  // FEEDBACK TAKEN BEFORE A COMMAND'S PUSH
  // Each round uses a slot s of its own: flow X = s + 4096 and flow Z = s + 8192 are in host
  // memory and flow Y = s is on chip. An ACK of X misses and its read is held, so X's fetch
  // entry stays open. A CNP of Z then needs a fetch entry on the slot while it is fetched for
  // X, so the spill unit holds it, and one to three ACKs of X offered behind it transfer at the
  // port and wait behind it. Four rejected CNPs of an on-chip flow follow, and those still at
  // the port at the push show that the stream was held. The destroy or modify of X is pushed 1
  // to 7 cycles after the last ACK of X has transferred, and the read is released 100 cycles
  // after the push. A round whose ACKs do not all transfer while the read is held releases it
  // first and does not count. By "Ordering where requests meet" every ACK of X that transferred
  // before the push is decided before the command, with the old profile. The model applies
  // each event as it transfers and the command at its completion. The modify moves X to a
  // profile whose event-rate bucket is empty for X (depth 1, one token per 2^31 ns, and X was
  // created with depth 0 and so 0 tokens), so an ACK decided after the modify is rejected with
  // cause 10, and one decided after a destroy with cause 5.
  localparam int unsigned OrderAckSlot = 200;
  localparam int unsigned OrderPlugFlow = 60;
  localparam int unsigned OrderAckCounters[4] = '{5, 6, 10, 16};

  task automatic test_order_ack(cmd_op_e op);
    int unsigned rounds, reached, held, slot;
    bit [31:0] engine_before[4], engine_after[4];
    longint unsigned model_before[4];
    profile_t bucket;
    string name;
    name = (op == CmdDestroy) ? "order_ack_destroy" : "order_ack_modify";
    base_setup(3, Rate800G, 12);
    bucket = make_profile(Rate800G, Rate800G, 12, 0);
    bucket.tb_depth = 8'd1;
    bucket.tb_shift = 5'd31;
    load_profile(1, bucket);
    spill_host.read_latency_min = 8;
    spill_host.read_latency_max = 20;
    create(OrderPlugFlow, 1);

    // Y on chip, X and Z in host memory, for every round
    rounds = 0;
    for (int unsigned acks = 1; acks <= 3; acks++) begin
      for (int unsigned delay = 1; delay <= 7; delay += 2) begin
        slot = OrderAckSlot + rounds;
        create(slot + 4096, 1);
        create(slot + 8192, 1);
        create(slot, 1);
        rounds++;
      end
    end
    wait_quiet(5000);
    expect_spill_idle(20000);
    for (int unsigned r = 0; r < rounds; r++) begin
      check(!spill.get(OrderAckSlot + r + 4096).on_chip && !spill.get(OrderAckSlot + r + 8192).on_chip &&
            spill.get(OrderAckSlot + r + 4096).written && spill.get(OrderAckSlot + r + 8192).written,
            $sformatf("%s: flows %0d and %0d written back before the rounds", name,
                      OrderAckSlot + r + 4096, OrderAckSlot + r + 8192));
    end

    reached = 0;
    held = 0;
    slot = OrderAckSlot;
    for (int unsigned acks = 1; acks <= 3; acks++) begin
      for (int unsigned delay = 1; delay <= 7; delay += 2) begin
        int unsigned x, z, before_push, plugs_before;
        longint unsigned t0, start, last, push_at, read_at;
        cmd_t c;
        fb_desc_t plug;
        string read_state;
        x = slot + 4096;
        z = slot + 8192;
        slot++;
        foreach (OrderAckCounters[i]) begin
          read_counter(OrderAckCounters[i], engine_before[i]);
          model_before[i] = model.counter[OrderAckCounters[i]];
        end
        c = (op == CmdDestroy) ? order_cmd(CmdDestroy, x, 1, 0, x % 8) :
                                 order_cmd(CmdModify, x, 1, 1, x % 8);
        order_args(c);

        // X's fetch open with its read held
        spill_host.hold_reads_until = '1;
        t0 = cycle;
        fb.queue.push_back(make_ack(x));
        start = cycle;
        while (!(spill_host.last_ar_cycle.exists(x) && spill_host.last_ar_cycle[x] > t0) &&
               cycle - start < 5000) begin
          @(negedge clk);
        end
        check(spill_host.last_ar_cycle.exists(x) && spill_host.last_ar_cycle[x] > t0,
              $sformatf("%s: read of flow %0d issued after its ACK missed", name, x));
        wait_cycles(20);

        // Z held at the unit, the ACKs of X behind it, the rejected beats behind them
        order_watch.delete();
        order_watch[x] = 1'b1;
        order_watch[OrderPlugFlow] = 1'b1;
        order_fb_seen.delete();
        order_fb_at.delete();
        order_fb_offered.delete();
        @(negedge clk);
        #(SampleDelay + 2);
        fb.queue.push_back(make_cnp(z));
        for (int unsigned k = 0; k < acks; k++) begin
          fb_desc_t a;
          a = make_ack(x);
          a.pos = 0;
          fb.queue.push_back(a);
        end
        for (int k = 0; k < 4; k++) begin
          plug = make_cnp(OrderPlugFlow);
          plug.gen = 8'd2;
          fb.queue.push_back(plug);
        end

        // the push 'delay' cycles after the last ACK of X
        start = cycle;
        last = 0;
        while (cycle - start < 400) begin
          int unsigned seen;
          seen = 0;
          foreach (order_fb_seen[i]) if (int'(order_fb_seen[i].flow) == x) seen++;
          if (seen == acks) begin
            foreach (order_fb_seen[i]) if (int'(order_fb_seen[i].flow) == x) last = order_fb_at[i];
            break;
          end
          @(negedge clk);
        end
        // An ACK still at the port when the read is released would meet the command in either
        // order, so the push then waits for it and the round does not count.
        if (last == 0) begin
          spill_host.hold_reads_until = cycle;
          start = cycle;
          while (last == 0 && cycle - start < 20000) begin
            int unsigned seen;
            @(negedge clk);
            seen = 0;
            foreach (order_fb_seen[i]) if (int'(order_fb_seen[i].flow) == x) begin
              seen++;
              if (seen == acks) last = order_fb_at[i];
            end
          end
          check(last != 0, $sformatf("%s: %0d ACKs of flow %0d taken", name, acks, x));
        end
        while (cycle + 1 < last + delay) @(negedge clk);
        order_push(c, push_at);
        spill_host.hold_reads_until = cycle + 100;

        before_push = 0;
        plugs_before = 0;
        foreach (order_fb_seen[i]) begin
          if (int'(order_fb_seen[i].flow) == x && order_fb_at[i] < push_at) before_push++;
          if (int'(order_fb_seen[i].flow) == OrderPlugFlow && order_fb_at[i] < push_at) plugs_before++;
        end
        read_at = spill_host.last_r_cycle.exists(x) ? spill_host.last_r_cycle[x] : 0;
        read_state = (read_at > t0) ? "done before the push" : "held";
        $display("%s: round %0d, %0d ACKs of flow %0d, %0d of them before the push at %0d (last at %0d), %0d of 4 plug beats before it, read of flow %0d %s",
                 name, slot - OrderAckSlot, acks, x, before_push, push_at, last, plugs_before, x,
                 read_state);
        if (before_push == acks && read_at <= t0) reached++;
        if (before_push == acks && plugs_before < 4) held++;

        collect(1, 60000);
        wait_quiet(20000);
        expect_spill_idle(40000);

        // every ACK taken before the push decided before the command
        foreach (OrderAckCounters[i]) begin
          longint unsigned want;
          read_counter(OrderAckCounters[i], engine_after[i]);
          want = model.counter[OrderAckCounters[i]] - model_before[i];
          check(64'(engine_after[i] - engine_before[i]) == want,
                $sformatf("%s: round %0d (%0d ACKs, push %0d cycles after the last): COUNTER[%0d] rose by %0d, model %0d",
                          name, slot - OrderAckSlot, acks, (last != 0) ? push_at - last : 0,
                          OrderAckCounters[i], engine_after[i] - engine_before[i], want));
        end
      end
    end

    $display("%s: %0d of %0d rounds had every ACK taken before the push with the read held, %0d with the stream held at the push",
             name, reached, rounds, held);
    check(reached >= 4, $sformatf("%s: %0d of %0d rounds reached their case, at least 4 needed", name,
                                  reached, rounds));
    compare_counters();
  endtask

  // MODIFY AND DESTROY AGAINST AN EVICT
  // Flow F (on chip) and G = F + 4096 (in host memory) share a slot. A modify of F between
  // profile 2 (1 KB quantum, class 0) and profile 3 (4 KB quantum, class 4) is pushed at cycle
  // T and a CNP of G is offered at T + d, d from -20 to 100 in steps of 4. G's miss evicts F
  // around the modify, and a doorbell of F then fetches it back. By "Commands" and "Fetch,
  // evict and install" the fetched flow runs on the modified profile, so a doorbell of four
  // quanta gives four grants of the new quantum.
  localparam int unsigned OrderF = 300;
  localparam int unsigned OrderG = 4396;

  // A doorbell of n quanta after the flow is settled, with every grant of it on the quantum.
  // The model does not book a grant that it rejects, so after a wrong budget the grants the
  // engine made are booked, for the next round to start from the engine's counts.
  task automatic order_budgets(int unsigned flow, int unsigned quantum, int unsigned n, string what,
                               output bit ok);
    longint unsigned start, bytes, grants0;
    int unsigned count, wrong, granted0;
    string list;
    sink.log.delete();
    granted0 = model.flows[flow].granted_flow;
    grants0 = model.counter[CntGrants];
    ring_db(flow, model.flows[flow].prod + n * quantum);
    start = cycle;
    bytes = 0;
    while (bytes < 64'(n * quantum) && cycle - start < 60000) begin
      @(negedge clk);
      bytes = 0;
      foreach (sink.log[i]) if (int'(sink.log[i].g.flow) == flow) bytes += 64'(sink.log[i].g.budget);
    end
    wait_cycles(200);
    count = 0;
    wrong = 0;
    bytes = 0;
    list = "";
    foreach (sink.log[i]) begin
      if (int'(sink.log[i].g.flow) != flow || sink.log[i].g.probe) continue;
      count++;
      bytes += 64'(sink.log[i].g.budget);
      if (sink.log[i].g.budget != quantum) begin
        wrong++;
        if (wrong <= 4) list = $sformatf("%s [cycle %0d budget %0d]", list, sink.log[i].cycle,
                                         sink.log[i].g.budget);
      end
    end
    ok = count == n && wrong == 0;
    check(ok, $sformatf("%s: flow %0d granted %0d times after its doorbell of %0d x %0d bytes, %0d not of %0d bytes:%s",
                        what, flow, count, n, quantum, wrong, quantum, list));
    if (wrong != 0) begin
      int unsigned unbooked;
      unbooked = granted0 + 32'(bytes) - model.flows[flow].granted_flow;
      model.flows[flow].granted_flow += unbooked;
      model.flows[flow].granted[0] += unbooked;
      model.count_add(CntGrantBytesLow, 64'(unbooked));
      repeat (64'(count) - (model.counter[CntGrants] - grants0)) model.count(CntGrants);
    end
  endtask

  function automatic profile_t order_quantum_profile(int unsigned profile);
    return order_profile(Rate800G, (profile == 3) ? 12 : 10);
  endfunction

  task automatic order_setup();
    base_setup(3, Rate800G, 12);
    load_profile(2, order_quantum_profile(2));
    load_profile(3, order_quantum_profile(3));
    spill_host.read_latency_min = 8;
    spill_host.read_latency_max = 40;
    run_command(order_cmd(CmdCreate, OrderG, 1, 2, 0));
    run_command(order_cmd(CmdCreate, OrderF, 1, 2, 0));
    sink.record = 1'b1;
    wait_quiet(5000);
    expect_spill_idle(20000);
    check(spill.get(OrderF).on_chip && !spill.get(OrderG).on_chip && spill.get(OrderG).written,
          $sformatf("flow %0d on chip and flow %0d in host memory after the creates", OrderF, OrderG));
  endtask

  // The command is pushed at T and the CNP of G offered at T + d. Returns the cycles of the
  // push, of the CNP's transfer and first offer, and of the read that returned the completion.
  task automatic order_push_against_miss(cmd_t c, int offset, output longint unsigned push_at,
                                         output longint unsigned cnp_at,
                                         output longint unsigned cnp_offered,
                                         output longint unsigned cpl_at);
    longint unsigned from, start;
    order_args(c);
    order_watch.delete();
    order_watch[OrderG] = 1'b1;
    from = cycle;
    fork
      begin
        wait_cycles((offset < 0) ? -offset : 0);
        order_push(c, push_at);
        collect(1, 80000);
        cpl_at = last_cpl_cycle;
      end
      begin
        wait_cycles((offset > 0) ? offset : 0);
        #(SampleDelay + 2);
        fb.queue.push_back(make_cnp(OrderG));
      end
    join
    start = cycle;
    cnp_at = 0;
    while (cnp_at == 0 && cycle - start < 80000) begin
      cnp_at = order_fb_first(OrderG, from, cnp_offered);
      if (cnp_at == 0) @(negedge clk);
    end
    check(cnp_at != 0, $sformatf("CNP of flow %0d taken within 80,000 cycles", OrderG));
    wait_quiet(20000);
    expect_spill_idle(60000);
  endtask

  task automatic test_order_modify_evict();
    int unsigned profile, rounds, in_window, early, evicted_after, budgets_ok;
    order_setup();
    profile = 2;
    rounds = 0;
    in_window = 0;
    early = 0;
    evicted_after = 0;
    budgets_ok = 0;
    for (int offset = -20; offset <= 100; offset += 4) begin
      int unsigned next, class_id, quantum;
      longint unsigned push_at, cnp_at, cnp_offered, cpl_at, wb_at, r_at, start;
      bit ok;
      string what, fetched;
      next = (profile == 2) ? 3 : 2;
      class_id = (next == 3) ? 4 : 0;
      quantum = (next == 3) ? 4096 : 1024;
      what = $sformatf("order_modify_evict offset %0d", offset);
      if (!spill.get(OrderF).on_chip || spill.get(OrderG).on_chip || model.backlog(OrderF) != 0) begin
        check(1'b0, $sformatf("%s: flow %0d not alone on chip with no backlog at the start", what, OrderF));
        break;
      end
      rounds++;
      order_push_against_miss(order_cmd(CmdModify, OrderF, 1, next, class_id), offset, push_at,
                              cnp_at, cnp_offered, cpl_at);
      profile = next;
      wb_at = spill_host.last_wb_cycle.exists(OrderF) ? spill_host.last_wb_cycle[OrderF] : 0;
      r_at = spill_host.last_r_cycle.exists(OrderF) ? spill_host.last_r_cycle[OrderF] : 0;
      if (cnp_offered >= push_at && cnp_offered <= cpl_at) in_window++;
      if (cnp_offered < push_at) early++;
      if (wb_at > push_at) evicted_after++;
      fetched = (r_at > push_at && r_at < cpl_at) ? ", fetched for the modify" : "";
      $display("%s: push at %0d, CNP of flow %0d offered at %0d and taken at %0d, completion read at %0d, flow %0d written back at %0d%s",
               what, push_at, OrderG, cnp_offered, cnp_at, cpl_at, OrderF, wb_at, fetched);

      // fetch-back by a doorbell, then the quantum of the modified profile
      if (!spill.get(OrderF).on_chip) begin
        start = cycle;
        ring_db(OrderF, model.flows[OrderF].prod);
        wait_fetch(OrderF, start, 60000, r_at);
        wait_quiet(5000);
      end
      // After a wrong quantum the model is set back to the profile the engine kept, so that the
      // next round makes the same change again.
      order_budgets(OrderF, quantum, 4, what, ok);
      if (ok) begin
        budgets_ok++;
      end else begin
        profile = (next == 3) ? 2 : 3;
        model.flows[OrderF].profile = 4'(profile);
        model.flows[OrderF].class_id = (profile == 3) ? 3'd4 : 3'd0;
      end
      wait_quiet(5000);
      expect_spill_idle(20000);
    end
    $display("order_modify_evict: %0d rounds, CNP offered between push and completion in %0d, before the push in %0d, flow %0d written back after the push in %0d, quantum right in %0d",
             rounds, in_window, early, OrderF, evicted_after, budgets_ok);
    check(in_window >= 4, $sformatf("order_modify_evict: CNP of flow %0d offered between push and completion in %0d rounds, at least 4 needed",
                                    OrderG, in_window));
    check(rounds == 31, $sformatf("order_modify_evict: %0d of 31 rounds run", rounds));
    compare_counters();
  endtask

  // The destroy of F pushed at T with F granting and G's CNP offered at T + d, then F created
  // again with the next generation. By "Commands" and "Spill" the destroyed flow is absent
  // from its completion on: no grant names its generation, no read of its record is issued,
  // it is not recorded for fetch-back, its event is rejected with cause 5 and its doorbell
  // counts in COUNTER[18], and the new flow is created OK and runs on its own profile.
  task automatic test_order_destroy_evict();
    int unsigned gen, profile, rounds, in_window;
    bit [31:0] recorded;
    order_setup();
    gen = 1;
    profile = 2;
    rounds = 0;
    in_window = 0;
    for (int offset = -20; offset <= 100; offset += 8) begin
      int unsigned next, quantum;
      longint unsigned push_at, cnp_at, cnp_offered, cpl_at, start, granted0;
      bit ok;
      fb_desc_t late;
      string what;
      what = $sformatf("order_destroy_evict offset %0d", offset);
      if (!spill.get(OrderF).on_chip || spill.get(OrderG).on_chip) begin
        check(1'b0, $sformatf("%s: flow %0d not on chip beside flow %0d in host memory at the start",
                              what, OrderF, OrderG));
        break;
      end
      rounds++;

      // F granting when the destroy arrives
      granted0 = model.flows[OrderF].granted_flow;
      ring_db(OrderF, model.flows[OrderF].prod + 256 * 1024);
      start = cycle;
      while (model.flows[OrderF].granted_flow == granted0 && cycle - start < 5000) @(negedge clk);
      check(model.flows[OrderF].granted_flow != granted0,
            $sformatf("%s: flow %0d granted before the destroy", what, OrderF));
      order_push_against_miss(order_cmd(CmdDestroy, OrderF, gen, 0, 0), offset, push_at, cnp_at,
                              cnp_offered, cpl_at);
      if (cnp_offered >= push_at && cnp_offered <= cpl_at) in_window++;
      $display("%s: push at %0d, CNP of flow %0d offered at %0d and taken at %0d, completion read at %0d",
               what, push_at, OrderG, cnp_offered, cnp_at, cpl_at);

      // absent from the completion on
      wait_cycles(3 * ResidencyCycles);
      check(!spill_host.last_ar_cycle.exists(OrderF) || spill_host.last_ar_cycle[OrderF] < cpl_at,
            $sformatf("%s: read of flow %0d at %0d after its destroy completed at %0d", what, OrderF,
                      spill_host.last_ar_cycle.exists(OrderF) ? spill_host.last_ar_cycle[OrderF] : 0,
                      cpl_at));
      axil.read_value(RegSpillRecorded, recorded);
      check(recorded == 0, $sformatf("%s: SPILL_RECORDED reads %0d after the destroy, expected 0", what,
                                     recorded));
      late = make_cnp(OrderF);
      late.gen = 8'(gen);
      fb.queue.push_back(late);
      db.queue.push_back(spec_db(OrderF, gen, 32'(model.flows[OrderF].prod) + 4096));
      wait_quiet(5000);
      wait_cycles(500);

      // the next generation on the other profile
      gen++;
      next = (profile == 2) ? 3 : 2;
      quantum = (next == 3) ? 4096 : 1024;
      profile = next;
      run_command(order_cmd(CmdCreate, OrderF, gen, next, (next == 3) ? 4 : 0));
      wait_quiet(5000);
      expect_spill_idle(20000);
      if (!flow_gen.exists(OrderF)) break;
      order_budgets(OrderF, quantum, 4, what, ok);
      if (spill.get(OrderG).on_chip || !spill.get(OrderF).on_chip) begin
        check(1'b0, $sformatf("%s: flow %0d not on chip after its create", what, OrderF));
        break;
      end
    end
    $display("order_destroy_evict: %0d rounds, CNP offered between push and completion in %0d",
             rounds, in_window);
    check(in_window >= 3, $sformatf("order_destroy_evict: CNP of flow %0d offered between push and completion in %0d rounds, at least 3 needed",
                                 OrderG, in_window));
    compare_counters();
  endtask

  // MISS OF A SLOT-MATE WITH THE GRANT PORT STALLED
  // Flow A = 1700 (4 paths, entropy seed 0x1100, 100 Gb/s, 256-byte quantum) is on chip with
  // backlog and B = 5796 (same slot, seed 0x7700) is in host memory. m_gnt_tready_i is held low
  // for 2,500 cycles from the cycle after one of A's grants, and a CNP of B is offered s cycles
  // into the stall, s from 4 to 204 in steps of 8 and 20 once. B's miss evicts A and installs
  // B. By "Install sequence" and "Commands" (path p of a flow has entropy seed + p) every grant
  // names the entropy its own flow published: 0x1100 + p for A and 0x7700 + p for B. A round
  // counts when B's read data arrived during the stall with a grant of A held on m_gnt.
  localparam int unsigned StallA = 1700;
  localparam int unsigned StallB = 5796;
  localparam int unsigned StallCycles = 2500;

  bit [15:0] order_seed[int unsigned];
  int unsigned order_entropy_bad = 0;
  longint unsigned order_entropy_checked = 0;
  bit order_held_a = 1'b0;  // a grant of A presented and not taken at B's last read beat
  int unsigned order_unbooked[int unsigned];  // by flow x 8 + path, bytes the model did not book

  always @(negedge clk) if (area == AreaSpill) begin
    grant_desc_t g;
    #(SampleDelay + 1);
    g = grant_desc_t'(bus.gnt_data);
    if (bus.rst_n && bus.gnt_valid && bus.gnt_ready && order_seed.exists(int'(g.flow))) begin
      order_entropy_checked++;
      if (g.entropy != 16'(order_seed[int'(g.flow)] + 16'(g.path))) begin
        order_entropy_bad++;
        order_unbooked[8 * int'(g.flow) + int'(g.path)] =
            (order_unbooked.exists(8 * int'(g.flow) + int'(g.path)) ?
             order_unbooked[8 * int'(g.flow) + int'(g.path)] : 0) + 32'(g.budget);
        check(1'b0, $sformatf("cycle %0d: grant of flow %0d gen %0d on path %0d carries entropy %h, the flow published %h",
                              cycle, g.flow, g.gen, g.path, g.entropy,
                              16'(order_seed[int'(g.flow)] + 16'(g.path))));
      end
    end
    if (bus.rst_n && bus.m_rvalid && bus.m_rready && bus.m_rlast && bus.gnt_valid && !bus.gnt_ready &&
        int'(g.flow) == StallA) begin
      order_held_a = 1'b1;
    end
  end

  task automatic test_order_stall_entropy();
    int unsigned offsets[$], reached, rounds;
    profile_t p;
    p = order_profile(Rate100G, 8);
    base_setup(3, Rate800G, 12);
    load_profile(4, p);
    spill_host.read_latency_min = 8;
    spill_host.read_latency_max = 40;
    order_seed[StallA] = 16'h1100;
    order_seed[StallB] = 16'h7700;
    run_command(order_cmd(CmdCreate, StallB, 1, 4, 0, 4, 32'h7700));
    run_command(order_cmd(CmdCreate, StallA, 1, 4, 0, 4, 32'h1100));
    wait_quiet(5000);
    expect_spill_idle(20000);
    offsets.push_back(20);
    for (int unsigned s = 4; s <= 204; s += 8) offsets.push_back(s);
    reached = 0;
    rounds = 0;
    foreach (offsets[i]) begin
      longint unsigned start, granted_at, r_at, checked0;
      int unsigned bad0;
      bit held;
      string what;
      what = $sformatf("order_stall_entropy stall offset %0d", offsets[i]);
      if (!spill.get(StallA).on_chip || spill.get(StallB).on_chip) begin
        check(1'b0, $sformatf("%s: flow %0d not on chip beside flow %0d in host memory", what, StallA,
                              StallB));
        break;
      end
      rounds++;
      bad0 = order_entropy_bad;
      checked0 = order_entropy_checked;

      // A granting, then the stall from just after one of its grants
      ring_db(StallA, model.flows[StallA].prod + 65536);
      start = cycle;
      granted_at = last_grant_cycle.exists(StallA) ? last_grant_cycle[StallA] : 0;
      while (cycle - start < 5000) begin
        @(negedge clk);
        #(SampleDelay + 2);
        if (last_grant_cycle.exists(StallA) && last_grant_cycle[StallA] > granted_at &&
            last_grant_cycle[StallA] >= start + 200) break;
      end
      check(last_grant_cycle.exists(StallA) && last_grant_cycle[StallA] >= start + 200,
            $sformatf("%s: flow %0d granted after its doorbell", what, StallA));
      sink.stall_from = cycle + 1;
      sink.stall_to = cycle + 1 + StallCycles;
      order_held_a = 1'b0;
      while (cycle + 1 < sink.stall_from + offsets[i]) @(negedge clk);
      #(SampleDelay + 2);
      fb.queue.push_back(make_cnp(StallB));
      while (cycle < sink.stall_to + 200) @(negedge clk);
      held = order_held_a;
      r_at = spill_host.last_r_cycle.exists(StallB) ? spill_host.last_r_cycle[StallB] : 0;
      if (held && r_at >= sink.stall_from && r_at < sink.stall_to) reached++;

      // B installed, A back by its own doorbell, A's backlog granted
      wait_quiet(5000);
      expect_spill_idle(20000);
      if (!spill.get(StallA).on_chip) begin
        fb.queue.push_back(make_cnp(StallA));
        wait_quiet(5000);
        expect_spill_idle(20000);
      end
      // The model refuses a grant with another flow's entropy and does not book it, so its
      // bytes are booked here for the backlog to be judged.
      foreach (order_unbooked[k]) begin
        model.flows[k / 8].granted[k % 8] += order_unbooked[k];
        model.flows[k / 8].granted_flow += order_unbooked[k];
        model.count_add(CntGrantBytesLow, 64'(order_unbooked[k]));
      end
      repeat (order_entropy_bad - bad0) model.count(CntGrants);
      order_unbooked.delete();
      order_wait_backlog(StallA, 30000, what);
      $display("%s: stall %0d to %0d, read of flow %0d done at %0d, grant of flow %0d held then %0d, %0d grants checked, %0d with another flow's entropy",
               what, sink.stall_from, sink.stall_to, StallB, r_at, StallA, held,
               order_entropy_checked - checked0, order_entropy_bad - bad0);
    end
    $display("order_stall_entropy: %0d rounds, %0d with B's read data during the stall and a grant of A held, %0d grants checked, %0d with another flow's entropy",
             rounds, reached, order_entropy_checked, order_entropy_bad);
    check(reached >= rounds / 2, $sformatf("order_stall_entropy: %0d of %0d rounds reached their case, at least %0d needed",
                                           reached, rounds, rounds / 2));
    check(order_entropy_checked >= 1000, $sformatf("order_stall_entropy: %0d grants checked for entropy",
                                                   order_entropy_checked));
    compare_counters();
  endtask
