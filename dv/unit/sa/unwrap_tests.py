"""PKA key unwrap port of the key store against the cryptography package's RFC 5649 unwrap."""

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge
from cryptography.hazmat.primitives.keywrap import aes_key_wrap_with_padding

from sa_env import OP_ADD, OP_ESP_OUT, STAGE_BASE, ST_SUCCESS, Bench, SaRecord

WORD_BYTES = 8
RSA_4096_RECORD_WORDS = 11 * 32 + 4


class UnwrapPort:
    """Drives the request side with random gaps and the response side with random stalls.
    It is made before the reset, so the port is idle from the first cycle."""

    def __init__(self, bench, rate=0.8):
        self.dut = bench.dut
        self.rng = bench.rng
        self.rate = rate
        self.dut.pka_sa_unwrap_req_valid.value = 0
        self.dut.pka_sa_unwrap_req.value = 0
        self.dut.pka_sa_unwrap_rsp_ready.value = 0

    async def send(self, blob):
        dut = self.dut
        words = [blob[i : i + WORD_BYTES] for i in range(0, len(blob), WORD_BYTES)]
        for index, word in enumerate(words):
            while self.rng.random() > self.rate:
                await FallingEdge(dut.clk)
            dut.pka_sa_unwrap_req.value = (int.from_bytes(word, "little") << 1) | (index == len(words) - 1)
            dut.pka_sa_unwrap_req_valid.value = 1
            while True:
                await RisingEdge(dut.clk)
                if int(dut.sa_pka_unwrap_req_ready.value):
                    break
            await FallingEdge(dut.clk)
            dut.pka_sa_unwrap_req_valid.value = 0

    async def receive(self, limit=200_000):
        """(plaintext, fail) once the last word arrives."""
        dut = self.dut
        words = []
        for _ in range(limit):
            await FallingEdge(dut.clk)
            ready = self.rng.random() < self.rate
            dut.pka_sa_unwrap_rsp_ready.value = int(ready)
            await RisingEdge(dut.clk)
            if ready and int(dut.sa_pka_unwrap_rsp_valid.value):
                response = int(dut.sa_pka_unwrap_rsp.value)
                words.append((response >> 2).to_bytes(WORD_BYTES, "little"))
                if response & 2:
                    await FallingEdge(dut.clk)
                    dut.pka_sa_unwrap_rsp_ready.value = 0
                    return b"".join(words), bool(response & 1)
        raise AssertionError("unwrap never answered")

    async def unwrap(self, blob):
        sender = cocotb.start_soon(self.send(blob))
        result = await self.receive()
        await sender
        return result


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def unwrap_records(dut):
    """Records from 16 bytes to the RSA-4096 key record, and lengths that need padding,
    come back exactly as wrapped."""
    bench = Bench(dut, seed=41)
    port = UnwrapPort(bench)
    await bench.reset()
    await bench.load_key()
    for length in (9, 13, 16, 40, 92 * WORD_BYTES, RSA_4096_RECORD_WORDS * WORD_BYTES):
        plain = bench.rng.randbytes(length)
        blob = aes_key_wrap_with_padding(bench.device_key, plain)
        result, fail = await port.unwrap(blob)
        padded = plain + bytes(-len(plain) % WORD_BYTES)
        assert (result, fail) == (padded, False), f"{length}-byte record"


@cocotb.test(timeout_time=1000, timeout_unit="us")
async def unwrap_failures(dut):
    """A corrupted blob, a wrong key, no key, a key cleared by zeroize, a key load in
    mid-unwrap and a two-word blob (the single-block case, which the server does not take)
    all fail on the last word and return zeros."""
    bench = Bench(dut, seed=42)
    port = UnwrapPort(bench)
    await bench.reset()
    plain = bench.rng.randbytes(40 * WORD_BYTES)
    blob = aes_key_wrap_with_padding(bench.device_key, plain)

    result, fail = await port.unwrap(blob)
    assert (result, fail) == (bytes(len(plain)), True), "no device key"

    await bench.load_key()
    corrupted = bytearray(blob)
    corrupted[bench.rng.randrange(len(corrupted))] ^= 0x20
    result, fail = await port.unwrap(bytes(corrupted))
    assert (result, fail) == (bytes(len(plain)), True), "corrupted blob"
    result, fail = await port.unwrap(aes_key_wrap_with_padding(bytes(32), plain))
    assert (result, fail) == (bytes(len(plain)), True), "wrapped under another key"
    result, fail = await port.unwrap(blob[:16])
    assert (result, fail) == (bytes(WORD_BYTES), True), "two-word blob"

    receiver = cocotb.start_soon(port.unwrap(blob))
    await ClockCycles(dut.clk, 400)
    await FallingEdge(dut.clk)
    dut.host_sa_key_load.value = 1
    await FallingEdge(dut.clk)
    dut.host_sa_key_load.value = 0
    result, fail = await receiver
    assert (result, fail) == (bytes(len(plain)), True), "key load in mid-unwrap"

    await FallingEdge(dut.clk)
    dut.host_sa_zeroize.value = 1
    await FallingEdge(dut.clk)
    dut.host_sa_zeroize.value = 0
    for _ in range(20000):
        await FallingEdge(dut.clk)
        if not int(dut.sa_host_zeroize_busy.value):
            break
    else:
        raise AssertionError("zeroize never finished")
    result, fail = await port.unwrap(blob)
    assert (result, fail) == (bytes(len(plain)), True), "after zeroize"

    await bench.load_key()
    result, fail = await port.unwrap(blob)
    assert (result, fail) == (plain, False), "after the key is loaded again"


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def unwrap_shares_the_core(dut):
    """An sa_add and a fill run while the longest record is unwrapped, and both finish
    before it does."""
    bench = Bench(dut, seed=43)
    port = UnwrapPort(bench, rate=1.0)
    await bench.reset()
    await bench.load_key()
    plain = bench.rng.randbytes(RSA_4096_RECORD_WORDS * WORD_BYTES)
    unwrapping = cocotb.start_soon(port.unwrap(aes_key_wrap_with_padding(bench.device_key, plain)))
    await ClockCycles(dut.clk, 2000)

    fresh = SaRecord(4097, key=bench.rng.randbytes(32))
    bench.memory.write(STAGE_BASE, fresh.staged_record(bench.device_key))
    add = bench.sched.submit(OP_ADD, 4097, STAGE_BASE)
    resident = SaRecord(300)
    bench.add_table_sa(resident)
    fill = bench.sched.submit(OP_ESP_OUT, 300)
    await bench.wait_quiet([add, fill], limit=20000)
    assert bench.sched.done.get(add) == ST_SUCCESS and fill in bench.esp.hit_jobs
    assert not unwrapping.done(), "the unwrap finished first, so the sharing was not exercised"
    result, fail = await unwrapping
    assert (result, fail) == (plain, False)
    await bench.drain_pins()
    bench.check_clean()
