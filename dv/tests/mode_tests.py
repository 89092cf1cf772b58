from bisect import bisect_right

import cocotb
import pyuvm

from env.base_test import YdmTest
from env.sequences import play, read_item, write_item
from model.burst import Ax
from review_tests import EventLog

# cycles from an AR or AW handshake until its piece can be in a channel queue
INTAKE = 6


def count_upto(cycles, cycle):
    return bisect_right(cycles, cycle)


class SchedTest(YdmTest):
    def piece_address(self, banks, col=None):
        return self.cfg.address_map().to_addr(
            0, self.rng.choice(banks), self.rng.randrange(1 << 12),
            self.rng.randrange(64) if col is None else col)

    def piece_reads(self, count, banks):
        return [read_item(Ax(id=index % 4, addr=self.piece_address(banks), len=1, size=5))
                for index in range(count)]

    def piece_writes(self, count, banks):
        return [write_item(self.rng, Ax(id=index % 4, addr=self.piece_address(banks, index % 64),
                                        len=1, size=5))
                for index in range(count)]


@pyuvm.test()
class WriteWatermarks(SchedTest):
    """Port 0 keeps eligible reads queued on channel 0 while port 1 sends writes to other
    banks, with the age cap at its largest so that nothing turns urgent. Fewer writes than
    WR_HIGH_WM must wait for the reads to run out. A larger set must start write mode only
    at WR_HIGH_WM, and every write mode that starts with reads still queued must last at
    least MIN_BATCH writes and end no higher than WR_LOW_WM."""

    max_cycles = 60_000
    high = 12
    low = 4
    batch = 6
    # slack on the queue counts taken from outside the controller
    margin = 2

    def settings(self):
        settings = super().settings()
        settings.fields["SCHED_WM"] = {"wr_high_wm": self.high, "wr_low_wm": self.low,
                                       "min_batch": self.batch}
        settings.fields["SCHED_AGE"] = {"age_cap": 4095}
        settings.fields["REF_CTRL"] = {"enable": 1, "per_bank": 1, "postpone_limit": 32,
                                       "pullin_limit": 0}
        return settings

    async def phase(self, reads, writes, write_delay):
        env = self.env
        log = EventLog(env)
        start = env.phys[0].cycle
        streaming = cocotb.start_soon(play(env, {0: self.piece_reads(reads, range(8))}))
        await env.clocks(write_delay)
        await play(env, {1: self.piece_writes(writes, list(range(8, 16)))})
        await streaming
        commands = [(cycle, cmd.name) for cycle, _, cmd in env.commands[0]
                    if cycle >= start and cmd.name in ("RD", "WR")]
        return log, commands

    def queued_reads(self, log, commands, cycle):
        accepted = count_upto(sorted(log.cycles("ar", port=0)), cycle - INTAKE)
        issued = sum(1 for c, name in commands if name == "RD" and c < cycle)
        return accepted - issued

    def batches(self, commands):
        """(first WR cycle, WR count, cycle of the RD that ends it) of every write mode."""
        found = []
        for index, (cycle, name) in enumerate(commands):
            if name != "WR" or (index and commands[index - 1][1] == "WR"):
                continue
            end = next((c for c, n in commands[index:] if n == "RD"), None)
            count = sum(1 for c, n in commands[index:] if n == "WR" and (end is None or c < end))
            found.append((cycle, count, end))
        return found

    async def body(self):
        env = self.env

        # below the high watermark
        log, commands = await self.phase(400, self.high - 4, 150)
        aw = sorted(log.cycles("aw", port=1))
        for first, count, end in self.batches(commands):
            waiting = self.queued_reads(log, commands, first)
            assert waiting <= self.margin, \
                f"write mode in cycle {first} with {count_upto(aw, first)} writes accepted, " \
                f"below WR_HIGH_WM {self.high}, and about {waiting} reads queued"

        # past the high watermark
        log, commands = await self.phase(500, 3 * self.high, 150)
        aw = sorted(log.cycles("aw", port=1))
        b = sorted(log.cycles("b", port=1))
        checked = 0
        for first, count, end in self.batches(commands):
            if self.queued_reads(log, commands, first) <= self.margin:
                continue
            issued = sum(1 for c, n in commands if n == "WR" and c < first)
            at_most = count_upto(aw, first) - issued
            assert at_most >= self.high, \
                f"write mode in cycle {first} with at most {at_most} writes queued, " \
                f"WR_HIGH_WM {self.high}"
            if end is None:
                continue
            checked += 1
            assert count >= self.batch, \
                f"write mode from cycle {first} to {end} issued {count} writes, " \
                f"MIN_BATCH {self.batch}"
            at_least = count_upto(b, end - INTAKE) - issued - count
            assert at_least <= self.low + self.margin, \
                f"write mode ended in cycle {end} with at least {at_least} writes queued, " \
                f"WR_LOW_WM {self.low}"
        assert checked, "no write mode started with reads queued"


class QosPriority(SchedTest):
    """Ports 0 and 1 each keep a backlog of row-hit reads to channel 0 with aging off. The
    share of the R bursts of port 1 while both ports have a backlog shows the arbiter's
    order."""

    max_cycles = 60_000
    qos = (15, 0)
    reads = 300

    def settings(self):
        settings = super().settings()
        for port in range(settings.num_ports):
            settings.ports[port] = {"age_limit": 0}
        return settings

    async def body(self):
        env = self.env
        log = EventLog(env)
        per_port = {}
        for port, qos in enumerate(self.qos):
            # bursts of four row hits in banks of the port's own, so that more pieces wait
            # than the testbench's 32 bursts in flight and they leave the queue in about
            # arrival order
            amap = self.cfg.address_map()
            banks = range(8 * port, 8 * port + 8)
            rows = {bank: self.rng.randrange(1 << 12) for bank in banks}
            per_port[port] = [
                read_item(Ax(id=4 * port + index % 4, addr=amap.to_addr(
                    0, banks[index % 8], rows[banks[index % 8]], 4 * ((index // 8) % 16)),
                    len=7, size=5, qos=qos))
                for index in range(self.reads)]
        await play(env, per_port)
        events = [e for e in log.events if e.kind == "r" and e.fields["last"]]
        start = min(e.cycle for e in log.events if e.kind == "ar") + 200
        end = min(max(e.cycle for e in events if e.port == port) for port in (0, 1)) - 200
        window = [e for e in events if start <= e.cycle <= end]
        share = sum(1 for e in window if e.port == 1) / max(len(window), 1)
        self.logger.info(f"port 1 share of {len(window)} reads returned in cycles {start} to "
                         f"{end}: {share:.2f}")
        assert len(window) >= 100, f"only {len(window)} reads in the window"
        self.check_share(share)


@pyuvm.test()
class QosHighFirst(QosPriority):
    def check_share(self, share):
        assert share <= 0.1, f"QoS 0 port took {share:.0%} of the reads next to a QoS 15 port"


@pyuvm.test()
class QosEqual(QosPriority):
    qos = (7, 7)

    def check_share(self, share):
        assert 0.3 <= share <= 0.7, f"port 1 took {share:.0%} of the reads at equal QoS"
