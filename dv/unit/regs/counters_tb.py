"""Test of the per-channel counters against the counters model."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

import pkg_layout as layout
from regs_model import COUNT_MAX, CountersModel

CMD_NOP, CMD_ACT, CMD_RD, CMD_WR, CMD_PRE = 0, 1, 2, 3, 4
CMD_REFPB, CMD_REFAB, CMD_MRW = 6, 7, 8
RDQ_DEPTH, WRQ_DEPTH = 64, 48


def random_slots(rng):
    """Two slot commands with at most one CAS, on a few banks so that rows are reused."""
    slots = []
    cas_taken = False
    for _ in range(2):
        cmd = rng.choice([CMD_NOP] * 4 + [CMD_ACT] * 2 + [CMD_RD] * 3 + [CMD_WR] * 2 +
                         [CMD_PRE, CMD_REFPB, CMD_REFAB, CMD_MRW])
        valid = int(cmd != CMD_NOP and rng.random() < 0.9)
        if cmd in (CMD_RD, CMD_WR):
            if cas_taken:
                valid = 0
            cas_taken = cas_taken or bool(valid)
        slots.append({"valid": valid, "cmd": cmd, "bg": rng.randrange(2), "ba": rng.randrange(4),
                      "row": rng.getrandbits(18), "col": rng.getrandbits(6),
                      "mr_addr": rng.getrandbits(8), "mr_data": rng.getrandbits(8)})
    return slots


def slot_value(slots):
    width = layout.SLOT_CMD.width
    value = 0
    for i, slot in enumerate(slots):
        fields = {f"cmd.{k}": v for k, v in slot.items()}
        value |= layout.pack(layout.SLOT_CMD, fields) << (i * width)
    return value


@cocotb.test(timeout_time=1000, timeout_unit="us")
async def counters_random(dut):
    """Random commands, occupancies, debt, updates, snapshots, clears and saturation."""
    rng = random.Random(21)
    model = CountersModel()
    cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start())
    dut.rst_ni.value = 0
    for name in ("snapshot_i", "clear_i", "slot_i", "tset_i", "rd_count_i", "wr_count_i",
                 "refresh_debt_i", "upd_ack_i"):
        getattr(dut, name).value = 0
    await ClockCycles(dut.clk_i, 3)
    dut.rst_ni.value = 1

    ratio = 0
    upd = 0
    snapshot_prev = 0
    stats = dict.fromkeys(["snapshots", "clears", "saturated", "deposits"], 0)
    # the first cycle out of reset is cycle 0
    for n in range(20000):
        if n:
            await RisingEdge(dut.clk_i)

        # near the end of the range, so that counters saturate
        if n % 2500 == 1200 and not snapshot_prev:
            base = {name: COUNT_MAX - rng.randrange(200) for name in model.NAMES[:12]}
            base.update({name: rng.randrange(40) for name in model.NAMES[12:]})
            base["refresh_debt_peak"] = rng.randrange(100)
            dut.live_q.value = layout.pack(layout.CHAN_COUNTERS, base)
            model.deposit(base)
            stats["deposits"] += 1

        if rng.random() < 0.002:
            ratio = rng.randrange(3)
        if rng.random() < 0.03:
            upd ^= 1
        slots = random_slots(rng)
        rd_count = rng.randrange(RDQ_DEPTH + 1)
        wr_count = rng.randrange(WRQ_DEPTH + 1)
        debt = rng.randrange(256) if rng.random() < 0.01 else rng.randrange(64)
        snapshot = int(rng.random() < 0.05)
        clear = int(rng.random() < 0.004)
        dut.slot_i.value = slot_value(slots)
        dut.tset_i.value = ratio
        dut.rd_count_i.value = rd_count
        dut.wr_count_i.value = wr_count
        dut.refresh_debt_i.value = debt
        dut.upd_ack_i.value = upd
        dut.snapshot_i.value = snapshot
        dut.clear_i.value = clear
        snapshot_prev = snapshot
        stats["snapshots"] += snapshot
        stats["clears"] += clear

        await FallingEdge(dut.clk_i)
        expected = model.step(slots, ratio, rd_count, wr_count, debt, upd, snapshot, clear)
        actual = layout.unpack(layout.CHAN_COUNTERS, int(dut.counters_o.value))
        for name in model.NAMES:
            assert actual[name] == expected[name], (
                f"cycle {n}: {name} is {actual[name]}, expected {expected[name]}")
        stats["saturated"] += any(actual[name] == COUNT_MAX for name in model.NAMES[:12])

    dut._log.info(f"stats {stats}, hits {model.hit_seen}, turnarounds {model.turnaround_seen}")
    assert stats["snapshots"] > 500 and stats["clears"] > 20 and stats["deposits"] >= 6
    assert stats["saturated"] > 50
    assert model.hit_seen > 1000 and model.turnaround_seen > 1000
