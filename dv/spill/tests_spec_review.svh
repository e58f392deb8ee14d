  // SECOND HELD COUNT AGAINST AN EVICT
  // Flow 4101 (slot 5, generation 3) is in host memory with a record count of 4,096. A late
  // doorbell of generation 2 (12,288) is held first and one of generation 3 (8,192) second,
  // while the read is held. Flow 8197, also of slot 5 and in host memory, then rings: its
  // doorbell needs a fetch entry while the slot is fetched for 4101, so it waits at the head of
  // s_db and takes the slot's entry as soon as the install of 4101 ends, which evicts 4101 again
  // at once. By "Misses and parking" the generation 3 count goes to the doorbell path after
  // step 3 and is applied, so 4101 must be granted every byte up to 8,192, and only the
  // generation 2 doorbell counts in COUNTER[18]. The model applies each doorbell as it transfers.
  localparam int unsigned SecondFlow = 4101;
  localparam int unsigned SecondEvictor = 8197;
  longint unsigned second_wait_cycles = 0;  // s_db offered with ready low for the evictor
  bit second_watch = 1'b0;

  always @(negedge clk) if (area == AreaSpill) begin
    db_desc_t d;
    #(SampleDelay + 1);
    d = db_desc_t'(bus.db_data);
    if (second_watch && bus.rst_n && bus.db_valid && !bus.db_ready &&
        int'(d.flow) == SecondEvictor) begin
      second_wait_cycles++;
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
    check(spec_header(SecondFlow).producer == 4096,
          $sformatf("db_second: record of flow %0d holds producer count %0d, expected 4096", SecondFlow,
                    spec_header(SecondFlow).producer));
    wait_cycles(2000);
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
    db_queue.push_back(spec_db(SecondFlow, 2, 12288));
    db_queue.push_back(spec_db(SecondFlow, 3, 8192));
    wait_write_back(SecondEvictor, t0, 1400, wb_evictor);
    check(wb_evictor != 0 && wb_evictor < hold,
          $sformatf("db_second: flow %0d written back at %0d, before the read data at %0d", SecondEvictor,
                    wb_evictor, hold));
    wait_cycles(50);

    // the evicting doorbell waits at the head of s_db for the slot's entry
    second_watch = 1'b1;
    db_queue.push_back(spec_db(SecondEvictor, 1, 4096));
    wait_fetch(SecondFlow, t0, 20000, read_second);
    while (spec_db_seen.size() == 0 && cycle < read_second + 20000) @(negedge clk);
    second_watch = 1'b0;
    evictor_taken = (spec_db_seen_cycle.size() > 0) ? spec_db_seen_cycle[0] : 0;
    check(evictor_taken > read_second,
          $sformatf("db_second: doorbell of flow %0d taken at %0d, after the last read beat of flow %0d at %0d",
                    SecondEvictor, evictor_taken, SecondFlow, read_second));
    wait_write_back(SecondFlow, read_second, 30000, wb_again);

    // every posted byte of both flows granted
    wait_granted(SecondFlow, 8192, 200000);
    wait_granted(SecondEvictor, 4096, 200000);
    wait_quiet(20000);
    wait_cycles(5000);
    $display("db_second: read of %0d ended at %0d, doorbell of %0d taken at %0d after %0d cycles offered, %0d written back again at %0d, granted %0d of 8192 and %0d of 4096",
             SecondFlow, read_second, SecondEvictor, evictor_taken, second_wait_cycles, SecondFlow, wb_again,
             granted_of(SecondFlow), granted_of(SecondEvictor));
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
    check(64'(c47 - c47_0) + 2 >= second_wait_cycles,
          $sformatf("db_second: COUNTER[47] rose by %0d over %0d cycles with the doorbell held", c47 - c47_0,
                    second_wait_cycles));
    compare_counters();
  endtask
