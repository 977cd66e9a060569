"""SHA compression functions for HMAC precomputation, and the cluster's port layouts."""

import hashlib
import hmac

from model.sha import BLOCK, IV, NAMES, ROUNDS, SHA1, SHA256, SHA384, SHA512  # noqa: F401
from model.sha import compress, hmac_states, serialize  # noqa: F401

PLAIN, HMAC_OUT, HMAC_IN = 0, 1, 2
ALGS = (SHA1, SHA256, SHA384, SHA512)
ICV_BYTES = {SHA1: 12, SHA256: 16, SHA384: 24, SHA512: 32}
# HMAC key lengths of RFC 2404 and RFC 4868, which sa_add requires
KEY_BYTES = {SHA1: 20, SHA256: 32, SHA384: 48, SHA512: 64}


def padded(alg, message, offset=0):
    block = BLOCK[alg]
    length_bytes = 16 if block == 128 else 8
    total = message + b"\x80"
    total += b"\0" * ((-len(total) - length_bytes) % block)
    return total + ((len(message) + offset) * 8).to_bytes(length_bytes, "big")


def digest(alg, message):
    """Full hash through the compression function, for checking it against hashlib."""
    state = list(IV[alg])
    data = padded(alg, message)
    for start in range(0, len(data), BLOCK[alg]):
        state = compress(alg, state, data[start:start + BLOCK[alg]])
    return serialize(alg, state)[: hashlib.new(NAMES[alg]).digest_size]


def expected(alg, mode, key, message):
    if mode == PLAIN:
        return hashlib.new(NAMES[alg], message).digest()
    return hmac.new(key, message, NAMES[alg]).digest()[: ICV_BYTES[alg]]


# Port layouts
def pack_open(mode, alg, inner, outer):
    inner_value = int.from_bytes(inner, "big")
    outer_value = int.from_bytes(outer, "big")
    return (mode << 1026) | (alg << 1024) | (inner_value << 512) | outer_value


CHUNK_DATA, CHUNK_ICV, CHUNK_ABORT = 0, 1, 2


def pack_chunk(context, data=b"", last=False, icv_half=None, abort=False):
    value = int.from_bytes(data.ljust(16, b"\0"), "big")
    kind = CHUNK_ABORT if abort else CHUNK_DATA if icv_half is None else CHUNK_ICV
    return ((context << 137) | (kind << 135) | (int(last) << 134) | (len(data) << 129)
            | ((icv_half or 0) << 128) | value)


def unpack_result(value):
    return value >> 513, (value >> 512) & 1, (value & ((1 << 512) - 1)).to_bytes(64, "big")
