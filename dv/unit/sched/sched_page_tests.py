"""Adaptive page policy cases on the queue stand-in."""

import cocotb

from sched_env import PAGE_ADAPTIVE, SCHED_FIELDS, TOP_SET, Harness, pack

# cycles from the end of the idle time, or from the earliest PRE the timing set allows, to the PRE
CLOSE_LAG = 3


class PageModel:
    """Per-bank timeout as the specification states it: start at PAGE_TIMEOUT clamped into the
    limits, raise by a quarter plus one on a row hit, halve on a conflict PRE."""

    def __init__(self, sched):
        self.timeout = {}
        self.load(sched)

    def load(self, sched):
        self.lower = sched["page_timeout_min"]
        self.upper = max(sched["page_timeout_max"], self.lower)
        self.start = min(max(sched["page_timeout"], self.lower), self.upper)
        self.timeout = {}

    def get(self, bank):
        return self.timeout.get(bank, self.start)

    def hit(self, bank):
        value = self.get(bank)
        self.timeout[bank] = min(value + value // 4 + 1, self.upper)

    def conflict(self, bank):
        self.timeout[bank] = max(self.get(bank) // 2, self.lower)


def set_page(h, model, **fields):
    h.sched.update(fields)
    h.dut.sched_cfg_i.value = pack(SCHED_FIELDS, h.sched)
    model.load(h.sched)


def commands_since(h, start, bank, names):
    return [(cycle, c) for cycle, c in h.issued
            if cycle >= start and c.bank == bank and c.name in names]


async def wait_for(h, start, bank, names, limit):
    for _ in range(limit):
        found = commands_since(h, start, bank, names)
        if found:
            return found[0][0]
        await h.step()
    raise AssertionError(f"no {names} to bank {bank} within {limit} cycles of cycle {start}")


async def open_row(h, bank, row, hold=0):
    """One read to a closed bank. Its RD is held back `hold` cycles after the ACT."""
    begin = h.cycle
    entry = h.add("rd", bank, row, 0)
    act = await wait_for(h, begin, bank, ("ACT",), 200)
    if hold:
        entry.ready = False
        await h.run(hold)
        entry.ready = True
    rd = await wait_for(h, act, bank, ("RD",), 200)
    return act, rd


async def add_hits(h, bank, row, count, gap):
    """`count` row hits, each added `gap` cycles after the RD of the one before."""
    cases = []
    for hit in range(count):
        await h.run(gap)
        begin = h.cycle
        h.add("rd", bank, row, 1 + hit)
        cases.append(await wait_for(h, begin, bank, ("RD",), 200))
    return cases


async def check_close(h, bank, act, cases, timeout, what):
    last = max([act] + cases)
    pre = await wait_for(h, last + 1, bank, ("PRE",), timeout + 200)
    earliest = max([act + h.tset["t_ras"]] + [cas + h.tset["t_rtp"] for cas in cases])
    bound = max(last + timeout, earliest)
    assert bound <= pre <= bound + CLOSE_LAG, \
        f"{what}: bank {bank} closed in cycle {pre}, last ACT or CAS in cycle {last}, timeout " \
        f"{timeout}, timing allows cycle {earliest}"
    if last + timeout >= earliest:
        assert pre == last + timeout + CLOSE_LAG, \
            f"{what}: bank {bank} closed in cycle {pre}, expected {last + timeout + CLOSE_LAG}"
    between = [c for cycle, c in h.issued if last < cycle < pre and c.bank == bank]
    assert not between, f"{what}: {between} to bank {bank} before its close"
    return pre


async def conflict(h, model, bank, row, other):
    """A miss to `other` while `row` is open. Returns the ACT and RD of the new row."""
    begin = h.cycle
    h.add("rd", bank, other, 0)
    pre = await wait_for(h, begin, bank, ("PRE",), 200)
    model.conflict(bank)
    act = await wait_for(h, pre, bank, ("ACT",), 200)
    rd = await wait_for(h, act, bank, ("RD",), 200)
    return act, rd


@cocotb.test()
async def page_idle_from_every_cas(dut):
    """The idle time restarts at the first CAS, however late it comes after the ACT."""
    h = Harness(dut, seed=301)
    model = PageModel(h.sched)
    await h.start(watchdog_cycles=4000)
    for bank, hold in enumerate((0, 5, 10)):
        act, rd = await open_row(h, bank, 3, hold)
        assert rd - act >= max(TOP_SET["t_rcd"], hold), (act, rd)
        await check_close(h, bank, act, [rd], model.get(bank), f"RD held {hold} cycles")
        await h.run(4)
    h.assert_clean()


@cocotb.test()
async def page_timeout_adapts(dut):
    """Row hits raise a bank's timeout up to PAGE_TIMEOUT_MAX and conflicts lower it down to
    PAGE_TIMEOUT_MIN, one bank apart from the others."""
    h = Harness(dut, seed=302, sched={"page_timeout": 8, "page_timeout_min": 4,
                                      "page_timeout_max": 16})
    model = PageModel(h.sched)
    await h.start(watchdog_cycles=6000)
    bank = 5

    # hits raise 8 to 11, 14 and then the maximum
    act, rd = await open_row(h, bank, 1)
    cases = [rd] + await add_hits(h, bank, 1, 3, 5)
    for _ in cases[1:]:
        model.hit(bank)
    assert model.get(bank) == 16
    await check_close(h, bank, act, cases, model.get(bank), "after hits")

    # a quiet bank keeps the starting value
    act, rd = await open_row(h, 9, 2)
    await check_close(h, 9, act, [rd], model.get(9), "other bank")

    # conflicts halve it down to the minimum
    row = 1
    act, rd = await open_row(h, bank, row)
    for step in range(3):
        act, rd = await conflict(h, model, bank, row + step, row + step + 1)
    assert model.get(bank) == 4
    await check_close(h, bank, act, [rd], model.get(bank), "after conflicts")

    # and hits raise it again from there
    act, rd = await open_row(h, bank, 7)
    cases = [rd] + await add_hits(h, bank, 7, 2, 2)
    for _ in cases[1:]:
        model.hit(bank)
    await check_close(h, bank, act, cases, model.get(bank), "raised from the minimum")
    h.assert_clean()


@cocotb.test()
async def page_limits_equal_or_crossed(dut):
    """Every setting of the three fields is legal and is written while rows are open. The
    timeouts restart at PAGE_TIMEOUT clamped into the limits, and a minimum above the maximum
    holds every timeout at the minimum."""
    h = Harness(dut, seed=303)
    model = PageModel(h.sched)
    await h.start(watchdog_cycles=20000)
    settings = [
        (24, 24, 24), (200, 200, 200), (16, 15, 64), (16, 16, 64), (16, 30, 20),
        (100, 4, 64), (2, 10, 64), (0, 0, 0), (9, 4, 64),
    ]
    bank = 0
    for index, (timeout, low, high) in enumerate(settings):
        what = f"timeout {timeout}, min {low}, max {high}"

        # the write lands while a row is open and after its bank's timeout has moved
        act, rd = await open_row(h, bank, 2 * index)
        cases = [rd] + await add_hits(h, bank, 2 * index, 2, 2)
        set_page(h, model, page_policy=PAGE_ADAPTIVE, page_timeout=timeout,
                 page_timeout_min=low, page_timeout_max=high)
        change = h.cycle + 1
        pre = await wait_for(h, cases[-1] + 1, bank, ("PRE",), 600)
        earliest = max(act + h.tset["t_ras"], cases[-1] + h.tset["t_rtp"])
        bound = max(cases[-1] + model.get(bank), earliest, change)
        assert bound <= pre <= bound + CLOSE_LAG, \
            f"{what}: row open across the write closed in cycle {pre}, last RD in cycle " \
            f"{cases[-1]}, setting in force from cycle {change}"
        await h.run(4)

        act, rd = await open_row(h, bank, 2 * index + 1)
        await check_close(h, bank, act, [rd], model.get(bank), what)
        act, rd = await open_row(h, bank, 2 * index)
        cases = [rd] + await add_hits(h, bank, 2 * index, 2, 2)
        for _ in cases[1:]:
            model.hit(bank)
        act, rd = await conflict(h, model, bank, 2 * index, 2 * index + 1)
        await check_close(h, bank, act, [rd], model.get(bank), what + ", after a conflict")
        bank = (bank + 3) % 16
    h.assert_clean()


@cocotb.test()
async def page_close_held_through_init(dut):
    """A row still open when an initialization sequence takes the bus gets no PRE from the page
    policy before or during the PHY handshake. The handshake closes every bank, so no PRE
    follows it either, and the next read to the old row opens it again."""
    h = Harness(dut, seed=304)
    model = PageModel(h.sched)
    await h.start(watchdog_cycles=3000)
    bank, row = 6, 3
    _, rd = await open_row(h, bank, row)
    quiet = model.get(bank) + h.tset["t_ras"] + 4 * CLOSE_LAG

    # the sequence owns the bus, well past the bank's timeout
    h.seq_busy = 1
    h.pre_hold = 1
    await h.run(quiet)
    assert not commands_since(h, rd + 1, bank, ("PRE",)), "PRE while initialization holds it"
    assert (int(dut.bank_open_o.value) >> bank) & 1, "bank closed before the handshake"

    # handshake
    h.init = 1
    await h.run(6)
    h.init = 0
    await h.run(4)
    assert not (int(dut.bank_open_o.value) >> bank) & 1, "bank open after the handshake"

    # sequence ends
    h.seq_busy = 0
    h.pre_hold = 0
    await h.run(quiet)
    closes = commands_since(h, rd + 1, bank, ("PRE", "PREA"))
    assert not closes, f"{closes} after the handshake closed bank {bank}"
    await open_row(h, bank, row)
    h.assert_clean()
