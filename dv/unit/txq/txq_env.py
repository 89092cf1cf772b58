"""Cycle driver, scheduler stand-in, row model, write data stand-in and checkers for ydm_txq."""

import random
from types import SimpleNamespace
from collections import Counter, deque

from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

from txq_model import (
    CMD_ACT, CMD_PRE, CMD_PREA, CMD_RD, CMD_REFAB, CMD_WR, FULL, INS_REQ, OWNER, OWNER_W,
    PHY_CMD, PIECE_BYTES, SCHED_CFG, SEQ_W, SLOT_CMD, SLOT_W, ADDR_W, Piece, QueueModel,
    addr_bank, addr_row, initial_bytes, merge_bytes, pack, seq_of, unpack,
)

RB_LINES = 64
FWD_FIFO_DEPTH = 2


class TxqError(AssertionError):
    pass


class Signals:
    """Cached simulator handles, read as integers (X or Z fails the conversion)."""

    def __init__(self, scope):
        self._scope = scope
        self._raw = {}

    def __getattr__(self, name):
        raw = self._raw.get(name)
        if raw is None:
            raw = getattr(self._scope, name)._handle
            self._raw[name] = raw
        return int(raw.get_signal_val_binstr(), 2)


def field_of(word, index, width):
    return (word >> (index * width)) & ((1 << width) - 1)


class TxqEnv:
    def __init__(self, dut, seed, age_cap=64, max_cycles=200_000):
        self.dut = dut
        self.core = dut.u_dut
        self.out = Signals(dut)
        self.pins = SimpleNamespace(**{name: getattr(dut, name) for name in (
            "rst_ni", "sched_cfg_i", "ins_valid_i", "ins_i", "bank_open_i", "bank_row_i",
            "slot_i", "rd_pick_valid_i", "rd_pick_idx_i", "wr_pick_valid_i", "wr_pick_idx_i",
            "fwd_req_ready_i", "fwd_done_i", "fwd_done_slot_i")})
        self.hier = Signals(dut.u_dut.u_wr)
        self.rng = random.Random(seed)
        self.rdq_depth = len(dut.rd_valid_o)
        self.wrq_depth = len(dut.wr_valid_o)
        self.model = QueueModel(self.rdq_depth, self.wrq_depth)
        self.age_cap = age_cap
        self.max_cycles = max_cycles
        self.cycle = 0
        self.last_progress = 0
        self.cov = Counter()
        self.log = dut._log
        self.debug = False

        # pipeline bookkeeping
        self.stage1 = None
        self.stage2 = None
        self.prev_stage2 = None
        self.prev_kind = None
        self.last_ok = (True, True)
        self.pending_read = None
        self.pinned_prev = None
        self.block_idx = None
        self.block_idx_next = None

        # scheduler stand-in
        self.stale_rd_ready = 0
        self.stale_wr_ready = 0
        self.stale_rd_urgent = 0
        self.stale_wr_urgent = 0
        self.last_rd_pick = None
        self.last_wr_pick = None
        self.last_wr_pick_addr = None
        self.last_rd_pick_addr = None
        self.cas_slot = None
        self.p_pick = 0.5
        self.p_window = 0.3
        self.p_urgent = 0.5
        self.p_row = 0.3

        # rows, seen by every entry after the commands of the previous cycle
        self.banks_used = list(range(16))
        self.rows_used = [0, 1]
        self.open_row = {}

        # write data stand-in
        self.port_line = {}
        self.capture = None
        self.buffer = {}
        self.fwd_fifo = deque()
        self.p_fwd_ready = 0.8
        self.p_fwd_service = 0.4

        # memories
        self.spec = {}
        self.device = {}
        self.free_lines = list(range(RB_LINES))
        self.by_line = {}
        self.reads_open = 0

    # memory helpers
    def spec_bytes(self, addr):
        return self.spec.get(addr) or initial_bytes(addr)

    def device_bytes(self, addr):
        return self.device.get(addr) or initial_bytes(addr)

    def fail(self, message):
        raise TxqError(f"cycle {self.cycle}: {message}")

    def check(self, condition, message):
        if not condition:
            self.fail(message)

    # piece factories
    def new_write(self, addr, mask=FULL, port=None, data=None):
        if port is None:
            port = self.rng.randrange(6)
        if data is None:
            data = bytes(self.rng.randrange(256) for _ in range(PIECE_BYTES))
        return Piece(is_write=True, addr=addr, mask=mask, port=port, data=data)

    def new_read(self, addr, need=FULL, port=None):
        if not self.free_lines:
            return None
        if port is None:
            port = self.rng.randrange(6)
        line = self.free_lines.pop(self.rng.randrange(len(self.free_lines)))
        piece = Piece(is_write=False, addr=addr, mask=need, port=port,
                      ptag=self.rng.randrange(64), line=line)
        self.by_line[line] = piece
        return piece

    # reset
    async def start(self):
        dut = self.dut
        self.pins.rst_ni.value = 0
        self.pins.sched_cfg_i.value = pack(SCHED_CFG, age_cap=self.age_cap)
        dut.ecc_en_i.value = 0
        dut.ecc_wr_ready_i.value = 1
        self.pins.ins_valid_i.value = 0
        self.pins.ins_i.value = 0
        self.pins.bank_open_i.value = 0
        self.pins.bank_row_i.value = 0
        self.pins.slot_i.value = 0
        self.pins.rd_pick_valid_i.value = 0
        self.pins.rd_pick_idx_i.value = 0
        self.pins.wr_pick_valid_i.value = 0
        self.pins.wr_pick_idx_i.value = 0
        self.pins.fwd_req_ready_i.value = 0
        self.pins.fwd_done_i.value = 0
        self.pins.fwd_done_slot_i.value = 0
        await Timer(1, "ns")
        Clock(dut.clk_i, 10, unit="ns").start(start_high=False)
        for _ in range(3):
            await FallingEdge(dut.clk_i)
        self.pins.rst_ni.value = 1

    # one clock cycle
    async def step(self, ins=None, pick="auto", generator=None):
        """Drive one cycle. `ins` is on ins_i in this cycle (the grant was last cycle).

        `pick` is "auto" (random stand-in), None (no CAS), or a function of the candidate
        list returning one candidate. `generator(env, rd_ok, wr_ok)` returns the piece
        granted in this cycle, which this method returns for the next step.
        """
        dut = self.dut
        await FallingEdge(dut.clk_i)
        if self.cycle >= self.max_cycles:
            self.fail("watchdog: cycle limit reached")
        if self.cycle - self.last_progress > 3000 and (self.model.rdq or self.model.wrq):
            self.fail("watchdog: no command issued for 3000 cycles")

        # registered state of this cycle
        self.learn_new_read()
        state = self.read_state()
        self.apply_issued_write(state)
        self.model.refused = self.model.refused_next
        self.model.blocked = self.model.blocked_next
        self.block_idx = self.block_idx_next
        self.check_state(state)
        self.model.clear_stale()
        if self.cycle % 7 == 0:
            self.consistency_check()

        # inputs of this cycle
        self.prev_stage2 = self.stage2
        self.stage2 = self.stage1
        self.stage1 = ins
        if ins is not None:
            ok_rd, ok_wr = self.last_ok
            self.check(ok_wr if ins.is_write else ok_rd,
                       "piece driven although the queue reported no room in the grant cycle")
            self.pins.ins_valid_i.value = 1
            self.pins.ins_i.value = pack(INS_REQ, is_write=int(ins.is_write), port=ins.port,
                                   addr=ins.addr, mask=ins.mask, ptag=ins.ptag,
                                   line=ins.line, qos=self.rng.randrange(16))
            if ins.is_write:
                self.port_line[ins.port] = (ins.data, ins.mask)
            else:
                self.reads_open += 1
        else:
            self.pins.ins_valid_i.value = 0
            self.pins.ins_i.value = pack(INS_REQ, addr=self.rng.randrange(1 << ADDR_W),
                                   mask=self.rng.randrange(1 << 64))
        self.drive_slots(state)
        fwd_ready = self.drive_forward()

        await Timer(1, "ns")

        # stage 1 outputs, room and block
        rd_ok = bool(self.out.rdq_ok_o)
        wr_ok = bool(self.out.wrq_ok_o)
        n_rd = len(self.model.rdq) + (self.pending_read is not None)
        in_rd = sum(1 for p in (self.stage1, self.stage2) if p is not None and not p.is_write)
        in_wr = sum(1 for p in (self.stage1, self.stage2) if p is not None and p.is_write)
        self.check(rd_ok == (n_rd + in_rd < self.rdq_depth), f"rdq_ok_o {rd_ok}")
        self.check(wr_ok == (len(self.model.wrq) + in_wr < self.wrq_depth), f"wrq_ok_o {wr_ok}")
        self.last_ok = (rd_ok, wr_ok)
        if not rd_ok:
            self.cov["rdq_no_room"] += 1
        if not wr_ok:
            self.cov["wrq_no_room"] += 1

        s1_valid = self.out.ins_s1_valid_o
        self.check(s1_valid == int(ins is not None and ins.is_write), "ins_s1_valid_o")
        if s1_valid:
            port = self.out.ins_s1_port_o
            self.check(port == ins.port, f"ins_s1_port_o {port} for port {ins.port}")
            captured = self.port_line[port]
        else:
            captured = None

        block = self.out.wr_cas_block_o
        expected_block = 0
        if self.block_idx is not None:
            expected_block |= 1 << self.block_idx
        if self.pinned_prev is not None and self.pinned_prev in self.model.wrq.values():
            expected_block |= 1 << self.index_of_write(self.pinned_prev)
        self.check(block == expected_block,
                   f"wr_cas_block_o {block:#x}, expected {expected_block:#x}")

        # scheduler stand-in
        rd_pick, wr_pick = self.choose_pick(pick, block)
        self.pins.rd_pick_valid_i.value = int(rd_pick is not None)
        self.pins.rd_pick_idx_i.value = rd_pick if rd_pick is not None else 0
        self.pins.wr_pick_valid_i.value = int(wr_pick is not None)
        self.pins.wr_pick_idx_i.value = wr_pick if wr_pick is not None else 0

        next_piece = generator(self, rd_ok, wr_ok) if generator is not None else None

        await Timer(1, "ns")

        # stage 2 decision
        self.stage2_check(rd_pick, wr_pick, fwd_ready, state)
        self.capture = captured

        # block of the next cycle
        blocked = self.model.block_ahead(self.stage1)
        self.model.blocked_next = blocked
        self.block_idx_next = self.index_of_write(blocked) if blocked is not None else None
        if blocked is not None and wr_pick is not None and self.model.wrq.get(wr_pick) is blocked:
            self.cov["block_ahead_picked"] += 1

        # picks take effect at the edge
        self.cas_slot = None
        if rd_pick is not None:
            entry = self.model.pick_read(rd_pick)
            self.serve_read(entry.piece, self.device_bytes(entry.piece.addr), "rd")
            self.cas_slot = pack(SLOT_CMD, cmd=self.cas_cmd(CMD_RD, state["rd_addr"][rd_pick]),
                                 owner=state["rd_owner"][rd_pick], slot=0)
            self.last_progress = self.cycle
        if wr_pick is not None:
            entry = self.model.pick_write(wr_pick)
            self.cas_slot = pack(SLOT_CMD, cmd=self.cas_cmd(CMD_WR, state["wr_addr"][wr_pick]),
                                 owner=0, slot=wr_pick)
            self.issued_write = (wr_pick, state["wr_addr"][wr_pick])
            self.last_progress = self.cycle
        else:
            self.issued_write = None
        self.last_rd_pick = rd_pick
        self.last_wr_pick = wr_pick
        self.last_rd_pick_addr = state["rd_addr"][rd_pick] if rd_pick is not None else None
        self.last_wr_pick_addr = state["wr_addr"][wr_pick] if wr_pick is not None else None
        self.stale_rd_ready = state["rd_ready"]
        self.stale_wr_ready = state["wr_ready"]
        self.stale_rd_urgent = state["rd_urgent"]
        self.stale_wr_urgent = state["wr_urgent"]
        if self.fwd_done_idx is not None:
            entry = self.model.wrq.get(self.fwd_done_idx)
            self.check(entry is not None and entry.pins > 0, "forward done on an unpinned write")
            entry.pins -= 1
        self.cycle += 1
        return next_piece

    # state of the outputs after the last edge
    def read_state(self):
        dut = self.dut
        rdq, wrq = self.rdq_depth, self.wrq_depth
        raw = {name: getattr(self.out, name) for name in (
            "rd_valid_o", "rd_ready_o", "rd_hit_o", "rd_urgent_o", "rd_addr_o", "rd_owner_o",
            "rd_seq_o", "rd_older_o", "wr_valid_o", "wr_ready_o", "wr_hit_o", "wr_urgent_o",
            "wr_addr_o", "wr_seq_o", "wr_older_o", "rd_count_o", "wr_count_o")}
        state = {
            "rd_valid": raw["rd_valid_o"], "rd_ready": raw["rd_ready_o"],
            "rd_hit": raw["rd_hit_o"], "rd_urgent": raw["rd_urgent_o"],
            "wr_valid": raw["wr_valid_o"], "wr_ready": raw["wr_ready_o"],
            "wr_hit": raw["wr_hit_o"], "wr_urgent": raw["wr_urgent_o"],
            "rd_count": raw["rd_count_o"], "wr_count": raw["wr_count_o"],
            "rd_addr": [field_of(raw["rd_addr_o"], i, ADDR_W) for i in range(rdq)],
            "rd_owner": [field_of(raw["rd_owner_o"], i, OWNER_W) for i in range(rdq)],
            "rd_seq": [field_of(raw["rd_seq_o"], i, SEQ_W) for i in range(rdq)],
            "rd_older": [field_of(raw["rd_older_o"], i, rdq) for i in range(rdq)],
            "wr_addr": [field_of(raw["wr_addr_o"], i, ADDR_W) for i in range(wrq)],
            "wr_seq": [field_of(raw["wr_seq_o"], i, SEQ_W) for i in range(wrq)],
            "wr_older": [field_of(raw["wr_older_o"], i, wrq) for i in range(wrq)],
        }
        wr = self.core.u_wr
        state["h_valid"] = self.hier.wr_valid_q
        h_addr = self.hier.wr_addr_q
        h_mask = self.hier.wr_mask_q
        h_seq = self.hier.wr_seq_q
        h_war = self.hier.wr_war_q
        h_waw = self.hier.wr_waw_q
        state["h_addr"] = [field_of(h_addr, i, ADDR_W) for i in range(wrq)]
        state["h_mask"] = [field_of(h_mask, i, PIECE_BYTES) for i in range(wrq)]
        state["h_seq"] = [field_of(h_seq, i, SEQ_W) for i in range(wrq)]
        state["h_war"] = [field_of(h_war, i, rdq) for i in range(wrq)]
        state["h_waw"] = [field_of(h_waw, i, wrq) for i in range(wrq)]
        return state

    def learn_new_read(self):
        if self.pending_read is None:
            return
        entry = self.pending_read
        self.pending_read = None
        valid = self.out.rd_valid_o
        seqs = self.out.rd_seq_o
        new = [i for i in range(self.rdq_depth)
               if (valid >> i) & 1 and i not in self.model.rdq]
        self.check(len(new) == 1, f"expected one new read entry, found {new}")
        idx = new[0]
        self.check(field_of(seqs, idx, SEQ_W) == seq_of(entry.piece.serial),
                   "new read entry has the wrong sequence number")
        self.model.rdq[idx] = entry

    def index_of_write(self, entry, gone=False):
        for idx, write in self.model.wrq.items():
            if write is entry:
                return idx
        if gone and entry in self.model.gone_wr:
            return self.model.gone_wr[entry]
        self.fail("write entry not in the model")
        return None

    def index_of_read(self, entry, gone=False):
        for idx, read in self.model.rdq.items():
            if read is entry:
                return idx
        if gone:
            return self.model.gone_rd.get(entry)
        return None

    def expected_hit(self, addr):
        return self.open_row.get(addr_bank(addr)) == addr_row(addr)

    # registered outputs against the model
    def check_state(self, state):
        model = self.model
        rd_valid = sum(1 << i for i in model.rdq)
        wr_valid = sum(1 << i for i in model.wrq)
        self.check(state["rd_valid"] == rd_valid,
                   f"rd_valid_o {state['rd_valid']:#x}, expected {rd_valid:#x}")
        self.check(state["wr_valid"] == wr_valid,
                   f"wr_valid_o {state['wr_valid']:#x}, expected {wr_valid:#x}")
        self.check(state["h_valid"] == wr_valid, "wr_valid_q differs from wr_valid_o")
        self.check(state["rd_count"] == len(model.rdq), "rd_count_o")
        self.check(state["wr_count"] == len(model.wrq), "wr_count_o")
        if len(model.rdq) == self.rdq_depth:
            self.cov["rdq_full"] += 1
        if len(model.wrq) == self.wrq_depth:
            self.cov["wrq_full"] += 1

        rd_ready = 0
        for idx, entry in model.rdq.items():
            piece = entry.piece
            self.check(state["rd_addr"][idx] == piece.addr, f"rd_addr_o[{idx}]")
            self.check(state["rd_owner"][idx] == piece.owner(), f"rd_owner_o[{idx}]")
            self.check(state["rd_seq"][idx] == seq_of(piece.serial), f"rd_seq_o[{idx}]")
            self.check(((state["rd_hit"] >> idx) & 1) == self.expected_hit(piece.addr),
                       f"rd_hit_o[{idx}] for {piece.addr:#x}, open rows {self.open_row}")
            if model.read_ready(entry):
                rd_ready |= 1 << idx
            for other, other_entry in (model.rdq.items() if self.cycle % 8 == 0 else ()):
                if other != idx:
                    older = other_entry.piece.serial < piece.serial
                    self.check(((state["rd_older"][idx] >> other) & 1) == older,
                               f"rd_older_o[{idx}][{other}]")
        self.check(state["rd_ready"] == rd_ready,
                   f"rd_ready_o {state['rd_ready']:#x}, expected {rd_ready:#x}")

        wr_ready = 0
        for idx, entry in model.wrq.items():
            piece = entry.piece
            self.check(state["wr_addr"][idx] == piece.addr, f"wr_addr_o[{idx}]")
            self.check(state["h_addr"][idx] == piece.addr, f"wr_addr_q[{idx}]")
            self.check(state["wr_seq"][idx] == seq_of(piece.serial), f"wr_seq_o[{idx}]")
            self.check(state["h_seq"][idx] == seq_of(piece.serial), f"wr_seq_q[{idx}]")
            self.check(state["h_mask"][idx] == entry.mask, f"wr_mask_q[{idx}]")
            self.check(((state["wr_hit"] >> idx) & 1) == self.expected_hit(piece.addr),
                       f"wr_hit_o[{idx}] for {piece.addr:#x}, open rows {self.open_row}")
            war = 0
            for read in entry.war:
                ridx = self.index_of_read(read, gone=entry is self.model.fresh)
                self.check(ridx is not None, "WAR read is not queued in the model")
                war |= 1 << ridx
            self.check(state["h_war"][idx] == war,
                       f"WAR vector of write {idx} {state['h_war'][idx]:#x}, expected {war:#x}")
            waw = 0 if entry.pred is None else 1 << self.index_of_write(
                entry.pred, gone=entry is self.model.fresh)
            self.check(state["h_waw"][idx] == waw, f"WAW predecessor of write {idx}")
            if model.write_ready(entry):
                wr_ready |= 1 << idx
            for other, other_entry in (model.wrq.items() if self.cycle % 8 == 0 else ()):
                if other != idx:
                    older = other_entry.piece.serial < piece.serial
                    self.check(((state["wr_older"][idx] >> other) & 1) == older,
                               f"wr_older_o[{idx}][{other}]")
        self.check(state["wr_ready"] == wr_ready,
                   f"wr_ready_o {state['wr_ready']:#x}, expected {wr_ready:#x}")
        self.check_urgency(state)

    def check_urgency(self, state):
        lag = self.wrq_depth + 2
        direct_r, urgent_r, direct_w, urgent_w = self.model.ideal_urgency(self.cycle, self.age_cap)
        self.model.refused_next = self.model.refusal
        for queue, direct, urgent, bits, name in (
                (self.model.rdq, direct_r, urgent_r, state["rd_urgent"], "rd_urgent_o"),
                (self.model.wrq, direct_w, urgent_w, state["wr_urgent"], "wr_urgent_o")):
            for idx, entry in queue.items():
                ideal = entry in urgent
                entry.history.append(ideal)
                seen = (bits >> idx) & 1
                if entry in direct:
                    self.check(seen, f"{name}[{idx}] low for an aged or held-on entry")
                if seen:
                    self.check(any(entry.history[-lag:]), f"{name}[{idx}] high without cause")
                    self.cov[name.replace("_o", "")] += 1
                    if entry not in direct:
                        self.cov[name.replace("_o", "_inherited")] += 1
                elif len(entry.history) >= lag and all(entry.history[-lag:]):
                    self.fail(f"{name}[{idx}] low although urgency was due for {lag} cycles")

    # write data path stand-in
    def apply_issued_write(self, state):
        issued = getattr(self, "issued_write", None)
        self.reading_slot = None
        if issued is None:
            return
        idx, addr = issued
        self.reading_slot = idx
        data, mask = self.buffer[idx]
        self.device[addr] = merge_bytes(self.device_bytes(addr), data, mask)
        self.issued_write = None

    def consistency_check(self):
        """Queued writes applied in arrival order to the device memory give the spec memory."""
        dut = self.dut
        wr = self.core.u_wr
        valid = self.hier.wr_valid_q
        h_addr = self.hier.wr_addr_q
        h_mask = self.hier.wr_mask_q
        h_seq = self.hier.wr_seq_q
        youngest = seq_of(self.model.serial)
        if self.model.wrq:
            span = self.model.serial - min(w.piece.serial for w in self.model.wrq.values())
            self.check(span < (1 << SEQ_W), "queued writes span more than the sequence range")
        queued = []
        for idx in range(self.wrq_depth):
            if (valid >> idx) & 1:
                seq = field_of(h_seq, idx, SEQ_W)
                age = (youngest - seq) % (1 << SEQ_W)
                queued.append((-age, idx))
        memory = dict(self.device)
        for _, idx in sorted(queued):
            addr = field_of(h_addr, idx, ADDR_W)
            mask = field_of(h_mask, idx, PIECE_BYTES)
            data, buffer_mask = self.buffer[idx]
            self.check(buffer_mask == mask, f"buffer mask of slot {idx} differs from wr_mask_q")
            memory[addr] = merge_bytes(memory.get(addr) or initial_bytes(addr), data, mask)
        for addr in set(memory) | set(self.spec):
            got = memory.get(addr) or initial_bytes(addr)
            self.check(got == self.spec_bytes(addr),
                       f"consistency check: queued writes and memory differ at {addr:#x}")

    def drive_forward(self):
        dut = self.dut
        self.fwd_done_idx = None
        if self.fwd_fifo and self.rng.random() < self.p_fwd_service:
            slot, line = self.fwd_fifo.popleft()
            data, _ = self.buffer[slot]
            piece = self.by_line[line]
            self.serve_read(piece, data, "forward")
            self.fwd_done_idx = slot
        self.pins.fwd_done_i.value = int(self.fwd_done_idx is not None)
        self.pins.fwd_done_slot_i.value = self.fwd_done_idx if self.fwd_done_idx is not None else 0
        ready = len(self.fwd_fifo) < FWD_FIFO_DEPTH and self.rng.random() < self.p_fwd_ready
        self.pins.fwd_req_ready_i.value = int(ready)
        return ready

    def serve_read(self, piece, data, path):
        self.check(not piece.done, f"read of line {piece.line} served twice")
        for k in range(PIECE_BYTES):
            if (piece.mask >> k) & 1 and data[k] != piece.expected[k]:
                self.fail(f"read {piece.serial} to {piece.addr:#x} by {path}: byte {k} is "
                          f"{data[k]:#04x}, expected {piece.expected[k]:#04x}")
        piece.done = True
        self.reads_open -= 1
        del self.by_line[piece.line]
        self.free_lines.append(piece.line)
        self.cov[f"served_{path}"] += 1

    # insertion stage 2
    def stage2_check(self, rd_pick, wr_pick, fwd_ready, state):
        dut = self.dut
        wb_we = self.out.wb_we_o
        wb_slot = self.out.wb_slot_o
        fwd_valid = self.out.fwd_req_valid_o
        piece = self.stage2
        self.pinned_prev = None
        if piece is None:
            self.check(not wb_we and not fwd_valid, "stage 2 output without a piece")
            self.prev_kind = None
            return
        model = self.model
        rd_entry = model.rdq.get(rd_pick) if rd_pick is not None else None
        wr_entry = model.wrq.get(wr_pick) if wr_pick is not None else None
        decision = model.decide(piece, wr_entry, fwd_ready)
        kind = decision["kind"]
        piece.serial = model.serial
        model.serial += 1
        self.classify(piece, decision, rd_entry)

        if piece.is_write:
            self.spec[piece.addr] = merge_bytes(self.spec_bytes(piece.addr), piece.data, piece.mask)
            self.check(wb_we, "wb_we_o low for a write in stage 2")
            self.check(not fwd_valid, "forward request for a write")
            self.check(self.capture is not None, "write data was not captured in stage 1")
            self.check(wb_slot != self.reading_slot,
                       "new write data lands in the slot read out for a WR in this cycle")
            if kind == "merge":
                self.check(wb_slot == self.index_of_write(decision["latest"]),
                           f"merge into slot {wb_slot}")
            else:
                self.check(wb_slot < self.wrq_depth and wb_slot not in model.wrq,
                           f"new write entry in busy slot {wb_slot}")
                self.check(wb_slot != self.last_wr_pick,
                           "new write entry in the slot picked last cycle")
            for slot, _ in self.fwd_fifo:
                self.check(slot != wb_slot, "write data lands in a slot with a pending forward")
            self.buffer[wb_slot] = self.capture
            model.insert(piece, decision, self.cycle, wb_slot)
        else:
            piece.expected = self.spec_bytes(piece.addr)
            self.check(not wb_we, "wb_we_o for a read")
            if kind == "forward":
                target = self.index_of_write(decision["latest"])
                self.check(fwd_valid, "no forward request for a covered read")
                self.check(self.out.fwd_req_slot_o == target, "fwd_req_slot_o")
                self.check(self.out.fwd_req_owner_o == piece.owner(), "fwd_req_owner_o")
                self.fwd_fifo.append((target, piece.line))
                self.pinned_prev = decision["latest"]
                model.insert(piece, decision, self.cycle)
            else:
                self.check(not fwd_valid, f"forward request for a {kind} read")
                self.pending_read = model.insert(piece, decision, self.cycle)
        piece.outcome = kind
        self.prev_kind = kind

    def classify(self, piece, decision, rd_entry):
        kind = decision["kind"]
        cov = self.cov
        cov[f"{'wr' if piece.is_write else 'rd'}_{kind}"] += 1
        ahead = self.prev_stage2
        if ahead is not None and ahead.addr == piece.addr and self.prev_kind is not None:
            cov[f"b2b_{self.prev_kind}_{kind}"] += 1
        if decision["picked"]:
            cov[f"{kind}_latest_picked_same_cycle"] += 1
        if (decision["latest"] is None and self.last_wr_pick_addr == piece.addr):
            cov[f"{kind}_latest_picked_prev_cycle"] += 1
        reads = self.model.reads_to(piece.addr)
        if piece.is_write:
            if rd_entry is not None and rd_entry in reads and kind != "merge":
                cov["war_read_picked_same_cycle"] += 1
            if self.last_rd_pick_addr == piece.addr:
                cov["war_dropped_prev_cycle"] += 1
            if kind == "chain" and piece.mask == FULL:
                if decision["latest"].pins:
                    cov["chain_full_pinned"] += 1
                if reads:
                    cov["chain_full_reads"] += 1
            if any(r.held_on is not None for r in reads) and kind in ("new", "chain"):
                cov["war_with_held_read"] += 1
        else:
            latest = decision["latest"]
            if latest is not None and (piece.mask & ~latest.mask) == 0 and kind == "held":
                cov["held_forward_refused"] += 1
            if len(self.model.writes_to(piece.addr)) > 1:
                cov[f"rd_{kind}_over_older_writes"] += 1
            if latest is not None and latest.pins and kind == "forward":
                cov["forward_on_pinned"] += 1

    # command slots and rows
    def cas_cmd(self, cmd, addr):
        fields = unpack([("row", 18), ("bg", 2), ("ba", 2), ("col", 6)], addr)
        return pack(PHY_CMD, valid=1, cmd=cmd, **fields)

    def row_cmd(self):
        rng = self.rng
        if rng.random() < 0.04:
            self.open_row.clear()
            return pack(PHY_CMD, valid=1, cmd=rng.choice((CMD_PREA, CMD_REFAB)))
        bank = rng.choice(self.banks_used)
        if bank in self.open_row:
            del self.open_row[bank]
            return pack(PHY_CMD, valid=1, cmd=CMD_PRE, bg=bank >> 2, ba=bank & 3)
        row = rng.choice(self.rows_used)
        self.open_row[bank] = row
        return pack(PHY_CMD, valid=1, cmd=CMD_ACT, bg=bank >> 2, ba=bank & 3, row=row)

    def drive_slots(self, state):
        slots = [0, 0]
        rows = []
        if self.rng.random() < self.p_row:
            rows.append(pack(SLOT_CMD, cmd=self.row_cmd()))
            if self.cas_slot is None and self.rng.random() < 0.3:
                rows.append(pack(SLOT_CMD, cmd=self.row_cmd()))
        if self.cas_slot is not None:
            if rows and self.rng.random() < 0.5:
                slots = [rows[0], self.cas_slot]
            else:
                slots = [self.cas_slot] + (rows[:1] or [0])
        else:
            slots = (rows + [0, 0])[:2]
        self.cas_slot = None
        if self.debug:
            self.log.info("cycle %d slots %s %s open %s", self.cycle,
                          unpack(PHY_CMD, slots[0] >> (SLOT_W - 49)),
                          unpack(PHY_CMD, slots[1] >> (SLOT_W - 49)), self.open_row)
        self.pins.slot_i.value = (slots[1] << SLOT_W) | slots[0]
        opened = 0
        rows_word = 0
        for bank, row in self.open_row.items():
            opened |= 1 << bank
            rows_word |= row << (18 * bank)
        self.pins.bank_open_i.value = opened
        self.pins.bank_row_i.value = rows_word

    # scheduler stand-in
    def candidates(self, block):
        cands = []
        for idx in self.model.rdq:
            if (self.stale_rd_ready >> idx) & 1 and idx != self.last_rd_pick:
                cands.append(("rd", idx))
        for idx in self.model.wrq:
            if ((self.stale_wr_ready >> idx) & 1 and idx != self.last_wr_pick
                    and not (block >> idx) & 1):
                cands.append(("wr", idx))
        return cands

    def choose_pick(self, pick, block):
        if pick is None:
            return None, None
        cands = self.candidates(block)
        if not cands:
            if callable(pick):
                self.fail("directed pick has no candidate")
            return None, None
        if callable(pick):
            chosen = pick(self, cands)
            if chosen is None:
                return None, None
            self.check(chosen in cands, f"directed pick {chosen} is not a legal candidate")
        else:
            if self.rng.random() >= self.p_pick:
                return None, None
            chosen = None
            if self.rng.random() < self.p_window:
                window = self.window_candidates(cands)
                if window:
                    chosen = self.rng.choice(window)
                    self.cov["window_pick"] += 1
            if chosen is None and self.rng.random() < self.p_urgent:
                urgent = [c for c in cands if ((self.stale_rd_urgent if c[0] == "rd"
                                                else self.stale_wr_urgent) >> c[1]) & 1]
                if urgent:
                    chosen = min(urgent, key=self.candidate_serial)
            if chosen is None:
                chosen = self.rng.choice(cands)
        if chosen[0] == "rd":
            return chosen[1], None
        return None, chosen[1]

    def candidate_serial(self, cand):
        queue, idx = cand
        entry = self.model.rdq[idx] if queue == "rd" else self.model.wrq[idx]
        return entry.piece.serial

    def window_candidates(self, cands):
        pieces = [p for p in (self.stage1, self.stage2) if p is not None]
        out = []
        for queue, idx in cands:
            entry = self.model.rdq[idx] if queue == "rd" else self.model.wrq[idx]
            for piece in pieces:
                if entry.piece.addr == piece.addr and (queue == "wr" or piece.is_write):
                    out.append((queue, idx))
                    break
        return out

    # end of test
    async def drain(self, limit=20_000):
        start = self.cycle
        while (self.model.rdq or self.model.wrq or self.fwd_fifo or self.stage1 or self.stage2
               or self.pending_read or self.reads_open):
            await self.step()
            if self.cycle - start > limit:
                self.fail("queues did not drain")
        for _ in range(3):
            await self.step()
        self.consistency_check()
        for addr in set(self.spec) | set(self.device):
            self.check(self.device_bytes(addr) == self.spec_bytes(addr),
                       f"device memory differs from the spec at {addr:#x} after the drain")
        self.check(self.reads_open == 0, "reads left unanswered")
