"""Figures come from the device models and from the counters, go to
build/results/<test>.json, and a missed target fails its test."""

import random

import cocotb
import pyuvm

from env.base_test import YdmTest
from env.sequences import play, read_item, write_item
from model.burst import Ax


class Window:
    """Device busy cycles of every channel between two cycles, and the counters' view."""

    def __init__(self, env):
        self.env = env

    def take(self):
        return self.env.cycle, [device.stats["busy"] for device in self.env.devices]

    @staticmethod
    def utilization(start, end):
        cycles = end[0] - start[0]
        return [(b - a) / cycles for a, b in zip(start[1], end[1])]


def counter_utilization(first, second):
    result = []
    for before, after in zip(first, second):
        cycles = after["cycles"] - before["cycles"]
        result.append((after["busy"] - before["busy"]) / cycles if cycles else 0.0)
    return result


@pyuvm.test()
class TargetIdleLatency(YdmTest):
    """Idle reads to closed banks that are not being refreshed, with refresh running: AR
    handshake to the first R beat at most RL + 14 cycles."""

    max_cycles = 60_000
    samples = 24

    async def body(self):
        env = self.env
        timing = self.cfg.timing[self.cfg.init_point]
        target = timing.rl + 14
        amap = self.cfg.address_map()
        agent = env.agent(0)
        firsts = {}

        def watch(event):
            if event.kind == "ar" and event.port == 0:
                firsts[event.fields["ax"].addr] = [event.cycle, None]
            elif event.kind == "r" and event.port == 0:
                for entry in firsts.values():
                    if entry[1] is None:
                        entry[1] = event.cycle
        env.monitor.listeners.append(watch)

        latencies = []
        details = []
        skipped = 0
        for sample in range(self.samples):
            channel = sample % self.cfg.num_channels
            bank = (5 * sample) % 16
            address = amap.to_addr(channel, bank, 100 + sample, sample % 64)
            await env.clocks(200)
            device = env.devices[channel]
            refreshing = any(cmd.name in ("REFPB", "REFAB") and env.cycle - cycle
                             < timing.t_rfcab and (cmd.name == "REFAB" or cmd.bank == bank)
                             for cycle, _, cmd in env.commands[channel][-8:])
            closed = device.open_row[bank] is None
            await agent.read(Ax(id=1, addr=address, len=1, size=5))
            ar, first = firsts.pop(address)
            if refreshing or not closed:
                skipped += 1
                continue
            latencies.append(first - ar)
            nearby = [f"{cycle - ar:+d} {cmd}" for cycle, _, cmd in env.commands[channel]
                      if ar - 8 <= cycle <= first]
            details.append({"latency": first - ar, "channel": channel, "bank": bank,
                            "commands": nearby})

        worst = max(latencies)
        env.record("test_target_idle_latency", latency_max=worst, latency_min=min(latencies),
                   samples=len(latencies), skipped=skipped, target=target, rl=timing.rl,
                   build=self.build, details=details)
        self.logger.info(f"idle read latency {min(latencies)} to {worst} cycles, target "
                         f"{target}")
        assert len(latencies) >= self.samples // 2, f"only {len(latencies)} valid samples"
        assert worst <= target, f"idle read latency {worst} cycles, target RL + 14 = {target}"


# bank groups on the lowest piece address bits, so that sequential pieces alternate bank
# groups and are spaced by tCCD_S rather than tCCD_L
STREAM_MAP = {"MAP_BANK": {"bg_pos0": 0, "bg_pos1": 1, "ba_pos0": 8, "ba_pos1": 9},
              "MAP_ROWCOL": {"col_pos": 2, "row_pos": 12}}


@pyuvm.test()
class TargetSequential(YdmTest):
    """One port, sequential 64-byte reads on one channel with refresh running: data-bus
    utilization over 20,000 cycles at least 90%. The address map interleaves bank groups
    below the column (STREAM_MAP)."""

    max_cycles = 80_000
    window = 20_000
    warmup = 2_000

    def settings(self):
        settings = super().settings()
        for register, values in STREAM_MAP.items():
            settings.fields[register] = dict(values)
        return settings

    async def body(self):
        env = self.env
        amap = self.cfg.address_map()
        agent = env.agent(0)
        agent.driver.limit = 64
        self.running = True

        # consecutive pieces of channel 0: every piece address bit but the channel bits
        chan_bits = amap.chan_pos

        def address(index):
            piece, source = 0, index
            for bit in range(34):
                if bit in chan_bits:
                    continue
                piece |= (source & 1) << bit
                source >>= 1
            return piece << 6

        def stream():
            index = 0
            while self.running:
                yield read_item(Ax(id=index % 8, addr=address(index), len=1, size=5))
                index += 1
        traffic = cocotb.start_soon(play(env, {0: stream()}))
        await env.clocks(self.warmup)
        window = Window(env)
        snapshot_start, counters_start = await env.snapshot_counters()
        start = window.take()
        await env.clocks(self.window)
        snapshot_end, counters_end = await env.snapshot_counters()
        end = window.take()
        utilization = Window.utilization(start, end)[0]
        counted = counter_utilization(counters_start, counters_end)[0]
        self.running = False
        await traffic
        refreshes = env.devices[0].stats["refreshes"]
        env.record("test_target_sequential", utilization=round(utilization, 4),
                   counter_utilization=round(counted, 4), cycles=end[0] - start[0],
                   refreshes=refreshes, target=0.90, build=self.build, address_map=STREAM_MAP)
        self.logger.info(f"sequential read utilization {utilization:.3f} (counters "
                         f"{counted:.3f}), target 0.90")
        assert refreshes > 0, "no refresh ran during the measurement"
        assert utilization >= 0.90, f"utilization {utilization:.3f}, target 0.90"


@pyuvm.test()
class TargetRandom(YdmTest):
    """Six ports, uniform random 64-byte accesses over every bank of every channel, two
    reads per write: data-bus utilization of every channel at least 65% at the top point."""

    max_cycles = 80_000
    window = 20_000
    warmup = 2_000

    async def body(self):
        env = self.env
        amap = self.cfg.address_map()
        size = amap.mem_size_mb << 20
        self.running = True

        def stream(rng):
            index = 0
            while self.running:
                ax = Ax(id=index % 16, addr=rng.randrange(size // 64) * 64, len=1, size=5)
                yield write_item(rng, ax) if index % 3 == 2 else read_item(ax)
                index += 1
        per_port = {}
        for port in range(self.cfg.num_ports):
            env.agent(port).driver.limit = 48
            per_port[port] = stream(random.Random(self.rng.random()))
        traffic = cocotb.start_soon(play(env, per_port))
        await env.clocks(self.warmup)
        window = Window(env)
        _, counters_start = await env.snapshot_counters()
        start = window.take()
        await env.clocks(self.window)
        _, counters_end = await env.snapshot_counters()
        end = window.take()
        utilization = Window.utilization(start, end)
        counted = counter_utilization(counters_start, counters_end)
        self.running = False
        await traffic
        env.record("test_target_random", utilization=[round(u, 4) for u in utilization],
                   counter_utilization=[round(u, 4) for u in counted],
                   cycles=end[0] - start[0], target=0.65, build=self.build)
        self.logger.info(f"random utilization per channel {utilization}, target 0.65")
        assert min(utilization) >= 0.65, f"utilization {utilization}, target 0.65 per channel"
