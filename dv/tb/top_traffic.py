"""Many rings, many SAs, rekeying, interrupts, full completion queues and ring commands."""

import cocotb
from cocotb.triggers import ClockCycles

from driver import Env, inbound_packet, inner_packet, sa_fields
from model import choices
from model.header import H
from top_esp import add_sas, bring_up



async def feed(env, number, jobs, batch=4):
    """Post jobs (callables that post one descriptor) as ring space allows."""
    for start in range(0, len(jobs), batch):
        while env.room(number) < batch:
            await ClockCycles(env.dut.clk, 64)
        for job in jobs[start : start + batch]:
            job()
        await env.doorbell(number)


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def random_traffic_64_rings(dut):
    env = Env(dut, seed=31)
    await env.start()
    await env.configure()
    rng = env.rng
    for number in range(64):
        await env.setup_ring(number, size_log2=rng.choice([4, 6, 8]), cq_log2=rng.choice([4, 6, 8]),
                             weight=rng.randrange(0, 9), limit=rng.choice([1, 4, 32, 0]))
    env.start_collector()

    outbound = [sa_fields(rng, 1000 + k, key_bytes=rng.choice([16, 24, 32]), tunnel=rng.random() < 0.7,
                          outer_ipv6=rng.random() < 0.3, esn=rng.random() < 0.5) for k in range(6)]
    inbound = [sa_fields(rng, 2000 + k, inbound=True, tunnel=rng.random() < 0.7) for k in range(2)]
    await add_sas(env, 0, outbound + inbound)

    per_ring = 2

    # Rings share SAs, so which ring gets which number is free
    for fields in outbound:
        env.model.sa_inexact(fields.index)
    seq = {fields.index: 1 for fields in inbound}
    tasks = []
    for number in range(64):
        jobs = []
        for _ in range(per_ring):
            size = rng.choice([64, 200, 576, 1400, rng.randrange(40, 1500)])
            if rng.random() < 0.75:
                fields = rng.choice(outbound)
                packet = inner_packet(rng, size, rng.choice([4, 6]), options=rng.random() < 0.3)
                jobs.append(lambda n=number, f=fields, p=packet: env.esp_out(n, f.index, p, src_pieces=rng.choice([1, 1, 3])))
            else:
                fields = rng.choice(inbound)
                packet = inbound_packet(fields, inner_packet(rng, size), seq[fields.index])
                seq[fields.index] += 1
                jobs.append(lambda n=number, f=fields, p=packet: env.esp_in(n, f.index, p, dst_pieces=rng.choice([1, 2])))
        tasks.append(cocotb.start_soon(feed(env, number, jobs)))
    for task in tasks:
        await task
    await env.wait_done(timeout_cycles=2_000_000)
    assert sum(env.scoreboard.completed.values()) == 64 * per_ring + len(outbound) + len(inbound)
    env.finish()


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def sa_misses_and_evictions(dut):
    env = await bring_up(dut, seed=32, rings=(0, 1))
    rng = env.rng
    # Eight SAs in each of 40 sets by the SA unit testbench's hash (the index's low byte XOR
    # its high byte), in rounds over the sets, so the last four rounds evict the first four.
    # The specification leaves the hash open: if it changes, every check still runs, but
    # fewer SAs are evicted.
    sets = range(0x10, 0x38)
    sa_list = [sa_fields(rng, k << 8 | (number ^ k), key_bytes=rng.choice([16, 32])) for k in range(1, 9) for number in sets]
    count = len(sa_list)
    for fields in sa_list:
        env.install_sa(fields)
    tampered = sa_fields(rng, 9)
    env.install_sa(tampered, tamper=True)

    # The first SA is made dirty, then its write-back is held while the rest evict it and
    # it misses again, so its state must come from the block and not from the stale record.
    first = sa_list[0]
    repeat = min(120, count)
    env.esp_out(1, first.index, inner_packet(rng, 64))
    await env.doorbell(1)
    await env.wait_done([1])
    record = env.model.sa_base + 512 * first.index
    hold = env.memory.hold_b(record, record + 512)

    async def release_later():
        await ClockCycles(dut.clk, 20000)
        hold.release()

    cocotb.start_soon(release_later())

    # every SA once, so later ones evict earlier ones, then the first ones again
    jobs = [lambda f=fields: env.esp_out(1, f.index, inner_packet(rng, 64)) for fields in sa_list[1:]]
    jobs.insert(count // 2, lambda: env.esp_out(1, 9, inner_packet(rng, 64)))
    jobs += [lambda f=fields: env.esp_out(1, f.index, inner_packet(rng, 64)) for fields in sa_list[:repeat]]
    await feed(env, 1, jobs, batch=16)
    await env.wait_done(timeout_cycles=3_000_000)
    dut._log.info("first SA: %d write-backs held, %d record reads", hold.hits,
                  sum(1 for _, _, base, _ in env.memory.read_log if base == record))
    assert env.scoreboard.statuses[H.ST_KEY_UNWRAP_FAIL] == 1
    for fields in sa_list[:repeat]:
        assert env.model.sas[fields.index].seq == 2
    env.finish()


async def rekey(env, rings, sa_index, rounds):
    rng = env.rng
    since = env.model.sas[sa_index].generation
    # Between rings that share an SA the order is free, so only uniqueness and per-ring order hold
    shared = len(rings) > 1
    if shared:
        env.model.sa_inexact(sa_index)
    for _ in range(rounds):
        for _ in range(3):
            for number in rings[1:]:
                env.esp_out(number, sa_index, inner_packet(rng, 300), any_generation_since=since)
            env.esp_out(rings[0], sa_index, inner_packet(rng, rng.randrange(64, 1400)))
        env.sa_delete(rings[0], sa_index)
        env.sa_add(rings[0], sa_fields(rng, sa_index, key_bytes=rng.choice([16, 32])))
        if shared:
            env.model.sa_inexact(sa_index)
        for number in rings:
            await env.doorbell(number)
    for _ in range(3):
        env.esp_out(rings[0], sa_index, inner_packet(rng, 500))
        for number in rings[1:]:
            env.esp_out(number, sa_index, inner_packet(rng, 300), any_generation_since=since)
    for number in rings:
        await env.doorbell(number)
    await env.wait_done()


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def rekey_under_traffic(dut):
    env = await bring_up(dut, seed=33, rings=(0, 1, 2))
    rng = env.rng
    await add_sas(env, 0, [sa_fields(rng, 4097), sa_fields(rng, 4100)])
    await rekey(env, [0], 4097, rounds=3)
    await rekey(env, [1, 2], 4100, rounds=2)
    env.finish()


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def interrupt_coalescing(dut):
    env = Env(dut, seed=34)
    await env.start()
    await env.configure()
    rng = env.rng
    await env.setup_ring(0)
    await env.setup_ring(1, irq_threshold=8, irq_timer=0)
    await env.setup_ring(2, irq_threshold=200, irq_timer=3000)
    env.start_collector()
    await add_sas(env, 0, [sa_fields(rng, 50)])

    # count: 24 records on ring 1. A completion write adds up to four records to the count,
    # and the write that brings it to 8 or more sends an interrupt and clears it, so the
    # interrupts follow from the writes seen in memory (3 when every batch lands on 8).
    for _ in range(24):
        env.esp_out(1, 50, inner_packet(rng, 100))
    await env.doorbell(1)
    await env.wait_done([1])
    await ClockCycles(dut.clk, 500)
    ring = env.rings[1]
    batches = [
        written // 16
        for _, address, written in env.memory.burst_log
        if ring.cq_base <= address < ring.cq_base + ring.cq_entries * 16
    ]
    assert sum(batches) == 24 and max(batches) <= 4, f"ring 1 completion writes {batches}"
    expected = 0
    count = 0
    for records in batches:
        count += records
        if count >= 8:
            expected += 1
            count = 0
    assert len(ring.interrupts) == expected, (
        f"ring 1 sent {len(ring.interrupts)} interrupts for completion writes of {batches} records, "
        f"expected {expected}"
    )
    assert all(int.from_bytes(data, "little") == 0x1C00_0001 for _, data in ring.interrupts)

    # timer: 5 records under a threshold of 200 make one interrupt 3,000 cycles after the first
    for _ in range(5):
        env.esp_out(2, 50, inner_packet(rng, 100))
    await env.doorbell(2)
    await env.wait_done([2])
    writes = [cycle for cycle, address, _ in env.memory.write_log if env.rings[2].cq_base <= address < env.rings[2].cq_base + 4096]
    first_record = min(writes)
    await ClockCycles(dut.clk, 3500)
    ring = env.rings[2]
    assert len(ring.interrupts) == 1, f"ring 2 sent {len(ring.interrupts)} timer interrupts"
    delay = ring.interrupts[0][0] - first_record
    assert 3000 <= delay <= 3300, f"timer interrupt {delay} cycles after the first record"
    env.finish()


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def completion_queue_full(dut):
    env = Env(dut, seed=35)
    await env.start()
    await env.configure()
    rng = env.rng
    for number in range(8):
        await env.setup_ring(number, size_log2=6, cq_log2=3)
    env.start_collector()
    await add_sas(env, 0, [sa_fields(rng, 60 + k) for k in range(8)])

    # rings 0 to 3 stop consuming records, so their 8-entry queues fill
    for number in range(4):
        env.rings[number].consume = False
    for number in range(8):
        for _ in range(20):
            env.esp_out(number, 60 + number, inner_packet(rng, 600))
        await env.doorbell(number)
    await env.wait_done(list(range(4, 8)), timeout_cycles=1_500_000)
    for number in range(4):
        ring = env.rings[number]
        usable = ring.cq_entries - choices.CQ_USABLE_ENTRIES_LESS
        waiting = 0
        for position in range(ring.consumed, ring.consumed + ring.cq_entries):
            raw = env.memory.read(ring.cq_base + 16 * (position % ring.cq_entries), 16)
            if raw[7] & H.CQ_FLAG_PHASE == ((position // ring.cq_entries) + 1) & 1:
                waiting += 1
        assert waiting == usable, f"ring {number} wrote {waiting} records into a full {ring.cq_entries}-entry queue"
        tail = await env.regs.read_ring(number, H.RING_CQ_TAIL)
        assert tail == (ring.consumed + usable) % ring.cq_entries, f"ring {number} CQ_TAIL {tail}"
    for number in range(4):
        env.rings[number].consume = True
    await env.wait_done(timeout_cycles=1_500_000)
    env.finish()


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def ring_stop_and_reset_mid_pipeline(dut):
    env = await bring_up(dut, seed=36, rings=(0, 1, 2))
    rng = env.rng
    await add_sas(env, 0, [sa_fields(rng, 70), sa_fields(rng, 71)])

    # stop: fetched jobs finish, the rest wait for start
    for _ in range(40):
        env.esp_out(1, 70, inner_packet(rng, 1400))
    await env.doorbell(1)
    await ClockCycles(dut.clk, 600)
    await env.ring_command(1, H.RING_CMD_STOP)
    await ClockCycles(dut.clk, 8000)
    head = await env.regs.read_ring(1, H.RING_HEAD)
    status = await env.regs.read_ring(1, H.RING_STATUS)
    assert head < 40 and not status & H.RING_STATUS_STARTED, f"HEAD {head} after stop"
    await ClockCycles(dut.clk, 4000)
    assert await env.regs.read_ring(1, H.RING_HEAD) == head, "fetch continued after stop"
    await env.ring_command(1, H.RING_CMD_START)
    await env.wait_done([1])

    # reset with packets in flight: every fetched job completes once, then nothing more
    for _ in range(40):
        env.esp_out(2, 71, inner_packet(rng, 1400))
        env.esp_out(0, 70, inner_packet(rng, 700))
    await env.doorbell(2)
    await env.doorbell(0)
    await ClockCycles(dut.clk, 1500)
    env.rings[2].consume = False
    await env.ring_command(2, H.RING_CMD_RESET)
    await env.ring_command(2, H.RING_CMD_START)
    while (await env.regs.read_ring(2, H.RING_STATUS)) & H.RING_STATUS_RESET_BUSY:
        await ClockCycles(dut.clk, 32)
    await env.drain(env.rings[2], acknowledge=False)
    delivered = env.scoreboard.completed[2]
    env.scoreboard.forget(2)
    env.model.sa_inexact(71)
    assert 0 < delivered < 40, f"{delivered} jobs completed before the reset finished"
    ring = env.rings[2]
    ring.clear_counters()
    cut = env.memory.cycle
    env.memory.zero(ring.cq_base, ring.cq_entries * 16)
    for register in (H.RING_HEAD, H.RING_TAIL, H.RING_CQ_HEAD, H.RING_CQ_TAIL, H.RING_ERROR):
        assert await env.regs.read_ring(2, register) == 0
    assert not await env.regs.read_ring(2, H.RING_STATUS) & H.RING_STATUS_STARTED, "start during reset was taken"
    await ClockCycles(dut.clk, 3000)
    late = [entry for entry in env.memory.write_log if entry[0] > cut and ring.cq_base <= entry[1] < ring.cq_base + 4096]
    assert not late, f"record written after ring reset: {late[:2]}"

    ring.consume = True
    await env.ring_command(2, H.RING_CMD_START)
    for _ in range(10):
        env.esp_out(2, 71, inner_packet(rng, 300))
    await env.doorbell(2)
    await env.wait_done()
    env.finish()
