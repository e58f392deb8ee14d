// Free list of wheel nodes, a FIFO over four RAM banks that takes up to three frees a clock.
`include "atr_assert.svh"

module atr_wheel_free
  import atr_wheel_pkg::*;
#(
    parameter  int unsigned NodeCount = 8192,
    localparam int unsigned NodeWidth = $clog2(NodeCount)
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic [FreeSources-1:0]                push_valid_i,
    input  logic [FreeSources-1:0][NodeWidth-1:0] push_node_i,
    input  logic                                  alloc_i,
    output logic                                  avail_o,
    output logic                                  empty_o,
    output logic [  NodeWidth-1:0]                node_o,
    output logic                                  init_done_o
);

  localparam int unsigned BankBits = $clog2(FreeBanks);
  localparam int unsigned BankDepth = NodeCount / FreeBanks;
  localparam int unsigned BankAddrWidth = NodeWidth - BankBits;
  localparam int unsigned CountWidth = NodeWidth + 1;

  `ATR_STATIC_ASSERT(NodeCountPow2_A, (NodeCount & (NodeCount - 1)) == 0 && NodeCount >= 8)

  logic init_done_q;
  logic [BankAddrWidth-1:0] init_addr_q;
  logic [NodeWidth-1:0] wp_q, rp_q;
  logic [CountWidth-1:0] ram_count_q;
  logic [NodeWidth-1:0] out_q[2];
  logic [1:0] out_count_q;
  logic inflight_q;
  logic [BankBits-1:0] rbank_q;

  logic [FreeSources-1:0][NodeWidth-1:0] push_pos;
  logic [CountWidth-1:0] push_count;
  logic issue;
  logic [FreeBanks-1:0] bank_we, bank_re;
  logic [BankAddrWidth-1:0] bank_waddr[FreeBanks];
  logic [NodeWidth-1:0] bank_wdata[FreeBanks];
  logic [NodeWidth-1:0] bank_rdata[FreeBanks];
  logic [FreeBanks-1:0][FreeSources-1:0] bank_hit;

  // PUSH POSITIONS
  // The k-th valid push of a cycle goes to position wp + k, so up to four pushes land in
  // distinct banks.
  always_comb begin
    logic [NodeWidth-1:0] pos;
    pos = wp_q;
    push_count = '0;
    for (int unsigned j = 0; j < FreeSources; j++) begin
      push_pos[j] = pos;
      if (push_valid_i[j]) begin
        pos = pos + 1'b1;
        push_count = push_count + 1'b1;
      end
    end
  end

  // BANK WRITES
  always_comb begin
    for (int unsigned b = 0; b < FreeBanks; b++) begin
      bank_we[b] = 1'b0;
      bank_waddr[b] = init_addr_q;
      bank_wdata[b] = {init_addr_q, BankBits'(b)};
      for (int unsigned j = 0; j < FreeSources; j++) begin
        bank_hit[b][j] = init_done_q && push_valid_i[j] && push_pos[j][BankBits-1:0] == BankBits'(b);
      end
      if (!init_done_q) begin
        bank_we[b] = 1'b1;
      end else begin
        for (int unsigned j = 0; j < FreeSources; j++) begin
          if (bank_hit[b][j]) begin
            bank_we[b] = 1'b1;
            bank_waddr[b] = push_pos[j][NodeWidth-1:BankBits];
            bank_wdata[b] = push_node_i[j];
          end
        end
      end
    end
  end

  // PREFETCH READS
  assign issue = ram_count_q != '0 && (3'(out_count_q) + 3'(inflight_q) - 3'(alloc_i)) < 3'd2;

  always_comb begin
    for (int unsigned b = 0; b < FreeBanks; b++) begin
      bank_re[b] = issue && rp_q[BankBits-1:0] == BankBits'(b);
    end
  end

  for (genvar b = 0; b < FreeBanks; b++) begin : gen_bank
    atr_sram_1r1w #(
        .DEPTH(BankDepth),
        .WIDTH(NodeWidth)
    ) u_bank (
        .clk_i  (clk_i),
        .re_i   (bank_re[b]),
        .raddr_i(rp_q[NodeWidth-1:BankBits]),
        .rdata_o(bank_rdata[b]),
        .we_i   (bank_we[b]),
        .waddr_i(bank_waddr[b]),
        .wdata_i(bank_wdata[b])
    );
  end

  // COUNTERS AND OUTPUT BUFFER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
      init_addr_q <= '0;
      wp_q <= '0;
      rp_q <= '0;
      ram_count_q <= '0;
      out_count_q <= '0;
      inflight_q <= 1'b0;
      rbank_q <= '0;
    end else begin
      if (!init_done_q) begin
        init_addr_q <= init_addr_q + 1'b1;
        wp_q <= wp_q + NodeWidth'(FreeBanks);
        ram_count_q <= ram_count_q + CountWidth'(FreeBanks) - CountWidth'(issue);
        if (init_addr_q == BankAddrWidth'(BankDepth - 1)) begin
          init_done_q <= 1'b1;
        end
      end else begin
        wp_q <= wp_q + push_count[NodeWidth-1:0];
        ram_count_q <= ram_count_q + push_count - CountWidth'(issue);
      end
      if (issue) begin
        rp_q <= rp_q + 1'b1;
        rbank_q <= rp_q[BankBits-1:0];
      end
      inflight_q  <= issue;
      out_count_q <= out_count_q - 2'(alloc_i) + 2'(inflight_q);
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_i) begin
      out_q[0] <= out_q[1];
      if (inflight_q) begin
        if (out_count_q == 2'd1) begin
          out_q[0] <= bank_rdata[rbank_q];
        end else begin
          out_q[1] <= bank_rdata[rbank_q];
        end
      end
    end else if (inflight_q) begin
      if (out_count_q == 2'd0) begin
        out_q[0] <= bank_rdata[rbank_q];
      end else begin
        out_q[1] <= bank_rdata[rbank_q];
      end
    end
  end

  assign avail_o = out_count_q != 2'd0;
  assign empty_o = init_done_q && ram_count_q == '0 && out_count_q == 2'd0 && !inflight_q;
  assign node_o = out_q[0];
  assign init_done_o = init_done_q;

  // ASSERTIONS
  `ATR_ASSERT(AllocWhenAvail_A, !alloc_i || avail_o)
  `ATR_ASSERT(NoPushInInit_A, init_done_q || push_valid_i == '0)
  `ATR_ASSERT(
      NeverOverfull_A,
      ram_count_q + CountWidth'(out_count_q) + CountWidth'(inflight_q) <= CountWidth'(NodeCount))
  `ATR_ASSERT(OutBufferBound_A, 3'(out_count_q) + 3'(inflight_q) <= 3'd2)
  for (genvar b = 0; b < FreeBanks; b++) begin : gen_port_check
    // one free per bank and clock
    `ATR_ASSERT(BankPorts_A, $countones(bank_hit[b]) <= 1)
  end

endmodule
