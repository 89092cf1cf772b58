"""Traffic: burst items built from address patterns, and the sequence that plays them."""

import cocotb
from pyuvm import uvm_sequence

from env.axi_agent import BurstItem
from model.burst import FIXED, INCR, WRAP, Ax, beats, slverr

FULL_STROBE = (1 << 32) - 1


def write_item(rng, ax, strobe_density=1.0, w_lead=0):
    """A write burst with random data; each beat strobes its lanes, or a random part of
    them when `strobe_density` is below one."""
    data_beats = []
    if slverr(ax):
        lane_masks = [FULL_STROBE] * ax.beats
    else:
        lane_masks = [beat.lane_mask for beat in beats(ax)]
    for lane_mask in lane_masks:
        data = rng.getrandbits(256)
        strobe = lane_mask
        if strobe_density < 1.0:
            strobe &= sum(1 << lane for lane in range(32) if rng.random() < strobe_density)
        data_beats.append((data, strobe))
    return BurstItem("write", write=True, ax=ax, beats=data_beats, w_lead=w_lead)


def read_item(ax):
    return BurstItem("read", write=False, ax=ax)


def piece_ax(address, burst_id=0, qos=0):
    """A 64-byte aligned full-width INCR burst of two beats: one piece."""
    return Ax(id=burst_id, addr=address, len=1, size=5, burst=INCR, qos=qos)


class Traffic:
    """Builds random bursts over a list of 64-byte blocks."""

    def __init__(self, rng, blocks, ids=4, read_share=0.5, sizes=(5,), lengths=(1, 2, 4),
                 bursts=(INCR,), strobe_density=1.0, w_lead_share=0.0, qos=(0,)):
        self.rng = rng
        self.blocks = list(blocks)
        self.ids = ids
        self.read_share = read_share
        self.sizes = sizes
        self.lengths = lengths
        self.bursts = bursts
        self.strobe_density = strobe_density
        self.w_lead_share = w_lead_share
        self.qos = qos

    def ax(self):
        rng = self.rng
        size = rng.choice(self.sizes)
        burst = rng.choice(self.bursts)
        number_bytes = 1 << size
        if burst == WRAP:
            count = rng.choice((2, 4, 8, 16))
        elif burst == FIXED:
            count = rng.choice([n for n in self.lengths if n <= 16] or [1])
        else:
            count = rng.choice(self.lengths)
        block = rng.choice(self.blocks)
        if burst == INCR:
            # any start byte, kept inside the 4 KB page
            address = block + rng.randrange(64)
            span = count * number_bytes
            if ((address & ~(number_bytes - 1)) & 0xFFF) + span > 0x1000:
                address = (block & ~0xFFF) + 0x1000 - span
        else:
            address = block + rng.randrange(0, 64, number_bytes)
        return Ax(id=rng.randrange(self.ids), addr=address, len=count - 1, size=size,
                  burst=burst, qos=rng.choice(self.qos))

    def item(self):
        ax = self.ax()
        if self.rng.random() < self.read_share:
            return read_item(ax)
        lead = self.rng.randint(1, 6) if self.rng.random() < self.w_lead_share else 0
        return write_item(self.rng, ax, self.strobe_density, lead)

    def items(self, count):
        return [self.item() for _ in range(count)]


class ItemSequence(uvm_sequence):
    """Plays a list of burst items on one port, optionally waiting for each to finish."""

    def __init__(self, name, items, wait_each=False):
        super().__init__(name)
        self.items = items
        self.wait_each = wait_each

    async def body(self):
        for item in self.items:
            await self.start_item(item)
            await self.finish_item(item)
            if self.wait_each:
                await item.done.wait()


class _Played:
    """Iterates over items and keeps the ones handed out, so they can be waited for."""

    def __init__(self, items):
        self.items = iter(items)
        self.played = []

    def __iter__(self):
        for item in self.items:
            self.played.append(item)
            yield item


async def play(env, per_port, wait_each=False):
    """Play items (lists or generators) on several ports at once and wait until every item
    has finished."""
    tasks = []
    played = []
    for port, items in per_port.items():
        source = _Played(items)
        played.append(source)
        sequence = ItemSequence(f"traffic{port}", source, wait_each)
        tasks.append(cocotb.start_soon(sequence.start(env.agent(port).sequencer)))
    for task in tasks:
        await task
    for source in played:
        for item in source.played:
            await item.done.wait()
