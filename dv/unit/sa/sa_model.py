"""Reference pieces for the SA cache tests, written from the interface specification."""

SBOX = []


def _build_sbox():
    table = [0] * 256
    for value in range(256):
        inverse = 0
        if value:
            inverse = next(c for c in range(1, 256) if gf8_mul(value, c) == 1)
        result = inverse
        for shift in range(1, 5):
            result ^= ((inverse << shift) | (inverse >> (8 - shift))) & 0xFF
        table[value] = result ^ 0x63
    return table


def gf8_mul(a, b):
    product = 0
    while b:
        if b & 1:
            product ^= a
        a = ((a << 1) ^ (0x1B if a & 0x80 else 0)) & 0xFF
        b >>= 1
    return product


def expand_key(key):
    """FIPS-197 key expansion, returned as a list of 4-byte words."""
    if not SBOX:
        SBOX.extend(_build_sbox())
    nk = len(key) // 4
    rounds = nk + 6
    words = [key[4 * i : 4 * i + 4] for i in range(nk)]
    rcon = 1
    for i in range(nk, 4 * (rounds + 1)):
        temp = bytearray(words[i - 1])
        if i % nk == 0:
            temp = bytearray(SBOX[b] for b in temp[1:] + temp[:1])
            temp[0] ^= rcon
            rcon = gf8_mul(rcon, 2)
        elif nk > 6 and i % nk == 4:
            temp = bytearray(SBOX[b] for b in temp)
        words.append(bytes(a ^ b for a, b in zip(words[i - nk], temp)))
    return words


def gf128_mul(x, y):
    """GCM multiply of two 128-bit integers in GCM bit order."""
    reduce = 0xE1 << 120
    z = 0
    v = x
    for i in range(127, -1, -1):
        if (y >> i) & 1:
            z ^= v
        v = (v >> 1) ^ reduce if v & 1 else v >> 1
    return z
