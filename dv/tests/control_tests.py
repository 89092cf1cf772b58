import cocotb
import pyuvm

from env.base_test import YdmTest
from env.config import initialize
from env.sequences import Traffic, play, read_item, write_item
from model.burst import FIXED, RESERVED, WRAP, Ax

STATIC = ("MAP_CHAN", "MAP_BANK", "MAP_ROWCOL", "MAP_XOR", "MAP_XOR_EN", "MAP_SIZE")


def unmapped_offsets(regmap):
    """Word addresses that no register of the build uses."""
    candidates = [0x0014, 0x0018, 0x001C, 0x0080, 0x00FC, 0x0218, 0x0258, 0x028C, 0x02D8,
                  0x030C, 0x0318, 0x0348, 0x0500, 0x0FFC, 0x1038, 0x103C, 0x2000, 0xFFFC]
    candidates += [0x0020 + 4 * c for c in range(regmap.num_channels, 4)]
    candidates += [0x0240 + 4 * p for p in range(regmap.num_ports, 6)]
    candidates += [0x1000 + 0x100 * c for c in range(regmap.num_channels, 4)]
    return [offset for offset in candidates if regmap.lookup(offset) is None]


async def wait_config_state(apb, value, polls=5000):
    for _ in range(polls):
        if (await apb.read_fields("STATUS"))["cfg_state"] == value:
            return
    raise AssertionError(f"STATUS.CFG_STATE did not become {value}")


async def traffic_round(test, count=6):
    per_port = {}
    for port in range(test.cfg.num_ports):
        blocks = test.blocks(count)
        per_port[port] = [write_item(test.rng, Ax(id=port, addr=b, len=1, size=5))
                          for b in blocks]
        per_port[port] += [read_item(Ax(id=port, addr=b, len=1, size=5)) for b in blocks]
    await play(test.env, per_port, wait_each=True)


@pyuvm.test()
class StaticRegisters(YdmTest):
    """Reset values, unmapped and read-only addresses, PSTRB, and static settings that are
    writable only in the configuration state, before and after initialization and after a
    return to the configuration state."""

    async def bring_up(self):
        pass

    async def body(self):
        env = self.env
        apb = env.apb
        regmap = self.cfg.regmap

        # reset values
        await env.clocks(2)
        assert (await apb.read_fields("STATUS"))["cfg_state"] == 1, "not in configuration state"
        for reg in regmap:
            if reg.name.startswith(("STATUS", "CHAN_STATUS")):
                continue
            value = await apb.read(reg.name)
            expected = 0 if reg.name == "CTRL" else reg.reset
            assert value == expected, f"{reg.name} resets to {value:#010x}, expected " \
                                      f"{expected:#010x}"

        # unmapped and read-only
        for offset in unmapped_offsets(regmap):
            await apb.read(offset, error=True)
            await apb.write(offset, 0xFFFFFFFF, error=True)
        build = await apb.read("BUILD")
        await apb.write("BUILD", ~build & 0xFFFFFFFF, error=True)
        assert await apb.read("BUILD") == build
        await apb.write(regmap.counter_offset(0), 0x1234, error=True)

        # static settings in the configuration state, with byte strobes
        for name in STATIC + tuple(f"PORT{p}" for p in range(self.cfg.num_ports)):
            reg = regmap[name]
            old = await apb.read(name)
            value = self.rng.getrandbits(32)
            await apb.write(name, value, strb=0b0101)
            strobed = (value & 0x00FF00FF) | (old & 0xFF00FF00)
            assert await apb.read(name) == strobed & reg.mask, \
                f"{name} reads {await apb.read(name):#x} after a strobed write"

        # program and initialize, then static writes are refused
        await env.configure()
        for name in STATIC + tuple(f"PORT{p}" for p in range(self.cfg.num_ports)):
            before = await apb.read(name)
            await apb.write(name, ~before & 0xFFFFFFFF, error=True)
            assert await apb.read(name) == before, f"{name} changed outside the configuration state"
        sched_age = await apb.read("SCHED_AGE")
        await apb.write("SCHED_AGE", sched_age)
        await traffic_round(self)

        # back to the configuration state, where static settings are writable again
        await env.quiesce()
        await apb.write("CTRL", regmap["CTRL"].pack(drain=1))
        await wait_config_state(apb, 1)
        xor = regmap["MAP_XOR_EN"].pack(xor_en=0xF)
        await apb.write("MAP_XOR_EN", xor)
        assert await apb.read("MAP_XOR_EN") == xor
        self.cfg.fields["MAP_XOR_EN"] = {"xor_en": 0xF}
        env.scoreboard.model.map = self.cfg.address_map()
        await initialize(apb, self.cfg)
        await traffic_round(self)


@pyuvm.test()
class FirstCycle(YdmTest):
    """Bursts and an APB read presented from the first cycle after reset ends. The APB read
    completes, the bursts are accepted only after initialization, and they are mapped with
    the address map programmed before it."""

    async def during_reset(self):
        env = self.env
        self.early_blocks = self.blocks(4)
        self.early = env.launch({
            0: [write_item(self.rng, Ax(id=1, addr=b, len=1, size=5))
                for b in self.early_blocks[:3]],
            self.cfg.num_ports - 1: [read_item(Ax(id=2, addr=self.early_blocks[3], len=1,
                                                  size=5))]})
        self.first_read = cocotb.start_soon(env.apb.read("BUILD"))

    async def bring_up(self):
        pass

    async def body(self):
        env = self.env
        build = await self.first_read

        # a map unlike the reset map, so a piece mapped too early lands elsewhere
        self.cfg.fields["MAP_XOR_EN"] = {"xor_en": 0xF}
        self.cfg.fields["MAP_BANK"] = {"bg_pos0": 8, "bg_pos1": 9, "ba_pos0": 6, "ba_pos1": 7}
        env.scoreboard.model.map = self.cfg.address_map()
        await env.configure(initialize_now=False)
        assert env.scoreboard.handshakes == 0, \
            "an AXI handshake happened in the configuration state"
        assert (await env.apb.read_fields("STATUS"))["cfg_state"] == 1
        await initialize(env.apb, self.cfg)
        for task in self.early:
            await task
        await play(env, {1: [read_item(Ax(id=3, addr=b, len=1, size=5))
                             for b in self.early_blocks]})
        assert build == self.cfg.regmap["BUILD"].reset, \
            f"BUILD read from the first cycle after reset returned {build:#x}"


@pyuvm.test()
class Errors(YdmTest):
    """DECERR above the programmed memory size (also for bursts that straddle it), SLVERR
    for reserved bursts, bad WRAP lengths and sizes above the bus, OKAY for exclusive
    accesses, mixed with normal traffic whose data must be unaffected."""

    def settings(self):
        settings = super().settings()
        settings.fields["MAP_SIZE"] = {"mem_size_mb": 1}
        return settings

    async def body(self):
        env = self.env
        top = self.top_block
        normal = [top - 4096 + 64 * k for k in range(0, 60, 3)]
        per_port = {}
        for port in range(self.cfg.num_ports):
            items = []
            cases = [
                Ax(id=1, addr=top, len=1, size=5),
                Ax(id=2, addr=top - 64, len=7, size=5),
                Ax(id=3, addr=top - 32, len=3, size=4, burst=WRAP),
                Ax(id=4, addr=top + 0x40000, len=0, size=2),
                Ax(id=5, addr=normal[port], len=2, size=5, burst=RESERVED),
                Ax(id=6, addr=normal[port], len=2, size=5, burst=WRAP),
                Ax(id=7, addr=normal[port], len=5, size=5, burst=WRAP),
                Ax(id=8, addr=normal[port], len=1, size=6),
                Ax(id=9, addr=normal[port], len=0, size=7),
                Ax(id=10, addr=normal[port] + 8, len=1, size=5, lock=1),
                Ax(id=11, addr=top - 4, len=3, size=2, burst=FIXED),
            ]
            for ax in cases:
                items.append(write_item(self.rng, ax))
                items.append(read_item(ax))
            traffic = Traffic(self.rng, normal, ids=4, read_share=0.5)
            mixed = traffic.items(24)
            for index, item in enumerate(items):
                mixed.insert(2 * index, item)
            per_port[port] = mixed
        await play(env, per_port)
        stats = env.scoreboard.model.stats
        assert stats["b"] == stats["aw"] and stats["ar"] > 0, dict(stats)
        assert stats["read_pieces"] == stats["read_pieces_accepted"] > 0, dict(stats)


@pyuvm.test()
class ResetMidTraffic(YdmTest):
    """Reset asserted in mid-traffic and with bursts half accepted, an access in the first
    cycle after reset ends, then initialization and traffic again."""

    max_cycles = 120_000
    # written bytes are undefined after a reset, which the consistency check cannot express
    consistency = False

    async def body(self):
        env = self.env
        env.backpressure(rready=0.3, bready=0.3, wgap=0.3)
        for round_index in range(2):
            per_port = {}
            for port in range(self.cfg.num_ports):
                traffic = Traffic(self.rng, self.blocks(24), ids=4, read_share=0.5,
                                  lengths=(1, 2, 8, 16))
                per_port[port] = traffic.items(40)
            tasks = env.launch(per_port)
            await env.clocks(150 + 97 * round_index)
            for task in tasks:
                if not task.done():
                    task.cancel()

            async def first_accesses():
                blocks = self.blocks(3)
                self.first = env.launch({0: [write_item(self.rng, Ax(id=0, addr=b, len=1,
                                                                      size=5))
                                             for b in blocks]
                                         + [read_item(Ax(id=1, addr=blocks[0], len=1,
                                                         size=5))]})

            await env.reset(during_reset=first_accesses)
            await env.configure()
            for task in self.first:
                await task
            await traffic_round(self, 4)


@pyuvm.test()
class ErrorsBackpressure(Errors):
    """As Errors, with random RREADY and BREADY low cycles and W gaps on every port."""

    async def body(self):
        self.env.backpressure(rready=0.3, bready=0.3, wgap=0.3)
        await super().body()


@pyuvm.test()
class ResetMidSwitch(YdmTest):
    """A switch to point 1 is requested under traffic with backpressure, and reset is asserted
    once every channel has issued a mode-register write of the switch, so before the frequency
    handshake. Bursts and an APB read are presented from the first cycle after reset, and
    the controller initializes again at point 0 and carries traffic."""

    max_cycles = 120_000
    consistency = False

    async def body(self):
        env = self.env
        regmap = self.cfg.regmap
        env.backpressure(rready=0.3, bready=0.3, wgap=0.3)
        per_port = {}
        for port in range(self.cfg.num_ports):
            traffic = Traffic(self.rng, self.blocks(24), ids=4, read_share=0.5,
                              lengths=(1, 2, 8, 16))
            per_port[port] = traffic.items(60)
        tasks = env.launch(per_port)
        await env.clocks(300)

        marks = [len(log) for log in env.commands]
        await env.apb.write("CTRL", regmap["CTRL"].pack(switch=1, switch_point=1))
        requested = env.cycle
        while not all(any(cmd.name == "MRW" for _, _, cmd in log[mark:])
                      for log, mark in zip(env.commands, marks)):
            assert env.cycle - requested < 20_000, "the switch issued no MRW"
            await env.clocks(1)
        assert not any(phy.freq_log for phy in env.phys), "frequency handshake before reset"
        for task in tasks:
            if not task.done():
                task.cancel()

        async def first_accesses():
            blocks = self.blocks(3)
            self.first = env.launch({0: [write_item(self.rng, Ax(id=0, addr=b, len=1, size=5))
                                         for b in blocks]
                                     + [read_item(Ax(id=1, addr=blocks[0], len=1, size=5))]})
            self.first_read = cocotb.start_soon(env.apb.read("STATUS"))

        await env.reset(during_reset=first_accesses)
        status = regmap["STATUS"].unpack(await self.first_read)
        assert status["cfg_state"] == 1 and status["cur_point"] == 0, \
            f"STATUS read in the first cycle after reset: {status}"
        await env.configure()
        for task in self.first:
            await task
        await traffic_round(self, 4)
        for device in env.devices:
            assert device.point == 0, f"device at point {device.point} after reset"


@pyuvm.test()
class ResetMidInit(YdmTest):
    """Reset asserted while the initialization sequence runs, once every channel has issued
    its first mode-register write, with bursts waiting at the ports. Bursts and an APB read
    are presented from the first cycle after reset, and a second initialization must
    complete and carry traffic."""

    max_cycles = 60_000
    consistency = False
    initialize = False

    async def body(self):
        env = self.env
        regmap = self.cfg.regmap
        waiting = env.launch({port: [read_item(Ax(id=port, addr=b, len=1, size=5))
                                     for b in self.blocks(2)]
                              for port in range(self.cfg.num_ports)})
        await env.apb.write("CTRL", regmap["CTRL"].pack(init=1, switch_point=0))
        requested = env.cycle
        while not all(any(cmd.name == "MRW" for _, _, cmd in log) for log in env.commands):
            assert env.cycle - requested < 20_000, "initialization issued no MRW"
            await env.clocks(1)
        assert env.scoreboard.handshakes == 0, "an AXI handshake before initialization ended"
        for task in waiting:
            task.cancel()

        async def first_accesses():
            blocks = self.blocks(3)
            self.first = env.launch({0: [write_item(self.rng, Ax(id=0, addr=b, len=1, size=5))
                                         for b in blocks]
                                     + [read_item(Ax(id=1, addr=blocks[0], len=1, size=5))]})
            self.first_read = cocotb.start_soon(env.apb.read("STATUS"))

        await env.reset(during_reset=first_accesses)
        status = regmap["STATUS"].unpack(await self.first_read)
        assert status["cfg_state"] == 1, f"STATUS read in the first cycle after reset: {status}"
        await env.configure()
        for task in self.first:
            await task
        await traffic_round(self, 4)
