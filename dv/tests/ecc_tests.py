from collections import Counter

import cocotb
import pyuvm
from cocotb.triggers import FallingEdge

from env.base_test import YdmTest
from env.config import Settings, initialize
from env.monitor import read_int
from env.sequences import Traffic, play, read_item, write_item
from model import ecc
from model.burst import INCR, Ax

from control_tests import wait_config_state

ECC_CTRL_OFFSET = 0x0380
ECC_STATIC = ("ECC_CTRL", "ECC_FILL", "ECC_INIT")
ROW_BITS = 18
FULL_STROBE = (1 << 32) - 1

# maps as (channel, bank group, bank, column, column high, row, size in MiB)
# the recommended maps of the specification, for devices of 2,048 MiB per channel
RECOMMENDED = {
    "large": ((7, 8), (3, 4), (5, 6), 0, 24, 9, 7168),
    "small": ((7, 8), (3, 4), (5, 6), 0, 22, 7, 1792),
}


def map_fields(line):
    chan, bg, ba, col, colhi, row, size = line
    return {
        "MAP_CHAN": {"chan_pos0": chan[0], "chan_pos1": chan[1]},
        "MAP_BANK": {"bg_pos0": bg[0], "bg_pos1": bg[1], "ba_pos0": ba[0], "ba_pos1": ba[1]},
        "MAP_ROWCOL": {"col_pos": col, "row_pos": row},
        "MAP_XOR_EN": {"xor_en": 0},
        "MAP_SIZE": {"mem_size_mb": size},
    }


def location(line, channels, address):
    """(channel, bank, row, column) of a byte address under the column rule with ECC on."""
    chan, bg, ba, col, colhi, row, _ = line
    piece = address >> 6

    def bits(position, count):
        return (piece >> position) & ((1 << count) - 1)

    channel = 0
    for index in range((channels - 1).bit_length()):
        channel |= bits(chan[index], 1) << index
    bank = (bits(bg[1], 1) << 3) | (bits(bg[0], 1) << 2) | (bits(ba[1], 1) << 1) | bits(ba[0], 1)

    # the row field reads the column high positions as zeros
    row_bits = 0
    for index in range(ROW_BITS):
        if not colhi <= row + index < colhi + 3:
            row_bits |= bits(row + index, 1) << index
    return channel, bank, row_bits, bits(col, 3) | (bits(colhi, 3) << 3)


def address_of(line, channel, bank, row, col):
    """Byte address of a device location whose row stays below the column high positions."""
    chan, bg, ba, col_pos, colhi, row_pos, _ = line
    piece = (col & 7) << col_pos | (col >> 3) << colhi | row << row_pos
    piece |= (bank & 1) << ba[0] | ((bank >> 1) & 1) << ba[1]
    piece |= ((bank >> 2) & 1) << bg[0] | ((bank >> 3) & 1) << bg[1]
    piece |= (channel & 1) << chan[0] | ((channel >> 1) & 1) << chan[1]
    return piece << 6


def piece_ax(address, port=0, pieces=1):
    return Ax(id=port, addr=address, len=2 * pieces - 1, size=5, burst=INCR)


def word_mask(words):
    return sum(1 << w for w in words)


async def answers(env, offset):
    """Read a register offset with the master's PSLVERR check off, and tell whether the
    access completed without PSLVERR."""
    dut = env.dut
    master = env.apb.master
    seen = []

    async def watch():
        while True:
            await FallingEdge(dut.clk_i)
            if read_int(dut.apb_psel) and read_int(dut.apb_penable) \
                    and read_int(dut.apb_pready):
                seen.append(read_int(dut.apb_pslverr))
                return

    watcher = cocotb.start_soon(watch())
    master.pslverr_present = False
    try:
        await master.read(offset)
    finally:
        master.pslverr_present = True
    await watcher
    return not seen[0]


async def require_ecc_registers(env):
    if not await answers(env, ECC_CTRL_OFFSET):
        raise AssertionError(f"ECC_CTRL at {ECC_CTRL_OFFSET:#06x} answers PSLVERR, so the "
                             f"inline ECC registers are not built")


async def ecc_counters(env, channel):
    """Command and ECC counters of a channel after a new SNAPSHOT."""
    regmap = env.settings.regmap
    await env.apb.write("CTRL", regmap["CTRL"].pack(snapshot=1))
    await env.clocks(2)
    words = {}
    for reg in regmap:
        if reg.name.startswith((f"CNT{channel}_", f"ECC_CNT{channel}_")):
            words[reg.offset] = await env.apb.read(reg.offset)
    return regmap.counter_fields(channel, words)


def delta(after, before):
    return {name: after[name] - before[name] for name in after}


def split_commands(env, since):
    """Data and check CASes logged from index `since[c]`: Counters of (name, channel, bank,
    row, column), the row taken from the bank's last ACT."""
    data, check = Counter(), Counter()
    for channel, log in enumerate(env.commands):
        open_rows = {}
        for index, (_, _, cmd) in enumerate(log):
            if cmd.name == "ACT":
                open_rows[cmd.bank] = cmd.row
            elif cmd.name in ("RD", "WR") and index >= since[channel]:
                key = (cmd.name, channel, cmd.bank, open_rows.get(cmd.bank), cmd.col)
                (check if ecc.is_check_column(cmd.col) else data)[key] += 1
    return data, check


def group_orders(env, since):
    """For every ECC group written from index `since[c]`, the string of its WRs in issue
    order, "D" for a data WR and "C" for a check WR."""
    orders = {}
    for channel, log in enumerate(env.commands):
        open_rows = {}
        for index, (_, _, cmd) in enumerate(log):
            if cmd.name == "ACT":
                open_rows[cmd.bank] = cmd.row
            elif cmd.name == "WR" and index >= since[channel]:
                checked = ecc.is_check_column(cmd.col)
                group = cmd.col - ecc.CHECK_COLUMN if checked else cmd.col >> 3
                key = (channel, cmd.bank, open_rows.get(cmd.bank), group)
                orders[key] = orders.get(key, "") + ("C" if checked else "D")
    return orders


def marks(env):
    return [len(log) for log in env.commands]


class EccTest(YdmTest):
    """Base of the tests with inline ECC on: the recommended map, a zero fill of `init_rows`
    rows, never-written locations that decode as uncorrectable, and a check of the zero fill
    at the device models after initialization.

    With `preset_codes` the devices start with seeded data and its code everywhere, and
    nothing is filled. Tests use it to spread over every row without the cycles of a large
    zero fill, or to read without writing first."""

    init_rows = 1
    ecc_on = True
    preset_codes = False

    def line(self):
        return RECOMMENDED[self.build]

    def settings(self):
        if self.preset_codes:
            self.init_rows = 0
            unwritten = ecc.codeword_content(seed=self.seed)
        else:
            unwritten = ecc.uncorrectable_content(seed=self.seed)
        rows = self.init_rows if self.ecc_on else 0

        def initial(channel, bank, row, col):
            if row < rows and not ecc.is_check_column(col):
                return bytes(64)
            return unwritten(channel, bank, row, col)

        settings = Settings(build=self.build, ecc=True, unwritten=unwritten, initial=initial)
        settings.fields.update(map_fields(self.line()))
        settings.fields["ECC_CTRL"] = {"ecc_en": int(self.ecc_on), "colhi_pos": self.line()[4]}
        settings.fields["ECC_INIT"] = {"init_rows": self.init_rows}
        return settings

    async def bring_up(self):
        await require_ecc_registers(self.env)
        await super().bring_up()
        if self.ecc_on:
            await self.fill_data_landed()
            self.check_zero_fill()
        self.line_map = self.line()

    async def fill_data_landed(self, limit=200):
        """INIT_DONE rises when the last check WR issues, and its data reaches the device WL
        cycles later."""
        for _ in range(limit):
            if not any(device.writes_in_flight() for device in self.env.devices):
                return
            await self.env.clocks(1)
        raise AssertionError(f"write data of the fill still in flight {limit} cycles after "
                             f"the configuration state ended")

    async def written(self, limit=200):
        """Wait until every write queue is empty and the data of its last check WRs has
        reached the devices, WL + P cycles after the check WRs issue."""
        await self.env.write_queues_empty()
        for _ in range(limit):
            if not any(device.writes_in_flight() for device in self.env.devices):
                return
            await self.env.clocks(1)
        raise AssertionError(f"write data still in flight {limit} cycles after the write "
                             f"queues were empty")

    def check_zero_fill(self):
        for channel, device in enumerate(self.env.devices):
            reads = [c for _, _, c in self.env.commands[channel] if c.name == "RD"]
            assert not reads, f"channel {channel}: zero fill issued {len(reads)} RDs"
            for bank in range(16):
                for row in range(self.init_rows):
                    for col in range(63):
                        key = (bank, row, col)
                        zero = device.peek(*key) == bytes(64)
                        whole = device.written.get(key) == (1 << 64) - 1
                        assert zero and whole, f"channel {channel}: bank {bank} row {row} " \
                                               f"col {col} not wholly written with zero by " \
                                               f"the fill"
            outside = [key for key in device.written
                       if key[1] >= self.init_rows or key[2] == 63]
            assert not outside, f"channel {channel}: the fill wrote {outside[:4]}"

    def address(self, channel, bank, row, col):
        return address_of(self.line_map, channel, bank, row, col)

    async def write_pieces(self, addresses, port=0):
        await play(self.env, {port: [write_item(self.rng, piece_ax(a, port)) for a in addresses]})

    async def read_pieces(self, addresses, port=0, wait_each=False):
        await play(self.env, {port: [read_item(piece_ax(a, port)) for a in addresses]},
                   wait_each=wait_each)

    def key_of(self, address):
        return location(self.line_map, self.cfg.num_channels, address)


@pyuvm.test()
class EccResetValues(EccTest):
    """With ECC_EN at its reset value the ECC registers read their reset values, the
    initialization writes nothing, a piece at column 60 is ordinary memory under the reset
    map, and the ECC counters, logs and interrupt stay at zero through traffic."""

    ecc_on = False

    def line(self):
        return None

    def settings(self):
        return Settings(build=self.build, ecc=True)

    async def bring_up(self):
        pass

    async def body(self):
        env = self.env
        apb = env.apb
        regmap = self.cfg.regmap
        ecc_registers = [r for r in regmap if r.name.startswith("ECC")]
        missing = [r.name for r in ecc_registers if not await answers(env, r.offset)]
        assert not missing, f"{len(missing)} ECC registers answer PSLVERR: {missing}"
        for reg in ecc_registers + [regmap["IRQ_ENABLE"], regmap["IRQ_STATUS"]]:
            value = await apb.read(reg.name)
            assert value == reg.reset, f"{reg.name} resets to {value:#010x}, expected " \
                                       f"{reg.reset:#010x}"
        assert regmap["ECC_CTRL"].reset == 0x0300 and regmap["ECC_INIT"].reset == 1 << 18

        await env.configure()
        writes = [c for log in env.commands for _, _, c in log if c.name == "WR"]
        assert not writes, f"initialization with ECC off issued {len(writes)} WRs"

        amap = self.cfg.address_map()
        addresses = [amap.to_addr(0, bank, 3, col) for bank, col in ((1, 60), (2, 5), (7, 63))]
        since = marks(env)
        await self.write_pieces(addresses)
        # reads that find their writes queued are forwarded and issue no RD
        await self.written()
        await self.read_pieces(addresses)
        data, check = split_commands(env, since)
        columns = Counter()
        for (name, _, _, _, col), count in (data + check).items():
            columns[(name, col)] += count
        for col in (60, 5, 63):
            assert columns[("WR", col)] == 1 and columns[("RD", col)] == 1, \
                f"column {col}: {dict(columns)}"
        assert sum(columns.values()) == 6, f"extra CASes with ECC off: {dict(columns)}"
        for channel in range(self.cfg.num_channels):
            counters = await ecc_counters(env, channel)
            for name in ("ecc_corrected", "ecc_uncorrectable", "ecc_check_rds",
                         "ecc_cache_hits", "ecc_check_wrs"):
                assert counters[name] == 0, f"channel {channel}: {name} {counters[name]}"
            assert await apb.read(f"ECC_LOG_INFO{channel}") == 0
        assert not (await apb.read_fields("IRQ_STATUS"))["ecc_uncorrectable"]


@pyuvm.test()
class EccStaticSettings(EccTest):
    """ECC_CTRL, ECC_FILL and ECC_INIT take writes, with byte strobes, only in the
    configuration state. Outside it they answer PSLVERR and keep their value, ECC_INJECT
    stays writable, and the logs are read-only. After CTRL.DRAIN they are writable again."""

    ecc_on = False

    async def bring_up(self):
        pass

    async def body(self):
        env = self.env
        apb = env.apb
        regmap = self.cfg.regmap
        await require_ecc_registers(env)

        async def writable(name):
            reg = regmap[name]
            old = await apb.read(name)
            value = self.rng.getrandbits(32)
            await apb.write(name, value, strb=0b0011)
            strobed = (value & 0x0000FFFF) | (old & 0xFFFF0000)
            got = await apb.read(name)
            assert got == strobed & reg.mask, f"{name} reads {got:#x} after {value:#x}"

        async def locked(name):
            old = await apb.read(name)
            await apb.write(name, ~old & 0xFFFFFFFF, error=True)
            assert await apb.read(name) == old, f"{name} changed outside the configuration state"

        for name in ECC_STATIC:
            await writable(name)
        await env.configure()
        for name in ECC_STATIC:
            await locked(name)
        inject = regmap["ECC_INJECT"]
        value = inject.pack(channel=1, bit_a=5, bit_b=2, two_bits=1)
        await apb.write("ECC_INJECT", value)
        assert await apb.read("ECC_INJECT") == value
        await apb.write("ECC_INJECT", 0)
        await apb.write("ECC_LOG_ADDR0", 0xFFFFFFFF, error=True)

        await apb.write("CTRL", regmap["CTRL"].pack(drain=1))
        await wait_config_state(apb, 1)
        for name in ECC_STATIC:
            await writable(name)
        for name in ECC_STATIC:
            await apb.write(name, self.cfg.value(name))
        await initialize(apb, self.cfg)
        for name in ECC_STATIC:
            await locked(name)


@pyuvm.test()
class EccZeroFill(EccTest):
    """The zero fill of two rows runs after the initialization sequence and writes every data
    and check piece of those rows (checked at bring-up). Every channel's INIT_DONE reads 0
    until its last check WR has issued and 1 soon after, and STATUS.CFG_STATE falls only once
    every channel has done so. Refresh continues during the fill, and the fill's check WRs
    are gathered, so the fill issues fewer check WRs than data WRs."""

    init_rows = 2
    settle = 24

    async def bring_up(self):
        await require_ecc_registers(self.env)
        await self.env.configure(initialize_now=False)
        await self.watched_fill()
        self.line_map = self.line()

    async def watched_fill(self):
        """Request initialization, poll the status registers until the configuration state
        ends, and check the fill's commands and the status reads against each other."""
        env = self.env
        apb = env.apb
        clock = env.phys[0]
        channels = self.cfg.num_channels
        since = marks(env)
        await apb.write("CTRL", self.cfg.regmap["CTRL"].pack(init=1,
                                                             switch_point=self.cfg.init_point))
        polls = []
        while True:
            start = clock.cycle
            cfg_state = (await apb.read_fields("STATUS"))["cfg_state"]
            done = [(await apb.read_fields(f"CHAN_STATUS{c}"))["init_done"]
                    for c in range(channels)]
            polls.append((start, clock.cycle, cfg_state, done))
            if not cfg_state:
                break
            assert clock.cycle < 40_000, "the configuration state did not end"
        await self.fill_data_landed()
        self.check_zero_fill()

        ends = []
        for channel, log in enumerate(env.commands):
            writes = [cycle for cycle, _, cmd in log[since[channel]:] if cmd.name == "WR"]
            assert writes, f"channel {channel}: no fill WR"
            first, last = writes[0], writes[-1]
            ends.append(last)
            refreshes = [cycle for cycle, _, cmd in log if cmd.name in ("REFPB", "REFAB")
                         and first < cycle < last]
            assert refreshes, f"channel {channel}: no refresh during the fill"
            data, check = split_commands(env, since)
            data_wrs = sum(n for key, n in data.items() if key[0] == "WR" and key[1] == channel)
            check_wrs = sum(n for key, n in check.items() if key[0] == "WR" and key[1] == channel)
            assert data_wrs == self.init_rows * 16 * 56, f"channel {channel}: {data_wrs} data WRs"
            assert self.init_rows * 16 * 7 <= check_wrs < data_wrs, \
                f"channel {channel}: {check_wrs} check WRs for {data_wrs} data WRs"
            for begin, end, _, done in polls:
                if done[channel]:
                    assert end > last, f"channel {channel}: INIT_DONE read 1 in cycles " \
                                       f"{begin} to {end}, before its last fill WR in {last}"
                elif begin > last + self.settle:
                    raise AssertionError(f"channel {channel}: INIT_DONE still 0 in cycle "
                                         f"{begin}, its last fill WR was in {last}")
            self.logger.info(f"channel {channel}: fill WRs from cycle {first} to {last}, "
                             f"{data_wrs} data and {check_wrs} check WRs, "
                             f"{len(refreshes)} refreshes")
        for begin, end, cfg_state, _ in polls:
            if not cfg_state:
                assert end > max(ends), f"CFG_STATE read 0 in cycles {begin} to {end}, " \
                                        f"before the last fill WR in {max(ends)}"

    async def body(self):
        pass


@pyuvm.test()
class EccZeroFillAgain(EccZeroFill):
    """After a drain to the configuration state, a second initialization runs the zero fill
    again, and INIT_DONE reads 0 from its start until the fill's last check WR."""

    init_rows = 1

    async def body(self):
        apb = self.env.apb
        await apb.write("CTRL", self.cfg.regmap["CTRL"].pack(drain=1))
        await wait_config_state(apb, 1)
        assert (await apb.read_fields("CHAN_STATUS0"))["init_done"]
        await self.watched_fill()
        assert not (await apb.read_fields("STATUS"))["cfg_state"]


@pyuvm.test()
class EccZeroFillReset(EccTest):
    """Reset asserted in the middle of the zero fill. The next initialization fills every
    data piece of the rows again, with one check WR per group, before the configuration state
    ends, and the devices hold the zero fill afterwards."""

    init_rows = 1
    cut = 300

    async def bring_up(self):
        env = self.env
        apb = env.apb
        channels = self.cfg.num_channels
        await require_ecc_registers(env)
        await env.configure(initialize_now=False)
        await apb.write("CTRL", self.cfg.regmap["CTRL"].pack(init=1,
                                                             switch_point=self.cfg.init_point))
        requested = env.cycle
        while min(sum(cmd.name == "WR" for _, _, cmd in log) for log in env.commands) < self.cut:
            assert env.cycle - requested < 20_000, "the zero fill did not start"
            await env.clocks(1)
        assert (await apb.read_fields("STATUS"))["cfg_state"]
        for channel in range(channels):
            assert not (await apb.read_fields(f"CHAN_STATUS{channel}"))["init_done"]

        await env.reset()
        since = marks(env)
        await env.configure()
        await self.fill_data_landed()
        self.check_zero_fill()
        self.line_map = self.line()
        data, check = split_commands(env, since)
        for channel in range(channels):
            counts = Counter()
            for (name, chan, *_), n in (data + check).items():
                if chan == channel:
                    counts[name] += n
            assert sum(n for key, n in data.items() if key[1] == channel) \
                == self.init_rows * 16 * 56, f"channel {channel}: {dict(counts)}"
            assert sum(n for key, n in check.items() if key[1] == channel) \
                >= self.init_rows * 16 * 7, f"channel {channel}: {dict(counts)}"

    async def body(self):
        pass


@pyuvm.test()
class EccColumnDecerr(EccTest):
    """Under a map that leaves column bits 5:3 where ECC off has them, pieces mapped to
    columns 56 to 63 answer DECERR: reads return zero data on their beats, a write burst
    answers DECERR and writes only its other pieces. No data CAS reaches those columns.
    Every piece read was written whole first, so the test needs no zero fill."""

    init_rows = 0

    def line(self):
        size = 2048 * self.cfg_channels()
        return ((10, 11), (6, 7), (8, 9), 0, 3, 10 + (self.cfg_channels() - 1).bit_length(),
                size)

    def cfg_channels(self):
        return 4 if self.build == "large" else 1

    async def body(self):
        env = self.env
        since = marks(env)
        bursts = []
        for bank, col in ((0, 54), (5, 60), (9, 52)):
            bursts.append(self.address(0, bank, 0, col))
        await play(env, {0: [write_item(self.rng, piece_ax(a, 0, pieces=4)) for a in bursts]})
        await self.written()
        await play(env, {1: [read_item(piece_ax(a, 1, pieces=4)) for a in bursts]})
        data, _ = split_commands(env, since)
        holes = [key for key in data if key[4] >= 56]
        assert not holes, f"data CASes at check columns: {holes}"
        expected = set()
        for address in bursts:
            for k in range(4):
                key = self.key_of(address + 64 * k)
                if key[3] < 56:
                    expected.add(key)
        for name in ("WR", "RD"):
            seen = {key[1:] for key in data if key[0] == name}
            assert seen == expected, f"{name} at {sorted(seen)}, expected {sorted(expected)}"
        assert env.scoreboard.model.stats["read_pieces"] == len(expected)
        self.logger.info(f"{12 - len(expected)} of 12 pieces answered DECERR")
        assert 12 - len(expected) == 6


@pyuvm.test()
class EccColumnPlacement(EccTest):
    """Under the recommended map, random pieces below MAP_SIZE are written and read back.
    Every data CAS reaches the column that COL_POS and COLHI_POS give, and the check CASes
    reach column 56 + (c >> 3) of the same bank and row. Every piece read was written whole
    first, so the test needs no zero fill."""

    init_rows = 0
    pieces = 24

    async def body(self):
        env = self.env
        top = self.line_map[6] << 20
        channels = self.cfg.num_channels
        addresses, seen = [], set()
        while len(addresses) < self.pieces:
            address = self.rng.randrange(top >> 6) << 6
            key = location(self.line_map, channels, address)
            if key not in seen:
                seen.add(key)
                addresses.append(address)
        expected = Counter(location(self.line_map, channels, a) for a in addresses)
        assert all(key[3] < 56 for key in expected)
        groups = {(c, b, r, 56 + (col >> 3)) for c, b, r, col in expected}

        ports = self.cfg.num_ports
        since = marks(env)
        await play(env, {p: [write_item(self.rng, piece_ax(a, p)) for a in addresses[p::ports]]
                         for p in range(ports)})
        await self.written()
        await play(env, {p: [read_item(piece_ax(a, p)) for a in addresses[p::ports]]
                         for p in range(ports)})
        data, check = split_commands(env, since)
        for name in ("WR", "RD"):
            found = Counter({key[1:]: n for key, n in data.items() if key[0] == name})
            assert found == expected, f"{name}: missing {sorted(expected - found)}, " \
                                      f"unexpected {sorted(found - expected)}"
            check_found = {key[1:] for key in check if key[0] == name}
            assert check_found == groups, f"check {name}s at {sorted(check_found)}, " \
                                          f"expected {sorted(groups)}"


@pyuvm.test()
class EccSequential(EccTest):
    """One port writes and then reads 16 whole ECC groups in address order. The test counts
    data and check CASes at the device models and in the counters and reports utilization
    and the check ratios. Sixteen groups replace no cache line, so it requires one check RD
    per group. The stream is longer than the write queue, so a group can take more than one
    check WR. Each group's WRs must still start with a data WR, end with a check WR and never
    hold two check WRs in a row."""

    groups = 16

    async def body(self):
        env = self.env
        addresses = []
        for index in range(self.groups):
            bank, row = index % 16, index // 16
            addresses += [self.address(0, bank, row, col) for col in range(8)]
        bursts = addresses[::8]
        figures = {}
        for name, item in (("WR", lambda a: write_item(self.rng, piece_ax(a, 0, pieces=8))),
                           ("RD", lambda a: read_item(piece_ax(a, 0, pieces=8)))):
            since = marks(env)
            before = await ecc_counters(env, 0)
            await play(env, {0: [item(a) for a in bursts]})
            if name == "WR":
                await self.written()
            after = await ecc_counters(env, 0)
            change = delta(after, before)
            data, check = split_commands(env, since)
            data_count = sum(n for key, n in data.items() if key[0] == name)
            check_count = sum(n for key, n in check.items() if key[0] == name)
            assert data_count == len(addresses), f"{name}: {data_count} data CASes"
            counter = "ecc_check_wrs" if name == "WR" else "ecc_check_rds"
            cas = "wr_cas" if name == "WR" else "rd_cas"
            assert change[counter] == check_count, \
                f"{counter} counted {change[counter]}, the device saw {check_count}"
            assert change[cas] - change[counter] == data_count
            if name == "RD":
                # the cache was emptied at initialization and holds all 16 groups
                assert check_count == self.groups, f"{check_count} check RDs for " \
                                                   f"{self.groups} groups"
                assert change["ecc_check_rds"] + change["ecc_cache_hits"] == data_count, change
            else:
                assert self.groups <= check_count <= data_count, \
                    f"{check_count} check WRs for {self.groups} groups"
                for key, order in group_orders(env, since).items():
                    assert order[0] == "D" and order[-1] == "C" and "CC" not in order, \
                        f"group {key}: WRs {order}"
            figures[name] = {"utilization": round(change["busy"] / change["cycles"], 4),
                             "check_per_data": round(check_count / data_count, 4)}
        self.logger.info(f"sequential stream with ECC: {figures}")
        env.record("test_ecc_sequential", **{
            f"{name.lower()}_{key}": value for name, values in figures.items()
            for key, value in values.items()})


@pyuvm.test()
class EccSingleBit(EccTest):
    """A data bit of one written piece and a check bit of another are inverted at the device
    model. Both read back corrected with OKAY, ECC_CORRECTED counts the two words, the log
    holds the first error and OVERFLOW, and the device keeps the inverted bits."""

    async def body(self):
        env = self.env
        apb = env.apb
        first = self.address(0, 3, 0, 12)
        second = self.address(0, 6, 0, 41)
        await self.write_pieces([first, second])
        await self.written()
        device = env.devices[0]
        _, bank_a, row_a, col_a = self.key_of(first)
        _, bank_b, row_b, col_b = self.key_of(second)
        data_bit = 64 * 1 + 13
        device.flip(bank_a, row_a, col_a, [data_bit])
        check_col, base = ecc.check_location(col_b)
        device.flip(bank_b, row_b, check_col, [8 * (base + 5) + 2])
        stored = device.peek(bank_a, row_a, col_a)
        before = await ecc_counters(env, 0)

        await self.read_pieces([first, second], wait_each=True)
        change = delta(await ecc_counters(env, 0), before)
        assert change["ecc_corrected"] == 2 and change["ecc_uncorrectable"] == 0, change
        log = await apb.read_fields("ECC_LOG_INFO0")
        where = await apb.read_fields("ECC_LOG_ADDR0")
        assert log["valid"] and log["overflow"] and not log["uncorrectable"] and not log["fill"]
        assert (log["word"], log["syndrome"]) == (1, ecc.COLUMNS[13]), log
        assert (where["bg"] * 4 + where["ba"], where["row"], where["col"]) == \
            (bank_a, row_a, col_a), where
        assert not (await apb.read_fields("IRQ_STATUS"))["ecc_uncorrectable"]
        assert device.peek(bank_a, row_a, col_a) == stored, "corrected data was written back"

        await apb.write("ECC_LOG_INFO0", 1)
        log = await apb.read_fields("ECC_LOG_INFO0")
        assert not log["valid"] and not log["overflow"]
        assert (log["word"], log["syndrome"]) == (1, ecc.COLUMNS[13])


@pyuvm.test()
class EccDoubleBit(EccTest):
    """Two bits of one word of a written piece are inverted at the device model. A read of
    the piece answers SLVERR on every beat, a narrow read of another word answers OKAY, the
    error is counted, logged and raises irq_o, and a full rewrite makes the piece readable."""

    async def body(self):
        env = self.env
        apb = env.apb
        model = env.scoreboard.model
        address = self.address(0, 10, 0, 27)
        await self.write_pieces([address])
        await self.written()
        await apb.write("IRQ_ENABLE", self.cfg.regmap["IRQ_ENABLE"].pack(ecc_uncorrectable=1))
        key = self.key_of(address)
        env.devices[0].flip(*key[1:], [128 + 3, 128 + 40])
        model.error_words[model.map.to_device(address)] = 1 << 2
        before = await ecc_counters(env, 0)

        await self.read_pieces([address])
        await play(env, {1: [read_item(Ax(id=1, addr=address + 40, len=0, size=3))]})
        change = delta(await ecc_counters(env, 0), before)
        assert change["ecc_uncorrectable"] == 1 and change["ecc_corrected"] == 0, change
        assert model.stats["read_pieces_with_errors"] == 1
        log = await apb.read_fields("ECC_LOG_INFO0")
        assert log["valid"] and log["uncorrectable"] and log["word"] == 2
        assert log["syndrome"] == ecc.COLUMNS[3] ^ ecc.COLUMNS[40], log
        assert (await apb.read_fields("IRQ_STATUS"))["ecc_uncorrectable"]
        assert read_int(env.dut.irq_o)
        # the clear takes effect at the end of the access cycle, so irq_o is sampled in the
        # middle of the cycle after it
        await apb.write("IRQ_STATUS", self.cfg.regmap["IRQ_STATUS"].pack(ecc_uncorrectable=1))
        await FallingEdge(env.dut.clk_i)
        assert not read_int(env.dut.irq_o), "irq_o still high in the cycle after its clear"

        await self.write_pieces([address])
        del model.error_words[model.map.to_device(address)]
        await self.read_pieces([address])


@pyuvm.test()
class EccPartialWrites(EccTest):
    """Narrow writes inside the filled rows, some behind a full write to the same piece,
    are merged with their fill: the data reads back and every data WR writes whole words.
    A narrow write to a row outside the fill poisons its word, which then answers SLVERR
    and is logged as a fill, until a write of the whole word."""

    async def body(self):
        env = self.env
        apb = env.apb
        model = env.scoreboard.model
        inside = [self.address(0, bank, 0, col) for bank, col in
                  ((0, 3), (4, 17), (8, 30), (13, 54))]
        items = []
        for index, address in enumerate(inside):
            if index % 2:
                items.append(write_item(self.rng, piece_ax(address)))
            offset = 8 * index + 2
            items.append(write_item(self.rng, Ax(id=0, addr=address + offset, len=0, size=2)))
        await play(env, {0: items})
        await self.read_pieces(inside, port=1)

        before = await ecc_counters(env, 0)
        outside = self.address(0, 5, self.init_rows + 3, 20)
        key = self.key_of(outside)
        word = 4
        env.poisoned.add((key[0], *key[1:], word))
        model.error_words[model.map.to_device(outside)] = 1 << word
        await play(env, {0: [write_item(self.rng, Ax(id=0, addr=outside + 8 * word + 4, len=0,
                                                      size=2))]})
        await self.written()
        await play(env, {1: [read_item(Ax(id=1, addr=outside + 8 * word, len=0, size=3))]})
        change = delta(await ecc_counters(env, 0), before)
        assert change["ecc_uncorrectable"] == 2, change
        log = await apb.read_fields("ECC_LOG_INFO0")
        assert log["valid"] and log["fill"] and log["uncorrectable"] and log["word"] == word
        check_col, base = ecc.check_location(key[3])
        device = env.devices[0]
        data = ecc.words(device.peek(*key[1:]))[word]
        assert device.peek(key[1], key[2], check_col)[base + word] == ecc.poison(data), \
            "the poisoned word's check byte is not the poison pattern"

        await play(env, {0: [write_item(self.rng, Ax(id=0, addr=outside + 8 * word, len=0,
                                                      size=3))]})
        del model.error_words[model.map.to_device(outside)]
        await play(env, {1: [read_item(Ax(id=1, addr=outside + 8 * word, len=0, size=3))]})


@pyuvm.test()
class EccCacheThrash(EccTest):
    """Pairs of back-to-back reads visit 24 ECC groups twice in turn, more groups than the
    16 cache lines hold, after a write of distinct data to each piece. Every read returns
    its data with OKAY, the second pass misses at least the 8 groups that the cache cannot
    hold, and the check RD count at the device matches ECC_CHECK_RDS."""

    groups = 24

    async def body(self):
        env = self.env
        pairs = []
        for index in range(self.groups):
            bank, group = index % 16, 3 * (index // 16)
            pairs.append([self.address(0, bank, 0, 8 * group + k) for k in (1, 6)])
        flat = [a for pair in pairs for a in pair]
        await self.write_pieces(flat)
        await self.written()

        before = await ecc_counters(env, 0)
        since = marks(env)
        for _ in range(2):
            await play(env, {0: [read_item(piece_ax(pair[0], 0, 1)) for pair in pairs],
                             1: [read_item(piece_ax(pair[1], 1, 1)) for pair in pairs]})
        change = delta(await ecc_counters(env, 0), before)
        data, check = split_commands(env, since)
        data_rds = sum(n for key, n in data.items() if key[0] == "RD")
        check_rds = sum(n for key, n in check.items() if key[0] == "RD")
        assert data_rds == 4 * self.groups
        assert check_rds == change["ecc_check_rds"], (check_rds, change)
        # the first pass starts with an empty cache, and the second finds at most 16 groups
        least = self.groups + (self.groups - 16)
        assert check_rds >= least, f"{check_rds} check RDs for two passes over " \
                                   f"{self.groups} groups, at least {least} expected"
        assert change["ecc_check_rds"] + change["ecc_cache_hits"] >= data_rds, change
        assert change["ecc_corrected"] == 0 and change["ecc_uncorrectable"] == 0, change
        self.logger.info(f"cache thrash: {check_rds} check RDs for {data_rds} data RDs")


@pyuvm.test()
class EccInjection(EccTest):
    """ECC_INJECT corrupts the next check WR: one check bit gives corrected reads, two give
    SLVERR, and BIT_B equal to BIT_A with TWO_BITS set corrupts nothing. ARM clears when the
    check WR issues, and the device holds the corrupted check bytes. An injection armed
    before initialization leaves the zero fill intact and stays armed."""

    async def bring_up(self):
        env = self.env
        await require_ecc_registers(env)
        await env.configure(initialize_now=False)
        inject = self.cfg.regmap["ECC_INJECT"]
        await env.apb.write("ECC_INJECT", inject.pack(arm=1, channel=0, bit_a=3))
        await initialize(env.apb, self.cfg)
        await self.fill_data_landed()
        self.check_zero_fill()
        self.line_map = self.line()
        assert (await env.apb.read_fields("ECC_INJECT"))["arm"], "the zero fill cleared ARM"

    async def body(self):
        env = self.env
        apb = env.apb
        model = env.scoreboard.model
        inject = self.cfg.regmap["ECC_INJECT"]
        device = env.devices[0]
        cases = [(self.address(0, 2, 0, 9), dict(bit_a=3), 1 << 3),
                 (self.address(0, 11, 0, 50), dict(bit_a=1, bit_b=6, two_bits=1), 0x42),
                 (self.address(0, 7, 0, 33), dict(bit_a=4, bit_b=4, two_bits=1), 0)]
        for address, fields, flipped in cases:
            key = self.key_of(address)
            env.ecc_checks[0].syndromes.add(flipped)
            await apb.write("ECC_INJECT", inject.pack(arm=1, channel=0, **fields))
            await self.write_pieces([address])
            await self.written()
            assert not (await apb.read_fields("ECC_INJECT"))["arm"], "ARM still set"
            check_col, base = ecc.check_location(key[3])
            stored = device.peek(key[1], key[2], check_col)[base:base + 8]
            expected = bytes(c ^ flipped for c in ecc.encode_piece(device.peek(*key[1:])))
            assert stored == expected, f"{fields}: check bytes {stored.hex()}, expected " \
                                       f"{expected.hex()}"
            if flipped:
                env.tolerated |= {(key[0], *key[1:], w) for w in range(8)}
            if flipped and bin(flipped).count("1") == 2:
                model.error_words[model.map.to_device(address)] = 0xFF
            before = await ecc_counters(env, 0)
            await self.read_pieces([address])
            change = delta(await ecc_counters(env, 0), before)
            corrected = 8 if bin(flipped).count("1") == 1 else 0
            uncorrectable = 8 if bin(flipped).count("1") == 2 else 0
            assert (change["ecc_corrected"], change["ecc_uncorrectable"]) == \
                (corrected, uncorrectable), f"{fields}: {change}"


@pyuvm.test()
class EccPoisonChain(EccTest):
    """A word with two inverted bits at the device is written in part twice, with reads of
    the word between the writes and after each. The first fill poisons the word and the
    second, from the device or forwarded from the first, poisons it again, so every read of
    the word answers SLVERR until a write of the whole word. Reads of other words of the
    piece answer OKAY throughout."""

    async def body(self):
        env = self.env
        model = env.scoreboard.model
        address = self.address(0, 12, 0, 36)
        await self.write_pieces([address])
        await self.written()
        key = self.key_of(address)
        word = 3
        env.devices[0].flip(*key[1:], [64 * word + 7, 64 * word + 50])
        model.error_words[model.map.to_device(address)] = 1 << word
        env.poisoned.add((key[0], *key[1:], word))
        before = await ecc_counters(env, 0)

        def partial(offset):
            return write_item(self.rng, Ax(id=0, addr=address + 8 * word + offset, len=0,
                                           size=1))

        def word_read(index):
            return read_item(Ax(id=1, addr=address + 8 * index, len=0, size=3))

        await play(env, {1: [word_read(word)]})
        await play(env, {0: [partial(2)]})
        await play(env, {1: [word_read(word), word_read(0)]})
        await play(env, {0: [partial(6)]})
        await play(env, {1: [word_read(word), word_read(7)]})
        await self.written()
        await play(env, {1: [word_read(word)]})
        change = delta(await ecc_counters(env, 0), before)
        assert change["ecc_uncorrectable"] >= 2, change
        assert model.stats["read_pieces_with_errors"] == 4

        await play(env, {0: [write_item(self.rng, Ax(id=0, addr=address + 8 * word, len=0,
                                                      size=3))]})
        del model.error_words[model.map.to_device(address)]
        await play(env, {1: [word_read(word)]})


@pyuvm.test()
class EccGroupTraffic(EccTest):
    """Two ports send random reads and writes, full and narrow, to the pieces of three ECC
    groups, so reads and writes of one group meet its check RDs and check WRs in every
    order. Every read is checked against the reference model, no word decodes with an
    error, and the check bytes agree with the data at the end."""

    items = 60

    async def body(self):
        env = self.env
        blocks = [self.address(0, bank, 0, 8 * group + col)
                  for bank, group in ((2, 1), (2, 4), (13, 6)) for col in range(8)]
        before = await ecc_counters(env, 0)
        env.backpressure(rready=0.1, bready=0.1, wgap=0.1)
        await play(env, self.traffic(blocks))
        await self.written()
        await self.read_pieces(blocks)
        change = delta(await ecc_counters(env, 0), before)
        assert change["ecc_corrected"] == 0 and change["ecc_uncorrectable"] == 0, change
        assert change["ecc_check_wrs"] > 0 and change["ecc_check_rds"] > 0, change

    def traffic(self, blocks):
        traffic = Traffic(self.rng, blocks, ids=4, read_share=0.5, sizes=(2, 3, 5),
                          lengths=(1, 2))
        return {port: traffic.items(self.items) for port in range(2)}
