"""Outbound AES-256-GCM tunnel throughput over 64 rings (1,400-byte packets)."""

import cocotb
from cocotb.triggers import ClockCycles

from driver import Env, inner_packet, sa_fields
from model.header import H
from top_esp import add_sas

CLOCK_HZ = 480e6
TARGET_GBPS = 100.0
PACKET_BYTES = 1400
RINGS = 64
PACKETS_PER_RING = 16


async def measure(env, sa_list, label):
    rng = env.rng
    packets = [inner_packet(rng, PACKET_BYTES) for _ in range(8)]
    for number in range(RINGS):
        for count in range(PACKETS_PER_RING):
            env.esp_out(number, sa_list[number].index, packets[count % len(packets)], slack=128)
    start_log = len(env.memory.write_log)
    start = env.memory.cycle
    for number in range(RINGS):
        await env.doorbell(number)
    await env.wait_done(timeout_cycles=2_000_000)
    cq_writes = [
        cycle
        for cycle, address, _ in env.memory.write_log[start_log:]
        if any(ring.cq_base <= address < ring.cq_base + ring.cq_entries * 16 for ring in env.rings.values())
    ]
    cycles = max(cq_writes) - start
    bits = RINGS * PACKETS_PER_RING * PACKET_BYTES * 8
    gbps = bits / (cycles / CLOCK_HZ) / 1e9
    env.dut._log.info(
        "PERF target1 outer=%s payload_gbps=%.2f cycles=%d packets=%d packet_bytes=%d",
        label, gbps, cycles, RINGS * PACKETS_PER_RING, PACKET_BYTES,
    )
    print(f"PERF target1 outer={label} payload_gbps={gbps:.2f} cycles={cycles} packets={RINGS * PACKETS_PER_RING}")
    return gbps


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def target1_gcm_tunnel(dut):
    env = Env(dut, seed=61, latency=200, ready_drop=0.10)
    env.poll_cycles = 256
    await env.start()
    await env.configure()
    rng = env.rng
    for number in range(RINGS):
        await env.setup_ring(number, size_log2=8, cq_log2=8, weight=1)
    env.start_collector()

    ipv4 = [sa_fields(rng, 3000 + k, key_bytes=32, tunnel=True) for k in range(RINGS)]
    ipv6 = [sa_fields(rng, 3100 + k, key_bytes=32, tunnel=True, outer_ipv6=True) for k in range(RINGS)]
    await add_sas(env, 0, ipv4[:32])
    await add_sas(env, 0, ipv4[32:])
    await add_sas(env, 0, ipv6[:32])
    await add_sas(env, 0, ipv6[32:])

    # warm the SA working set
    for number in range(RINGS):
        env.esp_out(number, ipv4[number].index, inner_packet(rng, 64))
        env.esp_out(number, ipv6[number].index, inner_packet(rng, 64))
        await env.doorbell(number)
    await env.wait_done()
    await ClockCycles(dut.clk, 100)

    ipv4_gbps = await measure(env, ipv4, "ipv4")
    ipv6_gbps = await measure(env, ipv6, "ipv6")
    env.finish()
    assert env.scoreboard.statuses[H.ST_SUCCESS] == sum(env.scoreboard.completed.values())
    assert ipv4_gbps >= TARGET_GBPS, f"IPv4 outer {ipv4_gbps:.2f} Gb/s below {TARGET_GBPS} Gb/s (IPv6 {ipv6_gbps:.2f})"
