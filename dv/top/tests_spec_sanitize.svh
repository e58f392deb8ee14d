  // EVENT REJECTS AT THE PORTS
  // One event at a time, each judged by the counters it moves: exactly one of COUNTER[0] to
  // COUNTER[11] and COUNTER[16] must move by one, the one the case names from the sanitizing
  // rules, and the model must agree. Timed cases place ts_echo against time_ns_i of the cycle
  // the beat is offered in, and a beat that transfers later has missed its boundary.
  localparam int RejAccept = 16;
  localparam int unsigned RejCounters = 13;
  localparam int unsigned RejMaxRtt = 5000;
  localparam int unsigned RejSeqAhead = 100;

  bit [31:0] rej_engine[RejCounters];
  bit [31:0] rej_model[RejCounters];
  bit [15:0] rej_seq_next[int unsigned];
  int unsigned rej_cases = 0;
  int unsigned rej_failures = 0;

  function automatic int unsigned rej_index(int unsigned k);
    return (k < 12) ? k : 16;
  endfunction

  function automatic string rej_name(int code);
    case (code)
      -1: return "none or several";
      RejAccept: return "accepted";
      default: return $sformatf("cause %0d", code);
    endcase
  endfunction

  function automatic bit [15:0] rej_seq(int unsigned flow);
    if (!rej_seq_next.exists(flow)) rej_seq_next[flow] = 16'h0200;
    rej_seq_next[flow]++;
    return rej_seq_next[flow];
  endfunction

  // An event with a fresh sequence number, a sample of 1,500 ns and pos 0.
  function automatic fb_desc_t rej_fb(int unsigned kind, int unsigned flow, int unsigned path = 0);
    fb_desc_t d;
    d = '0;
    d.kind = 3'(kind);
    d.flow = 16'(flow);
    d.path = 3'(path);
    d.gen = flow_gen.exists(flow) ? flow_gen[flow] : 8'd0;
    d.seq = rej_seq(flow);
    d.ts_echo = bus.time_ns[31:0] - 32'd1500;
    return d;
  endfunction

  task automatic rej_snapshot();
    for (int unsigned k = 0; k < RejCounters; k++) begin
      spec_read_counter(rej_index(k), rej_engine[k]);
      rej_model[k] = model.counter_value(rej_index(k));
    end
  endtask

  // Sends one event and checks its verdict. With timed set, ts_echo gives a sample of
  // sample_ns in the cycle the beat is offered in.
  task automatic rej_case(string what, fb_desc_t d, int want_code, bit timed = 1'b0,
                          longint sample_ns = 0);
    longint unsigned events, start, want, got;
    int engine_code, model_code, engine_moved, model_moved;
    bit [31:0] value;
    rej_cases++;
    rej_snapshot();
    events = sb.events;
    start = cycle;
    while (fb.queue.size() > 0 || bus.fb_valid === 1'b1) @(negedge clk);

    // offer with ready seen high, so the beat normally transfers at once
    do begin
      @(negedge clk);
      #(SampleDelay + 2);
    end while (timed && bus.fb_ready !== 1'b1 && cycle - start < 2000);
    want = cycle + 1;
    if (timed) d.ts_echo = 32'(time_base + cycles_to_ns(want) - 64'(sample_ns));
    fb.queue.push_back(d);
    while (sb.events == events && cycle - start < 4000) @(negedge clk);
    if (sb.events == events) begin
      rej_failures++;
      check(1'b0, $sformatf("reject case %s: the beat never transferred", what));
      return;
    end
    got = sb.fb_cycle[int'(d.flow)];
    wait_cycles(64);

    engine_moved = 0;
    model_moved = 0;
    engine_code = -1;
    model_code = -1;
    for (int unsigned k = 0; k < RejCounters; k++) begin
      spec_read_counter(rej_index(k), value);
      if (value != rej_engine[k]) begin
        engine_moved++;
        if (value == rej_engine[k] + 1) engine_code = int'(rej_index(k));
      end
      if (model.counter_value(rej_index(k)) != rej_model[k]) begin
        model_moved++;
        model_code = int'(rej_index(k));
      end
    end
    if (engine_moved != 1) engine_code = -1;
    if (model_moved != 1) model_code = -1;

    if (timed && got != want) begin
      rej_failures++;
      check(1'b0, $sformatf("reject case %s: beat offered for cycle %0d transferred at %0d, so the boundary was not reached (engine %s, model %s)",
                            what, want, got, rej_name(engine_code), rej_name(model_code)));
      return;
    end
    $display("reject case %s: expected %s, engine %s, model %s", what, rej_name(want_code),
             rej_name(engine_code), rej_name(model_code));
    if (engine_code != want_code || model_code != want_code) rej_failures++;
    check(engine_code == want_code, $sformatf("reject case %s: expected %s, engine %s", what,
                                           rej_name(want_code), rej_name(engine_code)));
    check(model_code == want_code, $sformatf("reject case %s: expected %s, model %s", what,
                                          rej_name(want_code), rej_name(model_code)));
  endtask

  function automatic fb_desc_t rej_with_seq(fb_desc_t d, bit [15:0] seq);
    d.seq = seq;
    return d;
  endfunction

  function automatic fb_desc_t rej_with_pos(fb_desc_t d, bit [31:0] pos);
    d.pos = pos;
    return d;
  endfunction

  function automatic fb_desc_t rej_with_gen(fb_desc_t d, bit [7:0] gen);
    d.gen = gen;
    return d;
  endfunction

  function automatic fb_desc_t rej_retx(fb_desc_t d);
    d.retx = 1'b1;
    return d;
  endfunction

  // Events straddle every bound of the sanitizing table. Flow 100 has two paths where the build
  // has them, flow 101 takes the sequence cases, flow 102 has a bucket of two tokens that
  // refills one token per 65,536 ns, and flow 103 is destroyed.
  task automatic test_spec_reject();
    profile_t p;
    int unsigned flow_a, flow_seq, flow_rate, flow_gone, unknown, space, npaths;
    longint unsigned t_create;
    bit [15:0] hi;
    bit [31:0] g, c;
    fb_desc_t seen;
    bit ok;

    p = make_profile(Rate800G, Rate800G, 12);
    p.rto_ns = 0;
    load_profile(1, p);
    p.tb_depth = 8'd2;
    p.tb_shift = 5'd16;
    load_profile(2, p);
    reg_write(RegMaxRtt, RejMaxRtt);
    reg_write(RegSeqAhead, RejSeqAhead);
    flow_a = 100;
    flow_seq = 101;
    flow_rate = 102;
    flow_gone = 103;
    unknown = 200;
    space = 32'd1 << FlowSpaceLog2;
    npaths = (Paths > 1) ? 2 : 1;
    create_paths(flow_a, 3, 1, npaths, '0);
    run_command(make_cmd(CmdCreate, flow_seq, 1, 1));
    run_command(make_cmd(CmdCreate, flow_gone, 1, 1));
    run_command(make_cmd(CmdDestroy, flow_gone, 1, 0));
    if (space - 1 < Flows) run_command(make_cmd(CmdCreate, space - 1, 9, 1));
    t_create = bus.time_ns;
    run_command(make_cmd(CmdCreate, flow_rate, 1, 2));
    wait_cycles(2000);

    // event-rate bucket, within 65,536 ns of the create
    rej_case("bucket token 1 of 2", rej_fb(FbProbeReply, flow_rate), RejAccept);
    seen = rej_fb(FbProbeReply, flow_rate);
    rej_case("bucket token 2 of 2", seen, RejAccept);
    rej_case("bucket empty", rej_fb(FbProbeReply, flow_rate), RejRate);
    rej_case("bucket empty, duplicate sequence", rej_with_seq(rej_fb(FbProbeReply, flow_rate),
                                                              seen.seq), RejDuplicate);
    rej_case("bucket empty, pos past G", rej_with_pos(rej_fb(FbAck, flow_rate), 32'd1), RejBytes);
    check(bus.time_ns < t_create + 65536, "bucket cases within 65,536 ns of the create");
    wait_until(t_create + 65536 + 20000);
    rej_case("bucket refilled by one token", rej_fb(FbProbeReply, flow_rate), RejAccept);
    rej_case("bucket empty after the refill", rej_fb(FbProbeReply, flow_rate), RejRate);

    // flow range
    if (space < 65536) begin
      rej_case("flow 2^FlowSpaceLog2", rej_fb(FbAck, space), RejFlowRange);
      rej_case("flow 65535", rej_fb(FbAck, 65535), RejFlowRange);
      rej_case("flow 2^FlowSpaceLog2, kind 0", rej_fb(0, space), RejFlowRange);
    end
    if (space - 1 < Flows) begin
      rej_case("flow 2^FlowSpaceLog2 - 1, live", rej_fb(FbAck, space - 1), RejAccept);
    end else begin
      rej_case("flow 2^FlowSpaceLog2 - 1, absent", rej_fb(FbAck, space - 1), RejNoFlow);
      rej_case("flow of a live slot, absent ID", rej_fb(FbAck, flow_a + Flows), RejNoFlow);
    end

    // kind
    rej_case("kind 0", rej_fb(0, flow_a), RejKind);
    rej_case("kind 5", rej_fb(5, flow_a), RejKind);
    rej_case("kind 7", rej_fb(7, flow_a), RejKind);
    rej_case("kind 4 (probe reply)", rej_fb(FbProbeReply, flow_a), RejAccept);
    rej_case("kind 1 (ACK)", rej_fb(FbAck, flow_a), RejAccept);
    rej_case("kind 0, no flow", rej_fb(0, unknown), RejKind);

    // path
    if (Paths < 8) begin
      rej_case("path Paths", rej_fb(FbAck, flow_a, Paths), RejPath);
      rej_case("path 7", rej_fb(FbAck, flow_a, 7), RejPath);
      rej_case("path Paths, no flow", rej_fb(FbAck, unknown, Paths), RejPath);
      rej_case("path Paths, kind 6", rej_fb(6, flow_a, Paths), RejKind);
      rej_case("path Paths, future timestamp", rej_fb(FbAck, flow_a, Paths), RejPath, 1'b1, -5000);
    end
    if (npaths < Paths) begin
      rej_case("path of the flow's last", rej_fb(FbAck, flow_a, npaths - 1), RejAccept);
      rej_case("path of the flow's count", rej_fb(FbAck, flow_a, npaths), RejPath);
      rej_case("path 7 of a two-path flow", rej_fb(FbAck, flow_a, 7), RejPath);
      rej_case("path of the flow's count, wrong generation",
               rej_with_gen(rej_fb(FbAck, flow_a, npaths), 8'd4), RejGen);
      rej_case("path of the flow's count, no flow", rej_fb(FbAck, unknown, npaths), RejNoFlow);
      rej_case("path of the flow's count, future timestamp", rej_fb(FbAck, flow_a, npaths),
               RejTsFuture, 1'b1, -1);
    end

    // future timestamp
    rej_case("ACK sample 0", rej_fb(FbAck, flow_a), RejAccept, 1'b1, 0);
    rej_case("ACK sample -1", rej_fb(FbAck, flow_a), RejTsFuture, 1'b1, -1);
    rej_case("probe reply sample -1", rej_fb(FbProbeReply, flow_a), RejTsFuture, 1'b1, -1);
    rej_case("ACK retx sample -1", rej_retx(rej_fb(FbAck, flow_a)), RejAccept, 1'b1, -1);
    rej_case("probe reply retx sample -1", rej_retx(rej_fb(FbProbeReply, flow_a)), RejAccept,
             1'b1, -1);
    rej_case("CNP echo 1 ns ahead", rej_fb(FbCnp, flow_a), RejAccept, 1'b1, -1);
    rej_case("NACK echo 1 ns ahead", rej_fb(FbNack, flow_a), RejAccept, 1'b1, -1);
    rej_case("ACK sample -2^31", rej_fb(FbAck, flow_a), RejTsFuture, 1'b1, -(64'sd1 << 31));
    rej_case("ACK sample -1, no flow", rej_fb(FbAck, unknown), RejTsFuture, 1'b1, -1);
    rej_case("ACK sample -1, wrong generation", rej_with_gen(rej_fb(FbAck, flow_a), 8'd4),
             RejTsFuture, 1'b1, -1);

    // stale timestamp
    rej_case("ACK sample MAX_RTT", rej_fb(FbAck, flow_a), RejAccept, 1'b1, RejMaxRtt);
    rej_case("ACK sample MAX_RTT + 1", rej_fb(FbAck, flow_a), RejTsStale, 1'b1, RejMaxRtt + 1);
    rej_case("probe reply sample MAX_RTT + 1", rej_fb(FbProbeReply, flow_a), RejTsStale, 1'b1,
             RejMaxRtt + 1);
    rej_case("ACK retx sample MAX_RTT + 1", rej_retx(rej_fb(FbAck, flow_a)), RejAccept, 1'b1,
             RejMaxRtt + 1);
    rej_case("ACK sample 2^31 - 1", rej_fb(FbAck, flow_a), RejTsStale, 1'b1, (64'sd1 << 31) - 1);
    rej_case("ACK sample MAX_RTT + 1, no flow", rej_fb(FbAck, unknown), RejTsStale, 1'b1,
             RejMaxRtt + 1);

    // no flow and generation
    rej_case("flow never created", rej_fb(FbAck, unknown), RejNoFlow);
    rej_case("flow destroyed", rej_fb(FbAck, flow_gone), RejNoFlow);
    rej_case("generation + 1", rej_with_gen(rej_fb(FbAck, flow_a), 8'd4), RejGen);
    rej_case("generation - 1", rej_with_gen(rej_fb(FbAck, flow_a), 8'd2), RejGen);
    rej_case("generation of the destroyed flow", rej_fb(FbAck, flow_gone), RejNoFlow);

    // sequence window and duplicates, from a first event that wraps past 0
    hi = 16'hFFF0;
    rej_case("first sequence number", rej_with_seq(rej_fb(FbProbeReply, flow_seq), hi), RejAccept);
    rej_case("sequence SEQ_AHEAD + 1 ahead",
             rej_with_seq(rej_fb(FbProbeReply, flow_seq), hi + 16'(RejSeqAhead + 1)), RejSeqWindow);
    rej_case("sequence 32,767 ahead", rej_with_seq(rej_fb(FbProbeReply, flow_seq), hi + 16'h7FFF),
             RejSeqWindow);
    rej_case("sequence 32,768 behind", rej_with_seq(rej_fb(FbProbeReply, flow_seq), hi + 16'h8000),
             RejSeqWindow);
    rej_case("sequence SEQ_AHEAD ahead",
             rej_with_seq(rej_fb(FbProbeReply, flow_seq), hi + 16'(RejSeqAhead)), RejAccept);
    hi = hi + 16'(RejSeqAhead);
    rej_case("sequence 32 behind", rej_with_seq(rej_fb(FbProbeReply, flow_seq), hi - 16'd32),
             RejSeqWindow);
    rej_case("sequence 31 behind", rej_with_seq(rej_fb(FbProbeReply, flow_seq), hi - 16'd31),
             RejAccept);
    rej_case("sequence 31 behind again", rej_with_seq(rej_fb(FbProbeReply, flow_seq), hi - 16'd31),
             RejDuplicate);
    rej_case("sequence of the newest", rej_with_seq(rej_fb(FbProbeReply, flow_seq), hi),
             RejDuplicate);
    rej_case("sequence 1 behind", rej_with_seq(rej_fb(FbProbeReply, flow_seq), hi - 16'd1),
             RejAccept);
    rej_case("sequence 1 ahead", rej_with_seq(rej_fb(FbProbeReply, flow_seq), hi + 16'd1),
             RejAccept);
    hi = hi + 16'd1;
    rej_case("sequence 2 behind, seen", rej_with_seq(rej_fb(FbProbeReply, flow_seq), hi - 16'd2),
             RejDuplicate);
    rej_case("sequence 32 behind, the old 31", rej_with_seq(rej_fb(FbProbeReply, flow_seq),
                                                          hi - 16'd32), RejSeqWindow);
    rej_case("sequence 3 behind, not seen", rej_with_seq(rej_fb(FbProbeReply, flow_seq),
                                                         hi - 16'd3), RejAccept);

    // bytes, with two grants out
    db_send(flow_a, 8192);
    wait_granted(flow_a, 8192, 50000, ok);
    check(ok, "flow 100 granted 8,192 bytes");
    wait_cycles(64);
    g = model.flows[flow_a].granted[0];
    c = model.flows[flow_a].completed[0];
    $display("bytes cases on path 0: G %0d, C %0d", g, c);
    rej_case("ACK pos G + 1", rej_with_pos(rej_fb(FbAck, flow_a), g + 1), RejBytes);
    rej_case("NACK pos G + 1", rej_with_pos(rej_fb(FbNack, flow_a), g + 1), RejBytes);
    seen = rej_with_pos(rej_fb(FbCnp, flow_a), g + 1);
    rej_case("CNP pos G + 1", seen, RejAccept);
    rej_case("ACK pos G + 1, duplicate sequence",
             rej_with_seq(rej_with_pos(rej_fb(FbAck, flow_a), g + 1), seen.seq), RejDuplicate);
    rej_case("probe reply pos G + 1", rej_with_pos(rej_fb(FbProbeReply, flow_a), g + 1),
             RejAccept);
    rej_case("ACK pos G", rej_with_pos(rej_fb(FbAck, flow_a), g), RejAccept);
    c = g;
    rej_case("ACK pos C + 1 with nothing in flight", rej_with_pos(rej_fb(FbAck, flow_a), c + 1),
             RejBytes);
    rej_case("ACK pos C + 2^31 - 1", rej_with_pos(rej_fb(FbAck, flow_a), c + 32'h7FFF_FFFF),
             RejBytes);
    rej_case("ACK pos C + 2^31", rej_with_pos(rej_fb(FbAck, flow_a), c + 32'h8000_0000),
             RejAccept);
    rej_case("NACK pos C - 1", rej_with_pos(rej_fb(FbNack, flow_a), c - 1), RejAccept);

    $display("spec_reject: %0d cases, %0d failed", rej_cases, rej_failures);
    wait_cycles(200);
    check(sb.write_errors == 0, $sformatf("%0d PARAM writes differ from the model", sb.write_errors));
    compare_counters();
  endtask

  // DOORBELL REJECTS AT THE PORTS
  // Each doorbell must move exactly one of COUNTER[17] to COUNTER[20]. Flow 300 is live, 301
  // destroyed. The flows run at 100 Mb/s, so the one backlog the cases leave drains slowly.
  task automatic db_case(string what, int unsigned flow, bit [7:0] gen, bit [31:0] count,
                         int want_code, bit [7:0] reserved = 8'd0);
    bit [31:0] engine_start[4], model_start[4], value;
    int engine_code, engine_moved, model_code, model_moved;
    longint unsigned beats, start;
    db_desc_t d;
    for (int k = 0; k < 4; k++) begin
      spec_read_counter(17 + k, engine_start[k]);
      model_start[k] = model.counter_value(17 + k);
    end
    d = '0;
    d.flow = 16'(flow);
    d.gen = gen;
    d.count = count;
    d.reserved = reserved;
    beats = db.beats;
    start = cycle;
    @(negedge clk);
    #(SampleDelay + 2);
    db.queue.push_back(d);
    while (db.beats == beats && cycle - start < 4000) @(negedge clk);
    wait_cycles(64);
    engine_moved = 0;
    model_moved = 0;
    engine_code = -1;
    model_code = -1;
    for (int k = 0; k < 4; k++) begin
      spec_read_counter(17 + k, value);
      if (value != engine_start[k]) begin
        engine_moved++;
        if (value == engine_start[k] + 1) engine_code = 17 + k;
      end
      if (model.counter_value(17 + k) != model_start[k]) begin
        model_moved++;
        model_code = 17 + k;
      end
    end
    if (engine_moved != 1) engine_code = -1;
    if (model_moved != 1) model_code = -1;
    rej_cases++;
    if (engine_code != want_code || model_code != want_code) rej_failures++;
    $display("doorbell case %s: expected COUNTER[%0d], engine %0d, model %0d", what, want_code,
             engine_code, model_code);
    check(db.beats != beats, $sformatf("doorbell case %s: beat transferred", what));
    check(engine_code == want_code, $sformatf("doorbell case %s: expected COUNTER[%0d], engine %0d",
                                           what, want_code, engine_code));
    check(model_code == want_code, $sformatf("doorbell case %s: expected COUNTER[%0d], model %0d",
                                          what, want_code, model_code));
  endtask

  task automatic test_spec_doorbell();
    profile_t p;
    int unsigned flow, gone, space;
    bit [31:0] count;
    p = make_profile(Rate100M, Rate100M, 12);
    p.rto_ns = 0;
    load_profile(1, p);
    flow = 300;
    gone = 301;
    space = 32'd1 << FlowSpaceLog2;
    run_command(make_cmd(CmdCreate, flow, 4, 1));
    run_command(make_cmd(CmdCreate, gone, 2, 1));
    run_command(make_cmd(CmdDestroy, gone, 2, 0));
    sink.record = 1'b1;
    sink.log.delete();
    wait_cycles(200);

    if (space < 65536) begin
      db_case("flow 2^FlowSpaceLog2", space, 8'd0, 32'd4096, CntDoorbellRange);
      db_case("flow 65535", 65535, 8'd0, 32'd4096, CntDoorbellRange);
      db_case("flow 2^FlowSpaceLog2, slot of a live flow", space + flow, 8'd4, 32'd4096,
              CntDoorbellRange);
    end else begin
      db_case("flow of a live slot, absent ID", flow + Flows, 8'd4, 32'd4096, CntDoorbellGen);
    end
    db_case("flow 2^FlowSpaceLog2 - 1, not live", space - 1, 8'd0, 32'd4096, CntDoorbellGen);
    db_case("generation + 1", flow, 8'd5, 32'd4096, CntDoorbellGen);
    db_case("generation - 1", flow, 8'd3, 32'd4096, CntDoorbellGen);
    db_case("destroyed flow", gone, 8'd2, 32'd4096, CntDoorbellGen);
    db_case("count 0, not ahead", flow, 8'd4, 32'd0, CntDoorbellStale);
    db_case("count 4,096", flow, 8'd4, 32'd4096, CntDoorbells);
    db_case("count 4,096 again", flow, 8'd4, 32'd4096, CntDoorbellStale);
    db_case("count 4,096 + 2^31, behind", flow, 8'd4, 32'd4096 + 32'h8000_0000, CntDoorbellStale);
    db_case("count 4,096 + 1 with reserved bits set", flow, 8'd4, 32'd4097, CntDoorbells, 8'hFF);
    count = 32'd4097 + 32'h7FFF_FFFF;
    db_case("count 2^31 - 1 ahead", flow, 8'd4, count, CntDoorbells);
    db_case("count 1 behind", flow, 8'd4, count - 1, CntDoorbellStale);

    // grants only for the live flow, and at most its count
    wait_cycles(2000);
    foreach (sink.log[i]) begin
      check(int'(sink.log[i].g.flow) == flow,
            $sformatf("grant for flow %0d after rejected doorbells", sink.log[i].g.flow));
    end
    check(sink.log.size() > 0, "the live flow was granted");
    $display("spec_doorbell: %0d cases, %0d failed, %0d grants", rej_cases, rej_failures,
             sink.log.size());
    check(sb.write_errors == 0, $sformatf("%0d PARAM writes differ from the model", sb.write_errors));
    compare_counters(1'b1);
    run_command(make_cmd(CmdDestroy, flow, 4, 0));
  endtask
