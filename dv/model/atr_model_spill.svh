// Spill part of the reference model: ID states, residency, host errors and commands.

  // SPILL REGISTERS AND COUNTERS
  localparam logic [AxilAddrWidth-1:0] RegSpillBaseLo = 16'h0380;
  localparam logic [AxilAddrWidth-1:0] RegSpillBaseHi = 16'h0384;
  localparam logic [AxilAddrWidth-1:0] RegSpillRetry = 16'h0388;
  localparam logic [AxilAddrWidth-1:0] RegSpillStatus = 16'h038C;
  localparam logic [AxilAddrWidth-1:0] RegSpillRecorded = 16'h0390;
  localparam logic [AxilAddrWidth-1:0] RegSpillError = 16'h0394;
  localparam logic [31:0] SpillRetryReset = 32'd3;

  localparam int unsigned CntMissFetches = 40;
  localparam int unsigned CntScanFetches = 41;
  localparam int unsigned CntWriteBacks = 42;
  localparam int unsigned CntHostErrors = 43;
  localparam int unsigned CntFlowsFailed = 44;
  localparam int unsigned CntParkedDropped = 45;
  localparam int unsigned CntFbHeld = 46;
  localparam int unsigned CntDbHeld = 47;

  localparam int unsigned SlotBits = 12;
  localparam int unsigned NumSlots = 1 << SlotBits;
  localparam int unsigned SpillRecordBytes = 512;
  localparam int unsigned RecordBeats = 16;
  localparam int unsigned RecordFlowFailed = 3;
  localparam int unsigned RecordHostError = 4;

  // The bound of "Fetch-back" holds while at most this many flows are recorded and the host
  // answers every read and write-back within FetchBackReadCycles. The checks use 2R + P(1,024)
  // with every job, its waits on the lanes included, within JobCycles, which is tighter than
  // the bound stated.
  localparam int unsigned FetchBackCycles = 149248;
  localparam int unsigned FetchBackFlows = 1024;
  localparam int unsigned FetchBackReadCycles = 448;
  localparam int unsigned FetchBackMax = 8;  // fetch entries the scanner may hold

  // Residency and the bounds of "Misses and parking" and "Commands with spill", in the same
  // tighter form
  localparam int unsigned ResidencyCycles = 4096;
  localparam int unsigned MissCycles = 56864;  // miss beat to its install
  localparam int unsigned CommandCycles = 34656;  // off-chip modify or destroy to completion
  localparam int unsigned JobCycles = 64;
  localparam int unsigned RingCycles = 256;  // W, rows to the last write beat

  // Scanner pass over m recorded flows with nothing competing, the lanes' part inside JobCycles
  function automatic int unsigned scan_pass(int unsigned m);
    return (2 * JobCycles + 8) * m + 2 * JobCycles + RingCycles + 2 * FetchBackReadCycles + 512;
  endfunction

  typedef enum logic [1:0] {
    IdAbsent = 2'd0,
    IdLive   = 2'd1,
    IdFailed = 2'd2
  } id_state_e;

  // Record header, the first 16 bytes of a record
  typedef struct packed {
    logic [31:0] write_backs;
    logic [31:0] granted;
    logic [31:0] producer;
    logic [7:0]  flags;
    logic [7:0]  gen;
    logic [15:0] flow;
  } record_header_t;

  function automatic record_header_t header_of(logic [255:0] beat0);
    return record_header_t'(beat0[127:0]);
  endfunction

  function automatic int unsigned slot_of(int unsigned id);
    return id % NumSlots;
  endfunction

  // PER-ID STATE
  class atr_spill_id;
    id_state_e state = IdAbsent;
    bit [7:0] gen;
    bit on_chip;
    bit written;  // written back since the create
    int unsigned write_backs;  // completed write-backs since the create
    int unsigned wb_open;  // write-backs without their final response
    int unsigned parked_counts[$];  // counter indices booked by events parked while off chip
    bit fetching;  // a read of its record is outstanding or data is on its way to install
    longint unsigned evict_cycle;
    bit has_work_at_evict;
  endclass

  class atr_spill_model;
    atr_model law;
    atr_spill_id ids[int unsigned];
    int resident[NumSlots];  // ID on chip in each slot, -1 for none
    int unsigned retry_limit;
    longint unsigned base;
    longint unsigned counter[int unsigned];  // spill counters 40 to 45 with a model value
    bit [31:0] spill_error;
    int unsigned failed_flows[$];
    string errors[$];  // rule violations seen by the residency checks

    function new(atr_model law);
      this.law = law;
      reset();
    endfunction

    // A reset drops every fetch, write-back, parked event and held doorbell, and every ID is
    // absent afterwards.
    function void reset();
      ids.delete();
      foreach (resident[s]) resident[s] = -1;
      retry_limit = SpillRetryReset;
      base = 0;
      for (int i = 40; i < 46; i++) counter[i] = 0;
      spill_error = '0;
      failed_flows.delete();
      errors.delete();
    endfunction

    function atr_spill_id get(int unsigned id);
      if (!ids.exists(id)) ids[id] = new();
      return ids[id];
    endfunction

    function id_state_e state_of(int unsigned id);
      return ids.exists(id) ? ids[id].state : IdAbsent;
    endfunction

    function longint unsigned record_addr(int unsigned id);
      return base + 64'(SpillRecordBytes) * 64'(id);
    endfunction

    function void count(int unsigned i, longint unsigned n = 1);
      counter[i] = (counter[i] + n > 64'hFFFF_FFFF) ? 64'hFFFF_FFFF : counter[i] + n;
    endfunction

    function void error(string what);
      errors.push_back(what);
    endfunction

    // Work that makes an evicted flow recorded for fetch-back
    function bit has_work(int unsigned id);
      atr_model_flow f;
      if (!law.flows.exists(id)) return 1'b0;
      f = law.flows[id];
      if (!f.live) return 1'b0;
      if (f.prod != f.granted_flow) return 1'b1;
      for (int p = 0; p < 8; p++) begin
        if (f.granted[p] != f.completed[p]) return 1'b1;
        if (f.health[p] == HealthProbing) return 1'b1;
      end
      return 1'b0;
    endfunction

    // EVENTS
    // The stateless checks come first, then a failed ID takes cause 11 where an absent one takes
    // cause 5. Residency never changes a verdict.
    function fb_result_t feedback(fb_desc_t d, longint unsigned t);
      fb_result_t r;
      int unsigned s;
      bit sample_valid;
      if (state_of(int'(d.flow)) != IdFailed) begin
        r = law.feedback(d, t);
        if (misses(int'(d.flow))) begin
          atr_spill_id e;
          e = get(int'(d.flow));
          e.parked_counts.push_back(r.accepted ? 32'(CntEvents) : 32'(r.cause));
          if (r.accepted && r.epoch) e.parked_counts.push_back(32'(CntEpochs));
        end
        return r;
      end
      r = '0;
      r.flow = d.flow;
      r.path = d.path;
      sample_valid = (d.kind == FbAck || d.kind == FbProbeReply) && !d.retx;
      s = t[31:0] - d.ts_echo;
      if (32'(d.flow) >= (32'd1 << law.flow_space_log2)) r.cause = RejFlowRange;
      else if (d.kind == 3'd0 || d.kind > 3'd4) r.cause = RejKind;
      else if (32'(d.path) >= law.paths) r.cause = RejPath;
      else if (sample_valid && $signed(s) < 0) r.cause = RejTsFuture;
      else if (sample_valid && s > 32'(law.cfg.max_rtt_ns)) r.cause = RejTsStale;
      else r.cause = RejSpillFailed;
      law.count_index(32'(r.cause));
      return r;
    endfunction

    // Whether an event for this ID must start or join a fetch
    function bit misses(int unsigned id);
      return state_of(id) == IdLive && !get(id).on_chip;
    endfunction

    // DOORBELLS
    // A failed ID counts with the generation rejects.
    function int unsigned doorbell(db_desc_t d);
      if (32'(d.flow) < (32'd1 << law.flow_space_log2) && state_of(int'(d.flow)) == IdFailed) begin
        law.count(CntDoorbellGen);
        return 32'(CntDoorbellGen);
      end
      return law.doorbell(d);
    endfunction

    // COMMANDS
    // Create of a live or failed ID is EXISTS. A destroy of a failed ID is OK whatever its
    // generation, and a modify of it is NO_FLOW. A modify or destroy of a live ID off chip is
    // carried out after its fetch, so its outcome is that of the same command on chip.
    function cmd_result_t command(cmd_t c, longint unsigned t_lo, longint unsigned t_hi);
      cmd_result_t r;
      atr_spill_id e;
      int unsigned id;
      id = int'(c.flow);
      if (32'(id) < (32'd1 << law.flow_space_log2) && state_of(id) == IdFailed &&
          c.op != CmdNone) begin
        e = get(id);
        r = '0;
        r.cpl.op = c.op;
        r.cpl.tag = c.tag;
        r.cpl.flow = c.flow;
        if (c.op == CmdCreate && (c.npaths < 1 || 32'(c.npaths) > law.paths)) begin
          r.cpl.status = CplBadArg;
        end else if (c.op != CmdDestroy && !law.active[c.profile].valid) begin
          r.cpl.status = CplBadProfile;
        end else if (c.op == CmdCreate) begin
          r.cpl.status = CplExists;
        end else if (c.op == CmdModify) begin
          r.cpl.status = CplNoFlow;
        end else begin
          r.cpl.status = CplOk;
          e.state = IdAbsent;
          e.on_chip = 1'b0;
          e.written = 1'b0;
        end
        law.count(CntCommands);
        law.irq_status[IrqCompletion] = 1'b1;
        return r;
      end

      r = law.command(c, t_lo, t_hi);
      if (r.cpl.status != CplOk) return r;
      e = get(id);
      case (c.op)
        CmdCreate: begin
          e.state = IdLive;
          e.gen = c.gen;
          e.written = 1'b0;
          e.write_backs = 0;
          e.parked_counts.delete();
          e.fetching = 1'b0;
        end
        CmdDestroy: begin
          e.state = IdAbsent;
          e.parked_counts.delete();
        end
        default: ;
      endcase
      return r;
    endfunction

    // RESIDENCY AT THE HOST PORT
    // A create installs the new flow in its slot once the occupant is evicted.
    function void created_on_chip(int unsigned id);
      atr_spill_id e;
      e = get(id);
      e.on_chip = 1'b1;
      resident[slot_of(id)] = int'(id);
    endfunction

    // A write-back burst's address, with the header of its first beat. A retry repeats the
    // record, so only the first try of a record is booked.
    function void write_back_issued(int unsigned id, record_header_t h, bit retry,
                                    longint unsigned cycle);
      atr_spill_id e;
      atr_model_flow f;
      e = get(id);
      if (retry) return;
      if (e.state != IdLive) begin
        // a destroyed flow may still be written back when its evict was placed before the destroy
        if (e.state == IdFailed) error($sformatf("write-back of failed ID %0d", id));
      end
      if (!e.on_chip && e.state == IdLive) error($sformatf("write-back of ID %0d, not on chip", id));
      if (resident[slot_of(id)] == int'(id)) resident[slot_of(id)] = -1;
      e.on_chip = 1'b0;
      e.wb_open++;
      e.evict_cycle = cycle;
      e.has_work_at_evict = has_work(id);
      count(CntWriteBacks);

      // the header against the model
      if (h.flow != 16'(id)) error($sformatf("record of ID %0d names flow %0d", id, h.flow));
      if (!h.flags[0] || h.flags[7:1] != 0) error($sformatf("ID %0d record flags %h", id, h.flags));
      if (e.state == IdLive && law.flows.exists(id)) begin
        f = law.flows[id];
        if (h.gen != f.gen) error($sformatf("ID %0d record generation %0d, model %0d", id, h.gen, f.gen));
        if (h.write_backs != 32'(e.write_backs + 1)) begin
          error($sformatf("ID %0d record write-back count %0d, expected %0d", id, h.write_backs,
                          e.write_backs + 1));
        end
        if (!producer_known(f, h.producer)) begin
          error($sformatf("ID %0d record producer count %0d, model %0d", id, h.producer, f.prod));
        end
      end
      e.write_backs++;
    endfunction

    function bit producer_known(atr_model_flow f, int unsigned v);
      if (v == f.prod) return 1'b1;
      foreach (f.prod_hist[i]) if (f.prod_hist[i] == v) return 1'b1;
      return 1'b0;
    endfunction

    // The final response of a write-back burst
    function void write_back_done(int unsigned id, bit ok);
      atr_spill_id e;
      e = get(id);
      if (e.wb_open == 0) error($sformatf("write-back response of ID %0d with none open", id));
      else e.wb_open--;
      if (ok) e.written = 1'b1;
    endfunction

    // A read of a record. Only a live ID written back since its create, with no write-back open,
    // may be read.
    function void fetch_issued(int unsigned id, bit retry);
      atr_spill_id e;
      e = get(id);
      if (e.state != IdLive) begin
        error($sformatf("read of the record of ID %0d, which is %s", id,
                        e.state == IdFailed ? "failed" : "absent"));
      end else if (!e.written) begin
        error($sformatf("read of the record of ID %0d, never written back since its create", id));
      end
      if (e.wb_open != 0) error($sformatf("read of ID %0d before its write-back's response", id));
      if (e.on_chip) error($sformatf("read of ID %0d, already on chip", id));
      e.fetching = 1'b1;
    endfunction

    // The last beat of a successful read: the install follows, and parked events replay.
    function void fetch_done(int unsigned id, record_header_t h);
      atr_spill_id e;
      atr_model_flow f;
      e = get(id);
      e.fetching = 1'b0;
      if (e.state != IdLive) return;
      if (law.flows.exists(id)) begin
        f = law.flows[id];
        if (h.flow != 16'(id) || h.gen != f.gen) begin
          error($sformatf("fetch of ID %0d returned flow %0d generation %0d", id, h.flow, h.gen));
        end
      end
      e.on_chip = 1'b1;
      e.parked_counts.delete();
      resident[slot_of(id)] = int'(id);
    endfunction

    // The last try of a transfer failed. The parked events never take effect, so their counts
    // are taken back. Returns the number of parked events dropped.
    function int unsigned host_failure(int unsigned id, bit write_back);
      atr_spill_id e;
      int unsigned dropped;
      e = get(id);
      if (e.state != IdLive) return 0;
      dropped = 0;
      foreach (e.parked_counts[i]) begin
        if (e.parked_counts[i] != 32'(CntEpochs)) dropped++;
        if (law.counter[e.parked_counts[i]] > 0) law.counter[e.parked_counts[i]]--;
      end
      e.parked_counts.delete();
      e.state = IdFailed;
      e.fetching = 1'b0;
      e.on_chip = 1'b0;
      if (law.flows.exists(id)) law.flows[id].live = 1'b0;
      count(CntFlowsFailed);
      count(CntParkedDropped, 64'(dropped));
      spill_error = {1'b1, 14'b0, write_back, 16'(id)};
      law.irq_status[4] = 1'b1;
      failed_flows.push_back(id);
      return dropped;
    endfunction

    function longint unsigned counter_value(int unsigned i);
      return counter.exists(i) ? counter[i] : 0;
    endfunction
  endclass
