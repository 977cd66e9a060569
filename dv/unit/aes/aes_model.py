"""Block streams for the AES lane and their expected beats, from FIPS-197 and SP 800-38D."""

from dataclasses import dataclass, field

from cryptography.hazmat.primitives.ciphers import Cipher, algorithms, modes
from cryptography.hazmat.primitives.ciphers.aead import AESGCM

OP_J0, OP_AAD, OP_DATA, OP_LEN, OP_CBC_ENC, OP_CBC_DEC = range(6)
KEY_SIZE_CODE = {16: 0, 24: 1, 32: 2}

# lane_in_t fields, first declared (most significant) first
LANE_IN_FIELDS = [
    ("op", 3),
    ("first", 1),
    ("last", 1),
    ("inbound", 1),
    ("bytes", 5),
    ("data", 128),
    ("counter", 128),
    ("key", 256),
    ("key_size", 2),
    ("hash_h1", 128),
    ("hash_h2", 128),
    ("hash_h3", 128),
    ("hash_h4", 128),
    ("icv", 128),
    ("packet", 5),
]

LANE_OUT_FIELDS = [
    ("tag_beat", 1),
    ("last", 1),
    ("bytes", 5),
    ("data", 128),
    ("icv_match", 1),
    ("packet", 5),
]



def pack(fields, values):
    word = 0
    for name, width in fields:
        value = values.get(name, 0)
        assert 0 <= value < (1 << width), (name, value)
        word = (word << width) | value
    return word


def unpack(fields, word):
    values = {}
    for name, width in reversed(fields):
        values[name] = word & ((1 << width) - 1)
        word >>= width
    return values


def block_int(data):
    """Up to 16 bytes, first byte in the top bits, zero padded."""
    return int.from_bytes(data.ljust(16, b"\0"), "big")


# GF(2^8) and the S-box
def _xtime(value):
    value <<= 1
    return value ^ 0x11B if value & 0x100 else value


def _gf8_mul(a, b):
    result = 0
    while b:
        if b & 1:
            result ^= a
        a = _xtime(a)
        b >>= 1
    return result


def _make_sbox():
    inverse = [0] * 256
    for a in range(1, 256):
        for b in range(1, 256):
            if _gf8_mul(a, b) == 1:
                inverse[a] = b
                break
    table = []
    for x in range(256):
        b = inverse[x]
        s = b
        for i in range(1, 5):
            s ^= ((b << i) | (b >> (8 - i))) & 0xFF
        table.append(s ^ 0x63)
    return table


SBOX = _make_sbox()


def expand_key(key):
    """FIPS-197 KeyExpansion, as a list of 32-bit words."""
    nk = len(key) // 4
    rounds = nk + 6
    words = [int.from_bytes(key[4 * i : 4 * i + 4], "big") for i in range(nk)]
    rcon = 1
    for i in range(nk, 4 * (rounds + 1)):
        temp = words[i - 1]
        if i % nk == 0:
            temp = ((temp << 8) | (temp >> 24)) & 0xFFFFFFFF
            temp = int.from_bytes(bytes(SBOX[b] for b in temp.to_bytes(4, "big")), "big")
            temp ^= rcon << 24
            rcon = _xtime(rcon)
        elif nk == 8 and i % nk == 4:
            temp = int.from_bytes(bytes(SBOX[b] for b in temp.to_bytes(4, "big")), "big")
        words.append(words[i - nk] ^ temp)
    return words


def decrypt_key(key):
    """The last Nk words of the schedule, left-aligned like a cipher key."""
    nk = len(key) // 4
    words = expand_key(key)[-nk:]
    value = 0
    for word in words:
        value = (value << 32) | word
    return value << (256 - 32 * nk)


def key_field(key):
    return int.from_bytes(key, "big") << (256 - 8 * len(key))


# GHASH field multiply, SP 800-38D Algorithm 1
def ghash_mul(x, y):
    r = 0xE1 << 120
    z = 0
    v = y
    for i in range(127, -1, -1):
        if (x >> i) & 1:
            z ^= v
        v = (v >> 1) ^ r if v & 1 else v >> 1
    return z


def aes_ecb(key, data, decrypt=False):
    cipher = Cipher(algorithms.AES(key), modes.ECB())
    ctx = cipher.decryptor() if decrypt else cipher.encryptor()
    return ctx.update(data) + ctx.finalize()


@dataclass
class Packet:
    """One GCM packet as the framer would split it, and what the lane must return."""

    key: bytes
    iv: bytes
    aad: bytes
    payload: bytes
    inbound: bool = False
    bad_icv: bool = False
    packet_id: int = 0
    blocks: list = field(default_factory=list)
    expected: list = field(default_factory=list)

    def build(self):
        aesgcm = AESGCM(self.key)
        sealed = aesgcm.encrypt(self.iv, self.payload, self.aad)
        ciphertext, tag = sealed[:-16], sealed[-16:]
        if self.inbound:
            source, result = ciphertext, self.payload
            icv = bytearray(tag)
            if self.bad_icv:
                icv[len(self.payload) % 16] ^= 0x01
            icv = int.from_bytes(bytes(icv), "big")
        else:
            source, result = self.payload, ciphertext
            icv = 0

        h = int.from_bytes(aes_ecb(self.key, bytes(16)), "big")
        h2 = ghash_mul(h, h)
        h3 = ghash_mul(h2, h)
        h4 = ghash_mul(h3, h)
        common = {
            "key": key_field(self.key),
            "key_size": KEY_SIZE_CODE[len(self.key)],
            "inbound": int(self.inbound),
            "packet": self.packet_id,
        }

        def counter(value):
            return int.from_bytes(self.iv, "big") << 32 | value

        self.blocks = [
            dict(common, op=OP_J0, first=1, bytes=16, counter=counter(1),
                 hash_h1=h, hash_h2=h2, hash_h3=h3, hash_h4=h4),
        ]
        for offset in range(0, len(self.aad), 16):
            chunk = self.aad[offset : offset + 16]
            self.blocks.append(dict(common, op=OP_AAD, bytes=len(chunk), data=block_int(chunk)))
        count = (len(source) + 15) // 16
        for index in range(count):
            chunk = source[16 * index : 16 * index + 16]
            done = result[16 * index : 16 * index + 16]
            final = int(index == count - 1)
            self.blocks.append(dict(common, op=OP_DATA, bytes=len(chunk), last=final,
                                    data=block_int(chunk), counter=counter(index + 2)))
            self.expected.append(dict(tag_beat=0, last=final, bytes=len(chunk),
                                      data=block_int(done), icv_match=0,
                                      packet=self.packet_id))
        lengths = (8 * len(self.aad)) << 64 | 8 * len(source)
        self.blocks.append(dict(common, op=OP_LEN, last=1, bytes=16, data=lengths, icv=icv))
        self.expected.append(dict(tag_beat=1, last=1, bytes=16, data=int.from_bytes(tag, "big"),
                                  icv_match=int(self.inbound and not self.bad_icv),
                                  packet=self.packet_id))
        return self


def cbc_chain(key, iv, plaintext, decrypt, packet_id):
    """CBC blocks with the chaining value in the counter field, checked against the
    cryptography CBC mode."""
    encryptor = Cipher(algorithms.AES(key), modes.CBC(iv)).encryptor()
    ciphertext = encryptor.update(plaintext) + encryptor.finalize()
    blocks, expected = [], []
    chain = iv
    for offset in range(0, len(plaintext), 16):
        plain = plaintext[offset : offset + 16]
        cipher = ciphertext[offset : offset + 16]
        final = int(offset + 16 == len(plaintext))
        common = {"bytes": 16, "last": final, "counter": block_int(chain),
                  "key_size": KEY_SIZE_CODE[len(key)], "packet": packet_id}
        if decrypt:
            blocks.append(dict(common, op=OP_CBC_DEC, data=block_int(cipher),
                               key=decrypt_key(key)))
            result = plain
        else:
            blocks.append(dict(common, op=OP_CBC_ENC, data=block_int(plain), key=key_field(key)))
            result = cipher
        expected.append(dict(tag_beat=0, last=final, bytes=16, data=block_int(result),
                             icv_match=0, packet=packet_id))
        chain = cipher
    return blocks, expected
