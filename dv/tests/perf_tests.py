import random

import cocotb
import pyuvm

from env.base_test import YdmTest
from env.monitor import read_int
from env.sequences import Traffic, play, read_item, write_item
from model.burst import Ax

CTRL_OFFSET = 0x0000
REF_CTRL_OFFSET = 0x02C0
FULL_STROBE = (1 << 32) - 1
COMMAND_COUNTERS = ("busy", "row_hits", "row_misses", "turnarounds", "rd_cas", "wr_cas",
                    "acts", "refreshes", "updates")


class ApbWrites:
    """Cycles of the APB write access phases to CTRL and REF_CTRL, and of the rising edges
    of every channel's update and retraining acknowledges, sampled with the port monitor so
    that they share the command log's cycle numbers."""

    def __init__(self, env, channels):
        self.env = env
        self.ctrl = []
        self.ref_ctrl = []
        self.grants = [[] for _ in range(channels)]
        self._acks = [0] * channels
        dut = env.dut
        self.handles = [dut.apb_psel, dut.apb_penable, dut.apb_pready, dut.apb_pwrite]
        sample = env.monitor.sample

        def sampled(cycle):
            sample(cycle)
            self.sample(cycle)
        env.monitor.sample = sampled

    def sample(self, cycle):
        dut = self.env.dut
        updates = read_int(dut.phy_upd_ack_o)
        retrains = read_int(dut.phy_retrain_ack_o)
        for channel, grants in enumerate(self.grants):
            acks = ((updates >> channel) & 1) | (((retrains >> channel) & 1) << 1)
            rising = acks & ~self._acks[channel]
            grants += [cycle] * bin(rising).count("1")
            self._acks[channel] = acks
        if not all(read_int(handle) for handle in self.handles):
            return
        address = read_int(dut.apb_paddr) & ~3
        data = read_int(dut.apb_pwdata)
        if address == CTRL_OFFSET:
            self.ctrl.append((cycle, data))
        elif address == REF_CTRL_OFFSET and data & 1:
            self.ref_ctrl.append(cycle)


def command_counts(log, start, end, n, grants):
    """Counter values for the commands of `log` in cycles start + 1 to end. Row and
    turnaround tracking runs over the whole log."""
    counts = dict.fromkeys(COMMAND_COUNTERS, 0)
    since_act = [False] * 16
    last_cas = None
    for cycle, _, command in log:
        inside = start < cycle <= end
        name = command.name
        if name == "ACT":
            since_act[command.bank] = False
            counts["acts"] += inside
        elif name in ("RD", "WR"):
            hit = since_act[command.bank]
            since_act[command.bank] = True
            if inside:
                counts["row_hits" if hit else "row_misses"] += 1
                counts["rd_cas" if name == "RD" else "wr_cas"] += 1
                counts["busy"] += n
                if last_cas is not None and last_cas != name:
                    counts["turnarounds"] += 1
            last_cas = name
        elif name in ("REFPB", "REFAB"):
            counts["refreshes"] += inside
    counts["updates"] = sum(1 for cycle in grants if start < cycle <= end)
    return counts


def debt_range(log, enabled, start, end, interval):
    """Refresh debt at `end` and its largest value in start + 1 to end, from the credits of
    whole intervals since `enabled` and the refreshes issued since then."""
    refreshes = sorted(cycle for cycle, _, command in log
                       if command.name in ("REFPB", "REFAB") and cycle > enabled)
    done = 0
    peak = 0
    debt = 0
    for cycle in range(start + 1, end + 1):
        while done < len(refreshes) and refreshes[done] <= cycle:
            done += 1
        debt = max(0, (cycle - enabled) // interval - done)
        peak = max(peak, debt)
    return debt, peak


@pyuvm.test()
class CountersSnapshot(YdmTest):
    """Every counter of every channel against the command log, the update grants and the
    stimulus. A window of mixed traffic with an update and a retraining checks the command
    counters across snapshots taken mid-traffic. A window in which an update grant holds a
    known number of queued reads and writes in channel 0 checks occupancy, peaks and the
    clear, alone and written together with a snapshot. Refresh debt is checked within one
    credit."""

    max_cycles = 60_000
    held_reads = 20
    held_writes = 12

    def settings(self):
        settings = super().settings()
        # no pull-in, so the debt grows visibly while the update holds the bus
        settings.fields["REF_CTRL"] = {"enable": 1, "per_bank": 1, "postpone_limit": 32,
                                       "pullin_limit": 0}
        return settings

    async def bring_up(self):
        self.apb_writes = ApbWrites(self.env, self.cfg.num_channels)
        await super().bring_up()
        # credits accrue from the end of initialization, which the STATUS poll just saw
        self.credits_from = max(self.apb_writes.ref_ctrl[-1] + 1, self.env.cycle)

    async def snapshot(self, clear=False):
        """Pulse cycle of a SNAPSHOT and the counter fields of every channel."""
        env = self.env
        regmap = self.cfg.regmap
        await env.apb.write("CTRL", regmap["CTRL"].pack(snapshot=1, counter_clear=int(clear)))
        cycle, _ = self.apb_writes.ctrl[-1]
        await env.clocks(2)
        values = []
        for channel in range(self.cfg.num_channels):
            words = {}
            for reg in regmap:
                if reg.name.startswith(f"CNT{channel}_"):
                    words[reg.offset] = await env.apb.read(reg.offset)
            values.append(regmap.counter_fields(channel, words))
        return cycle + 1, values

    async def clear(self):
        await self.env.apb.write("CTRL", self.cfg.regmap["CTRL"].pack(counter_clear=1))
        return self.apb_writes.ctrl[-1][0] + 1

    def compare(self, label, before, after, start, end):
        env = self.env
        timing = self.cfg.timing[0]
        totals = []
        for channel in range(self.cfg.num_channels):
            expected = command_counts(env.commands[channel], start, end, timing.n,
                                      self.apb_writes.grants[channel])
            expected["cycles"] = end - start
            seen = {name: after[channel][name] - (before[channel][name] if before else 0)
                    for name in expected}
            wrong = {name: (seen[name], expected[name]) for name in expected
                     if seen[name] != expected[name]}
            self.logger.info(f"{label}, channel {channel}: counters {seen}")
            assert not wrong, f"{label}, channel {channel}: counter (read, derived) {wrong}"
            totals.append(seen)
        return totals

    def check_debt(self, label, values, start, end):
        enabled = self.credits_from
        interval = self.cfg.timing[0].t_refi // 16
        for channel in range(self.cfg.num_channels):
            read = values[channel]
            debt, peak = debt_range(self.env.commands[channel], enabled, start, end, interval)
            assert abs(read["refresh_debt"] - debt) <= 1, \
                f"{label}, channel {channel}: REFRESH_DEBT {read['refresh_debt']}, derived " \
                f"{debt} within one credit"
            assert peak - 1 <= read["refresh_debt_peak"] <= peak + 1, \
                f"{label}, channel {channel}: REFRESH_DEBT_PEAK {read['refresh_debt_peak']}, " \
                f"derived {peak}"
            assert read["refresh_debt_peak"] >= read["refresh_debt"]

    def check_held(self, label, first, second, span):
        """Occupancy sums over `span` cycles with the held pieces in channel 0 alone."""
        for channel in range(self.cfg.num_channels):
            reads, writes = (self.held_reads, self.held_writes) if channel == 0 else (0, 0)
            before = first[channel] if first else {"rdq_occ_acc": 0, "wrq_occ_acc": 0}
            after = second[channel]
            assert after["rdq_occ_acc"] - before["rdq_occ_acc"] == reads * span, \
                f"{label}, channel {channel}: RDQ_OCC_ACC grew by " \
                f"{after['rdq_occ_acc'] - before['rdq_occ_acc']}, expected {reads * span}"
            assert after["wrq_occ_acc"] - before["wrq_occ_acc"] == writes * span, \
                f"{label}, channel {channel}: WRQ_OCC_ACC grew by " \
                f"{after['wrq_occ_acc'] - before['wrq_occ_acc']}, expected {writes * span}"
            assert (after["rdq_occ_peak"], after["wrq_occ_peak"]) == (reads, writes), \
                f"{label}, channel {channel}: occupancy peaks " \
                f"{(after['rdq_occ_peak'], after['wrq_occ_peak'])}, expected {(reads, writes)}"

    async def body(self):
        env = self.env
        regmap = self.cfg.regmap
        amap = self.cfg.address_map()
        ports = self.cfg.num_ports
        channels = self.cfg.num_channels
        reset_clear = await self.clear()

        # mixed traffic, an update and a retraining, snapshots in mid-traffic
        blocks = [amap.to_addr(channel, bank, row, col) for channel in range(channels)
                  for bank in (1, 2, 5, 6, 11) for row in (3, 4) for col in range(0, 64, 5)]
        traffic = Traffic(self.rng, blocks, ids=4, read_share=0.6, lengths=(1, 2, 4))
        running = cocotb.start_soon(play(env, {p: traffic.items(160) for p in range(ports)}))
        for channel, phy in enumerate(env.phys):
            phy.request("update", 20, env.cycle + 700 + 37 * channel)
            phy.request("retrain", 20, env.cycle + 1500 + 37 * channel)
        await env.clocks(200)
        first, counted_first = await self.snapshot()
        await env.clocks(2000)
        second, counted_second = await self.snapshot()
        seen = self.compare("traffic window", counted_first, counted_second, first, second)
        self.compare("since the first clear", None, counted_second, reset_clear, second)
        self.check_debt("traffic window", counted_second, reset_clear, second)
        for name in ("rd_cas", "wr_cas", "row_hits", "row_misses", "turnarounds", "updates",
                     "refreshes"):
            assert all(counts[name] > 0 for counts in seen), \
                f"precondition: no {name} in the traffic window of some channel"
        await running
        await env.quiesce()
        for channel in range(channels):
            for _ in range(200):
                status = await env.apb.read_fields(f"CHAN_STATUS{channel}")
                if status["rdq_empty"] and status["wrq_empty"]:
                    break
                await env.clocks(10)
            else:
                raise AssertionError(f"channel {channel} queues not empty after the traffic")

        # a long update grant on every channel holds a known set of queued pieces
        cleared = await self.clear()
        for phy in env.phys:
            phy.request("update", 2500)
        granted = (1 << channels) - 1
        while read_int(env.dut.phy_upd_ack_o) != granted:
            await env.clocks(1)
        answered = env.scoreboard.model.stats["b"]
        reads = [amap.to_addr(0, 7, 30, col) for col in range(self.held_reads)]
        writes = [amap.to_addr(0, 8, 31, col) for col in range(self.held_writes)]
        held = cocotb.start_soon(play(env, {
            0: [read_item(Ax(id=col % 4, addr=a, len=1, size=5)) for col, a in
                enumerate(reads)],
            ports - 1: [write_item(self.rng, Ax(id=col % 4, addr=a, len=1, size=5))
                        for col, a in enumerate(writes)]}))
        while env.scoreboard.model.stats["b"] < answered + self.held_writes:
            await env.clocks(4)
        await env.clocks(80)

        start, at_start = await self.snapshot()
        await env.clocks(300)
        end, at_end = await self.snapshot()
        both, at_both = await self.snapshot(clear=True)
        await env.clocks(200)
        last, at_last = await self.snapshot()
        assert read_int(env.dut.phy_upd_ack_o) == granted, \
            "precondition: an update grant ended early"

        self.compare("since the clear before the hold", None, at_start, cleared, start)
        self.compare("held window", at_start, at_end, start, end)
        self.compare("snapshot written with the clear", at_end, at_both, end, both)
        self.compare("after the clear with the snapshot", None, at_last, both, last)
        self.check_held("held window", at_start, at_end, end - start)
        self.check_held("snapshot written with the clear", at_end, at_both, both - end)
        self.check_held("after the clear with the snapshot", None, at_last, last - both)
        self.check_debt("held window", at_end, cleared, end)
        self.check_debt("after the clear", at_last, both, last)
        self.logger.info(f"refresh debt and peak of channel 0: {at_end[0]['refresh_debt']}, "
                         f"{at_end[0]['refresh_debt_peak']} in the held window, "
                         f"{at_last[0]['refresh_debt']}, {at_last[0]['refresh_debt_peak']} "
                         f"after the clear")
        assert all(values["refresh_debt"] >= 3 for values in at_last), \
            "precondition: no refresh debt built up"
        await held


def stream_address(amap, port, index, channels):
    """Piece `index` of port `port`'s read stream: channels in turn, row hits in a bank of
    the port's own."""
    channel = index % channels
    column = (index // channels) % 64
    bank = (3 * port + index // (64 * channels)) % 16
    return amap.to_addr(channel, bank, 40 + port, column)


@pyuvm.test()
class ReturnPathStall(YdmTest):
    """Port 0 holds RREADY low for thousands of cycles with reads outstanding in every
    channel, up to its return-buffer quota, while the other ports read the same channels at
    full rate. Their R throughput must stay at least 90% of the throughput that they reach
    with port 0 idle, and port 0's data must be intact once RREADY rises."""

    max_cycles = 60_000
    quota = 16
    window = 3000
    warmup = 400
    stall_reads = 64

    def settings(self):
        settings = super().settings()
        for port in range(settings.num_ports):
            settings.ports[port] = {"rb_quota": self.quota}
        return settings

    async def measure(self, beats, others):
        env = self.env
        self.running = True
        amap = self.cfg.address_map()
        channels = self.cfg.num_channels

        def stream(port):
            index = self.offsets[port]
            while self.running:
                yield read_item(Ax(id=index % 8, addr=stream_address(amap, port, index,
                                                                     channels),
                                   len=1, size=5))
                index += 1
            self.offsets[port] = index
        for port in others:
            env.agent(port).driver.limit = 64
        traffic = cocotb.start_soon(play(env, {port: stream(port) for port in others}))
        await env.clocks(self.warmup)
        start = sum(beats[port] for port in others)
        await env.clocks(self.window)
        rate = (sum(beats[port] for port in others) - start) / self.window
        self.running = False
        await traffic
        return rate

    async def body(self):
        env = self.env
        ports = self.cfg.num_ports
        channels = self.cfg.num_channels
        amap = self.cfg.address_map()
        others = list(range(1, ports))
        self.offsets = dict.fromkeys(range(ports), 0)
        beats = [0] * ports

        def count(event):
            if event.kind == "r":
                beats[event.port] += 1
        env.monitor.listeners.append(count)

        baseline = await self.measure(beats, others)

        # port 0 fills its quota in every channel and stops taking R beats
        stalled = env.agent(0)
        blocks = [amap.to_addr(index % channels, 15, 90, index // channels)
                  for index in range(self.stall_reads)]
        await play(env, {0: [write_item(self.rng, Ax(id=1, addr=b, len=1, size=5))
                             for b in blocks]})
        stalled.driver.limit = self.stall_reads
        stalled.stall("r", True)
        stall_start = env.cycle
        held = cocotb.start_soon(play(env, {0: [read_item(Ax(id=index % 4, addr=b, len=1,
                                                              size=5))
                                                for index, b in enumerate(blocks)]}))
        await env.clocks(300)
        before = beats[0]
        rate = await self.measure(beats, others)
        stall_cycles = env.cycle - stall_start
        assert beats[0] == before, "port 0 took R beats with RREADY low"
        pending = env.scoreboard.model.outstanding()[0][1]
        stalled.stall("r", False)
        await held

        env.record("test_return_path_stall", baseline_beats_per_cycle=round(baseline, 3),
                   stalled_beats_per_cycle=round(rate, 3), ratio=round(rate / baseline, 3),
                   stall_cycles=stall_cycles, quota=self.quota, stalled_reads=pending,
                   build=self.build)
        self.logger.info(f"other ports' R beats per cycle: {baseline:.3f} with port 0 idle, "
                         f"{rate:.3f} with port 0 stalled for {stall_cycles} cycles "
                         f"holding {pending} reads")
        assert pending >= self.quota * channels // 2, \
            f"precondition: port 0 held only {pending} reads during the stall"
        assert rate >= 0.9 * baseline, \
            f"other ports reach {rate:.3f} R beats per cycle against {baseline:.3f} " \
            f"with port 0 idle"


@pyuvm.test()
class QosAging(YdmTest):
    """High-QoS ports saturate channel 0 with reads and writes while a low-QoS port issues
    one read and one write at a time to the same channel. A write has arrived in its queue
    by its B, so every write must reach its WR within D + S cycles of its B, the queue
    bound of the specification's aging bound. The environment holds every read and write of
    every port to the port bounds. The waits of the low-QoS port at the arbiter (AW
    handshake to B) and from AR to RD are reported. Every address is used once, so each
    CAS names its piece."""

    max_cycles = 80_000
    age_limit = 64
    age_cap = 512
    duration = 10_000
    loops = 14

    def settings(self):
        settings = super().settings()
        settings.fields["SCHED_AGE"] = {"age_cap": self.age_cap}
        for port in range(settings.num_ports):
            settings.ports[port] = {"age_limit": self.age_limit}
        return settings

    async def body(self):
        env = self.env
        ports = self.cfg.num_ports
        low = ports - 1
        amap = self.cfg.address_map()
        used = set()
        events = []
        env.monitor.listeners.append(events.append)
        self.running = True

        def fresh(rng):
            while True:
                key = (rng.randrange(16), rng.randrange(1 << 12), rng.randrange(64))
                if key not in used:
                    used.add(key)
                    return amap.to_addr(0, *key)

        # every loop keeps one burst in flight, so the high-QoS ports hold more reads and
        # writes than the channel's queues, and the low-QoS port one of each
        async def issue(port, write, qos, burst_id, rng):
            agent = env.agent(port)
            while self.running:
                ax = Ax(id=burst_id, addr=fresh(rng), len=1, size=5, qos=qos)
                if write:
                    await agent.write(ax, [(rng.getrandbits(256), FULL_STROBE)] * 2)
                else:
                    await agent.read(ax)

        loops = []
        for port in range(ports):
            qos, count = (0, 1) if port == low else (15, self.loops)
            for write in (True, False):
                for index in range(count):
                    rng = random.Random(self.rng.random())
                    loops.append(cocotb.start_soon(issue(port, write, qos, index % 8, rng)))
        await env.clocks(self.duration)
        self.running = False
        for task in loops:
            await task
        await env.quiesce()
        for _ in range(500):
            if (await env.apb.read_fields("CHAN_STATUS0"))["wrq_empty"]:
                break
            await env.clocks(10)

        # arbiter wait of the low-QoS port's writes
        aw = {}
        arbiter = []
        for event in events:
            if event.port != low:
                continue
            if event.kind == "aw":
                aw.setdefault(event.fields["ax"].id, []).append(event.cycle)
            elif event.kind == "b":
                start = aw[event.fields["id"]].pop(0)
                arbiter.append(event.cycle - start)
                if event.cycle - start == max(arbiter):
                    worst = (start, event.cycle)

        # other ports' writes that passed the arbiter while the worst one had aged
        passed = sum(1 for event in events if event.kind == "b" and event.port != low
                     and worst[0] + self.age_limit < event.cycle < worst[1])

        # address handshake to CAS of every piece
        issued = {}
        open_row = [None] * 16
        for cycle, _, command in env.commands[0]:
            if command.name == "ACT":
                open_row[command.bank] = command.row
            elif command.name in ("RD", "WR"):
                key = (command.bank, open_row[command.bank], command.col)
                issued.setdefault((command.name, key), cycle)
        # a write has arrived by its B, so B to WR is its time in the queue, while AR to RD
        # holds a read's wait at the arbiter and in the queue
        address_to_cas = {"aw": [], "ar": []}
        queued = []
        late = []
        b_cycles = {}
        for event in events:
            if event.kind == "b":
                b_cycles.setdefault((event.port, event.fields["id"]), []).append(event.cycle)
        for event in events:
            if event.kind not in ("aw", "ar"):
                continue
            ax = event.fields["ax"]
            _, bank, row, col = amap.to_device(ax.addr)
            name = "WR" if event.kind == "aw" else "RD"
            cas = issued.get((name, (bank, row, col)))
            assert cas is not None, f"no {name} for the piece of {ax} from port {event.port}"
            address_to_cas[event.kind].append((cas - event.cycle, event.port))
            if event.kind == "aw":
                b = b_cycles[(event.port, ax.id)].pop(0)
                queued.append(cas - b)
                deadline = env.aging.piece_deadline(b, cas)
                if cas > deadline:
                    late.append((event.port, ax, b, deadline, cas))
        low_reads = [wait for wait, port in address_to_cas["ar"] if port == low]
        reads = [wait for wait, _ in address_to_cas["ar"]]

        bound, queue_bound = env.aging.queue_constants(0, env.cycle)
        env.record("test_qos_aging", low_qos_arbiter_wait_max=max(arbiter),
                   low_qos_writes=len(arbiter), write_queue_wait_max=max(queued),
                   read_wait_max=max(reads), low_qos_read_wait_max=max(low_reads),
                   writes=len(queued), reads=len(reads), queue_bound_d=queue_bound,
                   forward_progress_b=bound, age_limit=self.age_limit,
                   worst_low_qos_write=worst, writes_passing_it_once_aged=passed,
                   late_writes=len(late), age_cap=self.age_cap, build=self.build)
        self.logger.info(f"low-QoS write at the arbiter up to {max(arbiter)} cycles over "
                         f"{len(arbiter)} writes, {passed} other writes passed the worst once "
                         f"aged; writes queued up to {max(queued)} cycles, bound D + S with D "
                         f"{queue_bound}; AR to RD up to {max(reads)} cycles (low QoS "
                         f"{max(low_reads)})")
        assert len(arbiter) >= 20, f"precondition: only {len(arbiter)} low-QoS writes"
        if late:
            port, ax, b, deadline, cas = late[0]
            raise AssertionError(
                f"{len(late)} writes past D + S in the queue: port {port} write {ax}, B in "
                f"cycle {b}, deadline {deadline}, WR in cycle {cas}")
