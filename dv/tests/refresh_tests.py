import cocotb
import pyuvm

from env.base_test import YdmTest
from env.sequences import play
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
    must follow the end of the hold, and with it disabled no REFAB may follow
    initialization. The device model checks every bank's window throughout."""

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

    def check(self, channel, end, all_bank):
        assert not all_bank, f"channel {channel}: REFAB in cycles {all_bank[:4]} with the " \
                             f"fallback disabled"
