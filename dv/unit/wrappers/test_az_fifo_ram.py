"""Unit test of the register-file FIFO against a Python queue."""

import cocotb

from bench import StreamBench

# Cycles from a push to the word at the output of an empty FIFO
LATENCY = 3


class FifoRamBench(StreamBench):
    def check_flags(self, in_ready, out_valid):
        level = int(self.dut.level_o.value)
        assert level == len(self.words), f"level {level}, queue holds {len(self.words)}"
        assert in_ready == (level < self.depth), f"ready {in_ready} at level {level}"
        assert not out_valid or level > 0, "valid while empty"
        if self.words and self.cycle - self.ages[0] >= LATENCY:
            assert out_valid, f"head word waited {self.cycle - self.ages[0]} cycles"
        return level


@cocotb.test()
async def random_traffic_with_resets(dut):
    """Random valid and ready with resets in mid-traffic, then a full-rate stream."""
    bench = FifoRamBench(dut, seed=404, depth=int(dut.DEPTH.value), latency=LATENCY)
    await bench.start()
    dut._log.info("depth %d, width %d", bench.depth, len(dut.in_data_i))
    await bench.traffic_with_resets()

    # One word per cycle must pass once the pipeline is full
    passed = await bench.stream(200)
    dut._log.info("%d words in 200 cycles at full rate", passed)
    assert passed >= 200 - 2 * LATENCY, f"only {passed} words in 200 cycles"

    await bench.finish("FIFO")
