// Grant latency and timer tests of tb_atr_top, included in its module body.

  // PUBLISH MONITOR
  // Cycles of the PARAM_FLOW writes and of the probe requests of the watched slots, sampled
  // like the scoreboard's monitor. A probe request is a PARAM_PATH write with probing set and a
  // probe_seq that differs from the last one written to the path.
  typedef struct {
    longint unsigned cycle;
    int unsigned     flow;
    int unsigned     path;
  } publish_t;

  bit watch[int unsigned];
  publish_t pf_publish[$];
  publish_t probe_publish[$];
  publish_t path_publish[$];  // every PARAM_PATH write of a watched slot
  bit [ProbeSeqWidth-1:0] seq_seen[int unsigned];

  always @(negedge clk) if (area == AreaTop) begin
    #(SampleDelay);
    if (bus.rst_n && watch.size() > 0) begin
      int unsigned slot;
      param_path_t pp;
      slot = 32'(u_dut.pf_addr);
      if (u_dut.pf_we && watch.exists(slot)) begin
        pf_publish.push_back('{cycle: cycle, flow: slot, path: 0});
      end
      slot = 32'(u_dut.pp_addr);
      for (int p = 0; p < int'(Paths); p++) begin
        pp = u_dut.pp_wdata[p];
        if (u_dut.pp_we[p] && watch.exists(slot)) begin
          path_publish.push_back('{cycle: cycle, flow: slot, path: p});
          if (pp.probing && (!seq_seen.exists(slot * 8 + p) || seq_seen[slot*8+p] != pp.probe_seq))
          begin
            probe_publish.push_back('{cycle: cycle, flow: slot, path: p});
          end
          seq_seen[slot*8+p] = pp.probe_seq;
        end
      end
    end
  end

  // WHEEL INSERTIONS OF THE WATCHED SLOTS
  // Each insertion with its due cycle converted to the testbench count (the engine's now is
  // the count since the release of reset, less three).
  typedef struct {
    longint unsigned cycle;
    longint unsigned due;
  } insert_rec_t;

  insert_rec_t insert_log[int unsigned][$];

  always @(negedge clk) if (area == AreaTop) begin
    #(SampleDelay);
    if (bus.rst_n && watch.size() > 0 && u_dut.whl_ins_valid && u_dut.whl_ins_ready &&
        watch.exists(32'(u_dut.whl_ins_slot))) begin
      int ahead;
      ahead = int'(32'(u_dut.whl_ins_due) - 32'(cycle - reset_release_cycle - 3));
      insert_log[32'(u_dut.whl_ins_slot)].push_back('{cycle: cycle,
                                                      due: 64'(longint'(cycle) + ahead)});
    end
  end

  // PARAM READ OF EACH GRANT
  // Every grant leaves the grant lane's queue in the order its decision retired, so the port's
  // grants pair with the retires in order. A decision reads PARAM in its S1 stage, which is
  // checked against the read port four cycles before the retire rather than assumed.
  typedef struct {
    longint unsigned retire;
    longint unsigned read;
  } decision_t;

  decision_t decision_pending[$];
  decision_t decision_of[int unsigned][longint unsigned];  // by flow and grant cycle
  int unsigned read_slot[longint unsigned];
  int unsigned decision_errors = 0;
  longint unsigned insert_queued[$];  // retire cycles of the inserts in the insertion queue
  longint unsigned insert_at_retire[longint unsigned];
  bit decision_trace = 1'b0;  // only the probe test pays for this monitor

  always @(negedge clk) if (decision_trace) begin
    #(SampleDelay);
    if (!bus.rst_n) begin
      decision_pending.delete();
      read_slot.delete();
      insert_queued.delete();
    end else begin
      if (u_dut.pp_re) read_slot[cycle] = 32'(u_dut.pp_raddr);
      if (read_slot.exists(cycle - 8)) read_slot.delete(cycle - 8);
      if (u_dut.u_sched.s5_valid_q && u_dut.u_sched.s5_result_q.grant) begin
        decision_t d;
        if (!read_slot.exists(cycle - 4) || read_slot[cycle-4] != 32'(u_dut.u_sched.s5_q.slot)) begin
          decision_errors++;
        end
        d.retire = cycle;
        d.read = cycle - 4;
        decision_pending.push_back(d);
      end
      if (u_dut.u_sched.u_retire.insert_direct) insert_at_retire[cycle] = cycle;
      if (u_dut.u_sched.u_retire.insert_queue) insert_queued.push_back(cycle);
      if (u_dut.u_sched.u_retire.ins_fifo_valid && insert_queued.size() > 0 &&
          ((u_dut.whl_ins_valid && u_dut.whl_ins_ready) || u_dut.u_sched.u_retire.head_drop ||
           u_dut.u_sched.u_retire.head_defer)) begin
        longint unsigned retired;
        retired = insert_queued.pop_front();
        insert_at_retire[retired] = cycle;
      end
      if (bus.gnt_valid && bus.gnt_ready) begin
        grant_desc_t g;
        g = grant_desc_t'(bus.gnt_data);
        if (decision_pending.size() == 0) begin
          decision_errors++;
        end else if (watch.exists(32'(g.flow))) begin
          decision_of[32'(g.flow)][cycle] = decision_pending.pop_front();
        end else begin
          void'(decision_pending.pop_front());
        end
      end
    end
  end

  // GRANT LOG SEARCH
  // The last data grant of a flow at or before cycle c, 0 when there is none.
  function automatic longint unsigned data_grant_before(int unsigned flow, longint unsigned c,
                                                        output int unsigned budget);
    budget = 0;
    for (int i = sink.log.size() - 1; i >= 0; i--) begin
      if (sink.log[i].cycle <= c && int'(sink.log[i].g.flow) == flow && !sink.log[i].g.probe) begin
        budget = int'(sink.log[i].g.budget);
        return sink.log[i].cycle;
      end
    end
    return 0;
  endfunction

  // The last grant of a flow, data or probe, at or before cycle c, 0 when there is none.
  function automatic longint unsigned grant_before(int unsigned flow, longint unsigned c,
                                                   output int unsigned budget);
    budget = 0;
    for (int i = sink.log.size() - 1; i >= 0; i--) begin
      if (sink.log[i].cycle <= c && int'(sink.log[i].g.flow) == flow) begin
        budget = int'(sink.log[i].g.budget);
        return sink.log[i].cycle;
      end
    end
    return 0;
  endfunction

  // The last insertion of a flow at or before cycle c and the first one after it.
  function automatic void insert_around(int unsigned flow, longint unsigned c,
                                        output insert_rec_t prior, output insert_rec_t next);
    prior = '{cycle: 0, due: 0};
    next = '{cycle: 0, due: 0};
    if (!insert_log.exists(flow)) return;
    foreach (insert_log[flow][i]) begin
      if (insert_log[flow][i].cycle <= c) prior = insert_log[flow][i];
      else if (next.cycle == 0) next = insert_log[flow][i];
    end
  endfunction

  // The first grant of a flow after cycle c (data or probe as asked, probes on one path), 0 when
  // there is none yet.
  function automatic longint unsigned grant_after(int unsigned flow, longint unsigned c, bit probe,
                                                  int unsigned path = 0);
    longint unsigned found;
    found = 0;
    for (int i = sink.log.size() - 1; i >= 0 && sink.log[i].cycle > c; i--) begin
      if (int'(sink.log[i].g.flow) == flow && sink.log[i].g.probe == probe &&
          (!probe || int'(sink.log[i].g.path) == path))
        found = sink.log[i].cycle;
    end
    return found;
  endfunction

  // Waits for the first data grant of a flow after the current cycle.
  task automatic wait_data_grant(int unsigned flow, longint unsigned limit, output longint unsigned at);
    longint unsigned start;
    start = cycle;
    at = 0;
    while (at == 0 && cycle - start < limit) begin
      @(negedge clk);
      at = grant_after(flow, start, 1'b0);
    end
  endtask

  // Destroys a set of flows once the feedback queue has drained and compares the counters.
  task automatic destroy_all(int unsigned ids[$], int unsigned gen);
    int unsigned done;
    bit [1:0] resp;
    longint unsigned start;
    fabric_on = 1'b0;
    filler_on = 1'b0;
    start = cycle;
    while ((fb.queue.size() > 0 || db.queue.size() > 0) && cycle - start < 20000) @(negedge clk);
    wait_cycles(64);
    done = 0;
    while (done < ids.size()) begin
      int unsigned batch;
      batch = 0;
      while (batch < 16 && done + batch < ids.size()) begin
        push_command(make_cmd(CmdDestroy, ids[done+batch], gen, 0), resp);
        check(resp == 2'b00, "destroy push");
        batch++;
      end
      collect(batch);
      done += batch;
    end
    wait_cycles(3000);
    check(sb.write_errors == 0, $sformatf("%0d PARAM writes differ from the model",
                                          sb.write_errors));
    compare_counters();
  endtask

  // OFFSET BINS
  // Publishes are placed from 8 cycles before a data grant of the flow to 15 cycles after it,
  // which covers every stage of the op that made the grant and the cycles after its retire.
  localparam int OffsetFirst = -8;
  localparam int OffsetLast = 15;
  localparam int OffsetBins = OffsetLast - OffsetFirst + 1;

  function automatic string bin_line(int unsigned hits[OffsetBins]);
    string s;
    s = "";
    for (int k = 0; k < OffsetBins; k++) s = {s, $sformatf(" %0d:%0d", k + OffsetFirst, hits[k])};
    return s;
  endfunction

  // GRANT LATENCY UNDER ATTENTION
  // Two busy flows get a doorbell and an ACK that advances C in every cycle, first one flow,
  // then the other, then both in turn, while a third flow is paced at 100 Gb/s with nothing
  // but its backlog. By "Data-grant bound" every grant spacing of the third flow stays within
  // 32 cycles of budget x gap (SPACING_BOUND).
  task automatic test_attn_latency();
    profile_t busy_profile, paced_profile;
    int unsigned busy[2], paced, base, bound, phase_len, bad, spacings;
    int unsigned db_count[2], ack_pos[2], acks[3], bells[3], busy_grants[2];
    longint unsigned phase_from[4], prev;
    real gap, ideal, spacing, over, worst[3], worst_all, worst_spacing;
    fb_desc_t d;
    if (!$value$plusargs("SPACING_BOUND=%d", bound)) bound = 32;
    if (!$value$plusargs("PHASE=%d", phase_len)) phase_len = 30000;

    // fixed rates and windows that never close, no timeouts
    busy_profile = make_profile(400 * 32'h0020_0000, 400 * 32'h0020_0000, 10);
    paced_profile = make_profile(100 * 32'h0020_0000, 100 * 32'h0020_0000, 12);
    busy_profile.wnd_init = 24'hFF_FFFF;
    busy_profile.wnd_floor = 24'hFF_FFFF;
    busy_profile.wnd_ceil = 24'hFF_FFFF;
    busy_profile.rto_ns = 0;
    paced_profile.wnd_init = 24'hFF_FFFF;
    paced_profile.wnd_floor = 24'hFF_FFFF;
    paced_profile.wnd_ceil = 24'hFF_FFFF;
    paced_profile.rto_ns = 0;
    load_profile(4, busy_profile);
    load_profile(5, paced_profile);

    // classes 1, 2 and 3
    base = 8 * $urandom_range(Flows / 8 - 1);
    busy[0] = base + 1;
    busy[1] = base + 2;
    paced = base + 3;
    create_flows('{busy[0], busy[1]}, 4, 3);
    create_flows('{paced}, 5, 3);
    sink.record = 1'b1;
    sink.log.delete();
    db_count[0] = 32'h4000_0000;
    db_count[1] = 32'h4000_0000;
    ring(paced, 32'h4000_0000);
    ring(busy[0], db_count[0]);
    ring(busy[1], db_count[1]);
    ack_pos[0] = 0;
    ack_pos[1] = 0;
    wait_cycles(2000);

    // phases: busy flow 0, busy flow 1, both in turn
    for (int phase = 0; phase < 3; phase++) begin
      acks[phase] = 0;
      bells[phase] = 0;
      phase_from[phase] = cycle;
      for (int unsigned n = 0; n < phase_len; n++) begin
        int unsigned k;
        k = (phase < 2) ? phase : n % 2;
        if (db.queue.size() < 2) begin
          db_count[k]++;
          ring(busy[k], db_count[k]);
          bells[phase]++;
        end

        // ACK one more byte, kept two budgets behind the granted count for the mirror lag
        if (fb.queue.size() < 2 && model.flows[busy[k]].granted[0] - ack_pos[k] > 2048 &&
            model.flows[busy[k]].granted[0] > 2048) begin
          ack_pos[k]++;
          d = '0;
          d.kind = FbAck;
          d.retx = 1'b1;
          d.flow = 16'(busy[k]);
          d.gen = flow_gen[busy[k]];
          d.seq = fabric.next_seq(busy[k]);
          d.pos = ack_pos[k];
          d.ts_echo = bus.time_ns[31:0] - 32'd1000;
          fb.queue.push_back(d);
          acks[phase]++;
        end
        @(negedge clk);
      end
    end
    phase_from[3] = cycle;

    // spacings of the paced flow, the first of each phase measured from the phase before
    gap = real'(model.flows[paced].gap) / 16777216.0;
    worst_all = -1.0e9;
    worst_spacing = 0.0;
    bad = 0;
    spacings = 0;
    for (int phase = 0; phase < 3; phase++) worst[phase] = -1.0e9;
    prev = 0;
    busy_grants[0] = 0;
    busy_grants[1] = 0;
    foreach (sink.log[i]) begin
      int phase;
      if (sink.log[i].cycle >= phase_from[0]) begin
        if (int'(sink.log[i].g.flow) == busy[0]) busy_grants[0]++;
        if (int'(sink.log[i].g.flow) == busy[1]) busy_grants[1]++;
      end
      if (int'(sink.log[i].g.flow) != paced || sink.log[i].g.probe) continue;
      phase = -1;
      for (int q = 0; q < 3; q++) begin
        if (sink.log[i].cycle >= phase_from[q] && sink.log[i].cycle < phase_from[q+1]) phase = q;
      end
      if (prev != 0 && phase >= 0) begin
        ideal = real'(sink.log[i].g.budget) * gap;
        spacing = real'(sink.log[i].cycle - prev);
        over = spacing - ideal;
        spacings++;
        if (over > worst[phase]) worst[phase] = over;
        if (over > worst_all) begin
          worst_all = over;
          worst_spacing = spacing;
        end
        if (over > real'(bound)) begin
          bad++;
          if (bad <= 5) begin
            check(1'b0, $sformatf("cycle %0d: flow %0d granted %0.0f cycles after its last grant, budget x gap %0.2f, bound %0.2f",
                                  sink.log[i].cycle, paced, spacing, ideal,
                                  ideal + real'(bound)));
          end
        end
      end
      prev = sink.log[i].cycle;
    end
    for (int phase = 0; phase < 3; phase++) begin
      $display("attn_latency: phase %0d (%s): %0d doorbells and %0d ACKs, worst spacing %0.2f cycles over budget x gap",
               phase, (phase == 0) ? "first busy flow" : (phase == 1) ? "second busy flow" : "both in turn",
               bells[phase], acks[phase], worst[phase]);
    end
    $display("attn_latency: %0d spacings of flow %0d, budget x gap %0.2f cycles, worst spacing %0.0f cycles (%0.2f over), bound %0d over, %0d beyond it",
             spacings, paced, 4096.0 * gap, worst_spacing, worst_all, bound, bad);
    $display("attn_latency: busy flows %0d and %0d granted %0d and %0d times in the three phases",
             busy[0], busy[1], busy_grants[0], busy_grants[1]);
    check(spacings >= 3 * phase_len / 200, $sformatf("%0d spacings measured", spacings));
    check(busy_grants[0] >= 3 * phase_len / 20 && busy_grants[1] >= 3 * phase_len / 20,
          $sformatf("busy flows granted %0d and %0d times", busy_grants[0], busy_grants[1]));
    check(bad == 0, $sformatf("%0d spacings of the paced flow beyond budget x gap + %0d",
                              bad, bound));
    sink.record = 1'b0;
    destroy_all('{busy[0], busy[1], paced}, 3);
  endtask

  // GAP FALL AT EVERY OFFSET
  // One flow paced by its smoothed RTT alone: the window is pinned by floor and ceiling and
  // the rate clamps are wide. A probe reply with a sample near 0 halves srtt, which halves the
  // gap. It is published at an offset from -8 to 15 cycles around a data grant, while the flow
  // waits in the wheel for its next due at the old gap. By "Latency" the next data grant must
  // then come at the new gap, within the wheel's 8 cycles and one for the integer due. A
  // second reply brings srtt back before the next trial.
  localparam int unsigned GapSrttNs = 8_000_000;

  task automatic gap_reply(int unsigned flow, int unsigned sample_ns);
    fb_desc_t d;
    d = '0;
    d.kind = FbProbeReply;
    d.flow = 16'(flow);
    d.gen = flow_gen[flow];
    d.seq = fabric.next_seq(flow);
    d.ts_echo = bus.time_ns[31:0] - 32'(sample_ns);
    fb.queue.push_back(d);
  endtask

  // Waits for the first PARAM_FLOW write of the flow after cycle c.
  task automatic wait_publish(int unsigned flow, longint unsigned c, output longint unsigned at);
    longint unsigned start;
    start = cycle;
    at = 0;
    while (at == 0 && cycle - start < 2000) begin
      @(negedge clk);
      foreach (pf_publish[i]) begin
        if (at == 0 && pf_publish[i].flow == flow && pf_publish[i].cycle > c)
          at = pf_publish[i].cycle;
      end
    end
  endtask

  task automatic test_gap_fall();
    profile_t p;
    int unsigned flow, trials, max_trials, binned, bad, covered, budget, restore_ns;
    int unsigned hits[OffsetBins], misses[OffsetBins];
    int off, target;
    longint unsigned at, c_push, latency, g0, published, g, g_next, last;
    longint unsigned gap_before, gap_after;
    real slow, fast, late, worst_late;
    if (!$value$plusargs("TRIALS=%d", max_trials)) max_trials = 240;
    p = make_profile(Rate100M, Rate800G, 12);
    p.srtt_shift = 3'd1;
    p.wnd_init = 24'h20_0000;
    p.wnd_floor = 24'h20_0000;
    p.wnd_ceil = 24'h20_0000;
    p.init_rtt_ns = 24'(GapSrttNs);
    p.rto_ns = 0;
    load_profile(6, p);
    reg_write(RegMaxRtt, 32'd16_000_000);
    flow = 1 + $urandom_range(Flows - 2);
    create_flows('{flow}, 6, 4);
    watch[flow] = 1'b1;
    sink.record = 1'b1;
    sink.log.delete();
    ring(flow, 32'h4000_0000);
    wait_data_grant(flow, 5000, g0);
    check(g0 != 0, "first grant of the gap-fall flow");

    // push to publish latency, with a sample that keeps srtt
    @(negedge clk);
    c_push = cycle;
    gap_reply(flow, GapSrttNs);
    wait_publish(flow, c_push, at);
    check(at != 0, "publish of the calibration reply");
    latency = at - c_push;
    $display("gap_fall: flow %0d, reply pushed to PARAM_FLOW write in %0d cycles", flow,
             latency);

    foreach (hits[k]) hits[k] = 0;
    foreach (misses[k]) misses[k] = 0;
    binned = 0;
    bad = 0;
    worst_late = -1.0e9;
    for (trials = 0; trials < max_trials; trials++) begin
      covered = 0;
      foreach (hits[k]) if (hits[k] >= 2) covered++;
      if (covered == OffsetBins) break;

      // aim the fall at an offset around the next data grant
      wait_data_grant(flow, 5000, g0);
      if (g0 == 0) begin
        check(1'b0, $sformatf("trial %0d: no data grant of the gap-fall flow in 5,000 cycles",
                              trials));
        break;
      end
      void'(data_grant_before(flow, g0, budget));
      slow = real'(budget) * real'(model.flows[flow].gap) / 16777216.0;
      target = OffsetFirst + int'(trials % OffsetBins) + $urandom_range(4) - 2;
      at = g0 + longint'(slow) + longint'(target) - latency;
      if (at <= cycle + 1) continue;
      while (cycle < at) @(negedge clk);
      gap_before = model.flows[flow].gap;
      c_push = cycle;
      gap_reply(flow, 0);
      wait_publish(flow, c_push, published);
      gap_after = model.flows[flow].gap;
      if (published == 0) begin
        check(1'b0, $sformatf("trial %0d: the falling reply was never published", trials));
        break;
      end

      // the grant it lands around and the one after
      last = cycle;
      while (cycle - last < 3000 && grant_after(flow, published + 16, 1'b0) == 0) @(negedge clk);
      g = data_grant_before(flow, published + 8, budget);
      g_next = grant_after(flow, g, 1'b0);
      off = int'(longint'(published) - longint'(g));
      fast = real'(budget) * real'(gap_after) / 16777216.0;
      if (g != 0 && g_next != 0 && off >= OffsetFirst && off <= OffsetLast &&
          4 * gap_after < 3 * gap_before) begin
        hits[off-OffsetFirst]++;
        binned++;
        late = real'(g_next - g) - fast;
        if (late > worst_late) worst_late = late;
        if (late > 9.0) begin
          bad++;
          misses[off-OffsetFirst]++;
          if (bad <= 8) begin
            check(1'b0, $sformatf("gap fall published %0d cycles after the grant at %0d: next grant %0d cycles later, new budget x gap %0.2f, old %0.2f",
                                  off, g, g_next - g, fast, slow));
          end
        end
      end

      // bring srtt back to its first value
      restore_ns = int'((2 * 16 * longint'(GapSrttNs) - longint'(model.flows[flow].rtt[0].srtt)) / 16);
      c_push = cycle;
      gap_reply(flow, restore_ns);
      wait_publish(flow, c_push, published);
      check(published != 0, "publish of the restoring reply");
      wait_data_grant(flow, 5000, g);
      wait_data_grant(flow, 5000, g);
    end
    $display("gap_fall: %0d trials, %0d falls of more than a quarter binned by offset:%s",
             trials, binned, bin_line(hits));
    $display("gap_fall: next grant later than the new budget x gap + 9, by offset:%s",
             bin_line(misses));
    $display("gap_fall: worst next grant %0.2f cycles after the new budget x gap, bound 9, %0d beyond it",
             worst_late, bad);
    foreach (hits[k]) begin
      check(hits[k] > 0, $sformatf("no gap fall published %0d cycles after a grant", k + OffsetFirst));
    end
    check(bad == 0, $sformatf("%0d gap falls did not bring the next grant forward", bad));
    sink.record = 1'b0;
    watch.delete();
    reg_write(RegMaxRtt, 32'd1_000_000);
    destroy_all('{flow}, 4);
  endtask

  // INSERTIONS AGAINST THE 24-CYCLE RULE
  // Every wheel insertion of a watched slot is paired with the decision that made it, and the
  // gap that decision read from PARAM_FLOW is compared with the reference model's gaps. An
  // insertion at cycle T must use the gap of the last event whose beat transferred at T - 24 or
  // earlier, or of a later one. An insertion due within 8 cycles of now, or a reschedule,
  // carries no gap, because its pop reads PARAM again. Insertions other than reschedules that
  // waited in the queue while a PARAM_FLOW write of their slot came after their read and by
  // T - 4 are counted, as are those among them that waited behind a reschedule or a cycle of the
  // wheel port low. A reschedule is left out there because a late write does not change it.
  typedef struct {
    longint unsigned retire;
    longint unsigned read;
    int unsigned     slot;
    int unsigned     gap;
    bit              resched;
    bit              behind_resched;
    bit              met_low;
  } ins_src_t;

  bit rule_on = 1'b0;
  int unsigned rule_read_slot[longint unsigned];
  int unsigned rule_read_gap[longint unsigned];
  ins_src_t rule_queue[$];
  int unsigned rule_checked = 0;
  int unsigned rule_at_once = 0;
  int unsigned rule_failed = 0;
  int unsigned rule_unpaired = 0;
  int unsigned rule_late = 0;  // not a reschedule, waited past a write of its slot by T - 4
  int unsigned rule_late_resched = 0;
  int unsigned rule_late_low = 0;
  int unsigned rule_late_gap = 0;  // of those, a computed due
  longint unsigned rule_wait_worst = 0;  // cycles from retire to the wheel

  function automatic bit rule_late_write(int unsigned slot, longint unsigned read,
                                         longint unsigned at);
    foreach (pf_publish[i]) begin
      if (pf_publish[i].flow == slot && pf_publish[i].cycle > read && pf_publish[i].cycle + 4 <= at)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void rule_check(ins_src_t src, longint unsigned at);
    int ahead, required;
    bit fits;
    string gaps;
    ahead = int'(32'(u_dut.whl_ins_due) - 32'(cycle - reset_release_cycle - 3));
    if (src.slot != 32'(u_dut.whl_ins_slot)) begin
      rule_unpaired++;
      return;
    end
    if (!watch.exists(src.slot)) return;
    if (at - src.retire > rule_wait_worst) rule_wait_worst = at - src.retire;
    if (at > src.retire && !src.resched && rule_late_write(src.slot, src.read, at)) begin
      rule_late++;
      if (src.behind_resched) rule_late_resched++;
      if (src.met_low) rule_late_low++;
      if (ahead > 8) rule_late_gap++;
    end
    if (src.resched || u_dut.whl_ins_resched || ahead <= 8) begin
      rule_at_once++;
      return;
    end
    if (!sb.gap_hist.exists(src.slot) || sb.gap_hist[src.slot].size() == 0) return;
    required = 0;
    foreach (sb.gap_hist[src.slot][i]) begin
      if (sb.gap_hist[src.slot][i].due + 24 <= at) required = i;
    end
    fits = 1'b0;
    gaps = "";
    foreach (sb.gap_hist[src.slot][i]) begin
      if (i < required || sb.gap_hist[src.slot][i].avail > at) continue;
      gaps = {gaps, $sformatf(" %0d@%0d", sb.gap_hist[src.slot][i].gap, sb.gap_hist[src.slot][i].due)};
      if (sb.gap_hist[src.slot][i].gap == src.gap) fits = 1'b1;
    end
    rule_checked++;
    if (!fits) begin
      rule_failed++;
      if (rule_failed <= 16) begin
        check(1'b0, $sformatf("slot %0d: insertion at %0d due %0d ahead uses gap %0d, read at %0d and retired at %0d; gaps allowed by the 24-cycle rule (value@beat):%s",
                              src.slot, at, ahead, src.gap, src.read, src.retire, gaps));
      end
    end
  endfunction

  always @(negedge clk) if (rule_on) begin
    #(SampleDelay);
    if (bus.rst_n) begin
      ins_src_t src;
      bit retired;
      if (u_dut.pf_re) rule_read_slot[cycle] = 32'(u_dut.pf_raddr);
      if (rule_read_slot.exists(cycle - 1)) rule_read_gap[cycle-1] = 32'(u_dut.pf_rdata.gap);
      if (rule_read_slot.exists(cycle - 12)) begin
        rule_read_slot.delete(cycle - 12);
        if (rule_read_gap.exists(cycle - 12)) rule_read_gap.delete(cycle - 12);
      end

      // the decision retiring now
      retired = u_dut.u_sched.u_retire.insert_direct || u_dut.u_sched.u_retire.insert_queue;
      src = '{retire: cycle, read: cycle - 4, slot: 32'(u_dut.u_sched.s5_q.slot), gap: 0,
              resched: u_dut.u_sched.u_retire.resched_now, behind_resched: 1'b0, met_low: 1'b0};
      if (retired) begin
        if (!rule_read_slot.exists(cycle - 4) || rule_read_slot[cycle-4] != src.slot ||
            !rule_read_gap.exists(cycle - 4)) begin
          rule_unpaired++;
        end else begin
          src.gap = rule_read_gap[cycle-4];
        end
      end
      if (u_dut.u_sched.u_retire.insert_queue) begin
        foreach (rule_queue[i]) if (rule_queue[i].resched) src.behind_resched = 1'b1;
        rule_queue.push_back(src);
      end

      // the wheel port
      if (u_dut.whl_ins_valid && !u_dut.whl_ins_ready) begin
        foreach (rule_queue[i]) rule_queue[i].met_low = 1'b1;
      end
      if (u_dut.u_sched.u_retire.ins_fifo_valid) begin
        if (u_dut.whl_ins_valid && u_dut.whl_ins_ready) begin
          if (rule_queue.size() == 0) rule_unpaired++;
          else rule_check(rule_queue.pop_front(), cycle);
        end else if (u_dut.u_sched.u_retire.head_drop || u_dut.u_sched.u_retire.head_defer) begin
          if (rule_queue.size() > 0) void'(rule_queue.pop_front());
        end
      end else if (u_dut.whl_ins_valid && u_dut.whl_ins_ready) begin
        if (u_dut.u_sched.u_retire.insert_direct) rule_check(src, cycle);
        else rule_unpaired++;
      end
    end else begin
      rule_queue.delete();
      rule_read_slot.delete();
      rule_read_gap.delete();
    end
  end

  // A flow paced by its smoothed RTT, as in the gap-fall test, at about one 4 KB grant every
  // 300 cycles. Each trial waits for a data grant, then sends a reply that halves srtt, so the
  // gap falls by half with the flow waiting in the wheel and the attention server moves its
  // node to now. Its early pop goes through the insertion queue. A second reply, sent 6 to 29
  // cycles after the first, halves srtt again or doubles it, so that across the trials its
  // PARAM_FLOW write lands in every stage of that early pop and in the cycles its insertion
  // waits. Slow flows far ahead in the wheel get a gap fall at a random offset in some trials,
  // so that their reschedules and early pops share the queue. Every insertion of the flows is
  // checked by the monitor above. The replies complete no bytes, so each trial ends with an ACK
  // of the paced flow's bytes to keep its 2 MiB window open.
  localparam int unsigned RuleSrttNs = 400_000;

  task automatic restore_srtt(int unsigned flow, int unsigned base_ns);
    longint signed srtt, sample;
    longint unsigned c_push, published;
    for (int k = 0; k < 4; k++) begin
      srtt = longint'(model.flows[flow].rtt[0].srtt);
      if (srtt == 16 * longint'(base_ns)) break;
      sample = (2 * 16 * longint'(base_ns) - srtt) / 16;
      if (sample < 0) sample = 0;
      @(negedge clk);
      c_push = cycle;
      gap_reply(flow, int'(sample));
      wait_publish(flow, c_push, published);
    end
  endtask

  // An ACK of the flow's bytes on path 0 granted at least 16 cycles ago, so that the event
  // lane's mirror of G has them, marked as a retransmission so that srtt keeps its value.
  task automatic ack_settled(int unsigned flow);
    fb_desc_t d;
    d = make_ack_retx(flow);
    for (int i = sink.log.size() - 1; i >= 0 && sink.log[i].cycle + 16 > cycle; i--) begin
      if (int'(sink.log[i].g.flow) == flow && !sink.log[i].g.probe)
        d.pos -= 32'(sink.log[i].g.budget);
    end
    fb_send(d);
  endtask

  task automatic test_insert_latency();
    profile_t p, q;
    int unsigned flow, trials, max_trials, budget, spacing, slow_next;
    int unsigned slow[$];
    longint unsigned g0, at, c_push, c_wait, grant_wait;
    if (!$value$plusargs("TRIALS=%d", max_trials)) max_trials = 400;
    p = make_profile(Rate100M, Rate800G, 12);
    p.srtt_shift = 3'd1;
    p.wnd_init = 24'h2_0000;
    p.wnd_floor = 24'h2_0000;
    p.wnd_ceil = 24'h2_0000;
    p.init_rtt_ns = 24'(RuleSrttNs);
    p.rto_ns = 0;
    load_profile(6, p);
    q = p;
    q.init_rtt_ns = 24'(GapSrttNs);
    load_profile(5, q);
    reg_write(RegMaxRtt, 32'd16_000_000);
    flow = 1 + $urandom_range(Flows / 2 - 2);
    for (int unsigned i = 0; i < 8; i++) slow.push_back(Flows / 2 + 37 * i);
    create_flows('{flow}, 6, 4);
    create_flows(slow, 5, 4);
    watch[flow] = 1'b1;
    foreach (slow[i]) watch[slow[i]] = 1'b1;
    rule_on = 1'b1;
    sink.record = 1'b1;
    sink.log.delete();
    ring(flow, 32'h4000_0000);
    foreach (slow[i]) ring(slow[i], 32'h4000_0000);
    wait_data_grant(flow, 5000, g0);
    check(g0 != 0, "first grant of the paced flow");
    foreach (slow[i]) begin
      wait_data_grant(slow[i], 20000, at);
      check(at != 0, $sformatf("first grant of slow flow %0d", slow[i]));
    end
    slow_next = 0;
    grant_wait = 0;

    for (trials = 0; trials < max_trials; trials++) begin
      int unsigned second, slow_at, s;
      while (pf_publish.size() > 0 && pf_publish[0].cycle + 2000 < cycle) void'(pf_publish.pop_front());
      c_wait = cycle;
      wait_data_grant(flow, 5000, g0);
      if (g0 == 0) begin
        check(1'b0, $sformatf("trial %0d: no data grant of the paced flow in 5,000 cycles", trials));
        break;
      end
      if (g0 - c_wait > grant_wait) grant_wait = g0 - c_wait;
      void'(data_grant_before(flow, g0, budget));
      spacing = int'(real'(budget) * real'(model.flows[flow].gap) / 16777216.0);
      wait_cycles(20 + $urandom_range(spacing / 4));
      second = 6 + trials % 24;
      slow_at = (trials % 3 == 0) ? $urandom_range(40) : 1000;
      s = slow[slow_next];
      c_push = cycle;
      gap_reply(flow, 0);
      for (int unsigned k = 1; k <= 40; k++) begin
        @(negedge clk);
        if (k == second) gap_reply(flow, (trials % 2 == 0) ? 0 : 4 * RuleSrttNs);
        if (k == slow_at) begin
          gap_reply(s, 0);
          slow_next = (slow_next + 1) % slow.size();
        end
      end
      wait_cycles(600);
      restore_srtt(flow, RuleSrttNs);
      if (slow_at != 1000) restore_srtt(s, GapSrttNs);
      ack_settled(flow);
      c_wait = cycle;
      wait_data_grant(flow, 5000, g0);
      if (g0 == 0) begin
        check(1'b0, $sformatf("trial %0d: no data grant of the paced flow in 5,000 cycles after the restore", trials));
        break;
      end
      if (g0 - c_wait > grant_wait) grant_wait = g0 - c_wait;
    end
    $display("insert_latency: %0d trials, %0d insertions checked against the 24-cycle rule, %0d due at once, %0d failed, %0d unpaired",
             trials, rule_checked, rule_at_once, rule_failed, rule_unpaired);
    $display("insert_latency: %0d insertions other than reschedules waited in the queue past a PARAM_FLOW write of their slot that came after their read and by T - 4, %0d of them behind a reschedule, %0d past a cycle of the wheel port low, %0d with a computed due",
             rule_late, rule_late_resched, rule_late_low, rule_late_gap);
    $display("insert_latency: longest queue wait %0d cycles, longest wait for a data grant of the paced flow %0d cycles, %0d bytes granted and %0d completed",
             rule_wait_worst, grant_wait, model.flows[flow].granted[0], model.flows[flow].completed[0]);
    check(rule_checked >= 100, $sformatf("%0d insertions checked", rule_checked));
    check(rule_late > 0, "no insertion waited past a late write of its slot");
    check(rule_unpaired == 0, $sformatf("%0d insertions not paired with a decision", rule_unpaired));
    check(rule_failed == 0, $sformatf("%0d insertions missed an event 24 or more cycles old",
                                      rule_failed));
    rule_on = 1'b0;
    sink.record = 1'b0;
    watch.delete();
    reg_write(RegMaxRtt, 32'd1_000_000);
    slow.push_back(flow);
    destroy_all(slow, 4);
  endtask

  // PROBE REQUEST AT EVERY OFFSET
  // Flows with two paths at a fixed 49 Gb/s (a data grant every 256 cycles). Path 1 is down,
  // fails after three timeouts and is then probed every probe interval while path 0 carries
  // the data. The requests fall at every offset around the flow's grants.
  //
  // By "Probe grants" and "Latency" a request published at T reaches the first decision of the
  // flow that reads PARAM at T or later. So a data grant whose decision read PARAM at T or later
  // must not leave ahead of the request's probe grant. That is the check, with each grant paired
  // to its decision's read by the monitor above. The wheel insertion of a decision can wait in
  // the insertion queue after its retire, so grants whose decision inserted the flow at T + 4 or
  // later but read PARAM before T are counted and printed, not failed. A request
  // that meets a decision after its PARAM read, or the flow waiting in the wheel, may be moved
  // to a pop due at once by the attention server, but only if v >> 24 is more than 8 cycles
  // ahead when the attention op issues. The specification bounds neither when that op issues
  // nor which v it reads while the decision is in flight, so requests that waited for the
  // flow's own due pop are counted and reported by how they met the flow, not failed.
  function automatic insert_rec_t insert_of_grant(int unsigned flow, longint unsigned g);
    insert_rec_t found;
    longint unsigned best;
    found = '{cycle: 0, due: 0};
    best = 17;
    if (!insert_log.exists(flow)) return found;
    foreach (insert_log[flow][i]) begin
      longint unsigned d;
      if (insert_log[flow][i].due <= insert_log[flow][i].cycle + 8) continue;
      d = (insert_log[flow][i].cycle > g) ? insert_log[flow][i].cycle - g : g - insert_log[flow][i].cycle;
      if (d < best) begin
        best = d;
        found = insert_log[flow][i];
      end
    end
    return found;
  endfunction

  task automatic test_probe_offsets();
    profile_t p;
    int unsigned nflows, base, binned, waited, wrong, covered, budget, checked, unpaired;
    int unsigned waited_reading, waited_waiting, unread, queued_late;
    decision_t d;
    int unsigned hits[OffsetBins], misses[OffsetBins];
    int unsigned pair_offsets[33];
    int unsigned ids[$];
    int off;
    longint unsigned start, limit, g, pg, worst, least_ahead;
    bit [31:0] refused;
    bit diag;
    real spacing;
    if (!$value$plusargs("FLOWS=%d", nflows)) nflows = 32;
    if (!$value$plusargs("LIMIT=%d", limit)) limit = 600000;
    diag = $test$plusargs("DIAG");
    decision_trace = 1'b1;
    p = make_profile(32'd103_079_215, 32'd103_079_215, 12);
    p.wnd_init = 24'h10_0000;
    p.wnd_floor = 24'h10_0000;
    p.wnd_ceil = 24'h10_0000;
    p.rto_ns = 4000;
    p.probe_ns = 0;
    load_profile(7, p);
    base = 16 * $urandom_range(Flows / 16 - nflows / 16 - 1);
    for (int unsigned i = 0; i < nflows; i++) ids.push_back(base + i);
    foreach (ids[i]) create_paths(ids[i], 6, 7, 2, '0);
    for (int k = 0; k < 8; k++) fabric.link_bytes_per_ns[k] = 100.0;
    fabric.delay_ns = 1000;
    fabric.ecn_threshold_bytes = 1.0e12;
    fabric.down[1] = 1'b1;
    fabric_on = 1'b1;
    check_timers = 1'b1;
    foreach (ids[i]) watch[ids[i]] = 1'b1;
    sink.record = 1'b1;
    sink.log.delete();
    foreach (ids[i]) ring(ids[i], 32'h4000_0000);

    foreach (hits[k]) hits[k] = 0;
    foreach (misses[k]) misses[k] = 0;
    foreach (pair_offsets[k]) pair_offsets[k] = 0;
    binned = 0;
    waited = 0;
    waited_reading = 0;
    waited_waiting = 0;
    least_ahead = 64'hFFFF_FFFF;
    wrong = 0;
    unpaired = 0;
    unread = 0;
    queued_late = 0;
    checked = 0;
    worst = 0;
    start = cycle;
    do begin
      wait_cycles(2000);

      // judge the requests old enough for their probe grant and the next data grant
      while (probe_publish.size() > 0 && probe_publish[0].cycle + 1000 < cycle) begin
        publish_t r;
        insert_rec_t ib, ia;
        bit late;
        r = probe_publish.pop_front();
        checked++;
        pg = grant_after(r.flow, r.cycle - 1, 1'b1, r.path);
        if (pg != 0 && pg - r.cycle > worst) worst = pg - r.cycle;

        // no data grant of a decision that read PARAM after the request ahead of its probe
        late = 1'b0;
        foreach (sink.log[i]) begin
          insert_rec_t ig;
          if (late || sink.log[i].cycle + 16 < r.cycle || int'(sink.log[i].g.flow) != r.flow ||
              sink.log[i].g.probe || (pg != 0 && sink.log[i].cycle > pg))
            continue;
          ig = insert_of_grant(r.flow, sink.log[i].cycle);
          if (ig.cycle == 0) begin
            unpaired++;
          end else begin
            pair_offsets[16+int'(longint'(ig.cycle) - longint'(sink.log[i].cycle))]++;
          end
          if (!decision_of.exists(r.flow) || !decision_of[r.flow].exists(sink.log[i].cycle)) begin
            unread++;
            continue;
          end
          d = decision_of[r.flow][sink.log[i].cycle];
          if (d.read >= r.cycle) begin
            late = 1'b1;
            wrong++;
            if (wrong <= 8) begin
              check(1'b0, $sformatf("flow %0d: probe request of path %0d published at %0d, data grant at %0d of a decision that read PARAM at %0d, probe grant %0s",
                                    r.flow, r.path, r.cycle, sink.log[i].cycle, d.read,
                                    (pg == 0) ? "never" : $sformatf("at %0d", pg)));
            end
          end else if (ig.cycle >= r.cycle + 4) begin
            // the insertion waited in the queue after the retire
            queued_late++;
            if (queued_late <= 8) begin
              $display("probe_offsets: flow %0d: probe request of path %0d published at %0d, data grant at %0d of a decision that read PARAM at %0d, retired at %0d and inserted the flow at %0d (wheel insertion at %0d)",
                       r.flow, r.path, r.cycle, sink.log[i].cycle, d.read, d.retire,
                       insert_at_retire.exists(d.retire) ? insert_at_retire[d.retire] : 0, ig.cycle);
            end
          end
        end
        if (pg == 0 && !late) begin
          wrong++;
          if (wrong <= 8) check(1'b0, $sformatf("flow %0d: probe request of path %0d published at %0d, no probe grant",
                                                r.flow, r.path, r.cycle));
        end

        // placement against the last grant, and the requests that waited for the own due
        g = grant_before(r.flow, r.cycle + 8, budget);
        if (g == 0) continue;
        if (budget == 0) void'(data_grant_before(r.flow, g, budget));
        off = int'(longint'(r.cycle) - longint'(g));
        if (off < OffsetFirst || off > OffsetLast) continue;
        hits[off-OffsetFirst]++;
        binned++;
        spacing = real'(budget) * real'(model.flows[r.flow].gap) / 16777216.0;
        insert_around(r.flow, r.cycle, ib, ia);
        if (diag && off >= -8 && off <= 2) begin
          $display("probe_offsets: diag flow %0d T %0d off %0d: insertion before at T-%0d due T+%0d, after at T+%0d due T+%0d, probe grant T+%0d",
                   r.flow, r.cycle, off, r.cycle - ib.cycle, longint'(ib.due) - longint'(r.cycle),
                   longint'(ia.cycle) - longint'(r.cycle), longint'(ia.due) - longint'(r.cycle),
                   longint'(pg) - longint'(r.cycle));
        end
        if (pg != 0 && real'(pg - g) >= spacing - 8.0) begin
          waited++;
          misses[off-OffsetFirst]++;
          if (ia.cycle != 0 && ia.cycle <= r.cycle + 4) begin
            waited_reading++;
          end else begin
            waited_waiting++;
            if (ib.due > r.cycle && ib.due - r.cycle < least_ahead) least_ahead = ib.due - r.cycle;
          end
          if (waited <= 8) begin
            $display("probe_offsets: flow %0d: probe request of path %0d published %0d cycles after the grant at %0d, insertions at %0d (due %0d) and %0d (due %0d), probe grant %0d cycles after the grant, next due about %0.0f cycles after it",
                     r.flow, r.path, off, g, ib.cycle, ib.due, ia.cycle, ia.due, pg - g, spacing);
          end
        end
      end
      covered = 0;
      foreach (hits[k]) if (hits[k] >= 2) covered++;
    end while (covered < OffsetBins && cycle - start < limit);

    $display("probe_offsets: %0d flows, %0d probe requests, %0d binned by offset:%s", nflows,
             checked, binned, bin_line(hits));
    $display("probe_offsets: probe grants at the flow's own due pop, by offset:%s",
             bin_line(misses));
    begin
      string line;
      line = "";
      foreach (pair_offsets[k]) if (pair_offsets[k] != 0) line = {line, $sformatf(" %0d:%0d", k - 16, pair_offsets[k])};
      $display("probe_offsets: insertion of each data grant's decision against the grant, cycles:%s, %0d grants unpaired",
               line, unpaired);
    end
    axil.read_value(16'(32'(RegCounterBase) + 4 * CntReschedRefused), refused);
    $display("probe_offsets: worst request to probe grant %0d cycles, %0d reschedules refused (COUNTER[24])",
             worst, refused);
    $display("probe_offsets: %0d requests waited for the own due pop: %0d published at most 4 cycles before the insertion of a decision in flight, %0d with the flow in the wheel (nearest due %0d cycles ahead)",
             waited, waited_reading, waited_waiting, least_ahead);
    $display("probe_offsets: %0d data grants of a decision that read PARAM after the request left ahead of its probe grant",
             wrong);
    foreach (hits[k]) begin
      check(hits[k] > 0, $sformatf("no probe request published %0d cycles after a grant",
                                   k + OffsetFirst));
    end
    $display("probe_offsets: %0d data grants inserted the flow 4 or more cycles after the request although their decision read PARAM before it",
             queued_late);
    check(unpaired == 0, $sformatf("%0d data grants with no insertion within 16 cycles", unpaired));
    check(unread == 0, $sformatf("%0d data grants with no decision paired", unread));
    check(decision_errors == 0, $sformatf("%0d grants whose decision did not read PARAM four cycles before its retire, or had none",
                                          decision_errors));
    check(wrong == 0, $sformatf("%0d probe requests passed by a data grant that read them", wrong));
    check(timers_late == 0, $sformatf("%0d timer deadlines missed by more than TimerSlack",
                                      timers_late));
    check_timers = 1'b0;
    sink.record = 1'b0;
    watch.delete();
    destroy_all(ids, 6);
  endtask

  // DATA-GRANT BOUND BESIDE A GAP FALL
  // Flow A has a fixed window of 0, so the one-packet allowance admits one quantum and each
  // grant blocks it until an ACK of the granted bytes opens the path. Flow B is paced by srtt
  // alone and waits in the wheel about 6,000 cycles ahead, and a probe reply that halves its
  // gap is placed at offsets around the ACK of A. B's attention op may then hold class choice
  // during A's wait. By "Data-grant bound" A's data grant must be on m_gnt within 27 cycles
  // (GRANT_BOUND) of the PARAM_PATH write that opened its path, since only these two flows
  // exist, no command runs and m_gnt_tready stays high. A second reply brings B's srtt back
  // after each trial.
  task automatic test_grant_bound();
    profile_t pa, pb;
    int unsigned a, b, bound, max_trials, trials, bad, near, moved, restore_ns;
    int offset, worst_offset;
    longint unsigned t_push, t_open, t_fall, g, start, worst, latency;
    longint unsigned histogram[41];
    if (!$value$plusargs("GRANT_BOUND=%d", bound)) bound = 27;
    if (!$value$plusargs("TRIALS=%d", max_trials)) max_trials = 123;

    // A: 800 Gb/s, room for one 4 KB quantum, no timeouts
    pa = make_profile(Rate800G, Rate800G, 12);
    pa.wnd_init = 24'd0;
    pa.wnd_floor = 24'd0;
    pa.wnd_ceil = 24'd0;
    pa.rto_ns = 0;
    load_profile(9, pa);

    // B: rate from srtt alone, 64 KB quanta, a grant about every 6,000 cycles
    pb = make_profile(Rate100M, Rate800G, 16);
    pb.srtt_shift = 3'd1;
    pb.wnd_init = 24'h20_0000;
    pb.wnd_floor = 24'h20_0000;
    pb.wnd_ceil = 24'h20_0000;
    pb.init_rtt_ns = 24'(GapSrttNs);
    pb.rto_ns = 0;
    load_profile(10, pb);
    reg_write(RegMaxRtt, 32'd16_000_000);

    a = 8 * (1 + $urandom_range(Flows / 8 - 2)) + 1;
    b = a + 2;
    create_flows('{a}, 9, 4);
    create_flows('{b}, 10, 4);
    watch[a] = 1'b1;
    watch[b] = 1'b1;
    sink.record = 1'b1;
    sink.log.delete();
    ring(a, 32'h4000_0000);
    ring(b, 32'h4000_0000);
    wait_data_grant(b, 20000, g);
    check(g != 0, "first grant of flow B");

    foreach (histogram[k]) histogram[k] = 0;
    bad = 0;
    near = 0;
    moved = 0;
    worst = 0;
    worst_offset = 0;
    for (trials = 0; trials < max_trials; trials++) begin
      // B just granted and waiting far ahead, A blocked with now past its due
      wait_data_grant(b, 20000, g);
      if (g == 0) begin
        check(1'b0, "flow B stopped");
        break;
      end
      wait_cycles(200);
      offset = int'(trials % 41) - 20;

      // the fall of B's gap and the ACK of A, offset beats apart
      t_push = cycle;
      if (offset < 0) begin
        fb_send(make_ack_retx(a));
        repeat (-offset) @(negedge clk);
        gap_reply(b, 0);
      end else begin
        gap_reply(b, 0);
        repeat (offset) @(negedge clk);
        fb_send(make_ack_retx(a));
      end

      // the PARAM_PATH write that opened A, and A's next data grant
      start = cycle;
      t_open = 0;
      t_fall = 0;
      while ((t_open == 0 || t_fall == 0) && cycle - start < 2000) begin
        @(negedge clk);
        foreach (path_publish[i]) begin
          if (path_publish[i].cycle > t_push && path_publish[i].flow == a && t_open == 0)
            t_open = path_publish[i].cycle;
          if (path_publish[i].cycle > t_push && path_publish[i].flow == b && t_fall == 0)
            t_fall = path_publish[i].cycle;
        end
      end
      path_publish.delete();
      if (t_open == 0) begin
        check(1'b0, $sformatf("trial %0d: the ACK of flow A was never published", trials));
        break;
      end
      wait_cycles(200);
      g = grant_after(a, t_open, 1'b0);
      latency = (g == 0) ? 64'hFFFF : g - t_open;

      // whether B's node was moved to a due at once while A waited
      if (insert_log.exists(b)) begin
        foreach (insert_log[b][i]) begin
          if (insert_log[b][i].cycle >= t_open && insert_log[b][i].cycle <= t_open + latency &&
              insert_log[b][i].due <= insert_log[b][i].cycle + 8) begin
            moved++;
            break;
          end
        end
      end
      if (t_fall != 0 && t_fall + 8 >= t_open && t_fall <= t_open + latency) near++;
      if (latency <= 40) histogram[latency]++;
      if (latency > worst) begin
        worst = latency;
        worst_offset = int'(longint'(t_fall) - longint'(t_open));
      end
      if (latency > 64'(bound)) begin
        bad++;
        if (bad <= 8) begin
          check(1'b0, $sformatf("trial %0d: flow A's path opened at %0d, data grant %0d cycles later, B's gap fall published %0d cycles from it, bound %0d",
                                trials, t_open, latency, longint'(t_fall) - longint'(t_open), bound));
        end
      end

      // B's srtt back to its first value
      restore_ns = int'((2 * 16 * longint'(GapSrttNs) - longint'(model.flows[b].rtt[0].srtt)) / 16);
      gap_reply(b, restore_ns);
      wait_cycles(400);
      insert_log.delete(b);
    end
    begin
      string line;
      line = "";
      foreach (histogram[k]) if (histogram[k] != 0) line = {line, $sformatf(" %0d:%0d", k, histogram[k])};
      $display("grant_bound: %0d trials, opening to data grant in cycles (cycles:trials):%s", trials, line);
    end
    $display("grant_bound: worst %0d cycles (B's gap fall published %0d cycles from A's opening), bound %0d, %0d beyond it; B's fall published within A's wait in %0d trials, B's node moved within it in %0d",
             worst, worst_offset, bound, bad, near, moved);
    check(trials == max_trials, $sformatf("%0d of %0d trials run", trials, max_trials));
    check(moved > 0, "no trial moved B's node while A waited");
    check(bad == 0, $sformatf("%0d data grants of flow A beyond %0d cycles", bad, bound));
    sink.record = 1'b0;
    watch.delete();
    reg_write(RegMaxRtt, 32'd1_000_000);
    destroy_all('{a, b}, 4);
  endtask

  // An ACK of every byte granted on path 0, marked as a retransmission so that it takes no RTT
  // sample.
  function automatic fb_desc_t make_ack_retx(int unsigned flow);
    fb_desc_t d;
    d = make_ack(flow, 0);
    d.retx = 1'b1;
    return d;
  endfunction

  // TIMER LATENESS
  // Every flow gets one grant of one quantum within about 4,096 cycles, with no ACK, so all
  // 4,096 timers come due together. Probe replies for random flows keep one event offered in
  // every cycle. By "Retransmit timeout" every check, and the timeout of its path, comes no
  // earlier than the deadline and at most TimerBound = Flows x (3 + 2 x Paths) + 512 cycles
  // after it, because rto_ns is longer than that bound. The count of checks in COUNTER[32] is
  // read every 256 cycles: it stays 0 before the first deadline and reaches Flows by the last
  // deadline plus TimerBound. Deadlines are taken from the grants' times on the port, and the
  // engine samples its start_ns a few cycles earlier, so the early checks allow 64 ns.
  task automatic test_timer_load();
    profile_t p;
    int unsigned ids[$], rto_ns, bad, early, seen, late_slack, checks_due;
    longint unsigned deadline[int unsigned], t_first, t_last, start, limit, done_at;
    longint unsigned worst, worst_flow, bound_cycles, bound, late;
    bit [31:0] checks, replays_from, replays;
    bit checks_read;
    if (!$value$plusargs("RTO=%d", rto_ns)) rto_ns = 250000;
    bound_cycles = 64'(Flows) * 64'(3 + 2 * Paths) + 512;
    bound = cycles_to_ns(bound_cycles);
    check(64'(rto_ns) > bound, $sformatf("rto_ns %0d above TimerBound (%0d ns)", rto_ns, bound));
    p = make_profile(Rate100M, Rate800G, 12);
    p.rto_ns = rto_ns;
    load_profile(8, p);
    for (int unsigned i = 0; i < Flows; i++) ids.push_back(i);
    create_flows(ids, 8, 2);
    filler_flows = ids;
    filler_paths = 1;
    filler_on = 1'b1;
    sink.record = 1'b1;
    sink.log.delete();
    foreach (ids[i]) ring(ids[i], 4096);

    // every flow granted once
    start = cycle;
    while (sb.grant_cycles < Flows && cycle - start < 64'(8 * Flows) + 20000) wait_cycles(64);
    check(sb.grant_cycles == Flows, $sformatf("%0d of %0d flows granted", sb.grant_cycles,
                                              Flows));
    t_first = 64'hFFFF_FFFF_FFFF_FFFF;
    t_last = 0;
    foreach (ids[i]) begin
      atr_model_flow f;
      f = model.flows[ids[i]];
      deadline[ids[i]] = bus.time_ns - 64'(bus.time_ns[31:0] - f.start_hi[0]) + 64'(rto_ns) + 1;
      if (deadline[ids[i]] < t_first) t_first = deadline[ids[i]];
      if (deadline[ids[i]] > t_last) t_last = deadline[ids[i]];
    end
    $display("timer_load: %0d flows armed, deadlines from %0d to %0d ns", Flows, t_first, t_last);

    // timer checks against the first and last deadlines, and every timeout
    axil.read_value(16'(32'(RegCounterBase) + 4 * CntReplays), replays_from);
    early = 0;
    checks_read = 1'b0;
    checks_due = 0;
    limit = 64'(rto_ns) * 48 / 125 + 2 * bound_cycles + 20000;
    start = cycle;
    do begin
      wait_cycles(256);
      axil.read_value(16'(32'(RegCounterBase2) + 4 * (CntTimerChecks - 32)), checks);
      if (checks != 0 && bus.time_ns + 64 < t_first) early++;
      if (!checks_read && bus.time_ns > t_last + bound) begin
        checks_read = 1'b1;
        checks_due = checks;
      end
      seen = 0;
      foreach (ids[i]) if (sb.timeout_ns.exists(ids[i] * 8) && sb.timeout_ns[ids[i]*8].size() > 0) seen++;
    end while ((seen < Flows || !checks_read) && cycle - start < limit);
    done_at = cycle;
    filler_on = 1'b0;
    axil.read_value(16'(32'(RegCounterBase) + 4 * CntReplays), replays);

    // lateness of each timeout
    bad = 0;
    late_slack = 0;
    worst = 0;
    worst_flow = 0;
    foreach (deadline[f]) begin
      if (!sb.timeout_ns.exists(f * 8) || sb.timeout_ns[f*8].size() == 0) begin
        bad++;
        if (bad <= 5) check(1'b0, $sformatf("flow %0d: no timeout", f));
        continue;
      end
      if (sb.timeout_ns[f*8][0] + 64 < deadline[f]) begin
        bad++;
        if (bad <= 5) check(1'b0, $sformatf("flow %0d: timeout %0d ns before its deadline", f,
                                             deadline[f] - sb.timeout_ns[f*8][0]));
        continue;
      end
      late = (sb.timeout_ns[f*8][0] > deadline[f]) ? sb.timeout_ns[f*8][0] - deadline[f] : 0;
      if (late > worst) begin
        worst = late;
        worst_flow = f;
      end
      if (late > cycles_to_ns(64'(TimerSlack))) late_slack++;
      if (late > bound) begin
        bad++;
        if (bad <= 5) begin
          check(1'b0, $sformatf("flow %0d: timeout %0d ns after its deadline, TimerBound %0d ns",
                                f, late, bound));
        end
      end
    end
    $display("timer_load: %0d timeouts in %0d cycles, worst %0d ns (%0d cycles) after its deadline (flow %0d), %0d later than TimerSlack (%0d cycles), %0d beyond TimerBound (%0d cycles)",
             seen, done_at - start, worst, worst * 48 / 125, worst_flow, late_slack, TimerSlack,
             bad, bound_cycles);
    axil.read_value(16'(32'(RegCounterBase2) + 4 * (CntTimerChecks - 32)), checks);
    $display("timer_load: %0d timer checks by the last deadline plus TimerBound, %0d in all, %0d polls saw a check before the first deadline, %0d event-lane replays while the timers were due",
             checks_due, checks, early, replays - replays_from);
    check(early == 0, $sformatf("%0d polls saw a timer check before the first deadline", early));
    check(checks_read && checks_due >= Flows,
          $sformatf("%0d timer checks by the last deadline plus TimerBound, %0d flows armed",
                    checks_due, Flows));
    check(bad == 0, $sformatf("%0d timeouts missing, early or beyond TimerBound", bad));
    sink.record = 1'b0;
    destroy_all(ids, 2);
  endtask

  // FIRST PROBE AFTER A FAILURE
  // Path 1 of a two-path flow drops everything and fails at its third timeout. By "Path health"
  // its first probe request leaves one probe interval after the failure, and by "Retransmit
  // timeout" no later than TimerSlack after that, for a probe_ns below rto_ns as for one above.
  task automatic test_first_probe();
    profile_t p;
    int unsigned flow, dead, probe_ns, rto_ns, key;
    longint unsigned t_fail, c_fail, c_end, first_req, first_grant;
    bit ok;
    if (!$value$plusargs("PROBE_NS=%d", probe_ns)) probe_ns = 10000;
    if (!$value$plusargs("RTO=%d", rto_ns)) rto_ns = 50000;
    p = timer_profile(rto_ns, probe_ns);
    load_profile(2, p);
    flow = 16 + $urandom_range(Flows - 17);
    dead = 1;
    key = flow * 8 + dead;
    create_paths(flow, 5, 2, 2, '0);
    for (int k = 0; k < 2; k++) fabric.link_bytes_per_ns[k] = 25.0;
    fabric.delay_ns = 3000;
    fabric.ecn_threshold_bytes = 1.0e12;
    fabric.down[dead] = 1'b1;
    fabric_on = 1'b1;
    check_timers = 1'b1;
    sink.record = 1'b1;
    sink.log.delete();
    ring(flow, 32'h4000_0000);

    wait_health(flow, dead, HealthFailed, 64'(4 * rto_ns) * 48 / 125 + 64'(4 * TimerSlack), ok);
    check(ok, $sformatf("path %0d of flow %0d never failed", dead, flow));
    c_fail = cycle;
    t_fail = model.flows[flow].health_ns[dead];
    wait_cycles(64'(3 * probe_ns) * 48 / 125 + 64'(3 * TimerSlack));
    c_end = cycle;

    first_req = (sb.probe_req_ns.exists(key) && sb.probe_req_ns[key].size() > 0) ?
        sb.probe_req_ns[key][0] : 0;
    first_grant = grant_after(flow, c_fail, 1'b1, dead);
    $display("first_probe: probe_ns %0d, rto_ns %0d, path failed at %0d ns, first probe request %0s, first probe grant %0s, bound %0d ns",
             probe_ns, rto_ns, t_fail,
             (first_req == 0) ? "none" : $sformatf("%0d ns later", first_req - t_fail),
             (first_grant == 0) ? "none" :
                 $sformatf("%0d ns later", time_base + cycles_to_ns(first_grant) - t_fail),
             probe_ns + cycles_to_ns(64'(TimerSlack) + 512));
    check(first_req != 0, "a probe request after the failure");
    check(first_grant != 0, "a probe grant after the failure");
    probe_intervals(flow, dead, p, t_fail, c_fail, c_end);
    sink.record = 1'b0;
    destroy_and_compare(flow, 5);
  endtask
