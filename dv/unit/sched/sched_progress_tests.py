"""Scheduler cases of the forward-progress rules, one or more per review finding."""

import cocotb

from sched_env import NUM_BANKS, PAGE_OPEN, Harness, burst_cycles, phy_cmd


# bound of the specification's scheduler section, with no hold and no forced refresh
def urgent_bound(h):
    t = h.tset
    return ((h.sched["min_batch"] + 3) * t["t_rc"] + t["t_rcd"] + t["wl"] + t["t_wr"] +
            t["t_rtw"] + t["t_wtr_l"] + 4 * burst_cycles(t["ratio"]) + 16)


async def until_issued(h, entries, limit):
    for _ in range(limit):
        if all(e.issued is not None and h.cycle >= e.issued for e in entries):
            return
        await h.step()


async def drain_all(h, limit):
    h.drain = 1
    for _ in range(limit):
        if not h.rdq.entries and not h.wrq.entries:
            break
        await h.step()
    h.drain = 0
    await h.run(2)
    assert not h.rdq.entries and not h.wrq.entries, \
        f"drain left {h.rdq.count()} reads and {h.wrq.count()} writes"


@cocotb.test()
async def dr13_urgent_write_under_pins(dut):
    """DR13: the oldest urgent entry is a write whose CAS is blocked by forward copies for a
    while. Write mode is kept for it, no read issues in that time, and it issues as soon as the
    block ends."""
    h = Harness(dut, seed=213, sched={"age_cap": 4000, "page_policy": PAGE_OPEN})
    await h.start(watchdog_cycles=3000)
    write = h.add("wr", 3, 10, 0)
    write.forced_urgent = True
    h.wr_cas_block_forced = 1 << write.index
    await h.run(40)
    reads = [h.add("rd", bank, 5, bank) for bank in (4, 5, 6, 7)]
    for read in reads:
        read.forced_urgent = True
    await h.run(120)
    assert write.issued is None
    rds = [c for cyc, c in h.issued if c.name == "RD"]
    assert not rds, f"reads {rds} issued while the oldest urgent write waited"
    h.wr_cas_block_forced = 0
    released = h.cycle
    await until_issued(h, [write], 60)
    assert write.issued is not None and write.issued - released <= 8, \
        f"write issued {write.issued}, block released in cycle {released}"
    await drain_all(h, 1000)
    h.assert_clean()


@cocotb.test()
async def dr14_no_fast_path_in_write_mode(dut):
    """DR14: write mode streams writes to bank A. A read wins arbitration for a closed bank B.
    The fast path does not open B in write mode, the writes move on to bank B, and the
    channel keeps issuing."""
    h = Harness(dut, seed=214, sched={"wr_high_wm": 8, "wr_low_wm": 1, "min_batch": 4,
                                       "age_cap": 4000, "page_policy": PAGE_OPEN})
    await h.start(watchdog_cycles=4000)
    bank_a, bank_b = 2, 9
    writes = [h.add("wr", bank_a, 1, i) for i in range(20)]
    for _ in range(200):
        await h.step()
        if h.last_cas == "WR":
            break
    assert h.last_cas == "WR", "write mode never started"

    h.fast = type("piece", (), {"bank": bank_b, "row": 3, "col": 0})()
    offered = h.cycle + 1
    await h.step()
    h.fast = None
    await h.run(3)
    acts = [c for cyc, c in h.issued if cyc >= offered and c.name == "ACT" and c.bank == bank_b]
    assert not acts, f"fast-path ACT {acts} in write mode"
    read = h.add("rd", bank_b, 3, 0)
    writes += [h.add("wr", bank_b, 7, i) for i in range(10)]
    start = h.cycle
    await until_issued(h, writes + [read], 800)
    assert all(e.issued is not None for e in writes + [read])
    # about 30 CAS and a few row cycles, far from an age cap
    assert h.cycle - start < 400, f"took {h.cycle - start} cycles"
    h.assert_clean()


@cocotb.test()
async def dr14_kept_row_of_other_queue_ends_mode(dut):
    """DR14: a row kept for a read in bank B, then write mode with writes only to another row of
    bank B. The writes cannot close the kept row, so they do not count as eligible and write
    mode ends at once, the read takes its CAS, and then the writes go."""
    h = Harness(dut, seed=215, sched={"wr_high_wm": 4, "wr_low_wm": 0, "min_batch": 4,
                                       "age_cap": 4000, "page_policy": PAGE_OPEN})
    await h.start(watchdog_cycles=4000)
    bank_b = 6
    h.fast = type("piece", (), {"bank": bank_b, "row": 3, "col": 0})()
    await h.step()
    h.fast = None
    # the read is queued a few cycles after its ACT, and writes reach the watermark at once
    writes = [h.add("wr", bank_b, 7, i) for i in range(6)]
    await h.run(2)
    read = h.add("rd", bank_b, 3, 0)
    start = h.cycle
    await until_issued(h, [read], 200)
    assert read.issued is not None, "the read behind its kept row never issued"
    assert read.issued - start < 60, f"read issued after {read.issued - start} cycles"
    await until_issued(h, writes, 400)
    assert all(w.issued is not None for w in writes)
    pres = [cyc for cyc, c in h.issued if c.name == "PRE" and c.bank == bank_b]
    assert not pres or min(pres) > read.issued, "the kept row was closed before its CAS"
    h.assert_clean()


@cocotb.test()
async def dr15_oldest_miss_counts_as_pending_hit(dut):
    """DR15: the oldest urgent entry misses in an open bank whose PRE is held off. The bank is
    reported as holding a pending hit, so a refresh below the limit does not pick it."""
    h = Harness(dut, seed=216, sched={"age_cap": 4000, "page_policy": PAGE_OPEN})
    await h.start(watchdog_cycles=2000)
    bank = 5
    opener = h.add("rd", bank, 1, 0)
    await until_issued(h, [opener], 80)
    assert h.open[bank]
    await h.run(4)
    assert not (int(dut.hit_pending_o.value) >> bank) & 1
    h.bank_block = 1 << bank
    miss = h.add("rd", bank, 2, 0)
    miss.forced_urgent = True
    seen = 0
    for _ in range(20):
        await h.step()
        seen |= int(dut.hit_pending_o.value)
    assert (seen >> bank) & 1, "the oldest urgent miss is not a pending hit for refresh"
    other = h.add("rd", (bank + 1) % NUM_BANKS, 2, 0)
    other.forced_urgent = True
    h.bank_block = 0
    await until_issued(h, [miss, other], 200)
    await h.run(6)
    assert not (int(dut.hit_pending_o.value) >> bank) & 1
    h.assert_clean()


@cocotb.test()
async def dr16_urgent_backlog_in_batches(dut):
    """DR16: after a long hold every queued entry is urgent. Modes entered for the oldest
    urgent entry serve their own urgent entries up to the minimum batch, so the backlog takes
    about one turnaround pair per two batches, not one turnaround per entry."""
    h = Harness(dut, seed=217, sched={"wr_high_wm": 40, "wr_low_wm": 2, "min_batch": 8,
                                       "age_cap": 4000, "page_policy": PAGE_OPEN})
    await h.start(watchdog_cycles=6000)
    h.hold = 1
    entries = []
    for i in range(48):
        kind = "wr" if i % 2 else "rd"
        entries.append(h.add(kind, i % NUM_BANKS, 1 + (i % 3), i % 64))
        await h.step()
    for entry in entries:
        entry.forced_urgent = True
    await h.run(10)
    h.hold = 0
    before = h.turnarounds
    start = h.cycle
    await until_issued(h, entries, 3000)
    assert all(e.issued is not None for e in entries)
    turns = h.turnarounds - before
    dut._log.info("48 urgent entries in %d cycles with %d turnarounds", h.cycle - start, turns)
    # 24 of each kind in batches of 8 need about 6 turnarounds, alternation would need 47
    assert turns <= 12, f"{turns} turnarounds for 48 urgent entries"
    h.assert_clean()


@cocotb.test()
async def dr17_held_write_ranks_first(dut):
    """DR17: a read is held on a partial write, which is not urgent. The write ranks first in
    write mode, and without urgency it does not end read mode."""
    h = Harness(dut, seed=218, sched={"wr_high_wm": 6, "wr_low_wm": 0, "min_batch": 6,
                                       "age_cap": 4000, "page_policy": PAGE_OPEN})
    await h.start(watchdog_cycles=3000)
    # read mode with a stream of reads, and a held-on write below the watermark
    reads = [h.add("rd", 1, 4, i) for i in range(12)]
    held = h.add("wr", 8, 2, 0)
    held.held_on = True
    await h.run(60)
    assert held.issued is None, "the held-on write ended read mode without urgency"
    # older writes to the same row, then the watermark
    writes = [h.add("wr", 8, 2, i + 1) for i in range(6)]
    await until_issued(h, [held] + writes, 400)
    order = sorted([held] + writes, key=lambda e: e.issued)
    assert order[0] is held, "the held-on write did not go first in write mode"
    await until_issued(h, reads, 400)
    h.assert_clean()


@cocotb.test()
async def oldest_urgent_within_bound(dut):
    """Random mixed traffic with a short age cap, so that oldest urgent entries keep forming:
    each oldest urgent entry issues within the bound of the specification (also checked by
    urgent_bound_a in the RTL)."""
    h = Harness(dut, seed=219, sched={"wr_high_wm": 20, "wr_low_wm": 6, "min_batch": 4,
                                       "age_cap": 120})
    await h.start(watchdog_cycles=12000)
    bound = urgent_bound(h)

    def feed(hh):
        for kind, rate in (("rd", 0.2), ("wr", 0.1)):
            if hh.rng.random() < rate:
                hh.add(kind, hh.rng.randrange(NUM_BANKS), hh.rng.randrange(4),
                       hh.rng.randrange(64))

    h.on_cycle.append(feed)
    worst = 0
    oldest, since = None, 0
    for _ in range(6000):
        await h.step()
        pending = [e for q in (h.rdq, h.wrq) for e in q.entries.values()
                   if e.ready and h.urgent(e)]
        current = min(pending, key=lambda e: (e.born, e.seq)) if pending else None
        if current is not oldest:
            oldest, since = current, h.cycle
        if oldest is not None:
            worst = max(worst, h.cycle - since)
    h.on_cycle = []
    await drain_all(h, 4000)
    h.assert_clean()
    dut._log.info("longest wait of an oldest urgent entry past the age cap %d cycles, bound %d",
                  worst, bound)
    assert worst <= bound, f"an oldest urgent entry waited {worst} cycles, bound {bound}"


async def batch_against_oldest_read(dut, seed, min_batch, rows):
    h = Harness(dut, seed=seed, sched={"wr_high_wm": 40, "wr_low_wm": 0, "min_batch": min_batch,
                                        "age_cap": 4000, "page_policy": PAGE_OPEN})
    await h.start(watchdog_cycles=4000)
    bank = 0
    bound = urgent_bound(h)

    # A read to another bank keeps read mode, so that write mode is entered for the urgent
    # write and not because no read is eligible.
    other = h.add("rd", 4, 2, 0)
    first = h.add("wr", bank, 0, 5)
    first.forced_urgent = True
    for _ in range(100):
        await h.step()
        if h.open[bank] and h.row[bank] == 0:
            break
    assert h.open[bank] and h.row[bank] == 0, "row 0 was not opened for the urgent write"
    assert first.issued is None

    # read of the urgent write's address, held because an aged write takes no pin
    read = h.add("rd", bank, 0, 5, ready=False)
    first.held_on = True
    await h.step()
    writes = []
    for row in rows:
        writes.append(h.add("wr", bank, row, 0))
        await h.step()
    assert first.issued is None, "the first write issued before the others arrived"

    await until_issued(h, [first], 60)
    assert first.issued is not None, "the urgent write never issued"
    await h.step()
    read.ready = True
    read.forced_urgent = True
    for write in writes:
        write.forced_urgent = True

    # each oldest urgent entry from here on must issue within the bound
    entries = [read, other] + writes
    became = {}
    oldest = None
    limit = h.cycle + bound * (len(entries) + 2)
    while h.cycle < limit and any(e.issued is None for e in entries):
        await h.step()
        pending = [e for q in (h.rdq, h.wrq) for e in q.entries.values()
                   if e.ready and h.urgent(e)]
        oldest = min(pending, key=lambda e: (e.born, e.seq)) if pending else None
        if oldest is not None:
            became.setdefault(oldest, h.cycle)
            if h.cycle - became[oldest] > bound:
                break
    last = max((cycle for cycle, _ in h.issued), default=0)
    assert oldest is None or h.cycle - became[oldest] <= bound, (
        f"the oldest urgent {oldest.kind} to bank {oldest.bank} row {oldest.row}, oldest since "
        f"cycle {became[oldest]}, had not issued by cycle {h.cycle} (bound {bound}), last "
        f"command in cycle {last}, bank {bank} open {h.open[bank]} on row {h.row[bank]}")
    assert read in became, "the read never became the oldest urgent entry"
    for entry, start in became.items():
        assert entry.issued is not None and entry.issued - start <= bound
        dut._log.info("oldest urgent %s to row %d from cycle %d issued in cycle %d",
                      entry.kind, entry.row, start, entry.issued)
    assert all(e.issued is not None for e in entries)
    h.assert_clean()


@cocotb.test()
async def dr16_batch_against_oldest_read(dut):
    """DR16: an urgent write W1 starts write mode and opens row 0 of bank 0, a read of its
    address is held on it, and a write W2 to row 1 of the bank arrives. W1 issues, the first
    of a batch of 2, and the read and W2 turn urgent. The read is then the oldest urgent entry
    and hits row 0, which W2 cannot close, so the batch must end and the read issue within
    the bound."""
    await batch_against_oldest_read(dut, seed=220, min_batch=2, rows=[1])


@cocotb.test()
async def dr16_batch_against_oldest_read_deep(dut):
    """DR16: the same with a minimum batch of 8 and urgent writes to rows 1, 2 and 3."""
    await batch_against_oldest_read(dut, seed=221, min_batch=8, rows=[1, 2, 3])


@cocotb.test()
async def urgent_refpb_on_row_opened_under_it(dut):
    """An urgent REFPB and its bank hold arrive as an ACT opens that bank for a write, the state
    that the refresh engine leaves when it chooses the bank in the cycle in which the ACT is
    placed. Refresh at the postpone limit closes the bank, so the row is closed for it, the
    REFPB is granted, and the write issues once the hold ends."""
    h = Harness(dut, seed=217, sched={"age_cap": 4000, "page_policy": PAGE_OPEN})
    await h.start(watchdog_cycles=3000)
    bank = 3
    refreshed = []

    def refresh_granted(hh, source):
        if source == "maint" and hh.maint is not None:
            refreshed.append(hh.cycle)
            hh.maint = None

    h.on_grant.append(refresh_granted)
    write = h.add("wr", bank, 9, 0)
    write.forced_urgent = True
    for _ in range(200):
        await h.step()
        if h.open[bank]:
            break
    assert h.open[bank], "the write's row was never opened"
    h.bank_block = 1 << bank
    h.maint = phy_cmd("REFPB", bank)
    h.maint_urgent = 1
    start = h.cycle
    for _ in range(200):
        await h.step()
        if refreshed:
            break
    assert refreshed, "the urgent REFPB waited on the open bank for 200 cycles"
    assert write.issued is None, "the write issued under the refresh hold"
    h.bank_block = 0
    h.maint_urgent = 0
    await until_issued(h, [write], 200)
    assert write.issued is not None, "the write never issued after the refresh"
    # tRAS from the ACT, the PRE, tRP and the grant
    assert refreshed[0] - start <= h.tset["t_ras"] + h.tset["t_rp"] + 8, \
        f"REFPB granted {refreshed[0] - start} cycles after the request"
    h.assert_clean()


@cocotb.test()
async def dr20_oldest_read_behind_row_kept_for_write(dut):
    """DR20: a read R0 is held behind write Wh. The change to write mode opens bank B for write
    W1. Wh issues, R0 becomes the oldest urgent entry and read mode returns, but R0's bank
    holds the row kept for W1. R0 still counts as eligible, so read mode is kept, its PRE
    closes the kept row, and it issues within the bound."""
    h = Harness(dut, seed=223, sched={"wr_high_wm": 2, "wr_low_wm": 0, "min_batch": 1,
                                       "age_cap": 4000, "page_policy": PAGE_OPEN})
    await h.start(watchdog_cycles=3000)
    bank_a, bank_b = 2, 11
    bound = urgent_bound(h)

    # row 5 of bank A open, so that Wh is a row hit in write mode
    opener = h.add("rd", bank_a, 5, 0)
    await until_issued(h, [opener], 80)
    assert opener.issued is not None
    await h.run(4)

    r0 = h.add("rd", bank_b, 1, 0, ready=False)
    wh = h.add("wr", bank_a, 5, 1)
    wh.held_on = True
    w1 = h.add("wr", bank_b, 2, 0)
    await until_issued(h, [wh], 200)
    assert wh.issued is not None, "the write that R0 waits on never issued"
    r0.ready = True
    r0.forced_urgent = True
    oldest_since = h.cycle

    # read mode returns while W1's row is still kept
    returned = None
    for _ in range(60):
        await h.step()
        if h.last_cas == "RD" or r0.issued is not None:
            break
        if returned is None and h.kept[bank_b] and h.open[bank_b] and h.row[bank_b] == 2 and \
                int(dut.u_sched.write_mode.value) == 0:
            returned = h.cycle
    assert returned is not None, "read mode did not return with the row kept for W1 in bank B"
    await until_issued(h, [r0], bound + 20)
    assert r0.issued is not None, "R0 never issued"
    assert r0.issued - oldest_since <= bound, \
        f"R0 issued {r0.issued - oldest_since} cycles after it became oldest, bound {bound}"
    wrs = [cyc for cyc, c in h.issued if returned <= cyc < r0.issued and c.name == "WR"]
    assert not wrs, f"read mode was ended for writes in cycles {wrs} before R0 issued"
    await until_issued(h, [w1], 200)
    assert w1.issued is not None, "W1 never issued"
    h.assert_clean()


@cocotb.test()
async def dr23_refilling_write_queue_keeps_the_change(dut):
    """DR23: write mode reaches its low watermark and rows are opened for queued reads, then
    the write queue refills and stays well above the low watermark. The change of mode is
    kept: write mode ends, every read whose row was opened takes its CAS within the bound,
    and no bank drains its writes one per row cycle."""
    h = Harness(dut, seed=224, sched={"wr_high_wm": 16, "wr_low_wm": 6, "min_batch": 4,
                                       "age_cap": 4000, "page_policy": PAGE_OPEN})
    await h.start(watchdog_cycles=6000)
    bound = urgent_bound(h)
    write_banks = list(range(0, 10))
    read_banks = [12, 13, 14, 15]

    for i in range(18):
        h.add("wr", write_banks[i % len(write_banks)], 1 + i // len(write_banks), i)
    for _ in range(200):
        await h.step()
        if h.last_cas == "WR":
            break
    assert h.last_cas == "WR", "write mode never started"
    reads = [h.add("rd", bank, 3, 0) for bank in read_banks]

    # refill the write queue once a row has been opened for a read
    opened = {}
    refill = {"on": False, "rows": 10}

    def watch_and_refill(hh):
        for cyc, c in hh.issued[-2:]:
            if c.name == "ACT" and c.bank in read_banks and c.bank not in opened:
                opened[c.bank] = cyc
                refill["on"] = True
        if refill["on"]:
            while hh.wrq.count() < hh.sched["wr_low_wm"] + 10:
                bank = hh.rng.choice(write_banks)
                refill["rows"] += 1
                if hh.add("wr", bank, refill["rows"] % 200, 0) is None:
                    break

    h.on_cycle.append(watch_and_refill)
    await until_issued(h, reads, 1500)
    h.on_cycle = []
    assert opened, "no row was opened for a read in write mode"
    assert all(r.issued is not None for r in reads), "a read behind its opened row never issued"
    for read in reads:
        if read.bank in opened:
            waited = read.issued - opened[read.bank]
            assert waited <= bound, \
                f"read to bank {read.bank} issued {waited} cycles after its ACT, bound {bound}"
    await drain_all(h, 3000)
    h.assert_clean()


@cocotb.test()
async def dr27_urgent_check_wr_behind_urgent_hits(dut):
    """DR27: the oldest urgent write W has issued its data WR, a young ready write W' of its
    ECC group is not urgent, and twenty urgent row hits wait in other banks. The queue offers
    W's check WR as ready because W is urgent, so the check WR issues within the bound, to
    column 56 + (c >> 3) with the check bit of its ECC slot, and carries W alone."""
    h = Harness(dut, seed=227, sched={"age_cap": 4000, "page_policy": PAGE_OPEN})
    await h.start(watchdog_cycles=4000)
    write = h.add("wr", 3, 10, 8)
    write.ecc = True
    write.check = True
    write.forced_urgent = True
    young = h.add("wr", 3, 10, 9)
    young.ecc = True
    hits = []
    for k in range(20):
        hit = h.add("wr", 4 + k % 4, 7, k)
        hit.forced_urgent = True
        hits.append(hit)
    start = h.cycle
    await until_issued(h, [write], urgent_bound(h) + 40)
    assert write.issued is not None, "the urgent write's check WR did not issue"
    assert write.issued - start <= urgent_bound(h), \
        f"check WR after {write.issued - start} cycles, bound {urgent_bound(h)}"
    checks = [c for cyc, c in h.issued if c.name == "WR" and c.col >= 56]
    assert [(c.bank, c.col) for c in checks][:1] == [(3, 57)], f"check WRs {checks}"
    assert young.issued is None or young.issued > write.issued, \
        "W' was freed by a check WR before W's"
    await drain_all(h, 3000)
    h.assert_clean()


@cocotb.test()
async def kept_write_rows_ahead_of_older_hits(dut):
    """Eighteen writes that hit open rows and six writes to closed banks fill the write queue
    past its high watermark while read mode still waits for the CAS of its own rows, so read
    mode opens rows for some of the six. Later writes refill the queue to the watermark after
    every short write mode. The write mode that follows issues the writes of every row kept for
    it ahead of the older hits and does not end before them, so each issues within the bound
    of its ACT, and the reads of bank 6 that wait behind its kept row follow."""
    h = Harness(dut, seed=231, sched={"wr_high_wm": 21, "wr_low_wm": 20, "min_batch": 1,
                                       "age_cap": 4000, "page_policy": PAGE_OPEN,
                                       "fast_act_en": 0})
    await h.start(watchdog_cycles=5000)
    bound = urgent_bound(h)
    hot_banks = (5, 11, 13)
    kept_banks = (6, 7, 4, 10, 12, 14)
    read_banks = (0, 1, 2, 3, 8, 9)

    # rows of the older writes open, then eighteen writes that hit them and one to each of six
    # closed banks
    openers = [h.add("rd", bank, 1, 0) for bank in hot_banks]
    await until_issued(h, openers, 100)
    assert all(r.issued is not None for r in openers)
    older = [h.add("wr", hot_banks[i % 3], 1, 1 + i) for i in range(18)]
    kept = {bank: h.add("wr", bank, 0, 0) for bank in kept_banks}

    # reads keep opening rows, and from a read ACT after cycle 150 writes refill the queue slowly
    state = {"column": 20, "wait": 0, "armed": False}

    def traffic(hh):
        while hh.rdq.count() < 10:
            hh.add("rd", hh.rng.choice(read_banks), hh.rng.randrange(2, 200), hh.rng.randrange(64))
        if not state["armed"]:
            state["armed"] = hh.cycle > 150 and any(
                cyc == hh.cycle - 1 and c.name == "ACT" and c.bank in read_banks
                for cyc, c in hh.issued[-2:])
            if not state["armed"]:
                return
        state["wait"] -= 1
        if state["wait"] <= 0 and hh.wrq.count() < hh.sched["wr_high_wm"]:
            state["column"] = 20 + (state["column"] + 1) % 40
            hh.add("wr", hh.rng.choice(hot_banks), 1, state["column"])
            state["wait"] = 16

    h.on_cycle.append(traffic)
    opened = {}
    behind = []
    for _ in range(1500):
        await h.step()
        for cyc, c in h.issued[-2:]:
            if cyc == h.cycle and c.name == "ACT" and c.bank in kept_banks and \
                    c.bank not in opened:
                opened[c.bank] = (cyc, int(dut.u_sched.write_mode.value))
                if c.bank == 6:
                    behind = [h.add("rd", 6, 2, i) for i in range(2)]
        if all(w.issued is not None for w in kept.values()):
            break
    h.on_cycle = []
    # the rows that read mode opened for the write queue, which the bound covers
    crossed = {bank: when for bank, (when, in_write_mode) in opened.items() if not in_write_mode}
    assert 6 in crossed and len(crossed) >= 4, f"rows opened for writes in read mode: {opened}"
    for bank, when in crossed.items():
        write = kept[bank]
        assert write.issued is not None, f"the write of the row opened in cycle {when} never issued"
        assert write.issued - when <= bound, \
            f"the write of bank {bank} issued {write.issued - when} cycles after its ACT, bound {bound}"
    first_wr = min(cyc for cyc, c in h.issued if c.name == "WR" and cyc > min(crossed.values()))
    last_kept = max(kept[bank].issued for bank in crossed)
    rds = [cyc for cyc, c in h.issued if first_wr < cyc < last_kept and c.name == "RD"]
    assert not rds, f"write mode ended in cycle {rds[0]} before the WRs of its kept rows"
    await drain_all(h, 3000)
    assert all(e.issued is not None for e in behind + older)
    h.assert_clean()
