"""Address map from byte addresses to channel, bank, row and column, and back.

Field names are those of the MAP registers in common.ydm_regmap. The bank index is
{bank group, bank}, so bits 3:2 are the bank group. With ``ecc_en`` the column takes bits 2:0
from ``col_pos`` and bits 5:3 from ``colhi_pos``, the row field reads those three positions as
zero, and a piece mapped to a check column is out of range.
"""

PIECE_SHIFT = 6
COL_BITS = 6
ROW_BITS = 18
COL_LOW_BITS = 3
CHECK_COLUMN = 56


class AddressMap:
    def __init__(self, num_channels=4, chan_pos0=10, chan_pos1=11, bg_pos0=6, bg_pos1=7,
                 ba_pos0=8, ba_pos1=9, col_pos=0, row_pos=None, xor_pos=None, xor_en=0,
                 mem_size_mb=None, ecc_en=0, colhi_pos=None):
        self.num_channels = num_channels
        self.chan_bits = (num_channels - 1).bit_length()
        if row_pos is None:
            row_pos = 10 + self.chan_bits
        if xor_pos is None:
            xor_pos = [row_pos + b for b in range(4)]
        if mem_size_mb is None:
            mem_size_mb = 2048 * num_channels
        self.chan_pos = [chan_pos0, chan_pos1][:self.chan_bits]
        # bank index bit b: 0 and 1 are the bank, 2 and 3 the bank group
        self.bank_pos = [ba_pos0, ba_pos1, bg_pos0, bg_pos1]
        self.col_pos = col_pos
        self.row_pos = row_pos
        self.xor_pos = list(xor_pos)
        self.xor_en = xor_en
        self.mem_size_mb = mem_size_mb
        self.ecc_en = ecc_en
        self.colhi_pos = colhi_pos if colhi_pos is not None else col_pos + COL_LOW_BITS

    @classmethod
    def from_fields(cls, num_channels, fields):
        """Build from MAP register field values (xor_pos0 to xor_pos3 as separate fields)."""
        values = dict(fields)
        xor_pos = [values.pop(f"xor_pos{b}") for b in range(4)] if "xor_pos0" in values else None
        return cls(num_channels=num_channels, xor_pos=xor_pos, **values)

    def in_range(self, addr):
        if self.ecc_en and self.to_device(addr)[3] >= CHECK_COLUMN:
            return False
        return addr < (self.mem_size_mb << 20)

    def _col_fields(self):
        """(position, width, column lsb) of each column field."""
        if self.ecc_en:
            return [(self.col_pos, COL_LOW_BITS, 0),
                    (self.colhi_pos, COL_BITS - COL_LOW_BITS, COL_LOW_BITS)]
        return [(self.col_pos, COL_BITS, 0)]

    def to_device(self, addr):
        """(channel, bank, row, col) of the piece that holds byte address `addr`."""
        piece = addr >> PIECE_SHIFT

        def bit(pos):
            return (piece >> pos) & 1

        channel = sum(bit(pos) << i for i, pos in enumerate(self.chan_pos))
        bank = sum(bit(pos) << i for i, pos in enumerate(self.bank_pos))
        for b in range(4):
            if (self.xor_en >> b) & 1:
                bank ^= bit(self.xor_pos[b]) << b
        col = 0
        for pos, width, lsb in self._col_fields():
            col |= ((piece >> pos) & ((1 << width) - 1)) << lsb
        row_source = piece
        if self.ecc_en:
            row_source &= ~(((1 << (COL_BITS - COL_LOW_BITS)) - 1) << self.colhi_pos)
        row = (row_source >> self.row_pos) & ((1 << ROW_BITS) - 1)
        return channel, bank, row, col

    def to_addr(self, channel, bank, row, col):
        """Lowest byte address of a piece that maps to (channel, bank, row, col)."""
        base = row << self.row_pos
        for pos, width, lsb in self._col_fields():
            base |= ((col >> lsb) & ((1 << width) - 1)) << pos
        for i, pos in enumerate(self.chan_pos):
            base |= ((channel >> i) & 1) << pos
        # the hash can read bank bits, so try every raw bank index
        for raw in range(16):
            piece = base
            for b, pos in enumerate(self.bank_pos):
                piece |= ((raw >> b) & 1) << pos
            addr = piece << PIECE_SHIFT
            if self.to_device(addr) == (channel, bank, row, col):
                return addr
        raise ValueError(f"no address maps to channel {channel} bank {bank} row {row:#x} "
                         f"col {col:#x}")
