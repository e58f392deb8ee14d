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
* A credit counts the addresses sent whose last beat has not been sent. The W
  output is valid only while the credit is above 0, so the slave never sees a
  beat ahead of its address.
* Write responses go to the source named by BID, with that source's ready as
  BREADY. The ring's ready is always high. AR and R pass through a skid
  buffer and straight to the read source.

All outputs to the slave are flops of the skid buffers. Requests are not
granted until the init sweep ends. The master checks its own handshakes with
concurrent assertions and, in simulation, follows every burst sent to check
WLAST on its last beat.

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

The histograms are 2 x 128 cells of 32 bits in flops, incremented in place two
cycles after the tap. The tap is an input of ``atr_tel`` for each accepted
event (``tap_valid_i`` and ``tel_tap_t``): flow, generation, path, whether an
RTT sample was taken and its value, and the state after the event (``alpha``,
``pos``, ``srtt``, ``cwnd`` and the flow rate). ``atr_top`` merges the trace
records into the ring's notification port in cycles without a lane
notification.

The sample count must follow the beats on ``s_fb`` rather than the lane's
output, because a ``TEL_SAMPLE`` write lands while earlier events are still in
the lane. We keep two counts for this:

* the events in the lane, up by one for every feedback beat and down by one
  for every event that leaves publish (``tap_event_o``, accepted or not);
* the older events, loaded from the first count when ``TEL_SAMPLE`` is
  written and counted down as events leave.

The lane holds events in beat order, so the older events are exactly the next
ones to leave. They are counted under the value in force before the write,
held in ``active_q``. The first accepted event after them starts the new count
with the written value. ``COUNTER[39]`` takes one increment per cycle, so a
drop in ``atr_tel`` and a drop of an older trace record in the ring intake in
the same cycle would count once. ``atr_tel`` takes the ring's drop pulse and
keeps the extra one in a small count (at most three) that drains in the next
cycles without a drop.

Verification
------------

The unit testbenches are in ``dv/unit/evt``. They run under Verilator 5.052
with assertions on and random initial state.

.. list-table::
   :header-rows: 1

   * - Test
     - Setup
   * - ``evt_small``
     - ``atr_csr``, ``atr_evt`` and ``atr_hmem`` with 64 flow slots
   * - ``evt_full``
     - the same with 4,096 flow slots
   * - ``tel``
     - ``atr_tel`` alone, behind a model of the event lane that lets events
       out 4 to 40 cycles after their beats in beat order, with
       ``TEL_SAMPLE`` written under traffic and ring drops that meet the
       unit's own

The ring testbench has a host memory model that adds random latency and
backpressure on every channel, reorders responses across IDs, injects SLVERR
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
