Formal proofs
#############

The formal proofs check the correlator's context rotation and window refill at 2 slices by 2
contexts, the smallest size at which two slices share the refill port and two contexts share a
slice. You run them with ``make formal``. It runs every ``.sby`` file in ``formal/`` with
SymbiYosys, one task after another, writes each run to ``build/formal/``, and fails unless every
task passes. A failed property, an error, an undecided proof and a time-out all fail the target.
Each task stops after 900 seconds (600 for the bounded check). You can run one file with
``make formal-az_corr_refill`` and one task with ``sby -f az_corr_refill.sby age`` in
``formal/``. The target is not yet part of CI.

Harness
=======

Each proof's top level, ``az_corr_rotation_fv`` or ``az_corr_refill_fv``, makes the correlator's
inputs free inputs and passes them to the environment ``az_corr_fv_env``. The environment holds
reset low for the first two cycles and high from then on, and assumes what the rest of the chip
guarantees.

- Slot tokens come at least 13 cycles apart.
- A command stays valid and unchanged until it is taken. It names a channel that exists and is
  legal as the dispatcher checks it. A start names an idle channel and its next generation, and an
  update names a running channel and its current generation.
- A start can enable its secondary code, and an update can move the secondary index. Either index
  is below the secondary length of the channel's start.
- A secondary phase from a search stays valid and unchanged until it is taken. It names a channel
  that exists and an index below the secondary length of that channel's start. Its generation is
  free, so phases of a stopped or restarted channel are included.
- Loop rates stay below half a chip per sample.
- The code memory takes a refill request within W cycles and answers each taken request once,
  with the channel, generation and half that it asked for, within L cycles.
- The secondary memory holds up to 4 requests and answers them in order, as the code engine's
  secondary memory does. While it holds fewer than 4 it takes a request within W cycles. Each
  request is answered with the channel and index that it asked for, at most L cycles after it
  becomes the oldest. The chip value is free.

The rotation proof and the bounded tap check use W = 4 and L = 8. The refill proof uses W = 1 and
L = 2, because its bounds grow with the memory's and the timing task decides by induction over
more than the longest refill. The refill properties mean the same for any W and L, and the bounds
below follow from them.

The checkers in ``formal/`` state each property twice. The proofs read the immediate assertion,
and the simulator runs the concurrent assertion. ``formal/az_corr_check_bind.sv`` binds them to
every slice and to the correlator, and the ``corr_2x2`` unit test runs with them bound. The
simulation uses the refill deadline of 1,456 cycles for every time bound that depends on the
memory.

.. list-table:: Time bounds of the refill checkers, with S = 2 slices
   :header-rows: 1
   :widths: 22 38 20 20

   * - Bound
     - Value
     - Refill proof
     - Bounded check
   * - Issue bound
     - S x (W + 1)
     - 4
     - 10
   * - After the slice
     - (W + 1) + L + 1
     - 5
     - 14
   * - Answer bound
     - issue bound + after the slice
     - 9
     - 24
   * - N (``refill_within_bound``)
     - 3 x answer bound + 2 x issue bound + 6
     - 41
     - 98
   * - Free spacing
     - below the 50 cycles of four reads of a context
     - 48
     - 48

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
     - The trailing tap's place in its half is at most the number of reads since the half was
       freed.
   * - window
     - ``refill_free_reads``
     - Each read since a half was freed adds at least 13 cycles.
   * - free
     - ``refill_free_spacing``
     - A half is freed only in a running context, at least 48 cycles after its previous freed half
       or its start of running.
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
   * - timing
     - ``refill_hold_bound``, ``refill_beyond_bound``
     - The slice's own counts of the same two waits stay within the issue bound and the bound
       after the slice.
   * - timing
     - ``refill_flight_split``
     - A request's age is its wait in the slice plus its time after it.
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
     - ``refill_taps_loaded``
     - The taps never read a window half that is not loaded.

Refill proof tasks
==================

A single search over the whole correlator did not decide ``refill_freed_half`` or
``refill_within_bound`` in 600 seconds. The refill proof is therefore split into tasks that run in
the order below. A task may assume a group only after an earlier task has proved it under the same
environment, so no task relies on a property that is proved later or not at all.

Each task also makes a few signals free (cut points), which only adds behaviour, so a pass still
holds for the design. Every task frees the code NCO's carry, so that the window may advance at any
sample, the start-time comparisons, so that a context may start or give up at any slot, and the
secondary-code unit's handshakes and ready flags. Every task except ``window`` also frees the
freed-half signal, which the assumed ``refill_free_spacing`` then constrains.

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
   * - ``window``
     - ABC PDR
     - window, free
     - slot
   * - ``port``
     - ABC PDR
     - port, track
     - nothing
   * - ``timing``
     - k-induction, depth 14 (Yices)
     - timing
     - port, track
   * - ``start``
     - ABC PDR
     - start
     - port, track, timing
   * - ``age``
     - k-induction, depth 3 (Yices)
     - age
     - free, port, track, timing, start

Results
=======

Each task was run on this machine with the ``sby`` command of its ``make formal-*`` target, two
tasks at a time, after the slices gained their refill timing outputs, and the ``corr_2x2`` unit
test passed with every checker bound. The table gives the engine's verdict and the wall-clock
time, which depends on the load of the machine (a load average of 10 to 18 on 8 cores during
these runs). An unbounded proof holds in every reachable state. A bounded check holds only in the
first cycles that it names, counted from the first cycle of reset.

The first run of ``window``, ``timing`` and ``az_corr_refill_taps.sby`` reached the time limit,
while two simulations shared the machine with the proofs, and the table gives their second run.
``timing`` ended 18 seconds short of its limit, so on a busier machine it can fail on time alone.

.. list-table::
   :header-rows: 1
   :widths: 28 24 34 14

   * - Proof file, task
     - Engine
     - Result
     - Time
   * - ``az_corr_rotation.sby``
     - ABC PDR
     - all 8 rotation properties proved in both slices
     - 125 s
   * - ``az_corr_refill.sby``, ``slot``
     - ABC PDR
     - proved
     - 71 s
   * - ``az_corr_refill.sby``, ``window``
     - ABC PDR
     - proved
     - 756 s
   * - ``az_corr_refill.sby``, ``port``
     - ABC PDR
     - proved
     - 52 s
   * - ``az_corr_refill.sby``, ``timing``
     - k-induction, depth 14
     - proved
     - 882 s
   * - ``az_corr_refill.sby``, ``start``
     - ABC PDR
     - proved
     - 534 s
   * - ``az_corr_refill.sby``, ``age``
     - k-induction, depth 3
     - proved, ``refill_freed_half`` and ``refill_within_bound`` included
     - 27 s
   * - ``az_corr_refill_taps.sby``
     - ABC BMC, depth 30
     - every refill property, ``refill_taps_loaded`` included, holds for 30 cycles with W = 4 and
       L = 8
     - 409 s

No property failed, and no counterexample was found in these runs.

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
the property holds with N = 41 for W = 1 and L = 2.

What the proofs leave out
=========================

- Sizes other than 2 by 2. The full correlator has 8 slices of 13 contexts.
- Code memories slower than the environment allows. The refill proof takes W = 1 and L = 2, so
  its N is 41 cycles, not the design's refill deadline of 1,456 cycles. The bounded check runs
  the same checkers with W = 4 and L = 8, and the ``corr_2x2`` unit test checks the 1,456-cycle
  bound with them.
- The code NCO's carry, the start-time comparisons and the secondary-code unit's handshakes as
  they are. The refill tasks replace them with free values, which cover every value but check
  nothing about them.
- ``refill_taps_loaded``, which is checked only to depth 30, where no freed half can age to N.
- The correlator sums, secondary chips, dumps, measurements and events, which no property names.
- The slices' refill timing behind ``CODE_REFILL_MAX``. The harness leaves the correlator's
  maximum unconnected, so the timing logic drives no property and is removed from the proof
  model. The ``corr_2x2`` and ``corr_refill_max`` unit tests check it.
