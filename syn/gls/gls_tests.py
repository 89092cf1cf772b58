import sys
from pathlib import Path

import pyuvm
from cocotb.triggers import RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "dv" / "tests"))

from ecc_tests import EccGroupTraffic  # noqa: E402
from model.burst import pieces, slverr  # noqa: E402
from model.consistency import check_when_quiet  # noqa: E402
from traffic_tests import InitTraffic  # noqa: E402

WORD_BYTES = 0xFF


@pyuvm.test()
class NetlistInitTraffic(InitTraffic):
    """InitTraffic on the netlist, with every read checked against the reference model.

    The queue consistency check reads RTL registers by name, which the netlist does not keep,
    so it is left out."""

    consistency = False


class DrainedWriteQueue:
    """A channel's write queue once CHAN_STATUS reads it empty and every B has arrived, so
    nothing is queued or between the insertion stages."""

    def busy(self):
        return []

    def entries(self):
        return []


def word_kinds(items):
    """Counts of the words that the write items write whole and in part."""
    whole = partial = 0
    for item in items:
        if not item.write or slverr(item.ax):
            continue
        for piece in pieces(item.ax):
            need = piece.need
            for word in range(8):
                lanes = (need >> (8 * word)) & WORD_BYTES
                whole += lanes == WORD_BYTES
                partial += 0 < lanes < WORD_BYTES
    return whole, partial


@pyuvm.test()
class NetlistEccTraffic(EccGroupTraffic):
    """EccGroupTraffic on the netlist with inline ECC on, after the zero fill of one row, with
    a shorter run of random traffic that must write words both whole and in part.

    The queue consistency check reads RTL registers by name, so it is left out. Once every
    write queue reads empty in CHAN_STATUS, the memory of the device models is compared with
    the reference model instead, every written word must have the check byte of its data,
    and the inline ECC command check requires a check WR for every data WR."""

    consistency = False
    items = 16

    def traffic(self, blocks):
        per_port = super().traffic(blocks)
        whole, partial = word_kinds(item for items in per_port.values() for item in items)
        assert whole and partial, f"the traffic writes {whole} whole and {partial} partial words"
        self.logger.info(f"traffic writes {whole} whole and {partial} partial words")
        return per_port

    async def body(self):
        await super().body()
        env = self.env
        model = env.scoreboard.model
        await self.written()
        for check in env.ecc_checks:
            check.check(write_queue_empty=True)
        result = await check_when_quiet(
            None, env.devices, model, model.map, clock=env.dut.clk_i,
            accesses=[DrainedWriteQueue() for _ in env.devices], ecc=True,
            poisoned=env.poisoned, tolerate=env.tolerated)
        await RisingEdge(env.dut.clk_i)
        self.logger.info(f"device memory against the reference model: {result.compared} "
                         f"pieces compared")
