"""Base of the top-level tests: build, bring-up, body and end-of-test checks."""

import json
import os
import random
from pathlib import Path

from pyuvm import ConfigDB, uvm_test

from env.config import Settings
from env.env import YdmEnv


class YdmTest(uvm_test):
    """A test overrides `settings` to change registers and `body` for its traffic.

    The build comes from the pytest entry point. Every test runs under a cycle watchdog
    (`max_cycles`) and a hang watchdog (`stall_limit` cycles without a handshake while
    bursts are outstanding)."""

    max_cycles = 60_000
    stall_limit = 20_000
    initialize = True
    upd_schedule = None
    consistency = True

    def build_phase(self):
        self.build = os.environ.get("YDM_TB_BUILD", "small")
        self.seed = int(os.environ.get("YDM_TB_SEED", "1"))
        self.rng = random.Random(self.seed * 7919 + len(type(self).__name__))
        self.cfg = self.settings()
        ConfigDB().set(None, "*", "settings", self.cfg)
        self.env = YdmEnv("env", self)

    def settings(self):
        return Settings(build=self.build)

    async def run_phase(self):
        self.raise_objection()
        env = self.env
        await env.start(seed=self.seed, max_cycles=self.max_cycles,
                        stall_limit=self.stall_limit, upd_schedule=self.upd_schedule,
                        during_reset=self.during_reset)
        try:
            await self.bring_up()
            await self.body()
            await env.finish(consistency=self.consistency)
        except BaseException:
            env.dump_commands()
            raise
        self.report(env)
        self.drop_objection()

    async def during_reset(self):
        pass

    async def bring_up(self):
        await self.env.configure(initialize_now=self.initialize)

    async def body(self):
        raise NotImplementedError

    def report(self, env):
        stats = dict(env.scoreboard.model.stats)
        devices = [dict(device.stats) for device in env.devices]
        self.logger.info(f"reference model: {stats}")
        for channel, device in enumerate(devices):
            self.logger.info(f"device {channel}: {device}")
        # the simulation runs in the test's own build folder
        Path("summary.json").write_text(json.dumps(
            {"cycles": env.cycle, "reference_model": stats, "devices": devices,
             "aging_bound": env.aging.figures,
             "frequency_changes": [phy.freq_log for phy in env.phys],
             "grants": [phy.grant_log for phy in env.phys]}, indent=1))

    # helpers

    async def later(self, cycles, coroutine):
        await self.env.clocks(cycles)
        return await coroutine

    @property
    def top_block(self):
        """First byte above the programmed memory size."""
        return self.cfg.address_map().mem_size_mb << 20

    def blocks(self, count, channel=None, bank=None, row=None, spread=True):
        """Distinct 64-byte block addresses, optionally on one channel, bank or row."""
        amap = self.cfg.address_map()
        found = []
        seen = set()
        while len(found) < count:
            target_channel = channel if channel is not None else \
                self.rng.randrange(self.cfg.num_channels)
            target_bank = bank if bank is not None else self.rng.randrange(16)
            target_row = row if row is not None else self.rng.randrange(1 << 12 if spread else 4)
            col = self.rng.randrange(64)
            address = amap.to_addr(target_channel, target_bank, target_row, col)
            if address in seen or not amap.in_range(address):
                continue
            seen.add(address)
            found.append(address)
        return found
