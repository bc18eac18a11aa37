"""Unit test of the synchronous FIFO against a Python queue."""

import cocotb

from bench import StreamBench


class FifoBench(StreamBench):
    def check_flags(self, in_ready, out_valid):
        level = int(self.dut.level_o.value)
        assert level == len(self.words), f"level {level}, queue holds {len(self.words)}"
        assert out_valid == (level > 0), f"valid {out_valid} at level {level}"
        assert in_ready == (level < self.depth), f"ready {in_ready} at level {level}"
        return level


@cocotb.test()
async def random_traffic_with_resets(dut):
    """Random valid and ready with resets in mid-traffic."""
    bench = FifoBench(dut, seed=303, depth=int(dut.DEPTH.value))
    await bench.start()
    dut._log.info("depth %d, width %d", bench.depth, len(dut.in_data_i))
    await bench.traffic_with_resets()
    await bench.finish("FIFO")
