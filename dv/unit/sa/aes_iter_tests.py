"""Iterative AES core against the cryptography package."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge
from cryptography.hazmat.primitives.ciphers import Cipher, algorithms, modes

from sa_model import expand_key

ROUNDS = {16: 10, 24: 12, 32: 14}
KEY_SIZE_CODE = {16: 0, 24: 1, 32: 2}


def ecb(key, block, decrypt=False):
    cipher = Cipher(algorithms.AES(key), modes.ECB())
    worker = cipher.decryptor() if decrypt else cipher.encryptor()
    return worker.update(block) + worker.finalize()


async def reset(dut):
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    dut.rst_n.value = 0
    dut.start.value = 0
    dut.decrypt.value = 0
    dut.key_size.value = 0
    dut.key.value = 0
    dut.block_in.value = 0
    await ClockCycles(dut.clk, 3)
    assert int(dut.busy.value) == 0 and int(dut.done.value) == 0
    dut.rst_n.value = 1
    await ClockCycles(dut.clk, 1)


async def run_block(dut, key, block, decrypt, gap):
    dut.start.value = 1
    dut.decrypt.value = int(decrypt)
    dut.key_size.value = KEY_SIZE_CODE[len(key)]
    dut.key.value = int.from_bytes(key.ljust(32, b"\0"), "big")
    dut.block_in.value = int.from_bytes(block, "big")
    await RisingEdge(dut.clk)
    dut.start.value = 0
    dut.key.value = random.getrandbits(256)
    dut.block_in.value = random.getrandbits(128)
    cycles = 0
    while True:
        await RisingEdge(dut.clk)
        cycles += 1
        if int(dut.done.value):
            break
        assert cycles < 40, "no done"
    result = int(dut.block_out.value).to_bytes(16, "big")
    last = int(dut.key_last.value).to_bytes(32, "big")
    await ClockCycles(dut.clk, gap)
    return result, last, cycles


@cocotb.test()
async def encrypt_decrypt_all_key_sizes(dut):
    await reset(dut)
    rng = random.Random(5)
    random.seed(6)
    for _ in range(60):
        key_bytes = rng.choice([16, 24, 32])
        key = rng.randbytes(key_bytes)
        block = rng.randbytes(16)
        gap = rng.choice([0, 0, 1, 3])

        result, last, cycles = await run_block(dut, key, block, False, gap)
        assert result == ecb(key, block), f"encrypt key {key.hex()}"
        assert cycles == ROUNDS[key_bytes] + 1
        schedule = expand_key(key)
        expected_last = b"".join(schedule[-(key_bytes // 4):]).ljust(32, b"\0")
        assert last == expected_last, "last round keys"

        result, _, cycles = await run_block(dut, last[:key_bytes], block, True, gap)
        assert result == ecb(key, block, decrypt=True), f"decrypt key {key.hex()}"
        assert cycles == ROUNDS[key_bytes] + 1


@cocotb.test()
async def fips197_vectors(dut):
    await reset(dut)
    plain = bytes.fromhex("00112233445566778899aabbccddeeff")
    vectors = {
        "000102030405060708090a0b0c0d0e0f": "69c4e0d86a7b0430d8cdb78070b4c55a",
        "000102030405060708090a0b0c0d0e0f1011121314151617": "dda97ca4864cdfe06eaf70a0ec0d7191",
        "000102030405060708090a0b0c0d0e0f101112131415161718191a1b1c1d1e1f": "8ea2b7ca516745bfeafc49904b496089",
    }
    for key_hex, cipher_hex in vectors.items():
        key = bytes.fromhex(key_hex)
        result, last, _ = await run_block(dut, key, plain, False, 0)
        assert result.hex() == cipher_hex
        result, _, _ = await run_block(dut, last[: len(key)], bytes.fromhex(cipher_hex), True, 0)
        assert result == plain
