import dataclasses
import math
import random

import cocotb
import pyuvm

from env.base_test import YdmTest
from env.config import Program, load_programs
from env.monitor import read_int
from env.sequences import FULL_STROBE, Traffic, play, read_item, write_item
from model.burst import Ax
from model.device import REFAB
from model.refresh_debt import urgent_threshold

from target_tests import TargetComparison

from ops_tests import (UPDATE_AT, cas_before, debt_at, debt_at_limit, first_commands, peak_debt,
                       snapshot_read, switch, switch_figures, wait_grants)


async def chan_status(env):
    return [await env.apb.read_fields(f"CHAN_STATUS{c}") for c in range(env.settings.num_channels)]


async def wait_sequences(env, where, polls=200):
    """Wait until every channel's sequencer reports a running sequence."""
    for _ in range(polls):
        channels = await chan_status(env)
        if all(c["seq_busy"] for c in channels):
            return
    raise AssertionError(f"{where}: sequences not running on every channel: {channels}")


@pyuvm.test()
class SwitchIgnored(YdmTest):
    """A switch requested while a sequence runs is ignored: once during initialization and
    once during a running switch, under traffic. Each sets STATUS.SWITCH_IGNORED (the bit
    IRQ_STATUS.SWITCH_IGNORED, which drives irq_o when enabled) in time for the next APB
    access, and leaves CHAN_STATUS.SWITCH_IGNORED clear. The ignored target is never taken: no frequency handshake
    goes to it, the running sequence ends at its own point, and the flag clears by W1C. A
    later switch to the ignored target still runs."""

    max_cycles = 80_000
    initialize = False

    def mode_register_writes(self, since):
        return [sum(1 for _, _, cmd in log[mark:] if cmd.name == "MRW")
                for log, mark in zip(self.env.commands, since)]

    def program_writes(self, name):
        programs, _ = load_programs()
        return sum(1 for step in programs[name] if step.get("cmd") == "MRW")

    def frequency_points(self):
        return [[entry["point"] for entry in phy.freq_log] for phy in self.env.phys]

    async def expect_ignored(self, where):
        env = self.env
        status = await env.apb.read_fields("STATUS")
        irq = await env.apb.read_fields("IRQ_STATUS")
        channels = await chan_status(env)
        if status["switch_ignored"] != 1:
            self.problems.append(f"{where}: STATUS.SWITCH_IGNORED clear")
        if irq["switch_ignored"] != 1:
            self.problems.append(f"{where}: IRQ_STATUS.SWITCH_IGNORED clear")
        if read_int(env.dut.irq_o) != 1:
            self.problems.append(f"{where}: irq_o low with the interrupt enabled")
        flags = [values["switch_ignored"] for values in channels]
        if any(flags):
            self.problems.append(f"{where}: CHAN_STATUS.SWITCH_IGNORED {flags} for a request "
                                 f"that the coordinator ignored")

    async def clear_ignored(self, where):
        env = self.env
        regmap = self.cfg.regmap
        await env.apb.write("STATUS", regmap["STATUS"].pack(switch_ignored=1))
        status = await env.apb.read_fields("STATUS")
        irq = await env.apb.read_fields("IRQ_STATUS")
        if status["switch_ignored"] or irq["switch_ignored"]:
            self.problems.append(f"{where}: SWITCH_IGNORED still set after W1C: {status}, {irq}")
        await env.apb.write("IRQ_STATUS", regmap["IRQ_STATUS"].pack(switch_done=1))
        await env.clocks(2)
        if read_int(env.dut.irq_o):
            self.problems.append(f"{where}: irq_o high after W1C")

    async def body(self):
        env = self.env
        apb = env.apb
        regmap = self.cfg.regmap
        ctrl = regmap["CTRL"]
        # flag problems are collected, so that the outcome of the ignored request is still seen
        self.problems = []
        await apb.write("IRQ_ENABLE", regmap["IRQ_ENABLE"].pack(switch_ignored=1))
        status = await apb.read_fields("STATUS")
        assert status["switch_ignored"] == 0 and read_int(env.dut.irq_o) == 0, \
            f"SWITCH_IGNORED set before any request: {status}"

        # during initialization
        await apb.write("CTRL", ctrl.pack(init=1, switch_point=self.cfg.init_point))
        await wait_sequences(env, "initialization")
        await apb.write("CTRL", ctrl.pack(switch=1, switch_point=3))
        await self.expect_ignored("initialization")
        for _ in range(5000):
            status = await apb.read_fields("STATUS")
            if not status["cfg_state"]:
                break
        assert status["cur_point"] == self.cfg.init_point and not status["switch_busy"], \
            f"after initialization with an ignored switch: {status}"
        assert self.frequency_points() == [[]] * self.cfg.num_channels, \
            f"frequency handshakes during initialization: {self.frequency_points()}"
        writes = self.mode_register_writes([0] * self.cfg.num_channels)
        assert writes == [self.program_writes("init")] * self.cfg.num_channels, \
            f"MRW per channel in initialization with an ignored switch: {writes}"
        await self.clear_ignored("initialization")

        # during a switch under traffic
        blocks = self.blocks(48)
        self.running = True

        def stream(rng):
            traffic = Traffic(rng, blocks, ids=4, read_share=0.5)
            while self.running:
                yield traffic.item()
        traffic = cocotb.start_soon(play(env, {p: stream(self.rng)
                                               for p in range(self.cfg.num_ports)}))
        await env.clocks(400)
        marks = [len(log) for log in env.commands]
        await apb.write("CTRL", ctrl.pack(switch=1, switch_point=1))
        await wait_sequences(env, "switch")
        status = await apb.read_fields("STATUS")
        assert status["switch_busy"], f"switch to point 1 not running: {status}"
        await apb.write("CTRL", ctrl.pack(switch=1, switch_point=2))
        await self.expect_ignored("switch")
        for _ in range(20_000):
            status = await apb.read_fields("STATUS")
            if not status["switch_busy"]:
                break
        assert status["cur_point"] == 1, f"switch ended at point {status['cur_point']}, not 1"
        assert self.frequency_points() == [[1]] * self.cfg.num_channels, \
            f"frequency handshakes {self.frequency_points()}, expected one to point 1"
        writes = self.mode_register_writes(marks)
        assert writes == [self.program_writes("switch")] * self.cfg.num_channels, \
            f"MRW per channel in a switch with an ignored request: {writes}"
        held = await apb.read_fields("CTRL")
        assert held["switch_point"] == 2, f"CTRL.SWITCH_POINT reads {held['switch_point']}"
        channels = await chan_status(env)
        assert all(c["point"] == 1 for c in channels), f"channel points {channels}"
        assert all(device.point == 1 for device in env.devices), \
            f"device points {[device.point for device in env.devices]}"
        irq = await apb.read_fields("IRQ_STATUS")
        assert irq["switch_done"] == 1, f"IRQ_STATUS.SWITCH_DONE clear after the switch: {irq}"
        await self.clear_ignored("switch")

        # the target that was ignored is taken by a request of its own
        await switch(env, 2)
        status = await apb.read_fields("STATUS")
        assert status["switch_ignored"] == 0, f"a switch from idle was flagged: {status}"
        assert self.frequency_points() == [[1, 2]] * self.cfg.num_channels, \
            f"frequency handshakes {self.frequency_points()}"
        self.running = False
        await traffic
        assert not self.problems, "; ".join(self.problems)


def join_release(env, requested, steps):
    """Cycle before the first command or frequency request that follows OP_JOIN in `steps`
    on any channel, the latest cycle in which the join of the switch requested in
    `requested` can have released."""
    join = next(i for i, step in enumerate(steps) if step["op"] == "JOIN")
    before = [step for step in steps[:join] if step["op"] in ("CMD", "PREA", "REFAB")]
    after = next(step for step in steps[join + 1:]
                 if step["op"] in ("CMD", "PREA", "REFAB", "FREQ"))
    # LOAD takes a cycle of its own ahead of FREQ
    gap = 1 + sum(1 for step in steps[join + 1:steps.index(after)] if step["op"] == "LOAD")
    cycles = []
    for channel, phy in enumerate(env.phys):
        if after["op"] == "FREQ":
            cycles.append(phy.freq_log[-1]["request"])
            continue
        name = after.get("cmd", after["op"])
        # commands of the same kind ahead of the join come first, and the refresh engine's own
        # PREA at the join is told apart by the MRW that follows the sequence's
        skip = sum(1 for step in before if step.get("cmd", step["op"]) == name)
        seen = [c for c, _, cmd in env.commands[channel] if c >= requested and cmd.name == name
                and c < phy.freq_log[-1]["request"]]
        if name == "PREA":
            mrws = [c for c, _, cmd in env.commands[channel]
                    if c >= requested and cmd.name == "MRW"]
            seen = [c for c in seen if not mrws or c < mrws[-1]][-1:]
            skip = 0
        if len(seen) > skip:
            cycles.append(seen[skip])
    return min(cycles) - gap


def refreshes_running(env, channel, cycle, timing=None):
    """Refreshes of a channel issued at or before `cycle` and still running in it, as
    (issue cycle, end cycle, command)."""
    timing = timing or env.devices[channel].t
    found = []
    for issued, _, cmd in env.commands[channel]:
        if issued > cycle or cmd.name not in ("REFPB", "REFAB"):
            continue
        end = issued + (timing.t_rfcab if cmd.cmd == REFAB else timing.t_rfcpb)
        if end > cycle:
            found.append((issued, end, cmd.name))
    return found


@pyuvm.test()
class SwitchLongDrain(YdmTest):
    """A switch in which one channel drains for a long time, because a refilling write
    stream has filled its write queue with writes to one bank, each to a row of its own. The
    switch is requested while an update holds the command bus of every channel, once every
    debt has reached the postpone limit. The drain step ends once the queues are empty,
    whatever the debt, so the other channels reach the join with the debt near the limit and
    wait there for the slow channel. Their debt counted from the commands must stay within
    the limit while they wait, the switch time must stay within 150 cycles beyond the drain
    and the PHY lock, and nothing may be lost."""

    max_cycles = 60_000
    lock = 300
    postpone = 16
    pullin = 2
    # a hold excess of up to 14 credits is repaid by one REFAB, which leaves the debt a few
    # credits below the limit at the end of the drain
    hold_extra = 11
    slow = 1
    slow_reads = 0
    record_name = "test_switch_long_drain"

    def settings(self):
        settings = super().settings()
        settings.lock_cycles = self.lock
        settings.fields["REF_CTRL"] = {"enable": 1, "per_bank": 1,
                                       "postpone_limit": self.postpone,
                                       "pullin_limit": self.pullin,
                                       "paydown_threshold": self.postpone}
        self.refi = settings.timing[0].t_refi // 16
        hold = (self.postpone + self.pullin + self.hold_extra) * self.refi
        self.upd_schedule = {c: [(UPDATE_AT, "update", hold)]
                             for c in range(settings.num_channels)}
        return settings

    def slow_stream(self):
        """Writes to bank 0 of the slow channel, and reads when `slow_reads` asks for them,
        each to a row of its own, so every piece needs its own row cycle."""
        amap = self.cfg.address_map()
        writes = [write_item(self.rng, Ax(id=index % 4, addr=amap.to_addr(
                      self.slow, 0, 256 + index, (5 * index) % 64), len=1, size=5))
                  for index in range(self.cfg.regmap.wrq_depth + 16)]
        reads = [read_item(Ax(id=4 + index % 4, addr=amap.to_addr(
                     self.slow, 0, 1024 + index, (7 * index) % 64), len=1, size=5))
                 for index in range(self.slow_reads)]
        # the read queue fills only if the port may have as many reads outstanding
        self.env.agent(2).driver.limit = max(self.env.agent(2).driver.limit,
                                             self.cfg.regmap.rdq_depth)
        return {1: writes, **({2: reads} if reads else {})}

    def other_writes(self):
        amap = self.cfg.address_map()
        others = [c for c in range(self.cfg.num_channels) if c != self.slow]
        return [write_item(self.rng, Ax(id=index % 4, addr=amap.to_addr(
                    others[index % len(others)], 2 + index % 8, 40 + index % 3, index % 64),
                    len=1, size=5)) for index in range(8 * len(others))]

    def background(self, channels):
        """Reads on port 0 to every channel in `channels` until self.running is cleared, so
        the new point has work at once. The slow channel is left out, because its queues
        would stall the port."""
        blocks = [b for c in channels for b in self.blocks(16, channel=c)]
        self.running = True

        def reads(rng):
            while self.running:
                yield read_item(Ax(id=9, addr=rng.choice(blocks), len=1, size=5))
        return cocotb.start_soon(play(self.env, {0: reads(self.rng)}))

    async def request_switch(self):
        env = self.env
        granted = (1 << self.cfg.num_channels) - 1
        while read_int(env.dut.phy_upd_ack_o) != granted:
            await env.clocks(1)
        traffic = cocotb.start_soon(play(env, {**self.slow_stream(), 3: self.other_writes()}))
        debts = await debt_at_limit(env, self.postpone)
        requested, _ = await switch(env, 1)
        return requested, debts, traffic

    async def body(self):
        env = self.env
        stream = self.background([c for c in range(self.cfg.num_channels) if c != self.slow])
        requested, debts, traffic = await self.request_switch()
        await first_commands(env)
        self.running = False
        await stream
        await traffic
        _, counters = await env.snapshot_counters()

        figures = switch_figures(env, requested)
        steps = self.switch_steps()
        release = join_release(env, requested, steps)
        for figure in figures:
            channel = figure["channel"]
            figure.update(self.wait_figures(channel, figure, release, steps),
                          debt_at_request=debts[channel],
                          wrq_peak=counters[channel]["wrq_occ_peak"])
        worst = max(f["overhead"] for f in figures)
        env.record(self.record_name, overhead_max=worst, target=150, release=release,
                   channels=figures, build=self.build)
        self.logger.info(f"switch overhead beyond drain and lock: {worst} cycles, target 150")
        for figure in figures:
            self.logger.info(f"channel {figure['channel']}: {figure}")
        self.check_figures(figures, worst)

    def switch_steps(self):
        return load_programs()[0]["switch"]

    def join_arrival(self, channel, figure, steps):
        """Earliest cycle in which a channel can have reached the join: after its last CAS
        (the end of OP_DRAIN, whatever the debt), after the update, and after the commands of
        the steps ahead of the join."""
        env = self.env
        end = figure["freq_request"]
        holds = [g["fall"] for g in env.phys[channel].grant_log if g["fall"] < end]
        start = max([figure["drain_end"]] + holds)
        join = next(i for i, step in enumerate(steps) if step["op"] == "JOIN")
        names = [step["cmd"] for step in steps[:join] if step["op"] == "CMD"]
        if names:
            issued = [c for c, _, cmd in env.commands[channel]
                      if figure["request"] <= c < end and cmd.name in names]
            if len(issued) >= len(names):
                start = max(start, issued[len(names) - 1] + 1)
        return start

    def wait_figures(self, channel, figure, release, steps):
        """The debt and the refreshes of a channel while it waits at the join, up to the
        release."""
        env = self.env
        count = env.debts[channel]
        start = self.join_arrival(channel, figure, steps)
        end = max(start, min(figure["freq_request"], release + 1))
        refreshes = [(c, cmd.name, count.at(c - 1)) for c, _, cmd in env.commands[channel]
                     if cmd.name in ("REFPB", "REFAB") and start <= c < end]
        # a REFPB falls due while the debt is above zero, a REFAB once it reaches 16 or the
        # urgent threshold, whichever is lower
        due = {"REFAB": min(16, urgent_threshold(self.cfg)), "REFPB": 1}
        pulled = [r for r in refreshes if r[2] is None or r[2] < due[r[1]]]
        timing = env.devices[channel].sets[self.cfg.init_point]
        running = refreshes_running(env, channel, release, timing)
        late = [r for r in running if r[1] > release + 1 + (
            timing.t_rfcab if r[2] == "REFAB" else timing.t_rfcpb)]
        return {"release": release, "wait_start": start, "wait_end": end,
                "wait_debt_peak": peak_debt(env, channel, start, end),
                "wait_refreshes": refreshes, "wait_pulled_in": pulled,
                "running_at_release": running, "running_late": late,
                "release_tail": max([r[1] - release for r in running], default=0)}

    def check_figures(self, figures, worst):
        slow = figures[self.slow]
        others = [f for f in figures if f["channel"] != self.slow]
        assert slow["wrq_peak"] == self.cfg.regmap.wrq_depth, \
            f"precondition: write queue peak {slow['wrq_peak']} on the slow channel, not full"
        assert all(debt >= self.postpone for debt in (f["debt_at_request"] for f in figures)), \
            f"precondition: debts {[f['debt_at_request'] for f in figures]} at the request"
        longest_other = max(f["drain_end"] for f in others)
        assert slow["drain_end"] - longest_other >= 1000, \
            f"precondition: the slow channel drained until {slow['drain_end']}, only " \
            f"{slow['drain_end'] - longest_other} cycles after the others"
        low = [(f["channel"], f["wait_debt_peak"]) for f in others
               if f["wait_debt_peak"] < self.postpone - 6]
        assert not low, f"precondition: channels reached the join with debts {low}, not near " \
                        f"the limit {self.postpone}"
        self.check_waits(others)
        assert worst <= 150, f"switch overhead {worst} cycles beyond drain and lock, target 150"

    def check_waits(self, waiting):
        high = [(f["channel"], f["wait_debt_peak"]) for f in waiting
                if f["wait_debt_peak"] > self.postpone + 1]
        assert not high, f"debt counted from the commands above the postpone limit " \
                         f"{self.postpone} (one credit of slack) while waiting at the join: {high}"
        pulled = [(f["channel"], f["wait_pulled_in"]) for f in waiting if f["wait_pulled_in"]]
        assert not pulled, f"refreshes pulled in at the join (cycle, command, debt before): " \
                           f"{pulled}"
        late = [(f["channel"], f["running_late"]) for f in waiting if f["running_late"]]
        assert not late, f"refreshes (issue, end) ending more than tRFC + 1 after the join " \
                         f"released in cycle {waiting[0]['release']}: {late}"


@pyuvm.test()
class SwitchReadsInFlight(YdmTest):
    """Switches under read traffic with the shortest switch program: OP_JOIN right after
    OP_DRAIN, then OP_PREA, OP_LOAD and OP_FREQ with no waits. Before each switch every
    port sends random bursts, 90% reads, over 256 KB and a few open rows, the queues are
    left to empty, and then row-hit reads to those rows are queued as the switch is
    requested. The drain then ends with a RD, the PREA follows it after tRTP, before that
    RD's data is due, and the load step comes while the data is still in flight. Every RD
    issued before the load must still be taken at the ratio and read latency that it was
    issued with: the reference model checks the bytes of every read and the device model
    every command. Channels that drain early wait at the join, so the case is reached by
    the last channel to drain. In at least half of the switches the data of some channel's
    last RD must still be due after its PREA, or the case was not reached."""

    max_cycles = 40_000
    switches = 10
    mixed_bursts = 12
    hot_reads = 12
    quiet = 100
    lead = 12
    read_share = 0.9
    span = 256 * 1024
    program = "switch_no_wait"
    read_delay = 0
    record_name = "test_switch_reads_in_flight"

    def settings(self):
        settings = super().settings()
        settings.program = Program.build(switch=self.program)
        settings.read_delay = self.read_delay
        return settings

    async def body(self):
        env = self.env
        ports = range(self.cfg.num_ports)
        hot = [block for channel in range(self.cfg.num_channels) for bank in (2, 7, 12)
               for block in self.blocks(6, channel=channel, bank=bank, row=40 + bank)]
        mixed = Traffic(self.rng, list(range(0, self.span, 64)) + hot, ids=8,
                        read_share=self.read_share)
        for port in ports:
            env.agent(port).driver.limit = 16

        done = []
        current = self.cfg.init_point
        for _ in range(self.switches):
            await play(env, {p: mixed.items(self.mixed_bursts) for p in ports})
            await env.clocks(self.quiet)
            reads = {p: [read_item(Ax(id=index % 4, addr=self.rng.choice(hot), len=1, size=5))
                         for index in range(self.hot_reads)] for p in ports}
            queued = cocotb.start_soon(play(env, reads))
            await env.clocks(self.lead)
            point = self.rng.choice([p for p in range(4) if p != current])
            requested, _ = await switch(env, point)
            done.append({"from": current, "point": point, "requested": requested})
            current = point
            await queued

        figures = []
        for channel, phy in enumerate(env.phys):
            points = [entry["point"] for entry in phy.freq_log]
            assert points == [d["point"] for d in done], \
                f"channel {channel} saw frequency changes to {points}, requested " \
                f"{[d['point'] for d in done]}"
            log = env.commands[channel]
            for index, (entry, switched) in enumerate(zip(phy.freq_log, done)):
                timing = self.cfg.timing[switched["from"]]
                last_cas = cas_before(log, entry["request"])
                last_rd = cas_before(log, entry["request"], ("RD",))
                if last_rd is None or last_rd < switched["requested"] or last_rd != last_cas:
                    continue
                prea = cas_before(log, entry["request"], ("PREA",))
                data_end = last_rd + timing.rl + self.read_delay + timing.n - 1
                figures.append({"switch": index, "channel": channel, "from": switched["from"],
                                "to": switched["point"], "last_rd": last_rd, "prea": prea,
                                "freq_request": entry["request"], "data_end": data_end,
                                "due_after_prea": prea is not None and data_end > prea})
        reached = len({f["switch"] for f in figures if f["due_after_prea"]})
        env.record(self.record_name, build=self.build, read_delay=self.read_delay,
                   switches=done, drains=figures, reached=reached)
        self.logger.info(f"{reached} of {len(done)} switches left read data of a drain due "
                         f"after its PREA")
        assert 2 * reached >= len(done), \
            f"precondition: only {reached} of {len(done)} switches had read data of a drain " \
            f"due after its PREA: {figures}"


@pyuvm.test()
class PhyReadDelay(YdmTest):
    """The PHY returns the data of every RD and MRR a fixed `read_delay` cycles after RL,
    which the controller must accept, because it takes read data in issue order. A 64-byte
    write and a read of it right after initialization, then random bursts from every port,
    all checked against the reference model."""

    max_cycles = 30_000
    read_delay = 2
    bursts = 40

    def settings(self):
        settings = super().settings()
        settings.read_delay = self.read_delay
        return settings

    async def body(self):
        env = self.env
        block = self.blocks(1)[0]
        ax = Ax(id=0, addr=block, len=1, size=5)
        await env.agent(0).write(ax, [(self.rng.getrandbits(256), FULL_STROBE)] * 2)
        await env.agent(0).read(ax)

        traffic = Traffic(self.rng, self.blocks(64), ids=4, read_share=0.6)
        await play(env, {p: traffic.items(self.bursts) for p in range(self.cfg.num_ports)})
        reads = sum(device.stats["RD"] for device in env.devices)
        assert reads > self.bursts, f"only {reads} RDs issued"


@pyuvm.test()
class PhyReadDelaySwitch(SwitchReadsInFlight):
    """SwitchReadsInFlight with a PHY that returns read data 6 cycles after RL. The
    frequency request of every switch must wait until the PHY has returned the data of
    every RD, which the device model checks with the delay counted in."""

    switches = 6
    read_delay = 6
    record_name = "test_phy_read_delay_switch"


@pyuvm.test()
class PhyReadDelayPower(YdmTest):
    """Power-down and then self-refresh after one idle cycle, with a PHY that returns read
    data 16 cycles after RL. Single reads arrive 150 cycles apart, so the channel enters the
    power state soon after the data of each RD. The device model fails a PDE or SRE issued
    while read or write data is still due at the PHY, the delay counted in."""

    max_cycles = 30_000
    read_delay = 16
    reads = 8
    gap = 150

    def settings(self):
        settings = super().settings()
        settings.read_delay = self.read_delay
        settings.fields["POWER_CTRL"] = {"pd_enable": 1, "sr_enable": 0}
        settings.fields["POWER_PD_IDLE"] = {"pd_idle": 1}
        settings.fields["POWER_SR_IDLE"] = {"sr_idle": 1}
        return settings

    async def single_reads(self, blocks):
        env = self.env
        for index, block in enumerate(blocks):
            await env.agent(0).read(Ax(id=index % 4, addr=block, len=1, size=5))
            await env.clocks(self.gap)

    def entries(self, name, since):
        """(RD, entry) cycle pairs of every `name` after `since` that follows a RD."""
        pairs = []
        for log in self.env.commands:
            for cycle, _, cmd in log:
                if cmd.name == name and cycle > since:
                    last = cas_before(log, cycle, ("RD",))
                    if last is not None and last > since:
                        pairs.append((last, cycle))
        return pairs

    async def body(self):
        env = self.env
        regmap = self.cfg.regmap
        blocks = self.blocks(2 * self.reads)
        for block in blocks:
            await env.agent(1).write(Ax(id=0, addr=block, len=1, size=5),
                                     [(self.rng.getrandbits(256), FULL_STROBE)] * 2)
        start = env.cycle
        await self.single_reads(blocks[:self.reads])
        power_down = self.entries("PDE", start)

        await env.apb.write("POWER_CTRL", regmap["POWER_CTRL"].pack(pd_enable=0, sr_enable=1))
        start = env.cycle
        await self.single_reads(blocks[self.reads:])
        self_refresh = self.entries("SRE", start)
        env.record("test_phy_read_delay_power", build=self.build, read_delay=self.read_delay,
                   pde_after_rd=power_down, sre_after_rd=self_refresh)
        assert len(power_down) >= self.reads // 2, \
            f"precondition: only {len(power_down)} PDEs followed a read: {power_down}"
        assert len(self_refresh) >= self.reads // 2, \
            f"precondition: only {len(self_refresh)} SREs followed a read: {self_refresh}"


@pyuvm.test()
class SwitchPaydown(TargetComparison, YdmTest):
    """A switch with full queues and refresh debt left by a PHY hold, at the reset refresh
    settings and the recommended scheduler settings. Random 64-byte accesses, 60% writes,
    fill the queues while an update holds the command bus for 36 tREFIpb. The first port of
    every channel sends only to that channel and turns a read into a write while its reads
    are at the driver's limit, so every write queue is full in the hold. The switch to
    point 1 is requested once the repayment REFAB after the hold has issued, with about 21
    credits of debt, and its time from the request to the first command at the new point
    must be at most 150 cycles beyond the drain and the PHY lock of 300 cycles. The
    specification counts in the switch time the rest of a refresh in progress when the drain
    or hold step ends, so the switch time less the rest of any refresh in progress at the
    request is held to 150 cycles as an ordinary check, and only the comparison of the whole
    switch time with 150 is a target miss."""

    max_cycles = 40_000
    lock = 300
    hold_intervals = 36
    target = 1
    per_bank = 1
    write_share = 0.6
    program = "switch_join_first"
    record_name = "test_switch_paydown"
    recommended = {"large": {"wr_high_wm": 46, "wr_low_wm": 30},
                   "small": {"wr_high_wm": 22, "wr_low_wm": 14}}

    def settings(self):
        settings = super().settings()
        settings.lock_cycles = self.lock
        settings.program = Program.build(switch=self.program)
        settings.fields["REF_CTRL"] = {"enable": 1, "per_bank": self.per_bank}
        settings.fields["SCHED_AGE"] = {"age_cap": 2048}
        settings.fields["SCHED_WM"] = {**self.recommended[settings.build], "min_batch": 8}
        settings.fields["SCHED_PAGE"] = {"page_policy": 2, "fast_act_en": 1}
        hold = self.hold_intervals * (settings.timing[0].t_refi // 16)
        self.upd_schedule = {c: [(UPDATE_AT, "update", hold)]
                             for c in range(settings.num_channels)}
        return settings

    def repaid(self):
        """True once every channel has issued a REFAB after the end of its update."""
        for phy, log in zip(self.env.phys, self.env.commands):
            if not phy.grant_log:
                return False
            fall = phy.grant_log[0]["fall"]
            if not any(c >= fall and cmd.name == "REFAB" for c, _, cmd in log[-64:]):
                return False
        return True

    def port_blocks(self, blocks):
        """Blocks of each port: those of its own channel for the first port of every channel,
        all of them for the other ports."""
        amap = self.cfg.address_map()
        channels = self.cfg.num_channels
        local = [[b for b in blocks if amap.to_device(b)[0] == c] for c in range(channels)]
        assert all(len(found) >= self.cfg.regmap.wrq_depth for found in local), \
            f"precondition: blocks per channel {[len(found) for found in local]}, fewer than " \
            f"the {self.cfg.regmap.wrq_depth} entries of a write queue"
        return [local[p] if p < channels else blocks for p in range(self.cfg.num_ports)]

    async def body(self):
        env = self.env
        blocks = self.blocks(512)
        self.running = True

        # The first port of every channel stays on that channel and offers a read only while
        # the driver can take it, so its writes stop only at a full write queue of their own
        # channel. The update hold drains nothing, so every write queue fills during it.
        def stream(rng, port, choices):
            driver = env.agent(port).driver
            while self.running:
                ax = Ax(id=rng.randrange(8), addr=rng.choice(choices), len=1, size=5)
                write = rng.random() < self.write_share
                if write or (port < self.cfg.num_channels
                             and driver.outstanding[False] >= driver.limit):
                    yield write_item(rng, ax)
                else:
                    yield read_item(ax)
        for port in range(self.cfg.num_ports):
            env.agent(port).driver.limit = 64
        choices = self.port_blocks(blocks)
        traffic = cocotb.start_soon(play(env, {p: stream(random.Random(self.rng.random()), p,
                                                         choices[p])
                                               for p in range(self.cfg.num_ports)}))
        await wait_grants(env, 1)
        while not self.repaid():
            await env.clocks(1)
        requested, _ = await switch(env, self.target, snapshot=True)
        before = [await snapshot_read(env, c) for c in range(self.cfg.num_channels)]
        await first_commands(env)
        self.running = False
        await traffic

        figures = switch_figures(env, requested)
        threshold = self.cfg.field_value("REF_CTRL", "paydown_threshold")
        for figure in figures:
            channel = figure["channel"]
            log = env.commands[channel]
            running = refreshes_running(env, channel, requested)
            figure.update(
                running_at_request=running,
                rest_at_request=max([end - requested for _, end, _ in running], default=0),
                debt_at_request=before[channel]["refresh_debt"],
                wrq_peak=before[channel]["wrq_occ_peak"],
                debt_at_drain_end=debt_at(env, channel, figure["drain_end"]),
                refreshes_after_drain=[(c, cmd.name) for c, _, cmd in log
                                       if figure["drain_end"] < c < figure["freq_request"]
                                       and cmd.name in ("REFPB", "REFAB")])
        worst = max(f["overhead"] for f in figures)
        env.record(self.record_name, overhead_max=worst, target=150, build=self.build,
                   program=self.program, per_bank=self.per_bank, paydown_threshold=threshold,
                   channels=figures)
        self.logger.info(f"switch overhead beyond drain and lock: {worst} cycles, target 150")
        for figure in figures:
            self.logger.info(f"channel {figure['channel']}: {figure}")
        for figure in figures:
            assert figure["wrq_peak"] == self.cfg.regmap.wrq_depth, \
                f"precondition: write queue peak {figure['wrq_peak']}, not full"
            self.check_request(figure, threshold)
        rest = max(f["rest_at_request"] for f in figures)
        assert worst - rest <= 150, \
            f"switch overhead {worst} cycles beyond drain and lock, {worst - rest} without the " \
            f"{rest} cycles of a refresh in progress at the request, limit 150"
        self.check_target(worst <= 150, f"switch overhead {worst} cycles beyond drain and lock, "
                                        f"{rest} of them the rest of a refresh in progress at "
                                        f"the request, target 150")


    def check_request(self, figure, threshold):
        assert figure["debt_at_request"] >= threshold + 12, \
            f"precondition: refresh debt {figure['debt_at_request']} at the request, not " \
            f"well above PAYDOWN_THRESHOLD {threshold}"


@pyuvm.test()
class SwitchPaydownLowLimit(SwitchPaydown):
    """SwitchPaydown in all-bank refresh at a postpone limit of 8 and a PAYDOWN_THRESHOLD of
    0. The hold leaves an excess that takes more than one REFAB to repay, so the switch is
    requested between the REFABs of the repayment. Below the limit a REFAB falls due only
    at the urgent threshold of 5, so a drain step that waited for the debt to fall after its
    last RD or WR would hold the switch until then, far past 150 cycles. The debt counted
    from the commands must stay within the limit plus the credits of the hold through the
    switch."""

    postpone = 8
    per_bank = 0
    record_name = "test_switch_paydown_low_limit"

    def settings(self):
        settings = super().settings()
        settings.fields["REF_CTRL"] = {"enable": 1, "per_bank": self.per_bank,
                                       "postpone_limit": self.postpone, "paydown_threshold": 0}
        return settings

    def check_request(self, figure, threshold):
        channel = figure["channel"]
        refabs = [c for c, _, cmd in self.env.commands[channel]
                  if cmd.name == "REFAB" and figure["request"] < c < figure["freq_request"]]
        assert refabs, f"precondition: channel {channel} issued no REFAB of the repayment " \
                       f"between the request in cycle {figure['request']} and its frequency " \
                       f"request"
        bound = self.postpone + self.hold_intervals
        peak = peak_debt(self.env, channel, figure["request"], figure["first_command"])
        assert peak <= bound, \
            f"channel {channel}: refresh debt {peak} through the switch, above the limit " \
            f"{self.postpone} plus the {self.hold_intervals} credits of the hold"


@pyuvm.test()
class SwitchHoldPaydown(SwitchPaydown):
    """SwitchPaydown with OP_HOLD in place of OP_DRAIN. The hold step issues no traffic
    command and ends after its own cycle and wait, and the switch time counts no pay-down
    for it."""

    program = "switch_hold_join_first"
    record_name = "test_switch_hold_paydown"


@pyuvm.test()
class SwitchPaydownAllBank(SwitchPaydown):
    """SwitchPaydown in all-bank refresh."""

    per_bank = 0
    record_name = "test_switch_paydown_all_bank"


def lengthened_sets(rng, sets):
    """The project's timing sets with every core timing lengthened by up to half and RL and WL
    by a few cycles, kept self-consistent. No value is shortened."""
    fixed = ("ratio", "t_refi", "t_ccd_s", "t_ccd_l")
    drawn = []
    for timing in sets:
        values = dataclasses.asdict(timing)
        for name, value in values.items():
            if name not in fixed + ("rl", "wl"):
                values[name] = math.ceil(value * (1 + 0.5 * rng.random()))
        values["rl"] += rng.randint(0, 6)
        values["wl"] += rng.randint(0, 3)
        values["t_rpab"] = max(values["t_rpab"], values["t_rp"])
        values["t_rc"] = max(values["t_rc"], values["t_ras"] + values["t_rp"])
        values["t_rfcab"] = max(values["t_rfcab"], values["t_rfcpb"])
        values["t_pbr2pbr"] = max(values["t_pbr2pbr"], values["t_pbr2act"])
        values["t_faw"] = max(values["t_faw"], values["t_rrd"])
        values["t_xsr"] = max(values["t_xsr"], values["t_rfcab"] + timing.t_xsr - timing.t_rfcab)
        # all-bank repayment, as with every project set
        values["t_rfcab"] = min(values["t_rfcab"], 16 * values["t_pbr2pbr"] - 1)
        result = type(timing)(**values)
        values["t_rtw"] = max(values["t_rtw"], result.rl + result.n - result.wl)
        result = type(timing)(**values)
        assert not result.problems(), f"drawn timing set {result}: {result.problems()}"
        drawn.append(result)
    return drawn


@pyuvm.test()
class SwitchDelaySweep(SwitchReadsInFlight):
    """SwitchReadsInFlight with the full switch sequence (PREA, mode-register writes and their
    waits), a PHY read delay of 1 to 6 cycles drawn from the seed, and power-down and
    self-refresh enabled, so the quiet time before a switch can put the channel to sleep."""

    switches = 6
    program = "switch"
    pd_idle = 20
    sr_idle = 60
    record_name = "switch_delay_sweep"

    def settings(self):
        draw = random.Random(self.seed * 101 + 7)
        self.read_delay = draw.randint(1, 6)
        settings = super().settings()
        settings.fields["POWER_CTRL"] = {"pd_enable": 1, "sr_enable": 1}
        settings.fields["POWER_PD_IDLE"] = {"pd_idle": self.pd_idle}
        settings.fields["POWER_SR_IDLE"] = {"sr_idle": self.sr_idle}
        self.logger.info(f"read delay {self.read_delay}")
        return settings


@pyuvm.test()
class SwitchTimingSweep(SwitchDelaySweep):
    """SwitchDelaySweep with the timing set of every point lengthened at random from the
    project's, so RL, WL, tRTP and tRPab differ between the points of a switch."""

    record_name = "switch_timing_sweep"

    def settings(self):
        settings = super().settings()
        settings.timing = lengthened_sets(random.Random(self.seed * 211 + 3), settings.timing)
        for point, timing in enumerate(settings.timing):
            self.logger.info(f"point {point}: {timing}")
        return settings


@pyuvm.test()
class PhyReadDelayPowerSweep(PhyReadDelayPower):
    """PhyReadDelayPower with a read delay of 1 to 6 cycles drawn from the seed."""

    def settings(self):
        self.read_delay = random.Random(self.seed * 101 + 7).randint(1, 6)
        self.logger.info(f"read delay {self.read_delay}")
        return super().settings()


class DrawnSwitch:
    """Target point of 1 to 3 and a PHY read delay of 0 to 6 cycles, drawn from the seed."""

    def settings(self):
        draw = random.Random(self.seed * 307 + 11)
        self.target = draw.randint(1, 3)
        self.read_delay = draw.randint(0, 6)
        settings = super().settings()
        settings.read_delay = self.read_delay
        self.logger.info(f"target point {self.target}, read delay {self.read_delay}")
        return settings


@pyuvm.test()
class SwitchPaydownSweep(DrawnSwitch, SwitchPaydown):
    record_name = "switch_paydown_sweep"


@pyuvm.test()
class SwitchPaydownLowLimitSweep(DrawnSwitch, SwitchPaydownLowLimit):
    record_name = "switch_paydown_low_limit_sweep"
