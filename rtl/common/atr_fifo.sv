// Synchronous flop-based FIFO with valid/ready on both sides.
`include "atr_assert.svh"

module atr_fifo #(
    parameter int unsigned DEPTH = 4,
    parameter int unsigned WIDTH = 32,
    localparam int unsigned PtrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned CountWidth = $clog2(DEPTH + 1)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  in_valid_i,
    output logic                  in_ready_o,
    input  logic [     WIDTH-1:0] in_data_i,
    output logic                  out_valid_o,
    input  logic                  out_ready_i,
    output logic [     WIDTH-1:0] out_data_o,
    output logic [CountWidth-1:0] count_o
);

  localparam logic [PtrWidth-1:0] LastPtr = PtrWidth'(DEPTH - 1);
  localparam logic [CountWidth-1:0] FullCount = CountWidth'(DEPTH);

  // Deeper queues belong in a RAM wrapper.
  `ATR_STATIC_ASSERT(FlopBudget_A, DEPTH >= 1 && DEPTH * WIDTH <= 4096)

  logic [   WIDTH-1:0] data_q   [DEPTH];
  logic [PtrWidth-1:0] wr_ptr_q;
  logic [PtrWidth-1:0] rd_ptr_q;
  logic [CountWidth-1:0] count_q, count_d;
  logic in_ready_q;
  logic push;
  logic pop;

  // Ready is registered and held low in reset, so nothing is accepted before the FIFO is out
  // of reset.
  assign in_ready_o  = in_ready_q;
  assign out_valid_o = (count_q != '0);
  assign out_data_o  = data_q[rd_ptr_q];
  assign count_o     = count_q;

  assign push        = in_valid_i && in_ready_o;
  assign pop         = out_valid_o && out_ready_i;

  // POINTERS AND COUNT
  always_comb begin
    count_d = count_q;
    if (push && !pop) begin
      count_d = count_q + 1'b1;
    end else if (pop && !push) begin
      count_d = count_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q <= '0;
      in_ready_q <= 1'b0;
    end else begin
      if (push) begin
        wr_ptr_q <= (wr_ptr_q == LastPtr) ? '0 : wr_ptr_q + 1'b1;
      end
      if (pop) begin
        rd_ptr_q <= (rd_ptr_q == LastPtr) ? '0 : rd_ptr_q + 1'b1;
      end
      count_q <= count_d;
      in_ready_q <= (count_d != FullCount);
    end
  end

  // STORAGE
  always_ff @(posedge clk_i) begin
    if (push) begin
      data_q[wr_ptr_q] <= in_data_i;
    end
  end

  // ASSERTIONS
  `ATR_ASSERT(NoPushWhenFull_A, push |-> count_q < FullCount)
  `ATR_ASSERT(NoPopWhenEmpty_A, pop |-> count_q > 0)
  `ATR_ASSERT(CountBound_A, count_q <= FullCount)
  `ATR_ASSERT(CountStep_A, $past(rst_ni) |-> count_q == $past(count_d))
  `ATR_ASSERT(ReadyWhenRoom_A, $past(rst_ni) |-> in_ready_o == (count_q != FullCount))
  `ATR_ASSERT(PointerGap_A, 32'(wr_ptr_q) == ((32'(rd_ptr_q) + 32'(count_q)) % DEPTH))
  `ATR_ASSERT(PointerRange_A, 32'(wr_ptr_q) < DEPTH && 32'(rd_ptr_q) < DEPTH)
  `ATR_ASSUME(InputStable_M, in_valid_i && !in_ready_o |=> in_valid_i && $stable(in_data_i))
  `ATR_COVER(Full_C, count_q == FullCount)
  `ATR_COVER(PushPopFull_C, count_q == FullCount && pop && in_valid_i)

endmodule
