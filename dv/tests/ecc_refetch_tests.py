from collections import Counter, defaultdict

import cocotb
import pyuvm

from env.sequences import play, read_item
from model import ecc
from model.refresh_debt import urgent_threshold
from progress_audit import stretch_events
from progress_tests import ProgressTest

from ecc_tests import EccTest, delta, ecc_counters, piece_ax


def check_rd_cycles(env, channel):
    """Cycles of the check RDs of every ECC group (bank, row, group) of a channel, the row
    taken from the bank's last ACT."""
    found = defaultdict(list)
    open_row = [None] * 16
    for cycle, _, command in env.commands[channel]:
        if command.name == "ACT":
            open_row[command.bank] = command.row
        elif command.name == "RD" and ecc.is_check_column(command.col):
            group = command.col - ecc.CHECK_COLUMN
            found[(command.bank, open_row[command.bank], group)].append(cycle)
    return found


def read_fetches(env, audit, bound, age_cap, refresh_cost):
    """One row per read piece whose ECC group no other piece of the test uses: the check
    RDs of its group between its AR handshake and its data RD, and its data RD against the
    oldest-urgent bound.

    The group is read by this piece alone, so each of those check RDs was issued for it, and
    the piece had arrived by the first of them. It is urgent by that cycle plus the age cap,
    and the oldest urgent entry once every piece whose address handshake came before that
    cycle has left as well. Its data RD must follow within the bound plus the specification's
    S. A piece with such a piece whose departure is not seen is not held to the bound."""
    every = audit.resolve()
    readers = Counter()
    for piece in every:
        # a write that writes a word in part reads its group through its fill
        bank, row, col = piece.key
        readers[(piece.channel, bank, row, col >> 3)] += 1
    rows = []
    for channel in range(audit.cfg.num_channels):
        checks = check_rd_cycles(env, channel)
        events = stretch_events(env, channel, urgent_threshold(audit.cfg), refresh_cost)
        mine = [p for p in every if p.channel == channel]
        for piece in mine:
            if piece.kind != "ar" or not piece.tracked or piece.cas is None:
                continue
            bank, row, col = piece.key
            if readers[(channel, bank, row, col >> 3)] != 1:
                continue
            data_rd = piece.cas
            fetched = [c for c in checks.get((bank, row, col >> 3), [])
                       if piece.handshake <= c < data_rd]
            if not fetched:
                raise AssertionError(
                    f"read of channel {channel} bank {bank} row {row:#x} col {col:#x}: data "
                    f"RD in cycle {data_rd} with no check RD of its group since its AR "
                    f"handshake in cycle {piece.handshake}")
            arrived = fetched[0]
            urgent = arrived + age_cap + audit.pause_overlap(arrived, data_rd)
            before = [q for q in mine if q is not piece and q.handshake <= arrived]
            seen = all(q.done is not None for q in before)
            oldest = max([urgent] + [q.done for q in before if q.done is not None])
            stretch = (audit.pause_overlap(oldest, data_rd)
                       + sum(n for c, n in events if oldest <= c <= data_rd))
            rows.append({"piece": piece, "data_rd": data_rd, "check_rds": fetched,
                         "urgent": urgent, "oldest": oldest if seen else None,
                         "deadline": oldest + bound + stretch if seen else None})
    return rows


@pyuvm.test()
class EccRefetchBound(ProgressTest, EccTest):
    """Reads whose data RD is held back after their check RD while check RDs of other ECC
    groups replace their cache line, on channel 0.

    Every round first reads one piece of a row in each bank that the round uses, so that the
    open page policy leaves the victims' rows open and the other banks open on rows that the
    round's older reads do not want. Port 0 then sends 24 reads of 24 groups in the other
    rows of six banks of bank groups 1 to 3, and port 1 sends two victim reads of fresh groups
    in the open rows of banks 0 and 1, 0 to 31 cycles later. A victim can take its check RD
    while the older reads wait for PRE and ACT, and those reads then go first as older row
    hits in other bank groups, with 24 check RDs of their groups, more than the 16 lines.

    Every group is read by exactly one piece, so the check RDs of a piece's group between its
    AR handshake and its data RD are all its own. At least one read must take a second one.
    Every read is held to the oldest-urgent bound with B_E, and the largest refetch count and
    the largest wait from the oldest-urgent cycle are written to the log."""

    preset_codes = True
    age_cap = 64
    stall_limit = 8000
    delays = range(16, 48)
    victim_banks = (0, 1)
    other_banks = (4, 5, 8, 9, 12, 13)
    groups_per_bank = 4

    def settings(self):
        settings = super().settings()
        settings.fields["SCHED_PAGE"] = {"page_policy": 0}
        return settings

    def round_rows(self, index):
        base = 64 + 3 * index
        return base, base + 1, base + 2

    async def run_round(self, index, delay):
        env = self.env
        victim_row, other_row, primer_row = self.round_rows(index)
        primers = [self.address(0, bank, victim_row, 0) for bank in self.victim_banks]
        await play(env, {0: [read_item(piece_ax(a, 0)) for a in primers]})
        await env.clocks(16)

        # the primers of the other banks go just ahead of the older reads, so that their
        # tRAS keeps those banks on the primer rows while the victims take their check RDs
        primers = [self.address(0, bank, primer_row, 0) for bank in self.other_banks]
        older = [self.address(0, bank, other_row, 8 * group + (index + group) % 8)
                 for group in range(self.groups_per_bank) for bank in self.other_banks]
        victims = [self.address(0, bank, victim_row, 8 + index % 8)
                   for bank in self.victim_banks]
        items = [read_item(piece_ax(a, number % 8)) for number, a in enumerate(primers + older)]
        late = cocotb.start_soon(self.later(delay, play(
            env, {1: [read_item(piece_ax(a, 1)) for a in victims]})))
        await play(env, {0: items})
        await late
        await env.clocks(16)

    async def body(self):
        env = self.env
        audit = self.setup_audit()
        bound = self.bound()
        before = await ecc_counters(env, 0)
        for index, delay in enumerate(self.delays):
            await self.run_round(index, delay)
        change = delta(await ecc_counters(env, 0), before)
        assert change["ecc_corrected"] == 0 and change["ecc_uncorrectable"] == 0, change

        rows = read_fetches(env, audit, bound, self.age_cap, self.refresh_cost())
        refetched = [r for r in rows if len(r["check_rds"]) > 1]
        held = [r for r in rows if r["oldest"] is not None]
        late = [r for r in held if r["data_rd"] > r["deadline"]]
        waits = [r["data_rd"] - r["oldest"] for r in held]
        urgent_refetches = [r for r in refetched if r["check_rds"][-1] >= r["urgent"]]
        oldest_refetches = [r for r in refetched if r["oldest"] is not None
                            and r["check_rds"][-1] >= r["oldest"]]
        figures = {
            "bound_b_e": bound,
            "reads": len(rows),
            "check_rds": change["ecc_check_rds"],
            "refetched_reads": len(refetched),
            "largest_check_rds_per_read": max(len(r["check_rds"]) for r in rows),
            "refetched_when_urgent": len(urgent_refetches),
            "refetched_when_oldest_urgent": len(oldest_refetches),
            "reads_held_to_bound": len(held),
            "largest_wait_as_oldest_urgent": max(waits) if waits else None,
            "smallest_margin": min(r["deadline"] - r["data_rd"] for r in held) if held
            else None,
            "largest_refetch_wait": max((r["data_rd"] - r["check_rds"][0] for r in refetched),
                                        default=None),
        }
        self.logger.info(f"refetch before the data RD, B_E {bound}: {figures}")
        for r in refetched:
            piece = r["piece"]
            self.logger.info(
                f"refetched: port {piece.port} bank {piece.key[0]} row {piece.key[1]:#x} col "
                f"{piece.key[2]:#x}, AR {piece.handshake}, check RDs {r['check_rds']}, data "
                f"RD {r['data_rd']}, urgent by {r['urgent']}, oldest urgent by "
                f"{r['oldest']}, deadline {r['deadline']}")
        if late:
            r = late[0]
            piece = r["piece"]
            raise AssertionError(
                f"{len(late)} of {len(held)} reads past B_E + S: bank {piece.key[0]} row "
                f"{piece.key[1]:#x} col {piece.key[2]:#x}, AR {piece.handshake}, check RDs "
                f"{r['check_rds']}, oldest urgent by {r['oldest']}, deadline "
                f"{r['deadline']}, data RD {r['data_rd']}")
        assert refetched, f"no read took a second check RD of its group before its data " \
                          f"RD in {len(rows)} reads: {figures}"
        env.record("test_ecc_refetch_bound", build=self.build, **figures)
