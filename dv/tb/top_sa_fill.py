"""SA fills back to back: misses on many SAs over 64 rings."""

import os
import struct

import cocotb

from driver import Env, inner_packet, sa_fields
from model import layouts
from model.header import H
from top_traffic import feed

SA_STREAM = 2
RECORD_READ_BEATS = 11
READ_LATENCY = 200


def sa_index(set_index, k):
    """The k-th SA of a cache set: the set is the index's low byte XOR its high byte."""
    return (k << 8) | (set_index ^ k)


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def fill_reads_overlap(dut):
    """Nearly every job misses: the SAs outnumber the ways of their sets, each is used once per
    pass, and fills evict dirty entries. The second pass refills SAs from their written-back
    records. By default 256 SAs share 32 sets (8 to a set) and the second pass takes 64 of
    them. ARR_LONG=1 runs 4,096 SAs over all 256 sets, twice."""
    long_run = os.environ.get("ARR_LONG") == "1"
    sets, per_set = (256, 16) if long_run else (32, 8)
    second_pass = sets * per_set if long_run else 64
    env = Env(dut, seed=81)
    await env.start()
    await env.configure()
    rng = env.rng
    for number in range(64):
        await env.setup_ring(number, size_log2=6, cq_log2=6)
    env.start_collector()

    sa_list = [sa_fields(rng, sa_index(set_index, k), key_bytes=rng.choice([16, 32]))
               for k in range(1, per_set + 1) for set_index in range(sets)]
    for fields in sa_list:
        env.install_sa(fields)

    # The n-th use runs on ring n mod 64, and no SA is used on two rings
    uses = sa_list + sa_list[:second_pass]
    per_ring = {number: [] for number in range(64)}
    for position, fields in enumerate(uses):
        packet = inner_packet(rng, rng.choice([64, 128, 256]))
        per_ring[position % 64].append(lambda n=position % 64, f=fields, p=packet: env.esp_out(n, f.index, p))

    start_reads = len(env.memory.read_log)
    start = env.memory.cycle
    tasks = [cocotb.start_soon(feed(env, number, jobs, batch=4)) for number, jobs in per_ring.items()]
    for task in tasks:
        await task
    await env.wait_done(timeout_cycles=20_000_000)
    cycles = env.memory.cycle - start
    assert env.scoreboard.statuses[H.ST_SUCCESS] == len(uses)

    # Record reads on the SA stream, each the first 11 beats of a table record
    table_end = env.model.sa_base + layouts.SA_BYTES * 65536
    fills = [cycle for cycle, stream, base, length in env.memory.read_log[start_reads:]
             if stream == SA_STREAM and env.model.sa_base <= base < table_end and
             (base - env.model.sa_base) % layouts.SA_BYTES == 0 and length == RECORD_READ_BEATS]
    assert fills, "no record reads on the SA stream"
    overlap = max(sum(1 for other in fills if cycle <= other < cycle + READ_LATENCY) for cycle in fills)
    dut._log.info("SA fills: %d jobs, %d record reads in %d cycles, %.2f million fills and %.2f million "
                  "packets per second at 480 MHz, up to %d record reads within %d cycles",
                  len(uses), len(fills), cycles, len(fills) * 480 / cycles, len(uses) * 480 / cycles, overlap,
                  READ_LATENCY)
    assert len(fills) >= len(sa_list)
    # Misses reach the cache only as fast as descriptors are fetched, so the run cannot be
    # expected to fill all eight miss entries at once. It must beat the SA stream's own two.
    assert overlap > 2, "the record reads of the miss entries do not overlap"

    # Flush every dirty SA and compare each table record's state with the model. An SA still
    # cached keeps its open mark, and one written back on eviction has it cleared.
    env.sa_flush(0, 0, everything=True)
    await env.doorbell(0)
    await env.wait_done([0], timeout_cycles=2_000_000)
    for fields in sa_list:
        record = env.memory.read(env.model.sa_base + layouts.SA_BYTES * fields.index, layouts.SA_BYTES)
        seq, byte_count, packet_count, flags, index = struct.unpack_from("<QQQII", record, 64)
        model = env.model.sas[fields.index]
        assert (seq, index) == (model.seq, fields.index), f"SA {fields.index}: record seq {seq}, model {model.seq}"
        assert packet_count == model.packet_count and byte_count == model.byte_count, f"SA {fields.index} counts"
        assert not flags & 2, f"SA {fields.index} poisoned"
    env.finish()
