// Grant lane scheduler against a wheel contract model and the reference model.
module tb_atr_sched #(
    parameter int unsigned FLOWS = 256,
    parameter int unsigned POP_LATENCY = 2,
    parameter bit REAL_WHEEL = 1'b0,
    parameter int unsigned PATHS = 1,
    parameter bit PATH_EN = 1'b0,
    parameter int unsigned FINE_SLOTS = 1024,
    parameter int unsigned COARSE_SLOTS = 1024,
    parameter int unsigned PROGRESS_BOUND = 0,  // grant latency check, 0 leaves it out
    parameter int unsigned PROBE_BOUND = 0,  // probe latency check, 0 leaves it out
    parameter bit TABLE_CHECKS = 1'b1  // the checks that need the published tables
);

  import atr_pkg::*;
  import atr_model_pkg::*;
  import atr_sched_pkg::*;
  import atr_spill_pkg::*;
  import atr_tb_pkg::*;

  localparam int unsigned SlotWidth = $clog2(FLOWS);
  localparam int unsigned Paths = PATHS;
  localparam longint unsigned Watchdog = 64'd40_000_000;

  typedef logic [SlotWidth-1:0] slot_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [CycleWidth-1:0] now;
  logic [63:0] time_ns;
  longint unsigned cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    now   <= rst_n ? now + 1'b1 : '0;
  end

  assign time_ns = 64'(now) * 64'd5 / 64'd2;

  // DUT SIGNALS
  logic                          gnt_valid;
  logic                          gnt_ready;
  grant_desc_t                   gnt_data;
  logic                          cmd_valid;
  logic                          cmd_ready;
  cmd_pass_t                     cmd_data;
  spill_op_t                     cmd_spill = '0;
  logic                          evict_beat_valid;
  logic                          evict_beat_ready = 1'b1;
  spill_evict_beat_t             evict_beat;
  logic                          install_valid = 1'b0;
  logic                          install_ready;
  spill_install_beat_t           install_beat = '0;
  logic                          cpl_valid;
  logic                          cpl_ready;
  cpl_t                          cpl_data;
  profile_t                      profiles    [NumProfiles];
  config_t                       cfg;
  logic                          pf_re;
  slot_t                         pf_addr;
  param_flow_t                   pf_rdata;
  logic                          pp_re;
  slot_t                         pp_addr;
  param_path_t                   pp_rdata    [      Paths];
  logic                          dc_re;
  slot_t                         dc_addr;
  logic        [           31:0] dc_rdata;
  logic        [      Paths-1:0] gr_we;
  slot_t                         gr_addr;
  granted_t                      gr_wdata    [      Paths];
  slot_t                         rs_slot     [          2];
  run_state_e                    rs_state    [          2];
  logic        [            1:0] atn_valid;
  slot_t                         atn_slot    [          2];
  logic                          ins_valid;
  logic                          ins_ready;
  slot_t                         ins_slot;
  logic        [           31:0] ins_due;
  logic        [            2:0] ins_class;
  logic                          ins_resched;
  logic        [            7:0] whl_ready;
  logic                          pop_req;
  logic        [            2:0] pop_class;
  logic                          pop_valid;
  logic                          pop_live;
  slot_t                         pop_slot;
  logic        [           31:0] pop_due;
  logic        [NumCounters-1:0] cnt_inc;
  logic        [BudgetWidth-1:0] grant_bytes;
  logic                          init_done;
  logic                          arm_valid;
  slot_t                         arm_slot;
  logic        [           31:0] arm_time;
  logic                          pf_we;
  slot_t                         pf_waddr;

  atr_sched #(
      .Flows (FLOWS),
      .Paths (Paths),
      .PathEn(PATH_EN)
  ) u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .time_ns_i        (time_ns),
      .now_i            (now),
      .m_gnt_tvalid_o   (gnt_valid),
      .m_gnt_tready_i   (gnt_ready),
      .m_gnt_tdata_o    (gnt_data),
      .cmd_valid_i      (cmd_valid),
      .cmd_ready_o      (cmd_ready),
      .cmd_i            (cmd_data),
      .cmd_spill_i      (cmd_spill),
      .cpl_valid_o      (cpl_valid),
      .cpl_ready_i      (cpl_ready),
      .cpl_o            (cpl_data),
      .profile_i        (profiles),
      .config_i         (cfg),
      .pf_re_o          (pf_re),
      .pf_addr_o        (pf_addr),
      .pf_rdata_i       (pf_rdata),
      .pf_we_i          (pf_we),
      .pf_waddr_i       (pf_waddr),
      .pp_re_o          (pp_re),
      .pp_addr_o        (pp_addr),
      .pp_rdata_i       (pp_rdata),
      .dc_re_o          (dc_re),
      .dc_addr_o        (dc_addr),
      .dc_rdata_i       (dc_rdata),
      .gr_we_o          (gr_we),
      .gr_addr_o        (gr_addr),
      .gr_wdata_o       (gr_wdata),
      .rs_slot_i        (rs_slot),
      .rs_state_o       (rs_state),
      .atn_valid_i      (atn_valid),
      .atn_slot_i       (atn_slot),
      .whl_ins_valid_o  (ins_valid),
      .whl_ins_ready_i  (ins_ready),
      .whl_ins_slot_o   (ins_slot),
      .whl_ins_due_o    (ins_due),
      .whl_ins_class_o  (ins_class),
      .whl_ins_resched_o(ins_resched),
      .whl_ready_i      (whl_ready),
      .whl_pop_valid_o  (pop_req),
      .whl_pop_class_o  (pop_class),
      .whl_pop_valid_i  (pop_valid),
      .whl_pop_live_i   (pop_live),
      .whl_pop_slot_i   (pop_slot),
      .whl_pop_due_i    (pop_due),
      .whl_resched_refused_i(wheel_refused),
      .cnt_inc_o        (cnt_inc),
      .grant_bytes_o    (grant_bytes),
      .arm_valid_o      (arm_valid),
      .arm_slot_o       (arm_slot),
      .arm_time_o       (arm_time),
      .evict_beat_valid_o(evict_beat_valid),
      .evict_beat_ready_i(evict_beat_ready),
      .evict_beat_o      (evict_beat),
      .install_valid_i   (install_valid),
      .install_ready_o   (install_ready),
      .install_i         (install_beat),
      .event_installed_i (install_valid && install_ready && install_beat.last),
      .install_done_o    (),
      .init_done_o      (init_done)
  );

  // PUBLISHED TABLES
  // The testbench plays the event lane on port 0 and the doorbell path on port 1. An item
  // writes its table and sets attention in the same cycle, from the run state looked up then.
  // The tables are write-first, as in the top level.
  typedef struct packed {
    logic        pf_we;
    param_flow_t pf;
    logic [Paths-1:0] pp_we;
    param_path_t [Paths-1:0] pp;
    logic        dc_we;
    logic [31:0] dc;
    slot_t       slot;
    logic [3:0]  wake;   // indexed by run_state_e
  } pub_t;

  pub_t pub_queue[2][$];
  pub_t pub_q[2];
  logic [1:0] pub_valid_q;
  logic [SlotWidth-1:0] gr_raddr;
  logic gr_re;
  granted_t gr_rdata;

  for (genvar k = 0; k < 2; k++) begin : gen_pub
    assign rs_slot[k]   = pub_q[k].slot;
    assign atn_slot[k]  = pub_q[k].slot;
    assign atn_valid[k] = pub_valid_q[k] && pub_q[k].wake[rs_state[k]];
  end

  assign pf_we    = pub_valid_q[0] && pub_q[0].pf_we;
  assign pf_waddr = pub_q[0].slot;

  // ATTENTION STORM
  // Every op of a storm flow in S4 has a write on storm_port in the next cycle, its retire
  // cycle: a doorbell one byte ahead on port 1, or a window one byte larger on port 0.
  int storm_port = -1;
  int unsigned storm_flows[$];
  logic [1:0] storm_q = '0;  // the write on the port is a storm item
  int unsigned storm_sets = 0;  // storm items that set attention

  function automatic bit storm_hit(slot_t slot);
    foreach (storm_flows[i]) if (32'(slot) == storm_flows[i]) return 1'b1;
    return 1'b0;
  endfunction

  function automatic pub_t storm_item(int unsigned port, slot_t slot);
    pub_t          item;
    db_desc_t      d;
    atr_model_flow f;
    f = model.flows[32'(slot)];
    item = '0;
    item.slot = slot;
    if (port == 1) begin
      d = '0;
      d.flow = 16'(slot);
      d.gen = f.gen;
      d.count = f.prod + 1;
      void'(model.doorbell(d));
      item.dc_we = 1'b1;
      item.dc = d.count;
      item.wake = 4'b0101;  // idle and in pipeline
    end else begin
      model.set_window(f, 0, f.window[0] + 1, time_ns);
      item.pp_we[0] = 1'b1;
      item.pp[0] = model.path_params(f, 0);
      item.wake = 4'b1100;  // blocked and in pipeline
    end
    return item;
  endfunction

  // LATE PUBLISH
  // One event-lane write aimed at a stage of the next op of one slot: it is written in the cycle
  // that op spends in late_stage (2 to 5, 5 being retire).
  int late_stage = 0;
  slot_t late_slot;
  pub_t late_item;
  longint unsigned late_cycle = 0;  // when the write went out
  longint unsigned late_retire = 0;  // retire cycle of the op it met

  function automatic bit late_due();
    unique case (late_stage)
      2: return u_dut.s1_valid_q && u_dut.s1_q.slot == late_slot;
      3: return u_dut.s2_valid_q && u_dut.s2_q.slot == late_slot;
      4: return u_dut.s3_valid_q && u_dut.s3_q.slot == late_slot;
      5: return u_dut.s4_valid_q && u_dut.s4_q.slot == late_slot;
      default: return 1'b0;
    endcase
  endfunction

  // CLASS-CHOICE HOLDS
  // The longest run of cycles in which every class was held for an op sharing a slot with its
  // wheel node, counted only while the grant output and the wheel's insertion port were ready.
  int unsigned hold_run = 0;
  int unsigned hold_longest = 0;

  always @(posedge clk) begin
    if (!rst_n || !u_dut.u_issue.class_hold) begin
      hold_run <= 0;
    end else if (gnt_ready && ins_ready) begin
      hold_run <= hold_run + 1;
      if (hold_run + 1 > hold_longest) hold_longest <= hold_run + 1;
    end else begin
      hold_run <= 0;
    end
  end

  always @(posedge clk) begin
    for (int k = 0; k < 2; k++) begin
      storm_q[k] <= 1'b0;
      if (storm_q[k] && atn_valid[k]) storm_sets++;
      if (rst_n && k == 0 && late_due()) begin
        pub_q[k] <= late_item;
        pub_valid_q[k] <= 1'b1;
        late_cycle <= cycle + 1;
        late_retire <= cycle + 1 + 64'(5 - late_stage);
        late_stage <= 0;
      end else if (rst_n && k == storm_port && u_dut.s4_valid_q && storm_hit(u_dut.s4_q.slot)) begin
        pub_q[k] <= storm_item(k, u_dut.s4_q.slot);
        pub_valid_q[k] <= 1'b1;
        storm_q[k] <= 1'b1;
      end else if (pub_queue[k].size() > 0) begin
        pub_q[k] <= pub_queue[k].pop_front();
        pub_valid_q[k] <= 1'b1;
      end else begin
        pub_valid_q[k] <= 1'b0;
      end
    end
  end

  atr_sram_1r1w #(
      .DEPTH(FLOWS),
      .WIDTH($bits(param_flow_t)),
      .WRITE_FIRST(1'b1)
  ) u_param_flow (
      .clk_i  (clk),
      .re_i   (pf_re),
      .raddr_i(pf_addr),
      .rdata_o(pf_rdata),
      .we_i   (pf_we),
      .waddr_i(pf_waddr),
      .wdata_i(pub_q[0].pf)
  );

  for (genvar p = 0; p < Paths; p++) begin : gen_param_path
    atr_sram_1r1w #(
        .DEPTH(FLOWS),
        .WIDTH($bits(param_path_t)),
        .WRITE_FIRST(1'b1)
    ) u_param_path (
        .clk_i  (clk),
        .re_i   (pp_re),
        .raddr_i(pp_addr),
        .rdata_o(pp_rdata[p]),
        .we_i   (pub_valid_q[0] && pub_q[0].pp_we[p]),
        .waddr_i(pub_q[0].slot),
        .wdata_i(pub_q[0].pp[p])
    );
  end

  atr_sram_1r1w #(
      .DEPTH(FLOWS),
      .WIDTH(32),
      .WRITE_FIRST(1'b1)
  ) u_doorbell (
      .clk_i  (clk),
      .re_i   (dc_re),
      .raddr_i(dc_addr),
      .rdata_o(dc_rdata),
      .we_i   (pub_valid_q[1] && pub_q[1].dc_we),
      .waddr_i(pub_q[1].slot),
      .wdata_i(pub_q[1].dc)
  );

  atr_sram_1r1w #(
      .DEPTH(FLOWS),
      .WIDTH($bits(granted_t))
  ) u_granted (
      .clk_i  (clk),
      .re_i   (gr_re),
      .raddr_i(gr_raddr),
      .rdata_o(gr_rdata),
      .we_i   (gr_we[0]),
      .waddr_i(gr_addr),
      .wdata_i(gr_wdata[0])
  );

  // TABLE VIEW
  // Packed copies of the published tables, written with them, for the table checks. They cost
  // every cycle a pass over all flows, so the builds of the longest tests leave them out.
  localparam int unsigned ViewFlows = TABLE_CHECKS ? FLOWS : 1;

  logic [ViewFlows-1:0][PosWidth-1:0] doorbell_view = '0;
  logic [ViewFlows-1:0][Paths-1:0] eligible_view = '0;
  logic [ViewFlows-1:0][Paths-1:0][PosWidth-1:0] completed_view = '0;
  logic [ViewFlows-1:0][Paths-1:0][PosWidth-1:0] window_view = '0;
  logic [ViewFlows-1:0][Paths-1:0] probing_view = '0;
  logic [ViewFlows-1:0][Paths-1:0][ProbeSeqWidth-1:0] probe_seq_view = '0;

  if (TABLE_CHECKS) begin : gen_table_view
    always @(posedge clk) begin
      if (pub_valid_q[0] && pub_q[0].pf_we) begin
        eligible_view[pub_q[0].slot] <= pub_q[0].pf.eligible[Paths-1:0];
      end
      for (int unsigned p = 0; p < Paths; p++) begin
        if (pub_valid_q[0] && pub_q[0].pp_we[p]) begin
          completed_view[pub_q[0].slot][p] <= pub_q[0].pp[p].completed;
          window_view[pub_q[0].slot][p]    <= pub_q[0].pp[p].window;
          probing_view[pub_q[0].slot][p]   <= pub_q[0].pp[p].probing;
          probe_seq_view[pub_q[0].slot][p] <= pub_q[0].pp[p].probe_seq;
        end
      end
      if (pub_valid_q[1] && pub_q[1].dc_we) begin
        doorbell_view[pub_q[1].slot] <= pub_q[1].dc;
      end
    end
  end

  // LATENCY CHECK MARGIN
  // The longest waits counted by the latency checks of u_grant_sva (formal/atr_grant_bind.sv).
  int unsigned grant_wait_max = 0;
  int unsigned probe_wait_max = 0;

  if (PROGRESS_BOUND != 0) begin : gen_grant_wait
    always @(posedge clk) begin
      for (int unsigned s = 0; s < FLOWS; s++) begin
        for (int unsigned p = 0; p < Paths; p++) begin
          if (rst_n && 32'(u_grant_sva.gen_tables.gen_progress.wait_q[s][p]) > grant_wait_max) begin
            grant_wait_max <= 32'(u_grant_sva.gen_tables.gen_progress.wait_q[s][p]);
          end
        end
      end
    end
  end

  if (PROBE_BOUND != 0) begin : gen_probe_wait
    always @(posedge clk) begin
      for (int unsigned s = 0; s < FLOWS; s++) begin
        if (rst_n && 32'(u_grant_sva.gen_tables.gen_probe_progress.probe_wait_q[s]) > probe_wait_max) begin
          probe_wait_max <= 32'(u_grant_sva.gen_tables.gen_probe_progress.probe_wait_q[s]);
        end
      end
    end
  end

  // WHEEL CONTRACT MODEL
  // Nodes wait until their due cycle plus an optional jitter, then join their class ready
  // list. ready_o is registered, so it falls in the cycle after the pop that empties a list.
  typedef struct {
    int unsigned id;
    int unsigned slot;
    logic [31:0] due;
    int unsigned release_delay;
    int unsigned class_id;
  } node_t;

  node_t waiting[$];
  node_t ready_list[NumClasses][$];
  int current_node[FLOWS];
  int unsigned stale_nodes[FLOWS];
  int unsigned next_id = 1;
  int unsigned wheel_jitter = 0;  // release up to this many cycles after due
  int unsigned refuse_percent = 0;
  int unsigned ins_ready_percent = 100;
  int unsigned refused = 0;
  int unsigned reschedules = 0;
  logic pop_pipe_valid[POP_LATENCY];
  logic pop_pipe_live[POP_LATENCY];
  int unsigned pop_pipe_slot[POP_LATENCY];
  logic [31:0] pop_pipe_due[POP_LATENCY];

  logic [7:0] model_ready;
  logic model_ins_ready;
  logic wheel_init_done;
  logic wheel_refused;
  logic model_refused;  // answers a refused reschedule in the next cycle, as the wheel does

  // With the real wheel the model only tracks which slots hold a valid node and checks the
  // contract from the scheduler's side.
  if (REAL_WHEEL) begin : gen_wheel
    atr_wheel #(
        .Flows      (FLOWS),
        .FineSlots  (FINE_SLOTS),
        .CoarseSlots(COARSE_SLOTS)
    ) u_wheel (
        .clk_i            (clk),
        .rst_ni           (rst_n),
        .now_i            (now),
        .ins_valid_i      (ins_valid),
        .ins_ready_o      (ins_ready),
        .ins_slot_i       (ins_slot),
        .ins_due_i        (ins_due),
        .ins_class_i      (ins_class),
        .ins_resched_i    (ins_resched),
        .ready_o          (whl_ready),
        .pop_valid_i      (pop_req),
        .pop_class_i      (pop_class),
        .pop_valid_o      (pop_valid),
        .pop_live_o       (pop_live),
        .pop_slot_o       (pop_slot),
        .pop_due_o        (pop_due),
        .resched_refused_o(wheel_refused),
        .init_done_o      (wheel_init_done)
    );
  end else begin : gen_wheel_model
    assign whl_ready = model_ready;
    assign ins_ready = model_ins_ready;
    assign pop_valid = pop_pipe_valid[POP_LATENCY-1];
    assign pop_live = pop_pipe_live[POP_LATENCY-1];
    assign pop_slot = slot_t'(pop_pipe_slot[POP_LATENCY-1]);
    assign pop_due = pop_pipe_due[POP_LATENCY-1];
    assign wheel_refused = model_refused;
    assign wheel_init_done = 1'b1;
  end

  always @(posedge clk) begin
    if (REAL_WHEEL && rst_n) begin
      if (pop_req && !whl_ready[pop_class]) begin
        check(1'b0, $sformatf("pop of class %0d while ready_o is low", pop_class));
      end
      if (pop_valid && pop_live) begin
        check(current_node[pop_slot] != -1, "live pop of a slot without a valid node");
        current_node[pop_slot] = -1;
      end
      if (ins_valid && ins_ready) begin
        if (!ins_resched) begin
          check(current_node[ins_slot] == -1, $sformatf(
                "insertion of slot %0d, which holds a valid node", ins_slot));
          current_node[ins_slot] = 1;
        end else begin
          reschedules++;
          check(current_node[ins_slot] != -1, $sformatf(
                "reschedule of slot %0d, which holds no valid node", ins_slot));
        end
      end
      if (wheel_refused) refused++;
    end
  end

  // Cycles of the refusals, from either wheel
  longint unsigned refusal_cycles[$];
  int unsigned     refusal_slots[$];
  bit              refusal_retried[$];  // the slot had a kept reschedule already

  always @(posedge clk) begin
    if (rst_n && wheel_refused) begin
      refusal_cycles.push_back(cycle);
      refusal_slots.push_back(int'(u_dut.u_retire.fired_slot_q));
      refusal_retried.push_back(u_dut.u_state.kept_q[u_dut.u_retire.fired_slot_q]);
    end
  end

  // Reschedules handed to the wheel, and the cycles at which slots start to hold a kept
  // reschedule, read from the lane's kept bits. A reschedule of a slot without a kept one
  // while another slot has one is a fresh reschedule that takes a node from the kept ones.
  longint unsigned handover_cycles[$];
  int unsigned     handover_slots[$];
  bit              handover_retry[$];
  int unsigned     fresh_while_kept = 0;
  longint unsigned keep_cycles[$];
  int unsigned     keep_slots[$];

  always @(posedge clk) begin
    if (rst_n && ins_valid && ins_ready && ins_resched) begin
      handover_cycles.push_back(cycle);
      handover_slots.push_back(int'(ins_slot));
      handover_retry.push_back(u_dut.u_state.kept_q[ins_slot]);
      if (!u_dut.u_state.kept_q[ins_slot] && u_dut.u_state.kept_q != '0) fresh_while_kept++;
    end
    if (rst_n && u_dut.u_retire.kept_set_o &&
        !u_dut.u_state.kept_q[u_dut.u_retire.kept_slot_o]) begin
      keep_cycles.push_back(cycle);
      keep_slots.push_back(int'(u_dut.u_retire.kept_slot_o));
    end
  end

  // INSERTIONS AGAINST THE LATE-WRITE RULE
  // Each wheel insertion is paired with the decision that made it, and the gap that decision
  // read is compared with the PARAM_FLOW writes of its slot. An insertion in cycle T with a
  // computed due must use the gap of the last write at T - 4 or earlier, or of a later one. An
  // insertion due within 8 cycles, or a reschedule, carries no gap.
  typedef struct {
    longint unsigned retire;
    longint unsigned read;
    int unsigned     slot;
    int unsigned     gap;
    bit              resched;
  } rule_src_t;
  typedef struct {
    longint unsigned cycle;
    int unsigned     gap;
  } rule_write_t;

  bit rule_on = 1'b0;
  longint unsigned rule_cycle = 0;
  rule_write_t rule_writes[int unsigned][$];
  int unsigned rule_read_slot[longint unsigned];
  int unsigned rule_read_gap[longint unsigned];
  rule_src_t rule_queue[$];
  int unsigned rule_checked = 0;
  int unsigned rule_at_once = 0;
  int unsigned rule_failed = 0;
  int unsigned rule_unpaired = 0;
  int unsigned rule_late = 0;  // waited past a write after the read and by T - 4

  function automatic void rule_check(rule_src_t src, longint unsigned at);
    int ahead;
    int required;
    bit fits;
    bit late;
    string gaps;
    ahead = int'($signed(ins_due - now));
    if (src.slot != 32'(ins_slot)) begin
      rule_unpaired++;
      return;
    end
    if (!rule_writes.exists(src.slot)) return;
    late = 1'b0;
    foreach (rule_writes[src.slot][i]) begin
      if (rule_writes[src.slot][i].cycle > src.read && rule_writes[src.slot][i].cycle + 4 <= at)
        late = 1'b1;
    end
    if (late && at > src.retire) rule_late++;
    if (src.resched || ins_resched || ahead <= 8) begin
      rule_at_once++;
      return;
    end
    required = -1;
    foreach (rule_writes[src.slot][i]) begin
      if (rule_writes[src.slot][i].cycle + 4 <= at) required = i;
    end
    if (required < 0) return;
    fits = 1'b0;
    gaps = "";
    foreach (rule_writes[src.slot][i]) begin
      if (i < required || rule_writes[src.slot][i].cycle > at) continue;
      gaps = {gaps, $sformatf(" %0d@%0d", rule_writes[src.slot][i].gap,
                              rule_writes[src.slot][i].cycle)};
      if (rule_writes[src.slot][i].gap == src.gap) fits = 1'b1;
    end
    rule_checked++;
    if (!fits) begin
      rule_failed++;
      if (rule_failed <= 16) begin
        check(1'b0, $sformatf("slot %0d: insertion at %0d, %0d ahead, uses gap %0d read at %0d and retired at %0d; writes allowed (gap@cycle):%s",
                              src.slot, at, ahead, src.gap, src.read, src.retire, gaps));
      end
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n || !rule_on) begin
      rule_queue.delete();
      rule_read_slot.delete();
      rule_read_gap.delete();
    end else begin
      rule_src_t src;
      rule_cycle++;
      if (pf_we) rule_writes[32'(pf_waddr)].push_back('{cycle: rule_cycle, gap: 32'(pub_q[0].pf.gap)});
      if (pf_re) rule_read_slot[rule_cycle] = 32'(pf_addr);
      if (rule_read_slot.exists(rule_cycle - 1)) rule_read_gap[rule_cycle-1] = 32'(pf_rdata.gap);
      if (rule_read_slot.exists(rule_cycle - 12)) begin
        rule_read_slot.delete(rule_cycle - 12);
        if (rule_read_gap.exists(rule_cycle - 12)) rule_read_gap.delete(rule_cycle - 12);
      end
      src = '{retire: rule_cycle, read: rule_cycle - 4, slot: 32'(u_dut.s5_q.slot), gap: 0,
              resched: u_dut.u_retire.resched_now};
      if (u_dut.u_retire.insert_direct || u_dut.u_retire.insert_queue) begin
        if (!rule_read_slot.exists(rule_cycle - 4) || rule_read_slot[rule_cycle-4] != src.slot ||
            !rule_read_gap.exists(rule_cycle - 4)) begin
          rule_unpaired++;
        end else begin
          src.gap = rule_read_gap[rule_cycle-4];
        end
      end
      if (u_dut.u_retire.insert_queue) rule_queue.push_back(src);
      if (u_dut.u_retire.ins_fifo_valid) begin
        if (ins_valid && ins_ready) begin
          if (rule_queue.size() == 0) rule_unpaired++;
          else rule_check(rule_queue.pop_front(), rule_cycle);
        end else if (u_dut.u_retire.head_drop || u_dut.u_retire.head_defer) begin
          if (rule_queue.size() > 0) void'(rule_queue.pop_front());
        end
      end else if (ins_valid && ins_ready) begin
        if (u_dut.u_retire.insert_direct) rule_check(src, rule_cycle);
        else rule_unpaired++;
      end
    end
  end

  function automatic void wheel_reset();
    waiting.delete();
    for (int c = 0; c < NumClasses; c++) ready_list[c].delete();
    for (int s = 0; s < FLOWS; s++) begin
      current_node[s] = -1;
      stale_nodes[s]  = 0;
    end
  endfunction

  always @(posedge clk) begin
    logic [7:0] ready_next;
    logic popped_valid;
    logic popped_live;
    int unsigned popped_slot;
    logic [31:0] popped_due;
    logic refusing;

    refusing = 1'b0;
    popped_valid = 1'b0;
    popped_live  = 1'b0;
    popped_slot  = 0;
    popped_due   = '0;
    if (!rst_n) begin
      wheel_reset();
    end else if (!REAL_WHEEL) begin
      // pop
      if (pop_req) begin
        if (!whl_ready[pop_class] || ready_list[pop_class].size() == 0) begin
          check(1'b0, $sformatf("pop of class %0d while its list is empty", pop_class));
        end else begin
          node_t n;
          n = ready_list[pop_class].pop_front();
          popped_valid = 1'b1;
          popped_slot = n.slot;
          popped_due = n.due;
          popped_live = current_node[n.slot] == int'(n.id);
          if (popped_live) current_node[n.slot] = -1;
          else stale_nodes[n.slot]--;
        end
      end

      // insertion
      if (ins_valid && ins_ready) begin
        node_t n;
        bit accept;
        accept = 1'b1;
        if (!ins_resched) begin
          check(current_node[ins_slot] == -1, $sformatf(
                "insertion of slot %0d, which holds a valid node", ins_slot));
        end else begin
          reschedules++;
          check(current_node[ins_slot] != -1, $sformatf(
                "reschedule of slot %0d, which holds no valid node", ins_slot));
          if (stale_nodes[ins_slot] >= 3 || $urandom_range(99) < refuse_percent) begin
            accept = 1'b0;
            refusing = 1'b1;
            refused++;
          end else begin
            stale_nodes[ins_slot]++;
          end
        end
        if (accept) begin
          n.id = next_id++;
          n.slot = 32'(ins_slot);
          n.due = ins_due;
          n.class_id = 32'(ins_class);
          n.release_delay = (wheel_jitter == 0) ? 0 : $urandom_range(wheel_jitter);
          current_node[ins_slot] = int'(n.id);
          waiting.push_back(n);
        end
      end

      // release of due nodes
      for (int i = 0; i < waiting.size(); i++) begin
        if ($signed(now - waiting[i].due - waiting[i].release_delay) >= 0) begin
          ready_list[waiting[i].class_id].push_back(waiting[i]);
          waiting.delete(i);
          i--;
        end
      end
    end

    for (int c = 0; c < NumClasses; c++) ready_next[c] = ready_list[c].size() > 0;
    model_ready <= rst_n ? ready_next : '0;
    model_ins_ready <= rst_n && ($urandom_range(99) < ins_ready_percent);
    model_refused <= rst_n && refusing;
    pop_pipe_valid[0] <= popped_valid;
    pop_pipe_live[0] <= popped_live;
    pop_pipe_slot[0] <= popped_slot;
    pop_pipe_due[0] <= popped_due;
    for (int i = 1; i < POP_LATENCY; i++) begin
      pop_pipe_valid[i] <= rst_n && pop_pipe_valid[i-1];
      pop_pipe_live[i]  <= pop_pipe_live[i-1];
      pop_pipe_slot[i]  <= pop_pipe_slot[i-1];
      pop_pipe_due[i]   <= pop_pipe_due[i-1];
    end
  end

  // REFERENCE MODEL AND GRANT LOG
  atr_model model;

  typedef struct {
    longint unsigned cycle;
    int unsigned flow;
    int unsigned gen;
    int unsigned budget;
    logic [31:0] now;
  } grant_rec_t;

  grant_rec_t grants[$];
  longint unsigned modify_until[FLOWS];
  bit [3:0] modify_old_profile[FLOWS];
  grant_rec_t grants_of[FLOWS][$];
  int unsigned grant_total = 0;
  longint unsigned granted_bytes_class[NumClasses];
  int unsigned gnt_ready_percent = 100;
  bit gnt_stall = 1'b0;
  longint unsigned last_pop_cycle[FLOWS];
  int unsigned watch_slot = 0;
  int unsigned round_trip_min = 1000;
  int unsigned round_trip_max = 0;
  bit round_trip_on = 1'b0;

  // PATH REFERENCE
  // Path choice, probe grants and timer arming of the flows under test, written from the
  // specification. The scenarios change the published values of such a flow only while it is
  // settled, so every decision sees the values held here.
  typedef struct {
    bit on;
    int unsigned npaths;
    bit [7:0] eligible;
    int credit[8];
    int unsigned share[8];
    bit [1:0] score[8];
    int unsigned granted[8];
    int unsigned completed[8];
    int unsigned window[8];
    bit probing[8];
    bit [1:0] probe_seq[8];
    bit [1:0] sent[8];
    int unsigned data_grants[8];
    int unsigned probe_grants[8];
  } path_ref_t;

  typedef struct {
    int unsigned slot;
    int unsigned path;
    logic [31:0] time_ns;
  } arm_rec_t;

  path_ref_t path_ref[FLOWS];
  arm_rec_t arm_queue[FLOWS][$];
  int unsigned arms_checked = 0;
  int unsigned probes_total = 0;
  int unsigned probe_counts = 0;
  int unsigned probes_from_pop = 0;
  int unsigned probes_from_wake = 0;
  int unsigned owner_issues = 0;  // commands and spill ops issued on scheduled slots
  int unsigned probes_from_resched = 0;
  int unsigned owner_ops = 0;  // attention ops issued on a scheduled flow

  // Open below the window plus one packet of the flow's profile, with the sum taken without wrap
  function automatic bit path_open(int unsigned flow, int unsigned p);
    int unsigned inflight;
    longint unsigned allowance;
    inflight = path_ref[flow].granted[p] - path_ref[flow].completed[p];
    allowance = 64'(path_ref[flow].window[p]) +
                (64'd1 << m_mtu_log2_eff(model.active[model.flows[flow].profile]));
    return path_ref[flow].eligible[p] && p < path_ref[flow].npaths && 64'(inflight) < allowance;
  endfunction

  function automatic int credit_clamp(int x);
    if (x > 2047) return 2047;
    if (x < -2048) return -2048;
    return x;
  endfunction

  function automatic void ref_data_grant(grant_desc_t g);
    int unsigned flow;
    int unsigned want;
    int unsigned total;
    bit found;
    flow = 32'(g.flow);
    if (flow >= FLOWS || !path_ref[flow].on) return;
    want = 0;
    if (PATH_EN) begin
      int best;
      found = 1'b0;
      total = 0;
      best  = 0;
      for (int unsigned p = 0; p < Paths; p++) begin
        if (path_open(flow, p)) begin
          path_ref[flow].credit[p] = credit_clamp(path_ref[flow].credit[p] +
                                                  int'(path_ref[flow].share[p]));
          total += path_ref[flow].share[p];
          if (!found || path_ref[flow].credit[p] > best) begin
            best  = path_ref[flow].credit[p];
            want  = p;
            found = 1'b1;
          end
        end
      end
      check(found, $sformatf("flow %0d: data grant with no open path", flow));
      path_ref[flow].credit[want] = credit_clamp(path_ref[flow].credit[want] - int'(total));
    end else begin
      check(path_open(flow, 0), $sformatf("flow %0d: data grant with path 0 closed", flow));
    end
    check(32'(g.path) == want, $sformatf("flow %0d: data grant on path %0d, expected %0d", flow,
                                         g.path, want));

    // A grant that finds its path empty arms the timer, and was retired before it left.
    if (path_ref[flow].granted[want] == path_ref[flow].completed[want]) begin
      if (arm_queue[flow].size() == 0) begin
        check(1'b0, $sformatf("flow %0d: grant on empty path %0d without arming", flow, want));
      end else begin
        arm_rec_t a;
        a = arm_queue[flow].pop_front();
        check(a.path == want, $sformatf("flow %0d: armed for path %0d, granted on %0d", flow,
                                        a.path, want));
        arms_checked++;
      end
    end else begin
      check(arm_queue[flow].size() == 0, $sformatf(
            "flow %0d: timer armed by a grant on path %0d with bytes in flight", flow, want));
    end
    path_ref[flow].granted[want] += 32'(g.budget);
    path_ref[flow].data_grants[want]++;
  endfunction

  function automatic void ref_probe_grant(grant_desc_t g);
    int unsigned flow;
    int want;
    flow = 32'(g.flow);
    want = -1;
    check(PATH_EN, "probe grant without the path unit");
    if (flow >= FLOWS || !path_ref[flow].on) begin
      check(1'b0, $sformatf("probe grant for flow %0d, which has no probe request", flow));
      return;
    end
    for (int p = int'(Paths) - 1; p >= 0; p--) begin
      if (path_ref[flow].probing[p] && path_ref[flow].probe_seq[p] != path_ref[flow].sent[p]) begin
        want = p;
      end
    end
    check(want >= 0 && 32'(g.path) == 32'(want), $sformatf(
          "flow %0d: probe grant on path %0d, expected %0d", flow, g.path, want));
    check(g.budget == '0, "probe grant has budget 0");
    check(g.entropy == model.flows[flow].seed + 16'(g.path), "probe grant carries the entropy");
    check(g.gen == model.flows[flow].gen, "probe grant carries the generation");
    path_ref[flow].sent[g.path] = path_ref[flow].probe_seq[g.path];
    path_ref[flow].probe_grants[g.path]++;
    probes_total++;
  endfunction

  always @(posedge clk) begin
    if (rst_n && arm_valid) begin
      arm_rec_t a;
      int unsigned paths_written;
      paths_written = 0;
      a.slot = 32'(arm_slot);
      a.time_ns = arm_time;
      a.path = 0;
      for (int unsigned p = 0; p < Paths; p++) begin
        if (gr_we[p] && gr_wdata[p].start_ns == arm_time) begin
          a.path = p;
          paths_written++;
        end
      end
      check(paths_written == 1 && gr_addr == arm_slot, "arming with the GRANTED start write");
      check(arm_time <= time_ns[31:0] && arm_time + 32'd20 >= time_ns[31:0],
            $sformatf("arm time %0d at time %0d", arm_time, time_ns[31:0]));
      if (path_ref[a.slot].on) arm_queue[a.slot].push_back(a);
    end
    if (rst_n && u_dut.s0_valid && u_dut.s0_op.kind == atr_sched_pkg::SchedResched) owner_ops++;
    if (rst_n && u_dut.s0_valid && u_dut.s0_op.found == RunScheduled &&
        u_dut.s0_op.kind inside {atr_sched_pkg::SchedCommand, atr_sched_pkg::SchedEvict,
                                 atr_sched_pkg::SchedInstall}) begin
      owner_issues++;
    end
    if (rst_n && u_dut.s5_valid_q && u_dut.s5_result_q.desc.probe) begin
      case (u_dut.s5_q.kind)
        atr_sched_pkg::SchedPop: probes_from_pop++;
        atr_sched_pkg::SchedWake: probes_from_wake++;
        default: probes_from_resched++;
      endcase
    end
  end

  always @(posedge clk) begin
    gnt_ready <= rst_n && !gnt_stall && ($urandom_range(99) < gnt_ready_percent);
    if (rst_n && gnt_valid && gnt_ready && gnt_data.probe) begin
      ref_probe_grant(gnt_data);
      check(cnt_inc[CntProbeGrants] && !cnt_inc[CntGrants] && !cnt_inc[CntGrantBytesLow] &&
                grant_bytes == '0, "probe grant counters");
      probe_counts++;
    end else if (rst_n && gnt_valid && gnt_ready) begin
      string err;
      grant_rec_t r;
      err = model.grant(gnt_data, time_ns);
      // A modify reaches the grant lane after the reference has taken it, so a grant decided
      // before the modify op passed may still use the old profile.
      if (err != "" && 32'(gnt_data.flow) < FLOWS && cycle <= modify_until[slot_t'(gnt_data.flow)] &&
          model.flows.exists(
              32'(gnt_data.flow)
          )) begin
        bit [3:0] current_profile;
        current_profile = model.flows[32'(gnt_data.flow)].profile;
        model.flows[32'(gnt_data.flow)].profile = modify_old_profile[slot_t'(gnt_data.flow)];
        err = model.grant(gnt_data, time_ns);
        model.flows[32'(gnt_data.flow)].profile = current_profile;
      end
      check(err == "", $sformatf("grant flow %0d at %0d: %s", gnt_data.flow, cycle, err));
      r.cycle = cycle;
      r.flow = 32'(gnt_data.flow);
      r.gen = 32'(gnt_data.gen);
      r.budget = 32'(gnt_data.budget);
      r.now = now;
      grants.push_back(r);
      if (r.flow < FLOWS) grants_of[r.flow].push_back(r);
      if (race_debug) $display("grant flow %0d budget %0d at %0d", r.flow, r.budget, cycle);
      grant_total++;
      if (model.flows.exists(r.flow)) begin
        granted_bytes_class[model.flows[r.flow].class_id] += 64'(r.budget);
      end
      check(cnt_inc[CntGrants] && cnt_inc[CntGrantBytesLow] && !cnt_inc[CntProbeGrants] &&
                grant_bytes == gnt_data.budget, "grant counters");
      ref_data_grant(gnt_data);
    end else if (rst_n && (cnt_inc[CntGrants] || cnt_inc[CntProbeGrants] || grant_bytes != '0))
    begin
      check(1'b0, "grant counter without a grant");
    end
    if (rst_n && pop_valid && pop_live && round_trip_on && 32'(pop_slot) == watch_slot) begin
      int unsigned gap_cycles;
      gap_cycles = int'(cycle - last_pop_cycle[watch_slot]);
      if (last_pop_cycle[watch_slot] != 0) begin
        if (gap_cycles < round_trip_min) round_trip_min = gap_cycles;
        if (gap_cycles > round_trip_max) round_trip_max = gap_cycles;
      end
      last_pop_cycle[watch_slot] = cycle;
    end
  end

  // RACE TRIGGER
  // An armed item is published a set number of cycles after the next live pop of its slot, so
  // it lands while the decision on that pop is in the pipeline. With race_on_due the count
  // starts two cycles before the due time of the slot's last insertion instead, so the publish
  // can also land before or in the cycle the pop issues.
  bit race_on_due = 1'b0;
  logic [31:0] race_due = '0;
  int unsigned race_at_issue = 0;  // publishes written in the issue cycle of their own slot
  bit race_armed = 1'b0;
  int unsigned race_countdown = 0;
  bit race_counting = 1'b0;
  pub_t race_item;
  int unsigned race_port = 0;
  int unsigned race_fired = 0;
  bit race_debug = 1'b0;
  int unsigned race_in_pipeline = 0;  // fired while the decision was still in the pipeline
  bit race_path = 1'b0;  // the reference takes a path publish only when it fires
  int unsigned race_completed;
  int unsigned race_window;

  always @(posedge clk) begin
    if (ins_valid && ins_ready && ins_slot == race_item.slot) race_due <= ins_due;
    if (race_armed && !race_counting &&
        (race_on_due ? $signed(now - race_due) >= -2 && u_dut.u_state.state_q[race_item.slot] ==
         RunScheduled : pop_valid && pop_live && pop_slot == race_item.slot)) begin
      race_counting <= 1'b1;
    end
    for (int k = 0; k < 2; k++) begin
      if (pub_valid_q[k] && u_dut.s0_valid && u_dut.s0_op.slot == pub_q[k].slot &&
          pub_q[k].slot == race_item.slot) begin
        race_at_issue++;
      end
    end
    if (race_counting) begin
      if (race_countdown == 0) begin
        pub_queue[race_port].push_back(race_item);
        if (race_path) begin
          model.flows[32'(race_item.slot)].completed[0] = race_completed;
          model.set_window(model.flows[32'(race_item.slot)], 0, race_window, time_ns);
        end
        race_counting <= 1'b0;
        race_armed <= 1'b0;
        race_fired++;
        if (u_dut.u_state.state_q[race_item.slot] == RunPipeline) race_in_pipeline++;
        if (race_debug) $display("race fired at %0d slot %0d", cycle, race_item.slot);
      end else begin
        race_countdown--;
      end
    end
  end

  // COMMANDS AND COMPLETIONS
  int unsigned cmd_npaths = 1;
  logic [MaxPaths-1:0][WeightWidth-1:0] cmd_weight = '0;
  cmd_pass_t cmd_queue[$];
  spill_op_t cmd_spill_queue[$];  // beside every entry of cmd_queue
  cpl_t cpl_expect[$];
  int unsigned cpl_seen = 0;
  int unsigned cpl_ready_percent = 100;
  longint unsigned destroy_cpl_cycle[FLOWS];  // the lane's last destroy completion of a slot

  longint unsigned destroy_retire_cycle = 0;  // the lane's last destroy retire

  always @(posedge clk) begin
    if (rst_n && u_dut.s5_valid_q && u_dut.s5_q.kind == SchedCommand &&
        u_dut.s5_q.cmd.cmd.op == CmdDestroy) begin
      destroy_retire_cycle = cycle;
    end
    if (!rst_n) begin
      cmd_valid <= 1'b0;
    end else if (!cmd_valid || cmd_ready) begin
      if (cmd_queue.size() > 0) begin
        cmd_data  <= cmd_queue.pop_front();
        cmd_spill <= cmd_spill_queue.pop_front();
        cmd_valid <= 1'b1;
      end else begin
        cmd_valid <= 1'b0;
      end
    end
    cpl_ready <= rst_n && ($urandom_range(99) < cpl_ready_percent);
    if (rst_n && cpl_valid && cpl_ready) begin
      cpl_seen++;
      if (cpl_expect.size() == 0) begin
        check(1'b0, "completion without a command");
      end else begin
        cpl_t e;
        e = cpl_expect.pop_front();
        check(cpl_data == e, $sformatf("completion %p, expected %p", cpl_data, e));
        if (e.op == CmdDestroy && e.status == CplOk) begin
          model.command_done(32'(e.flow));
          if (32'(e.flow) < FLOWS) destroy_cpl_cycle[32'(e.flow)] = cycle;
        end
      end
    end
  end

  // SPILL RECORDS
  // Evict beats are gathered into a record with random back-pressure. Install beats leave a
  // queue with random gaps.
  logic [RecordBits-1:0] evict_flat;
  int unsigned evict_next_beat = 0;
  int unsigned evict_seen = 0;
  spill_record_t evict_last_record;
  logic [2:0] evict_last_entry;
  bit evict_last_work;
  int unsigned evict_ready_percent = 100;
  spill_install_beat_t install_beats[$];
  int unsigned install_percent = 100;

  always @(posedge clk) begin
    evict_beat_ready <= rst_n && ($urandom_range(99) < evict_ready_percent);
    if (!rst_n) begin
      evict_next_beat = 0;
    end else if (evict_beat_valid && evict_beat_ready) begin
      check(32'(evict_beat.beat) == evict_next_beat, $sformatf(
            "evict beat %0d, expected %0d", evict_beat.beat, evict_next_beat));
      check(evict_next_beat == 0 || evict_beat.entry == evict_last_entry,
            "one write-back entry per record");
      check(!evict_beat.work || evict_next_beat == RecordBeats - 1, "work flag on the last beat");
      evict_flat[evict_next_beat*256+:256] = evict_beat.data;
      evict_last_entry = evict_beat.entry;
      if (evict_next_beat == RecordBeats - 1) begin
        evict_last_record = spill_record_t'(evict_flat);
        evict_last_work = evict_beat.work;
        evict_seen++;
        evict_next_beat = 0;
      end else begin
        evict_next_beat++;
      end
    end
    if (!rst_n) begin
      install_valid <= 1'b0;
    end else if (!install_valid || install_ready) begin
      if (install_beats.size() > 0 && $urandom_range(99) < install_percent) begin
        install_beat  <= install_beats.pop_front();
        install_valid <= 1'b1;
      end else begin
        install_valid <= 1'b0;
      end
    end
  end

  // HELPERS
  function automatic profile_t rate_profile(logic [31:0] rate, int unsigned quantum_log2,
                                            int unsigned burst);
    profile_t p;
    p = '0;
    p.valid = 1'b1;
    p.mtu_log2 = 4'd12;
    p.quantum_log2 = 5'(quantum_log2);
    p.srtt_shift = 3'd3;
    p.clamp_shift = 3'd2;
    p.alpha_shift = 4'd4;
    p.ai = 16'd256;
    p.beta = 8'd128;
    p.target_ns = 24'd2000;
    p.wnd_init = 24'hFF_FFFF;
    p.wnd_floor = 24'd256;
    p.wnd_ceil = 24'hFF_FFFF;
    p.init_rtt_ns = 24'd10000;
    p.rate_min = rate;
    p.rate_max = rate;
    p.min_window_ns = 32'd1_000_000;
    p.burst_cycles = 24'(burst);
    return p;
  endfunction

  task automatic set_profile(int unsigned index, profile_t p);
    model.active[index] = p;
    model.shadow[index] = p;
    profiles[index] = p;
  endtask

  task automatic tick(int unsigned n = 1);
    repeat (n) @(posedge clk);
  endtask

  task automatic drain_publishers();
    while (pub_queue[0].size() > 0 || pub_queue[1].size() > 0 || pub_valid_q != '0) tick();
  endtask

  task automatic wait_cpl();
    int unsigned guard;
    guard = 0;
    while ((cmd_queue.size() > 0 || cmd_valid || cpl_expect.size() > 0) && guard < 10000) begin
      tick();
      guard++;
    end
    check(guard < 10000, "command completion within 10000 cycles");
  endtask

  task automatic command(cmd_op_e op, int unsigned flow, int unsigned gen, int unsigned profile,
                         int unsigned class_id, bit wait_done = 1'b1);
    cmd_t c;
    cmd_result_t r;
    cmd_pass_t pass;
    pub_t item;
    c = '0;
    c.op = op;
    c.flow = 16'(flow);
    c.gen = 8'(gen);
    c.profile = 4'(profile);
    c.class_id = 3'(class_id);
    c.npaths = 4'(cmd_npaths);
    c.weight = cmd_weight;
    c.tag = 8'(flow + gen);
    c.entropy = 16'(flow * 7);
    if (op == CmdModify && model.is_live(flow)) begin
      modify_old_profile[flow] = model.flows[flow].profile;
      modify_until[flow] = 64'hFFFF_FFFF_FFFF_FFFF;
    end
    r = model.command(c, time_ns, time_ns);
    if (r.writes) begin
      item = '0;
      item.slot = slot_t'(flow);
      item.pf_we = 1'b1;
      item.pf = r.pf;
      for (int p = 0; p < int'(Paths); p++) begin
        item.pp_we[p] = r.pp_valid[p];
        item.pp[p] = r.pp[p];
      end
      pub_queue[0].push_back(item);
      if (op == CmdCreate) begin
        item = '0;
        item.slot = slot_t'(flow);
        item.dc_we = 1'b1;
        pub_queue[1].push_back(item);
      end
    end
    drain_publishers();
    pass.cmd = c;
    pass.status = r.cpl.status;
    cmd_queue.push_back(pass);
    cmd_spill_queue.push_back('0);
    cpl_expect.push_back(r.cpl);
    if (wait_done) begin
      wait_cpl();
      if (op == CmdModify && flow < FLOWS) modify_until[flow] = cycle + 64;
    end
  endtask

  // Doorbell: the producer count moves ahead by the given bytes.
  task automatic doorbell(int unsigned flow, int unsigned bytes, bit race = 1'b0);
    db_desc_t d;
    pub_t item;
    int unsigned lane;
    d = '0;
    d.flow = 16'(flow);
    d.gen = model.flows[flow].gen;
    d.count = model.flows[flow].prod + bytes;
    lane = model.doorbell(d);
    if (lane == 32'(CntDoorbells)) begin
      item = '0;
      item.slot = slot_t'(flow);
      item.dc_we = 1'b1;
      item.dc = d.count;
      item.wake = 4'b0101;  // idle and in pipeline
      if (race) begin
        race_path  = 1'b0;
        race_item  = item;
        race_port  = 1;
        race_armed = 1'b1;
      end else begin
        pub_queue[1].push_back(item);
      end
    end
  endtask

  // Event-lane publish of path 0: completed bytes and window.
  task automatic publish_path(int unsigned flow, int unsigned completed, int unsigned window,
                              bit race = 1'b0);
    pub_t item;
    atr_model_flow f;
    f = model.flows[flow];
    item = '0;
    item.slot = slot_t'(flow);
    item.pp_we[0] = 1'b1;
    item.pp[0] = model.path_params(f, 0);
    item.pp[0].completed = completed;
    item.pp[0].window = window;
    item.wake = 4'b1100;  // blocked and in pipeline
    race_path = race;
    if (race) begin
      race_completed = completed;
      race_window = window;
      race_item = item;
      race_port = 0;
      race_armed = 1'b1;
    end else begin
      f.completed[0] = completed;
      model.set_window(f, 0, window, time_ns);
      pub_queue[0].push_back(item);
    end
  endtask

  // Event-lane publish of a new gap, with attention for a scheduled flow when it fell by more
  // than a quarter.
  task automatic publish_gap(int unsigned flow, int unsigned gap);
    pub_t item;
    atr_model_flow f;
    bit fell;
    f = model.flows[flow];
    fell = 64'(gap) * 4 < 64'(f.gap) * 3;
    f.gap = gap;
    item = '0;
    item.slot = slot_t'(flow);
    item.pf_we = 1'b1;
    item.pf = model.flow_params(f);
    item.wake = fell ? 4'b1110 : 4'b1100;
    pub_queue[0].push_back(item);
  endtask

  function automatic int unsigned flow_grants(int unsigned flow, ref grant_rec_t out[$]);
    out = grants_of[flow];
    return out.size();
  endfunction

  task automatic wait_grants(int unsigned flow, int unsigned count, longint unsigned limit);
    longint unsigned start;
    start = cycle;
    while (grants_of[flow].size() < count && cycle - start < limit) tick(16);
    check(
        grants_of[flow].size() >= count, $sformatf(
        "flow %0d: %0d of %0d grants within %0d cycles", flow, grants_of[flow].size(), count, limit
        ));
  endtask

  task automatic wait_state(int unsigned flow, run_state_e state, int unsigned limit);
    int unsigned n;
    n = 0;
    while (u_dut.u_state.state_q[flow] != state && n < limit) begin
      tick();
      n++;
    end
    check(n < limit, $sformatf("flow %0d reaches run state %s", flow, state.name()));
  endtask

  // Pacing of one flow's grants: spacing within 8 cycles of budget x gap, and the long-run
  // rate within 0.1 percent.
  task automatic check_pacing(string name, grant_rec_t list[$], int unsigned first,
                              int unsigned gap);
    real expected_total;
    real actual_total;
    real error;
    int unsigned worst;
    int unsigned bad;
    expected_total = 0.0;
    worst = 0;
    bad = 0;
    for (int unsigned i = first + 1; i < list.size(); i++) begin
      real expected;
      real spacing;
      real diff;
      expected = real'(list[i-1].budget) * real'(gap) / 16777216.0;
      spacing = real'(list[i].cycle - list[i-1].cycle);
      diff = (spacing > expected) ? spacing - expected : expected - spacing;
      if (diff > 8.0) bad++;
      if (int'(diff) > int'(worst)) worst = int'(diff);
      expected_total += expected;
    end
    actual_total = real'(list[list.size()-1].cycle - list[first].cycle);
    error = (actual_total - expected_total) / expected_total;
    $display("%s: %0d grants, %0.1f cycles apart, rate error %0.5f%%, worst spacing error %0d",
             name, list.size() - first, expected_total / real'(list.size() - first - 1),
             error * 100.0, worst);
    check(bad == 0, $sformatf("%s: %0d spacings off by more than 8 cycles", name, bad));
    check(error < 0.001 && error > -0.001, $sformatf("%s: rate error %f", name, error));
  endtask

  // SCENARIOS
  `include "sched_scenarios.svh"

  // MAIN
  initial begin
    string name;
    model = new(SlotWidth, Paths, SlotWidth, 1'b0, PATH_EN);
    // The bench writes PARAM_FLOW scores the model does not compute, and checks the path of
    // every data grant with its own reference, so the model only books the credits.
    model.swrr_strict = 1'b0;
    for (int p = 0; p < NumProfiles; p++) profiles[p] = '0;
    cfg = '0;
    cfg.clock_scale = ClockScaleReset;
    for (int c = 0; c < NumClasses; c++) cfg.class_quantum[c] = ClassQuantumReset;
    model.cfg = cfg;
    for (int s = 0; s < FLOWS; s++) begin
      last_pop_cycle[s] = 0;
      modify_until[s]   = 0;
      destroy_cpl_cycle[s] = 0;
    end
    for (int c = 0; c < NumClasses; c++) granted_bytes_class[c] = 0;
    gnt_stall = 1'b0;
    if (!$value$plusargs("test=%s", name)) name = "rate";
    race_debug = $test$plusargs("debug");

    tick(3);
    rst_n <= 1'b1;
    reset_checks();
    run_scenario(name);
    report();
  end

  initial begin
    wait (cycle >= Watchdog);
    watchdog_expired("tb_atr_sched", 32'(Watchdog));
  end

endmodule
