  // FEEDBACK AND DOORBELLS UNDER A FULL COMPLETION QUEUE
  // Flow 4103 is in host memory and flow 7 of the same slot on chip, with flows 20 to 27 on
  // chip elsewhere. Sixteen creates fill the completion queue and are not read, and a modify of
  // flow 7 is pushed behind them, so its completion cannot be queued. A CNP of 4103 (or, in
  // the doorbell variant, a doorbell of 4103) is then offered, followed by 64 beats of flows 20
  // to 27, and no completion is read until every beat has transferred and 4103 is installed.
  // By "Commands" only commands may wait for room in the completion queue, so both streams
  // must keep moving.
  //
  // The head beat may wait for a command of its slot and then for a free fetch entry. We allow
  // it 46,016 cycles, far inside the miss bound of "Misses and parking" without the beat's own
  // T_fetch, because only one command and one miss compete here. The 64 beats behind it are of
  // flows on chip and need nothing from the spill unit. The event lane takes at least one event
  // every two cycles ("Ordering where requests meet"), and we allow the doorbell path the same,
  // so every beat of the burst must have transferred within 46,016 + 2 x 65 cycles of the burst
  // being queued.
  localparam int unsigned CplFullMate = 7;  // on chip, modified
  localparam int unsigned CplFullMiss = 4103;  // slot 7, in host memory
  localparam int unsigned CplFullOther = 20;  // flows 20 to 27, on chip
  localparam int unsigned CplFullFill = 1000;  // the 16 creates that fill the queue
  localparam int unsigned CplFullDepth = 16;
  localparam int unsigned CplFullBeats = 65;
  localparam int unsigned CplFullFetchCycles = 10848;  // T_fetch
  localparam int unsigned CplFullBound = MissCycles - CplFullFetchCycles + 2 * CplFullBeats;
  localparam int unsigned CplFullWindow = 20000;  // shortest time with no completion read

  // Transfers of the watched stream, and its longest run of valid with ready low.
  bit cpl_full_watch = 1'b0;
  bit cpl_full_db = 1'b0;
  longint unsigned cpl_full_taken[$];
  longint unsigned cpl_full_stall = 0;
  longint unsigned cpl_full_longest = 0;
  longint unsigned cpl_full_longest_from = 0;

  always @(negedge clk) if (area == AreaSpill && cpl_full_watch) begin
    logic valid, ready;
    #(SampleDelay + 1);
    valid = cpl_full_db ? bus.db_valid : bus.fb_valid;
    ready = cpl_full_db ? bus.db_ready : bus.fb_ready;
    if (bus.rst_n && valid && ready) cpl_full_taken.push_back(cycle);
    if (bus.rst_n && valid && !ready) begin
      cpl_full_stall++;
      if (cpl_full_stall > cpl_full_longest) begin
        cpl_full_longest = cpl_full_stall;
        cpl_full_longest_from = cycle + 1 - cpl_full_stall;
      end
    end else begin
      cpl_full_stall = 0;
    end
  end

  task automatic test_spec_cpl_full(bit doorbell);
    string name, port;
    bit [1:0] resp;
    bit [31:0] value, accepted0, accepted;
    longint unsigned t0, at, push_at, start, taken_at, model_accepted0;
    cmd_t modify;
    name = doorbell ? "spec_cpl_full_db" : "spec_cpl_full";
    port = doorbell ? "s_db" : "s_fb";
    base_setup(3, Rate800G, 12);
    spill_host.read_latency_min = 8;
    spill_host.read_latency_max = 40;

    // 4103 in host memory, 7 and 20 to 27 on chip
    create(CplFullMiss, 1);
    t0 = cycle;
    create(CplFullMate, 1);
    wait_write_back(CplFullMiss, t0, 20000, at);
    for (int unsigned f = CplFullOther; f < CplFullOther + 8; f++) create(f, 1);
    wait_quiet(5000);
    expect_spill_idle(20000);
    check(!spill.get(CplFullMiss).on_chip && spill.get(CplFullMiss).written && spill.get(CplFullMate).on_chip,
          $sformatf("%s: flow %0d in host memory and flow %0d on chip after the creates", name,
                    CplFullMiss, CplFullMate));

    // completion queue full, then the modify of flow 7
    for (int unsigned i = 0; i < CplFullDepth; i++) begin
      push_command(make_cmd(CmdCreate, CplFullFill + i, 1, 0), resp);
      check(resp == 2'b00, $sformatf("%s: create of flow %0d pushed", name, CplFullFill + i));
    end
    start = cycle;
    do begin
      axil.read_value(RegCplStatus, value);
    end while (value[4:0] != 5'(CplFullDepth) && cycle - start < 5000);
    check(value[4:0] == 5'(CplFullDepth), $sformatf("%s: CPL_STATUS reads %0d after %0d creates, expected %0d",
                                                    name, value[4:0], CplFullDepth, CplFullDepth));
    modify = order_cmd(CmdModify, CplFullMate, 1, 0, 1);
    push_command(modify, resp);
    push_at = axil.aw_cycle;
    check(resp == 2'b00, $sformatf("%s: modify of flow %0d pushed", name, CplFullMate));
    wait_cycles(200);
    axil.read_value(RegCmdStatus, value);
    $display("%s: CPL_STATUS 16 by cycle %0d, modify of flow %0d pushed at %0d, CMD_STATUS %0d at %0d",
             name, start, CplFullMate, push_at, value[4:0], cycle);

    // the burst, with no completion read
    read_counter(CntEvents, accepted0);
    model_accepted0 = model.counter_value(CntEvents);
    cpl_full_taken.delete();
    cpl_full_db = doorbell;
    cpl_full_stall = 0;
    cpl_full_longest = 0;
    cpl_full_watch = 1'b1;
    @(negedge clk);
    #(SampleDelay + 2);
    start = cycle;
    if (doorbell) begin
      ring_db(CplFullMiss, 4096);
      for (int unsigned r = 1; r <= 8; r++) begin
        for (int unsigned f = CplFullOther; f < CplFullOther + 8; f++) ring_db(f, 256 * r);
      end
    end else begin
      fb.queue.push_back(make_cnp(CplFullMiss));
      for (int unsigned r = 0; r < 8; r++) begin
        for (int unsigned f = CplFullOther; f < CplFullOther + 8; f++) fb.queue.push_back(make_cnp(f));
      end
    end
    while (cpl_full_taken.size() < CplFullBeats && cycle - start < CplFullBound) @(negedge clk);
    check(cpl_full_taken.size() == CplFullBeats,
          $sformatf("%s: %0d of %0d beats taken on %s within %0d cycles of cycle %0d with no completion read, ready low with a beat offered for %0d cycles from cycle %0d",
                    name, cpl_full_taken.size(), CplFullBeats, port, CplFullBound, start, cpl_full_longest,
                    cpl_full_longest_from));
    taken_at = (cpl_full_taken.size() > 0) ? cpl_full_taken[cpl_full_taken.size() - 1] : 0;
    $display("%s: burst queued at %0d, %0d of %0d beats taken by %0d, first at %0d, last at %0d, longest hold %0d cycles from %0d",
             name, start, cpl_full_taken.size(), CplFullBeats, cycle,
             (cpl_full_taken.size() > 0) ? cpl_full_taken[0] : 0, taken_at, cpl_full_longest,
             cpl_full_longest_from);

    // 4103 installed, still with no completion read
    if (cpl_full_taken.size() > 0) begin
      while (!spill.get(CplFullMiss).on_chip && cycle - cpl_full_taken[0] < MissCycles) @(negedge clk);
      check(spill.get(CplFullMiss).on_chip,
            $sformatf("%s: flow %0d installed within %0d cycles of its beat at cycle %0d with no completion read",
                      name, CplFullMiss, MissCycles, cpl_full_taken[0]));
    end
    while (cycle - start < CplFullWindow) @(negedge clk);
    axil.read_value(RegCplStatus, value);
    check(value[4:0] == 5'(CplFullDepth), $sformatf("%s: CPL_STATUS reads %0d at the end of the window, expected %0d",
                                                    name, value[4:0], CplFullDepth));
    $display("%s: window of %0d cycles with no completion read, flow %0d on chip %0d", name, cycle - start,
             CplFullMiss, spill.get(CplFullMiss).on_chip);

    // every completion in push order
    collect(CplFullDepth + 1, 60000);
    cpl_full_watch = 1'b0;
    wait_quiet(CplFullBound);
    expect_spill_idle(60000);
    check(spill.get(CplFullMiss).on_chip, $sformatf("%s: flow %0d on chip at the end", name, CplFullMiss));

    // the miss applied
    if (doorbell) begin
      wait_granted(CplFullMiss, 4096, 20000);
      check(granted_of(CplFullMiss) == 4096, $sformatf("%s: flow %0d granted %0d of its count of 4096", name,
                                                       CplFullMiss, granted_of(CplFullMiss)));
      for (int unsigned f = CplFullOther; f < CplFullOther + 8; f++) order_wait_backlog(f, 20000, name);
    end else begin
      read_counter(CntEvents, accepted);
      check(64'(accepted - accepted0) == model.counter_value(CntEvents) - model_accepted0,
            $sformatf("%s: COUNTER[16] rose by %0d, model %0d", name, accepted - accepted0,
                      model.counter_value(CntEvents) - model_accepted0));
      check(model.counter_value(CntEvents) - model_accepted0 == CplFullBeats,
            $sformatf("%s: the model accepted %0d of the %0d CNPs", name,
                      model.counter_value(CntEvents) - model_accepted0, CplFullBeats));
    end
    compare_counters();
  endtask

  // RESET WITH COMPLETIONS HELD INSIDE
  // Flows 4103 to 4107 are in host memory with flows 7 to 11 of their slots on chip, and flows
  // 20 to 27 take doorbells and ACKs throughout. With 16 completions unread, twelve commands are
  // pushed: modifies of flows on chip and in host memory, creates into free slots, creates that
  // evict flows 30 and 31, and a create of a live ID in host memory. The lanes can hold nine of
  // them with their completions kept inside, the modify of flow 11 is tenth, and a miss of its
  // slot-mate 4107 is offered just before rst_ni goes low for three cycles. By "Reset and
  // initialization" every command and completion in flight is dropped and no flow exists
  // after it, so nothing from before the reset may come out of CPL_DATA. After the sweep the
  // same slots are used again, so a hold or fetch entry left over from before the reset would
  // stall the misses on slots 7 to 11 or the creates into slots 30 and 31.
  localparam int unsigned CplResetMate = 7;  // flows 7 to 11 on chip, 4103 to 4107 in host memory
  localparam int unsigned CplResetSlots = 5;
  localparam int unsigned CplResetOther = 20;  // flows 20 to 27, with traffic
  localparam int unsigned CplResetEvicted = 30;  // flows 30 and 31, evicted by creates
  localparam int unsigned CplResetNew = 1100;  // creates into free slots
  localparam int unsigned CplResetCommands = 12;
  localparam int unsigned CplResetQuiet = 4000;  // cycles after the sweep with no completion

  // Flows 7 to 11 evict their slot-mates of 4096 above, then 20 to 27 are created.
  task automatic cpl_reset_layout(int unsigned gen);
    longint unsigned t0, at;
    for (int unsigned s = CplResetMate; s < CplResetMate + CplResetSlots; s++) begin
      create(s + 4096, gen);
      t0 = cycle;
      create(s, gen);
      wait_write_back(s + 4096, t0, 20000, at);
    end
    for (int unsigned f = CplResetOther; f < CplResetOther + 8; f++) begin
      create(f, gen);
      acks_for[f] = 1;
    end
  endtask

  task automatic test_spec_cpl_reset();
    string name;
    bit [1:0] resp;
    bit [31:0] value;
    cmd_t batch[$];
    fb_desc_t late_fb;
    db_desc_t late_db;
    longint unsigned start, at, grants_from, beats_from, accepted_from, nonzero;
    name = "spec_cpl_reset";
    base_setup(3, Rate800G, 12);
    spill_host.read_latency_min = 8;
    spill_host.read_latency_max = 40;

    // flows in host memory and on chip
    cpl_reset_layout(1);
    create(CplResetEvicted, 1);
    create(CplResetEvicted + 1, 1);
    wait_quiet(5000);
    expect_spill_idle(20000);
    for (int unsigned s = CplResetMate; s < CplResetMate + CplResetSlots; s++) begin
      check(!spill.get(s + 4096).on_chip && spill.get(s + 4096).written && spill.get(s).on_chip,
            $sformatf("%s: flow %0d in host memory and flow %0d on chip after the creates", name,
                      s + 4096, s));
    end

    // traffic on flows 20 to 27
    for (int unsigned f = CplResetOther; f < CplResetOther + 8; f++) ring_db(f, 32'h0100_0000);
    wait_granted(CplResetOther, 4096, 20000);
    grants_from = grants;
    beats_from = fb_beats;

    // completion queue full
    for (int unsigned i = 0; i < CplFullDepth; i++) begin
      push_command(make_cmd(CmdCreate, CplFullFill + i, 1, 0), resp);
      check(resp == 2'b00, $sformatf("%s: create of flow %0d pushed", name, CplFullFill + i));
    end
    start = cycle;
    do begin
      axil.read_value(RegCplStatus, value);
    end while (value[4:0] != 5'(CplFullDepth) && cycle - start < 5000);
    check(value[4:0] == 5'(CplFullDepth), $sformatf("%s: CPL_STATUS reads %0d after %0d creates, expected %0d",
                                                    name, value[4:0], CplFullDepth, CplFullDepth));

    // twelve commands behind it
    batch.push_back(make_cmd(CmdModify, CplResetMate, 1, 0));
    batch.push_back(make_cmd(CmdCreate, CplResetNew, 1, 0));
    batch.push_back(make_cmd(CmdModify, CplResetMate + 4097, 1, 0));
    batch.push_back(make_cmd(CmdCreate, CplResetEvicted + 4096, 1, 0));
    batch.push_back(make_cmd(CmdCreate, CplResetMate + 4096, 1, 0));
    batch.push_back(make_cmd(CmdModify, CplResetMate + 2, 1, 0));
    batch.push_back(make_cmd(CmdCreate, CplResetNew + 1, 1, 0));
    batch.push_back(make_cmd(CmdModify, CplResetMate + 4098, 1, 0));
    batch.push_back(make_cmd(CmdCreate, CplResetEvicted + 4097, 1, 0));
    batch.push_back(make_cmd(CmdModify, CplResetMate + 4, 1, 0));
    batch.push_back(make_cmd(CmdCreate, CplResetNew + 2, 1, 0));
    batch.push_back(make_cmd(CmdModify, CplResetMate + 4099, 1, 0));
    start = cycle;
    foreach (batch[i]) begin
      push_command(batch[i], resp);
      check(resp == 2'b00, $sformatf("%s: %s of flow %0d pushed", name, batch[i].op.name(), batch[i].flow));
    end

    // carried out, with the completions kept inside
    wait_fetch(CplResetMate + 4097, start, 20000, at);
    $display("%s: commands pushed from cycle %0d, flow %0d fetched for its modify at %0d", name, start,
             CplResetMate + 4097, at);
    wait_write_back(CplResetEvicted, start, 20000, at);
    $display("%s: flow %0d written back for the create of flow %0d at %0d", name, CplResetEvicted,
             CplResetEvicted + 4096, at);
    wait_cycles(500);
    axil.read_value(RegCplStatus, value);
    check(value[4:0] == 5'(CplFullDepth), $sformatf("%s: CPL_STATUS reads %0d with the commands carried out, expected %0d",
                                                    name, value[4:0], CplFullDepth));
    axil.read_value(RegCmdStatus, value);
    $display("%s: CMD_STATUS %0d at %0d, flow %0d read %0d, flow %0d written back %0d, flow %0d read %0d",
             name, value[4:0], cycle, CplResetMate + 4098,
             spill_host.last_r_cycle.exists(CplResetMate + 4098) && spill_host.last_r_cycle[CplResetMate + 4098] > start,
             CplResetEvicted + 1,
             spill_host.last_wb_cycle.exists(CplResetEvicted + 1) && spill_host.last_wb_cycle[CplResetEvicted + 1] > start,
             CplResetMate + 4099,
             spill_host.last_r_cycle.exists(CplResetMate + 4099) && spill_host.last_r_cycle[CplResetMate + 4099] > start);

    // a miss on the slot of the tenth command, then the reset
    fb.queue.push_back(make_cnp(CplResetMate + 4100));
    wait_cycles(40);
    check(grants > grants_from && fb_beats > beats_from,
          $sformatf("%s: %0d grants and %0d events while the completions were held", name,
                    grants - grants_from, fb_beats - beats_from));
    $display("%s: reset at cycle %0d, %0d grants and %0d events since the queue was filled", name, cycle,
             grants - grants_from, fb_beats - beats_from);
    apply_reset(3);
    granted_bytes.delete();

    // a beat on both streams and a register access in the first cycle after the reset
    late_fb = '0;
    late_fb.kind = FbCnp;
    late_fb.flow = 16'(CplResetOther);
    late_fb.gen = 8'd1;
    late_fb.seq = 16'd1;
    fb.queue.push_back(late_fb);
    late_db = '0;
    late_db.flow = 16'(CplResetOther);
    late_db.gen = 8'd1;
    late_db.count = 32'd4096;
    db.queue.push_back(late_db);
    axil.read(RegCplStatus, value, resp, 1'b1);
    check(resp == 2'b00 && value == 0,
          $sformatf("%s: CPL_STATUS reads %h (response %0d) in the first cycle after the reset", name,
                    value, resp));
    expect_reg(RegCplData, 32'hFFFF_FFFF, 0, "CPL_DATA during the sweep");
    expect_reg(RegCmdStatus, 32'hFFFF_FFFF, 0, "CMD_STATUS during the sweep");
    expect_reg(RegIrqStatus, 32'h3, 0, "IRQ_STATUS[1:0] during the sweep");
    expect_reg(RegStatus, 32'h1, 0, "STATUS.init_done after the first accesses");

    // nothing from before the reset after the sweep
    wait_init();
    wait_quiet(1000);
    expect_reg(RegCplStatus, 32'hFFFF_FFFF, 0, "CPL_STATUS after the sweep");
    expect_reg(RegCmdStatus, 32'hFFFF_FFFF, 0, "CMD_STATUS after the sweep");
    expect_reg(RegIrqStatus, 32'h3, 0, "IRQ_STATUS[1:0] after the sweep");
    start = cycle;
    nonzero = 0;
    while (cycle - start < CplResetQuiet) begin
      axil.read_value(RegCplStatus, value);
      if (value[4:0] != 0) nonzero++;
      wait_cycles(100);
    end
    check(nonzero == 0, $sformatf("%s: CPL_STATUS read nonzero %0d times in %0d cycles after the sweep", name,
                                  nonzero, CplResetQuiet));
    expect_reg(RegCplData, 32'hFFFF_FFFF, 0, "CPL_DATA after the sweep");
    expect_counter(RejNoFlow, 1);
    expect_counter(CntDoorbellGen, 1);

    // the same slots again, generation 2
    base_setup(3, Rate800G, 12);
    cpl_reset_layout(2);
    wait_quiet(5000);
    expect_spill_idle(20000);

    // misses on slots 7 to 11
    for (int unsigned s = CplResetMate; s < CplResetMate + CplResetSlots; s++) begin
      fb.queue.push_back(make_cnp(s + 4096));
    end
    start = cycle;
    for (int unsigned s = CplResetMate; s < CplResetMate + CplResetSlots; s++) begin
      while (!spill.get(s + 4096).on_chip && cycle - start < MissCycles) @(negedge clk);
      check(spill.get(s + 4096).on_chip, $sformatf("%s: flow %0d installed within %0d cycles of its miss at %0d",
                                                   name, s + 4096, MissCycles, start));
    end
    $display("%s: misses on slots %0d to %0d offered at %0d, all installed by %0d", name, CplResetMate,
             CplResetMate + CplResetSlots - 1, start, cycle);

    // feedback and doorbells of flows 20 to 27
    grants_from = grants;
    accepted_from = model.counter_value(CntEvents);
    for (int unsigned f = CplResetOther; f < CplResetOther + 8; f++) begin
      ring_db(f, 65536);
      fb.queue.push_back(make_cnp(f));
    end

    // new commands, read once all have completed
    batch.delete();
    batch.push_back(make_cmd(CmdModify, CplResetMate, 2, 0));
    batch.push_back(make_cmd(CmdModify, CplResetMate + 4097, 2, 0));
    batch.push_back(make_cmd(CmdCreate, CplResetEvicted + 4096, 2, 0));
    batch.push_back(make_cmd(CmdCreate, CplResetEvicted + 4097, 2, 0));
    batch.push_back(make_cmd(CmdCreate, CplResetNew, 2, 0));
    batch.push_back(make_cmd(CmdCreate, CplResetMate + 4096, 2, 0));
    batch.push_back(make_cmd(CmdModify, CplResetMate + 2, 2, 0));
    batch.push_back(make_cmd(CmdDestroy, CplFullFill, 2, 0));
    batch.push_back(make_cmd(CmdModify, CplResetNew + 1, 2, 0));
    batch.push_back(make_cmd(CmdCreate, CplFullFill, 2, 0));
    batch.push_back(make_cmd(CmdDestroy, CplResetEvicted + 4097, 2, 0));
    batch.push_back(make_cmd(CmdModify, CplResetMate + 4, 2, 0));
    start = cycle;
    foreach (batch[i]) begin
      push_command(batch[i], resp);
      check(resp == 2'b00, $sformatf("%s: %s of flow %0d pushed after the reset", name, batch[i].op.name(),
                                     batch[i].flow));
    end
    do begin
      axil.read_value(RegCplStatus, value);
      check(value[4:0] <= 5'(CplResetCommands), $sformatf("%s: CPL_STATUS reads %0d with %0d commands pushed",
                                                          name, value[4:0], CplResetCommands));
      if (value[4:0] < 5'(CplResetCommands)) wait_cycles(100);
    end while (value[4:0] < 5'(CplResetCommands) && cycle - start < 200000);
    check(value[4:0] == 5'(CplResetCommands), $sformatf("%s: CPL_STATUS reads %0d within %0d cycles, expected %0d",
                                                        name, value[4:0], cycle - start, CplResetCommands));
    $display("%s: %0d commands pushed at %0d, CPL_STATUS %0d at %0d", name, CplResetCommands, start,
             value[4:0], cycle);
    collect(CplResetCommands, 20000, 1'b1);
    expect_reg(RegCplData, 32'hFFFF_FFFF, 0, "CPL_DATA after the new completions");

    // traffic drained
    for (int unsigned f = CplResetOther; f < CplResetOther + 8; f++) order_wait_backlog(f, 50000, name);
    wait_cycles(2 * ack_delay_cycles);
    wait_quiet(20000);
    expect_spill_idle(60000);
    check(grants > grants_from, $sformatf("%s: %0d grants after the reset", name, grants - grants_from));
    check(model.counter_value(CntEvents) - accepted_from >= 8,
          $sformatf("%s: the model accepted %0d events after the commands", name,
                    model.counter_value(CntEvents) - accepted_from));
    check(reset_violations == 0, $sformatf("%s: %0d outputs active in reset or the sweep", name, reset_violations));
    compare_counters();
  endtask
