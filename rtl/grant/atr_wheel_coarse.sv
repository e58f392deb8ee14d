// Coarse level of the calendar wheel with its cascade into the fine level.
`include "atr_assert.svh"

module atr_wheel_coarse
  import atr_pkg::*;
  import atr_wheel_pkg::*;
#(
    parameter  int unsigned Flows          = 4096,
    parameter  int unsigned FineSlots      = 1024,
    parameter  int unsigned CoarseSlots    = 1024,
    localparam int unsigned FlowSlotWidth  = $clog2(Flows),
    localparam int unsigned NodeCount      = 2 * Flows,
    localparam int unsigned NodeWidth      = $clog2(NodeCount),
    localparam int unsigned FineWidth      = $clog2(FineSlots),
    localparam int unsigned CoarseWidth    = $clog2(CoarseSlots),
    localparam int unsigned SlotShift      = $clog2(SlotCycles),
    localparam int unsigned PeriodShift    = SlotShift + FineWidth - 1,
    localparam int unsigned SlotNumWidth   = CycleWidth - SlotShift,
    localparam int unsigned PeriodNumWidth = CycleWidth - PeriodShift,
    localparam int unsigned EntryWidth     = NodeWidth + CycleWidth + ClassWidth + FlowSlotWidth
) (
    input logic clk_i,
    input logic rst_ni,
    input logic sync_i,  // align the pointer to now
    input logic [PeriodNumWidth-1:0] sync_period_i,
    input logic run_i,
    input logic [SlotNumWidth-1:0] fine_ptr_i,
    output logic [PeriodNumWidth-1:0] ptr_o,
    output logic claim_o,
    output logic hold_ins_o,  // claim takes the tail read port
    input logic ins_tail_re_i,
    input logic [CoarseWidth-1:0] ins_tail_idx_i,
    input logic ins_valid_i,
    input logic [CoarseWidth-1:0] ins_idx_i,
    input logic [EntryWidth-1:0] ins_entry_i,
    output logic fine_valid_o,
    output logic [FineWidth-1:0] fine_idx_o,
    output logic [SlotNumWidth-1:0] fine_slot_o,
    output logic [EntryWidth-1:0] fine_entry_o,
    output logic drop_valid_o,
    output logic look_valid_o,  // node emitted in the next cycle, for the live node read
    output logic [FlowSlotWidth-1:0] look_slot_o,
    input logic emit_live_i  // fine_entry_o is its slot's live node
);

  localparam int unsigned HalfWidth = FineWidth - 1;
  localparam logic [PeriodNumWidth-1:0] Clamp = PeriodNumWidth'(CoarseSlots - CoarseGuard);

  typedef struct packed {
    logic [NodeWidth-1:0]     node;
    logic [CycleWidth-1:0]    due;
    logic [ClassWidth-1:0]    class_id;
    logic [FlowSlotWidth-1:0] slot;
  } entry_t;

  logic [PeriodNumWidth-1:0] ptr_q;
  logic [CoarseSlots-1:0] ne_ins_q, ne_casc_q;
  logic want_q;
  logic due_q;
  logic claim_ne_ins_q, claim_ne_casc_q;
  logic reins_valid_q;
  logic [CoarseWidth-1:0] reins_idx_q;
  entry_t reins_entry_q;

  logic [CoarseWidth-1:0] idx;
  logic claim;
  logic walk_idle;
  logic walk_free;
  logic [SlotNumWidth-1:0] period_start, start_gap;
  entry_t head_ins_rdata, head_casc_rdata, next_ins_rdata, next_casc_rdata;
  logic [NodeWidth-1:0] tail_ins_rdata, tail_casc_rdata;
  logic next_ins_re, next_casc_re;
  logic [NodeWidth-1:0] next_raddr;
  logic emit_valid;
  entry_t emit;
  logic look_valid;
  // verilator lint_off UNUSEDSIGNAL
  entry_t look;  // only the slot is read a cycle ahead
  // verilator lint_on UNUSEDSIGNAL

  // CLAIM
  // Coarse slot k is claimed once the transfer has entered period k - 1, which keeps every
  // cascaded due inside the fine wheel. The claim reads the insertion tail RAM, so
  // insertions are held for that cycle.
  assign idx = ptr_q[CoarseWidth-1:0];
  assign walk_idle = walk_free && !emit_valid && !reins_valid_q;
  assign claim = want_q && !(ins_valid_i && ins_idx_i == idx);
  assign period_start = {ptr_q - 1'b1, HalfWidth'(0)} + SlotNumWidth'(FineGuard);
  assign start_gap = fine_ptr_i - period_start;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ptr_q <= '0;
      want_q <= 1'b0;
      due_q <= 1'b0;
      claim_ne_ins_q <= 1'b0;
      claim_ne_casc_q <= 1'b0;
    end else begin
      if (sync_i) begin
        ptr_q <= sync_period_i + PeriodNumWidth'(2);
      end else if (claim) begin
        ptr_q <= ptr_q + 1'b1;
      end
      due_q  <= !start_gap[SlotNumWidth-1];
      want_q <= run_i && walk_idle && due_q && !claim && !want_q;
      if (claim) begin
        claim_ne_ins_q  <= ne_ins_q[idx];
        claim_ne_casc_q <= ne_casc_q[idx];
      end
    end
  end

  // WALK
  atr_wheel_walk #(
      .EntryWidth(EntryWidth),
      .NodeWidth (NodeWidth),
      .DeferHead (1'b0)
  ) u_walk (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .claim_i      (claim),
      .claim_ready_o(walk_free),
      .ne_a_i       (claim_ne_ins_q),
      .ne_b_i       (claim_ne_casc_q),
      .tail_a_i     (tail_ins_rdata),
      .tail_b_i     (tail_casc_rdata),
      .head_a_i     (head_ins_rdata),
      .head_b_i     (head_casc_rdata),
      .next_a_re_o  (next_ins_re),
      .next_b_re_o  (next_casc_re),
      .next_raddr_o (next_raddr),
      .next_a_i     (next_ins_rdata),
      .next_b_i     (next_casc_rdata),
      .emit_valid_o (emit_valid),
      .emit_o       (emit),
      .look_valid_o (look_valid),
      .look_o       (look)
  );

  assign look_valid_o = look_valid;
  assign look_slot_o  = look.slot;

  // CASCADE STEP
  // A live node due in the claimed period goes to its fine slot, or one slot past the
  // transfer pointer if the cascade is late. A node due later is put back in the coarse
  // wheel, and a stale node is dropped.
  logic emit_live;
  logic [PeriodNumWidth-1:0] emit_period, period_gap, clamp_gap;
  logic [SlotNumWidth-1:0] emit_slot, late_gap;
  logic emit_near, emit_far;
  logic reins;
  logic [CoarseWidth-1:0] reins_idx;

  assign emit_live = emit_live_i;
  assign emit_period = emit.due[CycleWidth-1:PeriodShift];
  assign emit_slot = emit.due[CycleWidth-1:SlotShift];
  assign period_gap = emit_period - ptr_q;
  assign clamp_gap = period_gap - Clamp;
  assign late_gap = emit_slot - fine_ptr_i - 1'b1;
  assign emit_near = period_gap[PeriodNumWidth-1];
  assign emit_far = !clamp_gap[PeriodNumWidth-1] && clamp_gap != '0;
  assign reins = emit_valid && emit_live && !emit_near;
  assign reins_idx = emit_far ? CoarseWidth'(ptr_q + Clamp) : emit_period[CoarseWidth-1:0];

  assign fine_valid_o = emit_valid && emit_live && emit_near;
  assign fine_slot_o = late_gap[SlotNumWidth-1] ? fine_ptr_i + 1'b1 : emit_slot;
  assign fine_idx_o = fine_slot_o[FineWidth-1:0];
  assign fine_entry_o = emit;  // also the dropped node
  assign drop_valid_o = emit_valid && !emit_live;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reins_valid_q <= 1'b0;
    end else begin
      reins_valid_q <= reins;
    end
  end

  always_ff @(posedge clk_i) begin
    reins_idx_q   <= reins_idx;
    reins_entry_q <= emit;
  end

  // LIST WRITES
  logic ins_head_we, ins_next_we, casc_head_we, casc_next_we;

  assign ins_head_we  = ins_valid_i && !ne_ins_q[ins_idx_i];
  assign ins_next_we  = ins_valid_i && ne_ins_q[ins_idx_i];
  assign casc_head_we = reins_valid_q && !ne_casc_q[reins_idx_q];
  assign casc_next_we = reins_valid_q && ne_casc_q[reins_idx_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ne_ins_q  <= '0;
      ne_casc_q <= '0;
    end else begin
      if (claim) begin
        ne_ins_q[idx]  <= 1'b0;
        ne_casc_q[idx] <= 1'b0;
      end
      if (ins_valid_i) begin
        ne_ins_q[ins_idx_i] <= 1'b1;
      end
      if (reins_valid_q) begin
        ne_casc_q[reins_idx_q] <= 1'b1;
      end
    end
  end

  // RAMS
  atr_sram_1r1w #(
      .DEPTH(CoarseSlots),
      .WIDTH(EntryWidth)
  ) u_head_ins (
      .clk_i  (clk_i),
      .re_i   (claim),
      .raddr_i(idx),
      .rdata_o(head_ins_rdata),
      .we_i   (ins_head_we),
      .waddr_i(ins_idx_i),
      .wdata_i(ins_entry_i)
  );

  atr_sram_1r1w #(
      .DEPTH(NodeCount),
      .WIDTH(EntryWidth)
  ) u_next_ins (
      .clk_i  (clk_i),
      .re_i   (next_ins_re),
      .raddr_i(next_raddr),
      .rdata_o(next_ins_rdata),
      .we_i   (ins_next_we),
      .waddr_i(tail_ins_rdata),
      .wdata_i(ins_entry_i)
  );

  // Back-to-back insertions into one slot read the tail the previous one writes.
  atr_sram_1r1w #(
      .DEPTH(CoarseSlots),
      .WIDTH(NodeWidth),
      .WRITE_FIRST(1'b1)
  ) u_tail_ins (
      .clk_i  (clk_i),
      .re_i   (ins_tail_re_i || claim),
      .raddr_i(claim ? idx : ins_tail_idx_i),
      .rdata_o(tail_ins_rdata),
      .we_i   (ins_valid_i),
      .waddr_i(ins_idx_i),
      .wdata_i(ins_entry_i[EntryWidth-1-:NodeWidth])
  );

  atr_sram_1r1w #(
      .DEPTH(CoarseSlots),
      .WIDTH(EntryWidth)
  ) u_head_casc (
      .clk_i  (clk_i),
      .re_i   (claim),
      .raddr_i(idx),
      .rdata_o(head_casc_rdata),
      .we_i   (casc_head_we),
      .waddr_i(reins_idx_q),
      .wdata_i(reins_entry_q)
  );

  atr_sram_1r1w #(
      .DEPTH(NodeCount),
      .WIDTH(EntryWidth)
  ) u_next_casc (
      .clk_i  (clk_i),
      .re_i   (next_casc_re),
      .raddr_i(next_raddr),
      .rdata_o(next_casc_rdata),
      .we_i   (casc_next_we),
      .waddr_i(tail_casc_rdata),
      .wdata_i(reins_entry_q)
  );

  atr_sram_1r1w #(
      .DEPTH(CoarseSlots),
      .WIDTH(NodeWidth),
      .WRITE_FIRST(1'b1)
  ) u_tail_casc (
      .clk_i  (clk_i),
      .re_i   (reins || claim),
      .raddr_i(claim ? idx : reins_idx),
      .rdata_o(tail_casc_rdata),
      .we_i   (reins_valid_q),
      .waddr_i(reins_idx_q),
      .wdata_i(reins_entry_q.node)
  );

  assign ptr_o = ptr_q;
  assign claim_o = claim;
  assign hold_ins_o = want_q;

  // ASSERTIONS
  // one per RAM, for the port table
  `ATR_ASSERT(HeadInsPorts_A, $countones({claim}) <= 1 && $countones({ins_head_we}) <= 1)
  `ATR_ASSERT(NextInsPorts_A, $countones({next_ins_re}) <= 1 && $countones({ins_next_we}) <= 1)
  `ATR_ASSERT(TailInsPorts_A, $countones({ins_tail_re_i, claim}) <= 1 && $countones({ins_valid_i})
              <= 1)
  `ATR_ASSERT(HeadCascPorts_A, $countones({claim}) <= 1 && $countones({casc_head_we}) <= 1)
  `ATR_ASSERT(NextCascPorts_A, $countones({next_casc_re}) <= 1 && $countones({casc_next_we}) <= 1)
  `ATR_ASSERT(TailCascPorts_A, $countones({reins, claim}) <= 1 && $countones({reins_valid_q}) <= 1)

  `ATR_ASSERT(ClaimWhenIdle_A, !claim || walk_idle)
  `ATR_ASSERT(NoInsIntoClaimed_A, !(ins_valid_i && claim && ins_idx_i == idx))
  `ATR_ASSERT(CascadedFromClaimed_A, !fine_valid_o || period_gap + 1'b1 == '0)
  `ATR_ASSERT(ReinsertBehindClaim_A, !reins || (reins_idx != idx - 1'b1))

endmodule
