"""Queue stand-in, device timing checker and harness driver for the scheduler testbench."""

import random

from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, Timer

NUM_BANKS = 16
NUM_BG = 4
SEQ_W = 14
SEQ_MOD = 1 << SEQ_W
NEVER = -(10**9)
# cycles from a queue condition to the last CAS of the old mode (summary, mode, stage 2, slot),
# plus the 15 cycles that an ordinary switch may wait for rows opened in the old mode
MODE_LAG = 6 + 15

CMD = {
    "NOP": 0, "ACT": 1, "RD": 2, "WR": 3, "PRE": 4, "PREA": 5, "REFPB": 6, "REFAB": 7,
    "MRW": 8, "MRR": 9, "MPC": 10, "PDE": 11, "PDX": 12, "SRE": 13, "SRX": 14,
}
CMD_NAME = {value: name for name, value in CMD.items()}
PWR_ACTIVE, PWR_PD, PWR_SR = 0, 1, 2

# test timing set of the top operating point, in 480 MHz controller cycles
TOP_SET = {
    "t_rcd": 9, "t_rp": 9, "t_rpab": 11, "t_ras": 21, "t_rc": 30, "t_rrd": 3, "t_faw": 10,
    "t_ccd_s": 2, "t_ccd_l": 4, "t_wtr_s": 3, "t_wtr_l": 6, "t_rtw": 8, "t_wr": 17,
    "t_rtp": 4, "t_ppd": 2, "t_rfcpb": 68, "t_rfcab": 135, "t_pbr2act": 4, "t_pbr2pbr": 44,
    "t_mrw": 5, "t_mrr": 4, "t_mrd": 7, "t_xp": 4, "t_cke": 5, "t_xsr": 140, "t_sr": 8,
    "t_refi": 1872, "rl": 12, "wl": 6, "ratio": 0,
}

# a lower operating point at ratio 8 (same controller clock, longer bursts)
LOW_SET = dict(TOP_SET, t_rcd=5, t_rp=5, t_rpab=6, t_ras=11, t_rc=16, t_rrd=2, t_faw=5,
               t_ccd_s=2, t_ccd_l=2, t_wr=9, t_rfcpb=34, t_rfcab=68, t_pbr2pbr=22,
               t_xsr=72, t_refi=936, rl=8, wl=4, ratio=1)

TSET_FIELDS = [
    ("t_rcd", 8), ("t_rp", 8), ("t_rpab", 8), ("t_ras", 8), ("t_rc", 8), ("t_rrd", 8),
    ("t_faw", 8), ("t_ccd_s", 8), ("t_ccd_l", 8), ("t_wtr_s", 8), ("t_wtr_l", 8),
    ("t_rtw", 8), ("t_wr", 8), ("t_rtp", 8), ("t_ppd", 8), ("t_rfcpb", 8), ("t_rfcab", 8),
    ("t_pbr2act", 8), ("t_pbr2pbr", 8), ("t_mrw", 8), ("t_mrr", 8), ("t_mrd", 8),
    ("t_xp", 8), ("t_cke", 8), ("t_xsr", 10), ("t_sr", 8), ("t_refi", 16), ("rl", 6),
    ("wl", 6), ("ratio", 2),
]
TSET_W = sum(width for _, width in TSET_FIELDS)
SCHED_FIELDS = [
    ("wr_high_wm", 7), ("wr_low_wm", 7), ("min_batch", 6), ("age_cap", 12),
    ("page_policy", 2), ("page_timeout", 8), ("page_timeout_min", 8),
    ("page_timeout_max", 8), ("fast_act_en", 1),
]
PAGE_OPEN, PAGE_CLOSED, PAGE_ADAPTIVE = 0, 1, 2

DEFAULT_SCHED = {
    "wr_high_wm": 32, "wr_low_wm": 8, "min_batch": 8, "age_cap": 400,
    "page_policy": PAGE_ADAPTIVE, "page_timeout": 16, "page_timeout_min": 4,
    "page_timeout_max": 64, "fast_act_en": 1,
}

PHY_FIELDS = [("valid", 1), ("cmd", 4), ("bg", 2), ("ba", 2), ("row", 18), ("col", 6),
              ("mr_addr", 8), ("mr_data", 8)]
PHY_W = 49
OWNER_W = 15
SLOT_W = PHY_W + OWNER_W + 6
ADDR_W = 28
# ecc_slot_t: check, fill, hit, line, need
ECC_SLOT_FIELDS = [("check", 1), ("fill", 1), ("hit", 1), ("line", 4), ("need", 8)]
ECC_SLOT_W = 15
ECC_LINES = 16
CHECK_COLUMN = 56


def pack(fields, values):
    word = 0
    for name, width in fields:
        value = values.get(name, 0)
        assert 0 <= value < (1 << width), f"{name}={value} does not fit {width} bits"
        word = (word << width) | value
    return word


def unpack(fields, word):
    values = {}
    for name, width in reversed(fields):
        values[name] = word & ((1 << width) - 1)
        word >>= width
    return values


def burst_cycles(ratio):
    return {0: 2, 1: 4}.get(ratio, 8)


def pack_addr(bank, row, col=0):
    return (row << 10) | ((bank >> 2) << 8) | ((bank & 3) << 6) | col


def phy_cmd(name, bank=0, row=0, mr_addr=0, mr_data=0):
    return pack(PHY_FIELDS, {"valid": 1, "cmd": CMD[name], "bg": bank >> 2, "ba": bank & 3,
                             "row": row, "mr_addr": mr_addr, "mr_data": mr_data})


class Command:
    def __init__(self, word):
        phy = unpack(PHY_FIELDS, word >> (OWNER_W + 6))
        self.valid = bool(phy["valid"])
        self.name = CMD_NAME.get(phy["cmd"], "BAD")
        self.bank = (phy["bg"] << 2) | phy["ba"]
        self.group = phy["bg"]
        self.row = phy["row"]
        self.col = phy["col"]
        self.owner = (word >> 6) & ((1 << OWNER_W) - 1)
        self.slot = word & 0x3F

    def __repr__(self):
        return f"{self.name}(b{self.bank} r{self.row})"


class TimingChecker:
    """Device rules written from the timing definitions, independent of the RTL counters."""

    def __init__(self, tset):
        self.errors = []
        self.load(tset)
        self.open = [False] * NUM_BANKS
        self.row = [0] * NUM_BANKS
        self.act = [NEVER] * NUM_BANKS
        self.pre = [NEVER] * NUM_BANKS
        self.pre_space = [0] * NUM_BANKS
        self.rd = [NEVER] * NUM_BANKS
        self.wr = [NEVER] * NUM_BANKS
        self.refpb = [NEVER] * NUM_BANKS
        self.refab = NEVER
        self.group_cas = [NEVER] * NUM_BG
        self.group_wr = [NEVER] * NUM_BG
        self.any_cas = NEVER
        self.any_wr = NEVER
        self.any_rd = NEVER
        self.acts = []
        self.any_pre = NEVER
        self.any_refpb = NEVER
        self.mrw = NEVER
        self.mrr = NEVER
        self.data_end = NEVER
        self.power = "ACTIVE"
        self.entered = NEVER
        self.pdx = NEVER
        self.srx = NEVER
        self.count = {}

    def load(self, tset):
        self.t = dict(tset)
        self.bc = burst_cycles(tset["ratio"])

    def error(self, cycle, command, text):
        self.errors.append(f"cycle {cycle}: {command}: {text}")

    def need(self, cycle, command, since, spacing, what):
        if cycle - since < spacing:
            self.error(cycle, command, f"{what} needs {spacing}, got {cycle - since}")

    def awake(self, cycle, command):
        t = self.t
        if self.power != "ACTIVE":
            self.error(cycle, command, f"issued in {self.power}")
        self.need(cycle, command, self.pdx, t["t_xp"], "tXP")
        self.need(cycle, command, self.srx, t["t_xsr"], "tXSR")

    def refresh_idle(self, cycle, command, bank):
        t = self.t
        self.need(cycle, command, self.refpb[bank], t["t_rfcpb"], "tRFCpb")
        self.need(cycle, command, self.refab, t["t_rfcab"], "tRFCab")

    def activate_window(self, cycle, command):
        t = self.t
        if self.acts:
            self.need(cycle, command, self.acts[-1], t["t_rrd"], "tRRD")
        if len(self.acts) >= 4:
            self.need(cycle, command, self.acts[-4], t["t_faw"], "tFAW")

    def check(self, cycle, command):
        t = self.t
        name = command.name
        bank = command.bank
        group = command.group
        self.count[name] = self.count.get(name, 0) + 1
        write_end = t["wl"] + self.bc
        if name in ("PDX", "SRX"):
            expected = "PD" if name == "PDX" else "SR"
            if self.power != expected:
                self.error(cycle, command, f"exit while {self.power}")
            self.need(cycle, command, self.entered,
                      t["t_cke"] if name == "PDX" else t["t_sr"], "tCKE/tSR")
        else:
            self.awake(cycle, command)
            # rules from REFAB, MRR and MRW to any command
            self.need(cycle, command, self.refab, t["t_rfcab"], "tRFCab")
            self.need(cycle, command, self.mrr, t["t_mrr"], "tMRR")
            if name == "MRW":
                self.need(cycle, command, self.mrw, t["t_mrw"], "tMRW")
            else:
                self.need(cycle, command, self.mrw, t["t_mrd"], "tMRD")

        if name == "ACT":
            if self.open[bank]:
                self.error(cycle, command, "bank already open")
            self.need(cycle, command, self.pre[bank], self.pre_space[bank], "tRP")
            self.need(cycle, command, self.act[bank], t["t_rc"], "tRC")
            self.refresh_idle(cycle, command, bank)
            self.activate_window(cycle, command)
            self.need(cycle, command, self.any_refpb, t["t_pbr2act"], "tPBR2ACT")
            self.open[bank] = True
            self.row[bank] = command.row
            self.act[bank] = cycle
            self.acts.append(cycle)
        elif name in ("RD", "WR"):
            if not self.open[bank]:
                self.error(cycle, command, "bank closed")
            self.need(cycle, command, self.act[bank], t["t_rcd"], "tRCD")
            self.need(cycle, command, self.group_cas[group], max(t["t_ccd_l"], self.bc),
                      "tCCD_L")
            self.need(cycle, command, self.any_cas, max(t["t_ccd_s"], self.bc), "tCCD_S")
            if name == "RD":
                self.need(cycle, command, self.group_wr[group], write_end + t["t_wtr_l"],
                          "tWTR_L")
                self.need(cycle, command, self.any_wr, write_end + t["t_wtr_s"], "tWTR_S")
                self.rd[bank] = cycle
                self.any_rd = cycle
                self.data_end = max(self.data_end, cycle + t["rl"] + self.bc)
            else:
                self.need(cycle, command, self.any_rd, t["t_rtw"], "tRTW")
                self.wr[bank] = cycle
                self.group_wr[group] = cycle
                self.any_wr = cycle
                self.data_end = max(self.data_end, cycle + write_end)
            self.group_cas[group] = cycle
            self.any_cas = cycle
        elif name in ("PRE", "PREA"):
            banks = [bank] if name == "PRE" else range(NUM_BANKS)
            for b in banks:
                self.need(cycle, command, self.act[b], t["t_ras"], "tRAS")
                self.need(cycle, command, self.rd[b], t["t_rtp"], "tRTP")
                self.need(cycle, command, self.wr[b], write_end + t["t_wr"], "tWR")
            self.need(cycle, command, self.any_pre, t["t_ppd"], "tPPD")
            # the precharge spacings count from every PRE, to an open bank or not
            for b in banks:
                self.pre[b] = cycle
                self.pre_space[b] = t["t_rp"] if name == "PRE" else t["t_rpab"]
                self.open[b] = False
            self.any_pre = cycle
        elif name == "REFPB":
            if self.open[bank]:
                self.error(cycle, command, "refresh of an open bank")
            self.need(cycle, command, self.pre[bank], self.pre_space[bank], "tRP")
            self.need(cycle, command, self.act[bank], t["t_rc"], "tRC")
            self.refresh_idle(cycle, command, bank)
            self.activate_window(cycle, command)
            self.need(cycle, command, self.any_refpb, t["t_pbr2pbr"], "tPBR2PBR")
            self.refpb[bank] = cycle
            self.any_refpb = cycle
            self.acts.append(cycle)
        elif name == "REFAB":
            for b in range(NUM_BANKS):
                if self.open[b]:
                    self.error(cycle, command, f"bank {b} open")
                self.need(cycle, command, self.pre[b], self.pre_space[b], "tRP")
                self.need(cycle, command, self.act[b], t["t_rc"], "tRC")
                self.refresh_idle(cycle, command, b)
            self.refab = cycle
        elif name in ("MRW", "MPC", "MRR"):
            # an MRR uses the data bus like a RD and counts as one in every RD rule
            if name == "MRR":
                self.need(cycle, command, self.any_cas, max(t["t_ccd_s"], self.bc), "tCCD_S")
                self.need(cycle, command, self.any_wr, write_end + t["t_wtr_s"], "tWTR_S")
                self.mrr = cycle
                self.any_cas = cycle
                self.any_rd = cycle
                self.data_end = max(self.data_end, cycle + t["rl"] + self.bc)
            elif name == "MRW":
                self.mrw = cycle
        elif name in ("PDE", "SRE"):
            if cycle < self.data_end:
                self.error(cycle, command, "data still in flight")
            for b in range(NUM_BANKS):
                self.refresh_idle(cycle, command, b)
                if name == "SRE":
                    if self.open[b]:
                        self.error(cycle, command, f"bank {b} open")
                    self.need(cycle, command, self.pre[b], self.pre_space[b], "tRP/tRPab")
            self.power = "PD" if name == "PDE" else "SR"
            self.entered = cycle
        elif name in ("PDX", "SRX"):
            if name == "PDX":
                self.pdx = cycle
            else:
                self.srx = cycle
            self.power = "ACTIVE"
        else:
            self.error(cycle, command, "unknown command")


class Entry:
    def __init__(self, kind, bank, row, col, seq, cycle, owner=0, ready=True):
        self.kind = kind
        self.bank = bank
        self.row = row
        self.col = col
        self.seq = seq
        self.born = cycle
        self.owner = owner
        self.ready = ready
        self.forced_urgent = False
        self.held_on = False
        self.hit = False
        self.tag = None
        self.issued = None
        # a write with inline ECC issues a data WR, then the check WR of its group
        self.ecc = False
        self.check = False
        # inline ecc: check bytes in the cache, their line, a check RD of its own, words needed
        self.checked = False
        self.line = 0
        self.own_check = False
        self.need = 0xFF
        self.fetched = None

    def age(self, cycle):
        return cycle - self.born


class Queue:
    """Entries in index slots, an age matrix kept as rows, and a free list that cools for a cycle."""

    def __init__(self, kind, depth):
        self.kind = kind
        self.depth = depth
        self.entries = {}
        self.older = [0] * depth
        self.cooling = {}
        self.full_mask = (1 << depth) - 1
        self.dirty = True

    def free_slots(self, cycle):
        return [i for i in range(self.depth)
                if i not in self.entries and self.cooling.get(i, NEVER) < cycle - 1]

    def insert(self, entry, cycle):
        slots = self.free_slots(cycle)
        if not slots:
            return None
        index = slots[0]
        self.entries[index] = entry
        self.older[index] = self.full_mask & ~(1 << index)
        for other in range(self.depth):
            if other != index:
                self.older[other] &= ~(1 << index)
        entry.index = index
        self.dirty = True
        return index

    def remove(self, index, cycle):
        entry = self.entries.pop(index)
        self.cooling[index] = cycle
        return entry

    def count(self):
        return len(self.entries)

    def older_than(self, a, b):
        """True when entry at index a is older than entry at index b."""
        return bool((self.older[b] >> a) & 1)

    def oldest(self, predicate):
        best = None
        for index, entry in self.entries.items():
            if predicate(entry) and (best is None or self.older_than(index, best)):
                best = index
        return best


class Harness:
    def __init__(self, dut, seed, sched=None, tset=None):
        self.dut = dut
        rdq = len(dut.rd_valid_i)
        wrq = len(dut.wr_valid_i)
        self.rng = random.Random(seed)
        self.sched = dict(DEFAULT_SCHED, **(sched or {}))
        self.tset = dict(tset or TOP_SET)
        self.rdq = Queue("rd", rdq)
        self.wrq = Queue("wr", wrq)
        self.checker = TimingChecker(self.tset)
        self.cycle = 0
        self.seq = 0
        self.open = [False] * NUM_BANKS
        self.row = [0] * NUM_BANKS
        self.expect_slot = []
        self.issued = []
        self.history = []
        self.cas_log = []
        self.errors = []
        self.hold = 0
        self.drain = 0
        self.upd_hold = 0
        self.seq_busy = 0
        self.pre_hold = 0
        self.init = 0
        self.power = PWR_ACTIVE
        self.bank_block = 0
        self.maint = None
        self.maint_urgent = 0
        self.seq_cmd = None
        self.fast = None
        self.pending_inserts = []
        self.wr_cas_block_rate = 0.0
        self.wr_cas_block_forced = 0
        self.wr_cas_block = 0
        self.on_cycle = []
        self.on_grant = []
        self.maint_grants = []
        self.seq_grants = []
        self.upd_prev = 0
        self.hold_prev = 0
        self.written = {}
        self.added = {"rd": 0, "wr": 0}
        self.last_cas = None
        self.last_cas_cycle = 0
        self.batch = 0
        self.turnarounds = 0
        self.short_batches = 0
        self.acts_since_cas = [0] * NUM_BANKS
        # rows opened and not yet used by a CAS
        self.kept = [False] * NUM_BANKS
        self.most_acts_without_cas = 0
        # last ACT that may have been for each queue, and the last CAS of the mode before the
        # current one, after which the current mode began
        self.last_act_for = {"RD": NEVER, "WR": NEVER}
        self.mode_start = 0
        # inline ecc, the harness plays the cache: group to line, lines handed out in turn
        self.ecc = False
        self.cache = {}
        self.next_line = 0
        self.check_rds = 0
        self.data_after_check = 0

    # setup
    async def start(self, watchdog_cycles):
        dut = self.dut
        self.watchdog = watchdog_cycles
        dut.rst_ni.value = 0
        dut.clk_i.value = 0
        await Timer(1, unit="ns")
        Clock(dut.clk_i, 10, unit="ns").start()
        dut.sched_cfg_i.value = pack(SCHED_FIELDS, self.sched)
        word = 0
        for point in range(4):
            word |= pack(TSET_FIELDS, self.tset if point != 1 else LOW_SET) << (point * TSET_W)
        dut.tset_prog_i.value = word
        dut.tset_load_i.value = 0
        dut.tset_point_i.value = 0
        self.drive_idle()
        await ClockCycles(dut.clk_i, 3)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        # the sequencer's load step makes the set active
        dut.tset_load_i.value = 1
        await FallingEdge(dut.clk_i)
        dut.tset_load_i.value = 0
        await ClockCycles(dut.clk_i, 3)

    def drive_idle(self):
        dut = self.dut
        for name in ("rd_valid_i", "rd_ready_i", "rd_hit_i", "rd_urgent_i", "rd_addr_i",
                     "rd_owner_i", "rd_seq_i", "rd_older_i", "wr_valid_i", "wr_ready_i",
                     "wr_hit_i", "wr_urgent_i", "wr_held_on_i", "wr_addr_i", "wr_seq_i",
                     "wr_older_i",
                     "wr_cas_block_i", "wr_check_i", "rd_count_i", "wr_count_i", "fast_valid_i",
                     "fast_addr_i", "bank_block_i", "maint_req_i", "maint_cmd_i",
                     "maint_urgent_i", "seq_cmd_req_i", "seq_cmd_i", "hold_i", "drain_i",
                     "upd_hold_i", "seq_busy_i", "pre_hold_i", "init_i", "power_i", "ecc_en_i",
                     "rd_checked_i", "rd_ecc_line_i", "rd_own_check_i", "rd_need_i"):
            getattr(dut, name).value = 0

    # traffic
    def next_seq(self):
        value = self.seq
        self.seq = (self.seq + 1) % SEQ_MOD
        return value

    def add(self, kind, bank, row, col=0, ready=True, owner=None):
        queue = self.rdq if kind == "rd" else self.wrq
        if not queue.free_slots(self.cycle):
            return None
        if owner is None:
            owner = self.rng.randrange(1 << OWNER_W)
        entry = Entry(kind, bank, row, col, self.next_seq(), self.cycle, owner, ready)
        queue.insert(entry, self.cycle)
        self.added[kind] += 1
        entry.hit = self.open[bank] and self.row[bank] == row
        if self.ecc and kind == "rd":
            line = self.cache.get(self.group_of(entry))
            entry.checked = line is not None
            entry.line = line or 0
        return entry

    @staticmethod
    def group_of(entry):
        return entry.bank, entry.row, entry.col >> 3

    def urgent(self, entry):
        return entry.forced_urgent or entry.age(self.cycle) >= self.sched["age_cap"]

    # one cycle: drive, sample, update
    async def step(self):
        dut = self.dut
        await FallingEdge(dut.clk_i)
        self.cycle += 1
        assert self.cycle < self.watchdog, "watchdog: test ran past its cycle budget"
        for hook in self.on_cycle:
            hook(self)
        self.drive()
        await Timer(1, unit="ns")
        self.sample()

    def put(self, name, value):
        if self.written.get(name) != value:
            self.written[name] = value
            getattr(self.dut, name).value = value

    def drive(self):
        for queue, prefix in ((self.rdq, "rd"), (self.wrq, "wr")):
            valid = ready = hit = urgent = 0
            for index, entry in queue.entries.items():
                bit = 1 << index
                valid |= bit
                ready |= bit if entry.ready else 0
                hit |= bit if entry.hit else 0
                urgent |= bit if self.urgent(entry) else 0
            self.put(f"{prefix}_valid_i", valid)
            self.put(f"{prefix}_ready_i", ready)
            self.put(f"{prefix}_hit_i", hit)
            self.put(f"{prefix}_urgent_i", urgent)
            self.put(f"{prefix}_count_i", queue.count())
            if prefix == "wr":
                # ecc is on once a case queues a write with its check pending
                if any(entry.ecc for entry in queue.entries.values()):
                    self.put("ecc_en_i", 1)
                self.put("wr_check_i", sum(1 << index for index, entry in queue.entries.items()
                                           if entry.check))
            if queue.dirty:
                queue.dirty = False
                addr = seqs = owners = older = 0
                for index, entry in queue.entries.items():
                    addr |= pack_addr(entry.bank, entry.row, entry.col) << (index * ADDR_W)
                    seqs |= entry.seq << (index * SEQ_W)
                    owners |= entry.owner << (index * OWNER_W)
                for index in range(queue.depth):
                    older |= queue.older[index] << (index * queue.depth)
                self.put(f"{prefix}_addr_i", addr)
                self.put(f"{prefix}_seq_i", seqs)
                self.put(f"{prefix}_older_i", older)
                if prefix == "rd":
                    self.put("rd_owner_i", owners)
        if self.ecc:
            checked = lines = own = need = 0
            for index, entry in self.rdq.entries.items():
                checked |= int(entry.checked) << index
                lines |= entry.line << (4 * index)
                own |= int(entry.own_check) << index
                need |= entry.need << (8 * index)
            self.put("ecc_en_i", 1)
            self.put("rd_checked_i", checked)
            self.put("rd_ecc_line_i", lines)
            self.put("rd_own_check_i", own)
            self.put("rd_need_i", need)
        dut = self.dut
        self.wr_cas_block = self.wr_cas_block_forced
        if self.wrq.entries and self.rng.random() < self.wr_cas_block_rate:
            self.wr_cas_block |= 1 << self.rng.choice(list(self.wrq.entries))
        dut.wr_cas_block_i.value = self.wr_cas_block
        held_on = 0
        for index, entry in self.wrq.entries.items():
            held_on |= (1 << index) if entry.held_on else 0
        self.put("wr_held_on_i", held_on)
        if self.fast is not None:
            dut.fast_valid_i.value = 1
            dut.fast_addr_i.value = pack_addr(self.fast.bank, self.fast.row, self.fast.col)
        else:
            dut.fast_valid_i.value = 0
        dut.bank_block_i.value = self.bank_block
        dut.maint_req_i.value = int(self.maint is not None)
        dut.maint_cmd_i.value = self.maint if self.maint is not None else 0
        dut.maint_urgent_i.value = self.maint_urgent
        dut.seq_cmd_req_i.value = int(self.seq_cmd is not None)
        dut.seq_cmd_i.value = self.seq_cmd if self.seq_cmd is not None else 0
        dut.hold_i.value = self.hold
        dut.drain_i.value = self.drain
        dut.upd_hold_i.value = self.upd_hold
        dut.seq_busy_i.value = self.seq_busy
        dut.pre_hold_i.value = self.pre_hold
        dut.init_i.value = self.init
        dut.power_i.value = self.power

    def fail(self, text):
        self.errors.append(f"cycle {self.cycle}: {text}")

    def sample(self):
        dut = self.dut
        cycle = self.cycle
        slots = int(dut.slot_o.value)
        commands = []
        for position in range(2):
            command = Command((slots >> (position * SLOT_W)) & ((1 << SLOT_W) - 1))
            if command.valid:
                commands.append(command)
            elif position == 0 and (slots >> SLOT_W) & (1 << (SLOT_W - 1)):
                self.fail("slot 1 used while slot 0 is empty")

        ecc_slots = int(dut.ecc_slot_o.value)
        ecc_fields = []
        for position in range(2):
            word = (ecc_slots >> (position * ECC_SLOT_W)) & ((1 << ECC_SLOT_W) - 1)
            ecc_fields.append(unpack(ECC_SLOT_FIELDS, word))
            command = Command((slots >> (position * SLOT_W)) & ((1 << SLOT_W) - 1))
            check_wr = command.valid and command.name == "WR" and ecc_fields[-1] == {
                "check": 1, "fill": 0, "hit": 0, "line": 0, "need": 0}
            if word and not (self.ecc and command.valid and command.name == "RD") and not check_wr:
                self.fail(f"ECC fields {ecc_fields[-1]} with {command} in slot {position}")

        # commands of this cycle against the device rules and the expected picks
        expected = self.expect_slot
        self.expect_slot = []
        cas = [c for c in commands if c.name in ("RD", "WR")]
        if len(cas) > 1:
            self.fail("two CAS in one cycle")
        if sum(c.name in ("ACT", "REFPB") for c in commands) > 1:
            self.fail("two activates in one cycle")
        if len(commands) == 2 and commands[0].bank == commands[1].bank:
            self.fail(f"two commands to one bank: {commands}")
        if commands and self.upd_prev:
            self.fail("command issued after an update hold")
        traffic_kinds = [c for c in commands if c.name in ("RD", "WR", "ACT")]
        if traffic_kinds and self.hold_prev:
            self.fail(f"traffic {traffic_kinds} issued under hold")
        ecc_slots = int(dut.ecc_slot_o.value)
        for want in expected:
            match = [c for c in commands if c.name == want[0]]
            if not match:
                self.fail(f"expected {want[0]} on the slots, got {commands}")
                continue
            got = match[0]
            entry = want[1]
            column = entry.col
            check = want[2]
            if want[0] == "RD" and self.ecc:
                ecc = ecc_fields[commands.index(got)]
                if check and ecc != {"check": 1, "fill": 0, "hit": 0, "line": 0, "need": 0}:
                    self.fail(f"check RD with ECC fields {ecc}")
                if not check and ecc != {"check": 0, "fill": 0, "hit": int(not entry.own_check),
                                         "line": entry.line, "need": entry.need}:
                    self.fail(f"data RD with ECC fields {ecc}, entry line {entry.line}")
                if check:
                    self.fetch(self.group_of(entry))
            if check:
                column = CHECK_COLUMN + (entry.col >> 3)
            if got.bank != entry.bank or got.row != entry.row or got.col != column:
                self.fail(f"{want[0]} address mismatch")
            position = commands.index(got)
            if bool((ecc_slots >> (position * ECC_SLOT_W + ECC_SLOT_W - 1)) & 1) != check:
                self.fail(f"{want[0]} check bit of the ECC slot differs from the pick")
            if want[0] == "RD" and got.owner != entry.owner:
                self.fail("RD owner mismatch")
            if want[0] == "WR" and got.slot != entry.index:
                self.fail("WR slot index mismatch")
        if len(cas) != len(expected):
            self.fail(f"CAS on the slots without a pick, or a pick lost: {commands}")
        for command in commands:
            if command.name in ("RD", "WR"):
                self.check_mode(command.name)
            self.checker.check(cycle, command)
            self.issued.append((cycle, command))
            if command.name == "ACT":
                for kind in self.act_queues(command):
                    self.last_act_for[kind] = cycle
                self.kept[command.bank] = True
                self.open[command.bank] = True
                self.row[command.bank] = command.row
                self.acts_since_cas[command.bank] += 1
                self.most_acts_without_cas = max(self.most_acts_without_cas,
                                                 self.acts_since_cas[command.bank])
            elif command.name in ("RD", "WR"):
                self.acts_since_cas[command.bank] = 0
                self.kept[command.bank] = False
            elif command.name in ("PRE", "REFPB"):
                self.open[command.bank] = False
                self.kept[command.bank] = False
            elif command.name in ("PREA", "REFAB"):
                self.open = [False] * NUM_BANKS
                self.kept = [False] * NUM_BANKS

        # idle once data and refresh are done
        checker = self.checker
        idle = (cycle >= checker.data_end and cycle - checker.refab >= checker.t["t_rfcab"] and
                all(cycle - when >= checker.t["t_rfcpb"] for when in checker.refpb))
        if bool(int(dut.idle_o.value)) != idle:
            self.fail(f"idle_o is {int(dut.idle_o.value)}, expected {int(idle)}")

        # bank model against the timing engine's view
        bank_open = int(dut.bank_open_o.value)
        rows = int(dut.bank_row_o.value)
        for bank in range(NUM_BANKS):
            if bool((bank_open >> bank) & 1) != self.open[bank]:
                self.fail(f"bank {bank} open state differs from the model")
            elif self.open[bank] and ((rows >> (bank * 18)) & 0x3FFFF) != self.row[bank]:
                self.fail(f"bank {bank} row differs from the model")

        # conditions seen by the mode checks
        self.history.append((cycle, self.mode_conditions()))
        while self.history and self.history[0][0] < self.last_cas_cycle - MODE_LAG:
            self.history.pop(0)

        # picks of this cycle, loaded into the slots at the edge
        for prefix, queue in (("rd", self.rdq), ("wr", self.wrq)):
            if int(getattr(dut, f"{prefix}_pick_valid_o").value):
                index = int(getattr(dut, f"{prefix}_pick_idx_o").value)
                entry = queue.entries.get(index)
                if entry is None:
                    self.fail(f"{prefix} pick of an empty entry {index}")
                    continue
                if not entry.ready or not entry.hit:
                    self.fail(f"{prefix} pick of an entry that is not ready or not a hit")
                if prefix == "wr" and (self.wr_cas_block >> index) & 1:
                    self.fail("write pick of the blocked write")
                if prefix == "rd":
                    check = self.ecc and not entry.checked
                    if int(dut.rd_pick_check_o.value) != int(check):
                        self.fail(f"read pick of entry {index} with check-ready {entry.checked} "
                                  f"gave rd_pick_check_o {int(dut.rd_pick_check_o.value)}")
                    if check:
                        # the entry stays queued for its data RD
                        entry.own_check = True
                        self.expect_slot.append(("RD", entry, True))
                        continue
                    if self.ecc and entry.fetched is not None and cycle - entry.fetched <= 4:
                        self.data_after_check += 1
                    queue.remove(index, cycle)
                    entry.issued = cycle + 1
                    self.expect_slot.append(("RD", entry, False))
                else:
                    check = entry.check
                    if entry.ecc and not entry.check:
                        entry.check = True
                        entry.data_issued = cycle + 1
                    else:
                        queue.remove(index, cycle)
                        entry.issued = cycle + 1
                    if check:
                        # the check WR frees every check-pending write of the group
                        group = (entry.bank, entry.row, entry.col >> 3)
                        for other in [i for i, e in queue.entries.items()
                                      if e.check and (e.bank, e.row, e.col >> 3) == group]:
                            queue.remove(other, cycle).issued = cycle + 1
                    self.expect_slot.append(("WR", entry, check))
                self.cas_log.append((cycle + 1, entry))
        if int(dut.rd_pick_valid_o.value) and int(dut.wr_pick_valid_o.value):
            self.fail("two picks in one cycle")

        # grants
        if int(dut.maint_gnt_o.value):
            if self.maint is None:
                self.fail("maintenance grant without a request")
            self.maint_grants.append((cycle, self.maint))
            for hook in self.on_grant:
                hook(self, "maint")
        if int(dut.seq_cmd_gnt_o.value):
            if self.seq_cmd is None:
                self.fail("sequencer grant without a request")
            self.seq_grants.append((cycle, self.seq_cmd))
            for hook in self.on_grant:
                hook(self, "seq")
        self.upd_prev = self.upd_hold
        self.hold_prev = self.hold

        # the PHY initialization handshake returns the device to its power-up state
        if self.init:
            self.open = [False] * NUM_BANKS
            self.kept = [False] * NUM_BANKS
            self.checker.open = [False] * NUM_BANKS

        # row-hit bits follow this cycle's commands
        for queue in (self.rdq, self.wrq):
            for entry in queue.entries.values():
                entry.hit = self.open[entry.bank] and self.row[entry.bank] == entry.row

    def fetch(self, group):
        """A check RD on the slots: the group takes the next line, and the reads of the group
        that held it before lose it, as the read queue's broadcasts do at the end of the cycle."""
        if group in self.cache:
            self.fail(f"check RD of group {group}, which holds line {self.cache[group]}")
        line = self.next_line
        self.next_line = (self.next_line + 1) % ECC_LINES
        for other, held in list(self.cache.items()):
            if held == line:
                del self.cache[other]
        self.cache[group] = line
        self.check_rds += 1
        for entry in self.rdq.entries.values():
            if self.group_of(entry) == group:
                entry.checked = True
                entry.line = line
                entry.fetched = self.cycle
            elif entry.checked and entry.line == line:
                entry.checked = False

    def act_queues(self, command):
        """Queues for which an ACT may have been issued, from the entries that hit its row."""
        kinds = {"RD" if queue is self.rdq else "WR"
                 for queue in (self.rdq, self.wrq) for e in queue.entries.values()
                 if e.bank == command.bank and e.row == command.row}
        return kinds or {"RD", "WR"}

    def committed(self, leaving):
        """True when an ACT may have opened a row for the other queue during the mode that is
        left, so the change of mode was kept. That mode may have begun long before its first
        CAS, while the oldest urgent entry waited for its row."""
        other = "WR" if leaving == "RD" else "RD"
        return self.last_act_for[other] >= self.mode_start - MODE_LAG

    def window(self, key):
        start = self.last_cas_cycle - MODE_LAG
        return any(conds[key] for when, conds in self.history if start <= when < self.cycle)

    def check_mode(self, name):
        previous = self.last_cas_cycle
        self.last_cas_cycle = self.cycle
        if self.last_cas is None or name == self.last_cas:
            self.batch += name == "WR"
            self.last_cas = name
            return
        self.last_cas_cycle = previous
        committed = self.committed(self.last_cas)
        if name == "WR":
            if not (self.window("wr_high") or self.window("rd_not_elig") or
                    self.window("wr_urgent") or (self.drain and self.window("rd_empty")) or
                    committed):
                self.fail("write mode entered without watermark, idle reads or urgent write")
            self.turnarounds += 1
            self.batch = 1
        else:
            early = self.window("wr_not_elig") or self.window("rd_urgent_first") or committed
            if self.batch < self.sched["min_batch"]:
                if not early:
                    self.fail(f"write mode left after {self.batch} writes without a reason")
                self.short_batches += 1
            elif not (early or self.window("wr_low")):
                self.fail(f"write mode left above the low watermark after {self.batch} writes")
            self.turnarounds += 1
        self.last_cas = name
        self.last_cas_cycle = self.cycle
        self.mode_start = previous

    def kept_for(self, queue):
        """Banks whose open row has had no CAS since its ACT and that an entry of the queue hits,
        so the row may have been opened for that queue."""
        return {e.bank for e in queue.entries.values()
                if self.kept[e.bank] and self.open[e.bank] and self.row[e.bank] == e.row}

    def mode_conditions(self):
        # an entry behind a row kept for the other queue does not count as eligible
        kept_rd = self.kept_for(self.rdq)
        kept_wr = self.kept_for(self.wrq)
        rd_urgent = [e for e in self.rdq.entries.values() if e.ready and self.urgent(e)]
        wr_urgent = [e for e in self.wrq.entries.values() if e.ready and self.urgent(e)]
        # a read and a write can arrive in one cycle, so arrival order is (cycle, sequence)
        oldest_rd = min(((e.born, e.seq) for e in rd_urgent), default=None)
        oldest_wr = min(((e.born, e.seq) for e in wr_urgent), default=None)
        oldest = min((e for e in rd_urgent + wr_urgent), key=lambda e: (e.born, e.seq),
                     default=None)
        # the oldest urgent entry always counts as eligible
        rd_elig = [e for e in self.rdq.entries.values()
                   if e.ready and (e is oldest or not (e.bank in kept_wr and e.bank not in kept_rd))]
        wr_elig = [e for e in self.wrq.entries.values()
                   if e.ready and (e is oldest or not (e.bank in kept_rd and e.bank not in kept_wr))]
        return {
            "rd_not_elig": not rd_elig,
            "wr_not_elig": not wr_elig,
            "rd_empty": not self.rdq.entries,
            "wr_high": self.wrq.count() >= self.sched["wr_high_wm"],
            "wr_low": self.wrq.count() <= self.sched["wr_low_wm"],
            "wr_urgent": bool(wr_urgent),
            "rd_urgent_first": oldest_rd is not None and (oldest_wr is None or
                                                          oldest_rd < oldest_wr),
        }

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    def assert_clean(self):
        problems = self.errors + self.checker.errors
        assert not problems, f"{len(problems)} problems, first: " + "; ".join(problems[:8])
