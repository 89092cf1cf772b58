from math import floor

import pytest

from model.device import CMD_NAMES, Command, DeviceError, DeviceModel
from model.refresh_debt import RefreshDebt
from model.timing import load_timing_sets

SETS = load_timing_sets()
TOP = SETS[0]
REFI_PB = TOP.t_refi // 16
INIT_REFAB = 10
START = INIT_REFAB + TOP.t_rfcab


def command(name, bank=0):
    return Command(CMD_NAMES.index(name), bg=bank // 4, ba=bank % 4)


def counted_device(postpone_limit=32, pullin_limit=0, raise_errors=True):
    device = DeviceModel(0, SETS, postpone_limit=postpone_limit, raise_errors=raise_errors)
    debt = RefreshDebt(device, postpone_limit, pullin_limit)
    device.init(0, True)
    device.init(4, False)
    device.command(INIT_REFAB, 0, command("REFAB"))
    return device, debt


class Controller:
    """Refreshes as a controller at its postpone limit would, from its own debt."""

    def __init__(self, device, limit, offset=0):
        self.device = device
        self.limit = limit
        self.paid = 0
        self.offset = offset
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
            if spaced and self.own_debt(cycle) >= target and self.device.power == "active" \
                    and not self.device._grants:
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
    with pytest.raises(DeviceError, match="refresh debt: debt 34"):
        Controller(device, 34).run(START, START + 400 * REFI_PB)


def test_hold_excess_repaid_passes():
    device, debt = counted_device(postpone_limit=48)
    controller = Controller(device, 48)
    hold_start = START + 200 * REFI_PB
    hold_end = hold_start + 40 * REFI_PB
    controller.run(START, hold_start)
    device.update_grant(hold_start, True)
    device.advance(hold_end - 1)
    device.update_grant(hold_end, False)
    controller.run(hold_end + 1, hold_end + 200 * REFI_PB)
    device.check_end(hold_end + 200 * REFI_PB)
    assert debt.peak >= 48 + 39 and debt.peak_excess >= 39


def test_hold_excess_kept_fails():
    device, debt = counted_device(postpone_limit=48, raise_errors=False)
    controller = Controller(device, 48)
    hold_start = START + 200 * REFI_PB
    hold_end = hold_start + 40 * REFI_PB
    controller.run(START, hold_start)
    device.update_grant(hold_start, True)
    device.advance(hold_end - 1)
    device.update_grant(hold_end, False)
    # the controller pays only down to 20 credits above its limit
    controller.run(hold_end + 1, hold_end + 200 * REFI_PB, target=48 + 20)
    assert any("still above the postpone limit" in error for error in device.errors)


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


def test_excess_repaid_at_device_pace_passes():
    # after the hold one REFPB every tPBR2PBR, down to the limit, while credits still arrive
    device, debt = counted_device(postpone_limit=16)
    controller = Controller(device, 16)
    hold_start = START + 40 * REFI_PB
    hold_end = hold_start + 22 * REFI_PB
    controller.run(START, hold_start)
    device.update_grant(hold_start, True)
    device.advance(hold_end - 1)
    device.update_grant(hold_end, False)
    controller.run(hold_end + 1, hold_end + 100 * REFI_PB, target=17)
    device.check_end(hold_end + 100 * REFI_PB)
    assert debt.peak_excess >= 21
