import random
from math import floor
from dataclasses import replace

import pytest

from model.device import CMD_NAMES, Command, DeviceError, DeviceModel
from model.pattern import initial_piece
from model.timing import load_timing_sets

SETS = load_timing_sets()
TOP = SETS[0]
REFI_PB = TOP.t_refi // 16
FULL = (1 << 256) - 1


def command(name, bank=0, row=0, col=0, mr_addr=0, mr_data=0):
    return Command(CMD_NAMES.index(name), bg=bank // 4, ba=bank % 4, row=row, col=col,
                   mr_addr=mr_addr, mr_data=mr_data)


def ready_device(sets=SETS, **options):
    device = DeviceModel(0, sets, **options)
    device.init(0, True)
    device.init(4, False)
    return device


def run(device, steps):
    """Apply steps of the form (cycle, name, arguments) in order."""
    for cycle, name, *args in steps:
        if name == "data":
            device.write_data(cycle, *args)
        elif name == "grant":
            device.update_grant(cycle, *args)
        elif name == "freq":
            device.freq_change(cycle, *args)
        elif name == "init":
            device.init(cycle, *args)
        elif name == "advance":
            device.advance(cycle)
        else:
            slot = args[1] if len(args) > 1 else 0
            device.command(cycle, slot, command(name, **(args[0] if args else {})))


def write_beats(cycle, piece, mask_bytes, n):
    """Write data steps for one piece from `cycle`, with mask bits of 1 on unused lanes."""
    width = 64 // n
    steps = []
    for k in range(n):
        data = int.from_bytes(piece[k * width:(k + 1) * width], "little")
        mask = sum(1 << i for i in range(32) if i >= width or mask_bytes[k * width + i])
        steps.append((cycle + k, "data", data, mask))
    return steps


def read_piece(device, first, n):
    width = 64 // n
    out = b""
    for k in range(n):
        words = device.read_data_due(first + k)
        assert len(words) == 1
        out += (words[0] & ((1 << (8 * width)) - 1)).to_bytes(width, "little")
    return out


def test_legal_sequence_and_data():
    device = ready_device(fsp_mr_addr=16)
    piece = bytes(random.Random(7).randrange(256) for _ in range(64))
    mask = [i % 5 == 0 for i in range(64)]
    expected = bytes(initial_piece(0, 0, 5, 2)[i] if mask[i] else piece[i] for i in range(64))

    # activate, read twice, write, read back
    run(device, [(10, "ACT", dict(bank=0, row=5)), (19, "RD", dict(bank=0, col=1)),
                 (23, "RD", dict(bank=0, col=2))])
    assert read_piece(device, 31, 2) == initial_piece(0, 0, 5, 1)
    run(device, [(33, "WR", dict(bank=0, col=2))])
    assert read_piece(device, 35, 2) == initial_piece(0, 0, 5, 2)
    assert device.read_data_due(37) == []
    run(device, write_beats(39, piece, mask, 2))
    run(device, [(47, "RD", dict(bank=0, col=2)), (58, "PRE", dict(bank=0))])
    assert read_piece(device, 59, 2) == expected
    assert device.peek(0, 5, 2) == expected

    # precharge, refresh, second bank, all-bank refresh
    run(device, [(60, "REFPB", dict(bank=0)),
                 (64, "ACT", dict(bank=1, row=9)), (85, "PRE", dict(bank=1)),
                 (90, "REFAB")])

    # mode registers, power-down, self-refresh
    run(device, [(225, "MRW", dict(mr_addr=10, mr_data=0x55)), (232, "MRR", dict(mr_addr=10)),
                 (236, "MPC", dict(mr_data=0x4F))])
    assert device.read_data_due(244) == [0x55]
    assert device.read_data_due(245) == [0]
    assert device.mpc_opcodes == [(236, 0x4F)]
    run(device, [(246, "PDE"), (250, "PDX"), (254, "SRE"), (262, "SRX")])

    # frequency change to point 1, then a read and a write at ratio 8
    run(device, [(401, "MRW", dict(mr_addr=16, mr_data=1)), (414, "freq", 1, 1, True),
                 (454, "freq", 1, 1, False)])
    assert device.t is SETS[1]
    point1 = SETS[1]
    run(device, [(456, "ACT", dict(bank=2, row=3)), (465, "RD", dict(bank=2, col=4))])
    first = 465 + point1.rl
    wr = 465 + point1.t_rtw
    for k in range(4):
        if first + k == wr:
            run(device, [(wr, "WR", dict(bank=2, col=4))])
        words = device.read_data_due(first + k)
        low = words[0] & ((1 << 128) - 1)
        assert low.to_bytes(16, "little") == initial_piece(0, 2, 3, 4)[16 * k:16 * k + 16]
        assert words[0] >> 128 == low ^ ((1 << 128) - 1)
    run(device, write_beats(wr + point1.wl, piece, [False] * 64, 4))
    assert device.peek(2, 3, 4) == piece

    device.check_end(wr + 100)
    assert device.errors == []
    assert device.stats["busy"] == 4 * 2 + 2 * 4
    assert device.stats["RD"] == 4 and device.stats["WR"] == 2 and device.stats["acts"] == 3
    assert device.stats["row_misses"] == 2 and device.stats["row_hits"] == 4
    assert device.stats["turnarounds"] == 3
    assert device.stats["refreshes"] == 2


def test_slot_pair_in_one_cycle():
    device = ready_device()
    run(device, [(10, "ACT", dict(bank=0, row=1), 0), (10, "PRE", dict(bank=5), 1),
                 (19, "RD", dict(bank=0, col=0), 0), (19, "ACT", dict(bank=4, row=2), 1)])
    assert device.errors == []


WRONG = {
    "tRCD": [(10, "ACT", {}), (18, "RD", {})],
    "tRP": [(10, "ACT", {}), (40, "PRE", {}), (48, "ACT", {})],
    "tRAS": [(10, "ACT", {}), (30, "PRE", {})],
    "tRC": [(10, "ACT", {}), (31, "PRE", {}), (40, "ACT", {})],
    "tRRD": [(10, "ACT", {}), (11, "ACT", dict(bank=1))],
    "tFAW": [(10 + 3 * b, "ACT", dict(bank=b)) for b in range(4)] + [(22, "ACT", dict(bank=4))],
    "tCCD_L": [(10, "ACT", {}), (13, "ACT", dict(bank=1)), (22, "RD", {}),
               (24, "RD", dict(bank=1))],
    "tCCD_S": [(10, "ACT", {}), (13, "ACT", dict(bank=4)), (22, "RD", {}),
               (23, "RD", dict(bank=4))],
    "tWTR_S": [(10, "ACT", {}), (13, "ACT", dict(bank=4)), (22, "WR", {}),
               (28, "data", 0, 0), (29, "data", 0, 0), (32, "RD", dict(bank=4))],
    "tWTR_L": [(10, "ACT", {}), (13, "ACT", dict(bank=1)), (22, "WR", {}),
               (28, "data", 0, 0), (29, "data", 0, 0), (34, "RD", dict(bank=1))],
    "tRTW": [(10, "ACT", {}), (19, "RD", {}), (25, "WR", {})],
    "tWR": [(10, "ACT", {}), (19, "WR", {}), (25, "data", 0, 0), (26, "data", 0, 0),
            (40, "PRE", {})],
    "tRTP": [(10, "ACT", {}), (28, "RD", {}), (31, "PRE", {})],
    "tPPD": [(10, "ACT", {}), (40, "PRE", {}), (41, "PRE", dict(bank=3))],
    "tRPab": [(10, "ACT", {}), (40, "PREA", {}), (50, "ACT", dict(bank=2))],
    "tRFCpb": [(10, "REFPB", {}), (50, "ACT", {})],
    "tPBR2PBR": [(10, "REFPB", {}), (50, "REFPB", dict(bank=1))],
    "tPBR2ACT": [(10, "REFPB", {}), (13, "ACT", dict(bank=1))],
    "tRFCab": [(10, "REFAB", {}), (100, "ACT", {})],
    "tMRW": [(10, "MRW", {}), (14, "MRW", {})],
    "tMRD": [(10, "MRW", {}), (16, "ACT", {})],
    "tMRR": [(10, "MRR", {}), (13, "ACT", {})],
    "tCKE": [(10, "PDE", {}), (13, "PDX", {})],
    "tXP": [(10, "PDE", {}), (14, "PDX", {}), (17, "ACT", {})],
    "tSR": [(10, "SRE", {}), (17, "SRX", {})],
    "tXSR": [(10, "SRE", {}), (18, "SRX", {}), (100, "ACT", {})],
    "CAS to closed bank": [(10, "RD", {})],
    "ACT to open bank": [(10, "ACT", {}), (50, "ACT", dict(row=1))],
    "REFPB to open bank": [(10, "ACT", {}), (50, "REFPB", {})],
    "bank state: REFAB with open banks": [(10, "ACT", {}), (40, "REFAB", {})],
    "bank state: SRE with open banks": [(10, "ACT", {}), (40, "SRE", {})],
    "power-down: ACT .* in power-down": [(10, "PDE", {}), (20, "ACT", {})],
    "power-down: PDX outside": [(10, "PDX", {})],
    "self-refresh: PRE .* in self-refresh": [(10, "SRE", {}), (200, "PRE", {})],
    "update grant: ACT .* while": [(10, "grant", True), (12, "ACT", {})],
    "update grant: ACT .* in the cycle after": [(10, "grant", True), (20, "grant", False),
                                             (20, "ACT", {})],
    "retrain grant": [(10, "grant", True, "retrain"), (12, "ACT", {})],
    "frequency change: ACT .* during": [(10, "freq", 1, 1, True), (12, "ACT", {})],
    "frequency change: requested with open banks": [(10, "ACT", {}), (30, "freq", 1, 1, True)],
    "frequency change: requested with data in flight": [(10, "MRR", {}),
                                                        (15, "freq", 1, 1, True)],
    "frequency change: ratio code": [(10, "freq", 1, 0, True)],
    "initialization: ACT .* between": [(10, "init", True), (12, "ACT", {})],
    "write data: valid with no write data due, next due in cycle 25": [
        (10, "ACT", {}), (19, "WR", {}), (24, "data", 0, 0)],
    "write data: valid with no write data due$": [(10, "data", 0, 0)],
    "write data: missing": [(10, "ACT", {}), (19, "WR", {}), (25, "data", 0, 0),
                            (30, "advance")],
    "data bus": [(10, "ACT", {}), (19, "MRR", {}), (25, "WR", {})],
    "data in flight: PDE": [(10, "MRR", {}), (15, "PDE", {})],
    "data in flight: SRE": [(10, "MRR", {}), (15, "SRE", {})],
    "data in flight: PDE while read or write": [(10, "ACT", {}), (19, "WR", {}), (20, "PDE", {})],
}


@pytest.mark.parametrize("rule", sorted(WRONG))
def test_rejects(rule):
    sets = SETS
    if rule == "tRC":
        sets = [replace(TOP, t_rc=35)] + SETS[1:]
    if rule == "tFAW":
        sets = [replace(TOP, t_faw=16)] + SETS[1:]
    device = ready_device(sets)
    steps = WRONG[rule]
    with pytest.raises(DeviceError, match=rule):
        run(device, steps)
    assert device.errors
    with pytest.raises(DeviceError):
        device.check_end(1000)


def test_legal_neighbours_of_wrong_cases():
    """Each rule at exactly its minimum is accepted."""
    device = ready_device()
    unused = FULL >> 224
    run(device, [(10, "ACT", {}), (13, "ACT", dict(bank=4)), (16, "ACT", dict(bank=8)),
                 (19, "RD", {}), (22, "RD", dict(bank=4)), (25, "RD", dict(bank=8)),
                 (35, "WR", {}), (41, "data", 0, unused), (42, "data", 0, unused),
                 (46, "RD", dict(bank=4)), (49, "RD", {}), (60, "PRE", {}),
                 (62, "PRE", dict(bank=4)), (69, "ACT", {})])
    assert device.errors == []


def test_upper_lanes_must_be_masked():
    device = ready_device()
    run(device, [(10, "freq", 1, 1, True), (20, "freq", 1, 1, False), (30, "ACT", {}),
                 (39, "WR", {})])
    first = 39 + SETS[1].wl
    with pytest.raises(DeviceError, match="unused upper lanes"):
        device.write_data(first, 0, 0)


def test_missed_refresh_deadline():
    # bank 0 is refreshed every 145 intervals, the others every round
    device = ready_device(hold_headroom=1600)
    cycle = 10
    with pytest.raises(DeviceError, match="refresh deadline: bank 0 not refreshed within 144"):
        for interval in range(400):
            bank = interval % 16
            if bank != 0 or interval % 145 == 0:
                device.command(cycle, 0, command("REFPB", bank=bank))
            cycle += REFI_PB
    when = 10 + 144 * REFI_PB + 1
    assert f"cycle {when}:" in device.errors[0]


def test_deadline_met_at_window():
    device = ready_device(hold_headroom=1600)
    device.command(4 + 144 * REFI_PB, 0, command("REFAB"))
    device.command(4 + 288 * REFI_PB, 0, command("REFAB"))
    device.check_end(4 + 288 * REFI_PB + 10)


def test_refresh_count_shortfall():
    # a bank is never refreshed
    device = ready_device(refresh_window=10_000, hold_headroom=0)
    cycle = 10
    with pytest.raises(DeviceError, match="refresh count: bank 15"):
        for interval in range(200):
            bank = interval % 15
            device.command(cycle, 0, command("REFPB", bank=bank))
            cycle += REFI_PB


def self_refresh_with_debt(refresh_intervals):
    """32 intervals with no refresh, self-refresh, then REFAB at the given intervals."""
    device = ready_device(hold_headroom=0)
    sre = 4 + 32 * REFI_PB
    device.command(sre, 0, command("SRE"))
    srx = sre + 5000
    device.command(srx, 0, command("SRX"))
    for k in refresh_intervals:
        device.command(srx + TOP.t_xsr + (k - 32) * REFI_PB, 0, command("REFAB"))
    return device


def test_refresh_debt_dropped_in_self_refresh():
    with pytest.raises(DeviceError, match="refresh count"):
        self_refresh_with_debt([64 + 16 * j for j in range(40)])


def test_refresh_debt_kept_through_self_refresh():
    device = self_refresh_with_debt([33, 35] + [48 + 16 * j for j in range(40)])
    device.check_end(4 + 32 * REFI_PB + 5000 + TOP.t_xsr + (48 + 16 * 39 - 32) * REFI_PB)


def test_round_robin_at_postpone_limit_passes():
    # debt held at 32 with one per-bank refresh per interval, for 3000 intervals
    device = ready_device()
    start = 4 + 32 * REFI_PB + 20
    for interval in range(3000):
        device.command(start + interval * REFI_PB, 0, command("REFPB", bank=interval % 16))
    device.check_end(start + 3000 * REFI_PB - REFI_PB + 5)
    assert device.errors == []


def debt_at_limit_with_hold(hold, postpone_limit=48, **options):
    """Per-bank refresh holding the debt at the postpone limit, with one PHY update of `hold`
    intervals after 200 intervals. Debt left by the hold is paid one REFPB every tPBR2PBR."""
    device = ready_device(postpone_limit=postpone_limit, raise_errors=False, **options)
    hold_start = 4 + 200 * REFI_PB
    hold_end = hold_start + hold * REFI_PB
    end = hold_end + 200 * REFI_PB
    issued = 0
    cycle = 5
    while cycle < end:
        if cycle == hold_start:
            device.update_grant(hold_start, True)
            device.update_grant(hold_end, False)
            cycle = hold_end + 1
        debt = floor(device.intervals(cycle)) - issued
        if debt >= postpone_limit:
            device.command(cycle, 0, command("REFPB", bank=issued % 16))
            issued += 1
            cycle += TOP.t_pbr2pbr
        else:
            cycle += 1
    device.advance(end)
    return device, hold_start, end


def test_hold_within_headroom_passes():
    # debt rises from 48 to 128 credits, the whole headroom of a 144-interval window
    device, _, end = debt_at_limit_with_hold(144 - 16 - 48)
    assert device.lag_rounds == 8
    device.check_end(end)
    assert device.stats["refreshes"] > 400


def test_hold_without_headroom_fails():
    device, _, _ = debt_at_limit_with_hold(144 - 16 - 48, hold_headroom=0)
    assert device.errors
    assert all("refresh count" in error for error in device.errors)


def test_hold_beyond_headroom_fails():
    # 148 credits owed, but every bank is still refreshed within its window
    device, hold_start, _ = debt_at_limit_with_hold(100)
    assert device.errors
    assert all("refresh count" in error for error in device.errors)
    first = int(device.errors[0].split("cycle ")[1].split(":")[0])
    assert first > hold_start + (144 - 16 - 48) * REFI_PB


def test_headroom_must_fit_window():
    with pytest.raises(ValueError, match="do not fit the window"):
        DeviceModel(0, SETS, refresh_window=64, postpone_limit=63)


def test_derating_takes_effect_at_temperature_read():
    device = ready_device(temp_mr_addr=4, hold_headroom=1600)
    device.set_temperature(0x05, refresh_shift=1)
    assert device.intervals(4 + REFI_PB) == 1
    device.command(4 + REFI_PB, 0, command("MRR", mr_addr=4))
    assert device.read_data_due(4 + REFI_PB + TOP.rl) == [0x05]
    assert device.intervals(4 + 3 * REFI_PB) == 5


def test_frequency_change_needs_set_point_write():
    device = ready_device(fsp_mr_addr=16)
    with pytest.raises(DeviceError, match="no MRW to MR16"):
        device.freq_change(10, 1, 1, True)


def test_command_before_initialization():
    device = DeviceModel(0, SETS)
    with pytest.raises(DeviceError, match="before initialization"):
        device.command(3, 0, command("ACT"))


def test_controller_reset_requires_initialization():
    device = ready_device()
    device.command(10, 0, command("ACT"))
    device.controller_reset(20)
    with pytest.raises(DeviceError, match="before initialization"):
        device.command(30, 0, command("PRE"))


def test_errors_kept_when_not_raised():
    device = ready_device(raise_errors=False)
    device.command(10, 0, command("RD"))
    assert len(device.errors) == 1
    with pytest.raises(DeviceError, match="1 device errors"):
        device.check_end(20)


def test_random_legal_traffic_reads_back():
    """Random row traffic with conservative spacing, checked against a byte memory."""
    rng = random.Random(3)
    device = ready_device()
    shadow = {}
    t = TOP
    cycle = 10
    next_refresh = t.t_refi
    for _ in range(300):
        if cycle >= next_refresh:
            device.command(cycle, 0, command("REFAB"))
            cycle += t.t_rfcab
            next_refresh += t.t_refi
        bank = rng.randrange(16)
        row = rng.randrange(4)
        col = rng.randrange(4)
        device.command(cycle, 0, command("ACT", bank=bank, row=row))
        cycle += t.t_rcd
        key = (bank, row, col)
        if rng.random() < 0.5:
            piece = bytes(rng.randrange(256) for _ in range(64))
            mask = [rng.random() < 0.3 for _ in range(64)]
            device.command(cycle, 0, command("WR", bank=bank, col=col))
            run(device, write_beats(cycle + t.wl, piece, mask, t.n))
            old = shadow.get(key, initial_piece(0, *key))
            shadow[key] = bytes(old[i] if mask[i] else piece[i] for i in range(64))
            cycle += t.wl + t.n + t.t_wr
        else:
            device.command(cycle, 0, command("RD", bank=bank, col=col))
            assert read_piece(device, cycle + t.rl, t.n) == shadow.get(key, initial_piece(0, *key))
            cycle += t.rl + t.n
        device.command(cycle + t.t_ras, 0, command("PRE", bank=bank))
        cycle += t.t_ras + t.t_rp
    device.check_end(cycle)


def test_check_column_is_ordinary_data():
    device = ready_device()
    piece = bytes(range(64, 128))
    mask = [not 8 <= i < 16 for i in range(64)]
    run(device, [(10, "ACT", dict(bank=3, row=7)), (19, "WR", dict(bank=3, col=58))])
    run(device, write_beats(19 + TOP.wl, piece, mask, TOP.n))
    expected = bytearray(initial_piece(0, 3, 7, 58))
    expected[8:16] = piece[8:16]
    assert device.peek(3, 7, 58) == bytes(expected)
    assert device.written[(3, 7, 58)] == 0xFF << 8
    run(device, [(40, "RD", dict(bank=3, col=58))])
    assert read_piece(device, 40 + TOP.rl, TOP.n) == bytes(expected)


def test_default_unwritten_content_unchanged():
    assert ready_device().peek(2, 9, 60) == initial_piece(0, 2, 9, 60)


def test_unwritten_content_option():
    from model import ecc
    content = ecc.uncorrectable_content(seed=11)
    device = ready_device(unwritten=content)
    again = ready_device(unwritten=ecc.uncorrectable_content(seed=11))
    for bank, row, col in [(0, 0, 0), (7, 100, 23), (15, 5, 61)]:
        assert device.peek(bank, row, col) == content(0, bank, row, col)
        assert again.peek(bank, row, col) == device.peek(bank, row, col)
        assert device.peek(bank, row, col) != initial_piece(0, bank, row, col)
    data = device.peek(4, 4, 12)
    check_col, base = ecc.check_location(12)
    checks = device.peek(4, 4, check_col)[base:base + 8]
    assert all(r.uncorrectable for r in ecc.decode_piece(data, checks))

    # a read of a never-written location returns that content
    run(device, [(10, "ACT", dict(bank=4, row=4)), (19, "RD", dict(bank=4, col=12))])
    assert read_piece(device, 19 + TOP.rl, TOP.n) == data

    # and a partial write keeps it in the bytes it does not write
    piece = bytes(64)
    mask = [i >= 4 for i in range(64)]
    run(device, [(40, "WR", dict(bank=4, col=12))])
    run(device, write_beats(40 + TOP.wl, piece, mask, TOP.n))
    assert device.peek(4, 4, 12) == bytes(4) + data[4:]


def test_flip_stored_bits():
    device = ready_device()
    before = device.peek(1, 2, 3)
    device.flip(1, 2, 3, [0, 9, 511])
    after = device.peek(1, 2, 3)
    assert after[0] == before[0] ^ 0x01
    assert after[1] == before[1] ^ 0x02
    assert after[63] == before[63] ^ 0x80
    assert after[2:63] == before[2:63]
    assert device.flips == [((1, 2, 3), 0), ((1, 2, 3), 9), ((1, 2, 3), 511)]
    assert (1, 2, 3) not in device.written

    # flipping back restores the piece, and a read returns the flipped bits
    device.flip(1, 2, 3, [9])
    run(device, [(10, "ACT", dict(bank=1, row=2)), (19, "RD", dict(bank=1, col=3))])
    expected = bytearray(before)
    expected[0] ^= 0x01
    expected[63] ^= 0x80
    assert read_piece(device, 19 + TOP.rl, TOP.n) == bytes(expected)

    # a check byte is flipped the same way
    device.flip(1, 2, 57, [8 * 20 + 3])
    assert device.peek(1, 2, 57)[20] == initial_piece(0, 1, 2, 57)[20] ^ 0x08
    with pytest.raises(ValueError):
        device.flip(1, 2, 3, [512])


def test_read_delay_moves_data_and_keeps_it_in_flight():
    """With a read delay the data comes that many cycles after RL, stays in flight until its
    last cycle at the PHY, and the data bus is still checked at RL."""
    delay = 3
    device = ready_device(read_delay=delay)
    run(device, [(10, "ACT", {}), (19, "RD", {}), (23, "RD", dict(col=1))])
    first = 19 + TOP.rl + delay
    assert device.read_data_due(first - 1) == []
    assert read_piece(device, first, 2) == initial_piece(0, 0, 0, 0)
    last = 23 + TOP.rl + delay + TOP.n - 1
    assert device.data_in_flight(last)
    assert read_piece(device, first + 4, 2) == initial_piece(0, 0, 0, 1)
    assert not device.data_in_flight(last + 1)
    assert device.errors == []
    device = ready_device(read_delay=delay)
    with pytest.raises(DeviceError, match="data bus"):
        run(device, [(10, "ACT", {}), (19, "MRR", {}), (25, "WR", {})])


@pytest.mark.parametrize("step", [("PDE",), ("SRE",), ("freq", 1, 1, True)])
def test_read_delay_counts_for_idle_bus_rules(step):
    """A PDE, SRE or frequency request in the last cycle of delayed read data fails, and
    one cycle later passes."""
    delay = 5
    last = 10 + TOP.rl + delay + TOP.n - 1
    device = ready_device(read_delay=delay)
    run(device, [(10, "MRR", {})])
    with pytest.raises(DeviceError, match="data in flight"):
        run(device, [(last, *step)])
    device = ready_device(read_delay=delay)
    run(device, [(10, "MRR", {}), (last + 1, *step)])
    assert device.errors == []


def test_read_delay_must_be_whole_cycles():
    with pytest.raises(ValueError):
        DeviceModel(0, SETS, read_delay=-1)
    with pytest.raises(ValueError):
        DeviceModel(0, SETS, read_delay=1.5)
