import random

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from ecc_code import (CHECK_BITS, CLEAN, CODE_BITS, CORRECTED_CHECK, CORRECTED_DATA, POISON,
                      UNCORRECTABLE, WORD_BITS, all_pairs, decode, encode, flip)
from ecc_env import WORD_MASK, pack, reset, results, start_clock, unpack

WORDS = 4
DATA_BITS = WORDS * WORD_BITS


def beat_of(words, checks, tag=0):
    return {"words": list(words), "checks": list(checks), "tag": tag}


def corrupt(word, positions):
    check = encode(word)
    for position in positions:
        word, check = flip(word, check, position)
    return word, check


def drive(dut, beat, valid=True):
    dut.valid_i.value = int(valid)
    dut.tag_i.value = beat["tag"]
    dut.data_i.value = pack(beat["words"], WORD_BITS)
    dut.check_i.value = pack(beat["checks"], CHECK_BITS)


def expect(beat):
    decoded = [decode(word, check) for word, check in zip(beat["words"], beat["checks"])]
    return {
        "tag": beat["tag"],
        "data": pack([word for word, _, _ in decoded], WORD_BITS),
        "results": [(status, syndrome) for _, status, syndrome in decoded],
        "corrected": any(status in (CORRECTED_DATA, CORRECTED_CHECK) for _, status, _ in decoded),
        "uncorrectable": any(status == UNCORRECTABLE for _, status, _ in decoded),
    }


def check_output(dut, expected, where):
    if expected is None:
        assert int(dut.valid_o.value) == 0, f"{where}: valid_o without a beat"
        assert int(dut.corrected_o.value) == 0, f"{where}: corrected_o without a beat"
        assert int(dut.uncorrectable_o.value) == 0, f"{where}: uncorrectable_o without a beat"
        return
    assert int(dut.valid_o.value) == 1, f"{where}: valid_o missing"
    assert int(dut.tag_o.value) == expected["tag"], f"{where}: tag_o"
    assert int(dut.data_o.value) == expected["data"], f"{where}: data_o"
    assert results(dut, WORDS) == expected["results"], f"{where}: result_o"
    assert int(dut.corrected_o.value) == expected["corrected"], f"{where}: corrected_o"
    assert int(dut.uncorrectable_o.value) == expected["uncorrectable"], f"{where}: uncorrectable_o"


async def start(dut, enable=1):
    dut.enable_i.value = enable
    dut.valid_i.value = 0
    dut.tag_i.value = 0
    dut.data_i.value = 0
    dut.check_i.value = 0
    start_clock(dut)
    await reset(dut)


async def stream(dut, beats, rng=None, idle=0.0):
    """Drive the beats with random idle cycles and check each one exactly one cycle later."""
    queue = list(beats)
    pending = None
    checked = 0
    cycle = 0
    filler = rng or random.Random(len(beats))
    while queue or pending is not None:
        await FallingEdge(dut.clk_i)
        check_output(dut, pending, f"cycle {cycle}")
        checked += pending is not None
        if queue and (rng is None or rng.random() >= idle):
            beat = queue.pop(0)
            drive(dut, beat)
            pending = expect(beat)
        else:
            drive(dut, beat_of([filler.getrandbits(WORD_BITS) for _ in range(WORDS)],
                               [filler.getrandbits(CHECK_BITS) for _ in range(WORDS)]), valid=False)
            pending = None
        cycle += 1
    dut.valid_i.value = 0
    assert checked == len(beats), f"{checked} of {len(beats)} beats seen"
    return cycle


def random_words(rng):
    return [rng.getrandbits(WORD_BITS) for _ in range(WORDS)]


@cocotb.test()
async def clean_words(dut):
    rng = random.Random(11)
    beats = []
    for index in range(200):
        words = random_words(rng)
        if index < 2:
            words = [0] * WORDS if index == 0 else [WORD_MASK] * WORDS
        beats.append(beat_of(words, [encode(word) for word in words], rng.getrandbits(1)))
    await start(dut)
    await stream(dut, beats)
    for beat in beats:
        assert all(status == CLEAN for status, _ in expect(beat)["results"])


@cocotb.test()
async def single_errors(dut):
    """Every data and check bit of every lane, three rounds of random data."""
    rng = random.Random(12)
    beats = []
    originals = []
    for _ in range(3):
        for position in range(CODE_BITS):
            words = random_words(rng)
            stored = [corrupt(word, [(position + 18 * lane) % CODE_BITS])
                      for lane, word in enumerate(words)]
            beats.append(beat_of([word for word, _ in stored], [check for _, check in stored]))
            originals.append(words)
    await start(dut)
    await stream(dut, beats)

    # the code's promise, apart from the model's decode
    for beat, words in zip(beats, originals):
        expected = expect(beat)
        assert unpack(expected["data"], WORD_BITS, WORDS) == words
        assert all(status in (CORRECTED_DATA, CORRECTED_CHECK) for status, _ in expected["results"])


@cocotb.test()
async def double_errors_all_pairs(dut):
    """Every pair of the 72 code bits for three data words."""
    rng = random.Random(13)
    pairs = all_pairs()
    beats = []
    for word in (0, WORD_MASK, rng.getrandbits(WORD_BITS)):
        for first in range(0, len(pairs), WORDS):
            group = pairs[first:first + WORDS]
            group += pairs[:WORDS - len(group)]
            stored = [corrupt(word, pair) for pair in group]
            beats.append(beat_of([word for word, _ in stored], [check for _, check in stored]))
    await start(dut)
    await stream(dut, beats)
    for beat in beats:
        assert all(status == UNCORRECTABLE for status, _ in expect(beat)["results"])


@cocotb.test()
async def double_errors_random(dut):
    rng = random.Random(14)
    beats = []
    for _ in range(600):
        stored = [corrupt(rng.getrandbits(WORD_BITS), rng.sample(range(CODE_BITS), 2))
                  for _ in range(WORDS)]
        beats.append(beat_of([word for word, _ in stored], [check for _, check in stored]))
    await start(dut)
    await stream(dut, beats, rng, idle=0.3)
    for beat in beats:
        assert all(status == UNCORRECTABLE for status, _ in expect(beat)["results"])


@cocotb.test()
async def poison(dut):
    rng = random.Random(15)
    beats = []
    for index in range(100):
        words = random_words(rng)
        poisoned = [rng.random() < 0.5 for _ in range(WORDS)]
        if index == 0:
            words, poisoned = [0] * WORDS, [True] * WORDS
        beats.append(beat_of(words, [encode(word, poison) for word, poison in zip(words, poisoned)]))
        for (status, syndrome), poison_word in zip(expect(beats[-1])["results"], poisoned):
            assert (status, syndrome) == ((UNCORRECTABLE, POISON) if poison_word else (CLEAN, 0))
    await start(dut)
    await stream(dut, beats)


@cocotb.test()
async def poison_with_one_flip(dut):
    """Every bit of a poisoned word flipped. The syndrome then has even weight, so every one
    decodes as uncorrectable."""
    rng = random.Random(20)
    beats = []
    statuses = []
    for first in range(0, CODE_BITS, WORDS):
        stored = []
        for lane in range(WORDS):
            word = rng.getrandbits(WORD_BITS)
            stored.append(flip(word, encode(word, poison=True), first + lane))
        beats.append(beat_of([word for word, _ in stored], [check for _, check in stored]))
        statuses += [status for status, _ in expect(beats[-1])["results"]]
    await start(dut)
    await stream(dut, beats)
    assert statuses.count(UNCORRECTABLE) == CODE_BITS


@cocotb.test()
async def mixed_back_to_back(dut):
    """Random mixes of clean, single, double and poisoned words, with and without gaps."""
    rng = random.Random(16)
    beats = []
    for _ in range(800):
        words, checks = [], []
        for _ in range(WORDS):
            word = rng.getrandbits(WORD_BITS)
            kind = rng.randrange(4)
            if kind == 3:
                stored = (word, encode(word, poison=True))
            else:
                stored = corrupt(word, rng.sample(range(CODE_BITS), kind))
            words.append(stored[0])
            checks.append(stored[1])
        beats.append(beat_of(words, checks, rng.getrandbits(1)))
    await start(dut)
    cycles = await stream(dut, beats[:400])
    assert cycles == 401, "back-to-back beats took idle cycles"
    await stream(dut, beats[400:], rng, idle=0.5)


@cocotb.test()
async def bypass(dut):
    """Enable low: data passes in the same cycle, with no status and no correction."""
    rng = random.Random(17)
    await start(dut, enable=0)
    for cycle in range(300):
        await FallingEdge(dut.clk_i)
        words = random_words(rng)
        checks = [encode(word) ^ (1 << rng.randrange(CHECK_BITS)) for word in words]
        beat = beat_of(words, checks, rng.getrandbits(1))
        valid = rng.random() < 0.7
        drive(dut, beat, valid)
        await Timer(1, unit="ns")
        assert int(dut.valid_o.value) == valid, f"cycle {cycle}: valid_o"
        assert int(dut.data_o.value) == pack(words, WORD_BITS), f"cycle {cycle}: data_o"
        assert int(dut.tag_o.value) == beat["tag"], f"cycle {cycle}: tag_o"
        assert int(dut.result_o.value) == 0, f"cycle {cycle}: result_o"
        assert int(dut.corrected_o.value) == 0, f"cycle {cycle}: corrected_o"
        assert int(dut.uncorrectable_o.value) == 0, f"cycle {cycle}: uncorrectable_o"

        # nothing is held for a later cycle
        await RisingEdge(dut.clk_i)
        await Timer(1, unit="ns")
        assert int(dut.valid_o.value) == valid, f"cycle {cycle}: valid_o after the edge"
    dut.valid_i.value = 0


@cocotb.test()
async def enable_changes_while_idle(dut):
    rng = random.Random(18)

    def make(count):
        stored = [[corrupt(rng.getrandbits(WORD_BITS), rng.sample(range(CODE_BITS), 1))
                   for _ in range(WORDS)] for _ in range(count)]
        return [beat_of([w for w, _ in beat], [c for _, c in beat]) for beat in stored]

    await start(dut, enable=0)
    await FallingEdge(dut.clk_i)
    dut.enable_i.value = 1
    await stream(dut, make(20))
    await FallingEdge(dut.clk_i)
    dut.enable_i.value = 0
    beat = make(1)[0]
    drive(dut, beat)
    await Timer(1, unit="ns")
    assert int(dut.valid_o.value) == 1 and int(dut.data_o.value) == pack(beat["words"], WORD_BITS)
    await FallingEdge(dut.clk_i)
    dut.valid_i.value = 0
    dut.enable_i.value = 1
    await stream(dut, make(20))


@cocotb.test()
async def reset_mid_stream(dut):
    rng = random.Random(19)
    await start(dut)
    for round_index in range(3):
        stored = [[corrupt(rng.getrandbits(WORD_BITS), rng.sample(range(CODE_BITS), 2))
                   for _ in range(WORDS)] for _ in range(30)]
        beats = [beat_of([w for w, _ in beat], [c for _, c in beat], 1) for beat in stored]
        await stream(dut, beats[:20], rng, idle=0.2)

        # a beat is in the stage when reset arrives between edges
        await FallingEdge(dut.clk_i)
        drive(dut, beats[20])
        await RisingEdge(dut.clk_i)
        await Timer(2, unit="ns")
        assert int(dut.valid_o.value) == 1, f"round {round_index}: beat in the stage"
        dut.rst_ni.value = 0
        await Timer(1, unit="ns")
        assert int(dut.valid_o.value) == 0, f"round {round_index}: valid_o in reset"
        assert int(dut.uncorrectable_o.value) == 0, f"round {round_index}: flag in reset"
        assert int(dut.result_o.value) == 0, f"round {round_index}: result_o in reset"
        for _ in range(round_index + 1):
            await RisingEdge(dut.clk_i)
            await Timer(1, unit="ns")
            assert int(dut.valid_o.value) == 0, f"round {round_index}: beat taken in reset"

        # a beat in the first cycle after reset
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        drive(dut, beats[21])
        await FallingEdge(dut.clk_i)
        check_output(dut, expect(beats[21]), f"round {round_index}: first beat after reset")
        dut.valid_i.value = 0
        await stream(dut, beats[22:])
