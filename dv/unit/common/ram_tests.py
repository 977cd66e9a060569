"""Tiled RAM on fakeregfile models against a dictionary."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

SHAPES = {"deep": (300, 100), "middle": (64, 70), "shallow": (20, 250), "wide": (300, 250)}


async def random_traffic(dut, prefix, seed):
    depth, width = SHAPES[prefix]
    port = {name: getattr(dut, f"{prefix}_{name}") for name in
            ("write_enable", "write_addr", "write_data", "read_enable", "read_addr", "read_data")}
    rng = random.Random(seed)
    memory = {}
    expected = None
    checked = same_row = held = 0

    for cycle in range(4000):
        await FallingEdge(dut.clk)
        if expected is not None:
            assert int(port["read_data"].value) == expected, f"{prefix} cycle {cycle}"
            checked += 1

        # Fill first, then mixed traffic with reads of the row being written
        filling = cycle < depth
        write = filling or rng.random() < 0.5
        write_addr = cycle if filling else rng.randrange(depth)
        read = not filling and rng.random() < 0.6
        read_addr = write_addr if rng.random() < 0.2 else rng.randrange(depth)
        data = rng.getrandbits(width)
        port["write_enable"].value = write
        port["write_addr"].value = write_addr
        port["write_data"].value = data
        port["read_enable"].value = read
        port["read_addr"].value = read_addr
        await RisingEdge(dut.clk)

        if read:
            expected = memory[read_addr]
            same_row += write and read_addr == write_addr
        elif expected is not None:
            held += 1
        if write:
            memory[write_addr] = data

    assert checked > 2000 and same_row > 50 and held > 500, (checked, same_row, held)


@cocotb.test()
async def ram_shapes(dut):
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    for prefix in SHAPES:
        getattr(dut, f"{prefix}_write_enable").value = 0
        getattr(dut, f"{prefix}_read_enable").value = 0
    workers = [cocotb.start_soon(random_traffic(dut, prefix, seed))
               for seed, prefix in enumerate(SHAPES, start=31)]
    for worker in workers:
        await worker
