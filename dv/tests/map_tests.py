from collections import Counter

import pyuvm

from env.base_test import YdmTest
from env.config import initialize
from env.sequences import play, read_item, write_item
from model.burst import Ax

from control_tests import wait_config_state

MAP_REGISTERS = ("MAP_CHAN", "MAP_BANK", "MAP_ROWCOL", "MAP_XOR", "MAP_XOR_EN", "MAP_SIZE")
COLUMN_BITS = 6
ROW_BITS = 18

# one map per line: channel bits, bank-group bits, bank bits, column, row, hash enable and
# hash sources; every field leaves its reset position in at least one map, and every bank
# index bit is hashed in one map and not in another
LARGE_MAPS = [
    ((0, 1), (2, 3), (4, 5), 6, 12, 0xF, (12, 13, 14, 15)),
    ((28, 29), (6, 8), (7, 9), 0, 10, 0xA, (20, 0, 27, 11)),
    ((21, 22), (18, 23), (20, 19), 24, 0, 0x5, (3, 17, 29, 5)),
    ((9, 8), (29, 28), (0, 1), 2, 10, 0x0, (2, 3, 4, 5)),
]
# the channel positions of the one-channel build are ignored, so they overlap the row here
SMALL_MAPS = [
    ((26, 27), (0, 1), (2, 3), 4, 10, 0xF, (10, 11, 12, 13)),
    ((0, 1), (24, 26), (25, 27), 18, 0, 0xA, (3, 0, 9, 19)),
    ((5, 6), (26, 27), (0, 1), 2, 8, 0x0, (2, 3, 4, 5)),
]
# every field of the device address is reachable below these sizes
MEM_SIZE_MB = {"large": 65536, "small": 16384}


def map_fields(line, size):
    chan, bg, ba, col, row, xor_en, xor_pos = line
    return {
        "MAP_CHAN": {"chan_pos0": chan[0], "chan_pos1": chan[1]},
        "MAP_BANK": {"bg_pos0": bg[0], "bg_pos1": bg[1], "ba_pos0": ba[0], "ba_pos1": ba[1]},
        "MAP_ROWCOL": {"col_pos": col, "row_pos": row},
        "MAP_XOR": {f"xor_pos{b}": xor_pos[b] for b in range(4)},
        "MAP_XOR_EN": {"xor_en": xor_en},
        "MAP_SIZE": {"mem_size_mb": size},
    }


def expected_location(line, channels, address):
    """(channel, bank, row, column) of a byte address under one map line, as the address map
    section of the specification gives it."""
    chan, bg, ba, col, row, xor_en, xor_pos = line
    piece = address >> 6

    def bit(position):
        return (piece >> position) & 1

    channel = 0
    for index in range((channels - 1).bit_length()):
        channel |= bit(chan[index]) << index
    bank = (bit(bg[1]) << 3) | (bit(bg[0]) << 2) | (bit(ba[1]) << 1) | bit(ba[0])
    for index in range(4):
        if (xor_en >> index) & 1 and bit(xor_pos[index]):
            bank ^= 1 << index
    column = (piece >> col) & ((1 << COLUMN_BITS) - 1)
    row_value = (piece >> row) & ((1 << ROW_BITS) - 1)
    return channel, bank, row_value, column


def column_locations(commands, names, since):
    """(channel, bank, row, column) of every RD or WR logged from index `since[c]` on, the row
    taken from the last ACT of the bank."""
    found = Counter()
    for channel, log in enumerate(commands):
        # replay from the start, so the row of a bank opened before the mark is known
        open_rows = {}
        for index, (_, _, cmd) in enumerate(log):
            if cmd.name == "ACT":
                open_rows[cmd.bank] = cmd.row
            elif cmd.name in names and index >= since[channel]:
                found[(channel, cmd.bank, open_rows.get(cmd.bank), cmd.col)] += 1
    return found


@pyuvm.test()
class AddressMapFields(YdmTest):
    """Several address maps are programmed in turn, each in the configuration state after
    CTRL.DRAIN. Under each map one write and then one read of random pieces must reach the
    channel, bank group, bank, row and column that the specification's map gives, which
    the test computes from the programmed fields. Read data is checked against the
    reference model."""

    max_cycles = 120_000
    pieces = 24

    def settings(self):
        settings = super().settings()
        self.lines = LARGE_MAPS if self.build == "large" else SMALL_MAPS
        settings.fields.update(map_fields(self.lines[0], MEM_SIZE_MB[self.build]))
        return settings

    def addresses(self, line):
        """Random pieces inside the memory size, no two at one device location."""
        top = MEM_SIZE_MB[self.build] << 20
        chosen = []
        seen = set()
        while len(chosen) < self.pieces:
            address = self.rng.randrange(top >> 6) << 6
            location = expected_location(line, self.cfg.num_channels, address)
            if location in seen:
                continue
            seen.add(location)
            chosen.append(address)
        return chosen

    async def wait_columns(self, name, expected, since, limit=20_000):
        env = self.env
        start = env.cycle
        while sum(column_locations(env.commands, (name,), since).values()) < len(expected):
            if env.cycle - start > limit:
                break
            await env.clocks(16)
        return column_locations(env.commands, (name,), since)

    async def remap(self, line):
        env = self.env
        apb = env.apb
        regmap = self.cfg.regmap
        await env.quiesce()
        await apb.write("CTRL", regmap["CTRL"].pack(drain=1))
        await wait_config_state(apb, 1)
        self.cfg.fields.update(map_fields(line, MEM_SIZE_MB[self.build]))
        for name in MAP_REGISTERS:
            await apb.write(name, self.cfg.value(name))
            assert await apb.read(name) == self.cfg.value(name), f"{name} not written"
        env.scoreboard.model.map = self.cfg.address_map()
        await initialize(apb, self.cfg)

    async def body(self):
        env = self.env
        ports = self.cfg.num_ports
        channels = self.cfg.num_channels
        for index, line in enumerate(self.lines):
            if index:
                await self.remap(line)
            addresses = self.addresses(line)
            expected = Counter(expected_location(line, channels, a) for a in addresses)

            # writes, each to its own location, so none merges and none is forwarded later
            since = [len(log) for log in env.commands]
            await play(env, {p: [write_item(self.rng, Ax(id=p, addr=a, len=1, size=5))
                                 for a in addresses[p::ports]] for p in range(ports)})
            written = await self.wait_columns("WR", expected, since)
            assert written == expected, \
                f"map {index} {line}: WR locations differ from the map, " \
                f"missing {sorted(expected - written)}, unexpected {sorted(written - expected)}"

            # reads of the same pieces find the write queue empty and go to the device
            since = [len(log) for log in env.commands]
            await play(env, {p: [read_item(Ax(id=p + 8, addr=a, len=1, size=5))
                                 for a in addresses[p::ports]] for p in range(ports)})
            read = await self.wait_columns("RD", expected, since)
            assert read == expected, \
                f"map {index} {line}: RD locations differ from the map, " \
                f"missing {sorted(expected - read)}, unexpected {sorted(read - expected)}"
            self.logger.info(f"map {index} {line}: {len(addresses)} pieces at their locations")
