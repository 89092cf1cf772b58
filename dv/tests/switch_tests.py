import cocotb
import pyuvm

from env.base_test import YdmTest
from env.config import load_programs
from env.monitor import read_int
from env.sequences import Traffic, play

from ops_tests import switch


async def chan_status(env):
    return [await env.apb.read_fields(f"CHAN_STATUS{c}") for c in range(env.settings.num_channels)]


async def wait_sequences(env, where, polls=200):
    """Wait until every channel's sequencer reports a running sequence."""
    for _ in range(polls):
        channels = await chan_status(env)
        if all(c["seq_busy"] for c in channels):
            return
    raise AssertionError(f"{where}: sequences not running on every channel: {channels}")


@pyuvm.test()
class SwitchIgnored(YdmTest):
    """A switch requested while a sequence runs is ignored: once during initialization and
    once during a running switch, under traffic. Each sets STATUS.SWITCH_IGNORED (the bit
    IRQ_STATUS.SWITCH_IGNORED, which drives irq_o when enabled) in time for the next APB
    access, and leaves CHAN_STATUS.SWITCH_IGNORED clear. The ignored target is never taken: no frequency handshake
    goes to it, the running sequence ends at its own point, and the flag clears by W1C. A
    later switch to the ignored target still runs."""

    max_cycles = 80_000
    initialize = False

    def mode_register_writes(self, since):
        return [sum(1 for _, _, cmd in log[mark:] if cmd.name == "MRW")
                for log, mark in zip(self.env.commands, since)]

    def program_writes(self, name):
        programs, _ = load_programs()
        return sum(1 for step in programs[name] if step.get("cmd") == "MRW")

    def frequency_points(self):
        return [[entry["point"] for entry in phy.freq_log] for phy in self.env.phys]

    async def expect_ignored(self, where):
        env = self.env
        status = await env.apb.read_fields("STATUS")
        irq = await env.apb.read_fields("IRQ_STATUS")
        channels = await chan_status(env)
        if status["switch_ignored"] != 1:
            self.problems.append(f"{where}: STATUS.SWITCH_IGNORED clear")
        if irq["switch_ignored"] != 1:
            self.problems.append(f"{where}: IRQ_STATUS.SWITCH_IGNORED clear")
        if read_int(env.dut.irq_o) != 1:
            self.problems.append(f"{where}: irq_o low with the interrupt enabled")
        flags = [values["switch_ignored"] for values in channels]
        if any(flags):
            self.problems.append(f"{where}: CHAN_STATUS.SWITCH_IGNORED {flags} for a request "
                                 f"that the coordinator ignored")

    async def clear_ignored(self, where):
        env = self.env
        regmap = self.cfg.regmap
        await env.apb.write("STATUS", regmap["STATUS"].pack(switch_ignored=1))
        status = await env.apb.read_fields("STATUS")
        irq = await env.apb.read_fields("IRQ_STATUS")
        if status["switch_ignored"] or irq["switch_ignored"]:
            self.problems.append(f"{where}: SWITCH_IGNORED still set after W1C: {status}, {irq}")
        await env.apb.write("IRQ_STATUS", regmap["IRQ_STATUS"].pack(switch_done=1))
        await env.clocks(2)
        if read_int(env.dut.irq_o):
            self.problems.append(f"{where}: irq_o high after W1C")

    async def body(self):
        env = self.env
        apb = env.apb
        regmap = self.cfg.regmap
        ctrl = regmap["CTRL"]
        # flag problems are collected, so that the outcome of the ignored request is still seen
        self.problems = []
        await apb.write("IRQ_ENABLE", regmap["IRQ_ENABLE"].pack(switch_ignored=1))
        status = await apb.read_fields("STATUS")
        assert status["switch_ignored"] == 0 and read_int(env.dut.irq_o) == 0, \
            f"SWITCH_IGNORED set before any request: {status}"

        # during initialization
        await apb.write("CTRL", ctrl.pack(init=1, switch_point=self.cfg.init_point))
        await wait_sequences(env, "initialization")
        await apb.write("CTRL", ctrl.pack(switch=1, switch_point=3))
        await self.expect_ignored("initialization")
        for _ in range(5000):
            status = await apb.read_fields("STATUS")
            if not status["cfg_state"]:
                break
        assert status["cur_point"] == self.cfg.init_point and not status["switch_busy"], \
            f"after initialization with an ignored switch: {status}"
        assert self.frequency_points() == [[]] * self.cfg.num_channels, \
            f"frequency handshakes during initialization: {self.frequency_points()}"
        writes = self.mode_register_writes([0] * self.cfg.num_channels)
        assert writes == [self.program_writes("init")] * self.cfg.num_channels, \
            f"MRW per channel in initialization with an ignored switch: {writes}"
        await self.clear_ignored("initialization")

        # during a switch under traffic
        blocks = self.blocks(48)
        self.running = True

        def stream(rng):
            traffic = Traffic(rng, blocks, ids=4, read_share=0.5)
            while self.running:
                yield traffic.item()
        traffic = cocotb.start_soon(play(env, {p: stream(self.rng)
                                               for p in range(self.cfg.num_ports)}))
        await env.clocks(400)
        marks = [len(log) for log in env.commands]
        await apb.write("CTRL", ctrl.pack(switch=1, switch_point=1))
        await wait_sequences(env, "switch")
        status = await apb.read_fields("STATUS")
        assert status["switch_busy"], f"switch to point 1 not running: {status}"
        await apb.write("CTRL", ctrl.pack(switch=1, switch_point=2))
        await self.expect_ignored("switch")
        for _ in range(20_000):
            status = await apb.read_fields("STATUS")
            if not status["switch_busy"]:
                break
        assert status["cur_point"] == 1, f"switch ended at point {status['cur_point']}, not 1"
        assert self.frequency_points() == [[1]] * self.cfg.num_channels, \
            f"frequency handshakes {self.frequency_points()}, expected one to point 1"
        writes = self.mode_register_writes(marks)
        assert writes == [self.program_writes("switch")] * self.cfg.num_channels, \
            f"MRW per channel in a switch with an ignored request: {writes}"
        held = await apb.read_fields("CTRL")
        assert held["switch_point"] == 2, f"CTRL.SWITCH_POINT reads {held['switch_point']}"
        channels = await chan_status(env)
        assert all(c["point"] == 1 for c in channels), f"channel points {channels}"
        assert all(device.point == 1 for device in env.devices), \
            f"device points {[device.point for device in env.devices]}"
        irq = await apb.read_fields("IRQ_STATUS")
        assert irq["switch_done"] == 1, f"IRQ_STATUS.SWITCH_DONE clear after the switch: {irq}"
        await self.clear_ignored("switch")

        # the target that was ignored is taken by a request of its own
        await switch(env, 2)
        status = await apb.read_fields("STATUS")
        assert status["switch_ignored"] == 0, f"a switch from idle was flagged: {status}"
        assert self.frequency_points() == [[1, 2]] * self.cfg.num_channels, \
            f"frequency handshakes {self.frequency_points()}"
        self.running = False
        await traffic
        assert not self.problems, "; ".join(self.problems)
