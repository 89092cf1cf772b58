import random
from collections import deque

import cocotb
from cocotb.triggers import FallingEdge

from prim_env import build_params, reset, start_clock

CYCLES = 6000


@cocotb.test()
@cocotb.parametrize(seed=[1, 2, 3])
async def fifo_random(dut, seed):
    rng = random.Random(seed)
    depth = build_params()["DEPTH"]
    model = deque()
    full_seen = 0
    full_push_pop = 0
    empty_seen = 0

    dut.flush_i.value = 0
    dut.push_i.value = 0
    dut.pop_i.value = 0
    dut.data_i.value = 0
    start_clock(dut)
    await reset(dut)

    for cycle in range(CYCLES):
        await FallingEdge(dut.clk_i)

        # outputs against the model
        assert int(dut.count_o.value) == len(model), f"cycle {cycle}: count"
        assert int(dut.empty_o.value) == (len(model) == 0), f"cycle {cycle}: empty"
        assert int(dut.full_o.value) == (len(model) == depth), f"cycle {cycle}: full"
        if model:
            assert int(dut.data_o.value) == model[0], f"cycle {cycle}: head"

        # phases that favour filling or draining
        phase = (cycle // 200) % 3
        push_rate, pop_rate = [(0.8, 0.3), (0.3, 0.8), (0.6, 0.6)][phase]
        pop = bool(model) and rng.random() < pop_rate
        push = rng.random() < push_rate and (len(model) < depth or pop)
        flush = rng.random() < 0.01
        data = rng.getrandbits(8)

        dut.push_i.value = int(push)
        dut.pop_i.value = int(pop)
        dut.flush_i.value = int(flush)
        dut.data_i.value = data

        full_seen += len(model) == depth
        empty_seen += len(model) == 0
        full_push_pop += len(model) == depth and push and pop

        if flush:
            model.clear()
            continue
        if pop:
            model.popleft()
        if push:
            model.append(data)

    dut.push_i.value = 0
    dut.pop_i.value = 0
    dut.flush_i.value = 0
    assert full_seen > 50 and empty_seen > 50, "stimulus did not reach full and empty"
    assert full_push_pop > 5, "no push and pop while full"
