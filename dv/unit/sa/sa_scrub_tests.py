"""Scrubbing and error injection of the SA tags and the poison bitmap."""

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge

from sa_env import (
    MEM_SA_POISON, MEM_SA_TAGS, OP_ADD, OP_DELETE, OP_ESP_OUT, POISON_SCRUB_BASE, STAGE_BASE, ST_SUCCESS,
    ST_UNCORRECTABLE, TABLE_BASE, UNIT_SA, Bench, SaRecord,
)
from sa_tests import same_set

MEM_SA_PARAMS = 3


async def fill(bench, index):
    job = bench.sched.submit(OP_ESP_OUT, index)
    await bench.wait_quiet([job])
    assert job in bench.esp.hit_jobs, bench.sched.done.get(job)
    await bench.drain_pins()
    return bench.esp.hit_jobs[job]["entry"]


async def run_job(bench, index):
    job = bench.sched.submit(OP_ESP_OUT, index)
    await bench.wait_quiet([job])
    await bench.drain_pins()
    return ST_SUCCESS if job in bench.esp.hit_jobs else bench.sched.done.get(job)


async def sa_add(bench, record, stage):
    bench.memory.write(stage, record.staged_record(bench.device_key))
    add = bench.sched.submit(OP_ADD, record.index, stage)
    await bench.wait_quiet([add], limit=20000)
    assert bench.sched.done.get(add) == ST_SUCCESS
    bench.model(record)


async def wait_applied(bench, count):
    for _ in range(2000):
        await FallingEdge(bench.dut.clk)
        if bench.scrubs.applied >= count:
            return
    raise AssertionError("injection never applied")


@cocotb.test(timeout_time=600, timeout_unit="us")
async def tag_scrub(dut):
    """A single-bit flip in a tag is corrected by the scrubber in place and reported once. A
    double-bit flip is reported as uncorrectable, and the repair clears the way without
    poisoning anything, because the dropped entry holds no state."""
    bench = Bench(dut, seed=21)
    await bench.reset()
    await bench.load_key()
    indices = same_set(40, 2)
    for index in indices:
        bench.add_table_sa(SaRecord(index))

    await bench.inject(MEM_SA_TAGS, 4)
    entry = await fill(bench, indices[0])
    assert bench.scrubs.applied == 1
    assert await run_job(bench, indices[0]) == ST_SUCCESS
    assert await bench.scrub_results(entry) == [{"addr": entry, "corrected": 1, "uncorrectable": 0}]
    assert await bench.scrub_results(entry) == [], "the corrected tag was not written back"

    # The drop of sa_delete writes the damaged tag
    await bench.inject(MEM_SA_TAGS, 1, 17)
    delete = bench.sched.submit(OP_DELETE, indices[0])
    await bench.wait_quiet([delete])
    assert bench.sched.done.get(delete) == ST_SUCCESS
    await wait_applied(bench, 2)
    events = len(bench.errors.events)
    assert await bench.scrub_results(entry) == [{"addr": entry, "corrected": 0, "uncorrectable": 1}]
    assert [e["code"] for e in bench.errors.events[events:]] == [ST_UNCORRECTABLE]
    assert await bench.scrub_results(entry) == [], "the repair did not clear the tag"

    # The set still fills, and no SA was poisoned by the repair
    assert await run_job(bench, indices[1]) == ST_SUCCESS
    assert await run_job(bench, indices[1]) == ST_SUCCESS
    bench.check_clean()


@cocotb.test(timeout_time=800, timeout_unit="us")
async def poison_scrub(dut):
    """A single-bit flip in a poison bitmap word is corrected and reported. A double-bit flip
    is reported with the word's first SA, every SA of the word is then treated as
    poisoned, and an sa_add clears its own SA again."""
    bench = Bench(dut, seed=22)
    await bench.reset()
    await bench.load_key()
    first, second, other = SaRecord(4097), SaRecord(4098), SaRecord(300)
    word = first.index >> 6
    assert second.index >> 6 == word and other.index >> 6 != word
    bench.add_table_sa(other)

    await bench.inject(MEM_SA_POISON, 10)
    await sa_add(bench, first, STAGE_BASE)
    await wait_applied(bench, 1)
    assert await bench.scrub_results(word) == [
        {"addr": POISON_SCRUB_BASE + word, "corrected": 1, "uncorrectable": 0}]
    assert await bench.scrub_results(word) == []
    assert await run_job(bench, first.index) == ST_SUCCESS

    await bench.inject(MEM_SA_POISON, 3, 70)
    await sa_add(bench, second, STAGE_BASE + 0x1000)
    await wait_applied(bench, 2)
    events = len(bench.errors.events)
    assert await bench.scrub_results(word) == [
        {"addr": POISON_SCRUB_BASE + word, "corrected": 0, "uncorrectable": 1}]
    reported = bench.errors.events[events:]
    assert [(e["unit"], e["code"]) for e in reported] == [(UNIT_SA, ST_UNCORRECTABLE)]
    assert reported[0]["addr"] == TABLE_BASE + (word << 6) * 512
    assert await bench.scrub_results(word) == [], "the lost word was not rewritten"

    # Every SA of the word is poisoned, cached or not, and other words are untouched
    assert await run_job(bench, first.index) == ST_UNCORRECTABLE
    assert await run_job(bench, second.index) == ST_UNCORRECTABLE
    assert await run_job(bench, other.index) == ST_SUCCESS

    await sa_add(bench, first, STAGE_BASE + 0x2000)
    assert await run_job(bench, first.index) == ST_SUCCESS
    assert await run_job(bench, second.index) == ST_UNCORRECTABLE
    bench.check_clean()


@cocotb.test(timeout_time=1500, timeout_unit="us")
async def scrub_under_traffic(dut):
    """The scrubber walks every entry while misses, evictions and hits run in a few sets. It
    reports nothing on clean memories, every request is taken, and the jobs are not
    disturbed. A tag flip injected during the traffic is corrected at most once."""
    bench = Bench(dut, seed=23, read_latency=(10, 30), unpin_delay=(2, 10))
    await bench.reset()
    await bench.load_key()
    indices = [i for s in (5, 6, 7) for i in same_set(s, 6)]
    for index in indices:
        bench.add_table_sa(SaRecord(index))

    walked = 0
    running = True

    async def walk():
        nonlocal walked
        while running:
            await bench.scrub(walked % 1024, limit=100000)
            walked += 1

    cocotb.start_soon(walk())
    rng = bench.rng
    jobs = [bench.sched.submit(OP_ESP_OUT, rng.choice(indices)) for _ in range(100)]
    await ClockCycles(dut.clk, 200)
    await bench.inject(MEM_SA_TAGS, 9)
    jobs += [bench.sched.submit(OP_ESP_OUT, rng.choice(indices)) for _ in range(100)]
    await bench.wait_quiet(jobs, limit=60000)
    await bench.drain_pins()
    during = walked
    while walked < during + 1024:
        await ClockCycles(dut.clk, 16)
    running = False
    await ClockCycles(dut.clk, 50)
    bench.check_clean()
    assert all(job in bench.esp.hit_jobs for job in jobs)
    assert during > 0, "no scrub was taken during the traffic"
    results = [r for r in bench.scrubs.results if r["corrected"] or r["uncorrectable"]]
    assert all(not r["uncorrectable"] for r in results), results
    assert len(results) <= 1 and all(r["addr"] < 1024 for r in results), results
    dut._log.info("scrub: %d requests during traffic, results %s", during, results)


@cocotb.test(timeout_time=800, timeout_unit="us")
async def repair_dropped_when_way_refilled(dut):
    """A fill evicts a way and the drop writes a damaged tag. The scrubber finds it while the
    fill waits for its record, and the repair it asks for is dropped when the fill installs
    into that way, so the new SA is not poisoned."""
    bench = Bench(dut, seed=24, read_latency=(300, 300))
    await bench.reset()
    await bench.load_key()
    indices = same_set(60, 5)
    for index in indices:
        bench.add_table_sa(SaRecord(index))
    for index in indices[:4]:
        await fill(bench, index)

    await bench.inject(MEM_SA_TAGS, 1, 17)
    newcomer = bench.sched.submit(OP_ESP_OUT, indices[4])
    await wait_applied(bench, 1)
    found = []
    for way in range(4):
        found += await bench.scrub_results(60 * 4 + way, cycles=20)
    assert [r["uncorrectable"] for r in found] == [1], found
    await bench.wait_quiet([newcomer], limit=20000)
    assert newcomer in bench.esp.hit_jobs, bench.sched.done.get(newcomer)
    assert bench.esp.hit_jobs[newcomer]["entry"] == found[0]["addr"]
    await bench.drain_pins()
    assert await run_job(bench, indices[4]) == ST_SUCCESS
    assert [e for e in bench.errors.events if e["code"] == ST_UNCORRECTABLE] == []
    bench.check_clean()


@cocotb.test(timeout_time=800, timeout_unit="us")
async def poison_word_lost_before_scrub(dut):
    """A lookup that reads a lost poison word fails its job and reports it. An update that
    merges into the word starts from all ones, so the other SAs of the word stay poisoned."""
    bench = Bench(dut, seed=25)
    await bench.reset()
    await bench.load_key()
    first, second = SaRecord(8193), SaRecord(8200)
    word = first.index >> 6
    assert second.index >> 6 == word
    bench.add_table_sa(second)

    await bench.inject(MEM_SA_POISON, 0, 40)
    await sa_add(bench, first, STAGE_BASE)
    await wait_applied(bench, 1)
    events = len(bench.errors.events)
    assert await run_job(bench, second.index) == ST_UNCORRECTABLE
    reported = bench.errors.events[events:]
    assert [(e["unit"], e["code"], e["addr"]) for e in reported] == [
        (UNIT_SA, ST_UNCORRECTABLE, TABLE_BASE + second.index * 512)]

    await sa_add(bench, first, STAGE_BASE + 0x1000)
    assert await run_job(bench, first.index) == ST_SUCCESS
    assert await run_job(bench, second.index) == ST_UNCORRECTABLE
    assert await bench.scrub_results(word) == [], "the merged word was not written clean"
    bench.check_clean()


@cocotb.test(timeout_time=800, timeout_unit="us")
async def repair_leaves_replaced_sa_alone(dut):
    """A double-bit error in an entry's parameters is found by the scrubber and the repair
    poisons the SA. The damaged word stays, so the next pass finds it again, but after
    sa_add has replaced the SA that second repair must not poison it."""
    bench = Bench(dut, seed=26)
    await bench.reset()
    await bench.load_key()
    record = SaRecord(5000)
    bench.add_table_sa(record)

    await bench.inject(MEM_SA_PARAMS, 3, 40)
    entry = await fill(bench, record.index)
    await wait_applied(bench, 1)
    # The ESP model compares what the fill's own job read on the state port, which is the
    # damaged parameter word
    assert bench.esp.errors and all(f"SA {record.index} param" in error for error in bench.esp.errors), bench.esp.errors[:3]
    bench.esp.errors.clear()
    assert await bench.scrub_results(entry) == [{"addr": entry, "corrected": 0, "uncorrectable": 1}]
    assert await run_job(bench, record.index) == ST_UNCORRECTABLE

    await sa_add(bench, record, STAGE_BASE)
    events = len(bench.errors.events)
    assert await bench.scrub_results(entry) == [{"addr": entry, "corrected": 0, "uncorrectable": 1}]
    assert [e["code"] for e in bench.errors.events[events:]] == [ST_UNCORRECTABLE]
    assert await run_job(bench, record.index) == ST_SUCCESS
    bench.check_clean()


@cocotb.test(timeout_time=1500, timeout_unit="us")
async def poison_write_under_lookups(dut):
    """Jobs of one SA run back to back while sa_add clears the poison bits of other SAs in
    the same bitmap word. A lookup that reads the word in the cycle the update writes it
    sees the written word, so every job still hits and nothing is reported or poisoned."""
    bench = Bench(dut, seed=27, unpin_delay=(2, 10))
    await bench.reset()
    await bench.load_key()
    busy = SaRecord(12290)
    added = [SaRecord(12289), SaRecord(12300), SaRecord(12330)]
    word = busy.index >> 6
    assert all(record.index >> 6 == word for record in added)
    bench.add_table_sa(busy)
    assert await run_job(bench, busy.index) == ST_SUCCESS

    # Same-cycle read and write of the word, and a job decided on that read a cycle later
    poison = dut.lookup.poison
    lookup = dut.lookup
    collisions = 0
    decided = 0
    watching = True

    async def watch():
        nonlocal collisions, decided
        collided = False
        while watching:
            await FallingEdge(dut.clk)
            if collided and (int(lookup.do_hit.value) or int(lookup.do_done.value)):
                decided += 1
            collided = (int(poison.write_q.value) and int(poison.ram_read_enable.value)
                        and not int(poison.steal_q.value)
                        and int(poison.ram_read_addr.value) == int(poison.ram_write_addr.value) == word)
            collisions += collided

    cocotb.start_soon(watch())
    events = len(bench.errors.events)

    # Keep a few jobs queued at all times, so the pipeline reads the word nearly every cycle.
    # Job numbers wrap within a round, so failures are taken from the completion log.
    for round_index, record in enumerate(added * 2):
        stage = STAGE_BASE + round_index * 0x1000
        bench.memory.write(stage, record.staged_record(bench.device_key))
        completed = len(bench.sched.done_order)
        add = bench.sched.submit(OP_ADD, record.index, stage)
        jobs = []
        for _ in range(20000):
            await FallingEdge(dut.clk)
            if add in bench.sched.done:
                break
            while len(bench.sched.queue) < 4:
                jobs.append(bench.sched.submit(OP_ESP_OUT, busy.index))
        bench.model(record)
        await bench.wait_quiet(jobs[-200:], limit=20000)
        await bench.drain_pins()
        answers = [(done["job"], done["status"]) for done in bench.sched.done_order[completed:]]
        assert answers == [(add, ST_SUCCESS)], f"beside the add of SA {record.index}: {answers[:5]}"

    watching = False
    assert collisions > 0, "no lookup read the poison word in the cycle it was written"
    assert decided > 0, "no job was decided on a read of the poison word in its write cycle"
    assert [(e["unit"], e["code"]) for e in bench.errors.events[events:]] == []

    # Nothing of the word is left poisoned
    for record in [busy] + added:
        assert await run_job(bench, record.index) == ST_SUCCESS, f"SA {record.index}"
    dut._log.info("poison word %d read in its write cycle %d times, %d jobs decided on those reads",
                  word, collisions, decided)
    bench.check_clean()
