"""Register settings of a test and the configuration sequence that programs them."""

import json
from dataclasses import dataclass, field
from pathlib import Path

from common.ydm_regmap import CMDS, OPS, RegMap
from model.addrmap import AddressMap
from model.timing import load_timing_sets

CASES = Path(__file__).resolve().parents[1] / "tests" / "cases"
SEQUENCES_JSON = CASES / "sequences.json"

BUILDS = {
    "small": {"num_channels": 1, "num_ports": 2, "rdq_depth": 32, "wrq_depth": 24},
    "large": {"num_channels": 4, "num_ports": 6, "rdq_depth": 64, "wrq_depth": 48},
}

# entry points in SEQ_ENTRY0 and SEQ_ENTRY1 order
ENTRIES = ("init", "switch", "pde", "pdx", "sre", "srx")


class ConfigError(AssertionError):
    pass


def load_programs(path=SEQUENCES_JSON):
    data = json.loads(Path(path).read_text())
    return data["programs"], data["wait_params"]


def encode(instruction, wait_params):
    mr_data = instruction.get("mr_data", 0)
    if instruction["op"] == "WAIT_T":
        mr_data = wait_params.index(instruction["param"])
    return ((OPS[instruction["op"]] << 28) | (CMDS[instruction.get("cmd", "NOP")] << 24)
            | (instruction.get("mr_addr", 0) << 16) | (mr_data << 8)
            | instruction.get("wait", 0))


@dataclass
class Program:
    """The sequence table image: 64 words and the entry point of every sequence."""

    words: list
    entry: dict

    @classmethod
    def build(cls, switch="switch", path=SEQUENCES_JSON):
        programs, wait_params = load_programs(path)
        words = []
        entry = {}
        for name in ENTRIES + ("calibration",):
            source = switch if name == "switch" else name
            entry[name] = len(words)
            words += [encode(i, wait_params) for i in programs[source]]
        if len(words) > 64:
            raise ConfigError(f"sequence programs need {len(words)} words, the table has 64")
        end = encode({"op": "END"}, wait_params)
        return cls(words + [end] * (64 - len(words)), entry)


@dataclass
class Settings:
    """Everything a test programs before initialization. Register fields not named keep
    their reset values."""

    build: str = "small"
    timing: list = None
    fields: dict = field(default_factory=dict)
    ports: dict = field(default_factory=dict)
    program: Program = None
    lock_cycles: int = 60
    init_point: int = 0
    ecc: bool = False
    unwritten: object = None
    initial: object = None
    # fixed read delay of the PHY beyond RL, in cycles
    read_delay: int = 0

    def __post_init__(self):
        params = BUILDS[self.build]
        self.regmap = RegMap(**params, ecc_status=self.ecc)
        self.num_channels = params["num_channels"]
        self.num_ports = params["num_ports"]
        if self.timing is None:
            self.timing = load_timing_sets()
        if self.program is None:
            self.program = Program.build()
        defaults = {
            "REF_CTRL": {"enable": 1, "per_bank": 1, "postpone_limit": 32, "pullin_limit": 8},
            "REF_CAL": {"cal_seq_entry": self.program.entry["calibration"]},
            "PHY_UPD": {"upd_window": 512},
            "PHY_LOCK": {"lock_timeout": 4096},
        }
        for name, values in defaults.items():
            self.fields.setdefault(name, {})
            for key, value in values.items():
                self.fields[name].setdefault(key, value)

    def value(self, register):
        reg = self.regmap[register]
        values = {f.name: f.reset for f in reg.fields}
        values.update(self.fields.get(register, {}))
        return reg.pack(**values)

    def field_value(self, register, name):
        return self.fields.get(register, {}).get(name, self.regmap[register].field(name).reset)

    @property
    def ecc_enabled(self):
        return self.ecc and bool(self.field_value("ECC_CTRL", "ecc_en"))

    def address_map(self):
        fields = {}
        registers = ("MAP_CHAN", "MAP_BANK", "MAP_ROWCOL", "MAP_XOR", "MAP_XOR_EN", "MAP_SIZE")
        if self.ecc:
            registers += ("ECC_CTRL",)
        for register in registers:
            reg = self.regmap[register]
            fields.update(reg.unpack(self.value(register)))
        return AddressMap.from_fields(self.num_channels, fields)

    @property
    def postpone_limit(self):
        return self.field_value("REF_CTRL", "postpone_limit")

    @property
    def interleave_disabled(self):
        return {port for port, values in self.ports.items() if values.get("interleave_dis")}

    def register_writes(self):
        """(register, value) pairs of the configuration, static settings first."""
        writes = []
        static = ("MAP_CHAN", "MAP_BANK", "MAP_ROWCOL", "MAP_XOR", "MAP_XOR_EN", "MAP_SIZE")
        if self.ecc:
            static += ("ECC_CTRL", "ECC_FILL", "ECC_INIT")
        for name in static:
            writes.append((name, self.value(name)))
        for port in range(self.num_ports):
            reg = self.regmap[f"PORT{port}"]
            values = {f.name: f.reset for f in reg.fields}
            values.update(self.ports.get(port, {}))
            writes.append((f"PORT{port}", reg.pack(**values)))
        for point, timing in enumerate(self.timing):
            for word_index, word in enumerate(timing.words()):
                writes.append((self.regmap.tset_offset(point, word_index), word))
        for name in ("SCHED_WM", "SCHED_AGE", "SCHED_PAGE", "REF_FALLBACK", "REF_TEMP",
                     "REF_TEMP_MR", "REF_DERATE", "REF_CAL", "POWER_PD_IDLE", "POWER_SR_IDLE",
                     "PHY_UPD", "PHY_LOCK", "POWER_CTRL", "REF_CTRL"):
            writes.append((name, self.value(name)))
        for index, word in enumerate(self.program.words):
            writes.append((self.regmap.seq_offset(index), word))
        entry = self.program.entry
        writes.append(("SEQ_ENTRY0", self.regmap["SEQ_ENTRY0"].pack(
            init=entry["init"], switch=entry["switch"], pde=entry["pde"], pdx=entry["pdx"])))
        writes.append(("SEQ_ENTRY1", self.regmap["SEQ_ENTRY1"].pack(
            sre=entry["sre"], srx=entry["srx"])))
        return writes


async def configure(apb, settings):
    """Program every register of `settings`."""
    for register, value in settings.register_writes():
        await apb.write(register, value)


async def initialize(apb, settings, timeout=20000):
    """Request initialization and wait for the configuration state to end."""
    ctrl = settings.regmap["CTRL"]
    await apb.write("CTRL", ctrl.pack(init=1, switch_point=settings.init_point))
    for polls in range(1, timeout // 4):
        status = await apb.read_fields("STATUS")
        if not status["cfg_state"]:
            return polls
    raise ConfigError("the controller did not leave the configuration state after CTRL.INIT")
