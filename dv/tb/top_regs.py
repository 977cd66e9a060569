"""Register reset values, access rules and the first access after reset."""

import cocotb
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge, with_timeout

from driver import Env
from model import choices
from model.header import H
from regs import ring_reg

RESET_OUTPUTS = [
    "s_axil_awready", "s_axil_wready", "s_axil_bvalid", "s_axil_arready", "s_axil_rvalid",
    "m_axi_awvalid", "m_axi_wvalid", "m_axi_bready", "m_axi_arvalid", "m_axi_rready",
]

CONFIG_RESET = choices.CONFIG_ENGINE_BITS | 64 << H.CONFIG_RINGS_SHIFT | 256 << H.CONFIG_JOBS_SHIFT

GLOBAL_RESET = {
    H.REG_ID: H.BLOCK_ID,
    H.REG_CONFIG: CONFIG_RESET,
    H.REG_CTRL: 0,
    H.REG_STATUS: 0,
    H.REG_SA_BASE_LO: 0,
    H.REG_SA_BASE_HI: 0,
    H.REG_KEY_STATUS: 0,
    H.REG_ERR_STATUS: 0,
    H.REG_ERR_INFO: 0,
    H.REG_ERR_ADDR_LO: 0,
    H.REG_ERR_ADDR_HI: 0,
    H.REG_ERR_IRQ_ADDR_LO: 0,
    H.REG_ERR_IRQ_ADDR_HI: 0,
    H.REG_ERR_IRQ_DATA: 0,
    H.REG_SA_IRQ_ADDR_LO: 0,
    H.REG_SA_IRQ_ADDR_HI: 0,
    H.REG_SA_IRQ_DATA: 0,
    H.REG_SCRATCH: choices.UNLISTED_RESET_VALUE,
    H.REG_ECC_INJECT: 0,
    H.REG_SCRUB_CFG: (H.SCRUB_INTERVAL_DEFAULT << H.SCRUB_CFG_INTERVAL_SHIFT) | H.SCRUB_CFG_ENABLE,
    H.REG_ECC_CORRECTED: 0,
    H.REG_ECC_UNCORRECTABLE: 0,
    H.REG_ECC_LAST: 0,
    H.REG_WDOG_DMA: H.WDOG_DMA_DEFAULT,
    H.REG_WDOG_TIMEOUTS: 0,
    **{H.REG_STATUS_COUNT_BASE + 4 * code: 0 for code in range(12)},
    H.REG_DRBG_CMD: 0,
    H.REG_DRBG_STATUS: 0,
    H.REG_DRBG_RCT_CUTOFF: H.DRBG_RCT_CUTOFF_DEFAULT,
    H.REG_DRBG_APT_CUTOFF: H.DRBG_APT_CUTOFF_DEFAULT,
    H.REG_DRBG_RESEED_INTERVAL: H.DRBG_RESEED_INTERVAL_DEFAULT,
    H.REG_DRBG_EXTRA_BASE: 0,
}

RING_RESET = {
    H.RING_BASE_LO: 0,
    H.RING_BASE_HI: 0,
    H.RING_SIZE: choices.UNLISTED_RESET_VALUE,
    H.RING_HEAD: 0,
    H.RING_TAIL: 0,
    H.RING_CQ_BASE_LO: 0,
    H.RING_CQ_BASE_HI: 0,
    H.RING_CQ_SIZE: choices.UNLISTED_RESET_VALUE,
    H.RING_CQ_HEAD: 0,
    H.RING_CQ_TAIL: 0,
    H.RING_STATUS: 0,
    H.RING_CFG: 32 << H.RING_CFG_LIMIT_SHIFT,
    H.RING_IRQ_ADDR_LO: 0,
    H.RING_IRQ_ADDR_HI: 0,
    H.RING_IRQ_DATA: 0,
    H.RING_IRQ_CFG: 32 << H.RING_IRQ_CFG_COUNT_SHIFT,
    H.RING_IRQ_TIMER: 0,
    H.RING_ERROR: 0,
}

UNMAPPED = [0x0050, 0x0130, 0x0158, 0x01FC, 0x1FFC, ring_reg(0, 0x4C), ring_reg(5, 0x7C), ring_reg(64, 0), 0xFFFC]


async def check_idle_in_reset(dut, cycles):
    for _ in range(cycles):
        await RisingEdge(dut.clk)
        await ReadOnly()
        busy = [name for name in RESET_OUTPUTS if str(getattr(dut, name).value) not in ("0",)]
        assert not busy, f"outputs not low during reset: {busy}"


async def first_access_after_reset(env):
    """Release rst_n, hold a read of ID from the first cycle and check when it is taken."""
    dut = env.dut
    ready_edges = []

    async def watch():
        for edge in range(1, 12):
            await RisingEdge(dut.clk)
            await ReadOnly()
            if str(dut.s_axil_arready.value) == "1":
                ready_edges.append(edge)

    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    watcher = cocotb.start_soon(watch())
    value = await with_timeout(env.regs.read(H.REG_ID), 200, "ns")
    await watcher
    assert value == H.BLOCK_ID, f"ID read 0x{value:08x} in the first access after reset"
    assert ready_edges, "s_axil_arready never rose after reset"
    assert ready_edges[0] >= 3, f"s_axil_arready high on edge {ready_edges[0]} after rst_n rose"
    return value


async def reset_values(env, rings=(0, 1, 31, 63)):
    problems = []
    for offset, expected in GLOBAL_RESET.items():
        value = await env.regs.read(offset)
        if value != expected:
            problems.append(f"global 0x{offset:04x} = 0x{value:08x}, expected 0x{expected:08x}")
    for ring in rings:
        for offset, expected in RING_RESET.items():
            value = await env.regs.read_ring(ring, offset)
            if value != expected:
                problems.append(f"ring {ring} +0x{offset:02x} = 0x{value:08x}, expected 0x{expected:08x}")
    return problems


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def reset_and_first_access(dut):
    env = Env(dut, seed=11)
    await env.hold_inputs_in_reset()
    await check_idle_in_reset(dut, 10)
    await first_access_after_reset(env)
    problems = await reset_values(env)
    assert not problems, "\n".join(problems)


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def access_rules(dut):
    env = Env(dut, seed=12)
    await env.start()
    regs = env.regs

    for offset in UNMAPPED:
        assert await regs.read(offset) == 0, f"unmapped 0x{offset:04x} reads nonzero"

    for value in (0xFFFFFFFF, 0xA5A5_5A5A, 0):
        await regs.write(H.REG_SCRATCH, value)
        assert await regs.read(H.REG_SCRATCH) == value

    await regs.write(H.REG_ID, 0)
    await regs.write(H.REG_CONFIG, 0)
    assert await regs.read(H.REG_ID) == H.BLOCK_ID
    config = await regs.read(H.REG_CONFIG)

    await regs.write64(H.REG_SA_BASE_LO, H.REG_SA_BASE_HI, 0x0000_0123_4567_8000 & ~0x1FF)
    assert await regs.read(H.REG_SA_BASE_LO) == 0x4567_8000 & ~0x1FF
    assert await regs.read(H.REG_SA_BASE_HI) == 0x123

    # stopped ring: configuration is writable
    await regs.write_ring(7, H.RING_BASE_LO, 0x1234_5640)
    await regs.write_ring(7, H.RING_SIZE, 9)
    await regs.write_ring(7, H.RING_CQ_SIZE, 4)
    assert await regs.read_ring(7, H.RING_BASE_LO) == 0x1234_5640
    assert await regs.read_ring(7, H.RING_SIZE) == 9
    assert await regs.read_ring(7, H.RING_CQ_SIZE) == 4
    await regs.write_ring(7, H.RING_HEAD, 5)
    assert await regs.read_ring(7, H.RING_HEAD) == 0, "HEAD is read-only"

    # a neighbouring ring is untouched
    assert await regs.read_ring(6, H.RING_BASE_LO) == 0
    assert await regs.read_ring(8, H.RING_SIZE) == choices.UNLISTED_RESET_VALUE

    # started ring: BASE and SIZE ignore writes
    await env.configure(key=False)
    await env.setup_ring(3, size_log2=4, cq_log2=4)
    assert await regs.read_ring(3, H.RING_STATUS) & H.RING_STATUS_STARTED
    await regs.write_ring(3, H.RING_SIZE, 10)
    await regs.write_ring(3, H.RING_BASE_LO, 0x40)
    assert await regs.read_ring(3, H.RING_SIZE) == 4, "SIZE changed while started"
    assert await regs.read_ring(3, H.RING_BASE_LO) == env.rings[3].base & 0xFFFFFFFF
    await env.ring_command(3, H.RING_CMD_STOP)
    await ClockCycles(dut.clk, 20)
    assert not await regs.read_ring(3, H.RING_STATUS) & H.RING_STATUS_STARTED
    await regs.write_ring(3, H.RING_SIZE, 10)
    assert await regs.read_ring(3, H.RING_SIZE) == 10

    # device key is never readable
    await env.load_device_key()
    for offset in range(0, 0x50, 4):
        value = await regs.read(offset)
        for start in range(0, 29, 4):
            word = int.from_bytes(env.device_key[start : start + 4], "little")
            assert value != word or word == 0, f"device key word visible at 0x{offset:04x}"
    env.finish()
    assert config == CONFIG_RESET, f"CONFIG 0x{config:08x} after a write, expected 0x{CONFIG_RESET:08x}"
