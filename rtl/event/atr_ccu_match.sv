// Youngest listed op that carries the same row as the key.
module atr_ccu_match
  import atr_pkg::*;
#(
    parameter int unsigned Sources   = 2,
    parameter bit          MatchPath = 1'b1
) (
    input  logic [FlowIdWidth-1:0]                  flow_i,
    input  logic [  PathWidth-1:0]                  path_i,
    input  logic [    Sources-1:0]                  source_i,     // position may forward
    input  logic [    Sources-1:0][FlowIdWidth-1:0] flow_list_i,  // youngest at index 0
    input  logic [    Sources-1:0][  PathWidth-1:0] path_list_i,
    output logic [    Sources-1:0]                  select_o
);

  logic [Sources-1:0] hit;

  always_comb begin
    for (int unsigned i = 0; i < Sources; i++) begin
      hit[i] = source_i[i] && (flow_list_i[i] == flow_i) &&
               (!MatchPath || (path_list_i[i] == path_i));
    end
  end

  // YOUNGEST HIT
  always_comb begin
    logic found;
    found    = 1'b0;
    select_o = '0;
    for (int unsigned i = 0; i < Sources; i++) begin
      if (hit[i] && !found) begin
        select_o[i] = 1'b1;
        found       = 1'b1;
      end
    end
  end

endmodule
