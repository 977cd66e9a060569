"""Each reset alone in mid-traffic, written from the interface specification."""

import struct

import cocotb
from cocotb.clock import Clock
from cocotb.simtime import get_sim_time
from cocotb.triggers import ClockCycles, First, ReadOnly, RisingEdge, Timer, with_timeout

from common import clocks
from driver import CLOCK_NS, Env, Ring, inbound_packet, inner_packet, sa_fields
from model import layouts, replay
from model.drbg import CtrDrbg
from model.header import H
from regs import ring_reg
from top_drbg import Entropy, check_outputs, drbg_command, drbg_idle, healthy_stream, post_drbg
from top_ecc import arm
from top_esp import add_sas, bring_up
from top_regs import RESET_OUTPUTS, reset_values

RINGS = (0, 1, 2, 3, 4, 5)
OUTBOUND_RINGS = (1, 2, 3, 4)
INBOUND_RING = 5
JOBS_PER_RING = 16
PACKET_BYTES = 1400

# Ring that takes the doorbell in the first access after a reset, and the tail it is given.
# Its SIZE is still at reset then (4 entries), so the tail must fit in two index bits.
DOORBELL_RING = 2
DOORBELL_TAIL = 3

# The soft reset reaches the units through a synchronizer behind the register write, so a
# request already on its way may still start in these cycles
SOFT_RESET_GRACE = 16
HOLD_CYCLES = 3000
QUIET_CYCLES = 500


class RequestWatch:
    """Cycles at which a new AR or AW request starts on the memory port, and entropy transfers."""

    def __init__(self, env):
        self.env = env
        self.starts = {"ar": [], "aw": []}
        self.addresses = {"ar": [], "aw": []}
        self.entropy_ready = []
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.env.dut
        previous = {"ar": (False, False), "aw": (False, False)}
        watched = (dut.m_axi_arvalid, dut.m_axi_awvalid, dut.entropy_ready)
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            while True:
                cycle = self.env.memory.cycle
                busy = False
                for channel in previous:
                    valid = str(getattr(dut, f"m_axi_{channel}valid").value) == "1"
                    ready = str(getattr(dut, f"m_axi_{channel}ready").value) == "1"
                    was_valid, was_taken = previous[channel]
                    if valid and (not was_valid or was_taken):
                        self.starts[channel].append(cycle)
                        self.addresses[channel].append(int(getattr(dut, f"m_axi_{channel}addr").value))
                    previous[channel] = (valid, valid and ready)
                    busy = busy or valid
                if str(dut.entropy_ready.value) == "1":
                    self.entropy_ready.append(cycle)
                    busy = True
                if busy:
                    break

                # idle: nothing to record until one of the three rises
                await First(*(RisingEdge(signal) for signal in watched))
                if clocks.last_rise(dut.clk) != get_sim_time():
                    await RisingEdge(dut.clk)
                await ReadOnly()

    def requests_between(self, first, last):
        return [(channel, cycle) for channel, cycles in self.starts.items() for cycle in cycles if first <= cycle <= last]

    def writes_started_between(self, first, last):
        return [address for cycle, address in zip(self.starts["aw"], self.addresses["aw"]) if first <= cycle <= last]


def soft_reset_requests(env, watch, issued, cleared):
    """Requests that start once the soft reset holds the units. No read may start, and a write
    may start only if it stores no byte (a burst the front end completes with strobes low)."""
    first = issued + SOFT_RESET_GRACE
    reads = [cycle for channel, cycle in watch.requests_between(first, cleared) if channel == "ar"]
    bases = {address - address % 32 for address in watch.writes_started_between(first, cleared)}
    stored = [(cycle, hex(base), written) for cycle, base, written in env.memory.burst_log if cycle >= first and base in bases and written]
    assert not reads, f"reads started during the soft reset at cycles {reads[:4]}"
    assert not stored, f"write bursts started during the soft reset stored data: {stored[:4]}"
    return len(bases)


# traffic
class Traffic:
    """One outbound SA per outbound ring, an inbound SA on its own ring, and one SA left unused."""

    def __init__(self, env, first_index):
        rng = env.rng
        self.env = env
        self.outbound = {ring: sa_fields(rng, first_index + ring) for ring in OUTBOUND_RINGS}
        self.inbound = sa_fields(rng, first_index + 10, inbound=True, replay=True)
        self.spare = sa_fields(rng, first_index + 11)
        self.next_seq = 1
        self.jobs = []

    def every_sa(self):
        return list(self.outbound.values()) + [self.inbound, self.spare]

    async def post(self, jobs_per_ring):
        env = self.env
        for _ in range(jobs_per_ring):
            for ring, fields in self.outbound.items():
                self.jobs.append(env.esp_out(ring, fields.index, inner_packet(env.rng, PACKET_BYTES)))
            packet = inbound_packet(self.inbound, inner_packet(env.rng, 600), self.next_seq)
            self.jobs.append(env.esp_in(INBOUND_RING, self.inbound.index, packet))
            self.next_seq += 1
        for ring in RINGS:
            await env.doorbell(ring)


async def wait_records(env, rings, count, limit_cycles=200_000):
    """Wait until each of rings has delivered count records."""
    start = env.memory.cycle
    while any(env.scoreboard.completed[number] < count for number in rings):
        assert env.memory.cycle - start < limit_cycles, f"fewer than {count} records per ring in {limit_cycles} cycles"
        await ClockCycles(env.dut.clk, 32)


async def idle_in_reset(dut, cycles):
    """Every ready and valid output low, the entropy port's ready included."""
    for _ in range(cycles):
        await RisingEdge(dut.clk)
        await ReadOnly()
        busy = [name for name in RESET_OUTPUTS + ["entropy_ready"] if str(getattr(dut, name).value) != "0"]
        assert not busy, f"outputs not low in reset: {busy}"


async def accesses_from_first_cycle(env, write_offset, write_value, read_offset=H.REG_ID):
    """Release rst_n with a read and a write held on the register port from the first cycle.

    Returns the read value. Both must be taken on the third edge after the release."""
    dut = env.dut
    names = ("s_axil_arvalid", "s_axil_awvalid", "s_axil_wvalid", "s_axil_arready", "s_axil_awready", "s_axil_wready")
    first_high = {}

    async def watch():
        for edge in range(1, 16):
            await RisingEdge(dut.clk)
            await ReadOnly()
            for name in names:
                if name not in first_high and str(getattr(dut, name).value) == "1":
                    first_high[name] = edge

    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    watcher = cocotb.start_soon(watch())
    read = cocotb.start_soon(env.regs.read(read_offset))
    write = cocotb.start_soon(env.regs.write(write_offset, write_value))
    value = await with_timeout(read, 200, "ns")
    await with_timeout(write, 200, "ns")
    await watcher
    for channel in ("ar", "aw", "w"):
        valid, ready = first_high.get(f"s_axil_{channel}valid"), first_high.get(f"s_axil_{channel}ready")
        assert valid is not None and valid < 3, f"testbench did not hold {channel}valid before the third edge ({first_high})"
        assert ready == 3, f"s_axil_{channel}ready first high on edge {ready} after rst_n rose, expected 3"
    return value


async def block_reset_values(env, doorbell_ring=None, doorbell_tail=0):
    """Every global and ring register at its reset value, apart from a doorbell written since."""
    problems = await reset_values(env, rings=RINGS)
    if doorbell_ring is not None:
        prefix = f"ring {doorbell_ring} +0x{H.RING_TAIL:02x} = 0x{doorbell_tail:08x}"
        problems = [problem for problem in problems if not problem.startswith(prefix)]
        tail = await env.regs.read_ring(doorbell_ring, H.RING_TAIL)
        if tail != doorbell_tail:
            problems.append(f"ring {doorbell_ring} TAIL {tail} after the first-cycle doorbell of {doorbell_tail}")
    return problems


async def leave_state_behind(env, sa_index):
    """Registers away from their reset values, a fatal error captured and an injection armed."""
    await add_sas(env, 0, [sa_fields(env.rng, sa_index)])
    for offset, value in ((H.REG_SCRATCH, 0x5EED_1234), (H.REG_SCRUB_CFG, 1000 << H.SCRUB_CFG_INTERVAL_SHIFT | H.SCRUB_CFG_ENABLE),
                          (H.REG_WDOG_DMA, 5000), (H.REG_DRBG_RCT_CUTOFF, 40), (H.REG_DRBG_APT_CUTOFF, 400),
                          (H.REG_DRBG_RESEED_INTERVAL, 77)):
        await env.regs.write(offset, value)
    await arm(env, H.MEM_JOB_RESULT, 3, 40)
    job = env.esp_out(0, sa_index, inner_packet(env.rng, 200))
    job.status, job.out_len = H.ST_UNCORRECTABLE, 0
    await env.doorbell(0)
    await env.wait_done([0])
    assert await env.regs.read(H.REG_STATUS) & H.STATUS_FATAL, "no fatal error captured before the reset"
    # Memory 5 is not reached by this build, so the injection is still armed at the reset
    await arm(env, H.MEM_SA_TAGS, 1)


async def restart_after_block_reset(env, traffic, watch):
    """Bring the rings back with descriptors behind the early doorbell, then run new traffic.

    The SAs used before the reset had their host records marked open, so their fills poison
    them and their jobs complete with uncorrectable memory error until sa_add replaces them.
    The unused SA carries on from its table record."""
    rng = env.rng
    quiet_from = env.memory.cycle
    await ClockCycles(env.dut.clk, QUIET_CYCLES)
    early = watch.requests_between(quiet_from, env.memory.cycle)
    assert not early, f"memory requests while every ring is stopped: {early[:4]}"

    used = [fields for fields in traffic.every_sa() if fields is not traffic.spare]
    closed = [fields.index for fields in used if not layouts.sa_state(
        env.memory.read(env.model.sa_base + layouts.SA_BYTES * fields.index, layouts.SA_BYTES)).state_flags & H.SA_STATE_OPEN]
    assert not closed, f"SAs that changed state before the reset have no open mark in the table: {closed}"

    await env.configure()
    behind_doorbell = [
        env.esp_out(DOORBELL_RING, traffic.outbound[DOORBELL_RING].index, inner_packet(rng, 300)),
        env.esp_out(DOORBELL_RING, traffic.spare.index, inner_packet(rng, 300)),
        env.esp_in(DOORBELL_RING, traffic.inbound.index, inbound_packet(traffic.inbound, inner_packet(rng, 300), traffic.next_seq)),
    ]
    assert len(behind_doorbell) == DOORBELL_TAIL
    env.rings[DOORBELL_RING].doorbell_tail = env.rings[DOORBELL_RING].tail
    assert [job.status for job in behind_doorbell] == [H.ST_UNCORRECTABLE, H.ST_SUCCESS, H.ST_UNCORRECTABLE]
    for number in RINGS:
        await env.setup_ring(number)
    await env.wait_done([DOORBELL_RING])

    for fields in used:
        job = env.esp_out(1, fields.index, inner_packet(rng, 200)) if not fields.inbound else env.esp_in(
            1, fields.index, inbound_packet(fields, inner_packet(rng, 200), traffic.next_seq + 1))
        assert job.status == H.ST_UNCORRECTABLE
    await env.doorbell(1)
    await env.wait_done()

    replacements = {fields.index: sa_fields(rng, fields.index, inbound=fields.inbound, replay=fields.inbound) for fields in used}
    await add_sas(env, 0, list(replacements.values()))
    traffic.outbound = {ring: replacements[fields.index] for ring, fields in traffic.outbound.items()}
    traffic.inbound = replacements[traffic.inbound.index]
    traffic.next_seq = 1
    await traffic.post(4)
    for _ in range(4):
        env.esp_out(0, traffic.spare.index, inner_packet(rng, 500))
    await env.doorbell(0)
    await env.wait_done()
    failed = [(job.ring, job.index, job.status) for job in traffic.jobs[-4 * 5 :] if job.status != H.ST_SUCCESS]
    assert not failed, f"model expects failures after sa_add: {failed}"


# rst_n
async def rst_n_mid_traffic(dut, seed, first_index, short):
    """rst_n over traffic on six rings, for eight clock edges or for one edge only.

    The short pulse falls between two edges, and the outputs must already be low before the
    next edge, because the reset is asynchronous."""
    env = await bring_up(dut, seed=seed, rings=RINGS)
    watch = RequestWatch(env)
    traffic = Traffic(env, first_index)
    await add_sas(env, 0, traffic.every_sa())
    await leave_state_behind(env, traffic.spare.index + 1)
    await traffic.post(JOBS_PER_RING)
    await wait_records(env, OUTBOUND_RINGS + (INBOUND_RING,), 2)

    in_flight = [(await env.regs.read_ring(number, H.RING_STATUS) & H.RING_STATUS_INFLIGHT_MASK) >> H.RING_STATUS_INFLIGHT_SHIFT
                 for number in RINGS]
    assert sum(in_flight) > 4, f"too few jobs in flight for a mid-traffic reset: {in_flight}"

    await RisingEdge(dut.clk)
    await Timer(CLOCK_NS / 4, unit="ns")
    dut.rst_n.value = 0
    env.memory.hold_reset(True)
    if short:
        await Timer(CLOCK_NS / 4, unit="ns")
        await ReadOnly()
        busy = [name for name in RESET_OUTPUTS + ["entropy_ready"] if str(getattr(dut, name).value) != "0"]
        assert not busy, f"outputs still high between the fall of rst_n and the next edge: {busy}"
    else:
        await idle_in_reset(dut, 8)
    env.memory.hold_reset(False)
    dropped = env.after_block_reset()
    assert dropped > 0
    identifier = await accesses_from_first_cycle(env, ring_reg(DOORBELL_RING, H.RING_TAIL), DOORBELL_TAIL)
    assert identifier == H.BLOCK_ID, f"ID read 0x{identifier:08x} in the first access after rst_n"
    problems = await block_reset_values(env, DOORBELL_RING, DOORBELL_TAIL)

    await restart_after_block_reset(env, traffic, watch)
    env.finish()
    assert not problems, "\n".join(problems)


@cocotb.test(timeout_time=12, timeout_unit="ms")
async def rst_n_mid_traffic_rings(dut):
    await rst_n_mid_traffic(dut, 1101, 1100, short=False)


@cocotb.test(timeout_time=12, timeout_unit="ms")
async def rst_n_one_edge_mid_traffic(dut):
    await rst_n_mid_traffic(dut, 1107, 1600, short=True)


# soft reset
@cocotb.test(timeout_time=12, timeout_unit="ms")
async def soft_reset_mid_traffic_rings(dut):
    env = await bring_up(dut, seed=1102, rings=RINGS)
    watch = RequestWatch(env)
    traffic = Traffic(env, 1200)
    await add_sas(env, 0, traffic.every_sa())
    await leave_state_behind(env, traffic.spare.index + 1)

    # A data write whose B is held and a payload read whose R is held, both still owed when
    # the soft reset starts
    await traffic.post(JOBS_PER_RING)
    await wait_records(env, OUTBOUND_RINGS + (INBOUND_RING,), 1)
    writer = traffic.jobs[10 * 5]
    reader = traffic.jobs[11 * 5 + 2]
    write_dst = struct.unpack(layouts.ESP_FORMAT, writer.desc)[7]
    read_src = struct.unpack(layouts.ESP_FORMAT, reader.desc)[6]
    held_b = env.memory.hold_b(write_dst, write_dst + PACKET_BYTES, count=1)
    held_r = env.memory.hold_r(read_src + 256, read_src + 288, count=1)
    start = env.memory.cycle
    while held_b.first_hit_cycle is None or held_r.first_hit_cycle is None:
        assert env.memory.cycle - start < 100_000, "the held bursts were never issued"
        await ClockCycles(dut.clk, 32)

    # W ready is dropped on most cycles around the reset, so that accepted write bursts still
    # lack beats when it starts. The front end must finish each one with wlast in place.
    env.memory.set_ready_drop(0.9)
    await ClockCycles(dut.clk, 100)
    await env.regs.write(H.REG_CTRL, H.CTRL_SOFT_RESET)
    issued = env.memory.cycle
    await ClockCycles(dut.clk, 400)
    env.memory.set_ready_drop(0.10)
    for _ in range(HOLD_CYCLES // 64):
        status = await env.regs.read(H.REG_STATUS)
        assert status & H.STATUS_SOFT_RESET_BUSY, f"soft reset done with a read and a write response owed (STATUS 0x{status:x})"
        assert await env.regs.read(H.REG_CTRL) & H.CTRL_SOFT_RESET, "CTRL.SOFT_RESET reads 0 while the reset is busy"
        await ClockCycles(dut.clk, 64)
    assert held_b.sent_cycle is None and held_r.sent_cycle is None
    held_b.release()
    held_r.release()

    # The first access software can make after the reset is the one after the STATUS read
    # that shows it done
    for _ in range(20_000 // 8):
        status = await env.regs.read(H.REG_STATUS)
        if not status & H.STATUS_SOFT_RESET_BUSY:
            break
        await ClockCycles(dut.clk, 8)
    else:
        raise AssertionError("STATUS.SOFT_RESET_BUSY never cleared after the held responses were released")
    await env.regs.write_ring(DOORBELL_RING, H.RING_TAIL, DOORBELL_TAIL)
    cleared = env.memory.cycle
    env.after_block_reset()

    empty = soft_reset_requests(env, watch, issued, cleared)
    dut._log.info("%d write bursts with all strobes low started during the soft reset", empty)
    assert not [cycle for cycle in watch.entropy_ready if cycle > issued + SOFT_RESET_GRACE], "entropy_ready high in soft reset"
    assert env.memory.reads_in_flight == 0 and env.memory.writes_in_flight == 0, "responses still owed after the soft reset"
    settled = len(env.memory.write_log)
    problems = await block_reset_values(env, DOORBELL_RING, DOORBELL_TAIL)
    assert len(env.memory.write_log) == settled, f"writes after the soft reset: {env.memory.write_log[settled:settled + 3]}"

    await restart_after_block_reset(env, traffic, watch)
    env.finish()
    assert not problems, "\n".join(problems)


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def soft_reset_with_read_past_watchdog_limit(dut):
    """The soft reset clears the DMA watchdog, so a read held past the limit it had is still
    waited for, and nothing answers it in place of the memory."""
    env = await bring_up(dut, seed=1108, rings=(0, 1, 2))
    watch = RequestWatch(env)
    rng = env.rng
    used = sa_fields(rng, 1700)
    fresh = sa_fields(rng, 1701)
    await add_sas(env, 0, [used, fresh])
    jobs = [env.esp_out(1 + position % 2, used.index, inner_packet(rng, PACKET_BYTES)) for position in range(12)]
    source = struct.unpack(layouts.ESP_FORMAT, jobs[6].desc)[6]
    held = env.memory.hold_r(source + 256, source + 288, count=1)
    await env.doorbell(1)
    await env.doorbell(2)
    start = env.memory.cycle
    while held.first_hit_cycle is None:
        assert env.memory.cycle - start < 50_000, "the held read was never issued"
        await ClockCycles(dut.clk, 8)

    limit_ticks = 32
    await env.regs.write(H.REG_WDOG_DMA, limit_ticks)
    await env.regs.write(H.REG_CTRL, H.CTRL_SOFT_RESET)
    issued = env.memory.cycle
    while env.memory.cycle < held.first_hit_cycle + limit_ticks * H.WDOG_TICK_CYCLES + HOLD_CYCLES // 2:
        status = await env.regs.read(H.REG_STATUS)
        assert status & H.STATUS_SOFT_RESET_BUSY, "soft reset done with a read owed, past the old watchdog limit"
        await ClockCycles(dut.clk, 64)
    assert held.sent_cycle is None
    held.release()
    for _ in range(20_000 // 8):
        if not await env.regs.read(H.REG_STATUS) & H.STATUS_SOFT_RESET_BUSY:
            break
        await ClockCycles(dut.clk, 8)
    else:
        raise AssertionError("STATUS.SOFT_RESET_BUSY never cleared after the read was answered")
    cleared = env.memory.cycle
    env.after_block_reset()
    soft_reset_requests(env, watch, issued, cleared)
    assert env.memory.reads_in_flight == 0 and env.memory.writes_in_flight == 0
    problems = await reset_values(env, rings=(0, 1, 2))
    assert not problems, "\n".join(problems)

    await env.configure()
    for number in (0, 1, 2):
        await env.setup_ring(number)
    for position in range(6):
        env.esp_out(1 + position % 2, fresh.index, inner_packet(rng, 700))
    await env.doorbell(1)
    await env.doorbell(2)
    await env.wait_done()
    env.finish()


# ring stop and ring reset
def in_flight(status):
    return (status & H.RING_STATUS_INFLIGHT_MASK) >> H.RING_STATUS_INFLIGHT_SHIFT


def untouched(env, jobs):
    """Jobs never fetched write nothing."""
    written = [(job.ring, job.index) for job in jobs if any(env.memory.read(address, length) != bytes(length) for address, length in destination(job))]
    assert not written, f"output written by jobs that were never fetched: {written[:4]}"


def destination(job):
    fields = struct.unpack(layouts.ESP_FORMAT, job.desc)
    return [(fields[7], fields[8])]


async def keep_busy(env, traffic, rounds):
    """Traffic on every ring but the one under test while it is stopped and reset."""
    rng = env.rng
    for _ in range(rounds):
        for ring, fields in traffic.items():
            env.esp_out(ring, fields.index, inner_packet(rng, rng.choice((200, 700, 1400))))
            await env.doorbell(ring)
        await ClockCycles(env.dut.clk, 300)


@cocotb.test(timeout_time=14, timeout_unit="ms")
async def ring_stop_and_reset_mid_traffic(dut):
    target = 3
    env = await bring_up(dut, seed=1103, rings=RINGS)
    rng = env.rng
    # A low in-flight limit leaves descriptors unfetched behind the ones in the pipeline
    await env.regs.write_ring(target, H.RING_CFG, 1 << H.RING_CFG_WEIGHT_SHIFT | 8 << H.RING_CFG_LIMIT_SHIFT)
    others = {ring: sa_fields(rng, 1300 + ring) for ring in RINGS if ring != target}
    outbound = sa_fields(rng, 1310)
    inbound = sa_fields(rng, 1311, inbound=True, replay=True)
    await add_sas(env, 0, list(others.values()) + [outbound, inbound])
    ring = env.rings[target]
    sent = []

    def post_target(count):
        jobs = []
        for _ in range(count):
            jobs.append(env.esp_out(target, outbound.index, inner_packet(rng, PACKET_BYTES)))
            seq = len(sent) + 1
            packet = inbound_packet(inbound, inner_packet(rng, 500), seq)
            sent.append((seq, packet))
            jobs.append(env.esp_in(target, inbound.index, packet))
        return jobs

    # stop: the fetched jobs finish and write their records, the rest wait for start
    first = post_target(16)
    await env.doorbell(target)
    busy = cocotb.start_soon(keep_busy(env, others, 12))
    await ClockCycles(dut.clk, 900)
    await env.ring_command(target, H.RING_CMD_STOP)

    # The ring is stopped with jobs in flight, so its queue geometry ignores writes
    assert in_flight(await env.regs.read_ring(target, H.RING_STATUS)), "the test needs jobs in flight at the stop"
    await env.regs.write_ring(target, H.RING_SIZE, 5)
    await env.regs.write_ring(target, H.RING_CQ_BASE_LO, 0x40)
    geometry = await env.regs.read_ring(target, H.RING_SIZE), await env.regs.read_ring(target, H.RING_CQ_BASE_LO)
    assert geometry == (ring.size_log2, ring.cq_base & 0xFFFFFFFF), f"SIZE and CQ_BASE_LO written with jobs in flight: {geometry}"

    for _ in range(100_000 // 32):
        status = await env.regs.read_ring(target, H.RING_STATUS)
        if not in_flight(status):
            break
        await ClockCycles(dut.clk, 32)
    else:
        raise AssertionError(f"ring {target} jobs still in flight long after stop")
    head = await env.regs.read_ring(target, H.RING_HEAD)
    assert not status & H.RING_STATUS_STARTED, f"STATUS 0x{status:x} after stop"
    assert 0 < head < len(first), f"HEAD {head} after stop, the test needs a stop with jobs left"
    await ClockCycles(dut.clk, 3000)
    assert await env.regs.read_ring(target, H.RING_HEAD) == head, "fetch went on after stop"
    assert await env.regs.read_ring(target, H.RING_CQ_TAIL) == head, "CQ_TAIL differs from the fetched jobs after stop"
    await env.drain(ring)
    assert env.scoreboard.completed[target] == head
    untouched(env, first[head:])
    await env.ring_command(target, H.RING_CMD_START)
    await env.wait_done([target])
    await busy

    # reset: every fetched job completes once before the reset is done, nothing of the ring
    # is written after it, and the other rings go on throughout
    seq_before = env.model.sas[outbound.index].seq, env.model.sas[outbound.index].packet_count, env.model.sas[outbound.index].byte_count
    delivered_before = env.scoreboard.completed[target]
    second = post_target(20)
    await env.doorbell(target)
    busy = cocotb.start_soon(keep_busy(env, others, 14))
    await ClockCycles(dut.clk, 1000)
    ring.consume = False
    await ClockCycles(dut.clk, 200)
    status = await env.regs.read_ring(target, H.RING_STATUS)
    assert in_flight(status), "the test needs ring jobs in flight at the reset"
    others_before = sum(env.scoreboard.completed[number] for number in others)
    await env.ring_command(target, H.RING_CMD_RESET)
    await env.ring_command(target, H.RING_CMD_START)
    status = await env.wait_ring_reset(target, failure="ring reset never finished")
    await env.regs.write_ring(target, H.RING_TAIL, 4)
    cut = env.memory.cycle
    assert not status & H.RING_STATUS_STARTED, "start written during the reset was taken"
    values = {name: await env.regs.read_ring(target, offset) for name, offset in (
        ("HEAD", H.RING_HEAD), ("TAIL", H.RING_TAIL), ("CQ_HEAD", H.RING_CQ_HEAD), ("CQ_TAIL", H.RING_CQ_TAIL),
        ("ERROR", H.RING_ERROR), ("STATUS", H.RING_STATUS), ("SIZE", H.RING_SIZE), ("CQ_SIZE", H.RING_CQ_SIZE),
        ("CFG", H.RING_CFG), ("BASE_LO", H.RING_BASE_LO), ("CQ_BASE_LO", H.RING_CQ_BASE_LO))}
    wanted = {"HEAD": 0, "TAIL": 4, "CQ_HEAD": 0, "CQ_TAIL": 0, "ERROR": 0, "STATUS": 0, "SIZE": ring.size_log2,
              "CQ_SIZE": ring.cq_log2, "CFG": 1 << H.RING_CFG_WEIGHT_SHIFT | 8 << H.RING_CFG_LIMIT_SHIFT,
              "BASE_LO": ring.base & 0xFFFFFFFF, "CQ_BASE_LO": ring.cq_base & 0xFFFFFFFF}
    wrong = {name: hex(value) for name, value in values.items() if value != wanted[name]}
    assert not wrong, f"ring {target} registers after reset: {wrong}"
    assert sum(env.scoreboard.completed[number] for number in others) > others_before, "other rings stalled by the ring reset"

    await env.drain(ring, acknowledge=False)
    delivered = env.scoreboard.completed[target] - delivered_before
    assert 0 < delivered < len(second), f"{delivered} of {len(second)} jobs completed, the test needs a reset mid-traffic"
    env.scoreboard.forget(target)
    untouched(env, second[delivered:])

    # The fetched jobs used numbers and moved the window, the others never reached dispatch
    done = second[:delivered]
    sa = env.model.sas[outbound.index]
    sa.seq, sa.packet_count, sa.byte_count = seq_before
    for job in done:
        if job.opcode == H.OP_ESP_OUT:
            sa.seq += 1
            sa.packet_count += 1
            sa.byte_count += struct.unpack(layouts.ESP_FORMAT, job.desc)[5]
    accepted = [seq for (seq, _), job in zip(sent, [job for job in first + done if job.opcode == H.OP_ESP_IN])
                if job.status == H.ST_SUCCESS]
    inbound_sa = env.model.sas[inbound.index]
    window = replay.Window(0)
    for seq in accepted:
        window = window.accept(seq, len(dict(sent)[seq]))
    inbound_sa.replay = replay.SaReplay(inbound_sa.replay.rules, window)

    ring.clear_counters()
    env.memory.zero(ring.cq_base, ring.cq_entries * layouts.RECORD_BYTES)
    ring.consume = True
    await ClockCycles(dut.clk, 2000)
    late = [entry for entry in env.memory.write_log if entry[0] > cut and (
        ring.cq_base <= entry[1] < ring.cq_base + ring.cq_entries * layouts.RECORD_BYTES
        or any(address <= entry[1] < address + length for job in second for address, length in destination(job)))]
    assert not late, f"ring {target} writes after its reset was reported done: {late[:2]}"

    # After the doorbell of four, a replay of a committed packet, the first packet the reset
    # cancelled, and outbound jobs that carry on from the numbers used
    cancelled = [seq for seq, _ in sent if seq not in accepted]
    assert cancelled, "every inbound packet committed before the reset"
    after = [
        env.esp_in(target, inbound.index, dict(sent)[accepted[-1]]),
        env.esp_in(target, inbound.index, dict(sent)[cancelled[0]]),
        env.esp_out(target, outbound.index, inner_packet(rng, 800)),
        env.esp_out(target, outbound.index, inner_packet(rng, 800)),
    ]
    ring.doorbell_tail = ring.tail
    assert [job.status for job in after] == [H.ST_REPLAY_REJECT, H.ST_SUCCESS, H.ST_SUCCESS, H.ST_SUCCESS]
    assert all(job.exact_seq for job in after[2:])
    await env.ring_command(target, H.RING_CMD_START)
    await busy
    await env.wait_done()

    env.sa_flush(target, inbound.index)
    await env.doorbell(target)
    await env.wait_done()
    raw = env.memory.read(env.model.sa_base + layouts.SA_BYTES * inbound.index, layouts.SA_BYTES)
    problem = replay.record_matches(raw, inbound_sa.replay.window())
    assert problem is None, f"inbound window after the ring reset: {problem}"

    # reset while a record write of the ring waits for its response: the reset is not done
    # until that write and every later record of the ring's fetched jobs are acknowledged
    delivered_before = env.scoreboard.completed[target]
    seq_before = sa.seq, sa.packet_count, sa.byte_count
    third = [env.esp_out(target, outbound.index, inner_packet(rng, 600)) for _ in range(6)]
    hold = env.memory.hold_b(ring.cq_base, ring.cq_base + ring.cq_entries * layouts.RECORD_BYTES, count=1)
    await env.doorbell(target)
    start = env.memory.cycle
    while hold.first_hit_cycle is None:
        assert env.memory.cycle - start < 50_000, "no record write of the ring was issued"
        await ClockCycles(dut.clk, 16)
    ring.consume = False
    await env.ring_command(target, H.RING_CMD_RESET)
    for _ in range(HOLD_CYCLES // 64):
        status = await env.regs.read_ring(target, H.RING_STATUS)
        assert status & H.RING_STATUS_RESET_BUSY, "ring reset done with a record write unanswered"
        await ClockCycles(dut.clk, 64)
    hold.release()
    await env.wait_ring_reset(target, 100_000, "ring reset never finished after the record write was answered")
    cut = env.memory.cycle
    await env.drain(ring, acknowledge=False)
    delivered = env.scoreboard.completed[target] - delivered_before
    assert delivered > 0, "no job of the ring was fetched before its reset"
    env.scoreboard.forget(target)
    untouched(env, third[delivered:])
    sa.seq, sa.packet_count, sa.byte_count = seq_before[0] + delivered, seq_before[1] + delivered, seq_before[2] + 600 * delivered
    ring.clear_counters()
    env.memory.zero(ring.cq_base, ring.cq_entries * layouts.RECORD_BYTES)
    ring.consume = True
    await ClockCycles(dut.clk, 1000)
    late = [entry for entry in env.memory.write_log if entry[0] > cut and ring.cq_base <= entry[1] < ring.cq_base + 4096]
    assert not late, f"record written after the ring reset was reported done: {late[:2]}"
    after = [env.esp_out(target, outbound.index, inner_packet(rng, 300)) for _ in range(2)]
    assert all(job.exact_seq for job in after)
    await env.doorbell(target)
    await env.ring_command(target, H.RING_CMD_START)
    await env.wait_done()
    env.finish()


# entropy port
@cocotb.test(timeout_time=30, timeout_unit="ms")
async def entropy_port_first_cycle(dut):
    env = Env(dut, seed=1104)
    rng = env.rng
    await env.hold_inputs_in_reset()
    source = Entropy(dut, healthy_stream(rng, 20_000), seed=1104, rate=1.0)
    watch = RequestWatch(env)
    drbg = CtrDrbg(source.stream, H.DRBG_RESEED_INTERVAL_DEFAULT)

    # rst_n from power-up with a sample on the port throughout, and the instantiate written
    # from the first cycle after it. The held sample is the first one used.
    await idle_in_reset(dut, 8)
    assert source.taken == 0
    released = env.memory.cycle + 1
    await accesses_from_first_cycle(env, H.REG_DRBG_CMD, H.DRBG_CMD_INSTANTIATE, read_offset=H.REG_DRBG_STATUS)
    status = await drbg_idle(env)
    assert status == H.DRBG_STATUS_INSTANTIATED, f"DRBG_STATUS 0x{status:x} after the first-cycle instantiate"
    assert watch.entropy_ready, "the instantiate took no sample"
    assert watch.entropy_ready[0] >= released + 3, f"entropy_ready {watch.entropy_ready[0] - released} cycles after rst_n rose"
    drbg.position = 0
    drbg.instantiate()
    drbg.refills = 2
    env.model.drbg_usable = True
    await env.configure()
    for number in (0, 1):
        await env.setup_ring(number)
    env.start_collector()
    jobs = [post_drbg(env, 0, 100), post_drbg(env, 1, 2000)]
    await env.doorbell(0)
    await env.doorbell(1)
    await env.wait_done(stall_cycles=300_000)
    check_outputs(env, drbg, jobs)

    # Soft reset in the middle of a reseed drawing samples: the port takes nothing until the
    # instantiate written right after the reset, whose first sample is the one held
    await drbg_command(env, H.DRBG_CMD_RESEED)
    start = source.taken
    while source.taken < start + 100:
        await ClockCycles(dut.clk, 8)
    await env.regs.write(H.REG_CTRL, H.CTRL_SOFT_RESET)
    issued = env.memory.cycle
    for _ in range(20_000 // 8):
        if not await env.regs.read(H.REG_STATUS) & H.STATUS_SOFT_RESET_BUSY:
            break
        await ClockCycles(dut.clk, 8)
    else:
        raise AssertionError("STATUS.SOFT_RESET_BUSY never cleared")
    taken_in_reset = source.taken
    await env.regs.write(H.REG_DRBG_CMD, H.DRBG_CMD_INSTANTIATE)
    cleared = env.memory.cycle
    ready_in_reset = [cycle for cycle in watch.entropy_ready if issued + SOFT_RESET_GRACE < cycle < cleared - 2]
    assert not ready_in_reset, f"entropy_ready high in the soft reset at cycles {ready_in_reset[:4]}"
    env.after_block_reset()
    status = await drbg_idle(env)
    assert status == H.DRBG_STATUS_INSTANTIATED, f"DRBG_STATUS 0x{status:x} after the instantiate"
    drbg.position = taken_in_reset
    drbg.instantiate()
    drbg.refills = 2
    env.model.drbg_usable = True
    await env.configure()
    for number in (0, 1):
        await env.setup_ring(number)
    jobs = [post_drbg(env, 1, 700)]
    await env.doorbell(1)
    await env.wait_done(stall_cycles=300_000)
    check_outputs(env, drbg, jobs)
    assert drbg.position == source.taken, f"model drew {drbg.position} samples, the port gave {source.taken}"
    env.finish()


# power-up
@cocotb.test(timeout_time=6, timeout_unit="ms")
async def rst_n_from_power_up(dut):
    """rst_n low from time zero over a random initial state, with no edge on it before the clock."""
    env = Env(dut, seed=1105)
    dut.rst_n.value = 0
    dut.entropy_valid.value = 1
    dut.entropy_data.value = 0x5A
    dut.device_key.value = 0
    dut.device_key_valid.value = 0
    Clock(dut.clk, CLOCK_NS, unit="ns", impl="gpi").start()
    await RisingEdge(dut.clk)
    await idle_in_reset(dut, 8)
    identifier = await accesses_from_first_cycle(env, ring_reg(DOORBELL_RING, H.RING_TAIL), DOORBELL_TAIL)
    assert identifier == H.BLOCK_ID
    problems = await block_reset_values(env, DOORBELL_RING, DOORBELL_TAIL)
    assert not problems, "\n".join(problems)

    await env.configure()
    fields = sa_fields(env.rng, 1400)
    await env.setup_ring(0)
    env.start_collector()
    await add_sas(env, 0, [fields])
    ring = env.rings[DOORBELL_RING] = Ring(DOORBELL_RING, 8, 8)
    for _ in range(DOORBELL_TAIL):
        env.esp_out(DOORBELL_RING, fields.index, inner_packet(env.rng, 700))
    ring.doorbell_tail = ring.tail
    await env.setup_ring(DOORBELL_RING)
    await env.wait_done()
    env.finish()


# completion queue state across a ring reset
@cocotb.test(timeout_time=8, timeout_unit="ms")
async def ring_reset_clears_queue_state(dut):
    target = 3
    threshold = 4
    timer = 3000
    env = await bring_up(dut, seed=1106, rings=(0, 1))
    rng = env.rng
    ring = await env.setup_ring(target, size_log2=4, cq_log2=2, irq_threshold=threshold)
    fields = sa_fields(rng, 1500)

    # A ring that was never set up has nothing to wait for
    await env.ring_command(9, H.RING_CMD_RESET)
    await ClockCycles(dut.clk, 100)
    status = await env.regs.read_ring(9, H.RING_STATUS)
    assert status == 0, f"STATUS 0x{status:x} 100 cycles after the reset of an idle ring"

    await add_sas(env, 0, [fields])

    async def jobs(count):
        for _ in range(count):
            env.esp_out(target, fields.index, inner_packet(rng, 200))
            await env.doorbell(target)
        await env.wait_done()
        await ClockCycles(dut.clk, 300)

    async def reset_ring():
        await env.ring_reset(target)
        irq = await env.regs.read_ring(target, H.RING_IRQ_CFG), await env.regs.read_ring(target, H.RING_IRQ_TIMER)
        await env.ring_command(target, H.RING_CMD_START)
        return irq

    # Six records wrap the four-entry queue, so the phase is 0 and two records are counted
    # towards the next interrupt when the ring is reset. After it the phase starts at 1 again
    # and the count at 0.
    await jobs(6)
    assert len(ring.interrupts) == 1, f"{len(ring.interrupts)} interrupts for 6 records at a threshold of {threshold}"
    irq = await reset_ring()
    assert irq == (H.RING_IRQ_CFG_ENABLE | threshold, 0), f"IRQ_CFG and IRQ_TIMER 0x{irq[0]:x} 0x{irq[1]:x} after reset"
    await jobs(threshold - 1)
    assert len(ring.interrupts) == 1, "the record count before the ring reset was kept"
    await jobs(1)
    assert len(ring.interrupts) == 2, "no interrupt at the threshold after the ring reset"

    # A record whose timer is running when the ring is reset raises nothing
    await env.regs.write_ring(target, H.RING_IRQ_CFG, H.RING_IRQ_CFG_ENABLE | 32)
    await env.regs.write_ring(target, H.RING_IRQ_TIMER, timer)
    await jobs(1)
    await reset_ring()
    await ClockCycles(dut.clk, timer + 500)
    assert len(ring.interrupts) == 2, "the interrupt timer ran on across the ring reset"
    await jobs(1)
    await ClockCycles(dut.clk, timer + 500)
    assert len(ring.interrupts) == 3, "no timer interrupt after the ring reset"
    env.finish()


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def ring_reset_behind_a_held_fill(dut):
    """Ring reset while the ring's jobs wait for an SA fill whose record read is held. The reset
    waits for them, and a ring on a cached SA goes on meanwhile."""
    target = 3
    env = await bring_up(dut, seed=1109, rings=(0, 1, target))
    rng = env.rng
    cached = sa_fields(rng, 1800)
    missing = sa_fields(rng, 1801)
    await add_sas(env, 0, [cached])
    env.install_sa(missing)
    env.esp_out(1, cached.index, inner_packet(rng, 200))
    await env.doorbell(1)
    await env.wait_done()

    record = env.model.sa_base + layouts.SA_BYTES * missing.index
    held = env.memory.hold_r(record, record + layouts.SA_BYTES, count=1)
    waiting = [env.esp_out(target, missing.index, inner_packet(rng, 500)) for _ in range(4)]
    await env.doorbell(target)
    start = env.memory.cycle
    while held.first_hit_cycle is None:
        assert env.memory.cycle - start < 20_000, "the fill's record read was never issued"
        await ClockCycles(dut.clk, 16)
    ring = env.rings[target]
    ring.consume = False
    await env.ring_command(target, H.RING_CMD_RESET)
    busy = cocotb.start_soon(keep_busy(env, {1: cached}, 6))
    for _ in range(HOLD_CYCLES // 64):
        status = await env.regs.read_ring(target, H.RING_STATUS)
        assert status & H.RING_STATUS_RESET_BUSY, "ring reset done while its jobs wait for a fill"
        await ClockCycles(dut.clk, 64)
    await busy
    await env.wait_done([1])
    held.release()
    await env.wait_ring_reset(target, 50_000, "ring reset never finished after the fill went on")
    await env.drain(ring, acknowledge=False)
    assert env.scoreboard.completed[target] == len(waiting), "fetched jobs without a record before the reset was done"
    ring.clear_counters()
    env.memory.zero(ring.cq_base, ring.cq_entries * layouts.RECORD_BYTES)
    ring.consume = True
    await env.ring_command(target, H.RING_CMD_START)
    env.esp_out(target, missing.index, inner_packet(rng, 500))
    await env.doorbell(target)
    await env.wait_done()
    env.finish()


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def ring_reset_after_record_write_timeout(dut):
    """A record write whose response is held past the DMA watchdog limit halts its ring like a
    bus error. The ring keeps the first undelivered index, its reset drops the rest, and the
    other ring's records all arrive."""
    target = 2
    limit_ticks = 32
    env = await bring_up(dut, seed=1110, rings=(0, 1, target))
    rng = env.rng
    fields = {number: sa_fields(rng, 1900 + number) for number in (1, target)}
    await add_sas(env, 0, list(fields.values()))
    for number in (1, target):
        env.esp_out(number, fields[number].index, inner_packet(rng, 300))
        await env.doorbell(number)
    await env.wait_done()
    await env.regs.write(H.REG_WDOG_DMA, limit_ticks)
    await env.regs.write(H.REG_ERR_STATUS, H.ERR_STATUS_VALID | H.ERR_STATUS_OVERFLOW)

    ring = env.rings[target]
    delivered = env.scoreboard.completed[target]
    hold = env.memory.hold_b(ring.cq_base, ring.cq_base + ring.cq_entries * layouts.RECORD_BYTES, count=1)
    jobs = [env.esp_out(target, fields[target].index, inner_packet(rng, 400)) for _ in range(6)]
    await env.doorbell(target)
    busy = cocotb.start_soon(keep_busy(env, {1: fields[1]}, 10))
    for _ in range(40_000 // 64):
        if await env.regs.read_ring(target, H.RING_STATUS) & H.RING_STATUS_HALTED:
            break
        await ClockCycles(dut.clk, 64)
    else:
        raise AssertionError("the ring did not halt on its timed-out record write")
    halted_at = env.memory.cycle
    assert hold.first_hit_cycle is not None and halted_at - hold.first_hit_cycle >= (limit_ticks - 1) * H.WDOG_TICK_CYCLES, (
        f"ring halted {halted_at - hold.first_hit_cycle} cycles after its record write, limit {limit_ticks * H.WDOG_TICK_CYCLES}")
    hold.release()
    await busy
    await env.wait_done([1])
    await ClockCycles(dut.clk, 2000)

    # The records of the held write were written to memory, so the ring's own count of
    # delivered records is the one to compare
    error = await env.regs.read_ring(target, H.RING_ERROR)
    tail = await env.regs.read_ring(target, H.RING_CQ_TAIL)
    first_lost = error >> H.RING_ERROR_INDEX_SHIFT
    assert error & H.RING_ERROR_VALID, f"ERROR 0x{error:x} on the halted ring"
    assert first_lost == tail == delivered, f"ERROR index {first_lost}, CQ_TAIL {tail}, records before the hold {delivered}"
    status = await env.regs.read(H.REG_ERR_STATUS)
    unit = (status & H.ERR_STATUS_UNIT_MASK) >> H.ERR_STATUS_UNIT_SHIFT
    code = (status & H.ERR_STATUS_CODE_MASK) >> H.ERR_STATUS_CODE_SHIFT
    assert status & H.ERR_STATUS_VALID and unit == H.UNIT_SCHED and code == H.ST_BUS_ERROR, f"ERR_STATUS 0x{status:x}"
    address = await env.regs.read(H.REG_ERR_ADDR_HI) << 32 | await env.regs.read(H.REG_ERR_ADDR_LO)
    assert address == ring.cq_base + layouts.RECORD_BYTES * (delivered % ring.cq_entries), f"ERR_ADDR 0x{address:x}"

    ring.consume = False
    await env.ring_reset(target)
    env.scoreboard.forget(target)
    env.model.sa_inexact(fields[target].index)
    untouched_after = env.memory.cycle
    assert await env.regs.read_ring(target, H.RING_ERROR) == 0
    assert not await env.regs.read_ring(target, H.RING_STATUS) & H.RING_STATUS_HALTED
    ring.consume = True
    await env.ring_command(target, H.RING_CMD_START)
    for _ in range(4):
        env.esp_out(target, fields[target].index, inner_packet(rng, 400))
    await env.doorbell(target)
    await env.wait_done()
    late = [entry for entry in env.memory.write_log if entry[0] > untouched_after
            and any(address <= entry[1] < address + length for job in jobs for address, length in destination(job))]
    assert not late, f"writes of the dropped jobs after the ring reset: {late[:2]}"
    env.finish()
