import cocotb
import pyuvm

from model.burst import Ax
from model.device import ACT, PRE, PREA, RD, REFAB, WR
from review_tests import DirectedTest, beats_for

# cycles allowed from the end of the idle time to the PRE on the slots
SLACK = 6

# banks with a stream of row hits, every other bank gets one access
STREAM_BANK = 0
STREAM_HITS = 8


def open_rows(log, bank):
    """Every row opened in `bank` as [ACT cycle, CAS cycles, (CAS kinds), close cycle]."""
    rows = []
    current = None
    for cycle, _, command in log:
        closes = command.cmd in (PREA, REFAB) or (command.cmd == PRE and command.bank == bank)
        if closes:
            if current is not None:
                current[3] = cycle
                rows.append(current)
                current = None
        elif command.bank != bank:
            continue
        elif command.cmd == ACT:
            current = [cycle, [], [], None]
        elif command.cmd in (RD, WR) and current is not None:
            current[1].append(cycle)
            current[2].append(command.cmd)
    if current is not None:
        rows.append(current)
    return rows


class PageTest(DirectedTest):
    """One access to every bank of every channel, staggered, and a stream of row hits to one
    bank. Refresh is off, so every PRE comes from the page policy."""

    max_cycles = 40_000
    policy = 2
    timeout = 16
    timeout_min = 4
    timeout_max = 64
    # idle cycles watched after the last access
    tail = 600
    strict = False

    def settings(self):
        settings = super().settings()
        settings.fields["REF_CTRL"] = {"enable": 0}
        settings.fields["SCHED_PAGE"] = {
            "page_policy": self.policy, "page_timeout": self.timeout,
            "page_timeout_min": self.timeout_min, "page_timeout_max": self.timeout_max}
        return settings

    def stream_gap(self):
        return max(self.timeout // 2, 2)

    async def body(self):
        env = self.env
        amap = self.cfg.address_map()
        ports = self.cfg.num_ports
        tasks = []
        for channel in range(self.cfg.num_channels):
            row = self.rng.randrange(1 << 12)
            for hit in range(STREAM_HITS):
                ax = Ax(id=1, addr=amap.to_addr(channel, STREAM_BANK, row, hit), len=1, size=5)
                tasks.append(cocotb.start_soon(self.later(
                    hit * self.stream_gap(), env.agent(channel % ports).read(ax))))
            for bank in range(16):
                if bank == STREAM_BANK:
                    continue
                row = self.rng.randrange(1 << 12)
                ax = Ax(id=2 + bank % 4, addr=amap.to_addr(channel, bank, row,
                                                          self.rng.randrange(64)),
                        len=1, size=5)
                agent = env.agent((channel + bank) % ports)
                start = 9 * bank + 3 * channel
                if bank % 2:
                    access = agent.read(ax)
                else:
                    access = agent.write(ax, beats_for(self.rng))
                tasks.append(cocotb.start_soon(self.later(start, access)))
        for task in tasks:
            await task
        await env.clocks(self.tail)
        for channel in range(self.cfg.num_channels):
            log = env.commands[channel]
            now = env.phys[channel].cycle
            for bank in range(16):
                rows = open_rows(log, bank)
                assert rows, f"channel {channel} bank {bank}: no ACT"
                for act, cases, kinds, close in rows:
                    assert cases, f"channel {channel} bank {bank}: ACT in cycle {act} " \
                        f"closed in cycle {close} without a CAS"
                    self.check_row(channel, bank, act, cases, kinds, close, now)
        self.check_stream()

    def check_row(self, channel, bank, act, cases, kinds, close, now):
        raise NotImplementedError

    def check_stream(self):
        pass

    def earliest_close(self, act, cases, kinds):
        """Earliest PRE that the active timing set allows after the row's commands."""
        timing = self.cfg.timing[0]
        burst = 32 // timing.ratio
        bound = act + timing.t_ras
        for cycle, kind in zip(cases, kinds):
            if kind == RD:
                bound = max(bound, cycle + timing.t_rtp)
            else:
                bound = max(bound, cycle + timing.wl + burst + timing.t_wr)
        return bound

    def check_idle(self, channel, bank, act, cases, kinds, close, now, low, high):
        """The row closes no earlier than `low` idle cycles and no later than `high` idle cycles
        after its last CAS, or SLACK cycles after the timing set first allows the PRE if that
        is later. Unless `strict` is set, the idle time before the close is counted from the
        ACT or the last row hit, because the specification does not say whether the first
        CAS after the ACT restarts it."""
        where = f"channel {channel} bank {bank} row opened in cycle {act}"
        start = max(cases) if self.strict else max([act] + cases[1:])
        latest = max(cases[-1] + high, self.earliest_close(act, cases, kinds)) + SLACK
        if close is None:
            assert now <= latest, \
                f"{where}: still open in cycle {now}, last CAS in cycle {cases[-1]}, " \
                f"expected closed by cycle {latest}"
            return
        assert close - start >= low, \
            f"{where}: closed in cycle {close}, {close - start} idle cycles after cycle " \
            f"{start}, CAS in cycles {cases}, at least {low} expected"
        assert close <= latest, \
            f"{where}: closed in cycle {close}, CAS in cycles {cases}, expected closed by " \
            f"cycle {latest}"

    def stream_hits(self):
        """CAS count of the longest-lived row of the stream bank in every channel."""
        hits = []
        for channel in range(self.cfg.num_channels):
            rows = open_rows(self.env.commands[channel], STREAM_BANK)
            hits.append(max(len(cases) for _, cases, _, _ in rows))
        return hits


@pyuvm.test()
class PageTimeout(PageTest):
    """Adaptive policy with PAGE_TIMEOUT_MAX lowered to PAGE_TIMEOUT: every row closes at
    most that many idle cycles after its last access, within SLACK, and no earlier than
    PAGE_TIMEOUT_MIN."""

    timeout = 16
    timeout_min = 4
    timeout_max = 16

    def check_row(self, channel, bank, act, cases, kinds, close, now):
        self.check_idle(channel, bank, act, cases, kinds, close, now, self.timeout_min,
                        self.timeout_max)

    def check_stream(self):
        hits = self.stream_hits()
        assert min(hits) == STREAM_HITS, \
            f"row-hit stream split over several ACTs, CAS per row {hits}"


@pyuvm.test()
class PageTimeoutShort(PageTimeout):
    timeout = 24
    timeout_min = 24
    timeout_max = 24


@pyuvm.test()
class PageTimeoutLong(PageTimeout):
    timeout = 200
    timeout_min = 200
    timeout_max = 200


@pyuvm.test()
class PageClosed(PageTest):
    """Closed policy: a row with no pending hit is closed as soon as the timing set allows."""

    policy = 1

    def check_row(self, channel, bank, act, cases, kinds, close, now):
        where = f"channel {channel} bank {bank} row opened in cycle {act}"
        earliest = self.earliest_close(act, cases, kinds)
        assert close is not None, f"{where}: still open in cycle {now}, closed policy"
        assert close <= earliest + SLACK, \
            f"{where}: closed in cycle {close}, timing set allows cycle {earliest}"


@pyuvm.test()
class PageOpen(PageTest):
    """Open policy: no row is closed without a conflict or a refresh."""

    policy = 0
    tail = 2000

    def check_row(self, channel, bank, act, cases, kinds, close, now):
        assert close is None, \
            f"channel {channel} bank {bank}: row opened in cycle {act} closed in cycle " \
            f"{close} with no conflict, open policy"

    def check_stream(self):
        hits = self.stream_hits()
        assert min(hits) == STREAM_HITS, f"open policy, CAS per row of the stream bank {hits}"


@pyuvm.test()
class PageAdaptive(PageTest):
    """Adaptive policy at the reset values. A bank's first row, with one access and no
    history, closes after PAGE_TIMEOUT idle cycles, and every close falls between
    PAGE_TIMEOUT_MIN and PAGE_TIMEOUT_MAX."""

    rounds = 3

    async def body(self):
        for _ in range(self.rounds):
            await super().body()

    def check_row(self, channel, bank, act, cases, kinds, close, now):
        first = open_rows(self.env.commands[channel], bank)[0][0] == act
        if first and bank != STREAM_BANK:
            low, high = self.timeout, self.timeout
        else:
            low, high = self.timeout_min, self.timeout_max
        self.check_idle(channel, bank, act, cases, kinds, close, now, low, high)


@pyuvm.test()
class PageIdleFromCas(PageAdaptive):
    """As PageAdaptive, with the idle time counted from every CAS, the first one included."""

    strict = True
