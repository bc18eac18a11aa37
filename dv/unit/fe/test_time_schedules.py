"""Epoch and PPS schedules of the time base when a command lands next to a slot start."""

import cocotb
from cocotb.triggers import FallingEdge

from time_bench import reset_time_base
SLOT_CYCLES = 13
COUNT_W = 64
EV_EPOCH = 0x40
SAMPLES_W = 8 * 3


def slot_word(sample):
    """fe_slot_t: present, gap, then the three bands' samples."""
    return (1 << (SAMPLES_W + 1)) | sample


def epoch_word(period, first):
    """epoch_cfg_t: valid, period, first."""
    return (1 << (2 * COUNT_W)) | (period << COUNT_W) | first


def pps_word(first, phase, period, width):
    """pps_cfg_t: valid, first, phase, period, width."""
    return (1 << (COUNT_W + 52)) | (first << 52) | (phase << 48) | (period << 16) | width


class ScheduleBench:
    """Drives a slot every 13 cycles and one configuration pulse on a chosen cycle.

    Cycle c is the c-th rising edge after reset. Sample n starts its slot on cycle 13 n, which is
    the cycle of slot phase 0, so the time base counts n + 1 from there to the next slot start.
    """

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.actions = {}
        self.marks = []
        self.events = []
        self.pps = []

    async def start(self):
        await reset_time_base(self.dut)
        cocotb.start_soon(self.run())

    def at(self, cycle, port):
        """Pulse a configuration valid port on the given cycle."""
        assert cycle > self.cycle, f"cycle {cycle} already passed"
        self.actions.setdefault(cycle, []).append(port)

    async def run(self):
        """Drive the inputs of the next rising edge and sample the outputs of the last one."""
        dut = self.dut
        pulsed = []
        while True:
            phase = self.cycle % SLOT_CYCLES
            if self.cycle > 0:
                if int(dut.token_valid_o.value):
                    token = int(dut.token_o.value)
                    if (token >> (COUNT_W + SAMPLES_W)) & 1:
                        self.marks.append(token & ((1 << COUNT_W) - 1))
                if int(dut.ev_valid_o.value):
                    event = int(dut.ev_o.value)
                    if event >> (96 + 7) == EV_EPOCH:
                        self.events.append(((event >> 64) & 0xFFFF_FFFF,
                                            event & ((1 << COUNT_W) - 1)))
                self.pps.append(int(dut.pps_o.value))
            for port in pulsed:
                getattr(dut, port).value = 0
            pulsed = []
            dut.slot_phase_i.value = phase
            dut.slot_start_i.value = int(phase == 0)
            if phase == 0:
                dut.slot_i.value = slot_word(self.cycle // SLOT_CYCLES)
            for port in self.actions.pop(self.cycle, []):
                getattr(dut, port).value = 1
                pulsed.append(port)
            await FallingEdge(dut.core_clk_i)
            self.cycle += 1

    async def until(self, cycle):
        while self.cycle < cycle:
            await FallingEdge(self.dut.core_clk_i)


async def drive_config(bench, unit, cycle, word):
    """Hold the configuration word from the cycle before its pulse."""
    dut = bench.dut
    await bench.until(cycle - 1)
    getattr(dut, f"{unit}_cfg_i").value = word
    bench.at(cycle, f"{unit}_cfg_valid_i")


def slot_cycle(sample, phase):
    return SLOT_CYCLES * sample + phase


@cocotb.test()
async def test_epoch_first_is_next_sample(dut):
    """An EPOCH whose first sample E is the next one must give epochs on E + kN.

    The command reaches the time base on the last cycle of a slot (phase 12) or on the slot start
    itself (phase 0). On phase 12 the next sample is E, so E is an epoch. On phase 0 the sample
    under way may or may not count as E, but every later E + kN must be an epoch."""
    period = 5
    failures = []
    for phase, first_counts in [(12, True), (0, False)]:
        bench = ScheduleBench(dut)
        await bench.start()
        await bench.until(slot_cycle(10, 0))
        first = 21
        await drive_config(bench, "epoch", slot_cycle(first - 1, 12) if phase == 12
                           else slot_cycle(first, 0), epoch_word(period, first))
        await bench.until(slot_cycle(first + 4 * period + 2, 0))
        expected = [first + k * period for k in range(0 if first_counts else 1, 5)]
        marked = [m for m in bench.marks if m >= first + (0 if first_counts else 1)]
        dut._log.info("configuration on phase %d, E %d, N %d: epochs on %s", phase, first,
                      period, marked)
        if marked != expected:
            failures.append(f"phase {phase}: epochs on {marked}, expected {expected}")
    assert not failures, "; ".join(failures)


@cocotb.test()
async def test_epoch_replaced_next_to_old_epoch(dut):
    """A new EPOCH landing next to an epoch of the old schedule must leave every epoch mark with
    one EPOCH event and start the new schedule's marks at its own E, numbered from 0."""
    old_period = 4
    old_first = 12
    new_period = 7
    failures = []
    for phase, old_sample in [(12, 19), (0, 20)]:
        bench = ScheduleBench(dut)
        await bench.start()
        await drive_config(bench, "epoch", slot_cycle(5, 6), epoch_word(old_period, old_first))
        new_first = 40
        cycle = slot_cycle(old_sample, 12) if phase == 12 else slot_cycle(old_sample, 0)
        await drive_config(bench, "epoch", cycle, epoch_word(new_period, new_first))
        await bench.until(slot_cycle(new_first + 3 * new_period + 2, 0))
        dut._log.info("configuration on phase %d of an old epoch: marks %s, events %s", phase,
                      bench.marks, bench.events)
        if [count for _, count in bench.events] != bench.marks:
            failures.append(f"phase {phase}: epoch marks {bench.marks} and events {bench.events} "
                            "differ")
        new_marks = [(number, count) for number, count in bench.events if count > old_sample]
        expected = [(k, new_first + k * new_period) for k in range(4)]
        if new_marks != expected:
            failures.append(f"phase {phase}: new schedule gave {new_marks}, expected {expected}")
    assert not failures, "; ".join(failures)


@cocotb.test()
async def test_pps_width_every_phase(dut):
    """Every PPS pulse must stay high for width samples (13 x width core cycles) and rise every
    period samples, phi + 1 core cycles after its slot starts, for every phase phi."""
    period = 4
    failures = []
    for width in (1, 2):
        for phi in range(SLOT_CYCLES):
            bench = ScheduleBench(dut)
            await bench.start()
            first = 10
            await drive_config(bench, "pps", slot_cycle(5, 6), pps_word(first, phi, period, width))
            await bench.until(slot_cycle(first + 3 * period + 1, 0))
            levels = bench.pps
            rises = [c for c in range(1, len(levels)) if levels[c] and not levels[c - 1]]
            falls = [c for c in range(1, len(levels)) if not levels[c] and levels[c - 1]]
            highs = [f - r for r, f in zip(rises, falls)]
            # Sample c of the list is the level after rising edge c
            offsets = [r - slot_cycle(first + k * period, 0) for k, r in enumerate(rises)]
            dut._log.info("phase %2d width %d: rises %s, falls %s", phi, width, rises, falls)
            if len(rises) != 4 or len(falls) != 3 or highs != [SLOT_CYCLES * width] * 3 \
                    or offsets != [phi] * 4:
                failures.append((phi, width, offsets, highs))
    assert not failures, f"PPS pulses wrong (phase, width, rise offsets, high cycles): {failures}"


@cocotb.test()
async def test_pps_first_is_next_sample(dut):
    """A PPS command whose first sample P is the next one and that reaches the time base on the
    last cycle of a slot must rise on P and then every period."""
    period = 4
    bench = ScheduleBench(dut)
    await bench.start()
    first = 20
    await drive_config(bench, "pps", slot_cycle(first - 1, 12), pps_word(first, 3, period, 1))
    await bench.until(slot_cycle(first + 3 * period + 1, 0))
    levels = bench.pps
    rises = [c for c in range(1, len(levels)) if levels[c] and not levels[c - 1]]
    expected = [slot_cycle(first + k * period, 3) for k in range(4)]
    dut._log.info("PPS rises on cycles %s, expected %s", rises, expected)
    assert rises == expected, f"PPS rises on cycles {rises}, expected {expected}"


@cocotb.test()
async def test_settings_on_first_slot_start(dut):
    """A setting that reaches the time base on the slot start of its own first sample decides
    that sample: EPOCH marks it as epoch 0 with its event, and PPS rises on it at every phase."""
    failures = []
    bench = ScheduleBench(dut)
    await bench.start()
    first = 21
    period = 5
    await drive_config(bench, "epoch", slot_cycle(first, 0), epoch_word(period, first))
    await bench.until(slot_cycle(first + 2 * period + 2, 0))
    expected = [(k, first + k * period) for k in range(3)]
    dut._log.info("EPOCH on the slot start of E %d: events %s", first, bench.events)
    if bench.events != expected or bench.marks != [count for _, count in expected]:
        failures.append(f"EPOCH: events {bench.events}, marks {bench.marks}, expected {expected}")

    for phi in (0, 5, 12):
        bench = ScheduleBench(dut)
        await bench.start()
        await drive_config(bench, "pps", slot_cycle(first, 0), pps_word(first, phi, 4, 1))
        await bench.until(slot_cycle(first + 2 * 4 + 1, 0))
        levels = bench.pps
        rises = [c for c in range(1, len(levels)) if levels[c] and not levels[c - 1]]
        expected_rises = [slot_cycle(first + k * 4, phi) for k in range(3)]
        dut._log.info("PPS on the slot start of P %d, phase %d: rises on %s", first, phi, rises)
        if rises != expected_rises:
            failures.append(f"PPS phase {phi}: rises on {rises}, expected {expected_rises}")
    assert not failures, "; ".join(failures)


@cocotb.test()
async def test_pps_command_cuts_pulse(dut):
    """A PPS command ends a pulse in progress in the cycle after it reaches the time base, and an
    edge of the old schedule that is armed but has not risen yet never rises."""
    phi = 9
    failures = []
    for name, cycle in [("high", slot_cycle(11, 4)), ("armed", slot_cycle(10, 4))]:
        bench = ScheduleBench(dut)
        await bench.start()
        await drive_config(bench, "pps", slot_cycle(5, 6), pps_word(10, phi, 8, 4))
        await drive_config(bench, "pps", cycle, pps_word(30, 2, 8, 1))
        await bench.until(slot_cycle(31, 0))
        levels = bench.pps
        rises = [c for c in range(1, len(levels)) if levels[c] and not levels[c - 1]]
        falls = [c for c in range(1, len(levels)) if not levels[c] and levels[c - 1]]
        dut._log.info("PPS command while the pulse is %s: rises %s, falls %s", name, rises, falls)
        if name == "high":
            expected_rises = [slot_cycle(10, phi), slot_cycle(30, 2)]
            expected_falls = [cycle]
        else:
            expected_rises = [slot_cycle(30, 2)]
            expected_falls = []
        if rises != expected_rises or falls != expected_falls:
            failures.append(f"{name}: rises {rises}, falls {falls}, expected {expected_rises} and "
                            f"{expected_falls}")
    assert not failures, "; ".join(failures)
