"""RSA jobs of the PKA: key records and the expected completion, from Python integers."""

import struct

from cryptography.hazmat.primitives.keywrap import InvalidUnwrap, aes_key_unwrap_with_padding, aes_key_wrap_with_padding

from . import layouts
from .header import H

OP_RSA_PUBLIC, OP_RSA_PRIVATE = 0, 1
RSA_MIN_BITS, RSA_MAX_BITS = 1024, 4096
WORD_BYTES = 8


def _words(value, count):
    return value.to_bytes(WORD_BYTES * count, "little")


def _nprime(modulus):
    return (-pow(modulus, -1, 1 << 64)) % (1 << 64)


def _value(record, word, count):
    return int.from_bytes(record[WORD_BYTES * word : WORD_BYTES * (word + count)], "little")


def record_words(operation, size_bits):
    half = size_bits // 128
    return 11 * half + 4 if operation == OP_RSA_PRIVATE else 4 * half + 2


def public_record(n, e):
    half = n.bit_length() // 128
    r_full = 1 << (64 * (2 * half + 1))
    return b"".join([_words(n, 2 * half), _words(e, 1), _words(r_full * r_full % n, 2 * half), _words(_nprime(n), 1)])


def private_record(p, q, dp, dq, qinv, e):
    """The record in the clear: p, q, dp, dq, qInv, n, e, R^2 mod p and q, R_f^2 mod n, -m^-1 mod 2^64."""
    n = p * q
    half = n.bit_length() // 128
    r_half, r_full = 1 << (64 * (half + 1)), 1 << (64 * (2 * half + 1))
    return b"".join([
        _words(p, half), _words(q, half), _words(dp, half), _words(dq, half), _words(qinv, half),
        _words(n, 2 * half), _words(e, 1), _words(r_half * r_half % p, half), _words(r_half * r_half % q, half),
        _words(r_full * r_full % n, 2 * half), _words(_nprime(p), 1), _words(_nprime(q), 1), _words(_nprime(n), 1),
    ])


def wrap_record(device_key, record):
    return aes_key_wrap_with_padding(device_key, record)


def descriptor_malformed(desc):
    """The descriptor rules of a PK body: reserved bytes zero and an operation below 64."""
    _, _, _, _, operation, _, _, reserved_12, _, _, _, tail = struct.unpack(layouts.PK_FORMAT, desc)
    return operation >= 64 or reserved_12 != 0 or any(tail)


def rsa_job(desc, memory, device_key, hits_bus_error):
    """(status, result bytes or None, note) of a pk_rsa job, in the specification's order."""
    _, _, _, _, operation, curve, size_bits, _, key_addr, src_addr, dst_addr, _ = struct.unpack(layouts.PK_FORMAT, desc)
    if (operation not in (OP_RSA_PUBLIC, OP_RSA_PRIVATE) or curve != 0 or size_bits % 128
            or not RSA_MIN_BITS <= size_bits <= RSA_MAX_BITS):
        return H.ST_MALFORMED, None, "operation, size or curve"
    length = size_bits // 8
    private = operation == OP_RSA_PRIVATE
    key_bytes = WORD_BYTES * (record_words(operation, size_bits) + (1 if private else 0))
    if hits_bus_error([(key_addr, key_bytes), (src_addr, length)]):
        return H.ST_BUS_ERROR, None, "read error"

    raw = memory(key_addr, key_bytes)
    half = size_bits // 128
    if private:
        if device_key is None:
            return H.ST_KEY_UNWRAP_FAIL, None, "no device key"
        try:
            record = aes_key_unwrap_with_padding(device_key, raw)
        except InvalidUnwrap:
            return H.ST_KEY_UNWRAP_FAIL, None, "wrap integrity"
        p, q, dp, dq, qinv = (_value(record, index * half, half) for index in range(5))
        n = _value(record, 5 * half, 2 * half)
        e = _value(record, 7 * half, 1)
    else:
        n = _value(raw, 0, 2 * half)
        e = _value(raw, 2 * half, 1)

    message = int.from_bytes(memory(src_addr, length), "big")
    if message >= n:
        return H.ST_MALFORMED, None, "input not below n"
    if private:
        m1, m2 = pow(message, dp, p), pow(message, dq, q)
        result = m2 + q * ((qinv * (m1 - m2)) % p)
        if pow(result, e, n) != message:
            return H.ST_FAULT_CHECK, None, "public-exponent check"
    else:
        result = pow(message, e, n)
    if hits_bus_error([(dst_addr, length)]):
        return H.ST_BUS_ERROR, None, "write error"
    return H.ST_SUCCESS, result.to_bytes(length, "big"), ""
