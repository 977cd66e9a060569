"""SECDED RAM with scrub port and injection: random owner traffic against a flip-count model."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

DATA_W = 100
DEPTH = 16
CHUNK_W = 64
CODE_W = 72
CHUNKS = 2
WORD_CODE_W = CHUNKS * CODE_W


def pack_inject(first, second=None):
    value = first << 12
    if second is not None:
        value |= (1 << 11) | second
    return value


class Model:
    """Data last written per word and the code bits flipped in it, per chunk."""

    def __init__(self):
        self.data = {}
        self.flips = {}

    def write(self, addr, data, flips):
        self.data[addr] = data
        chunks = [0] * CHUNKS
        for position in flips:
            if position < WORD_CODE_W:
                chunks[position // CODE_W] += 1
        self.flips[addr] = chunks

    def corrected(self, addr):
        chunks = self.flips.get(addr, [0] * CHUNKS)
        return 0 if any(count >= 2 for count in chunks) else sum(count == 1 for count in chunks)

    def kind(self, addr):
        chunks = self.flips.get(addr, [0] * CHUNKS)
        if any(count >= 2 for count in chunks):
            return "uncorrectable"
        if any(count == 1 for count in chunks):
            return "corrected"
        return "clean"


async def run(dut, cycles, seed, write_rate, read_rate, scrub_rate, inject_rate):
    rng = random.Random(seed)
    model = Model()
    armed = None
    reads = []
    scrubs = []
    results = {"clean": 0, "corrected": 0, "uncorrectable": 0, "reads": 0, "chunks": 0}

    # Every word starts written and clean
    for addr in range(DEPTH):
        await FallingEdge(dut.clk)
        value = rng.getrandbits(DATA_W)
        dut.write_enable.value = 1
        dut.write_addr.value = addr
        dut.write_data.value = value
        model.write(addr, value, [])
    await FallingEdge(dut.clk)
    dut.write_enable.value = 0

    for _ in range(cycles):
        await FallingEdge(dut.clk)

        # Owner read, owner write, scrub and injection for this cycle
        read = rng.random() < read_rate
        write = rng.random() < write_rate
        read_addr = rng.randrange(DEPTH)
        write_addr = rng.randrange(DEPTH)
        scrub = bool(not read and int(dut.scrub_ready.value) and rng.random() < scrub_rate)
        scrub_addr = rng.randrange(DEPTH)
        arm = armed is None and rng.random() < inject_rate
        value = rng.getrandbits(DATA_W)

        dut.read_enable.value = int(read)
        dut.read_addr.value = read_addr
        dut.write_enable.value = int(write)
        dut.write_addr.value = write_addr
        dut.write_data.value = value
        dut.scrub_valid.value = int(scrub)
        dut.scrub_addr.value = scrub_addr
        dut.inject_valid.value = int(arm)
        if arm:
            first = rng.randrange(WORD_CODE_W + 8)
            neighbour = first + 1 if first % CODE_W < CODE_W - 1 else first - 1
            second = rng.choice([None, rng.randrange(WORD_CODE_W + 8), neighbour])
            dut.inject.value = pack_inject(first, second)

        await ReadOnly()

        # Last cycle's reads; a write to the scrubbed word in either cycle hides its result
        for addr, data, kind in reads:
            if kind != "uncorrectable":
                got = int(dut.read_data.value)
                assert got == data, f"read of {addr}: 0x{got:x}, expected 0x{data:x}"
            assert int(dut.double_error.value) == (kind == "uncorrectable"), f"read of {addr}: double flag"
            results["reads"] += 1
        assert int(dut.scrub_result_valid.value) == len(scrubs)
        for addr, kind, count, stale in scrubs:
            if stale or (write and write_addr == addr):
                kind, count = "clean", 0
            single = int(dut.scrub_result_single.value)
            double = int(dut.scrub_result_double.value)
            assert (single, double) == (int(kind == "corrected"), int(kind == "uncorrectable")), \
                f"scrub of {addr}: single {single} double {double}, expected {kind}"
            corrected = int(dut.scrub_result_count.value)
            assert corrected == count, f"scrub of {addr}: {corrected} corrected errors, expected {count}"
            results["chunks"] += count
            if kind == "corrected":
                # The write-back repairs the word unless the owner writes it first
                model.flips[addr] = [0] * CHUNKS
            results[kind] += 1

        assert int(dut.inject_applied.value) == int(write and armed is not None), "inject_applied"

        # State after this edge
        reads = [(read_addr, model.data[read_addr], model.kind(read_addr))] if read else []
        scrubs = [(scrub_addr, model.kind(scrub_addr), model.corrected(scrub_addr), write and write_addr == scrub_addr)] if scrub else []
        if write:
            flips = []
            if armed is not None:
                flips = [position for position in armed if position is not None]
                armed = None
            model.write(write_addr, value, flips)
        if arm:
            armed = [first, second]

        await RisingEdge(dut.clk)

    await FallingEdge(dut.clk)
    dut.read_enable.value = 0
    dut.write_enable.value = 0
    dut.scrub_valid.value = 0
    dut.inject_valid.value = 0
    return results


async def start(dut):
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    dut.rst_n.value = 0
    for name in ("write_enable", "read_enable", "scrub_valid", "inject_valid", "write_addr", "read_addr",
                 "scrub_addr", "write_data", "inject"):
        getattr(dut, name).value = 0
    for _ in range(3):
        await FallingEdge(dut.clk)
        assert int(dut.inject_applied.value) == 0
        assert int(dut.scrub_result_valid.value) == 0
    dut.rst_n.value = 1


@cocotb.test()
async def scrub_and_inject_random(dut):
    """Owner traffic, scrubs and injections at random: data, flags and repairs follow the model."""
    await start(dut)
    results = await run(dut, 6000, seed=1, write_rate=0.3, read_rate=0.4, scrub_rate=0.5, inject_rate=0.05)
    assert results["corrected"] > 20 and results["uncorrectable"] > 20, results
    # Some scrubbed words carried a corrected error in both chunks
    assert results["chunks"] > results["corrected"], results


@cocotb.test()
async def repair_under_busy_write_port(dut):
    """A busy write port delays the repair, and owner writes to other words do not cancel it."""
    await start(dut)
    results = await run(dut, 4000, seed=2, write_rate=0.9, read_rate=0.1, scrub_rate=0.7, inject_rate=0.1)
    assert results["corrected"] > 10, results


@cocotb.test()
async def scrub_only(dut):
    """With no owner traffic every injected single-bit error is repaired after one scrub."""
    await start(dut)
    results = await run(dut, 3000, seed=3, write_rate=0.05, read_rate=0.0, scrub_rate=0.9, inject_rate=0.3)
    assert results["corrected"] > 5, results
