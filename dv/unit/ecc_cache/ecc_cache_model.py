"""Reference model of the channel's ECC cache, one call of step() per controller cycle.

Every output of a cycle is formed from the state at the start of that cycle, and every change
takes effect at its end. Groups are any hashable values, lines are 0..LINES-1.
"""

from dataclasses import dataclass, field

LINES = 16
WORDS = 8
WORD_BYTES = 8
LINE_BYTES = WORDS * WORD_BYTES


@dataclass
class Cycle:
    """What the cache sees in one cycle. Absent items are None."""
    lookup: object = None          # group in insertion stage 1
    check_rd: object = None        # group of a check RD
    data_rd: tuple = None          # (group, line) of a data RD
    retire: int = None             # line of an RD leaving the fifo head
    fill: tuple = None             # (line, word list, {word: 8 bytes})
    update: tuple = None           # (group, {byte index: value})
    read: tuple = None             # (line, word)
    flush: bool = False            # empty the cache, RDs in flight stay counted
    keep: int = None               # line of the oldest urgent read, never the victim


@dataclass
class Outputs:
    lookup_hit: bool = False
    lookup_line: int = None
    ready: bool = False
    alloc: tuple = None            # (group, line) of this cycle's check RD
    alloc_prev: tuple = None
    evict: int = None              # line whose group was replaced
    update_line: int = None


@dataclass
class EccCacheModel:
    max_reads: int = 64
    tag: list = field(default_factory=list)
    pins: list = field(default_factory=list)
    recency: list = field(default_factory=list)
    data: list = field(default_factory=list)
    alloc_prev: tuple = None
    read_result: bytes = None

    def __post_init__(self):
        self.reset()

    def reset(self):
        self.tag = [None] * LINES
        self.pins = [0] * LINES
        # least recently used first, lower line first after reset
        self.recency = list(range(LINES))
        # storage is not reset, None marks a byte never written since the model started
        if not self.data:
            self.data = [[None] * LINE_BYTES for _ in range(LINES)]
        self.alloc_prev = None
        self.read_result = None

    def held(self, group):
        """Line holding the group, or None."""
        lines = [line for line in range(LINES) if self.tag[line] == group]
        assert len(lines) <= 1, f"model holds {group} in lines {lines}"
        return lines[0] if lines else None

    def replaceable(self, line, keep=None):
        return self.pins[line] == 0 and line != keep

    def victim(self, keep=None):
        for line in self.recency:
            if self.replaceable(line, keep):
                return line
        return None

    def step(self, cyc):
        out = Outputs()

        if cyc.lookup is not None:
            line = self.held(cyc.lookup)
            out.lookup_hit = line is not None
            out.lookup_line = line
        out.ready = any(self.replaceable(line, cyc.keep) for line in range(LINES))
        out.alloc_prev = self.alloc_prev

        # check rd: the group's own line, or the victim
        new_tag = None
        touch = None
        if cyc.check_rd is not None:
            line = self.held(cyc.check_rd)
            if line is None:
                line = self.victim(cyc.keep)
                assert line is not None, "check RD with every line pinned or kept"
                if self.tag[line] is not None:
                    out.evict = line
                new_tag = (line, cyc.check_rd)
            out.alloc = (cyc.check_rd, line)
            touch = line
        if cyc.data_rd is not None:
            group, line = cyc.data_rd
            assert touch is None, "two reads in one cycle"
            assert self.tag[line] == group, f"data RD of {group} names line {line}"
            touch = line

        if cyc.update is not None:
            out.update_line = self.held(cyc.update[0])

        read_result = self.read_result
        if cyc.read is not None:
            line, word = cyc.read
            assert self.pins[line] > 0, "read of an unpinned line"
            read_result = self.data[line][word * WORD_BYTES:(word + 1) * WORD_BYTES]

        # end of cycle
        if cyc.flush:
            assert new_tag is None and cyc.data_rd is None, "flush with a read"
            self.tag = [None] * LINES
        if new_tag is not None:
            self.tag[new_tag[0]] = new_tag[1]
        if touch is not None:
            self.recency.remove(touch)
            self.recency.append(touch)
            self.pins[touch] += 1
            assert self.pins[touch] <= self.max_reads
        if cyc.retire is not None:
            assert self.pins[cyc.retire] > 0, "retire of an unpinned line"
            self.pins[cyc.retire] -= 1
        assert cyc.fill is None or cyc.update is None
        if cyc.fill is not None:
            line, words, values = cyc.fill
            for word in words:
                self.data[line][word * WORD_BYTES:(word + 1) * WORD_BYTES] = list(values[word])
        if cyc.update is not None and out.update_line is not None:
            for index, value in cyc.update[1].items():
                self.data[out.update_line][index] = value
        self.alloc_prev = None if cyc.flush else out.alloc
        self.read_result = read_result
        return out

