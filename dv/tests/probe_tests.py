import random
from pathlib import Path

import cocotb
import pyuvm
from cocotb.triggers import Event

from env.base_test import YdmTest
from env.env import REFRESH_WINDOW
from env.sequences import play
from model.refresh_debt import (COUNT_LEAD, hold_fits, refresh_interval, temperature_wait,
                                urgent_lead)

from feature_tests import mixed_traffic

MOMENTS = ("power-down", "self-refresh", "entry", "exit", "credit", "urgent", "after hold",
           "traffic")


class CommandWatch:
    """Wakes a waiting coroutine at the next command of a set of names on channel 0."""

    def __init__(self, env):
        self.env = env
        self.names = None
        self.seen = None
        self.fired = Event()
        env.phys[0].listeners.append(self.command)

    def arm(self, names):
        self.names = set(names)
        self.seen = None
        self.fired.clear()

    def command(self, cycle, slot, cmd):
        if self.names is not None and cmd.name in self.names:
            self.seen = (cycle, cmd.name)
            self.names = None
            self.fired.set()


class PowerDownEntry:
    """Holds every PDE of channel 0 to the entry rule of Power-down and self-refresh: no
    entry while the refresh debt is at or above the postpone limit or a refresh is in
    progress. The debt counted from the commands may run ahead of the controller's own by
    ``COUNT_LEAD`` cycles, so the debt must have been at the limit that long."""

    def __init__(self, env):
        self.env = env
        self.limit = env.settings.postpone_limit
        self.busy_until = 0
        env.phys[0].listeners.append(self.command)

    def command(self, cycle, slot, cmd):
        timing = self.env.devices[0].t
        if cmd.name == "REFPB":
            self.busy_until = max(self.busy_until, cycle + timing.t_rfcpb)
        elif cmd.name == "REFAB":
            self.busy_until = max(self.busy_until, cycle + timing.t_rfcab)
        if cmd.name != "PDE":
            return
        device = self.env.devices[0]
        debt = self.env.debts[0]
        now, before = debt.at(cycle), debt.at(cycle - COUNT_LEAD)
        if None not in (now, before) and min(now, before) >= self.limit:
            device.fail(cycle, "power-down entry", f"PDE with the refresh debt at {now}, "
                                                   f"postpone limit {self.limit}")
        if cycle < self.busy_until:
            device.fail(cycle, "power-down entry", f"PDE with a refresh in progress until "
                                                   f"cycle {self.busy_until}")


@pyuvm.test()
class PowerHoldProbe(YdmTest):
    """Power-down and self-refresh on short idle timers, per-bank or all-bank refresh,
    temperature reads and bursts of random traffic with idle gaps, and PHY update and
    retraining requests raised in power-down, in self-refresh, at a power-down or
    self-refresh entry or exit, at a refresh credit, at the urgent threshold, right after a
    hold ends or in traffic. Every setting, length and moment is drawn from the seed.

    The PHY model holds every acknowledge to its window (Update and retraining) and to the
    active state, and a pending request to wake the channel within the window. Every PDE is
    held to the entry rule of Power-down and self-refresh. The device model checks every
    command, the refresh window and the count rule, the debt checker the postpone limit and
    the repayment after each hold, and the scoreboard every read."""

    max_cycles = 100_000
    request_budget = 60_000

    def settings(self):
        settings = super().settings()
        draw = random.Random(self.seed * 15_485_863 + 29)
        timing = settings.timing[settings.init_point]
        self.shift = draw.choice((0, 0, 1))
        interval = refresh_interval(timing, self.shift)
        self.longest = draw.choice((2, 8, 20, 40, 60)) * interval
        # two holds back to back stop traffic for twice the longest
        self.stall_limit = 3 * self.longest + 12_000
        limits = [limit for limit in range(8, 57, 4)
                  if limit > urgent_lead(timing, self.shift)
                  and hold_fits(timing, self.shift, self.longest, limit, REFRESH_WINDOW)]
        per_bank = int(draw.random() < 0.7)
        temp_interval = draw.randint(temperature_wait(timing), 3000)
        calibration = int(draw.random() < 0.5)
        settings.fields["REF_CTRL"] = {"enable": 1, "per_bank": per_bank, "temp_enable": 1,
                                       "cal_enable": calibration,
                                       "postpone_limit": draw.choice(limits),
                                       "pullin_limit": draw.randint(0, 8)}
        self.fallback = draw.choice((0, 0, 256, 1024, 4096))
        settings.fields["REF_FALLBACK"] = {"fallback_cycles": self.fallback}
        settings.fields["REF_TEMP"] = {"temp_interval": temp_interval}
        self.derate = {i: draw.choice((0, self.shift)) for i in range(8)}
        self.derate[draw.randrange(8)] = self.shift
        settings.fields["REF_DERATE"] = {f"derate{i}": s for i, s in self.derate.items()}
        settings.fields["REF_CAL"] = {"cal_interval": draw.randint(temperature_wait(timing),
                                                                   4000),
                                      "cal_seq_entry": settings.program.entry["calibration"]}
        self_refresh = int(draw.random() < 0.8)
        settings.fields["POWER_CTRL"] = {"pd_enable": 1, "sr_enable": self_refresh}
        settings.fields["POWER_PD_IDLE"] = {"pd_idle": draw.randint(4, 96)}
        settings.fields["POWER_SR_IDLE"] = {"sr_idle": draw.randint(150, 1500)}
        settings.fields["PHY_UPD"] = {"upd_window": draw.choice((192, 256, 512, 1024))}
        self.requests = draw.randint(10, 20)
        self.bursts = draw.randint(8, 16)
        self.moments = [m for m in MOMENTS if self_refresh or m != "self-refresh"]
        self.drawn = {"ref_ctrl": settings.fields["REF_CTRL"], "fallback": self.fallback,
                      "temp_interval": temp_interval, "derate": self.derate,
                      "power": settings.fields["POWER_CTRL"],
                      "pd_idle": settings.fields["POWER_PD_IDLE"]["pd_idle"],
                      "sr_idle": settings.fields["POWER_SR_IDLE"]["sr_idle"],
                      "upd_window": settings.fields["PHY_UPD"]["upd_window"],
                      "longest_hold": self.longest}
        return settings

    async def traffic(self, rng):
        env = self.env
        blocks = self.blocks(40, channel=0) + self.blocks(16, channel=0, bank=rng.randrange(16),
                                                          spread=False)
        traffic = mixed_traffic(rng, blocks)
        for _ in range(self.bursts):
            await play(env, {p: traffic.items(rng.randint(2, 30))
                             for p in range(self.cfg.num_ports) if rng.random() < 0.8})
            gap = rng.choice((0, 40, 200, 600, 1500, 3000))
            await env.clocks(rng.randint(gap // 2, gap + 20))
        self.traffic_done = True

    async def wait_for(self, condition, limit=4000):
        start = self.env.cycle
        while not condition():
            if self.env.cycle - start > limit:
                return False
            await self.env.clocks(1)
        return True

    async def moment(self, rng, name):
        """Wait for a drawn moment and return the cycle offset at which to raise the request,
        or None when the moment did not come."""
        env = self.env
        device = env.devices[0]
        debt = env.debts[0]
        timing = self.cfg.timing[self.cfg.init_point]
        if name in ("power-down", "self-refresh"):
            if not await self.wait_for(lambda: device.power == name):
                return None
            return rng.randint(0, 120)
        if name in ("entry", "exit"):
            names = ("PDE", "SRE") if name == "entry" else ("PDX", "SRX")
            self.watch.arm(names)
            if not await self.wait_for(self.watch.fired.is_set):
                return None
            if self.watch.seen[1] == "SRX":
                return rng.randint(0, timing.t_xsr + 6)
            return rng.randint(0, timing.t_xp + 6)
        if name == "credit":
            seen = [debt.debt]

            def credited():
                rise = None not in (debt.debt, seen[0]) and debt.debt > seen[0]
                seen[0] = debt.debt
                return rise
            if not await self.wait_for(credited, 4 * timing.t_refi):
                return None
            return rng.randint(0, 3)
        if name == "urgent":
            threshold = max(self.cfg.postpone_limit
                            - urgent_lead(timing, self.shift), 1) - rng.randint(0, 1)
            if not await self.wait_for(lambda: debt.debt is not None and debt.debt >= threshold,
                                       3 * timing.t_refi):
                return None
            return rng.randint(0, 4)
        if name == "after hold":
            return 0
        return rng.randint(0, 400)

    async def raise_requests(self, rng):
        env = self.env
        phy = env.phys[0]
        timing = self.cfg.timing[self.cfg.init_point]
        interval = refresh_interval(timing, self.shift)
        names = [rng.choice(self.moments) for _ in range(self.requests)] + [None]
        # a hold may follow another at once, never a third, so that traffic moves in between
        for index in range(1, self.requests):
            if names[index] == names[index - 1] == "after hold":
                names[index] = "traffic"
        for index in range(self.requests):
            name = names[index]
            if env.cycle > self.request_budget:
                break
            kind = rng.choice(("update", "update", "retrain"))
            hold = min(rng.choice((rng.randint(1, 40), rng.randint(60, 1200),
                                   rng.randint(self.longest // 4 + 1, self.longest))),
                       self.longest)
            grants = len(phy.grant_log)
            offset = await self.moment(rng, name)
            if offset is None:
                self.logger.info(f"request {index}: no {name} moment, raised at once")
                offset = 0
            when = phy.cycle + 1 + offset
            phy.request(kind, hold, when)
            self.raised.append({"index": index, "moment": name, "kind": kind, "hold": hold,
                                "cycle": when, "power": env.devices[0].power})
            self.logger.info(f"request {index}: {self.raised[-1]}")
            if not await self.wait_for(lambda: len(phy.grant_log) > grants
                                       and not phy.pending_requests(),
                                       self.longest + 20 * interval + 8000):
                env.fail(f"request {index} ({kind}, {name}, cycle {when}) not granted and "
                         f"ended, grants {phy.grant_log[-3:]}")
            if names[index + 1] != "after hold":
                await env.clocks(rng.randint(600, 1200) if hold > 1000 else rng.randint(0, 600))
        self.requests_done = True

    def traced(self, step):
        # on a model error, leave the debt and the requests beside the command log
        def run(cycle):
            try:
                step(cycle)
            except Exception:
                self.dump_trace()
                raise
        return run

    def dump_trace(self):
        debt = self.env.debts[0]
        lines = [f"requests {self.raised}", f"grants {self.env.phys[0].grant_log}",
                 f"repayments {debt.repayments}"]
        lines += [f"{cycle} {value}" for cycle, value in debt.history[-1500:]]
        Path("debt0.txt").write_text("\n".join(lines) + "\n")

    async def body(self):
        env = self.env
        self.logger.info(f"drawn: {self.drawn}")
        for debt in env.debts:
            debt.all_bank_repayment = self.fallback != 0
        self.watch = CommandWatch(env)
        PowerDownEntry(env)
        phy = env.phys[0]
        phy.step = self.traced(phy.step)
        dump_commands = env.dump_commands

        def dump():
            dump_commands()
            self.dump_trace()
        env.dump_commands = dump
        self.raised = []
        self.traffic_done = False
        self.requests_done = False
        device = env.devices[0]
        rng = random.Random(self.rng.random())
        value = rng.randrange(8)
        device.set_temperature(value, self.derate[value])

        traffic = cocotb.start_soon(self.traffic(random.Random(rng.random())))
        requests = cocotb.start_soon(self.raise_requests(random.Random(rng.random())))
        while not (self.traffic_done and self.requests_done):
            await env.clocks(rng.randint(1500, 6000))
            value = rng.randrange(8)
            device.set_temperature(value, self.derate[value])
        await traffic
        await requests
        await env.clocks(400)
        env.phys[0].check_end(env.phys[0].cycle)

        log = env.commands[0]
        names = [cmd.name for _, _, cmd in log]
        figures = {name: names.count(name) for name in ("PDE", "SRE", "REFPB", "REFAB", "MRR")}
        self.logger.info(f"requests: {self.raised}")
        self.logger.info(f"grants: {env.phys[0].grant_log}")
        self.logger.info(f"commands: {figures}, debt peak {env.debts[0].peak}, excess peak "
                         f"{env.debts[0].peak_excess}")
        raised = len(self.raised)
        assert len(env.phys[0].grant_log) == raised, \
            f"{len(env.phys[0].grant_log)} grants for {raised} requests"
