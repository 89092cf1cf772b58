import random

import cocotb
import pyuvm

from env.base_test import YdmTest
from env.sequences import play
from model.refresh_debt import per_bank_holds, refresh_due_wait, refresh_interval

from feature_tests import RefreshAudit, after_init, mixed_traffic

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
