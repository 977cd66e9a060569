"""Stream models around arr_host: AXI-Lite driver, DESC reader, MSG sink and scheduler."""

import random
import re
from collections import defaultdict, deque
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, Timer

REPO = Path(__file__).resolve().parents[3]


def load_register_map():
    """Offsets and fields of include/arr_regs.h as a dict."""
    values = {}
    for line in (REPO / "include" / "arr_regs.h").read_text().splitlines():
        plain = re.match(r"#define\s+(ARR_\w+)\s+(0x[0-9A-Fa-f]+|\d+)u?\s*$", line)
        shift = re.match(r"#define\s+(ARR_\w+)\s+\(1u << (\d+)\)", line)
        if plain:
            values[plain.group(1)] = int(plain.group(2), 0)
        elif shift:
            values[shift.group(1)] = 1 << int(shift.group(2))
    return values


REGS = load_register_map()


def ring_reg(ring, name):
    return REGS["ARR_RING_REG_BASE"] + ring * REGS["ARR_RING_REG_STRIDE"] + REGS["ARR_RING_" + name]


def reg(name):
    return REGS["ARR_REG_" + name]


class RingModel:
    """What software has posted on one ring and what the block must deliver."""

    def __init__(self, ring, base, size_log2, cq_base, cq_size_log2):
        self.ring = ring
        self.base = base
        self.entries = 1 << size_log2
        self.cq_base = cq_base
        self.cq_entries = 1 << cq_size_log2
        self.tail = 0
        self.expected = deque()
        self.delivered = 0
        self.issued = 0
        self.retired = 0
        self.cq_consumed = 0
        self.cq_written = 0

    def owns(self, addr):
        return self.base <= addr < self.base + 64 * self.entries


class HostEnv:
    def __init__(self, dut, seed=1, num_rings=64, num_jobs=256):
        self.dut = dut
        self.rng = random.Random(seed)
        self.num_rings = num_rings
        self.num_jobs = num_jobs
        self.cycle = 0
        self.cookie = 1

        # Knobs
        self.rd_cmd_ready_rate = 0.8
        self.rd_latency = (4, 20)
        self.desc_ready_rate = 0.8
        self.retire_delay = (5, 40)
        self.retire_hold = set()
        self.wr_ready_rate = 0.8
        self.wr_resp_delay = (3, 15)
        self.bad_msg_addrs = set()

        # Host memory and errors
        self.memory = {}
        self.bad_reads = set()
        self.poisoned = set()

        # Observations
        self.rings = {}
        self.rd_cmds = []
        self.rd_beats = deque()
        self.rd_driving = None
        self.deliveries = []
        self.retire_lists = defaultdict(deque)
        self.halted = set()
        self.cq_error_at = {}
        self.retires = []
        self.wr_cmds = deque()
        self.wr_words = deque()
        self.messages = []
        self.pending_resps = deque()
        self.resp_driving = None
        self.ring_clears = []
        self.errors = []
        self.max_total_in_flight = 0
        self.max_ring_in_flight = defaultdict(int)
        self.running = False

    # Clock, reset and the per-cycle model loop

    async def start(self):
        dut = self.dut
        # Reset reaches every flop before the first clock edge, so the bound
        # checkers never see the random power-up state.
        self.idle_inputs()
        dut.clk.value = 0
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        await self.reset()
        if not self.running:
            self.running = True
            cocotb.start_soon(self.loop())

    def idle_inputs(self):
        dut = self.dut
        dut.rst_n.value = 0
        dut.dma_host_idle.value = 1
        for name in ("s_axil_awvalid", "s_axil_wvalid", "s_axil_bready", "s_axil_arvalid",
                     "s_axil_rready", "rd_cmd_ready", "rd_data_valid", "wr_cmd_ready",
                     "wr_data_ready", "wr_resp_valid", "wr_resp_error", "desc_ready",
                     "retire_valid", "retire_cq_error", "retire_dropped", "sa_key_loaded",
                     "sa_zeroize_busy", "sa_irq_valid", "rd_data_last", "rd_data_error",
                     "slot_valid", "slot_release"):
            getattr(dut, name).value = 0
        for name in ("s_axil_awaddr", "s_axil_wdata", "s_axil_araddr", "rd_data_data",
                     "rd_data_bytes", "retire_ring", "retire_count", "sa_irq_sa", "err_valid",
                     "err_unit", "err_code", "err_ring", "err_job", "err_addr", "slot_ring"):
            getattr(dut, name).value = 0
        dut.s_axil_wstrb.value = 0xF

    async def reset(self, cycles=5):
        dut = self.dut
        dut.rst_n.value = 0
        await ClockCycles(dut.clk, cycles)
        await FallingEdge(dut.clk)
        for name in ("s_axil_awready", "s_axil_wready", "s_axil_arready", "s_axil_bvalid",
                     "s_axil_rvalid", "rd_cmd_valid", "rd_data_ready", "wr_cmd_valid",
                     "wr_data_valid", "desc_valid", "ring_clear_valid", "sa_irq_ready"):
            assert int(getattr(dut, name).value) == 0, f"{name} high in reset"
        dut.rst_n.value = 1
        while not int(dut.core_rst_n.value):
            await FallingEdge(dut.clk)
        await ClockCycles(dut.clk, 2)

    async def loop(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            if not int(dut.core_rst_n.value):
                continue
            self.step_rd_cmd()
            self.step_rd_data()
            self.step_desc()
            self.step_retire()
            self.step_msg()
            if int(dut.ring_clear_valid.value):
                self.ring_clears.append((self.cycle, int(dut.ring_clear_ring.value)))

    # DESC stream

    def ring_of_addr(self, addr):
        for model in self.rings.values():
            if model.owns(addr):
                return model
        return None

    def step_rd_cmd(self):
        dut = self.dut
        ready = self.rng.random() < self.rd_cmd_ready_rate
        dut.rd_cmd_ready.value = int(ready)
        if not (ready and int(dut.rd_cmd_valid.value)):
            return
        addr = int(dut.rd_cmd_addr.value)
        length = int(dut.rd_cmd_length.value)
        assert int(dut.rd_cmd_sg_count.value) == 0 and int(dut.rd_cmd_offset.value) == 0
        assert int(dut.rd_cmd_job.value) == 0 and int(dut.rd_cmd_slot.value) == 0
        assert addr % 64 == 0 and length in (64, 128, 192, 256), (hex(addr), length)
        model = self.ring_of_addr(addr)
        assert model is not None, f"read outside every ring {addr:#x}"
        count = length // 64
        assert addr + length <= model.base + 64 * model.entries, "burst past the ring end"
        pending = len(model.expected) - (model.issued - model.delivered)
        assert count <= pending, f"ring {model.ring} read {count} with {pending} posted"
        model.issued += count
        self.rd_cmds.append((self.cycle, model.ring, addr, count))
        self.track_in_flight()

        due = self.cycle + self.rng.randint(*self.rd_latency)
        failed = False
        for i in range(count):
            desc_addr = addr + 64 * i
            content = self.memory.get(desc_addr, bytes(64))
            failed = failed or desc_addr in self.bad_reads
            if failed:
                self.poisoned.add(desc_addr)
            for half in range(2):
                data = int.from_bytes(content[32 * half:32 * half + 32], "little")
                last = (i == count - 1) and half == 1
                self.rd_beats.append((due, data, last, failed))

    def step_rd_data(self):
        dut = self.dut
        if self.rd_driving is None and self.rd_beats and self.rd_beats[0][0] <= self.cycle:
            self.rd_driving = self.rd_beats.popleft()
        if self.rd_driving is None:
            dut.rd_data_valid.value = 0
            return
        _, data, last, error = self.rd_driving
        dut.rd_data_valid.value = 1
        dut.rd_data_data.value = data
        dut.rd_data_bytes.value = 32
        dut.rd_data_last.value = int(last)
        dut.rd_data_error.value = int(error)
        if int(dut.rd_data_ready.value):
            self.rd_driving = None

    # Scheduler side

    def step_desc(self):
        dut = self.dut
        ready = self.rng.random() < self.desc_ready_rate
        dut.desc_ready.value = int(ready)
        if not (ready and int(dut.desc_valid.value)):
            return
        ring = int(dut.desc_ring.value)
        index = int(dut.desc_index.value)
        data = int(dut.desc_data.value).to_bytes(64, "little")
        model = self.rings[ring]
        assert model.expected, f"ring {ring} delivered index {index} with nothing posted"
        want_index = model.expected.popleft()
        assert index == want_index, f"ring {ring} delivered {index}, expected {want_index}"
        desc_addr = model.base + 64 * index
        fetch_error = int(dut.desc_fetch_error.value)
        assert fetch_error == (desc_addr in self.poisoned), f"ring {ring} index {index} fetch error flag"
        if desc_addr in self.poisoned:
            assert data == bytes(64), f"ring {ring} index {index} poisoned but not zero"
        else:
            assert data == self.memory[desc_addr], f"ring {ring} index {index} content differs"
        position = model.delivered
        cq_index = position % model.cq_entries
        phase = 1 if (position // model.cq_entries) % 2 == 0 else 0
        assert int(dut.desc_cq_addr.value) == model.cq_base + 16 * cq_index, (
            f"ring {ring} cq_addr {int(dut.desc_cq_addr.value):#x}")
        assert int(dut.desc_cq_phase.value) == phase, f"ring {ring} phase at {position}"
        model.delivered += 1
        self.deliveries.append((self.cycle, ring, index, data))
        due = self.cycle + self.rng.randint(*self.retire_delay)
        self.retire_lists[ring].append((due, index))

    def step_retire(self):
        dut = self.dut
        dut.retire_valid.value = 0
        dut.retire_cq_error.value = 0
        dut.retire_dropped.value = 0
        if self.rng.random() < 0.3:
            return
        candidates = [r for r, jobs in self.retire_lists.items()
                      if jobs and jobs[0][0] <= self.cycle and r not in self.retire_hold]
        if not candidates:
            return
        ring = self.rng.choice(candidates)
        jobs = self.retire_lists[ring]
        count = 0
        while count < min(4, len(jobs)) and jobs[count][0] <= self.cycle:
            count += 1
        count = self.rng.randint(1, count)
        group = [jobs.popleft()[1] for _ in range(count)]
        cq_error = ring not in self.halted and self.cq_error_at.get(ring) in group
        dropped = ring in self.halted
        if cq_error:
            self.halted.add(ring)
        dut.retire_valid.value = 1
        dut.retire_ring.value = ring
        dut.retire_count.value = count
        dut.retire_cq_error.value = int(cq_error)
        dut.retire_dropped.value = int(dropped)
        model = self.rings[ring]
        model.retired += count
        if not (cq_error or dropped):
            model.cq_written += count
        self.retires.append((self.cycle, ring, count, group[0], cq_error, dropped))

    def track_in_flight(self):
        total = 0
        for model in self.rings.values():
            in_flight = model.issued - model.retired
            total += in_flight
            self.max_ring_in_flight[model.ring] = max(self.max_ring_in_flight[model.ring],
                                                      in_flight)
        self.max_total_in_flight = max(self.max_total_in_flight, total)

    # MSG stream

    def step_msg(self):
        dut = self.dut
        cmd_ready = self.rng.random() < self.wr_ready_rate
        data_ready = self.rng.random() < self.wr_ready_rate
        dut.wr_cmd_ready.value = int(cmd_ready)
        dut.wr_data_ready.value = int(data_ready)
        if cmd_ready and int(dut.wr_cmd_valid.value):
            assert int(dut.wr_cmd_length.value) == 4
            assert int(dut.wr_cmd_sg_count.value) == 0 and int(dut.wr_cmd_offset.value) == 0
            self.wr_cmds.append(int(dut.wr_cmd_addr.value))
        if data_ready and int(dut.wr_data_valid.value):
            assert int(dut.wr_data_bytes.value) == 4 and int(dut.wr_data_last.value) == 1
            self.wr_words.append(int(dut.wr_data_word.value))
        while self.wr_cmds and self.wr_words:
            addr = self.wr_cmds.popleft()
            word = self.wr_words.popleft()
            self.messages.append((self.cycle, addr, word))
            due = self.cycle + self.rng.randint(*self.wr_resp_delay)
            self.pending_resps.append((due, addr in self.bad_msg_addrs))

        if self.resp_driving is None and self.pending_resps and self.pending_resps[0][0] <= self.cycle:
            self.resp_driving = self.pending_resps.popleft()
        dut.wr_resp_valid.value = int(self.resp_driving is not None)
        dut.wr_resp_error.value = int(self.resp_driving is not None and self.resp_driving[1])
        if self.resp_driving is not None and int(dut.wr_resp_ready.value):
            self.resp_driving = None

    # Register port

    async def write(self, addr, data, strb=0xF):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.s_axil_awaddr.value = addr
        dut.s_axil_awvalid.value = 1
        dut.s_axil_wdata.value = data & 0xFFFFFFFF
        dut.s_axil_wstrb.value = strb
        dut.s_axil_wvalid.value = 1
        dut.s_axil_bready.value = 1
        aw_pending = w_pending = True
        while aw_pending or w_pending:
            aw_done = aw_pending and int(dut.s_axil_awready.value)
            w_done = w_pending and int(dut.s_axil_wready.value)
            await FallingEdge(dut.clk)
            if aw_done:
                aw_pending = False
                dut.s_axil_awvalid.value = 0
            if w_done:
                w_pending = False
                dut.s_axil_wvalid.value = 0
        while not int(dut.s_axil_bvalid.value):
            await FallingEdge(dut.clk)
        assert int(dut.s_axil_bresp.value) == 0
        await FallingEdge(dut.clk)
        dut.s_axil_bready.value = 0

    async def read(self, addr):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.s_axil_araddr.value = addr
        dut.s_axil_arvalid.value = 1
        dut.s_axil_rready.value = 1
        while not int(dut.s_axil_arready.value):
            await FallingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.s_axil_arvalid.value = 0
        while not int(dut.s_axil_rvalid.value):
            await FallingEdge(dut.clk)
        assert int(dut.s_axil_rresp.value) == 0
        value = int(dut.s_axil_rdata.value)
        await FallingEdge(dut.clk)
        dut.s_axil_rready.value = 0
        return value

    # Ring helpers

    async def setup_ring(self, ring, size_log2=6, cq_size_log2=8, weight=1, limit=32,
                         base=None, cq_base=None, start=True):
        base = 0x1_0000_0000 + ring * 0x10_0000 if base is None else base
        cq_base = 0x2_0000_0000 + ring * 0x10_0000 if cq_base is None else cq_base
        await self.write(ring_reg(ring, "BASE_LO"), base & 0xFFFFFFFF)
        await self.write(ring_reg(ring, "BASE_HI"), base >> 32)
        await self.write(ring_reg(ring, "SIZE"), size_log2)
        await self.write(ring_reg(ring, "CQ_BASE_LO"), cq_base & 0xFFFFFFFF)
        await self.write(ring_reg(ring, "CQ_BASE_HI"), cq_base >> 32)
        await self.write(ring_reg(ring, "CQ_SIZE"), cq_size_log2)
        await self.write(ring_reg(ring, "CFG"), (weight & 0xFF) | (limit << 16))
        self.rings[ring] = RingModel(ring, base, size_log2, cq_base, cq_size_log2)
        if start:
            await self.write(ring_reg(ring, "CMD"), REGS["ARR_RING_CMD_START"])
        return self.rings[ring]

    def fill(self, ring, count):
        """Write count descriptors after the model tail; returns the new tail."""
        model = self.rings[ring]
        for _ in range(count):
            index = model.tail
            body = bytearray(self.rng.getrandbits(8) for _ in range(64))
            body[4:8] = self.cookie.to_bytes(4, "little")
            self.cookie += 1
            self.memory[model.base + 64 * index] = bytes(body)
            model.expected.append(index)
            model.tail = (model.tail + 1) % model.entries
        return model.tail

    async def post(self, ring, count):
        tail = self.fill(ring, count)
        await self.write(ring_reg(ring, "TAIL"), tail)

    async def consume_cq(self, ring):
        """Software consumes every record written so far."""
        model = self.rings[ring]
        model.cq_consumed = model.cq_written
        await self.write(ring_reg(ring, "CQ_HEAD"), model.cq_consumed % model.cq_entries)

    async def wait_until(self, condition, limit, what):
        for _ in range(limit):
            if condition():
                return
            await FallingEdge(self.dut.clk)
        assert condition(), f"timed out waiting for {what}"

    def ring_done(self, ring):
        model = self.rings[ring]
        return not model.expected and model.retired == model.issued and not self.retire_lists[ring]
