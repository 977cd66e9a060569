"""ECC jobs at the top level that end before the ladder."""

import cocotb
from cryptography.hazmat.primitives.asymmetric import ec

from axi_mem import SLVERR
from model import pk
from model.header import H
from top_spec_pka import (PK_RING, assert_statuses, ecc_job, ecc_key, instantiate_drbg, off_curve_point,
                          package_signature, pka_env, run)


def peer_point(env, curve):
    peer = ec.generate_private_key(curve.package_curve)
    numbers = peer.public_key().public_numbers()
    return numbers.x, numbers.y


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def ecc_checks_with_random_words(dut):
    env = await pka_env(dut, seed=421)
    await instantiate_drbg(env)
    curve = pk.P256
    d, private, public, (qx, qy) = ecc_key(env, curve)
    e = env.rng.randbytes(curve.length)
    value = int.from_bytes(e, "big")
    r, s = package_signature(curve, d, e)
    px, py = peer_point(env, curve)
    bad_x, bad_y = off_curve_point(env, curve)

    # every shared-secret and key-generation job takes its random word before the routine starts
    jobs = [
        ecc_job(env, PK_RING, pk.ECDH_SHARED, curve, private, [bad_x, bad_y], writable=False),
        ecc_job(env, PK_RING, pk.ECDH_SHARED, curve, private, [px, (py + 1) % curve.p], writable=False),
        ecc_job(env, PK_RING, pk.ECDH_SHARED, curve, private, [px, curve.p], writable=False),
        ecc_job(env, PK_RING, pk.ECDH_SHARED, curve, private, [0, 0], writable=False),
        ecc_job(env, PK_RING, pk.ECDH_KEYGEN, curve, pk.ecc_private_record(curve, 0, env.device_key), [], writable=False),
        ecc_job(env, PK_RING, pk.ECDH_KEYGEN, curve, pk.ecc_private_record(curve, curve.n, env.device_key), [],
                writable=False),
        ecc_job(env, PK_RING, pk.ECDSA_SIGN, curve, pk.ecc_private_record(curve, curve.n + 1, env.device_key), [value],
                writable=False),
    ]
    assert_statuses(jobs, [H.ST_MALFORMED] * 7)

    # verify refuses an off-curve key before the ladder, and r or s out of range after the key check
    jobs += [
        ecc_job(env, PK_RING, pk.ECDSA_VERIFY, curve, pk.ecc_public_record(curve, bad_x, bad_y), [value, r, s]),
        ecc_job(env, PK_RING, pk.ECDSA_VERIFY, curve, pk.ecc_public_record(curve, qx, curve.p - qy + 1), [value, r, s]),
        ecc_job(env, PK_RING, pk.ECDSA_VERIFY, curve, public, [value, 0, s]),
        ecc_job(env, PK_RING, pk.ECDSA_VERIFY, curve, public, [value, r, 0]),
        ecc_job(env, PK_RING, pk.ECDSA_VERIFY, curve, public, [value, curve.n, s]),
        ecc_job(env, PK_RING, pk.ECDSA_VERIFY, curve, public, [value, r, curve.n + 1]),
    ]
    assert_statuses(jobs[7:], [H.ST_MALFORMED] * 2 + [H.ST_ICV_MISMATCH] * 4)
    await run(env)
    env.finish()


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def ecc_p384_checks(dut):
    env = await pka_env(dut, seed=422)
    await instantiate_drbg(env)
    curve = pk.P384
    d, private, public, _ = ecc_key(env, curve)
    e = env.rng.randbytes(curve.length)
    value = int.from_bytes(e, "big")
    r, s = package_signature(curve, d, e)
    px, py = peer_point(env, curve)
    jobs = [
        ecc_job(env, PK_RING, pk.ECDH_SHARED, curve, private, [px, (py + 3) % curve.p], writable=False),
        ecc_job(env, PK_RING, pk.ECDH_SHARED, curve, private, [curve.p, py], writable=False),
        ecc_job(env, PK_RING, pk.ECDH_KEYGEN, curve, pk.ecc_private_record(curve, 0, env.device_key), [], writable=False),
        ecc_job(env, PK_RING, pk.ECDSA_VERIFY, curve, public, [value, r, curve.n]),
    ]
    assert_statuses(jobs, [H.ST_MALFORMED] * 3 + [H.ST_ICV_MISMATCH])
    await run(env)
    env.finish()


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def ecc_unwrap_and_decode(dut):
    env = await pka_env(dut, seed=423)
    curve = pk.P256
    d, private, public, (qx, qy) = ecc_key(env, curve)
    e = env.rng.randbytes(curve.length)
    value = int.from_bytes(e, "big")
    r, s = package_signature(curve, d, e)
    px, py = peer_point(env, curve)

    # no random word is taken while the DRBG is not instantiated
    jobs = [
        ecc_job(env, PK_RING, pk.ECDSA_SIGN, curve, private, [value], writable=False),
        ecc_job(env, PK_RING, pk.ECDH_KEYGEN, curve, private, [], writable=False),
        ecc_job(env, PK_RING, pk.ECDH_SHARED, curve, private, [px, py], writable=False),
        ecc_job(env, PK_RING, pk.ECDSA_VERIFY, curve, public, [value, r, 0]),
    ]
    assert_statuses(jobs, [H.ST_FAULT_CHECK] * 3 + [H.ST_ICV_MISMATCH])

    # a failed unwrap outranks the missing random word
    corrupted = bytearray(private)
    corrupted[len(corrupted) - 1] ^= 0x04
    foreign = pk.ecc_private_record(curve, d, bytes(32))
    p384 = pk.ecc_private_record(pk.P384, d, env.device_key)
    jobs += [
        ecc_job(env, PK_RING, pk.ECDH_KEYGEN, curve, bytes(corrupted), [], writable=False),
        ecc_job(env, PK_RING, pk.ECDSA_SIGN, curve, foreign, [value], writable=False),
        ecc_job(env, PK_RING, pk.ECDH_SHARED, pk.P384, p384[: len(p384) - 8] + bytes(8), [px, py], writable=False),
    ]
    assert_statuses(jobs[4:], [H.ST_KEY_UNWRAP_FAIL] * 3)

    # decode and bus errors
    decoded = {
        "curve 0": dict(curve_code=0),
        "curve 3": dict(curve_code=3),
        "P-256 with size 384": dict(size_bits=384),
        "P-384 code with size 256": dict(curve_code=pk.P384.code),
        "verify byte on pk_ecdh": dict(operation=pk.ECDSA_VERIFY, opcode=H.OP_PK_ECDH),
        "shared byte on pk_ecdsa": dict(operation=pk.ECDH_SHARED, opcode=H.OP_PK_ECDSA),
    }
    for name, change in decoded.items():
        operation = change.pop("operation", pk.ECDSA_SIGN)
        job = ecc_job(env, PK_RING, operation, curve, private, [value], writable=False, **change)
        assert job.status == H.ST_MALFORMED, name
        jobs.append(job)
    jobs += [
        ecc_job(env, PK_RING, pk.ECDSA_VERIFY, curve, public, [value, r, s], errors=[("key", SLVERR)]),
        ecc_job(env, PK_RING, pk.ECDH_SHARED, curve, private, [px, py], writable=False, errors=[("input", SLVERR)]),
    ]
    assert_statuses(jobs[-2:], [H.ST_BUS_ERROR] * 2)
    await run(env)
    env.finish()

