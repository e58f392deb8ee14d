// Job pick of the spill sequencer: failures, rotating installs and evicts, and the command's turn.
`include "atr_assert.svh"

module atr_spill_pick
  import atr_pkg::*;
  import atr_spill_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic idle_i,  // the sequencer takes a job this cycle if one is picked
    input logic fetch_i,  // the command is taking its fetch entry
    input logic done_i,  // the command completes
    input logic fetch_grant_i,

    // fetch entries and write-back entries
    input logic [  FetchEntries-1:0] fe_valid_i,
    input logic [   FlowIdWidth-1:0] fe_flow_i      [  FetchEntries],
    input logic [  FetchEntries-1:0] fe_fail_i,
    input logic [  FetchEntries-1:0] fe_ready_i,
    input logic [  FetchEntries-1:0] fe_evict_i,
    input logic [SpillWbEntries-1:0] wb_busy_i,
    input logic [SpillWbEntries-1:0] wb_unsettled_i,
    input logic [   FlowIdWidth-1:0] wb_flow_i      [SpillWbEntries],
    input logic                      wb_free_any_i,
    input logic                      wb_fail_valid_i,

    input logic                      cmd_valid_i,
    input cmd_op_e                   cmd_op_i,
    input logic    [FlowIdWidth-1:0] cmd_flow_i,

    output logic                     pick_wb_fail_o,
    output logic                     pick_fetch_fail_o,
    output logic [FetchIdxWidth-1:0] fail_index_o,
    output logic                     pick_install_o,
    output logic [FetchIdxWidth-1:0] install_index_o,
    output logic                     pick_evict_o,
    output logic [FetchIdxWidth-1:0] evict_index_o,
    output logic                     pick_cmd_o,
    output logic                     cmd_clear_o,        // the command's slot and ID are free to go
    output logic                     reserve_o
);

  logic fail_found;
  logic install_found;
  logic evict_found;
  logic cmd_wb_busy;
  logic cmd_wb_unsettled;
  fe_match_t cmd_match;

  atr_ffs #(
      .WIDTH(FetchEntries)
  ) u_fail_pick (
      .bits_i (fe_fail_i),
      .any_o  (fail_found),
      .index_o(fail_index_o)
  );

  logic cmd_turn_q;  // an install or evict has gone since the waiting command's last job
  logic cmd_reserve_q;  // the next free fetch entry is kept for the command
  logic [FetchEntries-1:0] unused_install_grant;
  logic [FetchEntries-1:0] unused_evict_grant;
  logic [FetchEntries-1:0] slot_unsettled;
  logic [FetchEntries-1:0] slot_unsettled_q;
  logic [FetchEntries-1:0] install_ready;

  // SLOT SETTLED
  // An install waits until the lanes have returned every evicted record of its slot, so that
  // no lane still holds an op of the previous occupant when the install writes. The grant
  // lane returns its beats only from its evict op, which can wait behind a stalled grant
  // port. The compare is registered. A fetch entry reaches FeReady only after its read, well
  // over a cycle after the handshake of any evict of its slot.
  always_comb begin
    for (int unsigned e = 0; e < FetchEntries; e++) begin
      slot_unsettled[e] = 1'b0;
      for (int unsigned w = 0; w < SpillWbEntries; w++) begin
        slot_unsettled[e] |= wb_unsettled_i[w] && slot_of(wb_flow_i[w]) == slot_of(fe_flow_i[e]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_unsettled_q <= '0;
    end else begin
      slot_unsettled_q <= slot_unsettled;
    end
  end

  assign install_ready = fe_ready_i & ~slot_unsettled_q;

  // Installs and evicts each rotate over the fetch entries, so no entry waits behind a
  // stream of others of lower index.
  atr_rr_arb #(
      .N(FetchEntries)
  ) u_install_pick (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (install_ready),
      .ready_i    (pick_install_o),
      .valid_o    (install_found),
      .grant_o    (unused_install_grant),
      .grant_idx_o(install_index_o)
  );

  atr_rr_arb #(
      .N(FetchEntries)
  ) u_evict_pick (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (fe_evict_i),
      .ready_i    (pick_evict_o),
      .valid_o    (evict_found),
      .grant_o    (unused_evict_grant),
      .grant_idx_o(evict_index_o)
  );

  always_comb begin
    cmd_wb_busy      = 1'b0;
    cmd_wb_unsettled = 1'b0;
    for (int unsigned w = 0; w < SpillWbEntries; w++) begin
      cmd_wb_busy |= wb_busy_i[w] && (wb_flow_i[w] == cmd_flow_i);
      cmd_wb_unsettled |= wb_unsettled_i[w] && (wb_flow_i[w] == cmd_flow_i);
    end
  end

  // A create needs its slot and its ID free of fetches and write-backs, a destroy or modify
  // needs its slot free of fetches and its ID's evicted rows and bitmap bit settled.
  assign cmd_match = fe_match(cmd_flow_i, fe_valid_i, fe_flow_i);
  assign cmd_clear_o = (cmd_op_i == CmdCreate) ?
      (!cmd_match.id_hit && !cmd_match.slot_other && !cmd_wb_busy && wb_free_any_i) :
      (!cmd_match.id_hit && !cmd_match.slot_other && !cmd_wb_unsettled);

  // PICK
  // Failures go first. A command that can go takes every other job while installs or evicts
  // wait, so a stream of misses cannot hold it off.
  logic other_job;

  assign other_job = install_found || (evict_found && wb_free_any_i);
  assign pick_wb_fail_o = idle_i && wb_fail_valid_i;
  assign pick_fetch_fail_o = idle_i && !wb_fail_valid_i && fail_found;
  assign pick_cmd_o = idle_i && !wb_fail_valid_i && !fail_found && cmd_valid_i && cmd_clear_o &&
      (cmd_turn_q || !other_job);
  assign pick_install_o = idle_i && !wb_fail_valid_i && !fail_found && !pick_cmd_o && install_found;
  assign pick_evict_o = idle_i && !wb_fail_valid_i && !fail_found && !pick_cmd_o && !install_found &&
      evict_found && wb_free_any_i;

  // The turn and the reservation end with the command's own job and its fetch entry.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_turn_q    <= 1'b0;
      cmd_reserve_q <= 1'b0;
    end else begin
      if (pick_cmd_o) begin
        cmd_turn_q <= 1'b0;
      end else if ((pick_install_o || pick_evict_o) && cmd_valid_i) begin
        cmd_turn_q <= 1'b1;
      end
      if (fetch_grant_i || done_i) begin
        cmd_reserve_q <= 1'b0;
      end else if (fetch_i) begin
        cmd_reserve_q <= 1'b1;
      end
    end
  end

  assign reserve_o = cmd_reserve_q;

  logic unused_match;
  assign unused_match = ^cmd_match.id_index;

  // CHECKS
  `ATR_ASSERT(InstallSettled_A, pick_install_o |-> !slot_unsettled[install_index_o])
  `ATR_ASSERT(OneJob_A, $onehot0({pick_wb_fail_o, pick_fetch_fail_o, pick_install_o, pick_evict_o,
                                  pick_cmd_o}))

endmodule
