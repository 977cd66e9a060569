"""Byte-exact AXI memory model and stream drivers for the DMA unit tests."""

import random
from collections import deque

from cocotb.simtime import get_sim_time
from cocotb.triggers import First, RisingEdge, Timer, ValueChange

from common.clocks import timing

NUM_STREAMS = 12
BEAT = 32
STREAM_DESC, STREAM_HDR, STREAM_SA, STREAM_LANE0, STREAM_LANE1 = 0, 1, 2, 3, 4
STREAM_LANE2, STREAM_PKA, STREAM_CQ, STREAM_MSG, STREAM_DRBG = 5, 6, 7, 8, 9
STREAM_LANE3, STREAM_MARK = 10, 11
READ_STREAMS = [0, 1, 2, 3, 4, 5, 6, 10]
WRITE_STREAMS = [2, 3, 4, 5, 6, 7, 8, 9, 10, 11]
SG_STREAMS = [1, 3, 4, 5, 10]
OKAY, SLVERR, DECERR = 0, 2, 3

# A stream that waits this long for a beat or a response has hung. The longest wait of a
# passing case is a few thousand cycles (a 64 KB read behind seven other streams), and a
# mutant that hangs a stream is killed here, so a long guard only costs mutant time.
HANG_CYCLES = 40_000

AXI_PORT = ("arvalid", "arready", "araddr", "arlen", "arid", "rvalid", "rready", "rid", "rdata", "rresp",
            "rlast", "awvalid", "awready", "awaddr", "awlen", "awid", "wvalid", "wready", "wdata", "wstrb",
            "wlast", "bvalid", "bready", "bid", "bresp")

CMD_W = 116
RD_BEAT_W = 277
WR_BEAT_W = 263
RESP_W = 14


def pack_cmd(job, slot, sg_count, addr, offset, length):
    value = job
    value = (value << 5) | slot
    value = (value << 5) | sg_count
    value = (value << 64) | addr
    value = (value << 17) | offset
    value = (value << 17) | length
    return value


def unpack_rd_beat(value):
    return {
        "slot": value & 0x1F,
        "job": (value >> 5) & 0xFF,
        "error": (value >> 13) & 1,
        "last": (value >> 14) & 1,
        "bytes": (value >> 15) & 0x3F,
        "data": (value >> 21).to_bytes(32, "little"),
    }


def pack_wr_beat(data, last):
    return (int.from_bytes(data.ljust(32, b"\0"), "little") << 7) | (len(data) << 1) | int(last)


def unpack_resp(value):
    return {"error": value & 1, "slot": (value >> 1) & 0x1F, "job": (value >> 6) & 0xFF}


def field(value, index, width):
    return (value >> (index * width)) & ((1 << width) - 1)


class Memory:
    """Sparse byte memory in 4 KB pages."""

    def __init__(self):
        self.pages = {}

    def read(self, addr, length):
        out = bytearray()
        while length:
            page = self.pages.get(addr >> 12)
            chunk = min(length, 4096 - (addr & 0xFFF))
            if page is None:
                out += bytes(chunk)
            else:
                out += page[addr & 0xFFF : (addr & 0xFFF) + chunk]
            addr += chunk
            length -= chunk
        return bytes(out)

    def write(self, addr, data):
        data = memoryview(bytes(data))
        while data:
            page = self.pages.setdefault(addr >> 12, bytearray(4096))
            chunk = min(len(data), 4096 - (addr & 0xFFF))
            page[addr & 0xFFF : (addr & 0xFFF) + chunk] = data[:chunk]
            addr += chunk
            data = data[chunk:]

    def write_byte(self, addr, value):
        page = self.pages.setdefault(addr >> 12, bytearray(4096))
        page[addr & 0xFFF] = value

    def read_byte(self, addr):
        page = self.pages.get(addr >> 12)
        return 0 if page is None else page[addr & 0xFFF]

    def copy(self):
        other = Memory()
        other.pages = {key: bytearray(page) for key, page in self.pages.items()}
        return other


class AxiMemoryModel:
    """AXI4 subordinate with read latency, ready drops, error injection and held B."""

    def __init__(self, dut, latency=200, drop=0.0, seed=1):
        self.dut = dut
        self.port = {name: getattr(dut, "m_axi_" + name) for name in AXI_PORT}
        self.rst_n = dut.rst_n
        self.memory = Memory()
        self.latency = latency
        self.drop = drop
        self.rng = random.Random(seed)
        self.read_errors = {}
        self.write_errors = {}
        self.b_delay = (1, 4)
        # Extra cycles for the response of the burst at a given address
        self.read_hold = {}
        self.b_hold = {}
        self.w_block = False
        self.reset_state()
        self.stats_reset()

    def reset_state(self):
        self.ar_queue = deque()
        self.r_burst = None
        self.aw_queue = deque()
        self.w_pending = deque()
        self.w_burst = None
        self.b_queue = []
        self.cycle = 0
        self.writes_seen = []

    def stats_reset(self):
        self.r_beats = 0
        self.w_beats = 0
        self.w_ready_cycles = 0
        self.w_empty_beats = 0

    def set(self, name, value):
        """Drive a response-side signal, writing the handle only when the value changes."""
        if self.driven.get(name) != value:
            self.driven[name] = value
            self.port[name].value = value

    def drive_idle(self):
        self.driven = {}
        for name in ("arready", "awready", "wready", "rvalid", "bvalid", "rid", "rdata", "rresp", "rlast",
                     "bid", "bresp"):
            self.set(name, 0)

    async def run(self):
        edge = RisingEdge(self.dut.clk)
        self.drive_idle()
        while True:
            await edge
            self.cycle += 1
            if not int(self.rst_n.value):
                self.drive_idle()
                continue
            self.sample()
            self.drive()

    def sample(self):
        port = self.port
        driven = self.driven
        if driven["arready"] and int(port["arvalid"].value):
            addr = int(port["araddr"].value)
            length = int(port["arlen"].value)
            assert length < 16 and addr % BEAT == 0
            assert (addr >> 12) == ((addr + length * BEAT) >> 12), "read crosses 4 KB"
            due = self.cycle + self.latency + self.read_hold.pop(addr, 0)
            self.ar_queue.append((due, int(port["arid"].value), addr, length))
        if driven["rvalid"] and int(port["rready"].value):
            self.r_beats += 1
            burst = self.r_burst
            burst[3] += 1
            if burst[3] > burst[2]:
                self.r_burst = None
        if driven["awready"] and int(port["awvalid"].value):
            addr = int(port["awaddr"].value)
            length = int(port["awlen"].value)
            assert length < 16 and addr % BEAT == 0
            assert (addr >> 12) == ((addr + length * BEAT) >> 12), "write crosses 4 KB"
            self.aw_queue.append([int(port["awid"].value), addr, length, 0, OKAY])
        if driven["wready"]:
            self.w_ready_cycles += 1
            if int(port["wvalid"].value):
                strobes = int(port["wstrb"].value)
                self.w_beats += 1
                self.w_empty_beats += strobes == 0
                self.w_pending.append((int(port["wdata"].value), strobes, int(port["wlast"].value)))
        while self.w_pending and self.aw_queue:
            data, strb, last = self.w_pending.popleft()
            burst = self.aw_queue[0]
            stream, addr, length, beat, resp = burst
            beat_addr = addr + beat * BEAT
            assert bool(last) == (beat == length), f"WLAST on beat {beat} of len {length}"
            error = self.write_errors.get(beat_addr, OKAY)
            if error:
                burst[4] = error
            else:
                raw = data.to_bytes(32, "little")
                for lane in range(32):
                    if (strb >> lane) & 1:
                        self.memory.write_byte(beat_addr + lane, raw[lane])
                        self.writes_seen.append(beat_addr + lane)
            burst[3] += 1
            if last:
                self.aw_queue.popleft()
                delay = self.b_hold.pop(addr, None) or self.rng.randint(*self.b_delay)
                self.b_queue.append((self.cycle + delay, stream, burst[4]))
        if driven["bvalid"] and int(port["bready"].value):
            self.b_queue.pop(self.b_index)

    def drive(self):
        drop = self.drop
        random = self.rng.random
        self.set("arready", int(random() >= drop))
        self.set("awready", int(random() >= drop))
        self.set("wready", int(not self.w_block and random() >= drop))
        if self.r_burst is None and self.ar_queue and self.ar_queue[0][0] <= self.cycle:
            _, stream, addr, length = self.ar_queue.popleft()
            self.r_burst = [stream, addr, length, 0]
        if self.r_burst is not None:
            stream, addr, length, beat = self.r_burst
            beat_addr = addr + beat * BEAT
            resp = self.read_errors.get(beat_addr, OKAY)
            data = self.memory.read(beat_addr, BEAT)
            if resp:
                data = bytes(self.rng.getrandbits(8) for _ in range(BEAT))
            self.set("rvalid", 1)
            self.set("rid", stream)
            self.set("rdata", int.from_bytes(data, "little"))
            self.set("rresp", resp)
            self.set("rlast", int(beat == length))
        else:
            self.set("rvalid", 0)
        # B responses of different IDs may pass each other; one ID stays in order
        self.b_index = None
        seen = set()
        for index, (ready, stream, resp) in enumerate(self.b_queue):
            if stream in seen:
                continue
            seen.add(stream)
            if ready <= self.cycle:
                self.b_index = index
                break
        if self.b_index is not None:
            _, stream, resp = self.b_queue[self.b_index]
            self.set("bvalid", 1)
            self.set("bid", stream)
            self.set("bresp", resp)
        else:
            self.set("bvalid", 0)


def logical_layout(memory, addr, sg_count, offset, length):
    """Physical address of every byte of a command, or None past an SG underrun."""
    if sg_count == 0:
        return [addr + offset + index for index in range(length)], False
    segments = []
    for entry in range(sg_count):
        raw = memory.read(addr + 16 * entry, 16)
        segments.append((int.from_bytes(raw[0:8], "little"), int.from_bytes(raw[8:12], "little")))
    addresses = []
    skip = offset
    for base, seg_len in segments:
        if skip >= seg_len:
            skip -= seg_len
            continue
        for index in range(skip, seg_len):
            addresses.append(base + index)
            if len(addresses) == length:
                return addresses, False
        skip = 0
    return addresses, True


class Streams:
    """Flat-vector drivers for the engine side of every stream."""

    def __init__(self, dut, seed=2):
        self.dut = dut
        self.rng = random.Random(seed)
        self.shadow = {name: 0 for name in ("rd_cmd", "wr_cmd", "wr_data")}
        self.bits = {
            "rd_cmd_valid": 0,
            "wr_cmd_valid": 0,
            "wr_data_valid": 0,
            "rd_data_ready": 0,
            "wr_resp_ready": 0,
        }

        self.handles = {}
        self.edge = RisingEdge(dut.clk)

    def handle(self, name):
        if name not in self.handles:
            self.handles[name] = getattr(self.dut, name)
        return self.handles[name]

    def clear(self):
        for name in self.shadow:
            self.shadow[name] = 0
            self.handle(name).value = 0
        for name in self.bits:
            self.bits[name] = 0
            self.handle(name).value = 0

    def set_field(self, name, index, width, value):
        mask = ((1 << width) - 1) << (index * width)
        self.shadow[name] = (self.shadow[name] & ~mask) | (value << (index * width))
        self.handle(name).value = self.shadow[name]

    def set_bit(self, name, index, value):
        bits = self.bits[name] | (1 << index) if value else self.bits[name] & ~(1 << index)
        if bits != self.bits[name]:
            self.bits[name] = bits
            self.handle(name).value = bits

    async def wait_bit(self, name, index, limit, what):
        """Return at the first rising clock edge that sees bit index of name set, failing
        after limit edges.

        Between edges the task sleeps on a change of the whole vector, which the design makes
        in the evaluation of an edge, so the next edge is the one that sees it. Only tasks that
        draw nothing from the shared random source may wait this way, because a task that
        sleeps rejoins the edge's queue of tasks at its end and would take other draws."""
        signal = self.handle(name)
        period = timing[self.dut.clk][1]
        deadline = get_sim_time() + limit * period
        while True:
            await self.edge
            if (int(signal.value) >> index) & 1:
                return
            now = get_sim_time()
            assert now < deadline, what
            await First(ValueChange(signal), Timer(deadline - now, unit="step"))

    async def send_cmd(self, kind, stream, cmd):
        self.set_field(kind + "_cmd", stream, CMD_W, pack_cmd(*cmd))
        self.set_bit(kind + "_cmd_valid", stream, 1)
        ready = self.handle(kind + "_cmd_ready")
        if kind == "rd":
            await self.wait_bit(kind + "_cmd_ready", stream, 10**9, f"stream {stream}: command never taken")
        else:
            # The write sender draws idle cycles from the shared source, so it keeps its place
            while True:
                await self.edge
                if (int(ready.value) >> stream) & 1:
                    break
        self.set_bit(kind + "_cmd_valid", stream, 0)

    async def send_data(self, stream, data, idle=0.0):
        dut = self.dut
        chunks = [data[index : index + BEAT] for index in range(0, len(data), BEAT)]
        for number, chunk in enumerate(chunks):
            while idle and self.rng.random() < idle:
                self.set_bit("wr_data_valid", stream, 0)
                await RisingEdge(dut.clk)
            self.set_field("wr_data", stream, WR_BEAT_W, pack_wr_beat(chunk, number == len(chunks) - 1))
            self.set_bit("wr_data_valid", stream, 1)
            while True:
                await RisingEdge(dut.clk)
                if (int(dut.wr_data_ready.value) >> stream) & 1:
                    break
        self.set_bit("wr_data_valid", stream, 0)

    async def receive_beats(self, stream, count, stall=0.0, timeout=HANG_CYCLES):
        dut = self.dut
        beats = []
        waited = 0
        while len(beats) < count:
            ready = int(not stall or self.rng.random() >= stall)
            self.set_bit("rd_data_ready", stream, ready)
            await RisingEdge(dut.clk)
            waited += 1
            assert waited < timeout, f"stream {stream}: {len(beats)} of {count} beats after {waited} cycles"
            if ready and (int(dut.rd_data_valid.value) >> stream) & 1:
                beats.append(unpack_rd_beat(field(int(dut.rd_data.value), stream, RD_BEAT_W)))
        self.set_bit("rd_data_ready", stream, 0)
        return beats

    async def receive_resp(self, stream, timeout=HANG_CYCLES):
        self.set_bit("wr_resp_ready", stream, 1)
        await self.wait_bit("wr_resp_valid", stream, timeout, f"stream {stream}: no write response")
        self.set_bit("wr_resp_ready", stream, 0)
        return unpack_resp(field(int(self.handle("wr_resp").value), stream, RESP_W))
