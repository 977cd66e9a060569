"""AES-CBC and AES-CTR ESP with HMAC at the top level, written from the interface specification."""

import random
import struct

import cocotb
from cocotb.triggers import ClockCycles
from scapy.layers.inet import IP, IPOption_NOP
from scapy.layers.inet6 import IPv6
from scapy.packet import Raw

from driver import inner_packet, sa_fields
from model import crypto, drbg_iv, hmac_spec, layouts
from model.drbg import CtrDrbg
from model.header import H
from model.model import gather
from top_corners import same_set
from top_drbg import Entropy, drbg_command, drbg_idle, healthy_stream, instantiate
from top_replay import committed_window
from top_spec_reset import destination, in_flight, untouched
from top_spec_hmac import PROTO_RAW, expect_all, hmac_env, hmac_sa, peer, run

CBC = hmac_spec.CIPHER_CBC
CTR = hmac_spec.CIPHER_CTR
AUTHS = sorted(hmac_spec.AUTHS)
KEY_SIZES = (16, 24, 32)
ALGORITHMS = [(cipher, key_bytes, auth) for cipher in (CBC, CTR) for key_bytes in KEY_SIZES for auth in AUTHS]
OUT = H.OP_ESP_OUT
IN = H.OP_ESP_IN
SUCCESS, ICV, REPLAY, PADDING = H.ST_SUCCESS, H.ST_ICV_MISMATCH, H.ST_REPLAY_REJECT, H.ST_BAD_PADDING
CLOCK_HZ = 480e6
PACKET_BYTES = 1400
# RFC 2404 and RFC 4868 truncations
ICV_BYTES = {1: 12, 2: 16, 3: 24, 4: 32}


# SA records
def install(env, fields):
    """Write the sealed table record that a completed sa_add would leave.

    sa_add of every pair is covered by top_hmac, so the sweeps save its time here."""
    material = hmac_spec.staged_material(fields.cipher, fields.key, fields.auth_key)
    fields.blob = crypto.seal_key(env.device_key, fields.index, hmac_spec.sealed_material(fields.auth, material))
    fields.blob_format = H.BLOB_SEALED
    fields.blob_length = None
    env.memory.write(env.model.sa_base + layouts.SA_BYTES * fields.index, layouts.sa_record(fields))
    env.model.install(fields)
    return fields


def start_number(rng, esn, rollover=False):
    """The SA's seq field: the last number given out, or the window top."""
    if not esn:
        return rng.randrange(0, 5000)
    high = rng.randrange(1, 2**32 - 1)
    low = 2**32 - 2 if rollover else rng.randrange(2000, 2**31)
    return high << 32 | low


# packets and buffers
def ip_packet(rng, version, payload_length, options=False):
    if version == 4:
        header = IP(src="10.7.7.1", dst="10.7.7.2", proto=PROTO_RAW, id=rng.getrandbits(16), ttl=rng.randrange(1, 256))
        if options:
            header.options = [IPOption_NOP()] * (4 * rng.randrange(1, 11))
    else:
        header = IPv6(src="2001:db8::a", dst="2001:db8::b", nh=PROTO_RAW, hlim=rng.randrange(1, 256))
    return bytes(header / Raw(rng.randbytes(payload_length))) if payload_length else bytes(header)


def odd_offset(rng):
    return 1 + 2 * rng.randrange(16)


def spread(rng, length, pieces):
    pieces = max(1, min(pieces, length))
    points = sorted(rng.sample(range(1, length), pieces - 1)) if pieces > 1 else []
    bounds = [0] + points + [length]
    return [end - start for start, end in zip(bounds, bounds[1:])]


def place(env, data, pieces):
    """data at odd byte addresses, flat (one piece) or over an SG list; (address, count, spans)."""
    rng = env.rng
    if pieces == 1:
        address = env.buffers.take(len(data) + 64, offset=odd_offset(rng))
        env.memory.write(address, data)
        return address, 0, [(address, len(data))]
    entries = []
    spans = []
    position = 0
    for size in spread(rng, len(data), pieces):
        address = env.buffers.take(size + 64, offset=odd_offset(rng))
        env.memory.write(address, data[position : position + size])
        entries.append(layouts.sg_entry(address, size))
        spans.append((address, size))
        position += size
    # an empty entry, which the block must skip
    if 2 < len(entries) < 16 and rng.random() < 0.3:
        entries.insert(rng.randrange(1, len(entries)), layouts.sg_entry(odd_offset(rng), 0))
    table = env.buffers.take(16 * len(entries), align=16)
    env.memory.write(table, b"".join(entries))
    return table, len(entries), spans


def reserve(env, capacity, pieces):
    rng = env.rng
    tag = f"dst{env.epoch}"
    sizes = spread(rng, capacity, pieces)
    spans = []
    for size in sizes:
        address = env.buffers.take(size + 64, offset=odd_offset(rng))
        env.memory.zero(address, size)
        env.memory.allow_writes(address, size, tag)
        spans.append((address, size))
    if pieces == 1:
        return spans[0][0], 0
    table = env.buffers.take(16 * len(spans), align=16)
    env.memory.write(table, b"".join(layouts.sg_entry(address, size) for address, size in spans))
    return table, len(spans)


def job(env, ring, opcode, sa_index, packet, iv=bytes(16), src_pieces=1, dst_pieces=1, slack=128, flags=0):
    src, src_sg, spans = place(env, packet, src_pieces)
    capacity = len(packet) + slack
    dst, dst_sg = reserve(env, capacity, dst_pieces)
    desc = layouts.esp_descriptor(opcode, env.next_cookie(), sa_index, len(packet), src, dst, capacity, src_sg, dst_sg,
                                  flags=flags, iv=iv)
    expected = env.post(ring, desc)
    expected.src_spans = spans
    return expected


def pieces(rng):
    return rng.choice((1, 1, 2, 3, 7, 16))


def every_algorithm(env, first_index, inbound=False):
    """Each cipher, key size and HMAC in tunnel and transport mode, with ESN on in one of
    the two and some ESN SAs about to pass a low-word rollover."""
    rng = env.rng
    sa_list = []
    for position, (cipher, key_bytes, auth) in enumerate(ALGORITHMS):
        for tunnel in (True, False):
            esn = (position + tunnel) % 2 == 1
            fields = hmac_sa(rng, first_index + len(sa_list), cipher, auth, key_bytes=key_bytes, tunnel=tunnel,
                             outer_ipv6=tunnel and rng.random() < 0.5, esn=esn, inbound=inbound, replay=inbound)
            fields.seq = start_number(rng, esn, rollover=esn and position % 3 == 0)
            sa_list.append(install(env, fields))
    return sa_list


def payload_lengths(rng, position):
    first = 0 if position % 8 == 0 else rng.randrange(0, 1501)
    return first, rng.randrange(0, 1501)


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def outbound_every_algorithm(dut):
    env = await hmac_env(dut, seed=801, rings=(0, 1))
    rng = env.rng
    sa_list = every_algorithm(env, 8001)

    jobs = []
    for position, fields in enumerate(sa_list):
        for length in payload_lengths(rng, position):
            version = rng.choice((4, 6))
            packet = ip_packet(rng, version, length, options=version == 4 and rng.random() < 0.3)
            jobs.append(job(env, position % 2, OUT, fields.index, packet, iv=rng.randbytes(16),
                            src_pieces=pieces(rng), dst_pieces=pieces(rng)))
    expect_all(jobs)
    await run(env, (0, 1))
    env.finish()


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def inbound_every_algorithm(dut):
    env = await hmac_env(dut, seed=802, rings=(0, 1))
    rng = env.rng
    sa_list = every_algorithm(env, 8101, inbound=True)

    jobs = []
    for position, fields in enumerate(sa_list):
        numbers = [fields.seq + 1, fields.seq + 2]
        # a number below the top that the fresh window has not seen
        if fields.seq >= 5:
            numbers.append(fields.seq - rng.randrange(1, min(fields.seq, 1000)))
        for number, length in zip(numbers, payload_lengths(rng, position) + (rng.randrange(0, 200),)):
            version = rng.choice((4, 6))
            packet = ip_packet(rng, version, length, options=version == 4 and rng.random() < 0.3)
            iv = rng.randbytes(16) if fields.cipher == CBC else None
            jobs.append(job(env, position % 2, IN, fields.index, peer(fields, packet, number, iv),
                            src_pieces=pieces(rng), dst_pieces=pieces(rng)))
    expect_all(jobs)
    await run(env, (0, 1))
    env.finish()


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def icv_errors_and_truncation(dut):
    """A one-bit error in every ICV byte, the whole digest or a short ICV in place of the
    truncated one, then the genuine packets of the same numbers, which must all pass because
    no failure moved the window. Outbound CTR packets show each truncation, and the CBC ones
    are in the outbound sweep."""
    env = await hmac_env(dut, seed=803, rings=(0, 1))
    rng = env.rng
    # CTR for the two HMACs whose whole digest would leave a CBC body off the block size
    layout = {1: (CTR, 16), 2: (CBC, 24), 3: (CTR, 32), 4: (CBC, 32)}
    inbound = []
    outbound = []
    for auth, (cipher, key_bytes) in layout.items():
        esn = auth % 2 == 0
        inbound.append(install(env, hmac_sa(rng, 8300 + auth, cipher, auth, key_bytes=key_bytes, inbound=True, replay=True,
                                            esn=esn, seq=start_number(rng, esn))))
        outbound.append(install(env, hmac_sa(rng, 8310 + auth, CTR, auth, key_bytes=key_bytes, esn=esn,
                                             tunnel=auth != 3, seq=start_number(rng, esn))))

    forged = []
    genuine = []
    for fields in inbound:
        sa = fields.as_dict()
        icv = hmac_spec.icv_bytes(sa)
        iv = (lambda: rng.randbytes(16)) if fields.cipher == CBC else (lambda: None)
        # Each ICV byte with one bit flipped, then the whole digest, then (CTR only, so that
        # the CBC body stays whole blocks) an ICV 4 bytes short
        damage = list(range(icv)) + ["whole"] + (["short"] if fields.cipher == CTR else [])
        for offset, what in enumerate(damage):
            number = fields.seq + 1 + offset
            packet = peer(fields, inner_packet(rng, rng.randrange(40, 200)), number, iv())
            genuine.append((fields, packet))
            digest = hmac_spec.full_digest(sa, packet, number)
            if what == "whole":
                damaged = hmac_spec.with_icv(sa, packet, digest)
            elif what == "short":
                damaged = hmac_spec.with_icv(sa, packet, digest[: icv - 4])
            else:
                damaged = bytearray(packet)
                damaged[len(packet) - icv + what] ^= 1 << rng.randrange(8)
                damaged = bytes(damaged)
            forged.append(job(env, 1, IN, fields.index, damaged, src_pieces=rng.choice((1, 2))))
    expect_all(forged, ICV)
    genuine_jobs = [job(env, 1, IN, fields.index, packet) for fields, packet in genuine]
    expect_all(genuine_jobs)

    sent = []
    for fields in outbound:
        for length in (0, rng.randrange(1, 1501)):
            sent.append(job(env, 0, OUT, fields.index, ip_packet(rng, 4, length), iv=rng.randbytes(16)))
    expect_all(sent)
    # an empty IPv4 packet: 20 bytes of ESP payload in tunnel mode and none in transport mode
    for expected, fields in zip(sent[::2], outbound):
        payload = 20 if fields.tunnel else 0
        block = 16 if fields.cipher == CBC else 4
        padded = (payload + 2 + block - 1) // block * block
        wanted = 20 + 8 + {CBC: 16, CTR: 8}[fields.cipher] + padded + ICV_BYTES[fields.auth]
        assert expected.out_len == wanted, (fields.auth, expected.out_len, wanted)
    await run(env, (0, 1))
    env.finish()


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def cbc_bad_padding(dut):
    """Pad bytes out of sequence and pad lengths past the payload fail with bad padding and
    leave the window, and the longest legal padding (255 bytes) passes. CBC ciphertext that
    is not whole blocks is malformed."""
    env = await hmac_env(dut, seed=804, rings=(0, 1))
    rng = env.rng
    sa_list = [
        install(env, hmac_sa(rng, 8401, CBC, 1, key_bytes=16, inbound=True, replay=True)),
        install(env, hmac_sa(rng, 8402, CBC, 2, key_bytes=24, inbound=True, replay=True, esn=True, seq=start_number(rng, True))),
        install(env, hmac_sa(rng, 8403, CBC, 4, key_bytes=32, inbound=True, replay=True, outer_ipv6=True)),
        install(env, hmac_sa(rng, 8404, CTR, 3, key_bytes=32, inbound=True, replay=True, esn=True, seq=start_number(rng, True))),
    ]

    jobs = []
    later = []
    for position, fields in enumerate(sa_list):
        ring = position % 2
        sa = fields.as_dict()
        align = hmac_spec.ALIGNMENT[fields.cipher]
        iv = (lambda: rng.randbytes(16)) if fields.cipher == CBC else (lambda: None)
        number = fields.seq + 1
        cases = []

        # a pad byte out of sequence, first, middle or last
        for where in (0, None, -1):
            inner = inner_packet(rng, rng.randrange(60, 400))
            pad_length = -(len(inner) + 2) % align + align
            pad = bytearray(range(1, pad_length + 1))
            spot = rng.randrange(1, pad_length - 1) if where is None else where
            pad[spot] ^= rng.choice((0x80, 0x01, 0x10))
            cases.append((inner, bytes(pad) + bytes([pad_length, 4]), PADDING))

        # pad length one past the payload, and far past it
        inner = inner_packet(rng, rng.randrange(60, 200))
        pad_length = -(len(inner) + 2) % align + align
        cases.append((inner, bytes(range(1, pad_length + 1)) + bytes([len(inner) + pad_length + 1, 4]), PADDING))
        cases.append((inner, bytes(range(1, pad_length + 1)) + bytes([255, 4]), PADDING))

        # 255 pad bytes in order
        inner = inner_packet(rng, 64 + (-(64 + 257) % align))
        cases.append((inner, bytes(range(1, 256)) + bytes([255, 4]), SUCCESS))

        for inner, tail, status in cases:
            packet = hmac_spec.tunnel_packet_with_trailer(sa, inner, tail, number, iv())
            expected = job(env, ring, IN, fields.index, packet)
            assert expected.status == status, (fields.index, status, expected.status, expected.note)
            jobs.append(expected)
            if status != SUCCESS:
                later.append((ring, fields, inner, number))
            number += 1

    # CBC ciphertext that is not whole blocks, under a good ICV, is malformed and takes no number
    for position, fields in enumerate(sa_list):
        if fields.cipher != CBC:
            continue
        number = fields.seq + 100
        for change in (5, -4, 1):
            inner = inner_packet(rng, rng.randrange(60, 300))
            packet = hmac_spec.cbc_off_blocks(fields.as_dict(), inner, number, rng.randbytes(16), change)
            expected = job(env, position % 2, IN, fields.index, packet)
            assert expected.status == H.ST_MALFORMED, (fields.index, change, expected.status)
            jobs.append(expected)
        later.append((position % 2, fields, inner, number))

    # the genuine packets of the refused numbers
    for ring, fields, inner, number in later:
        jobs.append(job(env, ring, IN, fields.index, peer(fields, inner, number, rng.randbytes(16) if fields.cipher == CBC else None)))
    await run(env, (0, 1))
    for expected in jobs[-len(later):]:
        assert expected.status == SUCCESS, expected.note
    env.finish()


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def replay_window_esn(dut):
    """Scripted numbers through the commit with ESN off (CTR) and on (CBC): the window edge,
    copies, jumps, an ICV failure far ahead that must not move the window, a low-word
    rollover, a wrong high word and a genuine packet that ESN inference places a round ahead."""
    env = await hmac_env(dut, seed=805, rings=(0, 1))
    rng = env.rng
    plain = install(env, hmac_sa(rng, 8501, CTR, 1, key_bytes=16, inbound=True, replay=True))
    extended = install(env, hmac_sa(rng, 8502, CBC, 4, key_bytes=32, inbound=True, replay=True, esn=True,
                                    seq=3 << 32 | (2**32 - 3)))

    def send(ring, fields, number, forge=False, high=None):
        """A genuine (or ICV-damaged) packet of number, sealed with the high word high if given."""
        sealed_number = number if high is None else (high << 32 | number & 0xFFFFFFFF)
        iv = rng.randbytes(16) if fields.cipher == CBC else None
        packet = bytearray(peer(fields, inner_packet(rng, rng.randrange(40, 300)), sealed_number, iv))
        if forge:
            packet[-1 - rng.randrange(hmac_spec.AUTHS[fields.auth][2])] ^= 0x04
        return job(env, ring, IN, fields.index, bytes(packet), src_pieces=rng.choice((1, 3)))

    script = [
        (1, {}, SUCCESS), (2, {}, SUCCESS), (3, {}, SUCCESS), (2, {}, REPLAY), (1500, {}, SUCCESS), (477, {}, SUCCESS),
        (476, {}, REPLAY), (1500, {}, REPLAY), (5000, {"forge": True}, ICV), (2600, {}, SUCCESS), (5000, {}, SUCCESS),
        (3977, {}, SUCCESS), (3976, {}, REPLAY), (2600, {}, REPLAY),
    ]
    top = 3 << 32 | (2**32 - 3)
    wrapped = 4 << 32
    script_esn = [
        (top + 1, {}, SUCCESS), (wrapped, {}, SUCCESS), (wrapped + 1, {}, SUCCESS), (top - 500, {}, SUCCESS),
        (wrapped + 1, {}, REPLAY), (wrapped + 700, {"forge": True}, ICV), (wrapped + 100, {}, SUCCESS),
        (wrapped + 700, {}, SUCCESS), (wrapped + 800, {"high": 5}, ICV), (wrapped + 800, {}, SUCCESS),
        (top - 2000, {}, ICV), (wrapped + 800 - 1023, {}, SUCCESS), (wrapped, {}, REPLAY),
    ]
    jobs = []
    for ring, fields, steps in ((0, plain, script), (1, extended, script_esn)):
        for number, options, status in steps:
            expected = send(ring, fields, number, **options)
            assert expected.status == status, (fields.index, hex(number), status, expected.status)
            jobs.append(expected)
    await run(env, (0, 1))
    env.scoreboard.assert_clean()

    assert await committed_window(env, 0, plain) == 5000
    assert await committed_window(env, 1, extended) == wrapped + 800
    env.finish()


def hold_w(env, probability, seed):
    """Drop W ready with the given probability, leaving AR and AW at the memory's own rate."""
    rng = random.Random(seed)

    def pattern():
        while True:
            yield rng.random() < probability

    env.memory.write_if.w_channel.set_pause_generator(pattern())


def jobs_in_flight(env, jobs):
    """Most jobs open at once, each from the first read of its source to the last write of its
    output, as seen at the memory port."""
    events = []
    for expected in jobs:
        reads = [cycle for cycle, _, base, beats in env.memory.read_log
                 if any(base < address + length and address < base + 32 * beats for address, length in expected.src_spans)]
        writes = [cycle for cycle, address, data in env.memory.write_log
                  if any(address < start + length and start < address + len(data) for start, length in expected.dst)]
        assert reads and writes, f"desc {expected.index} on ring {expected.ring}: no source read or no output write seen"
        events += [(min(reads), 1), (max(writes), -1)]
    peak = 0
    open_jobs = 0
    for _, step in sorted(events, key=lambda event: (event[0], -event[1])):
        open_jobs += step
        peak = max(peak, open_jobs)
    return peak


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def cbc_28_in_flight_w_backpressure(dut):
    """64 CBC encryptions of 0.9 to 1.5 KB on four SAs of one cache set, each with its own odd
    source and destination offsets and SG layout, with 60% of W beats held off. Two rings of
    32 in flight can fill all 28 CBC chains. At least 28 jobs must be open at once, and
    every packet must be right."""
    env = await hmac_env(dut, seed=806, rings=(0, 1))
    rng = env.rng
    sizes = [(16, 1), (24, 2), (32, 3), (32, 4)]
    sa_list = [install(env, hmac_sa(rng, index, CBC, auth, key_bytes=key_bytes, tunnel=position % 2 == 0, esn=position >= 2,
                                    seq=start_number(rng, position >= 2)))
               for position, (index, (key_bytes, auth)) in enumerate(zip(same_set(0x3C, 4), sizes))]

    # fill the four entries first
    warm = [job(env, position % 2, OUT, fields.index, ip_packet(rng, 4, 40), iv=rng.randbytes(16))
            for position, fields in enumerate(sa_list)]
    await run(env, (0, 1))

    hold_w(env, 0.6, seed=806)
    jobs = []
    for count in range(64):
        position = count % 4
        packet = ip_packet(rng, rng.choice((4, 6)), rng.randrange(900, 1461))
        jobs.append(job(env, position % 2, OUT, sa_list[position].index, packet, iv=rng.randbytes(16),
                        src_pieces=rng.choice((1, 2, 3, 5)), dst_pieces=rng.choice((1, 2, 4))))
    expect_all(warm + jobs)
    await run(env, (0, 1))
    env.memory.set_ready_drop(env.memory.ready_drop)
    env.finish()

    peak = jobs_in_flight(env, jobs)
    dut._log.info("CBC jobs open at once at the memory port: %d", peak)
    assert peak >= 28, f"only {peak} CBC jobs open at once"


# GCM beside HMAC traffic
GCM_PACKETS = 128
# 1,400-byte packets every 112 cycles offer 48 Gb/s, which leaves the memory port room for
# the HMAC rings, so only a GCM job waiting behind HMAC jobs can lower the GCM rate
GCM_PERIOD = 112
GCM_KEPT = 0.95
# The rate is taken between these records, so that the start and the drain, whose length
# depends on the memory latency the HMAC traffic adds, do not count
GCM_STEADY = (16, GCM_PACKETS - 16)


def cq_writes(env, rings, start_log):
    """The cycle of every completion record written to the rings' queues since start_log."""
    cycles = []
    for cycle, address, data in env.memory.write_log[start_log:]:
        if any(env.rings[ring].cq_base <= address < env.rings[ring].cq_base + env.rings[ring].cq_entries * layouts.RECORD_BYTES
               for ring in rings):
            cycles += [cycle] * max(1, len(data) // layouts.RECORD_BYTES)
    return sorted(cycles)


async def gcm_stream(env, rings, sa_list, packets, label):
    start_log = len(env.memory.write_log)
    start = env.memory.cycle
    for count in range(GCM_PACKETS):
        ring = rings[count % len(rings)]
        env.esp_out(ring, sa_list[count % len(sa_list)].index, packets[count % len(packets)], slack=128)
        await env.doorbell(ring)
        due = start + (count + 1) * GCM_PERIOD
        if due > env.memory.cycle:
            await ClockCycles(env.dut.clk, due - env.memory.cycle)
    await env.wait_done(rings=list(rings))
    records = cq_writes(env, rings, start_log)
    assert len(records) == GCM_PACKETS, f"{len(records)} GCM records counted at the memory port"
    cycles = records[-1] - start
    gbps = GCM_PACKETS * PACKET_BYTES * 8 * CLOCK_HZ / cycles / 1e9
    first, last = GCM_STEADY
    steady = (last - first) * PACKET_BYTES * 8 * CLOCK_HZ / (records[last] - records[first]) / 1e9
    line = (f"PERF gcm beside hmac {label}: steady_gbps={steady:.2f} payload_gbps={gbps:.2f} cycles={cycles} "
            f"offered_gbps={PACKET_BYTES * 8 * CLOCK_HZ / GCM_PERIOD / 1e9:.2f}")
    env.dut._log.info(line)
    print(line)
    return steady, start, start + cycles


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def gcm_rate_beside_hmac(dut):
    """AES-GCM on two rings, alone and then with CBC and CTR HMAC jobs kept queued on four
    others, at the same offered rate. The GCM rate with the HMAC traffic must stay within 5%
    of the rate without it."""
    gcm_rings = (0, 1)
    hmac_rings = (2, 3, 4, 5)
    env = await hmac_env(dut, seed=807, rings=gcm_rings + hmac_rings)
    env.poll_cycles = 64
    rng = env.rng
    gcm = [sa_fields(rng, 8700 + k, key_bytes=32) for k in range(2)]
    for fields in gcm:
        env.install_sa(fields)
    cbc_out = install(env, hmac_sa(rng, 8710, CBC, 2, key_bytes=32))
    cbc_transport = install(env, hmac_sa(rng, 8711, CBC, 1, key_bytes=16, tunnel=False))
    cbc_in = install(env, hmac_sa(rng, 8712, CBC, 2, key_bytes=32, inbound=True, replay=True))
    ctr_in = install(env, hmac_sa(rng, 8713, CTR, 4, key_bytes=24, inbound=True, replay=True, esn=True))
    packets = [inner_packet(rng, PACKET_BYTES) for _ in range(8)]
    numbers = {cbc_in.index: 0, ctr_in.index: 0}

    def hmac_job(ring):
        packet = packets[rng.randrange(len(packets))]
        if ring == 2:
            return job(env, ring, OUT, cbc_out.index, packet, iv=rng.randbytes(16))
        if ring == 3:
            return job(env, ring, OUT, cbc_transport.index, packet, iv=rng.randbytes(16))
        fields = cbc_in if ring == 4 else ctr_in
        numbers[fields.index] += 1
        iv = rng.randbytes(16) if fields.cipher == CBC else None
        return job(env, ring, IN, fields.index, peer(fields, packet, numbers[fields.index], iv))

    # fill every SA
    for ring in gcm_rings:
        env.esp_out(ring, gcm[ring].index, inner_packet(rng, 64), slack=128)
    for ring in hmac_rings:
        hmac_job(ring)
    await run(env, gcm_rings + hmac_rings)

    alone, _, _ = await gcm_stream(env, gcm_rings, gcm, packets, "alone")

    stop = []
    background = []

    async def keep_queued():
        while not stop:
            for ring in hmac_rings:
                while env.rings[ring].tail - env.rings[ring].consumed < 12:
                    background.append(hmac_job(ring))
                await env.doorbell(ring)
            await ClockCycles(dut.clk, 128)

    start_log = len(env.memory.write_log)
    feeder = cocotb.start_soon(keep_queued())
    await ClockCycles(dut.clk, 2000)
    beside, window_start, window_end = await gcm_stream(env, gcm_rings, gcm, packets, "with HMAC")
    stop.append(True)
    await feeder
    await env.wait_done(timeout_cycles=1_000_000)
    expect_all(background)
    env.finish()

    hmac_done = [cycle for cycle in cq_writes(env, hmac_rings, start_log) if window_start <= cycle <= window_end]
    hmac_gbps = len(hmac_done) * PACKET_BYTES * 8 * CLOCK_HZ / (window_end - window_start) / 1e9
    dut._log.info("HMAC jobs completed beside the GCM stream: %d (%.2f Gb/s)", len(hmac_done), hmac_gbps)
    assert hmac_done, "no HMAC job completed while the GCM stream ran"
    assert beside >= GCM_KEPT * alone, f"GCM {beside:.2f} Gb/s with HMAC traffic, {alone:.2f} Gb/s without"


def iv_of(env, expected):
    seen = gather(env.memory.read, expected.dst)
    sa = env.model.sas[expected.sa_index].fields.as_dict()
    header = hmac_spec.outer_header_length(sa, seen)
    return seen[header + 8 : header + 24]


@cocotb.test(timeout_time=50, timeout_unit="ms")
async def cbc_iv_from_drbg(dut):
    """CBC IVs from the DRBG: refused before instantiate, drawn from its output after it
    (checked against the CTR_DRBG model), and refused again after a health test failure.
    The flag means nothing to CTR SAs and inbound jobs, whose IVs are not chosen here."""
    env = await hmac_env(dut, seed=808, rings=(0, 1))
    rng = env.rng
    source = Entropy(dut, healthy_stream(rng, 30_000), seed=808)
    drbg = CtrDrbg(source.stream, H.DRBG_RESEED_INTERVAL_DEFAULT)
    cbc = [install(env, hmac_sa(rng, 8801 + k, CBC, auth, key_bytes=key_bytes, tunnel=k != 1, esn=k == 2,
                                seq=start_number(rng, k == 2)))
           for k, (key_bytes, auth) in enumerate(((16, 2), (24, 1), (32, 4)))]
    ctr = install(env, hmac_sa(rng, 8804, CTR, 3, key_bytes=32))
    cbc_in = install(env, hmac_sa(rng, 8805, CBC, 2, key_bytes=32, inbound=True, replay=True))
    received = [0]

    def from_drbg(fields, flags=H.DESC_FLAG_IV_DRBG, iv=bytes(16)):
        packet = ip_packet(rng, rng.choice((4, 6)), rng.randrange(0, 700))
        return job(env, fields.index % 2, OUT, fields.index, packet, iv=iv, flags=flags, src_pieces=rng.choice((1, 2)))

    def others():
        received[0] += 1
        inbound = peer(cbc_in, ip_packet(rng, 4, rng.randrange(0, 300)), received[0], rng.randbytes(16))
        return [
            from_drbg(cbc[0], flags=0, iv=rng.randbytes(16)),
            from_drbg(ctr),
            job(env, 0, IN, cbc_in.index, inbound, flags=H.DESC_FLAG_IV_DRBG),
        ]

    # before instantiate
    refused = [from_drbg(cbc[0]), from_drbg(cbc[1])]
    expect_all(refused, H.ST_FAULT_CHECK)
    expect_all(others())
    await run(env, (0, 1))

    await instantiate(env, source, drbg)
    drawn = [from_drbg(cbc[k % 3]) for k in range(12)]
    expect_all(drawn)
    expect_all(others())
    await run(env, (0, 1))
    env.scoreboard.assert_clean()
    ivs = [iv_of(env, expected) for expected in drawn]
    found = drbg_iv.explain(drbg, ivs)
    assert found is not None, "CBC IVs are not distinct blocks of the DRBG output: " + " ".join(iv.hex() for iv in ivs)
    dut._log.info("CBC IVs at DRBG output blocks %s (requests of %d blocks)", found[1], found[0])

    # a stuck source fails the repetition count during a reseed
    stuck = source.taken + 40
    source.stream[stuck : stuck + 600] = bytes([0x3C]) * 600
    await drbg_command(env, H.DRBG_CMD_RESEED)
    status = await drbg_idle(env)
    assert status == H.DRBG_STATUS_HEALTH_FAILED, f"DRBG_STATUS 0x{status:x} after a stuck source"
    env.model.drbg_usable = False
    refused = [from_drbg(cbc[k % 3]) for k in range(6)]
    expect_all(refused, H.ST_FAULT_CHECK)
    expect_all(others())
    await run(env, (0, 1))
    env.finish()


# Outbound CBC chains under load
CHAINS = 28
# Payload reads run up to this many jobs ahead of the HMAC framer
READ_AHEAD = 4
# Bytes of each source that the header read may cover, so a read past them is a payload read
HEADER_READ = 128


def failing_job(env, ring, sa_index, packet, iv, kind):
    """A flat outbound job whose read of its middle source bytes, or write of its middle
    output bytes, is answered with SLVERR."""
    src, _, spans = place(env, packet, 1)
    capacity = len(packet) + 128
    dst, _ = reserve(env, capacity, 1)
    middle = src + len(packet) // 2 if kind == "read" else dst + capacity // 2
    env.memory.inject_error(middle, middle + 1, kind=kind)
    env.model.add_bus_error(middle, middle + 1)
    desc = layouts.esp_descriptor(OUT, env.next_cookie(), sa_index, len(packet), src, dst, capacity, 0, 0, iv=iv)
    expected = env.post(ring, desc)
    expected.src_spans = spans
    return expected


def payload_read(env, expected, since=0):
    """Whether a read past the header bytes of the job's source has been issued, looking at
    the reads from entry since of the read log on."""
    ranges = []
    offset = 0
    for address, length in expected.src_spans:
        skip = max(0, HEADER_READ - offset)
        if skip < length:
            ranges.append((address + skip, address + length))
        offset += length
    return any(base < end and start < base + 32 * beats
               for _, _, base, beats in env.memory.read_log[since:] for start, end in ranges)


def last_write(env, expected):
    return max(cycle for cycle, address, data in env.memory.write_log
               if any(address < start + length and start < address + len(data) for start, length in expected.dst))


@cocotb.test(timeout_time=120, timeout_unit="ms")
async def cbc_chains_full_mixed_ring(dut):
    """More outbound CBC packets than chains on six SAs with every key size and HMAC, piled up
    behind a held W channel and then written at 50% W ready, with a read error and a write
    error on two of them while the rest hold chains. Behind them a packet longer than the AES
    pass window, and on another ring GCM, CBC and CTR jobs mixed, whose records must come in
    order although later GCM packets are written before earlier CBC packets."""
    env = await hmac_env(dut, seed=809, rings=(0, 1, 2))
    rng = env.rng
    layout = [(16, 1), (24, 2), (32, 3), (32, 4), (16, 4), (24, 3)]
    cbc = [install(env, hmac_sa(rng, 9001 + k, CBC, auth, key_bytes=key_bytes, tunnel=k != 2, outer_ipv6=k == 4,
                                esn=k % 2 == 1, seq=start_number(rng, k % 2 == 1)))
           for k, (key_bytes, auth) in enumerate(layout)]
    ctr = install(env, hmac_sa(rng, 9007, CTR, 2, key_bytes=16))
    gcm = sa_fields(rng, 9008, key_bytes=32, esn=True)
    env.install_sa(gcm)

    # fill the SA entries
    warm = [job(env, k % 3, OUT, fields.index, ip_packet(rng, 4, 40), iv=rng.randbytes(16))
            for k, fields in enumerate(cbc + [ctr])]
    warm.append(env.esp_out(0, gcm.index, ip_packet(rng, 4, 40), slack=128))
    expect_all(warm)
    await run(env, (0, 1, 2))

    hold_w(env, 1.0, seed=809)
    errors = {7: "read", 19: "write"}
    burst = []
    for count in range(40):
        ring = 1 + count % 2
        fields = cbc[count % len(cbc)]
        packet = ip_packet(rng, rng.choice((4, 6)), rng.randrange(200, 1461))
        if count in errors:
            burst.append(failing_job(env, ring, fields.index, packet, rng.randbytes(16), errors[count]))
        else:
            burst.append(job(env, ring, OUT, fields.index, packet, iv=rng.randbytes(16),
                             src_pieces=rng.choice((1, 2, 5)), dst_pieces=rng.choice((1, 3))))
    for count, expected in enumerate(burst):
        wanted = H.ST_BUS_ERROR if count in errors else SUCCESS
        assert expected.status == wanted, (count, expected.status, expected.note)
    # 2,064 blocks, so the window fills with this one packet while its chain waits
    longest = job(env, 1, OUT, cbc[3].index, ip_packet(rng, 4, 33_000), iv=rng.randbytes(16))
    behind = [job(env, 2, OUT, cbc[k].index, ip_packet(rng, 4, rng.randrange(40, 600)), iv=rng.randbytes(16))
              for k in range(3)]
    behind.append(job(env, 2, OUT, ctr.index, ip_packet(rng, 6, 300)))
    expect_all([longest] + behind)
    before = [env.scoreboard.completed[ring] for ring in (1, 2)]
    for ring in (1, 2):
        await env.doorbell(ring)

    # With no write finishing, the framer fills up. The architecture reads payloads at most
    # READ_AHEAD jobs ahead of the framer, so the rest hold chains or wait for one.
    await ClockCycles(dut.clk, 12_000)
    started = sum(payload_read(env, expected) for expected in burst)
    assert [env.scoreboard.completed[ring] for ring in (1, 2)] == before, "a job finished with W held"
    dut._log.info("CBC jobs with their payload read while W was held: %d", started)
    assert started >= CHAINS + READ_AHEAD + 1, f"only {started} CBC jobs started, the case needs more than {CHAINS} in the framer"

    hold_w(env, 0.5, seed=810)
    mixed = []
    for count in range(12):
        packet = ip_packet(rng, rng.choice((4, 6)), rng.randrange(40, 1400))
        if count % 3 == 0:
            mixed.append(job(env, 0, OUT, cbc[count % len(cbc)].index, packet, iv=rng.randbytes(16)))
        elif count % 3 == 1:
            mixed.append(env.esp_out(0, gcm.index, packet, slack=128))
        else:
            mixed.append(job(env, 0, OUT, ctr.index, packet))
    expect_all(mixed)
    await env.doorbell(0)
    # the long packet alone keeps its chain busy for about 66,000 cycles
    await env.wait_done(timeout_cycles=1_500_000, stall_cycles=150_000)
    env.memory.set_ready_drop(env.memory.ready_drop)
    env.finish()

    overtaken = [(mixed[early].index, mixed[late].index) for early in range(0, len(mixed), 3)
                 for late in range(early + 1, len(mixed), 3) if last_write(env, mixed[late]) < last_write(env, mixed[early])]
    dut._log.info("GCM packets written before an earlier CBC packet of their ring: %d pairs", len(overtaken))
    assert overtaken, "every GCM packet was written after the CBC packets ahead of it, so the record order shows nothing"


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def cbc_ring_reset_holding_chains(dut):
    """A ring reset while the ring's outbound CBC packets hold chains, beside CBC traffic on
    another ring at 50% W ready. Every fetched job completes once with its packet, the others
    write nothing, nothing of the ring lands after the reset is done, the other ring goes on,
    and the ring's next packets carry on from the numbers used."""
    target = 3
    env = await hmac_env(dut, seed=811, rings=(1, target))
    rng = env.rng
    # A low in-flight limit leaves descriptors unfetched behind the ones in the framer
    await env.regs.write_ring(target, H.RING_CFG, 1 << H.RING_CFG_WEIGHT_SHIFT | 12 << H.RING_CFG_LIMIT_SHIFT)
    mine = install(env, hmac_sa(rng, 9101, CBC, 2, key_bytes=32, esn=True, seq=start_number(rng, True)))
    other = install(env, hmac_sa(rng, 9102, CBC, 4, key_bytes=24, tunnel=False))
    expect_all([job(env, target, OUT, mine.index, ip_packet(rng, 4, 40), iv=rng.randbytes(16)),
                job(env, 1, OUT, other.index, ip_packet(rng, 6, 40), iv=rng.randbytes(16))])
    await run(env, (1, target))

    ring = env.rings[target]
    sa = env.model.sas[mine.index]
    numbers_before = sa.seq, sa.packet_count, sa.byte_count
    delivered_before = env.scoreboard.completed[target]
    posted = [job(env, target, OUT, mine.index, ip_packet(rng, rng.choice((4, 6)), rng.randrange(600, 1401)),
                  iv=rng.randbytes(16), src_pieces=rng.choice((1, 3))) for _ in range(24)]
    beside = [job(env, 1, OUT, other.index, ip_packet(rng, 4, rng.randrange(200, 1401)), iv=rng.randbytes(16))
              for _ in range(20)]
    expect_all(posted + beside)
    hold_w(env, 0.5, seed=811)
    await env.doorbell(1)
    await env.doorbell(target)

    # reset once the sixth of the ring's packets is read, so that those ahead of it hold chains
    start = env.memory.cycle
    since = len(env.memory.read_log)
    while not payload_read(env, posted[5], since):
        assert env.memory.cycle - start < 20_000, "no payload read of the ring's sixth packet"
        await ClockCycles(dut.clk, 64)
    ring.consume = False
    status_at_reset = await env.regs.read_ring(target, H.RING_STATUS)
    assert in_flight(status_at_reset) >= 4, f"STATUS 0x{status_at_reset:x}: the case needs CBC jobs of the ring in flight"
    others_before = env.scoreboard.completed[1]
    await env.ring_command(target, H.RING_CMD_RESET)
    await env.wait_ring_reset(target, failure="ring reset never finished")
    cut = env.memory.cycle
    assert env.scoreboard.completed[1] > others_before, "the other ring stalled during the ring reset"

    await env.drain(ring, acknowledge=False)
    delivered = env.scoreboard.completed[target] - delivered_before
    dut._log.info("ring reset with %d jobs in flight, %d of %d jobs completed", in_flight(status_at_reset), delivered,
                  len(posted))
    assert 4 <= delivered < len(posted), f"{delivered} of {len(posted)} jobs completed, the case needs a reset mid-traffic"
    env.scoreboard.forget(target)
    untouched(env, posted[delivered:])

    # Only the fetched jobs took numbers
    sa.seq, sa.packet_count, sa.byte_count = numbers_before
    for expected in posted[:delivered]:
        sa.seq += 1
        sa.packet_count += 1
        sa.byte_count += struct.unpack(layouts.ESP_FORMAT, expected.desc)[5]
    ring.clear_counters()
    env.memory.zero(ring.cq_base, ring.cq_entries * layouts.RECORD_BYTES)
    ring.consume = True
    await ClockCycles(dut.clk, 2000)
    late = [entry for entry in env.memory.write_log if entry[0] > cut and (
        ring.cq_base <= entry[1] < ring.cq_base + ring.cq_entries * layouts.RECORD_BYTES
        or any(address <= entry[1] < address + length for expected in posted for address, length in destination(expected)))]
    assert not late, f"ring {target} writes after its reset was reported done: {late[:2]}"

    after = [job(env, target, OUT, mine.index, ip_packet(rng, 4, rng.randrange(100, 900)), iv=rng.randbytes(16))
             for _ in range(3)]
    expect_all(after)
    assert all(expected.exact_seq for expected in after)
    await env.doorbell(target)
    await env.ring_command(target, H.RING_CMD_START)
    await env.wait_done(timeout_cycles=400_000)
    env.memory.set_ready_drop(env.memory.ready_drop)
    env.finish()


# Cycles the DRBG waits for an entropy sample before its random port gives fault words
# (interface specification, DRBG registers)
STARVE_CYCLES = 4096
# Slack over the healthy latency of a NULL and a CTR job for the later pairs
LATENCY_SLACK = 1000


async def other_rings(env, rng, sas, received):
    """A NULL inbound job on ring 1 and a CTR outbound job on ring 2, rung together; the cycles
    from the doorbells to the later record."""
    null_in, ctr = sas
    received[0] += 1
    pair = [job(env, 1, IN, null_in.index, peer(null_in, ip_packet(rng, 4, 200), received[0])),
            job(env, 2, OUT, ctr.index, ip_packet(rng, 4, 200))]
    expect_all(pair)
    start_log = len(env.memory.write_log)
    start = env.memory.cycle
    await env.doorbell(1)
    await env.doorbell(2)
    return start_log, start


async def pair_latency(env, start_log, start, limit):
    await env.wait_done([1, 2], timeout_cycles=limit, stall_cycles=limit)
    return max(cq_writes(env, (1, 2), start_log)) - start


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def iv_drbg_entropy_stall(dut):
    """The entropy port stops while a reseed waits for it. Outbound CBC jobs with IV_DRBG on
    ring 0 take the buffered words and then fault words, ending with fault-check failure,
    while NULL and CTR jobs on rings 1 and 2 behind them complete with success: within the
    DRBG's wait bound when rung just behind, and at their healthy latency once the DRBG has
    waited past it. When samples come again the reseed completes and IVs are good."""
    env = await hmac_env(dut, seed=812, rings=(0, 1, 2))
    rng = env.rng
    source = Entropy(dut, healthy_stream(rng, 30_000), seed=812)
    # Every refill reseeds first
    await env.regs.write(H.REG_DRBG_RESEED_INTERVAL, 1)
    await instantiate(env, source, CtrDrbg(source.stream, 1))
    cbc = install(env, hmac_sa(rng, 9201, CBC, 2, key_bytes=32))
    sas = (install(env, hmac_sa(rng, 9202, hmac_spec.CIPHER_NULL, 2, inbound=True, replay=True)),
           install(env, hmac_sa(rng, 9203, CTR, 2, key_bytes=16)))
    received = [0]

    def from_drbg(count):
        return [job(env, 0, OUT, cbc.index, ip_packet(rng, 4, 100), flags=H.DESC_FLAG_IV_DRBG) for _ in range(count)]

    # healthy latency of the pair
    await ClockCycles(dut.clk, 3000)
    usual = await pair_latency(env, *await other_rings(env, rng, sas, received), 20_000)
    dut._log.info("NULL and CTR pair with a healthy DRBG: %d cycles", usual)

    # The port offers nothing more; more IV_DRBG jobs than the random buffer holds
    spare = source.stream[source.taken :]
    del source.stream[source.taken :]
    env.model.drbg_starving = True
    stalled = from_drbg(24)
    await env.doorbell(0)
    # Every IV_DRBG job is fetched and the buffered words are taken before the pair is rung
    await ClockCycles(dut.clk, 1500)
    behind = await pair_latency(env, *await other_rings(env, rng, sas, received), STARVE_CYCLES + usual + LATENCY_SLACK)
    await env.wait_done([0], timeout_cycles=2 * STARVE_CYCLES)
    dut._log.info("pair rung behind the IV_DRBG jobs: %d cycles", behind)

    # The DRBG has waited past its bound, so a new IV_DRBG job fails at once
    later = from_drbg(2)
    await env.doorbell(0)
    late = await pair_latency(env, *await other_rings(env, rng, sas, received), usual + LATENCY_SLACK)
    await env.wait_done([0], timeout_cycles=20_000)
    dut._log.info("pair behind a starved DRBG: %d cycles", late)
    status = await env.regs.read(H.REG_DRBG_STATUS)
    assert status == H.DRBG_STATUS_INSTANTIATED | H.DRBG_STATUS_BUSY, f"DRBG_STATUS 0x{status:x} while starved"

    statuses = {id(expected): record.status for expected, record in env.scoreboard.delivered}
    outcomes = [statuses[id(expected)] for expected in stalled + later]
    good = outcomes.count(SUCCESS)
    assert outcomes == [SUCCESS] * good + [H.ST_FAULT_CHECK] * (len(outcomes) - good), (
        f"a good IV after a fault word: {outcomes}")
    assert good < len(stalled), "every IV_DRBG job got a good IV with the entropy port empty"
    dut._log.info("IV_DRBG jobs with the port empty: %d good, %d fault-check failure", good, len(outcomes) - good)

    # samples again
    source.stream.extend(spare)
    env.model.drbg_starving = False
    status = await drbg_idle(env)
    assert status == H.DRBG_STATUS_INSTANTIATED, f"DRBG_STATUS 0x{status:x} after the port resumed"
    expect_all(from_drbg(2))
    await run(env, (0,), timeout_cycles=20_000)
    env.finish()
