import random
from collections import deque

import cocotb
from cocotb.triggers import FallingEdge, Timer

from prim_env import reset, start_clock

CYCLES = 6000


@cocotb.test()
@cocotb.parametrize(seed=[1, 2, 3])
async def skid_random(dut, seed):
    rng = random.Random(seed)
    model = deque()
    sent = deque()
    received = []
    source_valid = False
    source_data = 0
    streak = 0
    longest_streak = 0

    dut.valid_i.value = 0
    dut.ready_i.value = 0
    dut.data_i.value = 0
    start_clock(dut)
    await reset(dut)

    for cycle in range(CYCLES):
        await FallingEdge(dut.clk_i)

        # occupancy seen at the ports
        assert int(dut.valid_o.value) == (len(model) > 0), f"cycle {cycle}: valid_o"
        assert int(dut.ready_o.value) == (len(model) < 2), f"cycle {cycle}: ready_o"
        if model:
            assert int(dut.data_o.value) == model[0], f"cycle {cycle}: data_o"

        # the source holds its word until it is taken
        phase = (cycle // 300) % 3
        if not source_valid and rng.random() < (1.0 if phase == 0 else 0.7):
            source_valid = True
            source_data = rng.getrandbits(8)
        sink_ready = rng.random() < (1.0 if phase == 0 else 0.5)

        ready_before = int(dut.ready_o.value)
        dut.valid_i.value = int(source_valid)
        dut.data_i.value = source_data
        dut.ready_i.value = int(not sink_ready)
        await Timer(1, unit="ns")
        assert int(dut.ready_o.value) == ready_before, f"cycle {cycle}: ready_o follows ready_i"
        dut.ready_i.value = int(sink_ready)
        await Timer(1, unit="ns")
        assert int(dut.ready_o.value) == ready_before, f"cycle {cycle}: ready_o follows ready_i"

        in_fire = source_valid and len(model) < 2
        out_fire = sink_ready and len(model) > 0
        streak = streak + 1 if in_fire and out_fire else 0
        longest_streak = max(longest_streak, streak)
        if out_fire:
            received.append(model.popleft())
        if in_fire:
            model.append(source_data)
            sent.append(source_data)
            source_valid = False

    dut.valid_i.value = 0
    dut.ready_i.value = 0
    assert received == list(sent)[: len(received)], "words lost, duplicated or reordered"
    assert len(received) > CYCLES // 3, "too few transfers"
    assert longest_streak >= 250, f"full throughput not sustained ({longest_streak} cycles)"
