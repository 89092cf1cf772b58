"""Top-level environment: clock and reset, PHY and device models, agents and scoreboard."""

import json
import random
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer
from pyuvm import ConfigDB, uvm_env

from env.aging import AgingCheck
from env.apb_agent import ApbAgent
from env.axi_agent import AxiAgent
from env.config import configure, initialize
from env.monitor import AxiPortsMonitor, read_int
from env.scoreboard import Scoreboard
from model.consistency import check_when_quiet
from model.device import DeviceModel
from model.ecc_commands import EccCommandCheck, PortPieces
from model.phy import PhyModel
from model.refresh_debt import RefreshDebt, debt_bound

CLOCK_NS = 2
RESULTS = Path(__file__).resolve().parents[2] / "build" / "results"
REFRESH_WINDOW = 144

# outputs that must be low while the controller is in reset
RESET_LOW = ("awready", "wready", "bvalid", "arready", "rvalid", "apb_pready")


# the consistency check's names, relative to ydm_top inside the wrapper
QUEUE_NAMES = {"chan": "g_chan[{channel}].u_channel"}


class EnvError(AssertionError):
    pass


class YdmEnv(uvm_env):
    def build_phase(self):
        self.settings = ConfigDB().get(self, "", "settings")
        self.apb = ApbAgent("apb", self)
        self.monitor = AxiPortsMonitor("monitor", self)
        self.scoreboard = Scoreboard("scoreboard", self)
        self.agents = [AxiAgent(f"port{port}", self, port)
                       for port in range(self.settings.num_ports)]

    def connect_phase(self):
        self.monitor.ap.connect(self.scoreboard.analysis_export)

    # bring-up

    async def start(self, seed=1, upd_schedule=None, reset_cycles=8, max_cycles=200_000,
                    stall_limit=20_000, during_reset=None):
        """Start the clock with reset asserted, build the models and release reset.

        `during_reset` runs while reset is still asserted, so what it queues is presented
        from the first cycle after reset ends."""
        settings = self.settings
        self.dut = dut = cocotb.top
        self.rng = random.Random(seed)
        self.cycle = 0
        self.max_cycles = max_cycles
        self.stall_limit = stall_limit
        self.in_reset = True
        self.reset_tail = 0
        self.failures = []

        dut.rst_ni.value = 1
        cocotb.start_soon(self._power_on(dut))
        self.devices = []
        self.phys = []
        self.debts = []
        refresh = settings.field_value("REF_CTRL", "enable")
        for channel in range(settings.num_channels):
            device = DeviceModel(channel, settings.timing, point=settings.init_point,
                                 refresh_window=REFRESH_WINDOW,
                                 postpone_limit=settings.postpone_limit,
                                 temp_mr_addr=settings.field_value("REF_TEMP_MR",
                                                                   "temp_mr_addr"),
                                 unwritten=settings.unwritten,
                                 read_delay=settings.read_delay)
            schedule = (upd_schedule or {}).get(channel)
            phy = PhyModel(dut, channel, device, settings.lock_cycles, schedule,
                           upd_window=settings.field_value("PHY_UPD", "upd_window"))
            self.devices.append(device)
            self.phys.append(phy)
            if refresh:
                bound, slack = debt_bound(settings)
                debt = RefreshDebt(device, settings.postpone_limit,
                                   settings.field_value("REF_CTRL", "pullin_limit"),
                                   bound=bound, slack=slack)
                self.debts.append(debt)
                phy.debt_high = self._debt_high(debt, settings.postpone_limit)
        self.ecc_checks = []
        if settings.ecc_enabled:
            self.ecc_checks = [EccCommandCheck(device) for device in self.devices]
        self.commands = [[] for _ in range(settings.num_channels)]
        for channel, phy in enumerate(self.phys):
            phy.listeners.append(self._recorder(channel))
            phy.step = self._logged(channel, phy.step)
        self.apb.attach(dut, dut.clk_i, settings.regmap)
        for agent in self.agents:
            agent.attach(dut, dut.clk_i, dut.rst_ni, random.Random(self.rng.random()))
        self.monitor.attach(dut, settings.num_ports)
        self.scoreboard.start(settings.address_map(), settings.num_ports,
                              settings.interleave_disabled, monitor=self.monitor,
                              initial=settings.initial)
        if self.ecc_checks:
            port_pieces = PortPieces(self.scoreboard.model.map, settings.num_ports)
            self.monitor.listeners.append(port_pieces.event)
            for check in self.ecc_checks:
                check.watch_ports(port_pieces)
        self.poisoned = set()
        self.tolerated = set()
        self.reset_handles = [getattr(dut, name) for name in RESET_LOW]
        self.aging = AgingCheck(self)

        await RisingEdge(dut.clk_i)
        for phy in self.phys:
            phy.start()
        cocotb.start_soon(self._ticker())
        await self.clocks(reset_cycles)
        if during_reset is not None:
            await during_reset()
        dut.rst_ni.value = 1
        await RisingEdge(dut.clk_i)

    @staticmethod
    def _debt_high(debt, limit):
        def high():
            return debt.debt is not None and debt.debt >= limit
        return high

    def _recorder(self, channel):
        log = self.commands[channel]

        def record(cycle, slot, command):
            log.append((cycle, slot, command))
        return record

    def _logged(self, channel, step):
        # on a device-model error, show the commands that led to it
        def run(cycle):
            try:
                step(cycle)
            except Exception:
                history = "\n".join(f"  {c} slot {s}: {cmd}"
                                    for c, s, cmd in self.commands[channel][-24:])
                self.logger.error(f"channel {channel} commands before cycle {cycle}:\n{history}")
                raise
        return run

    async def _ticker(self):
        clock = self.dut.clk_i
        while True:
            await FallingEdge(clock)
            self.cycle += 1
            self._check_reset()
            self.monitor.sample(self.cycle)
            self.aging.sample(self.cycle)
            if self.cycle > self.max_cycles:
                self.fail(f"watchdog: test still running after {self.max_cycles} cycles")
            if (not self.scoreboard.model.idle()
                    and self.cycle - self.scoreboard.last_activity > self.stall_limit):
                model = self.scoreboard.model
                last = "\n".join(f"channel {c}: " + ", ".join(
                    f"{cycle} {cmd}" for cycle, _, cmd in log[-16:])
                    for c, log in enumerate(self.commands))
                self.fail(f"watchdog: no AXI handshake for {self.stall_limit} cycles with "
                          f"bursts outstanding {model.outstanding()}\n"
                          f"{model.describe_outstanding()}\nlast commands:\n{last}")

    def _check_reset(self):
        # in reset, and for two rising edges after it ends, every output is low
        # outputs are checked from the second reset cycle: the simulator models the asynchronous
        # reset by its falling edge, and under a random initial state the internal reset net can
        # start low and never fall, so flops are reset only at the first clock edge in reset
        if not read_int(self.dut.rst_ni):
            self.reset_cycles = getattr(self, "reset_cycles", 0) + 1 if self.in_reset else 1
            self.in_reset = True
            self.reset_tail = 2
        elif self.in_reset:
            self.reset_tail -= 1
            self.in_reset = self.reset_tail > 0
        if self.in_reset and getattr(self, "reset_cycles", 2) >= 2:
            for handle in self.reset_handles:
                if read_int(handle):
                    self.fail(f"{handle._name} is high in reset")

    def dump_commands(self):
        """Write every channel's command log to the test's folder, for debugging."""
        for channel, log in enumerate(self.commands):
            Path(f"commands{channel}.txt").write_text(
                "".join(f"{cycle} {slot} {cmd}\n" for cycle, slot, cmd in log))

    def fail(self, text):
        self.dump_commands()
        message = f"cycle {self.cycle}: {text}"
        self.failures.append(message)
        raise EnvError(message)

    async def clocks(self, count=1):
        for _ in range(count):
            await RisingEdge(self.dut.clk_i)

    async def configure(self, initialize_now=True):
        await configure(self.apb, self.settings)
        if initialize_now:
            await initialize(self.apb, self.settings)

    # traffic helpers

    def agent(self, port):
        return self.agents[port]

    def backpressure(self, rready=0.2, bready=0.2, wgap=0.2, longest=4):
        for agent in self.agents:
            agent.backpressure(rready, bready, wgap, longest)

    async def quiesce(self, timeout=50_000):
        """Wait until every accepted burst is answered and every master is idle."""
        start = self.cycle
        while not (self.scoreboard.model.idle() and all(a.idle() for a in self.agents)):
            if self.cycle - start > timeout:
                self.fail(f"not idle {timeout} cycles after the end of traffic, outstanding "
                          f"per port {self.scoreboard.model.outstanding()}")
            await RisingEdge(self.dut.clk_i)

    @staticmethod
    async def _power_on(dut):
        # a falling reset edge before the first clock edge resets every asynchronous flop, so no
        # assertion samples the random initial state
        await Timer(1, unit="ns")
        dut.rst_ni.value = 0
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk_i, CLOCK_NS, unit="ns").start(start_high=False))

    async def reset(self, cycles=6, during_reset=None):
        """Assert reset in the middle of whatever runs, then release it."""
        self.dut.rst_ni.value = 0
        await FallingEdge(self.dut.clk_i)
        self.scoreboard.model.reset(self.cycle)
        self.scoreboard.times.reset()
        for agent in self.agents:
            agent.driver.flush()
        await self.clocks(cycles)
        if during_reset is not None:
            await during_reset()
        self.dut.rst_ni.value = 1
        await RisingEdge(self.dut.clk_i)

    def launch(self, per_port):
        """Start items straight on the masters, bypassing the sequencers, and return the
        tasks, which a test may cancel before a reset."""
        tasks = []
        for port, items in per_port.items():
            agent = self.agents[port]
            for item in items:
                if item.write:
                    tasks.append(cocotb.start_soon(agent.write(item.ax, item.beats,
                                                               item.w_lead)))
                else:
                    tasks.append(cocotb.start_soon(agent.read(item.ax)))
        return tasks

    async def write_queues_empty(self, limit=5000):
        """Poll CHAN_STATUS until the write queue of every channel is empty."""
        for _ in range(limit):
            empty = True
            for channel in range(self.settings.num_channels):
                status = await self.apb.read_fields(f"CHAN_STATUS{channel}")
                empty = empty and bool(status["wrq_empty"])
            if empty:
                return
        self.fail("write queues not empty")

    async def consistency(self):
        """Complete the queued writes in arrival order on a copy of the device memory and
        compare every touched piece with the reference model. With ECC on, the check bytes
        are compared once the write queues are empty."""
        if self.settings.ecc_enabled:
            await self.write_queues_empty()
        result = await check_when_quiet(self.dut.u_top, self.devices, self.scoreboard.model,
                                        self.scoreboard.model.map, clock=self.dut.clk_i,
                                        names=QUEUE_NAMES, ecc=self.settings.ecc_enabled,
                                        poisoned=self.poisoned, tolerate=self.tolerated)
        await RisingEdge(self.dut.clk_i)
        return result

    async def finish(self, drain=True, consistency=True):
        """End of test: traffic answered, queued writes consistent with the reference
        model, device models clean, nothing lost."""
        if drain:
            await self.quiesce()
        if consistency:
            result = await self.consistency()
            self.logger.info(f"consistency check: {result.entries} queued writes, "
                             f"{result.compared} pieces compared")
        await self.clocks(4)
        await FallingEdge(self.dut.clk_i)
        for device, phy in zip(self.devices, self.phys):
            device.check_end(phy.cycle)
        for check in self.ecc_checks:
            figures = check.check(write_queue_empty=consistency)
            self.logger.info(f"channel {check.channel}: inline ECC command rules: {figures}")
            await self.ecc_counters_agree(check)
        for channel, debt in enumerate(self.debts):
            if debt.debt is None and self.devices[channel]._initialized:
                self.fail(f"channel {channel}: the refresh debt was never counted, no REFAB "
                          f"followed initialization")
            if debt.peak is not None:
                self.logger.info(f"channel {channel}: largest refresh debt {debt.peak}, "
                                 f"largest excess after a PHY hold {debt.peak_excess}")
        self.scoreboard.model.finish(self.cycle)
        figures = self.aging.check()
        self.logger.info(f"aging bound: {figures}")
        for phy in self.phys:
            phy.stop()

    # measurements

    async def counters(self, channel):
        """Counter registers of a channel after a new SNAPSHOT, as field values."""
        regmap = self.settings.regmap
        await self.apb.write("CTRL", regmap["CTRL"].pack(snapshot=1))
        await self.clocks(2)
        words = {}
        for reg in regmap:
            if reg.name.startswith(f"CNT{channel}_"):
                words[reg.offset] = await self.apb.read(reg.offset)
        return regmap.counter_fields(channel, words)

    async def ecc_counters_agree(self, check):
        """With every read issued, the counters of a channel must agree with the RDs that
        its ECC command check saw since the last reset."""
        regmap = self.settings.regmap
        channel = check.channel
        await self.apb.write("CTRL", regmap["CTRL"].pack(snapshot=1))
        await self.clocks(2)
        words = {}
        for reg in regmap:
            if reg.name.startswith((f"CNT{channel}_", f"ECC_CNT{channel}_")):
                words[reg.offset] = await self.apb.read(reg.offset)
        counters = regmap.counter_fields(channel, words)
        seen = check.since_reset
        wrong = []
        if counters["ecc_check_rds"] != seen["check_rd"]:
            wrong.append(f"ECC_CHECK_RDS {counters['ecc_check_rds']}, check RDs issued "
                         f"{seen['check_rd']}")
        if counters["rd_cas"] != seen["check_rd"] + seen["data_rd"]:
            wrong.append(f"RD_CAS {counters['rd_cas']}, RDs issued "
                         f"{seen['check_rd'] + seen['data_rd']}")
        if counters["ecc_check_rds"] + counters["ecc_cache_hits"] < seen["data_rd"]:
            wrong.append(f"ECC_CHECK_RDS + ECC_CACHE_HITS {counters['ecc_check_rds']} + "
                         f"{counters['ecc_cache_hits']} below the data RDs {seen['data_rd']}")
        if wrong:
            self.fail(f"channel {channel}: " + "; ".join(wrong))

    async def snapshot_counters(self):
        """SNAPSHOT once, then read the counters of every channel."""
        regmap = self.settings.regmap
        await self.apb.write("CTRL", regmap["CTRL"].pack(snapshot=1))
        cycle = self.cycle
        await self.clocks(2)
        result = []
        for channel in range(self.settings.num_channels):
            words = {}
            for reg in regmap:
                if reg.name.startswith(f"CNT{channel}_"):
                    words[reg.offset] = await self.apb.read(reg.offset)
            result.append(regmap.counter_fields(channel, words))
        return cycle, result

    def device_stats(self):
        return [dict(device.stats) for device in self.devices]

    @staticmethod
    def record(test, **figures):
        """Write a test's measured figures to build/results/<test>.json."""
        RESULTS.mkdir(parents=True, exist_ok=True)
        path = RESULTS / f"{test}.json"
        path.write_text(json.dumps(figures, indent=2, sort_keys=True) + "\n")
        return path
