  // REFUSED RESCHEDULE AT THE PORTS
  // Every slot holds a live flow waiting far ahead in the wheel, and every flow but X has been
  // moved earlier by a modify whose gap falls by half, which leaves one stale node each. X's own
  // modify takes the last node to spare, and its stale node, due at T_x, is the only one that
  // the wheel reaches within the test. Flow 0 is then destroyed and created again with backlog.
  // Its create reschedules the old node, which the wheel must refuse ("Refused reschedules"), so
  // the new flow's first grant comes only after X's stale node frees a node. That is no earlier
  // than the start of the coarse period before T_x's, and no later than T_x plus 8 cycles of pop
  // lateness, 331 cycles to the retry and the 27-cycle data-grant bound. COUNTER[24] counts the
  // refusal and, while the wheel goes on refusing, each retry, at most one every 256 cycles and
  // at least one every 331.
  // Rates for 64 KiB quanta. +QLOG= takes smaller quanta at rates scaled down with them, so the
  // waits of X stay the same. The slow profiles scale down by at most 8, because a sixteenth of
  // 100 Mb/s saturates the gap at 2^32 - 1, and twice that rate would then cut the gap by 4%,
  // which moves no node. Their waits of at least 0.5 M cycles still outlast the test.
  localparam logic [31:0] SpecRate100M = 32'h0003_3333;
  localparam logic [31:0] SpecRate200M = 32'h0006_6666;
  localparam logic [31:0] SpecRateX = 32'h00D0_0000;  // 31,000 cycles per 64 KiB grant
  localparam logic [31:0] SpecRateXFast = 32'h0208_0000;  // 2.5 times SpecRateX
  localparam int unsigned SpecRetryLate = 8 + 331 + 27;
  localparam int unsigned SpecCoarseCycles = 4 * FineSlots;  // half the fine span
  int unsigned spec_qlog = 16;

  function automatic profile_t spec_slow_profile(logic [31:0] rate, int unsigned scale_max = 16);
    profile_t p;
    int unsigned shift;
    shift = (16 - spec_qlog < scale_max) ? 16 - spec_qlog : scale_max;
    p = make_profile(rate >> shift, rate >> shift, spec_qlog);
    p.wnd_init = 24'hFF_FFFF;
    p.wnd_ceil = 24'hFF_FFFF;
    p.rto_ns = 0;
    return p;
  endfunction

  task automatic spec_read_counter(int unsigned i, output bit [31:0] value);
    axil.read_value((i < 32) ? 16'(32'(RegCounterBase) + 4 * i) :
                               16'(32'(RegCounterBase2) + 4 * (i - 32)), value);
  endtask

  task automatic spec_commands(cmd_op_e op, int unsigned ids[$], int unsigned profile);
    int unsigned done;
    bit [1:0] resp;
    done = 0;
    while (done < ids.size()) begin
      int unsigned batch;
      batch = 0;
      while (batch < 16 && done + batch < ids.size()) begin
        push_command(make_cmd(op, ids[done+batch], flow_gen[ids[done+batch]], profile), resp);
        check(resp == 2'b00, "command push");
        batch++;
      end
      collect(batch);
      done += batch;
    end
  endtask

  task automatic test_spec_refused();
    int unsigned ids[$];
    int unsigned flow_x, budget, granted, seen, refusals_lo, refusals_hi, gap_before;
    bit granted_flow[int unsigned];
    bit [31:0] refused0, refused1, refused2;
    longint unsigned start, gx, t_x, t_free, w2, t_push, t_cpl, g0;
    bit [1:0] resp;
    flow_x = Flows - 1;
    if (!$value$plusargs("QLOG=%d", spec_qlog)) spec_qlog = 16;
    load_profile(0, spec_slow_profile(SpecRate100M, 3));
    load_profile(1, spec_slow_profile(SpecRate200M, 3));
    load_profile(2, spec_slow_profile(SpecRateX));
    load_profile(3, spec_slow_profile(SpecRateXFast));
    sink.record = 1'b1;

    // every slot live and granted once, so every flow waits in the wheel
    for (int unsigned f = 0; f < Flows - 1; f++) ids.push_back(f);
    create_flows(ids, 0, 1);
    create_flows('{flow_x}, 2, 1);
    for (int unsigned f = 0; f < Flows; f++) ring(f, 32'd1 << 30);
    start = cycle;
    granted = 0;
    seen = 0;
    while (granted < Flows && cycle - start < 200000) begin
      @(negedge clk);
      while (seen < sink.log.size()) begin
        if (!granted_flow.exists(int'(sink.log[seen].g.flow))) begin
          granted_flow[int'(sink.log[seen].g.flow)] = 1'b1;
          granted++;
        end
        seen++;
      end
    end
    check(granted == Flows, $sformatf("%0d of %0d flows granted once", granted, Flows));
    $display("spec_refused: %0d flows granted by cycle %0d", granted, cycle);

    // one stale node per flow but X, each move accepted
    gap_before = model.flows[0].gap;
    spec_commands(CmdModify, ids, 1);
    check(64'(model.flows[0].gap) * 4 < 64'(gap_before) * 3,
          $sformatf("the modify cuts the gap by more than a quarter, %0d to %0d", gap_before,
                    model.flows[0].gap));
    spec_read_counter(24, refused0);
    check(refused0 == 0, $sformatf("COUNTER[24] = %0d after %0d moves with nodes to spare", refused0,
                                   ids.size()));

    // X moves right after a grant, so its stale node is due one grant spacing later
    wait_data_grant(flow_x, 100000, gx);
    w2 = ((64'd1 << spec_qlog) * 64'(model.flows[flow_x].gap) + 64'hFF_FFFF) >> 24;
    t_x = gx + w2;
    t_free = (t_x / SpecCoarseCycles - 1) * SpecCoarseCycles;
    run_command(make_cmd(CmdModify, flow_x, 1, 3));
    spec_read_counter(24, refused1);
    check(refused1 == 0, $sformatf("COUNTER[24] = %0d after the move of flow X, the last node to spare",
                                   refused1));

    // flow 0 created again on its slot while the old node waits
    run_command(make_cmd(CmdDestroy, 0, 1, 0));
    t_push = cycle;
    run_command(make_cmd(CmdCreate, 0, 2, 3));
    t_cpl = cycle;
    ring(0, 32'd1 << 20);
    check(t_cpl + 1000 < t_free, $sformatf("create completed at %0d, before X's stale node at %0d",
                                          t_cpl, t_free));
    wait_data_grant(0, t_x + 4000 - cycle, g0);
    spec_read_counter(24, refused2);
    check(g0 != 0, $sformatf("flow 0 granted by cycle %0d", t_x + 4000));
    check(refused2 >= 1, "the create's reschedule was refused (COUNTER[24])");
    if (g0 != 0) begin
      check(g0 >= t_free, $sformatf("flow 0 granted at %0d, before a node was spare at %0d", g0,
                                    t_free));
      check(g0 <= t_x + SpecRetryLate,
            $sformatf("flow 0 granted at %0d, %0d cycles after X's stale node was due at %0d, bound %0d",
                      g0, longint'(g0) - longint'(t_x), t_x, SpecRetryLate));
      refusals_lo = (t_free > t_cpl + 331) ? 32'((t_free - t_cpl) / 331) : 1;
      refusals_hi = 32'((g0 - t_push) / 256) + 1;
      check(refused2 >= refusals_lo && refused2 <= refusals_hi,
            $sformatf("COUNTER[24] = %0d over %0d cycles of refusals, expected %0d to %0d", refused2,
                      g0 - t_push, refusals_lo, refusals_hi));
    end
    $display("spec_refused: X granted at %0d, stale node due at %0d and freed from %0d, create of flow 0 at %0d to %0d, first grant at %0d (%0d after the due), COUNTER[24] %0d",
             gx, t_x, t_free, t_push, t_cpl, g0, longint'(g0) - longint'(t_x), refused2);
    check(data_grant_before(0, g0, budget) == g0 && budget == 32'd1 << spec_qlog,
          $sformatf("flow 0 first grant budget %0d", budget));
  endtask
