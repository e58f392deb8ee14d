Synthesis and layout
====================

The design is built on ASAP7 with the OpenROAD flow scripts. One configuration
(``syn/config.mk``) and one constraint file (``syn/constraint.sdc``) serve
every block, and the block, its file lists and its parameters are chosen on
the make command line. Products go to ``build/syn/<block>/synth`` and
``build/syn/<block>/pnr``.

Running the flow
----------------

``make synth`` synthesizes a block and times the netlist with OpenSTA at the
slow corner. It prints the cell count, the worst setup slack and the worst
path, and it fails if the timing report has no worst-slack line. ``make pnr``
runs the stock flow to the final layout and then checks it. It fails unless
every net is routed, the router reports no DRC violation, and setup and hold
slack are not negative at both corners.

.. list-table::
   :header-rows: 1

   * - Variable
     - Default
     - Meaning
   * - ``SYN_BLOCK``
     - ``atr_top``
     - top module
   * - ``SYN_BUILD``
     - ``min``
     - selects the file list ``rtl/atr_<build>.f``
   * - ``SYN_FLIST``
     - ``rtl/atr_$(SYN_BUILD).f``
     - file lists, nested ``-f`` lines followed
   * - ``SYN_FILES``
     - empty
     - extra sources, for a unit that has no file list of its own
   * - ``SYN_PARAMS``
     - empty for ``synth``, ``PNR_PARAMS`` for ``pnr``
     - parameter overrides as ``NAME=VALUE`` words
   * - ``PNR_PARAMS``
     - ``Flows=32 Paths=1 FineSlots=8 CoarseSlots=8``
     - reduced sizes of the top for layout
   * - ``SYN_CORES``
     - 4
     - cores given to the flow
   * - ``SYN_THROUGH``
     - empty
     - port patterns whose worst paths go to ``synth_ports.rpt``

A unit is built from the common list and its own sources, for example::

   make synth SYN_BLOCK=atr_ccu SYN_FLIST=rtl/atr_common.f \
     SYN_FILES="rtl/pkg/atr_pkg.sv rtl/event/atr_ccu_match.sv rtl/event/atr_ccu_gap.sv rtl/event/atr_ccu_delay.sv rtl/event/atr_ccu.sv"

A unit built alone sees the 20% port budgets of ``syn/constraint.sdc``. When
``syn/ports/<block>.sdc`` exists it is read after them and replaces the delays
of ports that reach another unit without a register in between. ``atr_sched``,
``atr_db`` and ``atr_ctx`` have such files (see "Paths between units").

Layout sizes
------------

The full design is synthesized and timed, but it is laid out at reduced sizes
because it is well past 40,000 cells. The layout takes ``atr_top`` with 32
flows, one path, 8 fine slots and 8 coarse slots. At 32 flows every RAM of the
top stays under 4,096 bits, so the layout does not depend on macro tiling. At
64 flows the context banks (16 x 453) and the wheel link RAMs (128 x 50) are
over the limit and synthesis stops.

Settings
--------

We use the settings below. Everything else is the flow default for ASAP7.

* ``SYNTH_HDL_FRONTEND = slang`` and ``SYNTH_ARGS = -noabc``.
* ``CORNER = WC`` and ``CORNERS = WC BC``. Each corner lists the standard cell
  Liberty files and ``ADDITIONAL_LIBS``. The fakeram macros have a single
  Liberty view, which is used at both corners.
* ``ADDITIONAL_LEFS`` and ``ADDITIONAL_LIBS`` name the fakeram7 macros that
  ``atr_sram_sp`` can place. ``MACRO_PLACE_HALO = 2 2`` and
  ``GDS_ALLOW_EMPTY = fake.*``, because the macros have no GDS.
* ``ADDER_MAP_FILE`` is empty, so adders are left to the flow's own mapping.
* ``SYNTH_MOCK_LARGE_MEMORIES = 0`` with ``SYNTH_MEMORY_MAX_BITS = 4096``. An
  array over 4,096 bits stops synthesis instead of being shrunk to one row.
* ``VERILOG_DEFINES = -DATR_SRAM_MACROS``, so the RAM wrappers place a macro
  where one matches.
* ``CORE_UTILIZATION = 40``, ``PLACE_DENSITY = 0.60`` and ``CORE_MARGIN = 2``.
  All three can be overridden on the command line.
* ``TMPDIR = /tmp``, because Yosys's ABC hangs under a long temporary path.

The hook ``syn/rom_map.tcl`` runs after the sources are read. It maps constant
tables (the reciprocal seed table) and arrays whose ports all have constant
addresses (pipeline delay lines) to logic and flops. Without it the flow would
count both as memories and stop, although neither needs a macro. An array
that is indexed by a signal still reaches the size check.

Constraints
-----------

The clock ``clk`` is 2.60 ns on ``clk_i``. Every other port has separate
minimum and maximum delays.

.. list-table::
   :header-rows: 1

   * - Ports
     - Maximum
     - Minimum
   * - inputs
     - 520 ps (20% of the period)
     - 40 ps
   * - outputs
     - 520 ps
     - -20 ps

``rst_ni`` is timed like any other input, so recovery and removal are checked
at every reset pin of the layout. A unit built alone sees the output of the
top-level reset synchronizer on this port. At the top, ``rst_ni`` reaches only
the two synchronizer flops. There is no timing exception.

Before placement the reset nets are not buffered, so the synthesis timing
report checks data pins only. The layout checks recovery and removal.

RAM macros
----------

Both wrappers tile their array over the platform's macros when
``ATR_SRAM_MACROS`` is defined (see "RAM tiling" below). ``atr_sram_sp`` uses
the one-port fakeram7 macros and ``atr_sram_1r1w`` the fakeregfile macros,
which have separate read and write ports. The shapes at full size are listed
below.

.. list-table::
   :header-rows: 1

   * - Wrapper
     - Shape
     - Count (one path)
   * - ``atr_sram_sp``
     - 1024 x 453, 1024 x 259, 1024 x 264
     - 4 each
   * - ``atr_sram_1r1w``
     - 8192 x 60
     - 6
   * - ``atr_sram_1r1w``
     - 4096 x 80, 4096 x 72, 4096 x 64
     - 1 each
   * - ``atr_sram_1r1w``
     - 4096 x 32, 4096 x 13
     - 2, 4
   * - ``atr_sram_1r1w``
     - 2048 x 13
     - 4
   * - ``atr_sram_1r1w``
     - 1024 x 60, 1024 x 13
     - 4, 6

Results
-------

The synthesis figures below are from ``make synth`` at the slow corner, with
an ideal clock and no wire load.

.. list-table::
   :header-rows: 1

   * - Block
     - Cells
     - Area (um^2)
     - Worst setup slack
   * - ``atr_ccu`` (one path)
     - 55,301
     - 7,481
     - 633.5 ps
   * - ``atr_ccu`` (eight paths)
     - 67,979
     - 10,473
     - 620.5 ps

The worst ``atr_ccu`` path runs from the input ``in_i`` through the excess
delay subtraction into ``excess_q``. The stage delays below are arrival times
at the register input (clock to output included), from the same netlist.

.. list-table::
   :header-rows: 1

   * - Stage
     - Arrival
     - Slack
   * - reciprocal stage 1 (leading-one detect, 32-bit shift, seed table), from
       a register
     - 1,446 ps
     - 1,132 ps
   * - reciprocal stage 1 of ``u_recip_srtt``, from the input port
     - 1,906 ps (520 ps input delay)
     - 675 ps
   * - reciprocal stage 2 (24 x 16 product)
     - 1,812 ps
     - 780 ps
   * - reciprocal stage 3 (Newton step)
     - 1,792 ps
     - 789 ps
   * - 24 x 16 multiply (``u_mul_path``)
     - 1,799 ps
     - 793 ps
   * - 32 x 16 multiply with its operand select (``u_mul_gap``)
     - 1,829 ps
     - 750 ps

The eight-path figure is from::

   make synth SYN_BLOCK=atr_ccu SYN_FLIST=rtl/atr_common.f \
     SYN_FILES="rtl/pkg/atr_pkg.sv rtl/event/atr_ccu_match.sv rtl/event/atr_ccu_gap.sv rtl/event/atr_ccu_delay.sv rtl/event/atr_ccu.sv" \
     SYN_PARAMS="Paths=8" SYN_CORES=2

Its worst path runs from the clamp pick of ``atr_ccu_gap`` into the gap
multiply (arrival 1,960 ps). The flow rate sum reaches ``rate_sum_q`` at
1,878 ps (slack 712.4 ps) and the carry-save vectors of stage 6 reach
``partial_q`` at 871 ps. These two arrivals were read with
OpenSTA from the same netlist outside ``make synth``. Before the sum was split
between stages 6 and 7, the same command gave 67,839 cells and a worst slack
of -386.9 ps, from ``rate_shift_q`` into ``rate_sum_q`` (arrival 2,965 ps).

The full-size top is not synthesized as one block. Earlier runs of
``atr_top`` at the sizes of ``rtl/atr_min.f`` (4,096 flows, one path, 1,024
fine and 1,024 coarse slots) stopped at the memory check on the fine-slot tail
arrays of the wheel (1,024 x 13, two read addresses each), and a run with the
check raised ran out of memory. The full size is therefore built unit by unit
from the same configuration and constraints. The tails are now
RAM wrappers, one copy per read port (see the wheel notes). The arrays over
4,096 bits that stay in flops are reset and written by several sources in one
cycle, so the flow does not take them for RAMs. The run states of the
scheduler (4,096 x 2) are one of them. The ticket masks and tickets of the
wheel were as well, until they were replaced by three live-node RAMs
(4,096 x 13, see the wheel notes). The tiling table below gives 976 macros
for the full top: 880 fakeregfile 128 x 64, 64 fakeram7 256 x 256 and 32
fakeram7 256 x 32.

The first attempt ran each unit flat, as the flow does by default. The unit is
flattened before technology mapping, and ABC maps all of it in one call with
the speed script, five rounds of restructuring and mapping over the whole
netlist. The 4,096-entry flag vectors and their 4,096:1 selects (the run
states and attention bits of ``atr_sched_state``, the armed flags of
``atr_rto`` and the ticket masks of the wheel) make that netlist very large,
and the runs spent most of their time in ABC. Only ``atr_sched_state``
finished, in 55 minutes (39 of them in ABC) with a peak of 2.2 GB, built with::

   make synth SYN_BLOCK=atr_sched_state SYN_FLIST=rtl/atr_common.f SYN_CORES=2 \
     SYN_FILES="rtl/pkg/atr_pkg.sv rtl/grant/atr_sched_state.sv" \
     SYN_THROUGH="rs_slot_i* rs_state_o* look_slot_i* atn_valid_i* atn_slot_i*"

``atr_sched`` and the wheel were stopped in technology mapping after about an
hour. The wheel of that time, with its ticket masks in flops, passed the
flow's memory check with 528 fakeregfile 128 x 64 macros. The full-size wheel
as it is now is given in "Calendar wheel at full size" below.

.. list-table::
   :header-rows: 1

   * - Block (4,096 flows)
     - Cells
     - Flops
     - Macros
     - Area (um^2)
     - Worst setup slack
   * - ``atr_sched_state``
     - 167,394
     - 12,406
     - 0
     - 19,374
     - 850.5 ps

The worst path runs from ``look_slot_i`` through the 4,096:1 select of the
attention bitmap to ``look_attn_o``, port to port under the 520 ps budgets on
both sides. Every path that starts and ends on a flop, the 4,096-bit attention
scan included, has more slack. The paths of the shared run state are listed
below (``SYN_THROUGH``). The delay is the arrival less the 520 ps input delay.

.. list-table::
   :header-rows: 1

   * - Path
     - Delay
     - Slack
   * - ``rs_slot_i`` to ``rs_state_o`` (run-state select for the event lane
       and the doorbell path)
     - 694.8 ps
     - 865.2 ps
   * - ``look_slot_i`` to ``look_attn_o`` (the scheduler's own lookup)
     - 709.5 ps
     - 850.5 ps
   * - ``atn_valid_i`` to ``attn_q``
     - 415.7 ps
     - 1,630.0 ps
   * - ``atn_slot_i`` to ``attn_q``
     - 445.9 ps
     - 1,599.8 ps

Full-size units, second attempt
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The second attempt keeps the hierarchy, with ``SYNTH_HIERARCHICAL=1`` on the
command line. Every module above the platform's keep size (1,000 NAND2
equivalents) is then mapped by its own ABC call, so the large selects stay in
the module that holds them and the rest of the unit is mapped apart from them.
The constraints, libraries, ABC script and timing script are those of the
first attempt. Logic is not optimized across a kept boundary, so the cell
counts are not comparable one to one with a flat run. On ``atr_db`` the two
settings gave 8,016 cells (hierarchical) and 8,586 cells (flat), and both
fail on the same nets (see below).

The wheel and the event lane were run with ``ABC_AREA=1`` as well, which
replaces the speed script by one area-oriented mapping, because the first
attempt spent over an hour in technology mapping of the wheel and the event
lane is the largest unit. This changes the netlist that is timed, so their
slack is that of an area-mapped netlist. On ``atr_db``
the area script gave 8,953 cells and a worst slack 1.0 ps above that of the
speed script, on the same net.

Each unit is read from ``rtl/atr_min.f`` at its own parameter defaults, which
are the full sizes (4,096 flows, one path, 1,024 fine and 1,024 coarse
slots), for example::

   make synth SYN_BLOCK=atr_sched SYN_FLIST=rtl/atr_min.f SYN_CORES=1 \
     SYNTH_HIERARCHICAL=1 SYN_THROUGH="rs_slot_i* rs_state_o* atn_valid_i* atn_slot_i*"

Two units ran at a time under ``nice``, each with ``SYN_CORES=1``, while other
jobs kept the load of the machine at about 20. The run time is the wall time
of ``make synth``, and the area includes the macros. ABC still takes most of
it where a module holds 4,096-entry selects: 857 s of ``atr_sched``, mostly on
``atr_sched_state``, and 1,078 s of ``atr_rto``, which is a single module.

.. list-table::
   :header-rows: 1

   * - Block (4,096 flows)
     - Cells
     - Flops
     - Macros
     - Area (um^2)
     - Worst setup slack
     - Run time
     - Peak memory
   * - ``atr_ctx`` (area script)
     - 411,132
     - 53,450
     - 80
     - 276,199
     - -221.9 ps
     - 21 min
     - 2.2 GB
   * - ``atr_sched``
     - 215,643
     - 18,837
     - 32
     - 75,386
     - 512.9 ps
     - 33 min
     - 2.3 GB
   * - ``atr_csr``
     - 91,759
     - 16,021
     - 0
     - 12,574
     - 1,453.7 ps
     - 5 min
     - 0.3 GB
   * - ``atr_rto``
     - 57,375
     - 8,489
     - 64
     - 25,607
     - -398.3 ps
     - 26 min
     - 0.9 GB
   * - ``atr_db``
     - 8,016
     - 1,356
     - 64
     - 18,725
     - -240.0 ps
     - 1 min
     - 0.3 GB

The worst path of each unit is listed below.

.. list-table::
   :header-rows: 1

   * - Unit
     - Start
     - Logic
     - End
     - Slack
   * - ``atr_ctx``
     - ``u_track.m1_flow_sel_o``
     - source select of modify A over the row (19 buffer levels of fanout),
       sanitize arithmetic in ``u_modify``
     - ``mb_img_q``
     - -221.9 ps
   * - ``atr_sched``
     - ``u_state.u_scan.index_o``
     - attention scan result, run-state and attention select in ``u_state``,
       op choice, class credit update
     - ``u_drr.credit_q``
     - 512.9 ps
   * - ``atr_csr``
     - ``ext_write_hit_i`` (520 ps input delay)
     - register write decode, profile write enable
     - ``u_profiles.profile_o``
     - 1,453.7 ps
   * - ``atr_rto``
     - ``scan_ptr_q``
     - one gate driving the read address of 64 macros, write-first address
       compare
     - ``u_arm_store.gen_write_first.bypass_q``
     - -398.3 ps
   * - ``atr_db``
     - ``init_done_o`` flop
     - write address select (sweep or history slot), one gate driving 64
       macros
     - ``dc_addr_o[0]`` to ``dc_addr_o[6]``
     - -240.0 ps

In ``atr_sched`` the worst path from an input ends at a PACE bank address
(``whl_pop_valid_i``, 697.2 ps) and the worst path to an output starts in the
command register (``cmd_q`` to ``dc_addr_o``, 801.6 ps).

``atr_sched`` was run again in the default build, with the touch and
early-pop logic, the spill ops and eight paths, on the sources of commit
``88a25a8``::

   make synth SYN_BLOCK=atr_sched SYN_FLIST=rtl/atr_default.f SYN_CORES=2 \
     SYN_PARAMS="Paths=8 PathEn=1" SYNTH_HIERARCHICAL=1 \
     SYN_THROUGH="rs_slot_i* rs_state_o* atn_valid_i* atn_slot_i*"

It took 53 minutes beside other jobs, with a peak of 2.4 GB, and gave
277,839 cells, 27,588 flops, 112 macros (64 fakeregfile 128 x 64 and 48
fakeram7 256 x 256) and 183,987 um^2. The worst setup slack is 328.9 ps, and
596.9 ps after ``repair_design``, so the unit meets 2.60 ns at full size. The
worst path starts at the command register ``cmd_q``, whose slot bits reach
the run-state select of ``u_state`` through a tree of eight buffers, and runs
through the op choice and the PACE bank address select to the address of a
PACE macro, which one AO21x1 gate drives to 12 pins (406 ps). After buffering
it runs from ``cmd_q`` into ``u_drr.deficit_q``. From the same netlist:

* the worst path to ``whl_ins_valid_o`` runs from ``whl_pop_slot_i`` through
  the touch's slot compare (326.8 ps after the input, 1,233.2 ps of slack
  under the 520 ps budgets), and the worst path from any wheel pop input ends
  at a PACE macro address with 502.4 ps,
* the touch registers have 1,428.0 ps (``touch_slot_q``), ``s1_q``
  1,247.0 ps, the S2 gates of ``u_decide`` 1,022.9 ps and ``s5_q``
  1,451.5 ps,
* ``rs_slot_i`` to ``rs_state_o`` takes 632.9 ps (587.3 ps in
  ``syn/ports/atr_sched.sdc``), ``atn_valid_i`` to the attention bits
  413.2 ps and ``atn_slot_i`` to the attention bits 615.1 ps, setup included.
  The loops keep 1,033.8 ps and more under the port budgets of that file.

``atr_sched`` was run again with the same command on the sources of commit
``f53f8a4``, after the kept reschedules got a retry scan of their own
(``u_retry_scan``, a second 64 x 64 rotating find-first over the kept bits),
64 registered group bits for the OR over the kept bits, a target decode on
the attention scan's input and a retry flag in the insertion queue. It took
39 minutes beside other jobs, with a peak of 3.2 GB, and gave 335,969 cells,
32,038 flops, 112 macros (the same 64 fakeregfile 128 x 64 and 48 fakeram7
256 x 256) and 191,066 um^2. The worst setup slack is 131.3 ps, so the unit
still meets 2.60 ns at full size, and no port path fails its budget. The
worst path now starts at the attention scan's found index
(``u_state/u_scan/index_o``), which a tree of five buffers spreads over the
run-state and kept-bit selects, and runs through the retry compare, the op
choice and the PACE bank address select to a PACE macro address, which one
AO21x1 gate drives to 12 pins (406 ps). We did not run ``repair_design`` on
this netlist.

After the retry went ahead of the attention scan (a select on the scan's
input bits) and fresh reschedules were kept only after a refusal (one flop
beside the retry wait), ``atr_sched`` was run again with the same command
except ``SYN_THROUGH``. Yosys took 38 minutes beside other jobs, with a peak
of 3.1 GB, and gave 337,119 cells, 32,039 flops, 112 macros (the same 64
fakeregfile 128 x 64 and 48 fakeram7 256 x 256) and 191,219 um^2. The worst
setup slack is 139.0 ps, so the unit still meets 2.60 ns at full size, and
the port paths have no negative slack. The worst path is the same as before,
from the attention scan's found index (``u_state/u_scan/index_o``) to a PACE
macro address.

The wheel did not finish in this attempt. ``atr_wheel`` (hierarchy kept,
area script) mapped all its submodules in 17 minutes, and its top module,
which then held the ticket masks and tickets, was still in ABC after 57
minutes (74 minutes in all), when the run was stopped.

The event lane fails at many endpoints (total negative slack -92.4 ns). Its
worst path starts at a forwarding select of
``u_track`` that steers the whole row into modify A, and the area script
builds the fanout of that select as a chain of 19 buffers (about 1 ns) before
the sanitize arithmetic. The paths run through ``atr_ctx_track`` and
``atr_ctx_modify``.

A second run of the event lane used the speed script with the hierarchy kept
(``make synth SYN_BLOCK=atr_ctx SYN_FLIST=rtl/atr_min.f SYN_CORES=1
SYNTH_HIERARCHICAL=1``), followed by ``syn/synth_buffered.tcl``. It gave
361,959 cells and 269,750 um^2, and a worst slack of -290.8 ps on the same
path, before and after buffering. ABC again drives the select's fanout
through a chain of 19 BUFx2 gates (from 225 ps to 1,224 ps of the path), and
the sanitize arithmetic and the row merge into ``mb_img_q`` take the other
1,660 ps. ``repair_design`` leaves the chain, because no net in it breaks a
slew or capacitance limit. The fix belongs in the RTL: copies of the select
register for each group of row fields, so that no one flop drives the whole
row, or a register between the merge and the sanitize arithmetic. Neither was
made then, so the event lane missed 2.60 ns at the slow corner at full size, by
221.9 ps at best (area script).

The event lane now registers the flow selects of the read merge and of modify
A once per field group (the common fields, and the fields of each path), each
copy with a keep attribute so that synthesis does not merge them, and an own
bit replaces the test for an empty select (see the event lane notes, "Timing").
No flop then drives more than about 190 bits of the row. A third run at full
size, in the default build with the spill ops, ran with::

   make synth SYN_BLOCK=atr_ctx SYN_FLIST=rtl/atr_default.f SYN_CORES=2 \
     SYN_PARAMS="Paths=8 FlowSpaceLog2=16 SpillEn=1 PathEn=1" SYNTH_HIERARCHICAL=1

It took 1 hour 40 minutes on two cores beside about twenty other jobs, with a
peak of 2.3 GB, and gave 427,851 cells and 558,202 um^2 (macros included). All
135 select copies (9 groups of 15 positions) are kept in the netlist. The
worst setup slack is -424.7 ps and the total -13.5 ns, so the event lane still
misses 2.60 ns at full size. The worst path no longer starts at a forwarding
select. It runs in the rate path, from ``u_ccu.rate_shift_q`` through the
shift of the path rate product, the select of the held rate row and the sum of
eight 32-bit rates into ``u_ccu.rate_sum_q`` (stage 7, arrival 3,015 ps).
Every failing endpoint is in ``u_ccu``. OpenSTA, run by hand on the netlist of
that run outside ``make synth``, gave the worst endpoint outside ``u_ccu`` at
+270.8 ps (``pf_wdata_o``), the worst path into ``mb_img_q`` (modify A with the
sanitize arithmetic) at +393.9 ps, into ``cc_img_q`` (modify B) at +892.2 ps
and into ``ma_img_q`` (read merge) at +1,112.8 ps. Adding a stage would break the 20-cycle budget from handshake to PARAM write,
which ``ctx_paths8`` measures at exactly 20, so stage 7 itself was shortened.
Stage 6 now reduces the held eligible rates to two carry-save vectors, and
stage 7 adds them to the op's own rate and the own rate of the op ahead
through two compressors and one add (see the rate path notes). The rate path
alone at eight paths went from -386.9 ps to +620.5 ps (above), and the
handshake to PARAM write stays at 20 cycles. 
A fourth run, with the same command and ``SYN_CORES=2``, took the sources of
commit ``88a25a8``, which have the carry-save stages 6 and 7. It took 55
minutes beside other jobs, with a peak of 1.7 GB, and then buffered with
``syn/synth_buffered.tcl`` in 7 minutes. The event lane now meets 2.60 ns at
full size.

.. list-table::
   :header-rows: 1

   * - Run
     - Cells
     - Flops
     - Macros
     - Area (um^2)
     - Worst setup slack
     - Buffered
   * - third
     - 427,851
     - not counted
     - not counted
     - 558,202
     - -424.7 ps
     - not run
   * - fourth
     - 428,748
     - 68,163
     - 160
     - 558,201
     - 172.0 ps
     - 199.8 ps

The macros of the fourth run are 96 fakeram7 2048 x 39 and 64 fakeram7
256 x 256. Its worst path starts at the issue register ``u_issue.iss_o``,
whose bit drives 46 pins through one INVx1 gate (243 ps), and runs through
the row compare of a flow write buffer and the read decision to the read
enable of a path bank, which one NOR2x1 gate drives to 25 pins (782 ps), and
ends at the row-select register of that bank's tiled RAM. The total negative
slack is zero. OpenSTA on the same netlist gives 1,293.3 ps into
``u_ccu.rate_sum_q`` (stage 7, -424.7 ps in the third run), 1,712.3 ps into
the carry-save vectors ``u_ccu.partial_q`` (stage 6), 402.7 ps into
``mb_img_q``, 818.7 ps into ``cc_img_q`` and 1,182.0 ps into ``ma_img_q``.
After ``repair_design`` the worst path runs from a side band verdict register
(``u_band.sb_verdict_q``) to ``pf_wdata_o`` under the 520 ps output budget.
These are figures without wires, and the event lane has not been laid out.

Synthesis builds no buffer tree, so a net that drives many macro pins is timed
with one gate driving all of them. Both failing units fail on such nets. In
``atr_db`` each of the low seven write address bits fans out from one AO21x1
gate to 64 fakeregfile address pins and the ``dc_addr_o`` port, with a slew of
4.5 ns, and these nets hold every failing endpoint. In ``atr_rto`` the low bits
of the sweep pointer ``scan_ptr_q`` drive the read addresses of the two
deadline stores (64 macros) from one INVx1 gate, and all 13 failing endpoints
(the pointer's own increment and the write-first compares of both stores) lie
behind them.

``syn/synth_buffered.tcl`` loads the netlist of a finished ``make synth`` into
OpenROAD, buffers it with ``repair_design`` (no placement and no wire load)
and times it again. It is run through the flow's ``run`` target::

   make -f $FLOW_HOME/Makefile DESIGN_CONFIG=$PWD/syn/config.mk SYN_BLOCK=atr_rto \
     WORK_HOME=$PWD/build/syn/atr_rto/synth OPENROAD_CMD='openroad -exit -no_init' \
     RUN_SCRIPT=$PWD/syn/synth_buffered.tcl RUN_LOG_NAME_STEM=synth_buffered run

After buffering, ``atr_db`` has 771.1 ps of worst slack and ``atr_rto`` 335.9 ps
(from the input ``res_rel_i`` into the write-first data register of the check
store). ``atr_sched`` and ``atr_csr`` keep 512.9 ps and 1,453.7 ps on the same
paths. These are figures without wires, and only a layout can confirm them.

Calendar wheel at full size
~~~~~~~~~~~~~~~~~~~~~~~~~~~

With its per-slot state in RAM, the wheel finishes synthesis at full size
(4,096 flows, 1,024 fine and 1,024 coarse slots) with the speed script and the
hierarchy kept::

   make synth SYN_BLOCK=atr_wheel SYN_FLIST=rtl/atr_min.f SYN_CORES=2 \
     SYNTH_HIERARCHICAL=1

Both runs below shared the machine with other jobs. The flop count is the sum
of the two flop cells in the netlist, and the area includes the macros.

.. list-table::
   :header-rows: 1

   * - Run
     - Cells
     - Flops
     - Macros
     - Area (um^2)
     - Worst setup slack
     - Total negative slack
     - Run time
     - Peak memory
   * - first
     - 102,549
     - 6,649
     - 624
     - 182,893
     - -3,280.3 ps
     - -9,170.8 ns
     - 12 min
     - 0.6 GB
   * - second
     - 102,523
     - 6,713
     - 624
     - 182,922
     - -2,735.1 ps
     - -5,364.8 ns
     - 7 min
     - 0.6 GB

The wheel misses 2.60 ns at the slow corner. Every failing path we read ends
on, or passes through, a net that one flop or gate drives to between 65 and
317 pins, most of them RAM macro pins, and synthesis builds no buffer tree for
it. In the first run the worst path started at a row-select register of the
fine next RAM, ran through the walker's node select to the read address of the
128 fine next macros (one NOR2 gate, 4.1 ns) and ended in ``u_xfer.emit_o``.
After ``repair_design`` the first run had -1,736.9 ps, on a path from the I2
slot register (317 pins, 2.6 ns) through the live-node forwarding compare and
the free list's bank choice to a free bank's write address.

The second run writes the live-node RAMs from install registers of their own,
which take the liveness compares off the I2 registers. Its worst path starts
at the I2 class register, which drives 220 pins, and runs through the ready
list's tail select to the write-first compare of a ready link RAM (an AO21
gate driving 65 pins, 2.1 ns). After ``repair_design`` the second run has
-1,449.9 ps on the same path, because the pass only resizes the gates of
these nets and inserts no buffer in the unplaced netlist. The worst slack by group of endpoints in the
second run is -2,735.1 ps (ready link RAMs), -2,270.0 ps (``u_xfer.emit_o``),
-2,094.5 ps (read address of the transfer's live-node RAM, from the walker's
node select), -1,161.6 ps (non-empty bits) and -1,063.8 ps (fine next RAM).
The live-node RAMs of the cascade and the pop meet timing.

A third attempt drove these nets from flops without a change of behaviour:
the walker formed the live-node read address from flops only (the held or
current node), the link read enables stopped waiting for the end-of-walk
compare, the I2 entry got a kept copy for each list, the ready lists chose
their link write addresses a cycle ahead, and the non-empty bits of a claimed
fine slot were cleared a cycle later from registers. The ``wheel_*`` tests,
``formal-wheel_safety``, ``formal-wheel_progress`` and ``top_throughput``
passed on it. With the same command the changed nets met timing (the
transfer's live-node read address +906.6 ps, the non-empty bits +862.3 ps),
but the wheel as a whole came out worse, -3,912.8 ps (104,541 cells) and
-3,862.5 ps after ``repair_design``. ABC then mapped two nets that the attempt
did not change to one gate driving 131 pins each: the pop's link read address
(from ``pop_class_i`` to both ready link RAMs) and the walker's node select
(to both fine next RAMs, then the end-of-walk compare and the claim). Both
are loops of a linked list that moves one node per clock, so a registered
copy would cost a cycle per node, and they need copies of the select logic
per group of macros or the buffer trees of a layout. Because the overall
figure was worse, the change was not kept, and the best figure of the wheel
stays that of the second run.

Paths between units
~~~~~~~~~~~~~~~~~~~

The run-state lookups of the doorbell path and the event lane go through two
units and back with no register in between. The slot leaves a flop of
``atr_db`` (or of the event lane's side band) on ``rs_slot_o``, the run state is
selected in the scheduler and returns on ``rs_state_o``, a few gates in the caller
forms ``atn_valid_o``, and the scheduler sets an attention bit or marks an op
in its decision stages. Each unit built alone takes the other side's share of
this loop from ``syn/ports/<block>.sdc``. The files for ``atr_sched``,
``atr_db`` and ``atr_ctx`` give the segments below as maximum delays on the
ports. Minimum delays stay at the common budgets.

.. list-table::
   :header-rows: 1

   * - Segment
     - Unit
     - Delay
   * - slot flop to ``rs_slot_o`` (clock to output)
     - ``atr_db``
     - 130.5 ps
   * - side band slot flop to ``rs_slot_o``
     - ``atr_ctx``
     - 319.4 ps
   * - ``rs_slot_i`` to ``rs_state_o``
     - ``atr_sched``
     - 587.3 ps
   * - ``rs_state_i`` to ``atn_valid_o``
     - ``atr_db``
     - 7.7 ps
   * - ``rs_state_i`` to ``atn_valid_o``
     - ``atr_ctx``
     - 166.9 ps
   * - ``atn_valid_i`` to the attention bits, setup included
     - ``atr_sched``
     - 447.0 ps
   * - ``atn_slot_i`` to the attention bits, setup included
     - ``atr_sched``
     - 476.9 ps

The doorbell path's loop takes 1,172.5 ps of the 2,600 ps period and the
event lane's 1,520.6 ps. ``make synth`` of ``atr_db`` reports 1,427.5 ps of
slack on its loop, and ``atr_ctx`` and ``atr_sched`` report 1,079.4 ps on the
event lane's, which the scheduler's file takes as the slower side. The worst
path through ``atn_valid_i`` ends at the attention bits, so the attention
checks of the decision stages have more slack. The run-state select measured
587.3 ps inside ``atr_sched`` against 694.8 ps in the block built alone, which
was mapped flat. The event lane's figures are from its area-mapped netlist.
The run-state lookup stays unregistered.

Spill unit
~~~~~~~~~~

``atr_spill`` was synthesized at its default sizes (65,536 IDs, 4,096 slots,
16 fetch entries, 256 parked events, 8 write-back entries) with the hierarchy
kept, and then buffered with ``syn/synth_buffered.tcl``::

   make synth SYN_BLOCK=atr_spill SYN_FLIST=rtl/atr_default.f SYN_CORES=1 \
     SYNTH_HIERARCHICAL=1

Earlier runs took 7 to 12 minutes on one core (4 to 6.5 minutes in Yosys),
with a peak of 0.5 GB. The last run, on the sources of commit ``693e27d``
(with the second held count of each fetch entry), took 27 minutes in Yosys on
a loaded machine, with a peak of 0.8 GB. The table gives it and the run
before it.

.. list-table::
   :header-rows: 1

   * - Block
     - Cells
     - Flops
     - Macros
     - Area (um^2)
     - Worst setup slack
     - Buffered
   * - ``atr_spill``, last run
     - 153,412
     - 18,517
     - 230
     - 77,097
     - -3,770.2 ps
     - -839.1 ps
   * - ``atr_spill``, run before
     - 76,486
     - 8,198
     - 202
     - 64,992
     - -2,688.2 ps
     - 324.8 ps

The last run misses 2.60 ns after buffering. Many changes came between the
two runs (the residency banks, the slot reservations, write-back rotation,
turns and the second held count), so the difference is not that of the
second count alone. The scanner now holds 8,522 flops (the two residency
banks of 4,096 marks) and 68,157 cells with its reservations in 28
fakeregfile 32 x 46 macros, and the fetch entries hold 1,813 flops in 17,385
cells. The worst buffered path runs from ``u_ctl.job_flow_q`` through the
compare with the job flow in the doorbell lookup, the allocation and an
OAI21x1 in the scanner that drives 38 loads with a slew of 2.5 ns, to the
write-first register of the record bitmap. We have not changed the RTL for
it. The rest of this section describes the run before.

Every macro is a fakeregfile 128 x 64. The three copies of the ID state table
(2,048 rows of 64 bits) take 16 each, the three residency copies (4,096 x 5)
32 each, the generation and write-back table 32, the record bitmap and the
fetch buffer 8 each, the parked events 6 and the write-back buffer 4. The
residency copies use 5 of the 64 bits of each macro. Eight slots in a
residency row would bring them to 4 macros each, 118 macros in all, with a
read-modify-write of the residency rows like that of the ID state rows. We
did not make this change.

Before buffering, the failing paths start at registers that drive the
macros of three table copies from one gate: the table write data
(``u_ctl.res_wdata_q`` reaches 102 pins through one INVx1) and the
sequencer's job flow (``u_ctl.job_flow_q``, which also gives the read
addresses of the sequencer's copies and both addresses of the generation
table). The worst of them runs from ``u_ctl.res_wdata_q`` to the write-first
register of the record bitmap. After ``repair_design`` the worst path runs
from ``u_ctl.job_flow_q`` through a compare with the job flow in the event
lookup, the park decision and the list engine to ``attn_valid_o``, 324.8 ps
under the 520 ps output budget. Every path that ends on a flop or a macro pin
has at least 328.1 ps, the worst of them into the write-first register of the
record bitmap. The event output, which a hit now reaches in the cycle of its
lookup, has more than 598.5 ps on ``ev_out_valid_o`` and ``ev_out_o``.

Four earlier runs show what changed. The first, on the sources before the
generation check of commands, gave 73,909 cells and -4,515.8 ps
(-627.5 ps buffered). Its failing endpoints were the write-first registers
and write address pins of the six ID state and residency copies. The write
address passed through the sweep select, so one AO21 drove 99 macro pins,
and the residency write data waited for ``evict_ready_i`` behind its 520 ps
input budget. The write addresses now come from their own registers, which
step through the sweep and then follow the job flow. The second run, with
that change, gave -1,603.4 ps and 103.7 ps buffered, on the ID state write
data that one AND2x2 drove to 96 macros. The write data of both tables is
now formed a cycle ahead and registered, with no sweep select behind the
register. The third run, with that change, gave 74,574 cells, 250 macros and
212.4 ps buffered. An ID state row then held 16 IDs in 32 bits, half a macro
word, and each copy took 32 macros. The fourth, with 32 IDs in a row, gave
76,807 cells, 202 macros and 328.4 ps buffered. The last run adds the
fall-through of the event output.

The figures are without wires, and the unit has not been laid out. The
stream copies of the tables take their read addresses from ``ev_i`` and
``db_i``, with up to 48 macro pins on a flow ID bit, which the unit built
alone times under the 520 ps input budget.

Spill ops at the top and the residency marks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The two spill blocks of the top and the spill unit's scanner were each
synthesized on their own, at the sizes of the default build, with the
hierarchy kept, and then buffered with ``syn/synth_buffered.tcl``. All three
read the whole default list, so they need no ``SYN_FILES``::

   make synth SYN_BLOCK=atr_spill_merge SYN_FLIST=rtl/atr_default.f \
     SYN_PARAMS="Paths=8" SYNTH_HIERARCHICAL=1 SYN_CORES=2
   make synth SYN_BLOCK=atr_spill_cmd SYN_FLIST=rtl/atr_default.f \
     SYN_PARAMS="FlowSpaceLog2=16 Paths=8" SYNTH_HIERARCHICAL=1 SYN_CORES=2
   make synth SYN_BLOCK=atr_spill_scan SYN_FLIST=rtl/atr_default.f \
     SYN_PARAMS= SYNTH_HIERARCHICAL=1 SYN_CORES=2

The sources were those of commit ``88a25a8``, except that ``atr_spill_cmd``
was synthesized again, unbuffered, after its order queue came to release the
command holds ahead of the completion queue. The merge and the command check
took about a minute each and the scanner 9 minutes, with peaks of 0.6 GB or
less. Buffering changed no slack.

.. list-table::
   :header-rows: 1

   * - Block
     - Cells
     - Flops
     - Macros
     - Area (um^2)
     - Worst setup slack
     - Buffered
   * - ``atr_spill_merge`` (attention queue and port select included)
     - 4,839
     - 984
     - 0
     - 711
     - 1,336.5 ps
     - 1,336.5 ps
   * - ``atr_spill_cmd``
     - 2,947
     - 493
     - 0
     - 396
     - 1,335.4 ps
     - not run
   * - ``atr_spill_scan``
     - 59,827
     - 8,780
     - 8
     - 10,079
     - 1,155.5 ps
     - 1,155.5 ps

The worst path of each block is port to port or ends at a port.

* In ``atr_spill_merge`` it runs from ``lane_atn_valid_i`` through the
  attention port select to ``atn_slot_o`` (223.5 ps after the input). The
  select adds 175.1 ps from ``lane_atn_valid_i`` to ``atn_valid_o`` and
  53.4 ps from ``lane_atn_slot_i`` to ``atn_slot_o``. It sits on the
  run-state loops (see "Paths between units"). Summed with the segments of
  the callers from that section and those of the scheduler's latest run
  (see "Full-size units, second attempt"), the loops take about 1,610 ps
  (doorbell path) and 1,958 ps (event lane) of the period. The worst case is
  the select's valid-to-slot delay followed by the scheduler's 615.1 ps from
  ``atn_slot_i``. The worst path into a flop starts
  at ``sched_beat_valid_i`` and has 1,764.3 ps.
* In ``atr_spill_cmd`` it runs from ``spill_ready_i`` to ``cmd_ready_o``
  (224.6 ps after the input).
* In ``atr_spill_scan`` it runs from a bitmap macro output through the mark
  mask and the first-set-bit search to ``cand_flow_o`` (924.5 ps). Of the
  8,780 flops, 8,192 are the residency marks (``young_q``). The worst path
  into a mark comes from ``res_slot_i`` through the bank and word decode
  (1,617.6 ps), and the worst path from a mark runs through the 16-to-1 word
  select to ``cand_flow_o`` (1,307.8 ps). The worst path between flops runs
  from ``ptr_q`` into the write-first register of the bitmap (1,248.2 ps).

The figures come from OpenSTA on the netlists of these runs. They are
without wires, and none of the blocks has been laid out.

Top at the layout sizes
~~~~~~~~~~~~~~~~~~~~~~~

The top at the layout sizes was synthesized by ``make pnr`` with the default
``PNR_PARAMS`` and timed at the slow corner with the script of ``make synth``.
No macro is placed at these sizes. On the later sources of ``make gls-min``
the event ring queue places four fakeregfile 64 x 64 macros at the same sizes
(see "Netlist simulation"). Synthesis took 37 minutes on one core, with a peak
of 2.0 GB.

.. list-table::
   :header-rows: 1

   * - Block
     - Cells
     - Flops
     - Area (um^2)
     - Sequential area
     - Worst setup slack
   * - ``atr_top`` (32 flows, one path, 8 + 8 slots)
     - 489,034
     - 87,651
     - 69,546
     - 32,172 um^2 (46%)
     - 572.4 ps

The flops of each unit are listed below. Combinational cells lose their
hierarchy in the flat netlist and are not split by unit.

.. list-table::
   :header-rows: 1

   * - Unit
     - Flops
   * - ``u_ctx``
     - 39,306
   * - ``u_sched``
     - 13,917
   * - ``u_csr``
     - 13,460
   * - ``u_wheel``
     - 12,464
   * - ``gen_path_tables``
     - 3,696
   * - ``u_db``
     - 2,629
   * - ``u_param_flow`` and ``u_doorbell_count``
     - 2,145
   * - top level (``now_q``, reset synchronizer)
     - 34

Nine of the ten worst endpoints are bits of ``s5_result_q.due`` in ``u_sched``
(572.4 ps to 574.7 ps), and the tenth is in ``u_ccu`` (573.9 ps). The worst
path of each unit is listed below. Arrival times include clock to output and,
from a port, the 520 ps input delay.

.. list-table::
   :header-rows: 1

   * - Unit of the endpoint
     - Start
     - Logic
     - Arrival
     - Slack
   * - ``u_sched``
     - ``u_db.decide_op_q`` (``is_cmd``)
     - flow select, history merge, ``count_step`` subtraction, ``db_accept``
       and ``atn_valid_o`` in ``u_db``, then the stage 4 attention check and
       due select into ``s5_result_q.due``
     - 2,018 ps
     - 572.4 ps
   * - ``u_ctx``
     - ``u_ccu.epoch_select_q``
     - ``epoch_cwnd`` select and the one-stage multiply ``u_mul_delay``
     - 2,018 ps
     - 573.9 ps
   * - ``u_wheel``
     - ``u_ready.count_q``
     - class count compare and link address select, then the read of the
       ``gen_link[0]`` flop array
     - 1,992 ps
     - 588.8 ps
   * - ``u_csr``
     - ``m_gnt_tready_i``
     - grant handshake into the 32-bit byte counter add of ``counter_q``
     - 1,876 ps
     - 690.4 ps
   * - ``u_db``
     - ``decide_op_q``
     - decision logic into ``history_q``
     - 1,840 ps
     - 751.9 ps
   * - outputs
     - ``u_sched.u_grant_fifo.rd_ptr_q``
     - FIFO read mux to ``m_gnt_tdata_o``
     - 1,132 ps (520 ps output delay)
     - 948.5 ps

At 489,034 cells the top is far past what the layout can take at these sizes,
and ``make pnr`` was not carried past floorplanning.

The flow was checked end to end on ``atr_mul`` (24 x 16, one stage) with
``make pnr SYN_BLOCK=atr_mul SYN_FLIST=rtl/atr_common.f
SYN_PARAMS="A_WIDTH=24 B_WIDTH=16 STAGES=1" SYN_CORES=1``. It took 20 minutes
on one core, most of it in detailed routing of a 690 um^2 core with 82 pins.

.. list-table::
   :header-rows: 1

   * - Block
     - Cells
     - Unrouted nets
     - DRC
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
   * - ``atr_mul`` 24 x 16
     - 2,348
     - 0
     - 0
     - 870.7 ps
     - 43.8 ps
     - 1,528.4 ps
     - 38.4 ps

Netlist simulation
------------------

``make gls-min`` and ``make gls-default`` check the synthesized netlist of
the top. Each target synthesizes ``atr_top`` of its build at the sizes below
with the flow of ``make synth``, under ``build/gls/<build>/synth``, and runs
the flat netlist in two ways.

* One test of the host testbench runs in Verilator (``make gls-test-<build>``).
  ``dv/gls/atr_top_gls.sv`` takes the place of ``atr_top``, with the same
  parameters and ports, and instantiates the netlist, renamed
  ``atr_top_netlist``. It stops at elaboration when the testbench asks for
  other sizes than those the netlist was built at. Yosys first replaces every
  standard cell by the function of its Liberty view and fails if a cell has
  none. It then drops the nets that only named a cell's pins, which leaves one
  name for each net. The test keeps all its checks against the reference model.
  ``scripts/gls.sh image`` builds it and compiles the C++ of the model at
  ``GLS_OPT`` (``-O0`` unless given) with ``GLS_JOBS`` jobs (4), without
  ccache.
* A start from X runs in Icarus (``make gls-xstart-<build>``) on the ASAP7 RVT
  cell models of the platform (``platforms/asap7/verilog/stdcell`` under
  ``FLOW_HOME``, with ``empty.v``). ``dv/gls/tb_gls_xstart.sv`` holds
  ``rst_ni`` low for 16 cycles from time 0 and every other input idle and
  known, while every flop starts unknown. From the third cycle of reset every
  valid and ready output must be low and ``irq_o`` known, and for 500 cycles
  after the release all 14 control outputs must be known. A second run leaves
  ``rst_ni`` unknown, and the target fails unless that run fails too. Only an
  output tied to a constant in the netlist can pass it.

The macros of the default build take the behavioural models of
``dv/unit/common/macros``, which make their outputs unknown after every cycle
without a read. ``make gls-rtl-<build>`` runs the same host test on the RTL at
the same sizes. ``make gls-synth-<build>`` always synthesizes again, while the
two checks take the netlist of an earlier run when there is one. None of these
targets runs in CI, because synthesis of the top alone takes 40 minutes or
more.

.. list-table::
   :header-rows: 1

   * - Build
     - Sizes
     - Host test
   * - minimal
     - 32 flows, ``FlowSpaceLog2`` 12, one path, 8 fine and 8 coarse slots
     - ``+TEST=idle``
   * - default
     - 4,096 flows, ``FlowSpaceLog2`` 16, two paths, 8 fine and 8 coarse
       slots, spill, path and telemetry units
     - ``+TEST=reset``

The minimal build uses the layout sizes. The default build cannot go below
4,096 flows, because the spill unit has exactly 4,096 slots and a 16-bit flow
space, which the top checks at elaboration. It is reduced to two paths, the
fewest that leave the path unit a choice, and to the wheel sizes of the
layout. Its RAMs over 4,096 bits are placed as macros.

The host testbench is used because it drives and checks the ports only. The
top-level testbench reads the published table writes, the wheel inserts and
stage 5 of the grant lane inside ``atr_top``, and the spill testbench reads
registers of the spill scanner, none of which is kept by name in the flat
netlist. The host testbench draws its flow IDs below ``Flows``, so its tests
run with 32 flows.

Netlist results
~~~~~~~~~~~~~~~

The minimal build was synthesized by ``make gls-synth-min`` on a machine
with a load of about 17. Yosys took 55 minutes of wall time with a peak of
2.1 GB. The netlist has 549,851 cells, 100,573 of them flops (18,862 with
asynchronous reset), and 79,605 um^2. It holds four fakeregfile 64 x 64
macros, which hold the event ring queue. An earlier run on older sources gave
553,171 cells and a flat netlist of 270 MB for Verilator, before the pin
nets were dropped. The register unit ``atr_csr`` at 32 flows, synthesized
by the same flow (92,830 cells, 16,021 flops), gives a flat netlist of 43 MB
with them and 18 MB without, written by ``scripts/gls.sh flatten`` in 71 s.

.. list-table::
   :header-rows: 1

   * - Check
     - Make target
     - Result
   * - start from X, minimal build
     - ``make gls-xstart-min``
     - passed: 7,196 checks in 516 cycles, none failed. With ``rst_ni``
       unknown 442 of 476 checks failed, and the 34 that passed are those
       of ``m_axi_arvalid_o``, which a tie cell holds low in this build.
       Icarus took 91 s to compile and 316 s for both runs. The earlier
       netlist of 553,171 cells gave the same counts.
   * - host test on the netlist, minimal build
     - ``make gls-test-min``
     - passed: 159 checks in 34,900 cycles, none failed, with 29,997
       feedback beats accepted and 30,983 grants checked against the model.
       The image took 967 s to build and the run 248 s.
   * - host test on the RTL at the same sizes
     - ``make gls-rtl-min``
     - passed: 159 checks, 29,997 feedback beats accepted and 30,983 grants
       checked against the model
   * - default build
     - ``make gls-default``
     - not run, synthesis stopped after 43 minutes

With the pin nets dropped the flat netlist is 90 MB, written in 283 s.
Verilator took 536 s with a peak of about 6 GB and wrote 215 MB of C++,
which compiled at ``-O0`` with four jobs in 431 s. The test ran the same
34,900 cycles as on the RTL (``$finish`` at 349 us) in 248 s, about 141
cycles per second, on a machine with a load of about 17. Icarus would be
too slow for it, at the 1.7 cycles per second of the X-start runs with idle
inputs.

The synthesis of the default build was stopped after 43 minutes, still in
the memory passes of Yosys. Its test, ``+TEST=reset``, has not been run at
these sizes on the RTL either.

Flops by unit
-------------

The layout goes unit by unit, so the flops of each unit decide its size.
``syn/flops.sh`` counts them at the layout sizes: Yosys reads the top,
flattens it, maps every array to flops as the flow does below its macro limit,
drops unused and constant bits, and names each flop by the register it drives.
The census counts flop bits before technology mapping, so its totals are above
the netlist counts given earlier, but it names every register::

   syn/flops.sh build/flops/min Flows=32 Paths=1 FineSlots=8 CoarseSlots=8

The counts below are from the current sources. The earlier census, taken
before the flow row of the event lane took the completed bytes, progress
times, timeout counts and health of every path, is given for comparison. No
register was removed in between, so the change in ``u_ctx`` is the wider row.

.. list-table::
   :header-rows: 1

   * - Unit
     - Earlier census
     - Current census
     - Largest registers (bits)
   * - ``u_ctx``
     - 59,876
     - 97,568, and 51,581 with the flow row stored by path count
     - flow banks ``u_read.gen_bank[*].u_flow`` 9,344 (32,416 before), side
       band images (named ``pos_img``, the net they drive) 8,394 (14,880),
       path banks 7,264, flow write buffers 4,672 (16,208), path write
       buffers 3,632, position records ``pos`` 2,017, ``u_ccu.rate_in_q``
       1,536, flow read registers 1,168 (4,052)
   * - ``u_wheel``
     - 22,988
     - 22,988
     - ready link RAMs 6,144, fine and coarse next RAMs 4 x 3,072, ready
       heads 768
   * - ``u_csr``
     - 13,933
     - 15,917
     - profile shadows 5,776, active profiles 5,776, counters 2,048, command
       queue 1,488, completion queue 464
   * - ``u_sched``
     - 15,580
     - 15,576
     - PACE banks 8,448, PACE write buffers 2,112, PACE read registers
       1,056, grant queue 480, ``u_decide.s4_budget_q`` 417, PACE forward
       register ``fwd_data_q`` 264
   * - ``u_evt``
     - not listed
     - 6,326
     - event queue 4,160, output queue 1,388
   * - ``gen_path_tables``
     - 4,839
     - 4,941
     - PARAM_PATH 2,656, GRANTED 2,048
   * - ``u_db``
     - 3,073
     - 3,073
     - DOORBELL count and tag RAMs 1,664, command queue 384, history 171
   * - ``u_param_flow``
     - not listed
     - 2,449
     - PARAM_FLOW 2,304
   * - ``u_rto``
     - not listed
     - 2,391
     - check and arm stores 2 x 1,024
   * - ``u_doorbell_count``
     - not listed
     - 1,089
     - DOORBELL counts 1,024
   * - ``u_hmem`` and top level
     - not listed
     - 880
     - write skid buffer 578, ``now_q`` 32

The current total is 173,198 bits, of which 84,576 are rows of RAM wrappers.
The second ``u_ctx`` figure comes from a later run of the same command, after
the event lane stored the flow row by the build's path count. That run
totalled 127,029 bits, and the other units differed from the table by the
changes other work had made to them in between.

The ``u_wheel`` row predates the wheel's live-node RAMs, which replaced its
tickets and ticket masks, and has not been taken again.

We removed no register from the event lane's side band and write buffers or
from the PACE buffers. We read the forwarding of both lanes, and every field
of these registers has a reader.

* The side band images are positions 3 to 14 of the row forwarding. The read
  stage merge, the modify stages and the profile sample take a whole row from
  the youngest older op on the same row, wherever it is, so each of the 12
  images must hold the whole row. The rate-path fields (``gap``, ``rate``,
  ``cwnd``, ``inv_srtt``, ``window``) are published unchanged by ops that
  bypass the rate path, and the old ``gap`` and ``window`` are compared with
  the new ones at publish for every op. The verdict and kind are delay lines to
  publish.
* The flow and path write buffers hold whole rows because the banks have no
  write mask, and a read that hits the buffer returns the whole row.
* Every field of a PACE row is read by the decision stages: ``live``,
  ``flow``, ``gen``, ``profile``, ``class_id``, ``npaths``, the flow and path
  granted bytes, ``vtime``, ``last_start`` and ``last_budget``. ``start_ns`` is
  written to the GRANTED mirror with the granted bytes.

The census keeps only flops that have a reader, so a field that no stage
reads never appears in it. We found two reductions that need a change of
structure rather than the removal of a field.

* The flow row was laid out for eight paths in every build, so with one path
  749 of its 1,013 bits were carried through the banks, the write buffers and
  the side band. The event lane now stores the common fields and the fields of
  the build's paths only (292 bits with one path), and clears the fields of the
  other paths wherever a row enters a register, so synthesis drops their flops.
  The eight weights stay in the common part, because PARAM_FLOW publishes them
  as the command gave them.
* The PACE forward register ``fwd_data_q`` copies a buffer entry for one
  cycle. The bank that is read does not drain in that cycle, and a write to
  the same row in the same cycle is excluded, so the entry is unchanged in
  the next cycle and its index could be registered instead (264 bits at one
  path). This moves the 8:1 entry select into the cycle of the read data. It
  is not made.

The doorbell path was laid out at 32 flows with::

   make pnr SYN_BLOCK=atr_db SYN_FLIST=rtl/atr_common.f \
     SYN_FILES="rtl/pkg/atr_pkg.sv rtl/grant/atr_db.sv" \
     SYN_PARAMS="Flows=32 FlowSpaceLog2=12" SYN_CORES=2

It took about two hours on two cores, in two runs, on a machine that was
running simulations at the same time. The first run was cut off in global
routing, and the second resumed from there. The run used ``atr_db`` as it stands, with the
package of the time, whose counter vector was 32 bits wide instead of 64 (the
unit sets none of the upper 32 bits).

.. list-table::
   :header-rows: 1

   * - Block
     - Cells
     - Unrouted nets
     - DRC
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
   * - ``atr_db`` at 32 flows
     - 15,188
     - 0
     - 0
     - 960.1 ps
     - 47.5 ps
     - 1,529.4 ps
     - 21.5 ps

The event ring unit was laid out at 32 flow slots with::

   make pnr SYN_BLOCK=atr_evt SYN_FLIST=rtl/atr_common.f \
     SYN_FILES="rtl/pkg/atr_pkg.sv rtl/host/atr_host_pkg.sv rtl/host/atr_evt_intake.sv
     rtl/host/atr_evt.sv" SYN_PARAMS="Flows=32" SYN_CORES=2

Its 64-entry overflow queue is over the 4,096-bit limit even at this size, so
the layout holds four fakeregfile 64 x 64 macros. The run took 2 hours 28
minutes on two cores, 2 hours 3 minutes of it in routing, beside eight other
jobs, with a peak of 7.8 GB in detailed routing.

.. list-table::
   :header-rows: 1

   * - Block
     - Cells
     - Unrouted nets
     - DRC
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
   * - ``atr_evt`` at 32 flow slots
     - 24,724
     - 0
     - 0
     - 962.1 ps
     - 55.5 ps
     - 1,286.7 ps
     - 7.6 ps

Two units of the event lane were laid out whole, with no size parameter
(``atr_sanitize`` at its default of one path)::

   make pnr SYN_BLOCK=atr_rtt SYN_FLIST=rtl/atr_common.f \
     SYN_FILES="rtl/pkg/atr_pkg.sv rtl/event/atr_rtt.sv" SYN_PARAMS= SYN_CORES=2
   make pnr SYN_BLOCK=atr_sanitize SYN_FLIST=rtl/atr_common.f \
     SYN_FILES="rtl/pkg/atr_pkg.sv rtl/event/atr_ctx_pkg.sv rtl/event/atr_sanitize.sv" \
     SYN_PARAMS= SYN_CORES=2 CORE_UTILIZATION=20

At the default utilization of 40% the 1,461 pins of ``atr_sanitize`` did not
fit the die perimeter and pin placement stopped, so it was run again at 20%.
Each run took under 15 minutes on two cores.

.. list-table::
   :header-rows: 1

   * - Block
     - Cells
     - Unrouted nets
     - DRC
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
   * - ``atr_rtt``
     - 3,915
     - 0
     - 0
     - 54.4 ps
     - 87.8 ps
     - 865.1 ps
     - 53.4 ps
   * - ``atr_sanitize``, one path
     - 2,966
     - 0
     - 0
     - 181.1 ps
     - 88.5 ps
     - 930.5 ps
     - 53.8 ps

The timer unit was laid out at 32 flows and one path with::

   make pnr SYN_BLOCK=atr_rto SYN_FLIST=rtl/atr_common.f \
     SYN_FILES="rtl/pkg/atr_pkg.sv rtl/event/atr_ctx_pkg.sv rtl/event/atr_rto.sv" \
     SYN_PARAMS="Flows=32" SYN_CORES=2 CORE_UTILIZATION=11

Its 5,933 pins (the sixteen active profiles come in as ports) need a die
perimeter of 570 um, which a core utilization of 20% does not give, so the
run took 11%. The first detailed routing was killed by the system at 8.0 GB
when the machine ran short of memory, and the run was taken up again from the
global routing result. Detailed routing then reached no violation, and the
whole layout took 2 hours 19 minutes of stage time on two cores.

.. list-table::
   :header-rows: 1

   * - Block
     - Cells
     - Unrouted nets
     - DRC
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
   * - ``atr_rto`` at 32 flows, one path
     - 18,370
     - 0
     - 0
     - 379.8 ps
     - 24.4 ps
     - 1,336.5 ps
     - 16.2 ps

The rate path was taken to detailed routing with one path::

   make pnr SYN_BLOCK=atr_ccu SYN_FLIST=rtl/atr_common.f \
     SYN_FILES="rtl/pkg/atr_pkg.sv rtl/event/atr_ccu_match.sv rtl/event/atr_ccu_gap.sv
     rtl/event/atr_ccu_delay.sv rtl/event/atr_ccu.sv" SYN_PARAMS="Paths=1" \
     SYN_CORES=3 CORE_UTILIZATION=30

Synthesis gave 56,411 cells. Placement, clock tree and global routing
passed, but detailed routing was killed by the system at 15.4 GB, half way
through its first pass with 2,989 violations, while other jobs held memory.
Resumed from global routing on four cores, its first pass had reached 20%
with no violation at 12.1 GB when it was stopped to free memory for a CI
run. So the unit has no layout result yet, and a full route needs about
16 GB to itself.

The register unit ``atr_csr`` synthesized to 92,830 cells at 32 flows (16,021
flops, most of them the profiles and their shadow copies, which do not shrink
with the flow count). Its layout was stopped at global placement, because a
run of that size does not finish here within the time a run has.

The calendar wheel was taken to global routing at the layout sizes with::

   make pnr SYN_BLOCK=atr_wheel SYN_PARAMS="Flows=32 FineSlots=8 CoarseSlots=8" SYN_CORES=2

Synthesis gave 118,684 cells and 16,536 um^2 at a core utilization of 40%.
Placement and clock tree synthesis passed, with a worst setup slack of
+79.2 ps at the slow corner after clock tree synthesis. Global routing was
still in its pin access step after an hour and a half on two cores beside
other jobs, and the run was stopped there, so the wheel has no routed result. At this
size a detailed route would need more memory than the machine has beside
the CI run, going by the rate path (56,411 cells, about 16 GB).

A second run took the wheel at a quarter of those flows::

   make pnr SYN_BLOCK=atr_wheel SYN_PARAMS="Flows=8 FineSlots=8 CoarseSlots=8" SYN_CORES=2

Synthesis gave 41,550 cells and 5,757 um^2, most of them the ready lists and
coarse slots, which do not shrink with the flow count. Placement, clock tree
synthesis (+588.8 ps at the slow corner) and global routing (47 minutes,
+415.8 ps, 248,090 um of wire) passed. Detailed routing had reached 30% of
its first pass with 1,908 violations after 14 minutes at 9.0 GB on two cores,
when the run was stopped to leave memory for a CI run. So the wheel still has
no routed result at either size.

The path choice of the path unit was taken to detailed routing at 32 flows
and eight paths with::

   make pnr SYN_BLOCK=atr_path_choose SYN_FLIST=rtl/atr_default.f \
     SYN_PARAMS="Flows=32 Paths=8" SYN_CORES=1

Synthesis gave 24,627 cells and 3,383 um^2. Placement, clock tree synthesis
(+665.1 ps at the slow corner) and global routing (+576.6 ps, 143,454 um of
wire) passed. The first detailed-routing pass ended with 5,891 violations
after 77 minutes on one core at 7.4 GB, and the run was stopped early in the
second pass to leave the machine to a CI run. Where the violations
cluster was not looked at.

The host memory master ``atr_hmem`` was tried alone with::

   make pnr SYN_BLOCK=atr_hmem SYN_FLIST=rtl/atr_common.f \
     SYN_FILES="rtl/pkg/atr_pkg.sv rtl/host/atr_host_pkg.sv rtl/common/atr_fifo.sv
     rtl/common/atr_skid.sv rtl/common/atr_rr_arb.sv rtl/host/atr_hmem.sv" SYN_CORES=2

Its 1,820 pins do not fit the die perimeter at the default utilization of 40%,
and pin placement stops. With ``CORE_UTILIZATION=25`` the run reached clock
tree synthesis, where hold repair on the input flops of the skid buffers
stopped at the flow's buffer limit after 1,216 buffers, with a worst hold
slack of -43.4 ps. The unit is mostly wide ports straight into registers, so
its hold budget belongs to the top, and it was not laid out alone.

A first layout of the telemetry unit was stopped after about four hours at
half of detailed routing, with 5,040 violations left and 14.8 GB in use. Its
histograms were then 2 x 128 cells of 32 bits in flops, each behind one
128-to-1 multiplexer for the register read and another for the increment, and
we took that for the cause of the congestion. They are now four 128 x 32 RAMs
(two copies of each histogram, see the host notes) on fakeregfile 128 x 64
macros. The unit was synthesized with::

   make synth SYN_BLOCK=atr_tel SYN_FLIST=rtl/atr_common.f \
     SYN_FILES="rtl/pkg/atr_pkg.sv rtl/host/atr_host_pkg.sv rtl/host/atr_tel.sv" \
     SYN_CORES=2

and once more with ``SYN_PARAMS="Flows=32 Paths=1 FineSlots=8 CoarseSlots=8"``,
the sizes the layout takes. ``atr_tel`` has no parameters of its own and its
sizes come from the package, so both runs build the same unit. The flop
version is the unit as it was laid out the first time.

.. list-table::
   :header-rows: 1

   * - ``atr_tel``
     - Cells
     - Flops
     - Macros
     - Area
     - Setup WC
   * - histograms in flops
     - 61,786
     - 8,714
     - 0
     - 8,295 um^2
     - 1,125.1 ps
   * - histograms in RAM
     - 5,381
     - 925
     - 4
     - 1,853 um^2
     - 1,128.7 ps

The RAM version gave the same netlist with and without the layout sizes, and
the flop version was synthesized without them only. The area includes the four macros (1,100 um^2). The worst path
of the RAM version runs from ``reg_read_addr_i`` to ``reg_rdata_o``, through
the register decode only, under the 20% port budgets.

The RAM version was then laid out with::

   make pnr SYN_BLOCK=atr_tel SYN_FLIST=rtl/atr_common.f \
     SYN_FILES="rtl/pkg/atr_pkg.sv rtl/host/atr_host_pkg.sv rtl/host/atr_tel.sv" \
     SYN_CORES=2

It took 42 minutes on two cores beside other jobs, 31 minutes of it in
detailed routing, with a peak of 6.2 GB. Global routing had no overflow, and
detailed routing went from 1,212 violations after the first iteration to none
after the sixth.

.. list-table::
   :header-rows: 1

   * - Block
     - Cells
     - Unrouted nets
     - DRC
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
   * - ``atr_tel``
     - 7,591
     - 0
     - 0
     - 762.1 ps
     - 30.2 ps
     - 1,281.7 ps
     - 10.0 ps

RAM tiling
----------

With ``ATR_SRAM_MACROS`` defined, both RAM wrappers tile any array of more
than 4,096 bits over the platform macros and keep their ports and their
one-cycle read latency. The array is split into rows of one macro depth and
columns of macro width. The upper address bits select a row, and only that
row sees its enable. Write data is spread over the columns and padded with
zeros, so a row is always written whole. The row of a read is registered and
selects that row's outputs in the next cycle.

The macro is chosen at elaboration by a function of ``DEPTH`` and ``WIDTH``.
Every macro is costed as its LEF outline grown by the 2 um placement halo on
each side, plus 50 um^2, and the tiling with the lowest total cost wins. The
fixed part keeps a narrow array from being cut into many thin macros.

* ``atr_sram_sp`` uses the fakeram7 macros. A row may hold whole columns of
  one shape followed by columns of a narrower shape of the same depth, for
  example a 256 x 256 and a 256 x 32 macro for 259 bits. Arrays of at most
  4,096 bits stay in flops unless a macro fits them exactly.
* ``atr_sram_1r1w`` uses the fakeregfile macros (32 x 46, 64 x 64 and
  128 x 64), with both clocks on ``clk_i`` and ``wmask_in`` tied high. Arrays
  of at most 4,096 bits stay in flops unless ``FORCE_MACROS`` is set, as it
  is for the telemetry histograms. The Liberty views give no rule for a
  read of the word being written, and we take the macro to return the old
  word. ``WRITE_FIRST`` forwarding stays outside the macros.

The read data of a tiled wrapper is defined only in the cycle after a read,
because the macros do not hold their outputs. The flop version of
``atr_sram_1r1w`` holds its output, so a caller must not rely on that.

The choices for the shapes of the design are listed below.

.. list-table::
   :header-rows: 1

   * - Wrapper
     - Shape
     - Macro
     - Rows x columns
     - Macros
   * - ``atr_sram_sp``
     - 1024 x 453
     - fakeram7 256 x 256
     - 4 x 2
     - 8
   * - ``atr_sram_sp``
     - 1024 x 259, 1024 x 264
     - fakeram7 256 x 256 and 256 x 32
     - 4 x (1 + 1)
     - 8
   * - ``atr_sram_sp``
     - 16 x 453
     - fakeram7 64 x 256 and 64 x 25
     - 1 x (1 + 8)
     - 9
   * - ``atr_sram_1r1w``
     - 8192 x 60
     - fakeregfile 128 x 64
     - 64 x 1
     - 64
   * - ``atr_sram_1r1w``
     - 4096 x 80, 4096 x 72
     - fakeregfile 128 x 64
     - 32 x 2
     - 64
   * - ``atr_sram_1r1w``
     - 4096 x 64, 4096 x 32, 4096 x 13
     - fakeregfile 128 x 64
     - 32 x 1
     - 32
   * - ``atr_sram_1r1w``
     - 2048 x 13
     - fakeregfile 128 x 64
     - 16 x 1
     - 16
   * - ``atr_sram_1r1w``
     - 1024 x 60, 1024 x 13
     - fakeregfile 128 x 64
     - 8 x 1
     - 8
   * - ``atr_sram_1r1w``
     - 128 x 50
     - fakeregfile 128 x 64
     - 1 x 1
     - 1
   * - ``atr_sram_1r1w``, ``FORCE_MACROS``
     - 128 x 32
     - fakeregfile 128 x 64
     - 1 x 1
     - 1

The narrowest fakeregfile macro is 46 bits wide, so the 13-bit arrays use a
fifth of each macro. One path of the full design needs 880 fakeregfile
128 x 64 macros, 32 of them for the four fine tail RAMs of the wheel and 96
for its three live-node RAMs. The fakeregfile LEF and Liberty files must be listed in
``ADDITIONAL_LEFS`` and ``ADDITIONAL_LIBS`` next to the fakeram7 files.

The test ``common_sram_tiled`` builds both wrappers with ``ATR_SRAM_MACROS``
over behavioural models of the macros (``dv/unit/common/macros``), which make
their outputs unknown after every cycle without a read. Ten shapes, from
40 x 20 to 8192 x 62 and including depths and widths that are not multiples
of a macro, are filled and then driven for 20,000 cycles of random traffic.
Read data is compared with array models in the testbench, including reads of
the word being written in both ``WRITE_FIRST`` settings, and the number of
macros in each wrapper is compared with the table above.

``make synth`` of ``atr_sram_1r1w`` at 4096 x 80 passes the memory check when
the fakeregfile files are added to ``ADDITIONAL_LEFS`` and ``ADDITIONAL_LIBS``
on the command line. It places 64 fakeregfile 128 x 64 macros, with 5,279
cells and a worst setup slack of 1,683.4 ps, on the path from a macro output
through the row select to ``rdata_o``. ``atr_sram_sp`` at 1024 x 259 places
four 256 x 256 and four 256 x 32 macros, with 2,009 cells and 1,780.0 ps. No
layout with macros has been run.
