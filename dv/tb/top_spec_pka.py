"""RSA jobs at the top level, written from the interface specification."""

import os

import cocotb
from cocotb.utils import get_sim_time
from cryptography.hazmat.primitives.asymmetric import ec, utils

from axi_mem import DECERR, SLVERR
from common import sim
from driver import CLOCK_NS, inner_packet, inbound_packet, sa_fields
from model import pk
from model.drbg import CtrDrbg
from model.header import H
from top_drbg import Entropy, healthy_stream, instantiate
from top_esp import add_sas, bring_up

RSA_BITS = 1024
PK_RING = 60
LONG_STALL = 400_000
RSA_4096_STALL = 4_000_000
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


async def report_progress(env, every):
    while True:
        await env.memory.wait_cycles(every)
        env.dut._log.info("cycle %d, %d records", env.memory.cycle, sum(env.scoreboard.completed.values()))


async def run(env, rings=(PK_RING,), stall_cycles=LONG_STALL):
    for number in rings:
        await env.doorbell(number)
    # long runs say how far they are
    progress = cocotb.start_soon(report_progress(env, 500_000)) if stall_cycles > LONG_STALL else None
    await env.wait_done(timeout_cycles=max(3_000_000, 8 * stall_cycles), stall_cycles=stall_cycles)
    if progress is not None:
        progress.cancel()


class HeldEntropy(Entropy):
    """Entropy port that goes quiet on request."""

    async def run(self):
        self.feed = cocotb.start_soon(super().run())

    def stop(self):
        self.feed.cancel()
        self.dut.entropy_valid.value = 0


async def instantiate_drbg(env):
    """Bring the DRBG up, so that ECC jobs get their random words, and return its model.

    The entropy port is switched off afterwards, because its per-cycle driver would slow a
    million-cycle ECC job down and the DRBG reseeds only after 1,024 generate requests."""
    source = HeldEntropy(env.dut, healthy_stream(env.rng, 20_000), seed=env.rng.getrandbits(16))
    drbg = CtrDrbg(source.stream, H.DRBG_RESEED_INTERVAL_DEFAULT)
    await instantiate(env, source, drbg)
    source.stop()
    return drbg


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


# RSA-2048 private also runs in target 3, but that case is a strict expected failure while the
# target is missed, so it cannot show a wrong result
@cocotb.test(timeout_time=400, timeout_unit="ms")
async def rsa_2048_and_4096(dut):
    env = await pka_env(dut, seed=416)
    for bits in (2048, 4096):
        key = pk.RsaKey.generate(bits)
        message = f"RSA-{bits} signature".encode()
        sign = rsa_job(env, PK_RING, pk.PRIVATE, key.wrapped_record(env.device_key), key.signature_block(message),
                       size_bits=bits)
        if bits == 2048:
            public = rsa_job(env, PK_RING, pk.PUBLIC, key.public_record(), key.package_signature(message), size_bits=bits)
            assert public.output == key.signature_block(message)
        else:
            secret = env.rng.randbytes(32)
            public = rsa_job(env, PK_RING, pk.PUBLIC, key.public_record(), key.encryption_block(secret, env.rng),
                             size_bits=bits)
        assert_statuses([sign, public], [H.ST_SUCCESS] * 2)
        assert sign.output == key.package_signature(message)
        await run(env, stall_cycles=RSA_4096_STALL)
        key.package_verify(result(env, sign), message)
        if bits == 4096:
            assert key.package_decrypt(result(env, public)) == secret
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
def off_curve_point(env, curve):
    """A point below p that is not on the curve."""
    while True:
        x, y = env.rng.randrange(curve.p), env.rng.randrange(curve.p)
        if not curve.on_curve(x, y):
            return x, y


def check_signature(env, drbg, curve, job, d, qx, qy, e):
    """The signature verifies under Q, and its nonce is made of the DRBG's random words."""
    raw = result(env, job)
    r, s = int.from_bytes(raw[: curve.length], "big"), int.from_bytes(raw[curve.length :], "big")
    assert pk.package_verify(curve, qx, qy, e, r, s), f"signature on ring {job.ring} desc {job.index} does not verify"
    k = pk.signature_nonce(curve, d, int.from_bytes(e, "big"), r, s)
    found = pk.find_nonce(drbg, curve, k)
    assert found is not None, f"{curve.name} nonce 0x{k:x} is not made of DRBG output words"
    env.dut._log.info("%s nonce from DRBG output blocks %s (requests of %d blocks)", curve.name, found[1], found[0])


async def whole_ecc_jobs(dut, curve, seed, corrupted_verify=True, keygen=True):
    """One of each ECC job that runs its ladder, and the off-curve inputs that end before it."""
    env = await pka_env(dut, seed=seed)
    drbg = await instantiate_drbg(env)
    d, private, public, (qx, qy) = ecc_key(env, curve)
    e = env.rng.randbytes(curve.length)
    value = int.from_bytes(e, "big")
    r, s = package_signature(curve, d, e)
    assert 0 < s ^ 1 < curve.n
    peer = env.rng.randrange(1, curve.n)
    px, py = pk.package_point(curve, peer)
    bad_x, bad_y = off_curve_point(env, curve)

    # the sign goes first, so that its nonce words are the first the PKA takes after the blinding word
    sign = ecc_job(env, PK_RING, pk.ECDSA_SIGN, curve, private, [value])
    jobs = [
        sign,
        ecc_job(env, PK_RING, pk.ECDSA_VERIFY, curve, public, [value, r, s]),
        ecc_job(env, PK_RING, pk.ECDH_SHARED, curve, private, [px, py]),
        ecc_job(env, PK_RING, pk.ECDH_SHARED, curve, private, [bad_x, bad_y], writable=False),
        ecc_job(env, PK_RING, pk.ECDSA_VERIFY, curve, pk.ecc_public_record(curve, bad_x, bad_y), [value, r, s]),
    ]
    wanted = [H.ST_SUCCESS] * 3 + [H.ST_MALFORMED] * 2
    if corrupted_verify:
        jobs.append(ecc_job(env, PK_RING, pk.ECDSA_VERIFY, curve, public, [value, r, s ^ 1]))
        wanted.append(H.ST_ICV_MISMATCH)
    if keygen:
        jobs.append(ecc_job(env, PK_RING, pk.ECDH_KEYGEN, curve, private, []))
        wanted.append(H.ST_SUCCESS)
        assert jobs[-1].output == pk.be(qx, curve) + pk.be(qy, curve)
    assert_statuses(jobs, wanted)
    assert jobs[2].output == pk.package_shared(curve, peer, qx, qy)

    start = get_sim_time("ns")
    await run(env, stall_cycles=ECC_STALL)
    dut._log.info("%s: %d jobs in %d cycles from the doorbell", curve.name, len(jobs), (get_sim_time("ns") - start) // CLOCK_NS)
    env.finish()
    check_signature(env, drbg, curve, sign, d, qx, qy, e)


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def ecdsa_and_ecdh_p256(dut):
    await whole_ecc_jobs(dut, pk.P256, seed=411)


# A P-384 verify takes about 2.9 million cycles, so the long stage leaves out the second one
# and the key generation, whose paths the P-256 case takes
@cocotb.test(timeout_time=40, timeout_unit="ms")
async def ecdsa_and_ecdh_p384(dut):
    await whole_ecc_jobs(dut, pk.P384, seed=413, corrupted_verify=False, keygen=False)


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
    await env.memory.wait_cycles(4000)

    # nothing of the old jobs may land once the soft reset is done
    await env.soft_reset()
    env.memory.disallow_writes(f"pk{env.epoch}")
    env.memory.disallow_writes(f"cq{PK_RING}")
    env.epoch += 1
    settled = len(env.memory.write_log)
    await env.memory.wait_cycles(3000)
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
    for number in (PK_RING, PK_RING + 1):
        await env.doorbell(number)

    # This SA is added while the private key record is unwrapped, which uses the key store's AES core
    # as well. Only ring 3 uses it, behind its sa_add, because the block fetches rings in any order.
    await env.memory.wait_cycles(3000)
    late = sa_fields(rng, 4104, tunnel=True)
    esp_jobs = [env.sa_add(3, late)]
    for seq in range(1, 41):
        esp_jobs.append(env.esp_out(seq % 2, outbound[seq % 2].index, inner_packet(rng, rng.randrange(64, 1500)), slack=128))
        fields = inbound[seq % 2]
        esp_jobs.append(env.esp_in(2 + seq % 2, fields.index, inbound_packet(fields, inner_packet(rng, rng.randrange(64, 1500)), seq)))
        if seq % 4 == 0:
            esp_jobs.append(env.esp_out(3, late.index, inner_packet(rng, rng.randrange(64, 1400))))
    assert_statuses(pk_jobs, [H.ST_MALFORMED if refused else H.ST_SUCCESS] * len(pk_jobs))
    assert_statuses(esp_jobs, [H.ST_SUCCESS] * len(esp_jobs))
    for number in esp_rings:
        await env.doorbell(number)

    # the ESP rings must not wait for the private job
    await env.wait_done(list(esp_rings), timeout_cycles=300_000)
    if not refused:
        assert env.scoreboard.outstanding(PK_RING) == 1, "ESP rings waited on the PKA"
    await run(env, (PK_RING, PK_RING + 1))
    env.finish()


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def pk_opcodes_refused(dut):
    env = await pka_env(dut, seed=410, rings=(PK_RING, PK_RING + 1))
    rng = env.rng
    key = pk.RsaKey.generate(RSA_BITS)
    block = key.signature_block(b"refused")

    # operation, curve and size that break a rule in either build, posted on either ring
    broken = {
        H.OP_PK_RSA: ((0x41, 0, 1024), (1, 0, 1000), (0, 3, 1024)),
        H.OP_PK_ECDSA: ((0, 1, 256), (1, 2, 384), (0x42, 1, 256)),
        H.OP_PK_ECDH: ((0, 1, 256), (1, 2, 384), (0x7F, 1, 256)),
    }
    jobs = []
    for opcode, variants in broken.items():
        for operation, curve, size_bits in variants:
            desc = pk.pk_descriptor(opcode, env.next_cookie(), operation, size_bits, 0x7000_0000, 0x7100_0000,
                                    0x7200_0000, curve=curve)
            jobs.append(env.post(PK_RING + rng.randrange(2), desc))
    jobs.append(rsa_job(env, PK_RING, pk.PUBLIC, key.public_record(), block, writable=False,
                        patch={40 + rng.randrange(24): 1}))

    # valid jobs, refused only where the PKA is left out
    if pka_built():
        good = rsa_job(env, PK_RING + 1, pk.PUBLIC, key.public_record(), block)
        assert good.status == H.ST_SUCCESS
    else:
        jobs.append(rsa_job(env, PK_RING, pk.PUBLIC, key.public_record(), block, writable=False))
        jobs.append(rsa_job(env, PK_RING, pk.PRIVATE, key.wrapped_record(env.device_key), block, writable=False))
        for operation in (pk.ECDSA_SIGN, pk.ECDSA_VERIFY, pk.ECDH_KEYGEN, pk.ECDH_SHARED):
            values = [1] * (pk.ecc_lengths(pk.P256, operation)[1] // pk.P256.length)
            jobs.append(ecc_job(env, PK_RING, operation, pk.P256, bytes(64), values, writable=False))
    assert_statuses(jobs, [H.ST_MALFORMED] * len(jobs))
    await run(env, (PK_RING, PK_RING + 1))
    env.finish()
