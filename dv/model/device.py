"""Command-level model of the device behind one channel's PHY interface.

One DeviceModel stands for the device of one channel. The PHY model (or a test) calls it in
cycle order, and within a cycle in this order:

``advance(cycle)``
    Optional housekeeping once per cycle. Every other call does it too, so missing write data
    and refresh deadlines are found at the latest at the next call.
``freq_change(cycle, point, ratio, active)``
    ``active`` True in the first cycle of the frequency request, False in the first cycle in
    which commands are allowed again (the PHY model uses the cycle after the one in which it
    drops the acknowledge). The set of ``point`` is in force from that cycle.
``update_grant(cycle, active, kind="update")``
    True in the first cycle of an update or retraining acknowledge, False in the first cycle in
    which it is low again. Commands are refused in that cycle too.
``init(cycle, active)``
    True in the first cycle of ``phy_init_start_o``, False in the cycle in which the PHY raises
    ``phy_init_done_i``. Commands are refused in between. Refresh tracking starts at done.
``command(cycle, slot, cmd)``
    For every valid slot, slot 0 first. ``cmd`` is a Command.
``write_data(cycle, data, mask)``
    For every cycle with write data valid (256-bit data, 32-bit mask, 1 = byte not written).
``read_data_due(cycle)``
    Returns the 256-bit read data words that the PHY drives in this cycle (one, or none). They
    come ``read_delay`` cycles after RL, the fixed delay that the PHY may add, 0 by default.

``controller_reset(cycle)`` discards what is in flight and requires a new initialization.
``check_end(cycle)`` runs the final deadline checks and raises if any error was recorded.
``peek(bank, row, col)`` returns the 64 bytes the device holds, and ``written`` the mask of
the bytes of each piece that a WR has ever written. A location never written holds
``unwritten(channel, bank, row, col)``, by default the shared initial pattern.
``flip(bank, row, col, bits)`` inverts stored bits, as a fault in the array would, and
records it in ``flips``. The device has no notion of ECC, so check bytes are ordinary data.
``fail(cycle, rule, text)``
records a violation found by the PHY model. ``set_temperature`` is the test hook for the
temperature mode register, whose address is ``temp_mr_addr``. When ``fsp_mr_addr`` is given,
every frequency change must follow an MRW to that address. ``mode_registers`` holds the values
written by MRW, and ``mpc_opcodes`` the (cycle, opcode) of every MPC.

Every violation raises DeviceError, whose text names the rule, and is also appended to
``errors``. ``stats`` counts what the device has seen: data-bus busy cycles, commands by name,
row hits and misses (first CAS after an ACT is a miss) and read-write turnarounds.

Refresh: each bank must be refreshed within ``refresh_window`` tREFIpb intervals of its last
refresh (or of the end of initialization or self-refresh). After ``k`` whole intervals outside
self-refresh every bank must have had at least ``floor((k - refresh_slack) / 16) - lag_rounds``
refreshes, where ``lag_rounds`` is ``postpone_limit + hold_headroom`` credits in rounds of 16,
rounded up. ``hold_headroom`` is the debt a PHY hold may add above the postpone limit, by
default what the window leaves after the postpone limit and one round of 16 banks.
``refresh_slack`` (one interval by default) is the time allowed for the refresh that a credit
at the postpone limit forces. The interval is tREFI / 16
of the active set, shifted right by the derating that the device has reported: a shift set by
``set_temperature`` takes effect at the next MRR of the temperature register. These are the
device's own limits. The controller's debt against its postpone limit is counted by a
watcher (model.refresh_debt). ``watchers`` are called with ``advance(cycle)`` at every
advance, ``command(cycle, cmd)`` after every command, ``init_done(cycle)`` at the end of
initialization and ``reset(cycle)`` at its start and at a controller reset. A watcher with
``write_done(cycle, key, enabled)`` is also called when the data of a WR is complete, with the
64-bit mask of the bytes it wrote.
"""

from collections import Counter, deque
from dataclasses import dataclass
from fractions import Fraction
from math import ceil, floor

from model.pattern import initial_piece

NUM_BANKS = 16
NUM_BG = 4

CMD_NAMES = ["NOP", "ACT", "RD", "WR", "PRE", "PREA", "REFPB", "REFAB", "MRW", "MRR", "MPC",
             "PDE", "PDX", "SRE", "SRX"]
(NOP, ACT, RD, WR, PRE, PREA, REFPB, REFAB, MRW, MRR, MPC, PDE, PDX, SRE, SRX) = range(15)

ACTIVE, POWER_DOWN, SELF_REFRESH = "active", "power-down", "self-refresh"


class DeviceError(Exception):
    pass


@dataclass(frozen=True)
class Command:
    cmd: int
    bg: int = 0
    ba: int = 0
    row: int = 0
    col: int = 0
    mr_addr: int = 0
    mr_data: int = 0

    @property
    def bank(self):
        return self.bg * 4 + self.ba

    @property
    def name(self):
        return CMD_NAMES[self.cmd] if 0 <= self.cmd < len(CMD_NAMES) else f"code {self.cmd}"

    def __str__(self):
        if self.cmd == ACT:
            return f"ACT bank {self.bank} row {self.row:#x}"
        if self.cmd in (RD, WR):
            return f"{self.name} bank {self.bank} col {self.col:#x}"
        if self.cmd in (PRE, REFPB):
            return f"{self.name} bank {self.bank}"
        if self.cmd in (MRW, MRR):
            return f"{self.name} MR{self.mr_addr}"
        if self.cmd == MPC:
            return f"MPC {self.mr_data:#x}"
        return self.name


@dataclass
class _Burst:
    cycle: int
    start: int
    n: int
    width: int = 32
    key: tuple = None
    payload: bytes = None
    data: bytearray = None
    mask: list = None
    received: int = 0

    @property
    def end(self):
        return self.start + self.n - 1


class DeviceModel:
    def __init__(self, channel, timing_sets, point=0, refresh_window=144, postpone_limit=32,
                 hold_headroom=None, refresh_slack=1, temp_mr_addr=4, fsp_mr_addr=None,
                 require_init=True, raise_errors=True, unwritten=None, read_delay=0):
        if read_delay < 0 or int(read_delay) != read_delay:
            raise ValueError(f"read delay {read_delay} is not a whole number of cycles")
        self.channel = channel
        self.read_delay = int(read_delay)
        self.unwritten = unwritten if unwritten is not None else initial_piece
        self.sets = list(timing_sets)
        self.point = point
        self.t = self.sets[point]
        self.refresh_window = refresh_window
        if hold_headroom is None:
            hold_headroom = refresh_window - NUM_BANKS - postpone_limit
        if hold_headroom < 0:
            raise ValueError(f"postpone limit {postpone_limit} and a round of {NUM_BANKS} "
                             f"banks do not fit the window of {refresh_window} tREFIpb")
        self.hold_headroom = hold_headroom
        self.lag_rounds = ceil(Fraction(postpone_limit + hold_headroom, NUM_BANKS))
        self.refresh_slack = refresh_slack
        self.temp_mr_addr = temp_mr_addr
        self.fsp_mr_addr = fsp_mr_addr
        self.raise_errors = raise_errors
        self.errors = []
        self.watchers = []

        self.memory = {}
        self.written = {}
        self.flips = []
        self.mode_registers = {}
        self.mpc_opcodes = []
        self.stats = Counter()

        self._initialized = not require_init
        self._last_cycle = None
        self._init_start = None
        self._freq = None
        self._fsp_written = False
        self._grants = {}
        self._grant_fall = {}
        self._pending_shift = None
        self._shift = 0
        self._last_cas = None
        self._reset_device()
        self._refresh_stop()

    # device state

    def _reset_device(self):
        self.open_row = [None] * NUM_BANKS
        self.power = ACTIVE
        self._act = [None] * NUM_BANKS
        self._pre = [None] * NUM_BANKS
        self._rd = [None] * NUM_BANKS
        self._wr_end = [None] * NUM_BANKS
        self._refpb = [None] * NUM_BANKS
        self._cas_since_act = [False] * NUM_BANKS
        self._acts = deque(maxlen=4)
        self._cas_bg = [None] * NUM_BG
        self._wr_end_bg = [None] * NUM_BG
        self._pre_any = None
        self._prea = None
        self._rd_any = None
        self._refab = None
        self._mrw = None
        self._mrr = None
        self._pde = None
        self._pdx = None
        self._sre = None
        self._srx = None
        self._writes = deque()
        self._reads = deque()
        self._bus = []

    def all_banks_closed(self):
        return all(row is None for row in self.open_row)

    def data_in_flight(self, cycle):
        """True while read or write data of an issued command is still to be transferred,
        read data up to its last cycle at the PHY, after the read delay."""
        return (any(window[1] >= cycle for window in self._bus) or bool(self._writes)
                or any(burst.end >= cycle for burst in self._reads))

    def writes_in_flight(self):
        """Issued WRs whose data has not fully arrived."""
        return len(self._writes)

    def peek(self, bank, row, col):
        key = (bank, row, col)
        if key in self.memory:
            return bytes(self.memory[key])
        return bytes(self.unwritten(self.channel, bank, row, col))

    def flip(self, bank, row, col, bits):
        """Invert the stored bits `bits` (0 to 511, bit 8k + j is bit j of byte k) of a piece."""
        key = (bank, row, col)
        piece = self.memory.get(key)
        if piece is None:
            piece = bytearray(self.peek(*key))
            self.memory[key] = piece
        for bit in bits:
            if not 0 <= bit < 512:
                raise ValueError(f"bit {bit} is outside a 64-byte piece")
            piece[bit >> 3] ^= 1 << (bit & 7)
            self.flips.append((key, bit))

    def set_temperature(self, value, refresh_shift=0):
        """Set the temperature mode register and the derating it stands for."""
        self.mode_registers[self.temp_mr_addr] = value & 0xFF
        self._pending_shift = refresh_shift

    def stats_snapshot(self, cycle):
        snapshot = dict(self.stats)
        snapshot["cycle"] = cycle
        return snapshot

    # errors

    def fail(self, cycle, rule, text):
        message = f"channel {self.channel} cycle {cycle}: {rule}: {text}"
        self.errors.append(message)
        if self.raise_errors:
            raise DeviceError(message)

    def _spacing(self, cycle, rule, minimum, last, cmd):
        """Check that `cmd` in `cycle` is at least `minimum` after `last` (cycle, text)."""
        if last is not None and cycle - last[0] < minimum:
            self.fail(cycle, rule, f"{cmd} is {cycle - last[0]} cycles after {last[1]} in "
                                   f"cycle {last[0]}, needs {minimum}")

    # per-cycle housekeeping

    def advance(self, cycle):
        if self._last_cycle is not None and cycle < self._last_cycle:
            raise ValueError(f"cycle {cycle} is before cycle {self._last_cycle}")
        self._last_cycle = cycle
        while self._writes and self._writes[0].start + self._writes[0].received < cycle:
            burst = self._writes.popleft()
            self.fail(cycle, "write data", f"missing in cycle {burst.start + burst.received} "
                                           f"for WR in cycle {burst.cycle} (WL {self.t.wl})")
        if self._due is not None and self._due[0] <= cycle:
            self._refresh_violations(cycle)
        for watcher in self.watchers:
            watcher.advance(cycle)

    # handshakes

    def init(self, cycle, active):
        self.advance(cycle)
        if active:
            for watcher in self.watchers:
                watcher.init_start(cycle)
            self._init_start = cycle
            self._writes.clear()
            self._reads.clear()
            self._bus = []
            self._reset_device()
            self._refresh_stop()
        else:
            self._init_start = None
            self._initialized = True
            self._refresh_start(cycle)
            for watcher in self.watchers:
                watcher.init_done(cycle)

    def controller_reset(self, cycle):
        """The controller was reset: drop what is in flight and expect a new initialization."""
        self._last_cycle = None
        self._writes.clear()
        self._reads.clear()
        self._bus = []
        self._freq = None
        self._grants.clear()
        self._grant_fall.clear()
        self._init_start = None
        self._initialized = False
        self._refresh_stop()
        for watcher in self.watchers:
            watcher.reset(cycle)

    def freq_change(self, cycle, point, ratio, active):
        self.advance(cycle)
        if active:
            if not 0 <= point < len(self.sets):
                self.fail(cycle, "frequency change", f"no operating point {point}")
                return
            if ratio != self.sets[point].ratio_code:
                self.fail(cycle, "frequency change", f"ratio code {ratio} for point {point}, "
                                                     f"whose set has {self.sets[point].ratio}")
            open_banks = [b for b in range(NUM_BANKS) if self.open_row[b] is not None]
            if open_banks:
                self.fail(cycle, "frequency change", f"requested with open banks {open_banks}")
            if self.data_in_flight(cycle):
                self.fail(cycle, "frequency change", "requested with data in flight")
            if self.fsp_mr_addr is not None and not self._fsp_written:
                self.fail(cycle, "frequency change",
                          f"requested with no MRW to MR{self.fsp_mr_addr} since the last one")
            self._freq = (cycle, point)
        elif self._freq is not None:
            self._refresh_fold(cycle)
            self.point = self._freq[1]
            self.t = self.sets[self.point]
            self._freq = None
            self._fsp_written = False
            self._refresh_rate()

    def update_grant(self, cycle, active, kind="update"):
        self.advance(cycle)
        if active:
            self._grants[kind] = cycle
        elif kind in self._grants:
            del self._grants[kind]
            self._grant_fall[kind] = cycle

    # commands

    def command(self, cycle, slot, cmd):
        self.advance(cycle)
        t = self.t
        self._check_state(cycle, cmd)

        # rules from any command
        self._spacing(cycle, "tRFCab", t.t_rfcab, self._refab, cmd)
        if cmd.cmd == MRW:
            self._spacing(cycle, "tMRW", t.t_mrw, self._mrw, cmd)
        else:
            self._spacing(cycle, "tMRD", t.t_mrd, self._mrw, cmd)
        self._spacing(cycle, "tMRR", t.t_mrr, self._mrr, cmd)
        self._spacing(cycle, "tXP", t.t_xp, self._pdx, cmd)
        self._spacing(cycle, "tXSR", t.t_xsr, self._srx, cmd)

        handler = self._handlers.get(cmd.cmd)
        if handler is None:
            self.fail(cycle, "command", f"unknown command code {cmd.cmd} in slot {slot}")
            return
        handler(self, cycle, cmd)
        self.stats[cmd.name] += 1
        for watcher in self.watchers:
            watcher.command(cycle, cmd)

    def _check_state(self, cycle, cmd):
        if self._init_start is not None:
            self.fail(cycle, "initialization",
                      f"{cmd} between init start in cycle {self._init_start} and done")
        elif not self._initialized:
            self.fail(cycle, "initialization", f"{cmd} before initialization")
        if self._freq is not None:
            self.fail(cycle, "frequency change",
                      f"{cmd} during the handshake started in cycle {self._freq[0]}")
        for kind, start in self._grants.items():
            self.fail(cycle, f"{kind} grant", f"{cmd} while the acknowledge raised in cycle "
                                              f"{start} is high")
        for kind, fall in self._grant_fall.items():
            if fall == cycle:
                self.fail(cycle, f"{kind} grant",
                          f"{cmd} in the cycle after the acknowledge fell")
        if self.power == POWER_DOWN and cmd.cmd != PDX:
            self.fail(cycle, "power-down", f"{cmd} in power-down, only PDX is allowed")
        if self.power == SELF_REFRESH and cmd.cmd != SRX:
            self.fail(cycle, "self-refresh", f"{cmd} in self-refresh, only SRX is allowed")

    def _closed_bank(self, cycle, cmd, rule):
        if self.open_row[cmd.bank] is not None:
            self.fail(cycle, rule, f"{cmd} to bank {cmd.bank} with row "
                                   f"{self.open_row[cmd.bank]:#x} open")

    def _all_closed(self, cycle, cmd):
        open_banks = [b for b in range(NUM_BANKS) if self.open_row[b] is not None]
        if open_banks:
            self.fail(cycle, "bank state", f"{cmd} with open banks {open_banks}")

    def _on_act(self, cycle, cmd):
        t = self.t
        bank = cmd.bank
        self._closed_bank(cycle, cmd, "ACT to open bank")
        self._spacing(cycle, "tRC", t.t_rc, self._act[bank], cmd)
        self._spacing(cycle, "tRP", t.t_rp, self._pre[bank], cmd)
        self._spacing(cycle, "tRPab", t.t_rpab, self._prea, cmd)
        self._spacing(cycle, "tRFCpb", t.t_rfcpb, self._refpb[bank], cmd)
        for other in range(NUM_BANKS):
            if other != bank:
                self._spacing(cycle, "tPBR2ACT", t.t_pbr2act, self._refpb[other], cmd)
        for last in self._acts:
            if last[2] != bank:
                self._spacing(cycle, "tRRD", t.t_rrd, last[:2], cmd)
        if len(self._acts) == 4:
            first = self._acts[0]
            if cycle - first[0] < t.t_faw:
                self.fail(cycle, "tFAW", f"{cmd} is the fifth ACT {cycle - first[0]} cycles "
                                         f"after {first[1]} in cycle {first[0]}, needs "
                                         f"{t.t_faw}")
        record = (cycle, str(cmd))
        self._act[bank] = record
        self._acts.append((cycle, str(cmd), bank))
        self.open_row[bank] = cmd.row
        self._cas_since_act[bank] = False
        self.stats["acts"] += 1

    def _cas(self, cycle, cmd, is_write):
        t = self.t
        bank = cmd.bank
        if self.open_row[bank] is None:
            self.fail(cycle, "CAS to closed bank", f"{cmd} to closed bank {bank}")
            return None
        self._spacing(cycle, "tRCD", t.t_rcd, self._act[bank], cmd)
        for bg in range(NUM_BG):
            if bg == cmd.bg:
                self._spacing(cycle, "tCCD_L", t.ccd_l, self._cas_bg[bg], cmd)
            else:
                self._spacing(cycle, "tCCD_S", t.ccd_s, self._cas_bg[bg], cmd)
        self._cas_bg[cmd.bg] = (cycle, str(cmd))

        hit = self._cas_since_act[bank]
        self._cas_since_act[bank] = True
        self.stats["row_hits" if hit else "row_misses"] += 1
        if self._last_cas is not None and self._last_cas != is_write:
            self.stats["turnarounds"] += 1
        self._last_cas = is_write
        self.stats["busy"] += t.n
        return (bank, self.open_row[bank], cmd.col)

    def _on_rd(self, cycle, cmd):
        t = self.t
        for bg in range(NUM_BG):
            end = self._wr_end_bg[bg]
            if end is not None:
                minimum = t.t_wtr_l if bg == cmd.bg else t.t_wtr_s
                rule = "tWTR_L" if bg == cmd.bg else "tWTR_S"
                self._spacing(cycle, rule, minimum, end, cmd)
        key = self._cas(cycle, cmd, False)
        if key is None:
            return
        self._rd[cmd.bank] = (cycle, str(cmd))
        self._rd_any = (cycle, str(cmd))
        payload = self.peek(*key)
        self._occupy(cycle, cycle + t.rl, cmd)
        self._reads.append(_Burst(cycle, cycle + t.rl + self.read_delay, t.n,
                                  t.bytes_per_cycle, key=key, payload=payload))

    def _on_wr(self, cycle, cmd):
        t = self.t
        self._spacing(cycle, "tRTW", t.t_rtw, self._rd_any, cmd)
        key = self._cas(cycle, cmd, True)
        if key is None:
            return
        start = cycle + t.wl
        end = (start + t.n, f"end of write data of {cmd} issued in cycle {cycle}")
        self._wr_end[cmd.bank] = end
        self._wr_end_bg[cmd.bg] = end
        self._occupy(cycle, start, cmd)
        self._writes.append(_Burst(cycle, start, t.n, key=key, data=bytearray(64),
                                   mask=[True] * 64))

    def _close(self, cycle, cmd, bank):
        t = self.t
        if self.open_row[bank] is None:
            return
        self._spacing(cycle, "tRAS", t.t_ras, self._act[bank], cmd)
        self._spacing(cycle, "tRTP", t.t_rtp, self._rd[bank], cmd)
        self._spacing(cycle, "tWR", t.t_wr, self._wr_end[bank], cmd)
        self.open_row[bank] = None
        self._pre[bank] = (cycle, str(cmd))

    def _on_pre(self, cycle, cmd):
        self._spacing(cycle, "tPPD", self.t.t_ppd, self._pre_any, cmd)
        self._close(cycle, cmd, cmd.bank)
        self._pre_any = (cycle, str(cmd))

    def _on_prea(self, cycle, cmd):
        self._spacing(cycle, "tPPD", self.t.t_ppd, self._pre_any, cmd)
        for bank in range(NUM_BANKS):
            self._close(cycle, cmd, bank)
        self._pre_any = (cycle, str(cmd))
        self._prea = (cycle, str(cmd))

    def _on_refpb(self, cycle, cmd):
        t = self.t
        bank = cmd.bank
        self._closed_bank(cycle, cmd, "REFPB to open bank")
        self._spacing(cycle, "tRFCpb", t.t_rfcpb, self._refpb[bank], cmd)
        for other in range(NUM_BANKS):
            if other != bank:
                self._spacing(cycle, "tPBR2PBR", t.t_pbr2pbr, self._refpb[other], cmd)
        self._refpb[bank] = (cycle, str(cmd))
        self._refreshed(cycle, [bank])
        self.stats["refreshes"] += 1

    def _on_refab(self, cycle, cmd):
        self._all_closed(cycle, cmd)
        self._refab = (cycle, str(cmd))
        self._refreshed(cycle, range(NUM_BANKS))
        self.stats["refreshes"] += 1

    def _on_mrw(self, cycle, cmd):
        self.mode_registers[cmd.mr_addr] = cmd.mr_data
        if cmd.mr_addr == self.fsp_mr_addr:
            self._fsp_written = True
        self._mrw = (cycle, str(cmd))

    def _on_mrr(self, cycle, cmd):
        t = self.t
        if cmd.mr_addr == self.temp_mr_addr and self._pending_shift is not None:
            self._refresh_fold(cycle)
            self._shift = self._pending_shift
            self._pending_shift = None
            self._refresh_rate()
        value = self.mode_registers.get(cmd.mr_addr, 0)
        self._mrr = (cycle, str(cmd))
        self._occupy(cycle, cycle + t.rl, cmd)
        self._reads.append(_Burst(cycle, cycle + t.rl + self.read_delay, t.n,
                                  t.bytes_per_cycle, payload=bytes([value]) + bytes(63)))

    def _on_mpc(self, cycle, cmd):
        self.mpc_opcodes.append((cycle, cmd.mr_data))

    def _idle_bus(self, cycle, cmd):
        if self.data_in_flight(cycle):
            self.fail(cycle, "data in flight", f"{cmd} while read or write data is still due "
                                               f"at the PHY")

    def _on_pde(self, cycle, cmd):
        self._idle_bus(cycle, cmd)
        self.power = POWER_DOWN
        self._pde = (cycle, str(cmd))

    def _on_pdx(self, cycle, cmd):
        if self.power != POWER_DOWN:
            self.fail(cycle, "power-down", f"{cmd} outside power-down")
        self._spacing(cycle, "tCKE", self.t.t_cke, self._pde, cmd)
        self.power = ACTIVE
        self._pdx = (cycle, str(cmd))

    def _on_sre(self, cycle, cmd):
        self._all_closed(cycle, cmd)
        self._idle_bus(cycle, cmd)
        self._refresh_fold(cycle)
        self.power = SELF_REFRESH
        self._sre = (cycle, str(cmd))
        self._refresh_rate()

    def _on_srx(self, cycle, cmd):
        if self.power != SELF_REFRESH:
            self.fail(cycle, "self-refresh", f"{cmd} outside self-refresh")
        self._spacing(cycle, "tSR", self.t.t_sr, self._sre, cmd)
        self._refresh_fold(cycle)
        self.power = ACTIVE
        self._srx = (cycle, str(cmd))
        # the device refreshed itself, so every deadline restarts
        self._last_ref = [self._rclock] * NUM_BANKS
        self._refresh_rate()

    _handlers = {
        ACT: _on_act, RD: _on_rd, WR: _on_wr, PRE: _on_pre, PREA: _on_prea, REFPB: _on_refpb,
        REFAB: _on_refab, MRW: _on_mrw, MRR: _on_mrr, MPC: _on_mpc, PDE: _on_pde,
        PDX: _on_pdx, SRE: _on_sre, SRX: _on_srx,
    }

    # data bus

    def _occupy(self, cycle, start, cmd):
        end = start + self.t.n - 1
        self._bus = [w for w in self._bus if w[1] >= cycle]
        for other in self._bus:
            if start <= other[1] and other[0] <= end:
                self.fail(cycle, "data bus", f"data of {cmd} in cycles {start} to {end} "
                                             f"meets data of {other[2]} in cycles {other[0]} "
                                             f"to {other[1]}")
        self._bus.append((start, end, f"{cmd} issued in cycle {cycle}"))

    def write_data(self, cycle, data, mask):
        self.advance(cycle)
        burst = self._writes[0] if self._writes else None
        if burst is None or cycle != burst.start + burst.received:
            expected = f", next due in cycle {burst.start + burst.received}" if burst else ""
            self.fail(cycle, "write data", f"valid with no write data due{expected}")
            return
        width = self.t.bytes_per_cycle
        if (mask >> width) != (1 << (32 - width)) - 1:
            self.fail(cycle, "write data", f"unused upper lanes not masked ({mask:#010x}) "
                                           f"for WR in cycle {burst.cycle}")
        offset = burst.received * width
        for i in range(width):
            if not (mask >> i) & 1:
                burst.data[offset + i] = (data >> (8 * i)) & 0xFF
                burst.mask[offset + i] = False
        burst.received += 1
        if burst.received == burst.n:
            self._writes.popleft()
            piece = self.memory.get(burst.key)
            if piece is None:
                piece = bytearray(self.peek(*burst.key))
                self.memory[burst.key] = piece
            written = self.written.get(burst.key, 0)
            enabled = 0
            for i in range(64):
                if not burst.mask[i]:
                    piece[i] = burst.data[i]
                    enabled |= 1 << i
            self.written[burst.key] = written | enabled
            for watcher in self.watchers:
                hook = getattr(watcher, "write_done", None)
                if hook is not None:
                    hook(cycle, burst.key, enabled)

    def read_data_due(self, cycle):
        self.advance(cycle)
        words = []
        for burst in list(self._reads):
            width = burst.width
            if burst.end < cycle:
                self._reads.remove(burst)
                continue
            if burst.start <= cycle:
                k = cycle - burst.start
                chunk = burst.payload[k * width:(k + 1) * width]
                low = int.from_bytes(chunk, "little")
                # unused upper lanes carry the inverted low lanes, which the controller ignores
                filler = 0
                if width < 32:
                    inverted = low ^ ((1 << (8 * width)) - 1)
                    for lane in range(1, 32 // width):
                        filler |= inverted << (8 * width * lane)
                words.append(low | filler)
                if cycle == burst.end:
                    self._reads.remove(burst)
        return words

    # refresh tracking

    def _refresh_stop(self):
        self._rcycle = None
        self._rclock = Fraction(0)
        self._rate = Fraction(0)
        self._last_ref = [Fraction(0)] * NUM_BANKS
        self._ref_count = [0] * NUM_BANKS
        self._due = None

    def _refresh_start(self, cycle):
        self._refresh_stop()
        self._rcycle = cycle
        self._refresh_rate()

    def intervals(self, cycle):
        """tREFIpb intervals outside self-refresh since refresh tracking started."""
        if self._rcycle is None:
            return Fraction(0)
        return self._rclock + (cycle - self._rcycle) * self._rate

    def _refresh_fold(self, cycle):
        if self._rcycle is not None:
            self._rclock = self.intervals(cycle)
            self._rcycle = cycle

    def _refresh_rate(self):
        if self._rcycle is None:
            return
        if self.power == SELF_REFRESH:
            self._rate = Fraction(0)
        else:
            self._rate = Fraction(16 << self._shift, self.t.t_refi)
        self._update_due()

    def _first_cycle_reaching(self, level, strict):
        """First cycle at which intervals() reaches `level` (exceeds it when strict)."""
        if self._rate == 0:
            return None
        span = (level - self._rclock) / self._rate
        cycles = floor(span) + 1 if strict else ceil(span)
        return self._rcycle + max(cycles, 0)

    def _update_due(self):
        due = None
        if self._rcycle is not None and self._rate:
            # only the longest-waiting bank and the least-refreshed bank can be first
            oldest = min(range(NUM_BANKS), key=lambda b: self._last_ref[b])
            fewest = min(range(NUM_BANKS), key=lambda b: self._ref_count[b])
            deadline = self._first_cycle_reaching(
                self._last_ref[oldest] + self.refresh_window, strict=True)
            needed = self._ref_count[fewest] + self.lag_rounds + 1
            shortfall = self._first_cycle_reaching(Fraction(16 * needed + self.refresh_slack),
                                                   strict=False)
            due = (deadline, "deadline", oldest)
            if shortfall < deadline:
                due = (shortfall, "count", fewest)
        self._due = due

    def _refresh_violations(self, cycle):
        while self._due is not None and self._due[0] <= cycle:
            when, kind, bank = self._due
            if kind == "deadline":
                last = self._last_ref[bank]
                self._last_ref[bank] = self.intervals(when)
                self._update_due()
                self.fail(when, "refresh deadline",
                          f"bank {bank} not refreshed within {self.refresh_window} tREFIpb "
                          f"(last refresh at interval {float(last):.2f})")
            else:
                count = self._ref_count[bank]
                self._ref_count[bank] += 1
                self._update_due()
                self.fail(when, "refresh count",
                          f"bank {bank} has {count} refreshes after "
                          f"{float(self.intervals(when)):.2f} tREFIpb, below "
                          f"floor((k - {self.refresh_slack}) / 16) - {self.lag_rounds}")

    def _refreshed(self, cycle, banks):
        if self._rcycle is None:
            return
        now = self.intervals(cycle)
        for bank in banks:
            self._last_ref[bank] = now
            self._ref_count[bank] += 1
        self._update_due()

    # end of test

    def check_end(self, cycle):
        saved = self.raise_errors
        self.raise_errors = False
        try:
            self.advance(cycle)
            for burst in self._writes:
                if burst.start + burst.received <= cycle:
                    self.fail(cycle, "write data", f"missing for WR in cycle {burst.cycle}")
        finally:
            self.raise_errors = saved
        if self.errors:
            raise DeviceError(f"channel {self.channel}: {len(self.errors)} device errors, "
                              f"first: {self.errors[0]}")
