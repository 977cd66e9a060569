"""Inbound AES-256-GCM tunnel throughput over 64 rings with bus errors and ICV failures."""

import cocotb
from cocotb.triggers import ClockCycles

from axi_mem import DECERR, SLVERR
from driver import Env, inner_packet
from model import crypto, layouts
from model.header import H
from top_esp import add_sas
from top_replay import forged, inbound_sa

CLOCK_HZ = 480e6
TARGET_GBPS = 95.0
PACKET_BYTES = 1400
RINGS = 64
PACKETS_PER_RING = 32
ICV_FAILURE_RATE = 0.01
JOBS_PER_BUS_ERROR = 500
ERROR_KINDS = ("payload read", "header read", "output write", "last write beat")


def post_inbound(env, ring, fields, packet, error=None):
    """Post one esp_in, with the named bus error injected into its buffers first."""
    source, _ = env.place(packet)
    capacity = len(packet) + 64
    output, _ = env.reserve(capacity, tag=f"dst{env.epoch}")
    if error == "payload read":
        env.memory.inject_error(source + 256, source + len(packet), SLVERR, "read")
        env.model.add_bus_error(source + 256, source + len(packet))
    elif error == "header read":
        env.memory.inject_error(source, source + 32, DECERR, "read")
        env.model.add_bus_error(source, source + 32)
    elif error == "output write":
        env.memory.inject_error(output, output + capacity, DECERR, "write")
        env.model.add_bus_error(output, output + capacity)
    elif error == "last write beat":
        last = output + PACKET_BYTES - 1
        env.memory.inject_error(last, last + 1, SLVERR, "write", beat="last", count=1)
        env.model.add_bus_error(last, last + 1)
    desc = layouts.esp_descriptor(H.OP_ESP_IN, env.next_cookie(), fields.index, len(packet), source, output, capacity)
    return env.post(ring, desc)


@cocotb.test(timeout_time=12, timeout_unit="ms")
async def target4_inbound_gcm(dut):
    env = Env(dut, seed=64, latency=200, ready_drop=0.10)
    env.poll_cycles = 256
    await env.start()
    await env.configure()
    rng = env.rng
    for number in range(RINGS):
        await env.setup_ring(number, size_log2=8, cq_log2=8, weight=1)
    env.start_collector()

    sa_list = [inbound_sa(rng, 3200 + k, esn=k % 2 == 1, top=(k % 4) * 2**32 + 1000 if k % 2 else 1000 + k,
                          key_bytes=32) for k in range(RINGS)]
    await add_sas(env, 0, sa_list[:32])
    await add_sas(env, 0, sa_list[32:])

    # warm the SA working set
    for number, fields in enumerate(sa_list):
        env.esp_in(number, fields.index, crypto.encapsulate(fields.as_dict(), inner_packet(rng, 64), fields.seq + 1))
        await env.doorbell(number)
    await env.wait_done()
    await ClockCycles(dut.clk, 100)

    # Numbers rise with neighbours swapped now and then, 1% of packets are forgeries, and
    # bus errors sit on genuine packets spread over the run.
    inner = [inner_packet(rng, PACKET_BYTES) for _ in range(8)]
    total = RINGS * PACKETS_PER_RING
    error_slots = {JOBS_PER_BUS_ERROR // 2 + JOBS_PER_BUS_ERROR * k: ERROR_KINDS[k % len(ERROR_KINDS)]
                   for k in range(total // JOBS_PER_BUS_ERROR)}
    jobs = []
    errors = []
    for count in range(PACKETS_PER_RING):
        for number, fields in enumerate(sa_list):
            sequence = fields.seq + 2 + count
            if count % 2 == 0 and rng.random() < 0.25:
                sequence += 1
            elif count % 2 == 1 and jobs[-RINGS].replay_job.low == (sequence & 0xFFFFFFFF):
                sequence -= 1
            slot = len(jobs)
            if slot in error_slots:
                packet = crypto.encapsulate(fields.as_dict(), inner[count % len(inner)], sequence)
                job = post_inbound(env, number, fields, packet, error_slots[slot])
                errors.append(job)
            elif rng.random() < ICV_FAILURE_RATE:
                job = post_inbound(env, number, fields, forged(rng, fields, sequence, size=PACKET_BYTES))
            else:
                packet = crypto.encapsulate(fields.as_dict(), inner[count % len(inner)], sequence)
                job = post_inbound(env, number, fields, packet)
            jobs.append(job)
    assert all(job.status == H.ST_BUS_ERROR and not job.candidates for job in errors), [job.status for job in errors]

    start_log = len(env.memory.write_log)
    start = env.memory.cycle
    for number in range(RINGS):
        await env.doorbell(number)
    await env.wait_done(timeout_cycles=3_000_000)
    cq_writes = [
        cycle
        for cycle, address, _ in env.memory.write_log[start_log:]
        if any(ring.cq_base <= address < ring.cq_base + ring.cq_entries * 16 for ring in env.rings.values())
    ]
    cycles = max(cq_writes) - start
    seconds = cycles / CLOCK_HZ
    gbps = total * PACKET_BYTES * 8 / seconds / 1e9
    esp_gbps = sum(len(job.replay_job.packet) for job in jobs) * 8 / seconds / 1e9
    counts = {name: env.scoreboard.statuses[code] for name, code in
              (("success", H.ST_SUCCESS), ("icv", H.ST_ICV_MISMATCH), ("bus", H.ST_BUS_ERROR))}
    message = (f"PERF target4 payload_gbps={gbps:.2f} esp_gbps={esp_gbps:.2f} cycles={cycles} jobs={total} "
               f"bus_errors={len(errors)} statuses={counts}")
    env.dut._log.info(message)
    print(message)
    env.finish()
    assert gbps >= TARGET_GBPS, f"inbound {gbps:.2f} Gb/s below {TARGET_GBPS} Gb/s"
