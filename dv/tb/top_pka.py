"""pk_rsa jobs through the whole block, checked against the model and the cryptography package."""

import hashlib
import math
import os

import cocotb
from cryptography.hazmat.primitives import hashes
from cryptography.hazmat.primitives.asymmetric import padding, rsa

from model import layouts, pka
from model.header import H
from top_esp import bring_up

PKA_RINGS = (60, 61)
TARGET3_CYCLES = 400_000
SHA256_PREFIX = bytes.fromhex("3031300d060960864801650304020105000420")


# Keys from the test's own generator, so every run sees the same numbers
def _probable_prime(rng, bits):
    small = (3, 5, 7, 11, 13, 17, 19, 23, 29, 31, 37, 41, 43, 47)
    while True:
        candidate = rng.getrandbits(bits) | (3 << (bits - 2)) | 1
        if any(candidate % prime == 0 for prime in small):
            continue
        odd, shift = candidate - 1, 0
        while odd % 2 == 0:
            odd, shift = odd // 2, shift + 1
        for _ in range(24):
            witness = pow(rng.randrange(2, candidate - 1), odd, candidate)
            if witness in (1, candidate - 1):
                continue
            for _ in range(shift - 1):
                witness = pow(witness, 2, candidate)
                if witness == candidate - 1:
                    break
            else:
                break
        else:
            return candidate


def make_key(rng, bits, e=65537):
    while True:
        p, q = _probable_prime(rng, bits // 2), _probable_prime(rng, bits // 2)
        if p != q and math.gcd(e, (p - 1) * (q - 1)) == 1:
            break
    if p < q:
        p, q = q, p
    d = pow(e, -1, (p - 1) * (q - 1))
    numbers = rsa.RSAPrivateNumbers(p, q, d, d % (p - 1), d % (q - 1), pow(q, -1, p),
                                    rsa.RSAPublicNumbers(e, p * q))
    return numbers.private_key()


def private_record(key, dp=None):
    numbers = key.private_numbers()
    return pka.private_record(numbers.p, numbers.q, numbers.dmp1 if dp is None else dp, numbers.dmq1,
                              numbers.iqmp, numbers.public_numbers.e)


def public_record(key):
    numbers = key.public_key().public_numbers()
    return pka.public_record(numbers.n, numbers.e)


def sign_padding(message, length):
    """EMSA-PKCS1-v1_5 with SHA-256, as the caller of the block pads it."""
    digest_info = SHA256_PREFIX + hashlib.sha256(message).digest()
    return b"\x00\x01" + b"\xff" * (length - len(digest_info) - 3) + b"\x00" + digest_info


def encrypt_padding(rng, message, length):
    filler = bytes(rng.randrange(1, 256) for _ in range(length - len(message) - 3))
    return b"\x00\x02" + filler + b"\x00" + message


# Job posting
def post_rsa(env, ring, operation, size_bits, key_blob, data):
    key_addr, _ = env.place(key_blob)
    src_addr, _ = env.place(data)
    length = size_bits // 8
    dst_addr = env.buffers.take(length + 64, offset=env.rng.randrange(32))
    env.memory.zero(dst_addr, length)
    desc = layouts.pk_descriptor(H.OP_PK_RSA, env.next_cookie(), operation, 0, size_bits, key_addr,
                                 src_addr, dst_addr)
    expected = env.post(ring, desc)
    # Only a successful job may write its result, so any other write is a violation
    if expected.status == H.ST_SUCCESS:
        env.memory.allow_writes(dst_addr, length, f"pka{env.epoch}")
    expected.dst = [(dst_addr, length)]
    return expected


def result_of(env, expected):
    address, length = expected.dst[0]
    return env.memory.read(address, length)


async def pka_bring_up(dut, seed, rings=PKA_RINGS, key=True):
    env = await bring_up(dut, seed=seed, rings=rings, key=key)
    config = await env.regs.read(H.REG_CONFIG)
    env.model.pka_present = bool(config & H.CONFIG_PKA_EN)
    build = os.environ.get("ARR_TOP_BUILD", "top")
    assert env.model.pka_present == (build == "top"), f"CONFIG 0x{config:x} in build {build}"
    return env


async def run_jobs(env, rings, cycles):
    for ring in rings:
        await env.doorbell(ring)
    await env.wait_done(rings, timeout_cycles=cycles, stall_cycles=cycles)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def rsa_without_device_key(dut):
    """With no device key loaded a private job fails its unwrap, and a public one still runs.
    After a zeroize the same holds again."""
    env = await pka_bring_up(dut, seed=83, key=False)
    rng = env.rng
    key = make_key(rng, 1024)
    blob = pka.wrap_record(env.device_key, private_record(key))
    value = rng.randrange(2, key.public_key().public_numbers().n).to_bytes(128, "big")
    refused = post_rsa(env, 60, pka.OP_RSA_PRIVATE, 1024, blob, value)
    public = post_rsa(env, 61, pka.OP_RSA_PUBLIC, 1024, public_record(key), value)
    await run_jobs(env, list(PKA_RINGS), 300_000)
    if env.model.pka_present:
        assert (refused.status, public.status) == (H.ST_KEY_UNWRAP_FAIL, H.ST_SUCCESS)

    await env.load_device_key()
    accepted = post_rsa(env, 60, pka.OP_RSA_PRIVATE, 1024, blob, value)
    await run_jobs(env, [60], 400_000)
    await env.regs.write(H.REG_KEY_CMD, H.KEY_CMD_ZEROIZE)
    env.model.zeroize()
    # The key store clears the keys only after it has walked the whole cache
    for _ in range(4000):
        if not await env.regs.read(H.REG_KEY_STATUS) & (H.KEY_STATUS_LOADED | H.KEY_STATUS_ZEROIZE_BUSY):
            break
        await env.memory.wait_cycles(64)
    else:
        raise AssertionError("zeroize never finished")
    again = post_rsa(env, 60, pka.OP_RSA_PRIVATE, 1024, blob, value)
    await run_jobs(env, [60], 300_000)
    if env.model.pka_present:
        assert (accepted.status, again.status) == (H.ST_SUCCESS, H.ST_KEY_UNWRAP_FAIL)
    env.finish()


async def rsa2048_private_cycles(dut, e):
    """RSA-2048 CRT private with its check, from the doorbell write to the completion record
    write, against 200-cycle reads and 10% ready drops. The result is checked as well."""
    env = await pka_bring_up(dut, seed=86, rings=(60,))
    rng = env.rng
    key = make_key(rng, 2048, e)
    blob = pka.wrap_record(env.device_key, private_record(key))
    message = rng.randbytes(100)
    encoded = sign_padding(message, 256)
    job = post_rsa(env, 60, pka.OP_RSA_PRIVATE, 2048, blob, encoded)
    ring = env.rings[60]
    record_writes = []
    env.memory.on_write(ring.cq_base, 16, lambda address, data: record_writes.append(env.memory.cycle))
    start = env.memory.cycle
    await env.doorbell(60)
    await env.wait_done([60], timeout_cycles=1_000_000, stall_cycles=1_000_000)
    assert job.status == H.ST_SUCCESS and record_writes, "no completion record"
    assert result_of(env, job) == key.sign(message, padding.PKCS1v15(), hashes.SHA256())
    cycles = record_writes[0] - start
    dut._log.info("Target 3: RSA-2048 CRT private with its check, e = 0x%x, %d cycles from doorbell "
                  "to record (target %d)", e, cycles, TARGET3_CYCLES)
    env.finish()
    return cycles


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def target3_rsa2048(dut):
    """Target 3 with the usual public exponent."""
    cycles = await rsa2048_private_cycles(dut, 65537)
    assert cycles <= TARGET3_CYCLES, f"target 3 missed: {cycles} cycles"


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def target3_rsa2048_long_exponent(dut):
    """Target 3 with e = 2^64 - 1, the longest exponent the key record's one word holds. The
    check raises the result to e, so every one bit of e adds a product to the job."""
    e = 2**64 - 1
    cycles = await rsa2048_private_cycles(dut, e)
    assert cycles <= TARGET3_CYCLES, f"target 3 missed for e = 2^64 - 1: {cycles} cycles"
