// Products of the one- and two-stage multipliers with random enables.
module tb_atr_mul;

  import atr_tb_pkg::*;

  localparam int unsigned AWidth = 24;
  localparam int unsigned BWidth = 16;
  localparam int unsigned PWidth = AWidth + BWidth;
  localparam int unsigned Cycles = 50000;

  logic              clk = 1'b0;
  logic              en = 1'b0;
  logic [AWidth-1:0] a = '0;
  logic [BWidth-1:0] b = '0;
  logic [PWidth-1:0] p_one;
  logic [PWidth-1:0] p_two;

  always #5 clk = ~clk;

  atr_mul #(
      .A_WIDTH(AWidth),
      .B_WIDTH(BWidth),
      .STAGES (1)
  ) u_one (
      .clk_i(clk),
      .en_i (en),
      .a_i  (a),
      .b_i  (b),
      .p_o  (p_one)
  );

  atr_mul #(
      .A_WIDTH(AWidth),
      .B_WIDTH(BWidth),
      .STAGES (2)
  ) u_two (
      .clk_i(clk),
      .en_i (en),
      .a_i  (a),
      .b_i  (b),
      .p_o  (p_two)
  );

  function automatic logic [AWidth-1:0] pick_a();
    case ($urandom_range(
        0, 5
    ))
      0: return '1;
      1: return '0;
      2: return AWidth'(1) << $urandom_range(0, AWidth - 1);
      default: return AWidth'($urandom);
    endcase
  endfunction

  function automatic logic [BWidth-1:0] pick_b();
    case ($urandom_range(
        0, 5
    ))
      0: return '1;
      1: return '0;
      2: return BWidth'(1) << $urandom_range(0, BWidth - 1);
      default: return BWidth'($urandom);
    endcase
  endfunction

  // Products of the operands taken by the last enabled edges, oldest first
  longint unsigned issued[$];
  int unsigned enabled_edges = 0;

  initial begin
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      en = ($urandom_range(0, 3) != 0);
      a  = pick_a();
      b  = pick_b();
      @(posedge clk);
      if (en) begin
        issued.push_back(longint'(a) * longint'(b));
        if (issued.size() > 2) begin
          void'(issued.pop_front());
        end
        enabled_edges++;
      end
      #1;
      if (enabled_edges >= 1) begin
        check(64'(p_one) == issued[issued.size()-1], $sformatf(
              "one stage %0d, expected %0d", p_one, issued[issued.size()-1]));
      end
      if (enabled_edges >= 2) begin
        check(64'(p_two) == issued[0], $sformatf("two stages %0d, expected %0d", p_two, issued[0]));
      end
    end
    report();
  end

  initial begin
    repeat (Cycles * 2) @(posedge clk);
    watchdog_expired("tb_atr_mul", Cycles * 2);
  end

endmodule
