"""Target 2: AES-256-CBC with HMAC-SHA-256 over 64 rings with 1,400-byte tunnel packets."""

import cocotb
from cocotb.triggers import ClockCycles

from driver import inner_packet
from model import hmac_spec, layouts
from model.header import H
from top_spec_cbc import install
from top_spec_hmac import add_hmac_sas, esp_job, hmac_env, hmac_sa, peer

CLOCK_HZ = 480e6
TARGET_GBPS = 25.0
PACKET_BYTES = 1400
RINGS = 64
OUTBOUND_PACKETS = 512
INBOUND_PACKETS = 256
AUTH = H.AUTH_SHA256_128


async def measure(env, jobs_of_ring, label):
    """Post every ring's jobs as ring space allows and return input payload Gb/s.

    The time runs from the first doorbell to the last completion-queue write."""
    start_log = len(env.memory.write_log)
    start = env.memory.cycle
    count = sum(len(jobs) for jobs in jobs_of_ring.values())
    while any(jobs_of_ring.values()):
        for ring, jobs in jobs_of_ring.items():
            while jobs and env.room(ring) > 0:
                jobs.pop(0)()
            await env.doorbell(ring)
        await ClockCycles(env.dut.clk, 256)
    await env.wait_done(timeout_cycles=2_000_000)

    cq_writes = [
        cycle
        for cycle, address, _ in env.memory.write_log[start_log:]
        if any(ring.cq_base <= address < ring.cq_base + ring.cq_entries * layouts.RECORD_BYTES for ring in env.rings.values())
    ]
    cycles = max(cq_writes) - start
    gbps = count * PACKET_BYTES * 8 * CLOCK_HZ / cycles / 1e9
    line = f"PERF target2 {label}: payload_gbps={gbps:.2f} cycles={cycles} cycles_per_packet={cycles / count:.1f} packets={count} rings={RINGS}"
    env.dut._log.info(line)
    print(line)
    return gbps


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def target2_cbc_hmac(dut):
    """Outbound is the target, inbound is measured beside it. The hash cores' busy fraction
    cannot be seen at the ports, so it is left to the hash cluster's own testbench."""
    env = await hmac_env(dut, seed=1301, rings=tuple(range(RINGS)))
    env.poll_cycles = 256
    rng = env.rng
    outbound = [hmac_sa(rng, 3400 + ring, hmac_spec.CIPHER_CBC, AUTH, key_bytes=32, tunnel=True) for ring in range(RINGS)]
    inbound = [hmac_sa(rng, 3500 + ring, hmac_spec.CIPHER_CBC, AUTH, key_bytes=32, tunnel=True, inbound=True, replay=True)
               for ring in range(RINGS)]

    # One SA of each direction goes through sa_add, and a block that refuses them stops the
    # run here. The others are written sealed into the table to save the setup time.
    await add_hmac_sas(env, 0, [outbound[0], inbound[0]])
    env.scoreboard.assert_clean()
    for fields in outbound[1:] + inbound[1:]:
        install(env, fields)

    # warm the SA working set
    for ring in range(RINGS):
        esp_job(env, ring, H.OP_ESP_OUT, outbound[ring].index, inner_packet(rng, 64), iv=rng.randbytes(16))
        esp_job(env, ring, H.OP_ESP_IN, inbound[ring].index, peer(inbound[ring], inner_packet(rng, 64), 1, rng.randbytes(16)))
        await env.doorbell(ring)
    await env.wait_done()
    env.scoreboard.assert_clean()
    await ClockCycles(dut.clk, 100)

    inner = [inner_packet(rng, PACKET_BYTES) for _ in range(8)]
    # the conditions of the target
    assert (env.memory.latency, env.memory.ready_drop) == (200, 0.10), "memory model away from 200-cycle reads and 10% drops"
    assert all(len(packet) == PACKET_BYTES for packet in inner)
    assert all((fields.cipher, len(fields.key), fields.auth, fields.tunnel) == (hmac_spec.CIPHER_CBC, 32, AUTH, True)
               for fields in outbound)
    jobs_of_ring = {ring: [] for ring in range(RINGS)}
    for count in range(OUTBOUND_PACKETS):
        ring = count % RINGS
        jobs_of_ring[ring].append(lambda ring=ring, packet=inner[count % len(inner)]: esp_job(
            env, ring, H.OP_ESP_OUT, outbound[ring].index, packet, iv=rng.randbytes(16)))
    outbound_gbps = await measure(env, jobs_of_ring, "outbound")

    jobs_of_ring = {ring: [] for ring in range(RINGS)}
    for count in range(INBOUND_PACKETS):
        ring = count % RINGS
        packet = peer(inbound[ring], inner[count % len(inner)], 2 + count // RINGS, rng.randbytes(16))
        jobs_of_ring[ring].append(lambda ring=ring, packet=packet: esp_job(env, ring, H.OP_ESP_IN, inbound[ring].index, packet))
    await measure(env, jobs_of_ring, "inbound")

    env.finish()
    failed = [(expected.ring, expected.index, record.status) for expected, record in env.scoreboard.results if record.status != H.ST_SUCCESS]
    assert not failed, f"{len(failed)} jobs without success: {failed[:8]}"
    assert outbound_gbps >= TARGET_GBPS, f"outbound {outbound_gbps:.2f} Gb/s below {TARGET_GBPS} Gb/s"
