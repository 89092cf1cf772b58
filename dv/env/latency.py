"""Timing of every request at the ports: AR handshake to first R beat and last W beat to B.

Each request keeps the monitor's running counts at its two ends (R or B valid cycles of its
port, the cycles in which the master held them back, and for reads the cycles in which any
port held R back), so the counts of any quantity over the request's wait are differences."""

from collections import deque
from dataclasses import dataclass


@dataclass(eq=False)
class ReadTimes:
    port: int
    ax: object
    t_ar: int
    at_ar: tuple
    t_first_r: int = None
    at_first_r: tuple = None
    t_last_r: int = None
    dropped: bool = False

    @property
    def latency(self):
        return None if self.t_first_r is None else self.t_first_r - self.t_ar

    def between(self, index):
        """Count `index` of the monitor marks over the cycles after the AR handshake up to
        the first R beat."""
        return self.at_first_r[index] - self.at_ar[index]

    @property
    def stalled(self):
        return None if self.t_first_r is None else self.between(STALLED)


@dataclass(eq=False)
class WriteTimes:
    port: int
    ax: object
    t_aw: int
    at_aw: tuple
    beats_seen: int = 0
    t_last_w: int = None
    at_last_w: tuple = None
    t_b: int = None
    at_b: tuple = None
    dropped: bool = False

    @property
    def start(self):
        """The later of the AW handshake and the last W beat, with its marks."""
        if self.t_last_w is None:
            return None, None
        if self.t_last_w >= self.t_aw:
            return self.t_last_w, self.at_last_w
        return self.t_aw, self.at_aw

    @property
    def latency(self):
        start, _ = self.start
        if self.t_b is None or start is None:
            return None
        return self.t_b - start

    def between(self, index):
        """Count `index` of the monitor marks over the cycles after the start up to B."""
        _, marks = self.start
        return self.at_b[index] - marks[index]

    @property
    def stalled(self):
        return None if self.latency is None else self.between(STALLED)


# indices of the marks
VALID, STALLED, ANY_R_STALLED = 0, 1, 2


class _PortTimes:
    def __init__(self):
        self.writes = []
        self.awaiting_w = deque()
        self.awaiting_b = deque()
        self.early_w = deque()
        self.reads = []
        self.reads_by_id = {}


class RequestTimes:
    """Fed with every handshake of the monitor, in cycle order. The monitor's counts already
    hold the cycle of the handshake when it is published."""

    def __init__(self, monitor, num_ports):
        self.monitor = monitor
        self.ports = [_PortTimes() for _ in range(num_ports)]

    def marks(self, kind, port):
        monitor = self.monitor
        return (monitor.valid[kind][port], monitor.stalls[kind][port], monitor.any_r_stall)

    def reset(self):
        """Controller reset: requests in flight are dropped."""
        for state in self.ports:
            for request in list(state.awaiting_b) + [read for queue in
                                                     state.reads_by_id.values()
                                                     for read in queue]:
                request.dropped = True
            state.awaiting_w.clear()
            state.awaiting_b.clear()
            state.early_w.clear()
            state.reads_by_id.clear()

    def event(self, event):
        port = event.port
        state = self.ports[port]
        kind = event.kind
        if kind == "ar":
            ax = event.fields["ax"]
            read = ReadTimes(port, ax, event.cycle, self.marks("r", port))
            state.reads.append(read)
            state.reads_by_id.setdefault(ax.id, deque()).append(read)
        elif kind == "r":
            queue = state.reads_by_id.get(event.fields["id"])
            if not queue:
                return
            read = queue[0]
            if read.t_first_r is None:
                read.t_first_r = event.cycle
                read.at_first_r = self.marks("r", port)
            if event.fields["last"]:
                read.t_last_r = event.cycle
                queue.popleft()
        elif kind == "aw":
            write = WriteTimes(port, event.fields["ax"], event.cycle, self.marks("b", port))
            state.writes.append(write)
            state.awaiting_w.append(write)
            state.awaiting_b.append(write)
            while state.early_w and state.awaiting_w:
                self._w_beat(state, *state.early_w.popleft())
        elif kind == "w":
            beat = (event.cycle, self.marks("b", port))
            if state.awaiting_w:
                self._w_beat(state, *beat)
            else:
                state.early_w.append(beat)
        elif kind == "b":
            if not state.awaiting_b:
                return
            write = state.awaiting_b.popleft()
            write.t_b = event.cycle
            write.at_b = self.marks("b", port)

    @staticmethod
    def _w_beat(state, cycle, marks):
        write = state.awaiting_w[0]
        write.beats_seen += 1
        if write.beats_seen == write.ax.beats:
            write.t_last_w = cycle
            write.at_last_w = marks
            state.awaiting_w.popleft()

    def reads(self):
        return [read for state in self.ports for read in state.reads]

    def writes(self):
        return [write for state in self.ports for write in state.writes]
