// Slot holds and completion order of the spill command check, with the completion queue held full.
module tb_atr_spill_cmd;

  import atr_pkg::*;
  import atr_spill_pkg::*;
  import atr_tb_pkg::*;

  localparam int unsigned OrderEntries = 9;  // order queue of "Command check" in the host notes
  localparam int unsigned Rounds = 60;
  localparam int unsigned RoundCycles = 3000;
  localparam int unsigned LaneWaitMax = OrderEntries + 1;

  logic                   clk = 1'b0;
  logic                   rst_n = 1'b0;
  logic [NumProfiles-1:0] profile_valid = '1;
  logic                   cmd_valid = 1'b0;
  logic                   cmd_ready;
  cmd_t                   cmd = '0;
  logic                   spill_valid;
  logic                   spill_ready = 1'b0;
  spill_cmd_t             spill_cmd;
  spill_cmd_e             spill_verdict = SpillCmdGo;
  logic                   spill_cpl;
  logic                   lane_valid;
  logic                   lane_ready = 1'b0;
  cmd_t                   lane_cmd;
  logic                   lane_bad_profile;
  logic                   lane_cpl_valid = 1'b0;
  logic                   lane_cpl_ready;
  cpl_t                   lane_cpl = '0;
  logic                   cpl_valid;
  logic                   cpl_ready = 1'b0;
  cpl_t                   cpl;

  always #5 clk = ~clk;

  atr_spill_cmd #(
      .FlowSpaceLog2(16),
      .Paths        (8)
  ) u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .profile_valid_i   (profile_valid),
      .cmd_valid_i       (cmd_valid),
      .cmd_ready_o       (cmd_ready),
      .cmd_i             (cmd),
      .spill_valid_o     (spill_valid),
      .spill_ready_i     (spill_ready),
      .spill_o           (spill_cmd),
      .spill_verdict_i   (spill_verdict),
      .spill_cpl_o       (spill_cpl),
      .lane_valid_o      (lane_valid),
      .lane_ready_i      (lane_ready),
      .lane_o            (lane_cmd),
      .lane_bad_profile_o(lane_bad_profile),
      .lane_cpl_valid_i  (lane_cpl_valid),
      .lane_cpl_ready_o  (lane_cpl_ready),
      .lane_cpl_i        (lane_cpl),
      .cpl_valid_o       (cpl_valid),
      .cpl_ready_i       (cpl_ready),
      .cpl_o             (cpl)
  );

  // REFERENCE
  // Every pushed command gets a record, in push order. A command that passes BAD_ARG is put to
  // the unit, whose verdict decides whether it goes to the lanes. The lanes answer BAD_ARG for
  // a failed command and OK otherwise.
  typedef struct {
    cmd_t        cmd;
    bit          asked;
    bit          answered;
    spill_cmd_e  verdict;
    bit          lane_taken;
    bit          lane_done;
    cpl_status_e status;
  } record_t;

  record_t     records[$];  // pushed, completion not yet left
  int unsigned pushed = 0;
  int unsigned left = 0;
  int unsigned answered_out = 0;  // answered, completion not yet left
  int unsigned held[$];  // push indices of answered commands whose hold has not ended
  int unsigned lane_queue[$];  // push indices taken by the lanes, not yet completed
  int unsigned lane_due[$];
  int unsigned cycle = 0;
  int unsigned answer_wait = 0;
  int unsigned lane_wait = 0;
  int unsigned holds_ended = 0;
  bit          answer_pending = 1'b0;
  bit          cmd_taken = 1'b0;
  bit          lane_cpl_taken = 1'b0;

  function automatic bit bad_arg_of(cmd_t c);
    return cmd_is_bad_arg(c.op, c.flow, c.npaths, 16, 8);
  endfunction

  function automatic cpl_status_e status_of(spill_cmd_e verdict);
    case (verdict)
      SpillCmdExists: return CplExists;
      SpillCmdNoFlow: return CplNoFlow;
      default:        return CplOk;
    endcase
  endfunction

  function automatic cmd_t random_cmd(int unsigned index);
    cmd_t c;
    c = '0;
    c.op = cmd_op_e'($urandom_range(1, 3));
    if ($urandom_range(0, 9) == 0) c.op = CmdNone;
    c.flow = FlowIdWidth'($urandom);
    c.gen = GenWidth'($urandom);
    c.npaths = 4'($urandom_range(1, 8));
    c.tag = TagWidth'(index);
    return c;
  endfunction

  // index of the record of push number n among those not yet left
  function automatic int unsigned slot_of_push(int unsigned n);
    return n - left;
  endfunction

  function automatic int unsigned next_asked();
    foreach (records[i]) if (records[i].asked && !records[i].answered) return i;
    return records.size();
  endfunction

  function automatic int unsigned next_lane();
    foreach (records[i]) begin
      if (!records[i].lane_taken && (!records[i].asked ||
                                     (records[i].answered && records[i].verdict == SpillCmdGo)))
        return i;
    end
    return records.size();
  endfunction

  // CYCLE
  // Handshakes are taken as they stood before the edge, and the inputs for the next edge are
  // driven after it.
  task automatic step(bit full, int unsigned push_rate, int unsigned answer_delay_max);
    int unsigned r;
    @(posedge clk);
    cycle++;

    // command queue
    cmd_taken = cmd_valid && cmd_ready;
    if (cmd_taken) begin
      record_t rec;
      rec.cmd = cmd;
      rec.asked = !bad_arg_of(cmd);
      rec.answered = 1'b0;
      rec.verdict = SpillCmdGo;
      rec.lane_taken = 1'b0;
      rec.lane_done = 1'b0;
      rec.status = CplOk;
      records.push_back(rec);
      pushed++;
    end

    // spill unit
    if (spill_ready) begin
      r = next_asked();
      check(r < records.size(), "answer without an asked command");
      if (r < records.size()) begin
        check(spill_cmd.op == records[r].cmd.op && spill_cmd.flow == records[r].cmd.flow &&
              spill_cmd.gen == records[r].cmd.gen,
              $sformatf("push %0d put to the unit out of order", r + left));
        records[r].answered = 1'b1;
        records[r].verdict = spill_verdict;
        records[r].status  = status_of(spill_verdict);
        held.push_back(r + left);
        answered_out++;
      end
      answer_pending = 1'b0;
    end

    // lanes
    if (lane_valid && lane_ready) begin
      int unsigned due;
      r = next_lane();
      check(r < records.size(), "lane command without a command for the lanes");
      if (r < records.size()) begin
        check(lane_cmd == records[r].cmd, $sformatf("push %0d to the lanes out of order", r + left));
        records[r].lane_taken = 1'b1;
        due = cycle + $urandom_range(1, 30);
        if (lane_due.size() != 0 && due < lane_due[$]) due = lane_due[$];
        lane_queue.push_back(r + left);
        lane_due.push_back(due);
      end
    end
    lane_cpl_taken = lane_cpl_valid && lane_cpl_ready;
    if (lane_cpl_taken) begin
      r = slot_of_push(lane_queue[0]);
      records[r].lane_done = 1'b1;
      if (!records[r].asked) records[r].status = CplBadArg;
      void'(lane_queue.pop_front());
      void'(lane_due.pop_front());
      lane_wait = 0;
    end else if (lane_cpl_valid) begin
      lane_wait++;
      check(lane_wait <= LaneWaitMax, $sformatf("lane completion waits %0d cycles", lane_wait));
    end

    // ends of holds
    if (spill_cpl) begin
      check(held.size() != 0, "hold ended with none held");
      if (held.size() != 0) begin
        r = slot_of_push(held[0]);
        check(records[r].verdict != SpillCmdGo || records[r].lane_done,
              $sformatf("hold of push %0d ended before the lanes completed it", held[0]));
        void'(held.pop_front());
        holds_ended++;
      end
    end

    // completion queue
    if (cpl_valid && cpl_ready) begin
      check(records.size() != 0, "completion without a command");
      if (records.size() != 0) begin
        check(!records[0].asked || !held_has(left), $sformatf("completion of push %0d left while held", left));
        check((records[0].asked && records[0].verdict != SpillCmdGo) || records[0].lane_done,
              $sformatf("completion of push %0d before the lanes completed it", left));
        check(cpl.op == records[0].cmd.op && cpl.tag == records[0].cmd.tag &&
              cpl.flow == records[0].cmd.flow && cpl.status == records[0].status,
              $sformatf("completion %0d: op %0d tag %0d flow %0d status %0d, expected %0d %0d %0d %0d",
                        left, cpl.op, cpl.tag, cpl.flow, cpl.status, records[0].cmd.op,
                        records[0].cmd.tag, records[0].cmd.flow, records[0].status));
        if (records[0].asked) answered_out--;
        void'(records.pop_front());
        left++;
      end
    end

    check(answered_out <= OrderEntries,
          $sformatf("%0d answered commands ahead of the completion queue", answered_out));

    #1;
    // next inputs
    if (!cmd_valid || cmd_taken) begin
      cmd_valid = ($urandom_range(0, 99) < push_rate);
      cmd = random_cmd(pushed + 1);
    end
    if (spill_valid && !answer_pending) begin
      answer_pending = 1'b1;
      answer_wait = $urandom_range(0, answer_delay_max);
    end
    spill_ready = 1'b0;
    if (answer_pending && spill_valid) begin
      if (answer_wait == 0) begin
        spill_ready = 1'b1;
        r = $urandom_range(0, 99);
        spill_verdict = (r < 50) ? SpillCmdGo : (r < 65) ? SpillCmdExists :
                        (r < 85) ? SpillCmdNoFlow : SpillCmdOffChip;
      end else begin
        answer_wait--;
      end
    end
    lane_ready = ($urandom_range(0, 3) != 0);
    if (!lane_cpl_valid || lane_cpl_taken) begin
      lane_cpl_valid = lane_queue.size() != 0 && lane_due[0] <= cycle;
      if (lane_queue.size() != 0) begin
        r = slot_of_push(lane_queue[0]);
        lane_cpl = '{status: records[r].asked ? CplOk : CplBadArg, op: records[r].cmd.op,
                     tag: records[r].cmd.tag, flow: records[r].cmd.flow};
      end
    end
    cpl_ready = !full && ($urandom_range(0, 1) == 1);
  endtask

  function automatic bit held_has(int unsigned n);
    foreach (held[i]) if (held[i] == n) return 1'b1;
    return 1'b0;
  endfunction

  initial begin
    bit full;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

    // Rounds alternate between a completion queue held full and one read at random. At the end
    // of a full round every hold must have ended and the lanes must hold no completion, while
    // commands still wait.
    for (int unsigned round = 0; round < Rounds; round++) begin
      full = (round % 2 == 0);
      for (int unsigned c = 0; c < RoundCycles; c++) begin
        step(full, (round % 4 < 2) ? 30 : 90, (round % 3 == 0) ? 0 : 40);
      end
      if (full) begin
        check(held.size() == 0, $sformatf("round %0d: %0d holds left with the completion queue full",
                                          round, held.size()));
        check(lane_queue.size() == 0, $sformatf("round %0d: %0d lane completions left", round,
                                                lane_queue.size()));
        check(cmd_valid, $sformatf("round %0d: a command waits", round));
        check(records.size() >= OrderEntries && records.size() <= OrderEntries + 2,
              $sformatf("round %0d: %0d commands past the queue", round, records.size()));
      end
    end

    // drain
    for (int unsigned c = 0; c < RoundCycles; c++) step(1'b0, 0, 0);
    check(records.size() == 0 && held.size() == 0, $sformatf("%0d completions and %0d holds left after the drain",
                                                             records.size(), held.size()));
    $display("spill_cmd_hold: %0d commands, %0d completions, %0d holds ended", pushed, left,
             holds_ended);
    report();
  end

endmodule
