import random
from dataclasses import replace
from math import floor

import cocotb
import pyuvm
from cocotb.triggers import Event, FallingEdge

from env.base_test import YdmTest
from env.config import Program, initialize
from env.monitor import read_int
from env.sequences import Traffic, play, read_item, write_item
from model.burst import FIXED, INCR, WRAP, Ax
from ops_tests import switch

FULL = (1 << 32) - 1


class RefreshAudit:
    """Checks at every REFPB that a channel has not run ahead of its refresh credits by
    more than the pull-in limit. Credits are whole tREFIpb intervals of the device model
    since initialization, derated as the device reports. REFAB is not counted, so a REFAB
    that pays credits only makes the bound looser."""

    def __init__(self, env, slack=1):
        self.env = env
        self.slack = slack
        self.pullin = env.settings.field_value("REF_CTRL", "pullin_limit")
        channels = env.settings.num_channels
        self.count = [0] * channels
        self.worst = [None] * channels
        for channel, phy in enumerate(env.phys):
            phy.listeners.append(self._listener(channel))

    def _listener(self, channel):
        def listen(cycle, slot, cmd):
            if cmd.name != "REFPB":
                return
            self.count[channel] += 1
            device = self.env.devices[channel]
            credits = floor(device.intervals(cycle))
            ahead = self.count[channel] - credits
            if self.worst[channel] is None or ahead > self.worst[channel]:
                self.worst[channel] = ahead
            if ahead > self.pullin + self.slack:
                device.fail(cycle, "refresh pull-in",
                            f"REFPB number {self.count[channel]} after {credits} credits, "
                            f"pull-in limit {self.pullin}")
        return listen


def mixed_traffic(rng, blocks, ids=8, read_share=0.55):
    return Traffic(rng, blocks, ids=ids, read_share=read_share, sizes=(5, 5, 5, 4, 2, 0),
                   lengths=(1, 2, 2, 3, 4, 8), bursts=(INCR, INCR, INCR, WRAP, FIXED),
                   strobe_density=0.9, w_lead_share=0.1, qos=(0, 0, 3, 7))


def spacings(cycles):
    return [b - a for a, b in zip(cycles, cycles[1:])]


# a periodic command may wait this long for the command bus (a REFAB with its tRFCab, or a
# burst of row commands), and the specification leaves open whether the next period counts
# from the issue or from the timer, so each spacing is held to the interval plus or minus it
PERIODIC_DELAY = 200


def periodic_problem(cycles, interval):
    """Why the issue cycles of a periodic command do not follow `interval`, or None."""
    gaps = spacings(cycles)
    if len(cycles) < 3:
        return f"only {len(cycles)} issued"
    if min(gaps) < interval - PERIODIC_DELAY or max(gaps) > interval + PERIODIC_DELAY:
        return f"{min(gaps)} to {max(gaps)} cycles apart"
    return None


def after_init(log):
    """Commands of a channel log that follow the initialization sequence (which ends with
    its REFAB)."""
    for index, (_, _, cmd) in enumerate(log):
        if cmd.name == "REFAB":
            return log[index + 1:]
    return []


@pyuvm.test()
class RefreshBeforeInit(YdmTest):
    """REF_CTRL.ENABLE is written with the other registers, and CTRL.INIT follows only after
    the controller has spent about a hundred refresh intervals in the configuration state.
    No refresh credit may accrue before initialization completes: right after it the debt
    and its peak are at most a couple of credits, and no channel runs ahead of its credits
    by more than the pull-in limit. The device model checks every bank's refresh from the
    end of initialization."""

    initialize = False
    config_wait = 12_000
    max_cycles = 40_000

    async def body(self):
        env = self.env
        timing = self.cfg.timing[self.cfg.init_point]
        assert self.cfg.field_value("REF_CTRL", "enable") == 1
        await env.clocks(self.config_wait)
        for channel, log in enumerate(env.commands):
            assert not log, f"channel {channel} issued commands before CTRL.INIT"
        audit = RefreshAudit(env)
        await initialize(env.apb, self.cfg)
        _, counters = await env.snapshot_counters()

        blocks = self.blocks(32)
        traffic = Traffic(self.rng, blocks, ids=4, read_share=0.6)
        await play(env, {p: traffic.items(30) for p in range(self.cfg.num_ports)})
        await env.clocks(4 * timing.t_refi)

        env.record("test_refresh_before_init", build=self.build,
                   debt_after_init=[c["refresh_debt"] for c in counters],
                   debt_peak_after_init=[c["refresh_debt_peak"] for c in counters],
                   refpb=audit.count, most_ahead=audit.worst)
        for channel, values in enumerate(counters):
            assert values["refresh_debt_peak"] <= 2, \
                f"channel {channel}: refresh debt peak {values['refresh_debt_peak']} right " \
                f"after initialization, credits accrued in the configuration state"
        assert all(count > 0 for count in audit.count), f"no REFPB issued: {audit.count}"


@pyuvm.test()
class TempDerating(YdmTest):
    """The device model answers the periodic temperature MRR with a value that the test
    changes every few thousand cycles, and the refresh rate must follow the derating table.
    The table index is taken from bits 5:3 of the value (TEMP_MASK 0x38, TEMP_SHIFT 3), so
    the low bits must be ignored. The device model checks every bank's refresh against the
    derated window and count from the MRR that returns a new value, and no channel may run
    ahead of its derated credits by more than the pull-in limit."""

    max_cycles = 90_000
    interval = 1000
    # (mode register value, cycles); index = (value & 0x38) >> 3
    schedule = [(0x05, 5000), (0x13, 12_000), (0x0F, 6000), (0x1A, 12_000), (0x02, 6000)]
    derate = {0: 0, 1: 0, 2: 1, 3: 1, 4: 2, 5: 2, 6: 3, 7: 3}

    def settings(self):
        settings = super().settings()
        settings.fields["REF_CTRL"] = {"enable": 1, "per_bank": 1, "temp_enable": 1,
                                       "postpone_limit": 32, "pullin_limit": 8}
        settings.fields["REF_TEMP"] = {"temp_interval": self.interval}
        settings.fields["REF_TEMP_MR"] = {"temp_mr_addr": 4, "temp_mask": 0x38,
                                          "temp_shift": 3}
        settings.fields["REF_DERATE"] = {f"derate{i}": s for i, s in self.derate.items()}
        return settings

    def shift_of(self, value):
        return self.derate[(value & 0x38) >> 3]

    async def body(self):
        env = self.env
        timing = self.cfg.timing[self.cfg.init_point]
        # a rate change reaches the engine some cycles after the MRR that reports it
        audit = RefreshAudit(env, slack=2)
        blocks = self.blocks(64)
        self.running = True

        def stream(rng):
            traffic = Traffic(rng, blocks, ids=4, read_share=0.6, lengths=(1, 2))
            while self.running:
                yield traffic.item()
        per_port = {p: stream(random.Random(self.rng.random()))
                    for p in range(self.cfg.num_ports)}
        for port in per_port:
            env.agent(port).driver.limit = 4
        traffic = cocotb.start_soon(play(env, per_port))

        phases = []
        for value, cycles in self.schedule:
            shift = self.shift_of(value)
            for device in env.devices:
                device.set_temperature(value, shift)
            start = env.cycle
            await env.clocks(cycles)
            phases.append((start, env.cycle, value, shift))
        self.running = False
        await traffic

        temp_mr = self.cfg.field_value("REF_TEMP_MR", "temp_mr_addr")
        figures = []
        for channel, log in enumerate(env.commands):
            reads = [c for c, _, cmd in log if cmd.name == "MRR" and cmd.mr_addr == temp_mr]
            gaps = spacings(reads)
            problem = periodic_problem(reads, self.interval)
            rates = []
            for start, end, value, shift in phases:
                # skip the first temperature read of the phase and one interval for it
                first = next((c for c in reads if c >= start), end)
                settled = first + self.interval
                count = sum(1 for c, _, cmd in log
                            if cmd.name == "REFPB" and settled <= c < end)
                span = max(end - settled, 1)
                rates.append({"value": value, "shift": shift, "cycles": span,
                              "refpb": count,
                              "expected": round(span * (16 << shift) / timing.t_refi, 1)})
            figures.append({"channel": channel, "temp_reads": len(reads), "gaps": gaps,
                            "problem": problem, "phases": rates,
                            "first": reads[0] - after_init(log)[0][0] if reads else None})
        env.record("test_temp_derating", build=self.build, channels=figures,
                   most_ahead=audit.worst)
        self.logger.info(f"derating: {figures}")
        for figure in figures:
            channel = figure["channel"]
            assert figure["problem"] is None, \
                f"channel {channel}: temperature reads {figure['problem']}, interval " \
                f"{self.interval}"
            assert figure["first"] <= self.interval + PERIODIC_DELAY, \
                f"channel {channel}: first temperature read {figure['first']} cycles after " \
                f"initialization"
            for rate in figure["phases"]:
                if rate["shift"]:
                    assert rate["refpb"] >= 0.75 * rate["expected"], \
                        f"channel {figure['channel']}: {rate['refpb']} REFPB at derating " \
                        f"shift {rate['shift']}, credits {rate['expected']}"


@pyuvm.test()
class PeriodicCalibration(YdmTest):
    """Periodic calibration under random traffic: the MPC of the calibration instruction is
    issued every CAL_INTERVAL cycles with its opcode from the sequence table, while reads
    and writes keep the channel busy. The device model checks every command around it."""

    max_cycles = 60_000
    interval = 1500
    run = 15_000

    def settings(self):
        settings = super().settings()
        settings.fields["REF_CTRL"] = {"enable": 1, "per_bank": 1, "cal_enable": 1}
        settings.fields["REF_CAL"] = {"cal_interval": self.interval,
                                      "cal_seq_entry": settings.program.entry["calibration"]}
        return settings

    async def body(self):
        env = self.env
        program = self.cfg.program
        opcode = (program.words[program.entry["calibration"]] >> 8) & 0xFF
        blocks = self.blocks(96)
        self.running = True

        def stream(rng):
            traffic = mixed_traffic(rng, blocks)
            while self.running:
                yield traffic.item()
        env.backpressure(rready=0.1, bready=0.1, wgap=0.1)
        start = env.cycle
        traffic = cocotb.start_soon(play(env, {p: stream(random.Random(self.rng.random()))
                                               for p in range(self.cfg.num_ports)}))
        await env.clocks(self.run)
        end = env.cycle
        self.running = False
        await traffic

        figures = []
        for channel, log in enumerate(env.commands):
            calls = [(c, cmd.mr_data) for c, _, cmd in after_init(log) if cmd.name == "MPC"]
            cycles = [c for c, _ in calls]
            gaps = spacings(cycles)
            busy = sum(1 for c in cycles
                       if any(abs(c - other) <= 16 for other, _, cmd in log
                              if cmd.name in ("RD", "WR")))
            figures.append({"channel": channel, "count": len(calls), "gaps": gaps,
                            "under_traffic": busy})
            assert calls and calls[0][0] - after_init(log)[0][0] \
                <= self.interval + PERIODIC_DELAY, \
                f"channel {channel}: first calibration in cycle {cycles[:1]}"
            problem = periodic_problem(cycles, self.interval)
            assert problem is None, \
                f"channel {channel}: calibrations {problem}, interval {self.interval}"
            assert all(code == opcode for _, code in calls), \
                f"channel {channel}: MPC opcodes {sorted(set(c for _, c in calls))}, " \
                f"table holds {opcode}"
            assert len([c for c in cycles if start <= c < end]) >= (end - start) \
                // self.interval - 1, f"channel {channel}: {len(calls)} calibrations"
            assert busy >= len(calls) // 2, \
                f"channel {channel}: only {busy} of {len(calls)} calibrations met traffic"
        env.record("test_periodic_calibration", build=self.build, channels=figures,
                   interval=self.interval)


@pyuvm.test()
class PointsTraffic(YdmTest):
    """Random mixed traffic with backpressure at each operating point in turn (1, 2, 3 and
    back to 0), over blocks shared by every point, so that reads at one ratio return data
    written at another. The reference model checks every byte."""

    max_cycles = 200_000
    bursts_per_port = 50

    async def body(self):
        env = self.env
        env.backpressure(rready=0.2, bready=0.2, wgap=0.2)
        shared = self.blocks(48)
        figures = []
        for point in (0, 1, 2, 3, 0):
            if point != self.cfg.init_point or figures:
                await switch(env, point)
            before = [dict(device.stats) for device in env.devices]
            per_port = {p: mixed_traffic(self.rng, shared + self.blocks(8)).items(
                self.bursts_per_port) for p in range(self.cfg.num_ports)}
            await play(env, per_port)
            await env.quiesce()
            for channel, device in enumerate(env.devices):
                status = await env.apb.read_fields(f"CHAN_STATUS{channel}")
                reads = device.stats["RD"] - before[channel].get("RD", 0)
                writes = device.stats["WR"] - before[channel].get("WR", 0)
                figures.append({"point": point, "channel": channel, "ratio": device.t.ratio,
                                "rd": reads, "wr": writes})
                assert device.point == point and status["point"] == point, \
                    f"channel {channel} at point {device.point}, CHAN_STATUS.POINT " \
                    f"{status['point']}, expected {point}"
                assert device.t.ratio == self.cfg.timing[point].ratio
                assert reads > 0 and writes > 0, \
                    f"channel {channel} carried {reads} RD and {writes} WR at point {point}"
        env.record("test_points_traffic", build=self.build, points=figures)


@pyuvm.test()
class SwitchStorm(YdmTest):
    """At least 20 operating-point switches in a row, requested at random times while every
    port runs random mixed traffic. The targets cycle through all four points in random
    order. Nothing may be lost, duplicated or reordered, which the reference model and the
    end-of-test checks show, and every channel must see every frequency change."""

    max_cycles = 250_000
    switches = 24
    # A held switch issues nothing, so a request that follows the previous switch within
    # a few cycles can leave no handshake between them.
    min_gap = 100

    async def body(self):
        env = self.env
        shared = self.blocks(64)
        self.running = True

        def stream(rng):
            traffic = mixed_traffic(rng, shared + self.blocks(16), read_share=0.6)
            while self.running:
                yield traffic.item()
        env.backpressure(rready=0.1, bready=0.1, wgap=0.1)
        for port in range(self.cfg.num_ports):
            env.agent(port).driver.limit = 16
        traffic = cocotb.start_soon(play(env, {p: stream(random.Random(self.rng.random()))
                                               for p in range(self.cfg.num_ports)}))

        targets = []
        current = self.cfg.init_point
        while len(targets) < self.switches:
            order = [p for p in range(4)]
            self.rng.shuffle(order)
            for point in order:
                if point != current and len(targets) < self.switches:
                    targets.append(point)
                    current = point
        done = []
        for point in targets:
            gap = self.rng.randint(1, 700)
            await env.clocks(gap)
            requested, finished = await switch(env, point)
            status = await env.apb.read_fields("STATUS")
            assert not status["switch_ignored"], f"switch to point {point} was ignored"
            done.append({"point": point, "gap": gap, "requested": requested,
                         "finished": finished, "answered": env.scoreboard.handshakes})
        self.running = False
        await traffic

        env.record("test_switch_storm", build=self.build, switches=done)
        assert set(targets) == {0, 1, 2, 3}
        for channel, phy in enumerate(env.phys):
            points = [entry["point"] for entry in phy.freq_log]
            assert points == targets, \
                f"channel {channel} saw frequency changes to {points}, requested {targets}"
        # traffic ran between every pair of switches with room for a read between them
        progress = [(b["gap"], b["answered"] - a["answered"]) for a, b in zip(done, done[1:])]
        stalled = [pair for pair in progress if pair[0] >= self.min_gap and pair[1] == 0]
        self.logger.info(f"gap and handshakes between switches: {progress}")
        assert not stalled, f"no AXI handshake between two switches (gap, handshakes): {progress}"



@pyuvm.test()
class SwitchStormHold(SwitchStorm):
    """As SwitchStorm with the switch program that holds the queues instead of draining
    them, so that queued entries lose their open rows at the precharge and are issued at the
    new point."""

    switches = 16

    def settings(self):
        settings = super().settings()
        settings.program = Program.build(switch="switch_hold")
        return settings

class IdleEntries:
    """Arms a burst to be presented in the first cycle after the next PDE or SRE of channel
    0, and checks at the next falling edge that its AR or AW valid is high."""

    def __init__(self, env):
        self.env = env
        self.armed = None
        self.seen = []
        env.phys[0].listeners.append(self._listen)

    def arm(self, command, start):
        self.armed = (command, start)
        self.fired = Event()

    def _listen(self, cycle, slot, cmd):
        if self.armed is None or cmd.name != self.armed[0]:
            return
        _, start = self.armed
        self.armed = None
        task = cocotb.start_soon(start())
        cocotb.start_soon(self._check(cycle, task))

    async def _check(self, cycle, task):
        await FallingEdge(self.env.dut.clk_i)
        self.seen.append((cycle, read_int(self.env.dut.arvalid) & 1,
                          read_int(self.env.dut.awvalid) & 1))
        self.task = task
        self.fired.set()


class PowerTest(YdmTest):
    pd_idle = 64
    sr_idle = 600

    def settings(self):
        settings = super().settings()
        settings.fields["POWER_CTRL"] = {"pd_enable": 1, "sr_enable": 0}
        settings.fields["POWER_PD_IDLE"] = {"pd_idle": self.pd_idle}
        settings.fields["POWER_SR_IDLE"] = {"sr_idle": self.sr_idle}
        return settings

    async def wake_after(self, entries, command, burst, kind, timeout=8000):
        """Present `burst` in the first cycle after the next `command` (PDE or SRE) of
        channel 0 and wait for it to finish."""
        entries.arm(command, burst)
        start = self.env.cycle
        while not entries.fired.is_set():
            if self.env.cycle - start > timeout:
                raise AssertionError(f"no {command} within {timeout} cycles of idle")
            await self.env.clocks(1)
        cycle, ar, aw = entries.seen[-1]
        await entries.task
        valid = ar if kind == "ar" else aw
        assert valid, f"{kind.upper()} valid was not high in the cycle after {command} in " \
                      f"cycle {cycle}"
        return cycle


@pyuvm.test()
class PowerIdleRefresh(PowerTest):
    """Power-down and self-refresh on their idle timers with refresh running. An idle
    channel enters power-down, leaves it for the refreshes that fall due and enters it
    again, and the device model checks every refresh against its window. Then an AR and
    an AW are each presented in the first cycle after a PDE and after an SRE, and the
    data written is read back."""

    max_cycles = 60_000

    async def body(self):
        env = self.env
        timing = self.cfg.timing[self.cfg.init_point]
        agent = env.agent(0)
        blocks = self.blocks(8, channel=0)
        for block in blocks[:4]:
            await agent.write(Ax(id=0, addr=block, len=1, size=5),
                              [(self.rng.getrandbits(256), FULL)] * 2)

        # idle with power-down only, refresh running
        start = env.cycle
        await env.clocks(3 * timing.t_refi)
        end = env.cycle
        log = [(c, cmd.name) for c, _, cmd in env.commands[0] if start <= c < end]
        names = [name for _, name in log]
        # power-down exits that led to a refresh before the next entry
        woken = 0
        exited = False
        for _, name in log:
            if name == "PDX":
                exited = True
            elif name == "PDE":
                exited = False
            elif exited and name in ("REFPB", "REFAB"):
                woken += 1
                exited = False
        in_power_down = 0
        entered = None
        for cycle, name in log:
            if name == "PDE":
                entered = cycle
            elif name == "PDX" and entered is not None:
                in_power_down += cycle - entered
                entered = None
        if entered is not None:
            in_power_down += end - entered
        figures = {"idle_cycles": end - start, "pde": names.count("PDE"),
                   "refpb": names.count("REFPB"), "refresh_wakes": woken,
                   "power_down_share": round(in_power_down / (end - start), 3)}
        self.logger.info(f"idle with power-down: {figures}")
        assert names.count("PDE") >= 2, f"power-down entered {names.count('PDE')} times"
        assert woken >= 1, f"no refresh issued from power-down: {names}"

        # wake in the first cycle after power-down entry
        a_ax = Ax(id=1, addr=blocks[0], len=1, size=5)
        w_ax = Ax(id=2, addr=blocks[4], len=1, size=5)
        entries = IdleEntries(env)
        pde_ar = await self.wake_after(entries, "PDE", lambda: agent.read(a_ax), "ar")
        data = [(self.rng.getrandbits(256), FULL)] * 2
        pde_aw = await self.wake_after(entries, "PDE", lambda: agent.write(w_ax, data), "aw")

        # the same after self-refresh entry
        await env.apb.write("POWER_CTRL", self.cfg.regmap["POWER_CTRL"].pack(pd_enable=1,
                                                                              sr_enable=1))
        sre_ar = await self.wake_after(entries, "SRE", lambda: agent.read(w_ax), "ar")
        w2_ax = Ax(id=3, addr=blocks[5], len=1, size=5)
        data = [(self.rng.getrandbits(256), FULL)] * 2
        sre_aw = await self.wake_after(entries, "SRE", lambda: agent.write(w2_ax, data), "aw")
        await play(env, {0: [read_item(Ax(id=4, addr=b, len=1, size=5)) for b in blocks]})

        figures.update(pde_ar=pde_ar, pde_aw=pde_aw, sre_ar=sre_ar, sre_aw=sre_aw)
        env.record("test_power_idle_refresh", build=self.build, **figures)
        device = env.devices[0]
        assert device.stats["SRE"] >= 2 and device.stats["SRX"] >= 2, dict(device.stats)


@pyuvm.test()
class SwitchInSelfRefresh(PowerTest):
    """Channel 0 idles into self-refresh while every port keeps the other channels busy,
    and an operating-point switch is requested while it sits there. The switch must not be
    ignored, must wake channel 0 through its exit sequence and complete on every channel,
    and traffic to every channel must then run at the new point."""

    max_cycles = 60_000
    sr_idle = 300

    def settings(self):
        settings = super().settings()
        settings.fields["POWER_CTRL"] = {"pd_enable": 1, "sr_enable": 1}
        return settings

    async def body(self):
        env = self.env
        busy = [c for c in range(self.cfg.num_channels) if c != 0]
        targets = [b for c in busy for b in self.blocks(16, channel=c)]
        own = self.blocks(8, channel=0)
        await play(env, {0: [write_item(self.rng, Ax(id=0, addr=b, len=1, size=5))
                             for b in own]})
        self.running = True

        def stream(rng):
            while self.running:
                ax = Ax(id=rng.randrange(4), addr=rng.choice(targets), len=1, size=5)
                yield read_item(ax) if rng.random() < 0.6 else write_item(rng, ax)
        traffic = None
        if targets:
            traffic = cocotb.start_soon(play(env, {p: stream(random.Random(self.rng.random()))
                                                   for p in range(self.cfg.num_ports)}))

        # wait for self-refresh with the entry sequence finished
        start = env.cycle
        while True:
            if env.cycle - start > self.sr_idle + 6000:
                raise AssertionError("channel 0 did not enter self-refresh")
            if env.devices[0].power == "self-refresh":
                status = await env.apb.read_fields("CHAN_STATUS0")
                if status["power"] == 2 and not status["seq_busy"] \
                        and env.devices[0].power == "self-refresh":
                    break
            await env.clocks(4)
        entered = env.cycle
        requested, finished = await switch(env, 1)
        status = await env.apb.read_fields("STATUS")
        assert not status["switch_ignored"], "switch requested in self-refresh was ignored"
        self.running = False
        if traffic is not None:
            await traffic

        log = env.commands[0]
        srx = [c for c, _, cmd in log if cmd.name == "SRX" and c >= entered]
        freq = env.phys[0].freq_log[-1]
        assert srx and srx[0] < freq["request"], \
            f"channel 0 left self-refresh in {srx[:1]}, frequency request in {freq['request']}"
        for channel, phy in enumerate(env.phys):
            assert phy.freq_log and phy.freq_log[-1]["point"] == 1, \
                f"channel {channel} frequency changes {phy.freq_log}"
        await play(env, {p: [read_item(Ax(id=5, addr=b, len=1, size=5))
                             for b in own + targets[:8]] for p in range(self.cfg.num_ports)})
        env.record("test_switch_in_self_refresh", build=self.build, entered=entered,
                   requested=requested, finished=finished, srx=srx[0],
                   freq_request=freq["request"])


@pyuvm.test()
class ShadowTimingSets(YdmTest):
    """Slower timing sets, with a longer read and write latency, are written for points 0 and 1
    while traffic runs at point 0. Point 0 must keep its loaded set until a switch brings it
    back, and point 1 must run with the new set from the switch to it. A set that took effect
    at the wrong time moves the read data away from where the controller expects it, and the
    device model checks every command against the set it loaded at the last switch."""

    max_cycles = 80_000

    @staticmethod
    def slower(timing):
        return replace(timing, t_rcd=timing.t_rcd + 3, t_rp=timing.t_rp + 3,
                       t_ras=timing.t_ras + 3, t_rc=timing.t_rc + 6, t_wr=timing.t_wr + 3,
                       t_rtw=timing.t_rtw + 3, rl=timing.rl + 3, wl=timing.wl + 2)

    async def body(self):
        env = self.env
        regmap = self.cfg.regmap
        ports = range(self.cfg.num_ports)
        env.backpressure()
        traffic = mixed_traffic(self.rng, self.blocks(48))

        async def program(point, timing):
            assert not timing.problems(), timing.problems()
            for index, word in enumerate(timing.words()):
                await env.apb.write(regmap.tset_offset(point, index), word)
            for device in env.devices:
                device.sets[point] = timing

        running = cocotb.start_soon(play(env, {p: traffic.items(60) for p in ports}))
        await env.clocks(400)
        new_sets = {point: self.slower(self.cfg.timing[point]) for point in (0, 1)}
        for point, timing in new_sets.items():
            await program(point, timing)
        await running
        await play(env, {p: traffic.items(30) for p in ports})

        for point in (1, 0):
            running = cocotb.start_soon(play(env, {p: traffic.items(40) for p in ports}))
            await env.clocks(200)
            await switch(env, point)
            await running
            for device in env.devices:
                assert device.point == point and device.t == new_sets[point]
