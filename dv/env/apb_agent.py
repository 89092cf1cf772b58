"""APB agent: cocotbext-apb master with register access by name through the register map."""

import logging

from cocotbext.apb import Apb4Bus, ApbMaster
from pyuvm import uvm_component


class ApbAgent(uvm_component):
    def build_phase(self):
        self.master = None
        self.regmap = None
        self.accesses = []

    def attach(self, dut, clock, regmap):
        bus = Apb4Bus.from_prefix(dut, "apb")
        self.master = ApbMaster(bus, clock)
        self.master.log.setLevel(logging.WARNING)
        self.regmap = regmap

    def offset(self, register):
        if isinstance(register, str):
            return self.regmap.offset(register)
        return register

    async def write(self, register, value, strb=-1, error=False):
        """Write a register by name or offset; `error` is the PSLVERR the access must give."""
        offset = self.offset(register)
        await self.master.write(offset, value, strb=strb, error_expected=error)
        self.accesses.append(("write", offset, value, error))

    async def read(self, register, error=False):
        offset = self.offset(register)
        data = await self.master.read(offset, error_expected=error)
        value = int.from_bytes(data, "little")
        self.accesses.append(("read", offset, value, error))
        return value

    async def write_fields(self, register, **fields):
        """Read-modify-write of some fields of a register."""
        reg = self.regmap[register]
        values = reg.unpack(await self.read(register))
        values.update(fields)
        await self.write(register, reg.pack(**{k: v for k, v in values.items()
                                                if reg.field(k).access != "RO"}))

    async def read_fields(self, register):
        return self.regmap[register].unpack(await self.read(register))
