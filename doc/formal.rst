Formal proofs
#############

The formal proofs check the correlator's context rotation and window refill at 2 slices by 2
contexts, the smallest size at which two slices share the refill port and two contexts share a
slice. You run them with ``make formal``. It runs every ``.sby`` file in ``formal/`` with
SymbiYosys, writes each run to ``build/formal/``, and fails unless every proof and every bounded
check passes. A failed property, an error, an undecided proof and a time-out all fail the target.
Each proof stops after 600 seconds. The target is not yet part of CI.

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
- The code memory takes a refill request within 4 cycles and answers each taken request once,
  with the channel, generation and half that it asked for, within 8 cycles.
- The secondary memory holds up to 4 requests and answers them in order, as the code engine's
  secondary memory does. While it holds fewer than 4 it takes a request within 4 cycles. Each
  request is answered with the channel and index that it asked for, at most 8 cycles after it
  becomes the oldest. The chip value is free.

The checkers in ``formal/`` state each property twice. The proofs read the immediate assertion,
and the simulator runs the concurrent assertion. ``formal/az_corr_check_bind.sv`` binds them to
every slice and to the correlator, and the ``corr_2x2`` unit test runs with them bound.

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

.. list-table:: Window refill, for each slice and for the shared port
   :header-rows: 1
   :widths: 30 70

   * - Property
     - What it says
   * - ``refill_one_outstanding``
     - A context issues no refill while one of its refills is still outstanding.
   * - ``refill_tracked``
     - The slice's outstanding flag matches the request's place, in the slice or beyond it.
   * - ``refill_response_clears``
     - A response clears its context's outstanding flag.
   * - ``refill_response_expected``
     - A response comes only for a context whose request has left the slice.
   * - ``refill_request_expected``
     - A request leaves the slice with the context, half and generation that it was issued with.
   * - ``refill_freed_half``
     - A refill is issued only for a half that is freed and not loaded.
   * - ``refill_within_bound``
     - Every freed half is refilled, and its request answered, within N cycles.
   * - ``refill_taps_loaded``
     - The taps never read a window half that is not loaded.
   * - ``refill_merge_free``
     - A channel enters the refill merge only when none of its requests is in the merge, at the
       memory or on its way back.
   * - ``refill_port_expected``
     - A request leaves the port exactly as a slice sent it.
   * - ``refill_route_exact``
     - Each response reaches exactly the slice and context of its channel.

Results
=======

Each proof was run once on this machine, with the secondary phase and secondary memory driven as
above. The table gives the engine's verdict and the wall-clock time, which depends on the load of
the machine. An unbounded proof holds in every reachable state. A bounded check holds only in the
first cycles that it names, counted from the first cycle of reset.

.. list-table::
   :header-rows: 1
   :widths: 26 24 34 16

   * - Proof file
     - Kind
     - Result
     - Time
   * - ``az_corr_rotation.sby``
     - unbounded (PDR)
     - all 8 rotation properties proved in both slices
     - 72 s
   * - ``az_corr_refill.sby``
     - unbounded (PDR), N = 64
     - 13 of 17 proved. ``refill_freed_half`` and ``refill_within_bound`` stay undecided in both
       slices when the time limit ends the run.
     - 600 s, time-out
   * - ``az_corr_refill_taps.sby``
     - bounded, depth 30 (BMC)
     - every refill property, ``refill_taps_loaded`` included, holds for 30 cycles
     - 461 s

No property failed, and no counterexample was found. Because the refill proof ends undecided,
``make formal`` fails at present. The tap property is checked only to depth 30. At that depth no
freed half can age to 64 cycles, so the bounded run says nothing about ``refill_within_bound``, and
that property is so far unproved.

Before the secondary inputs were driven, the proofs were also run with them tied off, as they were
before a searched phase could turn a secondary code on. The rotation proof passed (15 s), and the
refill proof ended with the same 13 of 17 properties proved. The bounded tap check reached depth 26
without a failure before the 600 s limit ended it, on a machine with more load.

What the proofs leave out
=========================

- Sizes other than 2 by 2. The full correlator has 8 slices of 13 contexts.
- Code memories slower than the environment allows. In the proofs N is 64 cycles, not the
  design's refill deadline of 1,456 cycles. The ``corr_2x2`` unit test checks the 1,456-cycle bound
  with the same checker.
- The correlator sums, secondary chips, dumps, measurements and events, which no property names.
