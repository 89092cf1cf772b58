import random

import cocotb
import pyuvm

from env.base_test import YdmTest
from env.config import load_programs
from env.sequences import Traffic, play
from model.refresh_debt import temperature_wait

from feature_tests import RefreshAudit, after_init, spacings


# timing parameters of WAIT_T, by the name the sequence table uses
WAIT_PARAMETERS = {"MRW": "t_mrw", "MRR": "t_mrr", "MRD": "t_mrd", "RP": "t_rp",
                   "RPAB": "t_rpab", "RFCPB": "t_rfcpb", "RFCAB": "t_rfcab", "XP": "t_xp",
                   "CKE": "t_cke", "XSR": "t_xsr", "SR": "t_sr", "RCD": "t_rcd",
                   "PPD": "t_ppd"}


def sequence_cycles(name, timing):
    """Cycles for which sequence `name` of the test programs owns the command bus: one to
    start it, and one per instruction plus its wait."""
    programs, _ = load_programs()
    total = 1
    for instruction in programs[name]:
        wait = instruction.get("wait", 0)
        if instruction["op"] == "WAIT_T":
            wait = getattr(timing, WAIT_PARAMETERS[instruction["param"]])
        total += 1 + wait
    return total


def uncounted_spans(log, timing):
    """(start, end) of the cycles that the wait of a temperature read or calibration
    command does not count in a channel: everything up to the end of the initialization
    sequence, which ends tRFCab after its REFAB with two more instructions, and the
    power-down entry and exit sequences, each of which starts at the latest in the cycle
    before its command."""
    lengths = {"PDE": sequence_cycles("pde", timing), "PDX": sequence_cycles("pdx", timing)}
    init_end = next(cycle for cycle, _, cmd in log if cmd.name == "REFAB") + timing.t_rfcab + 3
    return [(0, init_end)] + [(cycle - 1, cycle - 1 + lengths[cmd.name])
                              for cycle, _, cmd in log if cmd.name in lengths]


def overlap(spans, start, end):
    return sum(max(0, min(end, b) - max(start, a)) for a, b in spans)


def periodic_wait_problems(cycles, interval, wait, spans, refreshes):
    """Why the issue cycles of a periodic temperature read or calibration command break
    the specification's rule, as a list of texts.

    The commands fall due every `interval` cycles from a fixed start, and each is issued
    within `wait` (D_temp) cycles of falling due, not counting the cycles of `spans`. So
    consecutive commands are at least the interval less the wait and at most the interval
    plus the wait apart, with the uncounted cycles added, one start must fit every command,
    and from the latest start that fits, at most one refresh is issued between a due cycle
    and its command."""
    problems = []
    for index, (earlier, later) in enumerate(zip(cycles, cycles[1:])):
        gap = later - earlier
        longest = interval + wait + overlap(spans, earlier, later)
        shortest = interval - wait - overlap(spans, earlier - interval, earlier)
        if not shortest <= gap <= longest:
            problems.append(f"cycles {earlier} and {later} are {gap} apart, allowed "
                            f"{shortest} to {longest}")
    if not cycles:
        return problems
    latest = min(c - n * interval for n, c in enumerate(cycles))
    earliest = max(c - n * interval - wait - overlap(spans, c - wait - interval, c)
                   for n, c in enumerate(cycles))
    if earliest > latest:
        problems.append(f"no due cycles {interval} apart fit every command: the start must "
                        f"be at least {earliest} and at most {latest}")
    for n, cycle in enumerate(cycles):
        due = latest + n * interval
        behind = [c for c in refreshes if due <= c < cycle]
        if len(behind) > 1:
            problems.append(f"the command in cycle {cycle}, due by cycle {due} at the "
                            f"latest, waited behind {len(behind)} refreshes in cycles "
                            f"{behind[:4]}")
    return problems


def credits_paid(debt, start, end):
    """Credits that the refreshes in [start, end) paid off the counted debt. A REFAB pays
    sixteen only as far as the pull-in limit allows."""
    paid = 0
    previous = None
    for cycle, value in debt.history:
        if previous is not None and start <= cycle < end and value < previous:
            paid += previous - value
        previous = value
    return paid


@pyuvm.test()
class TempDerateSteps(YdmTest):
    """The temperature read by the periodic MRR falls back after each rise, so the derating
    shift steps down as well as up, and a change of value that keeps the table's shift
    leaves the rate alone. The index is bits 7:5 of the value (TEMP_MASK 0xE0, TEMP_SHIFT
    5). Traffic comes in bursts with idle gaps long enough for power-down, so reads fall due
    in power-down and must wake the channel, and periodic calibration runs beside them.

    Temperature reads and calibration commands are held to the specification's spacing,
    TEMP_INTERVAL or CAL_INTERVAL plus or minus D_temp of the active set, with the cycles of
    the power-down entry and exit sequences added, power-downs included, and each waits
    behind at most one refresh. From one interval after the first MRR of a phase, the
    refreshes of the phase pay at least three quarters of its derated credits, and after a
    step down at most its credits plus the postpone and pull-in limits, so a rate kept from
    the hotter phase is caught. The device model checks every bank against the derated window, and no
    channel runs ahead of its credits by more than the pull-in limit."""

    max_cycles = 60_000
    interval = 700
    calibration = 1100
    postpone = 8
    pullin = 2
    # (mode register value, cycles); index = value >> 5
    schedule = [(0xA0, 6000), (0x7F, 4000), (0x40, 6000), (0xFF, 5000), (0x1F, 6000)]
    derate = {0: 0, 1: 0, 2: 0, 3: 1, 4: 1, 5: 1, 6: 1, 7: 1}

    def settings(self):
        settings = super().settings()
        settings.fields["REF_CTRL"] = {"enable": 1, "per_bank": 1, "temp_enable": 1,
                                       "cal_enable": 1, "postpone_limit": self.postpone,
                                       "pullin_limit": self.pullin}
        settings.fields["REF_TEMP"] = {"temp_interval": self.interval}
        settings.fields["REF_TEMP_MR"] = {"temp_mr_addr": 4, "temp_mask": 0xE0,
                                          "temp_shift": 5}
        settings.fields["REF_DERATE"] = {f"derate{i}": s for i, s in self.derate.items()}
        settings.fields["REF_CAL"] = {"cal_interval": self.calibration,
                                      "cal_seq_entry": settings.program.entry["calibration"]}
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
        wait = temperature_wait(timing)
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
        problems = []
        for channel, log in enumerate(env.commands):
            commands = after_init(log)
            reads = [c for c, _, cmd in commands if cmd.name == "MRR" and cmd.mr_addr == temp_mr]
            calibrations = [c for c, _, cmd in commands if cmd.name == "MPC"]
            power_downs = [c for c, _, cmd in commands if cmd.name == "PDE"]
            refreshes = [c for c, _, cmd in commands if cmd.name in ("REFPB", "REFAB")]
            debt = env.debts[channel]
            all_bank = [(c, debt.at(c - 1)) for c, _, cmd in commands if cmd.name == "REFAB"]
            spans = uncounted_spans(log, timing)
            assert len(reads) >= 3, f"channel {channel}: {len(reads)} temperature reads"
            assert len(calibrations) >= 3, f"channel {channel}: {len(calibrations)} calibrations"
            across = sum(1 for a, b in zip(reads, reads[1:])
                         if any(a < c < b for c in power_downs))
            for name, cycles, interval in (("temperature reads", reads, self.interval),
                                           ("calibrations", calibrations, self.calibration)):
                problems += [f"channel {channel} {name}: {text}" for text in
                             periodic_wait_problems(cycles, interval, wait, spans, refreshes)]

            rates = []
            previous_shift = None
            for start, end, value, shift in phases:
                first = next((c for c in reads if c >= start), end)
                settled = first + self.interval
                count = sum(1 for c, _, cmd in log
                            if cmd.name == "REFPB" and settled <= c < end)
                paid = credits_paid(debt, settled, end)
                span = max(end - settled, 0)
                credits = span * (16 << shift) / timing.t_refi
                step_down = previous_shift is not None and shift < previous_shift
                rates.append({"value": value, "shift": shift, "cycles": span, "refpb": count,
                              "paid": paid, "credits": round(credits, 1),
                              "step_down": step_down})
                previous_shift = shift
                if paid < 0.75 * credits:
                    problems.append(f"channel {channel}: {paid} credits paid ({count} REFPB) at "
                                    f"shift {shift} over {span} cycles, credits {credits:.1f}")
                if step_down and paid > credits + self.postpone + self.pullin + 2:
                    problems.append(f"channel {channel}: {paid} credits paid after the shift "
                                    f"stepped down to {shift}, credits {credits:.1f}")
            figures.append({"channel": channel, "temp_reads": len(reads),
                            "read_gaps": spacings(reads), "calibrations": len(calibrations),
                            "calibration_gaps": spacings(calibrations),
                            "power_downs": len(power_downs),
                            "read_gaps_across_power_down": across,
                            "refab_with_debt_before": all_bank,
                            "phases": rates})
        env.record("test_temp_derate_steps", build=self.build, d_temp=wait,
                   temp_interval=self.interval, cal_interval=self.calibration,
                   channels=figures, most_ahead=audit.worst, problems=problems)
        self.logger.info(f"derating steps: {figures}")
        assert not problems, f"{len(problems)} problems, first: {problems[0]}"
        assert any(f["read_gaps_across_power_down"] for f in figures), \
            "precondition: no power-down between two temperature reads"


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
