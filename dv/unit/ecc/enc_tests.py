import os
import random

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from ecc_code import CHECK_BITS, WORD_BITS, encode
from ecc_env import WORD_MASK, pack, reset, start_clock

WORDS = 8
REGISTERED = os.environ.get("ECC_ENC_REGISTERED", "1") == "1"


def random_piece(rng):
    words = [rng.getrandbits(WORD_BITS) for _ in range(WORDS)]
    poisoned = [rng.random() < 0.2 for _ in range(WORDS)]
    return words, poisoned


def drive(dut, piece, valid=True):
    words, poisoned = piece
    dut.valid_i.value = int(valid)
    dut.data_i.value = pack(words, WORD_BITS)
    dut.poison_i.value = pack([int(p) for p in poisoned], 1)


def expected_check(piece):
    words, poisoned = piece
    return pack([encode(word, poison) for word, poison in zip(words, poisoned)], CHECK_BITS)


def check_output(dut, piece, where):
    if piece is None:
        assert int(dut.valid_o.value) == 0, f"{where}: valid_o without a piece"
        return
    assert int(dut.valid_o.value) == 1, f"{where}: valid_o missing"
    assert int(dut.check_o.value) == expected_check(piece), f"{where}: check_o"


async def start(dut):
    dut.valid_i.value = 0
    dut.data_i.value = 0
    dut.poison_i.value = 0
    start_clock(dut)
    await reset(dut)


async def stream(dut, pieces, rng, idle=0.0):
    """Check every piece in its own cycle, or one cycle later when registered."""
    queue = list(pieces)
    pending = None
    seen = 0
    cycle = 0
    while queue or pending is not None:
        await FallingEdge(dut.clk_i)
        if REGISTERED:
            check_output(dut, pending, f"cycle {cycle}")
            seen += pending is not None
        pending = None
        if queue and rng.random() >= idle:
            pending = queue.pop(0)
            drive(dut, pending)
        else:
            drive(dut, random_piece(rng), valid=False)
        if not REGISTERED:
            await Timer(1, unit="ns")
            check_output(dut, pending, f"cycle {cycle}")
            seen += pending is not None
            pending = None
        cycle += 1
    dut.valid_i.value = 0
    assert seen == len(pieces), f"{seen} of {len(pieces)} pieces seen"
    return cycle


@cocotb.test()
async def encode_pieces(dut):
    rng = random.Random(21)
    pieces = [([0] * WORDS, [False] * WORDS), ([WORD_MASK] * WORDS, [False] * WORDS),
              ([0] * WORDS, [True] * WORDS)]
    pieces += [random_piece(rng) for _ in range(600)]
    await start(dut)
    cycles = await stream(dut, pieces[:300], rng)
    assert cycles == 300 + REGISTERED, "back-to-back pieces took idle cycles"
    await stream(dut, pieces[300:], rng, idle=0.4)


@cocotb.test()
async def single_bits(dut):
    """Each data bit alone gives its own column in every word."""
    rng = random.Random(22)
    pieces = [([1 << ((bit + 8 * w) % WORD_BITS) for w in range(WORDS)], [False] * WORDS)
              for bit in range(WORD_BITS)]
    await start(dut)
    await stream(dut, pieces, rng)


@cocotb.test()
async def reset_mid_stream(dut):
    rng = random.Random(23)
    await start(dut)
    for round_index in range(3):
        await stream(dut, [random_piece(rng) for _ in range(20)], rng, idle=0.2)
        await FallingEdge(dut.clk_i)
        drive(dut, random_piece(rng))
        await RisingEdge(dut.clk_i)
        await Timer(2, unit="ns")
        assert int(dut.valid_o.value) == 1, f"round {round_index}: piece in flight"
        dut.rst_ni.value = 0
        await Timer(1, unit="ns")
        assert int(dut.valid_o.value) == int(not REGISTERED), f"round {round_index}: valid_o"
        await RisingEdge(dut.clk_i)
        await Timer(1, unit="ns")
        assert int(dut.valid_o.value) == int(not REGISTERED), f"round {round_index}: in reset"

        # a piece in the first cycle after reset
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        piece = random_piece(rng)
        drive(dut, piece)
        if not REGISTERED:
            await Timer(1, unit="ns")
            check_output(dut, piece, f"round {round_index}: first piece after reset")
        await FallingEdge(dut.clk_i)
        if REGISTERED:
            check_output(dut, piece, f"round {round_index}: first piece after reset")
        dut.valid_i.value = 0
