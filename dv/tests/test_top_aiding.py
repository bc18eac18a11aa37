# Top-level test of frequency aiding on a closed loop

import numpy as np
import pyuvm

from env import regs
from azmodel import codes, commands, frontend, loop, records
from azmodel.block import Block
from test_top_loop import FS, LoopTest, rate_word

CHANNEL = 12

# A 15-chip code at a quarter chip per sample has 60-sample periods, and each dump holds two
PERIOD = 60
DUMP = 2 * PERIOD
CODE_RATE = 1 << 30
CODE_AIDED = CODE_RATE + 3_000
CODE_UPDATE_DUMPS = 10
TAPS4 = codes.taps_from_exponents(4, [1])
CODE = codes.lfsr(4, TAPS4, 0xF)

# The played Doppler steps up by 300 Hz at a period boundary, with the carrier phase continuous
FIRST_HZ = 1_000.0
STEP_HZ = 300.0
STEP_INDEX = 3_600
PLAY_LENGTH = 16_000
PLL_BW = 15.0
DLL_BW = 2.0
SPACING = 7


def stepped_signal(rng):
    chips = codes.code_chips(CODE)
    before = frontend.signal(rng, STEP_INDEX, chips, chip_rate=0.25 * FS, doppler_hz=FIRST_HZ,
                             cn0_dbhz=66.0)
    second = FIRST_HZ + STEP_HZ
    phase = 2 * np.pi * (FIRST_HZ - second) * STEP_INDEX / FS
    after = frontend.signal(rng, PLAY_LENGTH - STEP_INDEX, chips, chip_rate=0.25 * FS,
                            doppler_hz=second, cn0_dbhz=66.0, carrier_phase=phase,
                            first_sample=STEP_INDEX)
    return [np.concatenate(parts) for parts in zip(before, after)]


@pyuvm.test(timeout_time=1_500, timeout_unit="us")
class AidingHoldsLock(LoopTest):
    """A channel tracks with its loop closed, and a CHAN_UPDATE steps its carrier rate by
    300 Hz at the boundary where the played Doppler steps. The commanded rate holds from that
    boundary until the first loop write of the update's tag, the loop continues from it and
    stays locked. A later update of the code rate alone holds the same way without moving the
    carrier, and every dump, measurement and LOCK event equals the model's."""

    async def body(self):
        i0, q0 = stepped_signal(np.random.default_rng(self.seed))
        await self.bring_up(samples=frontend.sample_words(i0, q0))
        await self.require_loop_unit()
        model = Block(num_bands=self.num_bands, has_weil=bool(self.has_weil))

        # Start on a period boundary of the signal, on its carrier phase, with the loop bound
        start = await self.sample_count() + 256
        start += -self.player_index(start) % DUMP
        index = self.player_index(start)
        step = start + STEP_INDEX - index
        assert (step - start) % DUMP == 0 and step - start >= 18 * DUMP, \
            f"start {start} at player word {index}, step at sample {step}"
        words = loop.loop_coefficients(PLL_BW, DLL_BW, DUMP / FS * 1e3, spacing=SPACING)
        plan = [commands.chan_code(CHANNEL, CODE),
                commands.chan_start(CHANNEL, 0, rate_word(FIRST_HZ / FS), CODE_RATE, 0, 0, start,
                                    rate_word(FIRST_HZ * index / FS % 1.0), spacing=SPACING,
                                    loop_enable=True, dump_periods=2),
                commands.chan_loop(CHANNEL, words, enable=True, cn0_window=10, phase_lock=0x40,
                                   code_lock=3 * 16),
                commands.chan_update(CHANNEL, loop=True),
                commands.epoch(PERIOD, step - 3 * PERIOD - 30)]
        for command in plan:
            await self.command(command)
        await self.axil.wait_dispatcher_idle()
        issued = await self.sample_count()
        assert issued < start, f"commands executed by sample {issued}, start at {start}"
        for command in plan:
            model.command(issued, command)
        self.progress("channel %d starts at sample %d, the Doppler steps by %+.0f Hz at %d",
                      CHANNEL, start, STEP_HZ, step)

        # Aid the loop half a period before the step, so the update applies on it, and later
        # command the code rate alone
        aided = rate_word((FIRST_HZ + STEP_HZ) / FS)
        code_step = step + CODE_UPDATE_DUMPS * DUMP
        for at, update in ((step, commands.chan_update(CHANNEL, carrier_rate=aided)),
                           (code_step, commands.chan_update(CHANNEL, code_rate=CODE_AIDED))):
            await self.wait_count(at - PERIOD // 2)
            await self.command(update)
            await self.axil.wait_dispatcher_idle()
            executed = await self.sample_count()
            assert executed < at - 4, f"update executed by sample {executed}, boundary {at}"
            model.command(executed - 1, update)

        # Run well past the step and replay the same samples through the model
        end = code_step + 8 * DUMP
        await self.wait_count(end + DUMP)
        await self.dumps.drain()
        await self.rings[regs.RING_MEAS].drain()
        await self.events.drain()
        band1 = self.harness.samples(0, end, 1) if self.num_bands > 1 else (None, None)
        model.run(*self.harness.samples(0, end, 0), *band1)
        self.report_channel(CHANNEL)

        # The commanded rate holds from the step until the first write of the update's tag
        meas = [m for m in self.rings[regs.RING_MEAS].records if m.channel == CHANNEL]
        rates = {step - 3 * PERIOD - 30 + PERIOD * m.epoch_number: m.carrier_rate for m in meas}
        held = [rates.get(step + 30 + PERIOD * k) for k in range(3)]
        later = rates.get(step + 30 + PERIOD * 3)
        self.progress("carrier rates from the step: %s, then 0x%x (commanded 0x%x)",
                      [hex(r) for r in held if r is not None], later or 0, aided)
        assert held == [aided] * 3, f"rates {held} after the step, commanded 0x{aided:x}"
        offset = abs(loop._signed(later) - loop._signed(aided)) / 2**32 * FS
        assert offset < 20.0, f"the loop moved {offset:.1f} Hz away from the commanded rate"

        # A code rate alone holds likewise, and the carrier goes on from the loop's value
        codes_at = {step - 3 * PERIOD - 30 + PERIOD * m.epoch_number: m for m in meas}
        held = [codes_at.get(code_step + 30 + PERIOD * k) for k in range(-1, 3)]
        assert None not in held, f"no measurement near the code update at {code_step}"
        self.progress("code rates around the code update: %s, carrier rates %s",
                      [hex(m.code_rate) for m in held], [hex(m.carrier_rate) for m in held])
        assert [m.code_rate for m in held[1:]] == [CODE_AIDED] * 3, \
            f"code rates {[hex(m.code_rate) for m in held]}, commanded 0x{CODE_AIDED:x}"
        jump = max(abs(loop._signed(b.carrier_rate) - loop._signed(a.carrier_rate))
                   for a, b in zip(held, held[1:])) / 2**32 * FS
        assert jump < 20.0, f"the carrier rate jumped {jump:.1f} Hz at a code-rate update"

        # Dumps, measurements and LOCK events equal the model's
        want = [records.DumpRecord.from_dump(d).key() for d in model.dumps[CHANNEL]]
        seen = [r.key() for r in self.channel_dumps(CHANNEL, 1)][: len(want)]
        wrong = [k for k, (s, w) in enumerate(zip(seen, want)) if s != w]
        assert len(seen) == len(want) and not wrong, \
            f"{len(seen)} dumps, model {len(want)}; first difference at dump {wrong[:1]}: " \
            f"{seen[wrong[0]] if wrong else ''} against {want[wrong[0]] if wrong else ''}"
        want = [records.MeasRecord.from_measurement(m).key() for m in model.measurements[CHANNEL]]
        seen = [m.key() for m in meas][: len(want)]
        assert seen == want, f"measurements differ from the model: {seen[:2]} against {want[:2]}"
        want = [e.key() for e in model.event_records({records.EV_LOCK})]
        seen = [e.key() for e in self.events_of(records.EV_LOCK, CHANNEL)]
        assert want and seen[: len(want)] == want, f"LOCK events {seen}, model {want}"
        self.progress("%d dumps, %d measurements and %d LOCK events equal the model's",
                      len(model.dumps[CHANNEL]), len(meas), len(want))

        # Locked after the step, with the power in I
        status = await self.status(CHANNEL)
        assert status["phase_lock"] and status["code_lock"], f"after the step: {status}"
        prompts = np.array([d.sums[2] for d in self.channel_dumps(CHANNEL, 1)
                            if d.boundary_count > step + 8 * DUMP], dtype=np.float64)
        ratio = np.mean(np.abs(prompts[:, 0])) / max(1.0, np.mean(np.abs(prompts[:, 1])))
        self.progress("locked after the step: %s, |I|/|Q| %.1f over %d dumps", status, ratio,
                      len(prompts))
        assert ratio > 2.0, f"prompt power not in I after the step ({ratio:.1f})"
