"""SA cache and key store against models built from the interface specification."""

import os

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge
from cryptography.hazmat.primitives.ciphers.aead import AESSIV
from cryptography.hazmat.primitives.keywrap import aes_key_wrap_with_padding

from sa_env import (
    OP_ADD, OP_DELETE, OP_ESP_IN, OP_FLUSH, OP_FLUSH_ALL, OP_ESP_OUT, STAGE_BASE, ST_BUS_ERROR, ST_KEY_UNWRAP_FAIL, ST_MALFORMED,
    ST_SUCCESS, ST_UNCORRECTABLE, STATE_OPEN, TABLE_BASE, UNIT_SA, Bench, SaRecord, set_of, table_key,
)


def state_of(record_bytes):
    return {
        "seq": int.from_bytes(record_bytes[64:72], "little"),
        "bytes": int.from_bytes(record_bytes[72:80], "little"),
        "packets": int.from_bytes(record_bytes[80:88], "little"),
        "flags": int.from_bytes(record_bytes[88:92], "little"),
        "index": int.from_bytes(record_bytes[92:96], "little"),
    }


@cocotb.test(timeout_time=400, timeout_unit="us")
async def fill_then_hits(dut):
    """Misses fill from the table, open the sealed keys and mark the record open; repeats hit."""
    bench = Bench(dut, seed=1)
    await bench.reset()
    await bench.load_key()
    records = [SaRecord(index) for index in (3, 4097, 300, 65535)]
    for record in records:
        bench.add_table_sa(record)

    jobs = []
    for _ in range(3):
        for record in records:
            jobs.append(bench.sched.submit(OP_ESP_OUT, record.index))
    await bench.wait_quiet(jobs)
    await bench.drain_pins()
    bench.check_clean()

    assert all(job in bench.esp.hit_jobs for job in jobs), bench.sched.done
    fills = [cmd for _, cmd in bench.memory.read_log]
    assert len(fills) == len(records), f"{len(fills)} record reads"
    for record in records:
        hits = [h for h in bench.esp.hits if h["sa_index"] == record.index]
        assert len(hits) == 3
        assert len({h["entry"] for h in hits}) == 1
        assert hits[0]["entry"] >> 2 == set_of(record.index)
        host = state_of(bench.memory.record(record.index))
        assert host["flags"] & STATE_OPEN, "open mark missing"
        assert host["seq"] == record.seq, "open mark must carry the state as read"
    assert bench.esp.state_reads == len(jobs) and bench.esp.key_reads == len(jobs)

    # Hits come back in request order for each SA
    order = [h["job"] for h in bench.esp.hits]
    for record in records:
        mine = [j for j in jobs if j in order and bench.esp.hit_jobs[j]["sa_index"] == record.index]
        assert mine == [j for j in order if bench.esp.hit_jobs[j]["sa_index"] == record.index]


def same_set(set_index, count, start=1):
    """SA indices that hash to one set."""
    return [(high << 8) | (set_index ^ high) for high in range(start, start + count)]


async def wait_for(dut, condition, limit, what):
    for _ in range(limit):
        await FallingEdge(dut.clk)
        if condition():
            return
    raise AssertionError(f"timed out waiting for {what}")


@cocotb.test(timeout_time=400, timeout_unit="us")
async def eviction_writes_back(dut):
    """Six SAs in one set: evictions write back the dirty state with open cleared, and a
    later miss sees the written-back counters."""
    bench = Bench(dut, seed=2)
    await bench.reset()
    await bench.load_key()
    indices = same_set(9, 6)
    records = [SaRecord(index) for index in indices]
    for record in records:
        bench.add_table_sa(record)

    for round_index in range(3):
        jobs = [bench.sched.submit(OP_ESP_OUT, index) for index in indices]
        await bench.wait_quiet(jobs)
        await bench.drain_pins()
    bench.check_clean()
    assert all(job in bench.esp.hit_jobs for job in jobs)

    writebacks = [(cmd, data) for _, cmd, data, error in bench.memory.write_log if cmd["length"] == 160]
    assert writebacks, "no write-back seen"
    for cmd, data in writebacks:
        assert cmd["offset"] == 64
        index = (cmd["addr"] - TABLE_BASE) // 512
        assert int.from_bytes(data[24:28], "little") & STATE_OPEN == 0, "eviction must clear open"
        assert int.from_bytes(data[28:32], "little") == index
        assert data[32:160] == bench.expect[index]["record"].window, "window changed on the way back"
    # Every SA went through three jobs, so its counters moved three times in total
    for record in records:
        assert bench.expect[record.index]["state"]["seq"] == record.seq + 3


@cocotb.test(timeout_time=400, timeout_unit="us")
async def hit_under_miss(dut):
    """A slow fill on one SA does not hold hits of an SA already cached."""
    bench = Bench(dut, seed=3, read_latency=(400, 400))
    await bench.reset()
    await bench.load_key()
    fast, slow = SaRecord(10), SaRecord(11)
    bench.add_table_sa(fast)
    bench.add_table_sa(slow)
    first = bench.sched.submit(OP_ESP_OUT, fast.index)
    await bench.wait_quiet([first])
    slow_jobs = [bench.sched.submit(OP_ESP_OUT, slow.index) for _ in range(3)]
    fast_jobs = [bench.sched.submit(OP_ESP_OUT, fast.index) for _ in range(6)]
    await bench.wait_quiet(slow_jobs + fast_jobs)
    await bench.drain_pins()
    bench.check_clean()
    order = [h["job"] for h in bench.esp.hits]
    assert max(order.index(j) for j in fast_jobs) < min(order.index(j) for j in slow_jobs), order
    assert [j for j in order if j in slow_jobs] == slow_jobs


@cocotb.test(timeout_time=400, timeout_unit="us")
async def open_mark_poisons(dut):
    """A fill that finds open or poisoned set fails uncorrectable and poisons the SA."""
    bench = Bench(dut, seed=4)
    await bench.reset()
    await bench.load_key()
    opened = SaRecord(20)
    opened.state_flags = STATE_OPEN
    poisoned = SaRecord(21)
    poisoned.state_flags = 2
    good = SaRecord(22)
    for record in (opened, poisoned, good):
        bench.add_table_sa(record)
    jobs = [bench.sched.submit(OP_ESP_OUT, index) for index in (20, 21, 22, 20, 21, 22)]
    await bench.wait_quiet(jobs)
    await bench.drain_pins()
    reads_before = len(bench.memory.read_log)
    again = [bench.sched.submit(OP_ESP_OUT, 20), bench.sched.submit(OP_ESP_IN, 21)]
    await bench.wait_quiet(again)
    bench.check_clean()
    for job, index in zip(jobs + again, (20, 21, 22, 20, 21, 22, 20, 21)):
        if index == 22:
            assert job in bench.esp.hit_jobs
        else:
            assert bench.sched.done.get(job) == ST_UNCORRECTABLE, (job, bench.sched.done.get(job))
    assert len(bench.memory.read_log) == reads_before, "a poisoned SA must not fill again"


def held_responses(bench):
    return [r for r in bench.memory.response_queue if bench.memory.held(r["addr"])]


async def held_writeback(dut, opcode):
    bench = Bench(dut, seed=5)
    await bench.reset()
    await bench.load_key()
    indices = same_set(33, 5)
    for index in indices:
        bench.add_table_sa(SaRecord(index, inbound=opcode == OP_ESP_IN))
    target = indices[0]
    first = bench.sched.submit(opcode, target)
    await bench.wait_quiet([first])
    await bench.drain_pins()
    lo = TABLE_BASE + 512 * target
    bench.memory.hold.add((lo, lo + 512))
    others = [bench.sched.submit(opcode, index) for index in indices[1:4]]
    await bench.wait_quiet(others)
    await bench.drain_pins()

    # The fifth SA evicts the target, whose write-back response is then held
    evictor = bench.sched.submit(opcode, indices[4])
    await wait_for(dut, lambda: any(cmd["length"] == 160 and cmd["addr"] == lo
                                    for _, cmd, _, _ in bench.memory.write_log), 5000, "target write-back")

    # The re-miss reads the record for its parameters and keys and restores the state
    # from the victim buffer. Its open mark waits until the write-back is acknowledged,
    # because the two leave on different AXI IDs and the write-back clears open.
    def marks():
        return sum(cmd["addr"] == lo and cmd["offset"] == 64 and cmd["length"] == 32
                   for _, cmd, _, _ in bench.memory.write_log)

    again = bench.sched.submit(opcode, target)
    await wait_for(dut, lambda: len([cmd for _, cmd in bench.memory.read_log if cmd["addr"] == lo]) == 2, 5000,
                   "record read of the re-miss")
    await ClockCycles(dut.clk, 600)
    assert held_responses(bench), "the write-back response was not held"
    assert marks() == 1, "open mark sent before the write-back of its SA was acknowledged"
    assert again not in bench.esp.hit_jobs, "state handed out before the open mark was acknowledged"

    bench.memory.hold.clear()
    await bench.wait_quiet([again, evictor])
    assert marks() == 2
    assert again in bench.esp.hit_jobs, bench.sched.done.get(again)
    await bench.drain_pins()
    host = state_of(bench.memory.record(target))
    assert host["flags"] & STATE_OPEN, "the write-back closed the record after the new mark"
    assert host["seq"] == bench.expect[target]["record"].seq + 1
    bench.check_clean()
    assert bench.expect[target]["state"]["seq"] == bench.expect[target]["record"].seq + 2
    flush = bench.sched.submit(OP_FLUSH, target)
    await bench.wait_quiet([flush])
    assert bench.sched.done.get(flush) == ST_SUCCESS
    assert state_of(bench.memory.record(target))["seq"] == bench.expect[target]["record"].seq + 2
    return bench


@cocotb.test(timeout_time=400, timeout_unit="us")
async def victim_restore_on_held_writeback(dut):
    """DR-2: an evicted dirty SA that misses again while its write-back response is held
    is restored from the victim buffer with the counters it had when it was evicted, and
    its jobs go on once its own open mark is acknowledged."""
    await held_writeback(dut, OP_ESP_OUT)


@cocotb.test(timeout_time=400, timeout_unit="us")
async def inbound_window_after_held_writeback(dut):
    """DR-2, replay half: the replay window an inbound SA had when it was evicted comes
    back from the victim buffer while its write-back is held, and every ESP state read
    returns the window last written (checked by the ESP model on each read)."""
    bench = await held_writeback(dut, OP_ESP_IN)
    assert bench.esp.window_checks >= 6


@cocotb.test(timeout_time=400, timeout_unit="us")
async def open_mark_beside_held_writeback(dut):
    """Fills of other SAs go on while a write-back response is held: their records are
    read, their keys opened and their open marks acknowledged on their own AXI ID, so
    their jobs start without waiting for the held response."""
    bench = Bench(dut, seed=15)
    await bench.reset()
    await bench.load_key()
    indices = same_set(70, 5)
    fresh = [same_set(set_index, 1)[0] for set_index in (90, 91, 92, 93)]
    for index in indices + fresh:
        bench.add_table_sa(SaRecord(index))
    first = bench.sched.submit(OP_ESP_OUT, indices[0])
    await bench.wait_quiet([first])
    await bench.drain_pins()
    lo = TABLE_BASE + 512 * indices[0]
    bench.memory.hold.add((lo, lo + 512))
    evictors = [bench.sched.submit(OP_ESP_OUT, index) for index in indices[1:]]
    await wait_for(dut, lambda: held_responses(bench), 5000, "held write-back")

    def marked(index):
        return [cmd for _, cmd, _, _ in bench.memory.write_log
                if cmd["addr"] == TABLE_BASE + 512 * index and cmd["offset"] == 64 and cmd["length"] == 32]

    jobs = [bench.sched.submit(OP_ESP_OUT, index) for index in fresh]
    await wait_for(dut, lambda: all(job in bench.esp.hit_jobs for job in jobs), 5000, "jobs beside the held write-back")
    assert held_responses(bench), "the write-back response was released early"

    bench.memory.hold.clear()
    await bench.wait_quiet(jobs + evictors)
    await bench.drain_pins()
    bench.check_clean()
    for index in fresh:
        assert len(marked(index)) == 1 and state_of(bench.memory.record(index))["flags"] & STATE_OPEN


@cocotb.test(timeout_time=400, timeout_unit="us")
async def open_mark_slverr_poisons(dut):
    """An open mark that gets SLVERR poisons the SA, so the job that missed and later jobs
    on it fail, and the error is reported at the record's state address."""
    bench = Bench(dut, seed=16)
    await bench.reset()
    await bench.load_key()
    bad, good = SaRecord(80), SaRecord(81)
    for record in (bad, good):
        bench.add_table_sa(record)
    lo = TABLE_BASE + 512 * bad.index + 64
    bench.memory.write_error.add((lo, lo + 32))
    first = [bench.sched.submit(OP_ESP_OUT, bad.index), bench.sched.submit(OP_ESP_OUT, good.index)]
    await bench.wait_quiet(first)
    await bench.drain_pins()
    await ClockCycles(dut.clk, 100)
    later = [bench.sched.submit(OP_ESP_OUT, bad.index), bench.sched.submit(OP_ESP_OUT, good.index)]
    await bench.wait_quiet(later)
    await bench.drain_pins()
    bench.check_clean()
    assert bench.sched.done.get(first[0]) == ST_UNCORRECTABLE and first[1] in bench.esp.hit_jobs
    assert bench.sched.done.get(later[0]) == ST_UNCORRECTABLE
    assert later[1] in bench.esp.hit_jobs
    events = [e for e in bench.errors.events if e["code"] == ST_BUS_ERROR]
    assert events and events[0]["unit"] == UNIT_SA and events[0]["addr"] == lo


@cocotb.test(timeout_time=400, timeout_unit="us")
async def writeback_slverr_poisons(dut):
    """A write-back that gets SLVERR poisons its SA and frees the way; other SAs flow."""
    bench = Bench(dut, seed=6)
    await bench.reset()
    await bench.load_key()
    indices = same_set(50, 6)
    for index in indices:
        bench.add_table_sa(SaRecord(index))
    bad = indices[0]
    lo = TABLE_BASE + 512 * bad + 64
    first = bench.sched.submit(OP_ESP_OUT, bad)
    await bench.wait_quiet([first])
    await bench.drain_pins()
    assert first in bench.esp.hit_jobs
    bench.memory.write_error.add((lo, lo + 160))
    rest = [bench.sched.submit(OP_ESP_OUT, index) for index in indices[1:]]
    await bench.wait_quiet(rest)
    await bench.drain_pins()
    assert all(job in bench.esp.hit_jobs for job in rest)
    again = bench.sched.submit(OP_ESP_OUT, bad)
    await bench.wait_quiet([again])
    assert bench.sched.done.get(again) == ST_UNCORRECTABLE
    more = [bench.sched.submit(OP_ESP_OUT, index) for index in indices[1:5]]
    await bench.wait_quiet(more)
    await bench.drain_pins()
    bench.check_clean()
    assert all(job in bench.esp.hit_jobs for job in more)
    events = [e for e in bench.errors.events if e["code"] == ST_BUS_ERROR]
    assert events and events[0]["unit"] == UNIT_SA and events[0]["addr"] == lo


@cocotb.test(timeout_time=600, timeout_unit="us")
async def sa_add_delete_and_key_failures(dut):
    """sa_add unwraps, seals and writes the table record; the next job uses the new key.
    A corrupted wrap, a tampered sealed blob and a missing device key give key unwrap
    failure, and sa_delete leaves a record whose jobs are malformed."""
    bench = Bench(dut, seed=7)
    await bench.reset()

    # No device key yet
    plain = SaRecord(70)
    bench.add_table_sa(plain)
    nokey = bench.sched.submit(OP_ESP_OUT, 70)
    await bench.wait_quiet([nokey])
    assert bench.sched.done.get(nokey) == ST_KEY_UNWRAP_FAIL

    await bench.load_key()
    fresh = SaRecord(4097, key=bytes(range(32)))
    bench.memory.write(STAGE_BASE, fresh.staged_record(bench.device_key))
    add = bench.sched.submit(OP_ADD, 4097, STAGE_BASE)
    await bench.wait_quiet([add])
    assert bench.sched.done.get(add) == ST_SUCCESS
    table = bench.memory.record(4097)
    assert table[0:64] == fresh.head()[0:64]
    assert table[96:288] == fresh.head()[96:288]
    assert int.from_bytes(table[88:92], "little") == 0
    assert int.from_bytes(table[92:96], "little") == 4097
    assert table[288:292] == bytes([48, 0, 2, 0])
    opened = AESSIV(table_key(bench.device_key)).decrypt(bytes(table[296:344]), [(4097).to_bytes(4, "little")])
    assert opened == fresh.material()
    bench.model(fresh)
    use = bench.sched.submit(OP_ESP_OUT, 4097)
    await bench.wait_quiet([use])
    assert use in bench.esp.hit_jobs

    # Corrupted wrap
    broken = SaRecord(5000)
    wrapped = bytearray(aes_key_wrap_with_padding(bench.device_key, broken.material()))
    wrapped[7] ^= 1
    bench.memory.write(STAGE_BASE + 0x1000, broken.staged_record(bench.device_key, bytes(wrapped)))
    bad_add = bench.sched.submit(OP_ADD, 5000, STAGE_BASE + 0x1000)
    await bench.wait_quiet([bad_add])
    assert bench.sched.done.get(bad_add) == ST_KEY_UNWRAP_FAIL

    # Tampered sealed blob in the table
    tampered = SaRecord(6000)
    record = tampered.table_record(bench.device_key)
    record[330] ^= 0x40
    bench.memory.put_record(6000, record)
    tamper_job = bench.sched.submit(OP_ESP_IN, 6000)
    await bench.wait_quiet([tamper_job])
    assert bench.sched.done.get(tamper_job) == ST_KEY_UNWRAP_FAIL

    # Delete with the entry cached and pinned jobs draining
    await bench.drain_pins()
    delete = bench.sched.submit(OP_DELETE, 4097)
    after = bench.sched.submit(OP_ESP_OUT, 4097)
    await bench.wait_quiet([delete, after])
    assert bench.sched.done.get(delete) == ST_SUCCESS
    assert bench.memory.record(4097)[0] & 1 == 0
    assert bench.sched.done.get(after) == ST_MALFORMED
    await bench.drain_pins()
    bench.check_clean()


@cocotb.test(timeout_time=600, timeout_unit="us")
async def sa_add_chacha(dut):
    """A ChaCha20-Poly1305 SA with a 256-bit key is added and filled like a GCM SA, its hits
    carry cipher 4, and a ChaCha20-Poly1305 record with a shorter key is malformed."""
    bench = Bench(dut, seed=8)
    await bench.reset()
    await bench.load_key()

    chacha = SaRecord(4200, key=bytes(range(100, 132)))
    chacha.cipher = 4
    bench.memory.write(STAGE_BASE, chacha.staged_record(bench.device_key))
    add = bench.sched.submit(OP_ADD, 4200, STAGE_BASE)
    await bench.wait_quiet([add])
    assert bench.sched.done.get(add) == ST_SUCCESS
    assert bench.memory.record(4200)[2] == 4
    bench.model(chacha)
    use = bench.sched.submit(OP_ESP_OUT, 4200)
    await bench.wait_quiet([use])
    assert use in bench.esp.hit_jobs
    assert bench.esp.hit_jobs[use]["cipher"] == 4

    short = SaRecord(4201, key=bytes(16))
    short.cipher = 4
    bench.memory.write(STAGE_BASE + 0x1000, short.staged_record(bench.device_key))
    bad_add = bench.sched.submit(OP_ADD, 4201, STAGE_BASE + 0x1000)
    await bench.wait_quiet([bad_add])
    assert bench.sched.done.get(bad_add) == ST_MALFORMED
    await bench.drain_pins()
    bench.check_clean()


@cocotb.test(timeout_time=600, timeout_unit="us")
async def rekey_under_traffic(dut):
    """Jobs ahead of sa_add use the old key and jobs behind it the new one."""
    bench = Bench(dut, seed=8, unpin_delay=(100, 200))
    await bench.reset()
    await bench.load_key()
    old = SaRecord(4097, key=bytes(16))
    bench.add_table_sa(old)
    new = SaRecord(4097, key=bytes(range(100, 132)))
    bench.memory.write(STAGE_BASE, new.staged_record(bench.device_key))
    before = [bench.sched.submit(OP_ESP_OUT, 4097) for _ in range(3)]
    add = bench.sched.submit(OP_ADD, 4097, STAGE_BASE)
    behind = [bench.sched.submit(OP_ESP_OUT, 4097) for _ in range(3)]
    await bench.wait_quiet(before)
    await ClockCycles(dut.clk, 30)
    old_hits = {bench.esp.hit_jobs[j]["entry"] for j in before}
    assert add not in bench.sched.done, "sa_add finished while old jobs were pinned"
    bench.model(new)
    await bench.wait_quiet([add] + behind)
    await bench.drain_pins()
    bench.check_clean()
    assert bench.sched.done.get(add) == ST_SUCCESS
    order = [h["job"] for h in bench.esp.hits]
    assert all(order.index(b) > order.index(a) for a in before for b in behind)
    assert old_hits


@cocotb.test(timeout_time=800, timeout_unit="us")
async def zeroize_with_pins(dut):
    """Zeroize waits for pinned jobs, writes state back, and later fills fail until a key
    is loaded again."""
    bench = Bench(dut, seed=10)
    await bench.reset()
    await bench.load_key()
    records = [SaRecord(index) for index in (1, 2, 3)]
    for record in records:
        bench.add_table_sa(record)
    bench.esp.hold_pins = True
    jobs = [bench.sched.submit(OP_ESP_OUT, r.index) for r in records]
    await bench.wait_quiet(jobs)
    await ClockCycles(dut.clk, 20)
    await FallingEdge(dut.clk)
    dut.host_sa_zeroize.value = 1
    await FallingEdge(dut.clk)
    dut.host_sa_zeroize.value = 0
    await ClockCycles(dut.clk, 300)
    assert int(dut.sa_host_zeroize_busy.value) == 1, "zeroize finished with pins held"
    assert int(dut.sa_host_key_loaded.value) == 1
    bench.esp.release()
    await wait_for(dut, lambda: int(dut.sa_host_zeroize_busy.value) == 0, 30000, "zeroize")
    assert int(dut.sa_host_key_loaded.value) == 0
    for record in records:
        host = state_of(bench.memory.record(record.index))
        assert host["flags"] & STATE_OPEN == 0
        assert host["seq"] == record.seq + 1
    late = bench.sched.submit(OP_ESP_OUT, 1)
    await bench.wait_quiet([late])
    assert bench.sched.done.get(late) == ST_KEY_UNWRAP_FAIL
    bench.check_clean()


async def zeroize_behind_opening(bench, queued, jobs, late_index):
    """Write the zeroize while a fill's keys are being opened and `queued` misses or
    commands wait in the miss table behind it, once every job in `jobs` has been looked
    up. Then submit a job on SA `late_index`, which is looked up after the zeroize started,
    wait for the zeroize and for every job, and return that job."""
    dut = bench.dut
    engine = dut.fill.engine

    def queued_behind_opening():
        return (int(engine.opened_valid_q.value) and not int(engine.opened_result_q.value) and
                int(engine.fill_reads.count_q.value) == queued and
                bench.sched.sent == len(jobs) and not int(dut.lookup.b_valid_q.value))

    await wait_for(dut, queued_behind_opening, 5000, "an opening with the rest queued behind it")
    assert not any(job in bench.esp.hit_jobs or job in bench.sched.done for job in jobs[1:])
    dut.host_sa_zeroize.value = 1
    await FallingEdge(dut.clk)
    dut.host_sa_zeroize.value = 0
    written = bench.memory.cycle
    late = bench.sched.submit(OP_ESP_OUT, late_index)
    try:
        await wait_for(dut, lambda: int(dut.sa_host_zeroize_busy.value) == 0, 20000, "zeroize")
    except AssertionError:
        bench.dump()
        raise
    dut._log.info("zeroize took %d cycles", bench.memory.cycle - written)
    assert int(dut.sa_host_key_loaded.value) == 0
    await bench.wait_quiet(jobs + [late])
    return late


def check_zeroized(bench, jobs, late, records):
    """Jobs looked up before the zeroize are served with the old keys, each once, and their
    dirty state is written back closed. The job looked up after it misses and fails."""
    hits = [hit["job"] for hit in bench.esp.hits]
    for job in jobs:
        assert hits.count(job) + (job in bench.sched.done) == 1, f"job {job} answered twice or never"
    assert late not in bench.esp.hit_jobs
    assert bench.sched.done.get(late) == ST_KEY_UNWRAP_FAIL, bench.sched.done.get(late)
    for record in records:
        host = state_of(bench.memory.record(record.index))
        assert host["flags"] & STATE_OPEN == 0, f"SA {record.index} left open"
        assert host["seq"] == bench.expect[record.index]["state"]["seq"], f"SA {record.index} not written back"
    bench.check_clean()


@cocotb.test(timeout_time=400, timeout_unit="us")
async def zeroize_behind_queued_misses(dut):
    """A zeroize written while the first of three fills opens its keys and the other two
    misses wait in the miss table: the queued misses are still served, with the old keys,
    the zeroize finishes, and a job looked up after it started fails key unwrap."""
    bench = Bench(dut, seed=18, read_latency=(5, 120))
    await bench.reset()
    await bench.load_key()
    records = [SaRecord(index) for index in (120, 121, 122)]
    for record in records:
        bench.add_table_sa(record)
    jobs = [bench.sched.submit(OP_ESP_OUT, record.index) for record in records]
    late = await zeroize_behind_opening(bench, 2, jobs, records[1].index)
    assert all(job in bench.esp.hit_jobs for job in jobs), bench.sched.done
    check_zeroized(bench, jobs, late, records)


@cocotb.test(timeout_time=400, timeout_unit="us")
async def zeroize_behind_queued_sa_adds(dut):
    """A zeroize written while a fill opens its keys and three sa_add commands wait in the
    miss table behind it, with a job parked behind the first command: the commands still
    seal under the old keys, the parked job's fill that follows them is served, the zeroize
    finishes, and a job looked up after it started fails key unwrap."""
    bench = Bench(dut, seed=19, read_latency=(5, 120))
    await bench.reset()
    await bench.load_key()
    cached = SaRecord(130)
    bench.add_table_sa(cached)
    added = [SaRecord(index, key=bytes(range(k, k + 16))) for k, index in enumerate((131, 132, 133))]
    for k, record in enumerate(added):
        bench.memory.write(STAGE_BASE + 0x1000 * k, record.staged_record(bench.device_key))
        bench.model(record)
    jobs = [bench.sched.submit(OP_ESP_OUT, cached.index)]
    jobs += [bench.sched.submit(OP_ADD, record.index, STAGE_BASE + 0x1000 * k) for k, record in enumerate(added)]
    jobs.append(bench.sched.submit(OP_ESP_OUT, added[0].index))
    late = await zeroize_behind_opening(bench, 3, jobs, added[1].index)
    assert jobs[0] in bench.esp.hit_jobs and jobs[-1] in bench.esp.hit_jobs, bench.sched.done
    assert all(bench.sched.done.get(job) == ST_SUCCESS for job in jobs[1:4]), bench.sched.done
    for record in added:
        table = bench.memory.record(record.index)
        blob = bytes(table[296:296 + int.from_bytes(table[288:290], "little")])
        opened = AESSIV(table_key(bench.device_key)).decrypt(blob, [record.index.to_bytes(4, "little")])
        assert opened == record.material(), f"SA {record.index} not sealed under the old table key"
    check_zeroized(bench, jobs, late, [cached] + added)


@cocotb.test(timeout_time=600, timeout_unit="us")
async def ecc_tag_and_keys(dut):
    """A single-bit flip in a tag and in a key word is corrected; a double-bit flip in a
    tag poisons the SA named by its state word."""
    bench = Bench(dut, seed=11)
    await bench.reset()
    await bench.load_key()
    record = SaRecord(77)
    bench.add_table_sa(record)
    first = bench.sched.submit(OP_ESP_OUT, 77)
    await bench.wait_quiet([first])
    await bench.drain_pins()
    entry = bench.esp.hit_jobs[first]["entry"]
    way, set_index = entry & 3, entry >> 2
    tag_ram = getattr(dut.lookup.tags, "g_way[%d]" % way).tag_ram.gen_flops.memory[set_index]
    tag_ram.value = int(tag_ram.value) ^ (1 << 5)
    keys_ram = dut.store.g_keys[0].keys_ram.ram.gen_flops.memory[entry]
    keys_ram.value = int(keys_ram.value) ^ (1 << 100)
    second = bench.sched.submit(OP_ESP_OUT, 77)
    await bench.wait_quiet([second])
    await bench.drain_pins()
    assert second in bench.esp.hit_jobs
    bench.check_clean()
    tag_ram.value = int(tag_ram.value) ^ (1 << 5) ^ (1 << 2) ^ (1 << 9)
    third = bench.sched.submit(OP_ESP_OUT, 77)
    await bench.wait_quiet([third])
    assert bench.sched.done.get(third) == ST_UNCORRECTABLE
    assert any(e["code"] == ST_UNCORRECTABLE for e in bench.errors.events)


async def thrash(dut):
    """More SAs than ways in a handful of sets, 120 jobs, 200-cycle reads. Returns the fills,
    the cycles and the key engine's busy cycles."""
    bench = Bench(dut, seed=12, read_latency=(200, 200), unpin_delay=(2, 10))
    await bench.reset()
    await bench.load_key()
    indices = [i for s in (1, 2, 3, 4) for i in same_set(s, 6)]
    for index in indices:
        bench.add_table_sa(SaRecord(index))
    rng = bench.rng

    # The window starts once the power-up walk over the 1,024 entries is done
    await wait_for(dut, lambda: not int(dut.lookup.stop.value), 5000, "cache initialization")
    start_reads = len(bench.memory.read_log)
    start_cycle = bench.memory.cycle

    # Key engine occupancy: cycles from each accepted request to its result, and the idle
    # gaps between a result and the next request
    busy = 0
    gaps = []
    span = [None, None]
    running = True

    async def watch_keys():
        nonlocal busy
        open_request = False
        idle_since = None
        while running:
            await FallingEdge(dut.clk)
            if int(dut.key_request_valid.value) and int(dut.key_request_ready.value):
                open_request = True
                span[0] = bench.memory.cycle if span[0] is None else span[0]
                if idle_since is not None:
                    gaps.append(bench.memory.cycle - idle_since)
            if open_request:
                busy += 1
            if int(dut.key_result_valid.value):
                open_request = False
                idle_since = bench.memory.cycle
                span[1] = idle_since

    cocotb.start_soon(watch_keys())
    jobs = [bench.sched.submit(OP_ESP_OUT, rng.choice(indices)) for _ in range(120)]
    await bench.wait_quiet(jobs, limit=200000)
    running = False
    cycles = bench.memory.cycle - start_cycle
    # Record reads start at byte 0 of the record, and GCM fills have no tail read
    fills = sum(1 for _, cmd in bench.memory.read_log[start_reads:] if cmd["offset"] == 0)
    await bench.drain_pins()
    bench.check_clean()
    assert all(job in bench.esp.hit_jobs for job in jobs)
    rate = fills * 480e6 / cycles
    dut._log.info("thrash: %d fills in %d cycles, %.2f million fills per second at 480 MHz", fills, cycles, rate / 1e6)
    dut._log.info("thrash: key engine busy %d of %d cycles (%.1f%%), %.1f cycles per opening", busy, cycles,
                  100.0 * busy / cycles, busy / fills)
    long_gaps = [gap for gap in gaps if gap > 20]
    dut._log.info("thrash: %d gaps between openings, %d of them over 20 cycles (%d cycles), the rest %d cycles",
                  len(gaps), len(long_gaps), sum(long_gaps), sum(gaps) - sum(long_gaps))
    opening_span = span[1] - span[0]
    dut._log.info("thrash: first opening at cycle %d, last result at cycle %d of %d, key engine busy %.1f%% "
                  "from the first opening to the last result", span[0] - start_cycle, span[1] - start_cycle, cycles,
                  100.0 * busy / opening_span)
    assert fills > 40
    return fills, cycles, busy, opening_span


@cocotb.test(timeout_time=4000, timeout_unit="us", skip=os.environ.get("ARR_LONG") != "1")
async def thrash_fill_rate(dut):
    """Every job of the thrash run answers, the fill rate is measured, and the openings
    follow one another: the key engine is busy above 90% of the run."""
    _, cycles, busy, _ = await thrash(dut)
    assert busy > 0.9 * cycles, "key engine idle between openings"


@cocotb.test(timeout_time=400, timeout_unit="us")
async def fill_reads_overlap(dut):
    """Eight misses on SAs of different sets with a 200-cycle read latency: the record
    reads of the queued fills all go out before the first record returns."""
    bench = Bench(dut, seed=17, read_latency=(200, 200))
    await bench.reset()
    await bench.load_key()
    indices = [same_set(set_index, 1)[0] for set_index in range(100, 108)]
    for index in indices:
        bench.add_table_sa(SaRecord(index))
    start = len(bench.memory.read_log)
    jobs = [bench.sched.submit(OP_ESP_OUT, index) for index in indices]
    await bench.wait_quiet(jobs, limit=20000)
    await bench.drain_pins()
    bench.check_clean()
    assert all(job in bench.esp.hit_jobs for job in jobs)
    issued = [cycle for cycle, _ in bench.memory.read_log[start:]]
    assert len(issued) == len(indices)
    assert issued[-1] - issued[0] < 200, f"record reads issued at {issued}"


@cocotb.test(timeout_time=600, timeout_unit="us")
async def flush_keeps_open(dut):
    """sa_flush and flush-all write dirty state back with the open mark still set."""
    bench = Bench(dut, seed=13)
    await bench.reset()
    await bench.load_key()
    records = [SaRecord(index) for index in (40, 41)]
    for record in records:
        bench.add_table_sa(record)
    jobs = [bench.sched.submit(OP_ESP_OUT, r.index) for r in records]
    await bench.wait_quiet(jobs)
    await bench.drain_pins()
    flush = bench.sched.submit(OP_FLUSH, 40)
    await bench.wait_quiet([flush])
    assert bench.sched.done.get(flush) == ST_SUCCESS
    host = state_of(bench.memory.record(40))
    assert host["seq"] == records[0].seq + 1 and host["flags"] & STATE_OPEN
    assert state_of(bench.memory.record(41))["seq"] == records[1].seq
    flush_all = bench.sched.submit(OP_FLUSH_ALL, 0)
    await bench.wait_quiet([flush_all], limit=40000)
    assert bench.sched.done.get(flush_all) == ST_SUCCESS
    host = state_of(bench.memory.record(41))
    assert host["seq"] == records[1].seq + 1 and host["flags"] & STATE_OPEN
    again = bench.sched.submit(OP_ESP_OUT, 41)
    await bench.wait_quiet([again])
    await bench.drain_pins()
    bench.check_clean()
    assert again in bench.esp.hit_jobs
