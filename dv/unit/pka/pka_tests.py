"""PKA core: Montgomery lanes, adder and sequencer flow against Python integers."""

import random

import cocotb

from pka_env import (HALT_FAULT, HALT_MALFORMED, HALT_OK, MODMUL, MODSQR, MODULUS, TABLE, TEST_ADDER,
                     TEST_CALL_OVERFLOW, TEST_COPY, TEST_FLOW, TEST_LOOP_OVERFLOW,
                     TEST_RETURN_EMPTY, WORK, PkaCore)

# Slots of arr_pka_ucode_pkg
X0, X1, TEMP_A, TEMP_B, TEMP_C, COUNTER, TEMP_D = 0, 1, 3, 4, 7, 8, 9
PRIME = 0


def random_modulus(rng, bits):
    return rng.getrandbits(bits) | (1 << (bits - 1)) | 1


async def montgomery_case(core, bits, operands):
    """One dual MODMUL; operands is a list of (a, b, n) per side."""
    half = core.half_words
    for side, (a, b, n) in enumerate(operands):
        await core.write_slot(side, MODULUS, PRIME, n, nprime_of=n)
        await core.write_slot(side, WORK, X0, a)
        await core.write_slot(side, WORK, TEMP_A, b)
    status, error, cycles = await core.run(MODMUL)
    assert (status, error) == (HALT_OK, 0)
    r_inverse_exponent = 64 * (half + 1)
    for side, (a, b, n) in enumerate(operands):
        result = await core.read_value(side, WORK, X1, half + 1)
        expected = a * b * pow(1 << r_inverse_exponent, -1, n) % n
        assert result % n == expected, f"{bits} bits side {side}: wrong residue"
        assert result < 2 * n, f"{bits} bits side {side}: result not below 2N"
    return cycles


@cocotb.test()
async def montgomery_random(dut):
    """Dual Montgomery products with random and extreme operands at 256 to 2,048 bits."""
    rng = random.Random(21)
    for bits in (256, 512, 1024, 2048):
        core = PkaCore(dut, bits // 64, 6, 5)
        if bits == 256:
            await core.reset()
        cycle_counts = []
        for case in range(4):
            operands = []
            for _ in range(2):
                n = random_modulus(rng, bits)
                if case == 0:
                    a, b = 2 * n - 1, 2 * n - 1
                elif case == 1:
                    a, b = 0, rng.randrange(2 * n)
                else:
                    a, b = rng.randrange(2 * n), rng.randrange(2 * n)
                operands.append((a, b, n))
            cycle_counts.append(await montgomery_case(core, bits, operands))
        assert len(set(cycle_counts)) == 1, f"{bits} bits: cycle count depends on data {cycle_counts}"
        dut._log.info("Montgomery product at %d bits: %d cycles from start to halt", bits, cycle_counts[0])


@cocotb.test()
async def montgomery_top_word_extremes(dut):
    """Lazy-size products, whose top column the lane forms without the multipliers: top words
    of A and B of 0 and 1, the largest and smallest moduli of the size, at 256 to 2,048 bits."""
    rng = random.Random(27)
    for bits in (256, 640, 1024, 2048):
        core = PkaCore(dut, bits // 64, 6, 5)
        if bits == 256:
            await core.reset()
        top = 1 << bits
        largest = top - 1
        smallest = (top >> 1) + 1
        random_n = random_modulus(rng, bits)
        cases = [
            ((2 * largest - 1, 2 * largest - 1, largest), (top, top, random_n)),
            ((2 * smallest - 1, 1, smallest), (1, 2 * random_n - 1, random_n)),
            ((top, rng.randrange(top), random_n), (rng.randrange(top), top, largest)),
            ((2 * random_n - 1, top, random_n), (0, 2 * largest - 1, largest)),
        ]
        cycle_counts = []
        for operands in cases:
            for a, b, n in operands:
                assert a < 2 * n and b < 2 * n
            cycle_counts.append(await montgomery_case(core, bits, list(operands)))
        assert len(set(cycle_counts)) == 1, f"{bits} bits: cycle count depends on data {cycle_counts}"


async def squaring_case(core, operands):
    """One dual MODSQR; operands is a list of (a, n) per side."""
    half = core.half_words
    for side, (a, n) in enumerate(operands):
        assert a < 2 * n
        await core.write_slot(side, MODULUS, PRIME, n, nprime_of=n)
        await core.write_slot(side, WORK, X0, a)
    status, error, cycles = await core.run(MODSQR)
    assert (status, error) == (HALT_OK, 0)
    r_inverse = pow(1 << (64 * (half + 1)), -1, operands[0][1] * operands[1][1])
    for side, (a, n) in enumerate(operands):
        result = await core.read_value(side, WORK, X1, half + 1)
        assert result % n == a * a * r_inverse % n, f"{64 * half} bits side {side}: a = {a:#x}"
        assert result < 2 * n, f"{64 * half} bits side {side}: result not below 2N"
    return cycles


@cocotb.test()
async def montgomery_squaring(dut):
    """Squarings at every operand width from 256 to 4,096 bits, odd word counts among them:
    0, 1, N - 1, N, unreduced values up to 2N - 1, top words of all ones, every word with bit
    63 set, the largest and smallest moduli of the size, and random values. The time depends
    on the size only."""
    rng = random.Random(33)
    for bits in (256, 320, 384, 512, 576, 640, 1024, 1088, 2048, 2112, 4096):
        half = bits // 64
        core = PkaCore(dut, half, 6 if half + 2 <= 64 else 7, 5)
        if bits == 256:
            await core.reset()
        top = 1 << bits
        largest = top - 1
        smallest = (top >> 1) + 1
        high_bits = sum(1 << (64 * i + 63) for i in range(half))
        n1 = random_modulus(rng, bits)
        n2 = random_modulus(rng, bits)
        cases = [
            ((0, n1), (1, n2)),
            ((n1 - 1, n1), (2 * n2 - 1, n2)),
            ((2 * largest - 1, largest), (2 * smallest - 1, smallest)),
            ((largest, n1), (top, n2)),
            ((high_bits, n1), (top + high_bits, largest)),
            ((n1, n1), (top - 1 - (1 << 63), smallest)),
            ((rng.randrange(2 * n1), n1), (rng.randrange(2 * n2), n2)),
            ((rng.randrange(top, 2 * n1) if 2 * n1 > top else n1 + 1, n1), (rng.randrange(n2), n2)),
        ]
        cycle_counts = [await squaring_case(core, list(operands)) for operands in cases]
        assert len(set(cycle_counts)) == 1, f"{bits} bits: cycle count depends on data {cycle_counts}"
        dut._log.info("Montgomery squaring at %d bits: %d cycles from start to halt", bits, cycle_counts[0])


@cocotb.test()
async def sequencer_loops_and_calls(dut):
    """Loop counts 0, 1 and 3, nested loops with shared and separate ends, calls from loops,
    a loop inside a called routine, calls four deep and branches on the compare flags."""
    core = PkaCore(dut, 1, 5, 4)
    await core.reset()
    await core.write_slot(0, MODULUS, PRIME, (1 << 64) - 59)
    status, error, _ = await core.run(TEST_FLOW)
    assert (status, error) == (HALT_OK, 0)
    assert await core.read_value(0, WORK, COUNTER, 1) == 45


@cocotb.test()
async def sequencer_stack_limits(dut):
    """A third nested loop, a fifth nested call and a return with an empty stack stop the
    routine with an error, and a routine after them runs normally."""
    core = PkaCore(dut, 1, 5, 4)
    await core.reset()
    for entry in (TEST_LOOP_OVERFLOW, TEST_CALL_OVERFLOW, TEST_RETURN_EMPTY):
        status, error, _ = await core.run(entry)
        assert (status, error) == (HALT_FAULT, 1), f"routine at {entry}"
    await core.write_slot(0, MODULUS, PRIME, (1 << 64) - 59)
    status, error, _ = await core.run(TEST_FLOW)
    assert (status, error) == (HALT_OK, 0)
    assert await core.read_value(0, WORK, COUNTER, 1) == 45


@cocotb.test()
async def adder_operations(dut):
    """Modular add and subtract, shifts by one and compare against Python integers."""
    rng = random.Random(22)
    core = PkaCore(dut, 4, 5, 4)
    await core.reset()
    words = 4
    for case in range(12):
        n = random_modulus(rng, 64 * words)
        if case == 0:
            x, y = n - 1, n - 1
        elif case == 1:
            x, y = 0, n - 1
        elif case == 2:
            x = y = rng.randrange(n)
        else:
            x, y = rng.randrange(n), rng.randrange(n)
        await core.write_slot(0, MODULUS, PRIME, n)
        await core.write_slot(0, WORK, X0, x)
        await core.write_slot(0, WORK, X1, y)
        status, error, _ = await core.run(TEST_ADDER)
        assert error == 0
        assert status == (HALT_MALFORMED if x < y else HALT_OK), "compare flag"
        mask = (1 << (64 * words)) - 1
        assert await core.read_value(0, WORK, TEMP_A, words) == (x + y) % n
        assert await core.read_value(0, WORK, TEMP_B, words) == (x - y) % n
        assert await core.read_value(0, WORK, TEMP_C, words) == (x << 1) & mask
        assert await core.read_value(0, WORK, TEMP_D, words) == x >> 1


@cocotb.test()
async def adder_copy_and_constant(dut):
    """Copies zero-extend their source and stop at their size, a constant has zeros above it,
    and each takes one read a word."""
    rng = random.Random(23)
    core = PkaCore(dut, 4, 5, 4)
    await core.reset()
    half = 4
    slot_words = 1 << 5
    for _ in range(3):
        junk = {slot: rng.getrandbits(64 * slot_words) for slot in (TEMP_A, TEMP_B, TEMP_C)}
        for slot, value in junk.items():
            await core.write_slot(0, WORK, slot, value)
        x = rng.getrandbits(64 * half)
        entry = rng.getrandbits(64 * (half + 1))
        await core.write_slot(0, WORK, X0, x | (rng.getrandbits(64) << (64 * half)))
        await core.write_slot(0, TABLE, 2, entry)
        status, error, cycles = await core.run(TEST_COPY)
        assert (status, error) == (HALT_OK, 0)

        def kept(slot, words, value):
            high = junk[slot] >> (64 * words) << (64 * words)
            return high | value

        assert await core.read_value(0, WORK, TEMP_A, slot_words) == kept(TEMP_A, 2 * half + 2, x)
        assert await core.read_value(0, WORK, TEMP_B, slot_words) == kept(TEMP_B, half + 1, entry)
        assert await core.read_value(0, WORK, TEMP_C, slot_words) == kept(TEMP_C, 2 * half, 77)
        # One read a word in the first pass and one write a word in the second, plus a few
        # cycles of pipeline and issue per operation
        words = (2 * half + 2) + (half + 1) + 2 * half
        assert cycles <= 2 * words + 8 * 3 + 4, f"{cycles} cycles"
