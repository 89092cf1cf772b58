"""Read side of inline ECC against a device model and the Python codec.

The test plays the scheduler and the PHY. It issues data RDs, check RDs, check WRs and MRRs on
the command slots, returns each RD's data RL cycles later and compares every return line, error
bit and error event with the model. A data RD's words are decoded against the check bytes that
the device holds when it issues, so a wrong cache fill or update shows as a wrong decode.
"""

import random
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "ecc"))

from ecc_code import CLEAN, POISON, UNCORRECTABLE, decode, encode  # noqa: E402

CMD_ACT, CMD_RD, CMD_WR, CMD_PRE, CMD_MRR = 1, 2, 3, 4, 9
RATIOS = {16: (0, 2), 8: (1, 4), 4: (2, 8)}
PIECE_BITS = 512
WORD_MASK = (1 << 64) - 1
LINES = 16


def words_of(piece):
    return [(piece >> (64 * w)) & WORD_MASK for w in range(8)]


def piece_of(words):
    return sum(word << (64 * w) for w, word in enumerate(words))


def flip_bits(word, rng, count):
    for bit in rng.sample(range(64), count):
        word ^= 1 << bit
    return word


class Device:
    """Data and check pieces of a few ECC groups, keyed by (bank, row, column)."""

    def __init__(self, rng, groups):
        self.rng = rng
        self.data = {}
        self.check = {}
        for bank, row, colhi in groups:
            check = 0
            for low in range(8):
                col = (colhi << 3) | low
                words = [rng.getrandbits(64) for _ in range(8)]
                self.data[(bank, row, col)] = words
                for w, word in enumerate(words):
                    check |= self.check_byte(word) << (8 * (8 * low + w))
            self.check[(bank, row, colhi)] = check

    def check_byte(self, word):
        """Mostly the code of the word, sometimes one or two bits off, or poisoned."""
        roll = self.rng.random()
        if roll < 0.80:
            return encode(word)
        if roll < 0.90:
            return encode(word) ^ (1 << self.rng.randrange(8))
        if roll < 0.96:
            first, second = self.rng.sample(range(8), 2)
            return encode(word) ^ (1 << first) ^ (1 << second)
        return encode(word, poison=True)

    def check_byte_of(self, bank, row, col, word):
        piece = self.check[(bank, row, col >> 3)]
        return (piece >> (8 * (8 * (col & 7) + word))) & 0xFF


class Bench:
    def __init__(self, dut, seed, ratio, rl, ecc_en, wr_rate=0.15):
        self.dut = dut
        self.rng = random.Random(seed)
        self.ratio_code, self.cycles = RATIOS[ratio]
        self.rl = rl
        self.ecc_en = ecc_en
        self.wr_rate = wr_rate
        self.cycle = 0
        self.phy = {}
        self.expect = {}
        self.last_cas = -100
        self.last_wr = -100
        self.line_group = {}
        # live counts as the counters should hold them, and snapshots waiting to be read
        self.live = dict.fromkeys(
            ["corrected", "uncorrectable", "check_rds", "cache_hits", "check_wrs"], 0)
        self.totals = dict(self.live)
        self.snapshots = {}
        self.stats = dict.fromkeys(
            ["data_rds", "check_rds", "check_wrs", "mrrs", "evictions", "error_lines",
             "corrected_lines", "flushes", "wr_not_ready", "snapshots", "clears"], 0)
        groups = set()
        while len(groups) < 24:
            groups.add((self.rng.randrange(16), self.rng.randrange(4), self.rng.randrange(7)))
        self.groups = sorted(groups)
        self.device = Device(self.rng, self.groups)

    # ------------------------------------------------------------------ setup
    def drive_idle(self):
        dut = self.dut
        dut.ecc_en.value = int(self.ecc_en)
        dut.ratio.value = self.ratio_code
        dut.rl.value = self.rl
        dut.wl.value = 4
        for name in ("flush", "snapshot", "counter_clear", "slot_valid", "slot_cmd", "slot_bank",
                     "slot_row", "slot_col", "slot_port", "slot_ptag", "slot_rb_line",
                     "slot_check", "slot_fill", "slot_hit", "slot_line", "slot_need",
                     "check_wr_enable", "check_wr_data", "phy_rddata_valid", "phy_rddata"):
            getattr(self.dut, name).value = 0

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start())
        self.drive_idle()
        dut.rst_ni.value = 0
        for _ in range(3):
            await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        await FallingEdge(dut.clk_i)

    # ------------------------------------------------------------------ commands
    def cached_groups(self):
        return {group: line for line, group in self.line_group.items()}

    def count(self, name, value):
        self.live[name] += value
        self.totals[name] += value

    def schedule_read(self, piece, expect=None):
        lane = PIECE_BITS // self.cycles
        for g in range(self.cycles):
            self.phy[self.cycle + self.rl + g] = (piece >> (lane * g)) & ((1 << lane) - 1)
        if expect is not None:
            done = self.cycle + self.rl + self.cycles - 1 + (1 if self.ecc_en else 0)
            self.expect[done] = expect

    def data_rd(self, bank, row, col, line, slot):
        rng = self.rng
        stored = self.device.data[(bank, row, col)]
        raw = []
        for word in stored:
            roll = rng.random()
            flips = 0 if roll < 0.7 else 1 if roll < 0.9 else 2
            raw.append(flip_bits(word, rng, flips))
        need = rng.randrange(1, 256)
        fill = rng.random() < 0.2
        hit = rng.random() < 0.5
        owner = (rng.randrange(8), rng.randrange(64), rng.randrange(64))

        expect = {"owner": owner, "raw": piece_of(raw), "words": None, "error": False, "bad": 0,
                  "corrected": 0, "uncorrectable": 0, "log": None,
                  "merge": int(fill and self.ecc_en)}
        if self.ecc_en:
            results = [decode(raw[w], self.device.check_byte_of(bank, row, col, w))
                       for w in range(8)]
            expect["words"] = results
            bad = [w for w in range(8) if need >> w & 1 and results[w][1] == UNCORRECTABLE]
            fixed = [w for w in range(8)
                     if need >> w & 1 and results[w][1] not in (CLEAN, UNCORRECTABLE)]
            expect["error"] = bool(bad)
            expect["bad"] = sum(1 << w for w in bad)
            expect["corrected"] = len(fixed)
            expect["uncorrectable"] = len(bad)
            if bad or fixed:
                word = bad[0] if bad else fixed[0]
                expect["log"] = (row, bank, col, word, results[word][2], bool(bad), fill)
            self.count("cache_hits", int(hit))
            self.stats["error_lines"] += int(bool(bad))
            self.stats["corrected_lines"] += int(bool(fixed))
        self.schedule_read(piece_of(raw), expect)
        self.stats["data_rds"] += 1
        return {"cmd": CMD_RD, "bank": bank, "row": row, "col": col, "owner": owner,
                "check": 0, "fill": int(fill), "hit": int(hit), "line": line, "need": need,
                "slot": slot}

    def check_rd(self, group, slot):
        bank, row, colhi = group
        self.schedule_read(self.device.check[group])
        self.stats["check_rds"] += 1
        if self.ecc_en:
            self.count("check_rds", 1)
        return {"cmd": CMD_RD, "bank": bank, "row": row, "col": 56 + colhi, "check": 1,
                "group": group, "slot": slot, "line": self.rng.randrange(LINES)}

    def check_wr(self, group, slot):
        rng = self.rng
        bank, row, colhi = group
        enable = 0
        data = rng.getrandbits(PIECE_BITS)
        piece = self.device.check[group]
        for low in rng.sample(range(8), rng.randrange(1, 4)):
            col = (colhi << 3) | low
            for w in range(8):
                if rng.random() < 0.6:
                    byte = 8 * low + w
                    value = self.device.check_byte(self.device.data[(bank, row, col)][w])
                    enable |= 1 << byte
                    data = (data & ~(0xFF << (8 * byte))) | (value << (8 * byte))
                    piece = (piece & ~(0xFF << (8 * byte))) | (value << (8 * byte))
        if self.ecc_en:
            self.device.check[group] = piece
            self.count("check_wrs", 1)
        self.stats["check_wrs"] += 1
        return {"cmd": CMD_WR, "bank": bank, "row": row, "col": 56 + colhi, "check": 1,
                "enable": enable, "data": data, "slot": slot}

    def mrr(self, slot):
        self.schedule_read(self.rng.getrandbits(PIECE_BITS))
        self.stats["mrrs"] += 1
        return {"cmd": CMD_MRR, "bank": 0, "row": 0, "col": 0, "slot": slot}

    def choose(self, allow_wr):
        """The CAS of this cycle, or None."""
        rng = self.rng
        dut = self.dut
        if self.cycle - self.last_cas < self.cycles or rng.random() < 0.3:
            return None
        slot = rng.randrange(2)
        cached = self.cached_groups()
        roll = rng.random()
        read_ok = self.cycle - self.last_wr >= self.cycles + 2
        if roll < self.wr_rate and allow_wr:
            if not int(dut.check_wr_ready.value):
                self.stats["wr_not_ready"] += 1
                return None
            return self.check_wr(rng.choice(self.groups), slot)
        if not read_ok:
            return None
        if rng.random() < 0.06:
            return self.mrr(slot)
        if not self.ecc_en:
            group = rng.choice(self.groups)
            col = (group[2] << 3) | rng.randrange(8)
            return self.data_rd(group[0], group[1], col, rng.randrange(LINES), slot)
        if cached and rng.random() < 0.7:
            group = rng.choice(sorted(cached))
            col = (group[2] << 3) | rng.randrange(8)
            return self.data_rd(group[0], group[1], col, cached[group], slot)
        if int(dut.alloc_ready.value):
            return self.check_rd(rng.choice(self.groups), slot)
        return None

    def drive(self, cmd, flush, snapshot, clear=False):
        dut = self.dut
        rng = self.rng
        fields = {name: [0, 0] for name in (
            "valid", "cmd", "bank", "row", "col", "port", "ptag", "rb_line", "check", "fill",
            "hit", "line", "need")}
        # the other slot carries a row command now and then
        other = rng.randrange(2)
        if rng.random() < 0.3:
            fields["valid"][other] = 1
            fields["cmd"][other] = rng.choice([CMD_ACT, CMD_PRE])
            fields["bank"][other] = rng.randrange(16)
            fields["row"][other] = rng.randrange(4)
        if not self.ecc_en:
            # with ecc off the ecc fields must not matter
            for k in range(2):
                fields["check"][k] = rng.randrange(2)
                fields["fill"][k] = rng.randrange(2)
                fields["hit"][k] = rng.randrange(2)
                fields["line"][k] = rng.randrange(LINES)
                fields["need"][k] = rng.randrange(256)
        enable = data = 0
        if cmd is not None:
            k = cmd["slot"]
            for name in ("valid", "cmd", "bank", "row", "col", "port", "ptag", "rb_line",
                         "check", "fill", "hit", "line", "need"):
                fields[name][k] = 0
            fields["valid"][k] = 1
            for name in ("cmd", "bank", "row", "col"):
                fields[name][k] = cmd[name]
            if "owner" in cmd:
                fields["port"][k], fields["ptag"][k], fields["rb_line"][k] = cmd["owner"]
            for name in ("check", "fill", "hit", "line", "need"):
                if name in cmd:
                    fields[name][k] = cmd[name]
            if cmd["cmd"] == CMD_WR:
                enable, data = cmd["enable"], cmd["data"]
            if not self.ecc_en:
                fields["check"][k] = rng.randrange(2)
            if k == 1 and fields["valid"][0] and fields["cmd"][0] in (CMD_RD, CMD_WR, CMD_MRR):
                fields["valid"][0] = 0
        widths = {"valid": 1, "cmd": 4, "bank": 4, "row": 18, "col": 6, "port": 3, "ptag": 6,
                  "rb_line": 6, "check": 1, "fill": 1, "hit": 1, "line": 4, "need": 8}
        for name, values in fields.items():
            getattr(dut, f"slot_{name}").value = values[0] | (values[1] << widths[name])
        dut.check_wr_enable.value = enable
        dut.check_wr_data.value = data
        dut.flush.value = int(flush)
        dut.snapshot.value = int(snapshot)
        dut.counter_clear.value = int(clear)
        group = self.phy.pop(self.cycle, None)
        dut.phy_rddata_valid.value = int(group is not None)
        dut.phy_rddata.value = group if group is not None else self.rng.getrandbits(256)

    # ------------------------------------------------------------------ checks
    def check_outputs(self, cmd):
        dut = self.dut
        if cmd is not None and cmd.get("group") is not None and self.ecc_en:
            assert int(dut.alloc_valid.value)
            line = int(dut.alloc_line.value)
            old = self.line_group.get(line)
            if old is not None and old != cmd["group"]:
                self.stats["evictions"] += 1
            held = self.cached_groups().get(cmd["group"])
            assert held is None or held == line, "a check rd of a held group took another line"
            self.line_group[line] = cmd["group"]

        expect = self.expect.pop(self.cycle, None)
        valid = int(dut.fill_valid.value)
        assert valid == (expect is not None), f"cycle {self.cycle}: fill_valid {valid}"
        if expect is None:
            assert int(dut.event_corrected.value) == 0
            assert int(dut.event_uncorrectable.value) == 0
            assert int(dut.event_log.value) == 0
            return
        self.count("corrected", expect["corrected"])
        self.count("uncorrectable", expect["uncorrectable"])
        owner = (int(dut.fill_port.value), int(dut.fill_ptag.value), int(dut.fill_rb_line.value))
        assert owner == expect["owner"], f"cycle {self.cycle}: owner {owner}"
        merge = int(dut.fill_merge.value)
        assert merge == expect["merge"], f"cycle {self.cycle}: fill bit {merge}"
        data = int(dut.fill_data.value)
        if expect["words"] is None:
            assert data == expect["raw"], f"cycle {self.cycle}: data changed with ecc off"
        else:
            for w, (word, status, _) in enumerate(expect["words"]):
                if status != UNCORRECTABLE:
                    got = (data >> (64 * w)) & WORD_MASK
                    assert got == word, f"cycle {self.cycle}: word {w} {got:#x} != {word:#x}"
        assert int(dut.fill_error.value) == int(expect["error"]), f"cycle {self.cycle}: error"
        assert int(dut.fill_bad.value) == expect["bad"], f"cycle {self.cycle}: uncorrectable words"
        assert int(dut.event_corrected.value) == expect["corrected"]
        assert int(dut.event_uncorrectable.value) == expect["uncorrectable"]
        assert int(dut.event_log.value) == int(expect["log"] is not None)
        if expect["log"] is not None:
            got = (int(dut.log_row.value), int(dut.log_bank.value), int(dut.log_col.value),
                   int(dut.log_word.value), int(dut.log_syndrome.value),
                   bool(int(dut.log_uncorrectable.value)), bool(int(dut.log_fill.value)))
            assert got == expect["log"], f"cycle {self.cycle}: log {got} != {expect['log']}"

    # ------------------------------------------------------------------ run
    async def step(self, cmd, flush=False, snapshot=False, clear=False):
        """One cycle: drive, check the outputs, and keep the counters' model."""
        dut = self.dut
        self.drive(cmd, flush, snapshot, clear)
        if cmd is not None:
            self.last_cas = self.cycle
            if cmd["cmd"] == CMD_WR:
                self.last_wr = self.cycle
        if flush:
            self.line_group = {}
            self.stats["flushes"] += 1
        await Timer(1, unit="ns")
        self.check_outputs(cmd)

        # a snapshot is read from the second cycle after its pulse and takes the events of
        # its own cycle, a clear drops them
        expected = self.snapshots.pop(self.cycle, None)
        if expected is not None:
            got = {name: int(getattr(dut, f"cnt_{name}").value) for name in self.live}
            assert got == expected, f"cycle {self.cycle}: counters {got} != {expected}"
        if snapshot:
            self.snapshots[self.cycle + 2] = dict(self.live)
            self.stats["snapshots"] += 1
        if clear:
            self.live = dict.fromkeys(self.live, 0)
            self.stats["clears"] += 1
        await FallingEdge(dut.clk_i)
        self.cycle += 1

    async def run(self, cycles):
        rng = self.rng
        for _ in range(cycles):
            cmd = self.choose(allow_wr=True)
            is_rd = cmd is not None and cmd["cmd"] == CMD_RD
            flush = not is_rd and self.ecc_en and rng.random() < 0.004
            await self.step(cmd, flush, snapshot=rng.random() < 0.02,
                            clear=rng.random() < 0.004)

    async def drain_and_count(self):
        while self.phy or self.expect:
            await self.step(None)
        await self.step(None, snapshot=True)
        while self.snapshots:
            await self.step(None)
        self.dut._log.info("stats %s totals %s", self.stats, self.totals)


async def run_case(dut, seed, ratio, rl, ecc_en, cycles=3000, wr_rate=0.15):
    bench = Bench(dut, seed, ratio, rl, ecc_en, wr_rate)
    await bench.start()
    await bench.run(cycles)
    await bench.drain_and_count()
    return bench.stats


@cocotb.test()
async def decode_at_ratio_16(dut):
    """Data RDs, check RDs, check WRs and MRRs at 16 beats a cycle."""
    stats = await run_case(dut, 11, 16, 12, True)
    assert stats["error_lines"] > 10 and stats["corrected_lines"] > 10
    assert stats["evictions"] > 10 and stats["check_wrs"] > 50


@cocotb.test()
async def decode_at_ratios_8_and_4(dut):
    """The same at 8 and 4 beats a cycle, with short and long read latencies."""
    for seed, ratio, rl in ((21, 8, 6), (22, 4, 20), (23, 8, 31)):
        stats = await run_case(dut, seed, ratio, rl, True, cycles=2000)
        assert stats["data_rds"] > 50 and stats["error_lines"] > 2


@cocotb.test()
async def check_wr_backlog(dut):
    """Check WRs queued behind a long read latency fill the payload FIFO to its ready limit."""
    stats = await run_case(dut, 31, 16, 40, True, cycles=2000, wr_rate=0.9)
    assert stats["wr_not_ready"] > 0


@cocotb.test()
async def bypass_with_ecc_off(dut):
    """With ECC off the ECC fields of the slots change nothing: the line leaves in the cycle of
    its last read data, unchanged and without error, and no event is counted."""
    for seed, ratio, rl in ((41, 16, 12), (42, 4, 9)):
        stats = await run_case(dut, seed, ratio, rl, False, cycles=1500)
        assert stats["data_rds"] > 50 and stats["check_wrs"] > 20
