"""Zero fill stream at initialization, through the port arbiter, against a model of the
write queue that the test plays.

The model holds each granted piece in the two insertion stages before it counts in the queue,
frees queued pieces at random or in bursts, and drives the queue's room and empty flags as
the channel does. Every piece must be a full write of zero to the next location of the fill
order, and the fill must end exactly when the last piece has left the model's queue.
"""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

DATA_GROUPS = 7
BANKS = 16
FULL_MASK = (1 << 64) - 1
ROW_LIMIT = 1 << 18


def fill_order(rows):
    """Group column bits fastest, then bank group, bank, group and row."""
    for row in range(rows):
        for group in range(DATA_GROUPS):
            for ba in range(4):
                for bg in range(4):
                    for low in range(8):
                        yield row, (bg << 2) | ba, (group << 3) | low


def value(signal):
    return int(signal.value)


class Bench:
    def __init__(self, dut, seed, depth):
        self.dut = dut
        self.rng = random.Random(seed)
        self.depth = depth
        self.cycle = 0
        self.s2 = 0
        self.count = 0

    async def reset(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
        for name in ("enable", "init_rows", "init_start", "seq_busy", "port_wr_valid",
                     "port_wr_mask"):
            getattr(dut, name).value = 0
        dut.wr_empty.value = 1
        dut.wrq_ok.value = 1
        dut.rst_ni.value = 0
        await Timer(5, unit="ns")
        await FallingEdge(dut.clk_i)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        await FallingEdge(dut.clk_i)
        self.s2 = 0
        self.count = 0

    def queue(self, free, allow=True):
        """Advance the queue model by one cycle from the outputs seen in this cycle and drive
        the channel flags for it. `free` frees up to that many queued pieces at the end of the
        cycle, and `allow` clear refuses a grant in this cycle."""
        dut = self.dut
        s1 = value(dut.ins_valid)
        dut.wrq_ok.value = int(allow and self.count + s1 + self.s2 < self.depth)
        dut.wr_empty.value = int(self.count == 0)
        held = self.count + s1 + self.s2
        self.count += self.s2 - min(free, self.count)
        self.s2 = s1
        return held

    async def start(self, enable, rows):
        dut = self.dut
        dut.enable.value = enable
        dut.init_rows.value = rows
        dut.init_start.value = 1
        await FallingEdge(dut.clk_i)
        dut.init_start.value = 0

    async def fill(self, rows, seq_cycles, free_rate, stall_rate=0.0, port=False,
                   empty_before_last=False):
        """Run one fill after an initialization sequence of `seq_cycles` cycles, check every
        piece, and return the number of cycles from the first piece to the end. With
        `empty_before_last` the queue is emptied before the last piece is granted, so that the
        end must wait for that piece to pass insertion."""
        dut = self.dut
        rng = self.rng
        expected = fill_order(rows)
        total = rows * DATA_GROUPS * BANKS * 8
        dut.seq_busy.value = 1
        await self.start(1, rows)
        assert value(dut.busy), "the fill did not arm at the initialization start"
        dut.port_wr_valid.value = int(port)
        dut.port_wr_mask.value = FULL_MASK

        for _ in range(seq_cycles):
            self.queue(0)
            assert not value(dut.ins_valid), "a fill piece was granted during the sequence"
            assert value(dut.busy)
            await FallingEdge(dut.clk_i)
        dut.seq_busy.value = 0

        seen = 0
        first = None
        stall = 0
        gap = 4
        while True:
            if value(dut.ins_valid):
                first = self.cycle if first is None else first
                got = (value(dut.ins_row), value(dut.ins_bank), value(dut.ins_col))
                want = next(expected, None)
                assert want is not None, f"piece {seen} {got} after the last of {total}"
                assert got == want, f"piece {seen}: {got}, expected {want}"
                assert value(dut.ins_is_write) and value(dut.ins_port) == 0
                assert value(dut.ins_mask) == FULL_MASK, f"piece {seen} not a full write"
                seen += 1
            allow = True
            if empty_before_last and seen == total - 1 and gap:
                gap -= 1
                allow = False
                free = self.depth
            elif stall:
                stall -= 1
                free = 0
            elif rng.random() < stall_rate:
                stall = rng.randrange(10, 60)
                free = 0
            elif rng.random() < free_rate:
                free = rng.choice((1, 1, 1, 8))
            else:
                free = 0
            if port:
                assert not value(dut.port_wr_gnt), "a port write was granted during the fill"
            busy = value(dut.busy)
            held = self.queue(free, allow)
            if seen == total and held == 0:
                assert busy, "the fill ended before its last piece left the queue"
                break
            assert busy, f"the fill ended with {total - seen} pieces to grant and " \
                         f"{held} in the queue"
            self.cycle += 1
            await FallingEdge(dut.clk_i)

        await FallingEdge(dut.clk_i)
        self.cycle += 1
        self.queue(0)
        assert not value(dut.busy), "the fill did not end once its queue was empty"
        assert next(expected, None) is None
        if port:
            assert value(dut.port_wr_gnt), "the port write was not granted after the fill"
            dut.port_wr_valid.value = 0
            await FallingEdge(dut.clk_i)
            self.queue(0)
            self.s2 = 0
            self.count = 0
        return self.cycle - first


@cocotb.test()
async def fill_order_and_end(dut):
    """Three rows with the queue freeing pieces at random, in bursts of a check WR and with
    long stalls, on a queue of 24 entries."""
    bench = Bench(dut, 11, 24)
    await bench.reset()
    await bench.fill(3, seq_cycles=40, free_rate=0.35, stall_rate=0.01)
    await bench.fill(1, seq_cycles=2, free_rate=0.5, empty_before_last=True)


@cocotb.test()
async def fill_full_rate(dut):
    """With a queue that frees at once the stream grants a piece every cycle, and a second
    initialization fills again from row 0."""
    bench = Bench(dut, 12, 48)
    await bench.reset()
    cycles = await bench.fill(1, seq_cycles=5, free_rate=1.0)
    pieces = DATA_GROUPS * BANKS * 8
    assert cycles <= pieces + 4, f"{pieces} pieces took {cycles} cycles"
    await bench.fill(2, seq_cycles=3, free_rate=0.6)


@cocotb.test()
async def fill_blocks_ports(dut):
    """A port write waiting during the fill is granted only after it."""
    bench = Bench(dut, 13, 48)
    await bench.reset()
    await bench.fill(1, seq_cycles=8, free_rate=0.5, port=True)


@cocotb.test()
async def fill_settings(dut):
    """ECC_EN clear or INIT_ROWS 0 arm no fill, and INIT_ROWS above 2^18 fills 2^18 rows."""
    bench = Bench(dut, 14, 48)
    await bench.reset()
    for enable, rows in ((0, 5), (1, 0), (0, 0)):
        dut.seq_busy.value = 1
        await bench.start(enable, rows)
        dut.seq_busy.value = 0
        for _ in range(20):
            assert not value(dut.busy) and not value(dut.ins_valid), \
                f"ECC_EN {enable} INIT_ROWS {rows} started a fill"
            await FallingEdge(dut.clk_i)

    for rows, last in ((ROW_LIMIT + 1, ROW_LIMIT - 1), ((1 << 19) - 1, ROW_LIMIT - 1),
                       (ROW_LIMIT, ROW_LIMIT - 1), (5, 4)):
        await bench.reset()
        dut.seq_busy.value = 1
        await bench.start(1, rows)
        assert value(dut.busy)
        got = value(dut.u_zero.last_row_q)
        assert got == last, f"INIT_ROWS {rows}: last row {got}, expected {last}"
