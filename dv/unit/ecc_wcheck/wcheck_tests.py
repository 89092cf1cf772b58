"""Random cases of ydm_ecc_wcheck against the code of the ECC model."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

from model import ecc

DEPTH = 8
SLOT_BITS = 3
CHANNEL = 1
PIECE_BITS = 512
ADDR_W = 28
SLOT_CMD_W = 70
PHY_CMD_W = 49
ECC_SLOT_W = 15
CMD_WR = 3


def inject_word(arm, two_bits, channel, bit_a, bit_b):
    return (arm << 9) | (two_bits << 8) | (channel << 6) | (bit_a << 3) | bit_b


def check_wr_slot(col):
    """A valid WR in slot 0, its fields after valid and cmd are not read by the unit."""
    cmd = (1 << (PHY_CMD_W - 1)) | (CMD_WR << (PHY_CMD_W - 5)) | (col << 16)
    return cmd << (SLOT_CMD_W - PHY_CMD_W)


class Model:
    def __init__(self):
        self.check = [[None] * 8 for _ in range(DEPTH)]
        self.written = [0] * DEPTH
        self.poison = [0] * DEPTH

    def encode(self, slot, data, strobes, merge):
        whole = 0
        for word in range(8):
            if (strobes >> (8 * word)) & 0xFF == 0xFF:
                whole |= 1 << word
                value = (data >> (64 * word)) & ((1 << 64) - 1)
                self.check[slot][word] = ecc.encode(value)
        self.written[slot] = whole | (self.written[slot] if merge else 0)
        self.poison[slot] = (self.poison[slot] if merge else 0) & ~whole

    def fill_merge(self, slot, words, check):
        """The merge step of a fill gives the partly written words their code."""
        for word in range(8):
            if (words >> word) & 1:
                self.check[slot][word] = (check >> (8 * word)) & 0xFF
        self.written[slot] |= words

    def payload(self, gathered, cols, flip):
        enable = 0
        data = {}
        for slot in gathered:
            lane = cols[slot] & 7
            for word in range(8):
                if (self.written[slot] >> word) & 1:
                    byte = 8 * lane + word
                    enable |= 1 << byte
                    value = self.check[slot][word]
                    if (self.poison[slot] >> word) & 1:
                        value ^= ecc.POISON
                    data[byte] = value ^ flip
        return enable, data


def random_strobes(rng):
    strobes = 0
    for word in range(8):
        kind = rng.random()
        if kind < 0.6:
            lanes = 0xFF
        elif kind < 0.8:
            lanes = 0
        else:
            lanes = rng.randrange(1, 0xFF)
        strobes |= lanes << (8 * word)
    return strobes


@cocotb.test()
async def payload_against_model(dut):
    """Encoded lines with whole, empty and partial words, merges and poisoned words are
    gathered by check WRs of up to eight writes, one per lane, with and without an armed
    injection, and the payload is compared byte by byte with the model's code."""
    rng = random.Random(71)
    cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
    for name in ("wb_we_i", "wb_merge_i", "wb_slot_i", "stage_line_i", "poison_set_i",
                 "poison_slot_i", "poison_words_i", "merge_valid_i", "merge_slot_i",
                 "merge_words_i", "merge_check_i", "slot_i", "ecc_slot_i", "gather_i",
                 "addr_i", "inject_i", "inject_allow_i"):
        getattr(dut, name).value = 0
    dut.enable_i.value = 1
    dut.rst_ni.value = 0
    await FallingEdge(dut.clk_i)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    await FallingEdge(dut.clk_i)

    model = Model()
    used = set()
    check_wrs = injected = 0
    for step in range(600):
        choice = rng.random()
        if choice < 0.55 or not used:
            slot = rng.randrange(DEPTH)
            data = rng.getrandbits(PIECE_BITS)
            strobes = random_strobes(rng)
            merge = slot in used and rng.random() < 0.3
            dut.wb_we_i.value = 1
            dut.wb_merge_i.value = int(merge)
            dut.wb_slot_i.value = slot
            dut.stage_line_i.value = (data << 64) | strobes
            await FallingEdge(dut.clk_i)
            dut.wb_we_i.value = 0
            model.encode(slot, data, strobes, merge)
            used.add(slot)
            # the store takes the check bytes one cycle after the copy
            await FallingEdge(dut.clk_i)
        elif choice < 0.6:
            slot = rng.choice(sorted(used))
            words = rng.randrange(1, 256) & ~model.written[slot]
            check = rng.getrandbits(64)
            dut.merge_valid_i.value = 1
            dut.merge_slot_i.value = slot
            dut.merge_words_i.value = words
            dut.merge_check_i.value = check
            await FallingEdge(dut.clk_i)
            dut.merge_valid_i.value = 0
            model.fill_merge(slot, words, check)
        elif choice < 0.68:
            slot = rng.choice(sorted(used))
            words = rng.randrange(1, 256)
            dut.poison_set_i.value = 1
            dut.poison_slot_i.value = slot
            dut.poison_words_i.value = words
            await FallingEdge(dut.clk_i)
            dut.poison_set_i.value = 0
            model.poison[slot] |= words
        else:
            count = rng.randrange(1, len(used) + 1)
            gathered = rng.sample(sorted(used), count)
            lanes = rng.sample(range(8), count)
            cols = {}
            addr = 0
            for slot, lane in zip(gathered, lanes):
                cols[slot] = 8 * rng.randrange(7) + lane
                addr |= cols[slot] << (slot * ADDR_W)
            arm = rng.random() < 0.3
            channel = CHANNEL if rng.random() < 0.8 else 0
            allow = rng.random() < 0.8
            two_bits = rng.randrange(2)
            bit_a, bit_b = rng.randrange(8), rng.randrange(8)
            fires = arm and channel == CHANNEL and allow
            flip = ((1 << bit_a) ^ ((1 << bit_b) if two_bits else 0)) if fires else 0
            dut.inject_i.value = inject_word(int(arm), two_bits, channel, bit_a, bit_b)
            dut.inject_allow_i.value = int(allow)
            dut.slot_i.value = check_wr_slot(56)
            dut.ecc_slot_i.value = 1 << (ECC_SLOT_W - 1)
            dut.gather_i.value = sum(1 << slot for slot in gathered)
            dut.addr_i.value = addr
            await ReadOnly()
            payload = int(dut.ecc_wr_o.value)
            enable = payload >> PIECE_BITS
            want_enable, want_data = model.payload(gathered, cols, flip)
            assert enable == want_enable, \
                f"step {step}: enable {enable:#x}, expected {want_enable:#x}"
            for byte, value in want_data.items():
                got = (payload >> (8 * byte)) & 0xFF
                assert got == value, f"step {step}: byte {byte} is {got:#04x}, expected {value:#04x}"
            assert int(dut.inject_done_o.value) == int(fires), f"step {step}: inject done"
            check_wrs += 1
            injected += int(fires and flip != 0)
            await FallingEdge(dut.clk_i)
            for name in ("slot_i", "ecc_slot_i", "gather_i", "inject_i"):
                getattr(dut, name).value = 0
    assert check_wrs > 100 and injected > 10, (check_wrs, injected)

    # with ecc off no payload and no injection
    dut.enable_i.value = 0
    dut.inject_i.value = inject_word(1, 0, CHANNEL, 2, 0)
    dut.inject_allow_i.value = 1
    dut.slot_i.value = check_wr_slot(56)
    dut.ecc_slot_i.value = 1 << (ECC_SLOT_W - 1)
    await ReadOnly()
    assert int(dut.ecc_wr_o.value) == 0 and int(dut.inject_done_o.value) == 0
