import random

import pytest

from model.addrmap import AddressMap
from model.consistency import (ConsistencyError, Entry, NotQuiet, arrival_order, check,
                               SEQ_MODULUS, decode_addr)
from model.device import (ACT, MRR, PDE, PDX, PRE, RD, REFPB, WR, DeviceError,
                          DeviceModel)
from model.pattern import initial_piece
from model.phy import (PHY_CMD_FIELDS, PHY_CMD_W, PhyModel, decode_slot, decode_slots,
                       encode_slot, phy_cmd_fields)
from model.timing import load_timing_sets

SETS = load_timing_sets()
TOP = SETS[0]
CHANNELS = 2


class Signal:
    def __init__(self, width):
        self.width = width
        self.value = 0

    def __len__(self):
        return self.width


class FakeTop:
    """The PHY ports and clock of a two-channel ydm_top, as plain values."""

    def __init__(self):
        widths = {"phy_cmd_o": 2 * PHY_CMD_W, "phy_wrdata_o": 256, "phy_wrmask_o": 32,
                  "phy_rddata_i": 256, "phy_freq_point_o": 2, "phy_freq_ratio_o": 2}
        for port in PhyModel.PORTS:
            setattr(self, port, Signal(CHANNELS * widths.get(port, 1)))
        self.clk_i = Signal(1)
        self.rst_ni = Signal(1)
        self.rst_ni.value = 1

    def put(self, port, channel, width, value):
        signal = getattr(self, port)
        mask = ((1 << width) - 1) << (channel * width)
        signal.value = (signal.value & ~mask) | (value << (channel * width))

    def get(self, port, channel, width=1):
        return (getattr(self, port).value >> (channel * width)) & ((1 << width) - 1)

    def slots(self, channel, *commands):
        value = 0
        for slot, fields in enumerate(commands):
            if fields:
                value |= encode_slot(valid=1, **fields) << (slot * PHY_CMD_W)
        self.put("phy_cmd_o", channel, 2 * PHY_CMD_W, value)


def setup(channel=1, **options):
    top = FakeTop()
    device = DeviceModel(channel, SETS)
    phy = PhyModel(top, channel, device, lock_cycles=20, **options)
    return top, device, phy


def initialize(top, phy, channel=1):
    top.put("phy_init_start_o", channel, 1, 1)
    for cycle in range(1, 1 + phy.init_delay + 1):
        phy.step(cycle)
    assert top.get("phy_init_done_i", channel)
    top.put("phy_init_start_o", channel, 1, 0)
    phy.step(phy.init_delay + 2)
    assert not top.get("phy_init_done_i", channel)
    return phy.init_delay + 3


def test_fields_follow_the_package():
    assert PHY_CMD_FIELDS == phy_cmd_fields()
    assert [name for name, _ in PHY_CMD_FIELDS] == ["valid", "cmd", "bg", "ba", "row", "col",
                                                    "mr_addr", "mr_data"]
    assert PHY_CMD_W == 49


def test_decode_round_trip():
    rng = random.Random(5)
    for _ in range(200):
        fields = {name: rng.randrange(1 << width) for name, width in PHY_CMD_FIELDS}
        assert decode_slot(encode_slot(**fields)) == fields
        channel, slot = rng.randrange(4), rng.randrange(2)
        fields["valid"] = 1
        vector = encode_slot(**fields) << ((channel * 2 + slot) * PHY_CMD_W)
        # the other slot carries junk with valid low
        idle = rng.getrandbits(PHY_CMD_W - 1)
        vector |= idle << ((channel * 2 + 1 - slot) * PHY_CMD_W)
        commands = decode_slots(vector, channel)
        assert commands[1 - slot] is None
        command = commands[slot]
        assert (command.cmd, command.bg, command.ba, command.row, command.col, command.mr_addr,
                command.mr_data) == tuple(fields[n] for n in ("cmd", "bg", "ba", "row", "col",
                                                              "mr_addr", "mr_data"))
        assert decode_slots(vector, (channel + 1) % 4) == [None, None]


def test_known_bit_positions():
    # valid is bit 48 of slot 0, cmd 47:44, bg 43:42, row 39:22, mr_data 7:0
    vector = (1 << 48) | (RD << 44) | (2 << 42) | (1 << 40) | (0x2ABCD << 22) | (9 << 16)
    command = decode_slots(vector, 0)[0]
    assert (command.cmd, command.bg, command.ba, command.row, command.col) == (RD, 2, 1,
                                                                              0x2ABCD, 9)
    assert decode_slots(1 << (3 * PHY_CMD_W + 48), 1)[1].cmd == 0


def test_read_write_through_the_phy():
    top, device, phy = setup()
    cycle = initialize(top, phy)
    piece = bytes(range(64))
    plan = {cycle: [dict(cmd=ACT, bg=1, ba=2, row=7)],
            cycle + 9: [dict(cmd=WR, bg=1, ba=2, col=3)],
            cycle + 9 + TOP.wl + TOP.n + TOP.t_wtr_l: [dict(cmd=RD, bg=1, ba=2, col=3)]}
    write_first = cycle + 9 + TOP.wl
    read_first = cycle + 9 + TOP.wl + TOP.n + TOP.t_wtr_l + TOP.rl
    seen = b""
    for c in range(cycle, read_first + 4):
        top.slots(1, *plan.get(c, []))
        k = c - write_first
        valid = 0 <= k < 2
        top.put("phy_wrdata_valid_o", 1, 1, int(valid))
        top.put("phy_wrdata_o", 1, 256, int.from_bytes(piece[32 * k:32 * k + 32], "little")
                if valid else 0)
        top.put("phy_wrmask_o", 1, 32, 0)
        phy.step(c)
        assert top.get("phy_rddata_valid_i", 0) == 0
        if top.get("phy_rddata_valid_i", 1):
            seen += top.get("phy_rddata_i", 1, 256).to_bytes(32, "little")
    assert seen == piece
    assert device.peek(6, 7, 3) == piece
    assert device.stats["busy"] == 4


def test_mode_register_read_value():
    top, device, phy = setup()
    cycle = initialize(top, phy)
    device.set_temperature(0x3)
    top.slots(1, dict(cmd=MRR, mr_addr=4))
    phy.step(cycle)
    top.slots(1)
    values = []
    for c in range(cycle + 1, cycle + TOP.rl + 3):
        phy.step(c)
        if top.get("phy_rddata_valid_i", 1):
            values.append(top.get("phy_rddata_i", 1, 256))
    assert values == [0x3, 0]


def test_commands_refused_during_initialization():
    top, device, phy = setup()
    top.put("phy_init_start_o", 1, 1, 1)
    phy.step(1)
    top.slots(1, dict(cmd=PRE))
    with pytest.raises(DeviceError, match="between init start"):
        phy.step(2)


def frequency_change(top, phy, cycle, point=1, ratio=1, late_drop=False):
    top.put("phy_freq_req_o", 1, 1, 1)
    top.put("phy_freq_point_o", 1, 2, point)
    top.put("phy_freq_ratio_o", 1, 2, ratio)
    while not top.get("phy_freq_ack_i", 1):
        phy.step(cycle)
        cycle += 1
    if late_drop:
        phy.step(cycle)
        cycle += 1
    top.put("phy_freq_req_o", 1, 1, 0)
    phy.step(cycle)
    assert not top.get("phy_freq_ack_i", 1)
    return cycle + 1


def test_frequency_handshake():
    top, device, phy = setup()
    cycle = initialize(top, phy)
    end = frequency_change(top, phy, cycle)
    assert phy.freq_log[0]["ack"] - phy.freq_log[0]["request"] == 20
    assert device.t is TOP
    top.slots(1, dict(cmd=ACT))
    phy.step(end)
    assert device.t is SETS[1]
    assert phy.freq_log[0]["first_command"] == end


def test_frequency_request_held_too_long():
    top, device, phy = setup()
    cycle = initialize(top, phy)
    with pytest.raises(DeviceError, match="request still high"):
        frequency_change(top, phy, cycle, late_drop=True)


def test_command_in_last_acknowledge_cycle():
    # the controller sees the acknowledge low only at the end of the cycle that drops it
    top, device, phy = setup()
    cycle = initialize(top, phy)
    top.put("phy_freq_req_o", 1, 1, 1)
    top.put("phy_freq_ratio_o", 1, 2, 1)
    top.put("phy_freq_point_o", 1, 2, 1)
    while not top.get("phy_freq_ack_i", 1):
        phy.step(cycle)
        cycle += 1
    top.put("phy_freq_req_o", 1, 1, 0)
    top.slots(1, dict(cmd=ACT))
    with pytest.raises(DeviceError, match="during the handshake"):
        phy.step(cycle)


def run_update(schedule, ack_at, extra_high=0, before=None, window=512):
    """A controller that acknowledges from `ack_at` and drops the acknowledge late by
    `extra_high` cycles."""
    top, device, phy = setup(upd_schedule=schedule, upd_window=window)
    cycle = initialize(top, phy)
    if before:
        cycle = before(top, phy, cycle)
    ack, late = 0, 0
    for c in range(cycle, cycle + 200):
        # the request driven in the previous cycle is what the controller has seen
        request = top.get("phy_upd_req_i", 1)
        if request and c >= ack_at:
            ack, late = 1, extra_high
        elif ack and not request:
            ack, late = (1, late - 1) if late else (0, 0)
        top.put("phy_upd_ack_o", 1, 1, ack)
        phy.step(c)
    return device, phy


def test_update_grant_accepted():
    device, phy = run_update([(20, "update", 6)], ack_at=25)
    assert phy.grant_log == [{"kind": "update", "request": 20, "grant": 25, "fall": 32}]
    assert not phy.pending_requests()


def test_update_grant_outside_window():
    with pytest.raises(DeviceError, match="window 4"):
        run_update([(20, "update", 6)], ack_at=30, window=4)


def test_update_acknowledge_held_too_long():
    with pytest.raises(DeviceError, match="still high in the cycle after"):
        run_update([(20, "update", 6)], ack_at=25, extra_high=1)


def test_update_grant_with_read_in_flight():
    def read(top, phy, cycle):
        top.slots(1, dict(cmd=MRR, mr_addr=1))
        phy.step(cycle)
        top.slots(1)
        return cycle + 1

    with pytest.raises(DeviceError, match="data in flight"):
        run_update([(15, "update", 6)], ack_at=17, before=read)


def test_retraining_needs_closed_banks():
    def activate(top, phy, cycle):
        top.slots(1, dict(cmd=ACT))
        phy.step(cycle)
        top.slots(1)
        return cycle + 1

    with pytest.raises(DeviceError, match="retrain grant: acknowledge with open banks"):
        top, device, phy = setup(upd_schedule=[(15, "retrain", 4)])
        cycle = activate(top, phy, initialize(top, phy))
        for c in range(cycle, cycle + 40):
            top.put("phy_retrain_ack_o", 1, 1, top.get("phy_retrain_req_i", 1))
            phy.step(c)


def test_outputs_checked_in_reset():
    top, device, phy = setup()
    top.rst_ni.value = 0
    phy.step(1)
    top.put("phy_freq_req_o", 1, 1, 1)
    with pytest.raises(DeviceError, match="phy_freq_req_o is not low in reset"):
        phy.step(2)


# consistency check


class FakeAccess:
    def __init__(self, entries, busy=()):
        self._entries = entries
        self._busy = list(busy)

    def busy(self):
        return self._busy

    def entries(self):
        return self._entries


class FakeReference:
    def __init__(self, address_map):
        self.address_map = address_map
        self.pieces = {}

    def read_piece(self, addr):
        if addr in self.pieces:
            return self.pieces[addr]
        return initial_piece(*self.address_map.to_device(addr))


def masked(old, new, mask):
    return bytes(new[i] if (mask >> i) & 1 else old[i] for i in range(64))


def test_decode_queue_address():
    value = (0x1234 << 10) | (3 << 8) | (1 << 6) | 0x2A
    assert decode_addr(value) == (13, 0x1234, 0x2A)


def test_arrival_order_across_wrap():
    top = SEQ_MODULUS
    entries = [Entry(0, (0, 0, 0), 0, 3, b""), Entry(1, (0, 0, 0), 0, top - 6, b""),
               Entry(2, (0, 0, 0), 0, top - 1, b"")]
    assert [e.seq for e in arrival_order(entries)] == [top - 6, top - 1, 3]
    with pytest.raises(ConsistencyError, match="span"):
        arrival_order([Entry(0, (0, 0, 0), 0, 0, b""), Entry(1, (0, 0, 0), 0, top // 2, b"")])


def test_consistency_applies_queue_in_order():
    address_map = AddressMap(num_channels=2)
    devices = [DeviceModel(c, SETS) for c in range(2)]
    reference = FakeReference(address_map)
    key = (5, 9, 3)
    first = bytes([0x11] * 64)
    second = bytes([0x22] * 64)
    entries = [Entry(4, key, 0xFFFF0000FFFF0000, 7, second), Entry(2, key, (1 << 64) - 1, SEQ_MODULUS - 2,
                                                                   first)]
    addr = address_map.to_addr(1, *key)
    reference.pieces[addr] = masked(first, second, 0xFFFF0000FFFF0000)
    accesses = [FakeAccess([]), FakeAccess(entries)]
    result = check(None, devices, reference, address_map, accesses=accesses)
    assert (result.entries, result.compared) == (2, 1)

    # the opposite order is caught
    reference.pieces[addr] = masked(second, first, (1 << 64) - 1)
    with pytest.raises(ConsistencyError, match="channel 1 bank 5"):
        check(None, devices, reference, address_map, accesses=accesses)

    # a set of allowed values is accepted
    reference.pieces[addr] = [first, masked(first, second, 0xFFFF0000FFFF0000)]
    check(None, devices, reference, address_map, accesses=accesses)


def test_consistency_compares_device_memory_and_extra_addresses():
    address_map = AddressMap(num_channels=1)
    device = DeviceModel(0, SETS)
    device.memory[(1, 2, 3)] = bytearray([0x5A] * 64)
    reference = FakeReference(address_map)
    with pytest.raises(ConsistencyError, match="bank 1 row 0x2 col 0x3"):
        check(None, [device], reference, address_map, accesses=[FakeAccess([])])
    reference.pieces[address_map.to_addr(0, 1, 2, 3)] = bytes([0x5A] * 64)
    check(None, [device], reference, address_map, accesses=[FakeAccess([])])

    # a write the reference holds but the device lost
    lost = address_map.to_addr(0, 4, 4, 4)
    reference.pieces[lost] = bytes(64)
    check(None, [device], reference, address_map, accesses=[FakeAccess([])])
    with pytest.raises(ConsistencyError, match="bank 4"):
        check(None, [device], reference, address_map, accesses=[FakeAccess([])],
              extra_addresses=[lost])


def test_consistency_needs_quiet_queue():
    address_map = AddressMap(num_channels=1)
    device = DeviceModel(0, SETS)
    with pytest.raises(NotQuiet, match="ins_s1"):
        check(None, [device], FakeReference(address_map), address_map,
              accesses=[FakeAccess([], busy=["ins_s1"])])


def test_address_map_round_trip():
    rng = random.Random(11)
    for channels, xor_en in ((4, 0), (4, 0xF), (1, 0x5)):
        address_map = AddressMap(num_channels=channels, xor_en=xor_en)
        for _ in range(300):
            addr = rng.randrange(address_map.mem_size_mb << 20) & ~63
            target = address_map.to_device(addr)
            assert address_map.to_addr(*target) == addr


def test_per_channel_port_names():
    class SplitTop:
        pass

    top = SplitTop()
    widths = {"phy_cmd_o": 2 * PHY_CMD_W, "phy_wrdata_o": 256, "phy_wrmask_o": 32,
              "phy_rddata_i": 256, "phy_freq_point_o": 2, "phy_freq_ratio_o": 2}
    for port in PhyModel.PORTS:
        setattr(top, f"ch1_{port}", Signal(widths.get(port, 1)))
    top.clk_i, top.rst_ni = Signal(1), Signal(1)
    top.rst_ni.value = 1
    device = DeviceModel(1, SETS)
    phy = PhyModel(top, 1, device, lock_cycles=20,
                   names={port: f"ch{{channel}}_{port}" for port in PhyModel.PORTS})
    top.ch1_phy_init_start_o.value = 1
    for cycle in range(1, 11):
        phy.step(cycle)
    assert top.ch1_phy_init_done_i.value == 1
    top.ch1_phy_init_start_o.value = 0
    top.ch1_phy_cmd_o.value = encode_slot(valid=1, cmd=MRR, mr_addr=4)
    device.set_temperature(0x6)
    phy.step(11)
    top.ch1_phy_cmd_o.value = 0
    for cycle in range(12, 11 + TOP.rl + 1):
        phy.step(cycle)
    assert top.ch1_phy_rddata_valid_i.value == 1
    assert top.ch1_phy_rddata_i.value == 0x6


def self_refresh_update(exit_after):
    """Update requested in self-refresh, SRX `exit_after` cycles later, ack after tXSR."""
    top, device, phy = setup(upd_schedule=[(30, "update", 4)], upd_window=100)
    cycle = initialize(top, phy)
    top.slots(1, dict(cmd=13))
    phy.step(cycle)
    top.slots(1)
    srx = 30 + exit_after
    ack = 0
    for c in range(cycle + 1, srx + TOP.t_xsr + 40):
        top.slots(1, dict(cmd=14) if c == srx else None)
        request = top.get("phy_upd_req_i", 1)
        ack = int(request and c > srx + TOP.t_xsr)
        top.put("phy_upd_ack_o", 1, 1, ack)
        phy.step(c)
    phy.check_end(c)
    return phy


def test_update_wakes_self_refresh():
    phy = self_refresh_update(exit_after=50)
    assert phy.grant_log[0]["grant"] == 30 + 50 + TOP.t_xsr + 1


def test_update_left_in_self_refresh():
    with pytest.raises(DeviceError, match="has not woken the channel from self-refresh"):
        self_refresh_update(exit_after=150)


def power_down_update(exit_after, ack_after_exit=True):
    """Update requested in power-down, PDX `exit_after` cycles later (never if None), ack
    after tXP or, with `ack_after_exit` False, while still in power-down."""
    top, device, phy = setup(upd_schedule=[(30, "update", 4)], upd_window=100)
    cycle = initialize(top, phy)
    top.slots(1, dict(cmd=PDE))
    phy.step(cycle)
    top.slots(1)
    pdx = None if exit_after is None else 30 + exit_after
    ack = 0
    for c in range(cycle + 1, 30 + 250):
        top.slots(1, dict(cmd=PDX) if c == pdx else None)
        request = top.get("phy_upd_req_i", 1)
        if ack_after_exit:
            ack = int(request and pdx is not None and c > pdx + TOP.t_xp)
        else:
            ack = request
        top.put("phy_upd_ack_o", 1, 1, ack)
        phy.step(c)
    phy.check_end(c)
    return phy


def test_update_wakes_power_down():
    phy = power_down_update(exit_after=50)
    assert phy.grant_log[0]["grant"] == 30 + 50 + TOP.t_xp + 1


def test_update_left_in_power_down():
    with pytest.raises(DeviceError, match="has not woken the channel from power-down"):
        power_down_update(exit_after=None)


def test_update_acknowledged_in_power_down():
    with pytest.raises(DeviceError, match="acknowledge with the device in power-down"):
        power_down_update(exit_after=None, ack_after_exit=False)


def refresh_at_request(refresh_at, ack_after_refresh, window=8):
    """Retraining requested in cycle 30 with a REFPB in `refresh_at`, acknowledged
    `ack_after_refresh` cycles after the REFPB has completed."""
    top, device, phy = setup(upd_schedule=[(30, "retrain", 4)], upd_window=window)
    cycle = initialize(top, phy)
    ack_at = refresh_at + TOP.t_rfcpb + ack_after_refresh
    for c in range(cycle, ack_at + 20):
        top.slots(1, dict(cmd=REFPB, ba=1) if c == refresh_at else None)
        top.put("phy_retrain_ack_o", 1, 1, int(top.get("phy_retrain_req_i", 1) and c >= ack_at))
        phy.step(c)
    return phy


def test_update_window_adds_refresh_in_progress():
    phy = refresh_at_request(refresh_at=20, ack_after_refresh=7)
    assert phy.grant_log[0]["grant"] == 30 + 8 + (20 + TOP.t_rfcpb - 31)


def test_update_window_adds_refresh_of_first_cycle():
    phy = refresh_at_request(refresh_at=31, ack_after_refresh=7)
    assert phy.grant_log[0]["grant"] == 30 + 8 + TOP.t_rfcpb


def test_update_window_refresh_after_first_cycle():
    with pytest.raises(DeviceError, match="window 8"):
        refresh_at_request(refresh_at=32, ack_after_refresh=7)


def test_update_window_refresh_rest_exceeded():
    with pytest.raises(DeviceError, match="retrain grant: acknowledge"):
        refresh_at_request(refresh_at=31, ack_after_refresh=8)


def test_consistency_covers_reference_blocks():
    address_map = AddressMap(num_channels=1)
    device = DeviceModel(0, SETS)
    reference = FakeReference(address_map)
    lost = address_map.to_addr(0, 7, 1, 2)
    reference.pieces[lost] = bytes(64)
    reference.blocks = {(0, 7, 1, 2): None}
    with pytest.raises(ConsistencyError, match="bank 7 row 0x1 col 0x2"):
        check(None, [device], reference, address_map, accesses=[FakeAccess([])])
