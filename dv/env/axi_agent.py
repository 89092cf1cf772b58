"""AXI agent per port: cocotbext-axi master driving exact bursts, with random backpressure."""

import logging
from collections import deque
from typing import NamedTuple

import cocotb
from cocotb.triggers import Event, RisingEdge
from cocotbext.axi import AxiBus, AxiMaster, AxiMasterRead, AxiMasterWrite
from cocotbext.axi.address_space import Region
from cocotbext.axi.axi_master import AxiReadRespCmd, AxiWriteRespCmd
from pyuvm import uvm_component, uvm_driver, uvm_sequence_item, uvm_sequencer

from model.burst import Ax


class BurstItem(uvm_sequence_item):
    """One AXI burst: `ax` plus, for writes, the W beats as (data, strb) pairs.

    `w_lead` > 0 presents the W beats that many cycles before the AW.
    """

    def __init__(self, name="burst", write=False, ax=None, beats=None, w_lead=0):
        super().__init__(name)
        self.write = write
        self.ax = ax
        self.beats = beats or []
        self.w_lead = w_lead
        self.done = Event()
        self.response = None

    def __str__(self):
        return f"{'write' if self.write else 'read'} {self.ax}"


class _RawWrite(NamedTuple):
    ax: Ax
    beats: list
    w_lead: int
    event: Event


class _RawRead(NamedTuple):
    ax: Ax
    event: Event


def _fill(channel, ax, prefix):
    for name in ("id", "addr", "len", "size", "burst", "lock", "cache", "prot", "qos"):
        setattr(channel, prefix + name, getattr(ax, name))


class BurstMasterWrite(AxiMasterWrite):
    """Write side of AxiMaster that sends each burst exactly as given (WRAP, FIXED, narrow
    lanes and reserved encodings included), so the stock splitter never reshapes it.

    W beats go out through their own queue in AW order, so W may lead AW without the AW
    waiting on WREADY."""

    def __init__(self, *args, **kwargs):
        self._w_queue = deque()
        self._w_ready = Event()
        self._w_task = None
        super().__init__(*args, **kwargs)

    async def write_burst(self, ax, beats, w_lead=0):
        event = Event()
        self.in_flight_operations += 1
        self._idle.clear()
        await self.write_command_queue.put(_RawWrite(ax, list(beats), w_lead, event))
        await event.wait()
        return event.data

    def _handle_reset(self, state):
        if state:
            if self._w_task is not None:
                self._w_task.cancel()
                self._w_task = None
            self._w_queue.clear()
        super()._handle_reset(state)
        if not state and self._w_task is None:
            self._w_task = cocotb.start_soon(self._send_w())

    async def _send_w(self):
        while True:
            while not self._w_queue:
                self._w_ready.clear()
                await self._w_ready.wait()
            beats = self._w_queue.popleft()
            for index, (data, strb) in enumerate(beats):
                w = self.w_channel._transaction_obj()
                w.wdata = data
                w.wstrb = strb
                w.wlast = index == len(beats) - 1
                await self.w_channel.send(w)

    async def _process_write(self):
        while True:
            cmd = await self.write_command_queue.get()
            self.current_write_command = cmd
            ax = cmd.ax
            self._w_queue.append(cmd.beats)
            self._w_ready.set()
            for _ in range(cmd.w_lead):
                await RisingEdge(self.clock)
            aw = self.aw_channel._transaction_obj()
            _fill(aw, ax, "aw")
            self.active_id[ax.id] += 1
            await self.aw_channel.send(aw)
            self.tag_context_manager.start_cmd(ax.id, AxiWriteRespCmd(
                ax.addr, ax.beats << min(ax.size, 5), ax.size, ax.beats, ax.prot, [ax.beats],
                cmd.event))
            self.current_write_command = None


class BurstMasterRead(AxiMasterRead):
    """Read side of AxiMaster that sends each AR exactly as given."""

    async def read_burst(self, ax):
        event = Event()
        self.in_flight_operations += 1
        self._idle.clear()
        await self.read_command_queue.put(_RawRead(ax, event))
        await event.wait()
        return event.data

    async def _process_read(self):
        while True:
            cmd = await self.read_command_queue.get()
            self.current_read_command = cmd
            ax = cmd.ax
            ar = self.ar_channel._transaction_obj()
            _fill(ar, ax, "ar")
            self.active_id[ax.id] += 1
            await self.ar_channel.send(ar)
            self.tag_context_manager.start_cmd(ax.id, AxiReadRespCmd(
                ax.addr, ax.beats << min(ax.size, 5), min(ax.size, 5), ax.beats, ax.prot,
                [ax.beats], cmd.event))
            self.current_read_command = None


class BurstMaster(AxiMaster):
    def __init__(self, bus, clock, reset=None, reset_active_level=True):
        self.write_if = BurstMasterWrite(bus.write, clock, reset, reset_active_level)
        self.read_if = BurstMasterRead(bus.read, clock, reset, reset_active_level)
        Region.__init__(self, max(self.write_if.size, self.read_if.size))

    async def write_burst(self, ax, beats, w_lead=0):
        return await self.write_if.write_burst(ax, beats, w_lead)

    async def read_burst(self, ax):
        return await self.read_if.read_burst(ax)


def pauses(rng, probability, longest=4):
    """Endless pause pattern: a gap of 1 to `longest` cycles starts with `probability`."""
    while True:
        if probability and rng.random() < probability:
            for _ in range(rng.randint(1, longest)):
                yield True
        yield False


class AxiDriver(uvm_driver):
    """Takes burst items and starts them on the port's master without waiting, so many
    bursts are in flight. `limit` caps bursts outstanding per direction."""

    def build_phase(self):
        self.master = None
        self.limit = 32
        self.outstanding = {True: 0, False: 0}
        self.slots = {True: Event(), False: Event()}

    async def run_phase(self):
        while True:
            item = await self.seq_item_port.get_next_item()
            while self.outstanding[item.write] >= self.limit:
                self.slots[item.write].clear()
                await self.slots[item.write].wait()
            self.outstanding[item.write] += 1
            cocotb.start_soon(self._run(item))
            self.seq_item_port.item_done()

    async def _run(self, item):
        if item.write:
            item.response = await self.master.write_burst(item.ax, item.beats, item.w_lead)
        else:
            item.response = await self.master.read_burst(item.ax)
        self.outstanding[item.write] -= 1
        self.slots[item.write].set()
        item.done.set()

    def flush(self):
        """Forget bursts dropped by a reset."""
        self.outstanding = {True: 0, False: 0}
        for event in self.slots.values():
            event.set()


class AxiAgent(uvm_component):
    """Master, sequencer and driver of one port."""

    def __init__(self, name, parent, port):
        super().__init__(name, parent)
        self.port = port

    def build_phase(self):
        self.sequencer = uvm_sequencer("sequencer", self)
        self.driver = AxiDriver("driver", self)

    def connect_phase(self):
        self.driver.seq_item_port.connect(self.sequencer.seq_item_export)

    def attach(self, dut, clock, reset, rng):
        logging.getLogger(f"cocotb.{dut._name}.s{self.port}_axi").setLevel(logging.WARNING)
        bus = AxiBus.from_prefix(dut, f"s{self.port}_axi")
        self.master = BurstMaster(bus, clock, reset, reset_active_level=False)
        self.driver.master = self.master
        # RREADY and BREADY drop only when a test asks for backpressure
        for name in ("r", "b"):
            self._channel(name).queue_occupancy_limit = 4096
        self.rng = rng

    def _channel(self, name):
        side = self.master.write_if if name in ("aw", "w", "b") else self.master.read_if
        return getattr(side, f"{name}_channel")

    def backpressure(self, rready=0.0, bready=0.0, wgap=0.0, longest=4):
        """Random RREADY and BREADY low cycles and random gaps in W valid."""
        for name, probability in (("r", rready), ("b", bready), ("w", wgap)):
            channel = self._channel(name)
            if probability:
                channel.set_pause_generator(pauses(self.rng, probability, longest))
            else:
                channel.clear_pause_generator()

    def stall(self, name, stalled):
        """Hold RREADY (name "r") or BREADY ("b") low until released."""
        channel = self._channel(name)
        channel.clear_pause_generator()
        channel.pause = stalled

    def idle(self):
        return self.master.idle()

    async def write(self, ax, beats, w_lead=0):
        return await self.master.write_burst(ax, beats, w_lead)

    async def read(self, ax):
        return await self.master.read_burst(ax)
