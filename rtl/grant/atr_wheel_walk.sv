// Walker that moves the nodes of one claimed wheel slot out at one node per clock.
`include "atr_assert.svh"

module atr_wheel_walk
  import atr_wheel_pkg::*;
#(
    parameter int unsigned EntryWidth = 64,
    parameter int unsigned NodeWidth = 13,
    parameter bit DeferHead = 1'b0,
    parameter bit Overlap = 1'b0  // next claim may come in the last cycle of a walk
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  claim_i,
    output logic                  claim_ready_o,
    input  logic                  ne_a_i,         // slot state, the cycle after the claim
    input  logic                  ne_b_i,
    input  logic [ NodeWidth-1:0] tail_a_i,
    input  logic [ NodeWidth-1:0] tail_b_i,
    input  logic [EntryWidth-1:0] head_a_i,
    input  logic [EntryWidth-1:0] head_b_i,
    output logic                  next_a_re_o,
    output logic                  next_b_re_o,
    output logic [ NodeWidth-1:0] next_raddr_o,
    input  logic [EntryWidth-1:0] next_a_i,
    input  logic [EntryWidth-1:0] next_b_i,
    output logic                  emit_valid_o,
    output logic [EntryWidth-1:0] emit_o,
    output logic                  look_valid_o,   // emit_valid_o of the next cycle
    output logic [EntryWidth-1:0] look_o
);

  walk_state_e state_q, state_d;
  logic list_q, list_d;  // 0 list a, 1 list b
  logic from_ram_q, from_ram_d;
  logic ne_b_q;
  logic [NodeWidth-1:0] tail_a_q, tail_b_q;
  logic [EntryWidth-1:0] head_b_q;
  logic [EntryWidth-1:0] defer_q, defer_d;
  logic defer_valid_q, defer_valid_d;
  logic emit_valid_q, emit_valid_d;
  logic [EntryWidth-1:0] emit_q, emit_d;

  logic heads;
  logic ne_b;
  logic [NodeWidth-1:0] tail_a, tail_b, cur_tail;
  logic cur_list;
  logic [EntryWidth-1:0] cur;
  logic [NodeWidth-1:0] cur_node;
  logic moving;
  logic last;
  logic more;
  logic carry;
  logic finish;
  logic hold;

  // CURRENT NODE
  assign heads  = state_q == WalkHeads;
  assign ne_b   = heads ? ne_b_i : ne_b_q;
  assign tail_a = heads ? tail_a_i : tail_a_q;
  assign tail_b = heads ? tail_b_i : tail_b_q;

  always_comb begin
    if (heads) begin
      cur_list = !ne_a_i;
      cur = ne_a_i ? head_a_i : head_b_i;
    end else begin
      cur_list = list_q;
      if (from_ram_q) begin
        cur = list_q ? next_b_i : next_a_i;
      end else begin
        cur = head_b_q;
      end
    end
  end

  assign cur_node = cur[EntryWidth-1-:NodeWidth];
  assign cur_tail = cur_list ? tail_b : tail_a;
  assign last = cur_node == cur_tail;
  assign moving = (heads && (ne_a_i || ne_b_i)) || state_q == WalkNext;
  assign more = !last || (!cur_list && ne_b);

  // The first node of a slot with two or more nodes is emitted last, which rotates the
  // order of nodes that stay together from slot to slot.
  // A held node may be carried into the walk of the next slot when that claim overlaps the
  // last cycle. Its heads cycle then emits the carried node and holds its own first node
  // even when alone, so every cycle of a busy transfer moves one node.
  assign carry = heads && defer_valid_q;
  assign hold = DeferHead && heads && moving && (more || carry);
  assign finish = state_q == WalkLast || ((heads || state_q == WalkNext) && (!moving || !more));

  // NEXT STATE
  always_comb begin
    state_d = state_q;
    list_d = list_q;
    from_ram_d = from_ram_q;
    defer_d = defer_q;
    defer_valid_d = defer_valid_q;
    emit_valid_d = 1'b0;
    emit_d = emit_q;
    next_a_re_o = 1'b0;
    next_b_re_o = 1'b0;
    next_raddr_o = cur_node;

    case (state_q)
      WalkIdle: begin
        if (claim_i) begin
          state_d = WalkHeads;
        end
      end
      WalkHeads, WalkNext: begin
        if (carry) begin
          emit_valid_d = 1'b1;
          emit_d = defer_q;
          defer_valid_d = 1'b0;
        end
        if (!moving) begin
          state_d = WalkIdle;
        end else begin
          if (hold) begin
            defer_d = cur;
            defer_valid_d = 1'b1;
          end else begin
            emit_valid_d = 1'b1;
            emit_d = cur;
          end

          if (!last) begin
            next_a_re_o = !cur_list;
            next_b_re_o = cur_list;
            state_d = WalkNext;
            list_d = cur_list;
            from_ram_d = 1'b1;
          end else if (!cur_list && ne_b) begin
            state_d = WalkNext;
            list_d = 1'b1;
            from_ram_d = 1'b0;
          end else if (defer_valid_d) begin
            state_d = WalkLast;
          end else begin
            state_d = WalkIdle;
          end
        end
      end
      WalkLast: begin
        emit_valid_d = 1'b1;
        emit_d = defer_q;
        defer_valid_d = 1'b0;
        state_d = WalkIdle;
      end
      default: state_d = WalkIdle;
    endcase

    // A claim in the last cycle starts the next walk at once, with any held node carried.
    if (claim_i) begin
      state_d = WalkHeads;
    end
  end

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= WalkIdle;
      list_q <= 1'b0;
      from_ram_q <= 1'b0;
      ne_b_q <= 1'b0;
      defer_valid_q <= 1'b0;
      emit_valid_q <= 1'b0;
    end else begin
      state_q <= state_d;
      list_q <= list_d;
      from_ram_q <= from_ram_d;
      if (heads) begin
        ne_b_q <= ne_b_i;
      end
      defer_valid_q <= defer_valid_d;
      emit_valid_q  <= emit_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (heads) begin
      tail_a_q <= tail_a_i;
      tail_b_q <= tail_b_i;
      head_b_q <= head_b_i;
    end
    defer_q <= defer_d;
    emit_q  <= emit_d;
  end

  assign claim_ready_o = state_q == WalkIdle || (Overlap && finish);
  assign emit_valid_o = emit_valid_q;
  assign emit_o = emit_q;
  assign look_valid_o = emit_valid_d;
  assign look_o = emit_d;

  // ASSERTIONS
  `ATR_ASSERT(ClaimWhenReady_A, !claim_i || claim_ready_o)
  `ATR_ASSERT(OneLinkRead_A, !(next_a_re_o && next_b_re_o))
  `ATR_ASSERT(CarryOnlyWithOverlap_A, Overlap || !carry)

endmodule
