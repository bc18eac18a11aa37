Code coverage
#############

Line and branch coverage of the RTL, and the hit count of every ``AZ_COVER`` cover point, are
measured in Verilator, because the simulator counts no coverage. Every unit row that ``make test``
runs in Verilator counts coverage as it tests, so one simulation serves both, and the coverage
stage of ``make ci`` only merges and reports the data that those runs left. The full top level's
Verilator model is built without coverage (see Full top level). The target is 90% of the lines and
of the branches in ``rtl/``, every exclusion with a reason, and every cover point hit.

What runs where
===============

Every unit row runs twice, once in the simulator from X and once in Verilator from its random
initial state, where it counts coverage. The top-level rows run once, in the simulator or in
Verilator.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Rows
     - Simulator
     - Verilator
   * - every other unit row (``wrap_*``, ``fe_*``, ``host*``, ``codeng_stages``, ``corr_full``,
       ``corr_refill_max``, ``corr_fullscale``, ``corr_meas_loss``, ``acqfft_*``, ``bsync_*``,
       ``saturate``, ``time_*``, ``acq_directed_budget``, ``loop_directed``)
     - the whole row from X
     - the whole row as ``<row>:rand``, from random values (seed 1)
   * - ``acq_directed``, ``acq_model``, ``loop_model``, ``corr_2x2``, ``weil``, ``codeng``,
       ``dma``, ``fe_capture``
     - the shortest job by ``dv/test_times.txt`` and every catching test of a planted fault
     - the whole row as ``<row>:rand``, from random values (seed 1)
   * - ``full``
     - every module from X
     - ``test_top_smoke``, ``test_top_host`` and ``test_top_reset`` as ``full:rand``, from random
       values (seed 1), on the model of ``full_verilator``, without coverage
   * - ``nb1``, ``nb2``, ``noweil``, ``noloop``, ``noweil_codes``, ``noloop_firmware``
     - the whole row from X
     -
   * - ``full_verilator``
     -
     - the whole row, from random values (seed 1), without coverage
   * - ``host_verilator``
     -
     - the whole row, from random values (seed 1)
   * - ``fe_phase0_verilator``, ``wrap_async_fifo_verilator``
     -
     - the whole row, in place of the ``:rand`` copies of ``fe_phase0`` and ``wrap_async_fifo``,
       which would be the same runs

The rows in Verilator are ``VERILATOR_ROWS`` in the Makefile, and the eight rows that the
simulator runs in part are ``PARTIAL_ROWS``. The simulator takes two to 3.5 times as long as
Verilator on those rows, and CI's processor budget cannot hold both whole runs of them. Their part
in the simulator still starts each of them from X, and the planted faults of ``make mutants`` take
the clean runs of their catching tests from the simulator's run. The test runner builds the
``:rand`` rows (``random_rows`` in ``dv/run_tests.py``). Set ``RANDOM_START_SEED`` to another seed,
or to nothing to leave them out, which also runs the partial rows whole in the simulator.

Running it
==========

``make test`` writes each Verilator job's data to ``coverage.dat`` in the job's folder below
``build/test/``. ``make coverage-report``, the coverage stage of ``make ci``, merges the data of
every Verilator job named in ``build/test/results.json`` and prints the report. ``make coverage``
runs only the Verilator rows of ``make test``, into ``build/coverage/``, and then reports them. The
report fails when:

- total line or branch coverage is under 90%,
- a cover point is never hit or is in no model that ran,
- a test failed under Verilator, other than one listed in ``dv/known_issues.txt``,
- a Verilator row left no result, or a job of a row whose model counts coverage left no data (a
  failed build among them),
- the run named only some rows or tests,
- an exclusion matches nothing or has no reason, or an input cannot be read.

You can set these variables on the command line:

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Variable
     - Default
     - Meaning
   * - ``COVERAGE_RESULTS``
     - ``build/test/results.json``
     - results of the run whose data ``make coverage-report`` merges
   * - ``COVERAGE_JOBS``
     - 3
     - jobs that ``make coverage`` runs at once
   * - ``COVERAGE_TIMEOUT``
     - 3600
     - seconds allowed to one job of ``make coverage``
   * - ``VERILATOR_COVERAGE``
     - 1
     - 0 builds the Verilator models without coverage
   * - ``VERILATOR_INITIAL_STATE``
     - ``random``
     - start state of the rows in ``VERILATOR_ROWS``: ``random`` starts every variable from a
       random value, ``zero`` from zero (the ``:rand`` rows always start from random values)
   * - ``VERILATOR_MAKE_JOBS``
     - 2
     - compiler jobs for one model

The hook ``dv/verilator.py`` builds each model the way cocotb's Verilator flow does, with
cocotb's main loop and VPI library, and adds ``--timing``, ``--assert``, ``--coverage-line`` and
``--coverage-user``, the last two for every top level but ``az_tb`` (``UNCOVERED_TOPS``).
Testbench files are compiled without coverage. Only the top level's own
signals are open to the tests, which lets Verilator inline the design. A signal inside the design
that a test reads is opened by name (``PUBLIC``), and one that a test forces is marked forceable
(``FORCEABLE``), because Verilator refuses a force on any other signal and cocotb does not report
it. The RAM wrapper tests walk generate loops by index, which Verilator exports only with every
signal open, so their two top levels are built with ``--public-flat-rw``.

A model is kept in ``models/`` beside the rows' folders under a hash of its sources, parameters
and options, so that rows with the same design share it and a second run builds only what
changed. A row whose model is being built by another row waits for that build. Verilator's
run-time objects are compiled once for each set of model settings and copied into every later
model, which saves about 45 CPU seconds a model.

A model is compiled at ``-O1`` in split C++ files, unless the timing table gives every row that runs
it less than 60 CPU seconds in all (``LIGHT_RUN_SECONDS``). Such a model is compiled at ``-O0`` as
one C++ file, with the run-time objects still at ``-O1``. The test runner adds up the table's
entries of all the rows of one design in one hook, so that they still share one model. A design
that one of its rows has no entry for is compiled at ``-O1``, so the first run of a new row builds
the slower way until ``make test-times`` records it.

.. list-table:: Files in ``build/coverage/``
   :header-rows: 1
   :widths: 30 70

   * - File
     - Contents
   * - ``tests.log``
     - output of the test runner, from ``make coverage`` only
   * - ``data.txt``
     - the data file of every Verilator job that was merged
   * - ``merged.dat``
     - every job's data, merged by ``verilator_coverage``
   * - ``line.info``, ``branch.info``
     - lcov files of the line points and of the branch points
   * - ``report.txt``
     - coverage per file, per unit and in total, and the hit count of every cover point
   * - ``uncovered.txt``
     - every line and branch that no test reached

What is counted
===============

A line is covered when a test runs it. Lines come from the lcov records of Verilator's line and
branch points, so a line inside an ``if`` arm counts once. Continuous assignments without a
condition carry no point, so ``az_top.sv`` and the packages without functions do not appear.

A branch is one arm of a decision. Verilator 5.052 records the two arms of a plain ``if`` and of
``?:`` as branch points, including the implicit ``else``, but it records the arms of an
``if``-``else if`` chain and every ``case`` item as line points. The report counts all of them as
branches. It reads them from ``merged.dat``, because Verilator's lcov output carries branch records
only where two points share a line.

The points of every instance and every parameter set of a module are merged by source location,
so an arm counts as covered when any instance takes it. Code in a generate branch that no run
elaborates has no points, and it counts neither way.

Verilator 5.052 counts no hit on an arm of a function whose body is a ``return`` statement, in an
``if`` as in a ``case``, although it counts the function's other lines on every call. Such an arm
stays uncovered even where a test depends on its value.

Cover points are the ``AZ_COVER`` properties in ``rtl/``, matched by file and label. The report
lists each one with its hit count.

Exclusions
==========

Exclusions are listed in ``dv/code_coverage/exclusions.txt``, one a line, as a file, what to
exclude and the reason. What to exclude is a line or a range of lines (``N`` or ``N-M``), a regular
expression that selects lines (``/pattern/``), or a function from its header to its
``endfunction`` (``function:NAME``). Exclude only code that cannot run by design, and prefer
``function:NAME`` or a pattern to line numbers, which move when the file changes.

The file excludes 11 constant functions, which hold 83 lines and 54 branches in the current
models (``context_entries`` holds no point in them). Each one is called
only from parameters, localparams or generate conditions, so it runs during elaboration and never
during simulation. They choose the RAM macros in ``az_ram_pkg.sv``, size the context arrays in
``az_corr_pkg.sv``, set the stage depths, offsets and twiddle branches of ``az_acqfft.sv``, and
shape the ring queues of ``az_dma.sv``.

Results
=======

These figures come from the coverage stage of one run of ``.ci/run`` on a clean clone with an empty
``HOME`` and 8 jobs, which passed every test (727 passed, 1 skipped), with the full top level built
without coverage.
Each unit is the file list in ``rtl/`` that names its files.

.. list-table:: Coverage per unit
   :header-rows: 1
   :widths: 40 30 30

   * - Unit
     - Lines
     - Branches
   * - ``az_acq``
     - 830 of 859 (96.6%)
     - 293 of 323 (90.7%)
   * - ``az_acqfft``
     - 1,223 of 1,223 (100%)
     - 1,154 of 1,154 (100%)
   * - ``az_bsync``
     - 665 of 670 (99.3%)
     - 287 of 292 (98.3%)
   * - ``az_codeng``
     - 350 of 351 (99.7%)
     - 132 of 133 (99.2%)
   * - ``az_corr``
     - 799 of 799 (100%)
     - 330 of 333 (99.1%)
   * - ``az_dispatch``
     - 621 of 621 (100%)
     - 298 of 302 (98.7%)
   * - ``az_dma``
     - 344 of 349 (98.6%)
     - 103 of 109 (94.5%)
   * - ``az_fe`` (with az_time)
     - 450 of 459 (98.0%)
     - 150 of 158 (94.9%)
   * - ``az_loop``
     - 773 of 776 (99.6%)
     - 275 of 280 (98.2%)
   * - ``az_macros_sim`` (RAM models)
     - 43 of 43 (100%)
     - 32 of 32 (100%)
   * - ``az_regs``
     - 309 of 317 (97.5%)
     - 150 of 159 (94.3%)
   * - ``az_weil``
     - 368 of 370 (99.5%)
     - 155 of 157 (98.7%)
   * - ``az_wrappers``
     - 154 of 154 (100%)
     - 72 of 72 (100%)
   * - Total
     - 6,929 of 6,991 (99.1%)
     - 3,431 of 3,504 (97.9%)

The transform's twiddle table (``az_acqfft_twiddle.sv``, generated) holds 1,028 of the lines and
1,026 of the branches, all covered. Without it the totals are 5,901 of 5,963 lines (99.0%) and
2,405 of 2,478 branches (97.1%).

Against the earlier CI run, in which the full top level's rows counted coverage, 4 lines and 7
branches are no longer covered, in ``az_bsync``, ``az_codeng``, ``az_fe`` (with az_time),
``az_acq`` and ``az_loop``. No cover point depends on those rows.

The package functions ``carrier_cos`` and ``carrier_sin`` of ``az_pkg.sv``, ``lowest_slot`` of
``az_bsync_pkg.sv`` and ``context_entries`` of ``az_corr_pkg.sv`` carry no points in these models
(19 lines and 10 branches), so they count neither way. An earlier run with every signal open
(``--public-flat-rw``) counted them, and its merge of every row hit 9 of those lines and both
branches of ``lowest_slot``. The exclusion of ``context_entries`` is therefore reported as not
applied, because no model that ran holds a point in its file.

The RTL carries 119 cover points, and every one was hit. The test plan names seven of them:

.. list-table::
   :header-rows: 1
   :widths: 45 35 20

   * - Case
     - Cover point
     - Hits
   * - A sample discontinuity
     - ``discontinuity_seen`` in ``az_fe.sv``
     - 10
   * - A full asynchronous FIFO
     - ``write_side_full`` in ``az_async_fifo.sv``
     - 37,789
   * - A push into a full command FIFO
     - ``push_refused_seen`` in ``az_regs.sv``
     - 4
   * - A clearing read meeting an increment
     - ``clear_meets_increment`` in ``az_regs.sv``
     - 2
   * - A W1C write meeting a new set
     - ``w1c_meets_set`` in ``az_regs.sv``
     - 2
   * - An epoch token
     - ``epoch_marked`` in ``az_time.sv``
     - 45
   * - A PPS edge
     - ``pps_edge`` in ``az_time.sv``
     - 132

Four cover points are reached by one test each, written for the purpose:

.. list-table::
   :header-rows: 1
   :widths: 24 32 32 12

   * - Cover point
     - Case
     - Test
     - Hits
   * - ``update_meets_apply`` in ``az_corr_control.sv``
     - an update written to a context in the cycle in which a boundary applies its pending set
     - ``test_update_meets_apply`` in ``corr_2x2``
     - 4
   * - ``internal_event_lost`` in ``az_dma.sv``
     - one of the block's own events raised while its one-deep slot is still full
     - ``test_own_events_lost_at_full_events_ring`` in ``dma``
     - 6
   * - ``slot_lost`` in ``az_dma_event_slots.sv``
     - the same case, seen in the slots
     - ``test_own_events_lost_at_full_events_ring`` in ``dma``
     - 6
   * - ``five_reads`` in ``az_weil_window.sv``
     - a Weil window that reads five code RAM words
     - ``test_windows_of_five_words`` in ``weil``
     - 33

The correlator test issues its update at a fixed cycle of the slot and checks, by watching the
slice's control logic, that the update met the apply. It fails otherwise, because the outcome would
then belong to another case. A Weil window reads five words only when one term runs into the
Legendre wrap from the word before the table's last word and the other term crosses a word
boundary. The first needs a prime that leaves at most 30 chips in the last word (67, 131 and 4,099
leave 3). Prime 10,223 leaves 47, so its windows read at most four words.

The accumulator in ``az_acq_accum.sv`` has no cover point for a later segment of a coherent group
whose exponent x is above the group's exponent E, because no job can reach it. Every segment enters
the forward transform with e = 14, every replica with e = 13 and every product with e = 7, and a
transform leaves each frame with the exponent that it was given (Azurite-GNSS interface
specification, sections Replica and spectrum, Conjugate multiply, and Exponent and output words).
Every segment therefore has x = 14 + 13 + 7 - 26 = 8, and t = max(E, x) always equals E.

The 62 uncovered lines and 71 uncovered branches are listed in ``build/coverage/uncovered.txt``.
The breakdown below was made on an earlier run, which counted 68 lines and 75 branches there and
included the full top level's rows. Of those, 50 lines and 45 branches lie in functions. All but one are arms whose body is a
``return``, which Verilator does not count (see What is counted), and the last is an arm of a
``?:`` inside a ``return``. They are ``quarter_sine`` in ``az_acq_feed.sv``, ``record_bytes_log2`` in ``az_dma.sv``, the
saturating functions of ``az_fe.sv``, ``az_acq_accum.sv``, ``az_acq_product.sv`` and
``az_loop_monitor.sv``, and small helpers in ``az_acq.sv``, ``az_regs.sv``, ``az_bsync.sv`` and
``az_cordic.sv``. The other 18 lines and 30 branches are:

- counters and sums held at their limit, which no test reaches (the saturation count of
  ``az_acq.sv``, the sample count of ``az_corr_control.sv``, the loss counts of
  ``az_corr_slice.sv`` and ``az_regs_chan.sv``, the interrupt timer of ``az_dma_ring.sv``, the
  lost-event sum of ``az_dma_event_merge.sv``, and the carry into the high half of the sample
  counter in ``az_time.sv``);
- the ``default`` arms of complete state machines in ``az_acq.sv``, ``az_weil.sv`` and
  ``az_weil_builder.sv``;
- an abort of the secondary-code search in its pass and drain states, in ``az_bsync_search.sv``;
- the rate, spacing and dump-length fields of an update that meets a pending one, in
  ``az_corr_control.sv``;
- in ``az_dispatch.sv``, the stop of a channel that has a loop and no bit sync, the stop of one
  that has bit sync and no loop, and a Weil or memory read command that waits for its unit;
- in ``az_acq.sv``, a search that caches the spectrum of a memory or Weil code;
- in ``az_corr_slice.sv``, a dump that closes after its context was restarted with a new
  generation;
- in ``az_bsync.sv`` and ``az_bsync_search.sv``, a bit-sync command with a minimum of zero sums, a
  dump that arrives before the boundary that the search waits for, a broken dump sequence and an
  event held by its receiver;
- single arms of ``az_acq_accum.sv`` (an alignment past its limit), ``az_acq_peak.sv``,
  ``az_loop_filter.sv`` (the frequency error of a pilot channel) and ``az_loop_monitor.sv``.

Four unit tests reach some of these cases. They are not in the totals above, because they were run
under coverage with their own rows only, by ``make coverage COVERAGE_ROWS="corr_2x2 acq_model
acq_directed" COVERAGE_JOBS=1`` and ``make coverage COVERAGE_ROWS="bsync_directed bsync_model"
COVERAGE_JOBS=1``. Each case was uncovered in the same rows without its test.

.. list-table::
   :header-rows: 1
   :widths: 30 16 54

   * - Test
     - Row
     - Case
   * - ``test_restart_after_boundary``
     - ``corr_2x2``
     - a dump that closes after its context was restarted with a new generation, reached by a stop
       in the slot after a boundary with the next start queued right behind it
   * - ``test_updates_meet_at_boundary``
     - ``corr_2x2``
     - the rate, spacing and dump-length fields of an update that meets a pending one
   * - ``test_code_ram_write_invalidates_spectrum``
     - ``acq_model``
     - a search that caches the spectrum of a memory code, reached by a code RAM write three cycles
       after the job is accepted, one cycle before its first code request
   * - ``secondary_search_rules``
     - ``bsync_directed``
     - an abort of the secondary-code search in its pass state, and two arms of its dump checks

The correlator test reaches its case in 5 of its 20 restarts, and it is the stop's cycle within the
slot that decides which. Neither that test nor the acquisition test checks inside the design that
its case occurred. The acquisition test relies on the four cycles from a job's acceptance to its
first code request, so a change of that latency can move its write out of the case. The search's
abort in its drain state is still not reached.

Random start
============

Every testbench holds each reset deasserted at time zero, asserts it before the first clock edge and
then releases it. The cocotb testbenches assert it 1 ns after time zero, before they start the clock
(the capture bench 1 ps after it, before its own clock's first edge), and the SystemVerilog
testbenches a quarter of a core period after it. A design that starts from random values therefore
sees a real reset edge, and its reset synchronizers are cleared before the first clock edge. The
wrapper and front-end benches also write their clocks low and their resets high before the model's
first evaluation, and the wrapper benches start their clocks 1 ns after the resets assert, for the
reasons given below.

Every ``:rand`` copy runs in Verilator, where every variable of the testbench and the design starts
from a random value (``+verilator+rand+reset+2``, seed 1). ``full:rand`` runs on the model that
Verilator builds for ``full_verilator``, so it needs no build of its own. Verilator's random start
replaced the simulator's two-state start, first for the unit rows, because it found the former reset
wiring of the sample FIFO (below), which the simulator's did not, and then for ``full:rand``, where
it takes about a third of the simulator's processor time. The full top level's model no longer
counts coverage (Full top level).

In the run of the Results section, the 41 ``:rand`` unit rows passed 284 tests in 2,259 CPU
seconds of their jobs, and ``full:rand`` passed 16 tests in 108 CPU seconds. The machine was
shared with other work at a load of 7 to 16 on 8 cores.

Earlier runs, some of them with every unit row from a random start, gave these results:

.. list-table:: Earlier runs from a random start
   :header-rows: 1
   :widths: 34 18 48

   * - Rows
     - Start
     - Result
   * - the 41 unit rows
     - simulator, seed 1
     - 234 passed, 10 failed
   * - ``test_top_smoke`` of ``full``, ``nb1``, ``noweil`` and ``noloop``, ``test_top_host`` and
       ``test_top_reset`` of ``full``
     - simulator, seed 1
     - 18 passed
   * - ``dma``, ``corr_2x2`` and ``weil`` with the new tests, and nine wrapper and front-end
       rows, with ``make test TESTS="..."``, before the reset changes
     - simulator, seed 1
     - 61 passed, and the same 61 from X
   * - ``wrap_skid``
     - Verilator, seed 1
     - 1 passed, with no assertion report
   * - the 13 front-end and FIFO rows below, before the reset changes
     - Verilator, seeds 1 to 5
     - 23 tests a seed, with 4, 12, 2, 10 and 11 failures on seeds 1 to 5, each an assertion
       report at a first edge
   * - the same rows on the current RTL and testbenches
     - Verilator, seeds 1 to 5
     - 23 passed on every seed, with no assertion report
   * - the same rows, each with its own ``:rand`` copy
     - simulator, seeds 1 to 5
     - 15 passed on every seed (``fe_capture`` by its shortest test), and the 9 tests of
       ``fe_capture`` passed on every seed when run together
   * - the same rows, ``test_top_smoke`` of the four builds and ``test_top_reset``, with
       ``make test TESTS="..."``, from X and in the ``:rand`` rows that it adds
     - simulator, seed 1
     - 42 passed
   * - ``dma``, ``corr_2x2``, ``weil``
     - Verilator, seed 1
     - 52 passed, with no assertion report
   * - ``test_top_smoke``, ``test_top_host`` and ``test_top_reset`` of ``full``
     - Verilator, seed 1
     - 15 passed, with no assertion report (178 at the first edge before)

Nine tests of ``acq_model`` failed with the same record values when they were run from X, so
their failures do not depend on the start state. ``peak_window_at_511`` of ``acq_directed``
failed in the run of its whole module and passed when it was run alone, from X and from a random
start.

The Verilator rows ran with ``make coverage`` of that time, limited to those rows, on one job,
with the initial state random by default. The front-end and FIFO rows (``fe_phase0``, ``fe_phase_mid``,
``fe_phase_end``, ``fe_jitter``, ``fe_agc``, ``fe_capture``, ``time_epoch``, ``wrap_async_fifo``,
``wrap_fifo_depth5``, ``wrap_fifo_depth4``, ``wrap_fifo_ram_flops`` and ``wrap_fifo_ram_macro``,
with the wrapper row since removed) ran the way that target runs them, with
``VERILATOR_COVERAGE=1 python3 dv/run_tests.py --hook dv/verilator.py --seed N``, where the seed
also seeds Verilator's random start. Their coverage data was not merged or reported.

Those runs found three causes of assertion reports at the first edges, one in the RTL and two in
the testbenches:

- A reset formed by logic from the outputs of reset synchronizers gives no edge when those outputs
  start low, so the flops behind it keep their random values until their first clock edge, where
  assertions sample them. The sample FIFO once reset the synchronizers of each side from the AND of
  two synchronized resets, and its assertions reported at the first core edge on seed 1 (``fe_*``
  rows) and at the first front-end edge on seeds 2, 4 and 5 (``fe_capture``, ``fe_agc``). Each
  side of the FIFO now takes its own domain's synchronized reset with no logic in between, and
  sees the other domain's reset only through synchronizers clocked by its own clock. Silicon resets
  either form, because a flop's asynchronous reset acts on its level, but an ``always_ff`` block
  reacts only to the edge. The simulator's random start gave no report with the former wiring on
  seed 1. ``make test`` runs every one of these rows in Verilator on seed 1.
- A bench that started its clock in the same instant as it asserted the reset gave the design a
  rising edge there, at which the state from before the reset was sampled. The address checks of
  the register file in ``az_fifo_ram``, which has no reset, reported at that edge on seeds 2 and 3.
  The wrapper benches now start their clocks 1 ns after the resets assert.
- Verilator keeps a copy of each port in every module, each with its own random start value, and a
  value written the usual way lands only after the model's first evaluation, so a copy of a clock
  that started low saw a rising edge at time zero (``wrap_async_fifo`` on seeds 4 and 5,
  ``fe_agc`` on seed 2). The benches now write their clocks low and their resets high as immediate
  values, before that evaluation.

Not run from a random start in ``make test``: ``test_top_refill`` of ``full`` and the rows of the
reduced builds (``nb1``, ``nb2``, ``noweil``, ``noloop``, ``noweil_codes`` and
``noloop_firmware``), and every row on a seed other than 1.

Full top level
==============

The full top level's Verilator model (``full_verilator`` and ``full:rand``) is built without
coverage, and its jobs leave no data. The test runner records, in ``results.json``, which rows
count coverage (the hook's ``counts_coverage``), and the report expects data only from those. It
names the other Verilator rows in its first lines, and their test results still count.

In the run of the Results section, the full top level's model took 343 CPU seconds to build,
``full_verilator`` took 1,333 CPU seconds and ``full:rand`` 108. Without their data the merge
reached the figures above, 4 lines and 7 branches below the earlier CI run that counted them, with
every cover point hit. Built by hand on a loaded machine, the model took 489 CPU seconds to
verilate and compile with coverage and 303 without, the run-time objects apart, and
``test_top_loop`` took 56.6 CPU seconds on the model with coverage and 42.2 without.

Model builds
============

The lightly run models of ``LIGHT_RUN_SECONDS`` are the wrapper rows, the front-end and time-base
rows, ``saturate``, ``acqfft_*``, ``corr_full``, ``corr_refill_max``, ``corr_meas_loss`` and the
``tb_host`` rows. Built by hand on a loaded machine, with the run-time objects apart:

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Model
     - ``-O1``, split files
     - ``-O0``, one file
   * - ``az_dma``
     - 37.4 CPU seconds
     - 9.7 CPU seconds
   * - ``tb_host``
     - 22.4 CPU seconds
     - 8.1 CPU seconds
   * - ``az_corr_tb``, 2 slices by 2 contexts
     - 53.6 CPU seconds
     - 16.4 CPU seconds
   * - ``az_corr_tb``, 8 slices by 13 contexts
     - 285.5 CPU seconds
     - 108.4 CPU seconds

At ``-O0`` the tests ran slower: 18% on a ``az_dma`` test, 40% on a ``az_corr_tb`` test, and
``bsync_model:rand`` with ``bsync_directed:rand`` took 97 CPU seconds against 35 at ``-O1``, so a
row whose tests do more than wait on the testbench keeps ``-O1``. ``-O1`` in one file was no
cheaper for the larger units (61.0 CPU seconds for the 2-by-2 correlator), and an earlier
``make coverage`` run that compiled every unit model as one file was stopped once the builds of
``az_acq`` and ``az_acq_directed_tb`` had each run past 14 CPU minutes in one compiler process.

The timing table records each job as it ran, so a row timed on an ``-O0`` model can cross
``LIGHT_RUN_SECONDS`` and be compiled at ``-O1`` in the next run that records times, and the
reverse. The bit-sync rows do so, because they took 97 CPU seconds at ``-O0``.

What was run
============

.. list-table::
   :header-rows: 1
   :widths: 40 35 25

   * - Run
     - Result
     - Wall and CPU time
   * - ``.ci/run`` on a clean clone with an empty ``HOME``, 8 jobs, test stage
     - 855 passed, 0 failed, 1 skipped, in 326 jobs, the 9 proofs passed
     - 635 s, 4,426 CPU seconds
   * - the coverage stage of that run, the figures above
     - passed: 99.1% of lines, 97.9% of branches, all 119 cover points hit
     - 2 s, 2 CPU seconds
   * - the whole of that run
     - passed, of 34 planted faults 30 killed, 2 waived and 2 accepted as equivalent
     - 12 minutes 15 seconds, 4,828 CPU seconds
   * - ``.ci/run`` on a clean clone, 8 jobs, on the two-band release 1.0
     - 843 passed, 0 failed, 1 skipped, coverage 99.1% of lines and 97.9% of branches, all 114
       cover points hit
     - 16 minutes 58 seconds, 5,158 CPU seconds
   * - ``.ci/run`` on a clean clone, 8 jobs, on fewer tests and another machine of the same kind
     - 727 passed, 0 failed, 1 skipped, coverage 99.1% of lines and 97.9% of branches
     - 17 minutes 26 seconds, 7,617 CPU seconds
   * - ``make ci JOBS=3`` from an empty ``build/``, on fewer tests, on a shared machine
     - 684 passed, 0 failed, 1 skipped, coverage 99.1% of lines and 98.0% of branches
     - 50 minutes, 8,449 CPU seconds
   * - ``.ci/run`` on a clean clone, 8 jobs, before the current scheme
     - 684 passed, 0 failed, 1 skipped, coverage 99.2% of lines and 98.2% of branches with the
       full top level's rows
     - 26 minutes, 11,213 CPU seconds, of which the test stage took 10,255
   * - models of single units built by hand in the hook's way, on a loaded machine
     - the figures of Full top level and Model builds below
     - not a make target

Not run: ``make coverage`` of every Verilator row, ``AcqTime41Bins`` (the skipped
test), which ``make acq-time`` runs, the 500 bit-sync trials of ``make bsync-trials`` (the
32-trial subset in ``bsync_model`` ran), and the ``model`` row in Verilator, which has no RTL. Only
seed 1 was run.
