  // EVENT RING FLAGS, ERRORS AND TRACE DROPS AT THE PORTS
  // With the ring disabled, trace records of flow 400 fill the 64-entry queue and three more
  // are dropped. Both paths of flow 401 then fail with the queue full, so their records fold
  // into the slot's sticky flag. Enabled, the ring must deliver the 64 trace records in order
  // and then one coalesced record. A record write answered with SLVERR then stops the ring, and
  // enabling it again delivers the failed batch and the record made meanwhile.
  localparam longint unsigned SpecRingBase = 64'h0000_0040_0000_0000;
  localparam longint unsigned SpecIndexAddr = 64'h0000_0040_1000_0008;
  localparam int unsigned SpecRingLog2 = 4;
  localparam int unsigned SpecQueue = 64;

  atr_host_memory spec_host;  // host memory of the ring test, in place of the idle one
  bit [31:0] spec_cons = 0;
  bit [255:0] spec_records[$];

  task automatic spec_counter_is(int unsigned i, bit [31:0] want, string what);
    bit [31:0] value;
    spec_read_counter(i, value);
    check(value == want, $sformatf("%s: COUNTER[%0d] = %0d, expected %0d", what, i, value, want));
  endtask

  task automatic spec_reg_is(bit [15:0] addr, bit [31:0] mask, bit [31:0] want, string what);
    bit [31:0] value;
    axil.read_value(addr, value);
    check((value & mask) == want, $sformatf("%s: register %h reads %h under mask %h, expected %h",
                                           what, addr, value, mask, want));
  endtask

  // Reads every record up to RING_PROD and returns the space.
  task automatic spec_consume(int unsigned total, longint unsigned limit);
    bit [31:0] prod;
    longint unsigned start;
    start = cycle;
    while (spec_records.size() < total && cycle - start < limit) begin
      wait_cycles(50);
      axil.read_value(RegRingProd, prod);
      while (spec_cons != prod) begin
        longint unsigned line;
        line = (SpecRingBase >> 5) + longint'(spec_cons % (32'd1 << SpecRingLog2));
        spec_records.push_back(spec_host.mem.exists(line) ? spec_host.mem[line] : '0);
        spec_cons++;
      end
      axil.write_ok(RegRingCons, spec_cons);
    end
    check(spec_records.size() == total, $sformatf("%0d of %0d records delivered within %0d cycles",
                                                  spec_records.size(), total, limit));
  endtask

  function automatic bit [31:0] spec_word(bit [255:0] rec, int unsigned w);
    return rec[32*w+:32];
  endfunction

  function automatic void spec_trace_is(int unsigned index, int unsigned flow, bit [7:0] gen,
                                        bit [31:0] pos);
    bit [255:0] rec;
    if (index >= spec_records.size()) return;
    rec = spec_records[index];
    check(spec_word(rec, 0) == {16'(flow), 7'd0, 1'b0, 8'd5} && spec_word(rec, 1)[10:0] == {3'd0, gen},
          $sformatf("record %0d: words 0 and 1 %h %h, expected a trace record of flow %0d gen %0d path 0",
                    index, spec_word(rec, 0), spec_word(rec, 1), flow, gen));
    check(spec_word(rec, 4) == pos, $sformatf("record %0d: pos %h, expected %h", index,
                                              spec_word(rec, 4), pos));
  endfunction

  task automatic spec_trace_event(int unsigned flow, bit [31:0] pos);
    fb_desc_t d;
    d = '0;
    d.kind = FbProbeReply;
    d.flow = 16'(flow);
    d.gen = flow_gen[flow];
    d.seq = fabric.next_seq(flow);
    d.pos = pos;
    d.ts_echo = bus.time_ns[31:0] - 32'd1500;
    fb_send(d);
    wait_cycles(8);
  endtask

  task automatic test_spec_ring();
    profile_t p;
    int unsigned flow_trace, flow_paths, failures, accepted0;
    bit [31:0] value, status;
    longint unsigned start, t_enable;
    bit [255:0] rec;

    if (!TelEn || !PathEn) begin
      check(1'b0, "spec_ring needs the telemetry and path units");
      return;
    end
    spec_host.regions.push_back('{base: SpecRingBase, size: RecordBytes * (64'd1 << SpecRingLog2)});
    spec_host.regions.push_back('{base: SpecIndexAddr & ~64'h1F, size: RecordBytes});
    spec_host.ring_base = SpecRingBase;
    spec_host.ring_bytes = RecordBytes * (64'd1 << SpecRingLog2);
    spec_host.index_addr = SpecIndexAddr;
    axil.write_ok(RegRingBaseLo, SpecRingBase[31:0]);
    axil.write_ok(RegRingBaseHi, SpecRingBase[63:32]);
    axil.write_ok(RegRingSize, SpecRingLog2);
    axil.write_ok(RegRingIndexLo, SpecIndexAddr[31:0]);
    axil.write_ok(RegRingIndexHi, SpecIndexAddr[63:32]);
    axil.write_ok(RegCoalCount, 32'd1);
    reg_write(RegIrqEnable, 32'b01100);

    p = make_profile(Rate800G, Rate800G, 12);
    p.rto_ns = 0;
    load_profile(1, p);
    p.rto_ns = 5000;
    p.probe_ns = 10_000_000;
    load_profile(2, p);
    flow_trace = 400;
    flow_paths = 401;
    run_command(make_cmd(CmdCreate, flow_trace, 2, 1));
    create_paths(flow_paths, 6, 2, 2, '0);
    wait_cycles(2000);

    // trace off, then every accepted event of the selected flow sampled
    axil.write_ok(RegTelMask, 32'hFFFF);
    axil.write_ok(RegTelMatch, flow_trace);
    axil.write_ok(RegTelSample, 32'd0);
    spec_trace_event(flow_trace, 32'hAAAA_0000);
    spec_trace_event(flow_trace, 32'hAAAA_0001);
    wait_cycles(100);
    spec_reg_is(RegRingStatus, 32'h7FF, 32'd0, "TEL_SAMPLE 0 makes no trace record");
    spec_counter_is(CntRingOverflow, 0, "TEL_SAMPLE 0");
    spec_counter_is(CntTraceDropped, 0, "TEL_SAMPLE 0");
    accepted0 = model.counter_value(CntEvents);
    axil.write_ok(RegTelSample, 32'd1);
    wait_cycles(100);

    // 64 records queue behind the disabled ring, the rest are dropped
    for (int unsigned i = 0; i < SpecQueue + 3; i++) spec_trace_event(flow_trace, 32'h1000 + i);
    wait_cycles(200);
    spec_counter_is(CntEvents, accepted0 + SpecQueue + 3, "trace events accepted");
    check(model.counter_value(CntEvents) == accepted0 + SpecQueue + 3, "model: trace events accepted");
    spec_counter_is(CntRingOverflow, SpecQueue, "ring disabled, queue filled");
    spec_counter_is(CntTraceDropped, 3, "trace records beyond a full queue");
    spec_counter_is(CntRingFlagged, 0, "trace records never set a flag");
    spec_counter_is(CntRingRecords, 0, "ring disabled");
    spec_reg_is(RegRingStatus, 32'h7FF, SpecQueue << 2, "queue full, no flag, nothing in flight");
    spec_reg_is(RegRingProd, 32'hFFFF_FFFF, 0, "ring disabled");
    check(spec_host.requests == 0, $sformatf("%0d host writes with the ring disabled",
                                             spec_host.requests));

    // both paths of flow 401 fail while the queue is full
    sink.record = 1'b1;
    ring(flow_paths, 32'h4000_0000);
    start = cycle;
    do begin
      wait_cycles(200);
      spec_read_counter(CntPathFailures, value);
    end while (value < 2 && cycle - start < 400000);
    check(value == 2, $sformatf("COUNTER[29] = %0d, expected both paths of flow %0d failed", value,
                                flow_paths));
    failures = value;
    wait_cycles(100);
    spec_counter_is(CntRingFlagged, failures, "path records folded into the flag");
    spec_counter_is(CntRingOverflow, SpecQueue, "folded records never enter the queue");
    spec_reg_is(RegRingStatus, 32'h7FF, (SpecQueue << 2) | (32'd1 << 9), "queue full and a flag set");
    spec_trace_event(flow_trace, 32'h2000);
    wait_cycles(100);
    spec_counter_is(CntTraceDropped, 4, "trace record with a flag set elsewhere");
    spec_counter_is(CntRingFlagged, failures, "a dropped trace record sets no flag");
    check(spec_host.requests == 0, "no host write before the ring is enabled");

    // enable: the queue in order, then the coalesced record
    t_enable = bus.time_ns;
    axil.write_ok(RegRingCtrl, 32'd1);
    spec_consume(SpecQueue + 1, 200000);
    for (int unsigned i = 0; i < SpecQueue; i++) spec_trace_is(i, flow_trace, 8'd2, 32'h1000 + i);
    if (spec_records.size() > SpecQueue) begin
      rec = spec_records[SpecQueue];
      $display("spec_ring: coalesced record words %h %h time %0d payload %h %h %h %h",
               spec_word(rec, 0), spec_word(rec, 1), {spec_word(rec, 3), spec_word(rec, 2)},
               spec_word(rec, 4), spec_word(rec, 5), spec_word(rec, 6), spec_word(rec, 7));
      check(spec_word(rec, 0) == {16'(flow_paths), 7'd0, 1'b1, 8'd1},
            $sformatf("coalesced record word 0 %h, expected type 1, flag 1, flow %0d",
                      spec_word(rec, 0), flow_paths));
      check(spec_word(rec, 1)[10:0] == {3'd0, 8'd6},
            $sformatf("coalesced record word 1 %h, expected gen 6, path 0", spec_word(rec, 1)));
      check(spec_word(rec, 4) == 32'h0000_0003,
            $sformatf("coalesced record word 4 %h, expected failures on paths 0 and 1 only",
                      spec_word(rec, 4)));
      check(spec_word(rec, 5) == 0 && spec_word(rec, 6) == 0 && spec_word(rec, 7) == 0,
            "coalesced record words 5 to 7 are 0");
      check({spec_word(rec, 3), spec_word(rec, 2)} >= t_enable &&
            {spec_word(rec, 3), spec_word(rec, 2)} <= bus.time_ns,
            "coalesced record made after the enable");
    end
    wait_cycles(100);
    spec_counter_is(CntRingRecords, SpecQueue + 1, "records delivered");
    spec_reg_is(RegRingStatus, 32'h7FF, 32'd1, "ring drained, flag cleared");
    spec_reg_is(RegRingProd, 32'hFFFF_FFFF, SpecQueue + 1, "producer index");
    check(spec_host.read_word(SpecIndexAddr) == SpecQueue + 1,
          $sformatf("producer index in host memory %0d, expected %0d",
                    spec_host.read_word(SpecIndexAddr), SpecQueue + 1));
    spec_reg_is(RegIrqStatus, 32'd1 << 2, 32'd1 << 2, "ring interrupt after delivery");

    // a record write answered with SLVERR
    reg_write(RegIrqStatus, 32'h1F);
    spec_host.fail_records = 1;
    spec_trace_event(flow_trace, 32'h3000);
    start = cycle;
    do begin
      wait_cycles(50);
      axil.read_value(RegRingStatus, status);
    end while (!status[1] && cycle - start < 20000);
    wait_cycles(100);
    spec_reg_is(RegRingCtrl, 32'd1, 32'd0, "ring error clears RING_CTRL.enable");
    spec_reg_is(RegRingStatus, 32'h7FF, (32'd1 << 2) | 32'd2, "ring error, failed record held");
    spec_reg_is(RegIrqStatus, 32'h1F, 32'd1 << 3, "IRQ_STATUS[3] on a ring error");
    check(bus.irq === 1'b1, "irq_o with IRQ_STATUS[3] enabled");
    spec_counter_is(CntRingErrors, 1, "ring error");
    spec_reg_is(RegRingProd, 32'hFFFF_FFFF, SpecQueue + 1, "producer index after the error");
    check(spec_host.read_word(SpecIndexAddr) == SpecQueue + 1, "no index write after the error");
    spec_trace_event(flow_trace, 32'h3001);
    wait_cycles(100);
    spec_counter_is(CntRingOverflow, SpecQueue + 1, "record made while the ring has an error");
    spec_reg_is(RegRingStatus, 32'h7FF, 32'd2 << 2 | 32'd2, "two records held");

    // enabled again: the failed batch from its first record, then the new one
    reg_write(RegIrqStatus, 32'd1 << 3);
    check(bus.irq === 1'b0, "irq_o low once IRQ_STATUS[3] is cleared");
    // The host model holds every record response since the last index write, so the failed
    // one must go before the retry or the retry's index write is taken for a violation.
    spec_host.done_records.delete();
    axil.write_ok(RegRingCtrl, 32'd1);
    spec_reg_is(RegRingStatus, 32'h2, 32'd0, "enable clears RING_STATUS.error");
    spec_consume(SpecQueue + 3, 50000);
    spec_trace_is(SpecQueue + 1, flow_trace, 8'd2, 32'h3000);
    spec_trace_is(SpecQueue + 2, flow_trace, 8'd2, 32'h3001);
    wait_cycles(100);
    spec_counter_is(CntRingRecords, SpecQueue + 3, "records delivered after the error");
    spec_counter_is(CntRingErrors, 1, "one error response");
    spec_reg_is(RegRingProd, 32'hFFFF_FFFF, SpecQueue + 3, "producer index after the error");
    spec_reg_is(RegRingStatus, 32'h7FF, 32'd1, "ring enabled and empty");
    check(spec_host.errors_sent == 1, $sformatf("%0d error responses sent", spec_host.errors_sent));
    check(spec_host.violations == 0, $sformatf("%0d host protocol violations",
                                               spec_host.violations));
    $display("spec_ring: %0d records read, %0d host writes, %0d path failures", spec_records.size(),
             spec_host.requests, failures);

    check(sb.write_errors == 0, $sformatf("%0d PARAM writes differ from the model", sb.write_errors));
    compare_counters();
  endtask
