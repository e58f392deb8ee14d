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
