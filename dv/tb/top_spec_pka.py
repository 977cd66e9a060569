"""RSA jobs at the top level, written from the interface specification."""

import os

import cocotb
from cocotb.triggers import ClockCycles
from cryptography.hazmat.primitives.asymmetric import ec, utils

from axi_mem import DECERR, SLVERR
from common import sim
from driver import inner_packet, inbound_packet, sa_fields
from model import pk
from model.header import H
from top_drbg import Entropy, drbg_command, drbg_idle, healthy_stream
from top_esp import add_sas, bring_up

RSA_BITS = 1024
PK_RING = 60
LONG_STALL = 400_000
# The specification sets no ECC figure, so ECC runs allow the unit's longest job (a P-384
# verify, about 2.9 million cycles) between records
ECC_STALL = 6_000_000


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


def pk_job(env, ring, opcode, operation, key_raw, data, out_length, size_bits, writable=True, offsets=(0, 0, 0),
           errors=(), **options):
    """Place the key record, input and result space, inject any bus errors and post the job."""
    key_addr = place(env, key_raw, offsets[0])
    src_addr = place(env, data, offsets[1])
    dst_addr = output(env, max(out_length, 1), writable and out_length > 0, offsets[2])
    spans = {
        "key": (key_addr, len(key_raw), "read"),
        "input": (src_addr, len(data), "read"),
        "result": (dst_addr, out_length, "write"),
    }
    for target, response in errors:
        start, length, kind = spans[target]
        env.memory.inject_error(start, start + length, response, kind)
        env.model.add_bus_error(start, start + length)
    desc = pk.pk_descriptor(opcode, env.next_cookie(), operation, size_bits, key_addr, src_addr, dst_addr, **options)
    job = env.post(ring, desc)
    job.dst_addr = dst_addr
    job.dst_length = out_length
    return job


def rsa_job(env, ring, operation, key_raw, block, opcode=None, size_bits=RSA_BITS, **options):
    return pk_job(env, ring, opcode or H.OP_PK_RSA, operation, key_raw, block, len(block), size_bits, **options)


def ecc_job(env, ring, operation, curve, key_raw, values, **options):
    opcode = H.OP_PK_ECDSA if operation in (pk.ECDSA_SIGN, pk.ECDSA_VERIFY) else H.OP_PK_ECDH
    opcode = options.pop("opcode", opcode)
    data = b"".join(pk.be(value, curve) for value in values)
    out_length = pk.ecc_lengths(curve, operation)[2]
    code = options.pop("curve_code", curve.code)
    size_bits = options.pop("size_bits", curve.bits)
    return pk_job(env, ring, opcode, operation, key_raw, data, out_length, size_bits, curve=code, **options)


def result(env, job):
    return env.memory.read(job.dst_addr, job.dst_length)


async def run(env, rings=(PK_RING,), stall_cycles=LONG_STALL):
    for number in rings:
        await env.doorbell(number)
    await env.wait_done(timeout_cycles=max(3_000_000, 8 * stall_cycles), stall_cycles=stall_cycles)


async def instantiate_drbg(env):
    """Bring the DRBG up, so that ECC jobs get their random words."""
    source = Entropy(env.dut, healthy_stream(env.rng, 20_000), seed=env.rng.getrandbits(16))
    await drbg_command(env, H.DRBG_CMD_INSTANTIATE)
    status = await drbg_idle(env)
    assert status == H.DRBG_STATUS_INSTANTIATED, f"DRBG_STATUS 0x{status:x} after instantiate"
    env.model.drbg_usable = True
    return source


def ecc_key(env, curve):
    d = env.rng.randrange(1, curve.n)
    qx, qy = pk.package_point(curve, d)
    return d, pk.ecc_private_record(curve, d, env.device_key), pk.ecc_public_record(curve, qx, qy), (qx, qy)


def package_signature(curve, d, e):
    signer = ec.derive_private_key(d, curve.package_curve)
    return utils.decode_dss_signature(signer.sign(e, ec.ECDSA(utils.Prehashed(pk.HASHES[curve.code]()))))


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

    messages = [b"signed message"]
    signatures = [rsa_job(env, PK_RING, pk.PRIVATE, wrapped, key.signature_block(message)) for message in messages]
    secret = env.rng.randbytes(32)
    decrypt = rsa_job(env, PK_RING, pk.PRIVATE, wrapped, key.package_encrypt(secret))
    assert_statuses(signatures + [decrypt], [H.ST_SUCCESS] * 2)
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


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def private_by_crt_2048(dut):
    env = await pka_env(dut, seed=416)
    key = pk.RsaKey.generate(2048)
    message = b"RSA-2048 signature"
    sign = rsa_job(env, PK_RING, pk.PRIVATE, key.wrapped_record(env.device_key), key.signature_block(message), size_bits=2048)
    verify = rsa_job(env, PK_RING, pk.PUBLIC, key.public_record(), key.package_signature(message), size_bits=2048)
    assert_statuses([sign, verify], [H.ST_SUCCESS] * 2)
    assert sign.output == key.package_signature(message)
    await run(env)
    key.package_verify(result(env, sign), message)
    env.finish()


# failures that write nothing
@cocotb.test(timeout_time=60, timeout_unit="ms")
async def inconsistent_crt_key(dut):
    env = await pka_env(dut, seed=403)
    key = pk.RsaKey.generate(RSA_BITS)
    block = key.signature_block(b"wrong dp")
    broken = rsa_job(env, PK_RING, pk.PRIVATE, key.wrapped_record(env.device_key, dp=key.dp ^ 0x10), block, writable=False)
    good = rsa_job(env, PK_RING, pk.PUBLIC, key.public_record(), key.package_signature(b"after the fault"))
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
        rsa_job(env, PK_RING, pk.PUBLIC, key.public_record(), block),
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


# ECDSA and ECDH
async def ecdsa_jobs(dut, curve, seed):
    env = await pka_env(dut, seed=seed)
    await instantiate_drbg(env)
    d, private, public, (qx, qy) = ecc_key(env, curve)
    hashes = [env.rng.randbytes(curve.length) for _ in range(2)]
    signs = [ecc_job(env, PK_RING, pk.ECDSA_SIGN, curve, private, [int.from_bytes(e, "big")]) for e in hashes]

    e = hashes[0]
    value = int.from_bytes(e, "big")
    r, s = package_signature(curve, d, e)
    off_curve = pk.ecc_public_record(curve, qx, (qy + 1) % curve.p)
    verifies = [
        ecc_job(env, PK_RING, pk.ECDSA_VERIFY, curve, public, [value, r, s]),
        ecc_job(env, PK_RING, pk.ECDSA_VERIFY, curve, public, [value, r, s ^ 1]),
        ecc_job(env, PK_RING, pk.ECDSA_VERIFY, curve, public, [value, 0, s]),
        ecc_job(env, PK_RING, pk.ECDSA_VERIFY, curve, public, [value, r, curve.n]),
        ecc_job(env, PK_RING, pk.ECDSA_VERIFY, curve, off_curve, [value, r, s]),
    ]
    assert_statuses(signs, [H.ST_SUCCESS] * 2)
    assert_statuses(verifies, [H.ST_SUCCESS] + [H.ST_ICV_MISMATCH] * 3 + [H.ST_MALFORMED])
    await run(env, stall_cycles=ECC_STALL)
    env.finish()

    for job, e in zip(signs, hashes):
        raw = result(env, job)
        r, s = int.from_bytes(raw[: curve.length], "big"), int.from_bytes(raw[curve.length :], "big")
        assert pk.package_verify(curve, qx, qy, e, r, s), f"signature on ring {job.ring} desc {job.index} does not verify"


async def ecdh_jobs(dut, curve, seed):
    env = await pka_env(dut, seed=seed)
    await instantiate_drbg(env)
    d, private, _, (qx, qy) = ecc_key(env, curve)
    peer = env.rng.randrange(1, curve.n)
    px, py = pk.package_point(curve, peer)
    jobs = [
        ecc_job(env, PK_RING, pk.ECDH_KEYGEN, curve, private, []),
        ecc_job(env, PK_RING, pk.ECDH_SHARED, curve, private, [px, py]),
        ecc_job(env, PK_RING, pk.ECDH_SHARED, curve, private, [px, (py + 1) % curve.p], writable=False),
        ecc_job(env, PK_RING, pk.ECDH_SHARED, curve, private, [curve.p, py], writable=False),
        ecc_job(env, PK_RING, pk.ECDH_KEYGEN, curve, pk.ecc_private_record(curve, 0, env.device_key), [], writable=False),
        ecc_job(env, PK_RING, pk.ECDH_KEYGEN, curve, pk.ecc_private_record(curve, curve.n, env.device_key), [], writable=False),
    ]
    assert_statuses(jobs, [H.ST_SUCCESS] * 2 + [H.ST_MALFORMED] * 4)
    assert jobs[0].output == pk.be(qx, curve) + pk.be(qy, curve)
    assert jobs[1].output == pk.package_shared(curve, peer, qx, qy)
    await run(env, stall_cycles=ECC_STALL)
    env.finish()


@cocotb.test(timeout_time=80, timeout_unit="ms")
async def ecdsa_p256(dut):
    await ecdsa_jobs(dut, pk.P256, seed=411)


@cocotb.test(timeout_time=80, timeout_unit="ms")
async def ecdh_p256(dut):
    await ecdh_jobs(dut, pk.P256, seed=412)


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def ecdsa_p384(dut):
    await ecdsa_jobs(dut, pk.P384, seed=413)


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def ecdh_p384(dut):
    await ecdh_jobs(dut, pk.P384, seed=414)


@cocotb.test(timeout_time=80, timeout_unit="ms")
async def ecc_rules_and_errors(dut):
    env = await pka_env(dut, seed=415)
    curve = pk.P256
    d, private, public, _ = ecc_key(env, curve)
    e = env.rng.randbytes(curve.length)
    value = int.from_bytes(e, "big")
    r, s = package_signature(curve, d, e)

    # the DRBG is not instantiated yet, so every job that takes a random word fails
    early = [
        ecc_job(env, PK_RING, pk.ECDSA_SIGN, curve, private, [value], writable=False),
        ecc_job(env, PK_RING, pk.ECDH_KEYGEN, curve, private, [], writable=False),
        ecc_job(env, PK_RING, pk.ECDSA_VERIFY, curve, public, [value, r, s]),
    ]
    assert_statuses(early, [H.ST_FAULT_CHECK, H.ST_FAULT_CHECK, H.ST_SUCCESS])
    await run(env, stall_cycles=ECC_STALL)
    await instantiate_drbg(env)

    refused = {
        "sign byte on pk_ecdh": dict(operation=pk.ECDSA_SIGN, opcode=H.OP_PK_ECDH),
        "keygen byte on pk_ecdsa": dict(operation=pk.ECDH_KEYGEN, opcode=H.OP_PK_ECDSA),
        "ECC byte on pk_rsa": dict(operation=pk.ECDSA_VERIFY, opcode=H.OP_PK_RSA),
        "operation 0x42": dict(operation=0x42),
        "operation 0x82": dict(operation=0x82, opcode=H.OP_PK_ECDH),
        "curve 0": dict(curve_code=0),
        "curve 3": dict(curve_code=3),
        "P-256 with size 384": dict(size_bits=384),
        "byte 13": dict(patch={13: 1}),
        "byte 47": dict(patch={47: 2}),
    }
    jobs = []
    for name, change in refused.items():
        operation = change.pop("operation", pk.ECDSA_SIGN)
        job = ecc_job(env, PK_RING, operation, curve, private, [value], writable=False, **change)
        assert job.status == H.ST_MALFORMED, name
        jobs.append(job)

    wrapped = bytearray(private)
    wrapped[3] ^= 0x20
    jobs += [
        ecc_job(env, PK_RING, pk.ECDSA_SIGN, curve, bytes(wrapped), [value], writable=False),
        ecc_job(env, PK_RING, pk.ECDSA_SIGN, curve, private, [value], writable=False, errors=[("key", SLVERR)]),
        ecc_job(env, PK_RING, pk.ECDSA_VERIFY, curve, public, [value, r, s], errors=[("input", DECERR)]),
        ecc_job(env, PK_RING, pk.ECDH_KEYGEN, curve, private, [], errors=[("result", SLVERR)]),
        ecc_job(env, PK_RING, pk.ECDH_KEYGEN, curve, private, []),
    ]
    assert_statuses(jobs[len(refused):], [H.ST_KEY_UNWRAP_FAIL] + [H.ST_BUS_ERROR] * 3 + [H.ST_SUCCESS])
    await run(env, stall_cycles=ECC_STALL)
    env.finish()


@cocotb.test(timeout_time=80, timeout_unit="ms")
async def soft_reset_mid_rsa(dut):
    env = await pka_env(dut, seed=417)
    key = pk.RsaKey.generate(RSA_BITS)
    wrapped = key.wrapped_record(env.device_key)
    for message in (b"cut short", b"never started"):
        rsa_job(env, PK_RING, pk.PRIVATE, wrapped, key.signature_block(message))
    await env.doorbell(PK_RING)
    await ClockCycles(dut.clk, 4000)

    # nothing of the old jobs may land once the soft reset is done
    await env.soft_reset()
    env.memory.disallow_writes(f"pk{env.epoch}")
    env.memory.disallow_writes(f"cq{PK_RING}")
    env.epoch += 1
    settled = len(env.memory.write_log)
    await ClockCycles(dut.clk, 3000)
    assert len(env.memory.write_log) == settled, f"writes after soft reset: {env.memory.write_log[settled:settled + 3]}"

    await env.configure()
    await env.setup_ring(PK_RING)
    message = b"after the reset"
    job = rsa_job(env, PK_RING, pk.PRIVATE, wrapped, key.signature_block(message))
    assert job.status == H.ST_SUCCESS
    await run(env)
    key.package_verify(result(env, job), message)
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
    pk_jobs.append(rsa_job(env, PK_RING, pk.PRIVATE, wrapped, key.signature_block(b"beside ESP"), writable=not refused))
    for round_number in range(3):
        message = f"round {round_number}".encode()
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
        for operation in (pk.ECDSA_SIGN, pk.ECDSA_VERIFY, pk.ECDH_KEYGEN, pk.ECDH_SHARED):
            values = [1] * (pk.ecc_lengths(pk.P256, operation)[1] // pk.P256.length)
            jobs.append(ecc_job(env, PK_RING, operation, pk.P256, bytes(64), values, writable=False))
        assert_statuses(jobs, [H.ST_MALFORMED] * len(jobs))
    await run(env)
    env.finish()
