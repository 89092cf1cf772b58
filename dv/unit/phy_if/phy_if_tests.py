"""PHY interface and timing engine with a PHY that returns read data late.

The testbench plays the scheduler on slot 0 and the PHY behind the interface. Expected read
data, data-in-flight flags and the power-state ready bit are computed from the commands issued
and the cycles in which the PHY model returned their data, as the specification states them
(Ratio and data timing, Bank and device state, Sequence table).
"""

import json
import random
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge, Timer

ROOT = Path(__file__).resolve().parents[3]
SETS = json.loads((ROOT / "dv" / "tests" / "cases" / "timing_sets.json").read_text())["points"]

CMD_ACT, CMD_RD, CMD_WR, CMD_MRR = 1, 2, 3, 9
RATIO_CODE = {16: 0, 8: 1, 4: 2}
CYCLES_PER_PIECE = {16: 2, 8: 4, 4: 8}
OWNER_W = 3 + 6 + 6

# timing_set_t, first field in the most significant bits
FIELDS = [("t_rcd", 8), ("t_rp", 8), ("t_rpab", 8), ("t_ras", 8), ("t_rc", 8), ("t_rrd", 8),
          ("t_faw", 8), ("t_ccd_s", 8), ("t_ccd_l", 8), ("t_wtr_s", 8), ("t_wtr_l", 8),
          ("t_rtw", 8), ("t_wr", 8), ("t_rtp", 8), ("t_ppd", 8), ("t_rfcpb", 8), ("t_rfcab", 8),
          ("t_pbr2act", 8), ("t_pbr2pbr", 8), ("t_mrw", 8), ("t_mrr", 8), ("t_mrd", 8),
          ("t_xp", 8), ("t_cke", 8), ("t_xsr", 10), ("t_sr", 8), ("t_refi", 16), ("rl", 6),
          ("wl", 6), ("ratio", 2)]
SET_W = sum(width for _, width in FIELDS)


def pack_set(point):
    value = 0
    for name, width in FIELDS:
        field = RATIO_CODE[point[name]] if name == "ratio" else point[name]
        assert 0 <= field < (1 << width), name
        value = (value << width) | field
    return value


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.now = 0
        self.point = None
        self.delay = 0
        self.history = []
        self.reads = []
        self.fills = []
        self.write_last = -1
        self.read_last = -1
        self.write_starts = set()
        self.last_cmd = -10
        self.load_next = None
        self.piece_count = 0

    async def start(self):
        dut = self.dut
        dut.rst_ni.value = 0
        cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start(start_high=False))
        dut.tset_prog_i.value = sum(pack_set(p) << (SET_W * p["point"]) for p in SETS)
        self.idle_inputs()
        for _ in range(4):
            await RisingEdge(dut.clk_i)
        dut.rst_ni.value = 1

    def idle_inputs(self):
        dut = self.dut
        dut.tset_load_i.value = 0
        dut.tset_point_i.value = 0
        dut.cmd_valid_i.value = 0
        dut.cmd_i.value = 0
        dut.cmd_bg_i.value = 0
        dut.cmd_ba_i.value = 0
        dut.cmd_row_i.value = 0
        dut.cmd_col_i.value = 0
        dut.cmd_owner_i.value = 0
        dut.phy_rddata_valid_i.value = 0
        dut.phy_rddata_i.value = 0

    def ready(self, name, bank=None):
        """A command may issue when its ready bit was high two cycles ago and no command
        issued in the previous cycle, as the scheduler's registered masks allow."""
        if len(self.history) < 2 or self.last_cmd == self.now - 1:
            return False
        value = self.history[-2][name]
        return bool(value >> bank & 1) if bank is not None else bool(value)

    def set_ratio(self):
        return SETS[self.point]["ratio"]

    async def cycle(self, cmd=None, bank=0, row=0, col=0):
        dut = self.dut
        await RisingEdge(dut.clk_i)
        x = self.now
        self.idle_inputs()

        # load step, only in a cycle after one without data in flight
        if self.load_next is not None:
            dut.tset_load_i.value = 1
            dut.tset_point_i.value = self.load_next

        # command on slot 0
        if cmd is not None:
            ratio = self.set_ratio()
            n = CYCLES_PER_PIECE[ratio]
            point = SETS[self.point]
            dut.cmd_valid_i.value = 1
            dut.cmd_i.value = cmd
            dut.cmd_bg_i.value = bank >> 2
            dut.cmd_ba_i.value = bank & 3
            dut.cmd_row_i.value = row
            dut.cmd_col_i.value = col
            owner = self.rng.getrandbits(OWNER_W)
            dut.cmd_owner_i.value = owner
            self.last_cmd = x
            if cmd in (CMD_RD, CMD_MRR):
                first = x + point["rl"] + self.delay
                piece = self.rng.randbytes(64)
                self.reads.append(dict(first=first, n=n, ratio=ratio, piece=piece,
                                       owner=owner, mrr=cmd == CMD_MRR))
                self.read_last = max(self.read_last, first + n - 1)
            elif cmd == CMD_WR:
                self.write_starts.add(x + point["wl"])
                self.write_last = max(self.write_last, x + point["wl"] + n - 1)

        # phy returns read data in issue order
        for read in self.reads:
            k = x - read["first"]
            if 0 <= k < read["n"]:
                size = 64 // read["n"]
                lanes = int.from_bytes(read["piece"][size * k:size * (k + 1)], "little")
                junk = self.rng.getrandbits(256) >> (8 * size) << (8 * size)
                dut.phy_rddata_valid_i.value = 1
                dut.phy_rddata_i.value = lanes | junk
        await Timer(100, unit="ps")

        sample = {name: int(getattr(dut, name).value) for name in (
            "act_rdy_o", "rd_rdy_o", "wr_rdy_o", "mr_rdy_o", "power_rdy_o", "data_idle_o",
            "timing_idle_o", "rd_expect_o", "phy_idle_o", "rd_fill_valid_o", "mrr_valid_o",
            "wd_start_o")}
        self.history.append(sample)
        self.check(x, sample)
        if self.load_next is not None:
            self.point = self.load_next
            self.load_next = None
        self.now += 1

    def check(self, x, s):
        dut = self.dut
        where = f"cycle {x}"
        # data in flight from the command to the last data cycle, read data as received
        in_flight = self.read_last >= x or self.write_last >= x
        assert s["data_idle_o"] == int(not in_flight), \
            f"{where}: data idle {s['data_idle_o']}, reads to {self.read_last}, writes to " \
            f"{self.write_last}"
        assert s["timing_idle_o"] == s["data_idle_o"], f"{where}: timing idle"
        # PDE in x + 2 needs the last read data received by x - 1 and write data done by x + 1
        power_ok = self.read_last <= x - 1 and self.write_last <= x + 1
        assert s["power_rdy_o"] == int(power_ok), \
            f"{where}: power ready {s['power_rdy_o']}, reads to {self.read_last}, writes to " \
            f"{self.write_last}"
        assert s["wd_start_o"] == int(x in self.write_starts), f"{where}: write data start"

        # a piece is presented in the cycle of its last data, the mode-register value a
        # cycle later
        done = [r for r in self.reads if r["first"] + r["n"] - 1 == x]
        pieces = [r for r in done if not r["mrr"]]
        assert s["rd_fill_valid_o"] == len(pieces), f"{where}: read fill"
        if pieces:
            read = pieces[0]
            data = int(dut.rd_fill_data_o.value).to_bytes(64, "little")
            assert data == read["piece"], f"{where}: piece data at ratio {read['ratio']}"
            assert int(dut.rd_fill_owner_o.value) == read["owner"], f"{where}: owner"
            assert int(dut.rd_fill_error_o.value) == 0
            self.piece_count += 1
        mrr = [r for r in self.reads if r["mrr"] and r["first"] + r["n"] == x]
        assert s["mrr_valid_o"] == len(mrr), f"{where}: mode-register data"
        if mrr:
            assert int(dut.mrr_data_o.value) == mrr[0]["piece"][0], f"{where}: mode-register value"

    async def idle(self, count):
        for _ in range(count):
            await self.cycle()

    async def issue(self, cmd, name, bank=None, limit=200, **fields):
        for _ in range(limit):
            if self.ready(name, bank):
                await self.cycle(cmd, bank=bank or 0, **fields)
                return
            await self.cycle()
        raise AssertionError(f"cycle {self.now}: command {cmd} never ready")

    async def load(self, point):
        """Copy a programmed set as the load step does, in the first cycle that follows one
        without data in flight and without a command."""
        for _ in range(500):
            if self.history and self.history[-1]["data_idle_o"] and self.last_cmd < self.now - 1:
                self.load_next = point
                await self.cycle()
                await self.cycle()
                expect = SETS[point]
                dut = self.dut
                assert (int(dut.active_rl_o.value), int(dut.active_wl_o.value),
                        int(dut.active_ratio_o.value), int(dut.active_t_rcd_o.value)) == \
                    (expect["rl"], expect["wl"], RATIO_CODE[expect["ratio"]], expect["t_rcd"])
                return
            await self.cycle()
        raise AssertionError("data never idle")


@cocotb.test(timeout_time=500, timeout_unit="us")
async def phy_if_late_read_data(dut):
    """Reads, a write and a mode-register read at every point, with the PHY returning read data
    0 to 6 cycles after RL, and a new set loaded once no data is in flight."""
    bench = Bench(dut, 21)
    await bench.start()
    bench.point = 0
    await bench.idle(2)
    await bench.load(0)
    rounds = [(0, 2), (3, 1), (1, 6), (2, 0), (0, 4), (3, 3), (1, 0), (2, 5), (0, 1), (3, 6),
              (1, 2), (0, 0)]
    for bank, (point, delay) in enumerate(rounds):
        if point != bench.point:
            await bench.load(point)
        bench.delay = delay
        row = bench.rng.getrandbits(18)
        await bench.issue(CMD_ACT, "act_rdy_o", bank, row=row)
        await bench.issue(CMD_WR, "wr_rdy_o", bank, col=bench.rng.getrandbits(6))
        for _ in range(6):
            await bench.idle(bench.rng.choice([0, 0, 1, 3]))
            await bench.issue(CMD_RD, "rd_rdy_o", bank, col=bench.rng.getrandbits(6))
        await bench.issue(CMD_MRR, "mr_rdy_o")
        await bench.issue(CMD_RD, "rd_rdy_o", bank, col=bench.rng.getrandbits(6))
        # the next round starts while this one's read data is still arriving
        await bench.idle(bench.rng.randint(0, 12))
    await bench.idle(60)
    assert bench.piece_count == 7 * len(rounds), f"{bench.piece_count} pieces returned"
    assert bench.history[-1]["data_idle_o"] and bench.history[-1]["power_rdy_o"]
