// Doorbell lookup of the spill unit: one beat held with its ID state, passed, held or merged.
`include "atr_assert.svh"

module atr_spill_db
  import atr_pkg::*;
  import atr_spill_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,

    // doorbell stream
    input  logic          db_valid_i,
    output logic          db_ready_o,
    input  db_desc_t      db_i,
    output logic          db_out_valid_o,
    input  logic          db_out_ready_i,
    output spill_db_out_t db_out_o,

    // ID state and residency of the beat, read in its take cycle
    output logic                         take_o,
    output logic       [FlowIdWidth-1:0] flow_o,
    input  logic       [  IdRowBits-1:0] id_rdata_i,
    input  spill_res_t                   res_rdata_i,

    // table write of the current cycle
    input logic       [FlowIdWidth-1:0] job_flow_i,
    input logic                         id_we_i,
    input logic       [  IdRowBits-1:0] id_wdata_i,
    input logic                         res_we_i,
    input spill_res_t                   res_wdata_i,

    // fetch entries and allocation
    input  logic         [FetchEntries-1:0] fe_valid_i,
    input  fetch_phase_e                    fe_phase_i    [FetchEntries],
    input  logic         [ FlowIdWidth-1:0] fe_flow_i     [FetchEntries],
    input  logic         [FetchEntries-1:0] fe_held_i,
    input  logic         [    GenWidth-1:0] fe_gen_i      [FetchEntries],
    input  logic         [FetchEntries-1:0] fe_other_held_i,
    input  logic         [    PosWidth-1:0] fe_other_count_i[FetchEntries],
    input  logic         [    GenWidth-1:0] fe_other_gen_i  [FetchEntries],
    input  logic                            slot_blocked_i,
    output logic                            alloc_req_o,
    input  logic                            alloc_i,

    // a doorbell held in the flow's fetch entry
    output logic                     merge_o,
    output logic                     merge_other_o,  // into the second pair
    output logic [FetchIdxWidth-1:0] merge_entry_o,
    output logic [     PosWidth-1:0] count_o,        // of the held beat
    output logic [     GenWidth-1:0] gen_o,

    // the second pair of an installed or failed entry, passed on as a doorbell
    output logic                     release_o,
    output logic [FetchIdxWidth-1:0] release_entry_o,

    input  logic                          hold_i,       // drain ahead of an evict
    output logic [SpillOutCountWidth-1:0] out_count_o,
    output logic                          held_o,       // counts in COUNTER[47]
    output logic                          entry_wait_o, // held for a fetch entry
    output logic                          done_o        // the beat is passed, merged or has its entry
);

  // DOORBELL LOOKUP
  logic       dbb_valid_q;
  logic       dbb_fresh_q;
  db_desc_t   dbb_item_q;
  id_state_e  dbb_state_q;
  spill_res_t dbb_res_q;
  id_state_e  dbb_state;
  spill_res_t dbb_res;
  fe_match_t  dbb_match;
  logic       dbb_gen_other;
  logic       dbb_gen_third;
  logic       dbb_merge_other;
  logic [FetchEntries-1:0] release_ready;
  logic       dbb_pass;
  logic       dbb_not_live;
  logic       dbb_merge;
  logic       dbb_need_alloc;
  logic       dbb_stall;
  logic       dbb_done;
  logic       db_out_room;

  assign flow_o = dbb_item_q.flow;

  assign dbb_state = id_state_now(dbb_fresh_q, id_rdata_i, dbb_state_q, flow_o, id_we_i, job_flow_i,
                                 id_wdata_i);
  assign dbb_res = res_now(dbb_fresh_q, res_rdata_i, dbb_res_q, flow_o, res_we_i, job_flow_i,
                         res_wdata_i);

  assign dbb_match = fe_match(flow_o, fe_valid_i, fe_flow_i);

  // The entry keeps the counts of two generations. The second pair goes to the doorbell path
  // after the install, which judges it against the restored generation. Only a doorbell of a
  // third generation waits in the lookup for that.
  assign dbb_gen_other = fe_held_i[dbb_match.id_index] &&
                         fe_gen_i[dbb_match.id_index] != dbb_item_q.gen;
  assign dbb_gen_third = dbb_gen_other && fe_other_held_i[dbb_match.id_index] &&
                         fe_other_gen_i[dbb_match.id_index] != dbb_item_q.gen;

  // A doorbell of the flow waits until the second pair has gone, so that it stays behind it.
  always_comb begin
    for (int unsigned e = 0; e < FetchEntries; e++) begin
      release_ready[e] = fe_valid_i[e] && fe_other_held_i[e] &&
                         (fe_phase_i[e] == FeReplay || fe_phase_i[e] == FeDrop);
    end
  end

  always_comb begin
    dbb_pass       = 1'b0;
    dbb_not_live   = 1'b0;
    dbb_merge      = 1'b0;
    dbb_merge_other = 1'b0;
    dbb_need_alloc = 1'b0;
    dbb_stall      = 1'b0;
    if (!dbb_valid_q) begin
      dbb_stall = 1'b0;
    end else if (dbb_state != IdLive) begin
      dbb_pass     = 1'b1;
      dbb_not_live = 1'b1;
    end else if (dbb_match.id_hit) begin
      if (fe_phase_i[dbb_match.id_index] == FeInstall) begin
        dbb_stall = 1'b1;
      end else if (release_ready[dbb_match.id_index]) begin
        dbb_stall = 1'b1;
      end else if (fe_phase_i[dbb_match.id_index] == FeReplay) begin
        dbb_pass = 1'b1;
      end else if (dbb_gen_third) begin
        dbb_stall = 1'b1;
      end else begin
        dbb_merge       = 1'b1;
        dbb_merge_other = dbb_gen_other;
      end
    end else if (dbb_res.resident && dbb_res.tag == tag_of(flow_o)) begin
      dbb_pass = 1'b1;
    end else if (dbb_match.slot_other || slot_blocked_i) begin
      dbb_stall = 1'b1;
    end else begin
      dbb_need_alloc = 1'b1;
      dbb_stall      = !alloc_i;
    end
  end

  assign alloc_req_o = dbb_valid_q && dbb_need_alloc;
  assign dbb_done = dbb_valid_q && (dbb_pass ? db_out_room : (dbb_merge || alloc_i));
  assign db_ready_o = init_done_i && (!dbb_valid_q || dbb_done);
  assign take_o = db_valid_i && db_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dbb_valid_q <= 1'b0;
      dbb_fresh_q <= 1'b0;
      dbb_item_q  <= '0;
      dbb_state_q <= IdAbsent;
      dbb_res_q   <= '0;
    end else begin
      dbb_state_q <= dbb_state;
      dbb_res_q   <= dbb_res;
      dbb_fresh_q <= take_o;
      if (take_o) begin
        dbb_valid_q <= 1'b1;
        dbb_item_q  <= db_i;
      end else if (dbb_done) begin
        dbb_valid_q <= 1'b0;
      end
    end
  end

  // SECOND PAIR RELEASE
  // Once its entry has installed or failed, the second pair goes out ahead of the lookup. After
  // a failure it is a doorbell of a failed ID.
  logic                    release_any;
  logic [FetchIdxWidth-1:0] release_entry;
  spill_db_out_t           release_item;
  logic                    release_go;

  atr_ffs #(
      .WIDTH(FetchEntries)
  ) u_release (
      .bits_i (release_ready),
      .any_o  (release_any),
      .index_o(release_entry)
  );

  always_comb begin
    release_item            = '0;
    release_item.not_live   = fe_phase_i[release_entry] == FeDrop;
    release_item.desc.flow  = fe_flow_i[release_entry];
    release_item.desc.gen   = fe_other_gen_i[release_entry];
    release_item.desc.count = fe_other_count_i[release_entry];
  end

  // DOORBELL OUTPUT
  logic db_in_ready;

  assign release_go  = release_any && db_in_ready && !hold_i;
  assign db_out_room = db_in_ready && !hold_i && !release_any;

  atr_fifo #(
      .DEPTH(SpillOutDepth),
      .WIDTH($bits(spill_db_out_t))
  ) u_db_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (release_go || (dbb_done && dbb_pass)),
      .in_ready_o (db_in_ready),
      .in_data_i  (release_go ? release_item : {dbb_not_live, dbb_item_q}),
      .out_valid_o(db_out_valid_o),
      .out_ready_i(db_out_ready_i),
      .out_data_o (db_out_o),
      .count_o    (out_count_o)
  );

  assign merge_o       = dbb_valid_q && dbb_merge;
  assign merge_other_o = dbb_merge_other;
  assign release_o       = release_go;
  assign release_entry_o = release_entry;
  assign merge_entry_o = dbb_match.id_index;
  assign count_o       = dbb_item_q.count;
  assign gen_o         = dbb_item_q.gen;
  assign held_o        = dbb_valid_q && dbb_stall;
  assign entry_wait_o  = dbb_valid_q && dbb_stall && !dbb_match.id_hit;
  assign done_o        = dbb_done;

  // CHECKS
  `ATR_ASSERT(
      MergeOwnGen_A,
      merge_o && !merge_other_o |-> !fe_held_i[dbb_match.id_index] || fe_gen_i[dbb_match.id_index] == dbb_item_q.gen)
  `ATR_ASSERT(MergeOtherGen_A,
              merge_o && merge_other_o |-> !fe_other_held_i[dbb_match.id_index] ||
                                           fe_other_gen_i[dbb_match.id_index] == dbb_item_q.gen)
  `ATR_ASSERT(OnePush_A, release_go |-> !(dbb_done && dbb_pass))

endmodule
