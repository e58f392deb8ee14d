// Doorbell path against a reference written from the doorbell, command and spill rules of the specification.
module tb_atr_db #(
    parameter int unsigned Flows = 64,
    parameter int unsigned FlowSpaceLog2 = 7,
    parameter int unsigned RandomCycles = 40000
);
  timeunit 1ns; timeprecision 100ps;

  import atr_pkg::*;
  import atr_sched_pkg::*;
  import atr_tb_pkg::*;

  localparam int unsigned SlotWidth = $clog2(Flows);
  localparam int unsigned FlowSpace = 1 << FlowSpaceLog2;
  localparam int unsigned Watchdog = RandomCycles * 4 + 200000;
  localparam int unsigned DoorbellWaitLimit = 12;  // handshake to count, commands saturating
  localparam int unsigned CommandWaitLimit = 24;  // handshake to output, output ready

  // DUT
  logic                         clk = 1'b0;
  logic                         rst_n = 1'b0;
  logic                         db_valid = 1'b0;
  logic                         db_ready;
  db_desc_t                     db_data = '0;
  logic                         cmd_in_valid = 1'b0;
  logic                         cmd_in_ready;
  cmd_pass_t                    cmd_in = '0;
  logic                         cmd_in_evict = 1'b0;
  logic                         cmd_out_valid;
  logic                         cmd_out_ready = 1'b0;
  cmd_pass_t                    cmd_out;
  spill_op_t                    cmd_out_spill;
  logic                         evict_valid = 1'b0;
  logic                         evict_ready;
  logic       [FlowIdWidth-1:0] evict_flow = '0;
  logic       [            2:0] evict_entry = '0;
  logic                         install_valid = 1'b0;
  logic                         install_ready;
  db_install_t                  install_data = '0;
  logic                         dc_we;
  logic       [  SlotWidth-1:0] dc_addr;
  logic       [   PosWidth-1:0] dc_wdata;
  logic       [  SlotWidth-1:0] rs_slot;
  run_state_e                   rs_state;
  logic                         atn_valid;
  logic       [  SlotWidth-1:0] atn_slot;
  logic       [NumCounters-1:0] cnt_inc;
  logic                         init_done;

  always #5 clk = ~clk;

  atr_db #(
      .Flows(Flows),
      .FlowSpaceLog2(FlowSpaceLog2)
  ) u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .s_db_tvalid_i(db_valid),
      .s_db_tready_o(db_ready),
      .s_db_tdata_i (db_data),
      .s_db_not_live_i(1'b0),
      .cmd_valid_i  (cmd_in_valid),
      .cmd_ready_o  (cmd_in_ready),
      .cmd_i        (cmd_in),
      .cmd_evict_i  (cmd_in_evict),
      .cmd_valid_o  (cmd_out_valid),
      .cmd_ready_i  (cmd_out_ready),
      .cmd_o        (cmd_out),
      .cmd_spill_o  (cmd_out_spill),
      .evict_valid_i  (evict_valid),
      .evict_ready_o  (evict_ready),
      .evict_flow_i   (evict_flow),
      .evict_entry_i  (evict_entry),
      .install_valid_i(install_valid),
      .install_ready_o(install_ready),
      .install_i      (install_data),
      .dc_we_o      (dc_we),
      .dc_addr_o    (dc_addr),
      .dc_wdata_o   (dc_wdata),
      .rs_slot_o    (rs_slot),
      .rs_state_i   (rs_state),
      .atn_valid_o  (atn_valid),
      .atn_slot_o   (atn_slot),
      .cnt_inc_o    (cnt_inc),
      .init_done_o  (init_done)
  );

  // RUN STATE TABLE
  run_state_e  run_state[Flows];
  int unsigned in_flight[Flows];  // doorbells between issue and count, per slot

  assign rs_state = run_state[rs_slot];

  // REFERENCE
  // Per flow ID, from the specification: live, generation and producer count P. A create with
  // status OK makes the flow live with P = 0, a destroy with status OK makes it not live.
  bit          ref_live [1 << FlowIdWidth];
  logic [ 7:0] ref_gen  [1 << FlowIdWidth];
  logic [31:0] ref_count[1 << FlowIdWidth];

  typedef struct {
    logic [SlotWidth-1:0] slot;
    logic [31:0]          value;
  } dc_write_t;

  typedef struct packed {
    cmd_pass_t cmd;
    spill_op_t spill;
  } pass_t;

  int unsigned expect_cnt[$];
  dc_write_t expect_dc[$];
  logic [SlotWidth-1:0] expect_atn[$];
  pass_t expect_cmd[$];
  pass_t out_log[$];  // ops as they left, for the directed order checks
  int unsigned count_slots[$];  // slot of each doorbell waiting for its count

  db_desc_t db_sent[$];  // handshaken, not yet issued
  int unsigned db_sent_installs[$];  // installs handshaken before each doorbell
  cmd_pass_t cmd_sent[$];
  bit cmd_sent_place[$];  // the entry is an evict's place
  logic [FlowIdWidth-1:0] place_queue[$];  // evicts taken, places still to be offered
  longint unsigned place_due[$];
  int unsigned place_delay_max = 24;
  int unsigned place_checks = 0;
  int unsigned db_past_evict = 0;  // doorbells taken after an evict and issued ahead of it
  logic [FlowIdWidth+2:0] evict_sent[$];  // flow and entry
  db_install_t install_sent[$];
  int unsigned installs_taken = 0;
  int unsigned installs_issued = 0;
  int unsigned evict_count = 0;
  int unsigned db_taken_total = 0;
  int unsigned db_issued_total = 0;
  int unsigned evict_after[$];  // doorbells taken up to each evict's handshake
  int unsigned evict_order_checks = 0;
  int unsigned held_applied = 0;
  longint unsigned db_sent_cycle[$];
  longint unsigned cmd_sent_cycle[$];
  int unsigned cmd_after[$];  // doorbells taken up to each command's handshake
  int unsigned cmd_order_checks = 0;
  int unsigned cmd_behind_db = 0;  // commands taken with an earlier doorbell still to issue
  longint unsigned cycle = 0;
  int unsigned db_wait_max = 0;
  int unsigned cmd_wait_max = 0;
  int unsigned tally[NumCounters];
  int unsigned atn_count = 0;
  int unsigned cmd_count = 0;
  int unsigned create_count = 0;

  function automatic int unsigned slot_of(logic [15:0] flow);
    return int'(flow) % Flows;
  endfunction

  function automatic void ref_doorbell(db_desc_t db);
    int unsigned slot = slot_of(db.flow);
    logic [31:0] step_count;
    count_slots.push_back(slot);
    in_flight[slot]++;
    if (int'(db.flow) >= FlowSpace) begin
      expect_cnt.push_back(CntDoorbellRange);
    end else if (!ref_live[db.flow] || ref_gen[db.flow] != db.gen) begin
      expect_cnt.push_back(CntDoorbellGen);
    end else begin
      step_count = db.count - ref_count[db.flow];
      if ($signed(step_count) <= 0) begin
        expect_cnt.push_back(CntDoorbellStale);
      end else begin
        expect_cnt.push_back(CntDoorbells);
        ref_count[db.flow] = db.count;
        expect_dc.push_back('{SlotWidth'(slot), db.count});
        if (run_state[slot] == RunIdle || run_state[slot] == RunPipeline) begin
          expect_atn.push_back(SlotWidth'(slot));
        end
      end
    end
  endfunction

  function automatic void ref_command(cmd_pass_t c);
    logic [15:0] flow = c.cmd.flow;
    if (c.status == CplOk && int'(flow) < FlowSpace) begin
      if (c.cmd.op == CmdCreate) begin
        ref_live[flow]  = 1'b1;
        ref_gen[flow]   = c.cmd.gen;
        ref_count[flow] = '0;
        expect_dc.push_back('{SlotWidth'(slot_of(flow)), 32'd0});
        create_count++;
      end else if (c.cmd.op == CmdDestroy) begin
        ref_live[flow] = 1'b0;
      end
    end
    expect_cmd.push_back('{cmd: c, spill: '0});
  endfunction

  // An evict returns both entries of the slot's occupant and leaves no live flow for doorbells.
  function automatic void ref_evict(logic [FlowIdWidth+2:0] sent);
    logic [15:0] flow = sent[FlowIdWidth+2:3];
    pass_t out = '0;
    out.cmd.cmd.flow = flow;
    out.spill.kind = LaneEvict;
    out.spill.entry = sent[2:0];
    out.spill.gen = ref_gen[flow];
    out.spill.count = ref_count[flow];
    expect_cmd.push_back(out);
    ref_live[flow] = 1'b0;
    evict_count++;
    off_chip.push_back('{flow: flow, gen: ref_gen[flow], count: ref_count[flow], default: '0});
  endfunction

  // An install writes both entries from the record, then applies the held count as a doorbell.
  function automatic void ref_install(db_install_t in);
    int unsigned slot = slot_of(in.flow);
    pass_t out = '0;
    ref_live[in.flow]  = 1'b1;
    ref_gen[in.flow]   = in.gen;
    ref_count[in.flow] = in.count;
    if (in.held_valid) begin
      count_slots.push_back(slot);
      in_flight[slot]++;
      if (in.held_gen != in.gen) begin
        expect_cnt.push_back(CntDoorbellGen);
      end else if ($signed(in.held_count - in.count) <= 0) begin
        expect_cnt.push_back(CntDoorbellStale);
      end else begin
        expect_cnt.push_back(CntDoorbells);
        ref_count[in.flow] = in.held_count;
        held_applied++;
      end
    end
    expect_dc.push_back('{SlotWidth'(slot), ref_count[in.flow]});
    out.cmd.cmd.flow = in.flow;
    out.spill.kind = LaneInstall;
    expect_cmd.push_back(out);
  endfunction

  function automatic void ref_reset();
    for (int f = 0; f < (1 << FlowIdWidth); f++) begin
      ref_live[f]  = 1'b0;
      ref_gen[f]   = '0;
      ref_count[f] = '0;
    end
    for (int s = 0; s < Flows; s++) in_flight[s] = 0;
    expect_cnt.delete();
    expect_dc.delete();
    expect_atn.delete();
    expect_cmd.delete();
    count_slots.delete();
    db_sent.delete();
    db_sent_installs.delete();
    cmd_sent.delete();
    cmd_sent_place.delete();
    place_queue.delete();
    place_due.delete();
    evict_sent.delete();
    evict_after.delete();
    db_taken_total = 0;
    db_issued_total = 0;
    install_sent.delete();
    installs_taken = 0;
    installs_issued = 0;
    db_sent_cycle.delete();
    cmd_sent_cycle.delete();
    cmd_after.delete();
  endfunction

  // STIMULUS
  // The generator keeps its own view of which IDs hold a live flow, so that command statuses
  // look like the event lane's verdicts. Only one ID per slot is live at a time.
  bit               gen_live  [1 << FlowIdWidth];
  logic      [ 7:0] gen_gen   [1 << FlowIdWidth];
  logic      [31:0] gen_count [1 << FlowIdWidth];
  int               slot_owner[           Flows];  // live ID in the slot, -1 if none
  logic      [15:0] hot       [               $];

  db_desc_t         db_queue  [               $];
  cmd_pass_t        cmd_queue [               $];
  logic [FlowIdWidth+2:0] evict_queue[$];
  db_install_t      install_queue[$];
  db_install_t      off_chip[$];  // evicted flows, as their record holds them

  function automatic void gen_reset();
    for (int f = 0; f < (1 << FlowIdWidth); f++) begin
      gen_live[f]  = 1'b0;
      gen_count[f] = '0;
    end
    for (int s = 0; s < Flows; s++) slot_owner[s] = -1;
    db_queue.delete();
    cmd_queue.delete();
    evict_queue.delete();
    install_queue.delete();
    off_chip.delete();
  endfunction

  // The generator evicts only a live flow and installs only into a free slot, as the spill
  // unit does, and only once every command before it has issued. A held count is ahead,
  // behind or of another generation at random. An evicted record is the one the reference
  // found at the evict's issue.
  function automatic void random_spill_op();
    if (off_chip.size() > 0 && $urandom_range(0, 1) == 0) begin
      int unsigned pick = $urandom_range(0, off_chip.size() - 1);
      db_install_t in = off_chip[pick];
      int unsigned slot = slot_of(in.flow);
      int unsigned r = $urandom_range(0, 3);
      if (slot_owner[slot] >= 0) return;
      off_chip.delete(pick);
      in.held_valid = r != 0;
      in.held_gen = (r == 3) ? in.gen + 8'd1 : in.gen;
      in.held_count = (r == 2) ? in.count - 32'($urandom_range(0, 500)) :
          in.count + 32'($urandom_range(1, 500));
      gen_live[in.flow] = 1'b1;
      gen_gen[in.flow] = in.gen;
      if (in.held_valid && in.held_gen == in.gen && $signed(in.held_count - in.count) > 0) begin
        gen_count[in.flow] = in.held_count;
      end else begin
        gen_count[in.flow] = in.count;
      end
      slot_owner[slot] = int'(in.flow);
      install_queue.push_back(in);
    end else begin
      int unsigned slot = $urandom_range(0, Flows - 1);
      db_install_t record = '0;
      if (slot_owner[slot] < 0) return;
      record.flow = 16'(slot_owner[slot]);
      record.gen = gen_gen[record.flow];
      record.count = gen_count[record.flow];
      gen_live[record.flow] = 1'b0;
      slot_owner[slot] = -1;
      evict_queue.push_back({record.flow, 3'($urandom)});
    end
  endfunction

  function automatic logic [15:0] pick_flow();
    int unsigned r = $urandom_range(0, 99);
    if (r < 80 && hot.size() > 0) return hot[$urandom_range(0, hot.size()-1)];
    if (r < 95) return 16'($urandom_range(0, FlowSpace - 1));
    return 16'($urandom_range(FlowSpace, 65535));
  endfunction

  function automatic cmd_pass_t make_command(cmd_op_e op, logic [15:0] flow, logic [7:0] gen,
                                             cpl_status_e status);
    cmd_pass_t c;
    c.cmd = '0;
    c.cmd.op = op;
    c.cmd.flow = flow;
    c.cmd.gen = gen;
    c.cmd.profile = 4'($urandom);
    c.cmd.class_id = 3'($urandom);
    c.cmd.npaths = 4'd1;
    c.cmd.tag = 8'($urandom);
    c.cmd.entropy = 16'($urandom);
    c.status = status;
    return c;
  endfunction

  function automatic cmd_pass_t random_command();
    logic [15:0] flow = pick_flow();
    int unsigned slot = slot_of(flow);
    cmd_op_e op = cmd_op_e'($urandom_range(1, 3));
    logic [7:0] gen = gen_live[flow] ? gen_gen[flow] : 8'($urandom);
    cpl_status_e status;
    if (int'(flow) >= FlowSpace) begin
      return make_command(op, flow, gen, CplBadArg);
    end
    if ($urandom_range(0, 9) == 0) begin
      status = cpl_status_e'($urandom_range(3, 4));
      return make_command(op, flow, gen, status);
    end
    case (op)
      CmdCreate: begin
        if (slot_owner[slot] >= 0) return make_command(op, flow, gen, CplExists);
        gen = 8'($urandom);
        gen_live[flow] = 1'b1;
        gen_gen[flow] = gen;
        gen_count[flow] = '0;
        slot_owner[slot] = int'(flow);
        return make_command(op, flow, gen, CplOk);
      end
      CmdDestroy: begin
        if (!gen_live[flow] || $urandom_range(0, 3) == 0) begin
          return make_command(op, flow, gen + 8'd1, CplNoFlow);
        end
        gen_live[flow]   = 1'b0;
        slot_owner[slot] = -1;
        return make_command(op, flow, gen, CplOk);
      end
      default: begin
        return make_command(op, flow, gen, gen_live[flow] ? CplOk : CplNoFlow);
      end
    endcase
  endfunction

  // Doorbells mostly go to live flows, or almost all of them would fail the generation check.
  function automatic logic [15:0] pick_doorbell_flow();
    logic [15:0] flow = pick_flow();
    for (int i = 0; i < 6 && !gen_live[flow] && $urandom_range(0, 3) != 0; i++) flow = pick_flow();
    return flow;
  endfunction

  function automatic db_desc_t random_doorbell(logic [15:0] flow);
    db_desc_t db;
    int unsigned r = $urandom_range(0, 99);
    db.reserved = 8'($urandom);
    db.flow = flow;
    db.gen = (gen_live[flow] && $urandom_range(0, 9) != 0) ? gen_gen[flow] : 8'($urandom);
    if (r < 55) begin
      db.count = gen_count[flow] + 32'($urandom_range(1, 9000));  // ahead
    end else if (r < 67) begin
      db.count = gen_count[flow];  // duplicate
    end else if (r < 82) begin
      db.count = gen_count[flow] - 32'($urandom_range(1, 9000));  // late
    end else if (r < 87) begin
      db.count = gen_count[flow] + 32'h7FFF_FFFF;  // largest step still ahead
    end else if (r < 92) begin
      db.count = gen_count[flow] + 32'h8000_0000;  // half the space is behind
    end else begin
      db.count = $urandom;
    end
    if (!($signed(db.count - gen_count[flow]) <= 0)) gen_count[flow] = db.count;
    return db;
  endfunction

  // Doorbells to one flow in a row, or to two or three flows in turn, so that each forwarding
  // distance is covered.
  function automatic void add_burst();
    int unsigned kind = $urandom_range(0, 3);
    int unsigned length = $urandom_range(2, 10);
    logic [15:0] flows[3];
    for (int i = 0; i < 3; i++) flows[i] = pick_doorbell_flow();
    if ($urandom_range(0, 1) == 0) begin
      // same slot, other ID: aliasing must fail the generation check
      flows[1] = 16'((int'(flows[0]) + Flows) % FlowSpace);
    end
    for (int i = 0; i < length; i++) begin
      db_queue.push_back(random_doorbell(flows[(kind==0)?0 : i%kind]));
    end
  endfunction

  // CYCLE LOOP
  int unsigned db_rate = 100;
  int unsigned cmd_rate = 10;
  int unsigned out_rate = 100;
  bit          change_run_state = 1'b1;
  bit          db_taken = 1'b0;
  bit          cmd_taken = 1'b0;
  bit          evict_taken = 1'b0;
  bit          install_taken = 1'b0;
  int unsigned spill_rate = 0;
  bit          spill_wanted = 1'b0;

  task automatic monitor();
    // reference follows the issue order, which the specification leaves free between streams
    if (rst_n && u_dut.issue_db) begin
      if (db_sent.size() == 0) begin
        check(0, "doorbell issued that was never sent");
      end else begin
        longint unsigned sent_at = db_sent_cycle.pop_front();
        check(installs_issued >= db_sent_installs.pop_front(),
              "an install takes effect before every doorbell accepted after it");
        ref_doorbell(db_sent.pop_front());
        db_issued_total++;
        if (cycle - sent_at > db_wait_max) db_wait_max = int'(cycle - sent_at);
      end
    end
    if (rst_n && u_dut.issue_evict) begin
      if (evict_sent.size() == 0) begin
        check(0, "evict issued that was never sent");
      end else begin
        int unsigned ahead = evict_after.pop_front();
        logic [FlowIdWidth+2:0] sent = evict_sent[0];
        check(db_issued_total >= ahead, $sformatf(
              "evict issued after %0d doorbells, %0d reached the path with it or before it",
              db_issued_total, ahead));
        db_past_evict += db_issued_total - ahead;
        evict_order_checks++;
        // every command that reached the input ahead of the evict's place has issued
        if (cmd_sent.size() == 0 || !cmd_sent_place[0]) begin
          check(0, $sformatf("evict of flow %0d issued ahead of its place among the commands",
                             sent[FlowIdWidth+2:3]));
        end else begin
          check(cmd_sent[0].cmd.flow == sent[FlowIdWidth+2:3], $sformatf(
                "evict of flow %0d issued at the place of flow %0d", sent[FlowIdWidth+2:3],
                cmd_sent[0].cmd.flow));
          void'(cmd_sent.pop_front());
          void'(cmd_sent_place.pop_front());
          void'(cmd_sent_cycle.pop_front());
          void'(cmd_after.pop_front());
          place_checks++;
        end
        ref_evict(evict_sent.pop_front());
      end
    end
    if (rst_n && u_dut.issue_install) begin
      if (install_sent.size() == 0) begin
        check(0, "install issued that was never sent");
      end else begin
        ref_install(install_sent.pop_front());
        installs_issued++;
      end
    end
    if (rst_n && u_dut.issue_cmd) begin
      if (cmd_sent.size() == 0) begin
        check(0, "command issued that was never sent");
      end else if (cmd_sent_place[0]) begin
        check(0, $sformatf("command of flow %0d issued past the place of an evict of flow %0d",
                           u_dut.cmd_head.cmd.flow, cmd_sent[0].cmd.flow));
      end else begin
        int unsigned ahead = cmd_after.pop_front();
        // "Ordering where requests meet": a doorbell taken before the command must not be
        // passed by it.
        check(db_issued_total >= ahead, $sformatf(
              "command issued after %0d doorbells, %0d reached the path before it",
              db_issued_total, ahead));
        cmd_order_checks++;
        void'(cmd_sent_cycle.pop_front());
        void'(cmd_sent_place.pop_front());
        ref_command(cmd_sent.pop_front());
      end
    end

    // handshakes
    db_taken  = rst_n && db_valid && db_ready;
    cmd_taken = rst_n && cmd_in_valid && cmd_in_ready;
    evict_taken = rst_n && evict_valid && evict_ready;
    install_taken = rst_n && install_valid && install_ready;
    if (evict_taken) begin
      evict_sent.push_back({evict_flow, evict_entry});
      place_queue.push_back(evict_flow);
      place_due.push_back(cycle + longint'($urandom_range(0, place_delay_max)));
    end
    if (install_taken) begin
      install_sent.push_back(install_data);
      installs_taken++;
    end
    if (db_taken) begin
      db_sent.push_back(db_data);
      db_sent_installs.push_back(installs_taken);
      db_sent_cycle.push_back(cycle);
      db_taken_total++;
    end
    if (evict_taken) evict_after.push_back(db_taken_total);
    if (cmd_taken) begin
      cmd_sent.push_back(cmd_in);
      cmd_sent_place.push_back(cmd_in_evict);
      cmd_sent_cycle.push_back(cycle);
      cmd_after.push_back(db_taken_total);
      if (db_taken_total > db_issued_total) cmd_behind_db++;
    end

    // outputs
    if (!rst_n) return;
    check(
        init_done || (!db_ready && !cmd_in_ready && !cmd_out_valid && !atn_valid && cnt_inc == '0),
        "no transfer before init_done");
    if (cnt_inc != '0) begin
      check($onehot(cnt_inc), $sformatf("one counter per cycle, %h", cnt_inc));
      for (int i = 0; i < NumCounters; i++) begin
        if (cnt_inc[i]) begin
          tally[i]++;
          if (expect_cnt.size() == 0) begin
            check(0, $sformatf("unexpected count %0d", i));
          end else begin
            int unsigned expected = expect_cnt.pop_front();
            int unsigned slot = count_slots.pop_front();
            check(i == expected, $sformatf("counter %0d, expected %0d", i, expected));
            in_flight[slot]--;
          end
        end
      end
    end
    if (dc_we && init_done) begin
      if (expect_dc.size() == 0) begin
        check(0, $sformatf("unexpected DOORBELL_COUNT write %0d = %h", dc_addr, dc_wdata));
      end else begin
        dc_write_t w = expect_dc.pop_front();
        check(dc_addr == w.slot && dc_wdata == w.value, $sformatf(
              "DOORBELL_COUNT write %0d = %h, expected %0d = %h", dc_addr, dc_wdata, w.slot, w.value
              ));
      end
    end
    if (atn_valid) begin
      atn_count++;
      check(dc_we && dc_addr == atn_slot, "attention in the cycle of the DOORBELL_COUNT write");
      if (expect_atn.size() == 0) begin
        check(0, $sformatf("unexpected attention for slot %0d", atn_slot));
      end else begin
        logic [SlotWidth-1:0] slot = expect_atn.pop_front();
        check(atn_slot == slot, $sformatf("attention slot %0d, expected %0d", atn_slot, slot));
      end
    end
    if (cmd_out_valid && cmd_out_ready) begin
      cmd_count++;
      out_log.push_back('{cmd: cmd_out, spill: cmd_out_spill});
      if (expect_cmd.size() == 0) begin
        check(0, "unexpected command out");
      end else begin
        pass_t expected = expect_cmd.pop_front();
        check(cmd_out == expected.cmd && cmd_out_spill == expected.spill, $sformatf(
              "op passes in order, %0d %h %h, expected %0d %h %h", cmd_out_spill.kind,
              cmd_out_spill.gen, cmd_out_spill.count, expected.spill.kind, expected.spill.gen,
              expected.spill.count));
      end
    end
  endtask

  // The spill unit orders its own ops against commands of the same slot, so the generator
  // offers no command while a spill op is on its way.
  function automatic bit spill_pending();
    return evict_queue.size() > 0 || install_queue.size() > 0 || evict_valid || install_valid ||
        evict_sent.size() > 0 || install_sent.size() > 0;
  endfunction

  task automatic drive();
    // run state changes only where no doorbell is between issue and count
    if (change_run_state && $urandom_range(0, 3) == 0) begin
      int unsigned slot = $urandom_range(0, Flows - 1);
      if (in_flight[slot] == 0) run_state[slot] = run_state_e'($urandom_range(0, 3));
    end

    if (db_taken) db_valid = 1'b0;
    if (!db_valid && db_queue.size() > 0 && $urandom_range(1, 100) <= db_rate) begin
      db_valid = 1'b1;
      db_data  = db_queue.pop_front();
    end
    // The event lane sends an evict's place after its last micro-op, behind the commands it
    // published earlier.
    if (cmd_taken) begin
      cmd_in_valid = 1'b0;
      cmd_in_evict = 1'b0;
    end
    if (!cmd_in_valid && place_queue.size() > 0 && cycle >= place_due[0]) begin
      cmd_in_valid = 1'b1;
      cmd_in_evict = 1'b1;
      cmd_in = '0;
      cmd_in.cmd.flow = place_queue.pop_front();
      void'(place_due.pop_front());
    end else if (!cmd_in_valid && cmd_queue.size() > 0 && !spill_pending() &&
                 $urandom_range(1, 100) <= cmd_rate) begin
      cmd_in_valid = 1'b1;
      cmd_in = cmd_queue.pop_front();
    end
    if (evict_taken) evict_valid = 1'b0;
    if (!evict_valid && evict_queue.size() > 0 && $urandom_range(1, 100) <= 50) begin
      evict_valid = 1'b1;
      {evict_flow, evict_entry} = evict_queue.pop_front();
    end
    if (install_taken) install_valid = 1'b0;
    if (!install_valid && install_queue.size() > 0 && $urandom_range(1, 100) <= 50) begin
      install_valid = 1'b1;
      install_data  = install_queue.pop_front();
    end
    cmd_out_ready = ($urandom_range(1, 100) <= out_rate);
  endtask

  // Handshakes are sampled at the falling edge and drives change 1 ns after the rising edge.
  task automatic run(int unsigned cycles);
    repeat (cycles) begin
      @(negedge clk);
      monitor();
      @(posedge clk);
      #1;
      cycle++;
      drive();
    end
  endtask

  task automatic wait_init();
    int unsigned sweep_writes = 0;
    bit seen[Flows];
    int unsigned waited = 0;
    for (int s = 0; s < Flows; s++) seen[s] = 1'b0;
    while (!init_done) begin
      @(negedge clk);
      check(!db_ready && !cmd_in_ready, "ready low during the sweep");
      if (dc_we) begin
        sweep_writes++;
        check(dc_wdata == 0 && !seen[dc_addr], $sformatf("sweep write %0d = %h", dc_addr, dc_wdata
              ));
        seen[dc_addr] = 1'b1;
      end
      @(posedge clk);
      #1;
      if (++waited > 2 * Flows + 64) begin
        check(0, "sweep too long");
        break;
      end
    end
    check(sweep_writes == Flows, $sformatf("%0d sweep writes", sweep_writes));
    for (int s = 0; s < Flows; s++) check(seen[s], "every slot swept");
  endtask

  task automatic drain();
    int unsigned waited = 0;
    while (db_queue.size() > 0 || cmd_queue.size() > 0 || db_valid || cmd_in_valid ||
           evict_queue.size() > 0 || install_queue.size() > 0 || evict_valid || install_valid ||
           evict_sent.size() > 0 || install_sent.size() > 0 || place_queue.size() > 0 ||
           db_sent.size() > 0 || cmd_sent.size() > 0 || expect_cnt.size() > 0 ||
           expect_cmd.size() > 0) begin
      run(1);
      if (++waited > 20000) begin
        check(0, "drain timeout");
        break;
      end
    end
    run(8);
    check(
        expect_cnt.size() == 0 && expect_dc.size() == 0 && expect_atn.size() == 0 &&
          expect_cmd.size() == 0,
        "every expected output seen");
  endtask

  task automatic do_reset(int unsigned cycles);
    rst_n = 1'b0;
    db_valid = 1'b0;
    cmd_in_valid = 1'b0;
    cmd_in_evict = 1'b0;
    evict_valid = 1'b0;
    install_valid = 1'b0;
    db_taken = 1'b0;
    cmd_taken = 1'b0;
    evict_taken = 1'b0;
    install_taken = 1'b0;
    ref_reset();
    gen_reset();
    repeat (cycles) begin
      @(negedge clk);
      check(!db_ready && !cmd_in_ready && !evict_ready && !install_ready && !cmd_out_valid &&
              !atn_valid && !init_done,
            "outputs low in reset");
      @(posedge clk);
      #1;
    end
    rst_n = 1'b1;
    wait_init();
  endtask

  // DIRECTED
  task automatic push_db(logic [15:0] flow, logic [7:0] gen, logic [31:0] count);
    db_desc_t db;
    db.reserved = 8'hA5;
    db.flow = flow;
    db.gen = gen;
    db.count = count;
    db_queue.push_back(db);
  endtask

  task automatic test_directed();
    int unsigned base[NumCounters];
    logic [15:0] a = 16'd5;
    logic [15:0] b = 16'(5 + Flows);  // same slot as a, or out of range when no ID aliases
    int unsigned aliased = (FlowSpace > Flows) ? 1 : 0;
    for (int i = 0; i < NumCounters; i++) base[i] = tally[i];
    for (int s = 0; s < Flows; s++) run_state[s] = RunIdle;
    change_run_state = 1'b0;
    db_rate = 100;
    cmd_rate = 100;
    out_rate = 100;

    push_db(a, 8'd3, 32'd100);  // not live: generation
    drain();
    cmd_queue.push_back(make_command(CmdCreate, a, 8'd3, CplOk));
    drain();
    push_db(a, 8'd3, 32'd100);  // accepted
    push_db(a, 8'd3, 32'd100);  // duplicate
    push_db(a, 8'd3, 32'd50);  // late
    push_db(a, 8'd4, 32'd200);  // wrong generation
    push_db(b, 8'd3, 32'd300);  // other ID in the same slot
    push_db(16'(FlowSpace), 8'd3, 32'd300);  // out of range
    push_db(a, 8'd3, 32'd100 + 32'h8000_0000);  // half the space away counts as behind
    push_db(a, 8'd3, 32'd100 + 32'h7FFF_FFFF);  // accepted
    push_db(a, 8'd3, 32'd101);  // now behind
    drain();
    check(tally[CntDoorbells] - base[CntDoorbells] == 2, "directed accepts");
    check(tally[CntDoorbellStale] - base[CntDoorbellStale] == 4, "directed stale");
    check(tally[CntDoorbellGen] - base[CntDoorbellGen] == 2 + aliased, "directed generation");
    check(tally[CntDoorbellRange] - base[CntDoorbellRange] == 2 - aliased, "directed range");

    // destroy, then a doorbell of the old generation; a new create starts at count 0
    cmd_queue.push_back(make_command(CmdDestroy, a, 8'd3, CplOk));
    drain();
    push_db(a, 8'd3, 32'h9000_0000);
    drain();
    cmd_queue.push_back(make_command(CmdCreate, a, 8'd9, CplOk));
    drain();
    push_db(a, 8'd9, 32'd1);
    drain();
    check(tally[CntDoorbells] - base[CntDoorbells] == 3, "count restarts at create");
    check(tally[CntDoorbellGen] - base[CntDoorbellGen] == 3 + aliased, "destroyed flow rejected");

    // failed commands change nothing
    cmd_queue.push_back(make_command(CmdDestroy, a, 8'd9, CplNoFlow));
    cmd_queue.push_back(make_command(CmdCreate, a, 8'd7, CplExists));
    cmd_queue.push_back(make_command(CmdModify, a, 8'd9, CplBadProfile));
    push_db(a, 8'd9, 32'd2);
    drain();
    check(tally[CntDoorbells] - base[CntDoorbells] == 4, "failed commands leave the flow");

    // a command and a doorbell pushed together to the same flow
    cmd_queue.push_back(make_command(CmdDestroy, a, 8'd9, CplOk));
    push_db(a, 8'd9, 32'd3);
    drain();

    // attention only for an idle or in-pipeline flow
    cmd_queue.push_back(make_command(CmdCreate, a, 8'd1, CplOk));
    drain();
    for (int st = 0; st < 4; st++) begin
      int unsigned before_atn = atn_count;
      run_state[slot_of(a)] = run_state_e'(st);
      push_db(a, 8'd1, 32'(1000 * (st + 1)));
      drain();
      check((atn_count - before_atn) == ((st == RunIdle || st == RunPipeline) ? 1 : 0), $sformatf(
            "attention in run state %0d", st));
    end
    change_run_state = 1'b1;
  endtask

  // RANDOM
  task automatic test_random(int unsigned cycles, int unsigned resets);
    int unsigned reset_at[$];
    for (int i = 0; i < resets; i++) reset_at.push_back($urandom_range(cycles / 4, cycles - 100));
    reset_at.sort();
    for (int unsigned c = 0; c < cycles; c++) begin
      if (c % 2000 == 0) begin
        db_rate  = $urandom_range(30, 100);
        cmd_rate = $urandom_range(0, 3) == 0 ? 100 : $urandom_range(2, 30);
        out_rate = $urandom_range(0, 3) == 0 ? 100 : $urandom_range(20, 100);
      end
      while (db_queue.size() < 16) begin
        if ($urandom_range(0, 2) == 0) add_burst();
        else db_queue.push_back(random_doorbell(pick_doorbell_flow()));
      end
      if (!spill_wanted && $urandom_range(1, 100) <= spill_rate) spill_wanted = 1'b1;
      if (spill_wanted && cmd_queue.size() == 0 && !cmd_in_valid && cmd_sent.size() == 0 &&
          !spill_pending()) begin
        random_spill_op();
        spill_wanted = 1'b0;
      end
      while (!spill_wanted && cmd_queue.size() < 4) cmd_queue.push_back(random_command());
      if (hot.size() < 12 || $urandom_range(0, 200) == 0) begin
        if (hot.size() >= 12) void'(hot.pop_front());
        hot.push_back(16'($urandom_range(0, FlowSpace - 1)));
      end
      if (reset_at.size() > 0 && c == reset_at[0]) begin
        void'(reset_at.pop_front());
        do_reset($urandom_range(1, 4));
      end
      run(1);
    end
    // The generator has already taken the queued commands into its state, so they are
    // drained rather than dropped.
    db_queue.delete();
    drain();
  endtask

  // SPILL OPS
  task automatic push_install(logic [15:0] flow, logic [7:0] gen, logic [31:0] count,
                              bit held_valid, logic [7:0] held_gen, logic [31:0] held_count);
    db_install_t in;
    in.flow = flow;
    in.gen = gen;
    in.count = count;
    in.held_valid = held_valid;
    in.held_gen = held_gen;
    in.held_count = held_count;
    install_queue.push_back(in);
  endtask

  task automatic test_spill_directed();
    int unsigned base[NumCounters];
    int unsigned before_evicts = evict_count;
    logic [15:0] a = 16'd9;
    logic [15:0] c = 16'(9 + Flows);  // same slot as a, or out of range when no ID aliases
    bit aliased = FlowSpace > Flows;
    for (int i = 0; i < NumCounters; i++) base[i] = tally[i];
    for (int s = 0; s < Flows; s++) run_state[s] = RunIdle;
    change_run_state = 1'b0;
    db_rate = 100;
    cmd_rate = 100;
    out_rate = 100;

    // the evict returns the entries left by every doorbell before it
    cmd_queue.push_back(make_command(CmdCreate, a, 8'd21, CplOk));
    drain();
    push_db(a, 8'd21, 32'd700);
    push_db(a, 8'd21, 32'd900);
    drain();
    evict_queue.push_back({a, 3'd5});
    drain();
    push_db(a, 8'd21, 32'd1000);  // after the evict: no live flow
    drain();
    check(tally[CntDoorbells] - base[CntDoorbells] == 2, "doorbells before the evict");
    check(tally[CntDoorbellGen] - base[CntDoorbellGen] == 1, "doorbell after the evict");

    // install with a held count ahead: the held count is applied
    push_install(a, 8'd21, 32'd900, 1'b1, 8'd21, 32'd1200);
    drain();
    check(tally[CntDoorbells] - base[CntDoorbells] == 3, "held count applied");
    push_db(a, 8'd21, 32'd1100);  // behind the held count
    push_db(a, 8'd21, 32'd1300);
    drain();
    check(tally[CntDoorbellStale] - base[CntDoorbellStale] == 1, "held count kept");

    // held count behind the record, and held count of another generation
    evict_queue.push_back({a, 3'd1});
    drain();
    push_install(a, 8'd21, 32'd1300, 1'b1, 8'd21, 32'd1250);
    drain();
    evict_queue.push_back({a, 3'd2});
    drain();
    push_install(a, 8'd21, 32'd1300, 1'b1, 8'd22, 32'd5000);
    drain();
    evict_queue.push_back({a, 3'd3});
    drain();
    push_install(a, 8'd21, 32'd1300, 1'b0, 8'd0, 32'd0);
    drain();
    check(tally[CntDoorbellStale] - base[CntDoorbellStale] == 2, "held count behind");
    check(tally[CntDoorbellGen] - base[CntDoorbellGen] == 2, "held count of another generation");

    // another ID installed into the slot after the evict takes its own entries
    if (aliased) begin
      evict_queue.push_back({a, 3'd4});
      drain();
      push_install(c, 8'd40, 32'd77, 1'b0, 8'd0, 32'd0);
      drain();
      push_db(a, 8'd21, 32'd2000);  // the evicted ID fails the check
      push_db(c, 8'd40, 32'd78);
      drain();
      check(tally[CntDoorbellGen] - base[CntDoorbellGen] == 3, "evicted ID rejected");
      evict_queue.push_back({c, 3'd6});
      drain();
      push_install(a, 8'd21, 32'd1300, 1'b0, 8'd0, 32'd0);
      drain();
    end

    // an install offered with a doorbell in the same cycle goes first
    evict_queue.push_back({a, 3'd0});
    drain();
    install_valid = 1'b1;
    install_data = '{flow: a, gen: 8'd21, count: 32'd1300, held_valid: 1'b0, held_gen: 8'd0,
                     held_count: 32'd0};
    db_valid = 1'b1;
    db_data = '{reserved: 8'h5A, flow: a, gen: 8'd21, count: 32'd1301};
    drain();
    check(tally[CntDoorbells] - base[CntDoorbells] == 5 + (aliased ? 1 : 0),
          "doorbell beside the install accepted");
    check(evict_count - before_evicts == 5 + (aliased ? 2 : 0), "evicts seen");
    change_run_state = 1'b1;
  endtask

  // A doorbell that reaches the path with an evict or up to three cycles before it, while
  // commands of another flow hold it in the input buffer, is applied before the evict reads
  // the entries.
  task automatic test_evict_order();
    int unsigned base_accept;
    int unsigned base_gen;
    logic [15:0] a = 16'd12;
    logic [15:0] other = 16'd13;
    for (int s = 0; s < Flows; s++) run_state[s] = RunIdle;
    change_run_state = 1'b0;
    db_rate = 100;
    cmd_rate = 100;
    out_rate = 100;
    cmd_queue.push_back(make_command(CmdCreate, a, 8'd5, CplOk));
    drain();
    push_db(a, 8'd5, 32'd100);
    drain();
    for (int lag = 0; lag < 4; lag++) begin
      base_accept = tally[CntDoorbells];
      base_gen = tally[CntDoorbellGen];
      for (int k = 0; k < 3; k++) begin
        cmd_queue.push_back(make_command(CmdModify, other, 8'd0, CplNoFlow));
      end
      run(2);
      db_valid = 1'b1;
      db_data  = '{reserved: 8'h3C, flow: a, gen: 8'd5, count: 32'(200 + lag)};
      for (int k = 0; k <= lag; k++) begin
        if (k == lag) begin
          evict_valid = 1'b1;
          evict_flow  = a;
          evict_entry = 3'(lag);
        end
        run(1);
      end
      drain();
      check(tally[CntDoorbells] - base_accept == 1 && tally[CntDoorbellGen] == base_gen,
            $sformatf("doorbell %0d cycles ahead of the evict applied before it", lag));
      check(ref_count[a] == 32'(200 + lag), $sformatf(
            "evicted count %0d, the doorbell %0d cycles ahead wrote %0d", ref_count[a], lag,
            200 + lag));
      push_install(a, 8'd5, 32'(200 + lag), 1'b0, 8'd0, 32'd0);
      drain();
    end
    change_run_state = 1'b1;
  endtask

  // A modify of a flow reaches the input ahead of the evict's place while the output is held,
  // so the evict, although taken before the modify has been taken, leaves behind it and the
  // commands of another flow ahead of it. Doorbells of a third flow taken after the evict are applied
  // while it waits for its place.
  task automatic test_evict_place();
    logic [15:0] a = 16'd20;
    logic [15:0] other = 16'd21;
    logic [15:0] d = 16'd22;
    int unsigned first;
    pass_t want[$];
    for (int s = 0; s < Flows; s++) run_state[s] = RunIdle;
    change_run_state = 1'b0;
    db_rate = 100;
    cmd_rate = 100;
    out_rate = 100;
    cmd_queue.push_back(make_command(CmdCreate, a, 8'd7, CplOk));
    cmd_queue.push_back(make_command(CmdCreate, d, 8'd3, CplOk));
    drain();
    push_db(a, 8'd7, 32'd100);
    drain();

    // six commands fill the output queue and the input buffer, and the modify waits at the input
    out_rate = 0;
    for (int k = 0; k < 6; k++) cmd_queue.push_back(make_command(CmdModify, other, 8'd0, CplNoFlow));
    cmd_queue.push_back(make_command(CmdModify, a, 8'd7, CplOk));
    first = out_log.size();
    while (cmd_queue.size() > 0) run(1);
    run(4);
    place_delay_max = 0;
    evict_valid = 1'b1;
    evict_flow  = a;
    evict_entry = 3'd3;
    run(1);
    while (evict_valid) run(1);
    place_delay_max = 24;
    push_db(d, 8'd3, 32'd200);
    push_db(d, 8'd3, 32'd300);
    run(40);
    check(evict_sent.size() == 1, "evict waits behind the commands ahead of its place");
    check(ref_count[d] == 32'd300, $sformatf(
          "doorbells taken after the evict applied while it waits, count %0d", ref_count[d]));
    out_rate = 100;
    drain();

    for (int k = 0; k < 6; k++) want.push_back('{cmd: make_command(CmdModify, other, 8'd0, CplNoFlow), spill: '0});
    want.push_back('{cmd: make_command(CmdModify, a, 8'd7, CplOk), spill: '0});
    check(out_log.size() - first == 8, $sformatf("%0d ops out, expected 8", out_log.size() - first));
    for (int k = 0; k < 8 && first + k < out_log.size(); k++) begin
      pass_t got = out_log[first+k];
      if (k < 7) begin
        check(got.spill.kind == LaneCommand && got.cmd.cmd.op == want[k].cmd.cmd.op &&
              got.cmd.cmd.flow == want[k].cmd.cmd.flow, $sformatf(
              "op %0d out: kind %0d flow %0d, expected command of flow %0d", k, got.spill.kind,
              got.cmd.cmd.flow, want[k].cmd.cmd.flow));
      end else begin
        check(got.spill.kind == LaneEvict && got.cmd.cmd.flow == a && got.spill.count == 32'd100 &&
              got.spill.gen == 8'd7, $sformatf(
              "op %0d out: kind %0d flow %0d count %0d, expected the evict of flow %0d last", k,
              got.spill.kind, got.cmd.cmd.flow, got.spill.count, a));
      end
    end
    push_install(a, 8'd7, 32'd100, 1'b0, 8'd0, 32'd0);
    drain();
    change_run_state = 1'b1;
  endtask

  // Commands offered every cycle with the output always ready: doorbells still get through
  // within a bound, and so do the commands.
  task automatic test_bounded_wait();
    longint unsigned start = cycle;
    int unsigned commands_before = cmd_count;
    db_wait_max = 0;
    db_rate = 100;
    cmd_rate = 100;
    out_rate = 100;
    for (int c = 0; c < 3000; c++) begin
      while (db_queue.size() < 8) db_queue.push_back(random_doorbell(pick_doorbell_flow()));
      while (cmd_queue.size() < 8) cmd_queue.push_back(random_command());
      run(1);
    end
    db_queue.delete();
    drain();
    check(db_wait_max <= DoorbellWaitLimit, $sformatf("doorbell wait %0d cycles", db_wait_max));
    check(cmd_count - commands_before > 300, $sformatf(
          "%0d commands in %0d cycles", cmd_count - commands_before, cycle - start));
  endtask

  // MAIN
  initial begin
    for (int s = 0; s < Flows; s++) run_state[s] = run_state_e'($urandom_range(0, 3));
    for (int i = 0; i < NumCounters; i++) tally[i] = 0;
    ref_reset();
    gen_reset();
    repeat (3) @(posedge clk);
    #1;
    do_reset(2);
    test_directed();
    test_spill_directed();
    test_evict_order();
    test_evict_place();
    test_bounded_wait();
    spill_rate = 5;
    test_random(RandomCycles, 3);
    check(evict_order_checks == evict_count, "every evict checked against the doorbells ahead");
    check(cmd_behind_db > 100, $sformatf(
          "%0d commands checked against the doorbells ahead, %0d taken behind one",
          cmd_order_checks, cmd_behind_db));
    $display("commands: %0d checked against the doorbells ahead, %0d taken behind one",
             cmd_order_checks, cmd_behind_db);
    check(place_checks == evict_count, "every evict checked against the commands ahead");
    check(evict_count > 50 && held_applied > 10, $sformatf(
          "%0d evicts and %0d held counts applied", evict_count, held_applied));
    check(tally[CntDoorbells] > RandomCycles / 20, $sformatf(
          "%0d doorbells accepted", tally[CntDoorbells]));
    check(
        tally[CntDoorbellStale] > 100 && tally[CntDoorbellGen] > 100 &&
          tally[CntDoorbellRange] > 100,
        "every doorbell outcome seen");
    check(atn_count > 100 && create_count > 50, "attention and creates seen");
    $display(
        "doorbells: %0d accepted, %0d stale, %0d generation, %0d range; %0d attention, %0d commands, %0d creates, %0d evicts, %0d held counts applied; longest doorbell wait %0d",
        tally[CntDoorbells], tally[CntDoorbellStale], tally[CntDoorbellGen],
        tally[CntDoorbellRange], atn_count, cmd_count, create_count, evict_count, held_applied,
        db_wait_max);
    $display("evicts: %0d issued at their place, %0d doorbells taken after an evict issued ahead of it",
             place_checks, db_past_evict);
    report();
  end

  initial begin
    repeat (Watchdog) @(posedge clk);
    watchdog_expired("tb_atr_db", Watchdog);
  end

endmodule
