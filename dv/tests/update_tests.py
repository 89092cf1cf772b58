import pyuvm

from common.ydm_regmap import PAGE_CLOSED, PAGE_OPEN
from env.base_test import YdmTest
from model.burst import Ax

FULL = (1 << 32) - 1


class PowerDownHold(YdmTest):
    """Update and retraining requests raised while the channel is in power-down, with per-bank
    refresh and temperature reads running. Every request must wake the channel: PDX comes
    before the acknowledge, the acknowledge never rises with the device in power-down, and it
    comes within UPD_WINDOW of the end of the exit, which the PHY model checks together with
    the closed banks of a retraining."""

    max_cycles = 40_000
    pd_idle = 64
    window = 512
    page_policy = PAGE_OPEN
    hold = 30
    # cycles in power-down before the request
    settle = 60

    def settings(self):
        settings = super().settings()
        settings.fields["POWER_CTRL"] = {"pd_enable": 1, "sr_enable": 0}
        settings.fields["POWER_PD_IDLE"] = {"pd_idle": self.pd_idle}
        settings.fields["REF_CTRL"] = {"enable": 1, "per_bank": 1, "temp_enable": 1}
        settings.fields["REF_TEMP"] = {"temp_interval": 400}
        settings.fields["SCHED_PAGE"] = {"page_policy": self.page_policy}
        settings.fields["PHY_UPD"] = {"upd_window": self.window}
        return settings

    async def write_rows(self, banks):
        amap = self.cfg.address_map()
        agent = self.env.agent(0)
        addresses = [amap.to_addr(0, bank, 40 + bank, 5) for bank in banks]
        for index, address in enumerate(addresses):
            await agent.write(Ax(id=index, addr=address, len=1, size=5),
                              [(self.rng.getrandbits(256), FULL)] * 2)
        return addresses

    async def power_down(self, timeout=4000):
        """Wait until the channel has been in power-down for `settle` cycles in a row."""
        env = self.env
        device = env.devices[0]
        start = env.cycle
        stayed = 0
        while stayed < self.settle:
            assert env.cycle - start < timeout, \
                f"not {self.settle} cycles in power-down within {timeout} cycles of idle"
            stayed = stayed + 1 if device.power == "power-down" else 0
            await env.clocks(1)

    async def hold_in_power_down(self, kind):
        """Raise a request of `kind` in power-down and return the commands of channel 0 from
        the request to the acknowledge, after checking that PDX comes between them."""
        env = self.env
        phy = env.phys[0]
        granted = len(phy.grant_log)
        request = phy.cycle + 1
        phy.request(kind, self.hold, request)
        limit = request + self.window + 1000
        while len(phy.grant_log) == granted:
            assert phy.cycle < limit, f"{kind} requested in cycle {request} in power-down " \
                                      f"not granted by cycle {limit}"
            await env.clocks(8)
        grant = phy.grant_log[-1]
        assert grant["kind"] == kind and grant["request"] == request, phy.grant_log
        between = [(cycle, command.name, command.bank)
                   for cycle, _, command in env.commands[0]
                   if request <= cycle < grant["grant"]]
        names = [name for _, name, _ in between]
        assert names and names[0] == "PDX", \
            f"{kind} requested in cycle {request} in power-down and acknowledged in cycle " \
            f"{grant['grant']} with commands {between} in between, no PDX first"
        self.logger.info(f"{kind} in power-down: request {request}, acknowledge "
                         f"{grant['grant']}, commands {between}")
        return grant, between


@pyuvm.test()
class RetrainInPowerDownOpenRows(PowerDownHold):
    """Writes leave rows open in banks 3 and 7 and the channel enters power-down with them
    open. A retraining request is then raised and held. The channel must leave power-down,
    close both banks and acknowledge."""

    async def body(self):
        env = self.env
        banks = (3, 7)
        addresses = await self.write_rows(banks)
        await self.power_down()
        device = env.devices[0]
        open_banks = [bank for bank in range(16) if device.open_row[bank] is not None]
        assert set(banks) <= set(open_banks), \
            f"precondition: power-down entered with banks {open_banks} open, not {banks}"

        grant, between = await self.hold_in_power_down("retrain")
        for bank in open_banks:
            closed = [cycle for cycle, name, target in between
                      if name == "PREA" or (name == "PRE" and target == bank)]
            assert closed, f"bank {bank} not closed between the request and the acknowledge " \
                           f"of cycle {grant['grant']}: {between}"

        agent = env.agent(0)
        for index, address in enumerate(addresses):
            await agent.read(Ax(id=index, addr=address, len=1, size=5))
        assert env.devices[0].stats["MRR"], "precondition: no temperature read issued"


@pyuvm.test()
class UpdateInPowerDownClosed(PowerDownHold):
    """With every bank closed, an update request and then a retraining request are each
    raised while the channel is in power-down. Each must wake the channel before its
    acknowledge."""

    page_policy = PAGE_CLOSED
    kinds = ("update", "retrain")

    async def body(self):
        env = self.env
        addresses = await self.write_rows((2, 9))
        device = env.devices[0]
        for kind in self.kinds:
            await self.power_down()
            assert device.all_banks_closed(), \
                f"precondition: power-down entered with open rows {device.open_row}"
            await self.hold_in_power_down(kind)

        agent = env.agent(0)
        for index, address in enumerate(addresses):
            await agent.read(Ax(id=index, addr=address, len=1, size=5))
        assert env.devices[0].stats["MRR"], "precondition: no temperature read issued"


@pyuvm.test()
class RefreshAtRequest(YdmTest):
    """Update and retraining requests on an idle channel, each raised so that a REFPB issues
    in the cycle of the request or in the cycle after it, or two cycles after it, with
    UPD_WINDOW shorter than tRFCpb. The PHY model holds each acknowledge to UPD_WINDOW plus
    the rest of a refresh in progress in the window's first cycle or issued in it. The
    refresh times of an idle channel are periodic, so each request is placed from the last
    two refreshes."""

    max_cycles = 20_000
    window = 64
    per_bank = 1
    # cycles from the request to the predicted refresh, one trial each
    leads = (1, 0, 2, 1, 0)
    hold = 20
    record_name = "test_update_refresh_at_request"

    def settings(self):
        settings = super().settings()
        settings.fields["REF_CTRL"] = {"enable": 1, "per_bank": self.per_bank}
        settings.fields["PHY_UPD"] = {"upd_window": self.window}
        timing = settings.timing[settings.init_point]
        self.period = timing.t_refi // 16 if self.per_bank else timing.t_refi
        self.rfc = timing.t_rfcpb if self.per_bank else timing.t_rfcab
        assert self.window < self.rfc, "the window must be shorter than the refresh"
        return settings

    def refreshes(self, after):
        name = "REFPB" if self.per_bank else "REFAB"
        return [cycle for cycle, _, command in self.env.commands[0]
                if command.name == name and cycle > after]

    async def steady(self, after, timeout):
        """Cycle of the next refresh that follows the one before it by exactly one period."""
        env = self.env
        start = env.phys[0].cycle
        while True:
            found = self.refreshes(after)
            for earlier, later in reversed(list(zip(found, found[1:]))):
                if later - earlier == self.period:
                    return later
            assert env.phys[0].cycle - start < timeout, \
                f"no two refreshes one period apart after cycle {after}: {found}"
            await env.clocks(8)

    async def body(self):
        env = self.env
        phy = env.phys[0]
        trials = []
        after = 0
        for index, lead in enumerate(self.leads):
            kind = "retrain" if index % 2 else "update"
            last = await self.steady(after, 4 * self.period + 2000)
            request = last + self.period - lead
            assert request > phy.cycle, f"trial {index} placed in the past"
            phy.request(kind, self.hold, request)
            while len(phy.grant_log) <= index:
                assert phy.cycle < request + self.window + self.rfc + 200, \
                    f"{kind} requested in cycle {request} not granted"
                await env.clocks(8)
            grant = phy.grant_log[-1]
            near = [cycle for cycle in self.refreshes(request - self.rfc)
                    if cycle <= grant["grant"]]
            trials.append({"kind": kind, "lead": lead, "request": request,
                           "grant": grant["grant"], "refreshes": near,
                           "waited": grant["grant"] - request})
            after = grant["fall"]
        for trial in trials:
            self.logger.info(f"refresh at request: {trial}")

        # the case is reached when an acknowledge needs the added rest of a refresh
        extended = [trial for trial in trials if trial["waited"] > self.window]
        assert extended, f"precondition: no acknowledge later than UPD_WINDOW {self.window} " \
                         f"after its request: {trials}"
        env.record(self.record_name, window=self.window, rfc=self.rfc, trials=trials)


@pyuvm.test()
class RefreshAllBankAtRequest(RefreshAtRequest):
    """As RefreshAtRequest with all-bank refresh, where REFAB takes tRFCab."""

    max_cycles = 30_000
    per_bank = 0
    leads = (1, 0, 2)
    record_name = "test_update_refresh_all_bank_at_request"
