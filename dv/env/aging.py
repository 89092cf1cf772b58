"""The specification's aging bound (Scheduler, "Aging bound"), held for every request.

Every read must send its first R beat within (n + 1) * R + S + X cycles of its AR handshake,
and every write must have B valid within 4 * (AGE_LIMIT + 2 * NUM_PORTS + D + 8) + 4 + S + X
cycles of the later of its AW handshake and its last W beat. The terms come from the
settings written over APB, the timing sets the device models have run, the port handshakes
and the PHY command logs. Where a term cannot be seen exactly it is taken at its largest:
a setting at the largest value it held during the wait, a timing value at the largest of
the sets in use, S as the sum over every channel, and a PHY update or retraining hold from
the rise of its request to the fall of its acknowledge. The specification counts a hold
from the cycle in which the request is taken, which the ports do not show, so the cycles
of the drain before the acknowledge, and any wait before the request is taken, are
counted too.

With inline ECC on, B becomes B_E, RL + 16 becomes RL + 17, the quotas must leave the fill
reserve free for L to be 0, and every write, partial or not, is allowed the wait for a fill
reserve line and a read queue entry."""

from bisect import bisect_left, bisect_right
from dataclasses import dataclass, field
from types import SimpleNamespace

from common.ydm_regmap import OPS
from env.config import load_programs
from env.latency import ANY_R_STALLED, VALID
from env.monitor import read_int
from model.burst import pieces, slverr
from model.refresh_debt import urgent_threshold

RETURN_LINES = 64
STAGING_LINES = 4

# cycles allowed from the last instruction of a switch to the fall of SWITCH_BUSY
SWITCH_END_SLACK = 8

TIMING_PARAMS = {"MRW": "t_mrw", "MRR": "t_mrr", "MRD": "t_mrd", "RP": "t_rp",
                 "RPAB": "t_rpab", "RFCPB": "t_rfcpb", "RFCAB": "t_rfcab", "XP": "t_xp",
                 "CKE": "t_cke", "XSR": "t_xsr", "SR": "t_sr", "RCD": "t_rcd",
                 "PPD": "t_ppd"}


class AgingBoundError(AssertionError):
    pass


class Spans:
    """Sorted, disjoint cycle ranges [start, end), with the overlap of any range."""

    def __init__(self, ranges=()):
        merged = []
        for start, end in sorted(ranges):
            if end <= start:
                continue
            if merged and start <= merged[-1][1]:
                merged[-1][1] = max(merged[-1][1], end)
            else:
                merged.append([start, end])
        self.starts = [start for start, _ in merged]
        self.ends = [end for _, end in merged]
        self.prefix = [0]
        for start, end in merged:
            self.prefix.append(self.prefix[-1] + end - start)

    def overlap(self, start, end):
        """Cycles of the spans in [start, end)."""
        if end <= start or not self.starts:
            return 0
        first = bisect_right(self.ends, start)
        last = bisect_left(self.starts, end)
        if first >= last:
            return 0
        total = self.prefix[last] - self.prefix[first]
        total -= max(0, start - self.starts[first])
        total -= max(0, self.ends[last - 1] - end)
        return total


class Points:
    """Cycles of single events, counted over any range."""

    def __init__(self, cycles=()):
        self.cycles = sorted(cycles)

    def count(self, start, end):
        return bisect_left(self.cycles, end) - bisect_left(self.cycles, start)


@dataclass
class RegisterLog:
    """Every APB write that took effect, so a setting can be followed over a test."""

    regmap: object
    writes: dict = field(default_factory=dict)

    def write(self, cycle, offset, data, strobe):
        register = self.regmap.by_offset.get(offset)
        if register is None:
            return
        history = self.writes.setdefault(offset, [(0, register.reset)])
        value = history[-1][1]
        for lane in range(4):
            if (strobe >> lane) & 1:
                value = (value & ~(0xFF << (8 * lane))) | (data & (0xFF << (8 * lane)))
        history.append((cycle, value))

    def held(self, name, field_name, start, end):
        """Values of a field over the cycles start to end."""
        found = []
        for cycle, value in self.values(name, field_name):
            if cycle <= start:
                found = [value]
            elif cycle <= end:
                found.append(value)
        return found

    def largest(self, name, field_name, start, end):
        return max(self.held(name, field_name, start, end))

    def smallest(self, name, field_name, start, end):
        return min(self.held(name, field_name, start, end))

    def values(self, name, field_name):
        register = self.regmap[name]
        history = self.writes.get(register.offset, [(0, register.reset)])
        return [(cycle, register.unpack(value)[field_name]) for cycle, value in history]


class PhyHolds:
    """Update and retraining holds of every channel, each from the rise of its request to the
    fall of its acknowledge, as the channel's PHY model keeps them. A request is kept from
    the cycle it rises to the cycle in which its acknowledge is seen low, and both cycles
    come from the model's own records, so it does not matter whether the model has stepped
    in the cycle of a sample. Requests that overlap make one hold."""

    def __init__(self, phys):
        self.phys = phys
        self.spans = [[] for _ in phys]
        self._open = [None] * len(phys)

    def sample(self):
        for channel, phy in enumerate(self.phys):
            start = self._open[channel]
            if phy._requests and start is None:
                self._open[channel] = min(state["request"] for state in phy._requests.values())
            elif not phy._requests and start is not None:
                # a request cleared by a controller reset has no fall
                falls = [entry["fall"] for entry in phy.grant_log if entry["request"] >= start]
                self.spans[channel].append((start, max(falls, default=phy.cycle)))
                self._open[channel] = None

    def of(self, channel, end):
        """Holds of `channel` as [start, end) ranges, one still open running to `end`."""
        spans = list(self.spans[channel])
        if self._open[channel] is not None:
            spans.append((self._open[channel], end))
        return spans


class AgingCheck:
    """Samples what the bound needs each cycle, and checks every request at the end."""

    def __init__(self, env):
        self.env = env
        settings = env.settings
        self.settings = settings
        dut = env.dut
        self.apb = [dut.apb_psel, dut.apb_penable, dut.apb_pready]
        self.apb_fields = (dut.apb_pwrite, dut.apb_paddr, dut.apb_pwdata, dut.apb_pstrb,
                           dut.apb_prdata, dut.apb_pslverr)
        self.registers = RegisterLog(settings.regmap)
        self.switch_offset = settings.regmap["CTRL"].offset
        self.status_offset = settings.regmap["STATUS"].offset
        self.switch_writes = []
        self.status_reads = []
        self.holds = PhyHolds(env.phys)
        self.timing_sets = []
        self.figures = {}
        self._terms = None

    # sampling

    def sample(self, cycle):
        if all(read_int(handle) for handle in self.apb):
            pwrite, paddr, pwdata, pstrb, prdata, pslverr = (read_int(h)
                                                             for h in self.apb_fields)
            offset = paddr & ~3
            if pwrite and not pslverr:
                self.registers.write(cycle, offset, pwdata, pstrb)
                if offset == self.switch_offset:
                    if self.settings.regmap["CTRL"].unpack(pwdata)["switch"]:
                        self.switch_writes.append(cycle)
            elif not pwrite and offset == self.status_offset:
                self.status_reads.append((cycle, prdata))

        self.holds.sample()

        for device in self.env.devices:
            if not any(device.t is seen for seen in self.timing_sets):
                self.timing_sets.append(device.t)

    # terms of the bound

    def _switch_spans(self, end_of_test):
        """Cycles from each APB write of CTRL.SWITCH to the fall of SWITCH_BUSY, taken as
        the first STATUS read after it with SWITCH_BUSY clear or the end of the switch
        program after the PHY frequency handshake, whichever comes first."""
        status = self.settings.regmap["STATUS"]
        tail = self._switch_tail()
        spans = []
        for start in self.switch_writes:
            ends = [end_of_test]
            for cycle, value in self.status_reads:
                if cycle > start and not status.unpack(value)["switch_busy"]:
                    ends.append(cycle)
                    break
            handshakes = []
            for phy in self.env.phys:
                handshakes += [entry["end"] for entry in phy.freq_log
                               if entry["request"] >= start and entry["end"] is not None][:1]
            if len(handshakes) == len(self.env.phys):
                ends.append(max(handshakes) + tail)
            spans.append((start, min(ends) + 1))
        return Spans(spans)

    def _switch_tail(self):
        """Cycles of the switch program after its frequency handshake, each instruction one
        cycle plus its wait, timing waits at the largest value in use."""
        _, wait_params = load_programs()
        names = {code: name for name, code in OPS.items()}
        program = self.settings.program
        tail = SWITCH_END_SLACK
        after = False
        for word in program.words[program.entry["switch"]:]:
            op = names.get(word >> 28)
            if after:
                wait = word & 0xFF
                if op == "WAIT_T":
                    param = wait_params[(word >> 8) & 0xFF]
                    wait = max(getattr(t, TIMING_PARAMS[param]) for t in self.timing_sets)
                tail += 1 + wait
            if op == "FREQ":
                after = True
            if op == "END":
                break
        return tail

    def _channel_terms(self, channel, end_of_test):
        """The S terms of one channel: the cycles in which a sequence owns the command bus or
        a PHY update or retraining request is pending or acknowledged, the forced refreshes
        with temperature reads and calibration commands, and the cycles in which the counted
        refresh debt is at the postpone limit."""
        env = self.env
        t = _largest_timing(self.timing_sets)
        log = env.commands[channel]
        paused = self.holds.of(channel, end_of_test + 1)

        # power-down and self-refresh from entry to the end of the exit
        entry = None
        for cycle, _, command in log:
            if command.name == "PDE":
                entry = cycle
            elif command.name == "SRE":
                entry = cycle - t.t_rpab - 2
            elif command.name == "PDX" and entry is not None:
                paused.append((entry, cycle + t.t_xp + 4))
                entry = None
            elif command.name == "SRX" and entry is not None:
                paused.append((entry, cycle + t.t_xsr + 4))
                entry = None
        if entry is not None:
            paused.append((entry, end_of_test + 1))

        # urgent refreshes from the counted debt, every refresh when there is no count
        limit = urgent_threshold(self.settings)
        debt = env.debts[channel] if channel < len(env.debts) else None
        per_bank = self.registers.values("REF_CTRL", "per_bank")
        forced = []
        history = debt.history if debt is not None else []
        mode = step = 0
        before = None
        for cycle, _, command in log:
            while mode + 1 < len(per_bank) and per_bank[mode + 1][0] <= cycle:
                mode += 1
            while step < len(history) and history[step][0] < cycle:
                before = history[step][1]
                step += 1
            if command.name in ("MRR", "MPC"):
                forced.append(cycle)
            elif command.name in ("REFPB", "REFAB"):
                fallback = command.name == "REFAB" and per_bank[mode][1]
                if debt is None or fallback or before is None or before >= limit - 1:
                    forced.append(cycle)
        requested = []
        if debt is not None:
            since = None
            for cycle, value in debt.history:
                if value >= limit - 1 and since is None:
                    since = cycle
                elif value < limit - 1 and since is not None:
                    requested.append((since, cycle + 1))
                    since = None
            if since is not None:
                requested.append((since, end_of_test + 1))
        return Spans(paused), Points(forced), Spans(requested), t.t_rpab + t.t_rfcab

    def stretch(self, terms, start, end):
        """S over the cycles after `start` up to `end`, summed over the channels."""
        total = 0
        for paused, forced, requested, cost in terms:
            total += paused.overlap(start + 1, end + 1)
            total += cost * forced.count(start + 1, end + 1)
            total += requested.overlap(start + 1, end + 1)
        return total

    def ecc_fill_lines(self, start, end):
        """Fill reserve lines while inline ECC is on during the wait, else None."""
        if not self.settings.ecc:
            return None
        if not self.registers.largest("ECC_CTRL", "ecc_en", start, end):
            return None
        return max(1, self.registers.largest("ECC_FILL", "fill_lines", start, end))

    def queue_constants(self, start, end):
        """B and D for a wait from `start` to `end`."""
        regmap = self.settings.regmap
        registers = self.registers
        age_cap = registers.largest("SCHED_AGE", "age_cap", start, end)
        batch = registers.largest("SCHED_WM", "min_batch", start, end)
        ecc_on = self.ecc_fill_lines(start, end) is not None
        bound = max(((batch + 3) * t.t_rc + t.t_rcd + t.wl + t.t_wr + t.t_rtw + t.t_wtr_l
                     + 4 * t.n + 16 + (t.rl + 3 * t.n + t.t_ccd_l + 8 if ecc_on else 0))
                    for t in self.timing_sets)
        depth = regmap.rdq_depth + regmap.wrq_depth
        return bound, age_cap + depth * (bound + 4)

    def piece_deadline(self, start, end):
        """Cycle by which a piece that arrived in its channel queue in `start` issues its RD or
        WR (D + S), with S counted up to `end`."""
        _, queue = self.queue_constants(start, end)
        now = self.env.cycle
        if self._terms is None or self._terms[0] != now:
            self._terms = (now, [self._channel_terms(channel, now)
                                 for channel in range(self.settings.num_channels)])
        return start + queue + self.stretch(self._terms[1], start, end)

    def constants(self, port, start, end):
        """D, R and the write bound's constant for a wait from `start` to `end`."""
        settings = self.settings
        registers = self.registers
        if registers.smallest(f"PORT{port}", "age_limit", start, end) == 0:
            return None
        age_limit = registers.largest(f"PORT{port}", "age_limit", start, end)
        bound, queue = self.queue_constants(start, end)
        read_latency = max(t.rl for t in self.timing_sets)
        ports = settings.num_ports
        quotas = [registers.largest(f"PORT{p}", "rb_quota", start, end) for p in range(ports)]
        lowest = [registers.smallest(f"PORT{p}", "rb_quota", start, end) for p in range(ports)]
        fill_lines = self.ecc_fill_lines(start, end)
        decode = 0 if fill_lines is None else 1
        if all(lowest) and sum(quotas) <= RETURN_LINES - (fill_lines or 0):
            lines = 0
        else:
            lines = queue + RETURN_LINES * (RETURN_LINES + ports)
        read = age_limit + 3 * ports + 2 * queue + lines + read_latency + 16 + decode
        write = STAGING_LINES * (age_limit + 2 * ports + queue + 8) + 4
        if fill_lines is not None:
            piece = max(t.n for t in self.timing_sets)
            write += 4 * (ports * (queue + read_latency + 2 * piece + 16) + queue)
        return {"B": bound, "D": queue, "R": read, "write": write, "L": lines}

    # the check

    def check(self):
        env = self.env
        end_of_test = env.cycle
        times = env.scoreboard.times
        terms = [self._channel_terms(channel, end_of_test)
                 for channel in range(self.settings.num_channels)]
        switches = self._switch_spans(end_of_test)
        late = []
        rows = {"read": [], "write": []}
        unbounded = 0

        for port_state in times.ports:
            reads = port_state.reads
            opened = [read.t_ar for read in reads]
            sizes = [_piece_count(read.ax) for read in reads]
            prefix = [0]
            for size in sizes:
                prefix.append(prefix[-1] + size)
            closed = sorted((read.t_last_r, size) for read, size in zip(reads, sizes)
                            if read.t_last_r is not None)
            closed_cycles = [cycle for cycle, _ in closed]
            closed_prefix = [0]
            for _, size in closed:
                closed_prefix.append(closed_prefix[-1] + size)
            for index, read in enumerate(reads):
                if read.dropped:
                    continue
                end = read.t_first_r if read.t_first_r is not None else end_of_test
                constants = self.constants(read.port, read.t_ar, end)
                if constants is None:
                    unbounded += 1
                    continue
                ahead = prefix[index] - closed_prefix[bisect_right(closed_cycles, read.t_ar)]
                stretch = self.stretch(terms, read.t_ar, end)
                if read.t_first_r is not None:
                    # the cycles of the first beat itself are not counted
                    extra = read.between(VALID) - 1
                    if constants["L"]:
                        extra += read.between(ANY_R_STALLED)
                else:
                    extra = 0
                extra += switches.overlap(read.t_ar + 1, end + 1)
                deadline = read.t_ar + (ahead + 1) * constants["R"] + stretch + extra
                rows["read"].append((read, deadline, ahead, stretch, extra))
                if read.t_first_r is None and end_of_test > deadline or \
                        read.t_first_r is not None and read.t_first_r > deadline:
                    late.append(("read", read, deadline, ahead, stretch, extra))

            for write in port_state.writes:
                if write.dropped:
                    continue
                start, _ = write.start
                if start is None:
                    continue
                end = write.t_b if write.t_b is not None else end_of_test
                constants = self.constants(write.port, start, end)
                if constants is None:
                    unbounded += 1
                    continue
                stretch = self.stretch(terms, start, end)
                extra = write.between(VALID) - 1 if write.t_b is not None else 0
                extra += switches.overlap(start + 1, end + 1)
                deadline = start + constants["write"] + stretch + extra
                rows["write"].append((write, deadline, 0, stretch, extra))
                if write.t_b is None and end_of_test > deadline or \
                        write.t_b is not None and write.t_b > deadline:
                    late.append(("write", write, deadline, 0, stretch, extra))

        self.figures = self._figures(rows, unbounded)
        if late:
            kind, request, deadline, ahead, stretch, extra = late[0]
            if kind == "read":
                seen = (f"first R beat in cycle {request.t_first_r}"
                        if request.t_first_r is not None else f"no R beat by cycle "
                                                              f"{end_of_test}")
                text = f"AR in cycle {request.t_ar}, {ahead} pieces of the port ahead"
            else:
                seen = (f"B in cycle {request.t_b}" if request.t_b is not None
                        else f"no B by cycle {end_of_test}")
                text = f"AW in cycle {request.t_aw}, last W beat in cycle {request.t_last_w}"
            raise AgingBoundError(
                f"{len(late)} requests past the aging bound: port {request.port} {kind} "
                f"{request.ax}, {text}, deadline {deadline} with S {stretch} and X {extra}, "
                f"{seen}")
        return self.figures

    @staticmethod
    def _figures(rows, unbounded):
        figures = {"unbounded": unbounded}
        for kind, found in rows.items():
            answered = [(request, deadline, stretch, extra)
                        for request, deadline, _, stretch, extra in found
                        if request.latency is not None]
            figures[f"{kind}s_checked"] = len(found)
            if not answered:
                continue
            worst = max(answered, key=lambda row: row[0].latency)
            figures[f"{kind}_wait_max"] = worst[0].latency
            start = worst[0].t_ar if kind == "read" else worst[0].start[0]
            figures[f"{kind}_bound_at_max"] = worst[1] - start
            closest = min(answered, key=lambda row: row[1] - row[0].latency
                          - (row[0].t_ar if kind == "read" else row[0].start[0]))
            start = closest[0].t_ar if kind == "read" else closest[0].start[0]
            figures[f"{kind}_margin_min"] = closest[1] - start - closest[0].latency
            figures[f"{kind}_stretch_max"] = max(row[2] for row in answered)
        return figures


def _piece_count(ax):
    if slverr(ax):
        return ax.beats
    return len(pieces(ax))


def _largest_timing(sets):
    """The largest value of every field over the timing sets `sets`."""
    return SimpleNamespace(**{name: max(getattr(t, name) for t in sets)
                              for name in vars(sets[0])})
