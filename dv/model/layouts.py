"""Host-memory layouts: descriptors, SG entries, completion records and SA records."""

import struct
from dataclasses import dataclass, field

DESC_BYTES = 64
RECORD_BYTES = 16
SG_BYTES = 16
SA_BYTES = 512

ESP_FORMAT = "<BBHIIIQQIBBH16s8s"
SA_FORMAT = "<BBHIIIQ40s"
PK_FORMAT = "<BBHIBBHIQQQ24s"
DRBG_FORMAT = "<BBHIIIQ40s"
SG_FORMAT = "<QII"
RECORD_FORMAT = "<IHBBII"

for _format, _size in ((ESP_FORMAT, DESC_BYTES), (SA_FORMAT, DESC_BYTES), (PK_FORMAT, DESC_BYTES),
                       (SG_FORMAT, SG_BYTES), (RECORD_FORMAT, RECORD_BYTES)):
    assert struct.calcsize(_format) == _size


def esp_descriptor(opcode, cookie, sa_index, src_len, src_addr, dst_addr, dst_len,
                   src_sg_count=0, dst_sg_count=0, flags=0, iv=bytes(16)):
    return struct.pack(ESP_FORMAT, opcode, flags, 0, cookie, sa_index, src_len, src_addr, dst_addr,
                       dst_len, src_sg_count, dst_sg_count, 0, iv, bytes(8))


def sa_descriptor(opcode, cookie, sa_index, record_addr=0, flags=0):
    return struct.pack(SA_FORMAT, opcode, flags, 0, cookie, sa_index, 0, record_addr, bytes(40))


def pk_descriptor(opcode, cookie, operation=0, curve=0, size_bits=2048, key_addr=0, src_addr=0, dst_addr=0):
    return struct.pack(PK_FORMAT, opcode, 0, 0, cookie, operation, curve, size_bits, 0,
                       key_addr, src_addr, dst_addr, bytes(24))


def drbg_descriptor(opcode, cookie, byte_count, dst_addr):
    return struct.pack(DRBG_FORMAT, opcode, 0, 0, cookie, byte_count, 0, dst_addr, bytes(40))


def sg_entry(address, length):
    return struct.pack(SG_FORMAT, address, length, 0)


def sg_entries(raw):
    return [struct.unpack_from(SG_FORMAT, raw, offset) for offset in range(0, len(raw), SG_BYTES)]


@dataclass
class Record:
    cookie: int
    desc_index: int
    status: int
    flags: int
    out_len: int
    info: int

    @classmethod
    def unpack(cls, raw):
        return cls(*struct.unpack(RECORD_FORMAT, raw[:RECORD_BYTES]))


@dataclass
class SaFields:
    index: int
    key: bytes
    salt: bytes
    spi: int
    inbound: bool = False
    tunnel: bool = True
    esn: bool = False
    replay: bool = False
    outer_ipv6: bool = False
    template: bytes = b""
    valid: bool = True
    cipher: int = 1
    auth: int = 0
    key_size: int = None
    soft_bytes: int = 0
    hard_bytes: int = 0
    soft_packets: int = 0
    hard_packets: int = 0
    seq: int = 0
    byte_count: int = 0
    packet_count: int = 0
    blob_format: int = 1
    blob: bytes = b""
    blob_length: int = None
    extra: dict = field(default_factory=dict)

    def flag_bits(self):
        bits = int(self.valid) | int(self.inbound) << 1 | int(self.tunnel) << 2 | int(self.esn) << 3
        return bits | int(self.replay) << 4 | int(self.outer_ipv6) << 5

    def as_dict(self):
        return {
            "spi": self.spi,
            "key": self.key,
            "salt": self.salt,
            "tunnel": self.tunnel,
            "outer_ipv6": self.outer_ipv6,
            "template": self.template,
            "esn": self.esn,
            "cipher": self.cipher,
        }


def sa_record(fields, state_flags=0):
    """A 512-byte SA record (staged when blob_format is 1)."""
    key_size = fields.key_size if fields.key_size is not None else {16: 0, 24: 1, 32: 2}[len(fields.key)]
    blob_length = fields.blob_length if fields.blob_length is not None else len(fields.blob)
    raw = bytearray(SA_BYTES)
    struct.pack_into("<HBBB", raw, 0, fields.flag_bits(), fields.cipher, fields.auth, key_size)
    struct.pack_into("<I", raw, 8, fields.spi)
    raw[12:16] = fields.salt
    struct.pack_into("<I", raw, 16, fields.index)
    struct.pack_into("<QQQQ", raw, 32, fields.soft_bytes, fields.hard_bytes, fields.soft_packets, fields.hard_packets)
    struct.pack_into("<QQQII", raw, 64, fields.seq, fields.byte_count, fields.packet_count, state_flags, fields.index)
    template = fields.template[:64]
    raw[224 : 224 + len(template)] = template
    struct.pack_into("<HH", raw, 288, blob_length, fields.blob_format)
    raw[296 : 296 + len(fields.blob)] = fields.blob
    for offset, value in fields.extra.items():
        raw[offset] = value
    return bytes(raw)


@dataclass
class SaState:
    seq: int
    byte_count: int
    packet_count: int
    state_flags: int
    state_index: int


def sa_state(raw):
    return SaState(*struct.unpack_from("<QQQII", raw, 64))
