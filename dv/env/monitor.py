"""Passive monitors of the AXI ports, sampled once a cycle at the falling clock edge."""

from typing import NamedTuple

from pyuvm import uvm_analysis_port, uvm_component

from model.burst import Ax

# packed struct layouts of ydm_pkg, first member most significant
AX_FIELDS = [("id", 8), ("addr", 40), ("len", 8), ("size", 3), ("burst", 2), ("lock", 1),
             ("cache", 4), ("prot", 3), ("qos", 4)]
W_FIELDS = [("data", 256), ("strb", 32), ("last", 1)]
B_FIELDS = [("id", 8), ("resp", 2)]
R_FIELDS = [("id", 8), ("data", 256), ("resp", 2), ("last", 1)]


class AxiEvent(NamedTuple):
    """One handshake: kind is aw, w, b, ar or r; fields holds the channel's payload."""

    kind: str
    cycle: int
    port: int
    fields: dict


def read_int(handle):
    """Value of a 2-state signal as an integer."""
    return int(handle._handle.get_signal_val_binstr(), 2)


def _count_bits(counts, bits):
    while bits:
        low = bits & -bits
        counts[low.bit_length() - 1] += 1
        bits ^= low


def unpack(value, layout, index=0):
    width = sum(w for _, w in layout)
    value = (value >> (index * width)) & ((1 << width) - 1)
    fields = {}
    shift = width
    for name, w in layout:
        shift -= w
        fields[name] = (value >> shift) & ((1 << w) - 1)
    return fields


class AxiPortsMonitor(uvm_component):
    """Reads the packed per-port vectors of the testbench wrapper and publishes every
    handshake of every port on `ap`, in cycle order and within a cycle in the order
    aw, w, b, ar, r."""

    CHANNELS = (("aw", "awvalid", "awready", "aw", AX_FIELDS),
                ("w", "wvalid", "wready", "w", W_FIELDS),
                ("b", "bvalid", "bready", "b", B_FIELDS),
                ("ar", "arvalid", "arready", "ar", AX_FIELDS),
                ("r", "rvalid", "rready", "r", R_FIELDS))

    def build_phase(self):
        self.ap = uvm_analysis_port("ap", self)
        self.listeners = []

    def attach(self, dut, num_ports):
        self.num_ports = num_ports
        self.handles = [(kind, getattr(dut, valid), getattr(dut, ready), getattr(dut, payload),
                         layout) for kind, valid, ready, payload, layout in self.CHANNELS]
        # running cycle counts per port: R or B valid, and valid held against a low ready
        self.valid = {"r": [0] * num_ports, "b": [0] * num_ports}
        self.stalls = {"r": [0] * num_ports, "b": [0] * num_ports}
        self.any_r_stall = 0

    def sample(self, cycle):
        # stalls of this cycle are counted before any of its handshakes is published
        fired = []
        for kind, valid, ready, payload, layout in self.handles:
            valid_bits = read_int(valid)
            if not valid_bits:
                continue
            ready_bits = read_int(ready)
            if kind in self.stalls:
                _count_bits(self.valid[kind], valid_bits)
                held = valid_bits & ~ready_bits
                if held:
                    _count_bits(self.stalls[kind], held)
                    if kind == "r":
                        self.any_r_stall += 1
            if valid_bits & ready_bits:
                fired.append((kind, valid_bits & ready_bits, payload, layout))

        for kind, fire, payload, layout in fired:
            value = read_int(payload)
            for port in range(self.num_ports):
                if (fire >> port) & 1:
                    fields = unpack(value, layout, port)
                    if kind in ("aw", "ar"):
                        fields = {"ax": Ax(**fields)}
                    event = AxiEvent(kind, cycle, port, fields)
                    self.ap.write(event)
                    for listener in self.listeners:
                        listener(event)
