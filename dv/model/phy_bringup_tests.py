"""PHY and device models on the small build of the testbench wrapper: reset, initialization
and refresh."""

import logging

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, Timer
from cocotbext.apb import Apb4Bus, ApbMaster

from common.ydm_regmap import RegMap
from model.device import DeviceModel
from model.phy import PhyModel
from model.timing import load_timing_sets

CLOCK_NS = 2
MR_INIT = [(1, 0x34), (2, 0x1B), (3, 0x31)]
FSP_MR = 16
SWITCH_ENTRY = 16


def drive_idle(dut, ports=2):
    for port in range(ports):
        for name in ("awvalid", "wvalid", "bready", "arvalid", "rready"):
            getattr(dut, f"s{port}_axi_{name}").value = 0
    for name in ("psel", "penable", "pwrite", "paddr", "pwdata", "pstrb", "pprot"):
        getattr(dut, f"apb_{name}").value = 0


async def bring_up(dut, cycles, switch_to=None, upd_schedule=None):
    regmap = RegMap(num_channels=1, num_ports=2, rdq_depth=32, wrq_depth=24)
    device = DeviceModel(0, load_timing_sets(), fsp_mr_addr=FSP_MR)
    phy = PhyModel(dut, 0, device, lock_cycles=40, upd_schedule=upd_schedule)
    drive_idle(dut)

    # a falling reset edge before the first clock edge resets every asynchronous flop, so no
    # assertion samples the random initial state
    dut.rst_ni.value = 1
    await Timer(1, unit="ns")
    dut.rst_ni.value = 0
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk_i, CLOCK_NS, unit="ns").start(start_high=False))
    phy.start()
    await ClockCycles(dut.clk_i, 5)
    dut.rst_ni.value = 1

    bus = Apb4Bus.from_prefix(dut, "apb")
    host = ApbMaster(bus, dut.clk_i)
    host.log.setLevel(logging.WARNING)
    await ClockCycles(dut.clk_i, 3)

    for point, timing in enumerate(load_timing_sets()):
        for word, value in enumerate(timing.words()):
            await host.write(regmap.tset_offset(point, word), value)
            readback = int.from_bytes(await host.read(regmap.tset_offset(point, word)), "little")
            assert readback == value, f"TSET{point}_{word} reads {readback:#x}"

    # initialization program: phy init, load the set of point 0, mode registers, end
    program = [regmap.seq_instr("PHYINIT"), regmap.seq_instr("LOAD")]
    program += [regmap.seq_instr("CMD", "MRW", addr, value, 8) for addr, value in MR_INIT]
    program += [regmap.seq_instr("END")]
    for index, word in enumerate(program):
        await host.write(regmap.seq_offset(index), word)
    await host.write(regmap.offset("SEQ_ENTRY0"), 0)
    await host.write(regmap.offset("CTRL"), 1)

    status = regmap["STATUS"]
    for _ in range(200):
        value = await host.read(regmap.offset("STATUS"))
        if not status.unpack(int.from_bytes(value, "little"))["cfg_state"]:
            break
    else:
        raise AssertionError("the controller did not leave the configuration state")
    assert [device.mode_registers.get(addr) for addr, _ in MR_INIT] == \
        [value for _, value in MR_INIT]
    await host.write(regmap.offset("REF_CTRL"), regmap["REF_CTRL"].reset | 1)
    await ClockCycles(dut.clk_i, cycles)

    if switch_to is not None:
        await switch(host, regmap, switch_to)
        assert device.point == switch_to
        await ClockCycles(dut.clk_i, cycles)

    await FallingEdge(dut.clk_i)
    phy.check_end(phy.cycle)
    return device, phy


async def switch(host, regmap, point):
    # switch program: block, drain, precharge all, set-point write, load, handshake, release
    # the load comes first because the handshake carries the ratio of the active set
    program = [regmap.seq_instr("BLOCK"), regmap.seq_instr("DRAIN"), regmap.seq_instr("PREA"),
               regmap.seq_instr("CMD", "MRW", FSP_MR, point, 8), regmap.seq_instr("LOAD"),
               regmap.seq_instr("FREQ"), regmap.seq_instr("RELEASE"), regmap.seq_instr("END")]
    for index, word in enumerate(program):
        await host.write(regmap.seq_offset(SWITCH_ENTRY + index), word)
    await host.write(regmap.offset("SEQ_ENTRY0"), SWITCH_ENTRY << 8)
    await host.write(regmap.offset("CTRL"), (point << 8) | 2)
    status = regmap["STATUS"]
    for _ in range(500):
        fields = status.unpack(int.from_bytes(await host.read(regmap.offset("STATUS")), "little"))
        if not fields["switch_busy"] and fields["cur_point"] == point:
            return
    raise AssertionError(f"the switch to point {point} did not complete")


@cocotb.test()
async def init_and_refresh(dut):
    """Initialization handshake, mode-register writes and 40 per-bank refresh intervals."""
    timing = load_timing_sets()[0]
    device, _ = await bring_up(dut, 40 * timing.t_refi // 16)
    assert device.stats["refreshes"] >= 30, device.stats


@cocotb.test()
async def switch_to_ratio_8(dut):
    """An idle switch to point 1 through the frequency handshake, refresh before and after."""
    timing = load_timing_sets()[0]
    device, phy = await bring_up(dut, 20 * timing.t_refi // 16, switch_to=1)
    assert [entry["point"] for entry in phy.freq_log] == [1]
    assert device.stats["refreshes"] >= 30, device.stats


@cocotb.test()
async def update_and_retrain(dut):
    """PHY update and retraining requests granted within the window while refresh runs."""
    timing = load_timing_sets()[0]
    schedule = [(1500, "update", 30), (2600, "retrain", 60), (3300, "update", 5)]
    device, phy = await bring_up(dut, 30 * timing.t_refi // 16, upd_schedule=schedule)
    assert [entry["kind"] for entry in phy.grant_log] == ["update", "retrain", "update"]
