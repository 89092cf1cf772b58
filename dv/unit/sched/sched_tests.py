"""Scheduler and timing engine tests on the queue stand-in."""

import json
from pathlib import Path

import cocotb

from sched_env import (LOW_SET, NUM_BANKS, PAGE_CLOSED, PAGE_OPEN, PWR_ACTIVE, PWR_PD, PWR_SR,
                       TOP_SET, Harness, burst_cycles, phy_cmd)

TIMING_SETS = Path(__file__).resolve().parents[2] / "tests" / "cases" / "timing_sets.json"


class Refresh:
    """Per-bank refresh rounds: PRE when the bank is open, then REFPB; urgent past a debt."""

    def __init__(self, harness, interval, urgent_after):
        self.interval = interval
        self.urgent_after = urgent_after
        self.next_due = interval
        self.bank = 0
        self.due_since = None
        self.quiet = 0
        self.done = []
        harness.on_cycle.append(self.cycle)
        harness.on_grant.append(self.grant)

    def cycle(self, h):
        if self.quiet:
            self.quiet -= 1
            h.maint = None
            return
        if self.due_since is None and h.cycle >= self.next_due:
            self.due_since = h.cycle
        if self.due_since is None:
            h.maint = None
            return
        urgent = h.cycle - self.due_since >= self.urgent_after
        h.maint_urgent = int(urgent)
        h.bank_block = (1 << self.bank) if urgent else 0
        h.maint = phy_cmd("PRE" if h.open[self.bank] else "REFPB", self.bank)

    def grant(self, h, source):
        if source != "maint" or h.maint is None:
            return
        if h.maint == phy_cmd("REFPB", self.bank):
            self.done.append((h.cycle, self.bank))
            self.bank = (self.bank + 1) % NUM_BANKS
            self.due_since = None
            self.next_due += self.interval
            h.bank_block = 0
            h.maint_urgent = 0
        self.quiet = 2
        h.maint = None


def random_bank_row(h, banks=NUM_BANKS, rows=4):
    return h.rng.randrange(banks), h.rng.randrange(rows)


def add_random(h, rd_rate, wr_rate, rows=4):
    if h.rng.random() < rd_rate:
        bank, row = random_bank_row(h, rows=rows)
        entry = h.add("rd", bank, row, h.rng.randrange(64), ready=h.rng.random() > 0.1)
        if entry is not None and not entry.ready:
            entry.tag = h.cycle + h.rng.randrange(5, 60)
    if h.rng.random() < wr_rate:
        bank, row = random_bank_row(h, rows=rows)
        entry = h.add("wr", bank, row, h.rng.randrange(64), ready=h.rng.random() > 0.1)
        if entry is not None and not entry.ready:
            entry.tag = h.cycle + h.rng.randrange(5, 60)


def release_held(h):
    for queue in (h.rdq, h.wrq):
        for entry in queue.entries.values():
            if not entry.ready and entry.tag is not None and h.cycle >= entry.tag:
                entry.ready = True


async def drain(h, limit):
    h.drain = 1
    for _ in range(limit):
        if not h.rdq.entries and not h.wrq.entries:
            break
        await h.step()
    h.drain = 0
    # let the last pick reach the slots
    await h.run(2)
    assert not h.rdq.entries and not h.wrq.entries, \
        f"drain left {h.rdq.count()} reads and {h.wrq.count()} writes"


def max_wait_after_cap(h):
    cap = h.sched["age_cap"]
    waits = [issued - entry.born - cap for issued, entry in h.cas_log]
    return max(waits, default=0)


@cocotb.test()
async def random_mixed_traffic(dut):
    """Mixed traffic with held entries, blocked writes and refresh, every command checked."""
    h = Harness(dut, seed=11)
    h.wr_cas_block_rate = 0.05
    await h.start(watchdog_cycles=16000)
    refresh = Refresh(h, interval=TOP_SET["t_refi"] // NUM_BANKS, urgent_after=200)
    h.on_cycle.append(release_held)
    h.on_cycle.append(lambda hh: add_random(hh, 0.35, 0.18))
    await h.run(8000)
    h.on_cycle = [hook for hook in h.on_cycle if hook in (refresh.cycle, release_held)]
    await drain(h, 4000)
    h.assert_clean()

    # every piece on the slots once, refresh kept up, age bound held
    counts = h.checker.count
    assert counts.get("RD", 0) == h.added["rd"] and counts.get("WR", 0) == h.added["wr"], \
        f"{counts} against {h.added} added"
    assert h.added["rd"] > 1000 and h.added["wr"] > 500, h.added
    assert len(refresh.done) >= 8000 // (TOP_SET["t_refi"] // NUM_BANKS) - 2, len(refresh.done)
    bound = (h.rdq.depth + h.wrq.depth) * TOP_SET["t_rrd"] + TOP_SET["t_rfcpb"] + \
        TOP_SET["t_rc"] + 64
    wait = max_wait_after_cap(h)
    assert wait <= bound, f"an entry waited {wait} cycles past the age cap (bound {bound})"
    assert h.turnarounds > 20, h.turnarounds
    dut._log.info("commands %s, turnarounds %d, short batches %d, max wait past cap %d, "
                  "most ACTs to a bank without a CAS %d", counts, h.turnarounds,
                  h.short_batches, wait, h.most_acts_without_cas)


@cocotb.test()
async def activate_rate_random_misses(dut):
    """Uniform random misses over 16 banks: the ACT rate approaches one every tRRD."""
    h = Harness(dut, seed=21, sched={"page_policy": PAGE_CLOSED})
    await h.start(watchdog_cycles=12000)

    def keep_full(hh):
        while hh.rdq.free_slots(hh.cycle):
            bank = hh.rng.randrange(NUM_BANKS)
            hh.add("rd", bank, hh.rng.randrange(1 << 16))

    h.on_cycle.append(keep_full)
    await h.run(1000)
    acts_before = h.checker.count.get("ACT", 0)
    window = 4000
    await h.run(window)
    acts = h.checker.count.get("ACT", 0) - acts_before
    rate = acts / window
    h.assert_clean()

    # the 65% random-traffic target needs at least 97.5% of the tRRD rate
    need = 0.975 / TOP_SET["t_rrd"]
    dut._log.info("ACT rate %.4f per cycle (tRRD limit %.4f)", rate, 1 / TOP_SET["t_rrd"])
    assert rate >= need, f"ACT rate {rate:.4f} below {need:.4f}"
    gaps = [b - a for a, b in zip(h.checker.acts, h.checker.acts[1:])]
    assert min(gaps) >= TOP_SET["t_rrd"], "DR5: activates closer than tRRD"


@cocotb.test()
async def row_hit_stream(dut):
    """Row hits across bank groups keep a CAS every burst at both ratios."""
    h = Harness(dut, seed=31, sched={"page_policy": PAGE_OPEN})
    await h.start(watchdog_cycles=12000)
    banks = [0, 4, 8, 12]
    state = {"next": 0}

    def feed(hh):
        while hh.rdq.count() < 48:
            bank = banks[state["next"] % len(banks)]
            state["next"] += 1
            hh.add("rd", bank, 5, state["next"] % 64)

    for tset, name in ((TOP_SET, "ratio 16"), (LOW_SET, "ratio 8")):
        h.on_cycle.append(feed)
        await h.run(200)
        before = h.checker.count.get("RD", 0)
        window = 2000
        await h.run(window)
        reads = h.checker.count.get("RD", 0) - before
        burst = burst_cycles(tset["ratio"])
        dut._log.info("%s: %d reads in %d cycles, burst %d", name, reads, window, burst)
        assert reads >= window // burst - 2, f"{name}: {reads} reads, want {window // burst}"
        h.on_cycle.remove(feed)
        await drain(h, 1000)

        # switch to the ratio 8 point once the queues are empty
        h.hold = 1
        await h.run(40)
        h.seq_cmd = phy_cmd("PREA")

        def clear_seq(hh, source):
            if source == "seq":
                hh.seq_cmd = None

        h.on_grant.append(clear_seq)
        await h.run(40)
        h.on_grant.remove(clear_seq)
        dut.tset_point_i.value = 1
        dut.tset_load_i.value = 1
        await h.step()
        dut.tset_load_i.value = 0
        h.checker.load(LOW_SET)
        await h.run(4)
        assert int(dut.ratio_o.value) == LOW_SET["ratio"], "timing set not loaded"
        h.hold = 0
    h.assert_clean()


@cocotb.test()
async def urgent_refresh_meets_hits(dut):
    """DR5: an urgent refresh of the streaming bank never shares a cycle with its RD."""
    h = Harness(dut, seed=41, sched={"page_policy": PAGE_OPEN})
    await h.start(watchdog_cycles=8000)
    refresh = Refresh(h, interval=300, urgent_after=0)
    refresh.bank = 3

    def feed(hh):
        while hh.rdq.count() < 32:
            hh.add("rd", 3, 9, hh.rng.randrange(64))

    h.on_cycle.append(feed)
    await h.run(3000)
    h.assert_clean()
    assert any(bank == 3 for _, bank in refresh.done), "streaming bank never refreshed"
    assert len(refresh.done) >= 8, len(refresh.done)
    for cycle, bank in refresh.done:
        due = 300 * (1 + refresh.done.index((cycle, bank)))
        assert cycle - due <= 2 * TOP_SET["t_rtp"] + TOP_SET["t_rp"] + 16, \
            f"urgent refresh of bank {bank} took {cycle - due} cycles"


@cocotb.test()
async def two_activates_dr5(dut):
    """DR5: two misses to closed banks get ACTs at least tRRD apart."""
    h = Harness(dut, seed=51)
    await h.start(watchdog_cycles=6000)
    for round_index in range(20):
        h.add("rd", 3, 1 + round_index)
        h.add("rd", 7, 1 + round_index)
        await h.run(80)
        await drain(h, 200)
        h.seq_cmd = phy_cmd("PREA")
        while h.seq_cmd is not None:
            await h.step()
            if h.seq_grants and h.seq_grants[-1][0] == h.cycle:
                h.seq_cmd = None
        await h.run(20)
    h.assert_clean()
    gaps = [b - a for a, b in zip(h.checker.acts, h.checker.acts[1:])]
    assert len(h.checker.acts) == 40, len(h.checker.acts)
    assert min(gaps) == TOP_SET["t_rrd"], f"ACT gaps {sorted(set(gaps))[:4]}"


@cocotb.test()
async def dr3_dependency_chain(dut):
    """DR3: R0 waits on tRCD, W has WAR on R0, R1 is held on W; all three complete in order."""
    h = Harness(dut, seed=61, sched={"wr_high_wm": 16, "min_batch": 16})
    await h.start(watchdog_cycles=4000)

    # background writes above the high watermark, all eligible
    for i in range(20):
        h.add("wr", 8 + (i % 8), 2 + i // 8, i)
    r0 = h.add("rd", 2, 7, 1)
    w = h.add("wr", 2, 7, 1, ready=False)
    r1 = h.add("rd", 2, 7, 1, ready=False)
    w.forced_urgent = True
    r0.forced_urgent = True

    def dependencies(hh):
        if r0.issued is not None and not w.ready:
            w.ready = True
        if w.issued is not None and not r1.ready:
            r1.ready = True

    h.on_cycle.append(dependencies)
    for _ in range(600):
        await h.step()
        if r1.issued is not None and h.cycle >= r1.issued:
            break
    h.assert_clean()
    assert r0.issued is not None and w.issued is not None and r1.issued is not None, \
        f"DR3 chain stuck: R0 {r0.issued}, W {w.issued}, R1 {r1.issued}"
    assert r0.issued < w.issued < r1.issued
    await drain(h, 1000)
    h.assert_clean()


@cocotb.test()
@cocotb.parametrize(variant=["read older", "write older"])
async def urgent_read_ends_write_mode(dut, variant):
    """Second review case 2: an urgent read older than every urgent write ends write mode."""
    h = Harness(dut, seed=71, sched={"wr_high_wm": 16, "wr_low_wm": 2, "min_batch": 30})
    await h.start(watchdog_cycles=4000)
    old_write = h.add("wr", 5, 3, 0) if variant == "write older" else None
    read = h.add("rd", 1, 4, 0, ready=False)
    for i in range(40):
        h.add("wr", 8 + (i % 8), 1, i)
    if old_write is not None:
        old_write.forced_urgent = True

    # wait for the batch to start
    for _ in range(200):
        await h.step()
        if h.checker.count.get("WR", 0) >= 3:
            break
    assert old_write is None or old_write.issued is None or variant == "write older"
    if old_write is not None:
        # keep an urgent write older than the read in the queue
        old_write.ready = False
        await h.run(1)
    read.ready = True
    read.forced_urgent = True
    became = h.cycle
    writes_at = h.checker.count.get("WR", 0)
    if old_write is not None:
        old_write.ready = True
    for _ in range(400):
        await h.step()
        if read.issued is not None and h.cycle >= read.issued:
            break
    h.assert_clean()
    assert read.issued is not None, f"{variant}: urgent read never issued"
    if variant == "read older":
        # row miss on a closed bank: mode switch, ACT, tRCD and the write-to-read turnaround
        limit = TOP_SET["t_rcd"] + TOP_SET["wl"] + 2 + TOP_SET["t_wtr_s"] + 12
        assert read.issued - became <= limit, \
            f"urgent read took {read.issued - became} cycles (limit {limit})"
        assert h.checker.count.get("WR", 0) < 30, "the batch ran to its minimum"
        assert h.short_batches >= 1, \
            f"write mode did not end early: {[(c, x) for c, x in h.issued if x.name in ('RD', 'WR')][:12]}"
    else:
        assert old_write.issued is not None and old_write.issued < read.issued, \
            "urgent read passed an older urgent write"
    dut._log.info("%s: read issued %d cycles after it became urgent, %d writes before",
                  variant, read.issued - became, h.checker.count.get("WR", 0) - writes_at)
    await drain(h, 2000)
    h.assert_clean()


@cocotb.test()
async def age_cap_bound(dut):
    """A miss behind an endless row-hit stream is served within the age cap plus a bound."""
    h = Harness(dut, seed=81, sched={"page_policy": PAGE_OPEN, "age_cap": 200})
    await h.start(watchdog_cycles=3000)

    def feed(hh):
        while hh.rdq.count() < 24:
            hh.add("rd", 0, 1, hh.rng.randrange(64))

    h.on_cycle.append(feed)
    await h.run(50)
    miss = h.add("rd", 0, 2, 0)
    for _ in range(1000):
        await h.step()
        if miss.issued is not None and h.cycle >= miss.issued:
            break
    h.assert_clean()
    bound = TOP_SET["t_rtp"] + TOP_SET["t_rp"] + TOP_SET["t_rcd"] + 2 * TOP_SET["t_ccd_l"] + 16
    assert miss.issued is not None, "miss starved"
    wait = miss.issued - miss.born - h.sched["age_cap"]
    dut._log.info("miss waited %d cycles past the cap", wait)
    assert wait <= bound, f"miss waited {wait} cycles past the cap (bound {bound})"


@cocotb.test()
async def fast_activate(dut):
    """DR11: the arbiter's winner gets its ACT in the next cycle, ahead of a pending refresh."""
    h = Harness(dut, seed=91)
    await h.start(watchdog_cycles=3000)
    latencies = []

    def clear_maint(hh, source):
        if source == "maint":
            hh.maint = None

    h.on_grant.append(clear_maint)
    for trial in range(12):
        bank = (trial * 5) % NUM_BANKS
        if trial % 2:
            # a non-urgent refresh waits for another bank
            other = (bank + 8) % NUM_BANKS
            h.maint = phy_cmd("REFPB", other)
            h.maint_urgent = 0
        h.fast = type("piece", (), {"bank": bank, "row": 40 + trial, "col": 3})()
        start = h.cycle + 1
        await h.step()
        h.fast = None
        await h.step()
        act = [c for cyc, c in h.issued if cyc == start + 1 and c.name == "ACT"]
        assert act and act[0].bank == bank, f"trial {trial}: no fast ACT at {start + 1}"
        await h.step()
        entry = h.add("rd", bank, 40 + trial, 3)
        for _ in range(40):
            await h.step()
            if entry.issued is not None and h.cycle >= entry.issued:
                break
        assert entry.issued is not None, "fast read never issued"
        latencies.append(entry.issued - (start + 1))
        h.maint = None
        await h.run(60)
        h.seq_cmd = phy_cmd("PREA")
        while h.seq_cmd is not None:
            await h.step()
            if h.seq_grants and h.seq_grants[-1][0] == h.cycle:
                h.seq_cmd = None
        await h.run(20)
    h.assert_clean()
    assert all(lat == TOP_SET["t_rcd"] for lat in latencies), f"ACT to RD {latencies}"


@cocotb.test()
async def power_update_and_hold(dut):
    """Sequencer commands, power-down, update hold and traffic hold are all respected."""
    h = Harness(dut, seed=101)
    await h.start(watchdog_cycles=6000)
    h.on_cycle.append(release_held)
    h.on_cycle.append(lambda hh: add_random(hh, 0.3, 0.15))
    await h.run(500)

    async def seq_issue(name, **fields):
        h.seq_cmd = phy_cmd(name, **fields)
        for _ in range(400):
            await h.step()
            if h.seq_grants and h.seq_grants[-1][0] == h.cycle:
                h.seq_cmd = None
                return
        raise AssertionError(f"sequencer {name} never granted")

    # traffic hold, then the sequencer's own commands
    h.on_cycle.pop()
    h.hold = 1
    h.seq_busy = 1
    await seq_issue("PREA")
    await seq_issue("MRW", mr_addr=13, mr_data=0x40)
    await seq_issue("MRW", mr_addr=2, mr_data=0x11)
    await seq_issue("MRR", mr_addr=4)
    await seq_issue("REFAB")
    await seq_issue("PDE")
    h.power = PWR_PD
    pd_start = h.cycle
    await h.run(30)
    assert int(dut.act_rdy_o.value) == 0, "ACT ready in power-down"
    await seq_issue("PDX")
    h.power = PWR_ACTIVE
    await seq_issue("SRE")
    h.power = 2
    await h.run(20)
    await seq_issue("SRX")
    h.power = PWR_ACTIVE
    h.seq_busy = 0
    h.hold = 0
    assert pd_start > 0

    # update hold in mid traffic
    h.on_cycle.append(lambda hh: add_random(hh, 0.3, 0.15))
    await h.run(300)
    h.upd_hold = 1
    await h.run(100)
    h.upd_hold = 0
    await h.run(300)
    h.on_cycle.pop()
    await drain(h, 3000)
    h.assert_clean()
    for name in ("PREA", "MRW", "MRR", "REFAB", "PDE", "PDX", "SRE", "SRX"):
        assert h.checker.count.get(name, 0) >= 1, f"{name} never issued"


@cocotb.test()
async def activate_from_current_queue(dut):
    """Second review case 5: a bank's ACT goes to the current mode's entry, not an older one."""
    h = Harness(dut, seed=111)
    await h.start(watchdog_cycles=3000)

    # an eligible read on a refresh-blocked bank keeps read mode
    h.bank_block = 1 << 15
    h.add("rd", 15, 9, 0)
    await h.run(5)
    for trial in range(6):
        bank = 2 + trial
        write = h.add("wr", bank, 5, 0)
        await h.run(3)
        read = h.add("rd", bank, 1, 0)
        first_act = None
        for _ in range(100):
            await h.step()
            acts = [c for cyc, c in h.issued if cyc == h.cycle and c.name == "ACT" and
                    c.bank == bank]
            if acts and first_act is None:
                first_act = acts[0]
            if read.issued is not None and h.cycle >= read.issued:
                break
        assert first_act is not None and first_act.row == 1, \
            f"trial {trial}: first ACT to bank {bank} was {first_act}, want the read's row"
        assert write.issued is None, "write issued in read mode"
    h.bank_block = 0
    await drain(h, 1500)
    h.assert_clean()


async def seq_issue(h, name, **fields):
    """Request one sequencer command and return the cycle it is on the slots."""
    h.seq_cmd = phy_cmd(name, **fields)
    for _ in range(600):
        await h.step()
        if h.seq_grants and h.seq_grants[-1][0] == h.cycle:
            h.seq_cmd = None
            return h.cycle + 1
    raise AssertionError(f"sequencer {name} never granted")


@cocotb.test()
async def spacing_from_refresh_precharge_and_mode_registers(dut):
    """REFAB, PREA, MRW and MRR hold off the next sequencer command by their own spacing."""
    h = Harness(dut, seed=121)
    await h.start(watchdog_cycles=6000)
    t = TOP_SET
    h.hold = 1
    h.seq_busy = 1
    pairs = [
        ("REFAB", "PREA", t["t_rfcab"]),
        ("REFAB", "MRW", t["t_rfcab"]),
        ("REFAB", "MRR", t["t_rfcab"]),
        ("REFAB", "PRE", t["t_rfcab"]),
        ("PREA", "REFAB", t["t_rpab"]),
        ("PRE", "REFAB", t["t_rp"]),
        ("PREA", "SRE", t["t_rpab"]),
        ("PRE", "SRE", t["t_rp"]),
        ("MRW", "MRR", t["t_mrd"]),
        ("MRW", "MPC", t["t_mrd"]),
        ("MRR", "PREA", t["t_mrr"]),
        ("MRR", "MRW", t["t_mrr"]),
    ]
    for first, second, spacing in pairs:
        await h.run(300)
        start = await seq_issue(h, first, bank=5)
        end = await seq_issue(h, second, bank=5)
        gap = end - start
        dut._log.info("%s to %s: %d cycles, rule %d", first, second, gap, spacing)
        assert spacing <= gap <= spacing + 2, \
            f"{second} {gap} cycles after {first}, rule {spacing}"
        if second == "SRE":
            h.power = PWR_SR
            await h.run(t["t_sr"] + 4)
            await seq_issue(h, "SRX")
            h.power = PWR_ACTIVE
    h.assert_clean()


class Maintenance:
    """Periodic MRR and MPC, and an all-bank refresh behind a precharge of every bank."""

    def __init__(self, harness, mrr_every, refab_every):
        self.mrr_every = mrr_every
        self.refab_every = refab_every
        self.due = {"MRR": mrr_every, "MPC": mrr_every + mrr_every // 2, "REFAB": refab_every}
        self.step = None
        self.requested = None
        self.done = {"MRR": 0, "MPC": 0, "PREA": 0, "REFAB": 0}
        harness.on_cycle.append(self.cycle)
        harness.on_grant.append(self.grant)

    def cycle(self, h):
        if self.step is None and h.cycle >= self.due["REFAB"]:
            self.due["REFAB"] += self.refab_every
            self.step = "PREA"
            h.bank_block = (1 << NUM_BANKS) - 1
        if h.maint is not None:
            return
        if self.step == "PREA" and not any(h.open):
            self.step = "REFAB"
        self.requested = None
        if self.step is not None:
            self.requested = self.step
            h.maint_urgent = 1
        elif h.cycle >= self.due["MRR"]:
            self.requested = "MRR"
            self.due["MRR"] += self.mrr_every
        elif h.cycle >= self.due["MPC"]:
            self.requested = "MPC"
            self.due["MPC"] += self.mrr_every
        if self.requested is not None:
            h.maint = phy_cmd(self.requested, mr_addr=4, mr_data=0x4F)

    def grant(self, h, source):
        if source != "maint" or h.maint is None:
            return
        self.done[self.requested] += 1
        if self.requested == "REFAB":
            self.step = None
            h.bank_block = 0
            h.maint_urgent = 0
        h.maint = None


@cocotb.test()
async def mode_register_reads_in_traffic(dut):
    """MRR counts as a RD, and MRR and REFAB space every command that follows, in traffic."""
    h = Harness(dut, seed=131)
    await h.start(watchdog_cycles=9000)
    maintenance = Maintenance(h, mrr_every=37, refab_every=900)
    h.on_cycle.append(release_held)
    h.on_cycle.append(lambda hh: add_random(hh, 0.3, 0.2))
    await h.run(6000)
    h.on_cycle = [hook for hook in h.on_cycle if hook in (maintenance.cycle, release_held)]
    await drain(h, 2000)
    h.assert_clean()
    dut._log.info("maintenance %s, commands %s, most ACTs to a bank without a CAS %d",
                  maintenance.done, h.checker.count, h.most_acts_without_cas)
    assert maintenance.done["MRR"] >= 6000 // 37 - 4 and maintenance.done["REFAB"] >= 6, \
        maintenance.done
    assert h.checker.count.get("RD", 0) == h.added["rd"], "reads lost"
    assert h.checker.count.get("WR", 0) == h.added["wr"], "writes lost"


@cocotb.test()
@cocotb.parametrize(order=["write mode", "read mode"])
async def urgent_miss_beside_other_queue(dut, order):
    """An urgent miss and a non-urgent miss of the other queue meet in one bank while the mode
    is held by an older urgent entry that cannot issue: the younger urgent miss closes no row,
    and no ACT and PRE loop on that bank."""
    h = Harness(dut, seed=141, sched={"page_policy": PAGE_OPEN, "age_cap": 4000,
                                       "wr_high_wm": 40, "min_batch": 30})
    await h.start(watchdog_cycles=4000)
    bank, blocked = 6, 11

    # bank 6 open on another row
    opener = h.add("rd", bank, 2, 0)
    for _ in range(60):
        await h.step()
        if opener.issued is not None and h.cycle >= opener.issued:
            break
    assert opener.issued is not None and h.open[bank]

    # hold the mode with an urgent entry on a refresh-blocked bank
    h.bank_block = 1 << blocked
    if order == "write mode":
        holder = h.add("wr", blocked, 4, 0)
        holder.forced_urgent = True
        await h.run(20)
        urgent = h.add("rd", bank, 7, 1)
        other = h.add("wr", bank, 9, 2)
    else:
        # writes on the blocked bank keep write mode, and the urgent read then holds read mode
        filler = [h.add("wr", blocked, 5 + i, i) for i in range(3)]
        kick = h.add("wr", 1, 3, 0)
        kick.forced_urgent = True
        for _ in range(60):
            await h.step()
            if kick.issued is not None and h.cycle >= kick.issued:
                break
        holder = h.add("rd", blocked, 4, 0)
        holder.forced_urgent = True
        await h.run(20)
        urgent = h.add("wr", bank, 7, 1)
        other = h.add("rd", bank, 9, 2)
        assert all(entry.issued is None for entry in filler)
    urgent.forced_urgent = True
    start = h.cycle
    await h.run(400)

    acts = [c for cyc, c in h.issued if cyc > start and c.name == "ACT" and c.bank == bank]
    cas = [c for cyc, c in h.issued if cyc > start and c.name in ("RD", "WR") and
           c.bank == bank]
    dut._log.info("%s: %d ACT and %d CAS to bank %d in 400 cycles, rows %s", order, len(acts),
                  len(cas), bank, [c.row for c in acts[:6]])
    # only the oldest urgent entry (the holder) may close a row before its CAS, and it is on
    # another bank, so every ACT to this bank is followed by a CAS
    assert len(acts) <= len(cas) and len(acts) <= 2, \
        f"{order}: {len(acts)} ACTs and {len(cas)} CAS to bank {bank}, rows {[c.row for c in acts[:6]]}"

    # release the holder and let everything drain
    h.bank_block = 0
    await drain(h, 2000)
    h.assert_clean()
    assert urgent.issued is not None and other.issued is not None and holder.issued is not None


def project_top_set():
    """The top point of the project's test timing sets, with the unit harness's ratio code."""
    points = json.loads(TIMING_SETS.read_text())["points"]
    top = {key: value for key, value in points[0].items() if key in TOP_SET}
    return dict(top, ratio=TOP_SET["ratio"])


@cocotb.test()
async def random_traffic_activate_share(dut):
    """Uniform random misses, two reads per write, queues kept full and refresh running, on the
    project's top-point set: at least 81% of the ACT opportunities used. Utilization is only
    reported here, because the target is measured at the top level."""
    tset = project_top_set()
    h = Harness(dut, seed=151, tset=tset,
                sched={"wr_high_wm": 36, "wr_low_wm": 12, "min_batch": 8, "age_cap": 512})
    await h.start(watchdog_cycles=16000)
    Refresh(h, interval=tset["t_refi"] // NUM_BANKS, urgent_after=400)
    state = {"next": 0}

    # reads and writes arrive in one stream, one piece a cycle, and wait for room in their queue
    def feed(hh):
        kind = "wr" if state["next"] % 3 == 2 else "rd"
        bank = hh.rng.randrange(NUM_BANKS)
        if hh.add(kind, bank, hh.rng.randrange(1 << 16), hh.rng.randrange(64)) is not None:
            state["next"] += 1

    h.on_cycle.append(feed)
    await h.run(2000)
    counts = dict(h.checker.count)
    window = 10000
    await h.run(window)
    h.assert_clean()

    def added(name):
        return h.checker.count.get(name, 0) - counts.get(name, 0)

    pieces = added("RD") + added("WR")
    utilization = pieces * burst_cycles(tset["ratio"]) / window
    opportunities = window / max(tset["t_rrd"], tset["t_faw"] / 4)
    share = (added("ACT") + added("REFPB")) / opportunities
    unused = 1 - pieces / added("ACT")
    dut._log.info("random traffic: utilization %.4f, ACT opportunities used %.4f, activates "
                  "closed unused %.4f (%d ACT, %d REFPB, %d RD, %d WR, %d PRE in %d cycles), "
                  "%d turnarounds in the run", utilization, share, unused, added("ACT"),
                  added("REFPB"), added("RD"), added("WR"), added("PRE"), window, h.turnarounds)
    assert share >= 0.81, f"ACT opportunities used {share:.4f}, the 65% target needs 0.81"


def project_set(point, ratio_code):
    """One point of the project's test timing sets, with the unit harness's ratio code."""
    chosen = json.loads(TIMING_SETS.read_text())["points"][point]
    values = {key: value for key, value in chosen.items() if key in TOP_SET}
    return dict(values, ratio=ratio_code)



@cocotb.test()
async def mode_blips_close_no_fresh_row(dut):
    """Urgent reads to open banks arrive every 12 cycles, closer than tRTW at 4 beats per cycle,
    so each write mode that the write queue's high watermark starts ends before a WR can
    issue. A row opened for the writes in one bank, or for an ordinary read there, must stay
    open until its first CAS, and the bank must not repeat ACT and PRE with no CAS."""
    tset = project_set(3, 2)
    h = Harness(dut, seed=171, tset=tset,
                sched={"wr_high_wm": 4, "wr_low_wm": 1, "min_batch": 2, "age_cap": 4000,
                       "page_policy": PAGE_OPEN})
    await h.start(watchdog_cycles=6000)
    bank, streamed = 11, (0, 4, 12, 1)

    # rows open in the streamed banks
    openers = [h.add("rd", other, 1, 0) for other in streamed]
    for _ in range(200):
        await h.step()
        if all(entry.issued is not None for entry in openers):
            break
    assert all(h.open[other] for other in streamed)

    # writes above the high watermark and an ordinary read, on two rows of one bank
    writes = [h.add("wr", bank, 0x28, i) for i in range(5)]
    state = {"next": 0}

    def stream(hh):
        if hh.cycle % 12 == 0:
            entry = hh.add("rd", streamed[state["next"] % len(streamed)], 1, state["next"] % 64)
            if entry is not None:
                entry.forced_urgent = True
                state["next"] += 1

    h.on_cycle.append(stream)
    await h.run(24)
    reader = h.add("rd", bank, 0x3a, 5)
    start = h.cycle
    await h.run(600)
    h.on_cycle = []
    await drain(h, 3000)
    h.assert_clean()

    acts = [c.row for cyc, c in h.issued if cyc > start and c.name == "ACT" and c.bank == bank]
    dut._log.info("ACT rows to bank %d %s, read issued in cycle %s, most ACTs to a bank "
                  "without a CAS %d", bank, [hex(row) for row in acts][:8], reader.issued,
                  h.most_acts_without_cas)
    assert reader.issued is not None and all(entry.issued is not None for entry in writes)
    assert h.most_acts_without_cas <= 1, \
        f"{h.most_acts_without_cas} ACTs to one bank without a CAS, rows {acts[:8]}"


@cocotb.test()
@cocotb.parametrize(seed=[161, 162, 163])
async def read_and_write_rows_in_one_bank_slow_bursts(dut, seed):
    """Reads and writes to different rows of the same few banks, frequent mode switches and
    entries that turn urgent, on the project's set at 4 beats per cycle, where a CAS takes 8
    cycles and few of them fit in a row's tRAS. A row opened for one mode must take a CAS
    before the other mode closes it, so no bank alternates ACT and PRE between a read row and
    a write row."""
    tset = project_set(3, 2)
    h = Harness(dut, seed=seed, tset=tset,
                sched={"wr_high_wm": 6, "wr_low_wm": 2, "min_batch": 2, "age_cap": 150,
                       "page_policy": PAGE_OPEN})
    await h.start(watchdog_cycles=20000)
    Refresh(h, interval=tset["t_refi"] // NUM_BANKS, urgent_after=200)
    h.on_cycle.append(release_held)

    def feed(hh):
        for kind, rate in (("rd", 0.12), ("wr", 0.08)):
            if hh.rng.random() < rate:
                bank = hh.rng.choice((3, 11))
                row = hh.rng.randrange(2) + (0 if kind == "rd" else 2)
                entry = hh.add(kind, bank, row, hh.rng.randrange(64),
                               ready=hh.rng.random() > 0.1)
                if entry is not None and not entry.ready:
                    entry.tag = hh.cycle + hh.rng.randrange(5, 60)

    h.on_cycle.append(feed)
    await h.run(8000)
    h.on_cycle = [hook for hook in h.on_cycle if hook is not feed]
    await drain(h, 6000)
    h.assert_clean()

    counts = h.checker.count
    dut._log.info("seed %d: commands %s, turnarounds %d, most ACTs to a bank without a CAS %d",
                  seed, counts, h.turnarounds, h.most_acts_without_cas)
    assert counts.get("RD", 0) == h.added["rd"] and counts.get("WR", 0) == h.added["wr"], \
        f"{counts} against {h.added} added"
    assert h.turnarounds > 20, h.turnarounds
    assert h.most_acts_without_cas <= 2, \
        f"{h.most_acts_without_cas} ACTs to one bank without a CAS"
