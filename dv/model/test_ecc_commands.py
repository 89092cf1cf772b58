import random

import pytest

from model import ecc
from model.device import CMD_NAMES, Command
from model.ecc_commands import EccCommandCheck, EccCommandError

ALL_BYTES = (1 << 64) - 1


class Device:
    """The parts of the device model that the checker reads: stored pieces and watchers."""

    def __init__(self):
        self.channel = 0
        self.watchers = []
        self.memory = {}

    def peek(self, bank, row, col):
        return bytes(self.memory.get((bank, row, col), bytes(64)))


class Stream:
    def __init__(self, syndromes=(0, ecc.POISON)):
        self.device = Device()
        self.check = EccCommandCheck(self.device, syndromes)
        self.cycle = 0
        self.rng = random.Random(3)
        self.open = {}

    def command(self, name, bank=0, row=0, col=0):
        self.cycle += 4
        if name in ("RD", "WR") and self.open.get(bank) != row:
            self.open[bank] = row
            self.check.command(self.cycle, Command(CMD_NAMES.index("ACT"), bg=bank // 4,
                                                   ba=bank % 4, row=row))
            self.cycle += 4
        self.check.command(self.cycle, Command(CMD_NAMES.index(name), bg=bank // 4,
                                               ba=bank % 4, row=row, col=col))

    def data_wr(self, col, words=0xFF, bank=0, row=0):
        enabled = sum(0xFF << (8 * w) for w in range(8) if (words >> w) & 1)
        self.command("WR", bank, row, col)
        piece = bytearray(self.device.peek(bank, row, col))
        for i in range(64):
            if (enabled >> i) & 1:
                piece[i] = self.rng.randrange(256)
        self.device.memory[(bank, row, col)] = piece
        self.check.write_done(self.cycle, (bank, row, col), enabled)

    def check_wr(self, group, carried, bank=0, row=0, flip=0):
        """A check WR of `group` carrying {col: words}, with the correct code XOR `flip`."""
        check_col = ecc.CHECK_COLUMN + group
        self.command("WR", bank, row, check_col)
        piece = bytearray(self.device.peek(bank, row, check_col))
        enabled = 0
        for col, words in carried.items():
            _, base = ecc.check_location(col)
            data = ecc.words(self.device.peek(bank, row, col))
            for word in range(8):
                if (words >> word) & 1:
                    piece[base + word] = ecc.encode(data[word]) ^ flip
                    enabled |= 1 << (base + word)
        self.device.memory[(bank, row, check_col)] = piece
        self.check.write_done(self.cycle, (bank, row, check_col), enabled)

    def check_rd(self, group, bank=0, row=0):
        self.command("RD", bank, row, ecc.CHECK_COLUMN + group)

    def data_rd(self, col, bank=0, row=0):
        self.command("RD", bank, row, col)

    def result(self, write_queue_empty=True):
        return self.check.check(write_queue_empty=write_queue_empty)


def fails(stream, text, write_queue_empty=True):
    with pytest.raises(EccCommandError, match=text):
        stream.result(write_queue_empty)


def test_gathered_group_and_reads_pass():
    stream = Stream()
    for col in range(8, 16):
        stream.data_wr(col)
    stream.check_wr(1, {col: 0xFF for col in range(8, 16)})
    stream.data_wr(9, words=0x0C)
    stream.check_wr(1, {9: 0x0C})
    stream.check_rd(1)
    for col in range(8, 16):
        stream.data_rd(col)
    stats = stream.result()
    assert stats["check_wr"] == 2 and stats["check_wr_pieces"] == 9
    assert stats["check_rd"] == 1 and stats["data_rd"] == 8


def test_two_check_wrs_in_a_row_fail():
    stream = Stream()
    stream.data_wr(3)
    stream.check_wr(0, {3: 0xFF})
    stream.check_wr(0, {3: 0xFF})
    fails(stream, "two check WRs of one group in a row")


def test_check_wr_before_data_wr_fails():
    stream = Stream()
    stream.check_wr(2, {})
    fails(stream, "before any data WR")


def test_second_data_wr_before_check_wr_fails():
    stream = Stream()
    stream.data_wr(20)
    stream.data_wr(20)
    stream.check_wr(2, {20: 0xFF})
    fails(stream, "second data WR of the piece")


def test_check_wr_leaving_out_an_issued_write_fails():
    stream = Stream()
    stream.data_wr(40)
    stream.data_wr(41)
    stream.check_wr(5, {40: 0xFF})
    fails(stream, "leaves out col 41")


def test_check_mask_other_than_data_words_fails():
    stream = Stream()
    stream.data_wr(17, words=0x03)
    stream.check_wr(2, {17: 0x07})
    fails(stream, "wrote words 0x03")


def test_data_wr_with_part_of_a_word_fails():
    stream = Stream()
    stream.command("WR", 0, 0, 4)
    stream.check.write_done(stream.cycle, (0, 0, 4), 0x0F)
    fails(stream, "enables part of a word", write_queue_empty=False)


def test_read_between_data_wr_and_check_wr_fails():
    stream = Stream()
    stream.check_rd(0)
    stream.data_wr(6)
    stream.data_rd(6)
    stream.check_wr(0, {6: 0xFF})
    fails(stream, "issued between the data WR")


def test_read_of_another_piece_of_the_group_passes():
    stream = Stream()
    stream.check_rd(0)
    stream.data_wr(6)
    stream.data_rd(7)
    stream.check_wr(0, {6: 0xFF})
    stream.data_rd(6)
    stream.result()


def test_data_rd_without_check_rd_fails():
    stream = Stream()
    stream.data_rd(30)
    fails(stream, "no check RD of the group")


def test_second_check_rd_with_sixteen_groups_fails():
    stream = Stream()
    for bank in range(16):
        stream.check_rd(0, bank=bank)
    stream.check_rd(0, bank=3)
    fails(stream, "which holds a line")


def test_second_check_rd_after_replacement_passes():
    stream = Stream()
    for bank in range(16):
        stream.check_rd(0, bank=bank)
    stream.check_rd(1, bank=0)
    stream.check_rd(0, bank=3)
    stats = stream.result()
    assert stats["evicting_check_rd"] == 2


def test_flush_allows_check_rd_again():
    stream = Stream()
    stream.check_rd(4)
    stream.check.reset(stream.cycle)
    stream.check_rd(4)
    stream.data_rd(33)
    stream.result()


def test_wrong_check_byte_fails_and_poison_passes():
    stream = Stream()
    stream.data_wr(50)
    stream.check_wr(6, {50: 0xFF}, flip=ecc.POISON)
    stream.result()
    stream.data_wr(51)
    stream.check_wr(6, {51: 0xFF}, flip=0x08)
    fails(stream, "code of the data XOR 0x08")
    injected = Stream(syndromes=(0, 0x08))
    injected.data_wr(51)
    injected.check_wr(6, {51: 0xFF}, flip=0x08)
    injected.result()


def test_column_63_fails():
    stream = Stream()
    stream.command("RD", 0, 0, 63)
    fails(stream, "column piece 63")


def test_data_wr_left_without_check_wr_fails_once_queue_is_empty():
    stream = Stream()
    stream.data_wr(12)
    stream.result(write_queue_empty=False)
    fails(stream, "has no check WR")
