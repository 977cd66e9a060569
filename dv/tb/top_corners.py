"""Top-level corner cases: a crowded SA cache set, zeroize, fetch and write-back errors, DRBG faults."""

import itertools

import cocotb
from cocotb.triggers import ClockCycles

from axi_mem import SLVERR
from driver import inbound_packet, inner_packet, sa_fields
from model import layouts
from model.drbg import CtrDrbg
from model.header import H
from model.model import Expected
from top_drbg import (
    CHUNK_BLOCKS,
    LONG_STALL,
    REFILL_BLOCKS,
    Entropy,
    check_outputs,
    clone,
    drbg_idle,
    error_capture,
    healthy_stream,
    instantiate,
    post_drbg,
)
from top_esp import add_sas, bring_up

# Unit numbers of the first-error capture
UNIT_DMA = 2


def same_set(set_index, count, start=1):
    """SA indices whose low byte XOR high byte is set_index.

    This is the set hash the SA unit testbench uses. The specification leaves the hash open,
    so if it changes these cases still check every record but no longer crowd one set."""
    return [(high << 8) | (set_index ^ high) for high in range(start, start + count)]


def post_raw(env, number, desc, expected):
    """Post a descriptor that the model does not see, with a hand-made expectation."""
    ring = env.rings[number]
    assert env.room(number) > 0, f"ring {number} full"
    index = ring.tail % ring.entries
    address = ring.base + index * layouts.DESC_BYTES
    env.memory.write(address, desc)
    expected.index = index
    env.scoreboard.expect(expected)
    ring.tail += 1
    return address


def failure(number, cookie, status, note):
    return Expected(ring=number, index=0, cookie=cookie, status=status, info=None, note=note)


async def wait_for_records(env, count, limit_cycles=200_000):
    start = env.memory.cycle
    while sum(env.scoreboard.completed.values()) < count:
        assert env.memory.cycle - start < limit_cycles, f"fewer than {count} records"
        await ClockCycles(env.dut.clk, 16)


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def five_sas_one_set(dut):
    env = await bring_up(dut, seed=71, rings=(0, 1))
    rng = env.rng

    # four outbound SAs and one inbound SA, all in set 0x5A
    indices = same_set(0x5A, 5)
    outbound = [sa_fields(rng, index, key_bytes=rng.choice([16, 24, 32]), esn=position == 1)
                for position, index in enumerate(indices[:4])]
    inbound = sa_fields(rng, indices[4], inbound=True)
    for fields in outbound + [inbound]:
        env.install_sa(fields)

    # The SAs are used in turn, so every job in the set can miss and evict one of the others
    seq = 1
    for round_number in range(10):
        for position, fields in enumerate(outbound):
            ring = position % 2
            env.esp_out(ring, fields.index, inner_packet(rng, rng.randrange(64, 1400)),
                        src_pieces=rng.choice([1, 1, 3]))
        packet = inbound_packet(inbound, inner_packet(rng, rng.randrange(64, 1400)), seq)
        env.esp_in(1, inbound.index, packet)
        seq += 1
        if round_number % 3 == 2:
            await env.doorbell(0)
            await env.doorbell(1)
    await env.doorbell(0)
    await env.doorbell(1)
    await env.wait_done()

    # the written-back state of every SA is the model's after a flush of all
    env.sa_flush(0, outbound[0].index, everything=True)
    await env.doorbell(0)
    await env.wait_done()
    for fields in outbound:
        state = layouts.sa_state(env.memory.read(env.model.sa_base + 512 * fields.index, 512))
        assert state.seq == env.model.sas[fields.index].seq == 10, f"SA {fields.index}: seq {state.seq}"
    state = layouts.sa_state(env.memory.read(env.model.sa_base + 512 * inbound.index, 512))
    assert state.seq == 10, f"inbound SA window top {state.seq}"
    assert env.scoreboard.statuses[H.ST_SUCCESS] == 51

    # Fills read the first bytes of a table record, so more than five reads of the set's
    # records means entries were evicted and filled again
    records = {env.model.sa_base + 512 * index for index in indices}
    fills = sum(1 for _, _, base, _ in env.memory.read_log if base in records)
    dut._log.info("%d fills of the five SAs", fills)
    assert fills > 5, f"only {fills} fills, so the set never evicted"
    env.finish()


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def fifth_sa_beside_busy_set(dut):
    env = await bring_up(dut, seed=77, rings=(0, 1, 2, 3, 4))
    rng = env.rng
    indices = same_set(0xC4, 5)
    busy = [sa_fields(rng, index) for index in indices[:4]]
    fifth = sa_fields(rng, indices[4])
    for fields in busy + [fifth]:
        env.install_sa(fields)

    # Rings 0 to 3 keep their own SA of the set in use, so the fifth SA of the set must
    # still get a way. We stop feeding after 240 jobs, and its record must come first.
    for number, fields in enumerate(busy):
        for _ in range(6):
            env.esp_out(number, fields.index, inner_packet(rng, 64))
        await env.doorbell(number)
    await wait_for_records(env, 4)
    waiting = env.esp_out(4, fifth.index, inner_packet(rng, 300))
    await env.doorbell(4)

    posted = 24
    while env.scoreboard.completed[4] == 0 and posted < 240:
        for number, fields in enumerate(busy):
            if env.scoreboard.outstanding(number) < 6:
                env.esp_out(number, fields.index, inner_packet(rng, 64))
                posted += 1
                await env.doorbell(number)
        await ClockCycles(dut.clk, 32)
    delivered_in_traffic = env.scoreboard.completed[4] == 1
    dut._log.info("fifth SA done after %d busy jobs were posted", posted)
    await env.wait_done()
    assert delivered_in_traffic, f"the fifth SA's job waited through {posted} jobs on the other four"
    assert waiting.status == H.ST_SUCCESS
    env.finish()


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def zeroize_with_jobs_in_flight(dut):
    env = await bring_up(dut, seed=72, rings=(0, 1), limit=4)
    rng = env.rng
    sa_list = [sa_fields(rng, 900 + k) for k in range(2)]
    for fields in sa_list:
        env.install_sa(fields)

    # Jobs looked up before the zeroize run with the old keys, later ones miss and find no
    # key. The ring limit of 4 leaves most jobs unfetched when it starts. Which side each
    # job falls on is timing, so either record is accepted, but never a success behind a
    # refusal on one ring.
    in_flight = []
    for position in range(24):
        fields = sa_list[position % 2]
        expected = env.esp_out(position % 2, fields.index, inner_packet(rng, rng.randrange(200, 1400)))
        refused = failure(expected.ring, expected.cookie, H.ST_KEY_UNWRAP_FAIL, "looked up after the zeroize")
        refused.index = expected.index
        expected.candidates = [expected, refused]
        in_flight.append(expected)
    for fields in sa_list:
        env.model.sa_inexact(fields.index)
    await env.doorbell(0)
    await env.doorbell(1)
    await wait_for_records(env, 4)

    # Jobs rung in while the zeroize runs are looked up after it started
    await env.regs.write(H.REG_KEY_CMD, H.KEY_CMD_ZEROIZE)
    env.model.zeroize()
    during = [env.esp_out(k % 2, sa_list[k % 2].index, inner_packet(rng, 300)) for k in range(4)]
    assert all(expected.status == H.ST_KEY_UNWRAP_FAIL for expected in during)
    await env.doorbell(0)
    await env.doorbell(1)
    busy_seen = bool(await env.regs.read(H.REG_KEY_STATUS) & H.KEY_STATUS_ZEROIZE_BUSY)
    dut._log.info("zeroize %s busy after the doorbells", "still" if busy_seen else "no longer")

    for _ in range(5000):
        status = await env.regs.read(H.REG_KEY_STATUS)
        if not status & H.KEY_STATUS_ZEROIZE_BUSY:
            break
        await ClockCycles(dut.clk, 16)
    else:
        raise AssertionError("KEY_STATUS.ZEROIZE_BUSY never cleared")
    assert not status & H.KEY_STATUS_LOADED, f"KEY_STATUS 0x{status:x} after zeroize"

    after = [env.esp_out(k % 2, sa_list[k % 2].index, inner_packet(rng, 300)) for k in range(6)]
    assert all(expected.status == H.ST_KEY_UNWRAP_FAIL for expected in after)
    await env.doorbell(0)
    await env.doorbell(1)
    await env.wait_done()

    # in ring order, the successes come first
    outcome = {}
    watched = {id(expected) for expected in in_flight}
    for expected, record in env.scoreboard.delivered:
        if id(expected) in watched:
            outcome.setdefault(expected.ring, []).append(record.status)
    for ring, statuses in outcome.items():
        dut._log.info("ring %d: %d in-flight jobs ran, %d refused", ring,
                      statuses.count(H.ST_SUCCESS), len(statuses) - statuses.count(H.ST_SUCCESS))
        assert statuses == sorted(statuses, key=lambda status: status != H.ST_SUCCESS), \
            f"ring {ring}: a success behind a refusal {statuses}"

    # The dirty state went back to the table before the keys were cleared
    for fields in sa_list:
        used = env.scoreboard.seq_used[(fields.index, env.model.sas[fields.index].generation)]
        state = layouts.sa_state(env.memory.read(env.model.sa_base + 512 * fields.index, 512))
        assert state.seq == max(used, default=0), f"SA {fields.index}: table seq {state.seq}, used {sorted(used)}"

    # With the same device key the SAs open again and go on above every number used
    await env.load_device_key()
    for k in range(8):
        env.esp_out(k % 2, sa_list[k % 2].index, inner_packet(rng, rng.randrange(64, 1400)))
    await env.doorbell(0)
    await env.doorbell(1)
    await env.wait_done()
    env.finish()


# Zeroize written while SA fills and sa_add commands are under way. Reads answer in 5 to 120
# cycles, and KEY_CMD is written at each of these delays after the doorbells.
ZEROIZE_READ_LATENCY = (5, 120)
ZEROIZE_DELAYS_MISSES = (100, 175, 250, 325, 400, 500, 600)
ZEROIZE_DELAYS_COMMANDS = (100, 350, 600)
# A zeroize waits for at most two sa_add commands and five jobs. Each reads a 512-byte record
# and at most 1,400 bytes, a few bursts at up to 120 cycles each, and writes its output and
# record, so done one after another they take under 10,000 cycles, write-backs of the five
# entries and a sweep of the 1,024 cache entries included. We allow twice as much.
ZEROIZE_BOUND = 20_000
SETTLE_CYCLES = 2_000


def refusable(expected):
    """Also accept key unwrap failure, for a job or command that the zeroize may catch."""
    refused = Expected(ring=expected.ring, index=expected.index, cookie=expected.cookie,
                       status=H.ST_KEY_UNWRAP_FAIL, note="caught by the zeroize")
    expected.candidates = [Expected(**expected.__dict__), refused]
    return expected


async def ring_all(env, rings):
    for number in rings:
        await env.doorbell(number)
    return env.memory.cycle


async def records_in(env, rings, limit_cycles):
    start = env.memory.cycle
    while any(env.scoreboard.outstanding(number) for number in rings):
        if env.memory.cycle - start > limit_cycles:
            return False
        await env.memory.wait_cycles(64)
    return True


async def in_flight(env, number):
    status = await env.regs.read_ring(number, H.RING_STATUS)
    return (status & H.RING_STATUS_INFLIGHT_MASK) >> H.RING_STATUS_INFLIGHT_SHIFT


async def restart(env, rings):
    """Soft reset and set the block up again, so the next trial starts clean."""
    await env.soft_reset()
    await env.configure()
    for number in rings:
        await env.setup_ring(number)
    await env.memory.wait_cycles(SETTLE_CYCLES)


async def zeroize_and_recover(env, label, rings, sa_indices, started, delay):
    """Zeroize delay cycles after the doorbells, then check the block clears it, completes the
    jobs posted before it and serves the SAs again once the device key is back."""
    dut = env.dut
    rng = env.rng
    problems = []

    await env.memory.wait_cycles(max(started + delay - env.memory.cycle, 1))
    records = {env.model.sa_base + 512 * index for index in sa_indices}
    fills = sum(1 for cycle, _, base, _ in env.memory.read_log if cycle >= started and base in records)
    waiting = {number: env.scoreboard.outstanding(number) for number in rings}
    await env.regs.write(H.REG_KEY_CMD, H.KEY_CMD_ZEROIZE)
    written = env.memory.cycle
    env.model.zeroize()
    dut._log.info("%s: zeroize at +%d with %d table records read and records outstanding %s",
                  label, written - started, fills, waiting)

    # zeroize busy within the bound
    while True:
        status = await env.regs.read(H.REG_KEY_STATUS)
        took = env.memory.cycle - written
        if not status & H.KEY_STATUS_ZEROIZE_BUSY or took > ZEROIZE_BOUND:
            break
        await env.memory.wait_cycles(16)
    if status & H.KEY_STATUS_ZEROIZE_BUSY:
        missing = {number: env.scoreboard.outstanding(number) for number in rings}
        counts = {number: await in_flight(env, number) for number in rings}
        unfetched = {}
        for number in rings:
            head = await env.regs.read_ring(number, H.RING_HEAD)
            unfetched[number] = (env.rings[number].tail - head) % env.rings[number].entries
        memory = env.memory
        problems.append(f"{label}: KEY_STATUS 0x{status:x} {took} cycles after the zeroize, records "
                        f"missing {missing}, in flight {counts}, not fetched {unfetched}, memory "
                        f"owing {memory.reads_in_flight} reads and {memory.writes_in_flight} writes")
        await restart(env, rings)
        return problems
    dut._log.info("%s: zeroize done %d cycles after the write", label, took)
    if status & H.KEY_STATUS_LOADED:
        problems.append(f"{label}: KEY_STATUS 0x{status:x} after the zeroize, device key still loaded")

    # every job once, and the rings empty
    if not await records_in(env, rings, ZEROIZE_BOUND):
        missing = {number: env.scoreboard.outstanding(number) for number in rings}
        problems.append(f"{label}: records missing {missing} after the zeroize finished")
        await restart(env, rings)
        return problems
    await env.memory.wait_cycles(SETTLE_CYCLES)
    for number in rings:
        ring = env.rings[number]
        counts = await in_flight(env, number)
        tail = await env.regs.read_ring(number, H.RING_CQ_TAIL)
        if counts or tail != ring.tail % ring.cq_entries:
            problems.append(f"ring {number}: {counts} jobs in flight and CQ_TAIL {tail} after "
                            f"{ring.tail} records ({label})")

    # Without the device key every SA misses and finds no key
    for index in sa_indices:
        expected = env.esp_out(rings[-1], index, inner_packet(rng, 200))
        assert expected.status == H.ST_KEY_UNWRAP_FAIL
    await ring_all(env, rings)
    await env.wait_done(rings)

    # the device key again, new keys by sa_add, then traffic
    await env.load_device_key()
    for index in sa_indices:
        env.sa_add(0, sa_fields(rng, index))
    await ring_all(env, [0])
    await env.wait_done(rings)
    for number in rings:
        for index in sa_indices:
            expected = env.esp_out(number, index, inner_packet(rng, rng.randrange(64, 1400)))
            assert expected.status == H.ST_SUCCESS
    await ring_all(env, rings)
    await env.wait_done(rings)
    return problems


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def zeroize_behind_queued_misses(dut):
    env = await bring_up(dut, seed=78, rings=(0, 1))
    env.memory.spread_read_latency(*ZEROIZE_READ_LATENCY, seed=78)
    rng = env.rng

    # The SA cache clears its tags for about 1,024 cycles after a reset. Each trial starts
    # after that, so the zeroize meets lookups and fills rather than the clearing.
    await env.memory.wait_cycles(SETTLE_CYCLES)
    problems = []
    first_index = 1300

    # Three outbound SAs, valid in the table and never used, so their three jobs miss. The
    # first fill opens its keys while the other two misses wait.
    for delay in ZEROIZE_DELAYS_MISSES:
        sa_list = [sa_fields(rng, first_index + k) for k in range(3)]
        first_index += 8
        for fields in sa_list:
            env.install_sa(fields)
            refusable(env.esp_out(0, fields.index, inner_packet(rng, rng.randrange(200, 1400))))
        started = await ring_all(env, [0])
        label = f"three misses, zeroize at +{delay}"
        problems += await zeroize_and_recover(env, label, [0], [fields.index for fields in sa_list], started, delay)

    # Two sa_add commands replacing SAs on ring 0, a job behind each, and three misses on ring
    # 1. The commands and the fills take turns on the AES core when the zeroize comes.
    for delay in ZEROIZE_DELAYS_COMMANDS:
        replaced = [sa_fields(rng, first_index + k) for k in range(2)]
        uncached = [sa_fields(rng, first_index + 2 + k) for k in range(3)]
        first_index += 8
        for fields in replaced + uncached:
            env.install_sa(fields)
        for fields in replaced:
            refusable(env.sa_add(0, sa_fields(rng, fields.index)))
        for fields in replaced:
            refusable(env.esp_out(0, fields.index, inner_packet(rng, rng.randrange(200, 1400))))
        for fields in uncached:
            refusable(env.esp_out(1, fields.index, inner_packet(rng, rng.randrange(200, 1400))))
        started = await ring_all(env, [0, 1])
        label = f"two sa_add and three misses, zeroize at +{delay}"
        indices = [fields.index for fields in replaced + uncached]
        problems += await zeroize_and_recover(env, label, [0, 1], indices, started, delay)

    statuses = {status: count for status, count in sorted(env.scoreboard.statuses.items())}
    dut._log.info("record statuses %s", statuses)
    problems += env.scoreboard.errors
    assert not problems, "\n".join(problems)
    env.finish()


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def descriptor_fetch_bus_error(dut):
    env = await bring_up(dut, seed=73, rings=(0, 1, 2))
    rng = env.rng
    sa_list = [sa_fields(rng, 950 + k) for k in range(3)]
    for fields in sa_list:
        env.install_sa(fields)
    await env.regs.write(H.REG_ERR_STATUS, H.ERR_STATUS_VALID | H.ERR_STATUS_OVERFLOW)

    # Ring 2 loses descriptors 3 and 9 to read errors, one alone and one inside a burst
    # of four, while rings 0 and 1 run beside it
    failing = 2
    failed_addresses = []
    for position in range(14):
        if position in (3, 9):
            cookie = env.next_cookie()
            desc = layouts.esp_descriptor(H.OP_ESP_OUT, cookie, sa_list[failing].index, 100, 0, 0, 200)
            expected = failure(failing, 0, H.ST_BUS_ERROR, "descriptor read error")
            address = post_raw(env, failing, desc, expected)
            env.memory.inject_error(address, address + layouts.DESC_BYTES, SLVERR, "read", count=1)
            failed_addresses.append(address)
        else:
            env.esp_out(failing, sa_list[failing].index, inner_packet(rng, rng.randrange(64, 1400)))
        if position in (2, 5):
            await env.doorbell(failing)
        for ring in (0, 1):
            env.esp_out(ring, sa_list[ring].index, inner_packet(rng, rng.randrange(64, 1400)))
            await env.doorbell(ring)
    await env.doorbell(failing)
    await env.wait_done()

    hits = [rule.hits for rule in env.memory.error_rules]
    assert hits == [1, 1], f"descriptor read errors hit {hits}"
    assert env.scoreboard.statuses[H.ST_BUS_ERROR] == 2

    # The first error is captured with the descriptor's address and ring, the second only
    # sets overflow, and one error interrupt goes out
    problems = []
    status = await env.regs.read(H.REG_ERR_STATUS)
    unit = (status & H.ERR_STATUS_UNIT_MASK) >> H.ERR_STATUS_UNIT_SHIFT
    code = (status & H.ERR_STATUS_CODE_MASK) >> H.ERR_STATUS_CODE_SHIFT
    if not status & H.ERR_STATUS_VALID or unit != UNIT_DMA or code != H.ST_BUS_ERROR:
        problems.append(f"ERR_STATUS 0x{status:08x}, expected a DMA bus error")
    if not status & H.ERR_STATUS_OVERFLOW:
        problems.append(f"ERR_STATUS 0x{status:08x} without overflow after the second error")
    info = await env.regs.read(H.REG_ERR_INFO)
    if (info & H.ERR_INFO_RING_MASK) >> H.ERR_INFO_RING_SHIFT != failing:
        problems.append(f"ERR_INFO 0x{info:08x} does not name ring {failing}")
    address = await env.regs.read(H.REG_ERR_ADDR_HI) << 32 | await env.regs.read(H.REG_ERR_ADDR_LO)
    if address != failed_addresses[0]:
        problems.append(f"ERR_ADDR 0x{address:x}, descriptor at 0x{failed_addresses[0]:x}")
    interrupts = [int.from_bytes(data, "little") for _, data in env.error_interrupts]
    if interrupts != [0xE0E0_0001]:
        problems.append(f"error interrupts {interrupts}")
    env.finish()
    assert not problems, "\n".join(problems)


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def sa_writeback_error(dut):
    env = await bring_up(dut, seed=74, rings=(0, 1))
    rng = env.rng
    indices = same_set(0x33, 9)
    victim = sa_fields(rng, indices[0])
    others = [sa_fields(rng, index) for index in indices[1:]]
    for fields in [victim] + others:
        env.install_sa(fields)

    # the victim's state changes, so its record is marked open
    for _ in range(3):
        env.esp_out(0, victim.index, inner_packet(rng, rng.randrange(64, 1400)))
    await env.doorbell(0)
    await env.wait_done()
    record = env.model.sa_base + 512 * victim.index
    assert layouts.sa_state(env.memory.read(record, 512)).state_flags & H.SA_STATE_OPEN

    # Every write of its state now fails, and the other SAs of the set evict it
    rule = env.memory.inject_error(record + 64, record + 224, SLVERR, "write")
    for _ in range(4):
        for fields in others:
            env.esp_out(1, fields.index, inner_packet(rng, rng.randrange(64, 600)))
        await env.doorbell(1)
        await env.wait_done()
        if rule.hits:
            break
    assert rule.hits, "the victim SA was never written back"

    # The record still carries open, so the next fill poisons the SA
    state = layouts.sa_state(env.memory.read(record, 512))
    assert state.state_flags & H.SA_STATE_OPEN and state.seq == 0, state
    env.model.sas[victim.index].poisoned = True
    for _ in range(3):
        expected = env.esp_out(0, victim.index, inner_packet(rng, 200))
        assert expected.status == H.ST_UNCORRECTABLE
    env.esp_out(1, others[0].index, inner_packet(rng, 200))
    await env.doorbell(0)
    await env.doorbell(1)
    await env.wait_done()

    # sa_add replaces it, and the new SA counts from 1 under its new key
    env.memory.error_rules.remove(rule)
    replacement = sa_fields(rng, victim.index)
    env.sa_add(0, replacement)
    for _ in range(3):
        env.esp_out(0, victim.index, inner_packet(rng, rng.randrange(64, 1400)))
    await env.doorbell(0)
    await env.wait_done()
    assert env.scoreboard.statuses[H.ST_UNCORRECTABLE] == 3
    env.finish()


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def drbg_write_error(dut):
    env = await bring_up(dut, seed=75, rings=(0, 1, 2))
    rng = env.rng
    source = Entropy(dut, healthy_stream(rng, 30_000), seed=75)
    drbg = CtrDrbg(source.stream, H.DRBG_RESEED_INTERVAL_DEFAULT)
    await instantiate(env, source, drbg)
    outbound = sa_fields(rng, 960)
    await add_sas(env, 0, [outbound])

    # one good job fixes where the model stands
    jobs = [post_drbg(env, 1, 700)]
    await env.doorbell(1)
    await env.wait_done()
    check_outputs(env, drbg, jobs)

    # The failed job's destination and the DRBG state after it are not given, so only the
    # records are compared here and the DRBG is instantiated again afterwards
    dst, _ = env.reserve(3000, tag="drbg-error")
    env.memory.inject_error(dst, dst + 3000, SLVERR, "write")
    env.model.add_bus_error(dst, dst + 3000)
    expected = env.post(1, layouts.drbg_descriptor(H.OP_DRBG, env.next_cookie(), 3000, dst))
    assert expected.status == H.ST_BUS_ERROR

    # a second job loses only one beat in its middle
    dst, _ = env.reserve(5000, tag="drbg-error")
    env.memory.inject_error(dst + 2500, dst + 2501, SLVERR, "write")
    env.model.add_bus_error(dst + 2500, dst + 2501)
    expected = env.post(2, layouts.drbg_descriptor(H.OP_DRBG, env.next_cookie(), 5000, dst))
    assert expected.status == H.ST_BUS_ERROR
    for _ in range(4):
        env.esp_out(0, outbound.index, inner_packet(rng, rng.randrange(64, 1400)))
    post_drbg(env, 2, 64)
    await env.doorbell(1)
    await env.doorbell(0)
    await env.doorbell(2)
    await env.wait_done()

    await instantiate(env, source, drbg, personalization=rng.randbytes(32))
    jobs = [post_drbg(env, 1 + k % 2, byte_count) for k, byte_count in enumerate([33, 1024, 5000])]
    await env.doorbell(1)
    await env.doorbell(2)
    await env.wait_done()
    check_outputs(env, drbg, jobs)
    env.finish()


def faulted_outputs(drbg, byte_count, calls_before_reseed, refills):
    """Destinations a job can leave when the reseed before call calls_before_reseed fails.

    The refills may fall between any two generate calls, so every placement among the
    calls before the failure is a candidate."""
    chunks = (byte_count + 16 * CHUNK_BLOCKS - 1) // (16 * CHUNK_BLOCKS)
    candidates = set()
    for placed in range(refills + 1):
        for positions in itertools.combinations(range(calls_before_reseed), placed):
            state = clone(drbg)
            out = b""
            for call in range(calls_before_reseed):
                if call in positions:
                    state.generate(REFILL_BLOCKS)
                elif len(out) < 16 * CHUNK_BLOCKS * chunks:
                    blocks = min(CHUNK_BLOCKS, (byte_count - len(out) + 15) // 16)
                    out += state.generate(blocks)
            out = out[:byte_count]
            candidates.add(out + bytes(byte_count - len(out)))
    return candidates


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def drbg_fault_mid_job(dut):
    env = await bring_up(dut, seed=76, rings=(0, 1))
    rng = env.rng
    source = Entropy(dut, healthy_stream(rng, 30_000), seed=76)
    interval = 5
    await env.regs.write(H.REG_DRBG_RESEED_INTERVAL, interval)
    drbg = CtrDrbg(source.stream, interval)
    await instantiate(env, source, drbg)
    outbound = sa_fields(rng, 970)
    await add_sas(env, 0, [outbound])
    await env.regs.write(H.REG_ERR_STATUS, H.ERR_STATUS_VALID)

    # The job's sixth generate call needs a reseed, and the source is stuck by then, so the
    # repetition count fails in the middle of the job
    stuck = source.taken + 30
    source.stream[stuck : stuck + 600] = bytes([0xA7]) * 600
    byte_count = 12_000
    dst, _ = env.reserve(byte_count, tag="drbg-fault")
    env.memory.write(dst, bytes([0x5C]) * byte_count)
    expected = env.post(1, layouts.drbg_descriptor(H.OP_DRBG, env.next_cookie(), byte_count, dst))
    expected.status = H.ST_FAULT_CHECK
    expected.out_len = 0
    expected.note = "health test failed during the job"
    for _ in range(4):
        env.esp_out(0, outbound.index, inner_packet(rng, rng.randrange(64, 1400)))
    await env.doorbell(1)
    await env.doorbell(0)
    await env.wait_done(stall_cycles=LONG_STALL)

    seen = env.memory.read(dst, byte_count)
    candidates = faulted_outputs(drbg, byte_count, interval, drbg.refills)
    written = len(seen.rstrip(b"\x00"))
    dut._log.info("%d generated bytes before the zeros", written)
    assert seen in candidates, (
        f"destination does not hold generated bytes then zeros ({written} bytes before the zeros, "
        f"0x5C fill left: {seen.count(0x5C)})"
    )

    status = await drbg_idle(env)
    assert status == H.DRBG_STATUS_HEALTH_FAILED, f"DRBG_STATUS 0x{status:x}"
    valid, unit, code = await error_capture(env)
    assert valid and unit == H.ERR_UNIT_DRBG and code == H.ST_FAULT_CHECK, (valid, unit, code)

    # later jobs fail at once and write nothing
    env.model.drbg_usable = False
    refused = post_drbg(env, 1, 100)
    await env.doorbell(1)
    await env.wait_done()
    assert env.memory.read(refused.dst[0][0], 100) == bytes(100)
    env.finish()
