import cocotb
import pyuvm

from env.base_test import YdmTest
from env.sequences import Traffic, play, read_item, write_item
from model.burst import Ax

FULL = (1 << 32) - 1


def beats_for(rng, strobes=(FULL, FULL)):
    return [(rng.getrandbits(256), strobe) for strobe in strobes]


class EventLog:
    """Handshake cycles seen at the ports, by kind."""

    def __init__(self, env):
        self.events = []
        env.monitor.listeners.append(self.events.append)

    def cycles(self, kind, port=None, address=None):
        return [e.cycle for e in self.events
                if e.kind == kind and (port is None or e.port == port)
                and (address is None or e.fields["ax"].addr == address)]


class DirectedTest(YdmTest):
    def device_key(self, address):
        return self.cfg.address_map().to_device(address)

    def command_cycles(self, address, name):
        """Cycles of the RD or WR commands that addressed the piece of `address`."""
        channel, bank, _, col = self.device_key(address)
        return [cycle for cycle, _, command in self.env.commands[channel]
                if command.name == name and command.bank == bank and command.col == col]


@pyuvm.test()
class SameAddress(DirectedTest):
    """Forward, hold, merge, WAR and WAW on one address across ports, including reads that
    hit partially masked queued writes, while other traffic keeps the queues busy."""

    max_cycles = 150_000

    async def body(self):
        env = self.env
        ports = self.cfg.num_ports
        hot = self.blocks(6, channel=0)
        background = Traffic(self.rng, self.blocks(32), ids=4, read_share=0.7)
        noise = cocotb.start_soon(play(env, {p: background.items(30) for p in range(ports)}))
        half = 0x0000FFFF

        for round_index in range(6):
            tasks = []
            for scenario, address in enumerate(hot):
                p_a = (scenario + round_index) % ports
                p_b = (p_a + 1) % ports
                ax = Ax(id=8 + scenario, addr=address, len=1, size=5)
                gap = self.rng.randrange(6)
                a, b = env.agent(p_a), env.agent(p_b)
                if scenario == 0:
                    # forward from a full queued write
                    tasks += [cocotb.start_soon(a.write(ax, beats_for(self.rng))),
                              cocotb.start_soon(self.later(gap + 8, b.read(ax)))]
                elif scenario == 1:
                    # read needing bytes that a queued partial write lacks
                    tasks += [cocotb.start_soon(a.write(ax, beats_for(self.rng, (half, 0)))),
                              cocotb.start_soon(self.later(gap + 8, b.read(ax))),
                              cocotb.start_soon(self.later(gap + 9, a.read(ax)))]
                elif scenario == 2:
                    # full overwrites back to back, same port and across ports
                    tasks += [cocotb.start_soon(a.write(ax, beats_for(self.rng))),
                              cocotb.start_soon(a.write(ax, beats_for(self.rng))),
                              cocotb.start_soon(self.later(gap, b.write(ax, beats_for(self.rng)))),
                              cocotb.start_soon(self.later(gap + 20, b.read(ax)))]
                elif scenario == 3:
                    # write after a queued read
                    tasks += [cocotb.start_soon(b.read(ax)),
                              cocotb.start_soon(self.later(gap, a.write(
                                  ax, beats_for(self.rng, (FULL, half))))),
                              cocotb.start_soon(self.later(gap + 30, b.read(ax)))]
                elif scenario == 4:
                    # partial writes of two ports to the same bytes
                    tasks += [cocotb.start_soon(a.write(ax, beats_for(self.rng, (half, FULL)))),
                              cocotb.start_soon(self.later(gap, b.write(
                                  ax, beats_for(self.rng, (FULL, half))))),
                              cocotb.start_soon(self.later(gap + 1, a.read(ax))),
                              cocotb.start_soon(self.later(gap + 30, b.read(ax)))]
                else:
                    # narrow writes merging into one piece, then a narrow read
                    narrow = Ax(id=8 + scenario, addr=address + 4, len=3, size=2)
                    tasks += [cocotb.start_soon(a.write(narrow, [
                                  (self.rng.getrandbits(256), 0xF << (4 * (k + 1)))
                                  for k in range(4)])),
                              cocotb.start_soon(self.later(gap, b.read(
                                  Ax(id=9, addr=address + 8, len=0, size=3))))]
            for task in tasks:
                await task
        await noise
        stats = env.scoreboard.model.stats
        self.logger.info(f"reads that overlapped in-flight writes: {stats['reads_in_flight']}, "
                         f"saw them: {stats['reads_saw_in_flight']}")


@pyuvm.test()
class Dr1Window(DirectedTest):
    """A read to A timed against the issue of the only queued write to A, one cycle apart
    at a time, so that its insertion meets the scheduler's pick and issue of that write.
    The same sweep is run for a read already queued when the write arrives (its WAR bit)
    and for a read held on a partial write."""

    max_cycles = 150_000
    offsets = range(0, 28)

    async def body(self):
        env = self.env
        a, b = env.agent(0), env.agent(self.cfg.num_ports - 1)
        log = EventLog(env)
        near = 0
        for variant in ("forward", "war", "hold"):
            for offset in self.offsets:
                address = self.blocks(1, channel=0)[0]
                ax = Ax(id=1, addr=address, len=1, size=5)
                strobes = (FULL, 0xFF00FF00) if variant == "hold" else (FULL, FULL)
                if variant == "war":
                    read = cocotb.start_soon(b.read(ax))
                    write = cocotb.start_soon(self.later(offset // 2,
                                                         a.write(ax, beats_for(self.rng))))
                else:
                    write = cocotb.start_soon(a.write(ax, beats_for(self.rng, strobes)))
                    read = cocotb.start_soon(self.later(offset, b.read(ax)))
                await write
                await read
                await env.clocks(40)
                ar = log.cycles("ar", address=address)
                wr = self.command_cycles(address, "WR")
                if ar and wr and -3 <= ar[-1] - wr[-1] <= 2:
                    near += 1
        self.logger.info(f"reads with AR within the pick window of their write: {near}")
        assert near > 0, "the sweep never placed a read next to the issue of its write"


@pyuvm.test()
class Dr2Overwrite(DirectedTest):
    """Full-mask writes to A back to back, from one port and from two, at gaps of 0 to 4
    cycles, each followed by a read, so the second write merges into the first entry."""

    max_cycles = 100_000

    async def body(self):
        env = self.env
        a, b = env.agent(0), env.agent(self.cfg.num_ports - 1)
        for gap in range(5):
            for cross in (False, True):
                address = self.blocks(1, channel=0)[0]
                ax = Ax(id=2, addr=address, len=1, size=5)
                second = b if cross else a
                tasks = [cocotb.start_soon(a.write(ax, beats_for(self.rng))),
                         cocotb.start_soon(self.later(gap, second.write(ax, beats_for(self.rng)))),
                         cocotb.start_soon(self.later(gap + 1, b.read(ax))),
                         cocotb.start_soon(self.later(gap + 3, a.write(ax, beats_for(self.rng))))]
                for task in tasks:
                    await task
                await b.read(ax)
                await a.read(ax)


@pyuvm.test()
class Dr3UrgentChain(DirectedTest):
    """Read R0 to A waits on tRCD, a partial write W to A arrives behind it, and read R1 to
    A is held on W, so W becomes urgent while it cannot issue. Everything must complete."""

    max_cycles = 80_000
    stall_limit = 3000

    def settings(self):
        settings = super().settings()
        settings.fields["SCHED_AGE"] = {"age_cap": 64}
        return settings

    async def body(self):
        env = self.env
        a, b = env.agent(0), env.agent(self.cfg.num_ports - 1)
        for offset in range(1, 9):
            address = self.blocks(1, channel=0)[0]
            ax = Ax(id=3, addr=address, len=1, size=5)
            tasks = [cocotb.start_soon(b.read(ax)),
                     cocotb.start_soon(self.later(offset, a.write(
                         ax, beats_for(self.rng, (0x0F0F0F0F, 0))))),
                     cocotb.start_soon(self.later(offset + 2, b.read(ax))),
                     cocotb.start_soon(self.later(offset + 12, a.read(ax)))]
            start = env.cycle
            for task in tasks:
                await task
            assert env.cycle - start < 2000, f"offset {offset}: chain took {env.cycle - start}"


@pyuvm.test()
class Dr4InterleaveQuota(DirectedTest):
    """Port 0 returns whole bursts in AR order (interleaving disabled) with a return-buffer
    quota of two lines, and its bursts spread over every channel, so a burst that fills one
    channel's quota must not wait behind a younger burst."""

    max_cycles = 100_000
    stall_limit = 4000

    def settings(self):
        settings = super().settings()
        # channel bits lowest, so the pieces of a burst go round the channels
        settings.fields["MAP_CHAN"] = {"chan_pos0": 0, "chan_pos1": 1}
        settings.fields["MAP_ROWCOL"] = {"col_pos": 2, "row_pos": 12}
        settings.fields["MAP_BANK"] = {"bg_pos0": 8, "bg_pos1": 9, "ba_pos0": 10, "ba_pos1": 11}
        settings.fields["MAP_XOR"] = {f"xor_pos{b}": 12 + b for b in range(4)}
        settings.ports[0] = {"interleave_dis": 1, "rb_quota": 2}
        return settings

    async def body(self):
        env = self.env
        env.agent(0).backpressure(rready=0.4)
        blocks = self.blocks(40)
        items = []
        for index in range(40):
            count = self.rng.choice((2, 8, 16, 32))
            base = blocks[index] & ~0xFFF
            ax = Ax(id=index % 6, addr=base + self.rng.randrange(0, 4096 - 32 * count, 32),
                    len=count - 1, size=5)
            items.append(read_item(ax))
        others = {p: Traffic(self.rng, blocks, ids=4, read_share=0.8).items(40)
                  for p in range(1, self.cfg.num_ports)}
        await play(env, {0: items, **others})


@pyuvm.test()
class Dr5RefreshMeetsHits(DirectedTest):
    """A stream of row hits to one bank runs into a refresh of that bank that can no longer
    be postponed. The device model checks every command against the timing set and the bank
    state."""

    max_cycles = 40_000

    def settings(self):
        settings = super().settings()
        settings.fields["REF_CTRL"] = {"enable": 1, "per_bank": 1, "postpone_limit": 16,
                                       "pullin_limit": 0}
        return settings

    async def body(self):
        env = self.env
        amap = self.cfg.address_map()
        timing = self.cfg.timing[0]
        cycles = 4 * timing.t_refi
        start = env.cycle
        items = []
        for index in range(cycles // 2):
            address = amap.to_addr(0, 3, 5, index % 64)
            items.append(read_item(Ax(id=index % 4, addr=address, len=1, size=5)))
            if index % 16 == 0:
                items.append(write_item(self.rng, Ax(id=4, addr=address, len=1, size=5)))
        await play(env, {0: items})
        refreshes = [c for c, _, cmd in env.commands[0]
                     if cmd.name == "REFPB" and cmd.bank == 3 and c > start]
        assert refreshes, "bank 3 was never refreshed during the stream"


@pyuvm.test()
class ReviewChainedWrite(DirectedTest):
    """Partial write W1 to A is queued, read R needing all of A is held on it, and partial
    write W2 to A follows and is chained behind W1. R must return W1's bytes merged with the
    old data, or that and W2's bytes, never W2's bytes without W1's."""

    max_cycles = 80_000

    async def body(self):
        env = self.env
        a, b = env.agent(0), env.agent(self.cfg.num_ports - 1)
        for offset in range(0, 12):
            address = self.blocks(1, channel=0)[0]
            ax = Ax(id=4, addr=address, len=1, size=5)
            w1 = cocotb.start_soon(a.write(ax, beats_for(self.rng, (0x0000FFFF, 0))))
            await w1
            read = cocotb.start_soon(b.read(ax))
            w2 = cocotb.start_soon(self.later(offset, a.write(
                ax, beats_for(self.rng, (0x00FFFF00, 0xFFFF0000)))))
            await read
            await w2
            await b.read(ax)


@pyuvm.test()
class ReviewActCapture(DirectedTest):
    """In read mode an older write opens its row in bank 3, then a read to another row of
    bank 3 arrives. The read must not wait for the age cap behind the write's row hit."""

    max_cycles = 80_000

    def settings(self):
        settings = super().settings()
        settings.fields["SCHED_AGE"] = {"age_cap": 2048}
        return settings

    async def body(self):
        env = self.env
        amap = self.cfg.address_map()
        b_port = self.cfg.num_ports - 1
        b = env.agent(b_port)
        log = EventLog(env)
        stream = [read_item(Ax(id=k % 4, addr=amap.to_addr(0, 8 + k % 8, 2, k % 64), len=1,
                               size=5)) for k in range(600)]
        background = cocotb.start_soon(play(env, {0: stream}))
        await env.clocks(100)
        worst = 0
        for trial in range(4):
            write_address = amap.to_addr(0, 3, 10 + 2 * trial, 1)
            read_address = amap.to_addr(0, 3, 11 + 2 * trial, 1)
            write = cocotb.start_soon(b.write(Ax(id=5, addr=write_address, len=1, size=5),
                                              beats_for(self.rng)))
            await env.clocks(30)
            await b.read(Ax(id=6, addr=read_address, len=1, size=5))
            await write
            ar = log.cycles("ar", address=read_address)[-1]
            last = min(e.cycle for e in log.events
                       if e.kind == "r" and e.port == b_port and e.fields["id"] == 6
                       and e.fields["last"] and e.cycle > ar)
            worst = max(worst, last - ar)
        await background
        env.record("test_review_act_capture", read_latency_max=worst, age_cap=2048)
        assert worst < 1024, f"read behind a write's open row took {worst} cycles"
