"""Register file tests: reset values, access types, strobes, counters, sticky bits and the interrupt."""

import random

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer

from host_env import *  # noqa: F403

RING_DROP_COUNT = 0x0A0

RESET_VALUES = {
    ID: 0x415A4731, FE_CTRL: 0x00000C00, STATUS: 0, IRQ_STATUS: 0,
    IRQ_ENABLE: 0, ERR_STATUS: 0, CMD_OPCODE: 0, CMD_STATUS: 0, CMD_OVERFLOW_COUNT: 0,
    CMD_REJECT_COUNT: 0, SAMPLE_COUNT_LO: 0, SAMPLE_COUNT_HI: 0, EPOCH_COUNT_LO: 0,
    EPOCH_COUNT_HI: 0, SAMPLE_GAP_COUNT: 0, DISCONTINUITY_COUNT: 0, EVENTS_LOST_COUNT: 0,
    MEAS_LOST_COUNT: 0, TIME_MARK_LO: 0, TIME_MARK_HI: 0, TIME_MARK_PHASE: 0, CODE_REFILL_MAX: 0,
}
RESET_VALUES.update({CMD_ARG0 + 4 * a: 0 for a in range(8)})
RESET_VALUES.update({RING_DROP_COUNT + 4 * r: 0 for r in range(4)})
for _ring in range(4):
    for _offset in range(0, 0x20, 4):
        RESET_VALUES[RING_BASE + RING_STRIDE * _ring + _offset] = 1 if _offset == RING_COALESCE else 0
UNLISTED = [0x01C, 0x08C, 0x09C, 0x0B0, 0x0FC, 0x18C, 0x200, 0x3FC, 0x5A0, 0x5FC, 0x7A0,
            0x800, 0xFFC]
RECORD_SIZE_LOG2 = [6, 5, 6, 4]


def band_bits(num_bands):
    """FE_CTRL's DC-removal bits of the bands that the build has; the others read 0."""
    return (1 << num_bands) - 1


def config_value(num_bands):
    """CONFIG of this build, which has no command path to az_weil or az_loop, so both read absent."""
    return num_bands | (NUM_CHANNELS << 8) | (7 << 16) | (13 << 20)


async def check_reset_values(env):
    assert await env.read(CONFIG) == config_value(env.num_bands)
    for address, expected in sorted(RESET_VALUES.items()):
        value = await env.read(address)
        assert value == expected, f"{address:#05x} reads {value:#x} after reset, expected {expected:#x}"
    for channel in range(0, NUM_CHANNELS, 7):
        assert await env.read(CHAN_STATUS + 4 * channel) == 0
        assert await env.read(CHAN_LOSS + 4 * channel) == 0
    for address in UNLISTED:
        assert await env.read(address) == 0, f"unlisted {address:#05x} reads nonzero"


@cocotb.test()
async def test_reset_values(dut):
    """Every register reads its reset value and unlisted addresses read 0."""
    env = HostEnv(dut)
    await env.start()
    await check_reset_values(env)
    dut._log.info("checked %d registers", len(RESET_VALUES))


@cocotb.test()
async def test_access_types(dut):
    """RW registers keep their defined fields, RO and unlisted registers ignore writes."""
    env = HostEnv(dut)
    await env.start()

    # Read and write registers keep their fields
    expected = {FE_CTRL: 0x00000F00 | band_bits(env.num_bands), IRQ_ENABLE: 0x7F}
    for a in range(8):
        expected[CMD_ARG0 + 4 * a] = 0xFFFFFFFF
    for ring in range(4):
        base = RING_BASE + RING_STRIDE * ring
        expected[base + RING_BASE_LO] = (0xFFFFFFFF << RECORD_SIZE_LOG2[ring]) & 0xFFFFFFFF
        expected[base + RING_BASE_HI] = 0xFFFFFFFF
        expected[base + RING_CTRL] = 0xFFF8001F
        expected[base + RING_READ_INDEX] = 0xFFFFFFFF
        expected[base + RING_COALESCE] = 0xFFFFFFFF
    for address in expected:
        assert await env.write(address, 0xFFFFFFFF) == 0
    for address, value in expected.items():
        got = await env.read(address)
        assert got == value, f"{address:#05x} reads {got:#x} after writing ones, expected {value:#x}"
    assert int(dut.dc_enable_o.value) == band_bits(env.num_bands)
    assert int(dut.agc_log2_o.value) == 0xF

    # Ring configuration reaches the port
    for ring, (low, high, ctrl, read_index, coalesce) in enumerate(
            [(0x1000, 0x1, 0x00080009, 7, 0x00100004), (0x2020, 0x2, 0x0010001B, 9, 0x00200008),
             (0x30C0, 0x3, 0x00200005, 11, 0x0000000C), (0x4010, 0x4, 0x0038001F, 13, 0x00400002)]):
        base = RING_BASE + RING_STRIDE * ring
        for offset, value in [(RING_BASE_LO, low), (RING_BASE_HI, high), (RING_CTRL, ctrl),
                              (RING_READ_INDEX, read_index), (RING_COALESCE, coalesce)]:
            await env.write(base + offset, value)
    await ClockCycles(dut.core_clk_i, 2)
    packed = int(dut.ring_cfg_o.value)
    cfg_width = width(RING_CFG)
    for ring, (low, high, ctrl, read_index, coalesce) in enumerate(
            [(0x1000, 0x1, 0x00080009, 7, 0x00100004), (0x2020, 0x2, 0x0010001B, 9, 0x00200008),
             (0x30C0, 0x3, 0x00200005, 11, 0x0000000C), (0x4010, 0x4, 0x0038001F, 13, 0x00400002)]):
        cfg = unpack((packed >> (cfg_width * ring)) & ((1 << cfg_width) - 1), RING_CFG)
        assert cfg["base"] == (high << 32) | low, f"ring {ring} base {cfg['base']:#x}"
        assert cfg["enable"] == ctrl & 1 and cfg["size_log2"] == (ctrl >> 1) & 0xF
        assert cfg["copy_offset"] == ctrl >> 16
        assert cfg["read_index"] == read_index
        assert cfg["coalesce_count"] == coalesce & 0xFFFF
        assert cfg["coalesce_timeout"] == coalesce >> 16

    # Read-only and unlisted registers ignore writes
    status = 0
    for ring in reversed(range(4)):
        status = (status << width(RING_STATUS)) | pack(
            dict(write_index=0x100 + ring, fail_count=0x200 + ring, last_fail=0x300 + ring,
                 full=0), RING_STATUS)
    dut.ring_status_i.value = status
    read_only = [ID, CONFIG, STATUS, CMD_STATUS, SAMPLE_COUNT_LO, SAMPLE_COUNT_HI, TIME_MARK_PHASE]
    for ring in range(4):
        base = RING_BASE + RING_STRIDE * ring
        read_only += [base + RING_WRITE_INDEX, base + RING_FAIL_COUNT, base + RING_LAST_FAIL]
    before = {address: await env.read(address) for address in read_only}
    for address in read_only + UNLISTED:
        assert await env.write(address, 0xA5A5A5A5) == 0, f"write to {address:#05x} not OKAY"
    for address in read_only:
        assert await env.read(address) == before[address], f"{address:#05x} changed by a write"
    for address in UNLISTED:
        assert await env.read(address) == 0
    for ring in range(4):
        base = RING_BASE + RING_STRIDE * ring
        assert await env.read(base + RING_WRITE_INDEX) == 0x100 + ring
        assert await env.read(base + RING_FAIL_COUNT) == 0x200 + ring
        assert await env.read(base + RING_LAST_FAIL) == 0x300 + ring

    # The opcode register reads 0
    assert await env.read(CMD_OPCODE) == 0


@cocotb.test()
async def test_write_strobes(dut):
    """A partial write changes only the enabled bytes."""
    env = HostEnv(dut)
    await env.start()
    for address in [CMD_ARG0 + 8, RING_BASE + RING_STRIDE + RING_READ_INDEX]:
        await env.write(address, 0x11223344)
        value = 0x11223344
        for strobes in [0x1, 0x2, 0x4, 0x8, 0x3, 0xC, 0x6, 0xE, 0x7]:
            new = 0xA0B0C0D0 ^ (strobes * 0x01010101)
            await env.write(address, new, strobes)
            mask = sum(0xFF << (8 * lane) for lane in range(4) if (strobes >> lane) & 1)
            value = (value & ~mask) | (new & mask)
            got = await env.read(address)
            assert got == value, f"strobes {strobes:#x} at {address:#05x}: {got:#x} != {value:#x}"
    await env.write(FE_CTRL, 0x00000F07)
    await env.write(FE_CTRL, 0x00000000, 0x2)
    assert await env.read(FE_CTRL) == band_bits(env.num_bands)
    dut._log.info("partial writes checked on two registers and FE_CTRL")


@cocotb.test()
async def test_inputs_and_latches(dut):
    """Status, front-end, time and channel inputs appear in their registers; low reads latch high words."""
    env = HostEnv(dut)
    await env.start()
    dut.sample_count_i.value = 0x12345678_9ABCDEF0
    dut.epoch_count_i.value = 0x0BADCAFE_00C0FFEE
    dut.time_mark_count_i.value = 0x00000007_89ABCDEF
    dut.time_mark_phase_i.value = 11
    await ClockCycles(dut.core_clk_i, 2)
    assert await env.read(SAMPLE_COUNT_LO) == 0x9ABCDEF0
    assert await env.read(EPOCH_COUNT_LO) == 0x00C0FFEE
    assert await env.read(TIME_MARK_LO) == 0x89ABCDEF
    dut.sample_count_i.value = 0xFFFFFFFF_00000000
    dut.epoch_count_i.value = 0
    dut.time_mark_count_i.value = 0
    dut.time_mark_phase_i.value = 2
    assert await env.read(SAMPLE_COUNT_HI) == 0x12345678
    assert await env.read(EPOCH_COUNT_HI) == 0x0BADCAFE
    assert await env.read(TIME_MARK_HI) == 0x00000007
    assert await env.read(TIME_MARK_PHASE) == 11
    assert await env.read(SAMPLE_COUNT_LO) == 0
    assert await env.read(SAMPLE_COUNT_HI) == 0xFFFFFFFF

    # Front-end statistics per band, band 2 at its own addresses, zero for a band the build lacks
    dut.agc_mag0_i.value = 0x1111
    dut.agc_sat0_i.value = 0x22
    dut.dc0_i.value = 0xFE03
    dut.agc_mag1_i.value = 0x3333
    dut.agc_sat1_i.value = 0x44
    dut.dc1_i.value = 0x01FF
    dut.agc_mag2_i.value = 0x5555
    dut.agc_sat2_i.value = 0x66
    dut.dc2_i.value = 0x80F7
    await ClockCycles(dut.core_clk_i, 2)
    assert await env.read(FE_AGC_MAG) == 0x1111
    assert await env.read(FE_AGC_SAT) == 0x22
    assert await env.read(FE_DC) == 0xFE03
    band1 = [0x3333, 0x44, 0x01FF] if env.num_bands >= 2 else [0, 0, 0]
    assert await env.read(FE_AGC_MAG + 16) == band1[0]
    assert await env.read(FE_AGC_SAT + 16) == band1[1]
    assert await env.read(FE_DC + 16) == band1[2]
    band2 = [0x5555, 0x66, 0x80F7] if env.num_bands >= 3 else [0, 0, 0]
    assert [await env.read(a) for a in (FE_AGC_MAG_B2, FE_AGC_SAT_B2, FE_DC_B2)] == band2

    # Status bits
    dut.running_i.value = 1
    dut.acq_busy_i.value = 1
    status = 0
    for ring in reversed(range(4)):
        status = (status << width(RING_STATUS)) | pack(dict(full=ring in (1, 3)), RING_STATUS)
    dut.ring_status_i.value = status
    await ClockCycles(dut.core_clk_i, 2)
    assert await env.read(STATUS) == (1 << 0) | (0b1010 << 8) | (1 << 12)

    # Channel status from the correlator and loop inputs
    env.status[17] = dict(active=1, gen=9, tag=0xA5)
    env.status[103] = dict(active=0, gen=3, tag=0x01)
    env.drive_status()
    dut.phase_lock_i.value = 1 << 17
    dut.code_lock_i.value = 1 << 103
    dut.bsync_running_i.value = 1 << 17
    dut.cn0_i.value = (0x2D00 << (16 * 17)) | (0x1234 << (16 * 103))
    await ClockCycles(dut.core_clk_i, 2)
    assert await env.read(CHAN_STATUS + 4 * 17) == (0x2D00 << 16) | (0xA5 << 8) | (1 << 7) | (
        1 << 5) | (9 << 1) | 1
    assert await env.read(CHAN_STATUS + 4 * 103) == (0x1234 << 16) | (0x01 << 8) | (1 << 6) | (3 << 1)
    assert await env.read(CHAN_STATUS + 4 * 16) == 0


async def pulse_cycles(dut, signal, count, value=1):
    for _ in range(count):
        await FallingEdge(dut.core_clk_i)
        signal.value = value
        await FallingEdge(dut.core_clk_i)
        signal.value = 0


@cocotb.test()
async def test_counters_and_sticky_bits(dut):
    """Every pulse source counts in its register and sets its sticky bit; reading clears the counters."""
    env = HostEnv(dut)
    await env.start()
    cases = [
        (dut.gap_i, SAMPLE_GAP_COUNT, ERR_SAMPLE_GAP, 3),
        (dut.discontinuity_i, DISCONTINUITY_COUNT, ERR_DISCONTINUITY, 2),
        (dut.events_lost_i, EVENTS_LOST_COUNT, ERR_EVENTS_LOST, 5),
    ]
    for signal, counter, bit, count in cases:
        await pulse_cycles(dut, signal, count)
        assert await env.read(counter) == count, f"counter {counter:#05x}"
        assert await env.read(counter) == 0, f"counter {counter:#05x} not cleared by its read"
        assert (await env.read(ERR_STATUS)) >> bit & 1
        assert await env.write(ERR_STATUS, 1 << bit) == 0
        assert await env.read(ERR_STATUS) == 0

    # Measurement losses count globally, dump and copy losses per channel, and a dump-loss report
    # adds every loss that it counts
    assert int(dut.dump_lost_status_o.value) == 0
    for kind, channel, count, repeats in [(LOSS_MEAS, 9, 1, 4), (LOSS_DUMP, 9, 1, 3),
                                          (LOSS_DUMP, 40, 1, 1), (LOSS_DUMP, 40, 3, 2)]:
        dut.corr_loss_i.value = pack(dict(count=count, kind=kind, channel=channel, gen=2), LOSS)
        await pulse_cycles(dut, dut.corr_loss_valid_i, repeats)
    assert int(dut.copy_lost_status_o.value) == 0
    dut.dma_loss_i.value = pack(dict(count=1, kind=LOSS_RING_COPY, channel=9, gen=1), LOSS)
    await pulse_cycles(dut, dut.dma_loss_valid_i, 2)
    await ClockCycles(dut.core_clk_i, 2)
    assert await env.read(MEAS_LOST_COUNT) == 4
    assert await env.read(CHAN_LOSS + 4 * 9) == (2 << 16) | 3
    assert await env.read(CHAN_LOSS + 4 * 9) == 0
    assert await env.read(CHAN_LOSS + 4 * 40) == 7
    err = await env.read(ERR_STATUS)
    assert err == (1 << ERR_MEAS_LOST) | (1 << ERR_DUMP_LOST) | (1 << ERR_DUMP_COPY_LOST), hex(err)

    # The correlator sees ERR_STATUS[4] and the ring writer ERR_STATUS[5] until firmware clears them
    assert int(dut.dump_lost_status_o.value) == 1, "dump-lost status not shown to the correlator"
    assert int(dut.copy_lost_status_o.value) == 1, "copy-lost status not shown to the ring writer"
    await env.write(ERR_STATUS, 0xFFFFFFFF)
    await ClockCycles(dut.core_clk_i, 1)
    assert int(dut.dump_lost_status_o.value) == 0, "dump-lost status kept after the W1C write"
    assert int(dut.copy_lost_status_o.value) == 0, "copy-lost status kept after the W1C write"

    # A slice's overflow report saturates the measurement-loss count until it is read
    for kind, repeats in [(LOSS_MEAS, 2), (LOSS_MEAS_OVERFLOW, 1), (LOSS_MEAS, 3)]:
        dut.corr_loss_i.value = pack(dict(count=1, kind=kind, channel=5, gen=1), LOSS)
        await pulse_cycles(dut, dut.corr_loss_valid_i, repeats)
    await ClockCycles(dut.core_clk_i, 2)
    assert await env.read(MEAS_LOST_COUNT) == 0xFFFFFFFF
    assert await env.read(MEAS_LOST_COUNT) == 0
    assert await env.read(ERR_STATUS) == 1 << ERR_MEAS_LOST
    await env.write(ERR_STATUS, 0xFFFFFFFF)

    # Per-ring write errors, late start and lost inputs
    for ring in range(4):
        await env.pulse(dut.ring_error_i, 1 << ring)
    await env.pulse(dut.late_start_i)
    await env.pulse(dut.loop_input_lost_i)
    await env.pulse(dut.bsync_input_lost_i)
    err = await env.read(ERR_STATUS)
    assert err == (0xF << ERR_RING_WRITE) | (1 << ERR_LATE_START) | (1 << ERR_LOOP_INPUT_LOST) | (
        1 << ERR_BSYNC_INPUT_LOST), hex(err)
    await env.write(ERR_STATUS, 1 << ERR_LATE_START)
    assert await env.read(ERR_STATUS) == err & ~(1 << ERR_LATE_START)

    # Channel loss counters saturate at 16 bits, also where a report of several losses passes the
    # limit, and stay there
    dut.corr_loss_i.value = pack(dict(count=1, kind=LOSS_DUMP, channel=77, gen=0), LOSS)
    await FallingEdge(dut.core_clk_i)
    dut.corr_loss_valid_i.value = 1
    await ClockCycles(dut.core_clk_i, 0xFFFC)
    await FallingEdge(dut.core_clk_i)
    dut.corr_loss_valid_i.value = 0
    dut.corr_loss_i.value = pack(dict(count=7, kind=LOSS_DUMP, channel=77, gen=0), LOSS)
    await pulse_cycles(dut, dut.corr_loss_valid_i, 1)
    dut.corr_loss_i.value = pack(dict(count=1, kind=LOSS_DUMP, channel=77, gen=0), LOSS)
    await pulse_cycles(dut, dut.corr_loss_valid_i, 2)
    await ClockCycles(dut.core_clk_i, 3)
    assert await env.read(CHAN_LOSS + 4 * 77) == 0xFFFF


async def sweep_clear_against_increment(env, read_address, make_pulse, offsets):
    """Pulse one increment at each offset around a clearing read; no increment may be lost."""
    dut = env.dut
    for offset in offsets:
        await make_pulse(2)
        await ClockCycles(dut.core_clk_i, 3)

        async def late_pulse():
            await ClockCycles(dut.core_clk_i, offset)
            await make_pulse(1)

        task = cocotb.start_soon(late_pulse())
        first = await env.read(read_address)
        await task
        await ClockCycles(dut.core_clk_i, 3)
        second = await env.read(read_address)
        assert first + second == 3, (
            f"offset {offset}: read {first} then {second}, an increment was lost")
        assert first in (2, 3)


@cocotb.test()
async def test_clear_meets_increment(dut):
    """An increment in the cycle of the clearing read survives, for the global and channel counters."""
    env = HostEnv(dut)
    await env.start()

    async def gap(count):
        await pulse_cycles(dut, dut.gap_i, count)

    async def loss(count):
        dut.corr_loss_i.value = pack(dict(count=1, kind=LOSS_DUMP, channel=33, gen=0), LOSS)
        await pulse_cycles(dut, dut.corr_loss_valid_i, count)

    async def copy(count):
        dut.dma_loss_i.value = pack(dict(count=1, kind=LOSS_RING_COPY, channel=33, gen=0), LOSS)
        await pulse_cycles(dut, dut.dma_loss_valid_i, count)

    async def copy_value_reader(address):
        return (await env.read(address)) >> 16

    await sweep_clear_against_increment(env, SAMPLE_GAP_COUNT, gap, range(0, 10))
    await sweep_clear_against_increment(env, CHAN_LOSS + 4 * 33, loss, range(0, 10))

    # The copy half of the same register
    for offset in range(0, 10):
        await copy(2)
        await ClockCycles(dut.core_clk_i, 3)

        async def late_pulse():
            await ClockCycles(dut.core_clk_i, offset)
            await copy(1)

        task = cocotb.start_soon(late_pulse())
        first = (await env.read(CHAN_LOSS + 4 * 33)) >> 16
        await task
        await ClockCycles(dut.core_clk_i, 3)
        second = (await env.read(CHAN_LOSS + 4 * 33)) >> 16
        assert first + second == 3, f"copy offset {offset}: {first} then {second}"
    dut._log.info("no increment lost at any offset")


@cocotb.test()
async def test_code_refill_max(dut):
    """CODE_REFILL_MAX returns the slices' refill maximum and clears exactly the value it returns."""
    env = HostEnv(dut)
    await env.start()
    rng = random.Random(17)
    cleared = []

    # Change the maximum every cycle, and note its value in each cycle that the clear is asserted
    async def vary():
        while True:
            await FallingEdge(dut.core_clk_i)
            dut.refill_max_i.value = rng.randrange(1 << 16)

    async def watch():
        while True:
            await RisingEdge(dut.core_clk_i)
            if int(dut.refill_max_clear_o.value):
                cleared.append(int(dut.refill_max_i.value))

    varying = cocotb.start_soon(vary())
    cocotb.start_soon(watch())
    returned = []
    for _ in range(16):
        returned.append(await env.read(CODE_REFILL_MAX))
        await ClockCycles(dut.core_clk_i, rng.randrange(0, 4))
    await ClockCycles(dut.core_clk_i, 2)
    assert returned == cleared, f"read {returned}, cleared {cleared}"
    dut._log.info("16 reads each pulsed one clear of the value they returned")

    # Other reads, and writes to the register, neither clear nor change it
    varying.cancel()
    await FallingEdge(dut.core_clk_i)
    dut.refill_max_i.value = 0xBEEF
    for address in (TIME_MARK_PHASE, FE_AGC_MAG, CMD_STATUS):
        await env.read(address)
    assert await env.write(CODE_REFILL_MAX, 0x1234_5678) == 0
    await ClockCycles(dut.core_clk_i, 2)
    assert len(cleared) == 16, "a clear without a read of CODE_REFILL_MAX"
    assert await env.read(CODE_REFILL_MAX) == 0xBEEF
    await ClockCycles(dut.core_clk_i, 2)
    assert cleared[16:] == [0xBEEF]


@cocotb.test()
async def test_w1c_meets_set(dut):
    """A W1C write and a new event on the same bit in one cycle leave the bit set."""
    env = HostEnv(dut)
    await env.start()
    await env.write(IRQ_ENABLE, 0x1)
    outcomes = []
    for offset in range(0, 12):
        await env.pulse(dut.ring_irq_i, 0x1)
        await ClockCycles(dut.core_clk_i, 3)
        assert int(dut.irq_o.value) == 1

        # Watch irq_o in every cycle while the clear and the new event land
        low_cycles = []

        async def watch():
            for cycle in range(40):
                await RisingEdge(dut.core_clk_i)
                await FallingEdge(dut.core_clk_i)
                if not int(dut.irq_o.value):
                    low_cycles.append(cycle)

        async def late_set():
            await ClockCycles(dut.core_clk_i, offset)
            await env.pulse(dut.ring_irq_i, 0x1)

        watcher = cocotb.start_soon(watch())
        setter = cocotb.start_soon(late_set())
        await env.write(IRQ_STATUS, 0x1)
        await setter
        await watcher
        final = await env.read(IRQ_STATUS) & 1
        outcomes.append((offset, bool(low_cycles), final))
        await env.write(IRQ_STATUS, 0x1)
        await ClockCycles(dut.core_clk_i, 3)
        assert await env.read(IRQ_STATUS) & 1 == 0
    dut._log.info("offset, irq dropped, bit set at end: %s", outcomes)

    # Early events are cleared, late ones set the bit again after a drop, one meets the clear
    assert outcomes[0][2] == 0, "an event well before the clear must be cleared"
    assert any(not dropped and final for _, dropped, final in outcomes), (
        "no offset met the clear: the simultaneous event was lost")
    met = [offset for offset, dropped, final in outcomes if not dropped and final]
    later = [o for o in outcomes if o[0] > met[-1]]
    assert all(dropped and final for _, dropped, final in later)


@cocotb.test()
async def test_interrupt(dut):
    """irq_o is high while an enabled status bit is set; the error bit follows ERR_STATUS."""
    env = HostEnv(dut)
    await env.start()
    sources = [(dut.ring_irq_i, 1 << r, r) for r in range(4)]
    sources += [(dut.pps_irq_i, 1, 5), (dut.time_mark_irq_i, 1, 6)]
    for signal, value, bit in sources:
        await env.pulse(signal, value)
        await ClockCycles(dut.core_clk_i, 2)
        assert await env.read(IRQ_STATUS) == 1 << bit
        enable = await env.read(IRQ_ENABLE)
        assert int(dut.irq_o.value) == 0, f"disabled bit raised irq_o (enable {enable:#x})"
        await env.write(IRQ_ENABLE, 1 << bit)
        await ClockCycles(dut.core_clk_i, 2)
        assert int(dut.irq_o.value) == 1
        await env.write(IRQ_ENABLE, 0x7F & ~(1 << bit))
        await ClockCycles(dut.core_clk_i, 2)
        assert int(dut.irq_o.value) == 0
        await env.write(IRQ_ENABLE, 0x7F)
        await env.write(IRQ_STATUS, 1 << bit)
        await ClockCycles(dut.core_clk_i, 2)
        assert await env.read(IRQ_STATUS) == 0
        assert int(dut.irq_o.value) == 0
        await env.write(IRQ_ENABLE, 0)

    # The error bit follows any ERR_STATUS bit
    await env.write(IRQ_ENABLE, 1 << 4)
    await env.pulse(dut.gap_i)
    await ClockCycles(dut.core_clk_i, 2)
    assert await env.read(IRQ_STATUS) == 1 << 4
    assert int(dut.irq_o.value) == 1
    await env.write(IRQ_STATUS, 1 << 4)
    assert await env.read(IRQ_STATUS) == 1 << 4, "the error bit is cleared in ERR_STATUS only"
    await env.write(ERR_STATUS, 1 << ERR_SAMPLE_GAP)
    await ClockCycles(dut.core_clk_i, 2)
    assert await env.read(IRQ_STATUS) == 0
    assert int(dut.irq_o.value) == 0


async def raw_cycle_values(dut, names):
    return {name: int(getattr(dut, "s_axil_" + name).value) for name in names}


@cocotb.test()
async def test_first_access_after_reset(dut):
    """No transfer is accepted in reset; the first access is accepted in the third cycle after it."""
    env = HostEnv(dut, master=False)
    await env.start()
    await FallingEdge(dut.core_clk_i)
    dut.core_rst_ni.value = 0
    dut.s_axil_awaddr.value = CMD_ARG0 + 4
    dut.s_axil_awvalid.value = 1
    dut.s_axil_wdata.value = 0x600DF00D
    dut.s_axil_wstrb.value = 0xF
    dut.s_axil_wvalid.value = 1
    dut.s_axil_araddr.value = ID
    dut.s_axil_arvalid.value = 1
    dut.s_axil_bready.value = 1
    dut.s_axil_rready.value = 1
    names = ["awready", "wready", "arready"]
    for _ in range(5):
        await FallingEdge(dut.core_clk_i)
        assert set((await raw_cycle_values(dut, names)).values()) == {0}, "ready in reset"

    # Release and watch the readies before each clock edge
    dut.core_rst_ni.value = 1
    seen = []
    for edge in range(1, 4):
        seen.append(await raw_cycle_values(dut, names))
        await RisingEdge(dut.core_clk_i)
        await FallingEdge(dut.core_clk_i)
        if edge == 3:
            dut.s_axil_awvalid.value = 0
            dut.s_axil_wvalid.value = 0
            dut.s_axil_arvalid.value = 0
    dut._log.info("readies before edges 1 to 3 after release: %s", seen)
    assert seen[0] == seen[1] == dict(awready=0, wready=0, arready=0)
    assert seen[2] == dict(awready=1, wready=1, arready=1), "access not accepted at the third edge"

    # Both transfers complete
    response = {}
    for _ in range(10):
        if int(dut.s_axil_bvalid.value):
            response["b"] = int(dut.s_axil_bresp.value)
        if int(dut.s_axil_rvalid.value):
            response["r"] = (int(dut.s_axil_rresp.value), int(dut.s_axil_rdata.value))
        await FallingEdge(dut.core_clk_i)
    assert response == dict(b=0, r=(0, 0x415A4731)), response

    # The write landed
    dut.s_axil_araddr.value = CMD_ARG0 + 4
    dut.s_axil_arvalid.value = 1
    while True:
        ready = int(dut.s_axil_arready.value)
        await FallingEdge(dut.core_clk_i)
        if ready:
            break
    dut.s_axil_arvalid.value = 0
    for _ in range(10):
        if int(dut.s_axil_rvalid.value):
            assert int(dut.s_axil_rdata.value) == 0x600DF00D
            return
        await FallingEdge(dut.core_clk_i)
    raise AssertionError("no read response")


async def raw_access(dut, address, data, write_at, read_at, limit=40):
    """Offer a write from cycle write_at and a read of the same address from cycle read_at, each
    held until taken. Return the cycle of each handshake and both responses."""
    taken = {}
    response = {}
    dut.s_axil_bready.value = 1
    dut.s_axil_rready.value = 1
    dut.s_axil_awaddr.value = address
    dut.s_axil_wdata.value = data
    dut.s_axil_wstrb.value = 0xF
    dut.s_axil_araddr.value = address
    for cycle in range(limit):
        await FallingEdge(dut.core_clk_i)
        offered = {"aw": cycle >= write_at, "w": cycle >= write_at, "ar": cycle >= read_at}
        for name, on in offered.items():
            getattr(dut, f"s_axil_{name}valid").value = int(on and name not in taken)
        await RisingEdge(dut.core_clk_i)
        for name, on in offered.items():
            if on and name not in taken and int(getattr(dut, f"s_axil_{name}ready").value):
                taken[name] = cycle
        if int(dut.s_axil_bvalid.value):
            response["b"] = int(dut.s_axil_bresp.value)
        if int(dut.s_axil_rvalid.value):
            response["r"] = (int(dut.s_axil_rresp.value), int(dut.s_axil_rdata.value))
        if len(taken) == 3 and len(response) == 2:
            break
    await FallingEdge(dut.core_clk_i)
    for name in ("aw", "w", "ar"):
        getattr(dut, f"s_axil_{name}valid").value = 0
    return taken, response


@cocotb.test()
async def test_read_meets_write(dut):
    """A read and a write of one register offered together both complete, and a read taken in the
    cycle of the write, or before it, returns the old value."""
    env = HostEnv(dut, master=False)
    await env.start()
    address = CMD_ARG0 + 8
    outcomes = []
    for trial, offset in enumerate(range(-3, 4)):
        old, new = 0x1111_0000 + trial, 0xEEEE_0000 + trial
        await raw_access(dut, address, old, 0, 40)
        taken, response = await raw_access(dut, address, new, max(0, -offset), max(0, offset))
        assert len(taken) == 3 and response.get("b") == 0, f"offset {offset}: {taken}, {response}"
        resp, value = response["r"]
        written = max(taken["aw"], taken["w"])
        outcomes.append((taken["ar"] - written, value == new))
        dut._log.info("read offered %+d cycles from the write: handshakes %s, read 0x%08x",
                      offset, taken, value)
        assert resp == 0 and value in (old, new), f"offset {offset}: read 0x{value:08x}"
        if taken["ar"] <= written:
            assert value == old, f"a read taken {written - taken['ar']} cycles before the " \
                                 f"write's last handshake returned the new value"
        elif taken["ar"] > written + 2:
            assert value == new, f"a read taken {taken['ar'] - written} cycles after the write " \
                                 f"returned the old value"
    assert any(delta == 0 for delta, _ in outcomes), \
        f"no read was taken in the cycle of the write: {outcomes}"


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """A core reset during command execution returns every register, queue and counter to reset."""
    env = HostEnv(dut)
    await env.start()
    env.done_delay = 400
    await env.write(FE_CTRL, 0x3)
    await env.write(IRQ_ENABLE, 0x7F)
    await env.write(RING_BASE + RING_COALESCE, 0x00050005)
    await env.write(RING_BASE + RING_CTRL, 0x0008000B)
    await env.pulse(dut.gap_i)
    await env.pulse(dut.ring_irq_i, 0x4)
    dut.corr_loss_i.value = pack(dict(count=1, kind=LOSS_DUMP, channel=3, gen=0), LOSS)
    await env.pulse(dut.corr_loss_valid_i)

    # Stage a code, start a channel that waits on the code engine, and queue more commands
    code = [7 | 10 << 20, 1023, 0x204, 0x3FF, 0, 0, 0, 0]
    await env.command(0x01, code)
    await env.command(0x02, [7, 0, 0x1000000, 0, 1 << 24, 0x100, 0, 0])
    for _ in range(4):
        await env.write(CMD_OPCODE, 0xEE)
    await ClockCycles(dut.core_clk_i, 50)
    assert len(env.codeng_cmds) == 1 and env.chan_cmds == []
    assert (await env.read(CMD_STATUS)) >> 8 == (6 << 8) | 0x02
    assert int(dut.irq_o.value) == 1

    # Reset between clock edges
    await FallingEdge(dut.core_clk_i)
    await Timer(300, unit="ps")
    dut.core_rst_ni.value = 0
    await Timer(10, unit="ns")
    assert int(dut.irq_o.value) == 0
    assert int(dut.codeng_cmd_valid_o.value) == 0 and int(dut.chan_cmd_valid_o.value) == 0
    assert int(dut.ev_valid_o.value) == 0
    await FallingEdge(dut.core_clk_i)
    dut.core_rst_ni.value = 1
    await ClockCycles(dut.core_clk_i, 3)
    await check_reset_values(env)
    assert int(dut.dc_enable_o.value) == 0 and int(dut.agc_log2_o.value) == 12
    await ClockCycles(dut.core_clk_i, 600)
    assert env.chan_cmds == [], "the correlator saw a command after reset"
    assert env.events == [], "an event of a command queued before reset appeared"
    assert await env.read(CMD_STATUS) == 0

    # The dispatcher works after reset with commands numbered from 0
    await env.command(0xEE)
    await env.idle()
    assert len(env.events) == 1 and env.events[0]["word1"] == (0 << 16) | (1 << 8) | 0xEE


def ring_status_word(dropped):
    """Ring status inputs with only the per-cycle drop amounts set."""
    status = 0
    for ring in reversed(range(4)):
        status = (status << width(RING_STATUS)) | pack(dict(dropped=dropped[ring]), RING_STATUS)
    return status


@cocotb.test()
async def test_ring_drop_count(dut):
    """RING_DROP_COUNT adds every dropped record of its ring, is cleared by a read and saturates."""
    env = HostEnv(dut)
    await env.start()
    rng = random.Random(31)
    totals = [0] * 4
    returned = [0] * 4
    stop = False

    # Drop random amounts on every ring while the counters are read
    async def drive():
        while not stop:
            await FallingEdge(dut.core_clk_i)
            amounts = [rng.choice((0, 0, 1, 2, 9)) for _ in range(4)]
            dut.ring_status_i.value = ring_status_word(amounts)
            await RisingEdge(dut.core_clk_i)
            for ring in range(4):
                totals[ring] += amounts[ring]
        await FallingEdge(dut.core_clk_i)
        dut.ring_status_i.value = 0

    driver = cocotb.start_soon(drive())
    for _ in range(24):
        ring = rng.randrange(4)
        returned[ring] += await env.read(RING_DROP_COUNT + 4 * ring)
        await ClockCycles(dut.core_clk_i, rng.randrange(0, 6))
    stop = True
    await driver
    await ClockCycles(dut.core_clk_i, 2)
    for ring in range(4):
        returned[ring] += await env.read(RING_DROP_COUNT + 4 * ring)
        assert await env.read(RING_DROP_COUNT + 4 * ring) == 0, f"ring {ring} not cleared"
    assert returned == totals, f"reads sum to {returned}, drops were {totals}"
    dut._log.info("drop counts read back in full: %s", totals)

    # A write neither clears nor sets it
    dut.ring_status_i.value = ring_status_word([3, 0, 0, 0])
    await RisingEdge(dut.core_clk_i)
    await FallingEdge(dut.core_clk_i)
    dut.ring_status_i.value = 0
    assert await env.write(RING_DROP_COUNT, 0xFFFF_FFFF) == 0
    assert await env.read(RING_DROP_COUNT) == 3

    # Saturate from a count just below the limit. The count is placed while drops arrive, which
    # the register's own assertion allows.
    await FallingEdge(dut.core_clk_i)
    dut.ring_status_i.value = ring_status_word([0, 0, 4, 0])
    await FallingEdge(dut.core_clk_i)
    dut.u_regs.ring_drop_count_q[2].value = 0xFFFF_FFF9
    await ClockCycles(dut.core_clk_i, 3)
    await FallingEdge(dut.core_clk_i)
    dut.ring_status_i.value = 0
    assert await env.read(RING_DROP_COUNT + 8) == 0xFFFF_FFFF, "drop count did not saturate"
    dut._log.info("drop count saturates at 0xFFFF_FFFF")


@cocotb.test()
async def test_band_two_reads_keep_drop_counts(dut):
    """Band 2's registers have addresses of their own, so reading them leaves the ring drop
    counts at 0x0A0, where band 2 would sit under the rule of bands 0 and 1, uncleared."""
    env = HostEnv(dut)
    await env.start()
    dut.agc_mag2_i.value = 0x0001_2345
    dut.agc_sat2_i.value = 0x0000_0678
    dut.dc2_i.value = 0x7F81
    drops = [5, 1, 3, 2]
    await FallingEdge(dut.core_clk_i)
    dut.ring_status_i.value = ring_status_word(drops)
    await FallingEdge(dut.core_clk_i)
    dut.ring_status_i.value = 0
    await ClockCycles(dut.core_clk_i, 2)
    band2 = [0x0001_2345, 0x0678, 0x7F81] if env.num_bands >= 3 else [0, 0, 0]
    for _ in range(2):
        assert [await env.read(a) for a in (FE_AGC_MAG_B2, FE_AGC_SAT_B2, FE_DC_B2)] == band2
    counts = [await env.read(RING_DROP_COUNT + 4 * ring) for ring in range(4)]
    assert counts == drops, f"drop counts {counts} after band 2's reads, expected {drops}"
    dut._log.info("band 2 read as %s twice, drop counts intact: %s", band2, counts)


@cocotb.test()
async def test_enable_clears_read_index(dut):
    """Setting RING_CTRL[0] clears RING_READ_INDEX, and a write that keeps the ring enabled does not."""
    env = HostEnv(dut)
    await env.start()
    for ring in range(4):
        ctrl = RING_BASE + RING_STRIDE * ring + RING_CTRL
        read_index = RING_BASE + RING_STRIDE * ring + RING_READ_INDEX

        # Leave a consumed count, then enable
        assert await env.write(read_index, 24) == 0
        assert await env.write(ctrl, 8 << 1) == 0
        assert await env.read(read_index) == 24, "a write with the ring disabled changed the index"
        assert await env.write(ctrl, (8 << 1) | 1) == 0
        assert await env.read(read_index) == 0, f"ring {ring}: enable kept the read index"

        # Consume while enabled, then rewrite the control word with the ring still enabled
        assert await env.write(read_index, 5) == 0
        assert await env.write(ctrl, (9 << 1) | 1) == 0
        assert await env.read(read_index) == 5, f"ring {ring}: a write of an enabled ring cleared it"

        # Disable again and leave the index as firmware wrote it
        assert await env.write(ctrl, 9 << 1) == 0
        assert await env.read(read_index) == 5, f"ring {ring}: the disable cleared the read index"
        dut._log.info("ring %d: enable clears the read index, other control writes keep it", ring)
