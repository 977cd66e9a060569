"""PKA core: the RSA routines against Python integers and the cryptography package."""

import math
import os
import random

import cocotb
from cryptography.hazmat.primitives.asymmetric import rsa

from pka_env import (FACTOR, HALT_FAULT, HALT_MALFORMED, HALT_OK, MODULUS, RSA_CRT, RSA_PUBLIC,
                     WORK, PkaCore)

# Slots of arr_pka_ucode_pkg: the job's operands, and the result
PRIME, EXPONENT, INPUT, MODULUS_SLOT, PUBLIC_EXPONENT = 0, 1, 2, 3, 3
PRIME_R2, Q_INVERSE, MODULUS_R2 = 0, 2, 3
RESULT = 5


def probable_prime(rng, bits):
    """A prime of exactly bits bits, by Miller-Rabin with 40 random bases."""
    while True:
        candidate = rng.getrandbits(bits) | (3 << (bits - 2)) | 1
        odd, shift = candidate - 1, 0
        while odd % 2 == 0:
            odd, shift = odd // 2, shift + 1
        for _ in range(40):
            x = pow(rng.randrange(2, candidate - 1), odd, candidate)
            if x in (1, candidate - 1):
                continue
            for _ in range(shift - 1):
                x = x * x % candidate
                if x == candidate - 1:
                    break
            else:
                break
        else:
            return candidate


def key_with_exponent(rng, bits, e):
    """An RSA key with public exponent e, which the cryptography package does not generate."""
    while True:
        p, q = probable_prime(rng, bits // 2), probable_prime(rng, bits // 2)
        if p != q and math.gcd(e, (p - 1) * (q - 1)) == 1:
            break
    p, q = max(p, q), min(p, q)
    d = pow(e, -1, (p - 1) * (q - 1))
    numbers = rsa.RSAPrivateNumbers(p, q, d, d % (p - 1), d % (q - 1), pow(q, -1, p),
                                    rsa.RSAPublicNumbers(e, p * q))
    return numbers.private_key()


def crt_layout(bits):
    half = bits // 128
    slot_shift = max(5, (2 * half + 3 - 1).bit_length())
    table_shift = max(4, half.bit_length())
    return half, slot_shift, table_shift


async def load_rsa(core, key, message, dp=None, dq=None):
    numbers = key.private_numbers()
    p, q, n, e = numbers.p, numbers.q, numbers.public_numbers.n, numbers.public_numbers.e
    half = core.half_words
    r_half = 1 << (64 * (half + 1))
    r_full = 1 << (64 * (2 * half + 1))
    await core.write_slot(0, MODULUS, PRIME, p, nprime_of=p)
    await core.write_slot(0, MODULUS, EXPONENT, numbers.dmp1 if dp is None else dp)
    await core.write_slot(0, MODULUS, INPUT, message)
    await core.write_slot(0, MODULUS, MODULUS_SLOT, n, nprime_of=n)
    await core.write_slot(1, MODULUS, PRIME, q, nprime_of=q)
    await core.write_slot(1, MODULUS, EXPONENT, numbers.dmq1 if dq is None else dq)
    await core.write_slot(1, MODULUS, INPUT, message)
    await core.write_slot(1, MODULUS, PUBLIC_EXPONENT, e)
    await core.write_slot(0, FACTOR, PRIME_R2, r_half * r_half % p)
    await core.write_slot(0, FACTOR, Q_INVERSE, numbers.iqmp)
    await core.write_slot(0, FACTOR, MODULUS_R2, r_full * r_full % n)
    await core.write_slot(1, FACTOR, PRIME_R2, r_half * r_half % q)


async def crt_run(dut, core, key, message, dp=None, dq=None):
    await load_rsa(core, key, message, dp, dq)
    status, error, cycles = await core.run(RSA_CRT, limit=6_000_000)
    assert error == 0
    return status, cycles


@cocotb.test()
async def rsa_crt_1024(dut):
    """RSA-1024 private operation by CRT with its check against pow(c, d, n), including edge
    messages, and the same cycle count for every message and exponent of the size."""
    half, slot_shift, table_shift = crt_layout(1024)
    core = PkaCore(dut, half, slot_shift, table_shift)
    await core.reset()
    rng = random.Random(23)
    keys = [rsa.generate_private_key(public_exponent=65537, key_size=1024) for _ in range(2)]
    cycle_counts = set()
    for key in keys:
        numbers = key.private_numbers()
        n, d = numbers.public_numbers.n, numbers.d
        for message in (rng.randrange(n), rng.randrange(n), 0, 1, n - 1):
            status, cycles = await crt_run(dut, core, key, message)
            assert status == HALT_OK
            result = await core.read_value(0, WORK, RESULT, 2 * half)
            assert result == pow(message, d, n), "CRT result differs from pow(c, d, n)"
            cycle_counts.add(cycles)
    assert len(cycle_counts) == 1, f"cycle count depends on the key or message: {cycle_counts}"
    dut._log.info("RSA-1024 CRT with check: %d cycles", cycle_counts.pop())


@cocotb.test()
async def rsa_crt_timing_independent(dut):
    """Exponents of one size with very different bit patterns take the same cycles, whether
    the check passes or finds a fault on either side."""
    half, slot_shift, table_shift = crt_layout(1024)
    core = PkaCore(dut, half, slot_shift, table_shift)
    await core.reset()
    key = rsa.generate_private_key(public_exponent=65537, key_size=1024)
    numbers = key.private_numbers()
    p = numbers.p
    message = 12345
    counts = []
    for dp in (numbers.dmp1, 1, (1 << (p.bit_length() - 1)) - 1, (1 << (p.bit_length() - 2)) | 1):
        _, cycles = await crt_run(dut, core, key, message, dp)
        counts.append(cycles)
    _, cycles = await crt_run(dut, core, key, message, dq=1)
    counts.append(cycles)
    assert len(set(counts)) == 1, f"cycles differ with the exponent: {counts}"


@cocotb.test()
async def rsa_crt_fault_and_malformed(dut):
    """A wrong dp or dq fails the public-exponent check, and an input not below n is malformed."""
    half, slot_shift, table_shift = crt_layout(1024)
    core = PkaCore(dut, half, slot_shift, table_shift)
    await core.reset()
    key = rsa.generate_private_key(public_exponent=65537, key_size=1024)
    numbers = key.private_numbers()
    n = numbers.public_numbers.n
    status, _ = await crt_run(dut, core, key, 99, dp=numbers.dmp1 ^ 2)
    assert status == HALT_FAULT
    status, _ = await crt_run(dut, core, key, 99, dq=numbers.dmq1 ^ 2)
    assert status == HALT_FAULT
    status, _ = await crt_run(dut, core, key, n)
    assert status == HALT_MALFORMED
    status, _ = await crt_run(dut, core, key, 99)
    assert status == HALT_OK


@cocotb.test()
async def rsa_crt_multiple_of_prime(dut):
    """Inputs that are multiples of p or q give pow(c, d, n) and pass the check, although a
    half result may then come out as p or q instead of 0 from the lazy Montgomery products."""
    half, slot_shift, table_shift = crt_layout(1024)
    core = PkaCore(dut, half, slot_shift, table_shift)
    await core.reset()
    rng = random.Random(27)
    for _ in range(2):
        key = rsa.generate_private_key(public_exponent=65537, key_size=1024)
        numbers = key.private_numbers()
        p, q, n, d = numbers.p, numbers.q, numbers.public_numbers.n, numbers.d
        messages = (p, q, rng.randrange(2, q) * p, rng.randrange(2, p) * q, (q - 1) * p, (p - 1) * q)
        for message in messages:
            status, _ = await crt_run(dut, core, key, message)
            assert status == HALT_OK, f"input {message:#x} ended with status {status}"
            result = await core.read_value(0, WORK, RESULT, 2 * half)
            assert result == pow(message, d, n), f"input {message:#x}: CRT result differs from pow(c, d, n)"


@cocotb.test()
async def rsa_public_1024(dut):
    """RSA-1024 public operation against pow(c, e, n), with e = 65537, 3 and 1."""
    half, slot_shift, table_shift = crt_layout(1024)
    core = PkaCore(dut, half, slot_shift, table_shift)
    await core.reset()
    rng = random.Random(24)
    key = rsa.generate_private_key(public_exponent=65537, key_size=1024)
    n = key.private_numbers().public_numbers.n
    for e in (65537, 3, 1):
        message = rng.randrange(n)
        await core.write_slot(0, MODULUS, INPUT, message)
        await core.write_slot(0, MODULUS, MODULUS_SLOT, n, nprime_of=n)
        await core.write_slot(1, MODULUS, PUBLIC_EXPONENT, e)
        r_full = 1 << (64 * (2 * half + 1))
        await core.write_slot(0, FACTOR, MODULUS_R2, r_full * r_full % n)
        status, error, _ = await core.run(RSA_PUBLIC)
        assert (status, error) == (HALT_OK, 0)
        assert await core.read_value(0, WORK, RESULT, 2 * half) == pow(message, e, n)



@cocotb.test()
async def rsa_public_chained_products(dut):
    """The public operation with exponents of all ones, whose squarings each follow a product
    into their own B and so take b0 n' and the top words from it, at 128 to 4,096 bits. Below
    4 issued columns (128 bits) the lane forms them itself."""
    rng = random.Random(28)
    first = True
    for bits in (128, 256, 384, 640, 1024, 2048, 4096):
        half, slot_shift, table_shift = crt_layout(bits)
        core = PkaCore(dut, half, slot_shift, table_shift)
        if first:
            await core.reset()
            first = False
        n = rng.getrandbits(bits) | (1 << (bits - 1)) | 1
        e = (1 << 16) - 1 if bits >= 2048 else (1 << 64) - 1
        messages = [rng.randrange(n)] if bits >= 2048 else [1, n - 1, rng.randrange(n)]
        r_full = 1 << (64 * (2 * half + 1))
        for message in messages:
            await core.write_slot(0, MODULUS, INPUT, message)
            await core.write_slot(0, MODULUS, MODULUS_SLOT, n, nprime_of=n)
            await core.write_slot(1, MODULUS, PUBLIC_EXPONENT, e)
            await core.write_slot(0, FACTOR, MODULUS_R2, r_full * r_full % n)
            status, error, _ = await core.run(RSA_PUBLIC)
            assert (status, error) == (HALT_OK, 0)
            result = await core.read_value(0, WORK, RESULT, 2 * half)
            assert result == pow(message, e, n), f"{bits} bits, input {message:#x}"


measured = {}


SHORT_RUN = os.environ.get("ARR_LONG") != "1"


@cocotb.test(skip=SHORT_RUN)
async def rsa_crt_2048_cycles(dut):
    """RSA-2048 private operation by CRT with its check: result and cycle count."""
    half, slot_shift, table_shift = crt_layout(2048)
    core = PkaCore(dut, half, slot_shift, table_shift)
    await core.reset()
    key = rsa.generate_private_key(public_exponent=65537, key_size=2048)
    numbers = key.private_numbers()
    n, d = numbers.public_numbers.n, numbers.d
    message = random.Random(25).randrange(n)
    status, cycles = await crt_run(dut, core, key, message)
    assert status == HALT_OK
    assert await core.read_value(0, WORK, RESULT, 2 * half) == pow(message, d, n)
    measured["rsa2048_crt"] = cycles
    dut._log.info("RSA-2048 CRT with check: %d cycles from start to halt (target 400,000)", cycles)


@cocotb.test(skip=SHORT_RUN)
async def rsa_crt_2048_target(dut):
    """The RSA-2048 CRT operation with its check takes at most 400,000 cycles on the core."""
    assert "rsa2048_crt" in measured, "rsa_crt_2048_cycles did not run first"
    assert measured["rsa2048_crt"] <= 400_000


# The key record holds e as one 64-bit word. The check's time grows with the one bits of e,
# and 2^61 - 1 is a prime with 61 of them.
@cocotb.test(skip=SHORT_RUN)
async def rsa_crt_2048_long_public_exponent(dut):
    """RSA-2048 CRT with its check for e = 2^31 - 1 and e = 2^61 - 1: results and cycles."""
    half, slot_shift, table_shift = crt_layout(2048)
    core = PkaCore(dut, half, slot_shift, table_shift)
    await core.reset()
    rng = random.Random(41)
    for e in ((1 << 31) - 1, (1 << 61) - 1):
        key = key_with_exponent(rng, 2048, e)
        numbers = key.private_numbers()
        n, d = numbers.public_numbers.n, numbers.d
        message = rng.randrange(n)
        status, cycles = await crt_run(dut, core, key, message)
        assert status == HALT_OK
        assert await core.read_value(0, WORK, RESULT, 2 * half) == pow(message, d, n)
        measured[f"rsa2048_crt_e{e.bit_length()}"] = cycles
        dut._log.info("RSA-2048 CRT with check, e = %#x: %d cycles", e, cycles)


@cocotb.test(skip=SHORT_RUN)
async def rsa_crt_2048_long_exponent_target(dut):
    """The RSA-2048 CRT operation with its check takes at most 400,000 cycles on the core for
    these exponents as well."""
    assert "rsa2048_crt_e61" in measured, "rsa_crt_2048_long_public_exponent did not run first"
    assert measured["rsa2048_crt_e31"] <= 400_000
    assert measured["rsa2048_crt_e61"] <= 400_000


@cocotb.test(skip=SHORT_RUN)
async def rsa_crt_4096(dut):
    """RSA-4096 private operation by CRT with its check, the largest slot and table sizes."""
    half, slot_shift, table_shift = crt_layout(4096)
    core = PkaCore(dut, half, slot_shift, table_shift)
    await core.reset()
    key = rsa.generate_private_key(public_exponent=65537, key_size=4096)
    numbers = key.private_numbers()
    n, d = numbers.public_numbers.n, numbers.d
    message = random.Random(26).randrange(n)
    status, cycles = await crt_run(dut, core, key, message)
    assert status == HALT_OK
    assert await core.read_value(0, WORK, RESULT, 2 * half) == pow(message, d, n)
    dut._log.info("RSA-4096 CRT with check: %d cycles from start to halt", cycles)
