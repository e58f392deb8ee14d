// Op arbiter and issue register of the event lane, with the command micro-op sequencer.
`include "atr_assert.svh"

module atr_ctx_issue
  import atr_pkg::*;
  import atr_ctx_pkg::*;
#(
    parameter int unsigned FlowSpaceLog2 = 12,
    parameter int unsigned SlotWidth = 12,
    parameter int unsigned Paths = 1,
    parameter int unsigned CmdDepth = 4,
    localparam int unsigned CmdCountWidth = $clog2(CmdDepth + 1),
    localparam int unsigned TimerShareLate = 2,  // timer share while the timers fall behind
    localparam int unsigned TimerAgeWidth = $clog2(TimerShare)
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       enable_i,
    input  logic   [      TsWidth-1:0] t32_i,
    // feedback from ingress
    input  logic                       fb_beat_i,          // s_fb handshake
    input  logic                       fb_valid_i,
    output logic                       fb_ready_o,
    input  op_t                        fb_op_i,
    // commands from the register block
    input  logic                       cmd_valid_i,
    output logic                       cmd_ready_o,
    input  cmd_t                       cmd_i,
    input  logic                       cmd_bad_profile_i,  // the valid bit as read once
    input  logic                       cmd_block_i,        // the command may not start yet
    // timer ops
    input  logic                       tmr_valid_i,
    output logic                       tmr_ready_o,
    input  logic                       tmr_check_i,
    input  logic                       tmr_late_i,
    input  logic   [    SlotWidth-1:0] tmr_slot_i,
    input  logic   [    PathWidth-1:0] tmr_path_i,
    // evict and install micro-ops
    input  logic                       spill_valid_i,
    output logic                       spill_ready_o,
    input  op_t                        spill_op_i,
    // commands leaving the lane
    input  logic                       cmd_push_i,
    input  logic   [CmdCountWidth-1:0] cmd_queued_i,
    // issue register
    input  logic                       hold_i,             // the op may not leave this cycle
    output stage_t                     iss_o,
    output logic                       iss_go_o
);

  stage_t                     iss_q;
  logic                       iss_load;
  logic   [              3:0] cmd_index_q;
  logic                       last_cmd_q;
  logic   [CmdCountWidth-1:0] cmd_inflight_q;
  logic                       cmd_start_ok;
  logic                       cmd_last;
  logic                       cmd_req;
  logic                       pick_cmd;
  logic                       pick_fb;
  op_t                        cmd_op;
  logic                       cmd_bad_arg;
  logic   [              2:0] ingress_count_q;
  logic                       cmd_seen_q;
  logic   [              2:0] cmd_wait_q;
  logic                       fb_issue;
  logic   [              1:0] iss_bank;
  logic                       pick_tmr;
  logic                       pick_spill;
  logic                       tmr_due;
  logic   [TimerAgeWidth-1:0] tmr_age_q;
  logic   [    SlotWidth-1:0] pick_slot;
  op_t                        tmr_op;

  assign iss_o = iss_q;
  assign iss_go_o = iss_q.valid && !hold_i;
  assign iss_load = !iss_q.valid || iss_go_o;

  // ARBITER
  // Held ops wait in the issue register, so they stay ahead of every source below. Spill ops
  // go first, because they are few and the spill unit waits for them. Commands go before
  // feedback, except that feedback gets the slot after each command. A timer op takes any
  // slot that neither wants and, while they wait, one slot in TimerShare, so neither side
  // starves. While the timers fall behind the share is one slot in TimerShareLate, which
  // bounds their lateness when many flows fall due at once. The micro-ops of a create are
  // not split.
  assign cmd_last = (cmd_i.op != CmdCreate) || (32'(cmd_index_q) == Paths - 1);
  assign cmd_start_ok = (cmd_index_q != '0) || (32'(cmd_queued_i) + 32'(cmd_inflight_q) < CmdDepth);
  assign cmd_req = enable_i && cmd_valid_i && cmd_start_ok && cmd_seen_q && (cmd_wait_q == '0) &&
      ((cmd_index_q != '0) || !cmd_block_i);
  assign tmr_due = (tmr_age_q == TimerAgeWidth'(TimerShare - 1)) ||
      (tmr_late_i && tmr_age_q >= TimerAgeWidth'(TimerShareLate - 1));
  assign pick_spill = enable_i && spill_valid_i && (cmd_index_q == '0);
  assign pick_tmr = !pick_spill && enable_i && tmr_valid_i && (cmd_index_q == '0) &&
      (tmr_due || (!cmd_req && !fb_valid_i));
  assign pick_cmd = !pick_spill && !pick_tmr && cmd_req &&
      ((cmd_index_q != '0) || !fb_valid_i || !last_cmd_q);
  assign pick_fb = fb_valid_i && !pick_cmd && !pick_tmr && !pick_spill;
  assign spill_ready_o = iss_load && pick_spill;
  assign fb_ready_o = iss_load && pick_fb;
  assign cmd_ready_o = iss_load && pick_cmd && cmd_last;
  assign tmr_ready_o = iss_load && pick_tmr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tmr_age_q <= '0;
    end else if (tmr_ready_o) begin
      tmr_age_q <= '0;
    end else if (iss_load && !tmr_due) begin
      tmr_age_q <= tmr_age_q + TimerAgeWidth'(1);
    end
  end

  always_comb begin
    tmr_op       = '0;
    tmr_op.timer = tmr_check_i ? TimerCheck : TimerPath;
    tmr_op.flow  = FlowIdWidth'(tmr_slot_i);
    tmr_op.path  = tmr_check_i ? '0 : tmr_path_i;
    tmr_op.t32   = t32_i;
  end

  assign cmd_bad_arg = cmd_is_bad_arg(cmd_i.op, cmd_i.flow, cmd_i.npaths, FlowSpaceLog2, Paths);

  always_comb begin
    cmd_op        = '0;
    cmd_op.is_cmd = 1'b1;
    cmd_op.cmd    = cmd_i;
    cmd_op.last   = cmd_last;
    cmd_op.path   = PathWidth'(cmd_index_q);
    cmd_op.flow   = cmd_i.flow;
    cmd_op.gen    = cmd_i.gen;
    cmd_op.t32    = t32_i;
    if (cmd_bad_arg) begin
      cmd_op.early_status = CplBadArg;
    end else if (cmd_bad_profile_i) begin
      cmd_op.early_status = CplBadProfile;
    end else begin
      cmd_op.early_status = CplOk;
    end
  end

  // COMMAND AFTER EARLIER FEEDBACK
  // Beats already in ingress when a command reaches the head of the queue go first, so a
  // command never overtakes an event that transferred before its push.
  assign fb_issue = fb_valid_i && fb_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ingress_count_q <= '0;
      cmd_seen_q      <= 1'b0;
      cmd_wait_q      <= '0;
    end else begin
      ingress_count_q <= ingress_count_q + 3'(fb_beat_i) - 3'(fb_issue);
      if (cmd_ready_o) begin
        cmd_seen_q <= 1'b0;
      end else if (cmd_valid_i && !cmd_seen_q) begin
        cmd_seen_q <= 1'b1;
        cmd_wait_q <= ingress_count_q - 3'(fb_issue);
      end else if (fb_issue && cmd_wait_q != '0) begin
        cmd_wait_q <= cmd_wait_q - 3'd1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_index_q    <= '0;
      last_cmd_q     <= 1'b0;
      cmd_inflight_q <= '0;
    end else begin
      if (iss_load && pick_cmd) begin
        cmd_index_q <= cmd_last ? '0 : cmd_index_q + 4'd1;
        if (cmd_last) begin
          last_cmd_q <= 1'b1;
        end
      end else if (iss_load && pick_fb) begin
        last_cmd_q <= 1'b0;
      end
      cmd_inflight_q <= cmd_inflight_q + CmdCountWidth'(iss_load && pick_cmd && cmd_last)
          - CmdCountWidth'(cmd_push_i);
    end
  end

  // BANK OF THE SLOT
  // The bank folds every pair of slot bits, not just slot[1:0]. Acknowledgements come back in
  // grant order, which clusters on the low slot bits, and with bank = slot[1:0] they fill one
  // bank's write buffer. The row index stays slot >> 2, which is unique within each bank.
  function automatic logic [1:0] bank_fold(logic [SlotWidth-1:0] slot);
    logic [1:0] bank;
    bank = '0;
    for (int unsigned k = 0; k < SlotWidth; k += 2) begin
      bank ^= 2'(slot >> k);
    end
    return bank;
  endfunction

  always_comb begin
    if (pick_spill) begin
      pick_slot = SlotWidth'(spill_op_i.flow);
    end else if (pick_tmr) begin
      pick_slot = tmr_slot_i;
    end else if (pick_cmd) begin
      pick_slot = SlotWidth'(cmd_i.flow);
    end else begin
      pick_slot = SlotWidth'(fb_op_i.flow);
    end
  end

  assign iss_bank = bank_fold(pick_slot);

  // ISSUE REGISTER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      iss_q <= '0;
    end else begin
      if (iss_load) begin
        iss_q.valid <= pick_cmd || pick_fb || pick_tmr || pick_spill;
        iss_q.ctx   <= pick_cmd || pick_tmr || pick_spill || !fb_op_i.early_reject;
        iss_q.bank  <= iss_bank;
        if (pick_spill) begin
          iss_q.op <= spill_op_i;
        end else if (pick_tmr) begin
          iss_q.op <= tmr_op;
        end else if (pick_cmd) begin
          iss_q.op <= cmd_op;
        end else begin
          iss_q.op <= fb_op_i;
        end
      end
    end
  end

  // ASSERTIONS
  `ATR_ASSERT(NoInputDuringInit_A, !enable_i |-> !fb_ready_o && !cmd_ready_o)
  `ATR_ASSERT(BankOfSlot_A, iss_q.valid |-> iss_q.bank == bank_fold(SlotWidth'(iss_q.op.flow)))
  `ATR_ASSERT(OnePick_A, $onehot0({pick_spill, pick_tmr, pick_cmd, pick_fb}))
  `ATR_ASSERT(TimerShare_A, tmr_ready_o && fb_valid_i |-> tmr_due)
  `ATR_ASSERT(
      TimerNotStarved_A,
      enable_i && tmr_valid_i && iss_load && tmr_due && cmd_index_q == '0 && !spill_valid_i |-> tmr_ready_o)
  `ATR_ASSERT(BlockedNotStarted_A,
              cmd_block_i && cmd_index_q == '0 |-> !cmd_ready_o && !(iss_load && pick_cmd))
  `ATR_ASSERT(CmdInflightBound_A, 32'(cmd_inflight_q) + 32'(cmd_queued_i) <= CmdDepth)

endmodule
