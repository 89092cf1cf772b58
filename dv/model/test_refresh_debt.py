from math import floor

import pytest

from model.device import CMD_NAMES, Command, DeviceError, DeviceModel
from model.refresh_debt import (COUNT_LEAD, RefreshDebt, RefreshRounds, bound_for_set, limit_low,
                                maintenance_wait, refresh_due_wait, repayment, temperature_wait)
from model.timing import load_timing_sets

SETS = load_timing_sets()
TOP = SETS[0]
REFI_PB = TOP.t_refi // 16
INIT_REFAB = 10
START = INIT_REFAB + TOP.t_rfcab


def command(name, bank=0):
    return Command(CMD_NAMES.index(name), bg=bank // 4, ba=bank % 4)


def counted_device(postpone_limit=32, pullin_limit=0, raise_errors=True, slack=0):
    device = DeviceModel(0, SETS, postpone_limit=postpone_limit, raise_errors=raise_errors)
    debt = RefreshDebt(device, postpone_limit, pullin_limit, slack=slack)
    device.init(0, True)
    device.init(4, False)
    device.command(INIT_REFAB, 0, command("REFAB"))
    return device, debt


class Controller:
    """Refreshes as a controller at its postpone limit would, from its own debt."""

    def __init__(self, device, limit, offset=0, delay=0):
        self.device = device
        self.limit = limit
        self.paid = 0
        self.offset = offset
        self.delay = delay
        self.next_bank = 0
        self.last = None

    def own_debt(self, cycle):
        return floor(self.device.intervals(cycle) - self.device.intervals(START)) - self.paid \
            - self.offset

    def run(self, start, end, target=None):
        target = self.limit if target is None else target
        for cycle in range(start, end):
            self.device.advance(cycle)
            spaced = self.last is None or cycle - self.last >= TOP.t_pbr2pbr
            due = self.own_debt(cycle - self.delay) >= target and self.own_debt(cycle) >= target
            if spaced and due and self.device.power == "active" and not self.device._grants:
                self.device.command(cycle, 0, command("REFPB", self.next_bank))
                self.next_bank = (self.next_bank + 1) % 16
                self.paid += 1
                self.last = cycle


def test_count_starts_after_init_refab():
    device, debt = counted_device()
    device.advance(START - 1)
    assert debt.debt is None
    device.advance(START)
    assert debt.debt == 0
    device.advance(START + 5 * REFI_PB)
    assert debt.debt == 5


def test_debt_at_postpone_limit_passes():
    device, debt = counted_device(postpone_limit=32)
    Controller(device, 32).run(START, START + 400 * REFI_PB)
    device.check_end(START + 400 * REFI_PB)
    assert debt.peak == 32


def test_debt_above_postpone_limit_fails():
    device, debt = counted_device(postpone_limit=32)
    with pytest.raises(DeviceError, match="refresh debt: debt 33"):
        Controller(device, 34).run(START, START + 400 * REFI_PB)


def test_refresh_late_by_the_count_lead_passes():
    device, debt = counted_device(postpone_limit=32)
    Controller(device, 33, delay=COUNT_LEAD).run(START, START + 100 * REFI_PB)
    device.check_end(START + 100 * REFI_PB)
    assert debt.peak == 33 and not debt.breaches


def test_refresh_late_beyond_the_count_lead_fails():
    device, debt = counted_device(postpone_limit=32)
    with pytest.raises(DeviceError, match="refresh debt: debt 33"):
        Controller(device, 33, delay=COUNT_LEAD + 1).run(START, START + 100 * REFI_PB)


def test_slack_of_one_credit_passes_one_above():
    device, debt = counted_device(postpone_limit=32, slack=1)
    Controller(device, 34).run(START, START + 100 * REFI_PB)
    device.check_end(START + 100 * REFI_PB)
    assert debt.peak == 34 and not debt.breaches


def power_down_case(above):
    """Debt at the limit less one at PDE, `above` credits past the limit at the exit, then
    the excess repaid by one REFAB at the close after the exit."""
    device, debt = counted_device(postpone_limit=16, raise_errors=False)
    controller = Controller(device, 16)
    pde = START + 40 * REFI_PB + 20
    controller.run(START, pde)
    device.command(pde, 0, command("PDE"))
    pdx = pde + (1 + above) * REFI_PB
    device.command(pdx, 0, command("PDX"))
    h = pdx + TOP.t_xp + debt.sequence_tail
    device.advance(h)
    refab = h + repayment(TOP, 0, max(above, 1))["close"]
    device.command(refab, 0, command("REFAB"))
    controller.paid -= 16
    controller.run(refab + TOP.t_rfcab, refab + 40 * REFI_PB)
    return device, debt


def test_power_down_one_credit_above_passes():
    device, debt = power_down_case(1)
    assert debt.peak == 17 and device.errors == []


def test_power_down_two_credits_above_fails():
    device, debt = power_down_case(2)
    assert any("refresh debt: debt 18" in error for error in device.errors)


def hold(device, start, end):
    device.update_grant(start, True)
    device.advance(end - 1)
    device.update_grant(end, False)


def refab_repayment(device, debt, first, count, step=TOP.t_rfcab):
    """REFABs from cycle `first`, `step` apart, with every bank closed."""
    for k in range(count):
        device.command(first + k * step, 0, command("REFAB"))


def test_hold_excess_repaid_passes():
    device, debt = counted_device(postpone_limit=48)
    controller = Controller(device, 48)
    hold_start = START + 200 * REFI_PB
    hold_end = hold_start + 40 * REFI_PB
    controller.run(START, hold_start)
    hold(device, hold_start, hold_end)
    h = hold_end + 1
    device.advance(h)
    entry = debt.repayments[-1]
    assert entry["h"] == h and entry["excess"] >= 39
    assert entry["count"] == 3 and entry["back_by"] == entry["close"] + 2 * TOP.t_rfcab
    refab_repayment(device, debt, h + entry["close"], 3)
    controller.paid -= 3 * 16
    controller.last = None
    controller.run(h + entry["close"] + 2 * TOP.t_rfcab + TOP.t_rfcab, h + 200 * REFI_PB)
    device.check_end(h + 200 * REFI_PB)
    assert debt.peak >= 48 + 39 and debt.peak_excess >= 39
    assert entry["back"] is not None and entry["back"] <= h + entry["back_by"]


def test_hold_excess_kept_fails():
    device, debt = counted_device(postpone_limit=48, raise_errors=False)
    controller = Controller(device, 48)
    hold_start = START + 200 * REFI_PB
    hold_end = hold_start + 40 * REFI_PB
    controller.run(START, hold_start)
    hold(device, hold_start, hold_end)
    # the controller pays only down to 20 credits above its limit
    controller.run(hold_end + 1, hold_end + 200 * REFI_PB, target=48 + 20)
    assert any("still above the postpone limit" in error for error in device.errors)


def test_excess_repaid_at_refpb_pace_fails():
    # one REFPB every tPBR2PBR is slower than the REFABs that the timing set allows
    device, debt = counted_device(postpone_limit=16, raise_errors=False)
    controller = Controller(device, 16)
    hold_start = START + 40 * REFI_PB
    hold_end = hold_start + 22 * REFI_PB
    controller.run(START, hold_start)
    hold(device, hold_start, hold_end)
    controller.run(hold_end + 1, hold_end + 100 * REFI_PB, target=17)
    assert debt.peak_excess >= 21
    assert any("still above the postpone limit" in error for error in device.errors)


def test_repayment_late_first_refab_fails():
    device, debt = counted_device(postpone_limit=32, raise_errors=False)
    controller = Controller(device, 32)
    hold_start = START + 60 * REFI_PB
    hold_end = hold_start + 30 * REFI_PB
    controller.run(START, hold_start)
    hold(device, hold_start, hold_end)
    h = hold_end + 1
    device.advance(h)
    entry = debt.repayments[-1]
    # the repayment starts only after the cycle by which its last refresh is due
    refab_repayment(device, debt, h + entry["back_by"] + 1, entry["count"])
    assert any("still above the postpone limit" in error for error in device.errors)


def test_repayment_delayed_by_maintenance_passes():
    device, debt = counted_device(postpone_limit=32)
    controller = Controller(device, 32)
    hold_start = START + 60 * REFI_PB
    hold_end = hold_start + 30 * REFI_PB
    controller.run(START, hold_start)
    hold(device, hold_start, hold_end)
    h = hold_end + 1
    device.advance(h)
    entry = debt.repayments[-1]
    wait = maintenance_wait(TOP)
    device.command(h + entry["close"], 0, command("MPC"))
    refab_repayment(device, debt, h + entry["close"] + wait, entry["count"])
    device.advance(h + entry["close"] + wait + entry["count"] * TOP.t_rfcab)
    assert device.errors == []


def test_second_hold_during_repayment_fails():
    device, debt = counted_device(postpone_limit=32, raise_errors=False)
    controller = Controller(device, 32)
    hold_start = START + 60 * REFI_PB
    hold_end = hold_start + 30 * REFI_PB
    controller.run(START, hold_start)
    hold(device, hold_start, hold_end)
    h = hold_end + 1
    device.advance(h)
    entry = debt.repayments[-1]
    device.command(h + entry["close"], 0, command("REFAB"))
    # a second hold before the repayment is complete
    second = h + entry["close"] + TOP.t_rfcab
    hold(device, second, second + 20 * REFI_PB)
    assert any("still above the postpone limit" in error for error in device.errors)


def test_repayment_figures_of_the_specification():
    # the worked example: top set, derating shift 2, 64 credits above the limit
    entry = repayment(TOP, 2, 64)
    assert (entry["interval"], entry["close"], entry["count"]) == (29, 44, 6)
    assert (entry["back_by"], entry["end_by"]) == (719, 854)
    assert temperature_wait(TOP) == 289 and refresh_due_wait(TOP) == 289


def test_derated_credit_from_the_third_cycle_after_the_data():
    device, debt = counted_device(postpone_limit=32)
    device.advance(START + 80)
    device.set_temperature(0x10, 2)
    mrr = START + 90
    device.command(mrr, 0, Command(CMD_NAMES.index("MRR"), mr_addr=4))
    applied = mrr + TOP.rl + TOP.n + 2
    device.advance(applied - 1)
    assert debt.interval == 117 and debt.debt == 0
    # the running interval is measured against the new value, so a credit falls due at once
    device.advance(applied)
    assert debt.interval == 29 and debt.debt == 1
    device.advance(applied + 28)
    assert debt.debt == 1
    device.advance(applied + 29 * 3)
    assert debt.debt == 4


def self_refresh_case(drop):
    """Debt of 30 credits at self-refresh entry, 100 intervals in self-refresh, then a
    controller that pays its debt down to zero and later runs at its limit again."""
    device, debt = counted_device(postpone_limit=32, raise_errors=False)
    controller = Controller(device, 32)
    controller.run(START, START + 100 * REFI_PB, target=1)
    sre = START + 130 * REFI_PB
    controller.run(START + 100 * REFI_PB, sre, target=31)
    device.command(sre, 0, command("SRE"))
    kept = debt.debt
    srx = sre + 100 * REFI_PB
    device.command(srx, 0, command("SRX"))
    if drop:
        controller.offset = controller.own_debt(srx)
    start = srx + TOP.t_xsr
    controller.run(start, start + 50 * REFI_PB, target=1)
    controller.run(start + 50 * REFI_PB, start + 200 * REFI_PB)
    return device, debt, kept


def test_debt_kept_through_self_refresh_passes():
    device, debt, kept = self_refresh_case(drop=False)
    assert kept >= 29
    assert device.errors == []


def test_debt_dropped_at_self_refresh_exit_fails():
    device, debt, kept = self_refresh_case(drop=True)
    assert any("refresh debt" in error for error in device.errors)


def test_negative_debt_cleared_at_exit_and_floor():
    device, debt = counted_device(postpone_limit=32, pullin_limit=4)
    device.advance(START)
    for k in range(6):
        device.command(START + 1 + k * TOP.t_pbr2pbr, 0, command("REFPB", k))
    assert debt.debt == -4
    device.command(START + 230, 0, command("SRE"))
    device.command(START + 600, 0, command("SRX"))
    assert debt.at(START + 599) == -4
    assert debt.debt == 0


def test_later_initialization_keeps_debt():
    device, debt = counted_device(postpone_limit=32)
    restart = START + 20 * REFI_PB + 5
    device.advance(restart - 1)
    assert debt.debt == 20
    device.init(restart, True)
    device.init(restart + 8, False)
    device.command(restart + 20, 0, command("REFAB"))
    assert debt.debt == 4
    device.advance(START + 30 * REFI_PB + 20)
    assert debt.debt == 14


def test_per_bank_repayment_without_fallback():
    entry = repayment(TOP, 0, 6, all_bank=False)
    assert (entry["close"], entry["step"], entry["credits"]) == (42, 44, 1)
    assert entry["count"] == 12 and entry["back_by"] == 42 + 11 * 44


def frequency_case(limit, target):
    device, debt = counted_device(postpone_limit=limit, raise_errors=False)
    Controller(device, target).run(START, START + 40 * REFI_PB + 50)
    request = START + 40 * REFI_PB + 50
    device.freq_change(request, 0, SETS[0].ratio_code, True)
    device.advance(request + 1)
    device.freq_change(request + 60, 0, SETS[0].ratio_code, False)
    device.advance(request + 61)
    return device


def test_frequency_request_below_the_limit_passes():
    device = frequency_case(16, 16)
    assert device.errors == []


def test_frequency_request_at_the_limit_fails():
    device = frequency_case(16, 17)
    assert any("frequency request" in error for error in device.errors)


def test_refab_floor_at_minus_15_below_the_pull_in_limit():
    device, debt = counted_device(postpone_limit=32, pullin_limit=0)
    first = START + 3 * REFI_PB + 1
    device.advance(first)
    assert debt.debt == 3
    device.command(first, 0, command("REFAB"))
    assert debt.debt == -13
    assert debt.overpaid == []
    second = first + TOP.t_rfcab
    device.advance(second)
    before = debt.debt
    assert before == -12
    device.command(second, 0, command("REFAB"))
    assert debt.debt == -15
    assert debt.overpaid == [(second, "REFAB", -12, -15)]


def test_refab_floor_is_a_larger_pull_in_limit():
    device, debt = counted_device(postpone_limit=32, pullin_limit=15)
    first = START + REFI_PB + 1
    device.advance(first)
    device.command(first, 0, command("REFAB"))
    assert debt.debt == -15
    assert debt.overpaid == []
    second = START + 3 * REFI_PB + 1
    device.advance(second)
    assert debt.debt == -13
    device.command(second, 0, command("REFAB"))
    assert debt.debt == -15
    assert debt.overpaid == [(second, "REFAB", -13, -15)]


def test_refpb_floor_stays_at_the_pull_in_limit():
    device, debt = counted_device(postpone_limit=32, pullin_limit=2)
    device.advance(START)
    for k in range(3):
        device.command(START + 1 + k * TOP.t_pbr2pbr, 0, command("REFPB", k))
    assert debt.debt == -2
    assert [entry[1:] for entry in debt.overpaid] == [("REFPB", -2, -2)]
    assert [entry[1:] for entry in debt.payments] == [("REFPB", 0, -1), ("REFPB", -1, -2),
                                                       ("REFPB", -2, -2)]


def test_bound_of_a_limit_not_above_g():
    # G is 21 at derating shift 3 with the top point's set
    assert bound_for_set(TOP, 3, 22) == 22
    assert bound_for_set(TOP, 3, 21) == 22
    assert bound_for_set(TOP, 3, 4) == 22
    assert bound_for_set(TOP, 1, 6) == 6
    assert limit_low(TOP, 3, 21) and not limit_low(TOP, 3, 22)
    assert limit_low(TOP, 0, 3) and not limit_low(TOP, 0, 4)


def test_bound_set_for_the_point_in_use_fails_one_above():
    device, debt = counted_device(postpone_limit=6, pullin_limit=0)
    debt.set_bound(bound_for_set(TOP, 1, 6))
    with pytest.raises(DeviceError, match="refresh debt: debt 7"):
        Controller(device, 8).run(START, START + 400 * REFI_PB)


def rounds_device():
    device = DeviceModel(0, SETS)
    rounds = RefreshRounds(device)
    device.init(0, True)
    device.init(4, False)
    device.command(INIT_REFAB, 0, command("REFAB"))
    return device, rounds


def refresh_banks(device, banks, start, step=TOP.t_pbr2pbr + 1):
    for index, bank in enumerate(banks):
        device.command(start + index * step, 0, command("REFPB", bank))
    return start + len(banks) * step


def test_rounds_in_any_order_with_refabs_pass():
    device, rounds = rounds_device()
    cycle = refresh_banks(device, [5, 3, 0, 9, 12, 1, 2, 4], START)
    device.command(cycle, 0, command("REFAB"))
    cycle = refresh_banks(device, [6, 7, 8, 10, 11, 13, 14, 15], cycle + TOP.t_rfcab)
    cycle = refresh_banks(device, list(range(16)), cycle)
    assert len(rounds.rounds) == 2
    assert rounds.owed_banks() == list(range(16))
    assert not device.errors


def test_second_refpb_before_the_owed_banks_fails():
    device, rounds = rounds_device()
    cycle = refresh_banks(device, [11, 0, 2, 4], START)
    with pytest.raises(DeviceError, match="refresh round"):
        refresh_banks(device, [0], cycle)
    assert rounds.outside == [(cycle, 0, [1, 3] + list(range(5, 11)) + list(range(12, 16)))]


def test_refab_leaves_the_round_as_it_is():
    device, rounds = rounds_device()
    cycle = refresh_banks(device, list(range(8)), START)
    device.command(cycle, 0, command("REFAB"))
    with pytest.raises(DeviceError, match="bank 3, already refreshed"):
        refresh_banks(device, [3], cycle + TOP.t_rfcab)


def test_rounds_stop_at_self_refresh():
    device, rounds = rounds_device()
    cycle = refresh_banks(device, [0, 1], START)
    device.command(cycle + TOP.t_rfcpb, 0, command("SRE"))
    assert rounds.owed_banks() is None and rounds.stopped[1] == "SRE"
