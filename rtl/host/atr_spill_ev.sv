// Event lookup of the spill unit: one beat held with its ID state, passed, parked or held back.
`include "atr_assert.svh"

module atr_spill_ev
  import atr_pkg::*;
  import atr_spill_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,

    // event stream
    input  logic          ev_valid_i,
    output logic          ev_ready_o,
    input  spill_event_t  ev_i,
    output logic          ev_out_valid_o,
    input  logic          ev_out_ready_i,
    output spill_ev_out_t ev_out_o,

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
    input  logic [FetchEntries-1:0] fe_valid_i,
    input  logic [ FlowIdWidth-1:0] fe_flow_i     [FetchEntries],
    input  logic                    slot_blocked_i,
    output logic                    alloc_req_o,
    input  logic                    alloc_i,

    // parking
    input  logic                             park_free_i,
    output logic                             park_o,
    output logic         [FetchIdxWidth-1:0] park_entry_o,  // the flow's entry, if it has one
    output logic                             park_hit_o,
    output spill_event_t                     item_o,

    // replays and the drain ahead of an evict
    input  logic                                  replay_valid_i,
    input  spill_event_t                          replay_item_i,
    output logic                                  replay_take_o,
    input  logic                                  hold_i,
    output logic         [SpillOutCountWidth-1:0] out_count_o,
    output logic                                  held_o,          // counts in COUNTER[46]
    output logic                                  entry_wait_o,    // held for a fetch entry
    output logic                                  done_o           // the beat is passed or parked
);

  // EVENT LOOKUP
  // Stage B holds the beat with its ID state and residency. Both are patched by the table
  // write of the current cycle, so a decision never uses a value older than that write.
  logic           evb_valid_q;
  logic           evb_fresh_q;
  spill_event_t   evb_item_q;
  id_state_e      evb_state_q;
  spill_res_t     evb_res_q;
  id_state_e      evb_state;
  spill_res_t     evb_res;
  fe_match_t      evb_match;
  logic           evb_pass;
  spill_ev_kind_e evb_kind;
  logic           evb_park;
  logic           evb_need_alloc;
  logic           evb_stall;
  logic           evb_done;
  logic           ev_out_room;

  assign flow_o = evb_item_q.desc.flow;

  assign evb_state = id_state_now(evb_fresh_q, id_rdata_i, evb_state_q, flow_o, id_we_i, job_flow_i,
                                 id_wdata_i);
  assign evb_res = res_now(evb_fresh_q, res_rdata_i, evb_res_q, flow_o, res_we_i, job_flow_i,
                         res_wdata_i);

  assign evb_match = fe_match(flow_o, fe_valid_i, fe_flow_i);

  always_comb begin
    evb_pass       = 1'b0;
    evb_kind       = EvNew;
    evb_park       = 1'b0;
    evb_need_alloc = 1'b0;
    evb_stall      = 1'b0;
    if (!evb_valid_q) begin
      evb_stall = 1'b0;
    end else if (evb_item_q.early_reject) begin
      evb_pass = 1'b1;
    end else if (evb_state == IdAbsent) begin
      evb_pass = 1'b1;
      evb_kind = EvAbsent;
    end else if (evb_state == IdFailed) begin
      evb_pass = 1'b1;
      evb_kind = EvFailed;
    end else if (evb_match.id_hit) begin
      evb_park  = park_free_i;
      evb_stall = !park_free_i;
    end else if (evb_res.resident && evb_res.tag == tag_of(flow_o)) begin
      evb_pass = 1'b1;
    end else if (evb_match.slot_other || slot_blocked_i || !park_free_i) begin
      evb_stall = 1'b1;
    end else begin
      evb_need_alloc = 1'b1;
      evb_park       = alloc_i;
      evb_stall      = !alloc_i;
    end
  end

  assign alloc_req_o = evb_valid_q && evb_need_alloc;
  assign evb_done = evb_valid_q && (evb_pass ? (ev_out_room && !replay_valid_i) : evb_park);
  assign ev_ready_o = init_done_i && (!evb_valid_q || evb_done);
  assign take_o = ev_valid_i && ev_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evb_valid_q <= 1'b0;
      evb_fresh_q <= 1'b0;
      evb_item_q  <= '0;
      evb_state_q <= IdAbsent;
      evb_res_q   <= '0;
    end else begin
      evb_state_q <= evb_state;
      evb_res_q   <= evb_res;
      evb_fresh_q <= take_o;
      if (take_o) begin
        evb_valid_q <= 1'b1;
        evb_item_q  <= ev_i;
      end else if (evb_done) begin
        evb_valid_q <= 1'b0;
      end
    end
  end

  // EVENT OUTPUT
  // Replays go first. Nothing enters while an evict waits for the output to drain. An event
  // that finds the queue empty goes to the lane in the same cycle, so a hit leaves one cycle
  // after its beat, and the queue keeps it only while the lane is not ready.
  logic          ev_push;
  logic          ev_in_ready;
  spill_ev_out_t ev_push_data;
  logic          ev_queue_valid;
  spill_ev_out_t ev_queue_data;
  logic          ev_bypass;

  assign ev_out_room = ev_in_ready && !hold_i;
  assign replay_take_o = replay_valid_i && ev_out_room;
  assign ev_push = replay_take_o || (evb_done && evb_pass);
  assign ev_bypass = ev_push && !ev_queue_valid && ev_out_ready_i;
  always_comb begin
    ev_push_data.kind = evb_kind;
    ev_push_data.item = evb_item_q;
    if (replay_take_o) begin
      ev_push_data.kind = EvReplay;
      ev_push_data.item = replay_item_i;
    end
  end

  atr_fifo #(
      .DEPTH(SpillOutDepth),
      .WIDTH($bits(spill_ev_out_t))
  ) u_ev_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (ev_push && !ev_bypass),
      .in_ready_o (ev_in_ready),
      .in_data_i  (ev_push_data),
      .out_valid_o(ev_queue_valid),
      .out_ready_i(ev_out_ready_i),
      .out_data_o (ev_queue_data),
      .count_o    (out_count_o)
  );

  assign ev_out_valid_o = ev_queue_valid || ev_push;
  assign ev_out_o       = ev_queue_valid ? ev_queue_data : ev_push_data;


  assign park_o         = evb_park;
  assign park_entry_o   = evb_match.id_index;
  assign park_hit_o     = evb_match.id_hit;
  assign item_o         = evb_item_q;
  assign held_o         = evb_valid_q && evb_stall;
  assign entry_wait_o   = evb_valid_q && evb_stall && !evb_match.id_hit;
  assign done_o         = evb_done;

  // CHECKS
  `ATR_ASSERT(EvOutNoOverflow_A, ev_push |-> ev_in_ready)
  `ATR_ASSERT(EvHeld_A, ev_out_valid_o && !ev_out_ready_i |=> ev_out_valid_o && $stable(ev_out_o))
  `ATR_ASSERT(ParkedBelongToFetch_A, evb_park |-> evb_match.id_hit || alloc_i)
  `ATR_ASSERT(DrainHoldsOutputs_A, hold_i |-> !(evb_done && evb_pass) && !replay_take_o)

endmodule
