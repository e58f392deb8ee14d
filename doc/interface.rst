Atria-CC interface specification
================================

Atria-CC decides, for every flow of the NIC, how fast to send and on which
path. Feedback events from the receive parser update per-path windows and
round-trip estimates, the flow rate becomes a pacing gap, and a calendar wheel
releases at most one grant per clock to the transport. This document gives
everything that is seen at the ports and registers, so that the engine can be
verified from it alone. Types and constants named here are defined in
``atr_pkg`` (``rtl/pkg/atr_pkg.sv``).

Everything runs on ``clk_i``. All counters and positions in this document are
unsigned and wrap modulo 2^32 unless a width is given. "Signed difference"
means the 32-bit difference read as two's complement.

Builds and parameters
---------------------

Two builds ship from the same RTL. They have the same ports.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default build
     - Minimal build
     - Meaning
   * - ``Flows``
     - 4,096
     - 4,096
     - on-chip flow slots
   * - ``FlowSpaceLog2``
     - 16
     - 12
     - flow IDs accepted are below 2^FlowSpaceLog2
   * - ``Paths``
     - 8
     - 1
     - paths per flow
   * - ``FineSlots``, ``CoarseSlots``
     - 1,024, 1,024
     - 1,024, 1,024
     - wheel sizes
   * - ``SpillEn``, ``PathEn``, ``TelEn``
     - 1, 1, 1
     - 0, 0, 0
     - optional units

In the minimal build the flow slot of flow ID ``f`` is ``f`` itself. The
formal configuration uses 16 flows, two paths and eight slots of each kind.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk_i``
     - in
     - 1
     - clock, 384 MHz target
   * - ``rst_ni``
     - in
     - 1
     - asynchronous active-low reset, released synchronously inside
   * - ``time_ns_i``
     - in
     - 64
     - nanosecond time, synchronous to ``clk_i``, never decreasing
   * - ``irq_o``
     - out
     - 1
     - level interrupt, ``|(IRQ_STATUS & IRQ_ENABLE)``
   * - ``s_axil_*``
     - slave
     - 16 address, 32 data
     - AXI4-Lite: ``awvalid awready awaddr awprot wvalid wready wdata wstrb
       bvalid bready bresp arvalid arready araddr arprot rvalid rready rdata
       rresp``
   * - ``s_fb_tvalid_i``, ``s_fb_tready_o``, ``s_fb_tdata_i``
     - in
     - 128
     - feedback events, one descriptor per beat
   * - ``s_db_tvalid_i``, ``s_db_tready_o``, ``s_db_tdata_i``
     - in
     - 64
     - doorbells, one descriptor per beat
   * - ``m_gnt_tvalid_o``, ``m_gnt_tready_i``, ``m_gnt_tdata_o``
     - out
     - 64
     - grants, one descriptor per beat
   * - ``m_axi_*``
     - master
     - 64 address, 256 data, 4-bit ID
     - AXI4: ``aw{valid,ready,id,addr,len,size,burst}``,
       ``w{valid,ready,data,strb,last}``, ``b{valid,ready,id,resp}``,
       ``ar{valid,ready,id,addr,len,size,burst}``,
       ``r{valid,ready,id,data,resp,last}``

The streams follow the AXI4-Stream handshake: a beat transfers in a cycle
where valid and ready are both high, and the engine holds ``m_gnt_tvalid_o``
and ``m_gnt_tdata_o`` stable until the beat transfers. The engine's ready
outputs may depend on nothing but its own state.

The AXI4 master carries context spill records, event ring records and trace
records. It issues no transfer in the minimal build.

Reset and initialization
------------------------

There is one clock domain and one reset. ``rst_ni`` low clears all control
state and every register to its reset value (profiles and counters included)
and holds every ready and valid output low. The release of ``rst_ni`` is
synchronized by two flops, so the engine leaves reset in the second cycle
after ``rst_ni`` rises, and "after reset" below counts from then. Once out of
reset, an init
sweep clears every context RAM, builds the wheel's free list and clears the
bitmaps. It takes at most 2 x ``Flows`` + 64 cycles. Until it ends:

* ``s_fb_tready_o``, ``s_db_tready_o``, ``m_gnt_tvalid_o`` and every
  ``m_axi_*`` valid stay low;
* the AXI4-Lite slave is already served, so registers can be read and written
  from the first cycle after reset, and ``STATUS.init_done`` reads 0;
* a command pushed during the sweep waits in the command queue.

A reset asserted in mid-traffic drops every event, doorbell, command, grant
and completion in flight. After it, no flow exists.

Descriptor formats
------------------

Feedback event (128 bits, ``fb_desc_t``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 2:0
     - ``kind``
     - 1 ACK, 2 selective NACK, 3 congestion notification (CNP), 4 probe
       reply; 0 and 5 to 7 are malformed
   * - 3
     - ``retx``
     - the acknowledged packet was a retransmission (Karn's rule)
   * - 4
     - ``ecn``
     - the acknowledged bytes carried a congestion mark (ACK only)
   * - 7:5
     - ``path``
     - path index
   * - 23:8
     - ``flow``
     - flow ID
   * - 31:24
     - ``gen``
     - generation tag of the flow
   * - 47:32
     - ``aux``
     - NACK: lost bytes, informational; ignored otherwise
   * - 63:48
     - ``seq``
     - per-flow event sequence number written by the receiver
   * - 95:64
     - ``pos``
     - ACK and NACK: the path's byte position up to which every byte is
       acknowledged or known lost, in the numbering of the path's granted
       bytes (see below)
   * - 127:96
     - ``ts_echo``
     - the 32 low bits of ``time_ns_i`` echoed from the packet's send time

Byte positions count the bytes granted on one path of one flow since its
create, starting at 0. The transport stamps each packet with the path
position of its last byte and the receiver echoes the highest in-order
position. Because ``pos`` is cumulative, a lost or rejected ACK is repaired by
the next accepted one.

Doorbell (64 bits, ``db_desc_t``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 31:0
     - ``count``
     - absolute producer byte count of the flow since its create
   * - 47:32
     - ``flow``
     - flow ID
   * - 55:48
     - ``gen``
     - generation tag
   * - 63:56
     - reserved
     - ignored

Grant (64 bits, ``grant_desc_t``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 15:0
     - ``flow``
     - flow ID
   * - 23:16
     - ``gen``
     - generation of the flow when granted
   * - 26:24
     - ``path``
     - path index
   * - 27
     - ``probe``
     - 1 for a probe grant (no data, budget 0)
   * - 43:28
     - ``entropy``
     - the path's entropy value
   * - 63:44
     - ``budget``
     - bytes the transport may send, 1 to 65,536

Registers
---------

The AXI4-Lite slave decodes 16 address bits. Accesses must be 32-bit aligned
with ``wstrb`` = ``4'hF``. A write with any other strobe, a write to a
read-only register and any access to an unmapped address complete with
SLVERR and change nothing (a read returns 0). An address that is not a
multiple of 4 is unmapped. A read of a write-only register returns 0 with
OKAY and has no effect. Reads and writes are served one at a time. A write is
pending from its address handshake, and a read that arrives with or after it
waits for the write, so the read returns the new value. ``awprot`` and
``arprot`` are ignored.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0000
     - ``ID``
     - RO
     - 0x41545243
     - "ATRC"
   * - 0x0004
     - ``VERSION``
     - RO
     - 0x00010000
     -
   * - 0x0008
     - ``BUILD``
     - RO
     - build
     - [3:0] paths, [8:4] flow space log2, [12:9] log2 of ``Flows``,
       [16] spill, [17] path unit, [18] telemetry
   * - 0x0010
     - ``STATUS``
     - RO
     - 0
     - [0] init_done
   * - 0x0020
     - ``CLOCK_SCALE``
     - RW
     - 0x00624DD3
     - clock cycles per ns, UQ8.24 (0.384)
   * - 0x0024
     - ``MAX_RTT``
     - RW
     - 1,000,000
     - [23:0] largest accepted RTT sample in ns
   * - 0x0028
     - ``SEQ_AHEAD``
     - RW
     - 1,024
     - [15:0] largest accepted forward jump of ``seq``
   * - 0x0040 + 4c
     - ``CLASS_QUANTUM[c]``
     - RW
     - 65,536
     - [19:0] deficit round-robin quantum of class c in bytes, c = 0..7
   * - 0x0080
     - ``IRQ_STATUS``
     - RW1C
     - 0
     - [0] completion, [1] command overflow, [2] ring, [3] ring error,
       [4] host error
   * - 0x0084
     - ``IRQ_ENABLE``
     - RW
     - 0
     - mask, same bits
   * - 0x0100
     - ``CMD_ARG0``
     - RW
     - 0
     - [15:0] flow, [23:16] gen, [27:24] profile, [30:28] class
   * - 0x0104
     - ``CMD_ARG1``
     - RW
     - 0
     - [3:0] paths (1 to ``Paths``), [15:8] tag, [31:16] entropy seed
   * - 0x0108
     - ``CMD_ARG2``
     - RW
     - 0
     - [4p+3:4p] weight of path p
   * - 0x010C
     - ``CMD_PUSH``
     - WO
     -
     - [1:0] opcode: 1 create, 2 modify, 3 destroy
   * - 0x0110
     - ``CMD_STATUS``
     - RO
     - 0
     - [4:0] commands queued, [8] queue full
   * - 0x0120
     - ``CPL_DATA``
     - RO, pops
     - 0
     - [0] valid, [3:1] status, [5:4] opcode, [15:8] tag, [31:16] flow
   * - 0x0124
     - ``CPL_STATUS``
     - RO
     - 0
     - [4:0] completions queued
   * - 0x0200
     - ``PROFILE_COMMIT``
     - WO
     -
     - [15:0] one bit per profile to copy from shadow to active
   * - 0x0400 + 4i
     - ``COUNTER[i]``
     - RO
     - 0
     - 32-bit saturating counters, i = 0..31
   * - 0x0480
     - ``COUNTER_CLEAR``
     - WO
     -
     - any write clears every counter
   * - 0x1000 + 64p + w
     - ``SHADOW[p]``
     - RW
     - 0
     - profile p, word offset w (table below)
   * - 0x2000 + 64p + w
     - ``ACTIVE[p]``
     - RO
     - 0
     - active copy of profile p

Commands
~~~~~~~~

Software writes ``CMD_ARG0`` to ``CMD_ARG2`` and then ``CMD_PUSH``, which
places the command with a copy of the three argument registers in a 16-entry
queue. A push to a full queue completes with SLVERR, is dropped and sets
``IRQ_STATUS[1]``. Every queued command produces exactly one completion, in
push order, in a 16-entry completion queue. A read of ``CPL_DATA`` returns the
oldest completion with bit 0 set and removes it, or returns 0 when the queue is
empty. Pushing a completion sets ``IRQ_STATUS[0]``. While the completion queue
is full, commands wait.

.. list-table::
   :header-rows: 1

   * - Status
     - Code
     - When
   * - OK
     - 0
     - done
   * - EXISTS
     - 1
     - create of a slot that holds a live flow
   * - NO_FLOW
     - 2
     - modify or destroy of a flow that is not live or whose generation
       differs
   * - BAD_PROFILE
     - 3
     - create or modify naming a profile whose active copy has ``valid`` 0
   * - BAD_ARG
     - 4
     - opcode 0, flow ID outside the flow space, or (create only) paths
       outside 1 to ``Paths``

Checks are made in the order of the table from the bottom up: BAD_ARG first,
then BAD_PROFILE, then EXISTS or NO_FLOW. A failed command changes nothing.

* **Create** makes the flow live with the given generation, profile, class,
  path count, weights and entropy seed. Path p gets entropy ``seed + p``
  (16-bit). Every per-flow and per-path state is set as the control law
  states below, both byte counts of every path (granted G and completed C)
  and the producer and granted byte counts of the flow are set to 0, and the
  flow starts idle.
* **Modify** changes the profile, the class and the weights of a live flow
  whose generation matches. Paths, entropy and all congestion state are kept.
  The flow's rate is recomputed with the new profile's clamps at once.
  A new window clamp applies to a path at that path's next event.
* **Destroy** makes the flow not live. Events and doorbells for it are then
  rejected (NO_FLOW for events, the generation check for doorbells).

Profiles
~~~~~~~~

Sixteen profiles hold the congestion parameters. Each has a shadow copy,
written by software, and an active copy used by the lanes. A write of
``PROFILE_COMMIT`` copies the shadow of every profile whose bit is set to its
active copy in one cycle. An op samples every field of its profile when it
reads its flow context and carries the values with it, so a commit takes effect between
two ops and an op never sees a mix of old and new fields. An event whose
beat transfers more than 32 cycles before the ``PROFILE_COMMIT`` write's
address handshake uses the old values, one that transfers more than 32 cycles
after the write response uses the new values, and one in between uses either
set whole, because an event samples its profile several cycles after its beat
transfers. The grant lane follows the same rule for the quantum and burst
allowance of a grant.

.. list-table::
   :header-rows: 1

   * - Word
     - Fields
   * - 0x00
     - [3:0] ``mtu_log2``, [8:4] ``quantum_log2``, [11:9] ``srtt_shift``,
       [14:12] ``clamp_shift``, [18:15] ``alpha_shift``, [31] ``valid``
   * - 0x04
     - [15:0] ``ai``, [23:16] ``beta``
   * - 0x08
     - [23:0] ``target_ns``
   * - 0x0C
     - [23:0] ``wnd_init``
   * - 0x10
     - [23:0] ``wnd_floor``
   * - 0x14
     - [23:0] ``wnd_ceil``
   * - 0x18
     - [23:0] ``init_rtt_ns``
   * - 0x1C
     - ``rate_min``, UQ8.24 bytes per ns
   * - 0x20
     - ``rate_max``, UQ8.24 bytes per ns
   * - 0x24
     - ``min_window_ns``
   * - 0x28
     - [23:0] ``burst_cycles``
   * - 0x2C
     - [7:0] ``tb_depth``, [12:8] ``tb_shift``
   * - 0x30
     - ``rto_ns``

Word offsets 0x34 to 0x3C of a profile are unmapped. Bits not listed read 0
and ignore writes. The lanes use effective values: ``mtu_log2`` is clamped to
8..13, ``quantum_log2`` to 8..16, ``srtt_shift`` and ``alpha_shift`` of 0 act
as 1. A rate of 100 Mb/s is 0.0125 bytes per ns (0x00033333) and 800 Gb/s is
100 bytes per ns (0x64000000).

Counters
~~~~~~~~

Counters saturate at 2^32 - 1. A clear and an increment of the same counter
in the same cycle leave it at 0.

.. list-table::
   :header-rows: 1

   * - Index
     - Counts
   * - 0 to 11
     - events rejected, by cause (table in "Sanitizing")
   * - 16
     - events accepted
   * - 17
     - doorbells accepted (count written)
   * - 18
     - doorbells rejected for generation (or flow not live)
   * - 19
     - doorbells rejected for flow range
   * - 20
     - doorbells ignored because their count was not ahead
   * - 21
     - data grants
   * - 22
     - probe grants
   * - 23
     - event-lane replays
   * - 24
     - reschedules refused by the wheel
   * - 25
     - commands completed
   * - 26
     - granted bytes (wraps instead of saturating)
   * - 27
     - epoch updates

Sanitizing
----------

An event is accepted or rejected for exactly one cause, the first that
applies in the order below. A rejected event is counted in ``COUNTER[cause]``
and changes no other state. An accepted event is counted in ``COUNTER[16]``.

Let ``t`` be ``time_ns_i`` in the cycle the event's beat transfers and
``t32 = t[31:0]``. The RTT sample is taken only by an ACK or a probe reply
with ``retx`` 0, and is ``s = t32 - ts_echo`` as a signed difference.

.. list-table::
   :header-rows: 1

   * - Code
     - Cause
     - Rejected when
   * - 0
     - flow range
     - ``flow >= 2^FlowSpaceLog2``
   * - 1
     - kind
     - ``kind`` is 0 or above 4
   * - 2
     - path
     - ``path >= Paths``, or (after the flow checks) ``path >=`` the flow's
       path count
   * - 3
     - future timestamp
     - a sample is taken and ``s < 0``
   * - 4
     - stale timestamp
     - a sample is taken and ``s > MAX_RTT``
   * - 5
     - no flow
     - the flow's slot holds no live flow with this ID
   * - 6
     - generation
     - ``gen`` differs from the flow's generation
   * - 7
     - sequence window
     - see below
   * - 8
     - duplicate
     - see below
   * - 9
     - bytes
     - ACK or NACK whose ``pos`` lies past the path's granted count G
   * - 10
     - rate
     - the flow's event-rate bucket is empty
   * - 11
     - spill failed
     - default build only: the flow's host record could not be fetched

The path check against the flow's own path count is made after the
generation check and before the sequence check.

Sequence window and duplicates
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each flow keeps ``seq_hi`` (16 bits), a 32-bit map and a valid bit, cleared
at create. For an event with sequence number ``q``:

* If the valid bit is 0, the event passes and sets ``seq_hi = q``,
  ``map = 1`` and the valid bit.
* Otherwise let ``delta = q - seq_hi`` as a signed 16-bit difference.
* ``delta > 0``: reject (sequence window) if ``delta > SEQ_AHEAD``. Otherwise
  the event passes, ``map = (map << delta) | 1`` (bits past 31 are lost, so
  the map is 1 when ``delta >= 32``) and ``seq_hi = q``.
* ``delta <= 0``: let ``age = -delta``. Reject (sequence window) if
  ``age >= 32``, reject (duplicate) if ``map[age]`` is 1, otherwise the event
  passes and sets ``map[age]``.

The map and ``seq_hi`` change only when the event is accepted.

Bytes check
~~~~~~~~~~~

For an ACK or NACK on path p, let ``d = pos - C[p]`` and ``g = G[p] - C[p]``
(both modulo 2^32), where G is the engine's granted count for the path. The
event is rejected if ``d``, read as signed, is above 0 and ``d > g`` read
unsigned. Note that the event lane reads G from a mirror that lags the grant
lane by at most 8 cycles, never ahead of it. No real ACK can arrive that
early, so the lag is invisible to a fabric with any delay.

Event-rate bucket
~~~~~~~~~~~~~~~~~

Each flow has ``tokens`` (8 bits) and ``tb_stamp`` (32 bits), set at create to
``tb_depth`` and ``t32``. When ``tb_depth`` is 0 the check always passes and
changes nothing. Otherwise, with ``add = min((t32 - tb_stamp) >>
tb_shift, 255)`` and ``avail = min(tokens + add, tb_depth)``, the event is
rejected if ``avail = 0``. An accepted event sets ``tokens = avail - 1`` and,
if ``add > 0``, ``tb_stamp = t32``.

Control law
-----------

The state below is bit-exact. Every op changes its flow in the strict order in
which the flow's events and commands were accepted, so the result depends on
the order and on each event's ``t``, never on timing inside the engine.

Formats
~~~~~~~

.. list-table::
   :header-rows: 1

   * - State
     - Per
     - Format
   * - ``cwnd``
     - path
     - 24 bits, UQ16.8 packets of 2^mtu_log2 bytes
   * - ``srtt``
     - path
     - 28 bits, UQ24.4 ns
   * - ``rtt_min``
     - path
     - 24 bits ns, 0xFFFFFF when no sample
   * - ``min_stamp``, ``epoch_start``
     - path
     - 32 bits ns (low bits of ``t``)
   * - ``alpha``
     - path
     - 16 bits, UQ0.16 ECN fraction
   * - ``ecn_seen``
     - path
     - 1 bit, a mark arrived since the last epoch
   * - ``inv_srtt``
     - path
     - reciprocal of ``srtt``: 16-bit mantissa and 6-bit exponent
   * - ``rate``
     - path
     - 32 bits, UQ8.24 bytes per ns
   * - ``C``
     - path
     - 32 bits, completed bytes
   * - ``gap``
     - flow
     - 32 bits, UQ8.24 cycles per byte

``sat(x, n)`` is ``min(x, 2^n - 1)``. ``clamp(x)`` is
``min(max(x, wnd_floor), wnd_ceil)``, so the ceiling wins when the floor is
above it. ``>>>`` is an arithmetic shift that rounds toward minus infinity.
Every multiply is exact before its shift, and every right shift truncates.

Reciprocal
~~~~~~~~~~

``RECIP(x)`` takes an unsigned value of up to 32 bits (0 is taken as 1) and
returns ``y`` (24 bits) and ``e``, with ``1/x`` close to ``y * 2^-24 *
2^-e``:

#. ``e`` is the index of the most significant set bit of ``x``, and ``n =
   x << (31 - e)`` in 32 bits.
#. ``i = n[30:21]``, ``m = n[31:8]`` (24 bits).
#. ``y0 = T[i]`` with ``T[i] = round(65536 * 2048 / (2049 + 2i))``, rounding
   half up, for i = 0..1023.
#. ``q = (m * y0) >> 16`` and ``t = 2^24 - q``, both 25 bits.
#. ``y = (y0 * t) >> 15``.

The 16-bit mantissa used by the rate path is ``y[23:8]``.

Per-event update
~~~~~~~~~~~~~~~~

An accepted event updates its path p as follows. Fields not named keep their
value.

* **RTT sample** (ACK or probe reply, ``retx`` 0), with ``s`` from
  "Sanitizing":

  * ``limit = (srtt >> 4) << clamp_shift`` and ``sc = min(s, limit)``.
  * If ``sc <= rtt_min`` or ``t32 - min_stamp > min_window_ns``:
    ``rtt_min = sc`` and ``min_stamp = t32``.
  * ``srtt = max(srtt + (((sc << 4) - srtt) >>> srtt_shift), 16)``, with the
    difference taken signed.

* **ECN fraction** (ACK and CNP): with ``mark`` the ACK's ``ecn`` bit, or 1
  for a CNP, ``alpha = alpha + (((mark ? 65535 : 0) - alpha) >>>
  alpha_shift)``, signed. A mark sets ``ecn_seen``.
* **Completed bytes** (ACK and NACK): if ``d`` (from the bytes check) is above
  0 read as signed, ``C = pos``.
* **Epoch** (ACK only): the op is an epoch op when ``t32 - epoch_start >=
  srtt_before >> 4``, where ``srtt_before`` is the value before this event's
  sample. An epoch op sets ``epoch_start = t32``, clears ``ecn_seen`` after
  the window update below has used it, and counts in ``COUNTER[27]``.

Window update
~~~~~~~~~~~~~

Every accepted event sets ``cwnd = clamp(cwnd)`` with its profile's floor and
ceiling. An epoch op instead computes, from the values after this event's
RTT and ECN updates and the ``inv_srtt`` held before this event:

#. ``excess = max(0, srtt - ((rtt_min + target_ns) << 4))``.
#. ``u = sat((excess * mant) >> exp, 16)`` with ``(mant, exp)`` the held
   ``inv_srtt``.
#. ``v = (u * beta) >> 8``.
#. ``d1 = (cwnd * v) >> 16``, and ``d2 = (cwnd * alpha) >> 17`` when
   ``ecn_seen`` is 1, else 0. ``dec = max(d1, d2)``.
#. ``cwnd = clamp(sat(cwnd + ai, 24) - dec)``. Both decreases are below
   ``cwnd``, so the difference is never negative.

Every epoch op applies the increase and takes the decrease from the increased
window, so the window settles where the mean decrease per epoch equals ``ai``.
Lost ACKs and rejected events leave fewer events in an epoch, and a smaller
share ``p`` of epochs sees a mark. The settling point moves in proportion to
``p``, where a rule that applied either the increase or the decrease would move
it with ``p / (1 - p)``. The ``alpha`` and ``srtt`` averages settle to the same
values whatever the number of events, and only their response time changes.

Rate and gap
~~~~~~~~~~~~

After the window, every accepted event recomputes:

#. ``inv_srtt``: ``(y, e) = RECIP(srtt)``, ``mant = y[23:8]``, ``exp = e``.
#. The path rate ``P = cwnd * mant`` and ``sh = mtu_log2 + 4 - exp``;
   ``rate[p] = sat(P << sh, 32)`` when ``sh >= 0``, else
   ``sat(P >> -sh, 32)``.
#. The flow rate ``R = min(max(sat(sum of rate[q] over eligible paths q, 32),
   rate_min), rate_max)``. Without the path unit a path is eligible when it
   is below the flow's path count.
#. The gap ``(y, e) = RECIP(R)``, ``Q = CLOCK_SCALE * y[23:8]`` and ``gap =
   sat(Q >> (e - 8), 32)`` when ``e >= 8``, else ``sat(Q << (8 - e), 32)``.
#. The published window ``W[p] = (cwnd << mtu_log2) >> 8`` bytes.

A create sets, for every path below the path count: ``cwnd =
clamp(wnd_init)``, ``srtt = max(init_rtt_ns, 1) << 4``, ``rtt_min =
0xFFFFFF``, ``min_stamp = epoch_start = t32``, ``alpha = 0``, ``ecn_seen =
0``, ``C = 0``, ``inv_srtt`` and ``rate`` from the steps above. Paths at or
above the count get rate 0 and are not eligible. Here ``t32`` is the time the
command is issued in the event lane, which the model takes as free. A modify
recomputes ``R`` and ``gap`` from the held rates with the new profile. A
destroy publishes eligibility 0 and the gap of a flow rate clamped up from 0,
which the grant lane does not use. A create writes PARAM_PATH for every path
of the build, and paths at or above the count get the create window and C =
0 but are not eligible.

Pacing and grants
-----------------

The grant lane keeps, per flow, the producer count ``P`` (written by
doorbells), the granted count ``Gf``, and a virtual time ``v`` in cycles with
24 fractional bits (56 bits, modulo 2^56). ``now`` is a 32-bit cycle counter
that starts at 0 when reset ends.

Doorbells
~~~~~~~~~

A doorbell is rejected for flow range when ``flow >= 2^FlowSpaceLog2`` and
for generation when the flow's slot holds no live flow with this ID or
``gen`` differs. Otherwise its
count is written only if ``count - P`` read as signed is above 0, and
ignored (``COUNTER[20]``) if not, so a late or duplicated doorbell is
harmless. A doorbell that writes the count of an idle flow wakes it.

Grant decision
~~~~~~~~~~~~~~

When a live flow comes due, the grant lane computes its backlog ``B = P -
Gf``. Path p is open when it is eligible and ``G[p] - C[p] < W[p]``
(unsigned), with C and W the values published by the event lane.

* ``B = 0``: the flow goes idle and issues nothing.
* No open path: the flow is blocked and issues nothing. A later event that
  advances C, raises a window, changes eligibility or lowers the gap wakes
  it.
* Otherwise a grant goes out on the chosen open path with ``budget =
  min(2^quantum_log2, B)``. A grant may overshoot the window by less than one
  budget. Then ``G[p] += budget`` and ``Gf += budget``.

Path choice among open paths is by smooth weighted round robin with weight
``w + 1`` for a weight field ``w``; the minimal build always uses path 0.

Virtual time
~~~~~~~~~~~~

For each grant, with ``start`` the virtual time used for it:

* a flow woken from idle or blocked uses ``start = max(v, now << 24)``;
* a flow that comes due from the wheel uses ``start = max(v, (now -
  burst_cycles) << 24)``, so a stall never releases more than
  ``burst_cycles`` of backlog at once;
* then ``v = start + budget * gap`` and, if backlog remains, the flow is due
  at cycle ``v >> 24``.

"Max" compares the 32-bit integer parts as a signed difference. The wheel
releases a due flow no earlier than its due cycle and, unless other flows or
backpressure delay it, within 8 cycles after it. So over many grants a lone
flow sends ``1/gap`` bytes per cycle exactly, and each grant's spacing from
the previous one is within 8 cycles of ``budget * gap``.

Latency
~~~~~~~

An event takes effect in the grant lane within 24 cycles. Without a bank
conflict, the PARAM values an event publishes are written at most 20 cycles
after its beat transfers, and the grant lane reads PARAM at most 4 cycles
before it inserts a flow into the wheel. So every insertion of a flow at
cycle T uses the values of every event of that flow whose beat transferred
at T - 24 or earlier. A blocked or idle flow woken by an event needs the
attention server as well, and its wake latency is measured but has no
figure of its own.

A gap that falls by more than a quarter while a flow waits in the wheel moves
its due time earlier, to ``(v_last + budget_last * gap) >> 24`` from the last
grant's start and budget. A reschedule the wheel refuses leaves the old due
time and counts in ``COUNTER[24]``.

Ordering where requests meet
----------------------------

* Events of one flow take effect in the order their beats transfer. Order
  across flows is free: a bank conflict can delay one flow's event behind a
  later event of another flow. The event lane keeps its contexts in four
  banks, and the bank of flow slot s is the XOR of the 2-bit fields of s.
  Events of many flows of one bank issued back to back can fill the bank's
  write buffer, and the lane then takes at least one event every two cycles.
* A command and events of the same flow are ordered at the event lane's
  arbiter. For events whose beats transfer between the ``CMD_PUSH`` write and
  the command's completion, the order is free. Events before the push and
  after the completion are ordered before and after the command.
* Doorbells and commands meet in the doorbell path with the same rule.
* Grants issued after a destroy's completion never name the destroyed
  generation. Grants between the push and the completion may.
* A profile commit and ops in flight: an op uses the active profile as it was
  when the op issued.
* A read and a write on AXI4-Lite pending together: the write goes first.
* ``IRQ_STATUS``: a set and a write-one-to-clear of the same bit in one cycle
  leave it set.
* ``CPL_DATA``: a completion pushed in the cycle of a read is not returned by
  that read.
* Counters: see "Counters".

Interrupt
---------

``irq_o`` is the OR of ``IRQ_STATUS & IRQ_ENABLE``, a level. Status bits are
sticky until written with 1, so an event that arrives while the handler runs
keeps the line high.

Default-build units
-------------------

The rules below belong to units of the default build that are not in the
minimal build. They are fixed here so that the shared formats do not change
when the units arrive. Their registers sit at 0x0300 to 0x03FC and read as
unmapped (SLVERR) in the minimal build.

Timers
~~~~~~

A path times out when it has inflight (``G - C`` above 0) and ``t32 -
max(progress, start)`` exceeds the profile's ``rto_ns``, where ``progress`` is
the time of the last ACK or NACK that advanced C on the path and ``start`` is
the ``start_ns`` of the GRANTED entry, the time of the last grant that found
the path empty. "Max" compares as a signed difference. So a path that was
quiet for a long time and is granted again is measured from that grant, not
from its last ACK. A timeout sets ``C = G``, the window to the floor and
counts the path's consecutive timeouts. With the path unit, the third
consecutive timeout fails the path and a probe reply makes it active again.

Spill
~~~~~

With spill, the slot of flow ID ``f`` is ``f[11:0]`` and each of the 65,536
IDs has a state held on chip (absent, live, failed), cleared by the init
sweep and written by create, destroy and host failure. An event or doorbell
for an ID whose state is not live is rejected (no flow, or spill failed) and
never starts a fetch, so stale records in host memory are never installed
after a reset. An evicted flow that still has backlog, inflight or a probing
path is recorded on chip, and recorded flows are fetched back in rotation
within 65,536 cycles of their eviction even when no event or doorbell comes
for them.

Event ring
~~~~~~~~~~

Records are 32 bytes: word 0 holds the record type in [7:0], the coalesced
flag in [8] and the flow ID in [31:16], word 1 the generation in [7:0] and the
path in [10:8], words 2 and 3 the 64-bit time, and words 4 to 7 the payload
(for a host error, the last producer count in word 4). After each batch the
engine writes the 32-bit producer index to a host address, only once every
record of the batch has its OKAY response, and sets ``IRQ_STATUS[2]`` only
after the index write's own response.
