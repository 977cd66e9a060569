"""ESP data path through the whole block: SA commands, both directions, SG and malformed input."""

import struct

import cocotb
from cryptography.hazmat.primitives.ciphers.aead import AESGCM

from driver import Env, inbound_packet, inner_packet, sa_fields
from model import crypto, layouts
from model.header import H


async def bring_up(dut, seed, rings=(0,), key=True, **ring_options):
    env = Env(dut, seed=seed)
    await env.start()
    await env.configure(key=key)
    for number in rings:
        await env.setup_ring(number, **ring_options)
    env.start_collector()
    return env


async def add_sas(env, ring, sa_list):
    for fields in sa_list:
        env.sa_add(ring, fields)
    await env.doorbell(ring)
    await env.wait_done([ring])


def bad_padding_packet(fields, inner, seq):
    """Tunnel ESP packet whose pad bytes are not 1, 2, 3, ... but whose ICV is good."""
    payload = inner + bytes([9, 9]) + bytes([2, 4])
    header = struct.pack("!II", fields.spi, seq) + seq.to_bytes(8, "big")
    sealed = AESGCM(fields.key).encrypt(fields.salt + seq.to_bytes(8, "big"), payload, header[:8])
    outer = bytearray(fields.template[:20])
    total = 20 + len(header) + len(sealed)
    outer[2:4] = total.to_bytes(2, "big")
    outer[9] = 50
    outer[10:12] = crypto.ipv4_checksum(outer).to_bytes(2, "big")
    return bytes(outer) + header + sealed


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def sa_add_checks(dut):
    env = await bring_up(dut, seed=21)
    rng = env.rng

    good = sa_fields(rng, 4097, esn=True)
    env.sa_add(0, good)

    wrong_key = sa_fields(rng, 4098)
    env.sa_add(0, wrong_key, wrap_key=bytes(32))

    staged_faults = {
        "valid clear": {"valid": False},
        "blob format 2": {"blob_format": 2},
        "blob length 48": {"blob_length": 48},
        "cipher CBC": {"cipher": 2},
        "key size 3": {"key_size": 3},
    }
    for offset, (name, change) in enumerate(staged_faults.items()):
        fields = sa_fields(rng, 5000 + offset)
        fields.blob = crypto.wrap_key(env.device_key, fields.key)
        for attribute, value in change.items():
            setattr(fields, attribute, value)
        expected = env.sa_add(0, fields)
        assert expected.status == H.ST_MALFORMED, name

    for key_bytes in (16, 24):
        env.sa_add(0, sa_fields(rng, 6000 + key_bytes, key_bytes=key_bytes))

    await env.doorbell(0)
    await env.wait_done()

    raw = env.memory.read(env.model.sa_base + 512 * 4097, 512)
    state = layouts.sa_state(raw)
    assert state.state_flags == 0 and state.state_index == 4097 and state.seq == 0
    env.finish()


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def sa_add_without_device_key(dut):
    env = await bring_up(dut, seed=22, key=False)
    fields = sa_fields(env.rng, 12)
    expected = env.sa_add(0, fields)
    assert expected.status == H.ST_KEY_UNWRAP_FAIL
    await env.doorbell(0)
    await env.wait_done()
    await env.load_device_key()
    env.sa_add(0, fields)
    env.esp_out(0, 12, inner_packet(env.rng, 200))
    await env.doorbell(0)
    await env.wait_done()
    env.finish()


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def outbound_modes(dut):
    env = await bring_up(dut, seed=23, rings=(0, 1))
    rng = env.rng
    sa_list = []
    index = 100
    for key_bytes in (16, 24, 32):
        for tunnel, outer_ipv6 in ((True, False), (True, True), (False, False)):
            for esn in (False, True):
                sa_list.append(sa_fields(rng, index, key_bytes=key_bytes, tunnel=tunnel, outer_ipv6=outer_ipv6, esn=esn))
                index += 1
    await add_sas(env, 0, sa_list)

    for count, fields in enumerate(sa_list):
        ring = count % 2
        for size in (64, rng.randrange(65, 1500), 1400):
            version = 6 if (not fields.tunnel and size == 1400) or (fields.tunnel and size == 64) else 4
            options = not fields.tunnel and version == 4 and size != 64
            env.esp_out(ring, fields.index, inner_packet(rng, size, version, options), slack=128)
        await env.doorbell(ring)
    await env.wait_done()
    assert env.scoreboard.statuses[H.ST_SUCCESS] == len(sa_list) * 4
    env.finish()


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def inbound_modes(dut):
    env = await bring_up(dut, seed=24, rings=(0, 2))
    rng = env.rng
    sa_list = []
    index = 200
    for key_bytes in (16, 24, 32):
        for tunnel, outer_ipv6 in ((True, False), (True, True), (False, False)):
            sa_list.append(sa_fields(rng, index, key_bytes=key_bytes, inbound=True, tunnel=tunnel, outer_ipv6=outer_ipv6))
            index += 1
    await add_sas(env, 0, sa_list)

    seq = 1
    for fields in sa_list:
        for size, version in ((80, 4), (rng.randrange(81, 1500), 6), (1400, 4)):
            inner = inner_packet(rng, size, version, options=not fields.tunnel and version == 4)
            env.esp_in(2, fields.index, inbound_packet(fields, inner, seq))
            seq += 1
    await env.doorbell(2)
    await env.wait_done()

    # failure cases on one SA
    fields = sa_list[-1]
    inner = inner_packet(rng, 300)
    packet = bytearray(inbound_packet(fields, inner, 77))
    packet[-1] ^= 0x01
    assert env.esp_in(2, fields.index, bytes(packet)).status == H.ST_ICV_MISMATCH
    packet = bytearray(inbound_packet(fields, inner, 78))
    packet[40] ^= 0x80
    assert env.esp_in(2, fields.index, bytes(packet)).status == H.ST_ICV_MISMATCH

    tunnel_sa = sa_list[0]
    bad = bad_padding_packet(tunnel_sa, inner_packet(rng, 120), 79)
    assert env.esp_in(2, tunnel_sa.index, bad).status == H.ST_BAD_PADDING

    other = sa_list[1]
    mismatch = inbound_packet(other, inner_packet(rng, 100), 80)
    assert env.esp_in(2, tunnel_sa.index, mismatch).status == H.ST_MALFORMED

    small = inbound_packet(tunnel_sa, inner_packet(rng, 500), 81)
    assert env.esp_in(2, tunnel_sa.index, small, dst_len=100).status == H.ST_MALFORMED
    env.esp_in(2, tunnel_sa.index, inbound_packet(tunnel_sa, inner_packet(rng, 500), 82))

    await env.doorbell(2)
    await env.wait_done()
    env.finish()


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def sequence_limits(dut):
    env = await bring_up(dut, seed=25)
    rng = env.rng
    esn_sa = sa_fields(rng, 300, esn=True, seq=0xFFFF_FFFD)
    plain_sa = sa_fields(rng, 301, esn=False, seq=0xFFFF_FFFD)
    top_sa = sa_fields(rng, 302, esn=True, seq=2**64 - 2)
    await add_sas(env, 0, [esn_sa, plain_sa, top_sa])

    statuses = {}
    for fields in (esn_sa, plain_sa, top_sa):
        statuses[fields.index] = [env.esp_out(0, fields.index, inner_packet(rng, 100)).status for _ in range(4)]
    await env.doorbell(0)
    await env.wait_done()
    success, exhausted = H.ST_SUCCESS, H.ST_SEQ_EXHAUSTED
    assert statuses[300] == [success] * 4
    assert statuses[301] == [success, success, exhausted, exhausted]
    assert statuses[302] == [success, exhausted, exhausted, exhausted]
    env.finish()


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def lifetimes(dut):
    env = await bring_up(dut, seed=26)
    rng = env.rng
    by_packets = sa_fields(rng, 400, soft_packets=3, hard_packets=5)
    by_bytes = sa_fields(rng, 401, soft_bytes=1000, hard_bytes=2000)
    await add_sas(env, 0, [by_packets, by_bytes])

    packet_jobs = [env.esp_out(0, 400, inner_packet(rng, 100)) for _ in range(7)]
    byte_jobs = [env.esp_out(0, 401, inner_packet(rng, 400)) for _ in range(6)]
    assert [job.status for job in packet_jobs] == [0, 0, 0, 0, 0, H.ST_LIFETIME_EXPIRED, H.ST_LIFETIME_EXPIRED]
    assert [job.soft for job in packet_jobs[:5]] == [False, False, True, True, True]
    assert [job.status for job in byte_jobs] == [0] * 5 + [H.ST_LIFETIME_EXPIRED]
    await env.doorbell(0)
    await env.wait_done()
    await cocotb.triggers.ClockCycles(dut.clk, 200)

    seen = sorted(int.from_bytes(data, "little") for _, data in env.sa_interrupts)
    wanted = sorted(0x5A00_0000 | index for index in env.model.sa_irq_expected)
    assert seen == wanted, f"SA interrupts {[hex(value) for value in seen]}, expected {[hex(value) for value in wanted]}"
    env.finish()


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def scatter_gather(dut):
    env = await bring_up(dut, seed=27, rings=(0, 1))
    rng = env.rng
    outbound = sa_fields(rng, 500, tunnel=True)
    inbound = sa_fields(rng, 501, inbound=True, tunnel=True)
    await add_sas(env, 0, [outbound, inbound])

    for pieces in (1, 2, 3, 5, 8, 13, 16):
        size = rng.randrange(200, 1500)
        env.esp_out(0, 500, inner_packet(rng, size), src_pieces=pieces, dst_pieces=17 - pieces)
        inner = inner_packet(rng, size)
        env.esp_in(1, 501, inbound_packet(inbound, inner, 900 + pieces), src_pieces=17 - pieces, dst_pieces=pieces)

    # zero-length entries are skipped
    packet = inner_packet(rng, 333)
    entries = b""
    for start, end in ((0, 100), (100, 100), (100, 333)):
        address = env.buffers.take(end - start + 64, offset=rng.randrange(1, 31))
        env.memory.write(address, packet[start:end])
        entries += layouts.sg_entry(address, end - start)
    table = env.buffers.take(48, align=16)
    env.memory.write(table, entries)
    dst, _ = env.reserve(512)
    env.post(0, layouts.esp_descriptor(H.OP_ESP_OUT, env.next_cookie(), 500, 333, table, dst, 512, 3, 0))

    # an SG list shorter than the transfer ends in bus error
    short = env.buffers.take(32, align=16)
    part = env.buffers.take(128)
    env.memory.write(part, packet[:100])
    env.memory.write(short, layouts.sg_entry(part, 100) + layouts.sg_entry(0, 0))
    dst, _ = env.reserve(512)
    job = env.post(0, layouts.esp_descriptor(H.OP_ESP_OUT, env.next_cookie(), 500, 333, short, dst, 512, 2, 0))
    assert job.status == H.ST_BUS_ERROR
    env.esp_out(0, 500, inner_packet(rng, 700), src_pieces=4, dst_pieces=3)

    await env.doorbell(0)
    await env.doorbell(1)
    await env.wait_done()
    env.finish()


def malformed_variants(env, sa_index):
    """(name, descriptor) for every rule that makes a descriptor malformed."""
    src, _ = env.place(inner_packet(env.rng, 100))
    dst, _ = env.reserve(256)
    cookie = env.next_cookie

    def esp(**change):
        values = dict(opcode=H.OP_ESP_OUT, cookie=cookie(), sa_index=sa_index, src_len=100, src_addr=src,
                      dst_addr=dst, dst_len=256)
        values.update(change)
        return layouts.esp_descriptor(**values)

    def patch(desc, offset, value):
        raw = bytearray(desc)
        raw[offset] = value
        return bytes(raw)

    variants = [
        ("opcode 0x00", esp(opcode=0x00)),
        ("opcode 0x03", esp(opcode=0x03)),
        ("opcode 0x13", esp(opcode=0x13)),
        ("opcode 0xff", esp(opcode=0xFF)),
        ("flag bit 2", esp(flags=0x04)),
        ("flag bit 7", esp(flags=0x80)),
        ("byte 2", patch(esp(), 2, 1)),
        ("byte 3", patch(esp(), 3, 0x80)),
        ("sa_index 65536", esp(sa_index=65536)),
        ("sa_index max", esp(sa_index=0xFFFFFFFF)),
        ("src_len 0", esp(src_len=0)),
        ("src_len 65536", esp(src_len=65536)),
        ("dst_len 0", esp(dst_len=0)),
        ("src_sg_count 17", esp(src_sg_count=17)),
        ("dst_sg_count 255", esp(dst_sg_count=255)),
        ("byte 38", patch(esp(), 38, 1)),
        ("byte 39", patch(esp(), 39, 1)),
        ("byte 56", patch(esp(), 56, 1)),
        ("byte 63", patch(esp(), 63, 1)),
        ("esp_in byte 60", patch(esp(opcode=H.OP_ESP_IN), 60, 2)),
        ("sa_add byte 12", patch(layouts.sa_descriptor(H.OP_SA_ADD, cookie(), 7, 0x1000), 12, 1)),
        ("sa_add byte 40", patch(layouts.sa_descriptor(H.OP_SA_ADD, cookie(), 7, 0x1000), 40, 1)),
        ("sa_delete record_addr", layouts.sa_descriptor(H.OP_SA_DELETE, cookie(), sa_index, 0x1000)),
        ("sa_flush record_addr", layouts.sa_descriptor(H.OP_SA_FLUSH, cookie(), sa_index, 0x40)),
        ("sa_delete sa_index 70000", layouts.sa_descriptor(H.OP_SA_DELETE, cookie(), 70000)),
        ("sa_flush byte 63", patch(layouts.sa_descriptor(H.OP_SA_FLUSH, cookie(), sa_index), 63, 1)),
        ("pk_rsa operation 64", layouts.pk_descriptor(H.OP_PK_RSA, cookie(), 0x40, src_addr=src, dst_addr=dst)),
        ("pk_ecdsa", layouts.pk_descriptor(H.OP_PK_ECDSA, cookie(), curve=1, size_bits=256)),
        ("pk_ecdh", layouts.pk_descriptor(H.OP_PK_ECDH, cookie(), curve=1, size_bits=256)),
        ("drbg byte_count 0", layouts.drbg_descriptor(H.OP_DRBG, cookie(), 0, dst)),
        ("drbg byte_count 65537", layouts.drbg_descriptor(H.OP_DRBG, cookie(), 65537, dst)),
        ("drbg byte_count 2^17 + 1", layouts.drbg_descriptor(H.OP_DRBG, cookie(), (1 << 17) + 1, dst)),
        ("drbg byte 12", patch(layouts.drbg_descriptor(H.OP_DRBG, cookie(), 64, dst), 12, 1)),
        ("drbg byte 63", patch(layouts.drbg_descriptor(H.OP_DRBG, cookie(), 64, dst), 63, 0x80)),
    ]
    return variants, dst


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def malformed_descriptors(dut):
    env = await bring_up(dut, seed=28)
    rng = env.rng
    fields = sa_fields(rng, 600)
    await add_sas(env, 0, [fields])
    variants, untouched = malformed_variants(env, 600)
    for name, desc in variants:
        expected = env.post(0, desc)
        assert expected.status == H.ST_MALFORMED, f"model does not call {name} malformed"
        expected.note = name
        env.esp_out(0, 600, inner_packet(rng, rng.randrange(64, 1400)))
    unknown_sa = env.esp_out(0, 601, inner_packet(rng, 100))
    assert unknown_sa.status == H.ST_MALFORMED
    await env.doorbell(0)
    await env.wait_done()
    assert env.memory.read(untouched, 256) == bytes(256), "a malformed descriptor wrote output"
    env.finish()


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def flush_and_delete(dut):
    env = await bring_up(dut, seed=29)
    rng = env.rng
    fields = sa_fields(rng, 700)
    await add_sas(env, 0, [fields])
    for _ in range(5):
        env.esp_out(0, 700, inner_packet(rng, 300))
    env.sa_flush(0, 700)
    await env.doorbell(0)
    await env.wait_done()

    sa = env.model.sas[700]
    state = layouts.sa_state(env.memory.read(env.model.sa_base + 512 * 700, 512))
    assert (state.seq, state.packet_count, state.byte_count) == (sa.seq, sa.packet_count, sa.byte_count), state
    assert state.state_flags & H.SA_STATE_OPEN, "flushed SA must stay open"

    env.sa_delete(0, 700)
    gone = env.esp_out(0, 700, inner_packet(rng, 300))
    assert gone.status == H.ST_MALFORMED
    await env.doorbell(0)
    await env.wait_done()

    replacement = sa_fields(rng, 700, key_bytes=16)
    await add_sas(env, 0, [replacement])
    for _ in range(3):
        env.esp_out(0, 700, inner_packet(rng, 300))
    env.sa_flush(0, 0, everything=True)
    await env.doorbell(0)
    await env.wait_done()
    state = layouts.sa_state(env.memory.read(env.model.sa_base + 512 * 700, 512))
    assert state.seq == 3, f"table seq {state.seq} after flush-all"
    env.finish()
