# Loop engine closed against correlator sums from a signal model

import math
import sys
from pathlib import Path
from types import SimpleNamespace

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, FallingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from azmodel import loop  # noqa: E402
from env.bench import (ACC_W, DUMP_FIELDS, LOOP_CMD_FIELDS, LOOP_OP_BIND,  # noqa: E402
                       LOOP_OP_STAGE, LOOP_OP_START, LOOP_OP_STOP, LOOP_SETTINGS_FIELDS,
                       LoopBench, pack_sums)
from env.fields import pack  # noqa: E402

ACC_MAX = (1 << (ACC_W - 1)) - 1
FS = loop.FS
SAMPLES_PER_MS = 40_920
CHIP_RATE = 1.023e6
CARRIER_HZ = 1575.42e6
SIGMA = 2000.0
EV_LOCK = 0x30
TAP_NAMES = ("very_early", "early", "prompt", "late", "very_late")


def complex_sums(taps):
    return pack_sums([(value.real, value.imag) for value in taps])


def signed32(value):
    value &= 0xFFFF_FFFF
    return value - (1 << 32) if value >> 31 else value


def clip(value):
    return max(-ACC_MAX - 1, min(ACC_MAX, int(round(value))))


class Scenario:
    """The true signal of one channel and the loop settings it runs with."""

    def __init__(self, name, cn0_dbhz=35.0, doppler_hz=300.0, nco_error_hz=5.0, ramp_hz_s=0.0,
                 code_offset_chips_s=0.0, pll_bw=15.0, dll_bw=1.0, order=2, fll_bw=0.0,
                 pilot=False, spacing=7, cn0_window=20, phase_lock=0x80, code_lock=3 * 16,
                 outage=None, seed=1):
        self.name = name
        self.cn0_dbhz = cn0_dbhz
        self.doppler_hz = doppler_hz
        self.nco_error_hz = nco_error_hz
        self.ramp_hz_s = ramp_hz_s
        self.code_offset_chips_s = code_offset_chips_s
        self.pll_bw = pll_bw
        self.dll_bw = dll_bw
        self.order = order
        self.fll_bw = fll_bw
        self.pilot = pilot
        self.spacing = spacing
        self.cn0_window = cn0_window
        self.phase_lock = phase_lock
        self.code_lock = code_lock
        self.outage = outage
        self.seed = seed


def settings_word(s):
    k1, k2, k3, f1, f2, d1 = s.coefficients
    return pack(LOOP_SETTINGS_FIELDS, dict(enable=1, third_order=int(s.third_order),
                                           pilot=int(s.pilot), fll=int(s.fll),
                                           cn0_window=s.cn0_window, k1=k1, k2=k2, k3=k3,
                                           f1=f1, f2=f2, d1=d1,
                                           phase_lock_threshold=s.phase_lock,
                                           code_lock_threshold=s.code_lock,
                                           aiding_ratio=s.aiding))


class Track:
    """One channel: signal state, applied NCO rates, the model's loop and what the engine wrote."""

    def __init__(self, channel, gen, scenario):
        s = scenario
        self.channel = channel
        self.gen = gen
        self.scenario = s
        self.rng = np.random.default_rng(s.seed)
        self.t_dump = SAMPLES_PER_MS / FS
        self.amplitude = math.sqrt(2 * 10 ** (s.cn0_dbhz / 10) * self.t_dump) * SIGMA
        self.carrier_rate = round((s.doppler_hz + s.nco_error_hz) / FS * 2**32) & 0xFFFF_FFFF
        code_hz = CHIP_RATE * (1 + s.doppler_hz / CARRIER_HZ)
        self.code_rate = round(code_hz / FS * 2**32)
        self.aiding = loop.aiding_ratio(CHIP_RATE / CARRIER_HZ)
        self.coefficients = loop.loop_coefficients(s.pll_bw, s.dll_bw, 1, spacing=s.spacing,
                                                   order=s.order, fll_bw=s.fll_bw)
        self.settings = loop.LoopSettings(self.coefficients, third_order=s.order == 3,
                                          pilot=s.pilot, fll=bool(s.fll_bw),
                                          cn0_window=s.cn0_window, phase_lock=s.phase_lock,
                                          code_lock=s.code_lock, aiding=self.aiding)
        self.model = loop.LoopChannel(self.settings, self.carrier_rate, self.code_rate)
        self.initial = (self.carrier_rate, self.code_rate)
        self.signal_phase = 0.25 * self.rng.random()
        self.nco_phase = 0.0
        self.code_error = 0.05
        self.bit_offset = int(self.rng.integers(0, 20))
        self.data = 1.0
        self.dumps = 0
        self.seq = 0
        self.boundary = 5000 + 977 * channel
        self.tag = 1
        self.phase_errors = []
        self.code_errors = []
        self.expected_writes = []
        self.writes = []
        self.expected_events = []
        self.event_counts = []
        self.bound = None
        self.cn0_true = []
        self.lock_history = []
        self.cn0_history = []
        self.outputs = []

    def settings_word(self):
        return settings_word(self.settings)

    def bind(self, tag, settings):
        """A set bound to tag applies from the first dump whose tag is at or after it."""
        self.bound = (tag, settings)

    def commands(self):
        start = dict(op=LOOP_OP_START, channel=self.channel, gen=self.gen, loop_enable=1,
                     carrier_rate=self.carrier_rate, code_rate=self.code_rate)
        stage = dict(op=LOOP_OP_STAGE, channel=self.channel, gen=self.gen,
                     settings=self.settings_word())
        bind = dict(op=LOOP_OP_BIND, channel=self.channel, gen=self.gen, tag=self.tag,
                    settings_bind=1)
        return [pack(LOOP_CMD_FIELDS, c) for c in (start, stage, bind)]

    def signal_present(self):
        outage = self.scenario.outage
        return outage is None or not outage[0] <= self.dumps < outage[1]

    def next_dump(self):
        """Correlator sums of the next 1 ms dump under the rates that apply to it."""
        s = self.scenario
        carrier_rate, code_rate = self.rates_for(self.dumps)
        t = self.dumps * self.t_dump
        freq = s.doppler_hz + s.ramp_hz_s * (t + self.t_dump / 2)
        nco_hz = signed32(carrier_rate) / 2**32 * FS
        drift = (freq - nco_hz) * self.t_dump
        mid = self.signal_phase - self.nco_phase + drift / 2
        code_hz = CHIP_RATE * (1 + freq / CARRIER_HZ) + s.code_offset_chips_s
        code_drift = (code_hz - code_rate / 2**32 * FS) * self.t_dump
        tau = self.code_error + code_drift / 2
        self.phase_errors.append((mid + 0.5) % 1.0 - 0.5)
        self.code_errors.append(tau)
        self.cn0_true.append(s.cn0_dbhz if self.signal_present() else None)

        # Five taps around the prompt, an early tap reading a later chip
        if s.pilot:
            data = 1.0
        elif (self.dumps + self.bit_offset) % 20 == 0:
            data = self.data = float(self.rng.choice([1, -1]))
        else:
            data = self.data
        amplitude = self.amplitude if self.signal_present() else 0.0
        rotation = data * amplitude * np.sinc(drift) * np.exp(2j * np.pi * mid)
        spacing = (s.spacing + 1) / 16
        taps = []
        for k in (2, 1, 0, -1, -2):
            shape = max(0.0, 1.0 - abs(tau - k * spacing))
            noise = self.rng.normal(0, SIGMA) + 1j * self.rng.normal(0, SIGMA)
            value = rotation * shape + noise
            taps.append(complex(clip(value.real), clip(value.imag)))
        self.signal_phase += (s.doppler_hz + s.ramp_hz_s * (t + self.t_dump / 2)) * self.t_dump
        self.nco_phase += nco_hz * self.t_dump
        self.code_error += code_drift
        self.boundary += SAMPLES_PER_MS
        seq = self.seq
        self.seq = (self.seq + 1) & 0xFFFF
        self.dumps += 1
        word = pack(DUMP_FIELDS, dict(channel=self.channel, gen=self.gen, seq=seq, tag=self.tag,
                                      periods=1, boundary_count=self.boundary,
                                      sums=complex_sums(taps)))
        named = dict(zip(TAP_NAMES, taps))
        view = SimpleNamespace(short=False, samples=SAMPLES_PER_MS, tag=self.tag,
                               boundary_count=self.boundary, tap=lambda name: named[name])

        # The model's loop sees the same dump
        if self.bound is not None and (self.tag - self.bound[0]) % 256 < 128:
            self.model.apply_settings(self.bound[1])
            self.bound = None
        before = (self.model.phase_locked, self.model.code_locked)
        rates = self.model.step(view)
        self.expected_writes.append(rates)
        after = (self.model.phase_locked, self.model.code_locked)
        if after != before:
            self.expected_events.append(after)
            self.event_counts.append(self.boundary)
        self.lock_history.append(after)
        self.cn0_history.append(self.model.cn0_word)
        return word

    def take_write(self, write):
        self.writes.append((write["carrier_rate"], write["code_rate"]))

    def rates_for(self, k):
        """The write for dump k lands in the pending set before the boundary that ends dump
        k + 1, so it applies from dump k + 2."""
        return self.writes[k - 2] if k >= 2 else self.initial


class Bench(LoopBench):
    def __init__(self, dut, seed):
        # A LOCK event that finds the events queue full is lost, so the queue never fills here
        super().__init__(dut, seed, rate_share=0.75, event_share=1.0, ready_in_reset=0)
        self.tracks = {}
        self.stray_writes = []
        self.not_ready = 0

    def take_rate(self, write):
        track = self.tracks.get(write["channel"])
        if track is None or write["gen"] != track.gen:
            self.stray_writes.append(write)
        else:
            track.take_write(write)
            track.outputs.append(self.outputs(track.channel))

    async def command(self, word):
        await self.start_drive()
        await self.send_command(word)

    async def dump(self, word):
        await self.burst([word])

    # Offer dumps back to back, one a cycle while ready is high
    async def burst(self, words):
        await self.start_drive()
        for word in words:
            self.not_ready += await self.send_dump(word)

    async def add(self, channel, gen, scenario):
        track = Track(channel, gen, scenario)
        self.tracks[channel] = track
        for word in track.commands():
            await self.command(word)
        return track

    async def run(self, dumps, gap=64, progress=1000):
        """Feed every track's dumps, one every gap cycles, and wait for each rate write."""
        tracks = list(self.tracks.values())
        for index in range(dumps):
            for track in tracks:
                await self._wait_write(track, track.dumps - 2)
                await self.dump(track.next_dump())
                await ClockCycles(self.dut.core_clk_i, max(0, gap - 1))
            if progress and index % progress == progress - 1:
                cocotb.log.info("%d ms of tracking on %d channels", index + 1, len(tracks))
        for track in tracks:
            await self._wait_write(track, track.dumps - 1)

    async def _wait_write(self, track, k, limit=2000):
        if k < 0:
            return
        for _ in range(limit):
            if len(track.writes) > k:
                return
            await FallingEdge(self.dut.core_clk_i)
        raise AssertionError(f"channel {track.channel}: no rate write for dump {k}, "
                             f"{len(track.writes)} writes, stray {self.stray_writes[:2]}")

    def check_exact(self, track):
        """Every rate write, the lock bits and the C/N0 output equal the model's."""
        for k, (got, expected) in enumerate(zip(track.writes, track.expected_writes)):
            assert got == tuple(v & 0xFFFF_FFFF for v in expected), \
                f"{track.scenario.name}: dump {k} wrote {got}, model {expected}"
        assert len(track.writes) == len(track.expected_writes), \
            f"{track.scenario.name}: {len(track.writes)} writes for {track.dumps} dumps"
        name = track.scenario.name
        for k, (got, phase, code, cn0) in enumerate(zip(track.outputs, *zip(*track.lock_history),
                                                        track.cn0_history)):
            assert got == (int(phase), int(code), cn0), \
                f"{name}: after dump {k} lock and C/N0 {got}, model {(phase, code, cn0)}"
        events = [((e["word1"] & 1) == 1, (e["word1"] >> 1 & 1) == 1) for e in self.events
                  if e["event_type"] == EV_LOCK and e["channel"] == track.channel]
        assert events == track.expected_events, \
            f"{track.scenario.name}: LOCK events {events}, model {track.expected_events}"
        counts = [e["words23"] for e in self.events
                  if e["event_type"] == EV_LOCK and e["channel"] == track.channel]
        assert counts == track.event_counts, \
            f"{track.scenario.name}: LOCK event counts {counts}, windows ended at {track.event_counts}"
        for e in self.events:
            if e["event_type"] == EV_LOCK and e["channel"] == track.channel:
                assert (e["word1"] >> 4) & 0xF == track.gen


def jitter(track, skip):
    errors = np.array(track.phase_errors[skip:])
    if not track.scenario.pilot:
        errors = (errors + 0.25) % 0.5 - 0.25
    return float(np.std(errors)), float(np.mean(errors))


# LG of the C/N0 window, its table built from its definition
LOG_STEPS = np.round(1024 * np.log2(1 + np.arange(64) / 64)).astype(np.int64)


def log_code(x):
    mantissa, exponent = np.frexp(np.maximum(x, 1))
    steps = LOG_STEPS[(mantissa * 128).astype(np.int64) - 64]
    return np.where(x >= 1, 1024 * (exponent - 1) + steps, 0)


def data_window_estimates(prompts):
    """C/N0 in dB-Hz of each row of 1 ms data-channel prompts, by the window's formula."""
    i, q = prompts.real, prompts.imag

    # Scale by the window's own largest prompt, which moves only the rounding
    bits = np.ceil(np.log2(np.maximum(np.abs(i), np.abs(q)).max(axis=1) + 1))
    scale = 2.0 ** np.maximum(0, bits - 12)[:, None]
    i, q = np.floor(i / scale), np.floor(q / scale)
    power = np.abs(i).sum(axis=1) ** 2 + np.where(i < 0, -q, q).sum(axis=1) ** 2
    wide = (i * i + q * q).sum(axis=1)
    num, den = power - wide, prompts.shape[1] * wide - power
    lg = log_code(num) - log_code(den) - log_code(SAMPLES_PER_MS)
    estimate = 10 * math.log10(2) / 1024 * lg + 10 * math.log10(FS)
    return np.where(num <= 0, 0.0, np.where(den <= 0, 65535 / 256, estimate))


def expected_estimate(amplitude, phase, shape, draws, rng):
    """Mean estimate over windows of prompts with the given phase error (cycles) and code shape
    per dump, one window a row, and fresh noise. The data bits drop out of the sign-corrected
    sums."""
    signal = np.tile(amplitude * shape * np.exp(2j * np.pi * phase), (draws, 1))
    noisy = signal + rng.normal(0, SIGMA, signal.shape) + 1j * rng.normal(0, SIGMA, signal.shape)
    return float(data_window_estimates(np.round(noisy.real) + 1j * np.round(noisy.imag)).mean())


@cocotb.test()
async def pll_jitter_and_bit_exact(dut):
    """PLL jitter at 35 dB-Hz, 15 Hz, 1 ms dumps within 20% of the thermal-noise formula."""
    bench = Bench(dut, 35)
    await bench.start()
    for index in range(4):
        await bench.add(10 + 13 * index, 3, Scenario(f"35 dB-Hz seed {index}", seed=350 + index))
    await bench.run(4000)
    expected = loop.thermal_jitter_cycles(35.0, 15.0, 1e-3)
    measured = [jitter(t, 1000)[0] for t in bench.tracks.values()]
    pooled = math.sqrt(sum(m * m for m in measured) / len(measured))
    for track, value in zip(bench.tracks.values(), measured):
        dut._log.info("%s: jitter %.2f deg", track.scenario.name, value * 360)
    dut._log.info("PLL jitter %.2f deg measured, %.2f deg from the thermal-noise formula",
                  pooled * 360, expected * 360)
    for track in bench.tracks.values():
        bench.check_exact(track)
    assert not bench.stray_writes, f"writes for unknown channels: {bench.stray_writes[:3]}"
    assert bench.lost == 0
    assert abs(pooled / expected - 1) < 0.2


@cocotb.test()
async def pull_in_ramp_and_code(dut):
    """FLL-assisted pull-in, a third-order loop on a ramp and the DLL on a code-rate offset."""
    bench = Bench(dut, 36)
    await bench.start()
    pull = await bench.add(3, 1, Scenario("FLL pull-in from 40 Hz", cn0_dbhz=45.0,
                                          nco_error_hz=40.0, fll_bw=10.0, seed=11))
    ramp = await bench.add(29, 2, Scenario("third order on 50 Hz/s", cn0_dbhz=45.0,
                                           pll_bw=18.0, order=3, ramp_hz_s=50.0, seed=12))
    code = await bench.add(77, 5, Scenario("DLL on 0.5 chip/s", cn0_dbhz=45.0,
                                           code_offset_chips_s=0.5, dll_bw=2.0, seed=13))
    await bench.run(3000)
    for track in (pull, ramp, code):
        bench.check_exact(track)

    # Pull-in: phase lock within 1 s, held to the end
    locked = [k for k, (phase, _) in enumerate(pull.lock_history) if phase]
    dut._log.info("%s: phase lock at dump %s", pull.scenario.name, locked[:1])
    assert locked and locked[0] < 1000 and all(p for p, _ in pull.lock_history[locked[0]:])
    std, mean = jitter(ramp, 1500)
    dut._log.info("%s: error mean %.2f deg, std %.2f deg", ramp.scenario.name, mean * 360,
                  std * 360)
    assert abs(mean) < 0.02 and std < 0.05
    # A first-order DLL holds a code-rate offset with a constant error
    tail = np.array(code.code_errors[1500:])
    halves = [float(np.mean(h)) for h in np.array_split(tail, 2)]
    dut._log.info("%s: code error mean %.4f chip then %.4f chip, std %.4f chip",
                  code.scenario.name, halves[0], halves[1], float(np.std(tail)))
    assert abs(np.mean(tail)) < 0.1 and np.std(tail) < 0.05
    assert abs(halves[1] - halves[0]) < 0.01


@cocotb.test()
async def wide_loops_close_and_hold(dut):
    """A 50 Hz PLL of either order and a 30 Hz FLL assist pull in, lock and hold lock."""
    bench = Bench(dut, 40)
    await bench.start()
    tracks = [
        await bench.add(5, 1, Scenario("50 Hz second-order PLL", cn0_dbhz=40.0, pll_bw=50.0,
                                       seed=70)),
        await bench.add(44, 2, Scenario("50 Hz third-order PLL, 30 Hz FLL, from 40 Hz",
                                        cn0_dbhz=45.0, nco_error_hz=40.0, pll_bw=50.0, order=3,
                                        fll_bw=30.0, seed=71)),
        await bench.add(83, 3, Scenario("15 Hz PLL, 30 Hz FLL, from 40 Hz", cn0_dbhz=45.0,
                                        nco_error_hz=40.0, fll_bw=30.0, seed=72)),
    ]
    await bench.run(2000)

    # A tracking loop holds when 3 sigma of its phase error stays inside the 45 degree limit
    for track in tracks:
        bench.check_exact(track)
        locked = [k for k, (phase, _) in enumerate(track.lock_history) if phase]
        std, mean = jitter(track, 500)
        formula = loop.thermal_jitter_cycles(track.scenario.cn0_dbhz, track.scenario.pll_bw, 1e-3)
        dut._log.info("%s: phase lock at dump %s, jitter %.2f deg (formula %.2f deg), mean "
                      "%.2f deg", track.scenario.name, locked[:1], std * 360, formula * 360,
                      mean * 360)
        assert locked and locked[0] < 500, f"{track.scenario.name}: no phase lock in 500 ms"
        assert all(p for p, _ in track.lock_history[locked[0]:]), \
            f"{track.scenario.name}: phase lock lost"
        assert 3 * std < 45 / 360 and abs(mean) < 0.02, f"{track.scenario.name}: not held"


@cocotb.test()
async def cn0_and_lock_events(dut):
    """C/N0 estimates against the true value, and lock loss and regain across an outage."""
    bench = Bench(dut, 37)
    await bench.start()
    levels = (30.0, 35.0, 40.0, 50.0)
    tracks = [await bench.add(40 + index, 4, Scenario(f"C/N0 {level:.0f} dB-Hz", cn0_dbhz=level,
                                                      pilot=True, seed=20 + index))
              for index, level in enumerate(levels)]
    outage = await bench.add(90, 6, Scenario("outage", cn0_dbhz=45.0, outage=(800, 1100),
                                             pilot=True, seed=30))
    await bench.run(2000)
    for track, level in zip(tracks, levels):
        bench.check_exact(track)
        windows = np.array(track.cn0_history[400::track.scenario.cn0_window]) / 256
        dut._log.info("%s: mean estimate %.2f dB-Hz over %d windows, std %.2f dB",
                      track.scenario.name, windows.mean(), len(windows), windows.std())
        assert abs(windows.mean() - level) < 1.0

    # Both locks held before the outage, lost in it and regained after it
    bench.check_exact(outage)
    history = outage.lock_history
    dut._log.info("outage from dump 800 to 1100: LOCK events %s", outage.expected_events)
    assert history[799] == (True, True), f"not locked before the outage: {history[799]}"
    assert (False, False) in history[800:1100], "locks not lost in the outage"
    assert all(h == (True, True) for h in history[1300:]), "locks not regained"


@cocotb.test()
async def cn0_bias_of_data_channels(dut):
    """C/N0 estimates of data channels at 27, 35 and 45 dB-Hz against the window's formula."""
    bench = Bench(dut, 41)
    await bench.start()
    levels = (27.0, 35.0, 45.0)
    tracks = [await bench.add(5 + 8 * index, 7,
                              Scenario(f"data {level:.0f} dB-Hz seed {80 + index}",
                                       cn0_dbhz=level, seed=80 + index))
              for index, level in enumerate(level for level in levels for _ in range(4))]
    await bench.run(2400, gap=8, progress=600)
    for track in tracks:
        bench.check_exact(track)

    # Compare settled windows with the formula on each dump's own signal and fresh noise, and
    # with ideal tracking
    settle = 400
    rng = np.random.default_rng(41)
    for level in levels:
        group = [t for t in tracks if t.scenario.cn0_dbhz == level]
        window = group[0].scenario.cn0_window
        measured = np.concatenate([np.array(t.cn0_history[settle + window - 1::window]) / 256
                                   for t in group])
        phase = np.concatenate([np.reshape(t.phase_errors[settle:], (-1, window)) for t in group])
        shape = np.concatenate([1 - np.abs(np.reshape(t.code_errors[settle:], (-1, window)))
                                for t in group])
        amplitude = group[0].amplitude
        expected = expected_estimate(amplitude, phase, shape, 100, rng) - level
        ideal = expected_estimate(amplitude, np.zeros((4000, window)), 1.0, 1, rng) - level
        bias = measured.mean() - level
        error = measured.std() / math.sqrt(len(measured))
        dut._log.info("data channel at %.0f dB-Hz: bias %+.2f dB, std %.2f dB over %d windows; "
                      "formula %+.2f dB on the tracked signal, %+.2f dB with ideal tracking",
                      level, bias, measured.std(), len(measured), expected, ideal)

        # Allow four standard errors and 0.15 dB for the loop's reaction to the noise in its window
        tolerance = 4 * error + 0.15
        assert abs(bias - expected) < tolerance, \
            f"{level:.0f} dB-Hz: bias {bias:+.2f} dB, formula {expected:+.2f} dB"

        # Tracking costs under 0.1 dB at the highest level, so ideal tracking bounds it too
        if level == levels[-1]:
            assert abs(bias - ideal) < tolerance, \
                f"{level:.0f} dB-Hz: bias {bias:+.2f} dB, ideal tracking {ideal:+.2f} dB"
    assert not bench.stray_writes and bench.lost == 0


@cocotb.test()
async def tags_generations_and_stop(dut):
    """Settings apply from the first dump with the bound tag, and old or stopped runs write nothing."""
    bench = Bench(dut, 38)
    await bench.start()
    track = Track(60, 2, Scenario("tagged", cn0_dbhz=45.0, seed=40))
    bench.tracks[60] = track
    start, stage, bind = track.commands()
    await bench.command(start)
    await bench.command(stage)
    await bench.command(bind)

    # Dumps before the bound tag, short dumps and an old generation leave the loop alone
    def raw_dump(tag, gen=2, short=0, seq=0):
        track.boundary += SAMPLES_PER_MS
        taps = [complex(9000, 100)] * 5
        return pack(DUMP_FIELDS, dict(channel=60, gen=gen, seq=seq, tag=tag, periods=1 - short,
                                      flags=dict(short_dump=short),
                                      boundary_count=track.boundary, sums=complex_sums(taps)))

    await bench.dump(raw_dump(0, short=1))
    for seq in range(1, 4):
        await bench.dump(raw_dump(0, seq=seq))
        await ClockCycles(dut.core_clk_i, 64)
    await bench.dump(raw_dump(1, gen=1, seq=9))
    await ClockCycles(dut.core_clk_i, 400)
    assert not track.writes, f"rates written before the bound tag: {track.writes}"
    assert not bench.stray_writes, f"rates written for an old generation: {bench.stray_writes}"

    # The bound tag starts the loop, and the writes follow the model
    track.seq = 4
    for _ in range(300):
        await bench._wait_write(track, track.dumps - 2)
        await bench.dump(track.next_dump())
        await ClockCycles(dut.core_clk_i, 63)
    await bench._wait_write(track, track.dumps - 1)
    bench.check_exact(track)
    dut._log.info("tag 1 bound: %d rate writes equal the model's", len(track.writes))

    # A third-order set bound to tag 3 waits through tag 1 and applies at tag 4
    second = loop.LoopSettings(loop.loop_coefficients(10.0, 0.5, 1, spacing=7, order=3),
                               third_order=True, cn0_window=7, phase_lock=0x60, code_lock=40,
                               aiding=track.aiding)
    await bench.command(pack(LOOP_CMD_FIELDS, dict(op=LOOP_OP_STAGE, channel=60, gen=2,
                                                   settings=settings_word(second))))
    await bench.command(pack(LOOP_CMD_FIELDS, dict(op=LOOP_OP_BIND, channel=60, gen=2,
                                                   tag=3, settings_bind=1)))
    track.bind(3, second)
    for index in range(300):
        track.tag = 1 if index < 5 else 4
        await bench._wait_write(track, track.dumps - 2)
        await bench.dump(track.next_dump())
        await ClockCycles(dut.core_clk_i, 63)
    await bench._wait_write(track, track.dumps - 1)
    assert track.bound is None and track.model.settings is second
    bench.check_exact(track)
    dut._log.info("third-order set bound to tag 3 applied at tag 4: %d rate writes equal the "
                  "model's", len(track.writes))

    # A stop ends the run, and a restart without loop enable writes nothing
    await bench.command(pack(LOOP_CMD_FIELDS, dict(op=LOOP_OP_STOP, channel=60, gen=2)))
    written = len(track.writes)
    for seq in range(400, 404):
        await bench.dump(raw_dump(1, seq=seq))
        await ClockCycles(dut.core_clk_i, 64)
    await bench.command(pack(LOOP_CMD_FIELDS, dict(op=LOOP_OP_START, channel=60, gen=3,
                                                   loop_enable=0,
                                                   carrier_rate=track.carrier_rate,
                                                   code_rate=track.code_rate)))
    for seq in range(4):
        await bench.dump(raw_dump(0, gen=3, seq=seq))
        await ClockCycles(dut.core_clk_i, 64)
    await ClockCycles(dut.core_clk_i, 400)
    assert len(track.writes) == written and not bench.stray_writes, \
        f"writes after the stop: {track.writes[written:]} {bench.stray_writes}"
    assert bench.lost == 0
    dut._log.info("no rate write after the stop or for a run without loop enable")


@cocotb.test()
async def burst_and_reset(dut):
    """An aligned burst of 104 dumps is queued, an overload is counted lost, and a reset in
    mid-traffic recovers."""
    bench = Bench(dut, 39)
    await bench.start()
    tracks = [await bench.add(c, 1, Scenario(f"burst {c}", cn0_dbhz=45.0, seed=50 + c))
              for c in range(0, 104, 13)]

    # Every channel's dump at once, back to back: the queue takes all 104 and loses none
    def idle_dump(channel):
        return pack(DUMP_FIELDS, dict(channel=channel, gen=0, periods=1,
                                      boundary_count=1000 + channel,
                                      sums=complex_sums([complex(500, -500)] * 5)))

    tracked = {t.channel: t for t in tracks}
    await bench.burst([tracked[c].next_dump() if c in tracked else idle_dump(c)
                       for c in range(104)])
    await ClockCycles(dut.core_clk_i, 64 * 104)
    written = sum(len(t.writes) for t in tracks)
    dut._log.info("burst of 104 dumps: %d rate writes for %d loop channels, %d lost, %d cycles "
                  "not ready", written, len(tracks), bench.lost, bench.not_ready)
    assert bench.lost == 0 and written == len(tracks)
    assert bench.not_ready == 0, "dump_ready_o dropped during the burst"
    for track in tracks:
        bench.check_exact(track)

    # Three bursts back to back overflow the queue: losses are counted and ready stays high
    await bench.burst([idle_dump(c) for _ in range(3) for c in range(104)])
    await ClockCycles(dut.core_clk_i, 64 * 104)
    dut._log.info("312 dumps back to back: %d counted lost, %d cycles not ready", bench.lost,
                  bench.not_ready)
    assert 0 < bench.lost < 312 - 128 and bench.not_ready == 0

    # Reset with dumps in flight, then start again in the first cycle after it
    cocotb.start_soon(bench.dump(tracks[0].next_dump()))
    await ClockCycles(dut.core_clk_i, 3)
    await bench.reset()
    dut.dump_valid_i.value = 0
    bench.tracks.clear()
    bench.lost = 0
    fresh = await bench.add(17, 9, Scenario("after reset", cn0_dbhz=45.0, seed=60))
    await bench.run(200, progress=0)
    bench.check_exact(fresh)
    assert not bench.stray_writes
    dut._log.info("after the reset: %d rate writes equal the model's", len(fresh.writes))
