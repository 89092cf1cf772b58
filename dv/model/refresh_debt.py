"""Refresh debt of one channel, counted from its command log by the specification's rule.

The count starts when the first initialization sequence can have completed: the REFAB of
that sequence pays nothing, and its tRFCab must pass before the sequence ends. A later
initialization without a reset keeps the count. One credit is added for every tREFIpb of
the device model's refresh clock (derated, and stopped in self-refresh), every REFPB pays
one and every REFAB sixteen. The debt never falls below minus
the pull-in limit, and a negative debt is set to zero at SRX. The specification does not say
whether the tXSR after SRX counts as self-refresh. The count takes it as part of the exit and
adds no credit in it, as the controller's REFRESH_DEBT does.

The debt may exceed the postpone limit only by the credits that accrue while a PHY hold
(update or retraining acknowledge, frequency handshake) stops the command bus, and at most by
the hold headroom of the window. That excess must be paid after the hold: the debt must be
back at the limit within as many intervals as the excess, plus one, and the allowance drops
back once it is. Self-refresh stops that time too, because the debt is kept
through it. One credit of slack is allowed throughout, for the refresh that a credit at the
limit forces and for the few cycles by which the count may start ahead of the controller's
own.
"""

from math import floor

from model.device import NUM_BANKS, REFAB, REFPB, SELF_REFRESH, SRX


class RefreshDebt:
    def __init__(self, device, postpone_limit, pullin_limit, hold_headroom=None):
        if hold_headroom is None:
            hold_headroom = device.refresh_window - NUM_BANKS - postpone_limit
        self.device = device
        self.postpone_limit = postpone_limit
        self.pullin_limit = pullin_limit
        self.base = postpone_limit + 1
        self.ceiling = postpone_limit + hold_headroom + 1
        self.history = []
        self.peak = None
        self.peak_excess = 0
        self._stop()
        device.watchers.append(self)

    def _stop(self):
        self.debt = None
        self._start = None
        self._origin = None
        self._credits = 0
        self._awaiting_refab = False
        self.allowance = self.base
        self._repay_by = None
        self._hold = False
        self._exit = None
        self._carry = None

    # device events

    def init_start(self, cycle):
        if self.debt is not None:
            self._carry = self.device.intervals(cycle) - self._origin

    def init_done(self, cycle):
        if self._carry is not None:
            # a later initialization keeps the debt, and its REFAB pays
            self._origin = self.device.intervals(cycle) - self._carry
            self._carry = None
            return
        self._stop()
        self._awaiting_refab = True

    def reset(self, cycle):
        self._stop()

    def command(self, cycle, cmd):
        if cmd.cmd == REFAB and self._awaiting_refab:
            self._awaiting_refab = False
            self._start = cycle + self.device.t.t_rfcab
            return
        if self.debt is None:
            return
        if cmd.cmd == REFPB:
            self._pay(cycle, 1)
        elif cmd.cmd == REFAB:
            self._pay(cycle, NUM_BANKS)
        elif cmd.cmd == SRX:
            self._exit = (cycle + self.device.t.t_xsr, self.device.intervals(cycle))
            if self.debt < 0:
                self._set(cycle, 0)

    def advance(self, cycle):
        device = self.device
        if self._start is not None and cycle >= self._start:
            self._origin = device.intervals(self._start)
            self._credits = 0
            self._set(self._start, 0)
            self._start = None
        if self.debt is None:
            return

        # the debt after everything up to the previous cycle
        self._check(cycle)

        hold = bool(device._grants) or device._freq is not None
        if self._hold and not hold:
            self._hold_ended(cycle)
        self._hold = hold
        if self._exit is not None:
            until, at_exit = self._exit
            if cycle < until:
                return
            self._origin += device.intervals(until) - at_exit
            self._exit = None
        credits = floor(device.intervals(cycle) - self._origin)
        while self._credits < credits:
            self._credits += 1
            if hold:
                self.allowance = min(self.allowance + 1, self.ceiling)
            self._set(cycle, self.debt + 1)

    # bookkeeping

    def _set(self, cycle, debt):
        self.debt = debt
        self.history.append((cycle, debt))
        if self.peak is None or debt > self.peak:
            self.peak = debt

    def _pay(self, cycle, amount):
        debt = max(self.debt - amount, -self.pullin_limit)
        self._set(cycle, debt)
        if not self._hold and debt <= self.postpone_limit:
            self.allowance = self.base
            self._repay_by = None

    def _hold_ended(self, cycle):
        excess = self.allowance - self.base
        if excess > 0:
            self.peak_excess = max(self.peak_excess, excess)
            self._repay_by = self.device.intervals(cycle) + excess + 1

    def _check(self, cycle):
        device = self.device
        if self.debt > self.allowance:
            self.allowance = max(self.allowance, self.debt)
            device.fail(cycle, "refresh debt",
                        f"debt {self.debt} counted from the commands is above the postpone "
                        f"limit {self.postpone_limit} plus the credits of PHY holds not yet "
                        f"repaid and one of slack")
        if (self._repay_by is not None and device.power != SELF_REFRESH
                and device.intervals(cycle) >= self._repay_by):
            self._repay_by = None
            if self.debt > self.base:
                device.fail(cycle, "refresh debt",
                            f"debt {self.debt} still above the postpone limit "
                            f"{self.postpone_limit} {self.allowance - self.base} intervals "
                            f"after a PHY hold, the excess must be paid after the hold")

    # queries

    def at(self, cycle):
        """Debt counted up to the end of `cycle`, None before the count starts."""
        value = None
        for when, debt in self.history:
            if when > cycle:
                break
            value = debt
        return value
