"""Command-level rules of inline ECC, checked on the command stream of one channel.

The rules are those of the specification's Inline ECC sections "Writes", "Reads" and
"Commands at the PHY". The checker watches a device model: it sees every command, the mask
of every WR once its data has arrived, the cache flushes (reset and the start of every
initialization) and the stored check bytes after each check WR. From the port handshakes
(``PortPieces``) it learns which read pieces and partly written write pieces could be in
insertion when a check WR leaves a write out.
"""

from collections import deque
from dataclasses import dataclass, field

from model import ecc
from model.burst import pieces, slverr

CACHE_LINES = 16
PIECE_WORDS = ecc.WORDS_PER_PIECE
ALL_WORDS = (1 << PIECE_WORDS) - 1

# A piece is granted at the earliest in the cycle after its address handshake (or its last W
# beat) and reaches insertion stage 2 two cycles later, and a check WR chosen in that cycle is
# on the PHY slots in the next.
INSERTION_DELAY = 4
# B leaves at the earliest in the cycle in which the burst's last piece is granted.
B_LEAD = 3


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
    left_out: bool = False
    left_by: Cas = None
    carried: list = field(default_factory=list)


@dataclass(eq=False)
class Insertion:
    """A read piece or a partly written write piece (whose fill can pin or hold) seen at a
    port. A check WR on the PHY from cycle `first` to cycle `last` can have been chosen while
    it was in insertion stage 2. `last` is None while the port has not answered it."""

    kind: str
    port: int
    key: tuple
    ready: int
    last: int = None

    @property
    def first(self):
        return self.ready + INSERTION_DELAY

    def covers(self, cycle):
        return self.first <= cycle and (self.last is None or cycle <= self.last)

    def __str__(self):
        end = "unanswered" if self.last is None else f"up to cycle {self.last}"
        return f"{self.kind} of port {self.port} ready in cycle {self.ready}, {end}"


@dataclass(eq=False)
class _ReadBurst:
    inserts: list
    beat_piece: list
    beats: int
    seen: int = 0


@dataclass(eq=False)
class _WriteBurst:
    t_aw: int
    geometry: list
    inserts: list
    beat_piece: list
    beats_left: list
    masks: list
    beats: int
    seen: int = 0


class PortPieces:
    """Read pieces and partly written write pieces of every channel, from the handshakes of
    every port (an AXI monitor listener). A write piece is known once its last beat is in.
    The first R beat of a read piece, and the B of a write burst, end the cycles in which
    the piece can be in insertion."""

    def __init__(self, address_map, num_ports):
        self.map = address_map
        self.by_channel = {}
        self._ports = [self._port_state() for _ in range(num_ports)]
        self._cleared = None

    @staticmethod
    def _port_state():
        return {"reads": {}, "awaiting_w": deque(), "early_w": deque(), "awaiting_b": deque()}

    def reset(self, cycle):
        """A controller reset drops every burst in flight (called by every channel's check)."""
        if self._cleared != cycle:
            self._cleared = cycle
            self._ports = [self._port_state() for _ in self._ports]

    def take(self, channel):
        """The insertions of a channel since the last take, by piece key."""
        return self.by_channel.pop(channel, {})

    def of(self, channel):
        return self.by_channel.setdefault(channel, {})

    def add(self, kind, port, block, ready):
        if not self.map.in_range(block):
            return None
        channel, bank, row, col = self.map.to_device(block)
        insertion = Insertion(kind, port, (bank, row, col), ready)
        self.of(channel).setdefault(insertion.key, []).append(insertion)
        return insertion

    def event(self, event):
        state = self._ports[event.port]
        kind = event.kind
        if kind == "ar":
            self._ar(state, event)
        elif kind == "r":
            self._r(state, event)
        elif kind == "aw":
            self._aw(state, event)
        elif kind == "w":
            if state["awaiting_w"]:
                self._w(state, event.port, event.cycle, event.fields["strb"])
            else:
                state["early_w"].append((event.cycle, event.fields["strb"]))
        elif kind == "b" and state["awaiting_b"]:
            burst = state["awaiting_b"].popleft()
            for insertion in burst.inserts:
                if insertion is not None and insertion.last is None:
                    insertion.last = event.cycle + B_LEAD

    def _ar(self, state, event):
        ax = event.fields["ax"]
        inserts, beat_piece = [], []
        if slverr(ax):
            beat_piece = [None] * ax.beats
        else:
            for index, piece in enumerate(pieces(ax)):
                inserts.append(self.add("read", event.port, piece.block, event.cycle))
                beat_piece += [index] * len(piece.beats)
        state["reads"].setdefault(ax.id, deque()).append(
            _ReadBurst(inserts, beat_piece, ax.beats))

    def _r(self, state, event):
        queue = state["reads"].get(event.fields["id"])
        if not queue:
            return
        burst = queue[0]
        index = burst.beat_piece[burst.seen] if burst.seen < burst.beats else None
        burst.seen += 1
        if burst.seen >= burst.beats:
            queue.popleft()
        if index is None:
            return
        insertion = burst.inserts[index]
        if insertion is not None and insertion.last is None:
            # forwarded or served, its stage 2 was before this beat
            insertion.last = event.cycle

    def _aw(self, state, event):
        ax = event.fields["ax"]
        if slverr(ax):
            geometry, beat_piece = [], [None] * ax.beats
        else:
            geometry = pieces(ax)
            beat_piece = []
            for index, piece in enumerate(geometry):
                beat_piece += [index] * len(piece.beats)
        burst = _WriteBurst(event.cycle, geometry, [], beat_piece,
                            [len(piece.beats) for piece in geometry], [0] * len(geometry),
                            ax.beats)
        state["awaiting_w"].append(burst)
        state["awaiting_b"].append(burst)
        while state["early_w"] and state["awaiting_w"]:
            cycle, strb = state["early_w"].popleft()
            self._w(state, event.port, cycle, strb)

    def _w(self, state, port, cycle, strb):
        burst = state["awaiting_w"][0]
        beat_index = burst.seen
        burst.seen += 1
        if burst.seen >= burst.beats:
            state["awaiting_w"].popleft()
        index = burst.beat_piece[beat_index] if beat_index < len(burst.beat_piece) else None
        if index is None:
            return
        piece = burst.geometry[index]
        beat = next(b for b in piece.beats if b.index == beat_index)
        for lane in range(beat.lower, beat.upper + 1):
            if (strb >> lane) & 1:
                burst.masks[index] |= 1 << (beat.base + lane - piece.block)
        burst.beats_left[index] -= 1
        if burst.beats_left[index] == 0 and whole_words(burst.masks[index]) is None:
            burst.inserts.append(self.add("fill", port, piece.block, max(burst.t_aw, cycle)))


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
    carries every write of its group whose data WR has issued and is not yet carried, except
    a write that a piece in insertion pins or holds a read on as the check WR is chosen. Such
    a write is carried by the next check WR of its group, so the WRs of a group start with a
    data WR and hold two check WRs in a row only after a write was left out. No data RD of a
    piece is issued between its data WR and its check WR.

    Left-out writes: one piece is in insertion stage 2 per cycle and it pins or holds only
    the latest write to its own address, so a check WR leaves out at most one write. The pin
    or hold cannot be seen at the ports, so each left-out write is matched with its own read
    piece, or write piece that writes a word in part (its fill), of the same location. The
    piece's address handshake, and for a write its last beat in the piece, must be at least
    INSERTION_DELAY cycles before the check WR, and its first R beat, or the B of its burst
    plus B_LEAD, must not be before the check WR. Which write the piece met, and whether it
    was in insertion in exactly that cycle rather than within those bounds, cannot be seen.
    A write left out of two check WRs of its group in a row fails.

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
                      "check_wr_pieces": 0, "left_out": 0, "evicting_check_rd": 0}
        self.since_reset = dict(self.stats)
        self.carried = {}
        self.data_reads = []
        self.left_outs = []
        self.left_out_leads = []
        # (data WR, check WR that left it out, check WR that carried it)
        self.carries = []
        self.ports = None
        self._open_row = {}
        self._wr_queue = []
        self._reset_state()
        device.watchers.append(self)

    def watch_ports(self, port_pieces):
        """Take the read and write pieces of this channel from a PortPieces."""
        self.ports = port_pieces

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
        # pieces in flight are dropped, so left-out writes are matched with what came before
        self.errors += self._unmatched_left_outs()
        self.left_outs = []
        if self.ports is not None:
            self.ports.reset(cycle)
            self.ports.take(self.channel)
        self._open_row.clear()
        self.since_reset = dict.fromkeys(self.since_reset, 0)
        self._flush(cycle, "reset")

    def _count(self, name, amount=1):
        self.stats[name] += amount
        self.since_reset[name] += amount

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
        left_before = any(state.left_out for key, state in self.pieces.items()
                          if (key[0], key[1], key[2] >> 3) == cas.group)
        if not order:
            self._fail(cas, "check WR before any data WR of its group")
        elif order[-1] == "C" and not left_before:
            self._fail(cas, "two check WRs of one group in a row, and the first left no "
                            "write out")
        order.append("C")
        left_now = []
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
                # a pin or hold as the check WR is chosen leaves the write to the next one
                if state.left_out:
                    self.errors.append(
                        f"channel {self.channel}: cycle {cas.cycle}: the check WR of group "
                        f"(bank {bank}, row {row:#x}, group {index}) leaves out the write to "
                        f"col {col} (data WR in cycle {state.pending.cycle}) again. The check "
                        f"WR of the group in cycle {state.left_by.cycle} left it out, so "
                        f"this one must carry it")
                left_now.append(state)
                continue
            if state.left_out:
                self.carries.append((state.pending, state.left_by, cas))
            state.left_out = False
            state.left_by = None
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
        if len(left_now) > 1:
            self._fail(cas, f"leaves out {len(left_now)} writes, but one piece in insertion "
                            f"pins or holds at most one")
        for state in left_now:
            if not state.left_out:
                state.left_by = cas
            state.left_out = True
            self.left_outs.append((cas, state.pending))
        self._count("left_out", len(left_now))

    def _unmatched_left_outs(self):
        """Left-out writes for which no read or partial write of the piece can have been in
        insertion, each piece matched once (earliest-ending first, which finds a match for
        every write whenever one exists)."""
        if not self.left_outs:
            return []
        found = self.ports.of(self.channel) if self.ports is not None else {}
        used = set()
        errors = []
        for cas, data_wr in sorted(self.left_outs, key=lambda item: item[0].cycle):
            key = (data_wr.bank, data_wr.row, data_wr.col)
            choices = [piece for piece in found.get(key, [])
                       if id(piece) not in used and piece.covers(cas.cycle)]
            if choices:
                best = min(choices, key=lambda piece: (piece.last is None,
                                                       piece.last or 0, piece.ready))
                used.add(id(best))
                self.left_out_leads.append(cas.cycle - best.ready)
                continue
            near = [str(piece) for piece in found.get(key, [])][-3:]
            seen = "; ".join(near) if near else "none"
            errors.append(f"channel {self.channel}: {cas}: leaves out col {data_wr.col} "
                          f"({data_wr}) with no read or partial write of the piece that "
                          f"can be in insertion (pieces of the location: {seen})")
        return errors

    # results

    def pending_pieces(self):
        return sorted(key for key, state in self.pieces.items() if state.pending is not None)

    def check(self, write_queue_empty=False):
        """Raise on the first broken rule. With `write_queue_empty`, every data WR must
        also have been carried by a check WR."""
        errors = list(self.errors) + self._unmatched_left_outs()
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
        figures = dict(self.stats)
        if self.left_out_leads:
            figures["left_out_lead_min"] = min(self.left_out_leads)
        return figures
