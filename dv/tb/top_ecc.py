"""SECDED errors injected into the job table, the reorder links and the SA cache, found by reads
and by the scrubber."""

import cocotb
from cocotb.triggers import ClockCycles

from driver import inner_packet, sa_fields
from model import layouts
from model.header import H
from top_esp import add_sas, bring_up
from top_replay import genuine, inbound_sa
from top_spec_hmac import add_hmac_sas, esp_job, expect_all, hmac_env, hmac_sa, ip_packet, peer
from model import hmac_spec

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


async def check_counts(env):
    counts = await status_counts(env)
    for code in range(12):
        assert counts[code] == env.scoreboard.statuses[code], f"status {code}: count {counts[code]}, records {env.scoreboard.statuses[code]}"


def watch_writes(env, job):
    """Every write that lands in the job's destination, from now on."""
    landed = []
    for address, length in job.dst:
        env.memory.on_write(address, length, lambda at, data: landed.append((at, len(data))))
    return landed


def record_of(env, job):
    return next(record for expected, record in env.scoreboard.results if expected is job)


def last_memory(value):
    return (value & H.ECC_LAST_MEMORY_MASK) >> H.ECC_LAST_MEMORY_SHIFT


def outbound_traffic(env, ring, sas, count):
    for _ in range(count):
        for fields in sas:
            env.esp_out(ring, fields.index, inner_packet(env.rng, env.rng.randrange(64, 1400)))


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
    landed = [watch_writes(env, job) for job in refused]
    await env.doorbell(0)
    await env.doorbell(1)
    await env.wait_done()
    assert all(job.status == H.ST_UNCORRECTABLE for job in refused)
    # The first of them read the bad state word at dispatch, before a number was assigned
    assert not any(landed), f"a refused job wrote its destination: {landed}"
    assert all(record_of(env, job).info == 0 for job in refused), "a refused job took a sequence number"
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
    landed = watch_writes(env, failed)
    await env.doorbell(0)
    await env.wait_done()
    assert await applied(env)
    assert not landed, f"the job with a bad key wrote its destination: {landed[:4]}"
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
    await check_counts(env)
    env.scoreboard.check_sequence_sets()
    env.finish()


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def replay_window_ecc(dut):
    env = await bring_up(dut, seed=64, rings=(0, 1))
    rng = env.rng
    await env.regs.write(H.REG_SCRUB_CFG, SCRUB_OFF)
    read_first = inbound_sa(rng, 970)
    scrubbed = inbound_sa(rng, 971)
    outbound = sa_fields(rng, 972)
    await add_sas(env, 0, [read_first, scrubbed, outbound])
    for number in range(1, 5):
        for fields in (read_first, scrubbed):
            env.esp_in(0, fields.index, genuine(rng, fields, number))
    await env.doorbell(0)
    await env.wait_done()

    # Single-bit error written with the window by a commit and corrected by the next
    # dispatch read, while the window keeps judging replays. Each commit rewrites the whole
    # window, so the error is gone before the scrubber can see it.
    await arm(env, H.MEM_SA_WINDOW, 12)
    env.esp_in(0, read_first.index, genuine(rng, read_first, 6))
    await env.doorbell(0)
    await env.wait_done()
    assert await applied(env)
    for number in (5, 2, 7, 6, 9):
        env.esp_in(0, read_first.index, genuine(rng, read_first, number))
    outbound_traffic(env, 1, [outbound], 6)
    await env.doorbell(0)
    await env.doorbell(1)
    await env.wait_done()

    # Another one, left alone while other SAs carry traffic, corrected by the scrubber
    await arm(env, H.MEM_SA_WINDOW, 200)
    env.esp_in(0, scrubbed.index, genuine(rng, scrubbed, 5))
    await env.doorbell(0)
    await env.wait_done()
    assert await applied(env)
    await env.regs.write(H.REG_SCRUB_CFG, SCRUB_FAST)
    outbound_traffic(env, 1, [outbound], 6)
    await env.doorbell(1)
    assert await wait_for(env, H.REG_ECC_CORRECTED, 1) == 1
    await env.wait_done()
    assert await env.regs.read(H.REG_ECC_UNCORRECTABLE) == 0
    await env.regs.write(H.REG_SCRUB_CFG, SCRUB_OFF)

    # Double-bit error in a window, found by the dispatch read of the next job. That job
    # fails, no later packet is judged against the lost window, and the SA is poisoned.
    await env.regs.write(H.REG_ERR_STATUS, H.ERR_STATUS_VALID)
    await arm(env, H.MEM_SA_WINDOW, 3, 40)
    env.esp_in(0, read_first.index, genuine(rng, read_first, 10))
    await env.doorbell(0)
    await env.wait_done()
    assert await applied(env)
    env.model.sas[read_first.index].poisoned = True
    failed = env.esp_in(0, read_first.index, genuine(rng, read_first, 11))
    assert failed.status == H.ST_UNCORRECTABLE
    await env.doorbell(0)
    await env.wait_done()
    valid, unit, code, _, _ = await capture(env)
    assert valid and code == H.ST_UNCORRECTABLE and unit == H.UNIT_SA, f"capture unit {unit} code {code}"
    refused = [env.esp_in(0, read_first.index, genuine(rng, read_first, number)) for number in (12, 8, 13)]
    outbound_traffic(env, 1, [outbound], 4)
    await env.doorbell(0)
    await env.doorbell(1)
    await env.wait_done()
    assert all(job.status == H.ST_UNCORRECTABLE for job in refused)

    # Double-bit error found by the scrubber before any read. The poisoned SA above keeps its
    # bad window, so the scrubber may report either entry, but both are windows.
    await env.regs.write(H.REG_ECC_UNCORRECTABLE, 0)
    await arm(env, H.MEM_SA_WINDOW, 100, 101)
    env.esp_in(0, scrubbed.index, genuine(rng, scrubbed, 8))
    await env.doorbell(0)
    await env.wait_done()
    assert await applied(env)
    await env.regs.write(H.REG_SCRUB_CFG, SCRUB_FAST)
    outbound_traffic(env, 1, [outbound], 4)
    await env.doorbell(1)
    await wait_for(env, H.REG_ECC_UNCORRECTABLE, 1)
    last = await env.regs.read(H.REG_ECC_LAST)
    assert last & H.ECC_LAST_VALID and last & H.ECC_LAST_IN_SA, f"ECC_LAST 0x{last:08x}"
    assert last_memory(last) == H.MEM_SA_WINDOW, f"ECC_LAST 0x{last:08x}"
    await env.wait_done()
    await wait_passes(env, 1, sa=True)
    await ClockCycles(dut.clk, 2000)
    env.model.sas[scrubbed.index].poisoned = True
    late = [env.esp_in(1, scrubbed.index, genuine(rng, scrubbed, number)) for number in (9, 7)]
    await env.doorbell(1)
    await env.wait_done()
    assert all(job.status == H.ST_UNCORRECTABLE for job in late)

    # sa_add replaces both, and their windows start again from zero
    await env.regs.write(H.REG_SCRUB_CFG, SCRUB_OFF)
    replacements = [inbound_sa(rng, read_first.index), inbound_sa(rng, scrubbed.index)]
    await add_sas(env, 0, replacements)
    for fields in replacements:
        for number in (1, 3, 2, 3):
            env.esp_in(1, fields.index, genuine(rng, fields, number))
    await env.doorbell(1)
    await env.wait_done()
    await check_counts(env)
    env.finish()


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def victim_buffer_ecc(dut):
    env = await bring_up(dut, seed=65, rings=(0, 1))
    rng = env.rng
    await env.regs.write(H.REG_SCRUB_CFG, SCRUB_OFF)
    flushed = sa_fields(rng, 990)
    other = sa_fields(rng, 991)
    await add_sas(env, 0, [flushed, other])
    outbound_traffic(env, 0, [flushed], 3)
    outbound_traffic(env, 1, [other], 3)
    await env.doorbell(0)
    await env.doorbell(1)
    await env.wait_done()
    record = env.model.sa_base + 512 * flushed.index

    # Single-bit error in the first write-back beat of a flush. The write-back reads it
    # corrected, so the host record holds the model's state, and the scrubber fixes it.
    await arm(env, H.MEM_VICTIM, 20)
    env.sa_flush(0, flushed.index)
    outbound_traffic(env, 1, [other], 4)
    await env.doorbell(0)
    await env.doorbell(1)
    await env.wait_done()
    assert await applied(env)
    state = layouts.sa_state(env.memory.read(record, 512))
    assert state.seq == env.model.sas[flushed.index].seq == 3, f"written-back seq {state.seq}"
    await env.regs.write(H.REG_SCRUB_CFG, SCRUB_FAST)
    outbound_traffic(env, 1, [other], 4)
    await env.doorbell(1)
    assert await wait_for(env, H.REG_ECC_CORRECTED, 1) == 1
    await env.wait_done()
    await env.regs.write(H.REG_SCRUB_CFG, SCRUB_OFF)

    # Double-bit error in the write-back beat of a dirty outbound SA. The write-back reads
    # it first, the flush fails and the SA is poisoned, so no sequence number is reused.
    outbound_traffic(env, 0, [flushed], 2)
    await env.doorbell(0)
    await env.wait_done()
    await env.regs.write(H.REG_ERR_STATUS, H.ERR_STATUS_VALID)
    await arm(env, H.MEM_VICTIM, 3, 40)
    flush = env.sa_flush(0, flushed.index)
    flush.status = H.ST_UNCORRECTABLE
    await env.doorbell(0)
    await env.wait_done()
    assert await applied(env)
    env.model.sas[flushed.index].poisoned = True
    refused = []
    for _ in range(3):
        refused.append(env.esp_out(0, flushed.index, inner_packet(rng, 300)))
    outbound_traffic(env, 1, [other], 3)
    await env.doorbell(0)
    await env.doorbell(1)
    await env.wait_done()
    assert all(job.status == H.ST_UNCORRECTABLE for job in refused)

    # The damaged word stays in the buffer, so the scrubber finds and locates it too
    await env.regs.write(H.REG_SCRUB_CFG, SCRUB_FAST)
    await wait_for(env, H.REG_ECC_UNCORRECTABLE, 1)
    last = await env.regs.read(H.REG_ECC_LAST)
    assert last & H.ECC_LAST_VALID and last & H.ECC_LAST_IN_SA, f"ECC_LAST 0x{last:08x}"
    assert last_memory(last) == H.MEM_VICTIM and (last & H.ECC_LAST_INDEX_MASK) % 8 == 0, f"ECC_LAST 0x{last:08x}"
    await env.regs.write(H.REG_SCRUB_CFG, SCRUB_OFF)

    # sa_add replaces the SA and it counts from 1 again
    replacement = sa_fields(rng, flushed.index)
    await add_sas(env, 0, [replacement])
    outbound_traffic(env, 1, [replacement, other], 3)
    await env.doorbell(1)
    await env.wait_done()
    await check_counts(env)
    env.scoreboard.check_sequence_sets()
    env.finish()


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def hmac_state_ecc_writes_nothing(dut):
    """A double-bit error in an SA's HMAC states, written by the fill of its first job, fails
    that job in each direction with uncorrectable memory error. Neither job writes its
    destination, the inbound one moves no window, and the SA stays poisoned until sa_add."""
    env = await hmac_env(dut, seed=66, rings=(0, 1))
    rng = env.rng
    await env.regs.write(H.REG_SCRUB_CFG, SCRUB_OFF)
    outbound = hmac_sa(rng, 7601, hmac_spec.CIPHER_NULL, H.AUTH_SHA256_128)
    inbound = hmac_sa(rng, 7602, hmac_spec.CIPHER_NULL, H.AUTH_SHA384_192, inbound=True, replay=True)
    expect_all(await add_hmac_sas(env, 0, [outbound, inbound]))

    for fields, opcode in ((outbound, H.OP_ESP_OUT), (inbound, H.OP_ESP_IN)):
        await env.regs.write(H.REG_ERR_STATUS, H.ERR_STATUS_VALID | H.ERR_STATUS_OVERFLOW)
        await arm(env, H.MEM_SA_AUTH, 6, 30)
        packet = ip_packet(rng, 4, 300)
        if opcode == H.OP_ESP_IN:
            packet = peer(fields, packet, 5)
        # The model takes the SA as poisoned from this job on, which is what the block does
        env.model.sas[fields.index].poisoned = True
        failed = esp_job(env, 1, opcode, fields.index, packet)
        assert failed.status == H.ST_UNCORRECTABLE
        landed = watch_writes(env, failed)
        await env.doorbell(1)
        await env.wait_done()
        assert await applied(env), "the fill did not take the injection"
        assert not landed, f"the job with bad HMAC states wrote its destination: {landed[:4]}"
        valid, unit, code, _, _ = await capture(env)
        assert valid and code == H.ST_UNCORRECTABLE and unit == H.UNIT_SA, f"capture unit {unit} code {code}"

    # Both SAs refuse until sa_add replaces them
    refused = [esp_job(env, 1, H.OP_ESP_OUT, outbound.index, ip_packet(rng, 4, 200)),
               esp_job(env, 1, H.OP_ESP_IN, inbound.index, peer(inbound, ip_packet(rng, 4, 200), 6))]
    await env.doorbell(1)
    await env.wait_done()
    assert all(job.status == H.ST_UNCORRECTABLE for job in refused)
    expect_all(await add_hmac_sas(env, 0, [outbound, inbound]))
    jobs = [esp_job(env, 1, H.OP_ESP_OUT, outbound.index, ip_packet(rng, 6, 500)),
            esp_job(env, 1, H.OP_ESP_IN, inbound.index, peer(inbound, ip_packet(rng, 4, 500), 5))]
    expect_all(jobs)
    await env.doorbell(1)
    await env.wait_done()
    await check_counts(env)
    env.finish()


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def reorder_link_ecc_under_traffic(dut):
    """Errors in the reorder link words, injected while three rings carry traffic. A single-bit
    error is corrected, so every record comes in order. A double-bit error halts the ring of
    the job whose link it is: that job and those behind it write no record, the capture and
    RING_LOST name it, and the other rings complete. A soft reset brings the ring back."""
    env = await bring_up(dut, seed=67, rings=(0, 1, 2))
    rng = env.rng
    await env.regs.write(H.REG_SCRUB_CFG, SCRUB_OFF)
    sas = [sa_fields(rng, 1010 + k) for k in range(3)]
    await add_sas(env, 0, sas)

    # Single-bit error in the link written when a job joins a busy ring
    await arm(env, H.MEM_REORDER, 4)
    outbound_traffic(env, 1, [sas[1]], 12)
    outbound_traffic(env, 2, [sas[2]], 12)
    await env.doorbell(1)
    await env.doorbell(2)
    await env.wait_done()
    assert await applied(env), "no link write took the injection"
    assert await env.regs.read(H.REG_ECC_UNCORRECTABLE) == 0
    assert await env.regs.read(H.REG_RING_HALTS) == 0
    await env.regs.write(H.REG_SCRUB_CFG, SCRUB_FAST)
    # Slots are reused in free-list order, so the damaged word is still there for the scrubber
    await wait_passes(env, 2)
    assert await env.regs.read(H.REG_ECC_CORRECTED) == 1
    assert await env.regs.read(H.REG_ECC_UNCORRECTABLE) == 0
    await env.regs.write(H.REG_SCRUB_CFG, SCRUB_OFF)

    # Double-bit error. Ring 2 takes the first link write, because its jobs are posted
    # before ring 1's doorbell.
    await env.regs.write(H.REG_ERR_STATUS, H.ERR_STATUS_VALID | H.ERR_STATUS_OVERFLOW)
    delivered = env.scoreboard.completed[2]
    await arm(env, H.MEM_REORDER, 2, 9)
    outbound_traffic(env, 2, [sas[2]], 6)
    await env.doorbell(2)
    for _ in range(10_000 // 32):
        if await applied(env):
            break
        await ClockCycles(dut.clk, 32)
    else:
        raise AssertionError("no link write took the injection")
    outbound_traffic(env, 1, [sas[1]], 8)
    await env.doorbell(1)
    await env.wait_done([1])
    await ClockCycles(dut.clk, 3000)

    halted = await env.regs.read(H.REG_RING_HALTED_LO)
    lost = await env.regs.read(H.REG_RING_LOST_LO)
    assert halted == 1 << 2 and lost == 1 << 2, f"RING_HALTED 0x{halted:x} RING_LOST 0x{lost:x}"
    status = await env.regs.read_ring(2, H.RING_STATUS)
    assert status & H.RING_STATUS_HALTED, f"STATUS 0x{status:x}"
    assert env.scoreboard.completed[2] == delivered, "ring 2 wrote a record after its link was lost"
    valid, unit, code, info, _ = await capture(env)
    assert valid and unit == H.UNIT_SCHED and code == H.ST_UNCORRECTABLE, f"capture unit {unit} code {code}"
    assert (info & H.ERR_INFO_RING_MASK) >> H.ERR_INFO_RING_SHIFT == 2
    assert await env.regs.read(H.REG_STATUS) & H.STATUS_FATAL
    await env.regs.write(H.REG_SCRUB_CFG, SCRUB_FAST)
    await wait_for(env, H.REG_ECC_UNCORRECTABLE, 1)
    last = await env.regs.read(H.REG_ECC_LAST)
    assert last & H.ECC_LAST_VALID and not last & H.ECC_LAST_IN_SA and last_memory(last) == H.MEM_REORDER, f"ECC_LAST 0x{last:08x}"
    assert last & H.ECC_LAST_INDEX_MASK == info & H.ERR_INFO_JOB_MASK, f"ECC_LAST 0x{last:08x}, ERR_INFO 0x{info:x}"

    # Only a soft reset frees the ring's stranded jobs
    env.scoreboard.forget()
    await env.soft_reset()
    assert not await env.regs.read(H.REG_RING_HALTED_LO)
    await env.configure()
    for number in (0, 1, 2):
        await env.setup_ring(number)
    fresh = [sa_fields(rng, 1020 + k) for k in range(2)]
    await add_sas(env, 0, fresh)
    outbound_traffic(env, 2, fresh, 3)
    await env.doorbell(2)
    await env.wait_done()
    env.finish()
