"""rst_n and soft reset in mid-traffic, and poisoned SAs afterwards."""

import cocotb
from cocotb.triggers import ClockCycles

from driver import inbound_packet, inner_packet, sa_fields
from model import layouts
from model.header import H
from top_esp import add_sas, bring_up
from top_regs import GLOBAL_RESET, check_idle_in_reset, first_access_after_reset, reset_values

RINGS = (0, 1, 2, 3)


async def start_traffic(env, outbound, inbound, jobs_per_ring=12):
    rng = env.rng
    seq = 1
    for number in RINGS[1:]:
        for _ in range(jobs_per_ring):
            env.esp_out(number, outbound[number % len(outbound)].index, inner_packet(rng, 1400))
            env.esp_in(number, inbound.index, inbound_packet(inbound, inner_packet(rng, 600), seq))
            seq += 1
        await env.doorbell(number)


async def recover(env, outbound, untouched):
    """After either reset: used SAs refuse with uncorrectable error until sa_add replaces them."""
    rng = env.rng
    await env.configure()
    for number in RINGS:
        await env.setup_ring(number)

    refused = [env.esp_out(1, fields.index, inner_packet(rng, 200)) for fields in outbound]
    fresh = env.esp_out(2, untouched.index, inner_packet(rng, 200))
    await env.doorbell(1)
    await env.doorbell(2)
    await env.wait_done()
    poisoned = [job for job in refused if job.status == H.ST_UNCORRECTABLE]
    assert poisoned, "no SA used before the reset was refused"
    assert fresh.status == H.ST_SUCCESS

    replacements = [sa_fields(rng, job.sa_index) for job in poisoned]
    await add_sas(env, 0, replacements)
    for fields in replacements:
        for _ in range(3):
            job = env.esp_out(3, fields.index, inner_packet(rng, 500))
            assert job.status == H.ST_SUCCESS
    await env.doorbell(3)
    await env.wait_done()


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def rst_n_mid_traffic(dut):
    env = await bring_up(dut, seed=51, rings=RINGS)
    rng = env.rng
    outbound = [sa_fields(rng, 900 + k) for k in range(3)]
    inbound = sa_fields(rng, 910, inbound=True)
    untouched = sa_fields(rng, 911)
    await add_sas(env, 0, outbound + [inbound, untouched])
    await start_traffic(env, outbound, inbound)
    while sum(env.scoreboard.completed[number] for number in RINGS[1:]) < 6:
        await ClockCycles(dut.clk, 64)

    dut.rst_n.value = 0
    env.memory.hold_reset(True)
    await check_idle_in_reset(dut, 6)
    env.memory.hold_reset(False)
    env.after_block_reset()
    await first_access_after_reset(env)
    problems = await reset_values(env, rings=RINGS)

    await recover(env, outbound, untouched)
    env.finish()
    assert not problems, "\n".join(problems)


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def soft_reset_mid_traffic(dut):
    env = await bring_up(dut, seed=52, rings=RINGS)
    rng = env.rng
    outbound = [sa_fields(rng, 920 + k) for k in range(3)]
    inbound = sa_fields(rng, 930, inbound=True)
    untouched = sa_fields(rng, 931)
    await add_sas(env, 0, outbound + [inbound, untouched])
    await start_traffic(env, outbound, inbound)
    while sum(env.scoreboard.completed[number] for number in RINGS[1:]) < 6:
        await ClockCycles(dut.clk, 64)

    # no write may land anywhere once the soft reset is done
    await env.soft_reset()
    value = await env.regs.read(H.REG_SCRATCH)
    assert value == GLOBAL_RESET[H.REG_SCRATCH]
    env.memory.disallow_writes(f"dst{env.epoch}")
    for number in RINGS:
        env.memory.disallow_writes(f"cq{number}")
    env.epoch += 1
    settled = len(env.memory.write_log)
    await ClockCycles(dut.clk, 3000)
    assert len(env.memory.write_log) == settled, f"writes after soft reset: {env.memory.write_log[settled:settled + 3]}"
    assert env.memory.reads_in_flight == 0 and env.memory.writes_in_flight == 0

    problems = await reset_values(env, rings=RINGS)
    assert not await env.regs.read(H.REG_STATUS) & H.STATUS_SOFT_RESET_BUSY

    await recover(env, outbound, untouched)
    for fields in outbound:
        state = layouts.sa_state(env.memory.read(env.model.sa_base + 512 * fields.index, 512))
        assert state.state_index == fields.index
    env.finish()
    assert not problems, "\n".join(problems)
