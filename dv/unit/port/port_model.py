"""Reference model of the port front end: AXI beat addresses, pieces, address map."""

from dataclasses import dataclass, field

PIECE = 64
LANES = 32
PA_BITS = 34

FIXED, INCR, WRAP, RSVD = 0, 1, 2, 3
OKAY, EXOKAY, SLVERR, DECERR = 0, 1, 2, 3


@dataclass
class MapCfg:
    chan_pos: tuple = (0, 1)
    bg_pos: tuple = (10, 11)
    ba_pos: tuple = (8, 9)
    col_pos: int = 2
    row_pos: int = 12
    xor_en: int = 0
    xor_pos: tuple = (12, 13, 14, 15)
    mem_size_mb: int = 64
    num_channels: int = 4
    ecc_en: int = 0
    colhi_pos: int = 0

    def drive(self, dut):
        dut.chan_pos0.value = self.chan_pos[0]
        dut.chan_pos1.value = self.chan_pos[1]
        dut.bg_pos0.value = self.bg_pos[0]
        dut.bg_pos1.value = self.bg_pos[1]
        dut.ba_pos0.value = self.ba_pos[0]
        dut.ba_pos1.value = self.ba_pos[1]
        dut.col_pos.value = self.col_pos
        dut.row_pos.value = self.row_pos
        dut.xor_en.value = self.xor_en
        for k in range(4):
            getattr(dut, f"xor_pos{k}").value = self.xor_pos[k]
        dut.mem_size_mb.value = self.mem_size_mb
        dut.ecc_en.value = self.ecc_en
        dut.colhi_pos.value = self.colhi_pos


def layout(num_channels, chan_first=True, xor_en=0, mem_size_mb=64):
    """An injective map: channel, column, bank and row fields packed over the low address bits."""
    k = {1: 0, 2: 1, 4: 2}[num_channels]
    if chan_first:
        chan = (0, 1)
        col = k
    else:
        col = 0
        chan = (6, 7)
    bank = (col + 6 if chan_first else 6 + k)
    row = bank + 4
    return MapCfg(chan_pos=chan, ba_pos=(bank, bank + 1), bg_pos=(bank + 2, bank + 3),
                  col_pos=col, row_pos=row, xor_en=xor_en,
                  xor_pos=(row, row + 1, row + 2, row + 3), mem_size_mb=mem_size_mb,
                  num_channels=num_channels)


def ecc_layout(num_channels, colhi_in_row=False):
    """An injective map with inline ECC: column bits 2:0 low, bits 5:3 between bank and row, or
    inside the row field as in the specification's maps, where the row reads them as zero."""
    k = {1: 0, 2: 1, 4: 2}[num_channels]
    col = k
    bank = col + 3
    colhi = bank + 4
    row = colhi + 3
    if colhi_in_row:
        row = bank + 4
        colhi = row
    return MapCfg(chan_pos=(0, 1), ba_pos=(bank, bank + 1), bg_pos=(bank + 2, bank + 3),
                  col_pos=col, row_pos=row, xor_pos=(row, row + 1, row + 2, row + 3),
                  num_channels=num_channels, ecc_en=1, colhi_pos=colhi)


def map_piece(cfg, pa):
    """Channel, (row, bg, ba, col) and out-of-range flag of piece address pa."""
    def bit(pos):
        return (pa >> pos) & 1 if pos < PA_BITS else 0

    c0, c1 = bit(cfg.chan_pos[0]), bit(cfg.chan_pos[1])
    chan = {1: 0, 2: c0, 4: (c1 << 1) | c0}[cfg.num_channels]
    bank = [bit(cfg.ba_pos[0]), bit(cfg.ba_pos[1]), bit(cfg.bg_pos[0]), bit(cfg.bg_pos[1])]
    for k in range(4):
        if (cfg.xor_en >> k) & 1:
            bank[k] ^= bit(cfg.xor_pos[k])
    ba = bank[0] | (bank[1] << 1)
    bg = bank[2] | (bank[3] << 1)
    field_src = pa & ((1 << PA_BITS) - 1)
    row_src = field_src
    if cfg.ecc_en and cfg.colhi_pos < 64:
        row_src &= ~(7 << cfg.colhi_pos)
    row = (row_src >> cfg.row_pos) & ((1 << 18) - 1) if cfg.row_pos < 64 else 0
    col = (field_src >> cfg.col_pos) & 63 if cfg.col_pos < 64 else 0
    oor = ((pa * PIECE) >> 20) >= cfg.mem_size_mb
    if cfg.ecc_en:
        # column bits 5:3 from COLHI_POS, and columns 56 to 63 hold check bytes
        high = (field_src >> cfg.colhi_pos) & 7 if cfg.colhi_pos < 64 else 0
        col = (col & 7) | (high << 3)
        oor = oor or high == 7
    return chan, (row, bg, ba, col), oor


def burst_error(len_m1, size, burst):
    return burst == RSVD or size > 5 or (burst == WRAP and len_m1 not in (1, 3, 7, 15))


@dataclass
class Beat:
    addr: int       # address of the beat as the AXI rules give it
    lo: int         # lowest byte address carried
    hi: int         # highest byte address carried


def beats(addr, len_m1, size, burst):
    """Beat addresses and byte ranges of a burst, from the AXI address equations."""
    nb = 1 << size
    n = len_m1 + 1
    aligned = (addr // nb) * nb
    wb = nb * n
    boundary = (addr // wb) * wb
    out = []
    for i in range(n):
        if burst == FIXED or i == 0:
            out.append(Beat(addr, addr, aligned + nb - 1))
            continue
        a = aligned + i * nb
        if burst == WRAP:
            a = boundary + ((aligned - boundary + i * nb) % wb)
        out.append(Beat(a, a, a + nb - 1))
    return out


@dataclass
class Piece:
    pa: int
    beats: list = field(default_factory=list)   # beat indices
    mask: int = 0                               # bytes the beats carry
    oor: bool = False


def pieces(addr, len_m1, size, burst, cfg):
    """Pieces of a burst: runs of consecutive beats in one 64-byte block, one per beat for FIXED."""
    out = []
    for i, b in enumerate(beats(addr, len_m1, size, burst)):
        pa = b.lo // PIECE
        if burst == FIXED or not out or out[-1].pa != pa:
            out.append(Piece(pa, oor=map_piece(cfg, pa)[2]))
        p = out[-1]
        p.beats.append(i)
        for a in range(b.lo, b.hi + 1):
            p.mask |= 1 << (a - pa * PIECE)
    return out


def lane_mask(beat):
    """Byte lanes of a beat on the 256-bit bus."""
    m = 0
    for a in range(beat.lo, beat.hi + 1):
        m |= 1 << (a % LANES)
    return m


def pattern(addr):
    """Initial content of memory never written."""
    return ((addr * 2654435761) >> 7) & 0xFF


class ByteMemory:
    """Sequential byte memory, the reference for every read."""

    def __init__(self):
        self.data = {}

    def read(self, addr):
        return self.data.get(addr, pattern(addr))

    def write(self, addr, value):
        self.data[addr] = value
