"""Bus errors on job reads and writes and on completion-record writes."""

import cocotb
from cocotb.triggers import ClockCycles

from axi_mem import DECERR, SLVERR
from driver import inbound_packet, inner_packet, sa_fields
from model import crypto
from model.header import H
from top_esp import add_sas, bring_up


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def job_bus_errors(dut):
    env = await bring_up(dut, seed=41, rings=(0, 1))
    rng = env.rng
    outbound = sa_fields(rng, 800)
    inbound = sa_fields(rng, 801, inbound=True)
    await add_sas(env, 0, [outbound, inbound])

    seq = 1
    for position in range(24):
        size = rng.randrange(100, 1400)
        options = {}
        if position == 3:
            options = {"read_error": SLVERR}
        elif position == 7:
            options = {"write_error": DECERR}
        elif position == 11:
            options = {"read_error": DECERR, "src_pieces": 4}
        elif position == 15:
            options = {"write_error": SLVERR, "dst_pieces": 3}
        expected = env.esp_out(0, 800, inner_packet(rng, size), **options)
        if options.get("read_error") or options.get("write_error"):
            assert expected.status == H.ST_BUS_ERROR
        options = {"read_error": SLVERR} if position in (5, 19) else {}
        options = {"write_error": SLVERR} if position == 12 else options
        expected = env.esp_in(1, 801, inbound_packet(inbound, inner_packet(rng, size), seq), **options)
        seq += 1
        if options:
            assert expected.status == H.ST_BUS_ERROR
    await env.doorbell(0)
    await env.doorbell(1)
    await env.wait_done()
    assert env.scoreboard.statuses[H.ST_BUS_ERROR] == 7
    assert env.scoreboard.statuses[H.ST_SUCCESS] == 2 + 48 - 7
    env.finish()


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def slverr_last_beat_behind_earlier_job(dut):
    env = await bring_up(dut, seed=42, rings=(0,))
    rng = env.rng
    fields = sa_fields(rng, 810)
    await add_sas(env, 0, [fields])

    for _ in range(3):
        env.esp_out(0, 810, inner_packet(rng, 1400), src_pieces=8)
        packet = inner_packet(rng, 100)
        length = crypto.outbound_length(fields.as_dict(), packet)
        job = env.esp_out(0, 810, packet)
        last_byte = job.dst[0][0] + length - 1
        env.memory.inject_error(last_byte, last_byte + 1, SLVERR, "write", count=1)
        env.model.add_bus_error(last_byte, last_byte + 1)
        job.status = H.ST_BUS_ERROR
        job.out_len = 0
        env.esp_out(0, 810, inner_packet(rng, 300))
    await env.doorbell(0)
    await env.wait_done()
    assert env.scoreboard.statuses[H.ST_BUS_ERROR] == 3
    env.finish()


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def cq_write_error_then_ring_reset(dut):
    env = await bring_up(dut, seed=43, rings=(0, 3))
    rng = env.rng
    await add_sas(env, 0, [sa_fields(rng, 820), sa_fields(rng, 821)])
    ring = env.rings[3]

    for _ in range(4):
        env.esp_out(3, 820, inner_packet(rng, 400))
    await env.doorbell(3)
    await env.wait_done([3])

    await env.regs.write(H.REG_ERR_STATUS, H.ERR_STATUS_VALID)
    env.memory.inject_error(ring.cq_base, ring.cq_base + ring.cq_entries * 16, DECERR, "write", count=1)
    for _ in range(6):
        env.esp_out(3, 820, inner_packet(rng, 400))
        env.esp_out(0, 821, inner_packet(rng, 400))
    await env.doorbell(3)
    await env.doorbell(0)
    await env.wait_done([0])
    await ClockCycles(dut.clk, 4000)

    status = await env.regs.read_ring(3, H.RING_STATUS)
    error = await env.regs.read_ring(3, H.RING_ERROR)
    tail = await env.regs.read_ring(3, H.RING_CQ_TAIL)
    assert status & H.RING_STATUS_HALTED, "ring not halted after a record write error"
    assert error & H.RING_ERROR_VALID and error >> H.RING_ERROR_INDEX_SHIFT == 4, f"ERROR 0x{error:08x}"
    assert tail == 4, f"CQ_TAIL {tail} moved past the failed record"
    assert env.scoreboard.completed[3] == 4, "records delivered after the failed one"
    # capture registers are checked at the end so that the ring reset still runs
    problems = []
    captured = await env.regs.read(H.REG_ERR_STATUS)
    code = (captured & H.ERR_STATUS_CODE_MASK) >> H.ERR_STATUS_CODE_SHIFT
    if not captured & H.ERR_STATUS_VALID or code != H.ST_BUS_ERROR:
        problems.append(f"ERR_STATUS 0x{captured:08x}, expected a valid bus error")
    info = await env.regs.read(H.REG_ERR_INFO)
    if (info & H.ERR_INFO_RING_MASK) >> H.ERR_INFO_RING_SHIFT != 3:
        problems.append(f"ERR_INFO 0x{info:08x} does not name ring 3")
    address = await env.regs.read(H.REG_ERR_ADDR_HI) << 32 | await env.regs.read(H.REG_ERR_ADDR_LO)
    if not ring.cq_base <= address < ring.cq_base + ring.cq_entries * 16:
        problems.append(f"ERR_ADDR 0x{address:x} outside the completion queue")
    interrupts = [int.from_bytes(data, "little") for _, data in env.error_interrupts]
    if interrupts != [0xE0E0_0001]:
        problems.append(f"error interrupts {interrupts}")
    await env.regs.write(H.REG_ERR_STATUS, H.ERR_STATUS_VALID)
    assert not await env.regs.read(H.REG_ERR_STATUS) & H.ERR_STATUS_VALID

    await env.ring_reset(3)
    env.scoreboard.forget(3)
    assert await env.regs.read_ring(3, H.RING_ERROR) == 0
    assert not await env.regs.read_ring(3, H.RING_STATUS) & H.RING_STATUS_HALTED
    await env.ring_command(3, H.RING_CMD_START)
    for _ in range(8):
        env.esp_out(3, 820, inner_packet(rng, 400))
    await env.doorbell(3)
    await env.wait_done()
    env.finish()
    assert not problems, "\n".join(problems)
