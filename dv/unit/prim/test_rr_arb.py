import random

import cocotb
from cocotb.triggers import FallingEdge, Timer

from prim_env import build_params, reset, start_clock

CYCLES = 4000


def model_grant(req, pointer, count):
    for offset in range(count):
        requester = (pointer + offset) % count
        if (req >> requester) & 1:
            return requester
    return None


@cocotb.test()
@cocotb.parametrize(seed=[1, 2, 3])
async def rr_arb_random(dut, seed):
    rng = random.Random(seed)
    count = build_params()["N"]
    pointer = 0
    grants = [0] * count

    dut.req_i.value = 0
    dut.advance_i.value = 0
    start_clock(dut)
    await reset(dut)

    for cycle in range(CYCLES):
        await FallingEdge(dut.clk_i)

        # dense and sparse requests
        density = 0.9 if (cycle // 250) % 2 else 0.3
        req = sum(1 << bit for bit in range(count) if rng.random() < density)
        advance = rng.random() < 0.7
        dut.req_i.value = req
        dut.advance_i.value = int(advance)
        await Timer(1, unit="ns")

        winner = model_grant(req, pointer, count)
        expected_gnt = 0 if winner is None else 1 << winner
        assert int(dut.gnt_o.value) == expected_gnt, f"cycle {cycle}: gnt_o"
        if winner is not None:
            assert int(dut.gnt_idx_o.value) == winner, f"cycle {cycle}: gnt_idx_o"
            if advance:
                grants[winner] += 1
                pointer = (winner + 1) % count

    dut.req_i.value = 0
    dut.advance_i.value = 0
    assert min(grants) > 0, "a requester was never granted"
