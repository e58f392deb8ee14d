// Host memory, event ring and telemetry tests, included in the body of tb_atr_top.

  // ENVIRONMENT
  atr_host_memory host;
  atr_ring_model ring;
  atr_ring_consumer consumer;

  bit muted[int unsigned];  // flows the fabric does not answer
  int unsigned muted_fill_per_mille = 1000;  // share of the filler's picks of a muted flow sent

  localparam longint unsigned RingBase = 64'h0000_0040_0000_0000;
  localparam longint unsigned IndexAddr = 64'h0000_0040_1000_0008;
  localparam int unsigned HostWindow = 262144;  // initial window of every profile

  // RESET AND INIT SWEEP MONITOR
  bit check_reset_ready = 1'b0;  // the ready outputs of the master, in the reset test only
  always @(negedge clk) if (area == AreaHost) begin
    #(SampleDelay);
    if (!bus.rst_n) begin
      if (bus.m_awvalid !== 1'b0 || bus.m_wvalid !== 1'b0 || bus.m_arvalid !== 1'b0 ||
          (check_reset_ready && (bus.m_bready !== 1'b0 || bus.m_rready !== 1'b0))) begin
        reset_violations++;
        if (reset_violations <= 5) begin
          check(1'b0, $sformatf("cycle %0d: host master active in reset: awvalid %b wvalid %b arvalid %b bready %b rready %b",
                                cycle, bus.m_awvalid, bus.m_wvalid, bus.m_arvalid, bus.m_bready,
                                bus.m_rready));
        end
      end
    end else if (first_fb_ready == 0) begin
      if (bus.m_awvalid !== 1'b0 || bus.m_wvalid !== 1'b0 || bus.m_arvalid !== 1'b0) begin
        reset_violations++;
        if (reset_violations <= 5) check(1'b0, $sformatf("cycle %0d: host valid during the init sweep", cycle));
      end
      if (bus.fb_ready === 1'b1) first_fb_ready = cycle;
    end
  end

  // FABRIC AND FILLER
  always @(negedge clk) if (area == AreaHost) begin
    if (bus.rst_n && fabric != null) begin
      if (fabric_on) fabric.step(bus.time_ns);
      if (filler_on && fb.queue.size() < 2 && filler_flows.size() > 0) begin
        fb_desc_t d;
        int unsigned f;
        f = filler_flows[$urandom_range(filler_flows.size() - 1)];
        if (!muted.exists(f) || $urandom_range(999) < muted_fill_per_mille) begin
          d = '0;
          d.kind = FbProbeReply;
          d.flow = 16'(f);
          d.gen = flow_gen[f];
          d.seq = fabric.next_seq(f);
          d.ts_echo = bus.time_ns[31:0] - 32'($urandom_range(3000));
          fb.queue.push_back(d);
        end
      end
    end
  end

  // TELEMETRY MODEL
  // An event is accepted when the scoreboard's model counted it in the cycle of its transfer.
  // Each TEL_SAMPLE write opens a spell in the cycle its bvalid rises, and an accepted event
  // counts in the spell in force in its beat cycle.
  localparam longint unsigned CloseCycles = 64;  // writes closer than this may leave events under the older value
  typedef struct {
    longint unsigned start;  // cycle of the bvalid rise
    int unsigned     sample;
    longint unsigned count[3];  // accepted events under each sampling choice
  } spell_t;
  spell_t spells[$];
  bit tel_write_pending = 1'b0;
  int unsigned tel_write_value = 0;
  bit [15:0] tel_match = '0;
  bit [15:0] tel_mask = '0;
  longint unsigned rtt_bins[8][16];
  longint unsigned ecn_bins[8][16];
  longint unsigned last_beats = 0;
  longint unsigned last_accepted = 0;
  longint unsigned last_beat_cycle = 0;

  function automatic int unsigned rtt_bin(int unsigned s);
    int msb;
    msb = -1;
    for (int i = 0; i < 32; i++) if (s[i]) msb = i;
    if (msb - 6 < 0) return 0;
    return (msb - 6 > 15) ? 15 : msb - 6;
  endfunction

  function automatic void tel_clear();
    for (int p = 0; p < 8; p++) begin
      for (int b = 0; b < 16; b++) begin
        rtt_bins[p][b] = 0;
        ecn_bins[p][b] = 0;
      end
    end
  endfunction

  function automatic void tel_open(longint unsigned start, int unsigned n);
    spell_t s;
    s.start = start;
    s.sample = n;
    s.count = '{0, 0, 0};
    spells.push_back(s);
    ring.open_spell(spells.size() - 1);
  endfunction

  function automatic void tel_reset();
    spells.delete();
    tel_write_pending = 1'b0;
    tel_open(cycle, 0);
    ring.spell_allowed[0] = 3'b001;
  endfunction

  // Choices that sample the next accepted event of the last spell, counted in cycle now.
  function automatic bit [2:0] tel_choices(longint unsigned now);
    bit [2:0] c;
    int unsigned i;
    i = spells.size() - 1;
    c = '0;
    spells[i].count[0]++;
    if (spells[i].sample != 0 && spells[i].count[0] % spells[i].sample == 0) c[0] = 1'b1;
    if (i > 0 && now - spells[i].start < CloseCycles) begin
      int unsigned older;
      older = spells[i-1].sample;
      spells[i].count[1]++;
      spells[i].count[2]++;
      if (older != 0 && (spells[i-1].count[0] + spells[i].count[1]) % older == 0) c[1] = 1'b1;
      if (older != 0 && spells[i].count[2] % older == 0) c[2] = 1'b1;
    end
    return c;
  endfunction

  always @(negedge clk) if (area == AreaHost) begin
    #(SampleDelay + 1);
    if (bus.rst_n && TelEn && spells.size() > 0) begin
      if (tel_write_pending && bus.bvalid === 1'b1 && bus.bready === 1'b1) begin
        tel_open(cycle, tel_write_value);
        tel_write_pending = 1'b0;
      end
      if (cycle - spells[$].start >= CloseCycles) ring.spell_allowed[spells.size()-1] = 3'b001;
    end
    if (bus.rst_n && sb != null && fb.beats != last_beats) begin
      fb_desc_t d;
      atr_model_flow f;
      int unsigned p;
      last_beat_cycle = cycle;
      d = fb_desc_t'(bus.fb_data);
      p = int'(d.path);
      if (sb.accepted != last_accepted && TelEn) begin
        f = model.flows[int'(d.flow)];
        if ((d.flow & tel_mask) == tel_match) begin
          if ((d.kind == FbAck || d.kind == FbProbeReply) && !d.retx) begin
            rtt_bins[p][rtt_bin(bus.time_ns[31:0] - d.ts_echo)]++;
          end
          ecn_bins[p][f.rtt[p].alpha[15:12]]++;
        end
        begin
          trace_event_t e;
          e.choices = tel_choices(cycle);
          e.spell = spells.size() - 1;
          e.index = spells[$].count[0];
          e.gen = d.gen;
          e.path = d.path;
          e.t_ns = bus.time_ns;
          e.payload = '{d.pos, 32'(f.rtt[p].srtt), 32'(f.cwnd[p]), f.flow_rate};
          e.payload_mask = '{32'hFFFF_FFFF, 32'h0FFF_FFFF, 32'h00FF_FFFF, 32'hFFFF_FFFF};
          // the model has no timeouts, so only pos is known for a flow that times out
          if (muted.exists(int'(d.flow))) e.payload_mask = '{32'hFFFF_FFFF, 0, 0, 0};
          if (e.choices != 0) ring.add_event(int'(d.flow), e);
        end
      end
    end
    last_beats = fb.beats;
    last_accepted = (sb != null) ? sb.accepted : 0;
  end

  // INTERRUPT ORDER AND COALESCING MONITOR
  // IRQ_ENABLE holds bit 2 only, so a rise of irq_o is a setting of IRQ_STATUS[2] that software
  // can see. Deliveries are the OKAY responses of producer index writes.
  int unsigned coal_count = 1;
  longint unsigned coal_time_ns = 10_000;
  longint unsigned coal_min_ns = 0;
  bit coal_check = 1'b0;
  longint unsigned delivered_ns[$];  // delivery times of records not yet signaled
  longint unsigned seen_index_b = 0;
  bit [31:0] last_index = 0;
  longint unsigned last_set_ns = 0;
  bit any_set = 1'b0;
  longint unsigned rule_since = 0;  // first cycle of the current spell of the rule, 0 if none
  longint unsigned irq_rises = 0;
  longint unsigned late_settings = 0;
  longint unsigned early_settings = 0;
  longint unsigned rises_without_delivery = 0;
  longint unsigned index_b_at_rise = 0;
  localparam int unsigned SetSlack = 6;  // 4 cycles of the rule plus the sampling offsets
  logic irq_q = 1'b0;

  function automatic bit coal_rule(longint unsigned now_ns);
    int unsigned need;
    need = (coal_count == 0) ? 1 : coal_count;
    if (delivered_ns.size() == 0) return 0;
    if (any_set && now_ns < last_set_ns + coal_min_ns) return 0;
    return delivered_ns.size() >= need || now_ns >= delivered_ns[0] + coal_time_ns;
  endfunction

  function automatic void coal_reset();
    delivered_ns.delete();
    seen_index_b = 0;
    last_index = 0;
    any_set = 1'b0;
    rule_since = 0;
    irq_q = 1'b0;
    index_b_at_rise = 0;
  endfunction

  always @(negedge clk) if (area == AreaHost) begin
    #(SampleDelay + 1);
    if (!bus.rst_n || host == null) begin
      irq_q = 1'b0;
    end else begin
      bit rose;
      rose = bus.irq === 1'b1 && !irq_q;
      if (rose) begin
        irq_rises++;
        if (host.index_b_cycles.size() == index_b_at_rise) begin
          rises_without_delivery++;
          check(1'b0, $sformatf("cycle %0d: IRQ_STATUS[2] set with no producer index response since the last setting",
                                cycle));
        end
        index_b_at_rise = host.index_b_cycles.size();
      end
      if (coal_check) begin
        if (rose) begin
          if (rule_since == 0) begin
            early_settings++;
            if (early_settings <= 5) begin
              check(1'b0, $sformatf("cycle %0d: IRQ_STATUS[2] set with %0d unsignaled records, oldest %0d ns, %0d ns after the last setting",
                                    cycle, delivered_ns.size(),
                                    delivered_ns.size() > 0 ? bus.time_ns - delivered_ns[0] : 0,
                                    bus.time_ns - last_set_ns));
            end
          end
          delivered_ns.delete();
          last_set_ns = bus.time_ns;
          any_set = 1'b1;
          rule_since = 0;
        end else if (rule_since != 0 && cycle - rule_since > SetSlack) begin
          // a setting not seen because the bit is still set, or a missed one
          if (bus.irq !== 1'b1) begin
            late_settings++;
            if (late_settings <= 5) begin
              check(1'b0, $sformatf("cycle %0d: IRQ_STATUS[2] not set %0d cycles after the rule held (%0d records)",
                                    cycle, cycle - rule_since, delivered_ns.size()));
            end
          end
          delivered_ns.delete();
          last_set_ns = bus.time_ns;
          any_set = 1'b1;
          rule_since = 0;
        end
      end
      while (seen_index_b < host.index_b_cycles.size()) begin
        bit [31:0] value;
        value = host.index_values[seen_index_b];
        for (bit [31:0] i = last_index; i != value; i++) delivered_ns.push_back(bus.time_ns);
        last_index = value;
        seen_index_b++;
      end
      if (coal_check && rule_since == 0 && coal_rule(bus.time_ns)) rule_since = cycle;
      irq_q = bus.irq === 1'b1;
    end
  end


  // PATH RECORDS
  // The reference model has no timeouts, so this test takes grants with its own sink and
  // checks the path records against the grants seen at the port and the counters.
  typedef struct {
    longint unsigned t;
    bit              probe;
    bit [15:0]       entropy;
    int unsigned     budget;
  } grant_seen_t;
  grant_seen_t grant_log[int unsigned][$];
  bit own_sink = 1'b0;
  longint unsigned probe_grants = 0;
  longint unsigned data_grants = 0;

  always @(negedge clk) if (area == AreaHost) begin
    if (own_sink) begin
      bus.gnt_ready = $urandom_range(99) < 90;
      #(SampleDelay);
      if (bus.rst_n && bus.gnt_valid && bus.gnt_ready) begin
        grant_desc_t g;
        g = grant_desc_t'(bus.gnt_data);
        grant_log[int'(g.flow)].push_back('{t: bus.time_ns, probe: g.probe, entropy: g.entropy,
                                            budget: int'(g.budget)});
        if (g.probe) probe_grants++;
        else begin
          data_grants++;
          // books G in the model for its bytes check; the model has no timeouts, so the grant
          // itself is not checked here
          void'(model.grant(g, bus.time_ns));
          if (!muted.exists(int'(g.flow))) fabric.on_grant(g, bus.time_ns);
        end
      end
    end
  end

  // Entropy of the first grant of the given kind of the flow in [t, limit_ns), 0 if none.
  function automatic bit [16:0] entropy_after(int unsigned flow, longint unsigned t,
                                              longint unsigned limit_ns, bit probe);
    foreach (grant_log[flow][i]) begin
      if (grant_log[flow][i].t >= limit_ns) break;
      if (grant_log[flow][i].t >= t && grant_log[flow][i].probe == probe) begin
        return {1'b1, grant_log[flow][i].entropy};
      end
    end
    return '0;
  endfunction

  // HELPERS
  task automatic apply_reset(int unsigned cycles);
    reset_assert();
    repeat (cycles) @(negedge clk);
    ring = new();
    consumer.model = ring;
    consumer.cons = 0;
    tel_reset();
    tel_match = '0;
    tel_mask = '0;
    tel_clear();
    coal_reset();
    host.index_b_cycles.delete();
    host.index_values.delete();
    reset_release();
  endtask

  function automatic void ring_doorbell(int unsigned flow, int unsigned count);
    db_desc_t d;
    d = '0;
    d.flow = 16'(flow);
    d.gen = flow_gen[flow];
    d.count = count;
    db.queue.push_back(d);
  endfunction

  // Flow IDs below 4,096 and below Flows in random order, so spill never evicts.
  function automatic void pick_ids(int unsigned n, ref int unsigned ids[$]);
    int unsigned all[$];
    for (int unsigned f = 0; f < 4096 && f < Flows; f++) all.push_back(f);
    all.shuffle();
    ids.delete();
    for (int unsigned i = 0; i < n && i < all.size(); i++) ids.push_back(all[i]);
  endfunction

  task automatic read_counter(int unsigned i, output bit [31:0] value);
    rd_value(16'(i < 32 ? 32'(RegCounterBase) + 4 * i : 32'h500 + 4 * (i - 32)), value);
  endtask

  // The register lock keeps the consumer's writes out, so the next bvalid is this write's.
  task automatic tel_sample_set(int unsigned n, bit held = 1'b0);
    bit [1:0] resp;
    if (!held) consumer.lock.get(1);
    tel_write_value = n;
    tel_write_pending = 1'b1;
    axil.write(RegTelSample, n, resp);
    if (!held) consumer.lock.put(1);
    check(resp == 2'b00 && !tel_write_pending,
          $sformatf("TEL_SAMPLE write of %0d: response %0d, bvalid seen %0d", n, resp,
                    !tel_write_pending));
    tel_write_pending = 1'b0;
  endtask

  // Writes TEL_SAMPLE once no beat has moved for 300 cycles.
  task automatic tel_sample_write(int unsigned n);
    longint unsigned start;
    start = cycle;
    while ((fb.queue.size() > 0 || cycle - last_beat_cycle < 300) && cycle - start < 100000) begin
      @(negedge clk);
    end
    check(cycle - start < 100000, "feedback quiet before a TEL_SAMPLE write");
    tel_sample_set(n);
  endtask

  // RING SETUP AND TRAFFIC
  task automatic ring_setup(int unsigned size_log2, int unsigned count, longint unsigned time_ns,
                            longint unsigned min_ns);
    host.regions.delete();
    host.regions.push_back('{base: RingBase, size: RecordBytes * (64'd1 << size_log2)});
    host.regions.push_back('{base: IndexAddr & ~64'h1F, size: RecordBytes});
    host.ring_base = RingBase;
    host.ring_bytes = RecordBytes * (64'd1 << size_log2);
    host.index_addr = IndexAddr;
    consumer.size_log2 = size_log2;
    consumer.cons = 0;
    wr_ok(RegRingBaseLo, RingBase[31:0]);
    wr_ok(RegRingBaseHi, RingBase[63:32]);
    wr_ok(RegRingSize, size_log2);
    wr_ok(RegRingIndexLo, IndexAddr[31:0]);
    wr_ok(RegRingIndexHi, IndexAddr[63:32]);
    wr_ok(RegCoalCount, count);
    wr_ok(RegCoalTime, 32'(time_ns));
    wr_ok(RegCoalMin, 32'(min_ns));
    coal_count = count;
    coal_time_ns = time_ns;
    coal_min_ns = min_ns;
    wr_ok(RegIrqEnable, 32'd1 << 2);
    wr_ok(RegRingCtrl, 32'd1);
  endtask

  task automatic traffic_start(int unsigned n, int unsigned sample);
    int unsigned ids[$];
    pick_ids(n, ids);
    load_profile(0, make_profile(Rate800G, Rate800G, 12, 32'd1_000_000, HostWindow));
    create_flows(ids, 0, 1);
    wait_cycles(2000);
    foreach (ids[i]) ring_doorbell(ids[i], 32'h4000_0000);
    if (TelEn) tel_sample_write(sample);
    // A 4 KB grant in every cycle is 1,573 bytes per ns. The link carries more, so the fabric
    // builds no queue, the RTT stays below the target and the windows stay open.
    fabric.link_bytes_per_ns[0] = 2000.0;
    // +LINK=1000 runs the slower link on which the windows close
    begin
      int unsigned link;
      if ($value$plusargs("LINK=%d", link)) fabric.link_bytes_per_ns[0] = real'(link);
    end
    fabric.ecn_threshold_bytes = 1.0e12;
    fabric.delay_ns = 1500;
    filler_flows = ids;
    fabric_on = 1'b1;
    filler_on = 1'b1;
  endtask

  // Stops the traffic and waits until the ring is empty and every record is consumed.
  task automatic traffic_stop_and_drain(longint unsigned limit);
    bit [31:0] value;
    longint unsigned start;
    filler_on = 1'b0;
    fabric_on = 1'b0;
    start = cycle;
    if (TelEn) tel_sample_write(0);
    wait_cycles(200);
    do begin
      wait_cycles(500);
      rd_value(RegRingStatus, value);
    end while ((value[8:2] != 0 || value[10] ||
                host.read_word(IndexAddr) != consumer.cons) && cycle - start < limit);
    check(cycle - start < limit,
          $sformatf("ring drained and consumed within %0d cycles: status %h, index %0d, consumed %0d",
                    limit, value, host.read_word(IndexAddr), consumer.cons));
  endtask

  // Every record was read once, and every sample of the model is a trace record in the ring or
  // a drop counted by the engine.
  task automatic ring_final(string label);
    bit [31:0] dropped, records, errors, overflow, accepted, status, prod;
    longint unsigned due, due_high;
    read_counter(CntTraceDropped, dropped);
    read_counter(CntRingRecords, records);
    read_counter(CntRingErrors, errors);
    read_counter(CntRingOverflow, overflow);
    read_counter(16, accepted);
    rd_value(RegRingStatus, status);
    rd_value(RegRingProd, prod);
    ring.samples_due(due, due_high);
    $display("%s: RING_STATUS %h, RING_PROD %0d, COUNTER[35] %0d, COUNTER[16] %0d (model %0d)", label,
             status, prod, overflow, accepted, model.counter_value(16));
    $display("%s: %0d records read, %0d trace records, %0d to %0d samples due, COUNTER[39] %0d, COUNTER[34] %0d, COUNTER[37] %0d",
             label, ring.received, ring.traces, due, due_high, dropped, records, errors);
    $display("%s: host %0d record writes, %0d index writes, %0d errors sent, %0d responses reordered, %0d interrupts (%0d empty)",
             label, host.record_writes, host.index_writes, host.errors_sent, host.reordered,
             consumer.interrupts, consumer.empty_interrupts);
    check(ring.mismatches == 0, $sformatf("%s: %0d records out of order or wrong", label,
                                          ring.mismatches));
    check(ring.traces + longint'(dropped) >= due && ring.traces + longint'(dropped) <= due_high,
          $sformatf("%s: %0d trace records read and %0d counted as dropped, %0d to %0d samples due",
                    label, ring.traces, dropped, due, due_high));
    check(accepted == model.counter_value(16),
          $sformatf("%s: COUNTER[16] %0d, model %0d", label, accepted, model.counter_value(16)));
    check(longint'(records) == ring.received,
          $sformatf("%s: COUNTER[34] %0d, %0d records delivered", label, records, ring.received));
    check(host.violations == 0, $sformatf("%s: %0d host protocol violations", label,
                                          host.violations));
    check(ring.traces > 0 && ring.received > 0, $sformatf("%s: records made", label));
  endtask

  // Reads the histograms and compares them with the model.
  task automatic check_histograms(string label);
    bit [31:0] value;
    int unsigned bad;
    longint unsigned total;
    bad = 0;
    total = 0;
    for (int p = 0; p < int'(Paths); p++) begin
      for (int b = 0; b < 16; b++) begin
        for (int e = 0; e < 2; e++) begin
          longint unsigned want;
          want = e ? ecn_bins[p][b] : rtt_bins[p][b];
          if (want > 64'hFFFF_FFFF) want = 64'hFFFF_FFFF;
          wr_ok(RegTelHistSel, 32'(b) | (32'(e) << 4) | (32'(p) << 5));
          rd_value(RegTelHistData, value);
          total += value;
          if (value != want) begin
            bad++;
            if (bad <= 8) check(1'b0, $sformatf("%s: %s bin %0d of path %0d is %0d, model %0d",
                                                 label, e ? "ECN" : "RTT", b, p, value, want));
          end
        end
      end
    end
    $display("%s: histograms hold %0d counts, %0d bins differ", label, total, bad);
    check(bad == 0 && total > 0, $sformatf("%s: histograms", label));
  endtask

  // MINIMAL BUILD: RING REGISTERS AND A SILENT MASTER
  typedef struct {
    bit [15:0] addr;
    bit [31:0] reset;
  } reg_reset_t;

  task automatic test_idle();
    bit [31:0] value;
    bit [1:0] resp;
    reg_reset_t resets[$];
    resets = '{'{RegRingBaseLo, 0}, '{RegRingBaseHi, 0}, '{RegRingSize, 4}, '{RegRingCtrl, 0},
               '{RegRingProd, 0}, '{RegRingCons, 0}, '{RegRingIndexLo, 0}, '{RegRingIndexHi, 0},
               '{RegCoalCount, 1}, '{RegCoalTime, 10000}, '{RegCoalMin, 0}, '{RegRingStatus, 0}};
    foreach (resets[i]) begin
      rd(resets[i].addr, value, resp);
      check(resp == 2'b00 && value == resets[i].reset,
            $sformatf("ring register %h after reset: %h response %0d, expected %h", resets[i].addr,
                      value, resp, resets[i].reset));
    end
    wr(RegRingProd, 32'd5, resp);
    check(resp == 2'b10, $sformatf("write of RING_PROD: response %0d", resp));
    wr(RegRingStatus, 32'd5, resp);
    check(resp == 2'b10, $sformatf("write of RING_STATUS: response %0d", resp));
    wr_ok(RegCoalCount, 32'h0012_3456);
    rd_value(RegCoalCount, value);
    check(value == 32'h3456, $sformatf("COAL_COUNT keeps [15:0]: %h", value));
    ring_setup(6, 1, 10_000, 0);
    rd_value(RegRingCtrl, value);
    check(value == 1, $sformatf("RING_CTRL %h after enable", value));
    rd_value(RegRingStatus, value);
    check(value == 1, $sformatf("RING_STATUS %h with an empty ring", value));
    wr_ok(RegRingCons, 32'd0);
    traffic_start(64, 0);
    wait_cycles(30000);
    filler_on = 1'b0;
    fabric_on = 1'b0;
    wait_cycles(2000);
    rd_value(RegRingProd, value);
    check(value == 0, $sformatf("RING_PROD %0d with no record made", value));
    rd_value(RegIrqStatus, value);
    check(value[3:2] == 0, $sformatf("IRQ_STATUS %h with no record made", value));
    $display("idle: %0d feedback beats, %0d accepted, %0d grants, %0d host requests", fb.beats,
             sb.accepted, sink.grants, host.requests);
    check(sb.accepted > 1000 && sink.grants > 1000, "traffic ran");
    check(host.requests == 0 && host.violations == 0,
          $sformatf("%0d host requests with no record made", host.requests));
  endtask

  // RECORD ORDER, HOST ORDERING AND HISTOGRAMS
  task automatic test_order();
    bit [31:0] value;
    int unsigned sample;

    // The slow host delivers one batch of at most 16 records per two 448-cycle answers plus
    // the batch's 16 beats, one record per 57 cycles. Events are accepted in about every
    // cycle, so the sampling interval is doubled from that to keep the overflow queue from
    // filling, which would drop trace records with room in the ring.
    sample = 16;
    if (host.mode == HostSlow) sample = 2 * (2 * SlowCycles + 16) / 16;
    $display("order: TEL_SAMPLE %0d", sample);

    wr_ok(RegTelMask, 32'h0003);
    wr_ok(RegTelMatch, 32'h0001);
    tel_mask = 16'h0003;
    tel_match = 16'h0001;
    ring_setup(8, 4, 5_000, 0);
    traffic_start(256, sample);
    rd_value(RegTelSample, value);
    check(value == sample, $sformatf("order: TEL_SAMPLE reads %0d after a write of %0d", value,
                                     sample));
    rd_value(RegTelMask, value);
    check(value == 3, $sformatf("order: TEL_MASK reads %0d after a write of 3", value));
    rd_value(RegBuild, value);
    check(value[18:16] == 3'b111 && value[3:0] == 4'(Paths),
          $sformatf("order: BUILD %h in the default build", value));
    wait_cycles(60000);
    traffic_stop_and_drain(200000);
    ring_final("order");
    read_counter(CntTraceDropped, value);
    check(value == 0, $sformatf("order: %0d trace records dropped with room in the ring", value));
    check_histograms("order");
  endtask

  // TEL_SAMPLE WRITTEN UNDER TRAFFIC
  task automatic test_sample();
    // Each close pair has values whose three choices sample different events between the two.
    int unsigned values[$] = '{7, 3, 2, 5, 9, 4, 1, 11};
    bit close[$] = '{0, 0, 0, 1, 0, 0, 0, 1};  // written right after the previous value
    int unsigned first;
    longint unsigned between;
    ring_setup(8, 4, 5_000, 0);
    traffic_start(256, 16);
    first = spells.size();
    // The consumer shares the register bus, so it is kept off it across a close pair.
    foreach (values[i]) begin
      bit pair_first;
      pair_first = (i + 1 < values.size()) && close[i+1];
      if (!close[i]) wait_cycles(8000);
      if (pair_first) consumer.lock.get(1);
      tel_sample_set(values[i], pair_first || close[i]);
      if (close[i]) consumer.lock.put(1);
    end
    wait_cycles(8000);
    traffic_stop_and_drain(200000);
    between = 0;
    for (int i = first; i < int'(spells.size()) - 1; i++) begin
      longint unsigned gap;
      gap = spells[i+1].start - spells[i].start;
      $display("sample: TEL_SAMPLE %0d in force from cycle %0d for %0d cycles, %0d accepted events, choices left %b",
               spells[i].sample, spells[i].start, gap, spells[i].count[0], ring.choices_left(i));
      if (gap < CloseCycles) begin
        $display("sample: samples due between the close writes under each choice: %0d, %0d, %0d",
                 ring.spell_due[i][0], ring.spell_due[i][1], ring.spell_due[i][2]);
        check(ring.spell_due[i][0] != ring.spell_due[i][1] ||
              ring.spell_due[i][0] != ring.spell_due[i][2],
              "sample: the choices differ between the close writes");
        between += spells[i].count[0];
        check(gap <= 12, $sformatf("sample: close writes %0d cycles apart", gap));
      end
      // every write under traffic falls among accepted events
      check(spells[i-1].count[0] > 0 && spells[i].count[0] > 0,
            $sformatf("sample: events on both sides of the write at cycle %0d", spells[i].start));
    end
    check(between > 0, "sample: accepted events between close writes");
    ring_final("sample");
  endtask

  // USE CASE 5: SOFTWARE STOPS CONSUMING UNDER TRAFFIC
  task automatic test_stall();
    longint unsigned acc0, gnt0, window;
    bit [31:0] overflow;
    real fb_share, gnt_share;
    ring_setup(6, 1, 5_000, 0);
    traffic_start(512, 50);
    wait_cycles(5000);
    window = 100000;
    consumer.stall_until = cycle + window;
    acc0 = sb.accepted_cycles;
    gnt0 = sb.grant_cycles;
    wait_cycles(window);
    fb_share = real'(sb.accepted_cycles - acc0) / real'(window);
    gnt_share = real'(sb.grant_cycles - gnt0) / real'(window);
    $display("stall: over %0d cycles without consumption, feedback accepted on %0.2f%% of cycles, grants on %0.2f%%",
             window, 100.0 * fb_share, 100.0 * gnt_share);
    check(fb_share >= 0.95, $sformatf("stall: feedback accepted on %0.4f of cycles", fb_share));
    check(gnt_share >= 0.95, $sformatf("stall: grants on %0.4f of cycles", gnt_share));
    wait_cycles(20000);
    traffic_stop_and_drain(400000);
    read_counter(CntRingOverflow, overflow);
    $display("stall: COUNTER[35] %0d", overflow);
    check(overflow > 0, "stall: records entered the overflow queue");
    ring_final("stall");
  endtask

  // HOST WRITE ERRORS AND RE-ENABLE
  task automatic error_round(string what, bit index, bit [1:0] resp);
    bit [31:0] value, errors0;
    longint unsigned start;
    read_counter(CntRingErrors, errors0);
    host.fail_resp = resp;
    if (index) host.fail_index = 1;
    else host.fail_records = 1;
    start = cycle;
    do begin
      wait_cycles(50);
      rd_value(RegIrqStatus, value);
    end while (!value[3] && cycle - start < 100000);
    check(value[3], $sformatf("%s: IRQ_STATUS[3] set", what));
    wait_cycles(200);
    rd_value(RegRingCtrl, value);
    check(value[0] == 1'b0, $sformatf("%s: RING_CTRL.enable reads %0d", what, value[0]));
    rd_value(RegRingStatus, value);
    check(value[1:0] == 2'b10 && !value[10],
          $sformatf("%s: RING_STATUS %h, expected error, disabled and no batch in flight", what,
                    value));
    read_counter(CntRingErrors, value);
    check(value - errors0 == 1, $sformatf("%s: COUNTER[37] rose by %0d", what, value - errors0));
    wait_cycles(2000);
    host.done_records.delete();
    wr_ok(RegIrqStatus, 32'd1 << 3);
    wr_ok(RegRingCtrl, 32'd1);
    rd_value(RegRingStatus, value);
    check(value[1:0] == 2'b01, $sformatf("%s: RING_STATUS %h after re-enable", what, value));
  endtask

  task automatic test_error();
    ring_setup(8, 2, 5_000, 0);
    traffic_start(256, 24);
    wait_cycles(10000);
    error_round("record SLVERR", 1'b0, 2'b10);
    wait_cycles(10000);
    error_round("index SLVERR", 1'b1, 2'b10);
    wait_cycles(10000);
    error_round("record DECERR", 1'b0, 2'b11);
    wait_cycles(10000);
    error_round("index DECERR", 1'b1, 2'b11);
    wait_cycles(10000);
    traffic_stop_and_drain(200000);
    ring_final("error");
  endtask

  // INTERRUPT COALESCING
  task automatic test_coal();
    string mode;
    if (!$value$plusargs("COAL=%s", mode)) mode = "count";
    coal_check = 1'b1;
    case (mode)
      "count": ring_setup(10, 8, 1_000_000, 0);
      "timer": ring_setup(10, 1000, 20_000, 0);
      default: ring_setup(10, 1, 10_000, 40_000);
    endcase
    traffic_start(64, (mode == "timer") ? 400 : 97);
    wait_cycles(150000);
    traffic_stop_and_drain(400000);
    $display("coal %s: %0d settings seen, %0d early, %0d late, %0d consumer passes", mode,
             irq_rises, early_settings, late_settings, consumer.interrupts);
    check(irq_rises >= 5, $sformatf("coal %s: %0d settings seen", mode, irq_rises));
    ring_final({"coal ", mode});
  endtask


  // PATH FAILED, PATH RECOVERED AND COALESCED RECORDS
  task automatic test_paths();
    int unsigned ids[$];
    profile_t p;
    bit [31:0] failures, recoveries, folded, lost_bytes, timeouts, timer_checks;
    longint unsigned single[2], coalesced, bad, matched[2];
    int next_record[$];
    int later[int unsigned];
    bit failed_state[int unsigned];
    ring_setup(4, 1, 5_000, 0);
    p = make_profile(Rate1G * 10, Rate1G * 10, 12, 32'd1_000_000, HostWindow);
    p.wnd_init = 24'd16384;
    p.rto_ns = 32'd20_000;
    p.probe_ns = 32'd20_000;
    load_profile(1, p);
    pick_ids(32, ids);
    create_flows(ids, 1, 3);
    wait_cycles(2000);
    foreach (ids[i]) begin
      ring_doorbell(ids[i], 32'h4000_0000);
      if (i < 16) muted[ids[i]] = 1'b1;
      if (i < 16) fabric.mute[ids[i]] = 1'b1;
    end
    tel_sample_write(3);
    // Filler probe replies reach a muted flow about once in 16,000 cycles, so a failed path is
    // sometimes recovered before its first probe grant and sometimes after it.
    muted_fill_per_mille = 2;
    fabric.link_bytes_per_ns[0] = 100.0;
    fabric.ecn_threshold_bytes = 1.0e12;
    fabric.delay_ns = 2000;
    fabric_on = 1'b1;
    filler_flows = ids;
    filler_on = 1'b1;
    wait_cycles(150000);
    consumer.stall_until = cycle + 150000;
    wait_cycles(300000);
    traffic_stop_and_drain(400000);
    read_counter(CntPathFailures, failures);
    read_counter(CntPathRecoveries, recoveries);
    read_counter(CntRingFlagged, folded);
    read_counter(CntTimeoutBytes, lost_bytes);
    read_counter(CntTimeouts, timeouts);
    read_counter(CntTimerChecks, timer_checks);
    $display("paths: COUNTER[28] %0d timeouts, COUNTER[32] %0d timer checks", timeouts, timer_checks);
    single = '{0, 0};
    matched = '{0, 0};
    // the next record of the same flow, -1 if none
    for (int i = ring.path_log.size() - 1; i >= 0; i--) begin
      int unsigned flow;
      flow = int'(ring.path_log[i][31:16]);
      next_record.push_front(later.exists(flow) ? later[flow] : -1);
      later[flow] = i;
    end
    coalesced = 0;
    bad = 0;
    foreach (ring.path_log[i]) begin
      bit [255:0] r;
      int unsigned flow;
      bit [16:0] next;
      longint unsigned t;
      r = ring.path_log[i];
      flow = int'(r[31:16]);
      t = r[127:64];
      if (r[8]) begin
        coalesced++;
        if (r[7:0] != 8'd1 || r[42:40] != 0 || r[39:32] != 8'd3 || r[255:160] != 0 ||
            r[159:144] != 0 || r[143:137] != 0 || r[135:129] != 0) begin
          bad++;
          if (bad <= 5) check(1'b0, $sformatf("paths: coalesced record %s", ring.show(r)));
        end
        // a flag stands for any number of lost records, so only the latest state is known
        if (r[128] || r[136]) failed_state[flow] = r[128];
        continue;
      end
      if (!(r[7:0] inside {8'd1, 8'd2}) || !muted.exists(flow) || r[42:40] != 0 ||
          r[39:32] != 8'd3) begin
        bad++;
        if (bad <= 5) check(1'b0, $sformatf("paths: unexpected record %s", ring.show(r)));
        continue;
      end
      single[r[7:0] - 1]++;
      if (failed_state.exists(flow) && failed_state[flow] == (r[7:0] == 8'd1)) begin
        bad++;
        if (bad <= 5) check(1'b0, $sformatf("paths: record %s repeats the path state", ring.show(r)));
      end
      failed_state[flow] = r[7:0] == 8'd1;
      // The grants up to the flow's next record carry this record's entropy. After a
      // coalesced record the entropy in between is not known.
      if (r[143:128] == 0) begin
        bad++;
        if (bad <= 5) check(1'b0, $sformatf("paths: record %s with entropy 0", ring.show(r)));
      end
      if (next_record[i] >= 0 && ring.path_log[next_record[i]][8]) continue;
      next = entropy_after(flow, t, next_record[i] >= 0 ? ring.path_log[next_record[i]][127:64] :
                           64'hFFFF_FFFF_FFFF_FFFF, r[7:0] == 8'd1);
      if (!next[16]) continue;
      matched[r[7:0]-1]++;
      if (next[15:0] != r[143:128]) begin
        bad++;
        if (bad <= 5) check(1'b0, $sformatf("paths: record %s, next %s grant has entropy %h", ring.show(r),
                                            r[7:0] == 8'd1 ? "probe" : "data", next[15:0]));
      end
    end
    $display("paths: %0d failed and %0d recovered records, %0d coalesced; COUNTER[29] %0d, COUNTER[31] %0d, COUNTER[36] %0d, COUNTER[33] %0d; %0d probe and %0d data grants",
             single[0], single[1], coalesced, failures, recoveries, folded, lost_bytes,
             probe_grants, data_grants);
    check(bad == 0, $sformatf("paths: %0d bad path records", bad));
    $display("paths: entropy of %0d failed records matched by a probe grant, of %0d recovered records by a data grant",
             matched[0], matched[1]);
    check(single[0] > 0 && single[1] > 0 && coalesced > 0,
          "paths: failed, recovered and coalesced records seen");
    check(matched[0] > 0 && matched[1] > 0, "paths: record entropy compared with grants");
    check(single[0] + single[1] + longint'(folded) == longint'(failures) + longint'(recoveries),
          $sformatf("paths: %0d records delivered and %0d folded, %0d failures and %0d recoveries counted",
                    single[0] + single[1], folded, failures, recoveries));
    check(coalesced <= longint'(folded), $sformatf("paths: %0d coalesced records for %0d folded",
                                                   coalesced, folded));
    ring_final("paths");
  endtask

  // RESET IN MID-BATCH
  task automatic test_reset();
    bit [31:0] value;
    bit [1:0] resp;
    longint unsigned start;
    ring_setup(8, 1, 5_000, 0);
    host.latency_min = 20;
    host.latency_max = 200;
    traffic_start(128, 8);
    wait_cycles(20000);
    // The consumer stops first, so that no register access of its own is cut by the reset.
    consumer.enabled = 1'b0;
    consumer.lock.get(1);
    consumer.lock.put(1);
    start = cycle;
    while (!(host.pending.size() > 1 && host.bursts.size() == 0) && cycle - start < 50000) begin
      @(negedge clk);
    end
    check(host.pending.size() > 1, "reset: a batch in flight at the reset");
    $display("reset: reset with %0d responses outstanding, %0d records read so far",
             host.pending.size(), ring.received);
    @(negedge clk);
    bus.rst_n = 1'b0;
    repeat (3) @(negedge clk);
    bus.rst_n = 1'b1;
    // first cycle after reset: two flops of synchronizer, then the register is served
    @(negedge clk);
    @(negedge clk);
    consumer.lock.get(1);
    axil.read(RegRingProd, value, resp, 1'b1);
    consumer.lock.put(1);
    check(resp == 2'b00 && value == 0,
          $sformatf("reset: RING_PROD read in the first cycle after reset: %h response %0d", value,
                    resp));
    rd(RegRingCtrl, value, resp);
    check(resp == 2'b00 && value == 0, $sformatf("reset: RING_CTRL %h after reset", value));
    apply_reset(4);
    wait_init();
    consumer.enabled = 1'b1;
    host.latency_min = 2;
    host.latency_max = 40;
    host.record_writes = 0;
    host.index_writes = 0;
    for (longint unsigned a = 0; a < 256; a++) host.mem.delete((RingBase >> 5) + a);
    host.mem.delete(IndexAddr >> 5);
    ring_setup(8, 1, 5_000, 0);
    traffic_start(128, 8);
    wait_cycles(20000);
    traffic_stop_and_drain(200000);
    ring_final("reset");
  endtask

  // MAIN
  initial if (area == AreaHost) begin
    string test;
    power_up();
    host = new(bus);
    ring = new();
    consumer = new(bus, axil, host, ring);
    axil_lock = consumer.lock;
    if (!$value$plusargs("TEST=%s", test)) test = "idle";
    own_sink = test == "paths";
    check_reset_ready = test == "reset";
    fork
      fb.run();
      db.run();
      host.run();
      consumer.run();
    join_none
    if (!own_sink) begin
      fork
        sink.run();
      join_none
    end
    repeat (4) @(negedge clk);
    apply_reset(4);
    wait_init();
    case (test)
      "idle": test_idle();
      "order": test_order();
      "sample": test_sample();
      "stall": test_stall();
      "error": test_error();
      "coal": test_coal();
      "reset": test_reset();
      "paths": test_paths();
      default: check(1'b0, {"unknown test ", test});
    endcase
    check(reset_violations == 0, $sformatf("%0d reset or init violations", reset_violations));
    host.mode_report();
    report();
  end
