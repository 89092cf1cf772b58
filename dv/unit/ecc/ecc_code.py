"""(72,64) Hsiao SECDED code of inline ECC, written from the code's definition."""

from itertools import combinations

WORD_BITS = 64
CHECK_BITS = 8
CODE_BITS = WORD_BITS + CHECK_BITS
POISON = 0x7F

CLEAN = 0
CORRECTED_DATA = 1
CORRECTED_CHECK = 2
UNCORRECTABLE = 3


def _columns():
    weight3 = [value for value in range(1 << CHECK_BITS) if bin(value).count("1") == 3]
    rotated = [((0x1F << shift) | (0x1F >> (CHECK_BITS - shift))) & 0xFF for shift in range(8)]
    return weight3 + rotated


COLUMNS = _columns()
COLUMN_OF = {column: bit for bit, column in enumerate(COLUMNS)}
ROW_MASKS = [sum(1 << bit for bit, column in enumerate(COLUMNS) if column >> row & 1)
             for row in range(CHECK_BITS)]


def parity(value):
    return bin(value).count("1") & 1


def encode(word, poison=False):
    check = 0
    for row, mask in enumerate(ROW_MASKS):
        check |= parity(word & mask) << row
    return check ^ (POISON if poison else 0)


def decode(word, check):
    """Corrected word, status and syndrome of a stored word and check byte."""
    syndrome = check ^ encode(word)
    if syndrome == 0:
        return word, CLEAN, syndrome
    if syndrome in COLUMN_OF:
        return word ^ (1 << COLUMN_OF[syndrome]), CORRECTED_DATA, syndrome
    if bin(syndrome).count("1") == 1:
        return word, CORRECTED_CHECK, syndrome
    return word, UNCORRECTABLE, syndrome


def flip(word, check, position):
    """Stored word and check byte with code bit `position` inverted, data bits first."""
    if position < WORD_BITS:
        return word ^ (1 << position), check
    return word, check ^ (1 << (position - WORD_BITS))


def all_pairs():
    return list(combinations(range(CODE_BITS), 2))
