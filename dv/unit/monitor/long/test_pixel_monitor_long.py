"""Long pixel monitor tests, on a run line of their own."""
import cocotb

from monitor_model import HOT_MASKED
from test_pixel_monitor import finish, new_bench, stuck_pixel


@cocotb.test()
async def stuck_pixel_at_interval_20(dut):
    bench = await new_bench(dut)
    await stuck_pixel(bench, 20)
    assert bench.totals[HOT_MASKED] == 1
    finish(dut, bench)
