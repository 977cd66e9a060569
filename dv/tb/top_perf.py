"""Target 1: outbound AES-256-GCM tunnel throughput with 1,400-byte packets."""

import os
from collections import namedtuple

import cocotb
from cocotb.triggers import ClockCycles

from driver import Env, inner_packet, sa_fields
from model import layouts
from model.header import H

CLOCK_HZ = 480e6
TARGET_GBPS = 100.0
PACKET_BYTES = 1400
PACKETS = 1024
RINGS = 64

# One AES lane at one block per cycle takes 91 cycles for a 1,400-byte packet
LANE_GBPS = PACKET_BYTES * 8 * CLOCK_HZ / 91 / 1e9

# Output room for the largest framing here: outer IPv6, ESP header, IV, padding, trailer and ICV
SLACK = 128

# The sustained rate is taken from this completion record to the last, once every lane has
# had work and the pipeline has filled
SUSTAINED_FROM = 128

# Measurements of this run. CI runs each in a case of its own, so that the three share no
# worker, and each then starts from the same warmed state.
MEASUREMENTS = os.environ.get("ARR_PERF_MEASURE", "ipv4,ipv6,one_ring_ipv4").split(",")

Rate = namedtuple("Rate", "whole sustained")
figures = {}


def mark_window(env):
    """Step the unused entropy_data input, which closes a counting window of the probe build."""
    env.window += 1
    env.dut.entropy_data.value = env.window


def gbps(packets, cycles):
    return packets * PACKET_BYTES * 8 * CLOCK_HZ / cycles / 1e9


async def measure(env, rings, sa_of_ring, label):
    """Run PACKETS packets over the rings in turn and return the input payload rates.

    The whole-run rate counts from the first doorbell to the last completion record write,
    and the sustained rate counts the packets whose records follow record SUSTAINED_FROM over
    the cycles from that record's write to the last. Rings are refilled as their records are
    consumed, so one ring can carry the whole run."""
    packets = [inner_packet(env.rng, PACKET_BYTES) for _ in range(8)]
    queues = {ring: [] for ring in rings}
    for count in range(PACKETS):
        queues[rings[count % len(rings)]].append(packets[count % len(packets)])

    start_log = len(env.memory.write_log)
    mark_window(env)
    start = env.memory.cycle
    while True:
        for ring in rings:
            while queues[ring] and env.room(ring) > 0:
                env.esp_out(ring, sa_of_ring[ring].index, queues[ring].pop(0), slack=SLACK)
            await env.doorbell(ring)
        if not any(queues.values()):
            break
        await env.memory.wait_cycles(256)
    await env.wait_done(timeout_cycles=2_000_000)
    mark_window(env)
    await ClockCycles(env.dut.clk, 2)

    # one entry per record, as two records can share a 32-byte beat
    queues = [(ring.cq_base, ring.cq_base + ring.cq_entries * layouts.RECORD_BYTES) for ring in env.rings.values()]
    first = min(low for low, _ in queues)
    last = max(high for _, high in queues)
    records = []
    for cycle, address, data in env.memory.write_log[start_log:]:
        if first <= address < last and any(low <= address < high for low, high in queues):
            records += [cycle] * max(1, len(data) // layouts.RECORD_BYTES)
    records.sort()
    assert len(records) == PACKETS, f"{len(records)} completion records counted for {PACKETS} packets"

    cycles = records[-1] - start
    sustained_cycles = records[-1] - records[SUSTAINED_FROM - 1]
    rate = Rate(gbps(PACKETS, cycles), gbps(PACKETS - SUSTAINED_FROM, sustained_cycles))
    figures[label] = rate
    line = (
        f"PERF target1 {label}: sustained_gbps={rate.sustained:.2f} sustained_cycles={sustained_cycles} "
        f"payload_gbps={rate.whole:.2f} cycles={cycles} cycles_per_packet={cycles / PACKETS:.1f} "
        f"packets={PACKETS} rings={len(rings)}"
    )
    env.dut._log.info(line)
    print(line)
    return rate


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def target1_gcm_tunnel(dut):
    """IPv4 and IPv6 outer headers over 64 rings, then IPv4 on one ring fed alone."""
    env = Env(dut, seed=61, latency=200, ready_drop=0.10)
    env.poll_cycles = 256
    env.window = 0
    await env.start()
    await env.configure()
    rng = env.rng
    for number in range(RINGS):
        await env.setup_ring(number, size_log2=8, cq_log2=8, weight=1)
    env.start_collector()

    ipv4 = [sa_fields(rng, 3000 + k, key_bytes=32, tunnel=True) for k in range(RINGS)]
    ipv6 = [sa_fields(rng, 3100 + k, key_bytes=32, tunnel=True, outer_ipv6=True) for k in range(RINGS)]
    # sa_add is covered elsewhere, so the records are written sealed straight into the table
    for fields in ipv4 + ipv6:
        env.install_sa(fields)

    # warm the SA working set
    for number in range(RINGS):
        env.esp_out(number, ipv4[number].index, inner_packet(rng, 64), slack=SLACK)
        env.esp_out(number, ipv6[number].index, inner_packet(rng, 64), slack=SLACK)
        await env.doorbell(number)
    await env.wait_done()
    await ClockCycles(dut.clk, 100)

    every_ring = list(range(RINGS))
    runs = {"ipv4": (every_ring, ipv4), "ipv6": (every_ring, ipv6), "one_ring_ipv4": ([0], ipv4)}
    for label in MEASUREMENTS:
        await measure(env, *runs[label], label)
    env.finish()

    completed = sum(env.scoreboard.completed.values())
    failed = [
        f"ring {expected.ring} desc {expected.index} opcode {expected.opcode} status {record.status}"
        for expected, record in env.scoreboard.results
        if record.status != H.ST_SUCCESS
    ]
    assert len(env.scoreboard.results) == completed, "records that did not match the model"
    assert not failed, f"{len(failed)} of {completed} jobs without success: {failed[:8]}"


@cocotb.test()
async def target1_rate(dut):
    """The sustained rate over 64 rings reaches the target with the outer headers of this run."""
    measured = [label for label in ("ipv4", "ipv6") if label in figures]
    assert measured, "no measurement"
    short = [f"{label} {figures[label].sustained:.2f}" for label in measured if figures[label].sustained < TARGET_GBPS]
    assert not short, f"sustained rate below {TARGET_GBPS} Gb/s: {', '.join(short)} Gb/s"


@cocotb.test()
async def one_ring_rate(dut):
    """One ring fed alone is not held below one lane's rate by its own fetch or completion path."""
    assert "one_ring_ipv4" in figures, "no measurement"
    assert figures["one_ring_ipv4"].whole >= LANE_GBPS, (
        f"one ring {figures['one_ring_ipv4'].whole:.2f} Gb/s below one lane's {LANE_GBPS:.2f} Gb/s"
    )
