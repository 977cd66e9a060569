"""SA cache recovery cases: resets in mid-traffic, failing write-backs, memory errors and SA commands back to back."""

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge

from sa_env import (
    OP_ADD, OP_DELETE, OP_ESP_OUT, OP_FLUSH, OP_FLUSH_ALL, RECORD_BYTES, STAGE_BASE, ST_BUS_ERROR, ST_KEY_UNWRAP_FAIL,
    ST_MALFORMED, ST_SUCCESS, ST_UNCORRECTABLE, STATE_OPEN, STATE_POISONED, TABLE_BASE, UNIT_SA, Bench,
    SaRecord,
)
from sa_tests import same_set, state_of, wait_for


MEM_VICTIM = 9
VICTIM_WORDS = 64


def refused(flags):
    return bool(flags & (STATE_OPEN | STATE_POISONED))


async def arm_victim(bench, first, second=None):
    """Arm one injection into the victim buffer; the returned list fills when it is applied."""
    dut = bench.dut
    applied = []

    async def watch():
        while not applied:
            await FallingEdge(dut.clk)
            if int(dut.sa_err_inject_applied.value):
                applied.append(True)

    await FallingEdge(dut.clk)
    dut.err_sa_inject_valid.value = 1
    dut.err_sa_inject_memory.value = MEM_VICTIM
    dut.err_sa_inject.value = first << 12 | ((1 << 11 | second) if second is not None else 0)
    await FallingEdge(dut.clk)
    dut.err_sa_inject_valid.value = 0
    cocotb.start_soon(watch())
    return applied


async def scrub_victim(bench):
    """One scrub request for each victim buffer word, and every result that reports an error."""
    dut = bench.dut
    results = []
    answered = []

    async def collect():
        while True:
            await FallingEdge(dut.clk)
            if int(dut.sa_err_victim_result_valid.value):
                value = int(dut.sa_err_victim_result.value)
                answered.append(value)
                if value & 0x1FF:
                    results.append({"memory": value >> 25 & 0xF, "word": value >> 9 & 0xFFFF,
                                    "corrected": value >> 1 & 0xFF, "uncorrectable": value & 1})

    task = cocotb.start_soon(collect())
    for word in range(VICTIM_WORDS):
        await FallingEdge(dut.clk)
        dut.err_sa_scrub_valid.value = 1
        dut.err_sa_scrub_addr.value = word
        while not int(dut.sa_err_scrub_ready.value):
            await FallingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.err_sa_scrub_valid.value = 0
    for _ in range(200):
        if len(answered) == VICTIM_WORDS:
            break
        await FallingEdge(dut.clk)
    task.cancel()
    assert len(answered) == VICTIM_WORDS, f"{len(answered)} victim scrub results"
    return results


async def use_all(bench, indices, rounds=1):
    jobs = [bench.sched.submit(OP_ESP_OUT, index) for _ in range(rounds) for index in indices]
    await bench.wait_quiet(jobs, limit=40000)
    await bench.drain_pins()
    return jobs


async def check_after_reset(bench, indices):
    """Every SA once after a reset: a record marked open or poisoned refuses, the rest
    fill again from the table with the counters the table holds."""
    before = len(bench.memory.read_log)
    hits_before = len(bench.esp.hits)
    flags = {index: state_of(bench.memory.record(index))["flags"] for index in indices}
    for index in indices:
        if not refused(flags[index]):
            host = state_of(bench.memory.record(index))
            model = bench.expect[index]["state"]
            assert (host["seq"], host["packets"]) == (model["seq"], model["packets"]), \
                f"SA {index}: table counters behind the last used value, numbers would repeat"
    jobs = {index: bench.sched.submit(OP_ESP_OUT, index) for index in indices}
    await bench.wait_quiet(list(jobs.values()), limit=40000)
    await bench.drain_pins()
    bench.check_clean()
    fills = {(cmd["addr"] - TABLE_BASE) // 512 for _, cmd in bench.memory.read_log[before:]}
    hits = {hit["job"] for hit in bench.esp.hits[hits_before:]}
    for index, job in jobs.items():
        if refused(flags[index]):
            assert bench.sched.done.get(job) == ST_UNCORRECTABLE, (index, bench.sched.done.get(job))
            assert job not in hits
        else:
            assert job in hits, (index, bench.sched.done.get(job))
            assert index in fills, f"SA {index} hit an entry left from before the reset"
    return [index for index in indices if refused(flags[index])]


async def replace(bench, indices, seq):
    """sa_add for each SA, as software recovers a poisoned SA."""
    jobs = []
    for number, index in enumerate(indices):
        record = SaRecord(index, seq=seq, rng=bench.rng)
        staged = STAGE_BASE + 0x1000 * number
        bench.memory.write(staged, record.staged_record(bench.device_key))
        jobs.append(bench.sched.submit(OP_ADD, index, staged))
        bench.model(record)
    await bench.wait_quiet(jobs, limit=40000)
    assert all(bench.sched.done.get(job) == ST_SUCCESS for job in jobs), \
        [(index, bench.sched.done.get(job)) for index, job in zip(indices, jobs) if bench.sched.done.get(job) != ST_SUCCESS]


@cocotb.test(timeout_time=1500, timeout_unit="us")
async def reset_mid_traffic(dut):
    """rst_n with fills, pins and write-backs in flight and the RAMs left as they were. No
    entry from before the reset may hit afterwards, and every SA whose record is open or
    poisoned refuses its next job."""
    bench = Bench(dut, seed=21, unpin_delay=(10, 60))
    await bench.reset()
    await bench.load_key()
    used = same_set(7, 6) + same_set(90, 5) + [300, 4097]
    idle = [5000, 5001]
    for index in used + idle:
        bench.add_table_sa(SaRecord(index))
    rng = bench.rng

    for cut in (40, 90):
        start = len(bench.esp.hits)
        for _ in range(120):
            bench.sched.submit(OP_ESP_OUT, rng.choice(used))
        await wait_for(dut, lambda: len(bench.esp.hits) - start >= cut, 40000, "traffic before the reset")
        await bench.reset_again()
        assert len(bench.esp.hits) - start < 120, "the reset came after the traffic"
        await bench.load_key()
        poisoned = await check_after_reset(bench, used + idle)
        assert poisoned
        await replace(bench, poisoned, seq=1000 * cut)
        hits_before = len(bench.esp.hits)
        jobs = await use_all(bench, used)
        assert {hit["job"] for hit in bench.esp.hits[hits_before:]} == set(jobs)


@cocotb.test(timeout_time=600, timeout_unit="us")
async def reset_then_first_fill(dut):
    """The first fills after a reset run from random RAM contents and must all succeed."""
    bench = Bench(dut, seed=22)
    await bench.reset()
    await bench.load_key()
    indices = [10 + 37 * k for k in range(48)]
    for index in indices:
        bench.add_table_sa(SaRecord(index))
    jobs = await use_all(bench, indices)
    assert all(job in bench.esp.hit_jobs for job in jobs), bench.sched.done
    assert not bench.errors.events, bench.errors.events[:3]
    bench.check_clean()


@cocotb.test(timeout_time=600, timeout_unit="us")
async def record_not_valid(dut):
    """A job on an SA whose table record is all zero completes with malformed descriptor,
    also next to a used SA in the same poison word."""
    bench = Bench(dut, seed=23)
    await bench.reset()
    await bench.load_key()
    used = SaRecord(600)
    bench.add_table_sa(used)
    first = [bench.sched.submit(OP_ESP_OUT, 600) for _ in range(4)]
    unknown = bench.sched.submit(OP_ESP_OUT, 601)
    await bench.wait_quiet(first + [unknown])
    await bench.drain_pins()
    bench.check_clean()
    assert all(job in bench.esp.hit_jobs for job in first)
    assert bench.sched.done.get(unknown) == ST_MALFORMED
    assert not bench.errors.events, bench.errors.events[:3]


@cocotb.test(timeout_time=600, timeout_unit="us")
async def add_behind_delete(dut):
    """sa_delete and sa_add of one SA back to back, with jobs on the old entry ahead and
    jobs for the new key behind."""
    bench = Bench(dut, seed=24, unpin_delay=(40, 120))
    await bench.reset()
    await bench.load_key()
    old = SaRecord(4097, key=bytes(16))
    bench.add_table_sa(old)
    for number in range(2):
        new = SaRecord(4097, key=bytes(range(7 + number, 23 + 17 * number)))
        staged = STAGE_BASE + 0x1000 * number
        bench.memory.write(staged, new.staged_record(bench.device_key))
        before = [bench.sched.submit(OP_ESP_OUT, 4097) for _ in range(3)]
        delete = bench.sched.submit(OP_DELETE, 4097)
        add = bench.sched.submit(OP_ADD, 4097, staged)
        behind = [bench.sched.submit(OP_ESP_OUT, 4097) for _ in range(3)]
        await bench.wait_quiet(before)
        await ClockCycles(dut.clk, 30)
        assert all(job in bench.esp.hit_jobs for job in before)
        assert add not in bench.sched.done, "sa_add finished while old jobs were pinned"
        bench.model(new)
        await bench.wait_quiet([delete, add] + behind)
        await bench.drain_pins()
        bench.check_clean()
        assert bench.sched.done.get(delete) == ST_SUCCESS
        assert bench.sched.done.get(add) == ST_SUCCESS
        assert all(job in bench.esp.hit_jobs for job in behind)
        host = state_of(bench.memory.record(4097))
        assert host["index"] == 4097 and host["flags"] & STATE_OPEN
        assert bench.memory.record(4097)[0] & 1


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def failing_page_does_not_stall(dut):
    """Eight dirty SAs in one 4 KB page of the table whose write-backs all get SLVERR.
    They are poisoned, they never hold a victim slot or a way, and SAs elsewhere go on."""
    bench = Bench(dut, seed=25, unpin_delay=(2, 20))
    await bench.reset()
    await bench.load_key()
    page = list(range(64, 72))
    others = [index for set_index in page for index in same_set(set_index, 4)]
    for index in page + others:
        bench.add_table_sa(SaRecord(index))
    await use_all(bench, page)
    lo = TABLE_BASE + 512 * 64
    bench.memory.write_error.add((lo, lo + 4096))
    for _ in range(3):
        await use_all(bench, others)
    await ClockCycles(dut.clk, 200)
    assert int(dut.fill.victim.slot_used_q.value) == 0, "victim slots held by failed write-backs"
    failed = [e for e in bench.errors.events if e["code"] == ST_BUS_ERROR]
    assert {(e["addr"] - TABLE_BASE) // 512 for e in failed} == set(page)
    assert all(e["unit"] == UNIT_SA for e in failed)

    reads = len(bench.memory.read_log)
    again = [bench.sched.submit(OP_ESP_OUT, index) for index in page]
    steady = [bench.sched.submit(OP_ESP_OUT, index) for index in others]
    await bench.wait_quiet(again + steady)
    await bench.drain_pins()
    bench.check_clean()
    assert all(bench.sched.done.get(job) == ST_UNCORRECTABLE for job in again)
    assert all(job in bench.esp.hit_jobs for job in steady)
    assert len(bench.memory.read_log) == reads, "poisoned SAs or a resident set filled again"


@cocotb.test(timeout_time=800, timeout_unit="us")
async def state_double_error(dut):
    """A double-bit error in a cached state word: the SA is refused from then on and its
    sequence numbers are not handed out again."""
    bench = Bench(dut, seed=26)
    await bench.reset()
    await bench.load_key()
    victim, bystander = SaRecord(123), SaRecord(124)
    for record in (victim, bystander):
        bench.add_table_sa(record)
    first = [bench.sched.submit(OP_ESP_OUT, index) for index in (123, 124, 123)]
    await bench.wait_quiet(first)
    await bench.drain_pins()
    entry = bench.esp.hit_jobs[first[0]]["entry"]
    word = dut.store.state_ram.ram.gen_flops.memory[entry]
    word.value = int(word.value) ^ 0b101
    bench.expect.pop(123)
    hit = bench.sched.submit(OP_ESP_OUT, 123)
    await bench.wait_quiet([hit])
    await bench.drain_pins()
    await ClockCycles(dut.clk, 100)
    assert any(e["code"] == ST_UNCORRECTABLE and e["unit"] == UNIT_SA for e in bench.errors.events)
    later = [bench.sched.submit(OP_ESP_OUT, 123), bench.sched.submit(OP_ESP_OUT, 124)]
    await bench.wait_quiet(later)
    await bench.drain_pins()
    bench.check_clean()
    assert bench.sched.done.get(later[0]) == ST_UNCORRECTABLE
    assert later[1] in bench.esp.hit_jobs


@cocotb.test(timeout_time=800, timeout_unit="us")
async def add_clears_poison(dut):
    """sa_add on a poisoned SA replaces it, and its jobs succeed under the new key."""
    bench = Bench(dut, seed=27)
    await bench.reset()
    await bench.load_key()
    opened = SaRecord(77)
    opened.state_flags = STATE_OPEN
    bench.add_table_sa(opened)
    refused_job = bench.sched.submit(OP_ESP_OUT, 77)
    await bench.wait_quiet([refused_job])
    assert bench.sched.done.get(refused_job) == ST_UNCORRECTABLE
    fresh = SaRecord(77, key=bytes(range(50, 66)))
    bench.memory.write(STAGE_BASE, fresh.staged_record(bench.device_key))
    add = bench.sched.submit(OP_ADD, 77, STAGE_BASE)
    await bench.wait_quiet([add])
    assert bench.sched.done.get(add) == ST_SUCCESS
    bench.model(fresh)
    jobs = [bench.sched.submit(OP_ESP_OUT, 77) for _ in range(3)]
    await bench.wait_quiet(jobs)
    await bench.drain_pins()
    bench.check_clean()
    assert all(job in bench.esp.hit_jobs for job in jobs)
    assert bench.expect[77]["state"]["seq"] == 3


@cocotb.test(timeout_time=1500, timeout_unit="us")
async def flush_all_with_failing_writebacks(dut):
    """Flush-all where some write-backs get SLVERR: it completes with bus error, the
    failed SAs are poisoned, and the others keep their entries and counters."""
    bench = Bench(dut, seed=28)
    await bench.reset()
    await bench.load_key()
    good = [200, 201, 202]
    bad = [208, 209]
    for index in good + bad:
        bench.add_table_sa(SaRecord(index))
    await use_all(bench, good + bad)
    for index in bad:
        lo = TABLE_BASE + 512 * index
        bench.memory.write_error.add((lo, lo + 512))
    flush_all = bench.sched.submit(OP_FLUSH_ALL, 0)
    await bench.wait_quiet([flush_all], limit=40000)
    assert bench.sched.done.get(flush_all) == ST_BUS_ERROR
    for index in good:
        host = state_of(bench.memory.record(index))
        assert host["seq"] == bench.expect[index]["state"]["seq"] and host["flags"] & STATE_OPEN
    reads = len(bench.memory.read_log)
    later = {index: bench.sched.submit(OP_ESP_OUT, index) for index in good + bad}
    await bench.wait_quiet(list(later.values()))
    await bench.drain_pins()
    bench.check_clean()
    for index in bad:
        assert bench.sched.done.get(later[index]) == ST_UNCORRECTABLE
    for index in good:
        assert later[index] in bench.esp.hit_jobs
    assert len(bench.memory.read_log) == reads


@cocotb.test(timeout_time=1500, timeout_unit="us")
async def mark_under_write_stall(dut):
    """Open marks written while write-backs hold the write data path: with the DMA taking
    write commands and beats rarely, the mark beat has to wait for ready."""
    bench = Bench(dut, seed=29, unpin_delay=(2, 20))
    bench.memory.write_ready_chance = 0.01
    await bench.reset()
    await bench.load_key()
    indices = same_set(33, 6)
    for index in indices:
        bench.add_table_sa(SaRecord(index))

    # Count cycles where an engine beat waits for ready
    stalls = 0

    async def watch():
        nonlocal stalls
        while True:
            await FallingEdge(dut.clk)
            if int(dut.fill.engine.eng_beat_valid.value) and not int(dut.fill.engine.eng_beat_ready.value):
                stalls += 1

    cocotb.start_soon(watch())
    order = [index for _ in range(4) for index in bench.rng.sample(indices, len(indices))]
    jobs = await use_all(bench, order)
    bench.check_clean()
    assert all(job in bench.esp.hit_jobs for job in jobs), bench.sched.done
    assert not bench.errors.events, bench.errors.events[:3]
    assert any(cmd["length"] > 32 for _, cmd, _, _ in bench.memory.write_log), "no write-back under the stall"
    assert stalls > 0, "no mark beat was held back"

    # Every mark carries its own SA's state word, so no command went out without its beat
    for _, cmd, data, _ in bench.memory.write_log:
        if cmd["offset"] == 64 and cmd["length"] == 32:
            index = (cmd["addr"] - TABLE_BASE) // 512
            assert int.from_bytes(data[28:32], "little") == index and data[24] & 1, f"mark of SA {index}"


@cocotb.test(timeout_time=800, timeout_unit="us")
async def repaired_way_refills(dut):
    """An entry freed by the repair of a double-bit error takes the next SA of its set,
    which then keeps hitting there without another fill."""
    bench = Bench(dut, seed=30)
    await bench.reset()
    await bench.load_key()
    group = same_set(140, 4)
    for index in group:
        bench.add_table_sa(SaRecord(index))
    first = {index: bench.sched.submit(OP_ESP_OUT, index) for index in group}
    await bench.wait_quiet(list(first.values()))
    await bench.drain_pins()
    assert all(job in bench.esp.hit_jobs for job in first.values())

    # Double-bit error in the state word of one SA
    broken = group[0]
    entry = bench.esp.hit_jobs[first[broken]]["entry"]
    word = dut.store.state_ram.ram.gen_flops.memory[entry]
    word.value = int(word.value) ^ 0b101
    bench.expect.pop(broken)
    hit = bench.sched.submit(OP_ESP_OUT, broken)
    await bench.wait_quiet([hit])
    await bench.drain_pins()
    await wait_for(dut, lambda: any(e["code"] == ST_UNCORRECTABLE for e in bench.errors.events), 2000,
                   "the uncorrectable error event")
    await ClockCycles(dut.clk, 50)

    # A new SA of the same set fills once and then hits
    newcomer = same_set(140, 1, start=9)[0]
    bench.add_table_sa(SaRecord(newcomer))
    reads = len(bench.memory.read_log)
    jobs = []
    for _ in range(4):
        jobs.append(bench.sched.submit(OP_ESP_OUT, newcomer))
        await bench.wait_quiet(jobs[-1:])
        await bench.drain_pins()
    others = [bench.sched.submit(OP_ESP_OUT, index) for index in group[1:]]
    refused_job = bench.sched.submit(OP_ESP_OUT, broken)
    await bench.wait_quiet(others + [refused_job])
    await bench.drain_pins()
    bench.check_clean()
    assert all(job in bench.esp.hit_jobs for job in jobs + others), bench.sched.done
    assert bench.sched.done.get(refused_job) == ST_UNCORRECTABLE
    fills = [(cmd["addr"] - TABLE_BASE) // 512 for _, cmd in bench.memory.read_log[reads:]]
    assert fills.count(newcomer) == 1 and not set(fills) & set(group[1:]), f"fills after the repair: {fills}"
    assert {bench.esp.hit_jobs[job]["entry"] for job in jobs} == {entry}, "newcomer not placed in the freed entry"
    assert bench.expect[newcomer]["state"]["seq"] == 4


@cocotb.test(timeout_time=1000, timeout_unit="us")
async def window_error_on_evict(dut):
    """A double-bit error in the first replay window word of a dirty entry shows up when
    the entry is evicted: the SA is poisoned and refuses its next job."""
    bench = Bench(dut, seed=31)
    await bench.reset()
    await bench.load_key()
    target = same_set(180, 1)[0]
    others = same_set(180, 6, start=2)
    for index in [target] + others:
        bench.add_table_sa(SaRecord(index))
    first = bench.sched.submit(OP_ESP_OUT, target)
    await bench.wait_quiet([first])
    await bench.drain_pins()
    assert first in bench.esp.hit_jobs

    # Flip two bits of window word 0, then push the entry out
    entry = bench.esp.hit_jobs[first]["entry"]
    word = dut.store.g_window[0].window_ram.ram.gen_flops.memory[entry]
    word.value = int(word.value) ^ 0b101
    bench.expect.pop(target)
    await use_all(bench, others, rounds=2)
    bench.check_clean()
    failed = [e for e in bench.errors.events if e["code"] == ST_UNCORRECTABLE and e["unit"] == UNIT_SA]
    assert [e["addr"] for e in failed] == [entry], bench.errors.events

    later = bench.sched.submit(OP_ESP_OUT, target)
    await bench.wait_quiet([later])
    assert bench.sched.done.get(later) == ST_UNCORRECTABLE
    assert later not in bench.esp.hit_jobs


async def runs_of_three(bench, indices, status):
    """Three jobs on each SA in a row. Every job must finish with the given status, and
    the jobs of one SA in the order they were sent."""
    start = len(bench.sched.done_order)
    jobs = {index: [bench.sched.submit(OP_ESP_OUT, index) for _ in range(3)] for index in indices}
    sent = [job for index in indices for job in jobs[index]]
    await bench.wait_quiet(sent, limit=60000)
    statuses = {job: bench.sched.done.get(job) for job in sent}
    assert all(value == status for value in statuses.values()), statuses
    order = [done["job"] for done in bench.sched.done_order[start:]]
    for index in indices:
        assert [job for job in order if job in jobs[index]] == jobs[index], (index, order)


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def failing_fills_in_runs(dut):
    """Ten SAs whose fills fail, each used by three jobs in a row, with more SAs than miss
    entries. Every parked job must replay, miss again and fail on its own fill, for each
    way a fill can fail."""
    bench = Bench(dut, seed=31, read_latency=(150, 250))
    await bench.reset()
    await bench.load_key()

    # Records never written
    await runs_of_three(bench, list(range(5001, 5011)), ST_MALFORMED)

    # Read errors on the records
    read_failing = list(range(6001, 6011))
    for index in read_failing:
        bench.add_table_sa(SaRecord(index))
        lo = TABLE_BASE + RECORD_BYTES * index
        bench.memory.read_error.add((lo, lo + RECORD_BYTES))
    await runs_of_three(bench, read_failing, ST_BUS_ERROR)

    # Keys wrapped under another device key
    foreign_key = bytes(byte ^ 0x5A for byte in bench.device_key)
    wrong_key = list(range(7001, 7011))
    for index in wrong_key:
        bench.memory.put_record(index, SaRecord(index).table_record(foreign_key))
    await runs_of_three(bench, wrong_key, ST_KEY_UNWRAP_FAIL)

    # All in one set, so the ways run short as well as the miss entries
    one_set = same_set(33, 10)
    await runs_of_three(bench, one_set, ST_MALFORMED)

    # Failing and good SAs side by side
    good = list(range(8001, 8006))
    for index in good:
        bench.add_table_sa(SaRecord(index))
    start = len(bench.esp.hits)
    mixed = [index for pair in zip(good, range(9001, 9006)) for index in pair]
    jobs = {index: [bench.sched.submit(OP_ESP_OUT, index) for _ in range(3)] for index in mixed}
    await bench.wait_quiet([job for runs in jobs.values() for job in runs], limit=60000)
    await bench.drain_pins()
    bench.check_clean()
    hits = [hit["job"] for hit in bench.esp.hits[start:]]
    for index in good:
        assert [job for job in hits if job in jobs[index]] == jobs[index], (index, hits)
    for index in range(9001, 9006):
        assert all(bench.sched.done.get(job) == ST_MALFORMED for job in jobs[index])
    assert int(dut.lookup.idle.value), "miss entries left active"


@cocotb.test(timeout_time=800, timeout_unit="us")
async def add_then_jobs_with_set_full(dut):
    """sa_add of an SA that is not cached, a job on it parked behind the add, and four
    misses in the same set reserving every way before the add completes."""
    bench = Bench(dut, seed=32, read_latency=(150, 250))
    await bench.reset()
    await bench.load_key()
    added, *others = same_set(40, 5)
    for index in others:
        bench.add_table_sa(SaRecord(index))
    fresh = SaRecord(added)
    bench.memory.write(STAGE_BASE, fresh.staged_record(bench.device_key))
    add = bench.sched.submit(OP_ADD, added, STAGE_BASE)
    behind = bench.sched.submit(OP_ESP_OUT, added)
    jobs = [bench.sched.submit(OP_ESP_OUT, index) for index in others]
    bench.model(fresh)
    await bench.wait_quiet([add, behind] + jobs, limit=20000)
    await bench.drain_pins()
    bench.check_clean()
    assert bench.sched.done.get(add) == ST_SUCCESS
    assert all(job in bench.esp.hit_jobs for job in [behind] + jobs)


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def victim_buffer_scrub_and_injection(dut):
    """Bit errors injected into the first write-back beat of a flush. A single one is
    corrected on the write-back and by the scrubber, and a double one fails the flush with
    uncorrectable memory error, poisons the SA and is located by the scrubber."""
    bench = Bench(dut, seed=41)
    await bench.reset()
    await bench.load_key()
    target, other = 300, 301
    for index in (target, other):
        bench.add_table_sa(SaRecord(index))
    await use_all(bench, [target, other], rounds=2)
    assert await scrub_victim(bench) == [], "errors in a buffer that was only cleared"

    # Single-bit error, corrected on its way to the table and then in place
    applied = await arm_victim(bench, 20)
    flush = bench.sched.submit(OP_FLUSH, target)
    await bench.wait_quiet([flush])
    assert bench.sched.done.get(flush) == ST_SUCCESS
    assert applied, "injection not applied by the flush"
    host = state_of(bench.memory.record(target))
    assert host["seq"] == bench.expect[target]["state"]["seq"], host
    found = await scrub_victim(bench)
    assert len(found) == 1 and found[0]["corrected"] and found[0]["memory"] == MEM_VICTIM, found
    assert found[0]["word"] % 8 == 0, found
    assert await scrub_victim(bench) == [], "the corrected word was not written back"

    # Double-bit error in the dirty SA's write-back beat
    await use_all(bench, [target])
    applied = await arm_victim(bench, 3, 40)
    flush = bench.sched.submit(OP_FLUSH, target)
    await bench.wait_quiet([flush])
    assert bench.sched.done.get(flush) == ST_UNCORRECTABLE
    assert applied, "injection not applied by the flush"
    bench.expect.pop(target)
    found = await scrub_victim(bench)
    assert len(found) == 1 and found[0]["uncorrectable"] and found[0]["word"] % 8 == 0, found

    later = bench.sched.submit(OP_ESP_OUT, target)
    beside = bench.sched.submit(OP_ESP_OUT, other)
    await bench.wait_quiet([later, beside])
    assert bench.sched.done.get(later) == ST_UNCORRECTABLE and later not in bench.esp.hit_jobs
    assert beside in bench.esp.hit_jobs
