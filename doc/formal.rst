Formal proofs
#############

The formal proofs check the correlator's context rotation and window refill at 2 slices by 2
contexts, the smallest size at which two slices share the refill port and two contexts share a
slice. A third proof checks the slice's band select at 1 slice of 3 contexts in a build of 3
bands. Every property is proved unbounded, that is in every reachable state.

You run them with ``make formal``. It runs each task of every ``.sby`` file in ``formal/`` with
SymbiYosys, writes each run to its own folder in ``build/formal/``, and fails unless every task
passes. A failed property, an error, an undecided proof and a time-out all fail the target, and
each task stops after 600 seconds. ``make -j2 formal`` runs two tasks at a time. You can run one
task with ``make formal-az_corr_refill.taps`` or ``make formal-az_corr_rotation``.

``make test`` runs the same nine tasks as jobs of its own pool, beside the simulations, so CI runs
the proofs as part of its test stage. ``FORMAL_ALSO`` in ``mk/formal.mk`` hands each task's command
to ``dv/run_tests.py``, which runs it from the top of the tree and passes it only on exit 0. When
``TESTS`` names rows or modules, ``make test`` leaves the proofs out.

Harness
=======

Each proof's top level, ``az_corr_free_fv`` (with the sizes of its proof) or ``az_corr_refill_fv``,
makes the correlator's inputs free inputs and passes them to the environment ``az_corr_fv_env``. The
environment holds reset low for the first two cycles and high from then on, and assumes what the
rest of the chip guarantees.

- Slot tokens come at least 13 cycles apart.
- A command names a channel that exists and is legal as the dispatcher checks it. A start names an
  idle channel, its next generation and a band of the build, and an update names a running
  channel and its current generation.
- Loop rates stay below half a chip per sample.
- The code memory takes a refill request within W cycles and answers each taken request once,
  with the channel, generation and half that it asked for, within L cycles.

The environment builds the correlator with 2 bands for the rotation and refill proofs and with 3
for the band select proof. The proofs use W = 4 and L = 8. A memory that is faster in either respect is one of the memories
that the environment allows, so the proofs cover it too.

The environment does not hold a waiting command or secondary phase stable, and it does not model
the secondary memory. Both only add behaviour, because a command is still legal when it is taken
and because the proofs make the secondary unit's outputs free (see below).

Each proof also makes a few signals free (cut points), which only adds behaviour, so a pass still
holds for the design.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Free signal
     - Effect
   * - The code NCO's carry
     - The window may advance at any sample.
   * - The start-time comparisons
     - A context may start or give up at any slot.
   * - The secondary-code unit's handshakes and ready flags
     - Commands, starts and secondary requests may wait or go ahead at any time.
   * - The event queue's ready flag
     - A late start may be reported at any time. This takes the dump, measurement and event
       queues out of the proofs.
   * - The freed-half signal (refill tasks ``slot``, ``port``, ``timing``, ``start`` and ``age``)
     - A half may be freed at any time that the assumed ``refill_free_spacing`` allows.

The checkers in ``formal/`` state each property twice. The proofs read the immediate assertion,
and the simulator runs the concurrent assertion. ``formal/az_corr_check_bind.sv`` binds them to
every slice and to the correlator, and the ``corr_2x2`` unit test runs with them bound, in the
simulator and, as its random-start row, in Verilator. The link checker reads both slices' checkers by name, so it is bound
for 2 slices. The simulation uses the refill deadline of 1,456 cycles for every time bound that
depends on the memory.

.. list-table:: Time bounds of the refill checkers, with S = 2 slices
   :header-rows: 1
   :widths: 30 40 15 15

   * - Bound
     - Value
     - Proof
     - Simulation
   * - Issue bound
     - S x (W + 1)
     - 10
     - 1,456
   * - After the slice
     - (W + 1) + L + 1
     - 14
     - 1,456
   * - Answer bound
     - issue bound + after the slice
     - 24
     - 2,912
   * - N (``refill_within_bound``)
     - 3 x answer bound + 2 x issue bound + 6
     - 98
     - 1,456
   * - R, reads counted after a freed half
     - N / 13 + 1, rounded down, at most 31
     - 8
     - 31
   * - Free spacing
     - 13 x R - 4
     - 100
     - 399

Properties
==========

.. list-table:: Context rotation, for each slice
   :header-rows: 1
   :widths: 30 70

   * - Property
     - What it says
   * - ``rotation_first_read``
     - The cycle after a slot token, the slice reads context 0.
   * - ``rotation_in_order``
     - Each read names a context that exists, and every lower context has been read in this slot.
   * - ``rotation_once``
     - No context is read twice in one slot.
   * - ``rotation_none_missed``
     - When the next slot token comes, every context has been read.
   * - ``rotation_no_overlap``
     - A context is not read again while its last read-modify-write is in flight.
   * - ``rotation_keep_matches``
     - The stage that keeps or drops a read (an idle context writes nothing) holds the read of two
       cycles before.
   * - ``rotation_write_matches``
     - The write-back stage is busy exactly when a kept read reaches it, five cycles after the read,
       and it carries that read's context.
   * - ``rotation_write_in_place``
     - Context state is written only at the write-back stage, to the context read five cycles
       earlier.

The window refill properties fall into groups, and each task of ``az_corr_refill.sby`` proves one
or two groups. Of these, ``refill_merge_free``, ``refill_port_expected``, ``refill_route_exact``,
the first five of the track group, ``refill_freed_half``, ``refill_within_bound`` and
``refill_taps_loaded`` state how the refill must behave. The others are invariants that the proofs
need on the way, and each is proved like any other property.

.. list-table:: Window refill, for each slice and for the shared port
   :header-rows: 1
   :widths: 12 30 58

   * - Group
     - Property
     - What it says
   * - slot
     - ``refill_slot_gap``
     - Slots start at least 13 cycles apart.
   * - slot
     - ``refill_slot_order``
     - The sequencer reads context k in the k + 1st cycle of the slot.
   * - slot
     - ``refill_read_spacing``
     - The cycles since a context's last read follow from the slot's count, so that reads of one
       context come at least 13 cycles apart.
   * - slot
     - ``refill_read_stages``
     - A read reaches the following stages and the write-back one to four cycles after it.
   * - window
     - ``refill_window_kept``
     - While a context runs, every copy of its window position (the state memory and each
       pipeline stage) equals the position that it last wrote back.
   * - window
     - ``refill_run_start``
     - A context that has just begun to run counts as far from its last freed half.
   * - window
     - ``refill_trail_offset``
     - For the first R reads after a half was freed, the trailing tap's place in its half is at
       most the number of those reads.
   * - window
     - ``refill_free_reads``
     - Each read since a half was freed adds at least 13 cycles.
   * - free
     - ``refill_free_spacing``
     - A half is freed only in a running context, at least the free spacing after its previous
       freed half or its start of running.
   * - control
     - ``refill_command_select``
     - The slice's waiting command selects the context that it names.
   * - control
     - ``refill_pending_idle``
     - A start waiting in the slice names an idle context and its next generation.
   * - control
     - ``refill_staged_idle``
     - The context of a staged initial state neither runs nor has its initial state written.
   * - control
     - ``refill_active_initialised``
     - A running context has its initial state written.
   * - port
     - ``refill_merge_free``
     - A channel enters the refill merge only when none of its requests is in the merge, at the
       memory or on its way back.
   * - port
     - ``refill_port_expected``
     - A request leaves the port exactly as a slice sent it.
   * - port
     - ``refill_route_exact``
     - Each response reaches exactly the slice and context of its channel.
   * - port
     - ``refill_answer_expected``
     - The memory answers a channel only while its request is there, with that request's
       generation and half.
   * - port
     - ``refill_port_wait``
     - The port takes a request within W cycles.
   * - port
     - ``refill_port_single``
     - A channel's request is in at most one place after its slice.
   * - port
     - ``refill_port_presented``
     - A channel is in the merge exactly while the port presents its request.
   * - port
     - ``refill_port_hold``
     - A slice's request waits for the merge at most as long as the merge's current request and
       those that it lets pass ahead.
   * - port
     - ``refill_port_beyond``
     - After its slice, a request spends at most W + 1 cycles in the merge and L + 1 at the
       memory, and one more on its way back.
   * - track
     - ``refill_one_outstanding``
     - A context issues no refill while one of its refills is still outstanding.
   * - track
     - ``refill_tracked``
     - The slice's outstanding flag matches the request's place, in the slice or beyond it.
   * - track
     - ``refill_response_clears``
     - A response clears its context's outstanding flag.
   * - track
     - ``refill_response_expected``
     - A response comes only for a context whose request has left the slice.
   * - track
     - ``refill_request_expected``
     - A request leaves the slice with the context, half and generation that it was issued with.
   * - track
     - ``refill_response_matches``
     - A response carries its context's channel and the generation and half of its request.
   * - track
     - ``refill_presented``
     - A context's request is in the slice exactly while the slice presents it, with the
       context's own channel.
   * - timing
     - ``refill_hold_bound``, ``refill_beyond_bound``
     - The slice's own counts of the same two waits stay within the issue bound and the bound
       after the slice.
   * - timing
     - ``refill_handed_bound``
     - The wait that a request had in the slice stays below the issue bound while it is beyond
       the slice.
   * - timing
     - ``refill_hold_link``, ``refill_beyond_link``
     - The slice checkers' counts of these waits equal the port checker's, up to the smaller of
       their limits.
   * - timing
     - ``refill_flight_split``
     - A request's age is its wait in the slice plus its time after it.
   * - timing
     - ``refill_issue_order``
     - A context that waits to issue has waited at most one cycle longer than the request that
       the slice presents, and not at all while the slice presents none. This holds for 2
       contexts a slice.
   * - timing
     - ``refill_issue_wait``
     - A context with a free half and no refill outstanding issues within the issue bound.
   * - timing
     - ``refill_answer_bound``
     - A refill is answered within the answer bound of its issue.
   * - start
     - ``refill_start_idle``
     - A start finds its context idle and gives it the next generation.
   * - start
     - ``refill_start_spacing``
     - A context is started at most once every 4 cycles.
   * - start
     - ``refill_restart_count``
     - A request in flight has seen at most one start per 4 cycles since its issue.
   * - start
     - ``refill_flight_gen``
     - A context's generation is its request's plus the starts since the issue.
   * - age
     - ``refill_need_unloaded``
     - A free half is not loaded.
   * - age
     - ``refill_flight_unloaded``
     - The half that a refill is in flight for is not loaded.
   * - age
     - ``refill_flight_needless``
     - Without a start since its issue, the half that a refill is in flight for is not free again.
   * - age
     - ``refill_free_idle``
     - A half is freed only while its context has no free half and no refill outstanding.
   * - age
     - ``refill_age_running``
     - A running context refills only the half that it freed last, and its age and the cycles
       since the half was freed agree.
   * - age
     - ``refill_age_steps``
     - A context's age is bounded at each step after a start: a refill left from before it, the
       first half's wait and flight, the second half's.
   * - age
     - ``refill_freed_half``
     - A refill is issued only for a half that is freed and not loaded.
   * - age
     - ``refill_within_bound``
     - Every freed half is refilled, and its request answered, within N cycles. The count starts
       when a context gets a free half or a refill outstanding, or is started, and ends when it
       has neither.
   * - taps
     - ``refill_fresh_loaded``
     - A context that has just begun to run has both halves loaded, none free and no refill
       outstanding.
   * - taps
     - ``refill_unloaded_busy``
     - A running context's half that is not loaded is free or has its refill, of the current
       generation, in flight.
   * - taps
     - ``refill_busy_ahead``
     - While a running context waits for a refill, the half is the one ahead of the trailing tap,
       and the trailing tap is at least 4 chips (the span of the taps) short of it, counting a
       read in flight.
   * - taps
     - ``refill_taps_loaded``
     - The taps never read a window half that is not loaded.

Refill proof tasks
==================

The refill proof is split into tasks. A task may assume a group only when another task proves it
under the same environment, and no chain of assumptions leads back to the task itself, so the
result holds once every task passes. The order in which the tasks run does not matter.

The ``slot`` and ``port`` tasks use property-directed reachability (ABC PDR). The others use
k-induction with the Yices solver. Its base case checks the first k cycles from reset, and its
induction step shows that k cycles in which the properties hold are always followed by one more,
so a pass is unbounded and k is not a limit of the result.

.. list-table::
   :header-rows: 1
   :widths: 12 22 24 42

   * - Task
     - Engine
     - Proves
     - Assumes
   * - ``slot``
     - ABC PDR
     - slot
     - nothing
   * - ``port``
     - ABC PDR
     - port, track
     - nothing
   * - ``timing``
     - k-induction, k = 4
     - timing
     - port, track, control
   * - ``window``
     - k-induction, k = 3
     - window, free, control
     - slot
   * - ``start``
     - k-induction, k = 3
     - start
     - port, track, timing, control
   * - ``age``
     - k-induction, k = 3
     - age
     - free, port, track, timing, start
   * - ``taps``
     - k-induction, k = 3
     - taps
     - slot, window, control, free, port, track, timing, start, age

The taps argument runs as follows. A running context frees a half when its trailing tap leaves
it, and the half is needed again only when the leading tap, 4 chips ahead, reaches it after the
window has moved on by about 28 chips. Because ``refill_within_bound`` answers every refill
within N = 98 cycles, and reads of a context come 13 cycles apart, a refill lands within 7 reads
of the free, when the trailing tap is at most 7 chips into its half.

Results
=======

``make -j2 formal`` ran every task, two at a time, on the current RTL and on a machine of 8 cores
shared with other jobs. It passed all 9 tasks in 32 seconds of wall-clock time and 64 seconds of
CPU time (user and system). The table gives each task's verdict and the CPU and wall-clock times
that SymbiYosys reports for it.

.. list-table::
   :header-rows: 1
   :widths: 34 22 20 12 12

   * - Target
     - Engine
     - Result
     - CPU
     - Time
   * - ``make formal-az_corr_rotation``
     - ABC PDR
     - all 8 rotation properties proved in both slices
     - 8 s
     - 7 s
   * - ``make formal-az_corr_refill.slot``
     - ABC PDR
     - proved
     - 6 s
     - 6 s
   * - ``make formal-az_corr_refill.port``
     - ABC PDR
     - proved
     - 10 s
     - 10 s
   * - ``make formal-az_corr_refill.timing``
     - k-induction, k = 4
     - proved
     - 4 s
     - 4 s
   * - ``make formal-az_corr_refill.window``
     - k-induction, k = 3
     - proved
     - 4 s
     - 4 s
   * - ``make formal-az_corr_refill.start``
     - k-induction, k = 3
     - proved
     - 7 s
     - 7 s
   * - ``make formal-az_corr_refill.age``
     - k-induction, k = 3
     - proved, ``refill_freed_half`` and ``refill_within_bound`` included
     - 4 s
     - 4 s
   * - ``make formal-az_corr_refill.taps``
     - k-induction, k = 3
     - proved, ``refill_taps_loaded`` included
     - 5 s
     - 5 s
   * - ``make formal-az_corr_band``
     - ABC PDR
     - all 3 band select properties proved
     - 8 s
     - 7 s

No property failed, and no counterexample was found in this run. Each concurrent assertion of
the rotation and refill checkers was also seen to fail in the ``corr_2x2`` test once its
consequent was made false in a copy of the checkers, so the test reaches and checks every one of
them. The band select checker is bound in the same test, where it passes, but it was not run
against a planted fault in simulation.

Earlier forms of the proofs
===========================

The refill proof used to take W = 1 and L = 2, so it proved every freed half refilled within 41
cycles of a memory that fast. That tighter bound is no longer proved on its own, and the proof
now covers every memory up to W = 4 and L = 8 with N = 98. The tap property was then checked
only by a bounded run of 30 cycles from reset with W = 4 and L = 8. That depth could not reach a
failure, because a tap reaches a freed half only about 28 reads, or some 360 cycles, after the
half was freed. The ``taps`` task replaces it with an unbounded proof. The environment held a
waiting command stable and answered secondary requests in order, which the proofs no longer
assume. On a loaded machine the ``window`` and ``timing`` tasks then reached their 900-second
limit, and the helper invariants of the control, track, port, timing and taps groups now let
k-induction decide them in seconds.

``refill_within_bound`` used to count from the moment a context got a free half or a refill
outstanding until it had neither, without restarting at a start, and N was 64. In that form the
property is false, so no proof of it exists. A stop and a start of a channel, repeated whenever
one of its refills is in flight, keep the count running for as long as the commands come, so no N
holds. A single restart is enough to pass 64 cycles with W = 4 and L = 8, as in this case from a
simulation of the 2 by 2 correlator against such a memory.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Cycle
     - Channel 2, with channels 0, 1 and 3 started, stopped and started again in the same way
   * - 1
     - Start of channel 2, generation 1, with both halves free.
   * - 9, 18
     - The port takes its half-0 refill, and the memory answers it.
   * - 18 to 21
     - A stop arrives, but the slice has already issued the half-1 refill of generation 1. The
       start of generation 2 follows at cycle 21.
   * - 29, 38
     - The port takes the stale refill, and the memory answers it. The new run waits for it,
       because a context has one refill outstanding at most.
   * - 49, 58
     - Half 0 of generation 2, behind the other channels' refills, each held 4 cycles at the port
       and answered 8 cycles after it is taken.
   * - 69, 78
     - Half 1 of generation 2.
   * - 67, 80
     - The old count passes 64 and ends at 77.

A start gives a channel a new run with both halves free, so the count now restarts there, and the
refill left from the old run is bounded on its own by ``refill_answer_bound``. With that change
the property holds with N = 98 for W = 4 and L = 8.

Band select
===========

Each slice keeps a band code for every context entry and picks the sample of that band for the
context that it reads. The entries are a power of two, so a slice of 3 contexts has a fourth,
padding entry whose band is tied to 0. The band code is 2 bits wide, so a build of 3 bands has a
code 3 whose sample is tied to 0. Neither value should ever reach a correlator sum, and the proof
``az_corr_band`` shows that at the smallest size where both exist (1 slice, 3 contexts, 3 bands).

The checker ``az_corr_band_check`` follows the band code of every read down the slice's pipeline,
to the stage where the sample enters the datapath (three cycles after the read) and to the write of
the sums that the sample is added to (seven cycles after it).

.. list-table:: Band select, for each slice
   :header-rows: 1
   :widths: 30 70

   * - Property
     - What it says
   * - ``band_entry_in_range``
     - In every cycle the slice reads the band of a context below ``CONTEXTS``, so it never reads a
       padding entry.
   * - ``band_sample_in_build``
     - A sample that enters the datapath as valid was picked with a band code below ``NUM_BANDS``.
   * - ``band_sum_in_build``
     - A write of the correlator sums adds a sample that was picked with a band code below
       ``NUM_BANDS``.

The only assumption added for this proof is the slice's own input contract, the band of a start
below ``NUM_BANDS``, which the dispatcher checks and the slice's assertion ``band_in_build``
states. Without it the proof fails, as it should, with a start of band 3.

The proof shows that the planted faults M41 and M42 of the fault table are equivalent to the
design. M41 ties the padding entries' band to 3, and ``band_entry_in_range`` shows that the slice
never reads it. M42 gives band code 3 a sample of all ones. The sample of a read goes only down
the datapath pipeline into the sums memory, from which the dumps are read, so
``band_sum_in_build`` shows that the changed sample never reaches an output. That last step, that
the sample has no other path, was checked by reading the RTL and is not part of the proof.

The first two properties were seen to fail on faults planted in a copy of the RTL or the
environment: ``band_entry_in_range`` on a sequencer that runs one context too far, and
``band_sample_in_build`` on a start that stores its band plus one and on the environment without
the band assumption. With ``band_sum_in_build`` alone on the start fault, ABC PDR found no
counterexample before it was stopped after 300 seconds, so that property has not been seen to
fail.

What the proofs leave out
=========================

- Sizes other than 2 by 2, and for the band select other than 1 slice of 3 contexts. The full
  correlator has 8 slices of 13 contexts. ``refill_issue_order``
  and the link checker's binding hold for 2 contexts a slice and 2 slices only.
- Code memories slower than W = 4 and L = 8. The proofs' N is therefore 98 cycles, not the
  design's refill deadline of 1,456 cycles, which the ``corr_2x2`` unit test checks with the same
  checkers.
- The code NCO's carry, the start-time comparisons, the secondary-code unit's handshakes and the
  event queue's ready flag as they are. The proofs replace them with free values, which cover
  every value but check nothing about them.
- The correlator sums, secondary chips, dumps, measurements and events, which no property names.
- The slices' refill timing behind ``CODE_REFILL_MAX``. The harness leaves the correlator's
  maximum unconnected, so the timing logic drives no property and is removed from the proof
  model. The ``corr_2x2`` and ``corr_refill_max`` unit tests check it.
