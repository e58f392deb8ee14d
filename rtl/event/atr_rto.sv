// Flow timers of the event lane: deadline store, rotating sweep and timer ops.
`include "atr_assert.svh"

module atr_rto
  import atr_pkg::*;
  import atr_ctx_pkg::*;
#(
    parameter int unsigned Flows = 4096,
    parameter int unsigned Paths = 1,
    parameter int unsigned CheckDepth = 4,  // checks found due and waiting to issue
    parameter int unsigned DueDepth = 16,  // checks in flight plus queued path-op masks
    localparam int unsigned FlowSlotWidth = $clog2(Flows),
    localparam int unsigned PathSelWidth = (Paths > 1) ? $clog2(Paths) : 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,
    input logic [TsWidth-1:0] t32_i,
    input profile_t profile_i[NumProfiles],
    // arm request from the grant lane
    input logic arm_valid_i,
    input logic [FlowSlotWidth-1:0] arm_slot_i,
    input logic [TsWidth-1:0] arm_time_i,
    // timer ops to the event lane
    output logic op_valid_o,
    input logic op_ready_i,
    output logic op_check_o,  // 1 timer check, 0 path timer op
    output logic [FlowSlotWidth-1:0] op_slot_o,
    output logic [PathWidth-1:0] op_path_o,
    output logic op_late_o,  // the sweep waits for the check queue
    // results of timer checks at publish
    input logic res_valid_i,
    input logic [FlowSlotWidth-1:0] res_slot_i,
    input timer_arm_e res_armed_i,
    input logic [TsWidth-1:0] res_time_i,
    input logic [TimerRelWidth-1:0] res_rel_i,
    input logic [Paths-1:0] res_due_i
);

  localparam int unsigned CheckCountWidth = $clog2(CheckDepth + 1);
  localparam int unsigned DueCountWidth = $clog2(DueDepth + 1);
  localparam int unsigned ProfileIndexWidth = $clog2(NumProfiles);
  localparam logic [TsWidth-1:0] CapLimit = TsWidth'(TimerRelMax);

  // LEAST TIMEOUT OVER THE PROFILES
  // Found by a sweep of the profiles, one per cycle. The deadline of an arm and the latest
  // re-arm of a check are bounded by it, so a flow already armed can ignore later arms.
  // A check that finds a path due re-arms within the least of the timeout and the probe
  // interval instead, because its path op may fail the path and start the probe interval.
  logic [ProfileIndexWidth-1:0] cap_index_q;
  logic [          TsWidth-1:0] cap_run_q;
  logic [          TsWidth-1:0] cap_q;
  logic [          TsWidth-1:0] cap_candidate;
  logic [          TsWidth-1:0] cap_run_next;
  logic                         cap_valid;
  logic [          TsWidth-1:0] cap_rto;
  logic [          TsWidth-1:0] cap_probe;
  logic [          TsWidth-1:0] cap_wait;
  logic [          TsWidth-1:0] pcap_run_q;
  logic [          TsWidth-1:0] pcap_q;
  logic [          TsWidth-1:0] pcap_candidate;
  logic [          TsWidth-1:0] pcap_run_next;

  assign cap_valid = profile_i[cap_index_q].valid;
  assign cap_rto = profile_i[cap_index_q].rto_ns;
  assign cap_candidate = (cap_valid && cap_rto != '0 && cap_rto < CapLimit) ? cap_rto + TsWidth'(1) :
      CapLimit;
  assign cap_run_next = (cap_index_q == '0 || cap_candidate < cap_run_q) ? cap_candidate : cap_run_q;

  assign cap_probe = (profile_i[cap_index_q].probe_ns == '0) ? cap_rto :
      profile_i[cap_index_q].probe_ns;
  assign cap_wait = (cap_probe < cap_rto) ? cap_probe : cap_rto;
  assign pcap_candidate = (cap_valid && cap_rto != '0 && cap_wait < CapLimit) ?
      cap_wait + TsWidth'(1) : CapLimit;
  assign pcap_run_next = (cap_index_q == '0 || pcap_candidate < pcap_run_q) ? pcap_candidate :
      pcap_run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cap_index_q <= '0;
      cap_run_q   <= CapLimit;
      cap_q       <= CapLimit;
      pcap_run_q  <= CapLimit;
      pcap_q      <= CapLimit;
    end else begin
      cap_index_q <= cap_index_q + ProfileIndexWidth'(1);
      cap_run_q   <= cap_run_next;
      pcap_run_q  <= pcap_run_next;
      if (cap_index_q == ProfileIndexWidth'(NumProfiles - 1)) begin
        cap_q  <= cap_run_next;
        pcap_q <= pcap_run_next;
      end
    end
  end

  // ARM STATE
  // An armed flow has its deadline in the arm store or the check store, as its source bit says.
  logic [        Flows-1:0] armed_q;
  logic [        Flows-1:0] from_check_q;
  logic                     arm_write;
  logic                     res_write;
  logic                     res_cancel;
  logic                     fire;
  logic [FlowSlotWidth-1:0] fire_slot;
  logic [      TsWidth-1:0] arm_deadline;
  logic [      TsWidth-1:0] res_deadline;
  logic [      TsWidth-1:0] res_offset;
  logic [      TsWidth-1:0] res_limit;

  // A check that re-arms in the cycle of an arm of the same flow wins, because its deadline
  // is never later than that of an arm made after the check read the flow.
  // An evict cancels the timer of its slot. It also wins over an arm in the same cycle, which
  // belongs to the flow that is leaving.
  assign res_write = enable_i && res_valid_i && res_armed_i[0];
  assign res_cancel = enable_i && res_valid_i && (res_armed_i == ResCancel);
  assign arm_write = enable_i && arm_valid_i && !armed_q[arm_slot_i] &&
      !((res_write || res_cancel) && res_slot_i == arm_slot_i);
  assign arm_deadline = arm_time_i + cap_q;
  assign res_limit = (res_due_i != '0) ? pcap_q : cap_q;
  assign res_offset = (TsWidth'(res_rel_i) < res_limit) ? TsWidth'(res_rel_i) : res_limit;
  assign res_deadline = res_time_i + res_offset;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q      <= '0;
      from_check_q <= '0;
    end else begin
      if (fire) begin
        armed_q[fire_slot] <= 1'b0;
      end
      if (arm_write) begin
        armed_q[arm_slot_i]      <= 1'b1;
        from_check_q[arm_slot_i] <= 1'b0;
      end
      if (res_write) begin
        armed_q[res_slot_i]      <= 1'b1;
        from_check_q[res_slot_i] <= 1'b1;
      end
      if (res_cancel) begin
        armed_q[res_slot_i] <= 1'b0;
      end
    end
  end

  // DEADLINE STORES
  logic                     scan_read;
  logic [FlowSlotWidth-1:0] scan_ptr_q;
  logic [      TsWidth-1:0] arm_rdata;
  logic [      TsWidth-1:0] res_rdata;

  atr_sram_1r1w #(
      .DEPTH      (Flows),
      .WIDTH      (TsWidth),
      .WRITE_FIRST(1'b1)
  ) u_arm_store (
      .clk_i  (clk_i),
      .re_i   (scan_read),
      .raddr_i(scan_ptr_q),
      .rdata_o(arm_rdata),
      .we_i   (arm_write),
      .waddr_i(arm_slot_i),
      .wdata_i(arm_deadline)
  );

  atr_sram_1r1w #(
      .DEPTH      (Flows),
      .WIDTH      (TsWidth),
      .WRITE_FIRST(1'b1)
  ) u_check_store (
      .clk_i  (clk_i),
      .re_i   (scan_read),
      .raddr_i(scan_ptr_q),
      .rdata_o(res_rdata),
      .we_i   (res_write),
      .waddr_i(res_slot_i),
      .wdata_i(res_deadline)
  );

  // SWEEP
  // One slot is read per cycle and compared in the next. The sweep waits while the check
  // queue could not take a slot found due.
  logic                       check_push;
  logic                       check_fifo_ready;
  logic                       check_room;
  logic [CheckCountWidth-1:0] check_count;
  logic                       scan_valid_q;
  logic [  FlowSlotWidth-1:0] scan_slot_q;
  logic [        TsWidth-1:0] scan_deadline;
  logic [        TsWidth-1:0] scan_late;
  logic                       check_ready;
  logic                       check_valid;
  logic [  FlowSlotWidth-1:0] check_slot;

  assign check_room = 32'(check_count) + 32'(scan_valid_q) < CheckDepth;
  assign scan_read  = enable_i && check_room;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_ptr_q   <= '0;
      scan_valid_q <= 1'b0;
      scan_slot_q  <= '0;
    end else begin
      scan_valid_q <= scan_read;
      if (scan_read) begin
        scan_ptr_q  <= scan_ptr_q + FlowSlotWidth'(1);
        scan_slot_q <= scan_ptr_q;
      end
    end
  end

  // A slot written in the compare cycle has a newer deadline than the word read, so it is left
  // to the next sweep.
  assign scan_deadline = from_check_q[scan_slot_q] ? res_rdata : arm_rdata;
  assign scan_late = t32_i - scan_deadline;
  assign fire       = scan_valid_q && armed_q[scan_slot_q] && !scan_late[TsWidth-1] &&
      !(res_write && res_slot_i == scan_slot_q) && !(arm_write && arm_slot_i == scan_slot_q);
  assign fire_slot = scan_slot_q;
  assign check_push = fire;

  atr_fifo #(
      .DEPTH(CheckDepth),
      .WIDTH(FlowSlotWidth)
  ) u_check_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (check_push),
      .in_ready_o (check_fifo_ready),
      .in_data_i  (fire_slot),
      .out_valid_o(check_valid),
      .out_ready_i(check_ready),
      .out_data_o (check_slot),
      .count_o    (check_count)
  );

  // DUE PATHS
  // Every check in flight holds a place in the due queue, so a result is never refused.
  logic                     due_push;
  logic                     due_fifo_ready;
  logic                     due_valid;
  logic                     due_pop;
  logic [DueCountWidth-1:0] due_count;
  logic [FlowSlotWidth-1:0] due_slot;
  logic [        Paths-1:0] due_mask;
  logic [DueCountWidth-1:0] inflight_q;
  logic                     current_valid_q;
  logic [FlowSlotWidth-1:0] current_slot_q;
  logic [        Paths-1:0] current_mask_q;
  logic [ PathSelWidth-1:0] current_path;
  logic [        Paths-1:0] current_rest;
  logic                     path_op_go;
  logic                     check_go;
  logic                     check_allowed;

  assign due_push = res_valid_i && (res_due_i != '0);

  atr_fifo #(
      .DEPTH(DueDepth),
      .WIDTH(FlowSlotWidth + Paths)
  ) u_due_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (due_push),
      .in_ready_o (due_fifo_ready),
      .in_data_i  ({res_slot_i, res_due_i}),
      .out_valid_o(due_valid),
      .out_ready_i(due_pop),
      .out_data_o ({due_slot, due_mask}),
      .count_o    (due_count)
  );

  always_comb begin
    current_path = '0;
    for (int unsigned p = Paths; p > 0; p--) begin
      if (current_mask_q[p-1]) begin
        current_path = PathSelWidth'(p - 1);
      end
    end
    current_rest = current_mask_q;
    current_rest[current_path] = 1'b0;
  end

  assign path_op_go = current_valid_q && op_ready_i;
  assign due_pop    = due_valid && (!current_valid_q || (path_op_go && current_rest == '0));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      current_valid_q <= 1'b0;
      current_slot_q  <= '0;
      current_mask_q  <= '0;
    end else if (due_pop) begin
      current_valid_q <= 1'b1;
      current_slot_q  <= due_slot;
      current_mask_q  <= due_mask;
    end else if (path_op_go) begin
      current_valid_q <= current_rest != '0;
      current_mask_q  <= current_rest;
    end
  end

  // OP OUTPUT
  // Path ops go first, and a check issues only while the due queue has a place for it.
  assign check_allowed = 32'(inflight_q) + 32'(due_count) < DueDepth;
  assign check_go      = check_valid && check_allowed && !current_valid_q && op_ready_i;
  assign check_ready   = check_go;

  assign op_valid_o    = current_valid_q || (check_valid && check_allowed);
  assign op_check_o    = !current_valid_q;
  assign op_slot_o     = current_valid_q ? current_slot_q : check_slot;
  assign op_path_o     = current_valid_q ? PathWidth'(current_path) : '0;

  // A stopped sweep means checks fall due faster than the lane's normal share takes them, and
  // a waiting path op holds every check behind it, so either asks the lane for a larger share.
  logic late_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      late_q <= 1'b0;
    end else begin
      late_q <= enable_i && (!check_room || current_valid_q || due_valid);
    end
  end

  assign op_late_o = late_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q <= '0;
    end else begin
      inflight_q <= inflight_q + DueCountWidth'(check_go) -
          DueCountWidth'(res_valid_i && !res_armed_i[1]);
    end
  end

  // ASSERTIONS
  `ATR_ASSERT(CheckQueueRoom_A, check_push |-> check_fifo_ready)
  `ATR_ASSERT(DueQueueRoom_A, due_push |-> due_fifo_ready)
  `ATR_ASSERT(ResultExpected_A, res_valid_i && !res_armed_i[1] |-> inflight_q != '0)
  `ATR_ASSERT(SpillResultNotDue_A, res_valid_i && res_armed_i[1] |-> res_due_i == '0)
  `ATR_ASSERT(DueBound_A, 32'(inflight_q) + 32'(due_count) <= DueDepth)
  `ATR_ASSERT(NoOpBeforeInit_A, !enable_i |-> !op_valid_o)
  `ATR_ASSERT(ProbeCapBelowCap_A, pcap_q <= cap_q)
  `ATR_ASSERT(CurrentHasPath_A, current_valid_q |-> current_mask_q != '0)

  `ATR_STATIC_ASSERT(FlowCount_A, Flows >= 2 && (Flows & (Flows - 1)) == 0)
  `ATR_STATIC_ASSERT(PathCount_A, Paths >= 1 && Paths <= MaxPaths)

endmodule
