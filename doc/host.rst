Host side
=========

Three units talk to host memory. ``atr_evt`` keeps the event ring,
``atr_tel`` makes histograms and trace records, and ``atr_hmem`` is the AXI4
master that carries their writes. The ring registers, the record formats and
the coalescing rule are in the interface specification (sections "Event
ring", "Telemetry" and "Host memory master"). These notes describe how we
built them.

Host memory master
------------------

Write sources are indexed by their own AXI ID: source 0 is the spill
write-back and source 1 the event ring. Each source presents a burst request
(``host_req_t``) and its data beats (``host_wbeat_t``) on separate handshakes.

* An ``atr_rr_arb`` picks a source while no burst is open. The grant pushes the
  address into the AW skid buffer, and the beats of that source follow into
  the W skid buffer up to WLAST before the arbiter looks again. The first beat
  can go in the cycle of the grant, so one-beat bursts from one source run at
  one per clock.
* A credit counts the bursts whose address has been presented and whose last
  beat has not been sent. It rises in the cycle after an address first shows
  on the port, whether or not AWREADY is high, and the W output is valid only
  while the credit is above 0. So beats leave in address order, never ahead of
  their address, and never wait for the address handshake, which a slave may
  hold back until it sees WVALID. A flag marks the address on the port as
  counted, so an address waiting for AWREADY is counted once.
* Write responses go to the source named by BID, with that source's ready as
  BREADY. The ring's ready is always high. AR and R pass through a skid
  buffer and straight to the read source.

All outputs to the slave are flops of the skid buffers. Requests are not
granted until the init sweep ends. The master checks its own handshakes with
concurrent assertions and, in simulation, follows every burst presented to
check WLAST on its last beat and that a beat of a presented burst is never
held back.

Event ring
----------

Intake
~~~~~~

``atr_evt_intake`` takes one notification per clock and never stalls.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 0
     - notification and ``time_ns_i`` registered
   * - 1
     - decision against the flag bitmap and the queue room, queue slot
       allocated, flag RAM read, bitmap bit set or cleared
   * - 2
     - queue RAM written, or the flag entry merged and written

The flag bitmap (one flop per flow slot) and the flag RAM (``flag_entry_t``
per slot, ``atr_sram_1r1w``) hold the sticky flags. A read in stage 1 misses
the write made in the same cycle by stage 2, so the last write is kept and
forwarded by slot. A drain of a flag takes stage 1 in a cycle without a
notification. It is found by an ``atr_ffs_rot`` search over the bitmap, which
takes three cycles and is checked again against the bitmap before use.

Queue and batches
~~~~~~~~~~~~~~~~~

The 64-entry queue is a 1R1W RAM with 7-bit pointers:

* ``alloc`` advances in stage 1 and bounds the room,
* ``written`` advances in stage 2 and bounds what the sender may read,
* ``head`` is the first record not yet delivered.

The sender runs one batch at a time through four states (idle, records,
index, index wait). It reads the batch's records from the RAM into a
four-entry output FIFO, which feeds the master, and counts the responses of ID
1 in order. The records leave the queue only when ``head`` moves at the index
write's OKAY, so a failed batch is still in the queue for its second try.

The free ring slots are computed from ``RING_PROD``, ``RING_CONS`` and the size
into a register. A batch does not start in the cycle after any of them
changes, when that register is one cycle old.

Coalescing
~~~~~~~~~~

The timer and the minimum interval are kept as 64-bit deadlines (the time of
the first delivery plus ``COAL_TIME_NS``, the time of the last setting plus
``COAL_MIN_NS``). Each is compared with ``time_ns_i`` into a flop, and the
comparison is used only once it was made against the current deadline, which
costs up to three cycles after a deadline is written.

Telemetry
---------

The histograms are 2 x 128 cells of 32 bits in RAM (``atr_sram_1r1w``). Each
is held twice, because an event every clock takes the read and the write port
of one copy for its read-modify-write:

* the count copy is read in the second cycle after the tap and written in the
  third, with the incremented and saturated value;
* the register copy takes the same writes and is read in every cycle at the
  cell that ``TEL_HIST_SEL`` selects (at the new cell in the cycle of a write
  to it), so ``TEL_HIST_DATA`` needs no port of the count copy.

Both copies forward a write to a read of the same cell in its cycle
(``WRITE_FIRST``), which covers back-to-back increments of one cell. A
``TEL_CLEAR`` cannot rewrite the RAM in one cycle, so each cell has a flop
that marks it as written since the last clear. A clear resets every mark, an
unmarked cell counts and reads as 0, and the first increment after a clear
writes 1 over the stale word. The mark is forwarded like the data, and an
increment that reads its cell in the cycle of a clear starts from 0. A clear
therefore drops the tap of the third cycle before it and keeps the taps of the
two cycles before it, and a tap reaches ``TEL_HIST_DATA`` three cycles later. The RAMs are 128 x 32, which a layout build places on one
fakeregfile 128 x 64 macro each (``FORCE_MACROS``), four in all.

The tap is an input of ``atr_tel`` for each accepted
event (``tap_valid_i`` and ``tel_tap_t``): flow, generation, path, whether an
RTT sample was taken and its value, and the state after the event (``alpha``,
``pos``, ``srtt``, ``cwnd`` and the flow rate). ``atr_top`` merges the trace
records into the ring's notification port in cycles without a lane
notification or a flow-failed record.

The sample count must follow the beats on ``s_fb`` rather than the lane's
output, because a ``TEL_SAMPLE`` write lands while earlier events are still in
the lane, and the spill unit parks events of a missing flow behind later
events of other flows. The ingress numbers every beat as it transfers (24
bits), the number travels in the spill unit's event record through parking
and replay and in the lane's op record, and the tap carries it for every
event that leaves publish, accepted or not. ``atr_tel`` counts the same beats
and keeps two saturating counts of beats: those since the write that waits
to take over, and those since the write of the value in force. An event's age
in beats, the beat count less its number, is compared with them:

* an event no older than the waiting write's count makes that write take
  over. The lane keeps beat order for every event it has not parked, so at
  that moment every unparked event of an earlier beat has left;
* an accepted event older than the count of the value in force was parked
  across a takeover and is counted under the previous value, kept in
  ``previous_q`` with its own count;
* every other accepted event is counted under ``active_q``.

At a takeover ``active_q`` and its count move to the previous value, and the
value written last (read in the takeover cycle, before a write in that cycle)
starts from zero. A second write before the takeover only restarts the
waiting count, so the values between merge into the one before, as the
specification states. An event parked across two takeovers lands on the
previous value as well. The counts saturate, so an event more than 2^23
beats old looks young and is counted under the value in force.

``COUNTER[39]`` takes one increment per cycle, so a
drop in ``atr_tel`` and a drop of an older trace record in the ring intake in
the same cycle would count once. ``atr_tel`` takes the ring's drop pulse and
keeps the extra one in a small count (at most three) that drains in the next
cycles without a drop.

Spill unit
----------

``atr_spill`` keeps the ID states, the residency of the slots, the fetch
entries, the parked events and the write-back buffer. The rules it follows are
those of "Spill" in the interface specification. It sits between the ingress
of the event lane and the doorbell path on one side and their first stateful
stage on the other, and it owns the read source and write source 0 of
``atr_hmem``. Its types are in ``atr_spill_pkg``.

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Use
   * - ``init_done_o``
     - out
     - 1
     - the unit's own sweep has ended (4,096 cycles after reset)
   * - ``ev_valid_i``, ``ev_ready_o``, ``ev_i``
     - in
     - ``spill_event_t``
     - event beat with its ``t32`` and the stateless verdict of the ingress
   * - ``ev_out_valid_o``, ``ev_out_ready_i``, ``ev_out_o``
     - out
     - ``spill_ev_out_t``
     - event for the lane: new, replay, or reject with cause 5 or 11
   * - ``db_valid_i``, ``db_ready_o``, ``db_i``
     - in
     - ``db_desc_t``
     - doorbell beat
   * - ``db_out_valid_o``, ``db_out_ready_i``, ``db_out_o``
     - out
     - ``spill_db_out_t``
     - doorbell for the doorbell path, or a not-live reject
   * - ``cmd_valid_i``, ``cmd_ready_o``, ``cmd_i``, ``cmd_verdict_o``
     - in
     - ``spill_cmd_t``, ``spill_cmd_e``
     - command check by ID and generation, answered in the handshake cycle
   * - ``cmd_cpl_i``
     - in
     - 1
     - the oldest command answered by the unit has been carried out
   * - ``ev_decided_o``, ``db_decided_o``
     - out
     - 1
     - a beat has left the event or doorbell lookup, one cycle late
   * - ``evict_valid_o``, ``evict_ready_i``, ``evict_o``
     - out
     - ``spill_evict_t``
     - evict op for the occupant of a slot, with its write-back entry
   * - ``evict_beat_valid_i``, ``evict_beat_i``
     - in
     - ``spill_evict_beat_t``
     - the 16 beats of the evicted record and the flow's work flag
   * - ``install_valid_o``, ``install_ready_i``, ``install_o``
     - out
     - ``spill_install_beat_t``
     - the 16 beats of a fetched record and the held doorbell count
   * - ``attn_valid_o``, ``attn_slot_o``
     - out
     - 12
     - the last parked event of an installed flow has left
   * - ``rd_req_*``, ``rd_data_*``
     - master
     - ``host_req_t``, ``host_rbeat_t``
     - read source of ``atr_hmem``
   * - ``wr_req_*``, ``wr_data_*``, ``wr_resp_*``
     - master
     - ``host_req_t``, ``host_wbeat_t``
     - write source 0 of ``atr_hmem``
   * - ``reg_*``
     - in, out
     - register hook
     - 0x0380 to 0x0394
   * - ``note_valid_o``, ``note_ready_i``, ``note_o``
     - out
     - ``note_t``
     - flow-failed record for ``atr_evt``
   * - ``irq_error_o``, ``cnt_inc_o``
     - out
     - 1, 64
     - ``IRQ_STATUS[4]`` and counters 40 to 47

The header of a record is ``spill_head_t`` in the low 16 bytes of beat 0.
The body is ``spill_body_t``: FLOW_CC, the PACE flow fields, eight PATH_CC rows
and eight GRANTED entries, 3,541 bits at eight paths. With the header it fills
3,669 of the record's 4,096 bits, and a static assertion checks that it fits.

Lookup
~~~~~~

Each stream has a two-stage lookup. The beat is taken in stage A, where the
stream's own copies of the ID state table and the residency table are read,
and decided in stage B against the fetch entries, which are flops. An ID state
or residency write made in the cycle of the decision is forwarded, so a
decision is never older than the last table write. When every beat hits, each
stream takes one beat per clock. An event that passes stage B goes to the lane
in the same cycle when the event output queue is empty, so a hit leaves one
cycle after its beat (``make spill_cases``, hit run). A doorbell always passes
through its two-entry output queue and leaves two cycles after its beat.

.. list-table::
   :header-rows: 1

   * - Stage B finds
     - Event
     - Doorbell
   * - ID absent or failed
     - passed as a reject (cause 5 or 11)
     - passed with ``not_live``
   * - a fetch entry for the ID
     - parked at the tail of its list
     - merged into the held count if it has the held count's generation
       (``dbb_gen_other`` low), otherwise held until replays have started;
       held during the install, passed once replays have started
   * - resident, tag matches
     - passed
     - passed
   * - a fetch entry on the slot for another ID
     - held
     - held
   * - otherwise
     - fetch entry taken and the event parked
     - fetch entry taken with the doorbell as the held count

A beat that needs a fetch entry is also held while its flow has a write-back
entry whose rows have not all returned, or whose bitmap bit has not been set
yet. The bit is cleared when the fetch entry is taken, so it must not be set
after that. It is held as well from the arrival of a command of its slot
until the command has been carried out (``cmd_cpl_i``), unless it has the
slot's turn and the command has not been taken up yet. A beat that is held keeps its stream
waiting. The cycles are counted in
counter 46 for events and 47 for doorbells, and they include cycles in which
no park entry or fetch entry is free. An event that the ingress has already
rejected for a stateless cause passes untouched. Replays go into the event
output ahead of stage B.

Tables
~~~~~~

.. list-table::
   :header-rows: 1

   * - Table
     - Size
     - Kind
     - Readers
   * - ID state
     - 2,048 rows of 32 IDs x 2 bits, three copies
     - 1R1W
     - event stage A, doorbell stage A, control sequencer
   * - residency
     - 4,096 x 5 bits, three copies
     - 1R1W
     - as above
   * - generation and write-backs since create
     - 4,096 x 40 bits
     - 1R1W
     - control sequencer
   * - fetch buffer
     - 256 x 256 bits
     - 1R1W
     - install stream
   * - write-back buffer
     - 128 x 256 bits
     - 1R1W
     - write bursts
   * - parked events and links
     - 256 x 161 bits, 256 x 8 bits
     - 1R1W
     - list engine
   * - record bitmap
     - 256 x 256 bits, summary in flops
     - 1R1W
     - bit updates, scanner

Thirty-two IDs share a row of the ID state table, so a row fills the 64-bit
word of a macro. The sweep steps through the 4,096 slots and clears the
residency table, the ID state table and the bitmap in 4,096 cycles, within
the bound of the specification.

Control sequencer
~~~~~~~~~~~~~~~~~

Every write of the ID state and residency tables, every evict and every
install goes through one sequencer, a job at a time. A job reads its row, then
acts and writes, so what it read is still current when it writes. Jobs are
taken in this order: a failed write-back, a failed fetch, an install, an
evict, a command. Installs and evicts are each picked by a round-robin arbiter
over the fetch entries. A fixed priority by entry number let low entries,
which misses take again as soon as they are free, hold a high entry off for
a long time when the sequencer was busy. A command that can go is taken ahead
of installs and evicts when one of them has started since the command's last
job (``cmd_turn_q``).

* An evict first holds both stream outputs until they have drained, so every
  beat of the occupant that passed the lookup reaches its lane ahead of the
  evict op. The residency is cleared in the handshake cycle.
* An install waits until its slot is free: no write-back entry of a flow of the
  slot may still wait for rows or for its bitmap bit (``wb_unsettled``). The
  lanes return the rows only from their evict ops, and the grant lane's can
  wait behind a stalled ``m_gnt``, so every lane has taken the slot's last
  evict before the install writes. The compare of the slots is registered in
  ``atr_spill_pick``, which is safe because an entry reaches ``FeReady`` only
  after its read, many cycles after any evict of its slot.
* An install streams the 16 beats of the record from the fetch buffer, with the
  held count, and sets the residency. The fetch entry then replays its list
  through the list engine, and the slot gets attention when the last replay
  has left.
* A failure writes the ID as failed, clears its bitmap bit, sends the
  flow-failed record, sets ``SPILL_ERROR`` and cancels the ID's fetch entry,
  whose parked events the list engine then drops one per cycle.
* A create waits until its slot has no fetch entry and its ID no write-back,
  and evicts the occupant first. The event lane holds the create at its
  command input until the grant lane has taken that evict (see the event
  lane's notes). A modify or destroy waits until the ID has no
  fetch entry and its evicted rows and bitmap bit have settled, so that the
  bit a destroy clears is not set again.
* A modify or destroy of a live flow in host memory takes a fetch entry and is
  picked again once the flow is installed and replayed. Counters 40 and 41 do
  not count this fetch. From the command's arrival until it has been carried
  out no other fetch entry is taken on its slot, so the flow stays on chip
  once fetched and until the lanes have carried the command out. Answered
  commands keep their slots in a 9-entry table, popped by ``cmd_cpl_i`` in
  answer order, and a command waits while its slot is in the table or the
  table is full.
* A command is answered from ``CtlDone`` only once the event and doorbell
  outputs are empty, and the streams are held there as for an evict, so the
  lanes already hold every beat passed before the answer. A command
  takes a fetch entry ahead of both streams and the scanner, and one that
  found none sets ``cmd_reserve_q``, which keeps every other take off until
  the command has its entry.
* The generation of a live flow on chip is kept beside its write-back count,
  written at the create and from the record header at the install. A modify
  or destroy whose generation differs completes with ``SpillCmdNoFlow`` and
  changes nothing. A destroy of a failed ID makes it absent and completes with
  ``SpillCmdOffChip``, whatever its generation.

The unit is split into these modules:

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``atr_spill``
     - init sweep, counters, error count, and the wiring of the others
   * - ``atr_spill_regs``
     - ``SPILL_*`` registers
   * - ``atr_spill_tables``
     - ID state and residency tables (one read copy each for the event
       stream, the doorbell stream and the sequencer), and the generation and
       write-back count of each slot
   * - ``atr_spill_ev``
     - event lookup stage and event output queue
   * - ``atr_spill_db``
     - doorbell lookup stage and doorbell output queue
   * - ``atr_spill_alloc``
     - fetch entry allocation, slot blocking by a command or an unsettled
       write-back, and the order of bitmap updates
   * - ``atr_spill_fetch``
     - fetch entries, their reads and the fetch buffer
   * - ``atr_spill_park``
     - park lists and the engine that replays or drops them
   * - ``atr_spill_wb``
     - write-back buffer
   * - ``atr_spill_scan``
     - record bitmap, scanner and residency marks
   * - ``atr_spill_pick``
     - the sequencer's job pick and the command's turn and reservation
   * - ``atr_spill_ctl``
     - the sequencer, its table writes and the install stream

Write-backs and reads
~~~~~~~~~~~~~~~~~~~~~

Write-backs use AXI ID 0, so their responses return in the order of their
addresses, and a FIFO of entry numbers pairs them. A burst is chosen once its
16 beats have arrived and its bitmap bit (for a flow with work) has been set.
A fetch reads with its entry number as AXI ID and waits in its entry until no
write-back entry holds its ID. A read with any beat other than OKAY counts as
one error, and so does a write response other than OKAY.

Fetch-back
~~~~~~~~~~

The scanner looks for the first non-empty word at or after its pointer in
the 256-bit summary, reads that word, and shows the first set bit at or after
the pointer in the next cycle. The word is masked with the residency marks of
its 256 slots, so a flow whose slot's occupant is still young is passed over.
The marks are two banks of 4,096 flops (``young_q``), set by every residency
write that makes a slot resident, cleared for the slot by one that does not,
and cleared a bank at a time in the first cycle of its 4,096-cycle period
(``period_start``). The mark is written after the clear in the same block, so
a mark made in that cycle is kept. It runs only while fewer than 8 fetch entries
are fetch-backs. A candidate is taken or skipped only in a cycle with no other
bitmap update, because such an update may have cleared it. A skipped flow (its
slot is being fetched for another ID) waits for the next pass.

Record beats
~~~~~~~~~~~~

Every lane fills only its own fields of ``spill_record_t`` and leaves the other
bits 0. An evict beat is then the OR of the lanes' beats of the same number, and
an install beat goes whole to every lane, which takes its own bits from it. The
layout is that of ``atr_spill_pkg`` at eight paths in every build, so a record
does not depend on the build that wrote it.

.. list-table::
   :header-rows: 1

   * - Record bits
     - Beats
     - Field
     - Filled by
   * - 15:0, 31:24, 127:96
     - 0
     - flow ID, written and zero bits, write-backs since create
     - spill unit
   * - 23:16, 63:32, 95:64
     - 0
     - generation and producer count from the doorbell path, granted count
     - grant lane
   * - 1140:128
     - 0 to 4
     - FLOW_CC row
     - event lane
   * - 1340:1141
     - 4, 5
     - PACE flow fields (``pace_flow_t``)
     - grant lane
   * - 3156:1341
     - 5 to 12
     - eight PATH_CC rows
     - event lane
   * - 3668:3157
     - 12 to 14
     - eight GRANTED entries
     - grant lane
   * - 3780:3669
     - 14
     - path-choice row (``choice_record_t``: eight credits, eight probe
       sequences sent)
     - grant lane
   * - 4095:3781
     - 14, 15
     - unused, 0
     - none

Beats 0, 4, 5, 12 and 14 carry bits of two lanes. Paths above the build's
count are 0 in an evicted record and ignored at an install.

The grant lane sets the work flag on its last beat when its backlog ``P - Gf``
is not 0, with ``P`` as the doorbell path's evict found it. Inflight and a
probing path are judged where C and the path health are, which is the event
lane's side, and the top ORs the flags. Inflight must compare C with the G of
the same record, because the event lane's GRANTED read can lag the grant
lane's last grant before the evict.

Lane ops
~~~~~~~~

The doorbell path and the grant lane take evicts and installs as ops in their
existing op paths, so an op never overtakes an older op of the slot. The
doorbell path passes every evict and install on to the grant lane through its
command queue, in order with commands (``spill_op_t`` beside the command).

.. list-table::
   :header-rows: 1

   * - Op
     - Doorbell path (``atr_db``)
     - Grant lane (``atr_sched``)
   * - evict
     - taken with the event lane's, issued once the doorbells ahead have
       issued and the evict's place from the event lane heads the command
       input, so behind every older doorbell and command; reads both DOORBELL
       entries, clears the live bit, and passes the generation and count on
     - runs as a command op behind every op of the slot, returns the record
       beats, clears ``live`` in PACE and leaves the slot idle, or scheduled
       with its node until the node pops and is freed
   * - install
     - writes both entries from the record header, then applies the held count
       as a doorbell (written only if ahead and of the same generation), with
       no attention
     - waits for all 16 beats, writes PACE, every GRANTED entry and the
       path-choice row, and sets the slot's attention bit

An install goes ahead of commands and doorbells in the doorbell path, and no
doorbell issues while it waits, so an install takes effect before every
doorbell accepted after it. An evict goes ahead of commands once its place has
come, and no doorbell issues while it waits with its doorbells ahead done and
its place at the head. While it waits for the place, the commands ahead of the
place issue, and doorbells taken after the evict may issue too, because the
spill unit passes on no doorbell of the evicted slot as on chip after the
handshake. Only one evict is in the grant lane at a time, from
issue until its 16th beat has left. The grant lane takes the next install's
beats once the previous install op has read its fields.

Connection in the top
~~~~~~~~~~~~~~~~~~~~~

With ``SpillEn`` the top places the unit between the event lane's ingress and
its op arbiter, and in front of ``atr_db`` for doorbells. The minimal build
ties the same wires to their idle values and has none of the logic below.

* ``ing_o`` of the event lane feeds ``ev_i``, and ``ev_out_o`` returns to the
  lane on ``lane_i``. The lane's ingress makes the stateless checks, and the
  lane applies replays (``EvReplay``, counted in counter 23) and the rejects
  with cause 5 and 11. Its evict and install ops are described in the event
  lane's notes ("Spill ops"), and the timer cancel and re-arm they cause
  travel on the existing timer result port to ``atr_rto``.
* ``s_db`` feeds ``db_i``, and ``db_out_o`` goes to ``atr_db`` with its
  ``not_live`` bit on ``s_db_not_live_i``. The doorbell path counts such a
  doorbell in ``COUNTER[18]`` as a generation reject and writes nothing.
* The unit's init flag joins those of the other units in ``init_done``.
* The register hook answers 0x0380 to 0x0394 beside ``atr_evt`` and
  ``atr_tel``, and an address none of them claims still ends in SLVERR.
* ``cnt_inc_o`` is ORed into the counter increments (40 to 47 are the unit's
  own), and ``irq_error_o`` sets ``IRQ_STATUS[4]``.
* The read source and write source 0 of ``atr_hmem`` are the unit's.
* The notification port of ``atr_evt`` takes the lane's notification first,
  because it cannot wait. A flow-failed record goes in a cycle without one,
  and a trace record in a cycle without either.

``atr_spill_merge`` carries the ops between the unit and the lanes:

* ``evict_o`` goes to the event lane and to ``atr_db``, and each side sees
  the op only while the other is ready, so both take it in the same cycle.
  ``atr_db`` issues it at the evict's place in the event lane's command
  stream (``cmd_evict_o`` of the event lane).
* Evict beat k passes to the unit once both lanes present beat k. Its data is
  the OR of theirs, and the beat is registered once, which the unit allows
  because the beat stream has no ready. On the last beat the work flag is the
  OR of the lanes' flags and of inflight on any path below ``Paths``. Inflight
  compares C of the FLOW_CC row with G of the same path's GRANTED entry, both
  collected from the merged beats of the one record.
* Every install beat goes whole to the event lane and the grant lane, and
  beat 0 also goes to ``atr_db`` as ``db_install_t`` (flow, header generation
  and count, held count). A beat is taken when every lane it goes to is ready.
* ``attn_slot_o`` waits in a 16-entry queue for a cycle in which the
  doorbell path's attention port, or failing that the event lane's, is idle.
  Each evict and install leaves an idle cycle on the doorbell path's port,
  and each fetch entry raises at most one request, so the queue cannot
  overflow. An assertion checks it.

``atr_spill_cmd`` sits between the command queue of ``atr_csr`` and the event
lane. A create, modify or destroy that passes the stateless checks (BAD_ARG,
then BAD_PROFILE against the active profile) is put to the unit with its ID and
generation, and the verdict returns with the handshake. A command that fails them goes to the
lanes without the unit, so a failed command changes no ID state.

.. list-table::
   :header-rows: 1

   * - Verdict
     - Action
   * - ``SpillCmdGo``
     - the command goes to the lanes, which complete it
   * - ``SpillCmdExists``
     - completes at once with EXISTS
   * - ``SpillCmdNoFlow``
     - completes at once with NO_FLOW
   * - ``SpillCmdOffChip``
     - destroy of a failed ID, completes at once with OK, and the contexts are
       not touched

Completions leave in command order. Every command past the result stage
takes an entry of a 9-entry order queue, which holds the completion itself for
a command answered at once, or waits for the lanes' completion otherwise. A
command is put to the unit only while an entry is free, and nothing else takes
one until it has left the result stage, so every command that the unit
answered has an entry for its completion. Other commands wait in the check or
result stage while the queue is full.

Entries are released in order, one per cycle at most, by a pointer between the
head and the tail. A local entry is released as the pointer reaches it. A lane
entry takes the lanes' completion into the entry at its release, so
``lane_cpl_ready_o`` is high whenever the pointer stands on a lane entry, and
the lanes never wait for the completion queue. Releasing an entry of a command
that the unit answered raises ``spill_cpl_o``, and the unit ends the command's
hold. Released entries leave from the head while the completion queue has
room, so while the completion queue is full later commands wait before the
unit without holding a slot.

The profile valid bit is read once, when the command enters the check stage.
The reading travels with the command to the event lane
(``lane_bad_profile_o`` to ``cmd_bad_profile_i``), which takes BAD_PROFILE
from it in this build instead of reading the bit again at issue. A commit
between the two places therefore cannot leave an ID that the unit made live
for a create that the lanes refused, or a flow on chip that the unit holds
absent.

Verification
------------

The unit testbenches are in ``dv/unit/evt`` and ``dv/unit/spill``. They run
under Verilator 5.052 with assertions on and random initial state.

.. list-table::
   :header-rows: 1

   * - Test
     - Setup
   * - ``evt_small``
     - ``atr_csr``, ``atr_evt`` and ``atr_hmem`` with 64 flow slots
   * - ``evt_full``
     - the same with 4,096 flow slots
   * - ``hmem_aw_after_w``
     - ``atr_hmem`` alone, two write sources and a read source, against a slave
       that raises AWREADY only after WVALID of the burst and WREADY only while
       an address is presented
   * - ``hmem_w_first``
     - the same, with WREADY high from reset and AWREADY in 3% of cycles
   * - ``hmem_slow``
     - the same, with readies in 5% of cycles, stalls of up to 2,000 cycles and
       responses up to 3,000 cycles late
   * - ``hmem_fast``
     - the same, with every ready high and responses at once
   * - ``hmem_random``
     - the same, with random readies, latencies and gaps in the sources' data
   * - ``tel``
     - ``atr_tel`` alone, behind a model of the event lane that lets events
       out 4 to 40 cycles after their beats in beat order, with
       ``TEL_SAMPLE`` written under traffic and ring drops that meet the
       unit's own. Taps of one RTT and one ECN cell in every cycle, alone and
       among others, reads of those cells under the increments (each must
       return the model's count of one of the last six cycles, and never
       less than the read before), and twelve clears under traffic, each
       checked against the counts after it plus the taps of the three cycles
       before it. In its last phase 4% of beats are parked for 100 to 3,000
       cycles, and 120 writes follow each other after 0 to 12 or 60 to 1,500
       cycles
   * - ``tel_macros``
     - the same on the fakeregfile models of a layout build
       (``ATR_SRAM_MACROS``), with the four macros counted
   * - ``spill_cases``
     - ``atr_spill`` alone, the spill model's cases S1 to S13, a hit run,
       beats of one flow offered in every cycle around its evict and install,
       a late doorbell of an older generation beside a held count, a late
       doorbell of another generation in the second held count with a
       doorbell of an on-chip flow behind it that must pass while the read is
       held, then one of a third generation that must hold it, a late first
       count and a live second count whose install ends with the doorbell
       output full and a doorbell of another ID waiting for the slot (the
       evict that follows must write the second count), an evicted record
       that the lanes hold for 1,500 cycles ahead of an install of its slot,
       an install whose residency mark falls in the first cycle of a period, a
       miss on the slot of a modify that completes 500 cycles after its
       answer, and two and then eight backlogged flows of one slot that only
       the scanner swaps
   * - ``spill_random``
     - ``atr_spill`` alone, 20,000 beats on 200 flows that share 48 slots,
       with 2% host errors and ``SPILL_RETRY`` 2, and modify commands among
       them, a quarter with a wrong generation
   * - ``spill_cmd_hold``
     - ``atr_spill_cmd`` alone, behind a unit stand-in that answers after 0 to
       40 cycles with random verdicts and lanes that complete in order 1 to 30
       cycles after taking a command. Rounds of 3,000 cycles alternate between
       a completion queue that is never read and one read at random. Every
       hold must end in answer order and not before the lanes complete its
       command, no lane completion may wait more than 10 cycles, every full
       round must end with no hold left, 9 to 11 commands past the queue and
       one waiting, and completions must leave in push order with the status
       of the verdict or the lanes

The ``hmem_*`` tests share one build and differ in the slave's mode. Each
source makes random bursts (16-beat spill bursts with ID 0, one-beat records
with random strobes and ID 1) and the slave checks each address against its
source when it is first presented, each beat against the burst presented
before it, and the payload of every channel while it waits. Write responses
come back by ID in any order with 5% errors (none in the fast mode), and each
source checks that it gets exactly the responses of its own bursts in order.
Reads of 16 IDs return whole bursts in any order across IDs. Except in the
random mode, whose sources leave gaps, the slave fails the test when a burst
presented two cycles before has no WVALID while its beats are due. A reset
lands in the middle of a burst, and the master must keep its valids low until
the init sweep ends.

The ring testbench has a host memory model that adds random latency and
backpressure on every channel, takes beats from the cycle after their address
is presented, answers only after the address handshake, reorders responses
across IDs, injects SLVERR
and DECERR, and checks that every write falls in the ring, the index address
or the region of a second, multi-beat write source. Records are scored when
their index write gets its OKAY: every record made on its own must match its
notification exactly and appear once in order, every coalesced record must
stand for the records of its slot made before it, and traces may be dropped
only with a count. The interrupt is checked against the coalescing rule every
cycle, and the counters at the end of each phase. The phases are basic
delivery, count, timer and minimum-interval coalescing with software clearing
``IRQ_STATUS``, a full ring for 100,000 cycles, host errors with re-enable, and
a reset in mid-batch with a notification and register accesses in the first
cycle after it.

The spill testbench drives ``atr_spill`` through its own ports. A lane
stand-in keeps one copy of each slot: it applies passed and replayed events
and doorbells to it, returns the slot's record at an evict after a random
delay, takes the record back at an install, and completes each answered
command 1 to 40 cycles after its answer, in order. A host memory model answers
the read and write sources with random latency and back-pressure, returns read
data of different IDs interleaved and out of order, and injects SLVERR and
DECERR, at random or on command for one record. A reference written from the
"Spill" section of the specification keeps each ID's state, the events sent
while it was live and the latest of its doorbells. It checks that:

* every event is applied to the slot while the slot holds its flow, in arrival
  order, exactly once, or rejected as absent or failed as the ID state says;
* an install brings the record of the flow's current lifetime as last written
  back (header, version and every beat), and an evict names the slot's
  occupant;
* no install starts while the lanes still hold an evicted record of its slot
  (the stand-in has not returned its last beat);
* no read is issued for an ID with an unanswered write-back, for an ID that
  is not live, or for a record not written in the flow's current lifetime, and
  a retried write-back writes the same record;
* once traffic has settled, every live flow, on chip or in host memory, holds
  its latest producer count, granted exactly, with every event applied;
* counters 42 to 45 match the evicts, error responses, failures and dropped
  events seen, and counters 40 and 41 the installs and failed fetches;
* every miss without a host error is installed within the bound of "Misses
  and parking", every modify completes within the bound of "Commands with
  spill", and no flow is evicted by the scanner within its residency;
* every beat taken by a lookup is reported decided once traffic has settled.

Events and doorbells taken after a flow-failed record and before the first
rejected beat of that flow may be parked and dropped or rejected, as the
specification allows. The reference keeps such an event in the flow's list,
where a reject or the drop count takes it, and allows each such doorbell to
be rejected or not.

``make spill_cases`` measures the hit rate: 4,000 events and 4,000 doorbells
for resident flows pass in 4,000 cycles, one beat per clock on each stream.
Its S8 case measures a fetch-back 6,816 cycles after the eviction, with one
flow recorded, because the flow that evicted it is within its residency. Its command case checks modify and destroy of a flow in host memory
with the right and a wrong generation (answered once the flow is back and its
parked events have replayed, with counters 40 and 41 unchanged), a destroy of
a failed ID with a wrong generation, a destroy during which the fetch or the
write-back it waits for fails, and a create that waits for the fetch entry of its slot. S10 has a create and
a destroy that wait for a write response. The case also reads
``SPILL_ERROR``, ``SPILL_STATUS``, ``SPILL_RETRY`` and a refused
``SPILL_BASE_LO`` write after the failure cases.

.. list-table::
   :header-rows: 1

   * - Figure
     - Bound
     - Measured
     - Make target
   * - miss to install, worst
     - 348,418 cycles, checked against 56,864
     - 3,592 cycles (225 misses)
     - ``spill_cases``
   * - miss to install, worst, 2% host errors (292 misses with an error left out)
     - 348,418 cycles, checked against 56,864
     - 1,847 cycles (14,132 misses)
     - ``spill_random``
   * - modify among misses, longest wait to its completion
     - 212,394 cycles, checked against 34,656
     - 1,234 cycles (1,072 modifies)
     - ``spill_random``
   * - two backlogged flows of one slot over 200,000 cycles, shortest install to evict, smallest share on chip
     - 4,096 cycles, 16.75% (floor((T - D) / C) D of T, "Fetch-back"),
       checked against 18.15%
     - 8,109 cycles, 48.77%
     - ``spill_cases``
   * - three backlogged flows of one slot over 300,000 cycles, the same
     - 4,096 cycles, 9.93%, checked against 12.10%
     - 8,103 cycles, 32.49%
     - ``spill_cases``
   * - eight backlogged flows of one slot over 400,000 cycles, the same
     - 4,096 cycles, 2.79%, checked against 4.03%
     - 8,099 cycles, 12.18%
     - ``spill_cases``
   * - installs of the backlogged flows of one slot (2, 3 and 8 flows)
     - cyclic ID order
     - in order (23, 36 and 48 swaps)
     - ``spill_cases``
   * - residency mark made in the first cycle of a period, install to the
       fetch-back's evict
     - more than 2R = 8,192 cycles from the mark
     - 8,200 cycles
     - ``spill_cases``

At the top level the unit runs in the default build under the ``spill_*``
tests of ``dv/spill``.
