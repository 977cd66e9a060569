"""DRBG unit against the CTR_DRBG model: jobs, the random port, health tests and faults."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.simtime import get_sim_time
from cocotb.triggers import ClockCycles, FallingEdge, First, RisingEdge, Timer, ValueChange

from model.drbg import INSTANTIATE_SAMPLES, RESEED_SAMPLES, STARTUP_SAMPLES, CtrDrbg

CMD_INSTANTIATE = 0
CMD_RESEED = 1
CMD_UNINSTANTIATE = 2
ST_SUCCESS = 0
ST_BUS_ERROR = 7
ST_MALFORMED = 8
ST_FAULT_CHECK = 11
CHUNK_BLOCKS = 64
BEAT_BYTES = 32
CLOCK_NS = 2


def healthy_stream(rng, length):
    """Random bytes, which pass both tests at the default cutoffs with overwhelming odds."""
    return bytearray(rng.randbytes(length))


class Bench:
    def __init__(self, dut, seed, entropy, reseed_interval=1024, rct_cutoff=21, apt_cutoff=311,
                 wr_ready=0.8, entropy_rate=0.9):
        self.dut = dut
        self.rng = random.Random(seed)
        self.entropy = entropy
        self.taken = 0
        self.model = CtrDrbg(entropy, reseed_interval)
        self.reseed_interval = reseed_interval
        self.rct_cutoff = rct_cutoff
        self.apt_cutoff = apt_cutoff
        self.wr_ready = wr_ready
        self.entropy_rate = entropy_rate
        self.requests = []
        self.writes = {}
        self.write_order = []
        self.done = []
        self.rand_words = []
        self.rand_pull = 0.0
        self.resp_error = set()

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
        dut.rst_n.value = 0
        for name in ("entropy_valid", "entropy_data", "host_drbg_cmd_valid", "host_drbg_cmd",
                     "host_drbg_extra_valid", "host_drbg_extra", "host_drbg_zeroize",
                     "sched_drbg_job_valid", "sched_drbg_job", "sched_drbg_done_ready",
                     "dma_drbg_wr_cmd_ready", "dma_drbg_wr_data_ready", "dma_drbg_wr_resp_valid",
                     "dma_drbg_wr_resp", "rand_drbg_ready"):
            getattr(dut, name).value = 0
        dut.host_drbg_rct_cutoff.value = self.rct_cutoff
        dut.host_drbg_apt_cutoff.value = self.apt_cutoff
        dut.host_drbg_reseed_interval.value = self.reseed_interval
        await ClockCycles(dut.clk, 3)
        await FallingEdge(dut.clk)
        self.check_quiet_in_reset()
        dut.rst_n.value = 1
        for routine in (self.entropy_source, self.request_monitor, self.dma_writes,
                        self.done_sink, self.rand_sink):
            cocotb.start_soon(routine())

    def check_quiet_in_reset(self):
        dut = self.dut
        for name in ("entropy_ready", "drbg_sched_job_ready", "drbg_sched_done_valid",
                     "drbg_dma_wr_cmd_valid", "drbg_dma_wr_data_valid", "drbg_dma_wr_resp_ready",
                     "drbg_host_err_valid"):
            assert int(getattr(dut, name).value) == 0, f"{name} high in reset"

    async def entropy_source(self):
        dut = self.dut
        while True:
            offer = self.taken < len(self.entropy) and self.rng.random() < self.entropy_rate
            dut.entropy_valid.value = int(offer)
            dut.entropy_data.value = self.entropy[self.taken] if offer else 0
            await RisingEdge(dut.clk)
            if offer and int(dut.entropy_ready.value):
                self.taken += 1

    async def request_monitor(self):
        # The order of generate requests is the design's free choice; the values are the model's
        # The monitor draws nothing, so it sleeps while no request is offered
        dut = self.dut
        valid = dut.core_req_valid
        while True:
            await RisingEdge(dut.clk)
            if not int(valid.value):
                await ValueChange(valid)
                continue
            if int(dut.core_req_ready.value):
                request = int(dut.core_req.value)
                operation = request >> 14
                if operation == 2:
                    self.requests.append(("job" if int(dut.pick_job.value) else "rand",
                                          request & 0x1FFF))

    async def dma_writes(self):
        dut = self.dut
        current = None
        while True:
            dut.dma_drbg_wr_cmd_ready.value = int(current is None and self.rng.random() < self.wr_ready)
            dut.dma_drbg_wr_data_ready.value = int(current is not None and self.rng.random() < self.wr_ready)
            await RisingEdge(dut.clk)
            if current is None and int(dut.drbg_dma_wr_cmd_valid.value) and int(dut.dma_drbg_wr_cmd_ready.value):
                command = int(dut.drbg_dma_wr_cmd.value)
                job = command >> 108
                length = command & 0x1FFFF
                address = (command >> 34) & ((1 << 64) - 1)
                current = [job, address, length, bytearray()]
                continue
            if current is not None and int(dut.drbg_dma_wr_data_valid.value) and int(dut.dma_drbg_wr_data_ready.value):
                beat = int(dut.drbg_dma_wr_data.value)
                last = beat & 1
                count = (beat >> 1) & 0x3F
                data = (beat >> 7).to_bytes(BEAT_BYTES, "little")
                current[3] += data[:count]
                if last:
                    job, address, length, payload = current
                    assert len(payload) == length, f"job {job}: {len(payload)} bytes for {length}"
                    self.writes[job] = (address, bytes(payload))
                    self.write_order.append(job)
                    current = None
                    await self.respond(job)

    async def respond(self, job):
        dut = self.dut
        await ClockCycles(dut.clk, self.rng.randint(1, 20))
        dut.dma_drbg_wr_resp_valid.value = 1
        dut.dma_drbg_wr_resp.value = (job << 6) | int(job in self.resp_error)
        while True:
            await RisingEdge(dut.clk)
            if int(dut.drbg_dma_wr_resp_ready.value):
                break
        dut.dma_drbg_wr_resp_valid.value = 0

    async def done_sink(self):
        dut = self.dut
        while True:
            dut.sched_drbg_done_ready.value = int(self.rng.random() < 0.7)
            await RisingEdge(dut.clk)
            if int(dut.drbg_sched_done_valid.value) and int(dut.sched_drbg_done_ready.value):
                record = int(dut.drbg_sched_done.value)
                self.done.append({
                    "job": record >> 73,
                    "status": (record >> 65) & 0xFF,
                    "out_len": (record >> 32) & 0xFFFFFFFF,
                })

    async def rand_sink(self):
        dut = self.dut
        while True:
            pull = self.rng.random() < self.rand_pull
            dut.rand_drbg_ready.value = int(pull)
            await RisingEdge(dut.clk)
            if pull and int(dut.drbg_rand_valid.value):
                word = int(dut.drbg_rand_word.value)
                self.rand_words.append(((word >> 1).to_bytes(16, "big"), word & 1))

    async def command(self, code, extra=None):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.host_drbg_cmd_valid.value = 1
        dut.host_drbg_cmd.value = code
        dut.host_drbg_extra_valid.value = int(extra is not None)
        dut.host_drbg_extra.value = int.from_bytes(extra, "big") if extra is not None else 0
        await FallingEdge(dut.clk)
        dut.host_drbg_cmd_valid.value = 0
        dut.host_drbg_extra_valid.value = 0

    async def wait_idle(self, limit=200_000):
        # Sleeps while busy, which no other routine of the bench reads or draws on
        dut = self.dut
        busy = dut.drbg_host_busy
        deadline = get_sim_time("ns") + CLOCK_NS * limit
        while get_sim_time("ns") < deadline:
            await RisingEdge(dut.clk)
            if int(busy.value):
                await First(ValueChange(busy), Timer(deadline - get_sim_time("ns"), unit="ns"))
                continue
            await ClockCycles(dut.clk, 2)
            if not int(busy.value):
                return
        state = {name: int(getattr(dut, name).value) for name in
                 ("core_busy_q", "cmd_pending_q", "cmd_q", "startup_active", "job_state_q", "abort", "usable", "health_failed", "drop_command", "pick_command", "core_instantiated")}
        raise AssertionError(f"DRBG still busy: {state} taken {self.taken}")

    async def instantiate(self, personalization=None):
        await self.command(CMD_INSTANTIATE, personalization)
        await self.wait_idle()
        assert int(self.dut.drbg_host_instantiated.value) == 1, "not instantiated"
        self.model.instantiate(personalization or b"")

    async def job(self, job, byte_count, address=None, wait=True):
        dut = self.dut
        address = address if address is not None else 0x1000_0000 + job * 0x2_0000
        await FallingEdge(dut.clk)
        dut.sched_drbg_job.value = (job << 87) | (3 << 81) | (byte_count << 64) | address
        dut.sched_drbg_job_valid.value = 1
        while True:
            await RisingEdge(dut.clk)
            if int(dut.drbg_sched_job_ready.value):
                break
        await FallingEdge(dut.clk)
        dut.sched_drbg_job_valid.value = 0
        if wait:
            await self.wait_done(job)

    async def wait_done(self, job, limit=400_000):
        for _ in range(limit):
            if any(record["job"] == job for record in self.done):
                return next(record for record in self.done if record["job"] == job)
            await RisingEdge(self.dut.clk)
        raise AssertionError(f"job {job} never completed")

    def replay_requests(self):
        """Run the model through the generate requests in the order the design made them."""
        outputs = {"rand": b"", "job": b""}
        for target, blocks in self.requests:
            outputs[target] += self.model.generate(blocks)
        self.requests.clear()
        return outputs


async def expect_job(bench, job, byte_count):
    record = await bench.wait_done(job)
    assert record["status"] == ST_SUCCESS, f"job {job} status {record['status']}"
    assert record["out_len"] == byte_count
    return bench.writes[job][1]


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def reset_and_first_cycle(dut):
    bench = Bench(dut, 1, healthy_stream(random.Random(1), 4000))
    await bench.start()
    # A sample offered in the first cycle after reset waits: nothing is drawing entropy yet
    await FallingEdge(dut.clk)
    assert int(dut.entropy_ready.value) == 0
    assert int(dut.drbg_host_instantiated.value) == 0
    assert int(dut.drbg_rand_valid.value) == 1 and int(dut.drbg_rand_word.value) & 1, \
        "an uninstantiated DRBG must answer with fault words"
    await ClockCycles(dut.clk, 20)
    assert bench.taken == 0, "entropy drawn with no command"
    await bench.instantiate()
    assert bench.taken == STARTUP_SAMPLES + INSTANTIATE_SAMPLES
    # Reset in the middle of a job, then the port is quiet and the block restarts cleanly
    await bench.job(5, 3000, wait=False)
    await ClockCycles(dut.clk, 300)
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 2)
    await FallingEdge(dut.clk)
    bench.check_quiet_in_reset()
    dut.rst_n.value = 1
    await FallingEdge(dut.clk)
    assert int(dut.drbg_host_instantiated.value) == 0
    assert int(dut.entropy_ready.value) == 0


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def jobs_of_every_size(dut):
    bench = Bench(dut, 2, healthy_stream(random.Random(2), 4000))
    await bench.start()
    await bench.instantiate()
    sizes = [1, 15, 16, 17, 31, 32, 33, 48, 63, 64, 65, 100, 1000, 1023, 1024, 1025, 1500, 4096]
    for job, size in enumerate(sizes):
        await bench.job(job, size)
    for job, size in enumerate(sizes):
        await expect_job(bench, job, size)
    expected = bench.replay_requests()
    produced = b"".join(bench.writes[job][1] for job in range(len(sizes)))
    # Each job takes whole blocks and keeps the bytes it asked for
    position = 0
    stream = expected["job"]
    for job, size in enumerate(sizes):
        blocks = (size + 15) // 16
        assert bench.writes[job][1] == stream[position:position + size], f"job {job} bytes differ"
        position += blocks * 16
    assert position == len(stream)
    assert len(produced) == sum(sizes)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def personalization_reseed_and_interval(dut):
    bench = Bench(dut, 3, healthy_stream(random.Random(3), 6000), reseed_interval=2)
    await bench.start()
    personalization = random.Random(30).randbytes(32)
    await bench.instantiate(personalization)
    await bench.job(1, 2000)
    additional = random.Random(31).randbytes(32)
    await bench.command(CMD_RESEED, additional)
    await bench.wait_idle()
    # The command reseed lands after job 1's requests
    first = bench.replay_requests()
    bench.model.reseed(additional)
    await bench.job(2, 3000)
    second = bench.replay_requests()
    assert bench.writes[1][1] == first["job"][:2000]
    assert bench.writes[2][1] == second["job"][:3000]
    assert bench.taken == bench.model.position, "entropy drawn differs from the model's reseeds"
    assert bench.taken > STARTUP_SAMPLES + INSTANTIATE_SAMPLES + 2 * RESEED_SAMPLES


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def random_port_interleaved_with_jobs(dut):
    bench = Bench(dut, 4, healthy_stream(random.Random(4), 6000), reseed_interval=5)
    await bench.start()
    await bench.instantiate()
    bench.rand_pull = 0.3
    for job in range(6):
        await bench.job(job, 1500 + 512 * job, wait=False)
    for job in range(6):
        await bench.wait_done(job)
    bench.rand_pull = 0.0
    await bench.wait_idle()
    expected = bench.replay_requests()
    position = 0
    for job in range(6):
        size = 1500 + 512 * job
        assert bench.writes[job][1] == expected["job"][position:position + size], f"job {job}"
        position += (size + 15) // 16 * 16
    words = b"".join(word for word, fault in bench.rand_words)
    assert not any(fault for _, fault in bench.rand_words)
    assert len(bench.rand_words) > 50
    assert words == expected["rand"][:len(words)], "random words differ from the model"


async def failing_instantiate(bench, stream_fault):
    await bench.command(CMD_INSTANTIATE)
    await bench.wait_idle()
    return int(bench.dut.drbg_host_health_failed.value), int(bench.dut.drbg_host_instantiated.value)


def watch_errors(bench):
    """The sample count at each error report from now on."""
    errors = []

    async def watch():
        while True:
            await RisingEdge(bench.dut.clk)
            if int(bench.dut.drbg_host_err_valid.value):
                errors.append(bench.taken)

    cocotb.start_soon(watch())
    return errors


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def repetition_count_cutoff(dut):
    cutoff = 21
    rng = random.Random(5)
    stream = healthy_stream(rng, 4000)
    # A run one short of the cutoff passes
    run_start = 200
    stream[run_start:run_start + cutoff - 1] = bytes([0x5A]) * (cutoff - 1)
    stream[run_start + cutoff - 1] = 0xA5
    bench = Bench(dut, 5, stream)
    await bench.start()
    await bench.instantiate()
    assert int(dut.drbg_host_health_failed.value) == 0
    # A stuck source fails at exactly the cutoff
    stuck = bench.taken + 50
    bench.entropy[stuck:stuck + 400] = bytes([0x33]) * 400
    errors = watch_errors(bench)
    await bench.command(CMD_RESEED)
    await bench.wait_idle()
    assert int(dut.drbg_host_health_failed.value) == 1
    assert int(dut.drbg_host_instantiated.value) == 0
    assert bench.taken == stuck + cutoff, f"failed after {bench.taken - stuck} stuck samples"
    assert len(errors) == 1
    await bench.job(9, 64)
    record = await bench.wait_done(9)
    assert record["status"] == ST_FAULT_CHECK
    assert 9 not in bench.writes, "a faulted job wrote its destination"
    assert int(dut.drbg_rand_valid.value) and int(dut.drbg_rand_word.value) & 1
    # Instantiating again with a good source recovers
    resume = stuck + 400
    bench.taken = resume
    bench.model = CtrDrbg(bench.entropy[resume:], bench.reseed_interval)
    bench.requests.clear()
    await bench.instantiate()
    await bench.job(10, 100)
    await expect_job(bench, 10, 100)
    assert bench.writes[10][1] == bench.replay_requests()["job"][:100]


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def adaptive_proportion_cutoff(dut):
    cutoff = 311
    rng = random.Random(6)

    def biased_window(matches):
        # The reference first, then matches - 1 more copies spread with no long runs
        window = [0xC3]
        others = [value for value in range(256) if value != 0xC3]
        rest = [0xC3] * (matches - 1) + [rng.choice(others) for _ in range(512 - matches)]
        while True:
            rng.shuffle(rest)
            if max(run_length(window + rest)) < 21:
                break
        return bytes(window + rest)

    def run_length(samples):
        runs, count = [], 1
        for previous, current in zip(samples, samples[1:]):
            count = count + 1 if current == previous else 1
            runs.append(count)
        return runs

    stream = healthy_stream(rng, 8000)
    # Startup windows start at sample 0, so the second window is biased one short
    stream[512:1024] = biased_window(cutoff - 1)
    bench = Bench(dut, 6, stream)
    await bench.start()
    await bench.instantiate()
    assert int(dut.drbg_host_health_failed.value) == 0
    # The windows continue from the instantiate; bias the next window that starts
    window_start = ((bench.taken + 511) // 512) * 512
    assert window_start + 512 < 4000
    bench.entropy[window_start:window_start + 512] = biased_window(cutoff)
    while bench.taken < window_start + 512 and not int(dut.drbg_host_health_failed.value):
        await bench.command(CMD_RESEED)
        await bench.wait_idle()
    assert int(dut.drbg_host_health_failed.value) == 1, "biased window passed"
    assert window_start < bench.taken <= window_start + 512


# Cycles a failure must hold with no new instantiate
HOLD_CYCLES = 5000


def status(dut):
    """The DRBG_STATUS bits: instantiated, health test failed, busy."""
    return (int(dut.drbg_host_instantiated.value) | int(dut.drbg_host_health_failed.value) << 1
            | int(dut.drbg_host_busy.value) << 2)


async def startup_failure_holds(bench, failing_sample):
    """An instantiate whose start-up samples fail on failing_sample stops there and stays failed
    until software writes another instantiate, which then runs from the next sample."""
    dut = bench.dut
    errors = watch_errors(bench)
    await bench.command(CMD_INSTANTIATE)
    await bench.wait_idle()
    taken = failing_sample + 1
    assert (status(dut), bench.taken) == (0x2, taken), \
        f"DRBG_STATUS 0x{status(dut):x} after {bench.taken} samples"

    for _ in range(HOLD_CYCLES):
        await RisingEdge(dut.clk)
        assert int(dut.entropy_ready.value) == 0, f"entropy_ready high after {bench.taken} samples"
        assert status(dut) == 0x2, f"DRBG_STATUS 0x{status(dut):x} while failed"
    assert bench.taken == taken
    assert len(errors) == 1, f"failures reported at samples {errors}"

    bench.model = CtrDrbg(bench.entropy[taken:], bench.reseed_interval)
    bench.requests.clear()
    await bench.instantiate()
    assert status(dut) == 0x1
    assert bench.taken == taken + STARTUP_SAMPLES + INSTANTIATE_SAMPLES
    await bench.job(1, 100)
    await expect_job(bench, 1, 100)
    assert bench.writes[1][1] == bench.replay_requests()["job"][:100]


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def startup_adaptive_proportion_failure(dut):
    cutoff = 17
    rng = random.Random(12)
    stream = healthy_stream(rng, 4000)
    # Every third sample matches the first and no two neighbours match, so the 17th copy fails
    reference = 0xC3
    for index in range(3 * (cutoff - 1) + 1):
        if index % 3 == 0:
            stream[index] = reference
        else:
            stream[index] = rng.choice([value for value in range(256)
                                        if value not in (reference, stream[index - 1])])
    bench = Bench(dut, 12, stream, apt_cutoff=cutoff, entropy_rate=1.0)
    await bench.start()
    await startup_failure_holds(bench, 3 * (cutoff - 1))


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def startup_repetition_count_failure(dut):
    cutoff = 21
    rng = random.Random(13)
    stream = healthy_stream(rng, 4000)
    run_start = 300
    stream[run_start - 1] = 0x00
    stream[run_start:run_start + cutoff] = bytes([0x5A]) * cutoff
    bench = Bench(dut, 13, stream, entropy_rate=1.0)
    await bench.start()
    await startup_failure_holds(bench, run_start + cutoff - 1)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def failure_in_mid_job(dut):
    stream = healthy_stream(random.Random(7), 8000)
    bench = Bench(dut, 7, stream, reseed_interval=1)
    await bench.start()
    await bench.instantiate()
    # Every chunk reseeds; the third reseed meets a stuck source
    stuck = bench.taken + 2 * RESEED_SAMPLES + 10
    bench.entropy[stuck:stuck + 600] = bytes([0x77]) * 600
    await bench.job(3, 4096)
    record = await bench.wait_done(3)
    assert record["status"] == ST_FAULT_CHECK
    payload = bench.writes[3][1]
    # The request that met the failure produced nothing, and it was the last one made
    bench.requests.pop()
    good = bench.replay_requests()["job"]
    # Bytes before the failure are the model's output, the rest zeros
    assert len(good) % (CHUNK_BLOCKS * 16) == 0 and 0 < len(good) < 4096
    assert payload[:len(good)] == good
    assert payload[len(good):] == bytes(4096 - len(good))


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def uninstantiate_and_zeroize(dut):
    bench = Bench(dut, 8, healthy_stream(random.Random(8), 8000))
    await bench.start()
    await bench.instantiate()
    await bench.job(1, 60000, wait=False)
    await ClockCycles(dut.clk, 3000)
    await bench.command(CMD_UNINSTANTIATE)
    record = await bench.wait_done(1)
    assert record["status"] == ST_FAULT_CHECK
    assert int(dut.drbg_host_instantiated.value) == 0
    await bench.wait_idle()
    await bench.instantiate()
    bench.model.position = bench.taken - STARTUP_SAMPLES - INSTANTIATE_SAMPLES
    bench.model.instantiate()
    bench.requests.clear()
    await bench.job(2, 50000, wait=False)
    await ClockCycles(dut.clk, 3000)
    await FallingEdge(dut.clk)
    dut.host_drbg_zeroize.value = 1
    await FallingEdge(dut.clk)
    dut.host_drbg_zeroize.value = 0
    record = await bench.wait_done(2)
    assert record["status"] == ST_FAULT_CHECK
    assert int(dut.drbg_host_instantiated.value) == 0


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def bus_error_and_malformed(dut):
    bench = Bench(dut, 9, healthy_stream(random.Random(9), 4000))
    await bench.start()
    await bench.instantiate()
    bench.resp_error.add(4)
    await bench.job(4, 200)
    assert (await bench.wait_done(4))["status"] == ST_BUS_ERROR
    for job, size in ((5, 0), (6, 65537)):
        await bench.job(job, size)
        record = await bench.wait_done(job)
        assert record["status"] == ST_MALFORMED
        assert job not in bench.writes
    await bench.job(7, 77)
    await expect_job(bench, 7, 77)
    expected = bench.replay_requests()["job"]
    assert bench.writes[4][1] == expected[:200]
    assert bench.writes[7][1] == expected[208:208 + 77]


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def random_port_rate(dut):
    bench = Bench(dut, 10, healthy_stream(random.Random(10), 6000))
    await bench.start()
    await bench.instantiate()
    await ClockCycles(dut.clk, 500)
    bench.rand_words.clear()
    bench.rand_pull = 1.0
    cycles = 20000
    await ClockCycles(dut.clk, cycles)
    words = len(bench.rand_words)
    rate = words * 16 / cycles
    dut._log.info("random port: %d words in %d cycles, %.3f bytes per cycle", words, cycles, rate)
    # CBC IVs at the 25 Gb/s target take about 0.08 bytes per cycle at 480 MHz
    assert rate > 0.5, f"random port gives {rate:.3f} bytes per cycle"


# Cycles with entropy_ready high and no sample before the random port gives fault words
STARVE_CYCLES = 4095


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def random_port_on_stalled_entropy(dut):
    """The entropy port runs dry in a refill's reseed. The random port gives the buffered words,
    fault words once the DRBG has waited STARVE_CYCLES for a sample, with no health failure,
    and the model's words again when samples return."""
    stream = healthy_stream(random.Random(11), 6000)
    cut = STARTUP_SAMPLES + INSTANTIATE_SAMPLES + RESEED_SAMPLES
    spare = stream[cut:]
    del stream[cut:]
    bench = Bench(dut, 11, stream, reseed_interval=1)
    await bench.start()
    await bench.instantiate()
    await bench.wait_idle()
    assert bench.taken == cut
    bench.rand_pull = 1.0

    # wait from the refill's first cycle of entropy_ready to the first fault word
    waited = None
    for _ in range(3 * STARVE_CYCLES):
        await RisingEdge(dut.clk)
        if waited is not None:
            waited += 1
            assert int(dut.entropy_ready.value), "entropy_ready fell with no sample"
        elif int(dut.entropy_ready.value):
            waited = 0
        if int(dut.drbg_rand_valid.value) and int(dut.drbg_rand_word.value) & 1:
            break
    else:
        raise AssertionError("no fault word with the entropy port dry")
    assert waited == STARVE_CYCLES, f"first fault word {waited} cycles after the DRBG began to wait"
    good = sum(1 for _, fault in bench.rand_words if not fault)
    assert good > 0 and not any(fault for _, fault in bench.rand_words[:good]), "fault words before the buffer ran dry"
    await ClockCycles(dut.clk, 200)
    assert all(fault for _, fault in bench.rand_words[good:]), "a good word with the entropy port dry"
    assert all(word == bytes(16) for word, _ in bench.rand_words[good:]), "fault words carry data"
    state = (int(dut.drbg_host_instantiated.value), int(dut.drbg_host_health_failed.value), int(dut.drbg_host_busy.value))
    assert state == (1, 0, 1), f"instantiated, health failed, busy {state} while starved"

    # samples again: the reseed completes and the words go on from the buffer
    faults = len(bench.rand_words) - good
    stream.extend(spare)
    await ClockCycles(dut.clk, 3000)
    bench.rand_pull = 0.0
    await bench.wait_idle()
    words = bench.rand_words
    resumed = [word for word, fault in words[good + faults :] if not fault]
    assert len(resumed) > 8, f"{len(resumed)} good words after the port resumed, one refill or less"
    expected = bench.replay_requests()
    served = b"".join(word for word, fault in words if not fault)
    assert served == expected["rand"][: len(served)], "random words differ from the model"
    assert int(dut.drbg_host_health_failed.value) == 0
