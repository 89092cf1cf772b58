import cocotb
import pyuvm

from env.base_test import YdmTest
from env.sequences import FULL_STROBE, piece_ax
from model.burst import Ax


@pyuvm.test()
class ForwardSources(YdmTest):
    """Ports 0 and 1 each write one 64-byte block of channel 0 in every round, both AWs
    first and the W beats one port at a time, so the writes are in flight together and
    their arrival order stays open at the ports. Port 4 reads the block after each write
    arrives, while port 5 keeps reads to other banks of the channel queued, so the writes
    wait in the queue and the reads are served by forwards and merges. The first read of a
    round needs only the upper half of the block. Every read must show one arrival order
    of whole writes, and at least half of the reads of the block must be forwarded."""

    rounds = 16
    writers = 2
    spacing = 12
    max_cycles = 40_000

    async def body(self):
        env = self.env
        amap = self.cfg.address_map()
        target = amap.to_addr(0, 3, 0x155, 17)
        others = [amap.to_addr(0, bank, row, col) for bank in (8, 9, 10, 11, 12)
                  for row, col in ((0x21, 1), (0x42, 2), (0x63, 3), (0x84, 4))]
        reader = env.agent(4)
        self.running = True

        async def background():
            agent = env.agent(5)
            index = 0
            while self.running:
                await agent.read(piece_ax(others[index % len(others)], burst_id=index % 8))
                index += 1

        streams = [cocotb.start_soon(background()) for _ in range(12)]
        await env.clocks(200)
        reads = 0
        for round_index in range(self.rounds):
            writes = []
            for port in range(self.writers):
                env.agent(port).stall("w", True)
                data = [(self.rng.getrandbits(256), FULL_STROBE) for _ in range(2)]
                writes.append(cocotb.start_soon(
                    env.agent(port).write(piece_ax(target, burst_id=round_index % 4), data)))
            await env.clocks(self.spacing)
            pending = []
            for port in range(self.writers):
                env.agent(port).stall("w", False)
                await env.clocks(self.spacing)
                if port == 0:
                    ax = Ax(id=1, addr=target + 32, len=0, size=5)
                else:
                    ax = piece_ax(target, burst_id=2)
                pending.append(cocotb.start_soon(reader.read(ax)))
                reads += 1
                await env.clocks(self.spacing)
            for task in writes + pending:
                await task
            await env.clocks(100)
        self.running = False
        for task in streams:
            await task
        await env.quiesce()

        # a forwarded read leaves no RD on the device
        key = amap.to_device(target)[1:]
        open_row = [None] * 16
        rds = 0
        for _, _, command in env.commands[0]:
            if command.name == "ACT":
                open_row[command.bank] = command.row
            elif command.name == "RD" and (command.bank, open_row[command.bank],
                                           command.col) == key:
                rds += 1
        forwarded = reads - rds
        env.record("test_forward_sources", reads=reads, forwarded=forwarded,
                   rounds=self.rounds, build=self.build)
        self.logger.info(f"{forwarded} of {reads} reads of the block were forwarded")
        assert forwarded >= reads // 2, \
            f"precondition: only {forwarded} of {reads} reads of the block were forwarded"
