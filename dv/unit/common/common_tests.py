"""Shared RTL: FIFO order and occupancy, SECDED correction, arbiter fairness, slice."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge


async def reset(dut):
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    dut.rst_n.value = 0
    for name in ("fifo_in_valid", "fifo_out_ready", "arb_advance", "slice_in_valid", "slice_out_ready"):
        getattr(dut, name).value = 0
    dut.fifo_in_data.value = 0
    dut.slice_in_data.value = 0
    dut.arb_request.value = 0
    dut.secded_data.value = 0
    dut.secded_flip.value = 0
    await ClockCycles(dut.clk, 3)
    assert int(dut.fifo_in_ready.value) == 1
    assert int(dut.slice_in_ready.value) == 0, "slice ready high in reset"
    dut.rst_n.value = 1
    await ClockCycles(dut.clk, 2)


@cocotb.test()
async def fifo_random_traffic(dut):
    await reset(dut)
    rng = random.Random(11)
    sent, received = [], []
    for _ in range(2000):
        await FallingEdge(dut.clk)
        dut.fifo_in_valid.value = rng.random() < 0.6
        dut.fifo_in_data.value = rng.getrandbits(32)
        dut.fifo_out_ready.value = rng.random() < 0.5
        await RisingEdge(dut.clk)
        if dut.fifo_in_valid.value and dut.fifo_in_ready.value:
            sent.append(int(dut.fifo_in_data.value))
        if dut.fifo_out_valid.value and dut.fifo_out_ready.value:
            received.append(int(dut.fifo_out_data.value))
        assert len(sent) - len(received) <= 5
    assert len(received) > 500
    assert received == sent[: len(received)]


@cocotb.test()
async def secded_single_and_double(dut):
    await reset(dut)
    rng = random.Random(12)
    for _ in range(300):
        data = rng.getrandbits(64)
        dut.secded_data.value = data
        dut.secded_flip.value = 0
        await ClockCycles(dut.clk, 1)
        assert int(dut.secded_out.value) == data
        assert not dut.secded_single.value and not dut.secded_double.value
        position = rng.randrange(72)
        dut.secded_flip.value = 1 << position
        await ClockCycles(dut.clk, 1)
        assert int(dut.secded_out.value) == data, f"bit {position} not corrected"
        assert dut.secded_single.value and not dut.secded_double.value
        second = rng.choice([p for p in range(72) if p != position])
        dut.secded_flip.value = (1 << position) | (1 << second)
        await ClockCycles(dut.clk, 1)
        assert dut.secded_double.value and not dut.secded_single.value


@cocotb.test()
async def arbiter_round_robin(dut):
    await reset(dut)
    dut.arb_request.value = 0b10110
    dut.arb_advance.value = 1
    order = []
    for _ in range(6):
        await FallingEdge(dut.clk)
        order.append(int(dut.arb_grant.value).bit_length() - 1)
        await RisingEdge(dut.clk)
    assert order == [1, 2, 4, 1, 2, 4], order


@cocotb.test()
async def slice_random_traffic(dut):
    await reset(dut)
    rng = random.Random(13)
    sent, received = [], []
    value = 0
    for _ in range(2000):
        await FallingEdge(dut.clk)
        if not (dut.slice_in_valid.value and not dut.slice_in_ready.value):
            dut.slice_in_valid.value = rng.random() < 0.7
            value += 1
            dut.slice_in_data.value = value
        dut.slice_out_ready.value = rng.random() < 0.6
        await RisingEdge(dut.clk)
        if dut.slice_in_valid.value and dut.slice_in_ready.value:
            sent.append(int(dut.slice_in_data.value))
        if dut.slice_out_valid.value and dut.slice_out_ready.value:
            received.append(int(dut.slice_out_data.value))
    assert len(received) > 500
    assert received == sent[: len(received)]
