import random

import pytest

from model import ecc

WORDS = [0, (1 << 64) - 1, 0x0123456789ABCDEF, 0x8000000000000001, 0xDEADBEEFCAFEF00D]


def reference_encode(word):
    # bit-by-bit from the matrix definition, kept apart from ecc.encode's row masks
    check = 0
    for d in range(64):
        if (word >> d) & 1:
            check ^= ecc.COLUMNS[d]
    return check


def test_matrix_definition():
    columns = ecc.COLUMNS
    assert columns[:5] == [0x07, 0x0B, 0x0D, 0x0E, 0x13]
    assert columns[55] == 0xE0
    assert columns[56:] == [0x1F, 0x3E, 0x7C, 0xF8, 0xF1, 0xE3, 0xC7, 0x8F]
    assert all(bin(c).count("1") == 3 for c in columns[:56])
    assert columns[:56] == sorted(columns[:56])
    assert len(set(columns)) == 64
    assert not set(columns) & {1 << r for r in range(8)}
    for r in range(8):
        assert sum((c >> r) & 1 for c in columns) == 26


def test_encode_matches_definition():
    rng = random.Random(5)
    for word in WORDS + [rng.getrandbits(64) for _ in range(500)]:
        assert ecc.encode(word) == reference_encode(word)
    for d in range(64):
        assert ecc.encode(1 << d) == ecc.COLUMNS[d]


def test_encode_is_linear():
    rng = random.Random(6)
    for _ in range(200):
        a, b = rng.getrandbits(64), rng.getrandbits(64)
        assert ecc.encode(a ^ b) == ecc.encode(a) ^ ecc.encode(b)


@pytest.mark.parametrize("word", WORDS)
def test_clean(word):
    result = ecc.decode(word, ecc.encode(word))
    assert (result.kind, result.syndrome, result.word) == (ecc.CLEAN, 0, word)


def test_every_single_error():
    rng = random.Random(7)
    for word in WORDS + [rng.getrandbits(64) for _ in range(20)]:
        check = ecc.encode(word)
        for bit in range(72):
            if bit < 64:
                result = ecc.decode(word ^ (1 << bit), check)
                assert result.kind == ecc.CORRECTED_DATA, (word, bit)
            else:
                result = ecc.decode(word, check ^ (1 << (bit - 64)))
                assert result.kind == ecc.CORRECTED_CHECK, (word, bit)
            assert result.word == word and result.bit == bit, (word, bit)


def flip(word, check, bit):
    if bit < 64:
        return word ^ (1 << bit), check
    return word, check ^ (1 << (bit - 64))


@pytest.mark.parametrize("word", WORDS[:3])
def test_every_double_error(word):
    check = ecc.encode(word)
    for first in range(72):
        for second in range(first + 1, 72):
            stored = flip(*flip(word, check, first), second)
            result = ecc.decode(*stored)
            assert result.kind == ecc.UNCORRECTABLE, (word, first, second)
            assert result.syndrome and bin(result.syndrome).count("1") % 2 == 0


def test_poison():
    rng = random.Random(8)
    for word in WORDS + [rng.getrandbits(64) for _ in range(50)]:
        result = ecc.decode(word, ecc.poison(word))
        assert result.kind == ecc.UNCORRECTABLE and result.syndrome == 0x7F
        # one further bit error, data or check, leaves it uncorrectable
        for bit in range(72):
            result = ecc.decode(*flip(word, ecc.poison(word), bit))
            assert result.uncorrectable, (word, bit)


def test_poison_syndrome_is_no_column():
    assert ecc.POISON not in ecc.COLUMNS
    assert ecc.POISON.bit_count() == 7


def test_piece_words_little_endian():
    piece = bytes(range(64))
    words = ecc.words(piece)
    assert words[0] == 0x0706050403020100
    assert words[7] == 0x3F3E3D3C3B3A3938
    checks = ecc.encode_piece(piece)
    assert checks == bytes(ecc.encode(w) for w in words)
    assert ecc.piece_status(piece, checks) == ecc.CLEAN


def test_piece_decode_and_poison():
    rng = random.Random(9)
    piece = rng.randbytes(64)
    checks = ecc.encode_piece(piece, poisoned=0b00100000)
    assert checks[5] == ecc.encode(ecc.words(piece)[5]) ^ 0x7F
    assert ecc.piece_status(piece, checks) == ecc.UNCORRECTABLE
    broken = bytearray(piece)
    broken[19] ^= 0x40
    clean = ecc.encode_piece(piece)
    assert ecc.piece_status(bytes(broken), clean) == "corrected"
    assert ecc.corrected_piece(bytes(broken), clean) == piece
    results = ecc.decode_piece(bytes(broken), clean)
    assert [r.kind for r in results] == ["clean", "clean", "data"] + ["clean"] * 5
    assert results[2].bit == 8 * 3 + 6


def test_layout():
    assert ecc.check_location(0) == (56, 0)
    assert ecc.check_location(7) == (56, 56)
    assert ecc.check_location(8) == (57, 0)
    assert ecc.check_location(55) == (62, 56)
    for col in range(56):
        check_col, base = ecc.check_location(col)
        for word in range(8):
            assert ecc.data_location(check_col, base + word) == (col, word)
    with pytest.raises(ValueError):
        ecc.check_location(56)
    with pytest.raises(ValueError):
        ecc.data_location(55, 0)
    assert ecc.group(3, 0x12, 21) == (3, 0x12, 2)
    assert list(ecc.group_columns(6)) == list(range(48, 56))
    # column piece 63 has no data group with 56 data columns
    assert not any(ecc.check_location(c)[0] == 63 for c in range(56))
    with pytest.raises(ValueError):
        ecc.data_location(63, 0)


def test_place_checks():
    base = bytes(64)
    placed = ecc.place_checks(base, 10, bytes(range(1, 9)), word_mask=0b10000001)
    assert placed[16] == 1 and placed[23] == 8
    assert placed[17:23] == bytes(6)
    assert ecc.checks_of(placed, 10) == bytes([1, 0, 0, 0, 0, 0, 0, 8])


def test_uncorrectable_content():
    content = ecc.uncorrectable_content(seed=3)
    assert content(0, 1, 2, 3) == content(0, 1, 2, 3)
    assert content(0, 1, 2, 3) != ecc.uncorrectable_content(seed=4)(0, 1, 2, 3)
    for bank, row, col in [(0, 0, 0), (5, 17, 9), (15, 3, 55)]:
        data = content(0, bank, row, col)
        check_col, base = ecc.check_location(col)
        checks = content(0, bank, row, check_col)[base:base + 8]
        assert all(r.uncorrectable for r in ecc.decode_piece(data, checks))


def test_codeword_content_decodes_clean():
    content = ecc.codeword_content(seed=5)
    for col in (0, 13, 55):
        check_col, _ = ecc.check_location(col)
        piece = content(0, 3, 7, col)
        checks = ecc.checks_of(content(0, 3, 7, check_col), col)
        assert ecc.piece_status(piece, checks) == ecc.CLEAN
    assert content(0, 3, 7, 1) != content(0, 3, 8, 1)
