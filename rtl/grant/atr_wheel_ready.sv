// Per-class ready lists of the wheel, popped at up to one node per clock.
`include "atr_assert.svh"

module atr_wheel_ready
  import atr_pkg::*;
#(
    parameter  int unsigned NodeCount  = 8192,
    parameter  int unsigned EntryWidth = 64,
    localparam int unsigned NodeWidth  = $clog2(NodeCount)
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic [           1:0]                 app_valid_i,  // [0] transfer, [1] insertion
    input  logic [           1:0][EntryWidth-1:0] app_entry_i,
    input  logic [           1:0][ClassWidth-1:0] app_class_i,
    output logic [NumClasses-1:0]                 ready_o,
    input  logic                                  pop_valid_i,
    input  logic [ClassWidth-1:0]                 pop_class_i,
    output logic [EntryWidth-1:0]                 pop_head_o,   // node taken by this pop
    output logic                                  out_valid_o,
    output logic [EntryWidth-1:0]                 out_entry_o
);

  localparam int unsigned CountWidth = NodeWidth + 1;

  // Each class has two lists, one appended by the due transfer and one by insertions, so
  // that each link RAM takes one write a clock. A pop takes from them in turn.
  logic [EntryWidth-1:0] head_q[2][NumClasses];
  logic [1:0][NumClasses-1:0] pend_q;  // head arrives from the link RAM this cycle
  logic [NodeWidth-1:0] tail_q[2][NumClasses];
  logic [CountWidth-1:0] count_q[2][NumClasses];
  logic [NumClasses-1:0] turn_q;
  logic out_valid_q;
  logic [EntryWidth-1:0] out_entry_q;

  logic [1:0] has;
  logic pop_list;
  logic [EntryWidth-1:0] pop_head;
  logic [1:0] link_re, link_we;
  logic [ NodeWidth-1:0] link_raddr[2];
  logic [ NodeWidth-1:0] link_waddr[2];
  logic [EntryWidth-1:0] link_rdata[2];

  // POP SELECTION
  always_comb begin
    for (int unsigned c = 0; c < NumClasses; c++) begin
      ready_o[c] = count_q[0][c] != '0 || count_q[1][c] != '0;
    end
    has[0] = count_q[0][pop_class_i] != '0;
    has[1] = count_q[1][pop_class_i] != '0;
    pop_list = (has[0] && has[1]) ? turn_q[pop_class_i] : !has[0];
    pop_head = pend_q[pop_list][pop_class_i] ? link_rdata[pop_list] : head_q[pop_list][pop_class_i];
  end

  // LINK RAMS
  always_comb begin
    for (int unsigned x = 0; x < 2; x++) begin
      link_re[x] = pop_valid_i && pop_list == 1'(x);
      link_raddr[x] = pop_head[EntryWidth-1-:NodeWidth];
      link_we[x] = app_valid_i[x] && count_q[x][app_class_i[x]] != '0;
      link_waddr[x] = tail_q[x][app_class_i[x]];
    end
  end

  // A pop of the last node and an append in one cycle read and write one address, so the
  // link RAMs return the new data.
  for (genvar x = 0; x < 2; x++) begin : gen_link
    atr_sram_1r1w #(
        .DEPTH(NodeCount),
        .WIDTH(EntryWidth),
        .WRITE_FIRST(1'b1)
    ) u_link (
        .clk_i  (clk_i),
        .re_i   (link_re[x]),
        .raddr_i(link_raddr[x]),
        .rdata_o(link_rdata[x]),
        .we_i   (link_we[x]),
        .waddr_i(link_waddr[x]),
        .wdata_i(app_entry_i[x])
    );
  end

  // LIST STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q <= '0;
      turn_q <= '0;
      out_valid_q <= 1'b0;
      for (int unsigned x = 0; x < 2; x++) begin
        for (int unsigned c = 0; c < NumClasses; c++) begin
          count_q[x][c] <= '0;
        end
      end
    end else begin
      for (int unsigned x = 0; x < 2; x++) begin
        for (int unsigned c = 0; c < NumClasses; c++) begin
          logic pop_here;
          logic app_here;
          pop_here = pop_valid_i && pop_list == 1'(x) && pop_class_i == ClassWidth'(c);
          app_here = app_valid_i[x] && app_class_i[x] == ClassWidth'(c);
          count_q[x][c] <= count_q[x][c] + CountWidth'(app_here) - CountWidth'(pop_here);
          pend_q[x][c]  <= pop_here && (count_q[x][c] > CountWidth'(1) || app_here);
        end
      end
      if (pop_valid_i) begin
        turn_q[pop_class_i] <= !pop_list;
      end
      out_valid_q <= pop_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned x = 0; x < 2; x++) begin
      for (int unsigned c = 0; c < NumClasses; c++) begin
        if (app_valid_i[x] && app_class_i[x] == ClassWidth'(c)) begin
          tail_q[x][c] <= app_entry_i[x][EntryWidth-1-:NodeWidth];
        end
        if (app_valid_i[x] && app_class_i[x] == ClassWidth'(c) && count_q[x][c] == '0) begin
          head_q[x][c] <= app_entry_i[x];
        end else if (pend_q[x][c]) begin
          head_q[x][c] <= link_rdata[x];
        end
      end
    end
    out_entry_q <= pop_head;
  end

  assign pop_head_o  = pop_head;
  assign out_valid_o = out_valid_q;
  assign out_entry_o = out_entry_q;

  // ASSERTIONS
  `ATR_ASSERT(PopOnlyReady_A, !pop_valid_i || ready_o[pop_class_i])
  `ATR_ASSERT(ReadyLinkXferPorts_A, $countones({link_re[0]}) <= 1 && $countones({link_we[0]}) <= 1)
  `ATR_ASSERT(ReadyLinkInsPorts_A, $countones({link_re[1]}) <= 1 && $countones({link_we[1]}) <= 1)
  `ATR_ASSERT(OnePopList_A, !(link_re[0] && link_re[1]))

endmodule
