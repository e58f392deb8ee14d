// Flow ownership, wake and grant latency checks of the grant lane, bound into atr_sched.
module atr_grant_sva
  import atr_pkg::*;
  import atr_sched_pkg::*;
#(
    parameter  int unsigned Flows         = 16,
    parameter  int unsigned Paths         = 2,
    parameter  bit          CheckTables   = 1'b0,  // table contents are connected
    parameter  int unsigned ProgressBound = 0,  // 0 leaves the grant latency check out
    parameter  int unsigned ProbeBound    = 0,  // 0 leaves the probe latency check out
    localparam int unsigned FlowSlotWidth = $clog2(Flows),
    localparam int unsigned TableFlows    = CheckTables ? Flows : 1,
    localparam int unsigned WaitWidth     = 8,
    localparam int unsigned PathIdxWidth  = (Paths > 1) ? $clog2(Paths) : 1
) (
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input logic        [         CycleWidth-1:0] now_i,
    input logic                                  m_gnt_tvalid_o,
    input logic                                  m_gnt_tready_i,
    input grant_desc_t                           m_gnt_tdata_o,
    input logic                                  whl_ins_valid_o,
    input logic                                  whl_ins_ready_i,
    input logic        [      FlowSlotWidth-1:0] whl_ins_slot_o,
    input logic                                  whl_ins_resched_o,
    input logic                                  whl_pop_valid_i,
    input logic                                  whl_pop_live_i,
    input logic        [      FlowSlotWidth-1:0] whl_pop_slot_i,
    // internal
    input run_state_e  [              Flows-1:0] state_i,           // run state flops
    input logic        [              Flows-1:0] attn_i,            // attention bitmap
    input logic                                  touch_busy_i,      // a touch holds touch_slot_i
    input logic        [      FlowSlotWidth-1:0] touch_slot_i,
    input logic                                  retire_i,
    input logic        [      FlowSlotWidth-1:0] retire_slot_i,
    input logic                                  retire_insert_i,   // first insertion at retire
    input logic                                  pace_we_i,
    input pace_flow_t                            pace_flow_i,
    input logic        [Paths-1:0][PosWidth-1:0] pace_granted_i,    // G per path
    // published tables, read straight from their arrays
    input logic        [TableFlows-1:0][PosWidth-1:0] doorbell_i,
    input logic        [TableFlows-1:0][   Paths-1:0] eligible_i,
    input logic        [TableFlows-1:0][Paths-1:0][PosWidth-1:0] completed_i,
    input logic        [TableFlows-1:0][Paths-1:0][PosWidth-1:0] window_i,
    input logic        [TableFlows-1:0][   Paths-1:0] probing_i,
    input logic        [TableFlows-1:0][Paths-1:0][ProbeSeqWidth-1:0] probe_seq_i,
    input profile_t                              profile_i [NumProfiles]
);

  // NODE TRACKING
  // A slot owns a node from the retire that queues its first insertion. The node is pending
  // until the wheel takes the insertion and outstanding until a live pop returns it. A
  // reschedule keeps the slot at one live node whether the wheel takes it or refuses it.
  logic fresh_take, live_pop, retire_fresh;
  logic [Flows-1:0] node_q, pend_q;

  assign fresh_take   = whl_ins_valid_o && whl_ins_ready_i && !whl_ins_resched_o;
  assign live_pop     = whl_pop_valid_i && whl_pop_live_i;
  assign retire_fresh = retire_i && retire_insert_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      node_q <= '0;
      pend_q <= '0;
    end else begin
      if (retire_fresh) begin
        pend_q[retire_slot_i] <= 1'b1;
      end
      if (fresh_take) begin
        pend_q[whl_ins_slot_o] <= 1'b0;
      end
      if (live_pop) begin
        node_q[whl_pop_slot_i] <= 1'b0;
      end
      if (fresh_take) begin
        node_q[whl_ins_slot_o] <= 1'b1;
      end
    end
  end

  logic [Flows-1:0] scheduled, owned, in_pipeline;

  always_comb begin
    for (int unsigned s = 0; s < Flows; s++) begin
      scheduled[s]   = state_i[s] == RunScheduled;
      in_pipeline[s] = state_i[s] == RunPipeline;
    end
  end

  assign owned = node_q | pend_q;

  // TABLE CHECKS
  // Only a harness that holds the published tables can tell whether a flow has backlog and
  // an open path, so these checks are left out otherwise.
  logic [Flows-1:0] stuck, overdue, probe_overdue;

  if (CheckTables) begin : gen_tables
    // PACE SHADOW
    // The checker keeps its own copy of the PACE fields it needs, taken from the writes.
    logic [Flows-1:0] live_q;
    logic [Flows-1:0][3:0] npaths_q;
    logic [Flows-1:0][ProfileWidth-1:0] profile_q;
    logic [Flows-1:0][PosWidth-1:0] flow_granted_q;
    logic [Flows-1:0][Paths-1:0][PosWidth-1:0] path_granted_q;
    logic [Flows-1:0][CycleWidth-1:0] due_q;
    logic [Flows-1:0][Paths-1:0][ProbeSeqWidth-1:0] sent_q;  // probe_seq at the last probe
    logic probe_taken, create_retire;
    logic [FlowSlotWidth-1:0] probe_slot;
    logic [PathIdxWidth-1:0] probe_path;

    assign probe_taken = m_gnt_tvalid_o && m_gnt_tready_i && m_gnt_tdata_o.probe;
    assign probe_slot = m_gnt_tdata_o.flow[FlowSlotWidth-1:0];
    assign probe_path = m_gnt_tdata_o.path[PathIdxWidth-1:0];
    assign create_retire = pace_we_i && pace_flow_i.live && !live_q[retire_slot_i];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        live_q         <= '0;
        npaths_q       <= '0;
        profile_q      <= '0;
        flow_granted_q <= '0;
        path_granted_q <= '0;
        due_q          <= '0;
      end else if (pace_we_i) begin
        live_q[retire_slot_i]         <= pace_flow_i.live;
        npaths_q[retire_slot_i]       <= pace_flow_i.npaths;
        profile_q[retire_slot_i]      <= pace_flow_i.profile;
        flow_granted_q[retire_slot_i] <= pace_flow_i.granted;
        path_granted_q[retire_slot_i] <= pace_granted_i;
        due_q[retire_slot_i]          <= pace_flow_i.vtime[VtimeWidth-1:FracWidth];
      end
    end

    // The scheduler records the probe_seq it read for the probe, which is never newer than
    // the one published when the probe is taken. Recording the published value here can
    // only hide a pending request, never invent one.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        sent_q <= '0;
      end else begin
        if (probe_taken) begin
          sent_q[probe_slot][probe_path] <= probe_seq_i[probe_slot][probe_path];
        end
        if (create_retire) begin
          sent_q[retire_slot_i] <= '0;
        end
      end
    end

    // FLOW CONDITIONS
    logic [Flows-1:0] backlogged, path_open, due_reached, granted_now;
    logic [Flows-1:0][Paths-1:0] open, healthy;
    logic [Flows-1:0] all_failed, probe_pending, probe_due, probed_now;

    // A path is open while G - C is below its window plus one packet of the flow's profile,
    // with the sum taken without wrap.
    always_comb begin
      for (int unsigned s = 0; s < Flows; s++) begin
        logic [PosWidth-1:0] backlog;
        logic [CycleWidth-1:0] lag;
        logic [3:0] mtu_log2;

        backlog = doorbell_i[s] - flow_granted_q[s];
        backlogged[s] = live_q[s] && backlog != '0 && !backlog[PosWidth-1];
        mtu_log2 = profile_i[profile_q[s]].mtu_log2;
        if (mtu_log2 < 4'd8) begin
          mtu_log2 = 4'd8;
        end else if (mtu_log2 > 4'd13) begin
          mtu_log2 = 4'd13;
        end
        for (int unsigned p = 0; p < Paths; p++) begin
          logic [PosWidth-1:0] inflight;
          logic [PosWidth:0]   allowance;

          inflight = path_granted_q[s][p] - completed_i[s][p];
          allowance = (PosWidth + 1)'(window_i[s][p]) + ((PosWidth + 1)'(1'b1) << mtu_log2);
          open[s][p] = eligible_i[s][p] && p < 32'(npaths_q[s]) &&
                       (PosWidth + 1)'(inflight) < allowance;
        end
        path_open[s] = open[s] != '0;
        stuck[s] = backlogged[s] && !attn_i[s] &&
                   (state_i[s] == RunIdle || (state_i[s] == RunBlocked && path_open[s]));
        lag = now_i - due_q[s];
        due_reached[s] = !lag[CycleWidth-1];
        for (int unsigned p = 0; p < Paths; p++) begin
          healthy[s][p] = backlogged[s] && open[s][p] && due_reached[s] && m_gnt_tready_i;
        end
        granted_now[s] = m_gnt_tvalid_o && m_gnt_tready_i && !m_gnt_tdata_o.probe &&
                         m_gnt_tdata_o.flow[FlowSlotWidth-1:0] == FlowSlotWidth'(s);

        // Probes of a flow with no eligible path
        all_failed[s] = live_q[s];
        probe_pending[s] = 1'b0;
        for (int unsigned p = 0; p < Paths; p++) begin
          if (eligible_i[s][p] && p < 32'(npaths_q[s])) begin
            all_failed[s] = 1'b0;
          end
          if (probing_i[s][p] && probe_seq_i[s][p] != sent_q[s][p]) begin
            probe_pending[s] = 1'b1;
          end
        end
        probe_due[s] = all_failed[s] && probe_pending[s] && m_gnt_tready_i;
        probed_now[s] = probe_taken && probe_slot == FlowSlotWidth'(s);
      end
    end

    // GRANT LATENCY
    // Every path of a flow counts the cycles since it made the flow healthy, until the flow
    // is granted data. The other path may fail, probe or recover meanwhile.
    if (ProgressBound != 0) begin : gen_progress
      logic [Flows-1:0][Paths-1:0][WaitWidth-1:0] wait_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          wait_q <= '0;
        end else begin
          for (int unsigned s = 0; s < Flows; s++) begin
            for (int unsigned p = 0; p < Paths; p++) begin
              if (!healthy[s][p] || granted_now[s]) begin
                wait_q[s][p] <= '0;
              end else if (wait_q[s][p] != '1) begin
                wait_q[s][p] <= wait_q[s][p] + 1'b1;
              end
            end
          end
        end
      end

      always_comb begin
        for (int unsigned s = 0; s < Flows; s++) begin
          overdue[s] = 1'b0;
          for (int unsigned p = 0; p < Paths; p++) begin
            if (32'(wait_q[s][p]) >= ProgressBound) begin
              overdue[s] = 1'b1;
            end
          end
        end
      end
    end else begin : gen_no_progress
      assign overdue = '0;
    end

    // PROBE LATENCY
    // A flow with no eligible path and a pending probe request counts the cycles until one of
    // its probes is taken.
    if (ProbeBound != 0) begin : gen_probe_progress
      logic [Flows-1:0][WaitWidth-1:0] probe_wait_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          probe_wait_q <= '0;
        end else begin
          for (int unsigned s = 0; s < Flows; s++) begin
            if (!probe_due[s] || probed_now[s]) begin
              probe_wait_q[s] <= '0;
            end else if (probe_wait_q[s] != '1) begin
              probe_wait_q[s] <= probe_wait_q[s] + 1'b1;
            end
          end
        end
      end

      always_comb begin
        for (int unsigned s = 0; s < Flows; s++) begin
          probe_overdue[s] = 32'(probe_wait_q[s]) >= ProbeBound;
        end
      end
    end else begin : gen_no_probe_progress
      assign probe_overdue = '0;
    end
  end else begin : gen_no_tables
    assign stuck         = '0;
    assign overdue       = '0;
    assign probe_overdue = '0;
  end

  // PROPERTIES
  logic retire_fresh_slot_free, take_from_retire, live_pop_of_node;
  logic scheduled_owned, owned_scheduled, single_owner, way_back;

  assign retire_fresh_slot_free = !owned[retire_slot_i];
  assign take_from_retire = pend_q[whl_ins_slot_o] ||
                            (retire_fresh && retire_slot_i == whl_ins_slot_o);
  // The pop of a node may return while a touch, which writes nothing, holds its slot.
  assign live_pop_of_node = node_q[whl_pop_slot_i] && (scheduled[whl_pop_slot_i] ||
                            (touch_busy_i && touch_slot_i == whl_pop_slot_i));
  assign scheduled_owned = (scheduled & ~owned) == '0;
  assign owned_scheduled = (owned & ~(scheduled | in_pipeline)) == '0;
  assign single_owner = (node_q & pend_q) == '0;
  assign way_back = stuck == '0;

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      RetireFreshSlotFree_A : assert (!retire_fresh || retire_fresh_slot_free);
      TakeFromRetire_A : assert (!fresh_take || take_from_retire);
      LivePopOfNode_A : assert (!live_pop || live_pop_of_node);
      ScheduledOwned_A : assert (scheduled_owned);
      OwnedScheduled_A : assert (owned_scheduled);
      SingleOwner_A : assert (single_owner);
      WayBack_A : assert (way_back);
      Progress_A : assert (overdue == '0);
      ProbeProgress_A : assert (probe_overdue == '0);
    end
  end
`else
  default clocking @(posedge clk_i); endclocking
  default disable iff (!rst_ni);

  RetireFreshSlotFree_A : assert property (retire_fresh |-> retire_fresh_slot_free);
  TakeFromRetire_A : assert property (fresh_take |-> take_from_retire);
  LivePopOfNode_A : assert property (live_pop |-> live_pop_of_node);
  ScheduledOwned_A : assert property (scheduled_owned);
  OwnedScheduled_A : assert property (owned_scheduled);
  SingleOwner_A : assert property (single_owner);
  WayBack_A : assert property (way_back);
  Progress_A : assert property (overdue == '0);
  ProbeProgress_A : assert property (probe_overdue == '0);
`endif

endmodule
