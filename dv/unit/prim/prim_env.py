"""Clock, reset and build parameters shared by the primitive tests."""

import os

from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge

CLOCK_PERIOD_NS = 10


def build_params():
    """Parameters the Makefile passed to Verilator, as integers."""
    params = {}
    for item in os.environ.get("PRIM_PARAMS", "").split():
        name, value = item.split("=")
        params[name] = int(value)
    return params


def build_defines():
    return set(os.environ.get("PRIM_DEFINES", "").split())


def start_clock(dut):
    Clock(dut.clk_i, CLOCK_PERIOD_NS, unit="ns").start()


async def reset(dut, cycles=3):
    dut.rst_ni.value = 0
    await ClockCycles(dut.clk_i, cycles)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
