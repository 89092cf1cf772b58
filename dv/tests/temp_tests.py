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
    """TEMP_INTERVAL of 8 cycles, shorter than the data return of an MRR, so most
    temperature reads are issued while the data of the one before is in flight and skip it.
    A read that waits behind a refresh or traffic keeps its data. Every read returns a value
    that asks for a derating shift of 1, so the derated rate must apply from the first read
    that keeps its data: at least three quarters of the derated credits and at most those
    credits plus the postpone and pull-in limits. The device model checks every bank
    against the derated window. The test does not tell a skipped value from a kept one,
    because every read returns the same value."""

    max_cycles = 30_000
    interval = 8
    phase = 8000
    postpone = 8
    pullin = 2
    value = 0xE5

    def settings(self):
        settings = super().settings()
        settings.fields["REF_CTRL"] = {"enable": 1, "per_bank": 1, "temp_enable": 1,
                                       "postpone_limit": self.postpone,
                                       "pullin_limit": self.pullin}
        settings.fields["REF_TEMP"] = {"temp_interval": self.interval}
        settings.fields["REF_TEMP_MR"] = {"temp_mr_addr": 4, "temp_mask": 0xE0,
                                          "temp_shift": 5}
        settings.fields["REF_DERATE"] = {"derate7": 1}
        return settings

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
            device.set_temperature(self.value, 1)
        traffic = cocotb.start_soon(play(env, {p: stream(random.Random(self.rng.random()))
                                               for p in range(self.cfg.num_ports)}))
        await env.clocks(self.phase)
        end = env.cycle
        self.running = False
        await traffic

        data_return = timing.rl + 1
        figures = []
        for channel, log in enumerate(env.commands):
            reads = [c for c, _, cmd in log if cmd.name == "MRR" and cmd.mr_addr == temp_mr]
            gaps = spacings(reads)
            overlapped = sum(1 for gap in gaps if gap < data_return)
            assert reads and overlapped >= len(gaps) // 2, \
                f"channel {channel}: {overlapped} of {len(gaps)} temperature reads issued " \
                f"within the data return ({data_return} cycles) of the one before"
            # the first read that keeps its data is the first with no read close behind it
            kept = next(c for c, gap in zip(reads, gaps + [None])
                        if gap is None or gap >= data_return)
            settled = kept + data_return
            count = sum(1 for c, _, cmd in log if cmd.name == "REFPB" and settled <= c < end)
            credits = (end - settled) * 32 / timing.t_refi
            figures.append({"channel": channel, "temp_reads": len(reads),
                            "overlapped": overlapped, "first_kept": kept, "refpb": count,
                            "credits": round(credits, 1)})
            assert 0.75 * credits <= count <= credits + self.postpone + self.pullin + 2, \
                f"channel {channel}: {count} REFPB from cycle {settled}, derated credits " \
                f"{credits:.1f}"
        env.record("test_temp_reads_overlap", build=self.build, channels=figures)
        self.logger.info(f"overlapping temperature reads: {figures}")
