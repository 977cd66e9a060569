"""RSA jobs at the top level, written from the interface specification."""

import os

import cocotb

from axi_mem import DECERR, SLVERR
from common import sim
from driver import inner_packet, inbound_packet, sa_fields
from model import pk
from model.header import H
from top_esp import add_sas, bring_up

RSA_BITS = 1024
PK_RING = 60
LONG_STALL = 400_000


def pka_built():
    build = sim.TOP_BUILDS[os.environ.get("ARR_TOP_BUILD", "top")]
    return build.get("PKA_EN", 1) == 1


async def pka_env(dut, seed, rings=(PK_RING,)):
    env = await bring_up(dut, seed=seed, rings=rings)
    model = pk.PkModel(env.memory.read, pka=pka_built())
    model.sa_base = env.model.sa_base
    model.load_device_key(env.model.device_key)
    env.model = model
    env.scoreboard.model = model
    config = await env.regs.read(H.REG_CONFIG)
    assert bool(config & H.CONFIG_PKA_EN) == pka_built(), f"CONFIG 0x{config:08x} in build {os.environ.get('ARR_TOP_BUILD')}"
    return env


def place(env, data, offset=0):
    address = env.buffers.take(len(data) + 64, offset=offset)
    env.memory.write(address, data)
    return address


def output(env, length, writable=True, offset=0):
    """Result space, writable only where the job is allowed to write it."""
    address = env.buffers.take(length + 64, offset=offset)
    env.memory.zero(address, length)
    if writable:
        env.memory.allow_writes(address, length, f"pk{env.epoch}")
    return address


def rsa_job(env, ring, operation, key_raw, block, writable=True, opcode=None, size_bits=RSA_BITS, offsets=(0, 0, 0),
            errors=(), **options):
    """Place the key record, input and result space, inject any bus errors and post the job."""
    key_addr = place(env, key_raw, offsets[0])
    src_addr = place(env, block, offsets[1])
    dst_addr = output(env, len(block), writable, offsets[2])
    spans = {
        "key": (key_addr, len(key_raw), "read"),
        "input": (src_addr, len(block), "read"),
        "result": (dst_addr, len(block), "write"),
    }
    for target, response in errors:
        start, length, kind = spans[target]
        env.memory.inject_error(start, start + length, response, kind)
        env.model.add_bus_error(start, start + length)
    desc = pk.pk_descriptor(opcode or H.OP_PK_RSA, env.next_cookie(), operation, size_bits, key_addr, src_addr, dst_addr, **options)
    job = env.post(ring, desc)
    job.dst_addr = dst_addr
    return job


def result(env, job):
    return env.memory.read(job.dst_addr, len(job.output))


async def run(env, rings=(PK_RING,)):
    for number in rings:
        await env.doorbell(number)
    await env.wait_done(timeout_cycles=3_000_000, stall_cycles=LONG_STALL)


def assert_statuses(jobs, wanted):
    seen = [job.status for job in jobs]
    assert seen == wanted, f"model statuses {seen}, expected {wanted}"


# good jobs
@cocotb.test(timeout_time=60, timeout_unit="ms")
async def private_by_crt(dut):
    env = await pka_env(dut, seed=401)
    key = pk.RsaKey.generate(RSA_BITS)
    wrapped = key.wrapped_record(env.device_key)
    assert len(wrapped) == pk.wrapped_words(RSA_BITS) * pk.WORD_BYTES

    messages = [b"first signed message", b"second signed message"]
    signatures = [rsa_job(env, PK_RING, pk.PRIVATE, wrapped, key.signature_block(message)) for message in messages]
    secret = env.rng.randbytes(32)
    decrypt = rsa_job(env, PK_RING, pk.PRIVATE, wrapped, key.package_encrypt(secret))
    assert_statuses(signatures + [decrypt], [H.ST_SUCCESS] * 3)
    for job, message in zip(signatures, messages):
        assert job.output == key.package_signature(message), "model signature differs from the package's"
    await run(env)

    for job, message in zip(signatures, messages):
        key.package_verify(result(env, job), message)
    block = result(env, decrypt)
    assert block[:2] == b"\x00\x02" and block.split(b"\x00", 2)[2] == secret
    env.finish()


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def public_verify_and_encrypt(dut):
    env = await pka_env(dut, seed=402)
    key = pk.RsaKey.generate(RSA_BITS)
    record = key.public_record()
    assert len(record) == pk.public_words(RSA_BITS) * pk.WORD_BYTES

    message = b"signed by the package"
    verify = rsa_job(env, PK_RING, pk.PUBLIC, record, key.package_signature(message))
    secret = env.rng.randbytes(48)
    encrypt = rsa_job(env, PK_RING, pk.PUBLIC, record, key.encryption_block(secret, env.rng))
    edge = rsa_job(env, PK_RING, pk.PUBLIC, record, (key.n - 1).to_bytes(key.length, "big"))
    assert_statuses([verify, encrypt, edge], [H.ST_SUCCESS] * 3)
    assert verify.output == key.signature_block(message)
    await run(env)

    assert result(env, verify) == key.signature_block(message)
    assert key.package_decrypt(result(env, encrypt)) == secret
    env.finish()


# failures that write nothing
@cocotb.test(timeout_time=60, timeout_unit="ms")
async def inconsistent_crt_key(dut):
    env = await pka_env(dut, seed=403)
    key = pk.RsaKey.generate(RSA_BITS)
    block = key.signature_block(b"wrong dp")
    broken = rsa_job(env, PK_RING, pk.PRIVATE, key.wrapped_record(env.device_key, dp=key.dp ^ 0x10), block, writable=False)
    good = rsa_job(env, PK_RING, pk.PRIVATE, key.wrapped_record(env.device_key), block)
    assert_statuses([broken, good], [H.ST_FAULT_CHECK, H.ST_SUCCESS])
    await run(env)
    assert result(env, broken) == bytes(key.length), "a failed job wrote its destination"
    env.finish()


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def input_not_below_n(dut):
    env = await pka_env(dut, seed=404)
    key = pk.RsaKey.generate(RSA_BITS)
    record = key.public_record()
    wrapped = key.wrapped_record(env.device_key)
    inputs = [key.n, key.n + 1, 2**RSA_BITS - 1]
    jobs = [rsa_job(env, PK_RING, pk.PUBLIC, record, value.to_bytes(key.length, "big"), writable=False) for value in inputs]
    jobs.append(rsa_job(env, PK_RING, pk.PRIVATE, wrapped, key.n.to_bytes(key.length, "big"), writable=False))
    jobs.append(rsa_job(env, PK_RING, pk.PUBLIC, record, (key.n - 1).to_bytes(key.length, "big")))
    assert_statuses(jobs, [H.ST_MALFORMED] * 4 + [H.ST_SUCCESS])
    await run(env)
    env.finish()


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def malformed_rules(dut):
    env = await pka_env(dut, seed=405)
    key = pk.RsaKey.generate(RSA_BITS)
    record = key.public_record()
    block = key.signature_block(b"malformed")
    cases = {
        "operation 2": {"operation": 2},
        "operation 255": {"operation": 255},
        "curve 1": {"curve": 1},
        "size 1000": {"size_bits": 1000},
        "size 896": {"size_bits": 896},
        "size 4224": {"size_bits": 4224},
        "size 0": {"size_bits": 0},
        "size 1025": {"size_bits": 1025},
        "flags bit 7": {"flags": 0x80},
        "byte 2": {"patch": {2: 1}},
        "byte 3": {"patch": {3: 0x80}},
        "byte 12": {"patch": {12: 1}},
        "byte 15": {"patch": {15: 0x40}},
        "byte 40": {"patch": {40: 1}},
        "byte 52": {"patch": {52: 0x10}},
        "byte 63": {"patch": {63: 0x80}},
    }
    jobs = []
    for name, change in cases.items():
        options = dict(change)
        operation = options.pop("operation", pk.PUBLIC)
        job = rsa_job(env, PK_RING, operation, record, block, writable=False, **options)
        assert job.status == H.ST_MALFORMED, name
        jobs.append(job)
    good = rsa_job(env, PK_RING, pk.PUBLIC, record, block)
    assert good.status == H.ST_SUCCESS
    await run(env)
    env.finish()


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def bus_errors(dut):
    env = await pka_env(dut, seed=406)
    key = pk.RsaKey.generate(RSA_BITS)
    wrapped = key.wrapped_record(env.device_key)
    record = key.public_record()
    block = key.signature_block(b"bus errors")
    jobs = [
        rsa_job(env, PK_RING, pk.PRIVATE, wrapped, block, writable=False, errors=[("key", SLVERR)]),
        rsa_job(env, PK_RING, pk.PUBLIC, record, block, writable=False, errors=[("key", DECERR)]),
        rsa_job(env, PK_RING, pk.PUBLIC, record, block, writable=False, errors=[("input", SLVERR)]),
        rsa_job(env, PK_RING, pk.PUBLIC, record, block, errors=[("result", SLVERR)]),
        rsa_job(env, PK_RING, pk.PRIVATE, wrapped, block, errors=[("result", DECERR)]),
    ]
    jobs.append(rsa_job(env, PK_RING, pk.PUBLIC, record, block))
    assert_statuses(jobs, [H.ST_BUS_ERROR] * 5 + [H.ST_SUCCESS])
    await run(env)
    env.finish()


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def corrupted_wrapped_key(dut):
    env = await pka_env(dut, seed=407)
    key = pk.RsaKey.generate(RSA_BITS)
    block = key.signature_block(b"unwrap")
    wrapped = bytearray(key.wrapped_record(env.device_key))
    wrapped[len(wrapped) // 2] ^= 0x01
    jobs = [
        rsa_job(env, PK_RING, pk.PRIVATE, bytes(wrapped), block, writable=False),
        rsa_job(env, PK_RING, pk.PRIVATE, key.wrapped_record(bytes(32)), block, writable=False),
        rsa_job(env, PK_RING, pk.PRIVATE, key.wrapped_record(env.device_key), block),
    ]
    assert_statuses(jobs, [H.ST_KEY_UNWRAP_FAIL, H.ST_KEY_UNWRAP_FAIL, H.ST_SUCCESS])
    await run(env)
    env.finish()


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def unaligned_buffers(dut):
    env = await pka_env(dut, seed=408)
    key = pk.RsaKey.generate(RSA_BITS)
    message = b"any alignment"
    jobs = [
        rsa_job(env, PK_RING, pk.PUBLIC, key.public_record(), key.package_signature(message), offsets=offsets)
        for offsets in ((8, 3, 17), (40, 61, 1), (1, 33, 50))
    ]
    assert_statuses(jobs, [H.ST_SUCCESS] * 3)
    await run(env)
    env.finish()


# PKA jobs beside ESP traffic, or refused where the PKA is left out
@cocotb.test(timeout_time=80, timeout_unit="ms")
async def pka_beside_esp(dut):
    esp_rings = (0, 1, 2, 3)
    env = await pka_env(dut, seed=409, rings=esp_rings + (PK_RING, PK_RING + 1))
    rng = env.rng
    outbound = [sa_fields(rng, 4100 + ring, tunnel=True, esn=True) for ring in (0, 1)]
    inbound = [sa_fields(rng, 4102 + ring, inbound=True, tunnel=True, replay=True) for ring in (0, 1)]
    await add_sas(env, 0, outbound + inbound)

    key = pk.RsaKey.generate(RSA_BITS)
    wrapped = key.wrapped_record(env.device_key)
    refused = not pka_built()
    pk_jobs = []
    for round_number in range(2):
        message = f"round {round_number}".encode()
        pk_jobs.append(rsa_job(env, PK_RING, pk.PRIVATE, wrapped, key.signature_block(message), writable=not refused))
        pk_jobs.append(rsa_job(env, PK_RING + 1, pk.PUBLIC, key.public_record(), key.package_signature(message), writable=not refused))
    esp_jobs = []
    for seq in range(1, 41):
        esp_jobs.append(env.esp_out(seq % 2, outbound[seq % 2].index, inner_packet(rng, rng.randrange(64, 1500)), slack=128))
        fields = inbound[seq % 2]
        esp_jobs.append(env.esp_in(2 + seq % 2, fields.index, inbound_packet(fields, inner_packet(rng, rng.randrange(64, 1500)), seq)))
    assert_statuses(pk_jobs, [H.ST_MALFORMED if refused else H.ST_SUCCESS] * len(pk_jobs))
    assert_statuses(esp_jobs, [H.ST_SUCCESS] * len(esp_jobs))
    await run(env, (PK_RING, PK_RING + 1) + esp_rings)
    env.finish()


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def pk_opcodes_without_pka(dut):
    env = await pka_env(dut, seed=410)
    key = pk.RsaKey.generate(RSA_BITS)
    block = key.signature_block(b"refused")
    if pka_built():
        job = rsa_job(env, PK_RING, pk.PUBLIC, key.public_record(), block)
        assert job.status == H.ST_SUCCESS
    else:
        jobs = [rsa_job(env, PK_RING, pk.PUBLIC, key.public_record(), block, writable=False)]
        jobs.append(rsa_job(env, PK_RING, pk.PRIVATE, key.wrapped_record(env.device_key), block, writable=False))
        for opcode in (H.OP_PK_ECDSA, H.OP_PK_ECDH):
            for operation in (0, 1):
                jobs.append(rsa_job(env, PK_RING, operation, bytes(64), bytes(64), writable=False, opcode=opcode,
                                    size_bits=256, curve=1))
        assert_statuses(jobs, [H.ST_MALFORMED] * len(jobs))
    await run(env)
    env.finish()
