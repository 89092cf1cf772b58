"""Channel-side model, AXI traffic and scoreboard for the port front end testbench."""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge, Timer
from cocotbext.axi import AxiBus
from cocotbext.axi.axi_channels import (AxiARSource, AxiAWSource, AxiBSink, AxiRSink,
                                        AxiWSource)

import port_model as pm

PORT_INDEX = 1
PORT_W = 3
PTAG_W = 6
LINE_W = 6
PIECE_W = 512
LINES = 64


def field(vec, idx, width):
    return (vec >> (idx * width)) & ((1 << width) - 1)


def pack(values, width):
    v = 0
    for i, x in enumerate(values):
        v |= x << (i * width)
    return v


class TbError(AssertionError):
    pass


class ChannelModel:
    """Grants, sparse memory, return-buffer fills and read-out, one loop per cycle."""

    def __init__(self, tb, rng, gnt_prob=0.6, fill_lat=(1, 24), rd_gnt_prob=0.7,
                 foreign_prob=0.05, error_prob=0.0):
        self.tb = tb
        self.dut = tb.dut
        self.rng = rng
        self.nc = tb.nc
        self.gnt_prob = gnt_prob
        self.fill_lat = fill_lat
        self.rd_gnt_prob = rd_gnt_prob
        self.foreign_prob = foreign_prob
        self.error_prob = error_prob
        self.reset()

    def reset(self):
        self.cycle = 0
        self.mem = {}
        self.fills = []                     # (due, seq, chan, ptag, data, error)
        self.seq = 0
        self.lines = [dict() for _ in range(self.nc)]   # line -> (ptag, fill cycle)
        self.line_data = {}
        self.tags_out = set()
        self.readout = [None] * self.nc
        self.wr_capture = None
        self.rd_grants = []                 # cycles of read grants
        self.wr_grants = 0
        self.fill_cycles = []
        self.cut_through = 0
        self.readouts = 0
        self.first_rvalid = None

    def key(self, chan, addr):
        return (chan,) + tuple(addr)

    def line_bytes(self, key):
        if key not in self.mem:
            pa = self.tb.inverse.get(key)
            if pa is None:
                raise TbError(f"access to unmapped device address {key}")
            self.mem[key] = bytearray(pm.pattern(pa * pm.PIECE + k) for k in range(pm.PIECE))
        return self.mem[key]

    def drive_idle(self):
        d = self.dut
        d.rd_gnt.value = 0
        d.wr_gnt.value = 0
        d.rb_fill_valid.value = 0
        d.rb_fill_port.value = 0
        d.rb_fill_ptag.value = 0
        d.rb_fill_line.value = 0
        d.rb_fill_data.value = 0
        d.rb_fill_error.value = 0
        d.rb_rd_gnt.value = 0
        d.rb_rd_valid.value = 0
        d.rb_rd_data.value = 0

    async def run(self):
        d = self.dut
        self.drive_idle()
        while True:
            await RisingEdge(d.clk)
            await Timer(1, "ns")
            if not int(d.rst_n.value):
                self.reset()
                self.drive_idle()
                continue
            self.cycle += 1
            self.step()

    def step(self):
        d = self.dut
        t = self.cycle
        rng = self.rng

        if self.first_rvalid is None and int(d.s_axi_rvalid.value):
            self.first_rvalid = t

        # line release after cut-through
        free = int(d.rb_free.value)
        free_lines = int(d.rb_free_line.value)
        for c in range(self.nc):
            if (free >> c) & 1:
                line = field(free_lines, c, LINE_W)
                if line not in self.lines[c]:
                    raise TbError(f"free of unowned line {c}/{line}")
                ptag, fill_cycle = self.lines[c].pop(line)
                if fill_cycle != t - 1:
                    raise TbError(f"cut-through free of line {c}/{line} filled at {fill_cycle}, now {t}")
                self.tags_out.discard(ptag)
                self.cut_through += 1

        # read-out data for last cycle's grants
        rd_valid = 0
        rd_data = [0] * self.nc
        for c in range(self.nc):
            if self.readout[c] is not None:
                rd_valid |= 1 << c
                rd_data[c] = self.readout[c]
                self.readout[c] = None
        d.rb_rd_valid.value = rd_valid
        d.rb_rd_data.value = pack(rd_data, PIECE_W)

        # read-out requests
        req = int(d.rb_rd_req.value)
        req_lines = int(d.rb_rd_line.value)
        gnt = 0
        for c in range(self.nc):
            if (req >> c) & 1:
                line = field(req_lines, c, LINE_W)
                if line not in self.lines[c]:
                    raise TbError(f"read-out of unowned line {c}/{line}")
                if rng.random() < self.rd_gnt_prob:
                    gnt |= 1 << c
                    ptag, _ = self.lines[c].pop(line)
                    self.tags_out.discard(ptag)
                    self.readout[c] = self.line_data[(c, line)]
                    self.readouts += 1
        d.rb_rd_gnt.value = gnt

        # read stream
        rd_gnt = 0
        if int(d.rd_req_valid.value) and rng.random() < self.gnt_prob:
            rd_gnt = 1
            chan = int(d.rd_req_chan.value)
            addr = (int(d.rd_req_row.value), int(d.rd_req_bg.value), int(d.rd_req_ba.value),
                    int(d.rd_req_col.value))
            need = int(d.rd_req_need.value)
            ptag = int(d.rd_req_ptag.value)
            if ptag in self.tags_out:
                raise TbError(f"tag {ptag} issued twice")
            self.tags_out.add(ptag)
            piece = self.tb.check_rd_piece(chan, addr, need)
            data = bytes(self.line_bytes(self.key(chan, addr)))
            due = t + rng.randint(*self.fill_lat)
            self.seq += 1
            # a line that failed its ECC check turns the piece into SLVERR beats
            error = self.error_prob > 0 and rng.random() < self.error_prob
            if piece is not None:
                piece["error"] = error
            self.fills.append((due, self.seq, chan, ptag, data, error))
            self.rd_grants.append(t)
        d.rd_gnt.value = rd_gnt

        # fills, one per channel per cycle, due ones first
        fill_valid = 0
        ports = [0] * self.nc
        ptags = [0] * self.nc
        lines = [0] * self.nc
        datas = [0] * self.nc
        errors = 0
        self.fills.sort()
        used = set()
        remaining = []
        for f in self.fills:
            due, _, c, ptag, data, error = f
            if due > t or c in used:
                remaining.append(f)
                continue
            free_set = [ln for ln in range(LINES) if ln not in self.lines[c]]
            line = rng.choice(free_set)
            self.lines[c][line] = (ptag, t)
            value = int.from_bytes(data, "little")
            self.line_data[(c, line)] = value
            used.add(c)
            fill_valid |= 1 << c
            errors |= int(error) << c
            ports[c], ptags[c], lines[c], datas[c] = PORT_INDEX, ptag, line, value
            self.fill_cycles.append(t)
        self.fills = remaining
        for c in range(self.nc):
            if c not in used and rng.random() < self.foreign_prob:
                fill_valid |= 1 << c
                ports[c] = rng.choice([p for p in range(6) if p != PORT_INDEX])
                ptags[c], lines[c] = rng.randrange(64), rng.randrange(64)
                datas[c] = rng.getrandbits(PIECE_W)
                if self.error_prob > 0:
                    errors |= int(rng.random() < self.error_prob) << c
        d.rb_fill_valid.value = fill_valid
        d.rb_fill_error.value = errors
        d.rb_fill_port.value = pack(ports, PORT_W)
        d.rb_fill_ptag.value = pack(ptags, PTAG_W)
        d.rb_fill_line.value = pack(lines, LINE_W)
        d.rb_fill_data.value = pack(datas, PIECE_W)

        # write line in the cycle after its grant
        if self.wr_capture is not None:
            key, mask = self.wr_capture
            self.wr_capture = None
            strb = int(d.wr_line_strb.value)
            if strb != mask:
                raise TbError(f"write line strobes {strb:#x} differ from piece mask {mask:#x}")
            data = int(d.wr_line_data.value).to_bytes(pm.PIECE, "little")
            line = self.line_bytes(key)
            for k in range(pm.PIECE):
                if (mask >> k) & 1:
                    line[k] = data[k]
            self.tb.wr_piece_done()

        # write stream
        wr_gnt = 0
        if int(d.wr_req_valid.value) and rng.random() < self.gnt_prob:
            wr_gnt = 1
            chan = int(d.wr_req_chan.value)
            addr = (int(d.wr_req_row.value), int(d.wr_req_bg.value), int(d.wr_req_ba.value),
                    int(d.wr_req_col.value))
            mask = int(d.wr_req_mask.value)
            self.tb.check_wr_piece(chan, addr, mask)
            self.wr_capture = (self.key(chan, addr), mask)
            self.wr_grants += 1
        d.wr_gnt.value = wr_gnt


class ReadBurst:
    def __init__(self, idx, arid, beats):
        self.idx = idx
        self.id = arid
        self.beats = beats          # list of (lane mask, expected data or None for zero, resp, last, piece end)
        self.next = 0


class PortTb:
    def __init__(self, dut, seed, cfg=None, interleave_dis=0, axi=True):
        self.dut = dut
        self.nc = len(dut.rb_fill_valid)
        self.rng = random.Random(seed)
        self.cfg = cfg or pm.layout(self.nc)
        self.interleave_dis = interleave_dis
        self.ref = pm.ByteMemory()
        self.inverse = {}
        self.exp_rd_pieces = deque()
        self.exp_wr_pieces = deque()
        self.rd_by_id = {}
        self.rd_order = deque()
        self.exp_b = deque()
        self.wr_pieces_granted = 0
        self.wr_pieces_done = 0
        self.wr_pieces_issued = 0
        self.burst_count = 0
        self.last_beat = None
        self.r_beats = 0
        self.error_beats = 0
        self.b_count = 0
        self.errors = []
        self.axi = axi
        self.chan = ChannelModel(self, random.Random(seed + 1))
        if not axi:
            return
        bus = AxiBus.from_prefix(dut, "s_axi")
        self.aw = AxiAWSource(bus.write.aw, dut.clk, dut.rst_n, reset_active_level=False)
        self.w = AxiWSource(bus.write.w, dut.clk, dut.rst_n, reset_active_level=False)
        self.b = AxiBSink(bus.write.b, dut.clk, dut.rst_n, reset_active_level=False)
        self.ar = AxiARSource(bus.read.ar, dut.clk, dut.rst_n, reset_active_level=False)
        self.r = AxiRSink(bus.read.r, dut.clk, dut.rst_n, reset_active_level=False)

    # setup

    async def start(self, cfg_state=0):
        d = self.dut
        cocotb.start_soon(Clock(d.clk, 10, "ns").start())
        self.cfg.drive(d)
        d.interleave_dis.value = self.interleave_dis
        d.cfg_state.value = cfg_state
        d.rst_n.value = 0
        if not self.axi:
            for sig in ("awvalid", "wvalid", "arvalid", "bready", "rready"):
                getattr(d, f"s_axi_{sig}").value = 0
        self.chan.drive_idle()
        cocotb.start_soon(self.chan.run())
        if self.axi:
            cocotb.start_soon(self.r_monitor())
            cocotb.start_soon(self.b_monitor())
        await ClockCycles(d.clk, 5)
        for sig in (d.s_axi_arready, d.s_axi_awready, d.s_axi_wready):
            assert int(sig.value) == 0, "ready asserted in reset"
        d.rst_n.value = 1
        await RisingEdge(d.clk)

    def set_backpressure(self, r_stall=0.0, b_stall=0.0, w_gap=0.0):
        rng = random.Random(self.rng.random())

        def gen(p):
            while True:
                yield rng.random() < p

        self.r.set_pause_generator(gen(r_stall) if r_stall else None)
        self.b.set_pause_generator(gen(b_stall) if b_stall else None)
        self.w.set_pause_generator(gen(w_gap) if w_gap else None)

    def note_piece(self, pa):
        chan, addr, oor = pm.map_piece(self.cfg, pa)
        self.inverse[(chan,) + addr] = pa
        return chan, addr, oor

    # reads

    def read(self, addr, len_m1, size, burst, arid=0, lock=0, qos=0):
        err = pm.burst_error(len_m1, size, burst)
        idx = self.burst_count
        self.burst_count += 1
        beat_list = pm.beats(addr, len_m1, min(size, 5), burst) if not err else None
        expected = []
        if err:
            for i in range(len_m1 + 1):
                expected.append((0, None, pm.SLVERR, i == len_m1, True, {"error": False}))
        else:
            for p in pm.pieces(addr, len_m1, size, burst, self.cfg):
                chan, daddr, oor = self.note_piece(p.pa)
                piece = {"error": False}
                if not oor:
                    self.exp_rd_pieces.append((chan, daddr, p.mask, idx, piece))
                for i in p.beats:
                    b = beat_list[i]
                    data = None if oor else bytes(self.ref.read(a) for a in range(b.lo, b.hi + 1))
                    resp = pm.DECERR if oor else pm.OKAY
                    expected.append((b, data, resp, i == len_m1, i == p.beats[-1], piece))
        rb = ReadBurst(idx, arid, expected)
        self.rd_by_id.setdefault(arid, deque()).append(rb)
        self.rd_order.append(rb)
        ar = self.ar._transaction_obj()
        ar.arid, ar.araddr, ar.arlen, ar.arsize, ar.arburst = arid, addr, len_m1, size, burst
        ar.arlock, ar.arqos = lock, qos
        self.ar.send_nowait(ar)

    def check_rd_piece(self, chan, addr, need):
        if not self.exp_rd_pieces:
            raise TbError(f"unexpected read piece {chan} {addr}")
        e_chan, e_addr, e_need, idx, piece = self.exp_rd_pieces.popleft()
        if (chan, addr, need) != (e_chan, e_addr, e_need):
            raise TbError(f"read piece of burst {idx}: got chan {chan} addr {addr} need {need:#x}, "
                          f"expected chan {e_chan} addr {e_addr} need {e_need:#x}")
        return piece

    async def r_monitor(self):
        while True:
            beat = await self.r.recv()
            try:
                self.check_r_beat(beat)
            except TbError as exc:
                self.errors.append(str(exc))

    def check_r_beat(self, beat):
        rid, data, resp, last = int(beat.rid), int(beat.rdata), int(beat.rresp), int(beat.rlast)
        queue = self.rd_by_id.get(rid)
        if not queue:
            raise TbError(f"R beat for id {rid} with nothing outstanding")
        rb = queue[0]
        if self.interleave_dis and self.rd_order[0] is not rb:
            raise TbError(f"R beat of id {rid} while burst {self.rd_order[0].idx} is first in AR order")
        if self.last_beat is not None:
            prev_id, prev_end = self.last_beat
            if prev_id != rid and not prev_end:
                raise TbError(f"R switched from id {prev_id} to {rid} inside a piece")
        b, exp, e_resp, e_last, piece_end, piece = rb.beats[rb.next]
        where = f"burst {rb.idx} id {rid} beat {rb.next}"
        # a piece that failed its check returns zero data
        if piece["error"]:
            e_resp, exp = pm.SLVERR, None
            self.error_beats += 1
        if resp != e_resp:
            raise TbError(f"{where}: resp {resp}, expected {e_resp}")
        if last != int(e_last):
            raise TbError(f"{where}: rlast {last}, expected {int(e_last)}")
        raw = data.to_bytes(32, "little")
        if exp is None:
            if data != 0:
                raise TbError(f"{where}: error beat carries data")
        else:
            got = bytes(raw[a % pm.LANES] for a in range(b.lo, b.hi + 1))
            if got != exp:
                raise TbError(f"{where}: data {got.hex()} expected {exp.hex()}")
        rb.next += 1
        self.r_beats += 1
        self.last_beat = (rid, piece_end)
        if rb.next == len(rb.beats):
            queue.popleft()
            self.rd_order.remove(rb)

    # writes

    def write(self, addr, len_m1, size, burst, awid=0, lock=0, qos=0, partial=0.2, stray=0.05):
        rng = self.rng
        err = pm.burst_error(len_m1, size, burst)
        idx = self.burst_count
        self.burst_count += 1
        beat_list = pm.beats(addr, len_m1, min(size, 5), burst)
        wbeats = []
        eff = []
        for b in beat_list:
            lanes = pm.lane_mask(b)
            strb = lanes
            if rng.random() < partial:
                strb = lanes & rng.getrandbits(32)
            if rng.random() < stray:
                strb |= rng.getrandbits(32) & ~lanes
            wbeats.append((rng.getrandbits(256), strb))
            eff.append(strb & lanes)
        resp = pm.OKAY
        npieces = 0
        if err:
            resp = pm.SLVERR
        else:
            for p in pm.pieces(addr, len_m1, size, burst, self.cfg):
                chan, daddr, oor = self.note_piece(p.pa)
                mask = 0
                for i in p.beats:
                    b = beat_list[i]
                    base = (b.lo // pm.LANES) * pm.LANES - p.pa * pm.PIECE
                    for k in range(pm.LANES):
                        if (eff[i] >> k) & 1:
                            mask |= 1 << (base + k)
                if oor:
                    resp = pm.DECERR
                    continue
                for i in p.beats:
                    b = beat_list[i]
                    lane_base = (b.lo // pm.LANES) * pm.LANES
                    data = wbeats[i][0].to_bytes(32, "little")
                    for k in range(pm.LANES):
                        if (eff[i] >> k) & 1:
                            self.ref.write(lane_base + k, data[k])
                if mask:
                    self.exp_wr_pieces.append((chan, daddr, mask, idx))
                    npieces += 1
        self.wr_pieces_issued += npieces
        self.exp_b.append((awid, resp, idx, self.wr_pieces_issued))
        aw = self.aw._transaction_obj()
        aw.awid, aw.awaddr, aw.awlen, aw.awsize, aw.awburst = awid, addr, len_m1, size, burst
        aw.awlock, aw.awqos = lock, qos
        self.aw.send_nowait(aw)
        for i, (data, strb) in enumerate(wbeats):
            w = self.w._transaction_obj()
            w.wdata, w.wstrb, w.wlast = data, strb, int(i == len_m1)
            self.w.send_nowait(w)

    def check_wr_piece(self, chan, addr, mask):
        if not self.exp_wr_pieces:
            raise TbError(f"unexpected write piece {chan} {addr}")
        e_chan, e_addr, e_mask, idx = self.exp_wr_pieces.popleft()
        if (chan, addr, mask) != (e_chan, e_addr, e_mask):
            raise TbError(f"write piece of burst {idx}: got chan {chan} addr {addr} mask {mask:#x}, "
                          f"expected chan {e_chan} addr {e_addr} mask {e_mask:#x}")
        self.wr_pieces_granted += 1

    def wr_piece_done(self):
        self.wr_pieces_done += 1

    async def b_monitor(self):
        while True:
            b = await self.b.recv()
            try:
                bid, resp = int(b.bid), int(b.bresp)
                if not self.exp_b:
                    raise TbError(f"unexpected B id {bid}")
                e_id, e_resp, idx, pieces_needed = self.exp_b.popleft()
                if (bid, resp) != (e_id, e_resp):
                    raise TbError(f"B of burst {idx}: id {bid} resp {resp}, expected {e_id} {e_resp}")
                if self.wr_pieces_granted < pieces_needed:
                    raise TbError(f"B of burst {idx} before its last piece was granted")
                self.b_count += 1
            except TbError as exc:
                self.errors.append(str(exc))

    def forget(self):
        """Drop every expectation after a reset, memory starts over."""
        for q in (self.exp_rd_pieces, self.exp_wr_pieces, self.rd_order, self.exp_b):
            q.clear()
        self.rd_by_id.clear()
        self.errors.clear()
        self.last_beat = None
        self.wr_pieces_granted = self.wr_pieces_done = self.wr_pieces_issued = 0
        self.ref = pm.ByteMemory()
        if self.axi:
            for stream in (self.aw, self.w, self.ar, self.r, self.b):
                stream.clear()

    # completion

    def outstanding(self):
        return (any(self.rd_by_id.values()) or self.exp_b or self.exp_rd_pieces
                or self.exp_wr_pieces)

    async def drain(self, limit=200000):
        d = self.dut
        for _ in range(limit):
            await RisingEdge(d.clk)
            self.raise_errors()
            if not self.outstanding():
                break
        else:
            raise TbError(f"traffic did not complete: {len(self.exp_rd_pieces)} read pieces, "
                          f"{len(self.exp_wr_pieces)} write pieces, {len(self.exp_b)} B, "
                          f"{sum(len(q) for q in self.rd_by_id.values())} R bursts outstanding")
        for _ in range(20):
            await RisingEdge(d.clk)
            if int(d.idle.value):
                break
        self.raise_errors()
        assert int(d.idle.value) == 1, "port not idle after all responses"
        assert all(not lines for lines in self.chan.lines), "return buffer lines left allocated"
        assert not self.chan.fills, "fills left pending"
        assert self.wr_pieces_done == self.wr_pieces_granted, "write line missing after grant"

    def raise_errors(self):
        if self.errors:
            raise TbError("; ".join(self.errors[:5]))

    def check_memory(self):
        """Device memory behind the fake channels equals the reference for every touched piece."""
        for key, pa in self.inverse.items():
            if key in self.chan.mem:
                line = self.chan.mem[key]
                exp = bytes(self.ref.read(pa * pm.PIECE + k) for k in range(pm.PIECE))
                if bytes(line) != exp:
                    raise TbError(f"device memory of piece {pa:#x} differs from the reference")


def rand_burst(rng, base, span, kinds=(pm.INCR, pm.INCR, pm.INCR, pm.WRAP, pm.FIXED)):
    burst = rng.choice(kinds)
    size = rng.randint(0, 5)
    nb = 1 << size
    if burst == pm.INCR:
        len_m1 = rng.choice([rng.randint(0, 3), rng.randint(0, 15), rng.randint(0, 255)])
        addr = base + rng.randrange(span)
        room = (4096 - (addr // nb * nb) % 4096) // nb
        len_m1 = min(len_m1, room - 1)
    elif burst == pm.WRAP:
        len_m1 = rng.choice([1, 3, 7, 15])
        addr = (base + rng.randrange(span)) // nb * nb
    else:
        len_m1 = rng.randint(0, 15)
        addr = base + rng.randrange(span)
    return addr, len_m1, size, burst
