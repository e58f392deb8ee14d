// Write-back buffer of evicted records, with bursts, retries and failures.
`include "atr_assert.svh"

module atr_spill_wb
  import atr_pkg::*;
  import atr_host_pkg::*;
  import atr_spill_pkg::*;
(
    input logic                                   clk_i,
    input logic                                   rst_ni,
    input logic [AxiAddrWidth-1:RecordOffsetBits] base_i,
    input logic [                 RetryWidth-1:0] retry_limit_i,

    // an entry is taken at the evict handshake
    input  logic                   alloc_valid_i,
    input  logic [FlowIdWidth-1:0] alloc_flow_i,
    input  logic [           31:0] alloc_writebacks_i,
    input  logic [ WbIdxWidth-1:0] alloc_index_i,
    output logic                   free_any_o,
    output logic [ WbIdxWidth-1:0] free_index_o,

    // rows of the evicted flow from the lanes
    input logic              beat_valid_i,
    input spill_evict_beat_t beat_i,

    // evicted flow with work, for the record bitmap
    output logic                   set_valid_o,
    input  logic                   set_ready_i,
    output logic [FlowIdWidth-1:0] set_flow_o,

    // entries holding an ID until their write response
    output logic [SpillWbEntries-1:0] busy_o,
    output logic [SpillWbEntries-1:0] unsettled_o,  // rows or bitmap bit still to come
    output logic [FlowIdWidth-1:0] flow_o[SpillWbEntries],

    // last try failed
    output logic                   fail_valid_o,
    output logic [ WbIdxWidth-1:0] fail_index_o,
    output logic [FlowIdWidth-1:0] fail_flow_o,
    output logic [   GenWidth-1:0] fail_gen_o,
    output logic [   PosWidth-1:0] fail_count_o,
    input  logic                   fail_ack_i,
    input  logic [ WbIdxWidth-1:0] fail_ack_index_i,

    // write source of the host memory master (AXI ID 0)
    output logic                           req_valid_o,
    input  logic                           req_ready_i,
    output host_req_t                      req_o,
    output logic                           data_valid_o,
    input  logic                           data_ready_i,
    output host_wbeat_t                    data_o,
    input  logic                           resp_valid_i,
    output logic                           resp_ready_o,
    input  logic        [AxiRespWidth-1:0] resp_i,

    output logic                error_o,
    output logic [WbIdxWidth:0] used_o
);

  localparam int unsigned BufAddrWidth = WbIdxWidth + BeatIdxWidth;
  localparam int unsigned OutDepth = 2;
  localparam int unsigned OutCountWidth = 2;
  localparam int unsigned OrderCountWidth = WbIdxWidth + 1;
  localparam logic [BeatIdxWidth-1:0] LastBeat = BeatIdxWidth'(RecordBeats - 1);
  localparam logic [AxiIdWidth-1:0] WriteId = AxiIdWidth'(SourceSpillWrite);

  typedef enum logic [1:0] {
    WbFill  = 2'd0,  // rows arriving from the lanes
    WbIssue = 2'd1,  // burst waits for its address handshake
    WbSent  = 2'd2,  // burst sent, response pending
    WbFail  = 2'd3
  } wb_state_e;

  // ENTRIES
  logic        [SpillWbEntries-1:0] valid_q;
  wb_state_e                        state_q       [SpillWbEntries];
  logic        [   FlowIdWidth-1:0] entry_flow_q  [SpillWbEntries];
  logic        [      GenWidth-1:0] gen_q         [SpillWbEntries];
  logic        [      PosWidth-1:0] count_q       [SpillWbEntries];
  logic        [              31:0] writebacks_q  [SpillWbEntries];
  logic        [    RetryWidth-1:0] tries_q       [SpillWbEntries];
  logic        [SpillWbEntries-1:0] set_pending_q;
  logic        [SpillWbEntries-1:0] issue_ready;
  logic        [SpillWbEntries-1:0] fail_ready;
  logic                             free_found;
  logic        [    WbIdxWidth-1:0] free_index;
  logic                             set_found;
  logic        [    WbIdxWidth-1:0] set_index;
  logic                             issue_found;
  logic        [    WbIdxWidth-1:0] issue_index;
  logic                             fail_found;
  logic        [    WbIdxWidth-1:0] fail_index;
  spill_head_t                      beat_head;
  logic        [  AxiDataWidth-1:0] beat_data;

  always_comb begin
    for (int unsigned e = 0; e < SpillWbEntries; e++) begin
      issue_ready[e] = valid_q[e] && (state_q[e] == WbIssue) && !set_pending_q[e];
      fail_ready[e]  = valid_q[e] && (state_q[e] == WbFail);
      flow_o[e]      = entry_flow_q[e];
    end
  end

  atr_ffs #(
      .WIDTH(SpillWbEntries)
  ) u_free (
      .bits_i (~valid_q),
      .any_o  (free_found),
      .index_o(free_index)
  );

  atr_ffs #(
      .WIDTH(SpillWbEntries)
  ) u_set (
      .bits_i (set_pending_q),
      .any_o  (set_found),
      .index_o(set_index)
  );

  // Bursts are picked in turn from the last one sent, so no entry waits behind more than
  // SpillWbEntries - 1 others.
  logic [SpillWbEntries-1:0] issue_grant;
  logic                      issue_take;

  atr_rr_arb #(
      .N(SpillWbEntries)
  ) u_issue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (issue_ready),
      .ready_i    (issue_take),
      .valid_o    (issue_found),
      .grant_o    (issue_grant),
      .grant_idx_o(issue_index)
  );

  atr_ffs #(
      .WIDTH(SpillWbEntries)
  ) u_fail (
      .bits_i (fail_ready),
      .any_o  (fail_found),
      .index_o(fail_index)
  );

  assign free_any_o   = free_found;
  assign free_index_o = free_index;
  assign busy_o       = valid_q;

  always_comb begin
    for (int unsigned e = 0; e < SpillWbEntries; e++) begin
      unsettled_o[e] = valid_q[e] && (state_q[e] == WbFill || set_pending_q[e]);
    end
  end
  assign set_valid_o  = set_found;
  assign set_flow_o   = entry_flow_q[set_index];
  assign fail_valid_o = fail_found;
  assign fail_index_o = fail_index;
  assign fail_flow_o  = entry_flow_q[fail_index];
  assign fail_gen_o   = gen_q[fail_index];
  assign fail_count_o = count_q[fail_index];

  // HEADER
  // The lanes fill the generation and both counts, and the unit the rest.
  always_comb begin
    beat_head            = spill_head_t'(beat_i.data[HeadBits-1:0]);
    beat_head.flow       = entry_flow_q[beat_i.entry];
    beat_head.written    = 1'b1;
    beat_head.zero       = '0;
    beat_head.writebacks = writebacks_q[beat_i.entry];
    beat_data            = beat_i.data;
    if (beat_i.beat == '0) begin
      beat_data[HeadBits-1:0] = beat_head;
    end
  end

  // BUFFER
  logic                    buf_re;
  logic [BufAddrWidth-1:0] buf_raddr;
  logic [AxiDataWidth-1:0] buf_rdata;

  atr_sram_1r1w #(
      .DEPTH(SpillWbEntries * RecordBeats),
      .WIDTH(AxiDataWidth)
  ) u_buffer (
      .clk_i  (clk_i),
      .re_i   (buf_re),
      .raddr_i(buf_raddr),
      .rdata_o(buf_rdata),
      .we_i   (beat_valid_i),
      .waddr_i({beat_i.entry, beat_i.beat}),
      .wdata_i(beat_data)
  );

  // BURSTS
  // One burst is chosen and held until its address handshake, and its beats then stream out
  // of the buffer before the next burst is chosen.
  logic                       pick_valid_q;
  logic [     WbIdxWidth-1:0] pick_q;
  logic                       stream_q;
  logic [     WbIdxWidth-1:0] stream_entry_q;
  logic [   BeatIdxWidth-1:0] read_beat_q;
  logic                       reading_q;
  logic                       read_issued_q;
  logic                       read_last_q;
  logic                       read;
  logic                       out_push;
  logic                       out_pop;
  logic                       out_in_ready;
  logic [  OutCountWidth-1:0] out_count;
  logic                       aw_done;
  logic                       order_in_ready;
  logic                       order_valid;
  logic [     WbIdxWidth-1:0] order_entry;
  logic [OrderCountWidth-1:0] order_count;
  logic                       resp_take;
  logic                       resp_error;

  assign issue_take  = !pick_valid_q && !stream_q && issue_found;
  assign req_valid_o = pick_valid_q;
  assign req_o.id = WriteId;
  assign req_o.addr  = {base_i, RecordOffsetBits'(0)} +
                       {(AxiAddrWidth - FlowIdWidth - RecordOffsetBits)'(0),
                        entry_flow_q[pick_q], RecordOffsetBits'(0)};
  assign req_o.len = AxiLenWidth'(RecordBeats - 1);
  assign aw_done = req_valid_o && req_ready_i;

  assign out_pop = data_valid_o && data_ready_i;
  assign read = reading_q && ((out_count + OutCountWidth'(read_issued_q)) <
                              (OutCountWidth'(OutDepth) + OutCountWidth'(out_pop)));
  assign buf_re = read;
  assign buf_raddr = {stream_entry_q, read_beat_q};
  assign out_push = read_issued_q;

  atr_fifo #(
      .DEPTH(OutDepth),
      .WIDTH(AxiDataWidth + 1)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (out_push),
      .in_ready_o (out_in_ready),
      .in_data_i  ({buf_rdata, read_last_q}),
      .out_valid_o(data_valid_o),
      .out_ready_i(data_ready_i),
      .out_data_o ({data_o.data, data_o.last}),
      .count_o    (out_count)
  );

  assign data_o.strb = '1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q   <= 1'b0;
      pick_q         <= '0;
      stream_q       <= 1'b0;
      stream_entry_q <= '0;
      read_beat_q    <= '0;
      reading_q      <= 1'b0;
      read_issued_q  <= 1'b0;
      read_last_q    <= 1'b0;
    end else begin
      if (issue_take) begin
        pick_valid_q <= 1'b1;
        pick_q       <= issue_index;
      end else if (aw_done) begin
        pick_valid_q   <= 1'b0;
        stream_q       <= 1'b1;
        stream_entry_q <= pick_q;
        reading_q      <= 1'b1;
        read_beat_q    <= '0;
      end

      read_issued_q <= read;
      read_last_q   <= read && (read_beat_q == LastBeat);
      if (read) begin
        read_beat_q <= read_beat_q + 1'b1;
        if (read_beat_q == LastBeat) begin
          reading_q <= 1'b0;
        end
      end
      if (out_pop && data_o.last) begin
        stream_q <= 1'b0;
      end
    end
  end

  // RESPONSES
  // Every burst uses one AXI ID, so responses return in the order the addresses were sent.
  atr_fifo #(
      .DEPTH(SpillWbEntries),
      .WIDTH(WbIdxWidth)
  ) u_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (aw_done),
      .in_ready_o (order_in_ready),
      .in_data_i  (pick_q),
      .out_valid_o(order_valid),
      .out_ready_i(resp_take),
      .out_data_o (order_entry),
      .count_o    (order_count)
  );

  assign resp_ready_o = 1'b1;
  assign resp_take    = resp_valid_i && order_valid;
  assign resp_error   = resp_take && (resp_i != AxiRespOkay);
  assign error_o      = resp_error;

  // ENTRY STATE
  logic [WbIdxWidth:0] used_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q       <= '0;
      set_pending_q <= '0;
      used_q        <= '0;
      for (int unsigned e = 0; e < SpillWbEntries; e++) begin
        state_q[e]      <= WbFill;
        entry_flow_q[e] <= '0;
        gen_q[e]        <= '0;
        count_q[e]      <= '0;
        writebacks_q[e] <= '0;
        tries_q[e]      <= '0;
      end
    end else begin
      if (alloc_valid_i) begin
        valid_q[alloc_index_i]      <= 1'b1;
        state_q[alloc_index_i]      <= WbFill;
        entry_flow_q[alloc_index_i] <= alloc_flow_i;
        writebacks_q[alloc_index_i] <= alloc_writebacks_i;
        tries_q[alloc_index_i]      <= '0;
      end

      if (beat_valid_i) begin
        if (beat_i.beat == '0) begin
          gen_q[beat_i.entry]   <= beat_head.gen;
          count_q[beat_i.entry] <= beat_head.count;
        end
        if (beat_i.beat == LastBeat) begin
          state_q[beat_i.entry] <= WbIssue;
          if (beat_i.work) begin
            set_pending_q[beat_i.entry] <= 1'b1;
          end
        end
      end

      if (set_valid_o && set_ready_i) begin
        set_pending_q[set_index] <= 1'b0;
      end

      if (aw_done) begin
        state_q[pick_q] <= WbSent;
      end

      if (resp_take) begin
        if (!resp_error) begin
          valid_q[order_entry] <= 1'b0;
        end else if (tries_q[order_entry] < retry_limit_i) begin
          tries_q[order_entry] <= tries_q[order_entry] + 1'b1;
          state_q[order_entry] <= WbIssue;
        end else begin
          state_q[order_entry] <= WbFail;
        end
      end

      if (fail_ack_i) begin
        valid_q[fail_ack_index_i] <= 1'b0;
      end

      used_q <= used_q + (WbIdxWidth + 1)'(alloc_valid_i) -
                (WbIdxWidth + 1)'(resp_take && !resp_error) - (WbIdxWidth + 1)'(fail_ack_i);
    end
  end

  assign used_o = used_q;

  logic unused_order;
  assign unused_order = ^{order_count, issue_grant};

  // CHECKS
  `ATR_ASSERT(AllocHasRoom_A, alloc_valid_i |-> !valid_q[alloc_index_i])
  `ATR_ASSERT(BeatToFilling_A,
              beat_valid_i |-> valid_q[beat_i.entry] && state_q[beat_i.entry] == WbFill)
  `ATR_ASSERT(OrderNoOverflow_A, aw_done |-> order_in_ready)
  `ATR_ASSERT(OutNoOverflow_A, out_push |-> out_in_ready)
  `ATR_ASSERT(RespExpected_A, resp_valid_i |-> order_valid)
  `ATR_ASSERT(RespToSent_A, resp_take |-> state_q[order_entry] == WbSent)
  `ATR_ASSERT(FailAckValid_A, fail_ack_i |-> fail_ready[fail_ack_index_i])
  `ATR_ASSERT(SetOnlyPending_A, set_valid_o |-> valid_q[set_index])
  `ATR_ASSERT(ReqHeld_A, req_valid_o && !req_ready_i |=> req_valid_o && $stable(req_o))
  `ATR_ASSERT(DataHeld_A, data_valid_o && !data_ready_i |=> data_valid_o && $stable(data_o))
  `ATR_ASSERT(UsedMatches_A, used_q == (WbIdxWidth + 1)'($countones(valid_q)))

endmodule
