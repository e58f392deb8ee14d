// PACE context store in four single-port banks with per-bank write buffers.
`include "atr_assert.svh"

module atr_sched_pace
  import atr_pkg::*;
  import atr_sched_pkg::*;
#(
    parameter int unsigned Flows = 4096,
    parameter int unsigned Width = 256,
    parameter int unsigned BufferDepth = 2,
    localparam int unsigned FlowSlotWidth = $clog2(Flows),
    localparam int unsigned RowWidth = FlowSlotWidth - 2
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     sweep_i,      // clear row sweep_row_i in every bank
    input  logic [     RowWidth-1:0] sweep_row_i,
    input  logic                     rd_valid_i,
    input  logic [FlowSlotWidth-1:0] rd_slot_i,
    output logic [        Width-1:0] rd_data_o,    // cycle after rd_valid_i
    input  logic                     wr_valid_i,
    input  logic [FlowSlotWidth-1:0] wr_slot_i,
    input  logic [        Width-1:0] wr_data_i,
    output logic [     NumBanks-1:0] bank_open_o   // a read may issue to the bank
);

  localparam int unsigned Rows = Flows / NumBanks;
  localparam int unsigned CountWidth = $clog2(BufferDepth + 1);
  localparam int unsigned EntryWidth = (BufferDepth > 1) ? $clog2(BufferDepth) : 1;

  `ATR_STATIC_ASSERT(BankSplit_A, Flows % NumBanks == 0 && Flows >= 2 * NumBanks)

  logic [Width-1:0] bank_rdata[NumBanks];
  logic [1:0] rd_bank;
  logic [1:0] wr_bank;
  logic [RowWidth-1:0] rd_row;
  logic [RowWidth-1:0] wr_row;

  assign rd_bank = pace_bank(FlowIdWidth'(rd_slot_i));
  assign rd_row  = rd_slot_i[FlowSlotWidth-1:2];
  assign wr_bank = pace_bank(FlowIdWidth'(wr_slot_i));
  assign wr_row  = wr_slot_i[FlowSlotWidth-1:2];

  // FORWARDING STATE
  logic                fwd_hit_q;
  logic [   Width-1:0] fwd_data_q;
  logic [         1:0] rd_bank_q;

  logic                fwd_hit_d;
  logic [   Width-1:0] fwd_data_d;
  logic [NumBanks-1:0] bank_hit;
  logic [   Width-1:0] bank_hit_data[NumBanks];

  for (genvar b = 0; b < NumBanks; b++) begin : gen_bank
    logic                   valid_q  [BufferDepth];
    logic [   RowWidth-1:0] row_q    [BufferDepth];
    logic [      Width-1:0] data_q   [BufferDepth];
    logic [ CountWidth-1:0] count_q;
    logic                   read;
    logic                   drain;
    logic                   enqueue;
    logic                   replace;
    logic [BufferDepth-1:0] match_wr;
    logic [BufferDepth-1:0] match_rd;
    logic                   req;
    logic                   we;
    logic [   RowWidth-1:0] addr;
    logic [      Width-1:0] wdata;

    assign read    = rd_valid_i && rd_bank == 2'(b);
    assign drain   = !read && !sweep_i && valid_q[0];
    assign enqueue = wr_valid_i && wr_bank == 2'(b);

    always_comb begin
      for (int unsigned e = 0; e < BufferDepth; e++) begin
        match_wr[e] = valid_q[e] && row_q[e] == wr_row && !(drain && e == 0);
        match_rd[e] = valid_q[e] && row_q[e] == rd_row;
      end
    end

    assign replace = enqueue && |match_wr;

    // SRAM PORT
    always_comb begin
      req   = read || drain || sweep_i;
      we    = !read;
      addr  = read ? rd_row : (sweep_i ? sweep_row_i : row_q[0]);
      wdata = sweep_i ? '0 : data_q[0];
    end

    atr_sram_sp #(
        .DEPTH(Rows),
        .WIDTH(Width)
    ) u_sram (
        .clk_i  (clk_i),
        .req_i  (req),
        .we_i   (we),
        .addr_i (addr),
        .wdata_i(wdata),
        .rdata_o(bank_rdata[b])
    );

    // WRITE BUFFER
    // Entry 0 is the oldest. A write to a row already waiting replaces it in place, so a read
    // finds at most one match.
    logic                  valid_d [BufferDepth];
    logic [  RowWidth-1:0] row_d   [BufferDepth];
    logic [     Width-1:0] data_d  [BufferDepth];
    logic [CountWidth-1:0] count_d;
    logic [EntryWidth-1:0] tail;

    always_comb begin
      for (int unsigned e = 0; e < BufferDepth; e++) begin
        valid_d[e] = valid_q[e];
        row_d[e]   = row_q[e];
        data_d[e]  = data_q[e];
      end
      count_d = count_q;
      if (drain) begin
        for (int unsigned e = 0; e + 1 < BufferDepth; e++) begin
          valid_d[e] = valid_q[e+1];
          row_d[e]   = row_q[e+1];
          data_d[e]  = data_q[e+1];
        end
        valid_d[BufferDepth-1] = 1'b0;
        count_d = count_q - 1'b1;
      end
      tail = EntryWidth'(count_d);
      if (enqueue) begin
        if (replace) begin
          for (int unsigned e = 0; e < BufferDepth; e++) begin
            if (match_wr[e]) begin
              data_d[drain?e-1 : e] = wr_data_i;
            end
          end
        end else begin
          valid_d[tail] = 1'b1;
          row_d[tail]   = wr_row;
          data_d[tail]  = wr_data_i;
          count_d       = count_d + 1'b1;
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q <= '0;
        for (int unsigned e = 0; e < BufferDepth; e++) begin
          valid_q[e] <= 1'b0;
        end
      end else begin
        count_q <= count_d;
        for (int unsigned e = 0; e < BufferDepth; e++) begin
          valid_q[e] <= valid_d[e];
        end
      end
    end

    always_ff @(posedge clk_i) begin
      for (int unsigned e = 0; e < BufferDepth; e++) begin
        row_q[e]  <= row_d[e];
        data_q[e] <= data_d[e];
      end
    end

    assign bank_open_o[b] = (count_q < CountWidth'(BufferDepth)) && !sweep_i;

    always_comb begin
      bank_hit[b] = 1'b0;
      bank_hit_data[b] = '0;
      for (int unsigned e = 0; e < BufferDepth; e++) begin
        if (match_rd[e]) begin
          bank_hit[b] = 1'b1;
          bank_hit_data[b] = data_q[e];
        end
      end
    end

    // ASSERTIONS
    `ATR_ASSERT(BufferNoOverflow_A,
                enqueue && !replace |-> count_q < CountWidth'(BufferDepth) || drain)
    `ATR_ASSERT(BufferOneMatch_A, $countones(match_rd) <= 1)
  end

  // READ MERGE
  always_comb begin
    fwd_hit_d  = bank_hit[rd_bank];
    fwd_data_d = bank_hit_data[rd_bank];
  end

  always_ff @(posedge clk_i) begin
    if (rd_valid_i) begin
      fwd_hit_q  <= fwd_hit_d;
      fwd_data_q <= fwd_data_d;
      rd_bank_q  <= rd_bank;
    end
  end

  assign rd_data_o = fwd_hit_q ? fwd_data_q : bank_rdata[rd_bank_q];

  // ASSERTIONS
  `ATR_ASSERT(ReadOpenBank_A, rd_valid_i |-> bank_open_o[rd_bank])
  `ATR_ASSERT(NoSameRowWrite_A, !(rd_valid_i && wr_valid_i && rd_slot_i == wr_slot_i))

endmodule
