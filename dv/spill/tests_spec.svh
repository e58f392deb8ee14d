  // DOORBELLS AROUND EVICTS, INSTALLS AND FAILURES
  // Doorbell beats of one flow as they transfer on s_db, with their cycles.
  int unsigned spec_db_flow = 32'hFFFF_FFFF;
  db_desc_t spec_db_seen[$];
  longint unsigned spec_db_seen_cycle[$];
  longint unsigned spec_fb_cycle = 0;  // last feedback beat of spec_fb_flow
  int unsigned spec_fb_flow = 32'hFFFF_FFFF;

  always @(negedge clk) begin
    db_desc_t d;
    fb_desc_t f;
    #(SampleDelay + 1);
    d = db_desc_t'(bus.db_data);
    f = fb_desc_t'(bus.fb_data);
    if (bus.rst_n && bus.db_valid && bus.db_ready && int'(d.flow) == spec_db_flow) begin
      spec_db_seen.push_back(d);
      spec_db_seen_cycle.push_back(cycle);
    end
    if (bus.rst_n && bus.fb_valid && bus.fb_ready && int'(f.flow) == spec_fb_flow) spec_fb_cycle = cycle;
  end

  // With +SPEC_TRACE, the fetch entry phases and doorbell lookups of spec_db_flow are printed.
  atr_spill_pkg::fetch_phase_e spec_phase_seen[16];
  bit spec_entry_seen[16];
  bit spec_lookup_seen = 1'b0;

  always @(negedge clk) begin
    if (bus.rst_n && spec_db_flow != 32'hFFFF_FFFF && $test$plusargs("SPEC_TRACE")) begin
      for (int e = 0; e < 16; e++) begin
        bit here;
        here = u_dut.gen_spill.u_spill.fe_valid[e] &&
               int'(u_dut.gen_spill.u_spill.fe_flow[e]) == spec_db_flow;
        if (here && (!spec_entry_seen[e] || spec_phase_seen[e] != u_dut.gen_spill.u_spill.fe_phase[e])) begin
          $display("trace %0d: entry %0d of flow %0d in phase %s, held %0d count %0d", cycle, e, spec_db_flow,
                   u_dut.gen_spill.u_spill.fe_phase[e].name(), u_dut.gen_spill.u_spill.fe_held[e],
                   u_dut.gen_spill.u_spill.fe_count[e]);
        end
        if (!here && spec_entry_seen[e]) $display("trace %0d: entry %0d of flow %0d freed", cycle, e, spec_db_flow);
        spec_entry_seen[e] = here;
        spec_phase_seen[e] = u_dut.gen_spill.u_spill.fe_phase[e];
      end
      if (u_dut.gen_spill.u_spill.u_db.dbb_valid_q &&
          int'(u_dut.gen_spill.u_spill.u_db.dbb_item_q.flow) == spec_db_flow) begin
        if (!spec_lookup_seen || u_dut.gen_spill.u_spill.u_db.dbb_done) begin
          $display("trace %0d: doorbell of flow %0d count %0d in the lookup: state %s pass %0d merge %0d stall %0d done %0d",
                   cycle, spec_db_flow, u_dut.gen_spill.u_spill.u_db.dbb_item_q.count,
                   u_dut.gen_spill.u_spill.u_db.dbb_state.name(), u_dut.gen_spill.u_spill.u_db.dbb_pass,
                   u_dut.gen_spill.u_spill.u_db.dbb_merge, u_dut.gen_spill.u_spill.u_db.dbb_stall,
                   u_dut.gen_spill.u_spill.u_db.dbb_done);
        end
        spec_lookup_seen = !u_dut.gen_spill.u_spill.u_db.dbb_done;
      end else begin
        spec_lookup_seen = 1'b0;
      end
    end
  end

  function automatic record_header_t spec_header(int unsigned flow);
    longint unsigned line;
    line = (SpillBase + 64'(SpillRecordBytes) * 64'(flow)) >> 5;
    return header_of(spill_host.mem.exists(line) ? spill_host.mem[line] : '0);
  endfunction

  function automatic db_desc_t spec_db(int unsigned flow, int unsigned gen, int unsigned count);
    db_desc_t d;
    d = '0;
    d.flow = 16'(flow);
    d.gen = 8'(gen);
    d.count = count;
    return d;
  endfunction

  // Queues a feedback beat and a doorbell so that the driver presents the doorbell 'offset'
  // cycles after the feedback beat (before it when negative). Both streams are otherwise idle
  // and ready, so each beat transfers in the cycle it is presented.
  task automatic spec_pair(fb_desc_t f, db_desc_t d, int offset, db_desc_t lead[$]);
    int first, last;
    first = (offset < 0) ? offset : 0;
    last = (offset > 0) ? offset : 0;
    for (int t = first - lead.size(); t <= last; t++) begin
      @(negedge clk);
      #(SampleDelay + 2);
      if (t == 0) fb.queue.push_back(f);
      if (t >= offset - lead.size() && t < offset) db.queue.push_back(lead[t-offset+lead.size()]);
      if (t == offset) db.queue.push_back(d);
    end
  endtask

  // A doorbell of flow A offered from 4 cycles before to 48 cycles after the event of flow B
  // whose miss evicts A. In the second pass four doorbells of other on-chip flows go just ahead
  // of it on s_db. Each doorbell raises A's count by 256 bytes, and no later doorbell repairs a
  // lost one, so A must be granted exactly its last count once it is back on chip. Every
  // doorbell names a live flow with its own generation and is ahead, so COUNTER[17] takes each
  // of them once and COUNTER[18] and [20] stay at 0.
  task automatic test_spec_db_evict();
    int unsigned count, doorbells, lost, in_record, held, iteration;
    int unsigned others[4];
    int unsigned other_count;
    longint unsigned t0, at, wb_a, r_b;
    string lost_list;
    bit [31:0] value;
    base_setup(3, Rate800G, 12);
    spill_host.read_latency_min = 8;
    spill_host.read_latency_max = 40;
    ack_delay_cycles = 20;
    acks_for[FlowA] = 1;
    foreach (others[i]) begin
      others[i] = 100 + i;
      acks_for[others[i]] = 1;
      create(others[i], 1);
    end
    create(FlowB, 3);
    t0 = cycle;
    create(FlowA, 1);
    wait_write_back(FlowB, t0, 20000, at);
    wait_cycles(2000);
    spec_db_flow = FlowA;
    spec_fb_flow = FlowB;
    count = 0;
    other_count = 0;
    doorbells = 0;
    lost = 0;
    in_record = 0;
    held = 0;
    iteration = 0;
    lost_list = "";
    for (int pass = 0; pass < 2; pass++) begin
      for (int offset = -4; offset <= 48; offset++) begin
        db_desc_t lead[$];
        record_header_t h;
        int db_offset;
        iteration++;
        if (!spill.get(FlowA).on_chip) begin
          check(1'b0, $sformatf("iteration %0d: flow A not on chip at the start", iteration));
          break;
        end
        wait_quiet(5000);
        wait_cycles(300);
        count += 256;
        if (pass == 1) begin
          other_count += 256;
          foreach (others[i]) lead.push_back(spec_db(others[i], 1, other_count));
        end
        spec_db_seen.delete();
        spec_db_seen_cycle.delete();
        t0 = cycle;
        spec_pair(make_cnp(FlowB), spec_db(FlowA, 1, count), offset, lead);
        doorbells++;

        // flow B's miss evicts A and installs B
        wait_write_back(FlowA, t0, 30000, wb_a);
        wait_fetch(FlowB, t0, 30000, r_b);
        wait_quiet(5000);
        wait_cycles(1500);
        h = spec_header(FlowA);
        db_offset = (spec_db_seen_cycle.size() > 0) ? int'(spec_db_seen_cycle[0]) - int'(spec_fb_cycle) : 9999;
        check(h.producer == count || h.producer == count - 256,
              $sformatf("iteration %0d: record of flow A holds producer count %0d, doorbells %0d and %0d",
                        iteration, h.producer, count - 256, count));
        if (h.producer == count) in_record++;
        if (spill_host.last_r_cycle.exists(FlowA) && spill_host.last_r_cycle[FlowA] > wb_a) held++;

        // flow A back on chip by a miss of its own, unless its held doorbell fetched it already
        if (!spill.get(FlowA).on_chip) fb.queue.push_back(make_cnp(FlowA));
        wait_granted(FlowA, count, 40000);
        wait_quiet(5000);
        wait_cycles(1500);
        if (granted_of(FlowA) != count) begin
          lost++;
          if (lost <= 8) lost_list = $sformatf("%s [doorbell %0d cycles after the miss beat, granted %0d of %0d, record %0d]",
                                               lost_list, db_offset, granted_of(FlowA), count, h.producer);
          // the next iteration starts from what the engine holds
          count = 32'(granted_of(FlowA));
          if (model.flows.exists(FlowA)) model.flows[FlowA].prod = count;
        end
      end
    end
    check(lost == 0, $sformatf("%0d of %0d doorbells lost:%s", lost, doorbells, lost_list));
    read_counter(CntDoorbellGen, value);
    check(value == 0, $sformatf("COUNTER[18] = %0d, expected 0", value));
    read_counter(CntDoorbellStale, value);
    check(value == 0, $sformatf("COUNTER[20] = %0d, expected 0", value));
    read_counter(CntDoorbells, value);
    check(value == doorbells + 4 * 53,
          $sformatf("COUNTER[17] = %0d, expected %0d", value, doorbells + 4 * 53));
    $display("db_evict: %0d doorbells, %0d in the evicted record, %0d held for a fetch of their own, %0d lost",
             doorbells, in_record, held, lost);
  endtask

  // A held doorbell count starts the fetch of flow A, whose read data is held until cycle H.
  // A second doorbell of the same generation is offered at H + offset, from before the last
  // read beat to after the install. It either merges into the held count or waits for step 3 of
  // "Install sequence", so A must be granted the second count. COUNTER[18] and [20] stay at 0,
  // and COUNTER[17] takes one or two per iteration.
  task automatic test_spec_db_install();
    int unsigned count, iteration, lost, cnt17_lo;
    longint unsigned t0, at, hold, last_beat;
    bit [31:0] value;
    string lost_list;
    base_setup(3, Rate800G, 12);
    spill_host.read_latency_min = 8;
    spill_host.read_latency_max = 20;
    ack_delay_cycles = 20;
    acks_for[FlowA] = 1;
    acks_for[FlowB] = 1;
    create(FlowA, 1);
    t0 = cycle;
    create(FlowB, 3);
    wait_write_back(FlowA, t0, 20000, at);
    wait_cycles(2000);
    spec_db_flow = FlowA;
    count = 0;
    iteration = 0;
    lost = 0;
    lost_list = "";
    for (int offset = -8; offset <= 72; offset += 2) begin
      int unsigned first_count, second_count;
      int db_offset;
      iteration++;
      wait_quiet(5000);
      wait_cycles(300);
      spec_db_seen.delete();
      spec_db_seen_cycle.delete();
      first_count = count + 4096;
      second_count = count + 8192;
      t0 = cycle;
      hold = cycle + 400;
      spill_host.hold_reads_until = hold;
      db.queue.push_back(spec_db(FlowA, 1, first_count));
      // The offset is signed and the cycles are not, so the compare is made in longint. An
      // unsigned sum zero-extends a negative offset and waits 2^32 cycles.
      while (longint'(cycle) < longint'(hold) + longint'(offset) - 1) @(negedge clk);
      #(SampleDelay + 2);
      db.queue.push_back(spec_db(FlowA, 1, second_count));
      wait_fetch(FlowA, t0, 20000, last_beat);
      wait_granted(FlowA, second_count, 40000);
      wait_quiet(5000);
      wait_cycles(1500);
      db_offset = (spec_db_seen_cycle.size() > 1) ? int'(spec_db_seen_cycle[1]) - int'(last_beat) : 9999;
      $display("db_install: iteration %0d at cycle %0d: second doorbell %0d cycles after the last read beat at %0d, %0d doorbells seen, granted %0d of %0d",
               iteration, cycle, db_offset, last_beat, spec_db_seen.size(), granted_of(FlowA), second_count);
      if (granted_of(FlowA) != second_count) begin
        lost++;
        if (lost <= 8) lost_list = $sformatf("%s [second doorbell %0d cycles after the last read beat, granted %0d of %0d]",
                                             lost_list, db_offset, granted_of(FlowA), second_count);
      end
      check(spec_db_seen.size() == 2, $sformatf("iteration %0d: %0d doorbells of flow %0d seen", iteration,
                                                spec_db_seen.size(), FlowA));
      count = 32'(granted_of(FlowA));
      if (model.flows.exists(FlowA)) model.flows[FlowA].prod = count;

      // flow B comes back by a miss and evicts flow A again
      fb.queue.push_back(make_cnp(FlowB));
      t0 = cycle;
      wait_write_back(FlowA, t0 - 1, 30000, at);
      wait_quiet(5000);
      wait_cycles(1500);
    end
    check(lost == 0, $sformatf("%0d of %0d second doorbells lost:%s", lost, iteration, lost_list));
    read_counter(CntDoorbellGen, value);
    check(value == 0, $sformatf("COUNTER[18] = %0d, expected 0", value));
    read_counter(CntDoorbellStale, value);
    check(value == 0, $sformatf("COUNTER[20] = %0d, expected 0", value));
    read_counter(CntDoorbells, value);
    cnt17_lo = iteration;
    check(value >= cnt17_lo && value <= 2 * iteration,
          $sformatf("COUNTER[17] = %0d, expected %0d to %0d", value, cnt17_lo, 2 * iteration));
    $display("db_install: %0d iterations, %0d second doorbells lost, COUNTER[17] %0d", iteration, lost, value);
  endtask

  // The fetch of flow A fails for good (two tries, SPILL_RETRY 1) with its read data held. Nine
  // doorbells of generation 1 are taken, then one of generation 2 and twenty of generation 1,
  // all before the failure. The generation 1 doorbells merge into the first held count, which
  // the failure discards, and the generation 2 doorbell becomes the second held count, which is
  // rejected as a doorbell of a failed ID ("Host errors"). So COUNTER[18] takes exactly 1,
  // COUNTER[17] and [20] nothing, the flow-failed record carries the last generation 1 count and
  // A is never granted again.
  // In a second phase flow C has a stream of generation 1 doorbells, one every 4 cycles, across
  // its own failed fetch. Those merged into the held count count nowhere, those taken once the ID
  // is failed count in COUNTER[18], and the record carries a count that was sent.
  task automatic test_spec_db_fail();
    longint unsigned wb_cycle, t0, hold, fail_cycle;
    bit found;
    bit [31:0] w[8];
    bit [31:0] c17, c18, c20, c17_0, c18_0, c20_0;
    int unsigned counts[$];
    int unsigned flow_c, flow_d, after, late;
    longint unsigned granted_a;
    spill_host.regions.push_back('{base: RingBase, size: 64'(32) << RingLog2});
    spill_host.regions.push_back('{base: IndexAddr, size: 64'd32});
    spill_host.ring_base = RingBase;
    spill_host.ring_bytes = 64'(32) << RingLog2;
    spill_host.index_addr = IndexAddr;
    base_setup(1);
    ring_setup();
    spill_host.read_latency_min = 8;
    spill_host.read_latency_max = 20;
    evict_a_by_create_b(wb_cycle);
    wait_cycles(2000);
    granted_a = granted_of(FlowA);
    read_counter(CntDoorbells, c17_0);
    read_counter(CntDoorbellGen, c18_0);
    read_counter(CntDoorbellStale, c20_0);

    // phase 1
    spec_db_flow = FlowA;
    spec_db_seen.delete();
    spec_db_seen_cycle.delete();
    spill_host.fail_reads[FlowA] = 2;
    hold = cycle + 1500;
    spill_host.hold_reads_until = hold;
    for (int i = 0; i < 9; i++) db.queue.push_back(spec_db(FlowA, 1, 8192 + 256 * i));
    wait_cycles(100);
    check(spec_db_seen.size() == 9, $sformatf("%0d of 9 doorbells taken before the failure", spec_db_seen.size()));
    db.queue.push_back(spec_db(FlowA, 2, 65536));
    for (int i = 9; i < 29; i++) db.queue.push_back(spec_db(FlowA, 1, 8192 + 256 * i));
    while (spill.state_of(FlowA) != IdFailed && cycle < hold + 20000) @(negedge clk);
    check(spill.state_of(FlowA) == IdFailed, "fetch of flow A failed for good");
    fail_cycle = cycle;
    wait_quiet(20000);
    wait_cycles(3000);
    read_counter(CntDoorbells, c17);
    read_counter(CntDoorbellGen, c18);
    read_counter(CntDoorbellStale, c20);
    check(c17 == c17_0 && c20 == c20_0, $sformatf("COUNTER[17] and [20] rose by %0d and %0d, expected 0 and 0",
                                                  c17 - c17_0, c20 - c20_0));
    begin
      int unsigned early;
      early = 0;
      foreach (spec_db_seen_cycle[i]) if (spec_db_seen_cycle[i] < fail_cycle) early++;
      check(early == 30, $sformatf("%0d of 30 doorbells taken before the failure", early));
    end
    check(c18 - c18_0 == 1, $sformatf("COUNTER[18] rose by %0d, expected 1", c18 - c18_0));
    find_failure_record(FlowA, found, w);
    check(found, "flow-failed record of flow A in the ring");
    if (found) begin
      check(w[4] == 32'd1 && w[5] == 32'(8192 + 256 * 28) && w[1][7:0] == 8'd1,
            $sformatf("flow-failed record cause %0d count %0d gen %0d, expected 1, %0d, 1", w[4], w[5],
                      w[1][7:0], 8192 + 256 * 28));
    end
    check(granted_of(FlowA) == granted_a, $sformatf("flow A granted %0d bytes after its failure",
                                                    granted_of(FlowA) - granted_a));
    $display("db_fail: phase 1 failure at cycle %0d, COUNTER[18] +%0d, record count %0d", fail_cycle,
             c18 - c18_0, w[5]);

    // phase 2: flow C (slot 6) evicted by flow D, then a doorbell stream across its failure
    flow_c = 6;
    flow_d = 4102;
    create(flow_c, 1);
    acks_for[flow_c] = 1;
    ring_db(flow_c, 4096);
    wait_granted(flow_c, 4096, 50000);
    wait_cycles(2 * ack_delay_cycles);
    wait_quiet(10000);
    t0 = cycle;
    create(flow_d, 3);
    wait_write_back(flow_c, t0, 20000, wb_cycle);
    wait_cycles(2000);
    read_counter(CntDoorbells, c17_0);
    read_counter(CntDoorbellGen, c18_0);
    read_counter(CntDoorbellStale, c20_0);
    spec_db_flow = flow_c;
    spec_db_seen.delete();
    spec_db_seen_cycle.delete();
    spill_host.fail_reads[flow_c] = 2;
    hold = cycle + 600;
    spill_host.hold_reads_until = hold;
    fail_cycle = 0;
    for (int i = 0; i < 500; i++) begin
      counts.push_back(8192 + 256 * i);
      db.queue.push_back(spec_db(flow_c, 1, 8192 + 256 * i));
      wait_cycles(4);
      if (spill.state_of(flow_c) == IdFailed && fail_cycle == 0) fail_cycle = cycle;
    end
    check(spill.state_of(flow_c) == IdFailed, "fetch of flow C failed for good");
    wait_quiet(20000);
    wait_cycles(3000);
    read_counter(CntDoorbells, c17);
    read_counter(CntDoorbellGen, c18);
    read_counter(CntDoorbellStale, c20);
    check(c17 == c17_0 && c20 == c20_0, $sformatf("flow C: COUNTER[17] and [20] rose by %0d and %0d, expected 0 and 0",
                                                  c17 - c17_0, c20 - c20_0));
    find_failure_record(flow_c, found, w);
    check(found, "flow-failed record of flow C in the ring");
    after = 0;
    late = 0;
    foreach (spec_db_seen[i]) begin
      if (found && spec_db_seen[i].count > w[5]) after++;
      if (spec_db_seen_cycle[i] > fail_cycle + 1000) late++;
    end
    if (found) begin
      bit sent;
      sent = 1'b0;
      foreach (counts[i]) if (counts[i] == w[5]) sent = 1'b1;
      check(sent,
            $sformatf("flow C record count %0d is not a count that was sent", w[5]));
    end
    check(c18 - c18_0 <= after && c18 - c18_0 >= late,
          $sformatf("flow C: COUNTER[18] rose by %0d, expected %0d to %0d (doorbells after the record's count, and those 1,000 cycles after the failure)",
                    c18 - c18_0, late, after));
    check(granted_of(flow_c) == 4096, $sformatf("flow C granted %0d, expected 4096", granted_of(flow_c)));
    $display("db_fail: phase 2 %0d doorbells, failure near cycle %0d, record count %0d, COUNTER[18] +%0d (%0d after the record's count, %0d late)",
             spec_db_seen.size(), fail_cycle, w[5], c18 - c18_0, after, late);
  endtask

  // SECOND HELD COUNT AGAINST AN EVICT
  // Entry, second count and lookup of the traced flows, seen in the unit.
  int unsigned spec_second_flow = 32'hFFFF_FFFF;  // flow whose second count is traced
  int unsigned spec_taker_flow = 32'hFFFF_FFFF;  // flow that takes the slot's next entry
  longint unsigned spec_release_cycle = 0;
  longint unsigned spec_free_cycle = 0;
  longint unsigned spec_take_cycle = 0;
  bit spec_second_entry = 1'b0;

  always @(negedge clk) begin
    if (bus.rst_n && spec_second_flow != 32'hFFFF_FFFF) begin
      bit here, taker;
      here = 1'b0;
      taker = 1'b0;
      for (int e = 0; e < 16; e++) begin
        if (u_dut.gen_spill.u_spill.fe_valid[e]) begin
          if (int'(u_dut.gen_spill.u_spill.fe_flow[e]) == spec_second_flow) here = 1'b1;
          if (int'(u_dut.gen_spill.u_spill.fe_flow[e]) == spec_taker_flow) taker = 1'b1;
        end
      end
      if (u_dut.gen_spill.u_spill.u_db.release_o && spec_release_cycle == 0 &&
          int'(u_dut.gen_spill.u_spill.fe_flow[u_dut.gen_spill.u_spill.u_db.release_entry_o]) ==
          spec_second_flow) begin
        spec_release_cycle = cycle;
      end
      if (spec_second_entry && !here && spec_free_cycle == 0) spec_free_cycle = cycle;
      if (taker && spec_take_cycle == 0) spec_take_cycle = cycle;
      spec_second_entry = here;
    end
  end

  // Whether flow's fetch entry holds exactly these two counts.
  function automatic bit spec_entry_holds(int unsigned flow, int unsigned gen1, int unsigned count1,
                                          int unsigned gen2, int unsigned count2);
    for (int e = 0; e < 16; e++) begin
      if (u_dut.gen_spill.u_spill.fe_valid[e] && int'(u_dut.gen_spill.u_spill.fe_flow[e]) == flow) begin
        return u_dut.gen_spill.u_spill.fe_held[e] && int'(u_dut.gen_spill.u_spill.fe_gen[e]) == gen1 &&
               u_dut.gen_spill.u_spill.fe_count[e] == 32'(count1) &&
               u_dut.gen_spill.u_spill.fe_other_held[e] &&
               int'(u_dut.gen_spill.u_spill.fe_other_gen[e]) == gen2 &&
               u_dut.gen_spill.u_spill.fe_other_count[e] == 32'(count2);
      end
    end
    return 1'b0;
  endfunction

  localparam int unsigned FlowE = 8197;  // slot 5, tag 2

  // Flow B (slot 5, generation 3) with a record count of 4,096 is fetched by a late doorbell of
  // generation 2 (12,288), then one of generation 3 (8,192) becomes the second held count, and
  // the read data is held. The fetch evicts flow E, whose own doorbell then waits at the head of
  // s_db for an entry on slot 5. No event is parked, so B's entry ends with the install, and E's
  // entry then evicts B. The second count must leave the unit before the entry ends, so that B's
  // record carries 8,192. B must be granted all 8,192 bytes the model holds for it, and
  // COUNTER[18] must take only the late doorbell.
  task automatic test_spec_db_release();
    longint unsigned t0, wb_b, wb_e, r_b, wb_again, hold;
    bit [31:0] c17_0, c18_0, c20_0, c17, c18, c20;
    bit [31:0] m17_0, m18_0, m20_0;
    record_header_t h;
    bit waiting;
    base_setup(3, Rate800G, 12);
    spill_host.read_latency_min = 8;
    spill_host.read_latency_max = 20;
    ack_delay_cycles = 20;
    acks_for[FlowB] = 1;
    acks_for[FlowE] = 1;
    create(FlowB, 3);
    ring_db(FlowB, 4096);
    wait_granted(FlowB, 4096, 50000);
    wait_cycles(2 * ack_delay_cycles);
    wait_quiet(10000);
    t0 = cycle;
    create(FlowE, 1);
    wait_write_back(FlowB, t0, 20000, wb_b);
    wait_cycles(2000);
    h = spec_header(FlowB);
    check(h.producer == 4096 && h.gen == 8'd3,
          $sformatf("record of flow B holds generation %0d count %0d, expected 3 and 4096", h.gen, h.producer));
    read_counter(CntDoorbells, c17_0);
    read_counter(CntDoorbellGen, c18_0);
    read_counter(CntDoorbellStale, c20_0);
    m17_0 = model.counter_value(CntDoorbells);
    m18_0 = model.counter_value(CntDoorbellGen);
    m20_0 = model.counter_value(CntDoorbellStale);

    // both counts held, E's doorbell at the head of the stream
    spec_second_flow = FlowB;
    spec_taker_flow = FlowE;
    hold = cycle + 3000;
    spill_host.hold_reads_until = hold;
    t0 = cycle;
    db.queue.push_back(spec_db(FlowB, 2, 12288));
    db.queue.push_back(spec_db(FlowB, 3, 8192));
    wait_write_back(FlowE, t0, 20000, wb_e);
    wait_cycles(50);
    db.queue.push_back(spec_db(FlowE, 1, 4096));
    wait_cycles(100);
    check(cycle < hold, $sformatf("setup ran to cycle %0d, past the held read data at %0d", cycle, hold));
    check(spec_entry_holds(FlowB, 2, 12288, 3, 8192),
          "flow B's entry holds 12288 of generation 2 first and 8192 of generation 3 second");
    waiting = u_dut.gen_spill.u_spill.u_db.dbb_valid_q && u_dut.gen_spill.u_spill.u_db.dbb_stall &&
              int'(u_dut.gen_spill.u_spill.u_db.dbb_item_q.flow) == FlowE;
    check(waiting, "doorbell of flow E waits in the lookup before the install");
    check(spec_take_cycle == 0, "flow E has no entry before the install");

    // install of B, then E's entry evicts B
    wait_fetch(FlowB, t0, 20000, r_b);
    wait_write_back(FlowB, r_b, 30000, wb_again);
    wait_cycles(500);
    $display("db_release: B's read data at %0d, second count out at %0d, B's entry freed at %0d, E's entry at %0d, B written back at %0d",
             r_b, spec_release_cycle, spec_free_cycle, spec_take_cycle, wb_again);
    check(spec_release_cycle != 0 && spec_free_cycle > spec_release_cycle && spec_take_cycle >= spec_free_cycle,
          $sformatf("second count out at %0d, entry freed at %0d, E's entry taken at %0d", spec_release_cycle,
                    spec_free_cycle, spec_take_cycle));
    h = spec_header(FlowB);
    check(h.producer == 8192, $sformatf("record of flow B after E's evict holds count %0d, expected 8192", h.producer));

    // B and E come back by fetch-back and are granted
    wait_granted(FlowB, 8192, 300000);
    wait_granted(FlowE, 4096, 300000);
    wait_quiet(20000);
    wait_cycles(5000);
    check(model.flows.exists(FlowB) && model.flows[FlowB].prod == 8192,
          "model holds a producer count of 8192 for flow B");
    check(granted_of(FlowB) == 8192, $sformatf("flow B granted %0d, expected 8192", granted_of(FlowB)));
    check(granted_of(FlowE) == 4096, $sformatf("flow E granted %0d, expected 4096", granted_of(FlowE)));
    read_counter(CntDoorbells, c17);
    read_counter(CntDoorbellGen, c18);
    read_counter(CntDoorbellStale, c20);
    check(c18 - c18_0 == 1 && model.counter_value(CntDoorbellGen) - m18_0 == 1,
          $sformatf("COUNTER[18] rose by %0d, model by %0d, expected 1", c18 - c18_0,
                    model.counter_value(CntDoorbellGen) - m18_0));
    check(c17 - c17_0 == model.counter_value(CntDoorbells) - m17_0 && c17 - c17_0 == 2,
          $sformatf("COUNTER[17] rose by %0d, model by %0d, expected 2", c17 - c17_0,
                    model.counter_value(CntDoorbells) - m17_0));
    check(c20 == c20_0 && model.counter_value(CntDoorbellStale) == m20_0,
          $sformatf("COUNTER[20] rose by %0d, expected 0", c20 - c20_0));
    compare_counters();
    spec_second_flow = 32'hFFFF_FFFF;
    $display("db_release: flow B granted %0d, flow E %0d, COUNTER[17] +%0d, COUNTER[18] +%0d", granted_of(FlowB),
             granted_of(FlowE), c17 - c17_0, c18 - c18_0);
  endtask

  // The fetch of flow B fails for good (two tries, SPILL_RETRY 1) with a late first count of
  // generation 2 (12,288) and the live second count of generation 3 (8,192). The flow-failed
  // record carries the first count and its generation, and the second count is rejected as a
  // doorbell of a failed ID. So COUNTER[18] takes exactly 1, [17] and [20] nothing, and B is
  // never granted again.
  task automatic test_spec_db_fail_late();
    longint unsigned t0, wb_cycle, hold;
    longint unsigned granted_b;
    bit found;
    bit [31:0] w[8];
    bit [31:0] c17_0, c18_0, c20_0, c17, c18, c20;
    spill_host.regions.push_back('{base: RingBase, size: 64'(32) << RingLog2});
    spill_host.regions.push_back('{base: IndexAddr, size: 64'd32});
    spill_host.ring_base = RingBase;
    spill_host.ring_bytes = 64'(32) << RingLog2;
    spill_host.index_addr = IndexAddr;
    base_setup(1);
    ring_setup();
    spill_host.read_latency_min = 8;
    spill_host.read_latency_max = 20;
    ack_delay_cycles = 20;
    acks_for[FlowB] = 1;
    create(FlowB, 3);
    ring_db(FlowB, 4096);
    wait_granted(FlowB, 4096, 50000);
    wait_cycles(2 * ack_delay_cycles);
    wait_quiet(10000);
    t0 = cycle;
    create(FlowE, 1);
    wait_write_back(FlowB, t0, 20000, wb_cycle);
    wait_cycles(2000);
    granted_b = granted_of(FlowB);
    read_counter(CntDoorbells, c17_0);
    read_counter(CntDoorbellGen, c18_0);
    read_counter(CntDoorbellStale, c20_0);

    spec_db_flow = FlowB;
    spec_db_seen.delete();
    spec_db_seen_cycle.delete();
    spill_host.fail_reads[FlowB] = 2;
    hold = cycle + 1500;
    spill_host.hold_reads_until = hold;
    db.queue.push_back(spec_db(FlowB, 2, 12288));
    db.queue.push_back(spec_db(FlowB, 3, 8192));
    wait_cycles(100);
    check(spec_db_seen.size() == 2, $sformatf("%0d of 2 doorbells taken before the failure", spec_db_seen.size()));
    check(spec_entry_holds(FlowB, 2, 12288, 3, 8192),
          "flow B's entry holds 12288 of generation 2 first and 8192 of generation 3 second");
    while (spill.state_of(FlowB) != IdFailed && cycle < hold + 20000) @(negedge clk);
    check(spill.state_of(FlowB) == IdFailed, "fetch of flow B failed for good");
    wait_quiet(20000);
    wait_cycles(3000);
    read_counter(CntDoorbells, c17);
    read_counter(CntDoorbellGen, c18);
    read_counter(CntDoorbellStale, c20);
    check(c17 == c17_0 && c20 == c20_0, $sformatf("COUNTER[17] and [20] rose by %0d and %0d, expected 0 and 0",
                                                  c17 - c17_0, c20 - c20_0));
    check(c18 - c18_0 == 1, $sformatf("COUNTER[18] rose by %0d, expected 1", c18 - c18_0));
    find_failure_record(FlowB, found, w);
    check(found, "flow-failed record of flow B in the ring");
    if (found) begin
      check(w[4] == 32'd1 && w[5] == 32'd12288 && w[1][7:0] == 8'd2,
            $sformatf("flow-failed record cause %0d count %0d gen %0d, expected 1, 12288, 2", w[4], w[5],
                      w[1][7:0]));
    end
    check(granted_of(FlowB) == granted_b, $sformatf("flow B granted %0d bytes after its failure",
                                                    granted_of(FlowB) - granted_b));
    $display("db_fail_late: record cause %0d generation %0d count %0d, COUNTER[18] +%0d", w[4], w[1][7:0], w[5],
             c18 - c18_0);
  endtask
