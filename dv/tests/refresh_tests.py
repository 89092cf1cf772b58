import random
from math import floor

import cocotb
import pyuvm

from env.base_test import YdmTest
from env.env import REFRESH_WINDOW
from env.sequences import play
from model.refresh_debt import (COUNT_LEAD, RefreshRounds, close_wait, hold_fits,
                                maintenance_wait, per_bank_holds, refresh_due_wait,
                                refresh_interval, urgent_lead)

from feature_tests import RefreshAudit, after_init, mixed_traffic
from limit_tests import hold_windows, urgent_waits
from progress_tests import ProgressTest

UPDATE_AT = 3000


def names_after_init(log):
    return [(cycle, cmd.name) for cycle, _, cmd in after_init(log)]


@pyuvm.test()
class RefreshAllBank(YdmTest):
    """REF_CTRL.PER_BANK clear under random traffic with backpressure. Only REFAB may follow
    initialization, and every channel keeps up with its credits within the postpone limit
    and runs ahead of them by no more than the pull-in limit, one REFAB of slack each way."""

    max_cycles = 60_000
    postpone = 32
    pullin = 8

    def settings(self):
        settings = super().settings()
        settings.fields["REF_CTRL"] = {"enable": 1, "per_bank": 0,
                                       "postpone_limit": self.postpone,
                                       "pullin_limit": self.pullin}
        return settings

    async def body(self):
        env = self.env
        timing = self.cfg.timing[0]
        env.backpressure()
        traffic = mixed_traffic(self.rng, self.blocks(48))
        await play(env, {p: traffic.items(400) for p in range(self.cfg.num_ports)})
        await env.clocks(3 * timing.t_refi)

        for channel, log in enumerate(env.commands):
            commands = names_after_init(log)
            per_bank = [cycle for cycle, name in commands if name == "REFPB"]
            assert not per_bank, f"channel {channel}: REFPB in cycles {per_bank[:4]} with " \
                                 f"PER_BANK clear"
            all_bank = [cycle for cycle, name in commands if name == "REFAB"]
            credits = env.devices[channel].intervals(env.phys[channel].cycle)
            paid = 16 * len(all_bank)
            self.logger.info(f"channel {channel}: {len(all_bank)} REFAB for {float(credits):.1f} "
                             f"credits")
            assert paid >= credits - self.postpone - 16, \
                f"channel {channel}: {len(all_bank)} REFAB for {float(credits):.1f} credits, " \
                f"postpone limit {self.postpone}"
            assert paid <= credits + self.pullin + 16, \
                f"channel {channel}: {len(all_bank)} REFAB for {float(credits):.1f} credits, " \
                f"pull-in limit {self.pullin}"


@pyuvm.test()
class RefreshPullIn(YdmTest):
    """Traffic, then a long idle stretch. The channel pulls refreshes in while idle, never
    more than PULLIN_LIMIT ahead of its credits (checked at every REFPB)."""

    max_cycles = 60_000
    pullin = 8

    def settings(self):
        settings = super().settings()
        settings.fields["REF_CTRL"] = {"enable": 1, "per_bank": 1, "postpone_limit": 32,
                                       "pullin_limit": self.pullin}
        return settings

    async def body(self):
        env = self.env
        timing = self.cfg.timing[0]
        audit = RefreshAudit(env)
        env.backpressure()
        traffic = mixed_traffic(self.rng, self.blocks(48))
        await play(env, {p: traffic.items(60) for p in range(self.cfg.num_ports)})
        busy = list(audit.worst)
        await env.clocks(3 * timing.t_refi)
        self.logger.info(f"REFPB ahead of credits: at most {busy} in traffic, "
                         f"{audit.worst} with the idle stretch")
        for channel, ahead in enumerate(audit.worst):
            assert ahead is not None and ahead >= 1, \
                f"channel {channel}: no refresh pulled in over {3 * timing.t_refi} idle " \
                f"cycles, most ahead {ahead}"

        # traffic resumes after the pull-in
        await play(env, {p: traffic.items(30) for p in range(self.cfg.num_ports)})


class RefreshFallback(YdmTest):
    """A PHY update holds the command bus until the refresh debt has been at the postpone
    limit for longer than FALLBACK_CYCLES. With the fallback enabled an all-bank refresh
    must follow the end of the hold. With it disabled no REFAB may follow initialization,
    because the excess of the hold is then repaid by per-bank refreshes. The device model
    checks every bank's window throughout."""

    max_cycles = 60_000
    postpone = 16
    fallback_intervals = 2
    # intervals of the hold spent at or above the limit
    over = 6

    def settings(self):
        settings = super().settings()
        settings.fields["REF_CTRL"] = {"enable": 1, "per_bank": 1,
                                       "postpone_limit": self.postpone, "pullin_limit": 0}
        self.refi = settings.timing[0].t_refi // 16
        settings.fields["REF_FALLBACK"] = {
            "fallback_cycles": self.fallback_intervals * self.refi}
        hold = (self.postpone + self.over) * self.refi
        self.upd_schedule = {c: [(UPDATE_AT, "update", hold)]
                             for c in range(settings.num_channels)}
        return settings

    async def body(self):
        env = self.env
        traffic = mixed_traffic(self.rng, self.blocks(32))
        running = cocotb.start_soon(play(env, {p: traffic.items(40)
                                               for p in range(self.cfg.num_ports)}))
        while not all(phy.grant_log for phy in env.phys):
            await env.clocks(16)
        await running
        await env.clocks(4 * 16 * self.refi)

        for channel, (log, phy) in enumerate(zip(env.commands, env.phys)):
            end = phy.grant_log[0]["fall"]
            all_bank = [cycle for cycle, name in names_after_init(log) if name == "REFAB"]
            self.check(channel, end, all_bank)

    def check(self, channel, end, all_bank):
        raise NotImplementedError


@pyuvm.test()
class RefreshFallbackOn(RefreshFallback):
    def check(self, channel, end, all_bank):
        before = [cycle for cycle in all_bank if cycle < end]
        assert not before, f"channel {channel}: REFAB in cycles {before} before the hold ended"
        after = [cycle for cycle in all_bank if cycle <= end + 4 * self.refi]
        assert after, f"channel {channel}: no REFAB within {4 * self.refi} cycles of the end " \
                      f"of the hold in cycle {end}, REFAB after it {all_bank[:4]}"


@pyuvm.test()
class RefreshFallbackOff(RefreshFallback):
    fallback_intervals = 0

    async def body(self):
        # the checker's repayment figure is per bank when the fallback is disabled
        for debt in self.env.debts:
            debt.all_bank_repayment = False
        await super().body()

    def check(self, channel, end, all_bank):
        assert not all_bank, f"channel {channel}: REFAB in cycles {all_bank[:4]} with the " \
                             f"fallback disabled"
        repaid = [entry for entry in self.env.debts[channel].repayments if entry["h"] > end]
        assert repaid, f"channel {channel}: no debt above the postpone limit after the hold " \
                       f"that ended in cycle {end}"


@pyuvm.test()
class RefreshPerBankConstraint(YdmTest):
    """Per-bank refresh under random traffic while the temperature read first asks for a
    derating shift of 2, at which tPBR2PBR breaks the per-bank constraint of the
    specification (8 * tPBR2PBR <= 7 * R), and then for no derating, at which it holds.
    While the constraint fails only REFAB may be issued, and once the derating has fallen
    per-bank refresh must return. The device model checks every bank's derated window and
    count throughout, and the debt counted from the commands must stay at the postpone
    limit."""

    max_cycles = 60_000
    postpone = 16
    # (temperature value, cycles), the table index is bits 5:3 of the value
    schedule = [(0x10, 9000), (0x00, 6000)]
    derate = {2: 2}

    def settings(self):
        settings = super().settings()
        settings.fields["REF_CTRL"] = {"enable": 1, "per_bank": 1, "temp_enable": 1,
                                       "postpone_limit": self.postpone, "pullin_limit": 4}
        settings.fields["REF_TEMP"] = {"temp_interval": 600}
        settings.fields["REF_TEMP_MR"] = {"temp_mr_addr": 4, "temp_mask": 0x38,
                                          "temp_shift": 3}
        settings.fields["REF_DERATE"] = {f"derate{i}": s for i, s in self.derate.items()}
        return settings

    async def body(self):
        env = self.env
        timing = self.cfg.timing[self.cfg.init_point]
        shifts = [self.derate.get((value & 0x38) >> 3, 0) for value, _ in self.schedule]
        assert not per_bank_holds(timing, shifts[0]) and per_bank_holds(timing, shifts[1]), \
            f"precondition: the per-bank constraint must fail at shift {shifts[0]} and hold " \
            f"at shift {shifts[1]}"
        settle = refresh_due_wait(timing)
        self.running = True
        blocks = self.blocks(64)

        def stream(rng):
            traffic = mixed_traffic(rng, blocks)
            while self.running:
                yield traffic.item()
        per_port = {p: stream(random.Random(self.rng.random()))
                    for p in range(self.cfg.num_ports)}
        for port in per_port:
            env.agent(port).driver.limit = 8
        traffic = cocotb.start_soon(play(env, per_port))
        for (value, cycles), shift in zip(self.schedule, shifts):
            for device in env.devices:
                device.set_temperature(value, shift)
            await env.clocks(cycles)
        end = env.cycle
        self.running = False
        await traffic

        figures = []
        for channel, log in enumerate(env.commands):
            changes = env.debts[channel].shifts
            hot = next((c for c, shift in changes if shift == shifts[0]), None)
            cool = next((c for c, shift in changes if shift == shifts[1] and hot is not None
                         and c > hot), None)
            assert hot is not None and cool is not None, \
                f"channel {channel}: derating changes {changes}, expected shift {shifts[0]} " \
                f"and then {shifts[1]}"
            refreshes = [(c, cmd.name) for c, _, cmd in after_init(log)
                         if cmd.name in ("REFPB", "REFAB")]
            # a refresh decided before the new rate may still issue within D_ref of it
            hot_refab = [c for c, name in refreshes if hot + settle <= c < cool
                         and name == "REFAB"]
            hot_refpb = [c for c, name in refreshes if hot + settle <= c < cool
                         and name == "REFPB"]
            cool_refpb = [c for c, name in refreshes if cool + settle <= c < end
                          and name == "REFPB"]
            cool_refab = [c for c, name in refreshes if cool + settle <= c < end
                          and name == "REFAB"]
            credits = (cool - hot - settle) / refresh_interval(timing, shifts[0])
            figures.append({"channel": channel, "derated_from": hot, "cooled_from": cool,
                            "refab_derated": len(hot_refab), "refpb_derated": len(hot_refpb),
                            "credits_derated": round(credits, 1),
                            "refpb_cooled": len(cool_refpb), "refab_cooled": len(cool_refab),
                            "debt_peak": env.debts[channel].peak})
            assert not hot_refpb, f"channel {channel}: REFPB in cycles {hot_refpb[:4]} while " \
                                  f"the per-bank constraint fails from cycle {hot}"
            assert 16 * len(hot_refab) >= credits - self.postpone - 16, \
                f"channel {channel}: {len(hot_refab)} REFAB for {credits:.1f} credits while " \
                f"the per-bank constraint fails"
            assert cool_refpb and not cool_refab, \
                f"channel {channel}: {len(cool_refpb)} REFPB and REFAB in cycles " \
                f"{cool_refab[:4]} after the derating fell in cycle {cool}"
        env.record("test_refresh_per_bank_constraint", build=self.build,
                   postpone=self.postpone, d_ref=settle, t_pbr2pbr=timing.t_pbr2pbr,
                   derated_interval=refresh_interval(timing, shifts[0]), channels=figures)
        self.logger.info(f"per-bank constraint: {figures}")


def last_before(cycles, limit):
    found = [c for c in cycles if c < limit]
    return found[-1] if found else None


def first_from(cycles, limit):
    return next((c for c in cycles if c >= limit), None)


@pyuvm.test()
class RefreshDerateDuringUrgent(ProgressTest):
    """Per-bank refresh at derating shift 1 with random reads and writes over every bank. In
    each of six rounds a PHY update holds the command bus until the refresh debt is near the
    urgent threshold U (22 with a postpone limit of 32 and the table's largest shift of 2),
    and during the hold the temperature value is raised to ask for a shift of 2. In most
    rounds the debt after the hold is at or above U, so urgent REFPBs follow one another.
    The temperature read that fell due in the hold issues after the first of them, and its
    data raises the shift while the next one has closed its bank and waits for tPBR2PBR.
    At shift 2 8 * tPBR2PBR > 7 * R, so the engine must turn to all-bank refresh. In the
    other rounds the debt is just below U and the first REFAB is not urgent. The value then
    falls back and per-bank refresh returns.

    The specification states no bound for the change of mode itself. The test checks the
    rules it does state: the debt never passes the postpone limit and every bank meets its
    derated window (debt checker and device model), no REFPB later than D_ref after the shift
    of 2 is in force, the urgent refreshes from the end of the hold to the REFAB each within
    the larger step of the two modes of the one before, the first urgent refresh outside the
    holds within D_ref of the credit that brought the debt to U, the oldest-urgent bound of
    every tracked write and the aging bound of every request. For every rise it records when the
    REFAB came, how long the channel issued no ACT before and across it, and how long a
    bank closed between the last REFPB and the rise waited for its next ACT with a piece to
    it queued across the wait."""

    max_cycles = 40_000
    stall_limit = 8000
    age_cap = 512
    postpone = 32
    pullin = 4
    temp_interval = 397
    # the table index is bits 5:3 of the temperature value
    cool = 1 << 3
    hot = 2 << 3
    derate = {1: 1, 2: 2}
    # debt after the hold, relative to U
    targets = (1, 4, -3, 0, 7, -1)
    hot_cycles = 700
    settle_cycles = 300

    def settings(self):
        settings = super().settings()
        settings.fields["REF_CTRL"] = {"enable": 1, "per_bank": 1, "temp_enable": 1,
                                       "postpone_limit": self.postpone,
                                       "pullin_limit": self.pullin}
        settings.fields["REF_TEMP"] = {"temp_interval": self.temp_interval}
        settings.fields["REF_TEMP_MR"] = {"temp_mr_addr": 4, "temp_mask": 0x38,
                                          "temp_shift": 3}
        settings.fields["REF_DERATE"] = {f"derate{i}": s for i, s in self.derate.items()}
        return settings

    async def bring_up(self):
        for device in self.env.devices:
            device.set_temperature(self.cool, self.derate[1])
        await super().bring_up()

    def urgent_threshold(self):
        """U of the set in force: the postpone limit less G at the table's largest shift."""
        timing = self.cfg.timing[self.cfg.init_point]
        return max(self.postpone - urgent_lead(timing, max(self.derate.values())), 1)

    async def wait_until(self, condition, limit):
        start = self.env.cycle
        while not condition():
            if self.env.cycle - start > limit:
                return False
            await self.env.clocks(1)
        return True

    async def rounds(self, cool_interval, hot_interval, urgent):
        env = self.env
        debt = env.debts[0]
        device = env.devices[0]
        phy = env.phys[0]
        self.holds = []
        for offset in self.targets:
            await env.clocks(self.settle_cycles)
            grants = len(phy.grant_log)
            hold = max(urgent + offset - debt.debt, 1) * cool_interval
            phy.request("update", hold)
            while len(phy.grant_log) == grants and not any(
                    state["grant"] is not None for state in phy._requests.values()):
                await env.clocks(1)
            device.set_temperature(self.hot, self.derate[2])
            while len(phy.grant_log) == grants:
                await env.clocks(1)
            entry = phy.grant_log[-1]
            self.audit.pause(entry["grant"], entry["fall"])
            self.holds.append(entry)
            await self.wait_until(lambda: debt.interval == hot_interval, 2000)
            await env.clocks(self.hot_cycles)
            device.set_temperature(self.cool, self.derate[1])
            await self.wait_until(lambda: debt.interval == cool_interval, 2000)

    async def body(self):
        env = self.env
        timing = self.cfg.timing[self.cfg.init_point]
        assert per_bank_holds(timing, self.derate[1]) and \
            not per_bank_holds(timing, self.derate[2]), \
            f"precondition: the per-bank constraint must hold at shift {self.derate[1]} and " \
            f"fail at shift {self.derate[2]}"
        urgent = self.urgent_threshold()
        assert urgent > 16, f"precondition: the urgent threshold {urgent} must be above 16"
        audit = self.setup_audit()
        self.running = True
        for port in range(self.cfg.num_ports):
            env.agent(port).driver.limit = 24
        traffic = cocotb.start_soon(play(env, {p: self.tracked_stream(
            random.Random(self.rng.random())) for p in range(self.cfg.num_ports)}))
        await self.rounds(refresh_interval(timing, self.derate[1]),
                          refresh_interval(timing, self.derate[2]), urgent)
        end = env.cycle
        self.running = False
        await traffic
        await env.quiesce()
        self.measure(timing, urgent, end, audit)

    def measure(self, timing, urgent, end, audit):
        env = self.env
        debt = env.debts[0]
        log = after_init(env.commands[0])
        d_ref = refresh_due_wait(timing)
        pieces = [p for p in audit.resolve() if p.tracked and p.channel == 0]
        acts = [c for c, _, cmd in log if cmd.name == "ACT"]
        refabs = [c for c, _, cmd in log if cmd.name == "REFAB"]
        refpbs = [c for c, _, cmd in log if cmd.name == "REFPB"]
        refreshes = sorted(refabs + refpbs)
        temp_mr = self.cfg.field_value("REF_TEMP_MR", "temp_mr_addr")
        maintenance = [c for c, _, cmd in log
                       if cmd.name == "MPC" or (cmd.name == "MRR" and cmd.mr_addr == temp_mr)]
        # the specification gives no step across the change of mode, so the larger applies
        step = max(timing.t_pbr2pbr, close_wait(timing) + timing.t_rp + 8, timing.t_rfcab)
        precharges = [(c, cmd.bank) for c, _, cmd in log if cmd.name == "PRE"]
        bank_acts = {bank: [c for c, _, cmd in log if cmd.name == "ACT" and cmd.bank == bank]
                     for bank in range(16)}

        def waiting(bank, start, stop):
            # tracked pieces to the bank (any bank for None) queued across the whole span
            return sum(1 for p in pieces if (bank is None or p.key[0] == bank)
                       and p.handshake <= start and (p.cas is None or p.cas >= stop))

        rises = [c for c, shift in debt.shifts if shift == self.derate[2]]
        falls = [c for c, shift in debt.shifts if shift == self.derate[1]]
        events = []
        late_refpb = []
        late_urgent = []
        for entry, rise in zip(self.holds, rises):
            fall = first_from(falls, rise) or end
            late_refpb += [c for c in refpbs if rise + d_ref <= c < fall]
            refab = first_from(refabs, rise)
            resumed = entry["fall"] + 1
            last_refpb = last_before(refpbs, rise)
            event = {"hold_end": resumed, "debt_after_hold": debt.at(resumed),
                     "refpb_after_hold": [c for c in refpbs if resumed <= c < rise],
                     "rise": rise, "debt_at_rise": debt.at(rise),
                     "refpb_after_rise": [c for c in refpbs if rise <= c < (refab or fall)],
                     "refab": refab, "fall": fall}
            if refab is None:
                events.append(event)
                continue
            event["refab_after_rise"] = refab - rise
            event["debt_before_refab"] = debt.at(refab - 1)
            # the hold itself is left out
            last_act = max(last_before(acts, refab), resumed)
            next_act = first_from(acts, refab)
            event["channel_act_free_before_refab"] = refab - last_act
            event["channel_act_free_across_refab"] = next_act - last_act
            event["refabs_in_gap"] = [c for c in refabs if last_act < c < next_act]

            # urgent refreshes from the end of the hold to the REFAB
            if debt.at(rise) >= urgent:
                chain = [c for c in refreshes if resumed <= c <= refab]
                if not chain or chain[0] > resumed + d_ref:
                    late_urgent.append((resumed, "first", chain[:1]))
                for before, after in zip(chain, chain[1:]):
                    reads = sum(1 for c in maintenance if before < c < after)
                    if after - before > step + reads * maintenance_wait(timing):
                        late_urgent.append((before, after, reads))
            gap_start = last_before(acts, rise)
            gap_end = first_from(acts, rise)
            event["channel_act_gap_at_rise"] = (gap_start, gap_end)
            event["channel_waiting_across_gap"] = waiting(None, gap_start, gap_end)
            # banks closed by a PRE since the REFPB before the rise, for the urgent REFPB
            blocked = []
            for cycle, bank in precharges:
                if not (last_refpb or resumed) <= cycle <= rise:
                    continue
                reopened = first_from(bank_acts[bank], cycle)
                if reopened is None:
                    continue
                blocked.append({"bank": bank, "closed": cycle, "act": reopened,
                                "held": reopened - cycle,
                                "waiting": waiting(bank, cycle, reopened)})
            event["closed_before_rise"] = blocked
            waited = [b for b in blocked if b["waiting"] and b["act"] > refab]
            if waited:
                longest = max(waited, key=lambda b: b["held"])
                event["blocked_bank"] = longest["bank"]
                event["blocked_bank_held"] = longest["held"]
                event["blocked_bank_closed_before_refab"] = refab - longest["closed"]
            events.append(event)

        # longest ACT-free spans with a piece queued across them, per refresh mode
        spans = {"per_bank": [], "all_bank": []}
        for first, second in zip(acts, acts[1:]):
            if second - first <= timing.t_rfcab:
                continue
            if any(h["grant"] <= second and first <= h["fall"] for h in self.holds):
                continue
            if not waiting(None, first, second):
                continue
            mode = "all_bank" if any(e["rise"] <= first < e["fall"] for e in events) \
                else "per_bank"
            spans[mode].append({"start": first, "length": second - first,
                                "debt_at_start": debt.at(first),
                                "refab_inside": [c for c in refabs if first < c < second]})
        for mode in spans:
            spans[mode] = sorted(spans[mode], key=lambda s: -s["length"])[:4]

        # urgent chains after the holds are checked above, so only the first waits are kept
        firsts, _ = urgent_waits(debt.history, env.commands[0], urgent, temp_mr)
        held = hold_windows(env.phys[0].grant_log, debt, timing)
        firsts = [(c, w) for c, w in firsts if not any(
            c <= last and first <= c + w for first, last in held)]
        late_first = [(c, w) for c, w in firsts if w > d_ref + COUNT_LEAD]
        figures = self.check(self.bound())
        result = {"build": self.build, "urgent_threshold": urgent, "d_ref": d_ref,
                  "t_rfcab": timing.t_rfcab, "rises": events, "act_free_spans": spans,
                  "refpb_late_after_rise": late_refpb, "urgent_late_after_hold": late_urgent,
                  "urgent_step_across_change": step,
                  "urgent_first_longest": max((w for _, w in firsts), default=None),
                  "debt_peak": debt.peak,
                  **figures}
        env.record("test_refresh_derate_during_urgent", **result)
        env.dump_commands()
        self.logger.info(f"derating rise during urgent refresh: {result}")

        assert len(rises) >= len(self.targets) and len(events) == len(self.targets), \
            f"precondition: derating rises in cycles {rises}, expected one after each of " \
            f"{len(self.targets)} holds"
        caught = [e for e in events if e["debt_at_rise"] >= urgent
                  and any(b["waiting"] for b in e.get("closed_before_rise", []))]
        assert caught, \
            f"precondition: no rise with the debt at the urgent threshold {urgent} while a " \
            f"bank closed for its REFPB had a piece queued, rises {events}"
        assert not late_refpb, \
            f"REFPB in cycles {late_refpb[:4]} more than D_ref {d_ref} after a derating at " \
            f"which the per-bank constraint fails"
        assert not late_urgent, \
            f"urgent refreshes after a hold with the debt at {urgent} or more: the first not " \
            f"within D_ref {d_ref} of the end of the hold, or one more than {step} cycles " \
            f"after the one before, plus M for each temperature read between (cycle, next or " \
            f"'first', reads or refresh): {late_urgent[:6]}"
        assert firsts, f"precondition: the debt never reached {urgent} outside the holds"
        assert not late_first, \
            f"first urgent refreshes later than D_ref {d_ref} after the credit that brought " \
            f"the debt to {urgent} (credit cycle, wait): {late_first[:6]}"


def refresh_counts(log):
    """Refreshes of every bank in a command log, the REFAB of initialization included and a
    REFAB counting for every bank."""
    counts = [0] * 16
    for _, _, cmd in log:
        if cmd.name == "REFPB":
            counts[cmd.bank] += 1
        elif cmd.name == "REFAB":
            counts = [count + 1 for count in counts]
    return counts


@pyuvm.test()
class RefreshRoundsAfterRepayment(YdmTest):
    """Per-bank refresh at the reset settings (postpone limit 32, fallback after 4,096
    cycles) under random traffic from every port to banks 14 and 15, so that the other
    banks are the idle ones that a refresh prefers. In each round a PHY update request is
    raised once 14 REFPBs have issued since the last REFAB, and its hold lasts until the
    debt is 8 credits above the postpone limit, so an all-bank repayment follows and the
    round of REFPBs is cut short by the next hold. The specification's count rule must
    hold for every bank however REFABs and REFPBs alternate: after k whole tREFIpb each bank
    has had at least floor((k - 1) / 16) - P refreshes, with P of 8 for the testbench
    window (Refresh). The device model checks it in every cycle, and the test checks it
    again from the command log at the end of every round."""

    max_cycles = 80_000
    stall_limit = 12_000
    rounds = 16
    refpbs_per_round = 14
    excess = 8

    def figures_name(self):
        return "test_refresh_rounds_after_repayment"

    def settings(self):
        settings = super().settings()
        settings.fields["REF_CTRL"] = {"enable": 1, "per_bank": 1, "postpone_limit": 32,
                                       "pullin_limit": 8}
        settings.fields["REF_FALLBACK"] = {"fallback_cycles": 4096}
        return settings

    async def repaid(self, fall):
        env = self.env
        while not any(c >= fall and cmd.name == "REFAB" for c, _, cmd in env.commands[0]):
            await env.clocks(8)

    def since_refab(self):
        refpbs = 0
        for _, _, cmd in after_init(self.env.commands[0]):
            if cmd.name == "REFAB":
                refpbs = 0
            elif cmd.name == "REFPB":
                refpbs += 1
        return refpbs

    def lag(self):
        """(bank, refreshes, required) of the bank furthest behind the count rule."""
        device = self.env.devices[0]
        k = floor(device.intervals(self.env.phys[0].cycle))
        required = (k - device.refresh_slack) // 16 - device.lag_rounds
        counts = refresh_counts(self.env.commands[0])
        bank = min(range(16), key=lambda b: counts[b])
        return bank, counts[bank], required, k

    async def body(self):
        env = self.env
        timing = self.cfg.timing[self.cfg.init_point]
        interval = refresh_interval(timing, 0)
        debt = env.debts[0]
        phy = env.phys[0]
        device = env.devices[0]
        assert device.lag_rounds == 8, \
            f"precondition: P is {device.lag_rounds}, the specification gives 8 for the " \
            f"testbench window"
        self.running = True
        blocks = self.blocks(48, channel=0, bank=14, spread=False) \
            + self.blocks(48, channel=0, bank=15, spread=False)

        def stream(rng):
            traffic = mixed_traffic(rng, blocks)
            while self.running:
                yield traffic.item()
        for port in range(self.cfg.num_ports):
            env.agent(port).driver.limit = 12
        traffic = cocotb.start_soon(play(env, {p: stream(random.Random(self.rng.random()))
                                               for p in range(self.cfg.num_ports)}))
        figures = []
        for index in range(self.rounds):
            await env.clocks(self.rng.randint(200, 400))
            waited = 0
            while self.since_refab() < self.refpbs_per_round:
                waited += 4
                assert waited < 16 * self.refpbs_per_round * interval, \
                    f"round {index}: only {self.since_refab()} REFPBs since the last REFAB " \
                    f"in {waited} cycles"
                await env.clocks(4)
            grants = len(phy.grant_log)
            hold = max(self.cfg.postpone_limit + self.excess - debt.debt, 1) * interval
            phy.request("update", hold)
            while len(phy.grant_log) == grants:
                await env.clocks(8)
            # the repayment REFAB follows the end of the hold, and can issue before the poll
            # above sees the grant's end
            fall = phy.grant_log[-1]["fall"]
            await self.repaid(fall)
            bank, count, required, k = self.lag()
            figures.append({"round": index, "hold": hold, "cycle": env.cycle,
                            "intervals": k, "bank": bank, "refreshes": count,
                            "required": required})
            self.logger.info(f"round {index}: hold {hold} cycles, bank {bank} has {count} "
                             f"refreshes after {k} tREFIpb, at least {required} required")
            assert count >= required, \
                f"round {index}: bank {bank} has {count} refreshes after {k} tREFIpb, the " \
                f"count rule requires floor(({k} - 1) / 16) - {device.lag_rounds} = " \
                f"{required}, per bank {refresh_counts(env.commands[0])}"
        self.running = False
        await traffic
        env.record(self.figures_name(), build=self.build,
                   rounds=figures, debt_peak=debt.peak, excess_peak=debt.peak_excess)


@pyuvm.test()
class RefreshRoundsDrawn(RefreshRoundsAfterRepayment):
    """The rounds of RefreshRoundsAfterRepayment with settings drawn from the seed: the
    postpone limit (8 to 56, with the longest hold inside the headroom), the pull-in limit,
    FALLBACK_CYCLES (0 among them, so that the repayment is per-bank), the REFPBs of a round
    (1 to 15) and the excess that the hold leaves (2 to 8 credits). The count rule is
    checked after every repayment."""

    rounds = 10

    def figures_name(self):
        return f"test_refresh_rounds_after_repayment_drawn_{self.build}_{self.seed}"

    def settings(self):
        settings = super().settings()
        draw = random.Random(self.seed * 104_729 + 17)
        timing = settings.timing[settings.init_point]
        interval = refresh_interval(timing, 0)
        self.excess = draw.randint(2, 8)
        limits = [limit for limit in range(8, 57, 4)
                  if hold_fits(timing, 0, (limit + self.excess) * interval, limit,
                            REFRESH_WINDOW)]
        self.refpbs_per_round = draw.randint(1, 15)
        settings.fields["REF_CTRL"] = {"enable": 1, "per_bank": 1,
                                       "postpone_limit": draw.choice(limits),
                                       "pullin_limit": draw.randint(0, 8)}
        self.fallback = draw.choice((0, 256, 1024, 4096, 20_000))
        settings.fields["REF_FALLBACK"] = {"fallback_cycles": self.fallback}
        return settings

    async def body(self):
        self.logger.info(f"drawn: {self.cfg.fields['REF_CTRL']}, fallback {self.fallback}, "
                         f"{self.refpbs_per_round} REFPBs a round, excess {self.excess}")
        # the checker's repayment figure is per bank when the fallback is disabled
        for debt in self.env.debts:
            debt.all_bank_repayment = self.fallback != 0
        await super().body()

    async def repaid(self, fall):
        if self.fallback:
            await super().repaid(fall)
            return
        # with the fallback off the repayment is per-bank, so it ends when the debt is back
        # at the limit
        debt = self.env.debts[0]
        while debt.debt is None or debt.debt > self.cfg.postpone_limit:
            await self.env.clocks(8)


@pyuvm.test()
class RefreshRoundsLongHolds(YdmTest):
    """Per-bank refresh with FALLBACK_CYCLES 0, a postpone limit of 12 and a pull-in limit of
    8, under random traffic from both ports over every bank. Twelve times over, 200 to 2,500
    cycles after the debt is back below the limit, a PHY update or retraining request holds
    the command bus for 14 to 60 tREFIpb, inside the hold headroom of 116 tREFIpb (Refresh).
    The excess is then repaid by urgent REFPBs. In most holds every bank goes more than the
    postpone limit and one round of 16 tREFIpb without a refresh while the round still owes
    some banks, so the repayment meets banks that the round has already refreshed.

    Two rules are checked from the device model's view of the commands. After every whole
    tREFIpb each bank must have had at least floor((k - 1) / 16) - P refreshes, with P of 8
    for the testbench window (Refresh), which the device model checks in every cycle and the
    test again at every interval. A REFPB to a bank that the current round has already
    refreshed, while other banks are still owed theirs, fails (Registers, Refresh), as the
    rounds checker of model.refresh_debt follows it."""

    max_cycles = 150_000
    holds = 12
    postpone = 12
    pullin = 8
    shortest = 14
    longest = 60
    # holds that must take every bank past the postpone limit and a round mid-round
    deep_holds = 4

    def settings(self):
        settings = super().settings()
        settings.fields["REF_CTRL"] = {"enable": 1, "per_bank": 1,
                                       "postpone_limit": self.postpone,
                                       "pullin_limit": self.pullin}
        settings.fields["REF_FALLBACK"] = {"fallback_cycles": 0}
        return settings

    async def during_reset(self):
        self.rounds = RefreshRounds(self.env.devices[0])
        self.counts = [0] * 16
        self.last_refresh = [None] * 16
        self.env.phys[0].listeners.append(self.refreshed)

    def refreshed(self, cycle, slot, cmd):
        banks = [cmd.bank] if cmd.name == "REFPB" else range(16) if cmd.name == "REFAB" else []
        for bank in banks:
            self.counts[bank] += 1
            self.last_refresh[bank] = cycle

    async def count_watch(self, interval):
        """Hold every bank to the count rule at every whole tREFIpb and keep the smallest
        margin."""
        env = self.env
        device = env.devices[0]
        while self.running:
            await env.clocks(interval)
            k = floor(device.intervals(env.phys[0].cycle))
            required = (k - 1) // 16 - device.lag_rounds
            bank = min(range(16), key=lambda b: self.counts[b])
            margin = self.counts[bank] - required
            if self.margin is None or margin < self.margin[0]:
                self.margin = (margin, bank, k)
            if margin < 0:
                env.fail(f"bank {bank} has {self.counts[bank]} refreshes after {k} tREFIpb, "
                         f"the count rule requires floor(({k} - 1) / 16) - "
                         f"{device.lag_rounds} = {required}, per bank {self.counts}")

    async def body(self):
        env = self.env
        timing = self.cfg.timing[self.cfg.init_point]
        interval = refresh_interval(timing, 0)
        device, debt, phy = env.devices[0], env.debts[0], env.phys[0]
        assert device.lag_rounds == 8, \
            f"precondition: P is {device.lag_rounds}, the specification gives 8 for the " \
            f"testbench window"
        for timing_set in self.cfg.timing:
            assert hold_fits(timing_set, 0, self.longest * interval, self.postpone,
                             REFRESH_WINDOW), \
                f"precondition: a hold of {self.longest} tREFIpb does not fit the headroom"
        # the checker's repayment figure is per bank when the fallback is disabled
        debt.all_bank_repayment = False

        self.running = True
        self.margin = None
        blocks = self.blocks(64, channel=0)

        def stream(rng):
            traffic = mixed_traffic(rng, blocks)
            while self.running:
                yield traffic.item()
        for port in range(self.cfg.num_ports):
            env.agent(port).driver.limit = 12
        traffic = cocotb.start_soon(play(env, {p: stream(random.Random(self.rng.random()))
                                               for p in range(self.cfg.num_ports)}))
        watch = cocotb.start_soon(self.count_watch(interval))

        figures = []
        deadline = (self.postpone + 16) * interval
        for index in range(self.holds):
            await env.clocks(self.rng.randint(200, 2500))
            while debt.debt is None or debt.debt >= self.postpone:
                await env.clocks(8)
            kind = self.rng.choice(("update", "retrain"))
            length = self.rng.randint(self.shortest, self.longest)
            grants = len(phy.grant_log)
            phy.request(kind, length * interval)
            while not phy._requests.get(kind, {}).get("grant"):
                await env.clocks(1)
            # no command issues while the acknowledge is high, so the round stands
            owed = self.rounds.owed_banks()
            last = list(self.last_refresh)
            while len(phy.grant_log) == grants:
                await env.clocks(8)
            entry = phy.grant_log[-1]
            fall = entry["fall"]
            shortest_wait = min(fall - cycle for cycle in last)
            deep = 0 < len(owed) < 16 and shortest_wait > deadline
            while debt.debt > self.postpone:
                await env.clocks(8)
            figures.append({"hold": index, "kind": kind, "intervals": length,
                            "grant": entry["grant"], "fall": fall, "owed_banks": owed,
                            "shortest_wait_at_fall": shortest_wait, "deep": deep,
                            "repaid_by": env.cycle, "counts": list(self.counts)})
            self.logger.info(f"hold {index}: {kind} of {length} tREFIpb from cycle "
                             f"{entry['grant']} to {fall}, round owes banks {owed}, every bank "
                             f"unrefreshed for at least {shortest_wait} cycles, repaid by cycle "
                             f"{env.cycle}, refreshes {self.counts}")

        self.running = False
        await traffic
        await watch
        rounds = self.rounds.rounds
        env.record("test_refresh_rounds_long_holds", build=self.build, holds=figures,
                   rounds=len(rounds), smallest_count_margin=self.margin,
                   debt_peak=debt.peak, excess_peak=debt.peak_excess)
        self.logger.info(f"{len(rounds)} rounds completed, smallest count margin "
                         f"{self.margin} (margin, bank, tREFIpb)")
        deep = sum(1 for hold in figures if hold["deep"])
        assert deep >= self.deep_holds, \
            f"precondition: only {deep} holds took every bank past {deadline} cycles " \
            f"without a refresh with the round owing some banks, {self.deep_holds} needed"
        assert self.margin is not None and debt.peak_excess > 0, \
            "precondition: no count checked or no excess repaid"


class TrafficBesideRefresh:
    """Watches the commands of channel 0 as they issue. When a REFPB follows the REFPB
    before it with no temperature read, calibration command or REFAB between them, an ACT,
    RD or WR must have issued between the two while a tracked read and a tracked write to
    banks other than those two were queued across the whole gap. A read counts from 8
    cycles after its AR handshake and a write from its B handshake, by which it has reached
    the channel."""

    def __init__(self, env, audit, temp_mr):
        self.env = env
        self.audit = audit
        self.amap = env.settings.address_map()
        self.temp_mr = temp_mr
        self.open_row = [None] * 16
        self.issued = set()
        self.last_refpb = None
        self.traffic = False
        self.excluded = False
        self.refabs = 0
        self.gaps = 0
        self.stopped = []
        env.phys[0].listeners.append(self.command)

    def waiting(self, kind, start, banks):
        found = 0
        for burst in self.audit.bursts:
            if burst.kind != kind:
                continue
            arrived = burst.handshake + 8 if kind == "ar" else burst.answered
            if arrived is None or arrived > start:
                continue
            for piece in burst.pieces:
                if piece.channel == 0 and piece.key[0] not in banks \
                        and (kind, piece.key) not in self.issued:
                    found += 1
        return found

    def command(self, cycle, slot, cmd):
        name = cmd.name
        if name == "ACT":
            self.open_row[cmd.bank] = cmd.row
        if name in ("ACT", "RD", "WR"):
            self.traffic = True
        if name in ("RD", "WR"):
            kind = "ar" if name == "RD" else "aw"
            self.issued.add((kind, (cmd.bank, self.open_row[cmd.bank], cmd.col)))
        elif name == "REFAB":
            self.refabs += 1
            self.last_refpb = None
        elif name == "MPC" or (name == "MRR" and cmd.mr_addr == self.temp_mr):
            self.excluded = True
        elif name == "REFPB":
            # the REFAB of initialization comes first
            if self.last_refpb is not None and self.refabs and not self.excluded:
                self.gaps += 1
                start, first = self.last_refpb
                banks = {first, cmd.bank}
                reads = self.waiting("ar", start, banks)
                writes = self.waiting("aw", start, banks)
                if not self.traffic and reads and writes:
                    gap = {"refpb": start, "bank": first, "next_refpb": cycle,
                           "next_bank": cmd.bank, "reads_waiting": reads,
                           "writes_waiting": writes}
                    self.stopped.append(gap)
                    self.env.fail(f"no ACT, RD or WR between the REFPB of bank {first} in "
                                  f"cycle {start} and the REFPB of bank {cmd.bank} in cycle "
                                  f"{cycle}, while {reads} reads and {writes} writes to "
                                  f"other banks were queued across the gap")
            self.last_refpb = (cycle, cmd.bank)
            self.traffic = False
            self.excluded = False


@pyuvm.test()
class RefreshDerateFall(ProgressTest):
    """Per-bank refresh with the periodic temperature read every 300 to 420 cycles, while
    the temperature value changes every 300 to 1,200 cycles between 1, whose table entry
    (a shift of 2 or 3) breaks the per-bank constraint 8 * tPBR2PBR <= 7 * R, and 0 or 2
    (shifts of 0 and 1), at which it holds. Both ports send one-piece reads and writes to
    fresh blocks of every bank. A fall of the derating can come after the PREA of an
    all-bank refresh, and per-bank refresh must then return with traffic beside it: a REFPB
    blocks only its own bank, and ACTs to other banks only from tFAW before it (Refresh).
    So between two consecutive REFPBs with no temperature read, calibration or REFAB
    between them, an ACT, RD or WR must issue while a read and a write to banks other than
    those two are queued across the whole gap. Every tracked write is also held to the
    oldest-urgent bound, and every request to the aging bound."""

    max_cycles = 40_000
    stall_limit = 8000
    age_cap = 512
    traffic_cycles = 14_000

    def figures_name(self):
        return "test_refresh_derate_fall"

    def settings(self):
        settings = super().settings()
        self.hot_shift = self.rng.choice((2, 3))
        settings.fields["REF_CTRL"] = {"enable": 1, "per_bank": 1, "temp_enable": 1,
                                       "postpone_limit": 32, "pullin_limit": 8}
        settings.fields["REF_TEMP"] = {"temp_interval": self.rng.randint(300, 420)}
        settings.fields["REF_TEMP_MR"] = {"temp_mr_addr": 4, "temp_mask": 0x07,
                                          "temp_shift": 0}
        settings.fields["REF_DERATE"] = {"derate1": self.hot_shift, "derate2": 1}
        self.shift_of = {0: 0, 1: self.hot_shift, 2: 1}
        return settings

    async def temperatures(self):
        env = self.env
        value = 1
        while self.running:
            for device in env.devices:
                device.set_temperature(value, self.shift_of[value])
            await env.clocks(self.rng.randint(300, 1200))
            value = self.rng.choice((0, 2)) if value == 1 else 1

    async def body(self):
        env = self.env
        timing = self.cfg.timing[self.cfg.init_point]
        assert not per_bank_holds(timing, self.hot_shift) and per_bank_holds(timing, 1), \
            f"precondition: the per-bank constraint must fail at shift {self.hot_shift} and " \
            f"hold at shift 1"
        audit = self.setup_audit()
        watch = TrafficBesideRefresh(env, audit,
                                     self.cfg.field_value("REF_TEMP_MR", "temp_mr_addr"))
        self.running = True
        for port in range(self.cfg.num_ports):
            env.agent(port).driver.limit = 24
        traffic = cocotb.start_soon(play(env, {p: self.tracked_stream(
            random.Random(self.rng.random())) for p in range(self.cfg.num_ports)}))
        temperatures = cocotb.start_soon(self.temperatures())
        await env.clocks(self.traffic_cycles)
        self.running = False
        await temperatures
        await traffic
        await env.quiesce()
        self.measure(timing, watch)

    def measure(self, timing, watch):
        env = self.env
        log = after_init(env.commands[0])
        refpbs = [c for c, _, cmd in log if cmd.name == "REFPB"]

        # falls of the derating from all-bank to per-bank refresh, and those after a PREA
        shifts = env.debts[0].shifts
        falls = [cycle for (_, before), (cycle, after) in zip(shifts, shifts[1:])
                 if not per_bank_holds(timing, before) and per_bank_holds(timing, after)]
        after_prea = 0
        for fall in falls:
            earlier = [(c, cmd.name) for c, _, cmd in log
                       if c < fall and cmd.name in ("PREA", "REFAB", "REFPB")]
            if earlier and earlier[-1][1] == "PREA":
                after_prea += 1
        figures = self.check(self.bound())
        result = {"build": self.build, "hot_shift": self.hot_shift,
                  "temp_interval": self.cfg.field_value("REF_TEMP", "temp_interval"),
                  "falls": len(falls), "falls_after_prea": after_prea,
                  "refpbs": len(refpbs), "gaps_checked": watch.gaps, **figures}
        env.record(self.figures_name(), **result)
        self.logger.info(f"derating falls: {result}")
        assert falls, f"precondition: the derating never fell to per-bank refresh, shifts " \
                      f"{shifts}"
        assert watch.gaps, "precondition: no two REFPBs in a row were checked"


@pyuvm.test()
class RefreshDerateFallDrawn(RefreshDerateFall):
    """RefreshDerateFall with a postpone limit of 24 to 40 drawn from the seed, and the
    temperature value changing every 100 to 1,200 cycles, so that more reads see a change
    and more falls meet an all-bank refresh in progress."""

    def figures_name(self):
        return f"test_refresh_derate_fall_drawn_{self.build}_{self.seed}"

    def settings(self):
        settings = super().settings()
        limit = random.Random(self.seed * 7_727 + 5).choice((24, 28, 32, 36, 40))
        settings.fields["REF_CTRL"]["postpone_limit"] = limit
        return settings

    async def temperatures(self):
        env = self.env
        value = 1
        while self.running:
            for device in env.devices:
                device.set_temperature(value, self.shift_of[value])
            await env.clocks(self.rng.randint(100, 1200))
            value = self.rng.choice((0, 2)) if value == 1 else 1
