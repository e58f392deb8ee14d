// Telemetry: per-path RTT and ECN histograms of selected flows and sampled trace records.
`include "atr_assert.svh"

module atr_tel
  import atr_pkg::*;
  import atr_host_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // feedback beats at the port and events leaving the event lane with their beat numbers
    input logic     beat_i,
    input logic     event_i,
    input logic     tap_valid_i,  // accepted event
    input tel_tap_t tap_i,

    // registers 0x03C0 to 0x03D4
    input  logic                     reg_write_i,
    input  logic [AxilAddrWidth-1:0] reg_write_addr_i,
    input  logic [AxilDataWidth-1:0] reg_wdata_i,
    output logic                     reg_write_hit_o,
    input  logic [AxilAddrWidth-1:0] reg_read_addr_i,
    output logic                     reg_read_hit_o,
    output logic [AxilDataWidth-1:0] reg_rdata_o,

    // trace records, taken in a cycle without a notification of the lane
    output logic  trace_valid_o,
    input  logic  trace_ready_i,
    output note_t trace_o,
    input  logic  ring_drop_i,    // trace record dropped by the ring
    output logic  trace_drop_o    // one count of COUNTER[39]
);

  localparam int unsigned Bins = 16;
  localparam int unsigned BinWidth = 4;
  localparam int unsigned Cells = MaxPaths * Bins;
  localparam int unsigned CellWidth = PathWidth + BinWidth;
  localparam int unsigned RttBinBase = 6;  // bin 0 holds samples below 128 ns
  localparam int unsigned DropWidth = 3;

  // REGISTERS
  logic [FlowIdWidth-1:0] match_q;
  logic [FlowIdWidth-1:0] mask_q;
  logic [           31:0] sample_q;
  logic [            7:0] hist_sel_q;

  logic                   write_match;
  logic                   write_mask;
  logic                   write_sample;
  logic                   write_hist_sel;
  logic                   write_clear;

  always_comb begin
    write_match    = 1'b0;
    write_mask     = 1'b0;
    write_sample   = 1'b0;
    write_hist_sel = 1'b0;
    write_clear    = 1'b0;
    case (reg_write_addr_i)
      RegTelMatch:   write_match = 1'b1;
      RegTelMask:    write_mask = 1'b1;
      RegTelSample:  write_sample = 1'b1;
      RegTelHistSel: write_hist_sel = 1'b1;
      RegTelClear:   write_clear = 1'b1;
      default: ;
    endcase
  end

  assign reg_write_hit_o = write_match || write_mask || write_sample || write_hist_sel ||
      write_clear;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      match_q    <= '0;
      mask_q     <= '0;
      sample_q   <= '0;
      hist_sel_q <= '0;
    end else if (reg_write_i) begin
      if (write_match) begin
        match_q <= reg_wdata_i[FlowIdWidth-1:0];
      end
      if (write_mask) begin
        mask_q <= reg_wdata_i[FlowIdWidth-1:0];
      end
      if (write_sample) begin
        sample_q <= reg_wdata_i;
      end
      if (write_hist_sel) begin
        hist_sel_q <= reg_wdata_i[7:0];
      end
    end
  end

  // BEAT ORDER
  // A TEL_SAMPLE write applies to events whose beats transfer after its execute cycle. Each
  // event carries its beat number, and its age in beats is compared with the beats counted
  // since the waiting write and since the write of the value in force. The lane keeps beat
  // order for every event the spill unit has not parked, so the first event no older than the
  // waiting write makes it take over, and an older one after that was parked across it.
  logic                  write_sample_now;
  logic [OrderWidth-1:0] next_order_q;  // number of the next beat
  logic [OrderWidth-1:0] since_pending_q;  // beats since the write that waits, saturating
  logic [OrderWidth-1:0] since_current_q;  // beats since the write of the value in force
  logic [OrderWidth-1:0] since_pending_d;
  logic [OrderWidth-1:0] tap_age;
  logic                  switch_pending_q;
  logic                  tap_switch;
  logic                  tap_previous;

  assign write_sample_now = reg_write_i && write_sample;
  assign tap_age = next_order_q - tap_i.order;
  assign since_pending_d = since_pending_q + OrderWidth'(beat_i && since_pending_q != '1);
  assign tap_switch = event_i && switch_pending_q && (tap_age <= since_pending_q);
  assign tap_previous = tap_valid_i && !tap_switch && (tap_age > since_current_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_order_q     <= '0;
      since_pending_q  <= '0;
      since_current_q  <= '1;
      switch_pending_q <= 1'b0;
    end else begin
      next_order_q <= next_order_q + OrderWidth'(beat_i);

      // a write in the cycle of a switch starts the next wait
      if (write_sample_now) begin
        since_pending_q <= '0;
      end else begin
        since_pending_q <= since_pending_d;
      end
      if (tap_switch) begin
        since_current_q <= since_pending_d;
      end else if (beat_i && since_current_q != '1) begin
        since_current_q <= since_current_q + OrderWidth'(1);
      end

      if (write_sample_now) begin
        switch_pending_q <= 1'b1;
      end else if (tap_switch) begin
        switch_pending_q <= 1'b0;
      end
    end
  end

  // INPUT REGISTER
  logic            in_valid_q;
  logic            in_switch_q;
  logic            in_previous_q;  // counted under the value before the one in force
  logic     [31:0] in_sample_q;  // value of a switch, taken before a write in its cycle
  tel_tap_t        in_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q    <= 1'b0;
      in_switch_q   <= 1'b0;
      in_previous_q <= 1'b0;
    end else begin
      in_valid_q    <= tap_valid_i;
      in_switch_q   <= tap_switch;
      in_previous_q <= tap_previous;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tap_valid_i) begin
      in_q <= tap_i;
    end
    if (tap_switch) begin
      in_sample_q <= sample_q;
    end
  end

  logic unused_order;
  assign unused_order = ^in_q.order;

  // BIN SELECTION
  logic                        selected;
  logic [        BinWidth-1:0] rtt_bin;
  logic [        BinWidth-1:0] ecn_bin;
  logic [$clog2(RttWidth)-1:0] rtt_msb;

  assign selected = (in_q.flow & mask_q) == match_q;
  assign ecn_bin  = in_q.alpha[AlphaWidth-1-:BinWidth];

  always_comb begin
    rtt_msb = '0;
    for (int unsigned b = 0; b < RttWidth; b++) begin
      if (in_q.rtt[b]) begin
        rtt_msb = $clog2(RttWidth)'(b);
      end
    end
    if (32'(rtt_msb) <= RttBinBase) begin
      rtt_bin = '0;
    end else if (32'(rtt_msb) - RttBinBase >= Bins - 1) begin
      rtt_bin = BinWidth'(Bins - 1);
    end else begin
      rtt_bin = BinWidth'(32'(rtt_msb) - RttBinBase);
    end
  end

  // HISTOGRAMS
  // Each histogram is held twice in RAM, one copy for its read-modify-write and one read every
  // cycle at the selected cell, so neither an event every clock nor a register read takes a
  // port from the other. Both copies take the same writes. A flop per cell marks the cells
  // written since the last clear, so a clear takes one cycle and an unmarked cell reads 0.
  //
  // An increment reads its cell in the cycle after the bin is chosen and writes it in the next.
  // The RAM forwards a write to a read of the same cell in that cycle, and the mark is
  // forwarded with it, so back-to-back increments of one bin see each other. A clear in the
  // read cycle makes the increment start from 0.
  localparam int unsigned Histograms = 2;  // RTT, ECN

  logic                                 clear;
  logic [ CellWidth-1:0]                sel_cell;
  logic [ CellWidth-1:0]                sel_cell_d;
  logic [Histograms-1:0]                hist_inc;
  logic [Histograms-1:0][CellWidth-1:0] hist_cell;
  logic [Histograms-1:0][         31:0] hist_read_data;

  assign clear = reg_write_i && write_clear;
  assign sel_cell = {hist_sel_q[7:5], hist_sel_q[3:0]};
  assign sel_cell_d = (reg_write_i && write_hist_sel) ? {reg_wdata_i[7:5], reg_wdata_i[3:0]} :
      sel_cell;

  assign hist_inc[0] = in_valid_q && selected && in_q.rtt_valid;
  assign hist_cell[0] = {in_q.path, rtt_bin};
  assign hist_inc[1] = in_valid_q && selected;
  assign hist_cell[1] = {in_q.path, ecn_bin};

  for (genvar h = 0; h < Histograms; h++) begin : gen_hist
    logic                 read_inc_q;
    logic [CellWidth-1:0] read_cell_q;
    logic                 write_inc_q;
    logic [CellWidth-1:0] write_cell_q;
    logic                 write_marked_q;
    logic [    Cells-1:0] marked_q;
    logic                 read_marked;
    logic [         31:0] count_rdata;
    logic [         31:0] count;
    logic [         31:0] bin_next;
    logic [         31:0] copy_rdata;
    logic                 sel_marked;

    // read stage
    assign read_marked = marked_q[read_cell_q] || (write_inc_q && write_cell_q == read_cell_q);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_inc_q     <= 1'b0;
        write_inc_q    <= 1'b0;
        write_marked_q <= 1'b0;
      end else begin
        read_inc_q     <= hist_inc[h];
        write_inc_q    <= read_inc_q;
        write_marked_q <= read_inc_q && read_marked && !clear;
      end
    end

    always_ff @(posedge clk_i) begin
      read_cell_q  <= hist_cell[h];
      write_cell_q <= read_cell_q;
    end

    // write stage, saturating
    assign count = write_marked_q ? count_rdata : '0;
    assign bin_next = (count == '1) ? count : count + 32'd1;

    // marks, a clear winning over the write of its cycle
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        marked_q <= '0;
      end else if (clear) begin
        marked_q <= '0;
      end else if (write_inc_q) begin
        marked_q[write_cell_q] <= 1'b1;
      end
    end

    atr_sram_1r1w #(
        .DEPTH       (Cells),
        .WIDTH       (32),
        .WRITE_FIRST (1'b1),
        .FORCE_MACROS(1'b1)
    ) u_count (
        .clk_i  (clk_i),
        .re_i   (read_inc_q),
        .raddr_i(read_cell_q),
        .rdata_o(count_rdata),
        .we_i   (write_inc_q),
        .waddr_i(write_cell_q),
        .wdata_i(bin_next)
    );

    // register copy
    atr_sram_1r1w #(
        .DEPTH       (Cells),
        .WIDTH       (32),
        .WRITE_FIRST (1'b1),
        .FORCE_MACROS(1'b1)
    ) u_copy (
        .clk_i  (clk_i),
        .re_i   (1'b1),
        .raddr_i(sel_cell_d),
        .rdata_o(copy_rdata),
        .we_i   (write_inc_q),
        .waddr_i(write_cell_q),
        .wdata_i(bin_next)
    );

    assign sel_marked = marked_q[sel_cell];
    assign hist_read_data[h] = sel_marked ? copy_rdata : '0;

    `ATR_COVER(SameCellBackToBack_C, read_inc_q && write_inc_q && read_cell_q == write_cell_q)
    `ATR_COVER(ClearMeetsIncrement_C, clear && read_inc_q)
  end

  // REGISTER READS
  always_comb begin
    reg_read_hit_o = 1'b1;
    reg_rdata_o    = '0;
    case (reg_read_addr_i)
      RegTelMatch:    reg_rdata_o[FlowIdWidth-1:0] = match_q;
      RegTelMask:     reg_rdata_o[FlowIdWidth-1:0] = mask_q;
      RegTelSample:   reg_rdata_o = sample_q;
      RegTelHistSel:  reg_rdata_o[7:0] = hist_sel_q;
      RegTelHistData: reg_rdata_o = hist_read_data[hist_sel_q[4]];
      RegTelClear:    reg_rdata_o = '0;
      default:        reg_read_hit_o = 1'b0;
    endcase
  end

  // SAMPLING
  // The count runs over accepted events under the value in force at their beats, held in
  // active_q. The first event after a write starts the new count, and the value before it
  // keeps its own count for parked events that replay later. A sample that finds the
  // previous trace record still waiting for a free notification cycle is dropped.
  logic  [31:0] active_q;
  logic  [31:0] sample_count_q;
  logic  [31:0] previous_q;
  logic  [31:0] previous_count_q;
  logic  [31:0] period;
  logic  [31:0] count_base;
  logic  [31:0] count_next;
  logic         sample_hit;
  logic         trace_valid_q;
  note_t        trace_q;

  always_comb begin
    if (in_previous_q) begin
      period     = previous_q;
      count_base = previous_count_q;
    end else if (in_switch_q) begin
      period     = in_sample_q;
      count_base = '0;
    end else begin
      period     = active_q;
      count_base = sample_count_q;
    end
  end

  assign sample_hit = in_valid_q && period != '0 && count_base + 32'd1 >= period;
  assign count_next = (period == '0 || sample_hit) ? '0 : count_base + 32'(in_valid_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q         <= '0;
      sample_count_q   <= '0;
      previous_q       <= '0;
      previous_count_q <= '0;
      trace_valid_q    <= 1'b0;
    end else begin
      if (in_switch_q) begin
        previous_q       <= active_q;
        previous_count_q <= sample_count_q;
        active_q         <= in_sample_q;
        sample_count_q   <= count_next;
      end else if (in_previous_q) begin
        previous_count_q <= count_next;
      end else begin
        sample_count_q <= count_next;
      end

      if (sample_hit) begin
        trace_valid_q <= 1'b1;
      end else if (trace_ready_i) begin
        trace_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (sample_hit && !(trace_valid_q && !trace_ready_i)) begin
      trace_q       <= '0;
      trace_q.kind  <= RecTrace;
      trace_q.flow  <= in_q.flow;
      trace_q.gen   <= in_q.gen;
      trace_q.path  <= in_q.path;
      trace_q.word4 <= in_q.pos;
      trace_q.word5 <= 32'(in_q.srtt);
      trace_q.word6 <= 32'(in_q.cwnd);
      trace_q.word7 <= in_q.rate;
    end
  end

  assign trace_valid_o = trace_valid_q;
  assign trace_o       = trace_q;

  // DROP COUNT
  // A sample dropped here and an older record dropped by the ring can meet in one cycle, and
  // the counter takes one increment per cycle, so the second waits. Each sample makes at most
  // one drop, so the backlog stays within the few cycles between the two places.
  logic                 own_drop;
  logic [DropWidth-1:0] drops_waiting_q;
  logic [DropWidth-1:0] drops_total;

  assign own_drop = sample_hit && trace_valid_q && !trace_ready_i;
  assign drops_total = drops_waiting_q + DropWidth'(own_drop) + DropWidth'(ring_drop_i);
  assign trace_drop_o = drops_total != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drops_waiting_q <= '0;
    end else if (drops_total != '0) begin
      drops_waiting_q <= drops_total - DropWidth'(1);
    end
  end

  // ASSERTIONS
  `ATR_ASSERT(TraceHeld_A,
              trace_valid_o && !trace_ready_i && !own_drop |=> trace_valid_o && $stable(trace_o))
  `ATR_ASSERT(SampleCountBound_A, active_q != '0 |-> sample_count_q < active_q)
  `ATR_ASSERT(PreviousCountBound_A, previous_q != '0 |-> previous_count_q < previous_q)
  `ATR_ASSERT(TapIsEvent_A, tap_valid_i |-> event_i)
  `ATR_ASSERT(TapNotAhead_A, event_i |-> tap_age != '0)
  `ATR_ASSERT(OneCountPerEvent_A, !(in_switch_q && in_previous_q))
  `ATR_COVER(SwitchBehindPending_C, tap_switch && $past(switch_pending_q && !tap_switch))
  `ATR_COVER(CountedUnderPrevious_C, in_previous_q && in_valid_q)
  `ATR_ASSERT(TraceKind_A, trace_valid_o |-> trace_o.kind == RecTrace)
  `ATR_ASSERT(DropsWaitingBound_A, drops_waiting_q < DropWidth'(4))
  `ATR_COVER(TraceDropped_C, own_drop)
  `ATR_COVER(DropsMet_C, own_drop && ring_drop_i)

endmodule
