"""SHA-1 and SHA-2 compression functions, for the HMAC states that sa_add keeps."""

import hashlib

MASK32 = (1 << 32) - 1
MASK64 = (1 << 64) - 1

SHA1, SHA256, SHA384, SHA512 = 0, 1, 2, 3
NAMES = {SHA1: "sha1", SHA256: "sha256", SHA384: "sha384", SHA512: "sha512"}
BLOCK = {SHA1: 64, SHA256: 64, SHA384: 128, SHA512: 128}
ROUNDS = {SHA1: 80, SHA256: 64, SHA384: 80, SHA512: 80}


def _primes(count):
    found, value = [], 2
    while len(found) < count:
        if all(value % prime for prime in found):
            found.append(value)
        value += 1
    return found


def _root(value, degree):
    low, high = 0, 1
    while high**degree <= value:
        high *= 2
    while low < high - 1:
        middle = (low + high) // 2
        low, high = (middle, high) if middle**degree <= value else (low, middle)
    return low


# FIPS 180-4 constants from their definitions (fractional parts of roots of primes)
K512 = [_root(prime << 192, 3) & MASK64 for prime in _primes(80)]
K256 = [constant >> 32 for constant in K512[:64]]
IV = {
    SHA1: [0x67452301, 0xEFCDAB89, 0x98BADCFE, 0x10325476, 0xC3D2E1F0],
    SHA256: [_root(prime << 128, 2) & MASK64 for prime in _primes(8)],
    SHA384: [_root(prime << 128, 2) & MASK64 for prime in _primes(16)[8:]],
    SHA512: [_root(prime << 128, 2) & MASK64 for prime in _primes(8)],
}
IV[SHA256] = [word >> 32 for word in IV[SHA256]]


def _rotr(value, amount, bits):
    mask = (1 << bits) - 1
    return ((value >> amount) | (value << (bits - amount))) & mask


def compress(alg, state, block):
    """One compression of a block into a list of chaining words."""
    if alg == SHA1:
        words = [int.from_bytes(block[4 * i:4 * i + 4], "big") for i in range(16)]
        for t in range(16, 80):
            mixed = words[t - 3] ^ words[t - 8] ^ words[t - 14] ^ words[t - 16]
            words.append(((mixed << 1) | (mixed >> 31)) & MASK32)
        a, b, c, d, e = state
        for t in range(80):
            if t < 20:
                f, k = (b & c) | (~b & d), 0x5A827999
            elif t < 40:
                f, k = b ^ c ^ d, 0x6ED9EBA1
            elif t < 60:
                f, k = (b & c) | (b & d) | (c & d), 0x8F1BBCDC
            else:
                f, k = b ^ c ^ d, 0xCA62C1D6
            rotated = ((a << 5) | (a >> 27)) & MASK32
            a, b, c, d, e = (rotated + f + e + k + words[t]) & MASK32, a, _rotr(b, 2, 32), c, d
        return [(x + y) & MASK32 for x, y in zip(state, (a, b, c, d, e))]
    bits = 64 if alg in (SHA384, SHA512) else 32
    size = bits // 8
    mask = (1 << bits) - 1
    if bits == 64:
        constants, big0, big1, small0, small1 = (
            K512, (28, 34, 39), (14, 18, 41), (1, 8, 7), (19, 61, 6))
    else:
        constants, big0, big1, small0, small1 = (
            K256, (2, 13, 22), (6, 11, 25), (7, 18, 3), (17, 19, 10))
    words = [int.from_bytes(block[size * i:size * i + size], "big") for i in range(16)]
    for t in range(16, ROUNDS[alg]):
        w15, w2 = words[t - 15], words[t - 2]
        s0 = _rotr(w15, small0[0], bits) ^ _rotr(w15, small0[1], bits) ^ (w15 >> small0[2])
        s1 = _rotr(w2, small1[0], bits) ^ _rotr(w2, small1[1], bits) ^ (w2 >> small1[2])
        words.append((words[t - 16] + s0 + words[t - 7] + s1) & mask)
    a, b, c, d, e, f, g, h = state
    for t in range(ROUNDS[alg]):
        sum1 = _rotr(e, big1[0], bits) ^ _rotr(e, big1[1], bits) ^ _rotr(e, big1[2], bits)
        choose = (e & f) ^ (~e & g)
        temp1 = (h + sum1 + choose + constants[t] + words[t]) & mask
        sum0 = _rotr(a, big0[0], bits) ^ _rotr(a, big0[1], bits) ^ _rotr(a, big0[2], bits)
        majority = (a & b) ^ (a & c) ^ (b & c)
        temp2 = (sum0 + majority) & mask
        a, b, c, d, e, f, g, h = (temp1 + temp2) & mask, a, b, c, (d + temp1) & mask, e, f, g
    return [(x + y) & mask for x, y in zip(state, (a, b, c, d, e, f, g, h))]


def serialize(alg, state):
    """Chaining words in digest byte order, left-aligned in 64 bytes."""
    size = 8 if alg in (SHA384, SHA512) else 4
    return b"".join(word.to_bytes(size, "big") for word in state).ljust(64, b"\0")


def hmac_states(alg, key):
    """Inner and outer chaining values after the key blocks, as sa_add keeps them."""
    block = BLOCK[alg]
    if len(key) > block:
        key = hashlib.new(NAMES[alg], key).digest()
    key = key.ljust(block, b"\0")
    inner = compress(alg, list(IV[alg]), bytes(byte ^ 0x36 for byte in key))
    outer = compress(alg, list(IV[alg]), bytes(byte ^ 0x5C for byte in key))
    return serialize(alg, inner), serialize(alg, outer)
