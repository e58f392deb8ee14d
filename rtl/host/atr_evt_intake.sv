// Event-ring intake: notifications into the overflow queue or the sticky flags, and the flag drain.
`include "atr_assert.svh"

module atr_evt_intake
  import atr_pkg::*;
  import atr_host_pkg::*;
#(
    parameter int unsigned Flows = 4096,
    localparam int unsigned SlotWidth = $clog2(Flows)
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic  [TimeWidth-1:0] time_ns_i,
    input logic                  note_valid_i,
    input note_t                 note_i,

    // queue state seen from the sender
    input logic [QueuePtrWidth-1:0] head_i,       // oldest record not yet delivered
    input logic [QueuePtrWidth-1:0] batch_end_i,  // first record after the batch in flight
    input logic                     ring_open_i,  // enabled and without error
    input logic [    RingSizeMax:0] free_i,       // free ring slots, from RING_PROD and RING_CONS

    // queue writes
    output logic push_o,
    output logic [QueueIdxWidth-1:0] push_ptr_o,
    output ring_record_t push_record_o,
    output logic [QueuePtrWidth-1:0] written_o,  // records below this are in the queue RAM
    output logic [QueuePtrWidth-1:0] alloc_o,

    output logic flag_any_o,
    output logic cnt_overflow_o,
    output logic cnt_flagged_o,
    output logic cnt_trace_drop_o
);

  // INPUT REGISTER
  logic                  s0_valid_q;
  note_t                 s0_note_q;
  logic  [TimeWidth-1:0] s0_time_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s0_valid_q <= 1'b0;
    end else begin
      s0_valid_q <= note_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (note_valid_i) begin
      s0_note_q <= note_i;
      s0_time_q <= time_ns_i;
    end
  end

  // FLAG BITMAP AND ROOM
  logic [        Flows-1:0] flag_q;
  logic [QueuePtrWidth-1:0] alloc_q;
  logic [QueuePtrWidth-1:0] written_q;
  logic [QueuePtrWidth-1:0] held;
  logic                     room;
  logic [    SlotWidth-1:0] s0_slot;
  logic                     s0_trace;
  logic                     s0_flagged;

  assign held       = alloc_q - head_i;
  assign room       = held < QueuePtrWidth'(QueueDepth);
  assign s0_slot    = s0_note_q.flow[SlotWidth-1:0];
  assign s0_trace   = (s0_note_q.kind == RecTrace);
  assign s0_flagged = flag_q[s0_slot];

  // DECISION
  // A record of a flagged flow is folded into its flag even when the queue has room, so
  // that the flow's records reach the ring in the order they were made.
  logic s1_queue;
  logic s1_fold;
  logic s1_drop;
  logic s1_drain;

  assign s1_queue = s0_valid_q && (s0_trace ? room : (!s0_flagged && room));
  assign s1_fold  = s0_valid_q && !s0_trace && (s0_flagged || !room);
  assign s1_drop  = s0_valid_q && s0_trace && !room;

  // FLAG DRAIN SEARCH
  // Flags drain once every queued record has gone into a batch and the ring has a free slot
  // beyond the records held. A search takes three cycles, and the slot it finds is drained
  // in a later cycle without a notification, if its flag is still set then.
  typedef enum logic [1:0] {
    SearchIdle,
    SearchWait,
    SearchFound
  } search_e;

  search_e                 search_q;
  logic    [SlotWidth-1:0] search_ptr_q;
  logic    [SlotWidth-1:0] found_slot_q;
  logic                    search_start;
  logic                    search_valid;
  logic                    search_found;
  logic    [SlotWidth-1:0] search_index;
  logic                    drain_ok;

  assign drain_ok = ring_open_i && alloc_q == batch_end_i && room &&
      ({{(RingSizeMax + 1 - QueuePtrWidth) {1'b0}}, held} < free_i);
  assign search_start = (search_q == SearchIdle) && drain_ok && flag_any_o;
  assign s1_drain = (search_q == SearchFound) && !s0_valid_q && drain_ok && flag_q[found_slot_q];

  atr_ffs_rot #(
      .WIDTH(Flows)
  ) u_search (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .bits_i (flag_q),
      .valid_i(search_start),
      .ptr_i  (search_ptr_q),
      .valid_o(search_valid),
      .found_o(search_found),
      .index_o(search_index)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      search_q     <= SearchIdle;
      search_ptr_q <= '0;
      found_slot_q <= '0;
    end else begin
      case (search_q)
        SearchIdle: begin
          if (search_start) begin
            search_q <= SearchWait;
          end
        end
        SearchWait: begin
          if (search_valid) begin
            search_q     <= search_found ? SearchFound : SearchIdle;
            found_slot_q <= search_index;
          end
        end
        default: begin
          // A slot folded out by a drain elsewhere or cleared in between ends the try.
          if (s1_drain || !flag_q[found_slot_q]) begin
            search_q     <= SearchIdle;
            search_ptr_q <= (32'(found_slot_q) == Flows - 1) ? '0 : found_slot_q + 1'b1;
          end
        end
      endcase
    end
  end

  // STAGE 1 STATE
  logic [SlotWidth-1:0] s1_slot;

  assign s1_slot = s1_drain ? found_slot_q : s0_slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flag_q  <= '0;
      alloc_q <= '0;
    end else begin
      if (s1_fold) begin
        flag_q[s0_slot] <= 1'b1;
      end else if (s1_drain) begin
        flag_q[found_slot_q] <= 1'b0;
      end
      if (s1_queue || s1_drain) begin
        alloc_q <= alloc_q + 1'b1;
      end
    end
  end

  // FLAG ENTRIES
  // Entries are read in stage 1 and written in stage 2. The write of the cycle before is
  // forwarded, because the RAM returns old data for a read in the cycle of its write.
  flag_entry_t                     flag_rdata;
  flag_entry_t                     flag_base;
  flag_entry_t                     flag_wdata;

  logic                            s2_queue_q;
  logic                            s2_fold_q;
  logic                            s2_fresh_q;
  logic                            s2_drain_q;
  logic        [    SlotWidth-1:0] s2_slot_q;
  logic        [QueuePtrWidth-1:0] s2_ptr_q;
  note_t                           s2_note_q;
  logic        [    TimeWidth-1:0] s2_time_q;
  logic                            last_we_q;
  logic        [    SlotWidth-1:0] last_slot_q;
  flag_entry_t                     last_data_q;

  atr_sram_1r1w #(
      .DEPTH(Flows),
      .WIDTH($bits(flag_entry_t))
  ) u_flags (
      .clk_i  (clk_i),
      .re_i   (s1_fold || s1_drain),
      .raddr_i(s1_slot),
      .rdata_o(flag_rdata),
      .we_i   (s2_fold_q),
      .waddr_i(s2_slot_q),
      .wdata_i(flag_wdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_queue_q <= 1'b0;
      s2_fold_q  <= 1'b0;
      s2_drain_q <= 1'b0;
      last_we_q  <= 1'b0;
    end else begin
      s2_queue_q <= s1_queue;
      s2_fold_q  <= s1_fold;
      s2_drain_q <= s1_drain;
      last_we_q  <= s2_fold_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s2_fresh_q <= !s0_flagged;
    s2_slot_q  <= s1_slot;
    s2_ptr_q   <= alloc_q;
    s2_note_q  <= s0_note_q;
    s2_time_q  <= s1_drain ? time_ns_i : s0_time_q;
    if (s2_fold_q) begin
      last_slot_q <= s2_slot_q;
      last_data_q <= flag_wdata;
    end
  end

  always_comb begin
    if (last_we_q && last_slot_q == s2_slot_q) begin
      flag_base = last_data_q;
    end else begin
      flag_base = flag_rdata;
    end
    if (s2_fold_q && s2_fresh_q) begin
      flag_base = '0;
    end

    flag_wdata      = flag_base;
    flag_wdata.flow = s2_note_q.flow;
    flag_wdata.gen  = s2_note_q.gen;
    case (s2_note_q.kind)
      RecPathFailed: begin
        flag_wdata.failed[s2_note_q.path]    = 1'b1;
        flag_wdata.recovered[s2_note_q.path] = 1'b0;
      end
      RecPathRecovered: begin
        flag_wdata.failed[s2_note_q.path]    = 1'b0;
        flag_wdata.recovered[s2_note_q.path] = 1'b1;
      end
      RecFlowFailed: flag_wdata.flow_failed = 1'b1;
      RecHostError: flag_wdata.host_error = 1'b1;
      default: ;
    endcase
  end

  // QUEUE WRITE
  always_comb begin
    push_record_o = '0;
    if (s2_drain_q) begin
      push_record_o.kind = RecPathFailed;
      push_record_o.coalesced = 1'b1;
      push_record_o.flow = flag_base.flow;
      push_record_o.gen = flag_base.gen;
      push_record_o.time_ns = s2_time_q;
      push_record_o.word4 = {
        14'd0, flag_base.host_error, flag_base.flow_failed, flag_base.recovered, flag_base.failed
      };
    end else begin
      push_record_o.kind    = s2_note_q.kind;
      push_record_o.flow    = s2_note_q.flow;
      push_record_o.gen     = s2_note_q.gen;
      push_record_o.path    = s2_note_q.path;
      push_record_o.time_ns = s2_time_q;
      push_record_o.word4   = s2_note_q.word4;
      push_record_o.word5   = s2_note_q.word5;
      push_record_o.word6   = s2_note_q.word6;
      push_record_o.word7   = s2_note_q.word7;
    end
  end

  assign push_o     = s2_queue_q || s2_drain_q;
  assign push_ptr_o = s2_ptr_q[QueueIdxWidth-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '0;
    end else if (push_o) begin
      written_q <= s2_ptr_q + 1'b1;
    end
  end

  assign written_o = written_q;
  assign alloc_o   = alloc_q;

  // STATUS AND COUNTERS
  // The summary flop lags the bitmap by a cycle, which only delays a search.
  logic flag_any_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flag_any_q <= 1'b0;
    end else begin
      flag_any_q <= |flag_q;
    end
  end

  assign flag_any_o = flag_any_q;
  assign cnt_overflow_o = s1_queue &&
      (!ring_open_i || {{(RingSizeMax + 1 - QueuePtrWidth) {1'b0}}, held} >= free_i);
  assign cnt_flagged_o = s1_fold;
  assign cnt_trace_drop_o = s1_drop;

  // ASSERTIONS
  `ATR_ASSERT(HeldBound_A, held <= QueuePtrWidth'(QueueDepth))
  `ATR_ASSERT(OneUse_A, $onehot0({s1_queue, s1_fold, s1_drop, s1_drain}))
  `ATR_ASSERT(DrainIdleSlot_A, s1_drain |-> !s0_valid_q)
  `ATR_ASSERT(WrittenInOrder_A, push_o |-> s2_ptr_q == written_q)
  `ATR_ASSERT(WrittenBehindAlloc_A, QueuePtrWidth'(alloc_q - written_q) <= 2)
  `ATR_ASSERT(FoldSetsFlag_A, s1_fold |=> flag_q[s2_slot_q])
  `ATR_ASSERT(DrainClearsFlag_A, s1_drain |=> !flag_q[s2_slot_q] || s2_fold_q)
  `ATR_ASSERT_KNOWN(NoteKnown_A, note_valid_i)
  `ATR_ASSERT(NoteKind_A, note_valid_i |-> note_i.kind != RecNone)
  `ATR_COVER(FoldFlagged_C, s1_fold && s0_flagged && room)
  `ATR_COVER(DrainAfterFold_C, s1_drain && last_we_q && last_slot_q == found_slot_q)

endmodule
