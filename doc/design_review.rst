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
     - Destroy and evict leave the node to be judged when it pops. A node is
       live only while it is the newest node of its slot, so a stale node
       never becomes live again, and a pool rule refuses reschedules that
       would leave a first insertion without a node (see R2-4).
     - ``wheel_directed`` (many reschedules, pool rule, churn), ``top_churn``;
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
       ``spill_fetch_back`` at the top (one recorded flow, fetched back 7,941
       cycles after its write-back, most of it the evicting flow's
       residency); ``spill_fetch_back_many`` with 1,024 recorded flows
       (64,745 cycles at most, bound 81,920)
   * - R2-2
     - With per-event byte counts, each lost or rejected ACK leaks its bytes
       into G - C for good, and a 64 KB window closes after about 16 losses.
     - high
     - Feedback carries a cumulative per-path byte position. C moves to it,
       never backward and never past G, so the next ACK repairs a lost one.
     - ``top_badfb`` (20% of ACKs dropped: the window stays open and ends
       5.4% above the clean run; a lost tail of ACKs still needs the timers, a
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
     - The tickets were replaced by the newest node of each slot, kept in
       one RAM copy per reader. Every insertion takes a node from the free
       list, so no number of reschedules brings an old node back. This
       replacement has not had a review of its own.
     - ``wheel_directed`` (many reschedules)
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
   * - I1
     - Flow 4,101 is installed into slot 5 with a held doorbell. The grant
       lane's install sets attention at once, and the first grant reads
       PARAM_PATH before the event lane's install ops have written it, so
       it carries flow 5's entropy.
     - high
     - The grant lane's install op issues only after the event lane's last
       install op has written PARAM_FLOW ("Install sequence").
     - ``model`` (install model, ``GRANT_WAITS_FOR_PUBLISH``);
       ``top_spill_alias`` (entropy of every grant after each install)
   * - I2
     - With the grant lane waiting for that publish, a parked ACK of flow
       4,101 replays behind the install ops and reads flow 5's GRANTED
       entry, and is rejected for bytes. A timer check that the install's
       re-arm makes due at once reads it the same way.
     - high
     - The spill unit completes the last install beat, and starts the
       replays, only once the grant lane's install has retired. From the
       last install op until then the event lane holds every other op of
       the slot.
     - ``model`` (install model, ``SLOT_FENCE`` and
       ``REPLAY_AFTER_INSTALL``); ``spill_s3``; the timer case has no test
       at the top
   * - I3
     - Flow 5, paced at 100 Mb/s, is evicted while its wheel node waits
       about 126,000 cycles for the next pop, and flow 4,101 is installed.
       If the install kept the node without attention, flow 4,101 would
       wait for that pop.
     - medium
     - The install keeps the node and reschedules it to the installed
       flow's own due time. An attention op alone does not, because it
       compares against the restored due, not the node's.
     - ``top_spill_scheduled``

Findings on the built design
----------------------------

These cases came from reading the built RTL, its measured results and the
specification written with it.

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
   * - B-4
     - In the 8-path build a create issues eight micro-ops back to back and
       no timer op comes between them. With creates waiting, feedback can
       get as little as one slot in 11 rather than one in 2, and every create that issues
       while a timer op is owed holds it up to seven cycles more, which
       ``TimerBound`` did not count.
     - medium
     - The specification now states that a create is never split, that
       waiting feedback keeps one slot in ``Paths`` + 3 while creates wait,
       and that each create adds ``Paths`` - 1 cycles to ``TimerSlack`` and
       ``TimerBound`` (82,172 cycles at 4,096 flows, eight paths and one
       create in 150 cycles). The arbiter is unchanged.
     - ``rto_paths8``, ``rto_paths1`` (phase 8). ``TimerSlack`` with
       creates has no test, because phase 5 issues no commands.
   * - B-5
     - One profile with ``rto_ns`` 1 ms and ``probe_ns`` 4 ms, and a path
       that fails at t with no other path in flight. Checks that find no
       path due re-arm within ``cap``, so they come near t + 1, 2 and 3 ms
       before the probe check at t + 4 ms, where the specification promised
       no extra check for ``probe_ns`` at or above ``rto_ns``. Even with
       ``probe_ns`` equal to ``rto_ns`` the check at a re-arm within
       ``pcap`` comes before the next deadline of the path that the timer op
       failed or timed out.
     - low
     - The specification now lists the checks that find no path due and
       when each arises, with the example above. The RTL is unchanged.
     - none. The model of ``rto_paths8`` and ``rto_paths1`` applies the
       same re-arm rules and flags only checks before them, and the
       top-level scoreboard keeps no model value for ``COUNTER[32]``.

Review of the changed specification
-----------------------------------

The changes to the spill install order, spill residency and bounds, the grant
lane's attention handling, the wheel's live-node state, the host master's
write channel and the timer share were given, as specification text only, to
a reviewer who had no part in them. B-4 and B-5 above came from that review.
The other findings follow. A row whose fix is not made says so, and each such
row is in the README's known issues.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - C-1
     - Slow flows (100 Mb/s, 64 KB quantum, a node waits up to 2.01 M
       cycles) churn through spill. Every install into a slot that still
       holds the evicted flow's node reschedules it, and the stale node
       stays until its own due, so installs use up the pool margin. Once the
       margin is 0 the next install's reschedule is refused, and the
       installed flow, with backlog and a healthy path, waits for the old
       node's due, up to about 5 ms.
     - high
     - A refused reschedule is now kept for its slot and retried by the
       slot's attention op once the wheel has gone 256 cycles without a
       refusal. "Refused reschedules" states the bound from an install or
       create to its first grant: 320 cycles after the last refusal once the
       wheel has room, and never later than the old node's due. The retry
       wait stands in for the margin, which the grant lane cannot see.
     - ``sched_model_refused`` (wheel contract model); no top-level test
   * - C-2
     - Flow 4,101 generation 3 is in host memory with a held doorbell of
       count 8,192. A late doorbell of generation 2 with a count ahead as a
       signed difference replaces the held count. At the install its
       generation does not match, it is rejected, and the 8,192 bytes are
       never applied, so the flow goes idle with work posted.
     - high
     - A fetch entry holds the count of the generation of its first held
       doorbell and merges only doorbells of that generation. A doorbell of
       another generation waits at the head of the stream until the install
       has finished step 3 and then goes to the doorbell path, which applies
       or rejects it by generation ("Misses and parking", "Host errors").
     - ``spill_cases`` (held generation case) and ``spill_held_gen``, both
       failing on the design before the fix
   * - C-3
     - Flow A becomes healthy while flow B waits 12,600 cycles ahead with a
       gap fall pending. B's attention op holds class choice for 4 cycles
       during A's wait, and A's data grant comes 21 cycles after A became
       healthy, against the 19 stated.
     - high
     - The data-grant bound now counts holds of class choice by attention
       ops of other flows, at most two of 4 cycles, so it is 27 cycles with
       them ("Data-grant bound"). The RTL is unchanged.
     - ``formal-grant_failover`` covers one flow only; ``top_grant_bound``
       passes the two-flow case (worst 11 cycles)
   * - C-4
     - Under spill churn of backlogged flows an evict or install of a
       scheduled slot comes every 10 to 20 cycles, and each owner op is
       followed by an 8-cycle turn, so a waiting attention op never issues.
       A 100 Mb/s flow's probe request then waits about 126,000 cycles for
       its own pop.
     - medium
     - After each owner op a waiting attention op on a flow in the wheel goes
       before the next owner op. "Attention server" says the server stays on
       a candidate that cannot issue, except a kept reschedule during its
       retry wait, and bounds the attention op at 64 cycles and a probe
       request of a flow in the wheel at 96 cycles to its probe grant.
     - ``sched_path8_churn`` (modifies of scheduled flows back to back)
   * - C-5
     - A miss beat for slot 5 waits behind a modify of one off-chip flow of
       slot 5, and a modify of another off-chip flow of slot 5 takes the next
       entry first. The beat waits 21,856 cycles where the derivation adds
       10,640 per further command, and repeated modifies of that slot hold
       ``s_fb`` as long as they go on.
     - medium
     - The miss bound now holds only while no further command arrives. Each
       further command of the miss's own slot adds one ``T_cmd`` and each
       command of another slot one ``T_turn``, and back to back commands of
       one slot hold the beat as long as they go on ("Misses and parking").
       The RTL is unchanged.
     - none (no test sends further commands of the slot of a waiting miss)
   * - C-6
     - The write-back terms of ``T_fetch`` allow 16 beats, but all write-backs
       share the W channel with the ring one burst at a time, so the last
       beat can leave after 136 cycles. With every term at its maximum the
       miss bound is 55,064 cycles, not 53,264.
     - medium
     - The write-back terms of ``T_fetch`` use W = 256 cycles, the bursts of
       all 8 write-back entries each after one ring burst of 16 beats, with a
       write beat taken in every cycle. The finding gave 136 cycles per term
       without its derivation, and the term here is 120 cycles longer. ``T_fetch`` is 10,848, ``T_turn``
       11,360, ``T_cmd`` 34,656 and the miss bound 56,864 cycles. W assumes
       that no write-back entry goes ahead of the same write-back twice,
       which the write-back source's pick by lowest entry does not ensure,
       and counts no idle cycles between bursts.
     - ``spill_cases``, ``spill_random``, ``spill_traffic_small`` and
       ``spill_traffic`` check misses and commands against the new figures;
       no test comes near them
   * - C-7
     - Two flows of one slot with 122 recorded flows between their IDs and
       2,000 above: the scanner pass is about 144,000 cycles, so the share of
       time on chip is 5.7%, against the 11.2% stated, which leaves the pass
       out.
     - medium
     - The share is derived with the scanner pass P(m) under the fetch-back
       bound's conditions, and stated for two flows of a slot only: at least
       R / (2 (2R + P(m))), 22.0% with no other flows recorded and 1.1% for
       the case of the finding ("Fetch-back"). Deriving it showed that with
       more than two flows the scanner takes whichever recorded flow of the
       slot its pass reaches when the mark ends, not the next in ID order, so
       the specification now states no share per flow for them. The RTL is
       unchanged.
     - ``spill_cases`` and ``spill_residency`` check the two-flow share with
       no other flows recorded; the case with other recorded flows has no
       test
   * - C-8
     - An install's residency mark written in the first cycle of a period
       meets the clear of the same bank. If the clear wins, the new flow has
       no mark and may be evicted at once. If the set wins, a mark lasts R + 1
       to 2R cycles, not R to 2R - 1.
     - medium
     - The set wins. A bank is cleared in the first cycle of its period, a
       mark made in that cycle is kept, and a mark is seen by the scanner
       for R + 1 to 2R cycles after it is made ("Fetch-back"). The scanner
       now clears a bank in the first cycle of its period rather than in the
       last cycle of the one before.
     - ``spill_cases`` (residency edge case: a mark made at period count 0
       is still set 2R cycles later and clear one cycle after)
   * - C-9
     - Each reader addresses its live-node copy in the cycle of the node it
       emits, so the transfer walk's node select drives the address pins of
       32 macros. Full-size synthesis has that path at -2,094.5 ps.
     - medium
     - Not made. A registered copy of the select per macro group, or a read
       stage, with the forwarding window restated. A version that formed the
       read address from flops met timing on this path (+906.6 ps) but left
       the wheel worse as a whole, so it was not kept (synthesis notes,
       "Calendar wheel at full size").
     - ``make synth SYN_BLOCK=atr_wheel`` (the miss is in the README)
   * - C-10
     - "Fetch, evict and install" let doorbells go straight to the doorbell
       tables once the flow is installed, while "Install sequence" holds them
       until its step 3 ends, so the two give different outcomes for a
       doorbell between those steps.
     - low
     - "Fetch, evict and install" now says doorbells go to the tables from
       the end of step 3 of "Install sequence" on, which the RTL follows.
     - none

Review of the spill and telemetry changes
-----------------------------------------

The changed specification text of the spill scanner's residency, the bounds
of "Misses and parking" and "Fetch-back", the held doorbell generation and
the telemetry beat ages was given to a reviewer, who read the RTL only to pin
down terms. The rows keep the review's numbers.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - D-1
     - Three backlogged flows share slot 7 and only the scanner swaps them.
       Marks end at fixed phases, so the scanner can stand at the same point
       at every mark end and take two of the flows in turn and never the
       third, against the fetch-back bound that the same section states.
     - high
     - Each slot holds a reservation (valid and the 4-bit tag, 4,096 x 5
       bits in a 16-word RAM read with the bitmap word). The first recorded
       flow of the slot that a look passes over for residency, or skips
       because the slot is being fetched for another ID, reserves the slot,
       only the reserved tag can then be taken, and any clear of its bitmap
       bit releases it. The flows of a slot are taken in cyclic ID order.
       "Fetch-back" states the minimum time on chip per flow for n flows and
       the bound k (2R + P(m)) for a slot with k recorded flows.
     - ``spill_cases`` (residency with 2, 3 and 8 flows on one slot: every
       flow's time on chip against the stated minimum, and the install
       order against cyclic ID order); ``spill_residency`` checks the grant
       share of every flow of 2 and 8 against the same minimum
   * - D-2
     - 1,024 recorded flows, each take evicts an occupant, every job takes
       J = 64 cycles. The sequencer runs one job at a time, so the jobs alone
       take 131,072 cycles against the 73,728 allowed, and an evict can also
       wait for a write-back entry, which the conditions did not bound.
     - medium
     - P(m) = (2J + 8) m + 2J + W + 2L + 512, which is the proposed
       formula with one write-back entry's turn (832 cycles) at the start of
       a pass, and "every write-back answered within L" is a condition.
       The 8 cycles per flow are two looks of two cycles and two bitmap
       updates that each cost the scanner at most two cycles.
     - ``spill_cases`` (S8, fetch-back latency against 149,248) and
       ``spill_fetch_back_many`` (1,024 flows against 149,248); the
       residency cases of D-1 use P(m) in their minimum
   * - D-3
     - With m = 1,024 the new P(m) implied a bound of 90,624 cycles while the
       next paragraph stated 81,920, and the testbenches checked 81,920.
     - medium
     - The bound is stated once, k (2R + P(m)), which is 149,248 cycles for
       a flow alone in its slot's rotation among at most 1,024 recorded
       flows, and the constants of both testbenches are taken from it.
     - as D-2
   * - D-4
     - The write-back source took the lowest entry whose rows were in, so
       entry 7 could be passed over for as long as misses kept evicting,
       and its flow's miss had no bound. W also left out the cycles between
       bursts.
     - medium
     - The write-back source picks by rotation from the last burst sent, so
       a write-back waits for at most 7 others, and the assumption sentence
       is gone. The text notes that ring and trace bursts are one beat, so
       the ring allowance covers the idle cycles between a pair of bursts.
     - ``spill_cases`` and ``spill_random`` (every miss against 56,864
       cycles); no test holds one write-back entry behind refilling others
   * - D-5
     - TEL_SAMPLE 2 is written at cycle 200, the beat at 201 is parked and
       the beats at 202 and 203 are accepted. The rule "in beat order" puts
       the first trace record on the event of 202, the parked-event rule on
       that of 203 (the RTL). A second case, an event parked across two
       take-overs, gave 4 by one paragraph and 2 by the other.
     - medium
     - "Telemetry" now counts events in the order the engine decides them
       (beat order without the spill unit) and states the parked rule as
       the exception, with the second case as an example.
     - ``tel`` (parked phase against a lane model), ``spill_sample``
   * - D-6
     - An event parked under value 1 replays while a written 2 is in force
       but has not taken over from 4. "In force" meant both the written value
       and the one counted, so the text gave 4 or no value, and the RTL 1.
     - medium
     - "In force" is kept for the write, and the value whose count runs is
       called the current value. The parked event is counted under 1, the
       value that the current one (4) took over from.
     - ``tel``
   * - D-7
     - An event that waits for 2^23 + 1,000 later beats is counted right by
       the RTL, against the text, which gave 2^23 as the limit.
     - low
     - The limit is stated as 2^24 later beats, past which either of the two
       values can come out. No test waits that long.
     - none
   * - D-8
     - Every beat after a write of 2 at cycle 200 is parked until cycle
       10,000, and a write of 8 at 3,000 then keeps 2 from ever counting,
       although the writes are 2,800 cycles apart.
     - low
     - The text now says that with the spill unit the two writes can be up to
       the miss bound apart when the beats after the first are parked.
     - none
   * - D-9
     - A doorbell of the held generation that arrives after install step 1
       would merge into a count already applied, and its count would be
       lost, where "Install sequence" and the RTL hold it until step 3.
     - medium
     - A doorbell of the held generation merges only if it arrives before
       the install starts, and later ones wait as "Install sequence" says.
       Specification only.
     - ``spill_spec_db_install``. Its first runs hung in the test's own wait
       for the second doorbell (a negative offset zero-extended in an
       unsigned compare). With that fixed it passes
   * - D-10
     - A doorbell of another generation in the window between a fetch's
       final failure and the ID becoming failed was "held and discarded" in
       "Host errors" and counted in ``COUNTER[18]`` in "Misses and parking".
     - medium
     - "Host errors" says that a doorbell of the first held count's
       generation is discarded with that count, and that the second held
       count (D-11), or a doorbell of a third generation that waits, counts
       in ``COUNTER[18]`` once the ID is failed.
     - ``spill_spec_db_fail``, which passes
   * - D-11
     - A late doorbell of another generation for a flow in host memory holds
       ``s_db`` for every flow until that flow's install, while "Doorbells"
       called late doorbells harmless.
     - medium
     - Each fetch entry holds a second count and generation. A doorbell of
       another generation than the first held count merges into the second,
       which goes to the doorbell path as an ordinary doorbell once the
       install has finished step 3, or as a doorbell of a failed ID after a
       failure. Only a doorbell of a third generation still holds ``s_db``
       until the install, within T_fetch under the miss bound's conditions
       ("Misses and parking").
     - ``spill_cases`` (a doorbell of an on-chip flow behind a late doorbell
       of another generation passes while the read is held, and one behind
       a third generation waits), which failed on the design before;
       ``spill_spec_db_fail``, whose first phase now expects the second
       count rejected once and the later first-generation doorbells merged
   * - D-12
     - The mark is made up to one install job before the flow can be
       granted, so a residency gives at least R + 1 - J cycles on chip, and
       the stated 22.0% was 21.7%.
     - low
     - The share uses D = R + 1 - J.
     - ``spill_cases`` (as D-1)
   * - D-13
     - A create passes the command check with its profile valid, a commit
       clears ``valid`` before its op issues, and the text said the flow runs
       "like any flow whose profile is committed invalid later", which no
       section described.
     - low
     - "Profiles" now says that only the command check and the timer's
       ``cap`` read ``valid``, so every op uses the active copy's fields.
     - ``spill_profile_race``
   * - D-14
     - Back-to-back commands of one slot hold a waiting miss, and ``s_fb``
       behind it, for as long as they go on.
     - low
     - A command that completes while the head beat of the event or doorbell
       stream waits for a fetch entry on its slot gives that beat a turn.
       The next command of the slot is not taken up until the beat no longer
       waits, so at most one command of the slot completes during the wait
       ("Misses and parking"), and a held command gets one T_turn more
       ("Commands with spill").
     - ``spill_cases`` (200 modifies of one slot offered back to back at the
       unit during a miss of that slot)

Review of the grant-lane and path-unit changes
----------------------------------------------

The grant-lane text of the specification ("Probe requests and gap falls",
"Attention server", "Refused reschedules", the new row of "Holds of class
choice", "Path unit" and step 3 of "Install sequence") was given to a
reviewer who had no part in it. The reviewer worked each case by hand against
the text and the RTL, and ran nothing, so the cycle figures of the cases are
reasoned. The findings follow. A row whose fix is not made, in full or in
part, is in the README's known issues.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - E-1
     - With a pop every clock, an owner op that reaches the lane at cycle 61
       of an attention op's wait still goes first (no owner op had issued
       since the last attention op), holds class choice for 12 and is
       followed by the 8-cycle pop turn, so the attention op issues near
       cycle 81, not within 64.
     - medium
     - The rule is kept and the bound restated with its derivation ("Attention
       server"): 63 + 12 + 8 + 1 = 84 cycles from the server's last find, 64
       when no owner op goes first. The figures built on the 64 (probe bound,
       retry interval) are derived again.
     - none for the 84-cycle case; ``sched_path8_churn`` checks the probe
       bound under back-to-back modifies with no flow due
   * - E-2
     - With the pool full, the reschedule of a touch for a probe request is
       refused and kept, so the probe grant of a flow 1.9 M cycles ahead waits
       at least for a retry, and while the pool stays full for the node's
       own due. The 96-cycle bound named none of the conditions that exclude
       this.
     - medium
     - The 96 now also requires a node to spare and no kept reschedule
       (of any slot, since a fresh touch is kept while any is), and its parts are given (70 cycles with no flow due). The
       refused case is stated: the probe grant goes at the early pop of the
       first retry the wheel takes, within 19 cycles of that take, or at the
       node's own due.
     - ``sched_path8_churn`` (accepted case); ``sched_model_refused_busy``
       (refused case, probe grant 11 cycles after the take)
   * - E-3
     - (a) Every refusal restarted the 256-cycle wait, so fresh touches
       refused every 200 cycles kept a refused create from ever being
       retried, and a freed node went to the next fresh reschedule. (b) The
       stated 256 to 320 left out the scan, the wheel's take and any
       attention op served ahead.
     - medium
     - (a) In the RTL a refusal now starts the wait only when no other
       reschedule is kept or when its slot already has a kept one (a refused
       retry). With that change alone the new test showed a second fault.
       The server passed over kept slots during the wait, so the pointer was
       wherever the wait ended, and the kept create got none of 12 retries.
       The scan now hides kept slots during the wait, and retries go in slot
       order from the last slot served. Attention ops served between retries
       still move that point, so a kept reschedule can still be passed by
       (the 16 kept gap falls of the test got no retry while the stream
       lasted). Both are now made in the grant lane, with the wheel's pool
       rule unchanged. Kept slots are retried in slot order from a retry
       pointer that only retries move, so each is retried within K retries
       for K slots kept during its wait. While any reschedule is kept, a fresh
       one is kept at once without reaching the wheel, so a freed node goes
       to a retry. A kept slot whose retry finds the pool at its margin still
       waits a full round, and its wait is still bounded only by its node's
       due. (b) The interval is 331 cycles with a pop every clock, plus 20
       for an owner op that goes first and 87 for each attention op served
       ahead.
     - ``sched_model_refused_stream`` (a kept create and 16 gap falls kept
       behind it, every kept slot retried within 17 retries, no fresh
       reschedule handed to the wheel while one is kept; it fails on the RTL
       before the round-robin change); ``sched_model_refused_busy`` (331
       with a pop every clock); ``sched_model_refused`` checks 256 to 320
       with no flow due.
   * - E-4
     - The 320 cycles given for a refused create's first grant were the
       latest issue time of the retry, not the grant, and the proviso named
       only kept reschedules as taking the freed node.
     - medium
     - The text now gives the wheel's take of the retry within 331 cycles of
       the refusal that last started the wait, under the stated conditions and with any other
       reschedule able to take the node first, and the first grant as
       "Data-grant bound" gives from that take.
     - ``sched_model_refused``, ``sched_model_refused_stream``
   * - E-5
     - Step 3 of "Install sequence" and its example moved the previous
       occupant's node to the installed flow's own due, while "Refused
       reschedules" and the RTL move it to now.
     - medium
     - Step 3 and the example now say the node is moved to now and its pop is
       decided as usual, an early pop reinserting the flow at its own due.
     - ``sched_model_refused`` checks the first grant of a kept install, not
       the node's due
   * - E-6
     - The text said the server stays on the slot it found, but the scan looks
       again from the pointer every cycle, so a bit set later below the
       candidate is served first and the first candidate waits again.
     - medium
     - The text now describes the scan as it is, states the 84 from the
       server's last find, and gives the worst case, (d + 1) x 87 cycles for a
       bit with d slots between the server's point and its own. The candidate
       is not registered in the RTL.
     - none
   * - E-7
     - The text did not say whether an install restores the ``probe_seq``
       last sent, so an evicted probing flow might send a second probe grant
       for the same request after its install.
     - medium
     - "Path choice" defines the path-choice row as the credit and the
       ``probe_seq`` last sent for each path, and "Records" and "Probe
       grants" say both travel in the record and are restored at install, as
       the RTL does.
     - ``sched_path8_spill`` round-trips the grant-lane bits of a record;
       no test sends a probe request across an evict
   * - E-8
     - The owner-op rule read as a circular wait, each side waiting for the
       other.
     - low
     - Reworded as turns: an owner op that arrives while no owner op has
       issued since the last attention op goes first, and after any owner op
       the found attention op goes before the next one.
     - none
   * - E-9
     - A kept reschedule also ends when the wheel takes a create or install of
       the slot, which the text left out.
     - low
     - Added: it ends when the wheel takes a reschedule of the slot (a retry,
       or a create or install) or when the slot's node pops.
     - none
   * - E-10
     - The longest node wait was given only at 100 Mb/s, while ``rate_min``
       has no lower clamp and the old node's due comes from the previous
       flow's profile.
     - low
     - The wait is given at the smallest ``rate_min`` among the previous
       flow's profiles, with 2.01 M cycles at 100 Mb/s as the example and
       16.8 M cycles at the saturated gap. The reviewer proposed capping it
       by the wheel's reach, but the wheel keeps a node's true due beyond its
       coarse horizon, so no cap applies.
     - none
   * - E-11
     - "Path unit" said the two halves meet only in the published tables, but
       a probe request or recovery also sets the flow's attention bit, and a
       recovery clears ``probing``.
     - low
     - Both added as proposed.
     - none
   * - E-12
     - "Path unit" used internal stage names (modify A, S1 to S5) that the
       interface specification does not define.
     - low
     - The module and stage table moved to the grant-lane notes ("Path unit
       modules"). The table of shared fields stays.
     - none

Review of the evict order, the miss turn and the kept-reschedule order
----------------------------------------------------------------------

The changed text of "Misses and parking", "Fetch, evict and install",
"Commands with spill", "Attention server" and "Refused reschedules" was
reviewed against the requirements and the rest of the specification only.
Neither the RTL nor the tests were read and nothing was run, so every cycle
figure below is reasoned from the specification's own numbers. The Fix column
says what was changed since.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - F-1
     - The turn rule names one waiting beat, but both stream heads can wait
       on the same slot. Let modify C1 of ID 12293 run in slot 5, with modify
       C2 of ID 5 next, and let the event head (ID 4101) and the doorbell
       head (ID 8197) both wait for a fetch entry on slot 5 when C1 completes
       at cycle c. If both beats have the turn, the event takes its entry by
       c + T_turn, the doorbell waits for that entry to end (one more T_turn)
       and C2 is held until c + 2 T_turn, so it completes up to T_cmd + 2
       T_turn = 57,376 cycles after reaching the unit, against 46,016. If
       only one has it, C2 is taken up once the event has its entry, the
       doorbell waits through C1 and C2, two commands of its slot complete
       during its wait, and its install comes up to 2 T_cmd + 2 T_turn +
       T_fetch = 102,880 cycles after its beat (C1, the event's take, C2, a
       free entry and its fetch), against 56,864.
     - high
     - Both heads take the turn, as the RTL already did. The next command
       of the slot is not taken up until neither waits. The specification
       now gives the held command T_cmd + 2 T_turn = 57,376 cycles, the first
       head 56,864 and the second head T_cmd + 2 T_turn + T_fetch = 68,224.
     - ``spill_cases`` (``case_turn_both``: 200 modifies with both heads
       waiting, one modify during each miss, worst held modify 220 cycles)
   * - F-2
     - The evict text orders only doorbells that the spill unit has passed
       on, and holds every doorbell from the evict job's residency read
       until the doorbell path takes the evict. It does not say what becomes
       of a doorbell of the occupant that was found on chip before that read
       and is passed on after it. Let a doorbell of flow 5 raising its count
       by 4,096 be found on chip in the cycle in which the evict job for the
       miss of flow 4101 reads slot 5's residency. It is held, passed on
       after the doorbell path has taken the evict and issued after it, so
       its count is not in the record (step 1). The doorbell path then either
       writes it into the slot's entries, which flow 4101's install
       overwrites, or rejects it because the slot holds no live flow 5. If it
       was flow 5's last doorbell, those 4,096 bytes are never granted.
     - high
     - A doorbell held in the lookup takes its flow's residency again every
       cycle, including that cycle's write, so one of the occupant found on
       chip before the read is looked up again as off chip once the evict is
       taken and goes to a fetch entry. The RTL already did this. Stated in
       "Fetch, evict and install".
     - ``spill_cases`` (``case_evict_order``: 94 offsets, two doorbells held
       across the evict, none lost)
   * - F-3
     - Keeping every fresh reschedule while one is kept costs each move two
       attention ops (the fresh op and its retry), about 67 + 75 = 142 cycles
       of the server with a pop every clock, where a move handed to the
       wheel costs about 67. Let 4,096 flows in the wheel each make one probe
       request or gap fall every 409,600 cycles, one move per 100 cycles in
       all, which the server meets while nothing is kept. After one refusal,
       with stale pops freeing nodes from the next cycle on, the kept set
       grows by about one slot per 200 cycles and does not drain while the
       load lasts. It levels at 1,000 to 1,200 kept slots, with a probe grant
       140,000 to 170,000 cycles after its request, although the wheel has
       nodes to spare throughout. The text does not state that the kept state can
       outlast the refusal that started it.
     - medium
     - Fixed in the RTL and "Refused reschedules". A fresh reschedule is kept
       without reaching the wheel only while a reschedule is kept and the
       wheel's last answer was a refusal (and in the cycle after a handover).
       Once the wheel takes a retry, fresh ones go to it again. The lane
       needs no count of the wheel's nodes. With a node to spare at every
       retry after the last refusal at r, the first retry is taken by r +
       438 and K slots kept then are all taken by r + 438 + (K - 1) x 95,
       whatever the rate of moves.
     - ``sched_model_refused_load`` (one refused gap fall, then one every
       100 cycles over 32 flows with a pop every clock: kept set empty 416
       cycles after the refusal, bound 913, no slot kept after). It fails on
       the RTL before the fix: 14 slots kept, 23 fresh reschedules kept
       after the first take, kept set not empty 4,014 cycles after the
       refusal.
   * - F-4
     - K is at most ``Flows``, so the last row of the retry table allows
       4,096 x 331 = 1,355,776 cycles (about 3.5 ms at 384 MHz) while the
       wheel refuses. ``probe_seq`` is counted modulo 4. With ``probe_ns`` of
       500 us (192,000 cycles) a probing path whose flow is kept, with its
       node due 2.01 M cycles ahead (100 Mb/s, 64 KB quantum), gets
       requests at t, t + 192,000, t + 384,000 and t + 576,000, and the
       fourth brings ``probe_seq`` back to the value last sent. The retry's
       early pop near t + 1.3 M cycles then finds no pending probe, so four
       requests make no probe grant, against "Probe grants" (requests that
       reach the grant lane before the first is sent make one probe grant),
       and the failed path's recovery (use case 4) waits for a fifth
       request. The node's own due (up to 16.8 M cycles) allows the same
       before this change.
     - medium
     - Stated in "Probe grants": ``probe_seq`` counts modulo 4, every request
       needs a decision of the flow within three probe intervals, and a
       kept move can exceed that, so a probe can then be lost until the next
       request. The RTL is unchanged.
     - no test
   * - F-5
     - The first-grant rule gives 331 cycles from the refusal that last
       started the wait "when it is the only kept reschedule". Let A be
       refused at cycle 0, an install on slot C be kept at cycle 5 without
       reaching the wheel, and two stale pops free nodes at cycles 10 and
       11. A's retry takes a node by cycle 331, after which C is the only
       kept reschedule, and C's retry reaches the wheel by 331 + 75 = 406,
       not 331. A reschedule kept in the cycle after an accepted hand-off
       has no refusal to measure from, and no row of the retry table covers
       it.
     - medium
     - Stated as proposed in "Refused reschedules": 331 + 75 x j cycles
       after the refusal, with j the slots kept ahead in retry order, and a
       row for a reschedule kept in the cycle after a handover (75 cycles
       from its keep, no other slot kept).
     - ``sched_model_refused`` (four kept creates in turn) covers j up to 3
       with the wheel taking every retry. The row without a refusal has no
       test.
   * - F-6
     - The 96-cycle probe bound requires a node to spare and no kept
       reschedule at the publish, but the owner op that may go first can
       use that node. Let the wheel have exactly one node to spare at the
       publish of flow B's request, and let a create on slot C, which still
       holds a node of its previous flow, go first. Its reschedule takes the
       node, and B's move is refused about 32 cycles after the publish (3 +
       21 + 7 + 1) and kept. B's probe grant then waits for the early pop of
       a retry that comes after the 256-cycle wait. It comes more than 288
       cycles after the publish, by 382 when a node frees in time, and
       otherwise at B's own due.
     - medium
     - Stated in "Attention server": the 96-cycle bound needs a node to
       spare when the wheel takes the flow's new node, which two nodes to
       spare at the publish ensure.
     - no test
   * - F-7
     - "Refused reschedules" lists a touch among the fresh reschedules, but
       the term is defined nowhere in the specification. Step 3 of "Install
       sequence" still says the install's reschedule is kept only when the
       wheel refuses it, while "Refused reschedules" now also keeps it
       without reaching the wheel whenever another reschedule is kept.
     - low
     - Fixed as proposed. "Refused reschedules" defines a touch as an
       attention op that moves a node, and step 3 of "Install sequence"
       names both ways of keeping.
     - none
   * - F-8
     - After the wait the retry slot's bit is only made visible to the scan,
       whose point has moved on meanwhile. Let slot 100 be the only kept slot,
       refused at cycle 0, and let the server serve a wake of slot 200 during
       the wait. At cycle 256 the scan looks from 201, and with doorbell wakes
       setting the bits of slots 201 to 4,095 and 0 to 99 as it goes (one
       doorbell a cycle over idle flows, as in use case 1), up to 3,995 ops
       of 87 cycles, 347,565 cycles in all, go ahead of the retry. A refused
       retry starts the next wait, during which the point can pass the next
       retry slot again, so each of the K retries can cost a full turn of the
       scan. At K = 4,096 that exceeds the longest node wait (16.8 M
       cycles), so the node's own due is the only bound left. The table's figures name the condition (no other attention bit)
       but not that one turn of the scan is added per retry.
     - medium
     - Fixed in the RTL as proposed. Once the wait is over the scan sees the
       next retry's bit alone, so the retry is the server's next candidate,
       and it does not move the server's point. A retry reaches the wheel
       within 331 + 87 + 20 = 438 cycles of the refusal whatever other bits
       are set.
     - ``sched_model_refused_scan`` (slot 100 kept, 156 touches of slot 200
       and of 201 round to 99 meanwhile: every retry 269 cycles after the
       refusal before it, bound 438). It fails on the RTL before the fix: no
       retry in the 1,812 cycles after the refusal.

Review of the deficit floor, the retry order and the second held count
----------------------------------------------------------------------

Three changes were reviewed as specification text against the requirements
and the rest of the specification:

* the floor of a class deficit ("Class choice" in the grant-lane notes), with
  the paragraph on freeing stale nodes in "Probe requests and gap falls";
* the kept reschedules ("Refused reschedules", "Attention server", "Probe
  grants" and the answers to rows F-3 to F-8);
* the second held doorbell count ("Doorbells", "Misses and parking", "Host
  errors") and the restated "Latency", with the verification rows that go
  with them.

Their diffs against the base were read three times while they were written,
the last time at commits fd7d13d, b2aa228 and 3ece521. The later readings
found results and proof runs added but no change to the specification text
reviewed here. Neither the RTL nor the tests were read, and no test,
simulation or proof was run, so every cycle and byte figure below is reasoned
from the specification's own numbers. The requirements give no figure for
fairness between classes, so the class cases are measured against the
quantum ratio that ``sched_drr`` checks to 1%. No fix is made.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - G-1
     - The requirements ask that an event reach the flow's next wheel
       insertion within 24 cycles. "Latency" now gives the 24 cycles up to
       the decision's retire, and says the insertion can come later by a wait
       in the insertion queue that no section bounds. ``top_probe_offsets``
       saw that wait: three insertions came 4 cycles after a request's
       PARAM_PATH write from decisions that read PARAM a cycle before it. So
       an event whose beat transfers at T - 24 can miss an insertion at T,
       and the figure that meets the requirement is 24 + q for a queue wait q
       the text does not give.
     - high
     - Fixed in the RTL. The queue compares every PARAM_FLOW write, three
       cycles late, with its entries, and an entry whose slot is written
       after its decision's read and by T - 4 is made due at once, so its
       pop reads PARAM again. An early pop now takes the due of the gap it
       reads whichever way it moves. "Latency" states the 24 cycles against
       every insertion with this derivation, and the queue's wait is no
       longer part of it ("Late writes" in the grant-lane notes).
     - ``sched_model_insert_rule`` pairs every insertion with its
       decision's PARAM_FLOW read and checks the gap read against the
       writes of its slot (the last one at T - 4 or earlier, or a later
       one), with gap writes placed 1 to 24 cycles after a gap fall that
       moves the node and the wheel holding insertions back on 30% of
       cycles. It fails on the RTL before the fix (5 of 559 insertions) and
       passes after it. ``top_insert_latency`` makes the same check at the
       top against the reference model's gaps and event beats. On the fixed
       RTL it passes, with 4,257 insertions checked over 400 trials and 17
       early pops made due at once by a late write of their slot (README,
       "Known issues")
   * - G-2
     - Flow 4101 (slot 5, generation 3) is in host memory with a record count
       of 4,096. A late doorbell of generation 2 (12,288) arrives first and
       is the first held count, and one of generation 3 (8,192) is the
       second. Step 1 rejects 12,288 by generation, step 3 ends at cycle c,
       no event is parked, so the entry ends at c. A doorbell of flow 8197
       waits at the head of the doorbell stream for an entry on slot 5, takes
       it at c + 1, and the evict of flow 4101 starts. The text places the
       second count only after step 3 and ahead of later doorbells of its
       flow. It does not place it before the entry ends, or ahead of the
       stream head, or in the doorbell lookup that looks a held doorbell up
       again after an evict (F-2). If it is passed on after the evict job has
       read the residency, it is held until the doorbell path takes the
       evict, then meets a slot without live flow 4101 and is rejected
       (``COUNTER[18]``). The record is written back with 4,096, and 4,096
       posted bytes are never granted unless another doorbell comes.
     - high
     - The RTL already kept the entry until the second count had entered the
       spill unit's doorbell output (the parked-event server skips an entry
       that still holds one, checked by ``DoneReleased_A``), and the evict
       job's drain empties that output before the evict. "Misses and
       parking" now states this. ``EvictAfterSecond_A`` in ``atr_spill``
       checks that an evict finds no second count of its flow in an entry
       and the doorbell output empty. RTL unchanged.
     - ``spill_spec_db_release`` (the case above at the top level: second
       count out at cycle 13,569, entry freed at 13,572, flow 8197's entry
       taken at 13,573, record written back with 8,192, flow 4101 granted
       8,192 as the model holds, ``COUNTER[18]`` +1 and ``COUNTER[17]`` +2 as
       the model counts). ``spill_cases`` (``case_second_evict``, the same at
       the unit with the doorbell output full when the install ends). Both
       pass. With the server's skip removed on a copy of the tree,
       ``spill_cases`` fails on ``DoneReleased_A``, and with that assertion
       also removed it fails with a count of 4,096 in the record
   * - G-3
     - While kept slots drain with a node to spare at every retry, the retry
       is the server's only candidate, so no other attention op issues for up
       to K x 95 cycles. Let 1,024 flows at 100 Gb/s with 4 KB budgets keep
       a pop in every clock. Let 3,072 flows at 100 Mb/s with 64 KB quanta be
       granted within 94,000 cycles of each other, so each node waits about
       2 M cycles. Two profile switches halve the gap of 2,048 of them (group
       S) twice. Their 4,096 moves use every node to spare, and the second
       round leaves 2,048 stale nodes due about 1 M cycles after the grants.
       A third switch lowers the gap of the other 1,024 (group K), and every
       move of K is refused or kept at once. The server serves those touches
       only in the 256-cycle waits, about three a wait, so all 1,024 are
       kept after about 113,000 cycles, while their nodes wait until about
       2 M. From about 1 M cycles on the wheel frees S's stale nodes about
       one every 46 cycles, and the drain takes 1,024 x 75 = 76,800 cycles
       (200 us), or 97,280 with an owner op before each retry. A doorbell of
       an idle flow, an ACK of a blocked one and every probe request wait
       that long, which hides a probe request (``probe_seq`` counts modulo
       4) when ``probe_ns`` is below 67 us. K is bounded only by ``Flows``,
       so the stated K x 95 reaches 389,120 cycles (1.01 ms). The base
       design served other bits between retries.
     - medium
     - Fixed as proposed. After each retry the server's own candidate has
       one turn, so a bit waits at most one retry for each op ahead of it,
       (d + 1) x (87 + 95) cycles, and K kept slots drain within 438 + (K -
       1) x 182 of the last refusal. "Attention server", "Refused
       reschedules" and "Probe grants" state the bounds.
     - ``sched_model_refused_drain``: 40 kept slots drain while an idle flow
       gets a doorbell at the first take, its grant within 3 + 95 + 87 + 6 =
       191 cycles. Results are in the README
   * - G-4
     - "Refused reschedules" says a node freed at the margin goes to the next
       retry, so the kept reschedules take such nodes one per retry. But any
       take lets fresh reschedules reach the wheel again. Let slots 10 (a
       create) and 20 be kept with the pool at its margin. The retry of slot
       20 is taken at cycle 0, a stale node is freed at 12, and an install
       on slot 700, whose slot holds a node, issues at 20. Its reschedule
       reaches the wheel near 32 and takes the node, because the wheel's last
       answer was a take. The retry of slot 10 reaches the wheel by 95, is
       refused, restarts the wait and goes to the back of the retry order.
       Under spill churn (an install every 10 to 20 cycles, as in C-4) every
       take can let one fresh reschedule in, so the kept slots get as few as
       one in two of the nodes freed at the margin. E-3's rule that freed
       nodes go to retries now holds only from a refusal to the next take.
     - medium
     - Not fixed. Proposed: state the rule for the span from a refusal to
       the next take only, and count in a kept slot's wait one node taken by
       a fresh reschedule after each take. Keeping creates and installs
       while any slot is kept would restore the rule, but each would then
       cost a retry of up to 95 cycles, which installs every 10 to 20 cycles
       outrun.
     - no test; case: the one above with the wheel contract model freeing
       one node between a take and the next retry
   * - G-5
     - The grant of a wake bypasses class choice, so a class whose grants
       come from wakes gets the attention server's rate whatever its
       quantum. Its charges are excused at the floor, and at every refill
       that finds the class not ready (it drops to 0). Class 0 has
       ``CLASS_QUANTUM`` 2^20 - 1 and always-due flows with 256-byte
       budgets. Class 1 has 256 and flows that each post one 64 KB message
       and go idle. With a pop every clock a wake issues about once in 67
       cycles (a scan of 3, 63 cycles behind pops and its own), so class 1
       takes 978 bytes a cycle and class 0 takes 252. That is 80% against a
       quantum share of 0.02%, for as long as the doorbells come, and the
       floor makes no difference to it. Give class 1 one always-due flow as
       well, so it is ready at refills. Its charges reach the floor after
       about 512 wakes (34,000 cycles), and every later charge is excused,
       978 bytes a cycle without limit in time. Once the wakes stop, that
       flow gets no turn for 2^25 / 256 = 131,072 refills of 4,096 pops,
       about 5.4 x 10^8 cycles (1.4 s), unless the refill rule's "next ready
       class" pops a class without credit, which the text leaves open. With
       all 4,096 flows of one class woken together, 224 MB of the 256 MB
       charged are excused.
     - medium
     - Not fixed. Proposed: put a woken flow on its class ready list due at
       once, so that every data grant goes through class choice and a
       deficit stays between minus the grants in flight and the largest
       quantum, with no floor. Otherwise state the share a class can take
       through wakes and the longest wait of a class at the floor, and say
       whether a refill pops a ready class without credit.
     - ``sched_drr_wakes`` shows that the floor holds but measures no share
       and no wait. No test of the case; case: the two classes above at the
       unit, with class 1's wakes at the server's rate
   * - G-6
     - Whether a data grant may leave before a probe grant is decided by the
       decision's PARAM read, 4 cycles before its retire, against the
       request's PARAM_PATH write. Neither is seen at the ports, and a grant
       leaves "at T or later" with no bound, so from ``m_gnt`` alone a test
       can check that each request gets one probe grant but never that a data
       grant came too early. ``top_probe_offsets`` reads the PARAM read port
       inside the engine.
     - medium
     - Not fixed. Proposed: give the delay from a retire to its grant on
       ``m_gnt`` with ``m_gnt_tready`` high and no grant waiting, and state
       at the ports the window in which a data grant and the probe grant may
       come in either order.
     - ``top_probe_offsets`` (through the internal read port only)
   * - G-7
     - "Class choice", its wake charge and the new floor are given only in
       the grant-lane notes. The interface specification names deficit round
       robin and ``CLASS_QUANTUM`` but no rule of refill, charge or overshoot,
       so the shares of G-5 and the floor's effect, which show on ``m_gnt``,
       cannot be checked from it.
     - medium
     - Not fixed. Proposed: move the rules of "Class choice", with the wake
       charge and the floor, into "Pacing and grants".
     - no test; ``sched_drr`` and both new benches are unit benches
   * - G-8
     - The verification row of ``top_spec_refused`` allows the first grant
       from the start of the coarse period before T's (274,432 for T =
       280,472). The interface text says periods are 4,096 cycles but not
       where they start, so the 274,432 holds only if periods are aligned to
       multiples of 4,096 of ``now``.
     - low
     - Not fixed. Proposed: state that coarse period k spans ``now`` from
       4,096 k to 4,096 k + 4,095.
     - ``top_spec_refused``, whose bound depends on that alignment
   * - G-9
     - "Host errors" still says a final failure discards "its held doorbell
       count" and gives the flow-failed record "the held count" of a failed
       fetch, while an entry now holds two. With a first count of generation 2 (12,288, late) and a
       second of generation 3 (8,192, the live flow), the record carries
       generation 2 and 12,288, and the live count shows only as one more in
       ``COUNTER[18]``.
     - low
     - "Host errors" now says that the record of a failed fetch carries the
       first held count and its generation, which may be a late doorbell's,
       and that the second count is not in it. The example gives the case
       above. RTL unchanged.
     - ``spill_spec_db_fail_late`` (the case above: record of generation 2
       and 12,288, ``COUNTER[18]`` +1, ``COUNTER[17]`` and ``[20]`` +0)
   * - G-10
     - The first-grant bound 331 + 75 x j counts the slots kept ahead in retry
       order without saying when. Fresh touches served during the first wait
       are kept at once and can land ahead. A create on slot 4,000 refused
       at cycle 0 with the retry pointer at 0 has j = 0, touches of slots
       100, 200 and 300 are kept during the wait, and its retry comes near
       331 + 3 x 75 = 556.
     - low
     - Not fixed. Proposed: count j at the first take, or add the touches
       one wait can serve (at most 3 of 87 cycles in 256).
     - no test; case: the one above
   * - G-11
     - "Probe grants" names a kept move as the way a request can go three
       probe intervals without a decision. The scan alone also can. A bit
       with d = 4,095 slots ahead waits up to 4,096 x 87 = 356,352 cycles,
       more than three intervals for ``probe_ns`` below 309 us, with nothing
       kept.
     - low
     - Not fixed. Proposed: state the limit against the attention server's
       bound as well, with the drain of G-3.
     - no test; case: a probing flow idle behind 4,095 set attention bits
       with ``probe_ns`` 100 us
   * - G-12
     - The measured-results rows of ``sched_model_refused_stream`` still
       allow each retry 331 + 3 x 67 = 532 cycles after the refusal before,
       and 17 x 532 = 9,044 for every kept slot, from the time when other
       attention ops went ahead of a retry. "Refused reschedules" now gives at
       most 331 + 87 + 20 = 438 per retry and states 17 x 331 = 5,627 for the
       same 17 slots without those additions. The test's targets are not the
       specification's figures.
     - low
     - Fixed as proposed. The test takes 438 per retry and 17 x 438 = 7,446
       for every kept slot.
     - ``sched_model_refused_stream`` (checks 438 and 7,446)

Review of the late-write compare, the server's turn and the second count
-------------------------------------------------------------------------

Three changes made since commit 82a6fc1 were reviewed as specification text
against the requirements and the rest of the specification:

* the 24-cycle rule from an event to the next wheel insertion ("Latency"),
  with the late-write compare and the early pop that takes the due of the gap
  it reads ("Grant decision", "Probe requests and gap falls", and "Late
  writes" in the grant-lane notes);
* the turn of the attention server's own candidate after each retry
  ("Attention server", "Refused reschedules", "Probe grants", and "Kept
  reschedules" in the grant-lane notes);
* the release of a fetch entry after its second count and the evict job's
  drain of the doorbell output ("Misses and parking"), with the flow-failed
  record of "Host errors".

The diffs of ``doc/interface.rst``, ``doc/sched.rst`` and ``doc/host.rst``
against that commit were read, and the changed sections were read whole with
the sections they rely on. Neither the RTL nor the tests were read, and no
test, simulation or proof was run, so every cycle figure below is reasoned
from the specification's own numbers (the wheel contract model's pop latency
of 2 and insertion to ready of 1, a same-flow round trip of 9 to 10 cycles,
and 384 MHz for times). These cases were worked and hold as written:

* a PARAM_FLOW write in the cycle of a decision's read, which the write-first
  read returns and which the compare, three cycles later, meets before the
  decision's entry is pushed;
* a write to a slot whose queued entry is a reschedule, which is due at once
  already;
* a write more than three cycles before the entry leaves the queue, whose hit
  lands by T - 1, including one in the cycle after the read of an entry that
  leaves one cycle after its push;
* a create or install whose PARAM_FLOW write hits a waiting insertion of the
  slot's previous flow, whose node then pops to a slot with no live flow or is
  moved by the op's reschedule while pops are stopped;
* a second count that meets a full doorbell output while a beat of another ID
  of the slot waits, because the entry is held until the count is out (on the
  order of drain and residency read that H-4 asks the text to state).

No fix is made.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - H-1
     - A node made due at once by the late-write compare is said to pop as an
       early pop because ``v`` is still the decision's. That holds only while
       ``v >> 24`` is still after ``now`` in the pop's S1. Let decision D of a
       flow read PARAM at cycle 106 and retire at 110 with start 100 and
       ``budget x gap`` of 16 cycles, so ``v >> 24`` is 116. An event whose
       beat transferred at 87 doubles the gap, written at 107. D's insertion
       waits behind another flow's reschedule and reaches the wheel at T = 114,
       so T - 24 = 90 and the rule needs the new gap. The compare hits at 110
       and the entry is due at once. The node is ready at 115 and reaches S1 at
       118 at the earliest, where ``v - now`` is negative, so the pop is an
       ordinary one. With ``burst_cycles`` of 2 or more it grants with start
       116 and sets ``v >> 24`` to 148, where the new gap gives no grant before
       132. The grant is paced by a gap older than the 24-cycle rule allows,
       and the flow keeps the 16 cycles it gained. A flow catching up within
       ``burst_cycles``, whose computed due is already before ``now``, meets
       the same case whatever the compare does, because its insertion counts as
       due at once.
     - high
     - Not fixed. Proposed: let a hit also set a flag of the slot that the
       pop's S1 reads beside ``v - now``, so that the pop of a hit node is
       decided as an early pop whatever ``v``, reinserts at
       ``last_start + last_budget x gap`` and clears the flag, and a data grant
       comes only from a pop without it. "Latency" should then state that the
       pop of a node due at once is decided on the gap it reads.
     - no test. ``sched_model_insert_rule`` checks the gap of insertions with a
       computed due only. Case: the one above at the unit, with the decision's
       due 0 to 8 cycles after the hit
   * - H-2
     - "Latency" says that a node made due at once costs its flow one extra
       pass through the lane. Every accepted event writes PARAM_FLOW, changed
       gap or not (one PARAM write per op in the event-lane notes), and the
       early pop's own insertion goes through the queue, and when it spends a
       cycle there a write one cycle after its read hits it again. At 800 Gb/s
       with 260-byte packets a flow gets an ACK every cycle, the rate the
       requirements give. Let one of its insertions wait a cycle, as in the
       cycle of each coarse period when the wheel's insertion port is low. From
       then on every pass of the flow is hit and pops again due at once, one
       round trip apart, until a pass reaches S1 at or after ``v >> 24``. With
       a round trip of 10 to 11 cycles (9 to 10 and the cycle in the queue that
       the hit needs) and one cycle from a pop to S1, a pass one cycle short of
       the due puts the granting pop 8 to 9 cycles after it, where "Virtual
       time" allows 8 and the requirements ask for every gap within one fine
       slot. A flow whose due lies X cycles after the first hit makes about
       X / 10 early pops, lane cycles that no stated figure counts, and "Holds
       of class choice" still prices a publish after a decision's read at one
       attention op.
     - medium
     - Not fixed. Proposed: with the flag of H-1, let a hit that finds the
       decision's due within one round trip of ``now`` set the flag and leave
       the due alone, so that the loop ends at the due. Then state the number
       of passes a stream of writes can cost and derive the lone-flow spacing
       with it.
     - no test forces the loop. Case: one flow with an ACK in every cycle and
       the wheel's insertion port low one cycle in 16, checking each spacing
       against 8 cycles of ``budget x gap``
   * - H-3
     - The turn's attention op can be a touch that moves a node (a probe
       request or a gap fall on a flow more than 8 cycles ahead). The wheel's
       last answer was a take, so the move is handed to the wheel and needs a
       node as a retry does, while the drain bound asks for a node to spare at
       every retry only. Let 40 slots be kept at the first take, let the wheel
       free a node at its margin a few cycles before each retry reaches it and
       at no other time, and let gap falls on far flows keep a move among the
       attention bits (one every 100 cycles over 32 flows, as in
       ``sched_model_refused_load``). Each retry is taken, the turn's move
       reaches the wheel within about 95 cycles of the retry and is refused,
       counted in ``COUNTER[24]`` and kept, and the refusal restarts the
       256-cycle wait. One slot leaves the kept set and one joins it in each
       round of at most 438 + 95 = 533 cycles, so the set stays at 40 while the
       moves come, and each kept slot waits for its own node's due, up to
       2.01 M cycles at 100 Mb/s with a 64 KB quantum. Without the turn a node
       freed before each retry drained all 40 by r + 438 + 39 x 95 = r + 4,143.
       "Kept reschedules drain once the wheel has a node to spare for each of
       them" no longer holds, and r + 438 + (K - 1) x 182 holds only because
       every refused move moves r.
     - medium
     - Not fixed. Proposed: keep a turn's move that the wheel refuses in retry
       order without restarting the wait, and state the drain with a node to
       spare for every retry and for every move that a turn hands to the wheel.
     - no test. ``sched_model_refused_drain`` serves a wake in the turns, and
       the wheel never refuses the insertion of a wake. Case: the one above at
       the unit with the wheel contract model freeing one node before each
       retry
   * - H-4
     - "Misses and parking" now has every evict job empty the spill unit's
       doorbell output before it issues its evict. "Fetch, evict and install"
       says that once the job has read the occupant's residency the unit passes
       no doorbell on until the doorbell path has taken the evict. No order is
       given between the residency read and the drain. Let the second count of
       flow 4101 (slot 5) enter the output at cycle c, which frees the entry,
       and let a doorbell of flow 8197 take the slot's entry at c + 1. If the
       job reads the residency while the count is still in the output and
       passing on covers the output's transfer to the doorbell path, the count
       stays there, the job waits for it, and the doorbell path never gets the
       evict. The sequencer and ``s_db_tready_o`` then stay held, against
       "Back-pressure always ends". If the drain comes first, the output
       empties only when no doorbell enters it meanwhile, and one doorbell a
       cycle for flows on chip keeps it from emptying, because such a hold is
       not among the conditions listed for ``s_db_tready_o``. The output's
       depth is not given, and the drain is not part of J = 64.
     - medium
     - Not fixed. Proposed: state that the job first stops doorbells from
       entering the output, waits until it is empty and then reads the
       residency, and that the output drains to the doorbell path throughout.
       List that hold among the conditions of ``s_db_tready_o``, give the
       output's depth and count the drain in J.
     - ``spill_spec_db_release`` and ``spill_cases`` (``case_second_evict``)
       pass on the order the RTL uses, as G-2 records, and the text does not
       give it. No test runs a doorbell stream of flows on chip during an evict
       job's drain
   * - H-5
     - "Host errors" cancels the fetch entry of a fetch that fails for good.
       "Misses and parking" frees no entry until its second count has entered
       the doorbell output, which for a failed flow happens only once the ID is
       failed, a few cycles after the flow-failed record leaves. Let the read
       of flow 4101 (slot 5), with a first count of generation 3 and a second
       of generation 2, fail for good at cycle f while a doorbell of flow 8197
       waits for the slot's entry. The text does not say whether 8197 takes an
       entry at f + 1 or waits for the count, nor where the count is held once
       the entry is gone.
     - low
     - Not fixed. Proposed: say that a cancelled entry stays taken, holding
       only its second count, until the count has entered the doorbell output.
     - ``spill_spec_db_fail_late`` checks the record and the counters of a
       failed fetch with two counts, and no test places a beat of another ID of
       the slot behind it
   * - H-6
     - Flow 4101 (generation 3) is evicted with a count of 8,192, and a
       doorbell of generation 3 with 12,288 arrives while the write-back waits
       for its response. It takes a fetch entry, which waits for the
       write-back, as its first held count. The write-back fails for good. The
       flow-failed record carries 8,192, the count of the evicted record, and
       the held 12,288 is discarded and counted in no counter, so a doorbell
       that the engine took leaves no trace. A failed fetch of the same flow
       would carry 12,288.
     - low
     - Not fixed. Proposed: for a failed write-back with a waiting fetch, carry
       the first held count when it is of the record's generation and ahead of
       the record's count, or count a discarded held count.
     - no test; case: the one above
   * - H-7
     - In the example of "Host errors" a late doorbell of generation 2 comes
       first and the live flow is generation 3. If the fetch fails for good,
       the only flow-failed record of flow 4101 names generation 2, that of a
       destroyed flow. Software that passes over ring records of generations it
       has destroyed, as it may for late records of a reused ID, misses the
       failure of the live flow, which then shows only in ``SPILL_ERROR`` and
       ``COUNTER[44]``.
     - low
     - Not fixed. Proposed: state that a flow-failed record is matched to its
       flow by ID alone.
     - ``spill_spec_db_fail_late`` checks the record as worded
   * - H-8
     - Three places still keep the old due at an early pop. The table of
       decision forms in the grant-lane notes reinserts "at the earlier of
       ``v >> 24`` and the due from the gap read now", and "Probe grants" in
       both documents says an early pop sends the probe and keeps its due. With
       the gap doubled as in H-1 and a probe request, those texts give 116,
       while "Grant decision" and "Late writes" give 132.
     - low
     - Not fixed. Proposed: word all three as "Grant decision" does.
     - wording only
   * - H-9
     - "Late writes" says that a write at cycle c lies after the read of an
       entry pushed at c + 3 or later. An entry pushed at p read PARAM at p -
       4, so the write lies after its read exactly when p is at most c + 3, and
       an entry pushed at c + 4 read in cycle c and saw the write. The compare
       itself matches the entries pushed by c + 3.
     - low
     - Not fixed. Proposed: read "at c + 3 or earlier".
     - wording only
   * - H-10
     - "Probe grants" now gives (d + 1) x (87 + 95) cycles to the attention op
       of a probing flow during a drain, but not that this can pass three probe
       intervals. With d = 4,095 it is 4,096 x 182 = 745,472 cycles (1.94 ms),
       more than three intervals for ``probe_ns`` below 647 us, and a fourth
       request then hides the first. G-11 gave 356,352 for the scan alone.
     - low
     - Not fixed. Proposed: state the limit beside the bound, with the one G-11
       asks for.
     - no test; case: a probing flow behind 4,095 set attention bits during a
       drain, with ``probe_ns`` 500 us
   * - H-11
     - ``sched_model_refused_drain`` checks the idle flow's grant against 191 =
       3 + 95 + 87 + 6 cycles and the drain of 40 slots against 3,792 cycles
       after the first take, which is 39 x 95 + 87. The specification gives no
       figure from a wake's attention op to its grant ("Latency" says the wake
       latency has none), so the 6 is not its figure, and for a drain with
       other attention bits it states 39 x 182 = 7,098.
     - low
     - Not fixed. Proposed: give the two figures in "Attention server" and
       "Refused reschedules", or check the test against the stated ones.
     - ``sched_model_refused_drain`` (against figures the text does not give)

Review of the wake, destroy-hold, evict-order and command-hold changes
----------------------------------------------------------------------

Four changes were reviewed as specification text against the requirements and
the rest of the specification:

* a wake that finds the flow's due ahead of ``now`` issues no data grant and
  inserts the flow at its due, and a wake is timed like a pop ("Virtual time",
  and "Decision pipeline" in the grant-lane notes);
* a destroy's completion is held until the grants queued ahead of it have left
  on ``m_gnt`` ("Commands" in the grant-lane notes);
* an evict is placed behind every earlier op of the occupant in all three
  lanes through the event lane's command stream, an install starts only once
  every lane has returned the evicted record, and a create of the slot waits
  in the event lane until then ("Fetch, evict and install", "Commands with
  spill", and the doorbell path, event lane and spill notes);
* the spill unit holds a command's slot until the command's completion, and a
  command leaves the command queue only once every feedback and doorbell beat
  that transferred up to its push has been decided ("Ordering where requests
  meet", "Commands with spill", and the register and spill notes).

The diffs against commit f25b73d were read while they were written, the last
time at commits e258322, f5a8e3f and b57635e, together with the sections they
rely on. The RTL was opened only to pin down six terms: the cycle in which the
spill unit releases a command's slot, what the fetch-back scanner does at a
held slot, how the doorbell path counts the doorbells ahead of its head,
whether an evict job that waits for its handshake holds the streams, which
beats a command waits for in the event lane with the spill unit, and the cycle
in which two new counts are loaded (J-7). No test, simulation or proof was
run, so every cycle figure below is reasoned from the specification's own
numbers, at 384 MHz for times. These cases were worked and hold as written:

* a command pushed while a miss of a slot-mate is held at the head of
  ``s_fb``, with all fetch entries in use, and whose install needs the
  command's slot: the command waits in the command queue until the miss has
  its entry, and then waits for that entry as any command does, so nothing
  waits in a circle;
* a command that reaches the event lane while a slot-mate's miss, whose beat
  transferred after the push, is held by the command's own slot hold: with
  the spill unit the lane waits only for the items already in its residency
  register, never for a beat inside the unit, so the command completes and
  the miss then takes its turn;
* an evict behind a command that waits for the evict: a create of the slot
  waits at the event lane's command input behind the evict's place, which is
  already queued, and a modify or destroy of the occupant holds the slot
  against the miss that would evict it, so no command that waits for the
  evict is ahead of its place;
* the spacing after a wake that is not early, with ``now`` two cycles back:
  the next pop's grant follows within ``budget x gap`` plus the wheel's 8
  cycles of release;
* T_fetch = 10,848, T_turn = 11,360, T_cmd = 34,656, 56,864, 57,376 and
  68,224 recomputed from their terms under the stated conditions;
* a reset in mid-operation, which drops the held counts, the places, the
  hold table and the destroy's count with everything else.

Each row gives the case as the text stood when it was found. By the last
reading the text stated the same-cycle loads of J-7 and a limit on the lead
of J-2, which leaves J-8, and it stated the waits of J-1, J-3 and J-4 as
behaviour. The Fix column says what was changed since.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - J-1
     - The slot of a command is released when its completion leaves the spill
       unit's order queue, which needs room in the completion queue. Slot 7
       holds flow 7 on chip and flow 4,103 is live in host memory. Software
       pushes 16 creates and reads no completion, so the completion queue is
       full by cycle 2,000. A modify of flow 7 pushed at 2,100 is answered at
       about 2,102 and carried out by the lanes by 2,160, but its completion
       cannot leave, so slot 7 stays held. An ACK of flow 4,103 reaching the
       lookup at 2,200 needs an entry on slot 7 and is held, and
       ``s_fb_tready_o`` stays low for every flow until software reads
       ``CPL_DATA``. A driver that services the ring before the completions
       hangs the engine. The same hold follows a stall of ``m_gnt``, because
       the grant lane issues nothing in the cycle after a grant waited and a
       destroy's completion waits for up to 8 transfers. The scanner neither
       takes nor skips a recorded flow of a held slot, so fetch-backs stop
       for the hold as well. The miss bound's J, which now runs to the
       completion, depends on both and neither is among its conditions.
       "Misses and parking" now states the wait on ``CPL_DATA``, but the
       requirements do not let feedback wait on the host, and its
       "Back-pressure always ends" then holds only while software reads.
     - high
     - Fixed. A command is put to the spill unit only while the command
       check's 9-entry order queue has an entry free for it. The lanes'
       completions are written into their entries, which are released in
       order without waiting for the completion queue, and the release of a
       command's entry ends its hold. With the completion queue full,
       commands wait before the unit and hold no slot, and "Misses and
       parking" no longer names ``CPL_DATA``. A stalled ``m_gnt`` still holds
       the slot of a command in the grant lane, as the README's known issues
       state.
     - ``spill_cmd_hold`` at the command check, and ``spill_spec_cpl_full``
       and ``spill_spec_cpl_full_db`` at the ports, which fail without the
       fix
   * - J-2
     - "Max" compares the integer parts of ``v`` and ``now`` as a signed
       32-bit difference, so after 2^31 idle cycles (5.59 s) an old ``v``
       reads as ahead. A flow at 100 Gb/s with 4 KB budgets (``budget x gap``
       125.8 cycles) goes idle at its pop at cycle 10,125 with ``v >> 24`` at
       10,125. A doorbell wakes it at cycle 2,147,498,773, whose ``now`` is
       2,147,498,771, and ``v - now`` is 2,147,478,650, which is positive.
       The wake has backlog, so it is early, issues no data grant and inserts
       the flow at 10,125, which the lane reads as 5.59 s ahead. The flow gets
       no data grant for 5.59 s with backlog and open paths. A flow blocked
       that long with all paths failed, and a flow without work left in host
       memory that long and then installed, meet the same early decision. The
       notes' statement that a wake finds ``v`` ahead only after an install
       that found no node is therefore not true. Before the change such a wake
       granted once and then waited as long.
     - high
     - Fixed as proposed: a ``v`` that reads 2^25 cycles or more ahead of
       ``now`` counts as behind, in the early test and in the start time
       ("Virtual time"). J-8 is what remains.
     - ``sched_evict_churn`` (a stale record installed, first grant within
       2,000 cycles), which fails without the fix
   * - J-3
     - The count that holds a destroy's completion lives in the grant lane's
       completion queue, but the spill unit answers some destroys itself. Flow
       A (generation 5, slot 9) has a grant eighth in the grant queue. A miss
       of a slot-mate evicts A, and with ``m_gnt_tready`` high only in cycle
       5,000 the evict issues at 5,001 and its beats leave by 5,022. The
       write-back fails at about 5,300 with ``SPILL_RETRY.limit`` 0, and A is
       failed. A destroy of A pushed at 5,500 is answered by the unit with OK
       and never reaches the grant lane, so its completion is readable at
       about 5,510 with no count. ``m_gnt`` resumes at 7,000 and A's
       generation-5 grant is presented after the completion. A destroy whose
       fetch fails for good completes the same way. The grant-lane notes now
       state this case, while "Ordering where requests meet" still says that
       such a grant never follows the completion.
     - medium
     - Not fixed, and in the README's known issues. Proposed: give a destroy
       that the unit answers the grant lane's count of queued grants at its
       answer, lowered by every transfer on ``m_gnt`` as in the lane, before
       its completion leaves.
     - no test; case: write-back error of an evicted flow with grants queued
       and ``m_gnt`` stalled, then its destroy
   * - J-4
     - An install now waits for the grant lane's evict, which "can be held as
       long as the grant port is stalled", but the miss bound's conditions do
       not name ``m_gnt`` and the ``s_fb_tready_o`` rules do not say that a
       stall of ``m_gnt`` holds the stream. With ``m_gnt_tready`` low from
       20,000 to 30,000 and grants queued, a miss at 20,010 evicts its slot's
       occupant, its read returns by about 20,500 and its install waits until
       after 30,000. The event lane takes no second evict before the first
       one's beat 15, so the next miss that needs an evict leaves the
       sequencer waiting in that evict's job, which holds both stream
       outputs, and ``s_fb_tready_o`` is low from a few beats later until the
       stall ends. The stop at the second evict was there before the change,
       which adds the install's own wait and states the grant lane's hold
       without carrying it to the ports or the bound. A transport
       that takes grants only as ACKs free its buffers deadlocks. ``make
       spill_traffic`` checks the end of each miss's read, which no longer
       marks its install.
     - medium
     - Fixed in the text: the miss bound's conditions need
       ``m_gnt_tready_i`` high for the lanes' return, and "Misses and
       parking" states that a stalled grant port holds installs and, through
       the evict job, both streams. ``spill_traffic`` still checks the read
       end, and the install's wait itself is kept.
     - ``spill_traffic`` checks the read end only; no test of a stalled
       ``m_gnt`` during a miss
   * - J-5
     - J = 64 is not met by the lanes under their own rules with
       ``m_gnt_tready`` high. Nine modifies of backlogged flows are answered
       about 3 cycles apart. Each is an owner op, and eight other scheduled
       flows have attention set, so a found touch goes between every two.
       After every hold, class choice runs 8 cycles before the next, so two
       owner ops with a touch between are at least 1 + 8 + 3 + 8 = 20 cycles
       apart, and the ninth modify completes at least 8 x 20 - 24 = 136
       cycles after its answer. An evict's place queued behind 4 commands in
       the event lane, 4 in the doorbell output queue and 1 in the hold
       register returns its record at least 9 x 20 + 5 + 16 = 201 cycles
       after the handshake. J stands for that return in the three (L + J +
       W) terms of T_fetch, so T_fetch grows by 3 x 137 = 411 cycles and the
       miss bound, which holds T_fetch five times, by 2,055. The spill unit
       bench completes commands 1 to 40 cycles after their answer and cannot
       show it.
     - medium
     - Fixed in the specification. J now covers the sequencer's own work
       only. "Misses and parking" derives the grant lane's op spacing, an
       op's transit through the lanes, the lanes' return of a record and a
       command's completion from the lanes' rules, counts the lanes' waits of
       every job by the ops the grant lane must finish meanwhile, and
       restates T_fetch, T_turn, T_cmd and the miss bounds with them.
       "Fetch-back" restates the scanner pass, the residency's time on chip,
       the shares and the fetch-back bound in the same way.
     - no test; case: nine modifies of backlogged flows among touches, and an
       evict behind them
   * - J-6
     - The doorbell path's two rules for its command head do not say how an
       evict's place and the command behind it count the doorbells ahead. If
       the place counts them like a command, an evict whose doorbells ahead
       are done and whose place heads the input stops every doorbell, while
       the place waits for a doorbell taken after the evict, and the doorbell
       path hangs. If the count is kept across the place, as the doorbell path's
       count is (it is cleared only when a command issues), a place that
       arrives with 2 doorbells buffered leaves a count of 2 when the evict
       issues, those doorbells issue while no head counts them down, and a
       command reaching the head later waits for 2 doorbells that are gone.
       With ``s_db`` idle it never issues.
     - medium
     - Fixed as proposed when the two changes were merged: a place takes no
       count and the count clears when the place leaves, as when a command
       issues (doorbell path notes, "Arbitration").
     - ``db_alias`` and ``db_direct`` run places, commands and doorbells
       together in their random phases and check that every command issues;
       the case itself is not built directly
   * - J-7
     - Two new counts are loaded in a cycle in which they may also count
       down, and the text does not say which comes first: a command's count
       of undecided beats, taken at the address handshake and at the push
       while a beat may be decided in the same cycle, and a destroy's count of
       queued grants, taken at its retire while a grant may leave on ``m_gnt``.
       If the loaded value is the one before that cycle's decision or
       transfer, a destroy that retires as the last queued grant leaves keeps
       a count of 1 with the grant queue empty. With no further grant its
       completion, and every completion behind it, never leaves. The same
       reading leaves a command waiting for a beat that was decided in its
       push cycle until another beat arrives.
     - low
     - Fixed in the text: both counts take the decision or transfer of
       their own cycle (register notes and grant-lane notes), as the RTL
       does.
     - no test; the RTL assertions that a count is never above what is
       queued or open
   * - J-8
     - A ``v >> 24`` that reads 2^25 cycles or more ahead now counts as
       behind, but one left behind by 2^32 - 2^25 to 2^32 cycles still reads
       as up to 2^25 cycles ahead, and "Virtual time" accepts that the flow is
       then held until that due. The flow of J-2, idle from cycle 10,125, is
       woken at 4,278,200,205. Its ``now`` is 4,278,200,203, so ``v - now``
       is 16,777,218, which is below 2^25. The wake is early and the flow gets
       no data grant for 43.7 ms with backlog and open paths, and up to 87.4
       ms for other idle times in that window, which recurs every 11.18 s of
       idle time. A record left in host memory that long is installed with the
       same ``v``.
     - medium
     - Not fixed, and in the README's known issues. Proposed: bound the age
       of ``v`` rather than read it modulo 2^32, with a sweep that moves
       ``v`` of idle and blocked flows up to ``now`` well before it can wrap,
       and the same at an install from a write-back cycle kept in the
       record.
     - no test; case: PACE preloaded so that ``v - now`` is 2^24 + 2 at a
       wake, first grant against the data-grant bound

Review of the lost-ACK allowance and the end of a command's hold
----------------------------------------------------------------

Two changes made since commit 29b5ae3 were reviewed as specification text
against the requirements and the rest of the specification:

* the open test of "Grant decision", which keeps a path open while ``G[p] -
  C[p] < W[p] + 2^mtu_log2``, so that one lost ACK does not close it;
* the end of a command's slot hold, which now comes when the lanes return the
  command's completion, or after the unit's own answer, with a command put to
  the spill unit only once the command check has room for its completion
  ("Commands with spill", "Misses and parking", and the spill notes).

The diffs of ``doc/interface.rst``, ``doc/host.rst``, ``doc/verification.rst``,
``README.md`` and this document against that commit were read, with the
sections they rely on. We then searched every document for the rules the
changes replace (``G - C`` below the window, the overshoot of one budget, a
hold until the command completes, the wait on ``CPL_DATA``) and read the
sections that state them. The review read specification text only. Neither
the RTL nor the sources of the tests and models were read, and no test,
simulation, proof or model was run, so every figure below is reasoned from the
specification's own numbers. These cases were worked and hold as written:

* inflight never underflows, because the allowance only lets G grow, and C
  still moves only by accepted ACKs and NACKs within the bytes check and by a
  timeout's ``C = G``, so the induction of ``InflightNotNegative_A`` is not
  touched;
* ``W + 2^mtu_log2`` is at most 2^29 + 2^13 and does not wrap, and the largest
  inflight of a path stays below 2^29 + 2^13 + 2^16, far from 2^31, so the
  unsigned ``G - C`` is never a wrapped count;
* a profile with ``mtu_log2`` 3 or 15 takes the effective 8 or 13, an
  allowance of 256 or 8,192 bytes;
* a dead path (use case 4) is still quarantined at its third timeout, because
  each timeout sets ``C = G`` and the count of timeouts does not depend on
  bytes, and a failed path is not eligible and gets no data grant whatever its
  window. Only the bytes granted into the dead path in each timeout round
  grow, from 4 KB to 8 KB at a floor of one 4 KB packet with budgets of one
  packet;
* ``W`` is still the law's window. The rate and the gap come from ``cwnd`` as
  before, and only the grant lane's test reads the allowance. The paths of a
  flow share its profile and so its ``mtu_log2``, apart from the case of K-5;
* a full completion queue with 9 commands answered, whose holds end as the
  lanes return them, while the tenth command waits in the check or result
  stage with no hold, so a miss on its slot takes its fetch entry as if there
  were no command;
* a modify whose completion the lanes return while the completion queue is
  full, followed by a miss of a slot-mate that evicts the modified flow. The
  evict is placed behind the modify's ops in every lane through the event
  lane's command stream, so the record holds the modify, and the completion
  is read later in push order;
* a destroy whose completion waits in the grant lane for grants queued behind
  a stall of ``m_gnt``. Its hold, and the holds of the commands answered after
  it, last until those grants have left, which "Misses and parking" covers by
  its condition on ``m_gnt_tready_i``;
* completions read late, because local and lane entries are released by one
  pointer in command order and leave from the head, so push order holds;
* "Ordering where requests meet", which reads a completion as its push into
  the completion queue. That push now comes at or after the lanes' return, so
  a grant after a destroy's completion and an event after a command's
  completion keep their rules, and J-3 is unchanged.

The fixes below were made after the review, and each row says which.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - K-1
     - Only "Grant decision" states the new open test. The grant-lane notes
       still give the S2 test as ``G - C`` below the window and say that the
       34-bit excess ``G - C - W`` gives ``(G - C) mod 2^32 < W``. The
       verification notes quote the old sentence as the open set the model
       follows. The grant-lane model of the models document still checks that
       grants never exceed the window, and its rules for the RTL block a flow
       with backlog and no room in the old sense. The note on
       ``host_coal_count`` calls a path with 57,344 bytes outstanding against a
       window of 56,544 closed, which is open under the new test with 4 KB
       packets (limit 60,640). Let a path have W = 16,384, ``mtu_log2`` 12
       and ``G - C`` = 18,432 with backlog. "Grant decision" grants, while a
       model or checker written from the grant-lane notes blocks the flow and
       reports the grant as one on a closed path.
     - medium
     - Fixed as proposed. The grant-lane notes give the S2 compare as the
       35-bit excess ``G - C - W - 2^mtu_log2`` in carry-save form, the
       models document says that the grant-lane model's window stands for
       ``W + 2^mtu_log2``, and the verification notes quote the new
       sentence. The ``host_coal_count`` note describes a run made before
       the change and was not run again.
     - no test; case: the path above at the grant lane's unit bench, with the
       expected grant from the reference model
   * - K-2
     - The grant-lane proofs still call a path healthy (``Progress_A``) and
       open (``WayBack_A``) when ``G - C`` is below the window, and the results
       table gives no run after the change. The band from W to W +
       2^mtu_log2 is then outside both properties. A copy of the decision that
       kept the old compare would block the flow of K-1 and block it again
       after every wake, and neither property would fail, because both call
       that path closed. The expected failing steps of ``grant_tight`` (33)
       and ``grant_probetight`` (32) and the bounds 16, 19 and 12 were found
       under the old test.
     - medium
     - Fixed as proposed. The checker keeps each slot's profile from the
       PACE writes and judges open and healthy paths with W + 2^mtu_log2. The
       nine grant tasks were run again with the same outcomes, and the
       deliberate test bug M057, which drops the allowance, is killed by
       ``sched_gating`` through ``WayBack_A``.
     - no test; case: the grant tasks on a copy whose decision drops the
       allowance, which must fail ``WayBack_A`` or ``Progress_A``
   * - K-3
     - The grant-lane model's directed cases start from a window of one
       budget, in which the first grant fills the window, so that a pop four
       cycles later finds backlog and no room (case G4). With the allowance,
       ``G - C`` is W after that grant, which is below W + 2^mtu_log2 for any
       window, so the pop grants again instead of blocking. ``top_race_db``
       runs a window of one budget, and ``top_race_ack`` builds G4 with a
       backlog of two budgets. If its window is one budget, its second budget
       now leaves at its paced due without waiting for the ACK, no decision
       goes blocked, and the test reports none stranded without building the
       race it is listed for.
     - medium
     - Fixed in part. The race tests and flow A of ``top_grant_bound`` take
       a window of 0, so the allowance admits one budget and a grant closes
       the path again, and the scheduler bench's ACK races publish a window
       of 0 for the same reason. The rounds do not count the blocked
       decisions they build.
     - no test; case: a ``top_race_ack`` round with the window and budget
       above, expecting one blocked decision before each ACK
   * - K-4
     - The allowance also applies on a clean stream, and at small windows it
       is large next to the window. With W = 64 KB (one budget), 4 KB packets
       and ``quantum_log2`` 16, two budgets leave from ``G = C`` before any
       ACK (``G - C`` = 131,072), where the old test stopped at 65,536, and
       the largest inflight is W + 2^mtu_log2 + budget - 1 = 135,167 bytes. In
       a 64-to-1 incast at a floor of one 4 KB packet with 4 KB budgets, each
       flow can hold two packets instead of one, so the bottleneck can hold 512
       KB instead of 256 KB, and at any budget the bound on the incast's data in
       flight grows by 64 x 4 KB. A window of 0, from ``wnd_ceil`` 0 or from a
       floor of 0 after a timeout, keeps the path open while ``G - C`` is below
       2^mtu_log2. A zero window no longer stops a path, and the least cap a
       profile can set rises from 0 to 2^mtu_log2 + budget - 1 bytes. The text
       gives the allowance only as cover for a lost ACK.
     - medium
     - Decided: the allowance holds on clean streams, because the engine
       cannot tell a lost ACK from a late one. "Grant decision" states that,
       the bound on ``G - C``, the two packets at a floor of one and that a
       window of 0 keeps a path open below one packet in flight. The incast's peak bytes in flight
       were not measured.
     - no test; case: one flow with W = 64 KB, 4 KB packets and 64 KB budgets,
       every ACK held back in the fabric, bytes granted before the first ACK
       (131,072 by the text), and the same with ``wnd_ceil`` 0
   * - K-5
     - The open test reads ``mtu_log2`` in the grant lane, but "Profiles" names
       only the quantum and the burst allowance as what the grant lane
       samples, and W carries the ``mtu_log2`` of the path's last event. Let a
       flow be blocked with W = 16,384 (``mtu_log2`` 12) and ``G - C`` =
       20,480, at the limit. A ``PROFILE_COMMIT`` that raises ``mtu_log2`` to
       13 moves the limit to 24,576 and opens the path, but a commit is none
       of the wakes of "Grant decision", so the flow stays blocked with an
       open path until its next ACK. A ``WayBack_A`` stated with the new test
       then fails in a top test that switches profiles mid-run (use case 5).
       After a modify to a profile with another ``mtu_log2``, a path with no
       event since keeps a window of the old packet size against an allowance
       of the new one.
     - low
     - Fixed in the text only. "Profiles" names ``mtu_log2`` among the
       fields the grant lane samples per decision, and "Grant decision" says
       that a commit wakes no flow, so the flow waits for its next event. The
       README lists the case.
     - no test; case: the blocked flow above, a commit raising ``mtu_log2``,
       no feedback for 10,000 cycles, and the first grant's cycle against the
       model
   * - K-6
     - The change is made for use case 3 at windows of 2 to 3 packets, but no
       document names a run with it. The README's results for ``top_badfb``
       and ``top_badfb_timer`` (23.1% and 11.1% above the clean group), its
       known issue on use case 3 and the entries of ``dv/known_failures.txt``
       give figures from before the change, which moves the clean group's
       windows as well as group 1's (K-4). No run after it is given for
       ``top_incast`` either, and no test is named for the open band itself.
     - medium
     - Fixed. The suites of both builds were run with the change, the
       README rows, the known issue and the known failures give what they
       measured, and ``top_spec_open`` fills fixed windows without ACKs for
       six profiles and checks the granted bytes against W + 2^mtu_log2.
     - ``make top_badfb top_badfb_timer`` in both builds, group 1 against the
       clean group within 10%
   * - K-7
     - J-1 now says that no top-level test covers it, while "Spill tests"
       lists ``spill_spec_cpl_full`` and ``spill_spec_cpl_full_db``, which
       build J-1's case at the ports (16 unread completions, a modify of flow
       7, a miss of flow 4,103 with 64 beats behind it). Their rows give the
       failure found before the hold change (3 of 65 beats taken,
       ``s_fb_tready_o`` low for 46,143 cycles), neither test is in
       ``dv/known_failures.txt``, and nothing says they were run after the
       change. Either they pass and both documents are stale, or they fail in
       CI unlisted. ``spill_profile_race`` rests on the order queue depth that
       the change moved from 8 to 9 and gives a result from before it as well.
     - medium
     - Fixed as proposed. Both tests pass on the changed design, J-1 names
       them, and ``spill_profile_race`` passes with the order queue of 9.
     - ``make spill_spec_cpl_full spill_spec_cpl_full_db`` (every beat within
       46,146 cycles with ``CPL_STATUS`` at 16)
   * - K-8
     - A command now has two ends: its return from the lanes, which ends its
       hold, and the push of its completion into the completion queue, which
       can come any time later with up to 9 commands between. The text calls
       both completion ("until the command completes in the lanes", "the
       lanes return its completion", and the push of "Commands"), and
       ``COUNTER[25]`` counts commands completed without saying at which end.
       With the completion queue full and 9 commands carried out,
       ``COUNTER[25]`` can read n or n + 9, and a test that checks it against
       the ``CPL_DATA`` reads cannot be written from the text.
     - low
     - Fixed in part. ``COUNTER[25]`` counts completions pushed into the
       completion queue. "Commands with spill" still calls the lanes' end
       the return of the command's completion.
     - no test; case: 16 unread completions, 9 modifies carried out,
       ``COUNTER[25]`` read before and after the first ``CPL_DATA`` read
   * - K-9
     - The order queue now holds completions of commands that the lanes have
       carried out and whose holds have ended, with nothing at the ports to
       show them. The reset rule drops them, but no test resets the engine in
       that state, and the requirements ask for a reset in mid-traffic with an
       access in the first cycle after it. A release pointer or hold table
       left over from before the reset would push completions of dropped
       commands or hold a slot against the first miss after the sweep.
     - low
     - Test added: ``spill_spec_cpl_reset`` passes, with the parts of the
       case the ports can show.
     - ``make spill_spec_cpl_reset``, with twelve modifies and creates
       behind the 16 unread completions and the miss of the tenth command's
       slot-mate offered before the reset. The host port shows four of the
       commands carried out (two fetches and two write-backs), and the
       others on chip are not seen. A create pushed during the sweep is not
       part of it, because the test reads ``CPL_STATUS`` 0 after the sweep
