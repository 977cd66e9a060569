"""Every completion status of the interface specification, each from a directed case."""

import struct

import cocotb
from cocotb.triggers import ClockCycles

from axi_mem import DECERR, SLVERR
from driver import inner_packet, sa_fields
from model import crypto, hmac_spec, layouts
from model.aead import outer_header
from model.header import H
from model.model import Expected
from top_corners import post_raw
from top_ecc import SCRUB_FAST, arm, capture, wait_passes
from top_esp import add_sas, bring_up
from top_replay import bad_padding, forged, genuine, inbound_sa, pad_too_long
from top_spec_hmac import add_hmac_sas, esp_job, hmac_env, hmac_sa, peer
from top_watchdog import LIMIT_TICKS, wait_timeouts

STATUS_NAMES = {
    H.ST_SUCCESS: "success",
    H.ST_ICV_MISMATCH: "ICV mismatch",
    H.ST_REPLAY_REJECT: "replay reject",
    H.ST_BAD_PADDING: "bad padding",
    H.ST_SEQ_EXHAUSTED: "sequence exhausted",
    H.ST_LIFETIME_EXPIRED: "lifetime expired",
    H.ST_KEY_UNWRAP_FAIL: "key unwrap failure",
    H.ST_BUS_ERROR: "bus error",
    H.ST_MALFORMED: "malformed descriptor",
    H.ST_TIMEOUT: "timeout",
    H.ST_UNCORRECTABLE: "uncorrectable memory error",
    H.ST_FAULT_CHECK: "fault-check failure",
}
SCRUB_OFF = 1 << H.SCRUB_CFG_INTERVAL_SHIFT
INIT_CYCLES = 3000
UNKNOWN_OPCODE = 0x05
HELD_MESSAGE = 2000


class Plan:
    """Jobs posted with the status each must end in, checked against the model as they are posted."""

    def __init__(self):
        self.jobs = []

    def expect(self, job, status, note):
        assert job.status == status or any(candidate.status == status for candidate in job.candidates or []), (
            f"{note}: model expects {STATUS_NAMES.get(job.status, job.status)}, the case wants {STATUS_NAMES[status]}")
        job.note = note
        self.jobs.append((job, status, note))
        return job


async def clear_counts(env):
    for code in range(len(STATUS_NAMES)):
        await env.regs.write(H.REG_STATUS_COUNT_BASE + 4 * code, 0)
    return env.scoreboard.statuses.copy()


async def check_counts(env, before, recounted=()):
    """Each STATUS_COUNT register against the records delivered since it was cleared.

    recounted holds (record status, engine status) of jobs whose result word failed its check
    after the engine reported, which stay counted under the engine's status."""
    wrong = []
    for code, name in STATUS_NAMES.items():
        count = await env.regs.read(H.REG_STATUS_COUNT_BASE + 4 * code)
        records = env.scoreboard.statuses[code] - before[code]
        records += sum(engine == code for _, engine in recounted) - sum(record == code for record, _ in recounted)
        if count != records:
            wrong.append(f"{name}: STATUS_COUNT {count}, records {records}")
    assert not wrong, "; ".join(wrong)


def seen_statuses(env, plan):
    """Every planned status appears in a delivered record."""
    seen = {record.status for _, record in env.scoreboard.delivered}
    missing = sorted({STATUS_NAMES[status] for _, status, _ in plan.jobs} - {STATUS_NAMES[code] for code in seen})
    assert not missing, f"statuses never delivered: {missing}"


def check_refusals(env, plan):
    """Outbound jobs refused before dispatch write nothing, and those with a number limit or an
    oversized output report info 0."""
    records = {id(expected): record for expected, record in env.scoreboard.delivered}
    quiet = (H.ST_SEQ_EXHAUSTED, H.ST_LIFETIME_EXPIRED, H.ST_MALFORMED)
    problems = []
    for job, status, note in plan.jobs:
        if job.opcode != H.OP_ESP_OUT or status not in quiet + (H.ST_KEY_UNWRAP_FAIL,):
            continue
        fields = struct.unpack(layouts.ESP_FORMAT, job.desc)
        if fields[10] == 0 and env.memory.read(fields[7], fields[8]) != bytes(fields[8]):
            problems.append(f"{note}: output buffer written")
        if status in quiet and job.sa_index is not None and records[id(job)].info != 0:
            problems.append(f"{note}: info 0x{records[id(job)].info:x}")
    assert not problems, "; ".join(problems)


def truncated(fields, rng):
    """An ESP packet cut off inside its ESP header, with the outer lengths made to agree."""
    packet = bytearray(genuine(rng, fields, 40, size=200)[:26])
    packet[2:4] = len(packet).to_bytes(2, "big")
    packet[10:12] = b"\0\0"
    packet[10:12] = crypto.ipv4_checksum(packet[:20]).to_bytes(2, "big")
    return bytes(packet)


def sg_job(env, ring, sa_index, packet, table_offset, entries, side="src"):
    """An outbound job with an SG list on one side, placed table_offset bytes past 16-byte
    alignment, whose entries have the given lengths."""
    pieces = []
    start = 0
    for length in entries:
        address = env.buffers.take(length + 64, offset=env.rng.randrange(32))
        if side == "src":
            env.memory.write(address, packet[start : start + length])
        else:
            env.memory.allow_writes(address, length, f"dst{env.epoch}")
        pieces.append(layouts.sg_entry(address, length))
        start += length
    table = env.buffers.take(16 * len(entries) + 32, align=16) + table_offset
    env.memory.write(table, b"".join(pieces))
    capacity = len(packet) + 128
    if side == "src":
        dst, _ = env.reserve(capacity)
        desc = layouts.esp_descriptor(H.OP_ESP_OUT, env.next_cookie(), sa_index, len(packet), table, dst, capacity, len(entries), 0)
    else:
        src, _ = env.place(packet)
        desc = layouts.esp_descriptor(H.OP_ESP_OUT, env.next_cookie(), sa_index, len(packet), src, table, capacity, 0, len(entries))
    return env.post(ring, desc)


@cocotb.test(timeout_time=12, timeout_unit="ms")
async def esp_statuses(dut):
    env = await bring_up(dut, seed=1201, rings=(0, 1, 2))
    rng = env.rng
    plan = Plan()
    limited = sa_fields(rng, 7001, soft_packets=2, hard_packets=3)
    by_bytes = sa_fields(rng, 7002, hard_bytes=1000)
    last_plain = sa_fields(rng, 7003, seq=2**32 - 2)
    last_esn = sa_fields(rng, 7004, esn=True, seq=2**64 - 2)
    inbound = inbound_sa(rng, 7005)
    inbound_limited = inbound_sa(rng, 7006, hard_packets=2)
    faulty = sa_fields(rng, 7010)
    other = inbound_sa(rng, 7011)
    await add_sas(env, 0, [limited, by_bytes, last_plain, last_esn, inbound, inbound_limited, faulty, other])
    tampered = sa_fields(rng, 7008)
    env.install_sa(tampered, tamper=True)

    # SA commands
    plan.expect(env.sa_add(0, sa_fields(rng, 7007), wrap_key=bytes(32)), H.ST_KEY_UNWRAP_FAIL, "sa_add wrapped under another key")
    short = sa_fields(rng, 7013)
    short.blob = crypto.aes_key_wrap_with_padding(env.device_key, short.key[:28])
    plan.expect(env.sa_add(0, short), H.ST_KEY_UNWRAP_FAIL, "sa_add of 28 bytes of material wrapped to 40")
    invalid = sa_fields(rng, 7009)
    invalid.valid = False
    plan.expect(env.sa_add(0, invalid), H.ST_MALFORMED, "sa_add of a record with valid clear")

    # outbound limits, in per-SA order
    for position in range(4):
        plan.expect(env.esp_out(1, limited.index, inner_packet(rng, 300)), H.ST_SUCCESS if position < 3 else H.ST_LIFETIME_EXPIRED,
                    f"packet {position + 1} against a hard limit of 3 packets")
    for position in range(3):
        plan.expect(env.esp_out(1, by_bytes.index, inner_packet(rng, 400)), H.ST_SUCCESS if position < 2 else H.ST_LIFETIME_EXPIRED,
                    f"400-byte packet {position + 1} against a hard limit of 1,000 bytes")
    for fields, name in ((last_plain, "2^32 - 1 without ESN"), (last_esn, "2^64 - 1 with ESN")):
        plan.expect(env.esp_out(1, fields.index, inner_packet(rng, 200)), H.ST_SUCCESS, f"last number {name}")
        plan.expect(env.esp_out(1, fields.index, inner_packet(rng, 200)), H.ST_SEQ_EXHAUSTED, f"number past {name}")

    # outbound failures that name no limit
    plan.expect(env.esp_out(1, tampered.index, inner_packet(rng, 200)), H.ST_KEY_UNWRAP_FAIL, "fill of a tampered sealed blob")
    plan.expect(env.esp_out(1, 7007, inner_packet(rng, 200)), H.ST_MALFORMED, "SA whose sa_add failed")
    plan.expect(env.esp_out(1, 7012, inner_packet(rng, 200)), H.ST_MALFORMED, "SA never added")
    plan.expect(env.esp_out(1, faulty.index, inner_packet(rng, 1000), dst_len=600), H.ST_MALFORMED, "output larger than dst_len")
    unknown = layouts.esp_descriptor(0x05, env.next_cookie(), faulty.index, 100, 0, 0, 100)
    plan.expect(env.post(1, unknown), H.ST_MALFORMED, "unknown opcode")
    plan.expect(env.esp_out(1, faulty.index, inner_packet(rng, 900), read_error=SLVERR), H.ST_BUS_ERROR, "SLVERR on the payload read")
    plan.expect(env.esp_out(1, faulty.index, inner_packet(rng, 900), write_error=DECERR), H.ST_BUS_ERROR, "DECERR on the output write")
    packet = inner_packet(rng, 500)
    plan.expect(sg_job(env, 1, faulty.index, packet, 0, [200, 100]), H.ST_BUS_ERROR, "SG list 200 bytes short")
    plan.expect(sg_job(env, 1, faulty.index, packet, 8, [250, 250]), H.ST_BUS_ERROR, "SG list not 16-byte aligned")
    plan.expect(sg_job(env, 1, faulty.index, packet, 0, [300, 200], side="dst"), H.ST_BUS_ERROR, "output SG list short of the packet")
    plan.expect(sg_job(env, 1, faulty.index, packet, 4, [400, 300], side="dst"), H.ST_BUS_ERROR, "output SG list not 16-byte aligned")
    plan.expect(env.esp_out(1, faulty.index, inner_packet(rng, 700)), H.ST_SUCCESS, "job after the failures")

    # inbound, judged one at a time in dispatch order
    steps = [
        (genuine(rng, inbound, 1), H.ST_SUCCESS, "number 1"),
        (genuine(rng, inbound, 1), H.ST_REPLAY_REJECT, "number 1 again"),
        (forged(rng, inbound, 2), H.ST_ICV_MISMATCH, "number 2 with a bad ICV"),
        (genuine(rng, inbound, 2), H.ST_SUCCESS, "number 2 after its forgery"),
        (bad_padding(rng, inbound, 3), H.ST_BAD_PADDING, "pad bytes out of sequence"),
        (pad_too_long(rng, inbound, 4), H.ST_BAD_PADDING, "pad length past the payload"),
        (genuine(rng, inbound, 1500), H.ST_SUCCESS, "number 1500"),
        (genuine(rng, inbound, 5), H.ST_REPLAY_REJECT, "number 5, more than 1,023 below the top"),
        (genuine(rng, other, 6), H.ST_MALFORMED, "SPI of another SA"),
        (truncated(inbound, rng), H.ST_MALFORMED, "packet cut inside its ESP header"),
        (genuine(rng, inbound, 1501), H.ST_SUCCESS, "number 1501"),
    ]
    for packet, status, note in steps:
        plan.expect(env.esp_in(2, inbound.index, packet), status, note)
    plan.expect(env.esp_in(2, inbound.index, genuine(rng, inbound, 1502), read_error=DECERR), H.ST_BUS_ERROR, "DECERR on the packet read")
    for number in (1, 2, 3):
        plan.expect(env.esp_in(2, inbound_limited.index, genuine(rng, inbound_limited, number)),
                    H.ST_SUCCESS if number < 3 else H.ST_LIFETIME_EXPIRED, f"inbound packet {number} against a hard limit of 2")

    before = await clear_counts(env)
    for number in (0, 1, 2):
        await env.doorbell(number)
    await env.wait_done()
    await ClockCycles(dut.clk, 200)
    seen_statuses(env, plan)
    check_refusals(env, plan)
    await check_counts(env, before)
    interrupts = sorted(int.from_bytes(data, "little") for _, data in env.sa_interrupts)
    assert interrupts == [0x5A00_0000 | limited.index], f"SA interrupts {[hex(value) for value in interrupts]}"
    env.finish()


@cocotb.test(timeout_time=14, timeout_unit="ms")
async def error_manager_statuses(dut):
    env = await bring_up(dut, seed=1202, rings=(0, 1, 2))
    rng = env.rng
    plan = Plan()
    await env.regs.write(H.REG_SCRUB_CFG, SCRUB_OFF)
    steady = sa_fields(rng, 7101)
    held = sa_fields(rng, 7102)
    await add_sas(env, 0, [steady, held])
    before = await clear_counts(env)

    # fault-check failure: a drbg job while the DRBG is not instantiated
    target, _ = env.reserve(64, tag="drbg")
    plan.expect(env.post(1, layouts.drbg_descriptor(H.OP_DRBG, env.next_cookie(), 64, target)), H.ST_FAULT_CHECK,
                "drbg job before any instantiate")
    await env.doorbell(1)
    await env.wait_done()
    assert env.memory.read(target, 64) == bytes(64), "a refused drbg job wrote its destination"

    # bus error on a descriptor read: the record still comes, with cookie 0
    await env.regs.write(H.REG_ERR_STATUS, H.ERR_STATUS_VALID | H.ERR_STATUS_OVERFLOW)
    interrupts = len(env.error_interrupts)
    cookie = env.next_cookie()
    lost = Expected(ring=1, index=0, cookie=0, status=H.ST_BUS_ERROR, info=None, note="descriptor read error")
    address = post_raw(env, 1, layouts.esp_descriptor(H.OP_ESP_OUT, cookie, steady.index, 100, 0, 0, 200), lost)
    env.memory.inject_error(address, address + layouts.DESC_BYTES, SLVERR, "read", count=1)
    plan.jobs.append((lost, H.ST_BUS_ERROR, lost.note))
    plan.expect(env.esp_out(1, steady.index, inner_packet(rng, 300)), H.ST_SUCCESS, "job behind the lost descriptor")
    await env.doorbell(1)
    await env.wait_done()
    valid, unit, code, info, captured = await capture(env)
    assert valid and unit == H.UNIT_DMA and code == H.ST_BUS_ERROR, f"capture unit {unit} code {code}"
    assert captured == address and (info & H.ERR_INFO_RING_MASK) >> H.ERR_INFO_RING_SHIFT == 1, f"ERR_ADDR 0x{captured:x} ERR_INFO 0x{info:x}"
    assert len(env.error_interrupts) == interrupts + 1, "no error interrupt for the capture"

    # timeout: a payload read held past the DMA watchdog limit, the late data dropped
    await env.regs.write(H.REG_ERR_STATUS, H.ERR_STATUS_VALID | H.ERR_STATUS_OVERFLOW)
    interrupts = len(env.error_interrupts)
    await env.regs.write(H.REG_WDOG_DMA, LIMIT_TICKS)
    packet = inner_packet(rng, 1400)
    job = env.esp_out(2, held.index, packet)
    source = struct.unpack(layouts.ESP_FORMAT, job.desc)[6]
    hold = env.memory.hold_r(source + 256, source + 288, count=1)
    job.status, job.out_len = H.ST_TIMEOUT, 0
    env.model.sa_inexact(held.index)
    plan.jobs.append((job, H.ST_TIMEOUT, "payload read held past the watchdog limit"))
    plan.expect(env.esp_out(2, held.index, inner_packet(rng, 600)), H.ST_SUCCESS, "job behind the timed-out one")
    await env.doorbell(2)
    await wait_timeouts(env, 1)
    hold.release()
    await env.wait_done()
    valid, unit, code, _, captured = await capture(env)
    assert valid and unit == H.UNIT_DMA and code == H.ST_TIMEOUT and captured == 0, f"capture unit {unit} code {code} address 0x{captured:x}"
    assert await env.regs.read(H.REG_STATUS) & H.STATUS_FATAL, "a timeout capture does not set STATUS.FATAL"
    assert len(env.error_interrupts) == interrupts + 1, "no error interrupt for the timeout capture"
    await env.regs.write(H.REG_ERR_STATUS, H.ERR_STATUS_VALID)
    assert not await env.regs.read(H.REG_STATUS) & H.STATUS_FATAL, "STATUS.FATAL stays set after the capture is cleared"
    await env.regs.write(H.REG_WDOG_DMA, H.WDOG_DMA_DEFAULT)

    # uncorrectable memory error in a job's result word
    await arm(env, H.MEM_JOB_RESULT, 3, 40)
    job = env.esp_out(1, steady.index, inner_packet(rng, 300))
    job.status, job.out_len = H.ST_UNCORRECTABLE, 0
    plan.jobs.append((job, H.ST_UNCORRECTABLE, "double-bit error in the job's result word"))
    await env.doorbell(1)
    await env.wait_done()

    # uncorrectable memory error in the SA parameters written by a fill: the job that reads
    # them fails at dispatch, and the entry's state word is still good, so the SA is poisoned
    # until the next sa_add
    damaged = sa_fields(rng, 7103)
    env.install_sa(damaged)
    await arm(env, H.MEM_SA_PARAMS, 5, 9)
    for position in range(2):
        job = env.esp_out(1, damaged.index, inner_packet(rng, 300))
        job.status, job.out_len = H.ST_UNCORRECTABLE, 0
        plan.jobs.append((job, H.ST_UNCORRECTABLE, f"job {position + 1} on SA parameters with a double-bit error"))
        env.model.sas[damaged.index].poisoned = True
    await env.doorbell(1)
    await env.wait_done()
    assert not await env.regs.read(H.REG_ECC_INJECT) & H.ECC_INJECT_ARM, "the fill did not take the injection"
    await add_sas(env, 0, [sa_fields(rng, 7103)])
    plan.expect(env.esp_out(1, damaged.index, inner_packet(rng, 300)), H.ST_SUCCESS, "job after sa_add replaced the SA")
    await env.doorbell(1)
    await env.wait_done()

    # key unwrap failure after zeroize, until the device key is loaded again
    await env.regs.write(H.REG_KEY_CMD, H.KEY_CMD_ZEROIZE)
    for _ in range(2000):
        if not await env.regs.read(H.REG_KEY_STATUS) & (H.KEY_STATUS_ZEROIZE_BUSY | H.KEY_STATUS_LOADED):
            break
        await ClockCycles(dut.clk, 16)
    else:
        raise AssertionError("zeroize never finished")
    env.model.zeroize()
    plan.expect(env.esp_out(1, steady.index, inner_packet(rng, 300)), H.ST_KEY_UNWRAP_FAIL, "fill after zeroize")
    plan.expect(env.sa_add(0, sa_fields(rng, 7104)), H.ST_KEY_UNWRAP_FAIL, "sa_add without a device key")
    await env.doorbell(0)
    await env.doorbell(1)
    await env.wait_done()
    await env.load_device_key()
    plan.expect(env.esp_out(1, steady.index, inner_packet(rng, 300)), H.ST_SUCCESS, "job after the key is loaded again")
    await env.doorbell(1)
    await env.wait_done()

    seen_statuses(env, plan)
    await check_counts(env, before, recounted=[(H.ST_UNCORRECTABLE, H.ST_SUCCESS)])
    env.finish()


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def inbound_timeouts_keep_the_window(dut):
    """An inbound job timed out on its output write or its payload read passes the commit
    without touching the window, so its number is still new for a copy of the packet."""
    env = await bring_up(dut, seed=1206, rings=(0, 1))
    rng = env.rng
    fields = inbound_sa(rng, 7301, esn=True)
    await add_sas(env, 0, [fields])
    await env.regs.write(H.REG_WDOG_DMA, LIMIT_TICKS)
    before = await clear_counts(env)
    plan = Plan()
    plan.expect(env.esp_in(1, fields.index, genuine(rng, fields, 9)), H.ST_SUCCESS, "number 9")
    await env.doorbell(1)
    await env.wait_done()

    for number, kind in ((10, "write"), (11, "read")):
        packet = genuine(rng, fields, number, size=1200)
        source, _ = env.place(packet)
        output, _ = env.reserve(len(packet) + 64, tag=f"dst{env.epoch}")
        if kind == "write":
            hold = env.memory.hold_b(output, output + len(packet), count=1)
            env.model.add_bus_error(output, output + len(packet))
        else:
            hold = env.memory.hold_r(source + 256, source + 288, count=1)
            env.model.add_bus_error(source + 256, source + len(packet))
        desc = layouts.esp_descriptor(H.OP_ESP_IN, env.next_cookie(), fields.index, len(packet), source, output, len(packet) + 64)
        job = env.post(1, desc)
        env.model.clear_bus_errors()
        for candidate in [job] + (job.candidates or []):
            candidate.status, candidate.out_len = H.ST_TIMEOUT, 0
        plan.jobs.append((job, H.ST_TIMEOUT, f"number {number}, {kind} held past the watchdog limit"))
        await env.doorbell(1)
        await wait_timeouts(env, 1 if kind == "write" else 2)
        hold.release()
        await env.wait_done()
        plan.expect(env.esp_in(1, fields.index, packet), H.ST_SUCCESS, f"number {number} again after its timeout")
        await env.doorbell(1)
        await env.wait_done()

    plan.expect(env.esp_in(1, fields.index, genuine(rng, fields, 10)), H.ST_REPLAY_REJECT, "number 10 a third time")
    await env.doorbell(1)
    await env.wait_done()
    seen_statuses(env, plan)
    await check_counts(env, before)
    assert await env.regs.read(H.REG_WDOG_TIMEOUTS) == 2
    env.finish()


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def descriptor_word_error_halts_ring(dut):
    """A double-bit error in a job's descriptor word leaves no trustworthy queue address, so the
    job writes no record and its ring halts as for a failed record write. The other ring runs
    on, and a ring reset brings the halted ring back."""
    target = 2
    env = await bring_up(dut, seed=1207, rings=(0, 1, target))
    rng = env.rng
    await env.regs.write(H.REG_SCRUB_CFG, SCRUB_OFF)
    fields = {number: sa_fields(rng, 7400 + number) for number in (1, target)}
    await add_sas(env, 0, list(fields.values()))
    for number in (1, target):
        env.esp_out(number, fields[number].index, inner_packet(rng, 300))
        await env.doorbell(number)
    await env.wait_done()
    await env.regs.write(H.REG_ERR_STATUS, H.ERR_STATUS_VALID | H.ERR_STATUS_OVERFLOW)

    ring = env.rings[target]
    delivered = env.scoreboard.completed[target]
    await arm(env, H.MEM_JOB_INFO, 3, 40)
    victim = env.esp_out(target, fields[target].index, inner_packet(rng, 500))
    await env.doorbell(target)
    for _ in range(10_000 // 32):
        if not await env.regs.read(H.REG_ECC_INJECT) & H.ECC_INJECT_ARM:
            break
        await ClockCycles(dut.clk, 32)
    else:
        raise AssertionError("the descriptor never took the injection")
    behind = [env.esp_out(target, fields[target].index, inner_packet(rng, 500)) for _ in range(3)]
    await env.doorbell(target)
    for _ in range(6):
        env.esp_out(1, fields[1].index, inner_packet(rng, 700))
    await env.doorbell(1)
    await env.wait_done([1])
    await ClockCycles(dut.clk, 3000)

    status = await env.regs.read_ring(target, H.RING_STATUS)
    error = await env.regs.read_ring(target, H.RING_ERROR)
    tail = await env.regs.read_ring(target, H.RING_CQ_TAIL)
    assert status & H.RING_STATUS_HALTED, f"STATUS 0x{status:x}: the ring did not halt"
    assert error & H.RING_ERROR_VALID and error >> H.RING_ERROR_INDEX_SHIFT == victim.index, f"ERROR 0x{error:x}, job at {victim.index}"
    assert tail == delivered and env.scoreboard.completed[target] == delivered, "a record was written for the job or those behind it"
    captured = await env.regs.read(H.REG_ERR_STATUS)
    assert captured & H.ERR_STATUS_VALID and await env.regs.read(H.REG_STATUS) & H.STATUS_FATAL, f"ERR_STATUS 0x{captured:x}"

    ring.consume = False
    await env.ring_reset(target)
    assert env.scoreboard.forget(target) == 1 + len(behind)
    env.model.sa_inexact(fields[target].index)
    ring.consume = True
    await env.ring_command(target, H.RING_CMD_START)
    for _ in range(3):
        env.esp_out(target, fields[target].index, inner_packet(rng, 500))
    await env.doorbell(target)
    await env.wait_done()
    env.finish()


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def injection_rules(dut):
    """Error injection as the specification gives it: a write to ECC_INJECT while armed is
    ignored, a code bit past the end of the word flips nothing, and two bits in different
    64-bit chunks of an SA word make two corrected errors and no failed job."""
    env = await bring_up(dut, seed=1208, rings=(0, 1))
    rng = env.rng
    await env.regs.write(H.REG_SCRUB_CFG, SCRUB_OFF)
    fields = sa_fields(rng, 7500)
    await add_sas(env, 0, [fields])
    await ClockCycles(dut.clk, INIT_CYCLES)

    # armed injections ignore writes, and one past the 81-bit result word flips nothing
    await arm(env, H.MEM_JOB_RESULT, 100)
    armed = await env.regs.read(H.REG_ECC_INJECT)
    await env.regs.write(H.REG_ECC_INJECT, H.ECC_INJECT_ARM | H.MEM_SA_STATE << H.ECC_INJECT_MEMORY_SHIFT | 7)
    assert await env.regs.read(H.REG_ECC_INJECT) == armed, "a write to ECC_INJECT while armed was taken"
    env.esp_out(1, fields.index, inner_packet(rng, 300))
    await env.doorbell(1)
    await env.wait_done()
    assert not await env.regs.read(H.REG_ECC_INJECT) & H.ECC_INJECT_ARM, "the job's result word did not take the injection"

    # two chunks of the SA state word, written by the next state update
    await arm(env, H.MEM_SA_STATE, 5, 72 + 5)
    env.esp_out(1, fields.index, inner_packet(rng, 300))
    await env.doorbell(1)
    await env.wait_done()
    assert not await env.regs.read(H.REG_ECC_INJECT) & H.ECC_INJECT_ARM, "the state update did not take the injection"
    await env.regs.write(H.REG_SCRUB_CFG, SCRUB_FAST)
    await wait_passes(env, 2)
    await wait_passes(env, 2, sa=True)
    counts = await env.regs.read(H.REG_ECC_CORRECTED), await env.regs.read(H.REG_ECC_UNCORRECTABLE)
    for _ in range(2):
        env.esp_out(1, fields.index, inner_packet(rng, 300))
    await env.doorbell(1)
    await env.wait_done()
    env.finish()
    assert counts == (2, 0), f"ECC_CORRECTED and ECC_UNCORRECTABLE {counts}, expected two corrections in the SA word and none past the result word"


async def uncorrectable_sa_entry(dut, seed, memory, through_sa_add):
    """A double-bit error armed for one SA memory before sa_add or before a fill. The fill of
    the first job takes it, and every job of the SA then fails with uncorrectable memory error
    until sa_add replaces it."""
    env = await bring_up(dut, seed=seed, rings=(0, 1))
    rng = env.rng
    await env.regs.write(H.REG_SCRUB_CFG, SCRUB_OFF)
    damaged = sa_fields(rng, 7150 + memory)
    # The SA cache fills its memories after reset, and an injection armed before it is done
    # may land there
    await ClockCycles(dut.clk, INIT_CYCLES)
    await arm(env, memory, 5, 9)
    if through_sa_add:
        # sa_add of an SA that is not cached writes only its table record, so the injection
        # stays armed for the fill of the first job
        await add_sas(env, 0, [damaged])
        assert await env.regs.read(H.REG_ECC_INJECT) & H.ECC_INJECT_ARM, "sa_add of an uncached SA took the injection"
    else:
        env.install_sa(damaged)
    for position in range(3):
        job = env.esp_out(1, damaged.index, inner_packet(rng, 300))
        refused = Expected(**{**job.__dict__, "status": H.ST_UNCORRECTABLE, "out_len": 0, "candidates": None})
        # Keys are read by the lane that runs the job, and the error sits in lane 0's copy,
        # so a job on lane 1 may still succeed, but only with the right bytes
        job.candidates = [refused, job] if memory == H.MEM_SA_KEYS else [refused]
    await env.doorbell(1)
    await env.wait_done()
    assert not await env.regs.read(H.REG_ECC_INJECT) & H.ECC_INJECT_ARM, "no write took the injection"
    await add_sas(env, 0, [sa_fields(rng, damaged.index)])
    env.esp_out(1, damaged.index, inner_packet(rng, 300))
    await env.doorbell(1)
    await env.wait_done()
    env.finish()


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def parameters_error_at_sa_add(dut):
    await uncorrectable_sa_entry(dut, 1204, H.MEM_SA_PARAMS, through_sa_add=True)


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def key_error_at_fill(dut):
    await uncorrectable_sa_entry(dut, 1205, H.MEM_SA_KEYS, through_sa_add=False)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def cbc_hmac_statuses(dut):
    env = await hmac_env(dut, seed=1203, rings=(0, 1, 2))
    rng = env.rng
    plan = Plan()
    outbound = hmac_sa(rng, 7201, hmac_spec.CIPHER_CBC, H.AUTH_SHA256_128, hard_packets=2)
    last = hmac_sa(rng, 7202, hmac_spec.CIPHER_CBC, H.AUTH_SHA256_128, seq=2**32 - 1)
    inbound = hmac_sa(rng, 7203, hmac_spec.CIPHER_CBC, H.AUTH_SHA256_128, inbound=True, replay=True)
    added = await add_hmac_sas(env, 0, [outbound, last, inbound])
    # Stop here when the block refuses the SAs, rather than run every job against them
    env.scoreboard.assert_clean()
    assert all(job.status == H.ST_SUCCESS for job in added)

    for position in range(3):
        plan.expect(esp_job(env, 1, H.OP_ESP_OUT, outbound.index, inner_packet(rng, 1400), iv=rng.randbytes(16)),
                    H.ST_SUCCESS if position < 2 else H.ST_LIFETIME_EXPIRED, f"CBC packet {position + 1} against a hard limit of 2")
    plan.expect(esp_job(env, 1, H.OP_ESP_OUT, last.index, inner_packet(rng, 200), iv=rng.randbytes(16)), H.ST_SEQ_EXHAUSTED,
                "CBC packet past 2^32 - 1")

    def cbc_packet(number, plaintext=None):
        """A peer's CBC packet, or one around plaintext that already holds its own trailer."""
        iv = rng.randbytes(16)
        if plaintext is None:
            return peer(inbound, inner_packet(rng, 600), number, iv)
        sa = inbound.as_dict()
        encryptor = hmac_spec.keystream_cipher(sa, iv).encryptor()
        covered = struct.pack("!II", sa["spi"], number) + iv + encryptor.update(plaintext) + encryptor.finalize()
        esp = covered + hmac_spec.integrity(sa, covered, number)
        return outer_header(inbound.template[:20], len(esp)) + esp

    forged_packet = bytearray(cbc_packet(2))
    forged_packet[-3] ^= 0x40
    # Pad bytes 9, 9 where 1, 2 belong, behind a 92-byte packet, fill the last block with a
    # good ICV over them
    body = inner_packet(rng, 92)
    steps = [
        (cbc_packet(1), H.ST_SUCCESS, "CBC number 1"),
        (cbc_packet(1), H.ST_REPLAY_REJECT, "CBC number 1 again"),
        (bytes(forged_packet), H.ST_ICV_MISMATCH, "CBC number 2 with a bad ICV"),
        (cbc_packet(3, body + bytes([9, 9, 2, crypto.PROTO_IPV4])), H.ST_BAD_PADDING, "CBC pad bytes out of sequence"),
        (cbc_packet(4), H.ST_SUCCESS, "CBC number 4"),
    ]
    for packet, status, note in steps:
        plan.expect(esp_job(env, 2, H.OP_ESP_IN, inbound.index, packet), status, note)
    for number in (1, 2):
        await env.doorbell(number)
    await env.wait_done(timeout_cycles=600_000)
    seen_statuses(env, plan)
    env.finish()


def unknown_job(env, number):
    job = env.post(number, layouts.esp_descriptor(UNKNOWN_OPCODE, env.next_cookie(), 0, 100, 0, 0, 100))
    assert job.status == H.ST_MALFORMED, "the model does not refuse an unknown opcode"
    return job


async def poll(env, read, done, cycles, failure):
    for _ in range(cycles // 32):
        value = await read()
        if done(value):
            return value
        await ClockCycles(env.dut.clk, 32)
    raise AssertionError(failure)


async def ring_bits(env, low):
    return await env.regs.read(low + 4) << 32 | await env.regs.read(low)


async def fill_ring(env, number, count):
    """Run count unknown-opcode jobs through a ring, a ring's worth at a time."""
    while count:
        batch = min(count, env.room(number))
        for _ in range(batch):
            unknown_job(env, number)
        await env.doorbell(number)
        await env.wait_done([number])
        count -= batch


async def lose_descriptor(env, number, bits, fields, other, ahead=0):
    """Damage the descriptor word of the next job of ring number with a double-bit error and
    post jobs behind it in the same doorbell. With ahead, that many jobs of the ring are held
    in flight by their output writes while the damaged one arrives. Returns the problems
    found once the ring has halted."""
    ring = env.rings[number]
    where = f"ring {number} code bits {bits[0]} and {bits[1]}"
    problems = []
    await env.regs.write(H.REG_ERR_STATUS, H.ERR_STATUS_VALID | H.ERR_STATUS_OVERFLOW)
    interrupts = len(env.error_interrupts)
    halts = await env.regs.read(H.REG_RING_HALTS)

    # jobs ahead, each seen writing its output before the injection is armed
    hold = None
    if ahead:
        held = [env.esp_out(number, fields[number].index, inner_packet(env.rng, 1200)) for _ in range(ahead)]
        start = held[0].dst[0][0]
        end = held[-1].dst[0][0] + held[-1].dst[0][1]
        hold = env.memory.hold_b(start, end)
        await env.doorbell(number)

        def writing(job):
            address, length = job.dst[0]
            return any(address <= base < address + length for _, base, _ in env.memory.burst_log)

        for _ in range(40_000 // 64):
            if all(writing(job) for job in held):
                break
            await ClockCycles(env.dut.clk, 64)
        else:
            raise AssertionError(f"{where}: the jobs ahead never started writing")

    # damaged job and the jobs behind it
    await arm(env, H.MEM_JOB_INFO, *bits)
    position = ring.tail
    unknown_job(env, number)
    env.esp_out(number, fields[number].index, inner_packet(env.rng, 400))
    unknown_job(env, number)
    env.esp_out(number, fields[number].index, inner_packet(env.rng, 400))
    await env.doorbell(number)
    await poll(env, lambda: env.regs.read(H.REG_ECC_INJECT), lambda value: not value & H.ECC_INJECT_ARM, 20_000,
               f"{where}: the descriptor never took the injection")
    if hold is not None:
        hold.release()

    # another ring keeps going
    for _ in range(4):
        env.esp_out(other, fields[other].index, inner_packet(env.rng, 600))
    await env.doorbell(other)
    await env.wait_done([other])

    await poll(env, lambda: env.regs.read_ring(number, H.RING_STATUS), lambda value: value & H.RING_STATUS_HALTED, 40_000,
               f"{where}: the ring never halted")
    await ClockCycles(env.dut.clk, 3000)
    await env.drain(ring)

    # records up to the damaged job only. Jobs ahead that share its completion-queue write
    # (four records at most) may be lost with it, and ERROR then names the first of them.
    delivered = ring.consumed
    if delivered > position:
        problems.append(f"{where}: {delivered - position} records written for the damaged job and those behind it")
    elif delivered < position - min(ahead, 3):
        problems.append(f"{where}: {position - delivered} records lost ahead of the damaged job")
    error = await env.regs.read_ring(number, H.RING_ERROR)
    env.dut._log.info("%s: damaged job at index %d, %d records delivered, ERROR 0x%08x",
                      where, position % ring.entries, delivered, error)
    wanted = (delivered % ring.entries) << H.RING_ERROR_INDEX_SHIFT | H.RING_ERROR_VALID
    if error & (H.RING_ERROR_INDEX_MASK | H.RING_ERROR_VALID) != wanted:
        problems.append(f"{where}: ERROR 0x{error:08x}, expected 0x{wanted:08x} (damaged job at index {position % ring.entries})")
    tail = await env.regs.read_ring(number, H.RING_CQ_TAIL)
    if tail != delivered % ring.cq_entries:
        problems.append(f"{where}: CQ_TAIL {tail} after {delivered} records")

    # error manager view of the halt
    bit = 1 << number
    halted = await ring_bits(env, H.REG_RING_HALTED_LO)
    lost = await ring_bits(env, H.REG_RING_LOST_LO)
    count = await env.regs.read(H.REG_RING_HALTS)
    if halted != bit or lost != bit or count != halts + 1:
        problems.append(f"{where}: RING_HALTED 0x{halted:x}, RING_LOST 0x{lost:x}, RING_HALTS {halts} to {count}")

    # first-error capture
    valid, unit, code, info, _ = await capture(env)
    ring_field = (info & H.ERR_INFO_RING_MASK) >> H.ERR_INFO_RING_SHIFT
    fatal = await env.regs.read(H.REG_STATUS) & H.STATUS_FATAL
    if not valid or code != H.ST_UNCORRECTABLE or ring_field != number or not fatal:
        problems.append(f"{where}: capture valid {valid} unit {unit} code {code} ERR_INFO ring {ring_field}, STATUS.FATAL {bool(fatal)}")
    if len(env.error_interrupts) != interrupts + 1:
        problems.append(f"{where}: {len(env.error_interrupts) - interrupts} error interrupts for one capture")
    await env.regs.write(H.REG_ERR_STATUS, H.ERR_STATUS_VALID | H.ERR_STATUS_OVERFLOW)
    return problems


async def restart_ring(env, number, fields):
    """Reset a halted ring, check that the reset cleared its queue state and halt, and run jobs
    through it again from index 0."""
    ring = env.rings[number]
    problems = []
    ring.consume = False
    await env.ring_reset(number)
    env.scoreboard.forget(number)
    env.model.sa_inexact(fields.index)
    names = ("STATUS", "ERROR", "HEAD", "TAIL", "CQ_HEAD", "CQ_TAIL")
    offsets = (H.RING_STATUS, H.RING_ERROR, H.RING_HEAD, H.RING_TAIL, H.RING_CQ_HEAD, H.RING_CQ_TAIL)
    values = [await env.regs.read_ring(number, offset) for offset in offsets]
    values[0] &= H.RING_STATUS_STARTED | H.RING_STATUS_RESET_BUSY | H.RING_STATUS_HALTED | H.RING_STATUS_INFLIGHT_MASK
    if any(values):
        problems.append(f"ring {number} after its reset: " + ", ".join(f"{name} 0x{value:x}" for name, value in zip(names, values)))
    halted = await ring_bits(env, H.REG_RING_HALTED_LO)
    lost = await ring_bits(env, H.REG_RING_LOST_LO)
    if (halted | lost) >> number & 1:
        problems.append(f"ring {number} after its reset: RING_HALTED 0x{halted:x}, RING_LOST 0x{lost:x}")

    ring.consume = True
    await env.ring_command(number, H.RING_CMD_START)
    unknown_job(env, number)
    env.esp_out(number, fields.index, inner_packet(env.rng, 500))
    unknown_job(env, number)
    await env.doorbell(number)
    await env.wait_done([number])
    return problems


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def descriptor_word_error_index(dut):
    """ERROR of a ring halted by an uncorrectable descriptor word names the damaged job's own
    index, wherever the two bad bits sit in the word."""
    target, other, small = 2, 1, 3
    env = await bring_up(dut, seed=1209, rings=(0, other))
    rng = env.rng
    await env.setup_ring(target, size_log2=6, cq_log2=6)
    await env.setup_ring(small, size_log2=3, cq_log2=3)
    await env.regs.write(H.REG_SCRUB_CFG, 0)
    await env.regs.write(H.REG_RING_HALTS, 0)
    fields = {number: sa_fields(rng, 7600 + number) for number in (other, target, small)}
    await add_sas(env, 0, list(fields.values()))
    problems = []

    # bit pairs over the whole 121-bit word, the first as reported with five jobs ahead
    for bits, before in (((17, 111), 5), ((3, 40), 2), ((98, 104), 9), ((0, 120), 0), ((64, 112), 20), ((105, 110), 1)):
        await fill_ring(env, target, before)
        problems += await lose_descriptor(env, target, bits, fields, other)
        problems += await restart_ring(env, target, fields[target])

    # an 8-entry ring past its second wrap, damaged job at index 5
    await fill_ring(env, small, 21)
    problems += await lose_descriptor(env, small, (97, 111), fields, other)
    problems += await restart_ring(env, small, fields[small])

    # damaged job in the middle of a batch, four jobs of the ring still in flight ahead of it
    await fill_ring(env, target, 3)
    problems += await lose_descriptor(env, target, (50, 109), fields, other, ahead=4)
    problems += await restart_ring(env, target, fields[target])

    env.finish()
    assert not problems, "\n".join(problems)


async def open_messages(env, number, address):
    """Send ring number's completion message to address after every record."""
    messages = []
    env.memory.allow_writes(address, 4, f"message{number}")
    env.memory.on_write(address, 4, lambda at, data: messages.append(int.from_bytes(data, "little")))
    await env.regs.write_ring(number, H.RING_IRQ_ADDR_LO, address & 0xFFFFFFFF)
    await env.regs.write_ring(number, H.RING_IRQ_ADDR_HI, address >> 32)
    await env.regs.write_ring(number, H.RING_IRQ_CFG, H.RING_IRQ_CFG_ENABLE | 1)
    return messages


async def wait_messages(env, messages, count, cycles=20_000):
    start = env.memory.cycle
    while len(messages) < count and env.memory.cycle - start < cycles:
        await ClockCycles(env.dut.clk, 32)
    return len(messages) >= count


async def fail_message(env, addresses, failing, response, fields):
    """One record on each ring of addresses, whose messages go out together, with the memory
    answering ring failing's message with response. Returns the problems found."""
    rings = list(addresses)
    where = f"ring {failing} message at 0x{addresses[failing]:x} answered {'SLVERR' if response == SLVERR else 'DECERR'}"
    problems = []
    await env.regs.write(H.REG_ERR_STATUS, H.ERR_STATUS_VALID | H.ERR_STATUS_OVERFLOW)
    before = await clear_counts(env)
    interrupts = len(env.error_interrupts)
    boxes = {number: await open_messages(env, number, address) for number, address in addresses.items()}
    rule = env.memory.inject_error(addresses[failing], addresses[failing] + 4, response, "write", count=1)
    holds = {}
    if len(rings) > 1:
        holds = {number: env.memory.hold_b(address, address + 4, delay=HELD_MESSAGE, count=1) for number, address in addresses.items()}

    for number in rings:
        env.esp_out(number, fields[number].index, inner_packet(env.rng, 300))
    for number in rings:
        await env.doorbell(number)
    await env.wait_done(rings)
    await poll(env, lambda: env.regs.read(H.REG_ERR_STATUS), lambda value: value & H.ERR_STATUS_VALID, 20_000,
               f"{where}: nothing captured")
    for number in rings:
        if number != failing and not await wait_messages(env, boxes[number], 1):
            problems.append(f"ring {number}: no message beside the failed one")
    if holds:
        issued = {number: hold.first_hit_cycle for number, hold in holds.items()}
        env.dut._log.info("messages by ring written at cycles %s, each answered %d cycles later", issued, HELD_MESSAGE)

    if rule.hits != 1:
        problems.append(f"{where}: {rule.hits} writes reached the message address")

    # capture of the failed message
    valid, unit, code, info, address = await capture(env)
    status = await env.regs.read(H.REG_ERR_STATUS)
    ring_field = (info & H.ERR_INFO_RING_MASK) >> H.ERR_INFO_RING_SHIFT
    if not valid or status & H.ERR_STATUS_OVERFLOW or unit != H.UNIT_HOST or code != H.ST_BUS_ERROR:
        problems.append(f"{where}: ERR_STATUS 0x{status:08x}, expected unit host and bus error without overflow")
    if address != addresses[failing]:
        problems.append(f"{where}: ERR_ADDR 0x{address:x}, expected the message address 0x{addresses[failing]:x}")
    # We take 0 or the ring in ERR_INFO, because a message belongs to no job
    if ring_field not in (0, failing):
        problems.append(f"{where}: ERR_INFO 0x{info:08x} names ring {ring_field}")
    if await env.regs.read(H.REG_STATUS) & H.STATUS_FATAL:
        problems.append(f"{where}: STATUS.FATAL set for a bus error")

    # the rings go on, and the failing one sends the message of its next record
    for number in rings:
        state = await env.regs.read_ring(number, H.RING_STATUS)
        error = await env.regs.read_ring(number, H.RING_ERROR)
        if state & H.RING_STATUS_HALTED or error:
            problems.append(f"ring {number}: STATUS 0x{state:x} ERROR 0x{error:x} after a failed message")
    halted = await ring_bits(env, H.REG_RING_HALTED_LO)
    halts = await env.regs.read(H.REG_RING_HALTS)
    if halted or halts:
        problems.append(f"{where}: RING_HALTED 0x{halted:x}, RING_HALTS {halts}")
    earlier = len(boxes[failing])
    env.esp_out(failing, fields[failing].index, inner_packet(env.rng, 300))
    await env.doorbell(failing)
    await env.wait_done([failing])
    if not await wait_messages(env, boxes[failing], earlier + 1):
        problems.append(f"{where}: no message for the ring's next record")
    for number in rings:
        ring = env.rings[number]
        tail = await env.regs.read_ring(number, H.RING_CQ_TAIL)
        if tail != ring.consumed % ring.cq_entries:
            problems.append(f"ring {number}: CQ_TAIL {tail} after {ring.consumed} records")
        data = 0x1C00_0000 | number
        if any(value != data for value in boxes[number]):
            problems.append(f"ring {number}: messages {[hex(value) for value in boxes[number]]}, expected 0x{data:x}")
        if number != failing and len(boxes[number]) != 1:
            problems.append(f"ring {number}: {len(boxes[number])} messages for one record")
        await env.regs.write_ring(number, H.RING_IRQ_CFG, 0)
    await wait_messages(env, env.error_interrupts, interrupts + 1)
    sent = [int.from_bytes(data, "little") for _, data in env.error_interrupts[interrupts:]]
    if sent != [0xE0E0_0001]:
        problems.append(f"{where}: error interrupts {[hex(value) for value in sent]} for one capture")
    try:
        await check_counts(env, before)
    except AssertionError as counts:
        problems.append(f"{where}: {counts}")
    await env.regs.write(H.REG_ERR_STATUS, H.ERR_STATUS_VALID | H.ERR_STATUS_OVERFLOW)
    return problems


@cocotb.test(timeout_time=12, timeout_unit="ms")
async def message_write_error_address(dut):
    """A completion message answered with an error is captured with its own address in
    ERR_ADDR, and the ring's records and later messages still go out."""
    env = await bring_up(dut, seed=1210, rings=(0, 1, 2, 3, 4))
    rng = env.rng
    await env.regs.write(H.REG_RING_HALTS, 0)
    fields = {number: sa_fields(rng, 7700 + number) for number in (1, 2, 3, 4)}
    await add_sas(env, 0, list(fields.values()))
    problems = []

    # one ring, below and above 4 GB
    problems += await fail_message(env, {1: 0x8000_1040}, 1, SLVERR, fields)
    problems += await fail_message(env, {1: 0x2B4C_6D8E_A0C2_E4C4}, 1, SLVERR, fields)
    problems += await fail_message(env, {2: 0x03A5_C3D4_1000_0F88}, 2, DECERR, fields)

    # four rings' messages held open together, one of them failing
    addresses = {number: 0x0157_9BDF_0000_0000 + 0x1_0000_0000 * number + 0x40 * number for number in (1, 2, 3, 4)}
    problems += await fail_message(env, addresses, 3, SLVERR, fields)
    addresses = {number: 0x0246_8ACE_0000_0100 + 0x1_0000_0000 * number for number in (1, 2, 3, 4)}
    problems += await fail_message(env, addresses, 2, DECERR, fields)

    env.finish()
    assert not problems, "\n".join(problems)
