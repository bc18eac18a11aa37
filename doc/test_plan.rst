Test plan
#########

Every test is self-checking. Expected values come from the transaction model in ``dv/model/azmodel``
or from an independent library (galois for LFSR sequences, primitive polynomials and Legendre
symbols, NumPy and SciPy for statistics), never from the RTL. The model itself is tested against
those libraries and against a slow per-sample reference written directly from
``doc/interface.rst``. You run every row of ``dv/tests.txt`` with ``make test``. Rows run with seed 1
and assertions on, and tests that are expected to fail are listed in ``dv/known_issues.txt`` with
their reason.

Unit tests
==========

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Rows
     - What they check
   * - ``wrap_async_fifo``
     - Asynchronous FIFO with the read clock 13 times the write clock, as in the front end, and with
       the write clock 13 times the read clock. Throughout every test, each output must change only
       at a rising edge of its own side's clock or when its own side's reset asserts, except that
       ``rd_data_o`` may change while ``rd_empty_o`` is high. ``traffic_read_fast`` and
       ``traffic_write_fast`` check random traffic against a Python queue for order, content, both
       levels, full and empty, and a word must count on the read side by the third read edge after
       its push. ``write_reset_phases_read_fast``, ``read_reset_phases_read_fast``,
       ``write_reset_phases_write_fast`` and ``read_reset_phases_write_fast`` assert each reset
       alone in mid-traffic in each of the 13 fast cycles of a slow period, and release it one edge
       later, just before, at or just after the round trip, or long after it. The other side must
       clear at exactly its second edge after the assertion. The reset side must stay held until
       its first edge after both its release and its second edge after the other side's clearing
       edge, and the other side must leave its clear two of its own edges later, so that after a
       long write reset the first push is taken at the second write edge after the release. The
       first push and pop must come at the first chance, and no word pushed before the reset may
       come out after it. ``one_edge_read_reset`` and ``one_edge_write_reset`` hold the fast side's
       reset over a single one of its edges. ``overlapping_resets_read_fast`` and
       ``overlapping_resets_write_fast`` assert both resets together and overlapping in both
       orders, nested and staggered. Each side must then be clear while its own reset is asserted,
       and from its second edge after the other side's assertion to its second edge after the other
       side's earliest exit, and the FIFO must resume with correct data
   * - ``wrap_*``
     - Synchronous and RAM-backed FIFOs, skid buffer, RAM and register-file wrappers against a
       Python memory, macro selection
   * - ``fe_phase0``, ``fe_phase_mid``, ``fe_phase_end``, ``fe_jitter``
     - Front end and time base on three bands: every sample reaches its slot in order, the
       sample-to-slot delay at three clock phases and under 150 ps of front-end jitter, random
       invalid samples, DC removal of each band alone or with others against the specified
       recurrence, sample counts and the PPS edge
   * - ``fe_phase0_verilator``, ``wrap_async_fifo_verilator``
     - The same front-end and asynchronous FIFO tests in Verilator, from its random initial state,
       which gives every synchronizer a random start value. The front-end row fails on the former
       reset wiring of the sample FIFO, which the simulator's random two-state start did not show.
       The FIFO row tests the FIFO alone, so it cannot see how the front end wires its resets
   * - ``fe_agc``
     - AGC statistics of each of the three bands: the magnitude sum and the saturated count of
       every complete window of valid samples, with invalid samples left out
   * - ``time_epoch``
     - The epoch schedule of the time base: epochs on E + kN, their numbers from 0 after each
       ``EPOCH``, their counts and events, and a stop with N = 0
   * - ``fe_full``
     - A sample FIFO that refuses pushes while the core clock stands still: one discontinuity, and
       the sample taken after the refused pushes is discarded at its slot start. A core reset alone
       while the FIFO refuses pushes: no sample after the reset is marked, the first run raises no
       discontinuity, and it presents every sample taken after the reset, each at the slot that the
       model gives for its front-end edge
   * - ``time_schedules``
     - An ``EPOCH`` or ``PPS`` command that reaches the time base on the last cycle of a slot or on
       its start, next to its own first sample or to an epoch of the old schedule, the PPS pulse
       width at every slot phase, and a ``PPS`` command that cuts a pulse in progress or drops an
       armed edge
   * - ``codeng``
     - LFSR codes of degree 2 to 17 against galois and the model, GPS C/A PRNs 1 to 8, truncated
       and short-cycled codes, codes of 2 to 31 chips, slews, setup and teardown with refills in
       flight, 105 requesters at full load with the refill latency, the secondary-code RAM, reset
       in traffic
   * - ``codeng_stages``
     - Tap and initial-state bits above a register's stage count, which must not change a chip of
       Gold or single-register codes. Single-register codes with B enable 0 and B stages 0, 1, 18
       and 31 must be set up with no assertion and give the chips of galois's A register alone
   * - ``corr_2x2``, ``corr_full``, ``corr_fullscale``
     - Correlator dumps and measurements bit-exact against the channel model, with channels on
       each of the three bands: every spacing, BOC,
       secondary codes, multi-period dumps, updates inside a dump, two updates that reach one
       boundary with their fields merged, an update written in the cycle of its boundary's apply,
       loop rate writes, secondary phase writes (also one of a stopped or restarted channel, and one
       cleared by a stop), stop and restart with a refill in flight, a stop
       just after a boundary, the same stop with the next start right behind it, epochs, late start,
       late starts held while their event output is held (the channel stays armed and no event is
       lost), full dump FIFOs, ``DUMP_LOST`` once per rise of ``ERR_STATUS[4]`` (two losses in
       consecutive cycles, clears between losses and one in the cycle of a loss, with the bit
       modeled as the register file sets and clears it), a smoke test at 8 slices of 13 contexts,
       and one 20 ms dump of full-scale input whose sums must be exact. In ``corr_full``
       ``test_losses_close_together`` (which fails on the former RTL) every channel of the full size
       loses the dumps of a 2-chip code near half a chip per sample. The loss reports must count
       each dump that the model closes and that never arrives and carry the generation of the first
       loss they count, also for two channels restarted between a loss and its report. Each must
       come within 124 cycles of the start of its first loss's boundary slot, and some must count
       two losses of one context
   * - ``corr_refill_max``
     - The correlator's refill maximum at the limits of its field: a refill that wraps the slice's
       cycle count and one that saturates at 0xFFFF
   * - ``corr_meas_loss``
     - The measurement-loss report of the slices at 2 slices of 13 contexts, built with a 4-bit
       pending count (``MEAS_LOSS_COUNT_W=4``) so that it fills within twelve epochs instead of the
       65,535 losses of the shipped width: a group of epochs that must overflow a slice saturates
       ``MEAS_LOST_COUNT``, and a later group counts exactly. At the same size,
       ``test_dump_lost_at_slot_start`` (fails on the former RTL) has the 13 contexts of a slice lose
       dumps alone while ``ERR_STATUS[4]`` is cleared in every slot, so that a ``DUMP_LOST`` is
       raised in each of the 13 cycles of the slot, and each must carry the sample count of its slot
   * - ``host``, ``host_nb1``
     - Register reset values and access types, strobes, latching reads, counters with a clearing
       read in the same cycle, a read and a write of one register offered at offsets of up to three
       cycles, a slice's measurement-loss overflow, dump-loss reports that count several losses,
       also past the 16-bit limit of ``CHAN_LOSS``, W1C against a new set,
       interrupts, the command FIFO, write address and data offered independently, each ring's
       ``RING_DROP_COUNT`` with drops on one ring at a time, every dispatcher check and rejection
       against stubbed units, the teardown of a stop of a channel without a staged code, the
       first sample of ``EPOCH`` and ``PPS`` at every slot phase, before the first sample and
       against running slots, and reserved argument bits (``test_reserved_*``, one test an opcode).
       Each case of an opcode, accepted or rejected, is pushed twice from a fresh reset, once as
       the model's encoder writes it and once with every bit that no field names set, unused
       words included. Both runs must raise the block model's events and give the same events,
       register reads and unit commands. On band fields: ``FE_CTRL`` bits and band registers of bands that
       the build lacks reading 0, band 2's registers at their own addresses with the ring drop
       counts left intact by their reads, the split band of ``CHAN_START`` on every band, band 3
       and each band the build lacks rejected with ``UNIT_ABSENT`` in the check order, and a band-0
       start at 1/8 chip, which sets ARG0[9], kept on band 0
   * - ``host_verilator``
     - The drop counts with drops on one ring at a time, run in Verilator as well, because the long
       top-level tests run there and rely on its reading of the register block's assertions
   * - ``dma``
     - Every record layout, ring wrap, full and recovery, dropped dump copies with one
       ``DUMP_COPY_LOST`` for each setting of ``ERR_STATUS[5]``, base and size taken at the ring's
       start, SLVERR and DECERR in mid-record, the events ring failing without an event, publication
       order under backpressure, 8 writes outstanding, 4 KB boundaries, coalescing (with a record
       published in the cycle in which the timeout fires), the read path, lost events (a storm of
       more than 1,000 counted in full) while the sources that wait, late starts among them, hold
       theirs, the block's own ring errors lost at a full events ring, throughput at 25%
       write-ready, reset in mid-burst, disabled rings, and a read index written at each cycle
       around the publication that fills a ring
   * - ``model``
     - The named bits of every opcode's argument words against the field tables of the interface
       specification, and the model against galois, Golomb's properties, Gold correlation, Legendre
       symbols, Weil windows at the insertion and the Legendre wrap, the bit-sync worked sequence,
       the all-ones stream, trellis against exhaustive search for up to 10 bits, loss events once
       per setting of their error bit, two lost dumps 4 samples apart counted twice and a loss
       before a restart raising its event with the old generation, the 27 dB-Hz bit-sync target,
       the thermal-noise PLL jitter, and acquisition detection against the noncentral chi-square
       law
   * - ``acqfft_forward``, ``acqfft_inverse``
     - The transform in both directions against NumPy's FFT and bit-exact against a model of the
       transform arithmetic: random, tone, impulse, constant full-scale and small inputs with their
       smallest bounds, and two frames that break a bound, nine frames back to back from the first
       frame after reset, idle cycles between points, random bounds on the steps that must ignore
       them, and a reset in mid-frame. Every frame's exponent and saturation flag are checked, and
       the quantization SNR of every frame that keeps its bounds is printed and must reach 55 dB
   * - ``saturate``
     - The transforms' saturation at each pair of widths that they use (37, 22 and 23 bits to 20,
       and 20 to 18): the largest value that fits, one above, the most negative, one below, the
       input's own ends and random values, against Python arithmetic
   * - ``acq_model``
     - 20 captured snapshots searched bit-exact against the model in every record field, a 1,023-chip
       code at 8 samples per chip, coh 2 at -9,500 Hz, coh x noncoh = 16, a peak at the circular
       wrap, two signals in one bin, the held snapshot (other band, too few milliseconds), a job
       rejected at start, the full queue, a reset in mid-job, and a memory code's cached spectrum
       reused, then fetched again after a code RAM write between jobs and after one at the start of
       its spectrum pass
   * - ``acq_directed``, ``acq_directed_budget``
     - Queue level and ``QUEUE_FULL``, rejection at start, segments and bins exactly 8,192 cycles
       apart, back-to-back jobs, cache hit and invalidation, reset in mid-job, captures ended by a
       front-end reset or a sample discontinuity with jobs queued behind them, each stage's
       arithmetic, a full-scale input whose product clips and the record's count of saturated
       frames, and the 41-bin, coh 1, noncoh 10 search time in an SV harness
   * - ``weil``
     - Legendre tables against galois at the lowest and highest slots (10,223 and 16,381 among
       them), Weil windows of prime 10,223 across the insertion, both Legendre wraps and the code
       wrap, windows that read five code RAM words at the Legendre wrap of primes 67, 131 and 4,099,
       memory codes under load backpressure, read errors, the acquisition code port for LFSR,
       Weil and memory codes, a restart with a Weil refill in flight, 104 Weil channels at 10.23 Mcps
       during a build and a load with the worst refill latency, LFSR refills raised behind 101
       Weil requests during a build, and a reset in mid-build
   * - ``loop_directed``
     - Rates before settings, short dumps skipped, the tag rule, generation discard, lock events and
       C/N0, every dump taken at full rate, queue-full losses, reset in mid-traffic and rate-port
       backpressure
   * - ``loop_model``
     - The engine closed against the model's correlators and bit-exact against the model's loop: PLL
       jitter at 35 dB-Hz, 15 Hz and 1 ms dumps against the thermal-noise formula, FLL pull-in, a
       third-order loop on a Doppler ramp, the DLL on a code-rate offset, C/N0 and lock events,
       the C/N0 bias of data channels at 27, 35 and 45 dB-Hz against the window's formula applied
       to the tracked signal with fresh noise (cn0_bias_of_data_channels), tags, generations, stops,
       bursts and reset
   * - ``bsync_directed``, ``bsync_model``
     - The worked sequence, constant streams undecided, the trellis against exhaustive search for up
       to 10 bits, seeded 27 dB-Hz trials bit-exact against the model (all 500 under ``make
       bsync-trials``), stops, and bit syncs and searches of the next run, in each cycle around
       a decision, a stop while a phase write waits,
       sequence gaps (also after the sums that decide or end the run), the 32 slots, the first-dump
       rule, the secondary search and its apply, the search's first-dump and sequence rules, its
       event held by the receiver and a stop during its pass, a late start that reaches the slots
       and the search after their command, before it and in its cycle, and one of another run, a
       dump every cycle, and reset in traffic
   * - ``host_units``, ``host_units_nb1``
     - The dispatcher's loop, code RAM, acquisition and bit-sync commands against testbench models
       of the units: checks in order, waits, slot in use, the remainder check of ACQ, its split band
       on every band of the build with the capture flag beside it, band 3 and absent bands
       rejected, commands right
       behind a stop or a start that the correlator shows late (a secondary search and a secondary
       load among them, with the rejection events compared with the block model's dispatcher),
       a reset in mid-command, and the reserved argument bits of ``test_reserved_*`` with every
       unit built
   * - ``fe_capture``
     - The snapshot capture bit-exact against the model from the next sample, a future start, a past
       start, two requests back to back, a capture of band 2, a reset in mid-capture, front-end resets and sample
       discontinuities (FIFO empty and FIFO full) in mid-capture and while a request waits,
       discontinuities outside a capture, a front-end reset asserted at each cycle around a
       discontinuity in one capture, and a request taken in the last core cycle that sees a
       front-end reset, which must end with a reset abort

The two assertions that guard the trellis state of az_bsync_trellis were each seen to fire in row
``bsync_directed`` on a copy of the RTL with a planted fault, while the unchanged RTL passes.
``state_written_before_read`` fired when the copy of az_bsync released a slot as soon as its sum
entered the trellis, so that the slot's next sum read its state two cycles before the previous step
wrote it back. ``one_step_per_slot`` fired, and ``state_written_before_read`` did not, when the copy
released the slot two cycles after its sum entered, so that the next sum read the written state but
entered before the previous result was out.

The capture port's two assertions were each seen to fire on a planted violation in a copy, run by
hand. ``reset_request_after_capture_drained`` fired in a copy of row ``fe_capture`` whose bench took
a request with the front-end reset asserted one to four cycles after the cycle that took a capture's
last input sample, and each time the capture lost its last snapshot sample. At five and six cycles
it did not fire and the capture was whole. ``request_after_capture_end`` fired in ``acq_directed``
test front_end_reset_in_capture, run on a copy of az_acq that kept its capture request up while its
capture ran.

``first_run_starts_unmarked`` in az_fe fires in row ``fe_full`` on the former RTL, which marked the
first sample after every reset, and the unchanged RTL passes.

Top-level tests
===============

The top-level modules run on ``az_tb`` in the rows of ``dv/tests.txt``. Row ``full`` runs the smoke,
host, reset, refill and random modules in the simulator, and row ``full_verilator`` runs the other
long modules in Verilator. Rows ``nb1``, ``nb2``, ``noweil`` and ``noloop`` run the smoke test on the
reduced builds, ``noweil_codes`` runs ``test_top_codes`` without az_weil, and ``noloop_firmware`` runs
``test_top_firmware`` without az_loop.

The full top level simulates slowly, so the top-level tests spend no core cycles that their checks
do not need. A channel's start sample is named only as far ahead as its preparation in the interface
specification (section CHAN_START) needs, and a test that starts many channels pushes all their codes
before their starts, so that few argument registers change between pushes. A test waits for the
records that it checks, such as the dumps that closed before a sample count or a lock event, rather
than for a fixed time, and fails when they have not arrived within a set limit.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Module
     - What it checks
   * - ``test_top_smoke``
     - ``Smoke`` identifies the build from every field of ``CONFIG``, whose band count must equal
       the build's, and tracks one channel on each band bit-exact against the model, with a dump
       for every code period. The band-0 channel runs at 1/8-chip spacing, so its ``CHAN_START``
       sets ``ARG0[9]`` beside the low band bit, as two-band firmware writes it. ``CHAN_START``
       and ``ACQ`` on every band from the build's count to band 3 must be rejected with
       ``UNIT_ABSENT``, as the model's dispatcher gives, and leave no channel running and no
       record. An ``ACQ`` of band 0 with capture (``ARG0[1:0]`` = 0b10) must be taken and still
       be capturing 200 samples into its capture, where a front-end reset must end it with the
       model's record of status 2 and its ``ACQ_DONE`` event. It runs on the full build and in
       rows ``nb1``, ``nb2``, ``noweil`` and ``noloop``
   * - ``test_top_host``
     - Register reset values, a read in the cycle of a write to the same register, the command
       FIFO filling (SLVERR on the 33rd push), rejected commands and their events, every ring
       wrapping (the acquisition ring with jobs rejected at start, against the model), ring full
       and recovery with one ``RING_FULL`` and one ``DUMP_COPY_LOST`` event, SLVERR and DECERR in
       mid-record on the dump and events rings, the events ring full during a fault (the
       ``RING_ERROR`` event counted as lost), write-index publication under random backpressure,
       coalescing by count and by timeout, a start right behind the stop of its channel, and a
       channel and an acquisition job pushed with every reserved argument bit set
       (``ReservedArgumentBits``), whose dumps and record must equal the model's.
       ``BandTwoRegisters`` plays 256 words with a window of 256 samples, so that every window
       holds each word once. With DC removal off, the AGC registers of every band must equal the
       model's and the DC registers read 0 (those of a band that the build lacks read 0 too).
       ``FE_CTRL[2]`` then enables band 2's DC removal, and ``FE_CTRL`` must read as the model
       gives it. While all four rings are disabled and drop a channel's dumps and measurements,
       epoch events, rejected commands, and searches rejected at start with their ``ACQ_DONE``
       events, the band registers are polled every 120 samples. Bands 0 and 1 must keep their
       statistics and no DC estimate. Band 2's ``FE_DC_B2``, ``FE_AGC_MAG_B2`` and
       ``FE_AGC_SAT_B2`` must fit one first sample of DC removal within the write's window, each
       read giving the model's estimate after a sample within six samples of the read and the
       window sums of one window ending there. ``RING_DROP_COUNT`` of every ring, read before
       and after the polls, must equal the model's count of the records dropped since the last
       read, each at least 1, and read 0 right after
   * - ``test_top_random``
     - ``RandomHostTraffic`` runs three phases of constrained-random host traffic on the runner's
       seed, with a core reset and a front-end reset between them in random order. Each phase draws
       random busy shares for every AXI4 memory channel and for the host port's responses and
       requests, then pushes a burst of every opcode with valid and invalid arguments (channel
       starts ahead of and behind the count, stops, refused updates, loop settings, code and
       secondary loads with read errors, Legendre builds, acquisition searches and one capture that
       waits, bit syncs, secondary searches, epochs and PPS schedules from 40 to 400 samples ahead,
       PPS stops and unknown opcodes), with random register writes and read-backs, W1C writes and
       coalescing settings between pushes. The events ring or the dump ring is held and drained late
       (the dump ring until it fills, for at most 4,096 cycles more), the dump or acquisition ring
       is disabled in mid-burst, and the header beat of one slot of the dump or measurement ring
       answers SLVERR or DECERR for the whole phase. With the events ring held the FIFO must refuse
       pushes with SLVERR, and after the release it must drain within the sum of the specified
       preparation and build times plus 64 cycles a command. Every accepted command's outcome
       (taken, done, rejected with its cause, or a late start) must be one that the block model
       allows for the dispatch window that the test saw, narrowed by the sample counts of the
       neighbouring commands' events. The counters, ``ERR_STATUS`` bits, ``CMD_STATUS`` and the
       interrupt must agree, every acquisition record and ``ACQ_DONE`` event must equal the model's,
       every bit sync and search must raise one event whose words equal the model's result on the
       channel model's dumps for a first dump that the dispatch window allows, every dump must equal
       the channel model's, and every missing dump must be counted in ``CHAN_LOSS``,
       ``RING_DROP_COUNT`` or ``RING_FAIL_COUNT``. Stops and updates of running channels are sent
       with the dispatcher idle, together with a short bit sync, a secondary search, and an epoch
       and a PPS schedule that start 24 samples ahead. Both schedules are stopped after the run.
       Every ``EPOCH`` event must fall on a sample and carry a number that an accepted schedule
       gives, none may be missing unless counted in ``EVENTS_LOST_COUNT``, and ``EPOCH_COUNT`` must
       hold the last one. Every measurement record must equal the channel model's at those epochs,
       and only one in a stop's window or a failed ring write may be missing. Every PPS rise must
       come at the core cycle that its schedule gives from the slot start of its sample, with its
       width unless a later command cuts it, and ``IRQ_STATUS[5]`` must be set. A held ring that was
       seen full must raise exactly one ``RING_FULL`` event while held. Every record that a failed
       write left unwritten must be counted in ``RING_FAIL_COUNT``, named by ``RING_LAST_FAIL`` and
       ``ERR_STATUS[8+r]``, and reported by a ``RING_ERROR`` event with its index and response, or
       counted as a lost event. At the end of each phase the events ring's bit must be set by a
       coalescing timeout of 256 to 1,024 cycles alone (within 60 cycles early and 100 late, for the
       polls), and the events ring is disabled while rejected commands run. Their events must be
       dropped and counted in ``RING_DROP_COUNT``, the write index must be kept, ``STATUS[11]`` and
       ``IRQ_STATUS[3]`` must stay clear, and once enabled again the next event must be record 0.
       The core reset comes with commands queued and dumps in flight, and no AXI4-Lite handshake or
       AXI4 request may occur in it or in the four cycles after it. The front-end reset ends the
       waiting capture with status 2, and a time mark inside it raises no event
   * - ``test_top_timing``
     - ``PpsFeToSlot`` checks the PPS edge against the front-end edge of its sample at six clock
       phases. The slot must start at the first core clock edge later than the front-end edge
       plus 42 core cycles, which the phases of 20 ps and 1,860 ps put 42.99 and 42.01 cycles
       after that edge. It also checks period, width and stop. ``TimeMarks`` checks time-mark
       capture to one core cycle, and that a mark during a front-end reset changes neither the
       ``TIME_MARK`` registers nor ``IRQ_STATUS[6]`` and raises no event.
       ``PpsAcrossFrontEndReset`` cuts the slot of a PPS edge of phase 12 with a front-end reset
       five cycles after the slot starts. The edge must not rise in the reset and must rise at
       phase 12 of the first slot after the realignment. A pulse of 40 samples must then stay high
       through a reset of over 80 samples and fall on its own sample. ``SampleGaps`` checks
       invalid samples without a change of delay.
       ``CoreClockPaused`` stops the core clock for 24 front-end periods while the front end
       runs, with channels on both bands and a capture running. The full sample FIFO must give
       one ``SAMPLE_DISCONTINUITY`` event (word 1 0x4), ``DISCONTINUITY_COUNT`` at 1 and
       ``ERR_STATUS[2]``, the capture must end with status 3 and the search queued behind it with
       status 1, as the model gives. The samples are then numbered from the gap counter, the
       count's lag behind the front end and the PPS delay must show the sequencer realigned, and
       the channels' dumps on both sides of the loss must equal the model's.
       ``FullFifoValidSamples`` stops the core clock in the middle of a slot while valid samples
       keep arriving, so the test knows the last sample popped from the slot delay that
       ``PpsFeToSlot`` measures. The FIFO then holds the 16 samples after it, and the single
       ``SAMPLE_DISCONTINUITY`` event must carry word 1 0x4 and the count of the sixteenth.
       ``DISCONTINUITY_COUNT`` must read 1, ``SAMPLE_GAP_COUNT`` 0 and ``ERR_STATUS`` only bit 2.
       ``IRQ_STATUS[4]`` and ``irq_o`` must stay set after a write of ``IRQ_STATUS[4]`` and clear
       with ``ERR_STATUS[2]``. A PPS edge after the realignment gives the front-end edge of the
       next numbered sample, and two channels' dumps across the loss must equal the model's with
       that numbering
   * - ``test_top_reset``
     - Each reset alone in mid-traffic, with one ``SAMPLE_DISCONTINUITY`` event (word 1 0x1) for
       the front-end reset, and the first AXI4-Lite access after each reset at the fifth core clock
       edge. The core reset asserts while memory holds write data not ready, so that a dump burst
       is open with part of its beats accepted and further dumps wait behind it. The AXI4 master
       must then issue nothing in reset or after it until the rings are enabled again, every
       register and ``RING_DROP_COUNT`` reads its reset value, and the next run's dumps start at
       ring and channel sequence 0 with none from before the reset
   * - ``test_top_track``
     - LFSR codes of 31 to 1,023 chips with secondary codes and BOC on both bands, dumps bit-exact
       and in order, an update at a boundary and inside a multi-period dump, the coincidence of an
       update, a short-cycle restart, a secondary wrap and an epoch on one sample, stop and restart
       with a new code, and epoch measurements
   * - ``test_top_load``
     - ``FullLoad`` runs 104 channels on 1,023-chip codes at 10.23 Mcps with a dump every period
       and AXI write-ready held at 25%: no sample skipped and every dump delivered. ``SpreadLoad``
       runs 104 channels at the same write-ready with start samples, start chips, code phases,
       code rates, code lengths (31 to 1,023 chips) and dump lengths spread. In every slice nine
       channels of seven code lengths close their dumps in one slice pass every 510 chips, two
       slices on one sample and two on the next two samples, and the other 32 channels close on
       samples of their own. Every dump must equal the model's, with no loss, late start or
       skipped sample. ``ThreeBandLoad`` runs 104 channels on 1,023-chip codes at 10.23 Mcps,
       a third of them on each band (C/A codes on band 0, Gold codes on band 1 and phases of an
       m-sequence on band 2, with Dopplers of each band's own), at the same write-ready, while a
       1 ms capture of band 2 and a 3-bin search of it run. The search must equal the model in
       every record field and find the code that only band 2 carries, which the model finds in
       neither band 0's nor band 1's samples of the capture. Every dump up to the search's end
       must equal the model's, with no loss, late start or skipped sample
   * - ``test_top_acq``
     - ``AcqBand0Session`` pays for one capture of band 0 and runs on it every case that can follow.
       A front-end reset first cuts a capture while a search of the held snapshot waits behind it.
       Two pauses of eight periods in the front-end clock, which leave the FIFO empty at a slot
       start, then cut a capture that still waits for its start count, with a search behind it
       that is rejected at start, and a running capture, with the session's capture queued behind
       it. Each cut job ends with status 3, with one ``SAMPLE_DISCONTINUITY`` event (word 1 0x2) at
       the last sample before the pause, ``DISCONTINUITY_COUNT`` at 1 and ``ERR_STATUS[2]`` set.
       The queued capture then takes band 0 after the gap, with invalid samples in it, while
       memory codes are loaded, with ``SLOT_IN_USE`` for a running channel and a queued job and
       ``LOAD_ERROR`` on SLVERR and DECERR. The held snapshot is searched after the searched slot is reloaded (the spectrum cache
       invalidation), for a C/A code, for a 31-chip code at 279 chips per ms, by a job rejected
       at start, and for a code that only band 2 carries, which must not be found while the model
       finds it in band 2's samples of the same millisecond. The capture is pushed as two-band
       firmware writes band 0 with capture (``ARG0[1:0]`` = 0b10), so a capture of band 2 would
       fail every search's comparison. A core reset in the third bin of a search, with a job queued behind it, ends the
       session. ``AcqRejected`` checks rejected ``ACQ`` commands. Every record is compared with the
       model in every field and has exactly one ``ACQ_DONE`` event with its job identifier, status
       and ring sequence, a job cut by the core reset has none, and queued or refused jobs have none
   * - ``test_top_acq_errors``
     - Jobs that wait for a capture, or start one, while the front end is held in reset end with
       status 2, and ``ACQ`` takes chip rates from 256 per millisecond. Neither test captures
   * - ``test_top_acq_time``
     - ``AcqBand1Session`` pays for one capture of band 1, taken with the LO at the IF, and a
       front-end reset after its last sample leaves the job alone. A search of the snapshot for
       the code that only band 2 carries, in the bins where a capture of band 2 through the same
       LO finds it, must equal the model and find nothing. Two searches of the held
       snapshot are then timed while 104 channels track 10.23 Mcps codes at 25% write-ready,
       checking the cycles per segment and per bin and every dump. A front-end reset in a capture
       with a search queued behind it ends the session, and the search finds the held snapshot
       dropped. Under ``make acq-time``, a 10 ms capture, then 104 channels and a 41-bin search
       of the held snapshot timed against 3.5 M cycles, with its record and every dump checked
       against the model
   * - ``test_top_codes``
     - Weil codes built by ``LEGENDRE_BUILD`` on both bands with the insertion across a window
       boundary and the Legendre wrap, memory codes loaded under read backpressure, and
       ``UNIT_ABSENT`` without az_weil, for the acquisition pseudo-channel too.
       ``CODE_REFILL_MAX`` with 104 channels refilling at 10.23 Mcps (half on Weil codes where
       az_weil is built) is 0 before any channel runs, between 1 and the 1,456-cycle refill
       deadline while they run and after they stop, and 0 on the read after that.
       ``UnreadBStages`` starts the C/A G1 m-sequence with B enable 0 and B stages 0, 1, 18 and 31,
       and a C/A Gold code, each on a played signal that carries its code. Every command must be
       taken with no assertion and every dump must equal the model's
   * - ``test_top_loop``
     - Loops closing on a synthetic signal and holding lock, bit sync and the secondary search on a
       tracked channel, and a loop update at the coincidence of a short-cycle wrap, a secondary wrap
       and an epoch
   * - ``test_top_aiding``
     - A closed loop on a signal whose Doppler steps by 300 Hz, aided by a ``CHAN_UPDATE`` of the
       carrier rate at the step. The commanded rate holds until the loop's first write of the
       update's tag, the loop stays locked, and every dump, measurement and ``LOCK`` event is
       bit-exact against the model
   * - ``test_top_loop_updates``
     - ``UpdatesWhileTracking`` changes the loops of three channels while they track synthetic
       signals. One channel takes a carrier rate alone, new settings, a code rate alone, and a
       bind with a carrier rate that a second bind with a code rate replaces before any dump
       carries its tag. A second channel takes a bind and an update of both rates on the sample
       where its dump boundary, a short-cycle restart, its secondary wrap and an epoch coincide,
       so that its dumps carry the later tag. A third,
       with two-period dumps and a pilot discriminator, gets its first settings inside a dump
       and a carrier rate at the next boundary, so that the set applies on a short dump while
       the reseed waits for a later one. Each command is pushed inside one code period and
       replayed into the block model, which closes the loops on its own dumps. Every dump,
       measurement and ``LOCK`` event, and ``CHAN_STATUS`` read after C/N0 windows have ended,
       must equal the model's, and each commanded rate must hold in the measurements until the
       loop's first write of the update's tag. ``LoopDisabledWhileTracking`` binds a set with the
       loop enable clear to the steered channel at a boundary where its four-dump C/N0 window is
       part full (one dump on seed 1), and three periods later an enabled set with FLL assist and
       a code-lock threshold that no window reaches. Between the two, the measurements must hold
       the rates of the last loop write, no window may end and ``CHAN_STATUS`` must keep its C/N0
       and lock bits. The enabled set must write rates from its first dump and end the open
       window with a ``LOCK`` event that clears code lock. The grid channel's loop is disabled by
       an update that also commands a carrier rate, which must then hold with no ``LOCK`` event.
       Every dump, measurement, ``LOCK`` event and ``CHAN_STATUS`` read must equal the model's
   * - ``test_top_secondary``
     - A second ``SECONDARY_SEARCH``, a ``SECONDARY_LOAD`` of the slot and an index past its length
       are refused from the accepted search with apply, while it runs, after its event and after
       the apply, and a stop and restart clear it
   * - ``test_top_rings``
     - The dump ring disabled for one cycle, for fewer cycles than its queued records and over
       three dump groups, with the write channel stalled: the records in flight publish, the
       queued and later ones are dropped and counted in ``RING_DROP_COUNT`` and one
       ``RING_DISABLED`` event, and the ring restarts from index 0 at its base with the next group.
       Every dump is written bit-exact or counted as dropped. The restart is also checked with the
       read index left as it was. The events ring disabled behind rejected commands drops and
       counts them without holding the dispatcher and raises no ``RING_DISABLED`` event
   * - ``test_top_dump_loss``
     - ``DumpLossEvents`` runs 13 channels in slice 0 that close a dump every 124 samples.
       Holding AXI write-ready low makes the dump ring hold the collector, so that the slice dump
       FIFO overflows, and leaving a dump ring of 64 records unread makes it drop copies. Exactly
       one ``DUMP_LOST`` event must follow each setting of ``ERR_STATUS[4]`` and one
       ``DUMP_COPY_LOST`` each setting of ``ERR_STATUS[5]``. No event may follow a loss while its
       bit stays set: a second fill of the ring, and a second stall more than 5,300 samples
       (68,900 core cycles) after the first loss. The third fill follows a clear of
       ``ERR_STATUS[5]`` alone, and a third stall follows a clear of both bits, and each must
       raise its event again. The losses found in the ring and the clears are replayed into the
       block model, and each event must carry the channel and generation of the model's event,
       with a sample count at most 9 samples after the boundary of the dump that raised it.
       ``CHAN_LOSS`` must count every missing dump in its own half and read 0 after a read,
       ``IRQ_STATUS[4]`` and ``irq_o`` must follow ``ERR_STATUS`` and stay set after a W1C of
       ``IRQ_STATUS[4]``, each fill must raise one ``RING_FULL`` event, and every dump that
       arrives must equal the model's, with the lost flag on each dump behind a slice loss
   * - ``test_top_late_start``
     - Channels 0 to 12 each get a ``CHAN_START`` whose sample ``S`` already lies behind the
       count, so that every start reaches the correlator at another slot phase and ends with
       ``LATE_START``. ``BitsyncBehindLateStart`` pushes a ``BITSYNC`` right behind each start,
       ``SearchBehindLateStart`` a ``SECONDARY_SEARCH`` and then a search on a channel started in
       time. The model rejects each command behind a late start with ``CHANNEL_IDLE``. A command
       that is taken instead must end with an aborted event, no late channel may show its bit sync
       running in ``CHAN_STATUS``, and the search on the running channel must be taken.
       ``UpdateBehindLateStart`` pushes a ``CHAN_UPDATE`` and a ``CHAN_LOOP`` behind each start.
       One that is taken must raise no event, leave the channel stopped, and leave a later run of
       channel 0 counting its update tags from 0.
       ``LateStartsWithEventsHeld`` holds a two-record events ring full while epochs fill the
       events queue and its buffers, then starts channels 0 to 4 late, and every ``LATE_START``
       must arrive once the ring drains
   * - ``test_top_reset_edges``
     - ``TimeMarkAcrossCoreReset`` raises ``time_mark_i`` six cycles before a core reset ends
       and holds it for 40 cycles after the release. ``IRQ_STATUS`` and the ``TIME_MARK``
       registers must keep their reset values, and a mark that rises later must be captured.
       ``TimeMarkRightAfterCoreReset`` raises the mark after the release, first high at the third
       core clock edge, where the time base first samples it, and then at the fourth. Only the
       second must set ``IRQ_STATUS[6]``
   * - ``test_top_reset_phases``
     - ``FrontEndResetEachSlotPhase`` asserts a front-end reset of 40 to 80 core cycles in each of
       the 13 core cycles of the slot, which az_fe's slot phase at each fall must confirm, while
       valid samples flow, a channel tracks and a capture runs. Each reset must raise exactly one
       ``SAMPLE_DISCONTINUITY`` event (word 1 0x1) and end its capture with the model's record of
       status 2, ``DISCONTINUITY_COUNT`` must read 13, and the channel's dumps across the resets,
       numbered on from each frozen count, must equal the model's. ``ShortCoreResets`` asserts
       core resets of 1 to 12 core cycles at four offsets from a front-end edge, and after each
       the first read must complete at the fifth core clock edge, ``SAMPLE_COUNT`` must read 0,
       the first alignment must raise no discontinuity and a channel started after it must dump
       bit-exact against the model
   * - ``test_top_refill``
     - ``CODE_REFILL_MAX`` equals the longest refill that the testbench times at the slice ports
       over the same interval, with 104 channels on Weil codes at 10.23 Mcps and a code load
       running, and stays below the 1,456-cycle deadline
   * - ``test_top_full``
     - Every unit at once: channels with LFSR, Weil and memory codes on both bands, loops, bit sync,
       an acquisition job, a code load, epochs, PPS and time marks at 25% write-ready, both
       invariants, each reset alone in that traffic, and every ring full and failing in turn.
       Each acquisition record, a failed one included, has one ``ACQ_DONE`` event in ring order.
       The channels whose loops az_loop closes are replayed into the block model, which closes
       each loop on its own dumps with every rate write at the next boundary, and their dumps,
       measurements and ``LOCK`` events must equal the model's. Every ``BITSYNC`` event of a
       channel must equal, in order, the model's result of that channel's jobs, and a job that
       the model has not ended by the time the events ring is read must have no event yet. In
       the traffic phase each loop channel gets five dumps and no C/N0 window ends, so lock
       events are compared only on the loop channel that runs after the core reset. The two bit
       syncs of 60 sums are still running when the core reset ends them, so only the two shorter
       ones and the one after the core reset are compared
   * - ``test_top_firmware``
     - Firmware closes the loops of two channels on both bands from the dump ring. Each channel
       starts 2,500 or 4,000 Hz and 0.45 chip off its signal, and after every dump the test runs
       the model's loop engine on the record and steers the channel with ``CHAN_UPDATE``. Every
       dump and measurement is bit-exact against the model with each update at the next
       boundary. Over the last 80 dumps the mean carrier rate must lie within 600 Hz of the
       signal, the prompt power within 1 dB of a model channel on the signal, the I fraction of
       the prompt power above 0.79 and the code phase within 0.1 chip at every epoch, bounds that
       follow from the PLL's thermal-noise jitter and the 3-bit carrier table. ``CHAN_LOOP``, a
       ``CHAN_UPDATE`` with loop settings and a loop-enabled ``CHAN_START`` get the model's cause,
       ``UNIT_ABSENT`` without az_loop. It runs in row ``noloop_firmware`` and, with the loops
       not enabled, on the full build

Requests that meet
==================

The table below names, for every row of the interface specification's table of requests that
meet, the tests that drive the two requests to meet and check the stated outcome. A cover point
alone does not count. Level says whether the meeting is placed in a unit's testbench or at the top
level.

.. list-table::
   :header-rows: 1
   :widths: 30 55 15

   * - Case
     - Tests
     - Level
   * - ``CHAN_UPDATE`` and a loop rate write before one boundary
     - ``corr_2x2`` ``test_update_and_loop_rates``
     - unit
   * - A pending write and the boundary's apply in one cycle
     - ``corr_2x2`` ``test_update_meets_apply``
     - unit
   * - ``EPOCH`` and an epoch of the old schedule on one sample
     - ``time_schedules`` ``test_epoch_replaced_next_to_old_epoch``
     - unit
   * - ``PPS`` and a pulse in progress
     - ``time_schedules`` ``test_pps_command_cuts_pulse``
     - unit
   * - ``CHAN_UPDATE``, a short-cycle restart, a secondary wrap and an epoch on one sample
     - ``test_top_track`` ``UpdateOnCoincidence``; ``test_top_loop`` ``LoopUpdateAtCoincidence``;
       ``test_top_loop_updates`` ``UpdatesWhileTracking``
     - top
   * - ``CHAN_STOP`` then ``CHAN_START`` with results in flight
     - ``corr_2x2`` ``test_restart_with_refill_in_flight`` and ``test_restart_after_boundary``;
       ``codeng`` ``test_setup_teardown_in_flight``; ``weil``
       ``test_restart_with_weil_refill_in_flight``; ``loop_directed`` ``generation_discard``
     - unit
   * - ``CHAN_STOP`` and the next command right behind it
     - ``host_units`` ``test_commands_behind_stop`` and ``test_secondary_commands_behind_stop``;
       ``test_top_host`` ``StopThenStart``
     - unit, top for ``CHAN_START``
   * - ``CODE_LOAD`` or ``LEGENDRE_BUILD`` and a refill on the code RAM
     - ``weil`` ``test_full_load_with_build_and_load``; ``host_units`` ``test_slot_in_use``;
       ``test_top_refill`` ``RefillMaxUnderLoad``; ``test_top_acq`` ``AcqBand0Session``
     - unit and top
   * - ``SECONDARY_LOAD`` and a secondary fetch on one slot
     - ``host`` ``test_secondary_load``; ``test_top_secondary`` ``ApplyCountsFromTheSearch``
     - unit and top
   * - Two rings on the AXI master
     - ``dma`` ``test_publication_order_under_backpressure``; ``test_top_host`` ``WriteIndexOrder``
     - unit and top
   * - An AXI4-Lite read and write in the same cycle
     - ``host`` ``test_read_meets_write``; ``test_top_host`` ``RegisterResetAndAccess``
     - unit, top without a forced meeting
   * - A disable of a ring and its queued or issued records
     - ``dma`` ``test_disabled_ring_discards`` and ``test_disable_*``; ``test_top_rings``
       ``DisableOneCycle``, ``DisableFewCycles`` and ``DisableManyCycles``
     - unit and top
   * - A write of ``RING_READ_INDEX`` and a record publication
     - ``dma`` ``test_read_index_meets_publication``
     - unit
   * - A W1C write and a new status event on one bit
     - ``host`` ``test_w1c_meets_set``
     - unit
   * - A front-end reset and an acquisition capture
     - ``fe_capture`` ``test_front_end_reset_mid_capture``; ``acq_directed``
       ``front_end_reset_in_capture``; ``test_top_acq`` ``AcqBand0Session``;
       ``test_top_acq_time`` ``AcqBand1Session``
     - unit and top
   * - A sample discontinuity and an acquisition capture
     - ``fe_capture`` ``test_discontinuity_mid_capture`` and
       ``test_discontinuity_outside_capture``; ``acq_directed`` ``discontinuity_in_capture``;
       ``test_top_acq`` ``AcqBand0Session``
     - unit and top
   * - A front-end reset and a sample discontinuity in one capture
     - ``fe_capture`` ``test_reset_meets_discontinuity``
     - unit
   * - Two channels' dumps on the collector
     - ``test_top_load`` ``FullLoad`` and ``SpreadLoad``
     - top
   * - A stop or a new generation and a bit-sync slot's deciding step
     - ``bsync_directed`` ``stop_meets_decision`` and ``new_generation_meets_decision``
     - unit
   * - A command taken between a ``CHAN_START`` and its ``LATE_START``
     - ``bsync_directed`` ``late_start_aborts``; ``test_top_late_start``
       ``BitsyncBehindLateStart``, ``SearchBehindLateStart`` and ``UpdateBehindLateStart``
     - unit and top
   * - A sequence gap and the bit-sync steps still to run
     - ``bsync_directed`` ``gap_after_formed_sums``
     - unit
   * - A ``STOP`` and a secondary search's phase write
     - ``bsync_directed`` ``stop_meets_phase_write``; ``corr_2x2`` ``test_phase_write_of_old_run``
     - unit

The read index test writes the index at each cycle from three before to three after the
publication that fills the ring, as the ring's status port shows it. Where the write comes at least
one cycle before that publication, the ring must never read full, and where it comes two or more
cycles after, the ring must raise one more ``RING_FULL``. At the two offsets in between it only
records the outcome, because the ports of az_dma do not show in which cycle the new index reaches
the fullness check. At every offset the full flag must rise once for each ``RING_FULL`` event.

Cover points
============

The RTL carries ``AZ_COVER`` properties for the cases that the tests must reach. ``make coverage``
reports the hits of every cover point in the RTL and fails when one is never hit. These twelve
belong to this plan:

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Case
     - Cover point
   * - A sample discontinuity
     - ``discontinuity_seen`` in ``az_fe.sv``
   * - A full asynchronous FIFO
     - ``write_side_full`` in ``az_async_fifo.sv``
   * - A push into a full command FIFO
     - ``push_refused_seen`` in ``az_regs.sv``
   * - A clearing read meeting an increment
     - ``clear_meets_increment`` in ``az_regs.sv``
   * - A W1C write meeting a new set
     - ``w1c_meets_set`` in ``az_regs.sv``
   * - An epoch token
     - ``epoch_marked`` in ``az_time.sv``
   * - A PPS edge
     - ``pps_edge`` in ``az_time.sv``
   * - A slot of a context on band 2
     - ``band_two_selected`` in ``az_corr_slice.sv``
   * - A snapshot capture of band 2
     - ``capture_of_band_two`` in ``az_fe.sv``
   * - A ``CHAN_START`` on band 2 reaching the correlator
     - ``start_on_band_two`` in ``az_dispatch.sv``
   * - An acquisition job on band 2
     - ``acq_on_band_two`` in ``az_dispatch.sv``
   * - A read of band 2's registers
     - ``band_two_read`` in ``az_regs.sv``
