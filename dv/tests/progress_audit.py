"""Forward progress seen from the ports and the device command logs."""

from collections import Counter, defaultdict
from dataclasses import dataclass, field

from model.burst import pieces, slverr
from model.refresh_debt import urgent_threshold


def oldest_urgent_bound(cfg, point):
    """The specification's B: cycles within which the oldest urgent entry of a channel
    issues, with no hold, sequence or forced refresh in the interval. With inline ECC on it
    is B_E, which holds for the entry's last CAS."""
    timing = cfg.timing[point]
    batch = cfg.field_value("SCHED_WM", "min_batch")
    bound = ((batch + 3) * timing.t_rc + timing.t_rcd + timing.wl + timing.t_wr + timing.t_rtw
             + timing.t_wtr_l + 4 * timing.n + 16)
    if cfg.ecc_enabled:
        bound += timing.rl + 3 * timing.n + timing.t_ccd_l + 8
    return bound


def stretch_events(env, channel, urgent_from, cost):
    """(cycle, cycles) that the specification adds to S for the commands of a channel: a
    refresh that may have been urgent adds `cost` (tRPab + tRFCab) and the cycles in which
    its request can have waited, those in which the counted debt was at the urgent
    threshold `urgent_from` less one before it, and every temperature read or calibration
    command adds `cost`. Without a debt count (refresh enabled after the start) the request
    is taken to wait from the previous refresh."""
    forced = set(forced_refresh_cycles(env, channel, urgent_from))
    counted = channel < len(env.debts)
    history = env.debts[channel].history if counted else []
    events = []
    step = 0
    since = None
    for cycle, _, cmd in env.commands[channel]:
        while step < len(history) and history[step][0] < cycle:
            when, debt = history[step]
            if debt < urgent_from - 1:
                since = None
            elif since is None:
                since = when
            step += 1
        if cmd.name in ("MRR", "MPC"):
            events.append((cycle, cost))
        elif cmd.name in ("REFPB", "REFAB"):
            if cycle in forced:
                waited = cycle - since if since is not None else 0
                events.append((cycle, cost + waited))
            if not counted:
                since = cycle
    return events


def forced_refresh_cycles(env, channel, urgent_from):
    """Cycles of the refreshes of a channel that may have been urgent: issued with the debt
    from the command log at or above the urgent threshold less one credit. A refresh forced
    at a bank's own deadline with less debt is not found."""
    device = env.devices[channel]
    refpb = refab = 0
    found = []
    for cycle, _, cmd in env.commands[channel]:
        if cmd.name not in ("REFPB", "REFAB"):
            continue
        debt = int(device.intervals(cycle)) - refpb - 16 * max(refab - 1, 0)
        if cmd.name == "REFPB":
            refpb += 1
        else:
            refab += 1
        if refab > 1 or cmd.name == "REFPB":
            if debt >= urgent_from - 1:
                found.append(cycle)
    return found


@dataclass
class Piece:
    kind: str
    port: int
    burst_id: int
    channel: int
    key: tuple
    handshake: int
    burst: object = None
    done: int = None
    cas: int = None
    tracked: bool = False


@dataclass
class Burst:
    kind: str
    port: int
    handshake: int
    pieces: list = field(default_factory=list)
    answered: int = None


class ProgressAudit:
    """Matches the pieces of every burst with their RD or WR on the device.

    A piece is tracked when no other piece of the test uses its 64-byte block, so its CAS is
    the one RD or WR to that block. A write has arrived at its channel by its B handshake,
    so for a tracked write the B handshake plus the age cap is a cycle by which it is urgent.
    Each entry that is the oldest urgent entry issues within the bound, so a write with at
    most M older entries still queued issues within (M + 1) bounds of being urgent. M counts
    every piece of the channel that may be older and has not been seen to leave, and never
    exceeds the queue entries of the channel less one. Ages stop during a PHY hold or a
    sequence, and the bound is extended by the pauses and forced refreshes in the interval,
    so both are added."""

    def __init__(self, env, cfg):
        self.env = env
        self.cfg = cfg
        self.amap = cfg.address_map()
        self.bursts = []
        self.open = defaultdict(list)
        self.users = Counter()
        self.pauses = []
        env.monitor.listeners.append(self._event)

    def _event(self, event):
        if event.kind in ("aw", "ar"):
            ax = event.fields["ax"]
            burst = Burst(event.kind, event.port, event.cycle)
            if not slverr(ax):
                for piece in pieces(ax):
                    channel, bank, row, col = self.amap.to_device(piece.block)
                    if not self.amap.in_range(piece.block):
                        continue
                    key = (bank, row, col)
                    self.users[(channel, key)] += 1
                    burst.pieces.append(Piece(event.kind, event.port, ax.id, channel, key,
                                              event.cycle, burst))
            self.bursts.append(burst)
            # B leaves in AW order per port, R in AR order per ID
            key = ("aw", event.port) if event.kind == "aw" else ("ar", event.port, ax.id)
            self.open[key].append(burst)
        elif event.kind == "b":
            queue = self.open[("aw", event.port)]
            burst = self._first_unanswered(queue)
            if burst is not None:
                burst.answered = event.cycle
        elif event.kind == "r" and event.fields["last"]:
            queue = self.open[("ar", event.port, event.fields["id"])]
            burst = self._first_unanswered(queue)
            if burst is not None:
                burst.answered = event.cycle

    @staticmethod
    def _first_unanswered(queue):
        while queue and queue[0].answered is not None:
            queue.pop(0)
        if not queue:
            return None
        return queue[0]

    def pause(self, start, end):
        """Cycles in which a sequence or a PHY hold stopped the command bus."""
        self.pauses.append((start, end))

    def pause_overlap(self, start, end):
        return sum(max(0, min(end, b) - max(start, a)) for a, b in self.pauses)

    def cas_cycles(self, channel, name):
        """CAS cycles by (bank, row, col), the row from the bank's last ACT. With inline ECC
        on, a write has issued when the check WR that carries it has issued."""
        found = defaultdict(list)
        if name == "WR" and self.env.ecc_checks:
            for key, pairs in self.env.ecc_checks[channel].carried.items():
                found[key] = [check for _, check in pairs]
            return found
        open_row = [None] * 16
        for cycle, _, command in self.env.commands[channel]:
            if command.name == "ACT":
                open_row[command.bank] = command.row
            elif command.name == name:
                found[(command.bank, open_row[command.bank], command.col)].append(cycle)
        return found

    def resolve(self):
        """Issue cycle of every tracked piece, and the cycle by which every piece had left
        where that can be seen."""
        cas = {}
        for channel in range(self.cfg.num_channels):
            cas[channel] = {"aw": self.cas_cycles(channel, "WR"),
                            "ar": self.cas_cycles(channel, "RD")}
        every = []
        writes = defaultdict(list)
        for burst in self.bursts:
            for piece in burst.pieces:
                piece.tracked = self.users[(piece.channel, piece.key)] == 1
                if piece.tracked:
                    cycles = cas[piece.channel][piece.kind].get(piece.key, [])
                    after = [c for c in cycles if c >= piece.handshake]
                    piece.cas = after[0] if after else None
                if piece.kind == "ar":
                    piece.done = piece.cas if piece.cas is not None else burst.answered
                else:
                    piece.done = piece.cas
                    writes[(piece.channel, piece.key)].append(piece)
                every.append(piece)

        # writes to one block issue in arrival order, and a merged write leaves at once, so
        # a shared block's write has left by the WR to the block that follows its address
        # handshake after the WRs of every write that may be queued ahead of it
        for (channel, key), group in writes.items():
            if len(group) < 2:
                continue
            issued = cas[channel]["aw"].get(key, [])
            for piece in group:
                if piece.burst.answered is None:
                    continue
                ahead = sum(1 for other in group if other is not piece
                            and other.handshake <= piece.burst.answered)
                ahead -= sum(1 for c in issued if c < piece.handshake)
                after = [c for c in issued if c >= piece.handshake]
                if 0 <= ahead < len(after):
                    piece.done = after[ahead]
                elif ahead < 0 and after:
                    piece.done = after[0]
        return every

    def write_deadlines(self, bound, age_cap, refresh_cost):
        """(piece, urgent by, deadline, older) of every tracked write piece. The cycles of the
        pauses overlapping its wait and of the stretch events in it are added to its
        deadline."""
        every = self.resolve()
        events = {channel: stretch_events(self.env, channel, urgent_threshold(self.cfg),
                                          refresh_cost)
                  for channel in range(self.cfg.num_channels)}
        capacity = self.cfg.regmap.rdq_depth + self.cfg.regmap.wrq_depth
        by_channel = defaultdict(list)
        for piece in every:
            by_channel[piece.channel].append(piece)
        result = []
        for piece in every:
            if piece.kind != "aw" or not piece.tracked or piece.burst.answered is None:
                continue
            arrived = piece.burst.answered
            urgent = arrived + age_cap
            older = 0
            for other in by_channel[piece.channel]:
                if other is piece or other.handshake > arrived:
                    continue
                if other.done is not None and other.done <= urgent:
                    continue
                older += 1
            older = min(older, capacity - 1)
            end = piece.cas if piece.cas is not None else self.env.cycle
            paused = self.pause_overlap(piece.handshake, end)
            extra = sum(n for c, n in events[piece.channel] if piece.handshake <= c <= end)
            deadline = urgent + paused + extra + (older + 1) * bound
            result.append((piece, urgent, deadline, older))
        return result

    def check_writes(self, bound, age_cap, refresh_cost):
        """Fails for a tracked write that issued after its deadline, or not at all.
        Returns the figures of the check."""
        rows = self.write_deadlines(bound, age_cap, refresh_cost)
        # a write still queued at the end is late only once its deadline has passed
        now = self.env.cycle
        late = [(p, u, d, m) for p, u, d, m in rows
                if (p.cas is None and now > d) or (p.cas is not None and p.cas > d)]
        waits = [p.cas - p.burst.answered for p, _, _, _ in rows if p.cas is not None]
        figures = {"tracked_writes": len(rows), "late": len(late),
                   "queue_wait_max": max(waits) if waits else None,
                   "older_max": max((m for _, _, _, m in rows), default=0)}
        if late:
            piece, urgent, deadline, older = late[0]
            issued = f"still queued in cycle {now}" if piece.cas is None \
                else f"issued in cycle {piece.cas}"
            raise AssertionError(
                f"{len(late)} of {len(rows)} tracked writes late: port {piece.port} write to "
                f"channel {piece.channel} bank {piece.key[0]} row {piece.key[1]:#x} col "
                f"{piece.key[2]:#x}, B in cycle {piece.burst.answered}, urgent by {urgent}, "
                f"{older} older entries, deadline {deadline}, {issued}")
        return figures

    def check_oldest(self, bound, age_cap, refresh_cost):
        """Sharper check of the tracked writes: a write is the oldest urgent entry by the
        later of its urgent cycle and the last departure of any piece of its channel whose
        address handshake came before the write's B, and it must issue within the bound
        plus the pauses and stretch events from then on. A write with such a piece whose
        departure is not seen is skipped. Returns (checked, skipped, worst margin)."""
        every = self.resolve()
        events = {channel: stretch_events(self.env, channel, urgent_threshold(self.cfg),
                                          refresh_cost)
                  for channel in range(self.cfg.num_channels)}
        checked = skipped = 0
        worst = None
        late = []
        for channel in range(self.cfg.num_channels):
            mine = sorted((p for p in every if p.channel == channel),
                          key=lambda p: p.handshake)
            for piece in mine:
                if piece.kind != "aw" or not piece.tracked or piece.burst.answered is None:
                    continue
                arrived = piece.burst.answered
                before = [q for q in mine if q is not piece and q.handshake <= arrived]
                if any(q.done is None for q in before):
                    skipped += 1
                    continue
                end = piece.cas if piece.cas is not None else self.env.cycle
                urgent = arrived + age_cap + self.pause_overlap(arrived, end)
                oldest = max([urgent] + [q.done for q in before])
                stretch = (self.pause_overlap(oldest, end)
                           + sum(n for c, n in events[channel] if oldest <= c <= end))
                deadline = oldest + bound + stretch
                checked += 1
                margin = deadline - end
                worst = margin if worst is None else min(worst, margin)
                if end > deadline:
                    late.append((piece, oldest, deadline))
        if late:
            piece, oldest, deadline = late[0]
            raise AssertionError(
                f"{len(late)} of {checked} tracked writes issued past the oldest-urgent "
                f"bound: port {piece.port} write to channel {piece.channel} bank "
                f"{piece.key[0]} row {piece.key[1]:#x} col {piece.key[2]:#x}, B in cycle "
                f"{piece.burst.answered}, oldest urgent by {oldest}, deadline {deadline}, "
                f"issued in cycle {piece.cas}")
        return {"oldest_checked": checked, "oldest_skipped": skipped,
                "oldest_margin_min": worst}

    def read_waits(self):
        """AR handshake to RD of every tracked read piece that issued one."""
        every = self.resolve()
        return [p.cas - p.handshake for p in every
                if p.kind == "ar" and p.tracked and p.cas is not None]
