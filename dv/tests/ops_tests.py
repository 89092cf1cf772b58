import random

import cocotb
import pyuvm

from env.base_test import YdmTest
from env.config import Program
from env.monitor import read_int
from env.sequences import Traffic, play, read_item, write_item
from model.burst import Ax

FULL = (1 << 32) - 1
UPDATE_AT = 3000


async def switch(env, point, polls=20_000, snapshot=False):
    """Request a switch to `point`, with a counter snapshot in the same cycle when asked;
    returns the cycle of the request and of its end."""
    regmap = env.settings.regmap
    await env.apb.write("CTRL", regmap["CTRL"].pack(switch=1, switch_point=point,
                                                    snapshot=int(snapshot)))
    requested = env.cycle
    for _ in range(polls):
        status = await env.apb.read_fields("STATUS")
        if not status["switch_busy"] and status["cur_point"] == point:
            return requested, env.cycle
    raise AssertionError(f"switch to point {point} did not complete")


async def snapshot_read(env, channel):
    """Counter registers of a channel as the last SNAPSHOT left them, as field values."""
    regmap = env.settings.regmap
    words = {}
    for reg in regmap:
        if reg.name.startswith(f"CNT{channel}_"):
            words[reg.offset] = await env.apb.read(reg.offset)
    return regmap.counter_fields(channel, words)


async def wait_grants(env, count, limit=40_000):
    start = env.cycle
    while not all(len(phy.grant_log) >= count for phy in env.phys):
        if env.cycle - start > limit:
            raise AssertionError(f"PHY requests not granted: {[p.grant_log for p in env.phys]}")
        await env.clocks(16)


def cas_before(commands, cycle, names=("RD", "WR")):
    cycles = [c for c, _, cmd in commands if cmd.name in names and c < cycle]
    return max(cycles) if cycles else None


def switch_figures(env, requested, drain_commands=("RD", "WR")):
    """Switch time of the last switch on every channel. The switch joins every channel, so the
    drain ends with the last channel's last command of `drain_commands` before its frequency
    request, and the overhead runs from there to the first command at the new point, less
    the PHY lock time."""
    drains = [cas_before(env.commands[c], phy.freq_log[-1]["request"], drain_commands)
              or requested for c, phy in enumerate(env.phys)]
    drained = max(drains + [requested])
    figures = []
    for channel, phy in enumerate(env.phys):
        freq = phy.freq_log[-1]
        lock = freq["ack"] - freq["request"]
        figures.append({"channel": channel, "request": requested,
                        "drain_end": drains[channel], "drained": drained,
                        "freq_request": freq["request"], "ack": freq["ack"],
                        "first_command": freq["first_command"], "lock": lock,
                        "overhead": freq["first_command"] - drained - lock})
    return figures


# the count from the commands may start a few cycles ahead of the controller's own
COUNT_LEAD = 4


def debt_at(env, channel, cycle):
    """Refresh debt counted from the commands in `cycle`. The lowest count of the COUNT_LEAD
    cycles before it is taken, because the count may run that far ahead of the controller's."""
    count = env.debts[channel]
    values = [count.at(c) for c in range(cycle - COUNT_LEAD, cycle + 1)]
    values = [v for v in values if v is not None]
    return min(values) if values else None


def peak_debt(env, channel, start, end):
    """Largest refresh debt counted from the commands in cycles `start` to `end`."""
    count = env.debts[channel]
    values = [count.at(start)] + [d for c, d in count.history if start < c <= end]
    values = [v for v in values if v is not None]
    return max(values) if values else None


def refresh_terms(timing, shift=0):
    """Values of the specification's refresh rules (Registers, Refresh) for a timing set and
    a derating shift: R, A, M, D_ref, and the repayment step T, credits s and close C."""
    close = max(timing.t_ras, timing.t_rtp, timing.wl + timing.n + timing.t_wr)
    temp = timing.wl + timing.n + timing.t_wtr_l + timing.t_mrd + 16
    terms = {"R": (timing.t_refi // 16) >> shift, "A": close, "M": temp,
             "D_ref": close + max(timing.t_rp + timing.t_pbr2pbr, timing.t_rpab) + 2 * temp + 8}
    if timing.t_rfcab < 16 * timing.t_pbr2pbr:
        terms.update(T=timing.t_rfcab, s=16, C=close + timing.t_rpab + 8)
    else:
        terms.update(T=max(timing.t_pbr2pbr, close + timing.t_rp + 8), s=1,
                     C=close + timing.t_rp + 8)
    return terms


def repayment(timing, excess, shift=0):
    """Repayment of `excess` credits above the postpone limit after a PHY hold, as cycles from
    the first cycle after the hold: the number of refreshes K, the cycle by which the K-th has
    issued and the debt is back at the limit, and the cycle by which the last has completed."""
    terms = refresh_terms(timing, shift)
    rate, step, close = terms["R"], terms["T"], terms["C"]
    count = max(1, -(-((excess + 1) * rate + close - step) // (terms["s"] * rate - step)))
    return count, close + (count - 1) * step, close + count * step


async def first_commands(env, limit=4000):
    """Wait until every channel has issued a command after its last frequency handshake."""
    start = env.cycle
    while any(phy.freq_log[-1]["first_command"] is None for phy in env.phys):
        if env.cycle - start > limit:
            raise AssertionError(f"no command at the new point {limit} cycles after the switch: "
                                 f"{[phy.freq_log[-1] for phy in env.phys]}")
        await env.clocks(8)


async def debt_at_limit(env, limit):
    """Poll REFRESH_DEBT of every channel while an update holds the command bus of every
    channel, until each has reached `limit`."""
    regmap = env.settings.regmap
    channels = env.settings.num_channels
    granted = (1 << channels) - 1
    while True:
        await env.apb.write("CTRL", regmap["CTRL"].pack(snapshot=1))
        await env.clocks(2)
        debts = [(await env.apb.read_fields(f"CNT{c}_REFRESH_DEBT"))["refresh_debt"]
                 for c in range(channels)]
        if all(debt >= limit for debt in debts):
            return debts
        assert read_int(env.dut.phy_upd_ack_o) == granted, \
            f"update ended with refresh debt {debts} below the limit"


def hot_writes(test, rng, count, port, banks=(0, 1)):
    """Writes to distinct pieces in a few rows of a few banks of every channel, so that
    they queue up rather than merge."""
    amap = test.cfg.address_map()
    items = []
    for index in range(count):
        channel = index % test.cfg.num_channels
        bank = banks[(index // test.cfg.num_channels) % len(banks)]
        address = amap.to_addr(channel, bank, 40 + 4 * port + index % 3, index % 64)
        items.append(write_item(rng, Ax(id=index % 8, addr=address, len=1, size=5)))
    return items


@pyuvm.test()
class SwitchFullQueues(YdmTest):
    """An operating-point switch requested with full write queues and refresh debt at its
    limit, the debt built up behind a PHY update that holds the command bus. From the
    request to the first command at the new point at most 150 cycles beyond the drain and
    the PHY lock time, and nothing lost."""

    max_cycles = 120_000
    lock = 300
    postpone = 8
    # update hold in tREFIpb beyond the postpone limit
    hold_extra = 3
    request_in_hold = False
    request_after_hold = False
    record_name = "test_switch_full_queues"

    def settings(self):
        settings = super().settings()
        settings.lock_cycles = self.lock
        settings.fields["REF_CTRL"] = {"enable": 1, "per_bank": 1,
                                       "postpone_limit": self.postpone, "pullin_limit": 2,
                                       "paydown_threshold": 2}
        refi = settings.timing[0].t_refi // 16
        # long enough to use up pulled-in refreshes and reach the limit
        hold = (self.postpone + self.hold_extra) * refi
        self.upd_schedule = {c: [(UPDATE_AT, "update", hold)]
                             for c in range(settings.num_channels)}
        return settings

    async def body(self):
        env = self.env
        ports = self.cfg.num_ports
        # reads keep coming through the switch, so the new point has work at once
        blocks = self.blocks(64)
        self.running = True

        def reads(rng):
            while self.running:
                yield read_item(Ax(id=9, addr=rng.choice(blocks), len=1, size=5))
        stream = cocotb.start_soon(play(env, {0: reads(self.rng)}))

        # writes pile up in the queues while the update holds the command bus
        granted = (1 << self.cfg.num_channels) - 1
        while read_int(env.dut.phy_upd_ack_o) != granted:
            await env.clocks(1)
        per_channel = self.cfg.regmap.wrq_depth + 24
        filler = {p: hot_writes(self, self.rng, per_channel * self.cfg.num_channels // ports, p)
                  for p in range(ports)}
        traffic = cocotb.start_soon(play(env, filler))
        if self.request_in_hold:
            debts = await debt_at_limit(env, self.postpone)
            requested, finished = await switch(env, 1)
            _, before = await env.snapshot_counters()
        elif self.request_after_hold:
            await wait_grants(env, 1)
            _, before = await env.snapshot_counters()
            debts = [c["refresh_debt"] for c in before]
            requested, finished = await switch(env, 1)
        else:
            # requested as the update of the first channel ends, before any excess of the
            # hold is repaid
            while read_int(env.dut.phy_upd_ack_o) == granted:
                await env.clocks(1)
            requested, finished = await switch(env, 1, snapshot=True)
            before = [await snapshot_read(env, c) for c in range(self.cfg.num_channels)]
            debts = [c["refresh_debt"] for c in before]
        await env.clocks(200)
        self.running = False
        await stream
        await traffic

        # the drain ends with the last RD or WR, and the refreshes after it count in the
        # overhead, which is also given from the last of them
        figures = switch_figures(env, requested)
        paid = switch_figures(env, requested, ("RD", "WR", "REFPB", "REFAB"))
        for figure, after_refreshes in zip(figures, paid):
            channel = figure["channel"]
            figure.update(wrq_peak=before[channel]["wrq_occ_peak"],
                          debt_at_request=debts[channel],
                          debt_peak=before[channel]["refresh_debt_peak"],
                          refreshes_drained=after_refreshes["drained"],
                          overhead_after_refreshes=after_refreshes["overhead"])
        worst = max(f["overhead"] for f in figures)
        env.record(self.record_name, overhead_max=worst, target=150,
                   overhead_after_refreshes_max=max(f["overhead_after_refreshes"]
                                                    for f in figures),
                   channels=figures, build=self.build)
        self.logger.info(f"switch overhead beyond drain and lock: {worst} cycles, target 150")

        # traffic at the new point
        traffic = Traffic(self.rng, self.blocks(32), ids=4, read_share=0.5)
        await play(env, {p: traffic.items(20) for p in range(ports)})

        self.check_figures(figures, worst)

    def check_figures(self, figures, worst):
        for figure in figures:
            assert figure["debt_at_request"] >= self.postpone, \
                f"precondition: refresh debt {figure['debt_at_request']} below the limit at " \
                f"the switch request"
            assert figure["wrq_peak"] == self.cfg.regmap.wrq_depth, \
                f"precondition: write queue peak {figure['wrq_peak']}, not full"
        assert worst <= 150, f"switch overhead {worst} cycles beyond drain and lock, target 150"


@pyuvm.test()
class SwitchFullQueuesInHold(SwitchFullQueues):
    """As SwitchFullQueues, with the switch requested while the update still holds the
    command bus, once the debt of every channel has reached the postpone limit. No write
    and no refresh can issue between then and the start of the sequence, so the queues are
    full and the debt at the limit in the cycle in which the switch starts. The debt may
    pass the limit only by the credits of the hold, and the excess is paid after it.

    The drain step ends once the queues are empty, whatever the debt. The refreshes issued
    after the last RD or WR count in the overhead, as in the switch time of the
    specification."""

    hold_extra = 6
    request_in_hold = True
    record_name = "test_switch_full_queues_in_hold"

    def build_phase(self):
        super().build_phase()
        # the stimulus of SwitchFullQueues at its seed, whose writes stall a channel's drain
        # on the large build
        self.rng = random.Random(self.seed * 7919 + len(SwitchFullQueues.__name__))

    def check_figures(self, figures, worst):
        bound = self.postpone + self.postpone + self.hold_extra + 1
        peaks = [figure["debt_peak"] for figure in figures]
        assert max(peaks) <= bound, \
            f"refresh debt peaks {peaks} through the switch, above the limit " \
            f"{self.postpone} plus the {self.postpone + self.hold_extra} credits of the hold"
        super().check_figures(figures, worst)


@pyuvm.test()
class SwitchFullQueuesAfterHold(SwitchFullQueues):
    """The stimulus of SwitchFullQueues at its seed, with the switch requested once the update
    has ended on every channel and the counters have been read. The excess of the hold is
    repaid by then, so only the write queues must be full at the request. On the large build
    a row of bank 0 kept for a read stalls the drain of channel 0, and the other channels
    wait at the join for about 1,000 cycles."""

    request_after_hold = True
    record_name = "test_switch_full_queues_after_hold"

    def build_phase(self):
        super().build_phase()
        self.rng = random.Random(self.seed * 7919 + len(SwitchFullQueues.__name__))

    def check_figures(self, figures, worst):
        for figure in figures:
            assert figure["wrq_peak"] == self.cfg.regmap.wrq_depth, \
                f"precondition: write queue peak {figure['wrq_peak']}, not full"
        assert worst <= 150, f"switch overhead {worst} cycles beyond drain and lock, target 150"


@pyuvm.test()
class UpdateAtRefreshLimit(YdmTest):
    """A PHY update holds the command bus until refresh debt reaches its limit, and a second
    update and a retraining request follow at once. Every bank must still be refreshed in its
    window, and every request granted within the window."""

    max_cycles = 100_000
    postpone = 16

    def settings(self):
        settings = super().settings()
        settings.fields["REF_CTRL"] = {"enable": 1, "per_bank": 1,
                                       "postpone_limit": self.postpone, "pullin_limit": 4}
        refi = settings.timing[0].t_refi // 16
        first = self.postpone * refi
        self.upd_schedule = {c: [(UPDATE_AT, "update", first),
                                 (UPDATE_AT + first + 40, "update", 3 * refi),
                                 (UPDATE_AT + first + 60, "retrain", 2 * refi)]
                             for c in range(settings.num_channels)}
        return settings

    async def body(self):
        env = self.env
        ports = self.cfg.num_ports
        traffic = Traffic(self.rng, self.blocks(64), ids=4, read_share=0.6)
        running = cocotb.start_soon(play(env, {p: traffic.items(150) for p in range(ports)}))
        await wait_grants(env, 3)
        await running
        await env.clocks(4 * self.cfg.timing[0].t_refi)
        for phy in env.phys:
            assert len(phy.grant_log) == 3, phy.grant_log


class PowerTest(YdmTest):
    pd_idle = 64
    sr_idle = 3000

    def settings(self):
        settings = super().settings()
        settings.fields["POWER_CTRL"] = {"pd_enable": 1, "sr_enable": 1}
        settings.fields["POWER_PD_IDLE"] = {"pd_idle": self.pd_idle}
        settings.fields["POWER_SR_IDLE"] = {"sr_idle": self.sr_idle}
        return settings

    async def enters(self, state, code, timeout):
        """Wait until every device is in `state` ("power-down" or "self-refresh"), and check
        that CHAN_STATUS.POWER reads `code` while it stays there."""
        env = self.env
        start = env.cycle
        for channel, device in enumerate(env.devices):
            while True:
                if env.cycle - start > timeout:
                    raise AssertionError(f"channel {channel} not in {state} {timeout} cycles "
                                         f"after the last traffic")
                if device.power == state:
                    reading = (await env.apb.read_fields(f"CHAN_STATUS{channel}"))["power"]
                    if device.power == state:
                        assert reading == code, \
                            f"channel {channel} in {state}, CHAN_STATUS.POWER reads {reading}"
                        break
                await env.clocks(2)


@pyuvm.test()
class PowerWake(PowerTest):
    """Channels enter power-down and self-refresh on their idle timers and are woken by
    reads, writes and refresh, and reads arrive during a PHY update grant. No command may
    reach a device in power-down or self-refresh other than the exit, and none may issue
    while the update is granted, which the device model checks."""

    max_cycles = 120_000
    update_at = 9000

    def settings(self):
        settings = super().settings()
        self.upd_schedule = {c: [(self.update_at, "update", 300)]
                             for c in range(settings.num_channels)}
        return settings

    async def body(self):
        env = self.env
        blocks = self.blocks(16)
        a = env.agent(0)
        for block in blocks[:4]:
            await a.write(Ax(id=0, addr=block, len=1, size=5), [(self.rng.getrandbits(256),
                                                                 FULL)] * 2)
        await self.enters("power-down", 1, self.pd_idle + 600)
        await a.read(Ax(id=1, addr=blocks[0], len=1, size=5))

        await self.enters("self-refresh", 2, self.sr_idle + 2000)
        await play(env, {0: [read_item(Ax(id=2, addr=b, len=1, size=5)) for b in blocks[:4]],
                         1: [write_item(self.rng, Ax(id=3, addr=b, len=1, size=5))
                             for b in blocks[4:8]]})

        # reads that arrive while the update is granted wait for its end
        assert env.cycle < self.update_at, f"traffic phases ran past cycle {self.update_at}"
        granted = (1 << self.cfg.num_channels) - 1
        while read_int(env.dut.phy_upd_ack_o) != granted:
            await env.clocks(1)
        await play(env, {0: [read_item(Ax(id=4, addr=b, len=1, size=5)) for b in blocks[8:12]],
                         1: [read_item(Ax(id=5, addr=b, len=1, size=5))
                             for b in blocks[4:8]]})
        await wait_grants(env, 1)
        for device in env.devices:
            assert device.stats["PDE"] >= 2 and device.stats["SRE"] >= 1, dict(device.stats)


@pyuvm.test()
class ReviewUpdateInSr(PowerTest):
    """A PHY update and a retraining request arrive while the channels are in self-refresh
    with no traffic. Both must be granted, the window counting from the self-refresh exit."""

    pd_idle = 32
    sr_idle = 200
    max_cycles = 40_000

    def settings(self):
        settings = super().settings()
        self.upd_schedule = {c: [(UPDATE_AT, "update", 30), (UPDATE_AT + 3000, "retrain", 30)]
                             for c in range(settings.num_channels)}
        return settings

    async def body(self):
        env = self.env
        await self.enters("self-refresh", 2, UPDATE_AT - 100)
        await wait_grants(env, 2)
        await play(env, {0: [read_item(Ax(id=1, addr=b, len=1, size=5))
                             for b in self.blocks(4)]})


@pyuvm.test()
class ReviewSrDebt(PowerTest):
    """A channel enters self-refresh owing refreshes (built up behind a PHY update) and
    leaves it about 100 cycles later, and a second update is granted at the exit. The debt
    kept through self-refresh must be repaid: the debt counted from the commands must stay
    within the postpone limit and the credits of the holds, and must match REFRESH_DEBT at
    the end. Every bank must be refreshed within its window."""

    pd_idle = 16
    sr_idle = 48
    max_cycles = 80_000
    postpone = 48

    def settings(self):
        settings = super().settings()
        settings.fields["REF_CTRL"] = {"enable": 1, "per_bank": 1,
                                       "postpone_limit": self.postpone, "pullin_limit": 0}
        refi = settings.timing[0].t_refi // 16
        hold = 40 * refi
        self.second = UPDATE_AT + hold + 2000
        self.upd_schedule = {c: [(UPDATE_AT, "update", hold), (self.second, "update", hold)]
                             for c in range(settings.num_channels)}
        return settings

    async def body(self):
        env = self.env
        amap = self.cfg.address_map()
        self.running = True

        # traffic keeps the channel awake until the update holds the bus
        def stream():
            index = 0
            while self.running:
                yield read_item(Ax(id=index % 4, addr=amap.to_addr(0, index % 16, 9, index % 64),
                                   len=1, size=5))
                index += 1
        traffic = cocotb.start_soon(play(env, {0: stream()}))
        while not env.phys[0].grant_log and not env.phys[0]._requests:
            await env.clocks(8)
        self.running = False
        await traffic
        await wait_grants(env, 1)
        hold_end = env.phys[0].grant_log[0]["fall"]

        # idle into self-refresh, then woken about 100 cycles later
        while env.devices[0].power != "self-refresh":
            await env.clocks(4)
        entry = env.cycle
        kept = env.debts[0].debt
        refreshes = [c for c, _, cmd in env.commands[0]
                     if cmd.name in ("REFPB", "REFAB") and hold_end <= c <= entry]
        assert kept > 0, f"self-refresh entered in cycle {entry} with debt {kept}, so no " \
                         f"debt is kept through it"
        await env.clocks(100)
        await play(env, {0: [read_item(Ax(id=1, addr=b, len=1, size=5))
                             for b in self.blocks(4)]})
        await wait_grants(env, 2)
        await env.clocks(3 * self.cfg.timing[0].t_refi)
        self.logger.info(f"self-refresh entered in cycle {entry} with debt {kept} after "
                         f"{len(refreshes)} refreshes since the hold ended in cycle {hold_end}")

        # the controller's own debt agrees with the one counted from the commands
        snapshot, readings = await env.snapshot_counters()
        reading = readings[0]
        counted = {max(env.debts[0].at(c), 0) for c in range(snapshot - 2, snapshot + 3)}
        self.logger.info(f"REFRESH_DEBT {reading['refresh_debt']}, counted {sorted(counted)}, "
                         f"largest counted {env.debts[0].peak}")
        assert any(abs(reading["refresh_debt"] - value) <= 1 for value in counted), \
            f"REFRESH_DEBT reads {reading['refresh_debt']}, the commands since " \
            f"initialization leave {sorted(counted)}"


@pyuvm.test()
class ReviewRefreshAge(YdmTest):
    """Refresh debt held near the largest postpone limit for several refresh rounds while
    row-hit streams keep some banks busy, so the refresh order favours the others. Every
    bank must still be refreshed within the device window."""

    max_cycles = 80_000

    def settings(self):
        settings = super().settings()
        settings.fields["REF_CTRL"] = {"enable": 1, "per_bank": 1, "postpone_limit": 63,
                                       "pullin_limit": 0}
        return settings

    async def body(self):
        env = self.env
        amap = self.cfg.address_map()
        timing = self.cfg.timing[0]
        self.running = True

        def stream(bank):
            index = 0
            while self.running:
                address = amap.to_addr(0, bank, 7, index % 64)
                yield read_item(Ax(id=index % 4, addr=address, len=1, size=5))
                index += 1
        ports = self.cfg.num_ports
        traffic = cocotb.start_soon(play(env, {p: stream(p % 4) for p in range(ports)}))
        await env.clocks(6 * timing.t_refi)
        self.running = False
        await traffic


@pyuvm.test()
class ReviewUrgentMode(YdmTest):
    """A partial write and a read held on it become urgent during a long held switch while
    another port streams row-hit reads. After the switch both must complete."""

    max_cycles = 60_000
    stall_limit = 6000

    def settings(self):
        settings = super().settings()
        settings.program = Program.build(switch="switch_hold")
        settings.lock_cycles = 800
        settings.fields["SCHED_AGE"] = {"age_cap": 128}
        return settings

    async def body(self):
        env = self.env
        amap = self.cfg.address_map()
        b = env.agent(self.cfg.num_ports - 1)
        self.running = True

        def stream():
            index = 0
            while self.running:
                yield read_item(Ax(id=index % 4, addr=amap.to_addr(0, 9, 3, index % 64), len=1,
                                   size=5))
                index += 1
        streaming = cocotb.start_soon(play(env, {0: stream()}))
        await env.clocks(200)
        target = amap.to_addr(0, 2, 6, 5)
        ax = Ax(id=5, addr=target, len=1, size=5)
        write = cocotb.start_soon(b.write(ax, [(self.rng.getrandbits(256), 0x00FF00FF),
                                               (0, 0)]))
        read = cocotb.start_soon(self.later(2, b.read(ax)))
        await env.clocks(4)
        requested, _ = await switch(env, 2)
        start = env.cycle
        await write
        await read
        waited = env.cycle - start
        self.running = False
        await streaming
        assert waited < 4000, f"held write and read took {waited} cycles after the switch"
