"""cocotb tests of ydm_txq: insertion table, pick windows, urgency, full queues, random traffic."""

import cocotb

from txq_env import TxqEnv
from txq_model import FULL, SCHED_CFG, make_addr, pack

LOW_HALF = (1 << 32) - 1
HIGH_HALF = FULL ^ LOW_HALF
A = make_addr(0, 0, 0)
B = make_addr(0, 0, 1)
C = make_addr(1, 1, 0)
D = make_addr(1, 0, 2)
E = make_addr(2, 1, 3)
F = make_addr(3, 0, 4)


def byte_mask(first, last):
    return ((1 << (last + 1)) - 1) ^ ((1 << first) - 1)


def pick_of(queue, addr):
    def choose(env, cands):
        for cand in cands:
            entry = env.model.rdq[cand[1]] if cand[0] == "rd" else env.model.wrq[cand[1]]
            if cand[0] == queue and entry.piece.addr == addr:
                return cand
        env.fail(f"no {queue} candidate to {addr:#x} among {cands}")
        return None
    return choose


async def put(env, piece, pick=None):
    while not env.last_ok[1 if piece.is_write else 0]:
        await env.step(pick=pick)
    await env.step(ins=piece, pick=pick)


async def idle(env, cycles, pick=None):
    for _ in range(cycles):
        await env.step(pick=pick)


async def make_env(dut, seed, **kwargs):
    env = TxqEnv(dut, seed, **kwargs)
    env.p_row = 0.1
    env.p_fwd_ready = 1.0
    env.p_fwd_service = 0.0
    await env.start()
    await idle(env, 2)
    return env


def expect(env, *bins):
    missing = [name for name in bins if env.cov[name] == 0]
    assert not missing, f"not covered: {missing}; coverage {dict(env.cov)}"


async def drain(env):
    env.p_fwd_service = 0.5
    env.p_pick = 0.7
    await env.drain()


@cocotb.test(timeout_time=2, timeout_unit="sec")
async def insertion_table(dut):
    env = await make_env(dut, 11)

    # write new, forward, held read, full writes chained behind pinned and read-matched writes
    await put(env, env.new_write(A, LOW_HALF))
    await put(env, env.new_read(A, byte_mask(0, 15)))
    await put(env, env.new_read(A, byte_mask(0, 7)))
    await put(env, env.new_read(A, FULL))
    await put(env, env.new_write(A, FULL))
    await put(env, env.new_write(A, FULL))
    await put(env, env.new_read(A, byte_mask(40, 47)))
    await idle(env, 3)
    await drain(env)

    # merge, partial chain, clean read, forward from a partial write
    await put(env, env.new_write(B, FULL))
    await idle(env, 2)
    await put(env, env.new_write(B, FULL))
    await put(env, env.new_write(B, byte_mask(0, 7)))
    await put(env, env.new_read(C, FULL))
    await put(env, env.new_read(B, byte_mask(0, 3)))
    await idle(env, 3)
    await drain(env)

    # the latest write decides even when an older one covers the read
    await put(env, env.new_write(D, LOW_HALF))
    await put(env, env.new_write(D, HIGH_HALF))
    await put(env, env.new_read(D, byte_mask(0, 15)))
    await idle(env, 3)
    await drain(env)

    expect(env, "wr_new", "wr_merge", "wr_chain", "rd_clean", "rd_forward", "rd_held",
           "chain_full_pinned", "chain_full_reads", "rd_forward_over_older_writes",
           "rd_held_over_older_writes", "forward_on_pinned", "served_forward", "served_rd")


@cocotb.test(timeout_time=2, timeout_unit="sec")
async def back_to_back(dut):
    env = await make_env(dut, 12)
    groups = [
        [env.new_write(A, FULL), env.new_write(A, FULL)],
        [env.new_write(B, byte_mask(0, 31)), env.new_read(B, byte_mask(4, 9))],
        [env.new_read(C, FULL), env.new_write(C, FULL)],
        [env.new_write(D, byte_mask(8, 15)), env.new_read(D, FULL)],
        [env.new_write(E, byte_mask(0, 3)), env.new_write(E, byte_mask(2, 9))],
        [env.new_write(F, FULL), env.new_read(F, FULL), env.new_write(F, FULL)],
        [env.new_read(A, FULL), env.new_write(A, LOW_HALF), env.new_read(A, LOW_HALF),
         env.new_write(A, FULL)],
    ]
    for group in groups:
        await idle(env, 1)
        for piece in group:
            await env.step(ins=piece, pick=None)
        await idle(env, 3)
        await drain(env)
    expect(env, "b2b_new_merge", "b2b_new_forward", "b2b_clean_new", "b2b_new_held",
           "b2b_new_chain", "b2b_forward_chain", "b2b_clean_new", "b2b_new_forward")


@cocotb.test(timeout_time=2, timeout_unit="sec")
async def dr1_window(dut):
    env = await make_env(dut, 13)

    async def ready_write(addr, mask):
        await put(env, env.new_write(addr, mask))
        await idle(env, 4)

    # covered read, its write picked while the read is in stage 1
    await ready_write(A, FULL)
    await env.step(ins=env.new_read(A, LOW_HALF), pick=pick_of("wr", A))
    await idle(env, 2)
    await drain(env)

    # covered read with the forward queue busy: stage 1 has blocked the write for the cycle
    # of stage 2 already, so the read is held and the write issues one cycle later
    await ready_write(A, FULL)
    await env.step(ins=env.new_read(A, LOW_HALF), pick=None)
    env.p_fwd_ready = 0.0
    write_a = env.model.latest_for(A)
    await env.step(pick=None)
    assert env.block_idx is not None and env.model.wrq.get(env.block_idx) is write_a, \
        "the write of a covered read is not blocked in the cycle of stage 2"
    assert env.stage2.outcome == "held", f"read {env.stage2.outcome}, expected held"
    env.p_fwd_ready = 1.0
    await env.step(pick=pick_of("wr", A))
    await idle(env, 2)
    await drain(env)

    # covered read with the forward queue busy is held
    await ready_write(A, FULL)
    env.p_fwd_ready = 0.0
    await env.step(ins=env.new_read(A, LOW_HALF), pick=None)
    await env.step(pick=None)
    env.p_fwd_ready = 1.0
    await idle(env, 2)
    await drain(env)

    # uncovered read, write picked in stage 1 and in stage 2
    for same_cycle in (False, True):
        await ready_write(B, LOW_HALF)
        if same_cycle:
            await env.step(ins=env.new_read(B, FULL), pick=None)
            await env.step(pick=pick_of("wr", B))
        else:
            await env.step(ins=env.new_read(B, FULL), pick=pick_of("wr", B))
        await idle(env, 2)
        await drain(env)

    # partial write behind a write picked in stage 1 and in stage 2
    for same_cycle in (False, True):
        await ready_write(C, LOW_HALF)
        if same_cycle:
            await env.step(ins=env.new_write(C, HIGH_HALF), pick=None)
            await env.step(pick=pick_of("wr", C))
        else:
            await env.step(ins=env.new_write(C, HIGH_HALF), pick=pick_of("wr", C))
        await idle(env, 2)
        await drain(env)

    # full write that would merge, its target picked in stage 1
    await ready_write(D, FULL)
    await env.step(ins=env.new_write(D, FULL), pick=pick_of("wr", D))
    await idle(env, 2)
    await drain(env)

    # write whose matching read is picked in stage 1 and in stage 2
    for same_cycle in (False, True):
        await put(env, env.new_read(E, FULL))
        await idle(env, 3)
        if same_cycle:
            await env.step(ins=env.new_write(E, FULL), pick=None)
            await env.step(pick=pick_of("rd", E))
        else:
            await env.step(ins=env.new_write(E, FULL), pick=pick_of("rd", E))
        await idle(env, 2)
        await drain(env)

    expect(env, "clean_latest_picked_prev_cycle", "held_latest_picked_same_cycle",
           "new_latest_picked_prev_cycle", "chain_latest_picked_same_cycle",
           "war_read_picked_same_cycle", "war_dropped_prev_cycle", "held_forward_refused")


@cocotb.test(timeout_time=2, timeout_unit="sec")
async def dr3_urgency(dut):
    env = await make_env(dut, 14, age_cap=4095)
    lag = env.wrq_depth + 2

    # read waits, partial write behind it, read held on the write
    await put(env, env.new_read(A, FULL))
    await put(env, env.new_write(A, LOW_HALF))
    await put(env, env.new_read(A, FULL))
    await idle(env, lag + 2)
    (r0,) = [i for i, r in env.model.rdq.items() if r.held_on is None]
    (w0,) = env.model.wrq
    # a held read that has not reached the age cap does not make its write urgent
    assert not (int(dut.wr_urgent_o.value) >> w0) & 1, "write urgent for a held read below the cap"
    assert not (int(dut.rd_urgent_o.value) >> r0) & 1, "read ahead of the write is urgent"
    env.p_urgent = 1.0
    await drain(env)

    # urgency passes to a write's WAW predecessor
    await put(env, env.new_write(B, LOW_HALF))
    await put(env, env.new_write(B, HIGH_HALF))
    await put(env, env.new_read(B, FULL))
    await idle(env, lag + 2)
    first = [i for i, w in env.model.wrq.items() if w.pred is None]
    assert len(first) == 1 and not (int(dut.wr_urgent_o.value) >> first[0]) & 1, \
        "WAW predecessor urgent for a held read below the cap"
    await drain(env)

    # age cap
    env.age_cap = 5
    dut.sched_cfg_i.value = pack(SCHED_CFG, age_cap=5)
    await put(env, env.new_read(C, FULL))
    await put(env, env.new_write(D, FULL))
    await idle(env, 10)
    assert int(dut.rd_urgent_o.value) and int(dut.wr_urgent_o.value), "aged entries not urgent"
    await drain(env)
    expect(env, "wr_urgent", "rd_urgent")


@cocotb.test(timeout_time=2, timeout_unit="sec")
async def review_case_1(dut):
    env = await make_env(dut, 15)
    for round_index in range(6):
        env.rng.seed(100 + round_index)
        await put(env, env.new_write(A, LOW_HALF))
        await put(env, env.new_read(A, FULL))
        await put(env, env.new_write(A, byte_mask(16, 47)))
        await idle(env, 2)
        (held,) = [r for r in env.model.rdq.values() if r.held_on is not None]
        second = [w for w in env.model.wrq.values() if w.pred is not None]
        assert len(second) == 1 and held in second[0].war, "chained write lacks the held read"
        env.p_pick = 0.3 + 0.1 * round_index
        await drain(env)
    expect(env, "war_with_held_read", "wr_chain", "rd_held")


async def hammer(env, cycles, make_piece, lag):
    """Offer a piece to one address in every cycle that has room, and check that every
    queued write issues within the age cap plus `lag` cycles of its insertion, plus two
    cycles for each entry that was queued ahead of it. The scheduler stand-in sees an
    entry ready two cycles after the pick that releases it, so a chain of dependent
    entries to one address issues at one entry every two cycles."""
    issued = 0
    worst = 0
    ahead = {}
    for _ in range(cycles):
        piece = make_piece()
        if piece is not None and not env.last_ok[1 if piece.is_write else 0]:
            if not piece.is_write:
                env.free_lines.append(piece.line)
                del env.by_line[piece.line]
            piece = None
        before = set(env.model.wrq.values())
        await env.step(ins=piece)
        issued += len(before - set(env.model.wrq.values()))
        for write in env.model.wrq.values():
            if write not in ahead:
                ahead[write] = sum(1 for entry in (*env.model.rdq.values(),
                                                   *env.model.wrq.values())
                                   if entry.born < write.born)
            wait = env.cycle - write.born
            worst = max(worst, wait - 2 * ahead[write])
            assert wait <= env.age_cap + lag + 2 * ahead[write], \
                f"cycle {env.cycle}: write {write.piece.serial} queued for {wait} cycles " \
                f"behind {ahead[write]} entries"
    return issued, worst


@cocotb.test(timeout_time=5, timeout_unit="sec")
async def review_case_13(dut):
    age_cap = 16
    lag = 12
    env = await make_env(dut, 16, age_cap=age_cap)
    env.p_fwd_service = 1.0
    env.p_pick = 1.0
    env.p_urgent = 1.0
    env.p_window = 0.0

    # poll loop of reads on a written line
    await put(env, env.new_write(A, FULL, port=0))
    issued, worst = await hammer(env, 20 * age_cap, lambda: env.new_read(A, FULL, port=1), lag)
    env.log.info(f"poll loop: {issued} writes issued, longest wait {worst} cycles "
                 "beyond two per entry ahead")
    assert issued >= 1, "the polled write did not issue"
    await drain(env)

    # full overwrites of one line from two ports on alternate cycles, and reads of it
    ports = iter(range(1 << 30))
    issued, worst = await hammer(
        env, 20 * age_cap, lambda: env.new_write(A, FULL, port=next(ports) % 2), lag)
    env.log.info(f"overwrites: {issued} writes issued, longest wait {worst} cycles "
                 "beyond two per entry ahead")
    assert issued >= 10, f"only {issued} writes issued under alternating overwrites"
    turn = iter(range(1 << 30))
    issued, worst = await hammer(
        env, 20 * age_cap, lambda: (env.new_write(A, FULL, port=0) if next(turn) % 2
                                    else env.new_read(A, FULL, port=1)), lag)
    env.log.info(f"overwrites and reads: {issued} writes issued, longest wait {worst} "
                 "cycles beyond two per entry ahead")
    assert issued >= 10, f"only {issued} writes issued under overwrites and reads"
    await drain(env)
    expect(env, "held_forward_refused", "wr_merge", "rd_forward", "wr_chain")


@cocotb.test(timeout_time=5, timeout_unit="sec")
async def full_queues(dut):
    env = await make_env(dut, 16)
    addrs = [make_addr(bank, row, col) for bank in range(4) for row in range(2)
             for col in range(8)]
    index = 0
    while env.last_ok[0]:
        await env.step(ins=env.new_read(addrs[index % len(addrs)], FULL), pick=None)
        index += 1
    while env.last_ok[1]:
        await env.step(ins=env.new_write(addrs[index % len(addrs)], FULL), pick=None)
        index += 1
    await idle(env, 4)
    assert len(env.model.rdq) == env.rdq_depth and len(env.model.wrq) == env.wrq_depth
    expect(env, "rdq_full", "wrq_full", "rdq_no_room", "wrq_no_room")

    # traffic against full queues, on the few addresses already queued
    env.p_pick = 0.3
    env.p_fwd_service = 0.5
    await random_traffic(env, 1500, addrs[:6], p_ins=0.9)
    await drain(env)


def random_generator(addrs, p_ins, p_write, p_full):
    def generate(env, rd_ok, wr_ok):
        rng = env.rng
        if rng.random() >= p_ins:
            return None
        addr = rng.choice(addrs)
        write = rng.random() < p_write
        if write and not wr_ok or not write and not rd_ok:
            return None
        mask = FULL
        if rng.random() >= p_full:
            if rng.random() < 0.5:
                first = rng.randrange(64)
                mask = byte_mask(first, rng.randrange(first, 64))
            else:
                mask = rng.randrange(1, 1 << 64)
        if write:
            return env.new_write(addr, mask)
        return env.new_read(addr, mask)
    return generate


async def random_traffic(env, cycles, addrs, p_ins=0.7, p_write=0.5, p_full=0.5):
    generate = random_generator(addrs, p_ins, p_write, p_full)
    piece = None
    for _ in range(cycles):
        piece = await env.step(ins=piece, generator=generate)
    if piece is not None:
        await env.step(ins=piece)


@cocotb.test(timeout_time=20, timeout_unit="sec")
async def random_mix(dut):
    env = TxqEnv(dut, 21, age_cap=40)
    await env.start()
    big = env.rdq_depth > 8
    cycles = 1500 if big else 2500
    for seed in range(4):
        env.rng.seed(1000 + seed)
        env.p_pick = (0.3, 0.5, 0.8, 0.6)[seed]
        env.p_window = (0.2, 0.5, 0.3, 0.6)[seed]
        env.p_fwd_ready = (0.9, 0.6, 1.0, 0.8)[seed]
        env.p_fwd_service = (0.5, 0.3, 0.8, 0.2)[seed]
        env.p_row = (0.3, 0.5, 0.2, 0.4)[seed]
        width = (3, 2, 4, 3)[seed] if not big else (5, 4, 6, 4)[seed]
        addrs = [make_addr(bank, row, col) for bank in (0, 5) for row in range(2)
                 for col in range(4)][:width if not big else 16]
        await random_traffic(env, cycles, addrs, p_ins=(0.6, 0.9, 0.5, 0.8)[seed],
                             p_write=(0.5, 0.6, 0.4, 0.5)[seed],
                             p_full=(0.5, 0.3, 0.6, 0.4)[seed])
        await env.drain()
    env.log.info("coverage %s", dict(sorted(env.cov.items())))
    expect(env, "wr_new", "wr_merge", "wr_chain", "rd_clean", "rd_forward", "rd_held",
           "b2b_new_merge", "b2b_new_forward", "b2b_new_held", "b2b_new_chain",
           "held_latest_picked_same_cycle", "clean_latest_picked_prev_cycle",
           "chain_latest_picked_same_cycle", "new_latest_picked_prev_cycle",
           "war_read_picked_same_cycle", "war_dropped_prev_cycle", "war_with_held_read",
           "held_forward_refused", "served_forward", "served_rd", "window_pick")
    # Dependencies point at older entries, which reach the age cap first, so with one age cap
    # for the whole run no entry is urgent by inheritance alone.
