// Fetch entry allocation among the streams, the sequencer and the scanner, and record bitmap updates.
`include "atr_assert.svh"

module atr_spill_alloc
  import atr_pkg::*;
  import atr_spill_pkg::*;
(
    input logic clk_i,  // checks only
    input logic rst_ni,

    // fetch entries and write-back entries
    input logic [  FetchEntries-1:0] fe_valid_i,
    input logic [   FlowIdWidth-1:0] fe_flow_i     [  FetchEntries],
    input logic                      free_any_i,
    input logic [   FetchIdxWidth:0] back_used_i,
    input logic [SpillWbEntries-1:0] wb_unsettled_i,
    input logic [   FlowIdWidth-1:0] wb_flow_i     [SpillWbEntries],

    // requests
    input  logic                   ev_req_i,
    input  logic [FlowIdWidth-1:0] ev_flow_i,
    output logic                   ev_blocked_o,
    output logic                   ev_grant_o,
    input  logic                   db_req_i,
    input  logic [FlowIdWidth-1:0] db_flow_i,
    output logic                   db_blocked_o,
    output logic                   db_grant_o,
    input  logic                   ctl_req_i,
    input  logic [FlowIdWidth-1:0] job_flow_i,
    input  logic                   ctl_reserve_i,
    input  logic                   cmd_active_i,
    input  logic [  SlotWidth-1:0] cmd_slot_i,
    input  logic [   CmdHolds-1:0] hold_valid_i,  // answered commands not yet carried out
    input  logic [  SlotWidth-1:0] hold_slot_i   [CmdHolds],
    input  logic                   ev_turn_i,     // the event beat passes the command's hold
    input  logic                   db_turn_i,     // the doorbell beat passes the command's hold
    output logic                   ctl_grant_o,
    input  logic                   scan_cand_i,
    input  logic [FlowIdWidth-1:0] scan_flow_i,
    output logic                   scan_grant_o,
    output logic                   scan_skip_o,
    output logic                   alloc_o,
    output logic [FlowIdWidth-1:0] alloc_flow_o,

    // bitmap updates: takes, evicted flows with work, and the sequencer's clear
    input  logic                   wb_set_valid_i,
    output logic                   wb_set_ready_o,
    input  logic [FlowIdWidth-1:0] wb_set_flow_i,
    input  logic                   ctl_clear_req_i,
    output logic                   ctl_clear_grant_o,
    output logic                   op_valid_o,
    output logic                   op_set_o,
    output logic [FlowIdWidth-1:0] op_flow_o
);

  localparam int unsigned FetchCountWidth = FetchIdxWidth + 1;

  // A flow whose evicted rows or bitmap bit are still to come takes no fetch entry, so the
  // bit is never set after the entry has cleared it.
  function automatic logic unsettled(logic [FlowIdWidth-1:0] flow,
                                     logic [SpillWbEntries-1:0] pending,
                                     logic [FlowIdWidth-1:0] flows[SpillWbEntries]);
    logic hit;
    hit = 1'b0;
    for (int unsigned w = 0; w < SpillWbEntries; w++) begin
      hit |= pending[w] && flows[w] == flow;
    end
    return hit;
  endfunction

  function automatic logic held(logic [FlowIdWidth-1:0] flow, logic [CmdHolds-1:0] valid,
                                logic [SlotWidth-1:0] slots[CmdHolds]);
    logic hit;
    hit = 1'b0;
    for (int unsigned h = 0; h < CmdHolds; h++) begin
      hit |= valid[h] && slots[h] == slot_of(flow);
    end
    return hit;
  endfunction

  // ALLOCATION
  // One fetch entry is taken per cycle: a command first, then the event stream, doorbells and
  // the scanner. A command keeps other takes off its slot from its arrival until it has been
  // carried out, and a command that found no free entry keeps the next one for itself. A beat
  // with the slot's turn passes only the command that is still waiting to be taken up.
  logic alloc_scan_req;
  logic scan_slot_blocked;

  assign ev_blocked_o = (cmd_active_i && !ev_turn_i && slot_of(
      ev_flow_i
  ) == cmd_slot_i) || held(
      ev_flow_i, hold_valid_i, hold_slot_i
  ) || unsettled(
      ev_flow_i, wb_unsettled_i, wb_flow_i
  );
  assign db_blocked_o = (cmd_active_i && !db_turn_i && slot_of(
      db_flow_i
  ) == cmd_slot_i) || held(
      db_flow_i, hold_valid_i, hold_slot_i
  ) || unsettled(
      db_flow_i, wb_unsettled_i, wb_flow_i
  );
  assign scan_slot_blocked = (cmd_active_i && slot_of(
      scan_flow_i
  ) == cmd_slot_i) || held(
      scan_flow_i, hold_valid_i, hold_slot_i
  ) || unsettled(
      scan_flow_i, wb_unsettled_i, wb_flow_i
  );

  assign ctl_grant_o = ctl_req_i && free_any_i;
  assign ev_grant_o = ev_req_i && free_any_i && !ctl_req_i && !ctl_reserve_i;
  assign db_grant_o = db_req_i && free_any_i && !ctl_req_i && !ctl_reserve_i && !ev_req_i;
  assign scan_grant_o = alloc_scan_req && free_any_i && !ctl_req_i && !ctl_reserve_i &&
                      !ev_req_i && !db_req_i && !ctl_clear_req_i;
  assign alloc_o = ev_grant_o || db_grant_o || ctl_grant_o || scan_grant_o;
  always_comb begin
    alloc_flow_o = scan_flow_i;
    if (ev_grant_o) begin
      alloc_flow_o = ev_flow_i;
    end else if (db_grant_o) begin
      alloc_flow_o = db_flow_i;
    end else if (ctl_grant_o) begin
      alloc_flow_o = job_flow_i;
    end
  end

  // BITMAP UPDATES
  fe_match_t scan_match;

  // Takes clear their flow's bit first, then evicted flows with work set theirs.
  always_comb begin
    op_valid_o        = 1'b1;
    op_set_o          = 1'b0;
    op_flow_o         = alloc_flow_o;
    wb_set_ready_o    = 1'b0;
    ctl_clear_grant_o = 1'b0;
    if (alloc_o) begin
      op_valid_o = 1'b1;
    end else if (wb_set_valid_i) begin
      op_set_o = 1'b1;
      op_flow_o = wb_set_flow_i;
      wb_set_ready_o = 1'b1;
    end else if (ctl_clear_req_i) begin
      op_flow_o    = job_flow_i;
      ctl_clear_grant_o = 1'b1;
    end else begin
      op_valid_o = 1'b0;
    end
  end

  assign scan_match = fe_match(scan_flow_i, fe_valid_i, fe_flow_i);
  assign alloc_scan_req = scan_cand_i && (back_used_i < FetchCountWidth'(FetchBackMax)) &&
                          !scan_match.id_hit && !scan_match.slot_other && !scan_slot_blocked;
  assign scan_skip_o = scan_cand_i && !alloc_o && !wb_set_valid_i && !ctl_clear_req_i &&
                     (scan_match.id_hit || scan_match.slot_other);

  logic unused_match;
  assign unused_match = ^scan_match.id_index;

  // CHECKS
  `ATR_ASSERT(OneAllocPerCycle_A, $onehot0({ev_grant_o, db_grant_o, ctl_grant_o, scan_grant_o}))
  `ATR_ASSERT(AllocNewId_A, alloc_o |-> !fe_match(alloc_flow_o, fe_valid_i, fe_flow_i).id_hit)
  `ATR_ASSERT(AllocFreeSlot_A, alloc_o |-> !fe_match(alloc_flow_o, fe_valid_i, fe_flow_i
                               ).slot_other)
  `ATR_ASSERT(BackBound_A, back_used_i <= FetchCountWidth'(FetchBackMax))

endmodule
