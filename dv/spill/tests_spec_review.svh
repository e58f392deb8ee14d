  // SECOND HELD COUNT AGAINST AN EVICT
  // Flow 4101 (slot 5, generation 3) is in host memory with a record count of 4,096. A late
  // doorbell of generation 2 (12,288) is held first and one of generation 3 (8,192) second,
  // while the read is held. Flow 8197, also of slot 5 and in host memory, then rings: its
  // doorbell needs a fetch entry while the slot is fetched for 4101, so it waits at the head of
  // the doorbell stream and takes the slot's entry as soon as the install of 4101 ends, which
  // evicts 4101 again at once. A doorbell of on-chip flow 100 offered behind it must wait with
  // it, counted in COUNTER[47]. By "Misses and parking" the generation 3 count goes to the
  // doorbell path after step 3 and is applied, so 4101 must be granted every byte up to 8,192,
  // and only the generation 2 doorbell counts in COUNTER[18]. The model applies each doorbell
  // as it transfers.
  localparam int unsigned SecondFlow = 4101;
  localparam int unsigned SecondEvictor = 8197;
  localparam int unsigned SecondBehind = 100;  // on chip, rung behind the evicting doorbell
  longint unsigned second_wait_cycles = 0;  // s_db offered with ready low for SecondBehind
  longint unsigned second_behind_taken = 0;

  always @(negedge clk) if (area == AreaSpill) begin
    db_desc_t d;
    #(SampleDelay + 1);
    d = db_desc_t'(bus.db_data);
    if (bus.rst_n && bus.db_valid && int'(d.flow) == SecondBehind && d.count == 32'd8192) begin
      if (!bus.db_ready) second_wait_cycles++;
      else if (second_behind_taken == 0) second_behind_taken = cycle;
    end
  end

  task automatic test_spec_db_second();
    longint unsigned t0, wb_second, wb_evictor, read_second, hold, evictor_taken, wb_again;
    bit [31:0] c18_0, c18, c47_0, c47, c20_0, c20;
    base_setup(3, Rate800G, 12);
    spill_host.read_latency_min = 8;
    spill_host.read_latency_max = 20;
    ack_delay_cycles = 20;
    acks_for[SecondFlow] = 1;
    acks_for[SecondEvictor] = 1;
    acks_for[SecondBehind] = 1;
    create(SecondBehind, 1);
    ring_db(SecondBehind, 4096);

    // 4101 of generation 3 granted 4,096 and evicted by the create of 8197
    create(SecondFlow, 2);
    destroy(SecondFlow);
    create(SecondFlow, 3);
    ring_db(SecondFlow, 4096);
    wait_granted(SecondFlow, 4096, 50000);
    check(granted_of(SecondFlow) == 4096, $sformatf("db_second: flow %0d granted %0d of 4096 on chip",
                                                    SecondFlow, granted_of(SecondFlow)));
    wait_cycles(2 * ack_delay_cycles);
    wait_quiet(10000);
    t0 = cycle;
    create(SecondEvictor, 1);
    wait_write_back(SecondFlow, t0, 20000, wb_second);
    wait_cycles(2000);
    check(spec_header(SecondFlow).producer == 4096,
          $sformatf("db_second: record of flow %0d holds producer count %0d, expected 4096", SecondFlow,
                    spec_header(SecondFlow).producer));
    read_counter(CntDoorbellGen, c18_0);
    read_counter(CntDoorbellStale, c20_0);
    read_counter(CntSpillBase + 7, c47_0);

    // both counts held while the read of 4101 waits, and 8197 written back by that fetch
    spec_db_flow = SecondEvictor;
    spec_db_seen.delete();
    spec_db_seen_cycle.delete();
    hold = cycle + 1500;
    spill_host.hold_reads_until = hold;
    t0 = cycle;
    db.queue.push_back(spec_db(SecondFlow, 2, 12288));
    db.queue.push_back(spec_db(SecondFlow, 3, 8192));
    wait_write_back(SecondEvictor, t0, 1400, wb_evictor);
    check(wb_evictor != 0 && wb_evictor < hold,
          $sformatf("db_second: flow %0d written back at %0d, before the read data at %0d", SecondEvictor,
                    wb_evictor, hold));
    wait_cycles(50);

    // the evicting doorbell waits at the head for the slot's entry, and holds the one behind it
    db.queue.push_back(spec_db(SecondEvictor, 1, 4096));
    db.queue.push_back(spec_db(SecondBehind, 1, 8192));
    wait_fetch(SecondFlow, t0, 20000, read_second);
    while (second_behind_taken == 0 && cycle < read_second + 20000) @(negedge clk);
    evictor_taken = (spec_db_seen_cycle.size() > 0) ? spec_db_seen_cycle[0] : 0;
    check(second_behind_taken > read_second,
          $sformatf("db_second: doorbell of flow %0d behind the held one taken at %0d, after the last read beat of flow %0d at %0d",
                    SecondBehind, second_behind_taken, SecondFlow, read_second));
    wait_write_back(SecondFlow, read_second, 30000, wb_again);

    // every posted byte of both flows granted
    wait_granted(SecondFlow, 8192, 200000);
    wait_granted(SecondEvictor, 4096, 200000);
    wait_quiet(20000);
    wait_cycles(5000);
    wait_granted(SecondBehind, 8192, 50000);
    $display("db_second: read of %0d ended at %0d, doorbell of %0d taken at %0d, the one of %0d behind it at %0d after %0d cycles offered, %0d written back again at %0d, granted %0d of 8192 and %0d of 4096",
             SecondFlow, read_second, SecondEvictor, evictor_taken, SecondBehind, second_behind_taken,
             second_wait_cycles, SecondFlow, wb_again, granted_of(SecondFlow), granted_of(SecondEvictor));
    check(granted_of(SecondBehind) == 8192, $sformatf("db_second: flow %0d granted %0d bytes, expected 8192",
                                                      SecondBehind, granted_of(SecondBehind)));
    check(granted_of(SecondFlow) == 8192,
          $sformatf("db_second: flow %0d granted %0d bytes, expected 8192 from the second held count",
                    SecondFlow, granted_of(SecondFlow)));
    check(granted_of(SecondEvictor) == 4096,
          $sformatf("db_second: flow %0d granted %0d bytes, expected 4096", SecondEvictor,
                    granted_of(SecondEvictor)));

    // counters: the generation 2 doorbell alone is rejected, nothing is stale
    read_counter(CntDoorbellGen, c18);
    read_counter(CntDoorbellStale, c20);
    read_counter(CntSpillBase + 7, c47);
    check(c18 - c18_0 == 1, $sformatf("db_second: COUNTER[18] rose by %0d, expected 1", c18 - c18_0));
    check(c20 == c20_0, $sformatf("db_second: COUNTER[20] rose by %0d, expected 0", c20 - c20_0));
    check(second_wait_cycles > 0 && 64'(c47 - c47_0) + 2 >= second_wait_cycles,
          $sformatf("db_second: COUNTER[47] rose by %0d over %0d cycles with the doorbell behind held", c47 - c47_0,
                    second_wait_cycles));
    compare_counters();
  endtask
