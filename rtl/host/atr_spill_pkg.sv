// Record layout and port records of the spill unit.
package atr_spill_pkg;

  import atr_pkg::*;
  import atr_ctx_pkg::*;
  import atr_sched_pkg::*;

  // SIZES
  localparam int unsigned SpillSlots = 4096;
  localparam int unsigned SlotWidth = 12;
  localparam int unsigned SpillTagWidth = FlowIdWidth - SlotWidth;
  localparam int unsigned FetchEntries = 16;
  localparam int unsigned FetchIdxWidth = 4;
  localparam int unsigned FetchBackMax = 8;
  localparam int unsigned ParkEntries = 256;
  localparam int unsigned ParkIdxWidth = 8;
  localparam int unsigned ParkCountWidth = 9;  // 0 to 256
  localparam int unsigned SpillWbEntries = 8;
  localparam int unsigned WbIdxWidth = 3;
  localparam int unsigned RecordBeats = 16;
  localparam int unsigned BeatIdxWidth = 4;
  localparam int unsigned RecordBits = RecordBeats * AxiDataWidth;  // 512 bytes
  localparam int unsigned RecordOffsetBits = 9;
  localparam int unsigned HeadBits = 128;
  localparam int unsigned RetryWidth = 4;
  localparam int unsigned SpillOutDepth = 2;  // stream output queues
  localparam int unsigned SpillOutCountWidth = 2;
  // Answered commands keep their slots held until they have been carried out. The command check
  // puts a command to the unit only with one of its order entries free for it.
  localparam int unsigned CmdHolds = 9;
  localparam int unsigned CmdHoldIdxWidth = 4;

  // RECORD BITMAP
  localparam int unsigned BitmapWords = 256;
  localparam int unsigned BitmapWordBits = 256;
  localparam int unsigned BitmapWordWidth = 8;
  localparam int unsigned BitmapBitWidth = 8;

  // RESIDENCY
  // A flow made resident is kept from fetch-back evicts for one to two periods of this length.
  localparam int unsigned ResidencyCycles = 4096;
  localparam int unsigned ResidencyWidth = 12;
  localparam int unsigned YoungWords = SpillSlots / BitmapWordBits;
  localparam int unsigned YoungWordWidth = SlotWidth - BitmapBitWidth;

  // ID STATE TABLE
  // Thirty-two IDs share a row, so a row fills a macro word and the table is 2,048 rows deep.
  localparam int unsigned IdsPerRow = 32;
  localparam int unsigned IdRowWidth = 11;
  localparam int unsigned IdColWidth = 5;
  localparam int unsigned IdRowBits = 2 * IdsPerRow;

  typedef enum logic [1:0] {
    IdAbsent = 2'd0,
    IdLive   = 2'd1,
    IdFailed = 2'd2
  } id_state_e;

  // FETCH ENTRY PHASES
  typedef enum logic [3:0] {
    FeEvict   = 4'd0,  // the occupant of the slot is evicted first
    FeWaitWb  = 4'd1,  // a write-back of this ID has no response yet
    FeRead    = 4'd2,
    FeData    = 4'd3,
    FeReady   = 4'd4,  // record complete, waits for the install
    FeInstall = 4'd5,
    FeReplay  = 4'd6,
    FeFail    = 4'd7,  // last try failed, waits for the failure
    FeDrop    = 4'd8   // parked events are dropped
  } fetch_phase_e;

  // RESIDENCY OF A SLOT
  typedef struct packed {
    logic                     resident;
    logic [SpillTagWidth-1:0] tag;
  } spill_res_t;

  // RECORD HEADER (bytes 15:0)
  typedef struct packed {
    logic [31:0]                  writebacks;
    logic [PosWidth-1:0]          granted;     // granted byte count of the flow
    logic [PosWidth-1:0]          count;       // DOORBELL_COUNT
    logic [6:0]                   zero;
    logic                         written;
    logic [GenWidth-1:0]          gen;         // DOORBELL_GEN
    logic [FlowIdWidth-1:0] flow;
  } spill_head_t;

  // RECORD BODY, PRIVATE TO THE ENGINE
  typedef struct packed {
    granted_t [MaxPaths-1:0]  granted;
    path_row_t [MaxPaths-1:0] path;
    pace_flow_t               pace;
    flow_row_t flow;
  } spill_body_t;

  localparam int unsigned BodyBits = $bits(spill_body_t);
  localparam int unsigned PadBits = RecordBits - HeadBits - BodyBits;

  // the header sits in the low bytes of beat 0
  typedef struct packed {
    logic [PadBits-1:0] pad;
    spill_body_t        body;
    spill_head_t        head;
  } spill_record_t;

  // STREAM ITEMS
  typedef struct packed {
    fb_desc_t           desc;
    logic [TsWidth-1:0] t32;           // time_ns_i[31:0] when the beat transferred
    logic               early_reject;  // a stateless cause already applies
    reject_e            early_cause;
    logic [OrderWidth-1:0] order;      // beat order at the port
  } spill_event_t;

  typedef enum logic [1:0] {
    EvNew    = 2'd0,  // resident flow, or a stateless reject passed through
    EvReplay = 2'd1,  // parked event, in arrival order
    EvAbsent = 2'd2,  // reject with cause 5
    EvFailed = 2'd3   // reject with cause 11
  } spill_ev_kind_e;

  typedef struct packed {
    spill_ev_kind_e kind;
    spill_event_t   item;
  } spill_ev_out_t;

  typedef struct packed {
    logic     not_live;  // counts in COUNTER[18]
    db_desc_t desc;
  } spill_db_out_t;

  // LANE OPS
  typedef struct packed {
    logic [FlowIdWidth-1:0] flow;  // occupant, slot in the low bits
    logic [WbIdxWidth-1:0] entry;
  } spill_evict_t;

  typedef struct packed {
    logic [WbIdxWidth-1:0]   entry;
    logic [BeatIdxWidth-1:0] beat;
    logic                    work;   // backlog, inflight or a probing path, valid on the last beat
    logic [AxiDataWidth-1:0] data;
  } spill_evict_beat_t;

  typedef struct packed {
    logic [FlowIdWidth-1:0] flow;
    logic                         held_valid;
    logic [PosWidth-1:0]          held_count;  // applied after the restore, only if ahead
    logic [GenWidth-1:0]          held_gen;
    logic [BeatIdxWidth-1:0]      beat;
    logic                         last;
    logic [AxiDataWidth-1:0]      data;
  } spill_install_beat_t;

  // COMMANDS
  typedef enum logic [1:0] {
    SpillCmdGo      = 2'd0,  // the lanes apply the command to the resident flow
    SpillCmdExists  = 2'd1,
    SpillCmdNoFlow  = 2'd2,
    SpillCmdOffChip = 2'd3   // destroy of a failed ID, completes OK without the lanes
  } spill_cmd_e;

  typedef struct packed {
    cmd_op_e                      op;
    logic [FlowIdWidth-1:0] flow;
    logic [GenWidth-1:0]          gen;
  } spill_cmd_t;

  // ERROR CAUSES OF A FLOW-FAILED RECORD
  localparam logic [31:0] FailFetch = 32'd1;
  localparam logic [31:0] FailWriteBack = 32'd2;

  // COUNTER OFFSETS FROM CntSpillBase
  localparam int unsigned CntMissFetch = 40;
  localparam int unsigned CntBackFetch = 41;
  localparam int unsigned CntWriteBack = 42;
  localparam int unsigned CntHostError = 43;
  localparam int unsigned CntFlowFailed = 44;
  localparam int unsigned CntParkDropped = 45;
  localparam int unsigned CntFbHeld = 46;
  localparam int unsigned CntDbHeld = 47;

  // REGISTERS
  localparam logic [AxilAddrWidth-1:0] RegSpillBaseLo = 16'h0380;
  localparam logic [AxilAddrWidth-1:0] RegSpillBaseHi = 16'h0384;
  localparam logic [AxilAddrWidth-1:0] RegSpillRetry = 16'h0388;
  localparam logic [AxilAddrWidth-1:0] RegSpillStatus = 16'h038C;
  localparam logic [AxilAddrWidth-1:0] RegSpillRecorded = 16'h0390;
  localparam logic [AxilAddrWidth-1:0] RegSpillError = 16'h0394;
  localparam logic [RetryWidth-1:0] SpillRetryReset = 4'd3;

  // FLOW ID FIELDS
  // Each function takes a whole flow ID and uses only its own field of it.
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [IdRowWidth-1:0] id_row(logic [FlowIdWidth-1:0] flow);
    return flow[FlowIdWidth-1:IdColWidth];
  endfunction

  function automatic id_state_e id_field(logic [IdRowBits-1:0] row, logic [FlowIdWidth-1:0] flow);
    return id_state_e'(row[2*flow[IdColWidth-1:0]+:2]);
  endfunction

  function automatic logic [SlotWidth-1:0] slot_of(logic [FlowIdWidth-1:0] flow);
    return flow[SlotWidth-1:0];
  endfunction

  function automatic logic [SpillTagWidth-1:0] tag_of(logic [FlowIdWidth-1:0] flow);
    return flow[FlowIdWidth-1:SlotWidth];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // FETCH ENTRY MATCH
  // entry match by ID and by slot, for one looked-up flow
  typedef struct packed {
    logic                     id_hit;
    logic [FetchIdxWidth-1:0] id_index;
    logic                     slot_other;  // the slot is being fetched for another ID
  } fe_match_t;

  function automatic fe_match_t fe_match(logic [FlowIdWidth-1:0] flow,
                                         logic [FetchEntries-1:0] valid,
                                         logic [FlowIdWidth-1:0] flows[FetchEntries]);
    fe_match_t match;
    match = '0;
    for (int unsigned e = 0; e < FetchEntries; e++) begin
      if (valid[e] && flows[e] == flow) begin
        match.id_hit   = 1'b1;
        match.id_index = FetchIdxWidth'(e);
      end
      if (valid[e] && slot_of(flows[e]) == slot_of(flow) && flows[e] != flow) begin
        match.slot_other = 1'b1;
      end
    end
    return match;
  endfunction

  // HELD BEAT READS
  // A beat held in a lookup stage takes its ID state and residency from the table read of its
  // take cycle or from its own register, patched by the table write of the current cycle, so a
  // decision never uses a value older than that write.
  function automatic id_state_e id_state_now(logic fresh, logic [IdRowBits-1:0] rdata,
                                             id_state_e held, logic [FlowIdWidth-1:0] flow,
                                             logic we, logic [FlowIdWidth-1:0] job_flow,
                                             logic [IdRowBits-1:0] wdata);
    if (we && id_row(job_flow) == id_row(flow)) return id_field(wdata, flow);
    return fresh ? id_field(rdata, flow) : held;
  endfunction

  function automatic spill_res_t res_now(logic fresh, spill_res_t rdata, spill_res_t held,
                                         logic [FlowIdWidth-1:0] flow, logic we,
                                         logic [FlowIdWidth-1:0] job_flow, spill_res_t wdata);
    if (we && slot_of(job_flow) == slot_of(flow)) return wdata;
    return fresh ? rdata : held;
  endfunction

endpackage
