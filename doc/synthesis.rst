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

A unit is built from the common list and its own sources, for example::

   make synth SYN_BLOCK=atr_ccu SYN_FLIST=rtl/atr_common.f \
     SYN_FILES="rtl/pkg/atr_pkg.sv rtl/event/atr_ccu_match.sv rtl/event/atr_ccu.sv"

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

``atr_sram_sp`` places a fakeram7 macro only when its depth and width match
one exactly. ``atr_sram_1r1w`` has no macro branch, and the fakeram7 macros
are all single-port. At the full sizes no RAM of the design matches a macro,
so ``make synth`` of the full top stops at the memory check until the wrappers
tile. The shapes at full size are listed below.

.. list-table::
   :header-rows: 1

   * - Wrapper
     - Shape
     - Count (one path)
   * - ``atr_sram_sp``
     - 1024 x 453, 1024 x 259, 1024 x 264
     - 4 each
   * - ``atr_sram_1r1w``
     - 8192 x 62
     - 6
   * - ``atr_sram_1r1w``
     - 4096 x 80, 4096 x 72, 4096 x 64
     - 1 each
   * - ``atr_sram_1r1w``
     - 4096 x 32, 4096 x 13
     - 2, 1
   * - ``atr_sram_1r1w``
     - 2048 x 13
     - 4
   * - ``atr_sram_1r1w``
     - 1024 x 62, 1024 x 13
     - 4, 2

The wrappers should tile as follows.

* A shape is split into ``ceil(DEPTH / D)`` rows and ``ceil(WIDTH / W)``
  columns of a macro of D words by W bits. The upper address bits select a
  row, and only that row gets its chip enable. Write data is split across the
  columns and padded with zeros. The row number is registered with the read,
  and it selects the row's read data in the next cycle, so the read latency
  stays at one cycle.
* The macros have no write mask, so every column of the row is written at
  once. The wrappers always write whole words, so this needs no
  read-modify-write.
* ``atr_sram_sp`` should use 256 x 256 macros, with a 256 x 32 macro for the
  bits past 256. Then 1024 x 453 takes 4 rows of two 256 x 256, and 1024 x 259
  and 1024 x 264 take 4 rows of one 256 x 256 and one 256 x 32.
* ``atr_sram_1r1w`` needs a macro with a separate read and write port. The
  fakeregfile 128 x 64 macro has one, so 8192 x 62 takes 64 rows and 4096 x 80
  takes 32 rows of two columns. A read and a write to one address in one
  cycle must keep returning the old data, with ``WRITE_FIRST`` forwarding
  outside the macro as today.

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
