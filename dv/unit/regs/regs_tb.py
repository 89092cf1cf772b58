"""Tests of the APB register block against the register file model."""

import logging
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer
from cocotbext.apb import Apb4Bus, ApbMaster

import pkg_layout as layout
from regs_model import RegFileModel
from common.ydm_regmap import MAX_CHANNELS, NUM_POINTS, RO, RW, RegMap

CLOCK_NS = 10
ADDRESS_BITS = 16
# every word below this is tried, which covers address bits [12:2]
SCAN_END = 0x2000
PULSE_NAMES = ["init_req_o", "switch_req_o", "drain_req_o", "snapshot_o", "counter_clear_o"]


def build_regmap():
    params = [int(v) for v in os.environ.get("YDM_REGS_BUILD", "4,6,64,48").split(",")]
    return RegMap(*params)


class Scoreboard:
    """Checks every cycle of the APB port and the outputs against the model."""

    def __init__(self, dut, model):
        self.dut = dut
        self.model = model
        self.regmap = model.map
        nch = self.regmap.num_channels
        self.status_spec = layout.Array(nch, layout.CHAN_STATUS)
        self.counters_spec = layout.Array(nch, layout.CHAN_COUNTERS)
        self.ecc_counters_spec = layout.Array(nch, layout.ECC_COUNTERS)
        self.ecc_log_spec = layout.Array(nch, layout.ECC_LOG)
        self.failures = []
        self.expected_pulses = 0
        self.setup = None
        self.selected_in_reset = False
        self.stats = dict.fromkeys(
            ["reads", "writes", "errors", "pulses", "set_clear_collisions", "irq_high",
             "waits", "inject_clears", "inject_collisions", "log_events",
             "log_opened_on_error"], 0)

    def check(self, ok, message):
        if not ok:
            self.failures.append(message)
            self.dut._log.error(message)
            raise AssertionError(message)

    def inputs(self):
        dut = self.dut
        nch = self.regmap.num_channels
        status = layout.unpack(self.status_spec, int(dut.status_i.value))
        counters = layout.unpack(self.counters_spec, int(dut.counters_i.value))
        ecc_counters = layout.unpack(self.ecc_counters_spec, int(dut.ecc_counters_i.value))
        return {
            "cfg_state": int(dut.cfg_state_i.value),
            "switch_busy": int(dut.switch_busy_i.value),
            "switch_ignored": int(dut.switch_ignored_i.value),
            "cur_point": int(dut.cur_point_i.value),
            "ecc_uncorrectable": int(dut.ecc_uncorrectable_i.value) != 0,
            "status": [{f: status[f"[{c}].{f}"] for f, _ in layout.CHAN_STATUS.members}
                       for c in range(nch)],
            "counters": [{f: counters[f"[{c}].{f}"] for f, _ in layout.CHAN_COUNTERS.members}
                         for c in range(nch)],
            "ecc_counters": [{f: ecc_counters[f"[{c}].{f}"] for f, _ in
                              layout.ECC_COUNTERS.members} for c in range(nch)],
        }

    def log_events(self):
        dut = self.dut
        nch = self.regmap.num_channels
        valid = int(dut.ecc_log_i.value)
        entries = layout.unpack(self.ecc_log_spec, int(dut.ecc_log_entry_i.value))
        return [{f: entries[f"[{c}].{f}"] for f, _ in layout.ECC_LOG.members}
                if valid >> c & 1 else None for c in range(nch)]

    def check_cfg(self):
        expected = self.model.cfg_fields()
        actual = layout.unpack(layout.CFG, int(self.dut.cfg_o.value))
        for path, value in expected.items():
            self.check(actual[path] == value,
                       f"cfg_o.{path} is {actual[path]:#x}, expected {value:#x}")
        table = int(self.dut.seq_table_o.value)
        for i, word in enumerate(self.model.seq_table()):
            got = (table >> (32 * i)) & 0xFFFFFFFF
            self.check(got == word, f"seq_table_o[{i}] is {got:#010x}, expected {word:#010x}")

    async def run(self):
        dut = self.dut
        model = self.model
        while True:
            await FallingEdge(dut.clk_i)
            if not int(dut.rst_ni.value):
                model.reset()
                self.expected_pulses = 0
                self.setup = None
                self.check(not int(dut.pready_o.value) and not int(dut.pslverr_o.value),
                           "pready_o or pslverr_o in reset")
                self.selected_in_reset = bool(int(dut.psel_i.value))
                continue

            psel = int(dut.psel_i.value)
            penable = int(dut.penable_i.value)
            pwrite = int(dut.pwrite_i.value)
            addr = int(dut.paddr_i.value)
            cfg_state = int(dut.cfg_state_i.value)
            access = psel and penable

            # outputs of this cycle
            pulses = sum(int(getattr(dut, n).value) << i for i, n in enumerate(PULSE_NAMES))
            self.check(pulses == self.expected_pulses,
                       f"pulses {pulses:#x}, expected {self.expected_pulses:#x}")
            self.stats["pulses"] += bool(pulses)
            self.check(int(dut.switch_point_o.value) == model.switch_point, "switch_point_o")
            self.check(int(dut.irq_o.value) == model.irq, f"irq_o, status {model.irq_status}")
            self.stats["irq_high"] += model.irq
            # ready in the first access cycle, after one wait state if the setup phase was in reset
            ready = access and self.setup is not None
            self.check(int(dut.pready_o.value) == ready,
                       f"pready_o {int(dut.pready_o.value)}, expected {int(ready)}")
            if not ready:
                self.check(int(dut.pslverr_o.value) == 0, "pslverr_o without pready_o")

            self.expected_pulses = 0
            clear = 0
            if (psel and not penable) or (access and not ready):
                if access:
                    self.check(self.selected_in_reset, "access phase without its setup phase")
                    self.stats["waits"] += 1
                read_data = None
                if not pwrite and model.map.lookup(addr) is not None:
                    read_data = model.read(addr, self.inputs())
                self.setup = (addr, pwrite, read_data)
            elif access:
                self.check(self.setup is not None and self.setup[:2] == (addr, pwrite),
                           "access phase without its setup phase")
                error = model.error(addr, pwrite, cfg_state)
                self.check(int(dut.pslverr_o.value) == error,
                           f"pslverr_o {int(dut.pslverr_o.value)} at {addr:#06x}, "
                           f"write {pwrite}, cfg_state {cfg_state}")
                self.stats["errors"] += error
                if pwrite:
                    self.stats["writes"] += 1
                    if not error:
                        self.expected_pulses, clear = model.write(
                            addr, int(dut.pwdata_i.value), int(dut.pstrb_i.value))
                elif not error:
                    self.stats["reads"] += 1
                    got = int(dut.prdata_o.value)
                    self.check(got == self.setup[2],
                               f"read {addr:#06x}: {got:#010x}, expected {self.setup[2]:#010x}")
                self.setup = None

            self.selected_in_reset = False
            ignored = int(dut.switch_ignored_i.value)
            if clear & 0b10 and ignored and not model.ignored_prev:
                self.stats["set_clear_collisions"] += 1
            inject_done = int(dut.ecc_inject_done_i.value) != 0
            armed = model.words["ECC_INJECT"] & 1
            if inject_done and model.inject_written:
                self.stats["inject_collisions"] += 1
            elif inject_done and armed:
                self.stats["inject_clears"] += 1
            model.step_irq(clear, int(dut.switch_busy_i.value), ignored,
                           int(dut.ecc_uncorrectable_i.value) != 0,
                           int(dut.ecc_inject_done_i.value) != 0)
            events = self.log_events()
            if any(events) and model.log_open:
                self.stats["log_opened_on_error"] += 1
            self.stats["log_events"] += sum(e is not None for e in events)
            model.step_log(events)


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.regmap = build_regmap()
        self.model = RegFileModel(self.regmap)
        self.sb = Scoreboard(dut, self.model)
        bus = Apb4Bus(dut, None, signals={
            "psel": "psel_i", "pwrite": "pwrite_i", "paddr": "paddr_i", "pwdata": "pwdata_i",
            "pready": "pready_o", "prdata": "prdata_o"},
            optional_signals={"penable": "penable_i", "pstrb": "pstrb_i", "pprot": "pprot_i",
                              "pslverr": "pslverr_o"})
        self.host = ApbMaster(bus, dut.clk_i, seednum=seed)
        self.host.log.setLevel(logging.WARNING)
        self.cfg_state = 1

    async def start(self):
        dut = self.dut
        dut.rst_ni.value = 0
        dut.cfg_state_i.value = 1
        dut.switch_busy_i.value = 0
        dut.switch_ignored_i.value = 0
        dut.cur_point_i.value = 0
        dut.status_i.value = 0
        dut.counters_i.value = 0
        dut.ecc_uncorrectable_i.value = 0
        dut.ecc_inject_done_i.value = 0
        dut.ecc_counters_i.value = 0
        dut.ecc_log_i.value = 0
        dut.ecc_log_entry_i.value = 0
        cocotb.start_soon(Clock(dut.clk_i, CLOCK_NS, unit="ns").start())
        cocotb.start_soon(self.sb.run())
        await ClockCycles(dut.clk_i, 3)
        dut.rst_ni.value = 1
        await RisingEdge(dut.clk_i)

    async def set_cfg_state(self, value):
        self.cfg_state = value
        self.dut.cfg_state_i.value = value
        await RisingEdge(self.dut.clk_i)

    async def settle(self):
        await FallingEdge(self.dut.clk_i)

    async def read(self, addr):
        error = self.model.error(addr, False, self.cfg_state)
        data = await self.host.read(addr, error_expected=error)
        await RisingEdge(self.dut.clk_i)
        return int.from_bytes(data, "little")

    async def write(self, addr, data, strb=0xF):
        error = self.model.error(addr, True, self.cfg_state)
        await self.host.write(addr, data, strb=strb, error_expected=error)
        await RisingEdge(self.dut.clk_i)
        return error

    def randomize_inputs(self):
        rng = self.rng
        dut = self.dut
        nch = self.regmap.num_channels
        dut.cur_point_i.value = rng.randrange(4)
        dut.status_i.value = rng.getrandbits(layout.CHAN_STATUS.width * nch)
        dut.counters_i.value = rng.getrandbits(layout.CHAN_COUNTERS.width * nch)

    async def drive_events(self, busy_rate=0.05, ignored_rate=0.05, input_rate=0.02,
                           ecc_rate=0.02):
        rng = self.rng
        dut = self.dut
        nch = self.regmap.num_channels
        while True:
            await RisingEdge(dut.clk_i)
            # one-cycle events of the channels
            dut.ecc_uncorrectable_i.value = (
                rng.getrandbits(nch) if rng.random() < ecc_rate else 0)
            dut.ecc_inject_done_i.value = (
                1 << rng.randrange(nch) if rng.random() < ecc_rate else 0)
            if rng.random() < busy_rate:
                dut.switch_busy_i.value = 1 - int(dut.switch_busy_i.value)
            if rng.random() < ignored_rate:
                dut.switch_ignored_i.value = 1 - int(dut.switch_ignored_i.value)
            if rng.random() < input_rate:
                self.randomize_inputs()

    async def check_cfg(self):
        # outputs are compared mid-cycle, once the registers have taken the last write
        await FallingEdge(self.dut.clk_i)
        self.sb.check_cfg()

    async def finish(self, **minimum):
        await self.check_cfg()
        self.dut._log.info(f"scoreboard: {self.sb.stats}")
        assert not self.sb.failures, self.sb.failures[0]
        for name, count in minimum.items():
            assert self.sb.stats[name] >= count, f"{name}: {self.sb.stats[name]} < {count}"

    def unmapped_addresses(self):
        m = self.regmap
        holes = [a for a in range(0, SCAN_END, 4) if m.lookup(a) is None]
        holes += [base | 1 << bit for base in (m.offset("CTRL"), m.counter_offset(0))
                  for bit in range(SCAN_END.bit_length() - 1, ADDRESS_BITS)]
        holes.append((1 << ADDRESS_BITS) - 4)

        # words inside the blocks of the register summary that no register takes
        inside = [m.tset_offset(p, w) for p in range(NUM_POINTS) for w in range(8, 16)]
        inside += [0x0240 + 4 * n for n in range(m.num_ports, 16)]
        inside += [m.ecc_counter_offset(c, 4 * w) for c in range(MAX_CHANNELS)
                   for w in range(5, 8)]
        inside += [m.counter_offset(c, 4 * w) for c in range(MAX_CHANNELS) for w in range(14, 64)]
        for c in range(m.num_channels, MAX_CHANNELS):
            inside += [0x0020 + 4 * c, 0x03A0 + 8 * c, 0x03A4 + 8 * c]
            inside += [m.ecc_counter_offset(c, 4 * w) for w in range(8)]
            inside += [m.counter_offset(c, 4 * w) for w in range(14)]
        missing = sorted(set(inside) - set(holes))
        assert not missing, f"mapped outside its block: {[hex(a) for a in missing]}"
        for a in holes:
            assert m.lookup(a) is None, f"{a:#x} is mapped"
        return holes


@cocotb.test(timeout_time=400, timeout_unit="us")
async def reset_values(dut):
    """Every register reads its documented reset value, and the outputs match. Every unmapped
    word returns PSLVERR, and a write to it changes no register."""
    bench = Bench(dut, 11)
    await bench.start()
    await bench.check_cfg()
    holes = bench.unmapped_addresses()
    checked = [r for r in bench.regmap
               if r.name != "STATUS" and not r.name.startswith(("CHAN_STATUS", "CNT"))]

    async def read_reset_values():
        for reg in checked:
            value = await bench.read(reg.offset)
            expected = sum(f.reset << f.lsb for f in reg.fields if f.access in (RW, RO))
            assert value == expected, f"{reg.name} reads {value:#010x}, reset {expected:#010x}"
        status = await bench.read(bench.regmap.offset("STATUS"))
        assert status == 1, f"STATUS after reset {status:#x}"

    await read_reset_values()
    for addr in holes:
        await bench.read(addr)
    for addr in holes:
        await bench.write(addr, bench.rng.getrandbits(32))
    await read_reset_values()
    await bench.finish(reads=2 * (len(checked) + 1), writes=len(holes), errors=2 * len(holes))


@cocotb.test(timeout_time=400, timeout_unit="us")
async def strobes_and_read_only(dut):
    """Byte strobes on every writable register, and read-only registers refuse writes."""
    bench = Bench(dut, 12)
    await bench.start()
    rng = bench.rng
    bench.randomize_inputs()
    for reg in bench.regmap:
        if reg.name == "CTRL":
            continue
        for strb in (0xF, 0x1, 0x2, 0x4, 0x8, 0x5, 0xA, 0x0):
            data = rng.getrandbits(32)
            error = await bench.write(reg.offset, data, strb)
            assert error == reg.read_only, reg.name
            await bench.read(reg.offset)
        if reg.read_only:
            await bench.write(reg.offset, 0, 0)
    checked = len(bench.regmap.registers) - 1
    await bench.finish(reads=checked * 8, writes=checked * 8)


@cocotb.test(timeout_time=200, timeout_unit="us")
async def static_registers(dut):
    """Map and port registers are writable only in the configuration state."""
    bench = Bench(dut, 13)
    await bench.start()
    rng = bench.rng
    static = [r for r in bench.regmap if r.static]
    assert len(static) == 6 + bench.regmap.num_ports + 3
    for cfg_state in (0, 1, 0, 1):
        await bench.set_cfg_state(cfg_state)
        for reg in static:
            before = await bench.read(reg.offset)
            error = await bench.write(reg.offset, rng.getrandbits(32))
            after = await bench.read(reg.offset)
            assert error == (not cfg_state)
            if error:
                assert after == before, f"{reg.name} changed while locked"
        await bench.check_cfg()
    # registers that are not static stay writable outside the configuration state
    await bench.set_cfg_state(0)
    for name in ("TSET2_0", "SCHED_AGE", "REF_CTRL", "SEQ_TABLE5", "SEQ_ENTRY1"):
        assert not await bench.write(bench.regmap.offset(name), rng.getrandbits(32))
    await bench.finish(errors=2 * len(static))


@cocotb.test(timeout_time=200, timeout_unit="us")
async def control_pulses(dut):
    """Each request bit gives one pulse, and the switch point goes with the switch pulse."""
    bench = Bench(dut, 14)
    await bench.start()
    ctrl = bench.regmap["CTRL"]
    seen = []

    async def watch():
        while True:
            await FallingEdge(dut.clk_i)
            for i, name in enumerate(PULSE_NAMES):
                if int(getattr(dut, name).value):
                    seen.append((i, int(dut.switch_point_o.value)))

    cocotb.start_soon(watch())
    expected = []
    for point in range(4):
        for bit, name in enumerate(["init", "switch", "drain", "snapshot", "counter_clear"]):
            await bench.write(ctrl.offset, ctrl.pack(**{name: 1}, switch_point=point))
            expected.append((bit, point))
    # a pulse needs its byte lane, and the point keeps its value without one
    await bench.write(ctrl.offset, ctrl.pack(switch=1, switch_point=1), strb=0x2)
    await bench.write(ctrl.offset, ctrl.pack(switch=1, switch_point=2), strb=0x1)
    expected.append((1, 1))
    await bench.write(ctrl.offset, ctrl.pack(init=1, snapshot=1), strb=0x1)
    expected += [(0, 1), (3, 1)]
    await ClockCycles(dut.clk_i, 2)
    assert seen == expected, f"pulses {seen}, expected {expected}"
    assert await bench.read(ctrl.offset) == ctrl.pack(switch_point=1)
    await bench.finish(pulses=22)


@cocotb.test(timeout_time=200, timeout_unit="us")
async def sticky_status(dut):
    """Switch-ignored and switch-done are sticky, clear on a written 1 and drive irq_o."""
    bench = Bench(dut, 15)
    await bench.start()
    m = bench.regmap
    status, irq_en, irq_st = m.offset("STATUS"), m.offset("IRQ_ENABLE"), m.offset("IRQ_STATUS")

    dut.switch_ignored_i.value = 1
    await RisingEdge(dut.clk_i)
    dut.switch_ignored_i.value = 0
    await ClockCycles(dut.clk_i, 3)
    assert await bench.read(status) & 0b100
    assert await bench.read(irq_st) == 0b10
    assert not int(dut.irq_o.value)
    await bench.write(irq_en, 0b10)
    await bench.settle()
    assert int(dut.irq_o.value)
    await bench.write(status, 0b100, strb=0x2)
    assert await bench.read(irq_st) == 0b10
    await bench.write(status, 0b100)
    assert await bench.read(irq_st) == 0
    await bench.settle()
    assert not int(dut.irq_o.value)

    dut.switch_busy_i.value = 1
    await ClockCycles(dut.clk_i, 4)
    assert await bench.read(status) & 0b10
    assert await bench.read(irq_st) == 0
    dut.switch_busy_i.value = 0
    await ClockCycles(dut.clk_i, 2)
    assert await bench.read(irq_st) == 0b01
    await bench.settle()
    assert not int(dut.irq_o.value)
    await bench.write(irq_en, 0b11)
    await bench.settle()
    assert int(dut.irq_o.value)
    await bench.write(irq_st, 0b01)
    assert await bench.read(irq_st) == 0

    # random events against clears; the scoreboard checks every cycle
    cocotb.start_soon(bench.drive_events(busy_rate=0.1, ignored_rate=0.2))
    for _ in range(400):
        target = bench.rng.choice([status, irq_st, irq_st, irq_en])
        if bench.rng.random() < 0.5:
            await bench.read(target)
        else:
            await bench.write(target, bench.rng.getrandbits(32), bench.rng.randrange(16))
    await bench.finish(set_clear_collisions=1, irq_high=50)


@cocotb.test(timeout_time=200, timeout_unit="us")
async def sequence_table(dut):
    """All 64 sequence words and the entry points are written, read back and driven out."""
    bench = Bench(dut, 16)
    await bench.start()
    rng = bench.rng
    m = bench.regmap
    words = [m.seq_instr(rng.choice(["CMD", "WAIT", "LOAD", "FREQ", "END"]),
                         rng.choice(["MRW", "MRR", "MPC", "PREA"]), rng.getrandbits(8),
                         rng.getrandbits(8), rng.getrandbits(8)) for _ in range(64)]
    for i, word in enumerate(words):
        await bench.write(m.seq_offset(i), word)
    for i in rng.sample(range(64), 16):
        await bench.write(m.seq_offset(i), rng.getrandbits(32), rng.randrange(16))
    for i in range(64):
        assert await bench.read(m.seq_offset(i)) == bench.model.words[f"SEQ_TABLE{i}"]
    await bench.write(m.offset("SEQ_ENTRY0"), m["SEQ_ENTRY0"].pack(init=1, switch=20, pde=40,
                                                                    pdx=63))
    await bench.write(m.offset("SEQ_ENTRY1"), m["SEQ_ENTRY1"].pack(sre=33, srx=7))
    await bench.write(m.offset("SEQ_ENTRY1") + 4, 0)
    await bench.finish(reads=64, writes=83, errors=1)


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def random_access(dut):
    """Random reads and writes over the whole map, random inputs and state changes."""
    bench = Bench(dut, 17)
    await bench.start()
    rng = bench.rng
    m = bench.regmap
    mapped = [r.offset for r in m]
    holes = bench.unmapped_addresses()
    cocotb.start_soon(bench.drive_events())
    for n in range(4000):
        if rng.random() < 0.02:
            await bench.set_cfg_state(rng.randrange(2))
        pick = rng.random()
        if pick < 0.05:
            addr = rng.choice([m.offset("CTRL"), m.offset("STATUS"), m.offset("IRQ_STATUS")])
        elif pick < 0.75:
            addr = rng.choice(mapped)
        elif pick < 0.9:
            addr = rng.choice(holes)
        else:
            addr = rng.getrandbits(16) & ~3
        addr |= rng.randrange(4) if rng.random() < 0.1 else 0
        if rng.random() < 0.5:
            await bench.read(addr)
        else:
            strb = 0xF if rng.random() < 0.6 else rng.randrange(16)
            await bench.write(addr, rng.getrandbits(32), strb)
        if n % 256 == 0:
            await bench.check_cfg()
    await bench.finish(reads=1000, writes=1000, errors=1000, pulses=20)


@cocotb.test(timeout_time=200, timeout_unit="us")
async def access_from_reset(dut):
    """Accesses whose setup phase falls in reset, or whose access phase is cut by reset, wait
    with pready_o low until reset ends, take one wait state and return the register's value."""
    bench = Bench(dut, 18)
    await bench.start()
    m = bench.regmap
    clk = dut.clk_i
    dut.cur_point_i.value = 2

    async def phase(select, enable, addr=0, write=0, data=0):
        dut.psel_i.value = select
        dut.penable_i.value = enable
        dut.paddr_i.value = addr
        dut.pwrite_i.value = write
        dut.pwdata_i.value = data
        dut.pstrb_i.value = 0xF
        await RisingEdge(clk)

    async def finish_access(waits):
        # pready_o low for the given number of cycles, then high for one
        dut.penable_i.value = 1
        for _ in range(waits):
            await FallingEdge(clk)
            assert not int(dut.pready_o.value), "no wait state"
        await FallingEdge(clk)
        assert int(dut.pready_o.value), "access not completed"
        assert not int(dut.pslverr_o.value)
        value = int(dut.prdata_o.value)
        await RisingEdge(clk)
        await phase(0, 0)
        return value

    async def reset_cycles(cycles, addr, write=0, data=0):
        dut.rst_ni.value = 0
        for _ in range(cycles):
            await phase(1, 1, addr, write, data)
        dut.rst_ni.value = 1

    # setup phase and several access cycles in reset
    await RisingEdge(clk)
    dut.rst_ni.value = 0
    await phase(1, 0, m.offset("BUILD"))
    await reset_cycles(4, m.offset("BUILD"))
    build = await finish_access(1)
    assert build == m["BUILD"].reset, f"BUILD {build:#010x}"

    # setup phase in the last reset cycle
    dut.rst_ni.value = 0
    await phase(1, 0, m.offset("STATUS"))
    dut.rst_ni.value = 1
    await phase(1, 1, m.offset("STATUS"))
    status = m["STATUS"].unpack(await finish_access(0))
    assert status["cfg_state"] == 1 and status["cur_point"] == 2, status

    # a write started in reset takes effect once reset ends
    dut.rst_ni.value = 0
    await phase(1, 0, m.offset("IRQ_ENABLE"), 1, 0b11)
    await reset_cycles(2, m.offset("IRQ_ENABLE"), 1, 0b11)
    await finish_access(1)
    assert await bench.read(m.offset("IRQ_ENABLE")) == 0b11

    # reset cuts an access phase whose setup was seen, and the read returns the reset value
    sched = m.offset("SCHED_AGE")
    await bench.write(sched, ~m["SCHED_AGE"].reset & 0xFFFFFFFF)
    await phase(1, 0, sched)
    dut.psel_i.value = 1
    dut.penable_i.value = 1
    await Timer(1, unit="ns")
    dut.rst_ni.value = 0
    await Timer(1, unit="ns")
    assert not int(dut.pready_o.value), "pready_o high in reset"
    await RisingEdge(clk)
    await reset_cycles(2, sched)
    value = await finish_access(1)
    assert value == m["SCHED_AGE"].reset, f"SCHED_AGE {value:#010x} after reset"

    # an access in the first cycle after reset has no wait state
    dut.rst_ni.value = 0
    await phase(0, 0)
    await phase(0, 0)
    dut.rst_ni.value = 1
    await phase(1, 0, m.offset("BUILD"))
    assert await finish_access(0) == m["BUILD"].reset
    await bench.finish(reads=5, writes=2, waits=4)


@cocotb.test(timeout_time=400, timeout_unit="us")
async def ecc_injection_and_interrupt(dut):
    """A used injection clears ARM unless a write of its byte lane lands in the same cycle, and
    an uncorrectable error of any channel sets its interrupt bit."""
    bench = Bench(dut, 19)
    await bench.start()
    rng = bench.rng
    m = bench.regmap
    inject, irq_en, irq_st = m.offset("ECC_INJECT"), m.offset("IRQ_ENABLE"), m.offset("IRQ_STATUS")
    nch = m.num_channels

    # directed: arm, use, and an error on the last channel
    await bench.write(inject, m["ECC_INJECT"].pack(arm=1, two_bits=1, channel=nch - 1, bit_a=5,
                                                   bit_b=2))
    dut.ecc_inject_done_i.value = 1 << (nch - 1)
    dut.ecc_uncorrectable_i.value = 1 << (nch - 1)
    await RisingEdge(dut.clk_i)
    dut.ecc_inject_done_i.value = 0
    dut.ecc_uncorrectable_i.value = 0
    await RisingEdge(dut.clk_i)
    assert await bench.read(inject) == m["ECC_INJECT"].pack(two_bits=1, channel=nch - 1, bit_a=5,
                                                            bit_b=2)
    assert await bench.read(irq_st) == 0b100
    await bench.settle()
    assert not int(dut.irq_o.value)
    await bench.write(irq_en, 0b100)
    await bench.settle()
    assert int(dut.irq_o.value)
    await bench.write(irq_st, 0b100)
    assert await bench.read(irq_st) == 0

    # random events against writes; the scoreboard checks every cycle
    cocotb.start_soon(bench.drive_events(busy_rate=0, ignored_rate=0, input_rate=0,
                                         ecc_rate=0.3))
    for _ in range(600):
        target = rng.choice([inject, inject, inject, irq_st, irq_en])
        if rng.random() < 0.3:
            await bench.read(target)
        else:
            data = rng.getrandbits(32) | (1 if target == inject and rng.random() < 0.8 else 0)
            await bench.write(target, data, 0xF if rng.random() < 0.7 else rng.randrange(16))
    await bench.finish(inject_clears=20, inject_collisions=1, irq_high=20)


@cocotb.test(timeout_time=400, timeout_unit="us")
async def ecc_logs_and_counters(dut):
    """The first error of a channel fills its log, a later one sets OVERFLOW, a write of 1 to
    VALID opens the log again, and the ECC counter registers read the channels' counters."""
    bench = Bench(dut, 23)
    await bench.start()
    rng = bench.rng
    m = bench.regmap
    nch = m.num_channels
    width = layout.ECC_LOG.width

    def entry_bits(values):
        bits, lsb = 0, width
        for name, size in layout.ECC_LOG.members:
            lsb -= size
            bits |= values[name] << lsb
        return bits

    async def events(rate, cycles):
        for _ in range(cycles):
            await RisingEdge(dut.clk_i)
            valid = 0
            entries = 0
            for c in range(nch):
                values = {name: rng.getrandbits(size) for name, size in layout.ECC_LOG.members}
                entries |= entry_bits(values) << (c * width)
                if rng.random() < rate:
                    valid |= 1 << c
            dut.ecc_log_i.value = valid
            dut.ecc_log_entry_i.value = entries
            if rng.random() < 0.05:
                dut.ecc_counters_i.value = rng.getrandbits(layout.ECC_COUNTERS.width * nch)

    # directed: first error, overflow, then open the log again
    last = nch - 1
    first = {"row": 0x2ABCD, "bg": 2, "ba": 1, "col": 43, "word": 5, "syndrome": 0xFF,
             "uncorrectable": 1, "fill": 0}
    dut.ecc_log_i.value = 1 << last
    dut.ecc_log_entry_i.value = entry_bits(first) << (last * width)
    await RisingEdge(dut.clk_i)
    dut.ecc_log_entry_i.value = 0
    await RisingEdge(dut.clk_i)
    dut.ecc_log_i.value = 0
    addr, info = m.offset(f"ECC_LOG_ADDR{last}"), m.offset(f"ECC_LOG_INFO{last}")
    assert await bench.read(addr) == m[f"ECC_LOG_ADDR{last}"].pack(
        row=0x2ABCD, bg=2, ba=1, col=43)
    assert await bench.read(info) == m[f"ECC_LOG_INFO{last}"].pack(
        valid=1, overflow=1, uncorrectable=1, word=5, syndrome=0xFF)
    await bench.write(info, 1)
    assert await bench.read(info) == m[f"ECC_LOG_INFO{last}"].pack(
        uncorrectable=1, word=5, syndrome=0xFF)
    assert await bench.write(addr, 0) == 1

    # random events against reads and W1C writes; the scoreboard checks every read
    cocotb.start_soon(events(0.05, 20000))
    targets = [m.offset(f"ECC_LOG_{kind}{c}") for c in range(nch) for kind in ("ADDR", "INFO")]
    targets += [m.ecc_counter_offset(c, 4 * k) for c in range(nch) for k in range(5)]
    for _ in range(800):
        target = rng.choice(targets)
        if rng.random() < 0.6 or target >= 0x0800:
            await bench.read(target)
        else:
            await bench.write(target, rng.getrandbits(32), 0xF if rng.random() < 0.8 else 1)
    await bench.finish(reads=300, log_events=100, log_opened_on_error=1)
