// Shared types, formats and constants of the Atria-CC engine.
package atr_pkg;

  // FIELD WIDTHS
  localparam int unsigned FlowIdWidth = 16;
  localparam int unsigned GenWidth = 8;
  localparam int unsigned PathWidth = 3;
  localparam int unsigned MaxPaths = 8;
  localparam int unsigned SeqWidth = 16;
  localparam int unsigned OrderWidth = 24;  // feedback beat order, modulo 2^24
  localparam int unsigned TimeWidth = 64;
  localparam int unsigned TsWidth = 32;
  localparam int unsigned PosWidth = 32;  // byte positions, counts modulo 2^32
  localparam int unsigned CwndWidth = 24;  // UQ16.8 packets
  localparam int unsigned RttWidth = 24;  // ns
  localparam int unsigned SrttWidth = 28;  // UQ24.4 ns
  localparam int unsigned AlphaWidth = 16;  // UQ0.16
  localparam int unsigned RateWidth = 32;  // UQ8.24 bytes per ns
  localparam int unsigned GapWidth = 32;  // UQ8.24 cycles per byte
  localparam int unsigned FracWidth = 24;
  localparam int unsigned CycleWidth = 32;  // wheel and virtual time, modulo 2^32
  localparam int unsigned VtimeWidth = CycleWidth + FracWidth;
  localparam int unsigned BudgetWidth = 20;
  localparam int unsigned EntropyWidth = 16;
  localparam int unsigned WeightWidth = 4;
  localparam int unsigned InvMantWidth = 16;  // reciprocal mantissa used by the rate path
  localparam int unsigned InvExpWidth = 6;
  localparam int unsigned NumProfiles = 16;
  localparam int unsigned ProfileWidth = 4;
  localparam int unsigned NumClasses = 8;
  localparam int unsigned ClassWidth = 3;
  localparam int unsigned TagWidth = 8;
  localparam int unsigned QuantumWidth = 20;
  localparam int unsigned TokenWidth = 8;
  localparam int unsigned SeqMapWidth = 32;
  localparam int unsigned AxilAddrWidth = 16;
  localparam int unsigned AxilDataWidth = 32;
  localparam int unsigned AxiAddrWidth = 64;
  localparam int unsigned AxiDataWidth = 256;
  localparam int unsigned AxiIdWidth = 4;
  localparam int unsigned ScoreWidth = 2;  // path score, effective weight (w + 1) << score
  localparam int unsigned ProbeSeqWidth = 2;
  localparam int unsigned TimeoutCountWidth = 2;

  // DEFAULT BUILD SIZES
  localparam int unsigned DefaultFlows = 4096;
  localparam int unsigned DefaultFineSlots = 1024;
  localparam int unsigned DefaultCoarseSlots = 1024;
  localparam int unsigned SlotCycles = 8;
  localparam int unsigned NumBanks = 4;

  // RESET VALUES OF GLOBAL REGISTERS
  localparam logic [31:0] ClockScaleReset = 32'h0062_4DD3;  // 0.384 cycles per ns
  localparam logic [RttWidth-1:0] MaxRttReset = 24'd1_000_000;
  localparam logic [SeqWidth-1:0] SeqAheadReset = 16'd1024;
  localparam logic [QuantumWidth-1:0] ClassQuantumReset = 20'd65536;

  // FEEDBACK DESCRIPTOR (128 bits)
  typedef enum logic [2:0] {
    FbReserved = 3'd0,
    FbAck = 3'd1,
    FbNack = 3'd2,
    FbCnp = 3'd3,
    FbProbeReply = 3'd4
  } fb_kind_e;

  typedef struct packed {
    logic [TsWidth-1:0]           ts_echo;  // [127:96] echoed send time, ns
    logic [PosWidth-1:0]          pos;      // [95:64] path byte position acknowledged or lost
    logic [SeqWidth-1:0]          seq;      // [63:48] per-flow event sequence
    logic [15:0]                  aux;      // [47:32] lost bytes of a NACK
    logic [GenWidth-1:0]          gen;      // [31:24]
    logic [FlowIdWidth-1:0] flow;           // [23:8]
    logic [PathWidth-1:0]         path;     // [7:5]
    logic                         ecn;      // [4]
    logic                         retx;     // [3]
    logic [2:0]                   kind;     // [2:0] fb_kind_e, other codes malformed
  } fb_desc_t;

  // DOORBELL DESCRIPTOR (64 bits)
  typedef struct packed {
    logic [7:0]                   reserved;  // [63:56] ignored
    logic [GenWidth-1:0]          gen;       // [55:48]
    logic [FlowIdWidth-1:0] flow;            // [47:32]
    logic [PosWidth-1:0]          count;     // [31:0] absolute producer byte count
  } db_desc_t;

  // A producer count is ahead of another when their difference modulo 2^32 is positive as a
  // signed number, so a late or duplicated doorbell cannot move a count back.
  function automatic logic count_ahead(logic [PosWidth-1:0] later, logic [PosWidth-1:0] earlier);
    logic [PosWidth-1:0] step;
    step = later - earlier;
    return !step[PosWidth-1] && step != '0;
  endfunction

  // GRANT DESCRIPTOR (64 bits)
  typedef struct packed {
    logic [BudgetWidth-1:0]       budget;   // [63:44] bytes, 0 for a probe
    logic [EntropyWidth-1:0]      entropy;  // [43:28]
    logic                         probe;    // [27]
    logic [PathWidth-1:0]         path;     // [26:24]
    logic [GenWidth-1:0]          gen;      // [23:16]
    logic [FlowIdWidth-1:0] flow;           // [15:0]
  } grant_desc_t;

  // REJECT CAUSES, IN PRIORITY ORDER
  typedef enum logic [3:0] {
    RejFlowRange = 4'd0,
    RejKind = 4'd1,
    RejPath = 4'd2,
    RejTsFuture = 4'd3,
    RejTsStale = 4'd4,
    RejNoFlow = 4'd5,
    RejGen = 4'd6,
    RejSeqWindow = 4'd7,
    RejDuplicate = 4'd8,
    RejBytes = 4'd9,
    RejRate = 4'd10,
    RejSpillFailed = 4'd11
  } reject_e;
  localparam int unsigned NumRejectCauses = 12;

  // COUNTERS
  typedef enum logic [5:0] {
    CntRejectBase = 6'd0,  // 0..15 event rejects by reject_e
    CntEvents = 6'd16,
    CntDoorbells = 6'd17,
    CntDoorbellGen = 6'd18,
    CntDoorbellRange = 6'd19,
    CntDoorbellStale = 6'd20,
    CntGrants = 6'd21,
    CntProbeGrants = 6'd22,
    CntReplays = 6'd23,
    CntReschedRefused = 6'd24,
    CntCommands = 6'd25,
    CntGrantBytesLow = 6'd26,  // granted bytes, wraps
    CntEpochs = 6'd27,
    CntTimeouts = 6'd28,
    CntPathFailures = 6'd29,
    CntNackBytes = 6'd30,  // bytes reported lost by NACKs, wraps
    CntPathRecoveries = 6'd31,
    CntTimerChecks = 6'd32,  // second bank from here
    CntTimeoutBytes = 6'd33,  // bytes marked lost by timeouts, wraps
    CntRingRecords = 6'd34,
    CntRingOverflow = 6'd35,
    CntRingFlagged = 6'd36,
    CntRingErrors = 6'd37,
    CntRingIrqs = 6'd38,
    CntTraceDropped = 6'd39,
    CntSpillBase = 6'd40  // 40 to 47
  } counter_e;
  localparam int unsigned NumCounters = 64;

  // PROFILES
  typedef struct packed {
    logic                  valid;
    logic [3:0]            mtu_log2;       // 8..13
    logic [4:0]            quantum_log2;   // 8..16
    logic [2:0]            srtt_shift;     // 1..7
    logic [2:0]            clamp_shift;    // 0..7
    logic [3:0]            alpha_shift;    // 1..15
    logic [15:0]           ai;             // 1/256 packet per epoch
    logic [7:0]            beta;           // UQ0.8
    logic [RttWidth-1:0]   target_ns;
    logic [CwndWidth-1:0]  wnd_init;
    logic [CwndWidth-1:0]  wnd_floor;
    logic [CwndWidth-1:0]  wnd_ceil;
    logic [RttWidth-1:0]   init_rtt_ns;
    logic [RateWidth-1:0]  rate_min;
    logic [RateWidth-1:0]  rate_max;
    logic [31:0]           min_window_ns;
    logic [23:0]           burst_cycles;
    logic [TokenWidth-1:0] tb_depth;       // 0 disables the event-rate limit
    logic [4:0]            tb_shift;       // one token per 2^tb_shift ns
    logic [31:0]           rto_ns;         // 0 disables timeouts
    logic [31:0]           probe_ns;       // 0 means rto_ns
  } profile_t;

  // Both lanes take the packet size clamped to 8..13.
  localparam int unsigned MtuLog2Min = 8;
  localparam int unsigned MtuLog2Max = 13;

  function automatic logic [3:0] mtu_log2_eff(logic [3:0] raw);
    if (raw < 4'(MtuLog2Min)) begin
      return 4'(MtuLog2Min);
    end else if (raw > 4'(MtuLog2Max)) begin
      return 4'(MtuLog2Max);
    end
    return raw;
  endfunction

  // GLOBAL CONFIGURATION
  typedef struct packed {
    logic [31:0]                             clock_scale;    // UQ8.24 cycles per ns
    logic [RttWidth-1:0]                     max_rtt_ns;
    logic [SeqWidth-1:0]                     seq_ahead;
    logic [NumClasses-1:0][QuantumWidth-1:0] class_quantum;
  } config_t;

  // COMMANDS
  typedef enum logic [1:0] {
    CmdNone = 2'd0,
    CmdCreate = 2'd1,
    CmdModify = 2'd2,
    CmdDestroy = 2'd3
  } cmd_op_e;

  typedef enum logic [2:0] {
    CplOk = 3'd0,
    CplExists = 3'd1,
    CplNoFlow = 3'd2,
    CplBadProfile = 3'd3,
    CplBadArg = 3'd4
  } cpl_status_e;

  typedef struct packed {
    cmd_op_e                              op;
    logic [FlowIdWidth-1:0] flow;
    logic [GenWidth-1:0]                  gen;
    logic [ProfileWidth-1:0]              profile;
    logic [ClassWidth-1:0]                class_id;
    logic [3:0]                           npaths;    // 1..MaxPaths
    logic [TagWidth-1:0]                  tag;
    logic [EntropyWidth-1:0]              entropy;
    logic [MaxPaths-1:0][WeightWidth-1:0] weight;
  } cmd_t;

  // a command with the verdict of the lanes it has passed
  typedef struct packed {
    cmd_t        cmd;
    cpl_status_e status;
  } cmd_pass_t;

  typedef struct packed {
    cpl_status_e                  status;
    cmd_op_e                      op;
    logic [TagWidth-1:0]          tag;
    logic [FlowIdWidth-1:0] flow;
  } cpl_t;

  // BAD_ARG of a command, for the spill unit's check and the event lane's
  function automatic logic cmd_is_bad_arg(cmd_op_e op, logic [FlowIdWidth-1:0] flow,
                                          logic [3:0] npaths, int unsigned flow_space_log2,
                                          int unsigned paths);
    return (op == CmdNone) || ((32'(flow) >> flow_space_log2) != 32'd0) ||
        ((op == CmdCreate) && ((npaths == '0) || (32'(npaths) > paths)));
  endfunction

  // PUBLISHED TABLES (event lane writes, grant lane reads)
  typedef struct packed {
    logic [GapWidth-1:0]                  gap;       // cycles per byte
    logic [MaxPaths-1:0]                  eligible;
    logic [MaxPaths-1:0][WeightWidth-1:0] weight;
    logic [MaxPaths-1:0][ScoreWidth-1:0]  score;     // path unit, 0 without it
  } param_flow_t;

  typedef struct packed {
    logic [PosWidth-1:0]      completed;  // C
    logic [PosWidth-1:0]      window;     // bytes
    logic [EntropyWidth-1:0]  entropy;
    logic                     probing;    // path unit: a probe may be requested
    logic [ProbeSeqWidth-1:0] probe_seq;  // probe requests, modulo 4
  } param_path_t;

  // grant lane writes, event lane reads
  typedef struct packed {
    logic [PosWidth-1:0] granted;   // G
    logic [TsWidth-1:0]  start_ns;  // time of the last grant that found the path empty
  } granted_t;

  // RUN STATE OF A FLOW SLOT IN THE GRANT LANE
  typedef enum logic [1:0] {
    RunIdle = 2'd0,
    RunScheduled = 2'd1,
    RunPipeline = 2'd2,
    RunBlocked = 2'd3
  } run_state_e;

  // PATH HEALTH (path unit)
  typedef enum logic [1:0] {
    HealthActive  = 2'd0,
    HealthSuspect = 2'd1,
    HealthFailed  = 2'd2,
    HealthProbing = 2'd3
  } health_e;

  localparam int unsigned TimerSlack = 8192;  // cycles a timer check may follow its deadline

  // NOTIFICATIONS TO THE EVENT RING
  typedef enum logic [7:0] {
    RecNone = 8'd0,
    RecPathFailed = 8'd1,
    RecPathRecovered = 8'd2,
    RecFlowFailed = 8'd3,
    RecHostError = 8'd4,
    RecTrace = 8'd5
  } record_e;

  typedef struct packed {
    record_e                      kind;
    logic [FlowIdWidth-1:0] flow;
    logic [GenWidth-1:0]          gen;
    logic [PathWidth-1:0]         path;
    logic [31:0]                  word4;
    logic [31:0]                  word5;
    logic [31:0]                  word6;
    logic [31:0]                  word7;
  } note_t;

  // TELEMETRY TAP (event lane to atr_tel): one accepted event and its state after it
  typedef struct packed {
    logic [FlowIdWidth-1:0] flow;
    logic [GenWidth-1:0]          gen;
    logic [PathWidth-1:0]         path;
    logic                         rtt_valid;  // the event took an RTT sample
    logic [RttWidth-1:0]          rtt;        // the sample, ns
    logic [AlphaWidth-1:0]        alpha;
    logic [PosWidth-1:0]          pos;
    logic [SrttWidth-1:0]         srtt;
    logic [CwndWidth-1:0]         cwnd;
    logic [RateWidth-1:0]         rate;       // flow rate
    logic [OrderWidth-1:0]        order;      // beat order, valid for every event
  } tel_tap_t;

  // EVENT-LANE OPS
  typedef enum logic [2:0] {
    OpFeedback = 3'd0,
    OpCommand = 3'd1,
    OpTimer = 3'd2,
    OpReplay = 3'd3,
    OpInstall = 3'd4,
    OpEvict = 3'd5
  } op_source_e;

  // PATH FILTER STATE (atr_rtt, modify stage)
  typedef struct packed {
    logic [SrttWidth-1:0]  srtt;
    logic [RttWidth-1:0]   rtt_min;
    logic [TsWidth-1:0]    min_stamp;
    logic [AlphaWidth-1:0] alpha;
    logic                  ecn_seen;
    logic [TsWidth-1:0]    epoch_start;
  } rtt_state_t;

  // RATE PATH INTERFACE (atr_ctx modify stage to atr_ccu)
  localparam int unsigned CcuLatency = 12;  // atr_ccu input to output, cycles
  typedef enum logic [2:0] {
    CcuNone = 3'd0,  // bubble, writes nothing; the event lane never presents it
    CcuUpdate = 3'd1,  // feedback without epoch
    CcuEpoch = 3'd2,  // feedback with an epoch update
    CcuCreate = 3'd3,
    CcuModify = 3'd4,
    CcuDestroy = 3'd5
  } ccu_kind_e;

  typedef struct packed {
    logic [InvMantWidth-1:0] mant;  // UQ0.16 of 1/x normalized to [0.5, 1)
    logic [InvExpWidth-1:0]  exp;   // 1/x = mant * 2^-16 * 2^-exp
  } inv_t;

  typedef struct packed {
    ccu_kind_e                          kind;
    logic [FlowIdWidth-1:0] flow;                     // slot index in the low bits
    logic [PathWidth-1:0]               path;
    logic [3:0]                         npaths;
    logic [SrttWidth-1:0]               srtt;         // after this op
    logic [RttWidth-1:0]                rtt_min;      // after this op
    logic [AlphaWidth-1:0]              alpha;        // after this op
    logic                               ecn_seen;     // marks since the last epoch
    logic [CwndWidth-1:0]               cwnd;         // merged value from the read stage
    inv_t                               inv_srtt;     // merged value from the read stage
    logic [MaxPaths-1:0][RateWidth-1:0] rate;         // merged per-path rates of the flow row
    logic [MaxPaths-1:0]                eligible;
    profile_t                           profile;
    logic [31:0]                        clock_scale;
  } ccu_in_t;

  typedef struct packed {
    logic [CwndWidth-1:0]               cwnd;
    inv_t                               inv_srtt;
    logic [MaxPaths-1:0][RateWidth-1:0] rate;
    logic [RateWidth-1:0]               flow_rate;  // clamped sum
    logic [GapWidth-1:0]                gap;
    logic [PosWidth-1:0]                window;     // bytes
  } ccu_out_t;

  // REGISTER MAP (byte addresses)
  localparam logic [AxilAddrWidth-1:0] RegId = 16'h0000;
  localparam logic [AxilAddrWidth-1:0] RegVersion = 16'h0004;
  localparam logic [AxilAddrWidth-1:0] RegBuild = 16'h0008;
  localparam logic [AxilAddrWidth-1:0] RegStatus = 16'h0010;
  localparam logic [AxilAddrWidth-1:0] RegClockScale = 16'h0020;
  localparam logic [AxilAddrWidth-1:0] RegMaxRtt = 16'h0024;
  localparam logic [AxilAddrWidth-1:0] RegSeqAhead = 16'h0028;
  localparam logic [AxilAddrWidth-1:0] RegClassQuantum = 16'h0040;  // 8 words
  localparam logic [AxilAddrWidth-1:0] RegIrqStatus = 16'h0080;
  localparam logic [AxilAddrWidth-1:0] RegIrqEnable = 16'h0084;
  localparam logic [AxilAddrWidth-1:0] RegCmdArg0 = 16'h0100;
  localparam logic [AxilAddrWidth-1:0] RegCmdArg1 = 16'h0104;
  localparam logic [AxilAddrWidth-1:0] RegCmdArg2 = 16'h0108;
  localparam logic [AxilAddrWidth-1:0] RegCmdPush = 16'h010C;
  localparam logic [AxilAddrWidth-1:0] RegCmdStatus = 16'h0110;
  localparam logic [AxilAddrWidth-1:0] RegCplData = 16'h0120;
  localparam logic [AxilAddrWidth-1:0] RegCplStatus = 16'h0124;
  localparam logic [AxilAddrWidth-1:0] RegProfileCommit = 16'h0200;
  localparam logic [AxilAddrWidth-1:0] RegCounterBase = 16'h0400;  // 32 words
  localparam logic [AxilAddrWidth-1:0] RegCounterClear = 16'h0480;
  localparam logic [AxilAddrWidth-1:0] RegCounterBase2 = 16'h0500;  // counters 32 to 63
  localparam logic [AxilAddrWidth-1:0] RegShadowBase = 16'h1000;  // 16 profiles of 64 bytes
  localparam logic [AxilAddrWidth-1:0] RegActiveBase = 16'h2000;
  localparam int unsigned ProfileWords = 14;  // word offsets 0x00..0x34 are mapped

  // optional units
  localparam logic [AxilAddrWidth-1:0] RegRingBaseLo = 16'h0340;
  localparam logic [AxilAddrWidth-1:0] RegRingBaseHi = 16'h0344;
  localparam logic [AxilAddrWidth-1:0] RegRingSize = 16'h0348;
  localparam logic [AxilAddrWidth-1:0] RegRingCtrl = 16'h034C;
  localparam logic [AxilAddrWidth-1:0] RegRingProd = 16'h0350;
  localparam logic [AxilAddrWidth-1:0] RegRingCons = 16'h0354;
  localparam logic [AxilAddrWidth-1:0] RegRingIndexLo = 16'h0358;
  localparam logic [AxilAddrWidth-1:0] RegRingIndexHi = 16'h035C;
  localparam logic [AxilAddrWidth-1:0] RegCoalCount = 16'h0360;
  localparam logic [AxilAddrWidth-1:0] RegCoalTime = 16'h0364;
  localparam logic [AxilAddrWidth-1:0] RegCoalMin = 16'h0368;
  localparam logic [AxilAddrWidth-1:0] RegRingStatus = 16'h036C;
  localparam logic [AxilAddrWidth-1:0] RegTelMatch = 16'h03C0;
  localparam logic [AxilAddrWidth-1:0] RegTelMask = 16'h03C4;
  localparam logic [AxilAddrWidth-1:0] RegTelSample = 16'h03C8;
  localparam logic [AxilAddrWidth-1:0] RegTelHistSel = 16'h03CC;
  localparam logic [AxilAddrWidth-1:0] RegTelHistData = 16'h03D0;
  localparam logic [AxilAddrWidth-1:0] RegTelClear = 16'h03D4;
  localparam logic [31:0] IdValue = 32'h4154_5243;  // "ATRC"
  localparam logic [31:0] VersionValue = 32'h0001_0000;

  // interrupt status bits
  localparam int unsigned IrqCompletion = 0;
  localparam int unsigned IrqCmdOverflow = 1;
  localparam int unsigned IrqRing = 2;
  localparam int unsigned IrqRingError = 3;
  localparam int unsigned IrqHostError = 4;

endpackage
