"""PKA core: each ECC microcode routine on P-256 against Python integers."""

import os
import random
import re

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge

from model.ecc import P256, P384, public_point
from common.sim import REPO
from pka_env import FACTOR, HALT_FAULT, HALT_MALFORMED, MODULUS, TABLE, WORK, PkaCore

ECC_SLOT_SHIFT = 5
ECC_TABLE_SHIFT = 5
DRAIN_CYCLES = 64
ROUTINE_CYCLES = 6_000_000


def routine_entries():
    text = (REPO / "rtl/pka/arr_pka_ucode_pkg.sv").read_text()
    return {name: int(value) for name, value in
            re.findall(r"localparam logic \[PC_W-1:0\] (\w+) = 9'd(\d+);", text)}


def slots():
    """Operand slots of the ECC section of the microcode package, by name."""
    text = (REPO / "rtl/pka/arr_pka_ucode_pkg.sv").read_text()
    banks = {"TABLE0": (0, TABLE), "TABLE1": (1, TABLE), "MODULUS0": (0, MODULUS), "MODULUS1": (1, MODULUS),
             "WORK0": (0, WORK), "WORK1": (1, WORK), "FACTOR0": (0, FACTOR), "FACTOR1": (1, FACTOR)}
    found = re.findall(r"localparam operand_t (\w+) = '\{bank: (\w+), slot: 4'd(\d+)\};", text)
    return {name: banks[bank] + (int(slot),) for name, bank, slot in found}


ENTRY = routine_entries()
SLOT = slots()


class EccCore(PkaCore):
    """The core with a curve's constants loaded as the job front end places them."""

    def __init__(self, dut, curve):
        super().__init__(dut, curve.words, ECC_SLOT_SHIFT, ECC_TABLE_SHIFT)
        self.curve = curve
        self.r = 1 << (64 * (curve.words + 1))

    async def put(self, name, value, nprime_of=None):
        side, kind, slot = SLOT[name]
        await self.write_slot(side, kind, slot, value, nprime_of=nprime_of)

    async def get(self, name):
        side, kind, slot = SLOT[name]
        return await self.read_value(side, kind, slot, self.half_words + 1)

    async def clear(self):
        """Zeroes every bank, as the job front end does before a job."""
        dut = self.dut
        for offset in range(1 << 10):
            await FallingEdge(dut.clk)
            dut.clear_valid.value = 1
            dut.clear_offset.value = offset
        await FallingEdge(dut.clk)
        dut.clear_valid.value = 0

    async def load_curve(self):
        curve, r = self.curve, self.r
        await self.clear()
        await self.put("EC_P", curve.p, nprime_of=curve.p)
        await self.put("EC_P_SIDE1", curve.p, nprime_of=curve.p)
        await self.put("EC_N", curve.n, nprime_of=curve.n)
        await self.put("EC_R2P", r * r % curve.p)
        await self.put("EC_R2N", r * r % curve.n)
        await self.put("EC_B", curve.b)
        await self.put("EC_GX", curve.gx)
        await self.put("EC_GY", curve.gy)

    def mont(self, value):
        return value * self.r % self.curve.p

    def unmont(self, value):
        return value * pow(self.r, -1, self.curve.p) % self.curve.p

    async def call(self, name):
        """Runs a subroutine alone. Its RET finds the call stack empty and ends the run with
        the stack error, which here marks a normal return. RET does not wait for the adder,
        so the memory is read only after the last operation has drained."""
        status, error, cycles = await self.run(ENTRY[name], limit=ROUTINE_CYCLES)
        await ClockCycles(self.dut.clk, DRAIN_CYCLES)
        return status, error, cycles

    async def returns(self, name):
        status, error, cycles = await self.call(name)
        assert (status, error) == (HALT_FAULT, 1), f"{name} did not return: status {status}, error {error}"
        return cycles

    async def put_point(self, prefix, x, y, z):
        for axis, value in zip("XYZ", (x, y, z)):
            await self.put(f"{prefix}_{axis}", self.mont(value))

    async def get_affine(self, prefix):
        x, y, z = [self.unmont(await self.get(f"{prefix}_{axis}")) for axis in "XYZ"]
        if z == 0:
            return None
        z_inverse = pow(z, -1, self.curve.p)
        return x * z_inverse % self.curve.p, y * z_inverse % self.curve.p


async def setup(dut, curve=P256):
    core = EccCore(dut, curve)
    await core.reset()
    await core.load_curve()
    await core.returns("EC_SETUP")
    return core


@cocotb.test()
async def curve_setup(dut):
    """EC_SETUP leaves 1, b and G in Montgomery form, p - 2, n - 2 and the all-ones word."""
    core = await setup(dut)
    curve, r = core.curve, core.r
    assert await core.get("EC_ONE_P") == r % curve.p
    assert await core.get("EC_ONE_N") == r % curve.n
    assert await core.get("EC_B_M") == curve.b * r % curve.p
    assert await core.get("EC_GX_M") == curve.gx * r % curve.p
    assert await core.get("EC_GY_M") == curve.gy * r % curve.p
    assert await core.get("EC_P_MINUS2") == curve.p - 2
    assert await core.get("EC_N_MINUS2") == curve.n - 2
    assert await core.get("EC_ALL_ONES") == r - 1


@cocotb.test()
async def scalar_and_point_checks(dut):
    """EC_CHECK_SCALAR refuses 0 and n and takes 1 and n - 1. EC_CHECK_POINT takes G and
    refuses a changed y, a coordinate of p and the point (0, 0)."""
    core = await setup(dut)
    curve = core.curve
    for d, accepted in ((0, False), (curve.n, False), (curve.n + 5, False), (1, True), (curve.n - 1, True)):
        await core.put("EC_D", d)
        status, error, _ = await core.call("EC_CHECK_SCALAR")
        assert (status, error) == ((HALT_FAULT, 1) if accepted else (HALT_MALFORMED, 0)), f"d = {d:#x}"
    gy_minus = curve.p - curve.gy
    for x, y, accepted in ((curve.gx, curve.gy, True), (curve.gx, gy_minus, True), (curve.gx, curve.gy ^ 1, False),
                           (curve.p, curve.gy, False), (curve.gx + curve.p, curve.gy, False), (0, 0, False)):
        await core.put("POINT_X", x)
        await core.put("POINT_Y", y)
        status, error, _ = await core.call("EC_CHECK_POINT")
        assert (status, error) == ((HALT_FAULT, 1) if accepted else (HALT_MALFORMED, 0)), f"({x:#x}, {y:#x})"
        if accepted:
            assert core.unmont(await core.get("AFFINE_X")) == x
            assert core.unmont(await core.get("AFFINE_Y")) == y


@cocotb.test()
async def inversions(dut):
    """EC_INVERT_P and EC_INVERT_N in Montgomery form, with 1 and the largest values."""
    core = await setup(dut)
    curve, r = core.curve, core.r
    rng = random.Random(41)
    for modulus, routine in ((curve.p, "EC_INVERT_P"), (curve.n, "EC_INVERT_N")):
        for value in (1, modulus - 1, rng.randrange(1, modulus)):
            await core.put("INVERSE_INPUT", value * r % modulus)
            cycles = await core.returns(routine)
            result = await core.get("ACC")
            assert result < 2 * modulus
            assert result % modulus == pow(value, -1, modulus) * r % modulus, f"{routine} of {value:#x}"
        dut._log.info("%s: %d cycles", routine, cycles)


@cocotb.test()
async def blinding(dut):
    """EC_BLINDING adds b n for the low 64 bits b of the blinding word."""
    core = await setup(dut)
    curve = core.curve
    rng = random.Random(42)
    for k, word in ((curve.n - 1, (1 << 128) - 1), (1, 0), (rng.randrange(curve.n), rng.getrandbits(128))):
        await core.put("SCALAR", k)
        await core.put("EC_BLIND", word)
        await core.returns("EC_BLINDING")
        assert await core.get("SCALAR") == k + (word & ((1 << 64) - 1)) * curve.n


def affine_add(curve, first, second):
    p = curve.p
    if first is None:
        return second
    if second is None:
        return first
    (x1, y1), (x2, y2) = first, second
    if x1 == x2 and (y1 + y2) % p == 0:
        return None
    if first == second:
        slope = (3 * x1 * x1 - 3) * pow(2 * y1, -1, p) % p
    else:
        slope = (y2 - y1) * pow(x2 - x1, -1, p) % p
    x3 = (slope * slope - x1 - x2) % p
    return x3, (slope * (x1 - x3) - y1) % p


@cocotb.test()
async def point_add_and_double(dut):
    """EC_POINT_ADD and EC_POINT_DOUBLE on projective inputs with random Z, including the
    point at infinity, a point plus itself and a point plus its negative."""
    core = await setup(dut)
    curve = core.curve
    rng = random.Random(43)
    g = (curve.gx, curve.gy)
    g2 = public_point(curve, 2)
    g5 = public_point(curve, 5)
    minus_g = (curve.gx, curve.p - curve.gy)

    def projective(point):
        if point is None:
            return 0, 1, 0
        z = rng.randrange(1, curve.p)
        return point[0] * z % curve.p, point[1] * z % curve.p, z

    cases = [(g, g2), (g, g), (g, minus_g), (None, g5), (g5, None), (None, None)]
    for first, second in cases:
        await core.put_point("R0", *projective(first))
        await core.put_point("R1", *projective(second))
        add_cycles = await core.returns("EC_POINT_ADD")
        assert await core.get_affine("R1") == affine_add(curve, first, second), f"{first} + {second}"
        double_cycles = await core.returns("EC_POINT_DOUBLE")
        assert await core.get_affine("R0") == affine_add(curve, first, first), f"2 {first}"
    dut._log.info("P-256 point add %d cycles, double %d cycles", add_cycles, double_cycles)


@cocotb.test()
async def ladder_and_affine(dut):
    """EC_LADDER gives k G for a blinded scalar, and EC_TO_AFFINE turns R0 back into affine
    coordinates. A point at infinity in R0 fails the on-curve check."""
    core = await setup(dut)
    curve = core.curve
    rng = random.Random(44)
    k = rng.randrange(1, curve.n)
    await core.put("BASE_X", core.mont(curve.gx))
    await core.put("BASE_Y", core.mont(curve.gy))
    await core.put("SCALAR", k + rng.getrandbits(64) * curve.n)
    cycles = await core.returns("EC_LADDER")
    expected = public_point(curve, k)
    assert await core.get_affine("R0") == expected
    await core.returns("EC_TO_AFFINE")
    assert core.unmont(await core.get("AFFINE_X")) == expected[0]
    assert core.unmont(await core.get("AFFINE_Y")) == expected[1]
    dut._log.info("P-256 ladder over 320 scalar bits: %d cycles", cycles)

    await core.put_point("R0", 0, 1, 0)
    status, error, _ = await core.call("EC_TO_AFFINE")
    assert (status, error) == (HALT_FAULT, 0)


@cocotb.test(skip=os.environ.get("ARR_LONG") != "1")
async def p384_ladder(dut):
    """The P-384 ladder over 448 scalar bits (ARR_LONG=1)."""
    core = await setup(dut, P384)
    curve = core.curve
    k = random.Random(45).randrange(1, curve.n)
    await core.put("BASE_X", core.mont(curve.gx))
    await core.put("BASE_Y", core.mont(curve.gy))
    await core.put("SCALAR", k)
    cycles = await core.returns("EC_LADDER")
    assert await core.get_affine("R0") == public_point(curve, k)
    dut._log.info("P-384 ladder: %d cycles", cycles)

