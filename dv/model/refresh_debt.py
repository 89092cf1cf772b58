"""Refresh debt of one channel, counted from its command log by the specification's rule.

The count starts when the first initialization sequence can have completed: the REFAB of
that sequence pays nothing, and its tRFCab must pass before the sequence ends. A later
initialization without a reset keeps the count. One credit is added every R cycles outside
self-refresh, where R is floor(T_REFI / 16) of the active set shifted right by the derating.
A derating reported by the device model takes effect from the third cycle after the last
data cycle of the temperature MRR that returned it, unless a later temperature MRR skips that
data. Every REFPB pays one credit and every REFAB sixteen. A REFPB never takes the debt below
minus the pull-in limit and a REFAB never below minus the larger of the pull-in limit and 15.
A negative debt is set to zero at SRX. Self-refresh lasts from SRE
until tXSR after SRX, and the running interval is kept through it.

The debt may exceed the postpone limit only in the two cases that the specification names.
A PHY hold (update or retraining acknowledge, frequency handshake) adds one credit of allowance
for every credit that accrues while it stops the command bus, up to the hold headroom of the
window. After the hold the excess E is repaid as the specification states: from cycle h, the
first in which the engine may issue a command again, K refreshes of step T follow a close C,
and the debt must be back at the limit once the K-th is due, by h + C + (K - 1) * T plus M for
every temperature read or calibration command in between. Until then the debt may rise by the
credits of the close. A power-down entry and the exit that follows it may add one credit,
from the PDE until h, tXP and ``sequence_tail`` cycles after the PDX, and that excess is
followed to the same deadline. Once a payment has brought the debt back to the limit the
allowance drops back at once. Outside these cases the debt must never pass the limit.

The specification states that bound for a postpone limit above G, the credits of D_ref at
the highest derating, with TEMP_INTERVAL and CAL_INTERVAL of at least D_ref. A lower limit
breaks its rule and sets CHAN_STATUS.REF_LIMIT_LOW. A refresh is then urgent from a debt of 1,
and the debt stays at or below G + 1, which ``debt_bound`` gives as the checker's ``bound``.
G depends on the timing set, so ``debt_bound`` takes the largest over the four sets unless a
test names the set in use, and ``set_bound`` puts that in force. With a shorter interval the
specification states no bound, and ``debt_bound`` then asks for one credit of slack, the rule
that held before refresh became urgent below the limit.

Every payment is kept in ``payments`` as (cycle, command, debt before, debt after). One that
would take the debt below its floor is also kept in ``overpaid``. Only a sequence's REFAB may
be issued there, because the engine pulls in a refresh only while the debt after it stays
within the pull-in limit, and requests one only at a positive debt.

``slack`` credits may be added to every allowance, and is 0 unless a test is probing the
checker. ``lead`` is the number of cycles by which the count may run ahead of the
controller's own, because the count starts once the REFAB of initialization has had its
tRFCab, the sequence ends a few instructions later, and the specification leaves open whether
the cycle in which it ends counts toward the first interval. A credit is therefore held against
the allowance only ``lead`` cycles after it is counted, so a refresh that the controller
issues in those cycles is not taken for a breach, and a breach that lasts longer is.

A frequency request must also be raised with the debt below the limit. An update or
retraining request is taken below the limit too, but the cycle in which it is taken cannot be
seen at the PHY, so only the acknowledge is followed.

The end of a sequence cannot be seen at the PHY, so after a frequency handshake h is taken
``sequence_tail`` cycles after the first cycle in which commands are allowed again, which
covers the instructions that follow the handshake in the test programs. The repayment is
all-bank unless ``all_bank_repayment`` is cleared, as it must be when FALLBACK_CYCLES is 0.
"""

from collections import deque
from math import ceil

from model.device import MPC, MRR, NUM_BANKS, PDE, PDX, REFAB, REFPB, SRE, SRX

# cycles by which the count may run ahead of the controller's own: the initialization sequence
# ends a few instructions after the tRFCab of its REFAB, and the specification does not say
# whether the cycle in which it ends counts toward the first interval
COUNT_LEAD = 5


def refresh_interval(timing, shift):
    """The specification's R: tREFIpb in force, derated."""
    return (timing.t_refi // NUM_BANKS) >> shift


def close_wait(timing):
    """The specification's A: longest wait to close a bank after its last ACT or CAS."""
    return max(timing.t_ras, timing.t_rtp, timing.wl + timing.n + timing.t_wr)


def maintenance_wait(timing):
    """The specification's M: longest wait for one temperature read or calibration command."""
    return timing.wl + timing.n + timing.t_wtr_l + timing.t_mrd + timing.t_rtw + 24


def refresh_due_wait(timing):
    """The specification's D_ref: longest wait of an urgent refresh. It equals D_temp,
    because a REFAB in progress can hold the first urgent refresh back."""
    return temperature_wait(timing)


def temperature_wait(timing):
    """The specification's D_temp: longest wait of a temperature read or calibration."""
    return (close_wait(timing)
            + max(timing.t_rp + timing.t_pbr2pbr, timing.t_rpab + timing.t_rfcab)
            + 2 * maintenance_wait(timing) + 8)


def urgent_lead(timing, shift):
    """Credits below the postpone limit from which a refresh is urgent: ceil(D_ref / R) at
    the derating shift, at most 63."""
    interval = refresh_interval(timing, shift)
    if interval == 0:
        return 63
    return min(ceil(refresh_due_wait(timing) / interval), 63)


def urgent_threshold(settings):
    """The lowest debt from which a refresh can be urgent with the REF_CTRL and REF_DERATE
    settings of a test, over every timing set. The largest derating table entry is taken
    whether or not TEMP_ENABLE is set, so that no urgent refresh is missed."""
    shift = max(settings.field_value("REF_DERATE", f"derate{i}") for i in range(8))
    lead = max(urgent_lead(timing, shift) for timing in settings.timing)
    return max(settings.postpone_limit - lead, 1)


def limit_low(timing, shift, postpone_limit):
    """The specification's CHAN_STATUS.REF_LIMIT_LOW: the postpone limit is not above G."""
    return postpone_limit <= urgent_lead(timing, shift)


def bound_for_set(timing, shift, postpone_limit):
    """The largest debt outside a PHY hold and a power-down for one timing set: the postpone
    limit when it is above G, and G + 1 otherwise."""
    lead = urgent_lead(timing, shift)
    return max(max(postpone_limit - lead, 1) + lead, postpone_limit)


def debt_bound(settings, point=None):
    """The largest debt outside a PHY hold and a power-down, over every timing set unless
    `point` names the one in use, and the slack that goes with it: 0 where the specification
    states the bound, 1 where a temperature read or calibration interval shorter than D_ref
    leaves it unstated."""
    shift = max(settings.field_value("REF_DERATE", f"derate{i}") for i in range(8))
    sets = settings.timing if point is None else [settings.timing[point]]
    bound = max(bound_for_set(timing, shift, settings.postpone_limit) for timing in sets)
    wait = max(refresh_due_wait(timing) for timing in settings.timing)
    short = [name for name, enable, interval in (
        ("TEMP_INTERVAL", "temp_enable", ("REF_TEMP", "temp_interval")),
        ("CAL_INTERVAL", "cal_enable", ("REF_CAL", "cal_interval")))
        if settings.field_value("REF_CTRL", enable) and settings.field_value(*interval) < wait]
    return bound, 1 if short else 0


def per_bank_holds(timing, shift):
    """The per-bank refresh constraint at a derating shift."""
    return 8 * timing.t_pbr2pbr <= 7 * refresh_interval(timing, shift)


def refresh_keeps_up(timing, shift):
    """The constraint that refresh of any kind must meet at a derating shift."""
    return (close_wait(timing) + timing.t_rpab + 8 + timing.t_rfcab
            < NUM_BANKS * refresh_interval(timing, shift))


def repayment(timing, shift, excess, all_bank=True):
    """Close C, step T, credits s and count K of the repayment of `excess` credits after a
    hold, and the offset from h by which the K-th refresh is issued. `all_bank` is False
    when the all-bank fallback is disabled, which also rules out all-bank repayment."""
    interval = refresh_interval(timing, shift)
    close = close_wait(timing)
    if all_bank and timing.t_rfcab < NUM_BANKS * timing.t_pbr2pbr:
        close, step, credits = close + timing.t_rpab + 8, timing.t_rfcab, NUM_BANKS
    else:
        close = close + timing.t_rp + 8
        step, credits = max(timing.t_pbr2pbr, close), 1
    count = max(1, ceil(((excess + 1) * interval + close - step)
                        / (credits * interval - step)))
    return {"close": close, "step": step, "credits": credits, "count": count,
            "interval": interval, "back_by": close + (count - 1) * step,
            "end_by": close + count * step}


def hold_fits(timing, shift, hold, postpone_limit, window):
    """The specification's rule for the longest hold H at a derating shift."""
    close = repayment(timing, shift, 0)["close"]
    return ceil((hold + close) / refresh_interval(timing, shift)) \
        <= window - NUM_BANKS - postpone_limit


class RefreshDebt:
    def __init__(self, device, postpone_limit, pullin_limit, hold_headroom=None,
                 sequence_tail=8, all_bank_repayment=True, slack=0, lead=COUNT_LEAD,
                 bound=None):
        if hold_headroom is None:
            hold_headroom = device.refresh_window - NUM_BANKS - postpone_limit
        self.device = device
        self.postpone_limit = postpone_limit
        self.pullin_limit = pullin_limit
        self.sequence_tail = sequence_tail
        self.all_bank_repayment = all_bank_repayment
        self.slack = slack
        self.lead = lead
        self.bound = postpone_limit if bound is None else bound
        self.base = self.bound + slack
        self.ceiling = postpone_limit + hold_headroom + slack
        self.breaches = []
        self.overpaid = []
        self.payments = []
        self.history = []
        self.shifts = []
        self.repayments = []
        self.peak = None
        self.peak_excess = 0
        self._shift = 0
        self._stop()
        device.watchers.append(self)

    def set_bound(self, bound):
        """Replace the bound outside holds and power-down, before the count starts."""
        self.bound = bound
        self.base = bound + self.slack
        self.allowance = self.base

    def _stop(self):
        self.debt = None
        self._start = None
        self._awaiting_refab = False
        self._last = None
        self._elapsed = 0
        self._paused = False
        self._sr_until = None
        self._pending_shifts = []
        self.allowance = self.base
        self._hold = False
        self._hold_seen = None
        self._h = None
        self._open = []
        self._recent = deque()
        self._power_down = False
        self._pd_h = None

    # device events

    def init_start(self, cycle):
        if self.debt is not None:
            self._paused = True

    def init_done(self, cycle):
        if self.debt is not None and self._paused:
            # a later initialization keeps the debt, and its REFAB pays
            self._paused = False
            return
        self._stop()
        self._awaiting_refab = True

    def reset(self, cycle):
        self._stop()
        self._shift = 0

    def command(self, cycle, cmd):
        if cmd.cmd == REFAB and self._awaiting_refab:
            self._awaiting_refab = False
            self._start = cycle + self.device.t.t_rfcab
            return
        if cmd.cmd == MRR and cmd.mr_addr == self.device.temp_mr_addr:
            self._temperature_read(cycle)
        if self.debt is None:
            return
        if cmd.cmd == REFPB:
            self._pay(cycle, 1, self.pullin_limit)
        elif cmd.cmd == REFAB:
            self._pay(cycle, NUM_BANKS, max(self.pullin_limit, NUM_BANKS - 1))
        elif cmd.cmd == PDE:
            self._power_down = True
            self._pd_h = None
            self.allowance = max(self.allowance, self.base + 1)
        elif cmd.cmd == PDX:
            self._pd_h = cycle + self.device.t.t_xp + self.sequence_tail
        elif cmd.cmd == SRE:
            self._sr_until = -1
        elif cmd.cmd == SRX:
            self._sr_until = cycle + self.device.t.t_xsr
            if self.debt < 0:
                self._set(cycle, 0)
        elif cmd.cmd == MPC or (cmd.cmd == MRR and cmd.mr_addr == self.device.temp_mr_addr):
            for entry in self._open:
                entry["maintenance"] += 1

    def _temperature_read(self, cycle):
        # an MRR issued no later than the last data cycle of an earlier one, plus one, skips
        # that earlier data, which then sets no derating
        timing = self.device.t
        self._pending_shifts = [(apply, shift, last) for apply, shift, last
                                in self._pending_shifts if last < cycle - 1]
        last = cycle + timing.rl + timing.n - 1
        self._pending_shifts.append((last + 3, self.device._shift, last))

    def advance(self, cycle):
        device = self.device
        if self._start is not None and cycle >= self._start:
            self._last = self._start
            self._elapsed = 0
            self._set(self._start, 0)
            self._start = None
        if self.debt is None:
            return

        # the debt after everything up to the previous cycle
        self._check(cycle)

        hold = bool(device._grants) or device._freq is not None
        if hold:
            self._hold_seen = cycle
            self._h = None
            if not self._hold:
                self._hold = True
                held = self.held(cycle)
                if device._freq is not None and held >= self.postpone_limit:
                    device.fail(cycle, "refresh debt",
                                f"frequency request in cycle {device._freq[0]} with debt {held} "
                                f"counted from the commands, not below the postpone limit "
                                f"{self.postpone_limit}")
        elif self._hold and self._h is None:
            fell = self._hold_seen in device._grant_fall.values()
            self._h = self._hold_seen + (1 if fell else self.sequence_tail)
        self._run_clock(cycle)
        if self._h is not None and cycle >= self._h:
            self._hold_ended(self._h)
            self._h = None
            self._hold = False
        if self._pd_h is not None and cycle >= self._pd_h:
            self._power_down = False
            self._hold_ended(self._pd_h)
            self._pd_h = None

    def _run_clock(self, cycle):
        while self._last < cycle:
            self._last += 1
            now = self._last
            while self._pending_shifts and self._pending_shifts[0][0] <= now:
                _, shift, _ = self._pending_shifts.pop(0)
                if shift != self._shift:
                    self._shift = shift
                    self.shifts.append((now, shift))
                    self._rate_changed(now)
            if self._sr_until is not None:
                if self._sr_until < 0 or now < self._sr_until:
                    for entry in self._open:
                        entry["paused"] += 1
                    continue
                self._sr_until = None
            if self._paused:
                continue
            self._elapsed += 1
            if self._elapsed >= self.interval:
                self._elapsed = 0
                if self._hold:
                    self.allowance = min(self.allowance + 1, self.ceiling)
                self._recent.append(now)
                self._set(now, self.debt + 1)

    @property
    def interval(self):
        return refresh_interval(self.device.t, self._shift)

    # bookkeeping

    def _set(self, cycle, debt):
        self.debt = debt
        self.history.append((cycle, debt))
        if self.peak is None or debt > self.peak:
            self.peak = debt

    def _pay(self, cycle, amount, floor):
        name = "REFAB" if amount == NUM_BANKS else "REFPB"
        if self.debt - amount < -floor:
            self.overpaid.append((cycle, name, self.debt, -floor))
        debt = max(self.debt - amount, -floor)
        self.payments.append((cycle, name, self.debt, debt))
        self._set(cycle, debt)
        if not self._hold and not self._power_down and debt <= self.postpone_limit:
            self.allowance = self.base
            for entry in self._open:
                entry["back"] = cycle
            self._open = []

    def _hold_ended(self, h):
        excess = self.debt - self.postpone_limit
        if excess <= 0:
            self.allowance = self.base
            for entry in self._open:
                entry["back"] = h
            self._open = []
            return
        self.peak_excess = max(self.peak_excess, excess)
        entry = {"h": h, "excess": excess, "shift": self._shift,
                 **repayment(self.device.t, self._shift, excess, self.all_bank_repayment),
                 "maintenance": 0, "paused": 0, "back": None}
        # the debt may rise by the credits of the close before the first refresh
        rise = entry["close"] // entry["interval"]
        self.allowance = min(self.debt + 1 + rise, self.ceiling)
        self.repayments.append(entry)
        self._open.append(entry)

    def _rate_changed(self, cycle):
        # a new rate in the middle of a repayment restarts it from here, if that is later
        for entry in self._open:
            excess = self.debt - self.postpone_limit
            if excess > 0:
                later = repayment(self.device.t, self._shift, excess,
                                  self.all_bank_repayment)
                if cycle + later["back_by"] > self.deadline(entry):
                    entry.update(later, h=cycle, excess=excess, shift=self._shift,
                                 maintenance=0, paused=0)

    def deadline(self, entry):
        """Cycle by which the K-th refresh of a repayment is issued."""
        return (entry["h"] + entry["back_by"] + entry["paused"]
                + entry["maintenance"] * maintenance_wait(self.device.t))

    def held(self, cycle):
        """Debt held against the allowance in `cycle`: the count after the previous cycle,
        less the credits of the last `lead` cycles."""
        while self._recent and self._recent[0] <= cycle - 1 - self.lead:
            self._recent.popleft()
        return self.debt - len(self._recent)

    def _check(self, cycle):
        device = self.device
        held = self.held(cycle)
        if held > self.allowance:
            self.allowance = max(self.allowance, held)
            self.breaches.append((cycle, held))
            device.fail(cycle, "refresh debt",
                        f"debt {held} counted from the commands is above {self.bound} (postpone "
                        f"limit {self.postpone_limit}) plus the credits of PHY holds and "
                        f"power-down not yet repaid and {self.slack} of slack")
        for entry in list(self._open):
            due = self.deadline(entry)
            if cycle > due:
                self._open.remove(entry)
                if held > self.base:
                    device.fail(cycle, "refresh debt",
                                f"debt {held} still above the postpone limit "
                                f"{self.postpone_limit} in cycle {due}, where the repayment of "
                                f"{entry['excess']} credits from cycle {entry['h']} must have "
                                f"issued its refresh {entry['count']}")
                self.allowance = self.base

    # queries

    def at(self, cycle):
        """Debt counted up to the end of `cycle`, None before the count starts."""
        value = None
        for when, debt in self.history:
            if when > cycle:
                break
            value = debt
        return value


class RefreshRounds:
    """Per-bank refresh rounds of one channel, followed from its command log by the rule of
    the specification (Registers, Refresh): a round ends once every bank has had a REFPB in
    it, a REFAB leaves the round as it is, and the banks still owed a REFPB in the current
    round keep their turn. A REFPB to a bank that the current round has already refreshed
    while other banks are still owed one therefore fails. The rule is applied to every
    REFPB, the urgent ones of a repayment included.

    The first round begins when the first initialization after a reset completes. The
    specification does not say what a self-refresh or a later initialization does to the
    round, so the check stops at SRE and at a later initialization, and starts again after
    the next reset. ``rounds`` keeps the (first cycle, last cycle) of every completed round
    and ``outside`` every REFPB that failed, as (cycle, bank, banks still owed)."""

    def __init__(self, device):
        self.device = device
        self.rounds = []
        self.outside = []
        self.stopped = None
        self._stop()
        device.watchers.append(self)

    def _stop(self):
        self.owed = None
        self.begun = None
        self._initialized = False

    def owed_banks(self):
        """Banks still owed a REFPB in the current round, in bank order."""
        return sorted(self.owed) if self.owed is not None else None

    # device events

    def init_start(self, cycle):
        pass

    def init_done(self, cycle):
        if self._initialized:
            self.owed = None
            self.stopped = (cycle, "later initialization")
            return
        self._initialized = True
        self.owed = set(range(NUM_BANKS))
        self.begun = cycle

    def reset(self, cycle):
        self._stop()
        self.stopped = None

    def advance(self, cycle):
        pass

    def command(self, cycle, cmd):
        if self.owed is None:
            return
        if cmd.cmd == SRE:
            self.owed = None
            self.stopped = (cycle, "SRE")
            return
        if cmd.cmd != REFPB:
            return
        bank = cmd.bank
        if bank not in self.owed:
            owed = sorted(self.owed)
            self.outside.append((cycle, bank, owed))
            self.device.fail(cycle, "refresh round",
                             f"REFPB to bank {bank}, already refreshed in the round that began "
                             f"in cycle {self.begun}, while banks {owed} are still owed their "
                             f"REFPB of that round")
            return
        self.owed.discard(bank)
        if not self.owed:
            self.rounds.append((self.begun, cycle))
            self.owed = set(range(NUM_BANKS))
            self.begun = cycle + 1
