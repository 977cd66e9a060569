"""Testbench pieces for arr_sa: port packing, host memory on the SA stream, ESP and scheduler models."""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, First, ValueChange
from cryptography.hazmat.primitives.ciphers import Cipher, algorithms, modes
from cryptography.hazmat.primitives.ciphers.aead import AESSIV
from cryptography.hazmat.primitives.keywrap import aes_key_wrap_with_padding

from model import sha
from sa_model import expand_key, gf128_mul

TABLE_BASE = 0x4000_0000
STAGE_BASE = 0x8000_0000
RECORD_BYTES = 512

OP_ESP_OUT, OP_ESP_IN, OP_ADD, OP_DELETE, OP_FLUSH, OP_FLUSH_ALL = range(6)
ST_SUCCESS = 0
ST_KEY_UNWRAP_FAIL = 6
ST_BUS_ERROR = 7
ST_MALFORMED = 8
ST_UNCORRECTABLE = 10
UNIT_SA = 3
MEM_SA_STATE, MEM_SA_TAGS, MEM_SA_POISON = 2, 5, 6
POISON_SCRUB_BASE = 1024

FLAG_VALID, FLAG_INBOUND, FLAG_TUNNEL, FLAG_ESN = 1, 2, 4, 8
CIPHER_NULL, CIPHER_GCM, CIPHER_CBC, CIPHER_CTR, CIPHER_CHACHA = range(5)
AUTH_NONE = 0
# Auth code to (hash algorithm, HMAC key bytes, state field bytes)
HMAC_AUTHS = {1: (sha.SHA1, 20, 32), 2: (sha.SHA256, 32, 32), 3: (sha.SHA384, 48, 64), 4: (sha.SHA512, 64, 64)}
MEM_SA_AUTH = 10
STATE_OPEN, STATE_POISONED, STATE_SOFT = 1, 2, 4


def pack(fields, values):
    """Pack (name, width) fields, first field in the top bits."""
    result = 0
    for name, width in fields:
        value = values.get(name, 0)
        assert 0 <= value < (1 << width), name
        result = (result << width) | value
    return result


def unpack(fields, value):
    result = {}
    for name, width in reversed(fields):
        result[name] = value & ((1 << width) - 1)
        value >>= width
    return result


REQ = [("job", 8), ("op", 3), ("sa_index", 16), ("record_addr", 64)]
HIT = [("job", 8), ("inbound", 1), ("sa_index", 16), ("entry", 10), ("cipher", 8)]
DONE = [("job", 8), ("status", 8), ("soft_lifetime", 1), ("out_len", 32), ("info", 32)]
CMD = [("job", 8), ("slot", 5), ("sg_count", 5), ("addr", 64), ("offset", 17), ("length", 17)]
RD_BEAT = [("data", 256), ("bytes", 6), ("last", 1), ("error", 1), ("job", 8), ("slot", 5)]
WR_BEAT = [("data", 256), ("bytes", 6), ("last", 1)]
WR_RESP = [("job", 8), ("slot", 5), ("error", 1)]
SCRUB_RESULT = [("addr", 16), ("corrected", 8), ("uncorrectable", 1)]
INJECT = [("first", 11), ("second_valid", 1), ("second", 11)]
STATE = [("seq", 64), ("bytes", 64), ("packets", 64), ("soft_fired", 1)]
PARAMS = [
    ("inbound", 1), ("tunnel", 1), ("esn", 1), ("replay_enable", 1), ("outer_ipv6", 1),
    ("cipher", 8), ("auth", 8), ("key_size", 2), ("spi", 32), ("salt", 32),
    ("soft_bytes", 64), ("hard_bytes", 64), ("soft_packets", 64), ("hard_packets", 64),
    ("tunnel_template", 512),
]
KEYS = [("cipher_key", 256), ("decrypt_key", 256), ("hash_h1", 128), ("hash_h2", 128),
        ("hash_h3", 128), ("hash_h4", 128)]
AUTH_STATES = [("inner_state", 512), ("outer_state", 512)]
OPEN_ALG = 2
CHUNK = [("context_id", 5), ("kind", 2), ("last", 1), ("bytes", 5), ("icv_half", 1), ("data", 128)]
HASH_RESULT = [("context_id", 5), ("icv_match", 1), ("digest", 512)]
ERR = [("unit", 4), ("code", 8), ("ring", 6), ("job", 8), ("addr", 64)]


def set_of(index):
    return (index & 0xFF) ^ (index >> 8)


def aes_ecb(key, block):
    worker = Cipher(algorithms.AES(key), modes.ECB()).encryptor()
    return worker.update(block) + worker.finalize()


def table_key(device_key):
    return b"".join(aes_ecb(device_key, i.to_bytes(16, "big")) for i in (1, 2, 3, 4))


def seal(device_key, index, material):
    return AESSIV(table_key(device_key)).encrypt(material, [index.to_bytes(4, "little")])


def expected_keys(key, auth=AUTH_NONE):
    """sa_keys_t fields for an AES key, from the cryptography package and FIPS-197. The H
    fields of an HMAC SA are not used, so they are left out, and so is the decryption key of
    NULL encryption."""
    if not key:
        return {"cipher_key": 0}
    nk = len(key) // 4
    schedule = expand_key(key)
    h1 = int.from_bytes(aes_ecb(key, bytes(16)), "big")
    h2 = gf128_mul(h1, h1)
    h3 = gf128_mul(h2, h1)
    h4 = gf128_mul(h3, h1)
    keys = {
        "cipher_key": int.from_bytes(key.ljust(32, b"\0"), "big"),
        "decrypt_key": int.from_bytes(b"".join(schedule[-nk:]).ljust(32, b"\0"), "big"),
        "hash_h1": h1,
        "hash_h2": h2,
        "hash_h3": h3,
        "hash_h4": h4,
    }
    if auth != AUTH_NONE:
        keys = {name: keys[name] for name in ("cipher_key", "decrypt_key")}
    return keys


def expected_auth(record):
    """sa_auth_t of an HMAC SA from the model's compression function, or None."""
    if record.auth == AUTH_NONE:
        return None
    inner, outer = sha.hmac_states(HMAC_AUTHS[record.auth][0], record.hmac_key)
    return {"inner_state": int.from_bytes(inner, "big"), "outer_state": int.from_bytes(outer, "big")}


class SaRecord:
    """One SA as software sees it."""

    def __init__(self, index, key=None, inbound=False, spi=None, seq=0, rng=None, cipher=CIPHER_GCM,
                 auth=AUTH_NONE, hmac_key=None):
        rng = rng or random.Random(index)
        self.index = index
        self.key = key if key is not None else rng.randbytes(rng.choice([16, 24, 32]))
        if cipher == CIPHER_NULL:
            self.key = b""
        self.flags = FLAG_VALID | (FLAG_INBOUND if inbound else 0) | FLAG_TUNNEL | FLAG_ESN
        self.cipher = cipher
        self.auth = auth
        self.hmac_key = b""
        if auth != AUTH_NONE:
            self.hmac_key = hmac_key if hmac_key is not None else rng.randbytes(HMAC_AUTHS[auth][1])
        self.spi = spi if spi is not None else rng.getrandbits(32)
        self.salt = rng.randbytes(4)
        self.lifetimes = [rng.getrandbits(40) for _ in range(4)]
        self.seq = seq
        self.bytes = rng.getrandbits(20)
        self.packets = rng.getrandbits(16)
        self.state_flags = 0
        self.window = rng.randbytes(128)
        self.template = rng.randbytes(20).ljust(64, b"\0")

    @property
    def key_size(self):
        return {0: 0, 16: 0, 24: 1, 32: 2}[len(self.key)]

    def material(self):
        """Staged key material: the AES field, then the HMAC key of an HMAC SA."""
        return self.key.ljust(32, b"\0") + self.hmac_key

    def sealed_material(self):
        """The AES field, then the inner and outer state fields in place of the HMAC key."""
        if self.auth == AUTH_NONE:
            return self.key.ljust(32, b"\0")
        alg, _, field = HMAC_AUTHS[self.auth]
        inner, outer = sha.hmac_states(alg, self.hmac_key)
        return self.key.ljust(32, b"\0") + inner[:field] + outer[:field]

    def head(self):
        head = bytearray(288)
        head[0:2] = self.flags.to_bytes(2, "little")
        head[2] = self.cipher
        head[3] = self.auth
        head[4] = self.key_size
        head[8:12] = self.spi.to_bytes(4, "little")
        head[12:16] = self.salt
        head[16:20] = self.index.to_bytes(4, "little")
        for i, limit in enumerate(self.lifetimes):
            head[32 + 8 * i : 40 + 8 * i] = limit.to_bytes(8, "little")
        head[64:72] = self.seq.to_bytes(8, "little")
        head[72:80] = self.bytes.to_bytes(8, "little")
        head[80:88] = self.packets.to_bytes(8, "little")
        head[88:92] = self.state_flags.to_bytes(4, "little")
        head[92:96] = self.index.to_bytes(4, "little")
        head[96:224] = self.window
        head[224:288] = self.template
        return head

    def table_record(self, device_key):
        record = bytearray(RECORD_BYTES)
        record[0:288] = self.head()
        blob = seal(device_key, self.index, self.sealed_material())
        record[288:290] = len(blob).to_bytes(2, "little")
        record[290:292] = (2).to_bytes(2, "little")
        record[296:296 + len(blob)] = blob
        return record

    def staged_record(self, device_key, wrapped=None):
        record = bytearray(RECORD_BYTES)
        record[0:288] = self.head()
        record[88:96] = bytes(8)
        blob = wrapped if wrapped is not None else aes_key_wrap_with_padding(device_key, self.material())
        record[288:290] = len(blob).to_bytes(2, "little")
        record[290:292] = (1).to_bytes(2, "little")
        record[296:296 + len(blob)] = blob
        return record

    def params(self):
        return {
            "inbound": int(bool(self.flags & FLAG_INBOUND)),
            "tunnel": int(bool(self.flags & FLAG_TUNNEL)),
            "esn": int(bool(self.flags & FLAG_ESN)),
            "cipher": self.cipher,
            "auth": self.auth,
            "key_size": self.key_size,
            "spi": self.spi,
            "salt": int.from_bytes(self.salt, "little"),
            "soft_bytes": self.lifetimes[0],
            "hard_bytes": self.lifetimes[1],
            "soft_packets": self.lifetimes[2],
            "hard_packets": self.lifetimes[3],
            "tunnel_template": int.from_bytes(self.template, "little"),
        }


class HostMemory:
    """Byte-exact sparse memory behind the SA stream, with SLVERR and held write responses."""

    def __init__(self, dut, rng, read_latency=(20, 60), ready_chance=0.9):
        self.dut = dut
        self.rng = rng
        self.pages = {}
        self.read_latency = read_latency
        self.ready_chance = ready_chance
        self.write_ready_chance = ready_chance
        self.read_error = set()
        self.write_error = set()
        self.hold = set()
        self.read_log = []
        self.write_log = []
        self.cycle = 0
        self.read_queue = deque()
        # The SA stream's write port and the open marks' port, each answering in order
        self.write_queues = {"wr": deque(), "mark": deque()}
        self.response_queues = {"wr": deque(), "mark": deque()}
        self.response_queue = self.response_queues["wr"]

    def read(self, addr, length):
        out = bytearray()
        for a in range(addr, addr + length):
            page = self.pages.get(a >> 12)
            out.append(page[a & 0xFFF] if page else 0)
        return bytes(out)

    def write(self, addr, data):
        for i, byte in enumerate(data):
            a = addr + i
            page = self.pages.setdefault(a >> 12, bytearray(4096))
            page[a & 0xFFF] = byte

    def record(self, index):
        return self.read(TABLE_BASE + RECORD_BYTES * index, RECORD_BYTES)

    def put_record(self, index, record):
        self.write(TABLE_BASE + RECORD_BYTES * index, record)

    def held(self, addr):
        return any(lo <= addr < hi for lo, hi in self.hold)

    def failing(self, ranges, addr, length):
        return any(lo < addr + length and addr < hi for lo, hi in ranges)

    def start(self):
        cocotb.start_soon(self._read_side())
        cocotb.start_soon(self._write_side("wr"))
        cocotb.start_soon(self._write_side("mark"))

    async def _read_side(self):
        dut = self.dut
        dut.dma_sa_rd_cmd_ready.value = 0
        dut.dma_sa_rd_data_valid.value = 0
        dut.dma_sa_rd_data.value = 0
        beats = deque()
        current = None
        data_taken = False
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            if not int(dut.rst_n.value):
                # The memory path is reset with the block, so reads in flight are lost
                self.read_queue.clear()
                beats.clear()
                current = None
                data_taken = False
                dut.dma_sa_rd_cmd_ready.value = 0
                dut.dma_sa_rd_data_valid.value = 0
                continue
            cmd_ready = int(self.rng.random() < self.ready_chance)
            dut.dma_sa_rd_cmd_ready.value = cmd_ready
            if int(dut.sa_dma_rd_cmd_valid.value) and cmd_ready:
                cmd = unpack(CMD, int(dut.sa_dma_rd_cmd.value))
                assert cmd["sg_count"] == 0
                self.read_log.append((self.cycle, cmd))
                delay = self.rng.randint(*self.read_latency)
                self.read_queue.append((self.cycle + delay, cmd))

            if current is not None and data_taken:
                current = None
            if current is None and not beats and self.read_queue and self.read_queue[0][0] <= self.cycle:
                _, cmd = self.read_queue.popleft()
                addr = cmd["addr"] + cmd["offset"]
                data = self.read(addr, cmd["length"])
                error = self.failing(self.read_error, addr, cmd["length"])
                chunks = [data[i : i + 32] for i in range(0, len(data), 32)]
                for n, chunk in enumerate(chunks):
                    beats.append({
                        "data": int.from_bytes(chunk, "little"),
                        "bytes": len(chunk),
                        "last": int(n == len(chunks) - 1),
                        "error": int(error),
                        "job": cmd["job"],
                    })
            if current is None and beats and self.rng.random() < 0.85:
                current = beats.popleft()
            dut.dma_sa_rd_data_valid.value = int(current is not None)
            if current is not None:
                dut.dma_sa_rd_data.value = pack(RD_BEAT, current)
            data_taken = current is not None and int(dut.sa_dma_rd_data_ready.value)

    async def _write_side(self, port):
        """One write port: "wr" is the SA stream, "mark" the stream of the open marks."""
        dut = self.dut
        cmd_ready_pin = getattr(dut, f"dma_sa_{port}_cmd_ready")
        data_ready_pin = getattr(dut, f"dma_sa_{port}_data_ready")
        resp_valid_pin = getattr(dut, f"dma_sa_{port}_resp_valid")
        resp_pin = getattr(dut, f"dma_sa_{port}_resp")
        cmd_valid_pin = getattr(dut, f"sa_dma_{port}_cmd_valid")
        cmd_pin = getattr(dut, f"sa_dma_{port}_cmd")
        data_valid_pin = getattr(dut, f"sa_dma_{port}_data_valid")
        data_pin = getattr(dut, f"sa_dma_{port}_data")
        resp_ready_pin = getattr(dut, f"sa_dma_{port}_resp_ready")
        write_queue = self.write_queues[port]
        response_queue = self.response_queues[port]
        cmd_ready_pin.value = 0
        data_ready_pin.value = 0
        resp_valid_pin.value = 0
        resp_pin.value = 0
        response = None
        response_taken = False
        while True:
            await FallingEdge(dut.clk)
            if not int(dut.rst_n.value):
                # Writes whose last beat arrived have landed; the rest and all responses are lost
                write_queue.clear()
                response_queue.clear()
                response = None
                response_taken = False
                cmd_ready_pin.value = 0
                data_ready_pin.value = 0
                resp_valid_pin.value = 0
                continue
            cmd_ready = int(self.rng.random() < self.write_ready_chance)
            data_ready = int(bool(write_queue) and self.rng.random() < self.write_ready_chance)
            cmd_ready_pin.value = cmd_ready
            data_ready_pin.value = data_ready
            if int(data_valid_pin.value) and data_ready and not write_queue:
                raise AssertionError("write beat without a command")
            if int(cmd_valid_pin.value) and cmd_ready:
                cmd = unpack(CMD, int(cmd_pin.value))
                write_queue.append({"cmd": cmd, "data": bytearray()})
            if int(data_valid_pin.value) and data_ready:
                beat = unpack(WR_BEAT, int(data_pin.value))
                assert write_queue, "write beat without a command"
                entry = write_queue[0]
                entry["data"] += beat["data"].to_bytes(32, "little")[: beat["bytes"]]
                length = entry["cmd"]["length"]
                assert len(entry["data"]) <= length, "write longer than its command"
                assert bool(beat["last"]) == (len(entry["data"]) == length), "last flag misplaced"
                if beat["last"]:
                    write_queue.popleft()
                    cmd = entry["cmd"]
                    addr = cmd["addr"] + cmd["offset"]
                    error = self.failing(self.write_error, addr, length)
                    if not error:
                        self.write(addr, entry["data"])
                    self.write_log.append((self.cycle, cmd, bytes(entry["data"]), error))
                    delay = self.rng.randint(5, 30)
                    response_queue.append({"time": self.cycle + delay, "addr": addr, "cmd": cmd, "error": error})

            if response is not None and response_taken:
                response = None
            if response is None and response_queue:
                head = response_queue[0]
                if head["time"] <= self.cycle and not self.held(head["addr"]):
                    response_queue.popleft()
                    response = head
            resp_valid_pin.value = int(response is not None)
            if response is not None:
                resp_pin.value = pack(WR_RESP, {"job": response["cmd"]["job"], "error": int(response["error"])})
            response_taken = response is not None and int(resp_ready_pin.value)


class Scheduler:
    """Issues lookups in order and collects completions sent back by the SA cache."""

    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.queue = deque()
        self.done = {}
        self.done_order = []
        self.sent = 0
        self.next_job = 0
        self.last_ready = 0
        self.hit_jobs = {}

    def submit(self, op, sa_index, record_addr=0):
        job = self.next_job
        self.next_job = (self.next_job + 1) % 256
        # Job numbers wrap, so an answer from an earlier use of the number is dropped
        self.done.pop(job, None)
        self.hit_jobs.pop(job, None)
        self.queue.append({"job": job, "op": op, "sa_index": sa_index, "record_addr": record_addr})
        return job

    def start(self):
        cocotb.start_soon(self._drive())
        cocotb.start_soon(self._collect())

    async def _drive(self):
        dut = self.dut
        dut.sched_sa_req_valid.value = 0
        dut.sched_sa_req.value = 0
        current = None
        while True:
            await FallingEdge(dut.clk)
            if not int(dut.rst_n.value):
                self.queue.clear()
                current = None
                self.last_ready = 0
                dut.sched_sa_req_valid.value = 0
                continue
            if current is not None and self.last_ready:
                self.sent += 1
                current = None
            if current is None and self.queue and self.rng.random() < 0.9:
                current = self.queue.popleft()
            dut.sched_sa_req_valid.value = int(current is not None)
            if current is not None:
                dut.sched_sa_req.value = pack(REQ, current)
            self.last_ready = int(dut.sa_sched_req_ready.value)

    async def _collect(self):
        dut = self.dut
        dut.sched_sa_done_ready.value = 0
        while True:
            await FallingEdge(dut.clk)
            ready = int(self.rng.random() < 0.8)
            dut.sched_sa_done_ready.value = ready
            if int(dut.sa_sched_done_valid.value) and ready:
                done = unpack(DONE, int(dut.sa_sched_done.value))
                assert done["out_len"] == 0 and done["info"] == 0
                assert done["job"] not in self.done, f"job {done['job']} completed twice"
                self.done[done["job"]] = done["status"]
                self.done_order.append(done)


class HashPort:
    """The hash cluster's SA port: state contexts that compress one block each with the
    model's compression function and answer after a random delay, in any order."""

    def __init__(self, dut, rng, delay=(5, 120)):
        self.dut = dut
        self.rng = rng
        self.delay = delay
        self.contexts = {}
        self.results = []
        self.opens = []
        self.errors = []
        self.cycle = 0

    def start(self):
        cocotb.start_soon(self._run())

    def idle(self):
        return not self.contexts and not self.results

    async def _run(self):
        dut = self.dut
        for name in ("hash_sa_open_ready", "hash_sa_open_context", "hash_sa_chunk_ready",
                     "hash_sa_result_valid", "hash_sa_result"):
            getattr(dut, name).value = 0
        offered = None
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            if not int(dut.rst_n.value):
                self.contexts.clear()
                self.results.clear()
                offered = None
                for name in ("hash_sa_open_ready", "hash_sa_chunk_ready", "hash_sa_result_valid"):
                    getattr(dut, name).value = 0
                continue

            # Result held until taken
            if offered is not None and int(dut.sa_hash_result_ready.value):
                self.results.remove(offered)
                del self.contexts[offered["context"]]
                offered = None
            if offered is None:
                due = [r for r in self.results if r["at"] <= self.cycle]
                offered = self.rng.choice(due) if due else None
            dut.hash_sa_result_valid.value = int(offered is not None)
            if offered is not None:
                dut.hash_sa_result.value = pack(HASH_RESULT, {"context_id": offered["context"],
                                                              "digest": offered["digest"]})

            # Open into a free context
            free = [c for c in range(32) if c not in self.contexts]
            ready = int(bool(free) and self.rng.random() < 0.7)
            context = self.rng.choice(free) if free else 0
            dut.hash_sa_open_ready.value = ready
            dut.hash_sa_open_context.value = context
            if ready and int(dut.sa_hash_open_valid.value):
                alg = int(dut.sa_hash_open_alg.value)
                self.contexts[context] = {"alg": alg, "data": b"", "closed": False}
                self.opens.append((self.cycle, context, alg))

            # Key block chunks
            ready = int(self.rng.random() < 0.7)
            dut.hash_sa_chunk_ready.value = ready
            if ready and int(dut.sa_hash_chunk_valid.value):
                chunk = unpack(CHUNK, int(dut.sa_hash_chunk.value))
                state = self.contexts.get(chunk["context_id"])
                if state is None or state["closed"] or chunk["kind"] != 0 or chunk["bytes"] != 16:
                    self.errors.append(f"unexpected chunk {chunk}")
                    continue
                state["data"] += chunk["data"].to_bytes(16, "big")
                if chunk["last"]:
                    state["closed"] = True
                    alg = state["alg"]
                    if len(state["data"]) != sha.BLOCK[alg]:
                        self.errors.append(f"context {chunk['context_id']}: {len(state['data'])} bytes")
                        continue
                    digest = sha.serialize(alg, sha.compress(alg, list(sha.IV[alg]), state["data"]))
                    self.results.append({"context": chunk["context_id"], "at": self.cycle + self.rng.randint(*self.delay),
                                         "digest": int.from_bytes(digest, "big")})


class Esp:
    """Takes hits, checks the entry through the state, key and HMAC state ports, writes state
    and unpins."""

    def __init__(self, dut, rng, expect, unpin_delay=(5, 40), hold_pins=False):
        self.dut = dut
        self.rng = rng
        self.expect = expect
        self.unpin_delay = unpin_delay
        self.hold_pins = hold_pins
        self.hits = []
        self.hit_jobs = {}
        self.pinned = []
        self.checks = deque()
        self.cycle = 0
        self.bump = True
        self.errors = []
        self.state_reads = 0
        self.window_checks = 0
        self.key_reads = 0
        self.auth_reads = 0

    def start(self):
        cocotb.start_soon(self._run())

    def release(self):
        self.hold_pins = False

    async def _run(self):
        dut = self.dut
        dut.esp_sa_hit_ready.value = 0
        dut.esp_sa_state_rd_valid.value = 0
        dut.esp_sa_state_rd_entry.value = 0
        dut.esp_sa_state_wr_valid.value = 0
        dut.esp_sa_state_wr_entry.value = 0
        dut.esp_sa_state_wr.value = 0
        dut.esp_sa_window_wr_valid.value = 0
        dut.esp_sa_window_wr.value = 0
        dut.esp_sa_key_rd_valid.value = 0
        dut.esp_sa_key_rd_entry.value = 0
        dut.esp_sa_auth_rd_valid.value = 0
        dut.esp_sa_auth_rd_entry.value = 0
        dut.esp_sa_unpin_valid.value = 0
        dut.esp_sa_unpin_entry.value = 0
        work = deque()
        hit_ready = 0
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            if not int(dut.rst_n.value):
                work.clear()
                self.pinned.clear()
                self.checks.clear()
                for name in ("esp_sa_hit_ready", "esp_sa_state_rd_valid", "esp_sa_state_wr_valid",
                             "esp_sa_key_rd_valid", "esp_sa_auth_rd_valid", "esp_sa_unpin_valid"):
                    getattr(dut, name).value = 0
                continue
            # Port results due this cycle
            if int(dut.sa_esp_state_rd_valid.value):
                self._check_state()
            if int(dut.sa_esp_key_valid.value) & 1:
                self._check_keys()
            if int(dut.sa_esp_auth_valid.value):
                self._check_auth()
            while self.checks and self.checks[0]["due"] < self.cycle:
                self.errors.append(f"missing port result {self.checks.popleft()}")

            hit_ready = int(self.rng.random() < 0.7)
            dut.esp_sa_hit_ready.value = hit_ready
            if int(dut.sa_esp_hit_valid.value) and hit_ready:
                hit = unpack(HIT, int(dut.sa_esp_hit.value))
                self.hits.append(hit)
                self.hit_jobs[hit["job"]] = hit
                work.append({"hit": hit, "step": 0})

            dut.esp_sa_state_rd_valid.value = 0
            dut.esp_sa_key_rd_valid.value = 0
            dut.esp_sa_auth_rd_valid.value = 0
            dut.esp_sa_state_wr_valid.value = 0
            dut.esp_sa_window_wr_valid.value = 0
            dut.esp_sa_unpin_valid.value = 0
            if work:
                item = work[0]
                hit = item["hit"]
                model = self.expect.get(hit["sa_index"])
                if item["step"] == 0:
                    dut.esp_sa_state_rd_valid.value = 1
                    dut.esp_sa_state_rd_entry.value = hit["entry"]
                    self.checks.append({"due": self.cycle + 3, "kind": "state", "hit": hit,
                                        "model": model, "state": dict(model["state"]) if model else None,
                                        "window": model["record"].window if model else None})
                    item["step"] = 1
                elif item["step"] == 1:
                    dut.esp_sa_key_rd_valid.value = 1
                    dut.esp_sa_key_rd_entry.value = hit["entry"]
                    self.checks.append({"due": self.cycle + 3, "kind": "keys", "hit": hit, "model": model})
                    item["step"] = 2 if model is None or model.get("auth") is None else 3
                elif item["step"] == 3:
                    dut.esp_sa_auth_rd_valid.value = 1
                    dut.esp_sa_auth_rd_entry.value = hit["entry"]
                    self.checks.append({"due": self.cycle + 3, "kind": "auth", "hit": hit, "model": model,
                                        "error": model.get("auth_error", False)})
                    item["step"] = 2
                else:
                    if model is not None and self.bump and hit["inbound"] == 0:
                        model["state"]["seq"] += 1
                        model["state"]["packets"] += 1
                        model["dirty"] = True
                        dut.esp_sa_state_wr_valid.value = 1
                        dut.esp_sa_state_wr_entry.value = hit["entry"]
                        dut.esp_sa_state_wr.value = pack(STATE, model["state"])
                    elif model is not None and self.bump:
                        # An inbound commit moves the window with the counters
                        record = model["record"]
                        record.window = self.rng.randbytes(len(record.window))
                        model["state"]["seq"] += 1
                        model["state"]["packets"] += 1
                        model["dirty"] = True
                        dut.esp_sa_state_wr_valid.value = 1
                        dut.esp_sa_state_wr_entry.value = hit["entry"]
                        dut.esp_sa_state_wr.value = pack(STATE, model["state"])
                        dut.esp_sa_window_wr_valid.value = 1
                        dut.esp_sa_window_wr.value = int.from_bytes(record.window, "little")
                    work.popleft()
                    self.pinned.append({"entry": hit["entry"], "at": self.cycle + self.rng.randint(*self.unpin_delay)})
            if not self.hold_pins and self.pinned:
                ready = [p for p in self.pinned if p["at"] <= self.cycle]
                if ready:
                    self.pinned.remove(ready[0])
                    dut.esp_sa_unpin_valid.value = 1
                    dut.esp_sa_unpin_entry.value = ready[0]["entry"]

    def _check_state(self):
        check = self.checks.popleft()
        if check["kind"] != "state" or check["due"] != self.cycle:
            self.errors.append(f"state result out of step: {check}")
            return
        self.state_reads += 1
        if check["model"] is None:
            return
        state = unpack(STATE, int(self.dut.sa_esp_state.value))
        params = unpack(PARAMS, int(self.dut.sa_esp_params.value))
        for name, value in check["state"].items():
            if state[name] != value:
                self.errors.append(f"SA {check['hit']['sa_index']} state {name} {state[name]:#x} != {value:#x}")
        window = int(self.dut.sa_esp_window.value).to_bytes(len(check["window"]), "little")
        self.window_checks += 1
        if window != check["window"]:
            self.errors.append(f"SA {check['hit']['sa_index']} window differs")
        for name, value in check["model"]["params"].items():
            if params[name] != value:
                self.errors.append(f"SA {check['hit']['sa_index']} param {name} {params[name]:#x} != {value:#x}")
        if check["hit"]["cipher"] != check["model"]["params"]["cipher"]:
            self.errors.append(f"SA {check['hit']['sa_index']} hit cipher {check['hit']['cipher']} "
                               f"!= {check['model']['params']['cipher']}")

    def _check_keys(self):
        check = self.checks.popleft()
        if check["kind"] != "keys" or check["due"] != self.cycle:
            self.errors.append(f"key result out of step: {check}")
            return
        self.key_reads += 1
        if check["model"] is None:
            return
        keys = unpack(KEYS, int(self.dut.sa_esp_keys.value) & ((1 << 1024) - 1))
        for name, value in check["model"]["keys"].items():
            if keys[name] != value:
                self.errors.append(f"SA {check['hit']['sa_index']} {name} {keys[name]:#x} != {value:#x}")


    def _check_auth(self):
        check = self.checks.popleft()
        if check["kind"] != "auth" or check["due"] != self.cycle:
            self.errors.append(f"HMAC state result out of step: {check}")
            return
        self.auth_reads += 1
        error = int(self.dut.sa_esp_auth_error.value)
        sa = check["hit"]["sa_index"]
        if error != int(check["error"]):
            self.errors.append(f"SA {sa} HMAC state error flag {error}")
            return
        if error:
            return
        auth = unpack(AUTH_STATES, int(self.dut.sa_esp_auth.value))
        for name, value in check["model"]["auth"].items():
            if auth[name] != value:
                self.errors.append(f"SA {sa} {name} {auth[name]:#x} != {value:#x}")


class ErrorMonitor:
    def __init__(self, dut):
        self.dut = dut
        self.events = []

    def start(self):
        cocotb.start_soon(self._run())

    # The monitors draw nothing, so they sleep while their valid is low
    async def _run(self):
        valid = self.dut.sa_host_err_valid
        while True:
            await FallingEdge(self.dut.clk)
            if int(valid.value):
                self.events.append(unpack(ERR, int(self.dut.sa_host_err.value)))
            else:
                await ValueChange(valid)


class ScrubMonitor:
    def __init__(self, dut):
        self.dut = dut
        self.results = []
        self.applied = 0

    def start(self):
        cocotb.start_soon(self._run())

    async def _run(self):
        valid = self.dut.sa_err_scrub_result_valid
        applied = self.dut.sa_err_inject_applied
        while True:
            await FallingEdge(self.dut.clk)
            busy = False
            if int(valid.value):
                self.results.append(unpack(SCRUB_RESULT, int(self.dut.sa_err_scrub_result.value)))
                busy = True
            if int(applied.value):
                self.applied += 1
                busy = True
            if not busy:
                await First(ValueChange(valid), ValueChange(applied))


class Handles:
    """The DUT's signals, each looked up once, for the models that touch them every cycle."""

    def __init__(self, dut):
        self._dut = dut

    def __getattr__(self, name):
        handle = getattr(self._dut, name)
        setattr(self, name, handle)
        return handle


class Bench:
    def __init__(self, dut, seed, read_latency=(20, 60), unpin_delay=(5, 40)):
        self.dut = dut
        self.rng = random.Random(seed)
        self.device_key = self.rng.randbytes(32)
        handles = Handles(dut)
        self.memory = HostMemory(handles, self.rng, read_latency)
        self.sched = Scheduler(handles, self.rng)
        self.expect = {}
        self.esp = Esp(handles, self.rng, self.expect, unpin_delay)
        # The port model draws from its own stream, so the other models' draws stay as they were
        self.hash = HashPort(handles, random.Random(f"hash port {seed}"))
        self.sched.hit_jobs = self.esp.hit_jobs
        self.errors = ErrorMonitor(handles)
        self.scrubs = ScrubMonitor(handles)

    async def reset(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        dut.rst_n.value = 0
        dut.host_sa_table_base.value = TABLE_BASE
        dut.host_sa_key_load.value = 0
        dut.host_sa_zeroize.value = 0
        dut.device_key.value = 0
        dut.device_key_valid.value = 0
        dut.sched_sa_req_valid.value = 0
        dut.esp_sa_hit_ready.value = 0
        dut.err_sa_scrub_valid.value = 0
        dut.err_sa_scrub_addr.value = 0
        dut.err_sa_inject_valid.value = 0
        dut.err_sa_inject_memory.value = 0
        dut.err_sa_inject.value = 0
        for name in ("hash_sa_open_ready", "hash_sa_chunk_ready", "hash_sa_result_valid",
                     "esp_sa_auth_rd_valid"):
            getattr(dut, name).value = 0
        await ClockCycles(dut.clk, 3)
        for name in ("sa_sched_req_ready", "sa_esp_hit_valid", "sa_sched_done_valid", "sa_dma_rd_cmd_valid",
                     "sa_dma_wr_cmd_valid", "sa_dma_wr_data_valid", "sa_host_err_valid",
                     "sa_hash_open_valid", "sa_hash_chunk_valid", "sa_esp_auth_valid"):
            assert int(getattr(dut, name).value) == 0, f"{name} high in reset"
        dut.rst_n.value = 1
        self.memory.start()
        self.sched.start()
        self.esp.start()
        self.hash.start()
        self.errors.start()
        self.scrubs.start()
        await ClockCycles(dut.clk, 2)

    async def reset_again(self, cycles=4):
        """rst_n in mid-traffic. RAM contents stay as they were, as on silicon."""
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        dut.device_key_valid.value = 0
        await ClockCycles(dut.clk, cycles)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        await ClockCycles(dut.clk, 2)

    async def load_key(self, key=None):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.device_key.value = int.from_bytes(key or self.device_key, "big")
        dut.device_key_valid.value = 1
        dut.host_sa_key_load.value = 1
        await FallingEdge(dut.clk)
        dut.host_sa_key_load.value = 0
        for _ in range(400):
            await FallingEdge(dut.clk)
            if int(dut.sa_host_key_loaded.value):
                return
        raise AssertionError("device key never reported loaded")

    async def scrub(self, entry, limit=2000):
        """One scrub request, as the error manager sends it, held until it is taken."""
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.err_sa_scrub_valid.value = 1
        dut.err_sa_scrub_addr.value = entry
        for _ in range(limit):
            taken = int(dut.sa_err_scrub_ready.value)
            await FallingEdge(dut.clk)
            if taken:
                break
        else:
            raise AssertionError(f"scrub of {entry} never taken")
        dut.err_sa_scrub_valid.value = 0

    async def scrub_results(self, entry, cycles=200):
        """Scrub one entry and return the error results that arrive within a number of cycles.
        The store also reports its clean words, which are left out."""
        start = len(self.scrubs.results)
        await self.scrub(entry)
        await ClockCycles(self.dut.clk, cycles)
        return [r for r in self.scrubs.results[start:] if r["corrected"] or r["uncorrectable"]]

    async def inject(self, memory, first, second=None):
        """Arm a one- or two-bit flip of the next write to a memory, once the clearing walks
        after reset are over."""
        dut = self.dut
        await FallingEdge(dut.clk)
        while int(dut.lookup_stop.value) or int(dut.lookup.poison_init.value):
            await FallingEdge(dut.clk)
        dut.err_sa_inject_valid.value = 1
        dut.err_sa_inject_memory.value = memory
        dut.err_sa_inject.value = pack(INJECT, {"first": first, "second_valid": int(second is not None),
                                                 "second": second or 0})
        await FallingEdge(dut.clk)
        dut.err_sa_inject_valid.value = 0

    def add_table_sa(self, record):
        self.memory.put_record(record.index, record.table_record(self.device_key))
        self.model(record)

    def model(self, record):
        self.expect[record.index] = {
            "record": record,
            "params": record.params(),
            "keys": expected_keys(record.key, record.auth),
            "auth": expected_auth(record),
            "state": {"seq": record.seq, "bytes": record.bytes, "packets": record.packets,
                      "soft_fired": int(bool(record.state_flags & STATE_SOFT))},
            "dirty": False,
        }

    async def wait_quiet(self, jobs, limit=8000):
        """Wait until each job has a hit or a completion."""
        for _ in range(limit):
            await FallingEdge(self.dut.clk)
            if all(job in self.esp.hit_jobs or job in self.sched.done for job in jobs):
                return
        missing = [j for j in jobs if j not in self.esp.hit_jobs and j not in self.sched.done]
        self.dump()
        raise AssertionError(f"jobs never answered: {missing[:10]}")

    def dump(self):
        dut = self.dut
        names = ["fill.engine.step_q", "fill.engine.job_q", "lookup.b_valid_q", "lookup.b_fresh_q", "lookup.entry_active_q",
                 "lookup.entry_filling_q", "lookup.replay_valid", "lookup.tag_error", "lookup.poison_init",
                 "keys.step_q", "keys.loaded_q", "fill.victim.write_q", "fill.victim.slot_used_q", "lookup.req_valid",
                 "lookup.stop", "lookup.do_allocate", "lookup.victim_found", "lookup.free_found", "lookup.locked"]
        for name in names:
            handle = dut
            for part in name.split("."):
                handle = getattr(handle, part)
            try:
                dut._log.info("%s = %s", name, hex(int(handle.value)))
            except ValueError:
                dut._log.info("%s = %s", name, handle.value)
        dut._log.info("reads %s writes %s hits %d done %s", len(self.memory.read_log), len(self.memory.write_log),
                      len(self.esp.hits), self.sched.done)
        dut._log.info("hits %s", [(h["job"], h["sa_index"], h["entry"]) for h in self.esp.hits])
        dut._log.info("reads %s", [(c, cmd["addr"], cmd["job"]) for c, cmd in self.memory.read_log])
        dut._log.info("sent %d queue %d", self.sched.sent, len(self.sched.queue))

    async def drain_pins(self, limit=20000):
        for _ in range(limit):
            await FallingEdge(self.dut.clk)
            if not self.esp.pinned and not self.esp.checks:
                await ClockCycles(self.dut.clk, 5)
                return
        raise AssertionError("pins never drained")

    def check_clean(self):
        assert not self.esp.errors, self.esp.errors[:5]
        assert not self.hash.errors, self.hash.errors[:5]
