Code coverage
#############

Line and branch coverage of the RTL, and the hit count of every ``AZ_COVER`` cover point, are
measured in Verilator, because the simulator counts no coverage. The rows of ``dv/tests.txt`` run
there with the same cocotb testbench, tests and seed as in ``make test``. The target is 90% of the
lines and of the branches in ``rtl/``, every exclusion with a reason, and every cover point hit.

Running it
==========

``make coverage`` runs every row that has an RTL top level (all rows but ``model``, which runs
pytest only), writes each test module's data to ``build/coverage/<row>/<module>/coverage.dat``,
merges the data and prints the report. It fails when a test fails under Verilator, when total
line or branch coverage is under 90%, when a cover point is never hit or is in no model that ran,
when an exclusion matches nothing or has no reason, and when an input cannot be read. You can set
these variables on the command line:

.. list-table::
   :header-rows: 1
   :widths: 30 15 55

   * - Variable
     - Default
     - Meaning
   * - ``COVERAGE_ROWS``
     - every RTL row
     - rows of ``dv/tests.txt`` to run and to merge
   * - ``COVERAGE_JOBS``
     - 3
     - test modules that run at once
   * - ``COVERAGE_TIMEOUT``
     - 2400
     - seconds allowed to one test module
   * - ``COVERAGE_LOG``
     - ``build/coverage/tests.log``
     - file that keeps the output of the test runner
   * - ``VERILATOR_INITIAL_STATE``
     - ``random``
     - ``random`` starts every variable from a random value (seed 1), ``zero`` from zero
   * - ``VERILATOR_MAKE_JOBS``
     - 2
     - compiler jobs for one model

``make coverage`` removes the data of the rows that it runs and keeps that of every other row, so
you can run the rows in parts, each with its own ``COVERAGE_LOG``. ``make coverage-report`` then
merges and reports the data that the rows last wrote, without running them. Name the runner log of
every part in ``COVERAGE_LOGS``.

The hook ``dv/verilator.py`` builds each model the way cocotb's Verilator flow does,
with cocotb's main loop and VPI library, and adds ``--timing`` and ``--assert``. ``make coverage``
sets ``VERILATOR_COVERAGE=1``, which adds ``--coverage-line``, ``--coverage-user`` and
``--public-flat-rw``, so that unit tests can reach the signals inside their design. Testbench
files are compiled without coverage. A signal that a unit test forces is marked forceable in the
model, because Verilator refuses a force on any other signal and cocotb does not report it. A
model is kept in ``build/coverage/models/`` under a hash of its sources, parameters and options, so
that rows with the same design share it and a second run builds only what changed. A row whose
model is being built by another row waits for that build. The 51 rows need 41 models.
The full top level takes about 9 minutes to build on two cores at ``-O1``, a small unit about a
minute.

.. list-table:: Files in ``build/coverage/``
   :header-rows: 1
   :widths: 30 70

   * - File
     - Contents
   * - ``tests.log``
     - output of the test runner
   * - ``merged.dat``
     - every test module's data, merged by ``verilator_coverage``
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

The file excludes 11 constant functions, which hold 85 lines and 54 branches. Each one is called
only from parameters, localparams or generate conditions, so it runs during elaboration and never
during simulation. They choose the RAM macros in ``az_ram_pkg.sv``, size the context arrays in
``az_corr_pkg.sv``, set the stage depths, offsets and twiddle branches of ``az_acqfft.sv``, and
shape the ring queues of ``az_dma.sv``.

Results
=======

These figures come from ``make coverage COVERAGE_JOBS=2``, which ran every row in one part from
Verilator's random initial state (seed 1) and passed. Each unit is the file list in ``rtl/`` that
names its files, and ``az_pkg`` is the shared package.

.. list-table:: Coverage per unit
   :header-rows: 1
   :widths: 40 30 30

   * - Unit
     - Lines
     - Branches
   * - ``az_acq``
     - 828 of 858 (96.5%)
     - 293 of 323 (90.7%)
   * - ``az_acqfft``
     - 1,223 of 1,223 (100%)
     - 1,154 of 1,154 (100%)
   * - ``az_bsync``
     - 632 of 639 (98.9%)
     - 269 of 276 (97.5%)
   * - ``az_codeng``
     - 350 of 350 (100%)
     - 133 of 133 (100%)
   * - ``az_corr``
     - 790 of 796 (99.2%)
     - 329 of 336 (97.9%)
   * - ``az_dispatch``
     - 597 of 597 (100%)
     - 287 of 291 (98.6%)
   * - ``az_dma``
     - 342 of 347 (98.6%)
     - 99 of 105 (94.3%)
   * - ``az_fe`` (with az_time)
     - 428 of 435 (98.4%)
     - 138 of 143 (96.5%)
   * - ``az_loop``
     - 773 of 776 (99.6%)
     - 275 of 280 (98.2%)
   * - ``az_macros_sim`` (RAM models)
     - 43 of 43 (100%)
     - 32 of 32 (100%)
   * - ``az_pkg``
     - 4 of 12 (33.3%)
     - 0 of 8 (0%)
   * - ``az_regs``
     - 306 of 314 (97.5%)
     - 148 of 157 (94.3%)
   * - ``az_weil``
     - 362 of 364 (99.5%)
     - 154 of 156 (98.7%)
   * - ``az_wrappers``
     - 152 of 152 (100%)
     - 75 of 75 (100%)
   * - Total
     - 6,830 of 6,906 (98.9%)
     - 3,386 of 3,469 (97.6%)

The transform's twiddle table (``az_acqfft_twiddle.sv``, generated) holds 1,028 of the lines and
1,026 of the branches, all covered. Without it the totals are 5,802 of 5,878 lines (98.7%) and
2,360 of 2,443 branches (96.6%).

The RTL carries 100 cover points, and every one was hit. The test plan names seven of them:

.. list-table::
   :header-rows: 1
   :widths: 45 35 20

   * - Case
     - Cover point
     - Hits
   * - A sample discontinuity
     - ``discontinuity_seen`` in ``az_fe.sv``
     - 20
   * - A full asynchronous FIFO
     - ``write_side_full`` in ``az_async_fifo.sv``
     - 75,551
   * - A push into a full command FIFO
     - ``push_refused_seen`` in ``az_regs.sv``
     - 7
   * - A clearing read meeting an increment
     - ``clear_meets_increment`` in ``az_regs.sv``
     - 2
   * - A W1C write meeting a new set
     - ``w1c_meets_set`` in ``az_regs.sv``
     - 2
   * - An epoch token
     - ``epoch_marked`` in ``az_time.sv``
     - 131
   * - A PPS edge
     - ``pps_edge`` in ``az_time.sv``
     - 40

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

The 76 uncovered lines and 83 uncovered branches are listed in ``build/coverage/uncovered.txt``.
Of these, 58 lines and 53 branches lie in functions. All but one are arms whose body is a
``return``, which Verilator does not count (see What is counted), and the last is an arm of a
``?:`` inside a ``return``. They are the carrier tables ``carrier_cos`` and ``carrier_sin`` in
``az_pkg.sv``, ``quarter_sine`` in ``az_acq_feed.sv``, ``record_bytes_log2`` in ``az_dma.sv``, the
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

Differences from the simulator
==============================

Every testbench holds each reset deasserted at time zero, asserts it before the first clock edge and
then releases it. The cocotb testbenches assert it 1 ns after time zero, before they start the clock
(the capture bench 1 ps after it, before its own clock's first edge), and the SystemVerilog
testbenches a quarter of a core period after it. A design that starts from random values therefore
sees a real reset edge, and its reset synchronizers are cleared before the first clock edge. The
wrapper and front-end benches also write their clocks low and their resets high before the model's
first evaluation, and the wrapper benches start their clocks 1 ns after the resets assert, for the
reasons given below.

``make test`` runs some rows a second time, as rows named ``<row>:rand``, in which the design under
test starts from random two-state values drawn from seed 1 while the testbench stays in four
states. The design under test is the row's top level when it is a module of ``rtl/``, and otherwise
the modules of ``rtl/`` that the testbench holds. The test runner chooses these rows by the timing
table ``dv/test_times.txt``:

- for each unit top level, the row and job with the shortest time, because a random start shows
  itself in the reset and the first cycles after it;
- further unit rows whole, cheapest first, for as long as their times together stay within 320 CPU
  seconds, with 2 seconds counted for each build (a unit row that the table lacks is not taken);
- ``test_top_smoke``, ``test_top_host`` and ``test_top_reset`` of the ``full`` row.

The rows that run in Verilator get no copy, because the copy would run in the simulator. A new
``make test-times`` can move a unit's shortest job to another row of the same top level, or change
which rows fit in the 320 seconds. Set ``RANDOM_START_SEED`` to another seed, or to nothing to leave
these rows out. With the current table every unit row but ``acq_directed`` (about 760 CPU seconds,
whose top level ``az_acq`` starts from random values in ``acq_model``) has a copy:

.. list-table:: Rows that ``make test`` runs from a random start
   :header-rows: 1
   :widths: 45 25 15 15

   * - Rows
     - What runs
     - Result
     - CPU
   * - ``full``
     - ``test_top_smoke``, ``test_top_host`` (12 jobs) and ``test_top_reset``
     - 15 passed
     - 376 s
   * - ``acqfft_forward``, ``bsync_model``, ``codeng_stages``, ``corr_full``, ``corr_refill_max``,
       ``fe_jitter``, ``fe_phase_end``, ``fe_phase_mid``, ``host_nb1``, ``host_units``,
       ``host_units_nb1``, ``loop_directed``, ``wrap_fifo_depth4``, ``wrap_fifo_ram_macro``,
       ``wrap_ram_flops``, ``wrap_ram_tiled`` and ``wrap_regfile_tiled``
     - every test, as further rows
     - 90 passed
     - 431 s
   * - ``acq_directed_budget``, ``acqfft_inverse``, ``bsync_directed``, ``corr_fullscale``,
       ``fe_agc``, ``fe_phase0``, ``saturate``, ``time_epoch``, ``wrap_async_fifo``,
       ``wrap_fifo_depth5``, ``wrap_fifo_ram_flops``, ``wrap_ram_macro``, ``wrap_regfile_flops``
       and ``wrap_skid``, with a wrapper row since removed
     - every test, as its unit's shortest job
     - 31 passed, 2 of them in the removed row
     - 132 s
   * - ``host``
     - the unit's shortest job, the ``test_ring_drops`` module
     - 1 passed
     - 1 s
   * - ``dma``, ``codeng``, ``corr_2x2``, ``acq_model``, ``loop_model``, ``fe_capture`` and ``weil``
     - the unit's shortest job, one test
     - 7 passed
     - 64 s

These results come from ``make test TESTS="..." JOBS=5`` with the 41 ``:rand`` rows named, on a
machine shared with a coverage run. The run passed 144 tests with none failed, in 58 jobs, 200 s of
wall time and 1,034 CPU seconds, of which the jobs took 1,004 and the builds and the runner the rest.
Processor times on the shared machine varied by about a fifth with its load.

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

The Verilator rows ran with ``make coverage COVERAGE_ROWS="..." COVERAGE_JOBS=1``, whose initial
state is random by default. The front-end and FIFO rows (``fe_phase0``, ``fe_phase_mid``,
``fe_phase_end``, ``fe_jitter``, ``fe_agc``, ``fe_capture``, ``time_epoch``, ``wrap_async_fifo``,
``wrap_fifo_depth5``, ``wrap_fifo_depth4``, ``wrap_fifo_ram_flops`` and ``wrap_fifo_ram_macro``,
with the wrapper row since removed) ran the way that target runs them, with
``VERILATOR_COVERAGE=1 python3 dv/run_tests.py --hook dv/verilator.py --seed N``, where the seed
also seeds Verilator's random start. Their coverage data was not merged or reported.

Those runs found three causes of assertion reports at the first edges, one in the RTL and two in
the testbenches:

- The sample FIFO resets the synchronizers of each side from the AND of its two reset inputs. The
  front end used to feed it the output of its own reset synchronizer and the synchronized core
  reset. A synchronizer output that starts low never falls when the reset ports assert, so the
  AND gave no edge, and the FIFO's side synchronizers kept their random outputs until their first
  clock edge, where the FIFO's assertions sampled the random side. The read side reported at the
  first core edge on seed 1 (``fe_*`` rows), and the write side at the first front-end edge on
  seeds 2, 4 and 5 (``fe_capture``, ``fe_agc``). The front end now gives the FIFO the reset ports
  themselves (``fe_rst_ni``, and the block's ``core_rst_ni`` on its port ``core_port_rst_ni``),
  so every reset synchronizer takes its reset from ports, never from another synchronizer.
  Silicon resets either form, because a flop's asynchronous reset acts on its level, but an
  ``always_ff`` block reacts only to the edge. With the former wiring put back in a copy of the RTL,
  the current benches still report on seed 1 (``fe_phase0``) and seed 2 (every test of
  ``fe_capture``). The simulator's random start gave no report with the former wiring on seed 1.
  Of these Verilator runs, CI makes only the ``fe_phase0`` one, as row ``fe_phase0_verilator``.
- A bench that started its clock in the same instant as it asserted the reset gave the design a
  rising edge there, at which the state from before the reset was sampled. The address checks of
  the register file in ``az_fifo_ram``, which has no reset, reported at that edge on seeds 2 and 3.
  The wrapper benches now start their clocks 1 ns after the resets assert.
- Verilator keeps a copy of each port in every module, each with its own random start value, and a
  value written the usual way lands only after the model's first evaluation, so a copy of a clock
  that started low saw a rising edge at time zero (``wrap_async_fifo`` on seeds 4 and 5,
  ``fe_agc`` on seed 2). The benches now write their clocks low and their resets high as immediate
  values, before that evaluation.

Not run from a random start in ``make test`` with the current timing table: the unit row
``acq_directed``, the jobs of ``dma``, ``host``, ``codeng``, ``corr_2x2``, ``acq_model``,
``loop_model``, ``fe_capture`` and ``weil`` other than their shortest, the other top-level modules,
and the reduced builds. Every row with an RTL top level, the reduced builds among them, runs from
Verilator's random initial state in ``make coverage`` (see What was run), which CI does not make.

What was run
============

Both runs below took every row that has an RTL top level from Verilator's random initial state on
seed 1, with two test modules at once. They shared the machine with other work, so the wall times
are only a guide.

.. list-table::
   :header-rows: 1
   :widths: 30 30 20 20

   * - Run
     - Result
     - Wall time
     - Models built
   * - ``make coverage COVERAGE_JOBS=2``, the figures above
     - 318 passed, 1 skipped
     - 52 minutes
     - none, all 41 reused
   * - the same, before rows that share a model waited for its build
     - 317 passed, 1 failed
     - 70 minutes
     - 41

The failure in the earlier run was the build of ``fe_phase0``. It started while that of
``fe_phase0_verilator``, which has the same design, was running, and the two builds shared one
scratch folder. The hook now takes a lock on each model while it checks for it and builds it.
Apart from the hits that ``fe_phase0`` adds to ``pps_edge`` and ``write_side_full``, both runs
gave the same figures and the same uncovered lines and branches.

The longest tests were ``AcqBand0Session`` of ``test_top_acq`` (13 minutes),
``AcqBand1Session`` of ``test_top_acq_time`` (12 minutes) and ``EverythingAtOnce`` of
``test_top_full`` (8 minutes), all in ``full_verilator``.

Not run: ``AcqTime41Bins`` (the skipped test), which ``make acq-time`` runs and ``make test``
skips, the 500 bit-sync trials of ``make bsync-trials`` (the 32-trial subset in ``bsync_model``
ran), and the ``model`` row, which has no RTL. Only seed 1 was run.
