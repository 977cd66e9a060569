"""Memory model checked against cocotbext-axi's AxiMaster through arr_tb_axi_loop."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge, with_timeout
from cocotbext.axi import AxiBus, AxiMaster
from cocotbext.axi.constants import AxiProt, AxiResp

from axi_mem import DECERR, SLVERR, ArrMemory

PROT = AxiProt(0)


async def setup(dut, latency=200, ready_drop=0.10):
    Clock(dut.clk, 2, unit="ns", impl="gpi").start()
    dut.rst_n.value = 0
    memory = ArrMemory(dut, dut.clk, latency=latency, ready_drop=ready_drop, seed=5)
    master = AxiMaster(
        AxiBus.from_prefix(dut, "s_axi"), dut.clk, dut.rst_n, reset_active_level=False, max_burst_len=16
    )
    await ClockCycles(dut.clk, 4)
    dut.rst_n.value = 1
    await ClockCycles(dut.clk, 2)
    return memory, master


@cocotb.test()
async def round_trip_unaligned(dut):
    memory, master = await setup(dut, latency=20)
    rng = random.Random(1)
    for _ in range(40):
        address = 0x10000 + rng.randrange(0x4000)
        data = rng.randbytes(rng.randrange(1, 700))
        await master.write(address, data, prot=PROT)
        assert memory.read(address, len(data)) == data
        response = await master.read(address, len(data), prot=PROT)
        assert response.data == data
    memory.assert_clean()


@cocotb.test()
async def read_latency_and_depth(dut):
    memory, master = await setup(dut, latency=200, ready_drop=0.0)
    memory.write(0x2000, bytes(range(256)) * 64)

    handshake = []
    first_beat = []

    async def watch():
        while True:
            await RisingEdge(dut.clk)
            if dut.m_axi_arvalid.value and dut.m_axi_arready.value:
                handshake.append(memory.cycle)
            if dut.m_axi_rvalid.value and dut.m_axi_rready.value and not first_beat:
                first_beat.append(memory.cycle)

    cocotb.start_soon(watch())
    await master.read(0x2000, 32, prot=PROT)
    assert handshake and first_beat
    measured = first_beat[0] - handshake[0]
    assert measured == 200, f"first beat {measured} cycles after AR"

    # 24 bursts in flight, each ID returned in issue order
    operations = [master.init_read(0x2000 + 512 * k, 512, arid=k % 4, prot=PROT) for k in range(24)]
    start = memory.cycle
    await with_timeout(operations[-1].wait(), 20, "us")
    for k, operation in enumerate(operations):
        await operation.wait()
        assert operation.data.data == memory.read(0x2000 + 512 * k, 512)
    assert memory.max_reads_in_flight >= 16, memory.max_reads_in_flight
    assert memory.cycle - start < 200 + 24 * 16 + 40, "reads were not overlapped"
    memory.assert_clean()


@cocotb.test()
async def ready_drop_rate(dut):
    """Ready drops on about one in ten of the cycles in which the master holds valid."""
    memory, master = await setup(dut, latency=10, ready_drop=0.10)
    memory.write(0x20000, bytes(range(256)) * 64)
    counts = {channel: [0, 0] for channel in ("ar", "aw", "w")}

    async def watch():
        while True:
            await RisingEdge(dut.clk)
            for channel, count in counts.items():
                if getattr(dut, f"m_axi_{channel}valid").value:
                    count[0] += 1
                    count[1] += int(not getattr(dut, f"m_axi_{channel}ready").value)

    monitor = cocotb.start_soon(watch())
    while min(held for held, _ in counts.values()) < 3000:
        operations = [master.init_write(0x40000 + 512 * k, bytes(512), prot=PROT) for k in range(8)]
        operations += [master.init_read(0x20000 + 512 * k, 512, prot=PROT) for k in range(8)]
        for operation in operations:
            await operation.wait()
    monitor.cancel()
    for channel, (held, low) in counts.items():
        assert 0.07 * held < low < 0.13 * held, f"{channel} ready low on {low} of {held} cycles with valid"
    memory.assert_clean()


@cocotb.test()
async def error_injection(dut):
    memory, master = await setup(dut, latency=30)
    memory.write(0x8000, bytes(1024))

    memory.inject_error(0x8040, 0x8060, SLVERR, "read", count=1)
    response = await master.read(0x8000, 256, prot=PROT)
    assert response.resp == AxiResp.SLVERR
    response = await master.read(0x8000, 256, prot=PROT)
    assert response.resp == AxiResp.OKAY, "rule should retire after one burst"

    memory.inject_error(0x9000, 0x9100, DECERR, "write", beat="last")
    response = await master.write(0x9000, bytes([0x5A]) * 256, prot=PROT)
    assert response.resp == AxiResp.DECERR
    assert memory.read(0x9000, 224) == bytes([0x5A]) * 224
    assert memory.read(0x90E0, 32) == bytes(32), "errored beat must not be written"
    memory.clear_injection()
    memory.assert_clean()


@cocotb.test()
async def held_and_late_b(dut):
    memory, master = await setup(dut, latency=30, ready_drop=0.0)
    hold = memory.hold_b(0xA000, 0xA100)
    held = master.init_write(0xA000, bytes(64), awid=1, prot=PROT)
    other = master.init_write(0xB000, bytes(64), awid=2, prot=PROT)
    await with_timeout(other.wait(), 2, "us")
    await ClockCycles(dut.clk, 300)
    assert not held.is_set(), "held B came back"
    hold.release()
    await with_timeout(held.wait(), 2, "us")

    memory.hold_b(0xC000, 0xC100, delay=150)
    start = memory.cycle
    await master.write(0xC000, bytes(32), prot=PROT)
    assert memory.cycle - start >= 150
    memory.assert_clean()


@cocotb.test()
async def held_read_other_ids_pass(dut):
    memory, master = await setup(dut, latency=30, ready_drop=0.0)
    memory.write(0xD000, bytes(range(256)) * 4)
    hold = memory.hold_r(0xD000, 0xD020, count=1)
    held = master.init_read(0xD000, 64, arid=1, prot=PROT)
    behind = master.init_read(0xD100, 64, arid=1, prot=PROT)
    other = master.init_read(0xD200, 64, arid=2, prot=PROT)
    await with_timeout(other.wait(), 2, "us")
    await ClockCycles(dut.clk, 300)
    assert not held.is_set(), "held read came back"
    assert not behind.is_set(), "a read of the held ID overtook it"
    assert hold.first_hit_cycle is not None and hold.sent_cycle is None
    hold.release()
    await with_timeout(behind.wait(), 2, "us")
    assert held.data.data == memory.read(0xD000, 64)
    assert behind.data.data == memory.read(0xD100, 64)
    assert hold.sent_cycle is not None

    # The rule retired after one burst
    response = await with_timeout(master.read(0xD000, 32, prot=PROT), 2, "us")
    assert response.data == memory.read(0xD000, 32)
    memory.assert_clean()


@cocotb.test()
async def reset_on_demand(dut):
    memory, master = await setup(dut, latency=200, ready_drop=0.0)
    for k in range(8):
        master.init_read(0x4000 + 64 * k, 64, prot=PROT)
    await ClockCycles(dut.clk, 50)
    assert memory.reads_in_flight > 0
    dut.rst_n.value = 0
    memory.hold_reset(True)
    await ClockCycles(dut.clk, 5)
    assert memory.reads_in_flight == 0
    memory.hold_reset(False)
    dut.rst_n.value = 1
    await ClockCycles(dut.clk, 300)
    assert not dut.m_axi_rvalid.value, "read data of a forgotten burst"
    memory.write(0x4000, b"after reset")
    response = await master.read(0x4000, 11, prot=PROT)
    assert response.data == b"after reset"
    memory.assert_clean()
