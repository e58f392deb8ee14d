// Fetch entries of the spill unit with their host reads and the fetch buffer.
`include "atr_assert.svh"

module atr_spill_fetch
  import atr_pkg::*;
  import atr_host_pkg::*;
  import atr_spill_pkg::*;
(
    input logic                                   clk_i,
    input logic                                   rst_ni,
    input logic [AxiAddrWidth-1:RecordOffsetBits] base_i,
    input logic [                 RetryWidth-1:0] retry_limit_i,

    // entries as seen by the lookups and the sequencer
    output logic         [ FetchEntries-1:0] fe_valid_o,
    output fetch_phase_e                     fe_phase_o   [FetchEntries],
    output logic         [  FlowIdWidth-1:0] fe_flow_o    [FetchEntries],
    output logic         [ FetchEntries-1:0] fe_held_o,
    output logic         [     PosWidth-1:0] fe_count_o   [FetchEntries],
    output logic         [     GenWidth-1:0] fe_gen_o     [FetchEntries],
    output logic         [ FetchEntries-1:0] fe_other_held_o,               // second held pair
    output logic         [     PosWidth-1:0] fe_other_count_o[FetchEntries],
    output logic         [     GenWidth-1:0] fe_other_gen_o  [FetchEntries],
    output logic         [ FetchEntries-1:0] fe_in_phase_o[           9],
    output logic         [  FetchIdxWidth:0] used_o,
    output logic         [  FetchIdxWidth:0] back_used_o,                  // fetch-backs among them
    output logic                             free_any_o,
    output logic         [FetchIdxWidth-1:0] free_index_o,

    // a new entry at the free index
    input logic                   alloc_i,
    input logic [FlowIdWidth-1:0] alloc_flow_i,
    input logic                   alloc_back_i,
    input logic                   alloc_held_i,
    input logic [   PosWidth-1:0] alloc_count_i,
    input logic [   GenWidth-1:0] alloc_gen_i,

    // a doorbell held in an entry
    input logic                     merge_i,
    input logic [FetchIdxWidth-1:0] merge_index_i,
    input logic [     PosWidth-1:0] merge_count_i,
    input logic [     GenWidth-1:0] merge_gen_i,
    input logic                     merge_other_i,   // into the second pair
    input logic                     release_i,       // second pair passed on
    input logic [FetchIdxWidth-1:0] release_index_i,

    // write-back entries that hold an ID
    input logic [SpillWbEntries-1:0] wb_busy_i,
    input logic [   FlowIdWidth-1:0] wb_flow_i[SpillWbEntries],

    // steps made by the sequencer and the list engine
    input logic                     evicted_i,
    input logic [FetchIdxWidth-1:0] job_index_i,
    input logic                     install_i,
    input logic [FetchIdxWidth-1:0] install_index_i,
    input logic                     installed_i,
    input logic                     drop_i,
    input logic [FetchIdxWidth-1:0] drop_index_i,
    input logic                     done_i,
    input logic [FetchIdxWidth-1:0] done_index_i,

    // read source of the host memory master
    output logic        rd_req_valid_o,
    input  logic        rd_req_ready_i,
    output host_req_t   rd_req_o,
    input  logic        rd_data_valid_i,
    output logic        rd_data_ready_o,
    input  host_rbeat_t rd_data_i,
    output logic        rd_error_o,       // a read burst ended with an error

    // install reads of the fetch buffer
    input  logic                                  fbuf_re_i,
    input  logic [FetchIdxWidth+BeatIdxWidth-1:0] fbuf_raddr_i,
    output logic [              AxiDataWidth-1:0] fbuf_rdata_o
);

  localparam int unsigned FetchCountWidth = FetchIdxWidth + 1;
  localparam int unsigned FetchBufAddrWidth = FetchIdxWidth + BeatIdxWidth;

  // ENTRIES
  logic [FetchIdxWidth-1:0] free_index;

  assign free_index_o = free_index;

  logic         [   FetchEntries-1:0] fe_valid_q;
  fetch_phase_e                       fe_phase_q [FetchEntries];
  logic         [    FlowIdWidth-1:0] fe_flow_q  [FetchEntries];
  logic         [   FetchEntries-1:0] fe_back_q;
  logic         [   FetchEntries-1:0] fe_held_q;
  logic         [       PosWidth-1:0] fe_count_q [FetchEntries];
  logic         [       GenWidth-1:0] fe_gen_q   [FetchEntries];
  logic         [   FetchEntries-1:0] fe_other_held_q;
  logic         [       PosWidth-1:0] fe_other_count_q[FetchEntries];
  logic         [       GenWidth-1:0] fe_other_gen_q  [FetchEntries];
  logic         [     RetryWidth-1:0] fe_tries_q [FetchEntries];
  logic         [   FetchEntries-1:0] fe_error_q;
  logic         [   BeatIdxWidth-1:0] fe_beat_q  [FetchEntries];
  logic         [   FetchEntries-1:0] fe_wb_wait;
  logic         [   FetchEntries-1:0] in_phase   [           9];
  logic         [FetchCountWidth-1:0] back_used;


  always_comb begin
    for (int unsigned p = 0; p < 9; p++) begin
      for (int unsigned e = 0; e < FetchEntries; e++) begin
        in_phase[p][e] = fe_valid_q[e] && (fe_phase_q[e] == fetch_phase_e'(p));
      end
    end
    for (int unsigned e = 0; e < FetchEntries; e++) begin
      fe_wb_wait[e] = 1'b0;
      for (int unsigned w = 0; w < SpillWbEntries; w++) begin
        fe_wb_wait[e] |= wb_busy_i[w] && (wb_flow_i[w] == fe_flow_q[e]);
      end
    end
    used_o = '0;
    back_used = '0;
    for (int unsigned e = 0; e < FetchEntries; e++) begin
      used_o += FetchCountWidth'(fe_valid_q[e]);
      back_used += FetchCountWidth'(fe_valid_q[e] && fe_back_q[e]);
    end
  end


  atr_ffs #(
      .WIDTH(FetchEntries)
  ) u_fetch_free (
      .bits_i (~fe_valid_q),
      .any_o  (free_any_o),
      .index_o(free_index)
  );

  // HOST READS
  // A read waits for any write-back of its ID, because AXI does not order a read after a
  // write. The ID of a read is its fetch entry.
  logic                         read_found;
  logic [    FetchIdxWidth-1:0] read_index;
  logic                         read_pick_q;
  logic [    FetchIdxWidth-1:0] read_entry_q;
  logic                         read_sent;
  logic [    FetchIdxWidth-1:0] rd_entry;
  logic                         rd_beat_error;
  logic                         rd_last;
  logic                         rd_failed;
  logic                         rd_error;
  logic [FetchBufAddrWidth-1:0] fbuf_waddr;

  atr_ffs #(
      .WIDTH(FetchEntries)
  ) u_read_pick (
      .bits_i (in_phase[FeRead]),
      .any_o  (read_found),
      .index_o(read_index)
  );

  assign rd_req_valid_o = read_pick_q;
  assign rd_req_o.id = AxiIdWidth'(read_entry_q);
  assign rd_req_o.addr  = {base_i, RecordOffsetBits'(0)} +
                          {(AxiAddrWidth - FlowIdWidth - RecordOffsetBits)'(0),
                           fe_flow_q[read_entry_q], RecordOffsetBits'(0)};
  assign rd_req_o.len = AxiLenWidth'(RecordBeats - 1);
  assign read_sent = rd_req_valid_o && rd_req_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_pick_q  <= 1'b0;
      read_entry_q <= '0;
    end else if (!read_pick_q) begin
      read_pick_q  <= read_found;
      read_entry_q <= read_index;
    end else if (read_sent) begin
      read_pick_q <= 1'b0;
    end
  end

  assign rd_data_ready_o = 1'b1;
  assign rd_entry        = FetchIdxWidth'(rd_data_i.id);
  assign rd_beat_error   = rd_data_i.resp != AxiRespOkay;
  assign rd_last         = rd_data_valid_i && rd_data_i.last;
  assign rd_error        = rd_last && (fe_error_q[rd_entry] || rd_beat_error);
  assign rd_failed       = rd_error && (fe_tries_q[rd_entry] >= retry_limit_i);
  assign fbuf_waddr      = {rd_entry, fe_beat_q[rd_entry]};


  atr_sram_1r1w #(
      .DEPTH(FetchEntries * RecordBeats),
      .WIDTH(AxiDataWidth)
  ) u_fetch_buf (
      .clk_i  (clk_i),
      .re_i   (fbuf_re_i),
      .raddr_i(fbuf_raddr_i),
      .rdata_o(fbuf_rdata_o),
      .we_i   (rd_data_valid_i),
      .waddr_i(fbuf_waddr),
      .wdata_i(rd_data_i.data)
  );

  // FETCH ENTRY STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fe_valid_q <= '0;
      fe_back_q  <= '0;
      fe_held_q  <= '0;
      fe_error_q <= '0;
      fe_other_held_q <= '0;
      for (int unsigned e = 0; e < FetchEntries; e++) begin
        fe_phase_q[e] <= FeEvict;
        fe_flow_q[e]  <= '0;
        fe_count_q[e] <= '0;
        fe_gen_q[e]   <= '0;
        fe_other_count_q[e] <= '0;
        fe_other_gen_q[e]   <= '0;
        fe_tries_q[e] <= '0;
        fe_beat_q[e]  <= '0;
      end
    end else begin
      // new entry
      if (alloc_i) begin
        fe_valid_q[free_index] <= 1'b1;
        fe_phase_q[free_index] <= FeEvict;
        fe_flow_q[free_index]  <= alloc_flow_i;
        fe_back_q[free_index]  <= alloc_back_i;
        fe_held_q[free_index]  <= alloc_held_i;
        fe_count_q[free_index] <= alloc_count_i;
        fe_gen_q[free_index]   <= alloc_gen_i;
        fe_tries_q[free_index] <= '0;
        fe_other_held_q[free_index] <= 1'b0;
      end

      // held doorbells keep the later count
      if (merge_i && merge_other_i) begin
        if (!fe_other_held_q[merge_index_i] || count_ahead(
                merge_count_i, fe_other_count_q[merge_index_i]
            )) begin
          fe_other_held_q[merge_index_i]  <= 1'b1;
          fe_other_count_q[merge_index_i] <= merge_count_i;
          fe_other_gen_q[merge_index_i]   <= merge_gen_i;
        end
      end else if (merge_i) begin
        if (!fe_held_q[merge_index_i] || count_ahead(
                merge_count_i, fe_count_q[merge_index_i]
            )) begin
          fe_held_q[merge_index_i]  <= 1'b1;
          fe_count_q[merge_index_i] <= merge_count_i;
          fe_gen_q[merge_index_i]   <= merge_gen_i;
        end
      end

      if (evicted_i) begin
        fe_phase_q[job_index_i] <= FeWaitWb;
      end

      for (int unsigned e = 0; e < FetchEntries; e++) begin
        if (in_phase[FeWaitWb][e] && !fe_wb_wait[e]) begin
          fe_phase_q[e] <= FeRead;
        end
      end

      if (read_sent) begin
        fe_phase_q[read_entry_q] <= FeData;
        fe_beat_q[read_entry_q]  <= '0;
        fe_error_q[read_entry_q] <= 1'b0;
      end

      if (rd_data_valid_i) begin
        fe_beat_q[rd_entry] <= fe_beat_q[rd_entry] + 1'b1;
        if (rd_beat_error) begin
          fe_error_q[rd_entry] <= 1'b1;
        end
        if (rd_last) begin
          if (!rd_error) begin
            fe_phase_q[rd_entry] <= FeReady;
          end else if (rd_failed) begin
            fe_phase_q[rd_entry] <= FeFail;
          end else begin
            fe_phase_q[rd_entry] <= FeRead;
            fe_tries_q[rd_entry] <= fe_tries_q[rd_entry] + 1'b1;
          end
        end
      end

      if (install_i) begin
        fe_phase_q[install_index_i] <= FeInstall;
      end
      if (installed_i) begin
        fe_phase_q[job_index_i] <= FeReplay;
      end

      // a failure drops the flow's parked events and its held count
      if (drop_i) begin
        fe_phase_q[drop_index_i] <= FeDrop;
        fe_held_q[drop_index_i]  <= 1'b0;
      end

      if (release_i) begin
        fe_other_held_q[release_index_i] <= 1'b0;
      end

      if (done_i) begin
        fe_valid_q[done_index_i] <= 1'b0;
      end
    end
  end


  assign fe_valid_o  = fe_valid_q;
  assign fe_phase_o  = fe_phase_q;
  assign fe_flow_o   = fe_flow_q;
  assign fe_held_o   = fe_held_q;
  assign fe_count_o  = fe_count_q;
  assign fe_gen_o    = fe_gen_q;
  assign fe_other_held_o  = fe_other_held_q;
  assign fe_other_count_o = fe_other_count_q;
  assign fe_other_gen_o   = fe_other_gen_q;
  assign fe_in_phase_o = in_phase;
  assign back_used_o = back_used;
  assign rd_error_o  = rd_error;

  // CHECKS
  `ATR_ASSERT(AllocFree_A, alloc_i |-> free_any_o)
  `ATR_ASSERT(MergeValid_A, merge_i |-> fe_valid_q[merge_index_i])
  `ATR_ASSERT(ReadBeatExpected_A,
              rd_data_valid_i |-> fe_valid_q[rd_entry] && fe_phase_q[rd_entry] == FeData)
  `ATR_ASSERT(RdReqHeld_A, rd_req_valid_o && !rd_req_ready_i |=> rd_req_valid_o && $stable(rd_req_o
                                                                                              ))
  `ATR_ASSERT(DoneValid_A, done_i |-> fe_valid_q[done_index_i])
  `ATR_ASSERT(DoneReleased_A, done_i |-> !fe_other_held_q[done_index_i])
  `ATR_ASSERT(OtherGenDiffers_A,
              merge_i && merge_other_i |-> fe_held_q[merge_index_i] && fe_gen_q[merge_index_i] != merge_gen_i)
  `ATR_ASSERT(ReleaseHeld_A, release_i |-> fe_other_held_q[release_index_i])

endmodule
