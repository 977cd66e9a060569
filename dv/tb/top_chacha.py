"""ChaCha20-Poly1305 ESP (RFC 7634) through the whole block, alone and beside AES-GCM traffic."""

import struct

import cocotb
from cocotb.triggers import ClockCycles

from driver import inbound_packet, inner_packet, sa_fields
from model import crypto
from model.header import H
from top_esp import add_sas, bring_up
from top_perf import CLOCK_HZ
from top_replay import genuine, run

PACKET_BYTES = 1400
RATE_PACKETS = 128
RATE_RINGS = (0, 1, 2, 3)
REQUIRED_BITS_PER_10_CYCLES = 512


def chacha_sa(rng, index, **options):
    return sa_fields(rng, index, cipher=H.CIPHER_CHACHA, **options)


def expected_add(env):
    return H.ST_SUCCESS if env.model.chacha_enabled else H.ST_MALFORMED


def add_status_check(env, ring, sa_list):
    expected = expected_add(env)
    for fields in sa_list:
        assert env.sa_add(ring, fields).status == expected, fields.index


def sealed(fields, number, plaintext):
    """IPv4 tunnel packet around plaintext (trailer included) with a good ChaCha20-Poly1305 ICV."""
    low = number & 0xFFFFFFFF
    header = struct.pack("!II", fields.spi, low) + number.to_bytes(8, "big")
    aad = header[:8]
    if fields.esn:
        aad = header[:4] + (number >> 32).to_bytes(4, "big") + header[4:8]
    body = crypto.aead(fields.as_dict()).encrypt(fields.salt + number.to_bytes(8, "big"), plaintext, aad)
    outer = bytearray(fields.template[:20])
    outer[2:4] = (20 + len(header) + len(body)).to_bytes(2, "big")
    outer[9] = crypto.PROTO_ESP
    outer[10:12] = crypto.ipv4_checksum(outer).to_bytes(2, "big")
    return bytes(outer) + header + body


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def chacha_sa_add(dut):
    """ChaCha20-Poly1305 SAs need a 256-bit key, and the build without the lane refuses them."""
    env = await bring_up(dut, seed=61)
    rng = env.rng
    add_status_check(env, 0, [chacha_sa(rng, 700), chacha_sa(rng, 701, inbound=True, esn=True)])
    for key_bytes in (16, 24):
        short = chacha_sa(rng, 702 + key_bytes, key_bytes=key_bytes)
        assert env.sa_add(0, short).status == H.ST_MALFORMED, key_bytes
    await env.doorbell(0)
    await env.wait_done()

    # A job on a refused SA finds no valid record
    jobs = [env.esp_out(0, 700, inner_packet(rng, size)) for size in (40, 300, 1400)]
    await run(env)
    if not env.model.chacha_enabled:
        assert all(job.status != H.ST_SUCCESS for job in jobs)
    else:
        assert all(job.status == H.ST_SUCCESS for job in jobs)
    env.finish()


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def chacha_outbound_modes(dut):
    """Tunnel over IPv4 and IPv6 and transport, ESN on and off, lengths around each block edge."""
    env = await bring_up(dut, seed=62, rings=(0, 1))
    rng = env.rng
    sa_list = []
    index = 710
    for tunnel, outer_ipv6 in ((True, False), (True, True), (False, False)):
        for esn in (False, True):
            sa_list.append(chacha_sa(rng, index, tunnel=tunnel, outer_ipv6=outer_ipv6, esn=esn))
            index += 1
    add_status_check(env, 0, sa_list)
    await env.doorbell(0)
    await env.wait_done()

    sizes = [48, 63, 64, 65, 127, 128, 129, rng.randrange(130, 1500), PACKET_BYTES]
    jobs = []
    for count, fields in enumerate(sa_list):
        ring = count % 2
        for size in sizes:
            version = 6 if size % 2 else 4
            options = not fields.tunnel and version == 4 and size > 100
            jobs.append(env.esp_out(ring, fields.index, inner_packet(rng, size, version, options), slack=128))
        await env.doorbell(ring)
    await env.wait_done()
    if env.model.chacha_enabled:
        assert all(job.status == H.ST_SUCCESS for job in jobs)
    else:
        assert all(job.status != H.ST_SUCCESS for job in jobs)
    env.finish()


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def chacha_inbound_modes(dut):
    """Inbound tunnel and transport from scapy, then an ICV error, bad padding and a wrong SPI."""
    env = await bring_up(dut, seed=63, rings=(0, 2))
    rng = env.rng
    sa_list = [
        chacha_sa(rng, 720, inbound=True, tunnel=True),
        chacha_sa(rng, 721, inbound=True, tunnel=True, outer_ipv6=True),
        chacha_sa(rng, 722, inbound=True, tunnel=False),
    ]
    add_status_check(env, 0, sa_list)
    await env.doorbell(0)
    await env.wait_done()

    seq = 1
    good_jobs = []
    for fields in sa_list:
        for size, version in ((80, 4), (rng.randrange(81, 1500), 6), (PACKET_BYTES, 4)):
            inner = inner_packet(rng, size, version, options=not fields.tunnel and version == 4)
            good_jobs.append(env.esp_in(2, fields.index, inbound_packet(fields, inner, seq)))
            seq += 1
    await run(env, 2)

    tunnel_sa = sa_list[0]
    packet = bytearray(inbound_packet(tunnel_sa, inner_packet(rng, 300), 90))
    packet[-1 - rng.randrange(16)] ^= 0x04
    icv_job = env.esp_in(2, tunnel_sa.index, bytes(packet))
    packet = bytearray(inbound_packet(tunnel_sa, inner_packet(rng, 300), 91))
    packet[44] ^= 0x80
    body_job = env.esp_in(2, tunnel_sa.index, bytes(packet))
    padding_job = env.esp_in(2, tunnel_sa.index, sealed(tunnel_sa, 92, inner_packet(rng, 120) + bytes([9, 9, 2, 4])))
    spi_job = env.esp_in(2, tunnel_sa.index, inbound_packet(sa_list[2], inner_packet(rng, 100), 93))
    good_jobs.append(env.esp_in(2, tunnel_sa.index, inbound_packet(tunnel_sa, inner_packet(rng, 500), 94)))
    await run(env, 2)

    if env.model.chacha_enabled:
        assert icv_job.status == H.ST_ICV_MISMATCH
        assert body_job.status == H.ST_ICV_MISMATCH
        assert padding_job.status == H.ST_BAD_PADDING
        assert spi_job.status == H.ST_MALFORMED
        assert all(job.status == H.ST_SUCCESS for job in good_jobs)
    else:
        assert all(job.status != H.ST_SUCCESS for job in good_jobs)
    env.finish()


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def chacha_esn_rollover(dut):
    """Outbound numbers cross the low-word rollover, and inbound packets on both sides of it are
    judged in the window with the inferred high word in the AAD."""
    env = await bring_up(dut, seed=64)
    rng = env.rng
    start = 0xFFFF_FFFC
    outbound = chacha_sa(rng, 730, esn=True, seq=start)
    inbound = chacha_sa(rng, 731, inbound=True, esn=True, replay=True, seq=start + 2)
    add_status_check(env, 0, [outbound, inbound])
    await run(env)

    out_jobs = [env.esp_out(0, outbound.index, inner_packet(rng, rng.randrange(60, 400))) for _ in range(6)]
    await run(env)

    numbers = [start + 1, start + 3, start + 4, start + 6, start + 5, start + 9, start + 3]
    in_jobs = [env.esp_in(0, inbound.index, genuine(rng, inbound, number)) for number in numbers]
    await run(env)

    if env.model.chacha_enabled:
        assert all(job.status == H.ST_SUCCESS for job in out_jobs)
        assert in_jobs[-1].status == H.ST_REPLAY_REJECT
        assert all(job.status == H.ST_SUCCESS for job in in_jobs[1:-1])
    else:
        assert all(job.status != H.ST_SUCCESS for job in out_jobs + in_jobs)
    env.finish()


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def chacha_mixed_with_gcm(dut):
    """ChaCha20-Poly1305 on two rings and AES-GCM on two others, both directions, all at once."""
    env = await bring_up(dut, seed=65, rings=(0, 1, 2, 3))
    rng = env.rng
    gcm_out = sa_fields(rng, 740)
    gcm_in = sa_fields(rng, 741, inbound=True, tunnel=False)
    chacha_out = chacha_sa(rng, 742, esn=True)
    chacha_in = chacha_sa(rng, 743, inbound=True, replay=True)
    await add_sas(env, 0, [gcm_out, gcm_in])
    add_status_check(env, 0, [chacha_out, chacha_in])
    await run(env)

    gcm_jobs = []
    chacha_jobs = []
    for number in range(1, 25):
        size = rng.choice([64, rng.randrange(65, 1500), PACKET_BYTES])
        gcm_jobs.append(env.esp_out(0, gcm_out.index, inner_packet(rng, size), slack=128))
        gcm_jobs.append(env.esp_in(1, gcm_in.index, inbound_packet(gcm_in, inner_packet(rng, size), number)))
        chacha_jobs.append(env.esp_out(2, chacha_out.index, inner_packet(rng, size), slack=128))
        chacha_jobs.append(env.esp_in(3, chacha_in.index, genuine(rng, chacha_in, number, size)))
    for ring in (0, 1, 2, 3):
        await env.doorbell(ring)
    await env.wait_done()

    assert all(job.status == H.ST_SUCCESS for job in gcm_jobs)
    if env.model.chacha_enabled:
        assert all(job.status == H.ST_SUCCESS for job in chacha_jobs)
    else:
        assert all(job.status != H.ST_SUCCESS for job in chacha_jobs)
    env.finish()


@cocotb.test(timeout_time=12, timeout_unit="ms")
async def chacha_outbound_rate(dut):
    """Outbound ChaCha20-Poly1305 tunnel at 1,400 bytes on four rings, in bits per 10 cycles."""
    env = await bring_up(dut, seed=66, rings=RATE_RINGS)
    rng = env.rng
    sa_list = [chacha_sa(rng, 750 + ring) for ring in RATE_RINGS]
    add_status_check(env, 0, sa_list)
    await run(env)
    assert env.model.chacha_enabled, "the rate is a figure of the default build"

    # Warm the SA entries, then time the run from the first doorbell to the last record
    for fields in sa_list:
        env.esp_out(0, fields.index, inner_packet(rng, 64))
    await run(env)

    packets = [inner_packet(rng, PACKET_BYTES) for _ in range(8)]
    queues = {ring: [] for ring in RATE_RINGS}
    for count in range(RATE_PACKETS):
        queues[RATE_RINGS[count % len(RATE_RINGS)]].append(packets[count % len(packets)])
    start_log = len(env.memory.write_log)
    start = env.memory.cycle
    while any(queues.values()):
        for ring in RATE_RINGS:
            while queues[ring] and env.room(ring) > 0:
                env.esp_out(ring, sa_list[ring].index, queues[ring].pop(0), slack=64)
            await env.doorbell(ring)
        if any(queues.values()):
            await ClockCycles(dut.clk, 256)
    await env.wait_done(timeout_cycles=1_000_000)

    cq_writes = [
        cycle
        for cycle, address, _ in env.memory.write_log[start_log:]
        if any(ring.cq_base <= address < ring.cq_base + ring.cq_entries * 16 for ring in env.rings.values())
    ]
    cycles = max(cq_writes) - start
    rate = RATE_PACKETS * PACKET_BYTES * 8 * 10 / cycles
    dut._log.info(
        "ChaCha20-Poly1305 outbound, %d packets of %d bytes on %d rings: %d cycles, "
        "%.1f bits per 10 cycles (%.1f Gb/s at %.0f MHz)",
        RATE_PACKETS, PACKET_BYTES, len(RATE_RINGS), cycles, rate,
        rate / 10 * CLOCK_HZ / 1e9, CLOCK_HZ / 1e6,
    )
    assert env.scoreboard.statuses[H.ST_SUCCESS] == RATE_PACKETS + 2 * len(sa_list)
    assert rate >= REQUIRED_BITS_PER_10_CYCLES, f"{rate:.1f} bits per 10 cycles"
    env.finish()
