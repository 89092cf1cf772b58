"""Reads with inline ECC through the queues, the scheduler and the ECC cache.

The device holds valid codewords everywhere (seeded data and the check bytes of that data), so
these tests need neither writes nor the zero fill. A data RD decoded against the check bytes of
another group finds uncorrectable words, and the reference model then sees SLVERR and zero
data where it expects OKAY and the stored bytes.
"""

from collections import Counter

import pyuvm

from model import ecc
from model.burst import Ax
from env.sequences import play, read_item

from ecc_tests import EccTest, ecc_counters, delta, marks, piece_ax, split_commands


def codeword_content(seed):
    """Seeded data in the data columns and the code of that data in the check columns."""
    inner = ecc.seeded_content(seed)

    def content(channel, bank, row, col):
        if not ecc.is_check_column(col) or col > ecc.LAST_CHECK_COLUMN:
            return inner(channel, bank, row, col)
        out = bytearray(ecc.PIECE_BYTES)
        for offset in range(ecc.PIECE_BYTES):
            data_col, word = ecc.data_location(col, offset)
            out[offset] = ecc.encode(ecc.words(inner(channel, bank, row, data_col))[word])
        return bytes(out)
    return content


class EccQueueTest(EccTest):
    init_rows = 0

    def settings(self):
        content = codeword_content(self.seed)
        settings = super().settings()
        settings.unwritten = content
        settings.initial = content
        return settings

    def check_reads(self, env, since, groups):
        """Data and check RDs since `since`, and the check RDs of each group."""
        data, check = split_commands(env, since)
        data_rds = sum(n for key, n in data.items() if key[0] == "RD")
        per_group = Counter()
        for (name, channel, bank, row, col), count in check.items():
            assert name == "RD", f"check {name} issued by reads only"
            per_group[(channel, bank, row, col - ecc.CHECK_COLUMN)] += count
        unknown = set(per_group) - set(groups)
        assert not unknown, f"check RDs of groups no read needed: {sorted(unknown)[:4]}"
        return data_rds, per_group


@pyuvm.test()
class EccQueueGroups(EccQueueTest):
    """Two ports read every piece of twelve ECC groups in random order, with bursts of one to
    eight pieces, over every channel of the build. Every read returns OKAY and the stored data.
    Twelve groups fit the cache of a channel, so each group takes exactly one check RD, and the
    counters agree with the device models."""

    groups = 12

    async def body(self):
        env = self.env
        channels = self.cfg.num_channels
        groups = []
        for index in range(self.groups):
            bank, row, colhi = self.rng.randrange(16), self.rng.randrange(4), index % 7
            groups.append((self.rng.randrange(channels), bank, row, colhi))
        groups = sorted(set(groups))
        pieces = [self.address(channel, bank, row, 8 * colhi + low)
                  for channel, bank, row, colhi in groups for low in range(8)]
        self.rng.shuffle(pieces)
        bursts = {0: [], 1: []}
        while pieces:
            count = min(len(pieces), self.rng.choice((1, 1, 2, 4, 8)))
            port = self.rng.randrange(2)
            for address in pieces[:count]:
                bursts[port].append(read_item(piece_ax(address, port)))
            pieces = pieces[count:]
        since = marks(env)
        before = [await ecc_counters(env, c) for c in range(channels)]
        await play(env, bursts)
        change = Counter()
        for channel in range(channels):
            change.update(delta(await ecc_counters(env, channel), before[channel]))

        data_rds, per_group = self.check_reads(env, since, groups)
        assert data_rds == 8 * len(groups), f"{data_rds} data RDs for {len(groups)} groups"
        twice = {group: n for group, n in per_group.items() if n != 1}
        assert set(per_group) == set(groups) and not twice, \
            f"check RDs per group other than one: {twice}, missing " \
            f"{sorted(set(groups) - set(per_group))}"
        assert change["ecc_check_rds"] == len(groups), change
        assert change["rd_cas"] - change["ecc_check_rds"] == data_rds, change
        assert change["ecc_check_rds"] + change["ecc_cache_hits"] == data_rds, change
        assert change["ecc_corrected"] == 0 and change["ecc_uncorrectable"] == 0, change
        self.logger.info(f"{len(groups)} groups, {data_rds} data RDs, "
                         f"{change['ecc_cache_hits']} cache hits")


@pyuvm.test()
class EccQueueThrash(EccQueueTest):
    """Two ports read single pieces of 48 ECC groups in bank 0 to 5, in runs that return to a
    few groups back to back while other groups push them out of the 16 cache lines. Every read
    returns OKAY and the stored data, and each check RD is one of a group that a read needed.
    A group takes a second check RD only after its line was replaced, so the check RDs are at
    least the groups and at most the data RDs."""

    groups = 48
    reads = 400

    async def body(self):
        env = self.env
        groups = sorted({(0, self.rng.randrange(6), self.rng.randrange(8),
                          self.rng.randrange(7)) for _ in range(4 * self.groups)})[:self.groups]
        bursts = {0: [], 1: []}
        hot = groups[:3]
        for index in range(self.reads):
            pool = hot if index % 3 else groups
            _, bank, row, colhi = self.rng.choice(pool)
            address = self.address(0, bank, row, 8 * colhi + self.rng.randrange(8))
            port = index % 2
            bursts[port].append(read_item(piece_ax(address, port)))
        since = marks(env)
        before = await ecc_counters(env, 0)
        await play(env, bursts)
        change = delta(await ecc_counters(env, 0), before)

        data_rds, per_group = self.check_reads(env, since, groups)
        checks = sum(per_group.values())
        assert data_rds <= self.reads
        assert len(per_group) <= checks <= data_rds, f"{checks} check RDs, {data_rds} data RDs"
        assert change["ecc_check_rds"] == checks, change
        assert change["ecc_check_rds"] + change["ecc_cache_hits"] >= data_rds, change
        assert change["ecc_corrected"] == 0 and change["ecc_uncorrectable"] == 0, change
        refetched = sum(1 for n in per_group.values() if n > 1)
        self.logger.info(f"{len(per_group)} groups, {data_rds} data RDs, {checks} check RDs, "
                         f"{refetched} groups fetched again")
        env.record("test_ecc_queue_thrash", groups=len(per_group), data_rds=data_rds,
                   check_rds=checks, refetched=refetched)


@pyuvm.test()
class EccQueueIdleLatency(EccQueueTest):
    """Idle reads to closed banks that are not being refreshed. A read whose group has no
    cache line sends its first R beat at most RL + 15 + max(tCCD_L, P) cycles after the AR
    handshake, and a read of a group in the cache at most RL + 15 (specification, Inline
    ECC, Reads). Samples that meet a refresh of their bank are skipped."""

    max_cycles = 80_000
    samples = 24

    async def body(self):
        env = self.env
        timing = self.cfg.timing[self.cfg.init_point]
        targets = {"hit": timing.rl + 15,
                   "miss": timing.rl + 15 + max(timing.t_ccd_l, timing.n)}
        agent = env.agent(0)
        firsts = {}

        def watch(event):
            if event.kind == "ar" and event.port == 0:
                firsts[event.fields["ax"].addr] = [event.cycle, None]
            elif event.kind == "r" and event.port == 0:
                for entry in firsts.values():
                    if entry[1] is None:
                        entry[1] = event.cycle
        env.monitor.listeners.append(watch)

        def refresh(cmd):
            return cmd.name == "REFAB" or (cmd.name == "REFPB" and cmd.bank == bank)

        found = {"hit": [], "miss": []}
        skipped = 0
        for sample in range(self.samples):
            bank = (5 * sample) % 16
            row = sample % 8
            colhi = sample % 7
            for kind, low in (("miss", 0), ("hit", 5)):
                address = self.address(0, bank, row, 8 * colhi + low)
                # the page policy keeps a row open longer after row hits
                device = env.devices[0]
                await env.clocks(200)
                for _ in range(40):
                    if device.open_row[bank] is None:
                        break
                    await env.clocks(100)
                refreshing = any(refresh(cmd) and env.cycle - cycle < timing.t_rfcab
                                 for cycle, _, cmd in env.commands[0][-8:])
                closed = device.open_row[bank] is None
                since = len(env.commands[0])
                await agent.read(Ax(id=1, addr=address, len=1, size=5))
                ar, first = firsts.pop(address)
                log = env.commands[0][since:]
                checks = [cmd for _, _, cmd in log
                          if cmd.name == "RD" and ecc.is_check_column(cmd.col)]
                if kind == "miss":
                    assert len(checks) == 1, f"sample {sample}: {len(checks)} check RDs"
                else:
                    assert not checks, f"sample {sample}: a check RD for a cached group"
                if refreshing or not closed or any(refresh(cmd) for _, _, cmd in log):
                    skipped += 1
                    continue
                found[kind].append(first - ar)

        for kind, latencies in found.items():
            assert len(latencies) >= self.samples // 2, f"{kind}: {len(latencies)} samples"
            late = [value for value in latencies if value > targets[kind]]
            assert not late, f"{kind}: {len(late)} samples above {targets[kind]}: {late}"
        figures = {kind: (min(v), max(v)) for kind, v in found.items()}
        self.logger.info(f"idle read latency with ECC, RL {timing.rl}, tCCD_L "
                         f"{timing.t_ccd_l}: {figures}, targets {targets}, {skipped} skipped")
        env.record("test_ecc_queue_idle_latency", rl=timing.rl, t_ccd_l=timing.t_ccd_l,
                   hit=found["hit"], miss=found["miss"], targets=targets, skipped=skipped)
