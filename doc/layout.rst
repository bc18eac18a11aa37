Layout
######

The design is laid out unit by unit on ASAP7, because the full build synthesizes to 953,607
cells (``make synth``). ``make pnr`` takes one unit at a time from its RTL to a routed layout with
GDS, checks its timing at the slow and the fast corner, and proves the routed netlist equal to the
RTL. Every unit uses the same layout configuration (``syn/config.mk``) and the same constraints
(``syn/unit.sdc``). A unit can add settings of its own in ``pnr/<unit>.mk``, which the configuration
reads where it exists. Only ``az_loop`` has one (see Register files of the loop engine). The tools that run each step and their versions are listed in
``tools/README.rst``. The target runs outside CI.

Running a layout
================

You name the unit and, where it has them, the parameters that it has inside the full design::

    make pnr UNIT=az_codeng

The target prints a line as each step starts:

1. It copies ``rtl/`` into the unit's folder, so that synthesis and the equivalence check read the
   same text even if ``rtl/`` changes during the run.
2. Synthesis maps the unit at the slow corner (SS, RVT cells) against ``syn/unit.sdc``, with the
   script of ``make synth-unit``. RAM and register-file macros enter as black boxes with their
   Liberty timing. Synthesis also writes its inner stages, which guide the proof and leave the
   netlist unchanged.
3. OpenROAD-flow-scripts places, routes and fills the netlist and writes GDS, with the router as
   its OpenROAD executable. It repairs timing at both corners, slow (WC: SS, 0.63 V, 100 C) and
   fast (BC: FF, 0.77 V, 25 C).
4. ``pnr/report.tcl`` loads the routed layout with its extracted parasitics and propagated clocks
   at both corners and writes ``pnr_summary.txt``.
5. The equivalence checker proves the routed netlist equal to the copied RTL.

The target then prints the summary and the wall time. It fails unless every check below passes.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Variable
     - Meaning
   * - ``UNIT``
     - The unit. A file list in ``rtl/`` must name ``rtl/<unit>.sv``.
   * - ``PARAMS``
     - Parameters of the unit, as for ``make synth-unit``.
   * - ``PNR_OUT``
     - The folder that holds one folder for each unit, ``build/pnr`` by default.
   * - ``PNR_CORES``
     - Threads of the layout steps, 3 by default.
   * - ``PNR_BOXES``
     - Modules inside the unit that are kept out of its layout as black boxes (see Large units).
       Empty by default.

Checks
======

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Figure
     - Passes when
   * - nets routed
     - Every net that joins two or more pins has a wire.
   * - router DRC violations
     - The detailed router's last report (``5_route_drc.rpt``) lists none.
   * - worst setup and hold slack, slow and fast corner
     - None is negative. Paths are timed on parasitics extracted from the routed wires, with
       propagated clocks, and include recovery and removal of the asynchronous resets.
   * - bounded crossings, slow and fast corner
     - In a unit with both clocks, the worst path from each clock into the other is timed and
       its slack is not negative. No crossing endpoint has a slack of one core period or more,
       which would show a bound looser than the core period.
   * - constraint gaps
     - The timer finds no unclocked register, no port without a minimum or maximum delay, no
       unconstrained endpoint and no combinational loop.
   * - equivalence
     - The routed netlist is proved equal to the RTL. An undecided proof, a time-out (3,600 s) or
       a refused input fails.
   * - standard cells, macros, cell area, die
     - Reported only. Fillers and tap cells are not counted.

The constraints put a clock of 1,880 ps on the unit's core clock port and, where the unit has one
(``az_fe``), a clock of 13 core periods on its front-end clock port, with the crossing exceptions of
``syn/constraints.sdc``. Setup is checked with 40 ps of clock uncertainty and hold with 10 ps,
because once the clock tree is built and propagated a hold check needs only a margin for skew and
variation, not the jitter. Every other input has a maximum delay of 30% and a minimum delay of 5% of
the period, and every output a maximum of 30% and a minimum of -5%, so that 5% is left to the logic
around the unit for hold.

The proof lets registers be merged, copied or moved, and takes the RTL to power up in whatever
state serves. Macros are compared at their pins. Where the RTL leaves a value open (the default of
a ``unique case``, for example), the netlist may take any value there, and the summary line of the
proof says so. In a unit with two clocks the proof does not look for glitches on clocks and resets,
and clock-domain crossings are not part of the claim.

Results
=======

The folder of each unit holds these results, below ``build/pnr/<unit>/``:

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - File
     - Contents
   * - ``flow/reports/asap7/azurite/base/pnr_summary.txt``
     - every figure of the checks, and the misses
   * - ``flow/reports/asap7/azurite/base/pnr_worst_<setup|hold>_<WC|BC>.txt``
     - the worst path of each check at each corner
   * - ``flow/reports/asap7/azurite/base/pnr_crossing_<fe_clk|core_clk>_<WC|BC>.txt``
     - the worst crossing path from each clock at each corner, in a unit with both clocks
   * - ``flow/reports/asap7/azurite/base/pnr_check_setup.txt``
     - the constraint gaps, by pin
   * - ``flow/results/asap7/azurite/base/6_final.v``, ``6_final.def``, ``6_final.gds``
     - the routed netlist, the layout and its GDS
   * - ``equivalence/run.log``
     - the proof

You can reproduce each row with the command in it. The rows of the transforms and the four parts
of ``az_acq`` ran with ``PNR_CORES=4`` added, the rows whose command names ``PNR_CORES=2`` on 2
cores, and the others on the default 3. Every unit but ``az_acq`` was laid
out whole, with the parameters that it has inside the full design. One correlator slice stands for
all eight, and ``az_acq`` is laid out as its parts and its top level (see Large units). Every net of
every unit is routed, with no router DRC violation. Slacks are the worst over all paths of the
corner, including the reset's recovery and removal checks. The wall time is that of the whole
target on a machine shared with other jobs, so it can differ several times over between runs of the
same size.

Every row is from the current RTL, ``syn/unit.sdc`` and ``syn/config.mk``, which keeps a halo
of 4 um round each macro, and the row of ``az_loop`` also from ``pnr/az_loop.mk``. The crossing
exceptions of ``syn/unit.sdc`` apply only to a unit with a front-end clock, so of these rows only
that of ``az_fe`` depends on them. At 2 um the macro placer set two of the four register files of
the loop engine's dump queue 2.3 um apart with their pin edges facing, and the router ended the
former RTL of ``az_loop`` with 367 violations, all at those pins. At 4 um that RTL routed with none.

.. list-table::
   :header-rows: 1
   :widths: 34 11 13 11 11 10 10

   * - Command
     - Cells, synthesized
     - Cells, routed (macros)
     - Setup, slow and fast (ps)
     - Hold, slow and fast (ps)
     - Proof
     - Wall time
   * - ``make pnr UNIT=az_codeng PNR_CORES=2``
     - 21,876
     - 25,586 (5)
     - +96.5, +683.3
     - +56.3, +17.2
     - proved, 23 s
     - 271 s
   * - ``make pnr UNIT=az_fe PNR_CORES=2``
     - 5,716
     - 6,985 (0)
     - +362.6, +675.5
     - +32.2, +14.3
     - proved, 12 s
     - 126 s
   * - ``make pnr UNIT=az_time PNR_CORES=2``
     - 3,554
     - 4,760 (0)
     - +95.0, +880.6
     - +27.7, +15.0
     - proved, 1 s
     - 45 s
   * - ``make pnr UNIT=az_dma``
     - 45,344
     - 66,994 (0)
     - +278.3, +533.6
     - +48.3, +19.6
     - proved, 14 s
     - 102 s
   * - ``make pnr UNIT=az_regs PARAMS="HAS_WEIL=1 HAS_LOOP=1" PNR_CORES=2``
     - 26,226
     - 35,514 (7)
     - +280.7, +552.3
     - +69.6, +18.6
     - proved, 15 s
     - 134 s
   * - ``make pnr UNIT=az_dispatch PARAMS="HAS_WEIL=1 HAS_LOOP=1 HAS_ACQ=1 HAS_BSYNC=1" PNR_CORES=2``
     - 22,635
     - 28,886 (3)
     - +207.7, +579.7
     - +39.3, +20.2
     - proved, 8 s
     - 106 s
   * - ``make pnr UNIT=az_acqfft PARAMS="INVERSE=0"``
     - 62,778
     - 69,784 (29)
     - +153.9, +795.6
     - +46.8, +15.6
     - proved, 207 s
     - 1,116 s
   * - ``make pnr UNIT=az_acqfft PARAMS="INVERSE=1"``
     - 65,741
     - 71,706 (29)
     - +167.7, +793.6
     - +60.1, +10.3
     - proved, 95 s
     - 606 s
   * - ``make pnr UNIT=az_acq_feed``
     - 5,552
     - 10,292 (16)
     - +76.5, +510.4
     - +33.7, +19.2
     - proved, 2 s
     - 80 s
   * - ``make pnr UNIT=az_acq_accum``
     - 5,421
     - 7,149 (12)
     - +169.2, +504.9
     - +47.0, +13.6
     - proved, 15 s
     - 163 s
   * - ``make pnr UNIT=az_acq_product``
     - 4,154
     - 5,438 (8)
     - +187.0, +475.0
     - +48.1, +19.3
     - proved, 14 s
     - 120 s
   * - ``make pnr UNIT=az_acq_peak``
     - 13,886
     - 15,732 (0)
     - +438.2, +976.8
     - +36.1, +22.0
     - proved, 8 s
     - 170 s
   * - ``make pnr UNIT=az_acq PNR_BOXES="az_acq_feed az_acqfft az_acq_product az_acq_accum
       az_acq_peak" PNR_CORES=2``
     - 14,301
     - 19,832 (0)
     - +428.8, +649.2
     - +36.3, +22.2
     - proved, 9 s
     - 90 s
   * - ``make pnr UNIT=az_bsync``
     - 145,724
     - 175,167 (126)
     - +162.5, +761.5
     - +38.9, +17.0
     - proved, 82 s
     - 550 s
   * - ``make pnr UNIT=az_weil``
     - 27,260
     - 34,665 (64)
     - +401.9, +851.1
     - +60.7, +21.5
     - proved, 89 s
     - 659 s
   * - ``make pnr UNIT=az_corr_slice PARAMS="SLICE_INDEX=7 CONTEXTS=13 NUM_BANDS=3"
       PNR_CORES=2``
     - 71,475
     - 83,631 (9)
     - +200.6, +749.9
     - +44.4, +9.9
     - proved, 31 s
     - 180 s
   * - ``make pnr UNIT=az_loop``
     - 69,655
     - 95,268 (25)
     - +106.3, +428.7
     - +32.7, +6.3
     - proved, 26 s
     - 162 s

Every routed netlist was proved equal to its RTL. The RTL of ``az_dma``, ``az_regs``,
``az_dispatch``, ``az_bsync``, ``az_weil``, ``az_corr_slice``, ``az_loop`` and ``az_acq`` leaves
values open, so those proofs let the netlist take any value there. The proof of ``az_fe`` has two
clocks and leaves out the guard against glitches.

``az_fe`` is timed in both of its clocks. Its front-end side (``fe_clk_i``) is clocked at 13 core
periods. Every crossing of the sample FIFO is bounded by one core period (1,880 ps) in both
directions, with clock latency left out and no hold check, as in ``syn/constraints.sdc``. The bound
covers the Gray pointers, the hold and echo flags of the FIFO's reset handshake, and the word. The
read pointer can change in every core cycle while the sequencer flushes, so the skew between its
bits must stay below one core period, and the write pointer and the flags take the same bound. The
bound also makes a word settle before the write pointer that covers it has passed the two
synchronizer stages. The front-end reset port (``fe_rst_ni``) reaches only the front end's reset
synchronizer. Only the path from the port is cut, and the paths between the synchronizer's stages
stay timed. The core reset (``core_rst_ni``) arrives synchronized and is timed as a core-clock
input. Each side of the FIFO sees the other side's reset only through the handshake flags. The timer
finds no constraint gap.

.. list-table::
   :header-rows: 1
   :widths: 34 40 13 13

   * - Crossing (``make pnr UNIT=az_fe PNR_CORES=2``)
     - Worst path
     - Slack, slow (ps)
     - Slack, fast (ps)
   * - Into the core clock
     - the FIFO word into band 2's DC removal accumulator (``dc_acc_q``)
     - +566.8
     - +1,241.5
   * - Into the front-end clock
     - the read side's hold flag (``rd_held_q``) into its synchronizer
     - +1,726.3
     - +1,810.7

The 16 macros of the snapshot RAM give ``az_acq_feed`` a die of 373
um and a clock tree of about 300 ps at the slow corner and 180 ps at the fast corner, while the
minimum input delay (94 ps) is taken from the clock at the port. The repair therefore buffers the
input paths for hold at the fast corner, and those buffers also lie on the paths at the slow corner.
When the input ``capture_abort_i`` reached the enables of the capture counter directly, that path
missed setup at the slow corner by 62.4 ps. The feed now registers the abort at its port and stops
the capture a cycle later, which is safe because the front end sends no sample after its abort. The
worst setup path at the slow corner now runs between registers, from the Doppler bin
(``bin_hz_q``) through a carry chain into ``multiply_bits_q``, with 76.5 ps to spare.

Register files of the loop engine
=================================

``az_loop`` takes the placement of its dump queue's four register files from
``pnr/az_loop_macros.tcl``, which ``pnr/az_loop.mk`` names as the flow's ``MACRO_PLACEMENT_TCL``.
The script places them in one row below the top edge of the core, turned R0 so that their pins face
left, at x = 97.191, 114.615, 131.991 and 149.415 um and y = 187.92 um. The macro placer then sets
the other 21 macros round them and gives all 25 their halos.

Each of these register files (``fakeregfile_128x64``) has its pins on M4 along its left edge, 24 nm
squares every 0.144 um, and its own M4 supply strips begin 48 nm inside that edge, level with some
of the pins. Where the pins are reached depends on where the M5 tracks (0.012 um plus multiples of
0.048 um) cross the edge. With a track through the middle of the pins, the router took the pins of
the edge up on that one track and left hundreds of violations there. With the nearest track 34 nm
or 36 nm inside the edge, it ran a few pin wires into the supply strips. Each left edge therefore
lies 0.021 um short of a track, so the track crosses the pins off their middle. If you move one of
these register files, keep that offset.

The macro placer alone had left 3 violations at two pins of the third register file, where its
nearest track lay 34 nm inside the edge. The runs in the table led to the placement file. The first
four were run without it, and all but the last two on the RTL before the loop filter resolved its
state update in parts. The last was run on the RTL before the lock monitor resolved its wide-band
sums in parts.

.. list-table::
   :header-rows: 1
   :widths: 40 14 16 16 14

   * - Layout
     - Router DRC violations
     - Setup, slow and fast (ps)
     - Hold, slow and fast (ps)
     - Proof
   * - Macro placer, default router seed, ``OR_SEED=3`` or ``OR_SEED=4``
     - 3, with a short to VDD
     - not extracted
     - not extracted
     - not run
   * - Macro placer, ``OR_SEED=2`` (93,542 cells)
     - 3
     - +114.3, +456.7
     - +37.5, +14.9
     - proved
   * - Macro placer, ``MACRO_PLACE_HALO="5 5"``
     - 314
     - not recorded
     - not recorded
     - not recorded
   * - Macro placer, ``CORE_UTILIZATION=35``
     - 639
     - not recorded
     - not recorded
     - not recorded
   * - Placement file with the row at x = 97.2, 114.6, 132.0 and 149.4 um (93,335 cells), where
       a track crosses the middle of the pins of the first and third register file and lies 36 nm
       inside the edge of the second and fourth
     - 696 (377, 0, 313 and 6)
     - not extracted
     - not extracted
     - not run
   * - Placement file as it stands (the row of the table above)
     - 0
     - +106.3, +428.7
     - +32.7, +6.3
     - proved
   * - Placement file as it stands, ``OR_SEED=3`` (93,952 cells)
     - 0
     - +157.4, +453.7
     - +41.6, +14.3
     - proved

A run whose route leaves a short gives no slacks, because the extraction of the final report
refuses the layout, and the target stops before the proof.

Hold at the fast corner
=======================

Hold is checked with 10 ps of clock uncertainty and repaired to a slack of 20 ps
(``HOLD_SLACK_MARGIN``), because the hold slack moves by several picoseconds between the
global-route estimate and the extracted layout. At the fast corner a register's clock-to-output
delay is about 40 ps, so register-to-register paths with little logic between them still start
short of that aim, and the repair adds buffers to each. In ``az_dma`` (``make pnr UNIT=az_dma``)
9,272 endpoints start short, and the repairs after the clock tree add 14,111 hold buffers, most of
the growth from 45,344 to 66,994 cells. Under the former constraints, with 40 ps of uncertainty on hold as well as
setup, and the former RTL, the unit grew from 42,326 to 85,186 cells with 36,735 hold buffers. The
flow's own hold repair stops at 20% more instances (10,881 buffers in ``az_dma``), so
``pnr/hold.tcl`` repeats the repair with a larger budget after the clock tree, and the flow repairs
again after global routing. The extracted slack at the fast corner still ends below 20 ps in most
units, down to 6.3 ps in the loop engine, but none is negative.

Large units
===========

Every unit past 40,000 cells but ``az_acq`` was laid out whole, because the flow took each of
them in 1,116 s at most (the forward ``az_acqfft``). A slice can also go at a reduced size. With 5 contexts it
synthesized to 37,948 cells and passed under the former constraints and an earlier RTL (``make pnr
UNIT=az_corr_slice PARAMS="SLICE_INDEX=7 CONTEXTS=5 NUM_BANDS=2"``, setup +170.7 ps and +768.7 ps,
hold +37.2 ps and +12.0 ps).

``az_acq`` is laid out as its parts and its own top level. With both transforms inside it
synthesizes to 163,725 cells (``make synth-unit UNIT=az_acq``), and it was not laid out whole,
because the flow places only the platform's RAM macros and cannot take a laid-out transform as a
macro. These parts have rows in the table:

- both transforms (``az_acqfft`` with ``INVERSE=0`` and ``INVERSE=1``),
- the sample feed with the snapshot RAM (``az_acq_feed``),
- the product with the code-spectrum cache (``az_acq_product``),
- the accumulators with their RAMs (``az_acq_accum``),
- the peak search (``az_acq_peak``).

The top level (the job queue, the frame FIFOs between the parts, the spectrum-cache tags, the
saturation count and the job control) is laid out with the six parts kept out as black boxes
(``PNR_BOXES``). Synthesis leaves each part an instance with no body. ``pnr/boxes.py`` then takes
the instances out of the netlist and gives each of their pins a port of the layout, through a buffer
for each bit, so that ``syn/unit.sdc`` times the pins as it times every port of a unit. The clock
pins stay on the clock, and the 215 nets that join two parts and nothing else (the sample stream
between the transforms, the product and the accumulators, and the cell values into the peak search)
leave the layout. For the proof the script puts the parts back on those ports, and the equivalence
checker compares them at their pins with the RTL of ``az_acq``, in which the same modules are black
boxes. The RTL has no switch or wrapper for this.

The split leaves two things unchecked. Each part was laid out with 30% of the period left to the
logic outside it, and the top level is laid out with the same 30% left to the parts, so a path
that goes from logic in one to logic in the other is not timed whole. The nets between two parts
are not laid out anywhere, and their length depends on where the parts are placed in a full
layout.

``az_corr`` with its 8 slices and ``az_top`` were not laid out. They are made of the units above.
