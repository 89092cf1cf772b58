"""Reference models of the register file and the per-channel counters.

Both follow the register chapter of the specification: the register file is built from the
register map, and the counters from the counting rules of the Counters section.
"""

import re

import pkg_layout as layout
from common.ydm_regmap import RO, RW, W1C, W1P

COUNT_MAX = (1 << 32) - 1


def byte_mask(strb):
    return sum(0xFF << (8 * b) for b in range(4) if (strb >> b) & 1)


class RegFileModel:
    """Register file state, stepped once per clock cycle by the scoreboard."""

    def __init__(self, regmap):
        self.map = regmap
        self.cfg_paths = self._cfg_paths()
        self.reset()

    def reset(self):
        self.words = {r.name: r.reset for r in self.map if not r.read_only}
        self.irq_status = 0
        self.busy_prev = 0
        self.ignored_prev = 0
        self.inject_written = False
        empty = {name: 0 for name, _ in layout.ECC_LOG.members}
        self.logs = [dict(empty, valid=0, overflow=0) for _ in range(self.map.num_channels)]
        self.log_open = set()

    # accesses
    def error(self, addr, write, cfg_state):
        reg = self.map.lookup(addr)
        if reg is None:
            return True
        if write and reg.read_only:
            return True
        return bool(write and reg.static and not cfg_state)

    def read(self, addr, inputs):
        reg = self.map.lookup(addr)
        name = reg.name
        # a flag set in the cycle of the setup phase is already read
        seen = self.irq_status | self.irq_set(inputs["switch_busy"], inputs["switch_ignored"],
                                              inputs["ecc_uncorrectable"])
        if name == "STATUS":
            return reg.pack(cfg_state=inputs["cfg_state"], switch_busy=inputs["switch_busy"],
                            switch_ignored=(seen >> 1) & 1,
                            cur_point=inputs["cur_point"])
        if name == "IRQ_STATUS":
            return seen
        if name == "BUILD":
            return reg.reset
        match = re.fullmatch(r"CHAN_STATUS(\d)", name)
        if match:
            return reg.pack(**inputs["status"][int(match.group(1))])
        match = re.fullmatch(r"ECC_LOG_(ADDR|INFO)(\d)", name)
        if match:
            log = self.logs[int(match.group(2))]
            return reg.pack(**{f.name: log[f.name] for f in reg.fields})
        match = re.fullmatch(r"ECC_CNT(\d)_\w+", name)
        if match:
            counters = inputs["ecc_counters"][int(match.group(1))]
            return reg.pack(**{f.name: counters[f.name[4:]] for f in reg.fields})
        match = re.fullmatch(r"CNT(\d)_\w+", name)
        if match:
            counters = inputs["counters"][int(match.group(1))]
            return reg.pack(**{f.name: counters[f.name] for f in reg.fields})
        word = self.words[name]
        return sum(word & f.mask for f in reg.fields if f.access == RW)

    def write(self, addr, data, strb):
        """Apply an accepted write; returns (pulse bits of CTRL, irq status bits to clear)."""
        reg = self.map.lookup(addr)
        lanes = byte_mask(strb)
        pulses = 0
        clear = 0
        old = self.words.get(reg.name, 0)
        new = old
        for f in reg.fields:
            written = data & lanes & f.mask
            if f.access == RW:
                new = (new & ~(f.mask & lanes)) | written
            elif f.access == W1P:
                pulses |= written
            elif f.access == W1C:
                if reg.name == "STATUS":
                    clear |= 0b10 if written else 0
                elif reg.name == "IRQ_STATUS":
                    clear |= written
        if reg.name in self.words:
            self.words[reg.name] = new
        match = re.fullmatch(r"ECC_LOG_INFO(\d)", reg.name)
        if match and data & lanes & 1:
            self.log_open.add(int(match.group(1)))
        # a write of the arm bit wins over a used injection in the same cycle
        if reg.name == "ECC_INJECT" and strb & 1:
            self.inject_written = True
        return pulses, clear

    def irq_set(self, switch_busy, switch_ignored, ecc_uncorrectable=0):
        done = self.busy_prev and not switch_busy
        ignored = switch_ignored and not self.ignored_prev
        return (1 if done else 0) | (2 if ignored else 0) | (4 if ecc_uncorrectable else 0)

    def step_irq(self, clear, switch_busy, switch_ignored, ecc_uncorrectable=0, inject_done=0):
        self.irq_status = (self.irq_status & ~clear) | self.irq_set(
            switch_busy, switch_ignored, ecc_uncorrectable)
        self.busy_prev = switch_busy
        self.ignored_prev = switch_ignored
        if inject_done and not self.inject_written:
            self.words["ECC_INJECT"] &= ~self.map["ECC_INJECT"].field("arm").mask
        self.inject_written = False

    def step_log(self, events):
        """First-error logs; `events` holds a log entry or None per channel."""
        for c, entry in enumerate(events):
            log = self.logs[c]
            opened = c in self.log_open
            if entry is not None and (not log["valid"] or opened):
                log.update(entry, valid=1, overflow=0)
            elif opened:
                log.update(valid=0, overflow=0)
            elif entry is not None:
                log["overflow"] = 1
        self.log_open = set()

    @property
    def switch_point(self):
        return self.map["CTRL"].unpack(self.words["CTRL"])["switch_point"]

    @property
    def irq(self):
        return bool(self.irq_status & self.words["IRQ_ENABLE"])

    # configuration outputs
    def _cfg_paths(self):
        """Map every scalar of the configuration struct to a (register, field) pair."""
        groups = {"map": "MAP_", "sched": "SCHED_", "refresh": "REF_", "power": "POWER_",
                  "phy": "PHY_", "ecc": "ECC_"}
        paths = {}
        for path, _, _ in layout.leaves(layout.CFG):
            match = re.fullmatch(r"tset\[(\d)\]\.(\w+)", path)
            if match:
                prefix, name = f"TSET{match.group(1)}_", match.group(2)
            elif (match := re.fullmatch(r"port\[(\d)\]\.(\w+)", path)):
                prefix, name = f"PORT{match.group(1)}", match.group(2)
            elif (match := re.fullmatch(r"seq_entry\[(\d)\]", path)):
                prefix, name = "SEQ_ENTRY", layout.SEQ_ENTRY_NAMES[int(match.group(1))]
            elif (match := re.fullmatch(r"ecc\.inject\.(\w+)", path)):
                prefix, name = "ECC_INJECT", match.group(1)
            elif path in ("map.ecc_en", "map.colhi_pos"):
                # ECC_CTRL is carried in the map struct
                prefix, name = "ECC_CTRL", path.split(".")[1]
            else:
                match = re.fullmatch(r"(\w+)\.(\w+)(?:\[(\d)\])?", path)
                prefix = groups[match.group(1)]
                name = match.group(2) + (match.group(3) or "")
            paths[path] = (prefix, name)
        return paths

    def _field_value(self, prefix, name):
        for reg in self.map:
            if reg.name.startswith(prefix) and reg.name in self.words:
                for f in reg.fields:
                    if f.name == name:
                        return (self.words[reg.name] >> f.lsb) & ((1 << f.width) - 1)
        # ports of a smaller build are unmapped and keep the reset of every port
        assert prefix.startswith("PORT"), f"no register field for {prefix} {name}"
        return self.map["PORT0"].field(name).reset

    def cfg_fields(self):
        return {path: self._field_value(*where) for path, where in self.cfg_paths.items()}

    def seq_table(self):
        return [self.words[f"SEQ_TABLE{i}"] for i in range(64)]


class CountersModel:
    """Counters of one channel, stepped once per cycle with that cycle's inputs."""

    NAMES = [p for p, _, _ in layout.leaves(layout.CHAN_COUNTERS)]

    def __init__(self):
        self.act_pending = [False] * 16
        self.last_cas = None
        self.upd_prev = 0
        self.live = dict.fromkeys(self.NAMES, 0)
        self.out = dict.fromkeys(self.NAMES, 0)
        self.pending = []
        self.cycle_no = 0
        self.turnaround_seen = 0
        self.hit_seen = 0
        self.last = (dict.fromkeys(self.NAMES, 0), 0, 0)

    @staticmethod
    def _sat(value):
        return min(value, COUNT_MAX)

    def _accumulate(self, live, inc, debt):
        after = {name: self._sat(live[name] + inc[name]) for name in self.NAMES[:12]}
        after["rdq_occ_peak"] = max(live["rdq_occ_peak"], inc["rdq_occ_acc"])
        after["wrq_occ_peak"] = max(live["wrq_occ_peak"], inc["wrq_occ_acc"])
        after["refresh_debt"] = debt
        after["refresh_debt_peak"] = max(live["refresh_debt_peak"], debt)
        return after

    def deposit(self, base):
        """Live counters forced to `base` at the start of a cycle (test of saturation).

        The design accumulates one cycle behind its inputs, so the events of the previous
        cycle are still added on top of the forced value.
        """
        inc, debt, clear = self.last
        self.live = dict.fromkeys(self.NAMES, 0) if clear else self._accumulate(base, inc, debt)

    def step(self, slots, ratio, rd_count, wr_count, debt, upd_ack, snapshot, clear):
        """Apply cycle n; return the counters_o value expected in cycle n (before this edge)."""
        visible = self.out
        while self.pending and self.pending[0][0] <= self.cycle_no:
            visible = self.out = self.pending.pop(0)[1]

        inc = dict.fromkeys(self.NAMES, 0)
        inc["cycles"] = 1
        for slot in slots:
            if not slot["valid"]:
                continue
            bank = (slot["bg"] << 2) | slot["ba"]
            cmd = slot["cmd"]
            if cmd in (2, 3):
                write = cmd == 3
                inc["busy"] += {0: 2, 1: 4}.get(ratio, 8)
                inc["wr_cas" if write else "rd_cas"] += 1
                if self.act_pending[bank]:
                    inc["row_misses"] += 1
                else:
                    inc["row_hits"] += 1
                    self.hit_seen += 1
                if self.last_cas is not None and self.last_cas != write:
                    inc["turnarounds"] += 1
                    self.turnaround_seen += 1
                self.act_pending[bank] = False
                self.last_cas = write
            elif cmd == 1:
                inc["acts"] += 1
                self.act_pending[bank] = True
            elif cmd in (6, 7):
                inc["refreshes"] += 1
        inc["updates"] = 1 if (upd_ack and not self.upd_prev) else 0
        self.upd_prev = upd_ack
        inc["rdq_occ_acc"] = rd_count
        inc["wrq_occ_acc"] = wr_count

        after = self._accumulate(self.live, inc, debt)
        self.last = (inc, debt, clear)
        if snapshot:
            self.pending.append((self.cycle_no + 2, dict(after)))
        self.live = dict.fromkeys(self.NAMES, 0) if clear else after
        self.cycle_no += 1
        return visible
