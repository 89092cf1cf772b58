"""Directed cases of ydm_txq with inline ECC on: fills of writes that write a word in part."""

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from txq_ecc_tests import A0, Driver, bit, settle
from txq_model import FULL, INS_REQ, OWNER, OWNER_W, SEQ_W, pack, unpack

RESERVE_LINE = 61
WORD = 3


def partial_mask():
    """Every word whole except word 3, of which bytes 0 and 1 are written."""
    mask = FULL & ~(0xFF << (8 * WORD))
    return mask | (0x03 << (8 * WORD))


def fill_need(mask):
    """The bytes of the partly written words that the write leaves."""
    need = 0
    for w in range(8):
        byte_mask = (mask >> (8 * w)) & 0xFF
        if 0 < byte_mask < 0xFF:
            need |= (0xFF & ~byte_mask) << (8 * w)
    return need


class FillDriver(Driver):
    async def start(self):
        dut = self.dut
        for name in ("fill_ins", "fill_need", "fill_done", "fill_done_slot"):
            getattr(dut, name).value = 0
        await super().start()

    def insert_partial(self, addr, mask):
        self.dut.ins_valid_i.value = 1
        self.dut.ins_i.value = pack(INS_REQ, is_write=1, addr=addr, mask=mask,
                                    line=RESERVE_LINE)
        self.dut.fill_ins.value = 1
        self.dut.fill_need.value = fill_need(mask)

    def insert_read(self, addr, need):
        self.ptag = (self.ptag + 1) % 64
        self.dut.ins_valid_i.value = 1
        self.dut.ins_i.value = pack(INS_REQ, is_write=0, addr=addr, mask=need, ptag=self.ptag,
                                    line=self.ptag)

    def merge_done(self, index):
        self.dut.fill_done.value = 1
        self.dut.fill_done_slot.value = index

    async def cycle(self):
        await super().cycle()
        for name in ("fill_ins", "fill_done"):
            getattr(self.dut, name).value = 0

    def owner(self, index):
        return unpack(OWNER, (int(self.dut.rd_owner_o.value) >> (OWNER_W * index))
                      & ((1 << OWNER_W) - 1))

    def seq(self, name, index):
        return (int(getattr(self.dut, name).value) >> (SEQ_W * index)) & ((1 << SEQ_W) - 1)


@cocotb.test()
async def fill_from_device(dut):
    """A partial write makes a fill read, with the reserve line and the write's slot as its
    owner and the sequence number before the write's, and the write stays unready until its
    merge is done."""
    drv = FillDriver(dut)
    await drv.start()
    drv.insert_partial(A0, partial_mask())
    await drv.cycle()
    await settle(drv)
    await ReadOnly()
    write = drv.write_index(A0)
    reads = drv.read_indices()
    assert len(reads) == 1, f"{len(reads)} read entries for one fill"
    fill = reads[0]
    assert bit(dut.rd_fill_o.value, fill), "the fill entry is not marked"
    owner = drv.owner(fill)
    assert owner["line"] == RESERVE_LINE and owner["ptag"] == write, f"fill owner {owner}"
    assert drv.seq("wr_seq_o", write) == (drv.seq("rd_seq_o", fill) + 1) % (1 << SEQ_W)
    assert not bit(dut.wr_ready_o.value, write), "a write waiting for its fill is ready"
    assert int(dut.fwd_req_valid_o.value) == 0
    await FallingEdge(dut.clk_i)

    drv.merge_done(write)
    await drv.cycle()
    await settle(drv, 2)
    await ReadOnly()
    assert bit(dut.wr_ready_o.value, write), "the write is not ready after its merge"


@cocotb.test()
async def fill_forwarded(dut):
    """A partial write behind a queued whole write to its piece gets its fill as a forward
    from that write, which names the reserve line, the new write's slot and the partly
    written words. No read entry is made."""
    drv = FillDriver(dut)
    await drv.start()
    drv.insert(True, A0)
    await drv.cycle()
    await settle(drv)
    first = drv.write_index(A0)

    drv.insert_partial(A0, partial_mask())
    await drv.cycle()
    await ReadOnly()
    assert int(dut.fwd_req_valid_o.value) == 1, "the fill was not forwarded"
    assert int(dut.fwd_req_slot_o.value) == first
    owner = unpack(OWNER, int(dut.fwd_req_owner_o.value))
    assert int(dut.fwd_req_need_o.value) == 1 << WORD, \
        f"forward need {int(dut.fwd_req_need_o.value):02x}"
    slot = int(dut.wb_slot_o.value)
    assert owner["line"] == RESERVE_LINE and owner["ptag"] == slot, f"forward owner {owner}"
    await FallingEdge(dut.clk_i)
    await settle(drv)
    await ReadOnly()
    assert drv.read_indices() == [], "a forwarded fill made a read entry"
    assert sorted(drv.writes_to(A0)) == sorted([first, slot])
    assert not bit(dut.wr_ready_o.value, slot)


@cocotb.test()
async def fill_pending_refuses(dut):
    """A read covered by a write that waits for its fill is held instead of forwarded, and a
    whole write to the piece chains behind it instead of merging."""
    drv = FillDriver(dut)
    await drv.start()
    drv.insert_partial(A0, partial_mask())
    await drv.cycle()
    await settle(drv)
    write = drv.write_index(A0)
    fills = drv.read_indices()

    drv.insert_read(A0, 0xFF)
    await drv.cycle()
    await ReadOnly()
    assert int(dut.fwd_req_valid_o.value) == 0, "a read was forwarded from a fill-pending write"
    await FallingEdge(dut.clk_i)
    await settle(drv)
    assert len(drv.read_indices()) == len(fills) + 1, "the read did not enter the queue"

    drv.insert(True, A0)
    await drv.cycle()
    await settle(drv)
    await ReadOnly()
    assert len(drv.writes_to(A0)) == 2, "a whole write merged into a fill-pending write"
    assert write in drv.writes_to(A0)


async def filled_write(drv):
    """Queue a partial write to A0 whose fill is forwarded from a whole write ahead of it, and
    let that whole write issue both its WRs. Returns the partial write's slot, alone in the
    queues with its merge not yet done."""
    dut = drv.dut
    drv.insert(True, A0)
    await drv.cycle()
    await settle(drv)
    first = drv.write_index(A0)

    drv.insert_partial(A0, partial_mask())
    await drv.cycle()
    await ReadOnly()
    assert int(dut.fwd_req_valid_o.value) == 1, "the fill was not forwarded"
    write = int(dut.wb_slot_o.value)
    await FallingEdge(dut.clk_i)
    drv.finish_forward(first)
    await drv.cycle()
    await settle(drv)

    for _ in range(2):
        drv.pick_write(first)
        await drv.cycle()
        await settle(drv)
    await ReadOnly()
    assert drv.writes_to(A0) == [write], f"writes to the piece {drv.writes_to(A0)}"
    assert drv.read_indices() == [], "a forwarded fill made a read entry"
    assert not bit(dut.wr_ready_o.value, write), "a write waiting for its fill is ready"
    await FallingEdge(dut.clk_i)
    return write


async def check_chained(drv, write):
    """The whole write to A0 made its own entry behind the partial write."""
    dut = drv.dut
    await settle(drv)
    await ReadOnly()
    writes = drv.writes_to(A0)
    assert len(writes) == 2 and write in writes, \
        f"writes to the piece {writes}, the whole write merged into the partial write {write}"
    newer = [index for index in writes if index != write][0]
    assert bit(dut.wr_ready_o.value, write), "the partial write is not ready after its merge"
    assert not bit(dut.wr_ready_o.value, newer), "the whole write does not wait for the first"
    await FallingEdge(dut.clk_i)


@cocotb.test()
async def whole_write_as_fill_ends(dut):
    """A whole write to the piece of a partial write reaches insertion stage 1 in the cycle in
    which the partial write's merge is done. It makes a new entry behind the partial write."""
    drv = FillDriver(dut)
    await drv.start()
    write = await filled_write(drv)

    drv.merge_done(write)
    drv.insert(True, A0)
    await drv.cycle()
    await ReadOnly()
    assert int(dut.wb_merge_o.value) == 0, "the whole write merged into the partial write"
    await FallingEdge(dut.clk_i)
    await check_chained(drv, write)


@cocotb.test()
async def whole_write_after_fill(dut):
    """A whole write to the piece of a partial write whose merge is done, and whose data WR has
    not issued, still makes a new entry behind it."""
    drv = FillDriver(dut)
    await drv.start()
    write = await filled_write(drv)

    drv.merge_done(write)
    await drv.cycle()
    await settle(drv)
    drv.insert(True, A0)
    await drv.cycle()
    await check_chained(drv, write)


@cocotb.test()
async def read_as_fill_ends(dut):
    """A read of bytes that a partial write writes reaches insertion stage 1 in the cycle in
    which that write's merge is done. It is forwarded from the write or held on it, once."""
    drv = FillDriver(dut)
    await drv.start()
    write = await filled_write(drv)

    drv.merge_done(write)
    drv.insert_read(A0, 0xFF)
    await drv.cycle()
    await ReadOnly()
    forwarded = int(dut.fwd_req_valid_o.value) == 1
    if forwarded:
        assert int(dut.fwd_req_slot_o.value) == write
    await FallingEdge(dut.clk_i)
    await settle(drv)
    await ReadOnly()
    reads = drv.read_indices()
    assert len(reads) == (0 if forwarded else 1), \
        f"forwarded {forwarded} with {len(reads)} queued reads"
    assert drv.writes_to(A0) == [write]
