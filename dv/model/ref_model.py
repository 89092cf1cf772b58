"""Transaction-level reference model: a sequential byte memory with the AXI ordering rules,
fed only with the handshakes seen at the ports.

Each 64-byte block, keyed by its device location, holds the set of contents it may have
after its retired writes (normally one) and the write pieces not yet retired. A read is
checked at its RLAST against every arrival order that the port specification allows
("Outcomes on one address"), and the possible contents are narrowed to those it agrees
with. A write piece retires once its B is in, no open read of its block may still miss it,
and no younger write can still land before it. Methods take the cycle of the handshake and
raise RefModelError on a violation.
"""

from collections import Counter, deque
from dataclasses import dataclass, field

from model.burst import (DECERR, OKAY, PIECE_BYTES, RESP_NAMES, SLVERR, Ax, byte_bits, pieces,
                         slverr)
from model.pattern import initial_piece

FULL_MASK = (1 << PIECE_BYTES) - 1
SEARCH_LIMIT = 200_000
CANDIDATE_LIMIT = 256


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
    base: dict
    pending: list = field(default_factory=list)
    reads: list = field(default_factory=list)
    written: int = 0
    floors: dict = field(default_factory=dict)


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
                 raise_errors=True):
        self.map = address_map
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
            content = int.from_bytes(initial_piece(*key), "little")
            block = Block(key, {(content, 0): None})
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

    def _at_boundary(self, burst):
        if burst.slverr:
            return True
        return (burst.beats_seen - 1) in burst.piece_last_beat

    # retiring and checking

    def _retire(self, block, cycle):
        pending = block.pending
        if not pending:
            return
        count = 0
        for k in range(len(pending), 0, -1):
            prefix = pending[:k]
            if any(write.t_b is None for write in prefix):
                continue
            if any(not all(write.before(later) for write in prefix) for later in pending[k:]):
                continue
            latest_b = max(write.t_b for write in prefix)
            if any(read.t_ar <= latest_b for read in block.reads):
                continue
            count = k
            break
        if count == 0:
            return
        prefix = pending[:count]
        every = (1 << count) - 1
        base = {}
        for content, undefined in block.base:
            for chosen, value in self._orders(prefix, content, undefined, every, every, cycle):
                if chosen == every:
                    base[value] = None
        if len(base) > CANDIDATE_LIMIT:
            self.fail(cycle, f"block {block.key}: {len(base)} possible contents, too many "
                             f"writes in flight to one block for the model")
        block.base = base
        retired = {write.uid for write in prefix}
        for write in prefix:
            block.written |= write.mask
        del pending[:count]
        for port, floors in block.floors.items():
            block.floors[port] = [(order, seen - retired) for order, seen in floors
                                  if seen - retired]
        self.stats["retired"] += count

    def _orders(self, writes, content, undefined, allowed, must, cycle):
        """(chosen, (content, undefined)) for every allowed arrival prefix of `writes`.

        A prefix is a set of pieces closed under `before`, applied in an order that respects
        it. `allowed` and `must` are bit masks over `writes`, and only prefixes that contain
        `must` are returned.
        """
        preds = []
        for i, write in enumerate(writes):
            mask = 0
            for j, other in enumerate(writes):
                if j != i and other.before(write):
                    mask |= 1 << j
            preds.append(mask)
        seen = set()
        stack = [(0, content, undefined)]
        results = []
        while stack:
            node = stack.pop()
            if node in seen:
                continue
            seen.add(node)
            if len(seen) > SEARCH_LIMIT:
                self.fail(cycle, "reference model search limit reached, too many writes in "
                                 "flight to one block")
                return results
            chosen, value, undef = node
            if chosen & must == must:
                results.append((chosen, (value, undef)))
            for i, write in enumerate(writes):
                bit = 1 << i
                if chosen & bit or not allowed & bit or preds[i] & ~chosen:
                    continue
                bits = byte_bits(write.mask)
                stack.append((chosen | bit, (value & ~bits) | (write.data & bits),
                              undef & ~write.mask))
        return results

    def _check_read(self, cycle, burst):
        touched = set()
        for read in burst.pieces:
            if read.decerr:
                continue
            block = self.blocks[read.key]
            self._check_piece(cycle, burst, read, block)
            block.reads.remove(read)
            touched.add(block.key)
        for key in touched:
            self._retire(self.blocks[key], cycle)

    def _check_piece(self, cycle, burst, read, block):
        pending = block.pending
        allowed = 0
        must = 0
        floor = set()
        for order, seen in block.floors.get(read.port, []):
            if order < read.order:
                floor |= seen
        for i, write in enumerate(pending):
            bit = 1 << i
            if write.t_complete is not None and write.t_complete <= cycle:
                allowed |= bit
            if (write.t_b is not None and write.t_b < read.t_ar) or write.uid in floor:
                must |= bit
        need_bits = byte_bits(read.need)
        matched_base = {}
        seen_always = None
        in_flight = False
        for content, undefined in block.base:
            for chosen, (value, undef) in self._orders(pending, content, undefined, allowed,
                                                       must, cycle):
                check = need_bits & ~byte_bits(undef)
                if (value ^ read.observed) & check:
                    continue
                matched_base[(content, undefined)] = None
                seen_always = chosen if seen_always is None else seen_always & chosen
                if chosen & ~must:
                    in_flight = True
        self.stats["read_pieces"] += 1
        if not matched_base:
            expected = []
            for content, undefined in block.base:
                for _, (value, undef) in self._orders(pending, content, undefined, allowed,
                                                      must, cycle):
                    expected.append(_show(value, read.need & ~undef))
            writes = "; ".join(str(write) for write in pending) or "none"
            self.fail(cycle, f"port {burst.port} read burst {burst.ax} (AR in cycle "
                             f"{burst.t_ar}), piece at {read.block:#x}: returned "
                             f"{_show(read.observed, read.need)}, allowed "
                             f"{' or '.join(expected[:4])}{' ...' if len(expected) > 4 else ''}"
                             f". Writes in flight to the block: {writes}")
            return
        if len(matched_base) < len(block.base):
            self.stats["pruned"] += 1
        block.base = matched_base
        if allowed & ~must:
            self.stats["reads_in_flight"] += 1
        if in_flight:
            self.stats["reads_saw_in_flight"] += 1
        seen_uids = frozenset(pending[i].uid for i in range(len(pending))
                              if (seen_always >> i) & 1)
        if seen_uids:
            block.floors.setdefault(read.port, []).append((read.order, seen_uids))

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
            content = int.from_bytes(initial_piece(*block.key), "little")
            block.base = {(content, written): None}
            block.pending = []
            block.reads = []
            block.floors = {}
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

    def read_piece(self, address, cycle=None):
        """Every 64-byte content that the block of `address` may hold once the writes that
        have arrived are complete: those with B in, and any subset of the others."""
        block = self._block(address)
        pending = block.pending
        allowed = 0
        must = 0
        for i, write in enumerate(pending):
            if write.t_complete is not None:
                allowed |= 1 << i
            if write.t_b is not None:
                must |= 1 << i
        values = {}
        for content, undefined in block.base:
            for _, (value, undef) in self._orders(pending, content, undefined, allowed, must,
                                                  cycle):
                if undef:
                    raise RefModelError(f"block {block.key} has bytes {undef:#x} undefined "
                                        f"since a reset")
                values[value.to_bytes(PIECE_BYTES, "little")] = None
        return list(values)

    def expected(self, address):
        """The one content of a block with nothing in flight, else None."""
        block = self._block(address)
        if block.pending or len(block.base) != 1:
            return None
        (content, undefined), = block.base
        if undefined:
            return None
        return content.to_bytes(PIECE_BYTES, "little")


def _show(value, mask):
    text = []
    for offset in range(PIECE_BYTES):
        text.append(f"{(value >> (8 * offset)) & 0xFF:02x}" if (mask >> offset) & 1 else "..")
    return "".join(text)

