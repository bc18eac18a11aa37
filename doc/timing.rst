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

    make synth-unit UNIT=az_corr_slice PARAMS="SLICE_INDEX=7 CONTEXTS=13 NUM_BANDS=2"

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

You can reproduce these figures with the commands in the table. Every unit meets the core clock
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
     - ``make synth-unit UNIT=az_corr_slice PARAMS="SLICE_INDEX=7 CONTEXTS=13 NUM_BANDS=2"``
     - +22 ps
     - +60 ps
     - 69,795 (19,541)
   * - ``az_codeng``
     - ``make synth-unit UNIT=az_codeng``
     - -25 ps
     - +12 ps
     - 21,711 (3,515)
   * - ``az_weil``
     - ``make synth-unit UNIT=az_weil``
     - -1,037 ps
     - +90 ps
     - 28,196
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
     - -261 ps
     - +2 ps
     - 164,750 (33,769)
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
     - -86 ps
     - +41 ps
     - 70,678 (22,042)
   * - ``az_bsync``
     - ``make synth-unit UNIT=az_bsync``
     - -924 ps
     - +25 ps
     - 143,118 (35,411)

The ``az_acq`` row was measured while the product still had 13-bit parts. Its product stage alone
was measured again with the 18-bit parts (the ``az_acq_product`` row).

The dispatcher and the front end meet the clock in the netlist before repair, by 66 ps (``make
synth-unit UNIT=az_dispatch``) and 107 ps (``make synth-unit UNIT=az_fe``, 4,633 cells).

Synthesis spends spare time on area, so the slack of a unit that meets the clock ends close to zero.
The figures show that every path fits the period, not how much margin the logic leaves. In the slice
the closest paths are the 32-bit adds of the carrier phase and the carrier cycle count, and the 28-bit
accumulate. In the code engine they are the restart counters of the 32-step LFSR jump. In the
transform it is a twiddle multiply, in the loop engine the lock monitor's 24 by 24 square, and in the
bit synchronizer the empty flag of the input queue, the path-metric adds and a 29 by 7 multiply, each
in a stage of its own. The path-metric adds take the trellis state and the branch costs straight from
registers, because the state is read from the RAM and each alignment's costs are selected a stage
earlier. The bit synchronizer's 38-bit margin subtraction is split over two stages.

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
On the current RTL the feature-complete build gives 1,079,513 cells, 280,972 of them registers. The
run took 11 minutes of wall time on a loaded machine and peaked at 3.2 GB. Its netlist is 952 ps
short before repair, where one register of the secondary search drives the address of its 30
accumulator macros unbuffered. After the estimated repair (``build/synth/estimate.txt``) it is still
851 ps short, so the full build does not meet the core clock.

The worst path after the estimated repair runs from a branch-cost register of the bit
synchronizer's trellis (``u_bsync.u_trellis.d_stay_minus_cost_q[2]``) through the 36-bit
path-metric add into ``u_bsync.u_trellis.e_minus_minus_q[10][35]``. Both operands of the add come
from registers, yet synthesis built it as a ripple chain of 33 full adders. It reported the clock
out of reach and then let other paths miss by as much as the worst. The same add in ``az_bsync``
alone meets the clock after the estimated repair with 35 ps to spare (``make synth-unit
UNIT=az_bsync``).

The figure does not follow the depth of the logic on the named path. Before the two changes to the
trellis, the worst path ran from the row select of the trellis RAM through the same add and missed
by 735 ps. With the state read a stage earlier but the costs still selected in front of the add,
``make synth`` gave 1,079,270 cells, 948 ps short before repair and 652 ps after, on the same add.
Selecting the costs a stage earlier took the last gates off the add and gave the 851 ps above. The
full build's miss therefore comes from the way synthesis builds the whole design once it gives up on
the clock, not from one path of the RTL, and further pipeline registers on the named path are not
expected to close it.

An earlier RTL gave 1,131,255 cells and met the clock by 6 ps after the estimated repair. These are
estimates from synthesis only. Place and route, hold timing and the fast corner were not run on the
full build.
