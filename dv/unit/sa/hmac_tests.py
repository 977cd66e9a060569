"""HMAC SAs in the SA cache and key store: sa_add, sealed records, fills and the HMAC state port."""

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge
from cryptography.hazmat.primitives.ciphers import Cipher, algorithms, modes
from cryptography.hazmat.primitives.keywrap import aes_key_wrap_with_padding

from sa_env import (
    AUTH_NONE, CIPHER_CBC, CIPHER_CHACHA, CIPHER_CTR, CIPHER_GCM, CIPHER_NULL, HMAC_AUTHS, MEM_SA_AUTH, OP_ADD,
    OP_ESP_IN, OP_ESP_OUT, STAGE_BASE, ST_KEY_UNWRAP_FAIL, ST_MALFORMED, ST_SUCCESS, ST_UNCORRECTABLE, TABLE_BASE, Bench,
    SaRecord,
    seal,
)
from sa_tests import same_set, wait_for

# Every accepted HMAC pair with the AES key sizes of the specification
PAIRS = [(cipher, auth, size) for cipher in (CIPHER_CBC, CIPHER_CTR) for auth in HMAC_AUTHS for size in (16, 24, 32)]
PAIRS += [(CIPHER_NULL, auth, 0) for auth in HMAC_AUTHS]

# Chunk 15 of the 16 SECDED chunks holds the top of the inner state
CHUNK_CODE_BITS = 72
INNER_TOP_CHUNK = 15


def kwp_wrap(kek, material, padded_length, length=None):
    """RFC 5649 wrap with a free choice of padding bytes and message length indicator."""
    length = len(material) if length is None else length
    padded = material.ljust(padded_length, b"\0")
    count = len(padded) // 8
    a = bytes.fromhex("a65959a6") + length.to_bytes(4, "big")
    r = [padded[8 * i : 8 * i + 8] for i in range(count)]
    encrypt = Cipher(algorithms.AES(kek), modes.ECB()).encryptor()
    for j in range(6):
        for i in range(count):
            block = encrypt.update(a + r[i])
            a = (int.from_bytes(block[:8], "big") ^ (count * j + i + 1)).to_bytes(8, "big")
            r[i] = block[8:]
    return a + b"".join(r)


def hmac_record(bench, index, cipher, auth, size, **options):
    return SaRecord(index, key=bench.rng.randbytes(size) if size else b"", rng=bench.rng, cipher=cipher, auth=auth,
                    **options)


async def add(bench, record, address, wrapped=None, patch=None):
    staged = record.staged_record(bench.device_key, wrapped)
    if patch:
        patch(staged)
    bench.memory.write(address, staged)
    job = bench.sched.submit(OP_ADD, record.index, address)
    await bench.wait_quiet([job], limit=20000)
    return bench.sched.done.get(job)


class KeyEngineWatch:
    """Cycles from each accepted key engine request to its result."""

    def __init__(self, dut):
        self.dut = dut
        self.spans = []

    def start(self):
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.dut
        begin = None
        cycle = 0
        while True:
            await FallingEdge(dut.clk)
            cycle += 1
            if int(dut.key_request_valid.value) and int(dut.key_request_ready.value):
                begin = (cycle, int(dut.key_request_seal.value), int(dut.key_request_auth.value))
            if int(dut.key_result_valid.value) and begin is not None:
                self.spans.append((begin[1], begin[2], cycle - begin[0]))
                begin = None


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def sa_add_every_hmac_pair(dut):
    """sa_add of every accepted HMAC pair seals the AES field and the HMAC states of the model,
    and a fill of each puts the AES key and those states on the key and HMAC state ports."""
    bench = Bench(dut, seed=41)
    await bench.reset()
    await bench.load_key()
    watch = KeyEngineWatch(dut)
    watch.start()
    records = []
    for offset, (cipher, auth, size) in enumerate(PAIRS):
        record = hmac_record(bench, 7000 + 37 * offset, cipher, auth, size, inbound=offset % 2 == 1)
        old = bench.rng.randbytes(512)
        bench.memory.put_record(record.index, old)
        status = await add(bench, record, STAGE_BASE + 0x1000 * offset)
        assert status == ST_SUCCESS, f"cipher {cipher} auth {auth} key {size}: status {status}"
        table = bench.memory.record(record.index)
        head = record.head()
        assert table[0:64] == head[0:64] and table[96:288] == head[96:288]
        assert int.from_bytes(table[88:92], "little") == 0
        assert int.from_bytes(table[92:96], "little") == record.index
        blob = seal(bench.device_key, record.index, record.sealed_material())
        assert len(blob) == (112 if HMAC_AUTHS[auth][2] == 32 else 176)
        assert table[288:292] == len(blob).to_bytes(2, "little") + bytes([2, 0])
        assert table[296 : 296 + len(blob)] == blob, f"cipher {cipher} auth {auth}: sealed blob differs"
        assert table[296 + len(blob) : 472] == bytes(176 - len(blob)), "bytes behind the blob not zero"
        assert table[472:] == old[472:], "sa_add wrote past byte 471"
        bench.model(record)
        records.append(record)

    # An AES-GCM record still ends at byte 343
    gcm = SaRecord(6999, key=bench.rng.randbytes(32), rng=bench.rng)
    old = bench.rng.randbytes(512)
    bench.memory.put_record(gcm.index, old)
    assert await add(bench, gcm, STAGE_BASE) == ST_SUCCESS
    table = bench.memory.record(gcm.index)
    assert table[296:344] == seal(bench.device_key, gcm.index, gcm.sealed_material())
    assert table[344:] == old[344:], "AES-GCM sa_add wrote past byte 343"

    # Two state contexts per sa_add, opened with the record's algorithm
    algs = [alg for _, _, alg in bench.hash.opens]
    assert algs == [HMAC_AUTHS[r.auth][0] for r in records for _ in range(2)], algs
    assert bench.hash.idle()

    jobs = [bench.sched.submit(OP_ESP_IN if r.flags & 2 else OP_ESP_OUT, r.index) for r in records]
    await bench.wait_quiet(jobs, limit=60000)
    await bench.drain_pins()
    bench.check_clean()
    assert all(job in bench.esp.hit_jobs for job in jobs)
    assert bench.esp.auth_reads == len(records)
    for job, record in zip(jobs, records):
        assert bench.esp.hit_jobs[job]["cipher"] == record.cipher

    for seal_request, auth, cycles in watch.spans:
        dut._log.info("key engine %s auth %d: %d cycles", "sa_add" if seal_request else "fill", auth, cycles)
    for auth in sorted(HMAC_AUTHS):
        fills = [c for s, a, c in watch.spans if not s and a == auth]
        adds = [c for s, a, c in watch.spans if s and a == auth]
        dut._log.info("auth %d: fill %d to %d cycles, sa_add %d to %d cycles", auth, min(fills), max(fills),
                      min(adds), max(adds))


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def hmac_refusals(dut):
    """Pairs outside the table and wrong blob lengths are malformed. A wrong wrap key, padding
    bytes that are not zero, a length indicator that differs from the pair's and a tampered
    sealed state field fail with key unwrap failure."""
    bench = Bench(dut, seed=42)
    await bench.reset()
    await bench.load_key()
    index = 7500
    malformed = [
        ("AES-GCM with HMAC-SHA-256-128", CIPHER_GCM, 2, 32),
        ("ChaCha20-Poly1305 with HMAC-SHA1-96", CIPHER_CHACHA, 1, 32),
        ("AES-CBC without HMAC", CIPHER_CBC, AUTH_NONE, 32),
        ("AES-CTR without HMAC", CIPHER_CTR, AUTH_NONE, 16),
        ("NULL without HMAC", CIPHER_NULL, AUTH_NONE, 0),
    ]
    for name, cipher, auth, size in malformed:
        record = SaRecord(index, key=bytes(size), cipher=cipher, auth=auth)
        status = await add(bench, record, STAGE_BASE)
        assert status == ST_MALFORMED, f"{name}: status {status}"
        assert bench.memory.record(index)[0] & 1 == 0
        index += 1

    def set_byte(offset, value):
        def patch(staged):
            staged[offset] = value
        return patch

    def set_length(value):
        def patch(staged):
            staged[288:290] = value.to_bytes(2, "little")
        return patch

    patched = [
        ("auth 5", CIPHER_CTR, 2, 16, set_byte(3, 5)),
        ("NULL with key size 1", CIPHER_NULL, 2, 0, set_byte(4, 1)),
        ("AES-CBC with key size 3", CIPHER_CBC, 4, 32, set_byte(4, 3)),
        ("SHA-1 blob length 72", CIPHER_CTR, 1, 32, set_length(72)),
        ("SHA-512 blob length 88", CIPHER_CBC, 4, 32, set_length(88)),
        ("wrapped format 2", CIPHER_CBC, 2, 16, set_byte(290, 2)),
    ]
    for name, cipher, auth, size, patch in patched:
        record = hmac_record(bench, index, cipher, auth, size)
        status = await add(bench, record, STAGE_BASE, patch=patch)
        assert status == ST_MALFORMED, f"{name}: status {status}"
        index += 1

    # The raw wrapper matches the cryptography package for a well-formed blob
    sha1 = hmac_record(bench, index, CIPHER_CBC, 1, 16)
    assert kwp_wrap(bench.device_key, sha1.material(), 56) == aes_key_wrap_with_padding(bench.device_key,
                                                                                           sha1.material())
    unwrap_failures = [
        ("wrong wrap key", sha1, aes_key_wrap_with_padding(bytes(32), sha1.material())),
        ("padding not zero", sha1, kwp_wrap(bench.device_key, sha1.material() + b"\x01", 56, 52)),
    ]
    sha256 = hmac_record(bench, index + 1, CIPHER_CTR, 2, 32)
    unwrap_failures.append(("60 bytes for SHA-256", sha256, aes_key_wrap_with_padding(bench.device_key,
                                                                                       sha256.material()[:60])))
    sha384 = hmac_record(bench, index + 2, CIPHER_NULL, 3, 0)
    unwrap_failures.append(("length indicator 79", sha384, kwp_wrap(bench.device_key, sha384.material(), 80, 79)))
    for name, record, wrapped in unwrap_failures:
        status = await add(bench, record, STAGE_BASE, wrapped=wrapped)
        assert status == ST_KEY_UNWRAP_FAIL, f"{name}: status {status}"
        assert bench.memory.record(record.index)[0] & 1 == 0

    # Table records: a sealed blob of the wrong length, and a tampered outer state field
    short = hmac_record(bench, index + 3, CIPHER_CBC, 3, 24)
    record = short.table_record(bench.device_key)
    record[288:290] = (112).to_bytes(2, "little")
    bench.memory.put_record(short.index, record)
    tampered = hmac_record(bench, index + 4, CIPHER_CTR, 2, 16)
    record = tampered.table_record(bench.device_key)
    record[296 + 100] ^= 0x10
    bench.memory.put_record(tampered.index, record)
    jobs = [bench.sched.submit(OP_ESP_OUT, short.index), bench.sched.submit(OP_ESP_OUT, tampered.index)]
    await bench.wait_quiet(jobs)
    assert [bench.sched.done.get(job) for job in jobs] == [ST_MALFORMED, ST_KEY_UNWRAP_FAIL]
    assert bench.hash.idle()
    bench.check_clean()


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def hmac_fills_and_evictions(dut):
    """HMAC and GCM SAs share sets, so entries are evicted and refilled between uses. Every hit
    reads the HMAC states of its own SA, and GCM hits read the H powers as before."""
    bench = Bench(dut, seed=43)
    await bench.reset()
    await bench.load_key()
    rng = bench.rng
    records = []
    for set_index in (20, 21):
        for offset, index in enumerate(same_set(set_index, 6)):
            if offset % 3 == 2:
                record = SaRecord(index, rng=rng)
            else:
                cipher, auth, size = rng.choice(PAIRS)
                record = hmac_record(bench, index, cipher, auth, size)
            bench.add_table_sa(record)
            records.append(record)
    jobs = [bench.sched.submit(OP_ESP_OUT, rng.choice(records).index) for _ in range(60)]
    await bench.wait_quiet(jobs, limit=100000)
    await bench.drain_pins()
    bench.check_clean()
    assert all(job in bench.esp.hit_jobs for job in jobs)
    hmac_hits = sum(1 for job in jobs if bench.expect[bench.esp.hit_jobs[job]["sa_index"]]["auth"] is not None)
    assert bench.esp.auth_reads == hmac_hits and hmac_hits > 20
    dut._log.info("%d fills for %d jobs, %d HMAC state reads", len(bench.memory.read_log), len(jobs), hmac_hits)


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def zeroize_clears_hmac_states(dut):
    """Zeroize clears every HMAC state word and the key engine's copy of the key material."""
    bench = Bench(dut, seed=44)
    await bench.reset()
    await bench.load_key()
    records = [hmac_record(bench, 7700 + i, CIPHER_CBC, 1 + i % 4, 32) for i in range(6)]
    for record in records:
        bench.add_table_sa(record)
    jobs = [bench.sched.submit(OP_ESP_OUT, r.index) for r in records]
    await bench.wait_quiet(jobs)
    await bench.drain_pins()
    entries = {bench.esp.hit_jobs[job]["entry"] for job in jobs}
    memory = dut.store.auth_ram.ram.gen_flops.memory
    assert all(int(memory[entry].value) != 0 for entry in entries)
    assert int(dut.keys.text_q.value) != 0

    await FallingEdge(dut.clk)
    dut.host_sa_zeroize.value = 1
    await FallingEdge(dut.clk)
    dut.host_sa_zeroize.value = 0
    await wait_for(dut, lambda: int(dut.sa_host_zeroize_busy.value) == 0, 40000, "zeroize")
    left = [entry for entry in range(1024) if int(memory[entry].value) != 0]
    assert not left, f"HMAC state words left after zeroize: {left[:8]}"
    assert int(dut.keys.text_q.value) == 0
    late = bench.sched.submit(OP_ESP_OUT, records[0].index)
    await bench.wait_quiet([late])
    assert bench.sched.done.get(late) == ST_KEY_UNWRAP_FAIL
    bench.check_clean()


async def inject(bench, first, second=None):
    dut = bench.dut
    await FallingEdge(dut.clk)
    dut.err_sa_inject_memory.value = MEM_SA_AUTH
    dut.err_sa_inject.value = (first << 12) | ((second is not None) << 11) | (second or 0)
    dut.err_sa_inject_valid.value = 1
    await FallingEdge(dut.clk)
    dut.err_sa_inject_valid.value = 0


@cocotb.test(timeout_time=1000, timeout_unit="us")
async def hmac_state_injected_errors(dut):
    """A single-bit error injected into an HMAC state word is corrected on the port. A double-bit
    error is flagged on the port with the read, reported as uncorrectable, and the SA is poisoned."""
    bench = Bench(dut, seed=45)
    await bench.reset()
    await bench.load_key()
    applied = []

    async def watch_applied():
        while True:
            await FallingEdge(dut.clk)
            if int(dut.sa_err_inject_applied.value):
                applied.append(1)

    cocotb.start_soon(watch_applied())
    base = INNER_TOP_CHUNK * CHUNK_CODE_BITS
    single = hmac_record(bench, 7800, CIPHER_CTR, 2, 16)
    bench.add_table_sa(single)
    await inject(bench, base + 7)
    job = bench.sched.submit(OP_ESP_OUT, single.index)
    await bench.wait_quiet([job])
    await bench.drain_pins()
    bench.check_clean()
    assert len(applied) == 1 and bench.esp.auth_reads == 1

    double = hmac_record(bench, 7801, CIPHER_CBC, 4, 32)
    bench.add_table_sa(double)
    bench.expect[double.index]["auth_error"] = True
    await inject(bench, base + 3, base + 40)
    job = bench.sched.submit(OP_ESP_OUT, double.index)
    await bench.wait_quiet([job])
    await bench.drain_pins()
    bench.check_clean()
    assert len(applied) == 2 and bench.esp.auth_reads == 2
    await ClockCycles(dut.clk, 200)
    assert any(e["code"] == ST_UNCORRECTABLE for e in bench.errors.events), bench.errors.events
    later = bench.sched.submit(OP_ESP_OUT, double.index)
    await bench.wait_quiet([later])
    assert bench.sched.done.get(later) == ST_UNCORRECTABLE


@cocotb.test(timeout_time=1000, timeout_unit="us")
async def hmac_tail_reads_behind_queued_fills(dut):
    """Eight queued misses, HMAC and GCM SAs in turn, with a 200-cycle read latency. Each HMAC
    fill reads the rest of its blob in a second read, the reads of the fills behind it are
    dropped and sent again, and every SA still fills with its own keys and states."""
    bench = Bench(dut, seed=47, read_latency=(200, 200))
    await bench.reset()
    await bench.load_key()
    rng = bench.rng
    records = []
    for position, set_index in enumerate(range(110, 118)):
        index = same_set(set_index, 1)[0]
        if position % 2 == 0:
            cipher, auth, size = rng.choice(PAIRS)
            record = hmac_record(bench, index, cipher, auth, size)
        else:
            record = SaRecord(index, rng=rng)
        bench.add_table_sa(record)
        records.append(record)
    start = len(bench.memory.read_log)
    jobs = [bench.sched.submit(OP_ESP_OUT, record.index) for record in records]
    await bench.wait_quiet(jobs, limit=40000)
    await bench.drain_pins()
    bench.check_clean()
    assert all(job in bench.esp.hit_jobs for job in jobs)
    assert bench.esp.auth_reads == 4

    # One tail read per HMAC SA, none for a GCM SA, and every read of whole beats
    reads = [cmd for _, cmd in bench.memory.read_log[start:]]
    for position, record in enumerate(records):
        address = TABLE_BASE + 512 * record.index
        heads = [cmd for cmd in reads if cmd["addr"] == address and cmd["offset"] == 0]
        tails = [cmd for cmd in reads if cmd["addr"] == address and cmd["offset"] == 352]
        assert heads and all(cmd["length"] == 352 for cmd in heads)
        assert len(tails) == (1 if position % 2 == 0 else 0)
        assert all(cmd["length"] == 120 for cmd in tails)
    dropped = len(reads) - len(records) - 4
    dut._log.info("%d record reads for 8 fills, %d of them dropped behind a tail read", len(reads), dropped)
    assert dropped > 0, "no read was dropped behind a tail read"
