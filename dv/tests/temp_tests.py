import random

import cocotb
import pyuvm

from env.base_test import YdmTest
from env.sequences import Traffic, play

from feature_tests import PERIODIC_DELAY, RefreshAudit, spacings


@pyuvm.test()
class TempDerateSteps(YdmTest):
    """The temperature read by the periodic MRR falls back after each rise, so the derating
    shift steps down as well as up, and a change of value that keeps the table's shift
    leaves the rate alone. The index is bits 7:5 of the value (TEMP_MASK 0xE0, TEMP_SHIFT
    5). Traffic comes in bursts with idle gaps long enough for power-down.

    Temperature MRRs with no power-down between them are TEMP_INTERVAL apart within 200
    cycles. From one
    interval after the first MRR of a phase, the phase issues at least three quarters of
    its derated REFPB credits, and after a step down at most its credits plus the postpone
    and pull-in limits, so a rate kept from the hotter phase is caught. The device model
    checks every bank against the derated window, and no channel runs ahead of its credits
    by more than the pull-in limit."""

    max_cycles = 60_000
    interval = 700
    postpone = 8
    pullin = 2
    # (mode register value, cycles); index = value >> 5
    schedule = [(0xA0, 6000), (0x7F, 4000), (0x40, 6000), (0xFF, 5000), (0x1F, 6000)]
    derate = {0: 0, 1: 0, 2: 0, 3: 1, 4: 1, 5: 1, 6: 1, 7: 1}

    def settings(self):
        settings = super().settings()
        settings.fields["REF_CTRL"] = {"enable": 1, "per_bank": 1, "temp_enable": 1,
                                       "postpone_limit": self.postpone,
                                       "pullin_limit": self.pullin}
        settings.fields["REF_TEMP"] = {"temp_interval": self.interval}
        settings.fields["REF_TEMP_MR"] = {"temp_mr_addr": 4, "temp_mask": 0xE0,
                                          "temp_shift": 5}
        settings.fields["REF_DERATE"] = {f"derate{i}": s for i, s in self.derate.items()}
        settings.fields["POWER_CTRL"] = {"pd_enable": 1, "sr_enable": 0}
        settings.fields["POWER_PD_IDLE"] = {"pd_idle": 64}
        return settings

    def shift_of(self, value):
        return self.derate[(value & 0xE0) >> 5]

    async def bursts(self, rng):
        blocks = self.blocks(48)
        traffic = Traffic(rng, blocks, ids=4, read_share=0.6, lengths=(1, 2))
        while self.running:
            await play(self.env, {p: traffic.items(10) for p in range(self.cfg.num_ports)})
            await self.env.clocks(rng.randrange(300, 700))

    async def body(self):
        env = self.env
        timing = self.cfg.timing[self.cfg.init_point]
        audit = RefreshAudit(env, slack=2)
        self.running = True
        traffic = cocotb.start_soon(self.bursts(random.Random(self.rng.random())))

        phases = []
        for value, cycles in self.schedule:
            shift = self.shift_of(value)
            for device in env.devices:
                device.set_temperature(value, shift)
            start = env.cycle
            await env.clocks(cycles)
            phases.append((start, env.cycle, value, shift))
        self.running = False
        await traffic

        temp_mr = self.cfg.field_value("REF_TEMP_MR", "temp_mr_addr")
        figures = []
        for channel, log in enumerate(env.commands):
            reads = [c for c, _, cmd in log if cmd.name == "MRR" and cmd.mr_addr == temp_mr]
            power_downs = [c for c, _, cmd in log if cmd.name == "PDE"]
            assert len(reads) >= 3, f"channel {channel}: {len(reads)} temperature reads"
            # the specification does not say what becomes of a read that falls due in
            # power-down, so spacings across a power-down are only recorded
            for earlier, later in zip(reads, reads[1:]):
                gap = later - earlier
                if not any(earlier < c < later for c in power_downs):
                    assert abs(gap - self.interval) <= PERIODIC_DELAY, \
                        f"channel {channel}: temperature reads in cycles {earlier} and " \
                        f"{later} with no power-down between, interval {self.interval}"

            rates = []
            previous_shift = None
            for start, end, value, shift in phases:
                first = next((c for c in reads if c >= start), end)
                settled = first + self.interval
                count = sum(1 for c, _, cmd in log
                            if cmd.name == "REFPB" and settled <= c < end)
                span = max(end - settled, 0)
                credits = span * (16 << shift) / timing.t_refi
                step_down = previous_shift is not None and shift < previous_shift
                rates.append({"value": value, "shift": shift, "cycles": span, "refpb": count,
                              "credits": round(credits, 1), "step_down": step_down})
                previous_shift = shift
                assert count >= 0.75 * credits, \
                    f"channel {channel}: {count} REFPB at shift {shift} over {span} cycles, " \
                    f"credits {credits:.1f}"
                if step_down:
                    assert count <= credits + self.postpone + self.pullin + 2, \
                        f"channel {channel}: {count} REFPB after the shift stepped down to " \
                        f"{shift}, credits {credits:.1f}"
            figures.append({"channel": channel, "temp_reads": len(reads),
                            "gaps": spacings(reads), "power_downs": len(power_downs),
                            "phases": rates})
        env.record("test_temp_derate_steps", build=self.build, channels=figures,
                   most_ahead=audit.worst)
        self.logger.info(f"derating steps: {figures}")
        assert any(f["power_downs"] for f in figures), "no power-down between the bursts"


@pyuvm.test()
class TempReadsOverlap(YdmTest):
    """TEMP_INTERVAL shorter than the data return of an MRR, so every temperature read is
    issued while the data of the one before it is in flight and skips that data. The value
    read asks for a derating shift of 1, but no read keeps its data, so the refresh rate
    stays at the base rate: at most the base credits plus the postpone and pull-in limits.
    TEMP_INTERVAL is then raised above the data return, the last read keeps its data, and
    the derated rate applies: at least three quarters of the derated credits."""

    max_cycles = 40_000
    short = 8
    long = 1500
    phase = 6000
    postpone = 8
    pullin = 2
    value = 0xE5

    def settings(self):
        settings = super().settings()
        settings.fields["REF_CTRL"] = {"enable": 1, "per_bank": 1, "temp_enable": 1,
                                       "postpone_limit": self.postpone,
                                       "pullin_limit": self.pullin}
        settings.fields["REF_TEMP"] = {"temp_interval": self.short}
        settings.fields["REF_TEMP_MR"] = {"temp_mr_addr": 4, "temp_mask": 0xE0,
                                          "temp_shift": 5}
        settings.fields["REF_DERATE"] = {"derate7": 1}
        return settings

    def refpb(self, channel, start, end):
        return sum(1 for c, _, cmd in self.env.commands[channel]
                   if cmd.name == "REFPB" and start <= c < end)

    async def body(self):
        env = self.env
        timing = self.cfg.timing[self.cfg.init_point]
        temp_mr = self.cfg.field_value("REF_TEMP_MR", "temp_mr_addr")
        blocks = self.blocks(48)
        self.running = True

        def stream(rng):
            traffic = Traffic(rng, blocks, ids=4, read_share=0.6, lengths=(1, 2))
            while self.running:
                yield traffic.item()
        for device in env.devices:
            device.set_temperature(self.value, 0)
        traffic = cocotb.start_soon(play(env, {p: stream(random.Random(self.rng.random()))
                                               for p in range(self.cfg.num_ports)}))

        # overlapping reads
        start = env.cycle
        await env.clocks(self.phase)
        overlapped = env.cycle
        credits = (overlapped - start) * 16 / timing.t_refi
        for channel, log in enumerate(env.commands):
            reads = [c for c, _, cmd in log
                     if cmd.name == "MRR" and cmd.mr_addr == temp_mr and start <= c]
            gaps = spacings(reads)
            data_return = timing.rl + 1
            assert reads and max(gaps) < data_return, \
                f"channel {channel}: temperature reads {len(reads)}, largest spacing " \
                f"{max(gaps) if gaps else None}, data return {data_return} cycles"
            count = self.refpb(channel, start, overlapped)
            assert count <= credits + self.postpone + self.pullin + 2, \
                f"channel {channel}: {count} REFPB while every temperature read skipped the " \
                f"data of the one before, base credits {credits:.1f}"

        # reads apart, the last one keeps its data
        for device in env.devices:
            device.set_temperature(self.value, 1)
        await env.apb.write("REF_TEMP", self.cfg.regmap["REF_TEMP"].pack(
            temp_interval=self.long))
        changed = env.cycle
        await env.clocks(self.long + self.phase)
        end = env.cycle
        self.running = False
        await traffic
        settled = changed + self.long
        derated = (end - settled) * 32 / timing.t_refi
        for channel in range(self.cfg.num_channels):
            count = self.refpb(channel, settled, end)
            assert count >= 0.75 * derated, \
                f"channel {channel}: {count} REFPB after the reads moved apart, derated " \
                f"credits {derated:.1f}"
        env.record("test_temp_reads_overlap", build=self.build, base_credits=credits,
                   derated_credits=derated,
                   refpb=[[self.refpb(c, start, overlapped), self.refpb(c, settled, end)]
                          for c in range(self.cfg.num_channels)])
