"""The SA engine's HMAC state requester on the hash cluster, checked against the model."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge

import hash_model as model
from hash_model import ALGS, HMAC_IN, HMAC_OUT, PLAIN
from hash_tests import Job, run_jobs


async def start(dut):
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    dut.rst_n.value = 0
    for name in ("esp_hash_open_valid", "esp_hash_open", "lane_hash_chunk_valid",
                 "lane_hash_chunk", "esp_hash_result_ready", "engine_hmac_request_valid",
                 "engine_hmac_request_auth", "engine_hmac_request_key",
                 "engine_hmac_result_ready"):
        getattr(dut, name).value = 0
    await ClockCycles(dut.clk, 3)
    await FallingEdge(dut.clk)
    assert int(dut.hmac_engine_request_ready.value) == 0, "request ready high in reset"
    dut.rst_n.value = 1
    await ClockCycles(dut.clk, 2)


async def request_states(dut, rng, alg, key, result_ready=0.5, limit=5000):
    """One sa_add's worth: the key in, the inner and outer states out, with result backpressure.
    Returns the states and the cycles from request to result."""
    await FallingEdge(dut.clk)
    dut.engine_hmac_request_auth.value = alg + 1
    dut.engine_hmac_request_key.value = int.from_bytes(key.ljust(64, b"\0"), "big")
    dut.engine_hmac_request_valid.value = 1
    while not int(dut.hmac_engine_request_ready.value):
        await FallingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.engine_hmac_request_valid.value = 0
    dut.engine_hmac_request_key.value = 0
    cycles = 0
    while True:
        ready = int(rng.random() < result_ready)
        dut.engine_hmac_result_ready.value = ready
        if int(dut.hmac_engine_result_valid.value) and ready:
            inner = int(dut.hmac_engine_result_inner.value).to_bytes(64, "big")
            outer = int(dut.hmac_engine_result_outer.value).to_bytes(64, "big")
            await FallingEdge(dut.clk)
            dut.engine_hmac_result_ready.value = 0
            return inner, outer, cycles
        await FallingEdge(dut.clk)
        cycles += 1
        assert cycles < limit, f"no HMAC states after {limit} cycles"


@cocotb.test()
async def sa_add_states_beside_traffic(dut):
    """HMAC states for random keys of every algorithm while packets keep the cluster busy, then
    HMAC jobs keyed with those states against the hmac module."""
    await start(dut)
    rng = random.Random(21)
    traffic = [Job(rng, rng.choice(ALGS), rng.choice((PLAIN, HMAC_OUT, HMAC_IN)),
                   rng.randbytes(rng.randint(0, 1500)), key=rng.randbytes(32))
               for _ in range(80)]
    keys = [(alg, rng.randbytes(model.KEY_BYTES[alg])) for alg in ALGS for _ in range(4)]
    rng.shuffle(keys)
    states = []
    latencies = []

    async def engine():
        for alg, key in keys:
            inner, outer, cycles = await request_states(dut, rng, alg, key)
            states.append((inner, outer))
            latencies.append(cycles)

    side = cocotb.start_soon(engine())
    await run_jobs(dut, traffic, rng, arrival=0.8, result_ready=0.7, use_room=True)
    await side
    for (alg, key), (inner, outer) in zip(keys, states):
        want_inner, want_outer = model.hmac_states(alg, key)
        assert inner == want_inner, f"alg {alg}: inner {inner.hex()}, expected {want_inner.hex()}"
        assert outer == want_outer, f"alg {alg}: outer {outer.hex()}, expected {want_outer.hex()}"
    dut._log.info("%d key state pairs beside traffic, %d to %d cycles each", len(keys),
                  min(latencies), max(latencies))

    jobs = []
    for (alg, key), (inner, outer) in zip(keys, states):
        job = Job(rng, alg, rng.choice((HMAC_OUT, HMAC_IN)), rng.randbytes(rng.randint(0, 900)),
                  key=key)
        job.inner, job.outer = inner, outer
        jobs.append(job)
    await run_jobs(dut, jobs, rng)


@cocotb.test()
async def sa_add_states_idle_cluster(dut):
    """Back-to-back requests on an idle cluster, every algorithm, with the cycle count of each."""
    await start(dut)
    rng = random.Random(22)
    for alg in ALGS:
        for _ in range(3):
            key = rng.randbytes(model.KEY_BYTES[alg])
            inner, outer, cycles = await request_states(dut, rng, alg, key, result_ready=1.0)
            assert (inner, outer) == model.hmac_states(alg, key), f"alg {alg}: wrong states"
        dut._log.info("alg %d: %d cycles from request to states", alg, cycles)
        assert cycles < 400, f"alg {alg}: {cycles} cycles for two compressions"


@cocotb.test()
async def sa_add_with_every_other_context_open(dut):
    """31 packets hold every other context while sa_add runs. The inner state's result is ready
    before the outer context can open, so the requester must take it at once, or the packets'
    results queue behind it and no context is ever freed for the outer block."""
    await start(dut)
    rng = random.Random(23)
    traffic = [Job(rng, rng.choice(ALGS), HMAC_OUT, rng.randbytes(600), key=rng.randbytes(32),
                   chunking="full") for _ in range(31)]
    jobs = cocotb.start_soon(run_jobs(dut, traffic, rng, arrival=0.5))
    await ClockCycles(dut.clk, 80)
    alg = model.SHA256
    key = rng.randbytes(model.KEY_BYTES[alg])
    # The packets take about 2,400 cycles to finish and free a context
    inner, outer, cycles = await request_states(dut, rng, alg, key, result_ready=1.0,
                                                limit=20000)
    assert (inner, outer) == model.hmac_states(alg, key), "wrong states"
    await jobs
    dut._log.info("states after %d cycles with 31 contexts held by packets", cycles)
