import random

import pytest

from model import ecc
from model.addrmap import AddressMap
from model.consistency import (PARTIAL, POISON, STRAY, UNCHECKED, WRONG, ConsistencyError,
                               Entry, NotQuiet, check, ecc_mismatches, flipped_words)
from model.device import DeviceModel
from model.pattern import initial_piece
from model.timing import load_timing_sets

SETS = load_timing_sets()
FULL = (1 << 64) - 1
BANK, ROW = 3, 0x21


def unwritten(bank, row, col):
    return initial_piece(0, bank, row, col)


def group_image(index=0, seed=1):
    """Every data piece of one ECC group and its check piece, all written and consistent."""
    rng = random.Random(seed)
    image, written = {}, {}
    check_col = ecc.CHECK_COLUMN + index
    checks = unwritten(BANK, ROW, check_col)
    for col in ecc.group_columns(index):
        data = rng.randbytes(64)
        image[(BANK, ROW, col)] = data
        written[(BANK, ROW, col)] = FULL
        checks = ecc.place_checks(checks, col, ecc.encode_piece(data))
    image[(BANK, ROW, check_col)] = checks
    written[(BANK, ROW, check_col)] = FULL
    return image, written


def change_check(image, col, word, value):
    check_col, base = ecc.check_location(col)
    piece = bytearray(image[(BANK, ROW, check_col)])
    piece[base + word] = value(piece[base + word])
    image[(BANK, ROW, check_col)] = bytes(piece)


def kinds(found):
    return sorted({f[0] for f in found})


def test_consistent_group_passes():
    for index in (0, 3, 6):
        image, written = group_image(index)
        assert ecc_mismatches(image, written, unwritten) == []


def test_untouched_groups_are_not_checked():
    # never-written groups hold the initial pattern, which is no codeword
    assert ecc_mismatches({}, {}, unwritten) == []
    image, written = group_image(2)
    assert ecc_mismatches(image, written, unwritten) == []


def test_wrong_check_byte():
    image, written = group_image(1)
    change_check(image, 10, 4, lambda b: b ^ 0x01)
    assert ecc_mismatches(image, written, unwritten) == [(WRONG, BANK, ROW, 10, 4)]


def test_check_bytes_at_wrong_offset():
    image, written = group_image(0)
    # the checks of column 3 stored where column 2's belong
    checks = ecc.encode_piece(image[(BANK, ROW, 3)])
    image[(BANK, ROW, 56)] = ecc.place_checks(image[(BANK, ROW, 56)], 2, checks)
    found = ecc_mismatches(image, written, unwritten)
    assert kinds(found) == [WRONG]
    assert {f[3] for f in found} == {2}


def test_check_piece_of_wrong_group():
    # column 9's checks written to column piece 56 instead of 57
    image, written = group_image(0)
    data = random.Random(4).randbytes(64)
    image[(BANK, ROW, 9)] = data
    written[(BANK, ROW, 9)] = FULL
    found = ecc_mismatches(image, written, unwritten)
    assert found == [(UNCHECKED, BANK, ROW, 9, w) for w in range(8)]


def test_word_without_check_byte():
    image, written = group_image(0)
    written[(BANK, ROW, 56)] &= ~(1 << (8 * 5 + 6))
    assert ecc_mismatches(image, written, unwritten) == [(UNCHECKED, BANK, ROW, 5, 6)]


def test_check_byte_without_word():
    image, written = group_image(0)
    written[(BANK, ROW, 4)] &= ~(0xFF << 16)
    assert ecc_mismatches(image, written, unwritten) == [(STRAY, BANK, ROW, 4, 2)]


def test_partly_written_word():
    image, written = group_image(0)
    written[(BANK, ROW, 7)] &= ~(1 << 61)
    assert ecc_mismatches(image, written, unwritten) == [(PARTIAL, BANK, ROW, 7, 7)]


def test_column_63_is_never_written():
    image, written = group_image(1)
    assert ecc_mismatches(image, written, unwritten) == []
    written[(BANK, ROW, 63)] = 0xFF << 16
    assert ecc_mismatches(image, written, unwritten) == [(STRAY, BANK, ROW, 63, 2)]


def test_poison_only_where_expected():
    image, written = group_image(5)
    change_check(image, 43, 1, lambda b: b ^ ecc.POISON)
    assert ecc_mismatches(image, written, unwritten) == [(POISON, BANK, ROW, 43, 1)]
    assert ecc_mismatches(image, written, unwritten, poisoned={(BANK, ROW, 43, 1)}) == []
    # a wrong check byte is not excused as poison
    change_check(image, 43, 1, lambda b: b ^ 0x03)
    assert kinds(ecc_mismatches(image, written, unwritten,
                                poisoned={(BANK, ROW, 43, 1)})) == [WRONG]


def test_flipped_words_are_tolerated():
    assert flipped_words([((1, 2, 3), 8 * 17 + 2), ((1, 2, 58), 8 * 13 + 7)]) == {
        (1, 2, 3, 2), (1, 2, 17, 5)}
    image, written = group_image(2)
    piece = bytearray(image[(BANK, ROW, 17)])
    piece[40] ^= 0x10
    image[(BANK, ROW, 17)] = bytes(piece)
    assert ecc_mismatches(image, written, unwritten) == [(WRONG, BANK, ROW, 17, 5)]
    tolerate = flipped_words([((BANK, ROW, 17), 8 * 40 + 4)])
    assert ecc_mismatches(image, written, unwritten, tolerate=tolerate) == []


class Access:
    def __init__(self, entries):
        self._entries = entries

    def busy(self):
        return []

    def entries(self):
        return self._entries


class Reference:
    def __init__(self, address_map, device):
        self.address_map = address_map
        self.device = device
        self.pieces = {}

    def read_piece(self, addr):
        if addr in self.pieces:
            return self.pieces[addr]
        return self.device.peek(*self.address_map.to_device(addr)[1:])


def written_device(image, written):
    device = DeviceModel(0, SETS)
    for key, piece in image.items():
        device.memory[key] = bytearray(piece)
    device.written.update(written)
    return device


def test_check_waits_for_empty_write_queues():
    address_map = AddressMap(num_channels=1, ecc_en=1, colhi_pos=28, mem_size_mb=7 << 14)
    image, written = group_image(0)
    device = written_device(image, written)
    reference = Reference(address_map, device)

    # a queued partial write of column 2: the device still holds the old check bytes
    new = bytes([0xA5] * 64)
    mask = 0xFF << 24
    entry = Entry(0, (BANK, ROW, 2), mask, 5, new)
    old = image[(BANK, ROW, 2)]
    expected = old[:24] + new[24:32] + old[32:]
    reference.pieces[address_map.to_addr(0, BANK, ROW, 2)] = expected
    with pytest.raises(NotQuiet, match="1 writes queued"):
        check(None, [device], reference, address_map, accesses=[Access([entry])], ecc=True)
    result = check(None, [device], reference, address_map, accesses=[Access([entry])])
    assert result.entries == 1

    # had the data WR issued without its check WR, the check finds it
    device.memory[(BANK, ROW, 2)] = bytearray(expected)
    with pytest.raises(ConsistencyError, match="col 0x2 word 3: check byte differs"):
        check(None, [device], reference, address_map, accesses=[Access([])], ecc=True)

    # without ECC the same image passes
    check(None, [device], reference, address_map, accesses=[Access([])])


def test_check_uses_device_flips_and_poison():
    address_map = AddressMap(num_channels=1, ecc_en=1, colhi_pos=28, mem_size_mb=7 << 14)
    image, written = group_image(6)
    device = written_device(image, written)
    reference = Reference(address_map, device)
    device.flip(BANK, ROW, 50, [8 * 9 + 1])
    reference.pieces[address_map.to_addr(0, BANK, ROW, 50)] = device.peek(BANK, ROW, 50)
    check(None, [device], reference, address_map, accesses=[Access([])], ecc=True)

    checks = bytearray(device.memory[(BANK, ROW, 62)])
    checks[8 * 3 + 6] ^= ecc.POISON
    device.memory[(BANK, ROW, 62)] = checks
    with pytest.raises(ConsistencyError, match="word 6: unexpected poison"):
        check(None, [device], reference, address_map, accesses=[Access([])], ecc=True)
    check(None, [device], reference, address_map, accesses=[Access([])], ecc=True,
          poisoned={(0, BANK, ROW, 51, 6)})


def test_address_map_with_colhi():
    amap = AddressMap(num_channels=1, ecc_en=1, colhi_pos=28, mem_size_mb=7 << 14)
    piece = (5 << 28) | (0x1234 << 10) | (2 << 6) | 6
    assert amap.to_device(piece << 6) == (0, 8, 0x1234, (5 << 3) | 6)
    assert amap.to_addr(0, 8, 0x1234, 46) == piece << 6
    assert amap.in_range(piece << 6)
    high = ((7 << 28) | 1) << 6
    assert amap.to_device(high)[3] == 57 and not amap.in_range(high)
    # without ECC the same fields give the 1.0 map
    plain = AddressMap(num_channels=1, mem_size_mb=7 << 14)
    assert plain.to_device(piece << 6)[3] == 6 and plain.in_range(piece << 6)


def test_flipped_words_left_out_of_the_data_comparison():
    address_map = AddressMap(num_channels=1, ecc_en=1, colhi_pos=28, mem_size_mb=7 << 14)
    image, written = group_image(2)
    device = written_device(image, written)
    reference = Reference(address_map, device)
    reference.pieces[address_map.to_addr(0, BANK, ROW, 19)] = image[(BANK, ROW, 19)]
    device.flip(BANK, ROW, 19, [64 * 4 + 3, 64 * 4 + 40])
    check(None, [device], reference, address_map, accesses=[Access([])], ecc=True)

    # a changed byte of another word still fails
    piece = bytearray(device.memory[(BANK, ROW, 19)])
    piece[2] ^= 1
    device.memory[(BANK, ROW, 19)] = piece
    with pytest.raises(ConsistencyError, match="col 0x13"):
        check(None, [device], reference, address_map, accesses=[Access([])], ecc=True)
    # without ECC nothing is left out
    device.memory[(BANK, ROW, 19)][2] ^= 1
    check(None, [device], reference, address_map, accesses=[Access([])], ecc=True)
    with pytest.raises(ConsistencyError, match="col 0x13"):
        check(None, [device], reference, address_map, accesses=[Access([])])
