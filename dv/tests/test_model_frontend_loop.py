# Front-end and loop engine model tests

import asyncio
import sys
from pathlib import Path
from types import SimpleNamespace

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from azmodel import codes, commands, driver, frontend, loop


def test_dc_removal_settles_and_saturates():
    y, acc = frontend.dc_remove(np.full(60_000, 3), enable=True)
    assert acc >> 11 == 3 and y[-1] == 0 and y[0] == 3
    y, acc = frontend.dc_remove(np.full(60_000, -8), enable=True)
    assert acc >> 11 == -8 and y[-1] == 0
    y, _ = frontend.dc_remove(np.array([7, -8, 7]), enable=True, acc=-4096)
    assert y.tolist() == [7, -6, 7]
    off, held = frontend.dc_remove(np.array([5, -5]), enable=False, acc=77)
    assert off.tolist() == [5, -5] and held == 77
    dc = frontend.DcRemoval()
    dc.run(np.full(60_000, 2), np.full(60_000, -3))
    assert dc.register() == 0x02 | (0xFD << 8)

    # Trace the estimate after every sample, ending where the accumulator ends
    x = np.random.default_rng(3).integers(-5, 8, 3000)
    y, d_after = frontend.dc_trace(x, acc=100)
    y_once, acc = frontend.dc_remove(x, enable=True, acc=100)
    assert y.tolist() == y_once.tolist() and d_after[-1] == acc >> 11
    assert d_after[0] == (100 + x[0]) >> 11 and d_after.max() >= 1
    print("DC removal settles on the input mean and saturates at -8 and 7")


def test_slot_start_edges():
    # The slot starts strictly later than 42 core cycles after the front-end edge
    for phase_ps in (0, 1, 940, 1879):
        edges = frontend.slot_start_edges(phase_ps)
        delay_ps = edges * frontend.CORE_PERIOD_PS - phase_ps
        assert 42 * frontend.CORE_PERIOD_PS < delay_ps <= 43 * frontend.CORE_PERIOD_PS
        assert edges == 43
    print("slot start 43 core edges after the last edge at or before the front-end edge")


def test_agc_windows():
    rng = np.random.default_rng(1)
    i = rng.integers(-8, 8, 5000)
    q = rng.integers(-8, 8, 5000)
    agc = frontend.Agc(log2=8)
    agc.run(i[:1000], q[:1000])
    agc.run(i[1000:], q[1000:])
    last = slice(18 * 256, 19 * 256)
    assert agc.mag == int((np.abs(i[last]) + np.abs(q[last])).sum())
    sat = sum(int(v in (-8, 7)) for v in np.concatenate([i[last], q[last]]))
    assert agc.sat == sat
    print(f"AGC window of 256: magnitude {agc.mag}, saturated {agc.sat}")


def test_sample_file(tmp_path):
    path = tmp_path / "samples.hex"
    frontend.write_sample_file(path, [7, -1], [-8, 0], [2, 1], [-1, 3], valid=[1, 0],
                               i2=[-3, 4], q2=[5, -6])
    lines = path.read_text().split()
    assert lines == ["0bbf287", "148310f"]
    valid, i0, q0, i1, q1, i2, q2 = frontend.read_sample_file(path)
    assert valid.tolist() == [1, 0] and i0.tolist() == [7, -1] and q0.tolist() == [-8, 0]
    assert i1.tolist() == [2, 1] and q1.tolist() == [-1, 3]
    assert i2.tolist() == [-3, 4] and q2.tolist() == [5, -6]

    # Keep the two-band word below bit 17
    two_band = frontend.sample_words([7, -1], [-8, 0], [2, 1], [-1, 3], valid=[1, 0])
    assert two_band.tolist() == [0x1F287, 0x0310F]
    print("sample file words: " + " ".join(lines))


def test_signal_level():
    rng = np.random.default_rng(2)
    chips = rng.integers(0, 2, 1023).astype(np.uint8)
    i, q = frontend.signal(rng, 40920, chips, cn0_dbhz=45.0)
    assert i.dtype == np.int8 and i.min() >= -8 and i.max() <= 7
    assert 2.0 < np.std(i) < 3.0
    print(f"signal samples: std {np.std(i):.2f}")


def dump_of(prompt, early, late, samples):
    taps = {"prompt": prompt, "early": early, "late": late}
    return SimpleNamespace(short=False, samples=samples, tap=lambda name: taps[name])


# Run the loop on simulated 1 ms prompts, with the rate applying one dump late
def simulate_pll(cn0_dbhz, bw_hz, dumps, seed, order=2, doppler_hz=300.0, ramp_hz_s=0.0,
                 fll_bw=0.0, offset_hz=5.0):
    rng = np.random.default_rng(seed)
    fs = loop.FS
    n = 40_920
    t_dump = n / fs
    sigma = 2000.0
    amplitude = np.sqrt(2 * 10 ** (cn0_dbhz / 10) * t_dump) * sigma
    words = loop.loop_coefficients(bw_hz, 1.0, 1, spacing=7, order=order, fll_bw=fll_bw)
    settings = loop.LoopSettings(words, third_order=order == 3, fll=bool(fll_bw), cn0_window=20)
    rate = round((doppler_hz + offset_hz) / fs * 2**32)
    state = loop.LoopChannel(settings, rate, 1 << 28)
    applied = [rate, rate]
    signal_phase = 0.0
    nco_phase = 0.0
    errors = []
    for k in range(dumps):
        freq = doppler_hz + ramp_hz_s * k * t_dump
        nco_rate = loop._signed(applied[0]) / 2**32 * fs
        start_error = signal_phase - nco_phase
        drift = (freq - nco_rate) * t_dump
        mid = start_error + drift / 2
        gain = np.sinc(drift)
        data = rng.choice([1, -1])
        value = data * amplitude * gain * np.exp(2j * np.pi * mid)
        value += rng.normal(0, sigma) + 1j * rng.normal(0, sigma)
        value = complex(round(value.real), round(value.imag))
        errors.append((mid + 0.5) % 1.0 - 0.5)
        signal_phase += freq * t_dump
        nco_phase += nco_rate * t_dump
        half = complex(round(amplitude / 2), 0)
        new = state.step(dump_of(value, half, half, n))
        applied = [applied[1], new[0]]
    return np.array(errors)


def test_pll_jitter_at_35_dbhz():
    errors = simulate_pll(35.0, 15.0, 6000, seed=35)
    steady = errors[1000:]
    steady = (steady + 0.25) % 0.5 - 0.25
    measured = float(np.std(steady))
    expected = loop.thermal_jitter_cycles(35.0, 15.0, 1e-3)
    print(f"PLL jitter {measured * 360:.2f} deg against {expected * 360:.2f} deg from the formula")
    assert abs(measured / expected - 1) < 0.2


def test_third_order_follows_a_ramp():
    errors = simulate_pll(45.0, 18.0, 4000, seed=3, order=3, ramp_hz_s=50.0)
    steady = (errors[2000:] + 0.25) % 0.5 - 0.25
    print(f"third order on 50 Hz/s: mean error {np.mean(steady) * 360:.2f} deg")
    assert abs(np.mean(steady)) < 0.02 and np.std(steady) < 0.05


def test_wide_pll_and_fll_assist():
    errors = simulate_pll(45.0, 50.0, 1500, seed=6, offset_hz=20.0)
    steady = (errors[500:] + 0.25) % 0.5 - 0.25
    print(f"50 Hz PLL: {np.std(steady) * 360:.2f} deg rms")
    assert np.std(steady) < 0.03 and abs(np.mean(steady)) < 0.01
    for order in (2, 3):
        errors = simulate_pll(45.0, 10.0, 3000, seed=7, order=order, fll_bw=30.0,
                              offset_hz=120.0)
        steady = (errors[2000:] + 0.25) % 0.5 - 0.25
        print(f"order {order} PLL with a 30 Hz FLL pulls in 120 Hz: "
              f"{np.std(steady) * 360:.2f} deg rms, mean {np.mean(steady) * 360:.2f} deg")
        assert np.std(steady) < 0.03 and abs(np.mean(steady)) < 0.02


# Gains of the Coefficients table, computed here apart from the model
def specified_gains(pll, fll, dll, dump_s, spacing, order):
    if order == 2:
        w = pll / 0.53
        gains = [np.sqrt(2) * w, w * w * dump_s, 0.0]
        fll_gains = [fll / 0.25, 0.0]
    else:
        w = pll / 0.7845
        gains = [2.4 * w, 1.1 * w * w * dump_s, w ** 3 * dump_s ** 2]
        wf = fll / 0.53
        fll_gains = [np.sqrt(2) * wf, wf * wf * dump_s]
    gains += fll_gains if fll else [0.0, 0.0]
    gains.append(4 * dll * max(1 - (spacing + 1) / 16, 1 / 16))
    return [g * 2**32 / 40.92e6 for g in gains]


def test_coefficient_range():
    # The extremes that the specification works out
    words = loop.loop_coefficients(50.0, 5.0, 20, spacing=0, order=2, fll_bw=30.0)
    assert loop.coefficient_fields(words[1]) == (round(18_682.823 * 2**8), 8)
    words = loop.loop_coefficients(1.0, 0.05, 1, spacing=15, order=3, fll_bw=1.0)
    assert loop.coefficient_fields(words[2]) == (466_848, 31)

    # Every word of the stated range keeps 19 bits and the gain within half a mantissa step
    checked = 0
    for order in (2, 3):
        for pll in (1.0, 15.0, 50.0):
            for fll in (0.0, 1.0, 30.0):
                for dll in (0.05, 5.0):
                    for dump_ms in (1, 20):
                        for spacing in (0, 7, 15):
                            words = loop.loop_coefficients(pll, dll, dump_ms, spacing=spacing,
                                                           order=order, fll_bw=fll)
                            gains = specified_gains(pll, fll, dll, dump_ms * 1e-3, spacing, order)
                            for word, gain in zip(words, gains):
                                m, shift = loop.coefficient_fields(word)
                                assert word >> 29 == 0
                                if gain == 0.0:
                                    assert m == 0
                                    continue
                                assert abs(m) <= 2**23 - 1 and (shift == 31 or abs(m) >= 2**22)
                                assert abs(m).bit_length() >= 19 and gain <= 18_684
                                assert abs(m / 2**shift - gain) <= 0.5 / 2**shift
                                checked += 1
    print(f"{checked} coefficient words of the stated range keep at least 19 bits")


class CommandRegisters:
    """Register port that records each pushed command."""

    def __init__(self):
        self.values = {}
        self.pushed = []

    async def write32(self, address, value):
        if address == driver.REG_CMD_OPCODE:
            args = [self.values.get(driver.REG_CMD_ARG0 + 4 * k, 0) for k in range(8)]
            self.pushed.append(commands.Command(value, args))
        self.values[address] = value
        return 0

    async def read32(self, address):
        return len(self.pushed) << 16 if address == driver.REG_CMD_STATUS else 0


def test_driver_converts_for_the_dump_in_force():
    regs = CommandRegisters()
    drv = driver.Driver(regs)

    async def calls():
        await drv.chan_start(17, 0, codes.gps_ca(3), 800.0, 12.0, spacing=0.25, dump_ms=20,
                             start_count=9000)
        await drv.chan_update(17, pll_bw=50.0, dll_bw=5.0, fll_bw=30.0)
        await drv.chan_update(17, pll_bw=1.0, dll_bw=0.05, order=3, fll_bw=1.0, dump_ms=1)

    asyncio.run(calls())
    loops = [commands.fields(c) for c in regs.pushed if c.opcode == commands.OP_CHAN_LOOP]
    assert loops[0]["coefficients"] == loop.loop_coefficients(50.0, 5.0, 20, spacing=3,
                                                              fll_bw=30.0)
    assert loops[1]["coefficients"] == loop.loop_coefficients(1.0, 0.05, 1, spacing=3, order=3,
                                                              fll_bw=1.0)
    assert loops[0]["fll"] and loops[1]["third_order"]
    print("the driver converts bandwidths for 20 ms dumps kept from the start, then for 1 ms")


def test_cn0_and_lock():
    rng = np.random.default_rng(4)
    words = loop.loop_coefficients(15.0, 1.0, 1)
    state = loop.LoopChannel(loop.LoopSettings(words, cn0_window=20, phase_lock=0x80,
                                               code_lock=16 * 3), 0, 1 << 28)
    sigma = 2000.0
    amplitude = np.sqrt(2 * 10 ** 4.0 * 1e-3) * sigma
    estimates = []
    for k in range(2000):
        value = amplitude + rng.normal(0, sigma) + 1j * rng.normal(0, sigma)
        prompt = complex(round(value.real), round(value.imag))
        state.step(dump_of(prompt, 1000, 1000, 40_920))
        if k % 20 == 19 and k > 200:
            estimates.append(state.cn0)
    mean = float(np.mean(estimates))
    print(f"C/N0 estimate {mean:.2f} dB-Hz at 40 dB-Hz over {len(estimates)} windows, "
          f"lock {state.phase_locked}")
    assert abs(mean - 40.0) < 1.0 and state.phase_locked and state.code_locked
    assert state.events and state.events[0] == (True, True)


def test_fixed_point_blocks():
    rng = np.random.default_rng(5)
    for _ in range(2000):
        i, q = (int(v) for v in rng.integers(-(1 << 27), 1 << 27, 2))
        angle = loop.prompt_angle(i, q)
        exact = np.arctan2(q, i) / (2 * np.pi) * 65536
        assert abs((angle - exact + 32768) % 65536 - 32768) <= 2, (i, q, angle, exact)
        magnitude = loop.cordic_vector(i, q)[0]
        assert abs(magnitude / (16 * np.hypot(i, q)) - 1.6468) < 1e-3
    for y, x in ((1, 3), (-5, 7), (0, 9), (9, 9), (-9, 9)):
        y, x = y << 24, x << 24
        assert abs(loop.cordic_divide(y, x) / 2**24 - y / x) < 2e-5
    for x in (1, 2, 3, 64, 65, 1000, 123456789):
        assert -0.023 < loop.log_code(x) / 1024 - np.log2(x) <= 1e-3
    assert loop.log_code(0) == 0 and loop.fold(16384) == -16384 and loop.fold(-16385) == 16383
    print("CORDIC angles within 2 units of 2^-16 cycle, magnitude gain 1.6468, LG within log2(65/64)")
