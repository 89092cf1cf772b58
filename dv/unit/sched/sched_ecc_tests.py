"""Scheduler cases with inline ECC on. The harness plays the read queue's check-ready bits and
the ECC cache, as the queue's broadcasts set them at the end of a check RD's slot cycle."""

import cocotb

from sched_env import CHECK_COLUMN, Harness
from sched_tests import Refresh, drain, release_held


def add_group_traffic(h, rd_rate, wr_rate):
    """Reads of 48 ECC groups, so that lines are replaced, and some writes."""
    rng = h.rng
    if rng.random() < rd_rate:
        bank, row, colhi = rng.randrange(8), rng.randrange(2), rng.randrange(3)
        entry = h.add("rd", bank, row, (colhi << 3) | rng.randrange(8))
        if entry is not None:
            entry.need = rng.randrange(1, 256)
    if rng.random() < wr_rate:
        h.add("wr", rng.randrange(16), rng.randrange(4), rng.randrange(CHECK_COLUMN))


@cocotb.test()
async def ecc_check_reads(dut):
    """A picked read without check-ready issues a check RD to column 56 + (c >> 3) of its row
    and stays queued, and every read of the group then issues its data RD with the group's
    line, its needed words and the hit flag. Every command is checked against the timing set,
    and a group that holds a line never takes a check RD."""
    h = Harness(dut, seed=23)
    h.ecc = True
    await h.start(watchdog_cycles=16000)
    refresh = Refresh(h, interval=1872 // 16, urgent_after=200)
    h.on_cycle.append(release_held)
    h.on_cycle.append(lambda hh: add_group_traffic(hh, 0.3, 0.12))
    await h.run(6000)
    h.on_cycle = [hook for hook in h.on_cycle if hook in (refresh.cycle, release_held)]
    await drain(h, 4000)
    h.assert_clean()

    counts = h.checker.count
    assert counts.get("RD", 0) == h.added["rd"] + h.check_rds, \
        f"{counts} against {h.added} added and {h.check_rds} check RDs"
    assert counts.get("WR", 0) == h.added["wr"]
    assert h.check_rds > 60 and h.data_after_check > 10, (h.check_rds, h.data_after_check)
    dut._log.info("commands %s, check RDs %d, data RDs right after their group's check RD %d",
                  counts, h.check_rds, h.data_after_check)
