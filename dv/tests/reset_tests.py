import cocotb
import pyuvm
from cocotb.triggers import FallingEdge

from env.base_test import YdmTest
from env.monitor import read_int
from env.sequences import Traffic, play, read_item, write_item
from model.burst import Ax
from model.timing import RATIO_CODE

from control_tests import traffic_round
from ops_tests import PowerTest, switch

POINT_BITS = 2
RATIO_BITS = 2


class PhyWatch:
    """Samples the PHY outputs of every channel once a cycle: the point and ratio presented
    with each rising phy_init_start_o, which must be point 0 and the ratio of set 0, and any
    non-zero point or ratio while in reset.

    The PHY initializes the device at the point presented with the start, so the device
    model is moved to point 0 there."""

    def __init__(self, env):
        self.env = env
        self.starts = []
        self.done = []
        self.in_reset = []
        self.running = True
        self.ratio = RATIO_CODE[env.settings.timing[0].ratio]
        channels = env.settings.num_channels
        self._start_q = [0] * channels
        self._done_q = [0] * channels
        cocotb.start_soon(self._run())

    def _field(self, handle, channel, width):
        return (read_int(handle) >> (channel * width)) & ((1 << width) - 1)

    async def _run(self):
        env = self.env
        dut = env.dut
        while self.running:
            await FallingEdge(dut.clk_i)
            reset = not read_int(dut.rst_ni)
            for channel, device in enumerate(env.devices):
                point = self._field(dut.phy_freq_point_o, channel, POINT_BITS)
                ratio = self._field(dut.phy_freq_ratio_o, channel, RATIO_BITS)
                start = self._field(dut.phy_init_start_o, channel, 1)
                done = self._field(dut.phy_init_done_i, channel, 1)
                if reset and (point or ratio):
                    self.in_reset.append((env.cycle, channel, point, ratio))
                if start and not self._start_q[channel]:
                    self.starts.append((env.cycle, channel, point, ratio))
                    if (point, ratio) != (0, self.ratio):
                        env.fail(f"channel {channel}: initialization presents point {point} "
                                 f"ratio code {ratio}, expected point 0 ratio code "
                                 f"{self.ratio}")
                    device.point = 0
                    device.t = device.sets[0]
                if done and not self._done_q[channel]:
                    self.done.append((env.cycle, channel))
                self._start_q[channel] = start
                self._done_q[channel] = done


class ResetCase(YdmTest):
    """Base of the reset tests. `provoke` brings the controller into the state under test
    and returns the tasks to drop. Reset is then asserted with a write and a read of one
    piece and an APB read presented from the first cycle after reset. The checks are those
    of the clock and reset section of the specification:

    * in reset every control output is low, and phy_freq_point_o and phy_freq_ratio_o are 0;
    * the APB read completes in the first cycle after reset, and every register, STATUS and
      CHAN_STATUS included, reads its reset value;
    * no AXI transfer is accepted and no command issued before the next initialization;
    * that initialization presents point 0 with the ratio of set 0 at phy_init_start_o,
      every channel then reads INIT_DONE 1, POWER 0 and POINT 0, and the device runs at
      point 0 (checked by the device model against set 0);
    * the write and read accepted from the first accepting cycle are answered as the
      reference model expects, and traffic runs again."""

    max_cycles = 120_000
    # written bytes are undefined after a reset, which the consistency check cannot express
    consistency = False

    async def provoke(self):
        raise NotImplementedError

    def random_traffic(self, count=40):
        per_port = {}
        for port in range(self.cfg.num_ports):
            traffic = Traffic(self.rng, self.blocks(24), ids=4, read_share=0.5,
                              lengths=(1, 2, 8, 16))
            per_port[port] = traffic.items(count)
        return self.env.launch(per_port)

    async def first_accesses(self):
        env = self.env
        block = self.blocks(1)[0]
        last = self.cfg.num_ports - 1
        self.first = env.launch({
            0: [write_item(self.rng, Ax(id=3, addr=block, len=1, size=5))],
            last: [read_item(Ax(id=4, addr=block, len=1, size=5))]})
        self.first_block = block
        self.first_status = cocotb.start_soon(env.apb.read("STATUS"))

    def handshake_listener(self, event):
        if self.first_handshake is None:
            self.first_handshake = event.cycle

    async def check_registers(self):
        """Every other register at its reset value. CTRL reads its held field only."""
        regmap = self.cfg.regmap
        wrong = []
        for reg in regmap:
            if reg.name.startswith(("STATUS", "CHAN_STATUS")):
                continue
            value = await self.env.apb.read(reg.name)
            expected = 0 if reg.name == "CTRL" else reg.reset
            if value != expected:
                wrong.append(f"{reg.name} {value:#x}, reset value {expected:#x}")
        assert not wrong, "registers after reset: " + "; ".join(wrong)

    async def body(self):
        env = self.env
        regmap = self.cfg.regmap
        tasks = await self.provoke()
        for task in tasks:
            if not task.done():
                task.cancel()

        watch = PhyWatch(env)
        self.first_handshake = None
        await env.reset(during_reset=self.first_accesses)
        released = env.cycle
        marks = [len(log) for log in env.commands]
        env.monitor.listeners.append(self.handshake_listener)

        # APB from the first cycle after reset
        status = regmap["STATUS"].unpack(await self.first_status)
        assert env.cycle - released <= 4, \
            f"APB read started in reset completed {env.cycle - released} cycles after release"
        assert status == {"cfg_state": 1, "switch_busy": 0, "switch_ignored": 0,
                          "cur_point": 0}, f"STATUS in the first cycle after reset: {status}"
        for channel in range(self.cfg.num_channels):
            values = await env.apb.read_fields(f"CHAN_STATUS{channel}")
            seen = {k: values[k] for k in ("init_done", "seq_busy", "power", "point",
                                            "switch_ignored")}
            assert not any(seen.values()), f"CHAN_STATUS{channel} after reset: {seen}"
        await self.check_registers()

        # nothing moves before the next initialization
        await env.configure(initialize_now=False)
        assert self.first_handshake is None, \
            f"AXI handshake in cycle {self.first_handshake} in the configuration state"
        assert [len(log) for log in env.commands] == marks, \
            "command issued after reset before initialization"
        await env.apb.write("CTRL", regmap["CTRL"].pack(init=1, switch_point=0))
        for _ in range(5000):
            if not (await env.apb.read_fields("STATUS"))["cfg_state"]:
                break
        else:
            raise AssertionError("no end of initialization after reset")
        for task in self.first:
            await task
        for channel in range(self.cfg.num_channels):
            values = await env.apb.read_fields(f"CHAN_STATUS{channel}")
            assert (values["init_done"], values["power"], values["point"]) == (1, 0, 0), \
                f"CHAN_STATUS{channel} after initialization: {values}"

        watch.running = False
        assert not watch.in_reset, \
            f"PHY point or ratio not 0 in reset (cycle, channel, point, ratio): " \
            f"{watch.in_reset[:4]}"
        started = sorted({channel for _, channel, _, _ in watch.starts})
        assert started == list(range(self.cfg.num_channels)), \
            f"initialization starts after reset: {watch.starts}"
        last_done = max(cycle for cycle, _ in watch.done)
        assert self.first_handshake is not None and self.first_handshake > last_done, \
            f"first AXI handshake in cycle {self.first_handshake}, PHY initialization done " \
            f"in cycle {last_done}"
        self.logger.info(f"after reset: initialization starts {watch.starts}, PHY done "
                         f"{watch.done}, first AXI handshake in cycle {self.first_handshake}")
        await traffic_round(self, 4)
        for device in env.devices:
            assert device.point == 0, f"device {device.channel} at point {device.point}"


@pyuvm.test()
class ResetInTraffic(ResetCase):
    """Reset asserted under random traffic with backpressure, with bursts half accepted."""

    async def provoke(self):
        env = self.env
        env.backpressure(rready=0.3, bready=0.3, wgap=0.3)
        tasks = self.random_traffic()
        await env.clocks(211)
        return tasks


class ResetPower(ResetCase, PowerTest):
    """Reset asserted while every channel is in a power state, entered on its idle timer
    after some traffic."""

    state = None
    code = None
    timeout = 0

    async def provoke(self):
        env = self.env
        await play(env, {0: Traffic(self.rng, self.blocks(8), ids=2).items(8)})
        await env.quiesce()
        await self.enters(self.state, self.code, self.timeout)
        await env.clocks(17)
        for channel, device in enumerate(env.devices):
            assert device.power == self.state, \
                f"channel {channel} left {self.state} before the reset"
        return []


@pyuvm.test()
class ResetInPowerDown(ResetPower):
    pd_idle = 64
    sr_idle = 100_000
    state = "power-down"
    code = 1
    timeout = 2000


@pyuvm.test()
class ResetInSelfRefresh(ResetPower):
    pd_idle = 32
    sr_idle = 400
    state = "self-refresh"
    code = 2
    timeout = 3000


@pyuvm.test()
class ResetInSwitch(ResetCase):
    """Reset asserted during the frequency handshake of a switch from point 1 to point 2,
    made under traffic after a completed switch away from point 0."""

    async def provoke(self):
        env = self.env
        regmap = self.cfg.regmap
        await switch(env, 1)
        tasks = self.random_traffic(60)
        await env.clocks(150)
        marks = [len(phy.freq_log) for phy in env.phys]
        await env.apb.write("CTRL", regmap["CTRL"].pack(switch=1, switch_point=2))
        requested = env.cycle
        while not all(read_int(env.dut.phy_freq_req_o) >> c & 1
                      for c in range(self.cfg.num_channels)):
            assert env.cycle - requested < 20_000, "no frequency request in the switch"
            await env.clocks(1)
        assert all(len(phy.freq_log) == mark + 1 for phy, mark in zip(env.phys, marks))
        await env.clocks(5)
        return tasks

    def settings(self):
        settings = super().settings()
        settings.lock_cycles = 200
        return settings
