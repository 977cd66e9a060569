"""Uncorrectable and corrected SECDED errors in the SA cache and the job table, written from the
interface specification (error manager, error injection, scrubbing, SA records)."""

import struct

import cocotb
from cocotb.triggers import ClockCycles

from driver import inner_packet, sa_fields
from model import ecc_rules, hmac_spec, layouts
from model.header import H
from top_ecc import SCRUB_FAST, SCRUB_OFF, applied, arm, capture, last_memory, wait_passes
from top_esp import add_sas
from top_replay import genuine, inbound_sa
from top_spec_hmac import add_hmac_sas, hmac_env, hmac_sa
from top_spec_status import INIT_CYCLES, clear_counts, check_counts

PATTERN = bytes([0xA5, 0x3C, 0x5A, 0xC3]) * 16
CMD, TARGET, OTHER = 0, 1, 2
RINGS = (CMD, TARGET, OTHER)
# Time we give the SA cache to drop an entry after the scrubber hands it over. The
# specification gives no bound, so this is a generous margin and not a figure to check.
REPAIR_CYCLES = 1000
# Many passes over the SA cache at the shortest scrub interval
SCRUB_LIMIT = 150_000


async def setup(dut, seed):
    env = await hmac_env(dut, seed=seed, rings=RINGS)
    await env.regs.write(H.REG_SCRUB_CFG, SCRUB_OFF)
    # an injection armed while the SA cache is still clearing its memories lands there
    await ClockCycles(dut.clk, INIT_CYCLES)
    return env


async def reset_error_state(env):
    await env.regs.write(H.REG_ERR_STATUS, H.ERR_STATUS_VALID | H.ERR_STATUS_OVERFLOW)
    await env.regs.write(H.REG_ECC_CORRECTED, 0)
    await env.regs.write(H.REG_ECC_UNCORRECTABLE, 0)
    await env.regs.write(H.REG_ECC_LAST, 0)


def destination(job):
    fields = struct.unpack(layouts.ESP_FORMAT, job.desc)
    assert fields[10] == 0, "guarded jobs use a flat output buffer"
    return fields[7], fields[8]


def guard(env, job):
    """Fill the job's output buffer with a pattern that a job writing nothing leaves alone."""
    address, length = destination(job)
    env.memory.write(address, (PATTERN * (length // len(PATTERN) + 1))[:length])
    return job


def refused(env, ring, sa_index, packet, note, keeps_number=False):
    """An outbound job that must end with uncorrectable memory error and write nothing.

    One refused at dispatch counts nothing against its SA and reports info 0. One that
    failed on its key or HMAC states keeps its number, and the specification does not say
    whether its info carries it, so either is taken."""
    sa = env.model.sas[sa_index]
    saved = ecc_rules.counters(sa)
    job = env.esp_out(ring, sa_index, packet)
    if keeps_number:
        job.allowed_info = {0, job.seq & 0xFFFFFFFF}
    else:
        ecc_rules.restore(sa, saved)
    return guard(env, ecc_rules.refuse(job, note))


def record_of(env, job):
    for expected, record in env.scoreboard.delivered:
        if expected is job:
            return record
    raise AssertionError(f"no record for {job.note or job.cookie}")


def check_untouched(env, jobs):
    for job in jobs:
        address, length = destination(job)
        if env.memory.read(address, length) != (PATTERN * (length // len(PATTERN) + 1))[:length]:
            env.scoreboard.error(f"{job.note}: output buffer written")
        record = record_of(env, job)
        if record.info not in getattr(job, "allowed_info", {0}):
            env.scoreboard.error(f"{job.note}: info 0x{record.info:x}")


def background(env, fields, count):
    for _ in range(count):
        env.esp_out(OTHER, fields.index, inner_packet(env.rng, env.rng.randrange(200, 1400)))


async def run(env, rings=(TARGET, OTHER)):
    for number in rings:
        await env.doorbell(number)
    await env.wait_done()


async def check_capture(env, note, units=(H.UNIT_SA,), address=None):
    """The first-error capture holds an uncorrectable memory error of the unit. A wrong
    capture is reported at the end of the case, so the checks behind it still run."""
    valid, unit, code, _, captured = await capture(env)
    if not (valid and code == H.ST_UNCORRECTABLE and unit in units):
        env.scoreboard.error(f"{note}: capture valid {valid} unit {unit} code {code}")
    elif address is not None and captured != address:
        env.scoreboard.error(f"{note}: ERR_ADDR 0x{captured:x}, expected the entry {address}")
    if valid and not await env.regs.read(H.REG_STATUS) & H.STATUS_FATAL:
        env.scoreboard.error(f"{note}: STATUS.FATAL clear after an uncorrectable capture")
    await env.regs.write(H.REG_ERR_STATUS, H.ERR_STATUS_VALID | H.ERR_STATUS_OVERFLOW)


async def scrub_find(env, memory, traffic=None):
    """Run the scrubber, optionally beside traffic, until it finds one uncorrectable SA word;
    returns the entry index from ECC_LAST."""
    passes = await env.regs.read(H.REG_SCRUB_PASSES)
    await env.regs.write(H.REG_SCRUB_CFG, SCRUB_FAST)
    if traffic:
        background(env, traffic, 6)
        await env.doorbell(OTHER)
    for _ in range(SCRUB_LIMIT // 256):
        if await env.regs.read(H.REG_ECC_UNCORRECTABLE):
            break
        await ClockCycles(env.dut.clk, 256)
    else:
        now = await env.regs.read(H.REG_SCRUB_PASSES)
        valid, unit, code, _, captured = await capture(env)
        raise AssertionError(f"the scrubber found no error in memory {memory} in {SCRUB_LIMIT} cycles (SCRUB_PASSES "
                             f"0x{passes:08x} before, 0x{now:08x} after, ECC_CORRECTED {await env.regs.read(H.REG_ECC_CORRECTED)}, "
                             f"capture valid {valid} unit {unit} code {code} ERR_ADDR 0x{captured:x})")
    last = await env.regs.read(H.REG_ECC_LAST)
    await env.regs.write(H.REG_SCRUB_CFG, SCRUB_OFF)
    await env.wait_done()
    assert await env.regs.read(H.REG_ECC_UNCORRECTABLE) == 1, "more than one uncorrectable word found"
    assert last & H.ECC_LAST_VALID and last & H.ECC_LAST_IN_SA, f"ECC_LAST 0x{last:08x}"
    assert last_memory(last) == memory, f"ECC_LAST 0x{last:08x} names memory {last_memory(last)}, expected {memory}"
    index = last & H.ECC_LAST_INDEX_MASK
    entries = H.ECC_LAST_SA_POISON_BASE
    assert index < entries or memory == H.MEM_SA_POISON, f"ECC_LAST index {index} is not an entry"
    await ClockCycles(env.dut.clk, REPAIR_CYCLES)
    return index


async def later_passes(env, note, at_least=0, at_most=None):
    """Two more scrub passes over the SA cache, with the number of uncorrectable words they
    find checked. A repair rewrites only the tag and the state word's valid bit, so a
    damaged state, parameter, key or HMAC word stays until a fill writes its entry again and
    each pass counts it, while a damaged tag or poison word is rewritten by its repair."""
    before = await env.regs.read(H.REG_ECC_UNCORRECTABLE)
    await env.regs.write(H.REG_SCRUB_CFG, SCRUB_FAST)
    await wait_passes(env, 2, sa=True)
    await env.regs.write(H.REG_SCRUB_CFG, SCRUB_OFF)
    found = await env.regs.read(H.REG_ECC_UNCORRECTABLE) - before
    if found < at_least or (at_most is not None and found > at_most):
        last = await env.regs.read(H.REG_ECC_LAST)
        env.scoreboard.error(f"{note}: two later passes found {found} uncorrectable words (ECC_LAST 0x{last:08x})")
    await env.regs.write(H.REG_ECC_UNCORRECTABLE, 0)
    await env.regs.write(H.REG_ERR_STATUS, H.ERR_STATUS_VALID | H.ERR_STATUS_OVERFLOW)


async def armed_by(env, memory, first, second, post):
    """Arm an injection, post the jobs that make the next write, and check they took it."""
    await arm(env, memory, first, second)
    jobs = post()
    await run(env, (CMD, TARGET))
    assert await applied(env), f"no write took the injection for memory {memory}"
    return jobs


def dirty(env, fields, count=2):
    for _ in range(count):
        env.esp_out(TARGET, fields.index, inner_packet(env.rng, 400))


async def replaced(env, sa_list, hmac=False, note=None):
    """sa_add gives each SA a fresh generation, whose numbers start again at 1. With a note,
    two scrub passes run between the sa_add and the jobs, and their repairs of the old
    damaged words must poison nothing."""
    if hmac:
        await add_hmac_sas(env, CMD, sa_list)
    else:
        await add_sas(env, CMD, sa_list)
    if note:
        await later_passes(env, note, at_least=1)
    for fields in sa_list:
        for _ in range(2):
            job = env.esp_out(TARGET, fields.index, inner_packet(env.rng, 500))
            assert job.status == H.ST_SUCCESS, job.note
    await run(env)


def assert_open(env, fields):
    assert ecc_rules.host_open(env.memory.read, env.model.sa_base, fields.index), (
        f"SA {fields.index} changed state but its host record is not marked open")


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def sa_state_double_errors(dut):
    env = await setup(dut, seed=1301)
    rng = env.rng
    traffic = sa_fields(rng, 7620)
    dirty_sa = sa_fields(rng, 7601)
    clean_sa = sa_fields(rng, 7702)
    scrubbed = sa_fields(rng, 7843)
    await add_sas(env, CMD, [traffic, dirty_sa, clean_sa, scrubbed])
    background(env, traffic, 2)
    dirty(env, dirty_sa)
    dirty(env, scrubbed)
    await run(env)
    assert_open(env, dirty_sa)
    await reset_error_state(env)
    before = await clear_counts(env)
    failed = []

    # A dirty state word found by the scrubber under traffic before any lookup. The
    # state word is lost, so the SA is poisoned by its next fill, which finds the host
    # record open.
    await armed_by(env, H.MEM_SA_STATE, 72 + 5, 72 + 9, lambda: dirty(env, scrubbed, 1))
    assert_open(env, scrubbed)
    entry = await scrub_find(env, H.MEM_SA_STATE, traffic)
    await check_capture(env, "scrubbed state word", address=entry)
    ecc_rules.entry_lost(env.model, scrubbed.index, state_readable=False)
    for position in range(2):
        failed.append(guard(env, env.esp_out(TARGET, scrubbed.index, inner_packet(rng, 300))))
        assert failed[-1].status == H.ST_UNCORRECTABLE
        failed[-1].note = f"job {position + 1} after the scrubber lost a dirty state"
    background(env, traffic, 3)
    await run(env)

    # A dirty state word written by a state update and met by the next lookup under traffic
    await reset_error_state(env)
    await armed_by(env, H.MEM_SA_STATE, 5, 9, lambda: dirty(env, dirty_sa, 1))
    failed.append(refused(env, TARGET, dirty_sa.index, inner_packet(rng, 600), "lookup of a dirty state word with two bad bits"))
    background(env, traffic, 6)
    await run(env)
    await check_capture(env, "dirty state word at lookup")
    ecc_rules.entry_lost(env.model, dirty_sa.index, state_readable=False)
    for position in range(2):
        failed.append(guard(env, env.esp_out(TARGET, dirty_sa.index, inner_packet(rng, 300))))
        assert failed[-1].status == H.ST_UNCORRECTABLE, failed[-1].note
        failed[-1].note = f"job {position + 1} after the lost dirty state"
    background(env, traffic, 3)
    await run(env)

    # A fresh SA whose fill writes the damaged state word, met by the dispatch of the job
    # that filled it. The specification lets the open mark be written at any time before
    # the first change, so the SA's next fill either finds it and poisons the SA or goes on
    # from the closed host record, and the model follows the host record here.
    await reset_error_state(env)
    failed += await armed_by(env, H.MEM_SA_STATE, 3, 40, lambda: [refused(
        env, TARGET, clean_sa.index, inner_packet(rng, 300), "fill of a clean SA with a damaged state word")])
    await check_capture(env, "clean state word at lookup")
    ecc_rules.entry_lost(env.model, clean_sa.index, state_readable=False)
    after = [env.esp_out(TARGET, clean_sa.index, inner_packet(rng, 300)) for _ in range(2)]
    dut._log.info("clean SA after its lost state word: host record %s, model expects status %d",
                  "open" if ecc_rules.host_open(env.memory.read, env.model.sa_base, clean_sa.index) else "closed", after[0].status)
    await run(env)
    assert await env.regs.read(H.REG_ECC_UNCORRECTABLE) == 0, "the scrubber is off but ECC_UNCORRECTABLE counted"

    check_untouched(env, failed)
    await replaced(env, [dirty_sa, scrubbed], note="state words")
    await check_counts(env, before)
    env.finish()


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def sa_parameters_double_errors(dut):
    env = await setup(dut, seed=1302)
    rng = env.rng
    traffic = sa_fields(rng, 7620)
    damaged = sa_fields(rng, 7611)
    deleted = sa_fields(rng, 7853)
    await add_sas(env, CMD, [traffic, deleted])
    background(env, traffic, 2)
    dirty(env, deleted, 1)
    await run(env)
    await reset_error_state(env)
    before = await clear_counts(env)

    # Every fill's parameters are read by the dispatch of the job that filled them, so the
    # scrubber can meet damaged parameters first only in an entry that sa_delete cleared.
    # It reports the entry and poisons nothing, because the cleared state is not valid.
    await arm(env, H.MEM_SA_PARAMS, 20, 30)
    env.sa_delete(CMD, deleted.index)
    await run(env, (CMD,))
    assert await applied(env), "sa_delete of a cached SA did not take the injection"
    entry = await scrub_find(env, H.MEM_SA_PARAMS, traffic)
    await check_capture(env, "parameters of a cleared entry", address=entry)

    # Parameters written by the fill of a fresh SA and met by the dispatch of the job that
    # filled it, under traffic. The state word is still good, so the SA is poisoned at once
    # even though nothing changed since sa_add.
    await reset_error_state(env)
    await add_sas(env, CMD, [damaged])
    await arm(env, H.MEM_SA_PARAMS, 5, 9)
    failed = [refused(env, TARGET, damaged.index, inner_packet(rng, 700), "fill with damaged parameters")]
    background(env, traffic, 6)
    await run(env)
    assert await applied(env), "the fill did not take the injection"
    ecc_rules.entry_lost(env.model, damaged.index, state_readable=True)
    for position in range(2):
        failed.append(guard(env, env.esp_out(TARGET, damaged.index, inner_packet(rng, 300))))
        assert failed[-1].status == H.ST_UNCORRECTABLE
        failed[-1].note = f"job {position + 1} on the poisoned SA"
    background(env, traffic, 3)
    await run(env)
    await check_capture(env, "parameters at lookup")
    assert await env.regs.read(H.REG_ECC_UNCORRECTABLE) == 0, "the scrubber is off but ECC_UNCORRECTABLE counted"

    check_untouched(env, failed)
    await replaced(env, [damaged, deleted], note="parameters")
    await check_counts(env, before)
    env.finish()


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def sa_key_double_errors(dut):
    env = await setup(dut, seed=1303)
    rng = env.rng
    traffic = sa_fields(rng, 7620)
    damaged = sa_fields(rng, 7631)
    scrubbed = sa_fields(rng, 7873)
    await add_sas(env, CMD, [traffic, damaged, scrubbed])
    background(env, traffic, 2)
    await run(env, (OTHER,))
    await reset_error_state(env)
    before = await clear_counts(env)
    failed = []

    # The fill of a job refused at dispatch for its output size reads no key, so the
    # damaged copy waits in a valid entry for the scrubber, which poisons the SA
    packet = inner_packet(rng, 500)
    refusal = guard(env, env.esp_out(TARGET, scrubbed.index, packet, dst_len=len(packet)))
    refusal.note = "output larger than dst_len"
    assert refusal.status == H.ST_MALFORMED
    await arm(env, H.MEM_SA_KEYS, 72 * 2 + 7, 72 * 2 + 50)
    await run(env, (TARGET,))
    assert await applied(env), "the fill did not take the injection"
    entry = await scrub_find(env, H.MEM_SA_KEYS, traffic)
    await check_capture(env, "scrubbed key copy", address=entry)
    ecc_rules.entry_lost(env.model, scrubbed.index, state_readable=True)
    for position in range(2):
        failed.append(guard(env, env.esp_out(TARGET, scrubbed.index, inner_packet(rng, 300))))
        assert failed[-1].status == H.ST_UNCORRECTABLE
        failed[-1].note = f"job {position + 1} after the scrubber found the key error"
    await run(env)

    # Lane 0's key copy of a fresh SA written by its fill. A job on lane 1 reads the other
    # copy and succeeds, so jobs go one at a time until one meets the damaged copy.
    await reset_error_state(env)
    await arm(env, H.MEM_SA_KEYS, 3, 40)
    for attempt in range(4):
        packet = inner_packet(rng, 600)
        sa = env.model.sas[damaged.index]
        saved = ecc_rules.counters(sa)
        job = env.esp_out(TARGET, damaged.index, packet)
        success = ecc_rules.counters(sa)
        ecc_rules.restore(sa, saved)
        candidate = ecc_rules.refuse(type(job)(**job.__dict__), f"key read of the damaged copy, attempt {attempt + 1}")
        job.candidates = [candidate, type(job)(**job.__dict__)]
        job.allowed_info = {0, job.seq & 0xFFFFFFFF}
        guard(env, job)
        if attempt == 0:
            background(env, traffic, 6)
        await run(env)
        if record_of(env, job).status == H.ST_UNCORRECTABLE:
            job.note = candidate.note
            failed.append(job)
            break
        ecc_rules.restore(sa, success)
    else:
        raise AssertionError("no job met the damaged lane 0 key copy in four tries")
    assert await applied(env)
    # The specification does not say whether the SA cache or the ESP engine reports a key
    # read error
    await check_capture(env, "key read", units=(H.UNIT_SA, H.UNIT_ESP))
    ecc_rules.entry_lost(env.model, damaged.index, state_readable=True)
    for position in range(2):
        failed.append(guard(env, env.esp_out(TARGET, damaged.index, inner_packet(rng, 300))))
        assert failed[-1].status == H.ST_UNCORRECTABLE
        failed[-1].note = f"job {position + 1} after the key error"
    background(env, traffic, 3)
    await run(env)

    check_untouched(env, failed)
    check_untouched(env, [refusal])
    await replaced(env, [damaged, scrubbed], note="keys")
    await check_counts(env, before)
    env.finish()


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def hmac_state_double_errors(dut):
    env = await setup(dut, seed=1304)
    rng = env.rng
    traffic = sa_fields(rng, 7620)
    damaged = hmac_sa(rng, 7641, hmac_spec.CIPHER_NULL, H.AUTH_SHA256_128)
    scrubbed = hmac_sa(rng, 7883, hmac_spec.CIPHER_NULL, H.AUTH_SHA512_256, esn=True)
    await add_sas(env, CMD, [traffic])
    await add_hmac_sas(env, CMD, [damaged, scrubbed])
    # the traffic SA is cached before any injection, so no fill of it takes one
    background(env, traffic, 2)
    await run(env, (OTHER,))
    await reset_error_state(env)
    before = await clear_counts(env)
    failed = []

    # A fill for a job refused at dispatch for its output size reads no HMAC state, so the
    # scrubber meets the damaged word first and poisons the SA
    packet = inner_packet(rng, 500)
    refusal = guard(env, env.esp_out(TARGET, scrubbed.index, packet, dst_len=len(packet)))
    refusal.note = "output larger than dst_len"
    assert refusal.status == H.ST_MALFORMED
    await arm(env, H.MEM_SA_AUTH, 72 + 11, 72 + 12)
    await run(env, (TARGET,))
    assert await applied(env), "the fill did not take the injection"
    entry = await scrub_find(env, H.MEM_SA_AUTH, traffic)
    await check_capture(env, "scrubbed HMAC states", address=entry)
    ecc_rules.entry_lost(env.model, scrubbed.index, state_readable=True)
    for position in range(2):
        failed.append(guard(env, env.esp_out(TARGET, scrubbed.index, inner_packet(rng, 300))))
        assert failed[-1].status == H.ST_UNCORRECTABLE
        failed[-1].note = f"job {position + 1} after the scrubber found the HMAC state error"
    await run(env)

    # HMAC states written by the fill of a fresh SA, met by the job's auth read under traffic
    await reset_error_state(env)
    await arm(env, H.MEM_SA_AUTH, 3, 40)
    failed.append(refused(env, TARGET, damaged.index, inner_packet(rng, 800), "HMAC states with two bad bits", keeps_number=True))
    background(env, traffic, 6)
    await run(env)
    assert await applied(env), "the fill did not take the injection"
    await check_capture(env, "HMAC state read", units=(H.UNIT_SA, H.UNIT_ESP))
    ecc_rules.entry_lost(env.model, damaged.index, state_readable=True)
    for position in range(2):
        failed.append(guard(env, env.esp_out(TARGET, damaged.index, inner_packet(rng, 300))))
        assert failed[-1].status == H.ST_UNCORRECTABLE
        failed[-1].note = f"job {position + 1} after the HMAC state error"
    background(env, traffic, 3)
    await run(env)

    check_untouched(env, failed)
    check_untouched(env, [refusal])
    await replaced(env, [damaged, scrubbed], hmac=True, note="HMAC states")
    await check_counts(env, before)
    env.finish()


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def sa_tag_double_errors(dut):
    env = await setup(dut, seed=1305)
    rng = env.rng
    traffic = sa_fields(rng, 7620)
    looked_up = sa_fields(rng, 7651)
    scrubbed = sa_fields(rng, 7893)
    await add_sas(env, CMD, [traffic, looked_up, scrubbed])
    background(env, traffic, 2)
    await run(env, (OTHER,))
    await reset_error_state(env)
    before = await clear_counts(env)
    failed = []

    # The block reads a tag written by a fill while it still serves the job that filled it,
    # before any scrub, so the scrubber meets a damaged tag first only in a way cleared by
    # sa_delete. It reports the entry and poisons nothing, because the cleared state is not
    # valid.
    env.esp_out(TARGET, scrubbed.index, inner_packet(rng, 400))
    await run(env, (TARGET,))
    await arm(env, H.MEM_SA_TAGS, 0, 25)
    env.sa_delete(CMD, scrubbed.index)
    await run(env, (CMD,))
    assert await applied(env), "sa_delete of a cached SA did not take the injection"
    entry = await scrub_find(env, H.MEM_SA_TAGS, traffic)
    await check_capture(env, "tag of a cleared way", address=entry)

    # The fill of a job writes its SA's tag with two bad bits. The specification does not
    # say when a tag is read, so that job may succeed on the fill it started or fail.
    await reset_error_state(env)
    await arm(env, H.MEM_SA_TAGS, 3, 10)
    sa = env.model.sas[looked_up.index]
    saved = ecc_rules.counters(sa)
    first = env.esp_out(TARGET, looked_up.index, inner_packet(rng, 400))
    success = ecc_rules.counters(sa)
    ecc_rules.restore(sa, saved)
    first.candidates = [type(first)(**first.__dict__), ecc_rules.refuse(type(first)(**first.__dict__), "job whose fill wrote a bad tag")]
    await run(env, (TARGET,))
    assert await applied(env), "the fill did not take the injection"

    # The next lookup cannot match the damaged tag. The specification does not say what a
    # lookup does with one, but either way the SA must not be used again: its host record
    # is open, so a refill is poisoned, and a repair of the entry poisons it too.
    if record_of(env, first).status == H.ST_SUCCESS:
        ecc_rules.restore(sa, success)
        assert_open(env, looked_up)
        ecc_rules.entry_lost(env.model, looked_up.index, state_readable=True)
        for position in range(3):
            failed.append(guard(env, env.esp_out(TARGET, looked_up.index, inner_packet(rng, 300))))
            assert failed[-1].status == H.ST_UNCORRECTABLE
            failed[-1].note = f"job {position + 1} after the tag error"
    else:
        ecc_rules.entry_lost(env.model, looked_up.index, state_readable=False)
        for position in range(3):
            env.esp_out(TARGET, looked_up.index, inner_packet(rng, 300))
    background(env, traffic, 6)
    await run(env)

    # A lookup that met the damaged tag may have left it to the scrubber, whose repair
    # then rewrites it, so it is found at most once
    await later_passes(env, "tags", at_most=1)
    check_untouched(env, failed)
    await replaced(env, [looked_up, scrubbed])
    await check_counts(env, before)
    env.finish()


async def corrected_once(env, expected):
    """The scrubber corrects one more word, and further passes over both memories count it no
    more."""
    await env.regs.write(H.REG_SCRUB_CFG, SCRUB_FAST)
    for _ in range(SCRUB_LIMIT // 256):
        if await env.regs.read(H.REG_ECC_CORRECTED) >= expected:
            break
        await ClockCycles(env.dut.clk, 256)
    else:
        raise AssertionError(f"ECC_CORRECTED stayed below {expected}")
    await wait_passes(env, 2)
    await wait_passes(env, 2, sa=True)
    await env.regs.write(H.REG_SCRUB_CFG, SCRUB_OFF)
    counts = await env.regs.read(H.REG_ECC_CORRECTED), await env.regs.read(H.REG_ECC_UNCORRECTABLE)
    assert counts == (expected, 0), f"ECC_CORRECTED and ECC_UNCORRECTABLE {counts}, expected ({expected}, 0)"


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def single_errors_each_memory(dut):
    """One single-bit error in every SA cache and job table memory but the reorder links, each
    written by the block, read corrected by the jobs that use it and counted once by the
    scrubber."""
    env = await setup(dut, seed=1306)
    rng = env.rng
    steady = sa_fields(rng, 7660)
    inbound = inbound_sa(rng, 7661)
    fresh = {memory: sa_fields(rng, 7662 + memory) for memory in (H.MEM_SA_PARAMS, H.MEM_SA_KEYS, H.MEM_SA_TAGS)}
    poison_word = sa_fields(rng, 7662 + H.MEM_SA_POISON)
    hmac = hmac_sa(rng, 7662 + H.MEM_SA_AUTH, hmac_spec.CIPHER_NULL, H.AUTH_SHA384_192)
    await add_sas(env, CMD, [steady, inbound] + list(fresh.values()))
    await add_hmac_sas(env, CMD, [hmac])
    dirty(env, steady)
    await run(env)
    await reset_error_state(env)
    before = await clear_counts(env)

    def jobs(fields, count=1):
        return lambda: [env.esp_out(TARGET, fields.index, inner_packet(rng, rng.randrange(100, 1400))) for _ in range(count)]

    steps = [
        (H.MEM_JOB_RESULT, 17, jobs(steady), steady),
        (H.MEM_JOB_INFO, 90, jobs(steady), steady),
        (H.MEM_SA_STATE, 30, jobs(steady), steady),
        (H.MEM_SA_PARAMS, 72 + 40, jobs(fresh[H.MEM_SA_PARAMS]), fresh[H.MEM_SA_PARAMS]),
        (H.MEM_SA_KEYS, 72 * 3 + 9, jobs(fresh[H.MEM_SA_KEYS]), fresh[H.MEM_SA_KEYS]),
        (H.MEM_SA_TAGS, 12, jobs(fresh[H.MEM_SA_TAGS]), fresh[H.MEM_SA_TAGS]),
        (H.MEM_SA_POISON, 33, lambda: [env.sa_add(CMD, poison_word)], poison_word),
        (H.MEM_SA_WINDOW, 200, lambda: [env.esp_in(TARGET, inbound.index, genuine(rng, inbound, 7))], None),
        (H.MEM_VICTIM, 100, lambda: [env.sa_flush(CMD, steady.index)], steady),
        (H.MEM_SA_AUTH, 72 + 3, jobs(hmac), hmac),
    ]
    expected = 0
    for memory, bit, post, user in steps:
        await armed_by(env, memory, bit, None, post)
        expected += 1
        await corrected_once(env, expected)
        # the word the error was in is read again, corrected or rewritten
        if user is not None:
            jobs(user, 2)()
        env.esp_in(TARGET, inbound.index, genuine(rng, inbound, 8 + memory))
        await run(env)

    await check_counts(env, before)
    env.finish()


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def two_chunks_count_two(dut):
    """Two bits in different 64-bit chunks of one SA word are two corrected errors, counted
    two in ECC_CORRECTED, and no job fails."""
    env = await setup(dut, seed=1307)
    rng = env.rng
    keys = sa_fields(rng, 7670)
    inbound = inbound_sa(rng, 7671)
    hmac = hmac_sa(rng, 7672, hmac_spec.CIPHER_NULL, H.AUTH_SHA1_96)
    await add_sas(env, CMD, [keys, inbound])
    await add_hmac_sas(env, CMD, [hmac])
    # every commit rewrites the whole window, so the window's errors go in with the commit
    # of a cached SA and no later one
    env.esp_in(TARGET, inbound.index, genuine(rng, inbound, 1))
    await run(env)
    await reset_error_state(env)

    await armed_by(env, H.MEM_SA_KEYS, 6, 72 * 3 + 6, lambda: [env.esp_out(TARGET, keys.index, inner_packet(rng, 900))])
    await corrected_once(env, 2)
    await armed_by(env, H.MEM_SA_WINDOW, 72 + 1, 72 * 2 + 2, lambda: [env.esp_in(TARGET, inbound.index, genuine(rng, inbound, 3))])
    await corrected_once(env, 4)
    await armed_by(env, H.MEM_SA_AUTH, 1, 72 + 1, lambda: [env.esp_out(TARGET, hmac.index, inner_packet(rng, 900))])
    await corrected_once(env, 6)
    for fields in (keys, hmac):
        env.esp_out(TARGET, fields.index, inner_packet(rng, 600))
    env.esp_in(TARGET, inbound.index, genuine(rng, inbound, 4))
    await run(env)
    env.finish()


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def poison_bitmap_double_errors(dut):
    """A poison bitmap word with two bad bits has lost the bits of its 64 SAs, so every one of
    them fails until sa_add replaces it, whether a lookup or the scrubber meets it first."""
    env = await setup(dut, seed=1308)
    rng = env.rng
    looked_up = [sa_fields(rng, 64 * 121 + offset) for offset in (5, 6, 40)]
    scrubbed = [sa_fields(rng, 64 * 122 + offset) for offset in (0, 63)]
    traffic = sa_fields(rng, 64 * 123 + 1)
    await add_sas(env, CMD, [traffic] + looked_up[1:] + scrubbed[1:])
    dirty(env, looked_up[1], 1)
    background(env, traffic, 2)
    await run(env)
    await reset_error_state(env)
    before = await clear_counts(env)
    failed = []

    # sa_add writes the word of its SA with two bad bits, and the scrubber finds it
    await armed_by(env, H.MEM_SA_POISON, 3, 40, lambda: [env.sa_add(CMD, scrubbed[0])])
    entry = await scrub_find(env, H.MEM_SA_POISON, traffic)
    assert entry == H.ECC_LAST_SA_POISON_BASE + 122, f"ECC_LAST index {entry}, expected the word of SAs 7808 to 7871"
    await check_capture(env, "scrubbed poison word", address=env.model.sa_base + H.SA_RECORD_BYTES * 64 * 122)
    for fields in scrubbed:
        ecc_rules.entry_lost(env.model, fields.index, state_readable=True)
        failed.append(guard(env, env.esp_out(TARGET, fields.index, inner_packet(rng, 300))))
        assert failed[-1].status == H.ST_UNCORRECTABLE
        failed[-1].note = f"SA {fields.index} after the scrubber found its poison word"
    env.esp_out(TARGET, traffic.index, inner_packet(rng, 300))
    await run(env)

    # The same met first by a lookup under traffic: the cached SA of the word, one that is
    # not cached and the one whose sa_add wrote the word all fail
    await reset_error_state(env)
    await armed_by(env, H.MEM_SA_POISON, 7, 60, lambda: [env.sa_add(CMD, looked_up[0])])
    for fields in looked_up:
        ecc_rules.entry_lost(env.model, fields.index, state_readable=True)
        failed.append(guard(env, env.esp_out(TARGET, fields.index, inner_packet(rng, 300))))
        assert failed[-1].status == H.ST_UNCORRECTABLE
        failed[-1].note = f"SA {fields.index} after a lookup met its poison word"
    background(env, traffic, 6)
    await run(env)
    # A lookup treats the word "in the same way" as the scrubber. The specification does not
    # say which record it reports or whether it rewrites the word, so any record of the
    # word's SAs is taken, and the scrubber may still find the word once.
    valid, unit, code, _, captured = await capture(env)
    first_record = env.model.sa_base + H.SA_RECORD_BYTES * 64 * 121
    if not (valid and unit == H.UNIT_SA and code == H.ST_UNCORRECTABLE and 0 <= captured - first_record < 64 * H.SA_RECORD_BYTES
            and captured % H.SA_RECORD_BYTES == 0):
        env.scoreboard.error(f"poison word at lookup: capture valid {valid} unit {unit} code {code} ERR_ADDR 0x{captured:x}")
    await env.regs.write(H.REG_ERR_STATUS, H.ERR_STATUS_VALID | H.ERR_STATUS_OVERFLOW)
    assert await env.regs.read(H.REG_ECC_UNCORRECTABLE) == 0, "the scrubber is off but ECC_UNCORRECTABLE counted"

    # The rewritten words are good, and sa_add clears one SA's bit without the others
    await later_passes(env, "poison words", at_most=1)
    await add_sas(env, CMD, [looked_up[0], scrubbed[1]])
    for fields in (looked_up[0], scrubbed[1], traffic):
        env.esp_out(TARGET, fields.index, inner_packet(rng, 400))
    for fields in (looked_up[1], scrubbed[0]):
        failed.append(guard(env, env.esp_out(TARGET, fields.index, inner_packet(rng, 300))))
        assert failed[-1].status == H.ST_UNCORRECTABLE
        failed[-1].note = f"SA {fields.index} whose neighbour was added again"
    await run(env)

    check_untouched(env, failed)
    await check_counts(env, before)
    env.finish()


async def ring_bit(env, register, ring):
    return bool(await env.regs.read(register) >> ring & 1)


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def reorder_link_errors(dut):
    """A ring's reorder link word with one bad bit is read corrected and counted by the
    scrubber. With two, the scrubber only reports it, and the retirement that reads it halts
    the ring with its order lost until a soft reset, while another ring goes on."""
    env = await setup(dut, seed=1309)
    rng = env.rng
    steady = sa_fields(rng, 7901)
    traffic = sa_fields(rng, 7902)
    await add_sas(env, CMD, [steady, traffic])
    background(env, traffic, 2)
    await run(env, (OTHER,))
    await reset_error_state(env)

    # The second of two jobs in flight on a ring writes the first one's link word
    await armed_by(env, H.MEM_REORDER, 3, None, lambda: dirty(env, steady, 2))
    background(env, traffic, 4)
    await run(env)
    await corrected_once(env, 1)

    # Two bad bits in the link word of a job whose output write is held, so the scrubber
    # meets the word before the retirement does
    await reset_error_state(env)
    halts = await env.regs.read(H.REG_RING_HALTS)
    delivered = env.scoreboard.completed[TARGET]
    await arm(env, H.MEM_REORDER, 2, 9)
    first = env.esp_out(TARGET, steady.index, inner_packet(rng, 1000))
    address, length = destination(first)
    hold = env.memory.hold_b(address, address + length, count=1)
    behind = [env.esp_out(TARGET, steady.index, inner_packet(rng, 300)) for _ in range(2)]
    await env.doorbell(TARGET)
    for _ in range(20_000 // 256):
        if await applied(env):
            break
        await ClockCycles(dut.clk, 256)
    else:
        raise AssertionError("no link write took the injection")
    await env.regs.write(H.REG_SCRUB_CFG, SCRUB_FAST)
    for _ in range(20_000 // 256):
        if await env.regs.read(H.REG_ECC_UNCORRECTABLE):
            break
        await ClockCycles(dut.clk, 256)
    else:
        raise AssertionError("the scrubber did not find the damaged link word while its job was held")
    await env.regs.write(H.REG_SCRUB_CFG, SCRUB_OFF)
    last = await env.regs.read(H.REG_ECC_LAST)
    slot = last & H.ECC_LAST_INDEX_MASK
    if not (last & H.ECC_LAST_VALID and not last & H.ECC_LAST_IN_SA and last_memory(last) == H.MEM_REORDER and slot < 256):
        env.scoreboard.error(f"ECC_LAST 0x{last:08x} after the scrubber met the link word")
    valid, unit, code, info, captured = await capture(env)
    if not (valid and unit == H.UNIT_ERR and code == H.ST_UNCORRECTABLE and captured == slot
            and info & H.ERR_INFO_JOB_MASK == slot):
        env.scoreboard.error(f"scrubbed link word: capture valid {valid} unit {unit} code {code} "
                             f"ERR_INFO 0x{info:x} ERR_ADDR 0x{captured:x}, slot {slot}")
    await env.regs.write(H.REG_ERR_STATUS, H.ERR_STATUS_VALID | H.ERR_STATUS_OVERFLOW)

    # The scrubber only reports, so the retirement still reads the bad word. Another
    # ring's jobs complete while this one stays halted.
    hold.release()
    background(env, traffic, 6)
    await env.doorbell(OTHER)
    await env.wait_done([OTHER, CMD])
    await ClockCycles(dut.clk, 3000)
    status = await env.regs.read_ring(TARGET, H.RING_STATUS)
    tail = await env.regs.read_ring(TARGET, H.RING_CQ_TAIL)
    in_flight = (status & H.RING_STATUS_INFLIGHT_MASK) >> H.RING_STATUS_INFLIGHT_SHIFT
    assert status & H.RING_STATUS_HALTED, f"STATUS 0x{status:x}: the ring did not halt on the lost link"
    assert env.scoreboard.completed[TARGET] == delivered and tail == delivered, "a record was written behind the lost link"
    assert in_flight >= len(behind), f"{in_flight} jobs in flight, the {len(behind)} behind the lost link keep their slots"
    assert await ring_bit(env, H.REG_RING_HALTED_LO, TARGET) and await ring_bit(env, H.REG_RING_LOST_LO, TARGET), (
        "RING_HALTED or RING_LOST does not show the ring")
    assert await env.regs.read(H.REG_RING_HALTS) == halts + 1
    valid, unit, code, info, captured = await capture(env)
    ring = (info & H.ERR_INFO_RING_MASK) >> H.ERR_INFO_RING_SHIFT
    assert valid and unit == H.UNIT_SCHED and code == H.ST_UNCORRECTABLE and captured == 0, (
        f"lost link: capture valid {valid} unit {unit} code {code} ERR_ADDR 0x{captured:x}")
    assert ring == TARGET and info & H.ERR_INFO_JOB_MASK == slot, f"lost link: ERR_INFO 0x{info:x}, ring {TARGET} slot {slot}"

    # A ring reset waits for the stranded jobs for ever, and a soft reset frees them. The
    # SA used before it was open in its host record, so it is poisoned until sa_add.
    await env.ring_command(TARGET, H.RING_CMD_RESET)
    await ClockCycles(dut.clk, 5000)
    assert await env.regs.read_ring(TARGET, H.RING_STATUS) & H.RING_STATUS_RESET_BUSY, "the ring reset finished with jobs stranded"
    await env.soft_reset()
    assert not await env.regs.read(H.REG_RING_HALTED_LO) and not await env.regs.read(H.REG_RING_LOST_LO)
    await env.configure()
    for number in RINGS:
        await env.setup_ring(number)
    poisoned = env.esp_out(TARGET, steady.index, inner_packet(rng, 300))
    assert poisoned.status == H.ST_UNCORRECTABLE
    await run(env)
    await add_sas(env, CMD, [steady])
    for _ in range(3):
        env.esp_out(TARGET, steady.index, inner_packet(rng, 500))
    background(env, traffic, 2)
    await run(env)
    env.finish()
