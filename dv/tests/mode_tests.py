import random
from bisect import bisect_right

import cocotb
import pyuvm

from env.base_test import YdmTest
from env.sequences import play, read_item, write_item
from model.burst import Ax
from model.refresh_debt import urgent_threshold
from progress_audit import ProgressAudit, oldest_urgent_bound
from review_tests import EventLog

# cycles from an AR or AW handshake until its piece can be in a channel queue
INTAKE = 6


def count_upto(cycles, cycle):
    return bisect_right(cycles, cycle)


class SchedTest(YdmTest):
    def piece_address(self, banks, col=None):
        return self.cfg.address_map().to_addr(
            0, self.rng.choice(banks), self.rng.randrange(1 << 12),
            self.rng.randrange(64) if col is None else col)

    def piece_reads(self, count, banks):
        return [read_item(Ax(id=index % 4, addr=self.piece_address(banks), len=1, size=5))
                for index in range(count)]

    def piece_writes(self, count, banks):
        return [write_item(self.rng, Ax(id=index % 4, addr=self.piece_address(banks, index % 64),
                                        len=1, size=5))
                for index in range(count)]


@pyuvm.test()
class WriteWatermarks(SchedTest):
    """Port 0 keeps eligible reads queued on channel 0 while port 1 sends writes to other
    banks, with the age cap at its largest so that nothing turns urgent. Fewer writes than
    WR_HIGH_WM must wait for the reads to run out. A larger set must start write mode only
    at WR_HIGH_WM, and every write mode that starts with reads still queued must last at
    least MIN_BATCH writes and end no higher than WR_LOW_WM."""

    max_cycles = 60_000
    high = 12
    low = 4
    batch = 6
    # slack on the queue counts taken from outside the controller
    margin = 2

    def settings(self):
        settings = super().settings()
        settings.fields["SCHED_WM"] = {"wr_high_wm": self.high, "wr_low_wm": self.low,
                                       "min_batch": self.batch}
        settings.fields["SCHED_AGE"] = {"age_cap": 4095}
        settings.fields["REF_CTRL"] = {"enable": 1, "per_bank": 1, "postpone_limit": 32,
                                       "pullin_limit": 0}
        return settings

    async def phase(self, reads, writes, write_delay):
        env = self.env
        log = EventLog(env)
        start = env.phys[0].cycle
        streaming = cocotb.start_soon(play(env, {0: self.piece_reads(reads, range(8))}))
        await env.clocks(write_delay)
        await play(env, {1: self.piece_writes(writes, list(range(8, 16)))})
        await streaming
        commands = [(cycle, cmd.name) for cycle, _, cmd in env.commands[0]
                    if cycle >= start and cmd.name in ("RD", "WR")]
        return log, commands

    def queued_reads(self, log, commands, cycle):
        accepted = count_upto(sorted(log.cycles("ar", port=0)), cycle - INTAKE)
        issued = sum(1 for c, name in commands if name == "RD" and c < cycle)
        return accepted - issued

    def batches(self, commands):
        """(first WR cycle, WR count, cycle of the RD that ends it) of every write mode."""
        found = []
        for index, (cycle, name) in enumerate(commands):
            if name != "WR" or (index and commands[index - 1][1] == "WR"):
                continue
            end = next((c for c, n in commands[index:] if n == "RD"), None)
            count = sum(1 for c, n in commands[index:] if n == "WR" and (end is None or c < end))
            found.append((cycle, count, end))
        return found

    async def body(self):
        env = self.env

        # below the high watermark
        log, commands = await self.phase(400, self.high - 4, 150)
        aw = sorted(log.cycles("aw", port=1))
        for first, count, end in self.batches(commands):
            waiting = self.queued_reads(log, commands, first)
            assert waiting <= self.margin, \
                f"write mode in cycle {first} with {count_upto(aw, first)} writes accepted, " \
                f"below WR_HIGH_WM {self.high}, and about {waiting} reads queued"

        # past the high watermark
        log, commands = await self.phase(500, 3 * self.high, 150)
        aw = sorted(log.cycles("aw", port=1))
        b = sorted(log.cycles("b", port=1))
        checked = 0
        for first, count, end in self.batches(commands):
            if self.queued_reads(log, commands, first) <= self.margin:
                continue
            issued = sum(1 for c, n in commands if n == "WR" and c < first)
            at_most = count_upto(aw, first) - issued
            assert at_most >= self.high, \
                f"write mode in cycle {first} with at most {at_most} writes queued, " \
                f"WR_HIGH_WM {self.high}"
            if end is None:
                continue
            checked += 1
            assert count >= self.batch, \
                f"write mode from cycle {first} to {end} issued {count} writes, " \
                f"MIN_BATCH {self.batch}"
            at_least = count_upto(b, end - INTAKE) - issued - count
            assert at_least <= self.low + self.margin, \
                f"write mode ended in cycle {end} with at least {at_least} writes queued, " \
                f"WR_LOW_WM {self.low}"
        assert checked, "no write mode started with reads queued"


class QosPriority(SchedTest):
    """Ports 0 and 1 each keep a backlog of row-hit reads to channel 0 with aging off. The
    share of the R bursts of port 1 while both ports have a backlog shows the arbiter's
    order."""

    max_cycles = 60_000
    qos = (15, 0)
    reads = 300

    def settings(self):
        settings = super().settings()
        for port in range(settings.num_ports):
            settings.ports[port] = {"age_limit": 0}
        return settings

    async def body(self):
        env = self.env
        log = EventLog(env)
        per_port = {}
        for port, qos in enumerate(self.qos):
            # bursts of four row hits in banks of the port's own, so that more pieces wait
            # than the testbench's 32 bursts in flight and they leave the queue in about
            # arrival order
            amap = self.cfg.address_map()
            banks = range(8 * port, 8 * port + 8)
            rows = {bank: self.rng.randrange(1 << 12) for bank in banks}
            per_port[port] = [
                read_item(Ax(id=4 * port + index % 4, addr=amap.to_addr(
                    0, banks[index % 8], rows[banks[index % 8]], 4 * ((index // 8) % 16)),
                    len=7, size=5, qos=qos))
                for index in range(self.reads)]
        await play(env, per_port)
        events = [e for e in log.events if e.kind == "r" and e.fields["last"]]
        start = min(e.cycle for e in log.events if e.kind == "ar") + 200
        end = min(max(e.cycle for e in events if e.port == port) for port in (0, 1)) - 200
        window = [e for e in events if start <= e.cycle <= end]
        share = sum(1 for e in window if e.port == 1) / max(len(window), 1)
        self.logger.info(f"port 1 share of {len(window)} reads returned in cycles {start} to "
                         f"{end}: {share:.2f}")
        assert len(window) >= 100, f"only {len(window)} reads in the window"
        self.check_share(share)


@pyuvm.test()
class QosHighFirst(QosPriority):
    def check_share(self, share):
        assert share <= 0.1, f"QoS 0 port took {share:.0%} of the reads next to a QoS 15 port"


@pyuvm.test()
class QosEqual(QosPriority):
    qos = (7, 7)

    def check_share(self, share):
        assert 0.3 <= share <= 0.7, f"port 1 took {share:.0%} of the reads at equal QoS"


class KeptRowWatch:
    """Watches the commands of channel 0 for rows opened for the queue of the other mode
    and holds each to the specification's kept-row bound: its RD or WR within B cycles of
    its ACT, the cycles counted as for the oldest urgent entry (Scheduler, "Rows").

    The queue that an ACT serves is known when every queued piece of its bank and row is
    of one kind. The mode in force at the ACT is that of the last CAS before it, and the
    ACT counts as made for the other queue only when a CAS of that mode also follows it
    before the first CAS of the other kind, so that a mode entered with no CAS yet is
    never taken for the one before it. Cycles in which some piece may be urgent (queued
    for AGE_CAP cycles since its handshake and not seen to leave) are not counted, nor
    those in which the debt counted from the commands is at the urgent threshold less one,
    and a refresh issued at that debt adds tRPab + tRFCab."""

    def __init__(self, env, audit, bound, age_cap, urgent, cost):
        self.env = env
        self.audit = audit
        self.bound = bound
        self.age_cap = age_cap
        self.urgent = urgent
        self.cost = cost
        self.amap = env.settings.address_map()
        self.open_row = [None] * 16
        self.written = set()
        self.last_cas = None
        self.rows = {}
        self.checked = []
        self.unclassified = 0
        self.outstanding = []
        self.seen = 0
        self.cycle = None
        env.phys[0].listeners.append(self.command)

    def queued_kinds(self, bank, row):
        kinds = set()
        for burst in self.outstanding:
            for piece in burst.pieces:
                if piece.key[0] == bank and piece.key[1] == row and not self.left(burst, piece):
                    kinds.add("RD" if burst.kind == "ar" else "WR")
        return kinds

    def left(self, burst, piece):
        if burst.kind == "ar":
            return burst.answered is not None
        return piece.key in self.written

    def command(self, cycle, slot, cmd):
        name = cmd.name
        bank = cmd.bank
        if name == "ACT":
            self.open_row[bank] = cmd.row
            kinds = self.queued_kinds(bank, cmd.row)
            if len(kinds) != 1 or self.last_cas is None:
                self.unclassified += 1
                return
            kind = kinds.pop()
            self.rows[bank] = {"act": cycle, "bank": bank, "row": cmd.row, "queue": kind,
                               "mode": self.last_cas, "confirmed": kind == self.last_cas,
                               "counted": 0, "allowance": 0}
        elif name in ("RD", "WR"):
            if name == "WR":
                self.written.add((bank, self.open_row[bank], cmd.col))
            self.last_cas = name
            for other, row in list(self.rows.items()):
                if other == bank:
                    row["cas"] = cycle
                    row["cas_kind"] = name
                    if row["queue"] != row["mode"] and row["confirmed"]:
                        self.checked.append(row)
                    del self.rows[other]
                elif not row["confirmed"]:
                    if name == row["mode"]:
                        row["confirmed"] = True
                    else:
                        del self.rows[other]
        elif name in ("PRE", "REFPB"):
            self.rows.pop(bank, None)
        elif name in ("PREA", "REFAB"):
            self.rows.clear()
        if name in ("REFPB", "REFAB"):
            debt = self.env.debts[0].debt
            paid = 1 if name == "REFPB" else 16
            if debt is not None and debt + paid >= self.urgent - 1:
                for row in self.rows.values():
                    row["allowance"] += self.cost

    def may_be_urgent(self, cycle):
        bursts = self.audit.bursts
        while self.seen < len(bursts):
            self.outstanding.append(bursts[self.seen])
            self.seen += 1
        self.outstanding = [b for b in self.outstanding
                            if not all(self.left(b, p) for p in b.pieces)]
        return any(b.handshake + self.age_cap <= cycle for b in self.outstanding)

    def step(self, cycle):
        debt = self.env.debts[0].debt
        stopped = self.may_be_urgent(cycle) or (debt is not None and debt >= self.urgent - 1)
        for row in self.rows.values():
            if row["queue"] == row["mode"] or not row["confirmed"]:
                continue
            if not stopped:
                row["counted"] += 1
            if row["counted"] > self.bound + row["allowance"]:
                self.env.fail(
                    f"row {row['row']:#x} of bank {row['bank']} opened in cycle {row['act']} "
                    f"in {row['mode']} mode for the queue of {row['queue']}s has had no CAS "
                    f"for {row['counted']} counted cycles, bound B {self.bound} plus "
                    f"{row['allowance']} for urgent refreshes")


@pyuvm.test()
class KeptRowBound(SchedTest):
    """Both ports send INCR bursts of 1 to 16 full beats over 256 KB of channel 0, one in
    five a write, with the reads mostly on a pool of hot blocks and every write on blocks
    that no other write uses. The watermarks (24 and 22) and a MIN_BATCH of 1 make short
    write modes with rows opened for the write queue while reads run. Every row opened for
    the queue of the other mode must have its RD or WR within B of its ACT, with B from the
    specification's formula and the programmed settings (192 cycles at point 0)."""

    max_cycles = 40_000
    traffic_cycles = 10_000
    space = 256 << 10
    expected_bound = 192
    write_share = 0.2
    hot_blocks = 48

    def figures_name(self):
        return "test_modes_kept_row_bound"

    def settings(self):
        settings = super().settings()
        settings.fields["SCHED_WM"] = {"wr_high_wm": 24, "wr_low_wm": 22, "min_batch": 1}
        return settings

    def bursts(self, rng, hot):
        """Endless reads and writes while self.running."""
        amap = self.cfg.address_map()
        used = set(hot)
        index = 0
        while self.running:
            beats = rng.randint(1, 16)
            count = (beats * 32 + 63) // 64
            if rng.random() < self.write_share:
                while True:
                    start = rng.randrange(0, self.space, 64)
                    blocks = [start + 64 * k for k in range(count)]
                    if (start & 0xFFF) + 32 * beats <= 0x1000 and not used & set(blocks):
                        break
                used |= set(blocks)
                item = write_item(rng, Ax(id=index % 8, addr=start, len=beats - 1, size=5))
            else:
                start = rng.choice(hot) if rng.random() < 0.8 else \
                    rng.randrange(0, self.space, 64)
                start = min(start, (start | 0xFFF) + 1 - 32 * beats)
                item = read_item(Ax(id=index % 8, addr=start, len=beats - 1, size=5))
            assert amap.to_device(start)[0] == 0
            index += 1
            yield item

    async def body(self):
        env = self.env
        timing = self.cfg.timing[self.cfg.init_point]
        bound = oldest_urgent_bound(self.cfg, self.cfg.init_point)
        assert self.expected_bound is None or bound == self.expected_bound, \
            f"precondition: B is {bound} cycles, {self.expected_bound} expected"
        audit = ProgressAudit(env, self.cfg)
        watch = KeptRowWatch(env, audit, bound, self.cfg.field_value("SCHED_AGE", "age_cap"),
                             urgent_threshold(self.cfg), timing.t_rpab + timing.t_rfcab)
        hot = [self.rng.randrange(0, self.space, 64) for _ in range(self.hot_blocks)]
        self.running = True
        for port in range(self.cfg.num_ports):
            env.agent(port).driver.limit = 16
        traffic = cocotb.start_soon(play(env, {p: self.bursts(random.Random(self.rng.random()),
                                                              hot)
                                               for p in range(self.cfg.num_ports)}))
        for _ in range(self.traffic_cycles):
            await env.clocks(1)
            watch.step(env.phys[0].cycle)
        self.running = False
        await traffic
        await env.quiesce()
        waits = [row["cas"] - row["act"] for row in watch.checked]
        figures = {"build": self.build, "bound": bound, "checked": len(watch.checked),
                   "unclassified_acts": watch.unclassified,
                   "longest_wait": max(waits, default=None)}
        env.record(self.figures_name(), **figures)
        self.logger.info(f"kept rows: {figures}")
        assert watch.checked, "precondition: no row was opened for the queue of the other mode"


@pyuvm.test()
class KeptRowBoundDrawn(KeptRowBound):
    """KeptRowBound with the watermarks, MIN_BATCH, the write share (10% to 40%) and the
    size of the hot pool drawn from the seed. B follows from the programmed settings."""

    expected_bound = None

    def figures_name(self):
        return f"test_modes_kept_row_bound_drawn_{self.build}_{self.seed}"

    def settings(self):
        settings = super().settings()
        draw = random.Random(self.seed * 15_485_863 + 3)
        depth = settings.regmap.wrq_depth
        high = draw.randint(2, depth)
        low = draw.randint(1, high - 1)
        settings.fields["SCHED_WM"] = {"wr_high_wm": high, "wr_low_wm": low,
                                       "min_batch": draw.choice((1, 2, 4, 8, 16, 32))}
        self.write_share = draw.uniform(0.1, 0.4)
        self.hot_blocks = draw.choice((8, 24, 48, 96))
        return settings

    async def body(self):
        self.logger.info(f"drawn: {self.cfg.fields['SCHED_WM']}, write share "
                         f"{self.write_share:.2f}, {self.hot_blocks} hot blocks")
        await super().body()
