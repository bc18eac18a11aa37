Design review
#############

The architecture was reviewed before design work by reviewers who had no part in it and were
given only the requirements and the plan. Each row gives a case that failed against the plan, its
severity, the fix now in the design or the specification, and the test or run that covers it. Rows
DR-01 to DR-13 come from the first review, and rows DR-14 and DR-15 from the same review of the
plan for a third band input. Rows SR-1 to SR-6 come from a second reading of the
plan, and each of them held against the plan as it then stood. Rows CR-1 to CR-10 come from a code
review of the feature-complete block, and each of them held against the RTL as it then stood,
except CR-7, which did not. Rows CR-11 and CR-12 come from a later code review of the block-scaled
transforms, and both held. Rows CR-13 to CR-17 come from a code review of the loop engine and
the bit synchronizer before layout, and each held against the RTL as it then stood. Row CR-18
comes from a reading of the correlator's RTL against the event record, and it held. Rows CR-19 to
CR-21 come from a cross-unit review of the reset edges. CR-19 and CR-20 held against the RTL as it
then stood, and CR-21 was a gap in the specification. Rows CR-22 and CR-23 come from a cross-unit
review of late starts, and both held against the RTL as it then stood. Rows CR-24 to CR-27 come
from a reading of the ports and constraints of the laid-out block, and each held against the RTL
and constraints as they then stood. Rows KI-1 to KI-9 come from
the known issues of the finished block, and each held against the RTL as it then stood, except
KI-6, which holds at the front end's capture port but cannot be reached in the block. KI-5 is
specified behaviour, which the specification now states in full. Rows TR-1 to TR-12 and HR-1 to
HR-3 come
from a review of the block before tape-out. Each of them held against the RTL as it then stood,
except TR-9, which did not, and TR-11, which held at the code RAM's ports but cannot be reached in
the block, because the code engine leaves reset in the same cycle.

Unit tests are named by their row in ``dv/tests.txt`` and their test, top-level tests by module and
test. A test listed in ``dv/known_issues.txt`` is named as failing.

.. list-table::
   :header-rows: 1
   :widths: 7 30 7 30 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-01
     - The dump ring fills because firmware is late. One dump stream feeds the loops, bit sync and
       the ring, so it stalls, every slice FIFO overflows and all loops lose lock.
     - high
     - The dump stream forks. The ring branch holds the collector only for AXI backpressure. Ring
       copies that find the ring full are dropped, counted per channel and reported.
     - ``dma`` test_dump_copy_dropped, ``test_top_host`` RingFullAndRecovery, ``corr_2x2``
       test_dump_fifo_full; ``loop_directed`` every_dump_taken_at_full_rate, ``bsync_directed``
       dump_every_cycle (each branch takes aligned bursts of 104 dumps and one every cycle);
       ``test_top_full`` RingsUnderFault (every ring full in turn while the units run)
   * - DR-02
     - Record 40 of the dump ring gets SLVERR while 41 to 47 get OKAY. The index stalls, or a torn
       record looks valid. With the events ring full nothing says which slot failed, and a rejected
       command's event is lost.
     - high
     - No retry. The slot is skipped and recorded in a last-failed index, a failure counter, a
       sticky bit and an event. Records carry sequence numbers. A rejected command waits for its
       event, so a full events ring backs up into the command FIFO.
     - ``dma`` test_slverr_mid_record, test_decerr_mid_record; ``test_top_host`` DumpRingSlverr,
       DumpRingDecerr, EventsFullDuringFault, CommandFifoFill
   * - DR-03
     - Channel 17 is stopped and restarted while a refill is in the code pipeline. The old
       write-back overwrites the new context, and an old dump corrupts the new loop state.
     - high
     - Setup and teardown are ordered operations in the code engine. Every write-back checks the
       generation, dumps carry it, and a stale refill is answered with no write.
     - ``codeng`` test_setup_teardown_in_flight, ``corr_2x2`` test_restart_with_refill_in_flight,
       ``test_top_track`` StopAndRestart
   * - DR-04
     - A secondary phase applied at a boundary meets a window already XORed with the old secondary
       chip, so a short code is a period off for ever. Loop coefficients written straight into the
       loop RAM are lost to a read-modify-write on the same boundary.
     - high
     - Windows hold primary chips only. The correlator applies each tap's own secondary chip.
       Coefficients travel in order with the dumps, selected by the update tag.
     - ``corr_2x2`` test_boc_and_secondary, test_secondary_phase; ``test_top_track`` LfsrCodes;
       ``loop_directed`` tag_rule_picks_the_settings (settings bound to a tag apply from the first
       dump that carries it); ``test_top_loop`` LoopUpdateAtCoincidence;
       ``test_top_loop_updates`` UpdatesWhileTracking (new settings bound while the loop runs, and
       a second bind that replaces the first before any dump carries its tag)
   * - DR-05
     - A memory code's spectrum is cached, the slot is reloaded, and the next search uses the old
       spectrum without an error.
     - medium
     - Every write into the code RAM invalidates the cached spectra of memory and Weil codes.
     - ``acq_directed`` cache_invalidation, ``acq_model``
       test_code_ram_write_invalidates_spectrum; ``test_top_acq`` AcqBand0Session (a reload
       between two searches of one memory code)
   * - DR-06
     - A 1,023-chip code at 8 samples per chip, zero-padded from 8,184 to 8,192 points, splits the
       peak over two lags and loses up to 6 dB.
     - high
     - Each segment and the replica are resampled to 8,192 points per millisecond by a fractional
       read address.
     - ``acq_model`` test_ca_eight_samples_per_chip (bit-exact against the model); ``model``
       test_model_acq (detection within 1 dB of the noncentral chi-square law)
   * - DR-07
     - At 1-chip spacing the wrong tap freed a half, so a refill overwrote chips still in use, and
       after a slew the trailing tap sat outside the window.
     - high
     - Early taps read higher chips. The trailing tap frees a half, halves are aligned to 32 chips,
       and the preload puts the trailing tap in the older half.
     - ``corr_2x2`` test_codes_and_spacings (all 16 spacings) with the ``taps_in_loaded_halves``
       assertion
   * - DR-08
     - ``coh_ms`` = 2 at -9,500 Hz cancels the coherent pair when the wipe-off restarts each
       segment, and ``coh_ms`` = 2 with ``noncoh`` = 10 reads past the snapshot.
     - medium
     - The wipe-off phase comes from the absolute snapshot index. A job above 16 ms is rejected.
     - ``acq_model`` test_coherent_pair_at_minus_9500, test_sixteen_milliseconds; ``host_units``
       test_acq and ``test_top_acq`` AcqRejected (coh x noncoh above 16 rejected)
   * - DR-09
     - A separate peak-search pass after each bin costs 335,872 cycles and misses 3.5 M.
     - medium
     - Peak, second peak and noise are updated during the last segment's write.
     - ``acq_directed`` segment_and_bin_timing, ``acq_directed_budget`` (41 bins, coh 1, noncoh
       10 in 3,391,617 cycles at unit level); ``test_top_acq_time`` AcqBand1Session;
       ``make acq-time`` (3,383,698 cycles at the top level under the full tracking load)
   * - DR-10
     - The delay from a sample to its slot varies by 13 or more cycles after each reset, so PPS and
       time marks cannot be placed to one cycle.
     - medium
     - The slot sequencer starts once at a fixed FIFO occupancy and then runs from a free-running
       counter. The specification states the delay.
     - ``fe_phase0``, ``fe_phase_mid``, ``fe_phase_end``; ``test_top_timing`` PpsFeToSlot,
       TimeMarks
   * - DR-11
     - At 27 dB-Hz a margin in raw metric units misses 1.3 to 2.8% of trials, against the 1% target.
     - medium
     - Sums are scaled to the reference method's scale by an amplitude estimate, and the margin is
       in those units.
     - ``bsync_model`` edge_rate_at_27_dbhz (seeded trials bit-exact against the model; all 500
       under ``make bsync-trials``); ``model`` test_model_bsync
   * - DR-12
     - The worked sequence gives edges at 8 and 28 ms with the natural convention.
     - low
     - An edge is the index of the last millisecond of the old bit.
     - ``bsync_directed`` worked_sequence, ``bsync_model`` worked_sequence
   * - DR-13
     - The 26.9-kbit code-context array is a single-port macro and cannot take a request every
       cycle.
     - low
     - The code engine takes a request every second cycle.
     - ``codeng`` test_full_load (worst refill latency 227 cycles against 1,456)
   * - DR-14
     - Firmware polls band 2's AGC statistics at 0x080 + 16 x 2 = 0x0A0, which holds the dump
       ring's drop count and clears on read. Every poll returns a drop count and clears the drop
       counts of three rings, so dropped records go unreported.
     - high
     - The per-band address rule holds for bands 0 and 1 only. Band 2's ``FE_AGC_MAG_B2``,
       ``FE_AGC_SAT_B2`` and ``FE_DC_B2`` have addresses of their own (0x180 to 0x188) after the
       ring registers.
     - ``test_top_host`` BandTwoRegisters (the drop counts of all four rings read intact around
       band 2's polls, and 0 right after), RegisterResetAndAccess; ``model``
       test_band_two_channel_and_registers
   * - DR-15
     - A band field widened to ``CHAN_START`` ``ARG0[9:8]`` reads a band-0 channel at 1/8-chip
       spacing (spacing bit 9 set) as band 2, and one widened to ``ACQ`` ``ARG0[1:0]`` reads band
       0 with capture as band 2. Argument registers keep their values between pushes, so old
       firmware can also leave a 1 in a new bit.
     - high
     - Split band fields (``CHAN_START`` {``ARG0[14]``, ``ARG0[8]``}, ``ACQ`` {``ARG0[2]``,
       ``ARG0[0]``}), so that a command of two-band firmware encodes exactly as before. The high
       band bits are safe only where firmware writes argument bits that no field names as 0, a
       rule that the specification does not yet state.
     - ``test_top_smoke`` Smoke (band-0 channel at 1/8-chip spacing and a capture of band 0 on
       every build, absent bands refused); ``test_top_acq`` AcqBand0Session (its capture of band
       0 in two-band encoding, compared in every search); ``model``
       test_command_word_positions, test_bands_that_the_build_lacks
   * - SR-1
     - Each slot was timed from a synchronized front-end edge. Jitter near a core edge makes a
       12-cycle slot, and the last context of every slice misses a sample.
     - high
     - A free-running divide-by-13 counter starts every slot. It aligns once, after a reset or a
       discontinuity.
     - ``fe_jitter`` (150 ps edge jitter) with the ``slot_every_thirteen_cycles`` assertion
   * - SR-2
     - One front-end cycle with ``fe_valid_i`` low lowers the FIFO occupancy for good and shifts
       every later sample by 13 cycles, unreported.
     - medium
     - Every front-end cycle pushes an entry. An invalid sample is zero, counted, and advances the
       NCOs like any other.
     - ``fe_phase0`` (random gaps, constant delay); ``test_top_timing`` SampleGaps
   * - SR-3
     - A ``CHAN_UPDATE`` that sets 5 ms dumps lands after 7 periods of a 20-period dump. The dump
       length and the coefficients for that dump are undefined.
     - medium
     - The running dump closes at that boundary with its old tag, its periods and the short flag.
       The loop engine skips short dumps.
     - ``corr_2x2`` test_update_and_loop_rates; ``test_top_track`` ChanUpdateAtBoundary;
       ``loop_directed`` rates_follow_settings_and_skip_short_dumps
   * - SR-4
     - Acquisition results and bit-sync events have no time origin, so firmware cannot place a
       channel or match an edge to a dump.
     - medium
     - The acquisition record carries the snapshot's first sample count, and the bit-sync event the
       sequence number of the first summed dump.
     - ``acq_model`` test_seeded_snapshots and ``test_top_acq`` AcqBand0Session and
       ``test_top_acq_time`` AcqBand1Session (snapshot count in every record); ``bsync_directed``
       first_dump_rule (first summed dump's sequence)
   * - SR-5
     - A core reset in the middle of a write burst leaves the interconnect expecting beats, so later
       data lands at the wrong address.
     - medium
     - The specification requires the attached interconnect ports to share the core reset.
     - ``dma`` test_reset_mid_traffic; ``test_top_reset`` CoreResetAlone (the memory model is reset
       with the core)
   * - SR-6
     - A write error on the events ring raises an error event on the same ring, which fails again,
       without end.
     - medium
     - A failed events-ring write is reported only by its counter, last-failed index, sticky bit and
       interrupt.
     - ``dma`` test_events_ring_error_raises_no_event; ``test_top_host`` EventRingSlverr,
       EventRingDecerr
   * - CR-1
     - Every transform stage kept one bit of growth and six fraction bits, so the delay lines held
       356 kbit forward and 606 kbit inverse, and the frame exponent was applied only at the output.
     - high
     - The transform scales inside the pipeline from an exponent and a part bound given with each
       frame's first point. Every delay line holds 20-bit parts (655,280 bits for both directions),
       the frame leaves with the exponent of the scaling applied, and a frame that breaks its bounds
       is flagged. The search gives each frame a bound that its inputs cannot break, with the
       product kept at 18-bit parts, and record word 13 counts every frame in which a value
       saturated, a clipped product part included.
     - ``acqfft_forward``, ``acqfft_inverse`` (bit-exact with the model, 59.0 to 105.4 dB against
       NumPy, bounded and bound-breaking frames); ``acq_model``; ``acq_directed``
       stage_arithmetic, stage_arithmetic_clipped, saturated_frames_counted;
       ``acq_directed_budget``
   * - CR-2
     - The bit synchronizer stored up to 512 sums per slot (480 kbit) to replay them after its
       amplitude estimate.
     - medium
     - The amplitude comes from the first min(N, 32) sums. At most 32 sums wait per slot, and every
       later sum runs through the trellis as it arrives. A sum that finds 32 of its slot's sums
       waiting aborts the slot, which the specified dump rate never causes.
     - ``bsync_model`` head_of_32_sums and the 32-trial subset (all 500 trials under ``make
       bsync-trials``); ``bsync_directed`` buffer_overflow_aborts
   * - CR-3
     - A capture that spanned a front-end reset joined the samples from both sides of the gap, and a
       front end held in reset kept the job, and ``STATUS[12]``, busy for ever.
     - high
     - A front-end reset while a capture is requested or running ends the job with status 2 and its
       ``ACQ_DONE``. No snapshot is held afterwards, and the next job runs.
     - ``acq_directed`` front_end_reset_in_capture, front_end_held_in_reset; ``fe_capture``
       test_front_end_reset_mid_capture, test_front_end_held_in_reset; ``test_top_acq_errors``;
       ``test_top_acq`` AcqBand0Session and ``test_top_acq_time`` AcqBand1Session
   * - CR-4
     - Samples with front-end valid low inside a capture entered the snapshot as zeros with no
       trace.
     - medium
     - The capture counts its invalid input samples, and record word 12 reports the count.
     - ``fe_capture`` test_capture_next_sample; ``acq_directed`` front_end_reset_in_capture;
       ``test_top_acq`` AcqBand0Session
   * - CR-5
     - At 511 chips per millisecond one chip is 16.03 points, but the peak suppression reached 15,
       so a cell one chip from the peak was reported as the second peak.
     - medium
     - The suppression reaches 31 points, and ``ACQ`` rejects chip rates below 256 per millisecond
       with ``BAD_ARGUMENT``.
     - ``acq_directed`` peak_window_at_511, stage_arithmetic_256; ``host_units`` test_acq;
       ``test_top_acq_errors``; ``test_top_acq`` AcqBand0Session (a 31-chip code at 279 chips
       per millisecond)
   * - CR-6
     - A ring disabled for fewer cycles than it had queued records wrote the rest after it was
       enabled again, so the outcome depended on a length that firmware cannot see. A re-enabled
       ring whose read index firmware left as it was stayed full.
     - medium
     - Records already issued are published. Queued records and records offered while the ring is
       disabled are dropped and counted in ``RING_DROP_COUNT``, and one ``RING_DISABLED`` event
       names the queued ones. The ring restarts from index 0 once its old writes are answered, and
       the enabling write clears ``RING_READ_INDEX``.
     - ``dma`` test_disable_* on every ring; ``host`` test_ring_drop_count,
       test_enable_clears_read_index; ``test_top_rings`` DisableOneCycle, DisableFewCycles,
       DisableManyCycles, DisableEventsRing, DisableKeepingReadIndex
   * - CR-7
     - The loop coefficient word, with a right shift only, was said to cap the PLL near 30 Hz and
       the FLL near 20 Hz.
     - low
     - Not reproduced: over PLL bandwidths of 1 to 50 Hz, FLL 1 to 30 Hz and DLL 0.05 to 5 Hz with
       dumps of 1 to 20 ms, the largest gain is 449 times below the word's limit and the smallest
       keeps a 19-bit mantissa. The conversion from bandwidth to coefficients is now specified.
     - ``loop_model`` wide_loops_close_and_hold (50 Hz PLL, 30 Hz FLL), pll_jitter_and_bit_exact;
       ``model`` test_coefficient_range
   * - CR-8
     - A ``CHAN_UPDATE`` of the carrier or code rate of a channel with a running loop held for one
       code period and was then overwritten from the old filter state.
     - high
     - The update's rates reach the loop engine with its tag, in order with the dumps. At the first
       dump of that tag the filter is reseeded from them, and rate writes of older dumps are dropped
       while the reseed waits.
     - ``loop_directed`` rate_update_reseeds_the_filter; ``test_top_aiding`` AidingHoldsLock;
       ``test_top_loop`` LoopUpdateAtCoincidence; ``test_top_loop_updates`` UpdatesWhileTracking
   * - CR-9
     - ``CODE_REFILL_MAX`` timed a refill only inside the code engine, 12 to 21 cycles at the top
       level where refills took up to 352 cycles end to end. The code engine's own maximum then
       stayed behind as logic with no reader.
     - medium
     - Each slice times its refills from its request to the window's arrival, and the correlator
       keeps the maximum over all slices. The code engine's maximum and the request time in its
       tags are removed.
     - ``corr_2x2`` test_refill_maximum; ``corr_refill_max``; ``host`` test_code_refill_max;
       ``test_top_refill`` RefillMaxUnderLoad; ``codeng`` test_full_load, test_held_weil_windows
   * - CR-10
     - The dispatcher counted a channel as applying its secondary code from the accepted search,
       the block model from the apply boundary, so they differed for a second search in between.
     - medium
     - The specification keeps the dispatcher's rule, and the model follows it.
     - ``host_units`` test_second_search_before_apply; ``model``
       test_secondary_applies_from_the_accepted_search; ``test_top_secondary``
       ApplyCountsFromTheSearch
   * - CR-11
     - The transform's ``in_exponent_i`` and ``in_bound_i`` had default values (15 and 17). An
       instance that left either port open elaborated with the default, slang passed it, and
       Verilator named no missing pin.
     - low
     - Neither port has a default, and both instances in az_acq connect them by name. Lint now
       fails an instance that leaves either port open, in Verilator and in slang.
     - ``make lint`` on the four builds (a copy of az_acq with ``in_bound_i`` left open, or
       connected to nothing, failed in both linters); ``acqfft_forward``, ``acqfft_inverse``
       (both ports driven on every frame)
   * - CR-12
     - The transform, its butterfly stage and its twiddle rotation each had saturation functions
       of their own at their own widths, and the output words were saturated by comparisons of
       their own. Four copies of one rule could drift apart, and none was tested at its limits.
     - low
     - One parameterized module, az_saturate, does every saturation of the transform: the raised
       input (37 to 20 bits), the butterfly results (22 to 20), the twiddle sums (23 to 20) and the
       output words (20 to 18). Its flag drives the frame and cover flags that the old functions
       fed. No result changes.
     - ``saturate`` (every pair of widths at its edge values, against Python arithmetic);
       ``acqfft_forward``, ``acqfft_inverse``, ``acq_model``, ``acq_directed`` (bit-exact as
       before); the equivalence checker proved the synthesized transform equal to the RTL from
       before and after the change, in both directions
   * - CR-13
     - A ``STOP``, or a ``BITSYNC`` or ``SECONDARY_SEARCH`` of a new generation, landed in the
       cycle in which a slot's deciding trellis step finished. The step wrote status, edge and
       signs, the abort then overwrote only the status, and the ``BITSYNC`` event read aborted
       with edge 7 and signs 0b010.
     - high
     - The abort also clears the edge and the sign word, so an aborted event carries edge 0 and
       sign word 0 as specified. An assertion checks every slot event that is not decided.
     - ``bsync_directed`` stop_meets_decision (stops in each cycle around the decision)
   * - CR-14
     - A ``STOP`` that arrived while the search's phase write waited for the correlator was
       ignored, so a stopped channel got a ``SECONDARY`` event reading found and applied. The
       specification did not cover the case.
     - medium
     - The write cannot be withdrawn and still completes, but the event reports aborted with
       applied 0. The specification states the outcome and that the correlator discards the write
       of a stopped or restarted channel. The block model lists a stop inside a search's pass and
       write as uncertain.
     - ``bsync_directed`` stop_meets_phase_write (ready held low, stop, then released)
   * - CR-15
     - A sequence gap aborted a slot at once, even after all of its maximum sums were formed or
       while a step that would have decided was in flight, so a finished result was thrown away.
       The block model, which decides at each sum, reported it.
     - medium
     - A gap is checked only while the slot still needs sums. The slot then takes no more dumps,
       the sums formed before the gap still run, and it ends aborted only if none of them decides.
     - ``bsync_directed`` gap_after_formed_sums (gap on the deciding step, after the maximum and
       after the minimum, against the model), sequence_gap_aborts; ``bsync_model``
       sequence_gap_aborts
   * - CR-16
     - The loop engine's pipeline stages were typed as numbers in az_loop and again in the filter
       (21, 33, 44 and 52) and the monitor (3 and 16). A change of the CORDIC latency or of one
       file's stages would have left the others reading the wrong cycle, and nothing tied the
       filter's sampling of its settings word to the second settings read.
     - low
     - The stages are in az_loop_pkg, derived from the CORDIC and monitor latencies, and the
       filter and monitor name their own stages from them. Assertions check that the monitor's
       output meets its job at ``AT_LOCK`` and that every job that runs the loop had its settings
       read at ``AT_SETTINGS_AGAIN``, the cycle before the filter takes them.
     - ``loop_directed``, ``loop_model`` (bit-exact as before, with the new assertions on)
   * - CR-17
     - Widths and stage indices were written as numbers where names existed or were needed
       (``cn0_o``, the dump length, window and threshold widths, the monitor's and filter's
       stages, the bit synchronizer's margin and ``sec_wr_word_i``). The filter and the multiplier
       carried no assertions, and az_loop held about 630 lines of logic, past the split at about
       600.
     - low
     - Every such width and stage is named in az_loop_pkg or az_bsync_pkg. The multiplier checks
       its product and the filter checks that a dump without the loop leaves the state unchanged.
       Job issue with its hazard window and rate credits moved to az_loop_issue, and lock and
       C/N0 publishing to az_loop_lock. No result changes.
     - ``loop_directed``, ``loop_model``, ``bsync_directed``, ``bsync_model``, ``full_verilator``
       test_top_full and test_top_loop_updates; ``make lint``; ``make elab``; ``make synth-unit
       UNIT=az_loop`` (the same cells and slacks as before); ``make pnr UNIT=az_loop`` now fails
       with 3 router DRC violations at one register file (see the layout document)
   * - CR-18
     - Dump losses set ``ERR_STATUS[4]`` and raise ``DUMP_LOST``. Firmware clears the bit, and the
       next loss comes within 65,536 cycles of the event. The loss set the bit again with no event,
       because the correlator raised the event at most once per hold-off period of 65,536 cycles
       instead of when the bit went from 0 to 1. While the bit stayed set, a loss after the
       hold-off raised a second event.
     - medium
     - The registers show ``ERR_STATUS[4]`` to the correlator, which raises the event only on a
       dump loss that finds the bit clear, the loss that sets it. A loss in the next cycle already
       finds the bit set. The hold-off timer is removed, and the block model raises the event by
       the same rule.
     - ``corr_2x2`` test_dump_lost_event (two losses in consecutive cycles give one event, three
       clears between losses give three more, and a clear in the cycle of a loss gives none),
       test_dump_fifo_full; ``host`` test_counters_and_sticky_bits; ``model``
       test_dump_lost_event_on_rise, test_loss_events_once_per_error_bit; ``test_top_dump_loss``
       DumpLossEvents (a second stall 68,900 cycles after the first loss, with the bit still set)
   * - CR-19
     - ``time_mark_i`` rises while the core is in reset and is still high at the release. The mark
       synchronizer and the edge register both restarted at 0, so the time base took the level
       for a rising edge and set ``IRQ_STATUS[6]`` with no edge after the reset.
     - low
     - The synchronizer and the edge register reset to 1, so a mark must be seen low after the
       reset before a rise is captured. The specification's Time base section gives the edge at
       which the mark is first sampled, the third after ``core_rst_ni`` rises.
     - ``test_top_reset_edges`` TimeMarkAcrossCoreReset (failed on the former RTL),
       TimeMarkRightAfterCoreReset (a mark first high at the third edge is not captured, and one
       first high at the fourth edge is)
   * - CR-20
     - A capture request is taken in the last core cycle in which the front-end reset is seen. The
       abort looked only at a capture already armed, and the reset was gone in the next cycle, so
       the job captured after the reset instead of ending with status 2.
     - low
     - A request taken while the reset is seen is aborted in the cycle it is taken, with the same
       abort pulse as an armed capture.
     - ``fe_capture`` test_request_in_last_reset_cycle (failed on the former RTL),
       test_front_end_held_in_reset
   * - CR-21
     - A front-end reset while a PPS edge waits for its phase, or while a pulse is high. The
       sequencer holds the slot phase at 0 in reset, so the waiting edge came after the
       realignment and the pulse stayed high through the reset, and the specification did not say
       what happens. An edge of phase 0 never waits, because it changes the output in the cycle
       in which its sample is taken.
     - low
     - None in the RTL. The behaviour follows from a time base that stops in the reset, and the
       specification's PPS section now states it.
     - ``test_top_timing`` PpsAcrossFrontEndReset (an edge of phase 12 cut five cycles into its
       slot rises at phase 12 of the first slot after the realignment, and a pulse of 40 samples
       stays high through a reset of over 80 samples and falls on its own sample)
   * - CR-22
     - ``CHAN_START`` of channel 5 with sample ``S`` already past, and ``BITSYNC`` of it right
       behind. The dispatcher counts the channel as active until the late start, so it took the
       bit sync, but the late start cleared only the correlator's armed flag. The slot waited for
       dumps that never came and kept ``CHAN_STATUS[7]`` set on the stopped channel, and a
       ``SECONDARY_SEARCH`` taken the same way held the single search, so every later search of
       any channel was rejected with ``QUEUE_FULL``. A ``CHAN_UPDATE`` or ``CHAN_LOOP`` taken the
       same way had no effect, which the specification did not say.
     - high
     - The late start reaches the bit synchronizer as a stop of its channel and generation when
       its event enters the events path. The bit synchronizer keeps the generation of each
       channel's last late start until a stop of the channel, so a bit sync or search of that run
       that arrives after the late start ends at once with status aborted. The specification
       states both, and that an update or loop setting of such a run has no effect.
     - ``test_top_late_start`` BitsyncBehindLateStart, SearchBehindLateStart,
       UpdateBehindLateStart; ``bsync_directed``
       late_start_aborts (a late start after the commands, before them and in their cycle, one of
       another run, and a run after a stop)
   * - CR-23
     - The events ring is full while channels 0 to 4 start late. ``LATE_START`` came from the
       correlator, whose events cannot wait, so the third and later ones were lost and only
       counted in ``EVENTS_LOST_COUNT``, although the specification names late starts neither
       among the events that cannot wait nor as lost. Firmware then never learns that those
       starts failed.
     - medium
     - Late starts are a source that waits, like the dispatcher's events, because each one names
       a command. The correlator sends them on an event output of their own, and a slice holds
       its decision while its event FIFO is full, so the channel stays active until the event can
       be queued. Dump losses keep their output, which cannot wait.
     - ``test_top_late_start`` LateStartsWithEventsHeld; ``corr_2x2`` test_late_starts_held (8
       late starts with the output held, armed channels while held, all 8 events after release);
       ``dma`` test_events_lost_and_waiting_sources
   * - CR-24
     - With samples flowing and a capture running, ``fe_rst_ni`` falls in the last core cycle of a
       slot, 13 times at each core-cycle phase of the slot. The raw reset cleared the sample FIFO's
       read side and raised the core's view of the reset between core edges, so at the next slot
       start the sequencer found the FIFO empty. That reset raised two
       ``SAMPLE_DISCONTINUITY`` events (word 1 0x2, then 0x1) and ``DISCONTINUITY_COUNT`` read 14.
       Core registers that the front-end reset does not clear (sequencer, DC accumulators,
       capture abort, time-mark gate) sampled signals that changed between their edges.
     - medium
     - Each side of the sample FIFO takes only its own domain's synchronized reset and sees the
       other side's hold through two flops of its own clock, clearing itself at its own edges and
       masking its outputs from the edge at which the hold arrives. The core's view of the
       front-end reset is that synchronizer's output. The sequencer drops a discontinuity found
       in a cycle that sees the reset.
     - ``test_top_reset_phases`` FrontEndResetEachSlotPhase (failed on the former RTL);
       ``wrap_async_fifo`` write_reset_phases_read_fast, read_reset_phases_read_fast (every
       output changes only at its own clock's edges; failed on the former RTL with the bench
       adapted to its ports);
       ``fe_capture`` test_request_in_last_reset_cycle, test_reset_meets_discontinuity
   * - CR-25
     - A core reset in mid-traffic cleared the FIFO's write side between front-end edges, where
       the refused-push mark read its full flag and level, and a side's own reset moved its Gray
       pointer and write address between edges, so the other side's synchronizers and the storage
       saw them change beside the reset rather than at a clock edge.
     - medium
     - A reset that crosses through synchronizers alone can be shorter than the other side's
       period, so a side stays held after its reset until the other side echoes that it has
       cleared its pointer, and a reset of any length reaches both sides. The pointers have no asynchronous
       reset and are cleared at their own clock's edges while the side is held.
     - ``test_top_reset_phases`` ShortCoreResets (core resets of 1 to 12 cycles);
       ``wrap_async_fifo`` one_edge_read_reset, one_edge_write_reset,
       overlapping_resets_read_fast, overlapping_resets_write_fast
   * - CR-26
     - ``CHAN_CODE`` of an m-sequence (LFSR, A stages 10, taps 0x204, initial 0x3FF, length 1,023)
       with B enable 0 and B stages 0, 1, 18 or 31, then ``CHAN_START``. Both were accepted and
       the dumps were exact, but a setup assertion of the code engine required B stages 2 to 17
       for every LFSR setup and stopped the simulation.
     - low
     - The assertion checks B stages only with B enable, as the dispatcher does. No other setup
       or argument assertion of any unit is stricter than the dispatcher's checks.
     - ``test_top_codes`` UnreadBStages (failed on the former RTL); ``codeng_stages``
       test_b_stages_without_b (failed on the former RTL)
   * - CR-27
     - The read pointer is launched in the core clock and changes in every core cycle while the
       sequencer flushes, but its crossing was bounded by the front-end period (24,440 ps), so up
       to 13 successive values could be in flight and the write side could take a mixture that
       is none of them.
     - medium
     - Both pointers and the handshake flags are bounded by the core period. The layout report
       fails on any crossing endpoint with a slack of the core period or more, which only a looser
       bound gives.
     - ``make pnr UNIT=az_fe`` (the check found the five read pointer bits at both corners on the
       former constraints)
   * - KI-1
     - A capture that met a sample discontinuity (the front-end FIFO empty at a slot or full at a
       push) joined the samples from both sides of the gap into one snapshot, and the job searched
       it as if it were whole.
     - high
     - A discontinuity of the FIFO while a capture is requested or running ends the job with the
       new status 3 and its ``ACQ_DONE``, as a front-end reset does with status 2. No snapshot is
       held afterwards, and the next job runs. A discontinuity outside a capture changes nothing.
     - ``acq_directed`` discontinuity_in_capture (records against the model); ``fe_capture``
       test_discontinuity_mid_capture, test_discontinuity_fifo_full,
       test_discontinuity_outside_capture; ``model`` test_sample_discontinuity_in_capture;
       ``test_top_acq`` AcqBand0Session (pauses of the front-end clock while a capture waits for
       its start count and in a running capture, with a capture queued behind it that then holds
       a whole snapshot)
   * - KI-2
     - ``make pnr UNIT=az_acq_feed`` missed setup by 62.4 ps at the slow corner, from the input
       ``capture_abort_i`` into the capture count's enables, because the hold buffers that the fast
       corner needs on that input also lie on the slow path.
     - medium
     - The feed registers the abort and stops the capture a cycle later. The front end sends no
       sample after its abort, which an assertion in the feed checks.
     - ``make pnr UNIT=az_acq_feed`` (passes at both corners, proved equal); ``acq_directed``
       front_end_reset_in_capture, discontinuity_in_capture
   * - KI-3
     - From Verilator's random initial state the front-end rows reported assertions of the sample
       FIFO at its first clock edges. The FIFO was reset from the front end's own reset
       synchronizer and the synchronized core reset, and a synchronizer output that started low
       gave the FIFO's ``always_ff`` blocks no reset edge. Silicon resets either form, because a
       flop's asynchronous reset acts on its level. The simulator's random two-state start did not
       show it.
     - low
     - Each side of the sample FIFO takes its own domain's synchronized reset with no logic in
       between, and that synchronizer takes its reset from a port, so each side is held from the
       moment the port asserts. The front-end and wrapper testbenches write clocks low and resets
       high before the first evaluation, and the wrapper testbenches start their clocks 1 ns after
       the resets assert.
     - ``fe_phase0_verilator`` (Verilator's random initial state on seed 1 in ``make test``,
       which fails on the former wiring with an assertion of the sample FIFO);
       ``wrap_async_fifo_verilator`` (the FIFO alone from the same start); ``make pnr UNIT=az_fe``
       (the reset crossings fall under the synchronizer exceptions, no constraint gap)
   * - KI-4
     - ``CHAN_STOP`` of a channel that holds no staged code since reset. The dispatcher formed the
       code engine's teardown with the channel's code RAM word as its code fields, and that word is
       unwritten or left from before the reset. From X the teardown's fields and the code engine's
       slew count were unknown, and every command that named such a channel put X into the
       dispatcher's code register. Another channel's code state was never at risk, because a
       teardown only clears its own channel's live bit and issues no pass.
     - low
     - The dispatcher takes a code RAM word only from a channel that holds a staged code, and a
       stop takes none, so a teardown carries its channel and generation with zero code fields.
       The code engine loads its slew count from a setup only. Assertions check that every code
       engine command leaves the dispatcher known and that the engine's command state stays known.
     - ``host`` test_dispatch::test_stop_without_staged_code (fails on the former RTL, from X and
       from Verilator's random start)
   * - KI-5
     - ``EPOCH`` or ``PPS`` whose first sample is ``SAMPLE_COUNT`` + 1 while the slot sequencer is
       not running, or 0 or 1 before the first sample. The dispatcher rejects it, although such a
       sample fires unless the sequencer starts within two cycles after the dispatcher reads the
       count, and a first sample of 1 before the first sample always fires.
     - low
     - None in the RTL. A stopped sequencer can start in any cycle and the dispatcher cannot tell
       which, so the next sample can fall to the old schedule, while every accepted first sample
       must fire. ``SAMPLE_COUNT`` reads 0 before the first sample as it does after sample 0, so
       the same rule rejects 1. The specification's ``EPOCH`` section now states both, and the
       model follows it.
     - ``host`` test_dispatch::test_schedule_first_sample_rule, test_schedule_before_first_sample;
       ``model`` test_model_block::test_time_base_before_first_sample
   * - KI-6
     - A capture request is taken while the front-end reset is seen, in the four core cycles after
       the previous capture's last input sample. The request ends at once, and its abort also drops
       the last snapshot sample of the capture ahead, which is still in the front end's pipeline.
     - low
     - None in the RTL. The acquisition engine requests a capture only after the previous one has
       ended, and it searches a completed snapshot before the next job, so the next request comes
       at least 8,192 cycles after the last input sample. The specification (Snapshot capture)
       states the rule, and an assertion on each side of the capture port checks it.
     - ``reset_request_after_capture_drained`` in every row that contains az_fe, and
       ``request_after_capture_end`` in every row that contains az_acq (each seen to fire on a
       planted violation in a copy); ``fe_capture`` test_capture_past_start_back_to_back (a request
       taken in the cycle after the last input sample, with no reset)
   * - KI-7
     - A core reset alone while the sample FIFO is full and refuses pushes. The front end took the
       mark of a refused push from the FIFO's full flag, which is also high while the write side is
       held in reset and in its first cycle after, so after every reset of either domain the first
       sample pushed carried the mark. Only the alignment, which does not read the mark of the
       sample that starts a run, kept it from raising a discontinuity.
     - low
     - The front end marks a push only when the FIFO's write level is full, which it never is in
       reset, so either reset clears a mark that no sample has taken. The core reset reaches it
       through the FIFO's reset handshake. An assertion checks that the first run after a core
       reset starts on an unmarked sample.
     - ``fe_full`` test_core_reset_after_refused_pushes and test_marked_sample_discarded (both
       fail on the former RTL, as does ``first_run_starts_unmarked``)
   * - KI-8
     - Every channel runs a 2-chip code near half a chip per sample, so each closes a dump every 4
       or 5 samples, and the slice dump FIFOs are full. A slice kept one loss flag per context, so
       a second loss of a context while its first waited for the report (up to 104 cycles) was
       never counted in ``CHAN_LOSS``. The report carried the channel's generation at the time of
       the report, so a ``DUMP_LOST`` for a loss just before a restart named the new run.
     - medium
     - Each context keeps a 3-bit count of its waiting losses and the generation of the first. A
       report carries both, and ``CHAN_LOSS`` adds the count and saturates. One run's boundaries
       are at least 4 samples apart (a code of at least 2 chips, below half a chip per sample), a
       report leaves at most 104 cycles (8 slots) after the first loss it counts, and a restarted
       run closes no dump before the second slot after the stop's slot, so a report counts at most
       three losses. An assertion checks that the count never saturates. The specification states
       how waiting losses are reported and bounds the wait.
     - ``corr_full`` test_losses_close_together (fails on the former RTL); ``host``
       test_counters_and_sticky_bits (reports of 3 and 7 losses, one past the limit);
       ``model`` test_dump_losses_close_together
   * - KI-9
     - The 13 contexts of a slice lose dumps one at a time. The loss of context 4 is reported in
       the first cycle of the next slot, and its ``DUMP_LOST`` took the sample count from a
       register written at the end of that cycle, so it carried the previous slot's count.
     - low
     - In the cycle of a slot's token the event takes the count from the token itself. The
       specification states that a slot's count holds from its first cycle.
     - ``corr_meas_loss`` test_dump_lost_at_slot_start (fails on the former RTL; an event in each
       of the 13 cycles of the slot)
   * - TR-1
     - An ``EPOCH`` whose first sample ``E`` is the next one reaches the time base on the last cycle
       of a slot. The epoch match was registered a cycle ahead from the old schedule, so ``E`` was
       never marked. Next to an epoch of the old schedule, that sample was marked as epoch 0 of the
       new one and ``E`` skipped, and on the slot start itself the sample was marked without an
       ``EPOCH`` event. The dispatcher also judged ``E`` against a count taken up to three cycles
       before the setting arrived, so an accepted ``E`` could already lie behind the count.
     - high
     - A setting decides every sample from the cycle it arrives in, and its match bypasses the
       schedule registers. Every marked sample raises its event. The dispatcher judges ``E``
       against the last sample that the old schedule decides, from the slot phase at its reading
       of the count, as the specification's ``EPOCH`` section states.
     - ``time_schedules`` test_epoch_first_is_next_sample, test_epoch_replaced_next_to_old_epoch,
       test_settings_on_first_slot_start; ``host`` test_dispatch::test_schedule_first_sample_rule,
       test_schedule_first_sample_fires
   * - TR-2
     - A ``PPS`` whose first sample ``P`` is the next one reaches the time base on the last cycle of
       a slot. The rise match came from the old schedule, so ``pps_o`` never rose.
     - high
     - The rise match bypasses the schedule registers as in TR-1, and ``P`` is judged like ``E``.
     - ``time_schedules`` test_pps_first_is_next_sample, test_settings_on_first_slot_start
   * - TR-3
     - ``PPS`` with phase 12 and a width of one sample. The fall match needed ``pps_o`` already
       high, which it was not yet when the next sample was compared, so the pulse stayed high for
       period + 1 samples and every second rise was lost.
     - high
     - The fall match waits for the taken rise instead of the output level.
     - ``time_schedules`` test_pps_width_every_phase
   * - TR-4
     - The core clock stops until the sample FIFO refuses pushes. The sample marked by the refused
       push was presented at its slot start, counted and correlated, so every later sample was
       numbered one higher than the specification gives.
     - medium
     - The slot sequencer discards the marked sample and only realigns on its slot start.
     - ``fe_full`` test_marked_sample_discarded; ``test_top_timing`` CoreClockPaused,
       FullFifoValidSamples
   * - TR-5
     - A ``PPS`` command during a pulse, or one whose ``P`` already lies behind the count. The
       specification did not say whether the pulse is cut or whether such a ``P`` ever fires (it
       never did).
     - low
     - A ``PPS`` command cuts a pulse in progress and drops an armed edge of the old schedule, and
       a ``P`` behind the count is rejected with ``BAD_ARGUMENT``, as the specification's ``PPS``
       section states. The model does the same.
     - ``time_schedules`` test_pps_command_cuts_pulse; ``host``
       test_dispatch::test_schedule_first_sample_rule; ``model``
       test_model_block::test_pps_command_cuts_pulse, test_time_base_first_samples
   * - TR-6
     - The Gray pointers and the word of the sample FIFO were false paths, so after layout nothing
       bounded the skew between pointer bits or the word against the pointer that covers it.
     - medium
     - They are bounded by the core period (CR-27), with clock latency left out and no hold
       check. Only the reset ports into their reset synchronizers stay cut. The layout report
       times each direction of the crossing.
     - ``make pnr UNIT=az_fe PNR_CORES=2`` (crossings met at both corners, no constraint gap)
   * - TR-7
     - A slice whose measurement FIFO stays full while every context latches on each sample loses
       measurements faster than the loss port reports them. Its pending count stopped at 65,535,
       the further losses were dropped, and the count then drained into ``MEAS_LOST_COUNT``, which
       read fewer losses than occurred.
     - medium
     - A loss that finds the pending count full sets an overflow flag. The slice reports it as a
       loss of its own kind, which sets ``MEAS_LOST_COUNT`` to 0xFFFF_FFFF, and restarts its count.
     - ``corr_meas_loss`` test_pending_count_saturates (a 4-bit pending count, which failed on the
       former RTL with 172 reports for 285 losses); ``host`` test_counters_and_sticky_bits
   * - TR-8
     - The code engine shares its context RAM port and its response register by cycle parity,
       which holds only while the LFSR jump has an even number of stages. ``STEPS_PER_STAGE`` of
       32 (one stage) puts every write-back on an issue slot.
     - low
     - Elaboration fails with an error for a stage count that is not even.
     - ``make lint`` and ``make elab`` (the shipped value of 4 elaborates)
   * - TR-9
     - A refill is accepted only while Weil credits remain, so LFSR channels wait behind Weil
       windows held in az_weil.
     - low
     - None needed. Window reads have priority on the code RAM, so az_weil returns a credit at
       least every five cycles, and the coupling is now stated in the specification.
     - ``weil`` test_lfsr_behind_weil_windows (LFSR refills raised behind 101 Weil requests
       during a build, worst latency 311 cycles against 1,456)
   * - TR-10
     - The toggle pulse synchronizer gave a spurious pulse when one side was reset alone with the
       toggle at 1, and no unit used it.
     - low
     - The module, its test row and its mentions were removed.
     - ``make lint`` and ``make elab``
   * - HR-1
     - ``CHAN_STOP`` of channel 17 and then ``CHAN_START`` of it, pushed back to back. The
       correlator holds the stop until the context's next slot, up to two slots, but the dispatcher
       waited four cycles after handing it over, so the start found the channel still active and
       was rejected with ``CHANNEL_BUSY``. For the same reason ``CHAN_UPDATE``, ``CHAN_LOOP`` and
       ``BITSYNC`` right behind a stop were accepted for the dying channel (a bit-sync slot that
       never ends), a code load into its slots was refused with ``SLOT_IN_USE``, and a second
       ``CHAN_START`` behind one that the correlator still held was accepted.
     - high
     - The dispatcher ends a ``CHAN_STOP`` only once the correlator's status shows the channel
       stopped, and a ``CHAN_START`` only once the status carries the new generation, so the next
       command checks the channel as the correlator will run it.
     - ``test_top_host`` StopThenStart; ``host_units`` test_commands_behind_stop (the correlator
       stub shows a stop or a start 60 cycles late: restart, update, loop, bit sync and code load
       behind a stop, and a second start behind a held one)
   * - HR-2
     - A ring runs with base B. Firmware writes a new base, or a smaller size with the enable bit
       set. The next record went to the new base, and the smaller size stalled the running ring,
       although the specification takes base, size and copy offset when the ring starts.
     - medium
     - The ring takes base, size and copy offset in the cycle it starts and issues its first
       record three cycles later, once the address arithmetic has settled. The write-index copies
       of records still publishing after a disable keep the address of their own session.
     - ``dma`` test_ring_base_taken_at_start, test_ring_size_taken_at_start
   * - HR-3
     - The dump ring fills, copies are lost and ``DUMP_COPY_LOST`` is raised. Firmware drains the
       ring but leaves ``ERR_STATUS[5]`` set, and the ring fills again. A second ``DUMP_COPY_LOST``
       was raised, because any successfully written dump rearmed the event.
     - low
     - The registers show ``ERR_STATUS[5]`` to the ring writer, which raises the event only on a
       loss that finds the bit clear, the loss that sets it.
     - ``dma`` test_dump_copy_lost_once_per_error_bit, test_dump_copy_dropped; ``host``
       test_counters_and_sticky_bits; ``test_top_dump_loss`` DumpLossEvents
   * - TR-11
     - A window request is offered to the code RAM in the first cycle after reset. The request is
       dropped because the unit is not yet running, but ``window_req_ready_o`` comes from the
       request FIFO and is high, so the requester counts it as taken and its refill never returns.
     - low
     - The ready output is gated by the running flag like the request, and an assertion checks
       that no request is taken while the unit is not running.
     - ``weil`` test_window_request_at_reset_end (a request held through reset is taken in the
       second cycle after it and answered exactly once)
   * - TR-12
     - A job waits in the queue while a long ``CODE_LOAD`` into other slots runs, and it starts its
       spectrum pass during the load. The code RAM flagged a write only in the cycle it took the
       command, so the new entry stayed valid, while the specification said that every write
       invalidates the Weil and memory entries, including one being built.
     - low
     - The code RAM holds its write flag from the cycle after it takes a load or build until the
       cycle after its last word, and the acquisition engine drops every Weil and memory entry
       while the flag is high, including one whose pass starts under it. The specification states
       that window, and the model drops an entry whose pass overlaps a write.
     - ``weil`` test_legendre_tables, test_memory_codes (every weil test checks that the flag
       rises once per command and falls only with its done pulse);
       ``acq_directed`` cache_invalidation_while_writing, cache_invalidation; ``model``
       test_spectrum_cache_and_saturated_frames
