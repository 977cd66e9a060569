"""Block streams for the ChaCha20-Poly1305 lane and their expected beats (RFC 7634, RFC 8439)."""

from dataclasses import dataclass, field

from cryptography.hazmat.primitives.ciphers import Cipher, algorithms
from cryptography.hazmat.primitives.ciphers.aead import ChaCha20Poly1305

OP_J0, OP_AAD, OP_DATA, OP_LEN = range(4)

# chacha_lane_in_t fields, first declared (most significant) first
LANE_IN_FIELDS = [
    ("op", 3),
    ("first", 1),
    ("last", 1),
    ("inbound", 1),
    ("bytes", 5),
    ("data", 128),
    ("key", 256),
    ("nonce", 96),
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


def esp_aad(spi, seq, esn):
    """RFC 7634 AAD: SPI and the 32-bit sequence number, or SPI and both ESN words."""
    if esn:
        return spi.to_bytes(4, "big") + (seq >> 32).to_bytes(4, "big") + \
            (seq & 0xFFFFFFFF).to_bytes(4, "big")
    return spi.to_bytes(4, "big") + (seq & 0xFFFFFFFF).to_bytes(4, "big")


def keystream(key, nonce, counter, length):
    """ChaCha20 keystream from the given block counter (RFC 8439 2.4)."""
    full_nonce = counter.to_bytes(4, "little") + nonce
    encryptor = Cipher(algorithms.ChaCha20(key, full_nonce), mode=None).encryptor()
    return encryptor.update(bytes(length))


@dataclass
class Packet:
    """One ESP packet as the framer would feed it to the lane, and the lane's expected beats."""

    key: bytes
    nonce: bytes
    aad: bytes
    payload: bytes
    inbound: bool = False
    icv_error_byte: int = -1
    packet_id: int = 0
    blocks: list = field(default_factory=list)
    expected: list = field(default_factory=list)
    tag: bytes = b""

    def build(self):
        sealed = ChaCha20Poly1305(self.key).encrypt(self.nonce, self.payload, self.aad)
        ciphertext, self.tag = sealed[:-16], sealed[-16:]
        if self.inbound:
            source, result = ciphertext, self.payload
            icv = bytearray(self.tag)
            if self.icv_error_byte >= 0:
                icv[self.icv_error_byte] ^= 0x01 << (self.icv_error_byte % 8)
            icv = int.from_bytes(bytes(icv), "big")
        else:
            source, result = self.payload, ciphertext
            icv = 0
        common = {"inbound": int(self.inbound), "packet": self.packet_id}
        self.blocks = [
            dict(common, op=OP_J0, first=1, key=int.from_bytes(self.key, "big"),
                 nonce=int.from_bytes(self.nonce, "big")),
            dict(common, op=OP_AAD, bytes=len(self.aad), data=block_int(self.aad)),
        ]
        self.expected = []
        count = (len(source) + 15) // 16
        for index in range(count):
            chunk = source[16 * index : 16 * index + 16]
            done = result[16 * index : 16 * index + 16]
            final = int(index == count - 1)
            self.blocks.append(dict(common, op=OP_DATA, bytes=len(chunk), last=final,
                                    data=block_int(chunk)))
            self.expected.append(dict(tag_beat=0, last=final, bytes=len(chunk),
                                      data=block_int(done), icv_match=0,
                                      packet=self.packet_id))
        lengths = (8 * len(self.aad)) << 64 | 8 * len(source)
        self.blocks.append(dict(common, op=OP_LEN, last=1, bytes=16, data=lengths, icv=icv))
        self.expected.append(dict(tag_beat=1, last=1, bytes=16,
                                  data=int.from_bytes(self.tag, "big"),
                                  icv_match=int(self.inbound and self.icv_error_byte < 0),
                                  packet=self.packet_id))
        return self
