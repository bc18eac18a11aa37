"""AGC statistics of the front end: window magnitude sums and saturation counts against the specification."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer

CORE_PERIOD_PS = 1880
FE_PERIOD_PS = 13 * CORE_PERIOD_PS
AGC_LOG2 = 8
WINDOW = 1 << AGC_LOG2
WINDOWS = 5
BANDS = 3
WORD_W = 8 * BANDS


def signed4(value):
    return value - 16 if value & 8 else value


def components(word):
    """I and Q of every band from a sample word: band b at bits 8b, I low, Q high."""
    return [[signed4((word >> (8 * band + 4 * part)) & 0xF) for part in range(2)]
            for band in range(BANDS)]


def window_stats(words):
    """Sum of |I| + |Q| and count of components at -8 or 7, per band."""
    magnitude = [0] * BANDS
    saturated = [0] * BANDS
    for word in words:
        for band, values in enumerate(components(word)):
            magnitude[band] += sum(abs(v) for v in values)
            saturated[band] += sum(1 for v in values if v in (-8, 7))
    return magnitude, saturated


def random_word(rng):
    """Samples that reach both rails often, so saturation counts stay far from zero."""
    choices = [-8, 7, -8, 7] + list(range(-8, 8))
    word = 0
    for shift in range(0, WORD_W, 4):
        word |= (rng.choice(choices) & 0xF) << shift
    return word


@cocotb.test()
async def test_agc_windows(dut):
    """Each complete window of 2^AGC_LOG2 valid samples gives its sums, invalid samples excluded."""
    rng = random.Random(77)
    assert len(dut.fe_sample_i) == WORD_W, f"the front end has {len(dut.fe_sample_i) // 8} bands"
    dut.fe_clk_i.value = Immediate(0)
    dut.core_clk_i.value = Immediate(0)
    dut.fe_rst_ni.value = Immediate(1)
    dut.core_rst_ni.value = Immediate(1)
    dut.fe_valid_i.value = 0
    dut.fe_sample_i.value = 0
    dut.dc_enable_i.value = 0
    dut.agc_log2_i.value = AGC_LOG2
    dut.sample_count_i.value = 0
    dut.ev_ready_i.value = 1
    dut.capture_valid_i.value = 0
    dut.capture_i.value = 0

    # Give every reset a falling edge before the first clock, whatever the start state. The
    # clocks and resets above are written before the first evaluation, so that no copy of a port
    # sees an edge at time zero.
    await Timer(1, unit="ns")
    dut.fe_rst_ni.value = 0
    dut.core_rst_ni.value = 0
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.core_clk_i, CORE_PERIOD_PS, unit="ps").start())
    cocotb.start_soon(Clock(dut.fe_clk_i, FE_PERIOD_PS, unit="ps").start())
    await ClockCycles(dut.fe_clk_i, 4)
    dut.fe_rst_ni.value = 1
    await ClockCycles(dut.core_clk_i, 3)
    seen = []
    reset_values = []

    # Read every band's statistics and DC estimate in each cycle from the end of reset until the
    # first window is one sample short of complete
    async def watch_reset_values():
        while len(seen) < WINDOW - 1:
            await RisingEdge(dut.core_clk_i)
            if int(dut.core_rst_ni.value):
                reset_values.append((int(dut.agc_mag_o.value), int(dut.agc_sat_o.value),
                                     int(dut.dc_o.value)))

    reset_watch = cocotb.start_soon(watch_reset_values())
    dut.core_rst_ni.value = 1

    # Send invalid entries until the sequencer runs, then a stream with some invalid entries
    await ClockCycles(dut.fe_clk_i, 20)
    valid_words = []
    total = WINDOWS * WINDOW + WINDOW // 2
    checked = []

    async def watch_slots():
        while True:
            await RisingEdge(dut.core_clk_i)
            if int(dut.slot_start_o.value):
                slot = int(dut.slot_o.value)
                if (slot >> (WORD_W + 1)) & 1 and not (slot >> WORD_W) & 1:
                    seen.append(slot & ((1 << WORD_W) - 1))
                    if len(seen) % WINDOW == WINDOW // 2 and len(seen) > WINDOW:
                        window = len(seen) // WINDOW - 1
                        mags = int(dut.agc_mag_o.value)
                        sats = int(dut.agc_sat_o.value)
                        checked.append((window,
                                        [(mags >> (32 * b)) & 0xFFFFFFFF for b in range(BANDS)],
                                        [(sats >> (32 * b)) & 0xFFFFFFFF for b in range(BANDS)]))

    cocotb.start_soon(watch_slots())
    while len(valid_words) < total:
        await FallingEdge(dut.fe_clk_i)
        if rng.randrange(8) == 0:
            dut.fe_valid_i.value = 0
            dut.fe_sample_i.value = rng.randrange(1 << WORD_W)
        else:
            word = random_word(rng)
            valid_words.append(word)
            dut.fe_valid_i.value = 1
            dut.fe_sample_i.value = word
    await FallingEdge(dut.fe_clk_i)
    dut.fe_valid_i.value = 0
    await ClockCycles(dut.fe_clk_i, 20)

    # Expect FE_AGC_MAG, FE_AGC_SAT and FE_DC of every band at their reset value of 0 until the
    # first window ends, the DC estimates because DC removal is off
    assert reset_watch.done(), "the first window did not fill"
    assert len(reset_values) > WINDOW * 13, f"read the reset values in only {len(reset_values)} cycles"
    dut._log.info("reset values read in %d cycles before the first window ended", len(reset_values))
    for cycle, (mags, sats, dc) in enumerate(reset_values):
        for band in range(BANDS):
            magnitude = (mags >> (32 * band)) & 0xFFFFFFFF
            saturated = (sats >> (32 * band)) & 0xFFFFFFFF
            estimate = (dc >> (16 * band)) & 0xFFFF
            assert (magnitude, saturated, estimate) == (0, 0, 0), \
                f"cycle {cycle} after reset: band {band} magnitude {magnitude}, saturated " \
                f"{saturated}, DC {estimate:#06x}, expected 0 before the first window ends"

    # With DC removal off every valid sample reaches its slot unchanged
    assert seen == valid_words, "the slots do not carry the valid samples in order"
    assert len(checked) == WINDOWS, f"checked {len(checked)} windows"
    for window, magnitude, saturated in checked:
        expected = window_stats(valid_words[window * WINDOW:(window + 1) * WINDOW])
        dut._log.info("window %d: magnitude %s, saturated %s", window, magnitude, saturated)
        assert magnitude == expected[0], f"window {window} magnitude {magnitude}, expected {expected[0]}"
        assert saturated == expected[1], f"window {window} saturated {saturated}, expected {expected[1]}"
