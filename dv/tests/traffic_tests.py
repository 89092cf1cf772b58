import pyuvm

from env.base_test import YdmTest
from env.config import load_programs
from env.sequences import Traffic, play, read_item, write_item
from model.burst import FIXED, INCR, WRAP, Ax


def init_mode_registers():
    """(address, value) of every MRW that the init program issues."""
    programs, _ = load_programs()
    return [(i.get("mr_addr", 0), i.get("mr_data", 0)) for i in programs["init"]
            if i["op"] == "CMD" and i.get("cmd") == "MRW"]


@pyuvm.test()
class InitTraffic(YdmTest):
    """Initialization through the sequence table, then writes and reads on every port."""

    async def body(self):
        env = self.env
        for device in env.devices:
            for address, value in init_mode_registers():
                assert device.mode_registers.get(address) == value, \
                    f"MR{address} of channel {device.channel} is " \
                    f"{device.mode_registers.get(address)}, init program writes {value}"

        per_port = {}
        reads = {}
        for port in range(self.cfg.num_ports):
            blocks = self.blocks(8)
            per_port[port] = [write_item(self.rng, Ax(id=port, addr=b, len=1, size=5))
                              for b in blocks]
            reads[port] = [read_item(Ax(id=port, addr=b, len=1, size=5))
                           for b in blocks + self.blocks(4)]
        await play(env, per_port)
        await play(env, reads)

        stats = env.scoreboard.model.stats
        expected = sum(len(items) for items in reads.values())
        assert stats["read_pieces"] == expected, \
            f"{stats['read_pieces']} read pieces checked, {expected} issued"
        for device in env.devices:
            assert device.stats["RD"] > 0 and device.stats["WR"] > 0, \
                f"channel {device.channel} saw no traffic: {dict(device.stats)}"


def burst_cases():
    """Every burst type, size, length class and alignment, as (burst, size, beats, offset)."""
    cases = []
    for size in range(6):
        number_bytes = 1 << size
        longest = min(256, 4096 // number_bytes)
        for count in (1, 2, 7, 16, 100, longest):
            for offset in (0, 5):
                if offset and count == longest:
                    count -= 1
                cases.append((INCR, size, count, offset % number_bytes if size else 0))
        for count in (2, 4, 8, 16):
            cases.append((WRAP, size, count, number_bytes * (count // 2)))
        for count in (1, 4, 16):
            for offset in (0, 3):
                cases.append((FIXED, size, count, offset % number_bytes if size else 0))
    return sorted(set(cases))


@pyuvm.test()
class Bursts(YdmTest):
    """Every burst type, size, length class and alignment, written and read back, from every
    port to every channel. On the small build every case goes through every port. On the
    large build the cases rotate over the ports and channels so that every pair of port and
    channel carries cases of every burst type."""

    max_cycles = 400_000

    async def body(self):
        cfg = self.cfg
        amap = cfg.address_map()
        cases = burst_cases()
        pairs = [(p, c) for p in range(cfg.num_ports) for c in range(cfg.num_channels)]
        plan = []
        if cfg.num_channels == 1:
            for port in range(cfg.num_ports):
                plan += [(port, 0, case) for case in cases]
        else:
            for index, case in enumerate(cases):
                plan.append((*pairs[index % len(pairs)], case))
                plan.append((*pairs[(index * 7 + 3) % len(pairs)], case))

        writes = {p: [] for p in range(cfg.num_ports)}
        reads = {p: [] for p in range(cfg.num_ports)}
        for index, (port, channel, (burst, size, count, offset)) in enumerate(plan):
            base = amap.to_addr(channel, index % 16, 16 + index // 16, 0)
            ax = Ax(id=index % 16, addr=base + offset, len=count - 1, size=size, burst=burst)
            writes[port].append(write_item(self.rng, ax))
            reads[port].append(read_item(ax))
        await play(self.env, writes)
        await play(self.env, reads)

        stats = self.env.scoreboard.model.stats
        assert stats["ar"] == len(plan) and stats["b"] == len(plan), dict(stats)


@pyuvm.test()
class RandomMixed(YdmTest):
    """Random reads and writes of every kind on every port at once, with RREADY and BREADY
    backpressure and W gaps, over a small set of blocks so that ports meet on addresses."""

    max_cycles = 200_000
    bursts_per_port = 120

    async def body(self):
        env = self.env
        env.backpressure(rready=0.25, bready=0.25, wgap=0.2)
        shared = self.blocks(48)
        per_port = {}
        for port in range(self.cfg.num_ports):
            traffic = Traffic(self.rng, shared + self.blocks(16), ids=8, read_share=0.55,
                              sizes=(5, 5, 5, 4, 2, 0), lengths=(1, 2, 2, 3, 4, 8),
                              bursts=(INCR, INCR, INCR, WRAP, FIXED), strobe_density=0.9,
                              w_lead_share=0.1, qos=(0, 0, 3, 7))
            per_port[port] = traffic.items(self.bursts_per_port)
        await play(env, per_port)
        stats = env.scoreboard.model.stats
        assert stats["read_pieces"] > 0 and stats["retired"] > 0, dict(stats)


@pyuvm.test()
class RandomClosedNoFastAct(RandomMixed):
    """RandomMixed with the closed page policy and the fast-path ACT disabled."""

    def settings(self):
        settings = super().settings()
        settings.fields["SCHED_PAGE"] = {"page_policy": 1, "fast_act_en": 0}
        return settings


@pyuvm.test()
class RandomOpenShortAge(RandomMixed):
    """RandomMixed with the open page policy, an age cap of 64 cycles and low write
    watermarks, so that urgent entries and mode changes are frequent."""

    def settings(self):
        settings = super().settings()
        settings.fields["SCHED_PAGE"] = {"page_policy": 0}
        settings.fields["SCHED_AGE"] = {"age_cap": 64}
        settings.fields["SCHED_WM"] = {"wr_high_wm": 6, "wr_low_wm": 2, "min_batch": 2}
        return settings
