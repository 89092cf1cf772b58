"""PHY update and retraining requests against the sequencer's power states and refreshes.

The testbench holds the PHY interface, the timing engine, the sequencer and the issue stage of
one channel with empty queues. It plays the refresh engine on the maintenance port and the PHY
behind the interface. The window that every acknowledge is checked against is computed here
from the commands on the slots, as Interface, Update and retraining states it.
"""

import json
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge, Timer

from phy_if_tests import SET_W, SETS, pack_set

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "seq"))
from seq_program import PWR_ACTIVE, PWR_PD, Program  # noqa: E402

CMD_ACT, CMD_PREA, CMD_REFPB, CMD_REFAB = 1, 5, 6, 7
CMD_PDE, CMD_PDX = 11, 12
NAMES = {0: "NOP", 1: "ACT", 2: "RD", 3: "WR", 4: "PRE", 5: "PREA", 6: "REFPB", 7: "REFAB",
         8: "MRW", 9: "MRR", 10: "MPC", 11: "PDE", 12: "PDX", 13: "SRE", 14: "SRX"}
POINT = SETS[0]
UPD_WINDOW = 64
PD_IDLE = 20
INIT_CYCLES = 12
WATCHDOG = 20000
# the line that the overrun tests write when the window has ended with the hold still open
WINDOW_ENDED = "update window ended at cycle"


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.now = 0
        self.trace = []
        self.maint = None
        self.init_count = 0
        self.inputs = dict(init_start_i=0, pd_enable_i=0, refresh_limit_i=0, stall_i=0,
                           phy_upd_req_i=0, phy_retrain_req_i=0)

    async def start(self, pd_enable=1):
        dut = self.dut
        program = Program()
        dut.rst_ni.value = 0
        cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start(start_high=False))
        dut.tset_prog_i.value = sum(pack_set(p) << (SET_W * p["point"]) for p in SETS)
        dut.seq_table_i.value = sum(w << (32 * i) for i, w in enumerate(program.words))
        dut.seq_entry_pc_i.value = sum(pc << (6 * i) for i, pc in enumerate(program.entry))
        dut.pd_idle_i.value = PD_IDLE
        dut.upd_window_i.value = UPD_WINDOW
        self.inputs["pd_enable_i"] = pd_enable
        self.drive()
        for _ in range(4):
            await RisingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        await self.cycle()
        self.inputs["init_start_i"] = 1
        await self.cycle()
        self.inputs["init_start_i"] = 0
        await self.run_until(lambda r: r["init_done"], 2000)

    def drive(self):
        dut = self.dut
        for name, value in self.inputs.items():
            getattr(dut, name).value = value
        dut.phy_init_done_i.value = int(self.init_count >= INIT_CYCLES)
        maint = self.maint or dict(cmd=0, bank=0, row=0)
        dut.maint_req_i.value = int(self.maint is not None)
        dut.maint_cmd_i.value = maint["cmd"]
        dut.maint_bank_i.value = maint["bank"]
        dut.maint_row_i.value = maint["row"]

    async def cycle(self):
        dut = self.dut
        await RisingEdge(dut.clk_i)
        await Timer(100, unit="ps")
        assert self.now < WATCHDOG, "watchdog"
        self.drive()
        await Timer(100, unit="ps")
        valid = int(dut.slot_valid_o.value)
        cmds = int(dut.slot_cmd_o.value)
        banks = int(dut.slot_bank_o.value)
        slots = [((cmds >> (4 * s)) & 15, (banks >> (4 * s)) & 15) for s in range(2)
                 if valid >> s & 1]
        row = dict(slots=slots, gnt=int(dut.maint_gnt_o.value),
                   power=int(dut.power_o.value), busy=int(dut.seq_busy_o.value),
                   init_done=int(dut.init_done_o.value), hold=int(dut.upd_hold_o.value),
                   upd_ack=int(dut.phy_upd_ack_o.value),
                   retrain_ack=int(dut.phy_retrain_ack_o.value),
                   open=int(dut.bank_open_o.value), init=int(dut.phy_init_start_o.value),
                   **{name: value for name, value in self.inputs.items()})
        self.trace.append(row)

        # phy initialization handshake
        self.init_count = self.init_count + 1 if row["init"] else 0
        # a maintenance request is held until its grant
        if self.maint is not None and row["gnt"]:
            self.maint = None
        self.now += 1
        return row

    async def run(self, count):
        for _ in range(count):
            await self.cycle()

    async def run_until(self, predicate, limit):
        for _ in range(limit):
            if predicate(await self.cycle()):
                return self.now - 1
        raise AssertionError(f"cycle {self.now}: condition not reached in {limit} cycles")

    async def command(self, cmd, bank=0, row=0):
        """Issue a command from the maintenance port and return the cycle of its slot."""
        self.maint = dict(cmd=cmd, bank=bank, row=row)
        granted = await self.run_until(lambda r: r["gnt"], 500)
        await self.cycle()
        assert (cmd, bank) in self.trace[granted + 1]["slots"] or cmd in (CMD_PREA, CMD_REFAB)
        return granted + 1

    def issued(self, begin, end):
        """Commands on the slots from `begin` to `end`, with their cycles."""
        return [(t, cmd, bank) for t in range(begin, end) for cmd, bank in self.trace[t]["slots"]]

    def window(self, request):
        """Start of the window and its last cycle for a request raised in cycle `request`.

        The hold can start in the first cycle in which no sequence runs, the channel is active
        and the debt is below the limit. The window's first cycle is the one after, and a
        refresh in progress in it, or issued in it, adds the rest of its tRFC."""
        start = next(t for t in range(request, len(self.trace))
                     if not self.trace[t]["busy"] and self.trace[t]["power"] == PWR_ACTIVE
                     and not self.trace[t]["refresh_limit_i"])
        first = start + 1
        rest = 0
        for t, cmd, _ in self.issued(max(0, first - 2 * POINT["t_rfcab"]), first + 1):
            length = {CMD_REFPB: POINT["t_rfcpb"], CMD_REFAB: POINT["t_rfcab"]}.get(cmd, 0)
            rest = max(rest, t + length - first)
        return start, start + UPD_WINDOW + rest

    def check_hold(self, request, kind, deadline):
        """The acknowledge of a request held from `request` comes by `deadline`, after every
        refresh has completed and, for retraining, with every bank closed. It stays high with
        the request, and no command is issued while it is high or in the cycle after it falls."""
        ack_name = f"{kind}_ack"
        ack = next(t for t in range(request, len(self.trace)) if self.trace[t][ack_name])
        assert ack <= deadline, f"{kind} acknowledged at {ack}, window to {deadline}"
        for t, cmd, _ in self.issued(request - 2 * POINT["t_rfcab"], ack):
            length = {CMD_REFPB: POINT["t_rfcpb"], CMD_REFAB: POINT["t_rfcab"]}.get(cmd, 0)
            assert t + length <= ack, f"{kind} acknowledged at {ack} with a refresh from {t}"
        if kind == "retrain":
            assert self.trace[ack]["open"] == 0, f"retraining acknowledged with banks open"
        drop = next(t for t in range(ack, len(self.trace))
                    if not self.trace[t][f"phy_{kind}_req_i"])
        assert all(self.trace[t][ack_name] for t in range(ack, drop)), "acknowledge dropped"
        assert not self.trace[drop][ack_name], "acknowledge held after the request"
        quiet = self.issued(ack, drop + 2)
        assert not quiet, f"commands {quiet} while acknowledged or in the cycle after"
        return ack


async def power_down(bench):
    """Wait until the idle timer has taken the channel into power-down."""
    since = bench.now
    entered = await bench.run_until(lambda r: r["power"] == PWR_PD and not r["busy"], 400)
    assert [cmd for _, cmd, _ in bench.issued(since, entered)] == [CMD_PDE]
    await bench.run(15)


async def request_in_power_down(dut, kind, entry=False):
    bench = Bench(dut)
    await bench.start()
    await bench.command(CMD_ACT, bank=3, row=0x155)
    await bench.command(CMD_ACT, bank=7, row=0x2AA)
    if entry:
        # the request comes in the first cycle of the entry sequence, before its PDE
        await bench.run_until(lambda r: r["busy"], 400)
    else:
        await power_down(bench)
        assert bench.trace[-1]["open"] == (1 << 3) | (1 << 7), "rows not open in power-down"

    request = bench.now
    bench.inputs[f"phy_{kind}_req_i"] = 1
    ack = await bench.run_until(lambda r: r[f"{kind}_ack"], 1000)
    await bench.run(30)
    bench.inputs[f"phy_{kind}_req_i"] = 0
    await bench.run(10)

    # the exit comes first, then for retraining the precharge-all, then the acknowledge
    issued = [cmd for _, cmd, _ in bench.issued(request, ack)]
    expected = [CMD_PDE] * entry + ([CMD_PDX, CMD_PREA] if kind == "retrain" else [CMD_PDX])
    assert issued == expected, \
        f"{kind} request in power-down: {[NAMES[c] for c in issued]} before the acknowledge"
    assert all(bench.trace[t]["power"] == PWR_ACTIVE for t in range(ack, bench.now - 10))
    if kind == "upd":
        assert bench.trace[ack]["open"] == (1 << 3) | (1 << 7), "an update closed the rows"
    start, deadline = bench.window(request)
    dut._log.info("request %d, exit ends %d, acknowledge %d, window to %d", request, start - 1,
                  ack, deadline)
    assert start > request, "the window started in power-down"
    bench.check_hold(request, kind, deadline)
    return bench


@cocotb.test(timeout_time=200, timeout_unit="us")
async def retrain_in_power_down(dut):
    """A retraining request in power-down with two rows open is followed by the power-down
    exit, then the precharge-all, then the acknowledge within the window from the exit."""
    await request_in_power_down(dut, "retrain")


@cocotb.test(timeout_time=200, timeout_unit="us")
async def update_in_power_down(dut):
    """An update request in power-down wakes the channel before the acknowledge, and the open
    rows stay open."""
    await request_in_power_down(dut, "upd")


@cocotb.test(timeout_time=200, timeout_unit="us")
@cocotb.parametrize(kind=["retrain", "upd"])
async def request_during_entry(dut, kind):
    """A request that arrives while the power-down entry sequence runs waits for the entry and
    the exit, and its window starts after the exit."""
    await request_in_power_down(dut, kind, entry=True)


async def refresh_at_request(bench, kind, refresh, lead):
    """Raise the request `lead` cycles after the refresh is requested on an idle channel, so
    that it reaches the slots in the cycle after the request (lead 0) or in the request's own
    cycle (lead 1), and return the cycles of the request and the refresh."""
    bench.maint = dict(cmd=refresh, bank=5, row=0)
    await bench.run(lead)
    request = bench.now
    bench.inputs[f"phy_{kind}_req_i"] = 1
    await bench.run(2)
    issued = [(t, cmd) for t, cmd, _ in bench.issued(request - 1, request + 2)]
    assert issued == [(request + 1 - lead, refresh)], f"refresh placed at {issued}"
    return request, request + 1 - lead


@cocotb.test(timeout_time=200, timeout_unit="us")
@cocotb.parametrize(kind=["retrain", "upd"], refresh=[CMD_REFPB, CMD_REFAB], lead=[0, 1])
async def refresh_in_progress(dut, kind, refresh, lead):
    """A refresh issued in the first cycle of the window, or in progress when it starts, adds
    the rest of its tRFC. tRFCpb and tRFCab are both longer than the window."""
    bench = Bench(dut)
    await bench.start(pd_enable=0)
    await bench.run(40)
    request, issued = await refresh_at_request(bench, kind, refresh, lead)
    ack = await bench.run_until(lambda r: r[f"{kind}_ack"], 1000)
    await bench.run(5)
    bench.inputs[f"phy_{kind}_req_i"] = 0
    await bench.run(5)
    start, deadline = bench.window(request)
    dut._log.info("request %d, %s at %d, acknowledge %d, window to %d", request, NAMES[refresh],
                  issued, ack, deadline)
    assert start == request
    assert ack > request + UPD_WINDOW, f"acknowledged at {ack} without the refresh's rest"
    bench.check_hold(request, kind, deadline)


@cocotb.test(timeout_time=200, timeout_unit="us")
async def refresh_at_limit(dut):
    """A request at the postpone limit waits for the limit to fall, and the REFPB whose issue
    takes the debt below the limit is still in progress when the window starts."""
    bench = Bench(dut)
    await bench.start(pd_enable=0)
    await bench.run(40)
    bench.inputs["refresh_limit_i"] = 1
    bench.inputs["phy_retrain_req_i"] = 1
    request = bench.now
    await bench.run(6)
    assert not bench.trace[-1]["hold"], "hold taken at the postpone limit"
    issued = await bench.command(CMD_REFPB, bank=9)
    # the limit is registered from the debt that the REFPB lowers
    bench.inputs["refresh_limit_i"] = 0
    ack = await bench.run_until(lambda r: r["retrain_ack"], 1000)
    await bench.run(5)
    bench.inputs["phy_retrain_req_i"] = 0
    await bench.run(5)
    start, deadline = bench.window(request)
    dut._log.info("request %d, REFPB at %d, limit low from %d, acknowledge %d, window to %d",
                  request, issued, start, ack, deadline)
    assert start == issued + 1
    assert ack > start + UPD_WINDOW
    bench.check_hold(request, "retrain", deadline)


async def overrun(dut, refresh):
    bench = Bench(dut)
    await bench.start(pd_enable=0)
    await bench.run(40)
    if refresh:
        request, _ = await refresh_at_request(bench, "retrain", refresh, 0)
    else:
        request = bench.now
        bench.inputs["phy_retrain_req_i"] = 1
    bench.inputs["stall_i"] = 1
    await bench.run(3)
    _, deadline = bench.window(request)
    # the assertion reports a cycle at the clock edge that ends it
    while bench.now <= deadline + 1:
        await bench.cycle()
    assert bench.trace[-1]["hold"] and not bench.trace[-1]["retrain_ack"]
    dut._log.info("%s %d", WINDOW_ENDED, deadline)
    await bench.cycle()
    raise AssertionError(f"upd_window_a did not fire after the window ended at {deadline}")


# The overruns stop the simulation, so each runs alone and only when selected by name.
@cocotb.test(timeout_time=200, timeout_unit="us", skip=True)
async def planted_overrun(dut):
    """The bench keeps the timing engine busy for the update arbiter from the request on, so
    the hold outlasts its window. upd_window_a must stop the simulation in the first cycle
    after the window, which the bench reaches."""
    await overrun(dut, 0)


@cocotb.test(timeout_time=200, timeout_unit="us", skip=True)
async def planted_overrun_refresh(dut):
    """As planted_overrun, with a REFPB issued in the window's first cycle, which lengthens the
    window by its tRFCpb and no more."""
    await overrun(dut, CMD_REFPB)
