# Firmware-steered channels

import math

import numpy as np
import pyuvm
from cocotb.triggers import ClockCycles

from env import regs
from env.env import AzTest
from azmodel import channel as model_channel
from azmodel import codes, commands, frontend, loop, records
from azmodel.block import Block

FS = frontend.FS
CODE_CHIPS = 31
PERIOD = 125
CODE_RATE = round(CODE_CHIPS / PERIOD * 2**32)
PLAYER_LENGTH = PERIOD * 300
DUMP_S = PERIOD / FS
SPACING = 7
CN0_DBHZ = 72.0
PLL_BW = 8000.0
DLL_BW = 3000.0
STEERED_DUMPS = 160
WINDOW = 80
UPDATE_MARGIN = 16
POLL_CYCLES = 32
EPOCH_PERIOD = 10 * PERIOD
TAPS_A = codes.taps_from_exponents(5, [3])
TAPS_B = codes.taps_from_exponents(5, [2])

# Bounds on the last WINDOW dumps, from the thermal-noise jitter of the PLL
SIGMA_CYCLES = loop.thermal_jitter_cycles(CN0_DBHZ, PLL_BW, DUMP_S)
TABLE_CYCLES = 1 / 16
RATE_BOUND_HZ = (6 * SIGMA_CYCLES + 2 * TABLE_CYCLES) / (WINDOW * DUMP_S)
LOCK_SNR = 2 * 10 ** ((CN0_DBHZ - 1.0) / 10) * DUMP_S
LOCK_ANGLE = 2 * math.pi * (TABLE_CYCLES + 3 * SIGMA_CYCLES)
I_FRACTION_BOUND = (LOCK_SNR * math.cos(LOCK_ANGLE) ** 2 + 1) / (LOCK_SNR + 2)
POWER_BOUND_DB = -1.0
START_POWER_DB = -3.0
CODE_BOUND_CHIPS = 0.1


def rate_word(hz):
    return round(hz / FS * 2**32) & 0xFFFF_FFFF


def rate_hz(word):
    return model_channel.to_signed32(word) / 2**32 * FS


def wrap_chips(error):
    return (error + CODE_CHIPS / 2) % CODE_CHIPS - CODE_CHIPS / 2


class Steered:
    """One channel as firmware sees it: its signal, its software loops and what it commanded."""

    def __init__(self, channel, band, code, doppler_cycles, start_offset_hz, code_offset_chips):
        self.channel = channel
        self.band = band
        self.code = code
        self.doppler_hz = doppler_cycles * FS / PLAYER_LENGTH
        self.start_rate = rate_word(self.doppler_hz + start_offset_hz)
        self.start_offset_hz = start_offset_hz
        self.code_offset = code_offset_chips
        words = loop.loop_coefficients(PLL_BW, DLL_BW, DUMP_S * 1e3, spacing=SPACING)
        self.engine = loop.LoopChannel(loop.LoopSettings(words, cn0_window=20, phase_lock=0x80,
                                                         code_lock=48),
                                       self.start_rate, CODE_RATE)
        self.records = []
        self.commanded = []
        self.slack = []

    # Run the carrier and code loops on the next dump
    def step(self, record):
        if record.seq != len(self.records):
            raise AssertionError(f"channel {self.channel}: dump {record.seq} arrived, firmware "
                                 f"expected {len(self.records)}")
        self.records.append(record)
        rates = self.engine.step(record)
        if rates is not None:
            self.commanded.append(rates)
        return rates


class FirmwareTest(AzTest):
    def player_index(self, count):
        segment = self.harness.segments[-1]
        return int((segment["zero_edge"] + count - segment["first_edge"]) % segment["length"])

    async def outcome(self, command):
        """Push one command and return its rejection cause, or 0 once it was taken."""
        number = (await self.axil.read(regs.CMD_STATUS)) >> 16
        await self.command(command)
        await self.axil.wait_dispatcher_idle()
        await self.events.drain()
        for record in self.events.records:
            if record.event_type == records.EV_CMD_REJECTED and record.fields()["number"] == number:
                return record.fields()["cause"]
        return 0

    def model_outcome(self, block, command):
        """Cause that the block model gives the same command, or 0."""
        seen = len(block.events)
        block.command(block.count, command)
        block.run(np.zeros(1), np.zeros(1), np.zeros(1), np.zeros(1))
        causes = [e.fields()["cause"] for e in block.events[seen:]
                  if e.event_type == records.EV_CMD_REJECTED]
        return causes[0] if causes else 0

    async def check_build(self):
        config = await self.axil.read(regs.CONFIG)
        assert (config >> 3) & 1 == self.has_loop, \
            f"CONFIG 0x{config:08x} does not report HAS_LOOP = {self.has_loop}"
        self.progress("build %s az_loop, channels steered by CHAN_UPDATE alone",
                      "with" if self.has_loop else "without")


@pyuvm.test(timeout_time=2500, timeout_unit="us")
class FirmwareLoops(FirmwareTest):
    """Firmware closes a carrier loop and a code loop for two channels from the dump ring.

    Each channel starts 2,500 or 4,000 Hz off its signal's Doppler and 0.45 chip off its code
    phase, with its loop engine not enabled. After every dump the test runs the model's loop
    engine on the dump record and sends the new rates with CHAN_UPDATE, which applies at the
    channel's next code-period boundary. Every dump and measurement is compared with the model
    channel given the same updates.

    Bounds over the last 80 dumps, with the PLL's thermal-noise jitter s (8 kHz, 125-sample dumps,
    72 dB-Hz) and the 3-bit carrier table's error of up to 1/16 cycle:

    - mean commanded carrier rate within (6 s + 1/8) cycles over the length of 80 dumps, because
      the mean rate error is the change of the phase error over the window divided by its length,
    - mean prompt power within 1 dB of a model channel that sits exactly on the signal, the loss
      of a 0.1-chip code error,
    - mean I^2 / |P|^2 at least (r cos^2(1/16 cycle + 3 s) + 1) / (r + 2), with r the dump SNR at
      1 dB below the nominal C/N0 for the 4-bit samples,
    - code phase at every epoch of the window within 0.1 chip of the signal's, since the DLL's
      thermal jitter at 3 kHz is below 0.01 chip.

    The first two dumps, which run on the start settings, must lie 3 dB or more below the ideal
    prompt power (a 0.45-chip error costs 5.2 dB), so the bounds are not met without the loops."""

    async def body(self):
        band1 = 1 if self.num_bands > 1 else 0
        plan = [Steered(5, 0, codes.lfsr(5, TAPS_A, 0x1F), 5, -2500.0, 0.45),
                Steered(60, band1, codes.lfsr(5, TAPS_B, 0x0B) if band1 else codes.lfsr(5, TAPS_A, 0x1F),
                        -3 if band1 else 5, 4000.0, -0.45)]

        # Code repeats every 125 samples and the Doppler makes whole cycles over the player
        rng = np.random.default_rng(self.seed)
        bands = []
        for steered in plan[: 1 + band1]:
            bands.append(frontend.signal(rng, PLAYER_LENGTH, codes.code_chips(steered.code),
                                         chip_rate=CODE_CHIPS / PERIOD * FS,
                                         doppler_hz=steered.doppler_hz,
                                         code_phase_chips=steered.code_offset,
                                         cn0_dbhz=CN0_DBHZ, carrier_phase=0.7 * steered.band))
        if not band1:
            bands.append(frontend.noise(rng, PLAYER_LENGTH))
        await self.bring_up(samples=frontend.sample_words(bands[0][0], bands[0][1], bands[1][0],
                                                          bands[1][1]))
        await self.check_build()

        # Start on a period of the signal, at chip 0 and on the wrong Doppler
        start = await self.sample_count() + 256
        start += -self.player_index(start) % PERIOD
        for steered in plan:
            await self.start_channel(steered.channel, steered.code, start, band=steered.band,
                                     code_rate=CODE_RATE, carrier_rate=steered.start_rate,
                                     spacing=SPACING)
            self.progress("channel %d: signal at %.0f Hz, started at %+.0f Hz and %+.2f chip off",
                          steered.channel, steered.doppler_hz, steered.start_offset_hz,
                          -steered.code_offset)
        epoch_first = start + 20 * PERIOD + PERIOD // 2
        await self.command(commands.epoch(EPOCH_PERIOD, epoch_first))
        self.scoreboard.epoch(epoch_first, EPOCH_PERIOD, STEERED_DUMPS // 10 + 4)

        await self.steer(plan)
        await self.check_records(plan, start, epoch_first)
        self.check_pull_in(plan, start, epoch_first)

    async def steer(self, plan):
        """Answer every dump with a CHAN_UPDATE that lands before the channel's next boundary."""
        by_channel = {p.channel: p for p in plan}
        arrived = {p.channel: {} for p in plan}
        seen = 0
        for k in range(STEERED_DUMPS):
            while any(k not in arrived[c] for c in arrived):
                await ClockCycles(self.dut.core_clk, POLL_CYCLES)
                await self.dumps.poll_once()
                for record in self.dumps.records[seen:]:
                    if record.channel in arrived:
                        arrived[record.channel][record.seq] = record
                seen = len(self.dumps.records)
            before = await self.sample_count()
            updates = []
            for channel, steered in by_channel.items():
                rates = steered.step(arrived[channel].pop(k))
                if rates is not None:
                    await self.command(commands.chan_update(channel, carrier_rate=rates[0],
                                                            code_rate=rates[1]))
                    updates.append((channel, rates))
            await self.axil.wait_dispatcher_idle(poll=16)
            after = await self.sample_count()

            # Mirror the updates and make sure no boundary lies between the dump and the update
            for channel, (carrier, code) in updates:
                self.scoreboard.update(channel, after, carrier_rate=carrier, code_rate=code)
            firsts = {channel: self.next_boundary(channel, before) for channel, _ in updates}
            for channel, _ in updates:
                applied = self.next_boundary(channel, after)
                assert firsts[channel] == applied and applied > after + UPDATE_MARGIN, \
                    f"channel {channel} dump {k}: update between samples {before} and {after}, " \
                    f"next boundaries {firsts[channel]} and {applied}"
                by_channel[channel].slack.append(applied - after)
            if k % 20 == 19:
                for steered in plan:
                    prompt = steered.records[-1].tap("prompt")
                    self.progress("dump %d of channel %d: carrier %+.0f Hz from the signal, "
                                  "|P|^2 %.3g, C/N0 %.1f dB-Hz", k, steered.channel,
                                  rate_hz(steered.commanded[-1][0]) - steered.doppler_hz,
                                  abs(prompt) ** 2, steered.engine.cn0)
        for steered in plan:
            self.progress("channel %d: %d updates, each at least %d samples before its boundary",
                          steered.channel, len(steered.commanded), min(steered.slack))

    async def check_records(self, plan, start, epoch_first):
        compared = await self.check_dumps(margin_samples=3 * PERIOD)
        assert compared >= 2 * STEERED_DUMPS, f"only {compared} dumps compared"
        for steered in plan:
            tags = [d.tag for d in self.scoreboard.dumps[(steered.channel, 1)]]
            assert tags[2:STEERED_DUMPS] == [k & 0xFF for k in range(1, STEERED_DUMPS - 1)], \
                f"channel {steered.channel}: tags {tags[:8]} ..., expected one more per dump from dump 2"
        measured = await self.check_measurements(await self.sample_count() - PERIOD)
        assert measured >= 2 * (STEERED_DUMPS - 20) // 10, f"only {measured} measurements compared"
        self.progress("%d dumps and %d measurements bit-exact with the updates at their boundaries",
                      compared, measured)

    def ideal(self, steered, start, first, last):
        """Model channel started exactly on the signal; its prompts of dumps first..last."""
        model = model_channel.Channel(steered.channel)
        position = steered.code_offset
        chip = math.floor(position)
        fraction = round((position - chip) * 2**32) % 2**32
        phase = 0.7 * steered.band / (2 * math.pi) + steered.doppler_hz / FS * self.player_index(start)
        model.start(steered.code, start, chip=chip % CODE_CHIPS, fraction=fraction,
                    code_rate=CODE_RATE, carrier_rate=rate_word(steered.doppler_hz),
                    carrier_phase=round(phase % 1.0 * 2**32) & 0xFFFF_FFFF, spacing=SPACING)
        end = last + 2 * PERIOD
        i, q = self.harness.samples(start, end - start, steered.band)
        dumps, _ = model.run(i, q, start)
        return [d.tap("prompt") for d in dumps if not d.short and first <= d.start_count < last]

    def check_pull_in(self, plan, start, epoch_first):
        self.progress("bounds: carrier %.0f Hz, I fraction %.3f, prompt power %.1f dB, code %.2f chip",
                      RATE_BOUND_HZ, I_FRACTION_BOUND, POWER_BOUND_DB, CODE_BOUND_CHIPS)
        for steered in plan:
            window = steered.records[-WINDOW:]
            first, last = steered.records[-WINDOW - 1].boundary_count, window[-1].boundary_count
            prompts = [r.tap("prompt") for r in window]
            power = np.mean([abs(p) ** 2 for p in prompts])
            fraction = np.mean([p.real ** 2 / max(abs(p) ** 2, 1.0) for p in prompts])
            ideal = np.mean([abs(p) ** 2 for p in self.ideal(steered, start, first, last)])
            opening = np.mean([abs(r.tap("prompt")) ** 2 for r in steered.records[:2]])
            rate_error = np.mean([rate_hz(c) for c, _ in steered.commanded[-WINDOW:]]) - steered.doppler_hz
            power_db = 10 * math.log10(power / ideal)
            opening_db = 10 * math.log10(opening / ideal)

            # Code phase of every epoch in the window against the signal's
            codes_off = []
            for m in self.rings[regs.RING_MEAS].records:
                count = epoch_first + m.epoch_number * EPOCH_PERIOD
                if m.channel == steered.channel and first <= count < last:
                    signal = steered.code_offset + CODE_CHIPS / PERIOD * self.player_index(count)
                    codes_off.append(wrap_chips(signal - m.chip - m.fraction / 2**32))
            self.progress("channel %d: carrier %+.0f Hz, I fraction %.3f, prompt %+.2f dB from ideal "
                          "(start %+.1f dB), code error at %d epochs up to %.3f chip",
                          steered.channel, rate_error, fraction, power_db, opening_db,
                          len(codes_off), max(abs(e) for e in codes_off) if codes_off else -1)
            assert opening_db <= START_POWER_DB, \
                f"channel {steered.channel}: the start settings already give {opening_db:.1f} dB"
            assert abs(rate_error) <= RATE_BOUND_HZ, \
                f"channel {steered.channel}: carrier rate {rate_error:+.0f} Hz from the signal"
            assert power_db >= POWER_BOUND_DB, \
                f"channel {steered.channel}: prompt power {power_db:.2f} dB from ideal"
            assert fraction >= I_FRACTION_BOUND, \
                f"channel {steered.channel}: I fraction {fraction:.3f}, not phase locked"
            assert len(codes_off) >= WINDOW // 10 - 1, f"channel {steered.channel}: {len(codes_off)} epochs"
            assert max(abs(e) for e in codes_off) <= CODE_BOUND_CHIPS, \
                f"channel {steered.channel}: code phase errors {codes_off}"


@pyuvm.test(timeout_time=800, timeout_unit="us")
class LoopCommandsRefused(FirmwareTest):
    """Loop commands get the model's outcome: UNIT_ABSENT without az_loop, so that nothing
    changes, and CHANNEL_IDLE or acceptance with it. Plain CHAN_UPDATEs keep steering."""

    async def body(self):
        await self.bring_up()
        await self.check_build()
        block = Block(num_bands=self.num_bands, has_weil=bool(self.has_weil),
                      has_loop=bool(self.has_loop))
        code = codes.lfsr(5, TAPS_A, 0x1F)
        words = loop.loop_coefficients(PLL_BW, DLL_BW, DUMP_S * 1e3, spacing=SPACING)
        start = await self.sample_count() + 256

        # A firmware channel, and a second start that asks for the loop engine
        await self.start_channel(9, code, start, code_rate=CODE_RATE, spacing=SPACING,
                                 carrier_rate=rate_word(1500.0))
        for command in (commands.chan_code(9, code),
                        commands.chan_start(9, 0, rate_word(1500.0), CODE_RATE, 0, 0, start,
                                            spacing=SPACING),
                        commands.chan_code(20, code)):
            assert self.model_outcome(block, command) == 0
        await self.command(commands.chan_code(20, code))
        loop_start = commands.chan_start(20, 0, rate_word(-700.0), CODE_RATE, 0, 3, start,
                                         spacing=SPACING, loop_enable=True)
        plan = [
            ("CHAN_START with the loop enabled", loop_start),
            ("CHAN_LOOP of an idle channel", commands.chan_loop(21, words)),
            ("CHAN_UPDATE with loop settings of an idle channel", commands.chan_update(21, loop=True)),
            ("CHAN_LOOP of a running channel", commands.chan_loop(9, words, enable=False)),
        ]
        await self.expect_outcomes(block, plan)

        # With az_loop the loop-enabled channel waits for settings and runs on its start rates
        if block.channels[20].active:
            self.scoreboard.start(20, code, start, code_rate=CODE_RATE, chip=3, spacing=SPACING,
                                  carrier_rate=rate_word(-700.0))

        # A loop-setting update and then a plain one, each right after a boundary of channel 9
        await self.wait_count(start + 3 * PERIOD)
        await self.update_after_boundary(block, 9, dict(carrier_rate=rate_word(2100.0), loop=True),
                                         "CHAN_UPDATE with loop settings of a running channel")
        await self.update_after_boundary(block, 9, dict(carrier_rate=rate_word(-900.0)),
                                         "CHAN_UPDATE of the carrier rate")
        await self.wait_samples(3 * PERIOD)
        compared = await self.check_dumps(margin_samples=2 * PERIOD)
        assert compared >= 6, f"only {compared} dumps compared"

        # Registers: rejections counted, the refused start left channel 20 idle
        rejects = await self.axil.read(regs.CMD_REJECT_COUNT)
        assert rejects == block.reject_count, \
            f"CMD_REJECT_COUNT {rejects}, model {block.reject_count}"
        err = await self.axil.read(regs.ERR_STATUS)
        assert (err >> regs.ERR_CMD_REJECTED) & 1 == (block.err_status >> regs.ERR_CMD_REJECTED) & 1, \
            f"ERR_STATUS 0x{err:x}, model 0x{block.err_status:x}"
        for channel in (9, 20, 21):
            word = await self.axil.read(regs.chan_status(channel))
            want = block.chan_status(channel) & 0x1F
            assert word & 0x1F == want, \
                f"CHAN_STATUS {channel} 0x{word:08x}, model active and generation 0x{want:02x}"
        tag = (await self.axil.read(regs.chan_status(9)) >> 8) & 0xFF
        assert tag == self.scoreboard.models[9].tag, \
            f"channel 9 tag {tag}, model {self.scoreboard.models[9].tag}"
        self.progress("%d dumps bit-exact, %d loop commands refused, channel 9 at tag %d",
                      compared, rejects, tag)

    async def expect_outcomes(self, block, plan):
        for name, command in plan:
            want = self.model_outcome(block, command)
            if not self.has_loop:
                assert want == commands.REJ_UNIT_ABSENT, f"model gives {name} cause {want}"
            got = await self.outcome(command)
            self.progress("%s: cause %d, model %d", name, got, want)
            assert got == want, f"{name}: cause {got}, model {want}"

    async def update_after_boundary(self, block, channel, fields, name):
        now = await self.sample_count()
        boundary = self.next_boundary(channel, now + 16)
        await self.wait_count(boundary + 16)
        before = await self.sample_count()
        command = commands.chan_update(channel, **fields)
        want = self.model_outcome(block, command)
        if not self.has_loop and fields.get("loop"):
            assert want == commands.REJ_UNIT_ABSENT, f"model gives {name} cause {want}"
        got = await self.outcome(command)
        after = await self.sample_count()
        self.progress("%s: cause %d, model %d", name, got, want)
        assert got == want, f"{name}: cause {got}, model {want}"
        if want == 0:
            assert self.next_boundary(channel, before) == self.next_boundary(channel, after) \
                > after + UPDATE_MARGIN, f"{name} reached sample {after}, too near a boundary"
            mirrored = {k: v for k, v in fields.items() if k != "loop"}
            self.scoreboard.update(channel, after, **mirrored)
