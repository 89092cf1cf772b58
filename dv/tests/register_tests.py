import random

import cocotb
import pyuvm
from cocotb.triggers import FallingEdge, RisingEdge

from env.base_test import YdmTest
from env.monitor import read_int

# every word below this is swept; above it, only the chosen addresses
SWEEP_END = 0x1800
ADDRESS_BITS = 16
HIGH_SAMPLES = 128
VOLATILE = ("STATUS", "CHAN_STATUS", "CNT", "ECC_CNT")
ALL_ONES = 0xFFFFFFFF


class Transfers:
    """Completed APB transfers at the ports: write, address, PSLVERR and read data."""

    def __init__(self, dut):
        self.dut = dut
        self.seen = []
        self.task = cocotb.start_soon(self._watch())

    async def _watch(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk_i)
            if read_int(dut.apb_psel) and read_int(dut.apb_penable) \
                    and read_int(dut.apb_pready):
                self.seen.append((read_int(dut.apb_pwrite), read_int(dut.apb_paddr),
                                  read_int(dut.apb_pslverr), read_int(dut.apb_prdata)))


def volatile(register):
    return register.name.startswith(VOLATILE)


def high_addresses(regmap, seed):
    """Unmapped words above the swept range: each register with one address bit flipped,
    and a fixed sample of the rest of the space."""
    found = set()
    for register in regmap:
        for bit in range(2, ADDRESS_BITS):
            address = register.offset ^ (1 << bit)
            if address >= SWEEP_END and regmap.lookup(address) is None:
                found.add(address)
    rng = random.Random(seed)
    words = range(SWEEP_END, 1 << ADDRESS_BITS, 4)
    found.update(address for address in rng.sample(words, HIGH_SAMPLES)
                 if regmap.lookup(address) is None)
    found.add((1 << ADDRESS_BITS) - 4)
    return sorted(found)


@pyuvm.test()
class RegisterSweep(YdmTest):
    """PSLVERR and reset value of every word of the register space, unmapped writes in the
    configuration state, and byte addresses, against the register map."""

    async def bring_up(self):
        pass

    async def body(self):
        env = self.env
        regmap = self.cfg.regmap
        self.transfers = Transfers(env.dut)
        self.mismatches = []
        await env.clocks(2)

        status = await env.apb.read_fields("STATUS")
        assert status["cfg_state"] == 1, "not in the configuration state after reset"

        # reads of every word
        swept = range(0, SWEEP_END, 4)
        await self.run("read sweep", [(False, address, 0) for address in swept])

        # higher address bits
        high = high_addresses(regmap, self.seed)
        await self.run("high reads", [(False, address, 0) for address in high])

        # byte addresses
        registers = ["BUILD", "SCHED_PAGE", "TSET1_3", "SEQ_TABLE63", "ECC_CTRL",
                     f"CNT{self.cfg.num_channels - 1}_REFRESH_DEBT",
                     f"ECC_CNT{self.cfg.num_channels - 1}_CHECK_WRS"]
        words = [regmap.offset(name) for name in registers]
        words += [0x0014, regmap.ecc_counter_offset(self.cfg.num_channels - 1, 0x1C), 0x8010]
        await self.run("byte reads", [(False, word + byte, 0)
                                      for word in words for byte in (1, 2, 3)])
        age = regmap["SCHED_AGE"]
        value = age.pack(age_cap=0xABC)
        await self.run("byte write", [(True, age.offset + 2, value), (False, age.offset, 0)],
                       written={age.offset: value})
        await self.run("byte write", [(True, age.offset + 1, age.reset)])

        # unmapped writes have no effect
        unmapped = [address for address in swept if regmap.lookup(address) is None] + high
        await self.run("unmapped writes", [(True, address, ALL_ONES) for address in unmapped])
        await self.run("reset after writes",
                       [(False, register.offset, 0) for register in regmap])
        status = await env.apb.read_fields("STATUS")
        if status["cfg_state"] != 1 or status["switch_busy"]:
            self.mismatches.append(f"STATUS reads {status} after the unmapped writes")

        self.logger.info(f"{len(self.transfers.seen)} APB transfers, {len(swept)} words swept, "
                         f"{len(high)} high addresses, {len(unmapped)} unmapped writes")
        if self.mismatches:
            shown = "\n".join(self.mismatches[:24])
            raise AssertionError(f"{len(self.mismatches)} register accesses disagree with the "
                                 f"register map:\n{shown}")

    async def run(self, phase, accesses, written=None):
        """Issue (write, address, data) accesses back to back and compare each transfer at
        the ports with the register map."""
        regmap = self.cfg.regmap
        master = self.env.apb.master
        start = len(self.transfers.seen)

        # PSLVERR is judged here, so the master must not stop on it
        master.pslverr_present = False
        try:
            for write, address, data in accesses:
                if write:
                    master.write_nowait(address, data)
                else:
                    master.read_nowait(address)
            await master.wait()
        finally:
            master.pslverr_present = True
        master.clear()
        await RisingEdge(self.env.dut.clk_i)

        seen = self.transfers.seen[start:]
        assert len(seen) == len(accesses), \
            f"{phase}: {len(accesses)} APB accesses issued, {len(seen)} completed"
        for (write, address, _), (seen_write, seen_address, error, rdata) \
                in zip(accesses, seen):
            assert (seen_write, seen_address) == (write, address), \
                f"{phase}: transfer at {seen_address:#06x} seen for the access at {address:#06x}"
            kind = "write" if write else "read"
            register = regmap.lookup(address)
            expected = register is None
            if error != expected:
                name = register.name if register else "unmapped"
                self.mismatches.append(
                    f"{phase}: {kind} of {address:#06x} ({name}) gives PSLVERR {error}, "
                    f"expected {int(expected)}")
                continue
            if write or register is None or volatile(register):
                continue
            expected = (written or {}).get(register.offset, register.reset)
            if rdata != expected:
                self.mismatches.append(
                    f"{phase}: read of {address:#06x} ({register.name}) returns {rdata:#010x}, "
                    f"expected {expected:#010x}")
