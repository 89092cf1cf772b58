import random
from bisect import bisect_left, bisect_right

import cocotb
import pyuvm
from cocotb.triggers import FallingEdge

from env.base_test import YdmTest
from env.monitor import read_int
from env.sequences import play, read_item, write_item
from model.burst import Ax
from model.refresh_debt import (COUNT_LEAD, bound_for_set, close_wait, limit_low,
                                maintenance_wait, per_bank_holds, refresh_due_wait,
                                refresh_interval, refresh_keeps_up, temperature_wait,
                                urgent_lead)

# the derating table index is bits 5:3 of the temperature value
TEMP_MASK = 0x38
TEMP_SHIFT = 3
TEMP_INDEX = 1

# cycles the engine may take to follow a change of G, and the APB read after them
FOLLOW_CYCLES = 20
APB_ACCESS = 3


class DebtAtLimit(YdmTest):
    """Row-hit streams to every bank of every channel from every port, with writes and a few
    misses mixed in, keep the refresh debt at REF_CTRL.POSTPONE_LIMIT at the top operating
    point and the derating that the temperature read returns. Temperature reads and
    calibration commands fall due at intervals that sweep over the phase of the refresh
    credits, so a refresh due at the limit also waits behind them, behind tWR, tRAS and
    turnarounds of its bank and behind the refresh before it.

    The debt counted from the command log must never pass the limit (model.refresh_debt,
    no slack), every refresh due at the limit must issue within D_ref cycles of the credit
    that brought the debt there, and the device model checks every bank's window."""

    max_cycles = 90_000
    stall_limit = 5_000
    per_bank = 1
    # G + 1 at derating shift 1, the lowest limit for which the specification bounds the debt
    postpone = 6
    pullin = 8
    shift = 1
    traffic_cycles = 24_000
    # both fall due together, and their phase to the credits moves by 49 cycles each time
    temp_interval = 397
    cal_interval = 397
    write_share = 0.3
    miss_share = 0.2
    # share of the pieces that go to the first `hot_banks` banks of a channel
    hot_banks = 16
    hot_share = 1.0
    outstanding = 32
    # credits near the limit that a run must meet for its result to count
    least_near = 20

    def settings(self):
        settings = super().settings()
        timing = settings.timing[settings.init_point]
        if not refresh_keeps_up(timing, self.shift):
            raise AssertionError(f"derating shift {self.shift} is beyond what the "
                                 f"specification allows for point {settings.init_point}")
        settings.fields["REF_CTRL"] = {"enable": 1, "per_bank": self.per_bank,
                                       "temp_enable": 1, "cal_enable": 1,
                                       "postpone_limit": self.postpone,
                                       "pullin_limit": self.pullin}
        settings.fields["REF_TEMP"] = {"temp_interval": self.temp_interval}
        settings.fields["REF_TEMP_MR"] = {"temp_mr_addr": 4, "temp_mask": TEMP_MASK,
                                          "temp_shift": TEMP_SHIFT}
        settings.fields["REF_DERATE"] = {f"derate{TEMP_INDEX}": self.shift}
        settings.fields["REF_CAL"] = {"cal_interval": self.cal_interval,
                                      "cal_seq_entry": settings.program.entry["calibration"]}
        return settings

    def table_shift(self):
        """The specification's S with TEMP_ENABLE set: the largest derating table entry."""
        return max(self.cfg.field_value("REF_DERATE", f"derate{i}") for i in range(8))

    def checked_bound(self):
        """The debt bound of the timing set in use, at the largest shift of the run."""
        timing = self.cfg.timing[self.cfg.init_point]
        return bound_for_set(timing, self.table_shift(), self.postpone)

    async def bring_up(self):
        env = self.env
        # a breach is reported with the whole run's figures rather than at once
        for device in env.devices:
            device.raise_errors = False
            device.set_temperature(TEMP_INDEX << TEMP_SHIFT, self.shift)
        # the tests run at one point, so the bound is that of its set alone
        for debt in env.debts:
            debt.set_bound(self.checked_bound())
        self.ready_cycle = None
        watch = cocotb.start_soon(self.watch_ready())
        await super().bring_up()
        while self.ready_cycle is None:
            await env.clocks(1)
        watch.cancel()

    async def watch_ready(self):
        # the AXI ports accept transfers from the cycle after initialization completes
        phy = self.env.phys[0]
        while True:
            await FallingEdge(self.env.dut.clk_i)
            if read_int(self.env.dut.arready):
                self.ready_cycle = phy.cycle
                return

    def stream(self, rng, rows):
        amap = self.cfg.address_map()
        channels = range(self.cfg.num_channels)
        while self.running:
            channel = rng.choice(channels)
            if rng.random() < self.hot_share:
                bank = rng.randrange(self.hot_banks)
            else:
                bank = rng.randrange(16)
            row = rows[(channel, bank)]
            if rng.random() < self.miss_share:
                row = rng.randrange(4096)
            ax = Ax(id=rng.randrange(8), addr=amap.to_addr(channel, bank, row, rng.randrange(64)),
                    len=1, size=5)
            if rng.random() < self.write_share:
                yield write_item(rng, ax)
            else:
                yield read_item(ax)

    async def traffic(self, rows):
        await self.burst(rows, self.traffic_cycles)

    async def read_limit_low(self):
        return [(await self.env.apb.read_fields(f"CHAN_STATUS{channel}"))["ref_limit_low"]
                for channel in range(self.cfg.num_channels)]

    async def limit_low_in_force(self):
        """CHAN_STATUS.REF_LIMIT_LOW of every channel once the derating of the test is in
        force and the engine has had time to follow it."""
        env = self.env
        timing = self.cfg.timing[self.cfg.init_point]
        interval = refresh_interval(timing, self.shift)
        # the first temperature read falls due TEMP_INTERVAL after the settings
        limit = env.cycle + 2 * self.temp_interval + temperature_wait(timing) + 1_000
        while env.cycle < limit and any(debt.interval != interval for debt in env.debts):
            await env.clocks(1)
        await env.clocks(FOLLOW_CYCLES + 1)
        readings = await self.read_limit_low()
        self.logger.info(f"CHAN_STATUS.REF_LIMIT_LOW with the derating in force: {readings}")
        return readings

    async def burst(self, rows, cycles):
        self.running = True
        per_port = {port: self.stream(random.Random(self.rng.random()), rows)
                    for port in range(self.cfg.num_ports)}
        traffic = cocotb.start_soon(play(self.env, per_port))
        await self.env.clocks(cycles)
        self.running = False
        await traffic

    async def body(self):
        env = self.env
        timing = self.cfg.timing[self.cfg.init_point]
        rows = {(channel, bank): self.rng.randrange(4096)
                for channel in range(self.cfg.num_channels) for bank in range(16)}
        for port in range(self.cfg.num_ports):
            env.agent(port).driver.limit = self.outstanding
        status = cocotb.start_soon(self.limit_low_in_force())
        try:
            await self.traffic(rows)
        finally:
            for channel, debt in enumerate(env.debts):
                if debt.breaches:
                    self.logger.error(f"channel {channel}: debt above the bound {debt.bound} "
                                      f"(postpone limit {self.postpone}) in "
                                      f"{len(debt.breaches)} cycles, first (cycle, debt) "
                                      f"{debt.breaches[:5]}")
        limit_low_early = await status
        limit_low_late = await self.read_limit_low()
        self.logger.info(f"CHAN_STATUS.REF_LIMIT_LOW at the end of traffic: {limit_low_late}")

        d_ref = refresh_due_wait(timing)
        # the urgent threshold U of the specification, with the derating of the test
        near = max(self.postpone - urgent_lead(timing, self.shift), 1)
        all_bank = not (self.per_bank and per_bank_holds(timing, self.shift))
        if all_bank:
            step = timing.t_rfcab
        else:
            step = max(timing.t_pbr2pbr, close_wait(timing) + timing.t_rp + 8)
        temp_mr = self.cfg.field_value("REF_TEMP_MR", "temp_mr_addr")
        figures = []
        checked = []
        for channel, debt in enumerate(env.debts):
            start = debt.history[0][0]
            lead = self.ready_cycle - 1 - start
            waits = due_waits(debt.history, self.postpone)
            log = env.commands[channel]
            firsts, gaps = urgent_waits(debt.history, log, near, temp_mr)
            held = hold_windows(env.phys[channel].grant_log, debt, timing)
            firsts = [(cycle, wait) for cycle, wait in firsts
                      if not overlaps(held, cycle, cycle + wait)]
            gaps, changes = gap_steps(gaps, log, held, timing, step)
            checked.append((firsts, gaps))
            stats = env.devices[channel].stats
            figure = {
                "channel": channel, "count_lead": lead, "interval": debt.interval,
                "shifts": debt.shifts, "peak": debt.peak,
                "breaches": len(debt.breaches),
                "largest_held": max((d for _, d in debt.breaches), default=None),
                "first_breaches": debt.breaches[:5],
                "near_limit": near, "credits_near_limit": credits_reaching(debt.history, near),
                "due_at_limit": len(waits), "longest_wait": max((w for _, w in waits), default=None),
                "d_ref": d_ref, "urgent_step": step,
                "urgent_first_longest": max((w for _, w in firsts), default=None),
                "urgent_gap_longest": max((w - n * maintenance_wait(timing)
                                           for _, w, n, _ in gaps), default=None),
                "urgent_gaps_across_mode_change": changes,
                "hold_windows": len(held), "repayments": len(debt.repayments),
                "overpaid": [entry for entry in debt.overpaid if entry[1] == "REFAB"][:5],
                # a REFPB at a bank's own deadline may come at any debt
                "refpb_below_floor": [entry for entry in debt.overpaid
                                      if entry[1] == "REFPB"][:5],
                "early_refabs": early_refabs(debt.payments, near, self.pullin)[:5],
                "limit_low": (limit_low_early[channel], limit_low_late[channel]),
                "refpb": stats["REFPB"], "refab": stats["REFAB"], "writes": stats["WR"],
                "reads": stats["RD"], "turnarounds": stats["turnarounds"],
                "row_hits": stats["row_hits"], "row_misses": stats["row_misses"],
                "temperature_reads": sum(1 for _, _, c in log
                                         if c.name == "MRR" and c.mr_addr == temp_mr),
                "calibrations": sum(1 for _, _, c in log if c.name == "MPC"),
            }
            figures.append(figure)
            self.logger.info(f"channel {channel}: {figure}")
        env.record(self.record_name(), build=self.build, postpone=self.postpone,
                   per_bank=self.per_bank, shift=self.shift, channels=figures)

        breaches = [(f["channel"], f["breaches"], f["largest_held"], f["first_breaches"])
                    for f in figures if f["breaches"]]
        bound = env.debts[0].bound
        assert not breaches, \
            f"refresh debt above {bound} (postpone limit {self.postpone}) (channel, cycles in " \
            f"which it rose above, largest debt, first (cycle, debt)): {breaches}"
        overpaid = [(f["channel"], f["overpaid"]) for f in figures if f["overpaid"]]
        assert not overpaid, \
            f"REFABs that would take the debt below its floor, minus the larger of the " \
            f"pull-in limit {self.pullin} and 15 (channel, first (cycle, command, debt before, " \
            f"floor)): {overpaid}"
        early = [(f["channel"], f["early_refabs"]) for f in figures if f["early_refabs"]]
        assert not early, \
            f"REFABs neither due (debt at least {min(16, near)}) nor within the pull-in limit " \
            f"{self.pullin} (channel, first (cycle, debt before)): {early}"
        for figure, debt, (firsts, gaps) in zip(figures, env.debts, checked):
            channel = figure["channel"]
            # one cycle of the checker's lead is for the first interval's open start
            assert 0 <= figure["count_lead"] < COUNT_LEAD, \
                f"channel {channel}: the debt count starts {figure['count_lead']} cycles " \
                f"ahead of the end of initialization, the checker allows 0 to {COUNT_LEAD - 1}"
            assert figure["interval"] == refresh_interval(timing, self.shift), \
                f"channel {channel}: derating shifts {figure['shifts']}, expected " \
                f"{self.shift} from the temperature read"
            assert figure["temperature_reads"] >= 3 and figure["calibrations"] >= 3, \
                f"channel {channel}: {figure['temperature_reads']} temperature reads and " \
                f"{figure['calibrations']} calibrations"
            assert figure["writes"] and figure["turnarounds"] and figure["row_hits"], \
                f"channel {channel}: traffic without writes, turnarounds or row hits"
            assert figure["credits_near_limit"] >= self.least_near, \
                f"precondition: channel {channel} met {figure['credits_near_limit']} credits " \
                f"that brought the debt to {near} or more, fewer than {self.least_near}"
            if self.per_bank and per_bank_holds(timing, self.shift):
                assert figure["refpb"], f"channel {channel}: no REFPB in per-bank mode"
            else:
                assert figure["refab"] >= 2, \
                    f"channel {channel}: no REFAB after initialization with all-bank refresh"
            late = [(cycle, wait) for cycle, wait in firsts if wait > d_ref + COUNT_LEAD]
            assert not late, \
                f"channel {channel}: first urgent refreshes later than D_ref {d_ref} after the " \
                f"credit that brought the debt to the urgent threshold {near} (credit cycle, " \
                f"wait): {late[:6]}"
            slow = [(cycle, wait, count, limit) for cycle, wait, count, limit in gaps
                    if wait > limit + count * maintenance_wait(timing)]
            assert not slow, \
                f"channel {channel}: urgent refreshes more than T apart (tRFCab between REFABs), " \
                f"plus M for each temperature read or calibration between (previous cycle, " \
                f"gap, maintenance commands, T): {slow[:6]}"
        expected = limit_low(timing, self.table_shift(), self.postpone)
        wrong = [(f["channel"], f["limit_low"]) for f in figures
                 if f["limit_low"] != (expected, expected)]
        assert not wrong, \
            f"CHAN_STATUS.REF_LIMIT_LOW must read {int(expected)} with a postpone limit of " \
            f"{self.postpone} and G of {urgent_lead(timing, self.table_shift())} (channel, " \
            f"(with the derating in force, at the end of traffic)): {wrong}"

    def record_name(self):
        return f"test_refresh_limit_{type(self).__name__}_{self.build}"


def credits_reaching(history, level):
    """Credits that brought the debt to `level` or above."""
    count = 0
    previous = None
    for _, debt in history:
        if previous is not None and debt > previous and debt >= level:
            count += 1
        previous = debt
    return count


def urgent_waits(history, log, level, temp_mr):
    """The waits of urgent refreshes: (credit cycle, wait) from the credit that brought the
    debt to `level` to the first refresh after it, and (cycle, gap, maintenance commands) from
    each refresh after which the debt stayed at or above `level` to the next. A credit counted
    in the COUNT_LEAD cycles before a refresh may not yet be the controller's, so the debt
    after that refresh counts as urgent only without it. Gaps across a power-down or
    self-refresh are left out, because the specification does not count the cycles of their
    sequences."""
    maintenance = [c for c, _, cmd in log
                   if cmd.name == "MPC" or (cmd.name == "MRR" and cmd.mr_addr == temp_mr)]
    power = [c for c, _, cmd in log if cmd.name in ("PDE", "PDX", "SRE", "SRX")]
    firsts, gaps = [], []
    due = last = previous = None
    credits = []
    for cycle, debt in history:
        if previous is not None:
            if debt > previous:
                credits.append(cycle)
            if debt > previous and debt >= level and due is None and last is None:
                due = cycle
            elif debt < previous:
                if due is not None:
                    if bisect_right(power, cycle) == bisect_left(power, due):
                        firsts.append((due, cycle - due))
                    due = None
                elif last is not None and bisect_right(power, cycle) == bisect_left(power, last):
                    count = bisect_right(maintenance, cycle) - bisect_left(maintenance, last)
                    gaps.append((last, cycle - last, count))
                recent = len(credits) - bisect_right(credits, cycle - COUNT_LEAD)
                last = cycle if debt - recent >= level else None
                if last is None and debt >= level:
                    due = credits[-1]
        previous = debt
    return firsts, gaps


def hold_windows(grants, debt, timing):
    """Cycles in which the urgent refresh waits do not apply: from each update or retraining
    request until its acknowledge has fallen, and from each repayment's h until its last
    refresh can have completed."""
    windows = [(grant["request"], grant["fall"] + 1) for grant in grants]
    for entry in debt.repayments:
        end = entry["back"] if entry["back"] is not None else debt.deadline(entry)
        windows.append((entry["h"], end + timing.t_rfcab))
    return windows


def overlaps(windows, start, end):
    return any(start <= last and first <= end for first, last in windows)


def gap_steps(gaps, log, windows, timing, step):
    """The urgent gaps outside `windows` with the step T that applies to each: tRFCab from a
    REFAB to the next, `step` from a REFPB to the next. A gap between a REFPB and a REFAB,
    where the engine changes its mode, is given no step by the specification and is counted
    apart."""
    kinds = {cycle: command.name for cycle, _, command in log
             if command.name in ("REFPB", "REFAB")}
    checked = []
    changes = 0
    for cycle, wait, count in gaps:
        if overlaps(windows, cycle, cycle + wait):
            continue
        first, second = kinds.get(cycle), kinds.get(cycle + wait)
        if first != second:
            changes += 1
            continue
        checked.append((cycle, wait, count, timing.t_rfcab if first == "REFAB" else step))
    return checked, changes


def early_refabs(payments, urgent, pullin):
    """(cycle, debt before) of every REFAB that is neither due, at a debt of 16 or the urgent
    threshold, nor a pull-in within the pull-in limit. The count may run ahead of the
    controller's own, never behind it, so a REFAB found here is early by the controller's
    count too."""
    return [(cycle, before) for cycle, name, before, _ in payments
            if name == "REFAB" and before < min(16, urgent) and before - 16 < -pullin]


def due_waits(history, limit):
    """(credit cycle, wait) of every refresh due at the postpone limit: from the credit that
    brought the debt to the limit to the first refresh after it."""
    waits = []
    due = None
    previous = None
    for cycle, debt in history:
        if previous is not None:
            if debt > previous and debt >= limit and due is None:
                due = cycle
            elif debt < previous and due is not None:
                waits.append((due, cycle - due))
                due = cycle if debt >= limit else None
        previous = debt
    return waits


@pyuvm.test()
class DebtAtLimitPerBank(DebtAtLimit):
    pass


@pyuvm.test()
class DebtAtLimitPerBankHigh(DebtAtLimit):
    """Nearly all pieces go to six banks of each channel. Below the limit the engine then
    refreshes only the other ten banks of each round, so the debt climbs to the largest
    postpone limit by six credits a round."""

    postpone = 63
    hot_banks = 6
    hot_share = 0.97
    miss_share = 0.05
    traffic_cycles = 40_000


@pyuvm.test()
class DebtAtLimitPerBankLowest(DebtAtLimit):
    """The smallest postpone limit with no pull-in. A REFAB then pays no more than the debt
    it meets, and it runs for tRFCab, longer than two credit intervals."""

    postpone = 1
    pullin = 0
    miss_share = 0.05

    def build_phase(self):
        super().build_phase()
        # the traffic of a run in which a temperature read and a calibration command met a
        # refresh at the limit
        self.rng = random.Random(self.seed * 7919 + 2)


@pyuvm.test()
class DebtAtLimitAllBank(DebtAtLimit):
    per_bank = 0
    postpone = 22
    shift = 3


@pyuvm.test()
class DebtAtLimitAllBankHigh(DebtAtLimit):
    per_bank = 0
    postpone = 63
    shift = 3


@pyuvm.test()
class DebtAtLimitAllBankLow(DebtAtLimit):
    per_bank = 0
    postpone = 4
    shift = 3


@pyuvm.test()
class DebtAtLimitConstraint(DebtAtLimit):
    """Per-bank refresh enabled at a derating at which the per-bank constraint fails, so
    the engine refreshes all banks."""

    postpone = 24
    shift = 2


@pyuvm.test()
class DebtAcrossPowerDown(DebtAtLimit):
    """Bursts of the same traffic with idle gaps, and power-down on its idle timer. The
    channel powers down below the limit, wakes for the refresh due at the limit and for the
    temperature reads and calibration commands, and powers down again. Across a power-down
    entry and the exit that follows it the debt may pass the limit by one credit, and the
    excess must be repaid by the deadline of the specification's repayment."""

    pd_idle = 16
    bursts = 20

    def settings(self):
        settings = super().settings()
        settings.fields["POWER_CTRL"] = {"pd_enable": 1, "sr_enable": 0}
        settings.fields["POWER_PD_IDLE"] = {"pd_idle": self.pd_idle}
        return settings

    async def traffic(self, rows):
        for _ in range(self.bursts):
            await self.burst(rows, self.rng.randrange(300, 900))
            await self.env.quiesce()
            await self.env.clocks(self.rng.randrange(400, 1500))

    async def body(self):
        await super().body()
        for channel, log in enumerate(self.env.commands):
            entries = sum(1 for _, _, c in log if c.name == "PDE")
            woken = 0
            exited = False
            for _, _, command in log:
                if command.name == "PDX":
                    exited = True
                elif command.name in ("PDE", "ACT", "RD", "WR"):
                    exited = False
                elif exited and command.name in ("REFPB", "REFAB"):
                    woken += 1
                    exited = False
            self.logger.info(f"channel {channel}: {entries} power-down entries, {woken} exits "
                             f"for a refresh")
            assert entries >= self.bursts and woken >= 3, \
                f"precondition: channel {channel} entered power-down {entries} times and left " \
                f"it {woken} times for a refresh"



@pyuvm.test()
class DebtAtLimitFallback(DebtAtLimit):
    """The smallest postpone limit with no pull-in, and the all-bank fallback after 16
    cycles at the limit. A fallback REFAB pays no more than the debt it meets, and it runs
    for tRFCab, longer than two credit intervals."""

    postpone = 1
    pullin = 0
    miss_share = 0.05

    def settings(self):
        settings = super().settings()
        settings.fields["REF_FALLBACK"] = {"fallback_cycles": 16}
        return settings


class IdleGaps:
    """Bursts of the traffic with idle gaps, in which the engine pulls refreshes in."""

    bursts = 16

    async def traffic(self, rows):
        for _ in range(self.bursts):
            await self.burst(rows, self.rng.randrange(300, 900))
            await self.env.quiesce()
            await self.env.clocks(self.rng.randrange(400, 1500))


@pyuvm.test()
class DebtAtLimitAllBankNoPullIn(IdleGaps, DebtAtLimit):
    """All-bank refresh at derating shift 3 with a postpone limit of G + 1 and no pull-in, so
    the urgent threshold is 1. Every REFAB is urgent and pays down to minus 15 at most, and
    none may be pulled in during the idle gaps."""

    per_bank = 0
    postpone = 22
    pullin = 0
    shift = 3


@pyuvm.test()
class DebtAtLimitAllBankPullIn(IdleGaps, DebtAtLimit):
    """All-bank refresh at derating shift 3 with a postpone limit of G + 1 and the pull-in
    limit at 15, where the REFAB floor is the pull-in limit. The idle gaps pull REFABs in
    down to minus 15."""

    per_bank = 0
    postpone = 22
    pullin = 15
    shift = 3


@pyuvm.test()
class DebtAtLimitFallbackRepayment(IdleGaps, DebtAtLimit):
    """Per-bank refresh at derating shift 1 with a postpone limit of G + 1, no pull-in and
    the all-bank fallback after 16 cycles at the limit. PHY updates that hold the command bus
    for about 8 credits push the debt above the limit, and the excess is repaid with REFABs
    that take the debt below zero, down to minus 15 at most."""

    postpone = 6
    pullin = 0
    miss_share = 0.05
    hold = 460
    updates = (3_000, 9_000, 15_000, 21_000)

    def settings(self):
        settings = super().settings()
        settings.fields["REF_FALLBACK"] = {"fallback_cycles": 16}
        self.upd_schedule = {channel: [(cycle, "update", self.hold) for cycle in self.updates]
                             for channel in range(settings.num_channels)}
        return settings

    async def body(self):
        await super().body()
        for channel, debt in enumerate(self.env.debts):
            grants = len(self.env.phys[channel].grant_log)
            refabs = sum(1 for _, name, _, _ in debt.payments if name == "REFAB")
            assert grants == len(self.updates) and len(debt.repayments) >= 2 and refabs >= 2, \
                f"precondition: channel {channel} had {grants} updates, " \
                f"{len(debt.repayments)} repayments and {refabs} REFABs"


@pyuvm.test()
class LimitLowAtRunTime(DebtAtLimit):
    """CHAN_STATUS.REF_LIMIT_LOW under traffic while G moves across a postpone limit of 8.
    The temperature reads return table index 1, and index 5 is never selected, so its entry
    raises G without changing the refresh rate. G moves through TEMP_ENABLE, the table, and
    a temperature read that ends a shift kept in force after the table was rewritten below
    it. After every write the bit must read its new value once 20 cycles and an APB access
    have passed, and keep it."""

    postpone = 8
    shift = 0
    spare = 5
    # the largest shift of the run, for the debt bound
    highest = 3
    least_reads = 6

    def settings(self):
        settings = super().settings()
        settings.fields["REF_DERATE"] = {f"derate{TEMP_INDEX}": 0, f"derate{self.spare}": 2}
        return settings

    def checked_bound(self):
        timing = self.cfg.timing[self.cfg.init_point]
        return bound_for_set(timing, self.highest, self.postpone)

    def expected(self, shift):
        return int(limit_low(self.cfg.timing[self.cfg.init_point], shift, self.postpone))

    @property
    def cycle(self):
        return self.env.phys[0].cycle

    async def poll(self, until, reads, stop=None):
        """Read the bit of channel 0 until cycle `until` or until `stop` returns True, keeping
        (start, end, value)."""
        while self.cycle < until and not (stop and stop()):
            start = self.cycle
            value = (await self.env.apb.read_fields("CHAN_STATUS0"))["ref_limit_low"]
            reads.append((start, self.cycle, value))

    async def rewrite(self, register, **fields):
        await self.env.apb.write_fields(register, **fields)
        return self.cycle

    def follows(self, name, reads, changed, before, after):
        """Every read that ends before `changed` gives `before`, and every read that ends
        more than FOLLOW_CYCLES + APB_ACCESS after it gives `after`."""
        wrong = [(start, end, value) for start, end, value in reads
                 if (end < changed and value != before)
                 or (end > changed + FOLLOW_CYCLES + APB_ACCESS and value != after)]
        late = [read for read in reads if read[1] > changed + FOLLOW_CYCLES + APB_ACCESS]
        self.logger.info(f"{name}: change in cycle {changed}, {before} to {after}, "
                         f"reads (start, end, value) {reads[:3]} ... {reads[-2:]}")
        self.results.append((name, changed, before, after, wrong[:4], len(late)))

    async def wait_temperature_read(self):
        """Wait until the data of the next temperature read has returned."""
        log = self.env.commands[0]
        temp_mr = self.cfg.field_value("REF_TEMP_MR", "temp_mr_addr")
        seen = len(log)
        while not any(c.name == "MRR" and c.mr_addr == temp_mr for _, _, c in log[seen:]):
            await self.env.clocks(1)
        timing = self.env.devices[0].t
        await self.env.clocks(timing.rl + timing.n + 8)

    async def wait_shift(self, shift):
        """Wait until the counted debt runs at `shift` and return the cycle it took effect."""
        debt = self.env.debts[0]
        while debt.interval != refresh_interval(self.env.devices[0].t, shift):
            await self.env.clocks(1)
        return debt.shifts[-1][0]

    async def steps(self):
        env = self.env
        device = env.devices[0]
        span = 4 * (FOLLOW_CYCLES + APB_ACCESS)

        # table and enable
        await env.clocks(FOLLOW_CYCLES + 1)
        reads = []
        start = self.cycle
        await self.poll(start + span, reads)
        self.follows("settings", reads, start, self.expected(2), self.expected(2))

        changes = [
            ("TEMP_ENABLE cleared", "REF_CTRL", {"temp_enable": 0}, 2, 0),
            ("TEMP_ENABLE set", "REF_CTRL", {"temp_enable": 1}, 0, 2),
            ("table lowered", "REF_DERATE", {f"derate{self.spare}": 0}, 2, 0),
            ("table raised", "REF_DERATE", {f"derate{self.spare}": 3}, 0, 3),
            ("table lowered again", "REF_DERATE", {f"derate{self.spare}": 0}, 3, 0),
        ]
        for name, register, fields, before, after in changes:
            reads = []
            changed = await self.rewrite(register, **fields)
            await self.poll(changed + span, reads)
            self.follows(name, reads, changed, self.expected(before), self.expected(after))

        # a shift of 2 in force, kept after the table is rewritten below it
        await self.wait_temperature_read()
        device.set_temperature(TEMP_INDEX << TEMP_SHIFT, 2)
        reads = []
        changed = await self.rewrite("REF_DERATE", **{f"derate{TEMP_INDEX}": 2})
        await self.poll(changed + span, reads)
        self.follows("table entry in use raised", reads, changed, self.expected(0),
                     self.expected(2))
        await self.wait_shift(2)
        await self.wait_temperature_read()
        device.set_temperature(TEMP_INDEX << TEMP_SHIFT, 0)
        reads = []
        written = await self.rewrite("REF_DERATE", **{f"derate{TEMP_INDEX}": 0})
        ended = []
        poll = cocotb.start_soon(self.poll(written + 10 * self.temp_interval, reads,
                                           stop=lambda: ended))
        ended.append(await self.wait_shift(0))
        await poll
        changed = ended[0]
        await self.poll(changed + span, reads)
        self.follows("shift in force ended by a temperature read", reads, changed,
                     self.expected(2), self.expected(0))
        self.kept = [(start, end, value) for start, end, value in reads
                     if written < start and end < changed and value != self.expected(2)]

    async def body(self):
        env = self.env
        rows = {(channel, bank): self.rng.randrange(4096)
                for channel in range(self.cfg.num_channels) for bank in range(16)}
        for port in range(self.cfg.num_ports):
            env.agent(port).driver.limit = self.outstanding
        self.results = []
        self.running = True
        per_port = {port: self.stream(random.Random(self.rng.random()), rows)
                    for port in range(self.cfg.num_ports)}
        traffic = cocotb.start_soon(play(env, per_port))
        try:
            await self.steps()
        finally:
            self.running = False
        await traffic

        debt = env.debts[0]
        overpaid = [entry for entry in debt.overpaid if entry[1] == "REFAB"]
        env.record(self.record_name(), build=self.build, postpone=self.postpone,
                   results=self.results, peak=debt.peak, bound=debt.bound,
                   shifts=debt.shifts, overpaid=debt.overpaid[:5])
        assert not debt.breaches, \
            f"refresh debt above {debt.bound} (postpone limit {self.postpone}) in " \
            f"{len(debt.breaches)} cycles, first (cycle, debt) {debt.breaches[:5]}"
        assert not overpaid, \
            f"REFABs that would take the debt below its floor (first (cycle, command, " \
            f"debt before, floor)): {overpaid[:5]}"
        wrong = [(name, changed, before, after, reads)
                 for name, changed, before, after, reads, _ in self.results if reads]
        assert not wrong, \
            f"CHAN_STATUS.REF_LIMIT_LOW did not follow G within {FOLLOW_CYCLES} cycles and " \
            f"an APB access (step, cycle of the change, before, after, first wrong reads " \
            f"(start, end, value)): {wrong}"
        assert not self.kept, \
            f"CHAN_STATUS.REF_LIMIT_LOW fell while a shift of 2 was still in force after the " \
            f"table was rewritten below it (start, end, value): {self.kept[:4]}"
        few = [(name, count) for name, _, _, _, _, count in self.results
               if count < self.least_reads]
        assert not few, f"precondition: steps with fewer than {self.least_reads} reads " \
                        f"after the follow time: {few}"
