"""Unit test of the skid buffer against a Python queue."""

import cocotb

from bench import StreamBench


class SkidBench(StreamBench):
    def check_flags(self, in_ready, out_valid):
        level = len(self.words)
        assert out_valid == (level > 0), f"valid {out_valid} with {level} words held"
        assert in_ready == (level < self.depth), f"ready {in_ready} with {level} words held"
        return level


@cocotb.test()
async def random_traffic_with_resets(dut):
    """Random valid and ready with resets in mid-traffic."""
    bench = SkidBench(dut, seed=404, depth=2, has_level=False)
    await bench.start()
    dut._log.info("width %d", len(dut.in_data_i))
    await bench.traffic_with_resets()
    await bench.finish("skid register")
