"""cocotb tests of ydm_ecc_cache and ydm_ecc_cache_window in a harness with two insertion stages.

The bench plays the read queue, the scheduler, the device and the PHY interface's in-order FIFO
around the cache. Every output is compared with ecc_cache_model each cycle, and every data RD's
check bytes with the device's check piece at the RD's issue.
"""

import random
from collections import Counter, deque
from dataclasses import dataclass, field

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

from ecc_cache_model import LINE_BYTES, LINES, WORD_BYTES, WORDS, Cycle, EccCacheModel

ROW_W = 18
COLHI_W = 3
LINE_W = 4
GROUP_W = 4 + ROW_W + COLHI_W
ALLOC_VALID = 1 << (GROUP_W + LINE_W)
# data cycles of one piece: 256, 128 and 64 bits a cycle, or the assembled piece at once
BEATS = {"16": 2, "8": 4, "4": 8, "piece": 1}


def pack_group(group):
    bank, row, colhi = group
    return (bank << (ROW_W + COLHI_W)) | (row << COLHI_W) | colhi


def unpack_group(value):
    mask_row = (1 << ROW_W) - 1
    return (value >> (ROW_W + COLHI_W), (value >> COLHI_W) & mask_row, value & 7)


def pack_alloc(event):
    if event is None:
        return 0
    group, line = event
    return ALLOC_VALID | (pack_group(group) << LINE_W) | line


def unpack_alloc(value):
    if not value & ALLOC_VALID:
        return None
    return (unpack_group((value >> LINE_W) & ((1 << GROUP_W) - 1)), value & (LINES - 1))


def make_groups(rng, count):
    groups = set()
    while len(groups) < count:
        groups.add((rng.randrange(16), rng.randrange(1 << ROW_W), rng.randrange(8)))
    return sorted(groups)


def words_to_int(words):
    """{word: 8 bytes} placed at their word positions of a 512-bit line."""
    value = 0
    for word, data in words.items():
        value |= int.from_bytes(bytes(data), "little") << (64 * word)
    return value


@dataclass
class Entry:
    group: tuple
    word: int
    ready: bool = False
    line: int = 0


@dataclass
class InFlight:
    kind: str
    group: tuple
    line: int = 0
    word: int = 0
    ready_at: int = 0
    snapshot: list = field(default_factory=list)
    update: dict = field(default_factory=dict)


class Bench:
    def __init__(self, dut, seed, groups, ratio="16", rl=10, auto=True):
        self.dut = dut
        self.rng = random.Random(seed)
        self.groups = groups
        self.hot = groups[:min(len(groups), 6)]
        self.beats = BEATS[ratio]
        self.rl = rl
        self.auto = auto
        self.model = EccCacheModel()
        self.device = {}
        self.fifo = deque()
        self.head_beat = 0
        self.queue = []
        self.stage1 = None
        self.stage2 = None
        self.cycle = 0
        self.next_cas = 0
        self.next_rd = 0
        self.read_snapshot = None
        self.cov = Counter()
        self.p_ins = 0.5
        self.p_cas = 0.7
        self.p_wr = 0.2
        self.p_hot = 0.6
        self.p_stale = 0.03
        self.queue_depth = 24
        self.head_snapshot = None
        # the oldest urgent read, and the line that the queue names to the cache a cycle later
        self.p_urgent = 0.0
        self.urgent = None
        self.urgent_checks = 0
        self.keep_next = None

    # device
    def piece(self, group):
        if group not in self.device:
            self.device[group] = [self.rng.randrange(256) for _ in range(LINE_BYTES)]
        return self.device[group]

    async def start(self):
        self.idle_inputs()
        self.dut.rst_ni.value = 0
        await Timer(1, unit="ns")
        Clock(self.dut.clk_i, 10, unit="ns").start()
        await self.reset(3)

    def idle_inputs(self):
        dut = self.dut
        for name in ("flush_i", "ins_valid_i", "ins_group_i", "check_rd_i", "check_rd_group_i",
                     "data_rd_i", "data_rd_group_i", "data_rd_line_i", "retire_i",
                     "retire_line_i", "fill_i", "fill_line_i", "fill_word_en_i", "fill_data_i",
                     "update_i", "update_group_i", "update_mask_i", "update_data_i", "read_i",
                     "read_line_i", "read_word_i", "w_group_i", "w_hit_i", "w_line_i",
                     "w_alloc_prev_i", "w_alloc_i", "keep_i", "keep_line_i"):
            getattr(dut, name).value = 0

    async def reset(self, cycles):
        """Reset the cache in mid-stream. The whole channel resets with it, so the queue, the
        fifo and the insertion stages are emptied too. The device keeps its contents."""
        await FallingEdge(self.dut.clk_i)
        self.idle_inputs()
        self.dut.rst_ni.value = 0
        for _ in range(cycles):
            await FallingEdge(self.dut.clk_i)
        self.dut.rst_ni.value = 1
        self.model.reset()
        self.fifo.clear()
        self.head_beat = 0
        self.queue.clear()
        self.stage1 = None
        self.stage2 = None
        self.read_snapshot = None
        self.next_cas = 0
        self.next_rd = 0
        self.urgent = None
        self.keep_next = None
        self.cov["reset"] += 1

    def fail(self, message):
        raise AssertionError(f"cycle {self.cycle}: {message}")

    # one cycle
    def head(self, cyc):
        """Work of the fifo head in this cycle: one write entry, or one data cycle of an RD."""
        if not self.fifo or self.fifo[0].ready_at > self.cycle:
            return
        entry = self.fifo[0]
        if entry.kind == "wr":
            cyc.update = (entry.group, entry.update)
            self.fifo.popleft()
            return
        per_beat = WORDS // self.beats
        words = list(range(self.head_beat * per_beat, (self.head_beat + 1) * per_beat))
        if entry.kind == "check":
            values = {word: entry.snapshot[word * WORD_BYTES:(word + 1) * WORD_BYTES]
                      for word in words}
            cyc.fill = (entry.line, words, values)
        elif self.head_beat == 0:
            cyc.read = (entry.line, entry.word)
            self.head_snapshot = entry.snapshot
        self.head_beat += 1
        if self.head_beat == self.beats:
            cyc.retire = entry.line
            self.head_beat = 0
            self.fifo.popleft()

    def choose_cas(self, cyc, ready_line, check=None, data=None, wr=None):
        """Random scheduler, or the directed commands of a test."""
        if not self.auto:
            if check is not None:
                cyc.check_rd = check
            if data is not None:
                entry = next((e for e in self.queue if e.group == data and e.ready), None)
                if entry is None:
                    self.fail(f"no check-ready entry of {data}")
                self.queue.remove(entry)
                cyc.data_rd = (entry.group, entry.line)
                return entry
            if wr is not None:
                cyc.update = None
                return wr
            return None
        if self.cycle < self.next_cas or self.rng.random() > self.p_cas:
            return None
        if self.rng.random() < self.p_wr:
            pool = self.hot if self.rng.random() < self.p_hot else self.groups
            return self.random_wr(self.rng.choice(pool))
        if self.cycle < self.next_rd or not self.queue:
            return None
        ready = [e for e in self.queue if e.ready]
        waiting = [e for e in self.queue if not e.ready]
        if ready and self.rng.random() < self.p_stale:
            # a check RD picked from a stale ready vector, for a group that holds a line
            cyc.check_rd = self.rng.choice(ready).group
        elif ready and (not waiting or self.rng.random() < 0.7):
            entry = self.rng.choice([e for e in ready if e is not self.urgent][:4] or ready)
            if self.urgent is not None and self.urgent.ready and self.rng.random() < 0.02:
                entry = self.urgent
            self.queue.remove(entry)
            cyc.data_rd = (entry.group, entry.line)
            return entry
        elif waiting and ready_line:
            cyc.check_rd = waiting[0].group
        return None

    def random_wr(self, group):
        kind = self.rng.random()
        if kind < 0.3:
            indices = range(LINE_BYTES)
        elif kind < 0.7:
            word = self.rng.randrange(WORDS)
            indices = [word * WORD_BYTES + b for b in range(WORD_BYTES)
                       if self.rng.random() < 0.5]
        else:
            indices = [i for i in range(LINE_BYTES) if self.rng.random() < 0.3]
        return (group, {index: self.rng.randrange(256) for index in indices})

    def new_piece(self):
        pool = self.hot if self.rng.random() < self.p_hot else self.groups
        return (self.rng.choice(pool), self.rng.randrange(WORDS))

    async def step(self, ins=None, check=None, data=None, wr=None, flush=False):
        """One cycle. `ins` is (group, word) entering insertion stage 1."""
        dut = self.dut
        await FallingEdge(dut.clk_i)

        # registered outputs
        ready_line = bool(dut.alloc_ready_o.value)
        if self.model.read_result is not None and None not in self.model.read_result:
            expected = int.from_bytes(bytes(self.model.read_result), "little")
            if int(dut.read_data_o.value) != expected:
                self.fail(f"read_data_o {int(dut.read_data_o.value):#x}, model {expected:#x}")
        if self.read_snapshot is not None:
            if int(dut.read_data_o.value) != self.read_snapshot:
                self.fail("check bytes differ from the device's at the data RD's issue")
            self.read_snapshot = None
            self.cov["read"] += 1

        cyc = Cycle(flush=flush, keep=self.keep_next)
        self.head(cyc)

        if self.urgent is not None and not any(e is self.urgent for e in self.queue):
            self.urgent = None
        if self.p_urgent and self.urgent is None and self.queue \
                and self.rng.random() < self.p_urgent:
            # mostly an entry whose line is old, so that it is the least recently used
            ready = [e for e in self.queue if e.ready]
            self.urgent = ready[0] if ready and self.rng.random() < 0.8 else self.queue[0]
            self.urgent_checks = 0
            self.cov["urgent"] += 1
        urgent = self.urgent
        urgent_ready = urgent is not None and urgent.ready
        urgent_line = urgent.line if urgent_ready else None

        if self.auto and ins is None and len(self.queue) + 2 < self.queue_depth \
                and self.rng.random() < self.p_ins:
            ins = self.new_piece()
        cyc.lookup = ins[0] if ins else None

        issued = self.choose_cas(cyc, ready_line, check, data, wr)
        wr_cmd = issued if isinstance(issued, tuple) else None
        data_entry = issued if isinstance(issued, Entry) else None
        held_before = self.model.held(cyc.check_rd) if cyc.check_rd is not None else None
        if cyc.check_rd is not None and held_before is None and not ready_line:
            self.fail("bench issued a check RD with no free line")
        if cyc.check_rd is not None and held_before is None and cyc.keep is not None \
                and self.model.victim() == cyc.keep:
            self.cov["keep_skip"] += 1
        if cyc.keep is not None and not ready_line \
                and any(self.model.replaceable(line) for line in range(LINES)):
            self.cov["keep_only_free"] += 1
        if urgent is not None and cyc.check_rd == urgent.group and not urgent_ready:
            self.urgent_checks += 1
            if self.urgent_checks > 1:
                self.fail(f"oldest urgent read of {urgent.group} issues a second check RD")

        # drive
        dut.flush_i.value = int(flush)
        dut.ins_valid_i.value = int(ins is not None)
        dut.ins_group_i.value = pack_group(ins[0]) if ins else 0
        dut.check_rd_i.value = int(cyc.check_rd is not None)
        dut.check_rd_group_i.value = pack_group(cyc.check_rd) if cyc.check_rd else 0
        dut.data_rd_i.value = int(cyc.data_rd is not None)
        dut.data_rd_group_i.value = pack_group(cyc.data_rd[0]) if cyc.data_rd else 0
        dut.data_rd_line_i.value = cyc.data_rd[1] if cyc.data_rd else 0
        dut.retire_i.value = int(cyc.retire is not None)
        dut.retire_line_i.value = cyc.retire or 0
        dut.fill_i.value = int(cyc.fill is not None)
        if cyc.fill:
            line, words, values = cyc.fill
            # words outside the enables carry noise that must not be written
            noise = self.rng.getrandbits(512)
            keep = sum(((1 << 64) - 1) << (64 * w) for w in words)
            dut.fill_line_i.value = line
            dut.fill_word_en_i.value = sum(1 << w for w in words)
            dut.fill_data_i.value = words_to_int(values) | (noise & ~keep)
        else:
            dut.fill_word_en_i.value = 0
        dut.update_i.value = int(cyc.update is not None)
        if cyc.update:
            group, values = cyc.update
            noise = self.rng.getrandbits(512)
            data_value = noise
            for index, value in values.items():
                data_value &= ~(0xFF << (8 * index))
                data_value |= value << (8 * index)
            dut.update_group_i.value = pack_group(group)
            dut.update_mask_i.value = sum(1 << index for index in values)
            dut.update_data_i.value = data_value
        else:
            dut.update_mask_i.value = 0
        dut.read_i.value = int(cyc.read is not None)
        dut.read_line_i.value = cyc.read[0] if cyc.read else 0
        dut.read_word_i.value = cyc.read[1] if cyc.read else 0
        dut.keep_i.value = int(cyc.keep is not None)
        dut.keep_line_i.value = cyc.keep or 0
        await Timer(1, unit="ns")

        # combinational outputs against the model
        out = self.model.step(cyc)
        if ins is not None:
            hit = bool(dut.s1_hit_o.value)
            if hit != out.lookup_hit or (hit and int(dut.s1_line_o.value) != out.lookup_line):
                self.fail(f"lookup of {ins[0]}: {hit}, line {int(dut.s1_line_o.value)}, "
                          f"model {out.lookup_hit} {out.lookup_line}")
            self.cov["lookup_hit" if hit else "lookup_miss"] += 1
        if ready_line != out.ready:
            self.fail(f"alloc_ready_o {ready_line}, model {out.ready}")
        if not ready_line:
            self.cov["no_free_line"] += 1
        alloc = unpack_alloc(int(dut.alloc_o.value))
        if alloc != out.alloc:
            self.fail(f"alloc_o {alloc}, model {out.alloc}")
        alloc_prev = unpack_alloc(int(dut.alloc_prev_o.value))
        if alloc_prev != out.alloc_prev:
            self.fail(f"alloc_prev_o {alloc_prev}, model {out.alloc_prev}")
        evict = int(dut.evict_line_o.value) if int(dut.evict_o.value) else None
        if evict != out.evict:
            self.fail(f"eviction {evict}, model {out.evict}")
        if alloc is not None:
            self.cov["reuse" if held_before is not None else
                     ("evict" if evict is not None else "alloc_empty")] += 1
        if cyc.update:
            self.cov["update_hit" if out.update_line is not None else "update_miss"] += 1

        # stage 2 must see the tags as they are at the end of this cycle
        if self.stage2 is not None:
            if not int(dut.s2_valid_o.value):
                self.fail("stage 2 empty")
            group, word, s1_hit, s1_line = self.stage2
            hit = bool(dut.s2_hit_o.value)
            line = int(dut.s2_line_o.value)
            held = self.model.held(group)
            if hit != (held is not None) or (hit and line != held):
                self.fail(f"stage 2 of {group}: {hit} line {line}, tags give {held}")
            if s1_hit and not hit:
                self.cov["s2_dropped"] += 1
            elif hit and not s1_hit:
                self.cov["s2_taken"] += 1
            elif hit and line != s1_line:
                self.cov["s2_moved"] += 1
            new_entry = Entry(group, word, hit, line if hit else 0)
        else:
            new_entry = None

        # the queue applies the broadcasts to its entries, then takes the new one
        if alloc is not None:
            for entry in self.queue:
                if entry.group == alloc[0]:
                    entry.ready, entry.line = True, alloc[1]
                elif evict is not None and entry.ready and entry.line == evict:
                    entry.ready = False
                    self.cov["lost_ready"] += 1
        if new_entry is not None and len(self.queue) < self.queue_depth:
            self.queue.append(new_entry)
        for entry in self.queue:
            held = self.model.held(entry.group)
            if entry.ready != (held is not None) or (entry.ready and entry.line != held):
                self.fail(f"entry of {entry.group}: ready {entry.ready} line {entry.line}, "
                          f"tags give {held}")

        # issue into the in-order fifo and the device
        if alloc is not None:
            self.fifo.append(InFlight("check", alloc[0], alloc[1], 0, self.cycle + self.rl,
                                      list(self.piece(alloc[0]))))
        if data_entry is not None:
            base = data_entry.word * WORD_BYTES
            snapshot = self.piece(data_entry.group)[base:base + WORD_BYTES]
            self.fifo.append(InFlight("data", data_entry.group, data_entry.line, data_entry.word,
                                      self.cycle + self.rl, snapshot))
            if any(f.kind == "wr" and f.group == data_entry.group for f in self.fifo):
                self.cov["wr_before_data"] += 1
        if wr_cmd is not None:
            group, values = wr_cmd
            device = self.piece(group)
            for index, value in values.items():
                device[index] = value
            self.fifo.append(InFlight("wr", group, ready_at=self.cycle + 1, update=values))
        if alloc is not None or data_entry is not None:
            self.next_rd = self.cycle + self.beats
        if alloc is not None or data_entry is not None or wr_cmd is not None:
            self.next_cas = self.cycle + 2
        if cyc.read is not None:
            self.read_snapshot = int.from_bytes(bytes(self.head_snapshot), "little")

        # the queue registers the line of its oldest urgent read, and lets it go after the
        # data RD
        if urgent is not None and cyc.keep is not None and cyc.keep == urgent.line \
                and urgent_ready and not urgent.ready:
            self.fail(f"kept line {cyc.keep} of the oldest urgent read replaced")
        if data_entry is not None and data_entry is urgent:
            self.urgent = None
            self.keep_next = None
        else:
            self.keep_next = urgent_line
        if cyc.flush:
            self.keep_next = None

        self.stage2 = (ins[0], ins[1], bool(dut.s1_hit_o.value), int(dut.s1_line_o.value)) \
            if ins else None
        self.cycle += 1
        return cyc


async def make_bench(dut, seed, groups, **kwargs):
    bench = Bench(dut, seed, groups, **kwargs)
    await bench.start()
    return bench


async def idle(bench, cycles):
    for _ in range(cycles):
        await bench.step()


async def drain(bench):
    for _ in range(2000):
        if not bench.fifo:
            break
        await bench.step()
    assert not bench.fifo, "fifo does not drain"
    await idle(bench, 2)


def expect(bench, *bins):
    missing = [name for name in bins if bench.cov[name] == 0]
    assert not missing, f"not covered: {missing}; coverage {dict(bench.cov)}"


async def fill_all(bench, groups):
    """Give every line a group, line k the k-th group after reset."""
    for group in groups:
        await bench.step(check=group)
        await bench.step()
    await drain(bench)


@cocotb.test()
async def lookup_fill_update(dut):
    """Lookups miss and then hit, fills and check WRs reach the line in issue order."""
    bench = await make_bench(dut, 11, make_groups(random.Random(11), 4), auto=False)
    g0, g1, g2, _ = bench.groups

    # miss, fetch, hit
    await bench.step(ins=(g0, 3))
    await bench.step()
    assert not bench.queue[0].ready
    await bench.step(check=g0)
    assert bench.queue[0].ready and bench.queue[0].line == 0
    await bench.step(ins=(g0, 5))
    assert int(dut.s1_hit_o.value) == 1 and int(dut.s1_line_o.value) == 0
    await bench.step()
    await bench.step(data=g0)
    await bench.step(data=g0)
    await drain(bench)

    # a check WR between the check RD and the data RD of one group is applied in between
    await bench.step(ins=(g1, 2))
    await bench.step(check=g1)
    await bench.step(wr=bench.random_wr(g1))
    await bench.step(data=g1)
    await drain(bench)

    # a check WR ahead of the check RD misses the cache, and the fill carries its bytes
    await bench.step(wr=(g2, {8 * 6 + b: 0xA0 + b for b in range(8)}))
    await bench.step(ins=(g2, 6))
    await bench.step(check=g2)
    await bench.step()
    await bench.step(data=g2)
    await drain(bench)

    # a check WR after a data RD of the same word does not reach that RD's check bytes
    await bench.step(ins=(g1, 4))
    await bench.step()
    await bench.step(data=g1)
    await bench.step(wr=(g1, {8 * 4 + b: b for b in range(8)}))
    await drain(bench)
    expect(bench, "lookup_hit", "lookup_miss", "read", "update_hit", "update_miss",
           "wr_before_data")


@cocotb.test()
async def lru_and_pins(dut):
    """Victims follow recency, RDs in flight pin their lines, a held group keeps its line."""
    groups = make_groups(random.Random(12), 40)
    bench = await make_bench(dut, 12, groups, rl=60, auto=False)
    await fill_all(bench, groups[:16])

    # data RDs make lines 3 and 7 the most recent
    await bench.step(ins=(groups[3], 0))
    await bench.step(ins=(groups[7], 1))
    await bench.step()
    await bench.step(data=groups[3])
    await bench.step()
    await bench.step(data=groups[7])
    victims = []
    for group in groups[16:20]:
        await bench.step()
        cyc = await bench.step(check=group)
        victims.append(bench.model.held(cyc.check_rd))
    assert victims == [0, 1, 2, 4], f"victims {victims}"

    # lines 3, 7 and the four new ones are pinned, ten more check RDs pin the rest
    for group in groups[20:30]:
        await bench.step(check=group)
        await bench.step()
    assert int(dut.alloc_ready_o.value) == 0, "a line is free with every line pinned"

    # a group that holds a line takes it again, pinned or not
    await bench.step(check=groups[3])
    await bench.step()
    assert bench.model.held(groups[3]) == 3
    assert int(dut.alloc_ready_o.value) == 0

    # Line 3 is pinned again by the check RD above, so the first line to come free is line 7,
    # the least recently used of all.
    while not int(dut.alloc_ready_o.value):
        await bench.step()
    await bench.step(check=groups[30])
    assert bench.model.held(groups[30]) == 7
    await drain(bench)
    expect(bench, "no_free_line", "reuse", "evict")


@cocotb.test()
async def oldest_urgent_line(dut):
    """The line of the oldest urgent read is never the victim, also when it is the only line
    that no RD in flight pins, and it is let go in the cycle after that read's data RD."""
    groups = make_groups(random.Random(21), 40)
    bench = await make_bench(dut, 21, groups, rl=60, auto=False)
    await fill_all(bench, groups[:16])

    # a read of the group in line 0, the least recently used line, becomes urgent
    await bench.step(ins=(groups[0], 2))
    await bench.step()
    bench.urgent = bench.queue[0]
    assert bench.urgent.ready and bench.urgent.line == 0
    await bench.step()
    assert bench.keep_next == 0
    await bench.step(check=groups[16])
    assert bench.model.held(groups[16]) == 1, "the kept line was replaced"

    # every other line pinned, so no line may be replaced
    for group in groups[17:31]:
        await bench.step(check=group)
    await bench.step()
    assert all(bench.model.pins[line] for line in range(1, LINES))
    assert bench.model.pins[0] == 0
    assert int(dut.alloc_ready_o.value) == 0, "the kept line counts as free"

    # the first pin to drop frees line 1, which the next check RD takes
    await bench.step(ins=(groups[31], 0))
    waited = 0
    while not int(dut.alloc_ready_o.value):
        await bench.step()
        waited += 1
    assert waited < bench.rl + 4, f"no line freed after {waited} cycles"
    await bench.step(check=groups[31])
    assert bench.model.held(groups[31]) == 1
    assert bench.urgent.ready and bench.urgent.line == 0

    # the data RD pins line 0, and the line is no longer kept from the next cycle
    await bench.step(data=groups[0])
    assert bench.urgent is None and bench.keep_next is None
    await bench.step()
    assert int(dut.keep_i.value) == 0
    await drain(bench)
    expect(bench, "keep_skip", "keep_only_free", "no_free_line", "evict")


@cocotb.test()
async def window_previous_cycle(dut):
    """A check RD in the cycle of the stage 1 lookup: a reallocated hit is dropped, a fetched
    group takes the new line."""
    groups = make_groups(random.Random(13), 24)
    bench = await make_bench(dut, 13, groups, auto=False)
    await fill_all(bench, groups[:16])

    # line 0 holds groups[0] and is the victim of the next check RD
    await bench.step(ins=(groups[0], 0), check=groups[16])
    assert int(dut.s1_hit_o.value) == 1 and int(dut.s1_line_o.value) == 0
    await bench.step()
    assert int(dut.s2_hit_o.value) == 0, "hit on a reallocated line kept"
    await bench.step()

    # a missing group fetched in the lookup's cycle
    await bench.step(ins=(groups[17], 1), check=groups[17])
    assert int(dut.s1_hit_o.value) == 0
    await bench.step()
    assert int(dut.s2_hit_o.value) == 1 and int(dut.s2_line_o.value) == 1
    await drain(bench)
    expect(bench, "s2_dropped", "s2_taken")


@cocotb.test()
async def window_same_cycle(dut):
    """A check RD in the cycle of stage 2, and a group evicted and fetched again in the window."""
    groups = make_groups(random.Random(14), 24)
    bench = await make_bench(dut, 14, groups, auto=False)
    await fill_all(bench, groups[:16])

    await bench.step(ins=(groups[0], 0))
    await bench.step(check=groups[16])
    assert int(dut.s2_hit_o.value) == 0, "hit on a reallocated line kept"
    await bench.step()

    await bench.step(ins=(groups[17], 2))
    await bench.step(check=groups[17])
    assert int(dut.s2_hit_o.value) == 1 and int(dut.s2_line_o.value) == 1
    await bench.step()

    # lost to one check RD and fetched into the next victim by the next
    await bench.step(ins=(groups[2], 3), check=groups[18])
    await bench.step(check=groups[2])
    assert int(dut.s2_hit_o.value) == 1 and int(dut.s2_line_o.value) == 3
    await bench.step()

    # the stream case: a piece of a group whose check RD issues while it is in stage 1
    await bench.step(ins=(groups[19], 0))
    await bench.step(ins=(groups[19], 1))
    await bench.step(check=groups[19])
    await bench.step()
    assert all(e.ready for e in bench.queue if e.group == groups[19])
    await bench.step(data=groups[19])
    await bench.step()
    await bench.step(data=groups[19])
    await drain(bench)
    expect(bench, "s2_dropped", "s2_taken", "s2_moved")


@cocotb.test()
async def flush_in_flight(dut):
    """A flush empties the cache while check RDs are in flight. Their fills still write and
    retire, and the next check RDs of the same groups fetch them again."""
    groups = make_groups(random.Random(20), 24)
    bench = await make_bench(dut, 20, groups, rl=20, auto=False)
    await fill_all(bench, groups[:8])
    for group in groups[8:12]:
        await bench.step(check=group)
        await bench.step()
    assert int(dut.alloc_ready_o.value) == 1
    await bench.step(flush=True)
    for group in groups[:12]:
        await bench.step(ins=(group, 0))
        assert int(dut.s1_hit_o.value) == 0, f"{group} still cached after the flush"
    await drain(bench)
    for group in groups[:4]:
        await bench.step(ins=(group, 1), check=group)
        await bench.step()
    await bench.step(data=groups[0])
    await drain(bench)
    expect(bench, "lookup_miss", "alloc_empty", "read")


@cocotb.test()
async def window_free(dut):
    """The resolver alone, on random tags and check RDs before and during stage 2."""
    rng = random.Random(15)
    groups = make_groups(rng, 24)
    await make_bench(dut, 15, groups, auto=False)
    counts = Counter()
    for vector in range(3000):
        tags = [rng.choice(groups + [None] * 8) for _ in range(LINES)]
        for line in range(LINES):
            if tags[line] is not None and tags.index(tags[line]) != line:
                tags[line] = None
        group = rng.choice(groups[:6]) if rng.random() < 0.5 else rng.choice(groups)
        hit = group in tags
        line = tags.index(group) if hit else rng.randrange(LINES)
        events = []
        for _ in range(2):
            if rng.random() < 0.4:
                events.append(None)
                continue
            event_group = group if rng.random() < 0.4 else rng.choice(groups)
            if event_group in tags:
                event_line = tags.index(event_group)
            elif group in tags and rng.random() < 0.5:
                event_line = tags.index(group)
            else:
                event_line = rng.randrange(LINES)
            tags[event_line] = event_group
            events.append((event_group, event_line))
        expected = tags.index(group) if group in tags else None

        await FallingEdge(dut.clk_i)
        dut.w_group_i.value = pack_group(group)
        dut.w_hit_i.value = int(hit)
        dut.w_line_i.value = line
        dut.w_alloc_prev_i.value = pack_alloc(events[0])
        dut.w_alloc_i.value = pack_alloc(events[1])
        await Timer(1, unit="ns")
        got_hit = bool(dut.w_hit_o.value)
        got_line = int(dut.w_line_o.value)
        assert got_hit == (expected is not None) and (not got_hit or got_line == expected), \
            f"vector {vector}: {got_hit} {got_line}, tags give {expected}"
        counts[(hit, expected is not None, hit and expected is not None and expected != line)] += 1
    assert counts[(True, False, False)] > 50, f"few dropped hits: {counts}"
    assert counts[(False, True, False)] > 50, f"few taken misses: {counts}"
    assert counts[(True, True, True)] > 20, f"few moved hits: {counts}"


async def random_run(dut, seed, groups, cycles, resets=0, setup=None, **kwargs):
    bench = await make_bench(dut, seed, groups, **kwargs)
    if setup:
        setup(bench)
    reset_at = sorted(bench.rng.sample(range(200, cycles), resets)) if resets else []
    for cycle in range(cycles):
        if reset_at and cycle == reset_at[0]:
            reset_at.pop(0)
            await bench.reset(bench.rng.randrange(1, 4))
            # an access in the first cycle after the reset
            await bench.step(ins=bench.new_piece())
            continue
        await bench.step()
    bench.p_ins = 0.0
    for _ in range(4000):
        if not bench.queue and not bench.fifo:
            break
        await bench.step()
    assert not bench.queue and not bench.fifo, "traffic does not drain"
    return bench


@cocotb.test()
@cocotb.parametrize(ratio=["16", "8", "4", "piece"])
async def random_hot(dut, ratio):
    """A few groups, mostly hits, check WRs among the reads."""
    groups = make_groups(random.Random(16), 10)
    bench = await random_run(dut, 16, groups, 1500, ratio=ratio)
    expect(bench, "lookup_hit", "read", "update_hit", "reuse")


@cocotb.test()
async def random_thrash(dut):
    """More groups than lines, so lines are evicted all the time."""
    groups = make_groups(random.Random(17), 40)
    bench = await random_run(dut, 17, groups, 3000)
    expect(bench, "evict", "lost_ready", "s2_dropped", "s2_taken", "read", "update_miss")


@cocotb.test()
async def random_pinned(dut):
    """A long read latency keeps every line pinned at times."""
    groups = make_groups(random.Random(18), 40)
    def setup(bench):
        bench.p_hot = 0.05
        bench.p_wr = 0.05
        bench.p_ins = 0.8
        bench.p_cas = 0.9
    bench = await random_run(dut, 18, groups, 2500, setup=setup, rl=60)
    expect(bench, "no_free_line", "evict", "read")


@cocotb.test()
@cocotb.parametrize(rl=[10, 60])
async def random_urgent(dut, rl):
    """Thrash with an oldest urgent read whose line is kept. It issues at most one check RD,
    and only when its line was replaced in the cycle in which it became urgent."""
    groups = make_groups(random.Random(22), 40)
    def setup(bench):
        bench.p_urgent = 0.05
        bench.p_hot = 0.05
        bench.p_ins = 0.8
        bench.p_cas = 0.9
    bench = await random_run(dut, 22 + rl, groups, 3000, setup=setup, rl=rl)
    # with the long latency the kept line is mostly pinned by RDs of its own group
    expect(bench, "urgent", "evict", "lost_ready", "read",
           "keep_only_free" if rl == 60 else "keep_skip")


@cocotb.test()
async def reset_mid_stream(dut):
    """Resets under thrash traffic, each followed at once by an insertion."""
    groups = make_groups(random.Random(19), 30)
    bench = await random_run(dut, 19, groups, 2500, resets=4)
    expect(bench, "reset", "evict", "read")
