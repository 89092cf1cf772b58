"""PHY model for one channel of ydm_top, in front of a DeviceModel.

PhyModel samples the controller's PHY outputs and drives the PHY inputs of its channel at
every falling edge of the clock. A value sampled at falling edge ``c`` is the output in cycle
``c``, and a value driven there is the input in cycle ``c`` (the controller samples it at the
next rising edge). Cycles count falling edges since ``start()``.

The PHY ports are packed arrays over channels, so the models of all channels share one cached
value per input port and each writes only its own field. ``names`` maps a port name to another
signal name when a wrapper renames the ports. A name containing ``{channel}`` is taken as a
port of this channel alone (for example ``phy{channel}_cmd_o``).

Handshakes answered:

* initialization: ``phy_init_done_i`` rises ``init_delay`` cycles after the start and falls in
  the cycle in which the start is seen low. The start must stay high until done.
* frequency change: the acknowledge rises ``lock_cycles`` after the request and falls in the
  cycle in which the request is seen low. The request must fall in the cycle after the
  acknowledge, with point and ratio stable while it is high.
* update and retraining: ``upd_schedule`` holds ``(cycle, kind, hold)`` entries, ``kind``
  being "update" or "retrain". The request rises in ``cycle`` and drops ``hold`` cycles after
  the acknowledge. The acknowledge must come with no data in flight (and every bank closed for
  retraining), within ``upd_window`` cycles of the request, and fall in the cycle after the
  request drops. The window restarts while a sequence that the PHY can see runs (initialization,
  frequency handshake, tXP after PDX and tXSR after SRX, each with ``exit_tail`` cycles for the
  instructions after the wait) or while ``sequence_active()`` returns True, if given. For a
  request that arrives in such a sequence, in power-down or self-refresh, or while
  ``debt_high()`` returns True (the refresh debt at or above the postpone limit, if given), the
  window also waits until ``debt_high()`` is False. A refresh in progress when the window
  starts, or issued in its first cycle, adds the rest of its tRFCpb or tRFCab to the window. A request pending in power-down or self-refresh must bring
  PDX or SRX within the window, and no acknowledge may rise while the device is in either.
  ``check_end`` fails for a request never granted and then runs the device's final checks.

Read data is driven as the device model returns it, at RL plus the device model's
``read_delay``.

``listeners`` are called with ``(cycle, slot, command)`` for every command, and ``freq_log``
and ``grant_log`` record the handshakes for the tests' targets.
"""

import re
from collections import deque
from pathlib import Path

import cocotb
from cocotb.triggers import FallingEdge

from model.device import PDX, REFAB, REFPB, SRE, SRX, Command

PKG = Path(__file__).resolve().parents[2] / "rtl" / "pkg" / "ydm_pkg.sv"
PHY_DATA_W = 256
PHY_MASK_W = 32
POINT_W = 2
RATIO_W = 2

# fallback when the package cannot be read
_DEFAULT_FIELDS = [("valid", 1), ("cmd", 4), ("bg", 2), ("ba", 2), ("row", 18), ("col", 6),
                   ("mr_addr", 8), ("mr_data", 8)]


def _evaluate(expression, constants):
    text = expression
    for name in sorted(constants, key=len, reverse=True):
        text = re.sub(rf"\b{name}\b", str(constants[name]), text)
    if not re.fullmatch(r"[0-9+\-*/() ]+", text):
        raise ValueError(f"cannot evaluate {expression!r}")
    return int(eval(text.replace("/", "//")))  # noqa: S307, digits and operators only


def phy_cmd_fields(pkg=PKG):
    """Members of phy_cmd_t as (name, width), first member (most significant) first."""
    try:
        text = Path(pkg).read_text()
    except OSError:
        return list(_DEFAULT_FIELDS)
    text = re.sub(r"//.*", "", text)
    constants = {}
    for name, expression in re.findall(r"localparam\s+int\s+unsigned\s+(\w+)\s*=\s*([^;]+);",
                                       text):
        try:
            constants[name] = _evaluate(expression, constants)
        except ValueError:
            pass
    types = {}
    for high, low, name in re.findall(
            r"typedef\s+enum\s+logic\s*\[([^:\]]+):([^\]]+)\]\s*\{[^}]*\}\s*(\w+)\s*;", text):
        types[name] = _evaluate(high, constants) - _evaluate(low, constants) + 1
    body = re.search(r"typedef\s+struct\s+packed\s*\{([^}]*)\}\s*phy_cmd_t\s*;", text)
    if body is None:
        return list(_DEFAULT_FIELDS)
    fields = []
    for member in body.group(1).split(";"):
        member = member.strip()
        if not member:
            continue
        match = re.fullmatch(r"logic\s*\[([^:\]]+):([^\]]+)\]\s*(\w+)", member)
        if match:
            width = _evaluate(match.group(1), constants) - _evaluate(match.group(2), constants) + 1
            fields.append((match.group(3), width))
            continue
        match = re.fullmatch(r"(\w+)\s+(\w+)", member)
        if match and match.group(1) == "logic":
            fields.append((match.group(2), 1))
        elif match and match.group(1) in types:
            fields.append((match.group(2), types[match.group(1)]))
        else:
            raise ValueError(f"cannot size phy_cmd_t member {member!r}")
    return fields


PHY_CMD_FIELDS = phy_cmd_fields()
PHY_CMD_W = sum(width for _, width in PHY_CMD_FIELDS)


def decode_slot(value):
    """Fields of one packed phy_cmd_t value as a dict."""
    fields = {}
    shift = PHY_CMD_W
    for name, width in PHY_CMD_FIELDS:
        shift -= width
        fields[name] = (value >> shift) & ((1 << width) - 1)
    return fields


def encode_slot(**fields):
    value = 0
    for name, width in PHY_CMD_FIELDS:
        value = (value << width) | (fields.get(name, 0) & ((1 << width) - 1))
    return value


def decode_slots(vector, channel):
    """Commands in slots 0 and 1 of `channel` in the packed phy_cmd_o vector (None if idle)."""
    commands = []
    for slot in range(2):
        offset = (channel * 2 + slot) * PHY_CMD_W
        fields = decode_slot((vector >> offset) & ((1 << PHY_CMD_W) - 1))
        if not fields.pop("valid"):
            commands.append(None)
            continue
        commands.append(Command(**fields))
    return commands


def _field(vector, channel, width):
    return (vector >> (channel * width)) & ((1 << width) - 1)


def _read(handle):
    value = handle.value
    if hasattr(value, "to_unsigned"):
        return value.to_unsigned()
    return int(value)


class _Inputs:
    """Cached values of the PHY input ports, shared by the models of one design."""

    _by_design = {}

    @classmethod
    def of(cls, dut):
        key = id(dut)
        if key not in cls._by_design:
            cls._by_design[key] = cls()
        return cls._by_design[key]

    def __init__(self):
        self.values = {}

    def set(self, handle, channel, width, value, force=False):
        key = id(handle)
        current = self.values.get(key, 0)
        mask = ((1 << width) - 1) << (channel * width)
        updated = (current & ~mask) | ((value << (channel * width)) & mask)
        if force or key not in self.values or updated != current:
            self.values[key] = updated
            handle.value = updated


class PhyModel:
    PORTS = ("phy_cmd_o", "phy_wrdata_valid_o", "phy_wrdata_o", "phy_wrmask_o",
             "phy_rddata_valid_i", "phy_rddata_i", "phy_freq_req_o", "phy_freq_point_o",
             "phy_freq_ratio_o", "phy_freq_ack_i", "phy_upd_req_i", "phy_upd_ack_o",
             "phy_retrain_req_i", "phy_retrain_ack_o", "phy_init_start_o", "phy_init_done_i")
    OUTPUT_WIDTHS = {"phy_cmd_o": 2 * PHY_CMD_W, "phy_wrdata_valid_o": 1,
                     "phy_wrdata_o": PHY_DATA_W, "phy_wrmask_o": PHY_MASK_W,
                     "phy_freq_req_o": 1, "phy_freq_point_o": POINT_W,
                     "phy_freq_ratio_o": RATIO_W, "phy_upd_ack_o": 1, "phy_retrain_ack_o": 1,
                     "phy_init_start_o": 1}
    # outputs that must be low in reset, of phy_cmd_o only the valid bits
    CONTROL_OUTPUTS = ("phy_cmd_o", "phy_wrdata_valid_o", "phy_freq_req_o", "phy_upd_ack_o",
                       "phy_retrain_ack_o", "phy_init_start_o")

    def __init__(self, dut, channel, device, lock_cycles, upd_schedule=None, *, clock=None,
                 reset=None, init_delay=8, upd_window=512, sequence_active=None, names=None,
                 debt_high=None, exit_tail=4):
        self.dut = dut
        self.channel = channel
        self.device = device
        self.lock_cycles = lock_cycles
        self.init_delay = init_delay
        self.upd_window = upd_window
        self.sequence_active = sequence_active
        self.debt_high = debt_high
        self.exit_tail = exit_tail
        names = dict(names or {})
        self.ports = {}
        self.index = {}
        for port in self.PORTS:
            name = names.get(port, port)
            self.ports[port] = getattr(dut, name.format(channel=channel))
            self.index[port] = 0 if "{channel}" in name else channel
        self.clock = clock if clock is not None else dut.clk_i
        self.reset = reset if reset is not None else dut.rst_ni
        self.inputs = _Inputs.of(dut)
        self.schedule = sorted(upd_schedule or [])
        self.listeners = []
        self.freq_log = []
        self.grant_log = []
        self.cycle = 0
        self._task = None
        self._clear()

    def _clear(self):
        self._in_reset = False
        self._init_state = None
        self._init_done_at = None
        self._freq_state = None
        self._freq_request = None
        self._freq_ack_cycle = None
        self._freq_end_at = None
        self._requests = {}
        self._upcoming = deque(self.schedule)
        self._drive = {"phy_rddata_valid_i": 0, "phy_rddata_i": 0, "phy_freq_ack_i": 0,
                       "phy_upd_req_i": 0, "phy_retrain_req_i": 0, "phy_init_done_i": 0}
        self._window_floor = 0
        self._exit_until = None
        self._refreshes = deque(maxlen=16)

    def start(self):
        self._write_inputs(force=True)
        self._task = cocotb.start_soon(self.run())
        return self._task

    def stop(self):
        if self._task is not None:
            self._task.cancel()
            self._task = None

    async def run(self):
        while True:
            await FallingEdge(self.clock)
            self.cycle += 1
            self.step(self.cycle)

    # one cycle

    def step(self, cycle):
        if not _read(self.reset):
            self._reset_cycle(cycle)
            return
        if self._in_reset:
            self._in_reset = False
        device = self.device
        device.advance(cycle)
        output = self._output

        self._window_pushes(cycle)
        self._init_step(cycle, output("phy_init_start_o"))
        request = output("phy_freq_req_o")
        if request or self._freq_state is not None or self._freq_end_at is not None:
            self._freq_step(cycle, request, output("phy_freq_point_o"),
                            output("phy_freq_ratio_o"))
        self._update_step(cycle, {"update": output("phy_upd_ack_o"),
                                  "retrain": output("phy_retrain_ack_o")})

        slots = output("phy_cmd_o")
        if slots:
            for slot, command in enumerate(decode_slots(slots, 0)):
                if command is None:
                    continue
                device.command(cycle, slot, command)
                self._after_command(cycle, slot, command)

        if output("phy_wrdata_valid_o"):
            device.write_data(cycle, output("phy_wrdata_o"), output("phy_wrmask_o"))

        words = device.read_data_due(cycle)
        self._drive["phy_rddata_valid_i"] = int(bool(words))
        self._drive["phy_rddata_i"] = words[0] if words else 0
        self._write_inputs()

    def _output(self, port):
        return _field(_read(self.ports[port]), self.index[port], self.OUTPUT_WIDTHS[port])

    def _write_inputs(self, force=False):
        widths = {"phy_rddata_i": PHY_DATA_W}
        for port, value in self._drive.items():
            self.inputs.set(self.ports[port], self.index[port], widths.get(port, 1), value,
                            force)

    # reset

    def _reset_cycle(self, cycle):
        if not self._in_reset:
            self.device.controller_reset(cycle)
            self._clear()
            self._in_reset = True
            self._reset_cycles = 0
        self._reset_cycles += 1
        # the simulator models the asynchronous reset by its falling edge, and under a random
        # initial state the internal reset net may start low and never fall, so flops are reset
        # only at the first clock edge in reset: outputs are checked from the second reset cycle
        if self._reset_cycles < 2:
            return
        for port in self.CONTROL_OUTPUTS:
            value = self._output(port)
            if port == "phy_cmd_o":
                value = [c for c in decode_slots(value, 0) if c is not None]
            if value:
                self.device.fail(cycle, "reset", f"{port} is not low in reset")
        self._write_inputs()

    # sequences that restart the update window

    def _window_pushes(self, cycle):
        busy = (self._init_state is not None or self._freq_state is not None
                or (self._exit_until is not None and cycle <= self._exit_until))
        if self.sequence_active is not None and self.sequence_active():
            busy = True
        if busy:
            self._window_floor = cycle

        # a request that arrives in a sequence, in power-down or self-refresh, or at the
        # postpone limit has its window start only once the debt is below the limit
        high = self.debt_high is not None and self.debt_high()
        for state in self._requests.values():
            if state["grant"] is None and state["exceptional"] and high:
                state["floor"] = cycle

        # a pending request must wake the channel from power-down or self-refresh in the window
        if self.device.power in ("power-down", "self-refresh"):
            for kind, state in self._requests.items():
                if state["grant"] is None and not state.get("late") \
                        and cycle - max(state["request"], self._window_floor,
                                        state["floor"]) > self.upd_window:
                    state["late"] = True
                    self.device.fail(cycle, f"{kind} grant",
                                     f"request of cycle {state['request']} has not woken the "
                                     f"channel from {self.device.power} in {self.upd_window} "
                                     f"cycles")

    def _refresh_rest(self, start):
        """Cycles of a refresh in progress in cycle `start`, or issued in it, still to run."""
        rest = 0
        for issued, end in self._refreshes:
            if issued <= start and end > start:
                rest = max(rest, end - start)
        return rest

    def _after_command(self, cycle, slot, command):
        for listener in self.listeners:
            listener(cycle, slot, command)
        if self.freq_log and self.freq_log[-1]["first_command"] is None \
                and self.freq_log[-1]["end"] is not None:
            self.freq_log[-1]["first_command"] = cycle
        if command.cmd == SRX:
            self._exit_until = cycle + self.device.t.t_xsr + self.exit_tail
        elif command.cmd == PDX:
            self._exit_until = cycle + self.device.t.t_xp + self.exit_tail
        elif command.cmd == REFPB:
            self._refreshes.append((cycle, cycle + self.device.t.t_rfcpb))
        elif command.cmd == REFAB:
            self._refreshes.append((cycle, cycle + self.device.t.t_rfcab))
        elif command.cmd == SRE:
            self._window_floor = cycle

    # initialization

    def _init_step(self, cycle, start):
        if self._init_state is None:
            if start:
                self.device.init(cycle, True)
                self._init_state = "started"
                self._init_done_at = cycle + self.init_delay
        elif self._init_state == "started":
            if not start:
                self.device.fail(cycle, "initialization", "start dropped before done")
                self._init_state = None
            elif cycle >= self._init_done_at:
                self._drive["phy_init_done_i"] = 1
                self.device.init(cycle, False)
                self._init_state = "done"
        elif not start:
            self._drive["phy_init_done_i"] = 0
            self._init_state = None

    # frequency change

    def _freq_step(self, cycle, request, point, ratio):
        device = self.device
        if self._freq_end_at == cycle:
            device.freq_change(cycle, *self._freq_request, False)
            self.freq_log[-1]["end"] = cycle
            self._freq_end_at = None
        if self._freq_state is None:
            if request:
                device.freq_change(cycle, point, ratio, True)
                self._freq_request = (point, ratio)
                self._freq_state = "lock"
                self._freq_ack_cycle = cycle + self.lock_cycles
                self.freq_log.append({"request": cycle, "point": point, "ack": None, "end": None,
                                      "first_command": None})
            return
        if self._freq_state == "lock":
            if not request:
                device.fail(cycle, "frequency change", "request dropped before the acknowledge")
                self._freq_state = None
                return
            if (point, ratio) != self._freq_request:
                device.fail(cycle, "frequency change", f"point or ratio changed to {point}, "
                                                       f"{ratio} while requested")
            if cycle >= self._freq_ack_cycle:
                self._drive["phy_freq_ack_i"] = 1
                self._freq_ack_cycle = cycle
                self.freq_log[-1]["ack"] = cycle
                self._freq_state = "ack"
            return
        if request:
            if cycle > self._freq_ack_cycle:
                device.fail(cycle, "frequency change", f"request still high in the cycle after "
                                                       f"the acknowledge of cycle "
                                                       f"{self._freq_ack_cycle}")
            return
        self._drive["phy_freq_ack_i"] = 0
        self._freq_state = None
        # the controller sees the acknowledge low at the end of this cycle
        self._freq_end_at = cycle + 1

    # update and retraining

    def _update_step(self, cycle, acks):
        device = self.device
        while self._upcoming and self._upcoming[0][0] <= cycle:
            start, kind, hold = self._upcoming[0]
            if kind in self._requests:
                break
            self._upcoming.popleft()
            exceptional = (self._window_floor >= cycle - 1 or device.power != "active"
                           or (self.debt_high is not None and self.debt_high()))
            self._requests[kind] = {"request": cycle, "hold": hold, "grant": None,
                                    "dropped": None, "exceptional": exceptional, "floor": 0}
            self._drive[self._request_port(kind)] = 1
        for kind, ack in acks.items():
            state = self._requests.get(kind)
            if state is None:
                if ack:
                    device.fail(cycle, f"{kind} grant", "acknowledge with no request")
                continue
            if state["grant"] is None:
                if not ack:
                    continue
                start = max(state["request"], self._window_floor, state["floor"])
                waited = cycle - start
                window = self.upd_window + self._refresh_rest(start + 1)
                if waited > window:
                    device.fail(cycle, f"{kind} grant",
                                f"acknowledge {waited} cycles after the request of cycle "
                                f"{state['request']} or the end of a sequence, window "
                                f"{window}")
                if device.power != "active":
                    device.fail(cycle, f"{kind} grant",
                                f"acknowledge with the device in {device.power}")
                if device.data_in_flight(cycle):
                    device.fail(cycle, f"{kind} grant", "acknowledge with data in flight")
                if kind == "retrain" and not device.all_banks_closed():
                    device.fail(cycle, f"{kind} grant", "acknowledge with open banks")
                state["grant"] = cycle
                device.update_grant(cycle, True, kind)
                continue
            if state["dropped"] is None:
                if not ack:
                    device.fail(cycle, f"{kind} grant", "acknowledge fell before the request")
                    self._finish_grant(cycle, kind, state)
                elif cycle >= state["grant"] + state["hold"]:
                    state["dropped"] = cycle
                    self._drive[self._request_port(kind)] = 0
                continue
            if not ack:
                self._finish_grant(cycle, kind, state)
            elif cycle > state["dropped"]:
                device.fail(cycle, f"{kind} grant", f"acknowledge still high in the cycle after "
                                                    f"the request dropped in cycle "
                                                    f"{state['dropped']}")
                self._finish_grant(cycle, kind, state)

    def _finish_grant(self, cycle, kind, state):
        self.device.update_grant(cycle, False, kind)
        self.grant_log.append({"kind": kind, "request": state["request"],
                               "grant": state["grant"], "fall": cycle})
        del self._requests[kind]

    @staticmethod
    def _request_port(kind):
        return "phy_upd_req_i" if kind == "update" else "phy_retrain_req_i"

    def request(self, kind, hold, cycle=None):
        """Raise an update (or retraining) request in `cycle`, or at the next step, held
        `hold` cycles past its acknowledge. A request of a kind already pending waits for it."""
        when = self.cycle + 1 if cycle is None else cycle
        self._upcoming.append((when, kind, hold))
        self._upcoming = deque(sorted(self._upcoming))

    # end of test

    def pending_requests(self):
        return bool(self._requests) or bool(self._upcoming)

    def check_end(self, cycle):
        """Fail for a request that is still not granted past its window."""
        for kind, state in self._requests.items():
            if state["grant"] is None \
                    and cycle - max(state["request"], self._window_floor) > self.upd_window:
                self.device.fail(cycle, f"{kind} grant", f"request of cycle {state['request']} "
                                                         f"never granted")
        self.device.check_end(cycle)
