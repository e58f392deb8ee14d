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
* a command pushed during the sweep is kept and runs after it.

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
``arprot`` are ignored. Bits that the tables do not list in an RW register
read 0 and ignore writes, and so do bits called ignored (``RING_BASE_LO[4:0]``,
``RING_INDEX_ADDR_LO[1:0]``). ``CMD_ARG2`` and ``TEL_SAMPLE`` keep all 32 bits.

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
     - [4:0] commands in the command queue, [8] queue full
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
   * - 0x0500 + 4(i - 32)
     - ``COUNTER[i]``
     - RO
     - 0
     - 32-bit saturating counters, i = 32..63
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

``CMD_STATUS[4:0]`` counts the commands in the 16-entry command queue. The
lanes take commands from it as they can, also during the init sweep and while
the completion queue is full, and how many more commands the lanes hold
beyond the queue is free.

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
transfers. The grant lane follows the same rule for the quantum, the
``mtu_log2`` of the open test and the burst allowance of a grant. Apart from
the command check and the timer's ``cap`` ("Retransmit timeout"), nothing
reads ``valid``, so every op of a live flow uses the active copy's fields as
they are, whether or not the profile is valid.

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
     - ``rto_ns``, 0 disables timeouts
   * - 0x34
     - ``probe_ns``, 0 means ``rto_ns``

Word offsets 0x38 to 0x3C of a profile are unmapped. The lanes use effective
values: ``mtu_log2`` is clamped to 8..13, ``quantum_log2`` to 8..16,
``srtt_shift`` and ``alpha_shift`` of 0 act as 1. A rate of 100 Mb/s is 0.0125
bytes per ns (0x00033333) and 800 Gb/s is 100 bytes per ns (0x64000000).

Counters
~~~~~~~~

Counters saturate at 2^32 - 1, except those marked as wrapping. A clear and an increment of the same counter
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
     - completions pushed into the completion queue
   * - 26
     - granted bytes (wraps instead of saturating)
   * - 27
     - epoch updates
   * - 28
     - retransmit timeouts
   * - 29
     - path failures (path unit)
   * - 30
     - bytes reported lost by NACKs (wraps)
   * - 31
     - path recoveries by probe reply (path unit)
   * - 32
     - timer checks
   * - 33
     - bytes marked lost by timeouts (wraps)
   * - 34
     - event-ring records delivered
   * - 35
     - records that entered the overflow queue
   * - 36
     - records folded into a sticky flag
   * - 37
     - host write errors of the event ring
   * - 38
     - settings of ``IRQ_STATUS[2]``
   * - 39
     - trace records dropped (telemetry)
   * - 40 to 47
     - spill (see "Spill")
   * - 48 to 63
     - reserved, read 0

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
     - default build only: the flow's host record was lost (checked in the
       place of cause 5)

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
   rate_min), rate_max)``. A path is eligible when it is below the flow's
   path count and, with the path unit, neither failed nor probing.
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
ignored (``COUNTER[20]``) if not, so a late or duplicated doorbell never
moves the count back. A doorbell that writes the count of an idle flow wakes
it. With the spill unit, a doorbell for a flow in host memory is held in the
flow's fetch entry, which keeps the counts of two generations. Only a
doorbell of a third generation holds the doorbell stream until that flow's
install (see "Misses and parking").

Grant decision
~~~~~~~~~~~~~~

When a live flow comes due, the grant lane computes its backlog ``B = P -
Gf``. Path p is open when it is eligible and ``G[p] - C[p] < W[p] +
2^mtu_log2`` (unsigned), with C and W the values published by the event lane
and the effective ``mtu_log2`` of the flow's profile.

The packet above the window covers one lost ACK. Bytes that were delivered
but whose ACK was lost or rejected stay in ``G - C`` until the next accepted
ACK, because ``pos`` is cumulative. Without the allowance such a flow would
be closed for that time with less data in flight than its window, and at a
window of a few packets the law would settle at a larger window than under
a clean stream for the same rate (use case 3). The engine cannot tell a lost
ACK from one still on its way, so the allowance holds on clean streams too,
and a path at a window floor of one packet can have two in flight. A
window of 0 keeps a path open while ``G - C`` is below ``2^mtu_log2``. A
profile commit wakes no flow, so a blocked flow that a commit raising
``mtu_log2`` would open stays blocked until its next event.

* ``B = 0``: the flow goes idle and issues nothing.
* No open path: the flow is blocked and issues nothing. A later event that
  advances C, raises a window, changes eligibility or lowers the gap wakes
  it.
* Otherwise a grant goes out on the chosen open path with ``budget =
  min(2^quantum_log2, B)``. ``G - C`` may then exceed ``W + 2^mtu_log2`` by
  less than one budget. Then ``G[p] += budget`` and ``Gf += budget``.

Path choice among open paths follows "Path choice (path unit)"; without the
path unit every grant uses path 0. A pending probe request takes the place of
a data grant ("Probe grants").

A live flow that pops before ``v >> 24`` (an early pop) gets no data grant,
whatever its backlog and paths. Such pops follow the moves of "Latency" (a
flow made due at once to read a new PARAM entry). The pop computes ``v' =
start_last + budget_last * gap`` from the start and budget of the flow's last data
grant and the gap it reads, takes ``v = v'`` whether ``v' >> 24`` is earlier or
later than ``v >> 24``, and reinserts the flow at the new ``v >> 24``. It sends
a pending probe grant as any decision does.

Virtual time
~~~~~~~~~~~~

For each grant, with ``start`` the virtual time used for it:

* a flow woken from idle or blocked uses ``start = max(v, now << 24)``, but a
  wake of a flow with backlog that finds ``v >> 24`` ahead of ``now`` issues
  no data grant and inserts the flow at its due, as an early pop does;
* a flow that comes due from the wheel uses ``start = max(v, (now -
  burst_cycles) << 24)``, so a stall never releases more than
  ``burst_cycles`` of backlog at once;
* then ``v = start + budget * gap`` and, if backlog remains, the flow is due
  at cycle ``v >> 24``.

"Max" compares the 32-bit integer parts as a signed difference, except that
a ``v >> 24`` that reads 2^25 cycles or more ahead of ``now`` counts as behind
it, here and in the early test of a pop or wake. No flow runs that far ahead,
because ``budget * gap`` is below 2^24 cycles, so such a ``v`` was left behind
by more than 2^31 cycles. A ``v`` left behind by 2^32 - 2^25 to 2^32 cycles
(11.10 to 11.18 s at 384 MHz), modulo 2^32, reads as less than 2^25 cycles
ahead again and holds the flow until that due. The wheel
releases a due flow no earlier than its due cycle and, unless other flows or
backpressure delay it, within 8 cycles after it. So over many grants a lone
flow sends ``1/gap`` bytes per cycle exactly, and each grant's spacing from
the previous one is within 8 cycles of ``budget * gap``.

Latency
~~~~~~~

An event reaches the flow's next wheel insertion within 24 cycles when there
is no bank conflict or spill miss. Every insertion that reaches the wheel at
cycle T either carries a due computed from the PARAM values of every event of
its flow whose beat transferred at T - 24 or earlier, or is due at once. The
figure is derived as follows:

* the PARAM values an event publishes are written at most 20 cycles after its
  beat transfers, so the events with beats at T - 24 or earlier are written by
  T - 4;
* every decision reads PARAM exactly 4 cycles before it retires, because no
  stage between the read and the retire ever stalls, and a read in the cycle
  of a write returns the new entry;
* an insertion that reaches the wheel in its decision's retire cycle read PARAM
  at T - 4;
* an insertion that waits in the insertion queue (behind a reschedule or an
  early pop, or for a cycle of the wheel's insertion port low) is made due at
  once when a PARAM_FLOW write of its slot comes after its decision's read and
  no later than T - 4.

The wait in the queue is therefore not part of the figure and has no bound of
its own. A node made due at once pops as an early pop, which reads PARAM again,
issues no data grant and reinserts the flow at the due of the new gap ("Grant
decision"), so the change costs the flow one extra pass through the lane. An
insertion due at once carries no gap and meets the rule by itself. The grant of
a decision that retires at T uses the values of every event whose beat
transferred at T - 24 or earlier, and it leaves at T or later. A blocked or idle
flow woken by an event needs the attention server as well, and its wake latency
is measured but has no figure of its own.

With bank conflicts or spill ops a publish has no bound of its own, because an
event waits behind the events of its bank and behind a beat held at the head
of the feedback stream, including the few beats already taken from ``s_fb``.

Probe requests and gap falls
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Every decision of a flow (a pop from the wheel, a wake, a command) reads
PARAM four cycles before it retires. A probe request, or a gap that falls by
more than a quarter, published at cycle T reaches the flow at the first
decision that reads PARAM at T or later:

=========================================  ===================================================
Flow at cycle T                            Next decision that reads PARAM
=========================================  ===================================================
idle or blocked                            the wake by the attention server
in a decision that has not yet read PARAM  that decision
in a decision that has read PARAM and      the pop of a node due at once, made by the
leaves the flow in the wheel, or waiting   attention server when ``v >> 24`` is more than 8
                                           cycles after ``now`` as the attention op issues
                                           and the op finds a probe request not yet sent or
                                           a due earlier than ``v >> 24`` from the gap it
                                           reads (as for an early pop below), else the pop
                                           at the flow's own due
=========================================  ===================================================

A pop that comes before ``v >> 24`` (an early pop) issues no data grant. It
sends a pending probe grant, if there is one, and reinserts the flow at
``(start_last + budget_last * gap) >> 24``, with the gap it reads and the start
and budget of the flow's last data grant, and that value becomes ``v``. So a
flow waiting in the wheel sends its probe grant one round trip after the
attention op, and a gap fall moves its due earlier as the last grant's start
and budget give. A gap rise met by an early pop moves the due later in the same
way. Moving a node to a new due takes a
fresh wheel node. The wheel refuses a reschedule only when its pool of ``2 x
Flows`` nodes has no node to spare, that is when its free nodes are no more
than the flow slots without a node. An accepted reschedule makes the old node
stale, and a stale node never produces a grant. A refused one counts in
``COUNTER[24]`` and is kept for a retry ("Refused reschedules").

The wheel frees a stale node when it next reaches it, which can be before its
due. Its coarse periods are 4,096 cycles, and the nodes due in period k move to
the fine wheel from the start of period k - 1 on. A stale node due within the
coarse horizon (4.19 M cycles of its insertion) is thus freed no earlier than
the start of the period before the one of its due. A node due beyond the
horizon waits in a nearer coarse slot and can be freed long before its due.

Attention server
^^^^^^^^^^^^^^^^

The attention server takes the set bits of the attention bitmap in slot
order. In every cycle it looks again for the first set bit at or after one
past the last slot it served, and that bit is its candidate. A bit set
meanwhile between that point and the candidate therefore becomes the
candidate and is served first. The server does not see the bits of slots
with a kept reschedule, which stay set. Once the retry wait is over, the server
sees the bit of the next retry alone, except that after each retry its own
candidate among the other bits has one turn first. The turn ends when that
candidate's attention op issues, or when the scan finds no other bit. So
retries and other attention ops take turns while kept slots drain, and serving
a retry does not move the server's point ("Refused reschedules").

A command or spill op on a flow that waits in the wheel (an owner op) and an
attention op on such a flow take turns. While no owner op has issued since the
last attention op, an owner op that reaches the lane before the candidate's
attention op issues goes first. After any owner op issues, the candidate's
attention op goes before the next owner op, so a stream of owner ops cannot
hold it off. Pops go ahead of attention ops until the candidate has waited 63
cycles.

With ``m_gnt_tready`` high and the wheel taking insertions as "Holds of class
choice" assumes, an attention op therefore issues within 84 cycles of the
server's last find of its bit, whatever commands and spill ops arrive. Pops
can take the first 63 cycles. The one owner op that may go first can issue as
late as cycle 63 and holds class choice for up to 12, and the pop turn after
it takes 8, so the op issues by 63 + 12 + 8 + 1 = 84. When no owner op goes
first the figure is 64. Each bit served ahead of a slot adds up to 87 cycles
(its own 84 and a scan of 3), and at most one is served for each slot that
lies between the server's point and the slot at the first find. A bit with d
such slots therefore waits at most (d + 1) x 87 cycles from its first find to
its attention op, plus up to 95 cycles for each retry of a kept reschedule
served ahead of it ("Refused reschedules"). At most one retry is served ahead of
each attention op, because the server's candidate takes its turn after every
retry. So while kept slots drain, a bit with d such slots waits at most (d + 1)
x (87 + 95) cycles from its first find, whatever the number of kept slots.

A probe request published for a flow that waits in the wheel with ``v >> 24``
more than 8 cycles ahead has its probe grant on ``m_gnt`` within 96 cycles of
the publish when the wheel has a node to spare as it takes the flow's new node,
no reschedule is kept, no other attention bit is set, no other flow is due and
``m_gnt_tready`` is high. The owner op that may go first can take a node of
its own, so a node to spare at the publish is not enough. Two to spare at the
publish meet the condition. With no flow due no pop goes ahead of the attention
op. The parts are 3 cycles for the server's scan, 21 for the one owner op that
may go first with its pop turn, 7 until the wheel takes the new node, 8 for a
pop turn, 12 for one more owner op and 19 for the early pop of the new node,
70 in all (``sched_path8_churn`` checks 96 with back-to-back modifies).

When the reschedule is kept instead ("Refused reschedules"), the probe grant
goes out at the early pop of the first retry that the wheel takes, within 19
cycles of that take when no other flow is due, or at the pop of the node at the flow's own due, whichever
comes first.

A drain of kept slots holds a probe request of another flow back by at most one
retry for each attention op ahead of it. Its attention op issues within (d + 1)
x (87 + 95) cycles of the server's first find of its bit, with d as in
"Attention server", however many slots are kept.

Refused reschedules
^^^^^^^^^^^^^^^^^^^

An attention op that moves a flow's node to a fresh one (a touch), and the
reschedule of a create or install, hand the wheel a reschedule. A reschedule
that the wheel refuses is kept for its slot, and the slot's attention bit is
set. While any reschedule is kept and the last reschedule the wheel answered
was refused, a fresh reschedule is not handed to the wheel. It is kept at once
in the same way, so a node that the wheel frees at its margin goes to a kept
reschedule. The same holds in the cycle after a reschedule is handed to the
wheel, before its answer is known. Once the wheel takes a reschedule, fresh
ones are handed to it again while the kept ones drain. A reschedule kept
without reaching the wheel is not counted in ``COUNTER[24]``. A kept
reschedule ends when the wheel takes a reschedule of its slot or when the
slot's node pops, and the pop is then decided as usual.

Kept reschedules are retried one at a time, in slot order from one past the
slot of the last retry. Only retries move that point, so no slot is retried
twice while another stays kept without a retry. A kept slot is therefore
retried within K retries, where K is the number of slots that hold a kept
reschedule at some time during its wait, itself included, and K is at most
``Flows``. Each refusal by the wheel starts a retry wait of 256 cycles
(``RetryCycles``). During the wait the attention server does not see the bit
of any kept slot. After it, the next slot in retry order is the server's only
candidate until its retry issues. The one exception is the turn that the
server's own candidate gets after each retry ("Attention server"), in which
one attention op of another slot may issue first. The retry's attention op
moves its node to a fresh one due at once, whatever ``v``, and holds class
choice as an attention op that moves a node does. Attention ops of other slots
are served as usual during the wait and in those turns, and do not change the
retry order.

Timing of retries, with a pop every clock and no owner op going first:

=========================================  =====================================
Interval                                   Bound
=========================================  =====================================
refusal to the next retry reaching the     331 cycles: 256 of wait, 3 for the
wheel                                      scan, 64 until the op issues, 7 until
                                           the wheel takes the node and 1 for
                                           its answer
a retry taken to the next retry reaching   75 cycles: the same without the wait
the wheel
a reschedule kept in the cycle after a     75 cycles from its keep, when it is
handover that the wheel then takes         the only kept reschedule
a slot kept to its own retry reaching the  K x 331 cycles, with K as above
wheel, while the wheel refuses
=========================================  =====================================

An owner op that goes first adds up to 20 cycles to a retry, and an attention
op that the server found before the wait ended adds up to 87 ("Attention
server"). Other attention bits add nothing. With 17 slots kept and the wheel refusing every
retry, each kept slot is retried within 17 x 331 = 5,627 cycles.

A node that the wheel frees at its margin is taken by the next retry, because
no fresh reschedule reaches the wheel between a refusal and the next take.
That retry comes within 331 cycles of the refusal that last started the wait.
The kept reschedules therefore take such nodes in retry order, one per retry.
A kept slot whose retry finds the pool at its margin waits for its next turn,
K retries later. Its kept reschedule ends at the latest when its node pops, so
the wait never exceeds that node's due.

Kept reschedules drain once the wheel has a node to spare for each of them.
Let the last refusal be at cycle r and let the wheel have a node to spare at
every retry after it. The first retry is taken by r + 438 (331, 87 and 20
above), and fresh reschedules are kept only until then. Each later kept slot
is taken within 95 cycles of the take before (75 and 20), and within 95 + 87 =
182 when an attention op of another slot takes its turn first. So K slots kept
at that take are all taken by r + 438 + (K - 1) x 182, and by r + 438 + (K - 1)
x 95 when no other attention bit is set. No slot is kept after that while the
wheel takes every reschedule, whatever the rate of moves.

A create or install that finds its slot still holding a node of the previous
flow reschedules that node to now. Its first grant, for a flow with backlog,
an open path and ``now >= v >> 24``, follows within the data-grant bound of
the wheel taking the reschedule, which it does within the op's hold of class
choice. When the reschedule is kept instead, its retries reach the wheel as
given above, and the first one that finds a node to spare is taken. When the
wheel has a node to spare from the refusal that last started the wait, that is
within 331 + 75 x j cycles of that refusal, with j the number of slots kept
ahead of it in retry order, with no owner op going first and no attention op
found before the wait ended (with the additions above otherwise). A
reschedule kept in the cycle after a handover with no other kept is taken
within 75 cycles of its keep. The first grant then follows as "Data-grant
bound" gives from that cycle, which is within 19 cycles (27 with attention
holds) when no other flow is due. In any case it comes within the data-grant bound of the old
node's due. That due is at most the longest node
wait, ``budget * gap`` at the smallest ``rate_min`` among the profiles the
slot's previous flow used, with the largest quantum. It is 2.01 M cycles at
100 Mb/s and a 64 KB quantum. A lower ``rate_min`` gives a longer wait, up to
the saturated gap of 2^32 - 1 (about 256 cycles a byte), at which a 64 KB
quantum waits 16.8 M cycles. The wheel keeps such a due beyond its coarse
horizon.

Holds of class choice
^^^^^^^^^^^^^^^^^^^^^

The grant lane pops the class ready lists every clock that a class is ready,
the lane has room and ``m_gnt_tready`` was high in the cycle before. Class
choice is held for every flow in two cases only:

=============================================  ==========================================
Cause                                          Longest hold
=============================================  ==========================================
a command or spill op on a flow that waits in  12 cycles: pops in flight return, the op
the wheel                                      runs, and a create or install hands the
                                               wheel a node due at once
an attention op on a flow whose ``v >> 24``    4 cycles, from three cycles after the op
is more than 8 cycles ahead, or that retries   issues until the wheel takes the node it
a kept reschedule                              moves, or 3 when it moves none
=============================================  ==========================================

Both figures assume that ``m_gnt_tready`` stays high and that the wheel takes
the insertions queued ahead (its insertion port is low for at most one cycle
per coarse period and three after a free). After either hold, class choice
runs for at least 8 cycles before either cause may hold it again. The pattern
of doorbells, publishes, probe requests and commands does not change these
figures. A publish that meets a decision after its PARAM read, like one
while the flow waits, costs an attention op and at most the second hold. A
doorbell that meets a decision costs nothing.

Data-grant bound
^^^^^^^^^^^^^^^^

Let a live flow have backlog, an open path and ``now >= v >> 24``, with
``m_gnt_tready`` high. When no other flow is due in the lane and no command
runs, its data grant is on ``m_gnt`` within 19 cycles, and one probe grant of
the flow may go out first within that bound. An attention op of another flow
that waits in the wheel may hold class choice during that wait, at most 4
cycles a time and at most twice, because each hold is followed by 8 cycles of
class choice, so the bound with such holds is 27 cycles. With other flows due, it
waits behind them in its class ready list, one pop per clock, and behind the
turns of the other classes under deficit round robin. Two flows whose every
decision meets a doorbell and a publish in its retire cycle leave a third
flow of 100 Gb/s every grant spacing within 32 cycles of ``budget * gap``.

Ordering where requests meet
----------------------------

* Events of one flow take effect in the order their beats transfer. Order
  across flows is free: a bank conflict can delay one flow's event behind a
  later event of another flow. The event lane keeps its contexts in four
  banks, and the bank of flow slot s is the XOR of the 2-bit fields of s.
  Events of many flows of one bank issued back to back can fill the bank's
  write buffer, and the lane then takes at least one event every two cycles.
* A command and events of the same flow are ordered at the event lane's
  arbiter. The push of a command is the cycle of the address handshake of its
  ``CMD_PUSH`` write. Events whose beats transfer in that cycle or earlier are
  ordered before the command, and events whose beats transfer after its
  completion are ordered after it. For events whose beats transfer in
  between, the order is free.
* Doorbells and commands meet in the doorbell path with the same rule.
* With spill, a command leaves the command queue only once the spill unit has
  looked up every event and doorbell that transferred up to its push, so a
  beat held at the head of its stream ("Misses and parking") also holds the
  commands pushed after it.
* A timer op and an event of the same flow meet at the event lane's arbiter
  in either order. The timer op works on the state that every op issued
  before it left.
* A timer op and a command of the same flow meet there in the same way, so
  a timeout may be applied between a destroy's push and its completion, and a
  timer op issued after the destroy does nothing.
* An arm from the grant lane and the re-arm of a timer check of the same flow
  in one cycle: the re-arm is kept.
* Grants issued after a destroy's completion never name the destroyed
  generation. Grants between the push and the completion may.
* A profile commit and ops in flight: an op uses the active profile as it was
  when the op issued.
* A profile commit and a create or modify: BAD_PROFILE is decided on one
  reading of the active copy's ``valid``, taken after the command reaches the
  head of the command queue and before the event lane issues its first op.
  With the spill unit the reading is taken before the unit's check by ID, and
  the completion and the ID state both follow it. A command that passed it
  is carried out with the active copy as its op issues, even if a commit has
  cleared ``valid`` since, and the flow then runs on those values.
* A read and a write on AXI4-Lite pending together: the write goes first.
* ``IRQ_STATUS``: a set and a write-one-to-clear of the same bit in one cycle
  leave it set.
* ``CPL_DATA``: a completion pushed in the cycle of a read is not returned by
  that read.
* Counters: see "Counters".
* Write bursts of the spill unit and the ring on ``m_axi``: the order between
  the two sources is free (round robin, a whole burst at a time), their
  responses may return in any order, and each source's own bursts and
  responses keep their order. A burst's beats follow its address on the
  port, but the slave may take them before the address, as "Host memory
  master" states.

Interrupt
---------

``irq_o`` is the OR of ``IRQ_STATUS & IRQ_ENABLE``, a level. Status bits are
sticky until written with 1, so an event that arrives while the handler runs
keeps the line high.

Timers, loss and paths
----------------------

The rules of this section hold in both builds unless they name the path unit
(``PathEn``, default build only). The registers of the optional units sit at
0x0300 to 0x03FC and read as unmapped (SLVERR) in a build without the unit.

Per-path state
~~~~~~~~~~~~~~

Besides the control-law state, every path of a flow keeps:

.. list-table::
   :header-rows: 1

   * - State
     - Width
     - Meaning
   * - ``progress``
     - 32
     - ``t32`` of the last ACK or NACK that advanced C, of the failure, or
       of the last probe request (see below)
   * - ``timeouts``
     - 2
     - consecutive timeouts, saturating at 3
   * - ``health``
     - 2
     - 0 active, 1 suspect, 2 failed, 3 probing (path unit only; always
       active without it)
   * - ``probe_seq``
     - 2
     - probe requests made, modulo 4 (path unit only)

A create sets ``progress = t32``, ``timeouts = 0``, ``health`` active and
``probe_seq = 0`` on every path. An ACK or NACK that advances C sets
``progress = t32``. An ACK (not a NACK) that advances C also sets
``timeouts = 0`` and turns a suspect path active. It leaves a failed or
probing path as it is.

Selective NACK
~~~~~~~~~~~~~~

A NACK carries in ``pos`` the path position up to which every byte is
acknowledged or known lost, and in ``aux`` the number of bytes it reports
lost. An accepted NACK that advances C sets ``C = pos`` like an ACK, so the
lost bytes leave inflight and the transport resends them under new grants.
Every accepted NACK also updates the ECN fraction as a marked event
(``mark`` 1 in "Per-event update") and sets ``ecn_seen``, so the next epoch
op of the path decreases the window by at least ``cwnd * alpha / 2``. It adds
``aux`` to ``COUNTER[30]``, which wraps. A NACK takes no RTT sample and is
never an epoch op.

Retransmit timeout
~~~~~~~~~~~~~~~~~~

Path p of a flow has timed out at time ``t32`` when all of the following
hold, with ``start`` the ``start_ns`` of the GRANTED entry (the time of the
last grant that found the path empty) and ``rto_ns`` from the flow's profile:

* ``rto_ns`` is not 0 (0 disables timeouts for the profile);
* the path is not failed or probing;
* ``G - C`` is above 0;
* ``t32 - m > rto_ns``, with ``m = max(progress, start)`` compared as a
  signed difference.

So a path that was quiet for a long time and is granted again is measured
from that grant, not from its last ACK.

The engine keeps one timer per flow, armed while the flow has a path with
``G - C`` above 0 or a failed or probing path. The grant lane arms it when a
grant finds a path empty. Apart from the checks that find no path due
(below), a timer check of the flow is made no earlier than the flow's
earliest deadline (``m + rto_ns`` over its paths with inflight,
``progress + probe_ns`` over its failed and probing paths). How much later it
comes depends on how many timer ops fall due together, as given below.

Timer ops (checks and the path ops below) take one event-lane slot in 16
while feedback or commands wait, and any slot that neither takes. While timer
work backs up, which means four checks found due are waiting to issue or a
path op is waiting, they take one slot in 2 instead. The share changes
when timer ops are made, not how many are made, so over a long run feedback
gets the same slots as with a fixed share.

A create issues ``Paths`` micro-ops in consecutive slots, whatever its path
count, and no timer op is issued between them. A timer op that falls due
during a create takes the slot after its last micro-op. So a waiting timer op is issued within 16 slots
of the previous timer op (2 while timer work backs up), plus ``Paths`` - 1
when it falls due during a create. After each command a waiting feedback
event is issued before the next command starts. Leaving spill ops aside,
waiting feedback keeps at least one slot in 2 while no command issues, and
one slot in ``Paths`` + 3 while creates wait too (a create, a timer op, a
feedback event and a timer op, repeated).

While the event lane is not stalled by the grant port, replays or spill ops,
a check comes after its deadline by at most:

* ``TimerSlack`` = 8,192 cycles while no more than 256 timer ops fall due
  within any 8,192 cycles. The engine sweeps the timers one flow per cycle,
  so a flow that falls due is found within ``Flows`` cycles, and 256 ops at
  one slot in 16 take 4,096 more.
* ``TimerBound`` = ``Flows`` x (3 + 2 x ``Paths``) + 512 cycles at any load,
  as long as ``cap`` (below) is longer than that, so that no flow falls due
  twice within it. The sweep stops only while the check queue is full, and
  then, as while a path op waits, the lane takes a timer op in every second
  slot. A flow is found after
  at most ``Flows`` sweep steps, and ahead of it at most the checks of every
  other flow and one path op for each of their paths can issue, each within
  two cycles, which gives ``Flows`` + 2 x (1 + ``Paths``) x ``Flows``. The
  512 cycles cover the event lane's latency and the queue of due paths.

The path ops of a check's due paths, and so its timeouts, follow within the
same bound of the path's own deadline. At 4,096 flows ``TimerBound`` is
20,992 cycles (54.7 us) with one path and 78,336 cycles (204 us) with eight,
which is reached only when every flow falls due at once with every path
timed out.

Neither bound counts commands. A modify or a destroy delays no timer op
beyond the rules above, and with one path neither does a create. With more
paths, every create that issues after the deadline of a check or a path op
and before the op itself can delay the op by ``Paths`` - 1 cycles, and the
bound grows by that much per create. With at most one create in any 150
cycles, so that at most ceil(B / 150) creates issue within a bound B, the
bounds at 4,096 flows and eight paths become 8,598 cycles for ``TimerSlack``
and 82,172 cycles (214 us) for ``TimerBound``.

Let ``cap`` be the smallest ``rto_ns`` + 1 over the valid active profiles
with ``rto_ns`` not 0 (2^30 when there is none), and ``pcap`` the smallest
``min(rto_ns, probe_ns)`` + 1 over the same profiles, with a ``probe_ns`` of
0 taken as ``rto_ns``. The deadline of an arm is the arm's ``start_ns`` +
``cap``, and an arm of a flow whose timer is already armed is ignored. A
check that finds no path due re-arms the timer at the earliest deadline it
sees, but no later than its own ``t32`` + ``cap``, or disarms it when no path
has inflight and none is failed or probing. A check that finds a path due
re-arms at the earliest deadline of its other paths, but no later than its
own ``t32`` + ``pcap``. So a path whose timer op finds it no longer due is
still watched, and a path that the timer op fails or sends probing, and
whose next deadline is ``progress + probe_ns`` from the op's ``t32``, is
checked again in time.

These rules also make checks that find no path due. Such a check changes
nothing but ``COUNTER[32]``, and a model must expect the following ones:

* A deadline that has been set is not moved by later progress, so a check
  made at it finds a path not due when an ACK advanced ``m`` in the
  meantime.
* With one profile whose ``probe_ns`` equals ``rto_ns`` or is 0, ``cap`` and
  ``pcap`` are both ``rto_ns`` + 1, and an arm or a check that finds no path
  due sets exactly the flow's earliest deadline at that time. A check that
  finds a path due still re-arms no later than its own ``t32`` + ``pcap``, while the
  timer op that follows measures the path's next deadline from its own later
  ``t32``. So the check made at that re-arm never finds the same path due
  again.
* With ``probe_ns`` above ``rto_ns``, a check that finds no path due re-arms
  within ``cap``, which comes before the probe deadline of a failed or
  probing path. For ``rto_ns`` 1 ms and ``probe_ns`` 4 ms and a path that failed at t with
  no other path in flight, checks come near t + 1, 2 and 3 ms before the
  one at t + 4 ms that makes the probe request.
* With ``probe_ns`` below ``rto_ns``, a check that finds a path due re-arms
  within ``pcap``, which can be before the deadlines of its paths in flight.
* With several profiles, ``cap`` and ``pcap`` come from the least values
  over all of them, so after any arm or check the flows of the other
  profiles can be checked before their own deadlines.

A check changes no state. For every path it finds due it queues a timer op
of that path, which checks the path again against the state left by every
earlier op of the flow and then applies a timeout or a probe request, or
does nothing. A timer op of a flow that is not live does nothing.

A timed-out path, in one op ordered with the flow's events:

* sets ``C = G``, with G read from the mirror by the timer op and ``t32``
  the time of the timer op, so its inflight is marked lost, and adds
  ``G - C`` to ``COUNTER[33]`` (wraps);
* sets ``cwnd = clamp(wnd_floor)`` and recomputes ``inv_srtt``, the rates and
  the gap as an accepted event does ("Rate and gap");
* sets ``timeouts = min(timeouts + 1, 3)`` and counts in ``COUNTER[28]``;
* with the path unit, turns an active path suspect, and fails the path when
  ``timeouts`` reaches 3 (below);
* wakes the flow (it advanced C), as in "Grant decision".

A late ACK after a timeout never moves C past G: its ``pos`` is at or below
the new C, or it is rejected by the bytes check.

Path unit
~~~~~~~~~

The path unit (``atr_path``, ``PathEn``) sits between the event lane and the
grant lane and has one half in each. The event-lane half decides the health of
a path for the timer op of the path and for every accepted ACK or probe reply
on it, and derives the path scores at publish. The grant-lane half
keeps one path-choice row per slot and picks the path of every data grant and
probe grant in its decisions. The two halves share no signal. They meet in the
published tables, which the event lane writes at publish and the grant lane
reads in its decision, and in the flow's attention bit, which a probe request
or a recovery sets:

.. list-table::
   :header-rows: 1

   * - Table field
     - Written by the event-lane half
     - Used by the grant-lane half
   * - PARAM_FLOW ``eligible``
     - cleared for a path at its failure, set again at its recovery
     - open test of the data path (with the window)
   * - PARAM_FLOW ``score``
     - scores from the final path rates
     - effective weights of the round robin
   * - PARAM_PATH ``entropy``
     - new value at a failure
     - entropy of the data or probe grant
   * - PARAM_PATH ``probing``, ``probe_seq``
     - a probe request sets ``probing`` and increments ``probe_seq``, and a
       recovery clears ``probing``
     - pending probe test against the value last sent

The unit is three modules (``atr_path_health``, ``atr_path_score`` and
``atr_path_choose``), whose stages are given in the grant-lane notes.

A build without the unit has none of these modules. Every flow then has one
path, whose health stays active, the scores are 0, no probe is requested, and
every grant uses path 0.

Path health (path unit)
~~~~~~~~~~~~~~~~~~~~~~~

A path fails at its third consecutive timeout. In the op of that timeout the
path becomes failed, leaves the eligible set (its rate leaves R, and the
grant lane gives it no data grant), takes a new entropy value, sets
``progress = t32`` and counts in ``COUNTER[29]``, and the engine makes a
"path failed" record for the event ring. The new entropy value is the value
of a free-running 16-bit LFSR (x^16 + x^14 + x^13 + x^11 + 1), XOR 1 when
that equals the old value, so it always changes and is never 0 when the old
value is not 1.

A timer check that finds a failed or probing path with ``t32 - progress >
probe_ns`` (``probe_ns`` from the profile, word 0x34; 0 means ``rto_ns``)
makes a probe request through the timer op of the path: the path becomes
probing, ``probe_seq`` is incremented, ``progress`` is set to the ``t32`` of
the timer op, and the flow gets attention whatever its run state. PARAM_PATH
then carries ``probing`` 1 and the new ``probe_seq``. The grant lane then
sends one probe grant on the path. So the first probe request is made one
probe interval after the failure, and a probe with no reply within a probe
interval is requested again, each no earlier than ``progress + probe_ns`` and
within the lateness bound of "Retransmit timeout" after it. This holds for a
``probe_ns`` below ``rto_ns`` as well, because the check that finds the
failing path due re-arms within ``pcap``.

An accepted probe reply on a failed or probing path makes it active with
``timeouts = 0``, puts it back in the eligible set if it is below the flow's
path count, counts in ``COUNTER[31]``, makes a "path recovered" record and
wakes the flow. Its window is the floor the failure left, and it grows from
there. A probe reply on an active or suspect path is an ordinary event.

With every path failed the flow has no open path, so it receives probe grants
only and nothing hangs. Data resumes on the first path whose probe is
answered.

Path choice (path unit)
~~~~~~~~~~~~~~~~~~~~~~~

The event lane publishes with the flow's rate a 2-bit score per path. Let
``msb(x)`` be the index of the most significant set bit of x (-1 for 0) and
``top`` the largest ``msb(rate[q])`` over eligible paths q. Then ``score[p] =
max(0, 3 - (top - msb(rate[p])))`` for an eligible path with a non-zero rate,
and 0 otherwise. The effective weight of path p is ``e[p] = (w[p] + 1) <<
score[p]`` (1 to 128), with ``w`` the weight field of the flow, so a path at
half the rate of the fastest gets about half the share.

The grant lane keeps per flow a path-choice row, which holds for each path a
signed credit ``k[p]`` (12 bits, 0 at create) and the ``probe_seq`` of the
last probe grant sent on it ("Probe grants"). For every data grant, with O
the set of open paths at the decision: ``k[p] += e[p]`` for every p in O, the
grant goes to the p in O with the largest ``k[p]`` (the lowest index on a
tie), and ``k[p] -= sum of e[q] over O`` for that p. Credits of paths outside O are kept. Both steps saturate
to the range -2,048 to 2,047. A probe grant leaves the credits as they are.
Without the path unit every grant uses path 0, and a flow whose path 0 is not
open is blocked.

Probe grants
~~~~~~~~~~~~

A probe grant has ``probe`` 1, budget 0, the path's current entropy value, and
no effect on G, on the granted count of the flow or on its virtual time. The
grant lane sends one probe grant for each probe request: at a decision of the
flow, a probing path whose published ``probe_seq`` differs from the value the
grant lane last sent on it gets a probe grant (the lowest such path), and that
value becomes ``probe_seq``. The value last sent is 0 at create on every path,
and an install restores it from the record.
Requests that reach the grant lane before the first of them is sent make one
probe grant. ``probe_seq`` counts modulo 4, so a fourth unsent request brings
it back to the value last sent and the grant lane then sees no pending probe.
Every probe request therefore needs a decision of the flow within three probe
intervals (3 x ``probe_ns``). A flow that waits in the wheel gets one at the
early pop that the request's touch brings ("Probe requests and gap falls"),
unless that move is kept ("Refused reschedules"). A kept move can wait up to
the node's own due, which can exceed three probe intervals, and the probe is
then lost until the next request.

A decision is made when a live flow pops from the wheel and when an idle or
blocked flow is woken. In a wake, or a pop at or after ``v >> 24``, the probe
grant takes the place of the data grant of the decision, and the flow returns
to its class ready list, due at once, if it has work left (backlog with an open
path, or another pending probe). Otherwise it goes idle with no backlog and
blocked with backlog. An early pop (before ``v >> 24``) sends the probe and
keeps its due time ("Grant decision"). The event lane gives the flow attention
with every probe request, whatever the flow's run state, so a flow with no
open path, or with no backlog, gets its probes too. "Latency" says when a
request published while the flow waits in the wheel reaches it.

Probe grants are counted in ``COUNTER[22]`` when they transfer, and not in
``COUNTER[21]`` or ``COUNTER[26]``. A destroyed flow sends no probes.

Records for the event ring
~~~~~~~~~~~~~~~~~~~~~~~~~~

The event lane sends a notification to ``atr_evt`` for every path failure,
path recovery and (with spill) flow failure, in the publish cycle of the op.
Notifications never backpressure the lane.

Spill
-----

With spill, the engine accepts flow IDs below 65,536 and holds 4,096 of them
on chip. The slot of flow ID ``f`` is ``f[11:0]`` (direct mapped, 4-bit tag),
and every flow that is not on chip keeps its state in a record in host
memory. An on-chip ID state table holds one of three states for each of the
65,536 IDs:

.. list-table::
   :header-rows: 1

   * - State
     - Meaning
     - Set by
   * - absent
     - no flow with this ID exists
     - the init sweep, a destroy
   * - live
     - the flow exists, on chip or in host memory
     - a create
   * - failed
     - the flow's record was lost to a host error
     - a final host error

An event or doorbell for an ID that is not live is rejected and never starts
a fetch. Events are rejected with cause 5 (no flow) for an absent ID and cause
11 (spill failed) for a failed one, and doorbells for either count in
``COUNTER[18]``.

Records
~~~~~~~

Each ID owns a 512-byte record at ``SPILL_BASE + 512 x f``. A fetch is one
INCR read burst of 16 beats of 32 bytes (``arlen`` 15, ``arsize`` 5), and a
write-back is one INCR write burst of the same shape with every strobe set.
The first 16 bytes of a record form its header. The rest holds the flow's
contexts (FLOW_CC, PACE, the PATH_CC rows and the GRANTED entries of every
path) in a layout private to the engine, and a fetch must return exactly the
bytes the last write-back wrote. The path-choice row of "Path choice (path
unit)", the credits ``k[p]`` and the ``probe_seq`` last sent on each path,
travels in the record as well, so an install restores both as the evict found
them and sends no second probe grant for a request already sent.

.. list-table::
   :header-rows: 1

   * - Bytes
     - Field
   * - 1:0
     - flow ID
   * - 2
     - generation (DOORBELL_GEN)
   * - 3
     - [0] record written by the engine; other bits 0
   * - 7:4
     - producer count (DOORBELL_COUNT)
   * - 11:8
     - granted byte count of the flow
   * - 15:12
     - number of write-backs of this flow since its create

Software must not write a record while its ID is live. The engine reads a
record only for a live ID that it has written back since the ID's create, so
records left from an earlier flow or from before a reset are never read. The
AXI IDs of fetches and write-backs are those of the host port, and the rules
below do not depend on the order in which responses return.

Misses and parking
~~~~~~~~~~~~~~~~~~

An event for a live flow that is not on chip is a miss. The event is parked,
and the flow gets a fetch entry (16 in all) unless it has one already. Parked
events (256 entries) are kept in one list per fetch entry in arrival order.
A doorbell for a flow that is not on chip is held in the flow's fetch entry,
starting a fetch if there is none. The entry holds two counts, each with a
generation. The first is of the generation of the first doorbell it held, and
the second of the first doorbell of any other generation. A later doorbell of
either generation that arrives before the install starts merges into that
count, and the later of the two as a signed difference is kept, so a late or
duplicated doorbell cannot move a held count back. One that arrives after the
install has started waits as "Install sequence" describes.

The install applies the first count in step 1 of "Install sequence". The
second count goes to the doorbell path as an ordinary doorbell once the
install has finished step 3, ahead of every later doorbell of the flow, and
the doorbell path applies it or rejects it by its generation. If the flow
fails instead, it is rejected as a doorbell of a failed ID. So a late
doorbell of another generation holds no other flow's doorbells, and the
doorbell stream waits for an install only when a doorbell of a third
generation arrives for a flow whose entry holds both counts. That doorbell
waits at the head of the stream until the flow's install has finished step 3
and then goes to the doorbell path, behind the second count. The doorbells of
every flow behind it wait with it. Under the conditions below the wait ends
within T_fetch of the doorbell's arrival, and without them it has no bound (a
read that is never answered holds it until the fetch fails). A slot has at
most one fetch entry at a time.

An entry is not freed until its second count has entered the spill unit's
doorbell output, and an evict job empties that output before it issues its
evict. When a beat of another ID of the slot waits at the head of its stream
for the entry, the evict that the beat's own entry starts therefore finds the
count applied and writes it into the record (step 1 of "Fetch, evict and
install").

Nothing is dropped when an entry is missing. ``s_fb_tready_o`` stays low while
the event at the head of the stream needs a park entry or a fetch entry and
none is free, or needs a fetch entry while its slot is being fetched for
another ID or is held for a command ("Commands with spill").
``s_db_tready_o`` stays low on the same conditions for a doorbell
that needs a fetch entry, while a doorbell of a third generation waits for the
install, and while a doorbell of a flow waits for its entry's second count to go
after the install or failure. Events and doorbells of other flows
behind the held beat wait with it, and the cycles are counted in
``COUNTER[46]`` and ``COUNTER[47]``. Back-pressure always ends once
``m_gnt_tready_i`` is high again, because a fetch needs nothing from either
stream to finish and the hold of a command's slot ends without them ("Commands
with spill").

The grant lane takes an evict, and so returns its part of the record, only
while it issues ops, and it issues nothing while grants wait on a low
``m_gnt_tready_i``. While the grant port is stalled, an install waits for the
slot's evicted record (step 3 of "Fetch, evict and install"), the next evict
waits for the lanes to take it, and the evict job holds both stream outputs
meanwhile, so ``s_fb_tready_o`` and ``s_db_tready_o`` can stay low for as long
as the grant port is stalled once a beat needs an evict.

The spill unit's sequencer runs one job at a time: a failure, an install, an
evict or a command. Failures go first and installs go ahead of evicts. Installs
and evicts each rotate over the fetch entries, so an entry that waits for
either is passed by at most 15 jobs of its kind. A command may take every
other job (see "Commands with spill").

We bound the time from a miss to its install under these conditions:

* the host answers every read within L = 448 cycles (address to last beat)
  and every write-back within L (last data beat to response), with no error,
  and takes a write beat in every cycle;
* every job of the spill unit's sequencer takes at most J = 64 cycles of its
  own, leaving out its waits on the lanes below;
* ``m_gnt_tready_i`` stays high and the wheel takes every insertion and
  reschedule, as "Holds of class choice" assumes;
* the parked events of one entry replay within 512 cycles.

The lanes pass every command and spill op to the grant lane's one-entry hold
register in the order the doorbell path issues them, and the grant lane runs
them one at a time. The hold of class choice of each op there ends within
A = 99 cycles of the end of the hold before it, or of its own arrival when no
op is before it: 8 cycles of class choice after the earlier hold, 64 until an
attention op found in those cycles issues (63 cycles of pops and its own,
"Attention server"), 7 until that op's hold ends, 8 more of class choice and
the op's own hold of 12 ("Holds of class choice"). An op of a slot that is
not scheduled takes no hold and ends sooner. A command's completion leaves at
its retire, within its hold, and a destroy's after at most 8 more grants. An
evict's record leaves in 16 beats after its retire.

An op reaches the hold register within E = 113 cycles of its hand-over to the
lanes when no op of the grant lane's order is ahead of it. A command is
counted from the spill unit's answer and an evict from its handshake. An
install's op waits in the hold register from its first record beat on, and
it is counted from the hand-over of its last beat until it may issue. A
create, an evict and an install each issue one micro-op per path in the event
lane, 8 in the default build. The parts are these:

.. list-table::
   :header-rows: 1

   * - Part
     - Command
     - Evict
     - Install
   * - until its first micro-op is in the event lane's issue register
     - 3
     - 2
     - 2
   * - ops of the event lane that may issue first
     - 5
     - 2
     - 19
   * - its further micro-ops
     - 7
     - 7
     - 7
   * - holds of the issue register
     - 38
     - 34
     - 68
   * - until its last micro-op publishes
     - 16
     - 16
     - 16
   * - after the publish
     - 9
     - 7
     - 1
   * - total
     - 78
     - 68
     - 113

Ahead of a command may issue the 2 feedback events that reached the event
lane before it, with 3 timer ops between them. An evict waits for the
feedback event that reached the lane before it, and a timer op can go before
that event. An install's micro-ops can find the evict of the previous job
still in the event lane, waiting for its feedback event behind a timer op, a
create and another timer op, and the evict's 8 micro-ops then go first as
well. After its publish a command passes the doorbell path in 9 cycles, 2 of
them for the doorbells ahead of it, and an evict in 7. An install's op may
issue a cycle after the install's publish.

The issue register holds an op for a cycle when a write buffer that the op
must read is full. A buffer drains an entry in every cycle in which it is not
read, and a full buffer is not read, so it is full only in a cycle after one
in which an op published into it. An op publishes 16 cycles after it leaves
the issue register, so these holds number at most 17 plus the ops that leave
the register from the hand-over until the last micro-op has left, the op in
it at the hand-over included (31 for a command, 28 for an evict and 45 for
an install). The register also holds a cycle for each feedback event that the
rate path refuses directly behind an op of its path, at most one for each
event among the 4 ops past the issue register at the hand-over and the events
that issue first (6, 5 and 5), and a cycle for an event behind a command of
its slot (1, 1 and 2). An install's first micro-op also waits up to 16 cycles
for older ops of its slot. An op of the grant lane's order that is ahead in
the event lane delays an op there by at most 32 cycles (an install's 8
micro-ops with a hold cycle each and its wait of 16), less than the A it is
counted with, so E and an A for each op ahead cover the transit in every
case.

The lanes hold at most 9 commands, one for each entry of the command check's
order queue, one evict, because the next evict waits until the lanes have
returned the record of the one before, and one install, because the spill
unit takes an install as done only once the grant lane has finished it. The
doorbell path puts an install ahead of commands, so an install can pass a
command waiting at its input. The next install arrives only after the grant
lane has finished that one, and by then the command at the head of the
input has taken the room in the output queue that the install left, so at
most one install passes for each command that leaves the input first. At
most 5 commands wait at the doorbell path's input ahead of another command
and 6 ahead of an evict's place (two in its input buffer and four in the
event lane's output queue), and an evict whose place heads the input goes
ahead of an install. So ahead of an evict in the hold register come at most 9 commands
and 7 installs, and ahead of a command at most 8 commands, 2 evicts (the one
in the lanes and one that the event lane issues ahead of it while it waits
there) and 7 installs. Hence the lanes return an evicted record within
R_L = E + 17 A + 16 = 1,812 cycles of the evict's handshake, and complete a
command within K_L = E + 18 A + 8 = 1,903 cycles of its answer. A create into
the slot of an evict still in the lanes waits at the event lane's input until
that evict's first record beat has left, and then takes up to E more.

A job waits on the lanes only until the grant lane has finished an op: an
evict's handshake waits for the record of the evict before it, an install
for its own op, and a drain of the stream outputs for an install whose fence
holds the event lane's input. A job has at most two such waits. During a
wait the grant lane works through the ops ahead of the one waited for, one
within A of another, and is idle for at most E before that op arrives. So
over a run of jobs the waits add up to at most A for each op that is in the
lanes at the run's start or that its jobs hand over, 2 E for each job, 16
for each evicted record waited for, and L + W for each 8 evicts that must
find a free write-back entry. A command may be a create whose slot holds
another flow, and then its job hands over an evict as well.

An entry taken for a miss reaches the end of its install within T_fetch:

.. list-table::
   :header-rows: 1

   * - Step
     - Cycles
     - Reason
   * - wait for the evict job
     - 92 J + 148 A + 184 E + 992 + 8 (L + W) = 47,956
     - the job running at the take, 15 evicts of other entries and 30
       installs (each other entry once before its evict and once after) go
       first, and a command may follow each of these 46 jobs. The lanes hold
       11 ops at the take and the jobs hand over 137 more, with 62 evicted
       records and 61 evicts for the 8 write-back entries
   * - evict job
     - J + 2 E + 16
     - its drain and its handshake, which waits for the record of the evict
       before it
   * - the flow's own write-back, if one is open
     - L + W
     - the write channel and the response, its rows being back
   * - read
     - 32 + L
     - one read is issued every two cycles
   * - wait for the slot to be free
     - R_L - 32 - L
     - the lanes return the slot's record within R_L of its evict, and the
       read takes 32 + L of that
   * - wait for the install job
     - 32 J + 58 A + 64 E + 272 + 2 (L + W) = 16,702
     - the running job and 15 installs, each maybe followed by a command.
       The lanes hold 11 ops and the jobs hand over 47 more, with 17 evicted
       records and 16 evicts for the write-back entries
   * - install job
     - J + E + A
     - it ends once the grant lane has finished the install
   * - T_fetch
     - 126 J + 207 A + 251 E + 11 (L + W) + R_L + 1,280 = 67,756
     -

W is the time from a write-back's rows to its last data beat. The write-back
source sends one burst at a time, and the master serves it and the event
ring in turn, a whole burst at a time, so the ring sends at most one burst of
at most 16 beats ahead of each write-back burst. A write-back waits for the
bursts of the other 7 write-back entries at most, because the write-back
source picks among the entries whose rows are in by rotation from the last
one sent. So W = 8 (16 + 16) = 256 cycles. Ring and trace bursts are one
beat each ("Ring, batches and interrupt"), so the allowance of 16 ring beats
per write-back burst also covers up to 15 idle cycles between the two bursts
of a turn.

The slot is free once the lanes have returned the record of every evict of
the slot (step 3 of "Fetch, evict and install"), and every such evict was
made before the entry's read was issued.

A command keeps every fetch entry off its slot until its hold ends (see
"Commands with spill"). When the hold ends, the event and the doorbell at
the heads of their streams each have the slot's turn if they wait for a
fetch entry on the command's slot, so both heads can have it at once. Until
no beat with the turn waits, which is when each has taken its entry or has
left the head of its stream, the next command of the slot is not taken up
and keeps no entry off the slot from those beats. So at most one hold of a
beat's own slot ends while the beat waits for its fetch entry, however many
commands follow back to back. Commands are taken up in order, so
commands of other slots behind a held command wait with it.

An entry is free again within T_turn = T_fetch + 512 = 68,268 cycles of its
take. A beat that misses can wait for a command of its own slot (at most
T_cmd = 212,394 cycles, see "Commands with spill"), then for a free entry (at
most T_turn, because every entry in use ends within it), and then for its own
fetch. So a miss is installed within T_cmd + T_turn + T_fetch = 348,418 cycles
of its beat, when no command of another slot reaches the spill unit while the
beat waits. Each such command adds one T_turn, because it may keep the next
free entry. With a host error, each try adds L plus a read pick.

Two heads that miss on one slot for different flows take its fetch entries
one after the other. The second waits for the first one's entry to end, so
it is installed within T_cmd + 2 T_turn + T_fetch = 416,686 cycles of its
beat. The same bound holds for a beat that reaches the head of its stream
while a command of its slot is held for the other head's turn, because the
hold ends within one T_turn of that beat.

These bounds count every op the lanes can hold or be handed as running
behind all the others, so they lie far above what the tests see. ``make
spill_cases`` and ``make spill_random`` check every miss against 56,864
cycles at the unit, whose stand-in lanes complete a command within 40 cycles,
and ``make spill_traffic`` checks the end of each miss's read (the install
follows it) against the same figure in the default build. ``make
spill_cases`` also checks the second of two heads missing on one slot
against 68,224 cycles and its held command against 57,376.

Fetch, evict and install
~~~~~~~~~~~~~~~~~~~~~~~~

A fetch entry moves through these steps:

#. As soon as the entry is taken, the slot's occupant, if any, is evicted. An
   evict is an op in the event lane, the grant lane and the doorbell path,
   placed behind every earlier op of the occupant. It takes the occupant's
   contexts and both DOORBELL entries into a write-back buffer entry (8 in
   all, one record each), cancels its timer and issues the write-back. An
   evict waits for a free write-back entry. The occupant of a slot whose own
   parked events are still replaying is not evicted until they are done.
   Every doorbell of the occupant that the spill unit has passed on is
   applied before the evict reads the DOORBELL entries, so its count is in
   the evicted record. A lane has taken the evict once it has returned its
   part of the record, and the grant lane can hold an evict as long as the
   grant port is stalled.
#. The read is issued once the flow has no write-back without its response.
   AXI does not order a read after a write, so a read issued earlier could
   return the record as it was before the write-back.
#. When the read data has arrived and the slot is free, the flow is installed
   as "Install sequence" describes. The slot is free once every lane has
   returned the whole record of every evict of the slot and the bit of an
   evicted flow with work is set, so no lane still holds an op of the
   previous occupant when the install writes. Doorbells for the flow go
   straight to the doorbell tables from the end of step 3 of "Install
   sequence" on.

The event lane and the doorbell path take the evict in the same cycle, and
the grant lane takes it from the doorbell path, behind the commands and spill
ops the doorbell path has passed on before it. Commands reach the doorbell
path from the event lane, so the doorbell path issues the evict only after
every command that the event lane passed before the evict's own ops. The
event lane marks that point in its stream of commands, and commands behind
the mark wait for the evict.

The doorbell order around an evict is kept in two places. Once the evict job
has read the occupant's residency, the spill unit passes no doorbell on until
the doorbell path has taken the evict. The doorbell path issues the evict
only after every doorbell that reached its input in the same cycle as the
evict or earlier, and these doorbells go ahead of commands waiting there. A
doorbell passed on after the evict was taken is not of the evicted slot,
which reads as not resident by then (see below), so it may issue ahead of
the evict while the evict waits for the commands ahead of it.

A doorbell held in the doorbell lookup takes its flow's residency again in
every cycle, including the residency write of that cycle. A doorbell of the
occupant that was found on chip before the evict job's residency read and is
then held by it is never passed on as a doorbell of a flow on chip. From the
cycle in which the doorbell path takes the evict, the slot reads as not
resident, so the doorbell is looked up again as a doorbell of a flow not on
chip. It waits for the slot's fetch entry, takes one of its own and is
applied to the flow after its fetch-back, as every miss is.

Replays go ahead of new events in the event lane. Until the last parked event
of the flow has replayed, a new event for it is parked behind the others, so
the flow's events take effect in arrival order. Order between different
flows is free, and a miss delays one flow's events behind later events of
other flows.

An evicted flow that still has work (backlog, inflight on any path, or a
probing path) is recorded in a bitmap with one bit per ID, so the record store
cannot be full. The bit is cleared when the flow gets a fetch entry for any
reason, and when it is destroyed or fails.

Install sequence
~~~~~~~~~~~~~~~~

An install restores the flow in the doorbell path, the event lane and the
grant lane. Each writes its own tables with plain writes, whatever the
previous occupant left, and the three take their parts in this order:

#. The doorbell path writes ``DOORBELL_GEN`` and ``DOORBELL_COUNT`` from the
   record header, then applies the held doorbell count as an ordinary doorbell
   (written only if ahead of the restored count).
#. The event lane writes the flow's contexts from the record, one op per path
   of the build, path 0 first. Each op writes that path's PARAM_PATH entry,
   and the last one also writes PARAM_FLOW and re-arms the flow's timer (a path
   already due gets a deadline of now). The values are those the record holds,
   which are the values the flow last published before its evict.
#. Once that PARAM_FLOW write has been made, the grant lane writes PACE, every
   GRANTED entry and the path-choice row, and sets the flow's attention
   bit. A slot that still holds a wheel node of the previous occupant keeps
   it, rescheduled to now, and the pop of that node is decided as any other:
   a data grant when the installed flow is due, else an early pop that sends
   a pending probe grant and reinserts the flow at its own due ("Probe
   requests and gap falls"). The reschedule is kept and retried when the
   wheel refuses it, or at once without reaching the wheel while another
   reschedule is kept after a refusal ("Refused reschedules").
#. The spill unit takes the install as done only now, and the parked events
   replay in arrival order. The flow's attention bit is set again after the
   last one.

Until step 3 the grant lane finds no live flow in the slot. A decision made
for the slot before then (a wheel node of the previous occupant that pops, or
an attention bit set by a doorbell) issues no grant and leaves the slot idle,
and the attention of step 3 wakes the flow. From step 3 on, every decision
reads the PARAM values of step 2 or later ones.

From the last op of step 2 until step 3 has finished, the event lane issues no
other op of the slot and holds every op behind it, so a timer check that the
re-arm has made due waits for step 3. Replays, timer checks and later events
of the flow therefore read the GRANTED entries of step 3, and a parked ACK is
judged by the bytes check against the restored granted count.

The order shows at the ports as follows:

* The install's PARAM writes come before any PARAM write of a replayed event,
  a timer op or a command of the flow. A modify or destroy of a flow in host
  memory therefore shows the install's writes (the values before the command)
  ahead of its own.
* Every grant of the flow after its install carries the entropy of a
  PARAM_PATH value that the flow itself published, never one of the previous
  occupant.
* Doorbells of the flow that arrive from the install's start until step 3 has
  finished wait in the spill unit and hold ``s_db_tready_o`` low behind them.
  They then go to the doorbell path and take effect after step 1.

For example, let flow 5 be evicted while its wheel node still waits, and let
flow 4101 (slot 5) have a held doorbell count of 8,192 and one parked ACK.
Step 1 sets ``DOORBELL_COUNT`` to 8,192. If the node of flow 5 pops during
step 2, the grant lane finds no live flow and grants nothing. If it is still
in the wheel at step 3, it is moved to a node due at once, and its pop
reinserts flow 4101 at its own due unless flow 4101 is due already. Step 2
writes flow 4101's PARAM_PATH entries and then PARAM_FLOW. Step 3 writes its PACE and
GRANTED rows and sets attention, so the first grant of flow 4101 carries an
entropy written in step 2. The parked ACK replays only after step 3, and its
bytes are checked against flow 4101's restored granted count, not flow 5's.

Fetch-back
~~~~~~~~~~

A scanner walks the bitmap in rotation, skipping empty 256-bit words in one
cycle, and gives each recorded flow it reaches a fetch entry, using at most 8
of the 16 entries at a time and leaving the rest to misses. A fetch-back of a
flow whose slot is being fetched for another ID, or whose slot's occupant is
within its residency (below), is skipped until the next pass.

Residency keeps two backlogged flows of one slot from evicting each other
through the scanner with almost no grants in between. A flow made resident,
by an install or a create, is not evicted by a fetch-back for more than R =
4,096 cycles. The unit marks the slot in one of two banks when it writes the
slot's residency, which for an install is before the first record beat goes
to the lanes. Periods of R cycles are counted from the first cycle after
reset, and period k uses bank k mod 2. A bank is cleared in the first cycle
of its period, and a mark made in that same cycle is kept, so a just
installed flow is never open to a fetch-back at once. A mark made in cycle c
of period k is seen by the scanner from cycle c + 1 through the first cycle of
period k + 2, which is R + 1 to 2R cycles. An evict clears the slot's mark.
Misses, doorbells and commands evict a marked flow as before, because
residency limits only fetch-backs.

For example, flows A and B share slot 7, both have backlog and nothing else
touches the slot. A is installed at cycle 100, in period 0, and the evict
before it recorded B. The scanner skips B in every pass through cycle 8,192,
the first cycle of period 2, in which bank 0 is cleared. Its next pass takes
B, whose fetch evicts A, which is recorded, and installs B in period 2. B's
mark lasts through cycle 16,384, and A then comes back in the same way.

Each slot also holds one reservation, the tag of one recorded flow of the
slot. The first recorded flow of a slot that the scanner passes over because
the slot is marked, or skips because the slot is being fetched for another
ID, reserves the slot if no reservation is held. While it is held, the
scanner takes no other flow of the slot. It is released when the reserved
flow's bit is cleared, by its fetch-back or otherwise (a miss, a doorbell, a
command, a destroy or a failure). The scanner moves on from the flow it took,
so the recorded flows of one slot are taken in cyclic ID order and the
backlogged flows of a slot take turns.

The share and the fetch-back bound are stated under these conditions: no
miss or command competes for the sequencer, the host answers every read and
every write-back within L = 448 cycles, and ``m_gnt_tready_i`` stays high and
the wheel takes every insertion and reschedule, as "Holds of class choice"
assumes. When the conditions begin, the lanes hold at most 11 ops of earlier
jobs and the job then running hands over at most 2 more ("Misses and
parking"). The lanes finish them within J + E + 13 A + 16 = 1,480 cycles, and
from then on they hold only ops of the scanner's jobs.

In a pass the lanes' part of these jobs follows from the rules of "Misses and
parking":

* the sequencer runs one job at a time, and an install job ends only once
  the grant lane has finished the install. At an evict's handshake the
  record of the evict before it is back and no install is in the lanes, so
  no op is ahead of the evict. The install of the next job can pass it in
  the doorbell path and then waits in the hold register until its op may
  issue, so the lanes return the evicted record within
  R_P = J + E + 2 A + 16 = 391 cycles of the handshake;
* an install's op has at most the last evict ahead of it, so an install job
  takes at most J + E + 2 A = 375 cycles;
* an evict job's drain finds no install fence, because the install before
  it has ended, so its only wait on the lanes is its handshake, for the
  record of the evict before it.

Over the evict job and the install job of one flow the lanes therefore add
the hold of each op (2 A), the transit of each (2 E) and the 16 beats of one
record. With m flows recorded in all, a pass of the scanner takes at most
P(m) = (2J + 2A + 2E + 24) m + 2J + E + 2A + W + 2L + 528 = 576 m + 2,119
cycles:

* every take costs an evict job and an install job, run one at a time with
  the lanes' part above (2J + 2A + 2E + 16 per flow);
* every flow costs at most two looks of two cycles and two bitmap updates
  (its take, and the set for the flow that its take evicts). An update costs
  the scanner two cycles at most, its own and a look that it forces to be
  made again (8 per flow);
* an evict waits for a free write-back entry only at the start of the pass,
  for one entry's turn of J + R_P + W + L = 1,159 cycles (evict job, the
  record's return, write burst and response). The turn is shorter than 8
  takes at the pace above (8 x 576 = 4,608 cycles), so a later evict that
  finds every entry busy still keeps that pace;
* the read of the last flow takes L, and each of the 256 words is looked at
  once more (512).

An install's wait for its slot to be free ends within R_P of its evict's
handshake, which is within the read of its flow for the last flow of a pass.
For the other flows the sequencer runs the next take's evict job meanwhile,
so the wait adds nothing to P(m).

A residency lasts more than R, and from one install of the slot to the next
at most 2R + P(m) cycles pass (the mark, then one pass to a recorded flow of
the slot and its fetch). With n backlogged flows on a slot, each flow is
installed again within C = n (2R + P(m)) cycles, and each residency gives it
at least D = R + 1 - (J + E + 2 A) = 3,722 cycles on chip, because the mark
is made up to one install job before the flow can be granted. Over any T
cycles each flow is therefore on chip for at least floor((T - D) / C) D
cycles, which tends to a share of D / C. With equal rates its share of the
slot's grants has the same bound.

.. list-table::
   :header-rows: 1

   * - Flows on the slot (n)
     - Recorded flows (m)
     - P(m)
     - C
     - D / C
   * - 2
     - 1
     - 2,695
     - 21,774
     - 17.1%
   * - 3
     - 2
     - 3,271
     - 34,389
     - 10.8%
   * - 8
     - 7
     - 6,151
     - 114,744
     - 3.2%
   * - 2
     - 2,123
     - 1,224,967
     - 2,466,318
     - 0.15%

Under the same conditions, a recorded flow is fetched back within
k (2R + P(m)) cycles of its eviction or of the install that evicted it,
whichever is later, where k is the number of recorded flows of its slot, the
flow itself included. For a flow that is alone in its slot's rotation among at
most 1,024 recorded flows this is 2R + P(1,024) = 600,135 cycles. Nothing is
lost with more recorded flows, and a pass grows by 2J + 2A + 2E + 24 = 576
cycles per flow.

Commands with spill
~~~~~~~~~~~~~~~~~~~

The command rules of "Commands" apply by ID rather than by slot:

* Create of a live or failed ID completes with EXISTS. A failed ID must be
  destroyed first.
* Create of an absent ID whose slot holds another flow evicts that flow
  first. A create waits while its slot has a fetch entry and while its own ID
  has a write-back without its response, so two write-backs of one ID are
  never in flight together. The created flow's PARAM writes come only after
  every lane has taken that evict, so no decision of the evicted flow reads
  them.
* Modify and destroy of a live ID check the generation against the flow's
  own, which for a flow that is not on chip sits in its record. Such a
  command therefore takes a fetch entry as a miss would, waits until the flow
  is installed and its parked events have replayed, and is then carried out
  as on chip. The fetch counts in neither ``COUNTER[40]`` nor ``COUNTER[41]``.
  A command that finds the flow on chip waits only for a fetch entry of the
  flow, if any, to install and replay.
* Destroy of a failed ID completes with OK whatever its generation, because
  the record that held it is lost, and makes the ID absent. A write-back still
  in flight for a destroyed flow completes on its own.
* A modify or destroy whose fetch fails for good finds the ID failed when it
  is taken up again: the destroy completes with OK and makes the ID absent,
  the modify completes with NO_FLOW.

A command holds its slot while the unit and the lanes work on it:

* A command reaches the spill unit only once the command check has room for
  its completion ahead of the completion queue. That room is kept until the
  completion has entered the completion queue, so while software leaves the
  queue full, later commands wait before they reach the unit and hold no
  slot.
* The hold begins in the cycle the command reaches the spill unit. It ends
  when the lanes return the command's completion, or for a command that the
  unit answers itself (EXISTS, NO_FLOW, or OK for a failed ID) after its
  answer, and in either case not before the hold of every command answered
  earlier has ended. Holds end in answer order, one per cycle at most, and
  never wait for room in the completion queue.
* While the hold lasts, no event, doorbell or fetch-back takes a fetch entry
  on the command's slot. The exception is a beat that has the slot's turn
  ("Misses and parking"). A command of that slot waits without being taken
  up until the beat no longer waits, and then holds the slot as above.
* A command also waits without being taken up while the hold of an earlier
  command of its slot has not ended. So each slot is held for one command at
  a time, and a turn begins only when a hold ends.

A command holds a turn at the fetch entries, so a stream of misses cannot keep
it waiting:

* In the sequencer, a command that can go takes the next job whenever an
  install or an evict has gone since its own last job.
* A modify or destroy that finds no free fetch entry keeps the next one to
  become free, and no event, doorbell or fetch-back takes an entry until the
  command has its own.

Under the conditions of "Misses and parking" the hold of a modify or destroy
of a flow in host memory ends within T_cmd = 2 T_turn + T_fetch + 512 +
9 J + 23 A + 18 E + 96 + L + W + K_L = 212,394 cycles of its reaching the
spill unit. Its slot's fetch entry or the earlier command of its slot, if any,
ends within one T_turn, a free entry appears within another, its own fetch
takes T_fetch and its replays 512. It takes three jobs, each within two jobs
of being due, and the six jobs ahead of them hand the lanes at most 12 ops
beside the 11 the lanes may hold, with 6 evicted records and one turn of
the write-back entries. Its hold ends when the lanes return its
completion, within K_L of its answer. A command held for a turn first waits
until every beat with the turn has taken its entry. That is one T_turn for
the first head and one more for the second, which waits for the first one's
entry on the slot, so the hold of a held command, and of every command
behind it, ends within T_cmd + 2 T_turn = 348,930 cycles. ``make
spill_random`` checks every modify among misses against 34,656 cycles at the
unit, whose stand-in lanes complete a command within 40 cycles.

Host errors
~~~~~~~~~~~

A read or write response other than OKAY is an error. Each failed try counts
once in ``COUNTER[43]``, however many beats of a fetch carry an error. The
transfer is issued again, up to ``SPILL_RETRY.limit`` times after the first.
Write-back data stays in its buffer entry until an OKAY response, so a retry
writes the same record. When the last try fails:

* the ID becomes failed, and its fetch entry is cancelled, including a fetch
  that was waiting for the failed write-back;
* its parked events are dropped and counted in ``COUNTER[45]``;
* its first held count is discarded (the second is rejected as below);
* a flow-failed record (type 3) goes to the event ring with the ID, a
  generation, the cause and a producer count, and ``IRQ_STATUS[4]`` is set;
* the ID and the direction are kept in ``SPILL_ERROR`` and ``COUNTER[44]``
  counts the flow.

For a failed write-back the record's generation and count are those of the
evicted record. For a failed fetch they are the first held count and its
generation, which may be those of a late doorbell, and the second held count
is not in the record. A fetch without a held count gives a count of 0 and the
generation of the event that took the entry, or 0 for a fetch-back or a
command.

A write-back that fails for an ID destroyed meanwhile is counted in
``COUNTER[43]`` only, and changes no ID state.

The ID becomes failed a few cycles after its flow-failed record leaves for the
event ring. An event taken in between is parked and dropped (``COUNTER[45]``).
A doorbell of the first held count's generation taken in between merges into
that count and is discarded with it. The second held count is not discarded.
Once the ID is failed it goes to the doorbell path as a doorbell of a failed
ID and counts in ``COUNTER[18]``, and a doorbell of its generation taken
before then merges into it first. A doorbell of a third generation waits, and
once the ID is failed it is rejected in the same way. Once a beat of the flow
has been rejected as failed, every later beat is.

An event for a failed ID is rejected with cause 11 in the place of cause 5, so
cause 0 to 4 go first and the generation is not checked. After a destroy makes
the ID absent, its events get cause 5.

The unit does not know the generation of a flow in host memory, so either
held count may be of a wrong generation. At the install the first held count
is applied once, as one doorbell, and counts in ``COUNTER[17]`` if it writes
the count, in ``COUNTER[20]`` if it is not ahead, or in ``COUNTER[18]`` if its
generation differs from the record's. The second held count then counts in
the doorbell path like any doorbell, or in ``COUNTER[18]`` if the flow has
failed. A doorbell merged into a held count counts in none of these, and
neither does a first held count discarded by a failure. A doorbell of a third
generation waits and then counts like the second held count, and its waiting
cycles count in ``COUNTER[47]``.

For example, let flow 4101 (generation 3) be in host memory with a held count
of 8,192, and let a late doorbell of generation 2 with a count of 12,288
arrive. It becomes the second held count and holds no other doorbell. The
install applies 8,192 (``COUNTER[17]``), and the second count then reaches the
doorbell path and counts in ``COUNTER[18]``. Had the generation 2 doorbell
come first, it would be the first held count, the doorbell of generation 3
would be the second, the install would reject 12,288 by generation and the
doorbell path would then apply 8,192. Had that fetch failed for good, the
flow-failed record would carry generation 2 and 12,288, and the count of
8,192 would show only in ``COUNTER[18]``.

Reset
~~~~~

A reset drops every fetch, write-back, parked event and held doorbell. The
host port must be reset with the engine, as AXI requires of both sides of an
interface, so no response to a transfer issued before the reset arrives after
it. A write-back in flight at the reset may or may not have reached host
memory. The init sweep clears the ID state table and the record bitmap, and
until it ends no stream or master valid is asserted and the scanner is
stopped. Both are cleared within the sweep's bound of 2 x ``Flows`` + 64
cycles. After the sweep every ID is absent, so no record written before the
reset is read again.

Registers
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0380
     - ``SPILL_BASE_LO``
     - RW
     - 0
     - [31:9] bits 31:9 of the record base; [8:0] read 0
   * - 0x0384
     - ``SPILL_BASE_HI``
     - RW
     - 0
     - bits 63:32 of the record base
   * - 0x0388
     - ``SPILL_RETRY``
     - RW
     - 3
     - [3:0] ``limit``, retries after the first try
   * - 0x038C
     - ``SPILL_STATUS``
     - RO
     - 0
     - [4:0] fetch entries in use, [11:8] write-back entries in use, [24:16]
       parked events
   * - 0x0390
     - ``SPILL_RECORDED``
     - RO
     - 0
     - [16:0] flows recorded for fetch-back
   * - 0x0394
     - ``SPILL_ERROR``
     - RO
     - 0
     - [15:0] ID of the last failed flow, [16] 1 for a write-back, 0 for a
       fetch, [31] valid

A write to ``SPILL_BASE_LO`` or ``SPILL_BASE_HI`` while any ID is live, or any
fetch or write-back is in flight, completes with SLVERR and changes nothing.
Offsets 0x0398 to 0x03BC are unmapped.

Counters
~~~~~~~~

Counters 32 to 63 sit at ``0x0500 + 4(i - 32)``, follow the rules of
"Counters" and are cleared by ``COUNTER_CLEAR``. Spill uses 40 to 47.

.. list-table::
   :header-rows: 1

   * - Index
     - Counts
   * - 40
     - fetches started by a miss (event or doorbell)
   * - 41
     - fetches started by the fetch-back scanner
   * - 42
     - write-backs (evicts)
   * - 43
     - failed tries of fetches and write-backs
   * - 44
     - flows failed
   * - 45
     - parked events dropped by a failure
   * - 46
     - cycles ``s_fb_tready_o`` was held low by spill
   * - 47
     - cycles ``s_db_tready_o`` was held low by spill

Event ring
----------

The engine reports to the host through a ring of 32-byte records in host
memory, written over the AXI4 master. Software polls nothing: it reads records
up to the producer index that the engine writes to a host address, and returns
space by writing ``RING_CONS``.

Records
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - [7:0], [8], [31:16]
     - record type, coalesced flag, flow ID
   * - 1
     - [7:0], [10:8]
     - generation, path
   * - 2, 3
     - 64
     - ``time_ns_i`` when the record was made
   * - 4 to 7
     - 128
     - payload, by type (below)

.. list-table::
   :header-rows: 1

   * - Type
     - Record
     - Payload
   * - 1
     - path failed
     - word 4 new entropy value, word 5 ``G - C`` marked lost by the timeout
   * - 2
     - path recovered
     - word 4 entropy value
   * - 3
     - flow failed (spill)
     - word 4 cause (1 fetch, 2 write-back), word 5 last producer count
   * - 4
     - reserved, never made
     -
   * - 5
     - trace
     - telemetry sample (see "Telemetry")

A record made from a notification carries ``time_ns_i`` of the cycle in which
the notification was presented.

A coalesced record (flag 1) stands for one or more records of one flow that
found the ring and the overflow queue full. Its type is 1 and word 4 [7:0]
holds the paths whose latest lost record was a failure, [15:8] the paths whose
latest lost record was a recovery. Word 4 [16] is set when a flow-failed record
was among them, and word 4 [31:17] and words 5 to 7 are 0. Its time is the time
it was made, and it stands for exactly the records of its flow slot that were
folded into the flag before that time. Flow slots are shared with spill, so the
record names the flow ID and generation of the latest record folded into its
slot, and path is 0.

Ring, batches and interrupt
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Record i of the ring sits at ``RING_BASE + 32 * (i mod 2^RING_SIZE)``. The
ring holds ``2^RING_SIZE`` records and is full when ``RING_PROD - RING_CONS``
equals that. The engine writes records in batches of up to 16 consecutive
records. Only once every record of a batch has its OKAY write response does it
write the new producer index (32 bits, modulo 2^32) to ``RING_INDEX_ADDR``,
and only after that write's own OKAY response does ``RING_PROD`` advance and
the records count as delivered to the coalescing below.

One batch is in flight at a time. A batch starts when the ring is enabled
without error, the queue holds records that are not yet in a batch and the
ring has a free slot. It takes ``min(16, records waiting, free slots)``
records from the head of the queue, where the free slots are ``2^RING_SIZE -
(RING_PROD - RING_CONS)``, or 0 when that difference is larger. Each record is
a burst of one beat with ID 1. The producer index write is a burst of one beat
with ID 1 to ``RING_INDEX_ADDR`` with bits [4:0] cleared. Its strobes select
the four bytes of the 32-bit lane ``RING_INDEX_ADDR[4:2]``, and the value
``RING_PROD`` plus the batch length is placed in every lane. ``COUNTER[34]``
takes the records of a delivered batch at one per cycle, so it follows a
delivery within 16 cycles.

The interrupt is coalesced. ``IRQ_STATUS[2]`` is set when at least
``COAL_COUNT`` delivered records are not yet signaled, or when the oldest of
them was delivered ``COAL_TIME_NS`` or more ago, and never within
``COAL_MIN_NS`` of the previous setting. Setting it signals every delivered
record. Because ``irq_o`` is a level held by the sticky status bit, a record
delivered while software clears the bit sets it again once the rule above
holds for it, so the handler never misses records. ``COAL_COUNT`` 0 acts as 1.

The setting follows within 4 cycles of the first cycle in which the rule
holds, with ``time_ns_i`` of that cycle, and "delivered" means the cycle of the
index write's response. ``COAL_COUNT`` applies at once. A new ``COAL_TIME_NS``
applies from the next delivery that finds no unsignaled record, and a new
``COAL_MIN_NS`` from the next setting, because both are added to a time when
that event happens.

The choices follow the account of DMA completion in "Embedded System Design",
lecture 5 (Bus architectures and DMA), section "DMA". Polling a status
register costs a bus read per poll and keeps the CPU busy, and polling less
often delays the next transfer, so the engine writes its producer index to
host memory, where the handler reads it from its cache. Interrupts bring an
interrupt latency, a service-routine latency and a repetition rate, and a
handler that is still running when the next interrupt comes can miss it. The
count threshold lowers the repetition rate under load, the timer bounds the
latency of a lone record, the minimum interval caps the rate that the handler
must sustain, and the sticky level keeps an interrupt that arrives during the
handler from being missed.

Full ring and overflow
~~~~~~~~~~~~~~~~~~~~~~

Records are never dropped and the event lane never waits. A record that finds
the ring full goes to a 64-entry overflow queue. A record that finds that full
as well sets its flow slot's sticky flag, remembers the path bits of the
coalesced record above, and counts in ``COUNTER[36]``. As space returns, the
queue drains first, in order, and then every flagged flow yields one coalesced
record, in rotation over the slots, and its flag clears. ``COUNTER[35]``
counts records that entered the overflow queue.

In the engine every record passes through the 64-entry queue in the order it
was made, and stays there until its batch is delivered, so the queue also
holds the batch in flight. The queue is full when it holds 64 records.
``COUNTER[35]`` counts the records that enter it while the ring is not enabled,
has an error, or has no free slot beyond the records already held. This is
judged in the cycle after the notification is presented, with ``RING_PROD``
and ``RING_CONS`` as they were in the cycle it was presented. Trace records
count there too but never in ``COUNTER[36]``.

A record whose flow slot has its flag set is folded into the flag even when
the queue has room, so that the records of one slot reach the ring in the order
they were made. The flags drain only while the ring is enabled without error,
every record in the queue is in the batch in flight and the ring has a free
slot beyond the records held. A draining flag puts its coalesced record at the
tail of the queue, which takes one flag about every five cycles, and the
rotation restarts after the last slot drained. ``RING_STATUS[9]`` follows the
flags one cycle late.

Host errors
~~~~~~~~~~~

A write response other than OKAY on a record or on the producer index write
disables the ring: ``RING_CTRL.enable`` reads 0, ``RING_STATUS.error`` reads
1, ``IRQ_STATUS[3]`` is set and ``COUNTER[37]`` counts the response. The
producer index does not advance past the failed batch. New records go to the
overflow queue and the flags meanwhile. When software writes
``RING_CTRL.enable`` 1 again, the engine writes the failed batch again from
its first record and then goes on.

The records of a failed batch that were not yet written are still written, and
its producer index is not, so that every response of the batch is taken before
the ring stops. Each response other than OKAY counts in ``COUNTER[37]`` and
sets ``IRQ_STATUS[3]``. Writing ``RING_CTRL.enable`` 1 clears
``RING_STATUS.error``. The next batch starts again at the failed batch's first
record and ring index, and is built by the rule above, so it can hold more
records than the failed one.

Registers
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0340, 0x0344
     - ``RING_BASE_LO``, ``_HI``
     - RW
     - 0
     - byte address of record 0, bits [4:0] ignored
   * - 0x0348
     - ``RING_SIZE``
     - RW
     - 4
     - [4:0] log2 of the record count, 4 to 16 (other values act as the
       nearest)
   * - 0x034C
     - ``RING_CTRL``
     - RW
     - 0
     - [0] enable. Writing 1 from 0 after reset or after writing new base
       and size starts at index 0 (see below)
   * - 0x0350
     - ``RING_PROD``
     - RO
     - 0
     - records delivered
   * - 0x0354
     - ``RING_CONS``
     - RW
     - 0
     - records consumed by software
   * - 0x0358, 0x035C
     - ``RING_INDEX_ADDR_LO``, ``_HI``
     - RW
     - 0
     - byte address of the producer index, bits [1:0] ignored
   * - 0x0360
     - ``COAL_COUNT``
     - RW
     - 1
     - [15:0] records per interrupt
   * - 0x0364
     - ``COAL_TIME_NS``
     - RW
     - 10,000
     - oldest unsignaled record age in ns
   * - 0x0368
     - ``COAL_MIN_NS``
     - RW
     - 0
     - minimum ns between two settings of ``IRQ_STATUS[2]``
   * - 0x036C
     - ``RING_STATUS``
     - RO
     - 0
     - [0] enabled, [1] error, [8:2] overflow queue entries, [9] a flag is
       set, [10] a batch is in flight

A start at index 0 sets both ``RING_PROD`` and ``RING_CONS`` to 0. It happens
on a write of ``RING_CTRL.enable`` 1 to a disabled ring after reset or after a
write of ``RING_BASE_LO``, ``RING_BASE_HI`` or ``RING_SIZE``. Writing 0 stops
new batches, and a batch in flight still completes with its index write.
Software changes the base, size and index address only while the ring is
disabled and ``RING_STATUS[10]`` reads 0. ``RING_STATUS[8:2]`` counts the
records held in the queue, those of the batch in flight included, from 0 to 64.

Telemetry
---------

With the telemetry unit (default build) the engine keeps RTT and ECN
histograms for a selected flow set and sends sampled trace records to the
event ring as records of type 5. A flow is selected when ``(flow &
TEL_MASK) == TEL_MATCH``. Every accepted event of a selected flow adds one to
bin ``min(15, max(0, msb(s) - 6))`` of the RTT histogram of its path index
when it takes an RTT sample ``s`` (ns), and one to bin ``alpha[15:12]`` of the
ECN histogram of its path index, with ``alpha`` after the event. Bins are 32
bits and saturate. One in ``TEL_SAMPLE`` accepted events (0 disables) makes a
trace record: word 4 the event's ``pos``, word 5 [27:0] ``srtt`` after it,
word 6 [23:0] ``cwnd``, word 7 the flow rate.
Trace records take the overflow path like other records but never use the
sticky flags: a trace record that finds the ring and the queue full is dropped
and counted in ``COUNTER[39]``, so telemetry never backpressures the lane.

Accepted events are counted over all flows in the order in which the engine
decides them, and rejected events are not counted. Without the spill unit this
is the order in which their beats transfer on ``s_fb``. A write of
``TEL_SAMPLE`` is in force from the cycle in which ``s_axil_bvalid_o`` rises
for it, and every event belongs to the value in force in the cycle its beat
transfers. The value whose count runs is the current value. A written value
becomes the current value when the first event whose beat transferred in or
after its cycle is decided, accepted or not, and its count starts there, so
the Nth accepted event that belongs to it makes the first trace record.
Events whose beats transferred before the write are counted under the value
that was current before, even when the engine decides them after the write.
When a second write is in force before the first value has become current,
the first value never becomes current, and its events are counted under the
current value, whose count runs on. This takes two writes a few tens of
cycles apart while beats arrive, or, with the spill unit, up to the miss bound
apart when every beat after the first write is parked.

With the spill unit, an event parked on a miss (see "Misses and parking") is
decided only when it replays, behind events of other flows whose beats
transferred later, and it is counted at its replay. It is counted under the
value it belongs to if that is the current value, and otherwise under the
value that the current one took over from. In both cases the count of that
value runs on. For example, with ``TEL_SAMPLE`` 4 current and two accepted
events counted under it, let an event of flow 9 be parked, let a write of 2
become current, and let 30 events under 2 be decided before the replay. The
replayed event, if accepted, is then the third under 4, and the next accepted
event whose beat came before the write of 2 is the fourth and makes a trace
record. If instead a write of 8 has also become current before the replay, the
replayed event is counted under 2, the value that 8 took over from. The beat
order travels with each event modulo 2^24 beats. An event that waits for
fewer than 2^24 later beats is counted as above, and one that waits longer is
counted under the current value or the one before it.

A sample of 0 ns falls in bin 0. A trace record waits in a one-entry register
for a cycle in which the event lane sends no notification to the ring, and its
time is that cycle's. A sample that finds the register still full is dropped
and counted in ``COUNTER[39]`` as well. Two drops in one cycle both count, the
second a few cycles later. A ``TEL_CLEAR`` write clears every bin in its
execute cycle, and events accepted in the three cycles before it may or may
not count. Every telemetry register resets to 0.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x03C0
     - ``TEL_MATCH``
     - RW
     - [15:0] flow ID to match
   * - 0x03C4
     - ``TEL_MASK``
     - RW
     - [15:0] bits compared
   * - 0x03C8
     - ``TEL_SAMPLE``
     - RW
     - one trace record per N accepted events, 0 off
   * - 0x03CC
     - ``TEL_HIST_SEL``
     - RW
     - [3:0] bin, [4] 0 RTT 1 ECN, [7:5] path index
   * - 0x03D0
     - ``TEL_HIST_DATA``
     - RO
     - the selected bin
   * - 0x03D4
     - ``TEL_CLEAR``
     - WO
     - any write clears every bin

Host memory master
------------------

All host traffic shares the AXI4 master: spill fetches on the read channel,
and spill write-backs, event-ring records, producer-index writes and trace
records on the write channel. Transfers are 256 bits (``size`` 5, ``burst``
INCR). A record is one beat and a flow record one burst. Each source uses its
own IDs, and the master sends the address and every data beat of one burst
before the next burst's data, so bursts never interleave. Responses with
different IDs may return in any order, and the engine waits for the responses
it needs by ID. Responses with one ID return in order.

.. list-table::
   :header-rows: 1

   * - Source
     - Channel
     - IDs
   * - spill fetch
     - read
     - 0 to 15, the fetch slot
   * - spill write-back
     - write
     - 0
   * - ring records and producer index
     - write
     - 1
   * - reserved (trace records use the ring)
     - write
     - 2 to 15

The write sources are served in round robin, a whole burst at a time. Data
beats leave in the order of the addresses, and every beat of a burst is sent
before the first beat of the next burst. A burst's beats may be presented
from the cycle after its address is first presented (``awvalid`` high), and
the master never waits for ``awready`` before it asserts ``wvalid``. So a
beat can be accepted before the address of its burst is, but it is never
presented before that address has been presented. A slave may hold
``awready`` low until it sees ``wvalid``, or raise ``wready`` before any
``awvalid``, as AXI4 allows. While the address of a burst is presented and
every beat of the bursts before it has been sent, the master presents the
burst's next beat within two cycles of its source offering it. A write
response with an ID that no source uses is accepted and dropped.

A reset drops every burst in flight. The master's valids stay low from reset
until the init sweep ends, and responses to bursts issued before a reset are
not expected.

