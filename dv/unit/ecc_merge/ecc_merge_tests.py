"""Partial-word datapath against a model of its buffers and the Python codec.

The test plays the arbiter, the queues and the PHY. It inserts writes into the write data
buffer, takes reserve lines for the writes that write a word in part, and delivers their fills
from the device (with chosen uncorrectable words) or as forwards from other slots. Every merge
result (check bytes, merged words, poison) is compared with the model, and each merged slot is
then issued so that its data and mask are compared at the PHY. Port reads, port forwards and
write issue run beside it to contend for the buffer ports.
"""

import random
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "ecc"))

from ecc_code import encode  # noqa: E402

NUM_PORTS = 3
WRQ_DEPTH = 24
RB_DEPTH = 64
PIECE_BYTES = 64
WORDS = 8
WL = 3
# a merge ends within 4 cycles of its fill's data, plus 2 for each merge waiting ahead of it
MERGE_BOUND = 4
MERGE_AHEAD = 2
BYTE = 0xFF


def byte_of(value, index):
    return (value >> (8 * index)) & BYTE


def word_of(value, index):
    return (value >> (64 * index)) & ((1 << 64) - 1)


def partial_words(strb):
    return sum(1 << w for w in range(WORDS) if 0 < (strb >> (8 * w)) & BYTE < BYTE)


def word_bytes(words):
    """Byte mask of a word mask."""
    return sum(BYTE << (8 * w) for w in range(WORDS) if words >> w & 1)


def random_strb(rng, partial):
    strb = 0
    for w in range(WORDS):
        roll = rng.random()
        part = rng.randrange(1, BYTE)
        value = BYTE if roll < 0.45 else (0 if roll < 0.75 else part)
        strb |= value << (8 * w)
    if partial and not partial_words(strb):
        w = rng.randrange(WORDS)
        strb = (strb & ~(BYTE << (8 * w))) | (rng.randrange(1, BYTE) << (8 * w))
    if not partial:
        for w in range(WORDS):
            if 0 < byte_of(strb >> (8 * w), 0) < BYTE:
                strb |= BYTE << (8 * w)
    return strb


def merge(data, strb, fill, words):
    """Data and mask of a slot once the fill's bytes are merged into its partial words."""
    fill_bytes = word_bytes(words) & ~strb
    merged = data
    for b in range(PIECE_BYTES):
        if fill_bytes >> b & 1:
            merged = (merged & ~(BYTE << (8 * b))) | (byte_of(fill, b) << (8 * b))
    return merged, strb | word_bytes(words)


class Bench:
    def __init__(self, dut, seed, fill_lines, ecc_en=True):
        self.dut = dut
        self.rng = random.Random(seed)
        self.fill_lines = fill_lines
        self.ecc_en = ecc_en
        self.cycle = 0
        self.events = {}
        # write data buffer model: slot -> dict(data, strb, state, forwards)
        self.slots = {}
        self.free_slots = list(range(WRQ_DEPTH))
        self.poison = [0] * WRQ_DEPTH
        # return buffer model: port lines waiting for data and lines holding it
        self.line_expect = {}
        self.port_lines = [dict() for _ in range(NUM_PORTS)]
        self.port_busy = [None] * NUM_PORTS
        self.read_expect = [None] * NUM_PORTS
        # work waiting for a free input
        self.dram_fills = []
        self.forwards = []
        self.issues = []
        self.last_wr = -100
        # fills seen at the merge step and not yet merged: slot -> [(cycle, merges ahead)]
        self.merges = {}
        self.done_log = []
        self.stats = dict.fromkeys(
            ["merges", "dram_fills", "fwd_fills", "poisoned_words", "port_reads",
             "port_forwards", "forward_errors", "issues", "holes", "max_merge_wait",
             "max_ahead"], 0)

    # ------------------------------------------------------------------ setup
    PULSES = ("ins_s1_valid", "wb_we", "wr_cmd_valid", "wd_start", "rb_alloc", "reserve_alloc",
              "rd_fill_valid", "fwd_req_valid", "rd_req", "free")

    def drive_idle(self):
        dut = self.dut
        dut.ecc_en.value = int(self.ecc_en)
        dut.fill_lines.value = self.fill_lines
        for name in self.PULSES + ("ins_s1_port", "wb_slot", "wr_cmd_slot", "rb_alloc_port",
                                   "rd_fill_port", "rd_fill_ptag", "rd_fill_line",
                                   "rd_fill_data", "rd_fill_error", "rd_fill_poison",
                                   "fwd_req_slot", "fwd_req_port", "fwd_req_ptag",
                                   "fwd_req_line", "fwd_req_need", "rd_line", "free_line",
                                   "wr_data", "wr_strb"):
            getattr(dut, name).value = 0

    async def start(self, clock=True):
        dut = self.dut
        if clock:
            cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start())
        self.drive_idle()
        dut.rst_ni.value = 0
        for _ in range(3):
            await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        await FallingEdge(dut.clk_i)

    def at(self, cycle, action):
        self.events.setdefault(cycle, []).append(action)

    def out(self, name):
        return int(getattr(self.dut, name).value)

    # ------------------------------------------------------------------ one cycle
    async def step(self, policy):
        dut = self.dut
        for name in self.PULSES:
            getattr(dut, name).value = 0
        for action in self.events.pop(self.cycle, []):
            action()
        policy()
        rd_req = self.drive_port_reads()
        dut.rd_req.value = rd_req
        await Timer(1, unit="ns")
        self.check_outputs()
        await FallingEdge(dut.clk_i)
        self.cycle += 1

    def grant_free(self):
        """The arbiter's view: no grant while the merge asks for a hole."""
        if self.out("hole"):
            self.stats["holes"] += 1
            return False
        return True

    async def granted(self, action, policy=None):
        """Run an action in the first cycle in which the arbiter may grant, and return its
        result. The policy, if any, runs in every cycle until then."""
        result = []

        def step_policy():
            self.drive_fills()
            if policy is not None:
                policy()
            if not result and self.grant_free():
                result.append(action())

        while not result:
            await self.step(step_policy)
        return result[0]

    def take_reserve_line(self):
        """Grant a reserve line on its own, as for a second fill of a slot."""
        if not self.out("reserve_ok"):
            return None
        self.dut.reserve_alloc.value = 1
        return self.out("reserve_line")

    # ------------------------------------------------------------------ writes
    def insert_write(self, partial, strb=None, plan=None, fill_later=False):
        """Grant a write now: stage 1 next cycle, the buffer write the cycle after. A plan
        names the fill of a partial write: ("dram", poison) or ("fwd", source slot). With
        fill_later the test starts the fill itself."""
        rng = self.rng
        if not self.free_slots:
            return None
        if partial and not self.out("reserve_ok"):
            return None
        slot = self.free_slots.pop(rng.randrange(len(self.free_slots)))
        port = rng.randrange(NUM_PORTS)
        data = rng.getrandbits(512)
        if strb is None:
            strb = random_strb(rng, partial)
        words = partial_words(strb)
        line = None
        if partial:
            line = self.out("reserve_line")
            assert RB_DEPTH - max(self.fill_lines, 1) <= line < RB_DEPTH, \
                f"reserve line {line} outside the reserve"
            self.dut.reserve_alloc.value = 1
        self.slots[slot] = {"data": data, "strb": strb, "words": words, "line": line,
                            "state": "inserting", "forwards": 0, "fills": []}

        def stage1():
            self.dut.ins_s1_valid.value = 1
            self.dut.ins_s1_port.value = port
            value = 0
            strobes = 0
            for p in range(NUM_PORTS):
                value |= (data if p == port else rng.getrandbits(512)) << (512 * p)
                strobes |= (strb if p == port else rng.getrandbits(64)) << (64 * p)
            self.dut.wr_data.value = value
            self.dut.wr_strb.value = strobes

        def stage2():
            self.dut.wb_we.value = 1
            self.dut.wb_slot.value = slot
            self.poison[slot] = 0
            # the poison of the slot is cleared at the end of this cycle
            def settled():
                self.slots[slot]["state"] = "fill" if partial else "ready"

            self.at(self.cycle + 1, settled)
            if partial and not fill_later:
                self.at(self.cycle + rng.randrange(2, 12), lambda: self.start_fill(slot, plan))

        self.at(self.cycle + 1, stage1)
        self.at(self.cycle + 2, stage2)
        return slot

    def sources(self):
        return [s for s, e in self.slots.items() if e["state"] == "ready"]

    def start_fill(self, slot, plan=None, line=None):
        """Deliver the fill of a partial write, from the device or forwarded from a slot."""
        rng = self.rng
        entry = self.slots[slot]
        if line is None:
            line = entry["line"]
        sources = [s for s in self.sources() if s != slot]
        if plan is not None:
            sources = [plan[1]] if plan[0] == "fwd" else []
        if sources and (plan is not None or rng.random() < 0.4):
            source = rng.choice(sources)
            self.slots[source]["forwards"] += 1
            src = self.slots[source]
            entry["fills"].append((src["data"], self.poison[source] & entry["words"]))
            self.forwards.append((source, (0, slot, line), entry["words"]))
            self.stats["fwd_fills"] += 1
        else:
            fill = rng.getrandbits(512)
            poison = 0
            if plan is not None:
                poison = plan[1]
            elif rng.random() < 0.3:
                poison = rng.getrandbits(8) & entry["words"]
            entry["fills"].append((fill, poison))
            self.dram_fills.append(((0, slot, line), fill, poison))
            self.stats["dram_fills"] += 1

    def issue_slot(self, slot):
        """A WR of the slot, with its data checked at the PHY WL cycles later."""
        entry = self.slots[slot]
        entry["state"] = "issuing"
        self.dut.wr_cmd_valid.value = 1
        self.dut.wr_cmd_slot.value = slot
        self.last_wr = self.cycle
        data, strb = entry["data"], entry["strb"]

        def beat(index):
            def action():
                self.dut.wd_start.value = int(index == 0)
                self.pending_beat = (index, data, strb, slot)
            return action

        self.at(self.cycle + WL, beat(0))
        self.at(self.cycle + WL + 1, beat(1))
        self.at(self.cycle + 1, lambda: self.release_slot(slot))
        self.stats["issues"] += 1

    def release_slot(self, slot):
        del self.slots[slot]
        self.free_slots.append(slot)

    # ------------------------------------------------------------------ return buffer
    def alloc_port_line(self, source=None, need=None):
        if not self.out("rb_line_ok"):
            return None
        line = self.out("rb_free_line")
        assert line < RB_DEPTH - (max(self.fill_lines, 1) if self.ecc_en else 0), \
            f"port line {line} inside the reserve"
        port = self.rng.randrange(NUM_PORTS)
        self.dut.rb_alloc.value = 1
        self.dut.rb_alloc_port.value = port
        rng = self.rng
        ptag = rng.randrange(64)
        sources = self.sources()
        if source is not None or (sources and rng.random() < 0.35):
            if source is None:
                source = rng.choice(sources)
                need = rng.randrange(1, 256)
            self.slots[source]["forwards"] += 1
            self.forwards.append((source, (port, ptag, line), need))
            error = bool(self.poison[source] & need)
            self.line_expect[line] = (port, ptag, self.slots[source]["data"], error, "fwd")
            self.stats["port_forwards"] += 1
            self.stats["forward_errors"] += int(error)
        else:
            data = rng.getrandbits(512)
            error = rng.random() < 0.1
            self.line_expect[line] = (port, ptag, data, error, "dram")
            self.dram_fills.append(((port, ptag, line), data, error))
        return line

    def drive_port_reads(self):
        rng = self.rng
        req = 0
        lines = 0
        for p in range(NUM_PORTS):
            if self.port_busy[p] is None and self.port_lines[p] and rng.random() < self.read_rate:
                self.port_busy[p] = rng.choice(list(self.port_lines[p]))
            if self.port_busy[p] is not None:
                req |= 1 << p
                lines |= self.port_busy[p] << (6 * p)
        self.dut.rd_line.value = lines
        return req

    def drive_fills(self):
        dut = self.dut
        if self.dram_fills:
            (port, ptag, line), data, extra = self.dram_fills.pop(0)
            dut.rd_fill_valid.value = 1
            dut.rd_fill_port.value = port
            dut.rd_fill_ptag.value = ptag
            dut.rd_fill_line.value = line
            dut.rd_fill_data.value = data
            reserve = line >= RB_DEPTH - max(self.fill_lines, 1) and self.ecc_en
            dut.rd_fill_error.value = 0 if reserve else int(extra)
            dut.rd_fill_poison.value = extra if reserve else 0
        if self.forwards and self.out("fwd_req_ready"):
            source, (port, ptag, line), need = self.forwards.pop(0)
            dut.fwd_req_valid.value = 1
            dut.fwd_req_slot.value = source
            dut.fwd_req_port.value = port
            dut.fwd_req_ptag.value = ptag
            dut.fwd_req_line.value = line
            dut.fwd_req_need.value = need

    # ------------------------------------------------------------------ checks
    def check_outputs(self):
        cycle = self.cycle

        # poison of settled slots, registered from the earlier cycles
        poison = self.out("poison")
        for slot in range(WRQ_DEPTH):
            value = (poison >> (8 * slot)) & BYTE
            if slot in self.slots and self.slots[slot]["state"] in ("ready", "issuing"):
                assert value == self.poison[slot], f"cycle {cycle}: poison of slot {slot}"

        # lines for the ports, never a reserve line
        if self.out("fill_valid"):
            line = self.out("fill_line")
            assert line in self.line_expect, f"cycle {cycle}: fill of line {line} not expected"
            port, ptag, data, error, kind = self.line_expect.pop(line)
            assert self.out("fill_port") == port and self.out("fill_ptag") == ptag, \
                f"cycle {cycle}: fill owner of line {line}"
            assert self.out("fill_data") == data, f"cycle {cycle}: fill data of line {line}"
            assert self.out("fill_error") == int(error), \
                f"cycle {cycle}: fill error of line {line} ({kind}) is {self.out('fill_error')}"
            self.port_lines[port][line] = data

        # read-out
        grants = self.out("rd_gnt")
        valid = self.out("rd_valid")
        for p in range(NUM_PORTS):
            if valid >> p & 1:
                assert self.read_expect[p] is not None, f"cycle {cycle}: read valid unasked"
                assert self.out("rd_data") == self.read_expect[p], \
                    f"cycle {cycle}: read data of port {p}"
                self.read_expect[p] = None
            if grants >> p & 1:
                line = self.port_busy[p]
                self.read_expect[p] = self.port_lines[p].pop(line)
                self.port_busy[p] = None
                self.stats["port_reads"] += 1

        # forward copies finished free their source
        if self.out("fwd_done"):
            source = self.out("fwd_done_slot")
            self.slots[source]["forwards"] -= 1

        # write data at the phy
        beat = getattr(self, "pending_beat", None)
        if beat is not None:
            index, data, strb, slot = beat
            self.pending_beat = None
            assert self.out("phy_wrdata_valid"), f"cycle {cycle}: write data missing"
            half_data = (data >> (256 * index)) & ((1 << 256) - 1)
            half_strb = (strb >> (32 * index)) & ((1 << 32) - 1)
            mask = self.out("phy_wrmask")
            assert mask == (~half_strb) & ((1 << 32) - 1), \
                f"cycle {cycle}: write mask of slot {slot} beat {index}"
            got = self.out("phy_wrdata")
            for b in range(32):
                if half_strb >> b & 1:
                    assert byte_of(got, b) == byte_of(half_data, b), \
                        f"cycle {cycle}: write data of slot {slot} beat {index} byte {b}"

        # merge results, each applied to the slot as the merges ahead of it left it
        assert self.out("check_valid") == self.out("done"), f"cycle {cycle}: done and check"
        if self.out("done"):
            slot = self.out("done_slot")
            assert self.out("check_slot") == slot, f"cycle {cycle}: check slot"
            entry = self.slots.get(slot)
            assert entry is not None and entry["state"] == "fill" and entry["fills"], \
                f"cycle {cycle}: merge of slot {slot} that waits for no fill"
            fill, fill_poison = entry["fills"].pop(0)
            words = partial_words(entry["strb"])
            merged, strb = merge(entry["data"], entry["strb"], fill, words)
            poison = fill_poison & words
            assert self.out("check_words") == words, \
                f"cycle {cycle}: merged words {self.out('check_words'):02x}, expected {words:02x}"
            assert self.out("check_poison") == poison, \
                f"cycle {cycle}: poisoned words {self.out('check_poison'):02x}, expected {poison:02x}"
            check = self.out("check")
            for w in range(WORDS):
                if words >> w & 1:
                    assert byte_of(check, w) == encode(word_of(merged, w)), \
                        f"cycle {cycle}: check byte of word {w} of slot {slot}"
            entry.update(data=merged, strb=strb)
            self.poison[slot] = poison
            if not entry["fills"]:
                entry["state"] = "merged"

                def settled(slot=slot):
                    self.slots[slot]["state"] = "ready"

                self.at(cycle + 1, settled)
            self.stats["merges"] += 1
            self.stats["poisoned_words"] += bin(poison).count("1")
            assert self.merges.get(slot), f"cycle {cycle}: merge of slot {slot} before its fill"
            fill_cycle, ahead = self.merges[slot].pop(0)
            if not self.merges[slot]:
                del self.merges[slot]
            wait = cycle - fill_cycle
            self.done_log.append((slot, cycle, words))
            self.stats["max_merge_wait"] = max(self.stats["max_merge_wait"], wait)
            assert wait <= MERGE_BOUND + MERGE_AHEAD * ahead, \
                f"cycle {cycle}: merge of slot {slot} done {wait} cycles after its fill, " \
                f"with {ahead} merges ahead"

        # fills reaching a reserve line, counted against the merges still waiting
        if self.out("merge_fill_valid"):
            filled = (self.out("merge_fill") >> 6) & 0x3F
            ahead = sum(len(waiting) for waiting in self.merges.values())
            self.merges.setdefault(filled, []).append((cycle, ahead))
            self.stats["max_ahead"] = max(self.stats["max_ahead"], ahead)


    # ------------------------------------------------------------------ traffic
    def traffic(self, write_rate, partial_rate, line_rate, issue_rate):
        rng = self.rng

        def policy():
            self.drive_fills()
            if self.grant_free():
                roll = rng.random()
                if roll < write_rate:
                    self.insert_write(rng.random() < partial_rate)
                elif roll < write_rate + line_rate and len(self.line_expect) < 24:
                    self.alloc_port_line()
            ready = [s for s in self.sources() if self.slots[s]["forwards"] == 0
                     and not any(f[0] == s for f in self.forwards)]
            if ready and self.cycle - self.last_wr >= 2 and rng.random() < issue_rate:
                self.issue_slot(rng.choice(ready))

        return policy

    async def run(self, cycles, write_rate=0.35, partial_rate=0.6, line_rate=0.4,
                  issue_rate=0.3, read_rate=0.8):
        self.read_rate = read_rate
        policy = self.traffic(write_rate, partial_rate, line_rate, issue_rate)
        for _ in range(cycles):
            await self.step(policy)

        # drain: no new work, everything in flight finishes
        def quiet():
            self.drive_fills()
            ready = [s for s in self.sources() if self.slots[s]["forwards"] == 0
                     and not any(f[0] == s for f in self.forwards)]
            if ready and self.cycle - self.last_wr >= 2:
                self.issue_slot(ready[0])

        for _ in range(400):
            await self.step(quiet)
        assert not self.merges, f"merges never done: {self.merges}"
        assert not self.line_expect, f"port lines never filled: {sorted(self.line_expect)}"
        assert all(e["state"] != "fill" for e in self.slots.values()), "a fill never merged"
        self.dut._log.info(f"stats {self.stats}")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def merge_random(dut):
    """Random partial writes with device and forwarded fills, under port and write traffic."""
    for seed, fill_lines in ((31, 4), (32, 0), (33, 15)):
        bench = Bench(dut, seed, fill_lines)
        await bench.start(clock=seed == 31)
        await bench.run(3000)
        stats = bench.stats
        assert stats["merges"] > 150, f"only {stats['merges']} merges"
        assert stats["fwd_fills"] > 20 and stats["dram_fills"] > 50, f"fill mix {stats}"
        assert stats["poisoned_words"] > 10, f"too few poisoned words {stats}"
        assert stats["forward_errors"] > 0, f"no forward met a poisoned word {stats}"
        assert stats["issues"] > 100, f"too few writes issued {stats}"


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def merge_busy_ports(dut):
    """Port read-out every cycle and an insertion in most cycles: merges still finish in
    bounded time, through the read port's wait limit and the arbiter hole."""
    bench = Bench(dut, 41, 2)
    await bench.start()
    await bench.run(3000, write_rate=0.8, partial_rate=0.5, line_rate=0.2, read_rate=1.0)
    assert bench.stats["holes"] > 0, "the merge never asked for a hole"
    assert bench.stats["merges"] > 100, f"only {bench.stats['merges']} merges"


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def reserve_size(dut):
    """The reserve is the top FILL_LINES lines (0 acts as 1) with ECC on, and nothing with it
    off. Port reads never take a reserve line."""
    for ecc_en, fill_lines in ((True, 0), (True, 1), (True, 4), (True, 15), (False, 4)):
        bench = Bench(dut, 51, fill_lines, ecc_en=ecc_en)
        await bench.start(clock=fill_lines == 0)
        # the reserve and its first offer are registered from the settings
        for _ in range(2):
            await FallingEdge(dut.clk_i)
        reserve = max(fill_lines, 1) if ecc_en else 0
        taken = []
        while bench.out("reserve_ok"):
            taken.append(bench.out("reserve_line"))
            dut.reserve_alloc.value = 1
            await FallingEdge(dut.clk_i)
            dut.reserve_alloc.value = 0
        assert sorted(taken) == list(range(RB_DEPTH - reserve, RB_DEPTH)), \
            f"ecc {ecc_en} fill_lines {fill_lines}: reserve lines {sorted(taken)}"
        lines = []
        while bench.out("rb_line_ok"):
            lines.append(bench.out("rb_free_line"))
            dut.rb_alloc.value = 1
            dut.rb_alloc_port.value = 0
            await FallingEdge(dut.clk_i)
            dut.rb_alloc.value = 0
            await FallingEdge(dut.clk_i)
        assert sorted(lines) == list(range(RB_DEPTH - reserve)), \
            f"ecc {ecc_en} fill_lines {fill_lines}: port lines {len(lines)}"
        dut._log.info(f"ecc {ecc_en} fill_lines {fill_lines}: {len(taken)} reserve lines")


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def merge_poison_chain(dut):
    """A fill that finds word 3 uncorrectable poisons it, a read forwarded from that write gets
    the error bit only when it needs word 3, a later partial write of word 3 forwarded from it
    poisons the word again, and a partial write of another word does not."""
    bench = Bench(dut, 71, 4)
    await bench.start()
    bench.read_rate = 0.0

    def quiet():
        bench.drive_fills()

    async def settle(cycles=40):
        """Let the work in flight finish."""
        for _ in range(cycles):
            await bench.step(quiet)

    def word3_part(low, high):
        strb = word_bytes(0xFF & ~(1 << 3))
        for b in range(low, high):
            strb |= 1 << (24 + b)
        return strb

    async def once(action):
        """Run an action in the first cycle that the arbiter may grant and return its result."""
        return await bench.granted(action)

    await settle(3)
    first = await once(lambda: bench.insert_write(True, strb=word3_part(0, 4),
                                                  plan=("dram", 1 << 3)))
    await settle()
    assert bench.slots[first]["state"] == "ready" and bench.poison[first] == 1 << 3
    assert bench.out("poison") >> (8 * first) & BYTE == 1 << 3, "word 3 not poisoned"

    errors = bench.stats["forward_errors"]
    await once(lambda: bench.alloc_port_line(source=first, need=1 << 3))
    await once(lambda: bench.alloc_port_line(source=first, need=1 << 5))
    await settle()
    assert bench.stats["forward_errors"] == errors + 1, "forward of the poisoned word"

    again = await once(lambda: bench.insert_write(True, strb=word3_part(6, 8),
                                                  plan=("fwd", first)))
    other = await once(lambda: bench.insert_write(
        True, strb=word_bytes(0xFF & ~(1 << 5)) | (0x0F << 40), plan=("fwd", first)))
    whole = await once(lambda: bench.insert_write(False, strb=(1 << 64) - 1))
    await settle(80)
    assert bench.poison[again] == 1 << 3, "a fill forwarded with the poisoned word"
    assert bench.poison[other] == 0, "a fill that does not need the poisoned word"
    assert bench.poison[whole] == 0, "a write of whole words"
    assert not bench.merges and not bench.line_expect
    dut._log.info(f"poison chain: slots {first} {again} {other} {whole}, {bench.stats}")


async def quiet_cycles(bench, cycles, policy=None):
    """Let the work in flight finish, with no new grant."""

    def step_policy():
        bench.drive_fills()
        if policy is not None:
            policy()

    for _ in range(cycles):
        await bench.step(step_policy)


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def merge_back_to_back(dut):
    """Fills of eight partial writes to different slots reach the reserve in consecutive
    cycles, first with the buffer ports idle, then under continuous port read-out and a write
    issued every other cycle. Every merge is compared with the model and held to the bound for
    the merges ahead of it."""
    bench = Bench(dut, 81, 8)
    await bench.start()
    bench.read_rate = 0.0
    await quiet_cycles(bench, 3)
    earlier = []

    def issue_earlier():
        ready = [slot for slot in earlier if slot in bench.slots
                 and bench.slots[slot]["state"] == "ready"]
        if ready and bench.cycle - bench.last_wr >= 2:
            bench.issue_slot(ready[0])

    for busy in (False, True):
        slots = []
        while len(slots) < 8:
            slot = await bench.granted(lambda: bench.insert_write(True, fill_later=True))
            if slot is not None:
                slots.append(slot)
        if busy:
            # lines for the ports, read out only once the fills start
            lines = 0
            while lines < 24:
                lines += await bench.granted(bench.alloc_port_line) is not None
        await quiet_cycles(bench, 40)
        first = len(bench.done_log)

        def plan_fills():
            for slot in slots:
                bench.start_fill(slot, plan=("dram", 0))
            bench.read_rate = 1.0 if busy else 0.0

        await bench.granted(plan_fills)
        await quiet_cycles(bench, 60, issue_earlier if busy else None)
        merged = bench.done_log[first:]
        assert sorted(slot for slot, _, _ in merged) == sorted(slots), \
            f"merged slots {merged}, expected {slots}"
        assert all(bench.slots[slot]["state"] == "ready" for slot in slots)
        assert not bench.merges and not bench.line_expect
        span = merged[-1][1] - merged[0][1]
        dut._log.info(f"eight merges, ports {'busy' if busy else 'idle'}: done over {span + 1} "
                      f"cycles, largest wait {bench.stats['max_merge_wait']}, "
                      f"merges ahead up to {bench.stats['max_ahead']}")
        assert bench.stats["max_ahead"] >= 2, "no merge waited behind another"
        bench.read_rate = 0.0
        earlier = slots


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def merge_same_slot(dut):
    """A second fill of one slot reaches the merge step in the cycle after the first. Its
    merge waits for the first one's write back, so it finds every word of the slot whole,
    merges nothing, and the slot keeps the data of the first merge."""
    bench = Bench(dut, 91, 4)
    await bench.start()
    bench.read_rate = 0.0
    await quiet_cycles(bench, 3)

    slot = await bench.granted(lambda: bench.insert_write(True, fill_later=True))
    second_line = None
    while second_line is None:
        second_line = await bench.granted(bench.take_reserve_line)
    await quiet_cycles(bench, 6)
    expected_words = bench.slots[slot]["words"]

    def plan_fills():
        bench.start_fill(slot, plan=("dram", 0))
        bench.start_fill(slot, plan=("dram", 0), line=second_line)

    await bench.granted(plan_fills)
    await quiet_cycles(bench, 30)
    merges = [(cycle, words) for merged_slot, cycle, words in bench.done_log
              if merged_slot == slot]
    assert len(merges) == 2, f"merges of slot {slot}: {merges}"
    assert merges[0][1] == expected_words and merges[1][1] == 0, \
        f"merged words of slot {slot}: {merges}, first expected {expected_words:02x}"
    assert merges[1][0] > merges[0][0]
    assert bench.slots[slot]["state"] == "ready" and not bench.merges

    # the write data at the phy is the first merge's
    await bench.step(lambda: bench.issue_slot(slot))
    await quiet_cycles(bench, 8)
    assert slot not in bench.slots, "the merged slot was not issued"
    dut._log.info(f"slot {slot}: merges done in cycles {merges[0][0]} and {merges[1][0]}")
