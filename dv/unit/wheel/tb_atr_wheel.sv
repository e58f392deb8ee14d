// Wheel testbench with a reference model of the wheel contract.
module tb_atr_wheel #(
    parameter int unsigned Flows = 4096,
    parameter int unsigned FineSlots = 1024,
    parameter int unsigned CoarseSlots = 1024
);

  import atr_pkg::*;
  import atr_tb_pkg::*;

  localparam int unsigned FlowSlotWidth = $clog2(Flows);
  localparam int unsigned NodeCount = 2 * Flows;
  localparam int unsigned PeriodCycles = SlotCycles * FineSlots / 2;
  localparam int unsigned FineSpan = SlotCycles * FineSlots;
  localparam int unsigned CoarseSpan = PeriodCycles * CoarseSlots;
  localparam int unsigned LightSlack = 8;  // release window after the due under light load
  localparam int unsigned Settle = 60000;  // a stale node past its due by this much is gone

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [CycleWidth-1:0] now = '0;
  logic ins_valid = 1'b0;
  logic ins_ready;
  logic [FlowSlotWidth-1:0] ins_slot = '0;
  logic [CycleWidth-1:0] ins_due = '0;
  logic [ClassWidth-1:0] ins_class = '0;
  logic ins_resched = 1'b0;
  logic [NumClasses-1:0] ready;
  logic pop_valid = 1'b0;
  logic [ClassWidth-1:0] pop_class = '0;
  logic pop_valid_out;
  logic pop_live;
  logic [FlowSlotWidth-1:0] pop_slot;
  logic [CycleWidth-1:0] pop_due;
  logic resched_refused;
  logic init_done;

  always #5 clk = ~clk;

  atr_wheel #(
      .Flows      (Flows),
      .FineSlots  (FineSlots),
      .CoarseSlots(CoarseSlots)
  ) u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .now_i            (now),
      .ins_valid_i      (ins_valid),
      .ins_ready_o      (ins_ready),
      .ins_slot_i       (ins_slot),
      .ins_due_i        (ins_due),
      .ins_class_i      (ins_class),
      .ins_resched_i    (ins_resched),
      .ready_o          (ready),
      .pop_valid_i      (pop_valid),
      .pop_class_i      (pop_class),
      .pop_valid_o      (pop_valid_out),
      .pop_live_o       (pop_live),
      .pop_slot_o       (pop_slot),
      .pop_due_o        (pop_due),
      .resched_refused_o(resched_refused),
      .init_done_o      (init_done)
  );

  // MODEL
  typedef struct {
    int unsigned slot;
    logic [31:0] due;
    int unsigned cls;
    bit stale;
    bit light;
    logic [31:0] ins_now;
  } mnode_t;

  typedef struct {
    int unsigned slot;
    logic [31:0] due;
    int unsigned cls;
    bit resched;
    bit light;
    bit force_resched;  // reschedule even a node that may sit in its ready list
    bit slot_end;  // due is an offset from the last cycle of the slot of now at presentation
  } req_t;

  mnode_t nodes[int];
  int slot_ids[][$];
  int valid_id[];
  int next_id = 0;
  req_t req_q[$];

  bit pop_enable = 1'b1;
  int unsigned pop_rate = 100;  // percent of cycles a ready class is popped
  bit churn = 1'b0;  // re-insert a slot after its live pop
  int unsigned churn_gap_min = 8;
  int unsigned churn_gap_max = 64;
  bit churn_light = 1'b0;
  int unsigned cyc = 0;
  int unsigned rr = 0;
  bit pend_ins = 1'b0;
  bit pend_resched = 1'b0;
  bit pend_must_refuse, pend_must_accept;
  int unsigned pend_slot;
  req_t pend_req;
  int unsigned live_pops = 0, stale_pops = 0, inserts = 0, accepted = 0, refused = 0, skipped = 0;
  int unsigned late_heavy = 0;
  int max_delay = 0;
  int unsigned valid_count = 0;
  int unsigned slot_load[int unsigned];  // insertions per absolute fine slot
  bit due_window = 1'b0;  // count insertions due outside now - 8 to now + 2
  int unsigned due_far = 0;

  function automatic bit signed_ge(logic [31:0] a, logic [31:0] b);
    logic [31:0] d;
    d = a - b;
    return !d[31];
  endfunction

  function automatic int sdiff(logic [31:0] a, logic [31:0] b);
    return int'(a - b);
  endfunction

  // A stale node is surely still held while its due is further than the cascade reach and
  // short of the clamp.
  function automatic bit held_certain(int id);
    int lead;
    lead = sdiff(nodes[id].due, now);
    return lead > int'(3 * PeriodCycles) && lead < int'((CoarseSlots - 3) * PeriodCycles);
  endfunction

  function automatic void add_node(int unsigned slot, logic [31:0] due, int unsigned cls,
                                   bit light);
    mnode_t n;
    n.slot = slot;
    n.due = due;
    n.cls = cls;
    n.stale = 1'b0;
    n.light = light;
    n.ins_now = now;
    nodes[next_id] = n;
    if (slot_load.exists(due >> 3)) slot_load[due>>3]++;
    else slot_load[due>>3] = 1;
    slot_ids[slot].push_back(next_id);
    valid_id[slot] = next_id;
    valid_count++;
    next_id++;
  endfunction

  function automatic void remove_node(int id);
    int unsigned s;
    s = nodes[id].slot;
    foreach (slot_ids[s][k]) begin
      if (slot_ids[s][k] == id) begin
        slot_ids[s].delete(k);
        break;
      end
    end
    nodes.delete(id);
  endfunction

  function automatic void handle_pop(logic [31:0] pop_now);
    int unsigned s;
    int found;
    s = int'(pop_slot);
    check(signed_ge(pop_now, pop_due), $sformatf(
          "slot %0d due %0h popped early at %0h", s, pop_due, pop_now));
    if (pop_live) begin
      found = valid_id[s];
      check(found >= 0 && nodes.exists(found) && nodes[found].due == pop_due, $sformatf(
            "live pop of slot %0d due %0h matches no valid node", s, pop_due));
      if (found >= 0 && nodes.exists(found) && nodes[found].due == pop_due) begin
        logic [31:0] start;
        int delay;
        start = signed_ge(nodes[found].due, nodes[found].ins_now + 2) ? nodes[found].due :
            nodes[found].ins_now + 2;
        delay = sdiff(pop_now, start);
        if (nodes[found].light) begin
          int unsigned bound;
          // nodes that share a fine slot leave it one per clock, and the first one last
          bound = LightSlack + 2 * (slot_load[pop_due>>3] - 1);
          check(delay <= int'(bound), $sformatf(
                "slot %0d due %0h released %0d cycles late, bound %0d", s, pop_due, delay, bound));
          if (delay > max_delay) max_delay = delay;
        end else if (delay > int'(LightSlack)) begin
          late_heavy++;
        end
        remove_node(found);
        valid_id[s] = -1;
        valid_count--;
        live_pops++;
        if (churn) begin
          req_t r;
          r.slot = s;
          r.due = pop_now + 2 + $urandom_range(churn_gap_min, churn_gap_max);
          r.cls = $urandom_range(0, NumClasses - 1);
          r.resched = 1'b0;
          r.light = churn_light;
          r.force_resched = 1'b0;
          r.slot_end = 1'b0;
          req_q.push_back(r);
        end
      end
    end else begin
      found = -1;
      foreach (slot_ids[s][k]) begin
        if (nodes[slot_ids[s][k]].stale && nodes[slot_ids[s][k]].due == pop_due) begin
          found = slot_ids[s][k];
        end
      end
      check(found >= 0, $sformatf("stale pop of slot %0d due %0h matches no stale node", s, pop_due
            ));
      if (found >= 0) begin
        remove_node(found);
      end
      stale_pops++;
    end
  endfunction

  function automatic void expire_stale();
    int ids[$];
    foreach (nodes[id]) begin
      if (nodes[id].stale && sdiff(now, nodes[id].due) > int'(Settle)) begin
        ids.push_back(id);
      end
    end
    foreach (ids[k]) remove_node(ids[k]);
  endfunction

  // Verdict bounds for a reschedule by the pool rule. Stale nodes whose due has passed may
  // or may not have been freed yet, so only the held ones decide a refusal.
  function automatic void judge_resched(output bit must_refuse, output bit must_accept);
    int stale_certain, stale_all;
    stale_certain = 0;
    stale_all = 0;
    foreach (nodes[id]) begin
      if (nodes[id].stale) begin
        stale_all++;
        if (held_certain(id)) stale_certain++;
      end
    end
    must_refuse = stale_certain >= int'(Flows);
    must_accept = stale_all < int'(Flows);
  endfunction

  // CYCLE LOOP
  task automatic cycle_loop();
    forever begin
      @(posedge clk);
      #1;
      cyc++;
      now = now + 1'b1;
      #1;

      // verdict of the insertion that fired in the last cycle
      if (pend_ins) begin
        if (!pend_resched) begin
          check(!resched_refused, "first insertion refused");
        end else if (resched_refused) begin
          check(!pend_must_accept, $sformatf(
                "reschedule of slot %0d refused, expected accepted", pend_slot));
          refused++;
        end else begin
          int old;
          check(!pend_must_refuse, $sformatf(
                "reschedule of slot %0d accepted, expected refused", pend_slot));
          old = valid_id[pend_slot];
          if (old >= 0) begin
            nodes[old].stale = 1'b1;
            valid_count--;
          end
          add_node(pend_slot, pend_req.due, pend_req.cls, pend_req.light);
          accepted++;
        end
      end else begin
        check(!resched_refused, "refusal without a reschedule");
      end
      pend_ins = 1'b0;

      // An insertion settled here was accepted in the cycle the pop below was judged, so it
      // counts for that pop.
      if (pop_valid_out) begin
        handle_pop(now - 2);
      end

      if (cyc % 4096 == 0) expire_stale();

      // pop
      pop_valid = 1'b0;
      if (pop_enable && ready != '0 && $urandom_range(1, 100) <= pop_rate) begin
        for (int unsigned k = 0; k < NumClasses; k++) begin
          int unsigned c;
          c = (rr + k) % NumClasses;
          if (ready[c]) begin
            pop_valid = 1'b1;
            pop_class = ClassWidth'(c);
            rr = c + 1;
            break;
          end
        end
      end

      // insertion, held until accepted
      if (!ins_valid) begin
        while (req_q.size() > 0 && !ins_valid) begin
          req_t r;
          r = req_q.pop_front();
          if (r.resched && (valid_id[r.slot] < 0 || (!r.force_resched && !signed_ge(
                  nodes[valid_id[r.slot]].due, now + 8
              )))) begin
            skipped++;
          end else if (!r.resched && valid_id[r.slot] >= 0) begin
            skipped++;
          end else begin
            if (r.slot_end) r.due = (now | (SlotCycles - 1)) + r.due;
            ins_valid = 1'b1;
            ins_slot = FlowSlotWidth'(r.slot);
            ins_due = r.due;
            ins_class = ClassWidth'(r.cls);
            ins_resched = r.resched;
            pend_req = r;
          end
        end
      end
      if (ins_valid && ins_ready) begin
        if (due_window && (sdiff(ins_due, now) < -8 || sdiff(ins_due, now) > 2)) due_far++;
        pend_ins = 1'b1;
        pend_resched = ins_resched;
        pend_slot = int'(ins_slot);
        inserts++;
        if (ins_resched) begin
          judge_resched(pend_must_refuse, pend_must_accept);
        end else begin
          add_node(pend_slot, pend_req.due, pend_req.cls, pend_req.light);
        end
      end
    end
  endtask

  // Inputs change after the sampling edge, so the insertion handshake is closed here.
  always @(posedge clk) begin
    #0.5;
    if (ins_valid && pend_ins) ins_valid = 1'b0;
  end

  // The longest wait counted by the progress check of u_wheel_sva, in a build with it
  int unsigned progress_wait_max = 0;
`ifdef ATR_WHEEL_PROGRESS
  always @(posedge clk) begin
    for (int unsigned s = 0; s < Flows; s++) begin
      if (rst_n && 32'(u_dut.u_wheel_sva.gen_progress.wait_q[s]) > progress_wait_max) begin
        progress_wait_max <= 32'(u_dut.u_wheel_sva.gen_progress.wait_q[s]);
      end
    end
  end
`endif

  // SCENARIO HELPERS
  task automatic wait_cycles(int unsigned n);
    repeat (n) @(posedge clk);
    #3;
  endtask

  task automatic ins(int unsigned slot, logic [31:0] due, int unsigned cls, bit resched,
                     bit light = 1'b1, bit force_resched = 1'b0);
    req_t r;
    r.force_resched = force_resched;
    r.slot_end = 1'b0;
    r.slot = slot;
    r.due = due;
    r.cls = cls;
    r.resched = resched;
    r.light = light;
    req_q.push_back(r);
  endtask

  task automatic wait_sent();
    while (req_q.size() > 0 || ins_valid) wait_cycles(1);
    wait_cycles(2);
  endtask

  task automatic drain(string what, int unsigned limit);
    int unsigned start;
    start = cyc;
    while ((valid_count != 0 || req_q.size() > 0 || ins_valid || ready != '0) && cyc - start < limit) begin
      wait_cycles(1);
    end
    check(valid_count == 0 && req_q.size() == 0 && !ins_valid, $sformatf(
          "%s: %0d valid nodes not released after %0d cycles", what, valid_count, limit));
    wait_cycles(4);
  endtask

  function automatic int unsigned free_slot(int unsigned from);
    for (int unsigned k = 0; k < Flows; k++) begin
      int unsigned s;
      s = (from + k) % Flows;
      if (valid_id[s] < 0 && slot_ids[s].size() == 0) return s;
    end
    return Flows;
  endfunction

  // DIRECTED CASES
  task automatic case_horizons();
    logic [31:0] base, period, next_end, first_coarse, clamp;
    int unsigned s;
    $display("case horizons at now %0h", now);
    base = now;
    period = base & ~(PeriodCycles - 1);
    next_end = period + 2 * PeriodCycles - 1;
    first_coarse = period + 2 * PeriodCycles;
    clamp = base + CoarseSpan + 5 * PeriodCycles;
    s = 0;
    ins(s++, base - 100, 0, 0);  // past due
    ins(s++, base, 1, 0);  // due now
    ins(s++, base + 1, 2, 0);
    ins(s++, base + 3, 3, 0);  // current slot
    ins(s++, (base & ~(SlotCycles - 1)) + SlotCycles, 4, 0);  // next fine slot
    ins(s++, (base & ~(SlotCycles - 1)) + 2 * SlotCycles - 1, 5, 0);
    ins(s++, next_end, 6, 0);  // last fine slot of the next coarse period
    ins(s++, next_end - SlotCycles, 7, 0);
    ins(s++, first_coarse, 0, 0);  // first coarse slot
    ins(s++, first_coarse + PeriodCycles - 1, 1, 0);
    ins(s++, base + CoarseSpan - 3 * PeriodCycles, 2, 0);  // just inside the coarse horizon
    ins(s++, clamp, 3, 0);  // clamped and re-inserted
    ins(s++, base + FineSpan - 1, 4, 0);
    ins(s++, base + FineSpan, 5, 0);
    drain("horizons", CoarseSpan + 8 * PeriodCycles);
  endtask

  // Dues at the end of the slot of now, presented at every phase of the slot, meet the
  // claim of that slot from both sides.
  task automatic case_slot_edges();
    $display("case slot edges at now %0h", now);
    for (int unsigned k = 0; k < 3 * SlotCycles; k++) begin
      req_t r;
      while (now % SlotCycles != k % SlotCycles) wait_cycles(1);
      r.slot = k % Flows;
      r.due = (k / SlotCycles == 0) ? 32'(-1) : (k / SlotCycles == 1) ? 0 : 1;
      r.cls = k % NumClasses;
      r.resched = 1'b0;
      r.light = 1'b1;
      r.force_resched = 1'b0;
      r.slot_end = 1'b1;
      req_q.push_back(r);
      wait_sent();
      drain("slot edges", 8 * PeriodCycles);
    end
  endtask

  task automatic case_cascade_load();
    int unsigned n;
    logic [31:0] base;
    $display("case cascade under load at now %0h", now);
    base = now;
    n = (Flows > 1500) ? 1500 : Flows - 2;
    for (int unsigned k = 0; k < n; k++) begin
      logic [31:0] due;
      due = base + 2 * PeriodCycles + $urandom_range(0, 4 * PeriodCycles);
      if (k % 8 == 0) due = base + PeriodCycles + $urandom_range(0, 8 * PeriodCycles);
      ins(k, due, $urandom_range(0, 7), 0, 1'b0);
    end
    // a burst due in one coarse slot, larger than its period in the small build
    drain("cascade load", 20 * PeriodCycles + 4 * n);
  endtask

  task automatic case_resched_stale();
    logic [31:0] base;
    $display("case reschedule with stale nodes at now %0h", now);
    base = now;
    ins(1, base + 6 * PeriodCycles, 2, 0);
    ins(1, base + 3 * PeriodCycles, 2, 1);
    ins(1, base + 300, 2, 1);
    ins(2, base + 100, 3, 0);
    ins(2, base + 2 * PeriodCycles + 100, 3, 1);
    wait_sent();
    check(refused == 0, "no refusal expected in the stale case");
    // a node that goes stale in its ready list pops as not live
    pop_enable = 1'b0;
    ins(3, now + 40, 4, 0);
    wait_cycles(60);
    check(ready[4], "node waits in its ready list");
    ins(3, now + 2 * PeriodCycles, 4, 1, 1'b1, 1'b1);
    wait_sent();
    pop_enable = 1'b1;
    wait_cycles(4);
    check(stale_pops >= 1, "stale node in a ready list pops as not live");
    drain("reschedule stale", 12 * PeriodCycles);
  endtask

  // Many reschedules of one slot while its first node waits in the coarse wheel. Only the
  // last node may pop as live, whatever order the stale ones are freed in.
  task automatic case_resched_many();
    logic [31:0] base;
    int unsigned lead;
    int unsigned refused_before, accepted_before;
    $display("case many reschedules at now %0h", now);
    base = now;
    accepted_before = accepted;
    refused_before = refused;
    lead = (CoarseSlots > 16) ? 20 * PeriodCycles : (CoarseSlots - 3) * PeriodCycles - 4;
    ins(5, base + lead, 1, 0);  // held far in the coarse wheel
    ins(5, base + 16, 1, 1);
    ins(5, base + 28, 1, 1);
    ins(5, base + lead + 100, 1, 1);  // held as well
    wait_sent();
    while (sdiff(now, base) < 44) wait_cycles(1);  // the two near nodes have been freed
    for (int unsigned k = 0; k < 6; k++) begin
      ins(5, now + 200 + 8 * k, 1, 1);
      ins(5, base + lead + 200 + 8 * k, 1, 1);
    end
    wait_sent();
    check(accepted == accepted_before + 15 && refused == refused_before, $sformatf(
          "expected 15 reschedules accepted and none refused, saw %0d and %0d",
          accepted - accepted_before,
          refused - refused_before
          ));
    drain("many reschedules", 24 * PeriodCycles);
  endtask

  // A reschedule of a slot fires in the cycle of its node's pop (lag 0) or in the cycle
  // after (lag 1). The pop judges its node in the cycle after it fires, against both, and
  // must report it stale.
  task automatic case_pop_meets_resched(int unsigned lag);
    int unsigned stale_before;
    int unsigned pop_cycle;
    $display("case pop meets reschedule, lag %0d, at now %0h", lag, now);
    pop_enable = 1'b0;
    ins(6, now + 20, 5, 0);
    wait_cycles(40);
    check(ready == 8'b0010_0000, "only class 5 is ready");
    stale_before = stale_pops;
    pop_enable   = 1'b1;
    if (lag == 0) begin
      ins(6, now + 3 * PeriodCycles, 5, 1, 1'b1, 1'b1);
    end
    wait_cycles(1);
    check(pop_valid, "pop fired");
    pop_cycle = cyc;
    if (lag == 1) begin
      ins(6, now + 3 * PeriodCycles, 5, 1, 1'b1, 1'b1);
      wait_cycles(1);
    end
    check(pend_ins && pend_resched && cyc == pop_cycle + lag, $sformatf(
          "reschedule fired %0d cycles after the pop", lag));
    wait_sent();
    wait_cycles(4);
    check(stale_pops == stale_before + 1, "node popped beside its reschedule is stale");
    drain("pop meets reschedule", 8 * PeriodCycles);
  endtask

  task automatic case_pool();
    logic [31:0] base;
    int unsigned skipped_first;
    int unsigned lead;
    int unsigned refused_before;
    $display("case pool rule at now %0h", now);
    base = now;
    // the first nodes stay held, short of the cascade and of the clamp, until the end
    lead = (CoarseSlots > 16) ? 8 * PeriodCycles : (CoarseSlots - 3) * PeriodCycles - 16;
    skipped_first = skipped;
    for (int unsigned s = 0; s < Flows; s++) begin
      ins(s, base + lead + $urandom_range(0, 8), $urandom_range(0, 7), 0, 1'b0);
    end
    wait_sent();
    skipped_first  = skipped - skipped_first;  // slots still busy from earlier cases
    refused_before = refused;
    for (int unsigned s = 0; s < Flows; s++) begin
      ins(s, now + 4 * PeriodCycles + $urandom_range(0, PeriodCycles), $urandom_range(0, 7), 1,
          1'b0);
    end
    ins(0, now + 5 * PeriodCycles, 0, 1, 1'b0);
    ins(1, now + 5 * PeriodCycles, 0, 1, 1'b0);
    wait_sent();
    check(refused == refused_before + 2 + skipped_first, $sformatf(
          "pool rule refused %0d, expected %0d", refused - refused_before, 2 + skipped_first));
    drain("pool", 16 * PeriodCycles + 4 * Flows);
  endtask

  task automatic case_churn(int unsigned flows, int unsigned cycles, int unsigned gap_min,
                            int unsigned gap_max, bit light);
    $display("case churn of %0d slots at now %0h", flows, now);
    churn = 1'b1;
    churn_gap_min = gap_min;
    churn_gap_max = gap_max;
    churn_light = light;
    for (int unsigned s = 0; s < flows; s++) begin
      ins(s, now + $urandom_range(gap_min, gap_max), $urandom_range(0, 7), 0, light);
    end
    wait_cycles(cycles);
    churn = 1'b0;
    drain("churn", gap_max + 4 * flows + 16 * PeriodCycles);
  endtask

  task automatic case_full_random();
    $display("case %0d slots live at now %0h", Flows, now);
    for (int unsigned s = 0; s < Flows; s++) begin
      ins(s, now + $urandom_range(0, 6 * PeriodCycles), $urandom_range(0, 7), 0, 1'b0);
    end
    churn = 1'b1;
    churn_gap_min = 0;
    churn_gap_max = 3 * PeriodCycles;
    churn_light = 1'b0;
    wait_cycles(12 * PeriodCycles + 4 * Flows);
    churn = 1'b0;
    drain("full", 8 * PeriodCycles + 8 * Flows);
  endtask

  // PROGRESS ROUNDS
  // Each round starts from a reset and inserts at most three nodes, due from 4 cycles back to 2
  // ahead, while a ready class is popped in every cycle. These are the assumptions of the
  // wheel's progress proof, under which the bound of atr_wheel_sva holds from each reset.
  task automatic restart();
    rst_n = 1'b0;
    wait_cycles(3);
    nodes.delete();
    foreach (slot_ids[s]) slot_ids[s].delete();
    foreach (valid_id[s]) valid_id[s] = -1;
    valid_count = 0;
    slot_load.delete();
    rst_n = 1'b1;
    while (!init_done) wait_cycles(1);
  endtask

  task automatic case_progress(int unsigned rounds);
    int unsigned req_slot = 0;
    $display("case progress, %0d rounds, at now %0h", rounds, now);
    pop_rate = 100;
    due_window = 1'b1;
    for (int unsigned r = 0; r < rounds; r++) begin
      int unsigned count;
      restart();
      count = $urandom_range(1, 3);
      for (int unsigned k = 0; k < count; k++) begin
        int unsigned cls;
        cls = $urandom_range(0, NumClasses - 1);
        // a reschedule follows the insertion before it at once, while its node is still held
        if (k > 0 && $urandom_range(0, 1) == 0) begin
          ins(req_slot, now + 32'($urandom_range(0, 4)) - 32'd2, cls, 1'b1, 1'b1, 1'b1);
        end else begin
          wait_sent();
          wait_cycles($urandom_range(0, 6));
          req_slot = $urandom_range(0, Flows - 1);
          while (valid_id[req_slot] >= 0) req_slot = (req_slot + 1) % Flows;
          ins(req_slot, now + 32'($urandom_range(0, 6)) - 32'd4, cls, 1'b0);
        end
      end
      wait_sent();
      drain("progress", 200);
    end
    due_window = 1'b0;
    $display("progress: longest wait of a due node %0d cycles", progress_wait_max);
    check(due_far == 0, $sformatf("%0d insertions outside the due window of the proof", due_far));
  endtask

  task automatic case_random(int unsigned rounds);
    $display("case random, %0d rounds, at now %0h", rounds, now);
    for (int unsigned r = 0; r < rounds; r++) begin
      int unsigned burst;
      pop_rate = $urandom_range(30, 100);
      burst = $urandom_range(1, (Flows > 256) ? 256 : Flows);
      for (int unsigned k = 0; k < burst; k++) begin
        int unsigned s, kind;
        logic [31:0] due;
        s = $urandom_range(0, Flows - 1);
        kind = $urandom_range(0, 99);
        if (kind < 10) due = now - $urandom_range(0, 5000);
        else if (kind < 50) due = now + $urandom_range(0, FineSpan);
        else if (kind < 90) due = now + $urandom_range(0, 4 * FineSpan);
        else if (kind < 97) due = now + $urandom_range(0, CoarseSpan);
        else due = now + CoarseSpan + $urandom_range(0, 2 * CoarseSpan);
        if (valid_id[s] >= 0) begin
          ins(s, due, $urandom_range(0, 7), 1, 1'b0);
        end else begin
          ins(s, due, $urandom_range(0, 7), 0, 1'b0);
        end
      end
      wait_cycles($urandom_range(1, 3000));
    end
    pop_rate = 100;
    drain("random", 4 * CoarseSpan);
  endtask

  // MAIN
  initial begin
    string test;
    logic [31:0] start;
    int unsigned rounds;
    if (!$value$plusargs("test=%s", test)) test = "directed";
    if (!$value$plusargs("start=%h", start)) start = '0;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 40;
    slot_ids = new[Flows];
    valid_id = new[Flows];
    foreach (valid_id[s]) begin
      valid_id[s] = -1;
    end

    now = start - 1;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    now   = start;
    fork
      cycle_loop();
    join_none
    while (!init_done) wait_cycles(1);
    check(ins_ready === 1'b1, "insertion ready after the init sweep");
    check(ready == '0, "ready lists empty after reset");

    case (test)
      "directed": begin
        case_horizons();
        case_slot_edges();
        case_resched_stale();
        case_resched_many();
        case_pop_meets_resched(0);
        case_pop_meets_resched(1);
        case_pool();
        case_cascade_load();
        case_churn(4, 20 * PeriodCycles, 8, 3 * PeriodCycles, 1'b1);
        case_churn(Flows / 2, 8 * PeriodCycles, 0, 2 * PeriodCycles, 1'b0);
      end
      "full":   case_full_random();
      "random": case_random(rounds);
      "progress": case_progress(rounds);
      default:  check(1'b0, {"unknown test ", test});
    endcase

    check(live_pops > 0, "live pops seen");
    $display(
        "inserts %0d, reschedules accepted %0d refused %0d, skipped %0d, live pops %0d, stale pops %0d",
        inserts, accepted, refused, skipped, live_pops, stale_pops);
    $display("largest light-load delay %0d, heavy-load releases later than %0d cycles: %0d",
             max_delay, LightSlack, late_heavy);
    report();
  end

  initial begin
    int unsigned limit;
    if (!$value$plusargs("watchdog=%d", limit)) limit = 20_000_000;
    wait (cyc >= limit);
    watchdog_expired("tb_atr_wheel", limit);
  end

endmodule
