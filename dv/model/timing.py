"""Timing sets of the operating points, in controller cycles of each point.

The project's sets live in tests/cases/timing_sets.json. Field names are the member names of
timing_set_t in ydm_pkg, except that ``ratio`` holds beats per cycle (16, 8 or 4) rather than
the ratio_e code.
"""

import json
from dataclasses import asdict, dataclass, fields
from pathlib import Path

from common.ydm_regmap import TSET_LAYOUT

CASES = Path(__file__).resolve().parents[1] / "tests" / "cases"
TIMING_SETS_JSON = CASES / "timing_sets.json"

RATIO_CODE = {16: 0, 8: 1, 4: 2}
RATIO_BEATS = {code: beats for beats, code in RATIO_CODE.items()}
PIECE_BYTES = 64
BEATS_PER_PIECE = 32

# project limits of the top point, at 480 MHz
TOP_POINT_LIMITS = {
    "t_rcd": (9, None), "t_rp": (9, None), "t_rrd": (3, None), "t_faw": (10, None),
    "t_ccd_l": (4, 4), "t_ccd_s": (2, 2), "t_rfcpb": (65, None), "t_refi": (None, 1900),
}


@dataclass(frozen=True)
class TimingSet:
    t_rcd: int
    t_rp: int
    t_rpab: int
    t_ras: int
    t_rc: int
    t_rrd: int
    t_faw: int
    t_ccd_s: int
    t_ccd_l: int
    t_wtr_s: int
    t_wtr_l: int
    t_rtw: int
    t_wr: int
    t_rtp: int
    t_ppd: int
    t_rfcpb: int
    t_rfcab: int
    t_pbr2act: int
    t_pbr2pbr: int
    t_mrw: int
    t_mrr: int
    t_mrd: int
    t_xp: int
    t_cke: int
    t_xsr: int
    t_sr: int
    t_refi: int
    rl: int
    wl: int
    ratio: int = 16

    @property
    def ratio_code(self):
        return RATIO_CODE[self.ratio]

    @property
    def n(self):
        """Cycles for which one piece occupies the data bus."""
        return BEATS_PER_PIECE // self.ratio

    @property
    def bytes_per_cycle(self):
        return PIECE_BYTES // self.n

    @property
    def ccd_l(self):
        return max(self.t_ccd_l, self.n)

    @property
    def ccd_s(self):
        return max(self.t_ccd_s, self.n)

    def words(self):
        """The eight TSET register words of this set."""
        values = asdict(self)
        values["ratio"] = self.ratio_code
        result = []
        for layout in TSET_LAYOUT:
            word = 0
            for name, lsb, width, _ in layout:
                word |= values[name] << lsb
            result.append(word)
        return result

    @classmethod
    def from_words(cls, words):
        values = {}
        for word, layout in zip(words, TSET_LAYOUT):
            for name, lsb, width, _ in layout:
                values[name] = (word >> lsb) & ((1 << width) - 1)
        values["ratio"] = RATIO_BEATS[values["ratio"]]
        return cls(**values)

    def problems(self, top=False):
        """Reasons why the set cannot be programmed or is not self-consistent."""
        found = []
        widths = {name: width for layout in TSET_LAYOUT for name, _, width, _ in layout}
        for f in fields(self):
            value = getattr(self, f.name)
            if f.name == "ratio":
                if value not in RATIO_CODE:
                    found.append(f"ratio {value} is not 16, 8 or 4")
                continue
            if not 0 < value < (1 << widths[f.name]):
                found.append(f"{f.name} = {value} does not fit {widths[f.name]} bits")
        if self.t_rc < self.t_ras + self.t_rp:
            found.append("t_rc is below t_ras + t_rp")
        if self.t_refi % 16:
            found.append("t_refi is not a multiple of 16")
        if self.t_pbr2pbr < self.t_pbr2act:
            found.append("t_pbr2pbr is below t_pbr2act")
        if self.t_faw < self.t_rrd:
            found.append("t_faw is below t_rrd")
        # read data and the next write's data must not meet on the bus
        if self.t_rtw + self.wl < self.rl + self.n:
            found.append("t_rtw + wl is below rl + n")
        if self.t_mrr < self.n:
            found.append("t_mrr is below the cycles of one piece")
        if top:
            for name, (low, high) in TOP_POINT_LIMITS.items():
                value = getattr(self, name)
                if (low is not None and value < low) or (high is not None and value > high):
                    found.append(f"{name} = {value} is outside the project limits")
        return found


def load_timing_sets(path=TIMING_SETS_JSON):
    """Timing sets of points 0 to 3, in point order."""
    data = json.loads(Path(path).read_text())
    sets = sorted(data["points"], key=lambda entry: entry["point"])
    names = {f.name for f in fields(TimingSet)}
    return [TimingSet(**{k: v for k, v in entry.items() if k in names}) for entry in sets]
