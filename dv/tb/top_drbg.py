"""drbg jobs through the whole block, checked against the CTR_DRBG model."""

import random

import cocotb
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from common import clocks
from driver import Env, inner_packet, sa_fields
from model import layouts
from model.drbg import CtrDrbg
from model.header import H
from top_esp import add_sas, bring_up
from top_regs import check_idle_in_reset, first_access_after_reset

RINGS = (0, 1, 2, 3)
CHUNK_BLOCKS = 64
REFILL_BLOCKS = 8
# The random-word buffers of the PKA and the CBC IV path take one word each and then
# wait, so the DRBG's 16-word buffer is filled by two refills after each instantiate and
# never again
REFILLS_AFTER_INSTANTIATE = 2
LONG_STALL = 300_000


class Entropy:
    """Drives the entropy port from a byte stream, one byte per accepted transfer.

    While entropy_ready is low we sleep on its rising edge instead of the clock. On waking we
    draw the offers of the edges slept through, so a seed gives the same offers in the same
    cycles as a draw at every edge did. Valid then holds its last value over those edges,
    which the DRBG ignores because it samples only on valid and ready.
    """

    def __init__(self, dut, stream, seed, rate=0.9):
        self.dut = dut
        self.stream = stream
        self.rng = random.Random(seed)
        self.rate = rate
        self.taken = 0
        self.quiet = False
        self.violations = []
        cocotb.start_soon(self.run())

    def _draw(self):
        return self.taken < len(self.stream) and self.rng.random() < self.rate

    async def run(self):
        dut = self.dut
        while True:
            offer = self._draw()
            dut.entropy_valid.value = int(offer)
            dut.entropy_data.value = self.stream[self.taken] if offer else 0
            await RisingEdge(dut.clk)
            ready = int(dut.entropy_ready.value)
            if ready and self.quiet:
                self.violations.append(self.taken)
            if offer and ready:
                self.taken += 1
            if not ready:
                await self._sleep_while_not_ready()

    async def _sleep_while_not_ready(self):
        # The value read at an edge is the one the DUT sampled there, and a ready that rises
        # in this edge's own update still wakes us in this time step
        clock = self.dut.clk
        asleep_at = clocks.last_rise(clock)
        if asleep_at is None:
            return
        await RisingEdge(self.dut.entropy_ready)
        woken_at = clocks.last_rise(clock)
        if woken_at is None:
            return
        for _ in range((woken_at - asleep_at) // clocks.timing[clock][1]):
            self._draw()


def healthy_stream(rng, length):
    return bytearray(rng.randbytes(length))


def clone(drbg):
    twin = CtrDrbg(drbg.entropy, drbg.reseed_interval)
    twin.position, twin.key, twin.v, twin.counter = drbg.position, drbg.key, drbg.v, drbg.counter
    return twin


def job_output(drbg, byte_count):
    """One job's bytes: a generate call per chunk of up to 64 blocks."""
    blocks = (byte_count + 15) // 16
    out = b""
    while blocks:
        step = min(blocks, CHUNK_BLOCKS)
        out += drbg.generate(step)
        blocks -= step
    return out[:byte_count]


def replay_jobs(drbg, jobs, refills=0):
    """Find the order of the DRBG's generate calls, and check every byte against the model.

    jobs holds (name, bytes seen). Each job is generated in chunks of up to 64 blocks, and
    the DRBG may put its refills (8 blocks each, unseen) between any two calls. A refill
    waits at most one job chunk, so every refill falls within the first 2 * refills calls.
    A job starts where its first bytes follow the current state, longest candidates first,
    because a short job can match by chance on its few bytes but a long one cannot."""
    left = dict(jobs)
    order = []
    window = 2 * refills

    def step(state, current, offset, refills, calls):
        if current is None and not left:
            for _ in range(refills):
                state.generate(REFILL_BLOCKS)
            return state
        options = []
        if current is not None:
            options.append(("chunk", current))
        else:
            first = clone(state).generate(1)
            for name, seen in sorted(left.items(), key=lambda item: -len(item[1])):
                if seen[:16] == first[: len(seen[:16])]:
                    options.append(("start", name))
        if refills and calls < window:
            options.append(("refill", None))
        for kind, what in options:
            trial = clone(state)
            if kind == "refill":
                trial.generate(REFILL_BLOCKS)
                result = step(trial, current, offset, refills - 1, calls + 1)
                if result is not None:
                    return result
                continue
            name = what
            seen = left[name] if kind == "start" else jobs_by_name[name]
            start = 0 if kind == "start" else offset
            blocks = min(CHUNK_BLOCKS, (len(seen) - start + 15) // 16)
            out = trial.generate(blocks)[: len(seen) - start]
            if out != seen[start : start + len(out)]:
                continue
            if kind == "start":
                del left[name]
                order.append(name)
            end = start + len(out)
            result = step(trial, None if end == len(seen) else name, end, refills, calls + 1)
            if result is not None:
                return result
            if kind == "start":
                left[name] = seen
                order.pop()
        return None

    jobs_by_name = dict(jobs)
    final = step(clone(drbg), None, 0, refills, 0)
    assert final is not None, f"no order of generate calls reproduces the job outputs ({sorted(jobs_by_name)})"
    drbg.position, drbg.key, drbg.v, drbg.counter = final.position, final.key, final.v, final.counter
    return order


async def drbg_command(env, bits, extra=None):
    if extra is not None:
        assert len(extra) == 4 * H.DRBG_EXTRA_WORDS
        for word in range(H.DRBG_EXTRA_WORDS):
            await env.regs.write(H.REG_DRBG_EXTRA_BASE + 4 * word, int.from_bytes(extra[4 * word : 4 * word + 4], "little"))
        bits |= H.DRBG_CMD_EXTRA
    await env.regs.write(H.REG_DRBG_CMD, bits)
    await ClockCycles(env.dut.clk, 8)


async def drbg_idle(env, limit_cycles=200_000):
    """DRBG_STATUS once BUSY has read 0 twice in a row."""
    clear = 0
    for _ in range(limit_cycles // 32):
        status = await env.regs.read(H.REG_DRBG_STATUS)
        clear = clear + 1 if not status & H.DRBG_STATUS_BUSY else 0
        if clear == 2:
            return status
        await ClockCycles(env.dut.clk, 32)
    raise AssertionError(f"DRBG_STATUS.BUSY still set (0x{status:x})")


async def instantiate(env, source, drbg, personalization=b""):
    # Nothing draws entropy between commands, so the model starts where the port stopped
    drbg.position = source.taken
    await drbg_command(env, H.DRBG_CMD_INSTANTIATE, personalization or None)
    status = await drbg_idle(env)
    assert status == H.DRBG_STATUS_INSTANTIATED, f"DRBG_STATUS 0x{status:x} after instantiate"
    drbg.instantiate(personalization)
    drbg.refills = REFILLS_AFTER_INSTANTIATE
    env.model.drbg_usable = True


def post_drbg(env, ring, byte_count):
    dst, _ = env.reserve(byte_count, tag=f"drbg{env.epoch}")
    expected = env.post(ring, layouts.drbg_descriptor(H.OP_DRBG, env.next_cookie(), byte_count, dst))
    expected.note = f"drbg {byte_count} bytes on ring {ring}"
    return expected


def check_outputs(env, drbg, jobs):
    """Every successful job's bytes against the model, in the order the DRBG chose."""
    served = []
    for expected in jobs:
        assert expected.status == H.ST_SUCCESS, expected.note
        address, byte_count = expected.dst[0]
        served.append((f"ring {expected.ring} desc {expected.index} ({byte_count} B)", env.memory.read(address, byte_count)))
    order = replay_jobs(drbg, served, drbg.refills)
    drbg.refills = 0
    return order


def untouched(env, jobs):
    for expected in jobs:
        address, byte_count = expected.dst[0]
        assert env.memory.read(address, byte_count) == bytes(byte_count), f"{expected.note}: destination written"


async def doorbells(env, rings=RINGS):
    for number in rings:
        await env.doorbell(number)


async def error_capture(env):
    status = await env.regs.read(H.REG_ERR_STATUS)
    unit = (status & H.ERR_STATUS_UNIT_MASK) >> H.ERR_STATUS_UNIT_SHIFT
    code = (status & H.ERR_STATUS_CODE_MASK) >> H.ERR_STATUS_CODE_SHIFT
    return status & H.ERR_STATUS_VALID, unit, code


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def jobs_with_esp_traffic(dut):
    env = await bring_up(dut, seed=61, rings=RINGS)
    rng = env.rng
    source = Entropy(dut, healthy_stream(rng, 60_000), seed=61)

    interval = 5
    await env.regs.write(H.REG_DRBG_RESEED_INTERVAL, interval)
    assert await env.regs.read(H.REG_DRBG_RESEED_INTERVAL) == interval
    drbg = CtrDrbg(source.stream, interval)
    await instantiate(env, source, drbg, personalization=rng.randbytes(32))

    outbound = [sa_fields(rng, 700 + k) for k in range(2)]
    await add_sas(env, 0, outbound)

    # Several lengths around the beat, block and chunk sizes, on three rings, with ESP
    # jobs interleaved on ring 3 and alone on ring 0
    lengths = [1, 15, 16, 17, 31, 32, 33, 100, 1023, 1024, 1025, 2047, 4096, 12345, 65536, 3, 250]
    jobs = []
    for position, byte_count in enumerate(lengths):
        jobs.append(post_drbg(env, RINGS[1 + position % 3], byte_count))
        env.esp_out(0, outbound[position % 2].index, inner_packet(rng, rng.randrange(64, 1400)))
        if position % 3 == 2:
            env.esp_out(3, outbound[0].index, inner_packet(rng, rng.randrange(64, 600)))
    await doorbells(env)
    await env.wait_done(timeout_cycles=2_000_000, stall_cycles=LONG_STALL)

    order = check_outputs(env, drbg, jobs)
    dut._log.info("DRBG served %s", order)
    assert drbg.position == source.taken, f"model drew {drbg.position} samples, the port gave {source.taken}"
    assert source.taken > 1024 + 384 + 256, "no reseed at the programmed interval"
    env.finish()


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def health_failure_and_recovery(dut):
    env = await bring_up(dut, seed=62, rings=RINGS)
    rng = env.rng
    source = Entropy(dut, healthy_stream(rng, 30_000), seed=62)
    drbg = CtrDrbg(source.stream, H.DRBG_RESEED_INTERVAL_DEFAULT)
    await instantiate(env, source, drbg)
    outbound = sa_fields(rng, 710)
    await add_sas(env, 0, [outbound])

    # A stuck source fails the repetition count during the reseed
    stuck = source.taken + 40
    source.stream[stuck : stuck + 600] = bytes([0x3C]) * 600
    await drbg_command(env, H.DRBG_CMD_RESEED)
    status = await drbg_idle(env)
    assert status == H.DRBG_STATUS_HEALTH_FAILED, f"DRBG_STATUS 0x{status:x} after a stuck source"
    env.model.drbg_usable = False
    valid, unit, code = await error_capture(env)
    assert valid and unit == H.ERR_UNIT_DRBG and code == H.ST_FAULT_CHECK, (valid, unit, code)
    taken_at_failure = source.taken
    assert stuck + H.DRBG_RCT_CUTOFF_DEFAULT - 1 <= taken_at_failure <= stuck + 600

    # Jobs now fail at once and write nothing, while ESP jobs run on
    failed = [post_drbg(env, RINGS[1 + k % 3], byte_count) for k, byte_count in enumerate([16, 100, 4096, 65536])]
    for expected in failed:
        assert expected.status == H.ST_FAULT_CHECK
    for _ in range(6):
        env.esp_out(0, outbound.index, inner_packet(rng, rng.randrange(64, 1400)))
    await doorbells(env)
    await env.wait_done()
    untouched(env, failed)
    assert env.error_interrupts, "no error interrupt for the health failure"
    assert source.taken == taken_at_failure, "entropy taken after the health failure"

    # Reinstantiate from a healthy source clears the failure
    await env.regs.write(H.REG_ERR_STATUS, H.ERR_STATUS_VALID)
    source.stream[source.taken :] = healthy_stream(rng, len(source.stream) - source.taken)
    await instantiate(env, source, drbg, personalization=rng.randbytes(32))
    jobs = [post_drbg(env, RINGS[1 + k % 3], byte_count) for k, byte_count in enumerate([5, 64, 1025, 20000])]
    for _ in range(4):
        env.esp_out(0, outbound.index, inner_packet(rng, rng.randrange(64, 1400)))
    await doorbells(env)
    await env.wait_done(timeout_cycles=1_000_000, stall_cycles=LONG_STALL)
    check_outputs(env, drbg, jobs)
    assert not (await error_capture(env))[0], "error captured after recovery"

    # Zeroize drops the DRBG state with the keys
    await env.regs.write(H.REG_KEY_CMD, H.KEY_CMD_ZEROIZE)
    env.model.zeroize()
    status = await drbg_idle(env)
    assert status == 0, f"DRBG_STATUS 0x{status:x} after zeroize"
    refused = [post_drbg(env, 2, byte_count) for byte_count in (48, 777)]
    await env.doorbell(2)
    await env.wait_done()
    untouched(env, refused)
    env.finish()


async def quiet_reset_release(env, source, idle_cycles=300):
    """After a reset the held sample waits, because nothing draws entropy before an instantiate."""
    await ClockCycles(env.dut.clk, idle_cycles)
    status = await env.regs.read(H.REG_DRBG_STATUS)
    assert status == 0, f"DRBG_STATUS 0x{status:x} after reset"
    for offset, value in (
        (H.REG_DRBG_RCT_CUTOFF, H.DRBG_RCT_CUTOFF_DEFAULT),
        (H.REG_DRBG_APT_CUTOFF, H.DRBG_APT_CUTOFF_DEFAULT),
        (H.REG_DRBG_RESEED_INTERVAL, H.DRBG_RESEED_INTERVAL_DEFAULT),
    ):
        assert await env.regs.read(offset) == value, f"0x{offset:04x} not at its reset value"


async def run_one_job(env, source, drbg, ring, byte_count):
    await env.configure()
    for number in RINGS:
        await env.setup_ring(number)
    await instantiate(env, source, drbg)
    jobs = [post_drbg(env, ring, byte_count)]
    await env.doorbell(ring)
    await env.wait_done(stall_cycles=LONG_STALL)
    check_outputs(env, drbg, jobs)


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def entropy_port_resets(dut):
    env = Env(dut, seed=63)
    rng = env.rng
    await env.hold_inputs_in_reset()
    source = Entropy(dut, healthy_stream(rng, 40_000), seed=63, rate=1.0)
    drbg = CtrDrbg(source.stream, H.DRBG_RESEED_INTERVAL_DEFAULT)

    # rst_n from power-up, with a sample offered throughout
    source.quiet = True
    await check_idle_in_reset(dut, 8)
    await first_access_after_reset(env)
    await quiet_reset_release(env, source)
    assert source.taken == 0 and not source.violations, "entropy taken before an instantiate"
    env.start_collector()
    source.quiet = False
    await run_one_job(env, source, drbg, 1, 1000)

    # rst_n in the middle of an instantiate that is drawing samples
    await drbg_command(env, H.DRBG_CMD_INSTANTIATE)
    start = source.taken
    while source.taken < start + 500:
        await ClockCycles(dut.clk, 16)
    dut.rst_n.value = 0
    env.memory.hold_reset(True)
    await ReadOnly()
    source.quiet = True
    taken_in_reset = source.taken
    await check_idle_in_reset(dut, 6)
    env.memory.hold_reset(False)
    env.after_block_reset()
    await first_access_after_reset(env)
    await quiet_reset_release(env, source)
    assert source.taken == taken_in_reset and not source.violations, "entropy taken in or after rst_n"
    source.quiet = False
    await run_one_job(env, source, drbg, 2, 333)

    # Soft reset in the middle of an instantiate
    await drbg_command(env, H.DRBG_CMD_INSTANTIATE)
    start = source.taken
    while source.taken < start + 500:
        await ClockCycles(dut.clk, 16)
    await env.regs.write(H.REG_CTRL, H.CTRL_SOFT_RESET)
    # The core reset follows the register write through its synchronizer
    await ClockCycles(dut.clk, 4)
    source.quiet = True
    taken_in_reset = source.taken
    for _ in range(20_000):
        if not await env.regs.read(H.REG_STATUS) & H.STATUS_SOFT_RESET_BUSY:
            break
        await ClockCycles(dut.clk, 16)
    else:
        raise AssertionError("STATUS.SOFT_RESET_BUSY never cleared")
    env.after_block_reset()
    await quiet_reset_release(env, source)
    assert source.taken == taken_in_reset and not source.violations, "entropy taken in or after the soft reset"
    source.quiet = False
    await run_one_job(env, source, drbg, 3, 4097)
    env.finish()


# Health test failures in an instantiate's start-up samples
APT_WINDOW = 512
APT_CUTOFF = 17
APT_SPACING = 3
RCT_RUN_OFFSET = 300
HOLD_CYCLES = 6_000
STATUS_PERIOD = 250
# Samples are offered every cycle, so the start-up samples and the DRBG's reaction to a
# failure among them fit well inside this
FAILURE_WAIT = 20_000


def health_failure(stream, rct_cutoff, apt_cutoff):
    """Position of the first sample that fails either test of SP 800-90B section 4.4, with
    the first window starting at position 0, or None."""
    run = count = 0
    reference = None
    for position, value in enumerate(stream):
        run = run + 1 if position and value == stream[position - 1] else 1
        if position % APT_WINDOW == 0:
            reference, count = value, 0
        count += value == reference
        if run >= rct_cutoff or count >= apt_cutoff:
            return position
    return None


def passing_stream(rng, length, avoid):
    """Shuffled rounds of every byte value but avoid, no value following itself, so no window
    of 512 holds a value more than four times wherever it starts."""
    values = [value for value in range(256) if value != avoid]
    stream = bytearray()
    while len(stream) < length:
        rng.shuffle(values)
        if stream and values[0] == stream[-1]:
            values.reverse()
        stream += bytes(values)
    return stream[:length]


async def wait_not_busy(env, limit_cycles):
    """DRBG_STATUS once BUSY has read 0 twice in a row, or the last value read at the limit."""
    start = env.memory.cycle
    clear = 0
    while env.memory.cycle - start < limit_cycles:
        status = await env.regs.read(H.REG_DRBG_STATUS)
        clear = clear + 1 if not status & H.DRBG_STATUS_BUSY else 0
        if clear == 2:
            break
        await env.memory.wait_cycles(32)
    return status


async def failing_instantiate(env, source, label, failing):
    """Instantiate on samples that fail a health test at stream position failing, and return
    the problems with the state the failure leaves."""
    dut = env.dut
    problems = []
    interrupts = len(env.error_interrupts)
    first = source.taken
    await drbg_command(env, H.DRBG_CMD_INSTANTIATE)
    env.model.drbg_usable = False

    start = env.memory.cycle
    while source.taken <= failing and env.memory.cycle - start < FAILURE_WAIT:
        await env.memory.wait_cycles(16)
    if source.taken <= failing:
        return [f"{label}: the DRBG took {source.taken - first} samples and never reached the failing one"]
    status = await wait_not_busy(env, FAILURE_WAIT)
    taken = source.taken - first
    dut._log.info("%s: sample %d fails, DRBG_STATUS 0x%x with %d samples taken",
                  label, failing - first, status, taken)
    valid, unit, code = await error_capture(env)
    if not valid or unit != H.ERR_UNIT_DRBG or code != H.ST_FAULT_CHECK:
        problems.append(f"{label}: ERR_STATUS valid {valid} unit {unit} status {code}, "
                        f"expected DRBG fault-check failure")

    # The failed state holds, and a drbg job arriving in it is refused
    held_at = source.taken
    source.quiet = True
    refused = post_drbg(env, 1, 256)
    assert refused.status == H.ST_FAULT_CHECK
    await env.doorbell(1)
    seen = set()
    for _ in range(HOLD_CYCLES // STATUS_PERIOD):
        seen.add(await env.regs.read(H.REG_DRBG_STATUS))
        await env.memory.wait_cycles(STATUS_PERIOD)
    source.quiet = False
    await env.wait_done([1])

    if seen != {H.DRBG_STATUS_HEALTH_FAILED}:
        values = ", ".join(f"0x{value:x}" for value in sorted(seen))
        problems.append(f"{label}: DRBG_STATUS read {values} over {HOLD_CYCLES} cycles after the failure, "
                        f"expected 0x{H.DRBG_STATUS_HEALTH_FAILED:x}")
    if source.violations or source.taken != held_at:
        problems.append(f"{label}: entropy_ready high after the failure, "
                        f"{source.taken - held_at} more samples taken")
    if taken != failing - first + 1:
        problems.append(f"{label}: {taken} samples taken, the failing one was sample {failing - first}, "
                        f"which must be the last")
    if len(env.error_interrupts) - interrupts != 1:
        problems.append(f"{label}: {len(env.error_interrupts) - interrupts} error interrupts for one capture")
    address, byte_count = refused.dst[0]
    if env.memory.read(address, byte_count) != bytes(byte_count):
        problems.append(f"{label}: the refused drbg job wrote its destination")
    return problems


async def recover(env, source, drbg, rng):
    """A fresh instantiate on good samples clears the failure, and a drbg job follows the model."""
    await env.regs.write(H.REG_ERR_STATUS, H.ERR_STATUS_VALID | H.ERR_STATUS_OVERFLOW)
    await instantiate(env, source, drbg, personalization=rng.randbytes(32))
    jobs = [post_drbg(env, 1, 1500)]
    await env.doorbell(1)
    await env.wait_done([1], stall_cycles=LONG_STALL)
    check_outputs(env, drbg, jobs)
    assert drbg.position == source.taken, f"model drew {drbg.position} samples, the port gave {source.taken}"


@cocotb.test(timeout_time=12, timeout_unit="ms")
async def health_failure_in_startup(dut):
    env = await bring_up(dut, seed=64, rings=(0, 1))
    rng = env.rng
    problems = []

    # Every third sample from 0 to 48 carries one value, so with a cutoff of 17 the
    # adaptive-proportion test fails on sample 48. The other samples pass both tests
    # wherever a window starts, and never carry that value.
    stuck = rng.randrange(256)
    stream = passing_stream(rng, 40_000, avoid=stuck)
    copies = APT_CUTOFF * APT_SPACING
    stream[0:copies:APT_SPACING] = bytes([stuck]) * APT_CUTOFF
    failing = copies - APT_SPACING
    assert health_failure(stream, H.DRBG_RCT_CUTOFF_DEFAULT, APT_CUTOFF) == failing
    source = Entropy(dut, stream, seed=64, rate=1.0)
    drbg = CtrDrbg(source.stream, H.DRBG_RESEED_INTERVAL_DEFAULT)

    await env.regs.write(H.REG_DRBG_APT_CUTOFF, APT_CUTOFF)
    problems += await failing_instantiate(env, source, "adaptive proportion", failing)
    await recover(env, source, drbg, rng)

    # The default cutoffs again, and a run of 21 equal samples 300 into the start-up samples
    # of a second instantiate
    await env.regs.write(H.REG_DRBG_APT_CUTOFF, H.DRBG_APT_CUTOFF_DEFAULT)
    first = source.taken
    run = H.DRBG_RCT_CUTOFF_DEFAULT
    stream[first + RCT_RUN_OFFSET : first + RCT_RUN_OFFSET + run] = bytes([stuck]) * run
    failing = first + RCT_RUN_OFFSET + run - 1
    expected = health_failure(stream[first:], H.DRBG_RCT_CUTOFF_DEFAULT, H.DRBG_APT_CUTOFF_DEFAULT)
    assert expected == failing - first, expected
    problems += await failing_instantiate(env, source, "repetition count", failing)
    await recover(env, source, drbg, rng)

    problems += env.scoreboard.errors
    assert not problems, "\n".join(problems)
    env.finish()
