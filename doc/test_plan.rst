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
   * - ``wrap_*``
     - Asynchronous FIFO with each side reset alone in mid-traffic, synchronous and RAM-backed FIFOs,
       skid buffer, RAM and register-file wrappers against a Python memory, macro selection, pulse
       synchronizer
   * - ``fe_phase0``, ``fe_phase_mid``, ``fe_phase_end``, ``fe_jitter``
     - Front end and time base: every sample reaches its slot in order, the sample-to-slot delay at
       three clock phases and under 150 ps of front-end jitter, random invalid samples, DC removal
       against the specified recurrence, sample counts and the PPS edge
   * - ``codeng``
     - LFSR codes of degree 2 to 17 against galois and the model, GPS C/A PRNs 1 to 8, truncated
       and short-cycled codes, codes of 2 to 31 chips, slews, setup and teardown with refills in
       flight, 105 requesters at full load with the refill latency, the secondary-code RAM, reset
       in traffic
   * - ``corr_2x2``, ``corr_full``, ``corr_fullscale``
     - Correlator dumps and measurements bit-exact against the channel model: every spacing, BOC,
       secondary codes, multi-period dumps, updates inside a dump, loop rate writes, secondary
       phase writes, stop and restart with a refill in flight, a stop just after a boundary, epochs,
       late start, full dump FIFOs, a smoke test at 8 slices of 13 contexts, and one 20 ms dump of
       full-scale input whose sums must be exact
   * - ``host``, ``host_nb1``
     - Register reset values and access types, strobes, latching reads, counters with a clearing
       read in the same cycle, W1C against a new set, interrupts, the command FIFO, and every
       dispatcher check and rejection against stubbed units
   * - ``dma``
     - Every record layout, ring wrap, full and recovery, dropped dump copies, SLVERR and DECERR in
       mid-record, the events ring failing without an event, publication order under backpressure,
       8 writes outstanding, 4 KB boundaries, coalescing, the read path, lost events, throughput at
       25% write-ready, reset in mid-burst, disabled rings
   * - ``model``
     - The model against galois, Golomb's properties, Gold correlation, Legendre symbols, Weil
       windows at the insertion and the Legendre wrap, the bit-sync worked sequence, the all-ones
       stream, trellis against exhaustive search for up to 10 bits, the 27 dB-Hz bit-sync target,
       the thermal-noise PLL jitter, and acquisition detection against the noncentral chi-square law

Top-level tests
===============

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Module
     - What it checks
   * - ``test_top_host``
     - Register reset values, the command FIFO filling (SLVERR on the 33rd push), rejected
       commands and their events, ring wrap, ring full and recovery, SLVERR and DECERR in mid-record
       on the dump and events rings, the events ring full during a fault, write-index publication
       under random backpressure, coalescing by count and by timeout
   * - ``test_top_timing``
     - The PPS edge against the front-end edge of its sample at several clock phases, period, width
       and stop, time-mark capture, and invalid samples without a change of delay
   * - ``test_top_reset``
     - Each reset alone in mid-traffic, and the first AXI4-Lite access after each reset
   * - ``test_top_track``
     - LFSR codes of 31 to 1,023 chips with secondary codes and BOC on both bands, dumps bit-exact
       and in order, an update at a boundary and inside a multi-period dump, the coincidence of an
       update, a short-cycle restart, a secondary wrap and an epoch on one sample, stop and restart
       with a new code, and epoch measurements
   * - ``test_top_load``
     - 104 channels on 1,023-chip codes at 10.23 Mcps with a dump every period and AXI write-ready
       held at 25%: no sample skipped and every dump delivered

Planned tests
=============

These depend on units that are not built yet. Each rule is already in ``doc/interface.rst``.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Unit
     - Test
   * - az_weil
     - Legendre tables for primes up to 16,383 against galois, Weil windows with the inserted chips
       across a window boundary and the Legendre wrap, memory codes loaded by DMA, a code load
       rejected on a slot in use, refills at 10.23 Mcps for 104 channels with table builds running
   * - az_acqfft, az_acq
     - The FFT against NumPy to 55 dB quantization SNR, the model bit-exact on 20 seeded snapshots,
       detection probability within 1 dB of the noncentral chi-square law, the 41-bin 10 ms search
       within 3.5 M cycles under the tracking load, cached spectra invalidated by a code load, a job
       above 16 ms rejected, the snapshot's first sample count in the result, peaks of 1,023-chip
       codes at 8 samples per chip without splitting
   * - az_loop
     - Discriminators and filters against the model, PLL jitter within 20% of the thermal-noise
       formula at 35 dB-Hz with 15 Hz and 1 ms dumps, short dumps skipped, coefficients switching on
       the update tag, lock events
   * - az_bsync
     - The worked sequence, the all-ones stream undecided, trellis against exhaustive search for up
       to 10 bits, 99% correct edges in 500 seeded trials at 27 dB-Hz with misses printed, the first
       summed dump in the event, the secondary-code search
   * - formal
     - Context rotation and window refill at 2 slices by 2 contexts
   * - coverage
     - 90% of lines and branches in Verilator, with the cover points below

Cover points
============

The RTL carries ``AZ_COVER`` properties for the cases that the tests must reach: a discontinuity, a
full asynchronous FIFO, a full command FIFO push, a clearing read meeting an increment, a W1C write
meeting a new set, an epoch token and a PPS edge. Coverage of these and of lines and branches is
measured once the coverage target exists.
