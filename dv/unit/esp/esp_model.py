"""Port layouts, a GCM lane model and memory models for the ESP engine testbench."""

import random
from collections import deque

from cryptography.hazmat.primitives.ciphers import Cipher, algorithms, modes


class Struct:
    """A packed struct: fields listed in declaration order, the first one in the top bits."""

    def __init__(self, *fields):
        self.fields = fields
        self.width = sum(self._width(kind) for _, kind in fields)

    @staticmethod
    def _width(kind):
        return kind.width if isinstance(kind, Struct) else kind

    def pack(self, values=None, **named):
        values = dict(values or {}, **named)
        packed = 0
        for name, kind in self.fields:
            width = self._width(kind)
            value = values.get(name, 0)
            if isinstance(kind, Struct) and isinstance(value, dict):
                value = kind.pack(value)
            packed = (packed << width) | (int(value) & ((1 << width) - 1))
        return packed

    def unpack(self, packed):
        values = {}
        for name, kind in reversed(self.fields):
            width = self._width(kind)
            value = packed & ((1 << width) - 1)
            packed >>= width
            values[name] = kind.unpack(value) if isinstance(kind, Struct) else value
        return values


ESP_JOB = Struct(
    ("src_addr", 64), ("src_len", 17), ("src_sg_count", 5), ("dst_addr", 64), ("dst_len", 17),
    ("dst_sg_count", 5), ("iv", 128), ("iv_drbg", 1), ("ring", 6),
)
SA_HIT = Struct(("job", 8), ("inbound", 1), ("sa_index", 16), ("entry", 10), ("cipher", 8))
SA_PARAMS = Struct(
    ("inbound", 1), ("tunnel", 1), ("esn", 1), ("replay_enable", 1), ("outer_ipv6", 1),
    ("cipher", 8), ("auth", 8), ("key_size", 2), ("spi", 32), ("salt", 32), ("soft_bytes", 64),
    ("hard_bytes", 64), ("soft_packets", 64), ("hard_packets", 64), ("tunnel_template", 512),
)
SA_STATE = Struct(("seq", 64), ("bytes", 64), ("packets", 64), ("soft_fired", 1))
SA_KEYS = Struct(
    ("cipher_key", 256), ("decrypt_key", 256), ("hash_h1", 128), ("hash_h2", 128),
    ("hash_h3", 128), ("hash_h4", 128),
)
DMA_CMD = Struct(("job", 8), ("slot", 5), ("sg_count", 5), ("addr", 64), ("offset", 17), ("length", 17))
DMA_RD_BEAT = Struct(("data", 256), ("bytes", 6), ("last", 1), ("error", 1), ("job", 8), ("slot", 5))
DMA_WR_BEAT = Struct(("data", 256), ("bytes", 6), ("last", 1))
DMA_WR_RESP = Struct(("job", 8), ("slot", 5), ("error", 1))
LANE_IN = Struct(
    ("op", 3), ("first", 1), ("last", 1), ("inbound", 1), ("bytes", 5), ("data", 128),
    ("counter", 128), ("key", 256), ("key_size", 2), ("hash_h1", 128), ("hash_h2", 128),
    ("hash_h3", 128), ("hash_h4", 128), ("icv", 128), ("packet", 5),
)
LANE_OUT = Struct(("tag_beat", 1), ("last", 1), ("bytes", 5), ("data", 128), ("icv_match", 1), ("packet", 5))
JOB_DONE = Struct(("job", 8), ("status", 8), ("soft_lifetime", 1), ("out_len", 32), ("info", 32))

LANE_OP_J0, LANE_OP_AAD, LANE_OP_DATA, LANE_OP_LEN = 0, 1, 2, 3
LANE_OP_CBC_DEC = 5
KEY_BYTES = {0: 16, 1: 24, 2: 32}

ST_SUCCESS = 0
ST_ICV_MISMATCH = 1
ST_BAD_PADDING = 3
ST_SEQ_EXHAUSTED = 4
ST_LIFETIME_EXPIRED = 5
ST_BUS_ERROR = 7
ST_MALFORMED = 8


class PortArray:
    """Collects per-lane values of one packed-array input and drives them together."""

    def __init__(self, signal, count, width):
        self.signal = signal
        self.width = width
        self.values = [0] * count
        self.driven = None

    def set(self, index, value):
        self.values[index] = value

    def drive(self):
        packed = 0
        mask = (1 << self.width) - 1
        for index, value in enumerate(self.values):
            packed |= (value & mask) << (index * self.width)
        if packed != self.driven:
            self.driven = packed
            self.signal.value = packed


class Pins:
    """Scalar inputs by name, each written only when its value changes, and outputs read
    at most once per edge."""

    def __init__(self, dut):
        self.dut = dut
        self.handles = {}
        self.driven = {}
        self.seen = {}

    def handle(self, name):
        handle = self.handles.get(name)
        if handle is None:
            handle = self.handles[name] = getattr(self.dut, name)
        return handle

    def __setitem__(self, name, value):
        if self.driven.get(name) != value:
            self.driven[name] = value
            self.handle(name).value = value

    def __getitem__(self, name):
        value = self.seen.get(name)
        if value is None:
            value = self.seen[name] = int(self.handle(name).value)
        return value

    def field(self, name, index, width):
        return (self[name] >> (index * width)) & ((1 << width) - 1)

    def next_edge(self):
        self.seen.clear()


def _sbox():
    box = []
    for value in range(256):
        inverse = next((other for other in range(1, 256) if _gf8(value, other) == 1), 0)
        result = inverse
        for shift in range(1, 5):
            result ^= ((inverse << shift) | (inverse >> (8 - shift))) & 0xFF
        box.append(result ^ 0x63)
    return box


def _gf8(a, b):
    product = 0
    while b:
        if b & 1:
            product ^= a
        a = ((a << 1) ^ (0x1B if a & 0x80 else 0)) & 0xFF
        b >>= 1
    return product


SBOX = _sbox()


def decrypt_key(key):
    """The last Nk words of the FIPS-197 key schedule, left-aligned in 256 bits."""
    nk = len(key) // 4
    words = [list(key[4 * i: 4 * i + 4]) for i in range(nk)]
    rcon = 1
    for i in range(nk, 4 * (nk + 7)):
        temp = list(words[i - 1])
        if i % nk == 0:
            temp = [SBOX[b] for b in temp[1:] + temp[:1]]
            temp[0] ^= rcon
            rcon = _gf8(rcon, 2)
        elif nk > 6 and i % nk == 4:
            temp = [SBOX[b] for b in temp]
        words.append([a ^ b for a, b in zip(words[i - nk], temp)])
    value = int.from_bytes(bytes(sum(words[-nk:], [])), "big")
    return value << (256 - 32 * nk)


def aes_block(key, block):
    encryptor = Cipher(algorithms.AES(key), modes.ECB()).encryptor()
    return encryptor.update(block) + encryptor.finalize()


def gf_multiply(x, y):
    """GHASH multiply in GF(2^128), bit 0 being the top bit of the block."""
    result = 0
    for bit in range(128):
        if (x >> (127 - bit)) & 1:
            result ^= y
        y = (y >> 1) ^ (0xE1 << 120) if y & 1 else y >> 1
    return result


class LaneModel:
    """Block semantics of the AES-GCM lane, written from the lane description."""

    def __init__(self, rng, latency=12, in_ready_rate=1.0, out_valid_rate=1.0):
        self.rng = rng
        self.latency = latency
        self.in_ready_rate = in_ready_rate
        self.out_valid_rate = out_valid_rate
        self.packets = {}
        self.output = deque()
        self.in_ready = 0
        self.out_valid = 0
        self.errors = []

    def accept(self, cycle, block):
        packet = self.packets.get(block["packet"])
        key = block["key"].to_bytes(32, "big")[: KEY_BYTES[block["key_size"]]]
        if block["op"] == LANE_OP_J0:
            if not block["first"]:
                self.errors.append("J0 block without first")
            hash_key = int.from_bytes(aes_block(key, bytes(16)), "big")
            if block["hash_h1"] != hash_key:
                self.errors.append("hash_h1 is not E(K, 0)")
            mask = int.from_bytes(aes_block(key, block["counter"].to_bytes(16, "big")), "big")
            self.packets[block["packet"]] = {"key": key, "h": hash_key, "mask": mask, "ghash": 0,
                                             "inbound": block["inbound"]}
            return
        if packet is None:
            self.errors.append(f"block op {block['op']} before J0 of packet {block['packet']}")
            return
        if packet["key"] != key:
            self.errors.append("key changed inside a packet")
        count = block["bytes"]
        if block["op"] == LANE_OP_AAD:
            padded = block["data"] >> (8 * (16 - count)) << (8 * (16 - count))
            packet["ghash"] = gf_multiply(packet["ghash"] ^ padded, packet["h"])
        elif block["op"] == LANE_OP_DATA:
            if not 1 <= count <= 16:
                self.errors.append(f"data block of {count} bytes")
            stream = int.from_bytes(aes_block(key, block["counter"].to_bytes(16, "big")), "big")
            keep = ((1 << (8 * count)) - 1) << (8 * (16 - count))
            result = (block["data"] ^ stream) & keep
            cipher = (block["data"] & keep) if block["inbound"] else result
            packet["ghash"] = gf_multiply(packet["ghash"] ^ cipher, packet["h"])
            self.output.append((cycle + self.latency, LANE_OUT.pack(
                bytes=count, data=result, packet=block["packet"])))
        elif block["op"] == LANE_OP_LEN:
            if not block["last"]:
                self.errors.append("length block without last")
            packet["ghash"] = gf_multiply(packet["ghash"] ^ block["data"], packet["h"])
            tag = packet["ghash"] ^ packet["mask"]
            match = int(packet["inbound"] and tag == block["icv"])
            self.output.append((cycle + self.latency, LANE_OUT.pack(
                tag_beat=1, last=1, bytes=16, data=tag, icv_match=match, packet=block["packet"])))
            del self.packets[block["packet"]]
        else:
            self.errors.append(f"unexpected lane op {block['op']}")

    def plan(self, cycle):
        self.in_ready = int(len(self.output) < 48 and self.rng.random() < self.in_ready_rate)
        self.out_valid = int(bool(self.output) and self.output[0][0] <= cycle
                             and self.rng.random() < self.out_valid_rate)
        return self.out_valid, (self.output[0][1] if self.output else 0)


class HmacPortModel:
    """The HMAC port of the AES lanes: a counter-mode block offered while the lane's stream is
    idle comes back a fixed number of cycles later with no handshake, as the lane description
    states."""

    LATENCY = 30

    def __init__(self, lanes):
        self.results = [deque() for _ in range(lanes)]
        self.taken = 0
        self.errors = []
        # CBC blocks carry the decrypt key schedule, which maps back to the cipher key here
        self.decrypt_keys = {}

    def plan(self, cycle):
        """Per lane, the result due in this cycle or None."""
        due = []
        for queue in self.results:
            due.append(queue.popleft()[1] if queue and queue[0][0] == cycle else None)
        return due

    def accept(self, cycle, lane, block, stream_valid):
        if stream_valid:
            self.errors.append(f"block put into lane {lane} beside a stream block")
        if block["op"] not in (LANE_OP_DATA, LANE_OP_CBC_DEC) or not 1 <= block["bytes"] <= 16:
            self.errors.append(f"HMAC port block op {block['op']} of {block['bytes']} bytes")
        if block["op"] == LANE_OP_CBC_DEC:
            key = self.decrypt_keys.get((block["key"], block["key_size"]))
            if key is None:
                self.errors.append("CBC block without the decrypt key of a known SA")
                return
            decryptor = Cipher(algorithms.AES(key), modes.ECB()).decryptor()
            plain = int.from_bytes(decryptor.update(block["data"].to_bytes(16, "big")), "big")
            data = plain ^ block["counter"]
        else:
            key = block["key"].to_bytes(32, "big")[: KEY_BYTES[block["key_size"]]]
            stream = int.from_bytes(aes_block(key, block["counter"].to_bytes(16, "big")), "big")
            keep = ((1 << (8 * block["bytes"])) - 1) << (8 * (16 - block["bytes"]))
            data = (block["data"] ^ stream) & keep
        result = LANE_OUT.pack(last=block["last"], bytes=block["bytes"], data=data,
                               packet=block["packet"])
        self.results[lane].append((cycle + self.LATENCY, result))
        self.taken += 1


class Memory:
    """Flat byte memory with address ranges that answer with bus errors."""

    def __init__(self, size):
        self.data = bytearray(size)
        self.read_errors = []
        self.write_errors = []

    def write(self, address, payload):
        self.data[address:address + len(payload)] = payload

    def read(self, address, length):
        return bytes(self.data[address:address + length])

    @staticmethod
    def _hits(ranges, address, length):
        return any(address < end and start < address + length for start, end in ranges)

    def read_error(self, address, length):
        return self._hits(self.read_errors, address, length)

    def write_error(self, address, length):
        return self._hits(self.write_errors, address, length)


class ReadStream:
    """DMA read stream: dense beats, in command order, poisoned from the first failing beat."""

    def __init__(self, memory, rng, latency=20, ready_rate=1.0, valid_rate=1.0):
        self.memory = memory
        self.rng = rng
        self.latency = latency
        self.ready_rate = ready_rate
        self.valid_rate = valid_rate
        self.beats = deque()
        self.cmd_ready = 0
        self.data_valid = 0
        self.commands = []

    def accept(self, cycle, command):
        self.commands.append(command)
        if command["sg_count"] != 0:
            raise AssertionError("testbench memory holds flat buffers only")
        if command["length"] == 0:
            raise AssertionError("read command of zero length")
        start = command["addr"] + command["offset"]
        poisoned = False
        for first in range(0, command["length"], 32):
            count = min(32, command["length"] - first)
            poisoned = poisoned or self.memory.read_error(start + first, count)
            payload = self.memory.read(start + first, count)
            self.beats.append((cycle + self.latency, DMA_RD_BEAT.pack(
                data=int.from_bytes(payload, "little"), bytes=count,
                last=int(first + count == command["length"]), error=int(poisoned),
                job=command["job"], slot=command["slot"])))

    def plan(self, cycle):
        self.cmd_ready = int(self.rng.random() < self.ready_rate)
        self.data_valid = int(bool(self.beats) and self.beats[0][0] <= cycle
                              and self.rng.random() < self.valid_rate)
        return self.data_valid, (self.beats[0][1] if self.beats else 0)


class WriteStream:
    """DMA write stream: one response per command once all its bytes have arrived."""

    def __init__(self, memory, rng, latency=10, ready_rate=1.0):
        self.memory = memory
        self.rng = rng
        self.latency = latency
        self.ready_rate = ready_rate
        self.commands = deque()
        self.current = None
        self.received = bytearray()
        self.responses = deque()
        self.cmd_ready = 0
        self.data_ready = 0
        self.resp_valid = 0
        self.errors = []
        self.log = []

    def accept_command(self, command):
        if command["sg_count"] != 0:
            raise AssertionError("testbench memory holds flat buffers only")
        self.commands.append(command)

    def accept_beat(self, cycle, beat):
        if self.current is None:
            if not self.commands:
                self.errors.append("write beat before its command")
                return
            self.current = self.commands.popleft()
            self.received = bytearray()
        data = beat["data"].to_bytes(32, "little")[: beat["bytes"]]
        if not beat["last"] and beat["bytes"] != 32:
            self.errors.append(f"sparse write beat of {beat['bytes']} bytes inside a command")
        self.received += data
        if beat["last"]:
            command = self.current
            self.current = None
            if len(self.received) != command["length"]:
                self.errors.append(
                    f"write of {len(self.received)} bytes for a command of {command['length']}")
            start = command["addr"] + command["offset"]
            error = self.memory.write_error(start, len(self.received))
            if not error:
                self.memory.write(start, self.received)
            self.log.append((command, bytes(self.received)))
            self.responses.append((cycle + self.latency, DMA_WR_RESP.pack(
                job=command["job"], slot=command["slot"], error=int(error))))

    def plan(self, cycle):
        self.cmd_ready = int(self.rng.random() < self.ready_rate)
        self.data_ready = int(self.rng.random() < self.ready_rate)
        self.resp_valid = int(bool(self.responses) and self.responses[0][0] <= cycle)
        return self.resp_valid, (self.responses[0][1] if self.responses else 0)


WINDOW_BITS = 1024
WORD = (1 << 32) - 1
SEQ_SPACE = 1 << 64
ST_REPLAY_REJECT = 2


class ReplayWindow:
    """Sequential judge of one inbound SA: each packet in turn, as the interface specification
    states the rules, with the ESN high word inferred as in RFC 4303 Appendix A."""

    def __init__(self, esn, top=0, seen=(), replay=True, hard_packets=0, hard_bytes=0, packets=0,
                 byte_count=0):
        self.esn = esn
        self.top = top
        self.seen = {number for number in seen if top - WINDOW_BITS < number <= top}
        self.replay = replay
        self.hard_packets = hard_packets
        self.hard_bytes = hard_bytes
        self.packets = packets
        self.bytes = byte_count

    def infer(self, low):
        if not self.esn:
            return low
        top_low, top_high = self.top & WORD, self.top >> 32
        edge = (top_low - WINDOW_BITS + 1) & WORD
        if top_low >= WINDOW_BITS - 1:
            high = top_high if low >= edge else top_high + 1
        else:
            high = top_high - 1 if low >= edge else top_high
        return (high << 32) + low

    def replayed(self, number):
        if number >= SEQ_SPACE:
            return True
        if number > self.top:
            return False
        if self.top - number >= WINDOW_BITS:
            return True
        return number in self.seen

    def judge(self, low, length, true_seq, genuine=True, bad_padding=False, dispatch_number=None):
        """Status of one packet; true_seq is the number its ICV was computed with."""
        number = self.infer(low)
        if (self.hard_packets and self.packets >= self.hard_packets) or (
                self.hard_bytes and self.bytes + length > self.hard_bytes):
            return ST_LIFETIME_EXPIRED
        if self.replay and self.replayed(number):
            return ST_REPLAY_REJECT
        if dispatch_number is not None and dispatch_number != number:
            return ST_ICV_MISMATCH
        high = (number >> 32) & WORD if self.esn else 0
        if not genuine or low != true_seq & WORD or high != (true_seq >> 32 if self.esn else 0):
            return ST_ICV_MISMATCH
        if bad_padding:
            return ST_BAD_PADDING
        if number > self.top:
            self.top = number
            self.seen = {seen for seen in self.seen if seen > self.top - WINDOW_BITS}
        if number > self.top - WINDOW_BITS:
            self.seen.add(number)
        self.packets += 1
        self.bytes += length
        return ST_SUCCESS

    def bitmap(self):
        bits = 0
        for number in self.seen:
            bits |= 1 << (number % WINDOW_BITS)
        return bits
