"""Jobs held past the DMA and engine watchdogs' limits, with traffic on other rings."""

import struct

import cocotb
from cocotb.triggers import ClockCycles
from cryptography.hazmat.primitives.asymmetric import padding

from axi_mem import DECERR
from driver import inner_packet, sa_fields
from model import crypto, layouts, pka
from model.drbg import CtrDrbg
from top_drbg import Entropy, healthy_stream, instantiate, post_drbg, replay_jobs
from model.header import H
from top_ecc import arm, capture
from top_esp import add_sas, bring_up
from top_pka import encrypt_padding, make_key, pka_bring_up, post_rsa, public_record, result_of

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
    valid, unit, code, info, _ = await capture(env)
    assert valid and unit == H.UNIT_DMA and code == H.ST_TIMEOUT, f"capture unit {unit} code {code}"
    ring = (info & H.ERR_INFO_RING_MASK) >> H.ERR_INFO_RING_SHIFT
    assert ring == 0, f"capture names ring {ring}"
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


ENGINE_LIMITS = [
    (H.REG_WDOG_ESP, H.WDOG_ESP_DEFAULT),
    (H.REG_WDOG_SA, H.WDOG_SA_DEFAULT),
    (H.REG_WDOG_PKA, H.WDOG_PKA_DEFAULT),
    (H.REG_WDOG_DRBG, H.WDOG_DRBG_DEFAULT),
    (H.REG_WDOG_HASH, H.WDOG_HASH_DEFAULT),
]


async def wait_register(env, offset, check, what, cycles=60000):
    for _ in range(cycles // 128):
        value = await env.regs.read(offset)
        if check(value):
            return env.memory.cycle, value
        await ClockCycles(env.dut.clk, 128)
    raise AssertionError(f"{what} not seen within {cycles} cycles")


async def check_engine_capture(env, unit, ring):
    valid, got_unit, code, info, _ = await capture(env)
    assert valid and got_unit == unit and code == H.ST_TIMEOUT, f"capture unit {got_unit} code {code}"
    got_ring = (info & H.ERR_INFO_RING_MASK) >> H.ERR_INFO_RING_SHIFT
    assert got_ring == ring, f"capture names ring {got_ring}, expected {ring}"


async def ring_in_flight(env, number):
    status = await env.regs.read_ring(number, H.RING_STATUS)
    return (status & H.RING_STATUS_INFLIGHT_MASK) >> H.RING_STATUS_INFLIGHT_SHIFT


async def check_engine_defaults(env):
    for offset, default in ENGINE_LIMITS:
        assert await env.regs.read(offset) == default, f"limit at 0x{offset:x}"
    assert await env.regs.read(H.REG_WDOG_ENGINE_TIMEOUTS) == 0
    assert await env.regs.read(H.REG_WDOG_HELD) == 0


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def esp_lane_timeout(dut):
    """An outbound job whose write response is held past the ESP limit completes once with
    timeout, SA commands on other rings complete meanwhile, the late done is dropped and the
    slot comes back, after which every ring runs ESP traffic again."""
    env = await bring_up(dut, seed=93, rings=(0, 1, 2))
    rng = env.rng
    held_sa = sa_fields(rng, 910)
    other_sa = sa_fields(rng, 911)
    await add_sas(env, 0, [held_sa, other_sa])
    await env.wait_done()
    await check_engine_defaults(env)

    # The DMA watchdog is off, so only the engine limit can time the job out
    limit_ticks = 4
    limit_cycles = limit_ticks * H.WDOG_ENGINE_TICK_CYCLES
    await env.regs.write(H.REG_WDOG_DMA, 0)
    await env.regs.write(H.REG_WDOG_ESP, limit_ticks)
    assert await env.regs.read(H.REG_WDOG_ESP) == limit_ticks
    await env.regs.write(H.REG_ERR_STATUS, H.ERR_STATUS_VALID)

    packet = inner_packet(rng, 1400)
    job = env.esp_out(0, held_sa.index, packet)
    dst = struct.unpack(layouts.ESP_FORMAT, job.desc)[7]
    hold = env.memory.hold_b(dst, dst + crypto.outbound_length(held_sa.as_dict(), packet), count=1)
    job.status = H.ST_TIMEOUT
    job.out_len = 0
    env.model.sa_inexact(held_sa.index)
    await env.doorbell(0)

    # SA commands need no lane, so the other rings keep completing during the hold
    added = [sa_fields(rng, 912 + k) for k in range(3)]
    await add_sas(env, 1, added[:2])
    await add_sas(env, 2, added[2:])
    await env.wait_done([1, 2], timeout_cycles=limit_cycles)
    assert env.scoreboard.outstanding(0) == 1, "the held job completed before its limit"

    fired, _ = await wait_register(env, H.REG_WDOG_ENGINE_TIMEOUTS, lambda value: value >= 1, "engine timeout")
    assert hold.first_hit_cycle is not None, "the held burst was never issued"
    assert fired - hold.first_hit_cycle <= limit_cycles + 1024, f"timed out {fired - hold.first_hit_cycle} cycles after the write"
    await env.wait_done([0], timeout_cycles=4000)
    assert hold.sent_cycle is None, "the held response left before its release"
    assert await env.regs.read(H.REG_WDOG_HELD) == 1
    assert await ring_in_flight(env, 0) == 1, "the held job left its ring's in-flight count"
    await check_engine_capture(env, H.UNIT_ESP, 0)

    # The late done frees the slot
    hold.release()
    await wait_register(env, H.REG_WDOG_HELD, lambda value: value == 0, "late done")
    await ClockCycles(dut.clk, 600)
    assert await ring_in_flight(env, 0) == 0, "the slot was not released after the late done"
    assert await env.regs.read(H.REG_WDOG_ENGINE_TIMEOUTS) == 1
    assert await env.regs.read(H.REG_WDOG_TIMEOUTS) == 0
    assert await env.regs.read(H.REG_STATUS_COUNT_BASE + 4 * H.ST_TIMEOUT) == 1
    assert env.scoreboard.statuses[H.ST_TIMEOUT] == 1

    await env.regs.write(H.REG_WDOG_ESP, H.WDOG_ESP_DEFAULT)
    for number in (0, 1, 2):
        for index in range(4):
            sa = added[(number + index) % 3] if number else other_sa
            env.esp_out(number, sa.index, inner_packet(rng, rng.choice([200, 700, 1400])))
        await env.doorbell(number)
    await env.wait_done()
    assert await env.regs.read(H.REG_WDOG_ENGINE_TIMEOUTS) == 1
    env.finish()


@cocotb.test(timeout_time=12, timeout_unit="ms")
async def pka_timeout_and_late_done(dut):
    """A public RSA-1024 job with a PKA limit of one tick completes with timeout while ESP
    traffic runs on ring 0. Once the PKA finishes it, its done is dropped and its slot
    freed, and the next job on the same ring completes normally."""
    env = await pka_bring_up(dut, seed=94, rings=(0, 60))
    rng = env.rng
    esp_sa = sa_fields(rng, 920)
    await add_sas(env, 0, [esp_sa])
    await env.wait_done()
    await check_engine_defaults(env)
    await env.regs.write(H.REG_WDOG_PKA, 1)
    await env.regs.write(H.REG_ERR_STATUS, H.ERR_STATUS_VALID)

    key = make_key(rng, 1024)
    n = key.public_key().public_numbers().n
    timed_out = post_rsa(env, 60, pka.OP_RSA_PUBLIC, 1024, public_record(key), rng.randrange(n).to_bytes(128, "big"))
    timed_out.status = H.ST_TIMEOUT
    timed_out.out_len = 0
    await env.doorbell(60)
    for _ in range(6):
        env.esp_out(0, esp_sa.index, inner_packet(rng, rng.choice([200, 700, 1400])))
    await env.doorbell(0)

    await env.wait_done([60], timeout_cycles=20000)
    assert await env.regs.read(H.REG_WDOG_HELD) == 1, "the PKA finished before its one-tick limit passed"
    assert await ring_in_flight(env, 60) == 1, "the held job left its ring's in-flight count"
    await check_engine_capture(env, H.UNIT_PKA, 60)
    await env.regs.write(H.REG_WDOG_PKA, H.WDOG_PKA_DEFAULT)
    await env.wait_done([0])

    await wait_register(env, H.REG_WDOG_HELD, lambda value: value == 0, "late PKA done", cycles=200000)
    await ClockCycles(dut.clk, 600)
    assert await ring_in_flight(env, 60) == 0, "the slot was not released after the late done"
    assert await env.regs.read(H.REG_WDOG_ENGINE_TIMEOUTS) == 1
    assert await env.regs.read(H.REG_STATUS_COUNT_BASE + 4 * H.ST_TIMEOUT) == 1

    # The ring keeps running after the late done, and the result is the package's
    secret = rng.randbytes(40)
    encrypted = post_rsa(env, 60, pka.OP_RSA_PUBLIC, 1024, public_record(key), encrypt_padding(rng, secret, 128))
    await env.doorbell(60)
    await env.wait_done([60], timeout_cycles=200000)
    assert key.decrypt(result_of(env, encrypted), padding.PKCS1v15()) == secret
    env.finish()


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def fault_check_capture(dut):
    """A drbg job before the DRBG is instantiated completes with fault-check failure, and
    the capture names the DRBG, the job's ring and its slot, with ESP traffic on ring 0."""
    env = await bring_up(dut, seed=95, rings=(0, 5))
    rng = env.rng
    esp_sa = sa_fields(rng, 930)
    await add_sas(env, 0, [esp_sa])
    await env.wait_done()
    await env.regs.write(H.REG_ERR_STATUS, H.ERR_STATUS_VALID)

    refused = post_drbg(env, 5, 64)
    assert refused.status == H.ST_FAULT_CHECK, "the model expects the job to run"
    for _ in range(4):
        env.esp_out(0, esp_sa.index, inner_packet(rng, rng.choice([200, 1400])))
    await env.doorbell(5)
    await env.doorbell(0)
    await env.wait_done()

    valid, unit, code, info, _ = await capture(env)
    assert valid and unit == H.UNIT_DRBG and code == H.ST_FAULT_CHECK, f"capture unit {unit} code {code}"
    ring = (info & H.ERR_INFO_RING_MASK) >> H.ERR_INFO_RING_SHIFT
    assert ring == 5, f"capture names ring {ring}"
    assert await env.regs.read(H.REG_STATUS_COUNT_BASE + 4 * H.ST_FAULT_CHECK) == 1
    env.finish()


async def halted_rings(env):
    halted = await env.regs.read(H.REG_RING_HALTED_HI) << 32 | await env.regs.read(H.REG_RING_HALTED_LO)
    lost = await env.regs.read(H.REG_RING_LOST_HI) << 32 | await env.regs.read(H.REG_RING_LOST_LO)
    return halted, lost


async def traffic(env, number, sa_index, count):
    for _ in range(count):
        env.esp_out(number, sa_index, inner_packet(env.rng, env.rng.choice([200, 700, 1400])))
    await env.doorbell(number)


@cocotb.test(timeout_time=12, timeout_unit="ms")
async def quiesce_on_fatal_errors(dut):
    """A failed completion write halts ring 3 and an uncorrectable descriptor word halts
    ring 5. Both show in the error manager's quiesce registers with their cause while ring
    0 keeps completing, and each ring reset clears its own ring."""
    env = await bring_up(dut, seed=96, rings=(0, 3, 5))
    rng = env.rng
    sas = [sa_fields(rng, 940 + k) for k in range(3)]
    await add_sas(env, 0, sas)
    await traffic(env, 3, sas[1].index, 2)
    await traffic(env, 5, sas[2].index, 2)
    await env.wait_done()
    assert await halted_rings(env) == (0, 0)
    assert await env.regs.read(H.REG_RING_HALTS) == 0

    # Ring 3 halts on the bus error of its next record write
    ring = env.rings[3]
    env.memory.inject_error(ring.cq_base, ring.cq_base + ring.cq_entries * 16, DECERR, "write", count=1)
    await traffic(env, 3, sas[1].index, 4)
    await traffic(env, 0, sas[0].index, 6)
    await wait_register(env, H.REG_RING_HALTED_LO, lambda value: value == 1 << 3, "ring 3 halt")
    await env.wait_done([0])

    # Ring 5's next descriptor is stored with two flipped bits, so its record has no
    # address and the ring halts as for a failed write
    await arm(env, H.MEM_JOB_INFO, 3, 40)
    await traffic(env, 5, sas[2].index, 3)
    await wait_register(env, H.REG_RING_HALTED_LO, lambda value: value == (1 << 3) | (1 << 5), "ring 5 halt")
    await traffic(env, 0, sas[0].index, 6)
    await env.wait_done([0])
    assert await halted_rings(env) == ((1 << 3) | (1 << 5), 1 << 5)
    assert await env.regs.read(H.REG_RING_HALTS) == 2
    for number, first_lost in ((3, 2), (5, 2)):
        status = await env.regs.read_ring(number, H.RING_STATUS)
        error = await env.regs.read_ring(number, H.RING_ERROR)
        assert status & H.RING_STATUS_HALTED, f"ring {number} STATUS 0x{status:08x}"
        assert error & H.RING_ERROR_VALID and error >> H.RING_ERROR_INDEX_SHIFT == first_lost, (
            f"ring {number} ERROR 0x{error:08x}")
    assert env.scoreboard.completed[3] == 2 and env.scoreboard.completed[5] == 2

    # Each reset drains its ring and clears only that ring's quiesce state
    await env.ring_reset(3)
    env.scoreboard.forget(3)
    assert await halted_rings(env) == (1 << 5, 1 << 5)
    await env.ring_reset(5)
    env.scoreboard.forget(5)
    assert await halted_rings(env) == (0, 0)
    assert await env.regs.read(H.REG_RING_HALTS) == 2
    await env.regs.write(H.REG_RING_HALTS, 0)
    assert await env.regs.read(H.REG_RING_HALTS) == 0

    for number, fields in ((3, sas[1]), (5, sas[2])):
        await env.ring_command(number, H.RING_CMD_START)
        await traffic(env, number, fields.index, 4)
    await traffic(env, 0, sas[0].index, 4)
    await env.wait_done()
    assert await halted_rings(env) == (0, 0)
    env.finish()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def drbg_timeout_on_stalled_entropy(dut):
    """A drbg job whose reseed finds the entropy port empty passes a DRBG limit of one tick
    and completes with timeout while ring 0 runs ESP jobs. When samples come again the DRBG
    finishes the job, its done is dropped and the slot freed, and the next job on the ring
    gets the model's bytes."""
    env = await bring_up(dut, seed=97, rings=(0, 1))
    rng = env.rng
    source = Entropy(dut, healthy_stream(rng, 30_000), seed=97)
    interval = 5
    await env.regs.write(H.REG_DRBG_RESEED_INTERVAL, interval)
    drbg = CtrDrbg(source.stream, interval)
    await instantiate(env, source, drbg)
    esp_sa = sa_fields(rng, 960)
    await add_sas(env, 0, [esp_sa])
    await env.wait_done()
    await env.regs.write(H.REG_WDOG_DRBG, 1)
    await env.regs.write(H.REG_ERR_STATUS, H.ERR_STATUS_VALID)

    # The port offers nothing more, so the job's first reseed waits
    spare = source.stream[source.taken :]
    del source.stream[source.taken :]
    byte_count = 12_000
    stalled = post_drbg(env, 1, byte_count)
    stalled.status = H.ST_TIMEOUT
    stalled.out_len = 0
    await env.doorbell(1)
    await traffic(env, 0, esp_sa.index, 6)
    await env.wait_done([1], timeout_cycles=20000)
    assert await env.regs.read(H.REG_WDOG_HELD) == 1, "the DRBG finished without entropy"
    assert await ring_in_flight(env, 1) == 1, "the held job left its ring's in-flight count"
    await check_engine_capture(env, H.UNIT_DRBG, 1)
    await env.wait_done([0])

    await env.regs.write(H.REG_WDOG_DRBG, H.WDOG_DRBG_DEFAULT)
    source.stream.extend(spare)
    await wait_register(env, H.REG_WDOG_HELD, lambda value: value == 0, "late DRBG done", cycles=200000)
    await ClockCycles(dut.clk, 600)
    assert await ring_in_flight(env, 1) == 0, "the slot was not released after the late done"
    assert await env.regs.read(H.REG_WDOG_ENGINE_TIMEOUTS) == 1

    later = post_drbg(env, 1, 2000)
    await env.doorbell(1)
    await env.wait_done()
    served = [("stalled job", env.memory.read(stalled.dst[0][0], byte_count)),
              ("later job", env.memory.read(later.dst[0][0], 2000))]
    order = replay_jobs(drbg, served, drbg.refills)
    assert order == ["stalled job", "later job"], order
    env.finish()


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def sa_fill_timeout(dut):
    """An ESP job whose SA fill read is held past an SA limit of four ticks, with the DMA
    watchdog off, completes with timeout. Hits are handed to the ESP engine in lookup
    order, so jobs of ring 1 posted after the timeout wait for the fill as well, and they
    complete within the limit once the read is released. The late done is dropped, the
    slot freed, and the SA serves later jobs."""
    env = await bring_up(dut, seed=98, rings=(0, 1))
    rng = env.rng
    resident = sa_fields(rng, 970)
    await add_sas(env, 1, [resident])
    await env.wait_done()
    missing = sa_fields(rng, 971)
    env.install_sa(missing)
    await check_engine_defaults(env)
    await env.regs.write(H.REG_WDOG_DMA, 0)
    await env.regs.write(H.REG_WDOG_SA, 4)
    await env.regs.write(H.REG_ERR_STATUS, H.ERR_STATUS_VALID)

    record = env.model.sa_base + layouts.SA_BYTES * missing.index
    hold = env.memory.hold_r(record, record + layouts.SA_BYTES, count=1)
    job = env.esp_out(0, missing.index, inner_packet(rng, 600))
    job.status = H.ST_TIMEOUT
    job.out_len = 0
    env.model.sa_inexact(missing.index)
    await env.doorbell(0)
    await env.wait_done([0], timeout_cycles=20000)
    assert hold.first_hit_cycle is not None, "the fill read was never issued"
    assert hold.sent_cycle is None, "the held fill read left before its release"
    assert await env.regs.read(H.REG_WDOG_HELD) == 1
    assert await ring_in_flight(env, 0) == 1, "the held job left its ring's in-flight count"
    await check_engine_capture(env, H.UNIT_SA, 0)

    await traffic(env, 1, resident.index, 6)
    await ClockCycles(dut.clk, 200)
    hold.release()
    await wait_register(env, H.REG_WDOG_HELD, lambda value: value == 0, "late done after the fill")
    await env.wait_done([1])
    await ClockCycles(dut.clk, 600)
    assert await ring_in_flight(env, 0) == 0, "the slot was not released after the late done"
    await env.regs.write(H.REG_WDOG_SA, H.WDOG_SA_DEFAULT)
    await env.regs.write(H.REG_WDOG_DMA, H.WDOG_DMA_DEFAULT)
    await traffic(env, 0, missing.index, 4)
    await traffic(env, 1, resident.index, 2)
    await env.wait_done()
    assert await env.regs.read(H.REG_WDOG_ENGINE_TIMEOUTS) == 1
    env.finish()
