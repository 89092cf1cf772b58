"""Port arbiter against a cycle model: gates, QoS, aging and round robin."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, Timer

NUM_PORTS = 6
MAX_PORTS = 6
CHANNEL = 1
NUM_REQ = 2 * NUM_PORTS
WAIT_MAX = 255


def dram_addr(row, bg, ba, col):
    return (row << 10) | (bg << 8) | (ba << 6) | col


def pack_rd_piece(p):
    return (p["chan"] << 102) | (p["addr"] << 74) | (p["mask"] << 10) | (p["ptag"] << 4) | p["qos"]


def pack_wr_piece(p):
    return (p["chan"] << 96) | (p["addr"] << 68) | (p["mask"] << 4) | p["qos"]


def unpack_ins(word):
    return {
        "is_write": (word >> 111) & 1,
        "port": (word >> 108) & 0x7,
        "addr": (word >> 80) & ((1 << 28) - 1),
        "mask": (word >> 16) & ((1 << 64) - 1),
        "ptag": (word >> 10) & 0x3F,
        "line": (word >> 4) & 0x3F,
        "qos": word & 0xF,
    }


class ArbiterModel:
    """Aged streams first, in the order in which they aged, then higher QoS, then round robin
    from the last winner."""

    def __init__(self):
        self.wait = [0] * NUM_REQ
        self.aged = [False] * NUM_REQ
        self.aged_since = [0] * NUM_REQ
        self.cycle = 0
        self.pointer = 0
        self.expected_ins = None

    def pick(self, present, eligible, qos):
        level = [16 if self.aged[r] else qos[r] for r in range(NUM_REQ)]
        candidates = [r for r in range(NUM_REQ) if eligible[r]]
        if not candidates:
            return None
        best = max(level[r] for r in candidates)
        top = [r for r in candidates if level[r] == best]
        if best == 16:
            earliest = min(self.aged_since[r] for r in top)
            top = [r for r in top if self.aged_since[r] == earliest]
        after = [r for r in top if r >= self.pointer]
        return min(after) if after else min(top)

    def update(self, present, grant, limits):
        # the limits are static settings, the model takes them at the end of the cycle
        for r in range(NUM_REQ):
            if not present[r] or r == grant:
                self.wait[r] = 0
            else:
                self.wait[r] = min(self.wait[r] + 1, WAIT_MAX)
            limit = limits[r % NUM_PORTS]
            aged = limit != 0 and self.wait[r] >= limit
            if aged and not self.aged[r]:
                self.aged_since[r] = self.cycle
            self.aged[r] = aged
        self.cycle += 1
        if grant is not None:
            self.pointer = grant + 1


def partial_words(mask):
    """Whether a write mask writes some but not all bytes of a 64-bit word."""
    return any(0 < (mask >> (8 * w)) & 0xFF < 0xFF for w in range(8))


def fill_bytes(mask):
    """The bytes that the fill of a write reads: those its partly written words leave."""
    need = 0
    for w in range(8):
        byte_mask = (mask >> (8 * w)) & 0xFF
        if 0 < byte_mask < 0xFF:
            need |= (0xFF & ~byte_mask) << (8 * w)
    return need


def word_mask(rng):
    """A mask whose words are mostly written whole or not at all."""
    mask = 0
    for w in range(8):
        roll = rng.random()
        byte_mask = 0xFF if roll < 0.6 else (0 if roll < 0.93 else rng.randrange(1, 0xFF))
        mask |= byte_mask << (8 * w)
    return mask


class Streams:
    """Heads of the read and write streams of every port."""

    def __init__(self, rng, chan_weights, qos_of=None, mask_of=None):
        self.rng = rng
        self.chan_weights = chan_weights
        self.qos_of = qos_of
        self.mask_of = mask_of
        self.heads = [None] * NUM_REQ
        self.ptag = [0] * NUM_PORTS

    def new_head(self, r):
        rng = self.rng
        chan = rng.choices(range(4), weights=self.chan_weights)[0]
        qos = self.qos_of(r) if self.qos_of else rng.choice([0, 0, 3, 7, 15, rng.randrange(16)])
        head = {
            "chan": chan,
            "addr": dram_addr(rng.getrandbits(18), rng.randrange(4), rng.randrange(4),
                              rng.randrange(64)),
            "mask": self.mask_of(rng) if self.mask_of else rng.getrandbits(64),
            "ptag": self.ptag[r % NUM_PORTS],
            "qos": qos,
        }
        if r < NUM_PORTS:
            self.ptag[r] = (self.ptag[r] + 1) % 64
        return head

    def refill(self, valid_rate):
        for r in range(NUM_REQ):
            if self.heads[r] is None and self.rng.random() < valid_rate:
                self.heads[r] = self.new_head(r)

    def pop(self, r):
        self.heads[r] = None


async def setup(dut):
    dut.rst_ni.value = 0
    for name in ("port_cfg_i", "rd_req_valid_i", "rd_req_i", "wr_req_valid_i", "wr_req_i",
                 "intake_block_i", "rdq_ok_i", "wrq_ok_i", "rb_line_ok_i", "rb_free_line_i",
                 "rb_quota_ok_i", "ecc_en_i", "reserve_ok_i", "reserve_line_i"):
        getattr(dut, name).value = 0
    await Timer(1, unit="ns")
    Clock(dut.clk_i, 10, unit="ns").start()
    await ClockCycles(dut.clk_i, 3)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1


def set_limits(dut, limits, quotas=None):
    word = 0
    for p in range(MAX_PORTS):
        limit = limits[p] if p < len(limits) else 0
        quota = quotas[p] if quotas else 0
        word |= ((quota << 8) | limit) << (16 * p)
    dut.port_cfg_i.value = word


async def run_arbiter(dut, rng, streams, model, cycles, limits, gates, on_grant=None,
                      other_pop=0.2, valid_rate=0.6, ecc=False, reserve_rate=0.7):
    """Drive the streams for a number of cycles and compare every output with the model.

    With ecc set, a write that writes a word in part also needs a read entry and a reserve
    line, and its grant takes the offered reserve line.
    """
    grants = [0] * NUM_REQ
    expected_fill = 0
    for cycle in range(cycles):
        await FallingEdge(dut.clk_i)
        if cycle == 0:
            set_limits(dut, limits)
        streams.refill(valid_rate)
        block, rdq_ok, wrq_ok, line_ok, quota_ok = gates(rng)
        free_line = rng.randrange(64)
        reserve_ok = ecc and rng.random() < reserve_rate
        reserve_line = rng.randrange(64)

        heads = streams.heads
        present = [heads[r] is not None and heads[r]["chan"] == CHANNEL for r in range(NUM_REQ)]
        eligible = []
        for r in range(NUM_REQ):
            if r < NUM_PORTS:
                gate = rdq_ok and line_ok and (quota_ok >> r) & 1
            else:
                needs_fill = ecc and heads[r] is not None and partial_words(heads[r]["mask"])
                gate = wrq_ok and (not needs_fill or (rdq_ok and reserve_ok))
            eligible.append(present[r] and not block and bool(gate))
        qos = [heads[r]["qos"] if heads[r] else 0 for r in range(NUM_REQ)]

        rd_valid = sum(1 << p for p in range(NUM_PORTS) if heads[p] is not None)
        wr_valid = sum(1 << p for p in range(NUM_PORTS) if heads[NUM_PORTS + p] is not None)
        rd_word = 0
        wr_word = 0
        for p in range(NUM_PORTS):
            # an idle stream still drives a random piece, which valid low must hide
            rd_head = heads[p] or streams.new_head(p)
            wr_head = heads[NUM_PORTS + p] or streams.new_head(NUM_PORTS + p)
            rd_word |= pack_rd_piece(rd_head) << (104 * p)
            wr_word |= pack_wr_piece(wr_head) << (98 * p)
        dut.rd_req_valid_i.value = rd_valid
        dut.wr_req_valid_i.value = wr_valid
        dut.rd_req_i.value = rd_word
        dut.wr_req_i.value = wr_word
        dut.intake_block_i.value = int(block)
        dut.rdq_ok_i.value = int(rdq_ok)
        dut.wrq_ok_i.value = int(wrq_ok)
        dut.rb_line_ok_i.value = int(line_ok)
        dut.rb_free_line_i.value = free_line
        dut.rb_quota_ok_i.value = quota_ok
        dut.ecc_en_i.value = int(ecc)
        dut.reserve_ok_i.value = int(reserve_ok)
        dut.reserve_line_i.value = reserve_line
        await Timer(1, unit="ns")
        assert int(dut.ins_fill_o.value) == expected_fill, f"cycle {cycle}: ins_fill_o"

        # registered grant of the last cycle
        ins_valid = int(dut.ins_valid_o.value)
        expected_ins = model.expected_ins
        assert ins_valid == int(expected_ins is not None), f"cycle {cycle}: ins_valid_o"
        if expected_ins is not None:
            ins = unpack_ins(int(dut.ins_o.value))
            for field, value in expected_ins.items():
                assert ins[field] == value, f"cycle {cycle}: ins_o.{field} {ins[field]} != {value}"
            need = fill_bytes(expected_ins["mask"]) if expected_fill else expected_ins["mask"]
            assert int(dut.ins_need_o.value) == need, f"cycle {cycle}: ins_need_o"

        # fast activate request of the read granted in the last cycle
        fast_read = expected_ins is not None and not expected_ins["is_write"]
        assert int(dut.fast_valid_o.value) == int(fast_read), f"cycle {cycle}: fast_valid_o"
        if fast_read:
            assert int(dut.fast_addr_o.value) == expected_ins["addr"], f"cycle {cycle}: fast_addr_o"

        # grant of this cycle
        grant = model.pick(present, eligible, qos)
        rd_gnt = int(dut.rd_gnt_o.value)
        wr_gnt = int(dut.wr_gnt_o.value)
        expect_rd = 1 << grant if grant is not None and grant < NUM_PORTS else 0
        expect_wr = 1 << (grant - NUM_PORTS) if grant is not None and grant >= NUM_PORTS else 0
        assert rd_gnt == expect_rd and wr_gnt == expect_wr, \
            f"cycle {cycle}: grant rd {rd_gnt:06b} wr {wr_gnt:06b}, expected stream {grant}"
        is_read = grant is not None and grant < NUM_PORTS
        assert int(dut.rb_alloc_o.value) == int(is_read), f"cycle {cycle}: rb_alloc_o"
        if is_read:
            assert int(dut.rb_alloc_port_o.value) == grant, f"cycle {cycle}: rb_alloc_port_o"
        fill = grant is not None and not is_read and ecc and partial_words(heads[grant]["mask"])
        assert int(dut.reserve_alloc_o.value) == int(fill), f"cycle {cycle}: reserve_alloc_o"
        expected_fill = int(fill)

        expected_ins = None
        if grant is not None:
            head = heads[grant]
            expected_ins = {"is_write": int(not is_read), "port": grant % NUM_PORTS,
                            "addr": head["addr"], "mask": head["mask"], "qos": head["qos"]}
            if is_read:
                expected_ins.update(ptag=head["ptag"], line=free_line)
            if fill:
                expected_ins.update(line=reserve_line)
            grants[grant] += 1
            if on_grant:
                on_grant(cycle, grant)
            streams.pop(grant)

        model.update(present, grant, limits)
        model.expected_ins = expected_ins

        # heads for other channels leave when those channels grant them
        for r in range(NUM_REQ):
            if heads[r] is not None and heads[r]["chan"] != CHANNEL and rng.random() < other_pop:
                streams.pop(r)
    return grants


def random_gates(rng):
    return (rng.random() < 0.05, rng.random() < 0.85, rng.random() < 0.85, rng.random() < 0.9,
            sum(1 << p for p in range(NUM_PORTS) if rng.random() < 0.85))


def open_gates(rng):
    return (False, True, True, True, (1 << NUM_PORTS) - 1)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def port_arb_random(dut):
    rng = random.Random(21)
    await setup(dut)
    model = ArbiterModel()
    streams = Streams(rng, chan_weights=[1, 6, 1, 1])
    grants = await run_arbiter(dut, rng, streams, model, 6000, [0, 4, 10, 0, 30, 2], random_gates)
    assert all(count > 0 for count in grants), f"a stream was never granted: {grants}"

    # gates held closed: intake block, no read room, no write room
    def blocked(rng):
        return (True, True, True, True, (1 << NUM_PORTS) - 1)

    def no_reads(rng):
        return (False, False, True, rng.random() < 0.5, (1 << NUM_PORTS) - 1)

    def no_writes(rng):
        return (False, True, False, True, rng.getrandbits(NUM_PORTS))

    def never(cycle, grant):
        raise AssertionError(f"cycle {cycle}: grant to stream {grant} while blocked")

    def writes_only(cycle, grant):
        assert grant >= NUM_PORTS, f"cycle {cycle}: read granted without room"

    def reads_only(cycle, grant):
        assert grant < NUM_PORTS, f"cycle {cycle}: write granted without room"

    await run_arbiter(dut, rng, streams, model, 300, [0] * NUM_PORTS, blocked, on_grant=never)
    await run_arbiter(dut, rng, streams, model, 600, [0] * NUM_PORTS, no_reads,
                      on_grant=writes_only)
    await run_arbiter(dut, rng, streams, model, 600, [0] * NUM_PORTS, no_writes,
                      on_grant=reads_only)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def port_arb_qos_and_aging(dut):
    rng = random.Random(22)
    await setup(dut)
    model = ArbiterModel()

    # port 0 reads at QoS 15 and the rest at QoS 2, every stream always requesting
    def qos_of(r):
        return 15 if r == 0 else 2

    streams = Streams(rng, chan_weights=[0, 1, 0, 0], qos_of=qos_of)
    last = [0] * NUM_REQ
    worst = [0] * NUM_REQ

    def track(cycle, grant):
        worst[grant] = max(worst[grant], cycle - last[grant])
        last[grant] = cycle

    # without aging the top QoS stream takes every grant
    grants = await run_arbiter(dut, rng, streams, model, 400, [0] * NUM_PORTS, open_gates,
                               on_grant=track, valid_rate=1.0)
    assert grants[0] == 400 and sum(grants) == 400, f"QoS not honoured: {grants}"

    # with aging every stream is served within the limit plus one round
    limit = 8
    last = [0] * NUM_REQ
    worst = [0] * NUM_REQ
    grants = await run_arbiter(dut, rng, streams, model, 2000, [limit] * NUM_PORTS, open_gates,
                               on_grant=track, valid_rate=1.0)
    bound = limit + NUM_REQ
    assert all(count > 0 for count in grants), f"starved stream: {grants}"
    assert max(worst) <= bound, f"wait {max(worst)} beyond the aging bound {bound}: {worst}"
    dut._log.info(f"aging: grants {grants}, worst wait {worst}")


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def port_arb_aged_order_scarce_room(dut):
    """Write room opens once in 40 cycles while reads are granted in between. A write stream
    that ages again soon after each grant must not take every opening from the others."""
    rng = random.Random(23)
    await setup(dut)
    model = ArbiterModel()
    streams = Streams(rng, chan_weights=[0, 1, 0, 0], qos_of=lambda r: 0)
    cycle = [0]

    def scarce_writes(rng):
        cycle[0] += 1
        return (False, True, cycle[0] % 40 == 0, True, (1 << NUM_PORTS) - 1)

    write_grants = []

    def track(cycle, grant):
        if grant >= NUM_PORTS:
            write_grants.append(grant)

    await run_arbiter(dut, rng, streams, model, 4000, [8] * NUM_PORTS, scarce_writes,
                      on_grant=track, valid_rate=1.0)
    # every write stream is aged and requesting at each opening, so each gets one in NUM_PORTS
    for start in range(len(write_grants) - NUM_PORTS + 1):
        window = set(write_grants[start:start + NUM_PORTS])
        assert len(window) == NUM_PORTS, \
            f"write grants {write_grants[start:start + NUM_PORTS]} skip a stream"
    dut._log.info(f"aged order: {len(write_grants)} write grants, {write_grants[:12]}")


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def port_arb_fill_reserve(dut):
    """With inline ECC on, a write that writes a word in part is granted only while a reserve
    line and a read entry are free, and takes the offered reserve line."""
    rng = random.Random(24)
    await setup(dut)
    model = ArbiterModel()
    streams = Streams(rng, chan_weights=[1, 6, 1, 1], mask_of=word_mask)
    fills = [0]
    held = [0]

    def count(cycle, grant):
        if grant >= NUM_PORTS and partial_words(streams.heads[grant]["mask"]):
            fills[0] += 1

    grants = await run_arbiter(dut, rng, streams, model, 4000, [0, 4, 10, 0, 30, 2],
                               random_gates, on_grant=count, ecc=True)
    assert all(count > 0 for count in grants), f"a stream was never granted: {grants}"
    assert fills[0] > 50, f"only {fills[0]} partial writes granted"

    # no reserve line: only writes of whole words are granted
    def whole_only(cycle, grant):
        if grant >= NUM_PORTS:
            assert not partial_words(streams.heads[grant]["mask"]), \
                f"cycle {cycle}: partial write granted without a reserve line"
            held[0] += 1

    await run_arbiter(dut, rng, streams, model, 600, [0] * NUM_PORTS, open_gates,
                      on_grant=whole_only, ecc=True, reserve_rate=0.0)
    assert held[0] > 0, "no write of whole words was granted"
