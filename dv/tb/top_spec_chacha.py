"""ChaCha20-Poly1305 ESP at the top level, written from the interface specification."""

import os

import cocotb
from cocotb.triggers import ClockCycles
from scapy.layers.inet import IP
from scapy.layers.inet6 import IPv6
from scapy.packet import Raw

from common import sim
from driver import inner_packet, sa_fields
from model import aead, crypto
from model.header import H
from top_esp import add_sas, bring_up
from top_replay import committed_window

# Payloads are random bytes under protocol 99 (any private encryption scheme). scapy dissects
# UDP or TCP payloads and fails on short ones, and 253 and 254 count as IPv6 extension headers,
# which transport input must not carry.
PROTO_RAW = 99
LENGTH_SWEEP = range(65)


def chacha_built():
    build = sim.TOP_BUILDS[os.environ.get("ARR_TOP_BUILD", "top")]
    return build.get("CHACHA_EN", 1) == 1


async def chacha_env(dut, seed, rings=(0,), **ring_options):
    env = await bring_up(dut, seed=seed, rings=rings, **ring_options)
    model = aead.ChaChaModel(env.memory.read, lane=chacha_built())
    model.sa_base = env.model.sa_base
    model.load_device_key(env.model.device_key)
    env.model = model
    env.scoreboard.model = model
    config = await env.regs.read(H.REG_CONFIG)
    assert bool(config & H.CONFIG_CHACHA_EN) == chacha_built(), f"CONFIG 0x{config:08x} in build {os.environ.get('ARR_TOP_BUILD')}"
    return env


def chacha_sa(rng, index, **options):
    return sa_fields(rng, index, key_bytes=aead.KEY_BYTES, cipher=aead.CIPHER_CHACHA, key_size=aead.KEY_SIZE, **options)


def ip_packet(rng, version, payload_length):
    """An IP packet with exactly payload_length bytes after its header."""
    if version == 4:
        header = IP(src="10.9.8.7", dst="10.6.5.4", proto=PROTO_RAW, id=rng.getrandbits(16), ttl=rng.randrange(1, 255))
    else:
        header = IPv6(src="2001:db8::7", dst="2001:db8::8", nh=PROTO_RAW, hlim=rng.randrange(1, 255))
    return bytes(header / Raw(rng.randbytes(payload_length))) if payload_length else bytes(header)


def peer(fields, packet, seq):
    """The packet as the peer sends it (for ChaCha SAs, our packet after scapy agreed with it)."""
    return crypto.encapsulate(fields.as_dict(), packet, seq)


def bad_padding(rng, fields, number, pad):
    """Transport IPv4 packet whose trailer ends in pad and a pad length of len(pad), sealed with a good ICV."""
    packet = ip_packet(rng, 4, 40 + len(pad) % 2)
    body = packet[20:] + pad + bytes([len(pad) if len(pad) > 1 else 200, PROTO_RAW])
    esp = aead.seal_plain(fields.as_dict(), body, number)
    return aead.outer_header(packet[:20], len(esp)) + esp


def expect_all(jobs, status=H.ST_SUCCESS):
    wrong = [(job.index, job.status, job.note) for job in jobs if job.status != status]
    assert not wrong, f"model expects other statuses than {status}: {wrong[:8]}"


async def run(env, rings, timeout_cycles=1_500_000):
    for number in rings:
        await env.doorbell(number)
    await env.wait_done(timeout_cycles=timeout_cycles)


# both directions over every short length and up to 1,500 bytes
def length_plan(rng):
    """(version, payload length) pairs: every length 0 to 64 on IPv4 and IPv6, then longer ones."""
    plan = [(4 if length % 2 else 6, length) for length in LENGTH_SWEEP]
    plan += [(rng.choice((4, 6)), rng.randrange(65, 1501)) for _ in range(12)]
    plan += [(4, 1500), (6, 1500)]
    return plan


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def outbound_lengths(dut):
    env = await chacha_env(dut, seed=301, rings=(0, 1, 2))
    rng = env.rng
    transport = chacha_sa(rng, 3001, tunnel=False)
    tunnel_v4 = chacha_sa(rng, 3002, tunnel=True, esn=True)
    tunnel_v6 = chacha_sa(rng, 3003, tunnel=True, outer_ipv6=True)
    await add_sas(env, 0, [transport, tunnel_v4, tunnel_v6])

    jobs = []
    for ring, fields in enumerate((transport, tunnel_v4, tunnel_v6)):
        for version, length in length_plan(rng):
            jobs.append(env.esp_out(ring, fields.index, ip_packet(rng, version, length), slack=128))
    expect_all(jobs)
    await run(env, (0, 1, 2))
    env.finish()


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def inbound_lengths(dut):
    env = await chacha_env(dut, seed=302, rings=(0, 1, 2))
    rng = env.rng
    transport = chacha_sa(rng, 3011, inbound=True, tunnel=False, replay=True)
    tunnel_v4 = chacha_sa(rng, 3012, inbound=True, tunnel=True, esn=True, replay=True)
    tunnel_v6 = chacha_sa(rng, 3013, inbound=True, tunnel=True, outer_ipv6=True, replay=True)
    await add_sas(env, 0, [transport, tunnel_v4, tunnel_v6])

    jobs = []
    for ring, fields in enumerate((transport, tunnel_v4, tunnel_v6)):
        for seq, (version, length) in enumerate(length_plan(rng), start=1):
            jobs.append(env.esp_in(ring, fields.index, peer(fields, ip_packet(rng, version, length), seq)))
    expect_all(jobs)
    await run(env, (0, 1, 2))
    env.finish()


# sequence numbers across the low word
@cocotb.test(timeout_time=20, timeout_unit="ms")
async def esn_rollover(dut):
    env = await chacha_env(dut, seed=303, rings=(0, 1))
    rng = env.rng
    edge = 2**32
    outbound_esn = chacha_sa(rng, 3021, esn=True, seq=edge - 3)
    outbound_plain = chacha_sa(rng, 3022, esn=False, seq=edge - 3)
    inbound_esn = chacha_sa(rng, 3023, inbound=True, esn=True, replay=True, seq=edge - 2)
    await add_sas(env, 0, [outbound_esn, outbound_plain, inbound_esn])

    esn_jobs = [env.esp_out(0, 3021, inner_packet(rng, rng.randrange(60, 600)), slack=128) for _ in range(6)]
    assert [job.seq for job in esn_jobs] == [edge - 2, edge - 1, edge, edge + 1, edge + 2, edge + 3]
    plain_jobs = [env.esp_out(0, 3022, inner_packet(rng, 200), slack=128) for _ in range(4)]
    assert [job.status for job in plain_jobs] == [H.ST_SUCCESS] * 2 + [H.ST_SEQ_EXHAUSTED] * 2

    # 2^32 - 1,100 is more than 1,023 below the new top, so it lands in high word 1
    # and its genuine ICV (high word 0) fails
    numbers = [edge - 5, edge + 1, edge - 1, edge, edge - 5, edge + 1, edge - 1100, edge - 900]
    wanted = [0, 0, 0, 0, H.ST_REPLAY_REJECT, H.ST_REPLAY_REJECT, H.ST_ICV_MISMATCH, 0]
    inbound_jobs = [env.esp_in(1, 3023, peer(inbound_esn, inner_packet(rng, 150), number)) for number in numbers]
    assert [job.status for job in inbound_jobs] == wanted
    await run(env, (0, 1))
    await committed_window(env, 1, inbound_esn)
    env.finish()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def scatter_gather(dut):
    env = await chacha_env(dut, seed=304, rings=(0, 1))
    rng = env.rng
    outbound = chacha_sa(rng, 3031, tunnel=True)
    inbound = chacha_sa(rng, 3032, inbound=True, tunnel=False, replay=True)
    await add_sas(env, 0, [outbound, inbound])

    jobs = []
    for seq, pieces in enumerate((1, 2, 3, 4, 7, 11, 16), start=1):
        length = rng.randrange(100, 1501)
        jobs.append(env.esp_out(0, 3031, ip_packet(rng, 4, length), src_pieces=pieces, dst_pieces=17 - pieces, slack=128))
        packet = peer(inbound, ip_packet(rng, 6, length), seq)
        jobs.append(env.esp_in(1, 3032, packet, src_pieces=17 - pieces, dst_pieces=pieces))
    for seq, length in enumerate((0, 1, 15, 16, 17, 63, 64), start=100):
        jobs.append(env.esp_out(0, 3031, ip_packet(rng, 6, length), src_pieces=2, dst_pieces=16, slack=128))
        jobs.append(env.esp_in(1, 3032, peer(inbound, ip_packet(rng, 4, length), seq), src_pieces=3, dst_pieces=2))
    expect_all(jobs)
    await run(env, (0, 1))
    env.finish()


# inbound failures that must leave the window alone
@cocotb.test(timeout_time=20, timeout_unit="ms")
async def icv_error_in_each_byte(dut):
    env = await chacha_env(dut, seed=305, rings=(0, 1))
    rng = env.rng
    fields = chacha_sa(rng, 3041, inbound=True, tunnel=True, esn=True, replay=True)
    await add_sas(env, 0, [fields])

    for position in range(crypto.ICV_BYTES):
        number = 10 + position
        packet = bytearray(peer(fields, inner_packet(rng, rng.randrange(40, 400)), number))
        packet[len(packet) - crypto.ICV_BYTES + position] ^= 1 << rng.randrange(8)
        forged = env.esp_in(1, 3041, bytes(packet))
        assert forged.status == H.ST_ICV_MISMATCH, position
    await run(env, (1,))

    # the same numbers then arrive genuine, so none of them may have been marked
    genuine = [env.esp_in(1, 3041, peer(fields, inner_packet(rng, 200), 10 + position)) for position in range(crypto.ICV_BYTES)]
    expect_all(genuine)
    body = bytearray(peer(fields, inner_packet(rng, 300), 40))
    body[60] ^= 0x80
    assert env.esp_in(1, 3041, bytes(body)).status == H.ST_ICV_MISMATCH
    await run(env, (1,))
    await committed_window(env, 1, fields)
    env.finish()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def replay_window(dut):
    env = await chacha_env(dut, seed=306, rings=(0, 1))
    rng = env.rng
    fields = chacha_sa(rng, 3051, inbound=True, tunnel=False, replay=True)
    await add_sas(env, 0, [fields])

    numbers = [1200, 177, 176, 1200, 1100, 1100, 2000, 977, 976, 1999, 2001, 1500]
    wanted = [0, 0, H.ST_REPLAY_REJECT, H.ST_REPLAY_REJECT, 0, H.ST_REPLAY_REJECT, 0, 0, H.ST_REPLAY_REJECT, 0, 0, 0]
    jobs = [env.esp_in(1, 3051, peer(fields, ip_packet(rng, 4, rng.randrange(0, 300)), number)) for number in numbers]
    assert [job.status for job in jobs] == wanted

    # good ICV over a bad trailer, then the genuine packet with the same number
    padded = [env.esp_in(1, 3051, bad_padding(rng, fields, number, pad)) for number, pad in ((2500, b"\x01\x03"), (2501, b"\x07"))]
    padded.append(env.esp_in(1, 3051, peer(fields, ip_packet(rng, 4, 100), 2500)))
    assert [job.status for job in padded] == [H.ST_BAD_PADDING, H.ST_BAD_PADDING, H.ST_SUCCESS]
    await run(env, (1,))
    await committed_window(env, 1, fields)
    env.finish()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def lifetimes(dut):
    env = await chacha_env(dut, seed=307, rings=(0, 1))
    rng = env.rng
    by_packets = chacha_sa(rng, 3061, soft_packets=3, hard_packets=5)
    by_bytes = chacha_sa(rng, 3062, soft_bytes=1000, hard_bytes=2000)
    inbound = chacha_sa(rng, 3063, inbound=True, replay=True, soft_packets=2, hard_packets=4)
    await add_sas(env, 0, [by_packets, by_bytes, inbound])

    packet_jobs = [env.esp_out(0, 3061, inner_packet(rng, 100)) for _ in range(7)]
    byte_jobs = [env.esp_out(0, 3062, inner_packet(rng, 400), slack=128) for _ in range(6)]
    inbound_jobs = [env.esp_in(1, 3063, peer(inbound, inner_packet(rng, 120), number)) for number in range(1, 7)]
    assert [job.status for job in packet_jobs] == [0] * 5 + [H.ST_LIFETIME_EXPIRED] * 2
    assert [job.status for job in byte_jobs] == [0] * 5 + [H.ST_LIFETIME_EXPIRED]
    assert [job.status for job in inbound_jobs] == [0] * 4 + [H.ST_LIFETIME_EXPIRED] * 2
    await run(env, (0, 1))
    await ClockCycles(dut.clk, 200)

    seen = sorted(int.from_bytes(data, "little") for _, data in env.sa_interrupts)
    wanted = sorted(0x5A00_0000 | index for index in env.model.sa_irq_expected)
    assert wanted and seen == wanted, f"SA interrupts {[hex(value) for value in seen]}, expected {[hex(value) for value in wanted]}"
    env.finish()


# ChaCha and GCM side by side, or ChaCha refused where the lane is left out
@cocotb.test(timeout_time=30, timeout_unit="ms")
async def chacha_and_gcm_rings(dut):
    rings = (0, 1, 2, 3)
    env = await chacha_env(dut, seed=308, rings=rings)
    rng = env.rng
    chacha_out = chacha_sa(rng, 3071, tunnel=True, esn=True)
    chacha_in = chacha_sa(rng, 3072, inbound=True, tunnel=True, replay=True)
    gcm_out = sa_fields(rng, 3073, tunnel=True, esn=True)
    gcm_in = sa_fields(rng, 3074, inbound=True, tunnel=True, replay=True)
    added = [env.sa_add(0, fields) for fields in (chacha_out, chacha_in, gcm_out, gcm_in)]
    await run(env, (0,))
    refusal = H.ST_SUCCESS if chacha_built() else H.ST_MALFORMED
    assert [job.status for job in added] == [refusal, refusal, H.ST_SUCCESS, H.ST_SUCCESS]

    chacha_jobs, gcm_jobs = [], []
    for seq in range(1, 25):
        size = rng.choice((rng.randrange(40, 200), rng.randrange(200, 1501)))
        chacha_jobs.append(env.esp_out(0, 3071, inner_packet(rng, size), slack=128))
        chacha_jobs.append(env.esp_in(2, 3072, peer(chacha_in, inner_packet(rng, size), seq)))
        gcm_jobs.append(env.esp_out(1, 3073, inner_packet(rng, size), slack=128))
        inner = inner_packet(rng, size)
        gcm_jobs.append(env.esp_in(3, 3074, crypto.encapsulate(gcm_in.as_dict(), inner, seq)))
    expect_all(chacha_jobs, refusal)
    expect_all(gcm_jobs)
    await run(env, rings)
    assert env.scoreboard.statuses[H.ST_SUCCESS] == 2 + len(gcm_jobs) + (len(chacha_jobs) + 2 if chacha_built() else 0)
    env.finish()


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def refused_sas_in_runs(dut):
    env = await chacha_env(dut, seed=309, rings=(0, 1))
    rng = env.rng
    sa_list = [chacha_sa(rng, 3081 + offset, tunnel=True) for offset in range(10)]
    added = [env.sa_add(0, fields) for fields in sa_list]
    await run(env, (0,))
    refusal = H.ST_SUCCESS if chacha_built() else H.ST_MALFORMED
    assert [job.status for job in added] == [refusal] * len(sa_list)

    # each SA three times in a row, so that later jobs of an SA meet its earlier ones in the lookup
    jobs = [env.esp_out(1, fields.index, ip_packet(rng, 4, 100), slack=128) for fields in sa_list for _ in range(3)]
    expect_all(jobs, refusal)
    await run(env, (1,))
    env.finish()
