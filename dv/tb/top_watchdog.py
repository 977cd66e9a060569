"""A read or a write response held past the DMA watchdog's limit, with traffic on other rings."""

import struct

import cocotb
from cocotb.triggers import ClockCycles

from driver import inner_packet, sa_fields
from model import crypto, layouts
from model.header import H
from top_ecc import capture
from top_esp import add_sas, bring_up

# 2,048 cycles, well above the 200-cycle memory latency under the load these tests make
LIMIT_TICKS = 32
LIMIT_CYCLES = LIMIT_TICKS * H.WDOG_TICK_CYCLES


async def wait_timeouts(env, count, cycles=60000):
    for _ in range(cycles // 128):
        if await env.regs.read(H.REG_WDOG_TIMEOUTS) >= count:
            return env.memory.cycle
        await ClockCycles(env.dut.clk, 128)
    raise AssertionError(f"WDOG_TIMEOUTS stayed below {count}")


async def busy_rings(env, rings, sa_index, rounds, rng):
    """Outbound jobs on each of rings, a few at a time, for the length of the hold."""
    for _ in range(rounds):
        for number in rings:
            for _ in range(2):
                env.esp_out(number, sa_index, inner_packet(rng, rng.choice([200, 700, 1400])))
            await env.doorbell(number)
        await ClockCycles(env.dut.clk, 400)


async def held_response(dut, kind, seed):
    env = await bring_up(dut, seed=seed, rings=(0, 1, 2))
    rng = env.rng
    held_sa = sa_fields(rng, 900)
    other_sa = sa_fields(rng, 901)
    await add_sas(env, 0, [held_sa, other_sa])
    await env.wait_done()

    assert await env.regs.read(H.REG_WDOG_DMA) == H.WDOG_DMA_DEFAULT
    await env.regs.write(H.REG_WDOG_DMA, LIMIT_TICKS)
    assert await env.regs.read(H.REG_WDOG_DMA) == LIMIT_TICKS
    await env.regs.write(H.REG_ERR_STATUS, H.ERR_STATUS_VALID)

    # Jobs before and after the held one on ring 0, so its order is checked both ways
    for _ in range(3):
        env.esp_out(0, held_sa.index, inner_packet(rng, 600))
    packet = inner_packet(rng, 1400)
    job = env.esp_out(0, held_sa.index, packet)
    src, dst = struct.unpack(layouts.ESP_FORMAT, job.desc)[6:8]
    if kind == "read":
        # Past the 64 bytes the header fetch reads, so the lane's own read burst is held
        hold = env.memory.hold_r(src + 256, src + 288, count=1)
    else:
        length = crypto.outbound_length(held_sa.as_dict(), packet)
        hold = env.memory.hold_b(dst, dst + length, count=1)
    job.status = H.ST_TIMEOUT
    job.out_len = 0
    # Whether a failed outbound job used its sequence number is left open, as for bus errors
    env.model.sa_inexact(held_sa.index)
    for _ in range(3):
        env.esp_out(0, held_sa.index, inner_packet(rng, 600))
    await env.doorbell(0)

    traffic = cocotb.start_soon(busy_rings(env, (1, 2), other_sa.index, 8, rng))
    fired = await wait_timeouts(env, 1)
    assert hold.first_hit_cycle is not None, "the held burst was never issued"
    # The first tick can come one cycle after the burst, and the register poll adds up to
    # 128 cycles and a read
    waited = fired - hold.first_hit_cycle
    assert waited >= LIMIT_CYCLES - H.WDOG_TICK_CYCLES, f"timed out after {waited} cycles, limit {LIMIT_CYCLES}"
    assert waited <= LIMIT_CYCLES + 400, f"timed out after {waited} cycles, limit {LIMIT_CYCLES}"

    # The late response comes after the timeout and must be dropped
    await ClockCycles(dut.clk, 300)
    assert hold.sent_cycle is None, "the held response left before its release"
    hold.release()
    await traffic
    await env.wait_done()
    assert hold.sent_cycle is not None and hold.sent_cycle > fired

    assert env.scoreboard.statuses[H.ST_TIMEOUT] == 1
    assert await env.regs.read(H.REG_STATUS_COUNT_BASE + 4 * H.ST_TIMEOUT) == 1
    assert await env.regs.read(H.REG_WDOG_TIMEOUTS) == 1
    valid, unit, code, _, _ = await capture(env)
    assert valid and unit == H.UNIT_DMA and code == H.ST_TIMEOUT, f"capture unit {unit} code {code}"
    await env.regs.write(H.REG_WDOG_TIMEOUTS, 0)
    assert await env.regs.read(H.REG_WDOG_TIMEOUTS) == 0

    # Traffic on ring 0 after the late response, through the same stream
    for _ in range(4):
        env.esp_out(0, held_sa.index, inner_packet(rng, 1400))
    await env.doorbell(0)
    await env.wait_done()
    env.finish()


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def read_held_past_limit(dut):
    await held_response(dut, "read", seed=91)


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def write_response_held_past_limit(dut):
    await held_response(dut, "write", seed=92)
