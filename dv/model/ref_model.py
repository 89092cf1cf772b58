"""Transaction-level reference model: a sequential byte memory with the AXI ordering rules,
fed only with the handshakes seen at the ports.

Each 64-byte block, keyed by its device location, holds the value of every byte after its
retired writes, and the write pieces not yet retired. A read piece is checked at its RLAST
against the port specification ("Outcomes on one address"): the bytes it shows must all come
from one arrival order, in which some of the writes in flight have arrived, each whole.
Writes known to arrive before the read are those with B before the AR, those seen by an
earlier read of the same port or by a read answered before the AR, and every write ahead of
one of these. A byte that only one write explains means that write arrived after every other
arrived writer of the byte, and the orders found this way must not form a cycle. Bytes that
several writes explain, because they wrote equal values, are then tried one write at a time
within a fixed number of states, so the work never grows with the orders of all writes in
flight.

A write piece retires once its B is in, no open read of its block may still miss it, and
every younger write lands after it. A byte whose last writers agree takes their value. The
last writers of a byte that they leave open stay pending with that byte, so a later read
still sees each of them whole. Methods take the cycle of the handshake and raise
RefModelError on a violation.

``initial(channel, bank, row, col)`` gives the content of a block before any write (the shared
initial pattern by default). ``error_words`` maps a block key to a mask of its 64-bit words
that inline ECC finds uncorrectable. A read piece that needs a byte of such a word must return
``SLVERR`` and zero data on each of its beats.
"""

from collections import Counter, deque
from dataclasses import dataclass, field

from model.burst import DECERR, OKAY, PIECE_BYTES, RESP_NAMES, SLVERR, Ax, pieces, slverr
from model.pattern import initial_piece

FULL_MASK = (1 << PIECE_BYTES) - 1

# states tried for one read piece before it is reported undecided
SEARCH_LIMIT = 20_000


class RefModelError(AssertionError):
    pass


@dataclass(eq=False)
class WritePiece:
    uid: int
    port: int
    order: tuple
    key: tuple
    block: int
    mask: int = 0
    data: int = 0
    t_aw: int = 0
    beats_left: int = 0
    t_complete: int = None
    t_b: int = None

    def before(self, other):
        """True when this piece lands before `other` in every allowed arrival order."""
        if self.port == other.port:
            return self.order < other.order
        return self.t_b is not None and self.t_b < other.t_aw

    def __str__(self):
        state = f"B in cycle {self.t_b}" if self.t_b is not None else "no B yet"
        return (f"write piece of port {self.port} (AW in cycle {self.t_aw}, {state}, "
                f"mask {self.mask:#018x})")


@dataclass(eq=False)
class WriteBurst:
    port: int
    seq: int
    ax: Ax
    t_aw: int
    resp: int
    geometry: list
    pieces: list
    beat_piece: list
    beats_seen: int = 0
    t_last_w: int = None


@dataclass(eq=False)
class ReadPiece:
    port: int
    order: tuple
    key: tuple
    block: int
    need: int
    t_ar: int
    decerr: bool
    observed: int = 0
    seen: int = 0


@dataclass(eq=False)
class ReadBurst:
    port: int
    seq: int
    ax: Ax
    t_ar: int
    slverr: bool
    pieces: list
    beat_piece: list
    beat_geometry: list
    piece_last_beat: set
    beats_seen: int = 0


@dataclass(eq=False)
class Block:
    key: tuple
    base: list
    pending: list = field(default_factory=list)
    reads: list = field(default_factory=list)
    written: int = 0
    seen: list = field(default_factory=list)
    after: dict = field(default_factory=dict)


class _Port:
    def __init__(self):
        self.aw_seq = 0
        self.ar_seq = 0
        self.awaiting_w = deque()
        self.early_w = deque()
        self.awaiting_b = deque()
        self.reads_by_id = {}
        self.reads_in_order = deque()
        self.r_current = None
        self.r_last_beat = None


class RefModel:
    def __init__(self, address_map, num_ports, interleave_disabled=(), log=None,
                 raise_errors=True, initial=None):
        self.map = address_map
        self.initial = initial if initial is not None else initial_piece
        self.error_words = {}
        self.num_ports = num_ports
        self.interleave_disabled = set(interleave_disabled)
        self.log = log
        self.raise_errors = raise_errors
        self.errors = []
        self.blocks = {}
        self.ports = [_Port() for _ in range(num_ports)]
        self.stats = Counter()
        self._uid = 0

    # errors

    def fail(self, cycle, text):
        message = f"cycle {cycle}: {text}"
        self.errors.append(message)
        if self.raise_errors:
            raise RefModelError(message)

    # blocks

    def _block(self, address):
        key = self.map.to_device(address)
        block = self.blocks.get(key)
        if block is None:
            block = Block(key, [frozenset((byte,)) for byte in self.initial(*key)])
            self.blocks[key] = block
        return block

    # write channel

    def aw(self, cycle, port, ax):
        state = self.ports[port]
        state.aw_seq += 1
        seq = state.aw_seq
        if slverr(ax):
            geometry, write_pieces, resp = [], [], SLVERR
            beat_piece = [None] * ax.beats
        else:
            geometry = pieces(ax)
            write_pieces = []
            beat_piece = []
            resp = OKAY
            for index, piece in enumerate(geometry):
                beat_piece += [index] * len(piece.beats)
                if not self.map.in_range(piece.block):
                    resp = DECERR
                    write_pieces.append(None)
                    continue
                self._uid += 1
                block = self._block(piece.block)
                write = WritePiece(self._uid, port, (seq, index), block.key, piece.block,
                                   t_aw=cycle, beats_left=len(piece.beats))
                write_pieces.append(write)
                block.pending.append(write)
        burst = WriteBurst(port, seq, ax, cycle, resp, geometry, write_pieces, beat_piece)
        state.awaiting_b.append(burst)
        state.awaiting_w.append(burst)
        self.stats["aw"] += 1
        while state.early_w and state.awaiting_w:
            self._w_beat(state, *state.early_w.popleft())
        return burst

    def w(self, cycle, port, data, strb, last):
        state = self.ports[port]
        if state.awaiting_w:
            self._w_beat(state, cycle, data, strb, last)
        else:
            state.early_w.append((cycle, data, strb, last))
        self.stats["w"] += 1

    def _w_beat(self, state, cycle, data, strb, last):
        burst = state.awaiting_w[0]
        index = burst.beats_seen
        burst.beats_seen += 1
        final = burst.beats_seen == burst.ax.beats
        if bool(last) != final:
            self.fail(cycle, f"port {burst.port} W beat {index} of burst {burst.ax} has WLAST "
                             f"{int(bool(last))}")
        if final:
            state.awaiting_w.popleft()
            burst.t_last_w = cycle
        piece_index = burst.beat_piece[index]
        if piece_index is None:
            return
        geometry = burst.geometry[piece_index]
        write = burst.pieces[piece_index]
        beat = geometry.beats[[b.index for b in geometry.beats].index(index)]
        if strb & ~beat.lane_mask:
            self.fail(cycle, f"port {burst.port} W beat {index} of burst {burst.ax} strobes "
                             f"lanes {strb & ~beat.lane_mask:#x} outside its beat")
        if write is None:
            return
        for lane in range(beat.lower, beat.upper + 1):
            if (strb >> lane) & 1:
                offset = beat.base + lane - write.block
                write.mask |= 1 << offset
                byte = (data >> (8 * lane)) & 0xFF
                write.data = (write.data & ~(0xFF << (8 * offset))) | (byte << (8 * offset))
        write.beats_left -= 1
        if write.beats_left == 0:
            write.t_complete = cycle

    def b(self, cycle, port, bid, resp):
        state = self.ports[port]
        if not state.awaiting_b:
            self.fail(cycle, f"port {port} B (id {bid:#x}) with no write burst outstanding")
            return
        burst = state.awaiting_b.popleft()
        self.stats["b"] += 1
        if bid != burst.ax.id:
            self.fail(cycle, f"port {port} B id {bid:#x}, the oldest burst is {burst.ax}")
        if resp != burst.resp:
            self.fail(cycle, f"port {port} B {RESP_NAMES[resp]} for burst {burst.ax}, "
                             f"expected {RESP_NAMES[burst.resp]}")
        if burst.t_last_w is None or burst.t_last_w >= cycle:
            self.fail(cycle, f"port {port} B for burst {burst.ax} before its last W beat")
        touched = set()
        for write in burst.pieces:
            if write is not None:
                write.t_b = cycle
                touched.add(write.key)
        for key in touched:
            self._retire(self.blocks[key], cycle)

    # read channel

    def ar(self, cycle, port, ax):
        state = self.ports[port]
        state.ar_seq += 1
        seq = state.ar_seq
        error = slverr(ax)
        read_pieces, beat_piece, beat_geometry, last_beats = [], [], [], set()
        if not error:
            for index, piece in enumerate(pieces(ax)):
                decerr = not self.map.in_range(piece.block)
                key = self.map.to_device(piece.block)
                read = ReadPiece(port, (seq, index), key, piece.block, piece.need, cycle,
                                 decerr)
                read_pieces.append(read)
                beat_piece += [index] * len(piece.beats)
                beat_geometry += piece.beats
                last_beats.add(piece.beats[-1].index)
                if not decerr:
                    self._block(piece.block).reads.append(read)
                    self.stats["read_pieces_accepted"] += 1
        burst = ReadBurst(port, seq, ax, cycle, error, read_pieces, beat_piece, beat_geometry,
                          last_beats)
        state.reads_by_id.setdefault(ax.id, deque()).append(burst)
        state.reads_in_order.append(burst)
        self.stats["ar"] += 1
        return burst

    def r(self, cycle, port, rid, data, resp, last):
        state = self.ports[port]
        queue = state.reads_by_id.get(rid)
        if not queue:
            self.fail(cycle, f"port {port} R beat with id {rid:#x} and no read outstanding "
                             f"for that id")
            return
        burst = queue[0]
        self.stats["r"] += 1

        # ordering and interleaving
        current = state.r_current
        if current is not None and current is not burst and not self._at_boundary(current):
            self.fail(cycle, f"port {port} R switches from burst {current.ax} after beat "
                             f"{current.beats_seen - 1} to burst {burst.ax} inside a piece")
        if port in self.interleave_disabled and state.reads_in_order[0] is not burst:
            self.fail(cycle, f"port {port} has interleaving disabled and returns burst "
                             f"{burst.ax} before the older burst {state.reads_in_order[0].ax}")
        state.r_current = burst

        index = burst.beats_seen
        burst.beats_seen += 1
        final = burst.beats_seen == burst.ax.beats
        if bool(last) != final:
            self.fail(cycle, f"port {port} R beat {index} of burst {burst.ax} has RLAST "
                             f"{int(bool(last))}")

        # response and data
        if burst.slverr:
            expected = SLVERR
        elif burst.pieces[burst.beat_piece[index]].decerr:
            expected = DECERR
        elif self._uncorrectable(burst.pieces[burst.beat_piece[index]]):
            expected = SLVERR
        else:
            expected = OKAY
        if resp != expected:
            self.fail(cycle, f"port {port} R beat {index} of burst {burst.ax}: "
                             f"{RESP_NAMES.get(resp, resp)}, expected {RESP_NAMES[expected]}")
        if expected != OKAY:
            if data:
                self.fail(cycle, f"port {port} R beat {index} of burst {burst.ax}: "
                                 f"{RESP_NAMES[expected]} with nonzero data")
        else:
            read = burst.pieces[burst.beat_piece[index]]
            beat = burst.beat_geometry[index]
            for lane in range(beat.lower, beat.upper + 1):
                offset = beat.base + lane - read.block
                read.observed |= ((data >> (8 * lane)) & 0xFF) << (8 * offset)

        if final:
            queue.popleft()
            state.reads_in_order.remove(burst)
            state.r_current = None
            self._check_read(cycle, burst)

    def _uncorrectable(self, read):
        words = self.error_words.get(read.key, 0)
        need = sum(0xFF << (8 * word) for word in range(8) if (words >> word) & 1)
        return bool(read.need & need)

    def _at_boundary(self, burst):
        if burst.slverr:
            return True
        return (burst.beats_seen - 1) in burst.piece_last_beat

    # retiring and checking

    def _order(self, block, writes):
        """For each write, bit masks of the writes known to land before it and after it."""
        index = {write.uid: i for i, write in enumerate(writes)}
        after = [0] * len(writes)
        for i, write in enumerate(writes):
            for j in range(i + 1, len(writes)):
                if write.before(writes[j]):
                    after[i] |= 1 << j
            for uid in block.after.get(write.uid, ()):
                if uid in index:
                    after[i] |= 1 << index[uid]

        # transitive closure over bit masks
        for k in range(len(writes)):
            bit = 1 << k
            for i in range(len(writes)):
                if after[i] & bit:
                    after[i] |= after[k]
        earlier = [0] * len(writes)
        for i in range(len(writes)):
            rest = after[i]
            while rest:
                low = rest & -rest
                earlier[low.bit_length() - 1] |= 1 << i
                rest ^= low
        return earlier, after

    def _retire(self, block, cycle):
        pending = block.pending
        if not pending:
            return
        earlier, after = self._order(block, pending)
        count = 0
        for k in range(len(pending), 0, -1):
            prefix = pending[:k]
            if any(write.t_b is None for write in prefix):
                continue
            rest = ((1 << len(pending)) - 1) & ~((1 << k) - 1)
            if any(after[i] & rest != rest for i in range(k)):
                continue
            latest_b = max(write.t_b for write in prefix)
            if any(read.t_ar <= latest_b for read in block.reads):
                continue
            count = k
            break
        if count == 0:
            return

        # a byte whose last writers agree takes their value; otherwise those writers stay
        # pending with that byte alone, so each keeps its bytes together
        prefix_bits = (1 << count) - 1
        base = list(block.base)
        kept = [0] * count
        for offset in range(PIECE_BYTES):
            writers = 0
            for i in range(count):
                if (pending[i].mask >> offset) & 1:
                    writers |= 1 << i
            if not writers:
                continue
            last = [i for i in _bits(writers) if not after[i] & writers & prefix_bits]
            values = {(pending[i].data >> (8 * offset)) & 0xFF for i in last}
            if len(values) == 1:
                base[offset] = frozenset(values)
            else:
                for i in last:
                    kept[i] |= 1 << offset
        block.base = base

        # keep the order of the writes that stay, including what it owed to those that go
        staying = [i for i in range(count) if kept[i]]
        for i in staying:
            later = {pending[j].uid for j in staying if (after[i] >> j) & 1}
            if later:
                block.after[pending[i].uid] = block.after.get(pending[i].uid, set()) | later
        retired = set()
        for i in range(count):
            write = pending[i]
            block.written |= write.mask
            if kept[i]:
                write.mask = kept[i]
            else:
                retired.add(write.uid)
                block.after.pop(write.uid, None)
        if not retired:
            return
        for uid in list(block.after):
            block.after[uid] = block.after[uid] - retired
            if not block.after[uid]:
                del block.after[uid]
        block.pending = [write for write in pending if write.uid not in retired]
        block.seen = [(port, order, t_last, uids - retired)
                      for port, order, t_last, uids in block.seen if uids - retired]
        self.stats["retired"] += len(retired)

    def _solve(self, block, need, observed, must, allowed):
        """Find one arrival order of the pending writes that gives every byte the read shows.

        `must` and `allowed` are bit masks over the pending writes: those known to have
        arrived before the read and those that may have. A byte can come from a write that
        arrived and that no other arrived writer of the byte follows, or from the retired
        content when no writer of it arrived. Choices that only one write explains are
        followed first, each adding an arrival or an order, and a cycle in the order means
        the bytes shown tear a write. Bytes that several writes could give are tried one at
        a time, up to SEARCH_LIMIT states, and a read still undecided then fails.
        Returns a Solution whose `bad` holds the reason when no order exists.
        """
        pending = block.pending
        earlier, after = self._order(block, pending)
        solution = Solution(must=must, absent=0, observed=observed)
        state = _State(list(after), list(earlier), must,
                       ((1 << len(pending)) - 1) & ~allowed)
        bytes_shown = []
        for offset in range(PIECE_BYTES):
            if not (need >> offset) & 1:
                continue
            shown = (observed >> (8 * offset)) & 0xFF
            writers = sources = 0
            for i, write in enumerate(pending):
                if (write.mask >> offset) & 1:
                    writers |= 1 << i
                    if (write.data >> (8 * offset)) & 0xFF == shown:
                        sources |= 1 << i
            base = block.base[offset]
            bytes_shown.append(_Byte(offset, shown, writers, sources,
                                     base is None or shown in base))

        alone = state.copy()
        failure = self._propagate(block, bytes_shown, state)
        if failure is not None:
            offset = failure[0]
            byte = next((b for b in bytes_shown if b.offset == offset), None)
            if byte is not None and self._explained_alone(byte, alone):
                failure = (None, f"byte {offset} is {byte.shown:02x}, which the other bytes "
                                 f"shown rule out, so the read tears a write (allowed "
                                 f"{failure[1]})")
            solution.bad.append(failure)
            return solution
        solution.must = state.inside
        solution.absent = state.outside
        solution.edges = list(state.edges)
        solution.pins = [byte.offset for byte in bytes_shown
                         if byte.offset in state.chosen and state.chosen[byte.offset] is None]

        budget = [SEARCH_LIMIT]
        found = self._search(block, bytes_shown, state, budget)
        used = SEARCH_LIMIT - budget[0]
        self.stats["search_states"] += used
        self.stats["search_states_max"] = max(self.stats["search_states_max"], used)
        if found is None:
            if budget[0] <= 0:
                reason = (f"no arrival order of the writes was found among {SEARCH_LIMIT} "
                          f"tried, so the read is undecided")
            else:
                reason = ("no single arrival order of the writes gives every byte shown, so "
                          "the read tears a write")
            solution.bad.append((None, reason))
        return solution

    def _search(self, block, bytes_shown, state, budget):
        """A state that settles every byte, trying the writes of the least open byte in
        turn, or None."""
        budget[0] -= 1
        if budget[0] < 0:
            return None
        choice = None
        for byte in bytes_shown:
            if byte.offset in state.chosen:
                continue
            present = byte.writers & state.inside
            if present:
                last = [i for i in _bits(present) if not state.succ[i] & present]
                if all((byte.sources >> i) & 1 for i in last):
                    continue
            elif byte.from_base:
                continue
            options = state.options(byte)
            count = _count(options) + (byte.from_base and not present)
            if choice is None or count < choice[0]:
                choice = (count, byte, options)
        if choice is None:
            return state
        _, byte, options = choice
        trials = [None] if byte.from_base and not byte.writers & state.inside else []
        trials += list(_bits(options))
        for source in trials:
            trial = state.copy()
            trial.chosen[byte.offset] = source
            if self._propagate(block, bytes_shown, trial) is None:
                found = self._search(block, bytes_shown, trial, budget)
                if found is not None:
                    return found
            if budget[0] < 0:
                return None
        return None

    def _propagate(self, block, bytes_shown, state):
        """Apply every byte that has one explanation left until nothing changes. Returns
        None, or the (offset, reason) that no explanation is left for."""
        pending = block.pending
        changed = True
        while changed:
            changed = False
            inside = state.inside
            for i in _bits(inside):
                inside |= state.pred[i]
            outside = state.outside
            for i in _bits(outside):
                outside |= state.succ[i]
            state.inside, state.outside = inside, outside
            if inside & outside:
                return (None, "the bytes shown need a write both arrived and not arrived")
            for byte in bytes_shown:
                present = byte.writers & state.inside
                chosen = state.chosen.get(byte.offset, -1)
                options = state.options(byte)
                from_base = byte.from_base and not present
                if chosen is None:
                    options, from_base = 0, not present
                elif chosen >= 0:
                    options, from_base = options & (1 << chosen), False
                count = _count(options) + from_base
                if count == 0:
                    return (byte.offset, self._allowed_text(block, byte, state))
                if count > 1:
                    continue
                if from_base:
                    state.chosen.setdefault(byte.offset, None)
                    if byte.writers & ~state.outside:
                        state.outside |= byte.writers
                        changed = True
                    continue
                source = options.bit_length() - 1
                state.chosen.setdefault(byte.offset, source)
                if not (state.inside >> source) & 1:
                    state.inside |= 1 << source
                    present |= 1 << source
                    changed = True
                for other in _bits(present & ~(1 << source)):
                    if (state.succ[other] >> source) & 1:
                        continue
                    if not state.order(other, source):
                        return (None, f"byte {byte.offset} is {byte.shown:02x}, which only "
                                      f"the {pending[source]} gives, and other bytes shown "
                                      f"need the {pending[other]} to land after it, so the "
                                      f"read tears a write")
                    changed = True
                late = byte.writers & state.succ[source] & ~state.outside
                if late:
                    state.outside |= late
                    changed = True
        return None

    @staticmethod
    def _explained_alone(byte, state):
        """True when the byte, were it the only one shown, could be read."""
        inside = state.inside
        for i in _bits(inside):
            inside |= state.pred[i]
        outside = state.outside
        for i in _bits(outside):
            outside |= state.succ[i]
        present = byte.writers & inside
        if byte.from_base and not present:
            return True
        return any(not state.succ[i] & present for i in _bits(byte.sources & ~outside))

    @staticmethod
    def _allowed_text(block, byte, state):
        present = byte.writers & state.inside
        options = set()
        for i in _bits(byte.writers & ~state.outside):
            if not state.succ[i] & present:
                options.add(f"{(block.pending[i].data >> (8 * byte.offset)) & 0xFF:02x}")
        base = block.base[byte.offset]
        if not present:
            options |= {"any"} if base is None else {f"{value:02x}" for value in base}
        return " or ".join(sorted(options)) or "nothing"

    def _learn(self, block, solution):
        """Keep what every explanation of a checked read shares: the orders it forced
        between arrived writes, and the retired content of bytes only it can explain."""
        pending = block.pending
        for first, last in solution.edges:
            block.after.setdefault(pending[first].uid, set()).add(pending[last].uid)
        for offset in solution.pins:
            base = block.base[offset]
            if base is None or len(base) > 1:
                block.base[offset] = frozenset((solution.observed_byte(offset),))

    def _check_read(self, cycle, burst):
        touched = set()
        for read in burst.pieces:
            if read.decerr:
                continue
            block = self.blocks[read.key]
            if self._uncorrectable(read):
                self.stats["read_pieces_with_errors"] += 1
            else:
                self._check_piece(cycle, burst, read, block)
            block.reads.remove(read)
            touched.add(block.key)
        for key in touched:
            self._retire(self.blocks[key], cycle)

    def _check_piece(self, cycle, burst, read, block):
        pending = block.pending
        floor = set()
        for port, order, t_last, uids in block.seen:
            if (port == read.port and order < read.order) or t_last < read.t_ar:
                floor |= uids
        allowed = 0
        must = 0
        for i, write in enumerate(pending):
            bit = 1 << i
            if write.t_complete is not None and write.t_complete <= cycle:
                allowed |= bit
            if (write.t_b is not None and write.t_b < read.t_ar) or write.uid in floor:
                must |= bit
        solution = self._solve(block, read.need, read.observed, must, allowed)
        self.stats["read_pieces"] += 1
        if solution.bad:
            offset, text = solution.bad[0]
            where = "" if offset is None else (f" byte {offset} is "
                                               f"{solution.observed_byte(offset):02x}, "
                                               f"allowed {text}")
            reason = f" {text}" if offset is None else ""
            writes = "; ".join(str(write) for write in pending) or "none"
            self.fail(cycle, f"port {burst.port} read burst {burst.ax} (AR in cycle "
                             f"{burst.t_ar}), piece at {read.block:#x}: returned "
                             f"{_show(read.observed, read.need)},{where}{reason}. Writes in "
                             f"flight to the block: {writes}")
            return
        self._learn(block, solution)
        if allowed & ~must:
            self.stats["reads_in_flight"] += 1
        if solution.must & ~must:
            self.stats["reads_saw_in_flight"] += 1
        uids = frozenset(pending[i].uid for i in range(len(pending))
                         if (solution.must >> i) & 1)
        if uids:
            block.seen.append((read.port, read.order, cycle, uids))

    # reset and end of test

    def reset(self, cycle):
        """Controller reset: in-flight bursts are dropped and written bytes become undefined."""
        for port in self.ports:
            for queue in port.reads_by_id.values():
                self.stats["dropped_reads"] += len(queue)
            self.stats["dropped_writes"] += len(port.awaiting_b)
        self.ports = [_Port() for _ in range(self.num_ports)]
        for block in self.blocks.values():
            written = block.written
            for write in block.pending:
                written |= write.mask
            content = self.initial(*block.key)
            block.base = [None if (written >> offset) & 1 else frozenset((content[offset],))
                          for offset in range(PIECE_BYTES)]
            block.pending = []
            block.reads = []
            block.seen = []
            block.after = {}
            block.written = written

    def outstanding(self):
        """Bursts accepted and not yet answered, per port: (writes, reads)."""
        return [(len(port.awaiting_b), len(port.reads_in_order)) for port in self.ports]

    def describe_outstanding(self, limit=6):
        """Text listing the oldest unanswered bursts of every port."""
        lines = []
        for index, port in enumerate(self.ports):
            for burst in list(port.awaiting_b)[:limit]:
                lines.append(f"port {index} write {burst.ax} AW cycle {burst.t_aw}, "
                             f"{burst.beats_seen} W beats")
            for burst in list(port.reads_in_order)[:limit]:
                lines.append(f"port {index} read {burst.ax} AR cycle {burst.t_ar}, "
                             f"{burst.beats_seen} R beats")
        return "\n".join(lines)

    def idle(self):
        return all(writes == 0 and reads == 0 for writes, reads in self.outstanding())

    def finish(self, cycle):
        """End of test: every accepted burst answered exactly once, no stray W beats."""
        for index, port in enumerate(self.ports):
            for burst in port.awaiting_b:
                self.fail(cycle, f"port {index} write burst {burst.ax} (AW in cycle "
                                 f"{burst.t_aw}) never answered")
            for burst in port.reads_in_order:
                self.fail(cycle, f"port {index} read burst {burst.ax} (AR in cycle "
                                 f"{burst.t_ar}) answered with {burst.beats_seen} of "
                                 f"{burst.ax.beats} beats")
            if port.early_w:
                self.fail(cycle, f"port {index} accepted {len(port.early_w)} W beats with no "
                                 f"write burst")

    # queries

    def read_piece(self, address):
        """The 64-byte contents that the block of `address` may hold once the writes that
        have arrived are complete: those with B in, and any of the others. The answer tests
        a content with `in`."""
        return AllowedContents(self, self._block(address))

    def expected(self, address):
        """The one content of a block with nothing in flight, else None."""
        block = self._block(address)
        if block.pending or any(base is None or len(base) != 1 for base in block.base):
            return None
        return bytes(next(iter(base)) for base in block.base)


@dataclass
class Solution:
    must: int
    absent: int
    bad: list = field(default_factory=list)
    edges: list = field(default_factory=list)
    pins: list = field(default_factory=list)
    observed: int = 0

    def observed_byte(self, offset):
        return (self.observed >> (8 * offset)) & 0xFF


@dataclass
class _Byte:
    offset: int
    shown: int
    writers: int
    sources: int
    from_base: bool


class _State:
    """One partial explanation of a read: the writes known to have arrived (`inside`) and
    not to have arrived (`outside`), the order of the writes closed under transitivity, and
    the write chosen for each settled byte (None for the retired content)."""

    def __init__(self, succ, pred, inside, outside, edges=None, chosen=None):
        self.succ = succ
        self.pred = pred
        self.inside = inside
        self.outside = outside
        self.edges = edges if edges is not None else []
        self.chosen = chosen if chosen is not None else {}

    def copy(self):
        return _State(list(self.succ), list(self.pred), self.inside, self.outside,
                      list(self.edges), dict(self.chosen))

    def options(self, byte):
        """Writes that may give the byte: not known absent, and no arrived writer of the
        byte is known to land after them."""
        present = byte.writers & self.inside
        found = 0
        for i in _bits(byte.sources & ~self.outside):
            if not self.succ[i] & present:
                found |= 1 << i
        return found

    def order(self, first, last):
        """Put `first` before `last`; False when that closes a cycle."""
        if first == last or (self.succ[last] >> first) & 1:
            return False
        ahead = self.pred[first] | (1 << first)
        behind = self.succ[last] | (1 << last)
        for i in _bits(ahead):
            self.succ[i] |= behind
        for i in _bits(behind):
            self.pred[i] |= ahead
        self.edges.append((first, last))
        return True


def _bits(mask):
    while mask:
        low = mask & -mask
        yield low.bit_length() - 1
        mask ^= low


def _count(mask):
    return bin(mask).count("1")


class AllowedContents:
    """Membership test of a block's allowed contents against the model's current state."""

    def __init__(self, model, block):
        self.model = model
        self.block = block

    def __contains__(self, content):
        return self.allows(content, FULL_MASK)

    def allows(self, content, mask):
        """Whether the bytes of `content` at the offsets of `mask` are allowed."""
        block = self.block
        must = 0
        allowed = 0
        floor = set()
        for _, _, _, uids in block.seen:
            floor |= uids
        for i, write in enumerate(block.pending):
            if write.t_complete is not None:
                allowed |= 1 << i
            if write.t_b is not None or write.uid in floor:
                must |= 1 << i
        observed = int.from_bytes(bytes(content), "little")
        return not self.model._solve(block, mask, observed, must, allowed).bad


def _show(value, mask):
    text = []
    for offset in range(PIECE_BYTES):
        text.append(f"{(value >> (8 * offset)) & 0xFF:02x}" if (mask >> offset) & 1 else "..")
    return "".join(text)

