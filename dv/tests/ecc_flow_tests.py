import random
from collections import defaultdict

import cocotb
import pyuvm

from env.config import Program
from env.monitor import read_int
from env.sequences import play, read_item, write_item
from model import ecc
from model.burst import Ax
from ops_tests import switch
from progress_tests import ProgressTest

from ecc_tests import EccTest, delta, ecc_counters, piece_ax


def write_cycles(check):
    """Data WR cycles of every piece seen by an ECC command check, carried or not."""
    found = defaultdict(list)
    for key, pairs in check.carried.items():
        found[key] += [data for data, _ in pairs]
    for key in check.pending_pieces():
        found[key].append(check.pieces[key].pending.cycle)
    for cycles in found.values():
        cycles.sort()
    return found


def pending_at(check, cycle, fill_keys, banks=None):
    """Writes whose check WR was still to issue in `cycle`, and fills of the pieces
    `fill_keys` whose data RD had issued while their write's data WR had not."""
    def wanted(key):
        return banks is None or key[0] in banks

    waiting = 0
    for key, pairs in check.carried.items():
        if wanted(key):
            waiting += sum(1 for data, carried in pairs if data < cycle < carried)
    for key in check.pending_pieces():
        if wanted(key) and check.pieces[key].pending.cycle < cycle:
            waiting += 1
    writes = write_cycles(check)
    fills = 0
    for read in check.data_reads:
        key = (read.bank, read.row, read.col)
        if key not in fill_keys or not wanted(key) or read.cycle >= cycle:
            continue
        later = [data for data in writes.get(key, []) if data > read.cycle]
        if not later or later[0] > cycle:
            fills += 1
    return waiting, fills


class EccFlowTest(EccTest):
    """Mixed traffic on channel 0 that keeps check WRs and fills pending: whole-piece writes
    and reads of the pieces of ECC groups 0 to 3 of `banks`, and 4-byte writes, each of
    which needs a fill, to groups 4 to 6, with light backpressure. Only the fills read the
    partly written pieces until the end, when every one of them is read back."""

    banks = (1, 6, 11)

    def build_pieces(self):
        self.full_pieces = [self.address(0, bank, 0, col)
                            for bank in self.banks for col in range(32)]
        self.partial_pieces = [self.address(0, bank, 0, col)
                               for bank in self.banks for col in range(32, 56)]
        self.fill_keys = {self.key_of(a)[1:] for a in self.partial_pieces}

    def item(self, rng):
        burst_id = rng.randrange(4)
        roll = rng.random()
        if roll < 0.35:
            return write_item(rng, Ax(id=burst_id, addr=rng.choice(self.full_pieces), len=1,
                                      size=5))
        if roll < 0.6:
            address = rng.choice(self.partial_pieces) + 4 * rng.randrange(16)
            return write_item(rng, Ax(id=burst_id, addr=address, len=0, size=2))
        return read_item(Ax(id=burst_id, addr=rng.choice(self.full_pieces), len=1, size=5))

    def stream(self, rng):
        while self.running:
            yield self.item(rng)

    def start_traffic(self):
        self.env.backpressure(rready=0.1, bready=0.1, wgap=0.1)
        self.running = True
        per_port = {port: self.stream(random.Random(self.rng.random()))
                    for port in range(self.cfg.num_ports)}
        return cocotb.start_soon(play(self.env, per_port))

    async def stop_traffic(self, traffic):
        self.running = False
        await traffic
        await self.written()
        await self.read_pieces(self.partial_pieces)

    def pending(self, cycle, banks=None):
        return pending_at(self.env.ecc_checks[0], cycle, self.fill_keys, banks)

    async def wait_pending(self, limit=4000):
        """Wait for a cycle in which channel 0 has a write waiting for its check WR and a
        fill waiting for its merge."""
        start = self.env.cycle
        while self.env.cycle - start < limit:
            waiting, fills = self.pending(self.env.cycle)
            if waiting and fills:
                return waiting, fills
            await self.env.clocks(2)
        raise AssertionError(f"no cycle in {limit} with a check WR and a fill pending")

    async def no_errors(self):
        counters = await ecc_counters(self.env, 0)
        assert counters["ecc_corrected"] == 0 and counters["ecc_uncorrectable"] == 0, counters


class EccSwitch(EccFlowTest):
    """A switch to point 1 requested while check WRs and fills are pending, under traffic
    that goes on at the new point."""

    hold = False

    def settings(self):
        settings = super().settings()
        if self.hold:
            settings.program = Program.build(switch="switch_hold")
        return settings

    async def body(self):
        env = self.env
        self.build_pieces()
        traffic = self.start_traffic()
        await env.clocks(200)
        before = await self.wait_pending()
        requested, done = await switch(env, 1)
        await env.clocks(600)
        await self.stop_traffic(traffic)
        frequency = env.phys[0].freq_log[-1]["request"]
        across = self.pending(frequency)
        self.logger.info(f"switch requested in cycle {requested} with {before} (check WRs, "
                         f"fills) pending, frequency request in cycle {frequency} with "
                         f"{across}, switch done in cycle {done}")
        if self.hold:
            assert across != (0, 0), "the held queues kept no check WR or fill across the " \
                                     "switch"
        else:
            assert across == (0, 0), f"{across} (check WRs, fills) still pending after the " \
                                     f"drain"
        await self.no_errors()


@pyuvm.test()
class EccSwitchDrain(EccSwitch):
    """A switch whose sequence drains the queues, requested with check WRs and fills
    pending. Every check WR and every fill's write has issued by the frequency request."""


@pyuvm.test()
class EccSwitchHold(EccSwitch):
    """A switch whose sequence holds the queues, requested with check WRs and fills
    pending. Some of them stay pending across the frequency change and issue at point 1."""

    hold = True


@pyuvm.test()
class EccUpdateMidStream(EccFlowTest):
    """A PHY update requested while check WRs and fills are pending. The acknowledge waits
    for the commands already issued, the queued check WRs and fills issue after it, and
    no command is issued while it is high."""

    async def body(self):
        env = self.env
        phy = env.phys[0]
        self.build_pieces()
        traffic = self.start_traffic()
        await env.clocks(200)
        before = await self.wait_pending()
        grants = len(phy.grant_log)
        phy.request("update", 200)
        for _ in range(4000):
            if len(phy.grant_log) > grants:
                break
            await env.clocks(4)
        else:
            raise AssertionError("the PHY update was not granted")
        await env.clocks(600)
        await self.stop_traffic(traffic)
        grant = phy.grant_log[grants]
        held = self.pending(grant["grant"])
        self.logger.info(f"update requested with {before} (check WRs, fills) pending, "
                         f"acknowledged in cycle {grant['grant']} with {held}")
        assert held != (0, 0), "no check WR or fill was pending across the update"
        await self.no_errors()


@pyuvm.test()
class EccResetPending(EccFlowTest):
    """Reset asserted while check WRs and fills are pending. The next initialization
    zero-fills the rows again, so every data and check piece of the filled rows holds zero,
    and traffic after it reads back with no ECC error."""

    # written bytes are undefined after a reset, which the consistency check cannot express
    consistency = False
    max_cycles = 80_000

    async def body(self):
        env = self.env
        self.build_pieces()
        self.running = True
        rng = random.Random(self.rng.random())
        tasks = env.launch({port: [self.item(rng) for _ in range(60)]
                            for port in range(self.cfg.num_ports)})
        await env.clocks(200)
        before = await self.wait_pending()
        for task in tasks:
            if not task.done():
                task.cancel()
        await env.reset()
        await env.configure()
        await self.fill_data_landed()
        self.logger.info(f"reset with {before} (check WRs, fills) pending")

        for device in env.devices:
            wrong = [(bank, row, col) for bank in range(16) for row in range(self.init_rows)
                     for col in range(ecc.LAST_CHECK_COLUMN + 1)
                     if device.peek(bank, row, col) != bytes(64)]
            assert not wrong, f"channel {device.channel}: pieces not zero after the zero " \
                              f"fill that followed the reset: {wrong[:6]}"
        assert await env.apb.read("ECC_LOG_INFO0") == 0
        await self.no_errors()

        traffic = self.start_traffic()
        await env.clocks(1500)
        await self.stop_traffic(traffic)
        await self.read_pieces(self.full_pieces)
        await self.no_errors()
        device = env.devices[0]
        for bank in self.banks:
            for col in range(ecc.DATA_COLUMNS):
                piece = device.peek(bank, 0, col)
                check_col, _ = ecc.check_location(col)
                checks = ecc.checks_of(device.peek(bank, 0, check_col), col)
                status = ecc.piece_status(piece, checks)
                assert status == ecc.CLEAN, f"bank {bank} col {col}: {status} after traffic"


class EccStates(EccTest):
    """Base of the tests that sweep the arrival of reads and writes across the commands of
    earlier writes to the same pieces."""

    def arrivals(self):
        seen = defaultdict(list)

        def listen(event):
            if event.kind in ("ar", "aw"):
                seen[event.fields["ax"].addr & ~63].append((event.kind, event.port,
                                                            event.cycle))
        self.env.monitor.listeners.append(listen)
        return seen

    def commands_of(self, address):
        """(data WR, check WR) cycle pairs and data RD cycles of the piece at `address`."""
        check = self.env.ecc_checks[0]
        key = self.key_of(address)[1:]
        pairs = list(check.carried.get(key, []))
        reads = [r.cycle for r in check.data_reads if (r.bank, r.row, r.col) == key]
        return pairs, reads


def states_of(cycle, start, pairs, window=6):
    """Where a request whose address handshake is in `cycle` finds the first write to its
    piece issued from `start`: before its data WR, between its data WR and its check WR,
    within `window` cycles of its check WR (which can hold as well as one of the others),
    or after the check WR."""
    after = [(data, check) for data, check in pairs if check >= start]
    if not after:
        return {"unknown"}
    data, check = after[0]
    found = set()
    if abs(cycle - check) <= window:
        found.add("at check WR")
    if cycle < data:
        found.add("before data WR")
    elif cycle < check:
        found.add("check pending")
    else:
        found.add("after")
    return found


@pyuvm.test()
class EccFillStates(EccStates):
    """A 4-byte write to a fresh piece, which needs a fill, and a read of the whole piece
    from the other port after 0 to 72 cycles, so that reads arrive while the fill is
    pending, after the data WR with the check WR pending, and as the check WR issues. Then
    chains of partial writes to one piece, to one word and to different words, with reads
    between them, joined by an unaligned burst, a strobed write and a narrow INCR burst. The
    reference model checks every read."""

    async def body(self):
        env = self.env
        seen = self.arrivals()
        states = defaultdict(int)
        for index, delay in enumerate(range(0, 75, 3)):
            address = self.address(0, index % 16, 0, 30 + index)
            start = env.cycle
            write = env.launch({0: [write_item(self.rng, Ax(
                id=0, addr=address + 8 * (index % 8) + 2, len=0, size=2))]})
            await env.clocks(delay)
            read = env.launch({1: [read_item(piece_ax(address, 1))]})
            for task in write + read:
                await task
            await self.written()
            pairs, _ = self.commands_of(address)
            ar = [cycle for kind, _, cycle in seen[address] if kind == "ar"][-1]
            for state in states_of(ar, start, pairs):
                states[state] += 1
        self.logger.info(f"reads by the state of the partial write they met: {dict(states)}")
        for state in ("before data WR", "check pending", "at check WR"):
            assert states[state], f"no read arrived {state}: {dict(states)}"

        chain = self.address(0, 9, 0, 45)
        items = []
        for offset in (2, 3, 9, 22, 40, 63, 0, 5):
            items.append(write_item(self.rng, Ax(id=0, addr=chain + offset, len=0, size=0)))
        reads = [read_item(Ax(id=1, addr=chain + 8 * (k % 8), len=0, size=3))
                 for k in range(12)]
        # an unaligned burst over two pieces and a strobed whole-piece write join the chain
        items.append(write_item(self.rng, Ax(id=0, addr=chain - 64 + 36, len=1, size=5)))
        items.append(write_item(self.rng, piece_ax(chain, 0), strobe_density=0.5))
        items.append(write_item(self.rng, Ax(id=0, addr=chain + 1, len=5, size=2)))
        start = env.cycle
        await play(env, {0: items, 1: reads})
        await self.written()
        await self.read_pieces([chain - 64, chain], port=1)
        pairs, _ = self.commands_of(chain)
        assert any(data > start for data, _ in pairs), "the chain wrote nothing to its piece"


@pyuvm.test()
class EccGatherRace(EccStates):
    """Whole-piece writes to the eight pieces of an ECC group, then, 0 to 60 cycles later,
    reads of two of the pieces, a whole write to one and a 4-byte write to another from the
    other port, so that reads and writes of the group arrive while its check WR gathers
    and issues. A fresh group is used for every delay. The reference model checks every
    read, and the watchdog fails a hang."""

    async def body(self):
        env = self.env
        seen = self.arrivals()
        states = defaultdict(int)
        for index, delay in enumerate(range(0, 64, 4)):
            bank, group = index % 16, index // 16
            pieces = [self.address(0, bank, 0, 8 * group + k) for k in range(8)]
            start = env.cycle
            first = env.launch({0: [write_item(self.rng, piece_ax(a, 0)) for a in pieces]})
            await env.clocks(delay)
            second = env.launch({1: [read_item(piece_ax(pieces[3], 1)),
                                     write_item(self.rng, piece_ax(pieces[5], 1)),
                                     read_item(piece_ax(pieces[5], 1)),
                                     write_item(self.rng, Ax(id=1, addr=pieces[6] + 12, len=0,
                                                             size=2)),
                                     read_item(piece_ax(pieces[0], 1))]})
            for task in first + second:
                await task
            await self.written()
            for target in (pieces[3], pieces[5], pieces[0]):
                pairs, _ = self.commands_of(target)
                for kind, port, cycle in seen[target]:
                    if port == 1 and cycle >= start:
                        for state in states_of(cycle, start, pairs):
                            states[(kind, state)] += 1
        await self.read_pieces([self.address(0, i % 16, 0, 8 * (i // 16) + k)
                                for i in range(16) for k in range(8)], port=1)
        self.logger.info(f"requests by the state of the group's first write: {dict(states)}")
        for kind, name in (("ar", "read"), ("aw", "write")):
            assert states[(kind, "at check WR")] or states[(kind, "check pending")], \
                f"no {name} arrived with the check WR of its piece's write pending: " \
                f"{dict(states)}"


@pyuvm.test()
class EccFillErrors(EccTest):
    """Errors under fills and reads, each in its own piece, written whole before: a data
    bit and a check bit under a fill are corrected and merged, two check bits under a fill
    poison the word, two data bits in a word that the fill does not need are not reported
    until a read needs the word, and two check bits under a read give SLVERR. The counters,
    the log (first error a fill) and the interrupt follow."""

    async def body(self):
        env = self.env
        apb = env.apb
        model = env.scoreboard.model
        device = env.devices[0]
        names = ("data_fill", "check_fill", "double_fill", "unneeded", "double_read")
        addresses = {name: self.address(0, 2 + k, 0, 11 + 9 * k)
                     for k, name in enumerate(names)}
        await self.write_pieces(list(addresses.values()))
        await self.written()
        await apb.write("IRQ_ENABLE", self.cfg.regmap["IRQ_ENABLE"].pack(ecc_uncorrectable=1))

        def key(name):
            return self.key_of(addresses[name])

        def check_flip(name, word, bits):
            _, bank, row, col = key(name)
            check_col, base = ecc.check_location(col)
            device.flip(bank, row, check_col, [8 * (base + word) + b for b in bits])

        device.flip(*key("data_fill")[1:], [64 * 2 + 29])
        check_flip("check_fill", 5, [6])
        check_flip("double_fill", 1, [0, 4])
        device.flip(*key("unneeded")[1:], [64 * 6 + 1, 64 * 6 + 60])
        check_flip("double_read", 7, [2, 3])
        for name, word in (("double_fill", 1), ("unneeded", 6), ("double_read", 7)):
            model.error_words[model.map.to_device(addresses[name])] = 1 << word
        env.poisoned.add((0, *key("double_fill")[1:], 1))
        env.tolerated |= {(0, *key("unneeded")[1:], 6), (0, *key("double_read")[1:], 7)}
        before = await ecc_counters(env, 0)

        def narrow(name, word):
            return write_item(self.rng, Ax(id=0, addr=addresses[name] + 8 * word + 4, len=0,
                                           size=2))

        await play(env, {0: [narrow("data_fill", 2)]})
        await self.written()
        await play(env, {0: [narrow("check_fill", 5), narrow("double_fill", 1),
                             narrow("unneeded", 0)]})
        await self.written()
        change = delta(await ecc_counters(env, 0), before)
        assert (change["ecc_corrected"], change["ecc_uncorrectable"]) == (2, 1), change
        log = await apb.read_fields("ECC_LOG_INFO0")
        assert log["valid"] and log["overflow"] and log["fill"] and not log["uncorrectable"]
        assert (log["word"], log["syndrome"]) == (2, ecc.COLUMNS[29]), log
        where = await apb.read_fields("ECC_LOG_ADDR0")
        _, bank, row, col = key("data_fill")
        assert (where["bg"] * 4 + where["ba"], where["row"], where["col"]) == (bank, row, col)
        assert (await apb.read_fields("IRQ_STATUS"))["ecc_uncorrectable"]
        _, bank, row, col = key("double_fill")
        check_col, base = ecc.check_location(col)
        stored = ecc.words(device.peek(bank, row, col))[1]
        assert device.peek(bank, row, check_col)[base + 1] == ecc.poison(stored), \
            "the word that the fill found uncorrectable was not poisoned"

        reads = [Ax(id=1, addr=addresses["data_fill"], len=1, size=5),
                 Ax(id=1, addr=addresses["check_fill"], len=1, size=5),
                 Ax(id=1, addr=addresses["double_fill"] + 8, len=0, size=3),
                 Ax(id=1, addr=addresses["unneeded"], len=0, size=3),
                 Ax(id=1, addr=addresses["unneeded"] + 48, len=0, size=3),
                 Ax(id=1, addr=addresses["double_read"], len=1, size=5)]
        await play(env, {1: [read_item(ax) for ax in reads]})
        change = delta(await ecc_counters(env, 0), before)
        assert (change["ecc_corrected"], change["ecc_uncorrectable"]) == (2, 4), change
        assert model.stats["read_pieces_with_errors"] == 3


@pyuvm.test()
class EccReadWindow(EccTest):
    """Back-to-back reads of the eight pieces of one ECC group from one port, while the
    other port reads one piece of each of 20 other groups, so that the group's reads are in
    insertion while check RDs take and replace lines. The devices hold distinct seeded data
    and its code, so a read decoded against another group's line reports errors. Three
    rounds."""

    preset_codes = True

    async def body(self):
        env = self.env
        target = [self.address(0, 0, 0, k) for k in range(8)]
        others = [self.address(0, 1 + i % 15, 0, 8 * (i // 15) + i % 8) for i in range(20)]
        before = await ecc_counters(env, 0)
        for _ in range(3):
            await play(env, {0: [read_item(piece_ax(a, 0)) for a in target],
                             1: [read_item(piece_ax(a, 1)) for a in others]})
        change = delta(await ecc_counters(env, 0), before)
        assert change["ecc_corrected"] == 0 and change["ecc_uncorrectable"] == 0, change
        stats = env.ecc_checks[0].check()
        self.logger.info(f"read window: {change['ecc_check_rds']} check RDs, "
                         f"{change['ecc_cache_hits']} cache hits, checker {stats}")
        assert stats["evicting_check_rd"] > 0, "no check RD replaced a line"


@pyuvm.test()
class EccRandomTraffic(EccTest):
    """Every port sends uniform random 64-byte accesses over the memory below MAP_SIZE, two
    reads per write, at point 0 with the scheduler settings recommended for bandwidth. The
    test reports each channel's data-bus utilization and its check RDs per data RD and
    check WRs per data WR. No target is set for them."""

    preset_codes = True
    max_cycles = 40_000
    warmup = 500
    window = 3000
    recommended = {"SCHED_AGE": {"age_cap": 2048},
                   "SCHED_WM": {"wr_high_wm": 46, "wr_low_wm": 30, "min_batch": 8},
                   "SCHED_PAGE": {"page_policy": 2, "fast_act_en": 1}}

    def settings(self):
        settings = super().settings()
        if self.build == "large":
            for register, values in self.recommended.items():
                settings.fields.setdefault(register, {}).update(values)
        return settings

    async def body(self):
        env = self.env
        size = self.line_map[6] << 20
        self.running = True

        def stream(rng):
            index = 0
            while self.running:
                ax = Ax(id=index % 16, addr=rng.randrange(size // 64) * 64, len=1, size=5)
                yield write_item(rng, ax) if index % 3 == 2 else read_item(ax)
                index += 1
        per_port = {port: stream(random.Random(self.rng.random()))
                    for port in range(self.cfg.num_ports)}
        traffic = cocotb.start_soon(play(env, per_port))
        await env.clocks(self.warmup)
        before = [await ecc_counters(env, c) for c in range(self.cfg.num_channels)]
        await env.clocks(self.window)
        after = [await ecc_counters(env, c) for c in range(self.cfg.num_channels)]
        self.running = False
        await traffic

        figures = []
        for channel in range(self.cfg.num_channels):
            change = delta(after[channel], before[channel])
            data_rds = change["rd_cas"] - change["ecc_check_rds"]
            data_wrs = change["wr_cas"] - change["ecc_check_wrs"]
            assert data_rds > 0 and data_wrs > 0, change
            assert change["ecc_corrected"] == 0 and change["ecc_uncorrectable"] == 0, change
            figures.append({"channel": channel,
                            "utilization": round(change["busy"] / change["cycles"], 4),
                            "check_rd_per_data_rd": round(change["ecc_check_rds"] / data_rds, 4),
                            "check_wr_per_data_wr": round(change["ecc_check_wrs"] / data_wrs, 4)})
        self.logger.info(f"random traffic with ECC: {figures}")
        env.record(f"test_ecc_random_{self.build}", channels=figures, window=self.window,
                   build=self.build)


@pyuvm.test()
class EccSequentialStream(EccTest):
    """One port streams sequential 64-byte reads to channel 0, and then sequential 64-byte
    writes, under the recommended map with refresh running. The test reports the
    channel's data-bus utilization and its check RDs per data RD and check WRs per data WR
    over a window of each stream. No target is set for them."""

    preset_codes = True
    max_cycles = 40_000
    warmup = 500
    window = 3000

    def piece_address(self, index):
        # every piece address bit but the channel bits, so the stream stays on channel 0
        channel_bits = self.line_map[0][:(self.cfg.num_channels - 1).bit_length()]
        piece = 0
        for bit in range(34):
            if bit in channel_bits:
                continue
            piece |= (index & 1) << bit
            index >>= 1
        return piece << 6

    async def measure(self, write):
        env = self.env
        agent = env.agent(0)
        agent.driver.limit = 64
        self.running = True

        def stream(rng):
            index = self.next_index
            while self.running:
                ax = Ax(id=index % 8, addr=self.piece_address(index), len=1, size=5)
                yield write_item(rng, ax) if write else read_item(ax)
                index += 1
            self.next_index = index
        traffic = cocotb.start_soon(play(env, {0: stream(random.Random(self.rng.random()))}))
        await env.clocks(self.warmup)
        before = await ecc_counters(env, 0)
        await env.clocks(self.window)
        change = delta(await ecc_counters(env, 0), before)
        self.running = False
        await traffic
        await self.written()
        cas, checks = ("wr_cas", "ecc_check_wrs") if write else ("rd_cas", "ecc_check_rds")
        data = change[cas] - change[checks]
        assert data > 0, change
        assert change["ecc_corrected"] == 0 and change["ecc_uncorrectable"] == 0, change
        return {"utilization": round(change["busy"] / change["cycles"], 4),
                "check_per_data": round(change[checks] / data, 4),
                "refreshes": change["refreshes"]}

    async def body(self):
        self.next_index = 0
        figures = {"read": await self.measure(write=False)}
        figures["write"] = await self.measure(write=True)
        self.logger.info(f"sequential streams with ECC: {figures}")
        for name, values in figures.items():
            assert values["refreshes"] > 0, f"no refresh in the {name} window"
        self.env.record(f"test_ecc_sequential_stream_{self.build}", window=self.window,
                        build=self.build, **figures)


class FreshPieces:
    """Picks data pieces of a channel that the test has not used yet."""

    def fresh(self, rng, channel=0, banks=range(16)):
        while True:
            key = (channel, rng.choice(list(banks)), rng.randrange(1, 1 << 12),
                   rng.randrange(ecc.DATA_COLUMNS))
            if key not in self.used:
                self.used.add(key)
                return self.address(*key)


@pyuvm.test()
class EccProgress(FreshPieces, ProgressTest, EccTest):
    """Reads, whole writes and 4-byte writes on fresh pieces from every port for 5,000
    cycles, with an age cap of 128. Every tracked write must have its check WR within the
    bound of the specification with B replaced by B_E, counted from the cycle by which it is
    the oldest urgent entry, and every request is held to the aging bound."""

    preset_codes = True
    stall_limit = 8000

    def stream(self, rng):
        index = 0
        while self.running:
            index += 1
            if index % 5 == 0:
                address = self.fresh(rng) + 8 * rng.randrange(8) + 2
                yield write_item(rng, Ax(id=index % 8, addr=address, len=0, size=2))
            else:
                ax = Ax(id=index % 8, addr=self.fresh(rng), len=1, size=5)
                yield read_item(ax) if rng.random() < 0.6 else write_item(rng, ax)

    async def body(self):
        env = self.env
        self.setup_audit()
        self.running = True
        per_port = {port: self.stream(random.Random(self.rng.random()))
                    for port in range(self.cfg.num_ports)}
        traffic = cocotb.start_soon(play(env, per_port))
        await env.clocks(5000)
        self.running = False
        await traffic
        bound = self.bound()
        figures = self.check(bound)
        self.logger.info(f"progress with ECC, B_E {bound}: {figures}")
        assert figures["tracked_writes"] > 0


@pyuvm.test()
class EccUrgentCheckWr(FreshPieces, ProgressTest, EccTest):
    """A stream of row-hit reads from port 1 keeps read mode while a whole write W to an ECC
    group waits until it is urgent (age cap 128). A second whole write W2 to another piece of
    the group follows from port 0 some cycles later, so that it is queued and young when W's
    data WR issues. W is urgent, so its check WR must not wait for W2's data WR, and at
    least one round must show this at the ports: W's check WR issues at least the age cap
    plus 4 cycles after W's B, W2's B comes at least 4 cycles before it (so W2 is queued)
    and W2's data WR after it. Then, with the reads stopped, pairs of whole writes to one
    group arrive together from both ports. Neither is urgent, so a pair whose B handshakes
    both come at least 4 cycles before its first data WR must share one check WR. Every
    write is held to the bound with B_E and the consistency check compares the written
    pieces with the reference model."""

    preset_codes = True
    stall_limit = 8000
    delays = (24, 48, 72, 96, 120)
    pairs = 4
    read_banks = (8, 9, 12, 13)

    def reads(self):
        index = 0
        while self.running:
            bank = self.read_banks[index % len(self.read_banks)]
            step = index // len(self.read_banks)
            key = (0, bank, 2000 + step // ecc.DATA_COLUMNS, step % ecc.DATA_COLUMNS)
            index += 1
            if key in self.used:
                continue
            self.used.add(key)
            yield read_item(piece_ax(self.address(*key), 1))

    def group(self, rng, bank):
        while True:
            row, colhi = rng.randrange(1, 1 << 12), rng.randrange(7)
            first, second = rng.sample(range(8), 2)
            keys = [(0, bank, row, 8 * colhi + first), (0, bank, row, 8 * colhi + second)]
            if not any(key in self.used for key in keys):
                self.used.update(keys)
                return [self.address(*key) for key in keys]

    async def carried(self, pair, answered, ports):
        """(data WR, check WR) of both writes of a pair and their B cycles."""
        check = self.env.ecc_checks[0]
        keys = [self.key_of(address)[1:] for address in pair]
        for _ in range(2000):
            if all(check.carried.get(key) for key in keys):
                break
            await self.env.clocks(4)
        found = [check.carried.get(key) for key in keys]
        assert all(found), f"a write of {keys} has no check WR"
        return [cycles[0] for cycles in found], [answered[port][-1] for port in ports]

    async def body(self):
        env = self.env
        self.setup_audit()
        answered = {0: [], 1: []}
        env.monitor.listeners.append(
            lambda event: answered[event.port].append(event.cycle)
            if event.kind == "b" else None)
        rng = random.Random(self.rng.random())

        # urgent W, young W2
        self.running = True
        traffic = cocotb.start_soon(play(env, {1: self.reads()}))
        await env.clocks(200)
        shown = []
        for index, delay in enumerate(self.delays):
            pair = self.group(rng, index % 4)
            tasks = env.launch({0: [write_item(rng, piece_ax(pair[0], 0))]})
            await env.clocks(delay)
            tasks += env.launch({0: [write_item(rng, piece_ax(pair[1], 0))]})
            for task in tasks:
                await task
            await env.clocks(1)
            b_second = answered[0][-1]
            b_first = answered[0][-2]
            ((data, check), (data2, check2)), _ = await self.carried(pair, answered, (0, 0))
            # W entered the queue at most 2 cycles after its B
            urgent = check >= b_first + self.age_cap + 4 + self.audit.pause_overlap(
                b_first, check)
            queued = b_second <= check - 4
            self.logger.info(f"delay {delay}: W data WR {data}, check WR {check} (B "
                             f"{b_first}), W2 data WR {data2}, check WR {check2} (B "
                             f"{b_second}), urgent {urgent}, W2 queued {queued}")
            if urgent and queued and data2 > check:
                shown.append(delay)
        self.running = False
        await traffic
        assert shown, "no round issued an urgent check WR while a queued write of its group " \
                      "still had its data WR to issue"

        # neither urgent
        shared, judged = 0, 0
        for index in range(self.pairs):
            pair = self.group(rng, index % 4)
            tasks = env.launch({0: [write_item(rng, piece_ax(pair[0], 0))],
                                1: [write_item(rng, piece_ax(pair[1], 1))]})
            for task in tasks:
                await task
            await env.clocks(1)
            cycles, answers = await self.carried(pair, answered, (0, 1))
            first = min(data for data, _ in cycles)
            together = cycles[0][1] == cycles[1][1]
            self.logger.info(f"pair {index}: (data WR, check WR) {cycles}, B {answers}")
            if max(answers) <= first - 4:
                judged += 1
                assert together, f"pair {index}: both writes queued before the first data " \
                                 f"WR and neither urgent, but check WRs {cycles}"
                shared += 1
        assert judged, "no pair of writes was queued before its first data WR"

        bound = self.bound()
        figures = self.check(bound)
        self.logger.info(f"urgent check WRs shown at delays {shown}, {shared} of "
                         f"{self.pairs} pairs shared one check WR, B_E {bound}: {figures}")
        assert figures["tracked_writes"] == 2 * (len(self.delays) + self.pairs), figures


@pyuvm.test()
class EccLeftOutAgain(EccTest):
    """One burst from port 0 writes the eight pieces of an ECC group whole, and writes to
    four of those pieces follow it at once, so they wait for the burst's check WR and then
    take a check WR of their own. 0 to 62 cycles after the burst, port 1 reads the first
    piece 60 times back to back, and each read can pin that piece's write for a forward. A
    check WR may leave a write out only in the cycle of such a pin, and the next check WR of
    the group must carry it, which the ECC command check enforces. A fresh group is used for
    every delay, and the reference model checks every read."""

    delays = range(0, 64, 2)
    polls = 60
    rewrites = 4

    async def body(self):
        env = self.env
        check = env.ecc_checks[0]
        for index, delay in enumerate(self.delays):
            bank, group = index % 16, (index // 16) % 7
            pieces = [self.address(0, bank, 0, 8 * group + k) for k in range(8)]
            writes = env.launch({0: [write_item(self.rng, piece_ax(pieces[0], 0, 8))]
                                 + [write_item(self.rng, piece_ax(target, 0))
                                    for target in pieces[1:1 + self.rewrites]]})
            await env.clocks(delay)
            polls = env.launch({1: [read_item(piece_ax(pieces[0], 1))
                                    for _ in range(self.polls)]})
            for task in writes + polls:
                await task
            await self.written()
        self.logger.info(f"writes left out: {check.stats['left_out']}")
        assert check.stats["left_out"], "no check WR left a write out"


@pyuvm.test()
class EccIrqTiming(EccTest):
    """Two data bits of one word are inverted at the device, and the piece is read with the
    interrupt enabled. The read answers SLVERR with zero data, and irq_o rises within 8
    cycles of the last cycle of read data of its data RD at the PHY."""

    preset_codes = True

    async def body(self):
        env = self.env
        model = env.scoreboard.model
        address = self.address(0, 4, 9, 20)
        key = self.key_of(address)
        env.devices[0].flip(*key[1:], [64 * 5 + 3, 64 * 5 + 44])
        model.error_words[model.map.to_device(address)] = 1 << 5
        env.tolerated.add((0, *key[1:], 5))
        await env.apb.write("IRQ_ENABLE",
                            self.cfg.regmap["IRQ_ENABLE"].pack(ecc_uncorrectable=1))
        rises = []

        async def watch():
            while not read_int(env.dut.irq_o):
                await env.clocks(1)
            rises.append(env.cycle)
        cocotb.start_soon(watch())
        await self.read_pieces([address])
        await env.clocks(40)
        reads = [r.cycle for r in env.ecc_checks[0].data_reads
                 if (r.bank, r.row, r.col) == key[1:]]
        assert len(reads) == 1, f"data RDs of the piece in cycles {reads}"
        timing = env.devices[0].t
        last_data = reads[0] + timing.rl + timing.n - 1
        assert rises, "irq_o did not rise"
        self.logger.info(f"data RD in cycle {reads[0]}, last read data in cycle {last_data}, "
                         f"irq_o high in cycle {rises[0]}")
        assert rises[0] <= last_data + 8, \
            f"irq_o rose in cycle {rises[0]}, more than 8 cycles after the last read data " \
            f"in cycle {last_data}"
        counters = await ecc_counters(env, 0)
        assert counters["ecc_uncorrectable"] == 1, counters


def partial_strobes(rng):
    """Random byte strobes over both beats of a piece, with at least one word written in
    part and at least one byte of it left out."""
    while True:
        strobes = [rng.getrandbits(32), rng.getrandbits(32)]
        mask = strobes[0] | strobes[1] << 32
        words = [(mask >> (8 * w)) & 0xFF for w in range(8)]
        if any(0 < word < 0xFF for word in words):
            return strobes


@pyuvm.test()
class EccWholeAfterPartial(EccStates):
    """Port 0 writes a piece with random byte strobes, some word in part, so that a fill
    and a merge follow, and 25 to 45 cycles after its address handshake writes the same
    piece whole. The whole write must make a new entry behind the partial one (Inline ECC,
    "Partial words"). Each round uses a fresh piece of the filled row and ends with a read
    of the piece from port 1, which the reference model checks, and the device content is
    compared with the reference model at the end."""

    delays = range(25, 46)

    async def body(self):
        env = self.env
        seen = self.arrivals()
        states = defaultdict(int)
        for index, delay in enumerate(self.delays):
            address = self.address(0, index % 16, 0, (3 * index) % 56)
            start = env.cycle
            partial = write_item(self.rng, piece_ax(address, 0))
            partial.beats = [(data, strobe) for (data, _), strobe
                             in zip(partial.beats, partial_strobes(self.rng))]
            tasks = env.launch({0: [partial]})
            while not [c for kind, _, c in seen[address] if kind == "aw" and c >= start]:
                await env.clocks(1)
            first = [c for kind, _, c in seen[address] if kind == "aw" and c >= start][0]
            await env.clocks(max(first + delay - env.cycle, 0))
            tasks += env.launch({0: [write_item(self.rng, piece_ax(address, 0))]})
            for task in tasks:
                await task
            await self.written()
            await self.read_pieces([address], port=1)

            pairs, reads = self.commands_of(address)
            second = [c for kind, _, c in seen[address] if kind == "aw" and c > first][0]
            fill = [c for c in reads if first <= c]
            after = [(data, check) for data, check in pairs if data >= first]
            assert fill and len(after) >= 2, \
                f"round {index}: piece {self.key_of(address)} fill RDs {fill}, (data WR, " \
                f"check WR) pairs {after}, expected a fill and two writes"
            data = after[0][0]
            if second < fill[0]:
                states["before fill RD"] += 1
            elif second < data:
                states["fill or merge pending"] += 1
            else:
                states["after data WR"] += 1
            self.logger.info(f"round {index}: partial write in cycle {first}, whole write "
                             f"in cycle {second}, fill RD {fill[0]}, WR pairs {after}")
        self.logger.info(f"whole writes by the state of the partial write they met: "
                         f"{dict(states)}")
        assert states["fill or merge pending"], \
            f"precondition: no whole write arrived between the fill RD and the data WR of " \
            f"its partial write: {dict(states)}"


@pyuvm.test()
class EccWholeAfterPartialDrawn(EccWholeAfterPartial):
    """EccWholeAfterPartial with each whole write 1 to 60 cycles after its partial write,
    the gaps drawn from the seed."""

    async def body(self):
        draw = random.Random(self.seed * 2_750_159 + 11)
        self.delays = [draw.randint(1, 60) for _ in range(21)]
        self.logger.info(f"gaps: {self.delays}")
        await super().body()
