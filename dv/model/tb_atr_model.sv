// Self-test of the reference model against worked examples and the NumPy model.
module tb_atr_model;

  import atr_pkg::*;
  import atr_model_pkg::*;
  import atr_tb_pkg::*;

  localparam string LawFile = "build/dv/model/law_vectors.txt";
  localparam string RateFile = "build/dv/model/rate_vectors.txt";

  // HELPERS
  function automatic profile_t base_profile();
    profile_t p;
    p = '0;
    p.valid = 1'b1;
    p.mtu_log2 = 4'd12;
    p.quantum_log2 = 5'd16;
    p.srtt_shift = 3'd3;
    p.clamp_shift = 3'd2;
    p.alpha_shift = 4'd4;
    p.ai = 16'd256;
    p.beta = 8'd128;
    p.target_ns = 24'd2000;
    p.wnd_init = 24'd4096;
    p.wnd_floor = 24'd256;
    p.wnd_ceil = 24'h10_0000;
    p.init_rtt_ns = 24'd10000;
    p.rate_min = 32'h0003_3333;
    p.rate_max = 32'h6400_0000;
    p.min_window_ns = 32'd1_000_000;
    p.burst_cycles = 24'd256;
    return p;
  endfunction

  function automatic cmd_t make_cmd(cmd_op_e op, int unsigned flow, int unsigned gen,
                                    int unsigned profile, int unsigned npaths);
    cmd_t c;
    c = '0;
    c.op = op;
    c.flow = 16'(flow);
    c.gen = 8'(gen);
    c.profile = 4'(profile);
    c.npaths = 4'(npaths);
    c.tag = 8'(flow);
    c.entropy = 16'h1000;
    return c;
  endfunction

  function automatic fb_desc_t make_fb(fb_kind_e kind, int unsigned flow, int unsigned gen,
                                       int unsigned seq, int unsigned pos, int unsigned ts);
    fb_desc_t d;
    d = '0;
    d.kind = kind;
    d.flow = 16'(flow);
    d.gen = 8'(gen);
    d.seq = 16'(seq);
    d.pos = pos;
    d.ts_echo = ts;
    return d;
  endfunction

  // RECIPROCAL EXAMPLES
  task automatic recip_examples();
    int unsigned y, e;
    m_recip(64'd1, y, e);
    check(y == 32'hFF_FFFC && e == 0, $sformatf("RECIP(1) = %h,%0d", y, e));
    m_recip(64'd0, y, e);
    check(y == 32'hFF_FFFC && e == 0, $sformatf("RECIP(0) = %h,%0d", y, e));
    m_recip(64'd2, y, e);
    check(y == 32'hFF_FFFC && e == 1, $sformatf("RECIP(2) = %h,%0d", y, e));
    m_recip(64'd3, y, e);
    check(y == 32'hAA_AAA9 && e == 1, $sformatf("RECIP(3) = %h,%0d", y, e));
    m_recip(64'h8000_0000, y, e);
    check(y == 32'hFF_FFFC && e == 31, $sformatf("RECIP(2^31) = %h,%0d", y, e));
    m_recip(64'hFFFF_FFFF, y, e);
    check(y == 32'h80_0000 && e == 31, $sformatf("RECIP(ones) = %h,%0d", y, e));
    check(m_recip_table(0) == 65504 && m_recip_table(1023) == 32776, "table ends");
  endtask

  // GAPS AT THE PROGRAMMED RATES
  // The expected gaps are 0.384 / rate in UQ8.24, within the reciprocal's error.
  task automatic gap_examples();
    int unsigned rates[5] = '{32'h0020_0000, 32'h0140_0000, 32'h0C80_0000, 32'h3200_0000,
                              32'h6400_0000};
    int unsigned gaps[5] = '{51538821, 5153882, 515395, 128848, 64424};
    for (int i = 0; i < 5; i++) begin
      int unsigned g;
      g = m_gap(rates[i], ClockScaleReset);
      check(g == gaps[i], $sformatf("gap of rate %h = %0d, expected %0d", rates[i], g, gaps[i]));
    end
    check(m_gap(0, ClockScaleReset) == 32'hFFFF_FFFF, "gap of rate 0 saturates");
  endtask

  // EFFECTIVE VALUES
  task automatic effective_examples();
    profile_t p;
    p = '0;
    check(m_mtu_log2_eff(p) == 8 && m_quantum_log2_eff(p) == 8, "mtu and quantum floor");
    check(m_srtt_shift_eff(p) == 1 && m_alpha_shift_eff(p) == 1, "shifts of 0 act as 1");
    p.mtu_log2 = 4'd15;
    p.quantum_log2 = 5'd31;
    check(m_mtu_log2_eff(p) == 13 && m_quantum_log2_eff(p) == 16, "mtu and quantum ceiling");
    p.wnd_floor = 24'd1000;
    p.wnd_ceil = 24'd500;
    check(m_clamp(64'd700, p) == 500, "ceiling wins over floor");
  endtask

  // CONTROL LAW, ONE PATH BY HAND
  // srtt 10 us, sample 12 us, shift 3: srtt = 160000 + (192000 - 160000) / 8 = 164000.
  task automatic law_example();
    profile_t prof;
    rtt_state_t st, st_o;
    bit epoch, ecn_used;
    int unsigned cwnd;
    inv_t inv;
    prof = base_profile();
    st = '0;
    st.srtt = 28'd160000;
    st.rtt_min = 24'hFF_FFFF;
    st.min_stamp = 32'd1000;
    st.epoch_start = 32'd1000;

    m_rtt_update(FbAck, 1'b1, 1'b1, 12000, 32'd12000, st, prof, st_o, epoch, ecn_used);
    check(st_o.srtt == 28'd164000, $sformatf("srtt %0d", st_o.srtt));
    check(st_o.rtt_min == 24'd12000 && st_o.min_stamp == 32'd12000, "rtt_min taken");
    check(st_o.alpha == 16'd4095, $sformatf("alpha %0d", st_o.alpha));
    check(epoch && ecn_used && !st_o.ecn_seen && st_o.epoch_start == 32'd12000,
          "epoch after 11 us, ecn used then cleared");

    // excess = 164000 - 14000 * 16 < 0, so only the ECN cut applies: 4096 * 4095 >> 17 = 127,
    // taken from the window after the increase of ai
    inv = m_inv(160000);
    cwnd = m_window_update(4096, epoch, st_o, ecn_used, inv, prof);
    check(cwnd == 4096 + 256 - 127, $sformatf("cwnd after ECN cut %0d", cwnd));

    // no mark: additive increase of ai
    m_rtt_update(FbAck, 1'b0, 1'b1, 12000, 32'd12000, st, prof, st_o, epoch, ecn_used);
    check(epoch && !ecn_used, "epoch without mark");
    st_o.alpha = 0;
    cwnd = m_window_update(4096, epoch, st_o, ecn_used, inv, prof);
    check(cwnd == 4096 + 256, $sformatf("cwnd after increase %0d", cwnd));

    // outlier clamp: limit = (160000 >> 4) << 2 = 40000
    m_rtt_update(FbProbeReply, 1'b0, 1'b1, 900000, 32'd2000, st, prof, st_o, epoch, ecn_used);
    check(st_o.rtt_min == 24'd40000 && st_o.srtt == 28'd160000 + (640000 - 160000) / 8,
          $sformatf("clamped sample: rtt_min %0d srtt %0d", st_o.rtt_min, st_o.srtt));
    check(!epoch, "probe reply is never an epoch");

    // delay cut: srtt 400000 (25 us), rtt_min 10 us, target 2 us, excess = 400000 - 192000
    st_o = st;
    st_o.srtt = 28'd400000;
    st_o.rtt_min = 24'd10000;
    inv = m_inv(400000);
    // u = 208000 * mant >> exp, mant/2^exp close to 1/400000, so u = 34078 (0.52 in UQ0.16)
    cwnd = m_window_update(40960, 1'b1, st_o, 1'b0, inv, prof);
    check(cwnd == 40960 + 256 - ((40960 * ((34078 * 128) >> 8)) >> 16),
          $sformatf("cwnd after delay cut %0d (inv %h/%0d)", cwnd, inv.mant, inv.exp));

    // path rate: 16 packets of 4 KB over 10 us is 6.5536 bytes per ns
    inv = m_inv(160000);
    check(m_path_rate(4096, inv, 12) == 109950976,
          $sformatf("path rate %0d", m_path_rate(4096, inv, 12)));
    check(m_window_bytes(4096, 12) == 65536, "window bytes");
  endtask

  // SEQUENCE MAP
  task automatic seq_examples();
    atr_model m;
    fb_result_t r;
    cmd_result_t c;
    int unsigned seqs[12] = '{100, 100, 101, 99, 99, 1125, 2150, 1093, 1094, 1094, 1106, 1095};
    reject_e causes[12] = '{RejBytes, RejDuplicate, RejBytes, RejBytes, RejDuplicate, RejBytes,
                            RejSeqWindow, RejSeqWindow, RejBytes, RejDuplicate, RejBytes,
                            RejBytes};
    bit accepts[12] = '{1, 0, 1, 1, 0, 1, 0, 0, 1, 0, 1, 1};
    m = new(12, 1);
    m.shadow[0] = base_profile();
    m.commit(16'h1);
    c = m.command(make_cmd(CmdCreate, 7, 3, 0, 1), 64'd0, 64'd100);
    check(c.cpl.status == CplOk, "create");
    foreach (seqs[i]) begin
      r = m.feedback(make_fb(FbCnp, 7, 3, seqs[i], 0, 0), 64'd1000 + 64'(i));
      check(r.accepted == accepts[i] && (accepts[i] || r.cause == causes[i]),
            $sformatf("seq %0d: accepted %0d cause %0d", seqs[i], r.accepted, r.cause));
    end

    // wrap of seq_hi
    c = m.command(make_cmd(CmdCreate, 8, 1, 0, 1), 64'd0, 64'd100);
    r = m.feedback(make_fb(FbCnp, 8, 1, 65534, 0, 0), 64'd2000);
    check(r.accepted, "seq 65534");
    r = m.feedback(make_fb(FbCnp, 8, 1, 3, 0, 0), 64'd2001);
    check(r.accepted, "seq 3 after 65534 is ahead by 5");
    r = m.feedback(make_fb(FbCnp, 8, 1, 65534, 0, 0), 64'd2002);
    check(!r.accepted && r.cause == RejDuplicate, "65534 again is a duplicate");
    r = m.feedback(make_fb(FbCnp, 8, 1, 65535, 0, 0), 64'd2003);
    check(r.accepted, "65535 fills a hole");
    check(m.counter[32'(RejDuplicate)] == 4 && m.counter[32'(RejSeqWindow)] == 2,
          $sformatf("reject counters %0d %0d", m.counter[32'(RejDuplicate)], m.counter[32'(RejSeqWindow)]));
  endtask

  // SANITIZING ORDER AND BYTES CHECK
  task automatic sanitize_examples();
    atr_model m;
    fb_result_t r;
    cmd_result_t c;
    grant_desc_t g;
    db_desc_t db;
    fb_desc_t d;
    string err;
    m = new(12, 1);
    m.shadow[2] = base_profile();
    m.commit(16'h4);
    c = m.command(make_cmd(CmdCreate, 9, 5, 2, 1), 64'd0, 64'd100);

    d = make_fb(FbAck, 4096, 5, 1, 0, 0);
    d.kind = 3'd6;
    r = m.feedback(d, 64'd5000);
    check(!r.accepted && r.cause == RejFlowRange, "flow range before kind");
    d.flow = 9;
    r = m.feedback(d, 64'd5000);
    check(!r.accepted && r.cause == RejKind, "kind 6");
    d = make_fb(FbAck, 9, 5, 1, 0, 6000);
    r = m.feedback(d, 64'd5000);
    check(!r.accepted && r.cause == RejTsFuture, "future timestamp");
    d.retx = 1'b1;
    r = m.feedback(d, 64'd5000);
    check(r.accepted, "no sample with retx, so no timestamp check");
    d = make_fb(FbAck, 9, 5, 2, 0, 0);
    r = m.feedback(d, 64'd1_000_001);
    check(!r.accepted && r.cause == RejTsStale, "sample above MAX_RTT");
    d = make_fb(FbAck, 9, 4, 2, 0, 0);
    r = m.feedback(d, 64'd1_000_000);
    check(!r.accepted && r.cause == RejGen, "generation");
    d = make_fb(FbAck, 10, 5, 2, 0, 0);
    r = m.feedback(d, 64'd1_000_000);
    check(!r.accepted && r.cause == RejNoFlow, "no flow");
    d = make_fb(FbAck, 9, 5, 2, 0, 999_000);
    d.path = 3'd1;
    r = m.feedback(d, 64'd1_000_000);
    check(!r.accepted && r.cause == RejPath, "path beyond Paths");

    // bytes: nothing granted, so any forward position is rejected
    d = make_fb(FbAck, 9, 5, 3, 1, 999_000);
    r = m.feedback(d, 64'd1_000_000);
    check(!r.accepted && r.cause == RejBytes, "position past G");
    db = '0;
    db.flow = 9;
    db.gen = 5;
    db.count = 65536;
    check(m.doorbell(db) == 32'(CntDoorbells), "doorbell accepted");
    g = '0;
    g.flow = 9;
    g.gen = 5;
    g.entropy = 16'h1000;
    g.budget = 20'd65536;
    err = m.grant(g, 64'd1_000_000);
    check(err == "", $sformatf("first grant: %s", err));

    // open while G - C < W + 2^mtu_log2, 69,632 bytes here, with every budget the backlog
    db.count = 69631;
    void'(m.doorbell(db));
    g.budget = 20'd4095;
    err = m.grant(g, 64'd1_000_001);
    check(err == "", $sformatf("grant at G - C = W: %s", err));
    db.count = 69632;
    void'(m.doorbell(db));
    g.budget = 20'd1;
    err = m.grant(g, 64'd1_000_002);
    check(err == "", $sformatf("grant at G - C = W + MTU - 1: %s", err));
    db.count = 100000;
    void'(m.doorbell(db));
    g.budget = 20'd30368;
    err = m.grant(g, 64'd1_000_003);
    check(err != "", "grant at G - C = W + MTU on a closed path");
    d = make_fb(FbAck, 9, 5, 4, 65536, 999_000);
    r = m.feedback(d, 64'd1_000_000);
    check(r.accepted && r.pp.completed == 65536, "position below G accepted and completes");
    d = make_fb(FbNack, 9, 5, 5, 1000, 0);
    r = m.feedback(d, 64'd1_000_000);
    check(r.accepted && r.pp.completed == 65536, "old position keeps C");
    err = m.grant(g, 64'd1_000_004);
    check(err == "", $sformatf("last grant: %s", err));
    check(m.backlog(9) == 0, "backlog drained");

    // late and duplicated doorbells
    db.count = 99999;
    check(m.doorbell(db) == 32'(CntDoorbellStale), "late doorbell ignored");
    db.count = 100000;
    check(m.doorbell(db) == 32'(CntDoorbellStale), "duplicated doorbell ignored");
    db.count = 100000 + 32'h8000_0000;
    check(m.doorbell(db) == 32'(CntDoorbellStale), "count 2 GB ahead reads as behind");
    db.gen = 6;
    check(m.doorbell(db) == 32'(CntDoorbellGen), "doorbell generation");
    db.flow = 16'hFFFF;
    check(m.doorbell(db) == 32'(CntDoorbellRange), "doorbell range");

    // commands
    c = m.command(make_cmd(CmdCreate, 9, 7, 2, 1), 64'd0, 64'd1);
    check(c.cpl.status == CplExists, "create of a live slot");
    c = m.command(make_cmd(CmdModify, 9, 4, 2, 1), 64'd0, 64'd1);
    check(c.cpl.status == CplNoFlow, "modify with a stale generation");
    c = m.command(make_cmd(CmdModify, 9, 5, 3, 1), 64'd0, 64'd1);
    check(c.cpl.status == CplBadProfile, "modify to an invalid profile");
    c = m.command(make_cmd(CmdCreate, 11, 5, 3, 2), 64'd0, 64'd1);
    check(c.cpl.status == CplBadArg, "bad paths before bad profile");
    c = m.command(make_cmd(CmdNone, 11, 5, 2, 1), 64'd0, 64'd1);
    check(c.cpl.status == CplBadArg, "opcode 0");
    c = m.command(make_cmd(CmdDestroy, 9, 5, 2, 1), 64'd0, 64'd1);
    check(c.cpl.status == CplOk && c.pf.eligible == 0, "destroy publishes eligibility 0");
    r = m.feedback(make_fb(FbCnp, 9, 5, 6, 0, 0), 64'd1_000_000);
    check(!r.accepted && r.cause == RejNoFlow, "event after destroy");
    c = m.command(make_cmd(CmdCreate, 9, 6, 2, 1), 64'd2_000_000, 64'd2_000_100);
    r = m.feedback(make_fb(FbCnp, 9, 5, 6, 0, 0), 64'd2_001_000);
    check(!r.accepted && r.cause == RejGen, "old generation of a reused ID");
  endtask

  // CREATE AND DESTROY ON A BUILD OF EIGHT PATHS
  // wnd_init 4096 is 16 packets of 4 KB, so every path publishes a window of 65,536 bytes. The
  // destroy gap is that of rate_min, 0.384 / 0.0125 = 30.72 cycles per byte.
  task automatic path_examples();
    atr_model m;
    cmd_result_t c;
    real ideal;
    bit ok;
    m = new(16, 8);
    m.shadow[0] = base_profile();
    m.commit(16'h1);
    c = m.command(make_cmd(CmdCreate, 3, 1, 0, 2), 64'd0, 64'd100);
    check(c.cpl.status == CplOk && c.pf.eligible == 8'h03, "create of two paths");
    ok = c.pp_valid == 8'hFF;
    for (int p = 0; p < 8; p++) begin
      ok &= c.pp[p].window == 65536 && c.pp[p].completed == 0 &&
          c.pp[p].entropy == 16'h1000 + 16'(p);
    end
    check(ok, "create writes every path of the build with the create window");

    c = m.command(make_cmd(CmdDestroy, 3, 1, 0, 2), 64'd200, 64'd300);
    ideal = 0.384 / 0.0125 * 16777216.0;
    check(c.cpl.status == CplOk && c.pf.eligible == 0, "destroy publishes eligibility 0");
    check(real'(c.pf.gap) > 0.998 * ideal && real'(c.pf.gap) < 1.002 * ideal,
          $sformatf("destroy gap %0d, rate_min gives %0.0f", c.pf.gap, ideal));
  endtask

  // TIMERS, LOSS AND PATHS
  // Default build, rto 20 us, probe interval 30 us, two paths with weights 0 and 2.
  task automatic timer_examples();
    atr_model m;
    atr_model_flow f;
    cmd_result_t c;
    cmd_t cmd;
    fb_result_t r;
    fb_desc_t d;
    grant_desc_t g;
    profile_t prof;
    string err;
    int unsigned rates[8];
    int unsigned picks[4] = '{1, 0, 1, 1};
    logic [MaxPaths-1:0][ScoreWidth-1:0] sc;
    bit ok;

    // scores: msb 24, 23, 20 and 4, a zero rate, and a fast path that is not eligible
    rates = '{32'h0100_0000, 32'h0080_0000, 32'h0010_0000, 32'h10, 0, 32'h4000_0000, 0, 0};
    sc = m_scores(rates, 8'h1F);
    check(sc[0] == 3 && sc[1] == 2 && sc[2] == 0 && sc[3] == 0 && sc[4] == 0 && sc[5] == 0,
          $sformatf("scores %h", sc));

    m = new(16, 8, 12, 1'b1, 1'b1, 1'b1);
    prof = base_profile();
    prof.quantum_log2 = 5'd12;
    prof.rto_ns = 32'd20000;
    prof.probe_ns = 32'd30000;
    m.shadow[1] = prof;
    m.commit(16'h2);
    cmd = make_cmd(CmdCreate, 7, 1, 1, 2);
    cmd.weight = 32'h0000_0020;
    c = m.command(cmd, 64'd0, 64'd0);
    f = m.flows[7];
    check(c.cpl.status == CplOk && c.pf.score == 16'h000F, $sformatf("create scores %h",
                                                                  c.pf.score));
    db_check(m, 7, 1, 32'd65536);

    // 1:3 path choice from zero credits, lowest index on a tie
    g = '0;
    g.flow = 16'd7;
    g.gen = 8'd1;
    g.budget = 20'd4096;
    ok = 1'b1;
    foreach (picks[i]) begin
      g.path = 3'(picks[i]);
      g.entropy = 16'h1000 + 16'(picks[i]);
      err = m.grant(g, 64'd1000 + 64'(i));
      if (err != "") begin
        ok = 1'b0;
        $display("grant %0d: %s", i, err);
      end
    end
    check(ok, "SWRR picks 1, 0, 1, 1 for effective weights 8 and 24");

    // credits saturate at both steps: 2,000 + 128 stays at 2,047 and -1,919 - 256 at -2,048
    begin
      int signed k[8];
      logic [MaxPaths-1:0][ScoreWidth-1:0] sat_sc;
      bit [MaxPaths-1:0][WeightWidth-1:0] sat_w;
      int pick;
      sat_sc = '0;
      sat_sc[0] = 2'd3;
      sat_sc[1] = 2'd3;
      sat_w = '0;
      sat_w[0] = 4'd15;
      k = '{2000, -2000, 0, 0, 0, 0, 0, 0};
      pick = m.swrr_step(k, 8'h03, sat_sc, sat_w);
      check(pick == 0 && k[0] == 1911 && k[1] == -1992,
            $sformatf("SWRR add saturates: pick %0d, credits %0d %0d", pick, k[0], k[1]));
      sat_w[1] = 4'd15;
      k = '{-2047, -2047, 0, 0, 0, 0, 0, 0};
      pick = m.swrr_step(k, 8'h03, sat_sc, sat_w);
      check(pick == 0 && k[0] == -2048 && k[1] == -1919,
            $sformatf("SWRR subtract saturates: pick %0d, credits %0d %0d", pick, k[0], k[1]));
    end
    g.path = 3'd0;
    g.entropy = 16'h1000;
    check(m.grant(g, 64'd1010) != "" && f.granted[0] == 8192,
          "a fifth grant on path 0 breaks SWRR and is booked");
    check(f.start_lo[0] == 1001 && f.start_hi[0] == 1001, "GRANTED start of path 0");

    // timeouts of path 0: condition, effects, suspect, failure at the third
    check(!m.timeout_possible(f, 0, 32'd21001), "no timeout at exactly rto");
    check(m.timeout_possible(f, 0, 32'd21002), "timeout just past rto");
    m.timeout_op(f, 0, 64'd21002, f.granted[0]);
    check(f.completed[0] == 8192 && f.cwnd[0] == 256 && f.timeouts[0] == 1 &&
          f.health[0] == HealthSuspect && f.eligible == 8'h03,
          "first timeout marks inflight lost, floors the window, path suspect");
    check(m.counter[CntTimeouts] == 1 && m.counter[CntTimeoutBytes] == 8192,
          "timeout counters");
    check(!m.timeout_possible(f, 0, 32'd90000), "no timeout without inflight");
    for (int k = 2; k <= 3; k++) begin
      g.path = 3'd0;
      void'(m.grant(g, 64'd100000 * k));
      check(!m.timeout_possible(f, 0, 32'(100000 * k + 20000)), "timeout measured from the grant");
      m.timeout_op(f, 0, 64'(100000 * k + 20001), f.granted[0]);
    end
    check(f.timeouts[0] == 3 && f.health[0] == HealthFailed && f.eligible == 8'h02 &&
          f.progress[0] == 320001 && m.counter[CntPathFailures] == 1,
          "third timeout fails the path");
    check(m.flow_params(f).score == 16'h000C, "a failed path has score 0");
    check(m.take_entropy(f, 0, 16'h1000) != "", "a failure must change the entropy");
    f.entropy_open[0] = 1'b1;
    check(m.take_entropy(f, 0, 16'hBEEF) == "" && f.entropy[0] == 16'hBEEF, "new entropy taken");
    g.entropy = 16'hBEEF;
    check(m.grant(g, 64'd300500) != "", "no data grant on a failed path");

    // probe request one probe interval after the failure, probe grant, reply
    check(!m.probe_possible(f, 0, 32'd350001), "no probe request at exactly probe_ns");
    check(m.probe_possible(f, 0, 32'd350002), "probe request past probe_ns");
    m.probe_request_op(f, 0, 64'd350002);
    check(m.path_params(f, 0).probing && m.path_params(f, 0).probe_seq == 1,
          "probe request publishes probing and probe_seq");
    g.path = 3'd1;
    g.entropy = 16'h1001;
    check(m.grant(g, 64'd350500) != "", "no data grant while a probe request waits");
    g.path = 3'd0;
    g.probe = 1'b1;
    g.budget = '0;
    g.entropy = 16'hBEEF;
    check(m.grant(g, 64'd350600) == "" && m.counter[CntProbeGrants] == 1, "probe grant");
    check(m.grant(g, 64'd350700) != "", "one probe grant per request");
    r = m.feedback(make_fb(FbProbeReply, 7, 1, 1, 0, 350600), 64'd354000);
    check(r.accepted && f.health[0] == HealthActive && f.timeouts[0] == 0 &&
          r.pf.eligible == 8'h03 && m.counter[CntPathRecoveries] == 1,
          "probe reply recovers the path");

    // NACK: marked event for the ECN fraction, lost bytes counted
    d = make_fb(FbNack, 7, 1, 2, 4096, 0);
    d.path = 3'd1;
    d.aux = 16'd1500;
    r = m.feedback(d, 64'd355000);
    check(r.accepted && f.rtt[1].alpha == 16'd4095 && f.rtt[1].ecn_seen &&
          m.counter[CntNackBytes] == 1500,
          $sformatf("NACK marks the ECN fraction: accepted %0d cause %0d alpha %0d", r.accepted,
                    r.cause, f.rtt[1].alpha));
    d.seq = 16'd3;
    d.pos = 32'd8192;
    r = m.feedback(d, 64'd356000);
    check(f.progress[1] == 356000 && f.completed[1] == 8192, "NACK advances C and progress");
  endtask

  task automatic db_check(atr_model m, int unsigned flow, int unsigned gen, int unsigned count);
    db_desc_t d;
    d = '0;
    d.flow = 16'(flow);
    d.gen = 8'(gen);
    d.count = count;
    check(m.doorbell(d) == 32'(CntDoorbells), "doorbell");
  endtask

  // TOKEN BUCKET
  // depth 2, one token per 1024 ns, create at 0..100 ns.
  task automatic bucket_examples();
    atr_model m;
    fb_result_t r;
    cmd_result_t c;
    profile_t prof;
    bit expect_accept[6] = '{1, 1, 0, 1, 0, 1};
    longint unsigned times[6] = '{5000, 5001, 5002, 6100, 6200, 8148};
    m = new(12, 1);
    prof = base_profile();
    prof.tb_depth = 8'd2;
    prof.tb_shift = 5'd10;
    m.shadow[1] = prof;
    m.commit(16'h2);
    c = m.command(make_cmd(CmdCreate, 1, 1, 1, 1), 64'd0, 64'd100);
    foreach (times[i]) begin
      r = m.feedback(make_fb(FbCnp, 1, 1, i, 0, 0), times[i]);
      check(r.accepted == expect_accept[i] && (r.accepted || r.cause == RejRate),
            $sformatf("bucket event at %0d: accepted %0d", times[i], r.accepted));
    end
    check(m.ambiguous == 0, "bucket decisions not left open by the create time");
    check(m.counter[32'(RejRate)] == 2, "rate rejects counted");
  endtask

  // RANDOM VECTORS FOR THE PYTHON CROSS-CHECK
  task automatic write_law_vectors();
    int fd;
    profile_t prof;
    rtt_state_t st, st_o;
    bit epoch, ecn_used;
    int unsigned y, e, cwnd, rate, kind, s, t32, x;
    inv_t inv, inv_new;
    string line;
    fd = $fopen(LawFile, "w");
    if (fd == 0) begin
      check(1'b0, "cannot write the law vectors");
      return;
    end
    for (int i = 0; i < 20000; i++) begin
      x = $urandom() >> ($urandom() % 32);
      m_recip(64'(x), y, e);
      $fdisplay(fd, "R %0d %0d %0d", x, y, e);
      rate = $urandom() >> ($urandom() % 32);
      x = $urandom() >> ($urandom() % 16);
      $fdisplay(fd, "G %0d %0d %0d", rate, x, m_gap(rate, x));
    end
    for (int i = 0; i < 20000; i++) begin
      prof = '0;
      prof.mtu_log2 = 4'($urandom());
      prof.srtt_shift = 3'($urandom());
      prof.clamp_shift = 3'($urandom());
      prof.alpha_shift = 4'($urandom());
      prof.ai = 16'($urandom());
      prof.beta = 8'($urandom());
      prof.target_ns = 24'($urandom() >> ($urandom() % 24 + 8));
      prof.wnd_floor = 24'($urandom() >> ($urandom() % 24 + 8));
      prof.wnd_ceil = 24'($urandom() >> ($urandom() % 24 + 8));
      prof.min_window_ns = $urandom() >> ($urandom() % 32);
      st.srtt = 28'(($urandom() >> ($urandom() % 28 + 4)) | 16);
      st.rtt_min = 24'($urandom() >> ($urandom() % 24 + 8));
      st.min_stamp = $urandom();
      st.alpha = 16'($urandom());
      st.ecn_seen = 1'($urandom());
      st.epoch_start = $urandom();
      cwnd = $urandom() >> ($urandom() % 24 + 8);
      kind = 1 + $urandom() % 4;
      s = $urandom() >> ($urandom() % 24 + 8);
      t32 = ($urandom() % 4 == 0) ? st.epoch_start + (32'(st.srtt) >> 4) - 1 + $urandom() % 3 :
          $urandom();
      inv = m_inv(($urandom() >> ($urandom() % 28 + 4)) | 16);
      x = $urandom() % 4;
      m_rtt_update(fb_kind_e'(kind), x[0], (kind == 1 || kind == 4) && x[1] == 0, s, t32, st, prof, st_o, epoch, ecn_used);
      y = m_window_update(cwnd, epoch, st_o, ecn_used, inv, prof);
      inv_new = m_inv(32'(st_o.srtt));
      rate = m_path_rate(y, inv_new, m_mtu_log2_eff(prof));
      line = {$sformatf("S %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", kind, x[0], x[1],
                        s, t32, st.srtt, st.rtt_min, st.min_stamp, st.alpha, st.ecn_seen,
                        st.epoch_start, cwnd),
              $sformatf(" %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", inv.mant, inv.exp,
                        prof.mtu_log2, prof.srtt_shift, prof.clamp_shift, prof.alpha_shift,
                        prof.ai, prof.beta, prof.target_ns, prof.wnd_floor, prof.wnd_ceil,
                        prof.min_window_ns),
              $sformatf(" %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", st_o.srtt,
                        st_o.rtt_min, st_o.min_stamp, st_o.alpha, st_o.ecn_seen,
                        st_o.epoch_start, epoch, y, inv_new.mant, inv_new.exp, rate,
                        m_window_bytes(y, m_mtu_log2_eff(prof)))};
      $fdisplay(fd, "%s", line);
    end
    $fclose(fd);
  endtask

  task automatic write_rate_vectors();
    int fd;
    int unsigned cwnd, srtt, mtu, scale, rmin, rmax, prate, rate[8], frate;
    profile_t prof;
    fd = $fopen(RateFile, "w");
    if (fd == 0) begin
      check(1'b0, "cannot write the rate vectors");
      return;
    end
    for (int i = 0; i < 50000; i++) begin
      cwnd = 256 + $urandom() % (32'h100_0000 - 256);
      if (i % 2 == 0) cwnd = 256 + ($urandom() >> ($urandom() % 16 + 16));
      srtt = 16 * (100 + $urandom() % 1_000_000);
      if (i % 3 == 0) srtt = 16 * (100 + ($urandom() >> ($urandom() % 20 + 12)));
      mtu = 8 + $urandom() % 6;
      scale = (i % 2 == 0) ? ClockScaleReset : 32'h0010_0000 + $urandom() % 32'h0100_0000;
      rmin = (i % 4 == 0) ? $urandom() >> ($urandom() % 16 + 10) : 0;
      rmax = (i % 4 == 1) ? $urandom() >> ($urandom() % 8 + 1) : 32'hFFFF_FFFF;
      if (rmax < rmin) rmax = rmin;
      prof = '0;
      prof.rate_min = rmin;
      prof.rate_max = rmax;
      prate = m_path_rate(cwnd, m_inv(srtt), mtu);
      rate = '{default: 0};
      rate[0] = prate;
      frate = m_flow_rate(rate, 8'h01, prof);
      $fdisplay(fd, "%0d %0d %0d %0d %0d %0d %0d %0d %0d", cwnd, srtt, mtu, scale, rmin, rmax,
                prate, frate, m_gap(frate, scale));
    end
    $fclose(fd);
  endtask

  function automatic int run_python(string mode, string file);
    int rc;
    rc = $system($sformatf("python3 dv/model/rate_model.py %s %s", mode, file));
    return rc;
  endfunction

  initial begin
    process::self().srandom(1);
    void'($urandom(1));
    recip_examples();
    gap_examples();
    effective_examples();
    law_example();
    seq_examples();
    sanitize_examples();
    path_examples();
    timer_examples();
    bucket_examples();

    void'($system("mkdir -p build/dv/model"));
    write_law_vectors();
    write_rate_vectors();
    check(run_python("law", LawFile) == 0, "bit-exact cross-check in Python");
    check(run_python("rate", RateFile) == 0, "NumPy rate bound of 0.2%");
    report();
  end

endmodule
