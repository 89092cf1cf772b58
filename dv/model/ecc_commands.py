"""Command-level rules of inline ECC, checked on the command stream of one channel.

The rules are those of the specification's Inline ECC sections "Writes", "Reads" and
"Commands at the PHY". The checker watches a device model: it sees every command, the mask
of every WR once its data has arrived, the cache flushes (reset and the start of every
initialization) and the stored check bytes after each check WR.
"""

from dataclasses import dataclass, field

from model import ecc

CACHE_LINES = 16
PIECE_WORDS = ecc.WORDS_PER_PIECE
ALL_WORDS = (1 << PIECE_WORDS) - 1


class EccCommandError(AssertionError):
    pass


@dataclass
class Cas:
    cycle: int
    name: str
    bank: int
    row: int
    col: int
    enabled: int = None

    @property
    def check(self):
        return ecc.is_check_column(self.col)

    @property
    def group(self):
        index = self.col - ecc.CHECK_COLUMN if self.check else self.col >> 3
        return self.bank, self.row, index

    def __str__(self):
        kind = "check" if self.check else "data"
        return f"{kind} {self.name} bank {self.bank} row {self.row:#x} col {self.col} " \
               f"in cycle {self.cycle}"


@dataclass
class PieceState:
    pending: Cas = None
    words: int = 0
    carried: list = field(default_factory=list)


def whole_words(enabled):
    """Word mask of a 64-bit byte-enable mask, or None when a word is enabled in part."""
    words = 0
    for word in range(PIECE_WORDS):
        lanes = (enabled >> (8 * word)) & 0xFF
        if lanes == 0xFF:
            words |= 1 << word
        elif lanes:
            return None
    return words


def check_words(enabled, col):
    """Words of data column `col` whose check bytes a check WR's mask enables."""
    _, base = ecc.check_location(col)
    return (enabled >> base) & ALL_WORDS


class EccCommandCheck:
    """Watches one channel's device model with inline ECC on.

    Writes: a data WR enables whole words, a check WR at least one check byte. Per piece a
    data WR and a check WR that carries it alternate, starting with the data WR, and the
    check WR enables exactly the check bytes of the words that the data WR wrote. A check WR
    carries every write of its group whose data WR has issued and is not yet carried, so
    the WRs of a group start with a data WR and never hold two check WRs in a row. No data
    RD of a piece is issued between its data WR and its check WR.

    Reads: a data RD follows a check RD of its group since the last cache flush. A check RD
    is issued only for a group that holds no line, so a second check RD of a group since
    the flush needs a check RD in between that found the 16 lines full and replaced one.

    Column piece 63 is never read or written. `syndromes` holds the values of stored check
    byte XOR code of its word that a check WR may leave (0, the poison pattern and what a
    test injects)."""

    def __init__(self, device, syndromes=(0, ecc.POISON)):
        self.device = device
        self.channel = device.channel
        self.syndromes = set(syndromes)
        self.errors = []
        self.history = []
        self.stats = {"data_rd": 0, "check_rd": 0, "data_wr": 0, "check_wr": 0,
                      "check_wr_pieces": 0, "evicting_check_rd": 0}
        self.since_reset = dict(self.stats)
        self.carried = {}
        self.data_reads = []
        self._open_row = {}
        self._wr_queue = []
        self._reset_state()
        device.watchers.append(self)

    def _reset_state(self):
        self.pieces = {}
        self.groups = {}
        self.fetched = {}
        self.fetch_order = []
        self._evictions = 0

    # device watcher hooks

    def advance(self, cycle):
        pass

    def init_start(self, cycle):
        self._flush(cycle, "initialization")

    def init_done(self, cycle):
        pass

    def reset(self, cycle):
        self._open_row.clear()
        self.since_reset = dict.fromkeys(self.since_reset, 0)
        self._flush(cycle, "reset")

    def _count(self, name):
        self.stats[name] += 1
        self.since_reset[name] += 1

    def command(self, cycle, cmd):
        name = cmd.name
        if name == "ACT":
            self._open_row[cmd.bank] = cmd.row
            return
        if name not in ("RD", "WR"):
            return
        cas = Cas(cycle, name, cmd.bank, self._open_row.get(cmd.bank), cmd.col)
        self.history.append(cas)
        if cas.col > ecc.LAST_CHECK_COLUMN:
            self._fail(cas, "column piece 63 is never read or written")
            return
        if name == "RD":
            self._read(cas)
        else:
            # its mask is known once its data has arrived
            self._wr_queue.append(cas)

    def write_done(self, cycle, key, enabled):
        if not self._wr_queue:
            return
        cas = self._wr_queue.pop(0)
        cas.enabled = enabled
        if cas.check:
            self._check_wr(cas)
        else:
            self._data_wr(cas)

    # state

    def _flush(self, cycle, why):
        self._wr_queue.clear()
        self._reset_state()
        self.history.append(("flush", cycle, why))

    def _fail(self, cas, text):
        message = f"channel {self.channel}: {cas}: {text}"
        self.errors.append(message)

    def _piece(self, cas):
        return self.pieces.setdefault((cas.bank, cas.row, cas.col), PieceState())

    # reads

    def _read(self, cas):
        group = cas.group
        if cas.check:
            self._count("check_rd")
            # lines are taken only by check RDs and freed only by a flush, so the cache
            # stays full once 16 groups have been fetched
            if group in self.fetched and self.fetched[group] == self._evictions:
                self._fail(cas, f"check RD of group {group}, which holds a line: no check RD "
                                f"since its own in cycle {self.fetch_cycle(group)} found the "
                                f"{CACHE_LINES} lines full")
            elif len(self.fetched) >= CACHE_LINES:
                self._evictions += 1
                self._count("evicting_check_rd")
            self.fetched[group] = self._evictions
            self.fetch_order.append((cas.cycle, group))
            return
        self._count("data_rd")
        if group not in self.fetched:
            self._fail(cas, f"data RD of group {group} with no check RD of the group since "
                            f"the cache was emptied")
        self.data_reads.append(cas)

    def fetch_cycle(self, group):
        cycles = [cycle for cycle, fetched in self.fetch_order if fetched == group]
        return cycles[-1] if cycles else None

    # writes

    def _data_wr(self, cas):
        self._count("data_wr")
        words = whole_words(cas.enabled)
        if words is None:
            self._fail(cas, f"data WR mask {cas.enabled:#018x} enables part of a word")
            words = ALL_WORDS
        state = self._piece(cas)
        if state.pending is not None:
            self._fail(cas, f"second data WR of the piece before the check WR that carries "
                            f"the first ({state.pending})")
        self.groups.setdefault(cas.group, []).append("D")
        # a data WR that writes no word has no check bytes to wait for
        if words:
            state.pending = cas
            state.words = words

    def _check_wr(self, cas):
        self._count("check_wr")
        bank, row, index = cas.group
        order = self.groups.setdefault(cas.group, [])
        if not order:
            self._fail(cas, "check WR before any data WR of its group")
        elif order[-1] == "C":
            self._fail(cas, "two check WRs of one group in a row")
        order.append("C")
        if cas.enabled == 0:
            self._fail(cas, "check WR that enables no check byte")
        check_piece = self.device.peek(bank, row, cas.col)
        for col in ecc.group_columns(index):
            enabled = check_words(cas.enabled, col)
            state = self.pieces.get((bank, row, col))
            pending = state is not None and state.pending is not None
            if enabled and not pending:
                self._fail(cas, f"enables check bytes of col {col}, which has no data WR "
                                f"waiting for them")
                continue
            if not pending:
                continue
            if not enabled:
                self._fail(cas, f"leaves out col {col}, whose data WR ({state.pending}) has "
                                f"issued")
                continue
            if enabled != state.words:
                self._fail(cas, f"col {col}: enables the check bytes of words "
                                f"{enabled:#04x}, its data WR ({state.pending}) wrote words "
                                f"{state.words:#04x}")
            self._count("check_wr_pieces")
            self.carried.setdefault((bank, row, col), []).append(
                (state.pending.cycle, cas.cycle))
            state.carried.append(cas)
            data = ecc.words(self.device.peek(bank, row, col))
            checks = ecc.checks_of(check_piece, col)
            for word in range(PIECE_WORDS):
                if not (enabled >> word) & 1:
                    continue
                syndrome = checks[word] ^ ecc.encode(data[word])
                if syndrome not in self.syndromes:
                    self._fail(cas, f"col {col} word {word}: check byte {checks[word]:#04x} "
                                    f"is the code of the data XOR {syndrome:#04x}")
            state.pending = None
            state.words = 0

    # results

    def pending_pieces(self):
        return sorted(key for key, state in self.pieces.items() if state.pending is not None)

    def check(self, write_queue_empty=False):
        """Raise on the first broken rule. With `write_queue_empty`, every data WR must
        also have been carried by a check WR."""
        errors = list(self.errors)
        for read in self.data_reads:
            key = (read.bank, read.row, read.col)
            waits = list(self.carried.get(key, []))
            state = self.pieces.get(key)
            if state is not None and state.pending is not None:
                waits.append((state.pending.cycle, None))
            for start, end in waits:
                if start < read.cycle and (end is None or read.cycle < end):
                    errors.append(f"channel {self.channel}: {read}: issued between the data "
                                  f"WR in cycle {start} and the check WR of a write to the "
                                  f"piece")
        if write_queue_empty and not self._wr_queue:
            for key in self.pending_pieces():
                state = self.pieces[key]
                errors.append(f"channel {self.channel}: {state.pending} has no check WR "
                              f"with the write queue empty")
        if errors:
            shown = "\n".join(errors[:6])
            raise EccCommandError(f"{len(errors)} inline ECC command rule(s) broken:\n"
                                  f"{shown}")
        return dict(self.stats)
