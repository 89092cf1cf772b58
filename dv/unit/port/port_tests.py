"""Port front end unit tests (cocotb)."""

import random

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge, Timer, with_timeout
from cocotbext.axi import AxiBus, AxiMaster

import port_model as pm
from port_tb import PortTb, rand_burst

TIMEOUT_US = 2000



def hashed(dut):
    """Channel bits above the column, three bank bits hashed with row bits."""
    return pm.layout(len(dut.rb_fill_valid), chan_first=False, xor_en=0b1011)


def cycle_limit(test):
    async def wrapped(dut):
        await with_timeout(test(dut), TIMEOUT_US, "us")
    wrapped.__name__ = test.__name__
    wrapped.__qualname__ = test.__qualname__
    return wrapped


@cocotb.test()
@cycle_limit
async def burst_sweep(dut):
    """Every burst type, size and a spread of lengths and alignments, reads after writes."""
    tb = PortTb(dut, seed=11, cfg=hashed(dut))
    await tb.start()
    rng = random.Random(5)
    cases = []
    for burst in (pm.INCR, pm.WRAP, pm.FIXED):
        for size in range(6):
            nb = 1 << size
            lens = {pm.INCR: [0, 1, 2, 3, 7, 15, 63, 127, 255],
                    pm.WRAP: [1, 3, 7, 15],
                    pm.FIXED: [0, 1, 3, 15]}[burst]
            for len_m1 in lens:
                for _ in range(3):
                    offset = rng.randrange(4096)
                    if burst == pm.WRAP and rng.random() < 0.8:
                        offset = offset // nb * nb
                    addr = 0x10000 + len(cases) * 0x2000 + offset
                    if burst == pm.INCR:
                        room = (4096 - (addr // nb * nb) % 4096) // nb
                        len_m1 = min(len_m1, room - 1)
                    cases.append((addr, len_m1, size, burst))
    for i, c in enumerate(cases):
        tb.write(*c, awid=i % 16)
    await tb.drain()
    tb.check_memory()
    for i, c in enumerate(cases):
        tb.read(*c, arid=i % 16)
    await tb.drain()
    dut._log.info("sweep: %d bursts, %d R beats, %d cut-through", len(cases), tb.r_beats,
                  tb.chan.cut_through)


@cocotb.test()
@cycle_limit
async def random_traffic(dut):
    """Mixed random reads and writes on disjoint regions with AXI backpressure."""
    tb = PortTb(dut, seed=21)
    await tb.start()
    tb.set_backpressure(r_stall=0.3, b_stall=0.3, w_gap=0.3)
    rng = random.Random(7)
    for _ in range(60):
        tb.write(*rand_burst(rng, 0x40000, 0x8000), awid=rng.randrange(4))
    await tb.drain()
    for _ in range(4):
        for _ in range(40):
            if rng.random() < 0.6:
                tb.read(*rand_burst(rng, 0x40000, 0x8000), arid=rng.choice([0, 1, 2, 3, 0x5a, 0xff]))
            else:
                tb.write(*rand_burst(rng, 0x80000, 0x8000), awid=rng.randrange(8))
        await tb.drain()
    tb.check_memory()
    dut._log.info("random: %d R beats, %d B, %d cut-through, %d read-outs", tb.r_beats, tb.b_count,
                  tb.chan.cut_through, tb.chan.readouts)


@cocotb.test()
@cycle_limit
async def interleave_off(dut):
    """Whole bursts leave in AR order when interleaving is disabled."""
    tb = PortTb(dut, seed=31, cfg=hashed(dut), interleave_dis=1)
    await tb.start()
    tb.set_backpressure(r_stall=0.2)
    rng = random.Random(9)
    for _ in range(120):
        tb.read(*rand_burst(rng, 0x20000, 0x10000), arid=rng.randrange(8))
    await tb.drain()
    dut._log.info("interleave off: %d R beats", tb.r_beats)


@cocotb.test()
@cycle_limit
async def same_id_chains(dut):
    """Many pieces of few ids, long fill latencies so data returns far out of order."""
    tb = PortTb(dut, seed=41)
    tb.chan.fill_lat = (1, 80)
    await tb.start()
    rng = random.Random(13)
    for _ in range(100):
        addr = 0x100000 + rng.randrange(0x10000) // 64 * 64
        tb.read(addr, rng.choice([1, 3, 7]), 5, pm.INCR, arid=rng.randrange(3))
    await tb.drain()
    dut._log.info("same id: %d R beats", tb.r_beats)


@cocotb.test()
@cycle_limit
async def errors(dut):
    """DECERR above the memory size, SLVERR for illegal bursts, exclusive accesses as normal."""
    cfg = pm.layout(len(dut.rb_fill_valid), mem_size_mb=2)
    tb = PortTb(dut, seed=51, cfg=cfg)
    await tb.start()
    tb.set_backpressure(r_stall=0.2, b_stall=0.2, w_gap=0.2)
    top = 2 << 20
    cases = [
        (top - 64, 3, 5, pm.INCR),        # crosses the top: first piece in range
        (top - 200, 15, 4, pm.INCR),
        (top + 0x40, 7, 5, pm.INCR),      # entirely out of range
        (top - 32, 3, 5, pm.WRAP),        # wrap window straddles the top
        (top + 8, 3, 2, pm.FIXED),
        (0x1000, 3, 5, pm.RSVD),          # reserved burst type
        (0x1000, 2, 5, pm.WRAP),          # wrap of 3 beats
        (0x1000, 5, 3, pm.WRAP),          # wrap of 6 beats
        (0x1000, 0, 6, pm.INCR),          # beat wider than the bus
        (0x1000, 3, 7, pm.FIXED),
        (0x1000, 200, 6, pm.INCR),
    ]
    for i, c in enumerate(cases):
        tb.write(*c, awid=i)
    await tb.drain()
    for i, c in enumerate(cases):
        tb.read(*c, arid=i)
    await tb.drain()
    for i in range(8):
        tb.write(0x3000 + i * 64, 1, 5, pm.INCR, awid=i, lock=1)
    await tb.drain()
    for i in range(8):
        tb.read(0x3000 + i * 64, 1, 5, pm.INCR, arid=i, lock=1)
    await tb.drain()
    tb.check_memory()


@cocotb.test()
@cycle_limit
async def ecc_column_map(dut):
    """With ECC on, column bits 5:3 come from COLHI_POS and pieces in columns 56 to 63 get
    DECERR, reads with zero data and writes without effect."""
    await ecc_map_traffic(dut, pm.ecc_layout(len(dut.rb_fill_valid)))


@cocotb.test()
@cycle_limit
async def ecc_column_map_in_row(dut):
    """With COLHI_POS inside the row field, the row reads those positions as zero."""
    await ecc_map_traffic(dut, pm.ecc_layout(len(dut.rb_fill_valid), colhi_in_row=True))


async def ecc_map_traffic(dut, cfg):
    tb = PortTb(dut, seed=71, cfg=cfg)
    await tb.start()
    tb.set_backpressure(r_stall=0.2, b_stall=0.2, w_gap=0.2)
    rng = random.Random(17)
    for _ in range(3):
        for _ in range(40):
            if rng.random() < 0.5:
                tb.read(*rand_burst(rng, 0x10000, 0x40000), arid=rng.randrange(8))
            else:
                tb.write(*rand_burst(rng, 0x10000, 0x40000), awid=rng.randrange(8))
        await tb.drain()
    tb.check_memory()
    # the model gives these pieces DECERR, so the guard was exercised
    guarded = sum(1 for key in tb.inverse if key[4] >= 56)
    assert guarded >= 20, f"only {guarded} pieces fell in check columns"
    dut._log.info("ecc map: %d R beats, %d B, %d guarded pieces", tb.r_beats, tb.b_count,
                  guarded)


@cocotb.test()
@cycle_limit
async def ecc_error_lines(dut):
    """A return line that carries the ECC error bit gives SLVERR on every R beat of its piece,
    read out or cut through, and leaves the other beats of the burst alone."""
    tb = PortTb(dut, seed=73)
    tb.chan.error_prob = 0.15
    await tb.start()
    tb.set_backpressure(r_stall=0.3, b_stall=0.1, w_gap=0.1)
    rng = random.Random(19)
    for _ in range(3):
        for _ in range(40):
            if rng.random() < 0.7:
                tb.read(*rand_burst(rng, 0x10000, 0x20000), arid=rng.randrange(8))
            else:
                tb.write(*rand_burst(rng, 0x10000, 0x20000), awid=rng.randrange(8))
        await tb.drain()
    tb.check_memory()
    assert tb.error_beats >= 50, f"only {tb.error_beats} SLVERR beats"
    dut._log.info("ecc errors: %d R beats, %d of them SLVERR, cut-through %d, read-out %d",
                  tb.r_beats, tb.error_beats, tb.chan.cut_through, tb.chan.readouts)


@cocotb.test()
@cycle_limit
async def config_state(dut):
    """No AXI transfer is accepted while the configuration state is held."""
    tb = PortTb(dut, seed=61)
    await tb.start(cfg_state=1)
    tb.write(0x2000, 3, 5, pm.INCR, awid=1)
    tb.read(0x6000, 3, 5, pm.INCR, arid=2)
    for _ in range(100):
        await RisingEdge(dut.clk)
        for sig in (dut.s_axi_arready, dut.s_axi_awready, dut.s_axi_wready, dut.rd_req_valid,
                    dut.wr_req_valid):
            assert int(sig.value) == 0, f"{sig._name} high in the configuration state"
    dut.cfg_state.value = 0
    await tb.drain()
    # back into the configuration state once idle
    dut.cfg_state.value = 1
    await RisingEdge(dut.clk)
    tb.read(0x2000, 3, 5, pm.INCR, arid=3)
    for _ in range(50):
        await RisingEdge(dut.clk)
        assert int(dut.s_axi_arready.value) == 0
    dut.cfg_state.value = 0
    await tb.drain()


@cocotb.test()
@cycle_limit
async def reset_mid_traffic(dut):
    """Reset with bursts half accepted, then an access in the first cycle after reset."""
    tb = PortTb(dut, seed=71)
    await tb.start()
    rng = random.Random(17)
    for _ in range(30):
        tb.write(*rand_burst(rng, 0x40000, 0x4000, kinds=(pm.INCR,)), awid=rng.randrange(4))
        tb.read(*rand_burst(rng, 0x50000, 0x4000, kinds=(pm.INCR,)), arid=rng.randrange(4))
    await ClockCycles(dut.clk, 150)
    dut.rst_n.value = 0
    for _ in range(4):
        await RisingEdge(dut.clk)
        await Timer(1, "ns")
        for sig in (dut.s_axi_arready, dut.s_axi_awready, dut.s_axi_wready, dut.s_axi_rvalid,
                    dut.s_axi_bvalid, dut.rd_req_valid, dut.wr_req_valid):
            assert int(sig.value) == 0, f"{sig._name} high in reset"
    # everything in flight is gone and memory starts over
    tb.forget()
    tb.read(0x8000, 1, 5, pm.INCR, arid=9)
    await Timer(2, "ns")
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)
    await Timer(1, "ns")
    assert int(dut.s_axi_arvalid.value) == 1, "AR not presented in the first cycle after reset"
    await tb.drain()
    for _ in range(40):
        tb.write(*rand_burst(rng, 0x40000, 0x4000), awid=rng.randrange(4))
    await tb.drain()
    for _ in range(40):
        tb.read(*rand_burst(rng, 0x40000, 0x4000), arid=rng.randrange(4))
    await tb.drain()
    tb.check_memory()


@cocotb.test()
@cycle_limit
async def throughput(dut):
    """One piece per cycle into the streams, one R beat per cycle, cut-through latency."""
    tb = PortTb(dut, seed=81)
    tb.chan.gnt_prob = 1.0
    tb.chan.rd_gnt_prob = 1.0
    tb.chan.fill_lat = (2, 2)
    tb.chan.foreign_prob = 0.0
    await tb.start()

    # idle read: first R beat in the cycle after the fill
    tb.read(0x4000, 1, 5, pm.INCR, arid=1)
    await tb.drain()
    assert tb.chan.cut_through == 1, "idle read did not use cut-through"
    lat = tb.chan.first_rvalid - tb.chan.fill_cycles[0]
    dut._log.info("fill to first R beat: %d cycle(s)", lat)
    assert lat == 1, f"fill to first R beat took {lat} cycles"

    # sequential full-width reads, one id
    tb.chan.rd_grants.clear()
    for i in range(32):
        tb.read(0x10000 + i * 1024, 31, 5, pm.INCR, arid=2)
    start = None
    beats = 0
    while tb.outstanding():
        await RisingEdge(dut.clk)
        tb.raise_errors()
        if int(dut.s_axi_rvalid.value) and int(dut.s_axi_rready.value):
            if start is None:
                start = tb.chan.cycle
            beats += 1
            stop = tb.chan.cycle
    rate = beats / (stop - start + 1)
    grants = tb.chan.rd_grants[:64]
    piece_rate = len(grants) / (grants[-1] - grants[0] + 1)
    dut._log.info("R beats per cycle %.3f, read pieces per cycle %.3f", rate, piece_rate)
    await tb.drain()
    assert rate >= 0.97, f"R ran at {rate:.3f} beats per cycle"
    assert piece_rate >= 0.9, f"read stream ran at {piece_rate:.3f} pieces per cycle"

    # full-width writes, one W beat per cycle
    for i in range(32):
        tb.write(0x80000 + i * 1024, 31, 5, pm.INCR, awid=3, partial=0, stray=0)
    start = None
    beats = 0
    while tb.outstanding():
        await RisingEdge(dut.clk)
        tb.raise_errors()
        if int(dut.s_axi_wvalid.value) and int(dut.s_axi_wready.value):
            if start is None:
                start = tb.chan.cycle
            beats += 1
            stop = tb.chan.cycle
    rate = beats / (stop - start + 1)
    dut._log.info("W beats per cycle %.3f", rate)
    await tb.drain()
    assert rate >= 0.95, f"W ran at {rate:.3f} beats per cycle"
    tb.check_memory()


@cocotb.test()
@cycle_limit
async def axi_master(dut):
    """cocotbext-axi AxiMaster end to end: writes then reads back through the fake channels."""
    tb = PortTb(dut, seed=91, axi=False)
    await tb.start()
    master = AxiMaster(AxiBus.from_prefix(dut, "s_axi"), dut.clk, dut.rst_n,
                       reset_active_level=False)
    rng = random.Random(23)
    # the scoreboard sees no bursts here, so piece checks go quiet
    tb.check_rd_piece = lambda *a: None
    tb.check_wr_piece = lambda *a: None
    for pa in range(0x200000 // 64, 0x204000 // 64):
        tb.note_piece(pa)
    ref = {}
    for _ in range(30):
        addr = 0x200000 + rng.randrange(0x3000)
        size = rng.randint(0, 5)
        data = bytes(rng.getrandbits(8) for _ in range(rng.randint(1, 300)))
        await master.write(addr, data, awid=rng.randrange(4), size=size)
        for i, v in enumerate(data):
            ref[addr + i] = v
    for _ in range(30):
        addr = 0x200000 + rng.randrange(0x3000)
        length = rng.randint(1, 300)
        res = await master.read(addr, length, arid=rng.randrange(4), size=rng.randint(0, 5))
        exp = bytes(ref.get(addr + i, pm.pattern(addr + i)) for i in range(length))
        assert res.data == exp, f"read of {addr:#x}+{length} differs"
    await ClockCycles(dut.clk, 20)
    assert int(dut.idle.value) == 1
