import random

import cocotb
import pyuvm

from env.base_test import YdmTest
from env.env import REFRESH_WINDOW
from env.sequences import write_item
from model.burst import Ax
from model.refresh_debt import hold_fits, repayment

UPPER = 0xFFFF0000
SPAN = 8192


class HoldSpan(YdmTest):
    """Writes and reads queued on channel 0 when a PHY hold longer than the sequence number
    span starts, and both ports then offering reads and writes to the blocks of the queued
    writes for the whole hold. Pieces may still arrive during the hold, and a read forwarded
    from a queued write is answered in it. The reference model, the device model, the debt
    checker, the aging bound and the controller's assertions (the sequence number span among
    them) are checked through the hold, and the number of requests answered in it is
    recorded."""

    kind = "update"
    hold = 12_000
    postpone_limit = 8
    age_cap = 2048
    queued_writes = 6
    full_blocks = 4
    partial_writes = 4
    outstanding = 64
    conflict_reads = 10
    offered_per_port = 20_000
    max_cycles = 60_000
    stall_limit = 30_000

    def settings(self):
        settings = super().settings()
        settings.fields["REF_CTRL"] = {"enable": 1, "per_bank": 1,
                                       "postpone_limit": self.postpone_limit,
                                       "pullin_limit": 8}
        settings.fields["SCHED_AGE"] = {"age_cap": self.age_cap}
        return settings

    def fresh(self, rng, banks, channel=0):
        amap = self.cfg.address_map()
        while True:
            key = (channel, rng.choice(banks), rng.randrange(1, 1 << 12), rng.randrange(64))
            if key not in self.used:
                self.used.add(key)
                return amap.to_addr(*key)

    def check_headroom(self):
        # the hold must fit the headroom at the derating in use, shift 0 with TEMP_ENABLE clear
        for timing in self.cfg.timing:
            assert hold_fits(timing, 0, self.hold, self.postpone_limit, REFRESH_WINDOW), \
                f"precondition: a {self.kind} hold of {self.hold} cycles does not fit the " \
                f"headroom at a postpone limit of {self.postpone_limit}"
        close = max(repayment(timing, 0, 0)["close"] for timing in self.cfg.timing)
        return close

    async def body(self):
        env = self.env
        rng = self.rng
        close = self.check_headroom()
        ports = self.cfg.num_ports
        self.used = set()
        for port in range(ports):
            env.agent(port).driver.limit = 64

        # reads that conflict in one bank keep read mode through the hold, and leave the
        # front ends room to accept requests during it
        async def conflicts(port, seed):
            local = random.Random(seed)
            agent = env.agent(port)
            for index in range(self.conflict_reads):
                address = self.fresh(local, [0])
                cocotb.start_soon(agent.read(Ax(id=8 + index % 4, addr=address, len=1,
                                                size=5)))
                await env.clocks(12)

        streams = [cocotb.start_soon(conflicts(port, rng.random())) for port in range(ports)]
        await env.clocks(60)

        # queued writes on several banks, below the watermark and far from the age cap
        if self.build == "large":
            # the large build's high watermark is 36 writes
            self.queued_writes, self.full_blocks = 4, 3
        owned = {port: [self.fresh(rng, [1 + (4 * port + bank) % 15 for bank in range(4)])
                        for _ in range(self.queued_writes)] for port in range(ports)}
        writes = []
        for port, blocks in owned.items():
            for index, address in enumerate(blocks):
                item = write_item(rng, Ax(id=index % 4, addr=address, len=1, size=5))
                writes.append(cocotb.start_soon(env.agent(port).write(item.ax, item.beats)))
        for task in writes:
            await task
        for task in streams:
            await task

        # the hold
        phy = env.phys[0]
        grants = len(phy.grant_log)
        phy.request(self.kind, self.hold)
        while not phy._requests.get(self.kind, {}).get("grant"):
            await env.clocks(1)

        # Both ports offer reads of the fully written blocks and full writes to their own,
        # which before the change were forwarded and merged without taking queue entries.
        # Partial writes go to separate blocks and stop after a few, because each one takes
        # a write queue entry and a full write queue stops the port's whole write stream.
        full = {port: blocks[:self.full_blocks] for port, blocks in owned.items()}
        partial = {port: blocks[self.full_blocks:] for port, blocks in owned.items()}
        targets = [address for blocks in full.values() for address in blocks]
        offered = [0] * ports
        self.holding = True

        async def offer(port, seed):
            local = random.Random(seed)
            agent = env.agent(port)
            outstanding = {True: 0, False: 0}
            partial_left = self.partial_writes

            async def run(request, write):
                await request
                outstanding[write] -= 1

            index = 0
            while self.holding and offered[port] < self.offered_per_port:
                write = index % 2 == 0
                if outstanding[write] >= self.outstanding:
                    await env.clocks(1)
                    continue
                if write and partial_left and index % 8 == 2:
                    partial_left -= 1
                    item = write_item(local, Ax(id=4 + index % 4, addr=local.choice(
                        partial[port]), len=1, size=5))
                    request = agent.write(item.ax, [(data, UPPER) for data, _ in item.beats])
                elif write:
                    item = write_item(local, Ax(id=4 + index % 4, addr=local.choice(
                        full[port]), len=1, size=5))
                    request = agent.write(item.ax, item.beats)
                else:
                    request = agent.read(Ax(id=index % 4, addr=local.choice(targets), len=1,
                                            size=5))
                outstanding[write] += 1
                cocotb.start_soon(run(request, write))
                offered[port] += 1
                index += 1
                await env.clocks(1)

        offers = [cocotb.start_soon(offer(port, rng.random())) for port in range(ports)]
        while len(phy.grant_log) == grants:
            await env.clocks(8)
        entry = phy.grant_log[grants]
        self.holding = False
        for task in offers:
            await task
        await env.quiesce()
        self.check_hold(entry, owned, close, sum(offered))

    def check_hold(self, entry, owned, close, offered):
        env = self.env
        grant, fall = entry["grant"], entry["fall"]
        span = fall - entry["request"]

        # preconditions: a hold past the span, with writes queued across it
        assert fall - grant > SPAN, \
            f"precondition: the acknowledge was high for {fall - grant} cycles, not past {SPAN}"
        amap = self.cfg.address_map()
        blocks = {amap.to_device(a)[1:] for blocks in owned.values() for a in blocks}
        open_row = [None] * 16
        first_wr = {}
        for cycle, _, command in env.commands[0]:
            if command.name == "ACT":
                open_row[command.bank] = command.row
            elif command.name == "WR":
                key = (command.bank, open_row[command.bank], command.col)
                if key in blocks:
                    first_wr.setdefault(key, cycle)
        held = [key for key in blocks if first_wr.get(key, 0) > fall]
        assert len(held) >= len(blocks) // 2, \
            f"precondition: only {len(held)} of {len(blocks)} blocks written before the hold " \
            f"had their first WR after it, first WRs {sorted(first_wr.values())}"

        # requests presented after the acknowledge rose and answered before it falls
        early = []
        for port_state in env.scoreboard.times.ports:
            for read in port_state.reads:
                if read.t_ar > grant and read.t_first_r is not None \
                        and read.t_first_r < fall:
                    early.append(f"port {read.port} read {read.ax}: AR in cycle {read.t_ar}, "
                                 f"first R beat in cycle {read.t_first_r}")
            for write in port_state.writes:
                start, _ = write.start
                if start is not None and start > grant and write.t_b is not None \
                        and write.t_b < fall:
                    early.append(f"port {write.port} write {write.ax}: last of AW and W in "
                                 f"cycle {start}, B in cycle {write.t_b}")
        reads = [read for read in env.scoreboard.times.reads() if grant < read.t_ar < fall]
        writes = [write for write in env.scoreboard.times.writes() if grant < write.t_aw < fall]
        debt = env.debts[0]
        figures = {"build": self.build, "kind": self.kind, "request": entry["request"],
                   "grant": grant, "fall": fall, "request_to_fall": span,
                   "acknowledge_cycles": fall - grant, "postpone_limit": self.postpone_limit,
                   "close": close, "offered_in_hold": offered, "ar_in_hold": len(reads),
                   "aw_in_hold": len(writes), "blocks_queued_through_hold": len(held),
                   "peak_excess": debt.peak_excess, "early_answers": len(early)}
        env.record(f"test_hold_span_{self.kind}_{self.build}", **figures)
        self.logger.info(f"hold span: {figures}")
        assert reads and writes, \
            f"precondition: {len(reads)} AR and {len(writes)} AW handshakes during the hold"
        assert debt.peak_excess > 0, "precondition: the hold left no debt above the limit"


@pyuvm.test()
class HoldSpanUpdate(HoldSpan):
    pass


@pyuvm.test()
class HoldSpanRetrain(HoldSpan):
    """As HoldSpanUpdate with a retraining request and a hold just past the span."""

    kind = "retrain"
    hold = 8_400
