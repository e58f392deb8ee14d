// Path health of the event lane in modify A: suspect, quarantine, probe requests and new entropy.
`include "atr_assert.svh"

module atr_path_health
  import atr_pkg::*;
  import atr_ctx_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    // the op in modify A
    input  logic                      timer_i,      // path op of a timer check
    input  logic                      event_i,      // feedback event
    input  logic      [          2:0] kind_i,
    input  logic      [PathWidth-1:0] path_i,
    input  logic      [  TsWidth-1:0] t32_i,
    input  logic                      probe_due_i,  // the path op found a probe due
    // rows and verdict from the common modify logic
    input  flow_row_t                 flow_i,
    input  path_row_t                 path_row_i,
    input  verdict_t                  verdict_i,
    output flow_row_t                 flow_o,
    output path_row_t                 path_row_o,
    output verdict_t                  verdict_o
);

  // ENTROPY SOURCE
  // A free-running LFSR (x^16 + x^14 + x^13 + x^11 + 1) gives a failed path its new entropy.
  logic [EntropyWidth-1:0] lfsr_q;
  logic [EntropyWidth-1:0] entropy_next;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lfsr_q <= EntropyWidth'(16'hACE1);
    end else begin
      lfsr_q <= {lfsr_q[14:0], lfsr_q[15] ^ lfsr_q[13] ^ lfsr_q[12] ^ lfsr_q[10]};
    end
  end

  assign entropy_next = (lfsr_q == path_row_i.entropy) ? lfsr_q ^ EntropyWidth'(1) : lfsr_q;

  // HEALTH
  // The common logic has already counted the timeout, so a full count is the third in a row.
  health_e health;

  assign health = flow_i.health[path_i];

  always_comb begin
    flow_o     = flow_i;
    path_row_o = path_row_i;
    verdict_o  = verdict_i;
    if (timer_i && verdict_i.timeout) begin
      if (flow_i.timeouts[path_i] == '1) begin
        verdict_o.failed        = 1'b1;
        flow_o.health[path_i]   = HealthFailed;
        flow_o.eligible[path_i] = 1'b0;
        flow_o.progress[path_i] = t32_i;
        path_row_o.entropy      = entropy_next;
      end else begin
        flow_o.health[path_i] = HealthSuspect;
      end
    end else if (timer_i && probe_due_i) begin
      verdict_o.accept         = 1'b1;
      verdict_o.probe          = 1'b1;
      flow_o.health[path_i]    = HealthProbing;
      flow_o.probe_seq[path_i] = flow_i.probe_seq[path_i] + ProbeSeqWidth'(1);
      flow_o.progress[path_i]  = t32_i;
    end else if (event_i && verdict_i.accept) begin
      if (verdict_i.advanced && kind_i == FbAck && health == HealthSuspect) begin
        flow_o.health[path_i] = HealthActive;
      end
      if (kind_i == FbProbeReply && (health inside {HealthFailed, HealthProbing})) begin
        verdict_o.recovered     = 1'b1;
        flow_o.health[path_i]   = HealthActive;
        flow_o.timeouts[path_i] = '0;
        flow_o.eligible[path_i] = {1'b0, path_i} < flow_i.npaths;
      end
    end
  end

  // ASSERTIONS
  `ATR_ASSERT(TimeoutOrProbe_A, timer_i |-> !(verdict_i.timeout && probe_due_i))
  `ATR_ASSERT(FailedLeavesSet_A, verdict_o.failed |-> !flow_o.eligible[path_i])
  `ATR_ASSERT(NewEntropy_A, verdict_o.failed |-> path_row_o.entropy != path_row_i.entropy)

endmodule
