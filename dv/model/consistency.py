"""Consistency check: complete every queued write in arrival order and compare with the model.

For each channel the check reads the valid write queue entries (address, byte mask, sequence
number, data slot) and the slot data in the write data buffer, applies the entries of each
address in sequence-number order onto a copy of the device model's memory, and compares the
result with the reference model at every touched address: every address the device model
holds, every queued address, every block the reference model keeps (its ``blocks``, keyed by
(channel, bank, row, col)) and any address the caller adds.

The hierarchical names are in WRITE_QUEUE_NAMES and nowhere else. ``{channel}`` is replaced
by the channel index and ``{chan}`` by the channel's instance path.

With ``ecc`` set, the check runs only once every write queue is empty, because the device
holds the old check bytes of a write until its check WR has issued. It then requires every
word of an ECC group that holds a written data or check byte to be whole and consistent: its
check byte, at the place the specification's layout gives, equals the code of its data.
``poisoned`` names the
words (channel, bank, row, col, word) that may hold the poison pattern instead. Words with a
bit flipped by ``DeviceModel.flip``, and the words named in ``tolerate``, are left out of this
check and of the comparison with the reference model. Pieces in the check columns are not
compared with the reference model.

The check is exact only when no write is between arbitration and the queue and no issued WR
still has data to transfer. ``check`` raises NotQuiet otherwise, and ``check_when_quiet``
waits for such a cycle. The reference model answers ``read_piece(addr)`` with 64 bytes or with
a collection of allowed 64-byte values.
"""

from dataclasses import dataclass

from cocotb.handle import ArrayObject
from cocotb.triggers import FallingEdge, ReadOnly

from model import ecc as code

SEQ_MODULUS = 1 << 14

WRITE_QUEUE_NAMES = {
    "chan": "g_chan[{channel}].u_channel",
    "valid": "{chan}.u_txq.u_wr.wr_valid_q",
    "addr": "{chan}.u_txq.u_wr.wr_addr_q",
    "mask": "{chan}.u_txq.u_wr.wr_mask_q",
    "seq": "{chan}.u_txq.u_wr.wr_seq_q",
    "slot": None,
    "data": "{chan}.u_wrdata.u_buffer.g_flops.memory_q",
    "data_lsb": 64,
    # every name here must read zero for the check to be exact
    "quiet": ["{chan}.ins_valid", "{chan}.u_txq.u_ins.s2_valid_q"],
}

# dram_addr_t, first member most significant
ADDR_FIELDS = [("row", 18), ("bg", 2), ("ba", 2), ("col", 6)]
ADDR_W = sum(width for _, width in ADDR_FIELDS)
MASK_W = 64
SEQ_W = 14


class ConsistencyError(AssertionError):
    pass


class NotQuiet(Exception):
    pass


@dataclass
class Entry:
    index: int
    key: tuple
    mask: int
    seq: int
    data: bytes


@dataclass
class Result:
    entries: int = 0
    compared: int = 0
    mismatches: list = None


def _read(handle):
    value = handle.value
    if hasattr(value, "to_unsigned"):
        return value.to_unsigned()
    return int(value)


def _resolve(dut, path):
    handle = dut
    for part in path.split("."):
        name, _, index = part.partition("[")
        handle = getattr(handle, name)
        if index:
            handle = handle[int(index.rstrip("]"))]
    return handle


def _elements(handle, count, width):
    """Elements 0 to count - 1 of an unpacked array or of a packed array."""
    if isinstance(handle, ArrayObject):
        return [_read(handle[i]) for i in range(count)]
    value = _read(handle)
    return [(value >> (i * width)) & ((1 << width) - 1) for i in range(count)]


def decode_addr(value):
    fields = {}
    shift = ADDR_W
    for name, width in ADDR_FIELDS:
        shift -= width
        fields[name] = (value >> shift) & ((1 << width) - 1)
    return fields["bg"] * 4 + fields["ba"], fields["row"], fields["col"]


class WriteQueueAccess:
    """Reads one channel's write queue through WRITE_QUEUE_NAMES."""

    def __init__(self, dut, channel, names=None):
        self.names = dict(WRITE_QUEUE_NAMES, **(names or {}))
        chan = self.names["chan"].format(channel=channel)
        self.dut = dut

        def path(name):
            return name.format(channel=channel, chan=chan)

        self.valid = _resolve(dut, path(self.names["valid"]))
        self.addr = _resolve(dut, path(self.names["addr"]))
        self.mask = _resolve(dut, path(self.names["mask"]))
        self.seq = _resolve(dut, path(self.names["seq"]))
        self.slot = _resolve(dut, path(self.names["slot"])) if self.names["slot"] else None
        self.data = _resolve(dut, path(self.names["data"]))
        self.quiet = [(path(name), _resolve(dut, path(name))) for name in self.names["quiet"]]
        self.depth = len(self.valid)

    def busy(self):
        return [name for name, handle in self.quiet if _read(handle)]

    def entries(self):
        valid = _read(self.valid)
        addrs = _elements(self.addr, self.depth, ADDR_W)
        masks = _elements(self.mask, self.depth, MASK_W)
        seqs = _elements(self.seq, self.depth, SEQ_W)
        slots = _elements(self.slot, self.depth, 8) if self.slot is not None else range(self.depth)
        result = []
        for index in range(self.depth):
            if not (valid >> index) & 1:
                continue
            word = _read(self.data[slots[index]]) >> self.names["data_lsb"]
            data = (word & ((1 << 512) - 1)).to_bytes(64, "little")
            result.append(Entry(index, decode_addr(addrs[index]), masks[index], seqs[index],
                                data))
        return result


def arrival_order(entries):
    """Entries of one address, oldest first, by sequence number modulo SEQ_MODULUS."""
    base = entries[0].seq

    def age(entry):
        delta = (entry.seq - base) % SEQ_MODULUS
        return delta - SEQ_MODULUS if delta >= SEQ_MODULUS // 2 else delta

    ordered = sorted(entries, key=age)
    if ordered and (ordered[-1].seq - ordered[0].seq) % SEQ_MODULUS >= SEQ_MODULUS // 2:
        raise ConsistencyError(f"sequence numbers {[e.seq for e in entries]} of one address "
                               f"span half the modulus")
    return ordered


def complete(device, entries):
    """Pieces of the device after every entry is applied in arrival order, by (bank, row, col)."""
    by_key = {}
    for entry in entries:
        by_key.setdefault(entry.key, []).append(entry)
    pieces = {}
    for key, group in by_key.items():
        piece = bytearray(device.peek(*key))
        for entry in arrival_order(group):
            for byte in range(64):
                if (entry.mask >> byte) & 1:
                    piece[byte] = entry.data[byte]
        pieces[key] = bytes(piece)
    return pieces


# ECC image

WORD_MASK = 0xFF

UNCHECKED = "word without check byte"
STRAY = "check byte without word"
PARTIAL = "partly written word"
WRONG = "check byte differs from code"
POISON = "unexpected poison"


def ecc_image(device):
    """Memory and written-byte masks of one channel, check pieces included."""
    image = {key: bytes(piece) for key, piece in device.memory.items()}
    return image, dict(device.written)


def flipped_words(flips):
    """(bank, row, col, word) of every data word whose data or check byte was flipped."""
    found = set()
    for (bank, row, col), bit in flips:
        offset = bit >> 3
        if code.is_check_column(col):
            data_col, word = code.data_location(col, offset)
            found.add((bank, row, data_col, word))
        else:
            found.add((bank, row, col, offset >> 3))
    return found


def ecc_mismatches(image, written, unwritten, poisoned=(), tolerate=()):
    """(kind, bank, row, col, word) of every word of a touched ECC group whose data and check
    byte disagree. `unwritten(bank, row, col)` gives a piece absent from `image`."""
    def piece(key):
        return image[key] if key in image else bytes(unwritten(*key))

    groups = set()
    found = []
    for (bank, row, col), mask in written.items():
        if mask and col > code.LAST_CHECK_COLUMN:
            found.append((STRAY, bank, row, col, ((mask & -mask).bit_length() - 1) >> 3))
        elif mask:
            groups.add((bank, row, col - code.CHECK_COLUMN if code.is_check_column(col)
                        else col >> 3))
    for bank, row, index in sorted(groups):
        check_key = (bank, row, code.CHECK_COLUMN + index)
        check_written = written.get(check_key, 0)
        checks = piece(check_key)
        for col in code.group_columns(index):
            if col >= code.DATA_COLUMNS:
                continue
            key = (bank, row, col)
            data_written = written.get(key, 0)
            data_words = code.words(piece(key))
            _, base = code.check_location(col)
            for word in range(code.WORDS_PER_PIECE):
                if (bank, row, col, word) in tolerate:
                    continue
                data_bytes = (data_written >> (8 * word)) & WORD_MASK
                has_check = (check_written >> (base + word)) & 1
                kind = None
                if data_bytes and data_bytes != WORD_MASK:
                    kind = PARTIAL
                elif data_bytes and not has_check:
                    kind = UNCHECKED
                elif has_check and not data_bytes:
                    kind = STRAY
                elif data_bytes:
                    syndrome = checks[base + word] ^ code.encode(data_words[word])
                    if syndrome == code.POISON:
                        if (bank, row, col, word) not in poisoned:
                            kind = POISON
                    elif syndrome:
                        kind = WRONG
                if kind:
                    found.append((kind, bank, row, col, word))
    return found


def _matches(value, expected, ignore=0):
    """`ignore` is a mask of byte offsets that are left out of the comparison."""
    if isinstance(expected, (bytes, bytearray, memoryview)):
        expected = (bytes(expected),)
    if not ignore:
        return value in expected
    kept = ((1 << len(value)) - 1) & ~ignore
    if hasattr(expected, "allows"):
        return expected.allows(value, kept)
    return any(all(value[i] == candidate[i] for i in range(len(value)) if (kept >> i) & 1)
               for candidate in expected)


def check(dut, devices, ref_model, channel_map, extra_addresses=(), names=None,
          accesses=None, ecc=False, poisoned=(), tolerate=()):
    """Run the check on every channel; raise ConsistencyError on a mismatch."""
    result = Result(mismatches=[])
    for channel, device in enumerate(devices):
        access = accesses[channel] if accesses else WriteQueueAccess(dut, channel, names)
        busy = access.busy()
        if busy or device.writes_in_flight():
            raise NotQuiet(f"channel {channel}: {busy or 'write data in flight'}")
        entries = access.entries()
        if ecc and entries:
            raise NotQuiet(f"channel {channel}: {len(entries)} writes queued")
        result.entries += len(entries)
        completed = complete(device, entries)
        touched = set(device.memory) | set(completed)
        left_out = {}
        for key in getattr(ref_model, "blocks", {}):
            if key[0] == channel:
                touched.add(tuple(key[1:]))
        for addr in extra_addresses:
            target = channel_map.to_device(addr)
            if target[0] == channel:
                touched.add(tuple(target[1:]))
        if ecc:
            image, written = ecc_image(device)
            skip = flipped_words(device.flips)
            skip |= {w[1:] for w in tolerate if w[0] == channel}
            for kind, bank, row, col, word in ecc_mismatches(
                    image, written, device.peek,
                    {w[1:] for w in poisoned if w[0] == channel}, skip):
                result.mismatches.append(f"channel {channel} bank {bank} row {row:#x} col "
                                         f"{col:#x} word {word}: {kind}")
            touched = {key for key in touched if not code.is_check_column(key[2])}
            for bank, row, col, word in skip:
                key = (bank, row, col)
                left_out[key] = left_out.get(key, 0) | (0xFF << (8 * word))
        for key in sorted(touched):
            value = completed[key] if key in completed else device.peek(*key)
            addr = channel_map.to_addr(channel, *key)
            expected = ref_model.read_piece(addr)
            result.compared += 1
            if not _matches(value, expected, left_out.get(key, 0)):
                result.mismatches.append(
                    f"channel {channel} bank {key[0]} row {key[1]:#x} col {key[2]:#x} "
                    f"(address {addr:#x}): completed {value.hex()} is not an allowed value")
    if result.mismatches:
        raise ConsistencyError(f"{len(result.mismatches)} pieces differ, first: "
                               f"{result.mismatches[0]}")
    return result


async def check_when_quiet(dut, devices, ref_model, channel_map, clock=None, timeout=2000,
                           **options):
    """Wait for a cycle in which the check is exact and run it there.

    Returns in the read-only phase, so the caller must await a trigger before driving.
    """
    clock = clock if clock is not None else dut.clk_i
    if "accesses" not in options:
        options["accesses"] = [WriteQueueAccess(dut, channel, options.get("names"))
                               for channel in range(len(devices))]
    for _ in range(timeout):
        await FallingEdge(clock)
        await ReadOnly()
        try:
            return check(dut, devices, ref_model, channel_map, **options)
        except NotQuiet:
            continue
    raise ConsistencyError(f"no quiet cycle in {timeout} cycles")
