# Acquisition transform unit tests

import random

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

import acqfft_model as model

CLOCK_PS = 1880
POINTS = model.POINTS
LATENCY = 8224
MIN_SNR_DB = 55.0
EXPONENT_W = 5


def word_width(dut):
    return len(dut.in_data_i) // 2


def pack(word_w, re, im):
    mask = (1 << word_w) - 1
    return ((int(re) & mask) << word_w) | (int(im) & mask)


def unpack(word_w, word):
    def signed(value):
        return value - (1 << word_w) if value >> (word_w - 1) else value

    mask = (1 << word_w) - 1
    return signed((word >> word_w) & mask), signed(word & mask)


def make_frame(kind, word_w, rng, inverse):
    """One frame in the order the transform takes it, built in natural index order."""
    limit = 1 << (word_w - 1)
    n = np.arange(POINTS)
    if kind == "random":
        re = rng.integers(-limit, limit, POINTS)
        im = rng.integers(-limit, limit, POINTS)
    elif kind == "random_small":
        re = np.clip(np.round(rng.normal(0.0, 20.0, POINTS)), -limit, limit - 1)
        im = np.clip(np.round(rng.normal(0.0, 20.0, POINTS)), -limit, limit - 1)
    elif kind == "tone":
        frequency = rng.uniform(0.0, POINTS)
        amplitude = rng.uniform(0.5, 1.0) * (limit - 1)
        re = np.round(amplitude * np.cos(2 * np.pi * frequency * n / POINTS))
        im = np.round(amplitude * np.sin(2 * np.pi * frequency * n / POINTS))
    elif kind == "impulse":
        re = np.zeros(POINTS)
        im = np.zeros(POINTS)
        where = int(rng.integers(0, POINTS))
        re[where] = int(rng.integers(limit // 4, limit))
        im[where] = -int(rng.integers(limit // 4, limit))
    elif kind == "fullscale_dc":
        re = np.full(POINTS, limit - 1)
        im = np.full(POINTS, -limit)
    elif kind == "fullscale_signs":
        re = rng.choice([-limit, limit - 1], POINTS)
        im = rng.choice([-limit, limit - 1], POINTS)
    elif kind in ("zeros", "zeros_top_exponent"):
        re = np.zeros(POINTS)
        im = np.zeros(POINTS)
    elif kind == "tone_low_exponent":
        return make_frame("tone", word_w, rng, inverse)
    elif kind in ("random_low_bound", "random_wide_bound"):
        return make_frame("random", word_w, rng, inverse)
    else:
        raise ValueError(kind)
    re = np.asarray(re, dtype=np.int64)
    im = np.asarray(im, dtype=np.int64)
    if inverse:
        return re[model.REVERSED], im[model.REVERSED]
    return re, im


def frame_bounds(kind, re, im):
    """The bounds that the test gives a frame: its smallest, or broken on purpose."""
    exponent, bound = model.smallest_bounds(re, im)
    if kind == "tone_low_exponent":
        exponent -= 3
    elif kind == "random_low_bound":
        bound = 15
    elif kind == "random_wide_bound":
        bound = (1 << EXPONENT_W) - 1
    elif kind == "zeros_top_exponent":
        exponent = (1 << EXPONENT_W) - 1
    return exponent, bound


class Bench:
    """Feeds frames point by point and collects the output frames."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.word_w = word_width(dut)
        self.inverse = bool(int(dut.INVERSE.value))
        self.direction = "inverse" if self.inverse else "forward"
        self.steps = 0
        self.outputs = []
        self.first_output_step = None
        self.current = None

    async def reset(self, cycles=3):
        dut = self.dut
        dut.core_rst_ni.value = 0
        dut.in_valid_i.value = 0
        dut.in_data_i.value = 0
        dut.in_exponent_i.value = 0
        dut.in_bound_i.value = 0
        for _ in range(cycles):
            await FallingEdge(dut.core_clk_i)
        dut.core_rst_ni.value = 1
        self.steps = 0
        self.outputs = []
        self.current = None
        self.first_output_step = None

    async def start(self):
        dut = self.dut
        dut.core_rst_ni.value = 1
        await Timer(1, unit="ns")
        dut.core_rst_ni.value = 0
        dut.in_valid_i.value = 0
        dut.in_data_i.value = 0
        cocotb.start_soon(Clock(dut.core_clk_i, CLOCK_PS, unit="ps").start())
        await self.reset()

    def collect(self, stepped_before):
        """Read the outputs after a clock edge; stepped_before tells whether that edge was a step."""
        dut = self.dut
        valid = int(dut.out_valid_o.value)
        assert valid == (1 if stepped_before and self.steps > LATENCY else 0), (
            f"out_valid_o is {valid} after step {self.steps} (stepped {stepped_before})")
        if not valid:
            assert int(dut.out_first_o.value) == 0, "out_first_o without out_valid_o"
            return
        first = int(dut.out_first_o.value)
        exponent = int(dut.out_exponent_o.value)
        saturated = int(dut.out_saturated_o.value)
        re, im = unpack(self.word_w, int(dut.out_data_o.value))
        if first:
            if self.first_output_step is None:
                self.first_output_step = self.steps
            self.current = {"re": [], "im": [], "exponent": exponent, "saturated": saturated}
            self.outputs.append(self.current)
        assert self.current is not None, "output before the first point of a frame"
        assert exponent == self.current["exponent"], "exponent changed inside a frame"
        assert saturated == self.current["saturated"], "saturation flag changed inside a frame"
        assert len(self.current["re"]) < POINTS, "frame longer than 8192 points"
        self.current["re"].append(re)
        self.current["im"].append(im)

    async def run(self, points, valid_probability=1.0):
        """Offer each point (re, im, bounds), with idle cycles drawn at the given probability.

        The bounds go with a frame's position 0; other steps carry random values, which the unit
        must ignore."""
        dut = self.dut
        for re, im, bounds in points:
            while self.rng.random() > valid_probability:
                dut.in_valid_i.value = 0
                dut.in_exponent_i.value = self.rng.randrange(1 << EXPONENT_W)
                await FallingEdge(dut.core_clk_i)
                self.collect(False)
            if bounds is None:
                bounds = (self.rng.randrange(1 << EXPONENT_W), self.rng.randrange(1 << EXPONENT_W))
            dut.in_valid_i.value = 1
            dut.in_data_i.value = pack(self.word_w, re, im)
            dut.in_exponent_i.value = bounds[0]
            dut.in_bound_i.value = bounds[1]
            await FallingEdge(dut.core_clk_i)
            self.steps += 1
            self.collect(True)
            if self.steps % POINTS == 0:
                dut._log.info("%s: %d points in, %d output frames started", self.direction,
                              self.steps, len(self.outputs))
        dut.in_valid_i.value = 0
        await FallingEdge(dut.core_clk_i)
        self.collect(False)

    def check(self, frames, names):
        """Check each frame's exponent, flag and SNR, then compare every word with the model."""
        log = self.dut._log
        assert len(self.outputs) >= len(frames), (
            f"{len(self.outputs)} output frames for {len(frames)} input frames")
        worst = float("inf")
        failures = []
        for index, ((re, im, bounds), name) in enumerate(zip(frames, names)):
            got = self.outputs[index]
            assert len(got["re"]) == POINTS, f"frame {index} has {len(got['re'])} points"
            flagged = model.saturated(re, im, *bounds)
            snr = model.snr_db(got["re"], got["im"], got["exponent"],
                               model.reference(re, im, self.inverse))
            log.info("%s frame %d (%s): e %d, q %d, exponent %d, flag %d, SNR %.1f dB",
                     self.direction, index, name, bounds[0], bounds[1], got["exponent"],
                     got["saturated"], snr)
            if got["exponent"] != bounds[0]:
                failures.append(f"frame {index}: exponent {got['exponent']}, given {bounds[0]}")
            if got["saturated"] != int(flagged):
                failures.append(f"frame {index}: flag {got['saturated']}, expected {int(flagged)}")
            if not flagged:
                worst = min(worst, snr)
                if snr < MIN_SNR_DB:
                    failures.append(f"frame {index}: SNR {snr:.1f} dB below {MIN_SNR_DB} dB")
        assert not failures, "; ".join(failures)

        for index, ((re, im, bounds), name) in enumerate(zip(frames, names)):
            got = self.outputs[index]
            expected_re, expected_im, expected_exponent, expected_flag = model.transform_flagged(
                re, im, self.inverse, self.word_w, exponent=bounds[0], bound=bounds[1])
            mismatches = int(np.sum((np.array(got["re"]) != expected_re)
                                    | (np.array(got["im"]) != expected_im)))
            log.info("%s frame %d (%s): %d points differ from the model", self.direction, index,
                     name, mismatches)
            assert got["exponent"] == expected_exponent, (
                f"frame {index}: exponent {got['exponent']}, model {expected_exponent}")
            assert got["saturated"] == int(expected_flag), (
                f"frame {index}: flag {got['saturated']}, model {int(expected_flag)}")
            assert mismatches == 0, f"frame {index}: {mismatches} points differ from the model"
        return worst


def frame_points(frames):
    for re, im, bounds in frames:
        for position, (point_re, point_im) in enumerate(zip(re.tolist(), im.tolist())):
            yield point_re, point_im, bounds if position == 0 else None


def bounded_frames(kinds, word_w, rng, inverse):
    frames = []
    for kind in kinds:
        re, im = make_frame(kind, word_w, rng, inverse)
        frames.append((re, im, frame_bounds(kind, re, im)))
    return frames


async def run_frames(bench, kinds, seed, valid_probability=1.0):
    rng = np.random.default_rng(seed)
    frames = bounded_frames(kinds, bench.word_w, rng, bench.inverse)
    # Drain with zeros up to the last output point, which leaves with input point LATENCY
    drain = [(0, 0, (0, 0) if i % POINTS == 0 else None) for i in range(LATENCY)]
    bench.dut._log.info("%s: feeding %d frames and %d zeros", bench.direction, len(frames),
                        len(drain))
    await bench.run(list(frame_points(frames)) + drain, valid_probability)
    return frames


@cocotb.test()
async def back_to_back(dut):
    """Every input kind in consecutive frames with no gap, from the first frame after reset."""
    bench = Bench(dut, 11)
    await bench.start()
    kinds = ["random", "tone", "impulse", "fullscale_dc", "fullscale_signs", "random_small",
             "tone_low_exponent", "random_low_bound", "tone"]
    frames = await run_frames(bench, kinds, 1001 + bench.inverse)
    assert bench.first_output_step == LATENCY + 1, (
        f"first output after step {bench.first_output_step}, expected {LATENCY + 1}")
    worst = bench.check(frames, kinds)
    dut._log.info("%s: fill latency %d steps, worst SNR %.1f dB", bench.direction, LATENCY, worst)


@cocotb.test()
async def idle_cycles(dut):
    """Frames offered with random idle cycles between the points, one given a part bound above 17."""
    bench = Bench(dut, 12)
    await bench.start()
    kinds = ["tone", "random_wide_bound"]
    frames = await run_frames(bench, kinds, 2001 + bench.inverse, valid_probability=0.6)
    bench.check(frames, kinds)


@cocotb.test()
async def reset_in_traffic(dut):
    """A reset in the middle of a frame; the first frame after it must be exact."""
    bench = Bench(dut, 13)
    await bench.start()
    rng = np.random.default_rng(3001 + bench.inverse)
    noise = bounded_frames(["fullscale_signs"] * 2, bench.word_w, rng, bench.inverse)
    points = list(frame_points(noise))[: POINTS + POINTS // 3]
    dut._log.info("%s: %d points before the reset", bench.direction, len(points))
    await bench.run(points)
    await bench.reset(cycles=2)

    # Offer a point in the first cycle after the reset
    kinds = ["impulse", "random", "zeros_top_exponent"]
    frames = await run_frames(bench, kinds, 3002 + bench.inverse)
    assert bench.first_output_step == LATENCY + 1, (
        f"first output after step {bench.first_output_step}, expected {LATENCY + 1}")
    bench.check(frames, kinds)
