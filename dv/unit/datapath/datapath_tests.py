"""Phy interface, write data path and return buffer against a cycle model.

The test plays the scheduler, the transaction queues, the ports and the PHY.
Every cycle it drives the inputs at the falling edge, lets them settle and
compares the outputs with the model below.
"""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, Timer

NUM_PORTS = 3
WRQ_DEPTH = 24
RB_DEPTH = 64
PIECE_BITS = 512
PIECE_BYTES = 64
PHY_BITS = 256
MASK_BITS = 32

CMD_NOP, CMD_ACT, CMD_RD, CMD_WR, CMD_PRE = 0, 1, 2, 3, 4
CMD_MRW, CMD_MRR, CMD_MPC = 8, 9, 10
ROW_CMDS = [CMD_ACT, CMD_PRE, 5, 6, 7, CMD_MRW, CMD_MPC]

PWR_ACTIVE, PWR_PD, PWR_SR = 0, 1, 2

# ratio enum value, beats per cycle, cycles per piece
RATIOS = {16: (0, 2), 8: (1, 4), 4: (2, 8)}

FWD_BOUND = 40
UPD_IDLE, UPD_HOLD, UPD_ACK = range(3)


def owner_word(port, ptag, line):
    return (port << 12) | (ptag << 6) | line


def pack(values, width):
    word = 0
    for index, value in enumerate(values):
        word |= value << (index * width)
    return word


def bits_of(value, low, width):
    return (value >> low) & ((1 << width) - 1)


def write_beats(data, strb, cycles):
    """Expected (data, mask) on the phy for each cycle of one write piece."""
    lane_bits = PIECE_BITS // cycles
    lane_bytes = PIECE_BYTES // cycles
    beats = []
    for index in range(cycles):
        beat_data = bits_of(data, index * lane_bits, lane_bits)
        beat_strb = bits_of(strb, index * lane_bytes, lane_bytes)
        unused = ((1 << MASK_BITS) - 1) ^ ((1 << lane_bytes) - 1)
        beat_mask = unused | (~beat_strb & ((1 << lane_bytes) - 1))
        beats.append((beat_data, beat_mask))
    return beats


def read_groups(piece, cycles):
    """Phy read data groups of one piece, lanes above the group width random."""
    lane_bits = PIECE_BITS // cycles
    return [bits_of(piece, index * lane_bits, lane_bits) for index in range(cycles)]


class UpdateModel:
    """Update and retraining arbiter, one step per cycle."""

    def __init__(self):
        self.state = UPD_IDLE
        self.retrain = False

    def outputs(self, upd, retrain):
        hold = self.state != UPD_IDLE
        upd_ack = self.state == UPD_ACK and not self.retrain and upd
        retrain_ack = self.state == UPD_ACK and self.retrain and retrain
        pending = (upd and not upd_ack) or (retrain and not retrain_ack)
        return hold, upd_ack, retrain_ack, pending

    def step(self, upd, retrain, seq_busy, power, quiet_base, banks_closed, at_limit):
        kind_req = retrain if self.retrain else upd
        other_req = upd if self.retrain else retrain
        quiet = quiet_base and (banks_closed or not self.retrain)
        # no hold begins while the refresh debt is at the postpone limit or above it
        can_hold = not seq_busy and power == PWR_ACTIVE and not at_limit
        if self.state == UPD_IDLE:
            if (upd or retrain) and can_hold:
                self.state = UPD_HOLD
                self.retrain = not upd
        elif self.state == UPD_HOLD:
            if not kind_req:
                self.state = UPD_IDLE
            elif quiet:
                self.state = UPD_ACK
        else:
            if not kind_req:
                if other_req and can_hold:
                    self.state = UPD_HOLD
                    self.retrain = not self.retrain
                else:
                    self.state = UPD_IDLE


class Datapath:
    def __init__(self, dut, rng, ratio, rl, wl, quotas):
        self.dut = dut
        self.rng = rng
        self.ratio_code, self.cycles = RATIOS[ratio]
        self.rl = rl
        self.wl = wl
        self.quotas = quotas
        self.cycle = 0

        # write data buffer model: slot -> (data, strb, cycle the data is readable)
        self.buffer = {}
        self.pinned = set()
        self.stage = None
        self.last_wr = -100
        self.write_beats = {}

        # return buffer model
        self.free_lines = set(range(RB_DEPTH))
        self.line_port = {}
        self.unused_lines = []
        self.line_data = {}
        self.count = [0] * NUM_PORTS
        self.next_ptag = 0
        self.last_rd = -100
        self.fills = {}
        self.mrr = {}
        self.read_busy_until = -1
        self.write_busy_until = -1
        self.phy_groups = {}
        self.forwards = {}
        self.fwd_done_expect = None
        self.readout = [None] * NUM_PORTS
        self.readout_wait = [0] * NUM_PORTS
        self.readout_expect = None
        self.to_release = []
        self.prev_free = set(self.free_lines)
        self.prev_alloc = None

        # update arbiter
        self.upd = UpdateModel()
        self.upd_req = False
        self.retrain_req = False
        self.req_hold_left = 0
        self.seq_busy = False
        self.refresh_limit = False
        self.power = PWR_ACTIVE
        self.bank_open = 0
        self.timing_idle = True
        self.hold_seen = False

        self.stats = {"writes": 0, "reads": 0, "mrrs": 0, "forwards": 0, "readouts": 0,
                      "cut_through": 0, "line_full": 0, "quota_block": 0, "upd_acks": 0,
                      "retrain_acks": 0, "merges": 0}

    # ------------------------------------------------------------------ drive
    def drive_idle(self):
        dut = self.dut
        dut.ratio_i.value = self.ratio_code
        dut.rl_i.value = self.rl
        dut.wl_i.value = self.wl
        dut.upd_window_i.value = 0
        dut.rb_quota_i.value = pack(self.quotas, 7)
        for name in ("slot_valid_i", "slot_cmd_i", "slot_owner_i", "slot_wslot_i",
                     "phy_rddata_valid_i", "phy_rddata_i", "wr_data_i", "wr_strb_i",
                     "ins_s1_valid_i", "ins_s1_port_i", "wb_we_i", "wb_slot_i",
                     "fwd_req_valid_i", "fwd_req_slot_i", "fwd_req_owner_i", "rb_alloc_i",
                     "rb_alloc_port_i", "rd_req_i", "rd_line_i", "free_i", "free_line_i",
                     "seq_busy_i", "power_i", "bank_open_i", "phy_upd_req_i", "refresh_limit_i",
                     "phy_retrain_req_i"):
            getattr(dut, name).value = 0
        dut.timing_idle_i.value = 1

    def step_environment(self, traffic, hold_now):
        """Slow-moving inputs of the update arbiter."""
        rng = self.rng
        if rng.random() < 0.02:
            self.seq_busy = not self.seq_busy
        if rng.random() < (0.03 if self.refresh_limit else 0.01):
            self.refresh_limit = not self.refresh_limit
        if rng.random() < 0.01:
            self.power = rng.choice([PWR_ACTIVE, PWR_ACTIVE, PWR_PD, PWR_SR])
        if self.power == PWR_SR and rng.random() < 0.05:
            self.power = PWR_ACTIVE
        self.timing_idle = rng.random() < 0.8
        if hold_now and self.bank_open and rng.random() < 0.2:
            self.bank_open = 0
        elif not hold_now and rng.random() < 0.05:
            # banks open only through commands, which the hold stops
            self.bank_open = rng.getrandbits(16) if rng.random() < 0.5 else 0

        # phy requests: raised, held until acknowledged for a while, sometimes withdrawn
        acked = self.last_upd_ack or self.last_retrain_ack
        if not self.upd_req and not self.retrain_req:
            if traffic and rng.random() < 0.004:
                choice = rng.random()
                self.upd_req = choice < 0.6 or choice > 0.9
                self.retrain_req = choice >= 0.6
                self.req_hold_left = rng.randrange(1, 6)
        else:
            if acked:
                self.req_hold_left -= 1
                if self.req_hold_left <= 0:
                    if self.last_upd_ack:
                        self.upd_req = False
                    else:
                        self.retrain_req = False
                    self.req_hold_left = rng.randrange(1, 6)
            elif rng.random() < 0.002:
                self.upd_req = False
                self.retrain_req = False

    def run_cycle(self, traffic):
        dut = self.dut
        rng = self.rng
        c = self.cycle
        n = self.cycles

        # registered outputs seen at the start of the cycle
        line_ok = int(dut.rb_line_ok_o.value)
        free_line = int(dut.rb_free_line_o.value)
        quota_ok = int(dut.rb_quota_ok_o.value)
        fwd_ready = int(dut.fwd_req_ready_o.value)
        hold_now = int(dut.upd_hold_o.value)

        # return buffer offer and quotas
        for port in range(NUM_PORTS):
            expected = self.quotas[port] == 0 or self.count[port] < self.quotas[port]
            assert ((quota_ok >> port) & 1) == int(expected), \
                f"cycle {c}: quota_ok[{port}] count {self.count[port]}"
        if line_ok:
            assert free_line in self.free_lines, f"cycle {c}: offered line {free_line} is not free"
        else:
            stale = set(self.prev_free)
            if self.prev_alloc is not None:
                stale.discard(self.prev_alloc)
            assert not stale, f"cycle {c}: no line offered although {sorted(stale)} were free"
            self.stats["line_full"] += 1
        self.prev_free = set(self.free_lines)
        self.prev_alloc = None

        self.step_environment(traffic, hold_now)
        # the first hold cycle may still carry a command picked before the hold
        allow_cmd = not hold_now or not self.hold_seen
        self.hold_seen = bool(hold_now)

        # insertion stage 2 of the write captured last cycle
        wb_we = 0
        wb_slot = 0
        issue_slot = None
        if self.stage is not None:
            data, strb = self.stage
            self.stage = None
            wr_candidates = [s for s in range(WRQ_DEPTH) if s not in self.buffer]
            merge_candidates = [s for s in self.buffer if s not in self.pinned]
            if merge_candidates and (rng.random() < 0.15 or not wr_candidates):
                wb_slot = rng.choice(merge_candidates)
                self.stats["merges"] += 1
            elif wr_candidates:
                wb_slot = rng.choice(wr_candidates)
            else:
                wb_slot = None
            if wb_slot is not None:
                wb_we = 1
                self.buffer[wb_slot] = (data, strb, c + 1)

        # command slots
        slot_valid = [0, 0]
        slot_cmd = [0, 0]
        slot_owner = [0, 0]
        slot_wslot = [0, 0]
        cas_slot = rng.randrange(2)
        if allow_cmd:
            cas = None
            ready_writes = [s for s, v in self.buffer.items()
                            if v[2] <= c and s not in self.pinned and not (wb_we and s == wb_slot)]
            read_lines = [entry for entry in self.unused_lines]
            choice = rng.random()
            if choice < self.write_share and ready_writes and c - self.last_wr >= n:
                cas = CMD_WR
            elif choice < 0.6 and read_lines and c - self.last_rd >= n:
                cas = CMD_RD
            elif traffic and choice < 0.62 and c - self.last_rd >= n:
                cas = CMD_MRR
            if cas == CMD_WR:
                issue_slot = rng.choice(ready_writes)
                data, strb, _ = self.buffer.pop(issue_slot)
                for index, beat in enumerate(write_beats(data, strb, n)):
                    self.write_beats[c + self.wl + index] = beat
                self.write_busy_until = c + self.wl + n - 1
                self.last_wr = c
                slot_wslot[cas_slot] = issue_slot
                self.stats["writes"] += 1
            elif cas == CMD_RD:
                port, line = read_lines.pop(rng.randrange(len(read_lines)))
                self.unused_lines.remove((port, line))
                ptag = self.next_ptag
                self.next_ptag = (self.next_ptag + 1) % 64
                owner = owner_word(port, ptag, line)
                piece = rng.getrandbits(PIECE_BITS)
                for index, group in enumerate(read_groups(piece, n)):
                    noise = rng.getrandbits(PHY_BITS) & ~((1 << (PIECE_BITS // n)) - 1)
                    self.phy_groups[c + self.rl + index] = group | noise
                self.fills[c + self.rl + n - 1] = (owner, piece, line)
                self.read_busy_until = c + self.rl + n - 1
                self.last_rd = c
                slot_owner[cas_slot] = owner
                self.stats["reads"] += 1
            elif cas == CMD_MRR:
                piece = rng.getrandbits(PIECE_BITS)
                for index, group in enumerate(read_groups(piece, n)):
                    self.phy_groups[c + self.rl + index] = group
                self.mrr[c + self.rl + n] = piece & 0xFF
                self.read_busy_until = c + self.rl + n - 1
                self.last_rd = c
                slot_owner[cas_slot] = rng.getrandbits(15)
                self.stats["mrrs"] += 1
            if cas is not None:
                slot_valid[cas_slot] = 1
                slot_cmd[cas_slot] = cas
            other = 1 - cas_slot
            if traffic and rng.random() < 0.4:
                slot_valid[other] = 1
                slot_cmd[other] = rng.choice(ROW_CMDS)
                slot_owner[other] = rng.getrandbits(15)
                slot_wslot[other] = rng.randrange(WRQ_DEPTH)
            if cas is None and rng.random() < 0.2:
                slot_valid[cas_slot] = 0
                slot_cmd[cas_slot] = rng.choice([CMD_RD, CMD_WR, CMD_MRR])
        any_cmd = any(slot_valid)

        # new write piece into insertion stage 1
        ins_valid = 0
        ins_port = 0
        wr_data = [rng.getrandbits(PIECE_BITS) for _ in range(NUM_PORTS)]
        wr_strb = [rng.getrandbits(PIECE_BYTES) for _ in range(NUM_PORTS)]
        if traffic and rng.random() < 0.35:
            ins_valid = 1
            ins_port = rng.randrange(NUM_PORTS)
            flavour = rng.random()
            if flavour < 0.2:
                wr_strb[ins_port] = (1 << PIECE_BYTES) - 1
            elif flavour < 0.25:
                wr_strb[ins_port] = 0
            self.stage = (wr_data[ins_port], wr_strb[ins_port])

        # return buffer line for a new read
        alloc = 0
        alloc_port = rng.randrange(NUM_PORTS)
        if traffic and line_ok and rng.random() < 0.45 and ((quota_ok >> alloc_port) & 1):
            alloc = 1
            self.free_lines.discard(free_line)
            self.line_port[free_line] = alloc_port
            self.count[alloc_port] += 1
            self.prev_alloc = free_line
            if self.pending_forward_line is None and rng.random() < 0.25:
                self.pending_forward_line = (alloc_port, free_line)
            else:
                self.unused_lines.append((alloc_port, free_line))
        elif traffic and not ((quota_ok >> alloc_port) & 1):
            self.stats["quota_block"] += 1

        # forward request of a queued write into an allocated line
        fwd_valid = 0
        fwd_slot = 0
        fwd_owner = 0
        line_for_fwd = self.pending_forward_line
        if line_for_fwd is not None and self.prev_alloc != line_for_fwd[1]:
            sources = [s for s, v in self.buffer.items()
                       if v[2] <= c and s not in self.pinned and s != issue_slot
                       and not (wb_we and s == wb_slot)]
            if fwd_ready and sources:
                port, line = line_for_fwd
                self.pending_forward_line = None
                fwd_slot = rng.choice(sources)
                fwd_owner = owner_word(port, self.next_ptag, line)
                self.next_ptag = (self.next_ptag + 1) % 64
                fwd_valid = 1
                self.pinned.add(fwd_slot)
                self.forwards[line] = (fwd_owner, self.buffer[fwd_slot][0], fwd_slot, c)
                self.stats["forwards"] += 1

        # read-out requests and cut-through frees from the ports
        rd_req = 0
        rd_line = [0] * NUM_PORTS
        free_req = 0
        free_line_out = [0] * NUM_PORTS
        for port in range(NUM_PORTS):
            if self.readout[port] is None:
                ready = [line for (line, owner_port, fill_cycle) in self.to_release
                         if owner_port == port and fill_cycle < c]
                if ready and rng.random() < 0.5:
                    line = rng.choice(ready)
                    self.to_release = [entry for entry in self.to_release if entry[0] != line]
                    if rng.random() < 0.3:
                        free_req |= 1 << port
                        free_line_out[port] = line
                        self.release(line)
                        self.stats["cut_through"] += 1
                    else:
                        self.readout[port] = line
                        self.readout_wait[port] = 0
            if self.readout[port] is not None:
                rd_req |= 1 << port
                rd_line[port] = self.readout[port]

        # phy read data
        group = self.phy_groups.pop(c, None)

        # apply
        dut.slot_valid_i.value = pack(slot_valid, 1)
        dut.slot_cmd_i.value = pack(slot_cmd, 4)
        dut.slot_owner_i.value = pack(slot_owner, 15)
        dut.slot_wslot_i.value = pack(slot_wslot, 6)
        dut.phy_rddata_valid_i.value = int(group is not None)
        dut.phy_rddata_i.value = group if group is not None else rng.getrandbits(PHY_BITS)
        dut.wr_data_i.value = pack(wr_data, PIECE_BITS)
        dut.wr_strb_i.value = pack(wr_strb, PIECE_BYTES)
        dut.ins_s1_valid_i.value = ins_valid
        dut.ins_s1_port_i.value = ins_port
        dut.wb_we_i.value = wb_we
        dut.wb_slot_i.value = wb_slot if wb_we else 0
        dut.fwd_req_valid_i.value = fwd_valid
        dut.fwd_req_slot_i.value = fwd_slot
        dut.fwd_req_owner_i.value = fwd_owner
        dut.rb_alloc_i.value = alloc
        dut.rb_alloc_port_i.value = alloc_port
        dut.rd_req_i.value = rd_req
        dut.rd_line_i.value = pack(rd_line, 6)
        dut.free_i.value = free_req
        dut.free_line_i.value = pack(free_line_out, 6)
        dut.seq_busy_i.value = int(self.seq_busy)
        dut.power_i.value = self.power
        dut.bank_open_i.value = self.bank_open
        dut.timing_idle_i.value = int(self.timing_idle)
        dut.refresh_limit_i.value = int(self.refresh_limit)
        dut.phy_upd_req_i.value = int(self.upd_req)
        dut.phy_retrain_req_i.value = int(self.retrain_req)
        return dict(slot_valid=slot_valid, slot_cmd=slot_cmd, rd_req=rd_req, any_cmd=any_cmd,
                    rd_line=rd_line)

    def release(self, line):
        port = self.line_port.pop(line)
        self.count[port] -= 1
        self.free_lines.add(line)
        self.line_data.pop(line, None)

    # ------------------------------------------------------------------ check
    def check_cycle(self, driven):
        dut = self.dut
        c = self.cycle

        # command pass-through
        cmd_valid = int(dut.phy_cmd_valid_o.value)
        cmd = int(dut.phy_cmd_o.value)
        for k in range(2):
            assert ((cmd_valid >> k) & 1) == driven["slot_valid"][k], f"cycle {c}: slot {k} valid"
            assert bits_of(cmd, 4 * k, 4) == driven["slot_cmd"][k], f"cycle {c}: slot {k} command"

        # write data
        beat = self.write_beats.pop(c, None)
        valid = int(dut.phy_wrdata_valid_o.value)
        assert valid == int(beat is not None), f"cycle {c}: write data valid {valid}"
        if beat is not None:
            assert int(dut.phy_wrdata_o.value) == beat[0], f"cycle {c}: write data"
            assert int(dut.phy_wrmask_o.value) == beat[1], \
                f"cycle {c}: write mask {int(dut.phy_wrmask_o.value):08x} != {beat[1]:08x}"

        # fills, dram data first, forward copies in free cycles
        fill_valid = int(dut.fill_valid_o.value)
        dram = self.fills.pop(c, None)
        if dram is not None:
            owner, piece, line = dram
            assert fill_valid, f"cycle {c}: missing dram fill"
            assert int(dut.fill_owner_o.value) == owner, f"cycle {c}: dram fill owner"
            assert int(dut.fill_data_o.value) == piece, f"cycle {c}: dram fill data"
            self.filled(line, piece)
        elif fill_valid:
            owner = int(dut.fill_owner_o.value)
            line = owner & 0x3F
            assert line in self.forwards, f"cycle {c}: unexpected fill of line {line}"
            expect_owner, data, slot, _ = self.forwards.pop(line)
            assert owner == expect_owner, f"cycle {c}: forward owner"
            assert int(dut.fill_data_o.value) == data, f"cycle {c}: forward data"
            self.filled(line, data)
            assert self.fwd_done_expect is None
            self.fwd_done_expect = (c + 1, slot)
        for line, entry in self.forwards.items():
            assert c - entry[3] <= FWD_BOUND, f"cycle {c}: forward of line {line} waits too long"

        # forward completion
        done = int(dut.fwd_done_o.value)
        if self.fwd_done_expect is not None and self.fwd_done_expect[0] == c:
            slot = self.fwd_done_expect[1]
            assert done, f"cycle {c}: missing forward done"
            assert int(dut.fwd_done_slot_o.value) == slot, f"cycle {c}: forward done slot"
            self.pinned.discard(slot)
            self.fwd_done_expect = None
        else:
            assert not done, f"cycle {c}: unexpected forward done"

        # mode register data
        mrr = self.mrr.pop(c, None)
        assert int(dut.mrr_valid_o.value) == int(mrr is not None), f"cycle {c}: mrr valid"
        if mrr is not None:
            assert int(dut.mrr_data_o.value) == mrr, f"cycle {c}: mrr data"

        # read-out data of last cycle's grant
        rd_valid = int(dut.rd_valid_o.value)
        if self.readout_expect is not None:
            port, data = self.readout_expect
            assert rd_valid == 1 << port, f"cycle {c}: read-out valid {rd_valid:b}"
            assert int(dut.rd_data_o.value) == data, f"cycle {c}: read-out data"
            self.readout_expect = None
        else:
            assert rd_valid == 0, f"cycle {c}: unexpected read-out"

        # read-out grant this cycle
        gnt = int(dut.rd_gnt_o.value)
        req = driven["rd_req"]
        assert gnt & ~req == 0, f"cycle {c}: grant without request"
        assert gnt & (gnt - 1) == 0, f"cycle {c}: grant not one-hot"
        assert (gnt != 0) == (req != 0), f"cycle {c}: request without grant"
        for port in range(NUM_PORTS):
            if (gnt >> port) & 1:
                line = self.readout[port]
                self.readout_expect = (port, self.line_data[line])
                self.readout[port] = None
                self.release(line)
                self.stats["readouts"] += 1
            elif (req >> port) & 1:
                self.readout_wait[port] += 1
                assert self.readout_wait[port] < NUM_PORTS, f"cycle {c}: port {port} starved"

        # idle and update arbiter
        read_busy = self.read_busy_until >= c
        write_busy = self.write_busy_until >= c
        idle = not read_busy and not write_busy
        assert int(dut.idle_o.value) == int(idle), f"cycle {c}: idle_o"
        hold, upd_ack, retrain_ack, pending = self.upd.outputs(self.upd_req, self.retrain_req)
        assert int(dut.upd_hold_o.value) == int(hold), f"cycle {c}: upd_hold_o"
        assert int(dut.phy_upd_ack_o.value) == int(upd_ack), f"cycle {c}: phy_upd_ack_o"
        assert int(dut.phy_retrain_ack_o.value) == int(retrain_ack), f"cycle {c}: phy_retrain_ack_o"
        assert int(dut.upd_pending_o.value) == int(pending), f"cycle {c}: upd_pending_o"
        if upd_ack and not self.last_upd_ack:
            self.stats["upd_acks"] += 1
        if retrain_ack and not self.last_retrain_ack:
            self.stats["retrain_acks"] += 1
        self.last_upd_ack = upd_ack
        self.last_retrain_ack = retrain_ack
        if (self.upd_req or self.retrain_req) and not hold and self.refresh_limit \
                and not self.seq_busy and self.power == PWR_ACTIVE:
            self.stats["limit_waits"] = self.stats.get("limit_waits", 0) + 1
        self.upd.step(self.upd_req, self.retrain_req, self.seq_busy, self.power,
                      self.timing_idle and idle and not driven["any_cmd"], self.bank_open == 0,
                      self.refresh_limit)

    def filled(self, line, data):
        assert line in self.line_port, f"cycle {self.cycle}: fill of free line {line}"
        self.line_data[line] = data
        self.to_release.append((line, self.line_port[line], self.cycle))

    def outstanding(self):
        return (self.fills or self.mrr or self.write_beats or self.forwards or self.to_release
                or any(entry is not None for entry in self.readout) or self.readout_expect
                or self.fwd_done_expect or self.pending_forward_line or self.unused_lines)


async def reset(dut):
    dut.rst_ni.value = 0
    await ClockCycles(dut.clk_i, 3)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1


def probe(dut, model):
    """Coverage of internal paths that the port checks cannot tell apart."""
    wrdata = dut.u_wrdata
    if int(wrdata.flight_wptr_q.value) != int(wrdata.flight_rptr_q.value):
        model.stats["flight_ram"] = model.stats.get("flight_ram", 0) + 1
    if int(wrdata.fwd_hold_q.value):
        model.stats["fwd_held"] = model.stats.get("fwd_held", 0) + 1


async def start(dut):
    dut.rst_ni.value = 0
    await Timer(1, unit="ns")
    Clock(dut.clk_i, 10, unit="ns").start()


async def run_datapath(dut, ratio, rl, wl, seed, cycles, write_share=0.3, drain=True):
    rng = random.Random(seed)
    quotas = [6, 0, 20]
    model = Datapath(dut, rng, ratio, rl, wl, quotas)
    model.last_upd_ack = False
    model.last_retrain_ack = False
    model.pending_forward_line = None
    model.write_share = write_share
    model.drive_idle()
    await reset(dut)

    drain_limit = 2000
    total = 0
    while True:
        traffic = model.cycle < cycles
        if not traffic and not drain:
            return model
        if not traffic and not model.outstanding() and not model.upd_req \
                and not model.retrain_req:
            break
        assert total < cycles + drain_limit, f"watchdog: still busy, stats {model.stats}"
        # the first cycle after reset already carries traffic
        if total > 0:
            await FallingEdge(dut.clk_i)
        driven = model.run_cycle(traffic)
        await Timer(1, unit="ns")
        model.check_cycle(driven)
        probe(dut, model)
        model.cycle += 1
        total += 1

    dut._log.info(f"ratio {ratio}: {model.stats}")
    for key in ("writes", "reads", "mrrs", "forwards", "readouts", "cut_through", "merges"):
        assert model.stats[key] > 0, f"no {key} exercised"
    assert model.stats["upd_acks"] + model.stats["retrain_acks"] > 0, "no update granted"
    if cycles >= 4000:
        assert model.stats.get("limit_waits", 0) > 0, "no update waited for the refresh limit"
    assert model.stats["line_full"] > 0 or model.stats["quota_block"] > 0, "no return-buffer limit"
    assert model.stats.get("fwd_held", 0) > 0, "no forward copy waited for a dram fill"
    return model


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def datapath_ratio16(dut):
    await start(dut)
    await run_datapath(dut, ratio=16, rl=14, wl=8, seed=11, cycles=5000)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def datapath_ratio8(dut):
    await start(dut)
    await run_datapath(dut, ratio=8, rl=21, wl=13, seed=12, cycles=5000)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def datapath_long_latency(dut):
    await start(dut)
    model = await run_datapath(dut, ratio=16, rl=63, wl=63, seed=14, cycles=4000,
                               write_share=0.55)
    assert model.stats.get("flight_ram", 0) > 0, "in-flight write ram never used"


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def datapath_reset_mid_traffic(dut):
    await start(dut)
    model = await run_datapath(dut, ratio=16, rl=14, wl=8, seed=15, cycles=1500, drain=False)

    # reset with reads, writes, forwards and read-outs in flight
    await FallingEdge(dut.clk_i)
    model.drive_idle()
    dut.rst_ni.value = 0
    dut.phy_rddata_valid_i.value = 0
    for _ in range(3):
        await FallingEdge(dut.clk_i)
        await Timer(1, unit="ns")
        assert int(dut.fill_valid_o.value) == 0, "fill during reset"
        assert int(dut.phy_wrdata_valid_o.value) == 0, "write data during reset"
        assert int(dut.rd_valid_o.value) == 0, "read-out during reset"
        assert int(dut.fwd_done_o.value) == 0, "forward done during reset"
        assert int(dut.upd_hold_o.value) == 0, "update hold during reset"
        assert int(dut.idle_o.value) == 1, "in-flight state survived reset"
        assert int(dut.rb_line_ok_o.value) == 1, "no return line after reset"
        assert int(dut.fwd_req_ready_o.value) == 1, "forward queue not empty after reset"

    # a fresh run from the first cycle after reset, other ratio and latencies
    await run_datapath(dut, ratio=8, rl=11, wl=5, seed=16, cycles=2500)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def datapath_ratio4(dut):
    await start(dut)
    await run_datapath(dut, ratio=4, rl=9, wl=2, seed=13, cycles=5000)
