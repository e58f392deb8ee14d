// Two-level calendar wheel with a shared node pool and per-class ready lists.
`include "atr_assert.svh"

module atr_wheel
  import atr_pkg::*;
  import atr_wheel_pkg::*;
#(
    parameter  int unsigned Flows         = 4096,
    parameter  int unsigned FineSlots     = 1024,
    parameter  int unsigned CoarseSlots   = 1024,
    localparam int unsigned FlowSlotWidth = $clog2(Flows)
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic [   CycleWidth-1:0] now_i,
    input  logic                     ins_valid_i,
    output logic                     ins_ready_o,
    input  logic [FlowSlotWidth-1:0] ins_slot_i,
    input  logic [   CycleWidth-1:0] ins_due_i,
    input  logic [   ClassWidth-1:0] ins_class_i,
    input  logic                     ins_resched_i,
    output logic [   NumClasses-1:0] ready_o,
    input  logic                     pop_valid_i,
    input  logic [   ClassWidth-1:0] pop_class_i,
    output logic                     pop_valid_o,
    output logic                     pop_live_o,
    output logic [FlowSlotWidth-1:0] pop_slot_o,
    output logic [   CycleWidth-1:0] pop_due_o,
    output logic                     resched_refused_o,
    output logic                     init_done_o
);

  localparam int unsigned NodeCount = 2 * Flows;
  localparam int unsigned NodeWidth = $clog2(NodeCount);
  localparam int unsigned FineWidth = $clog2(FineSlots);
  localparam int unsigned CoarseWidth = $clog2(CoarseSlots);
  localparam int unsigned SlotShift = $clog2(SlotCycles);
  localparam int unsigned PeriodShift = SlotShift + FineWidth - 1;
  localparam int unsigned SlotNumWidth = CycleWidth - SlotShift;
  localparam int unsigned PeriodNumWidth = CycleWidth - PeriodShift;
  localparam int unsigned MarginWidth = NodeWidth + 1;
  localparam int unsigned LiveForwards = 3;  // installs not yet readable from the copies
  localparam logic [PeriodNumWidth-1:0] Clamp = PeriodNumWidth'(CoarseSlots - CoarseGuard);
  localparam logic [CycleWidth-1:0] ClaimOffset = CycleWidth'(SlotCycles - XferLead - 1);

  typedef struct packed {
    logic [NodeWidth-1:0]     node;
    logic [CycleWidth-1:0]    due;
    logic [ClassWidth-1:0]    class_id;
    logic [FlowSlotWidth-1:0] slot;
  } entry_t;
  localparam int unsigned EntryWidth = $bits(entry_t);

  `ATR_STATIC_ASSERT(FlowsPow2_A, (Flows & (Flows - 1)) == 0 && Flows >= 4)
  `ATR_STATIC_ASSERT(FineSlotsPow2_A, (FineSlots & (FineSlots - 1)) == 0 && FineSlots >= 8)
  `ATR_STATIC_ASSERT(CoarseSlotsPow2_A, (CoarseSlots & (CoarseSlots - 1)) == 0 && CoarseSlots >= 8)
  `ATR_STATIC_ASSERT(SlotCyclesPow2_A,
                     (SlotCycles & (SlotCycles - 1)) == 0 && SlotCycles > XferLead)

  // STATE
  logic first_q, run_q;
  logic [MarginWidth-1:0] margin_q;  // free nodes less slots without a node
  logic [SlotNumWidth-1:0] fine_ptr_q;  // next fine slot to claim
  logic xf_due_q;
  logic [FineSlots-1:0] ne_ins_q, ne_casc_q;
  logic claim_ne_ins_q, claim_ne_casc_q;
  logic c2_valid_q;  // cascade into the fine wheel, second stage
  logic [FineWidth-1:0] c2_fine_idx_q;
  entry_t c2_entry_q;

  logic i2_valid_q;
  ins_kind_e i2_kind_q;
  logic [FineWidth-1:0] i2_fine_idx_q;
  logic [CoarseWidth-1:0] i2_coarse_idx_q;
  entry_t i2_entry_q;
  logic refused_q;

  logic p2_valid_q, p2_live_q;
  logic [FlowSlotWidth-1:0] p2_slot_q;
  logic [CycleWidth-1:0] p2_due_q;

  // SUBUNIT SIGNALS
  logic free_avail, free_empty, free_init_done;
  logic [NodeWidth-1:0] free_node;
  logic [FreeSources-1:0] free_push;
  logic [FreeSources-1:0][NodeWidth-1:0] free_push_node;
  logic [PeriodNumWidth-1:0] coarse_ptr;
  logic coarse_claim, coarse_hold;
  logic casc_fine_valid, casc_drop_valid;
  logic [FineWidth-1:0] casc_fine_idx;
  logic [SlotNumWidth-1:0] casc_fine_slot;
  entry_t casc_entry;
  logic xf_ready, xf_emit_valid, xf_look_valid;
  entry_t xf_emit;
  logic casc_look_valid, casc_live;
  logic [FlowSlotWidth-1:0] casc_look_slot;
  logic xf_next_ins_re, xf_next_casc_re;
  logic [NodeWidth-1:0] xf_next_raddr;
  entry_t head_ins_rdata, head_casc_rdata, next_ins_rdata, next_casc_rdata;
  logic [NodeWidth-1:0] claim_tail_ins, claim_tail_casc, append_tail_ins, append_tail_casc;
  logic   pop1_valid;
  // verilator lint_off UNUSEDSIGNAL
  entry_t pop1_entry;  // the class of a popped node is not used past the ready lists
  entry_t pop_head;  // only the slot is read a cycle ahead
  entry_t xf_look;
  // verilator lint_on UNUSEDSIGNAL

  // START
  // The pointers are aligned to now_i in the first cycle after reset, and claims wait one
  // more cycle for the compare registers to see the new pointers.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q <= 1'b1;
      run_q   <= 1'b0;
    end else begin
      first_q <= 1'b0;
      run_q   <= !first_q;
    end
  end

  // INSERTION, FIRST STAGE
  logic ins_fire, ins_refuse, ins_take;
  logic [CycleWidth-1:0] ins_lead;
  logic [SlotNumWidth-1:0] ins_slot_num, slot_gap0, slot_gap1;
  logic [PeriodNumWidth-1:0] ins_period, period_gap0, period_gap1, clamp_gap0, clamp_gap1;
  logic [PeriodNumWidth-1:0] coarse_eff;
  logic ins_now, ins_passed, ins_near, ins_far;
  ins_kind_e ins_kind;
  logic [CoarseWidth-1:0] ins_coarse_idx;
  logic xf_claim;

  // With no free node at all every slot holds one, so only reschedules can come and all of
  // them are refused. They are taken rather than stalled.
  assign ins_ready_o = free_init_done && (free_avail || free_empty) && run_q && !coarse_hold;
  assign ins_fire = ins_valid_i && ins_ready_o;
  assign ins_refuse = ins_resched_i && margin_q == '0;
  assign ins_take = ins_fire && !ins_refuse;

  // A due no more than two cycles ahead is poppable in time from the ready list. Otherwise
  // the pointers decide, as they will stand in the next cycle.
  assign ins_lead = ins_due_i - now_i - CycleWidth'(2);
  assign ins_now = ins_lead[CycleWidth-1] || ins_lead == '0;
  assign ins_slot_num = ins_due_i[CycleWidth-1:SlotShift];
  assign ins_period = ins_due_i[CycleWidth-1:PeriodShift];
  assign slot_gap0 = ins_slot_num - fine_ptr_q;
  assign slot_gap1 = slot_gap0 - 1'b1;
  assign ins_passed = xf_claim ? slot_gap1[SlotNumWidth-1] : slot_gap0[SlotNumWidth-1];
  assign period_gap0 = ins_period - coarse_ptr;
  assign period_gap1 = period_gap0 - 1'b1;
  assign clamp_gap0 = period_gap0 - Clamp;
  assign clamp_gap1 = period_gap1 - Clamp;
  assign ins_near = coarse_claim ? period_gap1[PeriodNumWidth-1] : period_gap0[PeriodNumWidth-1];
  assign ins_far = coarse_claim ? !clamp_gap1[PeriodNumWidth-1] && clamp_gap1 != '0 :
                                  !clamp_gap0[PeriodNumWidth-1] && clamp_gap0 != '0;
  assign coarse_eff = coarse_ptr + PeriodNumWidth'(coarse_claim);
  assign ins_coarse_idx = ins_far ? CoarseWidth'(coarse_eff + Clamp) : ins_period[CoarseWidth-1:0];

  always_comb begin
    if (ins_now || ins_passed) begin
      ins_kind = InsReady;
    end else if (ins_near) begin
      ins_kind = InsFine;
    end else begin
      ins_kind = InsCoarse;
    end
  end

  // POOL MARGIN
  logic pop1_live;
  logic xf_live;
  logic [1:0] stale_frees;

  assign stale_frees = 2'(pop1_valid && !pop1_live) + 2'(xf_emit_valid && !xf_live) + 2'(casc_drop_valid);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      margin_q <= MarginWidth'(Flows);
    end else begin
      margin_q <= margin_q + MarginWidth'(stale_frees) - MarginWidth'(ins_take && ins_resched_i);
    end
  end

  // INSERTION, SECOND STAGE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      i2_valid_q <= 1'b0;
      i2_kind_q  <= InsReady;
      refused_q  <= 1'b0;
    end else begin
      i2_valid_q <= ins_take;
      i2_kind_q  <= ins_kind;
      refused_q  <= ins_fire && ins_refuse;
    end
  end

  always_ff @(posedge clk_i) begin
    i2_fine_idx_q <= ins_slot_num[FineWidth-1:0];
    i2_coarse_idx_q <= ins_coarse_idx;
    i2_entry_q.node <= free_node;
    i2_entry_q.due <= ins_due_i;
    i2_entry_q.class_id <= ins_class_i;
    i2_entry_q.slot <= ins_slot_i;
  end

  logic ins_to_ready, ins_to_fine, ins_to_coarse;
  assign ins_to_ready  = i2_valid_q && i2_kind_q == InsReady;
  assign ins_to_fine   = i2_valid_q && i2_kind_q == InsFine;
  assign ins_to_coarse = i2_valid_q && i2_kind_q == InsCoarse;

  // FINE WHEEL
  // Each fine slot has one list filled by insertions and one filled by the cascade, so each
  // link RAM takes one write a clock. Non-empty bits are flops. The tails are in RAMs read a
  // stage ahead of the append, with one copy for the append and one for the claim.
  logic [FineWidth-1:0] fine_idx;
  logic fi_head_we, fi_next_we, fc_head_we, fc_next_we;

  assign fine_idx   = fine_ptr_q[FineWidth-1:0];
  assign fi_head_we = ins_to_fine && !ne_ins_q[i2_fine_idx_q];
  assign fi_next_we = ins_to_fine && ne_ins_q[i2_fine_idx_q];
  assign fc_head_we = c2_valid_q && !ne_casc_q[c2_fine_idx_q];
  assign fc_next_we = c2_valid_q && ne_casc_q[c2_fine_idx_q];

  logic [CycleWidth-1:0] xf_gap0, xf_gap1;

  assign xf_gap0 = now_i - {fine_ptr_q, SlotShift'(0)} - ClaimOffset;
  assign xf_gap1 = now_i - {fine_ptr_q, SlotShift'(0)} - ClaimOffset - CycleWidth'(SlotCycles);

  // An insertion or a cascade into the slot about to be claimed delays the claim by a cycle.
  assign xf_claim = run_q && xf_ready && xf_due_q &&
                    !(ins_to_fine && i2_fine_idx_q == fine_idx) &&
                    !(c2_valid_q && c2_fine_idx_q == fine_idx);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fine_ptr_q <= '0;
      xf_due_q <= 1'b0;
      ne_ins_q <= '0;
      ne_casc_q <= '0;
      claim_ne_ins_q <= 1'b0;
      claim_ne_casc_q <= 1'b0;
    end else begin
      if (first_q) begin
        fine_ptr_q <= now_i[CycleWidth-1:SlotShift];
      end else if (xf_claim) begin
        fine_ptr_q <= fine_ptr_q + 1'b1;
      end
      // The claim of slot s waits for now >= s * SlotCycles + SlotCycles - XferLead. The
      // register looks one cycle ahead, so it is taken for the pointer as it will stand.
      // A claim can follow the previous one at once, when that slot was empty.
      xf_due_q <= xf_claim ? !xf_gap1[CycleWidth-1] : !xf_gap0[CycleWidth-1];
      if (xf_claim) begin
        claim_ne_ins_q <= ne_ins_q[fine_idx];
        claim_ne_casc_q <= ne_casc_q[fine_idx];
        ne_ins_q[fine_idx] <= 1'b0;
        ne_casc_q[fine_idx] <= 1'b0;
      end
      if (ins_to_fine) begin
        ne_ins_q[i2_fine_idx_q] <= 1'b1;
      end
      if (c2_valid_q) begin
        ne_casc_q[c2_fine_idx_q] <= 1'b1;
      end
    end
  end

  // CASCADE, SECOND STAGE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c2_valid_q <= 1'b0;
    end else begin
      c2_valid_q <= casc_fine_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    c2_fine_idx_q <= casc_fine_idx;
    c2_entry_q <= casc_entry;
  end

  // TAIL RAMS
  // Back-to-back appends to one slot read the tail the previous one writes.
  atr_sram_1r1w #(
      .DEPTH(FineSlots),
      .WIDTH(NodeWidth),
      .WRITE_FIRST(1'b1)
  ) u_tail_ins_append (
      .clk_i  (clk_i),
      .re_i   (ins_fire),
      .raddr_i(ins_slot_num[FineWidth-1:0]),
      .rdata_o(append_tail_ins),
      .we_i   (ins_to_fine),
      .waddr_i(i2_fine_idx_q),
      .wdata_i(i2_entry_q.node)
  );

  atr_sram_1r1w #(
      .DEPTH(FineSlots),
      .WIDTH(NodeWidth)
  ) u_tail_ins_claim (
      .clk_i  (clk_i),
      .re_i   (xf_claim),
      .raddr_i(fine_idx),
      .rdata_o(claim_tail_ins),
      .we_i   (ins_to_fine),
      .waddr_i(i2_fine_idx_q),
      .wdata_i(i2_entry_q.node)
  );

  atr_sram_1r1w #(
      .DEPTH(FineSlots),
      .WIDTH(NodeWidth),
      .WRITE_FIRST(1'b1)
  ) u_tail_casc_append (
      .clk_i  (clk_i),
      .re_i   (casc_fine_valid),
      .raddr_i(casc_fine_idx),
      .rdata_o(append_tail_casc),
      .we_i   (c2_valid_q),
      .waddr_i(c2_fine_idx_q),
      .wdata_i(c2_entry_q.node)
  );

  atr_sram_1r1w #(
      .DEPTH(FineSlots),
      .WIDTH(NodeWidth)
  ) u_tail_casc_claim (
      .clk_i  (clk_i),
      .re_i   (xf_claim),
      .raddr_i(fine_idx),
      .rdata_o(claim_tail_casc),
      .we_i   (c2_valid_q),
      .waddr_i(c2_fine_idx_q),
      .wdata_i(c2_entry_q.node)
  );

  atr_sram_1r1w #(
      .DEPTH(FineSlots),
      .WIDTH(EntryWidth)
  ) u_fine_head_ins (
      .clk_i  (clk_i),
      .re_i   (xf_claim),
      .raddr_i(fine_idx),
      .rdata_o(head_ins_rdata),
      .we_i   (fi_head_we),
      .waddr_i(i2_fine_idx_q),
      .wdata_i(i2_entry_q)
  );

  atr_sram_1r1w #(
      .DEPTH(NodeCount),
      .WIDTH(EntryWidth)
  ) u_fine_next_ins (
      .clk_i  (clk_i),
      .re_i   (xf_next_ins_re),
      .raddr_i(xf_next_raddr),
      .rdata_o(next_ins_rdata),
      .we_i   (fi_next_we),
      .waddr_i(append_tail_ins),
      .wdata_i(i2_entry_q)
  );

  atr_sram_1r1w #(
      .DEPTH(FineSlots),
      .WIDTH(EntryWidth)
  ) u_fine_head_casc (
      .clk_i  (clk_i),
      .re_i   (xf_claim),
      .raddr_i(fine_idx),
      .rdata_o(head_casc_rdata),
      .we_i   (fc_head_we),
      .waddr_i(c2_fine_idx_q),
      .wdata_i(c2_entry_q)
  );

  atr_sram_1r1w #(
      .DEPTH(NodeCount),
      .WIDTH(EntryWidth)
  ) u_fine_next_casc (
      .clk_i  (clk_i),
      .re_i   (xf_next_casc_re),
      .raddr_i(xf_next_raddr),
      .rdata_o(next_casc_rdata),
      .we_i   (fc_next_we),
      .waddr_i(append_tail_casc),
      .wdata_i(c2_entry_q)
  );

  // DUE TRANSFER
  atr_wheel_walk #(
      .EntryWidth(EntryWidth),
      .NodeWidth (NodeWidth),
      .DeferHead (1'b1),
      .Overlap   (1'b1)
  ) u_xfer (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .claim_i      (xf_claim),
      .claim_ready_o(xf_ready),
      .ne_a_i       (claim_ne_ins_q),
      .ne_b_i       (claim_ne_casc_q),
      .tail_a_i     (claim_tail_ins),
      .tail_b_i     (claim_tail_casc),
      .head_a_i     (head_ins_rdata),
      .head_b_i     (head_casc_rdata),
      .next_a_re_o  (xf_next_ins_re),
      .next_b_re_o  (xf_next_casc_re),
      .next_raddr_o (xf_next_raddr),
      .next_a_i     (next_ins_rdata),
      .next_b_i     (next_casc_rdata),
      .emit_valid_o (xf_emit_valid),
      .emit_o       (xf_emit),
      .look_valid_o (xf_look_valid),
      .look_o       (xf_look)
  );

  // COARSE WHEEL AND CASCADE
  atr_wheel_coarse #(
      .Flows      (Flows),
      .FineSlots  (FineSlots),
      .CoarseSlots(CoarseSlots)
  ) u_coarse (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .sync_i        (first_q),
      .sync_period_i (now_i[CycleWidth-1:PeriodShift]),
      .run_i         (run_q),
      .fine_ptr_i    (fine_ptr_q),
      .ptr_o         (coarse_ptr),
      .claim_o       (coarse_claim),
      .hold_ins_o    (coarse_hold),
      .ins_tail_re_i (ins_take && ins_kind == InsCoarse),
      .ins_tail_idx_i(ins_coarse_idx),
      .ins_valid_i   (ins_to_coarse),
      .ins_idx_i     (i2_coarse_idx_q),
      .ins_entry_i   (i2_entry_q),
      .fine_valid_o  (casc_fine_valid),
      .fine_idx_o    (casc_fine_idx),
      .fine_slot_o   (casc_fine_slot),
      .fine_entry_o  (casc_entry),
      .drop_valid_o  (casc_drop_valid),
      .look_valid_o  (casc_look_valid),
      .look_slot_o   (casc_look_slot),
      .emit_live_i   (casc_live)
  );

  // READY LISTS
  logic [1:0] ready_app;
  logic [1:0][EntryWidth-1:0] ready_entry;
  logic [1:0][ClassWidth-1:0] ready_class;

  assign ready_app = {ins_to_ready, xf_emit_valid && xf_live};
  assign ready_entry[0] = xf_emit;
  assign ready_entry[1] = i2_entry_q;
  assign ready_class[0] = xf_emit.class_id;
  assign ready_class[1] = i2_entry_q.class_id;

  atr_wheel_ready #(
      .NodeCount (NodeCount),
      .EntryWidth(EntryWidth)
  ) u_ready (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .app_valid_i(ready_app),
      .app_entry_i(ready_entry),
      .app_class_i(ready_class),
      .ready_o    (ready_o),
      .pop_valid_i(pop_valid_i),
      .pop_class_i(pop_class_i),
      .pop_head_o (pop_head),
      .out_valid_o(pop1_valid),
      .out_entry_o(pop1_entry)
  );

  // LIVE NODES
  // A node is live while it is the newest node of its flow slot. The newest node of every
  // slot is kept in one RAM copy per reader. The installs of the last three cycles are held
  // in registers: entry 0 is the insertion accepted in the previous cycle, entry 1 writes the
  // copies, and entry 2 was written in the previous cycle. A reader addresses its copy a
  // cycle before it judges the node, so the copy misses all three, and the newest matching
  // entry takes the place of the word read.
  typedef struct packed {
    logic [FlowSlotWidth-1:0] slot;
    logic [NodeWidth-1:0]     node;
  } install_t;

  logic [LiveForwards-1:0] install_valid_q;
  install_t [LiveForwards-1:0] install_q;
  logic [NodeWidth-1:0] xf_live_node, casc_live_node, pop_live_node;
  logic pop_live_match;

  function automatic logic [NodeWidth-1:0] newest_node(
      logic [FlowSlotWidth-1:0] slot, logic [NodeWidth-1:0] stored, logic [LiveForwards-1:0] valid,
      install_t [LiveForwards-1:0] installs);
    logic [NodeWidth-1:0] node;
    node = stored;
    for (int k = LiveForwards - 1; k >= 0; k--) begin
      if (valid[k] && installs[k].slot == slot) begin
        node = installs[k].node;
      end
    end
    return node;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      install_valid_q <= '0;
    end else begin
      install_valid_q <= {install_valid_q[LiveForwards-2:0], ins_take};
    end
  end

  // Entry 0 loads only on an insertion, so it stays apart from the I2 registers and keeps
  // their fanout to the list RAMs off the liveness compares.
  always_ff @(posedge clk_i) begin
    if (ins_take) begin
      install_q[0].slot <= ins_slot_i;
      install_q[0].node <= free_node;
    end
    for (int k = 1; k < LiveForwards; k++) begin
      install_q[k] <= install_q[k-1];
    end
  end

  atr_sram_1r1w #(
      .DEPTH(Flows),
      .WIDTH(NodeWidth)
  ) u_live_xfer (
      .clk_i  (clk_i),
      .re_i   (xf_look_valid),
      .raddr_i(xf_look.slot),
      .rdata_o(xf_live_node),
      .we_i   (install_valid_q[1]),
      .waddr_i(install_q[1].slot),
      .wdata_i(install_q[1].node)
  );

  atr_sram_1r1w #(
      .DEPTH(Flows),
      .WIDTH(NodeWidth)
  ) u_live_casc (
      .clk_i  (clk_i),
      .re_i   (casc_look_valid),
      .raddr_i(casc_look_slot),
      .rdata_o(casc_live_node),
      .we_i   (install_valid_q[1]),
      .waddr_i(install_q[1].slot),
      .wdata_i(install_q[1].node)
  );

  atr_sram_1r1w #(
      .DEPTH(Flows),
      .WIDTH(NodeWidth)
  ) u_live_pop (
      .clk_i  (clk_i),
      .re_i   (pop_valid_i),
      .raddr_i(pop_head.slot),
      .rdata_o(pop_live_node),
      .we_i   (install_valid_q[1]),
      .waddr_i(install_q[1].slot),
      .wdata_i(install_q[1].node)
  );

  assign xf_live = xf_emit.node == newest_node(
      xf_emit.slot, xf_live_node, install_valid_q, install_q
  );
  assign casc_live = casc_entry.node == newest_node(
      casc_entry.slot, casc_live_node, install_valid_q, install_q
  );
  assign pop_live_match = pop1_entry.node == newest_node(
      pop1_entry.slot, pop_live_node, install_valid_q, install_q
  );

  // POP RESULT
  // An insertion accepted in the same cycle makes the popped node stale.
  assign pop1_live = pop_live_match && !(ins_take && ins_slot_i == pop1_entry.slot);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p2_valid_q <= 1'b0;
      p2_live_q  <= 1'b0;
    end else begin
      p2_valid_q <= pop1_valid;
      p2_live_q  <= pop1_valid && pop1_live;
    end
  end

  always_ff @(posedge clk_i) begin
    p2_slot_q <= pop1_entry.slot;
    p2_due_q  <= pop1_entry.due;
  end

  // FREE LIST
  assign free_push = {casc_drop_valid, xf_emit_valid && !xf_live, pop1_valid};
  assign free_push_node = {casc_entry.node, xf_emit.node, pop1_entry.node};

  atr_wheel_free #(
      .NodeCount(NodeCount)
  ) u_free (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(free_push),
      .push_node_i (free_push_node),
      .alloc_i     (ins_take),
      .avail_o     (free_avail),
      .empty_o     (free_empty),
      .node_o      (free_node),
      .init_done_o (free_init_done)
  );

  // OUTPUTS
  assign pop_valid_o = p2_valid_q;
  assign pop_live_o = p2_live_q;
  assign pop_slot_o = p2_slot_q;
  assign pop_due_o = p2_due_q;
  assign resched_refused_o = refused_q;
  assign init_done_o = free_init_done;

  // ASSERTIONS
  logic [SlotNumWidth-1:0] i2_window, casc_window;
  assign i2_window   = {i2_entry_q.due[CycleWidth-1:SlotShift]} - fine_ptr_q;
  assign casc_window = casc_fine_slot - fine_ptr_q;

  // one per RAM, for the port table
  `ATR_ASSERT(TailInsAppendPorts_A, $countones({ins_fire}) <= 1 && $countones({ins_to_fine}) <= 1)
  `ATR_ASSERT(TailCascAppendPorts_A, $countones({casc_fine_valid}) <= 1 && $countones({c2_valid_q})
              <= 1)
  `ATR_ASSERT(FineHeadInsPorts_A, $countones({xf_claim}) <= 1 && $countones({fi_head_we}) <= 1)
  `ATR_ASSERT(FineNextInsPorts_A, $countones({xf_next_ins_re}) <= 1 && $countones({fi_next_we})
              <= 1)
  `ATR_ASSERT(FineHeadCascPorts_A, $countones({xf_claim}) <= 1 && $countones({fc_head_we}) <= 1)
  `ATR_ASSERT(FineNextCascPorts_A, $countones({xf_next_casc_re}) <= 1 && $countones({fc_next_we})
              <= 1)

  `ATR_ASSERT(EmptyPoolRefuses_A, !(ins_fire && !free_avail) || ins_refuse)
  `ATR_ASSERT(MarginNeverNegative_A, !margin_q[MarginWidth-1] || margin_q <= MarginWidth'(Flows))
  `ATR_ASSERT(
      InsertIntoOpenFineSlot_A,
      !ins_to_fine || (!i2_window[SlotNumWidth-1] && i2_window < SlotNumWidth'(FineSlots - FineGuard)))
  `ATR_ASSERT(
      CascadeIntoOpenFineSlot_A,
      !casc_fine_valid || (casc_window != '0 && !casc_window[SlotNumWidth-1] && casc_window < SlotNumWidth'(FineSlots - FineGuard)))
  `ATR_ASSERT(
      CascadeStillOpen_A,
      !c2_valid_q || FineWidth'(c2_fine_idx_q - fine_idx) < FineWidth'(FineSlots - FineGuard))
  `ATR_ASSERT(NoClaimOfFilledSlot_A, !(xf_claim && c2_valid_q && c2_fine_idx_q == fine_idx))
  `ATR_ASSERT(InsReadyKnown_A, !$isunknown(ins_ready_o))
  `ATR_ASSERT(PopResultKnown_A, !pop_valid_o || !$isunknown({pop_live_o, pop_slot_o, pop_due_o}))

endmodule
