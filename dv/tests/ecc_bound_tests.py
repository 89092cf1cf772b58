import cocotb
import pyuvm

from env.sequences import play, read_item, write_item
from model import ecc
from model.consistency import WriteQueueAccess
from model.refresh_debt import refresh_interval, urgent_lead
from progress_tests import ProgressTest

from ecc_refetch_tests import check_rd_cycles
from ecc_tests import EccTest, piece_ax


def group_check_wrs(check, group, since):
    """Check WRs of an ECC group (bank, row, index) among the CASes that an ECC command check
    logged from index `since`, in issue order."""
    return [cas for cas in check.history[since:]
            if not isinstance(cas, tuple) and cas.name == "WR" and cas.check
            and cas.group == group]


def write_piece_of(pieces, key, data_wr, carrier):
    """The write piece whose queue entry a data WR wrote: the earliest one to `key` whose
    departure the audit resolved to `carrier`, or else the latest one handed over before the
    data WR."""
    mine = sorted((p for p in pieces if p.kind == "aw" and p.channel == 0 and p.key == key
                   and p.handshake <= data_wr), key=lambda p: p.handshake)
    matched = [p for p in mine if p.done == carrier]
    if matched:
        return matched[0]
    return mine[-1] if mine else None


@pyuvm.test()
class EccLeftOutCarried(ProgressTest, EccTest):
    """Rounds on a fresh ECC group each: port 0 writes the group's eight pieces in one burst
    and rewrites pieces 1 to 4 at once, and port 1 reads piece 0 back to back from 28 to 49
    cycles after the burst until the write queue holds no entry, so that a read can be in
    insertion in the cycle of every later check WR of the group.

    A check WR may leave out a write that such a read pins or holds, and the next check WR of
    the group must then carry it. A read of the piece that arrives after that cycle takes no
    forward from the write, so its first R beat comes RL or more cycles after the carrying
    check WR. Each round reports its check WRs, how many of them had a
    read of the piece in flight, its left-out writes and the check WRs that carried them.
    Every carried write is held to the oldest-urgent bound with B_E, the data and check bytes
    at the device are compared with the reference model after every round, and at least one
    round must leave a write out."""

    age_cap = 128
    stall_limit = 8000
    max_cycles = 80_000
    delays = range(28, 50)
    rewrites = 4
    # the age cap, B_E and some margin
    drain_limit = 1000
    status_reads = 8

    async def round(self, index, delay):
        env = self.env
        check = env.ecc_checks[0]
        bank, group = index % 16, (index // 16) % 7
        pieces = [self.address(0, bank, 0, 8 * group + k) for k in range(8)]
        key = self.key_of(pieces[0])[1:]
        since = len(check.history)
        left_before = len(check.left_outs)

        writes = env.launch({0: [write_item(self.rng, piece_ax(pieces[0], 0, 8))]
                             + [write_item(self.rng, piece_ax(target, 0))
                                for target in pieces[1:1 + self.rewrites]]})
        polling = True

        def polls():
            while polling:
                yield read_item(piece_ax(pieces[0], 1))

        await env.clocks(delay)
        reader = cocotb.start_soon(play(env, {1: polls()}))
        for task in writes:
            await task
        # the writes have all reached the queue by their B, so an empty queue means that
        # every one of them has been carried
        queue = WriteQueueAccess(env.dut.u_top, 0)
        start = env.cycle
        while queue.valid.value.to_unsigned():
            if env.cycle - start > self.drain_limit:
                shown = "\n".join(check.errors[:4]) or "no rule broken yet"
                queued = [(e.addr, e.seq) for e in queue.entries()]
                raise AssertionError(
                    f"round {index} (delay {delay}): writes still queued {self.drain_limit} "
                    f"cycles after the last B while port 1 reads col {key[2]} back to back, "
                    f"{len(check.left_outs) - left_before} writes left out so far, queued "
                    f"(bank, row, col) and sequence numbers {queued}, data WRs waiting for "
                    f"their check WR {check.pending_pieces()}:\n{shown}")
            await env.clocks(1)
        status = []
        for _ in range(self.status_reads):
            fields = await env.apb.read_fields("CHAN_STATUS0")
            status.append((fields["wrq_empty"], fields["rdq_empty"]))
        polling = False
        await reader
        await self.written()
        await env.consistency()

        # the round's check WRs and left-out writes
        cws = group_check_wrs(check, (bank, 0, group), since)
        in_flight = check.ports.of(0).get(key, [])
        covered = sum(1 for cw in cws if any(p.covers(cw.cycle) for p in in_flight))
        carried = check.carried
        result = {"delay": delay, "group": (bank, 0, group), "check_wrs": len(cws),
                  "status_empty": sum(w for w, _ in status),
                  "status_rdq_empty": sum(r for _, r in status),
                  "with_read": covered, "left_out": 0, "carried_next": 0, "late": []}
        rl = env.devices[0].t.rl
        result["waited"], result["forwarded"] = 0, []
        for cas, data_wr in check.left_outs[left_before:]:
            result["left_out"] += 1
            later = [cw for cw in cws if cw.cycle > cas.cycle]
            piece = (data_wr.bank, data_wr.row, data_wr.col)
            pairs = carried.get(piece, [])
            if later and (data_wr.cycle, later[0].cycle) in pairs:
                result["carried_next"] += 1
                # reads that reach insertion after the left-out cycle take no forward from
                # the write and wait for its check WR and a data RD
                carrier = later[0].cycle
                for read in in_flight:
                    if read.kind != "read" or not cas.cycle <= read.ready <= carrier - 4:
                        continue
                    result["waited"] += 1
                    if read.last is None or read.last < carrier + rl:
                        result["forwarded"].append(
                            f"read of col {piece[2]} with AR in cycle {read.ready}, after the "
                            f"check WR of cycle {cas.cycle} left its write out, answered in "
                            f"cycle {read.last}, before the carrying check WR of cycle "
                            f"{carrier} plus RL")
            else:
                result["late"].append(
                    f"cycle {cas.cycle}: group {cas.group} left out the write to col "
                    f"{data_wr.col} (data WR in cycle {data_wr.cycle}), next check WR of the "
                    f"group {later[0].cycle if later else 'none'}, carried by "
                    f"{[c for d, c in pairs if d == data_wr.cycle] or 'none'}")
        return result

    @staticmethod
    def departure(piece, check):
        """The cycle by which a piece had left its queue. A write merged into another entry is
        not resolved by the audit, and every group is written in one round only, so the last
        check WR that carried a data WR of its piece after its handshake is taken for it."""
        if piece.done is not None or piece.kind != "aw":
            return piece.done
        carriers = [carrier for data, carrier in check.carried.get(piece.key, [])
                    if data >= piece.handshake]
        return max(carriers) if carriers else None

    def bounds(self, bound):
        """(carrier, deadline, margin) of every left-out write, held to the oldest-urgent
        bound from the later of its urgent cycle and the departure of every piece handed
        over before it arrived."""
        check = self.env.ecc_checks[0]
        every = self.audit.resolve()
        cost = self.refresh_cost()
        rows, skipped = [], 0
        for data_wr, _, carrier in check.carries:
            key = (data_wr.bank, data_wr.row, data_wr.col)
            piece = write_piece_of(every, key, data_wr.cycle, carrier.cycle)
            if piece is None or piece.burst.answered is None:
                skipped += 1
                continue
            # the entry was queued by its B and by its own data WR
            arrived = min(piece.burst.answered, data_wr.cycle)
            before = [q for q in every if q.channel == 0 and q.handshake <= arrived
                      and q is not piece and not (q.kind == "aw" and q.key == key)]
            departures = [self.departure(q, check) for q in before]
            if any(d is None for d in departures):
                skipped += 1
                continue
            urgent = arrived + self.age_cap + self.audit.pause_overlap(arrived, carrier.cycle)
            oldest = max([urgent] + departures)
            deadline = oldest + bound + self.stretch(oldest, carrier.cycle)
            rows.append((carrier.cycle, deadline, deadline - carrier.cycle))
        return rows, skipped

    async def body(self):
        env = self.env
        self.setup_audit()
        bound = self.bound()
        env.agent(1).driver.limit = 64
        rounds = []
        for index, delay in enumerate(self.delays):
            result = await self.round(index, delay)
            rounds.append(result)
            self.logger.info(f"round {index}: delay {delay}, group {result['group']}, "
                             f"{result['check_wrs']} check WRs, {result['with_read']} with a "
                             f"read of the piece in flight, {result['left_out']} left-out "
                             f"writes, {result['carried_next']} carried by the next check WR")

        rows, skipped = self.bounds(bound)
        left_out = sum(r["left_out"] for r in rounds)
        figures = {
            "bound_b_e": bound,
            "rounds": len(rounds),
            "rounds_with_left_out": sum(1 for r in rounds if r["left_out"]),
            "left_out": left_out,
            "left_out_per_round": [r["left_out"] for r in rounds],
            "carried_by_next": sum(r["carried_next"] for r in rounds),
            "reads_after_left_out": sum(r["waited"] for r in rounds),
            "reads_served_before_carrier": sum(len(r["forwarded"]) for r in rounds),
            "check_wrs": sum(r["check_wrs"] for r in rounds),
            "check_wrs_with_read": sum(r["with_read"] for r in rounds),
            "held_to_bound": len(rows),
            "not_held_to_bound": skipped,
            "smallest_margin": min((m for _, _, m in rows), default=None),
            "wrq_empty_reads_while_reading": [r["status_empty"] for r in rounds],
            "rdq_empty_reads_while_reading": [r["status_rdq_empty"] for r in rounds],
            "status_reads_per_round": self.status_reads,
        }
        self.logger.info(f"left-out writes with B_E {bound}: {figures}")
        env.record("test_ecc_left_out_carried", build=self.build, **figures)

        late = [text for r in rounds for text in r["late"]]
        assert not late, f"{len(late)} of {left_out} left-out writes not carried by the next " \
                         f"check WR of their group: " + " | ".join(late[:4])
        assert left_out, f"no check WR left a write out in {len(rounds)} rounds: {figures}"
        forwarded = [text for r in rounds for text in r["forwarded"]]
        assert not forwarded, f"{len(forwarded)} reads answered before the check WR that " \
                              f"carried the write they met: " + " | ".join(forwarded[:3])
        past = [(c, d) for c, d, m in rows if m < 0]
        assert not past, f"{len(past)} left-out writes carried past the oldest-urgent bound " \
                         f"(carrier, deadline): {past[:4]}"


@pyuvm.test()
class EccOldestUrgentLine(ProgressTest, EccTest):
    """A read V of a fresh ECC group in bank 15 whose bank is refreshed between its check RD
    and its data RD while it is the oldest urgent entry of channel 0, with check RDs of other
    groups in between.

    The postpone limit is G + 1, so every refresh is urgent from a debt of 1 and is issued at
    the credit that brings it there, and there is no pull-in. Banks 0 to 14 are idle and
    closed when their refresh falls due, so bank 15, which V keeps open, is the last bank of
    every round. Once the REFPB of the fifteenth bank of a round is seen, the test predicts
    the credit of bank 15 one refresh interval later, opens rows in banks 2 to 11 with one
    read each, and sends V a swept number of cycles before that credit. The age cap is 8.
    Once V's check RD is on the slots and V is the oldest urgent entry, port 0 reads 30 fresh
    groups in the open rows of banks 2 to 11.

    A round reaches the case when a REFPB of bank 15 falls between V's check RD and its data
    RD, V is the oldest urgent entry before that refresh ends (tRFCpb after the REFPB), no
    other group is fetched between V's check RD and the cycle after the one by which V is
    the oldest urgent entry, and check RDs of at least 16 other groups follow the REFPB and
    that cycle. V's line is then kept from the moment any other line could be replaced, so
    V must issue exactly one check RD. In every round V may issue at most one check RD from
    the cycle by which it is the oldest urgent entry, and every V is held to the
    oldest-urgent bound with B_E. At least one round must reach the case."""

    preset_codes = True
    age_cap = 8
    stall_limit = 8000
    max_cycles = 150_000
    victim_bank = 15
    victim_row = 100
    open_banks = range(2, 12)
    offsets = range(2, 30)

    def settings(self):
        settings = super().settings()
        timing = settings.timing[settings.init_point]
        self.lead = urgent_lead(timing, 0)
        settings.fields["REF_CTRL"] = {"enable": 1, "per_bank": 1,
                                       "postpone_limit": self.lead + 1, "pullin_limit": 0}
        settings.fields["SCHED_PAGE"] = {"page_policy": 0}
        return settings

    async def next_refresh(self):
        """Wait for the next REFPB of channel 0 and return (cycle, bank)."""
        log = self.env.commands[0]
        while True:
            while self.seen < len(log):
                cycle, _, command = log[self.seen]
                self.seen += 1
                if command.name == "REFPB":
                    return cycle, command.bank
            await self.env.clocks(1)

    async def last_bank_due(self):
        """Follow the refresh rounds until bank 15 is the only bank of the round left, and
        return the cycle of the REFPB before it."""
        while True:
            cycle, bank = await self.next_refresh()
            if bank in self.round_banks:
                self.round_banks = set()
            self.round_banks.add(bank)
            if len(self.round_banks) == 16:
                self.round_banks = set()
            elif len(self.round_banks) == 15 and self.victim_bank not in self.round_banks:
                return cycle

    async def wait_for(self, predicate, until):
        log = self.env.commands[0]
        start = len(log)
        while self.env.phys[0].cycle < until:
            if any(predicate(command) for _, _, command in log[start:]):
                return True
            await self.env.clocks(1)
        return False

    async def run_round(self, index, offset):
        env = self.env
        phy = env.phys[0]
        last = await self.last_bank_due()
        due = last + self.interval

        # rows of the other groups
        open_row = 200 + index
        primers = [self.address(0, bank, open_row, 0) for bank in self.open_banks]
        await play(env, {0: [read_item(piece_ax(a, 0)) for a in primers]})

        group = index % 7
        victim = self.address(0, self.victim_bank, self.victim_row,
                              8 * group + (index // 7) % 8)
        while phy.cycle < due - offset:
            await env.clocks(1)
        launched = phy.cycle
        tasks = env.launch({1: [read_item(piece_ax(victim, 1))]})
        column = ecc.CHECK_COLUMN + group
        await self.wait_for(lambda c: c.name == "RD" and c.bank == self.victim_bank
                            and c.col == column, due + 40)

        # no other group is fetched before V is the oldest urgent entry, so that no line
        # can be replaced before V's line is kept
        await env.clocks(self.age_cap + 2)
        others = [self.address(0, bank, open_row, 8 * other + index % 8)
                  for other in (1, 2, 3) for bank in self.open_banks]
        tasks += env.launch({0: [read_item(piece_ax(a, 0)) for a in others]})
        for task in tasks:
            await task
        await env.clocks(20)
        return {"index": index, "offset": offset, "due": due, "launched": launched,
                "key": self.key_of(victim)[1:]}

    def judge(self, rounds, bound):
        env = self.env
        every = self.audit.resolve()
        checks = check_rd_cycles(env, 0)
        refreshes = [cycle for cycle, _, c in env.commands[0]
                     if c.name == "REFPB" and c.bank == self.victim_bank]
        rows = []
        for entry in rounds:
            bank, row, col = entry["key"]
            piece = next(p for p in every if p.kind == "ar" and p.key == entry["key"]
                         and p.handshake >= entry["launched"])
            data_rd = piece.cas
            group = (bank, row, col >> 3)
            fetched = [c for c in checks.get(group, []) if piece.handshake <= c < data_rd]
            # a group still cached from an earlier round takes no check RD
            first = fetched[0] if fetched else data_rd
            before = [q for q in every if q is not piece and q.channel == 0
                      and q.handshake <= first]
            seen = all(q.done is not None for q in before)
            urgent = first + self.age_cap + self.audit.pause_overlap(first, data_rd)
            oldest = max([urgent] + [q.done for q in before if q.done is not None])
            refreshed = [c for c in refreshes if first < c < data_rd]
            start = max([first, oldest] + refreshed[:1])
            others = {g for g, cycles in checks.items() if g != group
                      and any(start < c < data_rd for c in cycles)}
            early = [c for g, cycles in checks.items() if g != group
                     for c in cycles if first < c <= oldest + 1]
            kept = [c for c in fetched if c >= oldest]
            deadline = oldest + bound + self.stretch(oldest, data_rd) if seen else None
            rows.append({**entry, "ar": piece.handshake, "check_rds": fetched,
                         "data_rd": data_rd, "refpb": refreshed, "oldest": oldest,
                         "oldest_seen": seen, "other_groups": len(others),
                         "early_fetches": len(early), "after_oldest": kept,
                         "deadline": deadline,
                         "reached": bool(refreshed) and seen and not early
                         and oldest <= refreshed[0] + self.refresh_busy
                         and len(others) >= 16})
        return rows

    async def body(self):
        env = self.env
        self.setup_audit()
        bound = self.bound()
        timing = self.cfg.timing[self.cfg.init_point]
        self.interval = refresh_interval(timing, 0)
        self.refresh_busy = timing.t_rfcpb
        assert max(self.cfg.field_value("REF_DERATE", f"derate{i}") for i in range(8)) == 0
        self.seen = 0
        self.round_banks = set()
        rounds = [await self.run_round(index, offset)
                  for index, offset in enumerate(self.offsets)]

        rows = self.judge(rounds, bound)
        for r in rows:
            self.logger.info(
                f"round {r['index']}: V sent {r['offset']} cycles before the credit of cycle "
                f"{r['due']}, AR {r['ar']}, check RDs {r['check_rds']}, REFPB of bank "
                f"{self.victim_bank} {r['refpb']}, data RD {r['data_rd']}, oldest urgent by "
                f"{r['oldest']}, {r['other_groups']} other groups fetched in between, "
                f"deadline {r['deadline']}, case reached {r['reached']}")
        reached = [r for r in rows if r["reached"]]
        held = [r for r in rows if r["deadline"] is not None]
        figures = {
            "bound_b_e": bound,
            "rounds": len(rows),
            "rounds_reached": len(reached),
            "offsets_reached": [r["offset"] for r in reached],
            "check_rds_when_reached": [len(r["check_rds"]) for r in reached],
            "largest_check_rds": max(len(r["check_rds"]) for r in rows),
            "reads_held_to_bound": len(held),
            "largest_wait_as_oldest_urgent": max((r["data_rd"] - r["oldest"] for r in held),
                                                 default=None),
            "smallest_margin": min((r["deadline"] - r["data_rd"] for r in held), default=None),
            "per_round": [(r["offset"], r["check_rds"], r["refpb"], r["data_rd"], r["oldest"],
                           r["other_groups"], r["early_fetches"], r["reached"]) for r in rows],
        }
        self.logger.info(f"oldest urgent read across a refresh, B_E {bound}: {figures}")
        env.record("test_ecc_oldest_urgent_line", build=self.build, **figures)

        assert reached, f"no round refreshed bank {self.victim_bank} between V's check RD and " \
                        f"data RD while V was the oldest urgent entry, with 16 other groups " \
                        f"fetched in between: {figures}"
        again = [r for r in rows if r["oldest_seen"] and len(r["after_oldest"]) > 1]
        assert not again, f"{len(again)} reads issued more than one check RD after they were " \
                          f"the oldest urgent entry, first: {again[0]}"
        refetched = [r for r in reached if len(r["check_rds"]) != 1]
        if refetched:
            r = refetched[0]
            raise AssertionError(
                f"{len(refetched)} of {len(reached)} rounds: the oldest urgent read of bank "
                f"{r['key'][0]} row {r['key'][1]:#x} col {r['key'][2]} (AR in cycle {r['ar']}) "
                f"issued check RDs in cycles {r['check_rds']} around the REFPB of its bank in "
                f"cycle {r['refpb'][0]}, data RD in cycle {r['data_rd']}, oldest urgent by "
                f"cycle {r['oldest']}")
        late = [r for r in held if r["data_rd"] > r["deadline"]]
        assert not late, f"{len(late)} reads past B_E + S, first: data RD in cycle " \
                         f"{late[0]['data_rd']}, deadline {late[0]['deadline']}"


@pyuvm.test()
class EccWriteQueueStatus(EccTest):
    """CHAN_STATUS.WRQ_EMPTY while only reads reach channel 0. One whole write is issued
    and carried first, then ports 0 and 1 read two other pieces back to back. Every CHAN_STATUS read
    taken while no write queue entry is valid (the consistency check's view of the queue) and
    no write is offered must show WRQ_EMPTY set, and the same reads with the port idle are
    the reference."""

    status_reads = 32

    async def sample(self, queue):
        shown, taken = 0, 0
        for _ in range(self.status_reads):
            # a random gap keeps the reads from locking to the grant rhythm
            await self.env.clocks(self.rng.randrange(4))
            fields = await self.env.apb.read_fields("CHAN_STATUS0")
            if not queue.valid.value.to_unsigned():
                taken += 1
                shown += fields["wrq_empty"]
        return shown, taken

    async def body(self):
        env = self.env
        queue = WriteQueueAccess(env.dut.u_top, 0)
        written = self.address(0, 3, 0, 5)
        await self.write_pieces([written])
        await self.written()
        idle = await self.sample(queue)

        polling = True
        targets = {0: self.address(0, 8, 0, 12), 1: self.address(0, 4, 0, 9)}

        def polls(target):
            while polling:
                yield read_item(piece_ax(target, 1))

        # both ports read, so that a read piece is granted in most cycles
        for port in targets:
            env.agent(port).driver.limit = 64
        reader = cocotb.start_soon(play(env, {port: polls(target)
                                              for port, target in targets.items()}))
        await env.clocks(100)
        busy = await self.sample(queue)
        polling = False
        await reader
        after = await self.sample(queue)
        self.logger.info(f"WRQ_EMPTY set in (reads, reads with no valid entry): idle {idle}, "
                         f"back-to-back reads {busy}, after the reads {after}")
        assert idle[0] == idle[1] == self.status_reads, f"idle: {idle}"
        assert busy[1], "the write queue held an entry at every status read"
        assert busy[0] == busy[1], \
            f"CHAN_STATUS.WRQ_EMPTY read 0 in {busy[1] - busy[0]} of {busy[1]} reads taken " \
            f"with no write queue entry valid while ports 0 and 1 read back to back"
