# Top-level test of CODE_REFILL_MAX against the testbench's own refill timing

import cocotb
import numpy as np
import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge

from env import regs
from azmodel import codes, commands
from test_top_codes import CODE_BASE, DONE, PRIME, TABLE_SLOTS, CodesTest, rate

# Refill deadline of a window half at 10.23 Mcps, as the formal verification document states it
REFILL_DEADLINE_CYCLES = 1456
CHANNELS = 104
NUM_SLICES = 8
MEASURE_SAMPLES = 500
LOAD_SLOT = 16
LOAD_CHIPS = 65_536
READ_BUSY = 0.95

# A refill enters the register four cycles after its response, and the cycle in which a read
# samples the register is known to within a few cycles of its address handshake
ENTRY_DELAY = 4
READ_MARGIN = 3


class RefillMonitor:
    """Times every refill at the slices' ports, from the first cycle a request is presented to
    the cycle its response arrives."""

    def __init__(self, dut):
        self.dut = dut
        corr = dut.u_dut.u_corr
        self.slices = [corr.gen_slice[s].u_slice for s in range(NUM_SLICES)]
        self.cycle = 0
        self.presented = [None] * NUM_SLICES
        self.outstanding = [{} for _ in range(NUM_SLICES)]
        self.refills = []
        self.reads = []
        self.errors = []

    @staticmethod
    def key(word, width):
        """Channel, generation and half from the top 12 bits of a request or response."""
        return word >> (width - 12)

    async def run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.core_clk)
            self.cycle += 1
            cycle = self.cycle
            for index, unit in enumerate(self.slices):
                if unit.refill_req_valid_o.value == 1:
                    request = unit.refill_req_o.value
                    key = self.key(int(request), len(request))
                    if self.presented[index] is None:
                        self.presented[index] = (key, cycle)
                    elif self.presented[index][0] != key:
                        self.errors.append(f"slice {index} changed its request while waiting")
                    if unit.refill_req_ready_i.value == 1:
                        self.outstanding[index][key] = self.presented[index][1]
                        self.presented[index] = None
                if unit.refill_rsp_valid_i.value == 1:
                    response = unit.refill_rsp_i.value
                    key = self.key(int(response), len(response))
                    issued = self.outstanding[index].pop(key, None)
                    if issued is None:
                        self.errors.append(f"slice {index} got a response {key:#x} it never asked")
                    else:
                        self.refills.append((cycle, cycle - issued))
            if dut.s_axil_arvalid.value == 1 and dut.s_axil_arready.value == 1 \
                    and int(dut.s_axil_araddr.value) == regs.CODE_REFILL_MAX:
                self.reads.append(cycle)

    def between(self, low, high):
        """Latencies of the refills that enter the register after cycle low, up to cycle high."""
        return [latency for cycle, latency in self.refills if low < cycle + ENTRY_DELAY <= high]


@pyuvm.test(timeout_time=1_500, timeout_unit="us")
class RefillMaxUnderLoad(CodesTest):
    """CODE_REFILL_MAX equals the longest refill that the testbench times at the slices' ports
    over the same interval, with 104 channels on Weil codes at 10.23 Mcps starting on one chip
    and a code load running, and stays below the 1,456-cycle deadline. It does again over an
    interval in which every channel stops, whose refills in flight are answered with zero
    chips, and reads 0 after that."""

    async def read_max(self, name):
        value = await self.axil.read(regs.CODE_REFILL_MAX)
        self.progress("CODE_REFILL_MAX %s: %d cycles", name, value)
        assert value >> 16 == 0, f"CODE_REFILL_MAX 0x{value:08x} {name}: bits above 15 set"
        return value

    async def body(self):
        await self.bring_up()
        config = await self.axil.read(regs.CONFIG)
        assert config >> 2 & 1, f"CONFIG 0x{config:08x}: the Weil load needs az_weil"
        await self.build_table(TABLE_SLOTS[0])

        # Every channel on its own Weil code, all from chip 2 of one sample. Push every code and
        # then every start, so that few arguments change between pushes.
        band1 = 1 if self.num_bands > 1 else 0
        start = await self.sample_count() + 2000
        for channel in range(CHANNELS):
            code = codes.weil(PRIME, 1 + 97 * channel, 9213 - channel, table_slot=TABLE_SLOTS[0])
            self.numbers.append(await self.push_numbered(commands.chan_code(channel, code)))
        for channel in range(CHANNELS):
            self.numbers.append(await self.push_numbered(commands.chan_start(
                channel, channel % 2 * band1, rate(0.0001 * (channel % 9)), rate(0.25), 0, 2,
                start, spacing=channel % 16)))
        await self.expect_taken()
        ready = await self.sample_count()
        assert ready + 100 < start, f"dispatcher busy until sample {ready}, start at {start}"

        # Time the refills from before the start, with a slow code load behind the starts
        monitor = RefillMonitor(self.dut)
        await self.wait_count(start - 60)
        cocotb.start_soon(monitor.run())
        chips = np.random.default_rng(self.seed).integers(0, 2, LOAD_CHIPS).astype(np.uint8)
        self.mem.write(CODE_BASE, codes.pack_chips(chips))
        self.read_backpressure(READ_BUSY)
        load = await self.push_numbered(commands.code_load(LOAD_SLOT, CODE_BASE, LOAD_CHIPS))
        await self.wait_count(start + 200)
        await self.read_max("at the interval's start")
        first = await self.sample_count()
        await self.wait_count(first + MEASURE_SAMPLES)
        value = await self.read_max("over the interval")
        last = await self.sample_count()
        status = await self.axil.read(regs.CMD_STATUS)
        self.read_backpressure(0)
        assert (status >> 8) & 0xFF == commands.OP_CODE_LOAD, \
            f"CMD_STATUS 0x{status:08x}: the code load ended before the interval did"
        assert (await self.outcomes([load], timeout_cycles=2_000_000))[load] == DONE

        # The register equals the testbench's maximum over the same interval
        assert not monitor.errors, "; ".join(monitor.errors[:4])
        inner = self.check_interval(monitor, *monitor.reads[-2:], value, "over the interval")
        worst = max(latency for _, latency in monitor.refills)
        shortest = min(latency for _, latency in monitor.refills)
        self.progress("%d refills timed from sample %d to %d, %d in the interval, %d to %d "
                      "cycles over the run", len(monitor.refills), first, last, len(inner),
                      shortest, worst)
        assert len(inner) > CHANNELS, f"only {len(inner)} refills in the interval"

        # The refills of stopped runs are answered with zero chips and count as well
        for channel in range(CHANNELS):
            self.numbers.append(await self.push_numbered(commands.chan_stop(channel)))
        await self.expect_taken()
        await ClockCycles(self.dut.core_clk, 2 * REFILL_DEADLINE_CYCLES)
        stopped = await self.read_max("after the stops")
        again = await self.read_max("read again")
        reads = monitor.reads[-3:]
        self.check_interval(monitor, reads[0], reads[1], stopped, "up to the stops")
        late = monitor.between(reads[1] - READ_MARGIN, reads[2] + READ_MARGIN)
        assert again == 0 and not late, \
            f"CODE_REFILL_MAX {again} on a read after the stops, refills {late} in between"
        assert not monitor.errors and not any(monitor.outstanding), \
            f"{monitor.errors[:4]}, unanswered {[o for o in monitor.outstanding if o]}"
        worst = max(latency for _, latency in monitor.refills)
        assert worst < REFILL_DEADLINE_CYCLES, \
            f"a refill took {worst} cycles, deadline {REFILL_DEADLINE_CYCLES}"

    def check_interval(self, monitor, first_read, last_read, value, name):
        """The register read at last_read equals the longest refill since first_read, allowing
        for refills within a few cycles of either read."""
        inner = monitor.between(first_read + READ_MARGIN, last_read - READ_MARGIN)
        outer = monitor.between(first_read - READ_MARGIN, last_read + READ_MARGIN)
        self.progress("%s: %d refills, longest %d (%d with those at the reads), register %d",
                      name, len(inner), max(inner, default=0), max(outer, default=0), value)
        assert inner, f"{name}: no refill timed"
        assert max(inner) <= value <= max(outer) and (value == max(inner) or value in outer), \
            f"{name}: CODE_REFILL_MAX {value}, testbench maximum {max(inner)} (up to " \
            f"{max(outer)} with the refills at the reads)"
        return inner
