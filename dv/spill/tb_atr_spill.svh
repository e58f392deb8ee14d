// Spill tests, included in the body of tb_atr_top.

  localparam logic [31:0] Rate100G = 32'h0C80_0000;
  localparam longint unsigned SpillBase = 64'h0000_0040_0000_0000;
  localparam longint unsigned RingBase = 64'h0000_0010_0000_0000;
  localparam longint unsigned IndexAddr = 64'h0000_0010_0010_0000;
  localparam int unsigned RingLog2 = 8;
  localparam int unsigned MaxFailures = 400;  // a test stops after this many failed checks

  // ENVIRONMENT
  bit cmd_busy[int unsigned];  // a command of the flow is between push and completion
  bit [31:0] args_written[3];  // CMD_ARG1 and CMD_ARG2 are written only when they change
  longint unsigned last_cpl_cycle = 0;

  // statistics
  longint unsigned fb_beats = 0;
  longint unsigned fb_taken_cycles = 0;
  longint unsigned fb_misses = 0;
  longint unsigned db_beats = 0;
  longint unsigned db_held = 0;  // doorbells that arrived while their flow was off chip
  longint unsigned grants = 0;
  longint unsigned grants_off_chip = 0;
  longint unsigned granted_bytes[int unsigned];
  longint unsigned grant_count[int unsigned];
  longint unsigned probe_count[int unsigned];
  longint unsigned last_grant_cycle[int unsigned];
  longint unsigned first_grant_after[int unsigned];
  longint unsigned grant_watch_from = 0;
  longint unsigned last_grant_any = 0;
  int unsigned acks_for[int unsigned];  // flows answered by the acker
  bit ack_all = 1'b0;
  int unsigned ack_delay_cycles = 600;

  // TRANSFERS OF THE SHARED DRIVERS
  // The drivers of the harness move the beats, and the spill area takes every transfer into
  // the spill model instead of the scoreboard.
  fb_desc_t fb_taken[$];
  atr_ring_model ring;  // trace records, in tests wb_ring and tel_parked only
  int unsigned trace_every = 0;  // candidates for trace records: every Nth accepted event, 0 all
  longint unsigned trace_count = 0;  // accepted events, in the order they are decided
  fb_desc_t trace_deferred[$];  // accepted parked events, counted at their replay
  trace_event_t trace_deferred_event[$];
  longint unsigned fb_taken_cycle[$];

  class spill_listener extends atr_stream_listener;
    virtual function void on_feedback(fb_desc_t d, longint unsigned time_ns,
                                      longint unsigned cycle);
      spill_feedback(d);
    endfunction
    virtual function void on_doorbell(db_desc_t d, longint unsigned cycle);
      spill_doorbell(d);
    endfunction
    virtual function void on_grant(grant_desc_t g, longint unsigned time_ns,
                                   longint unsigned cycle, longint unsigned offer_ns);
      spill_grant(g);
    endfunction
  endclass
  spill_listener listener;

  function automatic void spill_feedback(fb_desc_t d);
    fb_result_t r;
    bit parked;
    if (first_fb_transfer == 0) first_fb_transfer = cycle;
    fb_beats++;
    fb_taken_cycles++;
    parked = spill.misses(int'(d.flow));
    if (parked) begin
      fb_misses++;
      if (!spill_host.miss_since.exists(int'(d.flow))) spill_host.miss_since[int'(d.flow)] = cycle;
      if (!miss_open.exists(int'(d.flow))) miss_open[int'(d.flow)] = cycle;
    end
    r = spill.feedback(d, bus.time_ns);
    if (r.ambiguous) check(1'b0, $sformatf("event of flow %0d too close to its create", d.flow));
    if (r.accepted && ring != null && !sampling && trace_every != 0 && parked) begin
      trace_deferred.push_back(d);
      trace_deferred_event.push_back(trace_event_of(d));
    end else if (r.accepted && ring != null && !sampling) begin
      trace_count++;
      if (trace_every == 0 || trace_count % trace_every == 0) trace_candidate(d);
    end
    if (r.accepted && sampling) sample_note(d, parked);
    fb_taken.push_back(d);
    fb_taken_cycle.push_back(cycle);
    if (fb_taken.size() > 64) begin
      void'(fb_taken.pop_front());
      void'(fb_taken_cycle.pop_front());
    end
  endfunction

  function automatic void spill_doorbell(db_desc_t d);
    db_beats++;
    if (spill.misses(int'(d.flow))) begin
      db_held++;
      if (!spill_host.miss_since.exists(int'(d.flow))) spill_host.miss_since[int'(d.flow)] = cycle;
      if (!miss_open.exists(int'(d.flow))) miss_open[int'(d.flow)] = cycle;
    end
    void'(spill.doorbell(d));
  endfunction

  // ACKER
  // Grants are checked against the model. The acker answers every data grant of an answered
  // flow with an ACK of the path's granted bytes after ack_delay_cycles. It runs after the
  // sink has taken the grants of the cycle.
  typedef struct {
    longint unsigned due;
    fb_desc_t d;
  } ack_t;
  ack_t acks[$];
  bit [15:0] ack_seq[int unsigned];

  always @(negedge clk) if (area == AreaSpill) begin
    #(SampleDelay + 1);
    while (acks.size() > 0 && acks[0].due <= cycle) begin
      fb_desc_t d;
      d = acks.pop_front().d;
      d.ts_echo = bus.time_ns[31:0] - 32'(cycles_to_ns(ack_delay_cycles));
      if (flow_gen.exists(int'(d.flow)) && flow_gen[int'(d.flow)] == d.gen &&
          !cmd_busy.exists(int'(d.flow))) begin
        fb.queue.push_back(d);
      end
    end
  end

  function automatic void spill_grant(grant_desc_t g);
    string err;
    int unsigned f;
    f = int'(g.flow);
    grants++;
    err = model.grant(g, bus.time_ns);
    check(err == "", $sformatf("cycle %0d grant flow %0d gen %0d path %0d budget %0d: %s", cycle,
                               g.flow, g.gen, g.path, g.budget, err));
    if (!spill.get(f).on_chip && spill.get(f).write_backs > 0 &&
        cycle > spill.get(f).evict_cycle + 64) begin
      grants_off_chip++;
      check(1'b0, $sformatf("cycle %0d: grant of flow %0d, written back at %0d and not fetched",
                            cycle, f, spill.get(f).evict_cycle));
    end
    if (!granted_bytes.exists(f)) granted_bytes[f] = 0;
    grant_count[f] = (grant_count.exists(f) ? grant_count[f] : 0) + 1;
    if (!g.probe) granted_bytes[f] += 64'(g.budget);
    if (g.probe) probe_count[f] = (probe_count.exists(f) ? probe_count[f] : 0) + 1;
    last_grant_cycle[f] = cycle;
    last_grant_any = cycle;
    if (!first_grant_after.exists(f) && cycle >= grant_watch_from) first_grant_after[f] = cycle;
    if (!g.probe && (ack_all || acks_for.exists(f)) && model.flows.exists(f)) begin
      ack_t a;
      a.due = cycle + 64'(ack_delay_cycles);
      a.d = '0;
      a.d.kind = FbAck;
      a.d.flow = g.flow;
      a.d.gen = g.gen;
      a.d.path = g.path;
      if (!ack_seq.exists(f)) ack_seq[f] = 0;
      ack_seq[f]++;
      a.d.seq = ack_seq[f];
      a.d.pos = model.flows[f].granted[g.path];
      acks.push_back(a);
    end
  endfunction

  // RESET, SWEEP AND HOST PORT MONITOR
  longint unsigned first_fb_transfer = 0;
  longint unsigned reads_seen = 0;

  always @(negedge clk) if (area == AreaSpill) begin
    #(SampleDelay);
    if (bus.m_arvalid === 1'b1 && bus.m_arready) reads_seen++;
    if (!bus.rst_n) begin
      if (bus.fb_ready !== 1'b0 || bus.db_ready !== 1'b0 || bus.gnt_valid !== 1'b0 ||
          bus.m_awvalid !== 1'b0 || bus.m_wvalid !== 1'b0 || bus.m_arvalid !== 1'b0 ||
          bus.m_bready !== 1'b0 || bus.m_rready !== 1'b0) begin
        reset_violations++;
        if (reset_violations <= 5) check(1'b0, $sformatf("cycle %0d: ready or valid in reset", cycle));
      end
    end else if (first_fb_ready == 0 || first_db_ready == 0) begin
      if (bus.gnt_valid !== 1'b0 || bus.m_awvalid !== 1'b0 || bus.m_wvalid !== 1'b0 ||
          bus.m_arvalid !== 1'b0) begin
        reset_violations++;
        if (reset_violations <= 5) check(1'b0, $sformatf("cycle %0d: valid during the init sweep", cycle));
      end
      if (first_fb_ready == 0 && bus.fb_ready === 1'b1) first_fb_ready = cycle;
      if (first_db_ready == 0 && bus.db_ready === 1'b1) first_db_ready = cycle;
    end
    if (failed >= MaxFailures) begin
      $display("stopping after %0d failed checks", failed);
      report();
    end
  end

  // MISS BOUND
  // Every miss must have its read done within MissCycles of its beat. The install follows the
  // read, so this check is short of the bound by the install's own job.
  longint unsigned miss_open[int unsigned];
  longint unsigned miss_worst = 0;
  int unsigned miss_worst_flow = 0;
  longint unsigned misses_checked = 0;

  always @(negedge clk) if (area == AreaSpill) begin
    if (bus.rst_n && cycle % 16 == 0 && miss_open.size() != 0) begin
      int unsigned done[$];
      foreach (miss_open[f]) begin
        longint unsigned lat;
        if (spill_host.last_r_cycle.exists(f) && spill_host.last_r_cycle[f] >= miss_open[f]) begin
          lat = spill_host.last_r_cycle[f] - miss_open[f];
          misses_checked++;
          if (lat > miss_worst) begin
            miss_worst = lat;
            miss_worst_flow = f;
          end
          check(lat <= MissCycles, $sformatf("miss of flow %0d at cycle %0d read after %0d cycles, bound %0d",
                                             f, miss_open[f], lat, MissCycles));
          done.push_back(f);
        end else if (cycle - miss_open[f] > MissCycles) begin
          check(1'b0, $sformatf("miss of flow %0d at cycle %0d not read within %0d cycles", f,
                                miss_open[f], MissCycles));
          done.push_back(f);
        end
      end
      foreach (done[i]) miss_open.delete(done[i]);
    end
  end

  // HOST FAILURES
  // The host model reports a transfer whose last try failed, and the model takes it.
  always @(negedge clk) if (area == AreaSpill) begin
    #(SampleDelay + 1);
    while (spill_host != null && spill_host.failures.size() > 0) begin
      int unsigned f;
      bit wb;
      f = spill_host.failures.pop_front();
      wb = spill_host.failure_write.pop_front();
      void'(spill.host_failure(f, wb));
    end
  end

  // HELPERS
  task automatic apply_reset(int unsigned low_cycles);
    reset_assert();
    acks.delete();
    cmd_busy.delete();
    acks_for.delete();
    ack_seq.delete();
    miss_open.delete();
    repeat (low_cycles) @(negedge clk);
    db_held = 0;
    first_fb_transfer = 0;
    args_written = '{32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'hFFFF_FFFF};
    reset_release();
  endtask

  task automatic spill_setup(int unsigned retry_limit = 3);
    axil.write_ok(RegSpillBaseLo, SpillBase[31:0]);
    axil.write_ok(RegSpillBaseHi, SpillBase[63:32]);
    axil.write_ok(RegSpillRetry, 32'(retry_limit));
    spill.base = SpillBase;
    spill.retry_limit = retry_limit;
  endtask

  // A fresh ring model, and the ring and its index as regions of the host memory model
  function automatic void ring_model_setup();
    ring = new();
    spill_host.regions.push_back('{base: RingBase, size: 64'(32) << RingLog2});
    spill_host.regions.push_back('{base: IndexAddr, size: 64'd32});
    spill_host.ring_base = RingBase;
    spill_host.ring_bytes = 64'(32) << RingLog2;
    spill_host.index_addr = IndexAddr;
  endfunction

  task automatic ring_setup();
    axil.write_ok(RegRingBaseLo, RingBase[31:0]);
    axil.write_ok(RegRingBaseHi, RingBase[63:32]);
    axil.write_ok(RegRingSize, 32'(RingLog2));
    axil.write_ok(RegRingIndexLo, IndexAddr[31:0]);
    axil.write_ok(RegRingIndexHi, IndexAddr[63:32]);
    axil.write_ok(RegRingCtrl, 32'd1);
  endtask


  task automatic push_command(cmd_t c, output bit [1:0] resp);
    bit [1:0] r;
    bit [31:0] args[3];
    args[0] = {1'b0, c.class_id, c.profile, c.gen, c.flow};
    args[1] = {c.entropy, c.tag, 4'b0, c.npaths};
    args[2] = c.weight;
    for (int k = 0; k < 3; k++) begin
      if (k > 0 && args_written[k] == args[k]) continue;
      axil.write(RegCmdArg0 + 16'(4 * k), args[k], r);
      void'(model.reg_write(RegCmdArg0 + 16'(4 * k), args[k], 4'hF));
      args_written[k] = args[k];
    end
    cmd_busy[int'(c.flow)] = 1'b1;
    cmd_pending.push_back('{cmd: c, t_push: bus.time_ns});
    axil.write(RegCmdPush, 32'(c.op), resp);
    if (resp != 2'b00) void'(cmd_pending.pop_back());
  endtask

  // Reads completions until n have been matched against the model, in push order. With
  // with_tag set the tag is compared as well.
  task automatic collect(int unsigned n, longint unsigned limit = 200000, bit with_tag = 1'b0);
    bit [31:0] data;
    longint unsigned start;
    pending_cmd_t pc;
    cmd_result_t r;
    start = cycle;
    while (n > 0) begin
      axil.read_value(RegCplData, data);
      if (!data[0]) begin
        if (cycle - start > limit) begin
          check(1'b0, $sformatf("%0d completions missing after %0d cycles", n, limit));
          return;
        end
        continue;
      end
      last_cpl_cycle = cycle;
      if (cmd_pending.size() == 0) begin
        check(1'b0, $sformatf("completion %h with no command pending", data));
        continue;
      end
      pc = cmd_pending.pop_front();
      r = spill.command(pc.cmd, pc.t_push, bus.time_ns);
      check(data[3:1] == r.cpl.status && data[5:4] == r.cpl.op && data[31:16] == r.cpl.flow &&
            (!with_tag || data[15:8] == r.cpl.tag),
            $sformatf("completion %h, model status %0d op %0d tag %0d flow %0d", data, r.cpl.status,
                      r.cpl.op, r.cpl.tag, r.cpl.flow));
      if (r.cpl.status == CplOk && pc.cmd.op == CmdCreate) begin
        flow_gen[int'(pc.cmd.flow)] = pc.cmd.gen;
        spill.created_on_chip(int'(pc.cmd.flow));
      end
      if (pc.cmd.op == CmdDestroy) begin
        model.command_done(int'(pc.cmd.flow));
        if (r.cpl.status == CplOk) flow_gen.delete(int'(pc.cmd.flow));
      end
      cmd_busy.delete(int'(pc.cmd.flow));
      n--;
    end
  endtask

  task automatic run_command(cmd_t c, longint unsigned limit = 200000);
    bit [1:0] resp;
    push_command(c, resp);
    check(resp == 2'b00, "command push accepted");
    if (resp == 2'b00) collect(1, limit);
  endtask

  task automatic create(int unsigned flow, int unsigned gen, int unsigned profile = 0);
    run_command(make_cmd(CmdCreate, flow, gen, profile));
  endtask

  task automatic destroy(int unsigned flow);
    run_command(make_cmd(CmdDestroy, flow, flow_gen.exists(flow) ? flow_gen[flow] : 0, 0));
  endtask

  function automatic void ring_db(int unsigned flow, int unsigned count);
    db_desc_t d;
    d = '0;
    d.flow = 16'(flow);
    d.gen = flow_gen.exists(flow) ? flow_gen[flow] : 8'd0;
    d.count = count;
    db.queue.push_back(d);
  endfunction

  // A congestion notification: no RTT sample and no bytes check, so it is accepted whenever
  // the flow is live and its sequence number is new.
  function automatic fb_desc_t make_cnp(int unsigned flow);
    fb_desc_t d;
    d = '0;
    d.kind = FbCnp;
    d.flow = 16'(flow);
    d.gen = flow_gen.exists(flow) ? flow_gen[flow] : 8'd0;
    if (!ack_seq.exists(flow)) ack_seq[flow] = 0;
    ack_seq[flow]++;
    d.seq = ack_seq[flow];
    d.ts_echo = bus.time_ns[31:0];
    return d;
  endfunction

  // An ACK of every byte granted on path 0 so far, with an RTT sample of 2 us.
  function automatic fb_desc_t make_ack(int unsigned flow);
    fb_desc_t d;
    d = make_cnp(flow);
    d.kind = FbAck;
    d.pos = model.flows.exists(flow) ? model.flows[flow].granted[0] : 0;
    d.ts_echo = bus.time_ns[31:0] - 32'd2000;
    return d;
  endfunction

  task automatic send_fb(fb_desc_t d);
    @(negedge clk);
    #(SampleDelay + 2);
    fb.queue.push_back(d);
  endtask

  task automatic wait_quiet(longint unsigned limit);
    longint unsigned start;
    start = cycle;
    while ((fb.queue.size() > 0 || db.queue.size() > 0 || bus.fb_valid || bus.db_valid) &&
           cycle - start < limit) begin
      @(negedge clk);
    end
    check(cycle - start < limit, $sformatf("streams drained within %0d cycles", limit));
  endtask

  // Waits for a write-back of the flow after cycle 'after'. Returns its cycle, or 0.
  task automatic wait_write_back(int unsigned flow, longint unsigned after, longint unsigned limit,
                                 output longint unsigned at);
    longint unsigned start;
    start = cycle;
    at = 0;
    while (cycle - start < limit) begin
      if (spill_host.last_wb_cycle.exists(flow) && spill_host.last_wb_cycle[flow] > after) begin
        at = spill_host.last_wb_cycle[flow];
        return;
      end
      @(negedge clk);
    end
    check(1'b0, $sformatf("no write-back of flow %0d within %0d cycles", flow, limit));
  endtask

  task automatic wait_fetch(int unsigned flow, longint unsigned after, longint unsigned limit,
                            output longint unsigned at);
    longint unsigned start;
    start = cycle;
    at = 0;
    while (cycle - start < limit) begin
      if (spill_host.last_r_cycle.exists(flow) && spill_host.last_r_cycle[flow] > after) begin
        at = spill_host.last_r_cycle[flow];
        return;
      end
      @(negedge clk);
    end
    check(1'b0, $sformatf("no fetch of flow %0d within %0d cycles", flow, limit));
  endtask

  task automatic wait_granted(int unsigned flow, longint unsigned bytes, longint unsigned limit);
    longint unsigned start;
    start = cycle;
    while ((!granted_bytes.exists(flow) || granted_bytes[flow] < bytes) && cycle - start < limit) begin
      @(negedge clk);
    end
  endtask

  function automatic longint unsigned granted_of(int unsigned flow);
    return granted_bytes.exists(flow) ? granted_bytes[flow] : 0;
  endfunction

  task automatic read_counter(int unsigned i, output bit [31:0] value);
    axil.read_value((i < 32) ? 16'(32'(RegCounterBase) + 4 * i) :
                               16'(32'(RegCounterBase2) + 4 * (i - 32)), value);
  endtask

  task automatic expect_counter(int unsigned i, longint unsigned want);
    bit [31:0] value;
    read_counter(i, value);
    check(64'(value) == want, $sformatf("COUNTER[%0d] = %0d, expected %0d", i, value, want));
  endtask

  // Every counter with a model value: event rejects and accepts, doorbells, grants, commands,
  // epochs, and the spill counters the host port accounts for.
  // A held doorbell merged into another counts nowhere, and the held count counts once at the
  // install. The model counts each doorbell on its own, so with any held doorbell only the sum
  // of COUNTER[17] and [20] is bounded.
  task automatic compare_counters();
    for (int i = 0; i < 28; i++) begin
      if (i == 23 || i == 24 || (i >= 12 && i < 16)) continue;
      if (db_held != 0 && (i == CntDoorbells || i == CntDoorbellStale)) continue;
      expect_counter(i, 64'(model.counter_value(i)));
    end
    if (db_held != 0) begin
      bit [31:0] written, ignored;
      longint unsigned sum;
      read_counter(CntDoorbells, written);
      read_counter(CntDoorbellStale, ignored);
      sum = model.counter_value(CntDoorbells) + model.counter_value(CntDoorbellStale);
      check(64'(written) + 64'(ignored) <= sum && 64'(written) + 64'(ignored) + db_held >= sum,
            $sformatf("COUNTER[17] + [20] = %0d + %0d, expected %0d less at most %0d held", written,
                      ignored, sum, db_held));
    end
    expect_counter(CntWriteBacks, spill.counter_value(CntWriteBacks));
    expect_counter(CntHostErrors, spill_host.spill_errors);
    expect_counter(CntFlowsFailed, spill.counter_value(CntFlowsFailed));
    expect_counter(CntParkedDropped, spill.counter_value(CntParkedDropped));
  endtask

  task automatic expect_reg(bit [15:0] addr, bit [31:0] mask, bit [31:0] want, string what);
    bit [31:0] value;
    axil.read_value(addr, value);
    check((value & mask) == want, $sformatf("%s reads %h, expected %h", what, value & mask, want));
  endtask

  // The spill units settle once nothing is in flight: no fetch, write-back or parked event.
  task automatic expect_spill_idle(longint unsigned limit);
    bit [31:0] value;
    longint unsigned start;
    start = cycle;
    do begin
      axil.read_value(RegSpillStatus, value);
      if (value == 0) break;
      wait_cycles(200);
    end while (cycle - start < limit);
    check(value == 0, $sformatf("SPILL_STATUS %h after %0d cycles, expected 0", value, limit));
  endtask

  task automatic finish_test();
    foreach (spill.errors[i]) check(1'b0, spill.errors[i]);
    check(spill_host.violations == 0, $sformatf("%0d host port violations", spill_host.violations));
    check(model.ambiguous == 0, $sformatf("%0d events with a verdict open by the create time",
                                        model.ambiguous));
    $display("events %0d (misses %0d), doorbells %0d, grants %0d, reads %0d, write-backs %0d, host errors %0d",
             fb_beats, fb_misses, db_beats, grants, spill_host.spill_reads, spill_host.spill_writes,
             spill_host.spill_errors);
    spill_host.mode_report();
    report();
  endtask

  // Two flows of slot 5 and a profile for them.
  localparam int unsigned FlowA = 5;
  localparam int unsigned FlowB = 4101;

  task automatic base_setup(int unsigned retry_limit = 3, int unsigned rate = Rate800G,
                            int unsigned qlog = 12);
    spill_setup(retry_limit);
    load_profile(0, make_profile(rate, rate, qlog, 0));
  endtask

  // Flow A with an ACK taken on chip, then evicted by the create of flow B.
  task automatic evict_a_by_create_b(output longint unsigned wb_cycle);
    longint unsigned t0;
    create(FlowA, 1);
    acks_for[FlowA] = 1;
    ring_db(FlowA, 4096);
    wait_granted(FlowA, 4096, 50000);
    wait_cycles(2 * ack_delay_cycles);
    wait_quiet(10000);
    t0 = cycle;
    create(FlowB, 3);
    wait_write_back(FlowA, t0, 20000, wb_cycle);
  endtask

  // TESTS

  // Every flow below 4,096: the master issues no read and the spill registers stay at 0.
  task automatic test_idle();
    int unsigned ids[$];
    load_profile(0, make_profile(Rate800G, Rate800G, 12, 0));
    for (int i = 0; i < 64; i++) ids.push_back(i * 61);
    foreach (ids[i]) create(ids[i], 1);
    ack_all = 1'b1;
    for (int round = 0; round < 8; round++) begin
      foreach (ids[i]) ring_db(ids[i], 16384 * (round + 1));
      wait_cycles(3000);
    end
    wait_quiet(20000);
    wait_cycles(2000);
    check(spill_host.spill_reads == 0 && reads_seen == 0, $sformatf("%0d reads issued", reads_seen));
    check(spill_host.spill_writes == 0, $sformatf("%0d write-backs issued", spill_host.spill_writes));
    expect_reg(RegSpillStatus, 32'hFFFF_FFFF, 0, "SPILL_STATUS");
    expect_reg(RegSpillRecorded, 32'hFFFF_FFFF, 0, "SPILL_RECORDED");
    check(grants > 0, $sformatf("%0d grants", grants));
    $display("idle: %0d events, %0d grants, no host transfer", fb_beats, grants);
  endtask

  // Takes a flow's queued beats back and waits until none of its beats is offered.
  task automatic quiet_flow(int unsigned flow);
    cmd_busy[flow] = 1'b1;
    for (int i = fb.queue.size() - 1; i >= 0; i--) if (int'(fb.queue[i].flow) == flow) fb.queue.delete(i);
    for (int i = db.queue.size() - 1; i >= 0; i--) if (int'(db.queue[i].flow) == flow) db.queue.delete(i);
    forever begin
      fb_desc_t fb_beat;
      db_desc_t db_beat;
      fb_beat = fb_desc_t'(bus.fb_data);
      db_beat = db_desc_t'(bus.db_data);
      if (!(bus.fb_valid && int'(fb_beat.flow) == flow) &&
          !(bus.db_valid && int'(db_beat.flow) == flow)) break;
      @(negedge clk);
    end
  endtask

  // drain progress: the model's backlog, recent grants and the scanner
  longint unsigned trace_grants0 = 0;
  task automatic drain_trace();
    int unsigned backlogged, inflight, young, recent, on_chip;
    longint unsigned bytes;
    string late;
    backlogged = 0;
    on_chip = 0;
    inflight = 0;
    bytes = 0;
    recent = 0;
    late = "";
    foreach (model.flows[f]) begin
      if (model.backlog(f) > 0) begin
        backlogged++;
        bytes += model.backlog(f);
        if (spill.get(f).on_chip) begin
          on_chip++;
          if (on_chip <= 3) begin
            atr_model_flow m;
            m = model.flows[f];
            late = $sformatf("%s [on chip %0d live %0d prod %0d granted %0d win %0d g %0d c %0d rate %0d last grant %0d]",
                             late, f, m.live, m.prod, m.granted_flow, m.window[0], m.granted[0],
                             m.completed[0], m.rate[0],
                             last_grant_cycle.exists(f) ? last_grant_cycle[f] : 0);
          end
        end
      end
      for (int p = 0; p < 8; p++) if (model.flows[f].granted[p] != model.flows[f].completed[p]) begin
        inflight++;
        break;
      end
    end
    foreach (last_grant_cycle[f]) begin
      if (cycle - last_grant_cycle[f] < 50000) begin
        recent++;
        if (recent <= 8) begin
          int unsigned fl;
          fl = 0;
          if (model.flows.exists(f)) for (int p = 0; p < 8; p++)
            fl += model.flows[f].granted[p] - model.flows[f].completed[p];
          late = $sformatf("%s %0d(slot %0d, n %0d, probes %0d, bl %0d, fl %0d, health %0d)", late,
                           f, f % 4096, grant_count[f], probe_count.exists(f) ? probe_count[f] : 0,
                           model.backlog(f), fl, model.flows.exists(f) ? int'(model.flows[f].health[0]) : -1);
        end
      end
    end
    young = 0;
    for (int b = 0; b < 2; b++)
      for (int w = 0; w < 16; w++) young += $countones(u_dut.gen_spill.u_spill.u_scan.young_q[b][w]);
    $display("drain %0d: grants %0d, flows granted %0d, backlogged %0d (%0d bytes, %0d on chip), inflight %0d, recorded %0d, ptr %0d, young %0d, back %0d:%s",
             cycle, grants - trace_grants0, recent, backlogged, bytes, on_chip, inflight,
             u_dut.gen_spill.u_spill.u_scan.recorded_q, u_dut.gen_spill.u_spill.u_scan.ptr_q,
             young, u_dut.gen_spill.u_spill.back_used, late);
    trace_grants0 = grants;
  endtask

  // Use case 5, spill part: creates over the whole ID space, traffic on random IDs, churn and
  // a profile switch.
  task automatic test_traffic();
    int unsigned ids, rounds, created, churned;
    longint unsigned start, offered0, taken0;
    bit [1:0] resp;
    if (!$value$plusargs("IDS=%d", ids)) ids = 65536;
    if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 40000;
    base_setup(3, Rate800G, 12);
    load_profile(1, make_profile(Rate800G, Rate800G, 12, 0));
    spill_host.read_latency_min = 20;
    spill_host.read_latency_max = 400;
    sink.stall_percent = 10;

    // creates in batches of 16; each one evicts the occupant of its slot
    created = 0;
    while (created < ids) begin
      int unsigned batch;
      batch = 0;
      while (batch < 16 && created + batch < ids) begin
        push_command(make_cmd(CmdCreate, created + batch, 1, (created + batch) % 2), resp);
        check(resp == 2'b00, "create push");
        batch++;
      end
      collect(batch);
      created += batch;
    end
    $display("traffic: %0d flows created, %0d write-backs", created, spill_host.spill_writes);

    // random doorbells and ACKs over every ID
    ack_all = 1'b1;
    churned = 0;
    offered0 = fb.offered_cycles;
    taken0 = fb_taken_cycles;
    start = cycle;
    for (int unsigned k = 0; k < rounds; k++) begin
      int unsigned f;
      f = $urandom_range(ids - 1);
      if (flow_gen.exists(f) && !cmd_busy.exists(f)) begin
        ring_db(f, 32'(model.flows[f].prod) + 4096 * $urandom_range(1, 4));
        if (model.flows[f].granted[0] != model.flows[f].completed[0] || $urandom_range(3) == 0) begin
          fb.queue.push_back(make_cnp(f));
        end
      end

      // churn under traffic: destroy and recreate one flow in every 2,000 rounds. Only the flow
      // itself is kept quiet around its commands, where the order of its events is free.
      if (k % 2000 == 1999) begin
        int unsigned v;
        v = $urandom_range(ids - 1);
        if (flow_gen.exists(v) && !cmd_busy.exists(v)) begin
          bit [7:0] g;
          g = flow_gen[v];
          quiet_flow(v);
          destroy(v);
          create(v, 32'(g) + 1, v % 2);
          churned++;
        end
      end

      // profile switch at the middle of the run, with traffic held around the commit
      if (k == rounds / 2) begin
        profile_t p;
        p = make_profile(Rate800G / 2, Rate800G / 2, 12, 0);
        load_profile(1, p, 1'b0);
        fb.enabled = 1'b0;
        while (bus.fb_valid) @(negedge clk);
        wait_cycles(64);
        reg_write(RegProfileCommit, 32'd1 << 1);
        wait_cycles(64);
        fb.enabled = 1'b1;
      end
      if (fb.queue.size() > 64 || db.queue.size() > 64) begin
        while (fb.queue.size() > 16 || db.queue.size() > 16) @(negedge clk);
      end
    end
    // Drain with ACKs still on: a flow left with bytes in flight keeps its work, and two such
    // flows of one slot would fetch each other back for ever.
    begin
      longint unsigned drain_start;
      drain_start = cycle;
      if ($test$plusargs("DRAIN_TRACE")) drain_trace();
      while (cycle - drain_start < 1_000_000 &&
             (fb.queue.size() > 0 || db.queue.size() > 0 || acks.size() > 0 || bus.fb_valid ||
              bus.db_valid || cycle - last_grant_any < 20000)) begin
        @(negedge clk);
        if ($test$plusargs("DRAIN_TRACE") && (cycle - drain_start) % 50000 == 0) drain_trace();
      end
      check(cycle - drain_start < 1_000_000, "traffic drained within 1,000,000 cycles");
    end

    // an on-chip flow with backlog, an open window and nothing in flight must have been granted
    begin
      int unsigned stranded;
      string first;
      stranded = 0;
      first = "";
      foreach (model.flows[f]) begin
        if (model.flows[f].live && model.backlog(f) > 0 && spill.get(f).on_chip &&
            model.flows[f].granted[0] == model.flows[f].completed[0]) begin
          stranded++;
          if (stranded <= 4) first = $sformatf("%s %0d (backlog %0d, last grant %0d)", first, f,
                                               model.backlog(f), last_grant_cycle.exists(f) ?
                                               last_grant_cycle[f] : 0);
        end
      end
      check(stranded == 0, $sformatf("%0d flows on chip with backlog and no grant after the drain:%s",
                                     stranded, first));
    end
    ack_all = 1'b0;
    expect_spill_idle(100000);
    compare_counters();
    $display("traffic: %0d events over %0d IDs, hit rate %0.2f%% (%0d misses by the model's residency)",
             fb_beats, ids, 100.0 * (1.0 - real'(fb_misses) / real'(fb_beats > 0 ? fb_beats : 1)),
             fb_misses);
    $display("traffic: %0d flows destroyed and created again under traffic", churned);
    $display("traffic: read latency at the port (address to last beat) mean %0.1f, max %0d cycles over %0d reads",
             real'(spill_host.fetch_cycles_sum) / real'(spill_host.spill_reads > 0 ? spill_host.spill_reads : 1),
             spill_host.fetch_cycles_max, spill_host.spill_reads);
    $display("traffic: miss to read address mean %0.1f, max %0d; miss to last read beat mean %0.1f, max %0d cycles over %0d fetches",
             real'(spill_host.miss_ar_sum) / real'(spill_host.miss_fetches > 0 ? spill_host.miss_fetches : 1),
             spill_host.miss_ar_max,
             real'(spill_host.miss_data_sum) / real'(spill_host.miss_fetches > 0 ? spill_host.miss_fetches : 1),
             spill_host.miss_data_max, spill_host.miss_fetches);
    $display("traffic: the longest miss was flow %0d, read done at cycle %0d", spill_host.miss_max_flow,
             spill_host.miss_max_cycle);
    check(miss_open.size() == 0, $sformatf("%0d misses without their read", miss_open.size()));
    $display("traffic: %0d misses checked, worst miss to read done %0d cycles (flow %0d), bound %0d",
             misses_checked, miss_worst, miss_worst_flow, MissCycles);
    $display("traffic: feedback accepted on %0.2f%% of offered cycles over %0d cycles",
             100.0 * real'(fb_taken_cycles - taken0) / real'(fb.offered_cycles - offered0 > 0 ?
                                                            fb.offered_cycles - offered0 : 1),
             cycle - start);
  endtask

  // Review R2-1 and S8: flow A with backlog and nothing in flight is evicted by an event for
  // flow B and must come back with no event or doorbell of its own.
  task automatic test_fetch_back();
    longint unsigned wb_cycle, fetch_cycle, bound, t0;
    int unsigned budget_cycles;
    base_setup(3, Rate100M, 8);
    spill_host.read_latency_max = FetchBackReadCycles;
    create(FlowB, 7);
    create(FlowA, 1);
    if (!flow_gen.exists(FlowA)) begin
      check(1'b0, "flow A created beside flow B");
      return;
    end
    acks_for[FlowA] = 1;
    ring_db(FlowA, 1 << 20);
    wait_granted(FlowA, 1024, 100000);
    wait_cycles(2 * ack_delay_cycles);
    check(model.flows[FlowA].granted[0] == model.flows[FlowA].completed[0],
          "flow A has nothing in flight before the evict");
    t0 = cycle;
    fb.queue.push_back(make_cnp(FlowB));
    wait_write_back(FlowA, t0, 20000, wb_cycle);
    grant_watch_from = wb_cycle + 1;
    first_grant_after.delete(FlowA);
    wait_fetch(FlowA, wb_cycle, FetchBackCycles + 1000, fetch_cycle);
    check(fetch_cycle != 0 && fetch_cycle - wb_cycle <= FetchBackCycles,
          $sformatf("flow A fetched back %0d cycles after its write-back, bound %0d",
                    fetch_cycle - wb_cycle, FetchBackCycles));

    // one grant spacing at 256 bytes and 100 Mb/s is about 7,900 cycles
    budget_cycles = 7900;
    bound = wb_cycle + FetchBackCycles + budget_cycles + 1000;
    while (!first_grant_after.exists(FlowA) && cycle < bound) @(negedge clk);
    check(first_grant_after.exists(FlowA),
          $sformatf("flow A granted again within %0d cycles of its write-back", bound - wb_cycle));
    if (first_grant_after.exists(FlowA)) begin
      $display("fetch-back: write-back at %0d, read done at %0d, next grant at %0d", wb_cycle,
               fetch_cycle, first_grant_after[FlowA]);
    end

    // the same with every packet lost: inflight is the work, and the timer was cancelled
    acks_for.delete(FlowA);
    wait_cycles(20000);
    check(model.flows[FlowA].granted[0] != model.flows[FlowA].completed[0], "flow A has bytes in flight");
    t0 = cycle;
    fb.queue.push_back(make_cnp(FlowB));
    wait_write_back(FlowA, t0, 20000, wb_cycle);
    wait_fetch(FlowA, wb_cycle, FetchBackCycles + 1000, fetch_cycle);
    check(fetch_cycle != 0 && fetch_cycle - wb_cycle <= FetchBackCycles,
          $sformatf("flow A with inflight fetched back %0d cycles after its write-back",
                    fetch_cycle - wb_cycle));
    compare_counters();
  endtask

  // Review R2-5 and S12: a flow spilled before a reset is never fetched after it.
  task automatic test_after_reset();
    longint unsigned wb_cycle, t0;
    bit [31:0] value;
    fb_desc_t late;
    db_desc_t dbl;
    base_setup(5);
    create(FlowB, 7);
    ring_db(FlowB, 1 << 20);
    wait_granted(FlowB, 4096, 50000);
    t0 = cycle;
    create(FlowA, 1);
    wait_write_back(FlowB, t0, 20000, wb_cycle);
    late = make_ack(FlowB);
    late.gen = 8'd7;

    // an event and a doorbell for flow A offered in every cycle from the release of rst_ni
    apply_reset(4);
    reads_seen = 0;
    grants = 0;
    granted_bytes.delete();
    dbl = '0;
    dbl.flow = 16'(FlowA);
    dbl.gen = 8'd1;
    dbl.count = 32'd8192;
    fb.queue.push_back(make_cnp(FlowA));
    fb.queue[0].gen = 8'd1;
    db.queue.push_back(dbl);

    // registers from the first cycle after the reset, before the sweep ends
    axil.read_value(RegSpillRetry, value);
    check(value == SpillRetryReset, $sformatf("SPILL_RETRY reads %0d after the reset", value));
    expect_reg(RegSpillStatus, 32'hFFFF_FFFF, 0, "SPILL_STATUS after the reset");
    expect_reg(RegSpillRecorded, 32'hFFFF_FFFF, 0, "SPILL_RECORDED after the reset");
    expect_reg(RegSpillError, 32'hFFFF_FFFF, 0, "SPILL_ERROR after the reset");
    begin
      bit [1:0] resp;
      axil.write(RegSpillBaseLo, SpillBase[31:0], resp);
      check(resp == 2'b00, $sformatf("SPILL_BASE_LO write during the sweep answers %0d", resp));
    end
    expect_reg(RegStatus, 32'h1, 0, "STATUS.init_done after the spill register accesses");
    wait_init();
    wait_quiet(1000);
    check(first_fb_transfer > status_zero_cycle,
          $sformatf("event taken at %0d, STATUS.init_done read 0 at %0d", first_fb_transfer,
                    status_zero_cycle));
    base_setup();
    create(100, 1);
    create(FlowA, 2);
    create(FlowB + 4096, 1);
    late.ts_echo = bus.time_ns[31:0] - 32'd2000;
    fb.queue.push_back(late);
    wait_quiet(1000);
    wait_cycles(3000);
    check(reads_seen == 0, $sformatf("%0d reads after the reset", reads_seen));
    check(granted_of(FlowB) == 0, "no grant names flow B after the reset");
    expect_counter(RejNoFlow, 2);
    expect_counter(CntDoorbellGen, 1);
    compare_counters();
  endtask

  // S1: a miss on flow A waits for its write-back's response, held for 2,000 cycles.
  task automatic test_s1();
    longint unsigned wb_cycle, r_cycle, b_cycle;
    base_setup();
    spill_host.hold_writes_until = '1;
    evict_a_by_create_b(wb_cycle);
    spill_host.hold_writes_until = cycle + 2000;
    b_cycle = spill_host.hold_writes_until;
    fb.queue.push_back(make_cnp(FlowA));
    wait_fetch(FlowA, wb_cycle, 20000, r_cycle);
    check(spill_host.last_ar_cycle.exists(FlowA) && spill_host.last_ar_cycle[FlowA] >= b_cycle,
          "read of flow A after its write-back's response");
    wait_cycles(2000);
    compare_counters();
  endtask

  // S2: events of flow A offered around its install keep arrival order. SEQ_AHEAD 1 makes any
  // reorder visible as a sequence-window reject.
  task automatic test_s2();
    longint unsigned wb_cycle, r_cycle;
    base_setup();
    reg_write(RegSeqAhead, 32'd1);
    evict_a_by_create_b(wb_cycle);
    spill_host.hold_reads_until = cycle + 1000;
    send_fb(make_cnp(FlowA));
    while (cycle < spill_host.hold_reads_until) @(negedge clk);
    while (!spill_host.last_r_cycle.exists(FlowA) || spill_host.last_r_cycle[FlowA] <= wb_cycle) begin
      @(negedge clk);
      if (cycle > wb_cycle + 30000) break;
    end
    for (int i = 0; i < 40; i++) begin
      @(negedge clk);
      #(SampleDelay + 2);
      fb.queue.push_back(make_cnp(FlowA));
    end
    wait_quiet(5000);
    wait_cycles(1000);
    expect_counter(RejSeqWindow, 0);
    compare_counters();
  endtask

  // S3: the held doorbell goes on top of the restored count, not the occupant's.
  task automatic test_s3();
    longint unsigned wb_cycle, t0;
    base_setup();
    create(FlowA, 1);
    acks_for[FlowA] = 1;
    ring_db(FlowA, 4096);
    wait_granted(FlowA, 4096, 50000);
    wait_cycles(2 * ack_delay_cycles);
    t0 = cycle;
    create(FlowB, 3);
    acks_for[FlowB] = 1;
    ring_db(FlowB, 100000);
    wait_write_back(FlowA, t0, 20000, wb_cycle);
    ring_db(FlowA, 8192);
    wait_granted(FlowA, 8192, 100000);
    wait_granted(FlowB, 100000, 200000);
    wait_cycles(5000);
    check(granted_of(FlowA) == 8192, $sformatf("flow A granted %0d, expected 8192", granted_of(FlowA)));
    check(granted_of(FlowB) == 100000, $sformatf("flow B granted %0d, expected 100000", granted_of(FlowB)));
    compare_counters();
  endtask

  // S4: held doorbells merge by the later count.
  task automatic test_s4();
    longint unsigned wb_cycle, t0;
    base_setup();
    create(FlowA, 1);
    ring_db(FlowA, 4096);
    wait_granted(FlowA, 4096, 50000);
    t0 = cycle;
    create(FlowB, 3);
    wait_write_back(FlowA, t0, 20000, wb_cycle);
    spill_host.hold_reads_until = cycle + 1500;
    ring_db(FlowA, 12288);
    ring_db(FlowA, 8192);
    wait_granted(FlowA, 12288, 100000);
    wait_cycles(20000);
    check(granted_of(FlowA) == 12288, $sformatf("flow A granted %0d, expected 12288", granted_of(FlowA)));
    compare_counters();
  endtask

  // S5: one SLVERR on the write-back; the retry writes the same record and the fetch installs
  // the state after the ACK.
  task automatic test_s5();
    longint unsigned wb_cycle, r_cycle;
    base_setup(3);
    spill_host.fail_writes[FlowA] = 1;
    evict_a_by_create_b(wb_cycle);
    wait_cycles(3000);
    check(spill_host.spill_writes >= 2, "write-back of flow A tried again");
    ring_db(FlowA, 8192);
    fb.queue.push_back(make_ack(FlowA));
    wait_fetch(FlowA, wb_cycle, 20000, r_cycle);
    wait_granted(FlowA, 8192, 100000);
    wait_cycles(5000);
    check(granted_of(FlowA) == 8192, $sformatf("flow A granted %0d, expected 8192", granted_of(FlowA)));
    expect_counter(CntHostErrors, 1);
    expect_counter(CntFlowsFailed, 0);
    compare_counters();
  endtask

  // Reads the ring up to RING_PROD and returns the flow-failed record of a flow.
  task automatic find_failure_record(int unsigned flow, output bit found, output bit [31:0] w[8]);
    bit [31:0] prod;
    bit [31:0] words[$][8];
    axil.read_value(RegRingProd, prod);
    spill_host.ring_records(int'(prod), words);
    found = 1'b0;
    foreach (words[i]) begin
      if (words[i][0][7:0] == 8'(RecordFlowFailed) && words[i][0][31:16] == 16'(flow)) begin
        found = 1'b1;
        w = words[i];
      end
    end
  endtask

  // S6: every try of the write-back fails with an ACK waiting on it.
  task automatic test_s6();
    longint unsigned wb_cycle;
    bit found;
    bit [31:0] w[8];
    spill_host.regions.push_back('{base: RingBase, size: 64'(32) << RingLog2});
    spill_host.regions.push_back('{base: IndexAddr, size: 64'd32});
    spill_host.ring_base = RingBase;
    spill_host.ring_bytes = 64'(32) << RingLog2;
    spill_host.index_addr = IndexAddr;
    base_setup(1);
    ring_setup();
    spill_host.fail_writes[FlowA] = 2;
    spill_host.hold_writes_until = '1;
    evict_a_by_create_b(wb_cycle);
    fb.queue.push_back(make_ack(FlowA));
    wait_quiet(2000);
    wait_cycles(200);
    spill_host.hold_writes_until = 0;
    wait_cycles(5000);
    check(!spill_host.last_ar_cycle.exists(FlowA), "no read of flow A's record");
    check(spill.state_of(FlowA) == IdFailed, "flow A failed in the model");
    expect_counter(CntParkedDropped, 1);
    expect_counter(CntHostErrors, 2);
    expect_counter(CntFlowsFailed, 1);
    expect_reg(RegSpillError, 32'h8001_FFFF, 32'h8001_0000 | FlowA, "SPILL_ERROR");
    expect_reg(RegIrqStatus, 32'h10, 32'h10, "IRQ_STATUS[4]");
    find_failure_record(FlowA, found, w);
    check(found, "flow-failed record of flow A in the ring");
    if (found) begin
      check(w[4] == 32'd2 && w[5] == 32'd4096 && w[1][7:0] == 8'd1,
            $sformatf("flow-failed record cause %0d count %0d gen %0d, expected 2, 4096, 1", w[4],
                      w[5], w[1][7:0]));
    end
    fb.queue.push_back(make_cnp(FlowA));
    ring_db(FlowA, 16384);
    wait_quiet(2000);
    wait_cycles(500);
    expect_counter(RejSpillFailed, 1);

    // the destroy of a failed ID ignores the generation and leaves the ID absent
    reads_seen = 0;
    run_command(make_cmd(CmdDestroy, FlowA, 8'h55, 0));
    fb.queue.push_back(make_cnp(FlowA));
    fb.queue[$].gen = 8'd1;
    wait_quiet(2000);
    wait_cycles(500);
    expect_counter(RejNoFlow, 1);
    create(FlowA, 2);
    granted_bytes.delete(FlowA);
    ring_db(FlowA, 4096);
    wait_granted(FlowA, 4096, 50000);
    wait_cycles(3000);
    check(granted_of(FlowA) == 4096, $sformatf("new flow A granted %0d, expected 4096",
                                               granted_of(FlowA)));
    check(spill_host.last_ar_cycle.exists(FlowA) == 0, "no read of flow A's record");
    compare_counters();
  endtask

  // S7: both tries of the read fail with two events parked.
  task automatic test_s7();
    longint unsigned wb_cycle;
    int unsigned others[$];
    base_setup(1);
    for (int i = 0; i < 8; i++) begin
      others.push_back(200 + i);
      create(200 + i, 1);
    end
    evict_a_by_create_b(wb_cycle);
    wait_cycles(1000);
    spill_host.fail_reads[FlowA] = 2;
    spill_host.hold_reads_until = cycle + 500;
    fb.queue.push_back(make_cnp(FlowA));
    fb.queue.push_back(make_cnp(FlowA));
    foreach (others[i]) ring_db(others[i], 65536);
    wait_quiet(2000);
    wait_cycles(5000);
    expect_counter(CntParkedDropped, 2);
    expect_counter(CntFlowsFailed, 1);
    expect_reg(RegSpillStatus, 32'h01FF_0000, 0, "SPILL_STATUS parked events");
    expect_reg(RegSpillError, 32'h8001_FFFF, 32'h8000_0000 | FlowA, "SPILL_ERROR");
    wait_granted(others[7], 65536, 200000);
    foreach (others[i]) begin
      check(granted_of(others[i]) == 65536, $sformatf("flow %0d granted %0d of 65536", others[i],
                                                     granted_of(others[i])));
    end
    fb.queue.push_back(make_cnp(FlowA));
    wait_quiet(2000);
    wait_cycles(500);
    expect_counter(RejSpillFailed, 1);
    compare_counters();
  endtask

  // S9: a destroy pushed while flow A's read is held completes only after the install and the
  // replay of its parked event.
  task automatic test_s9();
    longint unsigned wb_cycle, r_cycle;
    bit [1:0] resp;
    base_setup();
    evict_a_by_create_b(wb_cycle);
    wait_cycles(1000);
    spill_host.hold_reads_until = cycle + 3000;
    fb.queue.push_back(make_cnp(FlowA));
    wait_quiet(2000);
    push_command(make_cmd(CmdDestroy, FlowA, 1, 0), resp);
    check(resp == 2'b00, "destroy pushed");
    collect(1, 20000);
    check(spill_host.last_r_cycle.exists(FlowA) && spill_host.last_r_cycle[FlowA] < last_cpl_cycle,
          "destroy completed after flow A's read data");
    fb.queue.push_back(make_cnp(FlowA));
    fb.queue[$].gen = 8'd1;
    wait_quiet(2000);
    wait_cycles(500);
    expect_counter(RejNoFlow, 1);
    compare_counters();
  endtask

  // S10: destroy and create of flow A while its write-back's response is held. The destroy
  // fetches flow A, so both commands complete only after the response.
  task automatic test_s10();
    longint unsigned wb_cycle, r_cycle, release_cycle, t0, destroy_cpl;
    bit [1:0] resp;
    base_setup();
    spill_host.hold_writes_until = '1;
    evict_a_by_create_b(wb_cycle);
    push_command(make_cmd(CmdDestroy, FlowA, 1, 0), resp);
    check(resp == 2'b00, "destroy pushed");
    push_command(make_cmd(CmdCreate, FlowA, 2, 0), resp);
    check(resp == 2'b00, "create pushed");
    wait_cycles(500);
    release_cycle = cycle + 2000;
    spill_host.hold_writes_until = release_cycle;
    collect(1, 50000);
    destroy_cpl = last_cpl_cycle;
    collect(1, 50000);
    check(destroy_cpl >= release_cycle, $sformatf("destroy completed at %0d, write response held until %0d",
                                                  destroy_cpl, release_cycle));
    check(last_cpl_cycle >= release_cycle, $sformatf("create completed at %0d, write response held until %0d",
                                                     last_cpl_cycle, release_cycle));
    check(spill_host.last_r_cycle.exists(FlowA) && spill_host.last_r_cycle[FlowA] > release_cycle,
          "destroy fetched flow A after the write response");
    granted_bytes.delete(FlowA);
    ring_db(FlowA, 4096);
    wait_granted(FlowA, 4096, 50000);
    wait_quiet(2000);
    t0 = cycle;
    fb.queue.push_back(make_cnp(FlowB));
    wait_write_back(FlowA, t0, 20000, wb_cycle);
    ring_db(FlowA, 8192);
    wait_fetch(FlowA, wb_cycle, 20000, r_cycle);
    wait_granted(FlowA, 8192, 100000);
    wait_cycles(5000);
    check(granted_of(FlowA) == 8192, $sformatf("new flow A granted %0d, expected 8192", granted_of(FlowA)));
    compare_counters();
  endtask

  // S11: a reset with a fetch and a write-back outstanding.
  task automatic test_s11();
    longint unsigned wb_cycle, t0, r_cycle;
    base_setup();
    create(FlowA, 1);
    create(300, 1);
    create(300 + 4096, 1);
    ring_db(FlowA, 8192);
    wait_granted(FlowA, 4096, 50000);
    spill_host.hold_writes_until = '1;
    spill_host.hold_reads_until = '1;
    t0 = cycle;
    create(FlowB, 3);
    fb.queue.push_back(make_cnp(300));
    wait_write_back(FlowA, t0, 20000, wb_cycle);
    wait_cycles(500);
    apply_reset(6);
    spill_host.hold_writes_until = 0;
    spill_host.hold_reads_until = 0;
    wait_init();
    fb.queue.push_back(make_cnp(FlowA));
    fb.queue[0].gen = 8'd1;
    wait_quiet(1000);
    wait_cycles(200);
    expect_counter(RejNoFlow, 1);
    base_setup();
    granted_bytes.delete();
    create(FlowA, 4);
    ring_db(FlowA, 4096);
    wait_granted(FlowA, 4096, 50000);
    t0 = cycle;
    create(FlowB, 5);
    wait_write_back(FlowA, t0, 20000, wb_cycle);
    ring_db(FlowA, 8192);
    wait_fetch(FlowA, wb_cycle, 20000, r_cycle);
    wait_granted(FlowA, 8192, 100000);
    wait_cycles(5000);
    check(granted_of(FlowA) == 8192, $sformatf("flow A granted %0d, expected 8192", granted_of(FlowA)));
    compare_counters();
  endtask

  // S13: a destroyed ID that was spilled is never fetched.
  task automatic test_s13();
    longint unsigned wb_cycle;
    base_setup();
    evict_a_by_create_b(wb_cycle);
    wait_cycles(1000);
    destroy(FlowA);
    reads_seen = 0;
    fb.queue.push_back(make_cnp(FlowA));
    fb.queue[$].gen = 8'd1;
    db.queue.push_back('{reserved: 8'd0, gen: 8'd1, flow: 16'(FlowA), count: 32'd8192});
    wait_quiet(2000);
    wait_cycles(2000);
    check(reads_seen == 0, $sformatf("%0d reads after the destroy", reads_seen));
    expect_counter(RejNoFlow, 1);
    expect_counter(CntDoorbellGen, 1);
    compare_counters();
  endtask

  // Flow A, back on chip, is evicted again by a miss on flow B.
  task automatic evict_a_by_miss_b();
    longint unsigned t0, wb_cycle;
    t0 = cycle;
    fb.queue.push_back(make_cnp(FlowB));
    wait_write_back(FlowA, t0, 20000, wb_cycle);
    wait_quiet(2000);
    wait_cycles(500);
  endtask

  // A command on flow A while it is off chip: a read of its record must come between the push
  // and the completion.
  task automatic offchip_command(cmd_t c);
    longint unsigned push_cycle;
    bit [1:0] resp;
    check(!spill.get(FlowA).on_chip, $sformatf("flow A off chip before the %s", c.op.name()));
    push_cycle = cycle;
    push_command(c, resp);
    check(resp == 2'b00, "command push accepted");
    if (resp != 2'b00) return;
    collect(1, 50000);
    check(spill_host.last_r_cycle.exists(FlowA) && spill_host.last_r_cycle[FlowA] > push_cycle &&
              spill_host.last_r_cycle[FlowA] < last_cpl_cycle,
          $sformatf("%s of flow A pushed at %0d and completion read at %0d, read data at %0d",
                    c.op.name(), push_cycle, last_cpl_cycle,
                    spill_host.last_r_cycle.exists(FlowA) ? spill_host.last_r_cycle[FlowA] : 0));
  endtask

  // Modify and destroy of flow A while it is off chip, with the right and a wrong generation.
  // Each is carried out on the fetched flow, and none of these fetches counts as a miss or a
  // fetch-back.
  task automatic test_offchip_cmd();
    longint unsigned wb_cycle;
    bit [31:0] miss_before, scan_before, miss_after, scan_after;
    int unsigned misses;
    base_setup();
    load_profile(1, make_profile(Rate800G, Rate800G, 10, 0));
    evict_a_by_create_b(wb_cycle);
    read_counter(CntMissFetches, miss_before);
    read_counter(CntScanFetches, scan_before);
    misses = 0;

    offchip_command(make_cmd(CmdModify, FlowA, 2, 1));
    evict_a_by_miss_b();
    misses++;

    // profile 1 grants 1 KB at a time, so the modify shows in every later budget
    offchip_command(make_cmd(CmdModify, FlowA, 1, 1));
    ring_db(FlowA, 4096 + 8192);
    wait_granted(FlowA, 4096 + 8192, 100000);
    wait_cycles(2 * ack_delay_cycles);
    wait_quiet(10000);
    check(granted_of(FlowA) == 4096 + 8192, $sformatf("flow A granted %0d, expected %0d",
                                                      granted_of(FlowA), 4096 + 8192));
    evict_a_by_miss_b();
    misses++;

    offchip_command(make_cmd(CmdDestroy, FlowA, 9, 0));
    evict_a_by_miss_b();
    misses++;

    offchip_command(make_cmd(CmdDestroy, FlowA, 1, 0));
    reads_seen = 0;
    fb.queue.push_back(make_cnp(FlowA));
    fb.queue[$].gen = 8'd1;
    db.queue.push_back('{reserved: 8'd0, gen: 8'd1, flow: 16'(FlowA), count: 32'd65536});
    wait_quiet(2000);
    wait_cycles(2000);
    check(reads_seen == 0, $sformatf("%0d reads after the destroy", reads_seen));
    expect_counter(RejNoFlow, 1);
    expect_counter(CntDoorbellGen, 1);
    read_counter(CntMissFetches, miss_after);
    read_counter(CntScanFetches, scan_after);
    check(miss_after - miss_before == misses, $sformatf("COUNTER[40] rose by %0d, expected %0d",
                                                        miss_after - miss_before, misses));
    check(scan_after == scan_before, $sformatf("COUNTER[41] rose by %0d, expected 0",
                                               scan_after - scan_before));
    compare_counters();
  endtask

  // An ID reused across a spill: events and doorbells of the old generation reach the new flow
  // neither on chip nor through its fetch.
  task automatic test_reuse();
    longint unsigned wb_cycle, t0, r_cycle;
    fb_desc_t old;
    base_setup();
    evict_a_by_create_b(wb_cycle);
    destroy(FlowA);
    create(FlowA, 2);
    granted_bytes.delete(FlowA);

    // old generation on chip
    old = make_cnp(FlowA);
    old.gen = 8'd1;
    fb.queue.push_back(old);
    fb.queue.push_back(make_cnp(FlowA));
    db.queue.push_back('{reserved: 8'd0, gen: 8'd1, flow: 16'(FlowA), count: 32'd65536});
    wait_quiet(2000);
    wait_cycles(500);
    expect_counter(RejGen, 1);
    expect_counter(CntDoorbellGen, 1);

    // old generation off chip: the event misses and is rejected after the install
    t0 = cycle;
    fb.queue.push_back(make_cnp(FlowB));
    wait_write_back(FlowA, t0, 20000, wb_cycle);
    wait_quiet(2000);
    spill_host.hold_reads_until = cycle + 1000;
    old = make_cnp(FlowA);
    old.gen = 8'd1;
    fb.queue.push_back(old);
    fb.queue.push_back(make_cnp(FlowA));
    wait_fetch(FlowA, wb_cycle, 20000, r_cycle);
    ring_db(FlowA, 8192);
    wait_granted(FlowA, 8192, 100000);
    wait_cycles(5000);
    check(granted_of(FlowA) == 8192, $sformatf("new flow A granted %0d, expected 8192",
                                               granted_of(FlowA)));
    expect_counter(RejGen, 2);
    compare_counters();
  endtask

  // A late doorbell of an older generation meets a held doorbell of flow B in host memory. Its
  // count is ahead, and it must neither replace the held count nor be lost: the held 8,192
  // bytes are granted, and the late doorbell is rejected by generation after the install.
  task automatic test_held_gen();
    longint unsigned wb_cycle, t0;
    base_setup();
    create(FlowB, 2);
    destroy(FlowB);
    create(FlowB, 3);
    t0 = cycle;
    create(FlowA, 1);  // evicts B
    wait_write_back(FlowB, t0, 20000, wb_cycle);
    wait_quiet(2000);
    spill_host.hold_reads_until = cycle + 1500;
    ring_db(FlowB, 8192);
    db.queue.push_back('{reserved: 8'd0, gen: 8'd2, flow: 16'(FlowB), count: 32'd12288});
    wait_granted(FlowB, 8192, 100000);
    wait_quiet(20000);
    wait_cycles(5000);
    check(granted_of(FlowB) == 8192, $sformatf("flow B granted %0d, expected 8192",
                                               granted_of(FlowB)));
    expect_counter(CntDoorbellGen, 1);
    compare_counters();
  endtask

  // Commands, events and doorbells are judged by ID, not by slot: flow 4,101 is absent while
  // flow 5 holds slot 5, and a create into a slot whose flow was destroyed evicts nothing.
  task automatic test_by_id();
    fb_desc_t d;
    base_setup();
    create(FlowA, 1);
    ring_db(FlowA, 4096);
    wait_granted(FlowA, 4096, 50000);
    wait_quiet(2000);
    run_command(make_cmd(CmdModify, FlowB, 1, 0));
    run_command(make_cmd(CmdDestroy, FlowB, 1, 0));
    run_command(make_cmd(CmdCreate, FlowA, 2, 0));
    d = make_cnp(FlowB);
    d.gen = 8'd1;
    fb.queue.push_back(d);
    db.queue.push_back('{reserved: 8'd0, gen: 8'd1, flow: 16'(FlowB), count: 32'd65536});
    wait_quiet(2000);
    wait_cycles(500);
    expect_counter(RejNoFlow, 1);
    expect_counter(CntDoorbellGen, 1);

    destroy(FlowA);
    create(FlowB, 3);
    ring_db(FlowB, 8192);
    d = make_cnp(FlowA);
    d.gen = 8'd1;
    fb.queue.push_back(d);
    wait_granted(FlowB, 8192, 50000);
    wait_quiet(2000);
    wait_cycles(3000);
    check(granted_of(FlowB) == 8192, $sformatf("flow B granted %0d, expected 8192", granted_of(FlowB)));
    check(reads_seen == 0 && spill_host.spill_writes == 0,
          $sformatf("%0d reads and %0d write-backs, expected none", reads_seen, spill_host.spill_writes));
    expect_counter(RejNoFlow, 2);
    compare_counters();
  endtask

  // Back-pressure: 300 events for 20 flows that are all off chip, offered back to back while
  // their reads are held. The first 16 flows take every fetch entry and 256 of their events fill
  // the park entries, so the stream must stall, and no event may be lost.
  task automatic test_backpressure();
    int unsigned flows[$];
    bit [31:0] status, held_cycles;
    longint unsigned t0, wb_cycle;
    base_setup();
    for (int i = 0; i < 20; i++) flows.push_back(10 + i);
    foreach (flows[i]) create(flows[i], 1);
    foreach (flows[i]) begin
      t0 = cycle;
      create(flows[i] + NumSlots, 2);
      wait_write_back(flows[i], t0, 20000, wb_cycle);
    end
    wait_cycles(500);

    spill_host.hold_reads_until = cycle + 4000;
    for (int r = 0; r < 17; r++) for (int i = 0; i < 16; i++) fb.queue.push_back(make_cnp(flows[i]));
    for (int r = 0; r < 7; r++) for (int i = 16; i < 20; i++) fb.queue.push_back(make_cnp(flows[i]));
    wait_cycles(3000);
    axil.read_value(RegSpillStatus, status);
    check(status[4:0] == 5'd16 && status[24:16] == 9'd256,
          $sformatf("SPILL_STATUS %h while the reads are held, expected 16 fetch entries and 256 parked events",
                    status));
    check(fb.queue.size() > 0, "the stream was held while fetch and park entries were exhausted");
    wait_quiet(50000);
    wait_cycles(3000);
    read_counter(CntFbHeld, held_cycles);
    check(held_cycles > 0 && 64'(held_cycles) <= fb.ready_low_cycles,
          $sformatf("COUNTER[46] = %0d, s_fb_tready_o low in %0d cycles", held_cycles, fb.ready_low_cycles));
    expect_counter(CntEvents, model.counter_value(CntEvents));
    expect_spill_idle(20000);
    compare_counters();
    $display("backpressure: 300 events, COUNTER[46] %0d, ready low %0d cycles", held_cycles,
             fb.ready_low_cycles);
  endtask

  // Backlogged flows of one slot with no ACKs and a window that does not close within the run.
  // Only the fetch-back scanner swaps them, and a write-back must come at least
  // ResidencyCycles after the flow's read. The install is after the read and the evict before
  // the write-back, so the check can pass a swap that falls short by the install and the rows.
  task automatic residency_run(int unsigned slot, int unsigned n, longint unsigned run_cycles);
    int unsigned ids[$];
    longint unsigned read_seen[int unsigned];
    longint unsigned wb_seen[int unsigned];
    longint unsigned grants0[int unsigned];
    longint unsigned start, total, swaps, gap_min;
    longint unsigned rotation, held_min;
    real bound_share, share_min;
    for (int k = 0; k < n; k++) ids.push_back(slot + 4096 * k);
    foreach (ids[i]) create(ids[i], 1);
    foreach (ids[i]) ring_db(ids[i], 32'h4000_0000);
    wait_cycles(20000);
    foreach (ids[i]) begin
      read_seen[ids[i]] = spill_host.last_r_cycle.exists(ids[i]) ? spill_host.last_r_cycle[ids[i]] : 0;
      wb_seen[ids[i]] = spill_host.last_wb_cycle.exists(ids[i]) ? spill_host.last_wb_cycle[ids[i]] : 0;
      grants0[ids[i]] = grant_count.exists(ids[i]) ? grant_count[ids[i]] : 0;
    end
    start = cycle;
    swaps = 0;
    gap_min = '1;
    while (cycle - start < run_cycles) begin
      @(negedge clk);
      foreach (ids[i]) begin
        int unsigned f;
        f = ids[i];
        if (spill_host.last_wb_cycle.exists(f) && spill_host.last_wb_cycle[f] != wb_seen[f]) begin
          wb_seen[f] = spill_host.last_wb_cycle[f];
          if (read_seen[f] != 0 && read_seen[f] < wb_seen[f]) begin
            swaps++;
            if (wb_seen[f] - read_seen[f] < gap_min) gap_min = wb_seen[f] - read_seen[f];
            check(wb_seen[f] - read_seen[f] >= ResidencyCycles,
                  $sformatf("flow %0d written back %0d cycles after its read, residency %0d", f,
                            wb_seen[f] - read_seen[f], ResidencyCycles));
          end
        end
        if (spill_host.last_r_cycle.exists(f)) read_seen[f] = spill_host.last_r_cycle[f];
      end
    end
    total = 0;
    foreach (ids[i]) if (!grant_count.exists(ids[i])) grant_count[ids[i]] = 0;
    foreach (ids[i]) total += grant_count[ids[i]] - grants0[ids[i]];
    // Each flow is on chip for at least floor((T - D) / C) residencies of D cycles, and with
    // equal rates its share of the grants is at least that part of the run. C and D take the
    // lanes' part inside JobCycles, as scan_pass does.
    rotation = n * (2 * ResidencyCycles + scan_pass(n - 1));
    held_min = ResidencyCycles + 1 - JobCycles;
    bound_share = real'(((run_cycles - held_min) / rotation) * held_min) / real'(run_cycles);
    check(bound_share > 0.0, $sformatf("run of %0d cycles too short for %0d flows", run_cycles, n));
    share_min = 1.0;
    foreach (ids[i]) begin
      real share;
      share = real'(grant_count[ids[i]] - grants0[ids[i]]) / real'(total > 0 ? total : 1);
      if (share < share_min) share_min = share;
      check(share >= bound_share, $sformatf("flow %0d of %0d on slot %0d: %0.2f%% of %0d grants, bound %0.2f%%",
                                            ids[i], n, slot, 100.0 * share, total, 100.0 * bound_share));
    end
    check(swaps >= n, $sformatf("%0d swaps of %0d flows in %0d cycles", swaps, n, run_cycles));
    $display("residency: %0d flows on slot %0d, %0d cycles: %0d swaps, shortest read to write-back %0d cycles, %0d grants, smallest share %0.2f%% (bound %0.2f%%, long-run %0.2f%%)",
             n, slot, run_cycles, swaps, gap_min, total, 100.0 * share_min, 100.0 * bound_share,
             100.0 * real'(held_min) / real'(rotation));
    foreach (ids[i]) destroy(ids[i]);
  endtask

  task automatic test_residency();
    profile_t p;
    spill_setup(3);
    p = make_profile(Rate100G, Rate100G, 12, 0);
    p.wnd_init = p.wnd_ceil;
    load_profile(0, p);
    spill_host.read_latency_min = 20;
    spill_host.read_latency_max = FetchBackReadCycles;
    residency_run(7, 2, 300000);
    residency_run(9, 8, 600000);
    compare_counters();
  endtask

  // The fetch-back bound with FetchBackFlows recorded flows and every read answered in
  // FetchBackReadCycles. Flows with backlog in slots 0 to 1,023 are evicted by creates while
  // read data is held back, so all of them are recorded when the host starts answering, and
  // each read must end within FetchBackCycles of that.
  task automatic test_fetch_back_many();
    longint unsigned wb_at[int unsigned];
    longint unsigned worst, sum, start, reads_let_go;
    int unsigned done;
    bit [1:0] resp;
    bit [31:0] recorded;
    base_setup(3, Rate100M, 8);
    spill_host.read_latency_min = FetchBackReadCycles;
    spill_host.read_latency_max = FetchBackReadCycles;
    for (int unsigned b = 0; b < FetchBackFlows; b += 16) begin
      for (int unsigned f = b; f < b + 16; f++) begin
        push_command(make_cmd(CmdCreate, f, 1, 0), resp);
        check(resp == 2'b00, "create push");
      end
      collect(16);
    end
    for (int unsigned f = 0; f < FetchBackFlows; f++) ring_db(f, 1 << 20);
    wait_quiet(100000);
    wait_cycles(2000);
    start = cycle;
    spill_host.hold_reads_until = '1;
    for (int unsigned b = 0; b < FetchBackFlows; b += 16) begin
      for (int unsigned f = b; f < b + 16; f++) begin
        push_command(make_cmd(CmdCreate, f + 4096, 1, 0), resp);
        check(resp == 2'b00, "create push");
      end
      collect(16);
    end
    for (int unsigned f = 0; f < FetchBackFlows; f++) begin
      longint unsigned at;
      wait_write_back(f, start, 20000, at);
      if (at != 0) wb_at[f] = at;
    end
    wait_cycles(1000);
    axil.read_value(RegSpillRecorded, recorded);
    check(recorded + FetchBackMax >= FetchBackFlows,
          $sformatf("SPILL_RECORDED %0d when reads are let go, expected %0d less at most %0d taken",
                    recorded, FetchBackFlows, FetchBackMax));
    reads_let_go = cycle;
    spill_host.hold_reads_until = cycle;
    worst = 0;
    sum = 0;
    done = 0;
    while (done < wb_at.size() && cycle - reads_let_go < 4 * FetchBackCycles) begin
      wait_cycles(64);
      done = 0;
      foreach (wb_at[f]) if (spill_host.last_r_cycle.exists(f) && spill_host.last_r_cycle[f] > wb_at[f]) done++;
    end
    foreach (wb_at[f]) begin
      if (spill_host.last_r_cycle.exists(f) && spill_host.last_r_cycle[f] > wb_at[f]) begin
        longint unsigned lat;
        lat = spill_host.last_r_cycle[f] - reads_let_go;
        sum += lat;
        if (lat > worst) worst = lat;
        check(lat <= FetchBackCycles, $sformatf("flow %0d fetched back %0d cycles after the reads were let go, bound %0d",
                                                f, lat, FetchBackCycles));
      end else begin
        check(1'b0, $sformatf("flow %0d not fetched back", f));
      end
    end
    $display("fetch-back: %0d flows recorded (SPILL_RECORDED %0d, the rest held in fetch entries), reads of %0d cycles: release to read done mean %0.1f, worst %0d cycles (bound %0d)",
             wb_at.size(), recorded, FetchBackReadCycles,
             real'(sum) / real'(wb_at.size() > 0 ? wb_at.size() : 1), worst, FetchBackCycles);
    wait_cycles(2000);
    expect_reg(RegSpillRecorded, 32'hFFFF_FFFF, 0, "SPILL_RECORDED");
  endtask

  // WRITE-BACKS AND RING RECORDS TOGETHER
  // Evictions between the two flows of each slot pair write back on ID 0 while trace and
  // flow-failed records go to the ring on ID 1. Every record read from the ring must match one
  // accepted event or one failed flow, once.
  localparam int unsigned TraceSample = 3;

  function automatic trace_event_t trace_event_of(fb_desc_t d);
    trace_event_t e;
    atr_model_flow f;
    f = model.flows[int'(d.flow)];
    e.gen = d.gen;
    e.path = d.path;
    e.t_ns = bus.time_ns;
    e.index = 0;
    e.spell = 0;
    e.choices = 3'b001;
    e.payload = '{d.pos, 32'(f.rtt[d.path].srtt), 32'(f.cwnd[d.path]), f.flow_rate};
    e.payload_mask = '{32'hFFFF_FFFF, 32'h0FFF_FFFF, 32'h00FF_FFFF, 32'hFFFF_FFFF};
    return e;
  endfunction

  function automatic void trace_candidate(fb_desc_t d);
    ring.add_event(int'(d.flow), trace_event_of(d));
  endfunction

  // The parked events replay after every later event offered, so they are counted last, in
  // their own beat order, under the same value.
  function automatic void count_deferred();
    foreach (trace_deferred[i]) begin
      trace_count++;
      if (trace_count % trace_every == 0) begin
        ring.add_event(int'(trace_deferred[i].flow), trace_deferred_event[i]);
      end
    end
    trace_deferred.delete();
    trace_deferred_event.delete();
  endfunction

  bit [31:0] ring_cons = 0;
  int unsigned failure_records[int unsigned];

  task automatic consume_ring();
    bit [31:0] prod;
    axil.read_value(RegRingProd, prod);
    check(prod - ring_cons <= (32'd1 << RingLog2), $sformatf("RING_PROD %0d, consumed %0d", prod,
                                                             ring_cons));
    while (ring_cons != prod) begin
      longint unsigned line;
      bit [255:0] rec;
      line = (RingBase + 32 * longint'(ring_cons % (32'd1 << RingLog2))) >> 5;
      rec = spill_host.mem.exists(line) ? spill_host.mem[line] : '0;
      if (rec[7:0] == 8'd5 && !rec[8]) begin
        ring.take(rec, spill_host.mem_ns.exists(line) ? spill_host.mem_ns[line] : 0);
      end else if (rec[7:0] == 8'(RecordFlowFailed) && !rec[8]) begin
        int unsigned f;
        f = int'(rec[31:16]);
        if (!failure_records.exists(f)) failure_records[f] = 0;
        failure_records[f]++;
        check(rec[39:32] == 8'd1 && rec[159:128] == 32'd2 && rec[191:160] == 32'd4096,
              $sformatf("flow-failed record of flow %0d: gen %0d cause %0d count %0d, expected 1, 2, 4096",
                        f, rec[39:32], rec[159:128], rec[191:160]));
      end else begin
        check(1'b0, $sformatf("ring record %0d of type %0d flag %0d flow %0d, expected trace or flow-failed",
                              ring_cons, rec[7:0], rec[8], rec[31:16]));
      end
      ring_cons++;
    end
    axil.write_ok(RegRingCons, ring_cons);
  endtask

  task automatic test_wb_ring();
    int unsigned pairs, rounds, fails, fail_ids[$];
    bit [31:0] value, traced, dropped, accepted, delivered;
    longint unsigned t0, wb_before;
    if (!$value$plusargs("PAIRS=%d", pairs)) pairs = 64;
    if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 3000;
    if (!$value$plusargs("FAILS=%d", fails)) fails = 4;
    ring_model_setup();
    base_setup(1);
    ring_setup();
    axil.write_ok(RegTelSample, TraceSample);

    // both flows of each pair, the second create evicting the first
    for (int unsigned i = 0; i < pairs; i++) begin
      create(i, 1);
      create(i + 4096, 1);
      acks_for[i] = 1;
      acks_for[i + 4096] = 1;
    end
    for (int unsigned j = 0; j < fails; j++) fail_ids.push_back(pairs + j);
    foreach (fail_ids[j]) begin
      create(fail_ids[j], 1);
      ring_db(fail_ids[j], 4096);
    end
    wb_before = spill_host.spill_writes;

    // A doorbell and four events on a random flow of the pairs in each round, so that the
    // first event misses and evicts the other flow of the pair while the rest hit.
    t0 = cycle;
    for (int unsigned k = 0; k < rounds; k++) begin
      int unsigned f;
      f = $urandom_range(pairs - 1) + ($urandom_range(1) ? 4096 : 0);
      if (flow_gen.exists(f) && !cmd_busy.exists(f)) begin
        ring_db(f, 32'(model.flows[f].prod) + 4096);
        for (int e = 0; e < 4; e++) fb.queue.push_back(make_cnp(f));
      end
      // the flows that fail are evicted in mid-traffic, every try of their write-back failing
      if (k == rounds / 2) begin
        foreach (fail_ids[j]) begin
          bit [1:0] resp;
          spill_host.fail_writes[fail_ids[j]] = 2;
          push_command(make_cmd(CmdCreate, fail_ids[j] + 4096, 1, 0), resp);
          check(resp == 2'b00, "create push");
        end
      end
      if (k % 100 == 99) consume_ring();
      if (fb.queue.size() > 32 || db.queue.size() > 32) begin
        while (fb.queue.size() > 8 || db.queue.size() > 8) @(negedge clk);
      end
    end
    collect(fail_ids.size(), 500000);
    wait_quiet(200000);
    t0 = cycle;
    while ((acks.size() > 0 || cycle - last_grant_any < 5000) && cycle - t0 < 500000) begin
      @(negedge clk);
    end
    check(cycle - t0 < 500000, "grants and ACKs ended within 500,000 cycles");
    expect_spill_idle(200000);
    wait_cycles(2000);
    consume_ring();
    axil.read_value(RegRingStatus, value);
    check(value[1] == 1'b0 && value[8:2] == 0 && !value[10],
          $sformatf("RING_STATUS %h after the drain, expected no error and an empty queue", value));

    // every record once, every sample delivered or counted as dropped
    read_counter(CntEvents, accepted);
    read_counter(CntTraceDropped, dropped);
    read_counter(CntRingRecords, delivered);
    traced = 32'(ring.traces);
    $display("wb_ring: %0d write-backs, %0d host errors, %0d write responses and %0d reads answered out of order",
             spill_host.spill_writes - wb_before, spill_host.spill_errors, spill_host.reordered, spill_host.reads_reordered);
    $display("wb_ring: %0d accepted events, %0d trace records read, %0d dropped, %0d records delivered",
             accepted, traced, dropped, delivered);
    check(ring.mismatches == 0, $sformatf("%0d trace records match no accepted event", ring.mismatches));
    check(traced + dropped == accepted / TraceSample,
          $sformatf("%0d trace records and %0d dropped for %0d accepted events, one in %0d", traced,
                    dropped, accepted, TraceSample));
    check(delivered == ring_cons, $sformatf("COUNTER[34] %0d, %0d records read", delivered,
                                            ring_cons));
    expect_counter(CntRingErrors, 0);
    foreach (fail_ids[j]) begin
      check(failure_records.exists(fail_ids[j]) && failure_records[fail_ids[j]] == 1,
            $sformatf("flow-failed records of flow %0d: %0d, expected 1", fail_ids[j],
                      failure_records.exists(fail_ids[j]) ? failure_records[fail_ids[j]] : 0));
      check(spill.state_of(fail_ids[j]) == IdFailed, $sformatf("flow %0d failed in the model", fail_ids[j]));
    end
    check(failure_records.size() == fail_ids.size(),
          $sformatf("flow-failed records for %0d flows, expected %0d", failure_records.size(), fail_ids.size()));
    check(spill_host.spill_writes - wb_before > 2 * pairs && traced > 100,
          "write-backs and trace records under traffic");
    if (spill_host.mode == HostReorder) check(spill_host.reordered > 0, "write responses returned out of order");
    compare_counters();
  endtask

  // SAMPLING WITH PARKED EVENTS
  // Trace sampling while misses park events behind events of flows on chip. Each round parks
  // three notifications of an evicted flow, writes TEL_SAMPLE up to twice while they wait,
  // sends notifications of flows on chip and then releases the read and waits until the
  // parked ones have replayed.
  // Unparked events are counted in beat order as they leave the lane, and the parked ones
  // after them, each under the value of its beat, or under the value before the one in force
  // when two writes have taken effect since its beat. Every notification carries its own pos,
  // so a trace record matches one event only.
  bit sampling = 1'b0;
  typedef struct {
    int unsigned  flow;
    trace_event_t e;
    int unsigned  setting;  // TEL_SAMPLE writes before its beat
    bit           parked;
  } sample_event_t;
  sample_event_t round_events[$];
  int unsigned sample_settings[$];  // TEL_SAMPLE after reset and after each write
  int unsigned sample_current_setting = 0;
  int unsigned sample_spell_of[int unsigned];
  int unsigned sample_spell_value[$];
  int unsigned sample_spell_count[$];
  int unsigned sample_current_spell = 0;
  int unsigned sample_previous_spell = 0;
  longint unsigned samples_due = 0;
  longint unsigned parked_accepted = 0;
  longint unsigned parked_under_previous = 0;
  bit [31:0] next_cnp_pos = 32'd1000;

  function automatic void sample_note(fb_desc_t d, bit parked);
    sample_event_t x;
    atr_model_flow f;
    f = model.flows[int'(d.flow)];
    x.flow = int'(d.flow);
    x.e.gen = d.gen;
    x.e.path = d.path;
    x.e.t_ns = bus.time_ns;
    x.e.index = 0;
    x.e.spell = 0;
    x.e.choices = 3'b001;
    x.e.payload = '{d.pos, 32'(f.rtt[d.path].srtt), 32'(f.cwnd[d.path]), f.flow_rate};
    x.e.payload_mask = '{32'hFFFF_FFFF, 32'h0FFF_FFFF, 32'h00FF_FFFF, 32'hFFFF_FFFF};
    x.setting = sample_settings.size() - 1;
    x.parked = parked;
    round_events.push_back(x);
  endfunction

  // One accepted event leaving the lane, with the latest TEL_SAMPLE write at that time.
  function automatic void sample_decide(sample_event_t x, int unsigned latest);
    int unsigned spell;
    if (latest != sample_current_setting && x.setting == latest) begin
      for (int unsigned k = sample_current_setting + 1; k < latest; k++) begin
        sample_spell_of[k] = sample_current_spell;
      end
      sample_previous_spell = sample_current_spell;
      sample_spell_value.push_back(sample_settings[latest]);
      sample_spell_count.push_back(0);
      sample_current_spell = sample_spell_value.size() - 1;
      sample_spell_of[latest] = sample_current_spell;
      sample_current_setting = latest;
    end
    if (x.setting > sample_current_setting ||
        sample_spell_of[x.setting] == sample_current_spell) begin
      spell = sample_current_spell;
    end else begin
      spell = sample_previous_spell;
      if (x.parked) parked_under_previous++;
    end
    if (x.parked) parked_accepted++;
    if (sample_spell_value[spell] == 0) return;
    sample_spell_count[spell]++;
    if (sample_spell_count[spell] == sample_spell_value[spell]) begin
      sample_spell_count[spell] = 0;
      x.e.spell = spell;
      ring.add_event(x.flow, x.e);
      samples_due++;
    end
  endfunction

  task automatic sample_write(int unsigned value);
    wait_quiet(20000);
    wait_cycles(100);
    axil.write_ok(RegTelSample, value);
    sample_settings.push_back(value);
    wait_cycles(20);
  endtask

  function automatic fb_desc_t numbered_cnp(int unsigned flow);
    fb_desc_t d;
    d = make_cnp(flow);
    d.pos = next_cnp_pos;
    next_cnp_pos++;
    return d;
  endfunction

  task automatic test_sample();
    int unsigned pairs, rounds, hits[$];
    bit [31:0] value, traced, dropped, accepted;
    longint unsigned t0;
    if (!$value$plusargs("PAIRS=%d", pairs)) pairs = 16;
    if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 200;
    ring_model_setup();
    base_setup(1);
    ring_setup();
    for (int unsigned i = 0; i < pairs; i++) begin
      create(1000 + i, 1);
      create(1000 + i + 4096, 1);
    end
    for (int unsigned i = 0; i < 24; i++) begin
      hits.push_back(2000 + 3 * i);
      create(2000 + 3 * i, 1);
    end
    sample_settings = '{0};
    sample_spell_value = '{0, 0};
    sample_spell_count = '{0, 0};
    sample_spell_of[0] = 1;
    sample_current_spell = 1;
    sample_previous_spell = 0;
    sampling = 1'b1;
    sample_write(3);

    for (int unsigned k = 0; k < rounds; k++) begin
      int unsigned j, x, writes, latest;
      j = $urandom_range(pairs - 1);
      x = spill.get(1000 + j).on_chip ? 1000 + j + 4096 : 1000 + j;
      check(spill.misses(x), $sformatf("round %0d: flow %0d off chip", k, x));
      round_events.delete();

      // Three events of the flow park behind its miss. Its read data is held until the other
      // events of the round have left, so the parked ones replay alone.
      spill_host.hold_reads_until = '1;
      for (int e = 0; e < 3; e++) fb.queue.push_back(numbered_cnp(x));
      writes = $urandom_range(0, 2);
      for (int unsigned w = 0; w < writes; w++) begin
        sample_write($urandom_range(1, 5));
        for (int e = 0; e < 20; e++) fb.queue.push_back(numbered_cnp(hits[$urandom_range(hits.size() - 1)]));
      end
      for (int e = 0; e < 20; e++) fb.queue.push_back(numbered_cnp(hits[$urandom_range(hits.size() - 1)]));
      wait_quiet(20000);
      wait_cycles(100);
      spill_host.hold_reads_until = cycle;

      // The parked events replay once the flow is installed, alone in the lane.
      t0 = cycle;
      expect_spill_idle(100000);
      wait_cycles(200);
      check(!spill.misses(x), $sformatf("round %0d: flow %0d installed", k, x));

      latest = sample_settings.size() - 1;
      foreach (round_events[i]) if (!round_events[i].parked) sample_decide(round_events[i], round_events[i].setting);
      foreach (round_events[i]) if (round_events[i].parked) sample_decide(round_events[i], latest);
      if (k % 4 == 3) consume_ring();
    end
    wait_cycles(2000);
    consume_ring();
    sampling = 1'b0;

    read_counter(CntEvents, accepted);
    read_counter(CntTraceDropped, dropped);
    traced = 32'(ring.traces);
    $display("sample: %0d accepted events, %0d parked and accepted, %0d of them under the value before, %0d trace records read, %0d dropped, %0d samples due",
             accepted, parked_accepted, parked_under_previous, traced, dropped, samples_due);
    check(ring.mismatches == 0, $sformatf("%0d trace records match no sampled event", ring.mismatches));
    check(64'(traced) + 64'(dropped) == samples_due,
          $sformatf("%0d trace records and %0d dropped for %0d samples due", traced, dropped, samples_due));
    check(parked_accepted >= 3 * rounds, $sformatf("%0d parked events accepted, expected %0d", parked_accepted, 3 * rounds));
    check(parked_under_previous > 0, "parked events counted under the value before");
    axil.read_value(RegRingStatus, value);
    check(value[1] == 1'b0, $sformatf("RING_STATUS %h, expected no error", value));
    compare_counters();
  endtask

  // PROFILE VALID BIT BETWEEN THE CHECK AND THE LANES
  // The command check reads the valid bit once, and the spill unit and the lanes both follow
  // that reading. First a create passes the check while its slot is being fetched and waits
  // there while a commit makes its profile invalid. Then a create fails the check and waits
  // behind a full completion queue while a commit makes its profile valid. The model judges
  // each create on the reading of the check.
  task automatic test_profile_race();
    localparam int unsigned FlowC = FlowA + 8192;
    localparam int unsigned FlowD = 300;
    longint unsigned wb_cycle;
    bit [1:0] resp;
    profile_t valid_profile, invalid_profile;
    bit [31:0] data;
    base_setup();
    valid_profile = make_profile(Rate100G, Rate100G, 12, 0);
    invalid_profile = valid_profile;
    invalid_profile.valid = 1'b0;
    load_profile(1, valid_profile);
    load_profile(2, invalid_profile);

    // valid at the check, invalid at the lanes
    evict_a_by_create_b(wb_cycle);
    wait_cycles(1000);
    spill_host.hold_reads_until = cycle + 4000;
    fb.queue.push_back(make_cnp(FlowA));
    wait_quiet(2000);
    push_command(make_cmd(CmdCreate, FlowC, 1, 1), resp);
    check(resp == 2'b00, "create of flow C pushed");
    wait_cycles(200);
    load_profile(1, invalid_profile);
    check(cycle < spill_host.hold_reads_until, "profile 1 made invalid while flow A's read is held");
    model.active[1].valid = 1'b1;
    collect(1, 50000);
    model.active[1].valid = 1'b0;
    check(spill_host.last_r_cycle.exists(FlowA) && spill_host.last_r_cycle[FlowA] < last_cpl_cycle,
          "create of flow C completed after flow A's read data");
    destroy(FlowC);
    create(FlowC, 2);
    destroy(FlowC);

    // Invalid at the check, valid at the lanes. Modifies of absent IDs, answered by the spill
    // unit, fill the completion queue (16) and the order queue (9), so the create waits in the
    // result stage with its reading taken.
    for (int unsigned i = 0; i < 25; i++) begin
      push_command(make_cmd(CmdModify, 30000 + i, 1, 0), resp);
      check(resp == 2'b00, "modify pushed");
    end
    push_command(make_cmd(CmdCreate, FlowD, 1, 2), resp);
    check(resp == 2'b00, "create of flow D pushed");
    wait_cycles(200);
    axil.read_value(RegCmdStatus, data);
    check(data[4:0] == 0, $sformatf("CMD_STATUS %h, expected the create out of the queue", data));
    load_profile(2, valid_profile);
    collect(25, 50000);
    model.active[2].valid = 1'b0;
    collect(1, 50000);
    model.active[2].valid = 1'b1;
    create(FlowD, 2, 2);
    destroy(FlowD);
    wait_cycles(1000);
    compare_counters();
  endtask

  // DOORBELL GENERATIONS OFF CHIP
  // Flow A (generation 1) is in host memory. A doorbell of generation 2 is held, applied at
  // the install and rejected for generation, so it grants nothing. Then, with A off chip again
  // and its read held, a doorbell of the right generation is followed by one of generation 0
  // whose count is ahead. The right count must be applied after the install and granted in
  // full, and the other rejected for generation.
  task automatic test_db_gen();
    longint unsigned wb_cycle, t0, r_cycle;
    db_desc_t d;
    base_setup();
    create(FlowA, 1);
    ring_db(FlowA, 4096);
    wait_granted(FlowA, 4096, 50000);
    t0 = cycle;
    create(FlowB, 3);
    wait_write_back(FlowA, t0, 20000, wb_cycle);

    // wrong generation alone
    d = '{reserved: 8'd0, gen: 8'd2, flow: 16'(FlowA), count: 32'd8192};
    db.queue.push_back(d);
    wait_fetch(FlowA, wb_cycle, 20000, r_cycle);
    wait_quiet(2000);
    wait_cycles(3000);
    check(granted_of(FlowA) == 4096, $sformatf("flow A granted %0d after a doorbell of generation 2, expected 4096",
                                               granted_of(FlowA)));
    expect_counter(CntDoorbellGen, 1);

    // a held count of the right generation, then an older generation ahead of it
    ring_db(FlowB, 4096);
    t0 = cycle;
    wait_write_back(FlowA, t0, 20000, wb_cycle);
    wait_granted(FlowB, 4096, 50000);
    wait_quiet(2000);
    spill_host.hold_reads_until = cycle + 1500;
    ring_db(FlowA, 8192);
    d = '{reserved: 8'd0, gen: 8'd0, flow: 16'(FlowA), count: 32'd16384};
    db.queue.push_back(d);
    wait_granted(FlowA, 8192, 100000);
    wait_cycles(20000);
    $display("db_gen: flow A granted %0d bytes, producer count of generation 1 is 8192", granted_of(FlowA));
    check(granted_of(FlowA) == 8192, $sformatf("flow A granted %0d, expected 8192 from the doorbell of generation 1",
                                               granted_of(FlowA)));
    expect_counter(CntDoorbellGen, 2);
    compare_counters();
  endtask

  // CREATE ON A PROFILE MADE INVALID
  // In each trial flow A of a slot is off chip with a miss waiting on its held read, so a create
  // of a third ID of the slot, naming profile 1, waits for that fetch entry. Profile 1 is
  // committed invalid at an offset after the create's push, before or after the read returns.
  // An op uses the active profile as it was when the op issued, so OK and BAD_PROFILE are both
  // allowed, but a refused create changes nothing: its events and doorbells are rejected as for
  // an absent ID and a create of it with a valid profile completes with OK. An accepted create
  // leaves a flow that is granted its doorbell.
  localparam int unsigned CreateOffsets[14] = '{0, 1, 2, 4, 8, 16, 32, 64, 200, 600, 1200, 1450,
                                               1600, 4000};

  task automatic test_create_invalid();
    profile_t good, bad;
    int unsigned refused, accepted, slot, a, b, x;
    bit [31:0] data;
    bit [1:0] resp;
    bit [31:0] args[3];
    cmd_t c;
    cmd_result_t r;
    longint unsigned start, wb_cycle, push_cycle;
    base_setup();
    good = make_profile(Rate800G, Rate800G, 12, 0);
    bad = good;
    bad.valid = 1'b0;
    refused = 0;
    accepted = 0;
    foreach (CreateOffsets[i]) begin
      slot = 21 + 16 * i;
      a = slot;
      b = slot + 4096;
      x = slot + 8192;
      load_profile(1, good);
      create(a, 1);
      start = cycle;
      create(b, 3);
      wait_write_back(a, start, 20000, wb_cycle);
      wait_quiet(2000);
      load_profile(1, bad, 1'b0);

      // a miss on A holds slot's fetch entry while the create of X waits for it
      spill_host.hold_reads_until = cycle + 1500;
      fb.queue.push_back(make_cnp(a));
      wait_quiet(2000);
      c = make_cmd(CmdCreate, x, 1, 1);
      args = '{{1'b0, c.class_id, c.profile, c.gen, c.flow}, {c.entropy, c.tag, 4'b0, c.npaths},
               c.weight};
      for (int w = 0; w < 3; w++) begin
        axil.write(RegCmdArg0 + 16'(4 * w), args[w], resp);
        void'(model.reg_write(RegCmdArg0 + 16'(4 * w), args[w], 4'hF));
        args_written[w] = args[w];
      end
      push_cycle = cycle;
      axil.write(RegCmdPush, 32'(c.op), resp);
      check(resp == 2'b00, "create push");
      wait_cycles(CreateOffsets[i]);
      axil.write(RegProfileCommit, 32'd1 << 1, resp);
      check(resp == 2'b00, "commit of the invalid profile");

      // the completion, booked in the model under the profile the engine chose
      start = cycle;
      do begin
        axil.read_value(RegCplData, data);
      end while (!data[0] && cycle - start < 50000);
      check(data[0] && data[5:4] == 2'(CmdCreate) && data[31:16] == 16'(x) &&
            (data[3:1] == 3'(CplOk) || data[3:1] == 3'(CplBadProfile)),
            $sformatf("offset %0d: completion %h for the create of flow %0d, expected OK or BAD_PROFILE",
                      CreateOffsets[i], data, x));
      if (data[3:1] == 3'(CplBadProfile)) begin
        void'(model.reg_write(RegProfileCommit, 32'd1 << 1, 4'hF));
        r = spill.command(c, bus.time_ns, bus.time_ns);
        refused++;
      end else begin
        r = spill.command(c, bus.time_ns, bus.time_ns);
        void'(model.reg_write(RegProfileCommit, 32'd1 << 1, 4'hF));
        if (r.cpl.status == CplOk) begin
          flow_gen[x] = 8'd1;
          spill.created_on_chip(x);
        end
        accepted++;
      end
      $display("create_invalid: offset %0d, create of flow %0d pushed at %0d, completion %0s read at %0d",
               CreateOffsets[i], x, push_cycle, (data[3:1] == 3'(CplBadProfile)) ? "BAD_PROFILE" : "OK",
               cycle);

      // what the completion said must hold
      load_profile(1, good);
      if (data[3:1] == 3'(CplBadProfile)) begin
        fb.queue.push_back(make_cnp(x));
        fb.queue[$].gen = 8'd1;
        db.queue.push_back('{reserved: 8'd0, gen: 8'd1, flow: 16'(x), count: 32'd4096});
        wait_quiet(5000);
        wait_cycles(3000);
        check(granted_of(x) == 0, $sformatf("offset %0d: refused flow %0d granted %0d bytes",
                                            CreateOffsets[i], x, granted_of(x)));
        run_command(make_cmd(CmdCreate, x, 1, 1), 50000);
      end
      ring_db(x, 4096);
      wait_granted(x, 4096, 50000);
      check(granted_of(x) == 4096, $sformatf("offset %0d: flow %0d granted %0d, expected 4096",
                                             CreateOffsets[i], x, granted_of(x)));
      wait_quiet(2000);
    end
    $display("create_invalid: %0d creates refused with BAD_PROFILE, %0d accepted", refused, accepted);
    wait_cycles(2000);
    compare_counters();
  endtask

  // TRACE RECORDS AROUND PARKED EVENTS
  // TEL_SAMPLE is N. Flow A is off chip with its read held, and events of A and of on-chip
  // flows alternate, so A's events park and are decided after the later ones of the other
  // flows. Accepted events are counted in the order they are decided, a parked event at its
  // replay, all under the one value in force, so the trace records must sample every Nth
  // accepted event of the other flows in beat order followed by A's in beat order. Each record
  // is matched by content against those events alone.
  task automatic test_tel_parked();
    int unsigned others[$], sample, rounds;
    bit [31:0] traced, dropped, accepted;
    longint unsigned wb_cycle, t0, accepted_from;
    if (!$value$plusargs("SAMPLE=%d", sample)) sample = 4;
    if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 24;
    ring_model_setup();
    base_setup();
    ring_setup();
    for (int unsigned i = 0; i < 4; i++) begin
      others.push_back(16 + i);
      create(16 + i, 1);
    end
    create(FlowA, 1);
    t0 = cycle;
    create(FlowB, 3);
    wait_write_back(FlowA, t0, 20000, wb_cycle);
    wait_quiet(2000);
    wait_cycles(500);

    // sampling in force well ahead of the first event
    read_counter(CntEvents, accepted);
    accepted_from = 64'(accepted);
    axil.write_ok(RegTelSample, sample);
    trace_every = sample;
    trace_count = 0;
    wait_cycles(200);

    // A's read held while its events park behind its miss
    spill_host.hold_reads_until = cycle + 3000;
    for (int unsigned k = 0; k < rounds; k++) begin
      fb.queue.push_back(make_cnp((k % 3 == 0) ? FlowA : others[k % others.size()]));
      fb.queue[$].pos = 32'(1000 + k);
    end
    while (fb.queue.size() > 0) @(negedge clk);
    wait_cycles(100);
    check(cycle < spill_host.hold_reads_until, "tel_parked: every event offered before A's read returns");
    wait_quiet(20000);
    expect_spill_idle(20000);
    check(trace_deferred.size() == rounds / 3, $sformatf("tel_parked: %0d events of A parked, expected %0d",
                                                         trace_deferred.size(), rounds / 3));
    count_deferred();
    wait_cycles(2000);
    consume_ring();

    read_counter(CntEvents, accepted);
    read_counter(CntTraceDropped, dropped);
    traced = 32'(ring.traces);
    $display("tel_parked: %0d events offered, %0d accepted since TEL_SAMPLE %0d, %0d trace records read, %0d dropped",
             rounds, 64'(accepted) - accepted_from, sample, traced, dropped);
    check(ring.mismatches == 0, $sformatf("%0d trace records sample no Nth accepted event in decided order",
                                          ring.mismatches));
    check(64'(traced) + 64'(dropped) == trace_count / sample,
          $sformatf("%0d trace records and %0d dropped, expected %0d", traced, dropped,
                    trace_count / sample));
    check(64'(accepted) - accepted_from == trace_count,
          $sformatf("COUNTER[16] rose by %0d, the model accepted %0d", 64'(accepted) - accepted_from,
                    trace_count));
    trace_every = 0;
    compare_counters();
  endtask

  `include "spill/tests_spec.svh"
  `include "spill/tests_spec_review.svh"
  `include "spill/tests_spec_order.svh"
  `include "spill/tests_spec_grant.svh"
  `include "spill/tests_spec_cpl.svh"

  // MAIN
  initial if (area == AreaSpill) begin
    string test;
    power_up();
    listener = new();
    fb.listener = listener;
    db.listener = listener;
    sink.listener = listener;
    sink.fabric = null;
    fb.drop_in_reset = 1'b1;
    db.drop_in_reset = 1'b1;
    sink.drop_in_reset = 1'b1;
    model.swrr_strict = 1'b0;
    spill = new(model);
    spill_host = new(bus, spill);
    spill_host.set_spill_region(SpillBase, 64'(SpillRecordBytes) << FlowSpaceLog2);
    fork
      fb.run();
      db.run();
      sink.run();
      spill_host.run();
    join_none
    if (!$value$plusargs("TEST=%s", test)) test = "idle";
    repeat (4) @(negedge clk);
    apply_reset(4);
    wait_init();
    case (test)
      "idle": test_idle();
      "traffic": test_traffic();
      "fetch_back": test_fetch_back();
      "after_reset": test_after_reset();
      "s1": test_s1();
      "s2": test_s2();
      "s3": test_s3();
      "s4": test_s4();
      "s5": test_s5();
      "s6": test_s6();
      "s7": test_s7();
      "s9": test_s9();
      "s10": test_s10();
      "s11": test_s11();
      "s13": test_s13();
      "offchip_cmd": test_offchip_cmd();
      "reuse": test_reuse();
      "held_gen": test_held_gen();
      "by_id": test_by_id();
      "backpressure": test_backpressure();
      "residency": test_residency();
      "fetch_back_many": test_fetch_back_many();
      "wb_ring": test_wb_ring();
      "sample": test_sample();
      "profile_race": test_profile_race();
      "db_gen": test_db_gen();
      "create_invalid": test_create_invalid();
      "tel_parked": test_tel_parked();
      "spec_db_evict": test_spec_db_evict();
      "spec_db_install": test_spec_db_install();
      "spec_db_fail": test_spec_db_fail();
      "spec_db_release": test_spec_db_release();
      "spec_db_fail_late": test_spec_db_fail_late();
      "spec_db_second": test_spec_db_second();
      "order_ack_destroy": test_order_ack(CmdDestroy);
      "order_ack_modify": test_order_ack(CmdModify);
      "order_modify_evict": test_order_modify_evict();
      "order_destroy_evict": test_order_destroy_evict();
      "order_stall_entropy": test_order_stall_entropy();
      "spec_install_due": test_spec_install_due();
      "spec_churn": test_spec_churn();
      "spec_cpl_full": test_spec_cpl_full(1'b0);
      "spec_cpl_full_db": test_spec_cpl_full(1'b1);
      "spec_cpl_reset": test_spec_cpl_reset();
      default: check(1'b0, $sformatf("unknown test %s", test));
    endcase
    finish_test();
  end
