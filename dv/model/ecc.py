"""(72,64) Hsiao SECDED code of inline ECC and the placement of check bytes in a row.

Data bit d of a word is bit d of the word's eight bytes read little-endian, so word i of a
piece is bytes 8i to 8i+7. Check byte i of a piece belongs to word i. Nothing here is shared
with the RTL: the matrix is rebuilt from its definition.
"""

import random
from dataclasses import dataclass
from itertools import combinations

WORD_BITS = 64
CHECK_BITS = 8
WORDS_PER_PIECE = 8
PIECE_BYTES = 64

DATA_COLUMNS = 56
CHECK_COLUMN = 56
GROUP_PIECES = 8
# column piece 63 would serve data columns 56 to 63, which hold check bytes, so it is unused
LAST_CHECK_COLUMN = CHECK_COLUMN + DATA_COLUMNS // GROUP_PIECES - 1
POISON = 0x7F

CLEAN, CORRECTED_DATA, CORRECTED_CHECK, UNCORRECTABLE = "clean", "data", "check", "uncorrectable"


def _columns():
    weight3 = sorted(sum(1 << b for b in bits) for bits in combinations(range(CHECK_BITS), 3))
    rotated = [((0x1F << k) | (0x1F >> (CHECK_BITS - k))) & 0xFF for k in range(8)]
    return weight3 + rotated


COLUMNS = _columns()
ROW_MASKS = [sum(1 << d for d, column in enumerate(COLUMNS) if (column >> r) & 1)
             for r in range(CHECK_BITS)]
BIT_OF_SYNDROME = {column: d for d, column in enumerate(COLUMNS)}


def encode(word):
    """Check byte of a 64-bit word."""
    check = 0
    for r, mask in enumerate(ROW_MASKS):
        check |= ((word & mask).bit_count() & 1) << r
    return check


def poison(word):
    """Check byte stored for a poisoned word."""
    return encode(word) ^ POISON


@dataclass(frozen=True)
class Decoded:
    kind: str
    syndrome: int
    word: int
    bit: int = None

    @property
    def corrected(self):
        return self.kind in (CORRECTED_DATA, CORRECTED_CHECK)

    @property
    def uncorrectable(self):
        return self.kind == UNCORRECTABLE


def decode(word, check):
    """Classify a stored word and check byte and return the corrected word."""
    syndrome = check ^ encode(word)
    if syndrome == 0:
        return Decoded(CLEAN, 0, word)
    if syndrome in BIT_OF_SYNDROME:
        bit = BIT_OF_SYNDROME[syndrome]
        return Decoded(CORRECTED_DATA, syndrome, word ^ (1 << bit), bit)
    if syndrome.bit_count() == 1:
        return Decoded(CORRECTED_CHECK, syndrome, word, WORD_BITS + syndrome.bit_length() - 1)
    return Decoded(UNCORRECTABLE, syndrome, word)


# pieces

def words(piece):
    """The eight 64-bit words of a 64-byte piece."""
    piece = bytes(piece)
    if len(piece) != PIECE_BYTES:
        raise ValueError(f"a piece has {PIECE_BYTES} bytes, not {len(piece)}")
    return [int.from_bytes(piece[8 * i:8 * i + 8], "little") for i in range(WORDS_PER_PIECE)]


def encode_piece(piece, poisoned=0):
    """Eight check bytes of a piece; bit i of `poisoned` poisons word i."""
    return bytes(poison(w) if (poisoned >> i) & 1 else encode(w)
                 for i, w in enumerate(words(piece)))


def decode_piece(piece, checks):
    """Decoded result of each word of a piece against its eight check bytes."""
    return [decode(w, c) for w, c in zip(words(piece), bytes(checks))]


def corrected_piece(piece, checks):
    return b"".join(d.word.to_bytes(8, "little") for d in decode_piece(piece, checks))


def piece_status(piece, checks):
    """Worst outcome over the words of a piece: clean, corrected or uncorrectable."""
    kinds = {d.kind for d in decode_piece(piece, checks)}
    if UNCORRECTABLE in kinds:
        return UNCORRECTABLE
    if kinds & {CORRECTED_DATA, CORRECTED_CHECK}:
        return "corrected"
    return CLEAN


# layout in a row

def is_check_column(col):
    return col >= CHECK_COLUMN


def check_location(col):
    """Column of the check piece that holds the check bytes of data column `col`, and the
    offset of its first check byte there."""
    if not 0 <= col < DATA_COLUMNS:
        raise ValueError(f"column {col} holds no data with ECC on")
    return CHECK_COLUMN + (col >> 3), 8 * (col & 7)


def data_location(check_col, offset):
    """Data column and word index of check byte `offset` of the check piece at `check_col`."""
    if not CHECK_COLUMN <= check_col <= LAST_CHECK_COLUMN:
        raise ValueError(f"column {check_col} holds no check bytes")
    return GROUP_PIECES * (check_col - CHECK_COLUMN) + offset // 8, offset % 8


def group(bank, row, col):
    return bank, row, col >> 3


def group_columns(group_index):
    return range(GROUP_PIECES * group_index, GROUP_PIECES * group_index + GROUP_PIECES)


def place_checks(check_piece, col, checks, word_mask=0xFF):
    """`check_piece` with the check bytes of data column `col` replaced for the words of
    `word_mask`."""
    out = bytearray(check_piece)
    _, base = check_location(col)
    for i in range(WORDS_PER_PIECE):
        if (word_mask >> i) & 1:
            out[base + i] = checks[i]
    return bytes(out)


def checks_of(check_piece, col):
    _, base = check_location(col)
    return bytes(check_piece)[base:base + WORDS_PER_PIECE]


# content of locations never written

def _even_syndromes():
    return [s for s in range(1, 256) if s.bit_count() % 2 == 0]


EVEN_SYNDROMES = _even_syndromes()


def uncorrectable_content(seed=0, inner=None):
    """A function (channel, bank, row, col) -> 64 bytes for a device whose never-written
    locations must decode as uncorrectable in every word.

    Data columns hold the bytes of `inner` (a seeded pseudo-random pattern by default). Each
    check byte is the code of its data word XOR an even-weight syndrome, which is never a
    column of the matrix, so no word of a never-written group is clean or correctable. A
    check byte is only guaranteed wrong against the never-written data of its own word."""
    if inner is None:
        inner = seeded_content(seed)

    def content(channel, bank, row, col):
        if not is_check_column(col) or col > LAST_CHECK_COLUMN:
            return inner(channel, bank, row, col)
        out = bytearray(PIECE_BYTES)
        rng = random.Random(f"{seed}:{channel}:{bank}:{row}:{col}:syndrome")
        for offset in range(PIECE_BYTES):
            data_col, word = data_location(col, offset)
            data = words(inner(channel, bank, row, data_col))[word]
            out[offset] = encode(data) ^ rng.choice(EVEN_SYNDROMES)
        return bytes(out)
    return content


def codeword_content(seed=0):
    """A function (channel, bank, row, col) -> 64 bytes for a device that holds valid codes
    everywhere: seeded data in the data columns and the code of that data in the check
    columns."""
    inner = seeded_content(seed)

    def content(channel, bank, row, col):
        if not is_check_column(col) or col > LAST_CHECK_COLUMN:
            return inner(channel, bank, row, col)
        out = bytearray(PIECE_BYTES)
        for offset in range(PIECE_BYTES):
            data_col, word = data_location(col, offset)
            out[offset] = encode(words(inner(channel, bank, row, data_col))[word])
        return bytes(out)
    return content


def seeded_content(seed=0):
    """A pseudo-random 64-byte pattern per location, fixed by `seed`."""
    def content(channel, bank, row, col):
        return random.Random(f"{seed}:{channel}:{bank}:{row}:{col}").randbytes(PIECE_BYTES)
    return content
