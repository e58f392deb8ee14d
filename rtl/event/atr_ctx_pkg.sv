// Row layouts and pipeline records of the event lane.
package atr_ctx_pkg;

  import atr_pkg::*;

  localparam int unsigned WbEntries = 4;  // write-buffer rows per bank and table
  localparam int unsigned TimerShare = 16;  // timer ops take one issue slot in this many
  localparam int unsigned TimerRelWidth = 31;  // time from a check to its next deadline, ns
  localparam int unsigned TimerRelMax = 1 << 30;  // longest re-arm, keeps deadlines comparable

  // FLOW_CC ROW
  // Fields above gap are modified in the first modify stage, gap and rate in the rate path.
  // The completed bytes and timer state of every path sit here, so a timer check reads one row.
  typedef struct packed {
    logic                                       live;
    logic [FlowIdWidth-1:0] flow;
    logic [GenWidth-1:0]                        gen;
    logic [ProfileWidth-1:0]                    profile;
    logic [ClassWidth-1:0]                      class_id;
    logic [3:0]                                 npaths;
    logic [MaxPaths-1:0][WeightWidth-1:0]       weight;
    logic [MaxPaths-1:0]                        eligible;
    logic                                       seq_valid;
    logic [SeqWidth-1:0]                        seq_hi;
    logic [SeqMapWidth-1:0]                     seq_map;
    logic [TokenWidth-1:0]                      tokens;
    logic [TsWidth-1:0]                         tb_stamp;
    logic [MaxPaths-1:0][PosWidth-1:0]          completed;
    logic [MaxPaths-1:0][TsWidth-1:0]           progress;
    logic [MaxPaths-1:0][TimeoutCountWidth-1:0] timeouts;
    health_e [MaxPaths-1:0]                     health;
    logic [MaxPaths-1:0][ProbeSeqWidth-1:0]     probe_seq;
    logic [GapWidth-1:0]                        gap;
    logic [MaxPaths-1:0][RateWidth-1:0]         rate;
  } flow_row_t;

  // STORED FLOW ROW
  // The banks keep the common fields and those of the build's paths only. The weights of all
  // paths are common, because PARAM_FLOW publishes the eight weights of the command.
  typedef struct packed {
    logic                                 live;
    logic [FlowIdWidth-1:0] flow;
    logic [GenWidth-1:0]                  gen;
    logic [ProfileWidth-1:0]              profile;
    logic [ClassWidth-1:0]                class_id;
    logic [3:0]                           npaths;
    logic [MaxPaths-1:0][WeightWidth-1:0] weight;
    logic                                 seq_valid;
    logic [SeqWidth-1:0]                  seq_hi;
    logic [SeqMapWidth-1:0]               seq_map;
    logic [TokenWidth-1:0]                tokens;
    logic [TsWidth-1:0]                   tb_stamp;
    logic [GapWidth-1:0]                  gap;
  } flow_common_t;

  typedef struct packed {
    logic                         eligible;
    logic [PosWidth-1:0]          completed;
    logic [TsWidth-1:0]           progress;
    logic [TimeoutCountWidth-1:0] timeouts;
    health_e                      health;
    logic [ProbeSeqWidth-1:0]     probe_seq;
    logic [RateWidth-1:0]         rate;
  } flow_path_t;

  // verilator lint_off UNUSEDSIGNAL
  function automatic flow_common_t flow_common(flow_row_t row);
    return
    '{
        live: row.live,
        flow : row.flow,
        gen: row.gen,
        profile: row.profile,
        class_id: row.class_id,
        npaths: row.npaths,
        weight: row.weight,
        seq_valid: row.seq_valid,
        seq_hi: row.seq_hi,
        seq_map: row.seq_map,
        tokens: row.tokens,
        tb_stamp: row.tb_stamp,
        gap: row.gap
    }
    ;
  endfunction

  function automatic flow_path_t flow_path(flow_row_t row, int unsigned p);
    return
    '{
        eligible: row.eligible[p],
        completed: row.completed[p],
        progress: row.progress[p],
        timeouts: row.timeouts[p],
        health: row.health[p],
        probe_seq: row.probe_seq[p],
        rate: row.rate[p]
    }
    ;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // A row with the common fields of common and no path fields.
  function automatic flow_row_t flow_from_common(flow_common_t common);
    flow_row_t result;
    result           = '0;
    result.live      = common.live;
    result.flow      = common.flow;
    result.gen       = common.gen;
    result.profile   = common.profile;
    result.class_id  = common.class_id;
    result.npaths    = common.npaths;
    result.weight    = common.weight;
    result.seq_valid = common.seq_valid;
    result.seq_hi    = common.seq_hi;
    result.seq_map   = common.seq_map;
    result.tokens    = common.tokens;
    result.tb_stamp  = common.tb_stamp;
    result.gap       = common.gap;
    return result;
  endfunction

  function automatic flow_row_t flow_put_path(flow_row_t row, int unsigned p, flow_path_t path);
    flow_row_t result;
    result              = row;
    result.eligible[p]  = path.eligible;
    result.completed[p] = path.completed;
    result.progress[p]  = path.progress;
    result.timeouts[p]  = path.timeouts;
    result.health[p]    = path.health;
    result.probe_seq[p] = path.probe_seq;
    result.rate[p]      = path.rate;
    return result;
  endfunction

  // The row with the fields of paths at or above paths cleared. The event lane keeps only the
  // build's paths, so the cleared fields are constant and their flops drop out.
  function automatic flow_row_t flow_fit(flow_row_t row, int unsigned paths);
    flow_row_t result;
    result = flow_from_common(flow_common(row));
    for (int unsigned p = 0; p < paths; p++) begin
      result = flow_put_path(result, p, flow_path(row, p));
    end
    return result;
  endfunction

  // PATH_CC ROW
  // entropy is modified in the first modify stage, rtt in the second, cwnd, inv_srtt and
  // window in the rate path.
  typedef struct packed {
    logic [EntropyWidth-1:0] entropy;
    rtt_state_t              rtt;
    logic [CwndWidth-1:0]    cwnd;
    inv_t                    inv_srtt;
    logic [PosWidth-1:0]     window;
  } path_row_t;

  typedef struct packed {
    flow_row_t flow;
    path_row_t path;
  } image_t;

  // OP RECORD
  typedef enum logic [1:0] {
    TimerNone  = 2'd0,
    TimerCheck = 2'd1,  // flow op: finds the paths that are due
    TimerPath  = 2'd2   // path op: timeout or probe request of one path
  } timer_op_e;

  typedef enum logic [1:0] {
    SpillNone    = 2'd0,
    SpillEvict   = 2'd1,  // takes the rows out and clears live
    SpillInstall = 2'd2   // writes the rows of a fetched record
  } spill_op_e;

  typedef struct packed {
    spill_op_e                    spill;
    timer_op_e                    timer;
    logic                         is_cmd;
    cmd_t                         cmd;
    logic                         last;          // last micro-op of its command or spill op
    logic [2:0]                   kind;
    logic                         ecn;
    logic                         retx;
    logic [PathWidth-1:0]         path;
    logic [FlowIdWidth-1:0] flow;
    logic [GenWidth-1:0]          gen;
    logic [SeqWidth-1:0]          seq;
    logic [15:0]                  aux;           // NACK lost bytes
    logic [PosWidth-1:0]          pos;
    logic [TsWidth-1:0]           t32;
    logic                         sample_valid;
    logic [RttWidth-1:0] sample;
    logic                         early_reject;  // stateless verdict at ingress
    reject_e                      early_cause;
    cpl_status_e                  early_status;  // BAD_ARG or BAD_PROFILE of a command
    logic [OrderWidth-1:0]        order;         // beat order of a feedback op
  } op_t;

  // FEEDBACK DECODE
  // The op of a beat taken at t32, before the stateless checks. The caller clears sample_valid
  // for a beat with a stateless reject.
  function automatic op_t fb_decode(fb_desc_t desc, logic [TsWidth-1:0] t32);
    op_t result;
    result              = '0;
    result.kind         = desc.kind;
    result.ecn          = desc.ecn;
    result.retx         = desc.retx;
    result.path         = desc.path;
    result.flow         = desc.flow;
    result.gen          = desc.gen;
    result.seq          = desc.seq;
    result.aux          = desc.aux;
    result.pos          = desc.pos;
    result.t32          = t32;
    result.sample_valid = ((desc.kind == FbAck) || (desc.kind == FbProbeReply)) && !desc.retx;
    result.sample       = RttWidth'(t32 - desc.ts_echo);
    result.early_status = CplOk;
    return result;
  endfunction

  // VERDICT OF THE MODIFY STAGES
  typedef struct packed {
    logic                accept;        // event accepted or command passed its checks
    reject_e             cause;
    cpl_status_e         status;
    logic                advanced;      // C moved forward
    logic                elig_changed;
    logic                epoch;
    logic                write_flow;
    logic                write_path;
    logic                timeout;       // a path op applied a timeout
    logic                failed;
    logic                recovered;
    logic                probe;         // a path op made a probe request
    logic [PosWidth-1:0] lost;          // bytes marked lost by the timeout
  } verdict_t;

  // RESULT OF A TIMER CHECK
  // Bit 0 is the armed bit. Bit 1 marks the result of an evict or install, which no check of
  // the timers holds a place for.
  typedef enum logic [1:0] {
    ResIdle   = 2'b00,
    ResArmed  = 2'b01,
    ResCancel = 2'b10,
    ResRearm  = 2'b11
  } timer_arm_e;

  typedef struct packed {
    timer_arm_e               armed;
    logic [MaxPaths-1:0]      due;
    logic [TimerRelWidth-1:0] rel;    // next deadline after the check's t32
  } timer_result_t;

  // PIPELINE STAGE
  typedef struct packed {
    logic       valid;
    logic       ctx;    // carries a context image
    logic [1:0] bank;   // FLOW_CC and PATH_CC bank of the slot
    op_t        op;
  } stage_t;

  // Two ops in flight on the same flow row or path row. The slot is the low slot_width bits
  // of the flow ID.
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic same_flow(stage_t a, stage_t b, int unsigned slot_width);
    logic [FlowIdWidth-1:0] mask;
    mask = FlowIdWidth'((32'd1 << slot_width) - 32'd1);
    return a.valid && a.ctx && b.valid && b.ctx && (((a.op.flow ^ b.op.flow) & mask) == '0);
  endfunction

  function automatic logic same_path(stage_t a, stage_t b, int unsigned slot_width);
    return same_flow(a, b, slot_width) && (a.op.path == b.op.path);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // An op that samples its profile from the flow row rather than from its command.
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic profile_from_row(stage_t s);
    return !s.op.is_cmd || !(s.op.cmd.op inside {CmdCreate, CmdModify});
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // TIMER STATE OF ONE PATH
  typedef struct packed {
    logic                     pending;  // the path holds the flow timer armed
    logic                     timeout;  // timed out at t32
    logic                     probe;    // failed or probing and a probe is due
    logic [TimerRelWidth-1:0] rel;      // time from t32 to the path's deadline when not due
  } path_timer_t;

  // The timeout is measured from m = max(progress, start), compared as a signed difference,
  // and its deadline is the first t32 with t32 - m > rto_ns.
  function automatic path_timer_t path_timer(
      logic live, logic path_unit, health_e health, logic [PosWidth-1:0] completed,
      logic [PosWidth-1:0] granted, logic [TsWidth-1:0] progress, logic [TsWidth-1:0] start,
      logic [TsWidth-1:0] t32, logic [TsWidth-1:0] rto_ns, logic [TsWidth-1:0] probe_ns);
    path_timer_t               result;
    logic                      quarantined;
    logic        [TsWidth-1:0] probe_interval;
    logic        [TsWidth-1:0] start_lead;
    logic        [TsWidth-1:0] progress_age;
    logic        [TsWidth-1:0] start_age;
    logic        [TsWidth-1:0] age;
    logic        [TsWidth-1:0] interval;
    logic        [TsWidth+1:0] rel;

    quarantined    = path_unit && (health inside {HealthFailed, HealthProbing});
    probe_interval = (probe_ns == '0) ? rto_ns : probe_ns;
    start_lead     = start - progress;
    progress_age   = t32 - progress;
    start_age      = t32 - start;
    age            = (!start_lead[TsWidth-1] && start_lead != '0) ? start_age : progress_age;

    result         = '0;
    if (quarantined) begin
      result.pending = live;
      age            = progress_age;
      interval       = probe_interval;
    end else begin
      result.pending = live && (rto_ns != '0) && (granted != completed);
      interval       = rto_ns;
    end
    rel = (TsWidth + 2)'(interval) + (TsWidth + 2)'(1) - {{2{age[TsWidth-1]}}, age};
    if (result.pending && !age[TsWidth-1] && age > interval) begin
      result.timeout = !quarantined;
      result.probe   = quarantined;
      result.rel     = TimerRelWidth'(TimerRelMax);
    end else if (!result.pending || rel > (TsWidth + 2)'(TimerRelMax)) begin
      result.rel = TimerRelWidth'(TimerRelMax);
    end else begin
      result.rel = TimerRelWidth'(rel);
    end
    return result;
  endfunction

  // FIELD GROUPS
  // A publish refreshes the rows of younger ops except the fields they have already set, and
  // an op takes the fields of its own stage from the youngest older op on the row.
  // verilator lint_off UNUSEDSIGNAL
  function automatic flow_row_t flow_late(flow_row_t row, flow_row_t source);
    flow_row_t result;
    result      = row;
    result.gap  = source.gap;
    result.rate = source.rate;
    return result;
  endfunction

  function automatic path_row_t path_late(path_row_t row, path_row_t source);
    path_row_t result;
    result          = row;
    result.cwnd     = source.cwnd;
    result.inv_srtt = source.inv_srtt;
    result.window   = source.window;
    return result;
  endfunction

  function automatic path_row_t path_rtt_late(path_row_t row, path_row_t source);
    path_row_t result;
    result     = path_late(row, source);
    result.rtt = source.rtt;
    return result;
  endfunction

  function automatic flow_row_t flow_early(flow_row_t row, flow_row_t source);
    flow_row_t result;
    result      = source;
    result.gap  = row.gap;
    result.rate = row.rate;
    return result;
  endfunction

  // The fields of path p from source, the rest from row.
  function automatic flow_row_t flow_path_from(flow_row_t row, flow_row_t source, int unsigned p);
    return flow_put_path(row, p, flow_path(source, p));
  endfunction

  function automatic path_row_t path_early(path_row_t row, path_row_t source);
    path_row_t result;
    result         = row;
    result.entropy = source.entropy;
    return result;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

endpackage
