"""arr_host tests: registers, resets, fetch, arbitration, flow control, interrupts and errors."""

import os

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

from host_env import REGS, HostEnv, RingModel, reg, ring_reg

NUM_RINGS = 64
NUM_JOBS = 256
ALL_ONES = 0xFFFFFFFF

UNIT_HOST = 0
UNIT_SCHED = 1
UNIT_DMA = 2
ST_BUS_ERROR = 7
ST_TIMEOUT = 9

GLOBAL_RESET = {
    "ID": REGS["ARR_BLOCK_ID"],
    "CONFIG": 0x3 | (NUM_RINGS << 8) | (NUM_JOBS << 16),
    "CTRL": 0, "STATUS": 0, "SA_BASE_LO": 0, "SA_BASE_HI": 0, "KEY_CMD": 0,
    "KEY_STATUS": 0, "ERR_STATUS": 0, "ERR_INFO": 0, "ERR_ADDR_LO": 0, "ERR_ADDR_HI": 0,
    "ERR_IRQ_ADDR_LO": 0, "ERR_IRQ_ADDR_HI": 0, "ERR_IRQ_DATA": 0, "SA_IRQ_ADDR_LO": 0,
    "SA_IRQ_ADDR_HI": 0, "SA_IRQ_DATA": 0, "SCRATCH": 0,
}

# Writable bits of each read-write register
GLOBAL_WRITABLE = {
    "SA_BASE_LO": 0xFFFFFE00, "SA_BASE_HI": ALL_ONES, "ERR_IRQ_ADDR_LO": ALL_ONES,
    "ERR_IRQ_ADDR_HI": ALL_ONES, "ERR_IRQ_DATA": ALL_ONES, "SA_IRQ_ADDR_LO": ALL_ONES,
    "SA_IRQ_ADDR_HI": ALL_ONES, "SA_IRQ_DATA": 0xFFFF0000, "SCRATCH": ALL_ONES,
}
GLOBAL_READ_ONLY = ["ID", "CONFIG", "KEY_STATUS", "ERR_INFO", "ERR_ADDR_LO", "ERR_ADDR_HI"]

RING_NAMES = ["BASE_LO", "BASE_HI", "SIZE", "HEAD", "TAIL", "CQ_BASE_LO", "CQ_BASE_HI",
              "CQ_SIZE", "CQ_HEAD", "CQ_TAIL", "CMD", "STATUS", "CFG", "IRQ_ADDR_LO",
              "IRQ_ADDR_HI", "IRQ_DATA", "IRQ_CFG", "IRQ_TIMER", "ERROR"]
RING_RESET = {name: 0 for name in RING_NAMES}
RING_RESET["CFG"] = 32 << 16
RING_RESET["IRQ_CFG"] = 32
RING_WRITABLE = {
    "BASE_LO": 0xFFFFFFC0, "BASE_HI": ALL_ONES, "SIZE": 0x1F, "CQ_BASE_LO": 0xFFFFFFC0,
    "CQ_BASE_HI": ALL_ONES, "CQ_SIZE": 0x1F, "CFG": 0x01FF00FF, "IRQ_ADDR_LO": ALL_ONES,
    "IRQ_ADDR_HI": ALL_ONES, "IRQ_DATA": ALL_ONES, "IRQ_CFG": 0x800000FF, "IRQ_TIMER": ALL_ONES,
}
RING_READ_ONLY = ["HEAD", "CQ_TAIL", "STATUS", "ERROR"]

STARTED = REGS["ARR_RING_STATUS_STARTED"]
RESET_BUSY = REGS["ARR_RING_STATUS_RESET_BUSY"]
HALTED = REGS["ARR_RING_STATUS_HALTED"]
CMD_START = REGS["ARR_RING_CMD_START"]
CMD_STOP = REGS["ARR_RING_CMD_STOP"]
CMD_RESET = REGS["ARR_RING_CMD_RESET"]


def in_flight_field(status):
    return (status >> 16) & 0x1FF


async def check_reset_values(env, rings):
    for name, value in GLOBAL_RESET.items():
        got = await env.read(reg(name))
        assert got == value, f"{name} reset {got:#x}, expected {value:#x}"
    for ring in rings:
        for name, value in RING_RESET.items():
            got = await env.read(ring_reg(ring, name))
            assert got == value, f"ring {ring} {name} reset {got:#x}, expected {value:#x}"


@cocotb.test()
async def register_reset_and_access(dut):
    """Reset values and read/write of every register, strobes, unmapped space."""
    env = HostEnv(dut, seed=1)
    await env.start()
    await check_reset_values(env, range(NUM_RINGS))

    for name, writable in GLOBAL_WRITABLE.items():
        for value in (ALL_ONES, 0x5A5A5A5A, env.rng.getrandbits(32)):
            await env.write(reg(name), value)
            got = await env.read(reg(name))
            assert got == value & writable, f"{name} wrote {value:#x} read {got:#x}"
    for name in GLOBAL_READ_ONLY:
        await env.write(reg(name), ALL_ONES)
        got = await env.read(reg(name))
        assert got == GLOBAL_RESET[name], f"read-only {name} changed to {got:#x}"

    # Byte strobes merge with the old value
    await env.write(reg("SCRATCH"), 0x11223344)
    await env.write(reg("SCRATCH"), 0xAABBCCDD, strb=0b0101)
    assert await env.read(reg("SCRATCH")) == 0x11BB33DD

    for ring in range(NUM_RINGS):
        values = {}
        for name, writable in RING_WRITABLE.items():
            value = env.rng.getrandbits(32)
            await env.write(ring_reg(ring, name), value)
            values[name] = value & writable
        for name, value in values.items():
            got = await env.read(ring_reg(ring, name))
            assert got == value, f"ring {ring} {name} read {got:#x}, expected {value:#x}"
        for name in RING_READ_ONLY:
            await env.write(ring_reg(ring, name), ALL_ONES)
            assert await env.read(ring_reg(ring, name)) == 0, f"ring {ring} {name} written"

    # Ring geometry is locked while the ring is started
    size = await env.read(ring_reg(0, "SIZE"))
    base = await env.read(ring_reg(0, "BASE_LO"))
    await env.write(ring_reg(0, "CMD"), CMD_START)
    await env.write(ring_reg(0, "SIZE"), size ^ 1)
    await env.write(ring_reg(0, "BASE_LO"), base ^ 0x40)
    await env.write(ring_reg(0, "CQ_SIZE"), 9)
    assert await env.read(ring_reg(0, "SIZE")) == size, "SIZE written while started"
    assert await env.read(ring_reg(0, "BASE_LO")) == base, "BASE written while started"
    await env.write(ring_reg(0, "CMD"), CMD_STOP)
    await env.write(ring_reg(0, "SIZE"), size ^ 1)
    assert await env.read(ring_reg(0, "SIZE")) == size ^ 1, "SIZE not writable when stopped"

    # Indices wrap at the ring and queue sizes
    await env.write(ring_reg(4, "SIZE"), 4)
    await env.write(ring_reg(4, "CQ_SIZE"), 3)
    await env.write(ring_reg(4, "TAIL"), 0x1237)
    assert await env.read(ring_reg(4, "TAIL")) == 0x7
    await env.write(ring_reg(4, "CQ_HEAD"), 0x00FF)
    assert await env.read(ring_reg(4, "CQ_HEAD")) == 0x7

    for addr in (0x0050, 0x0FFC, 0x1000, 0x2000 + 0x4C, 0x2000 + 0x7C, 0x4000, 0xFFFC):
        await env.write(addr, ALL_ONES)
        assert await env.read(addr) == 0, f"unmapped {addr:#x} reads non-zero"


@cocotb.test()
async def register_access_first_cycle_after_reset(dut):
    """A request held from the first cycle after rst_n rises completes normally."""
    env = HostEnv(dut, seed=2)
    await env.start()
    await env.write(reg("SCRATCH"), 0x12345678)

    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 4)
    await FallingEdge(dut.clk)
    dut.s_axil_araddr.value = reg("ID")
    dut.s_axil_arvalid.value = 1
    dut.s_axil_rready.value = 1
    dut.s_axil_awaddr.value = reg("SCRATCH")
    dut.s_axil_awvalid.value = 1
    dut.s_axil_wdata.value = 0xCAFEF00D
    dut.s_axil_wstrb.value = 0xF
    dut.s_axil_wvalid.value = 1
    dut.s_axil_bready.value = 1
    dut.rst_n.value = 1

    # The ready outputs rise on the third rising edge after rst_n rises
    edges = 0
    while True:
        await RisingEdge(dut.clk)
        await ReadOnly()
        edges += 1
        if int(dut.s_axil_arready.value):
            break
        assert edges < 10, "arready never rose"
    assert edges == 3, f"arready rose on edge {edges}"
    assert int(dut.s_axil_awready.value) and int(dut.s_axil_wready.value)

    # Held through the next edge, which takes both requests
    await FallingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.s_axil_arvalid.value = 0
    dut.s_axil_awvalid.value = 0
    dut.s_axil_wvalid.value = 0
    got_read = got_write = False
    for _ in range(60):
        await FallingEdge(dut.clk)
        if int(dut.s_axil_rvalid.value) and not got_read:
            assert int(dut.s_axil_rdata.value) == REGS["ARR_BLOCK_ID"]
            got_read = True
        if int(dut.s_axil_bvalid.value):
            got_write = True
    assert got_read and got_write, "first-cycle accesses did not complete"
    assert await env.read(reg("SCRATCH")) == 0xCAFEF00D


@cocotb.test()
async def soft_reset_sequence(dut):
    """Soft reset in mid-traffic: busy until the DMA drains, registers back to reset."""
    env = HostEnv(dut, seed=3)
    await env.start()
    await env.write(reg("SCRATCH"), 0x1234)
    await env.write(reg("SA_BASE_LO"), 0x4000_0000)
    for ring in (3, 4):
        await env.setup_ring(ring, size_log2=5, weight=2)
        await env.post(ring, 20)
    env.retire_hold = {3}
    await ClockCycles(dut.clk, 80)
    assert env.deliveries, "no traffic before the soft reset"

    dut.dma_host_idle.value = 0
    await env.write(reg("CTRL"), 1)
    assert int(dut.host_core_reset.value) == 1
    status = await env.read(reg("STATUS"))
    assert status & 1, "SOFT_RESET_BUSY not set"
    assert await env.read(reg("CTRL")) & 1
    assert await env.read(reg("SCRATCH")) == 0, "core register readable in soft reset"
    await env.write(reg("SCRATCH"), 0x9999)

    # Drop what the models held for the core
    env.rd_beats.clear()
    env.rd_driving = None
    env.retire_lists.clear()
    env.rings.clear()

    await ClockCycles(dut.clk, 60)
    assert int(dut.host_core_reset.value) == 1, "core reset released before the DMA was idle"
    assert (await env.read(reg("STATUS"))) & 1
    dut.dma_host_idle.value = 1
    for _ in range(40):
        status = await env.read(reg("STATUS"))
        if not status & 1:
            break
    assert not status & 1, "soft reset never finished"
    assert int(dut.host_core_reset.value) == 0

    # First access after the soft reset ends, then full reset values
    await env.write(reg("SCRATCH"), 0xBEEF)
    assert await env.read(reg("SCRATCH")) == 0xBEEF
    await env.write(reg("SCRATCH"), 0)
    await check_reset_values(env, (0, 3, 4, 63))

    await env.setup_ring(3, size_log2=5)
    await env.post(3, 10)
    env.retire_hold = set()
    await env.wait_until(lambda: env.ring_done(3), 3000, "traffic after soft reset")


@cocotb.test()
async def block_reset_in_traffic(dut):
    """rst_n in mid-traffic: every port idle in reset, reset values and clean traffic after."""
    env = HostEnv(dut, seed=14)
    await env.start()
    for ring in (20, 21):
        await env.setup_ring(ring, size_log2=5, weight=3)
        await env.post(ring, 25)
    await env.write(reg("SCRATCH"), 0x600D)
    await ClockCycles(dut.clk, 60)
    assert env.deliveries and env.rd_cmds, "no traffic before the reset"

    env.rd_beats.clear()
    env.rd_driving = None
    env.retire_lists.clear()
    env.rings.clear()
    await env.reset()
    await check_reset_values(env, (0, 20, 21, 63))

    await env.setup_ring(20, size_log2=5, weight=3)
    await env.post(20, 9)
    await env.wait_until(lambda: env.ring_done(20), 3000, "traffic after reset")


@cocotb.test()
async def fetch_order_across_wrap(dut):
    """Exactly the posted descriptors, in ring order, across wraps, in bursts of at most 4."""
    env = HostEnv(dut, seed=4)
    await env.start()
    sizes = {0: (2, 2), 1: (3, 2), 2: (4, 3), 3: (3, 4)}
    for ring, (size_log2, cq_log2) in sizes.items():
        await env.setup_ring(ring, size_log2=size_log2, cq_size_log2=cq_log2, weight=4)
    targets = {ring: 120 for ring in sizes}
    posted = {ring: 0 for ring in sizes}
    for _ in range(4000):
        for ring, model in env.rings.items():
            room = model.entries - 1 - len(model.expected) - (model.issued - model.delivered)
            room = min(room, targets[ring] - posted[ring])
            if room > 0 and env.rng.random() < 0.3:
                count = env.rng.randint(1, room)
                posted[ring] += count
                await env.post(ring, count)
            if model.cq_written != model.cq_consumed and env.rng.random() < 0.3:
                await env.consume_cq(ring)
        if all(posted[r] == targets[r] and env.ring_done(r) for r in sizes):
            break
        await ClockCycles(dut.clk, 5)
    for ring, model in env.rings.items():
        assert model.delivered == targets[ring], f"ring {ring} delivered {model.delivered}"
        assert await env.read(ring_reg(ring, "HEAD")) == model.tail
        assert await env.read(ring_reg(ring, "CQ_TAIL")) == model.cq_written % model.cq_entries
        status = await env.read(ring_reg(ring, "STATUS"))
        assert in_flight_field(status) == 0
    bursts = [count for _, _, _, count in env.rd_cmds]
    assert max(bursts) == 4, "no burst of four seen"
    wrapped = [ring for _, ring, addr, count in env.rd_cmds
               if addr + 64 * count == env.rings[ring].base + 64 * env.rings[ring].entries]
    assert wrapped, "no burst ended at a ring end"
    dut._log.info("fetched %d descriptors in %d reads", sum(bursts), len(bursts))


@cocotb.test()
async def weighted_fairness(dut):
    """Descriptor shares of 64 busy rings follow their weights."""
    env = HostEnv(dut, seed=5)
    env.rd_cmd_ready_rate = 1.0
    env.desc_ready_rate = 1.0
    env.retire_delay = (2, 10)
    await env.start()
    # Weights above four take more than one burst per turn
    weights = {ring: 1 + (ring % 8) for ring in range(NUM_RINGS)}
    for ring in range(NUM_RINGS):
        await env.setup_ring(ring, size_log2=7, cq_size_log2=10, weight=weights[ring],
                             limit=64, start=False)
        tail = env.fill(ring, 120)
        await env.write(ring_reg(ring, "TAIL"), tail)
    for ring in range(NUM_RINGS):
        await env.write(ring_reg(ring, "CMD"), CMD_START)
    total_weight = sum(weights.values())
    rounds = 8
    await env.wait_until(lambda: sum(c for _, _, _, c in env.rd_cmds) >= rounds * total_weight + 1000,
                         40000, "fairness traffic")
    # Skip the start-up, when rings were still being started, and count whole rounds
    issued = []
    for _, ring, _, count in env.rd_cmds:
        issued += [ring] * count
    window = issued[500:500 + rounds * total_weight]
    worst = 0.0
    for ring, weight in weights.items():
        share = window.count(ring)
        expected = rounds * weight
        worst = max(worst, abs(share - expected) / expected)
        assert abs(share - expected) <= weight + 1, (
            f"ring {ring} weight {weight} got {share} of {len(window)}, expected {expected}")
    first, last = env.deliveries[0][0], env.deliveries[-1][0]
    dut._log.info("fairness: worst share error %.1f%% over %d rounds, %d descriptors "
                  "delivered in %d cycles", 100 * worst, rounds, len(env.deliveries),
                  last - first)


@cocotb.test()
async def in_flight_limit(dut):
    """A ring never has more jobs in flight than its limit."""
    env = HostEnv(dut, seed=6)
    await env.start()
    await env.setup_ring(5, size_log2=6, limit=3)
    await env.setup_ring(6, size_log2=6, limit=0)
    env.retire_hold = {5, 6}
    await env.post(5, 12)
    await env.post(6, 5)
    await ClockCycles(dut.clk, 300)
    assert env.rings[5].issued == 3 and env.rings[6].issued == 1
    assert in_flight_field(await env.read(ring_reg(5, "STATUS"))) == 3
    assert in_flight_field(await env.read(ring_reg(6, "STATUS"))) == 1
    env.retire_hold = set()
    await env.wait_until(lambda: env.ring_done(5) and env.ring_done(6), 5000, "limit drain")
    assert env.max_ring_in_flight[5] == 3 and env.max_ring_in_flight[6] == 1


@cocotb.test()
async def completion_queue_backpressure(dut):
    """A ring with a full completion queue stops while another keeps fetching."""
    env = HostEnv(dut, seed=7)
    await env.start()
    await env.setup_ring(1, size_log2=5, cq_size_log2=2, weight=4)
    await env.setup_ring(2, size_log2=6, cq_size_log2=8, weight=1)
    await env.post(1, 12)
    await env.post(2, 60)
    await env.wait_until(lambda: env.ring_done(2), 6000, "ring 2 traffic")
    assert env.rings[1].delivered == 3, f"ring 1 took {env.rings[1].delivered} with 3 free"
    assert env.rings[2].delivered == 60
    # Each consumed record frees one entry
    while not env.ring_done(1):
        before = env.rings[1].delivered
        await env.consume_cq(1)
        await env.wait_until(lambda: env.ring_done(1) or
                             (env.rings[1].delivered > before and
                              env.rings[1].retired == env.rings[1].issued), 2000, "ring 1 resume")
        assert env.rings[1].delivered - before <= 3
    assert env.rings[1].delivered == 12


@cocotb.test()
async def slot_accounting(dut):
    """Every ring busy with no retires: exactly the job count in flight, two per ring at least."""
    env = HostEnv(dut, seed=8)
    await env.start()
    config = await env.read(reg("CONFIG"))
    rings = (config >> 8) & 0xFF
    jobs = (config >> 16) & 0x1FF
    env.retire_hold = set(range(rings))
    for ring in range(rings):
        await env.setup_ring(ring, size_log2=5, cq_size_log2=8, weight=8, limit=256)
        await env.post(ring, 12)
    await ClockCycles(dut.clk, 1500)
    total = sum(model.issued - model.retired for model in env.rings.values())
    assert total == jobs, f"{total} jobs in flight with {jobs} slots"
    for ring, model in env.rings.items():
        assert model.issued >= 2, f"ring {ring} has only {model.issued} slots"
        status = await env.read(ring_reg(ring, "STATUS"))
        assert in_flight_field(status) == model.issued
    env.retire_hold = set()
    await env.wait_until(lambda: all(env.ring_done(r) for r in range(rings)), 20000,
                         "slot drain")
    assert env.max_total_in_flight <= jobs
    dut._log.info("slots: %d rings, %d jobs, all in flight at once", rings, jobs)


@cocotb.test()
async def interrupt_count_and_timer(dut):
    """Coalesced interrupts by record count and by timer."""
    env = HostEnv(dut, seed=9)
    await env.start()
    irq_addr = 0xFEE0_1234_5670
    await env.setup_ring(7, size_log2=8, cq_size_log2=8, weight=4)
    await env.write(ring_reg(7, "IRQ_ADDR_LO"), irq_addr & ALL_ONES)
    await env.write(ring_reg(7, "IRQ_ADDR_HI"), irq_addr >> 32)
    await env.write(ring_reg(7, "IRQ_DATA"), 0xA5000007)
    await env.write(ring_reg(7, "IRQ_CFG"), (1 << 31) | 8)

    await env.post(7, 16)
    await env.wait_until(lambda: env.ring_done(7), 4000, "count traffic")
    await env.consume_cq(7)
    await ClockCycles(dut.clk, 50)
    assert len(env.messages) == 2, f"{len(env.messages)} messages for 16 records at 8"
    assert all(addr == irq_addr and data == 0xA5000007 for _, addr, data in env.messages)

    # Three records and a 200-cycle timer
    await env.write(ring_reg(7, "IRQ_TIMER"), 200)
    first_retire = len(env.retires)
    await env.post(7, 3)
    await env.wait_until(lambda: len(env.messages) == 3, 3000, "timer interrupt")
    start = env.retires[first_retire][0]
    delay = env.messages[-1][0] - start
    assert 200 <= delay <= 240, f"timer interrupt after {delay} cycles"
    await env.consume_cq(7)

    # Continuous load: at most one interrupt per threshold records
    await env.write(ring_reg(7, "IRQ_TIMER"), 0)
    await env.write(ring_reg(7, "IRQ_CFG"), (1 << 31) | 4)
    sent = len(env.messages)
    posted = 0
    while posted < 200:
        model = env.rings[7]
        room = model.entries - 1 - len(model.expected) - (model.issued - model.delivered)
        count = min(room, 40, 200 - posted)
        if count > 0:
            await env.post(7, count)
            posted += count
        await env.consume_cq(7)
        await ClockCycles(dut.clk, 20)
    await env.wait_until(lambda: env.ring_done(7), 6000, "load traffic")
    await ClockCycles(dut.clk, 50)
    load_messages = len(env.messages) - sent
    assert 1 <= load_messages <= 200 // 4, f"{load_messages} interrupts for 200 records"
    dut._log.info("under load: %d interrupts for 200 records at threshold 4", load_messages)


@cocotb.test()
async def ring_stop_and_reset(dut):
    """Stop ends fetch; reset completes only after every job in flight has retired."""
    env = HostEnv(dut, seed=10)
    await env.start()
    model = await env.setup_ring(9, size_log2=6, weight=2)
    await env.setup_ring(10, size_log2=6, weight=2)
    env.retire_hold = {9}
    await env.post(9, 30)
    await env.post(10, 30)
    await env.wait_until(lambda: model.delivered >= 8, 2000, "ring 9 traffic")
    await env.write(ring_reg(9, "CMD"), CMD_STOP)
    stopped_at = len([c for c in env.rd_cmds if c[1] == 9])
    await env.post(9, 5)
    await ClockCycles(dut.clk, 300)
    assert len([c for c in env.rd_cmds if c[1] == 9]) == stopped_at, "fetch after stop"
    status = await env.read(ring_reg(9, "STATUS"))
    assert not status & STARTED and in_flight_field(status) == model.issued - model.retired

    await env.write(ring_reg(9, "CMD"), CMD_RESET)
    await env.write(ring_reg(9, "CMD"), CMD_START)
    await ClockCycles(dut.clk, 200)
    status = await env.read(ring_reg(9, "STATUS"))
    assert status & RESET_BUSY and not status & STARTED, f"status {status:#x} during reset"
    assert not [r for _, r in env.ring_clears if r == 9], "ring clear before jobs retired"

    env.retire_hold = set()
    await env.wait_until(lambda: model.retired == model.issued and not env.retire_lists[9],
                         3000, "ring 9 retire")
    last_retire = max(c for c, r, *_ in env.retires if r == 9)
    for _ in range(20):
        status = await env.read(ring_reg(9, "STATUS"))
        if not status & RESET_BUSY:
            break
    assert not status & RESET_BUSY, "reset never completed"
    clears = [c for c, r in env.ring_clears if r == 9]
    assert len(clears) == 1 and clears[0] > last_retire, f"ring clear {clears}"
    for name in ("HEAD", "TAIL", "CQ_HEAD", "CQ_TAIL", "ERROR"):
        assert await env.read(ring_reg(9, name)) == 0, f"{name} not cleared"
    assert await env.read(ring_reg(9, "CFG")) == 2 | (32 << 16), "configuration lost"

    # The ring starts over from index 0 with phase 1
    env.rings[9] = RingModel(9, model.base, 6, model.cq_base, 8)
    await env.write(ring_reg(9, "CMD"), CMD_START)
    await env.post(9, 6)
    await env.wait_until(lambda: env.ring_done(9) and env.ring_done(10), 4000, "restart")
    assert env.rings[9].delivered == 6


@cocotb.test()
async def completion_error_halts_ring(dut):
    """cq_error halts the ring, fills ERROR and ERR_STATUS and sends the error interrupt."""
    env = HostEnv(dut, seed=11)
    await env.start()
    err_addr = 0xFEE0_0000_1000
    await env.write(reg("ERR_IRQ_ADDR_LO"), err_addr & ALL_ONES)
    await env.write(reg("ERR_IRQ_ADDR_HI"), err_addr >> 32)
    await env.write(reg("ERR_IRQ_DATA"), 0xE0E0E0E0)
    model = await env.setup_ring(11, size_log2=6, weight=1)
    await env.setup_ring(12, size_log2=6, weight=1)
    env.cq_error_at[11] = 5
    await env.post(11, 12)
    await env.post(12, 12)
    await env.wait_until(lambda: 11 in env.halted and model.retired == model.issued
                         and not env.retire_lists[11] and env.ring_done(12), 4000, "halt")
    await ClockCycles(dut.clk, 30)
    failing = [r for r in env.retires if r[1] == 11 and r[4]]
    assert len(failing) == 1
    status = await env.read(ring_reg(11, "STATUS"))
    assert status & HALTED and in_flight_field(status) == 0, f"status {status:#x}"
    assert await env.read(ring_reg(11, "ERROR")) == 1 | (failing[0][3] << 16)
    assert await env.read(ring_reg(11, "CQ_TAIL")) == model.cq_written % model.cq_entries
    err_status = await env.read(reg("ERR_STATUS"))
    assert err_status & 1 and (err_status >> 4) & 0xF == UNIT_SCHED
    assert (err_status >> 8) & 0xFF == ST_BUS_ERROR
    assert (await env.read(reg("ERR_INFO")) >> 8) & 0x3F == 11
    cq_entry = model.cq_base + 16 * (model.cq_written % model.cq_entries)
    addr = await env.read(reg("ERR_ADDR_LO")) | (await env.read(reg("ERR_ADDR_HI")) << 32)
    assert addr == cq_entry, f"ERR_ADDR {addr:#x}, first undelivered entry {cq_entry:#x}"
    assert [(a, d) for _, a, d in env.messages] == [(err_addr, 0xE0E0E0E0)]

    # Halted: nothing more is fetched
    issued = model.issued
    await env.post(11, 4)
    await ClockCycles(dut.clk, 200)
    assert model.issued == issued, "halted ring fetched"

    await env.write(ring_reg(11, "CMD"), CMD_RESET)
    await ClockCycles(dut.clk, 20)
    status = await env.read(ring_reg(11, "STATUS"))
    assert not status & (HALTED | RESET_BUSY)
    assert await env.read(ring_reg(11, "ERROR")) == 0
    await env.write(reg("ERR_STATUS"), 1)
    assert await env.read(reg("ERR_STATUS")) == 0

    env.halted.discard(11)
    del env.cq_error_at[11]
    env.rings[11] = RingModel(11, model.base, 6, model.cq_base, 8)
    await env.write(ring_reg(11, "CMD"), CMD_START)
    await env.post(11, 8)
    await env.wait_until(lambda: env.ring_done(11), 3000, "traffic after halt")


@cocotb.test()
async def error_index_after_wrap(dut):
    """ERROR comes from the ring's own count of delivered records. Here a 16-entry ring with
    an 8-entry queue halts after 24 records, at index 8 and queue entry 0."""
    env = HostEnv(dut, seed=16)
    await env.start()
    model = await env.setup_ring(30, size_log2=4, cq_size_log2=3, weight=1)
    for _ in range(4):
        await env.post(30, 6)
        await env.wait_until(lambda: env.ring_done(30), 3000, "ring 30 traffic")
        await env.consume_cq(30)
    assert model.cq_written == 24
    env.cq_error_at[30] = 8
    await env.post(30, 5)
    await env.wait_until(lambda: 30 in env.halted and env.ring_done(30), 3000, "halt")
    failing = [r for r in env.retires if r[1] == 30 and r[4]]
    assert len(failing) == 1 and failing[0][3] == 8, f"failing retire {failing}"
    error = await env.read(ring_reg(30, "ERROR"))
    assert error == 1 | (8 << 16), f"ERROR {error:#x}, first undelivered index 8"
    assert await env.read(ring_reg(30, "CQ_TAIL")) == 0


@cocotb.test()
async def descriptor_read_error(dut):
    """Poisoned descriptors reach the scheduler as zero, tied to ring and index."""
    env = HostEnv(dut, seed=12)
    await env.start()
    model = await env.setup_ring(13, size_log2=5, weight=4)
    bad = model.base + 64 * 3
    env.bad_reads.add(bad)
    await env.post(13, 10)
    await env.wait_until(lambda: env.ring_done(13), 3000, "error traffic")
    zeros = [index for _, ring, index, data in env.deliveries if ring == 13 and data == bytes(64)]
    assert 3 in zeros, f"poisoned descriptors {zeros}"
    assert all(model.base + 64 * i in env.poisoned for i in zeros)
    err_status = await env.read(reg("ERR_STATUS"))
    assert err_status & 1 and (err_status >> 4) & 0xF == UNIT_DMA
    assert (err_status >> 8) & 0xFF == ST_BUS_ERROR
    addr = await env.read(reg("ERR_ADDR_LO")) | (await env.read(reg("ERR_ADDR_HI")) << 32)
    assert addr == bad, f"ERR_ADDR {addr:#x}"
    assert in_flight_field(await env.read(ring_reg(13, "STATUS"))) == 0


@cocotb.test()
async def message_write_error_address(dut):
    """A ring interrupt message answered with SLVERR is captured as unit host, bus error, with
    its message address in ERR_ADDR. Messages of another ring are sent before and between
    the failing ones, with responses 20 to 40 cycles late."""
    env = HostEnv(dut, seed=15)
    await env.start()
    env.wr_resp_delay = (20, 40)
    good_addr = 0xFEE0_0000_2000
    bad_addr = 0xFEE0_0007_3004
    for ring, addr in ((20, good_addr), (21, bad_addr)):
        await env.setup_ring(ring, size_log2=6, weight=1)
        await env.write(ring_reg(ring, "IRQ_ADDR_LO"), addr & ALL_ONES)
        await env.write(ring_reg(ring, "IRQ_ADDR_HI"), addr >> 32)
        await env.write(ring_reg(ring, "IRQ_CFG"), (1 << 31) | 1)
    env.bad_msg_addrs.add(bad_addr)

    # Ring 20 first, so the first failed write is not the first one sent
    await env.post(20, 12)
    await env.wait_until(lambda: env.messages, 2000, "first message")
    await env.post(21, 12)
    await env.wait_until(lambda: env.ring_done(20) and env.ring_done(21), 4000, "traffic")
    await ClockCycles(dut.clk, 100)
    addrs = [addr for _, addr, _ in env.messages]
    assert addrs[0] == good_addr and bad_addr in addrs, f"messages to {[hex(a) for a in addrs]}"

    err_status = await env.read(reg("ERR_STATUS"))
    assert err_status & 1 and (err_status >> 4) & 0xF == UNIT_HOST, f"ERR_STATUS {err_status:#x}"
    assert (err_status >> 8) & 0xFF == ST_BUS_ERROR, f"ERR_STATUS {err_status:#x}"
    assert await env.read(reg("ERR_INFO")) == 0
    addr = await env.read(reg("ERR_ADDR_LO")) | (await env.read(reg("ERR_ADDR_HI")) << 32)
    assert addr == bad_addr, f"ERR_ADDR {addr:#x}, failed message to {bad_addr:#x}"


@cocotb.test()
async def keys_sa_interrupt_and_error_capture(dut):
    """KEY_CMD pulses, SA interrupts, first-error priority, overflow and FATAL."""
    env = HostEnv(dut, seed=13)
    await env.start()

    pulses = {"load": 0, "zeroize": 0}

    async def count_pulses():
        while True:
            await FallingEdge(dut.clk)
            pulses["load"] += int(dut.sa_key_load.value)
            pulses["zeroize"] += int(dut.sa_zeroize.value)

    cocotb.start_soon(count_pulses())
    await env.write(reg("KEY_CMD"), 1)
    await env.write(reg("KEY_CMD"), 2)
    await env.write(reg("KEY_CMD"), 3)
    await ClockCycles(dut.clk, 5)
    assert pulses == {"load": 2, "zeroize": 2}, pulses
    dut.sa_key_loaded.value = 1
    dut.sa_zeroize_busy.value = 1
    assert await env.read(reg("KEY_STATUS")) == 3
    await env.write(reg("SA_BASE_LO"), 0x1234_5600)
    await env.write(reg("SA_BASE_HI"), 0x77)
    assert int(dut.sa_table_base.value) == 0x77_1234_5600

    # SA interrupts: dropped with no address, sent with one
    async def raise_sa_irq(sa):
        await FallingEdge(dut.clk)
        dut.sa_irq_sa.value = sa
        dut.sa_irq_valid.value = 1
        while True:
            taken = int(dut.sa_irq_ready.value)
            await FallingEdge(dut.clk)
            if taken:
                break
        dut.sa_irq_valid.value = 0

    await raise_sa_irq(0x0101)
    await ClockCycles(dut.clk, 30)
    assert env.messages == []
    await env.write(reg("SA_IRQ_ADDR_LO"), 0x5000)
    await env.write(reg("SA_IRQ_DATA"), 0xBEEF_FFFF)
    await raise_sa_irq(0x4097)
    await ClockCycles(dut.clk, 30)
    assert [(a, d) for _, a, d in env.messages] == [(0x5000, 0xBEEF_4097)]

    # Two sources in one cycle: the lower index wins and overflow is set
    await FallingEdge(dut.clk)
    dut.err_unit.value = (3 << 12) | (2 << 4)
    dut.err_code.value = (10 << 24) | (7 << 8)
    dut.err_ring.value = (5 << 18) | (9 << 6)
    dut.err_job.value = (0x33 << 24) | (0x21 << 8)
    dut.err_addr.value = (0xAAAA << 192) | (0x1234_0000_0040 << 64)
    dut.err_valid.value = 0b1010
    await FallingEdge(dut.clk)
    dut.err_valid.value = 0
    err_status = await env.read(reg("ERR_STATUS"))
    assert err_status == 1 | 2 | (2 << 4) | (7 << 8), f"ERR_STATUS {err_status:#x}"
    assert await env.read(reg("ERR_INFO")) == 0x21 | (9 << 8)
    assert await env.read(reg("ERR_ADDR_LO")) == 0x0000_0040
    assert await env.read(reg("ERR_ADDR_HI")) == 0x1234
    assert (await env.read(reg("STATUS"))) & 2, "uncorrectable error did not set FATAL"

    await env.write(reg("ERR_STATUS"), 1)
    assert await env.read(reg("ERR_STATUS")) == 0
    assert not (await env.read(reg("STATUS"))) & 2

    # A single timeout is fatal and captured alone
    await FallingEdge(dut.clk)
    dut.err_unit.value = 4 << 8
    dut.err_code.value = ST_TIMEOUT << 16
    dut.err_valid.value = 0b0100
    await FallingEdge(dut.clk)
    dut.err_valid.value = 0
    err_status = await env.read(reg("ERR_STATUS"))
    assert err_status == 1 | (4 << 4) | (ST_TIMEOUT << 8), f"ERR_STATUS {err_status:#x}"
    assert (await env.read(reg("STATUS"))) & 2


@cocotb.test()
async def held_slot_keeps_ring_in_flight(dut):
    """Slots the scheduler holds after their records retired stay in the ring's in-flight
    count, so the ring's reset waits for the last release."""
    env = HostEnv(dut, seed=14)
    await env.start()
    model = await env.setup_ring(12, size_log2=5, weight=1)
    await env.post(12, 6)
    await env.wait_until(lambda: env.ring_done(12), 3000, "ring 12 traffic")
    assert in_flight_field(await env.read(ring_reg(12, "STATUS"))) == 0

    async def slot_event(release):
        await FallingEdge(dut.clk)
        dut.slot_valid.value = 1
        dut.slot_ring.value = 12
        dut.slot_release.value = int(release)
        await FallingEdge(dut.clk)
        dut.slot_valid.value = 0

    await slot_event(False)
    await slot_event(False)
    await ClockCycles(dut.clk, 4)
    assert in_flight_field(await env.read(ring_reg(12, "STATUS"))) == 2
    await env.write(ring_reg(12, "CMD"), CMD_RESET)
    await ClockCycles(dut.clk, 300)
    status = await env.read(ring_reg(12, "STATUS"))
    assert status & RESET_BUSY, f"status {status:#x} with held slots"
    assert not [r for _, r in env.ring_clears if r == 12], "ring clear with held slots"

    await slot_event(True)
    await ClockCycles(dut.clk, 50)
    status = await env.read(ring_reg(12, "STATUS"))
    assert status & RESET_BUSY and in_flight_field(status) == 1, f"status {status:#x} with one held slot"
    released = env.cycle
    await slot_event(True)
    for _ in range(20):
        status = await env.read(ring_reg(12, "STATUS"))
        if not status & RESET_BUSY:
            break
    assert not status & RESET_BUSY, "reset never completed"
    clears = [c for c, r in env.ring_clears if r == 12]
    assert len(clears) == 1 and clears[0] >= released, f"ring clear {clears}, last release at {released}"
    assert model.delivered == 6
