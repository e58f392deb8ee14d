  // POOL EXHAUSTED BY MOVES
  // A quarter of the slots hold a live flow far ahead in the wheel, and four modifies per flow,
  // each halving the gap, move every node earlier. That is Flows moves, each leaving a stale
  // node that stays in the wheel for the whole test, so the pool's spare nodes are used up
  // exactly and none of the moves may be refused. One more modify per flow must then be
  // refused by the wheel, and the kept reschedule is retried while the wheel goes on refusing.
  // Flows are woken one at a time, because a burst of first grants at 64 KiB each drives the
  // class deficits down faster than the charges come back.
  localparam int unsigned PoolRounds = 4;
  localparam logic [31:0] PoolRate = 32'h0000_8000;  // 197 cycles per byte, 12.9 million per grant
  localparam int unsigned PoolWindow = 40_000;

  function automatic profile_t pool_profile(int unsigned round);
    profile_t p;
    p = make_profile(PoolRate << round, PoolRate << round, 16);
    p.wnd_init = 24'hFF_FFFF;
    p.wnd_ceil = 24'hFF_FFFF;
    p.rto_ns = 0;
    return p;
  endfunction

  task automatic test_pool_refused();
    int unsigned ids[$];
    longint unsigned first[int unsigned];
    longint unsigned due[int unsigned];
    longint unsigned at, t1, t2, low, high;
    bit [31:0] refused0, refused1, refused2;
    int unsigned budget, early;

    for (int unsigned r = 0; r <= PoolRounds + 1; r++) load_profile(r, pool_profile(r));
    sink.record = 1'b1;
    for (int unsigned f = 0; f < Flows / PoolRounds; f++) ids.push_back(f);
    create_flows(ids, 0, 1);

    // first grants, one flow at a time
    foreach (ids[i]) begin
      ring(ids[i], 32'd1 << 30);
      wait_data_grant(ids[i], 5000, at);
      check(at != 0, $sformatf("pool_refused: flow %0d granted after its doorbell", ids[i]));
      check(data_grant_before(ids[i], at, budget) == at && budget == 32'd1 << 16,
            $sformatf("pool_refused: flow %0d first grant budget %0d", ids[i], budget));
      first[ids[i]] = at;
    end
    $display("pool_refused: %0d flows granted once by cycle %0d", ids.size(), cycle);

    // moves up to the pool's margin
    for (int unsigned r = 1; r <= PoolRounds; r++) spec_commands(CmdModify, ids, r);
    wait_cycles(2000);
    spec_read_counter(24, refused0);
    check(refused0 == 0, $sformatf("pool_refused: COUNTER[24] %0d after %0d moves with nodes to spare",
                                   refused0, PoolRounds * ids.size()));
    foreach (ids[i]) due[ids[i]] = first[ids[i]] + ((64'd1 << 16) * 64'(model.flows[ids[i]].gap) >> 24);
    $display("pool_refused: %0d moves done by cycle %0d", PoolRounds * ids.size(), cycle);

    // the next move finds no node to spare
    spec_commands(CmdModify, ids, PoolRounds + 1);
    wait_cycles(2000);
    t1 = cycle;
    spec_read_counter(24, refused1);
    check(refused1 >= 1, "pool_refused: a move with the pool used up was refused (COUNTER[24])");

    // one retry per wait while the wheel refuses
    wait_cycles(PoolWindow);
    t2 = cycle;
    spec_read_counter(24, refused2);
    low = (t2 - t1) / 331;
    high = (t2 - t1) / 256 + 1;
    check(refused2 - refused1 + 1 >= low && refused2 - refused1 <= high,
          $sformatf("pool_refused: COUNTER[24] rose by %0d in %0d cycles of refusals, expected %0d to %0d",
                    refused2 - refused1, t2 - t1, low - 1, high));
    $display("pool_refused: COUNTER[24] %0d at cycle %0d and %0d at cycle %0d", refused1, t1,
             refused2, t2);

    // no flow is granted again before its moved due
    early = 0;
    foreach (sink.log[i]) begin
      int unsigned f;
      f = int'(sink.log[i].g.flow);
      if (!sink.log[i].g.probe && first.exists(f) && sink.log[i].cycle > first[f] &&
          sink.log[i].cycle + 64 < due[f]) begin
        early++;
      end
    end
    check(early == 0, $sformatf("pool_refused: %0d data grants before the moved due", early));
  endtask
