Rate path
=========

The rate path (``atr_ccu``) takes one op per clock from the event lane's modify
stage and returns its window, reciprocal of srtt, per-path rates, flow rate,
gap and window bytes exactly ``CcuLatency`` (12) cycles later, in order. The
pipeline never stalls inside. Every stage holds at most one multiply or one
wide add, and an op that does not use a stage's result carries its inputs
through it, so all kinds share one latency.

The per-event filters run one stage earlier in ``atr_rtt``, a combinational
block inside the modify stage.

Stages
------

Stage k is the logic that writes register k, so an op accepted in cycle t is in
stage k during cycle t + k - 1 and its output is valid in cycle t + 12.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
     - Consumes
     - Produces
   * - 1
     - ``excess``, reciprocal of srtt (1 of 3)
     - ``srtt``, ``rtt_min``, ``target_ns``
     -
   * - 2
     - ``excess * mant``, reciprocal (2 of 3)
     - held ``inv_srtt`` (epoch)
     -
   * - 3
     - shift and saturate to ``u``, ``u * beta``, reciprocal (3 of 3)
     -
     - ``inv_srtt`` (update, epoch, create)
   * - 4
     - ``cwnd * v``, ``cwnd * alpha``, ``cwnd + ai``
     - held ``cwnd`` (epoch), ``alpha``, ``ecn_seen``
     -
   * - 5
     - larger decrease taken from ``cwnd + ai``, clamp
     - held ``cwnd`` and ``inv_srtt`` (other kinds)
     - ``cwnd``, and ``inv_srtt`` of modify and destroy
   * - 6
     - ``P = cwnd * mant``, shift amount, window bytes, carry-save sum of the
       held eligible rates
     - held ``rate[]``
     - ``window``
   * - 7
     - path rate shift and saturation, rate row, final add of the sum
     - own rate of the op ahead
     - ``rate[]``
   * - 8
     - flow rate clamp, reciprocals of sum, ``rate_min`` and ``rate_max`` (1 of 3)
     -
     - ``flow_rate``
   * - 9, 10
     - reciprocals (2 and 3 of 3)
     -
     -
   * - 11
     - ``CLOCK_SCALE * y[23:8]``
     -
     -
   * - 12
     - gap shift and saturation
     -
     - ``gap``

The clamp of the flow rate picks the sum, ``rate_min`` or ``rate_max``, and the
gap stage uses the reciprocal of the picked value. The bounds therefore take two
extra reciprocal units in stage 8, which keeps the clamp off the critical chain.
Without them the path needs 13 stages. Stages 8 to 12 are the module
``atr_ccu_gap``, which takes the sum and the bounds from stage 7 and holds no
forwarding state. The two multiplies of the delay decrease factor in stages 2
and 3 (excess delay times the held reciprocal, then the fraction times beta)
are the module ``atr_ccu_delay``, which also holds no forwarding state.

The flow rate sum is split between stages 6 and 7. Stage 6 selects the held
rate row and reduces the eligible rates that the op keeps to two 35-bit
vectors with six 3:2 compressors, written out by hand. Two rates are not known
in stage 6: the op's own, which stage 7 shifts out of ``P``, and the own rate of
the op directly ahead when that op is the source of the row, which is
computed in the same cycle. Stage 7 adds the two vectors and these two rates
through two more compressors and one 35-bit add, then saturates to 32 bits.
The sum is exact before the saturation, so the result equals that of the
plain eight-term sum. The path to ``rate_sum_q`` is then the shift of ``P``,
one compressor and the add.

Stage 5 has a 24-bit subtract followed by two compares. The reciprocal stages
and the 28x16 multiply of stage 2 are the other long paths.

Kinds
-----

.. list-table::
   :header-rows: 1

   * - Kind
     - ``cwnd``
     - ``inv_srtt``
     - ``rate[]``
   * - ``CcuUpdate``
     - clamp of the held value
     - ``RECIP(srtt)``
     - own path recomputed
   * - ``CcuEpoch``
     - window update from the held value and held ``inv_srtt``
     - ``RECIP(srtt)``
     - own path recomputed
   * - ``CcuCreate``
     - clamp of ``wnd_init``
     - ``RECIP(srtt)``
     - own path recomputed, the others cleared first on path 0
   * - ``CcuModify``
     - held value
     - held value
     - held row
   * - ``CcuDestroy``
     - held value
     - held value
     - all 0
   * - ``CcuNone``
     - don't care
     - don't care
     - don't care

Every kind other than ``CcuNone`` recomputes the flow rate over the op's
``eligible`` mask and the gap with the op's own profile and clock scale. Rates
of paths at or above ``Paths`` are 0 and never eligible.

Forwarding
----------

The held values in ``in_i`` are the ones the event lane read 2 or 3 cycles
before the op arrived. At the stage where it consumes a held value, an op takes
it instead from the youngest older op of the same row that is still in the
pipeline or that left it in the last 16 cycles. The path fields (``cwnd`` and
``inv_srtt``) match on flow and path, and the rate row matches on flow.

.. list-table::
   :header-rows: 1

   * - Field
     - Used at stage
     - Sources (registers, then history)
     - Forwarding ops
   * - ``inv_srtt`` (epoch)
     - 2
     - 3 to 12
     - update, epoch, create
   * - ``cwnd`` (epoch)
     - 4
     - 5 to 12
     - update, epoch, create
   * - ``cwnd``, ``inv_srtt`` (other kinds)
     - 5
     - 5 to 12
     - update, epoch, create
   * - ``rate[]``
     - 6 (own rate of the op ahead at 7)
     - 7 to 12
     - every kind but ``CcuNone``

A source is used only when the value it holds is final, which the table
guarantees for every pair except the one below. Modify and destroy leave the
path fields unchanged, so they are no source for them. A bubble is never a
source. The match itself is computed one stage early from the op tags, which
move in lock step, and the consuming stage only applies the registered one-hot
select. When the rate row comes from the op directly ahead, stage 6 takes that
op's row without its own rate, and the own rate is added in stage 7 from a
register.

The history depth of 16 covers a read lead of 3 cycles, use up to stage 7, two
cycles of stalls in the event lane between read and arrival, and a margin of 4.
A stored value older than that must already be in the row the lane read. If
the event lane can hold an op between its read and its arrival for longer, the
depth must grow with it.

Front stall
-----------

An epoch op needs the held ``inv_srtt`` at stage 2 and the held ``cwnd`` at
stage 4, one stage before an op directly ahead of it has them final.
``in_ready_o`` is therefore low in a cycle where ``in_valid_i`` is high,
``in_i.kind`` is ``CcuEpoch`` and register 1 holds an update, epoch or create
op of the same flow and path. The epoch op waits exactly one cycle, and a
bubble enters in its place. No other op ever waits, so ops of any kind follow
an epoch op back to back, and an epoch op that follows an op of another path
or flow enters at once.

Note that ``in_ready_o`` depends on ``in_valid_i`` and ``in_i`` through one
19-bit compare. The held values in ``in_i`` may stay as they were read while
the op waits.

Path filters
------------

``atr_rtt`` applies the RTT sample, the ECN fraction and the epoch decision to
one path row. The averages are computed as ``((x << k) - x + target) >> k``,
which equals the signed form ``x + ((target - x) >>> k)`` and never goes
negative. The deepest path runs from ``srtt`` through the clamp limit shift, a
31-bit compare, a three-input 36-bit add, the shift by ``srtt_shift`` and the
floor of 16, which is about two adds and two shifters deep. The epoch compare
and the ECN average run beside it. ``sample_valid_i`` must already include the
kind and ``retx`` checks.

Checks
------

The rate path asserts that the window lies within the floor and ceiling of the
op's profile (the ceiling wins when the floor is above it), that the flow rate
lies within ``rate_min`` and ``rate_max`` when they are ordered, that every
forwarding select is one-hot or empty and never names a bubble, and that an
epoch op never meets a same-path op whose values are not final.

The unit tests in ``dv/unit/ccu`` compare ``atr_rtt`` and every output of
``atr_ccu`` with the reference model, op by op in acceptance order, and send
single-path rates and gaps to the floating-point model.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
   * - ``ccu_rtt``
     - 200,000 random and corner vectors of the path filters
   * - ``ccu_ops``
     - 60,000 ops over 512 flows with corner profiles (floor above ceiling,
       ``mtu_log2`` outside 8..13, bounds 0 and all ones, srtt 16 and its
       maximum, alpha 0 and 65535)
   * - ``ccu_fwd``, ``ccu_fwd_p1``, ``ccu_fwd_p3``
     - 40,000 ops of one or two flows with alternating paths at distances 0
       to 16 cycles, 8, 1 and 3 paths
   * - ``ccu_rate``
     - 40,000 single-path updates, windows of 1 to 65,536 packets, srtt 16 ns
       to 1 ms, relative error bound 0.2%
