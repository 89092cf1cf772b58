import itertools
import random

import pytest

from model.addrmap import AddressMap
from model.burst import DECERR, FIXED, INCR, OKAY, RESERVED, SLVERR, WRAP, Ax, beats, pieces
from model.pattern import initial_piece
from model.ref_model import RefModel, RefModelError

BASE = 0x1000
FULL32 = (1 << 32) - 1


class Bench:
    """Drives a RefModel with whole bursts, one handshake per cycle."""

    def __init__(self, num_ports=2, **options):
        self.map = AddressMap(num_channels=1)
        self.model = RefModel(self.map, num_ports, **options)
        self.cycle = 0

    def tick(self, cycles=1):
        self.cycle += cycles
        return self.cycle

    def initial(self, address):
        return initial_piece(*self.map.to_device(address & ~63))

    def write(self, port, address, data, strobes=None, ax=None, bresp=OKAY, respond=True):
        """INCR full-width write of `data` (whole beats); returns the AW cycle."""
        ax = ax or Ax(id=port, addr=address, len=len(data) // 32 - 1, size=5, burst=INCR)
        t_aw = self.tick()
        self.model.aw(t_aw, port, ax)
        for k in range(ax.beats):
            chunk = int.from_bytes(data[32 * k:32 * k + 32], "little")
            strb = strobes[k] if strobes else (1 << 32) - 1
            self.model.w(self.tick(), port, chunk, strb, k == ax.beats - 1)
        if respond:
            self.model.b(self.tick(), port, ax.id, bresp)
        return t_aw

    def ar(self, port, address, beats=2, rid=None, ax=None):
        ax = ax or Ax(id=port if rid is None else rid, addr=address, len=beats - 1, size=5)
        self.model.ar(self.tick(), port, ax)
        return ax

    def r(self, port, data, rid=None, resp=OKAY, first=0, count=None, total=None):
        count = count if count is not None else len(data) // 32
        total = total if total is not None else first + count
        for k in range(first, first + count):
            chunk = int.from_bytes(data[32 * k:32 * k + 32], "little")
            self.model.r(self.tick(), port, port if rid is None else rid, chunk, resp,
                         k == total - 1)


def block(value):
    return bytes([value]) * 64


# burst arithmetic

def test_incr_unaligned_narrow_lanes():
    ax = Ax(id=0, addr=0x103, len=3, size=2, burst=INCR)
    lanes = [(b.base, b.lower, b.upper) for b in beats(ax)]
    assert lanes == [(0x100, 3, 3), (0x100, 4, 7), (0x100, 8, 11), (0x100, 12, 15)]


def test_wrap_revisits_first_block():
    ax = Ax(id=0, addr=0x1060, len=15, size=5, burst=WRAP)
    found = pieces(ax)
    assert [p.block for p in found] == [0x1040 + 64 * k for k in range(7)] + [0x1000, 0x1040]
    assert found[0].need == ((1 << 32) - 1) << 32
    assert found[-1].need == (1 << 32) - 1


def test_narrow_wrap_below_bus_width():
    ax = Ax(id=0, addr=0x10C, len=3, size=2, burst=WRAP)
    assert [(b.base + b.lower) for b in beats(ax)] == [0x10C, 0x100, 0x104, 0x108]


def test_fixed_beats_are_separate_pieces():
    ax = Ax(id=0, addr=0x204, len=2, size=2, burst=FIXED)
    assert [(p.block, p.need) for p in pieces(ax)] == [(0x200, 0xF0)] * 3


# data outcomes

def test_write_in_force_after_b():
    bench = Bench()
    bench.write(0, BASE, block(0x11))
    bench.ar(1, BASE)
    bench.r(1, block(0x11))
    with pytest.raises(RefModelError, match="returned"):
        bench.ar(1, BASE)
        bench.r(1, bench.initial(BASE))


def test_read_in_flight_sees_none_or_all():
    old = None
    for returned, ok in (("old", True), ("new", True), ("mixed", False)):
        bench = Bench()
        old = bench.initial(BASE)
        bench.ar(1, BASE)
        bench.write(0, BASE, block(0x22), respond=False)
        data = {"old": old, "new": block(0x22), "mixed": old[:32] + block(0x22)[32:]}[returned]
        if ok:
            bench.r(1, data)
            bench.model.b(bench.tick(), 0, 0, OKAY)
        else:
            with pytest.raises(RefModelError):
                bench.r(1, data)


def test_write_after_last_r_never_seen():
    bench = Bench()
    bench.ar(1, BASE)
    bench.r(1, bench.initial(BASE))
    bench.write(0, BASE, block(0x33))
    bench.ar(1, BASE)
    bench.r(1, block(0x33))


def test_incomplete_write_data_not_seen():
    bench = Bench()
    ax = Ax(id=0, addr=BASE, len=1, size=5)
    bench.model.aw(bench.tick(), 0, ax)
    bench.model.w(bench.tick(), 0, int.from_bytes(block(0x44)[:32], "little"), (1 << 32) - 1, 0)
    bench.ar(1, BASE)
    with pytest.raises(RefModelError):
        bench.r(1, block(0x44)[:32] + bench.initial(BASE)[32:])


def test_same_port_writes_land_in_aw_order():
    bench = Bench()
    bench.write(0, BASE, block(0x01))
    bench.write(0, BASE, block(0x02))
    bench.ar(1, BASE)
    with pytest.raises(RefModelError):
        bench.r(1, block(0x01))


def test_same_port_prefix_rule():
    bench = Bench()
    bench.ar(1, BASE)
    bench.write(0, BASE, block(0x01), respond=False)
    bench.write(0, BASE + 32, block(0x02)[:32], respond=False)
    # seeing the second write piece implies seeing the first
    half = block(0x01)[:32] + block(0x02)[:32]
    bench.r(1, half)
    bench = Bench()
    bench.ar(1, BASE)
    bench.write(0, BASE, block(0x01), respond=False)
    bench.write(0, BASE + 32, block(0x02)[:32], respond=False)
    with pytest.raises(RefModelError):
        bench.r(1, bench.initial(BASE)[:32] + block(0x02)[:32])


def test_cross_port_writes_either_order_then_consistent():
    bench = Bench(num_ports=3)
    ax0 = Ax(id=0, addr=BASE, len=1, size=5)
    ax1 = Ax(id=1, addr=BASE, len=1, size=5)
    bench.write(0, BASE, block(0xA0), ax=ax0, respond=False)
    bench.write(1, BASE, block(0xB1), ax=ax1, respond=False)
    bench.model.b(bench.tick(), 0, 0, OKAY)
    bench.model.b(bench.tick(), 1, 1, OKAY)
    bench.ar(2, BASE)
    bench.r(2, block(0xA0))
    # the first read fixed the order, so a second read must agree
    bench.ar(2, BASE)
    with pytest.raises(RefModelError):
        bench.r(2, block(0xB1))


def test_later_read_of_same_port_sees_what_earlier_saw():
    bench = Bench()
    bench.ar(1, BASE, rid=1)
    bench.ar(1, BASE, rid=2)
    bench.write(0, BASE, block(0x55), respond=False)
    bench.r(1, block(0x55), rid=1)
    with pytest.raises(RefModelError):
        bench.r(1, bench.initial(BASE), rid=2)


def test_masked_write_merges_bytes():
    bench = Bench()
    strobes = [0x0000FFFF, 0]
    bench.write(0, BASE, block(0x66), strobes=strobes)
    bench.ar(1, BASE)
    expected = block(0x66)[:16] + bench.initial(BASE)[16:]
    bench.r(1, expected)


# ordering and responses

def test_r_order_per_id():
    bench = Bench()
    bench.write(0, BASE, block(0x01))
    bench.write(0, BASE + 64, block(0x02))
    bench.ar(1, BASE, rid=7)
    bench.ar(1, BASE + 64, rid=7)
    with pytest.raises(RefModelError):
        bench.r(1, block(0x02), rid=7)


def test_rlast_and_beat_count():
    bench = Bench()
    bench.ar(1, BASE, beats=2)
    with pytest.raises(RefModelError, match="RLAST"):
        bench.r(1, bench.initial(BASE), count=1, total=1)


def test_interleave_inside_piece_fails():
    bench = Bench()
    bench.ar(1, BASE, beats=2, rid=1)
    bench.ar(1, BASE + 64, beats=2, rid=2)
    bench.r(1, bench.initial(BASE), rid=1, count=1, total=2)
    with pytest.raises(RefModelError, match="inside a piece"):
        bench.r(1, bench.initial(BASE + 64), rid=2)


def test_interleave_disabled_keeps_ar_order():
    bench = Bench(interleave_disabled={1})
    bench.ar(1, BASE, rid=1)
    bench.ar(1, BASE + 64, rid=2)
    with pytest.raises(RefModelError, match="interleaving disabled"):
        bench.r(1, bench.initial(BASE + 64), rid=2)


def test_b_in_aw_order():
    bench = Bench()
    bench.write(0, BASE, block(1), ax=Ax(id=3, addr=BASE, len=1, size=5), respond=False)
    bench.write(0, BASE + 64, block(2), ax=Ax(id=4, addr=BASE + 64, len=1, size=5),
                respond=False)
    with pytest.raises(RefModelError, match="oldest burst"):
        bench.model.b(bench.tick(), 0, 4, OKAY)


def test_decerr_and_slverr():
    bench = Bench()
    top = bench.map.mem_size_mb << 20
    ax = Ax(id=0, addr=top - 64, len=3, size=5)
    bench.write(0, top - 64, block(9) * 2, ax=ax, bresp=DECERR)
    bench.ar(1, 0, ax=Ax(id=1, addr=top - 64, len=3, size=5))
    bench.r(1, block(9), rid=1, count=2, total=4)
    bench.r(1, bytes(128), rid=1, resp=DECERR, first=0, count=2, total=2)
    bench.ar(1, 0, ax=Ax(id=1, addr=BASE, len=2, size=5, burst=RESERVED))
    bench.r(1, bytes(96), rid=1, resp=SLVERR)
    bench.write(0, BASE, block(1) + bytes(32),
                ax=Ax(id=0, addr=BASE, len=2, size=5, burst=WRAP), bresp=SLVERR)
    bench.model.finish(bench.tick())


def test_lost_burst_found_at_finish():
    bench = Bench()
    bench.ar(1, BASE)
    with pytest.raises(RefModelError, match="answered with 0"):
        bench.model.finish(bench.tick())


def test_reset_makes_written_bytes_undefined():
    bench = Bench()
    bench.write(0, BASE, block(0x77), strobes=[0xFF, 0])
    bench.model.reset(bench.tick())
    bench.ar(1, BASE)
    anything = block(0xEE)[:8] + bench.initial(BASE)[8:]
    bench.r(1, anything)
    bench.ar(1, BASE)
    with pytest.raises(RefModelError):
        bench.r(1, block(0xEE))


def test_read_piece_lists_allowed_contents():
    bench = Bench()
    bench.write(0, BASE, block(0x10))
    bench.write(1, BASE, block(0x20), ax=Ax(id=1, addr=BASE, len=1, size=5), respond=False)
    allowed = bench.model.read_piece(BASE)
    assert block(0x10) in allowed and block(0x20) in allowed
    assert bench.initial(BASE) not in allowed
    assert block(0x10)[:32] + block(0x20)[32:] not in allowed


# byte sets of the model

def test_value_no_write_gave_is_rejected():
    bench = Bench(num_ports=3)
    bench.ar(2, BASE)
    bench.write(0, BASE, block(0x10), respond=False)
    bench.write(1, BASE, block(0x20), ax=Ax(id=1, addr=BASE, len=1, size=5), respond=False)
    returned = bytearray(block(0x10))
    returned[17] = 0x5A
    with pytest.raises(RefModelError, match=r"byte 17 is 5a, allowed 10 or 20\. "):
        bench.r(2, bytes(returned))


def test_value_older_than_completed_write_is_rejected():
    bench = Bench(num_ports=3)
    bench.write(0, BASE, block(0x10))
    bench.write(1, BASE, block(0x20), ax=Ax(id=1, addr=BASE, len=1, size=5))
    bench.ar(2, BASE)
    with pytest.raises(RefModelError, match="returned"):
        bench.r(2, block(0x10))


def test_value_older_than_completed_write_of_in_flight_block_is_rejected():
    bench = Bench(num_ports=3)
    bench.ar(2, BASE, rid=5)
    bench.write(0, BASE, block(0x10))
    bench.ar(2, BASE, rid=6)
    bench.write(1, BASE, block(0x20), ax=Ax(id=1, addr=BASE, len=1, size=5), respond=False)
    # the first read may still show the initial content, the second may not
    bench.r(2, bench.initial(BASE), rid=5)
    with pytest.raises(RefModelError, match="returned"):
        bench.r(2, bench.initial(BASE), rid=6)


def test_read_answered_before_ar_sets_floor():
    bench = Bench(num_ports=3)
    bench.ar(2, BASE)
    bench.write(0, BASE, block(0x10), respond=False)
    bench.r(2, block(0x10))
    bench.ar(1, BASE)
    with pytest.raises(RefModelError, match="returned"):
        bench.r(1, bench.initial(BASE))


def test_partial_sight_of_a_write_is_rejected():
    bench = Bench(num_ports=3)
    bench.ar(2, BASE)
    bench.write(0, BASE, block(0x10), strobes=[0xFF, 0xFF], respond=False)
    returned = bytearray(bench.initial(BASE))
    returned[3] = 0x10
    with pytest.raises(RefModelError):
        bench.r(2, bytes(returned))


def test_overlapping_writes_order_learned_per_byte():
    bench = Bench(num_ports=3)
    bench.ar(2, BASE, rid=1)
    bench.write(0, BASE, block(0x10), strobes=[0xFFFF, 0], respond=False)
    bench.write(1, BASE, block(0x20), ax=Ax(id=1, addr=BASE, len=1, size=5),
                strobes=[0xFFFF, 0], respond=False)
    bench.model.b(bench.tick(), 0, 0, OKAY)
    bench.model.b(bench.tick(), 1, 1, OKAY)
    bench.ar(2, BASE, rid=2)
    # the first read is still open, so nothing retires and its answer orders the writes
    both = block(0x20)[:16] + bench.initial(BASE)[16:]
    bench.r(2, both, rid=1)
    bench.r(2, both, rid=2)
    bench.ar(2, BASE, rid=3)
    with pytest.raises(RefModelError, match="byte 0 is 10"):
        bench.r(2, block(0x10)[:16] + bench.initial(BASE)[16:], rid=3)


def concurrent_writes(bench, values, respond=True):
    """Full writes of `values` to BASE from ports 0, 1, ..., all in flight together."""
    axes = [Ax(id=port, addr=BASE, len=1, size=5) for port in range(len(values))]
    for port, value in enumerate(values):
        bench.write(port, BASE, block(value), ax=axes[port], respond=False)
    if respond:
        for port, ax in enumerate(axes):
            bench.model.b(bench.tick(), port, ax.id, OKAY)
    return axes


def test_torn_write_in_flight_is_rejected():
    bench = Bench(num_ports=3)
    bench.ar(2, BASE)
    concurrent_writes(bench, (0x10, 0x20), respond=False)
    with pytest.raises(RefModelError, match="tears a write"):
        bench.r(2, block(0x10)[:32] + block(0x20)[32:])


def test_torn_write_after_retiring_is_rejected():
    # both writes retire with their order open, and a later read still sees one of them whole
    for returned, ok in (("first", True), ("second", True), ("mixed", False)):
        bench = Bench(num_ports=3)
        concurrent_writes(bench, (0x10, 0x20))
        data = {"first": block(0x10), "second": block(0x20),
                "mixed": block(0x20)[:40] + block(0x10)[40:]}[returned]
        bench.ar(2, BASE)
        if ok:
            bench.r(2, data)
        else:
            with pytest.raises(RefModelError, match="tears a write"):
                bench.r(2, data)


def test_torn_masked_writes_after_retiring_are_rejected():
    # three writes with overlapping masks: any order is allowed, but only whole
    strobes = {0x10: [FULL32, 0], 0x20: [0xFFFF0000, 0xFFFF], 0x30: [0xFF, 0xFF]}
    bench = Bench(num_ports=4)
    for port, (value, strobe) in enumerate(strobes.items()):
        bench.write(port, BASE, block(value), strobes=strobe,
                    ax=Ax(id=port, addr=BASE, len=1, size=5), respond=False)
    for port in range(3):
        bench.model.b(bench.tick(), port, port, OKAY)
    initial = bench.initial(BASE)

    def content(order):
        data = bytearray(initial)
        for value in order:
            mask = strobes[value][0] | (strobes[value][1] << 32)
            for offset in range(64):
                if (mask >> offset) & 1:
                    data[offset] = value
        return bytes(data)

    allowed = bench.model.read_piece(BASE)
    assert content((0x10, 0x20, 0x30)) in allowed
    assert content((0x30, 0x20, 0x10)) in allowed
    assert content((0x20, 0x30, 0x10)) in allowed
    # 0x20 last on bytes 16 to 31 and 0x10 last on byte 0 needs 0x10 after 0x20 after 0x10
    torn = bytearray(content((0x30, 0x10, 0x20)))
    torn[0] = 0x30
    assert bytes(torn) not in allowed
    bench.ar(3, BASE)
    with pytest.raises(RefModelError, match="tears a write"):
        bench.r(3, bytes(torn))


def test_order_shown_once_is_kept_after_retiring():
    bench = Bench(num_ports=3)
    concurrent_writes(bench, (0x10, 0x20))
    bench.ar(2, BASE, rid=1)
    bench.r(2, block(0x20), rid=1)
    bench.ar(2, BASE, rid=2)
    with pytest.raises(RefModelError, match="returned"):
        bench.r(2, block(0x10), rid=2)


def arrival_outcomes(initial, writes, every=False):
    """Every content a read can show when each write of `writes` (port, data, mask) may or
    may not have arrived (or has, with `every`), writes of one port in their order: by
    enumeration."""
    found = set()
    for order in itertools.permutations(range(len(writes))):
        for count in range(len(writes) if every else 0, len(writes) + 1):
            arrived = order[:count]
            legal = True
            for position, index in enumerate(arrived):
                port = writes[index][0]
                earlier = [i for i in range(index) if writes[i][0] == port]
                if any(i not in arrived[:position] for i in earlier):
                    legal = False
            if not legal:
                continue
            data = bytearray(initial)
            for index in arrived:
                _, value, mask = writes[index]
                for offset in range(64):
                    if (mask >> offset) & 1:
                        data[offset] = value[offset]
            found.add(bytes(data))
    return found


@pytest.mark.parametrize("retired", [False, True])
@pytest.mark.parametrize("seed", range(12))
def test_allowed_contents_match_enumeration(seed, retired):
    # few byte values, so that several writes often give the same byte and the search runs
    rng = random.Random(seed)
    bench = Bench(num_ports=4)
    initial = bench.initial(BASE)
    writes = []
    for index in range(rng.randrange(3, 6)):
        port = rng.randrange(3)
        value = bytes(rng.choice((1, 2, 3)) for _ in range(64))
        strobes = [rng.choice((FULL32, 0xFFFF0000, 0x0F0F0F0F, 0x1, 0xFF00)) for _ in range(2)]
        bench.write(port, BASE, value, strobes=strobes,
                    ax=Ax(id=port, addr=BASE, len=1, size=5), respond=False)
        writes.append((port, value, strobes[0] | (strobes[1] << 32)))
    if retired:
        for port, _, _ in writes:
            bench.model.b(bench.tick(), port, port, OKAY)
    outcomes = arrival_outcomes(initial, writes, every=retired)
    allowed = bench.model.read_piece(BASE)
    for content in outcomes:
        assert content in allowed
    tried = 0
    for _ in range(300):
        base = rng.choice(sorted(outcomes))
        other = rng.choice(sorted(outcomes))
        cut = rng.randrange(1, 64)
        mixed = base[:cut] + other[cut:]
        if rng.random() < 0.3:
            mixed = bytearray(mixed)
            mixed[rng.randrange(64)] = rng.choice((1, 2, 3))
            mixed = bytes(mixed)
        assert (mixed in allowed) == (mixed in outcomes), mixed.hex()
        tried += mixed not in outcomes
    assert tried > 0


def test_many_writes_in_flight_from_several_ports():
    ports = 6
    bench = Bench(num_ports=ports + 1)
    reader = ports
    last = {}
    for round_index in range(40):
        axes = []
        for port in range(ports):
            ax = Ax(id=port, addr=BASE, len=1, size=5)
            value = (round_index * ports + port) & 0xFF
            bench.write(port, BASE, block(value), ax=ax, respond=False)
            axes.append((port, ax, value))
        bench.ar(reader, BASE, rid=round_index & 0xFF)
        # every port's write is in flight, so any of this round's values is allowed
        port, ax, value = axes[round_index % ports]
        bench.r(reader, block(value), rid=round_index & 0xFF)
        for port, ax, _ in axes:
            bench.model.b(bench.tick(), port, ax.id, OKAY)
        last = {value for _, _, value in axes}
    bench.ar(reader, BASE, rid=0x80)
    with pytest.raises(RefModelError, match="returned"):
        bench.r(reader, block(min(last) - 1), rid=0x80)
    assert bench.model.stats["read_pieces"] == 41


# random runs of a legal controller: every piece arrives once, in stream order per port,
# and the channel is a sequential memory in arrival order

def legal_run(seed, num_ports=3, operations=50, addresses=(BASE, BASE + 64)):
    rng = random.Random(seed)
    bench = Bench(num_ports=num_ports)
    events = []
    arrivals = []
    for port in range(num_ports):
        t = rng.randrange(4)
        last_w_arrival = last_b = last_w_beat = 0
        last_r_arrival = last_r_beat = 0
        for index in range(operations):
            t += rng.randrange(1, 5)
            address = rng.choice(addresses)
            ax = Ax(id=index, addr=address, len=1, size=5)
            if rng.random() < 0.5:
                data = bytes(rng.randrange(0x80) for _ in range(64))
                strobes = [rng.choice((FULL32, FULL32, 0xFFFF0000, 0x0F0F0F0F, 0x1))
                           for _ in range(2)]
                first = max(t + 1, last_w_beat + 1) + rng.randrange(3)
                beat_cycles = [first, first + 1 + rng.randrange(2)]
                last_w_beat = beat_cycles[-1]
                arrival = max(beat_cycles[-1], last_w_arrival + 1) + rng.randrange(25)
                last_w_arrival = arrival
                t_b = max(arrival + 1, last_b + 1) + rng.randrange(15)
                last_b = t_b
                events.append((t, 0, port, "aw", ax))
                for k, cycle in enumerate(beat_cycles):
                    chunk = int.from_bytes(data[32 * k:32 * k + 32], "little")
                    events.append((cycle, 1, port, "w", (chunk, strobes[k], k == 1)))
                events.append((t_b, 2, port, "b", ax.id))
                mask = strobes[0] | (strobes[1] << 32)
                arrivals.append((arrival, rng.random(), "write", (address, data, mask)))
            else:
                arrival = max(t, last_r_arrival + 1) + rng.randrange(25)
                last_r_arrival = arrival
                first = max(arrival + 1, last_r_beat + 1) + rng.randrange(3)
                last_r_beat = first + 1
                result = {}
                events.append((t, 3, port, "ar", ax))
                events.append((first, 4, port, "r", (ax.id, result, 0)))
                events.append((first + 1, 4, port, "r", (ax.id, result, 1)))
                arrivals.append((arrival, rng.random(), "read", (address, result)))

    # the sequential memory, in arrival order
    memory = {}
    for _, _, kind, item in sorted(arrivals):
        if kind == "write":
            address, data, mask = item
            content = bytearray(memory.get(address, bench.initial(address)))
            for offset in range(64):
                if (mask >> offset) & 1:
                    content[offset] = data[offset]
            memory[address] = bytes(content)
        else:
            address, result = item
            result["data"] = memory.get(address, bench.initial(address))
    return bench, sorted(events, key=lambda e: (e[0], e[1], e[2]))


def play_legal(bench, events, corrupt=None):
    model = bench.model
    for cycle, _, port, kind, item in events:
        if kind == "aw":
            model.aw(cycle, port, item)
        elif kind == "w":
            model.w(cycle, port, *item)
        elif kind == "b":
            model.b(cycle, port, item, OKAY)
        elif kind == "ar":
            model.ar(cycle, port, item)
        else:
            rid, result, beat = item
            data = bytearray(result["data"])
            if corrupt is not None and corrupt[0] is result:
                data[corrupt[1]] = corrupt[2]
            chunk = int.from_bytes(data[32 * beat:32 * beat + 32], "little")
            model.r(cycle, port, rid, chunk, OKAY, beat == 1)



@pytest.mark.parametrize("seed", range(40))
def test_legal_runs_pass(seed):
    bench, events = legal_run(seed)
    play_legal(bench, events)
    bench.model.finish(events[-1][0] + 1)
    assert bench.model.stats["read_pieces"] > 0


@pytest.mark.parametrize("seed", range(10))
def test_legal_runs_with_a_foreign_byte_fail(seed):
    bench, events = legal_run(seed)
    reads = [item[1] for _, _, _, kind, item in events if kind == "r" and item[2] == 1]
    target = reads[len(reads) // 2]
    written = set()
    for _, _, _, kind, item in events:
        if kind == "w":
            written |= set(item[0].to_bytes(32, "little"))
    offset = 5
    initial = {bench.initial(BASE)[offset], bench.initial(BASE + 64)[offset]}
    foreign = next(v for v in range(256) if v not in written and v not in initial) \
        if len(written | initial) < 256 else None
    if foreign is None:
        pytest.skip("every byte value was written")
    with pytest.raises(RefModelError, match=f"byte {offset} is {foreign:02x}"):
        play_legal(bench, events, corrupt=(target, offset, foreign))


# inline ecc hooks

def test_initial_content_option():
    bench = Bench(initial=lambda channel, bank, row, col: bytes(64))
    bench.ar(0, BASE)
    bench.r(0, bytes(64))
    bench.ar(0, BASE + 64)
    with pytest.raises(RefModelError, match="returned"):
        bench.r(0, bench.initial(BASE + 64))


def test_error_word_needs_slverr_with_zero_data():
    bench = Bench()
    key = bench.map.to_device(BASE)
    bench.model.error_words[key] = 1 << 5
    bench.ar(0, BASE)
    bench.r(0, bytes(64), resp=SLVERR)
    assert bench.model.stats["read_pieces_with_errors"] == 1
    bench.ar(0, BASE)
    with pytest.raises(RefModelError, match="OKAY, expected SLVERR"):
        bench.r(0, bench.initial(BASE))

    bench = Bench()
    bench.model.error_words[key] = 1 << 5
    bench.ar(0, BASE)
    with pytest.raises(RefModelError, match="SLVERR with nonzero data"):
        bench.r(0, bytes(range(64)), resp=SLVERR)

    # a read that needs no byte of the word is checked as usual
    bench = Bench()
    bench.model.error_words[key] = 1 << 5
    bench.ar(0, BASE + 48, beats=1, ax=Ax(id=0, addr=BASE + 48, len=0, size=3))
    with pytest.raises(RefModelError, match="SLVERR, expected OKAY"):
        bench.r(0, bytes(32), resp=SLVERR)

    # other blocks of the same burst are unaffected
    bench = Bench()
    bench.model.error_words[bench.map.to_device(BASE + 64)] = 0xFF
    bench.ar(0, BASE, beats=4)
    bench.r(0, bench.initial(BASE), count=2, total=4)
    bench.r(0, bytes(128), resp=SLVERR, first=2, count=2, total=4)
