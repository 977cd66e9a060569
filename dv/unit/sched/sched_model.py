"""Descriptor builder, validation model and port layouts for the scheduler tests."""

import random
import struct

# Status codes and opcodes from the interface specification
ST_SUCCESS = 0
ST_BUS_ERROR = 7
ST_MALFORMED = 8
ST_UNCORRECTABLE = 10
ENGINE_STATUSES = [0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11]

OP_ESP_OUT = 0x01
OP_ESP_IN = 0x02
OP_SA_ADD = 0x10
OP_SA_DELETE = 0x11
OP_SA_FLUSH = 0x12
OP_PK_RSA = 0x20
OP_PK_ECDSA = 0x21
OP_PK_ECDH = 0x22
OP_DRBG = 0x30
OPCODES = [OP_ESP_OUT, OP_ESP_IN, OP_SA_ADD, OP_SA_DELETE, OP_SA_FLUSH, OP_PK_RSA, OP_PK_ECDSA, OP_PK_ECDH, OP_DRBG]
ESP_OPCODES = (OP_ESP_OUT, OP_ESP_IN)
DRBG_BYTES_MAX = 65536
SA_OPCODES = (OP_SA_ADD, OP_SA_DELETE, OP_SA_FLUSH)

FLAG_IV_DRBG = 0x01
FLAG_FLUSH_ALL = 0x02

# SA lookup operations on the scheduler port
SA_OP_ESP_OUT = 0
SA_OP_ESP_IN = 1
SA_OP_ADD = 2
SA_OP_DELETE = 3
SA_OP_FLUSH = 4
SA_OP_FLUSH_ALL = 5


class Layout:
    """A packed struct: fields listed from the most significant down."""

    def __init__(self, fields):
        self.width = sum(width for _, width in fields)
        self.offsets = {}
        position = self.width
        for name, width in fields:
            position -= width
            self.offsets[name] = (position, width)

    def pack(self, **values):
        word = 0
        for name, value in values.items():
            position, width = self.offsets[name]
            assert 0 <= value < (1 << width), f"{name}={value:#x} does not fit {width} bits"
            word |= value << position
        return word

    def unpack(self, word):
        return {name: (word >> position) & ((1 << width) - 1) for name, (position, width) in self.offsets.items()}


FETCH_DESC = Layout([("fetch_error", 1), ("desc", 512), ("ring", 6), ("desc_index", 16), ("cq_addr", 64), ("cq_phase", 1)])
RETIRE = Layout([("ring", 6), ("count", 3), ("cq_error", 1), ("dropped", 1)])
SA_REQ = Layout([("job", 8), ("op", 3), ("sa_index", 16), ("record_addr", 64)])
ESP_JOB = Layout(
    [
        ("src_addr", 64),
        ("src_len", 17),
        ("src_sg_count", 5),
        ("dst_addr", 64),
        ("dst_len", 17),
        ("dst_sg_count", 5),
        ("iv", 128),
        ("iv_drbg", 1),
        ("ring", 6),
    ]
)
PKA_JOB = Layout(
    [("job", 8), ("ring", 6), ("operation", 8), ("curve", 8), ("size_bits", 16), ("key_addr", 64),
     ("src_addr", 64), ("dst_addr", 64)]
)
PK_CLASSES = {OP_PK_RSA: 0, OP_PK_ECDSA: 1, OP_PK_ECDH: 2}
PK_OPCODES = tuple(PK_CLASSES)
DRBG_JOB = Layout([("job", 8), ("ring", 6), ("byte_count", 17), ("dst_addr", 64)])
JOB_DONE = Layout([("job", 8), ("status", 8), ("soft_lifetime", 1), ("out_len", 32), ("info", 32)])
DMA_CMD = Layout([("job", 8), ("slot", 5), ("sg_count", 5), ("addr", 64), ("offset", 17), ("length", 17)])
WR_BEAT = Layout([("data", 256), ("bytes", 6), ("last", 1)])
WR_RESP = Layout([("job", 8), ("slot", 5), ("error", 1)])
ERR_EVENT = Layout([("unit", 4), ("code", 8), ("ring", 6), ("job", 8), ("addr", 64)])
UNIT_SCHED = 1
MEM_REORDER = 8


def esp_body(sa_index, src_len, src_addr, dst_addr, dst_len, src_sg=0, dst_sg=0, iv=bytes(16), res38=0, res56=0):
    return struct.pack("<IIQQIBBH16sQ", sa_index, src_len, src_addr, dst_addr, dst_len, src_sg, dst_sg, res38, iv, res56)


def sa_body(sa_index, record_addr, res12=0, tail=bytes(40)):
    return struct.pack("<IIQ", sa_index, res12, record_addr) + tail


def pk_body(operation=1, curve=0, size_bits=2048, key=0x7000_0000, src=0x7100_0000, dst=0x7200_0000,
            res12=0, tail=bytes(24)):
    return struct.pack("<BBHIQQQ", operation, curve, size_bits, res12, key, src, dst) + tail


def drbg_body(byte_count=64, dst=0x7300_0000, res12=0, tail=bytes(40)):
    return struct.pack("<IIQ", byte_count, res12, dst) + tail


def descriptor(opcode, cookie, body, flags=0, reserved2=0):
    data = struct.pack("<BBHI", opcode, flags, reserved2, cookie) + body
    assert len(data) == 64
    return data


def classify(data, fetch_error=False):
    """Expected handling of a descriptor, from the validation rules of the specification.

    Returns ("lookup", op, sa_index or None, record_addr) or ("immediate", status)."""
    opcode, flags, reserved2, _cookie = struct.unpack_from("<BBHI", data, 0)
    if fetch_error:
        return ("immediate", ST_BUS_ERROR)
    if opcode not in OPCODES:
        return ("immediate", ST_MALFORMED)
    if flags & ~(FLAG_IV_DRBG | FLAG_FLUSH_ALL) or reserved2:
        return ("immediate", ST_MALFORMED)
    if opcode in ESP_OPCODES:
        sa_index, src_len, _src, _dst, dst_len, src_sg, dst_sg, res38 = struct.unpack_from("<IIQQIBBH", data, 8)
        if sa_index >= 65536 or src_len == 0 or src_len > 65535 or dst_len == 0:
            return ("immediate", ST_MALFORMED)
        if src_sg > 16 or dst_sg > 16 or res38 or any(data[56:64]):
            return ("immediate", ST_MALFORMED)
        op = SA_OP_ESP_OUT if opcode == OP_ESP_OUT else SA_OP_ESP_IN
        return ("lookup", op, sa_index, 0)
    if opcode in SA_OPCODES:
        sa_index, res12, record_addr = struct.unpack_from("<IIQ", data, 8)
        flush_all = opcode == OP_SA_FLUSH and flags & FLAG_FLUSH_ALL
        if res12 or any(data[24:64]):
            return ("immediate", ST_MALFORMED)
        if not flush_all and sa_index >= 65536:
            return ("immediate", ST_MALFORMED)
        if opcode != OP_SA_ADD and record_addr:
            return ("immediate", ST_MALFORMED)
        op = {OP_SA_ADD: SA_OP_ADD, OP_SA_DELETE: SA_OP_DELETE}.get(opcode, SA_OP_FLUSH_ALL if flush_all else SA_OP_FLUSH)
        return ("lookup", op, None if flush_all else sa_index, record_addr)
    if opcode == OP_DRBG:
        byte_count, res12, dst_addr = struct.unpack_from("<IIQ", data, 8)
        if res12 or any(data[24:64]) or byte_count == 0 or byte_count > DRBG_BYTES_MAX:
            return ("immediate", ST_MALFORMED)
        return ("drbg", byte_count, dst_addr)
    if opcode in PK_CLASSES:
        operation, curve, size_bits, res12, key_addr, src_addr, dst_addr = struct.unpack_from("<BBHIQQQ", data, 8)
        if res12 or any(data[40:64]) or operation >> 6 != PK_CLASSES[opcode]:
            return ("immediate", ST_MALFORMED)
        return ("pka", operation, curve, size_bits, key_addr, src_addr, dst_addr)
    return ("immediate", ST_MALFORMED)


def esp_fields(data, ring):
    """esp_job_t contents expected for a valid ESP descriptor."""
    sa_index, src_len, src_addr, dst_addr, dst_len, src_sg, dst_sg, _res = struct.unpack_from("<IIQQIBBH", data, 8)
    del sa_index
    return {
        "src_addr": src_addr,
        "src_len": src_len,
        "src_sg_count": src_sg,
        "dst_addr": dst_addr,
        "dst_len": min(dst_len, (1 << 17) - 1),
        "dst_sg_count": dst_sg,
        "iv": int.from_bytes(data[40:56], "little"),
        "iv_drbg": data[1] & FLAG_IV_DRBG,
        "ring": ring,
    }


# Descriptor faults, each breaking exactly one rule
def _set(data, offset, raw):
    return data[:offset] + raw + data[offset + len(raw) :]


FAULTS = {
    "unknown_opcode": (None, lambda d, rng: _set(d, 0, bytes([rng.choice([0x00, 0x03, 0x13, 0x23, 0x31, 0xFF])]))),
    "flag_bit": (None, lambda d, rng: _set(d, 1, bytes([d[1] | (4 << rng.randrange(6))]))),
    "reserved_2": (None, lambda d, rng: _set(d, 2, struct.pack("<H", 1 << rng.randrange(16)))),
    "esp_sa_index": (ESP_OPCODES, lambda d, rng: _set(d, 8, struct.pack("<I", rng.randrange(65536, 1 << 32)))),
    "esp_src_len_zero": (ESP_OPCODES, lambda d, rng: _set(d, 12, struct.pack("<I", 0))),
    "esp_src_len_big": (
        ESP_OPCODES,
        lambda d, rng: _set(d, 12, struct.pack("<I", rng.choice([65536, 1 << 31, 0xFFFFFFFF]))),
    ),
    "esp_dst_len_zero": (ESP_OPCODES, lambda d, rng: _set(d, 32, struct.pack("<I", 0))),
    "esp_src_sg": (ESP_OPCODES, lambda d, rng: _set(d, 36, bytes([rng.randrange(17, 256)]))),
    "esp_dst_sg": (ESP_OPCODES, lambda d, rng: _set(d, 37, bytes([rng.randrange(17, 256)]))),
    "esp_reserved_38": (ESP_OPCODES, lambda d, rng: _set(d, 38 + rng.randrange(2), bytes([1 << rng.randrange(8)]))),
    "esp_reserved_56": (ESP_OPCODES, lambda d, rng: _set(d, 56 + rng.randrange(8), bytes([1 << rng.randrange(8)]))),
    "sa_sa_index": ((OP_SA_ADD, OP_SA_DELETE), lambda d, rng: _set(d, 8, struct.pack("<I", rng.randrange(65536, 1 << 32)))),
    "sa_reserved_12": (SA_OPCODES, lambda d, rng: _set(d, 12 + rng.randrange(4), bytes([1 << rng.randrange(8)]))),
    "sa_reserved_24": (SA_OPCODES, lambda d, rng: _set(d, 24 + rng.randrange(40), bytes([1 << rng.randrange(8)]))),
    "sa_record_addr": ((OP_SA_DELETE, OP_SA_FLUSH), lambda d, rng: _set(d, 16, struct.pack("<Q", 64 << rng.randrange(40)))),
    "pk_operation": (
        PK_OPCODES,
        lambda d, rng: _set(d, 8, bytes([(PK_CLASSES[d[0]] + rng.randrange(1, 4)) % 4 << 6 | rng.randrange(64)])),
    ),
    "pk_reserved_12": (PK_OPCODES, lambda d, rng: _set(d, 12 + rng.randrange(4), bytes([1 << rng.randrange(8)]))),
    "pk_reserved_40": (PK_OPCODES, lambda d, rng: _set(d, 40 + rng.randrange(24), bytes([1 << rng.randrange(8)]))),
    "drbg_byte_count_zero": ((OP_DRBG,), lambda d, rng: _set(d, 8, struct.pack("<I", 0))),
    "drbg_byte_count_big": (
        (OP_DRBG,),
        lambda d, rng: _set(d, 8, struct.pack("<I", rng.choice([65537, 1 << 17, (1 << 17) + 1, 0xFFFFFFFF]))),
    ),
    "drbg_reserved_12": ((OP_DRBG,), lambda d, rng: _set(d, 12 + rng.randrange(4), bytes([1 << rng.randrange(8)]))),
    "drbg_reserved_24": ((OP_DRBG,), lambda d, rng: _set(d, 24 + rng.randrange(40), bytes([1 << rng.randrange(8)]))),
}


def flush_sa_index_fault(data, rng):
    """sa_index out of range on a flush without FLUSH_ALL."""
    return _set(_set(data, 1, bytes([data[1] & ~FLAG_FLUSH_ALL])), 8, struct.pack("<I", rng.randrange(65536, 1 << 32)))


FAULTS["flush_sa_index"] = ((OP_SA_FLUSH,), flush_sa_index_fault)


def random_valid_descriptor(rng, opcode, cookie):
    flags = rng.choice([0, 0, FLAG_IV_DRBG])
    if opcode in ESP_OPCODES:
        body = esp_body(
            sa_index=rng.randrange(65536),
            src_len=rng.randrange(1, 65536),
            src_addr=rng.getrandbits(64),
            dst_addr=rng.getrandbits(64),
            dst_len=rng.choice([1, rng.randrange(1, 1 << 17), rng.randrange(1 << 17, 1 << 32)]),
            src_sg=rng.randrange(17),
            dst_sg=rng.randrange(17),
            iv=rng.randbytes(16),
        )
    elif opcode == OP_SA_ADD:
        body = sa_body(rng.randrange(65536), rng.getrandbits(58) << 6)
    elif opcode == OP_SA_DELETE:
        body = sa_body(rng.randrange(65536), 0)
    elif opcode == OP_SA_FLUSH:
        if rng.random() < 0.5:
            flags = FLAG_FLUSH_ALL
            body = sa_body(rng.getrandbits(32), 0)
        else:
            body = sa_body(rng.randrange(65536), 0)
    elif opcode in (OP_PK_RSA, OP_PK_ECDSA, OP_PK_ECDH):
        body = pk_body(PK_CLASSES[opcode] << 6 | rng.choice([0, 1, rng.randrange(64)]), rng.choice([0, rng.randrange(256)]),
                       rng.choice([1024, 2048, 4096, rng.randrange(1 << 16)]), rng.getrandbits(64),
                       rng.getrandbits(64), rng.getrandbits(64))
    elif opcode == OP_DRBG:
        byte_count = rng.choice([1, 16, 17, rng.randrange(1, DRBG_BYTES_MAX + 1), DRBG_BYTES_MAX])
        body = drbg_body(byte_count, rng.getrandbits(64))
    else:
        raise ValueError(opcode)
    return descriptor(opcode, cookie, body, flags)


def random_descriptor(rng, cookie, fault_rate=0.2, opcode_weights=None):
    """A random descriptor and the name of the rule it breaks (or None)."""
    weights = opcode_weights or {
        OP_ESP_OUT: 6,
        OP_ESP_IN: 6,
        OP_SA_ADD: 1,
        OP_SA_DELETE: 1,
        OP_SA_FLUSH: 1,
        OP_PK_RSA: 0.3,
        OP_PK_ECDSA: 0.3,
        OP_PK_ECDH: 0.3,
        OP_DRBG: 0.3,
        0x00: 0.3,
    }
    if rng.random() < fault_rate:
        # Every rule is equally likely, on an opcode it applies to
        name = rng.choice(sorted(FAULTS))
        applies = FAULTS[name][0] or [op for op in weights if op]
        opcode = rng.choice([op for op in applies if op in weights] or list(applies))
        data = random_valid_descriptor(rng, opcode, cookie)
        return FAULTS[name][1](data, rng), name
    opcode = rng.choices(list(weights), weights=list(weights.values()))[0]
    if opcode == 0x00:
        return struct.pack("<BBHI", 0, 0, 0, 0) + bytes(56), "fetch_error"
    return random_valid_descriptor(rng, opcode, cookie), None


def record_bytes(cookie, desc_index, status, phase, soft, out_len, info):
    """16-byte completion record in host memory."""
    flags = (phase & 1) | ((soft & 1) << 1)
    return struct.pack("<IHBBII", cookie, desc_index, status, flags, out_len, info)


def parse_record(raw):
    cookie, desc_index, status, flags, out_len, info = struct.unpack("<IHBBII", raw)
    return {
        "cookie": cookie,
        "desc_index": desc_index,
        "status": status,
        "phase": flags & 1,
        "soft": (flags >> 1) & 1,
        "flags": flags,
        "out_len": out_len,
        "info": info,
    }


if __name__ == "__main__":
    rng = random.Random(1)
    for _ in range(5):
        print(random_descriptor(rng, 7))
