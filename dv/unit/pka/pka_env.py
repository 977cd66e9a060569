"""PKA core environment: operand memory access through the host ports, routine runs."""

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, First, RisingEdge, Timer
from cocotb.utils import get_sim_time

WORD = 64
CLOCK_NS = 2
MASK = (1 << WORD) - 1

# Bank kinds of arr_pka_pkg
TABLE, MODULUS, WORK, FACTOR = range(4)

# Routine entries of arr_pka_ucode_pkg
RSA_CRT = 0
RSA_PUBLIC = 56
MODMUL = 78
TEST_FLOW = 80
TEST_LOOP_OVERFLOW = 131
TEST_CALL_OVERFLOW = 136
TEST_RETURN_EMPTY = 137
TEST_ADDER = 140
TEST_COPY = 148
MODSQR = 152

HALT_OK, HALT_MALFORMED, HALT_FAULT = range(3)


def words_of(value, count):
    return [(value >> (WORD * i)) & MASK for i in range(count)]


def value_of(words):
    return sum(word << (WORD * i) for i, word in enumerate(words))


async def wait_cycles(signal, started, limit):
    """Cycles from the clock edge at sim time started until signal is seen high, or None past
    limit. The count is the one a loop over clock edges gives: the starting edge is 1, and a
    register raised at an edge is read at the next one. Waiting on the signal itself spares
    the simulator a Python call every cycle, which long PKA routines cannot afford."""
    if int(signal.value):
        # Called between edges with the signal already high: it is read at the next edge
        return 1 + round((get_sim_time("ns") + CLOCK_NS / 2 - started) / CLOCK_NS)
    done = RisingEdge(signal)
    if await First(done, Timer(limit * CLOCK_NS, "ns")) is not done:
        return None
    return 2 + round((get_sim_time("ns") - started) / CLOCK_NS)


def nprime(modulus):
    return (-pow(modulus, -1, 1 << WORD)) & MASK


class PkaCore:
    def __init__(self, dut, half_words, slot_shift, table_shift):
        self.dut = dut
        self.half_words = half_words
        self.slot_shift = slot_shift
        self.table_shift = table_shift

    async def reset(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
        dut.rst_n.value = 0
        dut.start_valid.value = 0
        dut.start.value = 0
        dut.host_read.value = 0
        dut.host_write.value = 0
        dut.host_mirror_write.value = 0
        dut.clear_valid.value = 0
        dut.clear_offset.value = 0
        await ClockCycles(dut.clk, 3)
        dut.rst_n.value = 1
        await ClockCycles(dut.clk, 2)

    def address(self, side, kind, slot):
        shift = self.table_shift if kind == TABLE else self.slot_shift
        return side * 4 + kind, slot << shift

    async def write_words(self, side, kind, slot, words, start=0):
        bank, offset = self.address(side, kind, slot)
        for index, word in enumerate(words):
            await FallingEdge(self.dut.clk)
            self.dut.host_write.value = (1 << 77) | (bank << 74) | ((offset + start + index) << 64) | word
        await FallingEdge(self.dut.clk)
        self.dut.host_write.value = 0

    async def write_slot(self, side, kind, slot, value, nprime_of=None):
        """Whole slot: the value, zeros above it and -N^-1 mod 2^64 in the last word."""
        size = 1 << (self.table_shift if kind == TABLE else self.slot_shift)
        words = words_of(value, size)
        assert value_of(words) == value, "value does not fit the slot"
        if nprime_of is not None:
            assert words[-1] == 0
            words[-1] = nprime(nprime_of)
        await self.write_words(side, kind, slot, words)

    async def read_value(self, side, kind, slot, count):
        bank, offset = self.address(side, kind, slot)
        words = []
        for index in range(count):
            await FallingEdge(self.dut.clk)
            self.dut.host_read.value = (1 << 13) | (bank << 10) | (offset + index)
            await FallingEdge(self.dut.clk)
            self.dut.host_read.value = 0
            await RisingEdge(self.dut.clk)
            await FallingEdge(self.dut.clk)
            words.append(int(self.dut.host_read_data.value))
        return value_of(words)

    async def run(self, entry, limit=2_000_000):
        """Start a routine and wait for its HALT; returns (status, error, cycles)."""
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.start.value = (entry << 13) | (self.half_words << 6) | (self.slot_shift << 3) | self.table_shift
        dut.start_valid.value = 1
        await RisingEdge(dut.clk)
        assert int(dut.start_ready.value) == 1
        started = get_sim_time("ns")
        await FallingEdge(dut.clk)
        dut.start_valid.value = 0
        cycles = await wait_cycles(dut.done_valid, started, limit)
        assert cycles is not None, f"routine at {entry} did not halt in {limit} cycles"
        await FallingEdge(dut.clk)
        return int(dut.done_status.value), int(dut.done_error.value), cycles
