"""cocotb tests of the read queue's ECC state together with the ECC cache.

The test plays the scheduler and the PHY interface's in-order FIFO. Its model holds the rule of
the specification (Inline ECC, Reads): a queued read has its check bytes exactly when its group
holds a cache line, and then it names that line. The model learns which line a check RD takes
from the cache's allocation, because the choice of line is left open, and checks every queued
read, every data RD's line and the ready bits against that rule in every cycle.
"""

import random
from collections import Counter, deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

RDQ_DEPTH = 16
LINES = 16
LINE_W = 4
ROW_W = 18
COL_W = 6
ADDR_W = ROW_W + 4 + COL_W
RL = 8


def field(value, index, width):
    return (value >> (index * width)) & ((1 << width) - 1)


def unpack_addr(value):
    """(bank, row, col) of a dram_addr_t."""
    col = value & 0x3F
    bank = (value >> COL_W) & 0xF
    row = value >> (COL_W + 4)
    return bank, row, col


def group_of(addr):
    bank, row, col = addr
    return bank, row, col >> 3


def words_of(need):
    return sum(1 << w for w in range(8) if (need >> (8 * w)) & 0xFF)


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.line_group = {}
        self.queued = Counter()
        self.adds = {}
        self.removes = {}
        self.inflight = deque()
        self.last_pick = None
        self.hold_retire = False
        self.stats = Counter()

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
        dut.ecc_en.value = 1
        dut.age_cap.value = 1000
        self.idle()
        dut.rst_ni.value = 0
        for _ in range(4):
            await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        await FallingEdge(dut.clk_i)

    def idle(self):
        dut = self.dut
        for name in ("ins_valid", "ins_bank", "ins_row", "ins_col", "ins_need", "pick_valid",
                     "pick_idx", "pick_check", "retire", "retire_check", "retire_line"):
            getattr(dut, name).value = 0

    def held(self):
        return {group: line for line, group in self.line_group.items()}

    def entries(self):
        dut = self.dut
        valid = int(dut.rd_valid.value)
        addrs = int(dut.rd_addr.value)
        checked = int(dut.rd_checked.value)
        lines = int(dut.rd_line.value)
        ready = int(dut.rd_ready.value)
        needs = int(dut.rd_need.value)
        result = []
        for index in range(RDQ_DEPTH):
            if (valid >> index) & 1:
                result.append({"index": index,
                               "addr": unpack_addr(field(addrs, index, ADDR_W)),
                               "checked": (checked >> index) & 1,
                               "line": field(lines, index, LINE_W),
                               "ready": (ready >> index) & 1,
                               "need": field(needs, index, 8)})
        return result

    async def step(self, insert=None, choose=None):
        """One cycle: check the state of this cycle, then drive it. `insert` is an
        (addr, need) or None, `choose(entries)` returns (index, check) or None."""
        dut = self.dut
        cycle = self.cycle
        self.queued.update(self.adds.pop(cycle, []))
        self.queued.subtract(self.removes.pop(cycle, []))
        self.queued += Counter()
        entries = self.entries()
        held = self.held()
        alloc_ready = int(dut.alloc_ready.value)

        # every queued read against the rule
        found = Counter((e["addr"], e["need"]) for e in entries)
        assert found == self.queued, f"cycle {cycle}: queue {dict(found)}, model " \
                                     f"{dict(self.queued)}"
        for e in entries:
            line = held.get(group_of(e["addr"]))
            expect = (1, line) if line is not None else (0, None)
            got = (e["checked"], e["line"] if e["checked"] else None)
            assert got == expect, f"cycle {cycle}: entry {e} has check bytes {got}, the " \
                                  f"cache holds its group at {expect}"
            assert e["ready"] == (e["checked"] or alloc_ready), f"cycle {cycle}: ready {e}"

        # the rd on the slots
        if int(dut.slot_rd.value):
            addr, check = self.last_pick
            group = group_of(addr)
            assert int(dut.slot_check.value) == check
            if check:
                assert int(dut.alloc_valid.value), f"cycle {cycle}: check rd not allocated"
                assert group not in held, f"cycle {cycle}: check rd of held group {group}"
                assert int(dut.slot_col.value) == 56 + (addr[2] >> 3)
                line = int(dut.alloc_line.value)
                old = self.line_group.get(line)
                if old is not None:
                    self.stats["evictions"] += 1
                    assert int(dut.evict.value) and int(dut.evict_line.value) == line
                self.line_group[line] = group
                self.stats["check_rds"] += 1
            else:
                assert not int(dut.alloc_valid.value)
                line = int(dut.slot_line.value)
                assert held.get(group) == line, f"cycle {cycle}: data rd of {addr} with " \
                                                f"line {line}, group at {held.get(group)}"
                assert int(dut.slot_col.value) == addr[2]
                self.stats["data_rds"] += 1
            self.inflight.append((cycle + RL, line, check))
        else:
            assert not int(dut.alloc_valid.value)
        groups = list(self.line_group.values())
        assert len(groups) == len(set(groups)), f"cycle {cycle}: a group in two lines"

        # head of the in-order fifo
        self.idle()
        if self.inflight and self.inflight[0][0] <= cycle and not self.hold_retire:
            _, line, check = self.inflight.popleft()
            dut.retire.value = 1
            dut.retire_line.value = line
            dut.retire_check.value = int(check)

        # pick, never while a rd is on the slots
        self.last_pick = None
        if choose is not None and not int(dut.slot_rd.value):
            choice = choose(entries)
            if choice is not None:
                index, check = choice
                entry = next(e for e in entries if e["index"] == index)
                assert entry["ready"], f"cycle {cycle}: pick of an entry that is not ready"
                assert check == (not entry["checked"])
                dut.pick_valid.value = 1
                dut.pick_idx.value = index
                dut.pick_check.value = int(check)
                self.last_pick = (entry["addr"], check)
                if not check:
                    self.removes.setdefault(cycle + 1, []).append((entry["addr"],
                                                                   entry["need"]))

        if insert is not None:
            addr, need = insert
            bank, row, col = addr
            dut.ins_valid.value = 1
            dut.ins_bank.value = bank
            dut.ins_row.value = row
            dut.ins_col.value = col
            dut.ins_need.value = need
            self.adds.setdefault(cycle + 2, []).append((addr, words_of(need)))

        await FallingEdge(dut.clk_i)
        self.cycle += 1

    async def settle(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def drain(self):
        """Issue every queued read, check RDs first where needed."""
        for _ in range(400):
            entries = self.entries()
            if not entries and not self.inflight:
                return
            await self.step(choose=self.oldest_choice)
        raise AssertionError("queue did not drain")

    def oldest_choice(self, entries):
        held = self.held()
        for e in entries:
            if e["checked"]:
                return e["index"], False
        for e in entries:
            if e["ready"] and group_of(e["addr"]) not in held:
                return e["index"], True
        return None


FULL = (1 << 64) - 1


async def fill_cache(bench, groups):
    """One read per group in turn, each with its check RD and data RD, so that the first
    group's line is the least recently used."""
    for bank, row, colhi in groups:
        await bench.step(insert=((bank, row, colhi << 3), FULL))
        await bench.settle(3)
        await bench.drain()
    await bench.settle(RL + 4)
    assert len(bench.line_group) == LINES


@cocotb.test()
async def retagged_in_window(dut):
    """A read in insertion stage 1 hits a line that a check RD of another group takes in the
    same cycle, and in the cycle before. The read enters without its check bytes and issues
    a check RD of its own, and the reads that held the line lose it."""
    for offset in (0, 1):
        bench = Bench(dut, seed=offset)
        await bench.start()
        groups = [(b, 1, 0) for b in range(LINES)]
        await fill_cache(bench, groups)
        victim_group = groups[0]
        victim_line = bench.held()[victim_group]
        newcomer = (3, 7, 5)
        # the newcomer and one read of the victim group wait in the queue
        await bench.step(insert=((newcomer[0], newcomer[1], newcomer[2] << 3), FULL))
        await bench.settle(3)
        queue = bench.entries()
        target = next(e for e in queue if group_of(e["addr"]) == newcomer)
        # The newcomer's check RD takes the least recently used line, the victim group's.
        # The read of the victim group reaches stage 1 in the cycle of that check RD, or one
        # cycle later.
        await bench.step(choose=lambda entries: (target["index"], True))
        alloc_line = int(dut.alloc_line.value)
        assert int(dut.alloc_valid.value) and alloc_line == victim_line, \
            f"check rd took line {alloc_line}, expected the least recently used {victim_line}"
        assert int(dut.evict.value)
        if offset == 1:
            await bench.step()
        await bench.step(insert=((victim_group[0], victim_group[1], 3), FULL))
        await bench.settle(3)
        late = [e for e in bench.entries() if e["addr"] == (victim_group[0], victim_group[1], 3)]
        assert late and not late[0]["checked"], f"read of a replaced line kept it: {late}"
        await bench.drain()
        dut._log.info(f"offset {offset}: {dict(bench.stats)}")
        assert bench.stats["check_rds"] == LINES + 2, dict(bench.stats)


@cocotb.test()
async def fetched_in_window(dut):
    """A second read of a group reaches the queue while the first one's check RD issues: in
    stage 1 two cycles before it, one cycle before it, in its cycle or one cycle after. It
    enters with the new line, and the group takes exactly one check RD."""
    bench = Bench(dut, seed=5)
    await bench.start()
    for offset in (-2, -1, 0, 1):
        group = (9, 40 + offset, 2)
        first = ((group[0], group[1], 16), FULL)
        second = ((group[0], group[1], 17), 0xFF << 24)
        await bench.step(insert=first)
        await bench.settle(3)
        entry = next(e for e in bench.entries() if e["addr"] == first[0])
        before = bench.stats["check_rds"]
        # The check RD is picked in cycle p and is on the slots in cycle p + 1.
        plan = {-2: ["insert", None, "pick", None], -1: [None, "insert", "pick", None],
                0: [None, None, "pick", "insert"], 1: [None, None, "pick", None, "insert"]}
        for action in plan[offset]:
            if action == "pick":
                await bench.step(choose=lambda entries: (entry["index"], True))
            elif action == "insert":
                await bench.step(insert=second)
            else:
                await bench.step()
        await bench.settle(3)
        both = [e for e in bench.entries() if group_of(e["addr"]) == group]
        assert len(both) == 2 and all(e["checked"] for e in both), f"offset {offset}: {both}"
        assert both[0]["line"] == both[1]["line"]
        await bench.drain()
        assert bench.stats["check_rds"] == before + 1, f"offset {offset}: a second check rd"
    dut._log.info(dict(bench.stats))


@cocotb.test()
async def lines_all_pinned(dut):
    """The in-order FIFO holds the RDs of all 16 lines. A read of another group is then not
    ready, while a read of a cached group still issues its data RD. Once an RD leaves the FIFO,
    the waiting read issues its check RD."""
    bench = Bench(dut, seed=7)
    await bench.start()
    bench.hold_retire = True
    groups = [(b, 2, 1) for b in range(LINES)]
    for bank, row, colhi in groups:
        await bench.step(insert=((bank, row, colhi << 3), FULL))
        await bench.settle(3)
        entry = bench.entries()[0]
        await bench.step(choose=lambda entries: (entry["index"], True))
        await bench.step()
        await bench.step(choose=lambda entries: (entry["index"], False))
        await bench.step()
    assert bench.stats["check_rds"] == LINES and not int(dut.alloc_ready.value)
    late = (4, 9, 6)
    cached = groups[3]
    await bench.step(insert=((late[0], late[1], late[2] << 3), FULL))
    await bench.step(insert=((cached[0], cached[1], (cached[2] << 3) | 5), FULL))
    await bench.settle(3)
    for _ in range(20):
        entries = bench.entries()
        waiting = next(e for e in entries if group_of(e["addr"]) == late)
        assert not waiting["ready"] and not waiting["checked"]
        await bench.step()
    hit = next(e for e in bench.entries() if group_of(e["addr"]) == cached)
    assert hit["ready"] and hit["checked"]
    await bench.step(choose=lambda entries: (hit["index"], False))
    await bench.settle(2)
    bench.hold_retire = False
    await bench.drain()
    assert bench.stats["check_rds"] == LINES + 1, dict(bench.stats)
    dut._log.info(dict(bench.stats))


@cocotb.test()
async def urgent_line_kept(dut):
    """A read of the least recently used line waits until it is the oldest urgent read. The
    check RD of another group then replaces another line, and the urgent read keeps its check
    bytes and issues no check RD of its own."""
    bench = Bench(dut, seed=9)
    await bench.start()
    groups = [(b, 3, 2) for b in range(LINES)]
    await fill_cache(bench, groups)
    kept_line = bench.held()[groups[0]]

    dut.age_cap.value = 12
    await bench.step(insert=((groups[0][0], groups[0][1], (groups[0][2] << 3) | 4), FULL))
    await bench.step()
    dut.age_cap.value = 1000
    newcomer = (6, 30, 1)
    await bench.step(insert=((newcomer[0], newcomer[1], newcomer[2] << 3), FULL))
    await bench.settle(3)
    urgent = next(e for e in bench.entries() if group_of(e["addr"]) == groups[0])
    target = next(e for e in bench.entries() if group_of(e["addr"]) == newcomer)
    assert urgent["checked"] and urgent["line"] == kept_line
    await bench.settle(16)
    assert (int(dut.u_txq.rd_urgent_o.value) >> urgent["index"]) & 1, "the read is not urgent"

    before = bench.stats["check_rds"]
    await bench.step(choose=lambda entries: (target["index"], True))
    line = int(dut.alloc_line.value)
    assert int(dut.alloc_valid.value) and line != kept_line, \
        f"the check RD took line {line} of the oldest urgent read"
    await bench.settle(3)
    urgent = next(e for e in bench.entries() if group_of(e["addr"]) == groups[0])
    assert urgent["checked"] and urgent["line"] == kept_line
    await bench.step(choose=lambda entries: (urgent["index"], False))
    await bench.settle(2)
    await bench.drain()
    assert bench.stats["check_rds"] == before + 1, dict(bench.stats)


@cocotb.test()
async def random_reads(dut):
    """Random reads of 24 groups, more than the cache holds, with random picks of ready
    entries. Every cycle is checked against the rule."""
    bench = Bench(dut, seed=11)
    await bench.start()
    rng = bench.rng
    groups = [(rng.randrange(16), rng.randrange(64), rng.randrange(7)) for _ in range(24)]

    def choose(entries):
        held = bench.held()
        ready = [e for e in entries if e["ready"]
                 and (e["checked"] or group_of(e["addr"]) not in held)]
        if not ready or rng.random() < 0.3:
            return None
        e = rng.choice(ready)
        return e["index"], not e["checked"]

    count = 0
    for _ in range(4000):
        insert = None
        if rng.random() < 0.45 and int(dut.rd_count.value) + 2 < RDQ_DEPTH:
            bank, row, colhi = rng.choice(groups[:6] if rng.random() < 0.5 else groups)
            need = rng.getrandbits(64) or FULL
            insert = ((bank, row, (colhi << 3) | rng.randrange(8)), need)
            count += 1
        await bench.step(insert=insert, choose=choose)
    await bench.settle(3)
    await bench.drain()
    dut._log.info(f"{count} reads: {dict(bench.stats)}")
    assert bench.stats["data_rds"] == count
    assert bench.stats["evictions"] > 20


@cocotb.test()
async def ecc_off(dut):
    """With ECC off no entry takes ECC state, every valid entry is ready and no RD is a check
    RD."""
    bench = Bench(dut, seed=3)
    await bench.start()
    dut.ecc_en.value = 0
    rng = bench.rng
    for _ in range(300):
        insert = None
        if rng.random() < 0.4 and int(dut.rd_count.value) + 2 < RDQ_DEPTH:
            insert = ((rng.randrange(16), rng.randrange(4), rng.randrange(56)),
                      rng.getrandbits(64) or FULL)
        entries = bench.entries()
        for e in entries:
            assert e["ready"] and not e["checked"] and e["line"] == 0 and e["need"] == 0
        assert int(dut.rd_own_check.value) == 0
        if insert is not None:
            dut.ins_valid.value = 1
            bank, row, col = insert[0]
            dut.ins_bank.value = bank
            dut.ins_row.value = row
            dut.ins_col.value = col
            dut.ins_need.value = insert[1]
        else:
            dut.ins_valid.value = 0
        dut.pick_valid.value = 0
        if entries and not int(dut.slot_rd.value) and rng.random() < 0.5:
            dut.pick_valid.value = 1
            dut.pick_idx.value = rng.choice(entries)["index"]
        assert not int(dut.alloc_valid.value) and not int(dut.slot_check.value)
        await FallingEdge(dut.clk_i)
