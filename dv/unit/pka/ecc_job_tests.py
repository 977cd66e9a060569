"""PKA unit: ECDSA and ECDH jobs from job port to completion, with the testbench as DMA, key
store and DRBG random port, checked against the cryptography package."""

import hashlib
import os
import random

import cocotb
from cocotb.triggers import ClockCycles, Event, FallingEdge, First, RisingEdge

from model import ecc
from model.ecc import P256, P384
from pka_job_tests import (DEVICE_KEY, DST_ADDR, KEY_ADDR, SRC_ADDR, ST_BUS_ERROR, ST_FAULT_CHECK,
                           ST_KEY_UNWRAP_FAIL, ST_MALFORMED, ST_SUCCESS, PkaUnit)

ST_ICV_MISMATCH = 1
# Job limits about twice the longest job of each curve (verify), so that a hung job fails soon
JOB_CYCLES = {P256.code: 6_000_000, P384.code: 12_000_000}
LONG = os.environ.get("ARR_LONG") == "1"


class EccUnit(PkaUnit):
    """Adds the DRBG random port: words are offered in order, each 128 bits with a fault flag."""

    def __init__(self, dut, seed):
        super().__init__(dut, seed)
        self.random_words = []
        self.random_taken = []
        self.hold_random = False
        self.random_changed = Event()

    async def reset(self):
        await super().reset()
        cocotb.start_soon(self._random_port())

    def offer(self, words, fault_at=None):
        self.random_words = [(word, index == fault_at) for index, word in enumerate(words)]
        self.random_taken = []
        self.random_changed.set()

    def hold(self, held):
        self.hold_random = held
        self.random_changed.set()

    async def _random_port(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            if self.hold_random or not self.random_words:
                dut.drbg_pka_rand_valid.value = 0
                self.random_changed.clear()
                await self.random_changed.wait()
                continue
            word, fault = self.random_words[0]
            dut.drbg_pka_rand.value = (word << 1) | int(fault)
            dut.drbg_pka_rand_valid.value = 1
            if not int(dut.pka_drbg_rand_ready.value):
                # A new offer replaces a word left over from a job that stopped taking them
                self.random_changed.clear()
                await First(RisingEdge(dut.pka_drbg_rand_ready), self.random_changed.wait())
                if self.random_changed.is_set():
                    continue
            await RisingEdge(dut.clk)
            if int(dut.pka_drbg_rand_ready.value):
                self.random_taken.append(self.random_words.pop(0)[0])

    def random_for(self, curve, operation):
        count = {ecc.OP_ECDSA_SIGN: 1 + curve.nonce_words(), ecc.OP_ECDH_KEYGEN: 1,
                 ecc.OP_ECDH_SHARED: 1}.get(operation, 0)
        return [self.rng.getrandbits(ecc.RANDOM_WORD_BITS) for _ in range(count)]

    async def ecc_job(self, curve, operation, key, data=b"", words=None, fault_at=None, job_id=9):
        self.place(KEY_ADDR, key)
        self.place(SRC_ADDR, data)
        self.writes.clear()
        self.offer(self.random_for(curve, operation) if words is None else words, fault_at)
        status, out_len, cycles = await self.run_job(job_id, operation, curve.bits, curve.code, limit=JOB_CYCLES[curve.code])
        return status, out_len, cycles


def digest_input(curve, message):
    digest = hashlib.new(curve.hash_algorithm.name, message).digest()
    return ecc.hash_input(curve, digest)


async def sign_case(unit, curve):
    dut = unit.dut
    d = unit.rng.randrange(1, curve.n)
    e_bytes = digest_input(curve, b"sign me")
    words = unit.random_for(curve, ecc.OP_ECDSA_SIGN)
    status, out_len, cycles = await unit.ecc_job(curve, ecc.OP_ECDSA_SIGN, ecc.private_record(DEVICE_KEY, curve, d),
                                                 e_bytes, words)
    assert (status, out_len) == (ST_SUCCESS, 2 * curve.size)
    signature = unit.writes[DST_ADDR]
    r = int.from_bytes(signature[: curve.size], "big")
    s = int.from_bytes(signature[curve.size:], "big")
    x, y = ecc.public_point(curve, d)
    assert ecc.signature_valid(curve, x, y, e_bytes, r, s), "the package's verifier refuses the signature"
    k = ecc.expected_nonce(curve, words)
    assert (r, s) == ecc.expected_signature(curve, d, int.from_bytes(e_bytes, "big"), k)
    assert unit.random_taken == words
    dut._log.info("%s ECDSA sign job: %d cycles from job to completion", curve.name, cycles)


async def verify_case(unit, curve, tamper):
    dut = unit.dut
    d = unit.rng.randrange(1, curve.n)
    e_bytes = digest_input(curve, b"verify me")
    r, s = ecc.sign(curve, d, e_bytes)
    x, y = ecc.public_point(curve, d)
    e = int.from_bytes(e_bytes, "big")
    if tamper == "s":
        s ^= 1 << unit.rng.randrange(curve.bits - 1)
    elif tamper == "e":
        e ^= 1 << unit.rng.randrange(curve.bits)
    expected = ecc.signature_valid(curve, x, y, e.to_bytes(curve.size, "big"), r, s)
    assert expected == (tamper is None)
    status, out_len, cycles = await unit.ecc_job(curve, ecc.OP_ECDSA_VERIFY, ecc.public_record(curve, x, y),
                                                 ecc.big_endian(curve, e, r, s))
    assert (status, out_len) == ((ST_SUCCESS, 0) if expected else (ST_ICV_MISMATCH, 0))
    assert unit.writes == {}
    assert unit.random_taken == []
    dut._log.info("%s ECDSA verify job (%s): %d cycles", curve.name, "valid" if expected else "invalid", cycles)


@cocotb.test()
async def ecdsa_sign_p256(dut):
    """P-256 sign: the signature is the FIPS 186-5 one for the nonce drawn from the random
    words, and the package's verifier accepts it."""
    unit = EccUnit(dut, 61)
    await unit.reset()
    await sign_case(unit, P256)


@cocotb.test()
async def ecdsa_verify_p256(dut):
    """P-256 verify of the package's signature succeeds and writes nothing."""
    unit = EccUnit(dut, 62)
    await unit.reset()
    await verify_case(unit, P256, None)


@cocotb.test()
async def ecdsa_verify_p256_changed(dut):
    """P-256 verify of the package's signature with one bit of s changed completes with ICV
    mismatch."""
    unit = EccUnit(dut, 63)
    await unit.reset()
    await verify_case(unit, P256, "s")


@cocotb.test()
async def ecdh_keygen_timing(dut):
    """P-256 key generation gives the package's public key, and two private scalars with the
    same random words take the same number of cycles."""
    unit = EccUnit(dut, 64)
    await unit.reset()
    words = unit.random_for(P256, ecc.OP_ECDH_KEYGEN)
    cycle_counts = []
    for d in (unit.rng.randrange(1, P256.n), 1 + unit.rng.getrandbits(32)):
        status, out_len, cycles = await unit.ecc_job(P256, ecc.OP_ECDH_KEYGEN, ecc.private_record(DEVICE_KEY, P256, d),
                                                     words=list(words))
        assert (status, out_len) == (ST_SUCCESS, 2 * P256.size)
        assert unit.writes == {DST_ADDR: ecc.big_endian(P256, *ecc.public_point(P256, d))}
        cycle_counts.append(cycles)
    assert cycle_counts[0] == cycle_counts[1], f"cycle count depends on the scalar: {cycle_counts}"
    dut._log.info("P-256 ECDH key generation job: %d cycles", cycle_counts[0])


@cocotb.test()
async def ecdh_shared_held_random(dut):
    """P-256 shared secret equals the package's exchange. The job waits while the random port
    has no word, and the operand memory is clear afterwards."""
    unit = EccUnit(dut, 65)
    await unit.reset()
    d = unit.rng.randrange(1, P256.n)
    peer = unit.rng.randrange(1, P256.n)
    px, py = ecc.public_point(P256, peer)
    unit.hold(True)
    job = cocotb.start_soon(unit.ecc_job(P256, ecc.OP_ECDH_SHARED, ecc.private_record(DEVICE_KEY, P256, d),
                                         ecc.big_endian(P256, px, py)))
    await ClockCycles(dut.clk, 5000)
    assert not job.done() and unit.random_taken == []
    unit.hold(False)
    status, out_len, cycles = await job
    assert (status, out_len) == (ST_SUCCESS, P256.size)
    assert unit.writes == {DST_ADDR: ecc.shared_secret(P256, d, px, py)}
    dut._log.info("P-256 ECDH shared secret job: %d cycles with 5,000 held", cycles)
    for bank in range(8):
        memory = dut.core.memory.g_bank[bank].ram.gen_flops.memory
        for offset in range(0, 1024, 5):
            assert int(memory[offset].value) == 0, f"bank {bank} word {offset} not cleared"


@cocotb.test()
async def ecc_job_failures(dut):
    """Each early failure completes with its status and writes nothing: off-curve points,
    coordinates not below p, scalars of 0 and n, r or s out of range, a corrupted wrap, a
    faulty random word, a key read error, and descriptor rules."""
    unit = EccUnit(dut, 66)
    await unit.reset()
    curve = P256
    d = unit.rng.randrange(1, curve.n)
    x, y = ecc.public_point(curve, d)
    private = ecc.private_record(DEVICE_KEY, curve, d)
    e_bytes = digest_input(curve, b"failures")
    r, s = ecc.sign(curve, d, e_bytes)
    e = int.from_bytes(e_bytes, "big")

    async def expect(status, operation, key, data=b"", fault_at=None, curve_code=None, size=None):
        unit.place(KEY_ADDR, key)
        unit.place(SRC_ADDR, data)
        unit.writes.clear()
        unit.offer(unit.random_for(curve, operation), fault_at)
        code = curve.code if curve_code is None else curve_code
        result = await unit.run_job(3, operation, size or curve.bits, code, limit=JOB_CYCLES[P384.code])
        assert result[:2] == (status, 0), f"operation {operation:#x}: {result[:2]} instead of {status}"
        assert unit.writes == {}

    shared, verify, keygen, sign = ecc.OP_ECDH_SHARED, ecc.OP_ECDSA_VERIFY, ecc.OP_ECDH_KEYGEN, ecc.OP_ECDSA_SIGN
    assert not curve.on_curve(x, y ^ 1)
    await expect(ST_MALFORMED, shared, private, ecc.big_endian(curve, x, y ^ 1))
    await expect(ST_MALFORMED, shared, private, ecc.big_endian(curve, curve.p, y))
    await expect(ST_MALFORMED, shared, private, ecc.big_endian(curve, 0, 0))
    await expect(ST_MALFORMED, verify, ecc.public_record(curve, x ^ 2, y), ecc.big_endian(curve, e, r, s))
    for scalar in (0, curve.n, curve.n + 1):
        await expect(ST_MALFORMED, keygen, ecc.private_record(DEVICE_KEY, curve, scalar))
    for bad_r, bad_s in ((0, s), (curve.n, s), (r, 0), (r, curve.n + 3)):
        await expect(ST_ICV_MISMATCH, verify, ecc.public_record(curve, x, y), ecc.big_endian(curve, e, bad_r, bad_s))

    blob = bytearray(private)
    blob[9] ^= 0x10
    await expect(ST_KEY_UNWRAP_FAIL, sign, bytes(blob), e_bytes)
    await expect(ST_FAULT_CHECK, sign, private, e_bytes, fault_at=2)
    await expect(ST_FAULT_CHECK, keygen, private, fault_at=0)
    unit.read_error_at = KEY_ADDR
    await expect(ST_BUS_ERROR, keygen, bytes(blob))
    unit.read_error_at = None

    await expect(ST_MALFORMED, sign, private, e_bytes, curve_code=2)
    await expect(ST_MALFORMED, sign, private, e_bytes, curve_code=3, size=256)
    await expect(ST_MALFORMED, sign, private, e_bytes, curve_code=0)
    await expect(ST_MALFORMED, 0x42, private, e_bytes)
    await expect(ST_MALFORMED, 0x82, private, e_bytes)


@cocotb.test(skip=not LONG)
async def ecc_p384_jobs(dut):
    """P-384 sign, verify and shared secret (ARR_LONG=1)."""
    unit = EccUnit(dut, 71)
    await unit.reset()
    await sign_case(unit, P384)
    await verify_case(unit, P384, None)
    d, peer = unit.rng.randrange(1, P384.n), unit.rng.randrange(1, P384.n)
    px, py = ecc.public_point(P384, peer)
    status, out_len, cycles = await unit.ecc_job(P384, ecc.OP_ECDH_SHARED, ecc.private_record(DEVICE_KEY, P384, d),
                                                 ecc.big_endian(P384, px, py))
    assert (status, out_len) == (ST_SUCCESS, P384.size)
    assert unit.writes == {DST_ADDR: ecc.shared_secret(P384, d, px, py)}
    dut._log.info("P-384 ECDH shared secret job: %d cycles", cycles)
