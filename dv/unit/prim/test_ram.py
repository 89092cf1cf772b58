import random

import cocotb
from cocotb.triggers import FallingEdge

from prim_env import build_defines, build_params, start_clock

CYCLES = 5000


@cocotb.test()
async def ram_mapping(dut):
    """The mapped build must use the macros for arrays over 4,096 bits."""
    params = build_params()
    mapped = "YDM_ASAP7_MACROS" in build_defines() and params["DEPTH"] * params["WIDTH"] > 4096
    scope = "g_macro" if mapped else "g_flops"
    other = "g_flops" if mapped else "g_macro"
    assert hasattr(dut, scope), f"{scope} missing"
    assert not hasattr(dut, other), f"{other} present"


@cocotb.test()
@cocotb.parametrize(seed=[1, 2, 3])
async def ram_random(dut, seed):
    rng = random.Random(seed)
    params = build_params()
    depth = params["DEPTH"]
    width = params["WIDTH"]
    # the flop model returns the old word on a same-address read and write, the macros do not
    collision_defined = "YDM_ASAP7_MACROS" not in build_defines() or depth * width <= 4096
    memory = {}
    expected = None
    checked = 0
    collisions = 0

    dut.we_i.value = 0
    dut.re_i.value = 0
    dut.waddr_i.value = 0
    dut.raddr_i.value = 0
    dut.wdata_i.value = 0
    dut.rst_ni.value = 1
    start_clock(dut)

    for cycle in range(CYCLES):
        await FallingEdge(dut.clk_i)

        # read data is held between reads
        if expected is not None:
            assert int(dut.rdata_o.value) == expected, f"cycle {cycle}: rdata_o"
            checked += 1

        # a small address window makes collisions and rewrites common
        window = depth if (cycle // 500) % 2 else min(depth, 4)
        we = rng.random() < 0.6
        re = rng.random() < 0.5
        waddr = rng.randrange(window)
        raddr = rng.randrange(window)
        wdata = rng.getrandbits(width)
        if not collision_defined and we and re and waddr == raddr:
            re = False
        dut.we_i.value = int(we)
        dut.re_i.value = int(re)
        dut.waddr_i.value = waddr
        dut.raddr_i.value = raddr
        dut.wdata_i.value = wdata

        if re:
            expected = memory.get(raddr)
            collisions += we and waddr == raddr and raddr in memory
        if we:
            memory[waddr] = wdata

    dut.we_i.value = 0
    dut.re_i.value = 0
    assert checked > CYCLES // 2, "too few checked reads"
    if collision_defined:
        assert collisions > 20, "no same-address read and write in the flop model"
