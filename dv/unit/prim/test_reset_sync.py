import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge, Timer

from prim_env import CLOCK_PERIOD_NS

RESETS = 200


async def off_edge_delay(dut, rng):
    """Wait for a rising edge, then to a random point clear of both clock edges."""
    await RisingEdge(dut.clk_i)
    half_ps = CLOCK_PERIOD_NS * 500
    offset_ps = rng.randrange(500, half_ps - 500) + rng.choice([0, half_ps])
    await Timer(offset_ps, unit="ps")


@cocotb.test()
@cocotb.parametrize(seed=[1, 2, 3])
async def reset_sync_random(dut, seed):
    rng = random.Random(seed)
    dut.rst_ni.value = 1
    Clock(dut.clk_i, CLOCK_PERIOD_NS, unit="ns").start()

    for attempt in range(RESETS):
        # the output follows an asserted input without a clock edge
        await ClockCycles(dut.clk_i, rng.randrange(0, 4))
        await off_edge_delay(dut, rng)
        dut.rst_ni.value = 0
        await Timer(100, unit="ps")
        assert int(dut.rst_no.value) == 0, f"reset {attempt}: not asserted asynchronously"

        await ClockCycles(dut.clk_i, rng.randrange(0, 4))
        await off_edge_delay(dut, rng)
        assert int(dut.rst_no.value) == 0, f"reset {attempt}: released during reset"
        dut.rst_ni.value = 1

        # release on the second rising edge after rst_ni rises
        await RisingEdge(dut.clk_i)
        await Timer(100, unit="ps")
        assert int(dut.rst_no.value) == 0, f"reset {attempt}: released after one edge"
        await RisingEdge(dut.clk_i)
        await Timer(100, unit="ps")
        assert int(dut.rst_no.value) == 1, f"reset {attempt}: not released after two edges"
