// Parked events in per-fetch lists, with the engine that replays or drops one list at a time.
`include "atr_assert.svh"

module atr_spill_park
  import atr_pkg::*;
  import atr_spill_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // append at the tail of a fetch entry's list
    input  logic                             append_valid_i,
    input  logic         [FetchIdxWidth-1:0] append_entry_i,
    input  spill_event_t                     append_item_i,
    output logic                             free_any_o,

    // serve one list to its end, replaying or dropping
    input  logic                     serve_start_i,
    input  logic [FetchIdxWidth-1:0] serve_entry_i,
    input  logic                     serve_drop_i,
    output logic                     serve_busy_o,
    output logic                     serve_done_o,
    output logic [FetchIdxWidth-1:0] serve_done_entry_o,

    output logic         out_valid_o,
    input  logic         out_ready_i,
    output spill_event_t out_o,

    output logic                      drop_o,
    output logic [ParkCountWidth-1:0] used_o
);

  localparam int unsigned ItemWidth = $bits(spill_event_t);
  localparam int unsigned OutDepth = 2;
  localparam int unsigned OutCountWidth = 2;

  logic         [   ParkEntries-1:0] free_q;
  logic                              alloc_any;
  logic         [  ParkIdxWidth-1:0] alloc_index;
  logic                              release_q;
  logic         [  ParkIdxWidth-1:0] release_index_q;
  logic         [ParkCountWidth-1:0] used_q;

  // STORAGE
  logic                              data_re;
  logic         [  ParkIdxWidth-1:0] data_raddr;
  spill_event_t                      data_rdata;
  logic                              next_we;
  logic         [  ParkIdxWidth-1:0] next_waddr;
  logic         [  ParkIdxWidth-1:0] next_rdata;

  atr_sram_1r1w #(
      .DEPTH      (ParkEntries),
      .WIDTH      (ItemWidth),
      .WRITE_FIRST(1'b1)
  ) u_data (
      .clk_i  (clk_i),
      .re_i   (data_re),
      .raddr_i(data_raddr),
      .rdata_o(data_rdata),
      .we_i   (append_valid_i),
      .waddr_i(alloc_index),
      .wdata_i(append_item_i)
  );

  // The link of a list's tail is written in the cycle an entry is appended behind it, and a
  // read of that tail in the same cycle must see the new link.
  atr_sram_1r1w #(
      .DEPTH      (ParkEntries),
      .WIDTH      (ParkIdxWidth),
      .WRITE_FIRST(1'b1)
  ) u_next (
      .clk_i  (clk_i),
      .re_i   (data_re),
      .raddr_i(data_raddr),
      .rdata_o(next_rdata),
      .we_i   (next_we),
      .waddr_i(next_waddr),
      .wdata_i(alloc_index)
  );

  // FREE ENTRIES

  atr_ffs #(
      .WIDTH(ParkEntries)
  ) u_alloc (
      .bits_i (free_q),
      .any_o  (alloc_any),
      .index_o(alloc_index)
  );

  assign free_any_o = alloc_any;
  assign used_o     = used_q;

  // LISTS
  logic [  ParkIdxWidth-1:0] head_q [FetchEntries];
  logic [  ParkIdxWidth-1:0] tail_q [FetchEntries];
  logic [ParkCountWidth-1:0] count_q[FetchEntries];

  assign next_we    = append_valid_i && (count_q[append_entry_i] != '0);
  assign next_waddr = tail_q[append_entry_i];

  // ENGINE
  logic                     busy_q;
  logic [FetchIdxWidth-1:0] entry_q;
  logic                     drop_q;
  logic                     issued_q;
  logic [ ParkIdxWidth-1:0] cur_q;
  logic [ ParkIdxWidth-1:0] cur;
  logic                     issue;
  logic                     done;
  logic                     append_here;
  logic                     out_push;
  logic                     out_pop;
  logic                     out_in_ready;
  logic [OutCountWidth-1:0] out_count;
  logic                     out_room;

  assign append_here = append_valid_i && busy_q && (append_entry_i == entry_q);
  assign cur = issued_q ? next_rdata : cur_q;
  assign out_pop = out_valid_o && out_ready_i;
  assign out_room = (out_count + OutCountWidth'(issued_q && !drop_q)) <
                    (OutCountWidth'(OutDepth) + OutCountWidth'(out_pop));
  assign issue = busy_q && (count_q[entry_q] != '0) && (drop_q || out_room);
  assign data_re = issue;
  assign data_raddr = cur;
  assign out_push = issued_q && !drop_q;
  assign done = busy_q && (count_q[entry_q] == '0) && !issued_q && (out_count == '0) &&
                !append_here;

  assign serve_busy_o = busy_q;
  assign serve_done_o = done;
  assign serve_done_entry_o = entry_q;
  assign drop_o = issued_q && drop_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q          <= 1'b0;
      entry_q         <= '0;
      drop_q          <= 1'b0;
      issued_q        <= 1'b0;
      cur_q           <= '0;
      free_q          <= '1;
      release_q       <= 1'b0;
      release_index_q <= '0;
      used_q          <= '0;
      for (int unsigned e = 0; e < FetchEntries; e++) begin
        head_q[e]  <= '0;
        tail_q[e]  <= '0;
        count_q[e] <= '0;
      end
    end else begin
      issued_q <= issue;
      if (issued_q) begin
        cur_q <= next_rdata;
      end

      if (serve_start_i) begin
        busy_q  <= 1'b1;
        entry_q <= serve_entry_i;
        drop_q  <= serve_drop_i;
        cur_q   <= head_q[serve_entry_i];
      end else if (done) begin
        busy_q <= 1'b0;
      end

      // An entry is released a cycle after its read, once its data has left the RAM.
      release_q       <= issue;
      release_index_q <= cur;

      for (int unsigned e = 0; e < FetchEntries; e++) begin
        count_q[e] <= count_q[e] +
                      ParkCountWidth'(append_valid_i && append_entry_i == FetchIdxWidth'(e)) -
                      ParkCountWidth'(issue && entry_q == FetchIdxWidth'(e));
      end
      if (append_valid_i) begin
        tail_q[append_entry_i] <= alloc_index;
        if (count_q[append_entry_i] == '0) begin
          head_q[append_entry_i] <= alloc_index;
          if (append_here || (serve_start_i && serve_entry_i == append_entry_i)) begin
            cur_q <= alloc_index;
          end
        end
      end

      if (append_valid_i) begin
        free_q[alloc_index] <= 1'b0;
      end
      if (release_q) begin
        free_q[release_index_q] <= 1'b1;
      end
      used_q <= used_q + ParkCountWidth'(append_valid_i) - ParkCountWidth'(release_q);
    end
  end

  // REPLAY OUTPUT
  atr_fifo #(
      .DEPTH(OutDepth),
      .WIDTH(ItemWidth)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (out_push),
      .in_ready_o (out_in_ready),
      .in_data_i  (data_rdata),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_o),
      .count_o    (out_count)
  );

  // CHECKS
  `ATR_ASSERT(AppendHasRoom_A, append_valid_i |-> alloc_any)
  `ATR_ASSERT(OutNoOverflow_A, out_push |-> out_in_ready)
  `ATR_ASSERT(StartWhenIdle_A, serve_start_i |-> !busy_q)
  `ATR_ASSERT(ReleaseWasUsed_A, release_q |-> !free_q[release_index_q])
  `ATR_ASSERT(UsedBound_A, used_q <= ParkCountWidth'(ParkEntries))
  `ATR_ASSERT(OutHeld_A, out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_o))

endmodule
