"""Bit layout of the package structs that the register and counter tests look into.

A packed struct puts its first member at the most significant end; element 0 of a packed
array is at the least significant end.
"""


class Array:
    def __init__(self, count, element):
        self.count = count
        self.element = element


class Struct:
    def __init__(self, *members):
        self.members = members

    @property
    def width(self):
        return sum(width_of(spec) for _, spec in self.members)


def width_of(spec):
    if isinstance(spec, int):
        return spec
    if isinstance(spec, Array):
        return spec.count * width_of(spec.element)
    return spec.width


def leaves(spec, path="", lsb=0):
    """Yield (path, lsb, width) for every scalar member of `spec` placed at bit `lsb`."""
    if isinstance(spec, int):
        yield path, lsb, spec
    elif isinstance(spec, Array):
        step = width_of(spec.element)
        for i in range(spec.count):
            yield from leaves(spec.element, f"{path}[{i}]", lsb + i * step)
    else:
        top = lsb + spec.width
        for name, member in spec.members:
            top -= width_of(member)
            yield from leaves(member, f"{path}.{name}" if path else name, top)


def unpack(spec, value):
    return {path: (value >> lsb) & ((1 << width) - 1) for path, lsb, width in leaves(spec)}


def pack(spec, fields):
    value = 0
    for path, lsb, width in leaves(spec):
        value |= (fields.get(path, 0) & ((1 << width) - 1)) << lsb
    return value


TIMING_SET = Struct(
    *[(n, 8) for n in (
        "t_rcd", "t_rp", "t_rpab", "t_ras", "t_rc", "t_rrd", "t_faw", "t_ccd_s", "t_ccd_l",
        "t_wtr_s", "t_wtr_l", "t_rtw", "t_wr", "t_rtp", "t_ppd", "t_rfcpb", "t_rfcab",
        "t_pbr2act", "t_pbr2pbr", "t_mrw", "t_mrr", "t_mrd", "t_xp", "t_cke")],
    ("t_xsr", 10), ("t_sr", 8), ("t_refi", 16), ("rl", 6), ("wl", 6), ("ratio", 2),
)

MAP_CFG = Struct(
    ("ecc_en", 1), ("colhi_pos", 6),
    ("chan_pos", Array(2, 6)), ("bg_pos", Array(2, 6)), ("ba_pos", Array(2, 6)),
    ("col_pos", 6), ("row_pos", 6), ("xor_en", 4), ("xor_pos", Array(4, 6)),
    ("mem_size_mb", 21),
)

SCHED_CFG = Struct(
    ("wr_high_wm", 7), ("wr_low_wm", 7), ("min_batch", 6), ("age_cap", 12), ("page_policy", 2),
    ("page_timeout", 8), ("page_timeout_min", 8), ("page_timeout_max", 8), ("fast_act_en", 1),
)

REFRESH_CFG = Struct(
    ("enable", 1), ("per_bank", 1), ("postpone_limit", 6), ("pullin_limit", 4),
    ("fallback_cycles", 16), ("paydown_threshold", 6), ("temp_enable", 1),
    ("temp_interval", 24), ("temp_mr_addr", 8), ("temp_mask", 8), ("temp_shift", 3),
    ("derate", Array(8, 3)), ("cal_enable", 1), ("cal_interval", 24), ("cal_seq_entry", 6),
)

POWER_CFG = Struct(("pd_enable", 1), ("pd_idle", 16), ("sr_enable", 1), ("sr_idle", 20))

PHY_CFG = Struct(("upd_window", 12), ("lock_timeout", 16))

PORT_CFG = Struct(("interleave_dis", 1), ("rb_quota", 7), ("age_limit", 8))

ECC_INJECT = Struct(("arm", 1), ("two_bits", 1), ("channel", 2), ("bit_a", 3), ("bit_b", 3))

ECC_CFG = Struct(("fill_lines", 4), ("init_rows", 19), ("inject", ECC_INJECT))

CFG = Struct(
    ("tset", Array(4, TIMING_SET)), ("map", MAP_CFG), ("sched", SCHED_CFG),
    ("refresh", REFRESH_CFG), ("power", POWER_CFG), ("phy", PHY_CFG),
    ("port", Array(6, PORT_CFG)), ("seq_entry", Array(6, 6)), ("ecc", ECC_CFG),
)

CHAN_COUNTERS = Struct(
    *[(n, 32) for n in (
        "cycles", "busy", "row_hits", "row_misses", "turnarounds", "rd_cas", "wr_cas", "acts",
        "refreshes", "updates", "rdq_occ_acc", "wrq_occ_acc")],
    ("rdq_occ_peak", 8), ("wrq_occ_peak", 8), ("refresh_debt", 8), ("refresh_debt_peak", 8),
)

ECC_COUNTERS = Struct(
    *[(n, 32) for n in ("corrected", "uncorrectable", "check_rds", "cache_hits", "check_wrs")],
)

ECC_LOG = Struct(
    ("row", 18), ("bg", 2), ("ba", 2), ("col", 6), ("word", 3), ("syndrome", 8),
    ("uncorrectable", 1), ("fill", 1),
)

CHAN_STATUS = Struct(
    ("point", 2), ("power", 2), ("seq_busy", 1), ("init_done", 1), ("switch_ignored", 1),
    ("rdq_empty", 1), ("wrq_empty", 1), ("ref_limit_low", 1),
)

PHY_CMD = Struct(
    ("valid", 1), ("cmd", 4), ("bg", 2), ("ba", 2), ("row", 18), ("col", 6), ("mr_addr", 8),
    ("mr_data", 8),
)

SLOT_CMD = Struct(("cmd", PHY_CMD), ("owner", Struct(("port", 3), ("ptag", 6), ("line", 6))),
                  ("slot", 6))

SEQ_ENTRY_NAMES = ["init", "switch", "pde", "pdx", "sre", "srx"]
