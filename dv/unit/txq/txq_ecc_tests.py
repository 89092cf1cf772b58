"""Directed cases of ydm_txq with inline ECC on: check-pending writes and the gathered check WR."""

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

from txq_model import FULL, INS_REQ, SCHED_CFG, make_addr, pack

BANK, ROW = 3, 5
# pieces 0, 1 and 2 of one ECC group, and a piece of the next group in the same row
A0 = make_addr(BANK, ROW, 8)
A1 = make_addr(BANK, ROW, 9)
A2 = make_addr(BANK, ROW, 10)
B0 = make_addr(BANK, ROW, 16)


def bit(word, index):
    return (int(word) >> index) & 1


class Driver:
    """Drives one insertion and one write pick per cycle and reads the queue state."""

    def __init__(self, dut):
        self.dut = dut
        self.depth = len(dut.wr_valid_o)
        self.addr_w = 28
        self.ptag = 0

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
        dut.rst_ni.value = 0
        dut.sched_cfg_i.value = pack(SCHED_CFG, age_cap=4000)
        dut.ecc_en_i.value = 1
        dut.ecc_wr_ready_i.value = 1
        for name in ("ins_valid_i", "ins_i", "bank_open_i", "bank_row_i", "slot_i",
                     "rd_pick_valid_i", "rd_pick_idx_i", "wr_pick_valid_i", "wr_pick_idx_i",
                     "fwd_done_i", "fwd_done_slot_i"):
            getattr(dut, name).value = 0
        dut.fwd_req_ready_i.value = 1
        for _ in range(3):
            await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        await FallingEdge(dut.clk_i)

    def insert(self, is_write, addr):
        self.ptag = (self.ptag + 1) % 64
        self.dut.ins_valid_i.value = 1
        self.dut.ins_i.value = pack(INS_REQ, is_write=int(is_write), addr=addr, mask=FULL,
                                    ptag=self.ptag, line=self.ptag)

    def pick_write(self, index):
        self.dut.wr_pick_valid_i.value = 1
        self.dut.wr_pick_idx_i.value = index

    def finish_forward(self, index):
        self.dut.fwd_done_i.value = 1
        self.dut.fwd_done_slot_i.value = index

    async def cycle(self):
        """Let the driven inputs take effect at the next edge, then clear them."""
        await FallingEdge(self.dut.clk_i)
        for name in ("ins_valid_i", "wr_pick_valid_i", "fwd_done_i"):
            getattr(self.dut, name).value = 0

    def write_index(self, addr):
        valid = int(self.dut.wr_valid_o.value)
        addrs = int(self.dut.wr_addr_o.value)
        mask = (1 << self.addr_w) - 1
        found = [i for i in range(self.depth)
                 if (valid >> i) & 1 and (addrs >> (i * self.addr_w)) & mask == addr]
        assert len(found) == 1, f"{len(found)} queued writes to {addr:#x}"
        return found[0]

    def writes_to(self, addr):
        valid = int(self.dut.wr_valid_o.value)
        addrs = int(self.dut.wr_addr_o.value)
        mask = (1 << self.addr_w) - 1
        return [i for i in range(self.depth)
                if (valid >> i) & 1 and (addrs >> (i * self.addr_w)) & mask == addr]

    def read_indices(self):
        valid = int(self.dut.rd_valid_o.value)
        return [i for i in range(len(self.dut.rd_valid_o)) if (valid >> i) & 1]


async def settle(driver, cycles=3):
    for _ in range(cycles):
        await driver.cycle()


@cocotb.test()
async def dr25_reads_and_write_meet_check_wr(dut):
    """W0 and W1 of one group have issued their data WRs. A read of W1's piece reaches
    insertion stage 2 in the cycle in which the check WR through W0 is picked, a write to W1's
    piece and a read of W0's piece follow. The pinned W1 stays queued and check-pending, its
    slot is not reused before its forward completes, the write chains behind W1, and the read
    of W0's piece enters as a clean read once W0 is gone. W1 and then the new write each issue
    their own check WR."""
    drv = Driver(dut)
    await drv.start()

    # two whole-piece writes of one group, and their data WRs
    drv.insert(True, A0)
    await drv.cycle()
    drv.insert(True, A1)
    await drv.cycle()
    await settle(drv)
    w0, w1 = drv.write_index(A0), drv.write_index(A1)
    for index in (w0, w1):
        drv.pick_write(index)
        await drv.cycle()
        await drv.cycle()
    await ReadOnly()
    assert bit(dut.wr_check_o.value, w0) and bit(dut.wr_check_o.value, w1), \
        "a write left the queue or did not become check-pending after its data WR"
    assert int(dut.wr_count_o.value) == 2
    await FallingEdge(dut.clk_i)

    # R1 of W1's piece enters stage 1
    drv.insert(False, A1)
    await drv.cycle()
    # R1 in stage 2 with the check WR through W0, W3 to W1's piece in stage 1
    drv.pick_write(w0)
    drv.insert(True, A1)
    await ReadOnly()
    assert int(dut.fwd_req_valid_o.value) == 1, "the read of W1's piece was not forwarded"
    assert int(dut.fwd_req_slot_o.value) == w1, "the forward does not read W1's slot"
    await drv.cycle()
    # W3 in stage 2, R2 of W0's piece in stage 1
    drv.insert(False, A0)
    await ReadOnly()
    assert int(dut.wr_gather_o.value) == 1 << w0, \
        f"the check WR carried {int(dut.wr_gather_o.value):#x}, not W0 alone"
    assert not bit(dut.wr_valid_o.value, w0), "W0 is still queued after its check WR"
    assert bit(dut.wr_valid_o.value, w1) and bit(dut.wr_check_o.value, w1), \
        "the pinned W1 left the queue with the check WR through W0"
    await drv.cycle()
    await settle(drv, 2)
    await ReadOnly()
    w3 = [i for i in drv.writes_to(A1) if i != w1]
    assert len(w3) == 1, "the write to W1's piece did not make its own entry"
    w3 = w3[0]
    assert not bit(dut.wr_ready_o.value, w3), "the write to W1's piece does not wait for W1"
    reads = drv.read_indices()
    assert len(reads) == 1, f"{len(reads)} read entries, expected R2 only"
    assert bit(dut.rd_ready_o.value, reads[0]), "R2 is held on a write that has gone"
    assert not bit(dut.wr_ready_o.value, w1), "W1 is ready while its forward is pending"
    await FallingEdge(dut.clk_i)

    # the forward completes, W1 issues its own check WR, then W3 its two WRs
    drv.finish_forward(w1)
    await drv.cycle()
    await drv.cycle()
    await ReadOnly()
    assert bit(dut.wr_ready_o.value, w1), "W1 is not ready after its forward"
    await FallingEdge(dut.clk_i)
    drv.pick_write(w1)
    await drv.cycle()
    await ReadOnly()
    assert int(dut.wr_gather_o.value) == 1 << w1, "W1's check WR carried another write"
    await FallingEdge(dut.clk_i)
    await drv.cycle()
    await ReadOnly()
    assert bit(dut.wr_ready_o.value, w3) and not bit(dut.wr_check_o.value, w3), \
        "W3 is not ready for its data WR once W1 has gone"
    await FallingEdge(dut.clk_i)
    drv.pick_write(w3)
    await drv.cycle()
    await drv.cycle()
    await ReadOnly()
    assert bit(dut.wr_check_o.value, w3) and bit(dut.wr_ready_o.value, w3)
    await FallingEdge(dut.clk_i)
    drv.pick_write(w3)
    await drv.cycle()
    await drv.cycle()
    await ReadOnly()
    assert int(dut.wr_count_o.value) == 0 and int(dut.wr_valid_o.value) == 0


@cocotb.test()
async def left_out_write_goes_with_next_check_wr(dut):
    """W1 is left out of the check WR through W0 because a read pins it in that cycle. A second
    read of W1's piece is then not forwarded but held, and it reaches insertion stage 2 in the
    cycle of the check WR through W2 of the same group. That check WR carries W1 all the same,
    and the held read is released a cycle later. W1's slot stays taken until the first
    forward ends."""
    drv = Driver(dut)
    await drv.start()

    # two whole-piece writes of one group, and their data WRs
    drv.insert(True, A0)
    await drv.cycle()
    drv.insert(True, A1)
    await drv.cycle()
    await settle(drv)
    w0, w1 = drv.write_index(A0), drv.write_index(A1)
    for index in (w0, w1):
        drv.pick_write(index)
        await drv.cycle()
        await drv.cycle()

    # R1 pins W1 in the cycle of the check WR through W0
    drv.insert(False, A1)
    await drv.cycle()
    drv.pick_write(w0)
    await ReadOnly()
    assert int(dut.fwd_req_valid_o.value) == 1 and int(dut.fwd_req_slot_o.value) == w1, \
        "the read of W1's piece was not forwarded from W1"
    await drv.cycle()
    await ReadOnly()
    assert int(dut.wr_gather_o.value) == 1 << w0, \
        f"the check WR carried {int(dut.wr_gather_o.value):#x}, not W0 alone"
    await FallingEdge(dut.clk_i)

    # a third write of the group issues its data WR
    drv.insert(True, A2)
    await drv.cycle()
    await settle(drv)
    w2 = drv.write_index(A2)
    drv.pick_write(w2)
    await drv.cycle()
    await drv.cycle()
    await ReadOnly()
    assert bit(dut.wr_check_o.value, w1) and bit(dut.wr_check_o.value, w2)
    assert bit(dut.wr_ready_o.value, w2), "W2 is not ready for its check WR"
    await FallingEdge(dut.clk_i)

    # R2 of W1's piece in stage 2 with the check WR through W2
    drv.insert(False, A1)
    await drv.cycle()
    drv.pick_write(w2)
    await ReadOnly()
    assert int(dut.fwd_req_valid_o.value) == 0, "the left-out W1 took a second forward"
    await drv.cycle()
    await ReadOnly()
    assert int(dut.wr_gather_o.value) == (1 << w1) | (1 << w2), \
        f"the check WR carried {int(dut.wr_gather_o.value):#x}, not W1 and W2"
    assert int(dut.wr_valid_o.value) == 0, "a write is still queued after the check WR"
    reads = drv.read_indices()
    assert len(reads) == 1, f"{len(reads)} read entries, expected R2 held"
    assert not bit(dut.rd_ready_o.value, reads[0]), "R2 entered clean while W1 was queued"
    await FallingEdge(dut.clk_i)
    await drv.cycle()
    await ReadOnly()
    assert bit(dut.rd_ready_o.value, reads[0]), "R2 is still held on the carried W1"
    assert int(dut.wr_count_o.value) == 1, "W1's slot is not counted while R1's copy is in flight"
    await FallingEdge(dut.clk_i)

    # the first forward ends and W1's slot is free
    drv.finish_forward(w1)
    await drv.cycle()
    await settle(drv, 2)
    await ReadOnly()
    assert int(dut.wr_count_o.value) == 0


@cocotb.test()
async def check_wr_carries_write_with_forward_in_flight(dut):
    """W0 and W1 of one group have issued their data WRs and a read of W1's piece is forwarded
    from W1. The check WR through W0, chosen while the forward copy is still in flight and no
    piece is in insertion, carries W1 too. W1's slot is counted and not handed out until the
    copy ends, and is handed out again after it."""
    drv = Driver(dut)
    await drv.start()

    # two whole-piece writes of one group, and their data WRs
    drv.insert(True, A0)
    await drv.cycle()
    drv.insert(True, A1)
    await drv.cycle()
    await settle(drv)
    w0, w1 = drv.write_index(A0), drv.write_index(A1)
    for index in (w0, w1):
        drv.pick_write(index)
        await drv.cycle()
        await drv.cycle()
    await settle(drv)

    # a read of W1's piece pins W1 for its forward
    drv.insert(False, A1)
    await drv.cycle()
    await ReadOnly()
    assert int(dut.fwd_req_valid_o.value) == 1 and int(dut.fwd_req_slot_o.value) == w1, \
        "the read of W1's piece was not forwarded from W1"
    await FallingEdge(dut.clk_i)
    await settle(drv)
    await ReadOnly()
    assert not drv.read_indices(), "the forwarded read made a queue entry"
    assert not bit(dut.wr_ready_o.value, w1), "W1 is ready while its forward is pending"
    assert bit(dut.wr_ready_o.value, w0), "W0 is not ready for its check WR"
    await FallingEdge(dut.clk_i)

    # the check WR through W0 with the copy from W1 still in flight
    drv.pick_write(w0)
    await drv.cycle()
    await ReadOnly()
    assert int(dut.wr_gather_o.value) == (1 << w0) | (1 << w1), \
        f"the check WR carried {int(dut.wr_gather_o.value):#x}, not W0 and W1"
    assert int(dut.wr_valid_o.value) == 0, "a write is still queued after the check WR"
    await FallingEdge(dut.clk_i)
    await settle(drv, 2)
    await ReadOnly()
    assert int(dut.wr_count_o.value) == 1, "W1's slot is not counted while its copy is in flight"
    await FallingEdge(dut.clk_i)

    # new writes to other pieces take other slots until the copy ends
    taken = []
    for addr in (A2, B0):
        drv.insert(True, addr)
        await drv.cycle()
        await settle(drv)
        await ReadOnly()
        taken.append(drv.write_index(addr))
        await FallingEdge(dut.clk_i)
    assert w1 not in taken, "W1's slot was handed out while a forward copied from it"
    drv.finish_forward(w1)
    await drv.cycle()
    await settle(drv, 2)
    await ReadOnly()
    assert int(dut.wr_count_o.value) == 2, "W1's slot is still counted after its copy"
    await FallingEdge(dut.clk_i)
    drv.insert(True, A0)
    await drv.cycle()
    await settle(drv)
    await ReadOnly()
    assert drv.write_index(A0) == w1, "W1's slot was not handed out again after its copy"


@cocotb.test()
async def check_wr_waits_for_group(dut):
    """A check-pending write waits while another write of its group can issue its data WR,
    and one check WR then carries both. A write of another group does not hold it back."""
    drv = Driver(dut)
    await drv.start()
    for addr in (A0, A2, B0):
        drv.insert(True, addr)
        await drv.cycle()
    await settle(drv)
    w0, w2, other = drv.write_index(A0), drv.write_index(A2), drv.write_index(B0)
    drv.pick_write(w0)
    await drv.cycle()
    await drv.cycle()
    await ReadOnly()
    assert bit(dut.wr_check_o.value, w0)
    assert not bit(dut.wr_ready_o.value, w0), "W0's check WR does not wait for W2's data WR"
    await FallingEdge(dut.clk_i)
    drv.pick_write(w2)
    await drv.cycle()
    await drv.cycle()
    await ReadOnly()
    assert bit(dut.wr_ready_o.value, w0) and bit(dut.wr_ready_o.value, w2)
    assert bit(dut.wr_ready_o.value, other) and not bit(dut.wr_check_o.value, other)
    await FallingEdge(dut.clk_i)
    drv.pick_write(w2)
    await drv.cycle()
    await ReadOnly()
    assert int(dut.wr_gather_o.value) == (1 << w0) | (1 << w2), \
        "one check WR did not carry both writes of the group"
    assert int(dut.wr_valid_o.value) == 1 << other
    await FallingEdge(dut.clk_i)
    await settle(drv, 2)
    await ReadOnly()
    assert int(dut.wr_count_o.value) == 1

    # no check WR while the payload FIFO is short of room
    await FallingEdge(dut.clk_i)
    drv.pick_write(other)
    await drv.cycle()
    dut.ecc_wr_ready_i.value = 0
    await drv.cycle()
    await ReadOnly()
    assert bit(dut.wr_check_o.value, other) and not bit(dut.wr_ready_o.value, other)
    await FallingEdge(dut.clk_i)
    dut.ecc_wr_ready_i.value = 1
    await ReadOnly()
    assert bit(dut.wr_ready_o.value, other)


@cocotb.test()
async def dr27_urgent_check_wr_does_not_wait(dut):
    """W has issued its data WR and becomes urgent by age while a younger write W' of its
    group is ready for its data WR. W's check WR waits for W' only until W is urgent, and then
    carries W alone."""
    drv = Driver(dut)
    await drv.start()
    age_cap = 24
    dut.sched_cfg_i.value = pack(SCHED_CFG, age_cap=age_cap)
    drv.insert(True, A0)
    await drv.cycle()
    await settle(drv)
    w = drv.write_index(A0)
    drv.pick_write(w)
    await drv.cycle()
    drv.insert(True, A2)
    await drv.cycle()
    await settle(drv)
    young = drv.write_index(A2)
    waited = 0
    urgent_for = 0
    while True:
        await ReadOnly()
        urgent = int(dut.wr_urgent_o.value)
        ready = int(dut.wr_ready_o.value)
        assert (ready >> young) & 1 and not (urgent >> young) & 1, \
            "W' is not a ready, non-urgent write"
        if (ready >> w) & 1:
            break
        urgent_for += (urgent >> w) & 1
        assert urgent_for < 2, "the urgent W still waits for W'"
        assert waited < 4 * age_cap, "W never became ready"
        waited += 1
        await FallingEdge(dut.clk_i)
    assert (urgent >> w) & 1, "W's check WR did not wait for W' before W was urgent"
    await FallingEdge(dut.clk_i)
    drv.pick_write(w)
    await drv.cycle()
    await ReadOnly()
    assert int(dut.wr_gather_o.value) == 1 << w, "W's check WR carried the unissued W'"
    assert (int(dut.wr_valid_o.value) >> young) & 1
