// Write buffer of one context table in one bank, draining into the bank's single-port SRAM.
`include "atr_assert.svh"

module atr_ctx_wb #(
    parameter int unsigned Depth = 1024,
    parameter int unsigned Width = 32,
    parameter int unsigned Entries = 4,
    localparam int unsigned IndexWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    // init sweep, writes zeros
    input  logic                  init_i,
    input  logic [IndexWidth-1:0] init_index_i,
    // read of the op in the issue register, and its lookup
    input  logic                  read_i,
    input  logic [IndexWidth-1:0] index_i,
    output logic                  hit_o,
    output logic [     Width-1:0] hit_data_o,
    output logic [     Width-1:0] rdata_o,
    // write-back from publish
    input  logic                  write_i,
    input  logic [IndexWidth-1:0] write_index_i,
    input  logic [     Width-1:0] write_data_i,
    output logic                  full_o
);

  localparam int unsigned EntryWidth = $clog2(Entries);

  logic [   Entries-1:0] valid_q;
  logic [IndexWidth-1:0] index_q [Entries];
  logic [     Width-1:0] data_q  [Entries];

  // LOOKUP
  always_comb begin
    hit_o      = 1'b0;
    hit_data_o = data_q[0];
    for (int unsigned e = 0; e < Entries; e++) begin
      if (valid_q[e] && index_q[e] == index_i) begin
        hit_o      = 1'b1;
        hit_data_o = data_q[e];
      end
    end
  end

  assign full_o = &valid_q;

  // DRAIN
  logic                  drain;
  logic [EntryWidth-1:0] drain_entry;

  always_comb begin
    drain_entry = '0;
    for (int e = int'(Entries) - 1; e >= 0; e--) begin
      if (valid_q[e]) begin
        drain_entry = EntryWidth'(unsigned'(e));
      end
    end
  end

  assign drain = !read_i && !init_i && (|valid_q);

  // WRITE-BACK
  logic                  write_match;
  logic [EntryWidth-1:0] write_entry;
  logic                  write_free;
  logic [EntryWidth-1:0] free_entry;

  always_comb begin
    write_match = 1'b0;
    write_entry = '0;
    for (int unsigned e = 0; e < Entries; e++) begin
      if (valid_q[e] && index_q[e] == write_index_i) begin
        write_match = 1'b1;
        write_entry = EntryWidth'(e);
      end
    end
  end

  // An entry being drained this cycle counts as free.
  always_comb begin
    write_free = 1'b0;
    free_entry = '0;
    for (int e = int'(Entries) - 1; e >= 0; e--) begin
      if (!valid_q[e] || (drain && drain_entry == EntryWidth'(e))) begin
        write_free = 1'b1;
        free_entry = EntryWidth'(unsigned'(e));
      end
    end
  end

  logic [EntryWidth-1:0] target;
  assign target = write_match ? write_entry : free_entry;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      for (int unsigned e = 0; e < Entries; e++) begin
        if (write_i && target == EntryWidth'(e)) begin
          valid_q[e] <= 1'b1;
        end else if (drain && drain_entry == EntryWidth'(e)) begin
          valid_q[e] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_i) begin
      index_q[target] <= write_index_i;
      data_q[target]  <= write_data_i;
    end
  end

  // SRAM
  logic                  sram_req;
  logic                  sram_we;
  logic [IndexWidth-1:0] sram_addr;
  logic [     Width-1:0] sram_wdata;

  assign sram_req   = read_i || drain || init_i;
  assign sram_we    = !read_i && (drain || init_i);
  assign sram_addr  = init_i ? init_index_i : read_i ? index_i : index_q[drain_entry];
  assign sram_wdata = init_i ? '0 : data_q[drain_entry];

  atr_sram_sp #(
      .DEPTH(Depth),
      .WIDTH(Width)
  ) u_sram (
      .clk_i  (clk_i),
      .req_i  (sram_req),
      .we_i   (sram_we),
      .addr_i (sram_addr),
      .wdata_i(sram_wdata),
      .rdata_o(rdata_o)
  );

  // ASSERTIONS
  `ATR_ASSERT(NoOverflow_A, !write_i || write_match || write_free)
  `ATR_ASSERT(NoReadWhenFull_A, !(read_i && full_o))
  `ATR_ASSERT(NoReadDuringInit_A, !(read_i && init_i))
  `ATR_ASSERT(NoWriteDuringInit_A, !(write_i && init_i))
  `ATR_COVER(Full_C, full_o)

`ifndef SYNTHESIS
  logic duplicate;

  always_comb begin
    duplicate = 1'b0;
    for (int unsigned e = 0; e < Entries; e++) begin
      for (int unsigned f = e + 1; f < Entries; f++) begin
        duplicate |= valid_q[e] && valid_q[f] && (index_q[e] == index_q[f]);
      end
    end
  end

  `ATR_ASSERT(RowOnce_A, !duplicate)
`endif

  `ATR_STATIC_ASSERT(EntryCount_A, Entries >= 2 && (Entries & (Entries - 1)) == 0)

endmodule
