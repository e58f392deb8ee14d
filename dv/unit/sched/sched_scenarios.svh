// Scenarios of tb_atr_sched, included inside the module.

localparam logic [31:0] Rate1G = 32'h0020_0000;
localparam logic [31:0] Rate10G = 32'h0140_0000;
localparam logic [31:0] Rate100G = 32'h0C80_0000;
localparam logic [31:0] Rate400G = 32'h3200_0000;
localparam logic [31:0] Rate800G = 32'h6400_0000;
localparam int unsigned BigWindow = 32'h7FFF_FFFF;

// RESET AND INIT SWEEP
task automatic reset_checks();
  int unsigned n;
  n = 0;
  while (!init_done && n < 4 * FLOWS) begin
    check(!gnt_valid && !cmd_ready && !pop_req, "lane quiet during the init sweep");
    tick();
    n++;
  end
  check(init_done, "init_done raised");
  while (!wheel_init_done) tick();
  check(n <= 2 * FLOWS + 64, $sformatf("init sweep took %0d cycles", n));
  for (int s = 0; s < FLOWS; s++) begin
    check(u_dut.u_state.state_q[s] == RunIdle, "run state idle after init");
  end
endtask

// LONE FLOW PACING AND ROUND TRIP
task automatic lone_rate(string name, int unsigned flow, logic [31:0] rate,
                         int unsigned quantum_log2, int unsigned count);
  grant_rec_t  list[$];
  int unsigned gap;
  set_profile(flow % NumProfiles, rate_profile(rate, quantum_log2, 256));
  command(CmdCreate, flow, 1, flow % NumProfiles, 0);
  gap = model.flows[flow].gap;
  doorbell(flow, (count + 4) << quantum_log2);
  wait_grants(flow, count, 64'(count + 10) * ((64'(gap) << quantum_log2) >> 24) + 10000);
  void'(flow_grants(flow, list));
  if (list.size() >= count) begin
    while (list.size() > count) void'(list.pop_back());
    check_pacing(name, list, 0, gap);
  end
  command(CmdDestroy, flow, 1, 0, 0);
endtask

task automatic scenario_rate();
  grant_rec_t list[$];
  lone_rate("800G 4KB", 1, Rate800G, 12, 10000);
  lone_rate("400G 4KB", 2, Rate400G, 12, 10000);
  lone_rate("100G 4KB", 3, Rate100G, 12, 10000);
  lone_rate("10G 1KB", 4, Rate10G, 10, 10000);
  lone_rate("1G 256B", 5, Rate1G, 8, 10000);

  // A 256-byte quantum at 800 Gb/s is due again at once, so pop-to-pop is the round trip.
  set_profile(6, rate_profile(Rate800G, 8, 256));
  command(CmdCreate, 6, 1, 6, 0);
  watch_slot = 6;
  round_trip_on = 1'b1;
  doorbell(6, 2000 * 256);
  wait_grants(6, 1000, 100000);
  round_trip_on = 1'b0;
  if (REAL_WHEEL) begin
    $display("same-flow round trip: %0d to %0d cycles with atr_wheel", round_trip_min,
             round_trip_max);
  end else begin
    $display("same-flow round trip: %0d to %0d cycles with the wheel model (pop latency %0d)",
             round_trip_min, round_trip_max, POP_LATENCY);
  end
  check(round_trip_max <= 12 && round_trip_max > 0, $sformatf(
        "round trip %0d cycles", round_trip_max));
endtask

// CLASS SHARES
task automatic scenario_drr();
  longint unsigned total;
  longint unsigned start_bytes[NumClasses];
  longint unsigned start_cycle;
  int unsigned start_grants;
  int unsigned quantum[3] = '{16384, 32768, 65536};
  set_profile(0, rate_profile(Rate800G, 12, 256));
  for (int c = 0; c < 3; c++) begin
    cfg.class_quantum[c] = 20'(quantum[c]);
  end
  model.cfg = cfg;
  for (int c = 0; c < 3; c++) begin
    for (int i = 0; i < 16; i++) begin
      command(CmdCreate, 16 + c * 16 + i, 1, 0, c);
      doorbell(16 + c * 16 + i, 32'h4000_0000);
    end
  end
  tick(2000);
  for (int c = 0; c < NumClasses; c++) start_bytes[c] = granted_bytes_class[c];
  start_cycle  = cycle;
  start_grants = grant_total;
  tick(40000);
  total = 0;
  for (int c = 0; c < 3; c++) total += granted_bytes_class[c] - start_bytes[c];
  $display("lane: %0d grants in %0d cycles", grant_total - start_grants, cycle - start_cycle);
  for (int c = 0; c < 3; c++) begin
    real share;
    real expected;
    share = real'(granted_bytes_class[c] - start_bytes[c]) / real'(total);
    expected = real'(quantum[c]) / real'(16384 + 32768 + 65536);
    $display("class %0d: quantum %0d, share %0.4f, expected %0.4f", c, quantum[c], share, expected);
    check(share > expected - 0.01 && share < expected + 0.01, $sformatf(
          "class %0d share %f, expected %f", c, share, expected));
  end
  check(real'(grant_total - start_grants) >= 0.95 * real'(cycle - start_cycle),
        "lane issues a grant on at least 95% of cycles");
endtask

// DOORBELL AND WINDOW GATING
task automatic scenario_gating();
  grant_rec_t list[$];
  int unsigned flow;
  int unsigned completed;

  // doorbell gating
  flow = 3;
  set_profile(1, rate_profile(Rate800G, 12, 256));
  command(CmdCreate, flow, 1, 1, 0);
  doorbell(flow, 10000);
  wait_grants(flow, 3, 2000);
  wait_state(flow, RunIdle, 2000);
  tick(500);
  check(flow_grants(flow, list) == 3, "three grants for 10000 bytes");
  check(list.size() == 3 && list[0].budget == 4096 && list[2].budget == 1808,
        "budgets 4096, 4096, 1808");
  doorbell(flow, 5000);
  wait_grants(flow, 5, 2000);
  wait_state(flow, RunIdle, 2000);
  check(model.backlog(flow) == 0, "backlog drained after the second doorbell");

  // window gating
  flow = 4;
  command(CmdCreate, flow, 1, 1, 0);
  publish_path(flow, 0, 8192);
  drain_publishers();
  doorbell(flow, 1 << 20);
  wait_grants(flow, 3, 2000);
  wait_state(flow, RunBlocked, 2000);
  tick(500);
  check(flow_grants(flow, list) == 3, "three grants into an 8192-byte window and one packet");
  publish_path(flow, 4096, 8192);
  wait_grants(flow, 4, 2000);
  wait_state(flow, RunBlocked, 2000);
  tick(200);
  check(flow_grants(flow, list) == 4, "one more grant after 4096 bytes complete");

  // eligibility gating
  begin
    pub_t item;
    atr_model_flow f;
    f = model.flows[flow];
    f.eligible = '0;
    publish_path(flow, 3 * 4096, 1 << 20);
    item = '0;
    item.slot = slot_t'(flow);
    item.pf_we = 1'b1;
    item.pf = model.flow_params(f);
    pub_queue[0].push_back(item);
    drain_publishers();
    tick(300);
    check(u_dut.u_state.state_q[flow] == RunBlocked, "flow with no eligible path is blocked");
    f.eligible = 8'h01;
    item.pf = model.flow_params(f);
    item.wake = 4'b1100;
    pub_queue[0].push_back(item);
    wait_grants(flow, 10, 2000);
  end

  // Doorbell racing the idle decision, at every offset behind the pop.
  flow = 5;
  command(CmdCreate, flow, 1, 1, 0);
  for (int unsigned offset = 0; offset < 12; offset++) begin
    int unsigned already;
    already = flow_grants(flow, list);
    race_countdown = offset;
    doorbell(flow, 4096);
    doorbell(flow, 4096, 1'b1);
    wait_grants(flow, already + 2, 2000);
    wait_state(flow, RunIdle, 1000);
    check(race_fired == offset + 1, $sformatf("doorbell race %0d fired", offset));
    check(flow_grants(flow, list) == already + 2, "two grants per doorbell pair");
    check(model.backlog(flow) == 0, $sformatf("doorbell at offset %0d served", offset));
  end

  $display("doorbell races: %0d of 12 landed while the decision was in the pipeline",
           race_in_pipeline);
  check(race_in_pipeline >= 4 && race_in_pipeline < 12,
        "doorbell races land both inside and behind the pipeline window");
  race_in_pipeline = 0;

  // ACK publish racing the blocked decision. Each publish is armed once the grant opened by
  // the one count_before is seen, so it catches the pop that follows that grant. A window of 0
  // leaves room for one 4096-byte packet, so every ACK opens exactly one grant.
  flow = 6;
  command(CmdCreate, flow, 1, 1, 0);
  publish_path(flow, 0, 0);
  drain_publishers();
  race_fired = 0;
  race_countdown = 0;
  completed = 4096;
  publish_path(flow, completed, 0, 1'b1);
  doorbell(flow, 1 << 24);
  for (int unsigned offset = 0; offset < 12; offset++) begin
    int unsigned n;
    n = 0;
    while (race_fired < offset + 1 && n < 2000) begin
      tick();
      n++;
    end
    check(race_fired == offset + 1, $sformatf("ACK race %0d fired", offset));
    n = 0;
    while (flow_grants(
        flow, list
    ) < offset + 2 && n < 2000) begin
      tick();
      n++;
    end
    check(list.size() == offset + 2, $sformatf("grant after ACK race %0d", offset));
    if (offset < 11) begin
      race_countdown = offset + 1;
      completed += 4096;
      publish_path(flow, completed, 0, 1'b1);
    end
  end
  wait_grants(flow, 13, 2000);
  $display("ACK races: %0d of 12 landed while the decision was in the pipeline", race_in_pipeline);
  check(race_in_pipeline >= 4 && race_in_pipeline < 12,
        "ACK races land both inside and behind the pipeline window");
  wait_state(flow, RunBlocked, 1000);

  // Publishes landing count_before, in and after the cycle the pop issues. The publisher samples the
  // run state in its write cycle, where the popped flow still reads as scheduled, so the pop
  // must see the new table entry. Flow 4 is destroyed first, so that no other pop moves the
  // issue cycle of the raced flow.
  command(CmdDestroy, 4, 1, 1, 0);
  wait_state(4, RunIdle, 2000);
  flow = 7;
  command(CmdCreate, flow, 1, 1, 0);
  race_on_due = 1'b1;
  race_at_issue = 0;
  for (int unsigned offset = 0; offset < 12; offset++) begin
    int unsigned already;
    already = flow_grants(flow, list);
    race_fired = 0;
    race_countdown = offset;
    doorbell(flow, 4096);
    doorbell(flow, 4096, 1'b1);
    wait_grants(flow, already + 2, 2000);
    wait_state(flow, RunIdle, 1000);
    check(race_fired == 1, $sformatf("doorbell race at the pop, offset %0d, fired", offset));
    check(model.backlog(flow) == 0, $sformatf("doorbell race at the pop, offset %0d, served",
                                              offset));
  end
  $display("doorbell races around the pop: %0d written in the pop's issue cycle", race_at_issue);
  check(race_at_issue >= 1, "a doorbell race lands in the pop's issue cycle");

  flow = 8;
  command(CmdCreate, flow, 1, 1, 0);
  publish_path(flow, 0, 0);
  drain_publishers();
  race_at_issue = 0;
  race_fired = 0;
  race_countdown = 0;
  completed = 4096;
  publish_path(flow, completed, 0, 1'b1);
  doorbell(flow, 1 << 24);
  for (int unsigned offset = 0; offset < 12; offset++) begin
    int unsigned n;
    n = 0;
    while (race_fired < offset + 1 && n < 2000) begin
      tick();
      n++;
    end
    check(race_fired == offset + 1, $sformatf("ACK race at the pop, offset %0d, fired", offset));
    n = 0;
    while (flow_grants(flow, list) < offset + 2 && n < 2000) begin
      tick();
      n++;
    end
    check(list.size() == offset + 2, $sformatf("grant after the ACK race at the pop, offset %0d",
                                               offset));
    if (offset < 11) begin
      race_countdown = offset + 1;
      completed += 4096;
      publish_path(flow, completed, 0, 1'b1);
    end
  end
  wait_grants(flow, 13, 2000);
  $display("ACK races around the pop: %0d written in the pop's issue cycle", race_at_issue);
  check(race_at_issue >= 1, "an ACK race lands in the pop's issue cycle");
  wait_state(flow, RunBlocked, 1000);
  race_on_due = 1'b0;
endtask

// BACKPRESSURE
task automatic scenario_stall();
  grant_rec_t list[$];
  int unsigned gap;
  int unsigned flow;
  int unsigned held;
  longint unsigned stall_end;
  longint unsigned bytes;
  real allowed;
  flow = 7;
  set_profile(2, rate_profile(Rate800G, 12, 256));
  command(CmdCreate, flow, 1, 2, 0);
  gap = model.flows[flow].gap;
  doorbell(flow, 32'h4000_0000);
  wait_grants(flow, 500, 20000);

  // random backpressure
  gnt_ready_percent = 70;
  tick(5000);
  gnt_ready_percent = 100;
  tick(200);

  // long stall
  held = flow_grants(flow, list);
  gnt_stall = 1'b1;
  tick(2000);
  gnt_stall = 1'b0;
  stall_end = cycle;
  tick(1000);
  void'(flow_grants(flow, list));
  bytes = 0;
  foreach (list[i]) begin
    if (list[i].cycle > stall_end && list[i].cycle <= stall_end + 1000)
      bytes += 64'(list[i].budget);
  end
  allowed = (1000.0 + 256.0) * 16777216.0 / real'(gap) + 2.0 * 4096.0;
  $display("after a 2000-cycle stall: %0d bytes in 1000 cycles, bound %0.0f", bytes, allowed);
  check(real'(bytes) <= allowed, "no burst beyond the allowance after a stall");
  check(real'(bytes) >= 1000.0 * 16777216.0 / real'(gap) - 4096.0, "rate kept after a stall");

  // recovery: pacing holds from here on
  held = list.size();
  wait_grants(flow, held + 2000, 60000);
  void'(flow_grants(flow, list));
  for (int i = 0; i < int'(held); i++) void'(list.pop_front());
  check_pacing("800G after stall", list, 0, gap);
endtask

// COMMANDS, DESTROY AND CREATE OF A SCHEDULED SLOT, RESCHEDULE
task automatic scenario_commands();
  grant_rec_t list[$];
  int unsigned flow;
  longint unsigned first;
  longint unsigned expected;
  int unsigned gap_fast;
  int unsigned resched_before;

  // failed commands pass in order
  set_profile(3, rate_profile(Rate1G, 12, 256));
  set_profile(4, rate_profile(Rate800G, 12, 256));
  command(CmdModify, 9, 1, 3, 0);
  command(CmdDestroy, 9, 1, 0, 0);
  command(CmdCreate, 9, 1, 15, 0);

  // destroy of a scheduled flow, then create with a new generation
  flow = 9;
  command(CmdCreate, flow, 1, 3, 1);
  doorbell(flow, 1 << 20);
  wait_grants(flow, 1, 1000);
  tick(50);
  check(u_dut.u_state.state_q[flow] == RunScheduled, "1 Gb/s flow waits in the wheel");
  command(CmdDestroy, flow, 1, 0, 1);
  command(CmdCreate, flow, 2, 4, 2);
  check(u_dut.u_state.state_q[flow] == RunScheduled, "slot keeps its node across the create");
  doorbell(flow, 64 * 4096);
  wait_grants(flow, 65, 40000);
  void'(flow_grants(flow, list));
  foreach (list[i]) if (i > 0) check(list[i].gen == 2, "grants after the create carry gen 2");
  wait_state(flow, RunIdle, 5000);

  // destroy of a blocked flow
  flow = 10;
  command(CmdCreate, flow, 1, 4, 0);
  publish_path(flow, 0, 4096);
  doorbell(flow, 1 << 20);
  wait_state(flow, RunBlocked, 2000);
  command(CmdDestroy, flow, 1, 0, 0);
  check(u_dut.u_state.state_q[flow] == RunIdle, "destroyed blocked flow is idle");
  command(CmdCreate, flow, 3, 4, 0);
  doorbell(flow, 8192);
  wait_grants(flow, 3, 2000);
  wait_state(flow, RunIdle, 2000);

  // modify moves a flow to another class
  command(CmdModify, flow, 3, 4, 5);
  doorbell(flow, 8192);
  wait_grants(flow, 5, 2000);

  // Completions held back: the commands wait and the grants go on.
  flow = 12;
  command(CmdCreate, flow, 1, 4, 0);
  doorbell(flow, 32'h1000_0000);
  wait_grants(flow, 10, 2000);
  cpl_ready_percent = 0;
  for (int i = 0; i < 8; i++) command(CmdModify, flow, 1, 4, i % 2, 1'b0);
  tick(500);
  begin
    int unsigned held_grants;
    held_grants = grants_of[flow].size();
    tick(2000);
    check(grants_of[flow].size() > held_grants + 100,
          "grants go on while completions are held back");
  end
  check(cpl_expect.size() == 8, "no completion while the register unit is not ready");
  cpl_ready_percent = 100;
  wait_cpl();
  modify_until[flow] = cycle + 64;
  command(CmdDestroy, flow, 1, 0, 0);

  // reschedule when the gap falls while the flow waits
  resched_before = reschedules;
  flow = 11;
  command(CmdCreate, flow, 1, 3, 0);
  doorbell(flow, 1 << 20);
  wait_grants(flow, 1, 1000);
  void'(flow_grants(flow, list));
  first = list[0].cycle;
  tick(100);
  gap_fast = model.flows[flow].gap / 8;
  publish_gap(flow, gap_fast);
  expected = first + ((64'(4096) * 64'(gap_fast)) >> 24);
  wait_grants(flow, 2, 20000);
  void'(flow_grants(flow, list));
  $display("reschedule: second grant %0d cycles after the first, expected about %0d",
           list[1].cycle - first, expected - first);
  check(list[1].cycle + 2 >= expected && list[1].cycle <= expected + 24,
        "second grant at the rescheduled due");
  check(reschedules - resched_before == 1 && refused == 0,
        $sformatf("%0d reschedules", reschedules - resched_before));
endtask

// RANDOM MIX
task automatic scenario_mix();
  int unsigned flows_used;
  int unsigned gen[256];
  bit live[256];
  int unsigned completed[256];
  flows_used = (FLOWS < 64) ? FLOWS : 64;
  wheel_jitter = 7;
  refuse_percent = 20;
  ins_ready_percent = 80;
  gnt_ready_percent = 85;
  cpl_ready_percent = 70;
  for (int p = 0; p < 4; p++) begin
    logic [31:0] rates[4] = '{Rate800G, Rate400G, Rate100G, Rate10G};
    set_profile(p, rate_profile(rates[p], 10 + p, 64 << p));
  end
  for (int i = 0; i < int'(flows_used); i++) begin
    gen[i] = 1;
    live[i] = 1'b1;
    completed[i] = 0;
    command(CmdCreate, i, 1, i % 4, i % 8);
    publish_path(i, 0, 1 << (12 + i % 4));
  end
  for (int step = 0; step < 6000; step++) begin
    int unsigned f;
    int unsigned action;
    f = $urandom_range(flows_used - 1);
    action = $urandom_range(99);
    if (action < 40 && live[f]) begin
      doorbell(f, $urandom_range(1, 20000));
    end else if (action < 75 && live[f]) begin
      atr_model_flow mf;
      int unsigned   outstanding;
      mf = model.flows[f];
      outstanding = mf.granted[0] - completed[f];
      completed[f] += (outstanding == 0) ? 0 : $urandom_range(outstanding);
      publish_path(f, completed[f], $urandom_range(1, 4) * 4096);
    end else if (action < 85 && live[f]) begin
      publish_gap(f, $urandom_range(1 << 14, 1 << 22));
    end else if (action < 88) begin
      if (live[f]) begin
        command(CmdDestroy, f, gen[f], 0, 0);
        live[f] = 1'b0;
      end else begin
        gen[f]++;
        completed[f] = 0;
        command(CmdCreate, f, gen[f], $urandom_range(3), $urandom_range(7));
        publish_path(f, 0, 8192);
        live[f] = 1'b1;
      end
    end else if (action < 90 && live[f]) begin
      command(CmdModify, f, gen[f], $urandom_range(3), $urandom_range(7));
    end
    tick($urandom_range(0, 40));
  end

  // drain: every live flow gets its window opened and must empty its backlog
  gnt_ready_percent = 100;
  for (int i = 0; i < int'(flows_used); i++) begin
    if (live[i]) begin
      completed[i] = model.flows[i].granted[0];
      publish_path(i, completed[i], BigWindow);
    end
  end
  drain_publishers();
  begin
    int unsigned n;
    bit pending;
    n = 0;
    do begin
      tick(100);
      n += 100;
      pending = 1'b0;
      for (int i = 0; i < int'(flows_used); i++) begin
        if (live[i] && model.backlog(i) != 0) pending = 1'b1;
      end
    end while (pending && n < 400000);
    check(!pending, "every live flow drained its backlog");
    for (int i = 0; i < int'(flows_used); i++) begin
      if (live[i] && model.backlog(i) != 0) begin
        $display("flow %0d: backlog %0d, state %s, granted %0d, completed %0d, window %0d", i,
                 model.backlog(i), u_dut.u_state.state_q[i].name(), model.flows[i].granted[0],
                 model.flows[i].completed[0], model.flows[i].window[0]);
      end
    end
  end
  tick(20000);
  for (int i = 0; i < int'(flows_used); i++) begin
    run_state_e s;
    s = u_dut.u_state.state_q[i];
    check(s == RunIdle || (s == RunScheduled && !live[i]), $sformatf(
          "flow %0d settles idle, state %s", i, s.name()));
    check((current_node[i] != -1) == (s == RunScheduled), $sformatf(
          "flow %0d: node held %0d, state %s", i, current_node[i], s.name()));
  end
  $display("mix: %0d grants, %0d reschedules, %0d refused, %0d completions", grant_total,
           reschedules, refused, cpl_seen);
  $display("mix: longest class-choice hold %0d cycles", hold_longest);
  check(grant_total > 1000, "mix produced grants");
endtask

// RESET IN MID-TRAFFIC
task automatic scenario_reset();
  set_profile(1, rate_profile(Rate800G, 12, 256));
  for (int round = 0; round < 2; round++) begin
    for (int i = 0; i < 16; i++) begin
      command(CmdCreate, 20 + i, 1 + round, 1, i % 8);
      doorbell(20 + i, 1 << 20);
    end
    tick(3000);
    check(grant_total > 100, "traffic count_before the reset");

    // Everything in flight is dropped, on both sides.
    rst_n <= 1'b0;
    tick(3);
    pub_queue[0].delete();
    pub_queue[1].delete();
    cmd_queue.delete();
    cpl_expect.delete();
    race_armed = 1'b0;
    model.reset();
    model.cfg = cfg;
    set_profile(1, rate_profile(Rate800G, 12, 256));
    grants.delete();
    for (int s = 0; s < FLOWS; s++) grants_of[s].delete();
    grant_total = 0;
    rst_n <= 1'b1;
    tick();
    reset_checks();
    for (int s = 0; s < FLOWS; s++) begin
      check(current_node[s] == -1, "no wheel node after the reset");
    end
  end

  // service after the reset
  for (int i = 0; i < 16; i++) begin
    command(CmdCreate, 20 + i, 3, 1, i % 8);
    doorbell(20 + i, 64 * 4096);
  end
  for (int i = 0; i < 16; i++) wait_grants(20 + i, 64, 20000);
  for (int i = 0; i < 16; i++) begin
    wait_state(20 + i, RunIdle, 2000);
    check(model.backlog(20 + i) == 0, "backlog drained after the reset");
  end
endtask

// PATH CHOICE, PROBES AND TIMER ARMING
function automatic void path_ref_clear(int unsigned flow);
  path_ref[flow].on = 1'b0;
  path_ref[flow].npaths = 0;
  path_ref[flow].eligible = '0;
  for (int p = 0; p < 8; p++) begin
    path_ref[flow].credit[p] = 0;
    path_ref[flow].share[p] = 0;
    path_ref[flow].score[p] = '0;
    path_ref[flow].granted[p] = 0;
    path_ref[flow].completed[p] = 0;
    path_ref[flow].window[p] = 0;
    path_ref[flow].probing[p] = 1'b0;
    path_ref[flow].probe_seq[p] = '0;
    path_ref[flow].sent[p] = '0;
    path_ref[flow].data_grants[p] = 0;
    path_ref[flow].probe_grants[p] = 0;
  end
  arm_queue[flow].delete();
endfunction

task automatic ref_create(int unsigned flow, int unsigned npaths, int unsigned profile,
                          logic [MaxPaths-1:0][WeightWidth-1:0] weight);
  path_ref_clear(flow);
  cmd_npaths = npaths;
  cmd_weight = weight;
  command(CmdCreate, flow, 1, profile, 0);
  cmd_npaths = 1;
  cmd_weight = '0;
  path_ref[flow].on = 1'b1;
  path_ref[flow].npaths = npaths;
  path_ref[flow].eligible = model.flows[flow].eligible;
  for (int unsigned p = 0; p < Paths; p++) begin
    path_ref[flow].window[p] = model.flows[flow].window[p];
    path_ref[flow].share[p] = (32'(weight[p]) + 1) << path_ref[flow].score[p];
  end
endtask

// Publishes the reference's view of the flow to PARAM_FLOW and every PARAM_PATH entry in one
// write, with attention for the run states set in wake.
task automatic publish_ref(int unsigned flow, logic [3:0] wake);
  pub_queue[0].push_back(ref_item(flow, wake));
  drain_publishers();
endtask

function automatic pub_t ref_item(int unsigned flow, logic [3:0] wake);
  pub_t item;
  atr_model_flow f;
  f = model.flows[flow];
  item = '0;
  item.slot = slot_t'(flow);
  if (f.live) f.eligible = path_ref[flow].eligible;
  item.pf_we = 1'b1;
  item.pf = model.flow_params(f);
  for (int unsigned p = 0; p < Paths; p++) begin
    item.pf.score[p] = path_ref[flow].score[p];
    path_ref[flow].share[p] = (32'(f.weight[p]) + 1) << path_ref[flow].score[p];
    f.completed[p] = path_ref[flow].completed[p];
    model.set_window(f, p, path_ref[flow].window[p], time_ns);
    item.pp_we[p] = 1'b1;
    item.pp[p] = model.path_params(f, p);
    item.pp[p].probing = path_ref[flow].probing[p];
    item.pp[p].probe_seq = path_ref[flow].probe_seq[p];
  end
  item.wake = wake;
  return item;
endfunction

// Waits until the flow is idle or blocked with nothing left in the grant queue.
task automatic settle(int unsigned flow);
  int unsigned n;
  n = 0;
  while (n < 200000 && (gnt_valid || !(u_dut.u_state.state_q[flow] inside {RunIdle, RunBlocked})))
  begin
    tick();
    n++;
  end
  tick(20);
  check(!gnt_valid && u_dut.u_state.state_q[flow] inside {RunIdle, RunBlocked}, $sformatf(
        "flow %0d settles", flow));
endtask

function automatic int unsigned data_total(int unsigned flow);
  int unsigned n;
  n = 0;
  for (int unsigned p = 0; p < Paths; p++) n += path_ref[flow].data_grants[p];
  return n;
endfunction

function automatic int unsigned probe_total(int unsigned flow);
  int unsigned n;
  n = 0;
  for (int unsigned p = 0; p < Paths; p++) n += path_ref[flow].probe_grants[p];
  return n;
endfunction

// Data grants in batches of whole quanta, then the flow settles.
task automatic grant_batch(int unsigned flow, int unsigned count);
  int unsigned start;
  start = data_total(flow);
  doorbell(flow, count * 4096);
  wait_grants(flow, grants_of[flow].size() + count, 64'(count) * 64 + 5000);
  settle(flow);
  check(data_total(flow) == start + count, $sformatf("flow %0d: %0d of %0d grants", flow,
                                                     data_total(flow) - start, count));
endtask

task automatic scenario_paths();
  logic [MaxPaths-1:0][WeightWidth-1:0] weight;
  int unsigned flow;
  int unsigned share_sum;
  int unsigned held[8];
  bit [7:0] all_paths;

  flow = 20;
  all_paths = 8'((1 << Paths) - 1);
  set_profile(1, rate_profile(Rate800G, 12, 256));
  for (int p = 0; p < 8; p++) weight[p] = 4'(2 * p + 1);
  ref_create(flow, Paths, 1, weight);
  for (int unsigned p = 0; p < Paths; p++) path_ref[flow].score[p] = 2'(3 - p % 4);
  publish_ref(flow, 4'b0000);

  // shares over many grants
  grant_batch(flow, 4000);
  share_sum = 0;
  for (int unsigned p = 0; p < Paths; p++) share_sum += path_ref[flow].share[p];
  for (int unsigned p = 0; p < Paths; p++) begin
    real share;
    real expected;
    share = real'(path_ref[flow].data_grants[p]) / 4000.0;
    expected = PATH_EN ? real'(path_ref[flow].share[p]) / real'(share_sum) : (p == 0 ? 1.0 : 0.0);
    $display("path %0d: weight %0d, score %0d, share %0.4f, expected %0.4f", p, weight[p],
             path_ref[flow].score[p], share, expected);
    check(share > expected - 0.005 && share < expected + 0.005, $sformatf(
          "path %0d share %f, expected %f", p, share, expected));
  end

  // Every path acknowledged in full, so the next grant on each path arms the timer.
  for (int unsigned p = 0; p < Paths; p++) begin
    path_ref[flow].completed[p] = path_ref[flow].granted[p];
  end
  publish_ref(flow, 4'b0000);
  grant_batch(flow, 64);

  if (Paths > 1) begin
    // Two paths leave the eligible set and keep their credits for later.
    path_ref[flow].eligible = all_paths & ~8'b0000_1010;
    publish_ref(flow, 4'b0000);
    for (int p = 0; p < 8; p++) held[p] = path_ref[flow].data_grants[p];
    grant_batch(flow, 600);
    check(path_ref[flow].data_grants[1] == held[1] && path_ref[flow].data_grants[3] == held[3],
          "no grant on paths outside the eligible set");
    path_ref[flow].eligible = all_paths;
    publish_ref(flow, 4'b0000);
    grant_batch(flow, 600);
  end

  // Path 0 with room for three grants, two quanta of window and one packet.
  path_ref[flow].completed[0] = path_ref[flow].granted[0];
  path_ref[flow].window[0] = 8192;
  publish_ref(flow, 4'b0000);
  held[0] = path_ref[flow].data_grants[0];
  if (Paths > 1) begin
    grant_batch(flow, 600);
    check(path_ref[flow].data_grants[0] == held[0] + 3, $sformatf(
          "path 0 took %0d grants into two quanta of window and one packet",
          path_ref[flow].data_grants[0] - held[0]));
  end else begin
    grant_batch(flow, 3);
  end

  // Every path closed: the flow blocks, and an ACK in full with a window opened by the event
  // lane wakes it. A path with nothing in flight is open at any window, so the window of 0 is
  // published while every path still holds the grants of the batches above.
  for (int unsigned p = 0; p < Paths; p++) path_ref[flow].window[p] = 0;
  publish_ref(flow, 4'b0000);
  doorbell(flow, 100 * 4096);
  wait_state(flow, RunBlocked, 2000);
  for (int unsigned p = 0; p < Paths; p++) begin
    path_ref[flow].completed[p] = path_ref[flow].granted[p];
    path_ref[flow].window[p] = BigWindow;
  end
  publish_ref(flow, 4'b1100);
  wait_grants(flow, grants_of[flow].size() + 100, 10000);
  settle(flow);
  $display("paths: %0d data grants, %0d timer arms checked", data_total(flow), arms_checked);
  check(arms_checked >= 2 * Paths, "grants that found a path empty armed the timer");
endtask

task automatic scenario_probe();
  logic [MaxPaths-1:0][WeightWidth-1:0] weight;
  int unsigned flow;
  int unsigned npaths;
  int unsigned seen;
  int unsigned resched_seen;

  npaths = (Paths < 4) ? Paths : 4;
  weight = '0;
  set_profile(1, rate_profile(Rate800G, 8, 256));
  set_profile(2, rate_profile(Rate800G, 12, 256));

  // Requests on a flow that is due again at once, one at a time.
  flow = 30;
  ref_create(flow, npaths, 1, weight);
  publish_ref(flow, 4'b0000);
  doorbell(flow, 32'h1000_0000);
  tick(200);
  for (int unsigned r = 0; r < 12; r++) begin
    int unsigned p;
    p = r % npaths;
    path_ref[flow].probing[p] = 1'b1;
    path_ref[flow].probe_seq[p] = path_ref[flow].probe_seq[p] + 1'b1;
    publish_ref(flow, 4'b1111);
    tick(300);
    check(probe_total(flow) == (PATH_EN ? r + 1 : 0), $sformatf(
          "%0d probe grants after %0d requests", probe_total(flow), r + 1));
  end
  seen = data_total(flow);
  tick(500);
  check(data_total(flow) > seen + 20, "data grants go on around the probes");
  command(CmdDestroy, flow, 1, 0, 0);
  settle(flow);
  path_ref[flow].on = 1'b0;
  $display("probes of a busy flow: %0d from pops, %0d from wakes, %0d from reschedules",
           probes_from_pop, probes_from_wake, probes_from_resched);
  if (PATH_EN) check(probes_from_pop > 0, "a probe takes the place of a popped data grant");

  // Every path failed: probes only, and no hang.
  flow = 31;
  ref_create(flow, npaths, 2, weight);
  publish_ref(flow, 4'b0000);
  path_ref[flow].eligible = '0;
  for (int unsigned p = 0; p < npaths; p++) begin
    path_ref[flow].probing[p] = 1'b1;
    path_ref[flow].probe_seq[p] = 2'd1;
  end
  publish_ref(flow, 4'b1111);
  tick(500);
  settle(flow);
  check(probe_total(flow) == (PATH_EN ? npaths : 0), $sformatf(
        "idle flow with every path failed: %0d probes", probe_total(flow)));
  check(u_dut.u_state.state_q[flow] == RunIdle, "idle flow stays idle after its probes");
  doorbell(flow, 64 * 4096);
  wait_state(flow, RunBlocked, 2000);
  tick(1000);
  check(data_total(flow) == 0, "no data grant with every path failed");
  seen = probe_total(flow);
  path_ref[flow].probe_seq[0] = 2'd2;
  path_ref[flow].probe_seq[npaths-1] = 2'd2;
  publish_ref(flow, 4'b1111);
  tick(2000);
  check(probe_total(flow) == (PATH_EN ? seen + ((npaths > 1) ? 2 : 1) : 0), $sformatf(
        "blocked flow: %0d probes for the second requests", probe_total(flow) - seen));
  check(u_dut.u_state.state_q[flow] == RunBlocked, "blocked flow stays blocked after its probes");
  check(data_total(flow) == 0, "still no data grant with every path failed");

  // The answered path takes the data.
  path_ref[flow].probing[npaths-1] = 1'b0;
  path_ref[flow].eligible[npaths-1] = 1'b1;
  publish_ref(flow, 4'b1100);
  wait_grants(flow, grants_of[flow].size() + 64 - data_total(flow), 20000);
  settle(flow);
  check(data_total(flow) == 64 && path_ref[flow].data_grants[npaths-1] == 64,
        "data resumes on the recovered path only");

  check(!PATH_EN || probes_from_wake >= 2, "the wakes of an idle and a blocked flow send probes");

  // A flow waiting in the wheel sends its probe at once and keeps its due time.
  flow = 32;
  set_profile(3, rate_profile(Rate1G, 12, 256));
  ref_create(flow, npaths, 3, weight);
  publish_ref(flow, 4'b0000);
  doorbell(flow, 8 * 4096);
  wait_grants(flow, 1, 2000);
  tick(100);
  check(u_dut.u_state.state_q[flow] == RunScheduled, "1 Gb/s flow waits in the wheel");
  seen = probe_total(flow);
  resched_seen = reschedules;
  path_ref[flow].probing[npaths-1] = 1'b1;
  path_ref[flow].probe_seq[npaths-1] = 2'd1;
  publish_ref(flow, 4'b1111);
  tick(300);
  check(probe_total(flow) == (PATH_EN ? seen + 1 : 0), "probe of a flow waiting in the wheel");
  check(grants_of[flow].size() == 1, "its next data grant still waits");
  check(PATH_EN == 0 || (reschedules == resched_seen + 1 && probes_from_resched == 0),
        "the attention op moves the node and the early pop sends the probe");
  command(CmdDestroy, flow, 1, 0, 0);
  path_ref[flow].on = 1'b0;

  // A destroyed flow sends no probe.
  flow = 31;
  command(CmdDestroy, flow, 1, 0, 0);
  path_ref[flow].on = 1'b0;
  for (int unsigned p = 0; p < npaths; p++) begin
    path_ref[flow].probing[p] = 1'b1;
    path_ref[flow].probe_seq[p] = 2'd3;
  end
  seen = probes_total;
  publish_ref(flow, 4'b1111);
  tick(1000);
  check(probes_total == seen, "no probe grant after destroy");
  check(probe_counts == probes_total, "every probe grant counted once");
  $display("probe: %0d probe grants (%0d from pops, %0d from wakes, %0d from reschedules), %0d timer arms checked",
           probes_total, probes_from_pop, probes_from_wake, probes_from_resched, arms_checked);
endtask

// SPILL OPS
// The evict and install tokens come as the doorbell path passes them on, with the entries it
// found. The expected record is built from the reference and from the specification's record
// rules: the grant lane fills the header's generation, producer count and granted count, the
// PACE flow fields, the GRANTED entries and the path-choice row, and leaves every other bit 0.
task automatic spill_evict(int unsigned flow, logic [2:0] entry, output spill_record_t record,
                           output bit work);
  cmd_pass_t pass;
  spill_op_t op;
  int unsigned count_before;
  int unsigned guard;
  count_before = evict_seen;
  pass = '0;
  pass.cmd.flow = 16'(flow);
  op = '0;
  op.kind = LaneEvict;
  op.entry = entry;
  op.gen = model.flows[flow].gen;
  op.count = model.flows[flow].prod;
  cmd_queue.push_back(pass);
  cmd_spill_queue.push_back(op);
  guard = 0;
  while (evict_seen == count_before && guard < 5000) begin
    tick();
    guard++;
  end
  check(evict_seen == count_before + 1, $sformatf("flow %0d: evict record within 5000 cycles", flow));
  check(evict_last_entry == entry, "evict beats carry the write-back entry");
  record = evict_last_record;
  work = evict_last_work;
endtask

// The record's beats go out with random values in the bits of the other lanes and in the
// install fields that belong to the doorbell path, which the grant lane must ignore.
task automatic spill_install(int unsigned flow, spill_record_t record);
  cmd_pass_t pass;
  spill_op_t op;
  logic [RecordBits-1:0] flat;
  flat = record;
  for (int unsigned k = 0; k < RecordBeats; k++) begin
    spill_install_beat_t beat;
    beat.flow = 16'($urandom);
    beat.held_valid = 1'($urandom);
    beat.held_count = $urandom;
    beat.held_gen = 8'($urandom);
    beat.beat = 4'(k);
    beat.last = k == RecordBeats - 1;
    beat.data = flat[k*256+:256];
    install_beats.push_back(beat);
  end
  pass = '0;
  pass.cmd.flow = 16'(flow);
  op = '0;
  op.kind = LaneInstall;
  cmd_queue.push_back(pass);
  cmd_spill_queue.push_back(op);
endtask

function automatic spill_record_t grant_lane_bits(spill_record_t full);
  spill_record_t r;
  r = '0;
  r.head.gen = full.head.gen;
  r.head.count = full.head.count;
  r.head.granted = full.head.granted;
  r.body.pace = full.body.pace;
  for (int unsigned p = 0; p < Paths; p++) r.body.granted[p] = full.body.granted[p];
  if (PATH_EN) begin
    choice_record_t choice;
    choice = full.pad[$bits(choice_record_t)-1:0];
    for (int unsigned p = Paths; p < MaxPaths; p++) begin
      choice.credit[p] = '0;
      choice.sent[p] = '0;
    end
    r.pad[$bits(choice_record_t)-1:0] = choice;
  end
  return r;
endfunction

// The reference's view of a flow as a record. Virtual time and the last start and budget are
// outside the reference, so they are taken from the record read. The reference books a GRANTED
// start time at the grant's transfer, which follows the decision that stamps it by the grant
// queue, so a start time may lie up to StartSlackNs before the reference's bounds.
localparam int unsigned StartSlackNs = 64;

function automatic spill_record_t expected_record(int unsigned flow, spill_record_t got);
  atr_model_flow f;
  spill_record_t r;
  choice_record_t choice;
  f = model.flows[flow];
  r = '0;
  r.head.gen = f.gen;
  r.head.count = f.prod;
  r.head.granted = f.granted_flow;
  r.body.pace.live = 1'b1;
  r.body.pace.flow = 16'(flow);
  r.body.pace.gen = f.gen;
  r.body.pace.profile = f.profile;
  r.body.pace.class_id = f.class_id;
  r.body.pace.npaths = 4'(f.npaths);
  r.body.pace.granted = f.granted_flow;
  r.body.pace.vtime = got.body.pace.vtime;
  r.body.pace.last_start = got.body.pace.last_start;
  r.body.pace.last_budget = got.body.pace.last_budget;
  choice = '0;
  for (int unsigned p = 0; p < Paths; p++) begin
    r.body.granted[p].granted = f.granted[p];
    r.body.granted[p].start_ns = got.body.granted[p].start_ns;
    if (f.start_valid[p]) begin
      check(got.body.granted[p].start_ns - (f.start_lo[p] - StartSlackNs) <=
                f.start_hi[p] - (f.start_lo[p] - StartSlackNs),
            $sformatf("flow %0d: evicted start time %0d of path %0d, reference %0d to %0d", flow,
                      got.body.granted[p].start_ns, p, f.start_lo[p], f.start_hi[p]));
    end
    if (PATH_EN) begin
      choice.credit[p] = 12'(path_ref[flow].on ? path_ref[flow].credit[p] : f.credit[p]);
      choice.sent[p] = path_ref[flow].on ? path_ref[flow].sent[p] : f.probe_sent[p];
    end
  end
  r.pad[$bits(choice_record_t)-1:0] = choice;
  return r;
endfunction

task automatic check_evict(int unsigned flow, logic [2:0] entry, output spill_record_t got);
  spill_record_t want;
  bit work;
  spill_evict(flow, entry, got, work);
  want = expected_record(flow, got);
  check(got == want, $sformatf("flow %0d: evicted record\n got  %h\n want %h", flow, got, want));
  check(work == (model.flows[flow].prod != model.flows[flow].granted_flow), $sformatf(
        "flow %0d: work flag %0d with backlog %0d", flow, work,
        model.flows[flow].prod - model.flows[flow].granted_flow));
  model.flows[flow].live = 1'b0;
endtask

// The doorbell path writes the restored count, with the held count applied, count_before the
// install reaches the grant lane, and wakes nobody.
task automatic restore_reference(int unsigned flow, spill_record_t record, logic [31:0] count);
  atr_model_flow f;
  pub_t item;
  f = model.flows[flow];
  f.live = 1'b1;
  f.prod = count;
  f.prod_hist.delete();
  f.granted_flow = record.body.pace.granted;
  for (int unsigned p = 0; p < Paths; p++) begin
    choice_record_t choice;
    choice = record.pad[$bits(choice_record_t)-1:0];
    f.granted[p] = record.body.granted[p].granted;
    f.start_valid[p] = 1'b1;
    f.start_lo[p] = record.body.granted[p].start_ns;
    f.start_hi[p] = record.body.granted[p].start_ns;
    if (PATH_EN) begin
      f.credit[p] = 32'($signed(choice.credit[p]));
      f.probe_sent[p] = choice.sent[p];
      if (path_ref[flow].on) begin
        path_ref[flow].credit[p] = 32'($signed(choice.credit[p]));
        path_ref[flow].sent[p] = choice.sent[p];
        path_ref[flow].granted[p] = f.granted[p];
      end
    end
  end
  item = '0;
  item.slot = slot_t'(flow);
  item.dc_we = 1'b1;
  item.dc = count;
  pub_queue[1].push_back(item);
  drain_publishers();
endtask

task automatic scenario_spill();
  spill_record_t saved;
  spill_record_t got;
  spill_record_t made;
  int unsigned flow;
  int unsigned slow;
  int unsigned held;
  logic [MaxPaths-1:0][WeightWidth-1:0] weight;
  set_profile(3, rate_profile(Rate1G, 12, 256));
  set_profile(4, rate_profile(Rate800G, 12, 256));

  // A flow that has sent, and settled idle, is evicted.
  flow = 14;
  weight = '0;
  for (int unsigned p = 0; p < MaxPaths; p++) weight[p] = 4'(p % 3);
  if (PATH_EN) begin
    ref_create(flow, 4, 4, weight);
    path_ref[flow].completed[1] = 0;
    publish_ref(flow, 4'b0000);
  end else begin
    command(CmdCreate, flow, 1, 4, 2);
  end
  doorbell(flow, 11 * 4096 + 300);
  wait_grants(flow, 12, 20000);
  settle(flow);
  check_evict(flow, 3'd3, saved);
  check(u_dut.u_state.state_q[flow] == RunIdle, "evicted idle flow stays idle");

  // No grant for the evicted slot, even with attention and a count ahead.
  begin
    pub_t item;
    int unsigned count_before;
    count_before = grants_of[flow].size();
    item = '0;
    item.slot = slot_t'(flow);
    item.dc_we = 1'b1;
    item.dc = saved.head.count + 32'd8192;
    item.wake = 4'b1111;
    pub_queue[1].push_back(item);
    drain_publishers();
    tick(2000);
    check(grants_of[flow].size() == count_before && u_dut.u_state.state_q[flow] == RunIdle,
          "no grant for an evicted slot");
  end

  // Install then evict returns the record's grant-lane bits exactly, whatever the other bits.
  made = '0;
  for (int unsigned w = 0; w < RecordBits / 32; w++) made[w*32+:32] = $urandom;
  made.body.pace.live = 1'b1;
  made.body.pace.flow = 16'(flow);
  made.body.pace.gen = model.flows[flow].gen;
  made.body.pace.profile = 4'd4;
  made.body.pace.class_id = 3'd6;
  made.body.pace.npaths = PATH_EN ? 4'd4 : 4'd1;
  made.body.pace.last_budget = 20'd4096;
  made.head.gen = made.body.pace.gen;
  made.head.granted = made.body.pace.granted;
  made.head.count = made.body.pace.granted;
  model.flows[flow].class_id = 3'd6;
  model.flows[flow].npaths = 32'(made.body.pace.npaths);
  restore_reference(flow, made, made.head.count);
  spill_install(flow, made);
  tick(200);
  check(u_dut.u_state.state_q[flow] == RunIdle, "installed flow without backlog is idle");
  check_evict(flow, 3'd4, got);
  check(got == grant_lane_bits(made), $sformatf(
        "install then evict round-trips\n got  %h\n want %h", got, grant_lane_bits(made)));

  // The saved record goes back with a held count five quanta ahead. Only the install's own
  // attention wakes the flow.
  model.flows[flow].class_id = saved.body.pace.class_id;
  model.flows[flow].npaths = 32'(saved.body.pace.npaths);
  held = saved.head.count + 5 * 4096;
  restore_reference(flow, saved, held);
  begin
    int unsigned count_before;
    count_before = grants_of[flow].size();
    spill_install(flow, saved);
    wait_grants(flow, count_before + 5, 20000);
    settle(flow);
    check(grants_of[flow].size() == count_before + 5, "installed flow sends its held backlog");
  end
  check_evict(flow, 3'd5, got);
  restore_reference(flow, got, got.head.count);
  spill_install(flow, got);
  tick(100);

  // A flow that waits in the wheel is evicted. Its node is freed when it pops, without a grant.
  slow = 15;
  command(CmdCreate, slow, 1, 3, 1);
  doorbell(slow, 1 << 20);
  wait_grants(slow, 1, 1000);
  tick(50);
  check(u_dut.u_state.state_q[slow] == RunScheduled, "1 Gb/s flow waits in the wheel");
  evict_ready_percent = 30;
  check_evict(slow, 3'd6, saved);
  evict_ready_percent = 100;
  begin
    int unsigned count_before;
    count_before = grants_of[slow].size();
    wait_state(slow, RunIdle, 40000);
    tick(100);
    check(grants_of[slow].size() == count_before, "no grant from the evicted flow's node");
    install_percent = 40;
    restore_reference(slow, saved, saved.head.count);
    spill_install(slow, saved);
    wait_grants(slow, count_before + 2, 40000);
    install_percent = 100;
  end
  $display("spill: %0d records evicted", evict_seen);
endtask

// ATTENTION STORMS
// Worst spacing of one flow's grants that were taken between two cycles.
function automatic longint unsigned worst_spacing(int unsigned flow, longint unsigned start,
                                                  longint unsigned stop);
  longint unsigned last;
  longint unsigned worst;
  last  = start;
  worst = 0;
  foreach (grants_of[flow][i]) begin
    if (grants_of[flow][i].cycle > start && grants_of[flow][i].cycle <= stop) begin
      if (grants_of[flow][i].cycle - last > worst) worst = grants_of[flow][i].cycle - last;
      last = grants_of[flow][i].cycle;
    end
  end
  if (stop - last > worst) worst = stop - last;
  return worst;
endfunction

// Four flows at 100 Gb/s must keep their grant spacing within 32 cycles of budget x gap
// while attention is written for other flows: a doorbell and then a publish in the retire
// cycle of every op of two busy flows, and then gap falls in every cycle for eight flows that
// wait in the wheel.
task automatic scenario_storm();
  int unsigned     storm_slack = 32;
  int unsigned     storm_cycles = 6000;
  int unsigned     steady[4] = '{1, 2, 3, 4};
  int unsigned     busy[2] = '{10, 11};
  int unsigned     waiting[8] = '{20, 21, 22, 23, 24, 25, 26, 27};
  int unsigned     spacing;
  int unsigned     gap_high[8];
  int unsigned     ops_before;
  int unsigned     sets_before;
  longint unsigned start;
  string           phase[3] = '{"retire doorbells", "retire publishes", "gap falls"};

  set_profile(0, rate_profile(Rate100G, 12, 256));
  set_profile(1, rate_profile(Rate800G, 8, 256));
  set_profile(2, rate_profile(Rate10G, 12, 256));
  foreach (steady[i]) begin
    command(CmdCreate, steady[i], 1, 0, i + 1);
    doorbell(steady[i], 1 << 24);
  end
  foreach (busy[i]) begin
    command(CmdCreate, busy[i], 1, 1, 0);
    doorbell(busy[i], 1 << 24);
  end
  foreach (waiting[i]) begin
    command(CmdCreate, waiting[i], 1, 2, 5);
    doorbell(waiting[i], 1 << 24);
    gap_high[i] = model.flows[waiting[i]].gap;
  end
  drain_publishers();
  spacing = int'((64'(4096) * 64'(model.flows[steady[0]].gap)) >> 24);
  tick(2000);

  for (int ph = 0; ph < 3; ph++) begin
    start = cycle;
    ops_before = owner_ops;
    sets_before = storm_sets;
    if (ph < 2) begin
      foreach (busy[i]) storm_flows.push_back(busy[i]);
      storm_port = (ph == 0) ? 1 : 0;
      tick(storm_cycles);
      storm_port = -1;
      storm_flows.delete();
      $display("storm of %s: %0d retire-cycle writes set attention", phase[ph],
               storm_sets - sets_before);
      check(storm_sets - sets_before > storm_cycles / 20, "the storm sets attention at retire");
    end else begin
      for (int n = 0; n < int'(storm_cycles); n++) begin
        int unsigned k;
        k = (n / 2) % 8;
        publish_gap(waiting[k], (n % 2 == 0) ? gap_high[k] : gap_high[k] / 2);
        tick();
      end
    end
    $display("storm of %s: %0d attention ops on scheduled flows", phase[ph], owner_ops - ops_before);
    foreach (steady[i]) begin
      longint unsigned worst;
      worst = worst_spacing(steady[i], start, cycle);
      $display("storm of %s: flow %0d worst grant spacing %0d cycles, budget x gap %0d",
               phase[ph], steady[i], worst, spacing);
      check(worst <= 64'(spacing + storm_slack), $sformatf(
            "storm of %s: flow %0d went %0d cycles without a grant", phase[ph], steady[i], worst));
    end
    drain_publishers();
    tick(500);
  end
  $display("storm: %0d grants, %0d reschedules, %0d refused", grant_total, reschedules, refused);
  $display("storm: longest class-choice hold %0d cycles", hold_longest);
  check(hold_longest <= 12, "class choice held at most 12 cycles at a time");
endtask

// PUBLISHES LATE IN A DECISION
// A probe request and a gap fall, each written in one of S2 to S5 of the decision that sends a
// 1 Gb/s flow about 12,600 cycles into the wheel. Both must reach the flow long before that.
task automatic scenario_late();
  logic [MaxPaths-1:0][WeightWidth-1:0] weight;
  int unsigned npaths;
  int unsigned probe_path;

  npaths = (Paths < 4) ? Paths : 4;
  probe_path = npaths - 1;
  weight = '0;
  set_profile(3, rate_profile(Rate1G, 12, 256));
  for (int st = 2; st <= 5; st++) begin
    int unsigned     flow;
    int unsigned     seen;
    int unsigned     gap_fast;
    longint unsigned n;
    longint unsigned expected;
    grant_rec_t      list[$];

    // probe request
    flow = 40 + st;
    ref_create(flow, npaths, 3, weight);
    if (PATH_EN) path_ref[flow].eligible[probe_path] = 1'b0;
    publish_ref(flow, 4'b0000);
    seen = probe_total(flow);
    path_ref[flow].probing[probe_path] = 1'b1;
    path_ref[flow].probe_seq[probe_path] = 2'd1;
    late_item = ref_item(flow, 4'b1111);
    late_slot = slot_t'(flow);
    late_stage = st;
    doorbell(flow, 8 * 4096);
    wait_grants(flow, 1, 2000);
    check(late_stage == 0, $sformatf("probe request written in S%0d", st));
    n = 0;
    while (probe_total(flow) == seen && n < 400) begin
      tick();
      n++;
    end
    if (PATH_EN) begin
      $display("late: probe request in S%0d, probe grant %0d cycles after that op's retire", st,
               cycle - late_retire);
      check(probe_total(flow) == seen + 1 && cycle - late_retire <= ((st < 5) ? 24 : 64),
            $sformatf("probe request written in S%0d reaches the flow in the wheel", st));
    end else begin
      check(probe_total(flow) == 0, "no probe grant without the path unit");
    end
    tick(200);
    check(grants_of[flow].size() == 1, $sformatf(
          "probe request in S%0d leaves the next data grant at its due", st));

    // gap fall to an eighth
    flow = 50 + st;
    ref_create(flow, npaths, 3, weight);
    publish_ref(flow, 4'b0000);
    gap_fast = model.flows[flow].gap / 8;
    model.flows[flow].gap = gap_fast;
    late_item = '0;
    late_item.slot = slot_t'(flow);
    late_item.pf_we = 1'b1;
    late_item.pf = model.flow_params(model.flows[flow]);
    for (int unsigned p = 0; p < Paths; p++) begin
      late_item.pf.score[p] = path_ref[flow].score[p];
    end
    late_item.wake = 4'b1110;
    late_slot = slot_t'(flow);
    late_stage = st;
    doorbell(flow, 8 * 4096);
    wait_grants(flow, 1, 2000);
    check(late_stage == 0, $sformatf("gap fall written in S%0d", st));
    void'(flow_grants(flow, list));
    expected = list[0].cycle + ((64'(4096) * 64'(gap_fast)) >> 24);
    wait_grants(flow, 2, 20000);
    void'(flow_grants(flow, list));
    $display("late: gap fall in S%0d, second grant %0d cycles after the first, expected about %0d",
             st, list[1].cycle - list[0].cycle, expected - list[0].cycle);
    check(list[1].cycle + 2 >= expected && list[1].cycle <= expected + 24,
          $sformatf("gap fall written in S%0d moves the due", st));
  end
endtask

// KEPT RESCHEDULES
// A kept reschedule is retried RetryCycles after the last refusal, and once the wheel takes it
// the flow pops at once and is granted within the data-grant bound.
localparam longint unsigned RetryCycles = 256;
localparam longint unsigned KeptGrantBound = RetryCycles + 64;

// Waits for the flow's next grant and checks it against the last refusal and the cycle the
// wheel stopped refusing.
task automatic kept_first_grant(string what, int unsigned flow, int unsigned count_before,
                                longint unsigned open_cycle, longint unsigned old_due);
  longint unsigned last_refusal;
  longint unsigned took;
  wait_grants(flow, count_before + 1, 4 * KeptGrantBound);
  if (grants_of[flow].size() <= count_before) begin
    $display("%s: flow %0d state %s, attention %0d, kept %0d, node %0d, backlog %0d, refusals %0d, last at %0d, now %0d",
             what, flow, u_dut.u_state.state_q[flow].name(), u_dut.u_state.attn_q[flow],
             u_dut.u_state.kept_q[flow], current_node[flow], model.backlog(flow),
             refusal_cycles.size(), refusal_cycles[$], cycle);
    return;
  end
  last_refusal = refusal_cycles[$];
  took = grants_of[flow][count_before].cycle - last_refusal;
  $display("%s: first grant %0d cycles after the last refusal, %0d after the wheel had room, old due %0d cycles later",
           what, took, grants_of[flow][count_before].cycle - open_cycle,
           old_due - grants_of[flow][count_before].cycle);
  check(took <= KeptGrantBound, $sformatf("%s: first grant %0d cycles after the last refusal",
                                          what, took));
endtask

// Refusals go on for a while, each retry RetryCycles to RetryCycles + 64 after the last.
task automatic kept_retries(string what, int unsigned cycles);
  int unsigned first;
  first = refusal_cycles.size();
  tick(cycles);
  check(refusal_cycles.size() >= first + cycles / int'(KeptGrantBound), $sformatf(
        "%s: %0d retries refused in %0d cycles", what, refusal_cycles.size() - first, cycles));
  for (int unsigned i = first + 1; i < refusal_cycles.size(); i++) begin
    longint unsigned gap;
    gap = refusal_cycles[i] - refusal_cycles[i-1];
    check(gap >= RetryCycles && gap <= KeptGrantBound, $sformatf(
          "%s: retry %0d cycles after the refusal before it", what, gap));
  end
endtask

// The due of the slot's valid node in the wheel contract model.
function automatic longint unsigned node_due(int unsigned slot);
  foreach (waiting[i]) begin
    if (waiting[i].slot == slot && current_node[slot] == int'(waiting[i].id)) begin
      return cycle + longint'($signed(waiting[i].due - now));
    end
  end
  return 0;
endfunction

task automatic scenario_refused();
  spill_record_t saved;
  int unsigned flow;
  int unsigned count_before;
  longint unsigned old_due;
  longint unsigned open_cycle;
  set_profile(3, rate_profile(Rate1G, 16, 256));
  set_profile(4, rate_profile(Rate800G, 12, 256));

  // A slow flow with backlog waits in the wheel, far ahead, and is evicted.
  flow = 15;
  command(CmdCreate, flow, 1, 3, 1);
  doorbell(flow, 1 << 20);
  wait_grants(flow, 1, 2000);
  tick(50);
  check(u_dut.u_state.state_q[flow] == RunScheduled, "1 Gb/s flow waits in the wheel");
  old_due = node_due(flow);
  check(old_due > cycle + 50000, $sformatf("its node is due %0d cycles ahead", old_due - cycle));
  check_evict(flow, 3'd2, saved);

  // The flow installed has its own due now, and the install finds the slot scheduled and the
  // pool full. Its reschedule is kept.
  saved.body.pace.vtime = {now, 24'(0)};
  saved.body.pace.last_start = {now, 24'(0)};
  refuse_percent = 100;
  count_before = grants_of[flow].size();
  restore_reference(flow, saved, saved.head.count + 8 * 4096);
  spill_install(flow, saved);
  kept_retries("install", 3000);
  check(grants_of[flow].size() == count_before, "no grant while the pool stays full");
  refuse_percent = 0;
  open_cycle = cycle;
  kept_first_grant("install", flow, count_before, open_cycle, old_due);

  // A create on a slot that still holds the destroyed flow's node.
  flow = 16;
  command(CmdCreate, flow, 1, 3, 2);
  doorbell(flow, 1 << 20);
  wait_grants(flow, 1, 2000);
  tick(50);
  old_due = node_due(flow);
  check(u_dut.u_state.state_q[flow] == RunScheduled && old_due > cycle + 50000,
        "second slow flow waits in the wheel");
  command(CmdDestroy, flow, 1, 0, 0);
  refuse_percent = 100;
  command(CmdCreate, flow, 2, 4, 5);
  count_before = grants_of[flow].size();
  doorbell(flow, 16 * 4096);
  kept_retries("create", 2000);
  check(grants_of[flow].size() == count_before, "no grant for the new flow while the pool is full");
  refuse_percent = 0;
  open_cycle = cycle;
  kept_first_grant("create", flow, count_before, open_cycle, old_due);
  wait_grants(flow, count_before + 16, 20000);

  // Several kept reschedules at once are retried one at a time in slot order.
  for (int unsigned f = 40; f < 44; f++) begin
    command(CmdCreate, f, 1, 3, f % 8);
    doorbell(f, 1 << 20);
  end
  for (int unsigned f = 40; f < 44; f++) wait_grants(f, 1, 4000);
  tick(50);
  for (int unsigned f = 40; f < 44; f++) command(CmdDestroy, f, 1, 0, 0);
  refuse_percent = 100;
  for (int unsigned f = 40; f < 44; f++) begin
    command(CmdCreate, f, 2, 4, f % 8);
    doorbell(f, 4 * 4096);
  end
  tick(1000);
  for (int unsigned f = 40; f < 44; f++) begin
    check(grants_of[f].size() == 1 && u_dut.u_state.kept_q[f], $sformatf(
          "flow %0d: kept, no grant while the pool is full", f));
  end
  refuse_percent = 0;
  open_cycle = cycle;
  for (int unsigned f = 40; f < 44; f++) wait_grants(f, 2, 4 * KeptGrantBound);
  $display("refused: %0d reschedules, %0d refused, %0d cycles for four kept creates", reschedules,
           refused, cycle - open_cycle);
  check(cycle - open_cycle <= 4 * KeptGrantBound, "four kept creates granted in turn");
endtask

// REFUSALS OF FRESH RESCHEDULES
// A create is refused and kept, then gap falls of 16 flows in the wheel come every 200 cycles,
// faster than RetryCycles. While a reschedule is kept the fresh ones never reach the wheel and
// are kept at once, and the 17 kept slots are retried in turn. Retries come within
// RetryStreamBound of the refusal before, the 438 cycles of "Refused reschedules". Each kept
// slot is retried within KeptSlots retries and KeptSlots x RetryStreamBound cycles of its keep. Once the wheel takes
// reschedules, the first retry is taken within 331 cycles of the last refusal and each later
// one within 75 of the take before.
localparam longint unsigned RetryStreamBound = 331 + 87 + 20;
localparam longint unsigned KeptSlots = 17;
localparam longint unsigned KeptTakenBound = 331 + (KeptSlots - 1) * 75;

task automatic scenario_refused_stream();
  int unsigned flow;
  int unsigned count_before;
  int unsigned first;
  int unsigned first_keep;
  int unsigned first_handover;
  int unsigned fresh_before;
  int unsigned kept_count;
  int unsigned slots[$];
  longint unsigned old_due;
  longint unsigned create_refusal;
  longint unsigned last_refusal;
  longint unsigned took;
  longint unsigned worst_wait;
  int unsigned worst_retries;
  set_profile(3, rate_profile(Rate1G, 16, 256));
  set_profile(4, rate_profile(Rate800G, 12, 256));

  // Slow flows wait in the wheel far ahead, one of them to be destroyed and created again.
  flow = 16;
  command(CmdCreate, flow, 1, 3, 1);
  doorbell(flow, 1 << 20);
  for (int unsigned f = 100; f < 116; f++) begin
    command(CmdCreate, f, 1, 3, f % 8);
    doorbell(f, 1 << 20);
  end
  wait_grants(flow, 1, 2000);
  for (int unsigned f = 100; f < 116; f++) wait_grants(f, 1, 4000);
  tick(50);
  old_due = node_due(flow);
  check(u_dut.u_state.state_q[flow] == RunScheduled && old_due > cycle + 50000,
        "slow flow waits in the wheel");
  for (int unsigned f = 100; f < 116; f++) begin
    check(u_dut.u_state.state_q[f] == RunScheduled, $sformatf("flow %0d waits in the wheel", f));
  end
  command(CmdDestroy, flow, 1, 0, 0);

  // The create's reschedule is refused and kept, then a gap fall every 200 cycles.
  refuse_percent = 100;
  first = refusal_cycles.size();
  first_keep = keep_cycles.size();
  first_handover = handover_cycles.size();
  fresh_before = fresh_while_kept;
  command(CmdCreate, flow, 2, 4, 5);
  count_before = grants_of[flow].size();
  doorbell(flow, 16 * 4096);
  while (refusal_cycles.size() == first) tick();
  create_refusal = refusal_cycles[first];
  check(refusal_slots[first] == flow && u_dut.u_state.kept_q[flow], "the create is kept");
  for (int unsigned f = 100; f < 116; f++) begin
    publish_gap(f, model.flows[f].gap / 8);
    tick(200);
  end
  tick(int'(KeptSlots * RetryStreamBound));

  // Every slot kept, and no fresh reschedule handed to the wheel meanwhile
  for (int unsigned i = first_keep; i < keep_cycles.size(); i++) begin
    if (!(keep_slots[i] inside {slots})) slots.push_back(keep_slots[i]);
  end
  check(64'(slots.size()) == KeptSlots, $sformatf("%0d slots kept, expected %0d", slots.size(),
                                             KeptSlots));
  for (int unsigned f = 100; f < 116; f++) begin
    check(f inside {slots}, $sformatf("gap fall of flow %0d kept", f));
  end
  check(fresh_while_kept == fresh_before, $sformatf(
        "%0d fresh reschedules handed to the wheel while others were kept",
        fresh_while_kept - fresh_before));

  // Every retry against the refusal before it
  for (int unsigned i = first + 1; i < refusal_cycles.size(); i++) begin
    check(refusal_retried[i], $sformatf("refusal at %0d of slot %0d, not a retry",
                                        refusal_cycles[i] - create_refusal, refusal_slots[i]));
    check(refusal_cycles[i] - refusal_cycles[i-1] <= RetryStreamBound, $sformatf(
          "retry of slot %0d %0d cycles after the refusal before it", refusal_slots[i],
          refusal_cycles[i] - refusal_cycles[i-1]));
  end

  // Every kept slot retried within KeptSlots retries of its keep
  worst_wait = 0;
  worst_retries = 0;
  for (int unsigned i = first_keep; i < keep_cycles.size(); i++) begin
    int unsigned retries;
    bit found;
    retries = 0;
    found = 1'b0;
    for (int unsigned h = first_handover; h < handover_cycles.size() && !found; h++) begin
      if (handover_cycles[h] <= keep_cycles[i]) continue;
      if (handover_slots[h] == keep_slots[i]) begin
        found = 1'b1;
        if (handover_cycles[h] - keep_cycles[i] > worst_wait) begin
          worst_wait = handover_cycles[h] - keep_cycles[i];
        end
        check(handover_cycles[h] - keep_cycles[i] <= KeptSlots * RetryStreamBound, $sformatf(
              "slot %0d kept at %0d, retried %0d cycles later", keep_slots[i],
              keep_cycles[i] - create_refusal, handover_cycles[h] - keep_cycles[i]));
      end else if (handover_retry[h]) begin
        retries++;
      end
    end
    if (retries > worst_retries) worst_retries = retries;
    check(found, $sformatf("slot %0d kept at %0d, not retried in %0d cycles", keep_slots[i],
                           keep_cycles[i] - create_refusal, cycle - keep_cycles[i]));
    check(64'(retries) < KeptSlots, $sformatf("slot %0d kept at %0d, %0d other retries first",
                                         keep_slots[i], keep_cycles[i] - create_refusal,
                                         retries));
  end
  for (int unsigned i = first; i < refusal_cycles.size(); i++) begin
    $display("refused_stream: refusal at %0d of slot %0d%s", refusal_cycles[i] - create_refusal,
             refusal_slots[i], refusal_retried[i] ? ", a retry" : "");
  end
  $display("refused_stream: %0d slots kept, %0d refusals, longest wait for a retry %0d cycles (bound %0d), at most %0d other retries first",
           slots.size(), refusal_cycles.size() - first, worst_wait,
           KeptSlots * RetryStreamBound, worst_retries);
  check(grants_of[flow].size() == count_before, "no grant while the pool stays full");

  // Once the wheel takes reschedules, the kept ones are taken in turn.
  refuse_percent = 0;
  last_refusal = refusal_cycles[$];
  wait_grants(flow, count_before + 1, 8 * KeptGrantBound);
  while (u_dut.u_state.kept_q != '0 && cycle < last_refusal + 2 * KeptTakenBound) tick();
  kept_count = 0;
  foreach (slots[i]) kept_count += u_dut.u_state.kept_q[slots[i]];
  $display("refused_stream: kept reschedules all taken %0d cycles after the last refusal (bound %0d), %0d still kept",
           cycle - last_refusal, KeptTakenBound, kept_count);
  check(kept_count == 0 && cycle - last_refusal <= KeptTakenBound, $sformatf(
        "kept reschedules taken %0d cycles after the last refusal, %0d still kept",
        cycle - last_refusal, kept_count));
  check(grants_of[flow].size() > count_before, "the kept create is granted");
  if (grants_of[flow].size() > count_before) begin
    took = grants_of[flow][count_before].cycle - last_refusal;
    $display("refused_stream: first grant %0d cycles after the last refusal", took);
    check(took <= KeptTakenBound + 27, $sformatf("first grant %0d cycles after the last refusal",
                                                 took));
  end
endtask

// RETRIES UNDER A POP EVERY CLOCK
// Sixteen 800 Gb/s flows with a 256-byte quantum are due in every cycle, more than the lane's
// round trip needs, so the wheel pops every clock while a kept create is retried. With no other attention bit and no owner op, each
// retry is answered within RetryBusyBound cycles of the refusal before it, and once the wheel
// takes reschedules the next retry is taken within that bound of the last refusal. Then, with
// no flow due, a probe request of a flow in the wheel is refused and kept, and its probe grant
// follows the wheel's take of the retry within KeptProbeBound cycles.
localparam longint unsigned RetryBusyBound = 331;
localparam longint unsigned KeptProbeBound = 19;

task automatic scenario_refused_busy();
  logic [MaxPaths-1:0][WeightWidth-1:0] weight;
  int unsigned busy[16];
  int unsigned flow;
  int unsigned probe_flow;
  int unsigned first;
  int unsigned first_handover;
  int unsigned count_before;
  int unsigned pops;
  int unsigned seen;
  int unsigned window;
  longint unsigned last_refusal;
  longint unsigned worst;
  longint unsigned taken;
  longint unsigned probe_cycle;
  set_profile(3, rate_profile(Rate1G, 16, 256));
  set_profile(4, rate_profile(Rate800G, 12, 256));
  set_profile(5, rate_profile(Rate800G, 8, 256));
  foreach (busy[i]) busy[i] = 60 + i;

  // A slow flow waits in the wheel far ahead, to be destroyed and created again.
  flow = 16;
  command(CmdCreate, flow, 1, 3, 1);
  doorbell(flow, 1 << 20);
  wait_grants(flow, 1, 2000);
  tick(50);
  check(u_dut.u_state.state_q[flow] == RunScheduled && node_due(flow) > cycle + 50000,
        "slow flow waits in the wheel");
  foreach (busy[i]) begin
    command(CmdCreate, busy[i], 1, 5, i % 8);
    doorbell(busy[i], 1 << 30);
  end
  foreach (busy[i]) wait_grants(busy[i], 1, 2000);
  tick(200);
  command(CmdDestroy, flow, 1, 0, 0);

  // The create is refused and kept, and retried while the busy flows pop every clock.
  refuse_percent = 100;
  first = refusal_cycles.size();
  command(CmdCreate, flow, 2, 4, 5);
  count_before = grants_of[flow].size();
  doorbell(flow, 16 * 4096);
  while (refusal_cycles.size() == first) tick();
  check(refusal_slots[first] == flow, "the create is refused");
  pops = 0;
  window = 3000;
  for (int unsigned n = 0; n < window; n++) begin
    pops += int'(pop_req);
    tick();
  end
  worst = 0;
  for (int unsigned i = first + 1; i < refusal_cycles.size(); i++) begin
    if (refusal_cycles[i] - refusal_cycles[i-1] > worst) begin
      worst = refusal_cycles[i] - refusal_cycles[i-1];
    end
    check(refusal_slots[i] == flow && refusal_cycles[i] - refusal_cycles[i-1] <= RetryBusyBound,
          $sformatf("retry of slot %0d %0d cycles after the refusal before it", refusal_slots[i],
                    refusal_cycles[i] - refusal_cycles[i-1]));
  end
  $display("refused_busy: %0d retries in %0d cycles, pops in %0d of them, longest refusal to refusal %0d cycles (bound %0d)",
           refusal_cycles.size() - first - 1, window, pops, worst, RetryBusyBound);
  check(refusal_cycles.size() - first >= 9, "the create is retried while the pool stays full");
  check(pops * 100 >= window * 95, $sformatf("pops in %0d of %0d cycles", pops, window));
  check(grants_of[flow].size() == count_before, "no grant while the pool stays full");

  // The wheel takes reschedules again.
  refuse_percent = 0;
  last_refusal = refusal_cycles[$];
  first_handover = handover_cycles.size();
  while (u_dut.u_state.kept_q[flow] && cycle < last_refusal + 4 * RetryBusyBound) tick();
  taken = 0;
  for (int unsigned h = first_handover; h < handover_cycles.size(); h++) begin
    if (handover_slots[h] == flow && handover_cycles[h] > last_refusal && taken == 0) begin
      taken = handover_cycles[h];
    end
  end
  $display("refused_busy: retry taken %0d cycles after the last refusal (bound %0d)",
           taken - last_refusal, RetryBusyBound);
  check(!u_dut.u_state.kept_q[flow] && taken != 0 && taken - last_refusal <= RetryBusyBound,
        $sformatf("retry taken %0d cycles after the last refusal", taken - last_refusal));
  wait_grants(flow, count_before + 1, 4000);
  foreach (busy[i]) command(CmdDestroy, busy[i], 1, 0, 0);
  command(CmdDestroy, flow, 2, 0, 0);
  tick(3000);

  // A probe request of a flow far ahead in the wheel, refused and kept, no flow due
  weight = '0;
  probe_flow = 33;
  ref_create(probe_flow, 1, 3, weight);
  publish_ref(probe_flow, 4'b0000);
  doorbell(probe_flow, 64 * 4096);
  wait_grants(probe_flow, 1, 2000);
  tick(100);
  check(u_dut.u_state.state_q[probe_flow] == RunScheduled && node_due(probe_flow) > cycle + 50000,
        "probing flow waits in the wheel");
  refuse_percent = 100;
  first = refusal_cycles.size();
  seen = probe_total(probe_flow);
  path_ref[probe_flow].probing[0] = 1'b1;
  path_ref[probe_flow].probe_seq[0] = path_ref[probe_flow].probe_seq[0] + 1'b1;
  pub_queue[0].push_back(ref_item(probe_flow, 4'b1111));
  tick(1000);
  check(refusal_cycles.size() > first && refusal_slots[first] == probe_flow,
        "the touch for the probe request is refused");
  check(u_dut.u_state.kept_q[probe_flow] && probe_total(probe_flow) == seen,
        "kept, no probe grant while the pool is full");
  refuse_percent = 0;
  first_handover = handover_cycles.size();
  probe_cycle = 0;
  while (probe_total(probe_flow) == seen && cycle < refusal_cycles[$] + 4 * RetryBusyBound) tick();
  probe_cycle = cycle;
  taken = 0;
  for (int unsigned h = first_handover; h < handover_cycles.size(); h++) begin
    if (handover_slots[h] == probe_flow && taken == 0) taken = handover_cycles[h];
  end
  check(probe_total(probe_flow) == seen + 1 && taken != 0, "probe grant after the retry");
  if (taken != 0) begin
    $display("refused_busy: probe grant %0d cycles after the wheel took the retry (bound %0d), %0d after the last refusal",
             probe_cycle - taken, KeptProbeBound, probe_cycle - refusal_cycles[$]);
    check(probe_cycle - taken <= KeptProbeBound, $sformatf(
          "probe grant %0d cycles after the wheel took the retry", probe_cycle - taken));
  end
  path_ref[probe_flow].probing[0] = 1'b0;
  pub_queue[0].push_back(ref_item(probe_flow, 4'b0000));
  tick(200);
  command(CmdDestroy, probe_flow, 1, 0, 0);
  path_ref[probe_flow].on = 1'b0;
endtask

// RETRY AHEAD OF THE SCAN
// Slot 100 holds the only kept reschedule. During its retry wait the server serves a touch of
// slot 200, and then the bits of the scheduled slots from 201 round to 99 are set, each a
// touch that moves nothing. Every retry of slot 100 still reaches the wheel within
// RetryAheadBound of the refusal before it: 331 cycles, 87 for an attention op in progress as
// the wait ends and 20 for an owner op that goes first.
localparam longint unsigned RetryAheadBound = 331 + 87 + 20;

// Publish with no table write, which sets attention of a scheduled flow only.
task automatic attention_only(int unsigned flow);
  pub_t item;
  item = '0;
  item.slot = slot_t'(flow);
  item.wake = 4'b0010;
  pub_queue[0].push_back(item);
endtask

task automatic scenario_refused_scan();
  int unsigned flow;
  int unsigned first;
  int unsigned count_before;
  int unsigned touches_before;
  int unsigned ahead[$];
  longint unsigned old_due;
  longint unsigned refusal;
  longint unsigned worst;
  set_profile(3, rate_profile(Rate1G, 16, 256));
  set_profile(4, rate_profile(Rate800G, 12, 256));
  flow = 100;
  for (int unsigned f = 201; f < FLOWS; f++) ahead.push_back(f);
  for (int unsigned f = 0; f < flow; f++) ahead.push_back(f);

  // Slow flows wait in the wheel far ahead.
  command(CmdCreate, flow, 1, 3, 1);
  doorbell(flow, 1 << 20);
  command(CmdCreate, 200, 1, 3, 2);
  doorbell(200, 1 << 20);
  foreach (ahead[i]) begin
    command(CmdCreate, ahead[i], 1, 3, ahead[i] % 8);
    doorbell(ahead[i], 1 << 20);
  end
  wait_grants(flow, 1, 4000);
  wait_grants(200, 1, 4000);
  foreach (ahead[i]) wait_grants(ahead[i], 1, 4000);
  tick(50);
  check(u_dut.u_state.state_q[flow] == RunScheduled && node_due(flow) > cycle + 50000,
        "slow flow waits in the wheel");
  foreach (ahead[i]) begin
    check(u_dut.u_state.state_q[ahead[i]] == RunScheduled && node_due(ahead[i]) > cycle + 50000,
          $sformatf("flow %0d waits in the wheel", ahead[i]));
  end
  old_due = node_due(flow);
  command(CmdDestroy, flow, 1, 0, 0);

  // The create is refused and kept. The server moves on to 201, and every slot between it and
  // the kept one wants a touch before the wait is over.
  refuse_percent = 100;
  first = refusal_cycles.size();
  command(CmdCreate, flow, 2, 4, 5);
  count_before = grants_of[flow].size();
  doorbell(flow, 16 * 4096);
  while (refusal_cycles.size() == first) tick();
  refusal = refusal_cycles[first];
  check(refusal_slots[first] == flow && u_dut.u_state.kept_q[flow], "the create is kept");
  touches_before = owner_ops;
  tick(20);
  attention_only(200);
  tick(40);
  foreach (ahead[i]) attention_only(ahead[i]);
  tick(int'(8 * RetryAheadBound));

  worst = 0;
  for (int unsigned i = first + 1; i < refusal_cycles.size(); i++) begin
    if (refusal_cycles[i] - refusal_cycles[i-1] > worst) begin
      worst = refusal_cycles[i] - refusal_cycles[i-1];
    end
    check(refusal_slots[i] == flow && refusal_cycles[i] - refusal_cycles[i-1] <= RetryAheadBound,
          $sformatf("retry of slot %0d %0d cycles after the refusal before it", refusal_slots[i],
                    refusal_cycles[i] - refusal_cycles[i-1]));
  end
  $display("refused_scan: %0d touches of other slots, %0d retries, longest refusal to refusal %0d cycles (bound %0d), first retry %0d cycles after the refusal",
           owner_ops - touches_before - (refusal_cycles.size() - first - 1),
           refusal_cycles.size() - first - 1, worst, RetryAheadBound,
           (refusal_cycles.size() > first + 1) ? refusal_cycles[first+1] - refusal : 0);
  check(refusal_cycles.size() - first >= 4, "the create is retried while the pool stays full");
  check(owner_ops - touches_before >= 32'(ahead.size()), $sformatf(
        "%0d touches, expected at least %0d", owner_ops - touches_before, ahead.size()));
  check(grants_of[flow].size() == count_before, "no grant while the pool stays full");

  refuse_percent = 0;
  kept_first_grant("refused_scan", flow, count_before, cycle, old_due);
endtask

// KEPT RESCHEDULES UNDER A STEADY LOAD OF MOVES
// Sixteen busy flows make the wheel pop every clock, and 32 slow flows in the wheel get a gap
// fall each, one every 100 cycles, and each a touch that moves a node. The first is refused and
// kept, and the wheel takes every reschedule after it. Fresh reschedules are kept only until
// the wheel takes a retry, within 438 cycles of the refusal, so at most five are kept behind
// the refused one, and each later retry is taken within 95 cycles of the take before. The kept
// set is therefore empty within LoadDrainBound of the refusal and stays empty while the moves
// go on. The moves come in bit-reversed slot order, so that each falls between slots moved
// before it and the scan meets fresh bits between kept ones.
localparam longint unsigned LoadDrainBound = 438 + 5 * 95;
localparam int unsigned LoadMovers = 32;

task automatic scenario_refused_load();
  int unsigned busy[16];
  int unsigned movers[LoadMovers];
  longint unsigned published[LoadMovers];
  longint unsigned latency;
  longint unsigned worst;
  int unsigned interval;
  int unsigned first;
  int unsigned first_handover;
  int unsigned kept_now;
  int unsigned kept_most;
  int unsigned keeps_after;
  int unsigned deferred_after;
  int unsigned moved;
  longint unsigned taken;
  longint unsigned start;
  longint unsigned refusal;
  longint unsigned drained;
  set_profile(3, rate_profile(Rate1G, 16, 256));
  set_profile(5, rate_profile(Rate800G, 8, 256));
  foreach (busy[i]) busy[i] = 60 + i;
  foreach (movers[i]) movers[i] = 100 + 2 * int'({<<{5'(i)}});
  if (!$value$plusargs("move_interval=%d", interval)) interval = 100;

  // Slow flows wait in the wheel far ahead, and the busy flows are due in every cycle.
  foreach (movers[i]) begin
    command(CmdCreate, movers[i], 1, 3, i % 8);
    doorbell(movers[i], 1 << 20);
  end
  foreach (movers[i]) wait_grants(movers[i], 1, 4000);
  foreach (busy[i]) begin
    command(CmdCreate, busy[i], 1, 5, i % 8);
    doorbell(busy[i], 1 << 30);
  end
  foreach (busy[i]) wait_grants(busy[i], 1, 2000);
  tick(200);
  foreach (movers[i]) begin
    check(u_dut.u_state.state_q[movers[i]] == RunScheduled &&
          node_due(movers[i]) > cycle + 50000, $sformatf("flow %0d waits in the wheel",
                                                          movers[i]));
  end

  // The first move is refused and kept, and the wheel takes every reschedule after it.
  refuse_percent = 100;
  first = refusal_cycles.size();
  first_handover = handover_cycles.size();
  publish_gap(movers[0], model.flows[movers[0]].gap / 8);
  start = cycle;
  published[0] = cycle;
  while (refusal_cycles.size() == first && cycle - start < 2000) tick();
  check(refusal_cycles.size() > first && refusal_slots[first] == movers[0],
        "the first move is refused");
  refuse_percent = 0;
  refusal = refusal_cycles[$];

  // A move every 100 cycles, and the kept set counted in every cycle
  drained = 0;
  taken = 0;
  kept_most = 0;
  keeps_after = 0;
  deferred_after = 0;
  for (int unsigned n = 1; n < LoadMovers; n++) begin
    publish_gap(movers[n], model.flows[movers[n]].gap / 8);
    published[n] = cycle;
    for (int unsigned c = 0; c < interval; c++) begin
      tick();
      kept_now = $countones(u_dut.u_state.kept_q);
      if (kept_now > kept_most) kept_most = kept_now;
      if (kept_now == 0 && drained == 0) drained = cycle;
      if (drained != 0 && u_dut.u_retire.kept_set_o) keeps_after++;
      if (taken == 0 && u_dut.u_retire.kept_clear_o) taken = cycle;
      if (taken != 0 && cycle > taken && u_dut.u_retire.kept_set_o &&
          u_dut.u_retire.deferred_q) begin
        deferred_after++;
      end
    end
  end
  tick(int'(LoadDrainBound));
  if (drained == 0 && u_dut.u_state.kept_q == '0) drained = cycle;
  moved = 0;
  worst = 0;
  foreach (movers[i]) begin
    latency = 0;
    for (int unsigned h = first_handover; h < handover_cycles.size() && latency == 0; h++) begin
      if (handover_slots[h] == movers[i] && handover_cycles[h] > published[i]) begin
        latency = handover_cycles[h] - published[i];
      end
    end
    if (latency != 0) moved++;
    if (latency > worst) worst = latency;
  end
  $display("refused_load: worst move %0d cycles from publish to the wheel, first take %0d cycles after the refusal, %0d fresh reschedules kept after it",
           worst, (taken == 0) ? 0 : taken - refusal, deferred_after);
  $display("refused_load: %0d refusals, at most %0d slots kept, kept set empty %0d cycles after the refusal (bound %0d), %0d keeps after that, %0d moves handed to the wheel",
           refusal_cycles.size() - first, kept_most, (drained == 0) ? 0 : drained - refusal,
           LoadDrainBound, keeps_after, moved);
  check(refusal_cycles.size() - first == 1, "one refusal");
  check(drained != 0 && drained - refusal <= LoadDrainBound, $sformatf(
        "kept set empty %0d cycles after the refusal, %0d slots kept at most",
        (drained == 0) ? cycle - refusal : drained - refusal, kept_most));
  check(taken != 0 && deferred_after == 0, $sformatf(
        "%0d fresh reschedules kept after the first take", deferred_after));
  check(keeps_after == 0, $sformatf("%0d slots kept after the kept set was empty", keeps_after));
  check(moved >= LoadMovers, $sformatf("%0d of %0d moves reached the wheel", moved, LoadMovers));
endtask

// GAP WRITES AGAINST QUEUED INSERTIONS
// A 100 Gb/s flow with a 4 KB quantum waits in the wheel between grants. In each trial a gap
// fall to half moves its node to now, and its early pop goes through the insertion queue. A
// second write, 1 to 24 cycles after the first, halves or doubles the gap again, so that it
// lands in every stage of that early pop and in the cycles its insertion waits. The model wheel
// holds insertions back on 30% of cycles, so that grant insertions wait as well. Every
// insertion is checked by the late-write monitor, and some must have waited past a write.
task automatic scenario_insert_rule();
  int unsigned flow;
  int unsigned base_gap;
  int unsigned trials;
  set_profile(4, rate_profile(Rate100G, 12, 256));
  flow = 30;
  command(CmdCreate, flow, 1, 4, 2);
  base_gap = model.flows[flow].gap;
  doorbell(flow, 1 << 30);
  wait_grants(flow, 1, 2000);
  ins_ready_percent = 70;
  rule_on = 1'b1;
  for (trials = 0; trials < 240; trials++) begin
    int unsigned count;
    count = grants_of[flow].size();
    wait_grants(flow, count + 1, 4000);
    tick(10 + $urandom_range(30));
    publish_gap(flow, base_gap / 2);
    tick(1 + trials % 24);
    publish_gap(flow, (trials % 2 == 0) ? base_gap / 4 : base_gap);
    tick(60);
    publish_gap(flow, base_gap);
  end
  tick(500);
  $display("insert_rule: %0d trials, %0d insertions checked, %0d due at once, %0d waited past a write after their read and by T - 4, %0d failed, %0d unpaired",
           trials, rule_checked, rule_at_once, rule_late, rule_failed, rule_unpaired);
  check(rule_checked >= 200, $sformatf("%0d insertions checked", rule_checked));
  check(rule_late > 0, "no insertion waited past a late write");
  check(rule_unpaired == 0, $sformatf("%0d insertions not paired", rule_unpaired));
  check(rule_failed == 0, $sformatf("%0d insertions missed a write 4 or more cycles old",
                                    rule_failed));
  rule_on = 1'b0;
  ins_ready_percent = 100;
endtask

// A DRAIN OF MANY KEPT SLOTS AND A WAKE
// Forty slow flows in the wheel get a gap fall each while the wheel refuses, so all forty are
// kept. The wheel then takes every reschedule, and an idle flow gets a doorbell at the first
// take. By "Attention server" its bit, with no other bit set ahead of it, waits at most one
// retry and one attention op (95 + 87 cycles) after its first find (3), and the wake's grant
// leaves 6 cycles after the op issues, so the grant comes within DrainWakeBound of the
// doorbell. Each later kept slot is taken within 95 cycles of the take before, or 95 + 87 when
// an attention op of another slot takes its turn, so the drain ends within DrainBound of the
// first take.
localparam int unsigned DrainSlots = 40;
localparam longint unsigned DrainWakeBound = 3 + 95 + 87 + 6;
localparam longint unsigned DrainBound = 64'(DrainSlots - 1) * 95 + 87;

task automatic scenario_refused_drain();
  int unsigned movers[DrainSlots];
  int unsigned sleeper;
  int unsigned first;
  int unsigned count_before;
  longint unsigned start;
  longint unsigned taken;
  longint unsigned rung;
  longint unsigned drained;
  longint unsigned woke;
  set_profile(3, rate_profile(Rate1G, 16, 256));
  set_profile(4, rate_profile(Rate800G, 12, 256));
  foreach (movers[i]) movers[i] = 100 + i;
  sleeper = 20;

  // Slow flows wait in the wheel far ahead, and the sleeper is idle.
  foreach (movers[i]) begin
    command(CmdCreate, movers[i], 1, 3, i % 8);
    doorbell(movers[i], 1 << 20);
  end
  foreach (movers[i]) wait_grants(movers[i], 1, 4000);
  command(CmdCreate, sleeper, 1, 4, 3);
  tick(200);
  foreach (movers[i]) begin
    check(u_dut.u_state.state_q[movers[i]] == RunScheduled &&
          node_due(movers[i]) > cycle + 50000, $sformatf("flow %0d waits in the wheel",
                                                          movers[i]));
  end
  check(u_dut.u_state.state_q[sleeper] == RunIdle, "the sleeper is idle");

  // Every move is refused or kept at once.
  refuse_percent = 100;
  first = refusal_cycles.size();
  foreach (movers[i]) begin
    publish_gap(movers[i], model.flows[movers[i]].gap / 8);
    tick(4);
  end
  start = cycle;
  while ($countones(u_dut.u_state.kept_q) < DrainSlots && cycle - start < 20000) tick();
  check($countones(u_dut.u_state.kept_q) == DrainSlots, $sformatf(
        "%0d of %0d slots kept", $countones(u_dut.u_state.kept_q), DrainSlots));

  // The wheel takes every reschedule from the next retry on, and the sleeper's doorbell comes
  // at the first take.
  first = refusal_cycles.size();
  start = cycle;
  while (refusal_cycles.size() == first && cycle - start < 2000) tick();
  refuse_percent = 0;
  taken = 0;
  start = cycle;
  while (taken == 0 && cycle - start < 2000) begin
    tick();
    if (u_dut.u_retire.kept_clear_o) taken = cycle;
  end
  check(taken != 0, "a retry is taken");
  count_before = grants_of[sleeper].size();
  doorbell(sleeper, 4096);
  rung = cycle;
  drained = 0;
  woke = 0;
  start = cycle;
  while ((drained == 0 || woke == 0) && cycle - start < 2 * DrainSlots * 200) begin
    tick();
    if (drained == 0 && u_dut.u_state.kept_q == '0) drained = cycle;
    if (woke == 0 && grants_of[sleeper].size() > count_before) woke = grants_of[sleeper][count_before].cycle;
  end
  $display("refused_drain: %0d slots kept, drain %0d cycles after the first take (bound %0d), sleeper's grant %0d cycles after its doorbell (bound %0d), %0d before the drain ended",
           DrainSlots, (drained == 0) ? 0 : drained - taken, DrainBound,
           (woke == 0) ? 0 : woke - rung, DrainWakeBound,
           (woke != 0 && drained != 0) ? longint'(drained) - longint'(woke) : 0);
  check(woke != 0 && woke - rung <= DrainWakeBound, $sformatf(
        "sleeper's grant %0d cycles after its doorbell", (woke == 0) ? cycle - rung : woke - rung));
  check(drained != 0 && drained - taken <= DrainBound, $sformatf(
        "kept set empty %0d cycles after the first take", (drained == 0) ? cycle - taken : drained - taken));
endtask

// OWNER-OP CHURN
// Modifies of flows that wait in the wheel come back to back. A probe request of another flow
// in the wheel still reaches its probe grant within ChurnProbeBound cycles of its publish.
localparam longint unsigned ChurnProbeBound = 96;

task automatic scenario_churn();
  logic [MaxPaths-1:0][WeightWidth-1:0] weight;
  int unsigned flow;
  int unsigned npaths;
  int unsigned owners_before;
  longint unsigned worst;
  npaths = (Paths < 4) ? Paths : 4;
  weight = '0;
  set_profile(3, rate_profile(Rate1G, 12, 256));

  // The probing flow and four owner flows wait in the wheel, far ahead.
  flow = 32;
  ref_create(flow, npaths, 3, weight);
  publish_ref(flow, 4'b0000);
  doorbell(flow, 64 * 4096);
  for (int unsigned f = 50; f < 54; f++) begin
    command(CmdCreate, f, 1, 3, f % 8);
    doorbell(f, 64 * 4096);
  end
  wait_grants(flow, 1, 2000);
  for (int unsigned f = 50; f < 54; f++) wait_grants(f, 1, 2000);
  tick(100);
  check(u_dut.u_state.state_q[flow] == RunScheduled, "probing flow waits in the wheel");

  // Back-to-back modifies of the owner flows, with probe requests of the probing flow among
  // them.
  owners_before = owner_issues;
  for (int unsigned k = 0; k < 400; k++) begin
    command(CmdModify, 50 + k % 4, 1, 3, (k + 1) % 8, 1'b0);
  end
  tick(300);
  worst = 0;
  for (int unsigned r = 0; r < 8; r++) begin
    int unsigned p;
    int unsigned seen;
    longint unsigned start;
    p = r % npaths;
    seen = probe_total(flow);
    path_ref[flow].probing[p] = 1'b1;
    path_ref[flow].probe_seq[p] = path_ref[flow].probe_seq[p] + 1'b1;
    start = cycle;
    pub_queue[0].push_back(ref_item(flow, 4'b1111));
    while (probe_total(flow) == seen && cycle - start < 100000) tick();
    check(cmd_queue.size() > 0, "owner ops still queued at the probe grant");
    check(probe_total(flow) == seen + 1 && cycle - start <= ChurnProbeBound, $sformatf(
          "probe request %0d: probe grant %0d cycles after its publish", r, cycle - start));
    if (cycle - start > worst) worst = cycle - start;
    path_ref[flow].probing[p] = 1'b0;
    pub_queue[0].push_back(ref_item(flow, 4'b0000));
    tick(150);
  end
  $display("churn: %0d owner ops, worst probe request to probe grant %0d cycles (bound %0d)",
           owner_issues - owners_before, worst, ChurnProbeBound);
  wait_cpl();
  check(owner_issues - owners_before >= 100, "owner ops ran during the probes");
  for (int unsigned f = 50; f < 54; f++) command(CmdDestroy, f, 1, 0, 0);
  command(CmdDestroy, flow, 1, 0, 0);
  path_ref[flow].on = 1'b0;
endtask

// GRANT LATENCY BOUND
// One flow in slot 0 under the assumptions of the grant latency proofs: a single create that
// passes, the grant port ready in every cycle, and doorbells written only while the flow is
// idle, so each one wakes it. Without path health the paths are published only by the create.
task automatic scenario_bound();
  logic [MaxPaths-1:0][WeightWidth-1:0] weight;
  int unsigned gbps;
  int unsigned quantum_log2;
  int unsigned rounds;
  int unsigned total;
  logic [31:0] rate;
  if (!$value$plusargs("rate=%d", gbps)) gbps = 800;
  if (!$value$plusargs("rounds=%d", rounds)) rounds = 200;
  unique case (gbps)
    1: rate = Rate1G;
    10: rate = Rate10G;
    100: rate = Rate100G;
    400: rate = Rate400G;
    default: rate = Rate800G;
  endcase
  quantum_log2 = (gbps <= 10) ? 8 : 12;
  weight = '0;
  gnt_ready_percent = 100;
  set_profile(0, rate_profile(rate, quantum_log2, 256));
  ref_create(0, Paths, 0, weight);

  total = 0;
  for (int unsigned r = 0; r < rounds; r++) begin
    int unsigned count;
    count = $urandom_range(1, 24);
    settle(0);
    check(u_dut.u_state.state_q[0] == RunIdle, "flow idle before its doorbell");
    doorbell(0, count << quantum_log2);
    total += count;
    wait_grants(0, total, 64'(count + 4) * ((64'(model.flows[0].gap) << quantum_log2) >> 24) +
                2000);
    tick($urandom_range(0, 40));
  end
  settle(0);
  check(grants_of[0].size() == total, $sformatf("%0d of %0d grants", grants_of[0].size(),
                                                total));
  $display("bound at %0d Gb/s: %0d grants in %0d rounds, longest grant wait %0d cycles", gbps,
           total, rounds, grant_wait_max);
endtask

// With path health, each path with one probe request, and attention on a scheduled flow only from
// a probe request. In bound_probe path 0 fails while the flow streams data over both paths.
// bound_blocked changes the paths only while the flow is idle or blocked, so no grant in flight
// meets a new path view: path 0 fails and comes back, then every path is out with a probe of path
// 1 pending while the flow is blocked.
task automatic probe_request(int unsigned p);
  path_ref[0].eligible[p] = 1'b0;
  path_ref[0].probing[p] = 1'b1;
  path_ref[0].probe_seq[p] = path_ref[0].probe_seq[p] + 1'b1;
  publish_ref(0, 4'b1111);
endtask

task automatic probe_reply(int unsigned p);
  path_ref[0].probing[p] = 1'b0;
  path_ref[0].eligible[p] = 1'b1;
  publish_ref(0, 4'b1100);
endtask

task automatic bound_create();
  logic [MaxPaths-1:0][WeightWidth-1:0] weight;
  weight = '0;
  gnt_ready_percent = 100;
  set_profile(0, rate_profile(Rate800G, 12, 256));
  ref_create(0, Paths, 0, weight);
  settle(0);
endtask

task automatic scenario_bound_probe();
  int unsigned seen;
  bound_create();
  doorbell(0, 32'h0010_0000);
  tick(1000);
  seen = data_total(0);
  probe_request(0);
  tick(1000);
  check(probe_total(0) == 1, "probe of the failed path");
  check(data_total(0) > seen + 20, "data goes on over the other path");
  $display("bound_probe: %0d data grants, %0d probe grants, longest grant wait %0d cycles",
           data_total(0), probe_total(0), grant_wait_max);
endtask

task automatic scenario_bound_blocked();
  int unsigned seen;
  int unsigned held;
  bound_create();
  doorbell(0, 64 << 12);
  wait_grants(0, 64, 20000);
  settle(0);

  // path 0 fails and comes back
  probe_request(0);
  tick(200);
  check(probe_total(0) == 1, "probe of the failed path");
  settle(0);
  seen = path_ref[0].data_grants[0];
  doorbell(0, 64 << 12);
  wait_grants(0, 128, 20000);
  settle(0);
  check(path_ref[0].data_grants[0] == seen, "no data grant on the probing path");
  probe_reply(0);

  // every path out, then a probe request of path 1 for the blocked flow
  path_ref[0].eligible = '0;
  publish_ref(0, 4'b1100);
  doorbell(0, 64 << 12);
  wait_state(0, RunBlocked, 2000);
  seen = data_total(0);
  held = path_ref[0].data_grants[0];
  probe_request(1);
  tick(200);
  check(probe_total(0) == 2, "probe with every path out");
  check(data_total(0) == seen, "no data grant with every path out");
  check(u_dut.u_state.state_q[0] == RunBlocked, "flow stays blocked after its probe");
  probe_reply(1);
  wait_grants(0, 192, 20000);
  settle(0);
  check(path_ref[0].data_grants[0] == held, "data resumes on the answered path only");
  path_ref[0].eligible[0] = 1'b1;
  publish_ref(0, 4'b1100);
  doorbell(0, 64 << 12);
  wait_grants(0, 256, 20000);
  settle(0);
  check(data_total(0) == 256, $sformatf("%0d of 256 data grants", data_total(0)));
  $display("bound_blocked: %0d data grants, %0d probe grants, longest waits %0d for a grant and %0d for a probe",
           data_total(0), probe_total(0), grant_wait_max, probe_wait_max);
endtask

// WAKE SPACING
// A lone flow at 800 Gb/s with 64 KB budgets settles idle and is woken by a doorbell of two
// quanta, at random offsets from the fine slots. The wake's grant and the next one, from the
// wheel, must be spaced within 8 cycles of budget x gap, as two pops are.
task automatic scenario_wake_spacing();
  int unsigned flow;
  int unsigned gap;
  int unsigned bad;
  int unsigned wakes;
  real expected;
  real worst;
  real least;
  flow = 21;
  set_profile(5, rate_profile(Rate800G, 16, 256));
  command(CmdCreate, flow, 1, 5, 0);
  gap = model.flows[flow].gap;
  expected = 65536.0 * real'(gap) / 16777216.0;
  bad = 0;
  wakes = 0;
  worst = 0.0;
  least = 1.0e9;
  for (int unsigned i = 0; i < 64; i++) begin
    int unsigned count_before;
    real spacing;
    tick($urandom_range(30, 93));
    count_before = grants_of[flow].size();
    doorbell(flow, 2 * 65536);
    wait_grants(flow, count_before + 2, 4000);
    settle(flow);
    if (grants_of[flow].size() == count_before + 2) begin
      wakes++;
      spacing = real'(grants_of[flow][count_before+1].cycle -
                     grants_of[flow][count_before].cycle);
      if (spacing > worst) worst = spacing;
      if (spacing < least) least = spacing;
      if (spacing > expected + 8.0 || spacing < expected - 8.0) begin
        bad++;
        if (bad <= 4) begin
          check(1'b0, $sformatf("wake %0d: grants %0.0f cycles apart, budget x gap %0.2f", i,
                                spacing, expected));
        end
      end
    end
  end
  $display("wake spacing: %0d wakes, spacing %0.0f to %0.0f cycles against budget x gap %0.2f",
           wakes, least, worst, expected);
  check(wakes == 64, $sformatf("%0d of 64 wakes gave exactly two grants", wakes));
  check(bad == 0, $sformatf("%0d of %0d spacings after a wake off by more than 8 cycles", bad,
                            wakes));
  command(CmdDestroy, flow, 1, 0, 0);
endtask

// EVICTS AND FETCH-BACKS OF A FLOW WITH BACKLOG
// A 10 Gb/s flow with 4 KB budgets and a large backlog is evicted while it waits in the wheel.
// A create and evict of the slot's next flow then take its node, as a flow of another ID in the
// same slot does, and the record is installed again 50 to 600 cycles later, mostly before its
// due. No grant may come before the flow's due, the first grant after an install that found
// the due ahead comes at that due, and the flow keeps its rate to the end.
localparam int unsigned ChurnRounds = 24;

task automatic scenario_evict_churn();
  int unsigned flow;
  int unsigned gen;
  int unsigned gap;
  int unsigned ahead;
  int unsigned early;
  int unsigned late;
  int unsigned short_spacings;
  int unsigned held;
  real expected;
  grant_rec_t list[$];
  flow = 23;
  gen = 1;
  set_profile(6, rate_profile(Rate10G, 12, 256));
  command(CmdCreate, flow, gen, 6, 2);
  gap = model.flows[flow].gap;
  expected = 4096.0 * real'(gap) / 16777216.0;
  doorbell(flow, 1 << 22);
  ahead = 0;
  early = 0;
  late = 0;
  for (int unsigned r = 0; r < ChurnRounds; r++) begin
    spill_record_t saved;
    spill_record_t other;
    logic [31:0] due;
    logic [31:0] install_now;
    int unsigned count_before;
    wait_grants(flow, grants_of[flow].size() + 2, 4 * 64'($rtoi(expected)) + 2000);
    tick($urandom_range(10, 300));
    wait_state(flow, RunScheduled, 100);
    check_evict(flow, 3'(r % 8), saved);
    due = saved.body.pace.vtime[VtimeWidth-1:FracWidth];

    // The next flow of the slot is created on the evicted flow's node, settles idle and is
    // evicted in turn. It publishes the same flow and path values as the evicted flow.
    command(CmdCreate, flow, gen + 1, 6, 2);
    wait_state(flow, RunIdle, 2000);
    check_evict(flow, 3'((r + 4) % 8), other);
    tick($urandom_range(50, 600));

    // Fetch-back
    model.flows[flow].gen = 8'(gen);
    restore_reference(flow, saved, saved.head.count);
    count_before = grants_of[flow].size();
    install_now = now;
    spill_install(flow, saved);
    wait_grants(flow, count_before + 1, 64'($rtoi(expected)) + 4000);
    if (grants_of[flow].size() > count_before) begin
      grant_rec_t first;
      first = grants_of[flow][count_before];
      if ($signed(first.now - due) < 0) begin
        early++;
        check(1'b0, $sformatf("round %0d: first grant at now %0d, due %0d, install at %0d", r,
                              first.now, due, install_now));
      end
      if ($signed(due - install_now) >= 100) begin
        ahead++;
        if ($signed(first.now - due) > 19) begin
          late++;
          check(1'b0, $sformatf("round %0d: first grant at now %0d, %0d after its due", r,
                                first.now, first.now - due));
        end
      end
    end
  end

  // The flow keeps its pace after the last fetch-back.
  held = grants_of[flow].size();
  wait_grants(flow, held + 40, 48 * 64'($rtoi(expected)) + 4000);
  void'(flow_grants(flow, list));
  short_spacings = 0;
  for (int unsigned i = 1; i < list.size(); i++) begin
    if (real'(list[i].cycle - list[i-1].cycle) < expected - 8.0) short_spacings++;
  end
  $display("evict churn: %0d rounds, %0d installs ahead of the due, %0d grants, %0d spacings short of budget x gap %0.1f",
           ChurnRounds, ahead, list.size(), short_spacings, expected);
  check(short_spacings == 0, $sformatf("%0d grant spacings shorter than budget x gap - 8",
                                       short_spacings));
  check(early == 0 && late == 0, $sformatf(
        "first grant after an install: %0d before the due, %0d late", early, late));
  check(ahead >= ChurnRounds / 4, $sformatf("only %0d installs found the due ahead", ahead));
  for (int unsigned i = 0; i < 40; i++) void'(list.pop_front());
  while (list.size() > 40) void'(list.pop_front());
  check_pacing("10G after the fetch-backs", list, 0, gap);

  // A record whose last grant lies 2^31 + 5,000 cycles back, as after that long an idle or off
  // chip, reads as 2^31 - 5,000 cycles ahead in 32 bits. It must be granted at once.
  begin
    spill_record_t saved;
    spill_record_t other;
    longint unsigned start;
    int unsigned count_before;
    logic [VtimeWidth-1:0] back;
    wait_state(flow, RunScheduled, 100);
    check_evict(flow, 3'd1, saved);
    command(CmdCreate, flow, gen + 1, 6, 2);
    wait_state(flow, RunIdle, 2000);
    check_evict(flow, 3'd2, other);
    back = VtimeWidth'(64'd2147488648 + 64'(saved.body.pace.vtime[VtimeWidth-1:FracWidth] - now))
        << FracWidth;
    saved.body.pace.vtime -= back;
    saved.body.pace.last_start -= back;
    model.flows[flow].gen = 8'(gen);
    restore_reference(flow, saved, saved.head.count);
    count_before = grants_of[flow].size();
    start = cycle;
    spill_install(flow, saved);
    wait_grants(flow, count_before + 1, 2000);
    $display("evict churn: record 2^31 + 5,000 cycles old, first grant %0d cycles after the install",
             grants_of[flow].size() > count_before ?
             grants_of[flow][count_before].cycle - start : 0);
    check(grants_of[flow].size() > count_before &&
              grants_of[flow][count_before].cycle - start <= 100,
          "a record 2^31 cycles old is granted within 100 cycles of its install");
  end
  command(CmdDestroy, flow, gen, 0, 0);
endtask

// DESTROY WITH GRANTS QUEUED
// 48 flows at 800 Gb/s keep the grant port busy, and a flow with 256-byte budgets, alone in its
// class, has a grant in the grant queue most of the time. It is created, rung and destroyed 80
// times while m_gnt is stalled for 5 to 400 cycles and then throttled, or throttled to 5% to 40%
// of cycles. No grant of the destroyed generation may be taken after its completion has left
// the lane.
task automatic scenario_destroy_held();
  int unsigned flow;
  int unsigned late;
  int unsigned reached;
  flow = 100;
  set_profile(7, rate_profile(Rate800G, 12, 256));
  set_profile(8, rate_profile(Rate800G, 8, 256));
  for (int unsigned f = 40; f < 88; f++) begin
    command(CmdCreate, f, 1, 7, 0);
    doorbell(f, 32'h4000_0000);
  end
  late = 0;
  reached = 0;
  for (int unsigned g = 1; g <= 80; g++) begin
    longint unsigned retired;
    longint unsigned done;
    command(CmdCreate, flow, g, 8, 1);
    doorbell(flow, 1 << 20);
    tick($urandom_range(20, 400));
    if (g % 2 == 0) begin
      gnt_stall = 1'b1;
      command(CmdDestroy, flow, g, 0, 1, 1'b0);
      tick($urandom_range(5, 400));
      gnt_ready_percent = $urandom_range(5, 40);
      gnt_stall = 1'b0;
    end else begin
      gnt_ready_percent = $urandom_range(5, 40);
      tick($urandom_range(0, 50));
      command(CmdDestroy, flow, g, 0, 1, 1'b0);
    end
    wait_cpl();
    gnt_ready_percent = 100;
    tick(64);
    retired = destroy_retire_cycle;
    done = destroy_cpl_cycle[flow];
    foreach (grants_of[flow][i]) begin
      if (grants_of[flow][i].gen == g && grants_of[flow][i].cycle > done) begin
        late++;
        if (late <= 4) begin
          check(1'b0, $sformatf("gen %0d: grant taken at %0d, completion left the lane at %0d", g,
                                grants_of[flow][i].cycle, done));
        end
      end
    end
    if (grants_of[flow].size() > 0 && grants_of[flow][grants_of[flow].size()-1].gen == g &&
        grants_of[flow][grants_of[flow].size()-1].cycle > retired) begin
      reached++;
    end
  end
  $display("destroy held: 80 destroys, %0d with a grant of the destroyed generation taken after the destroy retired, %0d taken after the completion",
           reached, late);
  check(late == 0, $sformatf("%0d grants of a destroyed generation after its completion", late));
  check(reached >= 8, $sformatf("only %0d destroys met a queued grant of their flow", reached));
endtask

task automatic run_scenario(string name);
  case (name)
    "rate": scenario_rate();
    "drr": scenario_drr();
    "gating": scenario_gating();
    "stall": scenario_stall();
    "commands": scenario_commands();
    "mix": scenario_mix();
    "reset": scenario_reset();
    "paths": scenario_paths();
    "probe": scenario_probe();
    "spill": scenario_spill();
    "storm": scenario_storm();
    "late": scenario_late();
    "refused": scenario_refused();
    "refused_stream": scenario_refused_stream();
    "refused_busy": scenario_refused_busy();
    "refused_scan": scenario_refused_scan();
    "refused_load": scenario_refused_load();
    "refused_drain": scenario_refused_drain();
    "insert_rule": scenario_insert_rule();
    "churn": scenario_churn();
    "bound": scenario_bound();
    "bound_probe": scenario_bound_probe();
    "bound_blocked": scenario_bound_blocked();
    "wake_spacing": scenario_wake_spacing();
    "evict_churn": scenario_evict_churn();
    "destroy_held": scenario_destroy_held();
    default: check(1'b0, $sformatf("unknown test %s", name));
  endcase
endtask
