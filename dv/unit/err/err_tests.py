"""Error manager unit tests: register window, status counts, injection and scrub pacing."""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge
from cocotb.utils import get_sim_time

NUM_JOBS = int(os.environ.get("ERR_NUM_JOBS", "256"))
SA_ENTRIES = 1024
NUM_STATUS = 12

# Register offsets, from the interface specification
REG_STATUS_COUNT = 0x0100
REG_ECC_INJECT = 0x0140
REG_SCRUB_CFG = 0x0144
REG_ECC_CORRECTED = 0x0148
REG_ECC_UNCORRECTABLE = 0x014C
REG_ECC_LAST = 0x0150
REG_SCRUB_PASSES = 0x0154
REG_WDOG_DMA = 0x0160
REG_WDOG_TIMEOUTS = 0x0164
REG_WDOG_ENGINE = 0x0168
REG_WDOG_ENGINE_TIMEOUTS = 0x017C
REG_WDOG_HELD = 0x0180
REG_RING_HALTED_LO = 0x0184
REG_RING_HALTED_HI = 0x0188
REG_RING_LOST_LO = 0x018C
REG_RING_LOST_HI = 0x0190
REG_RING_HALTS = 0x0194

MEM_JOB_INFO, MEM_JOB_RESULT, MEM_SA_STATE, MEM_SA_PARAMS, MEM_SA_KEYS = range(5)
MEM_SA_WINDOW, MEM_REORDER, MEM_VICTIM, MEM_SA_AUTH = 7, 8, 9, 10
VICTIM_WORDS = 64
UNIT_DMA = 2
UNIT_PKA = 8
UNIT_ERR = 10
ST_TIMEOUT = 9
ST_UNCORRECTABLE = 10
ST_FAULT_CHECK = 11
SCRUB_INTERVAL_DEFAULT = 256
WDOG_DMA_DEFAULT = 1024
WDOG_TICK_CYCLES = 64
# ESP, SA, PKA, DRBG, hash, in ticks of 1,024 cycles
WDOG_ENGINE_DEFAULTS = [1024, 1024, 8192, 1024, 1024]
WDOG_ENGINE_TICK_CYCLES = 1024


def inject_word(memory, first, second=None):
    word = (1 << 31) | (memory << 27) | first
    if second is not None:
        word |= (1 << 24) | (second << 12)
    return word


def unpack_inject(value):
    return {"first": (value >> 12) & 0x7FF, "second_valid": (value >> 11) & 1, "second": value & 0x7FF}


def pack_scrub(addr, corrected, uncorrectable, memory=0):
    return (memory << 25) | (addr << 9) | (corrected << 1) | uncorrectable


def pack_event(unit, code, ring, job, addr=0):
    return (unit << 86) | (code << 78) | (ring << 72) | (job << 64) | addr


def unpack_event(value):
    return {
        "unit": (value >> 86) & 0xF,
        "code": (value >> 78) & 0xFF,
        "ring": (value >> 72) & 0x3F,
        "job": (value >> 64) & 0xFF,
        "addr": value & ((1 << 64) - 1),
    }


class Env:
    def __init__(self, dut):
        self.dut = dut
        self.sched_ready = 1.0
        self.sa_ready = 1.0
        self.requests = []
        self.inject_pulses = []
        self.events = []
        self.rng = random.Random(11)

    def idle_inputs(self):
        dut = self.dut
        for name in ("host_err_reg_req_valid", "host_err_reg_req_addr", "host_err_reg_write_valid",
                     "host_err_reg_write_addr", "host_err_reg_write_data", "sched_err_done_valid",
                     "sched_err_done_status", "sched_err_scrub_ready", "sched_err_scrub_result_valid",
                     "sched_err_scrub_result", "sched_err_inject_applied", "sa_err_scrub_ready",
                     "sa_err_scrub_result_valid", "sa_err_scrub_result", "sa_err_inject_applied",
                     "sa_err_victim_result_valid", "sa_err_victim_result",
                     "dma_err_timeout_valid", "dma_err_timeout_job", "sched_err_engine_timeout_valid",
                     "sched_err_timeout_report_valid", "sched_err_timeout_report", "sched_err_wdog_held",
                     "sched_err_fault_report_valid", "sched_err_fault_report", "sched_err_halt_valid",
                     "sched_err_halt_ring", "sched_err_halt_lost_info", "host_err_ring_clear_valid",
                     "host_err_ring_clear_ring"):
            getattr(dut, name).value = 0

    async def reset(self, cycles=3):
        dut = self.dut
        dut.rst_n.value = 0
        self.idle_inputs()
        for _ in range(cycles):
            await FallingEdge(dut.clk)
            self.check_reset_outputs()
        dut.rst_n.value = 1

    def check_reset_outputs(self):
        dut = self.dut
        for name in ("err_sched_scrub_valid", "err_sa_scrub_valid", "err_sched_inject_info_valid",
                     "err_sched_inject_result_valid", "err_sched_inject_link_valid", "err_sa_inject_valid",
                     "err_host_err_valid"):
            assert int(getattr(dut, name).value) == 0, f"{name} high in reset"

    async def write(self, addr, data):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.host_err_reg_write_valid.value = 1
        dut.host_err_reg_write_addr.value = addr
        dut.host_err_reg_write_data.value = data
        await FallingEdge(dut.clk)
        dut.host_err_reg_write_valid.value = 0

    async def read(self, addr):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.host_err_reg_req_valid.value = 1
        dut.host_err_reg_req_addr.value = addr
        await FallingEdge(dut.clk)
        dut.host_err_reg_req_valid.value = 0
        return int(dut.err_host_reg_read_data.value)

    # Memory side: ready with a chosen probability, requests recorded at the handshake
    async def memories(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            dut.sched_err_scrub_ready.value = int(self.rng.random() < self.sched_ready)
            dut.sa_err_scrub_ready.value = int(self.rng.random() < self.sa_ready)
            await RisingEdge(dut.clk)
            if int(dut.rst_n.value) == 0:
                continue
            if int(dut.err_sched_scrub_valid.value) and int(dut.sched_err_scrub_ready.value):
                self.requests.append(("job", int(dut.err_sched_scrub_addr.value), get_sim_time("ns")))
            if int(dut.err_sa_scrub_valid.value) and int(dut.sa_err_scrub_ready.value):
                self.requests.append(("sa", int(dut.err_sa_scrub_addr.value), get_sim_time("ns")))
            for name in ("err_sched_inject_info_valid", "err_sched_inject_result_valid", "err_sched_inject_link_valid",
                         "err_sa_inject_valid"):
                if int(getattr(dut, name).value):
                    self.inject_pulses.append((name, dut))
            if int(dut.err_host_err_valid.value):
                self.events.append(unpack_event(int(dut.err_host_err.value)))

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, 2, unit="ns").start())
        await self.reset()
        cocotb.start_soon(self.memories())
        await FallingEdge(self.dut.clk)


@cocotb.test()
async def status_counts(dut):
    """Every done event is counted under its status, saturating, and a write clears one counter."""
    env = Env(dut)
    await env.start()
    expected = [0] * NUM_STATUS
    rng = random.Random(3)
    for _ in range(600):
        await FallingEdge(dut.clk)
        if rng.random() < 0.7:
            status = rng.randrange(NUM_STATUS)
            dut.sched_err_done_valid.value = 1
            dut.sched_err_done_status.value = status
            expected[status] += 1
        else:
            dut.sched_err_done_valid.value = 0
    await FallingEdge(dut.clk)
    dut.sched_err_done_valid.value = 0
    for code in range(NUM_STATUS):
        got = await env.read(REG_STATUS_COUNT + 4 * code)
        assert got == expected[code], f"status {code}: count {got}, expected {expected[code]}"
    for offset in range(4 * NUM_STATUS, 0x40, 4):
        assert await env.read(REG_STATUS_COUNT + offset) == 0

    # A write clears exactly its own counter, and a count in the same cycle loses to it
    await FallingEdge(dut.clk)
    dut.sched_err_done_valid.value = 1
    dut.sched_err_done_status.value = 4
    dut.host_err_reg_write_valid.value = 1
    dut.host_err_reg_write_addr.value = REG_STATUS_COUNT + 4 * 4
    dut.host_err_reg_write_data.value = 0x1234
    await FallingEdge(dut.clk)
    dut.sched_err_done_valid.value = 0
    dut.host_err_reg_write_valid.value = 0
    expected[4] = 0
    for code in range(NUM_STATUS):
        assert await env.read(REG_STATUS_COUNT + 4 * code) == expected[code]


@cocotb.test()
async def injection_arm_and_apply(dut):
    """An armed injection goes to the chosen memory once and reads armed until it is applied."""
    env = Env(dut)
    await env.start()
    targets = {
        MEM_JOB_INFO: "err_sched_inject_info_valid",
        MEM_JOB_RESULT: "err_sched_inject_result_valid",
        MEM_REORDER: "err_sched_inject_link_valid",
        MEM_SA_STATE: "err_sa_inject_valid",
        MEM_SA_PARAMS: "err_sa_inject_valid",
        MEM_SA_KEYS: "err_sa_inject_valid",
        MEM_SA_AUTH: "err_sa_inject_valid",
        MEM_SA_WINDOW: "err_sa_inject_valid",
        MEM_VICTIM: "err_sa_inject_valid",
    }
    rng = random.Random(5)
    for memory, port in targets.items():
        first = rng.randrange(2048)
        second = rng.randrange(2048)
        env.inject_pulses.clear()
        await env.write(REG_ECC_INJECT, inject_word(memory, first, second))
        for _ in range(4):
            await FallingEdge(dut.clk)
        names = [name for name, _ in env.inject_pulses]
        assert names == [port], f"memory {memory}: pulses {names}"
        fields = unpack_inject(int(dut.err_sched_inject.value))
        assert fields == {"first": first, "second_valid": 1, "second": second}, fields
        assert unpack_inject(int(dut.err_sa_inject.value)) == fields
        if port == "err_sa_inject_valid":
            assert int(dut.err_sa_inject_memory.value) == memory
        readback = await env.read(REG_ECC_INJECT)
        assert readback >> 31 == 1, f"not armed: {readback:#x}"
        assert (readback >> 27) & 0xF == memory

        # A second write while armed changes nothing
        await env.write(REG_ECC_INJECT, inject_word((memory + 1) % 5, 1))
        await FallingEdge(dut.clk)
        assert len(env.inject_pulses) == 1
        assert await env.read(REG_ECC_INJECT) == readback

        applied = "sa_err_inject_applied" if port == "err_sa_inject_valid" else "sched_err_inject_applied"
        await FallingEdge(dut.clk)
        getattr(dut, applied).value = 1
        await FallingEdge(dut.clk)
        getattr(dut, applied).value = 0
        assert (await env.read(REG_ECC_INJECT)) >> 31 == 0

    # Single-bit request, and a write without the arm bit arms nothing
    env.inject_pulses.clear()
    await env.write(REG_ECC_INJECT, inject_word(MEM_JOB_RESULT, 77) & ~(1 << 31))
    for _ in range(3):
        await FallingEdge(dut.clk)
    assert env.inject_pulses == []
    await env.write(REG_ECC_INJECT, inject_word(MEM_JOB_RESULT, 77))
    for _ in range(3):
        await FallingEdge(dut.clk)
    assert unpack_inject(int(dut.err_sched_inject.value)) == {"first": 77, "second_valid": 0, "second": 0}


@cocotb.test()
async def scrub_pacing(dut):
    """Requests alternate, walk each memory in order, keep the interval, and wait for ready."""
    env = Env(dut)
    await env.start()
    assert await env.read(REG_SCRUB_CFG) == (SCRUB_INTERVAL_DEFAULT << 16) | 1
    interval = 5
    await env.write(REG_SCRUB_CFG, (interval << 16) | 1)
    env.requests.clear()
    env.sched_ready = 0.6
    env.sa_ready = 0.3

    passes_needed = 2 if NUM_JOBS <= 8 else 1
    target = 2 * (NUM_JOBS * passes_needed) + 4
    # Each request takes the interval and a wait for ready, so a stalled timer shows up as
    # a run far past this bound
    for _ in range(100 * target):
        if len(env.requests) >= min(target, 2 * SA_ENTRIES + 4) or len([r for r in env.requests if r[0] == "job"]) >= NUM_JOBS * passes_needed + 2:
            break
        await FallingEdge(dut.clk)
    else:
        raise AssertionError(f"only {len(env.requests)} scrub requests in {100 * target} cycles")

    kinds = [kind for kind, _, _ in env.requests]
    assert all(a != b for a, b in zip(kinds, kinds[1:])), "requests do not alternate"
    jobs = [addr for kind, addr, _ in env.requests if kind == "job"]
    assert jobs == [i % NUM_JOBS for i in range(len(jobs))], "job table walk out of order"
    entries = [addr for kind, addr, _ in env.requests if kind == "sa"]
    assert entries == [i % SA_ENTRIES for i in range(len(entries))], "SA walk out of order"
    times = [time for _, _, time in env.requests]
    gaps = [b - a for a, b in zip(times, times[1:])]
    assert min(gaps) >= 2 * (interval + 1), f"interval not kept: {min(gaps)}"

    passes = await env.read(REG_SCRUB_PASSES)
    assert passes & 0xFFFF == len(jobs) // NUM_JOBS, f"passes {passes:#x}"
    assert passes >> 16 == len(entries) // SA_ENTRIES

    # A held request keeps its address until it is taken
    env.sched_ready = 0.0
    env.sa_ready = 0.0
    for _ in range(40):
        await FallingEdge(dut.clk)
    held_job = int(dut.err_sched_scrub_addr.value)
    held_valid = int(dut.err_sched_scrub_valid.value) | int(dut.err_sa_scrub_valid.value)
    assert held_valid == 1
    count = len(env.requests)
    for _ in range(20):
        await FallingEdge(dut.clk)
        assert int(dut.err_sched_scrub_addr.value) == held_job
    assert len(env.requests) == count

    # Disabled, nothing is requested once the pending one is taken
    env.sched_ready = 1.0
    env.sa_ready = 1.0
    await env.write(REG_SCRUB_CFG, 0)
    for _ in range(4):
        await FallingEdge(dut.clk)
    count = len(env.requests)
    for _ in range(100):
        await FallingEdge(dut.clk)
    assert len(env.requests) == count, "scrub requests while disabled"


@cocotb.test()
async def scrub_results(dut):
    """Corrections and uncorrectable words are counted, the last one is located, job table ones reported."""
    env = Env(dut)
    await env.start()
    rng = random.Random(9)
    corrected = 0
    uncorrectable = 0
    last = None
    expected_events = []
    for _ in range(300):
        await FallingEdge(dut.clk)
        job_result = rng.random() < 0.4
        sa_result = rng.random() < 0.4
        job_addr = rng.randrange(NUM_JOBS)
        sa_addr = rng.randrange(SA_ENTRIES)
        victim_result = rng.random() < 0.3
        victim_addr = rng.randrange(VICTIM_WORDS)
        job_kind = rng.choice(["clean", "corrected", "uncorrectable"])
        sa_kind = rng.choice(["clean", "corrected", "uncorrectable"])
        victim_kind = rng.choice(["clean", "corrected", "uncorrectable"])
        # A scrub that corrects several chunks reports them all
        counts = [rng.choice([1, 1, 2, 3, 12]) for _ in range(3)]
        job_memory = rng.choice([MEM_JOB_INFO, MEM_JOB_RESULT])
        sa_memory = rng.choice([MEM_SA_STATE, MEM_SA_PARAMS, MEM_SA_KEYS, MEM_SA_WINDOW])
        dut.sched_err_scrub_result_valid.value = int(job_result)
        dut.sched_err_scrub_result.value = pack_scrub(job_addr, counts[0] * (job_kind == "corrected"), job_kind == "uncorrectable",
                                                      job_memory)
        dut.sa_err_scrub_result_valid.value = int(sa_result)
        dut.sa_err_scrub_result.value = pack_scrub(sa_addr, counts[1] * (sa_kind == "corrected"), sa_kind == "uncorrectable",
                                                   sa_memory)
        dut.sa_err_victim_result_valid.value = int(victim_result)
        dut.sa_err_victim_result.value = pack_scrub(victim_addr, counts[2] * (victim_kind == "corrected"),
                                                          victim_kind == "uncorrectable", MEM_VICTIM)
        for present, kind, count in zip((job_result, sa_result, victim_result), (job_kind, sa_kind, victim_kind), counts):
            if present:
                corrected += count * (kind == "corrected")
                uncorrectable += kind == "uncorrectable"
        if job_result and job_kind == "uncorrectable":
            last = (0, job_memory, job_addr)
            expected_events.append({"unit": UNIT_ERR, "code": ST_UNCORRECTABLE, "ring": 0, "job": job_addr % 256,
                                    "addr": job_addr})
        elif sa_result and sa_kind == "uncorrectable":
            last = (1, sa_memory, sa_addr)
        elif victim_result and victim_kind == "uncorrectable":
            last = (1, MEM_VICTIM, victim_addr)
    await FallingEdge(dut.clk)
    dut.sched_err_scrub_result_valid.value = 0
    dut.sa_err_scrub_result_valid.value = 0
    dut.sa_err_victim_result_valid.value = 0
    for _ in range(3):
        await FallingEdge(dut.clk)

    assert await env.read(REG_ECC_CORRECTED) == corrected
    assert await env.read(REG_ECC_UNCORRECTABLE) == uncorrectable
    location = await env.read(REG_ECC_LAST)
    assert location >> 31 == 1
    assert ((location >> 16) & 1, (location >> 27) & 0xF, location & 0xFFFF) == last
    assert env.events == expected_events

    await env.write(REG_ECC_CORRECTED, 0)
    await env.write(REG_ECC_UNCORRECTABLE, 0)
    await env.write(REG_ECC_LAST, 0)
    assert await env.read(REG_ECC_CORRECTED) == 0
    assert await env.read(REG_ECC_UNCORRECTABLE) == 0
    assert (await env.read(REG_ECC_LAST)) >> 31 == 0


@cocotb.test()
async def reset_mid_traffic(dut):
    """A reset in mid-traffic clears every register, and an access in the first cycle after it works."""
    env = Env(dut)
    await env.start()
    await env.write(REG_SCRUB_CFG, (2 << 16) | 1)
    await env.write(REG_ECC_INJECT, inject_word(MEM_SA_KEYS, 5, 6))
    for _ in range(50):
        await FallingEdge(dut.clk)
        dut.sched_err_done_valid.value = 1
        dut.sched_err_done_status.value = 7
        dut.sched_err_scrub_result_valid.value = 1
        dut.sched_err_scrub_result.value = pack_scrub(3, 1, 0)
    await env.reset(cycles=2)

    # First cycle after the reset: a read and a count
    dut.host_err_reg_req_valid.value = 1
    dut.host_err_reg_req_addr.value = REG_STATUS_COUNT + 4 * 7
    dut.sched_err_done_valid.value = 1
    dut.sched_err_done_status.value = 7
    await FallingEdge(dut.clk)
    dut.host_err_reg_req_valid.value = 0
    dut.sched_err_done_valid.value = 0
    assert int(dut.err_host_reg_read_data.value) == 0
    assert await env.read(REG_STATUS_COUNT + 4 * 7) == 1
    assert await env.read(REG_SCRUB_CFG) == (SCRUB_INTERVAL_DEFAULT << 16) | 1
    assert await env.read(REG_ECC_INJECT) == 0
    assert await env.read(REG_ECC_CORRECTED) == 0
    assert await env.read(REG_SCRUB_PASSES) == 0


@cocotb.test()
async def watchdog_limit_tick_and_timeouts(dut):
    """The DMA limit register, a tick every 64 cycles, and each timed-out job passed to the
    scheduler one cycle later, counted and captured."""
    env = Env(dut)
    await env.start()
    assert await env.read(REG_WDOG_DMA) == WDOG_DMA_DEFAULT
    assert int(dut.err_dma_wdog_limit.value) == WDOG_DMA_DEFAULT
    await env.write(REG_WDOG_DMA, 0xFFFF_0025)
    assert await env.read(REG_WDOG_DMA) == 0x25
    assert int(dut.err_dma_wdog_limit.value) == 0x25

    ticks = []
    for cycle in range(4 * WDOG_TICK_CYCLES):
        await RisingEdge(dut.clk)
        if int(dut.err_dma_wdog_tick.value):
            ticks.append(cycle)
    assert len(ticks) == 4 and all(b - a == WDOG_TICK_CYCLES for a, b in zip(ticks, ticks[1:])), ticks

    # Events in back-to-back cycles and apart, each seen by the scheduler one cycle later
    jobs = [0x11, 0x22, 0x33, 0xFE]
    seen = []
    env.events.clear()
    await FallingEdge(dut.clk)
    for index, job in enumerate(jobs + [None, None, None]):
        dut.dma_err_timeout_valid.value = int(job is not None and index != 2)
        dut.dma_err_timeout_job.value = job or 0
        await RisingEdge(dut.clk)
        if int(dut.err_sched_timeout_valid.value):
            seen.append(int(dut.err_sched_timeout_job.value))
        await FallingEdge(dut.clk)
    dut.dma_err_timeout_valid.value = 0
    sent = [job for index, job in enumerate(jobs) if index != 2]
    assert seen == sent, f"scheduler saw {seen}, sent {sent}"
    assert await env.read(REG_WDOG_TIMEOUTS) == len(sent)
    assert not env.events, "a DMA timeout reached the capture before the scheduler named its ring"

    # The scheduler's reports, which carry the ring, go to the capture as they are
    reports = [(UNIT_DMA, 0x11, 5), (UNIT_PKA, 0x22, 63), (UNIT_DMA, 0xFE, 0)]
    await FallingEdge(dut.clk)
    for unit, job, ring in reports:
        dut.sched_err_timeout_report_valid.value = 1
        dut.sched_err_timeout_report.value = pack_event(unit, ST_TIMEOUT, ring, job)
        await FallingEdge(dut.clk)
    dut.sched_err_timeout_report_valid.value = 0
    await FallingEdge(dut.clk)
    await FallingEdge(dut.clk)
    events = [(event["unit"], event["job"], event["ring"]) for event in env.events]
    assert events == reports, events
    assert all(event["code"] == ST_TIMEOUT for event in env.events)

    # A fault-check report passes the same way, and a timeout in the same cycle wins
    env.events.clear()
    await FallingEdge(dut.clk)
    dut.sched_err_fault_report_valid.value = 1
    dut.sched_err_fault_report.value = pack_event(UNIT_PKA, ST_FAULT_CHECK, 61, 0x44)
    await FallingEdge(dut.clk)
    dut.sched_err_timeout_report_valid.value = 1
    dut.sched_err_timeout_report.value = pack_event(UNIT_DMA, ST_TIMEOUT, 7, 0x55)
    await FallingEdge(dut.clk)
    dut.sched_err_fault_report_valid.value = 0
    dut.sched_err_timeout_report_valid.value = 0
    await FallingEdge(dut.clk)
    await FallingEdge(dut.clk)
    events = [(event["unit"], event["code"], event["ring"], event["job"]) for event in env.events]
    assert events == [(UNIT_PKA, ST_FAULT_CHECK, 61, 0x44), (UNIT_DMA, ST_TIMEOUT, 7, 0x55)], events

    await env.write(REG_WDOG_TIMEOUTS, 1)
    assert await env.read(REG_WDOG_TIMEOUTS) == 0


@cocotb.test()
async def engine_watchdog_registers(dut):
    """Engine limits with their reset values, a tick every 1,024 cycles, the engine timeout
    count and the held-job count read back."""
    env = Env(dut)
    await env.start()
    for index, default in enumerate(WDOG_ENGINE_DEFAULTS):
        assert await env.read(REG_WDOG_ENGINE + 4 * index) == default, f"class {index}"
    limits = [env.rng.randrange(1 << 16) for _ in WDOG_ENGINE_DEFAULTS]
    for index, value in enumerate(limits):
        await env.write(REG_WDOG_ENGINE + 4 * index, 0xABCD_0000 | value)
    for index, value in enumerate(limits):
        assert await env.read(REG_WDOG_ENGINE + 4 * index) == value, f"class {index}"
        assert int(dut.err_sched_wdog_limit.value) >> (16 * index) & 0xFFFF == value

    # An address and data on the write port without its valid change nothing
    await FallingEdge(dut.clk)
    for index in range(len(limits)):
        dut.host_err_reg_write_addr.value = REG_WDOG_ENGINE + 4 * index
        dut.host_err_reg_write_data.value = limits[index] ^ 0x5A5A
        await FallingEdge(dut.clk)
    for index, value in enumerate(limits):
        assert await env.read(REG_WDOG_ENGINE + 4 * index) == value, f"class {index} written without valid"
    assert await env.read(REG_WDOG_DMA) == WDOG_DMA_DEFAULT

    ticks = []
    for cycle in range(3 * WDOG_ENGINE_TICK_CYCLES + 2):
        await RisingEdge(dut.clk)
        if int(dut.err_sched_wdog_tick.value):
            ticks.append(cycle)
    assert len(ticks) == 3, ticks
    assert all(b - a == WDOG_ENGINE_TICK_CYCLES for a, b in zip(ticks, ticks[1:])), ticks

    await FallingEdge(dut.clk)
    for _ in range(5):
        dut.sched_err_engine_timeout_valid.value = 1
        await FallingEdge(dut.clk)
        dut.sched_err_engine_timeout_valid.value = 0
        await FallingEdge(dut.clk)
    assert await env.read(REG_WDOG_ENGINE_TIMEOUTS) == 5
    assert await env.read(REG_WDOG_TIMEOUTS) == 0
    await env.write(REG_WDOG_ENGINE_TIMEOUTS, 0)
    assert await env.read(REG_WDOG_ENGINE_TIMEOUTS) == 0

    dut.sched_err_wdog_held.value = 0x101
    assert await env.read(REG_WDOG_HELD) == 0x101
    await env.write(REG_WDOG_HELD, 0)
    assert await env.read(REG_WDOG_HELD) == 0x101
    dut.sched_err_wdog_held.value = 0

    # A reset returns the limits to their reset values
    await env.reset()
    for index, default in enumerate(WDOG_ENGINE_DEFAULTS):
        assert await env.read(REG_WDOG_ENGINE + 4 * index) == default, f"class {index}"


async def pulse(dut, **values):
    await FallingEdge(dut.clk)
    for name, value in values.items():
        getattr(dut, name).value = value
    await FallingEdge(dut.clk)
    for name in values:
        getattr(dut, name).value = 0


async def halted_rings(env):
    halted = await env.read(REG_RING_HALTED_HI) << 32 | await env.read(REG_RING_HALTED_LO)
    lost = await env.read(REG_RING_LOST_HI) << 32 | await env.read(REG_RING_LOST_LO)
    return halted, lost


@cocotb.test()
async def ring_quiesce_state(dut):
    """Halts mark their ring with the cause until that ring's reset clears it, and the halt
    count clears on a write."""
    env = Env(dut)
    await env.start()
    assert await halted_rings(env) == (0, 0)
    assert await env.read(REG_RING_HALTS) == 0

    await pulse(dut, sched_err_halt_valid=1, sched_err_halt_ring=3)
    await pulse(dut, sched_err_halt_valid=1, sched_err_halt_ring=40, sched_err_halt_lost_info=1)
    await pulse(dut, sched_err_halt_valid=1, sched_err_halt_ring=63)
    assert await halted_rings(env) == ((1 << 3) | (1 << 40) | (1 << 63), 1 << 40)
    assert await env.read(REG_RING_HALTS) == 3

    # A reset of another ring changes nothing, one of ring 40 clears it and its cause
    await pulse(dut, host_err_ring_clear_valid=1, host_err_ring_clear_ring=5)
    assert await halted_rings(env) == ((1 << 3) | (1 << 40) | (1 << 63), 1 << 40)
    await pulse(dut, host_err_ring_clear_valid=1, host_err_ring_clear_ring=40)
    assert await halted_rings(env) == ((1 << 3) | (1 << 63), 0)
    await env.write(REG_RING_HALTED_LO, 0xFFFF_FFFF)
    assert await halted_rings(env) == ((1 << 3) | (1 << 63), 0)
    await env.write(REG_RING_HALTS, 0)
    assert await env.read(REG_RING_HALTS) == 0
