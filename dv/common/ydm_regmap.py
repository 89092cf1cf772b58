"""Register map of the APB register block, for tests.

Offsets, fields and reset values follow the register chapter of the specification. Field names
are the lower-case field names of that chapter, which are also the member names of the package
structs they drive (chan_pos0 is chan_pos[0], derate3 is derate[3]).
"""

from dataclasses import dataclass, field

RW = "RW"
RO = "RO"
W1C = "W1C"
W1P = "W1P"

NUM_POINTS = 4
SEQ_DEPTH = 64
MAX_CHANNELS = 4
MAX_PORTS = 6

RATIO_16, RATIO_8, RATIO_4 = 0, 1, 2
PAGE_OPEN, PAGE_CLOSED, PAGE_ADAPTIVE = 0, 1, 2

OPS = {
    "CMD": 0, "WAIT": 1, "WAIT_T": 2, "BLOCK": 3, "RELEASE": 4, "DRAIN": 5, "HOLD": 6,
    "PREA": 7, "REFAB": 8, "FREQ": 9, "PHYINIT": 10, "LOAD": 11, "POWER": 12, "JOIN": 13,
    "END": 15,
}
CMDS = {
    "NOP": 0, "ACT": 1, "RD": 2, "WR": 3, "PRE": 4, "PREA": 5, "REFPB": 6, "REFAB": 7,
    "MRW": 8, "MRR": 9, "MPC": 10, "PDE": 11, "PDX": 12, "SRE": 13, "SRX": 14,
}

# timing set words, fields from bit 0 up
TSET_LAYOUT = [
    [("t_rcd", 0, 8, 9), ("t_rp", 8, 8, 9), ("t_rpab", 16, 8, 11), ("t_ras", 24, 8, 21)],
    [("t_rc", 0, 8, 30), ("t_rrd", 8, 8, 3), ("t_faw", 16, 8, 10), ("t_ccd_s", 24, 8, 2)],
    [("t_ccd_l", 0, 8, 4), ("t_wtr_s", 8, 8, 3), ("t_wtr_l", 16, 8, 6), ("t_rtw", 24, 8, 10)],
    [("t_wr", 0, 8, 17), ("t_rtp", 8, 8, 4), ("t_ppd", 16, 8, 2), ("t_rfcpb", 24, 8, 68)],
    [("t_rfcab", 0, 8, 135), ("t_pbr2act", 8, 8, 4), ("t_pbr2pbr", 16, 8, 44),
     ("t_mrw", 24, 8, 5)],
    [("t_mrr", 0, 8, 4), ("t_mrd", 8, 8, 7), ("t_xp", 16, 8, 4), ("t_cke", 24, 8, 4)],
    [("t_xsr", 0, 10, 139), ("t_sr", 16, 8, 8), ("ratio", 24, 2, RATIO_16)],
    [("t_refi", 0, 16, 1872), ("rl", 16, 6, 12), ("wl", 24, 6, 6)],
]

ECC_COUNTER_WORDS = [
    ("ecc_corrected", 0x00), ("ecc_uncorrectable", 0x04), ("ecc_check_rds", 0x08),
    ("ecc_cache_hits", 0x0C), ("ecc_check_wrs", 0x10),
]

COUNTER_WORDS = [
    ("cycles", 0x00), ("busy", 0x04), ("row_hits", 0x08), ("row_misses", 0x0C),
    ("turnarounds", 0x10), ("rd_cas", 0x14), ("wr_cas", 0x18), ("acts", 0x1C),
    ("refreshes", 0x20), ("updates", 0x24), ("rdq_occ_acc", 0x28), ("wrq_occ_acc", 0x2C),
]


@dataclass
class Field:
    name: str
    lsb: int
    width: int
    access: str = RW
    reset: int = 0

    @property
    def mask(self):
        return ((1 << self.width) - 1) << self.lsb


@dataclass
class Register:
    name: str
    offset: int
    fields: list = field(default_factory=list)
    static: bool = False

    def field(self, name):
        for f in self.fields:
            if f.name == name:
                return f
        raise KeyError(f"{self.name} has no field {name}")

    @property
    def read_only(self):
        return all(f.access == RO for f in self.fields)

    @property
    def reset(self):
        return self.pack(**{f.name: f.reset for f in self.fields})

    @property
    def mask(self):
        m = 0
        for f in self.fields:
            m |= f.mask
        return m

    def pack(self, **values):
        word = 0
        for name, value in values.items():
            f = self.field(name)
            if value >> f.width:
                raise ValueError(f"{self.name}.{name} = {value} does not fit {f.width} bits")
            word |= value << f.lsb
        return word

    def unpack(self, word):
        return {f.name: (word >> f.lsb) & ((1 << f.width) - 1) for f in self.fields}


class RegMap:
    """The register map of one build. The ECC logs and counters are present only with
    `ecc_status`, so that a map without them describes a controller that lacks them."""

    def __init__(self, num_channels=4, num_ports=6, rdq_depth=64, wrq_depth=48,
                 ecc_status=False):
        self.ecc_status = ecc_status
        self.num_channels = num_channels
        self.num_ports = num_ports
        self.rdq_depth = rdq_depth
        self.wrq_depth = wrq_depth
        self.registers = {}
        self._build()
        self.by_offset = {r.offset: r for r in self.registers.values()}

    def __getitem__(self, name):
        return self.registers[name]

    def __iter__(self):
        return iter(self.registers.values())

    def offset(self, name):
        return self.registers[name].offset

    def lookup(self, addr):
        """Register at a byte address (bits [1:0] are ignored), or None if unmapped."""
        return self.by_offset.get(addr & 0xFFFC)

    def _add(self, name, offset, fields, static=False):
        self.registers[name] = Register(name, offset, [Field(*f) for f in fields], static)

    def _build(self):
        rows = 10 + (self.num_channels - 1).bit_length()

        # control and status
        self._add("CTRL", 0x0000, [
            ("init", 0, 1, W1P), ("switch", 1, 1, W1P), ("drain", 2, 1, W1P),
            ("snapshot", 3, 1, W1P), ("counter_clear", 4, 1, W1P),
            ("switch_point", 8, 2, RW)])
        self._add("STATUS", 0x0004, [
            ("cfg_state", 0, 1, RO), ("switch_busy", 1, 1, RO),
            ("switch_ignored", 2, 1, W1C), ("cur_point", 4, 2, RO)])
        self._add("IRQ_ENABLE", 0x0008, [
            ("switch_done", 0, 1, RW), ("switch_ignored", 1, 1, RW),
            ("ecc_uncorrectable", 2, 1, RW)])
        self._add("IRQ_STATUS", 0x000C, [
            ("switch_done", 0, 1, W1C), ("switch_ignored", 1, 1, W1C),
            ("ecc_uncorrectable", 2, 1, W1C)])
        self._add("BUILD", 0x0010, [
            ("channels", 0, 8, RO, self.num_channels), ("ports", 8, 8, RO, self.num_ports),
            ("rdq_depth", 16, 8, RO, self.rdq_depth), ("wrq_depth", 24, 8, RO, self.wrq_depth)])
        for c in range(self.num_channels):
            self._add(f"CHAN_STATUS{c}", 0x0020 + 4 * c, [
                ("init_done", 0, 1, RO), ("seq_busy", 1, 1, RO), ("power", 2, 2, RO),
                ("point", 4, 2, RO), ("switch_ignored", 6, 1, RO), ("rdq_empty", 7, 1, RO),
                ("wrq_empty", 8, 1, RO), ("ref_limit_low", 9, 1, RO)])

        # timing sets
        for p in range(NUM_POINTS):
            for w, layout in enumerate(TSET_LAYOUT):
                self._add(f"TSET{p}_{w}", self.tset_offset(p, w),
                          [(n, lsb, width, RW, reset) for n, lsb, width, reset in layout])

        # address map
        self._add("MAP_CHAN", 0x0200, [("chan_pos0", 0, 6, RW, 10), ("chan_pos1", 8, 6, RW, 11)],
                  static=True)
        self._add("MAP_BANK", 0x0204, [
            ("bg_pos0", 0, 6, RW, 6), ("bg_pos1", 8, 6, RW, 7),
            ("ba_pos0", 16, 6, RW, 8), ("ba_pos1", 24, 6, RW, 9)], static=True)
        self._add("MAP_ROWCOL", 0x0208, [("col_pos", 0, 6, RW, 0), ("row_pos", 8, 6, RW, rows)],
                  static=True)
        self._add("MAP_XOR", 0x020C, [(f"xor_pos{b}", 8 * b, 6, RW, rows + b) for b in range(4)],
                  static=True)
        self._add("MAP_XOR_EN", 0x0210, [("xor_en", 0, 4, RW, 0)], static=True)
        self._add("MAP_SIZE", 0x0214, [("mem_size_mb", 0, 21, RW, 2048 * self.num_channels)],
                  static=True)

        # ports
        for n in range(self.num_ports):
            self._add(f"PORT{n}", 0x0240 + 4 * n, [
                ("rb_quota", 0, 7, RW, 0), ("age_limit", 8, 8, RW, 64),
                ("interleave_dis", 16, 1, RW, 0)], static=True)

        # scheduler
        self._add("SCHED_WM", 0x0280, [
            ("wr_high_wm", 0, 7, RW, self.wrq_depth * 3 // 4),
            ("wr_low_wm", 8, 7, RW, self.wrq_depth // 4), ("min_batch", 16, 6, RW, 8)])
        self._add("SCHED_AGE", 0x0284, [("age_cap", 0, 12, RW, 512)])
        self._add("SCHED_PAGE", 0x0288, [
            ("page_policy", 0, 2, RW, PAGE_ADAPTIVE), ("fast_act_en", 4, 1, RW, 1),
            ("page_timeout", 8, 8, RW, 16), ("page_timeout_min", 16, 8, RW, 4),
            ("page_timeout_max", 24, 8, RW, 64)])

        # refresh
        self._add("REF_CTRL", 0x02C0, [
            ("enable", 0, 1, RW, 0), ("per_bank", 1, 1, RW, 1), ("temp_enable", 2, 1, RW, 0),
            ("cal_enable", 3, 1, RW, 0), ("postpone_limit", 8, 6, RW, 32),
            ("pullin_limit", 16, 4, RW, 8), ("paydown_threshold", 24, 6, RW, 4)])
        self._add("REF_FALLBACK", 0x02C4, [("fallback_cycles", 0, 16, RW, 4096)])
        self._add("REF_TEMP", 0x02C8, [("temp_interval", 0, 24, RW, 480000)])
        self._add("REF_TEMP_MR", 0x02CC, [
            ("temp_mr_addr", 0, 8, RW, 4), ("temp_mask", 8, 8, RW, 0x07),
            ("temp_shift", 16, 3, RW, 0)])
        self._add("REF_DERATE", 0x02D0, [(f"derate{i}", 3 * i, 3, RW, 0) for i in range(8)])
        self._add("REF_CAL", 0x02D4, [
            ("cal_interval", 0, 24, RW, 480000), ("cal_seq_entry", 24, 6, RW, 0)])

        # power and phy
        self._add("POWER_CTRL", 0x0300, [("pd_enable", 0, 1, RW, 0), ("sr_enable", 1, 1, RW, 0)])
        self._add("POWER_PD_IDLE", 0x0304, [("pd_idle", 0, 16, RW, 64)])
        self._add("POWER_SR_IDLE", 0x0308, [("sr_idle", 0, 20, RW, 16384)])
        self._add("PHY_UPD", 0x0310, [("upd_window", 0, 12, RW, 512)])
        self._add("PHY_LOCK", 0x0314, [("lock_timeout", 0, 16, RW, 4096)])

        # sequencer
        self._add("SEQ_ENTRY0", 0x0340, [
            ("init", 0, 6), ("switch", 8, 6), ("pde", 16, 6), ("pdx", 24, 6)])
        self._add("SEQ_ENTRY1", 0x0344, [("sre", 0, 6), ("srx", 8, 6)])
        for i in range(SEQ_DEPTH):
            self._add(f"SEQ_TABLE{i}", self.seq_offset(i), [
                ("wait", 0, 8), ("mr_data", 8, 8), ("mr_addr", 16, 8), ("cmd", 24, 4),
                ("op", 28, 4, RW, OPS["END"])])

        # inline ecc
        self._add("ECC_CTRL", 0x0380, [("ecc_en", 0, 1, RW, 0), ("colhi_pos", 8, 6, RW, 3)],
                  static=True)
        self._add("ECC_FILL", 0x0384, [("fill_lines", 0, 4, RW, 4)], static=True)
        self._add("ECC_INIT", 0x0388, [("init_rows", 0, 19, RW, 1 << 18)], static=True)
        self._add("ECC_INJECT", 0x038C, [
            ("arm", 0, 1, RW, 0), ("two_bits", 1, 1, RW, 0), ("channel", 4, 2, RW, 0),
            ("bit_a", 8, 3, RW, 0), ("bit_b", 12, 3, RW, 0)])
        for c in range(self.num_channels):
            self._add(f"ECC_LOG_ADDR{c}", 0x03A0 + 8 * c, [
                ("col", 0, 6, RO), ("ba", 6, 2, RO), ("bg", 8, 2, RO), ("row", 10, 18, RO)])
            self._add(f"ECC_LOG_INFO{c}", 0x03A4 + 8 * c, [
                ("valid", 0, 1, W1C), ("overflow", 1, 1, RO), ("uncorrectable", 2, 1, RO),
                ("fill", 3, 1, RO), ("word", 4, 3, RO), ("syndrome", 8, 8, RO)])
            for name, ofs in ECC_COUNTER_WORDS:
                self._add(f"ECC_CNT{c}_{name[4:].upper()}", self.ecc_counter_offset(c, ofs),
                          [(name, 0, 32, RO)])

        # counters
        for c in range(self.num_channels):
            for name, ofs in COUNTER_WORDS:
                self._add(f"CNT{c}_{name.upper()}", self.counter_offset(c, ofs),
                          [(name, 0, 32, RO)])
            self._add(f"CNT{c}_OCC_PEAK", self.counter_offset(c, 0x30), [
                ("rdq_occ_peak", 0, 8, RO), ("wrq_occ_peak", 8, 8, RO)])
            self._add(f"CNT{c}_REFRESH_DEBT", self.counter_offset(c, 0x34), [
                ("refresh_debt", 0, 8, RO), ("refresh_debt_peak", 8, 8, RO)])

        # ecc logs and counters
        for c in range(self.num_channels if self.ecc_status else 0):
            self._add(f"ECC_LOG_ADDR{c}", 0x03A0 + 8 * c, [
                ("col", 0, 6, RO), ("ba", 6, 2, RO), ("bg", 8, 2, RO), ("row", 10, 18, RO)])
            self._add(f"ECC_LOG_INFO{c}", 0x03A4 + 8 * c, [
                ("valid", 0, 1, W1C), ("overflow", 1, 1, RO), ("uncorrectable", 2, 1, RO),
                ("fill", 3, 1, RO), ("word", 4, 3, RO), ("syndrome", 8, 8, RO)])
            for name, ofs in ECC_COUNTER_WORDS:
                self._add(f"ECC_CNT{c}_{name[4:].upper()}", self.ecc_counter_offset(c, ofs),
                          [(name, 0, 32, RO)])

    @staticmethod
    def tset_offset(point, word):
        return 0x0100 + 0x40 * point + 4 * word

    @staticmethod
    def seq_offset(index):
        return 0x0400 + 4 * index

    @staticmethod
    def counter_offset(channel, ofs=0):
        return 0x1000 + 0x100 * channel + ofs

    @staticmethod
    def ecc_counter_offset(channel, ofs=0):
        return 0x0800 + 0x20 * channel + ofs

    def timing_set_words(self, point, values):
        """(offset, word) pairs that program timing set `point` from a dict of field values.

        Fields missing from `values` keep their reset value.
        """
        words = []
        for w, layout in enumerate(TSET_LAYOUT):
            reg = self.registers[f"TSET{point}_{w}"]
            fields = {n: values.get(n, reset) for n, _, _, reset in layout}
            words.append((reg.offset, reg.pack(**fields)))
        return words

    @staticmethod
    def seq_instr(op, cmd="NOP", mr_addr=0, mr_data=0, wait=0):
        """Sequence table word; op and cmd are names of the OPS and CMDS tables."""
        return (OPS[op] << 28) | (CMDS[cmd] << 24) | (mr_addr << 16) | (mr_data << 8) | wait

    def counter_fields(self, channel, words):
        """Counter fields of one channel from a dict of register offset to read value."""
        values = {}
        for reg in self.registers.values():
            ecc_word = reg.name.startswith(f"ECC_CNT{channel}_") and reg.offset in words
            if reg.name.startswith(f"CNT{channel}_") or ecc_word:
                values.update(reg.unpack(words[reg.offset]))
        return values
