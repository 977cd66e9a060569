"""PKA unit: RSA jobs from job port to completion, with the testbench as DMA and key store."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge
from cocotb.utils import get_sim_time
from cryptography.hazmat.primitives.asymmetric import rsa
from cryptography.hazmat.primitives.keywrap import InvalidUnwrap, aes_key_unwrap_with_padding, aes_key_wrap_with_padding
from pka_env import wait_cycles

ST_SUCCESS, ST_KEY_UNWRAP_FAIL, ST_BUS_ERROR, ST_MALFORMED, ST_FAULT_CHECK = 0, 6, 7, 8, 11
OP_RSA_PUBLIC, OP_RSA_PRIVATE = 0x00, 0x01
DEVICE_KEY = bytes(range(32))
KEY_ADDR, SRC_ADDR, DST_ADDR = 0x7000_0000, 0x7100_0000, 0x7200_0000


def field(value, low, width):
    return (value >> low) & ((1 << width) - 1)


def le_words(value, count):
    return value.to_bytes(8 * count, "little")


def private_record(key, dp=None):
    """Key record of the interface specification: little-endian 64-bit words per value."""
    numbers = key.private_numbers()
    p, q, n, e = numbers.p, numbers.q, numbers.public_numbers.n, numbers.public_numbers.e
    half = n.bit_length() // 128
    r_half, r_full = 1 << (64 * (half + 1)), 1 << (64 * (2 * half + 1))
    nprime = lambda m: (-pow(m, -1, 1 << 64)) % (1 << 64)  # noqa: E731
    return b"".join([
        le_words(p, half), le_words(q, half), le_words(numbers.dmp1 if dp is None else dp, half),
        le_words(numbers.dmq1, half), le_words(numbers.iqmp, half), le_words(n, 2 * half),
        le_words(e, 1), le_words(r_half * r_half % p, half), le_words(r_half * r_half % q, half),
        le_words(r_full * r_full % n, 2 * half), le_words(nprime(p), 1), le_words(nprime(q), 1),
        le_words(nprime(n), 1),
    ])


def public_record(key):
    numbers = key.private_numbers().public_numbers
    n, e = numbers.n, numbers.e
    half = n.bit_length() // 128
    r_full = 1 << (64 * (2 * half + 1))
    return b"".join([le_words(n, 2 * half), le_words(e, 1), le_words(r_full * r_full % n, 2 * half),
                     le_words((-pow(n, -1, 1 << 64)) % (1 << 64), 1)])


class PkaUnit:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.memory = {}
        self.writes = {}
        self.read_error_at = None
        self.unwrap_blob = []

    async def reset(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        dut.rst_n.value = 0
        for name in ("sched_pka_job_valid", "sched_pka_done_ready", "dma_pka_rd_cmd_ready",
                     "dma_pka_rd_data_valid", "dma_pka_wr_cmd_ready", "dma_pka_wr_data_ready",
                     "dma_pka_wr_resp_valid", "drbg_pka_rand_valid", "keys_pka_unwrap_req_ready",
                     "keys_pka_unwrap_rsp_valid"):
            getattr(dut, name).value = 0
        for name in ("sched_pka_job", "dma_pka_rd_data", "dma_pka_wr_resp", "drbg_pka_rand",
                     "keys_pka_unwrap_rsp"):
            getattr(dut, name).value = 0
        await ClockCycles(dut.clk, 3)
        dut.rst_n.value = 1
        await ClockCycles(dut.clk, 2)
        cocotb.start_soon(self._dma_read())
        cocotb.start_soon(self._dma_write())
        cocotb.start_soon(self._key_store())

    def place(self, address, data):
        for index, byte in enumerate(data):
            self.memory[address + index] = byte

    async def _dma_read(self):
        dut = self.dut
        while True:
            if not int(dut.pka_dma_rd_cmd_valid.value):
                await RisingEdge(dut.pka_dma_rd_cmd_valid)
            await FallingEdge(dut.clk)
            dut.dma_pka_rd_cmd_ready.value = self.rng.random() < 0.7
            await RisingEdge(dut.clk)
            if not (int(dut.pka_dma_rd_cmd_valid.value) and int(dut.dma_pka_rd_cmd_ready.value)):
                continue
            command = int(dut.pka_dma_rd_cmd.value)
            address, length = field(command, 34, 64), field(command, 0, 17)
            await FallingEdge(dut.clk)
            dut.dma_pka_rd_cmd_ready.value = 0
            data = bytes(self.memory.get(address + i, 0) for i in range(length))
            error = self.read_error_at is not None and address == self.read_error_at
            for start in range(0, length, 32):
                chunk = data[start:start + 32]
                last = start + 32 >= length
                beat = (int.from_bytes(chunk, "little") << 21) | (len(chunk) << 15) | (last << 14)
                beat |= (error and last) << 13
                while self.rng.random() < 0.2:
                    await ClockCycles(dut.clk, 1)
                    await FallingEdge(dut.clk)
                dut.dma_pka_rd_data.value = beat
                dut.dma_pka_rd_data_valid.value = 1
                while True:
                    await RisingEdge(dut.clk)
                    if int(dut.pka_dma_rd_data_ready.value):
                        break
                await FallingEdge(dut.clk)
                dut.dma_pka_rd_data_valid.value = 0

    async def _dma_write(self):
        dut = self.dut
        while True:
            if not int(dut.pka_dma_wr_cmd_valid.value):
                await RisingEdge(dut.pka_dma_wr_cmd_valid)
            await FallingEdge(dut.clk)
            dut.dma_pka_wr_cmd_ready.value = self.rng.random() < 0.7
            await RisingEdge(dut.clk)
            if not (int(dut.pka_dma_wr_cmd_valid.value) and int(dut.dma_pka_wr_cmd_ready.value)):
                continue
            command = int(dut.pka_dma_wr_cmd.value)
            address, length = field(command, 34, 64), field(command, 0, 17)
            received = b""
            await FallingEdge(dut.clk)
            dut.dma_pka_wr_cmd_ready.value = 0
            while True:
                await FallingEdge(dut.clk)
                dut.dma_pka_wr_data_ready.value = self.rng.random() < 0.8
                await RisingEdge(dut.clk)
                if int(dut.pka_dma_wr_data_valid.value) and int(dut.dma_pka_wr_data_ready.value):
                    beat = int(dut.pka_dma_wr_data.value)
                    count = field(beat, 1, 6)
                    received += field(beat, 7, 256).to_bytes(32, "little")[:count]
                    if beat & 1:
                        break
            await FallingEdge(dut.clk)
            dut.dma_pka_wr_data_ready.value = 0
            assert len(received) == length, "write beats do not match the command length"
            self.writes[address] = received
            dut.dma_pka_wr_resp.value = 0
            dut.dma_pka_wr_resp_valid.value = 1
            while True:
                await RisingEdge(dut.clk)
                if int(dut.pka_dma_wr_resp_ready.value):
                    break
            await FallingEdge(dut.clk)
            dut.dma_pka_wr_resp_valid.value = 0

    async def _key_store(self):
        """Unwraps with AES Key Wrap under the device key, as the key store's AES core does."""
        dut = self.dut
        while True:
            if not int(dut.pka_keys_unwrap_req_valid.value):
                await RisingEdge(dut.pka_keys_unwrap_req_valid)
            await FallingEdge(dut.clk)
            dut.keys_pka_unwrap_req_ready.value = self.rng.random() < 0.8
            await RisingEdge(dut.clk)
            if not (int(dut.pka_keys_unwrap_req_valid.value) and int(dut.keys_pka_unwrap_req_ready.value)):
                continue
            request = int(dut.pka_keys_unwrap_req.value)
            self.unwrap_blob.append((request >> 1).to_bytes(8, "little"))
            if not request & 1:
                continue
            await FallingEdge(dut.clk)
            dut.keys_pka_unwrap_req_ready.value = 0
            blob = b"".join(self.unwrap_blob)
            self.unwrap_blob = []
            try:
                plain, fail = aes_key_unwrap_with_padding(DEVICE_KEY, blob), 0
            except InvalidUnwrap:
                plain, fail = bytes(len(blob) - 8), 1
            words = [plain[i:i + 8] for i in range(0, len(plain), 8)]
            for index, word in enumerate(words):
                last = index == len(words) - 1
                dut.keys_pka_unwrap_rsp.value = (int.from_bytes(word, "little") << 2) | (last << 1) | (fail and last)
                dut.keys_pka_unwrap_rsp_valid.value = 1
                while True:
                    await RisingEdge(dut.clk)
                    if int(dut.pka_keys_unwrap_rsp_ready.value):
                        break
                await FallingEdge(dut.clk)
                dut.keys_pka_unwrap_rsp_valid.value = 0

    # Four times an RSA-1024 job, so that a job that never completes fails quickly
    async def run_job(self, job_id, operation, size_bits, curve=0, limit=400_000):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.sched_pka_job.value = ((job_id << 230) | (operation << 216) | (curve << 208) | (size_bits << 192)
                                   | (KEY_ADDR << 128) | (SRC_ADDR << 64) | DST_ADDR)
        dut.sched_pka_job_valid.value = 1
        while True:
            await RisingEdge(dut.clk)
            if int(dut.pka_sched_job_ready.value):
                break
        started = get_sim_time("ns")
        await FallingEdge(dut.clk)
        dut.sched_pka_job_valid.value = 0
        dut.sched_pka_done_ready.value = 1
        cycles = await wait_cycles(dut.pka_sched_done_valid, started, limit)
        assert cycles is not None, "job did not complete"
        cycles -= 1
        done = int(dut.pka_sched_done.value)
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.sched_pka_done_ready.value = 0
        assert field(done, 73, 8) == job_id
        return field(done, 65, 8), field(done, 32, 32), cycles


async def private_job(unit, key, message, record=None, dp=None):
    size = key.key_size
    unit.place(KEY_ADDR, aes_key_wrap_with_padding(DEVICE_KEY, record or private_record(key, dp)))
    unit.place(SRC_ADDR, message.to_bytes(size // 8, "big"))
    unit.writes.clear()
    return await unit.run_job(5, OP_RSA_PRIVATE, size)


@cocotb.test()
async def rsa_private_and_public_jobs(dut):
    """Sign-CRT and verify jobs from job port to completion record, with random DMA and
    unwrap backpressure; the private result equals pow(c, d, n) and the key record comes
    through the unwrap port."""
    unit = PkaUnit(dut, 31)
    await unit.reset()
    key = rsa.generate_private_key(public_exponent=65537, key_size=1024)
    numbers = key.private_numbers()
    n, d, e = numbers.public_numbers.n, numbers.d, numbers.public_numbers.e
    message = unit.rng.randrange(n)
    status, out_len, cycles = await private_job(unit, key, message)
    assert (status, out_len) == (ST_SUCCESS, 128)
    assert unit.writes == {DST_ADDR: pow(message, d, n).to_bytes(128, "big")}
    dut._log.info("RSA-1024 private job: %d cycles from job to completion", cycles)

    unit.place(KEY_ADDR, public_record(key))
    unit.place(SRC_ADDR, message.to_bytes(128, "big"))
    unit.writes.clear()
    status, out_len, _ = await unit.run_job(6, OP_RSA_PUBLIC, 1024)
    assert (status, out_len) == (ST_SUCCESS, 128)
    assert unit.writes == {DST_ADDR: pow(message, e, n).to_bytes(128, "big")}


@cocotb.test()
async def rsa_job_failures(dut):
    """A corrupted wrap, an inconsistent key (wrong dp), an input not below n, an
    unsupported size, operation or curve and read errors each complete with their status
    and write nothing. A read error outranks a failed unwrap."""
    unit = PkaUnit(dut, 32)
    await unit.reset()
    key = rsa.generate_private_key(public_exponent=65537, key_size=1024)
    numbers = key.private_numbers()
    n = numbers.public_numbers.n

    blob = bytearray(aes_key_wrap_with_padding(DEVICE_KEY, private_record(key)))
    blob[40] ^= 1
    unit.place(KEY_ADDR, bytes(blob))
    unit.place(SRC_ADDR, (7).to_bytes(128, "big"))
    unit.writes.clear()
    status, out_len, _ = await unit.run_job(1, OP_RSA_PRIVATE, 1024)
    assert (status, out_len, unit.writes) == (ST_KEY_UNWRAP_FAIL, 0, {})

    status, out_len, _ = await private_job(unit, key, 7, dp=numbers.dmp1 ^ 4)
    assert (status, out_len, unit.writes) == (ST_FAULT_CHECK, 0, {})

    status, out_len, _ = await private_job(unit, key, n)
    assert (status, out_len, unit.writes) == (ST_MALFORMED, 0, {})

    status, out_len, _ = await unit.run_job(2, OP_RSA_PRIVATE, 1000)
    assert (status, out_len, unit.writes) == (ST_MALFORMED, 0, {})
    status, out_len, _ = await unit.run_job(3, 0x40, 1024)
    assert (status, out_len, unit.writes) == (ST_MALFORMED, 0, {})
    status, out_len, _ = await unit.run_job(4, OP_RSA_PRIVATE, 1024, curve=1)
    assert (status, out_len, unit.writes) == (ST_MALFORMED, 0, {})

    unit.place(KEY_ADDR, bytes(blob))
    unit.read_error_at = SRC_ADDR
    status, out_len, _ = await unit.run_job(7, OP_RSA_PRIVATE, 1024)
    assert (status, out_len, unit.writes) == (ST_BUS_ERROR, 0, {})

    unit.read_error_at = KEY_ADDR
    status, out_len, _ = await private_job(unit, key, 7)
    assert (status, out_len, unit.writes) == (ST_BUS_ERROR, 0, {})
    unit.read_error_at = None

    status, out_len, _ = await private_job(unit, key, 7)
    assert (status, out_len) == (ST_SUCCESS, 128)
    assert unit.writes == {DST_ADDR: pow(7, numbers.d, n).to_bytes(128, "big")}


@cocotb.test()
async def key_material_cleared(dut):
    """After a private job every operand bank reads back zero."""
    unit = PkaUnit(dut, 33)
    await unit.reset()
    key = rsa.generate_private_key(public_exponent=65537, key_size=1024)
    status, _, _ = await private_job(unit, key, 1234)
    assert status == ST_SUCCESS
    for bank in range(8):
        memory = dut.core.memory.g_bank[bank].ram.gen_flops.memory
        for offset in range(0, 1024, 7):
            assert int(memory[offset].value) == 0, f"bank {bank} word {offset} not cleared"
