"""AXI4 burst arithmetic for 256-bit ports: beat addresses, byte lanes and 64-byte pieces."""

from dataclasses import dataclass, field
from functools import lru_cache

BUS_BYTES = 32
PIECE_BYTES = 64
MAX_SIZE = 5

FIXED, INCR, WRAP, RESERVED = 0, 1, 2, 3
OKAY, EXOKAY, SLVERR, DECERR = 0, 1, 2, 3
RESP_NAMES = {OKAY: "OKAY", EXOKAY: "EXOKAY", SLVERR: "SLVERR", DECERR: "DECERR"}
BURST_NAMES = {FIXED: "FIXED", INCR: "INCR", WRAP: "WRAP", RESERVED: "reserved"}


@dataclass(frozen=True)
class Ax:
    """One AW or AR request as seen at the port."""

    id: int
    addr: int
    len: int
    size: int
    burst: int = INCR
    lock: int = 0
    cache: int = 0
    prot: int = 0
    qos: int = 0

    @property
    def beats(self):
        return self.len + 1

    def __str__(self):
        return (f"id {self.id:#x} addr {self.addr:#x} len {self.len} size {self.size} "
                f"{BURST_NAMES[self.burst]}")


@dataclass
class Beat:
    """Byte lanes of one beat: lanes lower to upper carry bytes base + lower to base + upper."""

    index: int
    base: int
    lower: int
    upper: int

    @property
    def lane_mask(self):
        return ((1 << (self.upper - self.lower + 1)) - 1) << self.lower

    def addresses(self):
        return range(self.base + self.lower, self.base + self.upper + 1)


@dataclass
class Piece:
    """The beats of one burst that fall in one 64-byte block, in beat order."""

    block: int
    beats: list = field(default_factory=list)

    @property
    def need(self):
        """Bytes of the block that the beats touch, bit k for byte block + k."""
        mask = 0
        for beat in self.beats:
            for address in beat.addresses():
                mask |= 1 << (address - self.block)
        return mask


def slverr(ax):
    """True for the requests that the specification answers with SLVERR and no access."""
    if ax.burst == RESERVED or ax.size > MAX_SIZE:
        return True
    return ax.burst == WRAP and ax.beats not in (2, 4, 8, 16)


def beats(ax):
    """Beat lanes of a burst that is not an SLVERR case, in beat order."""
    number_bytes = 1 << ax.size
    aligned = ax.addr & ~(number_bytes - 1)
    total = number_bytes * ax.beats
    wrap_low = (ax.addr // total) * total
    result = []
    for n in range(ax.beats):
        if ax.burst == FIXED or n == 0:
            address = ax.addr
        elif ax.burst == INCR:
            address = aligned + n * number_bytes
        else:
            address = ax.addr + n * number_bytes
            if address >= wrap_low + total:
                address -= total
        base = address & ~(BUS_BYTES - 1)
        lower = address - base
        upper = (address & ~(number_bytes - 1)) + number_bytes - 1 - base
        result.append(Beat(n, base, lower, upper))
    return result


def pieces(ax):
    """Pieces of a burst in order. FIXED bursts give one piece per beat, because every beat
    accesses its bytes again; other bursts start a new piece when the block changes."""
    result = []
    for beat in beats(ax):
        block = beat.base & ~(PIECE_BYTES - 1)
        if ax.burst == FIXED or not result or result[-1].block != block:
            result.append(Piece(block))
        result[-1].beats.append(beat)
    return result


@lru_cache(maxsize=4096)
def byte_bits(mask):
    """A byte mask widened to a bit mask, eight bits per byte."""
    result = 0
    shift = 0
    while mask:
        result |= _WIDE[mask & 0xFF] << shift
        mask >>= 8
        shift += 64
    return result


_WIDE = [sum(0xFF << (8 * bit) for bit in range(8) if (value >> bit) & 1) for value in range(256)]
