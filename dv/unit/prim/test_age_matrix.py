import random

import cocotb
from cocotb.triggers import FallingEdge, Timer

from prim_env import build_params, reset, start_clock

CYCLES = 4000


def unpack_matrix(value, depth):
    return [[(value >> (row * depth + col)) & 1 for col in range(depth)] for row in range(depth)]


@cocotb.test()
@cocotb.parametrize(seed=[1, 2, 3])
async def age_matrix_random(dut, seed):
    rng = random.Random(seed)
    depth = build_params()["DEPTH"]

    # allocation stamps; reset order makes the lower index older
    stamp = list(range(depth))
    next_stamp = depth

    dut.alloc_i.value = 0
    dut.alloc_idx_i.value = 0
    dut.req_i.value = 0
    start_clock(dut)
    await reset(dut)

    for cycle in range(CYCLES):
        await FallingEdge(dut.clk_i)

        alloc = rng.random() < 0.5
        alloc_idx = rng.randrange(depth)
        req = rng.getrandbits(depth) if rng.random() < 0.8 else 0
        dut.alloc_i.value = int(alloc)
        dut.alloc_idx_i.value = alloc_idx
        dut.req_i.value = req
        await Timer(1, unit="ns")

        older = unpack_matrix(int(dut.older_o.value), depth)
        for row in range(depth):
            for col in range(depth):
                expected = int(stamp[col] < stamp[row])
                assert older[row][col] == expected, f"cycle {cycle}: older[{row}][{col}]"

        requested = [entry for entry in range(depth) if (req >> entry) & 1]
        expected_oldest = 0
        if requested:
            expected_oldest = 1 << min(requested, key=lambda entry: stamp[entry])
        assert int(dut.oldest_o.value) == expected_oldest, f"cycle {cycle}: oldest_o"

        if alloc:
            stamp[alloc_idx] = next_stamp
            next_stamp += 1

    dut.alloc_i.value = 0
    dut.req_i.value = 0
