import random
from collections import defaultdict

import cocotb
import pyuvm

from env.axi_agent import BurstItem
from env.config import BUILDS
from env.sequences import play, read_item, write_item
from model import ecc
from model.burst import Ax
from model.refresh_debt import COUNT_LEAD, refresh_due_wait, urgent_lead

from ecc_tests import FULL_STROBE, EccTest, delta

PIECE_STROBE = (1 << 64) - 1


def waiting_writes(check, cycle, bank):
    """(key, data WR cycle, check WR cycle) of the writes of `bank` whose data WR issued
    before `cycle` and whose check WR had not, None for a check WR still to come."""
    found = []
    for key, pairs in check.carried.items():
        if key[0] == bank:
            found += [(key, data, carried) for data, carried in pairs if data < cycle < carried]
    for key in check.pending_pieces():
        data = check.pieces[key].pending.cycle
        if key[0] == bank and data < cycle:
            found.append((key, data, None))
    return found


def urgent_since(history, cycle, level):
    """The credit cycle from which the counted debt was at `level` or above without a break
    up to `cycle`, or None if it was below `level` just before `cycle`."""
    since = None
    for when, debt in history:
        if when >= cycle:
            break
        if debt < level:
            since = None
        elif since is None:
            since = when
    return since


def piece_commands(log):
    """Data RD and data WR cycles per (bank, row, col), the row taken from the bank's last
    ACT. Check CASes are left out."""
    open_rows = {}
    reads, writes = defaultdict(list), defaultdict(list)
    for cycle, _, cmd in log:
        if cmd.name == "ACT":
            open_rows[cmd.bank] = cmd.row
        elif cmd.name in ("RD", "WR") and not ecc.is_check_column(cmd.col):
            key = (cmd.bank, open_rows.get(cmd.bank), cmd.col)
            (reads if cmd.name == "RD" else writes)[key].append(cycle)
    return reads, writes


def stream_address(line_map, channels, index):
    """Piece `index` of a sequential stream on channel 0: every piece address bit but the
    channel bits, in order."""
    channel_bits = line_map[0][:(channels - 1).bit_length()]
    piece = 0
    for bit in range(34):
        if bit in channel_bits:
            continue
        piece |= (index & 1) << bit
        index >>= 1
    return piece << 6


async def snapshot(env, channel):
    """Command and ECC counters of a channel after a new SNAPSHOT, and the PHY cycle in
    which the SNAPSHOT write completed."""
    regmap = env.settings.regmap
    await env.apb.write("CTRL", regmap["CTRL"].pack(snapshot=1))
    cycle = env.phys[channel].cycle
    await env.clocks(2)
    words = {}
    for reg in regmap:
        if reg.name.startswith((f"CNT{channel}_", f"ECC_CNT{channel}_")):
            words[reg.offset] = await env.apb.read(reg.offset)
    return cycle, regmap.counter_fields(channel, words)


@pyuvm.test()
class EccRefreshLimit(EccTest):
    """A row-hit stream of whole writes and reads to row 0 of one bank meets the refresh
    of that bank once it can no longer be postponed, with ECC on.

    The other fifteen banks are idle, so the engine refreshes them as their credits come
    and the streamed bank is usually the last of its round. Its refresh then waits until
    the debt reaches the urgent threshold U, which is 5 with a postpone limit of 8, no
    pull-in and the top point's set. Port 0 writes the 56 data pieces
    of the row in order, so a group's check WR is pending through most of the group's
    eight data WRs, and port 1 reads pieces of the row. The stream stops once enough
    forced refreshes have been seen.

    Every forced refresh of the bank must issue within D_ref of the credit that brought the
    debt to U, some forced refresh must meet a write of the bank waiting for its check WR,
    and that write's check WR must follow it. Where the waiting write was the last write
    of its piece, the device must hold the reference model's data and its code in the
    check piece. The debt checker holds the debt to the postpone limit throughout."""

    bank = 3
    postpone = 8
    stream_cycles = 14_000
    least_forced = 3
    max_cycles = 60_000

    def settings(self):
        settings = super().settings()
        settings.fields["REF_CTRL"] = {"enable": 1, "per_bank": 1,
                                       "postpone_limit": self.postpone, "pullin_limit": 0}
        return settings

    def writes(self, rng):
        col = 0
        while self.running:
            ax = Ax(id=col % 4, addr=self.address(0, self.bank, 0, col), len=1, size=5)
            yield write_item(rng, ax)
            col = (col + 1) % ecc.DATA_COLUMNS

    def reads(self, rng):
        while self.running:
            col = rng.randrange(ecc.DATA_COLUMNS)
            ax = Ax(id=4 + col % 4, addr=self.address(0, self.bank, 0, col), len=1, size=5)
            yield read_item(ax)

    def refreshes(self):
        """(cycle, debt before, credit cycle from which the debt was at U, waiting writes)
        of every REFPB of the streamed bank."""
        env = self.env
        history = env.debts[0].history
        found = []
        for cycle, _, cmd in env.commands[0]:
            if cmd.name != "REFPB" or cmd.bank != self.bank or cycle < self.start:
                continue
            found.append((cycle, env.debts[0].at(cycle - 1),
                          urgent_since(history, cycle, self.urgent),
                          waiting_writes(env.ecc_checks[0], cycle, self.bank)))
        return found

    def forced(self, refreshes):
        # a credit counted in the last COUNT_LEAD cycles may not yet be the controller's
        return [entry for entry in refreshes
                if entry[2] is not None and entry[0] - entry[2] >= COUNT_LEAD]

    def reached(self):
        forced = self.forced(self.refreshes())
        return len(forced) >= self.least_forced and any(waiting for *_, waiting in forced)

    async def body(self):
        env = self.env
        timing = self.cfg.timing[0]
        lead = urgent_lead(timing, 0)
        self.urgent = max(self.postpone - lead, 1)
        d_ref = refresh_due_wait(timing)
        assert self.postpone > lead, \
            f"the postpone limit {self.postpone} must be above G {lead} of the top point's set"

        env.agent(0).driver.limit = 8
        env.agent(1).driver.limit = 2
        self.running = True
        self.start = env.phys[0].cycle
        traffic = cocotb.start_soon(play(env, {
            0: self.writes(random.Random(self.rng.random())),
            1: self.reads(random.Random(self.rng.random()))}))
        while env.phys[0].cycle - self.start < self.stream_cycles and not self.reached():
            await env.clocks(64)
        self.running = False
        await traffic
        await self.written()

        refreshes = self.refreshes()
        forced = self.forced(refreshes)
        shown = [(cycle, debt, None if since is None else cycle - since,
                  [(key[2], data, carried) for key, data, carried in waiting])
                 for cycle, debt, since, waiting in refreshes]
        self.logger.info(f"refreshes of bank {self.bank} (cycle, debt before, cycles since "
                         f"the debt reached {self.urgent}, waiting writes (col, data WR, "
                         f"check WR)): {shown}")
        assert len(forced) >= self.least_forced, \
            f"{len(forced)} refreshes of bank {self.bank} forced at the urgent threshold " \
            f"{self.urgent} in {self.stream_cycles} cycles of the stream, fewer than " \
            f"{self.least_forced}"
        met = [entry for entry in forced if entry[3]]
        assert met, f"no forced refresh of bank {self.bank} met a write of the bank waiting " \
                    f"for its check WR"

        # refresh rule
        late = [(cycle, cycle - since) for cycle, _, since, _ in forced
                if cycle - since > d_ref + COUNT_LEAD]
        assert not late, \
            f"forced refreshes of bank {self.bank} later than D_ref {d_ref} after the credit " \
            f"that brought the debt to {self.urgent} (cycle, wait): {late}"
        high = [(cycle, debt) for cycle, debt, _, _ in forced if debt > self.postpone]
        assert not high, f"forced refreshes above the postpone limit {self.postpone}: {high}"

        # waiting writes reach the device
        _, data_writes = piece_commands(env.commands[0])
        device = env.devices[0]
        model = env.scoreboard.model
        exact = 0
        for cycle, _, _, waiting in met:
            for key, data, carried in waiting:
                assert carried is not None and carried > cycle, \
                    f"write of {key} (data WR in cycle {data}) has no check WR after the " \
                    f"refresh in cycle {cycle}"
                if data_writes[key][-1] != data:
                    continue
                address = self.address(0, *key)
                expected = model.expected(address)
                assert expected is not None, f"{key}: reference model content not settled"
                check_col, _ = ecc.check_location(key[2])
                stored = ecc.checks_of(device.peek(key[0], key[1], check_col), key[2])
                assert device.peek(*key) == expected, \
                    f"{key}: device data differs from the reference model after the write " \
                    f"that waited across the refresh in cycle {cycle}"
                assert stored == ecc.encode_piece(expected), \
                    f"{key}: check bytes {stored.hex()} at the device, the code of the " \
                    f"reference model's data is {ecc.encode_piece(expected).hex()}"
                exact += 1
        self.logger.info(f"{len(forced)} forced refreshes, {len(met)} with writes waiting for "
                         f"their check WR, {exact} of those writes compared at the device")
        assert exact, "no write that waited across a forced refresh was the last write of its " \
                      "piece, so none was compared at the device"
        await self.no_errors()

    async def no_errors(self):
        _, counters = await snapshot(self.env, 0)
        assert counters["ecc_corrected"] == 0 and counters["ecc_uncorrectable"] == 0, counters


@pyuvm.test()
class EccPartialStream(EccTest):
    """One port streams sequential 64-byte writes to channel 0 at point 0, each with one
    byte of one word not strobed, so every write needs a fill and a merge. The devices start
    with seeded data and its code. The test reports the channel's data-bus utilization and
    its fills per data WR over a window after a warm-up, from the counters and from the
    command log. No target is set for them. Every piece must take exactly one fill RD
    before its one data WR, and every piece must read back as the reference model holds it,
    with the code of that data in its check piece."""

    preset_codes = True
    max_cycles = 40_000
    warmup = 1000
    window = 4000

    def item(self, rng, index):
        ax = Ax(id=index % 8, addr=stream_address(self.line_map, self.cfg.num_channels, index),
                len=1, size=5)
        word = index % ecc.WORDS_PER_PIECE
        byte = 8 * word + (index // ecc.WORDS_PER_PIECE) % 8
        strobe = PIECE_STROBE & ~(1 << byte)
        beats = [(rng.getrandbits(256), (strobe >> (32 * beat)) & FULL_STROBE)
                 for beat in range(2)]
        return BurstItem("write", write=True, ax=ax, beats=beats)

    async def body(self):
        env = self.env
        timing = self.cfg.timing[0]
        env.agent(0).driver.limit = 64
        self.running = True
        addresses = []

        def stream(rng):
            index = 0
            while self.running:
                addresses.append(stream_address(self.line_map, self.cfg.num_channels, index))
                yield self.item(rng, index)
                index += 1

        traffic = cocotb.start_soon(play(env, {0: stream(random.Random(self.rng.random()))}))
        await env.clocks(self.warmup)
        first, before = await snapshot(env, 0)
        await env.clocks(self.window)
        last, after = await snapshot(env, 0)
        self.running = False
        await traffic
        await self.written()

        # counters
        change = delta(after, before)
        data_rds = change["rd_cas"] - change["ecc_check_rds"]
        data_wrs = change["wr_cas"] - change["ecc_check_wrs"]
        assert data_wrs > 0 and data_rds > 0, change
        assert change["ecc_corrected"] == 0 and change["ecc_uncorrectable"] == 0, change

        # command log
        log = env.commands[0]
        window = [cmd for cycle, _, cmd in log if first < cycle <= last]
        log_rds = sum(1 for c in window if c.name == "RD" and not ecc.is_check_column(c.col))
        log_wrs = sum(1 for c in window if c.name == "WR" and not ecc.is_check_column(c.col))
        log_busy = timing.n * sum(1 for c in window if c.name in ("RD", "WR"))
        reads, writes = piece_commands(log)
        keys = [self.key_of(address)[1:] for address in addresses]
        written = [key for key in keys if writes.get(key) and first < writes[key][0] <= last]
        filled = [writes[key][0] - reads[key][0] for key in written
                  if reads.get(key) and reads[key][0] < writes[key][0]]
        figures = {
            "utilization": round(change["busy"] / change["cycles"], 4),
            "fills_per_data_wr": round(data_rds / data_wrs, 4),
            "data_wrs": data_wrs, "fills": data_rds,
            "cycles_per_data_wr": round(change["cycles"] / data_wrs, 2),
            "check_rds": change["ecc_check_rds"], "check_wrs": change["ecc_check_wrs"],
            "turnarounds": change["turnarounds"], "refreshes": change["refreshes"],
            "log_utilization": round(log_busy / (last - first), 4),
            "log_fills_per_data_wr": round(log_rds / log_wrs, 4) if log_wrs else None,
            "data_wrs_after_fill": round(len(filled) / len(written), 4) if written else None,
            "fill_to_data_wr_median": sorted(filled)[len(filled) // 2] if filled else None,
            "fill_lines": self.cfg.field_value("ECC_FILL", "fill_lines"),
        }
        self.logger.info(f"partial-word write stream with ECC, channel 0 over "
                         f"{change['cycles']} cycles: {figures}")
        env.record(f"test_ecc_partial_stream_{self.build}", window=self.window,
                   build=self.build, **figures)

        assert 0 < figures["utilization"] <= 1, figures
        assert abs(figures["utilization"] - figures["log_utilization"]) <= 0.01, \
            f"utilization from the counters and from the command log differ: {figures}"
        # fills run ahead of their writes by at most the write queue
        assert abs(data_rds - data_wrs) <= BUILDS[self.build]["wrq_depth"], figures

        # every write got its fill
        assert len(set(keys)) == len(keys), "the stream wrote a piece twice"
        wrong = [(key, reads.get(key), writes.get(key)) for key in keys
                 if len(writes.get(key, [])) != 1 or len(reads.get(key, [])) != 1
                 or reads[key][0] > writes[key][0]]
        assert not wrong, f"{len(wrong)} of {len(keys)} pieces without exactly one fill RD " \
                          f"before one data WR, first (key, data RDs, data WRs): {wrong[:4]}"
        assert figures["data_wrs_after_fill"] == 1, figures

        # data at the devices
        device = env.devices[0]
        model = env.scoreboard.model
        for address, key in zip(addresses, keys):
            expected = model.expected(address)
            assert expected is not None, f"{key}: reference model content not settled"
            check_col, _ = ecc.check_location(key[2])
            stored = ecc.checks_of(device.peek(key[0], key[1], check_col), key[2])
            assert device.peek(*key) == expected, f"{key}: device data differs from the " \
                                                  f"reference model"
            assert stored == ecc.encode_piece(expected), \
                f"{key}: check bytes {stored.hex()} at the device, the code of the reference " \
                f"model's data is {ecc.encode_piece(expected).hex()}"
        self.logger.info(f"{len(keys)} pieces written, each with one fill, and compared at "
                         f"the device")
