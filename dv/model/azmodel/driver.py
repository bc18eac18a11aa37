# Firmware driver

import math
from dataclasses import dataclass

from . import commands, loop, records
from .codes import pack_chips

FS = 40.92e6
SAMPLES_PER_MS = 40_920
CORE_CYCLES_PER_SAMPLE = 13
ACQ_CHANNEL = 104
GPS_L1_HZ = 1575.42e6

REG_ID = 0x000
REG_CONFIG = 0x004
REG_FE_CTRL = 0x008
REG_STATUS = 0x00C
REG_IRQ_STATUS = 0x010
REG_IRQ_ENABLE = 0x014
REG_ERR_STATUS = 0x018
REG_CMD_ARG0 = 0x020
REG_CMD_OPCODE = 0x040
REG_CMD_STATUS = 0x044
REG_CMD_OVERFLOW_COUNT = 0x048
REG_CMD_REJECT_COUNT = 0x04C
REG_SAMPLE_COUNT_LO = 0x050
REG_SAMPLE_COUNT_HI = 0x054
REG_EPOCH_COUNT_LO = 0x058
REG_EPOCH_COUNT_HI = 0x05C
REG_SAMPLE_GAP_COUNT = 0x060
REG_DISCONTINUITY_COUNT = 0x064
REG_EVENTS_LOST_COUNT = 0x068
REG_MEAS_LOST_COUNT = 0x06C
REG_TIME_MARK_LO = 0x070
REG_TIME_MARK_HI = 0x074
REG_TIME_MARK_PHASE = 0x078
REG_CODE_REFILL_MAX = 0x07C
REG_FE_AGC_MAG = 0x080
REG_FE_AGC_SAT = 0x084
REG_FE_DC = 0x088
REG_RING = 0x100
REG_CHAN_STATUS = 0x400
REG_CHAN_LOSS = 0x600
RING_BASE_LO = 0x00
RING_BASE_HI = 0x04
RING_CTRL = 0x08
RING_WRITE_INDEX = 0x0C
RING_READ_INDEX = 0x10
RING_COALESCE = 0x14
RING_FAIL_COUNT = 0x18
RING_LAST_FAIL = 0x1C
BLOCK_ID = 0x415A_4731
RESP_SLVERR = 2


class CommandFifoFull(Exception):
    pass


def ring_register(ring, offset):
    return REG_RING + 0x20 * ring + offset


def rate_word(cycles_per_sample):
    return round(cycles_per_sample * (1 << 32)) & 0xFFFF_FFFF


def spacing_field(spacing_chips):
    sixteenths = round(spacing_chips * 16)
    if not 1 <= sixteenths <= 16:
        raise ValueError("spacing must lie between 1/16 and 1 chip")
    return sixteenths - 1


@dataclass
class ChannelPlan:
    band: int
    code_length: int
    chip_rate: float
    period_ms: float
    spacing: int
    carrier_rate: int
    code_rate: int
    dump_periods: int = 1


class Driver:
    def __init__(self, regs, memory=None, fs=FS, carrier_hz=GPS_L1_HZ, wait=None):
        self.regs = regs
        self.memory = memory
        self.fs = fs
        self.carrier_hz = carrier_hz
        self.wait = wait
        self.channels = {}
        self.ring_state = {}
        self.staged = {}
        self.log = []

    # Register access

    async def write(self, address, value):
        response = await self.regs.write32(address, value & 0xFFFF_FFFF)
        return 0 if response is None else int(response)

    async def read(self, address):
        return int(await self.regs.read32(address)) & 0xFFFF_FFFF

    async def read64(self, low_address):
        low = await self.read(low_address)
        return low | (await self.read(low_address + 4)) << 32

    async def sample_count(self):
        return await self.read64(REG_SAMPLE_COUNT_LO)

    async def push(self, cmd):
        status = await self.read(REG_CMD_STATUS)
        for index, word in enumerate(cmd.args):
            await self.write(REG_CMD_ARG0 + 4 * index, word)
        if await self.write(REG_CMD_OPCODE, cmd.opcode) == RESP_SLVERR:
            raise CommandFifoFull(cmd.name)
        number = status >> 16
        self.log.append((number, cmd))
        return number

    # Rings

    async def setup_ring(self, ring, base, size_log2, coalesce=1, timeout=0, copy_offset=0):
        await self.write(ring_register(ring, RING_CTRL), 0)
        await self.write(ring_register(ring, RING_BASE_LO), base & 0xFFFF_FFFF)
        await self.write(ring_register(ring, RING_BASE_HI), base >> 32)
        await self.write(ring_register(ring, RING_COALESCE), (coalesce & 0xFFFF) | (timeout << 16))
        await self.write(ring_register(ring, RING_READ_INDEX), 0)
        await self.write(ring_register(ring, RING_CTRL),
                         1 | ((size_log2 & 0xF) << 1) | ((copy_offset & 0xFFFF) << 16))
        self.ring_state[ring] = dict(base=base, size_log2=size_log2, read=0)

    async def read_ring(self, ring):
        state = self.ring_state[ring]
        written = await self.read(ring_register(ring, RING_WRITE_INDEX))
        found = await records.read_ring(self.memory.read, state["base"], ring, state["read"],
                                        written, state["size_log2"])
        state["read"] = written
        await self.write(ring_register(ring, RING_READ_INDEX), written)
        return found

    async def wait_record(self, ring, predicate, polls=10_000):
        for _ in range(polls):
            for record in await self.read_ring(ring):
                if predicate(record):
                    return record
            if self.wait is not None:
                await self.wait()
        raise TimeoutError(f"no matching record in ring {ring}")

    # Channel commands

    async def chan_code(self, ch, code):
        self.staged[ch] = code
        return await self.push(commands.chan_code(ch, code))

    async def chan_start(self, ch, band, code, dopp_hz, code_phase, spacing=0.5, start_count=None,
                         chip_rate=1.023e6, dump_ms=1, loop_enable=False, carrier_phase=0.0,
                         sec_index=0, lead=4096):
        if code is not None:
            await self.chan_code(ch, code)
        code = self.staged[ch]
        if start_count is None:
            start_count = await self.sample_count() + lead
        carrier_rate = rate_word(dopp_hz / self.fs)
        code_rate = rate_word(chip_rate * (1 + dopp_hz / self.carrier_hz) / self.fs)
        chip = int(math.floor(code_phase)) % code.length
        fraction = int((code_phase - math.floor(code_phase)) * (1 << 32)) & 0xFFFF_FFFF
        period_ms = code.length / chip_rate * 1e3
        dump_periods = max(1, round(dump_ms / period_ms))
        field = spacing_field(spacing)
        self.channels[ch] = ChannelPlan(band, code.length, chip_rate, period_ms, field,
                                        carrier_rate, code_rate, dump_periods)
        return await self.push(commands.chan_start(
            ch, band, carrier_rate, code_rate, fraction, chip, start_count,
            carrier_phase=rate_word(carrier_phase), spacing=field, loop_enable=loop_enable,
            sec_index=sec_index, dump_periods=dump_periods))

    async def chan_stop(self, ch):
        return await self.push(commands.chan_stop(ch))

    async def chan_update(self, ch, pll_bw=None, dll_bw=None, dump_ms=None, carrier_rate=None,
                          code_rate=None, spacing=None, sec_index=None, order=2, fll_bw=0.0,
                          pilot=False, cn0_window=20, phase_lock=0x80, code_lock=32,
                          chips_per_cycle=0.0):
        plan = self.channels[ch]
        dump_periods = None
        if dump_ms is not None:
            dump_periods = max(1, round(dump_ms / plan.period_ms))
        field = None if spacing is None else spacing_field(spacing)
        use_loop = pll_bw is not None or dll_bw is not None
        if dump_periods is not None:
            plan.dump_periods = dump_periods

        # Convert the bandwidths for the dump time that the update leaves in force
        if use_loop:
            effective_ms = plan.dump_periods * plan.period_ms
            words = loop.loop_coefficients(pll_bw or 0.0, dll_bw or 0.0, effective_ms,
                                           spacing=plan.spacing if field is None else field,
                                           order=order, fll_bw=fll_bw, fs=self.fs)
            await self.push(commands.chan_loop(ch, words, enable=True, third_order=order == 3,
                                               pilot=pilot, fll=bool(fll_bw),
                                               cn0_window=cn0_window, phase_lock=phase_lock,
                                               code_lock=code_lock,
                                               aiding=loop.aiding_ratio(chips_per_cycle)))
        if field is not None:
            plan.spacing = field
        return await self.push(commands.chan_update(
            ch, carrier_rate=carrier_rate, code_rate=code_rate, spacing=field,
            dump_periods=dump_periods, sec_index=sec_index, loop=use_loop))

    # Code memory

    async def code_load(self, slot, src, chips):
        if not isinstance(chips, int):
            await self.memory.write(src, pack_chips(chips))
            chips = len(chips)
        return await self.push(commands.code_load(slot, src, chips))

    async def secondary_load(self, slot, src, chips):
        if not isinstance(chips, int):
            await self.memory.write(src, pack_chips(chips))
            chips = len(chips)
        return await self.push(commands.secondary_load(slot, src, chips))

    async def legendre_build(self, slot, prime):
        return await self.push(commands.legendre_build(slot, prime))

    # Long work

    async def acq(self, band, code, chips_per_ms, dopp, coh_ms=1, noncoh=10, job_id=0,
                  capture=True, lo_rate=0, capture_count=0, wait=True):
        first, step, bins = dopp
        if code is not None:
            await self.chan_code(ACQ_CHANNEL, code)
        number = await self.push(commands.acq(band, coh_ms, noncoh, first, step, bins,
                                              chips_per_ms, job_id=job_id, capture=capture,
                                              lo_rate=lo_rate, capture_count=capture_count))
        if not wait:
            return number
        result = await self.wait_record(records.RING_ACQ, lambda r: r.job_id == job_id)
        cells = [(value, point, first + step * bin_index) for value, point, bin_index in result.peaks]
        return cells, result.noise_floor

    async def bitsync(self, ch, tint_ms=3, periods_per_bit=20, margin=4.0, min_sums=50,
                      max_sums=1000):
        return await self.push(commands.bitsync(ch, tint_ms, periods_per_bit, margin, min_sums,
                                                max_sums))

    async def secondary_search(self, ch, periods, apply=False):
        return await self.push(commands.secondary_search(ch, periods, apply))

    # Time base

    async def epoch(self, every_ms, first=None, lead=4096):
        period = round(every_ms * SAMPLES_PER_MS)
        if first is None:
            now = await self.sample_count() + lead
            first = -(-now // period) * period if period else now
        return await self.push(commands.epoch(period, first))

    async def pps(self, offset, period=0, width=4092):
        sample = int(math.floor(offset))
        phase = min(CORE_CYCLES_PER_SAMPLE - 1, round((offset - sample) * CORE_CYCLES_PER_SAMPLE))
        return await self.push(commands.pps(sample, phase, period, width))

    async def pps_stop(self):
        return await self.push(commands.pps_stop())

    # Status

    async def check_id(self):
        return await self.read(REG_ID) == BLOCK_ID

    async def channel_status(self, ch):
        word = await self.read(REG_CHAN_STATUS + 4 * ch)
        return dict(active=word & 1, gen=(word >> 1) & 0xF, phase_lock=(word >> 5) & 1,
                    code_lock=(word >> 6) & 1, bitsync=(word >> 7) & 1, tag=(word >> 8) & 0xFF,
                    cn0=(word >> 16) / 256)
