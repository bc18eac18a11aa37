Azurite-GNSS interface specification
####################################

Azurite-GNSS is a multi-band GNSS acquisition and tracking baseband. Up to three front ends deliver
complex 4-bit samples at 40.92 MS/s in one clock of their own. The samples cross into the core clock (531.96 MHz,
exactly 13 times the sample clock), where 104 time-shared tracking channels correlate them against
locally generated codes and an FFT engine searches snapshots for new signals. Correlator dumps feed a
hardware loop engine, a bit synchronizer and a ring in system memory. Firmware drives the block through
AXI4-Lite registers and a command FIFO, and every result arrives in one of four rings in system memory.

This document defines what you can observe at the ports and registers. It is written so that a
transaction model and its tests can be built from it without the RTL. Where two requests can meet on
one address or resource, the outcome is stated in `Requests that meet`_.

.. contents::
   :local:
   :depth: 1

Ports
*****

.. list-table::
   :header-rows: 1
   :widths: 22 8 14 56

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``core_clk_i``
     - in
     - 1
     - Core clock, 531.96 MHz (1,880 ps)
   * - ``core_rst_ni``
     - in
     - 1
     - Core reset, active low, asynchronous assertion
   * - ``fe_clk_i``
     - in
     - 1
     - Front-end sample clock, 40.92 MHz, exactly 1/13 of the core clock, unknown phase
   * - ``fe_rst_ni``
     - in
     - 1
     - Front-end reset, active low, asynchronous assertion
   * - ``fe_valid_i``
     - in
     - 1
     - Every band's sample on ``fe_sample_i`` is valid in this front-end cycle
   * - ``fe_sample_i``
     - in
     - ``NUM_BANDS`` x 8
     - Per band b, bits [8b+3:8b] are I and [8b+7:8b+4] are Q, 4-bit two's complement
   * - ``s_axil_*``
     - slave
     - 32 data, 12 address
     - AXI4-Lite registers and command port (AW, W, B, AR, R with PROT ignored)
   * - ``m_axi_*``
     - master
     - 64 data, 64 address, 4 ID
     - AXI4 to system memory. Writes carry the rings, reads carry code loads
   * - ``irq_o``
     - out
     - 1
     - Level interrupt, registered in the core clock
   * - ``pps_o``
     - out
     - 1
     - PPS output, registered in the core clock
   * - ``time_mark_i``
     - in
     - 1
     - Asynchronous time-mark input, rising edge captured

The AXI4 master uses ``ARID`` and ``AWID`` equal to 0, ``AxBURST`` INCR, ``AxSIZE`` 3 (8 bytes),
``AxCACHE`` 0011, ``AxPROT`` 000, ``AxLOCK`` 0 and ``AxQOS`` 0. It never crosses a 4 KB boundary in a
burst. It accepts ``BRESP`` and ``RRESP`` of OKAY, SLVERR and DECERR (EXOKAY is treated as OKAY).

Parameters
==========

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``NUM_BANDS``
     - 3
     - Sample ports (1, 2 or 3). A band at or above ``NUM_BANDS`` does not exist, and a command
       naming it is rejected with ``UNIT_ABSENT``. The two-band build has the ports, register map
       and command encodings of the two-band release, and its firmware runs unchanged on the
       three-band build.
   * - ``HAS_WEIL``
     - 1
     - Builds az_weil (Legendre tables, Weil codes, the 512-kbit code RAM). Without it, Weil and
       memory codes, ``CODE_LOAD`` and ``LEGENDRE_BUILD`` are rejected with ``UNIT_ABSENT``.
   * - ``HAS_LOOP``
     - 1
     - Builds az_loop. Without it, ``CHAN_LOOP`` and a loop-enable flag are rejected with
       ``UNIT_ABSENT``, and firmware closes the loops from the dump ring with ``CHAN_UPDATE``.
   * - ``NUM_SLICES``, ``CONTEXTS_PER_SLICE``
     - 8, 13
     - Correlator size, 104 channels. Other values are for formal proofs and unit tests only.

The ``CONFIG`` register reports the parameters of the build.

Clocks and resets
*****************

The two clocks come from one reference, so the core clock is exactly 13 sample periods but the phase
between them is unknown. Each reset is synchronized into its own clock domain, where it asserts at
once and is released at a clock edge. It reaches the other domain only through the sample FIFO,
whose two sides exchange a handshake at their own clock edges. A side held by its own reset stays
held after the release until the other side has emptied its half of the FIFO, so a reset of any
length, even a single core cycle, empties the FIFO and is seen by both domains. The core sees a
front-end reset from the second core clock edge after ``fe_rst_ni`` falls until the second core
clock edge after the front-end side leaves reset, which it does at the fifth front-end clock edge
after ``fe_rst_ni`` rises.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Reset
     - Effect
   * - ``core_rst_ni`` alone
     - Every register, queue, channel, job and counter returns to its reset value. The sample FIFO
       is held empty, so samples arriving in the front-end clock are dropped until the front-end
       side of the FIFO has seen the release, a few front-end cycles after it. The sample counter restarts at 0 with the first sample after reset. No AXI4-Lite
       transfer is accepted while the reset is asserted or in the four core cycles after it is
       released. The AXI4 master issues nothing during that time. The attached interconnect ports
       (AXI4-Lite and AXI4) must be reset by the same reset, because a burst that is open when
       ``core_rst_ni`` asserts is abandoned and never completed.
   * - ``fe_rst_ni`` alone
     - The sample FIFO is emptied and held empty. The slot sequencer stops, so the time base
       freezes (it counts samples) and no channel advances. Registers, channels, rings and the AXI
       ports keep working. When the front end leaves reset, the sequencer realigns to the front-end
       clock (`Slot sequencer`_), sample counting resumes from the frozen value, and a
       ``SAMPLE_DISCONTINUITY`` event is raised if a slot had completed since the core reset. The
       first release after a core reset (at bring-up) therefore raises none. An acquisition job
       that is capturing, or waiting for its capture start, ends with status 2 (`Acquisition`_).

Every output port holds a known value from the moment the reset of its clock domain is asserted,
whatever state the logic held before.

The first AXI4-Lite handshake after ``core_rst_ni`` rises can complete at the fifth core clock edge
after the release (two edges synchronize the release, two more open the register port).
``awready``, ``wready`` and ``arready`` are low before that.

Sample path
***********

Front-end FIFO
==============

In every front-end cycle in which neither side of the FIFO is held in reset, one entry is pushed
into a 16-deep asynchronous FIFO: every band's sample and the ``fe_valid_i`` bit. All bands share the front-end clock, its reset and
``fe_valid_i``, so one sample count and one epoch cover every band. A cycle with ``fe_valid_i`` low pushes an entry marked
invalid, whose samples are taken as zero. An invalid sample is counted and processed exactly like a
valid one (the NCOs advance, the sample counter counts it), so the mapping from sample count to sample
time never slips. Invalid samples are counted in ``SAMPLE_GAP_COUNT``.

DC removal and AGC statistics
=============================

Each band's I and Q pass through DC removal, enabled per band by ``FE_CTRL``. For each component
x (4-bit) a signed 16-bit accumulator ``a`` is updated once for each valid sample popped into a
slot::

    d = a >>> 11                    (arithmetic shift)
    y = saturate(x - d, -8, 7)
    a = a + x - d

With DC removal off, y = x and ``a`` holds. An invalid sample stays zero. Only the core reset
clears ``a``, so a front-end reset leaves it as it stands. ``FE_DC`` shows d for I and Q.

AGC statistics are kept per band over windows of 2^``FE_CTRL.AGC_LOG2`` valid samples (after DC
removal):
``FE_AGC_MAG`` holds the sum of abs(I) + abs(Q) of the last complete window, and ``FE_AGC_SAT``
the number of components equal to -8 or 7 in it. Windows follow each other from the first valid
sample after the core reset, and a front-end reset does not restart them.

Slot sequencer
==============

A free-running counter divides the core clock by 13, and each count of 0 starts a slot. Once after
either reset, the sequencer waits until the FIFO holds 4 entries (as seen in the core domain), then
starts the counter with that cycle as the start of the first slot and pops one entry at every slot
start. Because the clocks are locked, one entry is pushed per slot and the occupancy stays constant. The
counter never realigns while samples flow, so every slot has exactly 13 cycles and jitter on the
front-end clock cannot shorten one.

The sample presented on front-end rising edge t (the edge that samples ``fe_valid_i`` and
``fe_sample_i``) has its slot start at the first core clock edge later than t + 42 core cycles, so
between 42 and 43 core cycles after t (``FE_TO_SLOT``) in simulation. In silicon a synchronizer can
resolve one cycle late at the alignment, so the slot can start one core cycle later (up to 44 cycles
after t), but the delay is fixed from the alignment until the next reset, and every sample after an
alignment has the same delay.

If the FIFO is empty at a slot start or full at a push, a sample is lost. The sequencer then raises
``SAMPLE_DISCONTINUITY``, empties the FIFO and realigns. The event of an empty slot carries the
count of the last sample popped before it, the value that ``SAMPLE_COUNT`` reads until the next
sample arrives. A push refused by a full FIFO marks the next sample that the FIFO takes, and refused
pushes in a row mark that one sample only, so they raise one event. A sample dropped while the FIFO
is held in reset is not a refused push and marks nothing, and a reset of either domain clears a mark
that no sample has taken yet. The samples ahead of the marked one are popped as usual. The marked
sample is discarded at its slot start, where the event is raised with the count of the last sample
popped before it, and the FIFO is emptied behind it. After the realignment, counting resumes with
the first sample whose slot starts after it, and the samples between are lost uncounted. This cannot
happen with locked clocks and is reported, never hidden. It also ends an acquisition job whose
capture it meets, with status 3 (`Snapshot capture`_).

Sample numbering
================

Every popped sample (valid or invalid) gets a 64-bit sample count, 0 for the first sample after
``core_rst_ni``, and one more for each sample after it. Every channel, the snapshot capture, the epoch
generator and the PPS use this count, and the token that carries a sample into the correlator
carries its count and its epoch mark, so every unit sees the same numbering.

Register map
************

All registers are 32 bits at 32-bit aligned addresses. Unlisted addresses read 0 and ignore writes
with OKAY. A write with partial ``WSTRB`` writes only the enabled bytes. Access types: RO read only,
RW read and write, W1C write one to clear, WO write only (reads 0), RC cleared by reading.

Global registers
================

.. list-table::
   :header-rows: 1
   :widths: 10 22 8 12 48

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x415A4731
     - Block identifier
   * - 0x004
     - ``CONFIG``
     - RO
     - build
     - [1:0] NUM_BANDS, [2] HAS_WEIL, [3] HAS_LOOP, [15:8] channels (104), [19:16] slices - 1,
       [27:20] contexts per slice
   * - 0x008
     - ``FE_CTRL``
     - RW
     - 0x0000_0C00
     - [0] DC removal band 0, [1] DC removal band 1, [2] DC removal band 2, [11:8] AGC_LOG2 (8 to
       15, default 12; 0 to 7 are accepted and not specified). The bit of a band that the build
       lacks reads 0.
   * - 0x00C
     - ``STATUS``
     - RO
     - 0
     - [0] samples flowing, [1] dispatcher busy, [7:2] command FIFO level, [11:8] ring full (bit per
       ring), [12] acquisition busy (a job queued or running, or its record not yet in the ring
       queue). A front-end reset ends a capturing job, so the bit never stays set because the front
       end is held in reset.
   * - 0x010
     - ``IRQ_STATUS``
     - W1C
     - 0
     - [3:0] ring r has records to report (bit per ring, coalesced), [4] error (any ``ERR_STATUS``
       bit set, cleared only in ``ERR_STATUS``),
       [5] PPS edge, [6] time mark captured
   * - 0x014
     - ``IRQ_ENABLE``
     - RW
     - 0
     - Same bits as ``IRQ_STATUS``. ``irq_o`` is high while any enabled status bit is set.
   * - 0x018
     - ``ERR_STATUS``
     - W1C
     - 0
     - Sticky: [0] command FIFO overflow, [1] command rejected, [2] sample discontinuity,
       [3] sample gap, [4] dump lost (slice FIFO full), [5] dump ring copy lost, [6] events lost,
       [7] measurement lost, [11:8] ring write error (bit per ring), [12] late start,
       [13] loop input lost, [14] bit-sync input lost
   * - 0x020 to 0x03C
     - ``CMD_ARG0`` to ``CMD_ARG7``
     - RW
     - 0
     - Argument words of the next command
   * - 0x040
     - ``CMD_OPCODE``
     - WO
     - \-
     - [7:0] opcode. A write with ``WSTRB[0]`` set pushes {opcode, ``CMD_ARG0`` to ``CMD_ARG7``}
       into the command FIFO. A write without it pushes nothing.
   * - 0x044
     - ``CMD_STATUS``
     - RO
     - 0
     - [5:0] FIFO level (0 to 32), [15:8] opcode in execution (0 when idle), [31:16] number of the
       next command to be accepted
   * - 0x048
     - ``CMD_OVERFLOW_COUNT``
     - RC
     - 0
     - Pushes refused with SLVERR because the FIFO was full (saturates at 0xFFFF_FFFF)
   * - 0x04C
     - ``CMD_REJECT_COUNT``
     - RC
     - 0
     - Commands rejected by the dispatcher
   * - 0x050
     - ``SAMPLE_COUNT_LO``
     - RO
     - 0
     - Sample count of the most recent slot, low word. Reading it latches the high word.
   * - 0x054
     - ``SAMPLE_COUNT_HI``
     - RO
     - 0
     - High word latched by the last read of ``SAMPLE_COUNT_LO``
   * - 0x058
     - ``EPOCH_COUNT_LO``
     - RO
     - 0
     - Sample count of the most recent epoch, low word (reading latches the high word)
   * - 0x05C
     - ``EPOCH_COUNT_HI``
     - RO
     - 0
     - High word
   * - 0x060
     - ``SAMPLE_GAP_COUNT``
     - RC
     - 0
     - Invalid samples received
   * - 0x064
     - ``DISCONTINUITY_COUNT``
     - RC
     - 0
     - Sample discontinuities. Every ``SAMPLE_DISCONTINUITY`` event that is raised, that of a
       front-end reset included, counts here and sets ``ERR_STATUS[2]``, even when the event
       itself is lost.
   * - 0x068
     - ``EVENTS_LOST_COUNT``
     - RC
     - 0
     - Events that could not wait and found their buffer, or their own slot, full
   * - 0x06C
     - ``MEAS_LOST_COUNT``
     - RC
     - 0
     - Measurement records lost because a slice measurement FIFO was full (saturates at
       0xFFFF_FFFF). Each slice holds up to 65,535 losses that are not yet counted here. A
       further loss in that slice sets the count to 0xFFFF_FFFF instead, and the losses that the
       slice held are not counted again.
   * - 0x070
     - ``TIME_MARK_LO``
     - RO
     - 0
     - Sample count of the last time mark, low word (reading latches the high word and phase)
   * - 0x074
     - ``TIME_MARK_HI``
     - RO
     - 0
     - High word
   * - 0x078
     - ``TIME_MARK_PHASE``
     - RO
     - 0
     - [3:0] core cycle within the slot (0 to 12) of the time mark, latched by the last read of
       ``TIME_MARK_LO``
   * - 0x07C
     - ``CODE_REFILL_MAX``
     - RC
     - 0
     - [15:0] longest code-window refill since the last read, over every correlator slice, in core
       cycles from the first cycle in which a slice presents the refill request
       (``refill_req_valid_o``) to the cycle in which the response reaches that slice
       (``refill_rsp_valid_i``, the window is written at the end of it). Saturates at 0xFFFF. Every
       response counts, including one answered with zero chips for a stopped run. A refill enters
       the maximum four cycles after its response, and a read that meets a new value returns the old
       maximum and keeps the new value.
   * - 0x080 + 16b
     - ``FE_AGC_MAG`` (band b, 0 or 1)
     - RO
     - 0
     - Sum of magnitudes of the last AGC window
   * - 0x084 + 16b
     - ``FE_AGC_SAT`` (band b, 0 or 1)
     - RO
     - 0
     - Saturated components of the last AGC window
   * - 0x088 + 16b
     - ``FE_DC`` (band b, 0 or 1)
     - RO
     - 0
     - [7:0] DC estimate d of I, [15:8] of Q, two's complement
   * - 0x0A0 + 4r
     - ``RING_DROP_COUNT`` (ring r)
     - RC
     - 0
     - Records of ring r dropped because the ring was disabled (saturates at 0xFFFF_FFFF). See
       "Disabling a ring".
   * - 0x180
     - ``FE_AGC_MAG_B2``
     - RO
     - 0
     - ``FE_AGC_MAG`` of band 2
   * - 0x184
     - ``FE_AGC_SAT_B2``
     - RO
     - 0
     - ``FE_AGC_SAT`` of band 2
   * - 0x188
     - ``FE_DC_B2``
     - RO
     - 0
     - ``FE_DC`` of band 2

The band registers of a band that the build lacks read 0. Band 2 has addresses of its own, because
0x080 + 16 x 2 holds the ring drop counts, which a read clears.

Ring registers
==============

Ring r (0 dumps, 1 measurements, 2 acquisition results, 3 events) has eight registers at
0x100 + 0x20 x r.

.. list-table::
   :header-rows: 1
   :widths: 10 22 8 10 50

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x00
     - ``RING_BASE_LO``
     - RW
     - 0
     - Base address bits [31:0]. Must be aligned to the record size. Bits below it read 0.
   * - 0x04
     - ``RING_BASE_HI``
     - RW
     - 0
     - Base address bits [63:32]
   * - 0x08
     - ``RING_CTRL``
     - RW
     - 0
     - [0] enable, [4:1] size log2 in records (1 to 15), [31:16] write-index copy offset in bytes
       from the base, 8-byte aligned, so its three low bits read 0 (0 means no memory copy)
   * - 0x0C
     - ``RING_WRITE_INDEX``
     - RO
     - 0
     - Records published since the ring was last enabled (free running, 32 bits). Kept while the
       ring is disabled.
   * - 0x10
     - ``RING_READ_INDEX``
     - RW
     - 0
     - Records consumed by firmware (free running, 32 bits). A write that sets ``RING_CTRL[0]``
       while it is clear also clears this register.
   * - 0x14
     - ``RING_COALESCE``
     - RW
     - 0x0000_0001
     - [15:0] record count threshold (0 acts as 1), [31:16] timeout in units of 256 core cycles
       (0 means no timeout)
   * - 0x18
     - ``RING_FAIL_COUNT``
     - RO
     - 0
     - Records whose write got SLVERR or DECERR
   * - 0x1C
     - ``RING_LAST_FAIL``
     - RO
     - 0
     - Index of the last record whose write failed

Channel registers
=================

.. list-table::
   :header-rows: 1
   :widths: 14 22 8 8 48

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x400 + 4c
     - ``CHAN_STATUS`` (channel c, 0 to 103)
     - RO
     - 0
     - [0] active, [4:1] generation, [5] phase lock, [6] code lock, [7] bit sync running,
       [15:8] update tag that the channel's dumps carry (it changes at the boundary where an
       update applies), [31:16] C/N0 estimate in units of 1/256 dB-Hz (0 without az_loop)
   * - 0x600 + 4c
     - ``CHAN_LOSS`` (channel c)
     - RC
     - 0
     - [15:0] dumps lost because the slice dump FIFO was full, [31:16] dump ring copies lost,
       each saturating

Commands
********

Firmware writes the argument words it needs into ``CMD_ARG0`` to ``CMD_ARG7`` and then writes the
opcode into ``CMD_OPCODE``. The write pushes one entry into the 32-entry command FIFO and is
answered OKAY, or SLVERR if the FIFO is full. A refused push changes nothing except
``CMD_OVERFLOW_COUNT`` and ``ERR_STATUS[0]``. The argument registers keep their values, so you can
push several commands that share arguments. Each accepted push gets a 16-bit command number, counted
from 0 after reset, that events use to name it.

Argument bits that no field of the command names are reserved, and so is every argument word that
the command does not read. You must write reserved bits as 0, so clear what an earlier command left
in them. The block ignores them, and a command with reserved bits set is accepted or rejected,
and takes effect, as it would with them clear. A later release can give them a meaning, as the
third band gave ``CHAN_START`` ARG0 [14] and ``ACQ`` ARG0 [2] to the high band bit, where
firmware written for two bands leaves 0.

The dispatcher executes commands strictly in FIFO order. A command either takes effect or is
rejected. A rejected command raises a ``CMD_REJECTED`` event that names its number, opcode and cause,
and the dispatcher waits until that event has entered the events queue before it takes the next
command. When the events ring is full, the dispatcher therefore stalls, the command FIFO fills and the
next push gets SLVERR. An unknown opcode is rejected with ``BAD_OPCODE``. When a command has several
faults, the first in this order is reported: ``BAD_OPCODE``, ``BAD_CHANNEL``, ``UNIT_ABSENT``,
``BAD_ARGUMENT``, ``NO_CODE``, ``CHANNEL_BUSY`` or ``CHANNEL_IDLE``, ``SLOT_IN_USE``, ``QUEUE_FULL``,
``LOAD_ERROR``. A channel counts as active (``CHANNEL_BUSY``) from its accepted ``CHAN_START``, even
before sample ``S``, until ``CHAN_STOP`` or a late start. An argument check that needs the staged
code or the running channel is made right after the check of that code (``NO_CODE``) or channel
(``CHANNEL_IDLE``). For example, an ``ACQ`` whose chip rate is not a multiple of the code length is
rejected with ``NO_CODE`` while no code is staged and with ``BAD_ARGUMENT`` once one is.

Long work (acquisition jobs, bit sync, secondary searches) is queued in its unit, and a full queue
rejects the command with ``QUEUE_FULL``. Code loads, secondary loads and Legendre builds hold the
dispatcher until their data is in the RAM, so a later command sees it.

.. list-table:: Opcodes
   :header-rows: 1
   :widths: 10 24 66

   * - Opcode
     - Name
     - Effect
   * - 0x01
     - ``CHAN_CODE``
     - Stages the code definition of a channel (or of the acquisition pseudo-channel 104)
   * - 0x02
     - ``CHAN_START``
     - Starts a channel at a named sample with the staged code
   * - 0x03
     - ``CHAN_STOP``
     - Stops a channel at once
   * - 0x04
     - ``CHAN_UPDATE``
     - Changes NCO rates, spacing, dump length, secondary phase or loop settings at the next
       code-period boundary
   * - 0x05
     - ``CHAN_LOOP``
     - Stages loop coefficients for the next ``CHAN_UPDATE``
   * - 0x06
     - ``CODE_LOAD``
     - Copies a memory code from system memory into code RAM slots
   * - 0x07
     - ``SECONDARY_LOAD``
     - Copies a secondary code from system memory into a secondary-code slot
   * - 0x08
     - ``LEGENDRE_BUILD``
     - Builds a Legendre table for a prime into code RAM slots
   * - 0x09
     - ``ACQ``
     - Queues an acquisition job
   * - 0x0A
     - ``BITSYNC``
     - Starts bit synchronization on a channel
   * - 0x0B
     - ``SECONDARY_SEARCH``
     - Starts a secondary-code phase search on a channel
   * - 0x0C
     - ``EPOCH``
     - Programs the measurement epoch
   * - 0x0D
     - ``PPS``
     - Programs the PPS output

Reject causes
=============

.. list-table::
   :header-rows: 1

   * - Value
     - Cause
     - Meaning
   * - 1
     - ``BAD_OPCODE``
     - Opcode not in the table
   * - 2
     - ``BAD_CHANNEL``
     - Channel number out of range for the command
   * - 3
     - ``BAD_ARGUMENT``
     - A field is outside its stated limits
   * - 4
     - ``UNIT_ABSENT``
     - The command needs a unit or band that this build leaves out
   * - 5
     - ``CHANNEL_BUSY``
     - ``CHAN_START`` on an active channel, or ``CHAN_CODE`` for pseudo-channel 104 while a job
       runs
   * - 6
     - ``CHANNEL_IDLE``
     - ``CHAN_UPDATE``, ``CHAN_LOOP``, ``BITSYNC`` or ``SECONDARY_SEARCH`` on a stopped channel
   * - 7
     - ``SLOT_IN_USE``
     - A code load, secondary load or table build into a slot that an active channel or a queued
       job uses
   * - 8
     - ``QUEUE_FULL``
     - The unit's job queue is full
   * - 9
     - ``LOAD_ERROR``
     - A code or secondary load read got SLVERR or DECERR (the slots hold partial data)
   * - 10
     - ``NO_CODE``
     - ``CHAN_START`` or ``ACQ`` without a staged code for the channel

CHAN_CODE
=========

Stages a code definition for channel c. It does not touch a running channel. The next
``CHAN_START`` of c (or the next ``ACQ`` for c = 104) uses it. A second ``CHAN_CODE`` replaces the
staged definition. ``CHAN_START`` does not consume it, so you can start
several runs of the same code.

.. list-table::
   :header-rows: 1
   :widths: 10 14 76

   * - Word
     - Bits
     - Field
   * - ARG0
     - [6:0]
     - channel c (0 to 104)
   * - ARG0
     - [9:8]
     - code type: 0 LFSR, 1 Weil, 2 memory
   * - ARG0
     - [13:12]
     - BOC: 0 none, 1 two subcarrier half-periods per chip (BOC(1,1) at 1.023 Mcps), 2 four, 3
       eight
   * - ARG0
     - [16]
     - secondary code enable
   * - ARG0
     - [19:18]
     - secondary slot (0 to 3)
   * - ARG0
     - [24:20], [29:25], [30]
     - LFSR A stages (2 to 17), B stages (2 to 17), B enable (Gold code A XOR B). LFSR codes
       only. B stages is read only with B enable.
   * - ARG1
     - [16:0]
     - code length L in chips (2 to 131,071). LFSR and memory codes: any length in range. Weil:
       prime + 7.
   * - LFSR
     -
     -
   * - ARG2
     - [16:0]
     - A taps: bit i set means stage i+1 enters the feedback
   * - ARG3
     - [16:0]
     - A initial state: bit i is stage i+1
   * - ARG4
     - [16:0]
     - B taps
   * - ARG5
     - [16:0]
     - B initial state
   * - ARG6
     - [16:0]
     - A short-cycle length (0 means none)
   * - ARG7
     - [16:0]
     - B short-cycle length (0 means none)
   * - Weil
     -
     -
   * - ARG2
     - [13:0]
     - prime p (Legendre table built for p, 7 to 16,383)
   * - ARG3
     - [13:0]
     - Weil shift w (1 to p - 1)
   * - ARG4
     - [13:0], [22:16]
     - insertion index (0 to p - 1), seven inserted chips (bit 22 first)
   * - ARG5
     - [6:0]
     - first code RAM slot of the Legendre table
   * - Memory
     -
     -
   * - ARG2
     - [6:0]
     - first code RAM slot

Secondary codes use a length given by ``SECONDARY_LOAD`` for the slot. Rejections: ``BAD_CHANNEL``,
``BAD_ARGUMENT`` (the A stages of an LFSR code and its B stages with B enable, lengths, prime or a
slot range beyond the RAM), ``UNIT_ABSENT`` (Weil or memory without az_weil), ``CHANNEL_BUSY``.

CHAN_START
==========

Starts channel c at sample ``S`` with the staged code. The channel's generation increments, its
update tag, dump sequence number and period counter restart at 0, and its first processed sample is
``S``.

.. list-table::
   :header-rows: 1
   :widths: 10 14 76

   * - Word
     - Bits
     - Field
   * - ARG0
     - [6:0]
     - channel c (0 to 103)
   * - ARG0
     - [8]
     - band, low bit
   * - ARG0
     - [14]
     - band, high bit (the band is {ARG0[14], ARG0[8]}, 0 to 2)
   * - ARG0
     - [12:9]
     - spacing minus one, in sixteenths of a chip (0 is 1/16 chip, 15 is 1 chip)
   * - ARG0
     - [13]
     - loop enable
   * - ARG0
     - [26:16]
     - secondary index of the period that contains sample ``S``
   * - ARG1
     - [31:0]
     - carrier rate (signed, cycles per sample x 2^32)
   * - ARG2
     - [31:0]
     - code rate (chips per sample x 2^32, below 2^31)
   * - ARG3
     - [31:0]
     - code phase fraction at ``S`` (x 2^32)
   * - ARG4
     - [16:0]
     - prompt chip at ``S`` (0 to L - 1)
   * - ARG4
     - [31:24]
     - dump periods (1 to 255)
   * - ARG5
     - [31:0]
     - ``S`` bits [31:0]
   * - ARG6
     - [31:0]
     - ``S`` bits [63:32]
   * - ARG7
     - [31:0]
     - carrier phase at ``S`` (cycles x 2^32)

The dispatcher loads the code context, slews the generators to the start phase and preloads both
window halves. If that is not finished before the slot of sample ``S`` begins, the channel does not
start and a ``LATE_START`` event names it. The code engine slews 32 chips at a time, so the preparation
takes about 12 x ceil(f / 32) + 200 core cycles on an otherwise idle dispatcher, where f is the first
window chip (``start_chip`` - 2 modulo L). That is under 500 cycles for a 1,023-chip code and about
49,400 cycles for the longest LFSR code, so a start 4,096 samples ahead of the current count is always
in time. The dispatcher takes the next command only once the correlator holds the start, so a second
``CHAN_START`` of the channel right behind it is rejected with ``CHANNEL_BUSY``. Rejections:
``BAD_CHANNEL``, ``BAD_ARGUMENT`` (rate, chip or
dump periods out of range, or a secondary index not below the slot's length), ``UNIT_ABSENT``
(band or loop), ``CHANNEL_BUSY``, ``NO_CODE``.

The channel counts as active until the late start, so the dispatcher can take further commands for
it in the meantime. Such commands belong to a run that never began. A ``BITSYNC`` or
``SECONDARY_SEARCH`` ends with status aborted (`Slots and commands`_). A ``CHAN_UPDATE`` or
``CHAN_LOOP`` has no effect and raises no event of its own, because the ``LATE_START`` event
already tells you that the channel is stopped. You can start the channel again once
``CHAN_STATUS[0]`` is clear.

CHAN_STOP
=========

ARG0 [6:0] names channel c (0 to 103). The channel stops at the first slot that starts after the
command reaches the correlator, at most two slots after the dispatcher takes it. The dispatcher
takes the next command only after that slot, so a command right behind the stop finds the channel
stopped. A dump that closed before that slot is still delivered. Whether the dump that the sample of
that slot closes is delivered is free. Any other running dump is discarded and not delivered. The
channel's measurement stops, and any bit sync or secondary search on it ends with an ``ABORTED``
status event. Stopping a stopped channel has no effect. Rejection: ``BAD_CHANNEL``.

CHAN_UPDATE
===========

Changes fields of running channel c. All changed fields apply together at the channel's next
code-period boundary (`Code-period boundaries and dumps`_), never in mid-period. Fields whose
enable bit is clear keep their values.

.. list-table::
   :header-rows: 1
   :widths: 10 14 76

   * - Word
     - Bits
     - Field
   * - ARG0
     - [6:0]
     - channel c (0 to 103)
   * - ARG0
     - [8]
     - enable: carrier rate (ARG1)
   * - ARG0
     - [9]
     - enable: code rate (ARG2)
   * - ARG0
     - [10]
     - enable: spacing (ARG3 [11:8])
   * - ARG0
     - [11]
     - enable: dump periods (ARG3 [7:0])
   * - ARG0
     - [12]
     - enable: secondary index (ARG3 [26:16])
   * - ARG0
     - [13]
     - enable: loop settings staged by the last ``CHAN_LOOP`` for c
   * - ARG1
     - [31:0]
     - carrier rate
   * - ARG2
     - [31:0]
     - code rate
   * - ARG3
     - [7:0], [11:8], [26:16]
     - dump periods (1 to 255), spacing minus one, secondary index of the period that starts at the
       boundary

Each accepted ``CHAN_UPDATE`` takes the next value of the channel's 8-bit update tag. When it
applies, the context's tag becomes that value, and every dump that starts at or after the boundary
carries it. Two updates that reach the same boundary apply together: a field set by both takes the
later value, and the dumps carry the later tag. Rejections: ``BAD_CHANNEL``, ``BAD_ARGUMENT``,
``CHANNEL_IDLE``, ``UNIT_ABSENT`` (loop settings without az_loop).

An update that sets the carrier or code rate also reseeds the channel's loop filter at the boundary
where it applies, so a running loop continues from the commanded rates instead of overwriting them
(`Reseed`_). In a build with az_loop the dispatcher therefore sends every update with ARG0 [8], [9]
or [13] set to az_loop, before the correlator, with its tag.

CHAN_LOOP
=========

Stages loop settings for channel c. They do nothing until a ``CHAN_UPDATE`` of c with ARG0 [13] set,
which carries them to az_loop in order with the dumps. The coefficient format and the conversion
from loop bandwidths are in `Coefficients`_.

.. list-table::
   :header-rows: 1
   :widths: 10 14 76

   * - Word
     - Bits
     - Field
   * - ARG0
     - [6:0]
     - channel c
   * - ARG0
     - [8]
     - loop enable
   * - ARG0
     - [9]
     - third-order PLL (else second order)
   * - ARG0
     - [10]
     - pilot channel (four-quadrant discriminator, else Costas)
   * - ARG0
     - [11]
     - FLL assist enable
   * - ARG0
     - [23:16]
     - C/N0 window in dumps (1 to 255)
   * - ARG1 to ARG6
     - [31:0]
     - coefficients K1, K2, K3, F1, F2, D1
   * - ARG7
     - [7:0], [15:8], [31:16]
     - phase-lock threshold, code-lock threshold, carrier-aiding ratio R (chips per carrier cycle x
       2^20)

Rejections: ``BAD_CHANNEL``, ``UNIT_ABSENT``, ``BAD_ARGUMENT`` (a C/N0 window of 0),
``CHANNEL_IDLE``.

CODE_LOAD
=========

Copies n chips from system memory into code RAM slots s, s+1 and so on (4,096 chips a slot). Chip k
is bit (k mod 64) of the 64-bit little-endian word at address ``src`` + 8 x floor(k / 64). The
dispatcher waits until the data is in the RAM. Every cached code spectrum of a memory or Weil code is
invalidated.

.. list-table::
   :header-rows: 1
   :widths: 10 14 76

   * - Word
     - Bits
     - Field
   * - ARG0
     - [6:0]
     - first slot s
   * - ARG1, ARG2
     - [31:0]
     - ``src`` low and high word (8-byte aligned)
   * - ARG3
     - [19:0]
     - chips n (1 to 524,288, with s + ceil(n / 4096) at most 128)

The dispatcher reads ceil(n / 64) words and passes them to the code RAM in order, and it raises
``CMD_DONE`` once the code RAM reports the last of them written. A read error ends the command with
``LOAD_ERROR`` after every word has been written, so the slots then hold partial data.

A slot is in use while it holds part of the code of an active channel, or, while ``STATUS[12]`` is
set, part of the code staged for pseudo-channel 104. A Weil code uses ceil(p / 4096) slots from its
first slot and a memory code ceil(L / 4096). ``CODE_LOAD`` and ``LEGENDRE_BUILD`` are rejected with
``SLOT_IN_USE`` when a slot they write is in use. The block keeps no record of which slots have been
loaded or built, so a channel or job on slots that were never written reads whatever they hold.

Rejections: ``UNIT_ABSENT``, ``BAD_ARGUMENT`` (``src`` not 8-byte aligned, n out of range or past
the last slot), ``SLOT_IN_USE``, ``LOAD_ERROR``.

SECONDARY_LOAD
==============

Copies a secondary code of m chips (1 to 2,048) into secondary slot q (0 to 3), in the same bit order
as ``CODE_LOAD``. ARG0 [1:0] q, ARG1 and ARG2 ``src``, ARG3 [11:0] m - 1. Rejections:
``BAD_ARGUMENT`` (``src`` not 8-byte aligned, or m above 2,048), ``SLOT_IN_USE``, ``LOAD_ERROR``.

A slot has length 0 after a core reset and after a load that ends with ``LOAD_ERROR``, so a
``CHAN_START`` whose code enables the secondary code on that slot is rejected with
``BAD_ARGUMENT`` until a load of the slot succeeds.

LEGENDRE_BUILD
==============

Builds the Legendre sequence of prime p into code RAM slots from s. Bit k (0 to p - 1) is 1 when k is
a nonzero quadratic residue modulo p and 0 otherwise, so bit 0 is 0. ARG0 [6:0] s, ARG1 [13:0] p (a
prime from 7 to 16,383). The table takes ceil(p / 4096) slots, and s plus that count must be at most
128. The dispatcher waits until the table is written, raises ``CMD_DONE``, and cached Weil and memory
spectra are invalidated. The command does not check that p is prime. Rejections: ``UNIT_ABSENT``,
``BAD_ARGUMENT``, ``SLOT_IN_USE`` (`CODE_LOAD`_).

ACQ
===

Queues an acquisition job (8 entries) for the code staged for pseudo-channel 104.

.. list-table::
   :header-rows: 1
   :widths: 10 14 76

   * - Word
     - Bits
     - Field
   * - ARG0
     - [0]
     - band, low bit
   * - ARG0
     - [1]
     - capture a new snapshot first (else search the snapshot held)
   * - ARG0
     - [2]
     - band, high bit (the band is {ARG0[2], ARG0[0]}, 0 to 2)
   * - ARG0
     - [7:4]
     - coherent milliseconds minus one, ``coh`` - 1 (``coh`` from 1 to 16)
   * - ARG0
     - [15:8]
     - non-coherent groups ``noncoh`` (1 to 16), with ``coh`` x ``noncoh`` at most 16
   * - ARG0
     - [23:16]
     - job identifier, returned in the result
   * - ARG1
     - [31:0]
     - first Doppler bin, signed Hz
   * - ARG2
     - [15:0]
     - bin step in Hz
   * - ARG2
     - [22:16]
     - bins (1 to 64)
   * - ARG3
     - [13:0]
     - chips per millisecond (256 to 16,383, and the code length must divide it)
   * - ARG4
     - [31:0]
     - snapshot LO rate for a capture (band IF removal, cycles per input sample x 2^32)
   * - ARG5, ARG6
     - [31:0]
     - sample count at which a capture starts (0 means at the next sample)

The job takes the code staged for pseudo-channel 104 when the command executes, and the command
number names it. The checks, in this order, are:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Cause
     - Condition
   * - ``UNIT_ABSENT``
     - The build has no acquisition engine, or the build lacks the band (band 3 always)
   * - ``BAD_ARGUMENT``
     - ``noncoh`` is 0 or above 16, ``coh`` x ``noncoh`` is above 16, bins is 0 or above 64, or
       chips per millisecond is below 256
   * - ``NO_CODE``
     - No code is staged for pseudo-channel 104
   * - ``BAD_ARGUMENT``
     - Chips per millisecond is not a multiple of the staged code length L
   * - ``QUEUE_FULL``
     - The job queue holds 8 jobs

A Weil or memory code cannot be staged in a build without az_weil (`CHAN_CODE`_), so such a job
needs no check of its own.

BITSYNC
=======

Starts bit synchronization on channel c in one of 32 bit-sync slots. ARG0 [6:0] c, ARG0 [8] sum length
(0 for 1 ms, 1 for 3 ms), ARG0 [15:10] periods per bit minus one (default 19), ARG1 [15:0] margin in
normalized squared-error units x 256, ARG2 [15:0] minimum sums, ARG2 [31:16] maximum sums. The
channel must run with 1 ms dumps of one 1 ms code period each. The sums start with the first dump
that starts after the sample count at which the dispatcher executes the command, and never with the
first dump of a run (`Sums`_). Rejections:
``BAD_CHANNEL``, ``UNIT_ABSENT``, ``BAD_ARGUMENT`` (fewer than 2 or more than 20 periods per bit,
3 ms sums with fewer than 3 periods per bit, a minimum of 0 or more than 480 sums, or a maximum
below the minimum),
``CHANNEL_IDLE``, ``QUEUE_FULL`` (all slots busy).

SECONDARY_SEARCH
================

Searches channel c's secondary-code phase. ARG0 [6:0] c, ARG0 [8] apply the phase found at the next
code-period boundary, ARG1 [11:0] periods to correlate (1 to 4,095). The search uses the secondary
slot that the channel's code names and the length loaded into it. One search runs at a time, and
another is rejected with ``QUEUE_FULL``. Rejections: ``BAD_CHANNEL``, ``UNIT_ABSENT``,
``BAD_ARGUMENT`` (0 periods), ``CHANNEL_IDLE``, ``BAD_ARGUMENT`` (the channel already applies its
secondary code, or its slot holds no loaded code), ``QUEUE_FULL``.

Once a search with apply set is accepted, the dispatcher treats the channel as one that applies its
secondary code. A further search of it is rejected with ``BAD_ARGUMENT``, a ``SECONDARY_LOAD`` of
its slot with ``SLOT_IN_USE``, and a ``CHAN_UPDATE`` of its secondary index is checked against the
slot's length. The correlator applies the code with the slot's length as it stood at ``CHAN_START``,
so you must load the slot before you start the channel.

EPOCH
=====

ARG0 and ARG1 give the period N in samples (low and high word, 0 stops the epoch), ARG2 and ARG3 the
sample count ``E`` of the first epoch. Epochs fall on samples ``E`` + kN and are numbered from 0.
Every epoch sample is marked in its token, latches the measurements and raises one ``EPOCH`` event.

A new setting reaches the time base three core cycles after the dispatcher reads the sample count
(the value of ``SAMPLE_COUNT``) for its check. It decides every sample whose slot starts in that
cycle or later, and the old schedule decides, marks and reports the samples before. ``E`` is judged
against the count of the last sample that the old schedule decides. That is the count read, or one
more when a slot starts in the cycle of the reading or in the two cycles after it (the slot
sequencer's counter at 0, 11 or 12 at the reading). ``E`` must be greater than that count, or the
command is rejected with ``BAD_ARGUMENT`` (unless N is 0), so an accepted ``E`` always gets its
epoch. While the slot sequencer is not running (before the first sample, in a front-end reset and
while it realigns after a discontinuity), it can start in any cycle, so the next sample counts as
decided by the old schedule and ``E`` must be at least the count read plus 2. Before the first
sample ``SAMPLE_COUNT`` reads 0, so an ``E`` of 0 or 1 is rejected then. You cannot see when the
dispatcher runs a command, so leave a margin for the commands queued ahead of it.

PPS
===

ARG0 and ARG1 give the sample count ``P`` of the first edge, ARG2 [3:0] the core-cycle phase phi (0
to 12) within that sample's slot, ARG2 [8] stops the output when set, ARG3 the period in samples (0
means 40,920,000), ARG4 [15:0] the pulse width in samples (1 to 65,535, below the period). ``pps_o``
rises phi + 1 core cycles after the start of the slot of sample ``P`` (`Slot sequencer`_), stays
high for width samples and falls phi + 1 core cycles after the start of the slot of sample
``P`` + width. It rises again every period. Unless ARG2 [8] is set, a phase above 12, a width of 0, a width
at or above the period, or a ``P`` that is not greater than the count against which `EPOCH`_ judges
``E`` is rejected with ``BAD_ARGUMENT``. An accepted ``P`` therefore always rises.

A ``PPS`` command, a stop included, replaces the running schedule when it reaches the time base. A
pulse in progress ends there (``pps_o`` falls in the next core cycle), and an edge of the old
schedule that has not risen yet never rises. After a stop ``pps_o`` stays low.

The schedule counts samples, so it stops with the time base while the front end is in reset
(`Clocks and resets`_). Until the slot sequencer has realigned, ``pps_o`` keeps its level unless a
``PPS`` command reaches the time base. A pulse in progress stays high through the reset and falls
on its own sample after it. An edge that is due later in the slot in which the reset is first seen
comes phi + 1 core cycles after the start of the first slot after the realignment, which is the
slot of the next sample. Every later edge is late against real time by the samples that were not
counted in the reset, so you should program the PPS again after the ``SAMPLE_DISCONTINUITY`` event
of a front-end reset.

Tracking channels
*****************

Channel c lives in slice c / 13, context c mod 13. In every slot each context processes the slot's
sample of its band.

NCOs and carrier wipe-off
=========================

Each channel has a 32-bit carrier phase ``cp`` and rate ``cr`` and a code phase made of the prompt
chip ``k`` (within the period, 0 to L - 1), a 32-bit fraction ``f`` and a 32-bit rate ``kr``. Sample
n is processed with the phases that the channel holds at n. After it, ``cp += cr`` (mod 2^32) and
``f += kr``, and a carry out of ``f`` advances ``k`` by one chip (wrapping to 0 after L - 1). The code
rate is below half a chip per sample, so at most one chip advances per sample.

The carrier table index is ``cp[31:29]``. With cos = (14, 6, -6, -14, -14, -6, 6, 14) and sin = (6,
14, 14, 6, -6, -14, -14, -6) for index 0 to 7, the wiped sample is::

    I' = I cos + Q sin
    Q' = Q cos - I sin

Taps
====

Positions are counted in sixteenths of a chip. The prompt position is 16k + ``f[31:28]``. Tap j (very
early j = +2, early +1, prompt 0, late -1, very late -2) sits at prompt + j x (spacing + 1), so an early
tap reads a higher chip index. The tap's chip is its position divided by 16 (floor), taken modulo L
into the neighbouring period if needed, and its sixteenth is the position modulo 16.

The tap's sign is the XOR of:

- the primary chip (0 is +1, 1 is -1),
- the secondary chip of the tap's own period, when the secondary code is enabled: the period of the
  prompt, the previous one for a tap position below 0, or the next one for a position of 16L or
  above,
- the BOC subcarrier, when enabled: for m half-periods per chip (2, 4 or 8), bit (4 - log2 m) of the
  tap's sixteenth, so the subcarrier is +1 in the first half-period of every chip.

Each tap adds sign x I' and sign x Q' into its own pair of 28-bit accumulators.

Code-period boundaries and dumps
================================

A code-period boundary is the sample at which the prompt chip ``k`` has just wrapped from L - 1 to
0. The first sample ``S`` of a channel is a boundary only if its prompt chip is 0. The secondary
index advances by one (mod the secondary length) at every boundary.

A dump covers ``dump periods`` whole code periods from one boundary to another, and the boundary
sample belongs to the next dump. Samples before the first boundary of a channel form a first dump
with the short flag. The periods field counts whole periods, so this first dump reports 0. Pending changes (`CHAN_UPDATE`_, loop rate writes and a
secondary phase found by a search) apply at a boundary: the boundary sample and every later one use
the new values. When a ``CHAN_UPDATE`` or a secondary phase applies before the dump has reached its
dump periods, that dump closes at this boundary with the periods it has, its old update tag and the
short flag, and the next dump starts with the boundary under the new settings. A loop rate write
changes only the rates and never closes a dump. az_loop does not use short dumps.

A dump longer than 818,400 samples (20 ms) can overflow its 28-bit sums. It is still delivered, with
the long flag set.

Measurements
============

On an epoch sample every active channel latches its code phase (period count, ``k``, ``f``), carrier
phase (integer cycles and ``cp``) and both rates as they stand at the start of that sample, before any
change that applies on it. The period count is the number of boundaries since ``CHAN_START``,
including one that falls on the epoch sample itself but not sample ``S``. The integer carrier cycles
count the wraps of ``cp`` since ``CHAN_START``, one up for each wrap with a positive rate and one down
for each wrap with a negative rate, so together with ``cp`` they give the signed phase advance. All 104
channels therefore latch on the same sample. A channel latches only on epoch samples from its start
sample S on, so an epoch before S gives it no measurement.

Update tags and generations
===========================

The 4-bit generation of a channel increments with each ``CHAN_START``. Every dump, measurement and
event carries the generation of the run it belongs to, and a unit discards any result whose
generation no longer matches the channel, so nothing in flight for a stopped channel reaches its
successor.

Code generation
***************

LFSR codes
==========

Each LFSR is a Fibonacci register of n stages (2 to 17). Bit i of the state is stage i+1. One step
computes the feedback as the XOR of the stages whose tap bit is set, shifts every stage up by one
(stage i+1 takes stage i) and puts the feedback into stage 1. The output chip of a step is stage n
before the step. Tap and initial-state bits at or above bit n are ignored. For taps from the polynomial x^n + ... + 1, set tap bits n-1 and every bit i-1 for
each term x^i. The GPS C/A G1 register (1 + x^3 + x^10, all ones) is n = 10, taps 0x204, state 0x3FF.

Chip 0 of every code period is the output of the initial state. Register A restarts from its initial
state after every A short-cycle length chips (counted from the period start), and likewise B. Both
restart at every period boundary, every L chips. The chip is A's output, XOR B's output when B is
enabled (a Gold code). A truncated code is an m-sequence with L below 2^n - 1.

Weil codes
==========

With Legendre bit l(k) of prime p, insertion index i and inserted chips b0 to b6 (b0 in ARG4 [22]),
the Weil chip t of a code of length L = p + 7 is::

    w(k) = l(k) XOR l((k + w) mod p),  k in 0 .. p - 1
    chip(t) = w(t)          for t < i
    chip(t) = b(t - i)      for i <= t < i + 7
    chip(t) = w(t - 7)      for t >= i + 7

l(k) is bit k of the code RAM counted from the first bit of the table's first slot (ARG5 of
``CHAN_CODE``), as it stands when a window is read. You must build the table with ``LEGENDRE_BUILD``
before you start a channel or queue a job on the code, because nothing checks that the slots hold the
table of p. Windows are read for any start chip, including windows that contain the insertion, the
wrap of either term at p and the wrap of the code. A prime below 32 gives a code shorter than a
window, and the window then holds the code more than once.

Memory codes
============

Chip t of a memory code of length L is bit t of the code RAM counted from the first bit of its first
slot, for t from 0 to L - 1. The code can run over several slots. A code shorter than 32 chips repeats
within a window. Nothing checks that the bits have been loaded.

A Weil or memory code has no generator state, so ``CHAN_START`` needs no slew passes for it. The
engine places the start chip directly, and the preparation time does not depend on the start chip.

Code RAM
========

The code RAM holds 128 slots of 4,096 bits. It is written in 64-bit words, and word k from slot s
holds bits 64k to 64k + 63 counted from the first bit of s. A table or a code that is longer than a
slot continues in the next slots.

``LEGENDRE_BUILD`` writes ceil(p / 64) words from slot s. The bits from p to the end of the last word
are written as 0, and the rest of the last slot is not written. The build marks the squares of k = 1
to floor(p / 2), stepped by the incremental square, into a buffer of 1,024 bits, so it sweeps every k
once for each 1,024 bits of the table. With C = ceil(p / 1024) buffers, S = ceil(floor(p / 2) / 8)
sweep cycles and W = ceil(p / 64) words, ``done`` follows the command by 20 + C x S + W core cycles
(16,660 for p = 16,381) plus one cycle for each word write that meets a window read in its bank.

``CODE_LOAD`` writes ceil(n / 64) words from slot s, one a cycle as the read data arrives. The bits
from n to the end of the last word hold the rest of the last word read from system memory, and the
rest of the last slot is not written. The load is finished when its last word is in the RAM.

The read path reports a read error (SLVERR or DECERR on any word) with the last word of the load. That
word is not written, every word before it is written with the data that the read returned, and the
command is rejected with ``LOAD_ERROR``. Words outside the load keep their contents.

Window reads have priority over the writes of a load or a build. The RAM is split into 8 banks by the
three low bits of the word address, and a write waits only for a read of its own bank in the same
cycle. A window takes at most five word reads, two for each term and one for the first word of the
table when a term wraps. With 104 channels on Weil codes at 10.23 Mcps, every window refill meets its
deadline while a load or a build runs.

A refill must arrive within 28 chips of its request, 1,456 core cycles at 10.23 Mcps. Weil and
memory windows in az_weil hold credits of the code engine, which accepts no refill while six are
held, whatever the code type of the refill. An LFSR channel can therefore wait behind the Weil
channels. Because window reads never wait for the RAM and a window takes at most five reads,
az_weil answers the windows that it holds at a rate of at least one every five cycles, after a
latency of a few tens of cycles. An LFSR refill with every other channel ahead of it therefore
still arrives well within the deadline.

Secondary codes
===============

A secondary slot holds up to 2,048 chips. The chip for code period q of a channel is chip (s0 + q) mod
m of the slot, where s0 is the secondary index given at ``CHAN_START`` and m the slot's length.

Acquisition
***********

Jobs run one at a time in queue order. A job with the capture bit first captures ``coh`` x ``noncoh``
milliseconds of its band into the snapshot and then searches it. A job without it searches the
snapshot held. The held snapshot keeps its band, its first sample count and its length in
milliseconds until the next capture or a core reset. A job that finds no snapshot held, a held
snapshot of another band or fewer captured milliseconds than ``coh`` x ``noncoh`` is not searched.
Its record reports status 1 (rejected at start) with the peaks and noise floor 0. Each record
raises one ``ACQ_DONE`` event, which names its job, status and ring sequence. ``STATUS[12]`` is
set while a job is queued or running, and ``CHAN_CODE`` of pseudo-channel 104 is rejected with
``CHANNEL_BUSY`` during that time, so every queued job searches the code staged when it was queued.

A job's record status is one of these:

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Status
     - Meaning
   * - 0
     - Done. The snapshot was searched and the record holds its peaks and noise floor.
   * - 1
     - Rejected at start. No snapshot of the job's band and length was held, so nothing was
       searched.
   * - 2
     - Front-end reset during the capture (`Snapshot capture`_). Nothing was searched and no
       snapshot is held afterwards.
   * - 3
     - Sample discontinuity during the capture (`Snapshot capture`_). Nothing was searched and no
       snapshot is held afterwards.

Snapshot capture
================

A capture starts at the first sample whose count is at least the job's start count (at the next
sample for 0) and takes 8,184 x ``ms`` snapshot samples from 40,920 x ``ms`` input samples of its band,
after DC removal (an invalid sample is 0). Input sample j of the capture (j = 0 at the start sample)
is mixed with the LO phase ``lp`` = j x LO rate (mod 2^32), using the carrier table of `NCOs and
carrier wipe-off`_ with index ``lp[31:29]``::

    I' = I cos + Q sin
    Q' = Q cos - I sin

Snapshot sample m is the sum of I' and of Q' over input samples 5m to 5m + 4, rounded and saturated
to 4 bits::

    y = saturate((sum + 16) >>> 5, -8, 7)

The first sample count of the snapshot is the count of input sample 0. Tracking is not affected by a
capture.

An invalid input sample (``fe_valid_i`` low) enters the capture as 0 after DC removal, like any
other, and is counted. The held snapshot keeps that count, and every record that reports the
snapshot's first sample count gives it in word 12. It cannot exceed 654,720 (16 x 40,920).

The capture depends on the front end, and two events end it. Each ends a job whose capture has been
requested at any time until its last input sample has been taken, whether the job is waiting for its
start count or already capturing:

- a front-end reset (``fe_rst_ni`` low, as seen in the core clock), which gives status 2. This
  includes a front end that is already held in reset when the job leaves the queue, which ends the
  job as soon as it requests its capture.
- a sample discontinuity of the FIFO (`Slot sequencer`_), empty at a slot start or full at a push,
  which gives status 3. The job ends if the ``SAMPLE_DISCONTINUITY`` event with word 1 bit 1 or 2
  set is raised in a cycle after the one in which the capture request was taken and before its
  last input sample has been taken. A request taken in the cycle of the event is not ended, and
  its capture takes only samples after the gap. The samples on both sides of the gap never enter
  one snapshot.

The job is not searched. Its record has status 2 or 3, and its peaks, noise floor, first sample
count and words 12 and 13 are 0. It raises ``ACQ_DONE`` with that status like any other record, and
the next queued job then starts as usual. No snapshot is held after it, because a capture drops the
held snapshot when it starts, so a later job without the capture bit is rejected at start (status 1)
until a capture completes. A reset or a discontinuity after the last input sample of a capture has
been taken does not affect the job, and neither does one while no capture is requested. The
discontinuity that is raised when the front end leaves reset (word 1 bit 0) ends no capture. Every
capture that was requested while the reset was seen has already ended with status 2, and no sample
reaches a capture before that event.

Captures never overlap. The engine requests a capture only after the previous one has delivered its
last snapshot sample or has ended, and it searches a completed snapshot before the next job starts,
so a request follows the last input sample of a completed capture by at least 8,192 core cycles.
The front end relies on this rule. In the four core cycles after the one that takes the last input
sample, the last snapshot sample is still in the front end's pipeline, and a request taken in one of
those cycles while the front-end reset is seen ends at once and drops that sample.

Search
======

A job searches ``bins`` Doppler bins from the first bin in steps. For every bin and every millisecond
segment of the snapshot, the 8,184 samples of the segment are read as 8,192 points: point n of segment s reads
snapshot sample 8184 s + floor(1023 n / 1024). The Doppler is removed with a phase computed from that
absolute snapshot index, so coherent segments join without a phase step. The code replica has 8,192
points per millisecond, point n being chip floor(n x chips per ms / 8192) mod L. Its spectrum is
cached under the code's definition.

Each cell (bin, code phase n of 8,192) accumulates the coherent sum of ``coh`` segments' circular
correlations and then the sum of the squared magnitudes of ``noncoh`` such sums. The result gives the
three strongest cells, where a cell within one chip (8,192 / chips per ms points, circularly) of a
stronger cell in the same bin does not count, and the noise floor, the mean of all cells of the last
bin searched. The fixed-point arithmetic of the transforms is az_acqfft's and is documented with that
unit. The model is bit-exact to it.

Transform arithmetic
====================

The search uses two instances of az_acqfft, a streaming radix-2^2 single-path delay feedback
transform of 8,192 points. The forward instance takes a frame in natural order and returns its
spectrum X[k] = sum over n of x[n] e^(-j 2 pi n k / 8192) in bit-reversed order. The inverse instance
takes a spectrum in bit-reversed order and returns x[n] = sum over k of X[k] e^(+j 2 pi n k / 8192),
without a factor 1/8192, in natural order. The transform works in block floating point. You give
each frame an exponent e and a part bound q with its first point, and the unit scales the frame inside
the pipeline from these bounds, so that every delay line holds 20-bit parts. The frame leaves with
exponent e, and its output words times 2^e approximate the exact transform. All values are complex
with integer parts.

.. list-table::
   :header-rows: 1
   :widths: 25 10 65

   * - Port
     - Width
     - Meaning
   * - ``in_valid_i``
     - 1
     - a point enters, and the whole pipeline advances one step
   * - ``in_data_i``
     - 2 x 18
     - the point, real part in the upper half, two's complement
   * - ``in_exponent_i``
     - 5
     - exponent e of the frame, read with its position 0, unsigned
   * - ``in_bound_i``
     - 5
     - part bound q of the frame, read with its position 0, unsigned
   * - ``out_valid_o``
     - 1
     - an output point is present, in the cycle after each step once the pipeline is filled
   * - ``out_first_o``
     - 1
     - with ``out_valid_o``, the point is position 0 of a frame
   * - ``out_data_o``
     - 2 x 18
     - the output point
   * - ``out_exponent_o``
     - 5
     - exponent e of the frame being output, unsigned
   * - ``out_saturated_o``
     - 1
     - the frame being output broke a bound, so some of its values may have saturated

Frames and latency
------------------

A step is a cycle with ``in_valid_i`` high. Nothing moves in other cycles, and the outputs hold. Input
points are counted from 0 after reset, and point P has position t = P mod 8192 in frame P / 8192
(integer division), so frames follow each other with no gap. In the forward transform position t
carries x[t] at the input and X[rev(t)] at the output, where rev reverses the 13 bits of t. In the
inverse transform position t carries X[rev(t)] at the input and x[t] at the output.

Output point P appears in the cycle after the step that accepts input point P + 8224, with
``out_valid_o`` high. ``out_valid_o`` is low before that step and in every cycle that does not follow
a step. To get the last frame out, you feed 8,224 further points after its last point, for example a
frame of zeros and 32 more points. ``in_exponent_i`` and ``in_bound_i`` are read only in the step that
accepts position 0 of a frame. ``out_exponent_o`` and ``out_saturated_o`` change only with the first
point of a frame, so you can read both with ``out_first_o``. A core reset restarts the count at 0 and
loses the frames in flight. No value from before the reset enters a later output, so the first frame
after reset is as exact as any other.

Bounds and scaling
------------------

You choose the two bounds of a frame from what you know of its input before it starts:

- every part of every input point lies in [-2^q, 2^q - 1],
- B < 31 x 2^(12+e), where B is the sum of abs(re) + abs(im) over the frame's 8,192 input points.

A q above 17 acts as 17, which every 18-bit point meets. The smallest e and q that hold give the most
precise result, and every bit by which either is larger costs about 6 dB of precision. Larger values
are always safe, and e = 15 and q = 17 hold for every frame. Neither port has a default value, and
lint reports an instance that leaves either one open.

The unit scales a frame from its bounds alone. With L = e + 17 - q, the parts enter stage 1 as
a = x x 2^(19-q). After stage s they have been shifted right by J_s = min(s + 1, L) bits in all, so
stage s rounds its results by d_s = J_s - J_(s-1) bits, with J_0 = 0. This is min(2, L) bits in
stage 1 and 0 or 1 bit in every later stage.

Stages
------

A frame passes 13 stages, s = 1 to 13. Stage s combines the points whose positions differ only in
bit b_s, with b_s = 13 - s in the forward transform and b_s = s - 1 in the inverse. Writing a[t] for
the value at position t, stage s does the following:

1. In an even stage, a point whose position has bits b_(s-1) and b_s both set is multiplied by -j in
   the forward transform, (re, im) becoming (im, -re), or by +j in the inverse, (re, im) becoming
   (-im, re).
2. For every position t with bit b_s clear and u = t + 2^(b_s), the butterfly sets a[t] = a[t] + a[u]
   and a[u] = a[t] - a[u] with the values from before the step.
3. Each part v of the butterfly's results becomes saturate(round(v, d_s), -2^19, 2^19 - 1).
4. After stages 2, 4, 6, 8, 10 and 12, each point is multiplied by its twiddle c + j d, rounded and
   saturated to 20 bits::

       re' = saturate((re x c - im x d + 2^13) >>> 14, -2^19, 2^19 - 1)
       im' = saturate((re x d + im x c + 2^13) >>> 14, -2^19, 2^19 - 1)

A part x of an input point enters as saturate(x x 2^(19-q), -2^19, 2^19 - 1). Steps 1 and 2 are exact,
and round(v, k) is (v + 2^(k-1)) >>> k for k >= 1 and v for k = 0. Every delay line holds points of
20-bit parts, stage inputs in its first half and butterfly differences in its second, so the 8,191
points held in each direction take 327,640 bits.

Twiddles
--------

The twiddle of position t after stage 2p (p = 1 to 6) is c = C(m) and d = -S(m) in the forward
transform, or d = +S(m) in the inverse, with the exponent m given below. t[i] is bit i of t, and L
is the part of t below the named bit:

.. list-table::
   :header-rows: 1
   :widths: 22 45 33

   * - Transform
     - m
     - L
   * - forward
     - (L x (t[14 - 2p] + 2 t[13 - 2p])) x 2^(2p - 2)
     - t mod 2^(13 - 2p)
   * - inverse, p = 1 to 5
     - (L x (2 t[2p] + t[2p + 1])) x 2^(11 - 2p)
     - t mod 2^(2p)
   * - inverse, p = 6
     - L x t[12]
     - t mod 4096

m stays below 6,144. C(m) and S(m) come from a table of the first octant. For k = 0 to 1024 it holds
TC[k] = round(16384 cos(2 pi k / 8192)) and TS[k] = round(16384 sin(2 pi k / 8192)), rounded to
the nearest integer (no value falls on a tie). TC[0] = 16384, TS[0] = 0 and TC[1024] = TS[1024] =
11585. With o = m / 1024 (integer division) and r = m mod 1024:

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - o mod 4
     - C(m)
     - S(m)
   * - 0
     - TC[r]
     - TS[r]
   * - 1
     - TS[1024 - r]
     - TC[1024 - r]
   * - 2
     - -TS[r]
     - TC[r]
   * - 3
     - -TC[1024 - r]
     - TS[1024 - r]

For o of 4 or more, both values are negated.

Exponent and output words
-------------------------

Each part v of the result of stage 13 becomes the output word::

    y = saturate(round(v, r), -131072, 131071),   r = e + 19 - q - J_13

The shift r is 2 whenever L <= 14. The frame leaves with exponent e in ``out_exponent_o``, which is the sum of
the shifts applied to the frame (J_13 + r) less the 19 - q bits by which it was raised at the input.

``out_saturated_o`` is set for a frame that breaks a bound, that is when B >= 31 x 2^(12+e) or a part
of an input point lies outside [-2^q, 2^q - 1]. The unit knows this once the frame's last point has
entered, before the frame's first output point. A frame that keeps both bounds never saturates. Its
parts stay below 2^18.5 where they are bounded by q, and below 31/32 of 2^19 where they are bounded by
B, and the margins exceed what the rounding of 13 stages and six twiddles can add. A frame that
breaks a bound passes the same rules, with every saturation that they call for, and the flag does
not tell whether a value actually saturated.

Precision
---------

The unit test (rows ``acqfft_forward`` and ``acqfft_inverse``) compares every frame bit for bit with a
model of these rules and with NumPy's transform, and requires a quantization SNR of at least 55 dB
for every frame that keeps its bounds. The SNR is the energy of NumPy's result over the energy of the
difference. The test gives each frame its smallest bounds, or breaks one on purpose, and checks
``out_saturated_o`` on every frame. Both directions gave these figures for their seeded frames:

.. list-table::
   :header-rows: 1
   :widths: 52 12 12 24

   * - Frame
     - e
     - q
     - SNR
   * - random parts over the full 18-bit range
     - 14
     - 17
     - 60.4 to 60.5 dB
   * - complex tone of random frequency, 0.5 to 1 of full scale
     - 13, 14
     - 17
     - 60.2 to 63.3 dB
   * - single point of 2^15 to 2^17
     - 0, 1
     - 16, 17
     - 86.3 to 88.3 dB
   * - every point 131071 - j131072
     - 15
     - 17
     - 105.4 dB
   * - random full-scale signs
     - 15
     - 17
     - 61.1 dB
   * - Gaussian parts with a deviation of 20
     - 2
     - 7
     - 59.0 to 59.1 dB
   * - tone given an exponent 3 below its bound (flagged)
     - 10
     - 17
     - 5.2 to 5.4 dB
   * - random parts given q = 15 (flagged)
     - 14
     - 15
     - 3.7 dB

Search arithmetic
=================

The search runs as a stream of 8,192-point frames through the forward transform, the conjugate
multiply, the inverse transform and the accumulators, one point per core cycle. This section gives
its fixed-point rules, so that a model fed with the snapshot, the code chips and the rules of
`Transform arithmetic`_ reproduces every record bit for bit. Shifts written ``>>>`` are arithmetic,
and round(v, k) means (v + 2^(k-1)) >>> k for k >= 1 and v for k = 0.

Jobs, spectra and timing
------------------------

Eight jobs can wait in the queue besides the one that runs. A job leaves the queue when it starts,
so ``ACQ`` gets ``QUEUE_FULL`` while eight jobs wait. ``STATUS[12]`` stays set until the record of
the last job has been handed to the acquisition ring's queue, so it can read 0 while that record's
``ACQ_DONE`` event still waits for the events queue. A job rejected at start reports the
first sample count and the invalid-sample count of the held snapshot, or 0 when none is held.

The unit caches two code spectra, each tagged with the whole code definition and the chips per
millisecond. A job whose tag matches a valid entry skips the spectrum pass and requests no chips.
Otherwise the spectrum pass replaces an invalid entry, the lower one first, or else the entry that
the last searched job did not use. A code RAM write (``CODE_LOAD``, ``LEGENDRE_BUILD``)
invalidates the Weil and memory entries for as long as it runs, from the cycle after the code RAM
takes the command until its last word is written, which is before its ``CMD_DONE``. This holds
whichever slots it writes. A spectrum pass that overlaps any part of that time therefore leaves no
valid entry, even when it starts after the command, although the job that ran it searches with it.

The search of a job starts when it leaves the queue, or when its capture ends. Its frames then
follow each other with no gap: the spectrum frame on a cache miss, and for every bin b (0 to bins - 1)
the segments s = 0 to ``coh`` x ``noncoh`` - 1. Zero frames follow until the last segment has left the
inverse transform. Segment s belongs to coherent group s / ``coh`` (integer division). With F frames
(bins x ``coh`` x ``noncoh``, plus one on a cache miss), the record leaves about (F + 3) x 8,192 + 70
cycles after the search starts, plus the cycles that the spectrum pass waits for chips. A 41-bin
search with ``coh`` 1 and ``noncoh`` 10 on a cache miss took 3,391,617 cycles with a chip latency of
120 cycles.

Doppler wipe-off
----------------

Bin b has the Doppler f_b = first bin + b x bin step Hz, with the first bin signed and the step
unsigned, in 32-bit two's complement. Its phase rate in cycles per snapshot sample x 2^32 is::

    r_b = floor(f_b x 550293210 / 2^20) mod 2^32        (550293210 = round(2^52 / 8184000))

Point n of segment s reads snapshot sample m = 8184 s + floor(1023 n / 1024) (I and Q, 4 bits each)
with the phase ph = m x r_b mod 2^32 and the table index k = ph[31:26]. The table has 64 entries,
cos_k = round(127 cos(2 pi k / 64)) and sin_k = round(127 sin(2 pi k / 64)), whose first quarter
(sin_k for k = 0 to 16) is 0, 12, 25, 37, 49, 60, 71, 81, 90, 98, 106, 112, 117, 122, 125, 126, 127.
The point entering the forward transform is::

    w_re = 64 (I cos_k + Q sin_k)
    w_im = 64 (Q cos_k - I sin_k)

The phase steps of 1/64 cycle cost less than 0.01 dB of detection, where the 8-entry table of the
tracking channels would cost 0.2 dB.

Every segment, and every zero frame after the last one, enters the forward transform with the bounds
e = 14 and q = 17 (`Bounds and scaling`_). They hold for any snapshot, because a part of w is at
most 64 x 8 x 180 = 92,160 and abs(w_re) + abs(w_im) is at most 64 x 16 x 180 = 184,320, so a
frame sums to less than 8,192 x 184,320 < 31 x 2^26. Here 180 is the largest abs(cos_k) +
abs(sin_k) of the table.

Replica and spectrum
--------------------

The chips come from pseudo-channel 104 as chip 0, 1, 2 and on of the code, across its periods. Point
n of the replica is +65536 for chip floor(n x chips per ms / 8192) equal to 0 and -65536 for 1, with
a zero imaginary part. The replica enters the forward transform with the bounds e = 13 and q = 17,
which it meets exactly, so its spectrum C has exponent e_C = 13. C is cached in the transform's
output order. Every replica has the same energy, so the square root of the sum of abs(C)^2 over the
frame is 8192 x 65536 / 2^13 = 65,536, apart from the transform's rounding.

Conjugate multiply
------------------

Point q of a segment's forward output X (exponent e_F) meets point q of C::

    P_re = X_re C_re + X_im C_im
    P_im = X_im C_re - X_re C_im
    Z    = saturate(round(P, 9), -131072, 131071)      (each part)

A part of Z is clipped when round(P, 9) lies outside [-131072, 131071]. The words of a noise-like
segment's product sit near 2^8, so only a strong or narrow-band input (a full-scale tone, or a
full-scale code that matches the replica) can clip. Z enters the inverse transform with the bounds
e = 7 and q = 17. The inverse transform returns y in natural order with exponent e_I = 7. The
segment exponent is x = e_F + e_C + e_I - 26, so that y x 2^x approximates the circular correlation
corr[n] = sum over p of w[p] x c[(p - n) mod 8192] / 64, where c is the replica divided by 65536.

The bounds of Z hold for every frame. The part bound holds because Z has 18-bit parts. For the sum
bound, write N(v) for the square root of the sum of abs(v)^2 over a frame. The frame's sum of
abs(Z_re) + abs(Z_im) is then at most sqrt(2) x N(X) x N(C) / 512 + 8,192 by the Cauchy-Schwarz
inequality, the last term being the rounding of 16,384 parts. By Parseval's theorem N(X) is at most
8192 x max abs(w) / 2^14 = 46,190, because abs(w) is at most 64 x sqrt(128) x 127.6 = 92,379
(127.6 is the largest magnitude of a table entry), and N(C) is 65,536. The rounding of the two transforms adds
less than 250 to each, so the sum stays below 8.5 x 10^6, about half of 31 x 2^19 = 16,252,928.

The forward transform's bounds (`Doppler wipe-off`_, `Replica and spectrum`_) and the inverse
transform's bounds hold for every snapshot and every code, so neither transform flags a search
frame. Word 13 of the record (`Acquisition record (ring 2, 64 bytes)`_) counts the job's frames in
which a value saturated, and in practice it therefore counts the segments with a clipped part of Z.
A frame counts once, when one of the following holds:

- the spectrum frame of a cache miss is flagged by the forward transform (``out_saturated_o``),
- a segment is flagged by the forward transform, has a clipped part of Z, or is flagged by the
  inverse transform.

The zero frames that follow the last segment are not counted, and the count saturates at 0xFFFF.

Coherent and non-coherent sums
------------------------------

Within a coherent group, the sum g (22-bit two's complement parts) and its exponent E start with the
first segment as g = y and E = x. Each later segment aligns both to t = max(E, x)::

    g = saturate(round(g, t - E) + round(y, t - x), -2^21, 2^21 - 1),   E = t

After the last segment of the group, with k_c = ceil(log2 coh) (0 for ``coh`` = 1, 4 for 9 to 16)
and s = 2 (E + k_c) - 24::

    h = round(g, k_c)                                   (18-bit parts)
    m = h_re^2 + h_im^2                                 (36-bit unsigned)
    p = m x 2^s, saturated to 2^32 - 1                  for s >= 0
    p = round(m, -s)                                    for s < 0

A cell's value is the sum of p over the ``noncoh`` groups, saturated to 2^32 - 1. It is therefore
the non-coherent sum of abs(corr)^2 / 2^24. Because abs(corr) stays below 2^23.5, the largest value
at ``coh`` x ``noncoh`` = 16 is below 2^31, so neither the coherent sum nor the cell value can
saturate.

Peaks and noise floor
---------------------

A cell (b, n) is a candidate unless a cell (b, (n + d) mod 8192) or (b, (n - d) mod 8192) with
1 <= d <= 31 and d x chips per ms < 8192 has a larger value. The record gives the three candidates
with the largest values, largest first. Among equal values the lower bin comes first, then the lower
point. Because ``ACQ`` takes no chip rate below 256 chips per ms, the suppression covers every
point less than one chip away (31 points at 256 chips per ms, 16 at 511 and 8 at 1,023).

The noise floor is floor(sum of the 8,192 values of the last bin / 8192).

Loops
*****

For every dump of a channel with loops enabled that is not short, az_loop computes from prompt P,
early E, late L and the previous prompt:

- phase error e_p in cycles: atan(Q_P / I_P) / 2 pi for Costas, atan2(Q_P, I_P) / 2 pi for a pilot,
- frequency error e_f in cycles per dump: atan2(cross, dot) / 2 pi with cross = I' Q - Q' I and dot =
  I' I + Q' Q of the previous prompt (I', Q') and P, halved into the Costas range for data channels,
- code error e_c: (abs(E) - abs(L)) / (abs(E) + abs(L)).

Errors are in units of 2^-16 (cycles, cycles per dump, or the normalized code error). Each
coefficient word holds a signed mantissa m in [23:0] and a right shift s in [28:24] (`Coefficients`_).
The filter states are held with 16 more fraction bits than the NCO rates (2^-48 cycles or chips per
sample), and the product of a coefficient with an error e is (m x e + 2^(s-1)) >>> s in those units,
rounded to nearest (no rounding term when s is 0). The second-order state v and the third-order state
a update as::

    a  = a + K3 e_p + F2 e_f              (third order only, F2 only with FLL assist)
    v  = v + a + K2 e_p + F1 e_f          (F1 only with FLL assist)
    carrier rate = (v + K1 e_p + 2^15) >>> 16
    code rate    = code base + ((carrier rate - carrier reference) x R + 2^19) >>> 20
                   + (D1 e_c + 2^15) >>> 16

``CHAN_START`` sets v to its carrier rate times 2^16, a to 0, the carrier reference to its carrier
rate and the code base to its code rate. A ``CHAN_UPDATE`` that sets a rate reseeds v, the carrier
reference and the code base at its boundary (`Reseed`_).

The code loop is carrier aided through R and first order in its own error.

The new rates are written to the channel's pending set and apply at the next boundary. The
narrow-band to wide-band power ratio over the C/N0 window gives the C/N0 estimate. Phase lock is
declared when the window's normalized cos 2 e_p estimate exceeds the phase-lock threshold / 2^8, and
code lock when the power ratio exceeds the code-lock threshold / 2^4. Each change of either lock
raises a ``LOCK`` event. Whenever a ``CHAN_UPDATE`` applies at a boundary, the loop's rates for that
boundary are discarded, even if the update changes no rate.

Coefficients
============

A coefficient word holds the gain m / 2^s in filter-state units per error unit, with the signed
mantissa m in [23:0] and the right shift s (0 to 31) in [28:24]. Bits [31:29] are ignored. The word
spans gains from 2^-31 to 2^23 - 1.

You get the words from the loop bandwidths in three steps. First compute the gains from the noise
bandwidths B_n (PLL), B_f (FLL) and B_d (DLL) in Hz and the dump time T in seconds:

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Loop
     - Gains
   * - second-order PLL
     - w = B_n / 0.53, K1 = sqrt(2) w, K2 = w^2 T, K3 = 0
   * - third-order PLL
     - w = B_n / 0.7845, K1 = 2.4 w, K2 = 1.1 w^2 T, K3 = w^3 T^2
   * - FLL assist, second-order PLL
     - F1 = B_f / 0.25, F2 = 0
   * - FLL assist, third-order PLL
     - w_f = B_f / 0.53, F1 = sqrt(2) w_f, F2 = w_f^2 T
   * - DLL at spacing field p
     - D1 = 4 B_d max(1 - (p + 1) / 16, 1 / 16)

F1 and F2 are 0 without FLL assist. Then scale each gain g (hertz per cycle, hertz per cycle per
dump, or chips per second per unit of normalized code error) to filter-state units,
G = g x 2^32 / 40.92 MHz. Finally take the largest s of 31 or less for which
abs(round(G x 2^s)) <= 2^23 - 1, and m = round(G x 2^s).

For PLL bandwidths of 1 to 50 Hz of either order, FLL bandwidths of 1 to 30 Hz, DLL bandwidths of
0.05 to 5 Hz at any spacing and dumps of 1 to 20 ms, the largest gain is K2 of a 50 Hz second-order
PLL with 20 ms dumps (G = 18,683, s = 8) and the smallest is K3 of a 1 Hz third-order PLL with 1 ms
dumps (G = 0.000217, s = 31, m = 466,848). Every word of that range therefore keeps at least 19
significant bits, and the largest stays 449 times below the top of the word.

Loop arithmetic
===============

az_loop keeps the state of every channel in its own RAM and changes it only through operations that
the dispatcher sends in command order, and through the dumps of the correlator. Every operation and
every dump carries the channel's generation. Apart from ``START``, the engine ignores an operation
or a dump whose generation differs from that of the channel's last ``START``, or that names a
stopped channel.

.. list-table:: Operations
   :header-rows: 1
   :widths: 14 20 66

   * - Operation
     - Sent at
     - Effect
   * - ``START``
     - ``CHAN_START``
     - Sets the generation and the loop enable of ``CHAN_START``, v = carrier rate x 2^16, a = 0,
       and sets the carrier reference, the code base and the last rates to the start rates. It drops
       every staged, bound and active setting and a waiting reseed, clears the C/N0 window, the
       previous prompt and the previous boundary, and sets the C/N0
       output and both lock bits to 0 without an event.
   * - ``STOP``
     - ``CHAN_STOP``
     - Stops the channel and sets its C/N0 output and lock bits to 0 without an event.
   * - ``STAGE``
     - ``CHAN_LOOP``
     - Stores the settings as the staged set. Nothing else changes.
   * - ``BIND``
     - ``CHAN_UPDATE`` with the loop, carrier-rate or code-rate bit
     - With the loop bit, makes the staged set the bound set with the update's tag t and leaves
       nothing staged. This part is ignored when nothing was staged since the last ``BIND`` with the
       loop bit or ``START``. With a rate bit, makes a reseed wait with tag t (`Reseed`_).

The engine takes operations ahead of dumps that wait in its input queue. A dump still queued at a
``STOP`` is therefore ignored, one queued at a ``START`` carries the old generation, and one queued
at a ``BIND`` carries an older tag.

Tag rule
--------

A bound set becomes the active set at the first dump of the channel whose tag d satisfies
(d - t) mod 256 < 128, whether or not that dump is short. The dump is then processed with the new
set, and the loop enable becomes the set's enable bit. Two updates that reach one boundary leave only
the later tag in the dumps, and the rule still applies the set. At most one bound set waits per
channel. A second ``BIND`` before any dump reaches the first tag replaces the waiting set, so the
dumps that carry the first tag keep the previous settings.

A dump is processed when the channel's loop is enabled, an active set exists and the dump is not
short. Every other dump of the channel only records its boundary count and clears the previous
prompt. This includes every dump that arrives before the channel's first set applies, so a loop
enabled at ``CHAN_START`` waits, with its start rates, for the ``CHAN_UPDATE`` that binds its first
settings. A processed dump produces one rate write, which carries the channel's generation, unless a
reseed waits for a later tag.

Reseed
------

A ``BIND`` with a carrier rate C or a code rate K makes a reseed wait for the channel with the
update's tag t. A second such ``BIND`` before any dump reaches the waiting tag adds its rates to the
waiting reseed, a rate carried by both taking the later value, and moves the tag to its own. The
reseed applies at the first dump of the channel whose tag d satisfies (d - t) mod 256 < 128, whether
or not the dump is short or processed. It changes the filter before the dump is processed:

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - State
     - Rate commanded
     - Rate not commanded
   * - v
     - C x 2^16, with C taken as signed
     - kept
   * - carrier reference
     - C
     - last carrier rate
   * - code base
     - K
     - last code rate

The state a is kept and the previous prompt is cleared, so the dump's e_f is 0. The last rates are
the start rates after ``START``, the carrier reference and code base after a reseed, and the rates
that every processed dump computes, whether or not it writes them. With C alone the code rate
therefore stays where the loop had it, and with K alone the code loop starts from K without an
aiding step.

While a reseed waits, a processed dump whose tag precedes it ((d - t) mod 256 >= 128) is processed as
usual, but its rate write is dropped. Because the dispatcher sends the ``BIND`` before the update
reaches the correlator, such a write would apply at the update's boundary, where it is discarded, or
after it, where it would overwrite the commanded rates. The commanded rates therefore hold from the
update's boundary until the rate write of the first processed dump with the new tag, which starts
from them.

CORDIC
------

One CORDIC computes every angle, magnitude and quotient. Its x and y are 34-bit two's complement
and its z is in units of 2^-24 (of a cycle in circular mode). An iteration i (0 to 17) uses the
values before the iteration, and ``>>>`` is an arithmetic shift that rounds toward minus infinity.

Circular vectoring of a dump sum (I, Q) starts from x = 16 I, y = 16 Q. When x < 0, x and y are
negated and z starts at +2^23 if Q >= 0 and -2^23 if Q < 0, otherwise z starts at 0. Then, for i = 0
to 17::

    y >= 0:  x += y >>> i,  y -= x >>> i,  z += A[i]
    y <  0:  x -= y >>> i,  y += x >>> i,  z -= A[i]

    A[i] = round(2^24 x atan(2^-i) / 2 pi)
         = 2097152, 1238021, 654136, 332050, 166669, 83416, 41718, 20860, 10430,
           5215, 2608, 1304, 652, 326, 163, 81, 41, 20

The final x is the magnitude (about 26.35 times the magnitude of I + jQ, with no gain
compensation) and the final z the angle. Linear vectoring (division y / x with x > 0) keeps x,
starts at z = 0 and runs::

    y >= 0:  y -= x >>> i,  z += 2^(24 - i)
    y <  0:  y += x >>> i,  z -= 2^(24 - i)

Discriminators
--------------

Errors are integers in units of 2^-16. Reducing a 16-bit value w modulo 2^16 means taking it as a
16-bit two's complement number.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Error
     - Computation
   * - theta
     - Prompt angle: the z of circular vectoring on (I_P, Q_P), as (z + 128) >>> 8 reduced modulo
       2^16, in [-32768, 32767]. It is 0 when I_P and Q_P are both 0.
   * - e_p
     - Pilot: theta. Costas: fold(theta), where fold(w) is w - 32768 for w >= 16384, w + 32768 for
       w < -16384 and w otherwise, so e_p lies in [-16384, 16383].
   * - e_f
     - With FLL assist and a previous prompt: D = (theta - theta_prev) reduced modulo 2^16, and e_f is
       D for a pilot and fold(D) for Costas. Otherwise e_f = 0.
   * - e_c
     - m_E = x_E >>> 1 and m_L = x_L >>> 1 from the circular magnitudes of early and late. When
       m_E + m_L = 0, e_c = 0. Otherwise linear vectoring with x = m_E + m_L, y = m_E - m_L gives
       z, and e_c = (z + 128) >>> 8, in [-65536, 65536].

The difference of the two quantized angles stands for atan2(cross, dot), and fold stands for the
halving into the Costas range. The previous prompt angle theta_prev is that of the channel's last
processed dump. It exists only when the dump just before the current one was processed in the same
run, so a short or skipped dump, a ``START``, a reseed and a settings change that disables the loop
all clear it.

Filter widths
-------------

The products and the filter follow `Loops`_ with these widths. v and a are 48-bit two's complement
and wrap. The carrier rate is bits [47:16] of (v + K1 e_p + 2^15) taken as a signed 32-bit value,
the aiding term multiplies the exact 33-bit difference of it and the carrier reference by the
unsigned 16-bit R, and the code rate wraps modulo 2^32. The K3 and F2 terms enter a only with the
third-order bit, and a enters v in every dump, so a switch back to second order keeps the last a.

C/N0 window
-----------

Each processed dump adds its prompt to the channel's window. The window length M is the C/N0 window
of the active set (0 acts as 1). A settings change does not restart the window, and the window ends
at the dump that brings its count to M or more.

While the active set has the loop enable clear, no dump is processed, so no window ends, the C/N0
output and both lock bits keep their values, no ``LOCK`` event is raised, and the open window keeps
its sums for the next enabled set.

The prompt is scaled to 16 bits by a shift sh that is fixed for the whole window. With b(x) the
bit length of the magnitude of x (0 for x = 0), B is the larger of b(I_P) and b(Q_P). At the
window's first dump, sh = max(0, max(B, B_prev) - 12), where B_prev is the largest B of the
previous window (0 after ``START``). Then, for every dump of the window::

    I_s = saturate(I_P >>> sh, -32768, 32767)
    Q_s = saturate(Q_P >>> sh, -32768, 32767)
    pilot:   S_I += I_s,     S_Q += Q_s
    Costas:  S_I += |I_s|,   S_Q += Q_s, negated when I_s < 0
    W += I_s^2 + Q_s^2
    X += I_s^2 - Q_s^2

S_I and S_Q are 24-bit signed, W is 39-bit unsigned and X 40-bit signed, and all restart at 0 after
a window. At the window's last dump, with N the dump's length in samples (its boundary count minus
the previous dump's, modulo 2^32)::

    P   = S_I^2 + S_Q^2
    num = P - W
    den = M W - P

    C/N0 = 0                   when num <= 0 or no previous boundary is known
         = 65535               when den <= 0
         = clamp(((D x 49321 + 2^15) >>> 16) + 19487, 0, 65535)
           with D = LG(num) - LG(den) - LG(N)

LG(x) = 1024 p + T[f] for x >= 1, where p = floor(log2 x) and f is the six bits of x below its
leading one (zeros below bit 0). T[j] = round(1024 log2(1 + j / 64)) for j = 0 to 63::

    T = 0, 23, 45, 68, 90, 111, 132, 153, 174, 194, 214, 234, 254, 273, 292, 311,
        330, 348, 366, 384, 402, 419, 436, 454, 470, 487, 504, 520, 536, 552, 568, 584,
        599, 614, 629, 644, 659, 674, 689, 703, 717, 731, 745, 759, 773, 787, 800, 813,
        827, 840, 853, 866, 879, 891, 904, 916, 929, 941, 953, 965, 977, 989, 1001, 1012

The output is in units of 1/256 dB-Hz. This is 10 log10((mu - 1) / (T_d (M - mu))) for the power
ratio mu = P / W and the dump time T_d = N / 40.92 MHz. LG(N) with N = 0 is 0.

Lock detectors
--------------

At the end of every window, with the thresholds of the active set::

    phase lock = 256 X > phase-lock threshold x W
    code lock  = 16 P  > code-lock threshold x W

Both bits and the C/N0 output change together. When either lock bit changes, az_loop raises a
``LOCK`` event with the new bits and the generation. Its words 2 and 3 hold the boundary count of
the dump that ended the window. A ``LOCK`` event that finds the events queue full is counted as
lost.

Input queue and rates
---------------------

az_loop takes every dump of every channel into a 128-entry queue and keeps ``dump_ready_o`` high
out of reset. A dump that finds the queue full is dropped and sets ``ERR_STATUS[13]``. The engine
takes a new dump or operation every 4 core cycles, and a channel's next dump or operation starts
at least 36 cycles after its previous one. A rate write reaches the correlator about 53 cycles
after its dump leaves the queue, so it applies at the channel's next boundary after that.

Bit synchronization
*******************

az_bsync forms sums x_i of ``tint`` (1 or 3) consecutive 1 ms prompt I values, starting with the first
dump that starts after the command is executed. The sums are scaled to the reference method's scale (a whole bit
in a 3 ms sum is +3 or -3) by an amplitude estimate, the mean of abs(x_i) / ``tint`` over a head of
the first H = min(N, 32) sums, N being the minimum number of sums. For alignment a (0 to ppb - 1, ppb = periods per
bit) and a data sequence d, millisecond m belongs to bit floor((m - a - 1) / ppb) + 1 and the template
value of a sum is the sum of its milliseconds' bits. The squared-error metric of a hypothesis is
Sigma (x_i - template_i)^2. A 40-state trellis (alignment times current sign) keeps, for each state,
the best metric of any data sequence, so its decision equals the exhaustive search over every
alignment and every sequence.

The search decides once at least the minimum number of sums are in and the best alignment's metric
beats every other alignment's best metric by more than the margin. It reports ``BITSYNC`` with status
decided, the edge a (the index, counted from 0 at the start of the first sum, of the last millisecond
of the old bit), the first 64 decided data signs (starting with the bit, possibly partial, in which the
first sum starts) and the dump sequence number of the first summed dump. An all-ones
(or all-minus-ones) stream gives every alignment the same metric, so it stays undecided and ends with
status undecided at the maximum number of sums. For the reference method's worked sequence of 3 ms
sums +3, +3, +1, -3 (six times), +1, +3, +3, +3 the edges are 7 and 27 ms and the bits +1, -1, +1.

The secondary-code search runs on a channel that tracks without its secondary code: its code names
a secondary slot (``CHAN_CODE`` ARG0 [19:18]) but leaves the secondary enable (ARG0 [16]) clear, so
the prompts still carry the secondary chips. The search correlates the channel's 1 ms prompt signs
against the slot's code at every phase and reports the phase with the largest correlation magnitude
(the data sign is ignored) in a ``SECONDARY`` event, as the secondary index of the first correlated
period. With apply set, the index that phase implies for the period starting at the next boundary
enters the channel's pending set, and from the boundary at which it applies the channel applies its
secondary code from that slot, exactly as if it had started with the secondary enabled and that
index. The channel keeps the secondary code until it stops.

Bit-sync arithmetic
===================

az_bsync has 32 bit-sync slots and one secondary search. ``BITSYNC`` takes the lowest free slot. A
slot follows the dumps of its channel and generation and ignores every other dump. It stays busy
(``slots_full_o``, ``CHAN_STATUS[7]``) until its event has been accepted. The engine handles these
command values, and the dispatcher rejects any other with ``BAD_ARGUMENT``:

- periods per bit (ppb) from 2 to 20, and at least ``tint``,
- minimum sums N from 1 to 480,
- maximum sums at least N.

Sums
----

A slot skips every dump of its channel up to and including the first dump whose boundary count is
above the command's sample count, because that dump was running when the command executed. The next
dump is the first summed dump, and its sequence number goes into the event. Every later dump must
carry the next sequence number (modulo 2^16) until the slot has formed its maximum number of sums.
A dump that does not (a dump was lost in the correlator or in the input queue of az_bsync) is a
gap. The slot takes no dump after a gap, and a partial 3 ms sum is dropped, but every sum formed
before the gap still goes through the trellis. If one of those sums decides, the event reports
decided as usual. Otherwise the slot ends with status aborted once the last of them has been
taken. Dumps after the maximum number of sums are not checked, so a gap there changes nothing.
Note that the first dump of a run (sequence number 0) is skipped even when the command was executed
before the run began.

Sum x_i is the exact sum of ``tint`` consecutive 28-bit prompt I values (30 bits).

Scaling
-------

The amplitude estimate is S, the sum of abs(x_i) over the head of H = min(N, 32) sums, i = 0 to
H - 1 (exact, below 2^34). Sums after the head do not change S, even when N is larger. Every sum,
the head included, is then scaled to y_i, in units of 1/256 of a normalized millisecond (a whole bit
in a 3 ms sum is near +/-768)::

    y_i = saturate(round(256 x tint x H x x_i / S), -32767, +32767)

The rounding is to nearest, with halves away from zero. S = 0 gives y_i = 0 for every sum. The
trellis needs S before it can take sum 0, so the head waits in the slot's buffer, which holds 32
sums. Once S is known, the head enters the trellis in order, and every later sum follows as it
arrives. For example, with N = 333 the trellis runs sums 0 to 31 once sum 31 is in, then sums 32
to 332 one by one, and the first decision can come after the 333rd sum.

Metric
------

The template value T of a sum is the sum of its milliseconds' bits (+1 or -1 each), so T is odd and
lies between -``tint`` and +``tint``. A sum adds the branch cost::

    c(T) = 256 T^2 - 2 T y_i

to the metric of a hypothesis. This is 256 x ((y_i / 256 - T)^2 - (y_i / 256)^2), the squared error in
1/256 units less a term that every hypothesis shares, so every comparison and every difference of
two metrics equals that of the squared-error metric. Metrics start at 0 and are 36-bit two's
complement, which cannot overflow within 65,535 sums.

Trellis
-------

State (a, s) holds alignment a (0 to ppb - 1) and the sign s of the bit that holds the latest summed
millisecond. Sum i covers milliseconds ``tint`` x i to ``tint`` x i + ``tint`` - 1. For alignment a,
d = (a + 1 - ``tint`` x i) mod ppb is the offset in the sum of the first millisecond of a new bit. The
sum holds a bit edge when d < ``tint``, except for sum 0 with d = 0, where millisecond 0 begins bit 0.

- Without an edge, M'(a, s) = M(a, s) + c(s x ``tint``).
- With an edge, M'(a, n) = min over o of M(a, o) + c(o x d + n x (``tint`` - d)), for new sign n and
  old sign o. On a tie the old sign +1 is taken.

Each state keeps the signs of the first 64 bits of its path (bit k of the word is bit k of the data,
1 for -1, and 0 beyond the end of the path) and the number of bits in the path. A new state takes
the word of the predecessor it chose and adds n as the next bit. Before sum 0, state (a, s) has metric
0 and the single bit s.

Decision
--------

After each sum n (counted from 1) with n >= N, the engine finds for each alignment
A(a) = min(M(a, +1), M(a, -1)), the best alignment a* with the smallest A (the lowest a on a tie) and
A2, the smallest A of the other alignments. The search is decided when A2 - A(a*) is greater than the
margin of the command (ARG1 [15:0], in the same 1/256 units). The event then reports edge a* and the
sign word of state (a*, +1), or of (a*, -1) when its metric is smaller. Otherwise, when n equals the
maximum sums, the event reports status undecided.

These tie rules make the trellis keep, among data sequences of equal metric, the one whose last
differing bit is +1. An exhaustive search gives the same signs when it breaks ties that way.

An undecided or aborted event carries edge 0 and sign word 0, and the first summed dump's sequence
number (0 if no dump was summed).

Slots and commands
------------------

``STOP`` aborts every slot of its channel, whatever its generation, and the search if it runs on the
channel. A ``BITSYNC`` or ``SECONDARY_SEARCH`` for a channel that a slot of another generation still
follows aborts that slot, because its run ended without a ``STOP``, and a ``BITSYNC`` aborts such a
search likewise. Each aborted slot raises its own event. az_bsync takes a command in every cycle.
A slot can be aborted until its deciding trellis step has finished. A command that aborts it in the
cycle in which that step finishes wins, and the event reports aborted with edge 0 and sign word 0.

A late start ends every slot and the search that follow its channel and generation, as a ``STOP``
does, when its ``LATE_START`` event enters the events path (`Event record (ring 3, 16 bytes)`_).
A ``BITSYNC`` or ``SECONDARY_SEARCH`` of that channel and generation can still arrive after it,
because the dispatcher checked the command while the channel waited for sample ``S``. Such a
command ends at once with status aborted. az_bsync keeps the generation of each channel's last
late start for this until a ``STOP`` of the channel.

az_bsync accepts a dump in every cycle and keeps a 32-entry input queue for the dumps that a slot or
the search follows. A dump that finds the queue full is lost, and ``input_lost_o`` pulses for it.
Dumps that no slot follows are dropped without a count. The engine hands one queued dump to one slot
per cycle, so a dump that two slots follow takes two cycles. A trellis step of one slot takes 34
cycles, and steps of different slots overlap, up to one step per cycle.

A slot's sums wait in its buffer of 32 from the dump that completes them until their trellis step
has finished. A sum that completes while 32 sums of its slot are waiting ends the slot with status
aborted, because the buffer cannot hold it.
At the specified rate of one 1 ms dump per channel and millisecond this never happens. The head
leaves the buffer within 32 steps (about 1,100 cycles with all 32 slots busy), long before the next
dump, and every later sum is taken before the one after it arrives. The buffer can only fill when a
slot's sums arrive faster than one per 34 cycles.

Secondary search
----------------

The search follows one channel and generation with the same first-dump and sequence rules as a slot.
For the k-th correlated dump (k from 0 to P - 1, P the periods of the command) the sign s_k is -1 when
the prompt I is negative and +1 otherwise. With chip j of the slot (bit j of the code as loaded) taken
as c(j) = +1 for 0 and -1 for 1, and m the slot's length, the correlation of phase p is::

    corr(p) = sum over k of c((p + k) mod m) x s_k

The phase found is the smallest p from 0 to m - 1 with the largest abs(corr(p)), and the event
reports it with abs(corr(p)) as magnitude (at most 4,095). The search adds each sign into the accumulator of
k mod m and correlates once, after the last dump, so it takes a dump every other cycle. That pass
takes about m x (ceil(min(P, m) / 64) + 1) + 10 cycles. It starts no earlier than a copy of the chips
that begins with the command and takes about 66 x (ceil(m / 64) + ceil(min(P, m) / 64) + 1)
cycles.

With apply set, the search writes secondary index (p + P + 1) mod m to the channel's pending set. That
is the index of the period after the one that begins at the boundary that closed the last correlated
dump, where the correlator applies the write when it arrives within one code period of that boundary.
Words 2 and 3 of the ``SECONDARY`` event hold the boundary count of the last correlated dump (of the
last dump taken for an aborted search, 0 if none).

The search stays busy after its last correlated dump, through the correlation pass and, with apply
set, the phase write, until its event has been accepted. A ``STOP`` of its channel (or a ``BITSYNC``
of a new generation) aborts it until the pass has ended or, with apply set, up to and including the
cycle in which the correlator takes the phase write. A write that is already offered cannot be
withdrawn, so it still completes, but the event then reports status aborted. The correlator takes a
phase write only for a channel that runs in the write's generation, so the write of a stopped or
restarted channel is discarded there. A write that reaches the correlator before the ``STOP`` is
cleared by the stop with the rest of the channel, and a new run starts with the secondary settings
of its own ``CHAN_START``. A ``STOP`` that arrives after the write was taken leaves the event as
found and applied.

az_bsync keeps its own copy of the four secondary slots from the ``SECONDARY_LOAD`` writes that it
snoops, so a slot must be loaded before it is searched.

Time base
*********

az_time counts samples, marks epoch samples, drives ``pps_o`` (`PPS`_) and captures time marks. The
rising edge of ``time_mark_i`` is synchronized into the core clock and recorded as the sample count of
the current slot and the core cycle within it (0 to 12) in which the synchronized edge is seen. That
cycle begins at the second core clock edge after the input edge. The capture goes to the ``TIME_MARK`` registers and a
``TIME_MARK`` event. A mark is ignored while the front end is in reset.

After a core reset the time base first samples ``time_mark_i`` at the third core clock edge after
``core_rst_ni`` rises. A mark that is already high at that edge counts as risen during the reset and
is not captured, so it must be seen low before a rising edge is captured.

Rings
*****

Each ring is an array of 2^size records at its base address. Record i is written at base + (i mod
2^size) x record size as one INCR burst (8 beats for 64 bytes, 4 for 32, 2 for 16). A ring is full
when write index minus read index, taken modulo 2^16, is 2^size or more, so a read index that firmware
sets ahead of the write index holds the ring full until it is corrected. ``RING_FAIL_COUNT`` and ``RING_LAST_FAIL`` are
cleared only by a core reset, not by disabling the ring. Firmware consumes records and then writes the new
read index.

The dump ring takes a copy of every dump on its way from the correlator to the loop engine and the
bit synchronizer. While the dump ring is full, each copy is dropped, counted in ``CHAN_LOSS`` [31:16]
and ``ERR_STATUS[5]``, and the dump goes on. While the ring has room but its AXI writes are held,
its queue fills and then holds the dump stream, so dumps wait in the slice dump FIFOs, and a dump
that finds its FIFO full is lost and sets ``ERR_STATUS[4]``.

The write index advances only after every beat of a record has been answered OKAY, or after it has
failed. Responses return in order (one AXI ID), so indexes advance in record order. When the ring
has a write-index copy, the new index is written as one beat of ``AxSIZE`` 3 with ``WSTRB`` 0x0F at
base + copy offset after the register advances. Copies can be merged, so memory may skip
intermediate values but never shows an index ahead of the register. A write-index copy that gets
SLVERR or DECERR is not retried. It counts in ``RING_FAIL_COUNT`` and sets ``ERR_STATUS[8+r]``, but
leaves ``RING_LAST_FAIL`` as it is and raises no event, and the next publication writes the copy
again.

Every record starts with a 32-bit header word: [15:0] per-ring sequence number (0 for the first
record after the ring is enabled, counting every record including failed ones), [23:16] record type,
[31:24] as the record defines.

Each ring has its own input queue, so a full or failing ring never blocks another. When a ring is
full, its queue waits, ``STATUS`` shows it, and a ``RING_FULL`` event is raised once each time the
ring becomes full. Enable rings before starting channels, because a disabled ring drops what it is
offered.

A record whose write gets SLVERR or DECERR on any beat is not retried. Its slot is skipped (the index
advances past it), ``RING_FAIL_COUNT`` counts it, ``RING_LAST_FAIL`` holds its index,
``ERR_STATUS[8+r]`` is set and, except for the events ring, a ``RING_ERROR`` event is raised. A failed
write of the events ring raises no event, because that event could fail again without end.

Disabling a ring
================

A ring is disabled from the second core cycle after the write that clears ``RING_CTRL[0]``. A disable
of any length, one cycle included, has the same outcome:

- Every record whose burst was issued before the disable is written and published as usual. The
  write index, its memory copy, ``RING_FAIL_COUNT``, ``RING_LAST_FAIL``, ``ERR_STATUS[8+r]`` and
  ``RING_ERROR`` events follow those records as if the ring were still enabled.
- Every record in the ring's queue at the disable is dropped, and so is every record offered to the
  ring while it is disabled. Each dropped record is counted once in ``RING_DROP_COUNT``. No dropped
  record is ever written, whenever the ring is enabled again.
- Interrupt coalescing stops. The count and timer clear, and ``IRQ_STATUS[r]`` is not set while the
  ring is disabled. ``STATUS[8+r]`` reads 0.
- One ``RING_DISABLED`` event is raised, carrying the number of records dropped from the queue at the
  disable (0 to the queue depth, 8 for dumps, measurements and events, 2 for acquisition results).
  Records offered later are counted in ``RING_DROP_COUNT`` only. The events ring's own disable raises
  no ``RING_DISABLED`` event, because that ring is the one disabled.

``RING_WRITE_INDEX`` keeps its value while the ring is disabled, so once the issued records are
answered it gives the number of records published since the ring was last enabled. Producers are
never stalled by a disabled ring, and an acquisition record offered to it gives its ``ACQ_DONE``
event sequence 0.

Setting ``RING_CTRL[0]`` starts the ring once every write it issued before the disable (records and
write-index copies) has been answered and its queue has been emptied, one record per cycle, and at
the earliest in the second core cycle after the write. Until then the ring stays disabled. When it
starts, the write index, the sequence number and the coalescing count begin again from 0. The write
that sets ``RING_CTRL[0]`` clears ``RING_READ_INDEX``, so the ring starts empty whatever firmware had
consumed before the disable. A write of ``RING_CTRL`` that leaves the ring enabled, and the write that
disables it, keep the read index. A ring
that is enabled in the cycle after the disable is therefore still disabled for at least one cycle
and drops its queue exactly as a long disable does. The base, size and copy offset are taken as
they stand when the ring starts.

Interrupt coalescing
====================

Each ring counts records published since its interrupt bit was last set. ``IRQ_STATUS[r]`` is set
when the count reaches the threshold, or when at least one record is pending and the timeout has
elapsed since the first of them was published. Setting the bit clears the count. Clearing the bit
does not clear the count. A record published in the cycle in which the timeout sets the bit counts
toward the next interrupt, and its timeout starts then.

Dump record (ring 0, 64 bytes)
==============================

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Word
     - Contents
   * - 0
     - [15:0] ring sequence, [23:16] type 0x01, [30:24] channel
   * - 1
     - [3:0] generation, [4] short, [5] long, [6] the dump before this one in the same run was
       lost in the correlator (0 in the first dump after ``CHAN_START``, and 0 for a lost ring copy
       or a record whose write failed), [15:8] update tag, [23:16] periods in the dump
   * - 2
     - [15:0] channel dump sequence number (0 for the first dump after ``CHAN_START``, counting lost
       dumps too)
   * - 3
     - reserved, 0
   * - 4, 5
     - sample count of the boundary that closed the dump (the first sample of the next dump)
   * - 6 to 15
     - very early I, Q, early I, Q, prompt I, Q, late I, Q, very late I, Q, each 28 bits sign-extended
       to 32

Measurement record (ring 1, 32 bytes)
=====================================

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Word
     - Contents
   * - 0
     - [15:0] ring sequence, [23:16] type 0x02, [30:24] channel
   * - 1
     - [3:0] generation, [31:16] epoch number (counted from 0 after each ``EPOCH`` command)
   * - 2
     - [16:0] prompt chip ``k``, [31:17] period count bits [14:0]
   * - 3
     - code phase fraction ``f``
   * - 4
     - carrier phase ``cp``
   * - 5
     - integer carrier cycles
   * - 6
     - carrier rate
   * - 7
     - code rate

The epoch's sample count is in ``EPOCH_COUNT`` and in the ``EPOCH`` event.

Acquisition record (ring 2, 64 bytes)
=====================================

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Word
     - Contents
   * - 0
     - [15:0] ring sequence, [23:16] type 0x03, [31:24] job identifier
   * - 1
     - [7:0] status (0 done, 1 rejected at start, 2 front-end reset during the capture, 3 sample
       discontinuity during the capture), [15:8] bins, [19:16] ``coh`` - 1, [27:20] noncoh
   * - 2, 3
     - sample count of the snapshot's first sample
   * - 4
     - noise floor
   * - 5
     - peak 1 value
   * - 6
     - peak 1 cell, [12:0] code phase point (0 to 8,191), [22:16] bin index
   * - 7, 8
     - peak 2, as words 5 and 6
   * - 9, 10
     - peak 3, as words 5 and 6
   * - 11
     - first Doppler bin in Hz
   * - 12
     - invalid input samples in the capture of the snapshot (`Snapshot capture`_)
   * - 13
     - [15:0] frames of the job in which a value saturated (`Conjugate multiply`_), saturating at
       0xFFFF. [31:16] reserved, 0
   * - 14, 15
     - reserved, 0

Event record (ring 3, 16 bytes)
===============================

Word 0 is [15:0] ring sequence, [23:16] event type, [30:24] channel where one applies. In a
``CMD_REJECTED`` event the channel is ARG0 [6:0] of the command for ``CHAN_CODE``, ``CHAN_START``,
``CHAN_STOP``, ``CHAN_UPDATE``, ``CHAN_LOOP``, ``BITSYNC`` and ``SECONDARY_SEARCH``, and 0 for every
other command. Words 2 and 3 hold the sample count of the slot in which the event was raised, unless
the type says otherwise. A slot's count holds from the slot's first core cycle, so an event raised
in that cycle carries it.

.. list-table::
   :header-rows: 1
   :widths: 8 22 70

   * - Type
     - Name
     - Word 1
   * - 0x10
     - ``CMD_REJECTED``
     - [7:0] opcode, [15:8] cause, [31:16] command number
   * - 0x11
     - ``LATE_START``
     - [3:0] generation, [31:16] command number
   * - 0x12
     - ``CMD_DONE``
     - [7:0] opcode, [31:16] command number (``CODE_LOAD``, ``SECONDARY_LOAD`` and
       ``LEGENDRE_BUILD`` only)
   * - 0x13
     - ``ACQ_DONE``
     - [7:0] job identifier, [15:8] status of the record (0 to 3, `Acquisition`_), [31:16] ring
       sequence of the job's acquisition record. Raised once per record, when the record enters the
       acquisition ring's queue, so it can arrive before the record is written to memory. A record
       offered to a disabled ring is discarded and its event carries sequence 0. The channel field
       is 0.
   * - 0x20
     - ``SAMPLE_DISCONTINUITY``
     - [0] front-end reset, [1] FIFO empty at a slot, [2] FIFO full at a push
   * - 0x21
     - ``DUMP_LOST``
     - [3:0] generation of the lost dump, whose channel the event carries (raised when
       ``ERR_STATUS[4]`` goes from 0 to 1)
   * - 0x22
     - ``DUMP_COPY_LOST``
     - [3:0] generation of the dump whose copy was lost, whose channel the event carries (raised
       when ``ERR_STATUS[5]`` goes from 0 to 1)
   * - 0x23
     - ``RING_FULL``
     - [1:0] ring
   * - 0x24
     - ``RING_ERROR``
     - [1:0] ring, [2] DECERR (else SLVERR); words 2 and 3: failed record index, 0
   * - 0x25
     - ``RING_DISABLED``
     - [1:0] ring (0 to 2), [31:16] records dropped from the ring's queue at the disable
       (saturating)
   * - 0x30
     - ``LOCK``
     - [0] phase lock, [1] code lock, [7:4] generation
   * - 0x31
     - ``BITSYNC``
     - [1:0] status (1 decided, 2 undecided, 3 aborted), [6:2] edge, [31:16] first dump sequence;
       words 2 and 3: 64 decided data signs, first bit in bit 0 (1 is -1)
   * - 0x32
     - ``SECONDARY``
     - [10:0] phase found, [11] applied, [13:12] status (1 found, 3 aborted), [31:16] correlation
       magnitude (saturating). An aborted search reports phase, applied bit and magnitude 0.
   * - 0x40
     - ``EPOCH``
     - [15:0] epoch number (as in the measurement record); words 2 and 3: epoch sample count
   * - 0x41
     - ``TIME_MARK``
     - [3:0] slot phase; words 2 and 3: sample count

Sources that can wait (the dispatcher, the correlator's late starts, acquisition, bit sync) stall
until their event is accepted. The acquisition engine starts no further job until the ``ACQ_DONE``
event of its last record is accepted. The correlator queues a few late starts, and once that queue
is full, a channel that misses its start stays active (``CHAN_STATUS[0]`` set) until its event can
be queued. A ``CHAN_STOP`` in that time stops the channel, and no ``LATE_START`` is raised for it.
Each source enters the events queue through a buffer of two events of its own. Sources that cannot
wait (sample discontinuities, dump losses, lock changes, epochs and time marks) lose an event that
finds that buffer full, count it in ``EVENTS_LOST_COUNT`` and set ``ERR_STATUS[6]``. The ring
writer's own events (ring full, ring error and ring disable of each ring, and dump copy lost)
cannot wait either. They share one such buffer, and each kind and ring also has a one-deep slot in
front of it, so such an event is lost, counted and flagged only when it finds its slot still
holding an earlier one. While the events queue is blocked, at most three ring errors of one ring
therefore wait. The causes of every lost event stay visible in the status bits and counters.

The correlator reports dump losses to the registers one channel a cycle, taking the channels in
turn. The losses of a channel that wait for its turn are reported together, so they count in
``CHAN_LOSS`` [15:0] and set ``ERR_STATUS[4]`` in one cycle, and a ``DUMP_LOST`` that they raise
carries the generation of the first of them, even if the channel has been started again since then.
A loss is reported at most 124 core cycles after the start of the slot of the boundary that closed
the lost dump, so its event carries a sample count at most 9 above that boundary's.

A report of dump losses raises ``DUMP_LOST`` only when it finds ``ERR_STATUS[4]`` clear, and the
bit is set at the end of that cycle, so two reports in consecutive cycles raise one event. A report
in the cycle of a W1C write that clears the bit keeps the bit set and raises none. The correlator
passes each ``DUMP_LOST`` event on within 8 core cycles, in turn with the events of its slices. If
firmware clears the bit before the event has passed and another dump is lost in that time, the bit
is set again without an event, and no lost event is counted.

Requests that meet
******************

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Requests
     - Outcome
   * - ``CHAN_UPDATE`` and a loop rate write for one channel before the same boundary
     - The command's fields win. The loop's rates are discarded for that boundary.
   * - A pending write and the boundary's apply in the same cycle
     - The apply takes the pending set as it stood before the write. The write stays pending for the
       next boundary.
   * - ``EPOCH`` and an epoch of the old schedule on one sample
     - The schedule that decides the sample (`EPOCH`_) marks it or not. A marked sample always
       raises its ``EPOCH`` event, numbered by the schedule that marked it.
   * - ``PPS`` and a pulse in progress
     - The pulse ends when the command reaches the time base (`PPS`_).
   * - ``CHAN_UPDATE``, a short-cycle restart, a secondary wrap and an epoch on one sample
     - The epoch latches the values before the update. The update applies on that sample, which is
       also the first sample of the next dump.
   * - ``CHAN_STOP`` then ``CHAN_START`` of one channel with refills, dumps or loop results in flight
     - Results of the old generation are discarded wherever they land. A refill requested by the old
       run is still answered (with zero chips) so the requester's outstanding flag clears, but it
       writes nothing. The new run starts clean.
   * - ``CHAN_STOP`` of a channel and the next command right behind it
     - The next command finds the channel stopped. ``CHAN_START`` is accepted, ``CHAN_UPDATE``,
       ``CHAN_LOOP``, ``BITSYNC`` and ``SECONDARY_SEARCH`` are rejected with ``CHANNEL_IDLE``, and a
       load into the channel's slots is not refused for that channel.
   * - ``CODE_LOAD`` or ``LEGENDRE_BUILD`` and a refill on the code RAM
     - Refills have priority. The command is rejected if an active channel or queued job uses a slot
       it writes, so a refill never reads a slot being written.
   * - ``SECONDARY_LOAD`` and a secondary fetch on one slot
     - The load is rejected while an active channel uses the slot.
   * - Two rings on the AXI master
     - The order between rings is free. Records of one ring are written and published in order.
   * - An AXI4-Lite read and write in the same cycle
     - Both proceed. A read of a register written in the same cycle returns the old value, and a
       read taken in the next cycle returns the new one. The cycle of a write is the one before its
       response is first presented on B, and that of a read the one before its data is first
       presented on R.
   * - A disable of a ring and its queued or issued records
     - Issued records publish, queued ones are dropped and counted, as "Disabling a ring" states.
   * - A firmware write of ``RING_READ_INDEX`` and a record publication
     - Both take effect. Fullness uses the new read index from the next cycle. The ring reads full
       from the cycle after the write index and the read index show it, so a read index written in
       that cycle keeps the ring from reading full and raises no ``RING_FULL``.
   * - A W1C write and a new status event on the same bit
     - The bit stays set.
   * - A front-end reset and an acquisition capture
     - The job ends with status 2 if the reset is seen in the core clock before the capture has
       taken its last input sample, and is not affected otherwise.
   * - A sample discontinuity and an acquisition capture
     - The job ends with status 3 if the event is raised before the capture has taken its last
       input sample, and is not affected otherwise.
   * - A front-end reset and a sample discontinuity in one capture
     - The first to end the capture sets the status. A reset counts as seen in the core cycle in
       which its synchronized level goes low, and a discontinuity in the cycle in which its event is
       raised. In the same cycle the reset wins (status 2).
   * - Two channels' dumps on the collector
     - Round robin between slices, so the order between channels is free. One channel's dumps stay
       in order.
   * - A ``STOP`` (or a ``BITSYNC`` or ``SECONDARY_SEARCH`` of a new generation) and a bit-sync
       slot's deciding trellis step
     - The command wins up to and including the cycle in which the step finishes. The event then
       reports aborted with edge 0 and sign word 0, never a decided edge with an aborted status.
   * - ``BITSYNC``, ``SECONDARY_SEARCH``, ``CHAN_UPDATE`` or ``CHAN_LOOP`` taken between a
       ``CHAN_START`` and its ``LATE_START``
     - The bit sync or search ends with status aborted, whether it reaches az_bsync before or after
       the late start. The update or loop setting has no effect (`CHAN_START`_).
   * - A sequence gap and the bit-sync steps still to run for earlier sums
     - The earlier sums still run. The slot reports decided if one of them decides, and aborted
       otherwise (`Sums`_).
   * - A ``STOP`` and a secondary search's phase write
     - The write completes. The event reports aborted if the stop reaches az_bsync before or in the
       cycle in which the correlator takes the write, and the correlator discards the write of a
       stopped or restarted channel (`Secondary search`_).
