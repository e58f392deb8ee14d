// Bit-exact transaction-level reference model of the engine.
package atr_model_pkg;

  import atr_pkg::*;

  // PROFILE EFFECTIVE VALUES
  function automatic int unsigned m_mtu_log2_eff(input profile_t prof);
    if (prof.mtu_log2 < 8) return 8;
    if (prof.mtu_log2 > 13) return 13;
    return int'(prof.mtu_log2);
  endfunction

  function automatic int unsigned m_quantum_log2_eff(input profile_t prof);
    if (prof.quantum_log2 < 8) return 8;
    if (prof.quantum_log2 > 16) return 16;
    return int'(prof.quantum_log2);
  endfunction

  // A path is open while G - C is below this bound ("Grant decision").
  function automatic int unsigned m_open_limit(input int unsigned window, input profile_t prof);
    return window + (32'd1 << m_mtu_log2_eff(prof));
  endfunction

  function automatic int unsigned m_srtt_shift_eff(input profile_t prof);
    return (prof.srtt_shift == 0) ? 1 : int'(prof.srtt_shift);
  endfunction

  function automatic int unsigned m_alpha_shift_eff(input profile_t prof);
    return (prof.alpha_shift == 0) ? 1 : int'(prof.alpha_shift);
  endfunction

  function automatic int unsigned m_clamp(input longint unsigned x, input profile_t prof);
    longint unsigned r;
    r = (x < 64'(prof.wnd_floor)) ? 64'(prof.wnd_floor) : x;
    r = (r > 64'(prof.wnd_ceil)) ? 64'(prof.wnd_ceil) : r;
    return int'(r);
  endfunction

  function automatic longint unsigned m_sat(input longint unsigned x, input int unsigned n);
    longint unsigned top;
    top = (64'd1 << n) - 1;
    return (x > top) ? top : x;
  endfunction

  // RECIPROCAL
  function automatic longint unsigned m_recip_table(input int unsigned i);
    longint unsigned d;
    d = 64'd2049 + 64'(2 * i);
    return (64'd2 * 64'd65536 * 64'd2048 + d) / (64'd2 * d);
  endfunction

  function automatic void m_recip(input longint unsigned x, output int unsigned y,
                                  output int unsigned e);
    longint unsigned xv, n, i, m, y0, q, t;
    if (x > 64'hFFFF_FFFF) $error("m_recip: argument %0h is wider than 32 bits", x);
    xv = x & 64'hFFFF_FFFF;
    if (xv == 0) xv = 1;
    e = 0;
    for (int b = 31; b >= 0; b--) begin
      if (xv[b]) begin
        e = b;
        break;
      end
    end
    n = (xv << (31 - e)) & 64'hFFFF_FFFF;
    i = (n >> 21) & 64'h3FF;
    m = n >> 8;
    y0 = m_recip_table(int'(i));
    q = ((m * y0) >> 16) & 64'h1FF_FFFF;
    t = ((64'd1 << 24) - q) & 64'h1FF_FFFF;
    y = int'(((y0 * t) >> 15) & 64'hFF_FFFF);
  endfunction

  function automatic inv_t m_inv(input int unsigned srtt);
    int unsigned y, e;
    inv_t r;
    m_recip(64'(srtt), y, e);
    r.mant = y[23:8];
    r.exp = e[5:0];
    return r;
  endfunction

  // RTT AND ECN FILTERS
  function automatic void m_rtt_update(input fb_kind_e kind, input bit ecn, input bit sample_valid,
                                       input int unsigned sample, input int unsigned t32,
                                       input rtt_state_t st, input profile_t prof,
                                       output rtt_state_t st_o, output bit epoch,
                                       output bit ecn_seen_used);
    longint unsigned limit, sc, srtt_before;
    longint signed step, next;
    int unsigned elapsed;
    bit mark;

    st_o = st;
    srtt_before = 64'(st.srtt);
    epoch = 1'b0;

    // sample
    if (sample_valid) begin
      limit = (srtt_before >> 4) << prof.clamp_shift;
      sc = (64'(sample) < limit) ? 64'(sample) : limit;
      elapsed = t32 - st.min_stamp;
      if (sc <= 64'(st.rtt_min) || elapsed > prof.min_window_ns) begin
        st_o.rtt_min = sc[RttWidth-1:0];
        st_o.min_stamp = t32;
      end
      step = (longint'(sc << 4) - longint'(srtt_before)) >>> m_srtt_shift_eff(prof);
      next = longint'(srtt_before) + step;
      if (next < 16) next = 16;
      st_o.srtt = next[SrttWidth-1:0];
    end

    // ecn fraction
    if (kind == FbAck || kind == FbCnp) begin
      mark = (kind == FbCnp) ? 1'b1 : ecn;
      step = ((mark ? 64'sd65535 : 64'sd0) - longint'(st.alpha)) >>> m_alpha_shift_eff(prof);
      next = longint'(st.alpha) + step;
      st_o.alpha = next[AlphaWidth-1:0];
      if (mark) st_o.ecn_seen = 1'b1;
    end
    ecn_seen_used = st_o.ecn_seen;

    // epoch
    if (kind == FbAck) begin
      elapsed = t32 - st.epoch_start;
      if (64'(elapsed) >= (srtt_before >> 4)) begin
        epoch = 1'b1;
        st_o.epoch_start = t32;
        st_o.ecn_seen = 1'b0;
      end
    end
  endfunction

  // WINDOW
  function automatic int unsigned m_window_update(input int unsigned cwnd, input bit epoch,
                                                  input rtt_state_t st_after,
                                                  input bit ecn_seen_used, input inv_t inv_held,
                                                  input profile_t prof);
    longint signed excess;
    longint unsigned u, v, d1, d2, dec, next;
    if (!epoch) return m_clamp(64'(cwnd), prof);

    excess = longint'(st_after.srtt) -
             ((longint'(st_after.rtt_min) + longint'(prof.target_ns)) <<< 4);
    if (excess < 0) excess = 0;
    u = m_sat((64'(excess) * 64'(inv_held.mant)) >> inv_held.exp, 16);
    v = (u * 64'(prof.beta)) >> 8;
    d1 = (64'(cwnd) * v) >> 16;
    d2 = ecn_seen_used ? ((64'(cwnd) * 64'(st_after.alpha)) >> 17) : 64'd0;
    dec = (d1 > d2) ? d1 : d2;
    next = m_sat(64'(cwnd) + 64'(prof.ai), CwndWidth) - dec;
    return m_clamp(next, prof);
  endfunction

  // RATE AND GAP
  function automatic int unsigned m_path_rate(input int unsigned cwnd, input inv_t inv,
                                              input int unsigned mtu_log2_eff);
    longint unsigned p;
    int sh;
    p = 64'(cwnd) * 64'(inv.mant);
    sh = int'(mtu_log2_eff) + 4 - int'(inv.exp);
    // The shifted-down branch can also pass 32 bits (cwnd near 2^24 on a short srtt), so it
    // saturates as well instead of wrapping.
    if (sh >= 0) return int'(m_sat(p << sh, 32));
    return int'(m_sat(p >> (-sh), 32));
  endfunction

  function automatic int unsigned m_flow_rate(input int unsigned rate[8], input bit [7:0] eligible,
                                              input profile_t prof);
    longint unsigned sum;
    sum = 0;
    for (int p = 0; p < 8; p++) begin
      if (eligible[p]) sum += 64'(rate[p]);
    end
    sum = m_sat(sum, 32);
    if (sum < 64'(prof.rate_min)) sum = 64'(prof.rate_min);
    if (sum > 64'(prof.rate_max)) sum = 64'(prof.rate_max);
    return int'(sum);
  endfunction

  function automatic int unsigned m_gap(input int unsigned flow_rate,
                                        input int unsigned clock_scale);
    int unsigned y, e;
    longint unsigned q;
    m_recip(64'(flow_rate), y, e);
    q = 64'(clock_scale) * 64'(y[23:8]);
    if (e >= 8) return int'(m_sat(q >> (e - 8), 32));
    return int'(m_sat(q << (8 - e), 32));
  endfunction

  function automatic int unsigned m_window_bytes(input int unsigned cwnd,
                                                 input int unsigned mtu_log2_eff);
    return int'((64'(cwnd) << mtu_log2_eff) >> 8);
  endfunction

  // PATH SCORES
  function automatic int m_msb(input int unsigned x);
    for (int b = 31; b >= 0; b--) begin
      if (x[b]) return b;
    end
    return -1;
  endfunction

  function automatic logic [MaxPaths-1:0][ScoreWidth-1:0] m_scores(input int unsigned rate[8],
                                                                   input bit [7:0] eligible);
    logic [MaxPaths-1:0][ScoreWidth-1:0] r;
    int top, s;
    r = '0;
    top = -1;
    for (int p = 0; p < 8; p++) begin
      if (eligible[p] && m_msb(rate[p]) > top) top = m_msb(rate[p]);
    end
    for (int p = 0; p < 8; p++) begin
      if (eligible[p] && rate[p] != 0) begin
        s = 3 - (top - m_msb(rate[p]));
        r[p] = ScoreWidth'((s < 0) ? 0 : s);
      end
    end
    return r;
  endfunction

  function automatic int unsigned m_probe_ns(input profile_t prof);
    return (prof.probe_ns == 0) ? prof.rto_ns : prof.probe_ns;
  endfunction

  // NACK loss mark: the ECN fraction moves as for a marked event and ecn_seen is set.
  function automatic rtt_state_t m_nack_mark(input rtt_state_t st, input profile_t prof);
    rtt_state_t r;
    longint signed step, next;
    r = st;
    step = (64'sd65535 - longint'(st.alpha)) >>> m_alpha_shift_eff(prof);
    next = longint'(st.alpha) + step;
    r.alpha = next[AlphaWidth-1:0];
    r.ecn_seen = 1'b1;
    return r;
  endfunction

  // PROFILE WORDS
  function automatic logic [31:0] m_profile_word(input profile_t prof, input int unsigned w);
    logic [31:0] d;
    d = '0;
    case (w)
      0: begin
        d[3:0] = prof.mtu_log2;
        d[8:4] = prof.quantum_log2;
        d[11:9] = prof.srtt_shift;
        d[14:12] = prof.clamp_shift;
        d[18:15] = prof.alpha_shift;
        d[31] = prof.valid;
      end
      1: begin
        d[15:0] = prof.ai;
        d[23:16] = prof.beta;
      end
      2: d[23:0] = prof.target_ns;
      3: d[23:0] = prof.wnd_init;
      4: d[23:0] = prof.wnd_floor;
      5: d[23:0] = prof.wnd_ceil;
      6: d[23:0] = prof.init_rtt_ns;
      7: d = prof.rate_min;
      8: d = prof.rate_max;
      9: d = prof.min_window_ns;
      10: d[23:0] = prof.burst_cycles;
      11: begin
        d[7:0] = prof.tb_depth;
        d[12:8] = prof.tb_shift;
      end
      12: d = prof.rto_ns;
      13: d = prof.probe_ns;
      default: d = '0;
    endcase
    return d;
  endfunction

  function automatic profile_t m_profile_set_word(input profile_t prof, input int unsigned w,
                                                  input logic [31:0] d);
    profile_t r;
    r = prof;
    case (w)
      0: begin
        r.mtu_log2 = d[3:0];
        r.quantum_log2 = d[8:4];
        r.srtt_shift = d[11:9];
        r.clamp_shift = d[14:12];
        r.alpha_shift = d[18:15];
        r.valid = d[31];
      end
      1: begin
        r.ai = d[15:0];
        r.beta = d[23:16];
      end
      2: r.target_ns = d[23:0];
      3: r.wnd_init = d[23:0];
      4: r.wnd_floor = d[23:0];
      5: r.wnd_ceil = d[23:0];
      6: r.init_rtt_ns = d[23:0];
      7: r.rate_min = d;
      8: r.rate_max = d;
      9: r.min_window_ns = d;
      10: r.burst_cycles = d[23:0];
      11: begin
        r.tb_depth = d[7:0];
        r.tb_shift = d[12:8];
      end
      12: r.rto_ns = d;
      13: r.probe_ns = d;
      default: ;
    endcase
    return r;
  endfunction

  // Word offsets 0x00 to 0x34 of a profile are mapped.
  localparam int unsigned ProfileWordsMapped = 14;

  // RESULTS
  typedef struct packed {
    logic        accepted;
    reject_e     cause;
    logic        epoch;
    logic        ambiguous;  // create time left the verdict or the epoch open
    logic [15:0] flow;
    logic [2:0]  path;
    param_flow_t pf;
    param_path_t pp;
  } fb_result_t;

  typedef struct packed {
    cpl_t                       cpl;
    logic                       writes;  // the command changed the published tables
    param_flow_t                pf;
    logic [MaxPaths-1:0]        pp_valid;
    param_path_t [MaxPaths-1:0] pp;
  } cmd_result_t;

  // Credit state of one flow's path choice, packed to be kept in a queue.
  typedef logic [MaxPaths-1:0][11:0] credit_pk_t;

  // What the grant lane reads of a flow for its path choice, as published after one op.
  typedef struct packed {
    logic [63:0]                          ns;
    logic [MaxPaths-1:0]                  eligible;
    logic [MaxPaths-1:0][ScoreWidth-1:0]  score;
    logic [MaxPaths-1:0][WeightWidth-1:0] weight;
    logic [MaxPaths-1:0][31:0]            completed;
    logic [MaxPaths-1:0][31:0]            window;
  } view_t;

  // FLOW STATE
  class atr_model_flow;
    bit live;
    bit [7:0] gen;
    bit [3:0] profile;
    bit [2:0] class_id;
    int unsigned npaths;
    bit [MaxPaths-1:0][WeightWidth-1:0] weight;
    bit [15:0] seed;

    bit seq_valid;
    bit [15:0] seq_hi;
    bit [31:0] seq_map;
    int unsigned tokens;
    int unsigned tb_stamp_lo;  // the stamp is known to lie in [lo, hi]
    int unsigned tb_stamp_hi;

    bit [7:0] eligible;
    int unsigned flow_rate;
    int unsigned gap;

    int unsigned cwnd[8];
    rtt_state_t rtt[8];  // epoch_start is the upper end of the epoch interval
    int unsigned epoch_lo[8];
    inv_t inv[8];
    int unsigned rate[8];
    int unsigned completed[8];
    int unsigned window[8];
    int unsigned window_prev[8];
    longint unsigned window_ns[8];  // time of the last window change

    // grant lane
    int unsigned prod;
    int unsigned prod_hist[$];
    int unsigned granted_flow;
    int unsigned granted[8];
    bit destroy_pending;
    bit [7:0] destroyed_gen;

    // timers and path health
    int unsigned progress[8];
    int unsigned timeouts[8];
    health_e health[8];
    bit [ProbeSeqWidth-1:0] probe_seq[8];
    bit [EntropyWidth-1:0] entropy[8];
    bit entropy_open[8];  // a failure drew an LFSR value that the model takes from the engine
    bit [EntropyWidth-1:0] entropy_old[8];
    longint unsigned health_ns[8];  // time of the last health or probe_seq change
    longint unsigned completed_ns[8];  // time of the last change of C
    int unsigned completed_prev[8];
    logic [MaxPaths-1:0][ScoreWidth-1:0] score;
    logic [MaxPaths-1:0][ScoreWidth-1:0] score_prev;
    bit [7:0] eligible_pub;
    bit [7:0] eligible_prev;
    longint unsigned publish_ns;  // time of the last change of score or eligibility

    // grant lane path state
    int unsigned start_lo[8];  // start_ns of GRANTED lies in [start_lo, start_hi]
    int unsigned start_hi[8];
    bit start_valid[8];
    int signed credit[8];
    credit_pk_t credit_alt[$];  // other credit states that explain every path choice so far
    view_t views[$];  // published states of the recent ops, oldest first
    bit [ProbeSeqWidth-1:0] probe_sent[8];
    int unsigned granted_hist[8][$];  // G before each recent grant
    longint unsigned granted_hist_ns[8][$];

    function atr_model_flow copy();
      atr_model_flow c;
      c = new this;
      return c;
    endfunction

    // Equal in every field that a later event, doorbell or grant can read.
    function bit same(atr_model_flow o);
      return live == o.live && gen == o.gen && profile == o.profile && npaths == o.npaths &&
          weight == o.weight && seed == o.seed && seq_valid == o.seq_valid &&
          seq_hi == o.seq_hi && seq_map == o.seq_map && tokens == o.tokens &&
          tb_stamp_lo == o.tb_stamp_lo && tb_stamp_hi == o.tb_stamp_hi &&
          eligible == o.eligible && flow_rate == o.flow_rate && gap == o.gap &&
          cwnd == o.cwnd && rtt == o.rtt && epoch_lo == o.epoch_lo && inv == o.inv &&
          rate == o.rate && completed == o.completed && window == o.window &&
          prod == o.prod && granted_flow == o.granted_flow && granted == o.granted &&
          progress == o.progress && timeouts == o.timeouts && health == o.health &&
          probe_seq == o.probe_seq && entropy == o.entropy && credit == o.credit;
    endfunction
  endclass

  // ENGINE
  class atr_model;
    int unsigned flow_space_log2;
    int unsigned paths;
    config_t cfg;
    profile_t shadow[NumProfiles];
    profile_t active[NumProfiles];
    longint unsigned counter[NumCounters];
    atr_model_flow flows[int unsigned];
    int unsigned ambiguous;
    bit [4:0] irq_status;
    bit [4:0] irq_enable;
    bit [31:0] cmd_arg[3];
    bit [31:0] build_value;
    bit path_unit;
    int unsigned publish_grace_ns = 100;  // the grant lane may act on path state this old
    bit swrr_strict = 1'b1;  // a path choice that no uncertain open set explains fails
    longint unsigned choice_checked = 0;  // data grants whose path choice was predicted
    longint unsigned choice_uncertain = 0;  // grants checked against several open sets
    longint unsigned choice_errors = 0;  // data grants that no credit state and open set explain
    longint unsigned choice_truncated = 0;  // grants after which credit states were dropped
    longint unsigned choice_determined = 0;  // grants for which every view gives one path
    int unsigned choice_hypotheses_max = 0;
    int unsigned credit_states = 32;  // credit states kept while the open set is uncertain
    longint unsigned probe_grants = 0;
    int unsigned window_grace_ns = 400;  // the grant lane may act on a window this old
    bit profile_forced = 1'b0;  // events use forced_profile instead of the active copy
    profile_t forced_profile;

    function new(int unsigned flow_space_log2 = 12, int unsigned paths = 1,
                 int unsigned flows_log2 = 12, bit spill = 1'b0, bit path_unit = 1'b0,
                 bit telemetry = 1'b0);
      this.flow_space_log2 = flow_space_log2;
      this.paths = paths;
      build_value = '0;
      build_value[3:0] = 4'(paths);
      build_value[8:4] = 5'(flow_space_log2);
      build_value[12:9] = 4'(flows_log2);
      build_value[16] = spill;
      build_value[17] = path_unit;
      build_value[18] = telemetry;
      this.path_unit = path_unit;
      reset();
    endfunction

    function void reset();
      cfg.clock_scale = ClockScaleReset;
      cfg.max_rtt_ns = MaxRttReset;
      cfg.seq_ahead = SeqAheadReset;
      for (int c = 0; c < NumClasses; c++) cfg.class_quantum[c] = ClassQuantumReset;
      for (int p = 0; p < NumProfiles; p++) begin
        shadow[p] = '0;
        active[p] = '0;
      end
      for (int i = 0; i < NumCounters; i++) counter[i] = 0;
      flows.delete();
      ambiguous = 0;
      irq_status = '0;
      irq_enable = '0;
      cmd_arg = '{default: '0};
    endfunction

    function void count_index(int unsigned i);
      if (i == 32'(CntGrantBytesLow)) counter[i] = (counter[i] + 1) & 64'hFFFF_FFFF;
      else if (counter[i] != 64'hFFFF_FFFF) counter[i]++;
    endfunction

    function void count(counter_e c);
      count_index(32'(c));
    endfunction

    function bit [31:0] counter_value(int unsigned i);
      return counter[i][31:0];
    endfunction

    function void commit(bit [15:0] mask);
      for (int p = 0; p < NumProfiles; p++) begin
        if (mask[p]) active[p] = shadow[p];
      end
    endfunction

    function bit is_live(int unsigned flow);
      return flows.exists(flow) && flows[flow].live;
    endfunction

    function atr_model_flow get_flow(int unsigned flow);
      if (!flows.exists(flow)) flows[flow] = new();
      return flows[flow];
    endfunction

    // PUBLISHED VALUES
    function param_flow_t flow_params(atr_model_flow f);
      param_flow_t r;
      r.gap = f.gap;
      r.eligible = f.live ? f.eligible : '0;
      r.weight = f.weight;
      r.score = (path_unit && f.live) ? m_scores(f.rate, f.eligible) : '0;
      return r;
    endfunction

    function param_path_t path_params(atr_model_flow f, int unsigned p);
      param_path_t r;
      r.completed = f.completed[p];
      r.window = f.window[p];
      r.entropy = f.entropy[p];
      r.probing = path_unit && f.health[p] == HealthProbing;
      r.probe_seq = f.probe_seq[p];
      return r;
    endfunction

    function void set_window(atr_model_flow f, int unsigned p, int unsigned w, longint unsigned t);
      if (w != f.window[p]) begin
        f.window_prev[p] = f.window[p];
        f.window_ns[p] = t;
      end
      f.window[p] = w;
    endfunction

    function void recompute_flow(atr_model_flow f, profile_t prof);
      f.flow_rate = m_flow_rate(f.rate, f.eligible, prof);
      f.gap = m_gap(f.flow_rate, cfg.clock_scale);
    endfunction

    // COMMANDS
    // The create stamps lie between t_lo (push) and t_hi (completion seen).
    function cmd_result_t command(cmd_t c, longint unsigned t_lo, longint unsigned t_hi);
      cmd_result_t r;
      atr_model_flow f;
      profile_t prof;
      bit live;
      r = '0;
      r.cpl.op = c.op;
      r.cpl.tag = c.tag;
      r.cpl.flow = c.flow;
      live = is_live(int'(c.flow));

      if (c.op == CmdNone || 32'(c.flow) >= (32'd1 << flow_space_log2) ||
          (c.op == CmdCreate && (c.npaths < 1 || 32'(c.npaths) > paths))) begin
        r.cpl.status = CplBadArg;
      end else if ((c.op == CmdCreate || c.op == CmdModify) && !active[c.profile].valid) begin
        r.cpl.status = CplBadProfile;
      end else if (c.op == CmdCreate && live) begin
        r.cpl.status = CplExists;
      end else if (c.op != CmdCreate && (!live || flows[int'(c.flow)].gen != c.gen)) begin
        r.cpl.status = CplNoFlow;
      end else begin
        r.cpl.status = CplOk;
      end
      count(CntCommands);
      irq_status[IrqCompletion] = 1'b1;
      if (r.cpl.status != CplOk) return r;

      f = get_flow(int'(c.flow));
      r.writes = 1'b1;
      case (c.op)
        CmdCreate: begin
          prof = active[c.profile];
          f.live = 1'b1;
          f.destroy_pending = 1'b0;
          f.gen = c.gen;
          f.profile = c.profile;
          f.class_id = c.class_id;
          f.npaths = int'(c.npaths);
          f.weight = c.weight;
          f.seed = c.entropy;
          f.seq_valid = 1'b0;
          f.seq_hi = '0;
          f.seq_map = '0;
          f.tokens = int'(prof.tb_depth);
          f.tb_stamp_lo = t_lo[31:0];
          f.tb_stamp_hi = t_hi[31:0];
          f.eligible = '0;
          f.prod = 0;
          f.prod_hist.delete();
          f.granted_flow = 0;
          for (int p = 0; p < 8; p++) begin
            f.cwnd[p] = 0;
            f.rtt[p] = '0;
            f.epoch_lo[p] = 0;
            f.inv[p] = '0;
            f.rate[p] = 0;
            f.completed[p] = 0;
            f.window[p] = 0;
            f.window_prev[p] = 0;
            f.window_ns[p] = 0;
            f.granted[p] = 0;
            path_create(f, p, t_lo);
            if (p < f.npaths) begin
              f.eligible[p] = 1'b1;
              f.cwnd[p] = m_clamp(64'(prof.wnd_init), prof);
              f.rtt[p].srtt = SrttWidth'(((prof.init_rtt_ns == 0) ? 28'd1 : 28'(prof.init_rtt_ns)) << 4);
              f.rtt[p].rtt_min = 24'hFF_FFFF;
              f.rtt[p].min_stamp = t_hi[31:0];
              f.rtt[p].epoch_start = t_hi[31:0];
              f.epoch_lo[p] = t_lo[31:0];
              f.inv[p] = m_inv(int'(f.rtt[p].srtt));
              f.rate[p] = m_path_rate(f.cwnd[p], f.inv[p], m_mtu_log2_eff(prof));
            end

            // every path of the build publishes the create window
            if (p < int'(paths)) begin
              f.window[p] = m_window_bytes(m_clamp(64'(prof.wnd_init), prof),
                                           m_mtu_log2_eff(prof));
              r.pp_valid[p] = 1'b1;
              r.pp[p] = path_params(f, p);
            end
          end
          // No decision of the new flow can use what was published before its create.
          f.views.delete();
          f.credit_alt.delete();
          recompute_flow(f, prof);
          track_publish(f, t_hi);
          f.score_prev = f.score;
          f.eligible_prev = f.eligible_pub;
        end
        CmdModify: begin
          prof = active[c.profile];
          f.profile = c.profile;
          f.class_id = c.class_id;
          f.weight = c.weight;
          recompute_flow(f, prof);
          track_publish(f, t_hi);
        end
        default: begin
          f.live = 1'b0;
          f.destroy_pending = 1'b1;
          f.destroyed_gen = f.gen;
          f.eligible = '0;
          recompute_flow(f, active[f.profile]);
          track_publish(f, t_hi);
        end
      endcase
      r.pf = flow_params(f);
      return r;
    endfunction

    // Called once the completion of a destroy has been read.
    function void command_done(int unsigned flow);
      if (flows.exists(flow)) flows[flow].destroy_pending = 1'b0;
    endfunction

    // SANITIZING
    function bit seq_check(atr_model_flow f, bit [15:0] q, output reject_e cause);
      bit [15:0] diff;
      int delta, age;
      if (!f.seq_valid) return 1'b1;
      diff = q - f.seq_hi;
      delta = int'($signed(diff));
      if (delta > 0) begin
        if (delta > int'(cfg.seq_ahead)) begin
          cause = RejSeqWindow;
          return 1'b0;
        end
        return 1'b1;
      end
      age = -delta;
      if (age >= 32) begin
        cause = RejSeqWindow;
        return 1'b0;
      end
      if (f.seq_map[age]) begin
        cause = RejDuplicate;
        return 1'b0;
      end
      return 1'b1;
    endfunction

    function void seq_apply(atr_model_flow f, bit [15:0] q);
      bit [15:0] diff;
      int delta;
      if (!f.seq_valid) begin
        f.seq_valid = 1'b1;
        f.seq_hi = q;
        f.seq_map = 32'd1;
        return;
      end
      diff = q - f.seq_hi;
      delta = int'($signed(diff));
      if (delta > 0) begin
        f.seq_map = (delta >= 32) ? 32'd1 : ((f.seq_map << delta) | 32'd1);
        f.seq_hi = q;
      end else begin
        f.seq_map[-delta] = 1'b1;
      end
    endfunction

    function int unsigned bucket_add(int unsigned elapsed, profile_t prof);
      int unsigned a;
      a = elapsed >> prof.tb_shift;
      return (a > 255) ? 255 : a;
    endfunction

    // Returns 1 when the bucket passes. Sets amb when the create stamp leaves it open.
    function bit bucket_check(atr_model_flow f, int unsigned t32, profile_t prof, bit apply,
                              ref bit amb);
      int unsigned add_min, add_max, avail_min, avail_max, depth;
      if (prof.tb_depth == 0) return 1'b1;
      depth = int'(prof.tb_depth);
      add_min = bucket_add(t32 - f.tb_stamp_hi, prof);
      add_max = bucket_add(t32 - f.tb_stamp_lo, prof);
      avail_min = (f.tokens + add_min > depth) ? depth : f.tokens + add_min;
      avail_max = (f.tokens + add_max > depth) ? depth : f.tokens + add_max;
      if (avail_min != avail_max) amb = 1'b1;
      if (avail_max == 0) return 1'b0;
      if (apply) begin
        f.tokens = avail_max - 1;
        if (add_min > 0) begin
          f.tb_stamp_lo = t32;
          f.tb_stamp_hi = t32;
        end else if (add_max > 0) begin
          f.tb_stamp_hi = t32;
        end
      end
      return 1'b1;
    endfunction

    // FEEDBACK
    // t is time_ns_i in the cycle the beat transferred.
    function fb_result_t feedback(fb_desc_t d, longint unsigned t);
      fb_result_t r;
      atr_model_flow f;
      profile_t prof;
      reject_e cause;
      bit sample_valid, amb, epoch, epoch_alt, ecn_used;
      int unsigned t32, s, p, dpos, gpos, th;
      int signed ss;
      rtt_state_t st_o;
      inv_t inv_held;

      r = '0;
      r.flow = d.flow;
      r.path = d.path;
      t32 = t[31:0];
      amb = 1'b0;
      sample_valid = (d.kind == FbAck || d.kind == FbProbeReply) && !d.retx;
      s = t32 - d.ts_echo;
      ss = $signed(s);
      p = int'(d.path);

      cause = RejFlowRange;
      if (32'(d.flow) >= (32'd1 << flow_space_log2)) begin
        cause = RejFlowRange;
      end else if (d.kind == 3'd0 || d.kind > 3'd4) begin
        cause = RejKind;
      end else if (32'(d.path) >= paths) begin
        cause = RejPath;
      end else if (sample_valid && ss < 0) begin
        cause = RejTsFuture;
      end else if (sample_valid && s > 32'(cfg.max_rtt_ns)) begin
        cause = RejTsStale;
      end else if (!is_live(int'(d.flow))) begin
        cause = RejNoFlow;
      end else if (flows[int'(d.flow)].gen != d.gen) begin
        cause = RejGen;
      end else if (32'(d.path) >= flows[int'(d.flow)].npaths) begin
        cause = RejPath;
      end else begin
        f = flows[int'(d.flow)];
        prof = profile_forced ? forced_profile : active[f.profile];
        dpos = d.pos - f.completed[p];
        gpos = f.granted[p] - f.completed[p];
        if (!seq_check(f, d.seq, cause)) begin
        end else if ((d.kind == FbAck || d.kind == FbNack) && $signed(dpos) > 0 && dpos > gpos)
        begin
          cause = RejBytes;
        end else if (!bucket_check(f, t32, prof, 1'b0, amb)) begin
          cause = RejRate;
        end else begin
          r.accepted = 1'b1;
        end
      end

      if (!r.accepted) begin
        r.cause = cause;
        count_index(32'(cause));
        r.ambiguous = amb;
        if (amb) ambiguous++;
        return r;
      end

      // state of an accepted event
      count(CntEvents);
      seq_apply(f, d.seq);
      void'(bucket_check(f, t32, prof, 1'b1, amb));

      inv_held = f.inv[p];
      m_rtt_update(fb_kind_e'(d.kind), d.ecn, sample_valid, s, t32, f.rtt[p], prof, st_o, epoch,
                   ecn_used);
      if (d.kind == FbNack) st_o = m_nack_mark(st_o, prof);

      // the epoch test against the earliest possible create stamp
      if (d.kind == FbAck && f.epoch_lo[p] != f.rtt[p].epoch_start) begin
        th = 32'(f.rtt[p].srtt) >> 4;
        epoch_alt = (t32 - f.epoch_lo[p]) >= th;
        if (epoch_alt != epoch) amb = 1'b1;
      end
      if (epoch) f.epoch_lo[p] = t32;

      path_event(f, d, p, t);
      if (d.kind == FbAck || d.kind == FbNack) begin
        if ($signed(dpos) > 0) f.completed[p] = d.pos;
      end

      f.cwnd[p] = m_window_update(f.cwnd[p], epoch, st_o, ecn_used, inv_held, prof);
      f.rtt[p] = st_o;
      if (epoch) count(CntEpochs);

      f.inv[p] = m_inv(int'(st_o.srtt));
      f.rate[p] = m_path_rate(f.cwnd[p], f.inv[p], m_mtu_log2_eff(prof));
      recompute_flow(f, prof);
      set_window(f, p, m_window_bytes(f.cwnd[p], m_mtu_log2_eff(prof)), t);
      track_publish(f, t);

      r.epoch = epoch;
      r.ambiguous = amb;
      if (amb) ambiguous++;
      r.pf = flow_params(f);
      r.pp = path_params(f, p);
      return r;
    endfunction

    // DOORBELLS
    // Returns the counter index the doorbell lands in.
    function int unsigned doorbell(db_desc_t d);
      atr_model_flow f;
      int unsigned diff;
      if (32'(d.flow) >= (32'd1 << flow_space_log2)) begin
        count(CntDoorbellRange);
        return 32'(CntDoorbellRange);
      end
      if (!is_live(int'(d.flow)) || flows[int'(d.flow)].gen != d.gen) begin
        count(CntDoorbellGen);
        return 32'(CntDoorbellGen);
      end
      f = flows[int'(d.flow)];
      diff = d.count - f.prod;
      if ($signed(diff) > 0) begin
        f.prod_hist.push_back(f.prod);
        if (f.prod_hist.size() > 8) void'(f.prod_hist.pop_front());
        f.prod = d.count;
        count(CntDoorbells);
        return 32'(CntDoorbells);
      end
      count(CntDoorbellStale);
      return 32'(CntDoorbellStale);
    endfunction

    function int unsigned backlog(int unsigned flow);
      if (!flows.exists(flow)) return 0;
      return flows[flow].prod - flows[flow].granted_flow;
    endfunction

    // TIMERS, LOSS AND PATHS
    function void count_add(counter_e c, longint unsigned v);
      counter[c] = (counter[c] + v) & 64'hFFFF_FFFF;
    endfunction

    function bit after(int unsigned a, int unsigned b);
      return $signed(a - b) > 0;
    endfunction

    function void path_create(atr_model_flow f, int unsigned p, longint unsigned t);
      f.progress[p] = t[31:0];
      f.timeouts[p] = 0;
      f.health[p] = HealthActive;
      f.probe_seq[p] = '0;
      f.probe_sent[p] = '0;
      f.entropy[p] = f.seed + 16'(p);
      f.entropy_open[p] = 1'b0;
      f.entropy_old[p] = f.entropy[p];
      f.health_ns[p] = 0;
      f.completed_ns[p] = 0;
      f.completed_prev[p] = 0;
      f.start_lo[p] = t[31:0];
      f.start_hi[p] = t[31:0];
      f.start_valid[p] = 1'b0;
      f.credit[p] = 0;
      f.granted_hist[p].delete();
      f.granted_hist_ns[p].delete();
    endfunction

    // Path state of an accepted event, before C moves.
    function void path_event(atr_model_flow f, fb_desc_t d, int unsigned p, longint unsigned t);
      bit advances;
      advances = (d.kind == FbAck || d.kind == FbNack) && $signed(d.pos - f.completed[p]) > 0;
      if (d.kind == FbNack) count_add(CntNackBytes, 64'(d.aux));
      if (advances) begin
        f.completed_prev[p] = f.completed[p];
        f.completed_ns[p] = t;
        f.progress[p] = t[31:0];
      end
      if (advances && d.kind == FbAck) begin
        if (f.health[p] == HealthActive || f.health[p] == HealthSuspect) begin
          f.timeouts[p] = 0;
          if (f.health[p] == HealthSuspect) begin
            f.health[p] = HealthActive;
            f.health_ns[p] = t;
          end
        end
      end
      if (path_unit && d.kind == FbProbeReply &&
          (f.health[p] == HealthFailed || f.health[p] == HealthProbing)) begin
        f.health[p] = HealthActive;
        f.health_ns[p] = t;
        f.timeouts[p] = 0;
        f.eligible[p] = (p < f.npaths);
        count(CntPathRecoveries);
      end
    endfunction

    // Keeps the previous score and eligibility for the grant lane's read lag.
    function void track_publish(atr_model_flow f, longint unsigned t);
      logic [MaxPaths-1:0][ScoreWidth-1:0] sc;
      sc = path_unit ? m_scores(f.rate, f.eligible) : '0;
      if (sc != f.score || f.eligible != f.eligible_pub) begin
        f.score_prev = f.score;
        f.eligible_prev = f.eligible_pub;
        f.publish_ns = t;
      end
      f.score = sc;
      f.eligible_pub = f.eligible;
      record_view(f, t);
    endfunction

    function view_t view_of(atr_model_flow f, longint unsigned t);
      view_t v;
      v.ns = t;
      v.eligible = f.eligible;
      v.score = path_unit ? m_scores(f.rate, f.eligible) : '0;
      v.weight = f.weight;
      for (int q = 0; q < MaxPaths; q++) begin
        v.completed[q] = f.completed[q];
        v.window[q] = f.window[q];
      end
      return v;
    endfunction

    // A view is dropped once the view after it is older than four grace times, so the view in
    // force before a burst of publishes stays until the burst is old. The last two always stay.
    function void record_view(atr_model_flow f, longint unsigned t);
      f.views.push_back(view_of(f, t));
      while (f.views.size() > 2 &&
             (f.views.size() > 64 || f.views[1].ns + 64'(4 * publish_grace_ns) < t)) begin
        void'(f.views.pop_front());
      end
    endfunction

    function bit path_failed(atr_model_flow f, int unsigned p);
      return f.health[p] == HealthFailed || f.health[p] == HealthProbing;
    endfunction

    // Later of progress and the grant start, the start taken at its early or late end.
    function int unsigned timer_mark(atr_model_flow f, int unsigned p, bit late);
      int unsigned start;
      start = late ? f.start_hi[p] : f.start_lo[p];
      if (!f.start_valid[p]) return f.progress[p];
      return after(start, f.progress[p]) ? start : f.progress[p];
    endfunction

    // The timeout condition at time t32 against the earliest possible grant start.
    function bit timeout_possible(atr_model_flow f, int unsigned p, int unsigned t32);
      profile_t prof;
      prof = active[f.profile];
      if (!f.live || prof.rto_ns == 0 || p >= f.npaths || path_failed(f, p)) return 1'b0;
      if (f.granted[p] - f.completed[p] == 0) return 1'b0;
      return $signed(t32 - timer_mark(f, p, 1'b0)) > $signed(prof.rto_ns);
    endfunction

    function bit probe_possible(atr_model_flow f, int unsigned p, int unsigned t32);
      profile_t prof;
      prof = active[f.profile];
      if (!f.live || !path_unit || p >= f.npaths || !path_failed(f, p)) return 1'b0;
      return $signed(t32 - f.progress[p]) > $signed(m_probe_ns(prof));
    endfunction

    // A timeout of path p at time t. g is the granted count the op read, which may trail the
    // grant lane by a few grants.
    function void timeout_op(atr_model_flow f, int unsigned p, longint unsigned t,
                             int unsigned g);
      profile_t prof;
      prof = active[f.profile];
      count(CntTimeouts);
      count_add(CntTimeoutBytes, 64'(g - f.completed[p]));
      if (g != f.completed[p]) begin
        f.completed_prev[p] = f.completed[p];
        f.completed_ns[p] = t;
      end
      f.completed[p] = g;
      f.cwnd[p] = m_clamp(64'(prof.wnd_floor), prof);
      f.timeouts[p] = (f.timeouts[p] >= 2) ? 3 : f.timeouts[p] + 1;
      if (path_unit) begin
        if (f.health[p] == HealthActive) f.health[p] = HealthSuspect;
        if (f.timeouts[p] == 3) begin
          f.health[p] = HealthFailed;
          f.eligible[p] = 1'b0;
          f.entropy_old[p] = f.entropy[p];
          f.entropy_open[p] = 1'b1;
          f.progress[p] = t[31:0];
          count(CntPathFailures);
        end
        f.health_ns[p] = t;
      end
      f.inv[p] = m_inv(int'(f.rtt[p].srtt));
      f.rate[p] = m_path_rate(f.cwnd[p], f.inv[p], m_mtu_log2_eff(prof));
      recompute_flow(f, prof);
      set_window(f, p, m_window_bytes(f.cwnd[p], m_mtu_log2_eff(prof)), t);
      track_publish(f, t);
    endfunction

    function void probe_request_op(atr_model_flow f, int unsigned p, longint unsigned t);
      f.health[p] = HealthProbing;
      f.probe_seq[p] = f.probe_seq[p] + 1'b1;
      f.progress[p] = t[31:0];
      f.health_ns[p] = t;
    endfunction

    // The entropy a failure drew, seen in the engine's first write after it.
    function string take_entropy(atr_model_flow f, int unsigned p, bit [EntropyWidth-1:0] e);
      bit [EntropyWidth-1:0] old;
      if (!f.entropy_open[p]) return "";
      old = f.entropy_old[p];
      f.entropy_open[p] = 1'b0;
      f.entropy[p] = e;
      if (e == old) return $sformatf("path %0d kept entropy %h after its failure", p, e);
      if (e == 0 && old != 1) return $sformatf("path %0d took entropy 0 after %h", p, old);
      return "";
    endfunction

    // A timer op or probe request that the engine should have made by time t and has not.
    function string timer_overdue(longint unsigned t, longint unsigned slack_ns);
      profile_t prof;
      int unsigned t32, mark;
      t32 = t[31:0];
      foreach (flows[i]) begin
        atr_model_flow f;
        f = flows[i];
        if (!f.live) continue;
        prof = active[f.profile];
        if (prof.rto_ns == 0) continue;
        for (int p = 0; p < int'(f.npaths); p++) begin
          if (path_failed(f, p)) begin
            if (!path_unit) continue;
            mark = f.progress[p];
            if ($signed(t32 - mark) > $signed(32'(m_probe_ns(prof)) + 32'(slack_ns)))
              return $sformatf("flow %0d path %0d: no probe request %0d ns after its deadline",
                               i, p, t32 - mark - m_probe_ns(prof));
          end else if (f.granted[p] - f.completed[p] != 0) begin
            mark = timer_mark(f, p, 1'b1);
            if ($signed(t32 - mark) > $signed(prof.rto_ns + 32'(slack_ns)))
              return $sformatf("flow %0d path %0d: no timeout %0d ns after its deadline (%0d bytes inflight)",
                               i, p, t32 - mark - prof.rto_ns, f.granted[p] - f.completed[p]);
          end
        end
      end
      return "";
    endfunction

    // SWRR step over the open set o. Returns the chosen path and updates k.
    function int swrr_step(ref int signed k[8], input bit [7:0] o,
                           input logic [MaxPaths-1:0][ScoreWidth-1:0] sc,
                           input bit [MaxPaths-1:0][WeightWidth-1:0] w);
      int signed e[8];
      int signed total;
      int pick;
      total = 0;
      pick = -1;
      for (int q = 0; q < 8; q++) begin
        e[q] = (int'(w[q]) + 1) << sc[q];
        if (o[q]) begin
          k[q] = m_sat12(k[q] + e[q]);
          total += e[q];
        end
      end
      for (int q = 0; q < 8; q++) begin
        if (o[q] && (pick < 0 || k[q] > k[pick])) pick = q;
      end
      if (pick >= 0) k[pick] = m_sat12(k[pick] - total);
      return pick;
    endfunction

    function int signed m_sat12(int signed x);
      if (x > 2047) return 2047;
      if (x < -2048) return -2048;
      return x;
    endfunction

    // Views the grant lane may have decided on at t: every view published within the grace
    // time, the last one before it, and the latest. The decision reads one view of PARAM_FLOW
    // and one of each PARAM_PATH entry, so the parts may come from different views.
    function void views_at(atr_model_flow f, longint unsigned t, ref view_t vs[$]);
      int base;
      vs.delete();
      base = -1;
      foreach (f.views[i]) begin
        if (f.views[i].ns + 64'(publish_grace_ns) > t) vs.push_back(f.views[i]);
        else base = i;
      end
      if (base >= 0) vs.push_back(f.views[base]);
      if (f.views.size() == 0) vs.push_back(view_of(f, t));
      else if (!(f.views[$] inside {vs})) vs.push_back(f.views[$]);
    endfunction

    // A path is open when it is eligible and G - C < W + MTU, with G the grant lane's own
    // count. open_now is the open set of the latest view, and a path that another view sets the
    // other way is uncertain.
    function void open_sets(atr_model_flow f, ref view_t vs[$], output bit [7:0] open_now,
                            output bit [7:0] unsure);
      view_t latest;
      bit open;
      profile_t prof;
      latest = f.views.size() > 0 ? f.views[$] : vs[0];
      prof = active[f.profile];
      open_now = '0;
      unsure = '0;
      for (int q = 0; q < int'(f.npaths); q++) begin
        open_now[q] = latest.eligible[q] &&
                      f.granted[q] - latest.completed[q] < m_open_limit(latest.window[q], prof);
        foreach (vs[i]) begin
          open = vs[i].eligible[q] &&
                 f.granted[q] - vs[i].completed[q] < m_open_limit(vs[i].window[q], prof);
          if (open != open_now[q]) unsure[q] = 1'b1;
        end
      end
    endfunction

    function credit_pk_t pack_credit(int signed k[8]);
      credit_pk_t r;
      r = '0;
      for (int q = 0; q < MaxPaths; q++) r[q] = k[q][11:0];
      return r;
    endfunction

    function void unpack_credit(credit_pk_t x, ref int signed k[8]);
      for (int q = 0; q < 8; q++) k[q] = (q < MaxPaths) ? int'($signed(x[q])) : 0;
    endfunction

    // Checks the path of a data grant against smooth weighted round robin and books credits.
    // Every credit state that some view of the open set and scores leads to the engine's pick
    // is kept, so an uncertain view never commits the model to a wrong state.
    function string path_choice(atr_model_flow f, int unsigned p, longint unsigned t);
      bit [7:0] open_now, unsure, o;
      int unsure_idx[$];
      credit_pk_t hyp[$], next[$], kp;
      int signed k[8];
      int pick;
      bit [7:0] picks;
      view_t vs[$];
      logic [MaxPaths-1:0][ScoreWidth+WeightWidth-1:0] sw, sws[$];
      logic [MaxPaths-1:0][ScoreWidth-1:0] sc[$];
      bit [MaxPaths-1:0][WeightWidth-1:0] wt[$];
      string err;
      views_at(f, t, vs);
      open_sets(f, vs, open_now, unsure);
      for (int q = 0; q < 8; q++) begin
        if (unsure[q]) unsure_idx.push_back(q);
      end

      // distinct scores and weights, the latest first
      for (int i = vs.size() - 1; i >= 0; i--) begin
        for (int q = 0; q < MaxPaths; q++) sw[q] = {vs[i].score[q], vs[i].weight[q]};
        if (!(sw inside {sws})) begin
          sws.push_back(sw);
          sc.push_back(vs[i].score);
          wt.push_back(vs[i].weight);
        end
      end
      hyp = f.credit_alt;
      hyp.push_front(pack_credit(f.credit));
      if (unsure_idx.size() > 0 || sc.size() > 1 || hyp.size() > 1) choice_uncertain++;
      choice_checked++;

      picks = '0;
      foreach (hyp[h]) begin
        foreach (sc[v]) begin
          for (int m = 0; m < (1 << unsure_idx.size()); m++) begin
            o = open_now;
            foreach (unsure_idx[j]) begin
              if (m[j]) o[unsure_idx[j]] = !o[unsure_idx[j]];
            end
            if (o == '0) continue;
            unpack_credit(hyp[h], k);
            pick = swrr_step(k, o, sc[v], wt[v]);
            if (pick >= 0) picks[pick] = 1'b1;
            kp = pack_credit(k);
            if (pick == int'(p) && !(kp inside {next})) next.push_back(kp);
          end
        end
      end

      if ($countones(picks) == 1) choice_determined++;
      if (next.size() == 0) begin
        k = f.credit;
        pick = (open_now != 0) ? swrr_step(k, open_now, sc[0], wt[0]) : -1;
        err = $sformatf("path %0d chosen, SWRR gives %0d (open %b, uncertain %b, scores %h, %0d score sets, credits before %0d %0d %0d %0d %0d %0d %0d %0d, %0d other credit states)",
                        p, pick, open_now, unsure, sc[0], sc.size(), f.credit[0], f.credit[1],
                        f.credit[2], f.credit[3], f.credit[4], f.credit[5], f.credit[6],
                        f.credit[7], f.credit_alt.size());
        for (int q = 0; q < int'(f.npaths); q++) begin
          err = {err, $sformatf("; path %0d G %0d", q, f.granted[q])};
          foreach (vs[i]) begin
            err = {err, $sformatf(", at %0d ns C %0d W %0d eligible %0d", vs[i].ns,
                                  vs[i].completed[q], vs[i].window[q], vs[i].eligible[q])};
          end
        end
        follow_pick(f, open_now | unsure, p);
        f.credit_alt.delete();
        if (!swrr_strict) return "";
        choice_errors++;
        return err;
      end

      unpack_credit(next.pop_front(), f.credit);
      if (next.size() + 1 > choice_hypotheses_max) choice_hypotheses_max = next.size() + 1;
      if (next.size() >= credit_states) begin
        choice_truncated++;
        next = next[0:credit_states-2];
      end
      f.credit_alt = next;
      return "";
    endfunction

    // Books the credits of a grant whose path the model did not predict, as if the engine's
    // pick had come out of the open set o.
    function void follow_pick(atr_model_flow f, bit [7:0] o, int unsigned p);
      int signed total, e;
      o[p] = 1'b1;
      total = 0;
      for (int q = 0; q < 8; q++) begin
        e = (int'(f.weight[q]) + 1) << f.score[q];
        if (o[q]) begin
          f.credit[q] = m_sat12(f.credit[q] + e);
          total += e;
        end
      end
      f.credit[p] = m_sat12(f.credit[p] - total);
    endfunction

    // A probe grant: one per probe request, on the lowest probing path with a request not
    // yet sent.
    function string probe_grant(atr_model_flow f, grant_desc_t g, longint unsigned t);
      int unsigned p;
      p = int'(g.path);
      if (!path_unit) return "probe grant without a path unit";
      if (!f.live) return "probe grant for a flow that is not live";
      if (g.budget != 0) return $sformatf("probe grant with budget %0d", g.budget);
      if (f.health[p] != HealthProbing || f.probe_seq[p] == f.probe_sent[p])
        return $sformatf("probe grant on path %0d with health %0d, probe_seq %0d, last sent %0d",
                         p, f.health[p], f.probe_seq[p], f.probe_sent[p]);
      for (int q = 0; q < int'(p); q++) begin
        if (f.health[q] == HealthProbing && f.probe_seq[q] != f.probe_sent[q] &&
            t - f.health_ns[q] >= 64'(publish_grace_ns))
          return $sformatf("probe grant on path %0d while path %0d also waits", p, q);
      end
      if (g.entropy != f.entropy[p])
        return $sformatf("probe entropy %h, expected %h", g.entropy, f.entropy[p]);
      f.probe_sent[p] = f.probe_seq[p];
      count(CntProbeGrants);
      probe_grants++;
      return "";
    endfunction

    // A data grant must not go out while a probe request of the flow waits.
    function string probe_waiting(atr_model_flow f, longint unsigned t);
      if (!path_unit) return "";
      for (int q = 0; q < int'(f.npaths); q++) begin
        if (f.health[q] == HealthProbing && f.probe_seq[q] != f.probe_sent[q] &&
            t - f.health_ns[q] >= 64'(publish_grace_ns))
          return $sformatf("data grant while the probe request of path %0d waits", q);
      end
      return "";
    endfunction

    // Books the GRANTED start of a grant that finds its path empty.
    function void grant_start(atr_model_flow f, int unsigned p, longint unsigned t);
      bit empty_now, empty_alt;
      empty_now = f.granted[p] == f.completed[p];
      empty_alt = (t - f.completed_ns[p] < 64'(publish_grace_ns)) ?
          f.granted[p] == f.completed_prev[p] : empty_now;
      if (empty_now && empty_alt) begin
        f.start_lo[p] = t[31:0];
        f.start_hi[p] = t[31:0];
        f.start_valid[p] = 1'b1;
      end else if (empty_now || empty_alt) begin
        if (!f.start_valid[p]) f.start_lo[p] = f.progress[p];
        f.start_hi[p] = t[31:0];
        f.start_valid[p] = 1'b1;
      end
      f.granted_hist[p].push_back(f.granted[p]);
      f.granted_hist_ns[p].push_back(t);
      if (f.granted_hist[p].size() > 8) begin
        void'(f.granted_hist[p].pop_front());
        void'(f.granted_hist_ns[p].pop_front());
      end
    endfunction

    // GRANTS
    // Checks a grant seen at the port at time t and books it. Returns "" when it is legal.
    // t_offer is the time the grant was first presented, when the port held it (t if 0).
    function string grant(grant_desc_t g, longint unsigned t, longint unsigned t_offer = 0);
      string path_err;
      atr_model_flow f;
      profile_t prof;
      int unsigned p, budget, quantum, b, used, window;
      bit short_ok;
      if (!flows.exists(int'(g.flow))) return "grant for a flow never created";
      f = flows[int'(g.flow)];
      if (!f.live && !(f.destroy_pending && f.destroyed_gen == g.gen))
        return "grant for a flow that is not live";
      if (f.live && f.gen != g.gen) return $sformatf("grant gen %0d, flow gen %0d", g.gen, f.gen);
      p = int'(g.path);
      if (p >= f.npaths) return $sformatf("grant on path %0d of %0d", p, f.npaths);
      if (g.probe) return probe_grant(f, g, t);
      if (!path_unit && p != 0) return $sformatf("grant on path %0d without the path unit", p);
      if (g.entropy != f.entropy[p] &&
          !(f.entropy_open[p] || (t - f.health_ns[p] < 64'(publish_grace_ns) &&
                                  g.entropy == f.entropy_old[p])))
        return $sformatf("entropy %h, expected %h", g.entropy, f.entropy[p]);
      prof = active[f.profile];
      quantum = 32'd1 << m_quantum_log2_eff(prof);
      budget = int'(g.budget);
      b = f.prod - f.granted_flow;
      if (budget == 0 || budget > quantum || budget > b)
        return $sformatf("budget %0d, quantum %0d, backlog %0d", budget, quantum, b);
      if (budget < quantum && budget != b) begin
        short_ok = 1'b0;
        foreach (f.prod_hist[i]) begin
          if (f.prod_hist[i] - f.granted_flow == budget) short_ok = 1'b1;
        end
        if (!short_ok) return $sformatf("short budget %0d, backlog %0d", budget, b);
      end
      used = f.granted[p] - f.completed[p];
      window = f.window[p];
      if (t - f.window_ns[p] < 64'(window_grace_ns) && f.window_prev[p] > window)
        window = f.window_prev[p];
      if (used >= m_open_limit(window, prof))
        return $sformatf("grant on a closed path: outstanding %0d, window %0d", used, window);
      // A wrong path choice is reported and the grant still booked, so that the model keeps
      // following the engine's counts.
      if (path_unit) begin
        if (path_failed(f, p) && t - f.health_ns[p] >= 64'(publish_grace_ns))
          path_err = $sformatf("data grant on path %0d with health %0d", p, f.health[p]);
        if (path_err == "") path_err = probe_waiting(f, t);
        if (path_err == "") path_err = path_choice(f, p, (t_offer != 0) ? t_offer : t);
      end
      grant_start(f, p, t);
      f.granted[p] += budget;
      f.granted_flow += budget;
      count(CntGrants);
      counter[CntGrantBytesLow] = (counter[CntGrantBytesLow] + 64'(budget)) & 64'hFFFF_FFFF;
      return path_err;
    endfunction

    // REGISTERS
    // Static part of the register file. Returns the response (0 OKAY, 2 SLVERR).
    function bit [1:0] reg_write(bit [15:0] addr, bit [31:0] data, bit [3:0] strb);
      int unsigned a, p, w;
      a = 32'(addr);
      if (a % 4 != 0 || strb != 4'hF) return 2'b10;
      if (a >= 32'(RegShadowBase) && a < 32'(RegShadowBase) + 32'h400) begin
        p = (a - 32'(RegShadowBase)) / 64;
        w = (a % 64) / 4;
        if (w >= ProfileWordsMapped) return 2'b10;
        shadow[p] = m_profile_set_word(shadow[p], w, data);
        return 2'b00;
      end
      if (a >= 32'(RegClassQuantum) && a < 32'(RegClassQuantum) + 32'h20) begin
        cfg.class_quantum[(a - 32'(RegClassQuantum)) / 4] = data[19:0];
        return 2'b00;
      end
      case (addr)
        RegClockScale: cfg.clock_scale = data;
        RegMaxRtt: cfg.max_rtt_ns = data[23:0];
        RegSeqAhead: cfg.seq_ahead = data[15:0];
        RegIrqStatus: irq_status &= ~data[4:0];
        RegIrqEnable: irq_enable = data[4:0];
        RegCmdArg0: cmd_arg[0] = data & 32'h7FFF_FFFF;
        RegCmdArg1: cmd_arg[1] = data & 32'hFFFF_FF0F;
        RegCmdArg2: cmd_arg[2] = data;
        RegCmdPush: ;
        RegProfileCommit: commit(data[15:0]);
        RegCounterClear: for (int i = 0; i < NumCounters; i++) counter[i] = 0;
        default: return 2'b10;
      endcase
      return 2'b00;
    endfunction

    // Value of a register that software can predict. ok is 0 for an unmapped address.
    function bit [31:0] reg_read(bit [15:0] addr, output bit ok);
      int unsigned a, p, w;
      a = 32'(addr);
      ok = 1'b1;
      if (a % 4 != 0) begin
        ok = 1'b0;
        return 0;
      end
      if ((a >= 32'(RegShadowBase) && a < 32'(RegShadowBase) + 32'h400) ||
          (a >= 32'(RegActiveBase) && a < 32'(RegActiveBase) + 32'h400)) begin
        p = (a % 32'h400) / 64;
        w = (a % 64) / 4;
        if (w >= ProfileWordsMapped) begin
          ok = 1'b0;
          return 0;
        end
        return (a < 32'(RegActiveBase)) ? m_profile_word(shadow[p], w) :
            m_profile_word(active[p], w);
      end
      if (a >= 32'(RegClassQuantum) && a < 32'(RegClassQuantum) + 32'h20)
        return 32'(cfg.class_quantum[(a - 32'(RegClassQuantum)) / 4]);
      if (a >= 32'(RegCounterBase) && a < 32'(RegCounterBase) + 32'h80)
        return counter[(a - 32'(RegCounterBase)) / 4][31:0];
      if (a >= 32'(RegCounterBase2) && a < 32'(RegCounterBase2) + 32'h80)
        return counter[32 + (a - 32'(RegCounterBase2)) / 4][31:0];
      case (addr)
        RegId: return IdValue;
        RegVersion: return VersionValue;
        RegBuild: return build_value;
        RegClockScale: return cfg.clock_scale;
        RegMaxRtt: return 32'(cfg.max_rtt_ns);
        RegSeqAhead: return 32'(cfg.seq_ahead);
        RegIrqStatus: return 32'(irq_status);
        RegIrqEnable: return 32'(irq_enable);
        RegCmdArg0: return cmd_arg[0];
        RegCmdArg1: return cmd_arg[1];
        RegCmdArg2: return cmd_arg[2];
        RegStatus, RegCmdStatus, RegCplData, RegCplStatus: return 0;
        RegCmdPush, RegProfileCommit, RegCounterClear: return 0;
        default: begin
          ok = 1'b0;
          return 0;
        end
      endcase
    endfunction

  endclass

  `include "atr_model_spill.svh"

  `include "atr_model_ring.svh"

endpackage
