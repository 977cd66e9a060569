"""Register access on s_axil_* with offsets and fields taken from include/arr_regs.h."""

import logging

from cocotbext.axi import AxiLiteBus, AxiLiteMaster

from model.header import H


def ring_reg(ring, offset):
    return H.RING_REG_BASE + ring * H.RING_REG_STRIDE + offset


class ResetAbort(Exception):
    """A register access cut short because rst_n was asserted."""


class Regs:
    """32-bit register reads and writes through cocotbext-axi's AxiLiteMaster."""

    def __init__(self, dut, reset_active_low=True):
        self.master = AxiLiteMaster(
            AxiLiteBus.from_prefix(dut, "s_axil"),
            dut.clk,
            dut.rst_n,
            reset_active_level=not reset_active_low,
        )
        for channel in (self.master.write_if, self.master.read_if):
            channel.log.setLevel(logging.WARNING)

    async def read(self, offset):
        response = await self.master.read(offset, 4)
        if response is None:
            raise ResetAbort(f"read 0x{offset:04x}")
        assert response.resp == 0, f"register read 0x{offset:04x} resp {response.resp}"
        return int.from_bytes(response.data, "little")

    async def write(self, offset, value):
        response = await self.master.write(offset, (value & 0xFFFFFFFF).to_bytes(4, "little"))
        if response is None:
            raise ResetAbort(f"write 0x{offset:04x}")
        assert response.resp == 0, f"register write 0x{offset:04x} resp {response.resp}"

    async def read_ring(self, ring, offset):
        return await self.read(ring_reg(ring, offset))

    async def write_ring(self, ring, offset, value):
        await self.write(ring_reg(ring, offset), value)

    async def write64(self, offset_lo, offset_hi, value):
        await self.write(offset_lo, value & 0xFFFFFFFF)
        await self.write(offset_hi, value >> 32)
