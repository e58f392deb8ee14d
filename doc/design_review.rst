Design review
=============

The plan was reviewed before any design work by reviewers who had no part in
it and saw only the requirements and the plan. They worked concrete cases
through it and reported only faults they could show. A second pass over the
plan and the requirements added the cases marked R2. Each row gives the
failing case, its severity, the fix now in the design (or the reason for
none), and the test or run that covers it. A row whose test has not landed
says so.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - ACKs of one flow on paths 1, 0, 1 issue back to back. Forwarding path
       fields by flow alone hands the third op path 0's row, or lets it read
       path 1's row before the first op writes it back.
     - high
     - Flow fields forward by flow and path fields by flow and path. A read
       is skipped only when the same row is in flight or waits in the write
       buffer. Per-path rates live in the flow row.
     - ``ctx_paths8`` (alternating paths), ``ccu_fwd`` (forwarding streams),
       ``model`` (event-lane model, case E2)
   * - 2
     - One path with a 4 KB window and two ACKs 6 cycles apart. The second
       publishes after the grant lane's read and sees no opening against
       the lagging mirror, so the flow is marked blocked and never wakes.
     - high
     - Attention is set from the grant lane's run-state flops. A blocked or
       in-pipeline flow is woken by any op that advances C, raises a
       window, changes eligibility or lowers the gap.
     - ``model`` (grant-lane model), ``sched_gating``, ``top_race_ack``
   * - 3
     - Flow popped at t, doorbell at t+2, the attention op at t+3 reads
       stale state and clears the bit, the pop decides idle at t+6 and the
       backlog is stranded.
     - high
     - The attention server skips slots in the pipeline. The pipeline
       clears the bit at its final decision, and a bit set after its reads
       sends the flow back to its ready list.
     - ``model``, ``sched_gating``, ``top_race_db``
   * - 4
     - 4,096 coarse-scheduled flows evicted and replaced leave 4,096 stale
       nodes and an empty pool. Five occupants of one slot in one coarse
       wait bring the ticket back onto a stale node.
     - high
     - Only reschedules bump tickets. Destroy and evict leave the node to be
       judged when it pops. A per-slot mask of tickets still in the wheel
       and a pool rule refuse unsafe reschedules (see R2-4).
     - ``wheel_directed`` (ticket wrap, pool rule, churn), ``top_churn``;
       evicts of flows with backlog run at the top in ``spill_traffic``,
       which checks grants against the model, and ``sched_spill`` evicts a
       flow waiting in the wheel; no test counts the stale nodes
   * - 5
     - A lone 800 Gb/s flow after a 2,000-cycle stall gets a due in the
       past, lands behind the fine pointer and waits a whole revolution.
     - high
     - A due at or before the current fine slot goes straight to its ready
       list.
     - ``wheel_directed`` (past-due insertion), ``sched_stall`` and
       ``top_corner`` (stall recovery)
   * - 6
     - The producer index write completes before the last record of its
       batch, so the handler reads last lap's record and skips the new
       one.
     - high
     - The index is written only after every record of the batch has its
       OKAY, and the interrupt status only after the index write's own
       response.
     - ``host_order``, ``host_error`` and ``host_stall`` check both orders
       in the host memory model by handshake cycle, and pass at the top
       with no violation (3,750 records behind 781 index writes in
       ``host_order``, two record and two index write errors in
       ``host_error``). See "Host memory and event ring" in the
       verification plan
   * - 7
     - A spill install leaves the previous occupant's doorbell tables, so
       the new flow's doorbells fail the generation check and its backlog
       comes from the old producer count.
     - high
     - The doorbell entries travel in the host record and are restored
       through the doorbell path as plain writes, then the held count is
       applied as a doorbell.
     - ``model`` (spill model, S3 and S4); ``db_alias`` and ``db_direct``
       (another ID installed into an evicted slot, held counts ahead, behind
       and of another generation); ``spill_s3`` and ``spill_s4`` at the top
   * - 8
     - A fetch error drops held doorbells and parked ACKs. A write-back
       error lets the next fetch install an old record.
     - high
     - Write-back data is kept until OKAY, both directions retry to a
       register limit, and a failed flow ID is rejected with its own cause
       and reported with its last producer count. A failure also cancels a
       fetch that waits for the failed write-back and drops and counts the
       parked events.
     - ``model`` (spill model, S5 to S7); ``spill_s5`` to ``spill_s7`` at
       the top and ``spill_cases``, ``spill_random`` at the unit
   * - 9
     - With 4,096 flows and eight paths nearly every event is an epoch op
       that raises a window. Attention then takes one slot in 16 and grants
       fall to 93.75%.
     - high
     - Attention only for blocked or in-pipeline flows, or for a gap that
       fell by more than a quarter. Attention takes empty slots plus one in
       64.
     - ``top_throughput`` (one path), ``top_paths_throughput`` (the stated
       case: 4,096 flows on eight paths, default build)
   * - 10
     - A pop and a due transfer both read node contents every clock, 1.9
       reads per clock on a one-read RAM, and cascades add a third.
     - high
     - Node contents are copied per reader or carried in link entries.
       Fine-slot tails are RAMs with one copy per reader, and non-empty
       bits are flops. The port table is in the wheel notes and checked by
       an assertion per RAM.
     - ``wheel_random`` (port assertions under load)
   * - 11
     - With 8,192-cycle coarse slots cascaded at their own start, a node due
       in fine slot 0 is cascaded late, and a due near now + 8,191 maps onto
       the current slot.
     - high
     - 4,096-cycle coarse slots, slot k+1 cascaded during period k into the
       unused half of the fine wheel, guard slots at both horizons.
     - ``wheel_directed`` (horizon edges)
   * - 12
     - With every flow scheduled, "free above flows" refuses every
       reschedule, while at light load unlimited reschedules wrap the
       ticket.
     - high
     - As for 4.
     - ``wheel_directed`` (pool rule)
   * - 13
     - 95% of 384 MHz at 260-byte packets is 759 Gb/s, not 800 Gb/s.
     - medium
     - None. The clock and the 95% figure are the requirements'.
     - arithmetic only
   * - R2-1
     - Flow 5 with backlog waits in the wheel. A miss on flow 4,101 evicts
       it and cancels its timer, and nothing ever fetches it back, because
       only events, doorbells and commands start a fetch.
     - high
     - Evicted flows with backlog, inflight or a probing path are recorded
       in a bitmap of one bit per ID and fetched back in rotation within
       the bound the specification states.
     - ``model`` (spill model, S8, without the time bound);
       ``spill_fetch_back`` at the top (one recorded flow, fetched back 498
       cycles after its write-back); the bound with 1,024 recorded flows is
       not measured
   * - R2-2
     - With per-event byte counts, each lost or rejected ACK leaks its bytes
       into G - C for good, and a 64 KB window closes after about 16 losses.
     - high
     - Feedback carries a cumulative per-path byte position. C moves to it,
       never backward and never past G, so the next ACK repairs a lost one.
     - ``top_badfb`` (20% of ACKs dropped: the window stays open and ends
       4.5% above the clean run; a lost tail of ACKs still needs the timers, a
       known issue)
   * - R2-3
     - A path quiet for one RTO gets a grant, and the next timer op sees a
       progress time 2 ms old and declares a timeout 5 us after the send.
     - high
     - GRANTED carries the time of the grant that found the path empty, and
       expiry runs from the later of that time and the last progress.
     - ``top_quiet_path`` (fails until the timers are built)
   * - R2-4
     - Stale nodes are not freed in ticket order, so a stale count of at
       most three does not protect the oldest ticket, which the fourth
       reschedule revives.
     - high
     - A per-slot mask of tickets held by nodes still in the wheel. A
       reschedule is refused while the next ticket's bit is set.
     - ``wheel_directed`` (ticket wrap)
   * - R2-5
     - After a reset, a late ACK for a spilled flow fetches its old record
       and revives a flow software never created.
     - high
     - An on-chip state table for every flow ID (absent, live, failed),
       cleared by the init sweep and checked before any fetch. No port
       accepts a transfer before the sweep ends, and the host port is
       reset with the engine.
     - ``model`` (spill model, S11 to S13); ``spill_after_reset``,
       ``spill_s11`` and ``spill_s13`` at the top
   * - R2-6
     - A late doorbell moves the producer count back, and the backlog
       becomes about 4 GB.
     - high
     - The doorbell path keeps its own copy of the count and writes only a
       count that is ahead as a signed difference.
     - ``db_alias``, ``db_direct``, ``top_doorbell_dup``

Findings on the built design
----------------------------

These cases came from reading the built RTL and its measured results.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - B-1
     - The host master held every beat until its address was accepted. A
       slave that waits for WVALID before it raises AWREADY, as AXI4
       allows, never accepts the burst, and the ring and spill stop.
     - high
     - Beats go from the cycle after their address is first presented, in
       address order, and never wait for AWREADY.
     - ``hmem_aw_after_w``, ``hmem_w_first``, ``hmem_slow``, ``hmem_fast``,
       ``hmem_random``
   * - B-2
     - 4,096 flows armed together under full feedback load: at one timer op
       in 16 slots a check came 33,824 cycles after its deadline, past the
       8,192-cycle slack.
     - medium
     - Timer ops take one slot in 2 while the sweep waits or a path op
       waits, and the specification states the bound met at any load
       (``TimerBound``).
     - ``rto_paths8``, ``rto_paths1`` (phase 6)
   * - B-3
     - With ``probe_ns`` below ``rto_ns`` the first probe left one
       ``rto_ns`` after a path failed, because the check that found the
       path due re-armed at ``t32 + cap``.
     - medium
     - A check that finds a path due re-arms within ``pcap``, the least
       probe interval.
     - ``rto_paths8``, ``rto_paths1`` (phase 7)
