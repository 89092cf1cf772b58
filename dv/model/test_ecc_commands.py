import random

import pytest

from env.monitor import AxiEvent
from model import ecc
from model.addrmap import AddressMap
from model.burst import Ax
from model.device import CMD_NAMES, Command
from model.ecc_commands import INSERTION_DELAY, EccCommandCheck, EccCommandError, PortPieces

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
    def __init__(self, syndromes=(0, ecc.POISON), ports=True):
        self.device = Device()
        self.check = EccCommandCheck(self.device, syndromes)
        self.map = AddressMap(num_channels=1, ecc_en=1)
        self.ports = PortPieces(self.map, num_ports=2)
        if ports:
            self.check.watch_ports(self.ports)
        self.cycle = 0
        self.rng = random.Random(3)
        self.open = {}

    def port(self, kind, port=0, at=None, **fields):
        self.ports.event(AxiEvent(kind, self.cycle if at is None else at, port, fields))

    def read(self, col, bank=0, row=0, port=1, at=None):
        """AR of one whole piece, answered later by `answer`."""
        address = self.map.to_addr(0, bank, row, col)
        self.port("ar", port, at, ax=Ax(id=port, addr=address, len=1, size=5))

    def answer(self, port=1):
        for last in (0, 1):
            self.port("r", port, id=port, data=0, resp=0, last=last)

    def write(self, col, bank=0, row=0, port=1, strobe=(1 << 32) - 1):
        """AW and W of one piece with `strobe` on both beats, answered later by `respond`."""
        address = self.map.to_addr(0, bank, row, col)
        self.port("aw", port, ax=Ax(id=port, addr=address, len=1, size=5))
        for last in (0, 1):
            self.port("w", port, data=0, strb=strobe, last=last)

    def respond(self, port=1):
        self.port("b", port, id=port, resp=0)

    def wait(self, cycles):
        self.cycle += cycles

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


def test_write_left_out_goes_with_the_next_check_wr():
    stream = Stream()
    stream.data_wr(40)
    stream.data_wr(41)
    data_wr = stream.cycle
    stream.read(41)
    stream.check_wr(5, {40: 0xFF})
    left = stream.cycle
    stream.check_wr(5, {41: 0xFF})
    stream.answer()
    assert stream.result()["left_out"] == 1
    (carried_data, left_by, carrier), = stream.check.carries
    assert (carried_data.cycle, left_by.cycle, carrier.cycle) == (data_wr, left, stream.cycle)


def test_write_left_out_twice_fails():
    stream = Stream()
    stream.data_wr(40)
    stream.data_wr(41)
    data_wr = stream.cycle
    stream.read(41)
    stream.read(41, port=0)
    stream.check_wr(5, {40: 0xFF})
    first = stream.cycle
    stream.data_wr(42)
    stream.check_wr(5, {42: 0xFF})
    fails(stream, rf"cycle {stream.cycle}: the check WR of group \(bank 0, row 0x0, group 5\) "
                  rf"leaves out the write to col 41 \(data WR in cycle {data_wr}\) again\. The "
                  rf"check WR of the group in cycle {first} left it out")


def test_write_left_out_twice_fails_after_being_carried_once():
    stream = Stream()
    stream.data_wr(40)
    stream.data_wr(41)
    stream.read(41)
    stream.check_wr(5, {40: 0xFF})
    stream.check_wr(5, {41: 0xFF})
    stream.answer()
    stream.data_wr(41)
    stream.data_wr(43)
    stream.read(41)
    stream.read(41, port=0)
    stream.check_wr(5, {43: 0xFF})
    stream.data_wr(44)
    stream.check_wr(5, {44: 0xFF})
    stream.check_wr(5, {41: 0xFF})
    fails(stream, "leaves out the write to col 41")


def test_write_left_out_with_no_piece_in_flight_fails():
    stream = Stream()
    stream.data_wr(40)
    stream.data_wr(41)
    stream.read(42)
    stream.write(41)
    stream.check_wr(5, {40: 0xFF})
    stream.check_wr(5, {41: 0xFF})
    fails(stream, "no read or partial write of the piece")


def test_write_left_out_without_port_record_fails():
    stream = Stream(ports=False)
    stream.data_wr(40)
    stream.data_wr(41)
    stream.read(41)
    stream.check_wr(5, {40: 0xFF})
    stream.check_wr(5, {41: 0xFF})
    fails(stream, "no read or partial write of the piece")


@pytest.mark.parametrize("lead", [INSERTION_DELAY, INSERTION_DELAY - 1])
def test_read_handshake_before_the_check_wr(lead):
    stream = Stream()
    stream.data_wr(40)
    stream.data_wr(41)
    # the next command comes 4 cycles later
    stream.read(41, at=stream.cycle + 4 - lead)
    stream.check_wr(5, {40: 0xFF})
    stream.check_wr(5, {41: 0xFF})
    stream.answer()
    if lead < INSERTION_DELAY:
        fails(stream, "no read or partial write of the piece")
    else:
        stream.result()


def test_read_answered_before_the_check_wr_fails():
    stream = Stream()
    stream.data_wr(40)
    stream.data_wr(41)
    stream.read(41)
    stream.wait(10)
    stream.answer()
    stream.check_wr(5, {40: 0xFF})
    stream.check_wr(5, {41: 0xFF})
    fails(stream, "no read or partial write of the piece")


def test_partial_write_in_flight_can_leave_a_write_out():
    stream = Stream()
    stream.data_wr(40)
    stream.data_wr(41)
    stream.write(41, strobe=0x0F)
    stream.check_wr(5, {40: 0xFF})
    stream.respond()
    stream.check_wr(5, {41: 0xFF})
    assert stream.result()["left_out"] == 1


def test_whole_word_write_cannot_leave_a_write_out():
    stream = Stream()
    stream.data_wr(40)
    stream.data_wr(41)
    stream.write(41, strobe=0xFF)
    stream.check_wr(5, {40: 0xFF})
    stream.check_wr(5, {41: 0xFF})
    fails(stream, "no read or partial write of the piece")


def test_partial_write_answered_long_before_fails():
    stream = Stream()
    stream.data_wr(40)
    stream.data_wr(41)
    stream.write(41, strobe=0x0F)
    stream.respond()
    stream.wait(20)
    stream.check_wr(5, {40: 0xFF})
    stream.check_wr(5, {41: 0xFF})
    fails(stream, "no read or partial write of the piece")


def test_one_read_leaves_out_one_write_only():
    stream = Stream()
    stream.read(41)
    stream.data_wr(40)
    stream.data_wr(41)
    stream.check_wr(5, {40: 0xFF})
    stream.check_wr(5, {41: 0xFF})
    stream.data_wr(41)
    stream.data_wr(42)
    stream.check_wr(5, {42: 0xFF})
    stream.check_wr(5, {41: 0xFF})
    stream.answer()
    fails(stream, r"(?s)^1 inline ECC command rule.*no read or partial write")


def test_two_writes_left_out_of_one_check_wr_fail():
    stream = Stream()
    stream.data_wr(40)
    stream.data_wr(41)
    stream.data_wr(42)
    stream.read(41)
    stream.read(42, port=0)
    stream.check_wr(5, {40: 0xFF})
    stream.check_wr(5, {41: 0xFF, 42: 0xFF})
    fails(stream, "leaves out 2 writes")


def test_reset_drops_the_pieces_in_flight():
    stream = Stream()
    stream.read(41)
    stream.check.reset(stream.cycle)
    stream.data_wr(40)
    stream.data_wr(41)
    stream.check_wr(5, {40: 0xFF})
    stream.check_wr(5, {41: 0xFF})
    fails(stream, "no read or partial write of the piece")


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


def test_write_left_out_and_never_carried_fails():
    stream = Stream()
    stream.data_wr(40)
    stream.data_wr(41)
    stream.check_wr(5, {40: 0xFF})
    fails(stream, "has no check WR")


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
