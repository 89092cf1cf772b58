"""Reference model of the transaction queues and hazard rules, written from the insertion table."""

from dataclasses import dataclass, field

PIECE_BYTES = 64
FULL = (1 << PIECE_BYTES) - 1
SEQ_W = 14
PIN_MAX = 127

# packed layouts, most significant field first
DRAM_ADDR = [("row", 18), ("bg", 2), ("ba", 2), ("col", 6)]
ADDR_W = 28
INS_REQ = [("is_write", 1), ("port", 3), ("addr", ADDR_W), ("mask", 64), ("ptag", 6),
           ("line", 6), ("qos", 4)]
PHY_CMD = [("valid", 1), ("cmd", 4), ("bg", 2), ("ba", 2), ("row", 18), ("col", 6),
           ("mr_addr", 8), ("mr_data", 8)]
PHY_CMD_W = 49
OWNER = [("port", 3), ("ptag", 6), ("line", 6)]
OWNER_W = 15
SLOT_CMD = [("cmd", PHY_CMD_W), ("owner", OWNER_W), ("slot", 6)]
SLOT_W = PHY_CMD_W + OWNER_W + 6
SCHED_CFG = [("wr_high_wm", 7), ("wr_low_wm", 7), ("min_batch", 6), ("age_cap", 12),
             ("page_policy", 2), ("page_timeout", 8), ("page_timeout_min", 8),
             ("page_timeout_max", 8), ("fast_act_en", 1)]

CMD_ACT, CMD_RD, CMD_WR, CMD_PRE, CMD_PREA, CMD_REFPB, CMD_REFAB = 1, 2, 3, 4, 5, 6, 7


def pack(layout, **values):
    word = 0
    for name, width in layout:
        word = (word << width) | (values.get(name, 0) & ((1 << width) - 1))
    return word


def unpack(layout, word):
    out = {}
    for name, width in reversed(layout):
        out[name] = word & ((1 << width) - 1)
        word >>= width
    return out


def make_addr(bank, row, col):
    return pack(DRAM_ADDR, row=row, bg=bank >> 2, ba=bank & 3, col=col)


def addr_bank(addr):
    return (addr >> 6) & 0xF


def addr_row(addr):
    return addr >> 10


def seq_of(serial):
    return serial & ((1 << SEQ_W) - 1)


def initial_bytes(addr):
    return bytes(((addr * 131 + k * 29 + 7) ^ (addr >> 3)) & 0xFF for k in range(PIECE_BYTES))


def merge_bytes(old, new, mask):
    return bytes(new[k] if (mask >> k) & 1 else old[k] for k in range(PIECE_BYTES))


@dataclass(eq=False)
class Piece:
    is_write: bool
    addr: int
    mask: int
    port: int
    ptag: int = 0
    line: int = 0
    data: bytes = b""
    serial: int = -1
    expected: bytes = b""
    done: bool = False
    outcome: str = ""

    def owner(self):
        return pack(OWNER, port=self.port, ptag=self.ptag, line=self.line)


@dataclass(eq=False)
class ReadEntry:
    piece: Piece
    born: int
    held_on: object = None
    history: list = field(default_factory=list)


@dataclass(eq=False)
class WriteEntry:
    piece: Piece
    born: int
    mask: int
    data: bytes
    latest: bool = True
    war: set = field(default_factory=set)
    pred: object = None
    pins: int = 0
    history: list = field(default_factory=list)


class QueueModel:
    """Queue contents after each clock edge, and the stage 2 decision of the insertion table.

    A stage 2 decision sees every pick of earlier cycles as done and ignores the picks of
    its own cycle. A new entry that depends on an entry picked in its cycle keeps that
    dependency for one cycle, until clear_stale() drops it.
    """

    def __init__(self, rdq_depth, wrq_depth):
        self.rdq_depth = rdq_depth
        self.wrq_depth = wrq_depth
        self.rdq = {}
        self.wrq = {}
        self.serial = 0
        self.fresh = None
        self.gone_rd = {}
        self.gone_wr = {}
        self.refused = set()
        self.refused_next = set()
        self.blocked = None
        self.blocked_next = None

    def latest_for(self, addr):
        found = [w for w in self.wrq.values() if w.latest and w.piece.addr == addr]
        assert len(found) <= 1, f"two latest writes to {addr:#x} in the model"
        return found[0] if found else None

    def reads_to(self, addr):
        return [r for r in self.rdq.values() if r.piece.addr == addr]

    def writes_to(self, addr):
        return [w for w in self.wrq.values() if w.piece.addr == addr]

    def block_target(self, piece, fwd_ready):
        """Entry that stage 2 pins or merges into, decided before the picks of the cycle.

        A write that was aged or held on in the last cycle takes no new pin or merge, and
        neither does a write that stage 1 did not block from this cycle's pick.
        """
        latest = self.latest_for(piece.addr)
        if latest is None or latest in self.refused or latest is not self.blocked:
            return None
        if piece.is_write:
            if piece.mask == FULL and latest.pins == 0 and not self.reads_to(piece.addr):
                return latest
            return None
        covered = (piece.mask & ~latest.mask) == 0
        if covered and fwd_ready and latest.pins < PIN_MAX:
            return latest
        return None

    def block_ahead(self, piece):
        """Write that the piece in stage 1 blocks from the next cycle's pick.

        Called after this cycle's stage 2 decision and before this cycle's picks: the latest
        write to the address that the piece could pin or merge into, unless it is refused.
        """
        if piece is None:
            return None
        latest = self.latest_for(piece.addr)
        if latest is None or latest in self.refused:
            return None
        if piece.is_write:
            return latest if piece.mask == FULL else None
        return latest if (piece.mask & ~latest.mask) == 0 else None

    def decide(self, piece, wr_pick, fwd_ready):
        latest = self.latest_for(piece.addr)
        target = self.block_target(piece, fwd_ready)
        decision = {"latest": latest, "picked": latest is not None and wr_pick is latest,
                    "block": target}
        if piece.is_write:
            if target is not None:
                decision["kind"] = "merge"
            else:
                decision["kind"] = "chain" if latest is not None else "new"
                decision["pred"] = latest
                decision["war"] = set(self.reads_to(piece.addr))
        else:
            if target is not None:
                decision["kind"] = "forward"
            elif latest is not None:
                decision["kind"] = "held"
            else:
                decision["kind"] = "clean"
            decision["hold"] = latest
        return decision

    def pick_read(self, idx):
        entry = self.rdq.pop(idx)
        self.gone_rd[entry] = idx
        for write in self.wrq.values():
            if write is not self.fresh:
                write.war.discard(entry)
        return entry

    def pick_write(self, idx):
        entry = self.wrq.pop(idx)
        self.gone_wr[entry] = idx
        for read in self.rdq.values():
            if read.held_on is entry:
                read.held_on = None
        for write in self.wrq.values():
            if write.pred is entry and write is not self.fresh:
                write.pred = None
        return entry

    def clear_stale(self):
        """Drop the dependencies of last cycle's new entry on the entries picked with it."""
        for read in self.rdq.values():
            if read.held_on is not None and read.held_on in self.gone_wr:
                read.held_on = None
        for write in self.wrq.values():
            write.war -= set(self.gone_rd)
            if write.pred is not None and write.pred in self.gone_wr:
                write.pred = None
        self.gone_rd = {}
        self.gone_wr = {}
        self.fresh = None

    def insert(self, piece, decision, cycle, write_idx=None):
        if piece.is_write:
            if decision["kind"] == "merge":
                target = decision["latest"]
                target.mask = FULL
                target.data = piece.data
                return target
            if decision["pred"] is not None:
                decision["pred"].latest = False
            entry = WriteEntry(piece=piece, born=cycle, mask=piece.mask, data=piece.data,
                               war=set(decision["war"]), pred=decision["pred"])
            assert write_idx not in self.wrq
            self.wrq[write_idx] = entry
            self.fresh = entry
            return entry
        if decision["kind"] == "forward":
            decision["latest"].pins += 1
            return None
        return ReadEntry(piece=piece, born=cycle, held_on=decision["hold"])

    @staticmethod
    def read_ready(entry):
        return entry.held_on is None

    @staticmethod
    def write_ready(entry):
        return not entry.war and entry.pred is None and entry.pins == 0

    def ideal_urgency(self, cycle, age_cap):
        """Urgency with every dependency level applied at once."""
        def aged(entry):
            return cycle - entry.born - 1 >= age_cap

        # a held read makes its write urgent only once the read is aged, and any held read
        # keeps new pins and merges off its write
        held = {r.held_on for r in self.rdq.values() if r.held_on is not None}
        held_aged = {r.held_on for r in self.rdq.values() if r.held_on is not None and aged(r)}
        direct_w = {w for w in self.wrq.values() if aged(w) or w in held_aged}
        self.refusal = {w for w in self.wrq.values() if aged(w) or w in held}
        urgent_w = set(direct_w)
        frontier = list(direct_w)
        while frontier:
            write = frontier.pop()
            if write.pred is not None and write.pred not in urgent_w:
                urgent_w.add(write.pred)
                frontier.append(write.pred)
        direct_r = {r for r in self.rdq.values() if aged(r)}
        urgent_r = set(direct_r)
        for write in urgent_w:
            urgent_r |= write.war
        return direct_r, urgent_r, direct_w, urgent_w
