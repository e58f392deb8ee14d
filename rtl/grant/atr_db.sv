// Doorbell path: producer counts and generation checks, ordered with flow commands.
`include "atr_assert.svh"

module atr_db
  import atr_pkg::*;
  import atr_sched_pkg::*;
#(
    parameter int unsigned Flows = 4096,
    parameter int unsigned FlowSpaceLog2 = 12,
    localparam int unsigned FlowSlotWidth = $clog2(Flows)
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              s_db_tvalid_i,
    output logic                              s_db_tready_o,
    input  db_desc_t                          s_db_tdata_i,
    input  logic                              s_db_not_live_i,  // ID not live in the spill unit
    input  logic                              cmd_valid_i,
    output logic                              cmd_ready_o,
    input  cmd_pass_t                         cmd_i,
    input  logic                              cmd_evict_i,      // an evict's place, not a command
    output logic                              cmd_valid_o,
    input  logic                              cmd_ready_i,
    output cmd_pass_t                         cmd_o,
    output spill_op_t                         cmd_spill_o,
    // spill ops
    input  logic                              evict_valid_i,
    output logic                              evict_ready_o,
    input  logic        [    FlowIdWidth-1:0] evict_flow_i,
    input  logic        [EvictEntryWidth-1:0] evict_entry_i,
    input  logic                              install_valid_i,
    output logic                              install_ready_o,
    input  db_install_t                       install_i,
    output logic                              dc_we_o,
    output logic        [  FlowSlotWidth-1:0] dc_addr_o,
    output logic        [       PosWidth-1:0] dc_wdata_o,
    output logic        [  FlowSlotWidth-1:0] rs_slot_o,
    input  run_state_e                        rs_state_i,
    output logic                              atn_valid_o,
    output logic        [  FlowSlotWidth-1:0] atn_slot_o,
    output logic        [    NumCounters-1:0] cnt_inc_o,
    output logic                              init_done_o
);

  localparam int unsigned HighWidth = FlowIdWidth - FlowSlotWidth;
  localparam int unsigned OutDepth = 4;  // command output queue
  localparam int unsigned OutCountWidth = $clog2(OutDepth + 1);
  localparam int unsigned History = 3;  // writes a read can miss
  localparam logic [FlowSlotWidth-1:0] LastSlot = FlowSlotWidth'(Flows - 1);

  localparam bit SizesOk = Flows >= 2 && (1 << FlowSlotWidth) == Flows &&
      FlowSlotWidth < FlowIdWidth && FlowSpaceLog2 <= FlowIdWidth && FlowSpaceLog2 >= FlowSlotWidth;

  `ATR_STATIC_ASSERT(SlotWidth_A, SizesOk)

  // DOORBELL_GEN entry, with the flow ID bits above the slot so that an aliased ID fails
  typedef struct packed {
    logic                 live;
    logic [HighWidth-1:0] high;
    logic [GenWidth-1:0]  gen;
  } tag_t;

  typedef struct packed {
    tag_t                tag;
    logic [PosWidth-1:0] count;
  } slot_state_t;

  // An op that is not a doorbell passes on to the grant lane.
  typedef struct packed {
    logic        is_cmd;
    spill_op_t   spill;
    db_install_t install;
    logic        db_not_live;
    db_desc_t    db;
    cmd_pass_t   cmd;
  } op_t;

  typedef struct packed {
    cmd_pass_t cmd;
    spill_op_t spill;
  } out_t;

  typedef struct packed {
    logic [FlowSlotWidth-1:0] slot;
    slot_state_t              state;
  } write_t;

  // INIT SWEEP
  logic                              started_q;
  logic                              init_done_q;
  logic        [  FlowSlotWidth-1:0] sweep_slot_q;
  logic                              sweeping;

  // INPUT BUFFERS AND ARBITER
  logic                              db_in_ready;
  logic                              db_head_valid;
  db_desc_t                          db_head;
  logic                              db_head_not_live;
  logic                              cmd_in_ready;
  logic                              cmd_head_valid;
  cmd_pass_t                         cmd_head;
  logic                              cmd_head_evict;
  logic        [  OutCountWidth-1:0] out_count;
  logic        [                1:0] cmd_in_flight;
  logic                              cmd_credit;
  logic                              issue_db;
  logic                              issue_cmd;
  logic        [                1:0] db_held_q;  // doorbells in the input buffer
  logic        [                1:0] db_held_next;
  logic                              db_take;
  logic                              evict_take;
  logic                              evict_head_valid;
  logic        [    FlowIdWidth-1:0] evict_head_flow;
  logic        [EvictEntryWidth-1:0] evict_head_entry;
  logic        [                1:0] evict_ahead_q;  // doorbells that go before the evict
  logic                              cmd_seen_q;  // the head command has counted its doorbells
  logic        [                1:0] cmd_ahead_q;
  logic        [                1:0] cmd_ahead;  // doorbells that go before the head command
  logic                              evict_go;
  logic                              install_in_ready;
  logic                              install_head_valid;
  db_install_t                       install_head;
  logic                              evict_waits_db;  // doorbells ahead remain
  logic                              evict_placed;  // its place heads the commands
  logic                              spill_go;  // a spill op issues before doorbells
  logic                              issue_evict;
  logic                              issue_install;
  logic                              issue_pass;
  op_t                               issue_op;
  logic        [  FlowSlotWidth-1:0] issue_slot;

  // PIPELINE
  logic                              read_valid_q;
  op_t                               read_op_q;
  logic                              decide_valid_q;
  op_t                               decide_op_q;
  slot_state_t                       decide_ram_q;
  tag_t                              tag_rdata;
  logic        [       PosWidth-1:0] count_rdata;

  // DECISION
  logic        [    FlowIdWidth-1:0] decide_flow;
  logic        [  FlowSlotWidth-1:0] decide_slot;
  slot_state_t                       merged;
  logic                              in_range;
  logic                              tag_match;
  logic                              db_ahead;
  logic                              db_accept;
  logic                              cmd_apply;
  logic                              decide_evict;
  logic                              decide_install;
  logic                              held_gen_match;
  logic                              held_ahead;
  out_t                              out_d;
  logic                              write_valid_d;
  write_t                            write_d;
  logic                              write_dc_d;
  logic        [    NumCounters-1:0] cnt_inc_d;

  // WRITE STAGE AND HISTORY
  logic        [        History-1:0] history_valid_q;
  write_t                            history_q          [History];
  logic                              write_dc_q;
  logic                              wake_q;
  logic                              out_push_q;
  out_t                              out_q;
  out_t                              out_head;
  logic        [    NumCounters-1:0] cnt_inc_q;
  logic                              out_ready;
  logic                              ram_we;
  logic        [  FlowSlotWidth-1:0] ram_waddr;
  slot_state_t                       ram_wdata;

  // INIT SWEEP
  // Every slot of both own RAMs and of DOORBELL_COUNT is written with zero once after reset.
  assign sweeping = started_q && !init_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q    <= 1'b0;
      init_done_q  <= 1'b0;
      sweep_slot_q <= '0;
    end else begin
      started_q <= 1'b1;
      if (sweeping) begin
        sweep_slot_q <= sweep_slot_q + 1'b1;
        if (sweep_slot_q == LastSlot) begin
          init_done_q <= 1'b1;
        end
      end
    end
  end

  assign init_done_o     = init_done_q;

  // INPUT BUFFERS
  assign s_db_tready_o   = init_done_q && db_in_ready;
  assign cmd_ready_o     = init_done_q && cmd_in_ready;
  assign evict_ready_o   = init_done_q && !evict_head_valid;
  assign install_ready_o = init_done_q && install_in_ready;

  atr_skid #(
      .WIDTH($bits(db_desc_t) + 1)
  ) u_db_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (s_db_tvalid_i && init_done_q),
      .in_ready_o (db_in_ready),
      .in_data_i  ({s_db_not_live_i, s_db_tdata_i}),
      .out_valid_o(db_head_valid),
      .out_ready_i(issue_db),
      .out_data_o ({db_head_not_live, db_head})
  );

  atr_skid #(
      .WIDTH($bits(cmd_pass_t) + 1)
  ) u_cmd_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (cmd_valid_i && init_done_q),
      .in_ready_o (cmd_in_ready),
      .in_data_i  ({cmd_evict_i, cmd_i}),
      .out_valid_o(cmd_head_valid),
      .out_ready_i(issue_cmd || issue_evict),
      .out_data_o ({cmd_head_evict, cmd_head})
  );

  // EVICT REGISTER
  // An evict goes behind every doorbell that reached the input buffer in its take cycle or
  // earlier. Those doorbells were passed before the spill unit sent the evict and may be the
  // occupant's, so the evict must read the count they write.
  assign db_take = s_db_tvalid_i && s_db_tready_o;
  assign evict_take = evict_valid_i && evict_ready_o;
  assign db_held_next = db_held_q + 2'(db_take) - 2'(issue_db);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      db_held_q        <= '0;
      evict_head_valid <= 1'b0;
      evict_ahead_q    <= '0;
    end else begin
      db_held_q <= db_held_next;
      if (evict_take) begin
        evict_head_valid <= 1'b1;
        evict_ahead_q    <= db_held_next;
      end else begin
        if (issue_evict) begin
          evict_head_valid <= 1'b0;
        end
        if (issue_db && evict_ahead_q != '0) begin
          evict_ahead_q <= evict_ahead_q - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (evict_take) begin
      evict_head_flow  <= evict_flow_i;
      evict_head_entry <= evict_entry_i;
    end
  end

  // COMMAND HEAD
  // A command at the head goes behind every doorbell already in the input buffer, so it never
  // passes a doorbell that transferred before its push. An evict's place takes no count, because
  // its evict already waits for the doorbells that came before it.
  assign cmd_ahead = cmd_seen_q ? cmd_ahead_q : db_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_seen_q  <= 1'b0;
      cmd_ahead_q <= '0;
    end else if (issue_cmd || issue_evict) begin
      cmd_seen_q <= 1'b0;
    end else if (cmd_head_valid && !cmd_head_evict) begin
      cmd_seen_q  <= 1'b1;
      cmd_ahead_q <= cmd_ahead - 2'(issue_db && cmd_ahead != '0);
    end
  end

  atr_skid #(
      .WIDTH($bits(db_install_t))
  ) u_install_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (install_valid_i && init_done_q),
      .in_ready_o (install_in_ready),
      .in_data_i  (install_i),
      .out_valid_o(install_head_valid),
      .out_ready_i(issue_install),
      .out_data_o (install_head)
  );

  // ARBITER
  // Spill ops go first, then commands. An op that passes on issues only when the output queue
  // has room for it and for every such op behind issue, so the pipeline never stalls on the
  // output. The same credit bounds the doorbell wait: after OutDepth commands in a row the
  // credit is spent until the oldest one leaves the queue, and the doorbell takes that cycle.
  // An evict issues once the doorbells ahead of it have issued and its place, which the event
  // lane sends after the commands it published earlier, heads the command input. Commands
  // ahead of the place go first. Doorbells wait while an install waits, so that it takes
  // effect before every doorbell accepted after it, and while an evict that is ready waits.
  // A doorbell passed on after the evict was taken is never of the evicted slot, because the
  // spill unit reads the slot as not resident from that cycle, so it need not wait for the
  // event lane. An evict still waiting lets a waiting install go first.
  assign cmd_in_flight = 2'(read_valid_q && read_op_q.is_cmd) +
      2'(decide_valid_q && decide_op_q.is_cmd) + 2'(out_push_q);
  assign cmd_credit = (32'(out_count) + 32'(cmd_in_flight)) < OutDepth;
  assign evict_waits_db = evict_head_valid && evict_ahead_q != '0;
  assign evict_placed = cmd_head_valid && cmd_head_evict;
  assign evict_go = evict_head_valid && evict_ahead_q == '0 && evict_placed;
  assign spill_go = install_head_valid || evict_go;
  assign issue_evict = evict_go && cmd_credit;
  assign issue_install = install_head_valid && !evict_go && cmd_credit;
  assign issue_cmd = cmd_head_valid && !cmd_head_evict && !install_head_valid && !evict_waits_db &&
      cmd_credit && cmd_ahead == '0;
  assign issue_pass = issue_evict || issue_install || issue_cmd;
  assign issue_db = db_head_valid && !spill_go && !issue_cmd;

  always_comb begin
    issue_op = '0;
    issue_op.is_cmd = issue_pass;
    issue_op.db = db_head;
    issue_op.db_not_live = db_head_not_live;
    issue_op.cmd = cmd_head;
    issue_op.install = install_head;
    issue_slot = db_head.flow[FlowSlotWidth-1:0];
    if (issue_evict) begin
      issue_op.cmd = '0;
      issue_op.cmd.cmd.flow = evict_head_flow;
      issue_op.spill.kind = LaneEvict;
      issue_op.spill.entry = evict_head_entry;
      issue_slot = evict_head_flow[FlowSlotWidth-1:0];
    end else if (issue_install) begin
      issue_op.cmd = '0;
      issue_op.cmd.cmd.flow = install_head.flow;
      issue_op.spill.kind = LaneInstall;
      issue_slot = install_head.flow[FlowSlotWidth-1:0];
    end else if (issue_cmd) begin
      issue_slot = cmd_head.cmd.flow[FlowSlotWidth-1:0];
    end
  end

  // OWN RAMS
  atr_sram_1r1w #(
      .DEPTH(Flows),
      .WIDTH($bits(tag_t))
  ) u_gen_ram (
      .clk_i  (clk_i),
      .re_i   (issue_db || issue_pass),
      .raddr_i(issue_slot),
      .rdata_o(tag_rdata),
      .we_i   (ram_we),
      .waddr_i(ram_waddr),
      .wdata_i(ram_wdata.tag)
  );

  atr_sram_1r1w #(
      .DEPTH(Flows),
      .WIDTH(PosWidth)
  ) u_count_ram (
      .clk_i  (clk_i),
      .re_i   (issue_db || issue_pass),
      .raddr_i(issue_slot),
      .rdata_o(count_rdata),
      .we_i   (ram_we),
      .waddr_i(ram_waddr),
      .wdata_i(ram_wdata.count)
  );

  // READ AND DECIDE STAGES
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q   <= 1'b0;
      decide_valid_q <= 1'b0;
    end else begin
      read_valid_q   <= issue_db || issue_pass;
      decide_valid_q <= read_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    read_op_q    <= issue_op;
    decide_op_q  <= read_op_q;
    decide_ram_q <= '{tag: tag_rdata, count: count_rdata};
  end

  // FORWARDING
  // A read misses the writes of the three ops issued just before it: two are still ahead of
  // their RAM write and one writes in the cycle of the read, which returns the old entry.
  assign decide_flow = decide_op_q.is_cmd ? decide_op_q.cmd.cmd.flow : decide_op_q.db.flow;
  assign decide_slot = decide_flow[FlowSlotWidth-1:0];

  always_comb begin
    merged = decide_ram_q;
    for (int k = History - 1; k >= 0; k--) begin
      if (history_valid_q[k] && history_q[k].slot == decide_slot) begin
        merged = history_q[k].state;
      end
    end
  end

  // DECISION
  assign in_range = (32'(decide_flow) >> FlowSpaceLog2) == 0;
  assign tag_match = merged.tag.live && merged.tag.gen == decide_op_q.db.gen &&
      merged.tag.high == decide_flow[FlowIdWidth-1:FlowSlotWidth];
  assign db_ahead = count_ahead(decide_op_q.db.count, merged.count);
  assign db_accept = decide_valid_q && !decide_op_q.is_cmd && in_range && tag_match && db_ahead &&
      !decide_op_q.db_not_live;
  assign cmd_apply = decide_valid_q && decide_op_q.is_cmd && decide_op_q.spill.kind == LaneCommand &&
      in_range && decide_op_q.cmd.status == CplOk;
  assign decide_evict = decide_valid_q && decide_op_q.is_cmd && decide_op_q.spill.kind == LaneEvict;
  assign decide_install = decide_valid_q && decide_op_q.is_cmd &&
      decide_op_q.spill.kind == LaneInstall;

  // The held count of an install is an ordinary doorbell on the restored entries.
  assign held_gen_match = decide_op_q.install.held_gen == decide_op_q.install.gen;
  assign held_ahead = count_ahead(decide_op_q.install.held_count, decide_op_q.install.count);

  always_comb begin
    write_valid_d = 1'b0;
    write_d       = '0;
    write_d.slot  = decide_slot;
    write_d.state = merged;
    write_dc_d    = 1'b0;
    cnt_inc_d     = '0;

    if (decide_valid_q && !decide_op_q.is_cmd) begin
      if (!in_range) begin
        cnt_inc_d[CntDoorbellRange] = 1'b1;
      end else if (!tag_match || decide_op_q.db_not_live) begin
        cnt_inc_d[CntDoorbellGen] = 1'b1;
      end else if (!db_ahead) begin
        cnt_inc_d[CntDoorbellStale] = 1'b1;
      end else begin
        cnt_inc_d[CntDoorbells] = 1'b1;
      end
    end

    if (db_accept) begin
      write_valid_d       = 1'b1;
      write_d.state.count = decide_op_q.db.count;
      write_dc_d          = 1'b1;
    end

    // An evict leaves the slot without a live flow, so a doorbell that slips past the spill
    // unit's residency check cannot write the evicted flow's count.
    if (decide_evict) begin
      write_valid_d          = 1'b1;
      write_d.state.tag.live = 1'b0;
    end

    if (decide_install) begin
      write_valid_d          = 1'b1;
      write_d.state.tag.live = 1'b1;
      write_d.state.tag.high = decide_flow[FlowIdWidth-1:FlowSlotWidth];
      write_d.state.tag.gen  = decide_op_q.install.gen;
      write_d.state.count    = decide_op_q.install.count;
      write_dc_d             = 1'b1;
      if (decide_op_q.install.held_valid) begin
        if (!held_gen_match) begin
          cnt_inc_d[CntDoorbellGen] = 1'b1;
        end else if (!held_ahead) begin
          cnt_inc_d[CntDoorbellStale] = 1'b1;
        end else begin
          cnt_inc_d[CntDoorbells] = 1'b1;
          write_d.state.count     = decide_op_q.install.held_count;
        end
      end
    end

    if (cmd_apply) begin
      case (decide_op_q.cmd.cmd.op)
        CmdCreate: begin
          write_valid_d          = 1'b1;
          write_d.state.tag.live = 1'b1;
          write_d.state.tag.high = decide_flow[FlowIdWidth-1:FlowSlotWidth];
          write_d.state.tag.gen  = decide_op_q.cmd.cmd.gen;
          write_d.state.count    = '0;
          write_dc_d             = 1'b1;
        end
        CmdDestroy: begin
          write_valid_d          = 1'b1;
          write_d.state.tag.live = 1'b0;
        end
        default: ;
      endcase
    end
  end

  // The evict reads both entries after every older op of the slot has written them.
  always_comb begin
    out_d = '{cmd: decide_op_q.cmd, spill: decide_op_q.spill};
    if (decide_op_q.spill.kind == LaneEvict) begin
      out_d.spill.gen   = merged.tag.gen;
      out_d.spill.count = merged.count;
    end
  end

  // ATTENTION
  // The run state is sampled in the cycle of the DOORBELL_COUNT write. A grant-lane op issued
  // in that cycle reads the new count through the write-first table, and one issued earlier is
  // still in its pipeline. Sampled a cycle earlier, a pop in the write cycle would be missed.
  assign rs_slot_o   = history_q[0].slot;
  assign atn_valid_o = wake_q && (rs_state_i == RunIdle || rs_state_i == RunPipeline);
  assign atn_slot_o  = history_q[0].slot;

  // WRITE STAGE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_valid_q <= '0;
      write_dc_q <= 1'b0;
      wake_q <= 1'b0;
      out_push_q <= 1'b0;
      cnt_inc_q <= '0;
    end else begin
      history_valid_q <= {history_valid_q[History-2:0], write_valid_d};
      write_dc_q <= write_dc_d;
      wake_q <= db_accept;
      out_push_q <= decide_valid_q && decide_op_q.is_cmd;
      cnt_inc_q <= cnt_inc_d;
    end
  end

  always_ff @(posedge clk_i) begin
    history_q[0] <= write_d;
    for (int unsigned k = 1; k < History; k++) begin
      history_q[k] <= history_q[k-1];
    end
    out_q <= out_d;
  end

  assign ram_we    = sweeping || history_valid_q[0];
  assign ram_waddr = sweeping ? sweep_slot_q : history_q[0].slot;
  assign ram_wdata = sweeping ? '0 : history_q[0].state;

  assign dc_we_o    = sweeping || write_dc_q;
  assign dc_addr_o  = ram_waddr;
  assign dc_wdata_o = ram_wdata.count;
  assign cnt_inc_o  = cnt_inc_q;

  // COMMAND OUTPUT
  atr_fifo #(
      .DEPTH(OutDepth),
      .WIDTH($bits(out_t))
  ) u_out_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (out_push_q),
      .in_ready_o (out_ready),
      .in_data_i  (out_q),
      .out_valid_o(cmd_valid_o),
      .out_ready_i(cmd_ready_i),
      .out_data_o (out_head),
      .count_o    (out_count)
  );

  assign cmd_o       = out_head.cmd;
  assign cmd_spill_o = out_head.spill;

  // ASSERTIONS
`ifndef SYNTHESIS
  int unsigned db_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      db_wait_q <= 0;
    end else begin
      db_wait_q <= (db_head_valid && !issue_db && !spill_go) ? db_wait_q + 1 : 0;
    end
  end
`endif

  `ATR_ASSERT(DoorbellWaitBound_A, db_wait_q <= OutDepth)
  `ATR_ASSERT(OutRoom_A, out_push_q |-> out_ready)
  `ATR_ASSERT(CmdAheadHeld_A, cmd_ahead != '0 |-> db_head_valid && cmd_ahead <= db_held_q)
  `ATR_ASSERT(OneIssue_A, $onehot0({issue_db, issue_cmd, issue_evict, issue_install}))
  `ATR_ASSERT(
      NoInputBeforeInit_A,
      !init_done_q |-> !s_db_tready_o && !cmd_ready_o && !evict_ready_o && !install_ready_o && !issue_db && !issue_pass)
  `ATR_ASSERT(NoDoorbellBesideSpill_A, spill_go |-> !issue_db)
  `ATR_ASSERT(HeldCount_A, init_done_q |-> 32'(db_held_q) == 32'(db_head_valid) + 32'(!db_in_ready))
  `ATR_ASSERT(AheadHeld_A, evict_head_valid |-> evict_ahead_q <= db_held_q)
  `ATR_ASSERT(
      PlaceAfterEvict_A,
      cmd_head_valid && cmd_head_evict |-> evict_head_valid && cmd_head.cmd.flow == evict_head_flow)
  `ATR_ASSERT(EvictAtPlace_A, issue_evict |-> cmd_head_valid && cmd_head_evict)
  `ATR_ASSERT(NoCommandPastPlace_A, issue_cmd |-> !cmd_head_evict)
  `ATR_ASSERT(EvictReadsOnly_A, decide_evict |=> !write_dc_q)
  `ATR_ASSERT(OneCount_A, $onehot0(cnt_inc_o))
  `ATR_ASSERT(DoorbellCounted_A, decide_valid_q && !decide_op_q.is_cmd |=> $onehot(cnt_inc_o))
  `ATR_ASSERT(WakeWithWrite_A, atn_valid_o |-> dc_we_o && dc_addr_o == atn_slot_o)
  `ATR_ASSERT(NoWriteDuringSweep_A, sweeping |-> !history_valid_q[0] && !write_dc_q)
  `ATR_ASSERT_KNOWN(WriteKnown_A, dc_we_o)
  `ATR_ASSUME(DbStable_M,
              s_db_tvalid_i && !s_db_tready_o && init_done_q |=> s_db_tvalid_i && $stable
              (s_db_tdata_i))

endmodule
