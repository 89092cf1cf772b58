"""Sequencer and coordinator testbench with a PHY handshake model.

The checker walks the programmed microcode with the documented timing of each
instruction (one cycle plus its wait, handshakes until their response) and
compares every observable output of the sequencer at the cycle it expects it.
"""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge, Timer
from seq_program import (CMD_MRW, CMD_PREA, CMD_REFAB, HOLD_SWITCH_SEQ, OP_BLOCK, OP_CMD,
                         OP_DRAIN, OP_END, OP_FREQ, OP_HOLD, OP_JOIN, OP_LOAD, OP_PHYINIT,
                         OP_POWER, OP_PREA, OP_REFAB, OP_RELEASE, OP_WAIT, OP_WAIT_T, PWR_ACTIVE,
                         PWR_PD, PWR_SR, SEQ_INIT, SEQ_PDE, SEQ_PDX, SEQ_SRE, SEQ_SRX, SEQ_SWITCH,
                         SWITCH_SEQ, WT_CKE, WT_MRW, WT_RPAB, WT_SR, WT_XP, WT_XSR, Program,
                         instr)

NUM_CHANNELS = 2
NUM_PORTS = 2

# timing used by the test program
POINT_RATIO = [0, 0, 1, 2]
POINT_T_MRW = [10, 8, 6, 4]
T_RPAB = 7
T_XP = 5
T_CKE = 4
T_XSR = 300
T_SR = 12
PAYDOWN = 3
LOCK_CYCLES = 40
INIT_CYCLES = 25
WATCHDOG = 20000


def wait_param(index, point):
    return {WT_MRW: POINT_T_MRW[point], WT_RPAB: T_RPAB, WT_XP: T_XP, WT_CKE: T_CKE,
            WT_XSR: T_XSR, WT_SR: T_SR}.get(index, 0)


class Bench:
    def __init__(self, dut, seed, program=None):
        self.dut = dut
        self.rng = random.Random(seed)
        self.program = program or Program()
        self.now = 0
        self.trace = [[] for _ in range(NUM_CHANNELS)]
        self.glob = []
        self.chan_idle = [1] * NUM_CHANNELS
        self.req_pending = [0] * NUM_CHANNELS
        self.debt = [0] * NUM_CHANNELS
        self.maint_req = [0] * NUM_CHANNELS
        self.maint_due = [0] * NUM_CHANNELS
        self.limit = [0] * NUM_CHANNELS
        self.upd_pending = [0] * NUM_CHANNELS
        self.upd_hold = [0] * NUM_CHANNELS
        self.port_idle = (1 << NUM_PORTS) - 1
        self.gnt_wait = [None] * NUM_CHANNELS
        self.ack = [0] * NUM_CHANNELS
        self.freq_count = [0] * NUM_CHANNELS
        self.done = [0] * NUM_CHANNELS
        self.init_count = [0] * NUM_CHANNELS
        self.busy_after_gnt = [0] * NUM_CHANNELS
        # cycles, from the next one, in which read or write data is still in flight
        self.data_busy = [0] * NUM_CHANNELS
        self.load_waits = []
        self.active_point = [0] * NUM_CHANNELS
        # the device takes commands only after the first PHY initialization handshake
        self.phy_ready = [False] * NUM_CHANNELS
        self.pulses = {}

    async def start(self, pd=(0, 0), sr=(0, 0)):
        dut = self.dut
        dut.rst_ni.value = 0
        cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start(start_high=False))
        dut.seq_table_i.value = sum(w << (32 * i) for i, w in enumerate(self.program.words))
        dut.seq_entry_pc_i.value = sum(pc << (6 * i) for i, pc in enumerate(self.program.entry))
        dut.pd_enable_i.value, dut.pd_idle_i.value = pd
        dut.sr_enable_i.value, dut.sr_idle_i.value = sr
        dut.paydown_threshold_i.value = PAYDOWN
        dut.point_ratio_i.value = sum(r << (2 * i) for i, r in enumerate(POINT_RATIO))
        dut.point_t_mrw_i.value = sum(t << (8 * i) for i, t in enumerate(POINT_T_MRW))
        dut.t_rpab_i.value = T_RPAB
        dut.t_xp_i.value = T_XP
        dut.t_cke_i.value = T_CKE
        dut.t_xsr_i.value = T_XSR
        dut.t_sr_i.value = T_SR
        dut.init_req_i.value = 0
        dut.switch_req_i.value = 0
        dut.switch_point_i.value = 0
        dut.drain_req_i.value = 0
        self.drive()
        dut.rst_ni.value = 0
        for _ in range(4):
            await RisingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        await RisingEdge(dut.clk_i)

    def vec(self, values, width=1):
        return sum(v << (width * i) for i, v in enumerate(values))

    def drive(self, gnt=None):
        dut = self.dut
        dut.chan_idle_i.value = self.vec(self.chan_idle)
        dut.req_pending_i.value = self.vec(self.req_pending)
        dut.refresh_debt_i.value = self.vec(self.debt, 8)
        dut.maint_req_i.value = self.vec(self.maint_req)
        dut.maint_due_i.value = self.vec(self.maint_due)
        dut.refresh_limit_i.value = self.vec(self.limit)
        dut.upd_pending_i.value = self.vec(self.upd_pending)
        dut.upd_hold_i.value = self.vec(self.upd_hold)
        dut.timing_idle_i.value = self.vec([int(b == 0 and d == 0) for b, d in
                                            zip(self.busy_after_gnt, self.data_busy)])
        dut.data_idle_i.value = self.vec([int(d == 0) for d in self.data_busy])
        dut.cmd_gnt_i.value = self.vec(gnt or [0] * NUM_CHANNELS)
        dut.phy_freq_ack_i.value = self.vec(self.ack)
        dut.phy_init_done_i.value = self.vec(self.done)
        dut.port_idle_i.value = self.port_idle

    def field(self, name, c, width=1):
        return (int(getattr(self.dut, name).value) >> (width * c)) & ((1 << width) - 1)

    async def cycle(self):
        dut = self.dut
        await RisingEdge(dut.clk_i)
        await Timer(100, unit="ps")
        now = self.now
        assert now < WATCHDOG, "watchdog"

        # coordinator pulses requested for this cycle
        for name in ("init_req_i", "switch_req_i", "drain_req_i"):
            getattr(dut, name).value = int(self.pulses.get(name) == now)
        if "switch_point" in self.pulses:
            dut.switch_point_i.value = self.pulses["switch_point"]

        gnt = [0] * NUM_CHANNELS
        rows = []
        for c in range(NUM_CHANNELS):
            row = dict(
                busy=self.field("busy_o", c), own=self.field("bus_own_o", c),
                init_own=self.field("init_own_o", c),
                join=self.field("join_o", c), open=self.field("refresh_open_o", c),
                cmd_req=self.field("cmd_req_o", c),
                cmd=self.field("cmd_o", c, 4), addr=self.field("cmd_mr_addr_o", c, 8),
                data=self.field("cmd_mr_data_o", c, 8), block=self.field("intake_block_o", c),
                hold=self.field("sched_hold_o", c), drain=self.field("sched_drain_o", c),
                load=self.field("tset_load_o", c), load_point=self.field("tset_point_o", c, 2),
                power=self.field("power_o", c, 2), freq=self.field("phy_freq_req_o", c),
                freq_point=self.field("phy_freq_point_o", c, 2),
                freq_ratio=self.field("phy_freq_ratio_o", c, 2),
                init=self.field("phy_init_start_o", c), point=self.field("status_point_o", c, 2),
                init_done=self.field("status_init_done_o", c),
                ignored=self.field("status_ignored_o", c), pd_wait=self.field("pd_wait_o", c))

            # scheduler grants the sequencer command after a random delay
            if row["cmd_req"]:
                if self.gnt_wait[c] is None:
                    self.gnt_wait[c] = self.rng.randint(0, 3)
                if self.gnt_wait[c] == 0:
                    gnt[c] = 1
                    self.gnt_wait[c] = None
                    self.busy_after_gnt[c] = 3
                else:
                    self.gnt_wait[c] -= 1
            else:
                assert self.gnt_wait[c] is None, f"cycle {now}: channel {c} withdrew its command"

            # phy frequency and init handshakes, four-phase
            if row["freq"]:
                self.freq_count[c] += 1
                self.ack[c] = int(self.freq_count[c] >= LOCK_CYCLES)
            else:
                self.freq_count[c] = 0
                self.ack[c] = 0
            if row["init"]:
                self.init_count[c] += 1
                self.done[c] = int(self.init_count[c] >= INIT_CYCLES)
            else:
                self.init_count[c] = 0
                self.done[c] = 0
            if self.busy_after_gnt[c] and not gnt[c]:
                self.busy_after_gnt[c] -= 1
            rows.append(row)

        self.drive(gnt)
        await Timer(100, unit="ps")
        glob = dict(cfg=int(dut.cfg_state_o.value), switch_busy=int(dut.switch_busy_o.value),
                    ignored=int(dut.switch_ignored_o.value), cur_point=int(dut.cur_point_o.value),
                    release=int(dut.join_release_o.value))
        for c in range(NUM_CHANNELS):
            row = rows[c]
            # the load follows the data input of its own cycle
            row.update(load=self.field("tset_load_o", c),
                       load_point=self.field("tset_point_o", c, 2))
            row.update(gnt=gnt[c], ack=self.ack[c], done=self.done[c],
                       chan_idle=self.chan_idle[c], debt=self.debt[c],
                       timing_idle=int(self.busy_after_gnt[c] == 0 and self.data_busy[c] == 0),
                       data_idle=int(self.data_busy[c] == 0), release=glob["release"],
                       req_pending=self.req_pending[c], maint_req=self.maint_req[c],
                       maint_due=self.maint_due[c], limit=self.limit[c],
                       upd=self.upd_pending[c], upd_hold=self.upd_hold[c])
            self.trace[c].append(row)
            if self.data_busy[c]:
                self.data_busy[c] -= 1
        self.glob.append(glob)
        self.now += 1

    async def run(self, count):
        for _ in range(count):
            await self.cycle()

    async def run_until(self, predicate, limit=5000):
        for _ in range(limit):
            await self.cycle()
            if predicate():
                return
        raise AssertionError(f"cycle {self.now}: condition not reached")

    # ---- reference walk of one sequence ----
    def check_sequence(self, c, entry, exec_cycle, point):
        """Walk the sequence from its first execute cycle and return the OP_END cycle."""
        trace = self.trace[c]
        seq = self.program.seqs[entry]
        e = exec_cycle
        label = f"channel {c} sequence {entry}"
        # cycles in which the refresh engine may issue refreshes that fall due
        open_cycles = set()

        def first(start, cond):
            for t in range(start, len(trace)):
                if cond(trace[t]):
                    return t
            raise AssertionError(f"{label}: trace ends at {len(trace)} before a response after {start}")

        for index, i in enumerate(seq):
            op = i["op"]
            where = f"{label} instruction {index} op {op} at cycle {e}"
            if os.environ.get("SEQ_DEBUG"):
                self.dut._log.info("%s: %s", where, [(t, trace[t]["cmd_req"], trace[t]["gnt"], trace[t]["busy"]) for t in range(e, min(e + 12, len(trace)))])
            assert trace[e]["busy"], f"{where}: not busy"
            is_cmd = op in (OP_CMD, OP_PREA, OP_REFAB)
            if not is_cmd:
                assert not trace[e]["cmd_req"], f"{where}: unexpected command request"
            if op not in (OP_DRAIN, OP_HOLD):
                assert trace[e]["own"], f"{where}: bus not owned"
            if op != OP_LOAD:
                assert not trace[e]["load"], f"{where}: unexpected load"
            wait = i["wait"]
            quiet_from = e + 1
            if is_cmd and not self.phy_ready[c]:
                # skipped without a request, in the time of a command granted at once
                end = e + 1 + wait
                quiet_from = e
            elif is_cmd:
                cmd = {OP_PREA: CMD_PREA, OP_REFAB: CMD_REFAB}.get(op, i["cmd"])
                g = first(e, lambda r: r["gnt"])
                for t in range(e, g + 1):
                    r = trace[t]
                    assert r["cmd_req"] and r["cmd"] == cmd, f"{where}: request at {t}"
                    assert (r["addr"], r["data"]) == (i["mr_addr"], i["mr_data"]), f"{where}: fields"
                assert not trace[g + 1]["cmd_req"], f"{where}: second command without a gap"
                end = g + 1 + wait
                quiet_from = g + 1
            elif op == OP_WAIT:
                end = e + wait
            elif op == OP_WAIT_T:
                end = e + wait + wait_param(i["mr_data"], self.active_point[c])
            elif op in (OP_BLOCK, OP_RELEASE):
                assert trace[e + 1]["block"] == int(op == OP_BLOCK), f"{where}: intake block"
                if op == OP_RELEASE:
                    assert not trace[e + 1]["hold"], f"{where}: hold kept"
                end = e + wait
            elif op in (OP_DRAIN, OP_HOLD):
                # the drain ends once the queues are empty and the hold after its own cycle,
                # whatever the refresh debt
                done = first(e, lambda r: r["chan_idle"]) if op == OP_DRAIN else e
                key = "drain" if op == OP_DRAIN else "hold"
                for t in range(e, done + 1):
                    assert trace[t][key], f"{where}: {key} low at {t}"
                    assert not trace[t]["own"], f"{where}: bus owned while waiting at {t}"
                if op == OP_DRAIN:
                    assert not trace[done + 1]["drain"], f"{where}: drain kept after {done}"
                end = done + wait
            elif op == OP_FREQ:
                raise_at = first(e, lambda r: not r["ack"] and r["timing_idle"] and not r["limit"])
                if entry == SEQ_SWITCH:
                    # the window follows the limit input held from the cycle before
                    open_cycles.update(t for t in range(e, raise_at + 1) if trace[t - 1]["limit"])
                assert not trace[raise_at]["freq"], f"{where}: early frequency request"
                r = trace[raise_at + 1]
                assert r["freq"], f"{where}: no frequency request at {raise_at + 1}"
                assert r["freq_point"] == point, f"{where}: frequency point"
                assert r["freq_ratio"] == POINT_RATIO[self.active_point[c]], f"{where}: ratio"
                acked = first(raise_at + 1, lambda r: r["ack"])
                for t in range(raise_at + 1, acked + 1):
                    assert trace[t]["freq"], f"{where}: request dropped at {t}"
                assert not trace[acked + 1]["freq"], f"{where}: request held after acknowledge"
                end = acked + wait
            elif op == OP_PHYINIT:
                raise_at = first(e, lambda r: not r["done"])
                assert trace[raise_at + 1]["init"], f"{where}: no init start"
                finished = first(raise_at + 1, lambda r: r["done"])
                assert not trace[finished + 1]["init"], f"{where}: init start held"
                for t in range(raise_at + 1, finished + 1):
                    r = trace[t]
                    assert (r["freq_point"], r["freq_ratio"]) == \
                        (point, POINT_RATIO[self.active_point[c]]), f"{where}: init target at {t}"
                self.phy_ready[c] = True
                end = finished + wait
            elif op == OP_LOAD:
                # the set is copied in the first cycle without data in flight
                loaded = first(e, lambda r: r["data_idle"])
                for t in range(e, loaded + 1):
                    assert trace[t]["load"] == int(t == loaded), \
                        f"{where}: load {trace[t]['load']} at {t}, data idle from {loaded}"
                    assert trace[t]["point"] == trace[e]["point"], f"{where}: early point at {t}"
                assert trace[loaded]["load_point"] == point, f"{where}: load point"
                assert trace[loaded + 1]["point"] == point, f"{where}: status point"
                self.load_waits.append(loaded - e)
                self.active_point[c] = point
                quiet_from = loaded + 1
                end = loaded + wait
            elif op == OP_POWER:
                assert trace[e + 1]["power"] == i["mr_data"], f"{where}: power state"
                end = e + wait
            elif op == OP_JOIN:
                released = first(e, lambda r: r["release"])
                for t in range(e, released + 1):
                    assert trace[t]["join"], f"{where}: join low at {t}"
                if entry == SEQ_SWITCH:
                    open_cycles.update(range(e, released + 1))
                assert not trace[released + 1]["join"], f"{where}: join held"
                end = released + wait
            elif op == OP_END:
                for t in range(exec_cycle, e + 1):
                    assert trace[t]["open"] == int(t in open_cycles), \
                        f"{label}: refresh window {trace[t]['open']} at {t}"
                    # precharges are held while an initialization owns the bus
                    assert trace[t]["init_own"] == int(trace[t]["own"] and entry == SEQ_INIT), \
                        f"{label}: initialization ownership {trace[t]['init_own']} at {t}"
                return e
            else:
                end = e + wait
            # no action of this instruction repeats in its wait cycles
            for t in range(quiet_from, end + 1):
                assert not trace[t]["cmd_req"] and not trace[t]["load"], f"{where}: action at {t}"
            e = end + 1
        raise AssertionError(f"{label}: no OP_END")

    def busy_rise(self, c, after):
        for t in range(after, len(self.trace[c])):
            if self.trace[c][t]["busy"] and (t == 0 or not self.trace[c][t - 1]["busy"]):
                return t
        raise AssertionError(f"channel {c}: no sequence after {after}")

    def ignored_pulses(self, after):
        return [t for t in range(after, len(self.glob)) if self.glob[t]["ignored"]]

    def pulse(self, name, at, point=None):
        self.pulses[name] = at
        if point is not None:
            self.pulses["switch_point"] = point

    async def init(self, switch_after=None):
        start = self.now
        self.pulse("init_req_i", start)
        if switch_after is not None:
            self.pulse("switch_req_i", start + switch_after, point=2)
        await self.run_until(lambda: not self.glob[-1]["cfg"], 3000)
        if switch_after is not None:
            # a switch requested while initialization runs is ignored and starts nothing
            at = start + switch_after
            assert self.trace[0][at]["busy"], "switch request not inside initialization"
            assert self.ignored_pulses(start) == [at], "switch during initialization"
            assert not any(self.glob[t]["switch_busy"] for t in range(start, self.now))
            assert not any(self.trace[c][t]["ignored"] for c in range(NUM_CHANNELS)
                           for t in range(start, self.now)), "channel flagged the request"
        ends = []
        for c in range(NUM_CHANNELS):
            assert self.busy_rise(c, start) == start + 2, f"channel {c}: init start latency"
            ends.append(self.check_sequence(c, SEQ_INIT, start + 4, 0))
            assert self.trace[c][ends[c] + 1]["busy"] == 0
        # the configuration state ends once the last channel has finished
        cfg_fall = next(t for t in range(start, len(self.glob)) if not self.glob[t]["cfg"])
        assert cfg_fall == max(ends) + 2, f"configuration state left at {cfg_fall}, ends {ends}"
        assert all(self.glob[t]["cfg"] for t in range(start, cfg_fall))
        await self.run(2)
        for c in range(NUM_CHANNELS):
            assert self.trace[c][-1]["init_done"] and self.trace[c][-1]["point"] == 0
        return ends


@cocotb.test(timeout_time=200, timeout_unit="us")
async def seq_init_and_switch(dut):
    """Initialization, then switches that drain under refresh debt, and ignored requests."""
    bench = Bench(dut, 3)
    await bench.start()
    await bench.run(5)
    assert bench.glob[-1]["cfg"] == 1, "controller must start in the configuration state"

    # a switch in the configuration state is ignored
    at = bench.now + 1
    bench.pulse("switch_req_i", at, point=1)
    await bench.run(4)
    assert bench.ignored_pulses(at - 1) == [at] and bench.glob[-1]["switch_busy"] == 0
    assert not any(bench.trace[c][-1]["busy"] for c in range(NUM_CHANNELS))

    await bench.init(switch_after=40)

    rng = random.Random(5)
    for point in (2, 3, 1, 0):
        # queues still busy and debt above PAYDOWN_THRESHOLD when the switch arrives
        for c in range(NUM_CHANNELS):
            bench.chan_idle[c] = 0
            bench.debt[c] = PAYDOWN + 4
        start = bench.now + 1
        bench.pulse("switch_req_i", start, point=point)
        await bench.run(3)
        # a second request during the switch is ignored
        again = bench.now
        bench.pulse("switch_req_i", again, point=(point + 1) % 4)
        await bench.run(2)
        assert bench.ignored_pulses(start - 1) == [again], "switch during a switch not flagged"
        for c in range(NUM_CHANNELS):
            await bench.run(rng.randint(5, 60))
            bench.chan_idle[c] = 1
            await bench.run(rng.randint(0, 30))
            bench.debt[c] = rng.randint(0, PAYDOWN)
        assert all(bench.trace[c][-1]["block"] for c in range(NUM_CHANNELS))
        await bench.run_until(lambda: not bench.glob[-1]["switch_busy"], 2000)
        await bench.run(3)
        assert bench.glob[-1]["cur_point"] == point
        ends = []
        for c in range(NUM_CHANNELS):
            end = bench.check_sequence(c, SEQ_SWITCH, start + 4, point)
            ends.append(end)
            assert bench.trace[c][end + 1]["busy"] == 0
            assert bench.trace[c][-1]["point"] == point
            # the ignored request started nothing on any channel
            assert bench.busy_rise(c, start) == start + 2
            assert all(bench.trace[c][t]["busy"] for t in range(start + 2, end + 1))
        switch_end = max(ends)
        busy_span = [t for t in range(start, bench.now) if bench.glob[t]["switch_busy"]]
        assert busy_span[0] == start + 1 and busy_span[-1] == switch_end + 1
        await bench.run(10)
        assert bench.ignored_pulses(start - 1) == [again]

    # init requests outside the configuration state do nothing
    bench.pulse("init_req_i", bench.now + 1)
    await bench.run(10)
    assert not any(bench.trace[c][-1]["busy"] for c in range(NUM_CHANNELS))


@cocotb.test(timeout_time=200, timeout_unit="us")
async def seq_hold_switch(dut):
    """A switch that holds the queues. OP_HOLD takes its cycle and its wait and does not wait
    for the refresh debt, which stays above PAYDOWN_THRESHOLD throughout, and the queues stay
    held until OP_RELEASE."""
    bench = Bench(dut, 4, Program(HOLD_SWITCH_SEQ))
    await bench.start()
    await bench.init()
    for c in range(NUM_CHANNELS):
        bench.chan_idle[c] = 0
        bench.debt[c] = 20
    start = bench.now + 1
    bench.pulse("switch_req_i", start, point=2)
    await bench.run(3)
    await bench.run_until(lambda: not bench.glob[-1]["switch_busy"], 400)
    await bench.run(3)
    for c in range(NUM_CHANNELS):
        end = bench.check_sequence(c, SEQ_SWITCH, start + 4, 2)
        trace = bench.trace[c]
        release = next(t for t in range(start + 4, end) if trace[t + 1]["hold"]
                       and not trace[t + 2]["hold"])
        assert all(trace[t]["hold"] for t in range(start + 5, release + 2)), \
            f"channel {c}: queues not held up to the release"
        assert not bench.trace[c][-1]["hold"] and not bench.trace[c][-1]["block"]
    assert bench.glob[-1]["cur_point"] == 2


@cocotb.test(timeout_time=200, timeout_unit="us")
@cocotb.parametrize(debt=[PAYDOWN + 1, 40])
async def seq_drain_ends_with_queues_empty(dut, debt):
    """The drain of a switch ends in the cycle in which the queues are empty, with the refresh
    debt still above PAYDOWN_THRESHOLD, and the switch goes on to its end at that debt."""
    bench = Bench(dut, 11)
    await bench.start()
    await bench.init()
    for c in range(NUM_CHANNELS):
        bench.chan_idle[c] = 0
        bench.debt[c] = debt
    start = bench.now + 1
    bench.pulse("switch_req_i", start, point=3)
    await bench.run(40)
    bench.chan_idle[0] = 1
    await bench.run(25)
    bench.chan_idle[1] = 1
    await bench.run_until(lambda: not bench.glob[-1]["switch_busy"], 400)
    await bench.run(3)
    for c in range(NUM_CHANNELS):
        trace = bench.trace[c]
        bench.check_sequence(c, SEQ_SWITCH, start + 4, 3)
        idle = next(t for t in range(start, bench.now) if trace[t]["chan_idle"])
        assert trace[idle]["drain"] and not trace[idle + 1]["drain"], \
            f"channel {c}: drain not ended in the cycle the queues emptied ({idle})"
    assert bench.glob[-1]["cur_point"] == 3


def power_steps(trace):
    """Cycles of the sequences that move between active and power-down."""
    step = [False] * len(trace)
    t = 1
    while t < len(trace):
        if trace[t]["busy"] and not trace[t - 1]["busy"]:
            end = t
            while end < len(trace) and trace[end]["busy"]:
                end += 1
            if end < len(trace):
                moves = {trace[t - 1]["power"], trace[end]["power"]}
                if moves == {PWR_ACTIVE, PWR_PD}:
                    step[t:end] = [True] * (end - t)
            t = end
        t += 1
    return step


def idle_launch(trace, begin, threshold, power_down=False):
    """First cycle at which the channel has been idle for `threshold` cycles. Power-down
    entry also waits for the timing engine to be idle, so that no refresh is in progress."""
    # power-down entry and exit do not restart the idle count
    step = power_steps(trace)
    # idle time counts from the end of the last other sequence before `begin`
    while begin > 0 and (not trace[begin - 1]["busy"] or step[begin - 1]):
        begin -= 1
    count = 0
    for t in range(begin, len(trace)):
        r = trace[t]
        idle = (r["init_done"] and (not r["busy"] or step[t]) and r["chan_idle"]
                and not r["req_pending"] and not r["upd"] and not r["upd_hold"])
        if count >= threshold and idle and not r["busy"] and not r["maint_req"] \
                and (r["timing_idle"] or not power_down):
            return t
        count = count + 1 if idle else 0
    raise AssertionError("idle timer never expired")


@cocotb.test(timeout_time=200, timeout_unit="us")
async def seq_power_down_and_self_refresh(dut):
    """Idle timers, wake conditions and a switch that meets power-down."""
    pd_idle, sr_idle = 60, 400
    bench = Bench(dut, 6)
    await bench.start(pd=(1, pd_idle), sr=(1, sr_idle))
    # channel 1 stays busy with traffic so only channel 0 powers down
    bench.chan_idle[1] = 0
    ends = await bench.init()
    trace = bench.trace[0]

    # power-down after pd_idle idle cycles
    await bench.run_until(lambda: trace[-1]["power"] == PWR_PD and not trace[-1]["busy"], 400)
    launch = idle_launch(trace, ends[0] + 1, pd_idle, power_down=True)
    pde_end = bench.check_sequence(0, SEQ_PDE, launch + 2, 0)
    assert bench.busy_rise(0, ends[0] + 1) == launch + 1

    # a request at a port wakes it
    await bench.run(20)
    bench.req_pending[0] = 1
    wake = bench.now
    await bench.run_until(lambda: trace[-1]["power"] == PWR_ACTIVE, 200)
    assert bench.busy_rise(0, pde_end + 1) == wake + 1
    bench.check_sequence(0, SEQ_PDX, wake + 2, 0)
    bench.req_pending[0] = 0
    await bench.run(5)

    # a refresh request below the limit holds power-down entry, which waits for it
    resume = bench.now
    bench.maint_req[0] = 1
    await bench.run(pd_idle + 40)
    assert all(r["power"] == PWR_ACTIVE and not r["busy"] for r in trace[resume:])
    assert not any(r["pd_wait"] for r in trace[resume:resume + pd_idle - 10])
    assert all(r["pd_wait"] for r in trace[resume + pd_idle + 5:])

    # the idle time has long expired, so entry follows the drop at once
    bench.maint_req[0] = 0
    drop = bench.now
    await bench.run_until(lambda: trace[-1]["power"] == PWR_PD and not trace[-1]["busy"], 400)
    assert bench.busy_rise(0, drop) == drop + 1
    bench.check_sequence(0, SEQ_PDE, drop + 2, 0)
    assert not any(r["pd_wait"] for r in trace[drop + 1:])

    # power-down again, then a maintenance request wakes it
    resume = bench.now
    await bench.run_until(lambda: trace[-1]["power"] == PWR_PD and not trace[-1]["busy"], 400)
    bench.maint_req[0] = 1
    wake = bench.now
    await bench.run_until(lambda: trace[-1]["power"] == PWR_ACTIVE, 200)
    bench.check_sequence(0, SEQ_PDX, wake + 2, 0)
    bench.maint_req[0] = 0
    await bench.run(3)

    # power-down, then self-refresh through a power-down exit once sr_idle is reached
    resume = bench.now
    await bench.run_until(lambda: trace[-1]["power"] == PWR_SR and not trace[-1]["busy"], 2000)
    launch = idle_launch(trace, resume, pd_idle, power_down=True)
    pde_end = bench.check_sequence(0, SEQ_PDE, launch + 2, 0)
    sr_launch = idle_launch(trace, resume, sr_idle)
    pdx_end = bench.check_sequence(0, SEQ_PDX, sr_launch + 2, 0)
    sre_end = bench.check_sequence(0, SEQ_SRE, pdx_end + 3, 0)
    assert all(trace[t]["busy"] for t in range(sr_launch + 1, pdx_end + 1))

    # a phy update request in self-refresh wakes it, a port request does too
    await bench.run(50)
    assert trace[-1]["power"] == PWR_SR
    bench.upd_pending[0] = 1
    wake = bench.now
    await bench.run_until(lambda: trace[-1]["power"] == PWR_ACTIVE and not trace[-1]["busy"], 1000)
    assert bench.busy_rise(0, sre_end + 1) == wake + 1
    bench.check_sequence(0, SEQ_SRX, wake + 2, 0)
    await bench.run(2 * sr_idle)
    assert trace[-1]["power"] == PWR_ACTIVE, "power-down entered while an update is pending"
    bench.upd_pending[0] = 0

    # a switch while channel 0 is in power-down runs the exit first, then the switch
    await bench.run_until(lambda: trace[-1]["power"] == PWR_PD and not trace[-1]["busy"], 400)
    bench.chan_idle[1] = 1
    start = bench.now + 1
    bench.pulse("switch_req_i", start, point=3)
    await bench.run(3)
    assert bench.glob[-1]["switch_busy"]
    await bench.run_until(lambda: not bench.glob[-1]["switch_busy"], 3000)
    await bench.run(3)
    pdx_end = bench.check_sequence(0, SEQ_PDX, start + 4, 0)
    sw_end = bench.check_sequence(0, SEQ_SWITCH, pdx_end + 3, 3)
    assert all(trace[t]["busy"] for t in range(start + 2, sw_end + 1)), "busy dropped between"
    bench.check_sequence(1, SEQ_SWITCH, start + 4, 3)
    assert bench.glob[-1]["cur_point"] == 3
    assert bench.ignored_pulses(0) == []


@cocotb.test(timeout_time=200, timeout_unit="us")
async def seq_drain_to_configuration(dut):
    """A drain request returns to the configuration state once everything is quiet."""
    bench = Bench(dut, 7)
    await bench.start()
    await bench.init()
    # leave the PHY at another point and ratio than the next initialization
    bench.pulse("switch_req_i", bench.now + 1, point=3)
    await bench.run(3)
    await bench.run_until(lambda: not bench.glob[-1]["switch_busy"], 2000)
    await bench.run(2)
    assert all(bench.trace[c][-1]["freq_point"] == 3 and bench.trace[c][-1]["freq_ratio"]
               == POINT_RATIO[3] for c in range(NUM_CHANNELS))
    bench.chan_idle[0] = 0
    bench.port_idle = 0b01
    bench.pulse("drain_req_i", bench.now + 1)
    await bench.run(50)
    assert bench.glob[-1]["cfg"] == 0, "configuration state entered with traffic outstanding"
    # a switch request while draining is ignored
    at = bench.now + 1
    bench.pulse("switch_req_i", at, point=2)
    await bench.run(5)
    assert bench.ignored_pulses(at - 1) == [at]
    assert not any(bench.trace[c][-1]["busy"] for c in range(NUM_CHANNELS))
    bench.port_idle = 0b11
    await bench.run(20)
    assert bench.glob[-1]["cfg"] == 0
    bench.chan_idle[0] = 1
    quiet = bench.now
    await bench.run(5)
    cfg_rise = next(t for t in range(quiet, bench.now) if bench.glob[t]["cfg"])
    assert cfg_rise == quiet + 1
    # initialization can run again from the configuration state
    await bench.init()


@cocotb.test(timeout_time=200, timeout_unit="us")
async def seq_no_command_before_phy_init(dut):
    """Commands that a table places ahead of the first PHY initialization are never requested."""
    early = [
        instr(OP_CMD, CMD_MRW, 0x01, 0x34, wait=3),
        instr(OP_PREA),
        instr(OP_REFAB, wait=2),
        instr(OP_LOAD),
        instr(OP_PHYINIT),
        instr(OP_CMD, CMD_MRW, 0x02, 0x1B),
        instr(OP_WAIT_T, mr_data=WT_MRW),
        instr(OP_END),
    ]
    bench = Bench(dut, 8, Program(init_seq=early))
    await bench.start()
    await bench.init()
    for c in range(NUM_CHANNELS):
        trace = bench.trace[c]
        started = next(t for t, r in enumerate(trace) if r["init"])
        requests = [t for t, r in enumerate(trace) if r["cmd_req"]]
        assert requests and all(t > started for t in requests), \
            f"channel {c}: command requested in cycles {requests[:4]}, init start at {started}"
        assert {trace[t]["cmd"] for t in requests} == {CMD_MRW}, "only the late MRW is issued"
    # a second initialization keeps the device state, so its early commands are issued
    bench.pulse("drain_req_i", bench.now + 1)
    await bench.run(10)
    assert bench.glob[-1]["cfg"] == 1
    mark = bench.now
    await bench.init()
    for c in range(NUM_CHANNELS):
        issued = [bench.trace[c][t]["cmd"] for t in range(mark, bench.now)
                  if bench.trace[c][t]["gnt"]]
        assert issued == [CMD_MRW, CMD_PREA, CMD_REFAB, CMD_MRW], issued


# the order the specification recommends, with the precharge-all after the join
JOIN_FIRST_SEQ = [
    instr(OP_BLOCK),
    instr(OP_DRAIN),
    instr(OP_JOIN),
    instr(OP_PREA),
    instr(OP_WAIT_T, mr_data=WT_RPAB),
    instr(OP_CMD, CMD_MRW, 0x0D, 0x40),
    instr(OP_WAIT_T, mr_data=WT_MRW),
    instr(OP_LOAD),
    instr(OP_FREQ),
    instr(OP_WAIT, wait=4),
    instr(OP_RELEASE),
    instr(OP_END),
]


@cocotb.test(timeout_time=200, timeout_unit="us")
@cocotb.parametrize(join_first=[False, True])
async def seq_switch_refresh_window(dut, join_first):
    """A channel that waits at the switch join leaves the bus to refreshes that fall due, and
    the frequency request waits while the debt is at the postpone limit, with refreshes let
    through meanwhile. Initialization opens no such window."""
    bench = Bench(dut, 9, Program(JOIN_FIRST_SEQ if join_first else SWITCH_SEQ))
    await bench.start()
    await bench.init()
    for c in range(NUM_CHANNELS):
        bench.chan_idle[c] = 0
        bench.debt[c] = PAYDOWN + 2
    start = bench.now + 1
    bench.pulse("switch_req_i", start, point=1)
    await bench.run(5)

    # channel 1 drains at once and waits at the join for channel 0
    bench.chan_idle[1] = 1
    bench.debt[1] = 0
    await bench.run(150)
    waiting = bench.trace[1][-1]
    assert waiting["join"] and waiting["open"] and waiting["own"], waiting
    assert not bench.trace[0][-1]["open"], "a draining channel opened the refresh window"

    # both reach the postpone limit before their frequency requests
    bench.limit = [1, 1]
    bench.chan_idle[0] = 1
    bench.debt[0] = 1
    await bench.run_until(lambda: all(bench.trace[c][-1]["open"] and not bench.trace[c][-1]["join"]
                                      for c in range(NUM_CHANNELS)), 600)
    await bench.run(25)
    assert not any(bench.trace[c][-1]["freq"] for c in range(NUM_CHANNELS)), \
        "frequency request raised at the postpone limit"
    bench.limit = [0, 1]
    await bench.run(17)
    bench.limit = [0, 0]
    await bench.run_until(lambda: not bench.glob[-1]["switch_busy"], 2000)
    await bench.run(3)
    for c in range(NUM_CHANNELS):
        bench.check_sequence(c, SEQ_SWITCH, start + 4, 1)
    freq_rise = [next(t for t in range(start, bench.now) if bench.trace[c][t]["freq"])
                 for c in range(NUM_CHANNELS)]
    assert freq_rise[1] > freq_rise[0] + 16, f"frequency requests at {freq_rise}"
    assert bench.glob[-1]["cur_point"] == 1


# the precharge-all follows the join and the load follows it at once
LOAD_AFTER_PREA_SEQ = [
    instr(OP_BLOCK),
    instr(OP_DRAIN),
    instr(OP_JOIN),
    instr(OP_PREA),
    instr(OP_LOAD),
    instr(OP_FREQ),
    instr(OP_RELEASE),
    instr(OP_END),
]


@cocotb.test(timeout_time=200, timeout_unit="us")
async def seq_load_waits_for_data(dut):
    """The load step of a switch waits while the data of the drain's last commands is still in
    flight, and the status point changes with the load."""
    bench = Bench(dut, 11, Program(LOAD_AFTER_PREA_SEQ))
    await bench.start()
    await bench.init()
    rng = random.Random(12)
    for point, spans in ((3, (8, 24)), (1, (30, 12)), (2, (1, 2)), (0, (40, 40))):
        for c in range(NUM_CHANNELS):
            bench.chan_idle[c] = 0
        start = bench.now + 1
        bench.pulse("switch_req_i", start, point=point)
        await bench.run(3)
        for c in range(NUM_CHANNELS):
            await bench.run(rng.randint(5, 30))
            bench.chan_idle[c] = 1
            bench.data_busy[c] = spans[c]
        first_wait = len(bench.load_waits)
        await bench.run_until(lambda: not bench.glob[-1]["switch_busy"], 2000)
        await bench.run(3)
        for c in range(NUM_CHANNELS):
            bench.check_sequence(c, SEQ_SWITCH, start + 4, point)
        assert bench.glob[-1]["cur_point"] == point
        waits = bench.load_waits[first_wait:]
        # the last channel to drain reaches the load with its data still in flight
        if max(spans) > 10:
            assert max(waits) > 0, f"switch to point {point}: no load waited, {waits}"


@cocotb.test(timeout_time=200, timeout_unit="us")
async def seq_due_maintenance_wakes_power_down(dut):
    """A temperature read or calibration that is due keeps the channel out of power-down and
    wakes it from power-down, even while the refresh engine requests nothing."""
    pd_idle = 60
    bench = Bench(dut, 10)
    await bench.start(pd=(1, pd_idle))
    bench.chan_idle[1] = 0
    ends = await bench.init()
    trace = bench.trace[0]

    bench.maint_due[0] = 1
    await bench.run(3 * pd_idle)
    assert not any(trace[t]["busy"] for t in range(ends[0] + 2, bench.now)), \
        "power-down entered while maintenance was due"
    # the idle count ran on, so power-down follows at once
    bench.maint_due[0] = 0
    drop = bench.now
    await bench.run_until(lambda: trace[-1]["power"] == PWR_PD and not trace[-1]["busy"], 100)
    assert bench.busy_rise(0, drop) == drop + 1, "power-down entry not at once"
    bench.check_sequence(0, SEQ_PDE, drop + 2, 0)

    await bench.run(30)
    bench.maint_due[0] = 1
    wake = bench.now
    await bench.run_until(lambda: trace[-1]["power"] == PWR_ACTIVE and not trace[-1]["busy"], 200)
    assert bench.busy_rise(0, wake - 5) == wake + 1, "due maintenance did not wake the channel"
    bench.check_sequence(0, SEQ_PDX, wake + 2, 0)
    await bench.run(3 * pd_idle)
    assert trace[-1]["power"] == PWR_ACTIVE and not trace[-1]["busy"], \
        "power-down entered again while maintenance was due"
    bench.maint_due[0] = 0
    await bench.run_until(lambda: trace[-1]["power"] == PWR_PD and not trace[-1]["busy"], 100)


@cocotb.test(timeout_time=200, timeout_unit="us")
async def seq_update_wakes_power_down(dut):
    """A pending PHY update or retraining wakes the channel from power-down and keeps it out
    of power-down. Raised in the cycle in which the idle timer would start power-down entry, it
    starts none, and raised during the power-down exit that leads to self-refresh, it keeps
    the channel active."""
    pd_idle, sr_idle = 60, 400
    bench = Bench(dut, 12)
    await bench.start(pd=(1, pd_idle), sr=(1, sr_idle))
    bench.chan_idle[1] = 0
    await bench.init()
    trace = bench.trace[0]

    # the request wakes the channel from power-down
    await bench.run_until(lambda: trace[-1]["power"] == PWR_PD and not trace[-1]["busy"], 400)
    await bench.run(20)
    bench.upd_pending[0] = 1
    wake = bench.now
    await bench.run_until(lambda: trace[-1]["power"] == PWR_ACTIVE and not trace[-1]["busy"], 200)
    assert bench.busy_rise(0, wake - 5) == wake + 1, "a pending update did not wake the channel"
    bench.check_sequence(0, SEQ_PDX, wake + 2, 0)
    await bench.run(3 * pd_idle)
    assert all(r["power"] == PWR_ACTIVE and not r["busy"] for r in trace[-2 * pd_idle:]), \
        "power-down entered while an update is pending"

    # the idle count starts again when the request is served, and entry follows it
    bench.upd_pending[0] = 0
    drop = bench.now
    await bench.run_until(lambda: trace[-1]["power"] == PWR_PD and not trace[-1]["busy"], 400)
    launch = bench.busy_rise(0, drop) - 1
    offset = launch - drop
    assert offset >= pd_idle, f"power-down entry {offset} cycles after the request dropped"

    # the same wake and drop again, with a request in the cycle of the launch
    bench.upd_pending[0] = 1
    wake = bench.now
    await bench.run_until(lambda: trace[-1]["power"] == PWR_ACTIVE and not trace[-1]["busy"], 200)
    bench.check_sequence(0, SEQ_PDX, wake + 2, 0)
    await bench.run(3 * pd_idle)
    bench.upd_pending[0] = 0
    drop = bench.now
    await bench.run(offset)
    bench.upd_pending[0] = 1
    await bench.run(2 * pd_idle)
    assert not any(trace[t]["busy"] for t in range(drop, bench.now)), \
        f"power-down entry launched with a request raised in cycle {drop + offset}"
    bench.upd_pending[0] = 0

    # a request during the exit that leads to self-refresh keeps the channel active
    await bench.run_until(lambda: trace[-1]["power"] == PWR_PD and not trace[-1]["busy"], 400)
    exit_rise = None
    for _ in range(2 * sr_idle):
        await bench.cycle()
        if trace[-1]["busy"]:
            exit_rise = bench.now - 1
            break
    assert exit_rise is not None, "no exit towards self-refresh"
    bench.upd_pending[0] = 1
    await bench.run_until(lambda: not trace[-1]["busy"], 200)
    bench.check_sequence(0, SEQ_PDX, exit_rise + 1, 0)
    await bench.run(sr_idle)
    assert all(r["power"] == PWR_ACTIVE for r in trace[-sr_idle:]), "self-refresh entered"
    assert not any(r["busy"] for r in trace[-sr_idle:]), "a sequence ran with the request pending"
    bench.upd_pending[0] = 0


@cocotb.test(timeout_time=200, timeout_unit="us")
async def seq_idle_count_stops_in_hold(dut):
    """The idle count stops while an update is acknowledged, so no power-down entry is launched
    during the hold, and entry follows only PD_IDLE idle cycles after the hold ends."""
    pd_idle = 60
    bench = Bench(dut, 13)
    await bench.start(pd=(1, pd_idle))
    bench.chan_idle[1] = 0
    await bench.init()
    trace = bench.trace[0]

    # woken from power-down by a request, which is then acknowledged and held
    await bench.run_until(lambda: trace[-1]["power"] == PWR_PD and not trace[-1]["busy"], 400)
    bench.upd_pending[0] = 1
    await bench.run_until(lambda: trace[-1]["power"] == PWR_ACTIVE and not trace[-1]["busy"], 200)
    await bench.run(4)
    bench.upd_pending[0] = 0
    bench.upd_hold[0] = 1
    held = bench.now
    await bench.run(3 * pd_idle)
    launched = [t for t in range(held, bench.now) if trace[t]["busy"]]
    assert not launched, f"power-down entry launched in cycle {launched[0]} during the hold"

    # the count starts again at the end of the hold
    bench.upd_hold[0] = 0
    drop = bench.now
    await bench.run_until(lambda: trace[-1]["power"] == PWR_PD and not trace[-1]["busy"], 400)
    launch = bench.busy_rise(0, drop) - 1
    assert launch - drop >= pd_idle, f"power-down entry {launch - drop} cycles after the hold"
