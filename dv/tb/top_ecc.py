"""SECDED errors injected into the job table and the SA cache, found by reads and by the scrubber."""

import cocotb
from cocotb.triggers import ClockCycles

from driver import inner_packet, sa_fields
from model.header import H
from top_esp import add_sas, bring_up

SCRUB_FAST = (1 << H.SCRUB_CFG_INTERVAL_SHIFT) | H.SCRUB_CFG_ENABLE
SCRUB_OFF = 1 << H.SCRUB_CFG_INTERVAL_SHIFT


def inject(memory, first, second=None):
    word = H.ECC_INJECT_ARM | (memory << H.ECC_INJECT_MEMORY_SHIFT) | (first << H.ECC_INJECT_FIRST_SHIFT)
    if second is not None:
        word |= H.ECC_INJECT_SECOND_EN | (second << H.ECC_INJECT_SECOND_SHIFT)
    return word


async def arm(env, memory, first, second=None):
    await env.regs.write(H.REG_ECC_INJECT, inject(memory, first, second))
    value = await env.regs.read(H.REG_ECC_INJECT)
    assert value & H.ECC_INJECT_ARM, f"injection not armed: 0x{value:08x}"


async def applied(env):
    value = await env.regs.read(H.REG_ECC_INJECT)
    return not value & H.ECC_INJECT_ARM


async def wait_for(env, register, minimum, cycles=200000):
    for _ in range(cycles // 256):
        value = await env.regs.read(register)
        if value >= minimum:
            return value
        await ClockCycles(env.dut.clk, 256)
    raise AssertionError(f"register 0x{register:04x} stayed below {minimum}")


async def wait_passes(env, count, sa=False, cycles=400000):
    """Wait until the scrubber has finished count more passes over one memory."""
    def passes(value):
        return value >> H.SCRUB_PASSES_SA_SHIFT if sa else value & H.SCRUB_PASSES_JOB_MASK

    start = passes(await env.regs.read(H.REG_SCRUB_PASSES))
    for _ in range(cycles // 256):
        if (passes(await env.regs.read(H.REG_SCRUB_PASSES)) - start) % 0x10000 >= count:
            return
        await ClockCycles(env.dut.clk, 256)
    raise AssertionError("scrubber made no progress")


async def capture(env):
    status = await env.regs.read(H.REG_ERR_STATUS)
    info = await env.regs.read(H.REG_ERR_INFO)
    address = await env.regs.read(H.REG_ERR_ADDR_HI) << 32 | await env.regs.read(H.REG_ERR_ADDR_LO)
    unit = (status & H.ERR_STATUS_UNIT_MASK) >> H.ERR_STATUS_UNIT_SHIFT
    code = (status & H.ERR_STATUS_CODE_MASK) >> H.ERR_STATUS_CODE_SHIFT
    return bool(status & H.ERR_STATUS_VALID), unit, code, info, address


async def status_counts(env):
    return [await env.regs.read(H.REG_STATUS_COUNT_BASE + 4 * code) for code in range(12)]


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def job_table_ecc_under_traffic(dut):
    env = await bring_up(dut, seed=61, rings=(0, 1, 2))
    rng = env.rng
    await env.regs.write(H.REG_SCRUB_CFG, SCRUB_FAST)
    sas = [sa_fields(rng, 940 + k) for k in range(3)]
    await add_sas(env, 0, sas)

    async def traffic(jobs_per_ring):
        for number in (1, 2):
            for _ in range(jobs_per_ring):
                env.esp_out(number, sas[number].index, inner_packet(rng, rng.randrange(64, 1400)))
            await env.doorbell(number)

    # Single-bit error in a result word, found and corrected by the scrubber
    await arm(env, H.MEM_JOB_RESULT, 17)
    env.esp_out(0, sas[0].index, inner_packet(rng, 500))
    await env.doorbell(0)
    await env.wait_done([0])
    assert await applied(env)
    await traffic(8)
    assert await wait_for(env, H.REG_ECC_CORRECTED, 1) == 1
    await env.wait_done()

    # Single-bit error in a descriptor word under traffic on every ring
    await arm(env, H.MEM_JOB_INFO, 90)
    for _ in range(6):
        env.esp_out(0, sas[0].index, inner_packet(rng, rng.randrange(64, 1400)))
    await env.doorbell(0)
    await traffic(10)
    await env.wait_done()
    assert await applied(env)
    await wait_passes(env, 2)
    assert await env.regs.read(H.REG_ECC_CORRECTED) == 2, "descriptor word error not corrected once"
    assert await env.regs.read(H.REG_ECC_UNCORRECTABLE) == 0

    # Every record so far was as the model says, and each was counted under its status
    counts = await status_counts(env)
    for code in range(12):
        assert counts[code] == env.scoreboard.statuses[code], f"status {code}: count {counts[code]}, records {env.scoreboard.statuses[code]}"

    # Double-bit error in a result word: the retirement read finds it before the scrubber
    await env.regs.write(H.REG_SCRUB_CFG, SCRUB_OFF)
    await arm(env, H.MEM_JOB_RESULT, 3, 40)
    victim = env.esp_out(0, sas[0].index, inner_packet(rng, 300))
    victim.status = H.ST_UNCORRECTABLE
    victim.out_len = 0
    await env.doorbell(0)
    await env.wait_done([0])
    await traffic(6)
    await env.wait_done()
    valid, unit, code, info, _ = await capture(env)
    assert valid and code == H.ST_UNCORRECTABLE and unit == H.UNIT_SCHED, f"capture unit {unit} code {code}"
    assert (info & H.ERR_INFO_RING_MASK) >> H.ERR_INFO_RING_SHIFT == 0
    slot = info & H.ERR_INFO_JOB_MASK
    assert await env.regs.read(H.REG_STATUS) & H.STATUS_FATAL

    # The word stays bad until its slot is written again, so the scrubber finds it too
    await env.regs.write(H.REG_SCRUB_CFG, SCRUB_FAST)
    await wait_for(env, H.REG_ECC_UNCORRECTABLE, 1)
    last = await env.regs.read(H.REG_ECC_LAST)
    assert last & H.ECC_LAST_VALID and not last & H.ECC_LAST_IN_SA
    assert last & H.ECC_LAST_INDEX_MASK == slot, f"ECC_LAST 0x{last:08x}, slot {slot}"
    assert await env.regs.read(H.REG_ECC_CORRECTED) == 2
    env.finish()


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def sa_state_ecc_dirty_outbound(dut):
    env = await bring_up(dut, seed=62, rings=(0, 1))
    rng = env.rng
    await env.regs.write(H.REG_SCRUB_CFG, SCRUB_OFF)
    victim = sa_fields(rng, 950)
    other = sa_fields(rng, 951)
    scrubbed = sa_fields(rng, 952)
    await add_sas(env, 0, [victim, other, scrubbed])
    for fields in (victim, other, scrubbed):
        env.esp_out(0, fields.index, inner_packet(rng, 400))
    await env.doorbell(0)
    await env.wait_done()

    # Single-bit error in the victim's state word, corrected by the scrubber
    await arm(env, H.MEM_SA_STATE, 30)
    env.esp_out(0, victim.index, inner_packet(rng, 400))
    await env.doorbell(0)
    await env.wait_done()
    assert await applied(env)
    await env.regs.write(H.REG_SCRUB_CFG, SCRUB_FAST)
    assert await wait_for(env, H.REG_ECC_CORRECTED, 1) == 1
    await env.regs.write(H.REG_SCRUB_CFG, SCRUB_OFF)
    for _ in range(3):
        env.esp_out(0, victim.index, inner_packet(rng, 400))
    await env.doorbell(0)
    await env.wait_done()

    # Double-bit error in the dirty outbound state, found by the next lookup. The state is
    # lost and the host record is open, so every later job of the SA fails until sa_add.
    await env.regs.write(H.REG_ERR_STATUS, H.ERR_STATUS_VALID)
    await arm(env, H.MEM_SA_STATE, 5, 9)
    env.esp_out(0, victim.index, inner_packet(rng, 400))
    await env.doorbell(0)
    await env.wait_done()
    assert await applied(env)
    env.model.sas[victim.index].poisoned = True
    refused = []
    for _ in range(4):
        refused.append(env.esp_out(0, victim.index, inner_packet(rng, 300)))
        env.esp_out(1, other.index, inner_packet(rng, 800))
    await env.doorbell(0)
    await env.doorbell(1)
    await env.wait_done()
    assert all(job.status == H.ST_UNCORRECTABLE for job in refused)
    valid, unit, code, _, _ = await capture(env)
    assert valid and code == H.ST_UNCORRECTABLE and unit == H.UNIT_SA, f"capture unit {unit} code {code}"

    # Double-bit error found by the scrubber before any lookup. The victim's bad word may
    # still be in its entry, so a whole pass is waited for before the SA is used again.
    await env.regs.write(H.REG_ECC_UNCORRECTABLE, 0)
    await arm(env, H.MEM_SA_STATE, 100, 101)
    env.esp_out(0, scrubbed.index, inner_packet(rng, 400))
    await env.doorbell(0)
    await env.wait_done()
    assert await applied(env)
    await env.regs.write(H.REG_SCRUB_CFG, SCRUB_FAST)
    await wait_for(env, H.REG_ECC_UNCORRECTABLE, 1)
    last = await env.regs.read(H.REG_ECC_LAST)
    assert last & H.ECC_LAST_VALID and last & H.ECC_LAST_IN_SA, f"ECC_LAST 0x{last:08x}"
    await wait_passes(env, 1, sa=True)
    await ClockCycles(dut.clk, 2000)
    env.model.sas[scrubbed.index].poisoned = True
    late = [env.esp_out(1, scrubbed.index, inner_packet(rng, 200)) for _ in range(2)]
    env.esp_out(1, other.index, inner_packet(rng, 200))
    await env.doorbell(1)
    await env.wait_done()
    assert all(job.status == H.ST_UNCORRECTABLE for job in late)

    # sa_add replaces both, and traffic resumes with fresh numbers
    replacements = [sa_fields(rng, victim.index), sa_fields(rng, scrubbed.index)]
    await add_sas(env, 0, replacements)
    for fields in replacements:
        for _ in range(3):
            job = env.esp_out(1, fields.index, inner_packet(rng, 500))
            assert job.status == H.ST_SUCCESS
    await env.doorbell(1)
    await env.wait_done()
    env.scoreboard.check_sequence_sets()
    env.finish()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def sa_key_ecc_fails_job(dut):
    env = await bring_up(dut, seed=63, rings=(0, 1))
    rng = env.rng
    await env.regs.write(H.REG_SCRUB_CFG, SCRUB_OFF)
    other = sa_fields(rng, 960)
    single = sa_fields(rng, 961)
    victim = sa_fields(rng, 962)
    await add_sas(env, 0, [other, single, victim])

    # Single-bit error in the lane 0 key copy, written by the fill of the job's SA and
    # corrected on its key read. The block is idle, so the job goes to lane 0.
    await arm(env, H.MEM_SA_KEYS, 70)
    env.esp_out(0, single.index, inner_packet(rng, 600))
    await env.doorbell(0)
    await env.wait_done()
    assert await applied(env)
    await env.regs.write(H.REG_SCRUB_CFG, SCRUB_FAST)
    assert await wait_for(env, H.REG_ECC_CORRECTED, 1) == 1
    await env.regs.write(H.REG_SCRUB_CFG, SCRUB_OFF)

    # Double-bit error in the lane 0 key copy. The job that reads it fails and writes no
    # record of success, and the SA is poisoned from then on.
    await env.regs.write(H.REG_ERR_STATUS, H.ERR_STATUS_VALID)
    await arm(env, H.MEM_SA_KEYS, 3, 40)
    failed = env.esp_out(0, victim.index, inner_packet(rng, 700))
    failed.status = H.ST_UNCORRECTABLE
    failed.out_len = 0
    await env.doorbell(0)
    await env.wait_done()
    assert await applied(env)
    valid, unit, code, _, _ = await capture(env)
    assert valid and code == H.ST_UNCORRECTABLE and unit == H.UNIT_SA, f"capture unit {unit} code {code}"
    assert await env.regs.read(H.REG_STATUS) & H.STATUS_FATAL

    env.model.sas[victim.index].poisoned = True
    refused = []
    for _ in range(3):
        refused.append(env.esp_out(0, victim.index, inner_packet(rng, 300)))
        env.esp_out(1, other.index, inner_packet(rng, 900))
        env.esp_out(1, single.index, inner_packet(rng, 200))
    await env.doorbell(0)
    await env.doorbell(1)
    await env.wait_done()
    assert all(job.status == H.ST_UNCORRECTABLE for job in refused)

    # sa_add replaces the poisoned SA and its jobs succeed again
    replacement = sa_fields(rng, victim.index)
    await add_sas(env, 0, [replacement])
    for _ in range(3):
        job = env.esp_out(1, replacement.index, inner_packet(rng, 500))
        assert job.status == H.ST_SUCCESS
    await env.doorbell(1)
    await env.wait_done()
    counts = await status_counts(env)
    for code in range(12):
        assert counts[code] == env.scoreboard.statuses[code], f"status {code}: count {counts[code]}, records {env.scoreboard.statuses[code]}"
    env.scoreboard.check_sequence_sets()
    env.finish()
