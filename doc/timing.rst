Timing
######

The core clock runs at 531.96 MHz, a period of 1,880 ps. The units are pipelined so that every
32-bit NCO add, 28-bit accumulate and multiply has a stage of its own, and every command, loop rate
and secondary phase that enters a correlator slice is registered before it is decoded. Each unit is
checked on its own by synthesis at the ASAP7 slow corner (SS, RVT cells).

Unit synthesis
==============

``make synth-unit`` synthesizes one unit at the core clock. You name the unit and give it the
parameters that it has inside the full design, for example::

    make synth-unit UNIT=az_corr_slice PARAMS="SLICE_INDEX=7 CONTEXTS=13 NUM_BANDS=3"

The unit's constraints are in ``syn/unit.sdc``. They put one clock of 1,880 ps with 40 ps of
setup uncertainty on the unit's clock port (and a front-end clock of 13 periods on a unit that has
one) and leave 30% of the period to the logic around the unit at
every input and output. RAM and register-file macros enter as black boxes with their Liberty
timing. The reports go to ``build/synth/<unit>/``:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - File
     - Contents
   * - ``worst_slack.txt``
     - worst setup slack and total negative slack of the synthesized netlist
   * - ``endpoints.txt``
     - the 20 worst endpoints with their start points
   * - ``worst_path.txt``
     - the worst path, cell by cell
   * - ``estimate.txt``
     - the worst paths again, with wires, clock tree and port buffers estimated

Results
=======

You can reproduce these figures with the commands in the table. Every row was measured on the
current RTL, with each unit's own constraints (``syn/unit.sdc``). Every unit meets the core clock
after the estimated repair. Where the netlist is short before repair, the failing paths are high
fanouts that the repair buffers: address decode of flop-based RAMs, write data fanning out to many
macros, and counters that synthesis merged across pipeline stages.

.. list-table::
   :header-rows: 1
   :widths: 18 42 12 12 16

   * - Unit
     - Command
     - Worst slack, netlist
     - Worst slack, layout estimate
     - Cells (registers)
   * - ``az_corr_slice``, one slice of 13 contexts
     - ``make synth-unit UNIT=az_corr_slice PARAMS="SLICE_INDEX=7 CONTEXTS=13 NUM_BANDS=3"``
     - -22 ps
     - +17 ps
     - 71,475 (19,944)
   * - ``az_codeng``
     - ``make synth-unit UNIT=az_codeng``
     - -7 ps
     - +11 ps
     - 21,876 (3,515)
   * - ``az_weil``
     - ``make synth-unit UNIT=az_weil``
     - -1,110 ps
     - +4 ps
     - 27,260 (4,673)
   * - ``az_acqfft``, forward
     - ``make synth-unit UNIT=az_acqfft PARAMS="INVERSE=0"``
     - -130 ps
     - +37 ps
     - 62,778 (11,477)
   * - ``az_acqfft``, inverse
     - ``make synth-unit UNIT=az_acqfft PARAMS="INVERSE=1"``
     - -219 ps
     - +26 ps
     - 65,741 (11,498)
   * - ``az_acq`` with both transforms
     - ``make synth-unit UNIT=az_acq``
     - -198 ps
     - +23 ps
     - 163,725 (33,754)
   * - ``az_acq_product``
     - ``make synth-unit UNIT=az_acq_product``
     - -80 ps
     - +9.5 ps
     - 4,154 (774)
   * - ``az_acq_peak``
     - ``make synth-unit UNIT=az_acq_peak``
     - +34.6 ps
     - +15 ps
     - 13,886 (3,458)
   * - ``az_loop``
     - ``make synth-unit UNIT=az_loop``
     - -57 ps
     - +62 ps
     - 69,655 (22,265)
   * - ``az_bsync``
     - ``make synth-unit UNIT=az_bsync``
     - -931 ps
     - +51 ps
     - 145,724 (35,975)

The ``az_acq`` row is from the current RTL, with the product's 18-bit parts. Its worst path before
repair is a twiddle multiply in stage 12 of the inverse transform.

The front end with its three bands meets the clock in the netlist before repair by 5 ps and by
30 ps after the estimated repair (``make synth-unit UNIT=az_fe``, 5,716 cells, 1,417 registers).
Its worst path runs from the sample FIFO's read pointer through the FIFO word into band 1's DC
removal accumulator. The dispatcher, with the parameters of the full build, misses it before repair by 111 ps
and meets it by 37 ps after the estimated repair (``make synth-unit UNIT=az_dispatch
PARAMS="HAS_WEIL=1 HAS_LOOP=1 HAS_ACQ=1 HAS_BSYNC=1"``, 22,635 cells). Its worst path before
repair is the 64-bit increment of the sample count from the input port. Its layout meets the clock
with 207.7 ps to spare (``make pnr UNIT=az_dispatch PARAMS="HAS_WEIL=1 HAS_LOOP=1 HAS_ACQ=1
HAS_BSYNC=1" PNR_CORES=2``).

Synthesis spends spare time on area, so the slack of a unit that meets the clock ends close to zero.
The figures show that every path fits the period, not how much margin the logic leaves. In the slice
the closest paths are the 32-bit adds of the carrier phase and the carrier cycle count, and the 28-bit
accumulate. In the code engine they are the restart counters of the 32-step LFSR jump. In the
transform it is a twiddle multiply. In the loop engine they are the dump length, which subtracts
the control record's previous count as it leaves the register file, the CORDIC's 34-bit
add-subtracts and the final add of the monitor's code-limit product. In the bit synchronizer they
are the empty flag of the input queue, the path-metric adds and a 29 by 7 multiply, each in a stage
of its own. The path-metric adds take the trellis state and the branch costs straight from
registers, because the state is read from the RAM and each alignment's costs are selected a stage
earlier. The bit synchronizer's 38-bit margin subtraction is split over two stages. The loop
filter reduces its new states and carrier sum to carry-save form in one stage and resolves them in
16-bit parts over the next three, with the carry between parts registered, so none of its 48-bit
adds has to settle in one cycle. The lock monitor does the same with its 39-bit power sum and
40-bit difference sum in 20-bit parts over two stages.

The macros of the acquisition units and the bit synchronizer are large. The transform scales each
frame inside the pipeline, so its delay lines hold 20-bit parts, 327,640 bits in each direction and
655,280 bits for both. With their padding the macros of one direction hold 433,408 bits, and the lines
of 64 points or fewer are registers. The bit synchronizer's macros hold 230 kbit with their padding:
the trellis (129 kbit), the secondary search with its code copy (69 kbit) and the 32 waiting sums of
each slot (32 kbit).

These figures come from synthesis alone. The layouts, with hold timing and the fast corner, are in
``doc/layout.rst``.

Full design
===========

``make synth`` synthesizes the full build flat at the slow corner against ``syn/constraints.sdc``.
At the given clock, synthesis judged the full build out of reach and relaxed its aim for every path
of the clock, so the full build is synthesized with a free period aimed at the core period, with
area traded against time. A period shorter than 1,880 ps earns nothing, and the slacks below are
timed at 1,880 ps. ``tools/README.rst`` gives the settings. The figures come from one run on the
current RTL, with three bands, on an 8-core machine shared with other jobs, with two synthesis
threads.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Figure (``make synth``)
     - Value
   * - Cells (registers)
     - 953,607 (283,317)
   * - Period reached by the layout estimate
     - 1,880 ps
   * - Worst setup slack, netlist before repair
     - -1,048 ps, total negative slack -3,227,294 ps
   * - Worst setup slack, layout estimate after repair
     - +13.7 ps
   * - Wall time
     - 4 minutes 44 seconds, 430 processor-seconds
   * - Peak memory
     - 3.5 GB

The full build therefore meets the core clock in the layout estimate of synthesis. Its worst path
after the estimated repair is a butterfly difference in stage 13 of the inverse transform, from the
frame's shift (``u_acq.u_inverse.gen_stage[13].u_stage.shift_q[0]``) through the rounding add, a
ripple chain of 17 full adders, and the saturation into the stage's delay line
(``u_delay.gen_ram.pair_write_q[78]``), with 13.7 ps to spare. The estimate names only the latest
path of each kind, so it gives no figure for the loop engine. In the netlist of 964,617 cells,
before the sample FIFO took its reset through a handshake, the worst path was a path-metric add of
the bit synchronizer's trellis (``u_bsync.u_trellis.d_stay_minus_cost_q[2]`` into
``e_minus_minus_q[0][35]``) with 79.3 ps to spare, and the closest path of the loop engine was the
34-bit add-subtract of the CORDIC's second stage (``gen_loop.u_loop.u_cordic.y_q[1]`` into
``x_q[2]``), built mostly as a ripple chain of 21 full adders, with 86.7 ps to spare. Because
synthesis spends spare time on area, these figures show that the paths fit the period, not how much
margin the logic leaves.

The three-band RTL before the lock monitor resolved its wide-band sums in parts, which differs only
in the monitor, reached a period of 1,905 ps, so it missed the core clock by 25 ps after the
estimated repair. Its worst path was the 40-bit add of the monitor's power difference sum
(``gen_loop.u_loop.u_monitor.control_q[6]`` into ``control_q[7]``), which synthesis built as a
ripple chain of 27 full adders. The monitor now reduces its power and difference sums to carry-save
form in the stage after the squares and resolves them in 20-bit parts over that stage and the next.

The RTL before the loop filter resolved its state update in parts, which differs only in the
filter, gave 958,096 cells and reached a period of 2,089 ps, so it missed the core clock by 209 ps
after the estimated repair (1,042 ps short before repair, at the bit synchronizer's fold flag). Its
worst path after the estimated repair was the 48-bit add of the filter's third-order step
(``gen_loop.u_loop.u_filter.term_q`` into ``a_step_q``), which synthesis built as a ripple chain of
27 full adders that took 1,998 ps, although the loop engine synthesized alone met the clock. The RTL
before the front end's capture-rule changes missed by 243 ps at the same add (959,012 cells), and
the RTL before the dump-loss count, which differs from that only in the correlator slices, the
register file and the ring writer, gave 957,880 cells and met the clock by +71 ps after the
estimated repair. How synthesis builds a wide add in the full build therefore turns on small changes
elsewhere, so the filter's adds now resolve 16 bits a stage.

Before repair the netlist is 1,048 ps short, where the bit synchronizer's fold flag
(``u_bsync.u_search.fold_q``) drives 38 loads through one small inverter, and all 20 endpoints of
``build/synth/endpoints.txt`` start at that flag. An earlier RTL was also 807 ps short where the
read pointer of the code RAM's write queue (``gen_weil.u_weil.u_writes.read_pointer_q``) selects
the write data of the 64 macros of a bank without buffers. Synthesis leaves such trees to the
repair, and the estimate counts them as built. The RTL before the late-start and reset-edge fixes
gave 961,793 cells, 990 ps short before repair at the bit synchronizer's secondary search and
+16 ps after it, and the RTL before the dispatcher's last
change gave 960,222 cells, 763 ps short before repair at the code RAM's write data and +31 ps after
it. An RTL before the last review fixes gave 960,136 cells, 1,004 ps short before repair at the bit
synchronizer's secondary search and +40 ps after it.

At the given clock, an RTL that differed only in the reset wiring of the sample FIFO gave 1,079,513
cells, 280,972 of them registers, and missed the core clock by 952 ps before repair and 851 ps after
the estimated repair, with the bit synchronizer's path-metric add built as a ripple chain of 33 full
adders. An earlier RTL gave 1,131,255 cells and met the clock by 6 ps after the estimated repair.
These are estimates from synthesis only. Place and route, hold timing and the fast corner were not
run on the full build.
