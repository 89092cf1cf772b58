from math import ceil

import cocotb
import pyuvm

from env.base_test import YdmTest
from env.config import Program
from env.monitor import read_int
from env.sequences import Traffic, play, read_item, write_item
from model.burst import Ax
from model.refresh_debt import urgent_threshold
from ops_tests import (COUNT_LEAD, UPDATE_AT, debt_at, first_commands, refresh_terms, repayment,
                       switch, switch_figures)
from switch_tests import SwitchLongDrain, join_release, refreshes_running
from target_tests import TargetComparison

FULL = (1 << 32) - 1


def beats_for(rng, strobes=(FULL, FULL)):
    return [(rng.getrandbits(256), strobe) for strobe in strobes]


class EventLog:
    """Handshake cycles seen at the ports, by kind."""

    def __init__(self, env):
        self.events = []
        env.monitor.listeners.append(self.events.append)

    def cycles(self, kind, port=None, address=None):
        return [e.cycle for e in self.events
                if e.kind == kind and (port is None or e.port == port)
                and (address is None or e.fields["ax"].addr == address)]


class DirectedTest(YdmTest):
    def device_key(self, address):
        return self.cfg.address_map().to_device(address)

    def command_cycles(self, address, name):
        """Cycles of the RD or WR commands that addressed the piece of `address`."""
        channel, bank, _, col = self.device_key(address)
        return [cycle for cycle, _, command in self.env.commands[channel]
                if command.name == name and command.bank == bank and command.col == col]


@pyuvm.test()
class SameAddress(DirectedTest):
    """Forward, hold, merge, WAR and WAW on one address across ports, including reads that
    hit partially masked queued writes, while other traffic keeps the queues busy."""

    max_cycles = 150_000

    async def body(self):
        env = self.env
        ports = self.cfg.num_ports
        hot = self.blocks(6, channel=0)
        background = Traffic(self.rng, self.blocks(32), ids=4, read_share=0.7)
        noise = cocotb.start_soon(play(env, {p: background.items(30) for p in range(ports)}))
        half = 0x0000FFFF

        for round_index in range(6):
            tasks = []
            for scenario, address in enumerate(hot):
                p_a = (scenario + round_index) % ports
                p_b = (p_a + 1) % ports
                ax = Ax(id=8 + scenario, addr=address, len=1, size=5)
                gap = self.rng.randrange(6)
                a, b = env.agent(p_a), env.agent(p_b)
                if scenario == 0:
                    # forward from a full queued write
                    tasks += [cocotb.start_soon(a.write(ax, beats_for(self.rng))),
                              cocotb.start_soon(self.later(gap + 8, b.read(ax)))]
                elif scenario == 1:
                    # read needing bytes that a queued partial write lacks
                    tasks += [cocotb.start_soon(a.write(ax, beats_for(self.rng, (half, 0)))),
                              cocotb.start_soon(self.later(gap + 8, b.read(ax))),
                              cocotb.start_soon(self.later(gap + 9, a.read(ax)))]
                elif scenario == 2:
                    # full overwrites back to back, same port and across ports
                    tasks += [cocotb.start_soon(a.write(ax, beats_for(self.rng))),
                              cocotb.start_soon(a.write(ax, beats_for(self.rng))),
                              cocotb.start_soon(self.later(gap, b.write(ax, beats_for(self.rng)))),
                              cocotb.start_soon(self.later(gap + 20, b.read(ax)))]
                elif scenario == 3:
                    # write after a queued read
                    tasks += [cocotb.start_soon(b.read(ax)),
                              cocotb.start_soon(self.later(gap, a.write(
                                  ax, beats_for(self.rng, (FULL, half))))),
                              cocotb.start_soon(self.later(gap + 30, b.read(ax)))]
                elif scenario == 4:
                    # partial writes of two ports to the same bytes
                    tasks += [cocotb.start_soon(a.write(ax, beats_for(self.rng, (half, FULL)))),
                              cocotb.start_soon(self.later(gap, b.write(
                                  ax, beats_for(self.rng, (FULL, half))))),
                              cocotb.start_soon(self.later(gap + 1, a.read(ax))),
                              cocotb.start_soon(self.later(gap + 30, b.read(ax)))]
                else:
                    # narrow writes merging into one piece, then a narrow read
                    narrow = Ax(id=8 + scenario, addr=address + 4, len=3, size=2)
                    tasks += [cocotb.start_soon(a.write(narrow, [
                                  (self.rng.getrandbits(256), 0xF << (4 * (k + 1)))
                                  for k in range(4)])),
                              cocotb.start_soon(self.later(gap, b.read(
                                  Ax(id=9, addr=address + 8, len=0, size=3))))]
            for task in tasks:
                await task
        await noise
        stats = env.scoreboard.model.stats
        self.logger.info(f"reads that overlapped in-flight writes: {stats['reads_in_flight']}, "
                         f"saw them: {stats['reads_saw_in_flight']}")


@pyuvm.test()
class Dr1Window(DirectedTest):
    """A read to A timed against the issue of the only queued write to A, one cycle apart
    at a time, so that its insertion meets the scheduler's pick and issue of that write.
    The same sweep is run for a read already queued when the write arrives (its WAR bit)
    and for a read held on a partial write."""

    max_cycles = 150_000
    offsets = range(0, 28)

    async def body(self):
        env = self.env
        a, b = env.agent(0), env.agent(self.cfg.num_ports - 1)
        log = EventLog(env)
        near = 0
        for variant in ("forward", "war", "hold"):
            for offset in self.offsets:
                address = self.blocks(1, channel=0)[0]
                ax = Ax(id=1, addr=address, len=1, size=5)
                strobes = (FULL, 0xFF00FF00) if variant == "hold" else (FULL, FULL)
                if variant == "war":
                    read = cocotb.start_soon(b.read(ax))
                    write = cocotb.start_soon(self.later(offset // 2,
                                                         a.write(ax, beats_for(self.rng))))
                else:
                    write = cocotb.start_soon(a.write(ax, beats_for(self.rng, strobes)))
                    read = cocotb.start_soon(self.later(offset, b.read(ax)))
                await write
                await read
                await env.clocks(40)
                ar = log.cycles("ar", address=address)
                wr = self.command_cycles(address, "WR")
                if ar and wr and -3 <= ar[-1] - wr[-1] <= 2:
                    near += 1
        self.logger.info(f"reads with AR within the pick window of their write: {near}")
        assert near > 0, "the sweep never placed a read next to the issue of its write"


@pyuvm.test()
class Dr2Overwrite(DirectedTest):
    """Full-mask writes to A back to back, from one port and from two, at gaps of 0 to 4
    cycles, each followed by a read, so the second write merges into the first entry."""

    max_cycles = 100_000

    async def body(self):
        env = self.env
        a, b = env.agent(0), env.agent(self.cfg.num_ports - 1)
        for gap in range(5):
            for cross in (False, True):
                address = self.blocks(1, channel=0)[0]
                ax = Ax(id=2, addr=address, len=1, size=5)
                second = b if cross else a
                tasks = [cocotb.start_soon(a.write(ax, beats_for(self.rng))),
                         cocotb.start_soon(self.later(gap, second.write(ax, beats_for(self.rng)))),
                         cocotb.start_soon(self.later(gap + 1, b.read(ax))),
                         cocotb.start_soon(self.later(gap + 3, a.write(ax, beats_for(self.rng))))]
                for task in tasks:
                    await task
                await b.read(ax)
                await a.read(ax)


@pyuvm.test()
class Dr3UrgentChain(DirectedTest):
    """Read R0 to A waits on tRCD, a partial write W to A arrives behind it, and read R1 to
    A is held on W, so W becomes urgent while it cannot issue. Everything must complete."""

    max_cycles = 80_000
    stall_limit = 3000

    def settings(self):
        settings = super().settings()
        settings.fields["SCHED_AGE"] = {"age_cap": 64}
        return settings

    async def body(self):
        env = self.env
        a, b = env.agent(0), env.agent(self.cfg.num_ports - 1)
        for offset in range(1, 9):
            address = self.blocks(1, channel=0)[0]
            ax = Ax(id=3, addr=address, len=1, size=5)
            tasks = [cocotb.start_soon(b.read(ax)),
                     cocotb.start_soon(self.later(offset, a.write(
                         ax, beats_for(self.rng, (0x0F0F0F0F, 0))))),
                     cocotb.start_soon(self.later(offset + 2, b.read(ax))),
                     cocotb.start_soon(self.later(offset + 12, a.read(ax)))]
            start = env.cycle
            for task in tasks:
                await task
            assert env.cycle - start < 2000, f"offset {offset}: chain took {env.cycle - start}"


@pyuvm.test()
class Dr4InterleaveQuota(DirectedTest):
    """Port 0 returns whole bursts in AR order (interleaving disabled) with a return-buffer
    quota of two lines, and its bursts spread over every channel, so a burst that fills one
    channel's quota must not wait behind a younger burst."""

    max_cycles = 100_000
    stall_limit = 4000

    def settings(self):
        settings = super().settings()
        # channel bits lowest, so the pieces of a burst go round the channels
        settings.fields["MAP_CHAN"] = {"chan_pos0": 0, "chan_pos1": 1}
        settings.fields["MAP_ROWCOL"] = {"col_pos": 2, "row_pos": 12}
        settings.fields["MAP_BANK"] = {"bg_pos0": 8, "bg_pos1": 9, "ba_pos0": 10, "ba_pos1": 11}
        settings.fields["MAP_XOR"] = {f"xor_pos{b}": 12 + b for b in range(4)}
        settings.ports[0] = {"interleave_dis": 1, "rb_quota": 2}
        return settings

    async def body(self):
        env = self.env
        env.agent(0).backpressure(rready=0.4)
        blocks = self.blocks(40)
        items = []
        for index in range(40):
            count = self.rng.choice((2, 8, 16, 32))
            base = blocks[index] & ~0xFFF
            ax = Ax(id=index % 6, addr=base + self.rng.randrange(0, 4096 - 32 * count, 32),
                    len=count - 1, size=5)
            items.append(read_item(ax))
        others = {p: Traffic(self.rng, blocks, ids=4, read_share=0.8).items(40)
                  for p in range(1, self.cfg.num_ports)}
        await play(env, {0: items, **others})


@pyuvm.test()
class Dr5RefreshMeetsHits(DirectedTest):
    """A stream of row hits to one bank runs into a refresh of that bank that can no longer
    be postponed. The device model checks every command against the timing set and the bank
    state."""

    max_cycles = 40_000

    def settings(self):
        settings = super().settings()
        settings.fields["REF_CTRL"] = {"enable": 1, "per_bank": 1, "postpone_limit": 16,
                                       "pullin_limit": 0}
        return settings

    async def body(self):
        env = self.env
        amap = self.cfg.address_map()
        timing = self.cfg.timing[0]
        cycles = 4 * timing.t_refi
        start = env.cycle
        items = []
        for index in range(cycles // 2):
            address = amap.to_addr(0, 3, 5, index % 64)
            items.append(read_item(Ax(id=index % 4, addr=address, len=1, size=5)))
            if index % 16 == 0:
                items.append(write_item(self.rng, Ax(id=4, addr=address, len=1, size=5)))
        await play(env, {0: items})
        refreshes = [c for c, _, cmd in env.commands[0]
                     if cmd.name == "REFPB" and cmd.bank == 3 and c > start]
        assert refreshes, "bank 3 was never refreshed during the stream"


@pyuvm.test()
class ReviewChainedWrite(DirectedTest):
    """Partial write W1 to A is queued, read R needing all of A is held on it, and partial
    write W2 to A follows and is chained behind W1. R must return W1's bytes merged with the
    old data, or that and W2's bytes, never W2's bytes without W1's."""

    max_cycles = 80_000

    async def body(self):
        env = self.env
        a, b = env.agent(0), env.agent(self.cfg.num_ports - 1)
        for offset in range(0, 12):
            address = self.blocks(1, channel=0)[0]
            ax = Ax(id=4, addr=address, len=1, size=5)
            w1 = cocotb.start_soon(a.write(ax, beats_for(self.rng, (0x0000FFFF, 0))))
            await w1
            read = cocotb.start_soon(b.read(ax))
            w2 = cocotb.start_soon(self.later(offset, a.write(
                ax, beats_for(self.rng, (0x00FFFF00, 0xFFFF0000)))))
            await read
            await w2
            await b.read(ax)


@pyuvm.test()
class ReviewActCapture(DirectedTest):
    """In read mode an older write opens its row in bank 3, then a read to another row of
    bank 3 arrives. The read must not wait for the age cap behind the write's row hit."""

    max_cycles = 80_000

    def settings(self):
        settings = super().settings()
        settings.fields["SCHED_AGE"] = {"age_cap": 2048}
        return settings

    async def body(self):
        env = self.env
        amap = self.cfg.address_map()
        b_port = self.cfg.num_ports - 1
        b = env.agent(b_port)
        log = EventLog(env)
        stream = [read_item(Ax(id=k % 4, addr=amap.to_addr(0, 8 + k % 8, 2, k % 64), len=1,
                               size=5)) for k in range(600)]
        background = cocotb.start_soon(play(env, {0: stream}))
        await env.clocks(100)
        worst = 0
        for trial in range(4):
            write_address = amap.to_addr(0, 3, 10 + 2 * trial, 1)
            read_address = amap.to_addr(0, 3, 11 + 2 * trial, 1)
            write = cocotb.start_soon(b.write(Ax(id=5, addr=write_address, len=1, size=5),
                                              beats_for(self.rng)))
            await env.clocks(30)
            await b.read(Ax(id=6, addr=read_address, len=1, size=5))
            await write
            ar = log.cycles("ar", address=read_address)[-1]
            last = min(e.cycle for e in log.events
                       if e.kind == "r" and e.port == b_port and e.fields["id"] == 6
                       and e.fields["last"] and e.cycle > ar)
            worst = max(worst, last - ar)
        await background
        env.record("test_review_act_capture", read_latency_max=worst, age_cap=2048)
        assert worst < 1024, f"read behind a write's open row took {worst} cycles"


class HoldAtLimit(DirectedTest):
    """PHY holds that meet refresh debt at the postpone limit, under traffic on every port.

    The debt is counted from the command log. No update or retraining acknowledge may rise
    and no frequency request may be raised while it is at or above the limit or a refresh is
    in progress. Each acknowledge must come within UPD_WINDOW of the latest of its request,
    the end of the sequence it arrived in and the cycle after the debt fell below the limit,
    and so within UPD_WINDOW plus the stated repayment of the hold before it. The excess of
    every hold must be back at the limit by the stated cycle."""

    max_cycles = 60_000
    postpone = 16
    pullin = 4
    window = 256

    def settings(self):
        settings = super().settings()
        settings.fields["REF_CTRL"] = {"enable": 1, "per_bank": 1,
                                       "postpone_limit": self.postpone,
                                       "pullin_limit": self.pullin}
        settings.fields["PHY_UPD"] = {"upd_window": self.window}
        self.refi = settings.timing[settings.init_point].t_refi // 16
        self.sequences = []
        return settings

    def widen_phy_window(self, holds):
        """The PHY model holds each acknowledge to UPD_WINDOW alone. The specification adds
        the repayment of a hold that ends just before, so the model's window is widened by
        the longest repayment that `holds` can leave, and the test checks each request's
        own window."""
        longest = max(repayment(timing, ceil(hold / self.refi) + 1)[2]
                      for hold in holds for timing in self.cfg.timing)
        worst = max(refresh_terms(timing)["D_ref"] for timing in self.cfg.timing)
        for phy in self.env.phys:
            phy.upd_window = self.window + longest + worst + 8

    def timing_at(self, channel, cycle):
        """Timing set in force in `cycle`."""
        point = self.cfg.init_point
        for freq in self.env.phys[channel].freq_log:
            if freq["end"] is not None and freq["end"] <= cycle:
                point = freq["point"]
        return self.cfg.timing[point]

    def holds(self, channel):
        phy = self.env.phys[channel]
        found = [{"kind": g["kind"], "request": g["request"], "start": g["grant"],
                  "end": g["fall"]} for g in phy.grant_log]
        found += [{"kind": "frequency", "request": f["request"], "start": f["request"],
                   "end": f["end"]} for f in phy.freq_log if f["end"] is not None]
        return sorted(found, key=lambda hold: hold["start"])

    def below_from(self, channel, cycle):
        """First cycle from `cycle` on in which the counted debt is below the limit."""
        count = self.env.debts[channel]
        debt = count.at(cycle)
        if debt is not None and debt < self.postpone:
            return cycle
        for when, value in count.history:
            if when > cycle and value < self.postpone:
                return when
        return None

    def sequence_end(self, cycle):
        return max([cycle] + [end for begin, end in self.sequences if begin <= cycle <= end])

    def check_holds(self, channel=0):
        """Figures of every hold of a channel, after checking the debt at its start, its
        repayment and the window of every acknowledge."""
        env = self.env
        count = env.debts[channel]
        figures = []
        problems = []
        previous = None
        for hold in self.holds(channel):
            start = hold["start"]
            debt = debt_at(env, channel, start)
            # the first cycle in which the engine may issue a command after the hold, which
            # for a frequency handshake is the end of its switch
            after = hold["end"] + 1
            if hold["kind"] == "frequency":
                after = self.sequence_end(hold["end"])
            timing = self.timing_at(channel, after)
            # the debt left by the hold, before any refresh after it
            excess = max(count.at(c) for c in range(hold["end"] - 1, after)) - self.postpone
            figure = dict(hold, debt_at_start=debt, after=after, excess=excess,
                          running_at_start=refreshes_running(env, channel, start - 1))
            if debt is None or debt >= self.postpone:
                problems.append(f"{hold['kind']} hold started in cycle {start} with debt "
                                f"{debt} counted from the commands, limit {self.postpone}")
            if figure["running_at_start"]:
                problems.append(f"{hold['kind']} hold started in cycle {start} with refreshes "
                                f"{figure['running_at_start']} in progress")
            if excess > 0:
                refreshes, back, ends = repayment(timing, excess)
                figure.update(repaid_by=after + back, repayment_ends=after + ends,
                              debt_at_repaid=count.at(after + back + COUNT_LEAD))
                if env.cycle > after + back + COUNT_LEAD \
                        and figure["debt_at_repaid"] > self.postpone:
                    problems.append(f"{hold['kind']} hold left {excess} credits above the limit "
                                    f"in cycle {after}, and the debt is still "
                                    f"{figure['debt_at_repaid']} in cycle "
                                    f"{after + back + COUNT_LEAD}, {refreshes} refreshes later")
            if hold["kind"] != "frequency":
                request = hold["request"]
                opened = self.sequence_end(request)
                below = self.below_from(channel, opened)
                if below is not None:
                    # the acknowledge also waits for the refresh that took the debt below
                    below = max([below] + [end - 1 for _, end, _ in
                                           refreshes_running(env, channel, below, timing)])
                falls_by = opened
                if previous is not None and previous.get("repayment_ends") is not None \
                        and previous["after"] <= start:
                    falls_by = previous["repayment_ends"]
                elif (count.at(opened) or 0) >= self.postpone:
                    falls_by = opened + refresh_terms(timing)["D_ref"]
                stated = max(opened, falls_by) + self.window
                figure.update(window_start=opened, debt_below=below, stated_by=stated)
                if below is None or start - max(opened, below + 1) > self.window:
                    problems.append(f"{hold['kind']} requested in cycle {request} acknowledged "
                                    f"in cycle {start}, more than {self.window} after the "
                                    f"later of cycle {opened} and the debt falling below the "
                                    f"limit in cycle {below}")
                if start > stated:
                    problems.append(f"{hold['kind']} requested in cycle {request} acknowledged "
                                    f"in cycle {start}, after the stated cycle {stated}")
            figures.append(figure)
            previous = figure
        for figure in figures:
            self.logger.info(f"channel {channel} hold: {figure}")
        assert not problems, "; ".join(problems)
        return figures

    def traffic(self, blocks=48):
        env = self.env
        self.running = True
        background = Traffic(self.rng, self.blocks(blocks), ids=4, read_share=0.6)

        def stream():
            while self.running:
                yield background.item()
        return cocotb.start_soon(play(env, {p: stream() for p in range(self.cfg.num_ports)}))

    async def acknowledged(self, kind, channel=0):
        """Cycle in which the next acknowledge of `kind` rises."""
        handle = getattr(self.env.dut, "phy_upd_ack_o" if kind == "update"
                         else "phy_retrain_ack_o")
        while not (read_int(handle) >> channel) & 1:
            await self.env.clocks(1)
        return self.env.cycle


@pyuvm.test()
class Dr19UpdateRetrain(HoldAtLimit):
    """An update holds the command bus until the debt is a few credits above the postpone
    limit, and a retraining request, the longest hold, is raised in the cycle in which the
    update request drops, and another update in the cycle in which the retraining request
    drops. Neither may be acknowledged before the excess of the hold before it is repaid,
    and each must be acknowledged within UPD_WINDOW plus that repayment."""

    excess = 4
    retrain_rounds = 12
    update_rounds = 3

    def settings(self):
        settings = super().settings()
        self.first = (self.postpone + self.pullin + self.excess) * self.refi
        self.upd_schedule = {0: [(UPDATE_AT, "update", self.first)]}
        return settings

    async def body(self):
        env = self.env
        phy = env.phys[0]
        retrain = self.retrain_rounds * self.refi
        update = self.update_rounds * self.refi
        self.widen_phy_window([self.first, retrain, update])
        traffic = self.traffic()

        granted = await self.acknowledged("update")
        phy.request("retrain", retrain, granted + self.first)
        granted = await self.acknowledged("retrain")
        phy.request("update", update, granted + retrain)
        while len(phy.grant_log) < 3:
            assert env.cycle < granted + retrain + 4 * self.window + 2000, \
                f"holds not granted: {phy.grant_log}"
            await env.clocks(16)
        self.running = False
        await traffic

        figures = self.check_holds()
        env.record("test_dr19_update_retrain", build=self.build, window=self.window,
                   postpone_limit=self.postpone, holds=figures)
        assert figures[0]["excess"] >= 2, \
            f"precondition: the first update left {figures[0]['excess']} credits above the " \
            f"limit {self.postpone}"


@pyuvm.test()
class Dr19HeldSwitchUpdate(HoldAtLimit):
    """A switch that holds the queues is requested while an update holds the command bus
    with the debt at the postpone limit, and a second update is requested during the PHY
    lock of the switch. The frequency request must wait until the excess of the first update
    is repaid, and the second update must wait for the end of the switch and the repayment
    of the lock's excess, and come within UPD_WINDOW plus that repayment."""

    # the lock alone takes the debt past the limit, from wherever the request finds it
    lock_extra = 4

    def settings(self):
        settings = super().settings()
        settings.program = Program.build(switch="switch_hold")
        self.lock_rounds = self.postpone + self.lock_extra
        settings.lock_cycles = self.lock_rounds * self.refi
        self.first = (self.postpone + self.pullin + 2) * self.refi
        self.upd_schedule = {0: [(UPDATE_AT, "update", self.first)]}
        return settings

    async def body(self):
        env = self.env
        phy = env.phys[0]
        regmap = self.cfg.regmap
        self.widen_phy_window([self.first, self.cfg.lock_cycles])
        self.switching = False
        phy.sequence_active = lambda: self.switching
        await env.apb.write("IRQ_ENABLE", regmap["IRQ_ENABLE"].pack(switch_done=1))
        traffic = self.traffic()

        # switch requested in the update once the debt has reached the limit
        await self.acknowledged("update")
        while True:
            _, counters = await env.snapshot_counters()
            if counters[0]["refresh_debt"] >= self.postpone:
                break
            assert read_int(env.dut.phy_upd_ack_o) & 1, \
                f"update ended with refresh debt {counters[0]['refresh_debt']} below the limit"
        self.switching = True
        await env.apb.write("CTRL", regmap["CTRL"].pack(switch=1, switch_point=1))
        requested = env.cycle
        freq_before = len(phy.freq_log)
        while len(phy.freq_log) == freq_before:
            await env.clocks(1)
        phy.request("update", 30, phy.freq_log[-1]["request"] + 10)
        while not read_int(env.dut.irq_o):
            await env.clocks(1)
        ended = env.cycle
        self.switching = False
        self.sequences.append((requested, ended))
        while len(phy.grant_log) < 2:
            assert env.cycle < ended + 4 * self.window + 2000, \
                f"update requested in the switch not granted: {phy.grant_log}"
            await env.clocks(16)
        self.running = False
        await traffic

        figures = self.check_holds()
        env.record("test_dr19_held_switch_update", build=self.build, window=self.window,
                   postpone_limit=self.postpone, switch_request=requested, switch_end=ended,
                   holds=figures)
        kinds = [figure["kind"] for figure in figures]
        assert kinds == ["update", "frequency", "update"], f"holds in order {kinds}"
        assert figures[1]["excess"] >= 2, \
            f"precondition: the PHY lock left {figures[1]['excess']} credits above the limit " \
            f"{self.postpone}"


@pyuvm.test()
class Dr21SwitchAfterSelfRefresh(TargetComparison, SwitchLongDrain):
    """Channel 0 idles into self-refresh while the other channels carry traffic, and channel
    1 fills its queues with pieces to one bank, each to a row of its own. A switch is then
    requested. Channel 0 leaves self-refresh for it with empty queues, and waits at the join
    for as long as channel 1 drains, longer than it takes its debt to reach the urgent
    threshold. At the join it must pull in no refresh and keep the debt within the limit, at most
    one refresh may still run when the join releases, and the switch time must stay within
    150 cycles beyond the drain and the PHY lock.

    Refresh is all-bank (PER_BANK clear). The specification states no all-bank fallback at
    a self-refresh exit, and the channel refreshes per bank after it, so all-bank mode is
    programmed to give the join the REFABs of the fallback. The drain step ends once the
    queues are empty, whatever the debt, so it adds no REFAB after the last RD or WR of the
    slow channel. PAYDOWN_THRESHOLD, which has no effect, is programmed at the postpone
    limit.

    A variant with a known shortfall names its listed worst switch time in `listed_worst`,
    above which it fails outright."""

    max_cycles = 80_000
    listed_worst = None
    postpone = 16
    pullin = 8
    sleeper = 0
    slow_reads = 96
    paydown = 16
    release_refresh = False
    pd_idle = 64
    sr_idle = 400
    record_name = "test_dr21_switch_after_self_refresh"

    def settings(self):
        settings = super().settings()
        self.upd_schedule = None
        settings.fields["REF_CTRL"] = {"enable": 1, "per_bank": 0,
                                       "postpone_limit": self.postpone,
                                       "pullin_limit": self.pullin,
                                       "paydown_threshold": self.paydown}
        settings.fields["POWER_CTRL"] = {"pd_enable": 1, "sr_enable": 1}
        settings.fields["POWER_PD_IDLE"] = {"pd_idle": self.pd_idle}
        settings.fields["POWER_SR_IDLE"] = {"sr_idle": self.sr_idle}
        return settings

    def awake(self):
        return [c for c in range(self.cfg.num_channels) if c != self.sleeper]

    def other_writes(self):
        amap = self.cfg.address_map()
        others = [c for c in self.awake() if c != self.slow]
        return [write_item(self.rng, Ax(id=index % 4, addr=amap.to_addr(
                    others[index % len(others)], 2 + index % 8, 40 + index % 3, index % 64),
                    len=1, size=5)) for index in range(8 * len(others))]

    async def asleep(self):
        env = self.env
        device = env.devices[self.sleeper]
        start = env.cycle
        while True:
            assert env.cycle - start < self.sr_idle + 6000, \
                f"channel {self.sleeper} did not enter self-refresh"
            if device.power == "self-refresh":
                status = await env.apb.read_fields(f"CHAN_STATUS{self.sleeper}")
                if status["power"] == 2 and not status["seq_busy"] \
                        and device.power == "self-refresh":
                    return env.cycle
            await env.clocks(4)

    async def wake_reads(self, since):
        """Reads to the sleeping channel, presented once it has left self-refresh for the
        switch and started the switch sequence, so that its intake is blocked and its queues
        stay empty until the release."""
        env = self.env
        while not any(c >= since and cmd.name == "SRX"
                      for c, _, cmd in env.commands[self.sleeper]):
            await env.clocks(4)
        await env.clocks(env.devices[self.sleeper].t.t_xsr + 16)
        blocks = self.blocks(4, channel=self.sleeper)
        await play(env, {4: [read_item(Ax(id=3, addr=b, len=1, size=5)) for b in blocks]})

    async def body(self):
        env = self.env
        stream = self.background([c for c in self.awake() if c != self.slow])
        traffic = cocotb.start_soon(play(env, {**self.slow_stream(), 3: self.other_writes()}))
        entered = await self.asleep()
        waking = cocotb.start_soon(self.wake_reads(env.cycle))
        requested, _ = await switch(env, 1)
        await waking
        await first_commands(env)
        self.running = False
        await stream
        await traffic
        _, counters = await env.snapshot_counters()

        figures = switch_figures(env, requested)
        steps = self.switch_steps()
        release = join_release(env, requested, steps)
        srx = next(c for c, _, cmd in env.commands[self.sleeper]
                   if c >= requested and cmd.name == "SRX")
        for figure in figures:
            channel = figure["channel"]
            figure.update(self.wait_figures(channel, figure, release, steps),
                          wrq_peak=counters[channel]["wrq_occ_peak"])
        sleeper = figures[self.sleeper]
        worst = max(f["overhead"] for f in figures)
        env.record(self.record_name, overhead_max=worst, target=150, release=release,
                   self_refresh=entered, srx=srx, channels=figures, build=self.build)
        self.logger.info(f"switch overhead beyond drain and lock: {worst} cycles, target 150")
        for figure in figures:
            self.logger.info(f"channel {figure['channel']}: {figure}")

        assert entered < requested < srx < sleeper["freq_request"], \
            f"precondition: self-refresh from {entered}, switch requested in {requested}, SRX " \
            f"in {srx}, frequency request in {sleeper['freq_request']}"
        cas = [c for c, _, cmd in env.commands[self.sleeper]
               if cmd.name in ("RD", "WR") and srx <= c < sleeper["freq_request"]]
        assert not cas, f"precondition: channel {self.sleeper} issued RD or WR in cycles {cas} " \
                        f"between its SRX and its frequency request"
        # a REFAB falls due at the join from 16 or the urgent threshold, whichever is lower
        due = min(16, urgent_threshold(self.cfg))
        fallen_due = [issued for issued, name, debt in sleeper["wait_refreshes"]
                      if name == "REFAB" and debt is not None and debt >= due]
        assert fallen_due, \
            f"precondition: no REFAB fell due while channel {self.sleeper} waited at the join " \
            f"(debt peak {sleeper['wait_debt_peak']}, due at {due}, refreshes " \
            f"{sleeper['wait_refreshes']})"
        kinds = {name for _, name, _ in sleeper["wait_refreshes"]}
        assert kinds == {"REFAB"}, \
            f"precondition: channel {self.sleeper} refreshed with {kinds} at the join, not all " \
            f"banks at once"
        if self.release_refresh:
            running = [issued for issued, _, _ in sleeper["running_at_release"]]
            assert set(fallen_due) & set(running), \
                f"precondition: none of the REFABs that fell due at the join of channel " \
                f"{self.sleeper} (cycles {fallen_due}) still ran at the release in cycle " \
                f"{release}, running {sleeper['running_at_release']}"
        self.check_waits([f for f in figures if f["channel"] != self.slow])
        assert len(sleeper["running_at_release"]) <= 1, \
            f"channel {self.sleeper}: refreshes {sleeper['running_at_release']} still running " \
            f"when the join released in cycle {release}"
        if self.listed_worst is not None:
            assert worst <= self.listed_worst, \
                f"switch overhead {worst} cycles beyond drain and lock, above the listed worst " \
                f"of {self.listed_worst}"
        self.check_target(worst <= 150, f"switch overhead {worst} cycles beyond drain and lock, "
                                   f"target 150")


@pyuvm.test()
class Dr19HeldSwitchShortWindow(Dr19HeldSwitchUpdate):
    """As Dr19HeldSwitchUpdate with an UPD_WINDOW of 128 cycles, shorter than tRFCab. The
    REFAB that repays the excess of the lock takes the debt below the limit in the cycle it
    issues, and the acknowledge still waits tRFCab for it to complete."""

    window = 128


@pyuvm.test()
class Dr21SwitchAfterSelfRefreshPaydown(Dr21SwitchAfterSelfRefresh):
    """As Dr21SwitchAfterSelfRefresh with the reset PAYDOWN_THRESHOLD of 4. The field has no
    effect, so the drain step of the slow channel still ends with its last RD or WR."""

    paydown = 4
    listed_worst = 213
    record_name = "test_dr21_switch_after_self_refresh_paydown"


@pyuvm.test()
class Dr21SwitchAfterSelfRefreshRelease(Dr21SwitchAfterSelfRefresh):
    """As Dr21SwitchAfterSelfRefresh with fewer reads queued on the slow channel, so that the
    join releases while the REFAB that fell due at the join of channel 0 is still running,
    and the slow channel finds its own urgent REFAB after the release."""

    # The REFAB must fall due less than tRFCab (135 cycles) before the release, a window of
    # about 4 reads of the slow channel. At 24 reads none falls due and at 31 it has ended
    # by the release, and 27 reads place it 63 cycles before the release.
    slow_reads = 27
    release_refresh = True
    listed_worst = 205
    record_name = "test_dr21_switch_after_self_refresh_release"
