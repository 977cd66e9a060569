"""Random-word arbiter: which buffered words are kept and which are dropped."""

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge

FAULT_WORD = 1
BOTH = 0b11


async def offer(dut, valid, word):
    await FallingEdge(dut.clk)
    dut.drbg_rand_valid.value = valid
    dut.drbg_rand_word.value = word


@cocotb.test(timeout_time=1, timeout_unit="us")
async def fault_words_while_offered(dut):
    """A usable DRBG that offers fault words (its entropy port has run dry) leaves each
    consumer a fault word for as long as it offers them. They go once it stops, good words
    stay while the DRBG is usable, and go when it fails."""
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    dut.rst_n.value = 0
    dut.drbg_usable.value = 1
    dut.drbg_rand_valid.value = 0
    dut.drbg_rand_word.value = 0
    dut.rand_ready.value = 0
    await ClockCycles(dut.clk, 3)
    dut.rst_n.value = 1

    await offer(dut, 1, FAULT_WORD)
    await ClockCycles(dut.clk, 3)
    for cycle in range(20):
        await FallingEdge(dut.clk)
        assert int(dut.rand_valid.value) == BOTH, f"a fault word dropped {cycle} cycles in"
        assert all(int(dut.rand_word.value) >> (129 * consumer) & 1 for consumer in range(2))

    await offer(dut, 0, 0)
    await FallingEdge(dut.clk)
    assert int(dut.rand_valid.value) == 0, "fault words kept once the DRBG stopped offering them"

    await offer(dut, 1, 0x5A << 1)
    await ClockCycles(dut.clk, 3)
    await offer(dut, 0, 0)
    await ClockCycles(dut.clk, 4)
    assert int(dut.rand_valid.value) == BOTH, "good words dropped while the DRBG is usable"
    dut.drbg_usable.value = 0
    await ClockCycles(dut.clk, 2)
    assert int(dut.rand_valid.value) == 0, "good words kept after the DRBG failed"
