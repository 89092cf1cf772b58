"""Clock, reset and bus packing shared by the codec tests."""

from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge

from ecc_code import CHECK_BITS, WORD_BITS

CLOCK_PERIOD_NS = 10
RESULT_BITS = 2 + CHECK_BITS
WORD_MASK = (1 << WORD_BITS) - 1


def start_clock(dut):
    Clock(dut.clk_i, CLOCK_PERIOD_NS, unit="ns").start()


async def reset(dut, cycles=3):
    dut.rst_ni.value = 0
    await ClockCycles(dut.clk_i, cycles)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1


def pack(values, width):
    packed = 0
    for index, value in enumerate(values):
        packed |= value << (index * width)
    return packed


def unpack(packed, width, count):
    return [(packed >> (index * width)) & ((1 << width) - 1) for index in range(count)]


def results(dut, count):
    """(status, syndrome) of every word of the decoder's output."""
    fields = unpack(int(dut.result_o.value), RESULT_BITS, count)
    return [(field >> CHECK_BITS, field & ((1 << CHECK_BITS) - 1)) for field in fields]
