"""Figures come from the device models and from the counters, go to
build/results/<test>.json, and a missed target fails its test."""

import random
from math import floor

import cocotb
import pyuvm
from cocotb.triggers import FallingEdge

from common.ydm_runner import TargetMissed
from env.base_test import YdmTest
from env.monitor import read_int
from env.sequences import play, read_item, write_item
from model.burst import Ax


class TargetComparison:
    """Holds a test's comparisons with the requirement's targets until the end-of-test checks
    have passed, and then raises a miss as TargetMissed. Every other check of the test fails
    it with an ordinary assertion."""

    def check_target(self, met, message):
        if not met:
            self.targets_missed = getattr(self, "targets_missed", []) + [message]

    def report(self, env):
        super().report(env)
        if getattr(self, "targets_missed", None):
            raise TargetMissed("; ".join(self.targets_missed))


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


def model_debt(env, channel, cycle):
    """Refresh debt in per-bank credits from the device model's view: whole tREFIpb
    intervals since initialization less the REFPB commands issued up to `cycle`. A REFAB
    after the one of the initialization sequence pays 16 credits."""
    device = env.devices[channel]
    refpb = 0
    refab = 0
    for when, _, cmd in env.commands[channel]:
        if when > cycle:
            break
        if cmd.name == "REFPB":
            refpb += 1
        elif cmd.name == "REFAB":
            refab += 1
    return floor(device.intervals(cycle)) - refpb - 16 * max(refab - 1, 0)


def command_figures(log, start, end):
    """ACTs, CAS, ACTs whose row was closed again before any CAS, read-write turnarounds and
    refreshes in [start, end) of a channel's command log. An ACT counts as closed unused when
    a PRE of its bank or a PREA follows it before any RD or WR to the bank."""
    acts = cas = unused = turnarounds = refreshes = 0
    used = [True] * 16
    last = None
    for cycle, _, cmd in log:
        name = cmd.name
        counting = start <= cycle < end
        closes = []
        if name == "ACT":
            used[cmd.bank] = False
            acts += counting
            continue
        if name in ("RD", "WR"):
            used[cmd.bank] = True
            if counting:
                cas += 1
                turnarounds += last is not None and last != name
            last = name
        elif name == "PRE":
            closes = [cmd.bank]
        elif name == "PREA":
            closes = range(16)
        if name in ("REFPB", "REFAB"):
            refreshes += counting
        for bank in closes:
            if not used[bank]:
                unused += counting
                used[bank] = True
    return {"acts": acts, "cas": cas, "acts_closed_unused": unused,
            "turnarounds": turnarounds, "refreshes": refreshes}


class PortSampler:
    """Counts, per port and cycle, whether the master offers an AR or an AW and whether the
    controller holds an offered AR or AW off."""

    def __init__(self, env):
        self.env = env
        self.ports = env.settings.num_ports
        self.counting = False
        self.cycles = 0
        self.offered = [0] * self.ports
        self.held = [0] * self.ports

    async def run(self):
        dut = self.env.dut
        while True:
            await FallingEdge(dut.clk_i)
            if not self.counting:
                continue
            self.cycles += 1
            valid = read_int(dut.arvalid) | (read_int(dut.awvalid) << self.ports)
            ready = read_int(dut.arready) | (read_int(dut.awready) << self.ports)
            for port in range(self.ports):
                mask = (1 << port) | (1 << (port + self.ports))
                self.offered[port] += bool(valid & mask)
                self.held[port] += bool(valid & ~ready & mask)

    def shares(self, counts):
        return [round(count / self.cycles, 4) for count in counts]


@pyuvm.test()
class TargetIdleLatency(TargetComparison, YdmTest):
    """Idle reads to closed banks that are not being refreshed, with refresh running: AR
    handshake to the first R beat at most RL + 14 cycles in every sample. A sample in which
    a per-bank refresh at its postpone limit issues between the handshake and the first
    beat is reported on its own and held to RL + 14 + tPBR2PBR + tRFCpb. A maintenance
    command in the cycle of the handshake is recorded with the sample but earns no
    allowance, because the target names none.

    The known shortfall is a REFPB of another bank issued in the cycle of the handshake, at
    most `listed_worst` cycles. A late sample without it, or a later one, fails the test
    outright."""

    max_cycles = 60_000
    samples = 32
    listed_worst = 29

    async def body(self):
        env = self.env
        timing = self.cfg.timing[self.cfg.init_point]
        target = timing.rl + 14
        limit = self.cfg.postpone_limit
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

        normal = []
        at_limit = []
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
            log = env.commands[channel]
            refreshes = [(cycle, str(cmd), model_debt(env, channel, cycle - 1))
                         for cycle, _, cmd in log
                         if ar <= cycle <= first and cmd.name in ("REFPB", "REFAB")]
            same_cycle = [str(cmd) for cycle, _, cmd in log if cycle == ar
                          and cmd.name in ("REFPB", "REFAB", "PREA", "MRR", "MPC")]
            other_refpb = any(cycle == ar and cmd.name == "REFPB" and cmd.bank != bank
                              for cycle, _, cmd in log)
            detail = {"latency": first - ar, "channel": channel, "bank": bank,
                      "refreshes": refreshes, "maintenance_in_ar_cycle": same_cycle,
                      "other_refpb_in_ar_cycle": other_refpb,
                      "commands": [f"{cycle - ar:+d} {cmd}" for cycle, _, cmd in log
                                   if ar - 8 <= cycle <= first]}
            if any(debt >= limit for _, _, debt in refreshes):
                at_limit.append(detail)
            else:
                normal.append(detail)

        latencies = [d["latency"] for d in normal]
        late = [d for d in normal if d["latency"] > target]
        # per-bank refresh at the postpone limit may add tPBR2PBR + tRFCpb
        limit_target = target + timing.t_pbr2pbr + timing.t_rfcpb
        late_at_limit = [d for d in at_limit if d["latency"] > limit_target]
        env.record("test_target_idle_latency", latency_max=max(latencies),
                   latency_min=min(latencies), samples=len(normal), skipped=skipped,
                   target=target, rl=timing.rl, build=self.build, late=late,
                   refresh_at_limit=at_limit, limit_target=limit_target, details=normal)
        self.logger.info(f"idle read latency {min(latencies)} to {max(latencies)} cycles in "
                         f"{len(normal)} samples, target {target}; {len(at_limit)} samples "
                         f"met a refresh at its postpone limit, {skipped} skipped")
        for detail in at_limit:
            self.logger.info(f"refresh at the postpone limit: {detail}")
        assert len(normal) >= self.samples // 2, f"only {len(normal)} valid samples"
        assert not late_at_limit, f"{len(late_at_limit)} samples with a refresh at the " \
                                  f"postpone limit above {limit_target} cycles, first " \
                                  f"{late_at_limit[0]}"
        unlisted = [d for d in late if not d["other_refpb_in_ar_cycle"]]
        assert not unlisted, f"{len(unlisted)} samples above RL + 14 = {target} cycles with no " \
                             f"REFPB of another bank in the cycle of the AR handshake, first " \
                             f"{unlisted[0]}"
        over = [d for d in late if d["latency"] > self.listed_worst]
        assert not over, f"{len(over)} samples above the listed worst of {self.listed_worst} " \
                         f"cycles, first {over[0]}"
        self.check_target(not late, f"{len(late)} of {len(normal)} samples above RL + 14 = "
                                    f"{target} cycles, at most {max(latencies)} cycles, first "
                                    f"{late[0] if late else None}")


# bank groups on the lowest piece address bits, so that sequential pieces alternate bank
# groups and are spaced by tCCD_S rather than tCCD_L
STREAM_MAP = {"MAP_BANK": {"bg_pos0": 0, "bg_pos1": 1, "ba_pos0": 8, "ba_pos1": 9},
              "MAP_ROWCOL": {"col_pos": 2, "row_pos": 12}}


@pyuvm.test()
class TargetSequential(TargetComparison, YdmTest):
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
        self.check_target(utilization >= 0.90, f"utilization {utilization:.4f}, target 0.90")


@pyuvm.test()
class TargetRandom(TargetComparison, YdmTest):
    """Six ports, uniform random 64-byte accesses over every bank of every channel, two
    reads per write: data-bus utilization of every channel at least 65% at the top point,
    with the scheduler settings that the specification recommends for bandwidth.

    Beside utilization the test reports the share of ACT opportunities used (ACTs issued
    against the most that tRRD and tFAW allow in the window) and shows that the stimulus
    does not hold the rate down: every master must offer an AR or an AW in nearly every
    cycle of the window, and the share of cycles in which the controller holds it off is
    reported with the queue occupancy.

    No channel may fall below `listed_worst`, the lowest figure listed with the known
    shortfall."""

    max_cycles = 80_000
    window = 20_000
    warmup = 2_000
    listed_worst = 0.6067
    outstanding = 128
    offered_floor = 0.95
    # the settings that the specification recommends for bandwidth (large build)
    recommended = {"SCHED_AGE": {"age_cap": 2048},
                   "SCHED_WM": {"wr_high_wm": 46, "wr_low_wm": 30, "min_batch": 8},
                   "SCHED_PAGE": {"page_policy": 2, "fast_act_en": 1}}

    def settings(self):
        settings = super().settings()
        for register, values in self.recommended.items():
            settings.fields.setdefault(register, {}).update(values)
        return settings

    def programmed(self):
        return ", ".join(f"{register}.{name.upper()} {value}"
                         for register, values in self.recommended.items()
                         for name, value in values.items())

    async def body(self):
        env = self.env
        amap = self.cfg.address_map()
        size = amap.mem_size_mb << 20
        timing = self.cfg.timing[self.cfg.init_point]
        self.running = True

        def stream(rng):
            index = 0
            while self.running:
                ax = Ax(id=index % 16, addr=rng.randrange(size // 64) * 64, len=1, size=5)
                yield write_item(rng, ax) if index % 3 == 2 else read_item(ax)
                index += 1
        per_port = {}
        for port in range(self.cfg.num_ports):
            env.agent(port).driver.limit = self.outstanding
            per_port[port] = stream(random.Random(self.rng.random()))
        sampler = PortSampler(env)
        sampling = cocotb.start_soon(sampler.run())
        traffic = cocotb.start_soon(play(env, per_port))
        await env.clocks(self.warmup)
        window = Window(env)
        _, counters_start = await env.snapshot_counters()
        start = window.take()
        sampler.counting = True
        await env.clocks(self.window)
        sampler.counting = False
        _, counters_end = await env.snapshot_counters()
        end = window.take()
        utilization = Window.utilization(start, end)
        counted = counter_utilization(counters_start, counters_end)
        self.running = False
        await traffic
        sampling.cancel()

        # act opportunities from the device command logs
        cycles = end[0] - start[0]
        most = cycles * min(1 / timing.t_rrd, 4 / timing.t_faw)
        channels = []
        for channel, log in enumerate(env.commands):
            names = [cmd.name for cycle, _, cmd in log if start[0] <= cycle < end[0]]
            before, after = counters_start[channel], counters_end[channel]
            span = after["cycles"] - before["cycles"]
            logged = command_figures(log, start[0], end[0])
            channels.append({
                "channel": channel, "utilization": round(utilization[channel], 4),
                "act_share": round(names.count("ACT") / most, 4), **logged,
                "rdq_mean": round((after["rdq_occ_acc"] - before["rdq_occ_acc"]) / span, 1),
                "wrq_mean": round((after["wrq_occ_acc"] - before["wrq_occ_acc"]) / span, 1),
                "counter_turnarounds": after["turnarounds"] - before["turnarounds"]})
        offered = sampler.shares(sampler.offered)
        held = sampler.shares(sampler.held)
        env.record("test_target_random", utilization=[round(u, 4) for u in utilization],
                   counter_utilization=[round(u, 4) for u in counted],
                   act_share=[c["act_share"] for c in channels], channels=channels,
                   cycles=cycles, act_most=round(most, 1), offered=offered, held_off=held,
                   outstanding_limit=self.outstanding, programmed=self.programmed(),
                   target=0.65, build=self.build, t_rrd=timing.t_rrd, t_faw=timing.t_faw)
        self.logger.info(f"random utilization per channel {utilization}, target 0.65, "
                         f"registers: {self.programmed()}")
        for figure in channels:
            self.logger.info(
                f"channel {figure['channel']}: utilization {figure['utilization']}, "
                f"{figure['acts']} ACT, {figure['cas']} CAS, {figure['acts_closed_unused']} "
                f"ACT closed before any CAS, {figure['turnarounds']} turnarounds, "
                f"{figure['refreshes']} refreshes")
        self.logger.info(f"ACT opportunities used {[c['act_share'] for c in channels]}")
        self.logger.info(f"AR or AW offered {offered}, held off {held}")
        self.logger.info(f"channels {channels}")
        assert min(offered) >= self.offered_floor, \
            f"stimulus offered an AR or AW in only {offered} of the window cycles"
        assert min(utilization) >= self.listed_worst, \
            f"utilization {utilization}, below the listed worst of {self.listed_worst}"
        self.check_target(min(utilization) >= 0.65,
                     f"utilization {[round(u, 4) for u in utilization]}, target 0.65 per channel")
