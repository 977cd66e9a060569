"""DMA unit tests against a byte-exact memory model with latency, drops and errors."""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, Combine, RisingEdge, Timer

from dma_model import (
    BEAT,
    DECERR,
    READ_STREAMS,
    SG_STREAMS,
    SLVERR,
    STREAM_CQ,
    STREAM_DESC,
    STREAM_HDR,
    STREAM_LANE0,
    STREAM_LANE1,
    STREAM_LANE2,
    STREAM_LANE3,
    STREAM_SA,
    WRITE_STREAMS,
    AxiMemoryModel,
    Streams,
    logical_layout,
)

LONG = os.environ.get("ARR_LONG") == "1"
SEED = int(os.environ.get("ARR_SEED", "0"))

READ_BASE = 0x0010_0000
READ_SPAN = 0x0040_0000
WRITE_BASE = 0x0100_0000
SG_BASE = 0x0008_0000


class Bench:
    def __init__(self, dut, latency=200, drop=0.1, seed=1):
        self.dut = dut
        seed += 1000 * SEED
        self.rng = random.Random(seed)
        self.model = AxiMemoryModel(dut, latency=latency, drop=drop, seed=seed + 100)
        self.streams = Streams(dut, seed=seed + 200)
        self.errors = []
        self.tasks = []
        self.sg_next = SG_BASE
        self.write_next = {stream: WRITE_BASE + stream * 0x0020_0000 for stream in WRITE_STREAMS}

    async def start(self):
        dut = self.dut
        # A falling edge on the resets before the clock starts, so every flop sees it
        dut.clk.value = 0
        dut.rst_n.value = 1
        dut.core_rst_n.value = 1
        dut.host_core_reset.value = 0
        dut.err_dma_wdog_tick.value = 0
        dut.err_dma_wdog_limit.value = 0
        self.streams.clear()
        await Timer(1, unit="ns")
        dut.rst_n.value = 0
        dut.core_rst_n.value = 0
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        cocotb.start_soon(self.model.run())
        cocotb.start_soon(self.watch_errors())
        await ClockCycles(dut.clk, 5)
        dut.rst_n.value = 1
        dut.core_rst_n.value = 1
        await ClockCycles(dut.clk, 5)

    def spawn(self, coroutine):
        task = cocotb.start_soon(coroutine)
        self.tasks.append(task)
        return task

    def cancel_all(self):
        for task in self.tasks:
            if not task.done():
                task.cancel()
        self.tasks = []

    async def watch_errors(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            if not int(dut.dma_host_err_valid.value):
                # Low at this edge, so the next report is at the first edge after it rises
                await RisingEdge(dut.dma_host_err_valid)
                continue
            if int(dut.rst_n.value):
                assert int(dut.dma_host_err_unit.value) == 2
                assert int(dut.dma_host_err_code.value) == 7
                self.errors.append((int(dut.dma_host_err_job.value), int(dut.dma_host_err_addr.value)))

    def fill(self, addr, length):
        data = self.rng.randbytes(length)
        self.model.memory.write(addr, data)

    def make_sg(self, segments):
        """Write an SG list and return its address."""
        count = len(segments)
        addr = self.sg_next
        if self.rng.random() < 0.5:
            addr += 16
        if self.rng.random() < 0.2:
            addr = (addr | 0xFFF) - 31
        self.sg_next = (addr + 16 * count + 0x100) & ~0xF
        for index, (base, length) in enumerate(segments):
            raw = base.to_bytes(8, "little") + length.to_bytes(4, "little") + bytes(4)
            self.model.memory.write(addr + 16 * index, raw)
        return addr

    def random_segments(self, total, base, span):
        """Segments of any alignment covering at least total bytes, some empty."""
        count = self.rng.randint(1, 16)
        cuts = sorted(self.rng.randint(0, total) for _ in range(count - 1))
        lengths = [b - a for a, b in zip([0] + cuts, cuts + [total])]
        segments = []
        for length in lengths:
            start = base + self.rng.randrange(span - length - 64)
            segments.append((start, length))
        return segments


def random_length(rng, limit):
    pick = rng.random()
    if pick < 0.3:
        return rng.randint(1, 64)
    if pick < 0.8:
        return rng.randint(1, min(limit, 2048))
    return rng.randint(1, limit)


async def check_reads(bench, stream, commands, stall=0.2, expect_errors=None):
    """Send read commands on one stream and check every returned beat."""
    memory = bench.model.memory
    expected = []
    for job, slot, sg_count, addr, offset, length in commands:
        addresses, underrun = logical_layout(memory, addr, sg_count, offset, length)
        data = bytes(memory.read_byte(a) for a in addresses)
        expected.append((job, slot, length, data, underrun))

    async def sender():
        for command in commands:
            await bench.streams.send_cmd("rd", stream, command)

    sender_task = bench.spawn(sender())
    results = []
    for job, slot, length, data, underrun in expected:
        count = (length + BEAT - 1) // BEAT
        beats = await bench.streams.receive_beats(stream, count, stall=stall)
        got = b""
        first_error = None
        for index, beat in enumerate(beats):
            want_bytes = BEAT if index < count - 1 else length - BEAT * (count - 1)
            assert beat["bytes"] == want_bytes, f"stream {stream} job {job} beat {index} bytes"
            assert beat["last"] == (index == count - 1), f"stream {stream} job {job} last flag"
            assert (beat["job"], beat["slot"]) == (job, slot)
            if beat["error"] and first_error is None:
                first_error = index
            if first_error is not None:
                assert beat["error"], f"stream {stream} job {job}: clean beat after a poisoned one"
            else:
                got += beat["data"][:want_bytes]
        if underrun:
            assert first_error is not None, f"stream {stream} job {job}: SG underrun not flagged"
        want_error = underrun or (expect_errors is not None and job in expect_errors)
        if expect_errors is not None or underrun:
            assert (first_error is not None) == want_error, f"stream {stream} job {job} error flag"
        else:
            assert first_error is None, f"stream {stream} job {job}: unexpected error"
        if first_error is None:
            assert len(got) == length, f"stream {stream} job {job}: {len(got)} of {length} bytes"
        assert got == data[: len(got)], f"stream {stream} job {job}: data mismatch"
        results.append(first_error)
    await sender_task
    return results


async def run_writes(bench, stream, commands, payloads, idle=0.1):
    """Send write commands with their data; return the responses in order."""

    async def sender():
        for command, payload in zip(commands, payloads):
            await bench.streams.send_cmd("wr", stream, command)
            await bench.streams.send_data(stream, payload, idle=idle)

    sender_task = bench.spawn(sender())
    responses = []
    for job, slot, *_ in commands:
        response = await bench.streams.receive_resp(stream)
        assert (response["job"], response["slot"]) == (job, slot), f"stream {stream} response order"
        responses.append(response)
    await sender_task
    return responses


def write_plan(bench, stream, count, limit, sg):
    """Random write commands into the stream's own region, with the expected bytes."""
    rng = bench.rng
    commands = []
    payloads = []
    expect = {}
    for job in range(count):
        length = random_length(rng, limit)
        offset = rng.choice([0, 0, rng.randint(0, 100)])
        base = bench.write_next[stream]
        bench.write_next[stream] += length + offset + 0x2000
        if sg and rng.random() < 0.6:
            segments = bench.random_segments(length + offset, base, length + offset + 0x1800)
            addr = bench.make_sg(segments)
            sg_count = len(segments)
        else:
            addr = base + rng.randrange(64)
            sg_count = 0
        payload = bytes(rng.getrandbits(8) for _ in range(length))
        addresses, underrun = logical_layout(bench.model.memory, addr, sg_count, offset, length)
        assert not underrun
        for target, value in zip(addresses, payload):
            expect[target] = value
        commands.append((job & 0xFF, rng.randrange(32), sg_count, addr, offset, length))
        payloads.append(payload)
    return commands, payloads, expect


def check_memory(bench, before, expect, dont_care=()):
    """Every byte equals its expected value, and nothing else changed."""
    memory = bench.model.memory
    for addr, value in expect.items():
        assert memory.read_byte(addr) == value, f"byte {addr:#x}"
    loose = set(dont_care)
    for addr in set(bench.model.writes_seen):
        if addr in expect:
            continue
        if addr in loose:
            continue
        assert memory.read_byte(addr) == before.read_byte(addr), f"stray write at {addr:#x}"


def read_plan(bench, stream, count, limit, sg):
    rng = bench.rng
    commands = []
    for job in range(count):
        length = random_length(rng, limit)
        offset = rng.choice([0, 0, rng.randint(0, 200)])
        if sg and rng.random() < 0.6:
            segments = bench.random_segments(length + offset, READ_BASE, READ_SPAN)
            if rng.random() < 0.5:
                segments.insert(rng.randrange(len(segments) + 1), (READ_BASE, 0))
                segments = segments[:16]
                if sum(length for _, length in segments) < length + offset:
                    segments[-1] = (segments[-1][0], segments[-1][1] + length + offset)
            addr = bench.make_sg(segments)
            sg_count = len(segments)
        else:
            if rng.random() < 0.3:
                addr = READ_BASE + rng.randrange(READ_SPAN // 4096 - 20) * 4096 + 4096 - rng.randint(1, 100)
            else:
                addr = READ_BASE + rng.randrange(READ_SPAN - 0x11000)
            sg_count = 0
        commands.append((job & 0xFF, rng.randrange(32), sg_count, addr, offset, length))
    return commands


@cocotb.test()
async def read_streams_random(dut):
    """Random flat and SG reads on every read stream at once, slots interleaved."""
    bench = Bench(dut, seed=11)
    bench.fill(READ_BASE, READ_SPAN)
    await bench.start()
    tasks = []
    for stream in READ_STREAMS:
        count = 30 if stream in (STREAM_LANE0, STREAM_LANE1) else 12
        limit = 16384 if stream in (STREAM_LANE0, STREAM_LANE1) else 1024
        commands = read_plan(bench, stream, count, limit, stream in SG_STREAMS)
        tasks.append(cocotb.start_soon(check_reads(bench, stream, commands)))
    await Combine(*tasks)
    assert not bench.errors


@cocotb.test()
async def control_reads_beside_bulk(dut):
    """DESC, HDR and SA reads past their own slots, alone and beside lane reads that fill the
    bulk share."""
    bench = Bench(dut, seed=14, drop=0.0)
    bench.fill(READ_BASE, READ_SPAN)
    await bench.start()
    streams = bench.streams
    memory = bench.model.memory

    async def spaced_reads(addresses, gap):
        for index, addr in enumerate(addresses):
            if index == 2:
                await ClockCycles(dut.clk, gap)
            await streams.send_cmd("rd", STREAM_DESC, (index, 0, 0, addr, 0, 32))

    # Two DESC reads, and a third after a gap. One gap of the sweep grants the third in the
    # cycle the first returns, while the stream holds just its own two reads.
    for gap in range(180, 230):
        addresses = [READ_BASE + 0x1000 * gap + 64 * index for index in range(3)]
        task = cocotb.start_soon(spaced_reads(addresses, gap))
        beats = await streams.receive_beats(STREAM_DESC, 3)
        await task
        assert [beat["data"] for beat in beats] == [memory.read(addr, 32) for addr in addresses]

    # Short control reads beside SG and flat lane reads
    rng = bench.rng
    reads = {}
    for stream in (STREAM_DESC, STREAM_HDR, STREAM_SA):
        reads[stream] = [
            (job, 0, 0, READ_BASE + rng.randrange(READ_SPAN - 0x1000), 0, rng.randint(1, 96))
            for job in range(80)
        ]
    for stream in (STREAM_LANE0, STREAM_LANE1):
        reads[stream] = []
        for job in range(40):
            base = READ_BASE + rng.randrange(READ_SPAN - 0x1000)
            segments = [(base + 7, 500), (base + 0x600 + 3, 600), (base + 0xD00 + 30, 300)]
            reads[stream].append((job, 0, 3, bench.make_sg(segments), 0, 1400))
    for stream in (STREAM_LANE2, STREAM_LANE3):
        reads[stream] = [(job, 0, 0, READ_BASE + job * 0x8000, 0, 16384) for job in range(4)]
    await Combine(*[bench.spawn(check_reads(bench, s, reads[s], stall=0.0)) for s in reads])
    assert not bench.errors


@cocotb.test()
async def read_long_and_edges(dut):
    """64 KB reads, one-byte reads and every start lane."""
    bench = Bench(dut, seed=12)
    bench.fill(READ_BASE, READ_SPAN)
    await bench.start()
    commands = [(0, 0, 0, READ_BASE + 5, 0, 65535), (1, 1, 0, READ_BASE + 0x20000 + 31, 7, 65535 - 7)]
    for lane in range(32):
        commands.append((2 + lane, lane, 0, READ_BASE + 0x40000 + lane, 0, 1))
        commands.append((40 + lane, lane, 0, READ_BASE + 0x41000 - lane, 0, 33 + lane))
    await check_reads(bench, STREAM_LANE0, commands, stall=0.1)


@cocotb.test()
async def interleaved_slots(dut):
    """Jobs of different slots cut into 128-byte commands and interleaved on one stream."""
    bench = Bench(dut, seed=13)
    bench.fill(READ_BASE, READ_SPAN)
    await bench.start()
    rng = bench.rng
    before = bench.model.memory.copy()
    expect = {}
    jobs = []
    for job in range(6):
        length = rng.randint(300, 700)
        source_segments = bench.random_segments(length, READ_BASE + rng.randrange(40), 0x20000)
        base = bench.write_next[STREAM_LANE0]
        bench.write_next[STREAM_LANE0] += 0x4000
        target_segments = bench.random_segments(length, base + rng.randrange(40), 0x3000)
        source = (len(source_segments), bench.make_sg(source_segments))
        target = (len(target_segments), bench.make_sg(target_segments))
        data = rng.randbytes(length)
        addresses, _ = logical_layout(bench.model.memory, target[1], target[0], 0, length)
        expect.update(zip(addresses, data))
        jobs.append((job, 3 + job, source, target, data))

    # Round-robin over the jobs 128 bytes at a time, as CBC slots share a lane
    reads = []
    writes = []
    payloads = []
    for window in range(0, 704, 128):
        for job, slot, source, target, data in jobs:
            if window < len(data):
                size = min(128, len(data) - window)
                reads.append((job, slot, source[0], source[1], window, size))
                writes.append((job, slot, target[0], target[1], window, size))
                payloads.append(data[window : window + size])
    await Combine(
        bench.spawn(check_reads(bench, STREAM_LANE0, reads, stall=0.3)),
        bench.spawn(run_writes(bench, STREAM_LANE0, writes, payloads)),
    )
    check_memory(bench, before, expect)


@cocotb.test()
async def write_streams_random(dut):
    """Random flat and SG writes on every write stream at once."""
    bench = Bench(dut, seed=21)
    await bench.start()
    before = bench.model.memory.copy()
    tasks = []
    expect = {}
    for stream in WRITE_STREAMS:
        count = 24 if stream in (STREAM_LANE0, STREAM_LANE1) else 10
        limit = 16384 if stream in (STREAM_LANE0, STREAM_LANE1) else 1024
        commands, payloads, stream_expect = write_plan(bench, stream, count, limit, stream in SG_STREAMS)
        expect.update(stream_expect)
        tasks.append(cocotb.start_soon(run_writes(bench, stream, commands, payloads)))
    await Combine(*tasks)
    for task in tasks:
        for response in task.result():
            assert not response["error"]
    check_memory(bench, before, expect)
    assert not bench.errors


@cocotb.test()
async def write_long_and_edges(dut):
    """64 KB writes, one-byte writes at every lane, zero-length command."""
    bench = Bench(dut, seed=22)
    await bench.start()
    before = bench.model.memory.copy()
    rng = bench.rng
    commands = [(0, 0, 0, WRITE_BASE + 3, 0, 65535), (1, 0, 0, WRITE_BASE + 0x10000 + 29, 11, 65535 - 11)]
    payloads = [bytes(rng.getrandbits(8) for _ in range(c[5])) for c in commands]
    for lane in range(32):
        commands.append((2 + lane, lane, 0, WRITE_BASE + 0x30000 + 64 * lane + lane, 0, 1))
        payloads.append(bytes([rng.getrandbits(8)]))
    commands.append((99, 3, 0, WRITE_BASE + 0x40000, 0, 0))
    payloads.append(b"")
    expect = {}
    for (job, slot, sg_count, addr, offset, length), payload in zip(commands, payloads):
        for index, value in enumerate(payload):
            expect[addr + offset + index] = value
    responses = await run_writes(bench, STREAM_LANE1, commands, payloads, idle=0.05)
    assert not any(response["error"] for response in responses)
    check_memory(bench, before, expect)


async def read_error_case(bench, stream, position, resp):
    """One read command with an error on its first, middle or last beat, then a clean one."""
    length = 1000
    addr = READ_BASE + 0x1000 * bench.rng.randrange(200) + 17
    first_beat = addr & ~31
    beats = ((addr + length - 1) >> 5) - (addr >> 5) + 1
    index = {"first": 0, "middle": beats // 2, "last": beats - 1}[position]
    bench.model.read_errors = {first_beat + 32 * index: resp}
    commands = [(7, 1, 0, addr, 0, length), (8, 2, 0, addr + 0x3000, 0, 300)]
    bench.errors.clear()
    await check_reads(bench, stream, commands, expect_errors={7})
    bench.model.read_errors = {}
    await ClockCycles(bench.dut.clk, 10)
    assert any(job == 7 for job, _ in bench.errors), "read bus error not reported"


@cocotb.test()
async def read_bus_errors(dut):
    """SLVERR and DECERR on the first, middle and last beat of a read."""
    bench = Bench(dut, seed=31)
    bench.fill(READ_BASE, READ_SPAN)
    await bench.start()
    for resp in (SLVERR, DECERR):
        for position in ("first", "middle", "last"):
            for stream in (STREAM_LANE0, STREAM_SA):
                await read_error_case(bench, stream, position, resp)


async def write_error_case(bench, stream, position, resp):
    length = 1500
    base = bench.write_next[stream]
    bench.write_next[stream] += 0x4000
    addr = base + 9
    first_beat = addr & ~31
    beats = ((addr + length - 1) >> 5) - (addr >> 5) + 1
    index = {"first": 0, "middle": beats // 2, "last": beats - 1}[position]
    bench.model.write_errors = {first_beat + 32 * index: resp}
    before = bench.model.memory.copy()
    payloads = [bytes(bench.rng.getrandbits(8) for _ in range(length)), bytes(range(200))]
    commands = [(5, 1, 0, addr, 0, length), (6, 2, 0, base + 0x2000, 0, 200)]
    bench.errors.clear()
    responses = await run_writes(bench, stream, commands, payloads)
    bench.model.write_errors = {}
    assert responses[0]["error"] == 1 and responses[1]["error"] == 0
    expect = {base + 0x2000 + index: value for index, value in enumerate(payloads[1])}
    check_memory(bench, before, expect, dont_care=range(addr, addr + length))
    await ClockCycles(bench.dut.clk, 10)
    if stream == STREAM_CQ:
        # The host reports completion-queue errors with their ring
        assert not bench.errors, f"completion-queue error reported by the DMA {bench.errors}"
    else:
        assert any(job == 5 for job, _ in bench.errors), f"write bus error not reported {bench.errors}"


@cocotb.test()
async def write_bus_errors(dut):
    """SLVERR and DECERR on the first, middle and last beat of a write, with held B."""
    bench = Bench(dut, seed=32)
    await bench.start()
    bench.model.b_delay = (1, 300)
    for resp in (SLVERR, DECERR):
        for position in ("first", "middle", "last"):
            for stream in (STREAM_LANE1, STREAM_CQ):
                await write_error_case(bench, stream, position, resp)


@cocotb.test()
async def sg_underrun(dut):
    """An SG list shorter than the transfer, or misaligned, ends the command with error."""
    bench = Bench(dut, seed=41)
    bench.fill(READ_BASE, READ_SPAN)
    await bench.start()
    sg = bench.make_sg([(READ_BASE + 3, 100), (READ_BASE + 0x5000, 0), (READ_BASE + 0x9001, 200)])
    commands = [(1, 0, 3, sg, 0, 1000), (2, 0, 3, sg, 50, 250), (3, 0, 3, sg, 50, 251)]
    results = await check_reads(bench, STREAM_LANE2, commands, expect_errors={1, 3})
    assert results[1] is None
    await ClockCycles(dut.clk, 10)
    assert sorted(bench.errors) == [(1, sg), (3, sg)], f"reports {bench.errors}"
    # A list that is not 16-byte aligned fails its command the same way
    bench.errors.clear()
    await check_reads(bench, STREAM_LANE2, [(9, 0, 3, sg + 4, 0, 64)], expect_errors={9})
    await ClockCycles(dut.clk, 10)
    assert bench.errors == [(9, sg + 4)], f"reports {bench.errors}"

    before = bench.model.memory.copy()
    target = bench.make_sg([(WRITE_BASE + 5, 40), (WRITE_BASE + 0x800, 20)])
    payloads = [bytes(range(100)), bytes(range(60))]
    responses = await run_writes(bench, STREAM_LANE2, [(4, 0, 2, target, 0, 100), (5, 0, 2, target, 0, 60)], payloads)
    assert responses[0]["error"] == 1 and responses[1]["error"] == 0
    await ClockCycles(dut.clk, 10)
    assert (4, target) in bench.errors, f"reports {bench.errors}"
    expect = {WRITE_BASE + 5 + i: payloads[1][i] for i in range(40)}
    expect.update({WRITE_BASE + 0x800 + i: payloads[1][40 + i] for i in range(20)})
    check_memory(bench, before, expect)


async def watchdog_ticks(dut):
    while True:
        await ClockCycles(dut.clk, 63)
        dut.err_dma_wdog_tick.value = 1
        await RisingEdge(dut.clk)
        dut.err_dma_wdog_tick.value = 0


async def timeout_events(dut, events):
    while True:
        await RisingEdge(dut.clk)
        if int(dut.dma_err_timeout_valid.value):
            events.append(int(dut.dma_err_timeout_job.value))


@cocotb.test()
async def watchdog_held_responses(dut):
    """A read burst and a B held past the limit: error beats or response for that job only,
    one timeout event for it, and the late response dropped."""
    bench = Bench(dut, latency=50, seed=36)
    bench.fill(READ_BASE, READ_SPAN)
    await bench.start()
    events = []
    cocotb.start_soon(watchdog_ticks(dut))
    cocotb.start_soon(timeout_events(dut, events))
    dut.err_dma_wdog_limit.value = 8

    # The first burst of job 7 comes back 700 cycles late, past the 512-cycle limit
    addr = READ_BASE + 0x2000
    bench.model.read_hold = {addr: 700}
    commands = [(7, 1, 0, addr, 0, 1000), (8, 2, 0, addr + 0x3000, 0, 300)]
    await check_reads(bench, STREAM_LANE0, commands, expect_errors={7})
    await ClockCycles(dut.clk, 800)
    assert events == [7], f"timeout events {events}"
    await check_reads(bench, STREAM_LANE0, [(9, 3, 0, addr + 0x6000, 0, 700)], expect_errors=set())

    # The B of job 5's first burst comes back 900 cycles late
    events.clear()
    base = bench.write_next[STREAM_LANE1]
    bench.model.b_hold = {base: 900}
    payloads = [bytes(bench.rng.getrandbits(8) for _ in range(1500)), bytes(range(200))]
    commands = [(5, 1, 0, base, 0, 1500), (6, 2, 0, base + 0x2000, 0, 200)]
    before = bench.model.memory.copy()
    responses = await run_writes(bench, STREAM_LANE1, commands, payloads)
    assert [response["error"] for response in responses] == [1, 0]
    expect = {base + 0x2000 + index: value for index, value in enumerate(payloads[1])}
    check_memory(bench, before, expect, dont_care=range(base, base + 1500))
    await ClockCycles(dut.clk, 1000)
    assert events == [5], f"timeout events {events}"
    responses = await run_writes(bench, STREAM_LANE1, [(4, 3, 0, base + 0x4000, 0, 100)], [bytes(100)])
    assert responses[0]["error"] == 0
    assert not bench.model.b_queue and not bench.model.ar_queue, "late responses still owed"


async def soft_reset_round(bench, hold_until_idle):
    """Traffic, a soft reset in mid-transfer, then fresh traffic from the next cycle."""
    dut = bench.dut
    model = bench.model
    before = model.memory.copy()
    read_commands = [(job, 0, 0, READ_BASE + 0x10000 * job + 3, 0, 16000) for job in range(3)]
    write_commands, payloads, expect = write_plan(bench, STREAM_LANE1, 6, 8000, True)
    old_targets = set(expect)
    bench.spawn(check_reads(bench, STREAM_LANE0, read_commands, stall=0.0))
    bench.spawn(run_writes(bench, STREAM_LANE1, write_commands, payloads))
    # Hold W off for a while so that accepted bursts still owe beats at the reset
    await ClockCycles(dut.clk, 860)
    model.w_block = True
    await ClockCycles(dut.clk, 40)
    for _ in range(2000):
        if model.aw_queue:
            break
        await RisingEdge(dut.clk)
    assert model.ar_queue or model.r_burst, "no read in flight at the soft reset"
    assert model.aw_queue, "no write burst owes beats at the soft reset"
    # As in arr_top, the front end sees host_core_reset a cycle before the core clears
    dut.host_core_reset.value = 1
    await RisingEdge(dut.clk)
    dut.core_rst_n.value = 0
    bench.cancel_all()
    bench.streams.clear()
    mark = len(model.writes_seen)
    empty_before = model.w_empty_beats
    owed = sum(burst[2] + 1 - burst[3] for burst in model.aw_queue) - len(model.w_pending)
    await ClockCycles(dut.clk, 2)
    model.w_block = False
    if hold_until_idle:
        waited = 0
        while not int(dut.dma_host_idle.value):
            await RisingEdge(dut.clk)
            waited += 1
            assert waited < 20000, "front end never idle in soft reset"
    else:
        await ClockCycles(dut.clk, 3)
    dut.host_core_reset.value = 0
    dut.core_rst_n.value = 1

    # Fresh traffic from the first cycle after the reset
    read_commands = read_plan(bench, STREAM_LANE0, 10, 4000, True)
    write_commands, payloads, new_expect = write_plan(bench, STREAM_LANE1, 8, 4000, True)
    await Combine(
        bench.spawn(check_reads(bench, STREAM_LANE0, read_commands)),
        bench.spawn(run_writes(bench, STREAM_LANE1, write_commands, payloads)),
    )
    check_memory(bench, before, new_expect, dont_care=old_targets)

    # Only beats fetched before the reset (queue, slice and fetch stage) may carry data
    late = [addr for addr in model.writes_seen[mark:] if addr in old_targets]
    dut._log.info(
        "soft reset: %d W beats owed, %d bytes of old bursts written after it, %d empty beats",
        owed,
        len(late),
        model.w_empty_beats - empty_before,
    )
    assert len(late) <= 7 * BEAT, f"{len(late)} bytes written by drained bursts"
    if owed > 7:
        assert model.w_empty_beats > empty_before, "no beat was sent with its strobes low"


@cocotb.test()
async def soft_reset_mid_transfer(dut):
    """Core reset with reads and writes in flight; the memory keeps its state."""
    bench = Bench(dut, seed=51, drop=0.1)
    bench.fill(READ_BASE, READ_SPAN)
    await bench.start()
    await soft_reset_round(bench, hold_until_idle=True)
    await soft_reset_round(bench, hold_until_idle=False)


@cocotb.test()
async def hard_reset_mid_transfer(dut):
    """rst_n in mid-transfer together with a reset of the memory model."""
    bench = Bench(dut, seed=61)
    bench.fill(READ_BASE, READ_SPAN)
    await bench.start()
    read_commands = [(job, 0, 0, READ_BASE + 0x8000 * job, 0, 9000) for job in range(3)]
    write_commands, payloads, _ = write_plan(bench, STREAM_LANE0, 4, 8000, False)
    bench.spawn(check_reads(bench, STREAM_LANE1, read_commands))
    bench.spawn(run_writes(bench, STREAM_LANE0, write_commands, payloads))
    await ClockCycles(dut.clk, 700)
    dut.rst_n.value = 0
    dut.core_rst_n.value = 0
    bench.cancel_all()
    bench.streams.clear()
    await RisingEdge(dut.clk)
    bench.model.reset_state()
    await ClockCycles(dut.clk, 4)
    for name in ("m_axi_arvalid", "m_axi_awvalid", "m_axi_wvalid", "m_axi_rready", "m_axi_bready"):
        assert not int(getattr(dut, name).value), f"{name} high in reset"
    assert int(dut.rd_cmd_ready.value) == 0 and int(dut.wr_cmd_ready.value) == 0
    dut.rst_n.value = 1
    dut.core_rst_n.value = 1
    before = bench.model.memory.copy()
    # A command offered from the first cycle after reset
    read_commands = read_plan(bench, STREAM_LANE1, 8, 3000, True)
    write_commands, payloads, expect = write_plan(bench, STREAM_LANE0, 6, 3000, True)
    await Combine(
        cocotb.start_soon(check_reads(bench, STREAM_LANE1, read_commands)),
        cocotb.start_soon(run_writes(bench, STREAM_LANE0, write_commands, payloads)),
    )
    check_memory(bench, before, expect)


@cocotb.test()
async def throughput(dut):
    """Sustained R and W beats per cycle on LANE0 and LANE1, 200-cycle read latency."""
    size = 65535 if LONG else 32768
    bench = Bench(dut, seed=71, drop=0.0)
    bench.fill(READ_BASE, 4 * size)
    await bench.start()
    model = bench.model
    for drop in (0.0, 0.1):
        model.drop = drop
        reads = {
            STREAM_LANE0: [(job, 0, 0, READ_BASE + job * size, 0, size) for job in range(2)],
            STREAM_LANE1: [(job, 0, 0, READ_BASE + (2 + job) * size, 0, size) for job in range(2)],
        }
        model.stats_reset()
        start = model.cycle
        await Combine(*[bench.spawn(check_reads(bench, s, reads[s], stall=0.0)) for s in reads])
        read_rate = model.r_beats / (model.cycle - start - model.latency)

        # 1,400-byte packets gathered from three segments each
        packets = {}
        for stream in (STREAM_LANE0, STREAM_LANE1):
            packets[stream] = []
            for job in range(40):
                base = READ_BASE + bench.rng.randrange(4 * size - 0x1000)
                segments = [(base + 7, 500), (base + 0x600 + 3, 600), (base + 0xD00 + 30, 300)]
                packets[stream].append((job, 0, 3, bench.make_sg(segments), 0, 1400))
        model.stats_reset()
        start = model.cycle
        await Combine(*[bench.spawn(check_reads(bench, s, packets[s], stall=0.0)) for s in packets])
        sg_rate = model.r_beats / (model.cycle - start - model.latency)

        writes = {}
        payloads = {}
        for stream in (STREAM_LANE0, STREAM_LANE1):
            base = bench.write_next[stream]
            bench.write_next[stream] += 0x30000
            writes[stream] = [(job, 0, 0, base + job * 0x10000, 0, size) for job in range(2)]
            payloads[stream] = [bytes(bench.rng.getrandbits(8) for _ in range(size))] * 2
        model.stats_reset()
        start = model.cycle
        await Combine(
            *[bench.spawn(run_writes(bench, s, writes[s], payloads[s], idle=0.0)) for s in writes]
        )
        write_rate = model.w_beats / (model.cycle - start)
        write_share = model.w_beats / model.w_ready_cycles
        dut._log.info(
            "drop %d%%: R %.3f beats/cycle flat, %.3f with SG, W %.3f beats/cycle, "
            "W on %.1f%% of W-ready cycles",
            round(drop * 100),
            read_rate,
            sg_rate,
            write_rate,
            100 * write_share,
        )
        assert read_rate >= 0.85, f"R {read_rate:.3f} beats/cycle"

        # A packet here costs about 5.75 reads of 8.5 beats (bursts cut at the segment edges,
        # and its SG list). The 26 reads of the bulk share, each about 220 cycles from AR to
        # last R beat, keep 26 * 8.5 / 220 = 1.0 beat per cycle in flight, so the port bounds
        # the rate, less about 5% for the first list fetch. We ask for 0.85, which a share of
        # 18 reads (about 0.7) misses.
        assert sg_rate >= 0.85, f"R {sg_rate:.3f} beats/cycle with SG"

        assert write_share >= 0.97 or drop == 0.0, f"W on {write_share:.3f} of ready cycles"

