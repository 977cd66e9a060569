"""Hash cluster against hashlib and hmac: algorithms, HMAC, ICV compare, interleaving, throughput."""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge

import hash_model as model
from hash_model import ALGS, BLOCK, HMAC_IN, HMAC_OUT, PLAIN, SHA256

NUM_CORES = 8
NUM_CONTEXTS = 32


class Job:
    """One message with its chunks, expected result and timing record."""

    def __init__(self, rng, alg, mode, message, key=b"", icv_error=None, chunking="random",
                 abort_after=None, icv_halves=None):
        self.alg, self.mode, self.message, self.key = alg, mode, message, key
        self.expected = model.expected(alg, mode, key, message)
        if mode == PLAIN:
            self.inner = self.outer = bytes(64)
        else:
            self.inner, self.outer = model.hmac_states(alg, key)
        self.icv = bytearray(self.expected)
        if icv_error is not None:
            byte, bit = icv_error
            self.icv[byte] ^= 1 << bit
        self.icv_halves = icv_halves
        self.chunks = self._split(rng, chunking)
        if abort_after is not None:
            # A failed job stops somewhere before its closing chunk and aborts instead
            self.chunks = self.chunks[:min(abort_after, len(self.chunks) - 1)]
            self.chunks.append(("abort", b"", None))
        self.aborted = abort_after is not None
        self.context = None
        self.close_cycle = None
        self.result_cycle = None

    def _split(self, rng, chunking):
        pieces, position = [], 0
        while position < len(self.message):
            size = 16 if chunking == "full" else rng.choice((1, 3, 8, 13, 16, 16, 16, rng.randint(1, 16)))
            pieces.append(self.message[position:position + size])
            position += size
        chunks = [("data", piece, False) for piece in pieces]
        if not chunks or rng.random() < 0.2:
            chunks.append(("data", b"", True))
        else:
            chunks[-1] = ("data", chunks[-1][1], True)
        if self.mode == HMAC_IN:
            icv = bytes(self.icv).ljust(32, b"\0")
            halves = [("icv", icv[:16], 0)]
            if len(self.expected) > 16:
                halves.append(("icv", icv[16:], 1))
            if self.icv_halves is not None:
                halves = halves[:self.icv_halves]
            where = rng.randint(0, len(chunks) - 1)
            chunks[where:where] = halves
        return chunks

    def check(self, match, digest):
        size = len(self.expected)
        assert digest[:size] == self.expected, (
            f"alg {self.alg} mode {self.mode} length {len(self.message)}: digest "
            f"{digest[:size].hex()} expected {self.expected.hex()}")
        assert digest[size:] == bytes(64 - size), "bytes past the ICV are not zero"
        want = int(self.mode == HMAC_IN and bytes(self.icv) == self.expected and
                   (self.icv_halves is None or 16 * self.icv_halves >= len(self.expected)))
        assert match == want, f"icv_match {match}, expected {want}"


async def start(dut):
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    dut.rst_n.value = 0
    dut.esp_hash_open_valid.value = 0
    dut.esp_hash_open.value = 0
    dut.lane_hash_chunk_valid.value = 0
    dut.lane_hash_chunk.value = 0
    dut.esp_hash_result_ready.value = 0
    dut.sa_hash_open_valid.value = 0
    dut.sa_hash_open_alg.value = 0
    dut.sa_hash_chunk_valid.value = 0
    dut.sa_hash_chunk.value = 0
    dut.sa_hash_result_ready.value = 0
    await ClockCycles(dut.clk, 3)
    await FallingEdge(dut.clk)
    assert int(dut.hash_lane_chunk_ready.value) == 0, "chunk ready high in reset"
    assert int(dut.hash_esp_open_ready.value) == 0, "open ready high in reset"
    assert int(dut.hash_esp_result_valid.value) == 0, "result valid high in reset"
    assert int(dut.hash_sa_open_ready.value) == 0, "SA open ready high in reset"
    assert int(dut.hash_sa_chunk_ready.value) == 0, "SA chunk ready high in reset"
    assert int(dut.hash_sa_result_valid.value) == 0, "SA result valid high in reset"
    dut.rst_n.value = 1
    await ClockCycles(dut.clk, 2)


class Monitor:
    """Per-core busy trace: block count and the idle gaps between blocks."""

    def __init__(self):
        self.previous = [0] * NUM_CORES
        self.idle_since = [None] * NUM_CORES
        self.gaps = []
        self.blocks = 0
        self.busy_cycles = 0
        self.block_ends = []
        self.busy_trace = []

    def sample(self, cycle, busy_bits, work_waiting):
        self.busy_trace.append((cycle, bin(busy_bits).count("1")))
        for core in range(NUM_CORES):
            busy = (busy_bits >> core) & 1
            self.busy_cycles += busy
            if self.previous[core] and not busy:
                self.blocks += 1
                self.block_ends.append(cycle)
                self.idle_since[core] = cycle
            if busy and not self.previous[core] and self.idle_since[core] is not None:
                self.gaps.append((core, cycle - self.idle_since[core], self.idle_since[core],
                                  work_waiting))
            self.previous[core] = busy


async def run_jobs(dut, jobs, rng, arrival=1.0, result_ready=1.0, max_open=NUM_CONTEXTS,
                   monitor=None, limit=None, opened=(), hold_results=0, use_room=False):
    """Open, feed and collect jobs. arrival is the chance a chunk is offered in a cycle."""
    pending = list(jobs)
    active = list(opened)
    finished = 0
    offered = None
    cycle = 0
    by_context = {job.context: job for job in opened}
    jobs = list(opened) + list(jobs)
    total_chunks = sum(len(job.chunks) for job in jobs)
    limit = limit or 400 * (total_chunks + len(jobs)) + 20000
    while finished < len(jobs):
        await FallingEdge(dut.clk)
        cycle += 1
        assert cycle < limit, f"stalled: {finished} of {len(jobs)} jobs finished"

        # Opens
        open_ready = int(dut.hash_esp_open_ready.value)
        if pending and open_ready and len(active) < max_open:
            job = pending.pop(0)
            job.context = int(dut.hash_esp_open_context.value)
            job.open_cycle = cycle
            assert job.context not in by_context, f"context {job.context} handed out twice"
            by_context[job.context] = job
            active.append(job)
            dut.esp_hash_open.value = model.pack_open(job.mode, job.alg, job.inner, job.outer)
            dut.esp_hash_open_valid.value = 1
        else:
            dut.esp_hash_open_valid.value = 0

        # Chunks, held until taken. Ready is a flop, so its value now decides the coming edge.
        if offered is None:
            # A context takes chunks from the cycle after its open
            candidates = [job for job in active if job.chunks and job.open_cycle < cycle]
            if use_room:
                room = int(dut.hash_lane_room.value)
                roomy = [job for job in candidates if (room >> job.context) & 1]
                candidates = roomy or candidates
            if candidates and rng.random() < arrival:
                job = rng.choice(candidates)
                kind, data, extra = job.chunks.pop(0)
                if kind == "data":
                    word = model.pack_chunk(job.context, data, last=extra)
                elif kind == "abort":
                    word = model.pack_chunk(job.context, abort=True)
                else:
                    word = model.pack_chunk(job.context, data, icv_half=extra)
                offered = (job, kind == "data" and extra, kind == "abort")
                dut.lane_hash_chunk.value = word
                dut.lane_hash_chunk_valid.value = 1
            else:
                dut.lane_hash_chunk_valid.value = 0
        if offered is not None and int(dut.hash_lane_chunk_ready.value):
            if offered[1]:
                offered[0].close_cycle = cycle
            if offered[2]:
                # No result may follow, so the context leaves the open set now
                owned = int(dut.contexts.context_owned.value)
                offered[0].owned_at_abort = (owned >> offered[0].context) & 1
                by_context.pop(offered[0].context)
                active.remove(offered[0])
                finished += 1
            offered = None

        # Results
        ready = int(cycle > hold_results and rng.random() < result_ready)
        dut.esp_hash_result_ready.value = ready
        if int(dut.hash_esp_result_valid.value) and ready:
            context, match, digest = model.unpack_result(int(dut.hash_esp_result.value))
            assert context in by_context, f"result for context {context}, which is not open"
            job = by_context.pop(context)
            assert job.close_cycle is not None, f"result for context {context} before its close"
            assert not job.chunks, f"result for context {context} before all its chunks"
            job.result_cycle = cycle
            job.check(match, digest)
            active.remove(job)
            finished += 1

        if monitor is not None:
            work_waiting = sum(bool(job.chunks) for job in active)
            monitor.sample(cycle, int(dut.hash_core_busy.value), work_waiting)

    await FallingEdge(dut.clk)
    dut.esp_hash_open_valid.value = 0
    dut.lane_hash_chunk_valid.value = 0
    return cycle




@cocotb.test()
async def plain_lengths_all_algorithms(dut):
    """Plain hash of every length from 0 to 300 bytes and random lengths up to 1,500."""
    await start(dut)
    rng = random.Random(1)
    jobs = []
    for alg in ALGS:
        lengths = list(range(0, 301)) + [rng.randint(301, 1500) for _ in range(12)]
        jobs += [Job(rng, alg, PLAIN, rng.randbytes(length)) for length in lengths]
    rng.shuffle(jobs)
    await run_jobs(dut, jobs, rng)


@cocotb.test()
async def hmac_outbound_truncation(dut):
    """HMAC with random keys of every size class, ICV truncated per algorithm."""
    await start(dut)
    rng = random.Random(2)
    jobs = []
    for alg in ALGS:
        for _ in range(40):
            key = rng.randbytes(rng.choice((1, 16, 20, 32, 48, 64, BLOCK[alg], BLOCK[alg] + 7)))
            length = rng.choice((0, 1, rng.randint(0, 300), rng.randint(0, 1500)))
            jobs.append(Job(rng, alg, HMAC_OUT, rng.randbytes(length), key=key))
    rng.shuffle(jobs)
    await run_jobs(dut, jobs, rng, arrival=0.8, result_ready=0.7)


@cocotb.test()
async def hmac_inbound_compare_constant_time(dut):
    """A one-bit ICV error in every byte position and a match, with identical cycle counts."""
    await start(dut)
    rng = random.Random(3)
    for alg in ALGS:
        key = rng.randbytes(32)
        message = rng.randbytes(200)
        cases = [None] + [(byte, rng.randrange(8)) for byte in range(model.ICV_BYTES[alg])]
        latencies = set()
        for error in cases:
            # The same seed gives every case the same chunks in the same cycles
            job = Job(random.Random(0), alg, HMAC_IN, message, key=key, icv_error=error,
                      chunking="full")
            await run_jobs(dut, [job], rng)
            latencies.add(job.result_cycle - job.close_cycle)
            await ClockCycles(dut.clk, 5)
        assert len(latencies) == 1, f"alg {alg}: close-to-result cycles differ: {sorted(latencies)}"
        dut._log.info("alg %d: %d cycles from close to result for all %d cases", alg,
                      latencies.pop(), len(cases))


@cocotb.test()
async def interleaved_contexts_backpressure(dut):
    """32 contexts of every mode interleaved, random arrival and result backpressure."""
    await start(dut)
    rng = random.Random(4)
    jobs = []
    for _ in range(160):
        alg = rng.choice(ALGS)
        mode = rng.choice((PLAIN, HMAC_OUT, HMAC_IN))
        error = None
        if mode == HMAC_IN and rng.random() < 0.5:
            error = (rng.randrange(model.ICV_BYTES[alg]), rng.randrange(8))
        jobs.append(Job(rng, alg, mode, rng.randbytes(rng.randint(0, 1500)),
                        key=rng.randbytes(rng.randint(1, 80)), icv_error=error))
    monitor = Monitor()
    await run_jobs(dut, jobs, rng, arrival=0.7, result_ready=0.5, monitor=monitor,
                   use_room=True)
    assert monitor.blocks > 0
    # Arrival here is slower than the cores, so gaps are reported rather than bounded
    one_cycle = sum(1 for gap in monitor.gaps if gap[1] == 1)
    dut._log.info("%d blocks, %d of %d switches after one idle cycle", monitor.blocks, one_cycle,
                  len(monitor.gaps))


@cocotb.test()
async def core_switch_and_throughput(dut):
    """SHA-256 on all 32 contexts with data always waiting: every core idles one cycle per block."""
    await start(dut)
    rng = random.Random(5)
    jobs = [Job(rng, SHA256, PLAIN, rng.randbytes(64 * 40), chunking="full") for _ in range(32)]
    monitor = Monitor()
    await run_jobs(dut, jobs, rng, monitor=monitor)
    # Steady state: from the first block end until the first context runs dry
    steady_end = min(gap[2] for gap in monitor.gaps if gap[3] < NUM_CONTEXTS) \
        if any(gap[3] < NUM_CONTEXTS for gap in monitor.gaps) else None
    steady = [gap for gap in monitor.gaps if steady_end is None or gap[2] < steady_end]
    long_gaps = [gap for gap in steady if gap[1] > 1]
    assert steady, "no block switches seen while every context had data waiting"
    assert not long_gaps, f"cores idle more than one cycle with work waiting: {long_gaps[:8]}"
    dut._log.info("%d block switches with data waiting, longest idle %d cycle(s)",
                  len(steady), max(gap[1] for gap in steady))

    # Throughput from the first cycle with all cores busy to the end of the steady state
    first = next(cycle for cycle, count in monitor.busy_trace if count == NUM_CORES)
    last = steady_end if steady_end is not None else monitor.busy_trace[-1][0]
    window = last - first
    blocks = sum(1 for cycle in monitor.block_ends if first <= cycle < last)
    busy = sum(count for cycle, count in monitor.busy_trace if first <= cycle < last)
    fraction = busy / (NUM_CORES * window)
    dut._log.info("SHA-256 throughput: %d blocks in %d cycles, %.4f blocks per cycle, cores "
                  "%.1f%% busy", blocks, window, blocks / window, 100 * fraction)
    assert window > 1000, f"steady window of {window} cycles is too short to measure"
    assert fraction >= 0.89, f"cores {100 * fraction:.1f}% busy, below the 89% of target 2"


@cocotb.test()
async def results_held_then_released(dut):
    """Results held for 3,000 cycles: credits run out, data blocks go on, nothing is lost."""
    await start(dut)
    rng = random.Random(6)
    jobs = []
    for _ in range(48):
        alg = rng.choice(ALGS)
        mode = rng.choice((PLAIN, HMAC_OUT, HMAC_IN))
        jobs.append(Job(rng, alg, mode, rng.randbytes(rng.choice((0, 30, 200, 700))),
                        key=rng.randbytes(20)))
    await run_jobs(dut, jobs, rng, arrival=0.9, result_ready=0.8, hold_results=3000)


async def open_first_cycle(dut, job):
    """Hold an open from the first cycle after reset until it is taken."""
    dut.esp_hash_open.value = model.pack_open(job.mode, job.alg, job.inner, job.outer)
    dut.esp_hash_open_valid.value = 1
    waited = 0
    while True:
        await FallingEdge(dut.clk)
        waited += 1
        assert waited < 20, "open not taken after reset"
        if int(dut.hash_esp_open_ready.value):
            job.context = int(dut.hash_esp_open_context.value)
            job.open_cycle = -1
            await FallingEdge(dut.clk)
            dut.esp_hash_open_valid.value = 0
            return


@cocotb.test()
async def reset_mid_traffic(dut):
    """Reset with every context busy, an open held from the first cycle after, then new traffic."""
    await start(dut)
    rng = random.Random(7)
    jobs = [Job(rng, rng.choice(ALGS), rng.choice((PLAIN, HMAC_OUT, HMAC_IN)),
                rng.randbytes(rng.randint(100, 1500)), key=rng.randbytes(16)) for _ in range(40)]
    traffic = cocotb.start_soon(run_jobs(dut, jobs, rng, arrival=0.8, result_ready=0.7))
    await ClockCycles(dut.clk, 700)
    traffic.cancel()

    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    dut.lane_hash_chunk_valid.value = 0
    dut.esp_hash_result_ready.value = 0
    await ClockCycles(dut.clk, 3)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    first = Job(rng, SHA256, HMAC_IN, rng.randbytes(150), key=rng.randbytes(32))
    await open_first_cycle(dut, first)
    assert first.context == 0, f"first open after reset got context {first.context}"

    after = [Job(rng, rng.choice(ALGS), rng.choice((PLAIN, HMAC_OUT, HMAC_IN)),
                 rng.randbytes(rng.randint(0, 600)), key=rng.randbytes(24)) for _ in range(40)]
    await run_jobs(dut, after, rng, arrival=0.8, result_ready=0.7, opened=[first])


@cocotb.test()
async def abort_frees_context(dut):
    """Jobs aborted at random points, some with blocks on a core: no result comes back for them,
    every context is free again, and later jobs on the reused contexts hash correctly."""
    await start(dut)
    rng = random.Random(9)
    jobs = []
    for index in range(120):
        alg = rng.choice(ALGS)
        mode = rng.choice((PLAIN, HMAC_OUT, HMAC_IN))
        length = rng.choice((0, 40, rng.randint(200, 1500)))
        abort_after = rng.choice((0, 1, rng.randint(2, 100))) if index % 3 == 0 else None
        jobs.append(Job(rng, alg, mode, rng.randbytes(length), key=rng.randbytes(32),
                        abort_after=abort_after))
    await run_jobs(dut, jobs, rng, arrival=0.8, result_ready=0.7, use_room=True)
    aborted = sum(job.aborted for job in jobs)
    on_core = sum(getattr(job, "owned_at_abort", 0) for job in jobs)
    dut._log.info("%d jobs, %d aborted, %d of them with a block on a core", len(jobs), aborted,
                  on_core)
    assert on_core > 0, "no abort arrived while a core held the context"

    # Every one of the 32 contexts must open again at once
    await ClockCycles(dut.clk, 20)
    refill = [Job(rng, rng.choice(ALGS), HMAC_OUT, rng.randbytes(rng.randint(0, 300)),
                  key=rng.randbytes(20)) for _ in range(NUM_CONTEXTS)]
    await run_jobs(dut, refill, rng, hold_results=200)
    assert sorted(job.context for job in refill) == list(range(NUM_CONTEXTS)), \
        "not every context was free after the aborts"


@cocotb.test()
async def inbound_without_icv_chunks(dut):
    """An inbound context that gets no ICV chunk, or only the first half of a 24 or 32-byte ICV,
    reports a mismatch although the context's previous job left a matching ICV behind."""
    await start(dut)
    rng = random.Random(10)
    for alg in ALGS:
        key = rng.randbytes(32)
        message = rng.randbytes(rng.randint(0, 400))
        cases = [0, 1] if model.ICV_BYTES[alg] > 16 else [0]
        for halves in cases:
            previous = Job(rng, alg, HMAC_IN, message, key=key)
            await run_jobs(dut, [previous], rng)
            await ClockCycles(dut.clk, 3)
            job = Job(rng, alg, HMAC_IN, message, key=key, icv_halves=halves)
            await run_jobs(dut, [job], rng)
            assert job.context == previous.context, "the second job did not reuse the context"
            await ClockCycles(dut.clk, 3)


async def sa_key_states(dut, rng, requests, results, result_ready=0.6):
    """The SA engine's side: one state context per key block, blocks sent as 16-byte chunks
    with gaps, results taken under backpressure."""
    pending = {}

    async def collect():
        while len(results) < len(requests):
            await FallingEdge(dut.clk)
            ready = int(rng.random() < result_ready)
            dut.sa_hash_result_ready.value = ready
            if int(dut.hash_sa_result_valid.value) and ready:
                context, match, digest = model.unpack_result(int(dut.hash_sa_result.value))
                assert context in pending, f"SA result for context {context}, not an SA context"
                results[pending.pop(context)] = (match, digest)
        # The last result is taken at the coming edge, so ready stays up through it
        await FallingEdge(dut.clk)
        dut.sa_hash_result_ready.value = 0

    collector = cocotb.start_soon(collect())
    # Inputs change at falling edges. Ready is a flop, so its value then decides the next edge.
    await FallingEdge(dut.clk)
    for index, (alg, block) in enumerate(requests):
        dut.sa_hash_open_alg.value = alg
        dut.sa_hash_open_valid.value = 1
        while not int(dut.hash_sa_open_ready.value):
            await FallingEdge(dut.clk)
        context = int(dut.hash_sa_open_context.value)
        assert context not in pending, f"context {context} handed to the SA twice"
        pending[context] = index
        await FallingEdge(dut.clk)
        dut.sa_hash_open_valid.value = 0
        for start in range(0, len(block), 16):
            while rng.random() < 0.3:
                dut.sa_hash_chunk_valid.value = 0
                await FallingEdge(dut.clk)
            last = start + 16 >= len(block)
            dut.sa_hash_chunk.value = model.pack_chunk(context, block[start:start + 16], last=last)
            dut.sa_hash_chunk_valid.value = 1
            while not int(dut.hash_sa_chunk_ready.value):
                await FallingEdge(dut.clk)
            await FallingEdge(dut.clk)
        dut.sa_hash_chunk_valid.value = 0
    await collector


@cocotb.test()
async def sa_state_contexts_beside_traffic(dut):
    """The SA port compresses HMAC key blocks into inner and outer states while packets run on
    the ESP port. The states equal the model's compression function, and HMAC jobs opened with
    them give the hmac module's ICVs."""
    await start(dut)
    rng = random.Random(11)
    keys = []
    requests = []
    for _ in range(12):
        alg = rng.choice(ALGS)
        key = rng.randbytes(model.KEY_BYTES[alg])
        keys.append((alg, key))
        padded = key.ljust(BLOCK[alg], b"\0")
        requests.append((alg, bytes(byte ^ 0x36 for byte in padded)))
        requests.append((alg, bytes(byte ^ 0x5C for byte in padded)))
    traffic = [Job(rng, rng.choice(ALGS), rng.choice((PLAIN, HMAC_OUT, HMAC_IN)),
                   rng.randbytes(rng.randint(0, 1500)), key=rng.randbytes(32))
               for _ in range(60)]
    results = {}
    side = cocotb.start_soon(sa_key_states(dut, rng, requests, results))
    await run_jobs(dut, traffic, rng, arrival=0.8, result_ready=0.7, use_room=True)
    await side
    for index, (alg, block) in enumerate(requests):
        match, digest = results[index]
        want = model.serialize(alg, model.compress(alg, list(model.IV[alg]), block))
        assert digest == want, f"request {index} alg {alg}: state {digest.hex()}, expected {want.hex()}"
        assert match == 0, f"request {index}: icv_match set on a state context"

    # The states from the SA port key HMAC jobs on the ESP port
    jobs = []
    for index, (alg, key) in enumerate(keys):
        job = Job(rng, alg, HMAC_OUT, rng.randbytes(rng.randint(0, 600)), key=key)
        job.inner, job.outer = results[2 * index][1], results[2 * index + 1][1]
        jobs.append(job)
    await run_jobs(dut, jobs, rng)


async def count_waits(dut, counter, stop):
    """Cycles that cores spend holding a sum for a next block that is not loaded yet."""
    while not stop[0]:
        await FallingEdge(dut.clk)
        for core in range(NUM_CORES):
            # Phase 3 is the wait phase of arr_hash_core
            if int(dut.gen_core[core].core.phase.value) == 3:
                counter[0] += 1


@cocotb.test()
async def single_context_at_core_rate(dut):
    """One long message per algorithm fed at about the core's rate, so that the next block
    often arrives while the current one ends and the core has to wait for its load."""
    await start(dut)
    rng = random.Random(8)
    waits, stop = [0], [False]
    cocotb.start_soon(count_waits(dut, waits, stop))
    for alg in ALGS:
        for mode in (PLAIN, HMAC_OUT):
            job = Job(rng, alg, mode, rng.randbytes(4000 + rng.randint(0, 200)),
                      key=rng.randbytes(32), chunking="full")
            rate = BLOCK[alg] / (model.ROUNDS[alg] + 1) / 16
            await run_jobs(dut, [job], rng, arrival=rate)
    stop[0] = True
    dut._log.info("%d core cycles spent waiting for a continuation load", waits[0])
    assert waits[0] > 0, "no core ever waited for a continuation, so that path went unexercised"
