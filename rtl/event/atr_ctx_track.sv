// Row matches between ops in flight, computed from the tags one cycle before they are used.
`include "atr_assert.svh"

module atr_ctx_track #(
    parameter int unsigned SlotWidth = 12,
    parameter int unsigned PathWidth = 3,
    parameter int unsigned Positions = 15,
    parameter int unsigned Groups = 2  // copies of the row selects, one per field group
) (
    input logic clk_i,
    input logic rst_ni,
    input logic stall_i,  // issue to modify B hold, the side band moves
    input logic iss_go_i,
    // tags of the issue and read registers
    input logic iss_live_i,
    input logic [SlotWidth-1:0] iss_slot_i,
    input logic [PathWidth-1:0] iss_path_i,
    input logic rd_live_i,
    input logic [SlotWidth-1:0] rd_slot_i,
    input logic [PathWidth-1:0] rd_path_i,
    // tags from modify A (0) to publish (Positions - 1), youngest first
    input logic [Positions-1:0] live_i,
    input logic [SlotWidth-1:0] slot_i[Positions],
    input logic [PathWidth-1:0] path_i[Positions],
    // read decision of the op in the issue register
    output logic iss_flow_busy_o,
    output logic iss_path_busy_o,
    output logic iss_pub_flow_o,
    output logic iss_pub_path_o,
    // one-hot selects over the positions, valid in the cycle they are used
    output logic [Groups-1:0][Positions-1:0] rd_flow_sel_o,  // publish first, then youngest
    output logic [Positions-1:0] rd_path_sel_o,
    output logic [Positions-1:0] rd_prof_sel_o,  // youngest past modify A
    output logic [Groups-1:0][Positions-1:0] m1_flow_sel_o,  // bit 0: own image
    output logic [Positions-1:0] m1_path_sel_o,
    output logic [Positions-1:0] m2_path_sel_o,  // bit 1: own image
    output logic cc_pub_flow_o,
    output logic cc_pub_path_o
);

  localparam int unsigned Pub = Positions - 1;
  localparam int unsigned FirstBand = 3;

  typedef struct packed {
    logic                 live;
    logic [SlotWidth-1:0] slot;
    logic [PathWidth-1:0] path;
  } tag_t;

  typedef struct packed {
    logic [Positions-1:0] flow;
    logic [Positions-1:0] path;
  } match_t;

  function automatic match_t match(tag_t key, tag_t list[Positions]);
    match_t result;
    for (int unsigned i = 0; i < Positions; i++) begin
      result.flow[i] = key.live && list[i].live && (list[i].slot == key.slot);
      result.path[i] = result.flow[i] && (list[i].path == key.path);
    end
    return result;
  endfunction

  // Youngest set bit at or above first.
  function automatic logic [Positions-1:0] youngest(logic [Positions-1:0] hits, int unsigned first);
    logic [Positions-1:0] result;
    logic found;
    result = '0;
    found  = 1'b0;
    for (int unsigned i = first; i < Positions; i++) begin
      if (hits[i] && !found) begin
        result[i] = 1'b1;
        found     = 1'b1;
      end
    end
    return result;
  endfunction

  // Youngest set bit above own, else own.
  function automatic logic [Positions-1:0] youngest_or_own(logic [Positions-1:0] hits,
                                                           int unsigned own);
    logic [Positions-1:0] result;
    result = youngest(hits, own + 1);
    if (result == '0) begin
      result[own] = 1'b1;
    end
    return result;
  endfunction

  function automatic logic [Positions-1:0] pub_first(logic [Positions-1:0] hits);
    return hits[Pub] ? (Positions'(1) << Pub) : youngest(hits, 0);
  endfunction

  // CURRENT AND NEXT TAGS
  tag_t now_tag [Positions];
  tag_t run_tag [Positions];  // next cycle, front moving
  tag_t hold_tag[Positions];  // next cycle, front stalled
  tag_t iss_tag;
  tag_t rd_tag;
  tag_t ma_tag;
  tag_t mb_tag;

  always_comb begin
    for (int unsigned i = 0; i < Positions; i++) begin
      now_tag[i] = '{live: live_i[i], slot: slot_i[i], path: path_i[i]};
    end
  end

  assign iss_tag = '{live: iss_live_i, slot: iss_slot_i, path: iss_path_i};
  assign rd_tag  = '{live: rd_live_i, slot: rd_slot_i, path: rd_path_i};
  assign ma_tag  = now_tag[0];
  assign mb_tag  = now_tag[1];

  always_comb begin
    run_tag[0] = rd_tag;
    for (int unsigned i = 1; i < Positions; i++) begin
      run_tag[i] = now_tag[i-1];
    end
    for (int unsigned i = 0; i < FirstBand; i++) begin
      hold_tag[i] = now_tag[i];
    end
    hold_tag[FirstBand] = '0;
    for (int unsigned i = FirstBand + 1; i < Positions; i++) begin
      hold_tag[i] = now_tag[i-1];
    end
  end

  // ISSUE
  match_t iss_now;

  always_comb begin
    iss_now         = match(iss_tag, now_tag);
    iss_flow_busy_o = iss_live_i && rd_live_i && (rd_slot_i == iss_slot_i);
    iss_path_busy_o = iss_flow_busy_o && (rd_path_i == iss_path_i);
    for (int unsigned i = 0; i < Pub; i++) begin
      iss_flow_busy_o |= iss_now.flow[i];
      iss_path_busy_o |= iss_now.path[i];
    end
    iss_pub_flow_o = iss_now.flow[Pub];
    iss_pub_path_o = iss_now.path[Pub];
  end

  // NEXT-CYCLE MATCHES
  // Both outcomes of the stall are computed and the stall picks one at the register.
  match_t rd_run;
  match_t rd_hold;
  match_t ma_run;
  match_t ma_hold;
  // verilator lint_off UNUSEDSIGNAL
  match_t mb_run;  // modify B forwards path fields only
  match_t mb_hold;
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    rd_run  = match(iss_tag, run_tag);
    rd_hold = match(rd_tag, hold_tag);
    ma_run  = match(rd_tag, run_tag);
    ma_hold = match(ma_tag, hold_tag);
    mb_run  = match(ma_tag, run_tag);
    mb_hold = match(mb_tag, hold_tag);
  end

  // NEXT FLOW SELECTS
  logic [Positions-1:0] rd_flow_next;
  logic [Positions-1:0] m1_flow_next;

  always_comb begin
    if (stall_i) begin
      rd_flow_next = pub_first(rd_hold.flow);
      m1_flow_next = youngest_or_own(ma_hold.flow, 0);
    end else begin
      rd_flow_next = iss_go_i ? pub_first(rd_run.flow) : '0;
      m1_flow_next = youngest_or_own(ma_run.flow, 0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_path_sel_o <= '0;
      rd_prof_sel_o <= '0;
      m1_path_sel_o <= '0;
      m2_path_sel_o <= Positions'(2);
      cc_pub_flow_o <= 1'b0;
      cc_pub_path_o <= 1'b0;
    end else if (stall_i) begin
      rd_path_sel_o <= pub_first(rd_hold.path);
      rd_prof_sel_o <= youngest(rd_hold.flow, 1);
      m1_path_sel_o <= youngest(ma_hold.path, 1);
      m2_path_sel_o <= youngest_or_own(mb_hold.path, 1);
      cc_pub_flow_o <= now_tag[2].live && now_tag[Pub-1].live
          && (now_tag[2].slot == now_tag[Pub-1].slot);
      cc_pub_path_o <= now_tag[2].live && now_tag[Pub-1].live
          && (now_tag[2].slot == now_tag[Pub-1].slot) && (now_tag[2].path == now_tag[Pub-1].path);
    end else begin
      rd_path_sel_o <= iss_go_i ? pub_first(rd_run.path) : '0;
      rd_prof_sel_o <= iss_go_i ? youngest(rd_run.flow, 1) : '0;
      m1_path_sel_o <= youngest(ma_run.path, 1);
      m2_path_sel_o <= youngest_or_own(mb_run.path, 1);
      cc_pub_flow_o <= now_tag[1].live && now_tag[Pub-1].live
          && (now_tag[1].slot == now_tag[Pub-1].slot);
      cc_pub_path_o <= now_tag[1].live && now_tag[Pub-1].live
          && (now_tag[1].slot == now_tag[Pub-1].slot) && (now_tag[1].path == now_tag[Pub-1].path);
    end
  end

  // FLOW SELECT COPIES
  // Each group of flow-row fields has its own copy of the flow selects, so no flop drives the
  // whole row. The copies are kept because synthesis would otherwise merge them into one.
  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned g = 0; g < Groups; g++) begin
        rd_flow_sel_o[g] <= '0;
        m1_flow_sel_o[g] <= Positions'(1);
      end
    end else begin
      for (int unsigned g = 0; g < Groups; g++) begin
        rd_flow_sel_o[g] <= rd_flow_next;
        m1_flow_sel_o[g] <= m1_flow_next;
      end
    end
  end

  // ASSERTIONS
  `ATR_ASSERT(SelectsOneHot_A, $onehot0(rd_flow_sel_o[0]) && $onehot0(rd_path_sel_o) && $onehot0
              (rd_prof_sel_o) && $onehot(m1_flow_sel_o[0]) && $onehot0(m1_path_sel_o) && $onehot
              (m2_path_sel_o))
  logic copies_equal;

  always_comb begin
    copies_equal = 1'b1;
    for (int unsigned g = 1; g < Groups; g++) begin
      copies_equal &= (rd_flow_sel_o[g] == rd_flow_sel_o[0]) && (m1_flow_sel_o[g] == m1_flow_sel_o[0]);
    end
  end

  `ATR_ASSERT(CopiesEqual_A, copies_equal)
  `ATR_ASSERT(
      SelectsLive_A,
      ((rd_flow_sel_o[0] | rd_path_sel_o | (m1_flow_sel_o[0] & ~Positions'(1)) | m1_path_sel_o | (m2_path_sel_o & ~Positions'(2))) & ~live_i) == '0)

  `ATR_STATIC_ASSERT(PositionCount_A, Positions > FirstBand + 1)

endmodule
